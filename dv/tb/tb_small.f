+define+MQR_BUILD_SMALL
+define+MQR_MONITORS
+incdir+.
+incdir+../model
-F ../../rtl/mqr_rx_small.f
-F ../macros/macros.f
-F ../checkers/checkers.f
mqr_tb_pkg.sv
mqr_tb_rx_driver.sv
mqr_tb_axil.sv
mqr_tb_llr_sink.sv
mqr_monitors.sv
mqr_coverage.sv
tb_top.sv
