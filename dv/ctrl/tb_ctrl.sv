`timescale 1ns / 1ps
`include "mqr_defs.vh"

module tb_ctrl;

  parameter int NC = 2;
  parameter int NA = 4;
  parameter int ML = 4;
  parameter int WATCHDOG_CYCLES = 1000000;

  localparam int LANES = NC * NA;
  localparam int AW = 12;
  localparam int CW = `MQR_CTX_FIELD_W;
  localparam int NCTX = `MQR_NUM_CTX;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // register addresses
  localparam bit [11:0] A_BUILD = 12'h000;
  localparam bit [11:0] A_IRQ_STATUS = 12'h004;
  localparam bit [11:0] A_IRQ_ENABLE = 12'h008;
  localparam bit [11:0] A_IRQ_PENDING = 12'h00C;
  localparam bit [11:0] A_SEARCH_CTRL = 12'h010;
  localparam bit [11:0] A_SEARCH_CFG = 12'h014;
  localparam bit [11:0] A_SEARCH_STATUS = 12'h018;
  localparam bit [11:0] A_SEARCH_OVERRUNS = 12'h01C;
  localparam bit [11:0] A_SSS_RESULT = 12'h020;
  localparam bit [11:0] A_SSS_TIME = 12'h024;
  localparam bit [11:0] A_SSS_METRIC = 12'h028;
  localparam bit [11:0] A_CAND = 12'h080;
  localparam bit [11:0] A_LANE = 12'h100;
  localparam bit [11:0] A_CARRIER = 12'h400;
  localparam bit [11:0] O_CTRL = 12'h000;
  localparam bit [11:0] O_STATUS = 12'h004;
  localparam bit [11:0] O_CELL_CFG = 12'h008;
  localparam bit [11:0] O_FRAME_OFFSET = 12'h00C;
  localparam bit [11:0] O_FREQ_INIT = 12'h010;
  localparam bit [11:0] O_BACKOFF = 12'h014;
  localparam bit [11:0] O_LOOP_GAIN = 12'h018;
  localparam bit [11:0] O_GAIN = 12'h01C;
  localparam bit [11:0] O_DC_SHIFT = 12'h020;
  localparam bit [11:0] O_LLR_SCALE = 12'h024;
  localparam bit [11:0] O_CNT_REFUSED = 12'h040;
  localparam bit [11:0] O_CNT_LATE = 12'h044;
  localparam bit [11:0] O_CNT_UNDERRUN = 12'h048;
  localparam bit [11:0] O_CNT_NO_CONTEXT = 12'h04C;
  localparam bit [11:0] O_TRK_COUNT = 12'h050;
  localparam bit [11:0] O_TRK_FREQ = 12'h054;
  localparam bit [11:0] O_TRK_TIMING = 12'h058;
  localparam bit [11:0] O_TRK_SLIPS = 12'h05C;
  localparam bit [11:0] O_MEAS_RSRP = 12'h060;
  localparam bit [11:0] O_MEAS_RSSI = 12'h064;
  localparam bit [11:0] O_MEAS_SINR = 12'h068;
  localparam bit [11:0] O_FFT_SAT = 12'h06C;
  localparam bit [11:0] O_DESC_CFG0 = 12'h080;
  localparam bit [11:0] O_DESC_CFG1 = 12'h084;
  localparam bit [11:0] O_DESC_RB0 = 12'h088;
  localparam bit [11:0] O_DESC_PUSH = 12'h098;

  // interrupt bits
  localparam int I_SEARCH_DONE = 0;
  localparam int I_PSS_DONE = 1;
  localparam int I_OVERFLOW = 2;
  localparam int I_SEARCH_LOST = 3;
  localparam int I_UNDERRUN = 0;
  localparam int I_LATE = 1;
  localparam int I_REFUSED = 2;
  localparam int I_NO_CONTEXT = 3;
  localparam int I_IDLE = 4;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [AW-1:0] s_axil_awaddr = '0;
  logic [2:0] s_axil_awprot = '0;
  logic s_axil_awvalid = 1'b0;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata = '0;
  logic [3:0] s_axil_wstrb = '0;
  logic s_axil_wvalid = 1'b0;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready = 1'b0;
  logic [AW-1:0] s_axil_araddr = '0;
  logic [2:0] s_axil_arprot = '0;
  logic s_axil_arvalid = 1'b0;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready = 1'b0;
  logic irq;

  logic [NC-1:0] cfg_input_en;
  logic [NC-1:0] cfg_rx_en;
  logic [NC-1:0] cfg_epoch;
  logic [NC*`MQR_CELL_ID_W-1:0] cfg_cell_id;
  logic [NC-1:0] cfg_cp_ext;
  logic [NC-1:0] cfg_tdd;
  logic [NC*`MQR_BW_W-1:0] cfg_bw;
  logic [NC*`MQR_TIME_W-1:0] cfg_frame_offset;
  logic [NC*`MQR_FREQ_W-1:0] cfg_freq_init;
  logic [NC*`MQR_BACKOFF_W-1:0] cfg_backoff;
  logic [NC*`MQR_SHIFT_W-1:0] cfg_freq_gain_p;
  logic [NC*`MQR_SHIFT_W-1:0] cfg_freq_gain_i;
  logic [NC*`MQR_SHIFT_W-1:0] cfg_time_gain_p;
  logic [NC*`MQR_SHIFT_W-1:0] cfg_time_gain_i;
  logic [NC*`MQR_GAIN_W-1:0] cfg_gain;
  logic [NC*`MQR_SHIFT_W-1:0] cfg_dc_shift;
  logic [NC*`MQR_LLR_SCALE_W-1:0] cfg_llr_scale;
  logic cfg_search_start;
  logic cfg_search_abort;
  logic [`MQR_CARRIER_W-1:0] cfg_search_carrier;
  logic [`MQR_HALFFRAMES_W-1:0] cfg_search_halfframes;
  logic [`MQR_THRESH_W-1:0] cfg_search_thresh;

  logic pss_cand_valid = 1'b0;
  logic [`MQR_CAND_IDX_W-1:0] pss_cand_idx = '0;
  logic [`MQR_ROOT_W-1:0] pss_cand_root = '0;
  logic [`MQR_TIME_W-1:0] pss_cand_time = '0;
  logic [`MQR_FHYP_W-1:0] pss_cand_fhyp = '0;
  logic [`MQR_METRIC_W-1:0] pss_cand_metric = '0;
  logic pss_done = 1'b0;
  logic pss_busy = 1'b0;
  logic pss_overrun = 1'b0;
  logic pss_failed = 1'b0;
  logic sss_done = 1'b0;
  logic sss_found = 1'b0;
  logic [`MQR_CELL_ID_W-1:0] sss_cell_id = '0;
  logic [`MQR_TIME_W-1:0] sss_frame_time = '0;
  logic sss_cp_ext = 1'b0;
  logic [`MQR_METRIC_W-1:0] sss_metric = '0;
  logic sss_busy = 1'b0;

  logic [NC-1:0] trk_sf_req = '0;
  logic [NC*`MQR_SF_W-1:0] trk_sf_num = '0;
  logic [NC-1:0] ctx_grant_valid;
  logic [NC-1:0] ctx_grant_hit;
  logic [NC*`MQR_CTX_W-1:0] ctx_grant_ctx;
  logic [NC*NCTX*CW-1:0] ctx_table;
  logic [NC-1:0] arb_ctx_free = '0;
  logic [NC*`MQR_CTX_W-1:0] arb_ctx_free_ctx = '0;

  logic [NC-1:0] unit_busy = '0;
  logic [LANES*`MQR_FIFO_LEVEL_W-1:0] fe_fifo_peak = '0;
  logic [LANES-1:0] fe_overflow = '0;
  logic [NC*`MQR_COUNT_W-1:0] trk_count = '0;
  logic [NC*`MQR_FREQ_W-1:0] trk_freq = '0;
  logic [NC*16-1:0] trk_timing = '0;
  logic [NC-1:0] trk_slip = '0;
  logic [NC-1:0] fft_sat = '0;
  logic [NC-1:0] crs_meas_valid = '0;
  logic [NC*32-1:0] crs_meas_rsrp = '0;
  logic [NC*32-1:0] crs_meas_rssi = '0;
  logic [NC-1:0] eq_meas_valid = '0;
  logic [NC*32-1:0] eq_meas_sinr = '0;

  mqr_ctrl #(
      .NUM_CARRIERS(NC),
      .NUM_ANTENNAS(NA),
      .MAX_LAYERS  (ML),
      .AXIL_ADDR_W (AW)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_axil_awaddr        (s_axil_awaddr),
      .s_axil_awprot        (s_axil_awprot),
      .s_axil_awvalid       (s_axil_awvalid),
      .s_axil_awready       (s_axil_awready),
      .s_axil_wdata         (s_axil_wdata),
      .s_axil_wstrb         (s_axil_wstrb),
      .s_axil_wvalid        (s_axil_wvalid),
      .s_axil_wready        (s_axil_wready),
      .s_axil_bresp         (s_axil_bresp),
      .s_axil_bvalid        (s_axil_bvalid),
      .s_axil_bready        (s_axil_bready),
      .s_axil_araddr        (s_axil_araddr),
      .s_axil_arprot        (s_axil_arprot),
      .s_axil_arvalid       (s_axil_arvalid),
      .s_axil_arready       (s_axil_arready),
      .s_axil_rdata         (s_axil_rdata),
      .s_axil_rresp         (s_axil_rresp),
      .s_axil_rvalid        (s_axil_rvalid),
      .s_axil_rready        (s_axil_rready),
      .irq                  (irq),
      .cfg_input_en         (cfg_input_en),
      .cfg_rx_en            (cfg_rx_en),
      .cfg_epoch            (cfg_epoch),
      .cfg_cell_id          (cfg_cell_id),
      .cfg_cp_ext           (cfg_cp_ext),
      .cfg_tdd              (cfg_tdd),
      .cfg_bw               (cfg_bw),
      .cfg_frame_offset     (cfg_frame_offset),
      .cfg_freq_init        (cfg_freq_init),
      .cfg_backoff          (cfg_backoff),
      .cfg_freq_gain_p      (cfg_freq_gain_p),
      .cfg_freq_gain_i      (cfg_freq_gain_i),
      .cfg_time_gain_p      (cfg_time_gain_p),
      .cfg_time_gain_i      (cfg_time_gain_i),
      .cfg_gain             (cfg_gain),
      .cfg_dc_shift         (cfg_dc_shift),
      .cfg_llr_scale        (cfg_llr_scale),
      .cfg_search_start     (cfg_search_start),
      .cfg_search_abort     (cfg_search_abort),
      .cfg_search_carrier   (cfg_search_carrier),
      .cfg_search_halfframes(cfg_search_halfframes),
      .cfg_search_thresh    (cfg_search_thresh),
      .pss_cand_valid       (pss_cand_valid),
      .pss_cand_idx         (pss_cand_idx),
      .pss_cand_root        (pss_cand_root),
      .pss_cand_time        (pss_cand_time),
      .pss_cand_fhyp        (pss_cand_fhyp),
      .pss_cand_metric      (pss_cand_metric),
      .pss_done             (pss_done),
      .pss_busy             (pss_busy),
      .pss_overrun          (pss_overrun),
      .pss_failed           (pss_failed),
      .sss_done             (sss_done),
      .sss_found            (sss_found),
      .sss_cell_id          (sss_cell_id),
      .sss_frame_time       (sss_frame_time),
      .sss_cp_ext           (sss_cp_ext),
      .sss_metric           (sss_metric),
      .sss_busy             (sss_busy),
      .trk_sf_req           (trk_sf_req),
      .trk_sf_num           (trk_sf_num),
      .ctx_grant_valid      (ctx_grant_valid),
      .ctx_grant_hit        (ctx_grant_hit),
      .ctx_grant_ctx        (ctx_grant_ctx),
      .ctx_table            (ctx_table),
      .arb_ctx_free         (arb_ctx_free),
      .arb_ctx_free_ctx     (arb_ctx_free_ctx),
      .unit_busy            (unit_busy),
      .fe_fifo_peak         (fe_fifo_peak),
      .fe_overflow          (fe_overflow),
      .trk_count            (trk_count),
      .trk_freq             (trk_freq),
      .trk_timing           (trk_timing),
      .trk_slip             (trk_slip),
      .fft_sat              (fft_sat),
      .crs_meas_valid       (crs_meas_valid),
      .crs_meas_rsrp        (crs_meas_rsrp),
      .crs_meas_rssi        (crs_meas_rssi),
      .eq_meas_valid        (eq_meas_valid),
      .eq_meas_sinr         (eq_meas_sinr)
  );

  always #1.627 clk = ~clk;

  // checks
  int passed = 0;
  int failed = 0;
  longint unsigned cycle = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) $display("FAIL @%0d: %s", cycle, what);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      failed++;
      finish_test();
    end
  end

  task automatic finish_test();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_ctrl failed");
    $finish;
  endtask

  // reference model
  // at the negedge of cycle n the model steps cycle n-1, whose write or read
  // it learns from the response that starts in cycle n

  typedef struct {
    bit rst_n;
    bit [NC-1:0] sf_req;
    bit [NC*4-1:0] sf_num;
    bit [NC-1:0] free;
    bit [NC*2-1:0] free_ctx;
    bit [NC-1:0] busy;
    bit [LANES*6-1:0] peak;
    bit [LANES-1:0] overflow;
    bit [NC*29-1:0] count;
    bit [NC*24-1:0] freq;
    bit [NC*16-1:0] timing;
    bit [NC-1:0] slip;
    bit [NC-1:0] sat;
    bit [NC-1:0] crs_valid;
    bit [NC*32-1:0] rsrp;
    bit [NC*32-1:0] rssi;
    bit [NC-1:0] eq_valid;
    bit [NC*32-1:0] sinr;
    bit cand_valid;
    bit [2:0] cand_idx;
    bit [1:0] cand_root;
    bit [18:0] cand_time;
    bit [1:0] cand_fhyp;
    bit [23:0] cand_metric;
    bit pss_done;
    bit pss_busy;
    bit pss_overrun;
    bit pss_failed;
    bit sss_done;
    bit sss_found;
    bit [8:0] sss_cell;
    bit [18:0] sss_time;
    bit sss_cp;
    bit [23:0] sss_metric;
    bit sss_busy;
  } inputs_t;

  bit model_valid = 0;

  // carrier state
  bit m_in_en[NC];
  bit m_rx_en[NC];
  bit m_epoch[NC];
  bit m_idle[NC];
  bit [8:0] m_cell[NC];
  bit m_cp_ext[NC];
  bit m_tdd[NC];
  bit [2:0] m_bw[NC];
  bit [18:0] m_offset[NC];
  bit [23:0] m_freq[NC];
  bit [9:0] m_backoff[NC];
  bit [15:0] m_loop[NC];
  bit [15:0] m_gain[NC];
  bit [3:0] m_dc[NC];
  bit [7:0] m_llr[NC];
  bit [15:0] m_cnt_refused[NC];
  bit [15:0] m_cnt_late[NC];
  bit [15:0] m_cnt_underrun[NC];
  bit [15:0] m_cnt_noctx[NC];
  bit [15:0] m_cnt_slips[NC];
  bit [15:0] m_cnt_sat[NC];
  bit [31:0] m_rsrp[NC];
  bit [31:0] m_rssi[NC];
  bit [31:0] m_sinr[NC];
  bit [30:0] m_st_cfg[NC];
  bit [1:0] m_st_pb[NC];
  bit [99:0] m_st_rb[NC];
  bit [CW-1:0] m_queue[NC][$];
  bit m_in_use[NC][NCTX];
  bit [CW-1:0] m_ctx[NC][NCTX];
  int m_next_ctx[NC];
  bit m_req[NC];
  bit [3:0] m_req_sf[NC];
  bit m_g_valid[NC];
  bit m_g_hit[NC];
  bit [1:0] m_g_ctx[NC];

  // global state
  bit [31:0] m_irq_status;
  bit [31:0] m_irq_enable;
  bit m_irq;
  bit m_start;
  bit m_abort;
  bit m_s_carrier;
  bit [3:0] m_s_halfframes;
  bit [7:0] m_s_thresh;
  bit m_pss_done;
  bit m_overrun;
  bit m_failed;
  bit [15:0] m_search_overruns;
  bit m_prev_loss;
  bit m_sss_done;
  bit m_sss_found;
  bit m_sss_cp;
  bit [8:0] m_sss_cell;
  bit [18:0] m_sss_time;
  bit [23:0] m_sss_metric;
  bit m_cand_valid[8];
  bit [1:0] m_cand_root[8];
  bit [1:0] m_cand_fhyp[8];
  bit [18:0] m_cand_time[8];
  bit [23:0] m_cand_metric[8];
  bit [15:0] m_overflows[LANES];

  // coverage of the cases that meet on one resource
  int cov_push_with_req = 0;
  int cov_push_with_req_empty = 0;
  int cov_push_with_decision = 0;
  int cov_push_full_with_pop = 0;
  int cov_w1c_with_set = 0;
  int cov_clear_with_event = 0;
  int cov_drain_with_decision = 0;
  int cov_free_with_decision = 0;
  int cov_lane_clear_with_overflow = 0;
  int cov_start_while_busy = 0;
  int cov_start_with_abort = 0;
  int cov_abort_while_idle = 0;
  int cov_staging_after_push = 0;
  int cov_result_with_start = 0;
  int cov_failed_with_start = 0;
  int cov_loss_before_start = 0;
  int cov_loss_with_start = 0;
  int cov_loss_after_start = 0;
  int cov_loss_with_refused_start = 0;
  int cov_overruns_clear_with_loss = 0;
  int cov_write_with_decision = 0;
  int cov_read_with_write = 0;
  int cov_both_requests = 0;
  int cov_late_drops = 0;
  int cov_no_context = 0;
  int cov_ahead = 0;
  int cov_hits = 0;

  function automatic bit [31:0] strobe_mask(bit [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic bit [15:0] sat_add(bit [15:0] value, int increment);
    int sum = int'(value) + increment;
    return (sum > 65535) ? 16'hFFFF : sum[15:0];
  endfunction

  function automatic bit [31:0] irq_implemented();
    bit [31:0] mask = 32'hF;
    for (int c = 0; c < NC; c++) mask |= 32'h1F << (8 + 8 * c);
    return mask;
  endfunction

  // descriptor legality
  function automatic bit spec_legal(bit [CW-1:0] d, bit cp_ext);
    int sf = d[3:0];
    int nsym = d[7:4];
    int bw = d[10:8];
    int ports_code = d[12:11];
    int cfi = d[15:13];
    int scheme = d[17:16];
    int layers = d[19:18] + 1;
    int mod1 = d[23:22];
    int pmi = d[27:24];
    int rb_count[6] = '{6, 15, 25, 50, 75, 100};
    int normal_set[7] = '{3, 6, 9, 10, 11, 12, 14};
    int extended_set[6] = '{3, 5, 8, 9, 10, 12};
    int ports;
    bit nsym_ok = 0;
    bit combo = 0;
    if (sf > 9) return 0;
    if (cp_ext) begin
      foreach (extended_set[i]) if (nsym == extended_set[i]) nsym_ok = 1;
    end else begin
      foreach (normal_set[i]) if (nsym == normal_set[i]) nsym_ok = 1;
    end
    if (!nsym_ok) return 0;
    if (bw > 5) return 0;
    if (ports_code == 3) return 0;
    ports = (ports_code == 0) ? 1 : (ports_code == 1) ? 2 : 4;
    if (cfi < 1 || cfi > 4 || cfi >= nsym) return 0;
    for (int n = rb_count[bw]; n < 100; n++) if (d[33+n]) return 0;
    if (layers > ML) return 0;
    case (scheme)
      0: combo = (ports == 1) && (layers == 1) && (pmi == 0) && (mod1 == 0);
      1: combo = (ports >= 2) && (layers == 1) && (pmi == 0) && (mod1 == 0);
      2: begin
        if (ports == 2 && layers == 1) combo = (pmi <= 3) && (mod1 == 0);
        else if (ports == 2 && layers == 2) combo = (pmi <= 1);
        else if (ports == 4 && layers == 1) combo = (mod1 == 0);
        else if (ports == 4) combo = 1;
      end
      default: begin
        if (ports == 2) combo = (layers == 2) && (pmi == 0);
        else if (ports == 4) combo = (layers >= 2) && (pmi == 0);
      end
    endcase
    return combo;
  endfunction

  function automatic void model_reset();
    for (int c = 0; c < NC; c++) begin
      m_in_en[c] = 0;
      m_rx_en[c] = 0;
      m_epoch[c] = 0;
      m_idle[c] = 1;
      m_cell[c] = 0;
      m_cp_ext[c] = 0;
      m_tdd[c] = 0;
      m_bw[c] = 5;
      m_offset[c] = 0;
      m_freq[c] = 0;
      m_backoff[c] = 0;
      m_loop[c] = 0;
      m_gain[c] = 0;
      m_dc[c] = 0;
      m_llr[c] = 0;
      m_cnt_refused[c] = 0;
      m_cnt_late[c] = 0;
      m_cnt_underrun[c] = 0;
      m_cnt_noctx[c] = 0;
      m_cnt_slips[c] = 0;
      m_cnt_sat[c] = 0;
      m_rsrp[c] = 0;
      m_rssi[c] = 0;
      m_sinr[c] = 0;
      m_st_cfg[c] = 0;
      m_st_pb[c] = 0;
      m_st_rb[c] = 0;
      m_queue[c].delete();
      for (int k = 0; k < NCTX; k++) begin
        m_in_use[c][k] = 0;
        m_ctx[c][k] = 0;
      end
      m_next_ctx[c] = 0;
      m_req[c] = 0;
      m_req_sf[c] = 0;
      m_g_valid[c] = 0;
      m_g_hit[c] = 0;
      m_g_ctx[c] = 0;
    end
    m_irq_status = 0;
    m_irq_enable = 0;
    m_irq = 0;
    m_start = 0;
    m_abort = 0;
    m_s_carrier = 0;
    m_s_halfframes = 4;
    m_s_thresh = 0;
    m_pss_done = 0;
    m_overrun = 0;
    m_failed = 0;
    m_search_overruns = 0;
    m_prev_loss = 0;
    m_sss_done = 0;
    m_sss_found = 0;
    m_sss_cp = 0;
    m_sss_cell = 0;
    m_sss_time = 0;
    m_sss_metric = 0;
    for (int i = 0; i < 8; i++) m_cand_valid[i] = 0;
    for (int l = 0; l < LANES; l++) m_overflows[l] = 0;
  endfunction

  // address decode: region 0 global, 1 carrier, -1 unmapped
  function automatic int carrier_of(bit [11:0] addr);
    if (addr[11:10] != 2'b01) return -1;
    if (addr[9] >= NC) return -1;
    return addr[9];
  endfunction

  function automatic bit [31:0] carrier_ctrl(int c);
    return {30'd0, m_rx_en[c], m_in_en[c]};
  endfunction

  function automatic bit [31:0] cell_cfg(int c);
    return (32'(m_bw[c]) << 16) | (32'(m_tdd[c]) << 13) | (32'(m_cp_ext[c]) << 12) | 32'(m_cell[c]);
  endfunction

  function automatic bit [31:0] search_cfg();
    return (32'(m_s_thresh) << 16) | (32'(m_s_halfframes) << 8) | 32'(m_s_carrier);
  endfunction

  function automatic bit search_busy(inputs_t in);
    return in.pss_busy || in.sss_busy || m_start;
  endfunction

  // value and response of a read in a cycle with inputs in
  function automatic void model_read(bit [11:0] addr, inputs_t in, output bit [31:0] data,
                                     output bit error);
    bit [11:0] a = {addr[11:2], 2'b00};
    int c = carrier_of(a);
    data  = 0;
    error = 0;
    if (a[11:10] == 2'b00) begin
      if (a >= A_CAND && a < A_CAND + 12'h080) begin
        int i = (a - A_CAND) / 16;
        int f = ((a - A_CAND) % 16) / 4;
        if (f == 0)
          data = m_cand_valid[i] ? {22'd0, m_cand_fhyp[i], 2'd0, m_cand_root[i], 3'd0, 1'b1} : 0;
        else if (f == 1) data = m_cand_valid[i] ? 32'(m_cand_time[i]) : 0;
        else if (f == 2) data = m_cand_valid[i] ? 32'(m_cand_metric[i]) : 0;
        else error = 1;
      end else if (a >= A_LANE && a < A_LANE + 4 * LANES) begin
        int l = (a - A_LANE) / 4;
        data = (32'(m_overflows[l]) << 16) | 32'(in.peak[l*6+:6]);
      end else begin
        case (a)
          A_BUILD: data = (ML << 8) | (NA << 4) | NC;
          A_IRQ_STATUS: data = m_irq_status;
          A_IRQ_ENABLE: data = m_irq_enable;
          A_IRQ_PENDING: data = m_irq_status & m_irq_enable;
          A_SEARCH_CTRL: data = 0;
          A_SEARCH_CFG: data = search_cfg();
          A_SEARCH_STATUS:
          data = {27'd0, m_failed, m_overrun, m_sss_done, m_pss_done, search_busy(in)};
          A_SSS_RESULT: data = (32'(m_sss_cell) << 16) | (32'(m_sss_cp) << 1) | 32'(m_sss_found);
          A_SSS_TIME: data = 32'(m_sss_time);
          A_SSS_METRIC: data = 32'(m_sss_metric);
          A_SEARCH_OVERRUNS: data = 32'(m_search_overruns);
          default: error = 1;
        endcase
      end
    end else if (c >= 0) begin
      bit [11:0] o = a - (A_CARRIER + 12'h200 * c);
      int used = 0;
      for (int k = 0; k < NCTX; k++) used |= m_in_use[c][k] << k;
      case (o)
        O_CTRL: data = carrier_ctrl(c);
        O_STATUS:
        data = (used << 8) | (m_queue[c].size() << 4) | (32'(m_epoch[c]) << 1) | 32'(m_idle[c]);
        O_CELL_CFG: data = cell_cfg(c);
        O_FRAME_OFFSET: data = m_offset[c];
        O_FREQ_INIT: data = m_freq[c];
        O_BACKOFF: data = m_backoff[c];
        O_LOOP_GAIN: data = m_loop[c];
        O_GAIN: data = m_gain[c];
        O_DC_SHIFT: data = m_dc[c];
        O_LLR_SCALE: data = m_llr[c];
        O_CNT_REFUSED: data = m_cnt_refused[c];
        O_CNT_LATE: data = m_cnt_late[c];
        O_CNT_UNDERRUN: data = m_cnt_underrun[c];
        O_CNT_NO_CONTEXT: data = m_cnt_noctx[c];
        O_TRK_COUNT: data = in.count[c*29+:29];
        O_TRK_FREQ: data = in.freq[c*24+:24];
        O_TRK_TIMING: data = in.timing[c*16+:16];
        O_TRK_SLIPS: data = m_cnt_slips[c];
        O_MEAS_RSRP: data = m_rsrp[c];
        O_MEAS_RSSI: data = m_rssi[c];
        O_MEAS_SINR: data = m_sinr[c];
        O_FFT_SAT: data = m_cnt_sat[c];
        O_DESC_CFG0: data = m_st_cfg[c];
        O_DESC_CFG1: data = m_st_pb[c];
        O_DESC_RB0: data = m_st_rb[c][31:0];
        O_DESC_RB0 + 4: data = m_st_rb[c][63:32];
        O_DESC_RB0 + 8: data = m_st_rb[c][95:64];
        O_DESC_RB0 + 12: data = m_st_rb[c][99:96];
        O_DESC_PUSH: data = 0;
        default: error = 1;
      endcase
    end else begin
      error = 1;
    end
    if (error) data = 0;
  endfunction

  // one cycle of the block; returns the write response when has_write
  function automatic bit [1:0] model_step(inputs_t in, bit has_write, bit [11:0] waddr,
                                          bit [31:0] wdata, bit [3:0] wstrb);
    bit [11:0] a = {waddr[11:2], 2'b00};
    bit [31:0] mask = strobe_mask(wstrb);
    bit [31:0] ones = wdata & mask;
    bit any = |wstrb;
    bit error = 0;
    bit busy = search_busy(in);
    bit issue_start = 0;
    bit issue_abort = 0;
    bit [31:0] irq_set = 0;
    bit [31:0] irq_clear = 0;
    bit [31:0] current;
    bit [31:0] merged;
    bit [31:0] status_now = m_irq_status;
    bit [31:0] enable_now = m_irq_enable;
    int wc = carrier_of(a);
    bit [11:0] o;
    bit drain[NC];
    bit enable_write[NC];
    bit push_request[NC];
    bit push_ok[NC];
    bit [CW-1:0] push_desc[NC];
    bit clear_counter[NC][6];
    bit clear_lane[LANES];
    bit clear_overruns = 0;
    bit start_refused = 0;
    bit [31:0] dummy_data;
    bit dummy_error;

    for (int c = 0; c < NC; c++) begin
      drain[c] = 0;
      enable_write[c] = 0;
      push_request[c] = 0;
      push_ok[c] = 0;
      push_desc[c] = {m_st_rb[c], m_st_pb[c], m_st_cfg[c]};
      for (int j = 0; j < 6; j++) clear_counter[c][j] = 0;
    end
    for (int l = 0; l < LANES; l++) clear_lane[l] = 0;

    // the write
    if (has_write) begin
      model_read(a, in, current, dummy_error);
      merged = (current & ~mask) | (wdata & mask);
      if (a[11:10] == 2'b00) begin
        if (a >= A_LANE && a < A_LANE + 4 * LANES) begin
          clear_lane[(a-A_LANE)/4] = any;
        end else begin
          case (a)
            A_IRQ_STATUS: irq_clear = ones;
            A_IRQ_ENABLE: m_irq_enable = merged & irq_implemented();
            A_SEARCH_CTRL: begin
              if (ones[1] && ones[0]) cov_start_with_abort++;
              if (ones[1] && !busy) cov_abort_while_idle++;
              if (ones[0] && !ones[1] && busy) cov_start_while_busy++;
              if (ones[1]) issue_abort = 1;
              else if (ones[0]) begin
                if (busy) error = 1;
                else issue_start = 1;
                start_refused = busy;
              end
            end
            A_SEARCH_CFG: begin
              if (busy || merged[0] >= NC || merged[11:8] == 0) error = 1;
              else begin
                m_s_carrier = merged[0];
                m_s_halfframes = merged[11:8];
                m_s_thresh = merged[23:16];
              end
            end
            A_SEARCH_OVERRUNS: clear_overruns = any;
            default: error = 1;
          endcase
        end
      end else if (wc >= 0) begin
        o = a - (A_CARRIER + 12'h200 * wc);
        if (o >= O_DESC_CFG0 && o <= O_DESC_RB0 + 12 && m_queue[wc].size() > 0)
          cov_staging_after_push++;
        case (o)
          O_CTRL: begin
            if (merged[0] && !m_in_en[wc] && !m_idle[wc]) error = 1;
            else begin
              drain[wc] = m_in_en[wc] && !merged[0];
              enable_write[wc] = merged[0];
            end
          end
          O_CELL_CFG: begin
            if (merged[8:0] > 503 || merged[18:16] > 5) error = 1;
            else begin
              m_cell[wc] = merged[8:0];
              m_cp_ext[wc] = merged[12];
              m_tdd[wc] = merged[13];
              m_bw[wc] = merged[18:16];
            end
          end
          O_FRAME_OFFSET: begin
            if (merged[18:0] > 307199) error = 1;
            else m_offset[wc] = merged[18:0];
          end
          O_FREQ_INIT: m_freq[wc] = merged[23:0];
          O_BACKOFF: m_backoff[wc] = merged[9:0];
          O_LOOP_GAIN: m_loop[wc] = merged[15:0];
          O_GAIN: m_gain[wc] = merged[15:0];
          O_DC_SHIFT: m_dc[wc] = merged[3:0];
          O_LLR_SCALE: m_llr[wc] = merged[7:0];
          O_CNT_REFUSED: clear_counter[wc][0] = any;
          O_CNT_LATE: clear_counter[wc][1] = any;
          O_CNT_UNDERRUN: clear_counter[wc][2] = any;
          O_CNT_NO_CONTEXT: clear_counter[wc][3] = any;
          O_TRK_SLIPS: clear_counter[wc][4] = any;
          O_FFT_SAT: clear_counter[wc][5] = any;
          O_DESC_CFG0: m_st_cfg[wc] = merged[30:0];
          O_DESC_CFG1: m_st_pb[wc] = merged[1:0];
          O_DESC_RB0: m_st_rb[wc][31:0] = merged;
          O_DESC_RB0 + 4: m_st_rb[wc][63:32] = merged;
          O_DESC_RB0 + 8: m_st_rb[wc][95:64] = merged;
          O_DESC_RB0 + 12: m_st_rb[wc][99:96] = merged[3:0];
          O_DESC_PUSH: begin
            if (any) begin
              push_request[wc] = 1;
              push_ok[wc] = spec_legal(push_desc[wc], m_cp_ext[wc]) && (m_queue[wc].size() < 4);
              if (!push_ok[wc]) error = 1;
              if (!push_ok[wc] && m_queue[wc].size() == 4) cov_push_full_with_pop += m_req[wc];
            end
          end
          default: error = 1;
        endcase
      end else begin
        error = 1;
      end
    end

    // search results, a start discards those of the same cycle
    if (issue_start && (in.pss_done || in.sss_done || in.cand_valid)) cov_result_with_start++;
    if (issue_start && in.pss_done && in.pss_failed) cov_failed_with_start++;
    if (issue_start) begin
      m_pss_done = 0;
      m_overrun = 0;
      m_failed = 0;
      m_sss_done = 0;
      m_sss_found = 0;
      m_sss_cp = 0;
      m_sss_cell = 0;
      for (int i = 0; i < 8; i++) m_cand_valid[i] = 0;
    end else begin
      if (in.pss_done) begin
        m_pss_done = 1;
        if (in.pss_failed) m_failed = 1;
        irq_set[I_PSS_DONE] = 1;
      end
      if (in.sss_done) begin
        m_sss_done = 1;
        m_sss_found = in.sss_found;
        m_sss_cp = in.sss_cp;
        m_sss_cell = in.sss_cell;
        m_sss_time = in.sss_time;
        m_sss_metric = in.sss_metric;
        irq_set[I_SEARCH_DONE] = 1;
      end
      if (in.cand_valid) begin
        m_cand_valid[in.cand_idx]  = 1;
        m_cand_root[in.cand_idx]   = in.cand_root;
        m_cand_fhyp[in.cand_idx]   = in.cand_fhyp;
        m_cand_time[in.cand_idx]   = in.cand_time;
        m_cand_metric[in.cand_idx] = in.cand_metric;
      end
    end

    // a loss in the cycle of a start is counted, but OVERRUN stays clear
    if (issue_start && m_prev_loss) cov_loss_before_start++;
    if (issue_start && in.pss_overrun) cov_loss_with_start++;
    if (m_start && in.pss_overrun) cov_loss_after_start++;
    if (start_refused && in.pss_overrun) cov_loss_with_refused_start++;
    if (clear_overruns) m_search_overruns = 0;
    if (clear_overruns && in.pss_overrun) cov_overruns_clear_with_loss++;
    m_search_overruns = sat_add(m_search_overruns, in.pss_overrun);
    if (in.pss_overrun) begin
      irq_set[I_SEARCH_LOST] = 1;
      if (!issue_start) m_overrun = 1;
    end
    m_prev_loss = in.pss_overrun;
    m_start = issue_start;
    m_abort = issue_abort;

    // lanes
    if (|in.overflow) irq_set[I_OVERFLOW] = 1;
    for (int l = 0; l < LANES; l++) begin
      if (clear_lane[l]) m_overflows[l] = 0;
      m_overflows[l] = sat_add(m_overflows[l], in.overflow[l]);
      if (clear_lane[l] && in.overflow[l]) cov_lane_clear_with_overflow++;
    end

    // carriers
    if (m_req.sum() with (int'(item)) > 1) cov_both_requests++;
    for (int c = 0; c < NC; c++) begin
      int base = 8 + 8 * c;
      bit live = m_in_en[c] && !drain[c];
      int drops = 0;
      bit underrun = 0;
      bit matched = 0;
      bit hit = 0;
      bit no_context = 0;
      int granted = 0;
      bit was_idle = m_idle[c];
      bit idle_next = !m_in_en[c] && !in.busy[c] && !enable_write[c];

      if (push_request[c] && m_req[c]) cov_push_with_decision++;
      if (drain[c] && m_req[c]) cov_drain_with_decision++;
      if (in.free[c] && m_req[c]) cov_free_with_decision++;
      if (has_write && wc == c && m_req[c] && !drain[c] && !push_request[c])
        cov_write_with_decision++;

      // subframe decision on the request of the previous cycle
      if (m_req[c] && live) begin
        int i = 0;
        while (i < m_queue[c].size()) begin
          int d = (int'(m_req_sf[c]) - int'(m_queue[c][i][3:0]) + 10) % 10;
          if (d >= 1 && d <= 5) i++;
          else break;
        end
        drops = i;
        if (i == m_queue[c].size()) begin
          underrun = 1;
        end else if (m_queue[c][i][3:0] == m_req_sf[c]) begin
          matched = 1;
          no_context = 1;
          for (int j = 0; j < NCTX; j++) begin
            int k = (m_next_ctx[c] + j) % NCTX;
            if (!m_in_use[c][k] && no_context) begin
              no_context = 0;
              hit = 1;
              granted = k;
            end
          end
        end else begin
          cov_ahead++;
        end
      end
      if (drops > 0) cov_late_drops++;
      if (no_context) cov_no_context++;
      if (hit) cov_hits++;

      m_g_valid[c] = m_req[c];
      m_g_hit[c]   = hit;
      m_g_ctx[c]   = hit ? granted[1:0] : 2'd0;
      if (hit) m_ctx[c][granted] = m_queue[c][drops];
      for (int p = 0; p < drops + matched; p++) void'(m_queue[c].pop_front());

      // contexts, all free from the cycle the idle status is set
      if (idle_next) begin
        for (int k = 0; k < NCTX; k++) m_in_use[c][k] = 0;
        m_next_ctx[c] = 0;
      end else begin
        if (in.free[c] && !(hit && granted == in.free_ctx[c*2+:2]))
          m_in_use[c][in.free_ctx[c*2+:2]] = 0;
        if (hit) begin
          m_in_use[c][granted] = 1;
          m_next_ctx[c] = (granted + 1) % NCTX;
        end
      end

      // queue write and drain
      if (drain[c]) begin
        m_queue[c].delete();
      end else if (push_ok[c]) begin
        if (in.sf_req[c]) begin
          cov_push_with_req++;
          if (m_queue[c].size() == 0) cov_push_with_req_empty++;
        end
        m_queue[c].push_back(push_desc[c]);
      end

      // enables, epoch and idle
      if (has_write && wc == c && a - (A_CARRIER + 12'h200 * c) == O_CTRL && !error) begin
        model_read(a, in, current, dummy_error);
        merged = (current & ~mask) | (wdata & mask);
        m_in_en[c] = merged[0];
        m_rx_en[c] = merged[0] && merged[1];
      end
      if (drain[c]) m_epoch[c] = !m_epoch[c];
      m_idle[c] = idle_next;

      // counters, an event in the clearing cycle counts after the clear
      if (clear_counter[c][0]) m_cnt_refused[c] = 0;
      if (clear_counter[c][1]) m_cnt_late[c] = 0;
      if (clear_counter[c][2]) m_cnt_underrun[c] = 0;
      if (clear_counter[c][3]) m_cnt_noctx[c] = 0;
      if (clear_counter[c][4]) m_cnt_slips[c] = 0;
      if (clear_counter[c][5]) m_cnt_sat[c] = 0;
      if ((clear_counter[c][0] && push_request[c] && !push_ok[c]) ||
          (clear_counter[c][1] && drops > 0) || (clear_counter[c][2] && underrun) ||
          (clear_counter[c][4] && in.slip[c]) || (clear_counter[c][5] && in.sat[c]))
        cov_clear_with_event++;
      m_cnt_refused[c] = sat_add(m_cnt_refused[c], push_request[c] && !push_ok[c]);
      m_cnt_late[c] = sat_add(m_cnt_late[c], drops);
      m_cnt_underrun[c] = sat_add(m_cnt_underrun[c], underrun);
      m_cnt_noctx[c] = sat_add(m_cnt_noctx[c], no_context);
      m_cnt_slips[c] = sat_add(m_cnt_slips[c], in.slip[c]);
      m_cnt_sat[c] = sat_add(m_cnt_sat[c], in.sat[c]);

      // measurements
      if (in.crs_valid[c]) begin
        m_rsrp[c] = in.rsrp[c*32+:32];
        m_rssi[c] = in.rssi[c*32+:32];
      end
      if (in.eq_valid[c]) m_sinr[c] = in.sinr[c*32+:32];

      irq_set[base+I_UNDERRUN] = underrun;
      irq_set[base+I_LATE] = drops > 0;
      irq_set[base+I_REFUSED] = push_request[c] && !push_ok[c];
      irq_set[base+I_NO_CONTEXT] = no_context;
      irq_set[base+I_IDLE] = idle_next && !was_idle;

      m_req[c] = in.sf_req[c];
      m_req_sf[c] = in.sf_num[c*4+:4];
    end

    // interrupts
    if ((irq_clear & irq_set) != 0) cov_w1c_with_set++;
    m_irq_status = ((status_now & ~irq_clear) | irq_set) & irq_implemented();
    m_irq = |(status_now & enable_now);

    return error ? SLVERR : OKAY;
  endfunction

  // model driver
  inputs_t prev_in;
  bit prev_bvalid = 0;
  bit prev_bready = 0;
  bit prev_rvalid = 0;
  bit prev_rready = 0;
  bit [11:0] aw_queue[$];
  bit [35:0] w_queue[$];
  bit [11:0] ar_queue[$];
  int reads_checked = 0;
  int writes_checked = 0;

  function automatic inputs_t sample_inputs();
    inputs_t in;
    in.rst_n = rst_n;
    in.sf_req = trk_sf_req;
    in.sf_num = trk_sf_num;
    in.free = arb_ctx_free;
    in.free_ctx = arb_ctx_free_ctx;
    in.busy = unit_busy;
    in.peak = fe_fifo_peak;
    in.overflow = fe_overflow;
    in.count = trk_count;
    in.freq = trk_freq;
    in.timing = trk_timing;
    in.slip = trk_slip;
    in.sat = fft_sat;
    in.crs_valid = crs_meas_valid;
    in.rsrp = crs_meas_rsrp;
    in.rssi = crs_meas_rssi;
    in.eq_valid = eq_meas_valid;
    in.sinr = eq_meas_sinr;
    in.cand_valid = pss_cand_valid;
    in.cand_idx = pss_cand_idx;
    in.cand_root = pss_cand_root;
    in.cand_time = pss_cand_time;
    in.cand_fhyp = pss_cand_fhyp;
    in.cand_metric = pss_cand_metric;
    in.pss_done = pss_done;
    in.pss_busy = pss_busy;
    in.pss_overrun = pss_overrun;
    in.pss_failed = pss_failed;
    in.sss_done = sss_done;
    in.sss_found = sss_found;
    in.sss_cell = sss_cell_id;
    in.sss_time = sss_frame_time;
    in.sss_cp = sss_cp_ext;
    in.sss_metric = sss_metric;
    in.sss_busy = sss_busy;
    return in;
  endfunction

  function automatic void compare_outputs();
    bit ok = 1;
    string what = "";
    for (int c = 0; c < NC; c++) begin
      if (cfg_input_en[c] !== m_in_en[c]) begin
        ok   = 0;
        what = {what, " input_en"};
      end
      if (cfg_rx_en[c] !== m_rx_en[c]) begin
        ok   = 0;
        what = {what, " rx_en"};
      end
      if (cfg_epoch[c] !== m_epoch[c]) begin
        ok   = 0;
        what = {what, " epoch"};
      end
      if (cfg_cell_id[c*9+:9] !== m_cell[c]) begin
        ok   = 0;
        what = {what, " cell_id"};
      end
      if (cfg_cp_ext[c] !== m_cp_ext[c]) begin
        ok   = 0;
        what = {what, " cp_ext"};
      end
      if (cfg_tdd[c] !== m_tdd[c]) begin
        ok   = 0;
        what = {what, " tdd"};
      end
      if (cfg_bw[c*3+:3] !== m_bw[c]) begin
        ok   = 0;
        what = {what, " bw"};
      end
      if (cfg_frame_offset[c*19+:19] !== m_offset[c]) begin
        ok   = 0;
        what = {what, " offset"};
      end
      if (cfg_freq_init[c*24+:24] !== m_freq[c]) begin
        ok   = 0;
        what = {what, " freq"};
      end
      if (cfg_backoff[c*10+:10] !== m_backoff[c]) begin
        ok   = 0;
        what = {what, " backoff"};
      end
      if ({cfg_time_gain_i[c*4+:4], cfg_time_gain_p[c*4+:4], cfg_freq_gain_i[c*4+:4],
           cfg_freq_gain_p[c*4+:4]} !== m_loop[c]) begin
        ok   = 0;
        what = {what, " loop_gain"};
      end
      if (cfg_gain[c*16+:16] !== m_gain[c]) begin
        ok   = 0;
        what = {what, " gain"};
      end
      if (cfg_dc_shift[c*4+:4] !== m_dc[c]) begin
        ok   = 0;
        what = {what, " dc_shift"};
      end
      if (cfg_llr_scale[c*8+:8] !== m_llr[c]) begin
        ok   = 0;
        what = {what, " llr_scale"};
      end
      if (ctx_grant_valid[c] !== m_g_valid[c]) begin
        ok   = 0;
        what = {what, " grant_valid"};
      end
      if (ctx_grant_hit[c] !== m_g_hit[c]) begin
        ok   = 0;
        what = {what, " grant_hit"};
      end
      if (m_g_hit[c] && ctx_grant_ctx[c*2+:2] !== m_g_ctx[c]) begin
        ok   = 0;
        what = {what, " grant_ctx"};
      end
      for (int k = 0; k < NCTX; k++) begin
        if (ctx_table[(c*NCTX+k)*CW+:CW] !== m_ctx[c][k]) begin
          ok   = 0;
          what = {what, $sformatf(" ctx_table[%0d][%0d]", c, k)};
        end
      end
    end
    if (cfg_search_start !== m_start) begin
      ok   = 0;
      what = {what, " search_start"};
    end
    if (cfg_search_abort !== m_abort) begin
      ok   = 0;
      what = {what, " search_abort"};
    end
    if (cfg_search_carrier !== m_s_carrier) begin
      ok   = 0;
      what = {what, " search_carrier"};
    end
    if (cfg_search_halfframes !== m_s_halfframes) begin
      ok   = 0;
      what = {what, " halfframes"};
    end
    if (cfg_search_thresh !== m_s_thresh) begin
      ok   = 0;
      what = {what, " thresh"};
    end
    if (irq !== (rst_n && m_irq)) begin
      ok   = 0;
      what = {what, " irq"};
    end
    check(ok, {"outputs differ from the model:", what});
  endfunction

  always @(negedge clk) begin : model_driver
    inputs_t now_in;
    bit new_b;
    bit new_r;
    bit has_write;
    bit [11:0] waddr;
    bit [35:0] wword;
    bit [31:0] expect_data;
    bit expect_error;
    bit [1:0] expect_resp;
    bit read_now;
    bit [11:0] read_addr;
    has_write = 0;
    read_now = 0;
    read_addr = 0;
    waddr = 0;
    wword = 0;
    now_in = sample_inputs();

    new_b = s_axil_bvalid && (!prev_bvalid || prev_bready);
    new_r = s_axil_rvalid && (!prev_rvalid || prev_rready);

    if (!prev_in.rst_n) begin
      model_reset();
      model_valid = 1;
      aw_queue.delete();
      w_queue.delete();
      ar_queue.delete();
    end else if (model_valid) begin
      // read executed in the previous cycle
      if (new_r) begin
        if (ar_queue.size() == 0) begin
          check(0, "read response without a request");
        end else begin
          bit [11:0] raddr;
          raddr = ar_queue.pop_front();
          read_now = 1;
          read_addr = raddr;
          model_read(raddr, prev_in, expect_data, expect_error);
          check(s_axil_rresp === (expect_error ? SLVERR : OKAY) && s_axil_rdata === expect_data,
                $sformatf(
                "read 0x%03h: got %08h/%0d, model %08h/%0d",
                raddr,
                s_axil_rdata,
                s_axil_rresp,
                expect_data,
                expect_error ? 2 : 0
                ));
          reads_checked++;
        end
      end
      if (new_b) begin
        if (aw_queue.size() == 0 || w_queue.size() == 0) begin
          check(0, "write response without a request");
        end else begin
          has_write = 1;
          waddr = aw_queue.pop_front();
          wword = w_queue.pop_front();
          if (read_now && read_addr[11:2] == waddr[11:2]) cov_read_with_write++;
        end
      end
      expect_resp = model_step(prev_in, has_write, waddr, wword[31:0], wword[35:32]);
      if (has_write) begin
        check(s_axil_bresp === expect_resp, $sformatf(
              "write 0x%03h data %08h strb %h: got resp %0d, model %0d",
              waddr,
              wword[31:0],
              wword[35:32],
              s_axil_bresp,
              expect_resp
              ));
        writes_checked++;
      end
      // a write executed just before reset has its response cut off, so the
      // outputs of the first reset cycle are not compared
      if (rst_n) compare_outputs();
    end

    // requests accepted in this cycle
    if (rst_n) begin
      if (s_axil_awvalid && s_axil_awready) aw_queue.push_back(s_axil_awaddr);
      if (s_axil_wvalid && s_axil_wready) w_queue.push_back({s_axil_wstrb, s_axil_wdata});
      if (s_axil_arvalid && s_axil_arready) ar_queue.push_back(s_axil_araddr);
    end else begin
      aw_queue.delete();
      w_queue.delete();
      ar_queue.delete();
    end

    prev_in = now_in;
    prev_bvalid = s_axil_bvalid;
    prev_bready = s_axil_bready;
    prev_rvalid = s_axil_rvalid;
    prev_rready = s_axil_rready;
  end

  // ready outputs are low in reset and in the first cycle after it
  bit rst_n_prev = 0;
  always @(negedge clk) begin
    if (!rst_n || !rst_n_prev) begin
      check(
          !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid,
          "a ready or valid output is high in or just after reset");
    end
    rst_n_prev <= rst_n;
  end

  // AXI4-Lite master
  int b_wait_max = 3;
  int r_wait_max = 3;
  int order_mode = -1;

  task automatic axi_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, output bit [1:0] resp,
                           input int mode = -1, input int b_wait = -1);
    int aw_delay;
    int w_delay;
    int n = 0;
    bit aw_on = 0, w_on = 0, aw_done = 0, w_done = 0, aw_acc = 0, w_acc = 0;
    int waited = 0;
    if (mode < 0) mode = (order_mode >= 0) ? order_mode : $urandom_range(0, 2);
    if (b_wait < 0) b_wait = $urandom_range(0, b_wait_max);
    aw_delay = (mode == 2) ? $urandom_range(1, 3) : 0;
    w_delay  = (mode == 1) ? $urandom_range(1, 3) : 0;
    forever begin
      @(posedge clk);
      if (aw_acc) begin
        s_axil_awvalid <= 0;
        aw_on   = 0;
        aw_done = 1;
        aw_acc  = 0;
      end
      if (w_acc) begin
        s_axil_wvalid <= 0;
        w_on   = 0;
        w_done = 1;
        w_acc  = 0;
      end
      if (aw_done && w_done) break;
      if (!aw_done && !aw_on && n >= aw_delay) begin
        s_axil_awvalid <= 1;
        s_axil_awaddr  <= addr;
        aw_on = 1;
      end
      if (!w_done && !w_on && n >= w_delay) begin
        s_axil_wvalid <= 1;
        s_axil_wdata  <= data;
        s_axil_wstrb  <= strb;
        w_on = 1;
      end
      n++;
      @(negedge clk);
      aw_acc = aw_on && s_axil_awready;
      w_acc  = w_on && s_axil_wready;
    end
    forever begin
      if (waited >= b_wait) s_axil_bready <= 1;
      @(negedge clk);
      if (s_axil_bvalid && s_axil_bready) begin
        resp = s_axil_bresp;
        break;
      end
      if (s_axil_bvalid) waited++;
      @(posedge clk);
    end
    @(posedge clk);
    s_axil_bready <= 0;
  endtask

  task automatic axi_read(bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp,
                          input int r_wait = -1);
    int waited = 0;
    if (r_wait < 0) r_wait = $urandom_range(0, r_wait_max);
    @(posedge clk);
    s_axil_arvalid <= 1;
    s_axil_araddr  <= addr;
    do @(negedge clk); while (!s_axil_arready);
    @(posedge clk);
    s_axil_arvalid <= 0;
    forever begin
      if (waited >= r_wait) s_axil_rready <= 1;
      @(negedge clk);
      if (s_axil_rvalid && s_axil_rready) begin
        data = s_axil_rdata;
        resp = s_axil_rresp;
        break;
      end
      if (s_axil_rvalid) waited++;
      @(posedge clk);
    end
    @(posedge clk);
    s_axil_rready <= 0;
  endtask

  task automatic wr(bit [11:0] addr, bit [31:0] data, bit [1:0] expect_resp = OKAY,
                    string what = "");
    bit [1:0] resp;
    axi_write(addr, data, 4'hF, resp);
    check(resp == expect_resp, $sformatf(
          "%s: write 0x%03h = %08h answered %0d, expected %0d", what, addr, data, resp, expect_resp
          ));
  endtask

  task automatic rd(bit [11:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    axi_read(addr, data, resp);
  endtask

  task automatic rd_expect(bit [11:0] addr, bit [31:0] expect_data, bit [31:0] mask = 32'hFFFFFFFF,
                           string what = "");
    bit [31:0] data;
    bit [ 1:0] resp;
    axi_read(addr, data, resp);
    check(resp == OKAY && (data & mask) == (expect_data & mask), $sformatf(
          "%s: read 0x%03h = %08h/%0d, expected %08h under mask %08h",
          what,
          addr,
          data,
          resp,
          expect_data,
          mask
          ));
  endtask

  function automatic bit [11:0] creg(int c, bit [11:0] offset);
    return A_CARRIER + 12'h200 * c + offset;
  endfunction

  task automatic axi_idle();
    s_axil_awvalid <= 0;
    s_axil_wvalid  <= 0;
    s_axil_bready  <= 0;
    s_axil_arvalid <= 0;
    s_axil_rready  <= 0;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic apply_reset(int cycles = 4);
    @(posedge clk);
    rst_n <= 0;
    axi_idle();
    repeat (cycles) @(posedge clk);
    rst_n <= 1;
  endtask

  // environment
  bit free_enable = 0;
  int free_percent = 40;
  bit busy_random = 0;
  bit noise_enable = 0;

  task automatic sf_request(int c, int sf);
    @(posedge clk);
    trk_sf_req[c] <= 1;
    trk_sf_num[c*4+:4] <= sf[3:0];
    @(posedge clk);
    trk_sf_req[c] <= 0;
  endtask

  task automatic free_context(int c, int k);
    @(posedge clk);
    arb_ctx_free[c] <= 1;
    arb_ctx_free_ctx[c*2+:2] <= k[1:0];
    @(posedge clk);
    arb_ctx_free[c] <= 0;
  endtask

  // context returns from the pipeline, only for contexts in use
  bit free_enable_prev = 0;
  always @(posedge clk) begin
    free_enable_prev <= free_enable;
    if (!free_enable && free_enable_prev) arb_ctx_free <= '0;
    if (free_enable) begin
      for (int c = 0; c < NC; c++) begin
        int k;
        bit go;
        k = $urandom_range(0, NCTX - 1);
        // the model has not yet seen a free driven in the previous cycle
        go = ($urandom_range(0, 99) < free_percent) && m_in_use[c][k] && !m_idle[c] &&
            !arb_ctx_free[c];
        arb_ctx_free[c] <= go;
        arb_ctx_free_ctx[c*2+:2] <= k[1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (busy_random) begin
      for (int c = 0; c < NC; c++) if ($urandom_range(0, 19) == 0) unit_busy[c] <= ~unit_busy[c];
    end
  end

  // status inputs that change all the time
  bit noise_enable_prev = 0;
  always @(posedge clk) begin
    noise_enable_prev <= noise_enable;
    if (noise_enable) begin
      for (int l = 0; l < LANES; l++) begin
        fe_fifo_peak[l*6+:6] <= $urandom;
        fe_overflow[l] <= ($urandom_range(0, 49) == 0);
      end
      for (int c = 0; c < NC; c++) begin
        trk_count[c*29+:29] <= $urandom;
        trk_freq[c*24+:24] <= $urandom;
        trk_timing[c*16+:16] <= $urandom;
        trk_slip[c] <= ($urandom_range(0, 49) == 0);
        fft_sat[c] <= ($urandom_range(0, 49) == 0);
        crs_meas_valid[c] <= ($urandom_range(0, 29) == 0);
        crs_meas_rsrp[c*32+:32] <= $urandom;
        crs_meas_rssi[c*32+:32] <= $urandom;
        eq_meas_valid[c] <= ($urandom_range(0, 29) == 0);
        eq_meas_sinr[c*32+:32] <= $urandom;
      end
    end else if (noise_enable_prev) begin
      fe_overflow <= '0;
      trk_slip <= '0;
      fft_sat <= '0;
      crs_meas_valid <= '0;
      eq_meas_valid <= '0;
    end
  end

  // descriptors
  function automatic bit [30:0] desc_cfg(int sf, int nsym = 14, int bw = 5, int ports = 1,
                                         int cfi = 2, int scheme = 1, int layers = 1, int mod0 = 0,
                                         int mod1 = 0, int pmi = 0, int pa = 4);
    bit [30:0] d = 0;
    d[3:0]   = sf;
    d[7:4]   = nsym;
    d[10:8]  = bw;
    d[12:11] = ports;
    d[15:13] = cfi;
    d[17:16] = scheme;
    d[19:18] = layers - 1;
    d[21:20] = mod0;
    d[23:22] = mod1;
    d[27:24] = pmi;
    d[30:28] = pa;
    return d;
  endfunction

  task automatic stage_rb(int c, bit [99:0] rb);
    wr(creg(c, O_DESC_RB0), rb[31:0]);
    wr(creg(c, O_DESC_RB0 + 4), rb[63:32]);
    wr(creg(c, O_DESC_RB0 + 8), rb[95:64]);
    wr(creg(c, O_DESC_RB0 + 12), {28'd0, rb[99:96]});
  endtask

  task automatic push(int c, bit [30:0] cfg, bit [1:0] expect_resp = OKAY, string what = "push");
    wr(creg(c, O_DESC_CFG0), {1'b0, cfg});
    wr(creg(c, O_DESC_PUSH), 32'h1, expect_resp, what);
  endtask

  task automatic enable_carrier(int c, bit rx = 1);
    wr(creg(c, O_CTRL), {30'd0, rx, 1'b1}, OKAY, "enable");
  endtask

  task automatic drain_carrier(int c);
    int guard = 0;
    wr(creg(c, O_CTRL), 32'h0, OKAY, "drain");
    while (!m_idle[c] && guard < 200) begin
      @(posedge clk);
      guard++;
    end
    wait_cycles(2);
  endtask

  // grant observed for carrier c after a request
  task automatic request_and_grant(int c, int sf, output bit hit, output int ctx);
    fork
      sf_request(c, sf);
    join_none
    repeat (3) @(posedge clk);
    @(negedge clk);
    hit = ctx_grant_hit[c];
    ctx = ctx_grant_ctx[c*2+:2];
    check(ctx_grant_valid[c], $sformatf("grant for carrier %0d subframe %0d", c, sf));
  endtask

  // tests
  bit [31:0] rdata;
  bit [ 1:0] resp;

  task automatic test_reset_values();
    $display("test: reset values");
    rd_expect(A_BUILD, (ML << 8) | (NA << 4) | NC, 32'hFFFFFFFF, "BUILD");
    rd_expect(A_SEARCH_CFG, 32'h00000400, 32'hFFFFFFFF, "SEARCH_CFG reset");
    rd_expect(A_IRQ_STATUS, 0, 32'hFFFFFFFF, "IRQ_STATUS reset");
    for (int c = 0; c < NC; c++) begin
      rd_expect(creg(c, O_STATUS), 32'h00000001, 32'hFFFFFFFF, "STATUS reset");
      rd_expect(creg(c, O_CELL_CFG), 32'h00050000, 32'hFFFFFFFF, "CELL_CFG reset");
      rd_expect(creg(c, O_CTRL), 0, 32'hFFFFFFFF, "CTRL reset");
    end
    // every address of the map, checked against the model
    for (int a = 0; a < 12'h800 + 16; a += 4) begin
      rd(a[11:0], rdata);
    end
  endtask

  task automatic test_register_rw();
    bit [11:0] rw_offsets[] = '{
        O_CELL_CFG,
        O_FRAME_OFFSET,
        O_FREQ_INIT,
        O_BACKOFF,
        O_LOOP_GAIN,
        O_GAIN,
        O_DC_SHIFT,
        O_LLR_SCALE,
        O_DESC_CFG0,
        O_DESC_CFG1,
        O_DESC_RB0,
        O_DESC_RB0 + 4,
        O_DESC_RB0 + 8,
        O_DESC_RB0 + 12
    };
    $display("test: register read and write");
    for (int c = 0; c < NC; c++) begin
      foreach (rw_offsets[i]) begin
        repeat (4) begin
          bit [31:0] value = $urandom;
          if (rw_offsets[i] == O_CELL_CFG)
            value = (value & 32'hFFF8_FE00) | $urandom_range(0, 503) | ($urandom_range(0, 5) << 16);
          if (rw_offsets[i] == O_FRAME_OFFSET)
            value = $urandom_range(0, 307199) | (value & 32'hFFF8_0000);
          wr(creg(c, rw_offsets[i]), value);
          rd(creg(c, rw_offsets[i]), rdata);
        end
      end
      // explicit field widths
      wr(creg(c, O_LOOP_GAIN), 32'hFFFFFFFF);
      rd_expect(creg(c, O_LOOP_GAIN), 32'h0000FFFF, 32'hFFFFFFFF, "LOOP_GAIN width");
      wr(creg(c, O_FREQ_INIT), 32'hFFFFFFFF);
      rd_expect(creg(c, O_FREQ_INIT), 32'h00FFFFFF, 32'hFFFFFFFF, "FREQ_INIT width");
      wr(creg(c, O_BACKOFF), 32'hFFFFFFFF);
      rd_expect(creg(c, O_BACKOFF), 32'h000003FF, 32'hFFFFFFFF, "BACKOFF width");
      wr(creg(c, O_DESC_RB0 + 12), 32'hFFFFFFFF);
      rd_expect(creg(c, O_DESC_RB0 + 12), 32'h0000000F, 32'hFFFFFFFF, "DESC_RB3 width");
      wr(creg(c, O_DESC_CFG0), 32'hFFFFFFFF);
      rd_expect(creg(c, O_DESC_CFG0), 32'h7FFFFFFF, 32'hFFFFFFFF, "DESC_CFG0 width");
      // refused values
      wr(creg(c, O_CELL_CFG), 32'h00030000 | 504, SLVERR, "cell ID 504");
      wr(creg(c, O_CELL_CFG), 32'h00060000 | 17, SLVERR, "bandwidth 6");
      wr(creg(c, O_CELL_CFG), 32'h00053000 | 503, OKAY, "cell ID 503");
      rd_expect(creg(c, O_CELL_CFG), 32'h000531F7, 32'hFFFFFFFF, "CELL_CFG");
      wr(creg(c, O_FRAME_OFFSET), 307200, SLVERR, "frame offset 307200");
      wr(creg(c, O_FRAME_OFFSET), 307199, OKAY, "frame offset 307199");
      rd_expect(creg(c, O_FRAME_OFFSET), 307199, 32'hFFFFFFFF, "FRAME_OFFSET");
      wr(creg(c, O_CELL_CFG), 32'h00050000);
      // read-only registers
      wr(creg(c, O_STATUS), 0, SLVERR, "STATUS is read only");
      wr(creg(c, O_TRK_COUNT), 0, SLVERR, "TRK_COUNT is read only");
      wr(creg(c, O_TRK_FREQ), 0, SLVERR, "TRK_FREQ is read only");
      wr(creg(c, O_TRK_TIMING), 0, SLVERR, "TRK_TIMING is read only");
      wr(creg(c, O_MEAS_RSRP), 0, SLVERR, "MEAS_RSRP is read only");
      wr(creg(c, O_MEAS_RSSI), 0, SLVERR, "MEAS_RSSI is read only");
      wr(creg(c, O_MEAS_SINR), 0, SLVERR, "MEAS_SINR is read only");
      rd_expect(creg(c, O_DESC_PUSH), 0, 32'hFFFFFFFF, "DESC_PUSH reads 0");
    end
    wr(A_BUILD, 0, SLVERR, "BUILD is read only");
    wr(A_IRQ_PENDING, 0, SLVERR, "IRQ_PENDING is read only");
    wr(A_SEARCH_STATUS, 0, SLVERR, "SEARCH_STATUS is read only");
    wr(A_SSS_RESULT, 0, SLVERR, "SSS_RESULT is read only");
    wr(A_CAND + 4, 0, SLVERR, "CAND_TIME is read only");
    wr(A_SEARCH_CFG, 32'h00FF0F00 | (NC - 1), OKAY, "SEARCH_CFG");
    rd_expect(A_SEARCH_CFG, 32'h00FF0F00 | (NC - 1), 32'hFFFFFFFF, "SEARCH_CFG");
    wr(A_SEARCH_CFG, 32'h00000000, SLVERR, "SEARCH_CFG with 0 half-frames");
    if (NC == 1) wr(A_SEARCH_CFG, 32'h00000401, SLVERR, "SEARCH_CFG carrier 1 in the small build");
    wr(A_SEARCH_CFG, 32'h00000400);
  endtask

  task automatic test_strobes();
    $display("test: byte strobes");
    for (int c = 0; c < NC; c++) begin
      wr(creg(c, O_GAIN), 32'h0000_1234);
      axi_write(creg(c, O_GAIN), 32'hFFFF_ABCD, 4'b0010, resp);
      check(resp == OKAY, "partial GAIN write");
      rd_expect(creg(c, O_GAIN), 32'h0000_AB34, 32'hFFFFFFFF, "GAIN after byte 1 write");
      axi_write(creg(c, O_GAIN), 32'hFFFF_FFFF, 4'b0000, resp);
      check(resp == OKAY, "GAIN write without strobes");
      rd_expect(creg(c, O_GAIN), 32'h0000_AB34, 32'hFFFFFFFF, "GAIN after empty strobes");
      // merged value checked against the cell ID limit
      wr(creg(c, O_CELL_CFG), 32'h0005_0100);
      axi_write(creg(c, O_CELL_CFG), 32'h0000_00FF, 4'b0001, resp);
      check(resp == SLVERR, "merged cell ID 511 refused");
      axi_write(creg(c, O_CELL_CFG), 32'h0000_00F7, 4'b0001, resp);
      check(resp == OKAY, "merged cell ID 503 accepted");
      rd_expect(creg(c, O_CELL_CFG), 32'h0005_01F7, 32'hFFFFFFFF, "CELL_CFG merged");
      wr(creg(c, O_CELL_CFG), 32'h0005_0000);
      // push without strobes does nothing
      axi_write(creg(c, O_DESC_PUSH), 32'h1, 4'b0000, resp);
      check(resp == OKAY, "push without strobes");
      rd_expect(creg(c, O_STATUS), 0, 32'h70, "queue still empty");
      // random strobes on every read-write register
      repeat (20) begin
        bit [11:0] offsets[] = '{
            O_FREQ_INIT,
            O_BACKOFF,
            O_LOOP_GAIN,
            O_GAIN,
            O_LLR_SCALE,
            O_DESC_CFG0,
            O_DESC_RB0,
            O_FRAME_OFFSET,
            O_CELL_CFG
        };
        axi_write(creg(c, offsets[$urandom_range(0, offsets.size()-1)]), $urandom, 4'($urandom),
                  resp);
      end
    end
    axi_write(A_IRQ_ENABLE, 32'hFFFFFFFF, 4'b0010, resp);
    rd_expect(A_IRQ_ENABLE, 32'h00001F00, 32'hFFFFFFFF, "IRQ_ENABLE byte 1");
    wr(A_IRQ_ENABLE, 0);
  endtask

  task automatic test_unmapped();
    bit [11:0] holes[$] = '{
        12'h02C,
        12'h030,
        12'h07C,
        12'h08C,
        12'h0FC,
        12'h3FC,
        12'h800,
        12'hA00,
        12'hFFC,
        12'h428,
        12'h43C,
        12'h070 + 12'h400,
        12'h09C + 12'h400,
        12'h5FC
    };
    $display("test: unmapped addresses");
    holes.push_back(A_LANE + 4 * LANES);
    if (NC == 1) begin
      holes.push_back(12'h600);
      holes.push_back(12'h604);
    end
    foreach (holes[i]) begin
      axi_read(holes[i], rdata, resp);
      check(resp == SLVERR && rdata == 0, $sformatf("unmapped read 0x%03h", holes[i]));
      axi_write(holes[i], 32'hFFFFFFFF, 4'hF, resp);
      check(resp == SLVERR, $sformatf("unmapped write 0x%03h", holes[i]));
    end
    // low address bits are ignored
    wr(creg(0, O_GAIN) + 2, 32'h0000_5A5A);
    rd_expect(creg(0, O_GAIN) + 1, 32'h0000_5A5A, 32'hFFFFFFFF, "unaligned address");
  endtask

  task automatic test_axi_orders();
    $display("test: channel orders and backpressure");
    for (int mode = 0; mode < 3; mode++) begin
      for (int bw = 0; bw < 5; bw++) begin
        bit [31:0] value = $urandom;
        axi_write(creg(0, O_LLR_SCALE), value, 4'hF, resp, mode, bw);
        check(resp == OKAY, $sformatf("write in order mode %0d", mode));
        axi_read(creg(0, O_LLR_SCALE), rdata, resp, bw);
        check(resp == OKAY && rdata == (value & 32'hFF), $sformatf("read back in mode %0d", mode));
      end
    end
    // reads and writes at the same time
    fork
      repeat (40) axi_write(creg(0, O_GAIN), $urandom, 4'hF, resp);
      repeat (40) axi_read(creg(0, O_GAIN), rdata, resp);
    join
  endtask

  // a descriptor and its verdict; declared here, because Verilator takes no typedef inside a task
  typedef struct {
    bit [30:0] cfg;
    bit [99:0] rb;
    bit cp_ext;
    bit legal;
    string name;
  } case_t;

  task automatic test_validation();
    case_t cases[$];
    bit [99:0] full = {100{1'b1}};
    bit [99:0] none = 0;
    $display("test: descriptor validation");
    cases.push_back('{desc_cfg(3), full, 0, 1, "transmit diversity, 2 ports, full band"});
    cases.push_back('{desc_cfg(9), none, 0, 1, "subframe 9, empty bitmap"});
    cases.push_back('{desc_cfg(10), none, 0, 0, "subframe 10"});
    cases.push_back('{desc_cfg(15), none, 0, 0, "subframe 15"});
    cases.push_back('{desc_cfg(1, 13), none, 0, 0, "13 symbols"});
    cases.push_back('{desc_cfg(1, 5), none, 0, 0, "5 symbols, normal CP"});
    cases.push_back('{desc_cfg(1, 5), none, 1, 1, "5 symbols, extended CP"});
    cases.push_back('{desc_cfg(1, 14), none, 1, 0, "14 symbols, extended CP"});
    cases.push_back('{desc_cfg(1, 12), none, 1, 1, "12 symbols, extended CP"});
    cases.push_back('{desc_cfg(1, 11), none, 1, 0, "11 symbols, extended CP"});
    cases.push_back('{desc_cfg(1, 3, 5, 1, 2), none, 0, 1, "DwPTS of 3 symbols"});
    cases.push_back('{desc_cfg(1, 0), none, 0, 0, "0 symbols"});
    cases.push_back('{desc_cfg(1, 14, 6), none, 0, 0, "bandwidth 6"});
    cases.push_back('{desc_cfg(1, 14, 7), none, 0, 0, "bandwidth 7"});
    cases.push_back('{desc_cfg(1, 14, 5, 3), none, 0, 0, "ports code 3"});
    cases.push_back('{desc_cfg(1, 14, 5, 1, 0), none, 0, 0, "CFI 0"});
    cases.push_back('{desc_cfg(1, 14, 5, 1, 4), none, 0, 1, "CFI 4"});
    cases.push_back('{desc_cfg(1, 14, 5, 1, 5), none, 0, 0, "CFI 5"});
    cases.push_back('{desc_cfg(1, 3, 5, 1, 3), none, 0, 0, "CFI 3 with 3 symbols"});
    cases.push_back('{desc_cfg(1, 14, 0), 100'h3F, 0, 1, "1.4 MHz, RBs 0 to 5"});
    cases.push_back('{desc_cfg(1, 14, 0), 100'h40, 0, 0, "1.4 MHz, RB 6"});
    cases.push_back('{desc_cfg(1, 14, 1), 100'h4000, 0, 1, "3 MHz, RB 14"});
    cases.push_back('{desc_cfg(1, 14, 1), 100'h8000, 0, 0, "3 MHz, RB 15"});
    cases.push_back('{desc_cfg(1, 14, 2), 100'h1 << 24, 0, 1, "5 MHz, RB 24"});
    cases.push_back('{desc_cfg(1, 14, 2), 100'h1 << 25, 0, 0, "5 MHz, RB 25"});
    cases.push_back('{desc_cfg(1, 14, 3), 100'h1 << 49, 0, 1, "10 MHz, RB 49"});
    cases.push_back('{desc_cfg(1, 14, 3), 100'h1 << 50, 0, 0, "10 MHz, RB 50"});
    cases.push_back('{desc_cfg(1, 14, 4), 100'h1 << 74, 0, 1, "15 MHz, RB 74"});
    cases.push_back('{desc_cfg(1, 14, 4), 100'h1 << 75, 0, 0, "15 MHz, RB 75"});
    cases.push_back('{desc_cfg(1, 14, 5), 100'h1 << 99, 0, 1, "20 MHz, RB 99"});
    cases.push_back('{desc_cfg(1, 14, 5, 0, 2, 0, 1), full, 0, 1, "single port"});
    cases.push_back('{desc_cfg(1, 14, 5, 1, 2, 0, 1), full, 0, 0, "single port scheme, 2 ports"});
    cases.push_back('{desc_cfg(1, 14, 5, 0, 2, 0, 2), full, 0, 0, "single port, 2 layers"});
    cases.push_back('{desc_cfg(1, 14, 5, 0, 2, 0, 1, 3, 1), full, 0, 0, "single port, MOD1 set"});
    cases.push_back('{desc_cfg(1, 14, 5, 0, 2, 1, 1), full, 0, 0, "transmit diversity, 1 port"});
    cases.push_back('{desc_cfg(1, 14, 5, 2, 2, 1, 1), full, 0, 1, "transmit diversity, 4 ports"});
    cases.push_back('{desc_cfg(1, 14, 5, 1, 2, 1, 2), full, 0, 0, "transmit diversity, 2 layers"});
    cases.push_back('{desc_cfg(1, 14, 5, 1, 2, 1, 1, 0, 0, 1), full, 0, 0,
                    "transmit diversity, PMI 1"});
    cases.push_back('{desc_cfg(1, 14, 5, 1, 2, 2, 1, 0, 0, 3), full, 0, 1,
                    "CLSM 2 ports 1 layer PMI 3"});
    cases.push_back('{desc_cfg(1, 14, 5, 1, 2, 2, 1, 0, 0, 4), full, 0, 0,
                    "CLSM 2 ports 1 layer PMI 4"});
    cases.push_back('{desc_cfg(1, 14, 5, 1, 2, 2, 1, 0, 2, 0), full, 0, 0, "CLSM 1 layer, MOD1 set"
                    });
    cases.push_back('{desc_cfg(1, 14, 5, 1, 2, 2, 2, 3, 3, 1), full, 0, 1,
                    "CLSM 2 ports 2 layers PMI 1"});
    cases.push_back('{desc_cfg(1, 14, 5, 1, 2, 2, 2, 0, 0, 2), full, 0, 0,
                    "CLSM 2 ports 2 layers PMI 2"});
    cases.push_back('{desc_cfg(1, 14, 5, 1, 2, 2, 3), full, 0, 0, "CLSM 2 ports 3 layers"});
    cases.push_back('{desc_cfg(1, 14, 5, 0, 2, 2, 1), full, 0, 0, "CLSM 1 port"});
    cases.push_back('{desc_cfg(1, 14, 5, 2, 2, 2, 1, 0, 0, 15), full, 0, 1,
                    "CLSM 4 ports 1 layer PMI 15"});
    cases.push_back('{desc_cfg(1, 14, 5, 2, 2, 2, 2, 1, 2, 9), full, 0, 1, "CLSM 4 ports 2 layers"
                    });
    cases.push_back('{desc_cfg(1, 14, 5, 2, 2, 2, 3, 1, 2, 9), full, 0, ML >= 3,
                    "CLSM 4 ports 3 layers"});
    cases.push_back('{desc_cfg(1, 14, 5, 2, 2, 2, 4, 3, 3, 15), full, 0, ML >= 4,
                    "CLSM 4 ports 4 layers"});
    cases.push_back('{desc_cfg(1, 14, 5, 1, 2, 3, 2, 2, 2), full, 0, 1, "OLSM 2 ports 2 layers"});
    cases.push_back('{desc_cfg(1, 14, 5, 1, 2, 3, 1), full, 0, 0, "OLSM 2 ports 1 layer"});
    cases.push_back('{desc_cfg(1, 14, 5, 1, 2, 3, 2, 0, 0, 1), full, 0, 0, "OLSM PMI 1"});
    cases.push_back('{desc_cfg(1, 14, 5, 2, 2, 3, 3), full, 0, ML >= 3, "OLSM 4 ports 3 layers"});
    cases.push_back('{desc_cfg(1, 14, 5, 2, 2, 3, 4), full, 0, ML >= 4, "OLSM 4 ports 4 layers"});
    cases.push_back('{desc_cfg(1, 14, 5, 0, 2, 3, 2), full, 0, 0, "OLSM 1 port"});
    cases.push_back('{desc_cfg(1, 14, 5, 1, 2, 1, 1, 3, 0, 0, 7), full, 0, 1, "256QAM, P_A code 7"
                    });

    for (int c = 0; c < NC; c++) begin
      foreach (cases[i]) begin
        int refused_before = m_cnt_refused[c];
        if (m_queue[c].size() == 4) begin
          enable_carrier(c, 0);
          drain_carrier(c);
        end
        wr(creg(c, O_CELL_CFG), 32'h0005_0000 | (cases[i].cp_ext << 12));
        stage_rb(c, cases[i].rb);
        wr(creg(c, O_DESC_CFG1), $urandom_range(0, 3));
        push(c, cases[i].cfg, cases[i].legal ? OKAY : SLVERR, cases[i].name);
        rd_expect(creg(c, O_CNT_REFUSED), refused_before + !cases[i].legal, 32'hFFFF, {
                  "refused count after ", cases[i].name});
      end
      // random descriptors against the model
      repeat (150) begin
        bit [99:0] rb;
        if (m_queue[c].size() == 4) begin
          enable_carrier(c, 0);
          drain_carrier(c);
        end
        for (int w = 0; w < 4; w++) rb[w*32+:32] = (w == 3) ? ($urandom & 32'hF) : $urandom;
        if ($urandom_range(0, 1)) rb = rb & ((100'h1 << (6 * $urandom_range(1, 16))) - 1);
        wr(creg(c, O_CELL_CFG), 32'h0005_0000 | ($urandom_range(0, 1) << 12));
        stage_rb(c, rb);
        wr(creg(c, O_DESC_CFG0), $urandom & 32'h7FFF_FFFF);
        axi_write(creg(c, O_DESC_PUSH), 32'h1, 4'hF, resp);
      end
      enable_carrier(c, 0);
      drain_carrier(c);
      wr(creg(c, O_CELL_CFG), 32'h0005_0000);
      wr(creg(c, O_CNT_REFUSED), 0);
    end
    wr(A_IRQ_STATUS, 32'hFFFFFFFF);
  endtask

  // a late push followed by on-time pushes
  task automatic test_late_push(int c);
    bit hit;
    int ctx;
    $display("test: late push on carrier %0d", c);
    wr(creg(c, O_CNT_LATE), 0);
    wr(creg(c, O_CNT_UNDERRUN), 0);
    enable_carrier(c);
    stage_rb(c, {100{1'b1}});
    free_enable = 1;
    request_and_grant(c, 6, hit, ctx);
    check(!hit, "subframe 6 with an empty queue is skipped");
    push(c, desc_cfg(6));
    push(c, desc_cfg(7));
    for (int n = 7; n < 30; n++) begin
      int sf = n % 10;
      request_and_grant(c, sf, hit, ctx);
      check(hit, $sformatf("subframe %0d after the late push gets its descriptor", sf));
      push(c, desc_cfg((n + 1) % 10));
      wait_cycles(10);
    end
    rd_expect(creg(c, O_CNT_LATE), 1, 32'hFFFF, "one late descriptor");
    rd_expect(creg(c, O_CNT_UNDERRUN), 1, 32'hFFFF, "one underrun");
    free_enable = 0;
    drain_carrier(c);
  endtask

  // TDD configuration 1, descriptors for downlink and special subframes only
  task automatic test_tdd(int c);
    int downlink [$] = '{0, 1, 4, 5, 6, 9};
    int next = 0;
    bit hit;
    int ctx;
    $display("test: TDD downlink-only descriptors on carrier %0d", c);
    wr(creg(c, O_CELL_CFG), 32'h0005_2000);
    wr(creg(c, O_CNT_LATE), 0);
    wr(creg(c, O_CNT_UNDERRUN), 0);
    enable_carrier(c);
    free_enable = 1;
    for (int n = 0; n < 30; n++) begin
      int sf = n % 10;
      bit is_dl = (sf inside {0, 1, 4, 5, 6, 9});
      while (m_queue[c].size() < 4) begin
        int dsf = downlink[next%6];
        int nsym = (dsf == 1 || dsf == 6) ? 9 : 14;
        push(c, desc_cfg(dsf, nsym));
        next++;
      end
      request_and_grant(c, sf, hit, ctx);
      check(hit == is_dl, $sformatf("TDD subframe %0d: hit %0d", sf, hit));
      wait_cycles(5);
    end
    rd_expect(creg(c, O_CNT_LATE), 0, 32'hFFFF, "TDD: no late descriptor");
    rd_expect(creg(c, O_CNT_UNDERRUN), 0, 32'hFFFF, "TDD: no underrun");
    free_enable = 0;
    drain_carrier(c);
    wr(creg(c, O_CELL_CFG), 32'h0005_0000);
  endtask

  // empty allocations hold contexts until freed, round robin
  task automatic test_empty_allocations(int c);
    bit hit;
    int ctx;
    $display("test: empty allocations and round robin on carrier %0d", c);
    wr(creg(c, O_CNT_NO_CONTEXT), 0);
    enable_carrier(c);
    stage_rb(c, 0);
    free_enable = 0;
    for (int sf = 0; sf < 4; sf++) begin
      push(c, desc_cfg(sf));
      request_and_grant(c, sf, hit, ctx);
      check(hit && ctx == sf, $sformatf(
            "empty allocation %0d takes context %0d (got %0d)", sf, sf, ctx));
    end
    push(c, desc_cfg(4));
    request_and_grant(c, 4, hit, ctx);
    check(!hit, "no free context for the fifth subframe");
    rd_expect(creg(c, O_CNT_NO_CONTEXT), 1, 32'hFFFF, "no-context count");
    rd_expect(creg(c, O_STATUS), 32'h0F00, 32'h0F70, "four contexts in use, queue empty");
    free_context(c, 2);
    wait_cycles(2);
    push(c, desc_cfg(5));
    request_and_grant(c, 5, hit, ctx);
    check(hit && ctx == 2, $sformatf("freed context 2 is granted (got %0d)", ctx));
    free_context(c, 0);
    free_context(c, 1);
    wait_cycles(2);
    push(c, desc_cfg(6));
    request_and_grant(c, 6, hit, ctx);
    check(hit && ctx == 0, $sformatf("round robin passes over context 3 to 0 (got %0d)", ctx));
    push(c, desc_cfg(7));
    request_and_grant(c, 7, hit, ctx);
    check(hit && ctx == 1, $sformatf("round robin continues with context 1 (got %0d)", ctx));
    // a context freed around the decision cycle, all four in use before
    for (int offset = 0; offset <= 3; offset++) begin
      int sf = 8 + offset;
      for (int j = 0; j < NCTX; j++)
      if (!m_in_use[c][j]) begin
        push(c, desc_cfg(sf % 10));
        request_and_grant(c, sf % 10, hit, ctx);
        sf++;
      end
      push(c, desc_cfg(sf % 10));
      fork
        sf_request(c, sf % 10);
        begin
          wait_cycles(offset);
          free_context(c, (offset + 1) % NCTX);
        end
      join
      wait_cycles(4);
    end
    drain_carrier(c);
    rd_expect(creg(c, O_STATUS), 32'h0001, 32'h0F71, "drain frees every context");
  endtask

  // push and subframe request meeting, swept over relative timing; the push
  // executes in the cycle after its address and data are taken, so offset 1
  // puts it in the request cycle and offset 0 in the decision cycle
  task automatic test_push_request_sweep(int c);
    $display("test: push and request in the same cycle on carrier %0d", c);
    enable_carrier(c);
    free_enable = 1;
    stage_rb(c, 1);
    for (int behind = 0; behind < 2; behind++) begin
      for (int fill = 0; fill <= 4; fill++) begin
        for (int offset = -2; offset <= 3; offset++) begin
          int sf = $urandom_range(0, 9);
          drain_carrier(c);
          enable_carrier(c);
          for (int f = 0; f < fill; f++) begin
            push(c, desc_cfg(behind ? (sf + 9 - f) % 10 : (sf + 1 + f) % 10));
          end
          wr(creg(c, O_DESC_CFG0), desc_cfg(sf));
          fork
            begin
              bit [1:0] r;
              if (offset < 0) wait_cycles(-offset);
              axi_write(creg(c, O_DESC_PUSH), 32'h1, 4'hF, r, 0, 0);
            end
            begin
              if (offset > 0) wait_cycles(offset);
              sf_request(c, sf);
            end
          join
          wait_cycles(4);
        end
      end
    end
    free_enable = 0;
    drain_carrier(c);
  endtask

  task automatic test_full_queue(int c);
    bit hit;
    int ctx;
    $display("test: full queue on carrier %0d", c);
    wr(creg(c, O_CNT_REFUSED), 0);
    wr(A_IRQ_STATUS, 32'hFFFFFFFF);
    enable_carrier(c);
    free_enable = 1;
    for (int sf = 0; sf < 4; sf++) push(c, desc_cfg(sf));
    push(c, desc_cfg(4), SLVERR, "push into a full queue");
    rd_expect(creg(c, O_CNT_REFUSED), 1, 32'hFFFF, "refused count on a full queue");
    rd_expect(A_IRQ_STATUS, 1 << (8 + 8 * c + I_REFUSED), 32'hFFFFFFFF, "refused interrupt");
    rd_expect(creg(c, O_STATUS), 32'h0040, 32'h0070, "queue holds four");
    request_and_grant(c, 0, hit, ctx);
    check(hit, "head of the full queue granted");
    push(c, desc_cfg(4), OKAY, "push after a pop");
    // full queue again, push landing on the decision cycle is refused
    for (int offset = 0; offset <= 3; offset++) begin
      fork
        begin
          bit [1:0] r;
          axi_write(creg(c, O_DESC_PUSH), 32'h1, 4'hF, r, 0, 0);
        end
        begin
          wait_cycles(offset);
          sf_request(c, 1 + offset);
        end
      join
      wait_cycles(4);
      while (m_queue[c].size() < 4) push(c, desc_cfg((m_queue[c][$][3:0] + 1) % 10));
    end
    free_enable = 0;
    drain_carrier(c);
    wr(A_IRQ_STATUS, 32'hFFFFFFFF);
  endtask

  task automatic test_drain(int c);
    bit hit;
    int ctx;
    bit epoch_before;
    $display("test: drain and idle on carrier %0d", c);
    wr(A_IRQ_STATUS, 32'hFFFFFFFF);
    enable_carrier(c);
    rd_expect(creg(c, O_CTRL), 3, 32'hFFFFFFFF, "enabled");
    rd_expect(creg(c, O_STATUS), 0, 32'h1, "not idle while enabled");
    stage_rb(c, {100{1'b1}});
    push(c, desc_cfg(2));
    request_and_grant(c, 2, hit, ctx);
    check(hit, "grant before the drain");
    push(c, desc_cfg(3));
    push(c, desc_cfg(4));
    @(posedge clk);
    unit_busy[c] <= 1;
    epoch_before = cfg_epoch[c];
    wr(creg(c, O_CTRL), 32'h2, OKAY, "clear input enable");
    check(cfg_epoch[c] != epoch_before, "epoch toggled by the drain");
    check(!cfg_input_en[c] && !cfg_rx_en[c], "both enables low after the drain");
    rd_expect(creg(c, O_CTRL), 0, 32'hFFFFFFFF, "receive enable cleared with input enable");
    rd_expect(creg(c, O_STATUS), (epoch_before ? 0 : 2) | (1 << (8 + ctx)), 32'h0F73,
              "queue emptied, context kept, not idle");
    wr(creg(c, O_CTRL), 32'h3, SLVERR, "re-enable before idle");
    rd_expect(creg(c, O_CTRL), 0, 32'hFFFFFFFF, "re-enable refused");
    wr(creg(c, O_CTRL), 32'h2, OKAY, "receive enable alone while disabled");
    rd_expect(creg(c, O_CTRL), 0, 32'hFFFFFFFF, "receive enable held low");
    // descriptors pushed during the drain are kept
    push(c, desc_cfg(5));
    wait_cycles(20);
    rd_expect(creg(c, O_STATUS), 0, 32'h1, "still busy");
    @(posedge clk);
    unit_busy[c] <= 0;
    wait_cycles(3);
    rd_expect(creg(c, O_STATUS), 32'h11, 32'hF71, "idle, one queued, contexts freed");
    rd_expect(A_IRQ_STATUS, 1 << (8 + 8 * c + I_IDLE), 1 << (8 + 8 * c + I_IDLE), "idle interrupt");
    enable_carrier(c);
    request_and_grant(c, 5, hit, ctx);
    check(hit && ctx == 0, "after the drain contexts start again at 0");
    drain_carrier(c);
    // drain write landing on a decision
    for (int offset = 0; offset <= 3; offset++) begin
      enable_carrier(c);
      push(c, desc_cfg(7));
      fork
        begin
          bit [1:0] r;
          axi_write(creg(c, O_CTRL), 32'h0, 4'hF, r, 0, 0);
        end
        begin
          wait_cycles(offset);
          sf_request(c, 7);
        end
      join
      wait_cycles(4);
      drain_carrier(c);
    end
    wr(A_IRQ_STATUS, 32'hFFFFFFFF);
  endtask

  task automatic test_interrupts();
    $display("test: interrupts");
    wr(A_IRQ_STATUS, 32'hFFFFFFFF);
    wr(A_IRQ_ENABLE, 0);
    @(posedge clk);
    fe_overflow[0] <= 1;
    @(posedge clk);
    fe_overflow[0] <= 0;
    wait_cycles(2);
    rd_expect(A_IRQ_STATUS, 1 << I_OVERFLOW, 32'hFFFFFFFF, "overflow status");
    check(!irq, "irq low while disabled");
    wr(A_IRQ_ENABLE, 1 << I_OVERFLOW);
    wait_cycles(2);
    check(irq, "irq high once enabled");
    rd_expect(A_IRQ_PENDING, 1 << I_OVERFLOW, 32'hFFFFFFFF, "pending");
    wr(A_IRQ_STATUS, 1 << I_PSS_DONE);
    rd_expect(A_IRQ_STATUS, 1 << I_OVERFLOW, 32'hFFFFFFFF, "W1C of another bit keeps it");
    wr(A_IRQ_STATUS, 1 << I_OVERFLOW);
    wait_cycles(2);
    check(!irq, "irq low after W1C");
    rd_expect(A_LANE, 1 << 16, 32'hFFFF0000, "overflow count of lane 0");
    wr(A_LANE, 0);
    rd_expect(A_LANE, 0, 32'hFFFF0000, "overflow count cleared");
    // W1C in the cycle a new event sets the bit, swept
    wr(A_IRQ_ENABLE, 32'hFFFFFFFF);
    for (int offset = 0; offset <= 4; offset++) begin
      fork
        begin
          bit [1:0] r;
          axi_write(A_IRQ_STATUS, 1 << I_OVERFLOW, 4'hF, r, 0, 0);
        end
        begin
          wait_cycles(offset);
          @(posedge clk);
          fe_overflow[LANES-1] <= 1;
          @(posedge clk);
          fe_overflow[LANES-1] <= 0;
        end
      join
      wait_cycles(3);
      // lane counter clear meeting an overflow
      fork
        begin
          bit [1:0] r;
          axi_write(A_LANE + 4 * (LANES - 1), 0, 4'hF, r, 0, 0);
        end
        begin
          wait_cycles(offset);
          @(posedge clk);
          fe_overflow[LANES-1] <= 1;
          @(posedge clk);
          fe_overflow[LANES-1] <= 0;
        end
      join
      wait_cycles(3);
    end
    // carrier sources
    for (int c = 0; c < NC; c++) begin
      bit hit;
      int ctx;
      enable_carrier(c);
      request_and_grant(c, 3, hit, ctx);
      rd_expect(A_IRQ_STATUS, 1 << (8 + 8 * c + I_UNDERRUN), 1 << (8 + 8 * c + I_UNDERRUN),
                "underrun interrupt");
      push(c, desc_cfg(3));
      request_and_grant(c, 4, hit, ctx);
      rd_expect(A_IRQ_STATUS, 1 << (8 + 8 * c + I_LATE), 1 << (8 + 8 * c + I_LATE),
                "late interrupt");
      drain_carrier(c);
    end
    wr(A_IRQ_STATUS, 32'hFFFFFFFF);
    wr(A_IRQ_ENABLE, 0);
  endtask

  task automatic test_search();
    $display("test: search");
    wr(A_SEARCH_CFG, 32'h0040_0800 | (NC - 1));
    wr(A_SEARCH_CTRL, 1, OKAY, "search start");
    @(posedge clk);
    pss_busy <= 1;
    wr(A_SEARCH_CTRL, 1, SLVERR, "start while busy");
    wr(A_SEARCH_CFG, 32'h0000_0400, SLVERR, "SEARCH_CFG while busy");
    rd_expect(A_SEARCH_STATUS, 1, 32'h7, "busy");
    for (int i = 0; i < 8; i += 2) begin
      @(posedge clk);
      pss_cand_valid <= 1;
      pss_cand_idx <= i;
      pss_cand_root <= i % 3;
      pss_cand_fhyp <= (i / 2) % 3;
      pss_cand_time <= $urandom;
      pss_cand_metric <= $urandom;
    end
    @(posedge clk);
    pss_cand_valid <= 0;
    pss_done <= 1;
    @(posedge clk);
    pss_done <= 0;
    pss_busy <= 0;
    sss_busy <= 1;
    for (int i = 0; i < 8; i++) begin
      rd(A_CAND + 16 * i, rdata);
      check(rdata[0] == (i % 2 == 0), $sformatf("candidate %0d valid", i));
      rd(A_CAND + 16 * i + 4, rdata);
      rd(A_CAND + 16 * i + 8, rdata);
    end
    wait_cycles(5);
    @(posedge clk);
    sss_done <= 1;
    sss_found <= 1;
    sss_cell_id <= 301;
    sss_frame_time <= 123456;
    sss_cp_ext <= 0;
    sss_metric <= 24'hABCDEF;
    @(posedge clk);
    sss_done <= 0;
    sss_busy <= 0;
    rd_expect(A_SEARCH_STATUS, 6, 32'h7, "done");
    rd_expect(A_SSS_RESULT, (301 << 16) | 1, 32'hFFFFFFFF, "SSS result");
    rd_expect(A_SSS_TIME, 123456, 32'hFFFFFFFF, "SSS time");
    rd_expect(A_SSS_METRIC, 32'hABCDEF, 32'hFFFFFFFF, "SSS metric");
    rd_expect(A_IRQ_STATUS, 3, 3, "search interrupts");
    wr(A_SEARCH_CTRL, 2, OKAY, "abort");
    wr(A_SEARCH_CTRL, 3, OKAY, "abort with start");
    wr(A_SEARCH_CTRL, 1, OKAY, "restart clears results");
    rd_expect(A_SSS_RESULT, 0, 32'hFFFFFFFF, "results cleared");
    rd_expect(A_CAND, 0, 32'hFFFFFFFF, "candidates cleared");
    // status read in the cycles around a start pulse
    for (int offset = 0; offset <= 3; offset++) begin
      fork
        begin
          bit [1:0] r;
          axi_write(A_SEARCH_CTRL, 1, 4'hF, r, 0, 0);
        end
        begin
          bit [ 1:0] r;
          bit [31:0] d;
          wait_cycles(offset);
          axi_read(A_SEARCH_STATUS, d, r, 0);
        end
      join
      wait_cycles(3);
    end
    // results meeting a start
    for (int offset = 0; offset <= 3; offset++) begin
      fork
        begin
          bit [1:0] r;
          axi_write(A_SEARCH_CTRL, 1, 4'hF, r, 0, 0);
        end
        begin
          wait_cycles(offset);
          @(posedge clk);
          sss_done <= 1;
          pss_done <= 1;
          pss_cand_valid <= 1;
          pss_cand_idx <= offset;
          @(posedge clk);
          sss_done <= 0;
          pss_done <= 0;
          pss_cand_valid <= 0;
        end
      join
      wait_cycles(3);
    end
    wr(A_IRQ_STATUS, 32'hFFFFFFFF);
  endtask

  // inputs pulsed around the cycle in which a write is executed
  typedef struct {
    bit cand;
    bit pss_done;
    bit pss_failed;
    bit sss_done;
    bit loss;
    bit slip;
    bit sat;
    bit request;
  } pulses_t;

  bit meet_grant;
  bit meet_hit;
  int meet_ctx;
  bit [31:0] meet_read;

  // pulses are high delta cycles after the cycle in which the write is executed. A request is
  // raised one cycle earlier, because its decision is what meets the write. The register at
  // watch is read in the first cycle that shows both outcomes.
  task automatic write_meeting(bit [11:0] addr, bit [31:0] value, int delta, pulses_t p, int c,
                               bit [1:0] expect_resp, string what, int sf = 0,
                               bit [11:0] watch = 12'hFFF);
    bit [1:0] r;
    longint executed_at = -1;
    longint pulse_at = -1;
    longint read_at = -1;
    int after = (delta > 0) ? delta : 0;
    int lead = p.request ? 1 : 0;
    int pulse_wait = 1 + delta - lead;
    int write_wait = 0;
    if (pulse_wait < 0) begin
      write_wait = -pulse_wait;
      pulse_wait = 0;
    end
    meet_grant = 0;
    meet_hit = 0;
    meet_ctx = 0;
    fork
      begin
        wait_cycles(write_wait);
        axi_write(addr, value, 4'hF, r, 0, 0);
      end
      begin
        wait_cycles(pulse_wait);
        @(posedge clk);
        pss_cand_valid <= p.cand;
        pss_done <= p.pss_done;
        pss_failed <= p.pss_failed;
        sss_done <= p.sss_done;
        pss_overrun <= p.loss;
        trk_slip[c] <= p.slip;
        fft_sat[c] <= p.sat;
        trk_sf_req[c] <= p.request;
        trk_sf_num[c*4+:4] <= sf[3:0];
        @(negedge clk);
        pulse_at = cycle + lead;
        @(posedge clk);
        pss_cand_valid <= 0;
        pss_done <= 0;
        pss_failed <= 0;
        sss_done <= 0;
        pss_overrun <= 0;
        trk_slip[c] <= 0;
        fft_sat[c] <= 0;
        trk_sf_req[c] <= 0;
        if (p.request) begin
          repeat (2) @(negedge clk);
          meet_grant = ctx_grant_valid[c];
          meet_hit = ctx_grant_hit[c];
          meet_ctx = ctx_grant_ctx[c*2+:2];
        end
      end
      begin
        do @(negedge clk); while (!s_axil_bvalid);
        executed_at = cycle - 1;
      end
      if (watch != 12'hFFF) begin
        wait_cycles(1 + write_wait + after);
        fork
          begin
            bit [1:0] read_resp;
            axi_read(watch, meet_read, read_resp, 0);
          end
          begin
            do @(negedge clk); while (!s_axil_rvalid);
            read_at = cycle - 1;
          end
        join
      end
    join
    if (watch != 12'hFFF)
      check(read_at - executed_at == after + 1, $sformatf(
            "%s: read %0d cycles after the executed write, meant %0d", what,
            read_at - executed_at, after + 1));
    check(r == expect_resp, $sformatf("%s: write 0x%03h = %08h answered %0d, expected %0d", what,
                                      addr, value, r, expect_resp));
    check(pulse_at - executed_at == delta, $sformatf(
          "%s: pulse %0d cycles after the executed write, meant %0d", what,
          pulse_at - executed_at, delta));
    if (p.request) check(meet_grant, {what, ": grant two cycles after the request"});
  endtask

  task automatic lose_instant();
    @(posedge clk);
    pss_overrun <= 1;
    @(posedge clk);
    pss_overrun <= 0;
  endtask

  // finished search, interrupts cleared
  task automatic finish_search(bit candidates, bit failed);
    if (candidates) begin
      for (int i = 0; i < 8; i++) begin
        @(posedge clk);
        pss_cand_valid <= 1;
        pss_cand_idx <= i;
        pss_cand_root <= i % 3;
        pss_cand_fhyp <= (i + 1) % 3;
        pss_cand_time <= 1000 + i;
        pss_cand_metric <= 24'h100000 + i;
      end
    end
    @(posedge clk);
    pss_cand_valid <= 0;
    pss_done <= 1;
    pss_failed <= failed;
    @(posedge clk);
    pss_done <= 0;
    pss_failed <= 0;
    sss_done <= 1;
    sss_found <= !failed;
    sss_cell_id <= 77;
    sss_cp_ext <= 0;
    sss_frame_time <= 20000;
    sss_metric <= 24'h00AAAA;
    @(posedge clk);
    sss_done <= 0;
    wait_cycles(2);
    wr(A_IRQ_STATUS, 32'hF);
  endtask

  // values of the results that meet a start
  task automatic next_results();
    @(posedge clk);
    pss_cand_idx <= 5;
    pss_cand_root <= 2;
    pss_cand_fhyp <= 0;
    pss_cand_time <= 150000;
    pss_cand_metric <= 24'hFEDCBA;
    sss_found <= 1;
    sss_cp_ext <= 1;
    sss_cell_id <= 409;
    sss_frame_time <= 300001;
    sss_metric <= 24'h123456;
  endtask

  task automatic expect_search(bit [4:0] status, bit [15:0] overruns, bit [3:0] irq_bits,
                               string what);
    rd_expect(A_SEARCH_STATUS, status, 32'hFFFFFFFF, {what, ": SEARCH_STATUS"});
    rd_expect(A_SEARCH_OVERRUNS, overruns, 32'hFFFFFFFF, {what, ": SEARCH_OVERRUNS"});
    rd_expect(A_IRQ_STATUS, irq_bits, 32'hF, {what, ": search interrupts"});
  endtask

  // SSS_TIME and SSS_METRIC are not cleared by a start, so they keep the values of
  // finish_search unless a result of next_results was taken
  task automatic expect_results(bit loaded, bit timed, string what);
    for (int i = 0; i < 8; i++) begin
      bit entry = loaded && i == 5;
      rd_expect(A_CAND + 16 * i, entry ? 32'h21 : 0, 32'hFFFFFFFF,
                $sformatf("%s: CAND_INFO[%0d]", what, i));
      rd_expect(A_CAND + 16 * i + 4, entry ? 150000 : 0, 32'hFFFFFFFF,
                $sformatf("%s: CAND_TIME[%0d]", what, i));
      rd_expect(A_CAND + 16 * i + 8, entry ? 32'hFEDCBA : 0, 32'hFFFFFFFF,
                $sformatf("%s: CAND_METRIC[%0d]", what, i));
    end
    rd_expect(A_SSS_RESULT, loaded ? (409 << 16) | 3 : 0, 32'hFFFFFFFF, {what, ": SSS_RESULT"});
    rd_expect(A_SSS_TIME, timed ? 300001 : 20000, 32'hFFFFFFFF, {what, ": SSS_TIME"});
    rd_expect(A_SSS_METRIC, timed ? 32'h123456 : 32'h00AAAA, 32'hFFFFFFFF,
              {what, ": SSS_METRIC"});
  endtask

  // search inputs meeting a start
  task automatic test_search_meeting();
    pulses_t none = '{default: 0};
    pulses_t results = none;
    pulses_t failure = none;
    pulses_t loss = none;
    pulses_t every = none;
    results.cand = 1;
    results.pss_done = 1;
    results.sss_done = 1;
    failure.pss_done = 1;
    failure.pss_failed = 1;
    loss.loss = 1;
    every = results;
    every.loss = 1;
    $display("test: search results and lost instants meeting a start");
    wr(A_IRQ_ENABLE, 32'hF);
    for (int delta = -1; delta <= 1; delta++) begin
      string when = (delta < 0) ? "one cycle before the start" :
          (delta == 0) ? "in the cycle of the start" : "one cycle after the start";

      // results
      wr(A_SEARCH_CTRL, 1);
      wr(A_SEARCH_OVERRUNS, 0);
      finish_search(1, 0);
      next_results();
      write_meeting(A_SEARCH_CTRL, 1, delta, results, 0, OKAY, {"results ", when}, 0,
                    A_SEARCH_STATUS);
      check(meet_read == ((delta > 0) ? 32'b00110 : 32'b00001),
            $sformatf("results %s: SEARCH_STATUS %08h in the first cycle after both", when,
                      meet_read));
      wait_cycles(2);
      expect_search((delta > 0) ? 5'b00110 : 5'b00000, 0, (delta != 0) ? 4'b0011 : 4'b0000,
                    {"results ", when});
      expect_results(delta > 0, delta != 0, {"results ", when});

      // done of a failed search
      wr(A_SEARCH_CTRL, 1);
      finish_search(0, 1);
      rd_expect(A_SEARCH_STATUS, 5'b10110, 32'hFFFFFFFF, "failed search before the start");
      write_meeting(A_SEARCH_CTRL, 1, delta, failure, 0, OKAY, {"failed search ", when}, 0,
                    A_SEARCH_STATUS);
      check(meet_read == ((delta > 0) ? 32'b10010 : 32'b00001),
            $sformatf("failed search %s: SEARCH_STATUS %08h in the first cycle after both", when,
                      meet_read));
      wait_cycles(2);
      expect_search((delta > 0) ? 5'b10010 : 5'b00000, 0, (delta != 0) ? 4'b0010 : 4'b0000,
                    {"failed search ", when});

      // lost instant, after an earlier loss has set OVERRUN
      wr(A_SEARCH_CTRL, 1);
      lose_instant();
      wr(A_IRQ_STATUS, 32'hF);
      rd_expect(A_SEARCH_STATUS, 5'b01000, 32'hFFFFFFFF, "loss before the start");
      write_meeting(A_SEARCH_CTRL, 1, delta, loss, 0, OKAY, {"lost instant ", when}, 0,
                    A_SEARCH_STATUS);
      check(meet_read == ((delta > 0) ? 32'b01000 : 32'b00001),
            $sformatf("lost instant %s: SEARCH_STATUS %08h in the first cycle after both", when,
                      meet_read));
      wait_cycles(2);
      expect_search((delta > 0) ? 5'b01000 : 5'b00000, 2, 4'b1000, {"lost instant ", when});
    end

    // a start refused while the PSS searcher is busy discards nothing
    wr(A_SEARCH_CTRL, 1);
    wr(A_SEARCH_OVERRUNS, 0);
    wr(A_IRQ_STATUS, 32'hF);
    @(posedge clk);
    pss_busy <= 1;
    next_results();
    write_meeting(A_SEARCH_CTRL, 1, 0, every, 0, SLVERR, "start refused while busy");
    @(posedge clk);
    pss_busy <= 0;
    wait_cycles(2);
    expect_search(5'b01110, 1, 4'b1011, "start refused while busy");
    expect_results(1, 1, "start refused while busy");

    // start with abort: the start is ignored
    wr(A_SEARCH_CTRL, 1);
    wr(A_SEARCH_OVERRUNS, 0);
    wr(A_IRQ_STATUS, 32'hF);
    next_results();
    write_meeting(A_SEARCH_CTRL, 3, 0, every, 0, OKAY, "start with abort");
    wait_cycles(2);
    expect_search(5'b01110, 1, 4'b1011, "start with abort");
    expect_results(1, 1, "start with abort");

    // clearing SEARCH_OVERRUNS around a loss
    for (int delta = -1; delta <= 1; delta++) begin
      wr(A_SEARCH_CTRL, 1);
      wr(A_SEARCH_OVERRUNS, 0);
      repeat (3) lose_instant();
      wr(A_IRQ_STATUS, 32'hF);
      write_meeting(A_SEARCH_OVERRUNS, 0, delta, loss, 0, OKAY,
                    $sformatf("SEARCH_OVERRUNS clear, loss at %0d", delta), 0, A_SEARCH_OVERRUNS);
      check(meet_read == ((delta >= 0) ? 1 : 0), $sformatf(
            "SEARCH_OVERRUNS clear, loss at %0d: %0d in the first cycle after both", delta,
            meet_read));
      wait_cycles(2);
      expect_search(5'b01000, (delta >= 0) ? 1 : 0, 4'b1000,
                    $sformatf("SEARCH_OVERRUNS clear, loss at %0d", delta));
    end

    wr(A_SEARCH_CTRL, 1);
    wr(A_SEARCH_OVERRUNS, 0);
    wr(A_IRQ_STATUS, 32'hFFFFFFFF);
    wr(A_IRQ_ENABLE, 0);
  endtask

  // carrier counters cleared around their events
  task automatic test_counter_clear_meeting();
    int c = NC - 1;
    pulses_t none = '{default: 0};
    pulses_t slip = none;
    pulses_t sat = none;
    pulses_t request = none;
    bit hit;
    int ctx;
    slip.slip = 1;
    sat.sat = 1;
    request.request = 1;
    $display("test: counter clears meeting their events on carrier %0d", c);
    enable_carrier(c);
    for (int delta = -1; delta <= 1; delta++) begin
      string what;
      wr(creg(c, O_TRK_SLIPS), 0);
      wr(creg(c, O_FFT_SAT), 0);
      wr(creg(c, O_CNT_UNDERRUN), 0);
      repeat (2) begin
        @(posedge clk);
        trk_slip[c] <= 1;
        fft_sat[c]  <= 1;
        @(posedge clk);
        trk_slip[c] <= 0;
        fft_sat[c]  <= 0;
      end
      request_and_grant(c, 4, hit, ctx);
      request_and_grant(c, 5, hit, ctx);

      what = $sformatf("TRK_SLIPS clear, slip at %0d", delta);
      write_meeting(creg(c, O_TRK_SLIPS), 0, delta, slip, c, OKAY, what, 0, creg(c, O_TRK_SLIPS));
      check(meet_read == ((delta >= 0) ? 1 : 0), {what, ": first cycle after both"});
      rd_expect(creg(c, O_TRK_SLIPS), (delta >= 0) ? 1 : 0, 32'hFFFFFFFF, what);

      what = $sformatf("FFT_SAT clear, saturated symbol at %0d", delta);
      write_meeting(creg(c, O_FFT_SAT), 0, delta, sat, c, OKAY, what, 0, creg(c, O_FFT_SAT));
      check(meet_read == ((delta >= 0) ? 1 : 0), {what, ": first cycle after both"});
      rd_expect(creg(c, O_FFT_SAT), (delta >= 0) ? 1 : 0, 32'hFFFFFFFF, what);

      what = $sformatf("CNT_UNDERRUN clear, decision at %0d", delta);
      write_meeting(creg(c, O_CNT_UNDERRUN), 0, delta, request, c, OKAY, what, 6,
                    creg(c, O_CNT_UNDERRUN));
      check(meet_read == ((delta >= 0) ? 1 : 0), {what, ": first cycle after both"});
      check(!meet_hit, {what, ": empty queue skips"});
      rd_expect(creg(c, O_CNT_UNDERRUN), (delta >= 0) ? 1 : 0, 32'hFFFFFFFF, what);
    end
    drain_carrier(c);
    wr(A_IRQ_STATUS, 32'hFFFFFFFF);
  endtask

  // register writes other than a drain, and a staging write, in the decision cycle
  task automatic test_write_in_decision();
    int c = NC - 1;
    pulses_t request = '{default: 0};
    bit [11:0] addresses[4];
    bit [31:0] values[4];
    string names[4] = '{"DESC_CFG0", "CNT_LATE", "CTRL clearing RX_EN", "CELL_CFG"};
    request.request = 1;
    addresses = '{creg(c, O_DESC_CFG0), creg(c, O_CNT_LATE), creg(c, O_CTRL), creg(c, O_CELL_CFG)};
    values = '{{1'b0, desc_cfg(9, 12)}, 0, 1, 32'h0005_31F7};
    $display("test: register writes in the decision cycle on carrier %0d", c);
    stage_rb(c, 100'h5);
    enable_carrier(c);
    for (int k = 0; k < 4; k++) begin
      string what = {names[k], " write in the decision cycle"};
      push(c, desc_cfg(k));
      write_meeting(addresses[k], values[k], 0, request, c, OKAY, what, k);
      check(meet_hit && meet_ctx == k, $sformatf("%s: hit %0d context %0d, expected context %0d",
                                                 what, meet_hit, meet_ctx, k));
      check(ctx_table[(c*NCTX+k)*CW+:31] == desc_cfg(k) && ctx_table[(c*NCTX+k)*CW+33+:100] == 5,
            {what, ": the context holds the pushed descriptor"});
    end
    rd_expect(creg(c, O_CTRL), 1, 32'hFFFFFFFF, "CTRL after the decision writes");
    rd_expect(creg(c, O_STATUS), 32'h0F00, 32'h0F70, "four contexts in use, queue empty");
    drain_carrier(c);
    wr(creg(c, O_CELL_CFG), 32'h0005_0000);
    wr(A_IRQ_STATUS, 32'hFFFFFFFF);
  endtask

  // requests of both carriers in one cycle, each decided on its own queue
  task automatic test_both_requests();
    bit hit[2];
    int ctx[2];
    $display("test: requests of both carriers in the same cycle");
    for (int c = 0; c < 2; c++) begin
      wr(creg(c, O_CNT_LATE), 0);
      wr(creg(c, O_CNT_UNDERRUN), 0);
      enable_carrier(c);
    end
    push(0, desc_cfg(3));
    push(1, desc_cfg(3));
    push(1, desc_cfg(4));
    for (int round = 0; round < 2; round++) begin
      @(posedge clk);
      trk_sf_req <= '1;
      trk_sf_num <= {NC{4'(3 + round)}};
      @(posedge clk);
      trk_sf_req <= '0;
      repeat (2) @(negedge clk);
      for (int c = 0; c < 2; c++) begin
        check(ctx_grant_valid[c], $sformatf("round %0d: grant of carrier %0d", round, c));
        hit[c] = ctx_grant_hit[c];
        ctx[c] = ctx_grant_ctx[c*2+:2];
      end
      if (round == 0) begin
        check(hit[0] && ctx[0] == 0 && hit[1] && ctx[1] == 0,
              "subframe 3 on both carriers takes context 0 of each");
      end else begin
        check(!hit[0] && hit[1] && ctx[1] == 1,
              "subframe 4: carrier 0 finds no descriptor, carrier 1 takes context 1");
      end
    end
    rd_expect(creg(0, O_CNT_UNDERRUN), 1, 32'hFFFFFFFF, "carrier 0 underrun");
    rd_expect(creg(1, O_CNT_UNDERRUN), 0, 32'hFFFFFFFF, "carrier 1 no underrun");
    for (int c = 0; c < 2; c++) drain_carrier(c);
    wr(A_IRQ_STATUS, 32'hFFFFFFFF);
  endtask

  task automatic test_readback();
    $display("test: tracking and measurement readback");
    noise_enable = 1;
    for (int c = 0; c < NC; c++) begin
      for (int i = 0; i < 8; i++) rd(creg(c, O_TRK_COUNT + 4 * i), rdata);
      for (int i = 0; i < 4; i++) rd(creg(c, O_CNT_REFUSED + 4 * i), rdata);
      wr(creg(c, O_TRK_SLIPS), 0);
      wr(creg(c, O_FFT_SAT), 0);
    end
    for (int l = 0; l < LANES; l++) rd(A_LANE + 4 * l, rdata);
    wait_cycles(200);
    for (int c = 0; c < NC; c++) begin
      for (int i = 0; i < 8; i++) rd(creg(c, O_TRK_COUNT + 4 * i), rdata);
      rd(creg(c, O_FFT_SAT), rdata);
    end
    noise_enable = 0;
    wr(A_IRQ_STATUS, 32'hFFFFFFFF);

    // three saturated symbols of one carrier leave the other carrier's count alone
    for (int c = 0; c < NC; c++) wr(creg(c, O_FFT_SAT), 0);
    repeat (3) begin
      @(posedge clk);
      fft_sat[NC-1] <= 1'b1;
      @(posedge clk);
      fft_sat[NC-1] <= 1'b0;
    end
    wait_cycles(2);
    rd_expect(creg(NC - 1, O_FFT_SAT), 3, 32'hFFFFFFFF, "FFT_SAT counts three saturated symbols");
    if (NC > 1) rd_expect(creg(0, O_FFT_SAT), 0, 32'hFFFFFFFF, "FFT_SAT of the other carrier");
  endtask

  // random traffic: registers, descriptors, requests, frees, busy and status inputs
  task automatic random_traffic(int cycles_long);
    bit stop = 0;
    free_enable  = 1;
    busy_random  = 1;
    noise_enable = 1;
    fork
      begin
        wait_cycles(cycles_long);
        stop = 1;
      end
      begin : writer
        while (!stop) begin
          int c = $urandom_range(0, NC - 1);
          int pick = $urandom_range(0, 99);
          bit [1:0] r;
          if (pick < 30) begin
            wr(creg(c, O_DESC_CFG0), desc_cfg($urandom_range(0, 9), 14, 5, 1, 2, 1));
            axi_write(creg(c, O_DESC_PUSH), 1, 4'hF, r);
          end else if (pick < 40) begin
            axi_write(creg(c, O_CTRL), $urandom_range(0, 3), 4'($urandom), r);
          end else if (pick < 50) begin
            axi_write(A_IRQ_STATUS, $urandom, 4'hF, r);
          end else if (pick < 55) begin
            axi_write(A_SEARCH_CTRL, $urandom_range(0, 3), 4'hF, r);
          end else if (pick < 65) begin
            axi_write(creg(c, 12'h040 + 4 * $urandom_range(0, 7)), $urandom, 4'($urandom), r);
          end else begin
            axi_write($urandom_range(0, 12'h7FF) & 12'hFFC, $urandom, 4'($urandom), r);
          end
        end
      end
      begin : reader
        while (!stop) begin
          bit [1:0] r;
          bit [31:0] d;
          int c = $urandom_range(0, NC - 1);
          if ($urandom_range(0, 1)) axi_read(creg(c, 4 * $urandom_range(0, 40)), d, r);
          else axi_read($urandom_range(0, 12'hFFF), d, r);
        end
      end
      begin : requests
        while (!stop) begin
          int c = $urandom_range(0, NC - 1);
          wait_cycles($urandom_range(0, 30));
          @(posedge clk);
          trk_sf_req[c] <= 1;
          trk_sf_num[c*4+:4] <= $urandom_range(0, 9);
          @(posedge clk);
          trk_sf_req[c] <= 0;
        end
      end
      begin : searcher
        while (!stop) begin
          wait_cycles($urandom_range(0, 40));
          @(posedge clk);
          pss_busy <= $urandom_range(0, 1);
          sss_busy <= $urandom_range(0, 1);
          pss_cand_valid <= $urandom_range(0, 3) == 0;
          pss_cand_idx <= $urandom;
          pss_cand_time <= $urandom;
          pss_cand_metric <= $urandom;
          pss_cand_root <= $urandom;
          pss_cand_fhyp <= $urandom;
          pss_done <= $urandom_range(0, 5) == 0;
          pss_overrun <= $urandom_range(0, 3) == 0;
          sss_done <= $urandom_range(0, 5) == 0;
          sss_found <= $urandom;
          sss_cell_id <= $urandom_range(0, 503);
          sss_frame_time <= $urandom;
          sss_metric <= $urandom;
          sss_cp_ext <= $urandom;
          @(posedge clk);
          pss_cand_valid <= 0;
          pss_done <= 0;
          pss_overrun <= 0;
          sss_done <= 0;
        end
      end
    join
    free_enable  = 0;
    busy_random  = 0;
    noise_enable = 0;
    pss_busy   <= 0;
    sss_busy   <= 0;
    unit_busy  <= '0;
    trk_sf_req <= '0;
    wait_cycles(5);
  endtask

  // reset in the middle of traffic, then an access in the first cycle after reset
  task automatic test_reset_mid_traffic();
    $display("test: reset under traffic");
    for (int trial = 0; trial < 6; trial++) begin
      fork
        random_traffic(100000);
        begin
          wait_cycles($urandom_range(50, 400));
          @(posedge clk);
          rst_n <= 0;
        end
      join_any
      disable fork;
      free_enable  = 0;
      busy_random  = 0;
      noise_enable = 0;
      axi_idle();
      trk_sf_req <= '0;
      arb_ctx_free <= '0;
      unit_busy <= '0;
      pss_busy <= 0;
      sss_busy <= 0;
      pss_cand_valid <= 0;
      pss_done <= 0;
      pss_overrun <= 0;
      sss_done <= 0;
      repeat ($urandom_range(0, 3)) @(posedge clk);
      // address and data presented in the first cycle after reset
      fork
        begin
          @(posedge clk);
          rst_n <= 1;
        end
        axi_write(creg(0, O_GAIN), 32'h0000_C0DE + trial, 4'hF, resp, 0, 0);
      join
      check(resp == OKAY, "first write after reset");
      rd_expect(creg(0, O_GAIN), 32'h0000_C0DE + trial, 32'hFFFFFFFF, "first write after reset");
      rd_expect(creg(0, O_STATUS), 1, 32'hFFFFFFFF, "carrier idle after reset");
      rd_expect(A_IRQ_STATUS, 0, 32'hFFFFFFFF, "no interrupt after reset");
    end
    // a read in the first cycle after reset
    @(posedge clk);
    rst_n <= 0;
    repeat (3) @(posedge clk);
    fork
      begin
        @(posedge clk);
        rst_n <= 1;
      end
      axi_read(A_SEARCH_CFG, rdata, resp, 0);
    join
    check(resp == OKAY && rdata == 32'h400, "first read after reset");
  endtask

  // counters stop at 65535
  task automatic test_saturation();
    $display("test: counter saturation");
    enable_carrier(0);
    wr(creg(0, O_CNT_UNDERRUN), 0);
    wr(creg(0, O_TRK_SLIPS), 0);
    wr(creg(0, O_FFT_SAT), 0);
    wr(A_LANE, 0);
    wr(A_SEARCH_OVERRUNS, 0);
    @(posedge clk);
    trk_sf_req[0] <= 1;
    trk_sf_num[3:0] <= 4'd0;
    trk_slip[0] <= 1;
    fft_sat[0] <= 1;
    fe_overflow[0] <= 1;
    pss_overrun <= 1;
    repeat (65540) @(posedge clk);
    trk_sf_req[0] <= 0;
    trk_slip[0] <= 0;
    fft_sat[0] <= 0;
    fe_overflow[0] <= 0;
    pss_overrun <= 0;
    wait_cycles(4);
    rd_expect(creg(0, O_CNT_UNDERRUN), 32'hFFFF, 32'hFFFFFFFF, "underrun count saturates");
    rd_expect(creg(0, O_TRK_SLIPS), 32'hFFFF, 32'hFFFFFFFF, "slip count saturates");
    rd_expect(creg(0, O_FFT_SAT), 32'hFFFF, 32'hFFFFFFFF, "FFT saturation count saturates");
    wr(creg(0, O_FFT_SAT), 32'h1, OKAY, "FFT_SAT clears on a write");
    rd_expect(creg(0, O_FFT_SAT), 0, 32'hFFFFFFFF, "FFT saturation count cleared");
    rd_expect(A_LANE, 32'hFFFF_0000, 32'hFFFF_0000, "overflow count saturates");
    rd_expect(A_SEARCH_OVERRUNS, 32'hFFFF, 32'hFFFFFFFF, "lost instant count saturates");
    wr(A_SEARCH_OVERRUNS, 0);
    rd_expect(A_SEARCH_OVERRUNS, 0, 32'hFFFFFFFF, "lost instant count cleared");
    wr(creg(0, O_CNT_UNDERRUN), 0);
    rd_expect(creg(0, O_CNT_UNDERRUN), 0, 32'hFFFFFFFF, "underrun count cleared");
    drain_carrier(0);
    wr(A_IRQ_STATUS, 32'hFFFFFFFF);
  endtask

  task automatic check_coverage();
    check(cov_push_with_req > 0, "covered: push in the cycle of a request");
    check(cov_push_with_req_empty > 0,
          "covered: push into an empty queue in the cycle of a request");
    check(cov_push_with_decision > 0, "covered: push in the decision cycle");
    check(cov_push_full_with_pop > 0, "covered: push into a full queue while it pops");
    check(cov_w1c_with_set > 0, "covered: W1C in the cycle its bit is set");
    check(cov_clear_with_event > 0, "covered: counter clear in the cycle of an event");
    check(cov_lane_clear_with_overflow > 0, "covered: lane count clear in the cycle of an overflow");
    check(cov_start_while_busy > 0, "covered: start while a search is busy");
    check(cov_start_with_abort > 0, "covered: start and abort in one write");
    check(cov_abort_while_idle > 0, "covered: abort while no search is busy");
    check(cov_staging_after_push > 0, "covered: staging write with a pushed descriptor queued");
    check(cov_drain_with_decision > 0, "covered: drain in the decision cycle");
    check(cov_free_with_decision > 0, "covered: context free in the decision cycle");
    check(cov_result_with_start > 0, "covered: search result in the cycle of a start");
    check(cov_failed_with_start > 0, "covered: failed search's done in the cycle of a start");
    check(cov_loss_before_start > 0 && cov_loss_with_start > 0 && cov_loss_after_start > 0,
          "covered: lost instant before, in and after the cycle of a start");
    check(cov_loss_with_refused_start > 0, "covered: lost instant in the cycle of a refused start");
    check(cov_overruns_clear_with_loss > 0, "covered: SEARCH_OVERRUNS clear in the cycle of a loss");
    check(cov_write_with_decision > 0, "covered: register write in the decision cycle");
    check(cov_read_with_write > 0, "covered: read and write of a register in one cycle");
    if (NC > 1) check(cov_both_requests > 0, "covered: requests of both carriers in one cycle");
    check(cov_late_drops > 0 && cov_no_context > 0 && cov_ahead > 0 && cov_hits > 0,
          "covered: late, no context, ahead and hit outcomes");
    check(reads_checked > 1000 && writes_checked > 1000, "model compared reads and writes");
    $display(
        "coverage: push+req %0d, push+req empty %0d, push+decision %0d, full+pop %0d, w1c+set %0d, clear+event %0d, drain+decision %0d, free+decision %0d, late %0d, noctx %0d, ahead %0d, hits %0d, reads %0d, writes %0d",
        cov_push_with_req, cov_push_with_req_empty, cov_push_with_decision, cov_push_full_with_pop,
        cov_w1c_with_set, cov_clear_with_event, cov_drain_with_decision, cov_free_with_decision,
        cov_late_drops, cov_no_context, cov_ahead, cov_hits, reads_checked, writes_checked);
    $display(
        "coverage: lane clear+overflow %0d, start+busy %0d, start+abort %0d, abort idle %0d, staging+queued %0d, result+start %0d, failed+start %0d, loss before/in/after start %0d/%0d/%0d, loss+refused start %0d, overruns clear+loss %0d, write+decision %0d, read+write %0d, both requests %0d",
        cov_lane_clear_with_overflow, cov_start_while_busy, cov_start_with_abort,
        cov_abort_while_idle, cov_staging_after_push, cov_result_with_start, cov_failed_with_start, cov_loss_before_start, cov_loss_with_start,
        cov_loss_after_start, cov_loss_with_refused_start, cov_overruns_clear_with_loss,
        cov_write_with_decision, cov_read_with_write, cov_both_requests);
  endtask

  initial begin
    rst_n = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1;
    test_reset_values();
    test_register_rw();
    test_strobes();
    test_unmapped();
    test_axi_orders();
    test_validation();
    for (int c = 0; c < NC; c++) begin
      test_late_push(c);
      test_tdd(c);
      test_empty_allocations(c);
      test_push_request_sweep(c);
      test_full_queue(c);
      test_drain(c);
    end
    test_interrupts();
    test_search();
    test_search_meeting();
    test_counter_clear_meeting();
    test_write_in_decision();
    if (NC > 1) test_both_requests();
    test_readback();
    test_saturation();
    random_traffic(20000);
    test_reset_mid_traffic();
    check_coverage();
    finish_test();
  end

endmodule
