+define+MQR_BUILD_LARGE
-I../../rtl
-I../tb
-I../model
-y ../../rtl
+libext+.v
../../rtl/mqr_rx_large.v
-F ../macros/macros.f
../tb/mqr_tb_axil.sv
../tb/mqr_monitors.sv
mqr_pss_monitor.sv
../tb/mqr_coverage.sv
tb_search.sv
../checkers/mqr_pss_search_checker.sv
../checkers/mqr_sss_detect_checker.sv
