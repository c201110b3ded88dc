`include "mqr_defs.vh"

// the pool, and with two layers the product m r on it, take one operation a cycle
module mqr_eq_solve_subst_checker #(
    parameter int NDP = 1,
    parameter int NCP = 1,
    parameter int NP = 1,
    parameter int G_ON_POOL = 0
) (
    input logic clk,
    input logic rst_n,
    input logic [NDP*NCP-1:0] pool_busy,
    input logic [NP-1:0] mr_busy
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  for (genvar d = 0; d < NDP; d++) begin : g_unit
    if (d == 0 && G_ON_POOL != 0) begin : g_shared
      pool_alone :
      assert property ($onehot0({mr_busy, pool_busy[d*NCP+:NCP]}));
    end else begin : g_own
      pool_alone :
      assert property ($onehot0(pool_busy[d*NCP+:NCP]));
    end
  end

  mr_alone :
  assert property ($onehot0(mr_busy));

endmodule

bind mqr_eq_solve_subst mqr_eq_solve_subst_checker #(
    .NDP      (NDP),
    .NCP      (NCP),
    .NP       (NP),
    .G_ON_POOL(G_ON_POOL)
) u_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .pool_busy(pool_busy),
    .mr_busy  (mr_busy)
);
