# equivalence of one mutant row, filled in by prove.sh for each build variant
# and stage

[gold]
read_rtlil @DIR@/gold.il
prep -top mqr_prove_top
memory_map
opt_clean

[gate]
read_rtlil @DIR@/gate.il
prep -top mqr_prove_top
memory_map
opt_clean

@MATCH@

# the sat strategy is not used because it passed a partition whose gold and
# gate registers load different comparisons (gold starts undefined and stays
# so), where abc pdr finds the difference
[strategy pdr]
use sby
engine abc pdr
depth @DEPTH@
timeout @TIMEOUT@
