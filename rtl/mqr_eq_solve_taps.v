module mqr_eq_solve_taps #(
    parameter integer W = 1,
    parameter integer DEPTH = 1
) (
    input wire clk,
    input wire [W-1:0] in,
    output wire [(DEPTH+1)*W-1:0] taps
);

  // tap k is the input of k cycles ago; tap 0 is the input itself
  reg [W-1:0] pipe_reg[1:DEPTH];
  integer k;

  always @(posedge clk) begin
    pipe_reg[1] <= in;
    for (k = 2; k <= DEPTH; k = k + 1) begin
      pipe_reg[k] <= pipe_reg[k-1];
    end
  end

  assign taps[0+:W] = in;

  genvar t;

  generate
    for (t = 1; t <= DEPTH; t = t + 1) begin : g_tap
      assign taps[t*W+:W] = pipe_reg[t];
    end
  endgenerate

endmodule
