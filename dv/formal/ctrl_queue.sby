[options]
mode prove
timeout 1200

[engines]
abc pdr

[script]
read_slang -DFORMAL -I. mqr_ctrl_queue.v mqr_ctrl_queue_checker.sv --top mqr_ctrl_queue
prep -top mqr_ctrl_queue
memory_map
opt_clean

[files]
../../rtl/mqr_defs.vh
../../rtl/mqr_ctrl_queue.v
../checkers/mqr_ctrl_queue_checker.sv
