`include "mqr_defs.vh"

module mqr_llr_arbiter_flow_checker #(
    parameter int NUM_CARRIERS = 2
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [                NUM_CARRIERS-1:0] cfg_input_en,
    input logic [                NUM_CARRIERS-1:0] s_dm_valid,
    input logic [                NUM_CARRIERS-1:0] s_dm_ready,
    input logic [             NUM_CARRIERS*64-1:0] s_dm_data,
    input logic [              NUM_CARRIERS*8-1:0] s_dm_keep,
    input logic [                NUM_CARRIERS-1:0] s_dm_last,
    input logic [NUM_CARRIERS*`MQR_LLR_USER_W-1:0] s_dm_user,
    input logic [                NUM_CARRIERS-1:0] s_dm_group_last,
    input logic [                NUM_CARRIERS-1:0] s_dm_eos,
    input logic [                            63:0] m_axis_llr_tdata,
    input logic [                             7:0] m_axis_llr_tkeep,
    input logic                                    m_axis_llr_tlast,
    input logic [             `MQR_LLR_USER_W-1:0] m_axis_llr_tuser,
    input logic                                    m_axis_llr_tvalid,
    input logic                                    m_axis_llr_tready,
    input logic [                NUM_CARRIERS-1:0] arb_ctx_free
);

  localparam int LANE_W = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
  localparam int BEAT_W = `MQR_LLR_USER_W + 1 + 8 + 64;
  // beats in flight between the lane handshake and m_axis_llr
  localparam int HELD_MAX = 2;
`ifdef FORMAL
  // the proof follows the low byte of the data besides user, last and keep
  localparam int DATA_CHECK_W = 8;
`else
  localparam int DATA_CHECK_W = 64;
`endif

  function automatic logic [BEAT_W-1:0] lane_beat(input int lane);
    return {
      s_dm_user[lane*`MQR_LLR_USER_W+:`MQR_LLR_USER_W],
      s_dm_last[lane],
      s_dm_keep[lane*8+:8],
      s_dm_data[lane*64+:64]
    };
  endfunction

  function automatic logic same_beat(input logic [BEAT_W-1:0] a, input logic [BEAT_W-1:0] b);
    return a[BEAT_W-1:64] == b[BEAT_W-1:64] && a[DATA_CHECK_W-1:0] == b[DATA_CHECK_W-1:0];
  endfunction

  // lane handshakes
  logic [NUM_CARRIERS-1:0] take_beat;
  logic [NUM_CARRIERS-1:0] take_token;
  logic [NUM_CARRIERS-1:0] head_beat;
  logic [LANE_W-1:0] take_lane;
  logic any_take;

  always_comb begin
    take_beat = s_dm_valid & s_dm_ready & ~s_dm_eos;
    take_token = s_dm_valid & s_dm_ready & s_dm_eos;
    head_beat = s_dm_valid & ~s_dm_eos;
    any_take = |take_beat;
    take_lane = '0;
    for (int lane = 0; lane < NUM_CARRIERS; lane++) begin
      if (take_beat[lane]) take_lane = LANE_W'(lane);
    end
  end

  // reference group state and the beats held for the output
  logic group_busy;
  logic group_drop;
  logic [LANE_W-1:0] group_lane;
  logic [HELD_MAX:0][BEAT_W-1:0] held;
  logic [1:0] held_count;
  logic checking;

  wire starting = !group_busy && any_take;
  wire dropping = group_busy ? group_drop : !cfg_input_en[take_lane];
  wire forward = any_take && !dropping;
  wire leave = m_axis_llr_tvalid && m_axis_llr_tready;
  wire take_last = any_take && s_dm_group_last[take_lane];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_busy <= 1'b0;
      group_drop <= 1'b0;
      group_lane <= '0;
      held_count <= '0;
    end else begin
      if (starting) begin
        group_lane <= take_lane;
        group_drop <= !cfg_input_en[take_lane];
      end
      if (take_last) group_busy <= 1'b0;
      else if (starting) group_busy <= 1'b1;

      held_count <= held_count + 2'(forward) - 2'(leave);
      for (int i = 0; i < HELD_MAX; i++) begin
        held[i] <= leave ? held[i+1] : held[i];
      end
      if (forward) held[held_count-2'(leave)] <= lane_beat(take_lane);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) checking <= 1'b1;
  end

  wire check = checking && rst_n;

  // no port takes a transfer in reset
  a_reset_ready: assert property (@(posedge clk) rst_n || (s_dm_ready == '0 && arb_ctx_free == '0));

  // one beat per cycle, and a group keeps its lane until its last beat
  a_one_take: assert property (@(posedge clk) !check || (take_beat & (take_beat - 1'b1)) == '0);
  a_group_lane: assert property (@(posedge clk) !check || !group_busy || !any_take || take_lane == group_lane);

  // conservation and order: what leaves is the oldest held beat, nothing else
  a_held_bound: assert property (@(posedge clk) !check || held_count <= 2'(HELD_MAX));
  a_valid: assert property (@(posedge clk) !check || m_axis_llr_tvalid == (held_count != 0));
  a_order: assert property (@(posedge clk) !check || !m_axis_llr_tvalid ||
      same_beat({m_axis_llr_tuser, m_axis_llr_tlast, m_axis_llr_tkeep, m_axis_llr_tdata}, held[0]));

  // a group starts only into an empty output register, so its first beat is
  // offered on m_axis_llr in the next cycle
  a_first_offered: assert property (@(posedge clk) !check || !starting || dropping ||
      held_count == 2'd0 || (held_count == 2'd1 && leave));

  // bounded progress: tokens at once, the lane in progress whenever the
  // output has room, and a new group whenever a beat waits and no group runs
  a_token: assert property (@(posedge clk) !check || (s_dm_valid & s_dm_eos & ~s_dm_ready) == '0);
  a_progress_group: assert property (@(posedge clk) !check || !group_busy ||
      !head_beat[group_lane] || !(group_drop || held_count < 2'(HELD_MAX)) || take_beat[group_lane]);
  a_progress_start: assert property (@(posedge clk) !check || group_busy || head_beat == '0 ||
      held_count == 2'(HELD_MAX) || (held_count != 2'd0 && !m_axis_llr_tready) || any_take);

`ifdef FORMAL
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  m_reset: assume property (@(posedge clk) started || !rst_n);

`endif

endmodule

bind mqr_llr_arbiter mqr_llr_arbiter_flow_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_flow_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg_input_en     (cfg_input_en),
    .s_dm_valid       (s_dm_valid),
    .s_dm_ready       (s_dm_ready),
    .s_dm_data        (s_dm_data),
    .s_dm_keep        (s_dm_keep),
    .s_dm_last        (s_dm_last),
    .s_dm_user        (s_dm_user),
    .s_dm_group_last  (s_dm_group_last),
    .s_dm_eos         (s_dm_eos),
    .m_axis_llr_tdata (m_axis_llr_tdata),
    .m_axis_llr_tkeep (m_axis_llr_tkeep),
    .m_axis_llr_tlast (m_axis_llr_tlast),
    .m_axis_llr_tuser (m_axis_llr_tuser),
    .m_axis_llr_tvalid(m_axis_llr_tvalid),
    .m_axis_llr_tready(m_axis_llr_tready),
    .arb_ctx_free     (arb_ctx_free)
);
