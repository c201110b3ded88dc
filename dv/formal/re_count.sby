[options]
mode prove
depth 1
timeout 2400

[engines]
# bitwuzla takes a small part of the processor time that yices took here
smtbmc bitwuzla

[script]
read_slang -DFORMAL -I. -G NUM_ANTENNAS=1 mqr_fifo.v mqr_rb_re_class.v mqr_rb_re_count.v mqr_rb_est_guard.v mqr_rb_lane_reader.v mqr_rb_lane_reader_flow_checker.sv mqr_rb_lane_reader_proof_checker.sv mqr_rb_lane_reader_order_checker.sv --top mqr_rb_lane_reader
prep -top mqr_rb_lane_reader
# the rules hold for any decision of the estimate guard, which only holds back slot credits and reads
cutpoint w:lane_block w:head_est_ready w:alloc_est_slot
# the cell shift is held fixed by the checker instead
cutpoint w:vshift_reg
memory_map
flatten
# the order and progress rules are proved by re_order
chformal -remove c:*f_held* c:*f_ring* c:*f_out* c:*f_last* c:*f_next* c:*f_progress* c:*i_read_* c:*i_order_* c:*i_wait* %u
delete -output mqr_rb_lane_reader/m_re_data mqr_rb_lane_reader/m_re_exp mqr_rb_lane_reader/m_re_tag mqr_rb_lane_reader/m_re_est_slot mqr_rb_lane_reader/rd_addr mqr_rb_lane_reader/rd_en mqr_rb_lane_reader/rd_bank mqr_rb_lane_reader/wr_slot mqr_rb_lane_reader/busy
opt_clean
techmap
opt -fast
setundef -anyseq
opt_clean

[files]
../../rtl/mqr_defs.vh
../../rtl/mqr_nrb.vh
../../rtl/mqr_fifo.v
../../rtl/mqr_rb_re_class.v
../../rtl/mqr_rb_re_count.v
../../rtl/mqr_rb_est_guard.v
../../rtl/mqr_rb_lane_reader.v
../checkers/mqr_rb_lane_reader_flow_checker.sv
../checkers/mqr_rb_lane_reader_proof_checker.sv
../checkers/mqr_rb_lane_reader_order_checker.sv
