`include "mqr_defs.vh"

module mqr_fft_bf_checker #(
    parameter int LOG_DELAY = 10,
    parameter int ROTATE = 0,
    parameter int DATA_W = 28,
    parameter int OUT_W = 28,
    parameter int SHIFT = 1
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
    input logic [  `MQR_NSIZE_W-1:0] held_nsize,
    input logic [`MQR_BIN_IDX_W-1:0] in_pos,
    input logic [  `MQR_NSIZE_W-1:0] in_nsize,
    input logic                      held_clip,
    input logic                      in_clip,
    input logic [        DATA_W+1:0] sum_re,
    input logic [        DATA_W+1:0] sum_im,
    input logic                      out_clip,
    input logic [         OUT_W-1:0] out_re,
    input logic [         OUT_W-1:0] out_im
);

  localparam int DEPTH = 1 << LOG_DELAY;
  localparam int SUM_W = DATA_W + 2;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // exact sum divided by 2^SHIFT, rounded half to even
  function automatic logic signed [SUM_W-1:0] rounded(logic signed [SUM_W-1:0] value);
    logic signed [SUM_W-1:0] floor_value = value >>> SHIFT;
    int rest = int'(value & ((1 << SHIFT) - 1));
    int half = (1 << SHIFT) / 2;
    if (SHIFT > 0 && (rest > half || (rest == half && floor_value[0]))) begin
      return floor_value + 1;
    end
    return floor_value;
  endfunction

  function automatic bit fits(logic signed [SUM_W-1:0] value);
    return value >= -(64'sd1 <<< (OUT_W - 1)) && value < (64'sd1 <<< (OUT_W - 1));
  endfunction

  function automatic logic [OUT_W-1:0] clamp(logic signed [SUM_W-1:0] value);
    if (fits(value)) begin
      return value[OUT_W-1:0];
    end
    return value[SUM_W-1] ? {1'b1, {(OUT_W - 1) {1'b0}}} : {1'b0, {(OUT_W - 1) {1'b1}}};
  endfunction

  // reference of the position and size that the line does not store
  logic        [`MQR_BIN_IDX_W-1:0] shadow_pos  [DEPTH];
  logic        [  `MQR_NSIZE_W-1:0] shadow_nsize[DEPTH];
  int unsigned                      write_index;

  always_ff @(posedge clk) begin
    shadow_pos[write_index]   <= in_pos;
    shadow_nsize[write_index] <= in_nsize;
    if (!rst_n) begin
      write_index <= 0;
    end else begin
      write_index <= (write_index + 1) % DEPTH;
    end
  end

  wire [`MQR_BIN_IDX_W-1:0] written_pos = shadow_pos[write_index];
  wire [  `MQR_NSIZE_W-1:0] written_nsize = shadow_nsize[write_index];

  // the size rule keeps a bypassed sample clear of the line
  a_no_collision :
  assert property (bypass |-> !held_valid);

  // a token in the line leaves in a fill cycle, never as a partner
  a_token_kept :
  assert property (butterfly |-> !held_eos);

  // the partner of a butterfly is the sample D earlier in the same block
  a_partner :
  assert property (butterfly |-> held_valid && written_pos == (in_pos & ~(11'd1 << LOG_DELAY)) &&
                   written_nsize == in_nsize);

  // an entry leaving outside a butterfly takes the position and size it was written with
  a_restored :
  assert property (held_valid && !held_eos && !butterfly |-> held_pos == written_pos &&
                   held_nsize == written_nsize);

  // a sum is rounded half to even once, one that leaves the output width
  // saturates and is flagged, and a flag is never lost
  a_sum_saturates :
  assert property (butterfly |=> out_re == clamp(
      rounded($past(sum_re))
  ) && out_im == clamp(
      rounded($past(sum_im))
  ));
  a_sum_flagged :
  assert property (butterfly && !(fits(rounded(sum_re)) && fits(rounded(sum_im))) |=> out_clip);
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
    .OUT_W    (OUT_W),
    .SHIFT    (SHIFT)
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
    .held_nsize(held_nsize),
    .in_pos    (in_pos),
    .in_nsize  (in_nsize),
    .held_clip (held_clip),
    .in_clip   (in_clip),
    .sum_re    (sum_re),
    .sum_im    (sum_im),
    .out_clip  (out_clip),
    .out_re    (out_re),
    .out_im    (out_im)
);
