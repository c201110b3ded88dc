`include "mqr_defs.vh"

module mqr_ip_mac #(
    parameter integer WEIGHT_W = 28
) (
    input wire clk,
    input wire signed [WEIGHT_W-1:0] a0,
    input wire signed [WEIGHT_W-1:0] a1,
    input wire [`MQR_EST_RE_W-1:0] h0,
    input wire [`MQR_EST_RE_W-1:0] h1,
    output wire [2*(`MQR_EST_W+WEIGHT_W+1)-1:0] v
);

  localparam integer EST_W = `MQR_EST_W;
  localparam integer SUM_W = EST_W + WEIGHT_W + 1;

  // each product is cut into four pieces, low pieces unsigned, and the sum
  // into parts below and above bit SPLIT, so that no carry runs over more
  // than about 30 bits in a cycle
  localparam integer AL_W = WEIGHT_W / 2;
  localparam integer AH_W = WEIGHT_W - AL_W;
  localparam integer HL_W = EST_W / 2;
  localparam integer HH_W = EST_W - HL_W;
  localparam integer SPLIT = AL_W + HL_W;
  localparam integer LL_W = AL_W + HL_W;
  localparam integer LH_W = AL_W + 1 + HH_W;
  localparam integer HL_P_W = AH_W + HL_W + 1;
  localparam integer HH_P_W = AH_W + HH_W;
  localparam integer PIECES_W = LL_W + LH_W + HL_P_W + HH_P_W;
  localparam integer LOW_W = SPLIT + 3;
  localparam integer HIGH_W = SUM_W - SPLIT + 1;
  localparam integer WIDE_W = 64;

  // the weights are registered here, once for the real and once for the
  // imaginary products, because a weight register shared by more multipliers
  // set the critical path of the build. keep stops synthesis from joining
  // the copies again
  reg [WEIGHT_W-1:0] a0_i_reg;
  reg [WEIGHT_W-1:0] a0_q_reg;
  reg [WEIGHT_W-1:0] a1_i_reg;
  reg [WEIGHT_W-1:0] a1_q_reg;

  (* keep *)
  always @(posedge clk) begin
    a0_i_reg <= a0;
    a0_q_reg <= a0;
    a1_i_reg <= a1;
    a1_q_reg <= a1;
  end

  function automatic [PIECES_W-1:0] pieces;
    input [WEIGHT_W-1:0] a;
    input [EST_W-1:0] h;
    reg [LL_W-1:0] ll;
    reg signed [LH_W-1:0] lh;
    reg signed [HL_P_W-1:0] hl;
    reg signed [HH_P_W-1:0] hh;
    begin
      ll = a[AL_W-1:0] * h[HL_W-1:0];
      lh = $signed({1'b0, a[AL_W-1:0]}) * $signed(h[EST_W-1:HL_W]);
      hl = $signed(a[WEIGHT_W-1:AL_W]) * $signed({1'b0, h[HL_W-1:0]});
      hh = $signed(a[WEIGHT_W-1:AL_W]) * $signed(h[EST_W-1:HL_W]);
      pieces = {hh, hl, lh, ll};
    end
  endfunction

  // a0 * h0 + a1 * h1 = high * 2^SPLIT + low
  function automatic [LOW_W+HIGH_W-1:0] parts;
    input [PIECES_W-1:0] p0;
    input [PIECES_W-1:0] p1;
    reg [LL_W-1:0] ll0;
    reg signed [LH_W-1:0] lh0;
    reg signed [HL_P_W-1:0] hl0;
    reg signed [HH_P_W-1:0] hh0;
    reg [LL_W-1:0] ll1;
    reg signed [LH_W-1:0] lh1;
    reg signed [HL_P_W-1:0] hl1;
    reg signed [HH_P_W-1:0] hh1;
    reg [LOW_W-1:0] low;
    reg [HIGH_W-1:0] high;
    reg signed [WIDE_W-1:0] lh0_wide;
    reg signed [WIDE_W-1:0] lh1_wide;
    reg signed [WIDE_W-1:0] hl0_wide;
    reg signed [WIDE_W-1:0] hl1_wide;
    reg signed [WIDE_W-1:0] hh0_wide;
    reg signed [WIDE_W-1:0] hh1_wide;
    begin
      {hh0, hl0, lh0, ll0} = p0;
      {hh1, hl1, lh1, ll1} = p1;
      low = {{(LOW_W - LL_W) {1'b0}}, ll0} + {{(LOW_W - LL_W) {1'b0}}, ll1} +
          {{(LOW_W - SPLIT) {1'b0}}, lh0[AL_W-1:0], {HL_W{1'b0}}} +
          {{(LOW_W - SPLIT) {1'b0}}, lh1[AL_W-1:0], {HL_W{1'b0}}} +
          {{(LOW_W - SPLIT) {1'b0}}, hl0[HL_W-1:0], {AL_W{1'b0}}} +
          {{(LOW_W - SPLIT) {1'b0}}, hl1[HL_W-1:0], {AL_W{1'b0}}};
      lh0_wide = {{(WIDE_W - LH_W) {lh0[LH_W-1]}}, lh0};
      lh1_wide = {{(WIDE_W - LH_W) {lh1[LH_W-1]}}, lh1};
      hl0_wide = {{(WIDE_W - HL_P_W) {hl0[HL_P_W-1]}}, hl0};
      hl1_wide = {{(WIDE_W - HL_P_W) {hl1[HL_P_W-1]}}, hl1};
      hh0_wide = {{(WIDE_W - HH_P_W) {hh0[HH_P_W-1]}}, hh0};
      hh1_wide = {{(WIDE_W - HH_P_W) {hh1[HH_P_W-1]}}, hh1};
      lh0_wide = lh0_wide >>> AL_W;
      lh1_wide = lh1_wide >>> AL_W;
      hl0_wide = hl0_wide >>> HL_W;
      hl1_wide = hl1_wide >>> HL_W;
      high = lh0_wide[HIGH_W-1:0] + lh1_wide[HIGH_W-1:0] + hl0_wide[HIGH_W-1:0] +
          hl1_wide[HIGH_W-1:0] + hh0_wide[HIGH_W-1:0] + hh1_wide[HIGH_W-1:0];
      parts = {high, low};
    end
  endfunction

  // products as pieces
  reg [PIECES_W-1:0] p0_i_reg;
  reg [PIECES_W-1:0] p0_q_reg;
  reg [PIECES_W-1:0] p1_i_reg;
  reg [PIECES_W-1:0] p1_q_reg;

  always @(posedge clk) begin
    p0_i_reg <= pieces(a0_i_reg, h0[0+:EST_W]);
    p0_q_reg <= pieces(a0_q_reg, h0[EST_W+:EST_W]);
    p1_i_reg <= pieces(a1_i_reg, h1[0+:EST_W]);
    p1_q_reg <= pieces(a1_q_reg, h1[EST_W+:EST_W]);
  end

  // low and high parts of the tap sum
  reg [LOW_W+HIGH_W-1:0] parts_i_reg;
  reg [LOW_W+HIGH_W-1:0] parts_q_reg;

  always @(posedge clk) begin
    parts_i_reg <= parts(p0_i_reg, p1_i_reg);
    parts_q_reg <= parts(p0_q_reg, p1_q_reg);
  end

  // the tap sum
  wire [LOW_W-1:0] low_i = parts_i_reg[0+:LOW_W];
  wire [LOW_W-1:0] low_q = parts_q_reg[0+:LOW_W];
  wire signed [HIGH_W-1:0] high_i = parts_i_reg[LOW_W+:HIGH_W];
  wire signed [HIGH_W-1:0] high_q = parts_q_reg[LOW_W+:HIGH_W];
  wire signed [HIGH_W-1:0] top_i = high_i + $signed(
      {{(HIGH_W - LOW_W + SPLIT) {1'b0}}, low_i[LOW_W-1:SPLIT]}
  );
  wire signed [HIGH_W-1:0] top_q = high_q + $signed(
      {{(HIGH_W - LOW_W + SPLIT) {1'b0}}, low_q[LOW_W-1:SPLIT]}
  );

  reg [SUM_W-1:0] v_i_reg;
  reg [SUM_W-1:0] v_q_reg;

  always @(posedge clk) begin
    v_i_reg <= {top_i[SUM_W-SPLIT-1:0], low_i[SPLIT-1:0]};
    v_q_reg <= {top_q[SUM_W-SPLIT-1:0], low_q[SPLIT-1:0]};
  end

  assign v = {v_q_reg, v_i_reg};

endmodule
