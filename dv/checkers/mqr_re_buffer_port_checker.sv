`include "mqr_defs.vh"

// rules of one carrier at the ports of the RE buffer, on a watched pair of
// consecutive data symbols: their REs, their order, the word of one RE and the
// time to the first beat. A proof picks the pair freely; simulation watches
// each symbol that starts while no pair is open.
module mqr_re_buffer_port_checker #(
    parameter int NUM_ANTENNAS = 2,
    parameter int CARRIER = 0
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     cfg_input_en,
    input logic                                     cfg_epoch,
    input logic [               `MQR_CELL_ID_W-1:0] cfg_cell_id,
    input logic                                     cfg_cp_ext,
    input logic                                     cfg_tdd,
    input logic [`MQR_NUM_CTX*`MQR_CTX_FIELD_W-1:0] ctx_table,
    input logic                                     s_bin_valid,
    input logic                                     s_bin_first,
    input logic                                     s_bin_last,
    input logic                                     s_bin_eos,
    input logic [                   `MQR_TAG_W-1:0] s_bin_tag,
    input logic [                 NUM_ANTENNAS-1:0] fft_slot_take,
    input logic [                 NUM_ANTENNAS-1:0] rb_slot_free,
    input logic                                     est_done,
    input logic [                   `MQR_SYM_W-1:0] est_done_sym,
    input logic [                   `MQR_CTX_W-1:0] est_done_ctx,
    input logic [              `MQR_EST_SLOT_W-1:0] est_done_slot,
    input logic                                     m_re_valid,
    input logic                                     m_re_ready,
    input logic [       NUM_ANTENNAS*`MQR_RE_W-1:0] m_re_data,
    input logic [      NUM_ANTENNAS*`MQR_EXP_W-1:0] m_re_exp,
    input logic [                    `MQR_SC_W-1:0] m_re_sc,
    input logic [                   `MQR_TAG_W-1:0] m_re_tag,
    input logic                                     m_re_last,
    input logic                                     m_re_eos,
    input logic [               `MQR_RE_LEFT_W-1:0] m_re_left,
    input logic                                     w_used,
    input logic [                   `MQR_TAG_W-1:0] w_tag,
    input logic                                     w_bank,
    input logic [                    `MQR_SC_W-1:0] w_offset,
    input logic [              `MQR_RE_STORE_W-1:0] w_data,
    input logic                                     watch_pick,
    input logic [                    `MQR_SC_W-1:0] watch_sc,
    input logic [                   `MQR_ANT_W-1:0] watch_ant
);

  localparam int NA = NUM_ANTENNAS;
  localparam int CTX_W = `MQR_CTX_FIELD_W;
  localparam int SYM_W = `MQR_SYM_W;
  localparam int LEFT_W = `MQR_RE_LEFT_W;
  localparam int SC_W = `MQR_SC_W;
`ifdef FORMAL
  // the proof runs 1.4 MHz contexts
  localparam int NSC_MAX = 72;
  localparam int FIRST_BEAT_MAX = 24;
`else
  localparam int NSC_MAX = `MQR_NSC_MAX;
  // and up to 100 empty resource blocks ahead of the first data RE
  localparam int FIRST_BEAT_MAX = 124;
`endif

  `include "mqr_nrb.vh"

  // a clear of the carrier drops the pair
  logic epoch_seen;
  always_ff @(posedge clk) epoch_seen <= cfg_epoch;
  wire clear = !cfg_input_en || (cfg_epoch != epoch_seen);

  // bins and beats of this carrier and epoch
  wire bin_ours = s_bin_valid && (
  `MQR_TAG_CARRIER(s_bin_tag)
  == CARRIER) && (
  `MQR_TAG_EPOCH(s_bin_tag)
  == cfg_epoch) && cfg_input_en;
  wire bin_first = bin_ours && !s_bin_eos && s_bin_first;
  wire bin_last = bin_ours && !s_bin_eos && s_bin_last;
  wire [`MQR_ANT_W-1:0] bin_ant = `MQR_TAG_ANT(s_bin_tag);
  wire leave = m_re_valid && m_re_ready && (`MQR_TAG_EPOCH(m_re_tag) == cfg_epoch);

  // symbol identity: context, subframe and symbol
  localparam int ID_W = `MQR_CTX_W + `MQR_SF_W + SYM_W;
  wire [ID_W-1:0] bin_id = {`MQR_TAG_CTX(s_bin_tag), `MQR_TAG_SF(s_bin_tag), `MQR_TAG_SYM(s_bin_tag)};
  wire [ID_W-1:0] out_id = {`MQR_TAG_CTX(m_re_tag), `MQR_TAG_SF(m_re_tag), `MQR_TAG_SYM(m_re_tag)};

  // data REs of a symbol, from the specification (RE buffer, section Data REs)
  wire [2:0] cell_mod6 = 3'(cfg_cell_id % 9'd6);
  wire [1:0] cell_mod3 = 2'(cfg_cell_id % 9'd3);

  function automatic logic [NSC_MAX-1:0] data_mask(input logic [CTX_W-1:0] ctx, input logic [`MQR_SF_W-1:0] sf,
                                                   input logic [SYM_W-1:0] sym, input logic cp_ext, input logic tdd,
                                                   input logic [2:0] mod6, input logic [1:0] mod3);
    logic [SYM_W-1:0] nsymb;
    logic [SYM_W-1:0] l;
    logic [6:0] nrb;
    logic [SYM_W-1:0] first;
    logic [`MQR_PORTS_W-1:0] ports;
    logic crs0;
    logic crs1;
    logic central;
    logic [2:0] shift;
    int c0;
    nsymb = cp_ext ? 4'd6 : 4'd7;
    l = (sym >= nsymb) ? sym - nsymb : sym;
    nrb = nrb_of(`MQR_CTX_BW(ctx));
    first = (`MQR_CTX_CFI(ctx) == '0) ? 4'd1 : {1'b0, `MQR_CTX_CFI(ctx)};
    ports = `MQR_CTX_PORTS(ctx);
    crs0 = (l == 4'd0) || (l == nsymb - 4'd3);
    crs1 = (l == 4'd1) && (ports == `MQR_PORTS_4);
    shift = (l == 4'd0) ? mod6 : (mod6 >= 3'd3) ? mod6 - 3'd3 : mod6 + 3'd3;
    if (tdd) begin
      central = ((sf == 4'd0 || sf == 4'd5) && sym == 2 * nsymb - 4'd1) || ((sf == 4'd1 || sf == 4'd6) && sym == 4'd2);
    end else begin
      central = (sf == 4'd0 || sf == 4'd5) && (sym == nsymb - 4'd2 || sym == nsymb - 4'd1);
    end
    central = central || (sf == 4'd0 && sym >= nsymb && sym <= nsymb + 4'd3);
    c0 = 6 * int'(nrb) - 36;
    for (int sc = 0; sc < NSC_MAX; sc++) begin
      data_mask[sc] = (sc < 12 * int'(nrb)) && (sym >= first) && ctx[`MQR_CTX_RB_LSB+sc/12] &&
          !(crs0 && ports == `MQR_PORTS_1 && 3'(sc % 6) == shift) &&
          !(crs0 && ports != `MQR_PORTS_1 && 2'(sc % 3) == mod3) && !(crs1 && 2'(sc % 3) == mod3) &&
          !(central && sc >= c0 && sc <= c0 + 71);
    end
  endfunction

  // crs symbols (RE buffer, section CRS handoff)
  function automatic logic crs_symbol(input logic [CTX_W-1:0] ctx, input logic [SYM_W-1:0] sym, input logic cp_ext);
    logic [SYM_W-1:0] nsymb;
    logic [SYM_W-1:0] l;
    nsymb = cp_ext ? 4'd6 : 4'd7;
    l = (sym >= nsymb) ? sym - nsymb : sym;
    return (l == 4'd0) || (l == nsymb - 4'd3) || (l == 4'd1 && `MQR_CTX_PORTS(ctx) == `MQR_PORTS_4);
  endfunction

  function automatic logic [LEFT_W-1:0] ones(input logic [NSC_MAX-1:0] mask);
    ones = '0;
    for (int sc = 0; sc < NSC_MAX; sc++) ones += LEFT_W'(mask[sc]);
  endfunction

  // crs symbols a data symbol waits for (interpolator, section Time
  // interpolation): per port group, itself or the later of two taps
  function automatic logic [SYM_W:0] need_of(input logic [CTX_W-1:0] ctx, input logic [SYM_W-1:0] sym, input int group,
                                             input logic cp_ext);
    int pos  [4];
    int n;
    int nsym;
    nsym = int'(`MQR_CTX_NSYM(ctx));
    n = 0;
    need_of = '0;
    if (group == 1 && `MQR_CTX_PORTS(ctx) != `MQR_PORTS_4) return '0;
    if (group == 0) begin
      pos[0] = 0;
      pos[1] = cp_ext ? 3 : 4;
      pos[2] = cp_ext ? 6 : 7;
      pos[3] = cp_ext ? 9 : 11;
      for (int i = 0; i < 4; i++) if (pos[i] < nsym) n = i + 1;
    end else begin
      pos[0] = 1;
      pos[1] = cp_ext ? 7 : 8;
      pos[2] = 15;
      pos[3] = 15;
      for (int i = 0; i < 2; i++) if (pos[i] < nsym) n = i + 1;
    end
    if (n == 0) return '0;
    if (int'(sym) < pos[0]) return {1'b1, SYM_W'(pos[0])};
    for (int i = 0; i < 4; i++) begin
      if (i < n && pos[i] == int'(sym)) return {1'b1, sym};
      if (i + 1 < n && pos[i] < int'(sym) && int'(sym) < pos[(i+1)%4]) return {1'b1, SYM_W'(pos[(i+1)%4])};
    end
  endfunction

  // symbols in order of their first antenna: each antenna's count of symbols
  logic [NA*4-1:0] ant_count;
  logic [3:0] new_count;
  wire [3:0] bin_count = ant_count[bin_ant*4+:4];
  wire bin_new = bin_first && (bin_count == new_count);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ant_count <= '0;
      new_count <= '0;
    end else if (bin_first) begin
      ant_count[bin_ant*4+:4] <= bin_count + 4'd1;
      if (bin_new) new_count <= new_count + 4'd1;
    end
  end

  // the watched pair: symbol one (w1) and the next data symbol (w2)
  logic w1_valid, w2_valid;
  logic [3:0] w1_count;
  logic [ID_W-1:0] w1_id, w2_id;
  logic [CTX_W-1:0] w1_ctx;
  logic [NA-1:0] w1_written;
  logic w1_started, w1_finished, w2_started;
  logic [SYM_W:0] w1_need0, w1_need1;
  logic w1_need0_done, w1_need1_done;
  logic [NSC_MAX-1:0] w1_mask;
  logic w1_sc_seen;
  logic w1_word_valid;
  logic [`MQR_SC_W-1:0] w1_sc;
  logic [`MQR_ANT_W-1:0] w1_ant;
  logic [`MQR_RE_STORE_W-1:0] w1_word;
  logic [`MQR_EXP_W-1:0] w1_exp;
  logic prev_open;

  logic [ID_W-1:0] prev_id;
  logic w1_prev_open;
  logic [ID_W-1:0] w1_prev_id;
  logic [2:0] tokens_waiting;
  logic [2:0] w1_tokens;
  logic [7:0] first_wait;
  logic [SC_W-1:0] w1_last_sc;
  logic [LEFT_W-1:0] w1_last_left;

  // the latest crs symbol and its estimate, so that a symbol is complete only
  // once every crs symbol ahead of it in the ring is estimated
  logic crs_seen;
  logic crs_done;
  logic [`MQR_CTX_W+SYM_W-1:0] crs_id;
  logic w1_before_done;
  logic [`MQR_CTX_W+SYM_W-1:0] w1_before_id;

  wire [CTX_W-1:0] bin_ctx = ctx_table[`MQR_TAG_CTX(s_bin_tag)*CTX_W+:CTX_W];
  wire [NSC_MAX-1:0] bin_mask = data_mask(
      bin_ctx, `MQR_TAG_SF(s_bin_tag), `MQR_TAG_SYM(s_bin_tag), cfg_cp_ext, cfg_tdd, cell_mod6, cell_mod3
  );
  wire bin_has_data = |bin_mask;
  wire bin_crs = crs_symbol(bin_ctx, `MQR_TAG_SYM(s_bin_tag), cfg_cp_ext);
  wire [`MQR_CTX_W+SYM_W-1:0] done_id = {est_done_ctx, est_done_sym};
  wire crs_done_now = crs_done || (est_done && done_id == crs_id);
  wire pick = bin_new && bin_has_data && !w1_valid && watch_pick;

  wire w1_beat = leave && !m_re_eos && w1_valid && out_id == w1_id;
  wire w2_beat = leave && !m_re_eos && w2_valid && out_id == w2_id;
  wire prev_beat = leave && !m_re_eos && w1_prev_open && out_id == w1_prev_id;
  wire [1:0] sc_w_bank = (int'(w1_sc) >= int'(nrb_of(`MQR_CTX_BW(w1_ctx))) * 6) ? 2'd1 : 2'd0;
  wire [`MQR_SC_W-1:0] sc_w_offset = sc_w_bank[0] ? w1_sc - `MQR_SC_W'(int'(nrb_of(
      `MQR_CTX_BW(w1_ctx)
  )) * 6) : w1_sc;
  wire w1_write = w_used &&
  `MQR_TAG_CARRIER(w_tag)
  == CARRIER &&
  `MQR_TAG_ANT(w_tag)
  == w1_ant && w1_valid && {
  `MQR_TAG_CTX(w_tag)
  ,
  `MQR_TAG_SF(w_tag)
  ,
  `MQR_TAG_SYM(w_tag)
  } == w1_id && w_bank == sc_w_bank[0] && w_offset == sc_w_offset;
  wire est_hit0 = est_done && w1_valid && est_done_ctx == w1_id[ID_W-1-:`MQR_CTX_W] && w1_need0[SYM_W] &&
      est_done_sym == w1_need0[SYM_W-1:0];
  wire est_hit1 = est_done && w1_valid && est_done_ctx == w1_id[ID_W-1-:`MQR_CTX_W] && w1_need1[SYM_W] &&
      est_done_sym == w1_need1[SYM_W-1:0];
  wire w1_complete = w1_valid && &w1_written && (!w1_need0[SYM_W] || w1_need0_done) &&
      (!w1_need1[SYM_W] || w1_need1_done) && w1_before_done && !w1_prev_open && w1_tokens == 3'd0;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      w1_valid <= 1'b0;
      w2_valid <= 1'b0;
      prev_open <= 1'b0;
      w1_prev_open <= 1'b0;
      tokens_waiting <= '0;
      first_wait <= '0;
      crs_seen <= 1'b0;
      crs_done <= 1'b0;
    end else begin
      if (bin_new && bin_crs) begin
        crs_seen <= 1'b1;
        crs_done <= 1'b0;
        crs_id   <= {`MQR_TAG_CTX(s_bin_tag), `MQR_TAG_SYM(s_bin_tag)};
      end else if (est_done && done_id == crs_id) begin
        crs_done <= 1'b1;
      end

      // the latest data symbol before the pair
      if (bin_new && bin_has_data) begin
        prev_open <= 1'b1;
        prev_id   <= bin_id;
      end else if (leave && !m_re_eos && m_re_last && prev_open && out_id == prev_id) begin
        prev_open <= 1'b0;
      end
      if (prev_beat && m_re_last) w1_prev_open <= 1'b0;

      tokens_waiting <= tokens_waiting + 3'(bin_ours && s_bin_eos && bin_ant == '0) - 3'(leave && m_re_eos);
      if (w1_tokens != 3'd0 && leave && m_re_eos) w1_tokens <= w1_tokens - 3'd1;

      if (pick) begin
        w1_valid <= 1'b1;
        w2_valid <= 1'b0;
        w1_count <= bin_count;
        w1_id <= bin_id;
        w1_ctx <= bin_ctx;
        w1_written <= '0;
        w1_started <= 1'b0;
        w1_finished <= 1'b0;
        w2_started <= 1'b0;
        w1_need0 <= need_of(bin_ctx, `MQR_TAG_SYM(s_bin_tag), 0, cfg_cp_ext);
        w1_need1 <= need_of(bin_ctx, `MQR_TAG_SYM(s_bin_tag), 1, cfg_cp_ext);
        w1_need0_done <= 1'b0;
        w1_need1_done <= 1'b0;
        w1_mask <= bin_mask;
        w1_sc <= watch_sc;
        w1_ant <= watch_ant;
        w1_sc_seen <= 1'b0;
        w1_word_valid <= 1'b0;
        w1_exp <= `MQR_TAG_EXP(s_bin_tag);
        w1_prev_open <= prev_open && !(leave && !m_re_eos && m_re_last && out_id == prev_id);
        w1_prev_id <= prev_id;
        w1_tokens <= tokens_waiting - 3'(leave && m_re_eos);
        w1_before_done <= !crs_seen || crs_done_now;
        w1_before_id <= crs_id;
      end else if (w1_valid) begin
        if (bin_new && bin_has_data && !w2_valid) begin
          w2_valid <= 1'b1;
          w2_id <= bin_id;
        end
        if (bin_last && bin_count == w1_count + 4'd1) w1_written[bin_ant] <= 1'b1;
        if (est_hit0) w1_need0_done <= 1'b1;
        if (est_hit1) w1_need1_done <= 1'b1;
        if (est_done && done_id == w1_before_id) w1_before_done <= 1'b1;
        if (bin_first && bin_ant == w1_ant && bin_count == w1_count) w1_exp <= `MQR_TAG_EXP(s_bin_tag);
        if (w1_write) begin
          w1_word_valid <= 1'b1;
          w1_word <= w_data;
        end
        if (w1_beat) begin
          w1_started <= 1'b1;
          w1_last_sc <= m_re_sc;
          w1_last_left <= m_re_left;
          if (m_re_sc == w1_sc) w1_sc_seen <= 1'b1;
          if (m_re_last) w1_finished <= 1'b1;
        end
        if (w2_beat) w2_started <= 1'b1;
        // the pair closes when its second symbol has started
        if (w1_finished && (w2_started || w2_beat)) w1_valid <= 1'b0;
      end
      // cycles with the sink ready, from a complete symbol to its first beat
      if (!w1_complete || w1_started || leave) first_wait <= '0;
      else if (m_re_ready && first_wait != 8'hff) first_wait <= first_wait + 8'd1;
    end
  end

  // the beat carries the stored mantissas, and the exponent of the antenna's symbol less 6 plus the stored shift
  wire [`MQR_RE_W-1:0] beat_word = m_re_data[w1_ant*`MQR_RE_W+:`MQR_RE_W];
  wire [`MQR_EXP_W-1:0] beat_exp = m_re_exp[w1_ant*`MQR_EXP_W+:`MQR_EXP_W];
  wire [`MQR_RE_SHIFT_W-1:0] word_shift = w1_word[`MQR_RE_W+:`MQR_RE_SHIFT_W];
  wire [`MQR_EXP_W-1:0] word_exp = w1_exp - `MQR_EXP_W'(`MQR_FFT_BIN_FRAC) + `MQR_EXP_W'(word_shift);
  wire word_match = (beat_word == w1_word[`MQR_RE_W-1:0]) && (beat_exp == word_exp);
  wire [LEFT_W-1:0] w1_count_data = ones(w1_mask);
  wire beat_data = (int'(m_re_sc) < NSC_MAX) && w1_mask[m_re_sc];
  wire watch_data = (int'(w1_sc) < NSC_MAX) && w1_mask[w1_sc];

`ifdef FORMAL
  // the proof cuts the stored word free, and the ramp removal never stores a shift of 7 (re_ramp)
  m_shift_legal :
  assume property (@(posedge clk) w_data[`MQR_RE_W+:`MQR_RE_SHIFT_W] != 3'd7);

  f_data_re :
  assert property (@(posedge clk) !rst_n || !w1_beat || beat_data);
  f_data_count :
  assert property (@(posedge clk) !rst_n || !w1_beat || w1_started || m_re_left == w1_count_data - 1'b1);
  f_sc_once :
  assert property (@(posedge clk) !rst_n || !w1_beat || m_re_sc != w1_sc || !w1_sc_seen);
  f_sc_all :
  assert property (@(posedge clk) !rst_n || !w1_beat || !m_re_last || w1_sc_seen || m_re_sc == w1_sc || !watch_data);
  f_word :
  assert property (@(posedge clk) !rst_n || !w1_beat || m_re_sc != w1_sc || !w1_word_valid || word_match);
  f_written_first :
  assert property (@(posedge clk) !rst_n || !w1_write || !w1_sc_seen);
  f_sc_rising :
  assert property (@(posedge clk) !rst_n || !w1_beat || !w1_started || m_re_sc > w1_last_sc);
  f_left_step :
  assert property (@(posedge clk) !rst_n || !w1_beat || !w1_started || m_re_left == w1_last_left - 1'b1);
  f_last_flag :
  assert property (@(posedge clk) !rst_n || !w1_beat || m_re_last == (m_re_left == '0));
  f_after_end :
  assert property (@(posedge clk) !rst_n || !w1_beat || !w1_finished);
  f_pair_order :
  assert property (@(posedge clk) !rst_n || !w2_beat || w1_finished);
  f_first_beat :
  assert property (@(posedge clk) !rst_n || first_wait <= 8'(FIRST_BEAT_MAX));

  // the first beat of the watched symbol, with the watched word, is the
  // deepest state the proof reaches within its depth
  c_word :
  cover property (@(posedge clk) rst_n && w1_beat && m_re_sc == w1_sc && w1_word_valid);
`else
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // every beat of the symbol is one of its data REs, the first counts them
  // all, and the watched one leaves exactly once, with the word stored for it
  data_re :
  assert property (w1_beat |-> beat_data);
  data_count_first :
  assert property (w1_beat && !w1_started |-> m_re_left == w1_count_data - 1'b1);
  sc_once :
  assert property (w1_beat && m_re_sc == w1_sc |-> !w1_sc_seen);
  sc_all :
  assert property (w1_beat && m_re_last && watch_data |-> w1_sc_seen || m_re_sc == w1_sc);
  word_kept :
  assert property (w1_beat && m_re_sc == w1_sc && w1_word_valid |-> word_match);

  written_first :
  assert property (w1_write |-> !w1_sc_seen);

  // REs of the symbol by ascending subcarrier, each with one RE fewer left
  sc_rising :
  assert property (w1_beat && w1_started |-> m_re_sc > w1_last_sc);
  left_step :
  assert property (w1_beat && w1_started |-> m_re_left == w1_last_left - 1'b1);
  last_flag :
  assert property (w1_beat |-> m_re_last == (m_re_left == '0));

  // whole symbols in order
  after_end :
  assert property (w1_beat |-> !w1_finished);
  pair_order :
  assert property (w2_beat |-> w1_finished);

  // a complete symbol starts to leave while the sink is ready
  first_beat :
  assert property (first_wait <= 8'(FIRST_BEAT_MAX));
`endif

endmodule

module mqr_re_buffer_ports_checker #(
    parameter int NUM_CARRIERS = 2,
    parameter int NUM_ANTENNAS = 4
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic [                              NUM_CARRIERS-1:0] cfg_input_en,
    input logic [                              NUM_CARRIERS-1:0] cfg_epoch,
    input logic [               NUM_CARRIERS*`MQR_CELL_ID_W-1:0] cfg_cell_id,
    input logic [                              NUM_CARRIERS-1:0] cfg_cp_ext,
    input logic [                              NUM_CARRIERS-1:0] cfg_tdd,
    input logic [NUM_CARRIERS*`MQR_NUM_CTX*`MQR_CTX_FIELD_W-1:0] ctx_table,
    input logic                                                  s_bin_valid,
    input logic                                                  s_bin_first,
    input logic                                                  s_bin_last,
    input logic                                                  s_bin_eos,
    input logic [                                `MQR_TAG_W-1:0] s_bin_tag,
    input logic [                 NUM_CARRIERS*NUM_ANTENNAS-1:0] fft_slot_take,
    input logic [                 NUM_CARRIERS*NUM_ANTENNAS-1:0] rb_slot_free,
    input logic [                              NUM_CARRIERS-1:0] est_done,
    input logic [                   NUM_CARRIERS*`MQR_SYM_W-1:0] est_done_sym,
    input logic [                   NUM_CARRIERS*`MQR_CTX_W-1:0] est_done_ctx,
    input logic [              NUM_CARRIERS*`MQR_EST_SLOT_W-1:0] est_done_slot,
    input logic [                              NUM_CARRIERS-1:0] m_re_valid,
    input logic [                              NUM_CARRIERS-1:0] m_re_ready,
    input logic [       NUM_CARRIERS*NUM_ANTENNAS*`MQR_RE_W-1:0] m_re_data,
    input logic [      NUM_CARRIERS*NUM_ANTENNAS*`MQR_EXP_W-1:0] m_re_exp,
    input logic [                    NUM_CARRIERS*`MQR_SC_W-1:0] m_re_sc,
    input logic [                   NUM_CARRIERS*`MQR_TAG_W-1:0] m_re_tag,
    input logic [                              NUM_CARRIERS-1:0] m_re_last,
    input logic [                              NUM_CARRIERS-1:0] m_re_eos,
    input logic [               NUM_CARRIERS*`MQR_RE_LEFT_W-1:0] m_re_left,
    input logic                                                  w_used,
    input logic [                                `MQR_TAG_W-1:0] w_tag,
    input logic                                                  w_bank,
    input logic [                                 `MQR_SC_W-1:0] w_offset,
    input logic [                           `MQR_RE_STORE_W-1:0] w_data
);

  localparam int CSW = `MQR_NUM_CTX * `MQR_CTX_FIELD_W;

  // simulation watches the next symbol whenever no pair is open, at a
  // subcarrier and antenna that step with each symbol
  logic [ `MQR_SC_W-1:0] sim_sc;
  logic [`MQR_ANT_W-1:0] sim_ant;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sim_sc  <= '0;
      sim_ant <= '0;
    end else if (s_bin_valid && s_bin_first) begin
      sim_sc  <= (sim_sc >= `MQR_SC_W'(1190)) ? sim_sc - `MQR_SC_W'(1190) : sim_sc + `MQR_SC_W'(7);
      sim_ant <= (sim_ant == `MQR_ANT_W'(NUM_ANTENNAS - 1)) ? '0 : sim_ant + 1'b1;
    end
  end

`ifdef FORMAL
  // left undriven here; the proof script makes them free inputs, and the
  // subcarrier and antenna keep their first value
  wire watch_pick;
  wire [`MQR_SC_W-1:0] watch_sc;
  wire [`MQR_ANT_W-1:0] watch_ant;
  logic watch_started = 1'b0;
  always_ff @(posedge clk) watch_started <= 1'b1;
  m_watch_fixed :
  assume property (@(posedge clk) !watch_started || {watch_sc, watch_ant} == $past({watch_sc, watch_ant}));
`else
  wire watch_pick = 1'b1;
  wire [`MQR_SC_W-1:0] watch_sc = sim_sc;
  wire [`MQR_ANT_W-1:0] watch_ant = sim_ant;
`endif

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    mqr_re_buffer_port_checker #(
        .NUM_ANTENNAS(NUM_ANTENNAS),
        .CARRIER     (c)
    ) u_port_checker (
        .clk          (clk),
        .rst_n        (rst_n),
        .cfg_input_en (cfg_input_en[c]),
        .cfg_epoch    (cfg_epoch[c]),
        .cfg_cell_id  (cfg_cell_id[c*`MQR_CELL_ID_W+:`MQR_CELL_ID_W]),
        .cfg_cp_ext   (cfg_cp_ext[c]),
        .cfg_tdd      (cfg_tdd[c]),
        .ctx_table    (ctx_table[c*CSW+:CSW]),
        .s_bin_valid  (s_bin_valid),
        .s_bin_first  (s_bin_first),
        .s_bin_last   (s_bin_last),
        .s_bin_eos    (s_bin_eos),
        .s_bin_tag    (s_bin_tag),
        .fft_slot_take(fft_slot_take[c*NUM_ANTENNAS+:NUM_ANTENNAS]),
        .rb_slot_free (rb_slot_free[c*NUM_ANTENNAS+:NUM_ANTENNAS]),
        .est_done     (est_done[c]),
        .est_done_sym (est_done_sym[c*`MQR_SYM_W+:`MQR_SYM_W]),
        .est_done_ctx (est_done_ctx[c*`MQR_CTX_W+:`MQR_CTX_W]),
        .est_done_slot(est_done_slot[c*`MQR_EST_SLOT_W+:`MQR_EST_SLOT_W]),
        .m_re_valid   (m_re_valid[c]),
        .m_re_ready   (m_re_ready[c]),
        .m_re_data    (m_re_data[c*NUM_ANTENNAS*`MQR_RE_W+:NUM_ANTENNAS*`MQR_RE_W]),
        .m_re_exp     (m_re_exp[c*NUM_ANTENNAS*`MQR_EXP_W+:NUM_ANTENNAS*`MQR_EXP_W]),
        .m_re_sc      (m_re_sc[c*`MQR_SC_W+:`MQR_SC_W]),
        .m_re_tag     (m_re_tag[c*`MQR_TAG_W+:`MQR_TAG_W]),
        .m_re_last    (m_re_last[c]),
        .m_re_eos     (m_re_eos[c]),
        .m_re_left    (m_re_left[c*`MQR_RE_LEFT_W+:`MQR_RE_LEFT_W]),
        .w_used       (w_used),
        .w_tag        (w_tag),
        .w_bank       (w_bank),
        .w_offset     (w_offset),
        .w_data       (w_data),
        .watch_pick   (watch_pick),
        .watch_sc     (watch_sc),
        .watch_ant    (watch_ant)
    );
  end

endmodule

bind mqr_re_buffer mqr_re_buffer_ports_checker #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .NUM_ANTENNAS(NUM_ANTENNAS)
) u_ports_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg_input_en (cfg_input_en),
    .cfg_epoch    (cfg_epoch),
    .cfg_cell_id  (cfg_cell_id),
    .cfg_cp_ext   (cfg_cp_ext),
    .cfg_tdd      (cfg_tdd),
    .ctx_table    (ctx_table),
    .s_bin_valid  (s_bin_valid),
    .s_bin_first  (s_bin_first),
    .s_bin_last   (s_bin_last),
    .s_bin_eos    (s_bin_eos),
    .s_bin_tag    (s_bin_tag),
    .fft_slot_take(fft_slot_take),
    .rb_slot_free (rb_slot_free),
    .est_done     (est_done),
    .est_done_sym (est_done_sym),
    .est_done_ctx (est_done_ctx),
    .est_done_slot(est_done_slot),
    .m_re_valid   (m_re_valid),
    .m_re_ready   (m_re_ready),
    .m_re_data    (m_re_data),
    .m_re_exp     (m_re_exp),
    .m_re_sc      (m_re_sc),
    .m_re_tag     (m_re_tag),
    .m_re_last    (m_re_last),
    .m_re_eos     (m_re_eos),
    .m_re_left    (m_re_left),
    .w_used       (w_used),
    .w_tag        (w_tag),
    .w_bank       (w_bank),
    .w_offset     (w_offset),
    .w_data       (rot_store)
);
