`include "mqr_defs.vh"

module mqr_eq_solve_norm #(
    parameter integer X_W  = 24,
    parameter integer XN_W = 16
) (
    input wire clk,
    input wire [X_W-1:0] x,
    output wire [XN_W-1:0] xn,
    output wire [5:0] k
);

  function automatic [5:0] leading_one;
    input [X_W-1:0] value;
    integer i;
    begin
      leading_one = 6'd0;
      for (i = 0; i < X_W; i = i + 1) begin
        if (value[i]) begin
          leading_one = i[5:0];
        end
      end
    end
  endfunction

  localparam integer TOP_INT = X_W - 1;
  localparam [5:0] TOP = TOP_INT[5:0];

  wire [5:0] lead = leading_one(x);
  wire [X_W+XN_W:0] x_up = {x, {(XN_W + 1) {1'b0}}} << (TOP - lead);

  // one bit more than the mantissa from the leading one down, rounded; all
  // ones carry into a new leading one
  wire [XN_W:0] top = x_up[X_W+XN_W-:XN_W+1];
  wire carry = &top;
  wire [XN_W:0] rounded = {1'b0, top[XN_W:1]} + {{XN_W{1'b0}}, top[0]};

  reg [XN_W-1:0] xn_reg;
  reg [5:0] k_reg;

  always @(posedge clk) begin
    xn_reg <= carry ? {1'b1, {(XN_W - 1) {1'b0}}} : rounded[XN_W-1:0];
    k_reg  <= lead + {5'd0, carry};
  end

  assign xn = xn_reg;
  assign k  = k_reg;

endmodule
