`include "mqr_defs.vh"

module mqr_eq_solve_dot #(
    parameter integer A_W = 24,
    parameter integer B_W = 24,
    parameter integer ROUND = 16
) (
    input wire clk,
    input wire signed [A_W-1:0] x1,
    input wire signed [B_W-1:0] y1,
    input wire signed [A_W-1:0] x2,
    input wire signed [B_W-1:0] y2,
    input wire minus,
    input wire round,
    output wire signed [A_W+B_W:0] s
);

  // x1 y1 + x2 y2 or x1 y1 - x2 y2, plus 2^(ROUND-1) when round is set;
  // the operands are registered by the caller
  localparam integer P_W = A_W + B_W;
  localparam integer CTRL_LAT = `MQR_SOLVE_MUL_LAT;
  localparam [P_W:0] HALF = {{P_W{1'b0}}, 1'b1} << (ROUND - 1);
  localparam [P_W:0] ONE = {{P_W{1'b0}}, 1'b1};

  wire signed [P_W-1:0] p1;
  wire signed [P_W-1:0] p2;

  mqr_eq_solve_mul #(
      .A_W(A_W),
      .B_W(B_W)
  ) u_p1 (
      .clk(clk),
      .a  (x1),
      .b  (y1),
      .p  (p1)
  );

  mqr_eq_solve_mul #(
      .A_W(A_W),
      .B_W(B_W)
  ) u_p2 (
      .clk(clk),
      .a  (x2),
      .b  (y2),
      .p  (p2)
  );

  wire [1:0] ctrl_at_sum;

  mqr_eq_solve_delay #(
      .W    (2),
      .DEPTH(CTRL_LAT)
  ) u_ctrl (
      .clk(clk),
      .in ({round, minus}),
      .out(ctrl_at_sum)
  );

  wire [P_W:0] p1_x = {p1[P_W-1], p1};
  wire [P_W:0] p2_x = {p2[P_W-1], p2};

  // a difference adds the complement and a carry of one
  wire [P_W:0] sum_b = ctrl_at_sum[0] ? ~p2_x : p2_x;
  wire [P_W:0] sum_c = (ctrl_at_sum[1] ? HALF : {(P_W + 1) {1'b0}}) +
      (ctrl_at_sum[0] ? ONE : {(P_W + 1) {1'b0}});

  mqr_eq_solve_add #(
      .W(P_W + 1)
  ) u_sum (
      .clk(clk),
      .a  (p1_x),
      .b  (sum_b),
      .c  (sum_c),
      .s  (s)
  );

endmodule
