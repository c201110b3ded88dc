module mqr_eq_recip (
    input wire clk,
    input wire [15:0] x,
    output wire [17:0] r
);

  wire [16:0] seed;

  mqr_eq_recip_rom u_recip_rom (
      .index(x[14:7]),
      .seed (seed)
  );

  reg [15:0] x_reg;
  reg [16:0] seed_reg;
  reg [16:0] seed_d1_reg;
  reg [16:0] seed_d2_reg;
  reg [16:0] seed_d3_reg;
  reg [32:0] prod_reg;
  reg signed [12:0] delta_reg;
  reg signed [30:0] corr_reg;
  reg [17:0] r_reg;

  wire signed [33:0] error = $signed({1'b0, 33'h1_0000_0000}) - $signed({1'b0, prod_reg});
  wire signed [30:0] corr_round = corr_reg + 31'sd524288;

  // seed, one newton-raphson step
  always @(posedge clk) begin
    x_reg <= x;
    seed_reg <= seed;
    prod_reg <= x_reg * seed_reg;
    seed_d1_reg <= seed_reg;
    delta_reg <= error[24:12];
    seed_d2_reg <= seed_d1_reg;
    corr_reg <= $signed({1'b0, seed_d2_reg}) * delta_reg;
    seed_d3_reg <= seed_d2_reg;
    r_reg <= {1'b0, seed_d3_reg} + {{7{corr_round[30]}}, corr_round[30:20]};
  end

  assign r = r_reg;

endmodule
