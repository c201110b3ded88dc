`ifndef MQR_DEFS_VH
`define MQR_DEFS_VH

// samples and bins
`define MQR_IQ_W 16
`define MQR_SAMPLE_W 32
`define MQR_COND_W 19
`define MQR_COND_FRAC 3
`define MQR_COND_SAMPLE_W 38
`define MQR_BIN_W 18
`define MQR_FFT_BIN_W 24
`define MQR_FFT_BIN_FRAC 6
`define MQR_RE_W 36
`define MQR_RE_SHIFT_W 3
`define MQR_RE_STORE_W 39
`define MQR_EST_W 24
`define MQR_EST_RE_W 48
`define MQR_EXP_W 6
`define MQR_BEAT_EXP_W 7
`define MQR_EQ_W 16
`define MQR_EQ_FRAC 9
`define MQR_SINR_W 16
`define MQR_SINR_FRAC 6
`define MQR_NOISE_W 16
`define MQR_LLR_W 8

// precoding and gram accumulation
`define MQR_PRECODE_ADDR_W 9

// mmse solver
`define MQR_GRAM_W 24
`define MQR_GRAM_EXP_W 8
`define MQR_SIGMA_MANT_W 10
`define MQR_SOLVE_KD_W 5
`define MQR_SOLVE_V_W 28
`define MQR_SOLVE_N_W 32
`define MQR_SOLVE_Q_FRAC 24
`define MQR_SOLVE_SHIFT_W 10
`define MQR_SOLVE_MUL_LAT 4
`define MQR_SOLVE_ADD_LAT 2
`define MQR_SOLVE_COL_LAT 19
`define MQR_SOLVE_PIVOT_LAT 7
`define MQR_EQ_SOLVE_LAT(layers) (((layers) > 2) ? 158 : 76)

// build limits
`define MQR_MAX_CARRIERS 2
`define MQR_MAX_ANTENNAS 4
`define MQR_MAX_PORTS 4
`define MQR_MAX_LAYERS 4
`define MQR_NUM_CTX 4
`define MQR_NRB_MAX 100
`define MQR_NSC_MAX 1200
`define MQR_FFT_MAX 2048
`define MQR_FFT_SHIFT_W 5
`define MQR_RB_COUNT_W 7
`define MQR_FFT_OCC_W 11
`define MQR_FFT_SPARSE_W 4
`define MQR_RB_SLOTS 8

// index widths
`define MQR_CARRIER_W 1
`define MQR_ANT_W 2
`define MQR_LANE_W 3
`define MQR_PORT_W 2
`define MQR_LAYER_W 2
`define MQR_CTX_W 2
`define MQR_SF_W 4
`define MQR_SYM_W 4
`define MQR_SC_W 11
`define MQR_BIN_IDX_W 11
`define MQR_CRS_IDX_W 8
`define MQR_SLOT_W 3
`define MQR_EST_SLOT_W 2
`define MQR_RE_LEFT_W 11

// time in units of Ts = 1/30.72 MHz
`define MQR_FRAME_TS 307200
`define MQR_SUBFRAME_TS 30720
`define MQR_TIME_W 19
`define MQR_FRAME_CNT_W 10
`define MQR_COUNT_W 29
`define MQR_FREQ_W 24

// fft size code, log2(N) - 7
`define MQR_NSIZE_W 3
`define MQR_NSIZE_128 3'd0
`define MQR_NSIZE_256 3'd1
`define MQR_NSIZE_512 3'd2
`define MQR_NSIZE_1024 3'd3
`define MQR_NSIZE_2048 3'd4

// bandwidth code
`define MQR_BW_W 3
`define MQR_BW_1M4 3'd0
`define MQR_BW_3M 3'd1
`define MQR_BW_5M 3'd2
`define MQR_BW_10M 3'd3
`define MQR_BW_15M 3'd4
`define MQR_BW_20M 3'd5

// crs port count code
`define MQR_PORTS_W 2
`define MQR_PORTS_1 2'd0
`define MQR_PORTS_2 2'd1
`define MQR_PORTS_4 2'd2

// transmission scheme
`define MQR_SCHEME_W 2
`define MQR_SCHEME_SINGLE 2'd0
`define MQR_SCHEME_TXDIV 2'd1
`define MQR_SCHEME_CLSM 2'd2
`define MQR_SCHEME_OLSM 2'd3

// modulation
`define MQR_MOD_W 2
`define MQR_MOD_QPSK 2'd0
`define MQR_MOD_16QAM 2'd1
`define MQR_MOD_64QAM 2'd2
`define MQR_MOD_256QAM 2'd3

// symbol tag
`define MQR_TAG_CARRIER_LSB 0
`define MQR_TAG_ANT_LSB 1
`define MQR_TAG_CTX_LSB 3
`define MQR_TAG_EPOCH_LSB 5
`define MQR_TAG_SF_LSB 6
`define MQR_TAG_SYM_LSB 10
`define MQR_TAG_NSIZE_LSB 14
`define MQR_TAG_CPEXT_LSB 17
`define MQR_TAG_SLIP_LSB 18
`define MQR_TAG_SLIP_W 5
`define MQR_TAG_ADV_LSB 23
`define MQR_TAG_ADV_W 11
`define MQR_TAG_EXP_LSB 34
`define MQR_TAG_W 40

`define MQR_TAG_CARRIER(t) t[`MQR_TAG_CARRIER_LSB +: `MQR_CARRIER_W]
`define MQR_TAG_ANT(t) t[`MQR_TAG_ANT_LSB +: `MQR_ANT_W]
`define MQR_TAG_CTX(t) t[`MQR_TAG_CTX_LSB +: `MQR_CTX_W]
`define MQR_TAG_EPOCH(t) t[`MQR_TAG_EPOCH_LSB]
`define MQR_TAG_SF(t) t[`MQR_TAG_SF_LSB +: `MQR_SF_W]
`define MQR_TAG_SYM(t) t[`MQR_TAG_SYM_LSB +: `MQR_SYM_W]
`define MQR_TAG_NSIZE(t) t[`MQR_TAG_NSIZE_LSB +: `MQR_NSIZE_W]
`define MQR_TAG_CPEXT(t) t[`MQR_TAG_CPEXT_LSB]
`define MQR_TAG_SLIP(t) t[`MQR_TAG_SLIP_LSB +: `MQR_TAG_SLIP_W]
`define MQR_TAG_ADV(t) t[`MQR_TAG_ADV_LSB +: `MQR_TAG_ADV_W]
`define MQR_TAG_EXP(t) t[`MQR_TAG_EXP_LSB +: `MQR_EXP_W]

// subframe context, as popped from a descriptor
`define MQR_CTX_SF_LSB 0
`define MQR_CTX_NSYM_LSB 4
`define MQR_CTX_BW_LSB 8
`define MQR_CTX_PORTS_LSB 11
`define MQR_CTX_CFI_LSB 13
`define MQR_CTX_CFI_W 3
`define MQR_CTX_SCHEME_LSB 16
`define MQR_CTX_LAYERS_LSB 18
`define MQR_CTX_MOD0_LSB 20
`define MQR_CTX_MOD1_LSB 22
`define MQR_CTX_PMI_LSB 24
`define MQR_CTX_PMI_W 4
`define MQR_CTX_PA_LSB 28
`define MQR_CTX_PA_W 3
`define MQR_CTX_PB_LSB 31
`define MQR_CTX_PB_W 2
`define MQR_CTX_RB_LSB 33
`define MQR_CTX_FIELD_W 133

`define MQR_CTX_SF(c) c[`MQR_CTX_SF_LSB +: `MQR_SF_W]
`define MQR_CTX_NSYM(c) c[`MQR_CTX_NSYM_LSB +: `MQR_SYM_W]
`define MQR_CTX_BW(c) c[`MQR_CTX_BW_LSB +: `MQR_BW_W]
`define MQR_CTX_PORTS(c) c[`MQR_CTX_PORTS_LSB +: `MQR_PORTS_W]
`define MQR_CTX_CFI(c) c[`MQR_CTX_CFI_LSB +: `MQR_CTX_CFI_W]
`define MQR_CTX_SCHEME(c) c[`MQR_CTX_SCHEME_LSB +: `MQR_SCHEME_W]
`define MQR_CTX_LAYERS(c) c[`MQR_CTX_LAYERS_LSB +: `MQR_LAYER_W]
`define MQR_CTX_MOD0(c) c[`MQR_CTX_MOD0_LSB +: `MQR_MOD_W]
`define MQR_CTX_MOD1(c) c[`MQR_CTX_MOD1_LSB +: `MQR_MOD_W]
`define MQR_CTX_PMI(c) c[`MQR_CTX_PMI_LSB +: `MQR_CTX_PMI_W]
`define MQR_CTX_PA(c) c[`MQR_CTX_PA_LSB +: `MQR_CTX_PA_W]
`define MQR_CTX_PB(c) c[`MQR_CTX_PB_LSB +: `MQR_CTX_PB_W]
`define MQR_CTX_RB(c) c[`MQR_CTX_RB_LSB +: `MQR_NRB_MAX]

// llr stream tuser
`define MQR_LLR_USER_CARRIER_LSB 0
`define MQR_LLR_USER_SF_LSB 1
`define MQR_LLR_USER_SYM_LSB 5
`define MQR_LLR_USER_LAYER_LSB 9
`define MQR_LLR_USER_W 11

// per-carrier configuration from the register file
`define MQR_CELL_ID_W 9
`define MQR_BACKOFF_W 10
`define MQR_GAIN_W 16
`define MQR_SHIFT_W 4
`define MQR_LLR_SCALE_W 8
`define MQR_FIFO_LEVEL_W 6
`define MQR_ERRCNT_W 16

// search
`define MQR_NUM_CAND 8
`define MQR_CAND_IDX_W 3
`define MQR_ROOT_W 2
`define MQR_FHYP_W 2
`define MQR_METRIC_W 24
`define MQR_HALFFRAMES_W 4
`define MQR_THRESH_W 8
`define MQR_NCELLGROUP_W 8

`endif
