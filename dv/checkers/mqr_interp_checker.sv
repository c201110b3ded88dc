`include "mqr_defs.vh"

module mqr_interp_checker #(
    parameter int NUM_ANTENNAS = 4,
    parameter int FIFO_DEPTH   = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic s_re_valid,
    input logic s_re_ready,
    input logic in_ready,
    input logic m_ch_valid,
    input logic m_ch_ready,
    input logic [NUM_ANTENNAS*`MQR_MAX_PORTS*`MQR_RE_W-1:0] m_ch_h,
    input logic [`MQR_SC_W-1:0] m_ch_sc,
    input logic [`MQR_TAG_W-1:0] m_ch_tag,
    input logic m_ch_last,
    input logic m_ch_eos,
    input logic s3_valid_reg,
    input logic fifo_in_ready,
    input logic [$clog2(FIFO_DEPTH+1)-1:0] fifo_level,
    input logic [$clog2(FIFO_DEPTH+1)-1:0] inflight_reg,
    input logic est_rd_en,
    input logic [`MQR_PORT_W+`MQR_EST_SLOT_W+`MQR_CRS_IDX_W-1:0] est_rd_addr,
    input logic f_valid_reg,
    input logic f_move,
    input logic f_last,
    input logic f_reads_done,
    input logic release_now,
    input logic est_release,
    input logic credit_ok,
    input logic [`MQR_MAX_PORTS*2-1:0] f_used_reg,
    input logic [`MQR_MAX_PORTS*2*`MQR_EST_SLOT_W-1:0] f_slot_reg,
    input logic rd_valid_reg,
    input logic rd_upper_reg,
    input logic [2:0] rd_bracket_reg,
    input logic [NUM_ANTENNAS*`MQR_EXP_W-1:0] est_rd_exp,
    input logic [`MQR_MAX_PORTS*2*NUM_ANTENNAS*`MQR_EXP_W-1:0] est_exp_reg,
    input logic ip_busy
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // nothing is taken in reset
  re_ready_reset :
  assert property (disable iff (1'b0) !rst_n |-> !s_re_ready);

  // output stream holds under backpressure
  ch_hold :
  assert property (m_ch_valid && !m_ch_ready |=> m_ch_valid);
  ch_stable :
  assert property (m_ch_valid && !m_ch_ready |=> $stable(
      {m_ch_h, m_ch_sc, m_ch_tag, m_ch_last, m_ch_eos}
  ));

  // credits keep the fifo from filling, and are taken at the read stage
  fifo_no_overflow :
  assert property (s3_valid_reg |-> fifo_in_ready);
  credit_bound :
  assert property (int'(fifo_level) + int'(inflight_reg) <= FIFO_DEPTH);
  move_needs_credit :
  assert property (f_move |-> credit_ok);

  // nothing enters while the pipeline is flushed
  flush_blocks_input :
  assert property (flush |-> !in_ready);

  // reads come only from the read stage and stay inside the symbol
  read_from_stage :
  assert property (est_rd_en |-> f_valid_reg);
  read_index_range :
  assert property (est_rd_en |-> est_rd_addr[`MQR_CRS_IDX_W-1:0] < 8'd200);

  // a port's later tap is used only with its first, and the two taps of a
  // port never share a slot
  for (genvar p = 0; p < `MQR_MAX_PORTS; p++) begin : g_tap
    later_tap_with_first :
    assert property (f_valid_reg && f_used_reg[2*p+1] |-> f_used_reg[2*p]);
    taps_differ :
    assert property (f_valid_reg && f_used_reg[2*p+1] |->
        f_slot_reg[2*p*`MQR_EST_SLOT_W+:`MQR_EST_SLOT_W] != f_slot_reg[(2*p+1)*`MQR_EST_SLOT_W+:`MQR_EST_SLOT_W]);
    group0_slot_order :
    assert property (f_valid_reg && f_used_reg[2*p+1] && (p < 2) |->
        f_slot_reg[2*p*`MQR_EST_SLOT_W+:`MQR_EST_SLOT_W] + 1'b1 ==
        f_slot_reg[(2*p+1)*`MQR_EST_SLOT_W+:`MQR_EST_SLOT_W]);
  end

  // the estimator gives one exponent per crs symbol and antenna; the
  // rd_*_reg inputs are bound to the fetch stage's delay line at the read
  // latency of the estimate read port (u_fetch.rd_*_d3_reg), and
  // s3_valid_reg to the last pipeline stage before the fifo (s7_valid_reg)
  upper_exp_matches :
  assert property (rd_valid_reg && rd_upper_reg |-> est_rd_exp ==
      est_exp_reg[rd_bracket_reg*NUM_ANTENNAS*`MQR_EXP_W+:NUM_ANTENNAS*`MQR_EXP_W]);

  // a symbol is released once, in the cycle after the last read of its last re
  // is issued, and before that re leaves the read stage
  int releases_ahead;
  always_ff @(posedge clk) begin
    if (!rst_n || flush) releases_ahead <= 0;
    else releases_ahead <= releases_ahead + int'(release_now) - int'(f_move && f_last);
  end
  release_after_reads :
  assert property (est_release |-> $past(f_valid_reg && f_last && f_reads_done && !flush));
  release_once :
  assert property (releases_ahead == 0 || releases_ahead == 1);
  last_released :
  assert property (f_move && f_last |-> releases_ahead == 1 || release_now);

  // busy covers every held beat
  busy_covers :
  assert property ((inflight_reg != '0) || m_ch_valid || f_valid_reg |-> ip_busy);

  input_handshake :
  cover property (s_re_valid && s_re_ready);
  two_taps_read :
  cover property (est_rd_en && f_used_reg[1]);

endmodule

bind mqr_interp mqr_interp_checker #(
    .NUM_ANTENNAS(NUM_ANTENNAS),
    .FIFO_DEPTH  (FIFO_DEPTH)
) u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush),
    .s_re_valid    (s_re_valid),
    .s_re_ready    (s_re_ready),
    .in_ready      (in_ready),
    .m_ch_valid    (m_ch_valid),
    .m_ch_ready    (m_ch_ready),
    .m_ch_h        (m_ch_h),
    .m_ch_sc       (m_ch_sc),
    .m_ch_tag      (m_ch_tag),
    .m_ch_last     (m_ch_last),
    .m_ch_eos      (m_ch_eos),
    .s3_valid_reg  (s7_valid_reg),
    .fifo_in_ready (fifo_in_ready),
    .fifo_level    (fifo_level),
    .inflight_reg  (inflight_reg),
    .est_rd_en     (est_rd_en),
    .est_rd_addr   (est_rd_addr),
    .f_valid_reg   (f_valid_reg),
    .f_move        (f_move),
    .f_last        (f_side_reg[SIDE_LAST_LSB]),
    .f_reads_done  (f_reads_done),
    .release_now   (release_now),
    .est_release   (est_release),
    .credit_ok     (credit_ok),
    .f_used_reg    (f_used_reg),
    .f_slot_reg    (f_slot_reg),
    .rd_valid_reg  (u_fetch.rd_valid_d3_reg),
    .rd_upper_reg  (u_fetch.rd_upper_d3_reg),
    .rd_bracket_reg(u_fetch.rd_bracket_d3_reg),
    .est_rd_exp    (est_rd_exp),
    .est_exp_reg   (u_fetch.est_exp_reg),
    .ip_busy       (ip_busy)
);
