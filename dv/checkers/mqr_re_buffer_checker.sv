`include "mqr_defs.vh"

module mqr_re_buffer_checker #(
    parameter int NUM_ANTENNAS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic cfg_input_en,
    input logic [NUM_ANTENNAS-1:0] fft_slot_take,
    input logic [NUM_ANTENNAS-1:0] rb_slot_free,
    input logic m_re_valid,
    input logic m_re_ready,
    input logic [NUM_ANTENNAS*`MQR_RE_W-1:0] m_re_data,
    input logic [`MQR_SC_W-1:0] m_re_sc,
    input logic [`MQR_TAG_W-1:0] m_re_tag,
    input logic m_re_last,
    input logic m_re_eos,
    input logic [`MQR_RE_LEFT_W-1:0] m_re_left,
    input logic [3:0] alloc_seq_reg,
    input logic [3:0] rd_seq_reg,
    input logic [NUM_ANTENNAS*4-1:0] held_reg,
    input logic out_push,
    input logic out_ready,
    input logic token_push,
    input logic token_ready,
    input logic alloc,
    input logic ev_symbol,
    input logic ev_first,
    input logic [`MQR_TAG_W-1:0] ev_tag,
    input logic [2:0] ev_idx,
    input logic [8*`MQR_TAG_W-1:0] entry_tag_reg,
    input logic issue,
    input logic wr_hit,
    input logic wr_bank,
    input logic rd_bank
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // re stream handshake
  re_hold :
  assert property (m_re_valid && !m_re_ready |=> m_re_valid && $stable(
      m_re_data
  ) && $stable(
      m_re_sc
  ) && $stable(
      m_re_tag
  ) && $stable(
      m_re_last
  ) && $stable(
      m_re_eos
  ) && $stable(
      m_re_left
  ));
  re_last_left :
  assert property (m_re_valid && !m_re_eos |-> (m_re_last == (m_re_left == '0)));
  re_token_fields :
  assert property (m_re_valid && m_re_eos |-> !m_re_last && (m_re_left == '0));
  re_antenna_zero :
  assert property (m_re_valid |-> (`MQR_TAG_ANT(m_re_tag) == '0));

  // slot credits
  for (genvar a = 0; a < NUM_ANTENNAS; a++) begin : g_lane
    take_needs_free :
    assert property (fft_slot_take[a] |-> rb_slot_free[a]);
    held_bound :
    assert property (held_reg[a*4+:4] <= 4'd8);
  end
  free_needs_enable :
  assert property (!cfg_input_en |-> (rb_slot_free == '0));
  ring_bound :
  assert property (4'(alloc_seq_reg - rd_seq_reg) <= 4'd8);

  // no slot is taken twice: a take finds a slot the lane does not hold, and a
  // ring entry is opened only after its last symbol has been read
  for (genvar a = 0; a < NUM_ANTENNAS; a++) begin : g_take
    take_once :
    assert property (fft_slot_take[a] |-> held_reg[a*4+:4] < 4'd8);
  end
  open_once :
  assert property (alloc |-> 4'(alloc_seq_reg - rd_seq_reg) < 4'd8);

  // queues never overflow
  out_no_overflow :
  assert property (out_push |-> out_ready);
  token_no_overflow :
  assert property (token_push |-> token_ready);

  // every antenna brings the symbol that the first one recorded
  logic [`MQR_TAG_W-1:0] entry_tag;
  assign entry_tag = entry_tag_reg[ev_idx*`MQR_TAG_W+:`MQR_TAG_W];
  same_symbol :
  assert property (ev_symbol && ev_first && !alloc |-> (
  `MQR_TAG_SYM(entry_tag)
  ==
  `MQR_TAG_SYM(ev_tag)
  ) && (
  `MQR_TAG_CTX(entry_tag)
  ==
  `MQR_TAG_CTX(ev_tag)
  ));

  // a read never meets a write in its bank
  bank_free :
  assert property (issue && wr_hit |-> (rd_bank != wr_bank));

endmodule

bind mqr_rb_lane_reader mqr_re_buffer_checker #(
    .NUM_ANTENNAS(NUM_ANTENNAS)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .cfg_input_en (cfg_input_en),
    .fft_slot_take(fft_slot_take),
    .rb_slot_free (rb_slot_free),
    .m_re_valid   (m_re_valid),
    .m_re_ready   (m_re_ready),
    .m_re_data    (m_re_data),
    .m_re_sc      (m_re_sc),
    .m_re_tag     (m_re_tag),
    .m_re_last    (m_re_last),
    .m_re_eos     (m_re_eos),
    .m_re_left    (m_re_left),
    .alloc_seq_reg(alloc_seq_reg),
    .rd_seq_reg   (rd_seq_reg),
    .held_reg     (held_reg),
    .out_push     (out_push),
    .out_ready    (out_ready),
    .token_push   (token_push),
    .token_ready  (token_ready),
    .alloc        (alloc),
    .ev_symbol    (ev_symbol),
    .ev_first     (ev_first),
    .ev_tag       (ev_tag),
    .ev_idx       (ev_idx),
    .entry_tag_reg(entry_tag_reg),
    .issue        (issue),
    .wr_hit       (wr_hit),
    .wr_bank      (wr_bank),
    .rd_bank      (rd_bank)
);

module mqr_re_buffer_drain_checker #(
    parameter int NUM_CARRIERS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CARRIERS-1:0] cfg_input_en,
    input logic [NUM_CARRIERS-1:0] m_re_valid,
    input logic [NUM_CARRIERS-1:0] rb_busy
);

  // the clear reaches every register in one cycle, and the bins already accepted
  // leave the write pipeline within seven
  localparam int DRAIN_CYCLES = 8;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // with the input enable low, only the output queue keeps a carrier busy
  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    drain_busy :
    assert property ($fell(
        cfg_input_en[c]
    ) ##0 !cfg_input_en[c] [* DRAIN_CYCLES] |-> (!rb_busy[c] || m_re_valid[c]) until
        cfg_input_en[c]);
  end

endmodule

bind mqr_re_buffer mqr_re_buffer_drain_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_drain_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .cfg_input_en(cfg_input_en),
    .m_re_valid  (m_re_valid),
    .rb_busy     (rb_busy)
);
