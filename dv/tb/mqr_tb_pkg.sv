package mqr_tb_pkg;

  // transmitter
  import "DPI-C" function chandle mqr_tx_dpi_new(input int seed, input int bw, input int cp_ext, input int cell_id,
                                                 input int num_rx, input int first_sf);
  import "DPI-C" function void mqr_tx_dpi_channel(input chandle tx, input int profile, input real doppler_hz,
                                                  input real cfo_hz, input real drift_ppm, input real snr_db,
                                                  input real backoff_db);
  import "DPI-C" function int mqr_tx_dpi_push(input chandle tx, input int ports, input int cfi, input int scheme,
                                              input int layers, input int mod0, input int mod1, input int pmi,
                                              input int pa, input int pb, input int rb0, input int rb1,
                                              input int rb2, input int rb3);
  import "DPI-C" function void mqr_tx_dpi_control(input chandle tx, input int sparse);
  import "DPI-C" function void mqr_tx_dpi_level(input chandle tx, input real level_db);
  import "DPI-C" function void mqr_tx_dpi_pdsch_symbols(input chandle tx, input int symbols);
  import "DPI-C" function string mqr_tx_dpi_error(input chandle tx);
  import "DPI-C" function int mqr_tx_dpi_step(input chandle tx, output int lane0, output int lane1,
                                              output int lane2, output int lane3);
  import "DPI-C" function int mqr_tx_dpi_samples_per_subframe(input chandle tx);
  import "DPI-C" function int mqr_tx_dpi_clipped(input chandle tx);
  import "DPI-C" function int mqr_tx_dpi_groups(input chandle tx, input int seq);
  import "DPI-C" function int mqr_tx_dpi_symbol_groups(input chandle tx, input int seq, input int sym);
  import "DPI-C" function int mqr_tx_dpi_group(input chandle tx, input int seq, input int index, output int sym,
                                               output int sc, output int layers, output int bits,
                                               output int nbits);
  import "DPI-C" function int mqr_tx_dpi_sf(input chandle tx, input int seq);
  import "DPI-C" function void mqr_tx_dpi_release(input chandle tx, input int seq);
  import "DPI-C" function void mqr_tx_dpi_output_stats(input chandle tx, output longint clipped, output real rms,
                                                       output int peak);
  import "DPI-C" function void mqr_tx_dpi_true_channel(input chandle tx, input int seq, input int sym, input int rx,
                                                       input int port, input int sc, output real re,
                                                       output real im);

  localparam int CHANNEL_FLAT = 0;
  localparam int CHANNEL_MULTIPATH = 1;
  localparam int CHANNEL_FLAT_FADING = 4;
  localparam int CHANNEL_EQUAL_PATHS = 5;
  localparam real NO_NOISE = 200.0;

  localparam int SUBFRAME_CYCLES = 307200;
  localparam int LATENCY_LIMIT = 30720;
  localparam int FRAME_TS = 307200;
  localparam int SUBFRAME_TS = 30720;
  localparam int INPUT_FIFO_DEPTH = 32;

  // register map
  localparam int REG_BUILD = 'h000;
  localparam int REG_IRQ_STATUS = 'h004;
  localparam int REG_IRQ_ENABLE = 'h008;
  localparam int REG_IRQ_PENDING = 'h00C;
  localparam int REG_SEARCH_CTRL = 'h010;
  localparam int REG_SEARCH_CFG = 'h014;
  localparam int REG_SEARCH_STATUS = 'h018;
  localparam int REG_SEARCH_OVERRUNS = 'h01C;
  localparam int REG_SSS_RESULT = 'h020;
  localparam int REG_SSS_TIME = 'h024;
  localparam int REG_SSS_METRIC = 'h028;
  localparam int REG_CAND_INFO = 'h080;
  localparam int REG_CAND_TIME = 'h084;
  localparam int REG_LANE_STATUS = 'h100;

  localparam int REG_CTRL = 'h000;
  localparam int REG_STATUS = 'h004;
  localparam int REG_CELL_CFG = 'h008;
  localparam int REG_FRAME_OFFSET = 'h00C;
  localparam int REG_FREQ_INIT = 'h010;
  localparam int REG_BACKOFF = 'h014;
  localparam int REG_LOOP_GAIN = 'h018;
  localparam int REG_GAIN = 'h01C;
  localparam int REG_DC_SHIFT = 'h020;
  localparam int REG_LLR_SCALE = 'h024;
  localparam int REG_CNT_REFUSED = 'h040;
  localparam int REG_CNT_LATE = 'h044;
  localparam int REG_CNT_UNDERRUN = 'h048;
  localparam int REG_CNT_NO_CONTEXT = 'h04C;
  localparam int REG_TRK_COUNT = 'h050;
  localparam int REG_TRK_FREQ = 'h054;
  localparam int REG_TRK_TIMING = 'h058;
  localparam int REG_TRK_SLIPS = 'h05C;
  localparam int REG_MEAS_RSRP = 'h060;
  localparam int REG_MEAS_RSSI = 'h064;
  localparam int REG_MEAS_SINR = 'h068;
  localparam int REG_FFT_SAT = 'h06C;
  localparam int REG_DESC_CFG0 = 'h080;
  localparam int REG_DESC_CFG1 = 'h084;
  localparam int REG_DESC_RB0 = 'h088;
  localparam int REG_DESC_PUSH = 'h098;

  localparam int IRQ_SEARCH_DONE = 0;
  localparam int IRQ_PSS_DONE = 1;
  localparam int IRQ_OVERFLOW = 2;
  localparam int IRQ_UNDERRUN = 0;
  localparam int IRQ_LATE = 1;
  localparam int IRQ_REFUSED = 2;
  localparam int IRQ_NO_CONTEXT = 3;
  localparam int IRQ_IDLE = 4;

  localparam int RESP_OKAY = 0;
  localparam int RESP_SLVERR = 2;

  function automatic int carrier_base(int carrier);
    return 'h400 + 'h200 * carrier;
  endfunction

  function automatic int irq_carrier_bit(int carrier, int bit_index);
    return 8 + 8 * carrier + bit_index;
  endfunction

  // one subframe of the plan
  typedef struct {
    int ports;
    int cfi;
    int scheme;
    int layers;
    int mod0;
    int mod1;
    int pmi;
    int pa;
    int pb;
    bit [99:0] rb;
    bit push;       // software pushes a descriptor for it
    bit late;       // pushed after its own subframe boundary
    bit expect_out; // the sink expects its LLR groups
    bit check_signs;
    bit sparse_control; // CRS and PCFICH alone in the control region
    real level_db;      // transmit level above the channel's
    int nsym;           // downlink symbols, 0 for the whole subframe
  } plan_t;

  function automatic int ports_code(int ports);
    return ports == 1 ? 0 : (ports == 2 ? 1 : 2);
  endfunction

  function automatic int bits_of(int modulation);
    return 2 * (modulation + 1);
  endfunction

  // expected beat on m_axis_llr
  typedef struct {
    int seq;
    int sf;
    int sym;
    int layer;
    int layers;
    int nbits;
    int bits;
    bit tlast;
    bit group_end;
    bit subframe_end;
    bit check_signs;
    int modulation;
  } beat_t;

endpackage
