`include "mqr_defs.vh"

module mqr_ip_weights #(
    parameter integer NUM_TAPS = 2,
    parameter integer GAMMA_W  = 27,
    parameter integer W1_W     = 26,
    parameter integer WEIGHT_W = 28,
    parameter integer FRAC_W   = 24
) (
    input wire clk,

    input wire [`MQR_MAX_PORTS*NUM_TAPS-1:0] used,
    input wire [`MQR_MAX_PORTS*NUM_TAPS*GAMMA_W-1:0] gamma,
    input wire [`MQR_MAX_PORTS*NUM_TAPS*W1_W-1:0] w1,

    output reg [`MQR_MAX_PORTS*NUM_TAPS*WEIGHT_W-1:0] a0,
    output reg [`MQR_MAX_PORTS*NUM_TAPS*WEIGHT_W-1:0] a1
);

  localparam integer NB = `MQR_MAX_PORTS * NUM_TAPS;
  // gamma * w1 from two partial products, gamma * w1[25:13] (signed) and
  // gamma * w1[12:0] (unsigned)
  localparam integer LOW_W = W1_W / 2;
  localparam integer HIGH_W = W1_W - LOW_W;
  localparam integer PART_HIGH_W = GAMMA_W + HIGH_W;
  localparam integer PART_LOW_W = GAMMA_W + LOW_W + 1;
  localparam integer PRODUCT_W = GAMMA_W + W1_W;
  localparam integer SUM_W = PRODUCT_W + 1;
  localparam [SUM_W-1:0] HALF = {{(SUM_W - FRAC_W) {1'b0}}, 1'b1, {(FRAC_W - 1) {1'b0}}};

  integer b;

  // stage s0: partial products
  reg [NB*PART_HIGH_W-1:0] part_high;
  reg [NB*PART_LOW_W-1:0] part_low;
  reg [NB*PART_HIGH_W-1:0] s0_high_reg;
  reg [NB*PART_LOW_W-1:0] s0_low_reg;
  reg [NB*GAMMA_W-1:0] s0_gamma_reg;
  reg [NB-1:0] s0_used_reg;
  reg signed [GAMMA_W-1:0] tap_gamma;
  reg [W1_W-1:0] tap_w1;

  always @(*) begin
    for (b = 0; b < NB; b = b + 1) begin
      tap_gamma = gamma[b*GAMMA_W+:GAMMA_W];
      tap_w1 = w1[b*W1_W+:W1_W];
      part_high[b*PART_HIGH_W+:PART_HIGH_W] = tap_gamma * $signed(tap_w1[W1_W-1:LOW_W]);
      part_low[b*PART_LOW_W+:PART_LOW_W] = tap_gamma * $signed({1'b0, tap_w1[LOW_W-1:0]});
    end
  end

  always @(posedge clk) begin
    s0_high_reg  <= part_high;
    s0_low_reg   <= part_low;
    s0_gamma_reg <= gamma;
    s0_used_reg  <= used;
  end

  // stage s1: the product gamma * w1
  reg [NB*PRODUCT_W-1:0] product_next;
  reg [NB*PRODUCT_W-1:0] s1_product_reg;
  reg [NB*GAMMA_W-1:0] s1_gamma_reg;
  reg [NB-1:0] s1_used_reg;
  reg signed [PRODUCT_W-1:0] high_wide;
  reg signed [PRODUCT_W-1:0] low_wide;

  always @(*) begin
    for (b = 0; b < NB; b = b + 1) begin
      high_wide = {
        {(PRODUCT_W - PART_HIGH_W - LOW_W) {s0_high_reg[b*PART_HIGH_W+PART_HIGH_W-1]}},
        s0_high_reg[b*PART_HIGH_W+:PART_HIGH_W],
        {LOW_W{1'b0}}
      };
      low_wide = {
        {(PRODUCT_W - PART_LOW_W) {s0_low_reg[b*PART_LOW_W+PART_LOW_W-1]}},
        s0_low_reg[b*PART_LOW_W+:PART_LOW_W]
      };
      product_next[b*PRODUCT_W+:PRODUCT_W] = high_wide + low_wide;
    end
  end

  always @(posedge clk) begin
    s1_product_reg <= product_next;
    s1_gamma_reg   <= s0_gamma_reg;
    s1_used_reg    <= s0_used_reg;
  end

  // stage s2: a1 = (p + 2^23) >>> 24 and a0 = gamma - a1, the latter formed
  // as (gamma * 2^24 - p + 2^23 - 1) >>> 24 so that both adds run side by
  // side; zero for an unused tap
  reg [NB*WEIGHT_W-1:0] a0_next;
  reg [NB*WEIGHT_W-1:0] a1_next;
  reg signed [SUM_W-1:0] product;
  reg signed [SUM_W-1:0] gamma_wide;
  reg signed [SUM_W-1:0] sum0;
  reg signed [SUM_W-1:0] sum1;

  always @(*) begin
    for (b = 0; b < NB; b = b + 1) begin
      product = {s1_product_reg[b*PRODUCT_W+PRODUCT_W-1], s1_product_reg[b*PRODUCT_W+:PRODUCT_W]};
      gamma_wide = {
        {(SUM_W - GAMMA_W - FRAC_W) {s1_gamma_reg[b*GAMMA_W+GAMMA_W-1]}},
        s1_gamma_reg[b*GAMMA_W+:GAMMA_W],
        {FRAC_W{1'b0}}
      };
      sum1 = product + $signed(HALF);
      sum0 = gamma_wide - product + $signed(HALF - 1'b1);
      a1_next[b*WEIGHT_W+:WEIGHT_W] = s1_used_reg[b] ? sum1[FRAC_W+:WEIGHT_W] : {WEIGHT_W{1'b0}};
      a0_next[b*WEIGHT_W+:WEIGHT_W] = s1_used_reg[b] ? sum0[FRAC_W+:WEIGHT_W] : {WEIGHT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    a0 <= a0_next;
    a1 <= a1_next;
  end

endmodule
