module mqr_crs_mult #(
    parameter integer A_W     = 18,
    parameter integer B_W     = 18,
    parameter integer PIECE_W = 9
) (
    input wire clk,

    input wire signed [A_W-1:0] a,
    input wire signed [B_W-1:0] b,

    output reg signed [A_W+B_W-1:0] product_reg
);

  localparam integer PROD_W = A_W + B_W;
  localparam integer A_LOW_W = A_W / 2;
  localparam integer A_HIGH_W = A_W - A_LOW_W;
  localparam integer PIECES = (B_W + PIECE_W - 1) / PIECE_W;
  localparam integer TOP_LSB = (PIECES - 1) * PIECE_W;
  localparam integer TOP_W = B_W - TOP_LSB;

  // a in two halves and b in pieces of PIECE_W bits from the bottom, so that
  // each partial product is short; the parts are joined in the next stage
  wire signed [A_HIGH_W-1:0] a_high = a[A_W-1:A_LOW_W];
  wire signed [A_LOW_W:0] a_low = {1'b0, a[A_LOW_W-1:0]};
  wire signed [PROD_W-1:0] joined[0:2*PIECES];

  assign joined[0] = {PROD_W{1'b0}};

  genvar n;
  generate
    for (n = 0; n < PIECES; n = n + 1) begin : g_piece
      localparam integer LSB = n * PIECE_W;
      localparam integer WIDTH = (n == PIECES - 1) ? TOP_W : PIECE_W;
      wire signed [WIDTH:0] piece;
      reg signed [A_HIGH_W+WIDTH:0] part_high_reg;
      reg signed [A_LOW_W+WIDTH+1:0] part_low_reg;
      wire signed [PROD_W-1:0] high_wide = {
        {(PROD_W - A_HIGH_W - WIDTH - 1) {part_high_reg[A_HIGH_W+WIDTH]}}, part_high_reg
      };
      wire signed [PROD_W-1:0] low_wide = {
        {(PROD_W - A_LOW_W - WIDTH - 2) {part_low_reg[A_LOW_W+WIDTH+1]}}, part_low_reg
      };

      // the top piece keeps the sign of b
      if (n == PIECES - 1) begin : g_top
        assign piece = {b[B_W-1], b[B_W-1:LSB]};
      end else begin : g_low
        assign piece = {1'b0, b[LSB+:WIDTH]};
      end

      always @(posedge clk) begin
        part_high_reg <= a_high * piece;
        part_low_reg  <= a_low * piece;
      end

      assign joined[2*n+1] = joined[2*n] + (low_wide <<< LSB);
      assign joined[2*n+2] = joined[2*n+1] + (high_wide <<< (LSB + A_LOW_W));
    end
  endgenerate

  always @(posedge clk) begin
    product_reg <= joined[2*PIECES];
  end

endmodule
