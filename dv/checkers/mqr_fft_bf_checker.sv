`include "mqr_defs.vh"

module mqr_fft_bf_checker #(
    parameter int LOG_DELAY = 10,
    parameter int DATA_W = 20,
    parameter int OUT_W = 20
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      bypass,
    input logic                      butterfly,
    input logic                      held_valid,
    input logic [`MQR_BIN_IDX_W-1:0] held_pos,
    input logic [`MQR_BIN_IDX_W-1:0] in_pos,
    input logic [        DATA_W+1:0] sum_re,
    input logic [        DATA_W+1:0] sum_im,
    input logic [        DATA_W+1:0] diff_re,
    input logic [        DATA_W+1:0] diff_im
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic bit fits(logic [DATA_W+1:0] value, int width);
    logic [DATA_W+1:0] top = value >> (width - 1);
    return (top == '0) || (top == {(DATA_W + 2) {1'b1}} >> (width - 1));
  endfunction

  // the size rule keeps a bypassed sample clear of the line
  a_no_collision :
  assert property (bypass |-> !held_valid);

  // the partner of a butterfly is the sample D earlier in the same block
  a_partner :
  assert property (butterfly |-> held_valid && held_pos == (in_pos & ~(11'd1 << LOG_DELAY)));

  // the scaling keeps every result in its width
  a_sum_fits :
  assert property (butterfly |-> fits(sum_re, OUT_W) && fits(sum_im, OUT_W));
  a_diff_fits :
  assert property (butterfly |-> fits(diff_re, OUT_W) && fits(diff_im, OUT_W));

endmodule

bind mqr_fft_bf mqr_fft_bf_checker #(
    .LOG_DELAY(LOG_DELAY),
    .DATA_W   (DATA_W),
    .OUT_W    (OUT_W)
) u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .bypass    (bypass),
    .butterfly (butterfly),
    .held_valid(held_valid),
    .held_pos  (held_pos),
    .in_pos    (in_pos),
    .sum_re    (sum_re_scaled),
    .sum_im    (sum_im_scaled),
    .diff_re   (diff_re_scaled),
    .diff_im   (diff_im_scaled)
);
