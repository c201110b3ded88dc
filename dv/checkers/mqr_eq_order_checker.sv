`include "mqr_defs.vh"

module mqr_eq_order_checker #(
    parameter int FIFO_DEPTH = 8,
    parameter int CHUNKS = 1
) (
    input logic clk,
    input logic rst_n,
    input logic in_accept,
    input logic in_mmse,
    input logic in_keep_mmse,
    input logic mmse_free,
    input logic mmse_idle,
    input logic other_idle,
    input logic sfbc_valid,
    input logic mmse_valid,
    input logic fifo_in_valid,
    input logic fifo_in_ready,
    input logic [$clog2(FIFO_DEPTH+1)-1:0] fifo_level,
    input logic [CHUNKS*$clog2(FIFO_DEPTH+1)-1:0] chunk_level,
    input logic [$clog2(FIFO_DEPTH+1)-1:0] inflight_reg,
    input logic [$clog2(FIFO_DEPTH+1)-1:0] mmse_inflight_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // credits keep the fifo from filling
  fifo_no_overflow :
  assert property (fifo_in_valid |-> fifo_in_ready);
  credit_bound :
  assert property (int'(fifo_level) + int'(inflight_reg) <= FIFO_DEPTH);

  // the two paths take turns and never write together
  paths_exclusive :
  assert property (!(sfbc_valid && mmse_valid));
  mmse_accept_alone :
  assert property (in_keep_mmse |-> other_idle && mmse_free);
  legacy_accept_alone :
  assert property (in_accept && !in_mmse |-> mmse_idle);
  mmse_inflight_bound :
  assert property (mmse_inflight_reg <= inflight_reg);
  mmse_written_counted :
  assert property (mmse_valid |-> mmse_inflight_reg != '0);

  for (genvar n = 0; n < CHUNKS; n++) begin : g_chunk
    fifos_in_step :
    assert property (chunk_level[n*$clog2(FIFO_DEPTH+1)+:$clog2(FIFO_DEPTH+1)] == fifo_level);
  end

  mmse_result_written :
  cover property (mmse_valid);

endmodule

bind mqr_eq_order mqr_eq_order_checker #(
    .FIFO_DEPTH(FIFO_DEPTH),
    .CHUNKS    (CHUNKS)
) u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .in_accept        (in_accept),
    .in_mmse          (in_mmse),
    .in_keep_mmse     (in_keep_mmse),
    .mmse_free        (mmse_free),
    .mmse_idle        (mmse_idle),
    .other_idle       (other_idle),
    .sfbc_valid       (sfbc_valid),
    .mmse_valid       (mmse_valid),
    .fifo_in_valid    (fifo_in_valid),
    .fifo_in_ready    (fifo_in_ready),
    .fifo_level       (fifo_level),
    .chunk_level      (chunk_level),
    .inflight_reg     (inflight_reg),
    .mmse_inflight_reg(mmse_inflight_reg)
);
