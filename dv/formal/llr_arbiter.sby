[options]
mode prove
timeout 1200

[engines]
abc pdr

[script]
read_slang -DFORMAL -I. mqr_skid.v mqr_llr_arbiter.v mqr_llr_arbiter_flow_checker.sv --top mqr_llr_arbiter
prep -top mqr_llr_arbiter
memory_map
opt_clean

[files]
../../rtl/mqr_defs.vh
../../rtl/mqr_slot.vh
../../rtl/mqr_skid.v
../../rtl/mqr_llr_arbiter.v
../checkers/mqr_llr_arbiter_flow_checker.sv
