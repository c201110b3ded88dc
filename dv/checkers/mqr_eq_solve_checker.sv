`include "mqr_defs.vh"

module mqr_eq_solve_checker #(
    parameter int MAX_LAYERS = 4,
    parameter int SIDE_W = 1,
    parameter int LATENCY = 67
) (
    input logic clk,
    input logic rst_n,
    input logic s_valid,
    input logic [`MQR_LAYER_W-1:0] s_layers,
    input logic [MAX_LAYERS*`MQR_GRAM_W-1:0] s_a_diag,
    input logic m_valid,
    input logic [`MQR_LAYER_W-1:0] m_layers,
    input logic [MAX_LAYERS*2*`MQR_EQ_W-1:0] m_x,
    input logic [MAX_LAYERS*`MQR_SINR_W-1:0] m_sinr,
    input logic [SIDE_W-1:0] m_side,
    input logic start,
    input logic [1:0] phase_reg,
    input logic [1:0] entry_valid_reg,
    input logic write_ptr_reg,
    input logic read_ptr_reg,
    input logic meta_in_ready,
    input logic side_in_ready,
    input logic meta_out_valid,
    input logic side_out_valid,
    input logic subst_take,
    input logic [MAX_LAYERS-1:0] pivot_busy
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // fixed latency, one result per re; a flush pulses rst_n low and empties
  // the pipeline, so only an re that stays out of reset must come out
  result_follows :
  assert property (s_valid && rst_n ##1 rst_n [* LATENCY] |-> m_valid);
  result_has_re :
  assert property (m_valid |-> $past(s_valid, LATENCY));

  layer_count_legal :
  assert property (s_valid |-> s_layers < MAX_LAYERS);

  latency_as_defined :
  assert property (LATENCY == `MQR_EQ_SOLVE_LAT(MAX_LAYERS));

  // input spacing since the last re after a reset: an re of three or four
  // layers takes 8 cycles in the large build, any other 4
  int unsigned since_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) since_valid <= 100;
    else if (s_valid) since_valid <= 1;
    else if (since_valid < 100) since_valid <= since_valid + 1;
  end

  narrow_spacing :
  assert property (s_valid |-> since_valid >= 4);
  if (MAX_LAYERS > 2) begin : g_wide_spacing
    wide_spacing :
    assert property (s_valid && s_layers[1] |-> since_valid >= 8);
  end

  // an input entry is written only when free or in the cycle its re starts
  entry_free :
  assert property (s_valid |-> !entry_valid_reg[write_ptr_reg] ||
      (start && read_ptr_reg == write_ptr_reg));
  start_on_grid :
  assert property (start |-> phase_reg == 2'd0);

  // the columns' pivots never meet in the shared pivot unit
  pivot_alone :
  assert property ($onehot0(pivot_busy));

  // the fifos beside the core never fill and never run dry
  meta_room :
  assert property (s_valid |-> meta_in_ready);
  side_room :
  assert property (s_valid |-> side_in_ready);
  meta_present :
  assert property (subst_take |-> meta_out_valid);
  side_present :
  assert property (m_valid |-> side_out_valid);

  result_known :
  assert property (m_valid |-> !$isunknown({m_layers, m_x, m_sinr, m_side}));

  // the gram producer keeps the diagonal of every active layer at or above 0
  for (genvar l = 0; l < MAX_LAYERS; l++) begin : g_layer
    diag_not_negative :
    assert property (s_valid && l <= s_layers |-> !s_a_diag[l*`MQR_GRAM_W+`MQR_GRAM_W-1]);

    unused_layer_zero :
    assert property (m_valid && l > m_layers |->
        m_x[l*2*`MQR_EQ_W+:2*`MQR_EQ_W] == '0 && m_sinr[l*`MQR_SINR_W+:`MQR_SINR_W] == '0);
  end

  back_to_back :
  cover property (s_valid ##1 s_valid);

  void_layer :
  cover property (m_valid && m_sinr[`MQR_SINR_W-1:0] == '0);

endmodule

bind mqr_eq_solve mqr_eq_solve_checker #(
    .MAX_LAYERS(MAX_LAYERS),
    .SIDE_W    (SIDE_W),
    .LATENCY   (LATENCY)
) u_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .s_valid (s_valid),
    .s_layers(s_layers),
    .s_a_diag(s_a_diag),
    .m_valid (m_valid),
    .m_layers(m_layers),
    .m_x     (m_x),
    .m_sinr  (m_sinr),
    .m_side  (m_side),
    .start          (start),
    .phase_reg      (phase_reg),
    .entry_valid_reg(entry_valid_reg),
    .write_ptr_reg  (write_ptr_reg),
    .read_ptr_reg   (read_ptr_reg),
    .meta_in_ready  (meta_in_ready),
    .side_in_ready  (side_in_ready),
    .meta_out_valid (meta_out_valid),
    .side_out_valid (side_out_valid),
    .subst_take     (core_valid_at[SUBST_START]),
    .pivot_busy     (pivot_busy)
);
