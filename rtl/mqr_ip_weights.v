`include "mqr_defs.vh"

module mqr_ip_weights #(
    parameter integer NUM_TAPS = 2,
    parameter integer ALPHA_W  = 18,
    parameter integer WEIGHT_W = 21,
    parameter integer SCALED_W = 22,
    parameter integer GAIN_W   = 3
) (
    input wire clk,

    input wire [`MQR_MAX_PORTS*NUM_TAPS-1:0] used,
    input wire [`MQR_MAX_PORTS*NUM_TAPS*ALPHA_W-1:0] alpha,
    input wire [`MQR_MAX_PORTS*NUM_TAPS*18-1:0] w1,

    output reg [`MQR_MAX_PORTS*NUM_TAPS*SCALED_W-1:0] scaled0,
    output reg [`MQR_MAX_PORTS*NUM_TAPS*SCALED_W-1:0] scaled1,
    output reg [`MQR_MAX_PORTS*GAIN_W-1:0] gain_reg
);

  localparam integer NP = `MQR_MAX_PORTS;
  localparam integer NB = NP * NUM_TAPS;
  // alpha * w is formed from two partial products, alpha * w[18:10] (signed)
  // and alpha * w[9:0] (unsigned)
  localparam integer LOW_W = 10;
  localparam integer PART_W = ALPHA_W + LOW_W;
  localparam integer PRODUCT_W = PART_W + LOW_W + 1;
  localparam integer Q_W = WEIGHT_W + 18;
  localparam integer ABS_W = WEIGHT_W + 1;
  localparam integer SUM_W = ABS_W + 1;
  localparam signed [17:0] INV_SQRT2 = 18'sd92682;

  integer b;
  integer p;
  integer t;

  // stage s0: partial products of alpha * w1
  reg [NB*PART_W-1:0] part_hi1;
  reg [NB*PART_W-1:0] part_lo1;
  reg [NB*PART_W-1:0] s0_hi1_reg;
  reg [NB*PART_W-1:0] s0_lo1_reg;
  reg [NB*ALPHA_W-1:0] s0_alpha_reg;
  reg [NB-1:0] s0_used_reg;
  reg signed [ALPHA_W-1:0] tap_alpha;
  reg signed [18:0] weight1;

  always @(*) begin
    for (b = 0; b < NB; b = b + 1) begin
      tap_alpha = alpha[b*ALPHA_W+:ALPHA_W];
      weight1 = {w1[b*18+17], w1[b*18+:18]};
      part_hi1[b*PART_W+:PART_W] = tap_alpha * $signed(weight1[18:LOW_W]);
      part_lo1[b*PART_W+:PART_W] = tap_alpha * $signed({1'b0, weight1[LOW_W-1:0]});
    end
  end

  always @(posedge clk) begin
    s0_hi1_reg   <= part_hi1;
    s0_lo1_reg   <= part_lo1;
    s0_alpha_reg <= alpha;
    s0_used_reg  <= used;
  end

  // stage s1: (alpha * w + 8192) >>> 14, zero for an unused tap
  // alpha * w0 is taken as alpha * 65536 - alpha * w1 from the w1 partial
  // products, which keeps the subtraction of w1 off the multiplier inputs
  reg signed [PRODUCT_W-1:0] alpha_wide;
  reg signed [PRODUCT_W-1:0] high1;
  reg signed [PRODUCT_W-1:0] low1;
  reg signed [PRODUCT_W-1:0] product0;
  reg signed [PRODUCT_W-1:0] product1;

  reg [NB*WEIGHT_W-1:0] weight_next0;
  reg [NB*WEIGHT_W-1:0] weight_next1;
  reg [NB*WEIGHT_W-1:0] s1_a0_reg;
  reg [NB*WEIGHT_W-1:0] s1_a1_reg;

  always @(*) begin
    for (b = 0; b < NB; b = b + 1) begin
      alpha_wide = {{(PRODUCT_W - ALPHA_W) {s0_alpha_reg[b*ALPHA_W+ALPHA_W-1]}}, s0_alpha_reg[b*ALPHA_W+:ALPHA_W]};
      high1 = {{(PRODUCT_W - PART_W) {s0_hi1_reg[b*PART_W+PART_W-1]}}, s0_hi1_reg[b*PART_W+:PART_W]};
      low1 = {{(PRODUCT_W - PART_W) {s0_lo1_reg[b*PART_W+PART_W-1]}}, s0_lo1_reg[b*PART_W+:PART_W]};
      product0 = (alpha_wide <<< 16) - (high1 <<< LOW_W) - low1 + 8192;
      product1 = (high1 <<< LOW_W) + low1 + 8192;
      weight_next0[b*WEIGHT_W+:WEIGHT_W] = s0_used_reg[b] ? product0[14+:WEIGHT_W] : {WEIGHT_W{1'b0}};
      weight_next1[b*WEIGHT_W+:WEIGHT_W] = s0_used_reg[b] ? product1[14+:WEIGHT_W] : {WEIGHT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    s1_a0_reg <= weight_next0;
    s1_a1_reg <= weight_next1;
  end

  // stage s2: |a0| + |a1| of each tap, and a * 92682
  reg [NB*ABS_W-1:0] abs_next;
  reg [NB*Q_W-1:0] q_next0;
  reg [NB*Q_W-1:0] q_next1;
  reg [NB*ABS_W-1:0] s2_abs_reg;
  reg [NB*Q_W-1:0] s2_q0_reg;
  reg [NB*Q_W-1:0] s2_q1_reg;
  reg signed [WEIGHT_W-1:0] a0;
  reg signed [WEIGHT_W-1:0] a1;
  reg [WEIGHT_W-1:0] abs0;
  reg [WEIGHT_W-1:0] abs1;

  always @(*) begin
    for (b = 0; b < NB; b = b + 1) begin
      a0 = s1_a0_reg[b*WEIGHT_W+:WEIGHT_W];
      a1 = s1_a1_reg[b*WEIGHT_W+:WEIGHT_W];
      abs0 = a0[WEIGHT_W-1] ? -a0 : a0;
      abs1 = a1[WEIGHT_W-1] ? -a1 : a1;
      abs_next[b*ABS_W+:ABS_W] = {1'b0, abs0} + {1'b0, abs1};
      q_next0[b*Q_W+:Q_W] = a0 * INV_SQRT2;
      q_next1[b*Q_W+:Q_W] = a1 * INV_SQRT2;
    end
  end

  always @(posedge clk) begin
    s2_abs_reg <= abs_next;
    s2_q0_reg  <= q_next0;
    s2_q1_reg  <= q_next1;
  end

  // stage s3: gain class of each port and (q + 2^14) >>> 15
  reg [NP*GAIN_W-1:0] gain_next;
  reg [SUM_W-1:0] port_sum;
  reg signed [Q_W-1:0] q_round0;
  reg signed [Q_W-1:0] q_round1;

  always @(*) begin
    for (p = 0; p < NP; p = p + 1) begin
      port_sum = {SUM_W{1'b0}};
      for (t = 0; t < NUM_TAPS; t = t + 1) begin
        port_sum = port_sum + {1'b0, s2_abs_reg[(p*NUM_TAPS+t)*ABS_W+:ABS_W]};
      end
      if (port_sum <= 23'd65536) begin
        gain_next[p*GAIN_W+:GAIN_W] = 3'd0;
      end else if (port_sum <= 23'd131072) begin
        gain_next[p*GAIN_W+:GAIN_W] = 3'd1;
      end else if (port_sum <= 23'd262144) begin
        gain_next[p*GAIN_W+:GAIN_W] = 3'd2;
      end else if (port_sum <= 23'd524288) begin
        gain_next[p*GAIN_W+:GAIN_W] = 3'd3;
      end else begin
        gain_next[p*GAIN_W+:GAIN_W] = 3'd4;
      end
    end
    for (b = 0; b < NB; b = b + 1) begin
      q_round0 = $signed(s2_q0_reg[b*Q_W+:Q_W]) + 16384;
      q_round1 = $signed(s2_q1_reg[b*Q_W+:Q_W]) + 16384;
      scaled0[b*SCALED_W+:SCALED_W] = q_round0[15+:SCALED_W];
      scaled1[b*SCALED_W+:SCALED_W] = q_round1[15+:SCALED_W];
    end
  end

  always @(posedge clk) begin
    gain_reg <= gain_next;
  end

endmodule
