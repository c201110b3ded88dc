module mqr_crs_mult #(
    parameter integer A_W   = 18,
    parameter integer B_W   = 18,
    parameter integer LOW_W = 9
) (
    input wire clk,

    input wire signed [A_W-1:0] a,
    input wire signed [B_W-1:0] b,

    output reg signed [A_W+B_W-1:0] product_reg
);

  localparam integer HIGH_W = B_W - LOW_W;
  localparam integer PROD_W = A_W + B_W;

  // two partial products, b split at LOW_W, joined in the next stage
  wire signed [HIGH_W-1:0] b_high = b[B_W-1:LOW_W];
  wire signed [LOW_W:0] b_low = {1'b0, b[LOW_W-1:0]};

  reg signed [A_W+HIGH_W-1:0] high_reg;
  reg signed [A_W+LOW_W:0] low_reg;

  always @(posedge clk) begin
    high_reg <= a * b_high;
    low_reg  <= a * b_low;
  end

  always @(posedge clk) begin
    product_reg <= {high_reg, {LOW_W{1'b0}}} + {{(PROD_W - A_W - LOW_W - 1) {low_reg[A_W+LOW_W]}}, low_reg};
  end

endmodule
