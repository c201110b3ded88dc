`include "mqr_defs.vh"

module mqr_rb_est_guard_checker #(
    parameter int REF_W = 5,
    parameter int HOLD_DEPTH = 12
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clear,
    input logic               est_done,
    input logic [        7:0] done_hit,
    input logic [        7:0] alloc_take,
    input logic [        7:0] free_ref,
    input logic [        7:0] release_ref,
    input logic               hold_push,
    input logic               hold_pop,
    input logic               release_reg,
    input logic [        3:0] hold_level_reg,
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
    assert property (!clear |-> ref_now_reg[k*REF_W+:REF_W] >= REF_W'(free_ref[k]) + REF_W'(release_ref[k]));
    ref_no_overflow :
    assert property (ref_now_reg[k*REF_W+:REF_W] != '1 && ref_next_reg[k*REF_W+:REF_W] != '1);
  end

  // the references of read symbols wait for the interpolator's release in a
  // queue that never overflows, and a release always finds one
  hold_no_overflow :
  assert property (!clear && hold_push && !hold_pop |-> hold_level_reg < 4'(HOLD_DEPTH));
  hold_bound :
  assert property (hold_level_reg <= 4'(HOLD_DEPTH));
  release_needs_symbol :
  assert property (release_reg && !clear |-> hold_level_reg != '0);
  hold_filled :
  cover property (hold_level_reg >= 4'd2);

endmodule

bind mqr_rb_est_guard mqr_rb_est_guard_checker #(
    .REF_W     (REF_W),
    .HOLD_DEPTH(HOLD_DEPTH)
) u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (clear),
    .est_done      (est_done),
    .done_hit      (done_hit),
    .alloc_take    (alloc_take),
    .free_ref      (free_ref),
    .release_ref   (release_ref),
    .hold_push     (hold_push),
    .hold_pop      (hold_pop),
    .release_reg   (release_reg),
    .hold_level_reg(hold_level_reg),
    .occ_valid_reg (occ_valid_reg),
    .occ_done_reg  (occ_done_reg),
    .ref_now_reg   (ref_now_reg),
    .ref_next_reg  (ref_next_reg)
);
