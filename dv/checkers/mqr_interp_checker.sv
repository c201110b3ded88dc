`include "mqr_defs.vh"

module mqr_interp_checker #(
    parameter int NUM_ANTENNAS = 4,
    parameter int FIFO_DEPTH   = 6,
    parameter int SUM_W        = 54,
    parameter int FRAC_W       = 24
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
    input logic out_valid,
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
    input logic [`MQR_MAX_PORTS-1:0] s3_active,
    input logic [1:0] s3_two,
    input logic [NUM_ANTENNAS*`MQR_MAX_PORTS*2*SUM_W-1:0] v_sum,
    input logic [NUM_ANTENNAS*`MQR_MAX_PORTS*`MQR_RE_W-1:0] out_h,
    input logic [NUM_ANTENNAS*`MQR_EXP_W-1:0] out_h_exp,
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
  assert property (out_valid |-> fifo_in_ready);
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
  // latency of the estimate read port (u_fetch.rd_*_d3_reg), and out_valid
  // to the last pipeline stage before the fifo
  upper_exp_matches :
  assert property (rd_valid_reg && rd_upper_reg |-> est_rd_exp ==
      est_exp_reg[rd_bracket_reg*NUM_ANTENNAS*`MQR_EXP_W+:NUM_ANTENNAS*`MQR_EXP_W]);

  // the channel exponent rule assumes estimate exponents of -32 to 20
  for (genvar a = 0; a < NUM_ANTENNAS; a++) begin : g_exp_range
    est_exp_range :
    assert property (rd_valid_reg |-> $signed(est_rd_exp[a*`MQR_EXP_W+:`MQR_EXP_W]) <= 20);
  end

  // the channel value at the fifo input against the rule, from the exact
  // port sums v of the beat three cycles earlier and its tap exponents eight
  // cycles earlier, in the bracket registers
  localparam int NP = `MQR_MAX_PORTS;
  localparam int EXP_W = `MQR_EXP_W;
  localparam int EXP_DELAY = 8;
  localparam int V_DELAY = 3;
  localparam longint V_LIMIT = 64'sd1 <<< 51;
  localparam longint H_LIMIT = 64'sd1 <<< 17;

  logic [NP*2*NUM_ANTENNAS*EXP_W-1:0] exp_delay[EXP_DELAY];
  logic [NP-1:0] active_delay[EXP_DELAY];
  logic [1:0] two_delay[EXP_DELAY];
  logic [NUM_ANTENNAS*NP*2*SUM_W-1:0] v_delay[V_DELAY];

  always_ff @(posedge clk) begin
    exp_delay[0] <= est_exp_reg;
    active_delay[0] <= s3_active;
    two_delay[0] <= s3_two;
    for (int i = 1; i < EXP_DELAY; i++) begin
      exp_delay[i] <= exp_delay[i-1];
      active_delay[i] <= active_delay[i-1];
      two_delay[i] <= two_delay[i-1];
    end
    v_delay[0] <= v_sum;
    for (int i = 1; i < V_DELAY; i++) begin
      v_delay[i] <= v_delay[i-1];
    end
  end

  // (v + 2^(k-1)) >>> k for k >= 1; 0 or -1 past the width
  function automatic longint round_at(longint v, int k);
    if (k >= 63) return (v + (64'sd1 <<< 62)) >>> 63;
    return (v + (64'sd1 <<< (k - 1))) >>> k;
  endfunction

  logic value_ok;
  logic shift_ok;
  logic exp_ok;
  logic range_ok;
  logic round_ok;
  logic minimal_ok;
  logic normal_ok;
  logic inactive_zero;
  logic carry_seen;
  logic held_seen;

  always_comb begin
    logic [NP-1:0] active;
    int e_port[NP];
    int e_max;
    int c_min;
    int c;
    int k;
    longint v;
    longint r;
    longint largest;
    bit reaches;
    active = active_delay[EXP_DELAY-1];
    value_ok = 1'b1;
    shift_ok = 1'b1;
    exp_ok = 1'b1;
    range_ok = 1'b1;
    round_ok = 1'b1;
    minimal_ok = 1'b1;
    normal_ok = 1'b1;
    inactive_zero = 1'b1;
    carry_seen = 1'b0;
    held_seen = 1'b0;
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      e_max = -32;
      for (int p = 0; p < NP; p++) begin
        int e0;
        int e1;
        e0 = int'($signed(exp_delay[EXP_DELAY-1][((2*p)*NUM_ANTENNAS+a)*EXP_W+:EXP_W]));
        e1 = int'($signed(exp_delay[EXP_DELAY-1][((2*p+1)*NUM_ANTENNAS+a)*EXP_W+:EXP_W]));
        e_port[p] = (two_delay[EXP_DELAY-1][p/2] && (e1 > e0)) ? e1 : e0;
        if (active[p] && (e_port[p] > e_max)) begin
          e_max = e_port[p];
        end
      end
      c_min = (e_max - (FRAC_W - 1) < -32) ? -32 : e_max - (FRAC_W - 1);
      c = int'($signed(out_h_exp[a*EXP_W+:EXP_W]));
      if ((active != '0) && ((c < c_min) || (c > 31))) begin
        exp_ok = 1'b0;
      end
      largest = 0;
      reaches = 1'b0;
      for (int p = 0; p < NP; p++) begin
        for (int part = 0; part < 2; part++) begin
          int h;
          h = int'($signed(out_h[(a*NP+p)*`MQR_RE_W+part*`MQR_BIN_W+:`MQR_BIN_W]));
          if (!active[p]) begin
            inactive_zero &= (h == 0);
            continue;
          end
          v = longint'($signed(v_delay[V_DELAY-1][((a*NP+p)*2+part)*SUM_W+:SUM_W]));
          k = c + FRAC_W - e_port[p];
          value_ok &= (v < V_LIMIT) && (v >= -V_LIMIT);
          shift_ok &= (k >= 1);
          if (k < 1) continue;
          r = round_at(v, k);
          range_ok &= (r < H_LIMIT) && (r > -H_LIMIT);
          round_ok &= (longint'(h) == r);
          if ((r >= 0 ? r : -r) > largest) largest = (r >= 0 ? r : -r);
          // at c - 1 the rounding must reach 2^17 somewhere
          if (k >= 2) begin
            r = round_at(v, k - 1);
            if ((r >= H_LIMIT) || (r <= -H_LIMIT)) reaches = 1'b1;
          end
        end
      end
      if (active != '0) begin
        minimal_ok &= (c == c_min) || reaches;
        // the largest component lies in [2^16, 2^17) unless c is held or
        // every component rounds to zero
        normal_ok &= (largest >= (H_LIMIT >>> 1)) || (c == c_min) || (largest == 0);
        if (c > c_min && (largest == (H_LIMIT >>> 1))) carry_seen = 1'b1;
        if (c == c_min && largest != 0) held_seen = 1'b1;
      end
    end
  end

  channel_value_bound :
  assert property (out_valid |-> value_ok);
  channel_shift_bound :
  assert property (out_valid |-> shift_ok);
  channel_exp_bound :
  assert property (out_valid |-> exp_ok);
  channel_range :
  assert property (out_valid |-> range_ok);
  channel_rounding :
  assert property (out_valid |-> round_ok);
  channel_exp_minimal :
  assert property (out_valid |-> minimal_ok);
  channel_normalized :
  assert property (out_valid |-> normal_ok);
  channel_inactive_zero :
  assert property (out_valid |-> inactive_zero);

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
  channel_exp_held :
  cover property (out_valid && held_seen);
  channel_exp_carry :
  cover property (out_valid && carry_seen);

endmodule

bind mqr_interp mqr_interp_checker #(
    .NUM_ANTENNAS(NUM_ANTENNAS),
    .FIFO_DEPTH  (FIFO_DEPTH),
    .SUM_W       (SUM_W),
    .FRAC_W      (FRAC_W)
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
    .out_valid     (out_valid),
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
    .s3_active     (s3_active),
    .s3_two        (s3_two),
    .v_sum         (s8_v),
    .out_h         (s11_h),
    .out_h_exp     (s11_h_exp),
    .ip_busy       (ip_busy)
);
