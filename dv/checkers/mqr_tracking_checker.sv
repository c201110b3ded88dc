`include "mqr_defs.vh"

module mqr_tracking_checker #(
    parameter int NUM_CARRIERS = 2,
    parameter int NUM_ANTENNAS = 4
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [            NUM_CARRIERS-1:0] cfg_input_en,
    input logic [            NUM_CARRIERS-1:0] cfg_epoch,
    input logic                                m_td_valid,
    input logic                                m_td_ready,
    input logic [             `MQR_LANE_W-1:0] m_td_lane,
    input logic [      `MQR_COND_SAMPLE_W-1:0] m_td_data,
    input logic                                m_td_first,
    input logic                                m_td_last,
    input logic                                m_td_eos,
    input logic [              `MQR_TAG_W-1:0] m_td_tag,
    input logic [            NUM_CARRIERS-1:0] trk_sf_req,
    input logic [            NUM_CARRIERS-1:0] ctx_grant_valid,
    input logic                                out_push,
    input logic                                out_in_ready,
    input logic                                token_pend,
    input logic                                advance,
    input logic                                s_fe_ready,
    input logic                                s1_valid,
    input logic [             `MQR_LANE_W-1:0] s1_lane,
    input logic                                s2_head,
    input logic [             `MQR_LANE_W-1:0] s2_lane,
    input logic [NUM_CARRIERS*`MQR_TIME_W-1:0] walk_target
);

  localparam int LANES = NUM_CARRIERS * NUM_ANTENNAS;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // quiet in reset: no fe beat taken, and no td beat after the first edge in reset
  a_fe_ready_reset :
  assert property (disable iff (1'b0) !rst_n |-> !s_fe_ready);
  a_td_valid_reset :
  assert property (disable iff (1'b0) !rst_n |=> !m_td_valid);

  // td stream
  a_td_stable :
  assert property (m_td_valid && !m_td_ready |=> m_td_valid && $stable(
      {m_td_lane, m_td_data, m_td_first, m_td_last, m_td_eos, m_td_tag}
  ));
  a_token_shape :
  assert property (m_td_valid && m_td_eos |-> !m_td_first && !m_td_last && m_td_data == '0
      && (m_td_lane % NUM_ANTENNAS) == 0 &&
  `MQR_TAG_CARRIER(m_td_tag)
  == m_td_lane / NUM_ANTENNAS);
  a_tag_lane :
  assert property (m_td_valid && !m_td_eos |->
  `MQR_TAG_CARRIER(m_td_tag)
  == m_td_lane / NUM_ANTENNAS &&
  `MQR_TAG_ANT(m_td_tag)
  == m_td_lane % NUM_ANTENNAS &&
  `MQR_TAG_EXP(m_td_tag)
  == '0);
  a_out_room :
  assert property (out_push |-> out_in_ready);
  a_token_stall :
  assert property (token_pend |-> !advance);

  // a drained carrier sends only beats of its old epoch, which the FFT drops
  wire [`MQR_CARRIER_W-1:0] td_carrier = m_td_tag[`MQR_TAG_CARRIER_LSB+:`MQR_CARRIER_W];
  wire td_epoch = m_td_tag[`MQR_TAG_EPOCH_LSB];

  a_drain_epoch :
  assert property (m_td_valid && !cfg_input_en[td_carrier] |-> td_epoch != cfg_epoch[td_carrier]);

  // a group head is compared with the target in force when the walker takes it
  wire [`MQR_CARRIER_W-1:0] s1_carrier = s1_lane / NUM_ANTENNAS;
  wire [`MQR_CARRIER_W-1:0] s2_carrier = s2_lane / NUM_ANTENNAS;
  logic [`MQR_TIME_W-1:0] near_target_reg;

  always_ff @(posedge clk) begin
    if (advance && s1_valid) begin
      near_target_reg <= walk_target[s1_carrier*`MQR_TIME_W+:`MQR_TIME_W];
    end
  end

  a_near_current :
  assert property (advance && s2_head && cfg_input_en[s2_carrier] |->
      near_target_reg == walk_target[s2_carrier*`MQR_TIME_W+:`MQR_TIME_W]);

  // the control unit answers a subframe request within 8 cycles
  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    a_grant_time :
    assert property (trk_sf_req[c] && cfg_input_en[c] |-> ##[1:8] ctx_grant_valid[c] || !cfg_input_en[c]);
  end

  // each window holds exactly N samples of a lane, first to last. Beats of an
  // old epoch may still leave after a drain and are not counted.
  logic [10:0] seen_reg                                                                   [LANES];
  logic        open_reg                                                                   [LANES];
  wire         td_current = `MQR_TAG_EPOCH(m_td_tag) == cfg_epoch[m_td_lane/NUM_ANTENNAS];
  wire         td_move = m_td_valid && m_td_ready && !m_td_eos && td_current;
  wire  [10:0] window_last = (11'd128 << `MQR_TAG_NSIZE(m_td_tag)) - 1'b1;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    always_ff @(posedge clk) begin
      if (!rst_n || !cfg_input_en[lane/NUM_ANTENNAS]) begin
        seen_reg[lane] <= '0;
        open_reg[lane] <= 1'b0;
      end else if (td_move && m_td_lane == lane) begin
        seen_reg[lane] <= m_td_first ? 11'd1 : seen_reg[lane] + 1'b1;
        open_reg[lane] <= !m_td_last;
      end
    end

    a_first_fresh :
    assert property (td_move && m_td_lane == lane && m_td_first |-> !open_reg[lane]);
    a_no_orphan :
    assert property (td_move && m_td_lane == lane && !m_td_first |-> open_reg[lane]);
    a_length :
    assert property (td_move && m_td_lane == lane && m_td_last |->
        (m_td_first ? 11'd0 : seen_reg[lane]) == window_last);
  end

endmodule

module mqr_trk_walker_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] state,
    input logic        grant_valid,
    input logic        closing,
    input logic        apply_loop,
    input logic        slip,
    input logic [ 3:0] sf_num,
    input logic [ 3:0] sym,
    input logic [ 3:0] pend_sf,
    input logic [ 3:0] pend_sym,
    input logic [10:0] count,
    input logic [10:0] window_last,
    input logic [ 2:0] shift,
    input logic [ 4:0] step_sel
);

  localparam logic [3:0] GRANT = 4'd5;
  localparam logic [3:0] OPEN = 4'd10;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_grant_expected :
  assert property (grant_valid |-> state == GRANT);
  a_apply_at_close :
  assert property (apply_loop |-> closing);
  a_update_on_time :
  assert property (apply_loop |-> sf_num == pend_sf && sym == pend_sym + 2'd2);
  a_slip_after_close :
  assert property (slip |-> $past(closing));
  a_window_count :
  assert property (state == OPEN |-> count <= window_last);
  a_step_select :
  assert property (step_sel == 5'b00001 << shift);

endmodule

module mqr_trk_loop_checker (
    input logic clk,
    input logic rst_n,
    input logic stat_fresh,
    input logic pend_ready,
    input logic stat_busy,
    input logic acquired,
    input logic stat_spoiled,
    input logic apply_loop,
    input logic apply_cfo,
    input logic have_ref
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // new statistics never replace an update that is still waiting or in work
  a_no_replace :
  assert property (stat_fresh |-> !pend_ready && !stat_busy);

  // the loops and the timing reference start after the acquisition correction,
  // and never from a symbol whose windows took fill samples
  a_stat_after_acq :
  assert property (stat_fresh |-> acquired && !stat_spoiled);
  a_update_after_acq :
  assert property (apply_loop |-> acquired);
  a_ref_after_acq :
  assert property (have_ref |-> acquired);
  a_cfo_alone :
  assert property (apply_cfo |-> !apply_loop);

endmodule

module mqr_trk_rotator_checker (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 s_valid,
    input logic        [`MQR_COND_SAMPLE_W-1:0] s_data,
    input logic        [                  31:0] s_phase,
    input logic signed [                   9:0] versine_word,
    input logic signed [                  20:0] fine_word,
    input logic                                 m_valid,
    input logic        [`MQR_COND_SAMPLE_W-1:0] m_data
);

  localparam int LATENCY = 8;
  localparam int COND_W = `MQR_COND_W;
  localparam logic signed [COND_W-1:0] COND_MAX = {1'b0, {(COND_W - 1) {1'b1}}};
  localparam logic signed [COND_W-1:0] COND_MIN = {1'b1, {(COND_W - 1) {1'b0}}};

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic logic signed [63:0] power(input logic [`MQR_COND_SAMPLE_W-1:0] data);
    logic signed [COND_W-1:0] re = data[0+:COND_W];
    logic signed [COND_W-1:0] im = data[COND_W+:COND_W];
    return 64'(re) * 64'(re) + 64'(im) * 64'(im);
  endfunction

  // no stall, fixed latency
  a_latency :
  assert property (##LATENCY 1'b1 |-> m_valid == $past(s_valid, LATENCY));

  // corrected fine words inside the ranges of the table generator
  a_versine_range :
  assert property (s_valid |-> versine_word >= -10'sd1 && versine_word <= 10'sd315);
  a_fine_range :
  assert property (s_valid |-> fine_word >= -21'sd823550 && fine_word <= 21'sd823550);

  // the rotation keeps the magnitude: each part lies within 0.524 LSB of the
  // exact rotation, so the magnitudes differ by less than t = 3/4 LSB, which
  // for |x| >= 1 is (16 D - 9)^2 <= 576 |x|^2 with D = |y|^2 - |x|^2
  logic signed [63:0] power_pipe_reg[LATENCY];

  always_ff @(posedge clk) begin
    power_pipe_reg[0] <= power(s_data);
    for (int stage = 1; stage < LATENCY; stage++) begin
      power_pipe_reg[stage] <= power_pipe_reg[stage-1];
    end
  end

  wire signed [COND_W-1:0] y_i = m_data[0+:COND_W];
  wire signed [COND_W-1:0] y_q = m_data[COND_W+:COND_W];
  wire clipped = y_i == COND_MAX || y_i == COND_MIN || y_q == COND_MAX || y_q == COND_MIN;
  wire signed [63:0] x_power = power_pipe_reg[LATENCY-1];
  wire signed [127:0] excess = 128'sd16 * 128'(power(m_data) - x_power) - 128'sd9;

  a_magnitude :
  assert property (m_valid && !clipped && x_power != 0 |-> excess * excess <= 128'sd576 * 128'(x_power));
  a_zero :
  assert property (m_valid |-> (x_power == 0) == (m_data == '0));

  // against the exact rotation by 2 pi phi / 2^32, each part within half an
  // LSB plus 8e-8 |x|, a margin above the 6.3e-8 worst error of the cosine
  // and sine that the table generator measures
  localparam real TWO_PI = 6.283185307179586;
  localparam real ANGLE_ERROR = 8.0e-8;

  logic [31:0] phase_pipe_reg[LATENCY];
  logic [`MQR_COND_SAMPLE_W-1:0] data_pipe_reg[LATENCY];

  always_ff @(posedge clk) begin
    phase_pipe_reg[0] <= s_phase;
    data_pipe_reg[0]  <= s_data;
    for (int stage = 1; stage < LATENCY; stage++) begin
      phase_pipe_reg[stage] <= phase_pipe_reg[stage-1];
      data_pipe_reg[stage]  <= data_pipe_reg[stage-1];
    end
  end

  function automatic real part(input logic [`MQR_COND_SAMPLE_W-1:0] data, input bit quadrature);
    logic signed [COND_W-1:0] value = quadrature ? data[COND_W+:COND_W] : data[0+:COND_W];
    return real'(value);
  endfunction

  function automatic bit rotation_near(input logic [`MQR_COND_SAMPLE_W-1:0] x,
                                       input logic [31:0] phase,
                                       input logic [`MQR_COND_SAMPLE_W-1:0] y);
    real angle = TWO_PI * real'(longint'({32'd0, phase})) / 4294967296.0;
    real cosine = $cos(angle);
    real sine = $sin(angle);
    real exact_i = part(x, 0) * cosine + part(x, 1) * sine;
    real exact_q = part(x, 1) * cosine - part(x, 0) * sine;
    real bound = 0.5 + 1.0e-6 + ANGLE_ERROR * $sqrt(
        part(x, 0) * part(x, 0) + part(x, 1) * part(x, 1)
    );
    real error_i = part(y, 0) - exact_i;
    real error_q = part(y, 1) - exact_q;
    return error_i <= bound && -error_i <= bound && error_q <= bound && -error_q <= bound;
  endfunction

  a_angle :
  assert property (m_valid && !clipped |-> rotation_near(
      data_pipe_reg[LATENCY-1], phase_pipe_reg[LATENCY-1], m_data
  ));

endmodule

bind mqr_tracking mqr_tracking_checker #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .NUM_ANTENNAS(NUM_ANTENNAS)
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_input_en   (cfg_input_en),
    .cfg_epoch      (cfg_epoch),
    .m_td_valid     (m_td_valid),
    .m_td_ready     (m_td_ready),
    .m_td_lane      (m_td_lane),
    .m_td_data      (m_td_data),
    .m_td_first     (m_td_first),
    .m_td_last      (m_td_last),
    .m_td_eos       (m_td_eos),
    .m_td_tag       (m_td_tag),
    .trk_sf_req     (trk_sf_req),
    .ctx_grant_valid(ctx_grant_valid),
    .out_push       (out_push),
    .out_in_ready   (out_in_ready),
    .token_pend     (token_pend_reg),
    .advance        (advance),
    .s_fe_ready     (s_fe_ready),
    .s1_valid       (s1_valid_reg),
    .s1_lane        (s1_lane_reg),
    .s2_head        (s2_head),
    .s2_lane        (s2_lane_reg),
    .walk_target    (walk_target)
);

bind mqr_trk_walker mqr_trk_walker_checker u_checker (
    .clk        (clk),
    .rst_n      (rst_n && cfg_input_en),
    .state      (state_reg),
    .grant_valid(grant_valid),
    .closing    (closing),
    .apply_loop (apply_loop),
    .slip       (slip),
    .sf_num     (sf_num_reg),
    .sym        (sym_reg),
    .pend_sf    (pend_sf),
    .pend_sym   (pend_sym),
    .count      (count_reg),
    .window_last(window_last),
    .shift      (shift),
    .step_sel   (step_sel_reg)
);

bind mqr_trk_loop mqr_trk_loop_checker u_checker (
    .clk         (clk),
    .rst_n       (rst_n && cfg_input_en),
    .stat_fresh  (stat_fresh),
    .pend_ready  (pend_ready_reg),
    .stat_busy   (freq_req_reg || time_req_reg || have_freq_reg || (|step_valid_reg)),
    .acquired    (acquired_reg),
    .stat_spoiled(stat_spoiled),
    .apply_loop  (apply_loop),
    .apply_cfo   (apply_cfo),
    .have_ref    (have_ref_reg)
);

bind mqr_trk_rotator mqr_trk_rotator_checker u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_valid     (s_valid),
    .s_data      (s_data),
    .s_phase     (s_phase),
    .versine_word(versine_word),
    .fine_word   (fine_word),
    .m_valid     (m_valid),
    .m_data      (m_data)
);
