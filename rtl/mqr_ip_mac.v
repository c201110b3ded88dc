`include "mqr_defs.vh"

module mqr_ip_mac #(
    parameter integer WEIGHT_W = 20
) (
    input wire clk,
    input wire signed [WEIGHT_W-1:0] a0,
    input wire signed [WEIGHT_W-1:0] a1,
    input wire [`MQR_RE_W-1:0] h0,
    input wire [`MQR_RE_W-1:0] h1,
    output wire [`MQR_RE_W-1:0] h
);

  localparam integer BIN_W = `MQR_BIN_W;
  localparam integer PROD_W = BIN_W + WEIGHT_W;
  localparam integer FRAC_W = 18;
  localparam integer SUM_W = PROD_W + 1;
  localparam signed [BIN_W-1:0] BIN_MAX = {1'b0, {(BIN_W - 1) {1'b1}}};
  localparam signed [BIN_W-1:0] BIN_MIN = {1'b1, {(BIN_W - 1) {1'b0}}};

  wire signed [BIN_W-1:0] h0_i = h0[0+:BIN_W];
  wire signed [BIN_W-1:0] h0_q = h0[BIN_W+:BIN_W];
  wire signed [BIN_W-1:0] h1_i = h1[0+:BIN_W];
  wire signed [BIN_W-1:0] h1_q = h1[BIN_W+:BIN_W];

  reg signed [PROD_W-1:0] p0_i_reg;
  reg signed [PROD_W-1:0] p0_q_reg;
  reg signed [PROD_W-1:0] p1_i_reg;
  reg signed [PROD_W-1:0] p1_q_reg;
  reg [`MQR_RE_W-1:0] h_reg;

  // weighted estimates
  always @(posedge clk) begin
    p0_i_reg <= a0 * h0_i;
    p0_q_reg <= a0 * h0_q;
    p1_i_reg <= a1 * h1_i;
    p1_q_reg <= a1 * h1_q;
  end

  function automatic [BIN_W-1:0] round_sat;
    input signed [PROD_W-1:0] x0;
    input signed [PROD_W-1:0] x1;
    reg signed [SUM_W-1:0] sum;
    reg signed [SUM_W-FRAC_W-1:0] scaled;
    begin
      sum = x0 + x1 + $signed({{(SUM_W - FRAC_W) {1'b0}}, 1'b1, {(FRAC_W - 1) {1'b0}}});
      scaled = sum[SUM_W-1:FRAC_W];
      if (scaled > $signed({{(SUM_W - FRAC_W - BIN_W) {1'b0}}, BIN_MAX})) begin
        round_sat = BIN_MAX;
      end else if (scaled < $signed({{(SUM_W - FRAC_W - BIN_W) {1'b1}}, BIN_MIN})) begin
        round_sat = BIN_MIN;
      end else begin
        round_sat = scaled[BIN_W-1:0];
      end
    end
  endfunction

  // sum, round and saturate
  always @(posedge clk) begin
    h_reg <= {round_sat(p0_q_reg, p1_q_reg), round_sat(p0_i_reg, p1_i_reg)};
  end

  assign h = h_reg;

endmodule
