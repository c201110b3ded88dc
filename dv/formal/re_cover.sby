[options]
mode cover
depth 24
timeout 1200

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -I. -G NUM_CARRIERS=1 -G NUM_ANTENNAS=2 mqr_ram_sp_watch.sv mqr_fifo.v mqr_rb_bin_map.v mqr_rb_ramp_table.v mqr_rb_ramp.v mqr_rb_slot_store.v mqr_rb_re_class.v mqr_rb_re_count.v mqr_rb_est_guard.v mqr_rb_lane_reader.v mqr_re_buffer.v mqr_re_buffer_port_checker.sv mqr_re_buffer_env.sv --top mqr_re_buffer
prep -top mqr_re_buffer
flatten
# the watched symbol, subcarrier and antenna of the port checker, and the
# watched address and other reads of each slot store
setundef -undriven -anyseq
# the ramp removal is checked bit for bit against the model in simulation; the
# proof follows the stored word from the write to the beat
cutpoint w:rot_crs w:rot_store
delete -output mqr_re_buffer/m_crs_data mqr_re_buffer/m_crs_idx mqr_re_buffer/m_crs_port mqr_re_buffer/m_crs_tag mqr_re_buffer/m_crs_valid mqr_re_buffer/m_crs_last mqr_re_buffer/rb_busy mqr_re_buffer/m_re_exp mqr_re_buffer/m_re_est_slot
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
