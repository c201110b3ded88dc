`include "mqr_defs.vh"

module mqr_tracking #(
    parameter integer NUM_CARRIERS = 2,
    parameter integer NUM_ANTENNAS = 4
) (
    input wire clk,
    input wire rst_n,

    input wire [NUM_CARRIERS-1:0] cfg_input_en,
    input wire [NUM_CARRIERS-1:0] cfg_rx_en,
    input wire [NUM_CARRIERS-1:0] cfg_epoch,
    input wire [NUM_CARRIERS-1:0] cfg_cp_ext,
    // duplex mode only changes the descriptors, never the window
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [NUM_CARRIERS-1:0] cfg_tdd,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [NUM_CARRIERS*`MQR_BW_W-1:0] cfg_bw,
    input wire [NUM_CARRIERS*`MQR_TIME_W-1:0] cfg_frame_offset,
    input wire [NUM_CARRIERS*`MQR_FREQ_W-1:0] cfg_freq_init,
    input wire [NUM_CARRIERS*`MQR_BACKOFF_W-1:0] cfg_backoff,
    input wire [NUM_CARRIERS*`MQR_SHIFT_W-1:0] cfg_freq_gain_p,
    input wire [NUM_CARRIERS*`MQR_SHIFT_W-1:0] cfg_freq_gain_i,
    input wire [NUM_CARRIERS*`MQR_SHIFT_W-1:0] cfg_time_gain_p,
    input wire [NUM_CARRIERS*`MQR_SHIFT_W-1:0] cfg_time_gain_i,

    input wire s_fe_valid,
    output wire s_fe_ready,
    input wire [`MQR_LANE_W-1:0] s_fe_lane,
    input wire [`MQR_COND_SAMPLE_W-1:0] s_fe_data,
    // the frame count is not needed for timing
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`MQR_COUNT_W-1:0] s_fe_time,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire s_fe_fill,
    input wire [NUM_CARRIERS-1:0] fe_tick,
    output wire [NUM_CARRIERS*`MQR_BW_W-1:0] trk_rate,

    output wire m_td_valid,
    input wire m_td_ready,
    output wire [`MQR_LANE_W-1:0] m_td_lane,
    output wire [`MQR_COND_SAMPLE_W-1:0] m_td_data,
    output wire m_td_first,
    output wire m_td_last,
    output wire m_td_eos,
    output wire [`MQR_TAG_W-1:0] m_td_tag,

    output wire [NUM_CARRIERS-1:0] trk_sf_req,
    output wire [NUM_CARRIERS*`MQR_SF_W-1:0] trk_sf_num,
    input wire [NUM_CARRIERS-1:0] ctx_grant_valid,
    input wire [NUM_CARRIERS-1:0] ctx_grant_hit,
    input wire [NUM_CARRIERS*`MQR_CTX_W-1:0] ctx_grant_ctx,
    input wire [NUM_CARRIERS*`MQR_NUM_CTX*`MQR_CTX_FIELD_W-1:0] ctx_table,

    input wire [NUM_CARRIERS-1:0] crs_stat_valid,
    input wire [NUM_CARRIERS*`MQR_TAG_W-1:0] crs_stat_tag,
    input wire [NUM_CARRIERS*2*20-1:0] crs_stat_freq,
    input wire [NUM_CARRIERS*2*20-1:0] crs_stat_time,

    output wire [NUM_CARRIERS*`MQR_COUNT_W-1:0] trk_count,
    output wire [NUM_CARRIERS*`MQR_FREQ_W-1:0] trk_freq,
    output wire [NUM_CARRIERS*16-1:0] trk_timing,
    output wire [NUM_CARRIERS-1:0] trk_slip,
    output wire [NUM_CARRIERS-1:0] trk_busy
);

  localparam integer NC = NUM_CARRIERS;
  localparam integer NA = NUM_ANTENNAS;
  localparam integer ANT_BITS = $clog2(NA);
  localparam integer TIME_W = `MQR_TIME_W;
  localparam integer STAT_W = 20;
  localparam integer CP_SUM_W = 48;
  localparam integer OUT_DEPTH = 16;
  localparam integer OUT_LEVEL_W = 5;
  localparam integer OUT_W = `MQR_LANE_W + `MQR_COND_SAMPLE_W + 3 + `MQR_TAG_W;
  localparam integer SIDE_W = `MQR_LANE_W + 4 + `MQR_TAG_W + 3 + 7;
  localparam integer FLIGHT_W = 4;
  localparam integer HELD_W = 6;
  localparam integer LAST_ANT_INDEX = NA - 1;
  localparam [`MQR_ANT_W-1:0] LAST_ANT = LAST_ANT_INDEX[`MQR_ANT_W-1:0];

  // frame distance: a - b folded into the frame
  function [TIME_W-1:0] distance;
    input [TIME_W-1:0] a;
    input [TIME_W-1:0] b;
    reg [TIME_W:0] diff;
    begin
      diff = {1'b0, a} - {1'b0, b};
      if (diff[TIME_W]) begin
        diff = diff + 20'd307200;
      end
      distance = diff[TIME_W-1:0];
    end
  endfunction

  `include "mqr_slot.vh"

  // per-carrier walker and loop outputs
  wire [                NC-1:0] walk_hold;
  wire [                NC-1:0] walk_receiving;
  wire [         NC*TIME_W-1:0] walk_target;
  wire [         NC*TIME_W-1:0] walk_base_cur;
  wire [         NC*TIME_W-1:0] walk_base_prev;
  wire [             NC*10-1:0] walk_cp_cur;
  wire [             NC*10-1:0] walk_cp_prev;
  wire [                NC-1:0] walk_store_ok;
  wire [                NC-1:0] walk_tail_ok_cur;
  wire [                NC-1:0] walk_tail_ok_prev;
  wire [              NC*3-1:0] walk_shift;
  wire [                NC-1:0] walk_emit;
  wire [                NC-1:0] walk_first;
  wire [                NC-1:0] walk_last;
  wire [                NC-1:0] walk_token;
  wire [                NC-1:0] walk_freeze;
  wire [                NC-1:0] walk_window;
  wire [                NC-1:0] walk_acquired;
  wire [                NC-1:0] walk_sf_start;
  wire [     NC*`MQR_TAG_W-1:0] walk_tag;
  wire [     NC*`MQR_SYM_W-1:0] walk_nsym;
  wire [             NC*32-1:0] walk_phase;
  wire [                NC-1:0] walk_start;
  wire [                NC-1:0] walk_close;
  wire [                NC-1:0] walk_apply_loop;
  wire [                NC-1:0] walk_apply_cfo;
  wire [                NC-1:0] cp_done;
  wire [       NC*CP_SUM_W-1:0] cp_sum_i;
  wire [       NC*CP_SUM_W-1:0] cp_sum_q;

  wire                          hold_any;
  wire                          advance;

  // input stage
  reg                           s1_valid_reg;
  reg  [       `MQR_LANE_W-1:0] s1_lane_reg;
  reg  [`MQR_COND_SAMPLE_W-1:0] s1_data_reg;
  reg  [            TIME_W-1:0] s1_time_reg;
  reg                           s1_fill_reg;
  reg                           s1_rx_en_reg;

  assign s_fe_ready = advance && rst_n;

  // sample the enables with the beat on fe. A head waits in the pipeline for a
  // varying number of cycles, so a start decided later would move with the stalls.
  wire [`MQR_CARRIER_W-1:0] fe_carrier = s_fe_lane[ANT_BITS+:`MQR_CARRIER_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else if (advance) begin
      s1_valid_reg <= s_fe_valid;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      s1_lane_reg <= s_fe_lane;
      s1_data_reg <= s_fe_data;
      s1_time_reg <= s_fe_time[0+:TIME_W];
      s1_fill_reg <= s_fe_fill;
      s1_rx_en_reg <= cfg_input_en[carrier_slot(NC, fe_carrier)] && cfg_rx_en[carrier_slot(NC, fe_carrier)];
    end
  end

  // frame distances to the carrier's current positions, read here so that a
  // change made by the previous group head is always seen
  wire [`MQR_CARRIER_W-1:0] s1_carrier = s1_lane_reg[ANT_BITS+:`MQR_CARRIER_W];
  wire [TIME_W-1:0] s1_near_dist = distance(
      s1_time_reg, walk_target[carrier_slot(NC, s1_carrier)*TIME_W+:TIME_W]
  );
  wire [TIME_W-1:0] s1_cur_dist = distance(
      s1_time_reg, walk_base_cur[carrier_slot(NC, s1_carrier)*TIME_W+:TIME_W]
  );
  wire [TIME_W-1:0] s1_prev_dist = distance(
      s1_time_reg, walk_base_prev[carrier_slot(NC, s1_carrier)*TIME_W+:TIME_W]
  );
  wire [9:0] s1_cp_cur = walk_cp_cur[carrier_slot(NC, s1_carrier)*10+:10];
  wire [9:0] s1_cp_prev = walk_cp_prev[carrier_slot(NC, s1_carrier)*10+:10];

  // decision stage
  reg s2_valid_reg;
  reg [`MQR_LANE_W-1:0] s2_lane_reg;
  reg [`MQR_COND_SAMPLE_W-1:0] s2_data_reg;
  reg [TIME_W-1:0] s2_time_reg;
  reg s2_fill_reg;
  reg s2_near_reg;
  reg [TIME_W-1:0] s2_cur_dist_reg;
  reg [TIME_W-1:0] s2_prev_dist_reg;
  reg [9:0] s2_cp_cur_reg;
  reg [9:0] s2_cp_prev_reg;
  reg s2_store_ok_reg;
  reg s2_tail_ok_cur_reg;
  reg s2_tail_ok_prev_reg;
  reg [2:0] s2_shift_reg;
  reg s2_rx_en_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else if (advance) begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      s2_lane_reg         <= s1_lane_reg;
      s2_data_reg         <= s1_data_reg;
      s2_time_reg         <= s1_time_reg;
      s2_fill_reg         <= s1_fill_reg;
      s2_near_reg         <= s1_near_dist < 19'd2048;
      s2_cur_dist_reg     <= s1_cur_dist;
      s2_prev_dist_reg    <= s1_prev_dist;
      s2_cp_cur_reg       <= s1_cp_cur;
      s2_cp_prev_reg      <= s1_cp_prev;
      s2_store_ok_reg     <= walk_store_ok[carrier_slot(NC, s1_carrier)];
      s2_tail_ok_cur_reg  <= walk_tail_ok_cur[carrier_slot(NC, s1_carrier)];
      s2_tail_ok_prev_reg <= walk_tail_ok_prev[carrier_slot(NC, s1_carrier)];
      s2_shift_reg        <= walk_shift[carrier_slot(NC, s1_carrier)*3+:3];
      s2_rx_en_reg        <= s1_rx_en_reg;
    end
  end

  // correlator windows: the last 128 Ts of the prefix and the symbol's last 128 Ts
  wire [TIME_W-1:0] cp_cur_wide = {9'd0, s2_cp_cur_reg};
  wire [TIME_W-1:0] cp_prev_wide = {9'd0, s2_cp_prev_reg};
  wire s2_in_store = (s2_cur_dist_reg < cp_cur_wide) && (s2_cur_dist_reg + 19'd128 >= cp_cur_wide);
  wire s2_in_tail_cur = (s2_cur_dist_reg >= cp_cur_wide + 19'd1920) && (s2_cur_dist_reg < cp_cur_wide + 19'd2048);
  wire s2_in_tail_prev = (s2_prev_dist_reg >= cp_prev_wide + 19'd1920) && (s2_prev_dist_reg < cp_prev_wide + 19'd2048);
  wire s2_store = s2_store_ok_reg && s2_in_store;
  wire s2_tail_cur = s2_tail_ok_cur_reg && s2_in_tail_cur;
  wire s2_tail = s2_tail_cur || (s2_tail_ok_prev_reg && s2_in_tail_prev);

  // 128 and 1920 are multiples of 128, so the low seven bits give the index
  wire [6:0] s2_cur_pos = s2_cur_dist_reg[6:0] - s2_cp_cur_reg[6:0];
  wire [6:0] s2_prev_pos = s2_prev_dist_reg[6:0] - s2_cp_prev_reg[6:0];
  wire [6:0] s2_index = ((s2_store || s2_tail_cur) ? s2_cur_pos : s2_prev_pos) >> s2_shift_reg;

  wire [`MQR_CARRIER_W-1:0] s2_carrier = s2_lane_reg[ANT_BITS+:`MQR_CARRIER_W];
  wire [`MQR_ANT_W-1:0] s2_ant = {{(`MQR_ANT_W - ANT_BITS) {1'b0}}, s2_lane_reg[ANT_BITS-1:0]};
  wire s2_head = s2_valid_reg && (s2_ant == {`MQR_ANT_W{1'b0}});
  wire s2_group_end = s2_valid_reg && (s2_ant == LAST_ANT);

  // group record, taken from the head for the rest of the group
  reg rec_emit_reg;
  reg rec_first_reg;
  reg rec_last_reg;
  reg rec_token_reg;
  reg rec_window_reg;
  reg rec_store_reg;
  reg rec_tail_reg;
  reg [6:0] rec_index_reg;
  reg [`MQR_TAG_W-1:0] rec_tag_reg;
  reg [31:0] rec_phase_reg;

  wire head_emit = walk_emit[carrier_slot(NC, s2_carrier)];
  wire head_first = walk_first[carrier_slot(NC, s2_carrier)];
  wire head_last = walk_last[carrier_slot(NC, s2_carrier)];
  wire head_token = walk_token[carrier_slot(NC, s2_carrier)];
  wire head_freeze = walk_freeze[carrier_slot(NC, s2_carrier)];
  wire head_window = walk_window[carrier_slot(NC, s2_carrier)];
  wire [`MQR_TAG_W-1:0] head_tag = walk_tag[carrier_slot(NC, s2_carrier)*`MQR_TAG_W+:`MQR_TAG_W];
  wire [31:0] head_phase = walk_phase[carrier_slot(NC, s2_carrier)*32+:32];

  wire g_emit = s2_head ? head_emit : rec_emit_reg;
  wire g_first = s2_head ? head_first : rec_first_reg;
  wire g_last = s2_head ? head_last : rec_last_reg;
  wire g_freeze = s2_head ? head_freeze : 1'b0;
  wire g_window = s2_head ? head_window : rec_window_reg;
  wire g_store = s2_head ? s2_store : rec_store_reg;
  wire g_tail = s2_head ? s2_tail : rec_tail_reg;
  wire [6:0] g_index = s2_head ? s2_index : rec_index_reg;
  wire [`MQR_TAG_W-1:0] g_tag = s2_head ? head_tag : rec_tag_reg;
  wire [31:0] g_phase = s2_head ? head_phase : rec_phase_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_emit_reg   <= 1'b0;
      rec_first_reg  <= 1'b0;
      rec_last_reg   <= 1'b0;
      rec_token_reg  <= 1'b0;
      rec_window_reg <= 1'b0;
      rec_store_reg  <= 1'b0;
      rec_tail_reg   <= 1'b0;
    end else if (advance && s2_head) begin
      rec_emit_reg   <= head_emit;
      rec_first_reg  <= head_first;
      rec_last_reg   <= head_last;
      rec_token_reg  <= head_token;
      rec_window_reg <= head_window;
      rec_store_reg  <= s2_store;
      rec_tail_reg   <= s2_tail;
    end
  end

  always @(posedge clk) begin
    if (advance && s2_head) begin
      rec_index_reg <= s2_index;
      rec_tag_reg   <= head_tag;
      rec_phase_reg <= head_phase;
    end
  end

  // token, injected in the cycle after the group's last beat
  reg                    token_pend_reg;
  reg  [`MQR_LANE_W-1:0] token_lane_reg;
  reg  [ `MQR_TAG_W-1:0] token_tag_reg;

  wire [ `MQR_TAG_W-1:0] token_tag_next;
  assign token_tag_next = {
    rec_tag_reg[`MQR_TAG_W-1:`MQR_TAG_SYM_LSB+`MQR_SYM_W],
    walk_nsym[carrier_slot(NC, s2_carrier)*`MQR_SYM_W+:`MQR_SYM_W],
    rec_tag_reg[`MQR_TAG_SYM_LSB-1:0]
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      token_pend_reg <= 1'b0;
    end else begin
      token_pend_reg <= advance && s2_group_end && rec_token_reg &&
          cfg_input_en[carrier_slot(NC, s2_carrier)];
    end
  end

  always @(posedge clk) begin
    if (advance && s2_group_end) begin
      token_lane_reg <= s2_lane_reg - {{(`MQR_LANE_W - `MQR_ANT_W) {1'b0}}, LAST_ANT};
      token_tag_reg  <= token_tag_next;
    end
  end

  // beats that continue: window samples, correlator samples, tokens
  wire s2_live = cfg_input_en[carrier_slot(NC, s2_carrier)];
  wire s2_pass = advance && s2_valid_reg && s2_live && (g_emit || g_store || g_tail || g_freeze);
  wire rot_valid = s2_pass || token_pend_reg;

  reg [`MQR_TAG_W-1:0] beat_tag;
  always @(*) begin
    beat_tag = token_pend_reg ? token_tag_reg : g_tag;
    beat_tag[`MQR_TAG_CARRIER_LSB+:`MQR_CARRIER_W] = token_pend_reg ? token_lane_reg[ANT_BITS+:`MQR_CARRIER_W] : s2_carrier;
    beat_tag[`MQR_TAG_ANT_LSB+:`MQR_ANT_W] = token_pend_reg ? {`MQR_ANT_W{1'b0}} : s2_ant;
  end

  wire [SIDE_W-1:0] rot_side_in = token_pend_reg
      ? {token_lane_reg, 1'b0, 1'b0, 1'b0, 1'b1, beat_tag, 1'b0, 1'b0, 1'b0, 7'd0}
      : {s2_lane_reg, g_emit, g_first && g_emit, g_last && g_emit, 1'b0, beat_tag, g_store, g_tail, g_freeze, g_index};

  wire rot_out_valid;
  wire [`MQR_COND_SAMPLE_W-1:0] rot_out_data;
  wire [SIDE_W-1:0] rot_out_side;

  mqr_trk_rotator #(
      .SIDE_W(SIDE_W)
  ) u_rotator (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(rot_valid),
      .s_data (token_pend_reg ? {`MQR_COND_SAMPLE_W{1'b0}} : s2_data_reg),
      .s_phase(token_pend_reg ? 32'd0 : g_phase),
      .s_side (rot_side_in),
      .m_valid(rot_out_valid),
      .m_data (rot_out_data),
      .m_side (rot_out_side)
  );

  wire [`MQR_LANE_W-1:0] out_lane = rot_out_side[SIDE_W-1-:`MQR_LANE_W];
  wire                   out_emit = rot_out_side[SIDE_W-`MQR_LANE_W-1];
  wire                   out_first = rot_out_side[SIDE_W-`MQR_LANE_W-2];
  wire                   out_last = rot_out_side[SIDE_W-`MQR_LANE_W-3];
  wire                   out_eos = rot_out_side[SIDE_W-`MQR_LANE_W-4];
  wire [ `MQR_TAG_W-1:0] out_tag = rot_out_side[10+:`MQR_TAG_W];
  wire                   out_store = rot_out_side[9];
  wire                   out_tail = rot_out_side[8];
  wire                   out_freeze = rot_out_side[7];
  wire [            6:0] out_index = rot_out_side[6:0];
  wire                   out_push = rot_out_valid && (out_emit || out_eos);

  // output fifo, kept from filling by the advance rule
  wire [OUT_LEVEL_W-1:0] out_level;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      OUT_W-1:0] out_entry;
  reg  [   FLIGHT_W-1:0] in_flight_reg;

  mqr_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(OUT_W)
  ) u_out_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (1'b0),
      .s_valid(out_push),
      .s_ready(out_in_ready),
      .s_data ({out_tag, out_eos, out_last, out_first, rot_out_data, out_lane}),
      .m_valid(m_td_valid),
      .m_ready(m_td_ready),
      .m_data (out_entry),
      .level  (out_level)
  );

  assign m_td_lane  = out_entry[0+:`MQR_LANE_W];
  assign m_td_data  = out_entry[`MQR_LANE_W+:`MQR_COND_SAMPLE_W];
  assign m_td_first = out_entry[`MQR_LANE_W+`MQR_COND_SAMPLE_W];
  assign m_td_last  = out_entry[`MQR_LANE_W+`MQR_COND_SAMPLE_W+1];
  assign m_td_eos   = out_entry[`MQR_LANE_W+`MQR_COND_SAMPLE_W+2];
  assign m_td_tag   = out_entry[OUT_W-1-:`MQR_TAG_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      in_flight_reg <= {FLIGHT_W{1'b0}};
    end else begin
      in_flight_reg <= in_flight_reg + rot_valid - rot_out_valid;
    end
  end

  assign hold_any = (|walk_hold) || token_pend_reg;
  assign advance  = !hold_any && (({1'b0, out_level} + {2'b00, in_flight_reg} + 6'd2) <= 6'd16);

  // acquisition correlator, on the rotated sample at the input scale
  wire [`MQR_SAMPLE_W-1:0] cp_data = {
    rot_out_data[`MQR_COND_W+`MQR_COND_FRAC+:`MQR_IQ_W], rot_out_data[`MQR_COND_FRAC+:`MQR_IQ_W]
  };

  mqr_trk_cpcorr #(
      .NUM_CARRIERS(NC),
      .NUM_ANTENNAS(NA),
      .SUM_W       (CP_SUM_W)
  ) u_cpcorr (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (walk_start | ~cfg_input_en),
      .s_valid (rot_out_valid && !out_eos),
      .s_lane  (out_lane),
      .s_data  (cp_data),
      .s_store (out_store),
      .s_tail  (out_tail),
      .s_index (out_index),
      .s_freeze(out_freeze),
      .done    (cp_done),
      .sum_i   (cp_sum_i),
      .sum_q   (cp_sum_q)
  );

  // per carrier
  reg [`MQR_COUNT_W-1:0] count_reg[0:NC-1];
  reg [HELD_W-1:0] held_reg[0:NC-1];

  wire [`MQR_CARRIER_W-1:0] out_lane_carrier = out_lane[ANT_BITS+:`MQR_CARRIER_W];
  wire [`MQR_CARRIER_W-1:0] td_lane_carrier = m_td_lane[ANT_BITS+:`MQR_CARRIER_W];
  wire [`MQR_CARRIER_W-1:0] token_lane_carrier = token_lane_reg[ANT_BITS+:`MQR_CARRIER_W];

  genvar c;
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_carrier
      wire pend_ready;
      wire [`MQR_SF_W-1:0] pend_sf;
      wire [`MQR_SYM_W-1:0] pend_sym;
      wire [1:0] pend_slip;
      wire cfo_ready;
      wire [`MQR_FREQ_W-1:0] word;
      wire [`MQR_BW_W-1:0] rate;
      wire head_here = advance && s2_head && (s2_carrier == c);
      wire window_fill = advance && s2_valid_reg && s2_fill_reg && g_window && (s2_carrier == c);

      mqr_trk_walker u_walker (
          .clk(clk),
          .rst_n(rst_n),
          .cfg_input_en(cfg_input_en[c]),
          .cfg_epoch(cfg_epoch[c]),
          .cfg_cp_ext(cfg_cp_ext[c]),
          .cfg_bw(cfg_bw[c*`MQR_BW_W+:`MQR_BW_W]),
          .cfg_frame_offset(cfg_frame_offset[c*TIME_W+:TIME_W]),
          .cfg_backoff(cfg_backoff[c*`MQR_BACKOFF_W+:`MQR_BACKOFF_W]),
          .head_valid(head_here),
          .head_time(s2_time_reg),
          .head_near(s2_near_reg),
          .head_rx_en(s2_rx_en_reg),
          .sf_req(trk_sf_req[c]),
          .sf_num(trk_sf_num[c*`MQR_SF_W+:`MQR_SF_W]),
          .grant_valid(ctx_grant_valid[c]),
          .grant_hit(ctx_grant_hit[c]),
          .grant_ctx(ctx_grant_ctx[c*`MQR_CTX_W+:`MQR_CTX_W]),
          .ctx_fields(ctx_table[c*`MQR_NUM_CTX*`MQR_CTX_FIELD_W+:`MQR_NUM_CTX*`MQR_CTX_FIELD_W]),
          .pend_ready(pend_ready),
          .pend_sf(pend_sf),
          .pend_sym(pend_sym),
          .pend_slip(pend_slip),
          .cfo_ready(cfo_ready),
          .word(word),
          .start(walk_start[c]),
          .close(walk_close[c]),
          .apply_loop(walk_apply_loop[c]),
          .apply_cfo(walk_apply_cfo[c]),
          .acquired(walk_acquired[c]),
          .sf_start(walk_sf_start[c]),
          .slip(trk_slip[c]),
          .target(walk_target[c*TIME_W+:TIME_W]),
          .base_cur(walk_base_cur[c*TIME_W+:TIME_W]),
          .base_prev(walk_base_prev[c*TIME_W+:TIME_W]),
          .cp_cur(walk_cp_cur[c*10+:10]),
          .cp_prev(walk_cp_prev[c*10+:10]),
          .store_ok(walk_store_ok[c]),
          .tail_ok_cur(walk_tail_ok_cur[c]),
          .tail_ok_prev(walk_tail_ok_prev[c]),
          .rate_shift(walk_shift[c*3+:3]),
          .dec_emit(walk_emit[c]),
          .dec_first(walk_first[c]),
          .dec_last(walk_last[c]),
          .dec_token(walk_token[c]),
          .dec_freeze(walk_freeze[c]),
          .dec_window(walk_window[c]),
          .dec_tag(walk_tag[c*`MQR_TAG_W+:`MQR_TAG_W]),
          .dec_nsym(walk_nsym[c*`MQR_SYM_W+:`MQR_SYM_W]),
          .dec_phase(walk_phase[c*32+:32]),
          .hold(walk_hold[c]),
          .receiving(walk_receiving[c]),
          .rate(rate)
      );

      mqr_trk_loop #(
          .STAT_W  (STAT_W),
          .CP_SUM_W(CP_SUM_W)
      ) u_loop (
          .clk            (clk),
          .rst_n          (rst_n),
          .cfg_input_en   (cfg_input_en[c]),
          .cfg_epoch      (cfg_epoch[c]),
          .cfg_freq_init  (cfg_freq_init[c*`MQR_FREQ_W+:`MQR_FREQ_W]),
          .cfg_freq_gain_p(cfg_freq_gain_p[c*`MQR_SHIFT_W+:`MQR_SHIFT_W]),
          .cfg_freq_gain_i(cfg_freq_gain_i[c*`MQR_SHIFT_W+:`MQR_SHIFT_W]),
          .cfg_time_gain_p(cfg_time_gain_p[c*`MQR_SHIFT_W+:`MQR_SHIFT_W]),
          .cfg_time_gain_i(cfg_time_gain_i[c*`MQR_SHIFT_W+:`MQR_SHIFT_W]),
          .stat_valid     (crs_stat_valid[c]),
          .stat_tag       (crs_stat_tag[c*`MQR_TAG_W+:`MQR_TAG_W]),
          .stat_freq      (crs_stat_freq[c*2*STAT_W+:2*STAT_W]),
          .stat_time      (crs_stat_time[c*2*STAT_W+:2*STAT_W]),
          .cp_done        (cp_done[c]),
          .cp_sum_i       (cp_sum_i[c*CP_SUM_W+:CP_SUM_W]),
          .cp_sum_q       (cp_sum_q[c*CP_SUM_W+:CP_SUM_W]),
          .start          (walk_start[c]),
          .close          (walk_close[c]),
          .apply_loop     (walk_apply_loop[c]),
          .apply_cfo      (walk_apply_cfo[c]),
          .acquired       (walk_acquired[c]),
          .sf_start       (walk_sf_start[c]),
          .window_fill    (window_fill),
          .window_fill_sym(`MQR_TAG_SYM(g_tag)),
          .pend_ready     (pend_ready),
          .pend_sf        (pend_sf),
          .pend_sym       (pend_sym),
          .pend_slip      (pend_slip),
          .cfo_ready      (cfo_ready),
          .word           (word),
          .timing         (trk_timing[c*16+:16])
      );

      assign trk_rate[c*`MQR_BW_W+:`MQR_BW_W] = rate;
      assign trk_freq[c*`MQR_FREQ_W+:`MQR_FREQ_W] = word;

      // sample counter, one step per antenna-0 input sample
      reg [4:0] period;
      always @(*) begin
        case (rate)
          `MQR_BW_1M4: period = 5'd16;
          `MQR_BW_3M: period = 5'd8;
          `MQR_BW_5M: period = 5'd4;
          `MQR_BW_10M: period = 5'd2;
          default: period = 5'd1;
        endcase
      end

      wire [TIME_W:0] count_sum = {1'b0, count_reg[c][0+:TIME_W]} + {15'd0, period};

      always @(posedge clk) begin
        if (!rst_n || !cfg_input_en[c]) begin
          count_reg[c] <= {`MQR_COUNT_W{1'b0}};
        end else if (fe_tick[c]) begin
          if (count_sum >= 20'd307200) begin
            count_reg[c] <= {
              count_reg[c][TIME_W+:`MQR_FRAME_CNT_W] + 1'b1, count_sum[TIME_W-1:0] - 19'd307200
            };
          end else begin
            count_reg[c] <= {count_reg[c][TIME_W+:`MQR_FRAME_CNT_W], count_sum[TIME_W-1:0]};
          end
        end
      end

      assign trk_count[c*`MQR_COUNT_W+:`MQR_COUNT_W] = count_reg[c];

      // beats of the carrier held in the unit
      wire enter = rot_valid && (token_pend_reg ? token_lane_carrier == c : s2_carrier == c);
      wire leave_quiet = rot_out_valid && !out_push && (out_lane_carrier == c);
      wire leave_out = m_td_valid && m_td_ready && (td_lane_carrier == c);

      always @(posedge clk) begin
        if (!rst_n) begin
          held_reg[c] <= {HELD_W{1'b0}};
        end else begin
          held_reg[c] <= held_reg[c] + enter - leave_quiet - leave_out;
        end
      end

      assign trk_busy[c] = walk_receiving[c] || (held_reg[c] != {HELD_W{1'b0}})
          || (s1_valid_reg && s1_carrier == c) || (s2_valid_reg && s2_carrier == c);
    end
  endgenerate

endmodule
