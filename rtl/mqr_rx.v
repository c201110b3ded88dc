`include "mqr_defs.vh"

module mqr_rx #(
    parameter integer NUM_CARRIERS = 2,
    parameter integer NUM_ANTENNAS = 4,
    parameter integer MAX_LAYERS = 4,
    parameter integer AXIL_ADDR_W = 12
) (
    input wire clk,
    input wire rst_n,

    // antenna samples, one stream per input lane
    input  wire [NUM_CARRIERS*NUM_ANTENNAS*`MQR_SAMPLE_W-1:0] s_axis_rx_tdata,
    input  wire [              NUM_CARRIERS*NUM_ANTENNAS-1:0] s_axis_rx_tvalid,
    output wire [              NUM_CARRIERS*NUM_ANTENNAS-1:0] s_axis_rx_tready,

    // soft bits
    output wire [                  63:0] m_axis_llr_tdata,
    output wire [                   7:0] m_axis_llr_tkeep,
    output wire                          m_axis_llr_tlast,
    output wire [`MQR_LLR_USER_W-1:0] m_axis_llr_tuser,
    output wire                          m_axis_llr_tvalid,
    input  wire                          m_axis_llr_tready,

    // registers and descriptor queues
    input  wire [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire [            2:0] s_axil_awprot,
    input  wire                   s_axil_awvalid,
    output wire                   s_axil_awready,
    input  wire [           31:0] s_axil_wdata,
    input  wire [            3:0] s_axil_wstrb,
    input  wire                   s_axil_wvalid,
    output wire                   s_axil_wready,
    output wire [            1:0] s_axil_bresp,
    output wire                   s_axil_bvalid,
    input  wire                   s_axil_bready,
    input  wire [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire [            2:0] s_axil_arprot,
    input  wire                   s_axil_arvalid,
    output wire                   s_axil_arready,
    output wire [           31:0] s_axil_rdata,
    output wire [            1:0] s_axil_rresp,
    output wire                   s_axil_rvalid,
    input  wire                   s_axil_rready,

    output wire irq
);

  localparam integer NC = NUM_CARRIERS;
  localparam integer NA = NUM_ANTENNAS;
  localparam integer LANES = NUM_CARRIERS * NUM_ANTENNAS;
  localparam integer EST_ADDR_W = `MQR_PORT_W + `MQR_EST_SLOT_W + `MQR_CRS_IDX_W;
  localparam integer STAT_W = 20;
  localparam integer MEAS_W = 32;

  `include "mqr_slot.vh"

  // register file outputs
  wire [                   NC-1:0] cfg_input_en;
  wire [                   NC-1:0] cfg_rx_en;
  wire [                   NC-1:0] cfg_epoch;
  wire [  NC*`MQR_CELL_ID_W-1:0] cfg_cell_id;
  wire [                   NC-1:0] cfg_cp_ext;
  wire [                   NC-1:0] cfg_tdd;
  wire [       NC*`MQR_BW_W-1:0] cfg_bw;
  wire [     NC*`MQR_TIME_W-1:0] cfg_frame_offset;
  wire [     NC*`MQR_FREQ_W-1:0] cfg_freq_init;
  wire [  NC*`MQR_BACKOFF_W-1:0] cfg_backoff;
  wire [    NC*`MQR_SHIFT_W-1:0] cfg_freq_gain_p;
  wire [    NC*`MQR_SHIFT_W-1:0] cfg_freq_gain_i;
  wire [    NC*`MQR_SHIFT_W-1:0] cfg_time_gain_p;
  wire [    NC*`MQR_SHIFT_W-1:0] cfg_time_gain_i;
  wire [     NC*`MQR_GAIN_W-1:0] cfg_gain;
  wire [    NC*`MQR_SHIFT_W-1:0] cfg_dc_shift;
  wire [NC*`MQR_LLR_SCALE_W-1:0] cfg_llr_scale;

  // search control and results
  wire                           cfg_search_start;
  wire                           cfg_search_abort;
  wire [   `MQR_CARRIER_W-1:0] cfg_search_carrier;
  wire [`MQR_HALFFRAMES_W-1:0] cfg_search_halfframes;
  wire [    `MQR_THRESH_W-1:0] cfg_search_thresh;

  wire                           pss_cand_valid;
  wire [  `MQR_CAND_IDX_W-1:0] pss_cand_idx;
  wire [      `MQR_ROOT_W-1:0] pss_cand_root;
  wire [      `MQR_TIME_W-1:0] pss_cand_time;
  wire [      `MQR_FHYP_W-1:0] pss_cand_fhyp;
  wire [    `MQR_METRIC_W-1:0] pss_cand_metric;
  wire                           pss_done;
  wire                           pss_busy;
  wire                           pss_overrun;
  wire                           pss_failed;

  wire                           sss_done;
  wire                           sss_found;
  wire [   `MQR_CELL_ID_W-1:0] sss_cell_id;
  wire [      `MQR_TIME_W-1:0] sss_frame_time;
  wire                           sss_cp_ext;
  wire [    `MQR_METRIC_W-1:0] sss_metric;
  wire                           sss_busy;

  // subframe contexts
  wire [                              NC-1:0] trk_sf_req;
  wire [                    NC*`MQR_SF_W-1:0] trk_sf_num;
  wire [                              NC-1:0] ctx_grant_valid;
  wire [                              NC-1:0] ctx_grant_hit;
  wire [                   NC*`MQR_CTX_W-1:0] ctx_grant_ctx;
  wire [NC*`MQR_NUM_CTX*`MQR_CTX_FIELD_W-1:0] ctx_table;
  wire [ NC*`MQR_NUM_CTX*`MQR_RB_COUNT_W-1:0] ctx_rb_count;
  wire [                              NC-1:0] arb_ctx_free;
  wire [                   NC*`MQR_CTX_W-1:0] arb_ctx_free_ctx;

  // front end to tracking
  wire                        fe_valid;
  wire                        fe_ready;
  wire [   `MQR_LANE_W-1:0] fe_lane;
  wire [ `MQR_COND_SAMPLE_W-1:0] fe_data;
  wire [  `MQR_COUNT_W-1:0] fe_time;
  wire                        fe_fill;
  wire [                NC-1:0] fe_tick;
  wire [    NC*`MQR_BW_W-1:0] trk_rate;

  // search stream
  wire                        srch_valid;
  wire [    `MQR_ANT_W-1:0] srch_ant;
  wire [ `MQR_SAMPLE_W-1:0] srch_data;
  wire [  `MQR_COUNT_W-1:0] srch_time;

  // tracking to fft
  wire                      td_valid;
  wire                      td_ready;
  wire [ `MQR_LANE_W-1:0] td_lane;
  wire [`MQR_COND_SAMPLE_W-1:0] td_data;
  wire                      td_first;
  wire                      td_last;
  wire                      td_eos;
  wire [  `MQR_TAG_W-1:0] td_tag;

  // fft to re buffer
  wire                         bin_valid;
  wire [ 2*`MQR_FFT_BIN_W-1:0] bin_data;
  wire [  `MQR_BIN_IDX_W-1:0] bin_index;
  wire                         bin_first;
  wire                         bin_last;
  wire                         bin_eos;
  wire [      `MQR_TAG_W-1:0] bin_tag;
  wire [               LANES-1:0] rb_slot_free;
  wire [               LANES-1:0] fft_slot_take;

  // re buffer to crs estimator
  wire                         crs_valid;
  wire [   `MQR_EST_RE_W-1:0] crs_data;
  wire [  `MQR_CRS_IDX_W-1:0] crs_idx;
  wire [     `MQR_PORT_W-1:0] crs_port;
  wire                         crs_last;
  wire [      `MQR_TAG_W-1:0] crs_tag;

  // estimate completion and statistics
  wire [                  NC-1:0] est_done;
  wire [       NC*`MQR_SYM_W-1:0] est_done_sym;
  wire [       NC*`MQR_CTX_W-1:0] est_done_ctx;
  wire [  NC*`MQR_EST_SLOT_W-1:0] est_done_slot;
  wire [                  NC-1:0] crs_stat_valid;
  wire [       NC*`MQR_TAG_W-1:0] crs_stat_tag;
  wire [            NC*2*STAT_W-1:0] crs_stat_freq;
  wire [            NC*2*STAT_W-1:0] crs_stat_time;
  wire [                  NC-1:0] crs_meas_valid;
  wire [              NC*MEAS_W-1:0] crs_meas_rsrp;
  wire [              NC*MEAS_W-1:0] crs_meas_rssi;

  // estimate read ports, one per carrier lane
  wire [                  NC-1:0] est_rd_en;
  wire [          NC*EST_ADDR_W-1:0] est_rd_addr;
  wire [NC*NA*`MQR_EST_RE_W-1:0] est_rd_data;
  wire [   NC*NA*`MQR_EXP_W-1:0] est_rd_exp;
  wire [     NC*`MQR_NOISE_W-1:0] est_rd_noise;
  wire [                  NC-1:0] est_release;

  // re buffer to interpolators
  wire [                             NC-1:0] re_valid;
  wire [                             NC-1:0] re_ready;
  wire [               NC*NA*`MQR_RE_W-1:0] re_data;
  wire [              NC*NA*`MQR_EXP_W-1:0] re_exp;
  wire [                  NC*`MQR_SC_W-1:0] re_sc;
  wire [                 NC*`MQR_TAG_W-1:0] re_tag;
  wire [                             NC-1:0] re_last;
  wire [                             NC-1:0] re_eos;
  wire [             NC*`MQR_RE_LEFT_W-1:0] re_left;
  wire [NC*`MQR_MAX_PORTS*`MQR_EST_SLOT_W-1:0] re_est_slot;

  // interpolators to equalizers
  wire [                                 NC-1:0] ch_valid;
  wire [                                 NC-1:0] ch_ready;
  wire [                   NC*NA*`MQR_RE_W-1:0] ch_y;
  wire [                  NC*NA*`MQR_EXP_W-1:0] ch_y_exp;
  wire [  NC*NA*`MQR_MAX_PORTS*`MQR_RE_W-1:0] ch_h;
  wire [                  NC*NA*`MQR_EXP_W-1:0] ch_h_exp;
  wire [                   NC*`MQR_NOISE_W-1:0] ch_noise;
  wire [                      NC*`MQR_SC_W-1:0] ch_sc;
  wire [                     NC*`MQR_TAG_W-1:0] ch_tag;
  wire [                                 NC-1:0] ch_last;
  wire [                                 NC-1:0] ch_eos;
  wire [                 NC*`MQR_RE_LEFT_W-1:0] ch_left;

  // equalizers to demappers
  wire [                              NC-1:0] eq_valid;
  wire [                              NC-1:0] eq_ready;
  wire [NC*MAX_LAYERS*2*`MQR_EQ_W-1:0] eq_sym;
  wire [  NC*MAX_LAYERS*`MQR_SINR_W-1:0] eq_sinr;
  wire [                   NC*`MQR_SC_W-1:0] eq_sc;
  wire [                  NC*`MQR_TAG_W-1:0] eq_tag;
  wire [                              NC-1:0] eq_last;
  wire [                              NC-1:0] eq_eos;
  wire [              NC*`MQR_RE_LEFT_W-1:0] eq_left;
  wire [                              NC-1:0] eq_meas_valid;
  wire [                          NC*MEAS_W-1:0] eq_meas_sinr;

  // demappers to the output arbiter
  wire [                         NC-1:0] dm_valid;
  wire [                         NC-1:0] dm_ready;
  wire [                      NC*64-1:0] dm_data;
  wire [                       NC*8-1:0] dm_keep;
  wire [                         NC-1:0] dm_last;
  wire [         NC*`MQR_LLR_USER_W-1:0] dm_user;
  wire [                         NC-1:0] dm_group_last;
  wire [                         NC-1:0] dm_eos;
  wire [           NC*`MQR_CTX_W-1:0] dm_ctx;
  wire [         NC*`MQR_RE_LEFT_W-1:0] dm_left;

  // status and drain
  wire [LANES*`MQR_FIFO_LEVEL_W-1:0] fe_fifo_peak;
  wire [                     LANES-1:0] fe_overflow;
  wire [       NC*`MQR_COUNT_W-1:0] trk_count;
  wire [        NC*`MQR_FREQ_W-1:0] trk_freq;
  wire [                  NC*16-1:0] trk_timing;
  wire [                     NC-1:0] trk_slip;
  wire [                     NC-1:0] fft_sat;
  wire [                     NC-1:0] fe_busy;
  wire [                     NC-1:0] trk_busy;
  wire [                     NC-1:0] fft_busy;
  wire [                     NC-1:0] rb_busy;
  wire [                     NC-1:0] est_busy;
  wire [                     NC-1:0] ip_busy;
  wire [                     NC-1:0] eq_busy;
  wire [                     NC-1:0] dm_busy;
  wire [                     NC-1:0] arb_busy;
  wire [                     NC-1:0] unit_busy;

  assign unit_busy = fe_busy | trk_busy | fft_busy | rb_busy | est_busy | ip_busy | eq_busy | dm_busy | arb_busy;

  mqr_ctrl #(
      .NUM_CARRIERS(NC),
      .NUM_ANTENNAS(NA),
      .MAX_LAYERS  (MAX_LAYERS),
      .AXIL_ADDR_W (AXIL_ADDR_W)
  ) u_ctrl (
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
      .ctx_rb_count         (ctx_rb_count),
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

  mqr_frontend #(
      .NUM_CARRIERS(NC),
      .NUM_ANTENNAS(NA)
  ) u_frontend (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_rx_tdata   (s_axis_rx_tdata),
      .s_axis_rx_tvalid  (s_axis_rx_tvalid),
      .s_axis_rx_tready  (s_axis_rx_tready),
      .cfg_input_en      (cfg_input_en),
      .cfg_gain          (cfg_gain),
      .cfg_dc_shift      (cfg_dc_shift),
      .cfg_search_carrier(cfg_search_carrier),
      .trk_rate          (trk_rate),
      .m_fe_valid        (fe_valid),
      .m_fe_ready        (fe_ready),
      .m_fe_lane         (fe_lane),
      .m_fe_data         (fe_data),
      .m_fe_time         (fe_time),
      .m_fe_fill         (fe_fill),
      .fe_tick           (fe_tick),
      .m_srch_valid      (srch_valid),
      .m_srch_ant        (srch_ant),
      .m_srch_data       (srch_data),
      .m_srch_time       (srch_time),
      .fe_fifo_peak      (fe_fifo_peak),
      .fe_overflow       (fe_overflow),
      .fe_busy           (fe_busy)
  );

  mqr_pss_search #(
      .NUM_ANTENNAS(NA)
  ) u_pss_search (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_search_start     (cfg_search_start),
      .cfg_search_abort     (cfg_search_abort),
      .cfg_search_halfframes(cfg_search_halfframes),
      .cfg_search_thresh    (cfg_search_thresh),
      .s_srch_valid         (srch_valid),
      .s_srch_ant           (srch_ant),
      .s_srch_data          (srch_data),
      .s_srch_time          (srch_time),
      .m_cand_valid         (pss_cand_valid),
      .m_cand_idx           (pss_cand_idx),
      .m_cand_root          (pss_cand_root),
      .m_cand_time          (pss_cand_time),
      .m_cand_fhyp          (pss_cand_fhyp),
      .m_cand_metric        (pss_cand_metric),
      .pss_done             (pss_done),
      .pss_busy             (pss_busy),
      .pss_overrun          (pss_overrun),
      .pss_failed           (pss_failed)
  );

  mqr_sss_detect #(
      .NUM_ANTENNAS(NA)
  ) u_sss_detect (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_search_start (cfg_search_start),
      .cfg_search_abort (cfg_search_abort),
      .cfg_tdd          (cfg_tdd[carrier_slot(NC, cfg_search_carrier)]),
      .cfg_search_halfframes(cfg_search_halfframes),
      .s_srch_valid     (srch_valid),
      .s_srch_ant       (srch_ant),
      .s_srch_data      (srch_data),
      .s_srch_time      (srch_time),
      .s_cand_valid     (pss_cand_valid),
      .s_cand_idx       (pss_cand_idx),
      .s_cand_root      (pss_cand_root),
      .s_cand_time      (pss_cand_time),
      .s_cand_fhyp      (pss_cand_fhyp),
      .s_cand_metric    (pss_cand_metric),
      .pss_done         (pss_done),
      .sss_done         (sss_done),
      .sss_found        (sss_found),
      .sss_cell_id      (sss_cell_id),
      .sss_frame_time   (sss_frame_time),
      .sss_cp_ext       (sss_cp_ext),
      .sss_metric       (sss_metric),
      .sss_busy         (sss_busy)
  );

  mqr_tracking #(
      .NUM_CARRIERS(NC),
      .NUM_ANTENNAS(NA)
  ) u_tracking (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_input_en    (cfg_input_en),
      .cfg_rx_en       (cfg_rx_en),
      .cfg_epoch       (cfg_epoch),
      .cfg_cp_ext      (cfg_cp_ext),
      .cfg_tdd         (cfg_tdd),
      .cfg_bw          (cfg_bw),
      .cfg_frame_offset(cfg_frame_offset),
      .cfg_freq_init   (cfg_freq_init),
      .cfg_backoff     (cfg_backoff),
      .cfg_freq_gain_p (cfg_freq_gain_p),
      .cfg_freq_gain_i (cfg_freq_gain_i),
      .cfg_time_gain_p (cfg_time_gain_p),
      .cfg_time_gain_i (cfg_time_gain_i),
      .s_fe_valid      (fe_valid),
      .s_fe_ready      (fe_ready),
      .s_fe_lane       (fe_lane),
      .s_fe_data       (fe_data),
      .s_fe_time       (fe_time),
      .s_fe_fill       (fe_fill),
      .fe_tick         (fe_tick),
      .trk_rate        (trk_rate),
      .m_td_valid      (td_valid),
      .m_td_ready      (td_ready),
      .m_td_lane       (td_lane),
      .m_td_data       (td_data),
      .m_td_first      (td_first),
      .m_td_last       (td_last),
      .m_td_eos        (td_eos),
      .m_td_tag        (td_tag),
      .trk_sf_req      (trk_sf_req),
      .trk_sf_num      (trk_sf_num),
      .ctx_grant_valid (ctx_grant_valid),
      .ctx_grant_hit   (ctx_grant_hit),
      .ctx_grant_ctx   (ctx_grant_ctx),
      .ctx_table       (ctx_table),
      .crs_stat_valid  (crs_stat_valid),
      .crs_stat_tag    (crs_stat_tag),
      .crs_stat_freq   (crs_stat_freq),
      .crs_stat_time   (crs_stat_time),
      .trk_count       (trk_count),
      .trk_freq        (trk_freq),
      .trk_timing      (trk_timing),
      .trk_slip        (trk_slip),
      .trk_busy        (trk_busy)
  );

  mqr_fft #(
      .NUM_CARRIERS(NC),
      .NUM_ANTENNAS(NA)
  ) u_fft (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_input_en (cfg_input_en),
      .cfg_epoch    (cfg_epoch),
      .cfg_tdd      (cfg_tdd),
      .ctx_table    (ctx_table),
      .ctx_rb_count (ctx_rb_count),
      .s_td_valid   (td_valid),
      .s_td_ready   (td_ready),
      .s_td_lane    (td_lane),
      .s_td_data    (td_data),
      .s_td_first   (td_first),
      .s_td_last    (td_last),
      .s_td_eos     (td_eos),
      .s_td_tag     (td_tag),
      .rb_slot_free (rb_slot_free),
      .fft_slot_take(fft_slot_take),
      .m_bin_valid  (bin_valid),
      .m_bin_data   (bin_data),
      .m_bin_index  (bin_index),
      .m_bin_first  (bin_first),
      .m_bin_last   (bin_last),
      .m_bin_eos    (bin_eos),
      .m_bin_tag    (bin_tag),
      .fft_busy     (fft_busy),
      .fft_sat      (fft_sat)
  );

  mqr_re_buffer #(
      .NUM_CARRIERS(NC),
      .NUM_ANTENNAS(NA)
  ) u_re_buffer (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_input_en (cfg_input_en),
      .cfg_epoch    (cfg_epoch),
      .cfg_cell_id  (cfg_cell_id),
      .cfg_cp_ext   (cfg_cp_ext),
      .cfg_tdd      (cfg_tdd),
      .ctx_table    (ctx_table),
      .s_bin_valid  (bin_valid),
      .s_bin_data   (bin_data),
      .s_bin_index  (bin_index),
      .s_bin_first  (bin_first),
      .s_bin_last   (bin_last),
      .s_bin_eos    (bin_eos),
      .s_bin_tag    (bin_tag),
      .rb_slot_free (rb_slot_free),
      .fft_slot_take(fft_slot_take),
      .m_crs_valid  (crs_valid),
      .m_crs_data   (crs_data),
      .m_crs_idx    (crs_idx),
      .m_crs_port   (crs_port),
      .m_crs_last   (crs_last),
      .m_crs_tag    (crs_tag),
      .est_done     (est_done),
      .est_done_sym (est_done_sym),
      .est_done_ctx (est_done_ctx),
      .est_done_slot(est_done_slot),
      .est_release  (est_release),
      .m_re_valid   (re_valid),
      .m_re_ready   (re_ready),
      .m_re_data    (re_data),
      .m_re_exp     (re_exp),
      .m_re_sc      (re_sc),
      .m_re_tag     (re_tag),
      .m_re_last    (re_last),
      .m_re_eos     (re_eos),
      .m_re_left    (re_left),
      .m_re_est_slot(re_est_slot),
      .rb_busy      (rb_busy)
  );

  mqr_crs_est #(
      .NUM_CARRIERS(NC),
      .NUM_ANTENNAS(NA)
  ) u_crs_est (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_input_en  (cfg_input_en),
      .cfg_epoch     (cfg_epoch),
      .cfg_cell_id   (cfg_cell_id),
      .cfg_cp_ext    (cfg_cp_ext),
      .ctx_table     (ctx_table),
      .s_crs_valid   (crs_valid),
      .s_crs_data    (crs_data),
      .s_crs_idx     (crs_idx),
      .s_crs_port    (crs_port),
      .s_crs_last    (crs_last),
      .s_crs_tag     (crs_tag),
      .est_done      (est_done),
      .est_done_sym  (est_done_sym),
      .est_done_ctx  (est_done_ctx),
      .est_done_slot (est_done_slot),
      .est_rd_en     (est_rd_en),
      .est_rd_addr   (est_rd_addr),
      .est_rd_data   (est_rd_data),
      .est_rd_exp    (est_rd_exp),
      .est_rd_noise  (est_rd_noise),
      .crs_stat_valid(crs_stat_valid),
      .crs_stat_tag  (crs_stat_tag),
      .crs_stat_freq (crs_stat_freq),
      .crs_stat_time (crs_stat_time),
      .crs_meas_valid(crs_meas_valid),
      .crs_meas_rsrp (crs_meas_rsrp),
      .crs_meas_rssi (crs_meas_rssi),
      .est_busy      (est_busy)
  );

  genvar c;
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_lane
      mqr_interp #(
          .NUM_ANTENNAS(NA)
      ) u_interp (
          .clk          (clk),
          .rst_n        (rst_n),
          .cfg_input_en (cfg_input_en[c]),
          .cfg_epoch    (cfg_epoch[c]),
          .cfg_cell_id  (cfg_cell_id[c*`MQR_CELL_ID_W+:`MQR_CELL_ID_W]),
          .ctx_table    (ctx_table[c*`MQR_NUM_CTX*`MQR_CTX_FIELD_W+:`MQR_NUM_CTX*`MQR_CTX_FIELD_W]),
          .s_re_valid   (re_valid[c]),
          .s_re_ready   (re_ready[c]),
          .s_re_data    (re_data[c*NA*`MQR_RE_W+:NA*`MQR_RE_W]),
          .s_re_exp     (re_exp[c*NA*`MQR_EXP_W+:NA*`MQR_EXP_W]),
          .s_re_sc      (re_sc[c*`MQR_SC_W+:`MQR_SC_W]),
          .s_re_tag     (re_tag[c*`MQR_TAG_W+:`MQR_TAG_W]),
          .s_re_last    (re_last[c]),
          .s_re_eos     (re_eos[c]),
          .s_re_left    (re_left[c*`MQR_RE_LEFT_W+:`MQR_RE_LEFT_W]),
          .s_re_est_slot(re_est_slot[c*`MQR_MAX_PORTS*`MQR_EST_SLOT_W+:`MQR_MAX_PORTS*`MQR_EST_SLOT_W]),
          .est_rd_en    (est_rd_en[c]),
          .est_rd_addr  (est_rd_addr[c*EST_ADDR_W+:EST_ADDR_W]),
          .est_rd_data  (est_rd_data[c*NA*`MQR_EST_RE_W+:NA*`MQR_EST_RE_W]),
          .est_rd_exp   (est_rd_exp[c*NA*`MQR_EXP_W+:NA*`MQR_EXP_W]),
          .est_rd_noise (est_rd_noise[c*`MQR_NOISE_W+:`MQR_NOISE_W]),
          .est_release  (est_release[c]),
          .m_ch_valid   (ch_valid[c]),
          .m_ch_ready   (ch_ready[c]),
          .m_ch_y       (ch_y[c*NA*`MQR_RE_W+:NA*`MQR_RE_W]),
          .m_ch_y_exp   (ch_y_exp[c*NA*`MQR_EXP_W+:NA*`MQR_EXP_W]),
          .m_ch_h       (ch_h[c*NA*`MQR_MAX_PORTS*`MQR_RE_W+:NA*`MQR_MAX_PORTS*`MQR_RE_W]),
          .m_ch_h_exp   (ch_h_exp[c*NA*`MQR_EXP_W+:NA*`MQR_EXP_W]),
          .m_ch_noise   (ch_noise[c*`MQR_NOISE_W+:`MQR_NOISE_W]),
          .m_ch_sc      (ch_sc[c*`MQR_SC_W+:`MQR_SC_W]),
          .m_ch_tag     (ch_tag[c*`MQR_TAG_W+:`MQR_TAG_W]),
          .m_ch_last    (ch_last[c]),
          .m_ch_eos     (ch_eos[c]),
          .m_ch_left    (ch_left[c*`MQR_RE_LEFT_W+:`MQR_RE_LEFT_W]),
          .ip_busy      (ip_busy[c])
      );

      mqr_equalizer #(
          .NUM_ANTENNAS(NA),
          .MAX_LAYERS  (MAX_LAYERS)
      ) u_equalizer (
          .clk          (clk),
          .rst_n        (rst_n),
          .cfg_input_en (cfg_input_en[c]),
          .cfg_epoch    (cfg_epoch[c]),
          .ctx_table    (ctx_table[c*`MQR_NUM_CTX*`MQR_CTX_FIELD_W+:`MQR_NUM_CTX*`MQR_CTX_FIELD_W]),
          .s_ch_valid   (ch_valid[c]),
          .s_ch_ready   (ch_ready[c]),
          .s_ch_y       (ch_y[c*NA*`MQR_RE_W+:NA*`MQR_RE_W]),
          .s_ch_y_exp   (ch_y_exp[c*NA*`MQR_EXP_W+:NA*`MQR_EXP_W]),
          .s_ch_h       (ch_h[c*NA*`MQR_MAX_PORTS*`MQR_RE_W+:NA*`MQR_MAX_PORTS*`MQR_RE_W]),
          .s_ch_h_exp   (ch_h_exp[c*NA*`MQR_EXP_W+:NA*`MQR_EXP_W]),
          .s_ch_noise   (ch_noise[c*`MQR_NOISE_W+:`MQR_NOISE_W]),
          .s_ch_sc      (ch_sc[c*`MQR_SC_W+:`MQR_SC_W]),
          .s_ch_tag     (ch_tag[c*`MQR_TAG_W+:`MQR_TAG_W]),
          .s_ch_last    (ch_last[c]),
          .s_ch_eos     (ch_eos[c]),
          .s_ch_left    (ch_left[c*`MQR_RE_LEFT_W+:`MQR_RE_LEFT_W]),
          .m_eq_valid   (eq_valid[c]),
          .m_eq_ready   (eq_ready[c]),
          .m_eq_sym     (eq_sym[c*MAX_LAYERS*2*`MQR_EQ_W+:MAX_LAYERS*2*`MQR_EQ_W]),
          .m_eq_sinr    (eq_sinr[c*MAX_LAYERS*`MQR_SINR_W+:MAX_LAYERS*`MQR_SINR_W]),
          .m_eq_sc      (eq_sc[c*`MQR_SC_W+:`MQR_SC_W]),
          .m_eq_tag     (eq_tag[c*`MQR_TAG_W+:`MQR_TAG_W]),
          .m_eq_last    (eq_last[c]),
          .m_eq_eos     (eq_eos[c]),
          .m_eq_left    (eq_left[c*`MQR_RE_LEFT_W+:`MQR_RE_LEFT_W]),
          .eq_meas_valid(eq_meas_valid[c]),
          .eq_meas_sinr (eq_meas_sinr[c*MEAS_W+:MEAS_W]),
          .eq_busy      (eq_busy[c])
      );

      mqr_demapper #(
          .MAX_LAYERS(MAX_LAYERS)
      ) u_demapper (
          .clk          (clk),
          .rst_n        (rst_n),
          .cfg_input_en (cfg_input_en[c]),
          .cfg_epoch    (cfg_epoch[c]),
          .cfg_llr_scale(cfg_llr_scale[c*`MQR_LLR_SCALE_W+:`MQR_LLR_SCALE_W]),
          .ctx_table    (ctx_table[c*`MQR_NUM_CTX*`MQR_CTX_FIELD_W+:`MQR_NUM_CTX*`MQR_CTX_FIELD_W]),
          .s_eq_valid   (eq_valid[c]),
          .s_eq_ready   (eq_ready[c]),
          .s_eq_sym     (eq_sym[c*MAX_LAYERS*2*`MQR_EQ_W+:MAX_LAYERS*2*`MQR_EQ_W]),
          .s_eq_sinr    (eq_sinr[c*MAX_LAYERS*`MQR_SINR_W+:MAX_LAYERS*`MQR_SINR_W]),
          .s_eq_sc      (eq_sc[c*`MQR_SC_W+:`MQR_SC_W]),
          .s_eq_tag     (eq_tag[c*`MQR_TAG_W+:`MQR_TAG_W]),
          .s_eq_last    (eq_last[c]),
          .s_eq_eos     (eq_eos[c]),
          .s_eq_left    (eq_left[c*`MQR_RE_LEFT_W+:`MQR_RE_LEFT_W]),
          .m_dm_valid   (dm_valid[c]),
          .m_dm_ready   (dm_ready[c]),
          .m_dm_data    (dm_data[c*64+:64]),
          .m_dm_keep    (dm_keep[c*8+:8]),
          .m_dm_last    (dm_last[c]),
          .m_dm_user    (dm_user[c*`MQR_LLR_USER_W+:`MQR_LLR_USER_W]),
          .m_dm_group_last(dm_group_last[c]),
          .m_dm_eos     (dm_eos[c]),
          .m_dm_ctx     (dm_ctx[c*`MQR_CTX_W+:`MQR_CTX_W]),
          .m_dm_left    (dm_left[c*`MQR_RE_LEFT_W+:`MQR_RE_LEFT_W]),
          .dm_busy      (dm_busy[c])
      );
    end
  endgenerate

  mqr_llr_arbiter #(
      .NUM_CARRIERS(NC)
  ) u_llr_arbiter (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_input_en     (cfg_input_en),
      .cfg_epoch        (cfg_epoch),
      .s_dm_valid       (dm_valid),
      .s_dm_ready       (dm_ready),
      .s_dm_data        (dm_data),
      .s_dm_keep        (dm_keep),
      .s_dm_last        (dm_last),
      .s_dm_user        (dm_user),
      .s_dm_group_last  (dm_group_last),
      .s_dm_eos         (dm_eos),
      .s_dm_ctx         (dm_ctx),
      .s_dm_left        (dm_left),
      .m_axis_llr_tdata (m_axis_llr_tdata),
      .m_axis_llr_tkeep (m_axis_llr_tkeep),
      .m_axis_llr_tlast (m_axis_llr_tlast),
      .m_axis_llr_tuser (m_axis_llr_tuser),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .arb_ctx_free     (arb_ctx_free),
      .arb_ctx_free_ctx (arb_ctx_free_ctx),
      .arb_busy         (arb_busy)
  );

endmodule
