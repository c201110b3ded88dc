`include "mqr_defs.vh"

module mqr_rb_est_guard_checker #(
    parameter int REF_W = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clear,
    input logic               est_done,
    input logic [        7:0] done_hit,
    input logic [        7:0] alloc_take,
    input logic [        7:0] free_ref,
    input logic [        7:0] occ_valid_reg,
    input logic [        7:0] occ_done_reg,
    input logic [8*REF_W-1:0] ref_now_reg,
    input logic [8*REF_W-1:0] ref_next_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // every est_done names one unread crs symbol whose estimates are awaited
  done_named :
  assert property (est_done && !clear |-> $onehot(done_hit));

  for (genvar k = 0; k < 8; k++) begin : g_slot
    // an estimate slot is never taken twice: its older occupant has been read
    // and no unread symbol refers to it
    slot_once :
    assert property (alloc_take[k] && !clear |-> !occ_valid_reg[k] && (ref_now_reg[k*REF_W+:REF_W] == '0));
    done_needs_occupant :
    assert property (occ_done_reg[k] |-> occ_valid_reg[k]);
    ref_no_underflow :
    assert property (free_ref[k] && !clear |-> ref_now_reg[k*REF_W+:REF_W] != '0);
    ref_no_overflow :
    assert property (ref_now_reg[k*REF_W+:REF_W] != '1 && ref_next_reg[k*REF_W+:REF_W] != '1);
  end

endmodule

bind mqr_rb_est_guard mqr_rb_est_guard_checker #(
    .REF_W(REF_W)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .est_done     (est_done),
    .done_hit     (done_hit),
    .alloc_take   (alloc_take),
    .free_ref     (free_ref),
    .occ_valid_reg(occ_valid_reg),
    .occ_done_reg (occ_done_reg),
    .ref_now_reg  (ref_now_reg),
    .ref_next_reg (ref_next_reg)
);
