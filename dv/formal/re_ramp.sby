[options]
mode prove
depth 4
timeout 1200

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -I. mqr_rb_ramp_table.v mqr_rb_ramp.v mqr_rb_ramp_checker.sv --top mqr_rb_ramp
prep -top mqr_rb_ramp
flatten
# the output word depends only on the products two cycles before, whose sums the
# checker bounds as a 24-bit bin and the table allow, so the
# products are cut free and every such sum and quadrant is reached
cutpoint w:mult_ic_reg w:mult_qs_reg w:mult_is_reg w:mult_qc_reg w:mult_quadrant_reg
opt_clean

[files]
../../rtl/mqr_defs.vh
../../rtl/mqr_rb_ramp_table.v
../../rtl/mqr_rb_ramp.v
../checkers/mqr_rb_ramp_checker.sv
