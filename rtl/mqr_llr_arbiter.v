`include "mqr_defs.vh"

module mqr_llr_arbiter #(
    parameter integer NUM_CARRIERS = 2
) (
    input wire clk,
    input wire rst_n,

    input wire [NUM_CARRIERS-1:0] cfg_input_en,
    // a carrier is enabled again only once every unit is idle, so no beat of
    // an older epoch reaches the arbiter and the input enable alone decides
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [NUM_CARRIERS-1:0] cfg_epoch,
    /* verilator lint_on UNUSEDSIGNAL */

    input  wire [                 NUM_CARRIERS-1:0] s_dm_valid,
    output wire [                 NUM_CARRIERS-1:0] s_dm_ready,
    input  wire [              NUM_CARRIERS*64-1:0] s_dm_data,
    input  wire [               NUM_CARRIERS*8-1:0] s_dm_keep,
    input  wire [                 NUM_CARRIERS-1:0] s_dm_last,
    input  wire [NUM_CARRIERS*`MQR_LLR_USER_W-1:0] s_dm_user,
    input  wire [                 NUM_CARRIERS-1:0] s_dm_group_last,
    input  wire [                 NUM_CARRIERS-1:0] s_dm_eos,
    input  wire [    NUM_CARRIERS*`MQR_CTX_W-1:0] s_dm_ctx,
    input  wire [NUM_CARRIERS*`MQR_RE_LEFT_W-1:0] s_dm_left,

    output wire [                63:0] m_axis_llr_tdata,
    output wire [                 7:0] m_axis_llr_tkeep,
    output wire                        m_axis_llr_tlast,
    output wire [`MQR_LLR_USER_W-1:0] m_axis_llr_tuser,
    output wire                        m_axis_llr_tvalid,
    input  wire                        m_axis_llr_tready,

    output wire [             NUM_CARRIERS-1:0] arb_ctx_free,
    output wire [NUM_CARRIERS*`MQR_CTX_W-1:0] arb_ctx_free_ctx,
    output wire [             NUM_CARRIERS-1:0] arb_busy
);

  localparam integer LANE_W = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
  localparam integer BEAT_W = 64 + 8 + 1 + `MQR_LLR_USER_W;

  `include "mqr_slot.vh"

  // lane heads
  wire [NUM_CARRIERS-1:0] head_token;
  wire [NUM_CARRIERS-1:0] head_beat;
  wire [NUM_CARRIERS-1:0] head_stale;
  wire [NUM_CARRIERS*`MQR_SF_W-1:0] head_sf;
  wire [NUM_CARRIERS*`MQR_SYM_W-1:0] head_sym;

  genvar lane;
  generate
    for (lane = 0; lane < NUM_CARRIERS; lane = lane + 1) begin : g_head
      assign head_token[lane] = s_dm_valid[lane] && s_dm_eos[lane];
      assign head_beat[lane]  = s_dm_valid[lane] && !s_dm_eos[lane];
      assign head_stale[lane] = !cfg_input_en[lane];
      assign head_sf[lane*`MQR_SF_W+:`MQR_SF_W] =
          s_dm_user[lane*`MQR_LLR_USER_W+`MQR_LLR_USER_SF_LSB+:`MQR_SF_W];
      assign head_sym[lane*`MQR_SYM_W+:`MQR_SYM_W] =
          s_dm_user[lane*`MQR_LLR_USER_W+`MQR_LLR_USER_SYM_LSB+:`MQR_SYM_W];
    end
  endgenerate

  // group state
  reg               busy_reg;
  reg               drop_reg;
  reg [LANE_W-1:0] lane_reg;

  // output stage
  wire              out_ready;
  wire              out_valid;
  wire [BEAT_W-1:0] out_beat;

  // older symbol first, then more groups left, then lower lane
  reg  [LANE_W-1:0] pick;
  reg               pick_valid;
  integer candidate;

  function automatic older;
    input [`MQR_SF_W-1:0] sf_a;
    input [`MQR_SYM_W-1:0] sym_a;
    input [`MQR_SF_W-1:0] sf_b;
    input [`MQR_SYM_W-1:0] sym_b;
    reg signed [`MQR_SF_W:0] difference;
    begin
      difference = $signed({1'b0, sf_a}) - $signed({1'b0, sf_b});
      if (difference < -5) begin
        difference = difference + 10;
      end else if (difference > 4) begin
        difference = difference - 10;
      end
      if (difference != 0) begin
        older = (difference < 0);
      end else begin
        older = (sym_a < sym_b);
      end
    end
  endfunction

  function automatic same_symbol;
    input [`MQR_SF_W-1:0] sf_a;
    input [`MQR_SYM_W-1:0] sym_a;
    input [`MQR_SF_W-1:0] sf_b;
    input [`MQR_SYM_W-1:0] sym_b;
    begin
      same_symbol = (sf_a == sf_b) && (sym_a == sym_b);
    end
  endfunction

  always @(*) begin
    pick = {LANE_W{1'b0}};
    pick_valid = 1'b0;
    for (candidate = 0; candidate < NUM_CARRIERS; candidate = candidate + 1) begin
      if (head_beat[candidate]) begin
        if (!pick_valid) begin
          pick = candidate[LANE_W-1:0];
          pick_valid = 1'b1;
        end else if (older(
                head_sf[candidate*`MQR_SF_W+:`MQR_SF_W],
                head_sym[candidate*`MQR_SYM_W+:`MQR_SYM_W],
                head_sf[pick*`MQR_SF_W+:`MQR_SF_W],
                head_sym[pick*`MQR_SYM_W+:`MQR_SYM_W]
            ) || (same_symbol(
                head_sf[candidate*`MQR_SF_W+:`MQR_SF_W],
                head_sym[candidate*`MQR_SYM_W+:`MQR_SYM_W],
                head_sf[pick*`MQR_SF_W+:`MQR_SF_W],
                head_sym[pick*`MQR_SYM_W+:`MQR_SYM_W]
            ) && (s_dm_left[candidate*`MQR_RE_LEFT_W+:`MQR_RE_LEFT_W] >
                  s_dm_left[pick*`MQR_RE_LEFT_W+:`MQR_RE_LEFT_W]))) begin
          pick = candidate[LANE_W-1:0];
        end
      end
    end
  end

  // current lane and its transfer
  wire [LANE_W-1:0] lane_sel = busy_reg ? lane_reg : pick;
  wire start = !busy_reg && pick_valid;
  wire active = busy_reg || start;
  wire pick_stale = head_stale[carrier_slot(NUM_CARRIERS, pick)];
  wire dropping = busy_reg ? drop_reg : pick_stale;
  wire lane_valid = active && head_beat[carrier_slot(NUM_CARRIERS, lane_sel)];

  // a group's first beat goes straight to the output register, so a group
  // that a drain meets before it is offered on m_axis_llr is dropped whole
  wire out_room = !out_valid || m_axis_llr_tready;
  wire forward = lane_valid && !dropping && (busy_reg || out_room);
  wire beat_move = (lane_valid && dropping) || (forward && out_ready);
  wire group_end = beat_move && s_dm_group_last[carrier_slot(NUM_CARRIERS, lane_sel)];

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      drop_reg <= 1'b0;
      lane_reg <= {LANE_W{1'b0}};
    end else if (start && beat_move) begin
      lane_reg <= pick;
      drop_reg <= pick_stale;
      busy_reg <= !group_end;
    end else if (group_end) begin
      busy_reg <= 1'b0;
    end
  end

  // tokens leave at once and free their context
  reg [NUM_CARRIERS-1:0] ready;
  integer index;

  always @(*) begin
    for (index = 0; index < NUM_CARRIERS; index = index + 1) begin
      ready[index] = head_token[index] || (beat_move && (lane_sel == index[LANE_W-1:0]));
    end
  end

  assign s_dm_ready = ready & {NUM_CARRIERS{rst_n}};
  assign arb_ctx_free = head_token & {NUM_CARRIERS{rst_n}} & cfg_input_en;
  assign arb_ctx_free_ctx = s_dm_ctx;

  // registered output
  wire [BEAT_W-1:0] lane_beat = {
    s_dm_user[carrier_slot(NUM_CARRIERS, lane_sel)*`MQR_LLR_USER_W+:`MQR_LLR_USER_W],
    s_dm_last[carrier_slot(NUM_CARRIERS, lane_sel)],
    s_dm_keep[carrier_slot(NUM_CARRIERS, lane_sel)*8+:8],
    s_dm_data[carrier_slot(NUM_CARRIERS, lane_sel)*64+:64]
  };
  wire out_in_ready;

  mqr_skid #(
      .WIDTH(BEAT_W)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (1'b0),
      .s_valid(forward),
      .s_ready(out_in_ready),
      .s_data (lane_beat),
      .m_valid(out_valid),
      .m_ready(m_axis_llr_tready),
      .m_data (out_beat)
  );

  assign out_ready = out_in_ready;

  // gated because the output register clears only at the first edge in reset
  assign m_axis_llr_tvalid = out_valid && rst_n;
  assign m_axis_llr_tdata = out_beat[63:0];
  assign m_axis_llr_tkeep = out_beat[71:64];
  assign m_axis_llr_tlast = out_beat[72];
  assign m_axis_llr_tuser = out_beat[73+:`MQR_LLR_USER_W];

  // busy per carrier
  wire [`MQR_CARRIER_W-1:0] out_carrier = out_beat[73+`MQR_LLR_USER_CARRIER_LSB+:`MQR_CARRIER_W];
  reg [NUM_CARRIERS-1:0] busy;

  always @(*) begin
    for (index = 0; index < NUM_CARRIERS; index = index + 1) begin
      busy[index] = (busy_reg && (lane_reg == index[LANE_W-1:0])) ||
          (out_valid && (out_carrier == index[`MQR_CARRIER_W-1:0]));
    end
  end

  assign arb_busy = busy;

endmodule
