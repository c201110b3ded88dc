`include "mqr_defs.vh"

module mqr_fft_checker #(
    parameter int NUM_CARRIERS = 2,
    parameter int NUM_ANTENNAS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic s_td_valid,
    input logic s_td_ready,
    input logic [`MQR_LANE_W-1:0] s_td_lane,
    input logic [`MQR_COND_SAMPLE_W-1:0] s_td_data,
    input logic s_td_first,
    input logic s_td_last,
    input logic s_td_eos,
    input logic [`MQR_TAG_W-1:0] s_td_tag,
    input logic [NUM_CARRIERS*NUM_ANTENNAS-1:0] rb_slot_free,
    input logic [NUM_CARRIERS*NUM_ANTENNAS-1:0] fft_slot_take,
    input logic m_bin_valid,
    input logic m_bin_first,
    input logic m_bin_last,
    input logic m_bin_eos,
    input logic [`MQR_EXP_W-1:0] m_bin_exp,
    input logic [NUM_CARRIERS-1:0] fft_sat,
    input logic [`MQR_CARRIER_W-1:0] m_bin_carrier,
    input logic start_valid,
    input logic flight_ready,
    input logic flight_valid,
    input logic bin_final,
    input logic sample_take,
    input logic beat_first,
    input logic beat_last,
    input logic [`MQR_TAG_W-1:0] beat_tag,
    input logic [NUM_CARRIERS*`MQR_NUM_CTX*`MQR_CTX_FIELD_W-1:0] ctx_table,
    input logic [NUM_CARRIERS*`MQR_NUM_CTX*`MQR_RB_COUNT_W-1:0] ctx_rb_count,
    input logic [10:0] beat_ptr,
    input logic [`MQR_NSIZE_W-1:0] beat_nsize,
    input logic [NUM_CARRIERS*NUM_ANTENNAS-1:0] pending_valid,
    input logic [2*NUM_CARRIERS*NUM_ANTENNAS-1:0] pending_write,
    input logic [2*NUM_CARRIERS*NUM_ANTENNAS+NUM_CARRIERS-1:0] entry_valid,
    input logic [2*NUM_CARRIERS*NUM_ANTENNAS+NUM_CARRIERS-1:0] older[2*NUM_CARRIERS*NUM_ANTENNAS+NUM_CARRIERS],
    input logic commit,
    input logic read_free
);

  localparam int LANES = NUM_CARRIERS * NUM_ANTENNAS;
  localparam int ENTRIES = 2 * LANES + NUM_CARRIERS;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // the read-out fields load only while no read holds them, so a commit must find them free
  a_commit_read_free :
  assert property (commit |-> read_free);

  // td handshake
  a_td_ready_reset :
  assert property (disable iff (1'b0) !rst_n |-> !s_td_ready);
  a_td_stable :
  assert property (s_td_valid && !s_td_ready |=> s_td_valid && $stable(
      {s_td_lane, s_td_data, s_td_first, s_td_last, s_td_eos, s_td_tag}
  ));
  a_td_size :
  assert property (s_td_valid && !s_td_eos |-> `MQR_TAG_NSIZE(s_td_tag) <= `MQR_NSIZE_2048);
  a_td_token :
  assert property (s_td_valid && s_td_eos |-> !s_td_first && !s_td_last);

  // a symbol ends exactly at its size
  a_symbol_length :
  assert property (sample_take && beat_last |-> beat_ptr == ((11'd128 << beat_nsize) - 1'b1));

  // a queued sample is written in the next cycle, because reads alternate banks
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_queue_drains :
    assert property (pending_valid[lane] |-> |pending_write[2*lane+:2]);
  end

  // slots
  a_take_onehot :
  assert property ($onehot0(fft_slot_take));
  a_take_free :
  assert property ((fft_slot_take & ~$past(rb_slot_free)) == '0);

  // of two valid entries exactly one is the older
  for (genvar i = 0; i < ENTRIES; i++) begin : g_age_row
    for (genvar j = i + 1; j < ENTRIES; j++) begin : g_age_col
      a_age_order :
      assert property (entry_valid[i] && entry_valid[j] |-> older[i][j] != older[j][i]);
    end
  end

  // items in flight
  a_flight_room :
  assert property (start_valid |-> flight_ready);
  a_flight_known :
  assert property (bin_final |-> flight_valid);

  // bin stream
  a_bin_run :
  assert property (m_bin_valid && !m_bin_eos && !m_bin_last |=> m_bin_valid && !m_bin_eos && !m_bin_first);
  a_bin_token :
  assert property (m_bin_valid && m_bin_eos |-> !m_bin_first && !m_bin_last && m_bin_exp == '0);
  a_bin_flags :
  assert property (!m_bin_valid |-> !m_bin_first && !m_bin_last && !m_bin_eos);

  // a saturated symbol is counted once, with its last bin, for its own carrier
  a_sat_last :
  assert property (|fft_sat |-> m_bin_valid && m_bin_last && fft_sat == (1 << m_bin_carrier));

  // the rb count of a context is formed before the first sample of its symbols
  wire [`MQR_CARRIER_W-1:0] beat_carrier = `MQR_TAG_CARRIER(beat_tag);
  wire [`MQR_CTX_W-1:0] beat_ctx = `MQR_TAG_CTX(beat_tag);
  int beat_entry;
  assign beat_entry = ((NUM_CARRIERS > 1) ? beat_carrier : 0) * `MQR_NUM_CTX + beat_ctx;
  wire [`MQR_CTX_FIELD_W-1:0] beat_fields = ctx_table[beat_entry*`MQR_CTX_FIELD_W+:`MQR_CTX_FIELD_W];
  wire [`MQR_RB_COUNT_W-1:0] beat_rb_count = ctx_rb_count[beat_entry*`MQR_RB_COUNT_W+:`MQR_RB_COUNT_W];
  wire [`MQR_NRB_MAX-1:0] beat_rb = `MQR_CTX_RB(beat_fields);

  a_rb_count_ready :
  assert property (sample_take && beat_first |-> beat_rb_count == $countones(beat_rb));

endmodule

bind mqr_fft mqr_fft_checker #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .NUM_ANTENNAS(NUM_ANTENNAS)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_td_valid   (s_td_valid),
    .s_td_ready   (s_td_ready),
    .s_td_lane    (s_td_lane),
    .s_td_data    (s_td_data),
    .s_td_first   (s_td_first),
    .s_td_last    (s_td_last),
    .s_td_eos     (s_td_eos),
    .s_td_tag     (s_td_tag),
    .rb_slot_free (rb_slot_free),
    .fft_slot_take(fft_slot_take),
    .m_bin_valid  (m_bin_valid),
    .m_bin_first  (m_bin_first),
    .m_bin_last   (m_bin_last),
    .m_bin_eos    (m_bin_eos),
    .m_bin_exp    (m_bin_tag[`MQR_TAG_EXP_LSB+:`MQR_EXP_W]),
    .fft_sat      (fft_sat),
    .m_bin_carrier(m_bin_tag[`MQR_TAG_CARRIER_LSB+:`MQR_CARRIER_W]),
    .start_valid  (start_valid),
    .flight_ready (flight_ready),
    .flight_valid (flight_valid),
    .bin_final    (bin_final),
    .sample_take  (u_buffer.sample_take),
    .beat_first   (u_buffer.beat_first),
    .beat_last    (u_buffer.beat_last),
    .beat_tag     (u_buffer.beat_tag),
    .ctx_table    (ctx_table),
    .ctx_rb_count (ctx_rb_count),
    .beat_ptr     (u_buffer.beat_ptr),
    .beat_nsize   (u_buffer.beat_tag[`MQR_TAG_NSIZE_LSB+:`MQR_NSIZE_W]),
    .pending_valid(u_buffer.pending_valid_reg),
    .pending_write(u_buffer.pending_write),
    .entry_valid  (u_sched.entry_valid_reg),
    .older        (u_sched.older_reg),
    .commit       (u_sched.commit),
    .read_free    (u_sched.read_free)
);
