`include "mqr_defs.vh"

// the l multiplier, with the components of a guest column, and each dot
// unit of a column take one operation a cycle
module mqr_eq_solve_col_checker #(
    parameter int NL = 1,
    parameter int NDU = 1,
    parameter int NC = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [NL-1:0] l_busy,
    input logic [NDU*NC-1:0] dot_busy
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  l_alone :
  assert property ($onehot0(l_busy));

  for (genvar d = 0; d < NDU; d++) begin : g_unit
    dot_alone :
    assert property ($onehot0(dot_busy[d*NC+:NC]));
  end

endmodule

bind mqr_eq_solve_col mqr_eq_solve_col_checker #(
    .NL (NL + 1),
    .NDU(NDU),
    .NC (NC)
) u_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .l_busy  ({l_guest_busy, l_busy}),
    .dot_busy(dot_busy)
);
