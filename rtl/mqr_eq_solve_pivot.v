`include "mqr_defs.vh"
`include "mqr_eq_defs.vh"

module mqr_eq_solve_pivot (
    input wire clk,
    input wire signed [`MQR_GRAM_W-1:0] diag,
    output wire [`MQR_EQ_RECIP_W-1:0] recip,
    output wire [`MQR_SOLVE_KD_W-1:0] kd
);

  localparam integer GW = `MQR_GRAM_W;
  localparam integer KD_W = `MQR_SOLVE_KD_W;
  localparam integer RECIP_LAT = 5;

  // pivot floor of 1
  reg [GW-2:0] pivot_reg;

  always @(posedge clk) begin
    pivot_reg <= (diag < $signed({{(GW - 1) {1'b0}}, 1'b1})) ? {{(GW - 2) {1'b0}}, 1'b1} :
        diag[GW-2:0];
  end

  wire [`MQR_EQ_NORM_W-1:0] pivot_n;
  wire [5:0] pivot_k;

  mqr_eq_solve_norm #(
      .X_W (GW - 1),
      .XN_W(`MQR_EQ_NORM_W)
  ) u_norm (
      .clk(clk),
      .x  (pivot_reg),
      .xn (pivot_n),
      .k  (pivot_k)
  );

  mqr_eq_recip #(
      .X_W(`MQR_EQ_NORM_W)
  ) u_recip (
      .clk(clk),
      .x  (pivot_n),
      .r  (recip)
  );

  mqr_eq_solve_delay #(
      .W    (KD_W),
      .DEPTH(RECIP_LAT)
  ) u_kd_delay (
      .clk(clk),
      .in (pivot_k[KD_W-1:0]),
      .out(kd)
  );

endmodule
