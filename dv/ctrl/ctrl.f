+incdir+../../rtl
../../rtl/mqr_ctrl_axil.v
../../rtl/mqr_ctrl_desc_check.v
../../rtl/mqr_ctrl_queue.v
../../rtl/mqr_ctrl_carrier.v
../../rtl/mqr_ctrl_regs.v
../../rtl/mqr_ctrl.v
../checkers/mqr_ctrl_checker.sv
../checkers/mqr_ctrl_carrier_checker.sv
../checkers/mqr_ctrl_queue_checker.sv
tb_ctrl.sv
