module mqr_eq_recip #(
    parameter integer X_W = 16
) (
    input wire clk,
    input wire [X_W-1:0] x,
    output wire [X_W+1:0] r
);

  // X_W is 16, or 20 for the fine reciprocal
  localparam integer FINE = (X_W == 20) ? 1 : 0;
  localparam integer R_W = X_W + 2;
  localparam integer INDEX_W = (FINE != 0) ? 9 : 8;
  localparam integer SEED_W = INDEX_W + 9;
  localparam integer PROD_W = X_W + SEED_W;
  localparam integer DELTA_LSB = (FINE != 0) ? 14 : 12;
  localparam integer DELTA_W = (FINE != 0) ? 15 : 13;
  localparam integer CORR_W = SEED_W + DELTA_W + 1;
  localparam integer SEED_SHIFT = R_W - SEED_W - 1;

  wire [SEED_W-1:0] seed;

  mqr_eq_recip_rom #(
      .INDEX_W(INDEX_W)
  ) u_recip_rom (
      .index(x[X_W-2-:INDEX_W]),
      .seed (seed)
  );

  reg [X_W-1:0] x_reg;
  reg [SEED_W-1:0] seed_reg;
  reg [SEED_W-1:0] seed_d1_reg;
  reg [SEED_W-1:0] seed_d2_reg;
  reg [SEED_W-1:0] seed_d3_reg;
  reg [PROD_W-1:0] prod_reg;
  reg signed [DELTA_W-1:0] delta_reg;
  reg signed [CORR_W-1:0] corr_reg;
  reg [R_W-1:0] r_reg;

  localparam [PROD_W:0] ONE = {2'b01, {(PROD_W - 1) {1'b0}}};
  localparam signed [CORR_W-1:0] CORR_HALF = 1 << 19;

  wire signed [PROD_W:0] error = $signed(ONE) - $signed({1'b0, prod_reg});
  wire signed [CORR_W-1:0] corr_round = corr_reg + CORR_HALF;
  wire signed [CORR_W-21:0] corr_kept = corr_round[CORR_W-1:20];

  // seed, one newton-raphson step
  always @(posedge clk) begin
    x_reg <= x;
    seed_reg <= seed;
    prod_reg <= x_reg * seed_reg;
    seed_d1_reg <= seed_reg;
    delta_reg <= error[DELTA_LSB+:DELTA_W];
    seed_d2_reg <= seed_d1_reg;
    corr_reg <= $signed({1'b0, seed_d2_reg}) * delta_reg;
    seed_d3_reg <= seed_d2_reg;
    r_reg <= ({{(R_W - SEED_W) {1'b0}}, seed_d3_reg} << SEED_SHIFT) + {{(R_W - CORR_W + 20) {corr_kept[CORR_W-21]}}, corr_kept};
  end

  assign r = r_reg;

endmodule
