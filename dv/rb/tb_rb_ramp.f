-I../../rtl
-I../model
../../rtl/mqr_rb_ramp_table.v
../../rtl/mqr_rb_ramp.v
../checkers/mqr_rb_ramp_checker.sv
tb_rb_ramp.sv
