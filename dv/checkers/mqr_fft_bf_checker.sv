`include "mqr_defs.vh"

module mqr_fft_bf_checker #(
    parameter int LOG_DELAY = 10,
    parameter int ROTATE = 0,
    parameter int DATA_W = 24,
    parameter int OUT_W = 24
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      in_valid,
    input logic                      in_rotate,
    input logic                      bypass,
    input logic                      butterfly,
    input logic                      held_valid,
    input logic                      held_eos,
    input logic [`MQR_BIN_IDX_W-1:0] held_pos,
    input logic [`MQR_BIN_IDX_W-1:0] in_pos,
    input logic                      held_clip,
    input logic                      in_clip,
    input logic [        DATA_W+1:0] sum_re,
    input logic [        DATA_W+1:0] sum_im,
    input logic                      out_clip,
    input logic [         OUT_W-1:0] out_re,
    input logic [         OUT_W-1:0] out_im
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic bit fits(logic [DATA_W+1:0] value);
    logic [DATA_W+1:0] top = value >> (OUT_W - 1);
    return (top == '0) || (top == {(DATA_W + 2) {1'b1}} >> (OUT_W - 1));
  endfunction

  function automatic logic [OUT_W-1:0] clamp(logic [DATA_W+1:0] value);
    if (fits(value)) begin
      return value[OUT_W-1:0];
    end
    return value[DATA_W+1] ? {1'b1, {(OUT_W - 1) {1'b0}}} : {1'b0, {(OUT_W - 1) {1'b1}}};
  endfunction

  // the size rule keeps a bypassed sample clear of the line
  a_no_collision :
  assert property (bypass |-> !held_valid);

  // a token in the line leaves in a fill cycle, never as a partner
  a_token_kept :
  assert property (butterfly |-> !held_eos);

  // the partner of a butterfly is the sample D earlier in the same block
  a_partner :
  assert property (butterfly |-> held_valid && held_pos == (in_pos & ~(11'd1 << LOG_DELAY)));

  // a sum that leaves the output width saturates and is flagged, and a flag is never lost
  a_sum_saturates :
  assert property (butterfly |=> out_re == clamp($past(sum_re)) && out_im == clamp($past(sum_im)));
  a_sum_flagged :
  assert property (butterfly && !(fits(sum_re) && fits(sum_im)) |=> out_clip);
  a_flag_kept :
  assert property (butterfly && (held_clip || in_clip) |=> out_clip);

  // the rotation select decoded by the stage before matches the position
  if (ROTATE != 0) begin : g_rotate
    a_rotate_select :
    assert property (in_valid |-> in_rotate == (in_pos[LOG_DELAY] && in_pos[LOG_DELAY+1]));
  end

endmodule

bind mqr_fft_bf mqr_fft_bf_checker #(
    .LOG_DELAY(LOG_DELAY),
    .ROTATE   (ROTATE),
    .DATA_W   (DATA_W),
    .OUT_W    (OUT_W)
) u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_rotate (in_rotate),
    .bypass    (bypass),
    .butterfly (butterfly),
    .held_valid(held_valid),
    .held_eos  (held_eos),
    .held_pos  (held_pos),
    .in_pos    (in_pos),
    .held_clip (held_clip),
    .in_clip   (in_clip),
    .sum_re    (sum_re_scaled),
    .sum_im    (sum_im_scaled),
    .out_clip  (out_clip),
    .out_re    (out_re),
    .out_im    (out_im)
);
