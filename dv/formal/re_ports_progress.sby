[options]
mode bmc
depth 36
timeout 1200

[engines]
abc bmc3

[script]
# A data symbol can be complete from step 6, so depth 36 checks the bound of
# 24 cycles for every symbol that is complete by step 11. Bins arrive as the
# FFT streams them (RB_FFT_STREAM in the environment).
read_slang -DFORMAL -DRB_FFT_STREAM -I. -G NUM_CARRIERS=1 -G NUM_ANTENNAS=2 mqr_ram_sp_watch.sv mqr_fifo.v mqr_rb_bin_map.v mqr_rb_ramp_table.v mqr_rb_ramp.v mqr_rb_slot_store.v mqr_rb_re_class.v mqr_rb_re_count.v mqr_rb_est_guard.v mqr_rb_lane_reader.v mqr_re_buffer.v mqr_re_buffer_port_checker.sv mqr_re_buffer_env.sv --top mqr_re_buffer
prep -top mqr_re_buffer
flatten
# the watched symbol, subcarrier and antenna of the port checker, and the
# watched address and other reads of each slot store
setundef -undriven -anyseq
# the words and the ramp removal play no part in the time to the first beat
cutpoint w:rot_crs w:rot_store
# only the bound on the first beat; re_ports checks the other rules
chformal -remove c:*c_word* c:*f_* c:*f_first_beat* %d %u
delete -output mqr_re_buffer/m_re_* mqr_re_buffer/rb_slot_free mqr_re_buffer/m_crs_* mqr_re_buffer/rb_busy
opt_clean
memory_map
techmap
opt -fast
setundef -anyseq
opt_clean

[files]
../../rtl/mqr_defs.vh
../../rtl/mqr_nrb.vh
../../rtl/mqr_slot.vh
mqr_ram_sp_watch.sv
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
../checkers/mqr_re_buffer_port_checker.sv
mqr_re_buffer_env.sv
