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

  wire signed [EST_W-1:0] h0_i = h0[0+:EST_W];
  wire signed [EST_W-1:0] h0_q = h0[EST_W+:EST_W];
  wire signed [EST_W-1:0] h1_i = h1[0+:EST_W];
  wire signed [EST_W-1:0] h1_q = h1[EST_W+:EST_W];

  // each weight is split in a signed high part and an unsigned low part of
  // LOW_W bits, so that the multipliers of the first cycle stay short
  localparam integer LOW_W = WEIGHT_W / 2;
  localparam integer HIGH_W = WEIGHT_W - LOW_W;
  localparam integer PH_W = HIGH_W + EST_W;
  localparam integer PL_W = LOW_W + 1 + EST_W;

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

  wire signed [HIGH_W-1:0] a0_i_high = a0_i_reg[WEIGHT_W-1:LOW_W];
  wire signed [HIGH_W-1:0] a0_q_high = a0_q_reg[WEIGHT_W-1:LOW_W];
  wire signed [HIGH_W-1:0] a1_i_high = a1_i_reg[WEIGHT_W-1:LOW_W];
  wire signed [HIGH_W-1:0] a1_q_high = a1_q_reg[WEIGHT_W-1:LOW_W];
  wire signed [LOW_W:0] a0_i_low = $signed({1'b0, a0_i_reg[LOW_W-1:0]});
  wire signed [LOW_W:0] a0_q_low = $signed({1'b0, a0_q_reg[LOW_W-1:0]});
  wire signed [LOW_W:0] a1_i_low = $signed({1'b0, a1_i_reg[LOW_W-1:0]});
  wire signed [LOW_W:0] a1_q_low = $signed({1'b0, a1_q_reg[LOW_W-1:0]});

  reg signed [PH_W-1:0] p0h_i_reg;
  reg signed [PH_W-1:0] p0h_q_reg;
  reg signed [PH_W-1:0] p1h_i_reg;
  reg signed [PH_W-1:0] p1h_q_reg;
  reg signed [PL_W-1:0] p0l_i_reg;
  reg signed [PL_W-1:0] p0l_q_reg;
  reg signed [PL_W-1:0] p1l_i_reg;
  reg signed [PL_W-1:0] p1l_q_reg;
  reg signed [SUM_W-1:0] v_i_reg;
  reg signed [SUM_W-1:0] v_q_reg;

  // partial products of the weighted estimates
  always @(posedge clk) begin
    p0h_i_reg <= a0_i_high * h0_i;
    p0h_q_reg <= a0_q_high * h0_q;
    p1h_i_reg <= a1_i_high * h1_i;
    p1h_q_reg <= a1_q_high * h1_q;
    p0l_i_reg <= a0_i_low * h0_i;
    p0l_q_reg <= a0_q_low * h0_q;
    p1l_i_reg <= a1_i_low * h1_i;
    p1l_q_reg <= a1_q_low * h1_q;
  end

  // exact sum: (a_high * 2^LOW_W + a_low) * h for both estimates
  function automatic signed [SUM_W-1:0] sum_parts;
    input signed [PH_W-1:0] h0_part;
    input signed [PH_W-1:0] h1_part;
    input signed [PL_W-1:0] l0_part;
    input signed [PL_W-1:0] l1_part;
    reg signed [SUM_W-1:0] high;
    reg signed [SUM_W-1:0] low;
    begin
      high = $signed({{(SUM_W - PH_W - LOW_W) {h0_part[PH_W-1]}}, h0_part, {LOW_W{1'b0}}}) +
          $signed({{(SUM_W - PH_W - LOW_W) {h1_part[PH_W-1]}}, h1_part, {LOW_W{1'b0}}});
      low = $signed({{(SUM_W - PL_W) {l0_part[PL_W-1]}}, l0_part}) +
          $signed({{(SUM_W - PL_W) {l1_part[PL_W-1]}}, l1_part});
      sum_parts = high + low;
    end
  endfunction

  always @(posedge clk) begin
    v_i_reg <= sum_parts(p0h_i_reg, p1h_i_reg, p0l_i_reg, p1l_i_reg);
    v_q_reg <= sum_parts(p0h_q_reg, p1h_q_reg, p0l_q_reg, p1l_q_reg);
  end

  assign v = {v_q_reg, v_i_reg};

endmodule
