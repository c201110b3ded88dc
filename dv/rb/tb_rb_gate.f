-I../../rtl
../../rtl/mqr_ram_sp.v
-F ../macros/macros.f
../../rtl/mqr_fifo.v
../../rtl/mqr_rb_bin_map.v
../../rtl/mqr_rb_ramp_table.v
../../rtl/mqr_rb_ramp.v
../../rtl/mqr_rb_slot_store.v
../../rtl/mqr_rb_re_class.v
../../rtl/mqr_rb_re_count.v
../../rtl/mqr_rb_est_guard.v
../../rtl/mqr_rb_lane_reader.v
../../rtl/mqr_re_buffer.v
../checkers/mqr_crs_taps_pkg.sv
../checkers/mqr_re_buffer_checker.sv
../checkers/mqr_rb_ramp_checker.sv
../checkers/mqr_rb_est_guard_checker.sv
../checkers/mqr_re_buffer_port_checker.sv
../checkers/mqr_rb_lane_reader_flow_checker.sv
tb_rb_gate.sv
