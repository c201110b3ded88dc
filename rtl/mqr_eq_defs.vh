`ifndef MQR_EQ_DEFS_VH
`define MQR_EQ_DEFS_VH

// precoder table and effective channel
`define MQR_EQ_COEF_W 20
`define MQR_EQ_COEF_FRAC 19
`define MQR_EQ_HEFF_W 26
`define MQR_EQ_HEFF_FRAC 5
`define MQR_EQ_HEFF_RE_W 52
`define MQR_EQ_GRAM_ACC_W 54

// symbol scaling and the solver's fine arithmetic
`define MQR_EQ_NPRIME_W 28
`define MQR_EQ_SOLVE_FRAC 20
`define MQR_EQ_NORM_W 20
`define MQR_EQ_RECIP_W 22

`endif
