`include "mqr_defs.vh"

module tb_eq;

  parameter int NA = 4;
  parameter int ML = 4;

  localparam int CTX_W = `MQR_CTX_FIELD_W;
  localparam int RE_W = `MQR_RE_W;
  localparam int EXP_W = `MQR_EXP_W;
  localparam int PORTS = `MQR_MAX_PORTS;
  localparam longint WATCHDOG_CYCLES = 1_500_000;
  // specified latencies and rates
  localparam int MRC_LATENCY = NA + 18;
  localparam int SOLVE_LATENCY = `MQR_EQ_SOLVE_LAT(ML);
  localparam int MMSE_NARROW_PERIOD = 4;
  localparam int MMSE_WIDE_PERIOD = (ML > 2) ? 8 : 4;
  // ready high this long before an acceptance leaves no backlog in the fifo
  localparam int SETTLE = 300;
  // longest wait for a beat or a drain, far beyond any stall of the bench
  localparam int HANG_LIMIT = 5000;

  localparam int MODE_MRC = 0;
  localparam int MODE_SFBC = 1;
  localparam int MODE_FSTD = 2;
  localparam int MODE_SPATIAL = 3;

  localparam int CLASS_NONE = 0;
  localparam int CLASS_OTHER = 1;
  localparam int CLASS_MMSE = 2;

  `include "mqr_model_dpi.svh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int seed = 1;

  always #1 clk = ~clk;

  int failures = 0;
  string phase = "reset";
  bit trace = 0;
  int printed = 0;

  // every failure counts, and the first few of each kind are printed
  int kind_count[string];

  function automatic void fail(input string what, input string text);
    string kind;
    kind = {what, ", phase ", phase};
    failures++;
    if (!kind_count.exists(kind)) kind_count[kind] = 0;
    if (kind_count[kind] < 6) $display("FAIL cycle %0d: %s", cycle, text);
    kind_count[kind]++;
    printed++;
  endfunction

  // stimulus draws, independent of the simulator's own generator
  longint unsigned draw_state;
  longint unsigned ready_state;

  function automatic int unsigned step(inout longint unsigned state);
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state[31:0] ^ state[63:32];
  endfunction

  function automatic int unsigned draw();
    return step(draw_state);
  endfunction

  function automatic int pick(input int low, input int high);
    return low + int'(draw() % unsigned'(high - low + 1));
  endfunction

  function automatic bit chance(input int percent);
    return int'(draw() % 100) < percent;
  endfunction

  // dut

  logic cfg_input_en = 1'b1;
  logic cfg_epoch = 1'b0;
  logic [`MQR_NUM_CTX*CTX_W-1:0] ctx_table = '0;

  logic s_ch_valid = 1'b0;
  logic s_ch_ready;
  logic [NA*RE_W-1:0] s_ch_y = '0;
  logic [NA*EXP_W-1:0] s_ch_y_exp = '0;
  logic [NA*PORTS*RE_W-1:0] s_ch_h = '0;
  logic [NA*EXP_W-1:0] s_ch_h_exp = '0;
  logic [`MQR_NOISE_W-1:0] s_ch_noise = '0;
  logic [`MQR_SC_W-1:0] s_ch_sc = '0;
  logic [`MQR_TAG_W-1:0] s_ch_tag = '0;
  logic s_ch_last = 1'b0;
  logic s_ch_eos = 1'b0;
  logic [`MQR_RE_LEFT_W-1:0] s_ch_left = '0;
  logic m_eq_valid;
  logic m_eq_ready = 1'b1;
  logic [ML*2*`MQR_EQ_W-1:0] m_eq_sym;
  logic [ML*`MQR_SINR_W-1:0] m_eq_sinr;
  logic [`MQR_SC_W-1:0] m_eq_sc;
  logic [`MQR_TAG_W-1:0] m_eq_tag;
  logic m_eq_last;
  logic m_eq_eos;
  logic [`MQR_RE_LEFT_W-1:0] m_eq_left;
  logic eq_meas_valid;
  logic [31:0] eq_meas_sinr;
  logic eq_busy;

  mqr_equalizer #(
      .NUM_ANTENNAS(NA),
      .MAX_LAYERS  (ML)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_input_en (cfg_input_en),
      .cfg_epoch    (cfg_epoch),
      .ctx_table    (ctx_table),
      .s_ch_valid   (s_ch_valid),
      .s_ch_ready   (s_ch_ready),
      .s_ch_y       (s_ch_y),
      .s_ch_y_exp   (s_ch_y_exp),
      .s_ch_h       (s_ch_h),
      .s_ch_h_exp   (s_ch_h_exp),
      .s_ch_noise   (s_ch_noise),
      .s_ch_sc      (s_ch_sc),
      .s_ch_tag     (s_ch_tag),
      .s_ch_last    (s_ch_last),
      .s_ch_eos     (s_ch_eos),
      .s_ch_left    (s_ch_left),
      .m_eq_valid   (m_eq_valid),
      .m_eq_ready   (m_eq_ready),
      .m_eq_sym     (m_eq_sym),
      .m_eq_sinr    (m_eq_sinr),
      .m_eq_sc      (m_eq_sc),
      .m_eq_tag     (m_eq_tag),
      .m_eq_last    (m_eq_last),
      .m_eq_eos     (m_eq_eos),
      .m_eq_left    (m_eq_left),
      .eq_meas_valid(eq_meas_valid),
      .eq_meas_sinr (eq_meas_sinr),
      .eq_busy      (eq_busy)
  );

  typedef struct {
    logic [NA*RE_W-1:0] y;
    logic [NA*EXP_W-1:0] y_exp;
    logic [NA*PORTS*RE_W-1:0] h;
    logic [NA*EXP_W-1:0] h_exp;
    logic [`MQR_NOISE_W-1:0] noise;
    logic [`MQR_SC_W-1:0] sc;
    logic [`MQR_TAG_W-1:0] tag;
    logic last;
    logic eos;
    logic [`MQR_RE_LEFT_W-1:0] left;
  } beat_t;

  typedef struct {
    int x_re[4];
    int x_im[4];
    int sinr[4];
    logic [`MQR_SC_W-1:0] sc;
    logic [`MQR_TAG_W-1:0] tag;
    logic last;
    logic eos;
    logic [`MQR_RE_LEFT_W-1:0] left;
    longint reference;
    int latency;
    int number;
    int mode;
    int scheme;
    int ports_code;
    int layers_field;
    int pmi;
    int index;
    int pair;
    bit follow;
    int words[49];
    int words1[49];
    int role;
  } expect_t;

  // context fields

  function automatic logic [CTX_W-1:0] ctx_of(input int number);
    return ctx_table[number*CTX_W+:CTX_W];
  endfunction

  task automatic set_ctx(input int number, input int scheme, input int ports_code,
                         input int layers_field, input int pmi);
    logic [CTX_W-1:0] field;
    field = '0;
    field[`MQR_CTX_SF_LSB+:`MQR_SF_W] = 4'(pick(0, 9));
    field[`MQR_CTX_NSYM_LSB+:`MQR_SYM_W] = 4'd14;
    field[`MQR_CTX_BW_LSB+:`MQR_BW_W] = `MQR_BW_20M;
    field[`MQR_CTX_PORTS_LSB+:`MQR_PORTS_W] = 2'(ports_code);
    field[`MQR_CTX_CFI_LSB+:`MQR_CTX_CFI_W] = 3'(pick(1, 3));
    field[`MQR_CTX_SCHEME_LSB+:`MQR_SCHEME_W] = 2'(scheme);
    field[`MQR_CTX_LAYERS_LSB+:`MQR_LAYER_W] = 2'(layers_field);
    field[`MQR_CTX_MOD0_LSB+:`MQR_MOD_W] = 2'(pick(0, 3));
    field[`MQR_CTX_MOD1_LSB+:`MQR_MOD_W] = 2'(pick(0, 3));
    field[`MQR_CTX_PMI_LSB+:`MQR_CTX_PMI_W] = 4'(pmi);
    field[`MQR_CTX_PA_LSB+:`MQR_CTX_PA_W] = 3'(pick(0, 7));
    field[`MQR_CTX_PB_LSB+:`MQR_CTX_PB_W] = 2'(pick(0, 3));
    for (int rb = 0; rb < `MQR_NRB_MAX; rb++) field[`MQR_CTX_RB_LSB+rb] = chance(50);
    ctx_table[number*CTX_W+:CTX_W] = field;
  endtask

  function automatic int ctx_mode(input int number);
    logic [CTX_W-1:0] field;
    field = ctx_of(number);
    return mqr_dpi_eq_mode(int'(`MQR_CTX_SCHEME(field)), int'(`MQR_CTX_PORTS(field)));
  endfunction

  function automatic int ports_count(input int code);
    return (code == 1) ? 2 : (code == 2) ? 4 : 1;
  endfunction

  // model words of a beat, as the top-level monitor lays them out
  function automatic int sext(input logic [63:0] value, input int bits);
    logic [63:0] shifted;
    shifted = value << (64 - bits);
    return int'($signed(shifted) >>> (64 - bits));
  endfunction

  function automatic void beat_words(input beat_t b, output int words[49]);
    for (int i = 0; i < 49; i++) words[i] = 0;
    for (int a = 0; a < NA; a++) begin
      logic [RE_W-1:0] y;
      y = b.y[a*RE_W+:RE_W];
      words[a] = sext(64'(y[RE_W/2-1:0]), RE_W / 2);
      words[4+a] = sext(64'(y[RE_W-1:RE_W/2]), RE_W / 2);
      words[8+a] = sext(64'(b.y_exp[a*EXP_W+:EXP_W]), EXP_W);
      words[44+a] = sext(64'(b.h_exp[a*EXP_W+:EXP_W]), EXP_W);
      for (int p = 0; p < PORTS; p++) begin
        logic [RE_W-1:0] h;
        h = b.h[(a*PORTS+p)*RE_W+:RE_W];
        words[12+a*4+p] = sext(64'(h[RE_W/2-1:0]), RE_W / 2);
        words[28+a*4+p] = sext(64'(h[RE_W-1:RE_W/2]), RE_W / 2);
      end
    end
    words[48] = int'(b.noise);
  endfunction

  // hit counts

  int hit_mode[4];
  int hit_cl[2][4][16];
  int hit_ol[2][4][4][4];
  int hit_ol_restart_token = 0;
  int hit_ol_restart_epoch = 0;
  int hit_zero_spatial = 0;
  int hit_pairs[3][2];
  int hit_pair_rb = 0;
  int hit_pair_gap = 0;
  int hit_token_after[4];
  int hit_last[4];
  int hit_left[4];
  int hit_port_code3 = 0;
  int hit_sequence[4][4];
  int previous_subframe_mode = -1;
  int hit_dropped_epoch = 0;
  int hit_dropped_input = 0;
  int hit_epoch_changes = 0;
  int hit_drain_subframe = 0;
  int hit_drain_pair = 0;
  int hit_stale_out = 0;
  int hit_stale_gone = 0;
  int hit_reset_busy = 0;
  int hit_reset_first = 0;
  int hit_long_stall = 0;
  int hit_ready_low = 0;
  int hit_zero_channel[4];
  int hit_void_zero_noise;
  int hit_void_beside_kept;
  int hit_noise_zero = 0;
  int hit_exp_low = 0;
  int hit_exp_high = 0;
  int hit_saturated_in = 0;
  int hit_sinr_ceiling = 0;
  int hit_singular[4];
  int hit_near_singular[4];
  int hit_tokens = 0;
  int hit_meas = 0;
  int hit_sum_ceiling = 0;
  int checked_latency[3];
  int checked_rate[3];
  int compared = 0;
  int hangs = 0;
  int checked_follow = 0;
  longint last_out = -1;
  longint pair_latency_min = -1;
  longint pair_latency_max = -1;
  logic [`MQR_NOISE_W-1:0] symbol_noise = '0;

  // scoreboard: the model's view of the beats accepted so far

  expect_t expected[$];
  beat_t first;
  bit first_waiting = 0;
  int first_number = 0;
  int pair_count = 0;
  int re_index = 0;
  int accepted = 0;
  longint handshakes = 0;
  int outstanding = 0;
  longint sinr_sum = 0;
  longint meas_due = -1;
  longint meas_value = 0;
  longint busy_quiet_until = 0;

  // acceptance pace
  longint offer_start = -1;
  longint valid_low_last = -1;
  longint ready_low_last = -1;
  longint last_accept = -1;
  int last_class = CLASS_NONE;
  int last_period = 0;
  int last_mode = -1;
  int last_pace_mode = -1;
  bit last_subframe_ctx_valid = 0;
  int last_subframe_ctx = 0;

  // output hold
  bit held = 0;
  logic [ML*2*`MQR_EQ_W+ML*`MQR_SINR_W+`MQR_SC_W+`MQR_TAG_W+2+`MQR_RE_LEFT_W-1:0] held_word;

  function automatic expect_t blank(input beat_t b, input longint reference, input int latency);
    expect_t e;
    foreach (e.x_re[l]) begin
      e.x_re[l] = 0;
      e.x_im[l] = 0;
      e.sinr[l] = 0;
    end
    e.sc = b.sc;
    e.tag = b.tag;
    e.last = b.last;
    e.eos = b.eos;
    e.left = b.left;
    e.reference = reference;
    e.latency = latency;
    e.number = accepted;
    e.mode = -1;
    e.scheme = 0;
    e.ports_code = 0;
    e.layers_field = 0;
    e.pmi = 0;
    e.index = -1;
    e.pair = -1;
    e.follow = 0;
    return e;
  endfunction

  function automatic void describe_ctx(inout expect_t e, input logic [`MQR_TAG_W-1:0] tag);
    logic [CTX_W-1:0] field;
    field = ctx_of(int'(`MQR_TAG_CTX(tag)));
    e.scheme = int'(`MQR_CTX_SCHEME(field));
    e.ports_code = int'(`MQR_CTX_PORTS(field));
    e.layers_field = int'(`MQR_CTX_LAYERS(field));
    e.pmi = int'(`MQR_CTX_PMI(field));
  endfunction

  // which port pair would give the symbol seen, for a failure message
  function automatic void pair_diagnosis(input expect_t e, input logic [2*`MQR_EQ_W-1:0] seen);
    int pa[3] = '{0, 1, 0};
    int pb[3] = '{2, 3, 1};
    for (int c = 0; c < 3; c++) begin
      int x0r, x0i, x1r, x1i, sn;
      mqr_dpi_eq_pair(NA, pa[c], pb[c], e.words, e.words1, x0r, x0i, x1r, x1i, sn);
      if ({x0i[15:0], x0r[15:0]} == seen) $display("  as x0 of ports (%0d, %0d)", pa[c], pb[c]);
      if ({x1i[15:0], x1r[15:0]} == seen) $display("  as x1 of ports (%0d, %0d)", pa[c], pb[c]);
    end
  endfunction

  // the bench breaking an input rule is a fault of the bench
  function automatic void outside_rules(input string text);
    fail("stimulus", $sformatf("stimulus outside the input rules: %s", text));
  endfunction

  function automatic void take_beat(input beat_t b, input longint now);
    int words[49];
    int mode;
    expect_t e;
    logic [CTX_W-1:0] field;
    int ctx;
    beat_words(b, words);
    ctx = int'(`MQR_TAG_CTX(b.tag));
    field = ctx_of(ctx);
    outstanding++;

    if (b.eos) begin
      if (first_waiting) outside_rules("token after a lone first beat of a pair");
      first_waiting = 0;
      e = blank(b, now, -1);
      e.eos = 1;
      expected.push_back(e);
      if (last_mode >= 0) begin
        hit_token_after[last_mode]++;
        previous_subframe_mode = last_mode;
      end
      if (last_mode == MODE_SPATIAL && int'(`MQR_CTX_SCHEME(ctx_of(last_subframe_ctx))) == `MQR_SCHEME_OLSM && re_index > 0)
        hit_ol_restart_token++;
      hit_tokens++;
      pair_count = 0;
      re_index = 0;
      last_mode = -1;
      return;
    end

    mode = mqr_dpi_eq_mode(int'(`MQR_CTX_SCHEME(field)), int'(`MQR_CTX_PORTS(field)));
    if (int'(`MQR_CTX_PORTS(field)) == 3) hit_port_code3++;
    if (last_mode >= 0 && last_subframe_ctx != ctx) outside_rules($sformatf("context %0d after context %0d in one subframe", ctx, last_subframe_ctx));
    if (last_mode < 0 && previous_subframe_mode >= 0) hit_sequence[previous_subframe_mode][mode]++;
    last_mode = mode;
    last_subframe_ctx = ctx;
    hit_mode[mode]++;
    if (b.last) hit_last[mode]++;
    if (b.left != 0) hit_left[mode]++;

    case (mode)
      MODE_MRC: begin
        int x_re, x_im, sinr;
        mqr_dpi_eq_mrc(NA, words, x_re, x_im, sinr);
        e = blank(b, now, MRC_LATENCY);
        e.mode = mode;
        describe_ctx(e, b.tag);
        e.x_re[0] = x_re;
        e.x_im[0] = x_im;
        e.sinr[0] = sinr;
        expected.push_back(e);
      end
      MODE_SFBC, MODE_FSTD: begin
        if (first_waiting) begin
          int w0[49];
          int x0_re, x0_im, x1_re, x1_im, sinr;
          int port_a, port_b;
          expect_t e1;
          beat_words(first, w0);
          port_a = (mode == MODE_FSTD) ? pair_count % 2 : 0;
          port_b = (mode == MODE_FSTD) ? 2 + pair_count % 2 : 1;
          mqr_dpi_eq_pair(NA, port_a, port_b, w0, words, x0_re, x0_im, x1_re, x1_im, sinr);
          e = blank(first, now, -1);
          e.words = w0;
          e.words1 = words;
          e.role = 0;
          e.number = first_number;
          e.mode = mode;
          describe_ctx(e, first.tag);
          e.pair = pair_count;
          e.x_re[0] = x0_re;
          e.x_im[0] = x0_im;
          e.sinr[0] = sinr;
          e1 = blank(b, now, -1);
          e1.words = w0;
          e1.words1 = words;
          e1.role = 1;
          e1.follow = 1;
          e1.mode = mode;
          describe_ctx(e1, b.tag);
          e1.pair = pair_count;
          e1.x_re[0] = x1_re;
          e1.x_im[0] = x1_im;
          e1.sinr[0] = sinr;
          expected.push_back(e);
          expected.push_back(e1);
          hit_pairs[mode][pair_count%2]++;
          if (`MQR_TAG_SYM(first.tag) != `MQR_TAG_SYM(b.tag)) outside_rules("pair across a symbol end");
          if (first.noise != b.noise) outside_rules("two noise words in a pair");
          if (first.sc / 12 != b.sc / 12) begin
            hit_pair_rb++;
            if (b.sc / 12 > first.sc / 12 + 1) hit_pair_gap++;
          end
          pair_count++;
          first_waiting = 0;
        end else begin
          first = b;
          first_waiting = 1;
          first_number = accepted;
        end
      end
      default: begin
        int x_re[4], x_im[4], sinr[4];
        int ports, layers;
        ports = ports_count(int'(`MQR_CTX_PORTS(field)));
        layers = int'(`MQR_CTX_LAYERS(field)) + 1;
        mqr_dpi_eq_spatial(NA, int'(`MQR_CTX_SCHEME(field)), int'(`MQR_CTX_PORTS(field)),
                           int'(`MQR_CTX_LAYERS(field)), int'(`MQR_CTX_PMI(field)), re_index, words,
                           x_re, x_im, sinr);
        e = blank(b, now, (ports >= 2) ? ((layers > 2) ? 2 * NA : NA) + 16 + SOLVE_LATENCY + 1 : -1);
        e.mode = mode;
        describe_ctx(e, b.tag);
        e.index = re_index;
        e.words = words;
        for (int l = 0; l < 4; l++) begin
          e.x_re[l] = x_re[l];
          e.x_im[l] = x_im[l];
          e.sinr[l] = sinr[l];
        end
        expected.push_back(e);
        // a void layer without noise, where the solver alone would give the largest sinr
        if (ports >= 2 && (words[48] & 'h3ff) == 0) begin
          int void_count;
          void_count = 0;
          for (int l = 0; l < layers; l++) if (sinr[l] == 0 && x_re[l] == 0 && x_im[l] == 0) void_count++;
          if (void_count > 0) hit_void_zero_noise++;
          if (void_count > 0 && void_count < layers) hit_void_beside_kept++;
        end
        if (ports < 2) hit_zero_spatial++;
        else if (int'(`MQR_CTX_SCHEME(field)) == `MQR_SCHEME_CLSM)
          hit_cl[ports>2][layers-1][int'(`MQR_CTX_PMI(field))]++;
        else hit_ol[ports>2][layers-1][re_index%layers][(re_index/layers)%4]++;
      end
    endcase
    re_index++;
  endfunction

  function automatic int class_of(input beat_t b);
    logic [CTX_W-1:0] field;
    if (b.eos) return CLASS_NONE;
    field = ctx_of(int'(`MQR_TAG_CTX(b.tag)));
    if (ctx_mode(int'(`MQR_TAG_CTX(b.tag))) != MODE_SPATIAL) return CLASS_OTHER;
    return (int'(`MQR_CTX_PORTS(field)) == 1 || int'(`MQR_CTX_PORTS(field)) == 2) ? CLASS_MMSE : CLASS_NONE;
  endfunction

  function automatic int period_of(input beat_t b);
    logic [CTX_W-1:0] field;
    field = ctx_of(int'(`MQR_TAG_CTX(b.tag)));
    if (class_of(b) == CLASS_OTHER) return NA;
    return (int'(`MQR_CTX_LAYERS(field)) >= 2) ? MMSE_WIDE_PERIOD : MMSE_NARROW_PERIOD;
  endfunction

  function automatic string expect_text(input expect_t e);
    return $sformatf(
        "transaction %0d ctx %0d scheme %0d ports code %0d layers field %0d pmi %0d re index %0d pair %0d sym %0d sc %0d",
        e.number, int'(`MQR_TAG_CTX(e.tag)), e.scheme, e.ports_code, e.layers_field, e.pmi, e.index,
        e.pair, int'(`MQR_TAG_SYM(e.tag)), e.sc);
  endfunction

  task automatic check_output(input longint now);
    expect_t e;
    logic [ML*2*`MQR_EQ_W-1:0] symbols;
    logic [ML*`MQR_SINR_W-1:0] sinrs;
    bit stale_out;
    stale_out = `MQR_TAG_EPOCH(m_eq_tag) != cfg_epoch;
    if (!stale_out) begin
      while (expected.size() > 0 && `MQR_TAG_EPOCH(expected[0].tag) != cfg_epoch) begin
        void'(expected.pop_front());
        hit_stale_gone++;
      end
    end
    if (expected.size() == 0) begin
      fail("unexpected beat", $sformatf("eq beat with nothing expected: sc %0d eos %0d tag %h", m_eq_sc, m_eq_eos, m_eq_tag));
      return;
    end
    e = expected.pop_front();
    if (trace) $display("trace %0d compared with %s", now, expect_text(e));
    if (stale_out) begin
      hit_stale_out++;
      if (`MQR_TAG_EPOCH(e.tag) == cfg_epoch) fail("stale order", "stale eq beat after a beat of the current epoch was expected");
    end else outstanding--;
    compared++;
    symbols = '0;
    sinrs = '0;
    for (int l = 0; l < ML; l++) begin
      symbols[l*2*`MQR_EQ_W+:2*`MQR_EQ_W] = {e.x_im[l][`MQR_EQ_W-1:0], e.x_re[l][`MQR_EQ_W-1:0]};
      sinrs[l*`MQR_SINR_W+:`MQR_SINR_W] = e.sinr[l][`MQR_SINR_W-1:0];
    end
    if (m_eq_tag !== e.tag || m_eq_eos !== e.eos)
      fail("tag", $sformatf("%s: tag %h eos %0d, expected tag %h eos %0d", expect_text(e), m_eq_tag, m_eq_eos,
                     e.tag, e.eos));
    if (!e.eos && (m_eq_sc !== e.sc || m_eq_last !== e.last || m_eq_left !== e.left))
      fail("sideband", $sformatf("%s: sc %0d last %0d left %0d, expected %0d %0d %0d", expect_text(e), m_eq_sc,
                     m_eq_last, m_eq_left, e.sc, e.last, e.left));
    if (m_eq_sym !== symbols) begin
      fail($sformatf("symbols, scheme %0d", e.scheme), $sformatf("%s: symbols %h, expected %h", expect_text(e), m_eq_sym, symbols));
      if ((e.mode == MODE_SFBC || e.mode == MODE_FSTD) && trace) begin
        $display("  role %0d (0 first of a pair, 1 second)", e.role);
        pair_diagnosis(e, m_eq_sym[2*`MQR_EQ_W-1:0]);
      end
      if (e.mode == MODE_SPATIAL && e.scheme == `MQR_SCHEME_OLSM && trace) begin
        for (int i = e.index - 8; i < e.index + 8; i++) begin
          int xr[4], xi[4], sn[4];
          logic [ML*2*`MQR_EQ_W-1:0] trial;
          mqr_dpi_eq_spatial(NA, e.scheme, e.ports_code, e.layers_field, e.pmi, i, e.words, xr, xi, sn);
          for (int l = 0; l < ML; l++) trial[l*2*`MQR_EQ_W+:2*`MQR_EQ_W] = {xi[l][`MQR_EQ_W-1:0], xr[l][`MQR_EQ_W-1:0]};
          if (trial === m_eq_sym) $display("  the model gives these symbols at re index %0d", i);
        end
      end
    end
    if (m_eq_sinr !== sinrs)
      fail($sformatf("sinr, scheme %0d", e.scheme), $sformatf("%s: sinr %h, expected %h", expect_text(e), m_eq_sinr, sinrs));

    // the first symbol of a pair leaves one cycle ahead of the second
    if (e.follow && ready_low_last < e.reference - SETTLE) begin
      checked_follow++;
      if (now != last_out + 1)
        fail("pair spacing", $sformatf("%s: second symbol of a pair %0d cycles after the first", expect_text(e), now - last_out));
    end
    if ((e.mode == MODE_SFBC || e.mode == MODE_FSTD) && ready_low_last < e.reference - SETTLE) begin
      if (e.follow && (pair_latency_min < 0 || now - e.reference < pair_latency_min)) pair_latency_min = now - e.reference;
      if (e.follow && now - e.reference > pair_latency_max) pair_latency_max = now - e.reference;
    end
    last_out = now;
    if (e.latency >= 0) begin
      longint took;
      int kind;
      took = now - e.reference;
      kind = (e.mode == MODE_SPATIAL) ? ((e.latency > NA + 16 + SOLVE_LATENCY + 1) ? 2 : 1) : 0;
      if (ready_low_last < e.reference - SETTLE) begin
        checked_latency[kind]++;
        if (took != e.latency)
          fail("latency", $sformatf("%s: left %0d cycles after acceptance, specified %0d", expect_text(e), took, e.latency));
      end else if (took < e.latency)
        fail("latency", $sformatf("%s: left %0d cycles after acceptance, before the specified %0d", expect_text(e),
                       took, e.latency));
    end

    // subframe sinr sum of the current epoch
    if (!stale_out) begin
      if (e.eos) begin
        meas_due = now + 1;
        meas_value = sinr_sum;
        if (sinr_sum == 64'hffff_ffff) hit_sum_ceiling++;
        sinr_sum = 0;
      end else begin
        sinr_sum += e.sinr[0];
        if (sinr_sum > 64'hffff_ffff) sinr_sum = 64'hffff_ffff;
        if (e.sinr[0] == 65535 && e.mode != MODE_SPATIAL) hit_sinr_ceiling++;
      end
    end
  endtask

  bit last_epoch = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
      first_waiting = 0;
      pair_count = 0;
      re_index = 0;
      outstanding = 0;
      sinr_sum = 0;
      meas_due = -1;
      last_accept = -1;
      last_class = CLASS_NONE;
      last_mode = -1;
      previous_subframe_mode = -1;
      offer_start = -1;
      held = 0;
      busy_quiet_until = cycle + 4;
      last_epoch = cfg_epoch;
    end else begin
      // epoch change: pair state and re index cleared, beats in the paths dropped
      if (cfg_epoch != last_epoch) begin
        last_epoch = cfg_epoch;
        if (re_index > 0 && last_mode == MODE_SPATIAL &&
            int'(`MQR_CTX_SCHEME(ctx_of(last_subframe_ctx))) == `MQR_SCHEME_OLSM)
          hit_ol_restart_epoch++;
        if (first_waiting) hit_drain_pair++;
        else if (last_mode >= 0) hit_drain_subframe++;
        first_waiting = 0;
        previous_subframe_mode = -1;
        pair_count = 0;
        re_index = 0;
        outstanding = 0;
        sinr_sum = 0;
        last_mode = -1;
        last_class = CLASS_NONE;
        hit_epoch_changes++;
        busy_quiet_until = cycle + SETTLE;
      end

      if (!m_eq_ready) ready_low_last = cycle;
      if (!s_ch_valid) valid_low_last = cycle;

      // the eq stream holds a beat until it moves
      if (held && (!m_eq_valid || held_word !== {m_eq_sym, m_eq_sinr, m_eq_sc, m_eq_tag, m_eq_last, m_eq_eos, m_eq_left}))
        fail("hold", "eq beat changed or withdrawn while m_eq_ready was low");
      held = m_eq_valid && !m_eq_ready;
      held_word = {m_eq_sym, m_eq_sinr, m_eq_sc, m_eq_tag, m_eq_last, m_eq_eos, m_eq_left};

      if (eq_meas_valid) begin
        if (meas_due != cycle) fail("meas", "eq_meas_valid without a token leaving the cycle before");
        else if (eq_meas_sinr !== meas_value[31:0])
          fail("meas", $sformatf("eq_meas_sinr %0d, expected %0d", eq_meas_sinr, meas_value));
        else hit_meas++;
      end else if (meas_due == cycle) fail("meas", "eq_meas_valid missing the cycle after a token");

      if (cycle >= busy_quiet_until && outstanding > 0 && !eq_busy)
        fail("busy", $sformatf("eq_busy low with %0d beats accepted and not delivered", outstanding));

      if (m_eq_valid && m_eq_ready) begin
        if (trace) $display("trace %0d out sc %0d eos %0d ctx %0d", cycle, m_eq_sc, m_eq_eos, `MQR_TAG_CTX(m_eq_tag));
        check_output(cycle);
      end

      if (s_ch_valid && offer_start < 0) offer_start = cycle;
      if (s_ch_valid && s_ch_ready) begin
        beat_t b;
        bit dropped;
        handshakes++;
        b.y = s_ch_y;
        b.y_exp = s_ch_y_exp;
        b.h = s_ch_h;
        b.h_exp = s_ch_h_exp;
        b.noise = s_ch_noise;
        b.sc = s_ch_sc;
        b.tag = s_ch_tag;
        b.last = s_ch_last;
        b.eos = s_ch_eos;
        b.left = s_ch_left;
        dropped = !cfg_input_en || `MQR_TAG_EPOCH(s_ch_tag) != cfg_epoch;
        if (trace) $display("trace %0d in sc %0d eos %0d ctx %0d mode %0d dropped %0d", cycle, s_ch_sc, s_ch_eos,
                            `MQR_TAG_CTX(s_ch_tag), ctx_mode(`MQR_TAG_CTX(s_ch_tag)), dropped);
        if (dropped) begin
          if (!cfg_input_en) hit_dropped_input++;
          else hit_dropped_epoch++;
          if (offer_start != cycle) fail("drop pace", $sformatf("dropped beat taken after %0d cycles, specified one", cycle - offer_start + 1));
          last_class = CLASS_NONE;
        end else begin
          int cls;
          cls = class_of(b);
          // pace of back-to-back beats of one class
          if (cls != CLASS_NONE && cls == last_class && last_accept >= 0) begin
            longint spacing;
            spacing = cycle - last_accept;
            if (spacing < last_period)
              fail("pace", $sformatf("beat accepted %0d cycles after the one before, at most one per %0d", spacing, last_period));
            if (valid_low_last < last_accept && ready_low_last < last_accept - SETTLE &&
                (cls == CLASS_MMSE || ctx_mode(int'(`MQR_TAG_CTX(b.tag))) == last_pace_mode)) begin
              checked_rate[cls]++;
              if (spacing != last_period)
                fail("pace", $sformatf("beat accepted %0d cycles after the one before at full rate, specified %0d", spacing, last_period));
            end
          end
          last_class = cls;
          last_pace_mode = b.eos ? -1 : ctx_mode(int'(`MQR_TAG_CTX(b.tag)));
          last_period = period_of(b);
          last_accept = cycle;
          take_beat(b, cycle);
          accepted++;
        end
        offer_start = -1;
      end else if (!s_ch_valid) offer_start = -1;
    end
  end

  // output ready: always, a random share, or held low
  int ready_percent = 100;

  always @(posedge clk) begin
    int unsigned r;
    r = step(ready_state);
    m_eq_ready <= int'(r % 100) < ready_percent;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog at cycle %0d in phase %s, %0d beats expected", cycle, phase, expected.size());
      foreach (expected[i]) $display("  expected: %s eos %0d", expect_text(expected[i]), expected[i].eos);
      $display("  offered: sc %0d ctx %0d eos %0d", s_ch_sc, `MQR_TAG_CTX(s_ch_tag), s_ch_eos);
      $display("  first beat waiting %0d, outstanding %0d, s_ch_valid %0d s_ch_ready %0d eq_busy %0d", first_waiting,
               outstanding, s_ch_valid, s_ch_ready, eq_busy);
      $display("0 passed, 1 failed");
      $finish;
    end
  end

  // stimulus

  int gap_percent = 0;
  bit tag_epoch_override = 0;
  int sf_number = 0;

  function automatic logic [RE_W-1:0] word_of(input int bits);
    int i, q;
    logic [RE_W/2-1:0] wi, wq;
    i = int'(draw() & ((1 << bits) - 1));
    q = int'(draw() & ((1 << bits) - 1));
    if (i >= (1 << (bits - 1))) i -= 1 << bits;
    if (q >= (1 << (bits - 1))) q -= 1 << bits;
    wi = i[RE_W/2-1:0];
    wq = q[RE_W/2-1:0];
    return {wq, wi};
  endfunction

  function automatic int width_draw();
    if (chance(70)) return pick(14, 18);
    return pick(2, 18);
  endfunction

  function automatic logic [`MQR_TAG_W-1:0] make_tag(input int ctx, input int sym);
    logic [`MQR_TAG_W-1:0] tag;
    tag = '0;
    tag[`MQR_TAG_ANT_LSB+:`MQR_ANT_W] = 2'(pick(0, 3));
    tag[`MQR_TAG_CTX_LSB+:`MQR_CTX_W] = 2'(ctx);
    tag[`MQR_TAG_EPOCH_LSB] = cfg_epoch;
    tag[`MQR_TAG_SF_LSB+:`MQR_SF_W] = 4'(sf_number);
    tag[`MQR_TAG_SYM_LSB+:`MQR_SYM_W] = 4'(sym);
    tag[`MQR_TAG_NSIZE_LSB+:`MQR_NSIZE_W] = `MQR_NSIZE_2048;
    tag[`MQR_TAG_SLIP_LSB+:`MQR_TAG_SLIP_W] = 5'(pick(0, 31));
    tag[`MQR_TAG_ADV_LSB+:`MQR_TAG_ADV_W] = 11'(pick(0, 2047));
    tag[`MQR_TAG_EXP_LSB+:`MQR_EXP_W] = 6'(pick(0, 63));
    return tag;
  endfunction

  // noise word: mantissa in 9:0, signed exponent in 15:10
  function automatic logic [15:0] noise_draw();
    int nm, ne;
    nm = chance(5) ? 0 : pick(1, 1023);
    ne = chance(80) ? pick(8, 31) : pick(-32, 31);
    return {6'(ne), 10'(nm)};
  endfunction

  function automatic beat_t random_beat(input int ctx, input int sym, input int sc);
    beat_t b;
    int spread;
    spread = chance(80) ? 2 : 8;
    for (int a = 0; a < NA; a++) begin
      b.y[a*RE_W+:RE_W] = word_of(width_draw());
      b.y_exp[a*EXP_W+:EXP_W] = 6'(pick(-spread, spread));
      b.h_exp[a*EXP_W+:EXP_W] = 6'(pick(-spread, spread));
      for (int p = 0; p < PORTS; p++) b.h[(a*PORTS+p)*RE_W+:RE_W] = word_of(width_draw());
    end
    b.noise = symbol_noise;
    b.sc = 11'(sc);
    b.tag = make_tag(ctx, sym);
    b.last = 0;
    b.eos = 0;
    b.left = 0;
    return b;
  endfunction

  function automatic beat_t token_beat(input int ctx, input int nsym);
    beat_t b;
    b = random_beat(ctx, nsym, 0);
    b.y = '0;
    b.y_exp = '0;
    b.h = '0;
    b.h_exp = '0;
    b.noise = '0;
    b.eos = 1;
    return b;
  endfunction

  task automatic present(input beat_t b);
    s_ch_valid = 1'b1;
    s_ch_y = b.y;
    s_ch_y_exp = b.y_exp;
    s_ch_h = b.h;
    s_ch_h_exp = b.h_exp;
    s_ch_noise = b.noise;
    s_ch_sc = b.sc;
    s_ch_tag = b.tag;
    s_ch_last = b.last;
    s_ch_eos = b.eos;
    s_ch_left = b.left;
  endtask

  task automatic idle(input int cycles);
    s_ch_valid = 1'b0;
    repeat (cycles) @(negedge clk);
  endtask

  // a hang fails the run, and a reset lets the later cases run
  task automatic recover(input string what);
    fail("hang", $sformatf("%s in phase %s, %0d beats expected, the oldest %s; reset to go on", what, phase,
                   expected.size(), (expected.size() > 0) ? expect_text(expected[0]) : "none"));
    hangs++;
    rst_n = 1'b0;
    s_ch_valid = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // the stimulus moves at the falling edge, and a beat has moved once the scoreboard has counted it
  task automatic send(input beat_t b);
    int waited;
    longint start;
    if (gap_percent > 0 && chance(gap_percent)) idle(pick(1, 6));
    present(b);
    start = handshakes;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      if (handshakes == start && waited > HANG_LIMIT) begin
        recover($sformatf("beat sc %0d ctx %0d eos %0d not taken in %0d cycles", b.sc, `MQR_TAG_CTX(b.tag),
                          b.eos, HANG_LIMIT));
        present(b);
        start = handshakes;
        waited = 0;
      end
    end while (handshakes == start);
    s_ch_valid = 1'b0;
  endtask

  // every beat delivered and the unit idle again
  task automatic drain();
    longint start;
    idle(1);
    start = cycle;
    while (expected.size() > 0 || first_waiting || outstanding > 0) begin
      @(negedge clk);
      if (cycle - start > HANG_LIMIT) begin
        recover($sformatf("drain: no end after %0d cycles", HANG_LIMIT));
        break;
      end
    end
    repeat (3) @(negedge clk);
    if (eq_busy) fail("busy", "eq_busy high with every beat delivered");
  endtask

  // the sc of one symbol: ascending RBs with gaps, each with a random share of its subcarriers
  function automatic void symbol_sc(input int count, input bit even, output int list[$]);
    int rb;
    list.delete();
    rb = pick(0, 20);
    while (list.size() < count) begin
      for (int k = 0; k < 12 && list.size() < count; k++) if (chance(80)) list.push_back(rb * 12 + k);
      rb += chance(70) ? 1 : pick(2, 5);
      if (rb > 99) rb = 0;
    end
    if (even && list.size() % 2) void'(list.pop_back());
  endfunction

  // one subframe of one context, with one noise word per symbol and whole pairs in sfbc modes
  task automatic one_context_subframe(input int ctx, input int symbols, input int per_symbol);
    int list[$];
    bit even;
    even = ctx_mode(ctx) == MODE_SFBC || ctx_mode(ctx) == MODE_FSTD;
    for (int s = 0; s < symbols; s++) begin
      symbol_noise = noise_draw();
      symbol_sc(per_symbol, even, list);
      for (int i = 0; i < list.size(); i++) begin
        beat_t b;
        b = random_beat(ctx, s + 1, list[i]);
        b.left = 11'(list.size() - 1 - i);
        b.last = (i == list.size() - 1);
        send(b);
      end
    end
    send(token_beat(ctx, symbols + 1));
    sf_number = (sf_number + 1) % 10;
  endtask

  // rank-one channel h[a][p] = u[a]·v[p], with a small disturbance when near
  function automatic beat_t singular_beat(input int ctx, input int sc, input bit near);
    beat_t b;
    int ui[4], uq[4], vi[4], vq[4];
    b = random_beat(ctx, 1, sc);
    for (int a = 0; a < NA; a++) begin
      ui[a] = pick(-127, 127);
      uq[a] = pick(-127, 127);
      b.h_exp[a*EXP_W+:EXP_W] = 6'(0);
    end
    for (int p = 0; p < PORTS; p++) begin
      vi[p] = pick(-127, 127);
      vq[p] = pick(-127, 127);
    end
    for (int a = 0; a < NA; a++)
      for (int p = 0; p < PORTS; p++) begin
        int hi, hq;
        hi = (ui[a] * vi[p] - uq[a] * vq[p]) * 4;
        hq = (ui[a] * vq[p] + uq[a] * vi[p]) * 4;
        if (near) begin
          hi += pick(-8, 8);
          hq += pick(-8, 8);
        end
        b.h[(a*PORTS+p)*RE_W+:RE_W] = {18'(hq), 18'(hi)};
      end
    return b;
  endfunction

  task automatic reset_now(input beat_t next);
    int waited;
    longint start;
    rst_n = 1'b0;
    s_ch_valid = 1'b0;
    repeat (3) @(negedge clk);
    // the first cycle after reset already offers a beat
    rst_n = 1'b1;
    present(next);
    start = handshakes;
    @(negedge clk);
    if (handshakes != start) hit_reset_first++;
    waited = 0;
    while (handshakes == start && waited < HANG_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (handshakes == start) recover("beat offered after reset not taken");
    s_ch_valid = 1'b0;
  endtask

  // contexts of the four transmission modes with random codebook entries
  task automatic mixed_contexts();
    int layers_cap;
    layers_cap = (ML > 2) ? 3 : 1;
    set_ctx(0, chance(50) ? `MQR_SCHEME_SINGLE : `MQR_SCHEME_TXDIV, 0, 0, 0);
    set_ctx(1, `MQR_SCHEME_TXDIV, chance(50) ? 1 : 2, 0, 0);
    if (chance(50)) set_ctx(2, `MQR_SCHEME_CLSM, 1, pick(0, 1), pick(0, 1));
    else set_ctx(2, `MQR_SCHEME_CLSM, 2, pick(0, layers_cap), pick(0, 15));
    if (chance(30)) set_ctx(3, `MQR_SCHEME_OLSM, 1, 1, 0);
    else set_ctx(3, `MQR_SCHEME_OLSM, 2, pick(1, layers_cap), 0);
    @(negedge clk);
  endtask

  initial begin
    int layers_max;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    draw_state = 64'h9e37_79b9_7f4a_7c15 ^ longint'(seed);
    ready_state = 64'h2545_f491_4f6c_dd1d ^ (longint'(seed) << 8);
    for (int i = 0; i < 8; i++) void'(draw());
    layers_max = (ML > 2) ? 4 : 2;

    // reset, and a beat offered in the first cycle after it
    set_ctx(0, `MQR_SCHEME_SINGLE, 0, 0, 0);
    set_ctx(1, `MQR_SCHEME_SINGLE, 2, 0, 0);
    set_ctx(2, `MQR_SCHEME_TXDIV, 0, 0, 0);
    set_ctx(3, `MQR_SCHEME_SINGLE, 3, 0, 0);
    repeat (4) @(negedge clk);
    reset_now(random_beat(0, 1, 0));

    // single port, at full rate, then with gaps
    phase = "single port";
    for (int c = 0; c < 4; c++) one_context_subframe(c, 2, pick(6, 20));
    gap_percent = 20;
    for (int c = 0; c < 4; c++) one_context_subframe(c, 2, pick(6, 20));
    gap_percent = 0;
    drain();
    set_ctx(3, `MQR_SCHEME_TXDIV, 3, 0, 0);
    @(negedge clk);
    one_context_subframe(3, 1, 8);

    // sfbc and sfbc-fstd, pairs across rbs and gaps
    drain();
    phase = "sfbc";
    set_ctx(0, `MQR_SCHEME_TXDIV, 1, 0, 0);
    set_ctx(1, `MQR_SCHEME_TXDIV, 2, 0, 0);
    set_ctx(2, `MQR_SCHEME_TXDIV, 1, 0, 0);
    set_ctx(3, `MQR_SCHEME_TXDIV, 2, 0, 0);
    @(negedge clk);
    for (int c = 0; c < 4; c++) one_context_subframe(c, 3, pick(8, 24));
    gap_percent = 30;
    for (int c = 0; c < 4; c++) one_context_subframe(c, 2, pick(8, 16));
    gap_percent = 0;

    // closed loop: every codebook entry and layer count of both port counts
    phase = "closed loop";
    begin
      int combo_ports[$];
      int combo_layers[$];
      int combo_pmi[$];
      for (int layers = 1; layers <= 2; layers++)
        for (int pmi = 0; pmi < ((layers == 1) ? 4 : 2); pmi++) begin
          combo_ports.push_back(1);
          combo_layers.push_back(layers);
          combo_pmi.push_back(pmi);
        end
      for (int layers = 1; layers <= layers_max; layers++)
        for (int pmi = 0; pmi < 16; pmi++) begin
          combo_ports.push_back(2);
          combo_layers.push_back(layers);
          combo_pmi.push_back(pmi);
        end
      for (int start = 0; start < combo_ports.size(); start += 4) begin
        drain();
        for (int c = 0; c < 4 && start + c < combo_ports.size(); c++)
          set_ctx(c, `MQR_SCHEME_CLSM, combo_ports[start+c], combo_layers[start+c] - 1, combo_pmi[start+c]);
        @(negedge clk);
        for (int c = 0; c < 4 && start + c < combo_ports.size(); c++) one_context_subframe(c, 1, 6);
      end
    end

    // open loop: every layer count, long enough for the precoder index to wrap
    drain();
    phase = "open loop";
    set_ctx(0, `MQR_SCHEME_OLSM, 1, 1, 0);
    set_ctx(1, `MQR_SCHEME_OLSM, 2, 1, 0);
    set_ctx(2, `MQR_SCHEME_OLSM, 2, (ML > 2) ? 2 : 1, 0);
    set_ctx(3, `MQR_SCHEME_OLSM, 2, (ML > 2) ? 3 : 1, 0);
    @(negedge clk);
    for (int c = 0; c < 4; c++) one_context_subframe(c, 2, 20);
    gap_percent = 25;
    for (int c = 0; c < 4; c++) one_context_subframe(c, 1, pick(10, 30));
    gap_percent = 0;

    // a spatial context with one port, which gives zero
    drain();
    phase = "one-port spatial";
    set_ctx(0, `MQR_SCHEME_CLSM, 0, 0, 0);
    set_ctx(1, `MQR_SCHEME_OLSM, 3, 1, 0);
    @(negedge clk);
    one_context_subframe(0, 1, 4);
    one_context_subframe(1, 1, 4);

    // mode changes at tokens: short subframes of random contexts, then every ordered pair of modes
    phase = "mode changes";
    for (int round = 0; round < 6; round++) begin
      drain();
      mixed_contexts();
      for (int i = 0; i < 12; i++) one_context_subframe(pick(0, 3), pick(1, 2), pick(2, 8));
    end
    drain();
    mixed_contexts();
    set_ctx(1, `MQR_SCHEME_TXDIV, 1, 0, 0);
    set_ctx(3, `MQR_SCHEME_TXDIV, 2, 0, 0);
    @(negedge clk);
    begin
      int walk[17] = '{0, 0, 1, 0, 2, 0, 3, 1, 1, 2, 1, 3, 2, 2, 3, 3, 0};
      for (int i = 0; i < 17; i++) one_context_subframe(walk[i], 1, pick(2, 8));
    end

    // backpressure: a random share of ready, then long stalls
    drain();
    phase = "backpressure";
    mixed_contexts();
    ready_percent = 60;
    gap_percent = 10;
    for (int i = 0; i < 12; i++) one_context_subframe(pick(0, 3), 1, pick(6, 12));
    ready_percent = 0;
    gap_percent = 0;
    hit_ready_low++;
    fork
      for (int c = 2; c < 4; c++) one_context_subframe(c, 2, 16);
      begin
        repeat (1500) @(negedge clk);
        hit_long_stall++;
        ready_percent = 100;
      end
    join
    drain();
    ready_percent = 0;
    fork
      for (int c = 0; c < 2; c++) one_context_subframe(c, 2, 20);
      begin
        repeat (300) @(negedge clk);
        hit_long_stall++;
        ready_percent = 100;
      end
    join

    // drain of the carrier: input off and a new epoch in mid-subframe, stale and dropped beats
    phase = "epoch";
    for (int round = 0; round < 4; round++) begin
      int ctx;
      drain();
      mixed_contexts();
      ctx = (round < 2) ? 3 : 1;
      ready_percent = (round % 2) ? 70 : 100;
      // round 2 changes the epoch in mid-pair, round 3 between two pairs
      for (int i = 0; i < ((round == 3) ? 12 : 13); i++) send(random_beat(ctx, 1, i));
      cfg_input_en = 1'b0;
      cfg_epoch = ~cfg_epoch;
      idle(1);
      for (int i = 0; i < 3; i++) begin
        beat_t b;
        b = random_beat(ctx, 1, 13 + i);
        b.tag[`MQR_TAG_EPOCH_LSB] = ~b.tag[`MQR_TAG_EPOCH_LSB];
        send(b);
      end
      send(random_beat(ctx, 1, 20));
      idle(1);
      begin
        int waited;
        waited = 0;
        while (eq_busy && waited < HANG_LIMIT) begin
          @(negedge clk);
          waited++;
        end
        if (eq_busy) recover("eq_busy still high with the input off");
      end
      cfg_input_en = 1'b1;
      @(negedge clk);
      for (int i = 0; i < 10; i++) send(random_beat(ctx, 1, i));
      send(token_beat(ctx, 2));
    end

    // stale and input-off beats between the two beats of a pair leave the pair whole
    drain();
    phase = "dropped beats in a pair";
    set_ctx(0, `MQR_SCHEME_TXDIV, 2, 0, 0);
    set_ctx(1, `MQR_SCHEME_OLSM, 2, 1, 0);
    @(negedge clk);
    for (int i = 0; i < 6; i++) begin
      beat_t b;
      send(random_beat(i < 3 ? 0 : 1, 1, 2 * i));
      b = random_beat(i < 3 ? 0 : 1, 1, 2 * i);
      b.tag[`MQR_TAG_EPOCH_LSB] = ~cfg_epoch;
      send(b);
      cfg_input_en = 1'b0;
      send(random_beat(i < 3 ? 0 : 1, 1, 2 * i));
      cfg_input_en = 1'b1;
      send(random_beat(i < 3 ? 0 : 1, 1, 2 * i + 1));
      if (i == 2) send(token_beat(0, 2));
    end
    send(token_beat(1, 2));

    // reset in mid-traffic: a waiting first beat, then a full fifo
    drain();
    phase = "reset";
    mixed_contexts();
    for (int i = 0; i < 7; i++) send(random_beat(1, 1, i));
    hit_reset_busy += eq_busy;
    reset_now(random_beat(1, 1, 0));
    for (int i = 1; i < 10; i++) send(random_beat(1, 1, i));
    send(token_beat(1, 2));
    drain();
    ready_percent = 0;
    for (int i = 0; i < 12; i++) send(random_beat(3, 1, i));
    send(token_beat(3, 2));
    for (int i = 0; i < 12; i++) send(random_beat(0, 2, i));
    hit_reset_busy += eq_busy;
    reset_now(random_beat(2, 1, 0));
    ready_percent = 50;
    for (int i = 1; i < 10; i++) send(random_beat(2, 1, i));
    send(token_beat(2, 2));
    ready_percent = 100;

    // extremes in every mode
    phase = "extremes";
    for (int round = 0; round < 6; round++) begin
      drain();
      mixed_contexts();
      if (round == 5) begin
        set_ctx(2, `MQR_SCHEME_CLSM, 2, layers_max - 1, pick(0, 15));
        set_ctx(3, `MQR_SCHEME_OLSM, 2, layers_max - 1, 0);
        @(negedge clk);
      end
      for (int ctx = 0; ctx < 4; ctx++) begin
        for (int i = 0; i < 16; i++) begin
          beat_t b;
          int kind;
          kind = (i / 2) % 8;
          b = random_beat(ctx, 1, i);
          case (kind)
            0: begin
              b.h = '0;
              if (round % 2) b.noise[9:0] = '0;
              hit_zero_channel[ctx_mode(ctx)]++;
            end
            1: begin
              // the same channel on every port in later rounds, which cancels layers of some precoders
              b.noise[9:0] = '0;
              if (round >= 4)
                for (int a = 0; a < NA; a++)
                  for (int p = 1; p < PORTS; p++) b.h[(a*PORTS+p)*RE_W+:RE_W] = b.h[(a*PORTS)*RE_W+:RE_W];
              hit_noise_zero++;
            end
            2: begin
              // the two beats of a pair at opposite ends in even rounds
              for (int a = 0; a < NA; a++) begin
                b.h_exp[a*EXP_W+:EXP_W] = ((round % 2) ? (a % 2) : (i % 2)) ? 6'h20 : 6'h1f;
                b.y_exp[a*EXP_W+:EXP_W] = ((round % 2) ? (round % 4 == 1) : (i % 2)) ? 6'h20 : 6'h1f;
              end
              hit_exp_low++;
              hit_exp_high++;
            end
            3: begin
              for (int a = 0; a < NA; a++) begin
                b.y[a*RE_W+:RE_W] = chance(50) ? {18'h20000, 18'h20000} : {18'h1ffff, 18'h1ffff};
                for (int p = 0; p < PORTS; p++)
                  b.h[(a*PORTS+p)*RE_W+:RE_W] = chance(50) ? {18'h20000, 18'h20000} : {18'h1ffff, 18'h20000};
              end
              hit_saturated_in++;
            end
            4: begin
              // energy far above the noise, so the sinr word saturates
              b.noise = {6'h20, 10'd1};
            end
            5: begin
              b = singular_beat(ctx, i, 0);
              if (ctx_mode(ctx) == MODE_SPATIAL)
                hit_singular[int'(`MQR_CTX_LAYERS(ctx_of(ctx)))]++;
            end
            6: begin
              b = singular_beat(ctx, i, 1);
              if (round % 2) b.noise[9:0] = '0;
              if (ctx_mode(ctx) == MODE_SPATIAL)
                hit_near_singular[int'(`MQR_CTX_LAYERS(ctx_of(ctx)))]++;
            end
            default: begin
              for (int a = 0; a < NA; a++) begin
                b.h_exp[a*EXP_W+:EXP_W] = 6'(pick(-32, 31));
                b.y_exp[a*EXP_W+:EXP_W] = 6'(pick(-32, 31));
              end
            end
          endcase
          b.last = (i == 15);
          b.left = 11'(15 - i);
          send(b);
        end
        send(token_beat(ctx, 2));
      end
    end

    // singular channels of every layer count
    phase = "singular";
    for (int layers = 1; layers <= layers_max; layers++) begin
      drain();
      set_ctx(0, `MQR_SCHEME_CLSM, 2, layers - 1, pick(0, 15));
      set_ctx(1, `MQR_SCHEME_OLSM, (layers <= 2) ? 1 : 2, (layers == 1) ? 1 : layers - 1, 0);
      set_ctx(2, `MQR_SCHEME_CLSM, 1, (layers > 2) ? 1 : layers - 1, 0);
      @(negedge clk);
      for (int ctx = 0; ctx < 3; ctx++) begin
        for (int i = 0; i < 8; i++) begin
          beat_t b;
          b = singular_beat(ctx, i, i % 2);
          if (i >= 4) b.noise[9:0] = '0;
          if (i >= 6) for (int a = 0; a < NA; a++) b.h_exp[a*EXP_W+:EXP_W] = 6'h20;
          if (i % 2) hit_near_singular[int'(`MQR_CTX_LAYERS(ctx_of(ctx)))]++;
          else hit_singular[int'(`MQR_CTX_LAYERS(ctx_of(ctx)))]++;
          send(b);
        end
        send(token_beat(ctx, 2));
      end
    end

    // a subframe long enough for the sinr sum to saturate
    drain();
    phase = "sinr sum";
    set_ctx(0, `MQR_SCHEME_SINGLE, 0, 0, 0);
    @(negedge clk);
    symbol_noise = {6'd0, 10'd0};
    for (int i = 0; i < 65600; i++) send(random_beat(0, 1 + i / 5000, i % 1200));
    send(token_beat(0, 14));
    drain();
    repeat (20) @(negedge clk);
    report();
    $finish;
  end

  task automatic require(input bit hit, input string what);
    if (!hit) fail("case", $sformatf("case not hit: %s", what));
  endtask

  task automatic report();
    string line;
    int missing;
    $display("eq NA=%0d ML=%0d seed %0d: %0d beats accepted, %0d eq beats compared, %0d tokens, %0d subframe sums (%0d at the ceiling), %0d hangs, %0d cycles",
             NA, ML, seed, accepted, compared, hit_tokens, hit_meas, hit_sum_ceiling, hangs, cycle);
    $display("  REs by mode: mrc %0d, sfbc %0d, sfbc-fstd %0d, spatial %0d (one port %0d)", hit_mode[0],
             hit_mode[1], hit_mode[2], hit_mode[3], hit_zero_spatial);
    $display("  pairs: sfbc %0d, fstd ports (0,2) %0d and (1,3) %0d; across an rb boundary %0d, an allocation gap %0d",
             hit_pairs[1][0] + hit_pairs[1][1], hit_pairs[2][0], hit_pairs[2][1], hit_pair_rb, hit_pair_gap);
    for (int p = 0; p < 2; p++)
      for (int l = 0; l < 4; l++) begin
        line = "";
        for (int pmi = 0; pmi < 16; pmi++) line = {line, $sformatf(" %0d", hit_cl[p][l][pmi])};
        $display("  closed loop, %0d ports, %0d layers, REs per pmi 0..15:%s", p ? 4 : 2, l + 1, line);
      end
    for (int p = 0; p < 2; p++)
      for (int l = 1; l < 4; l++) begin
        line = "";
        for (int d = 0; d <= l; d++)
          for (int k = 0; k < 4; k++) line = {line, $sformatf(" %0d", hit_ol[p][l][d][k])};
        $display("  open loop, %0d ports, %0d layers, REs per (d, k):%s", p ? 4 : 2, l + 1, line);
      end
    $display("  open-loop index restarts at a token %0d, at an epoch change %0d", hit_ol_restart_token,
             hit_ol_restart_epoch);
    $display("  tokens after mrc %0d, sfbc %0d, fstd %0d, spatial %0d; last flags %0d %0d %0d %0d; left non-zero %0d %0d %0d %0d",
             hit_token_after[0], hit_token_after[1], hit_token_after[2], hit_token_after[3], hit_last[0],
             hit_last[1], hit_last[2], hit_last[3], hit_left[0], hit_left[1], hit_left[2], hit_left[3]);
    for (int m = 0; m < 4; m++)
      $display("  subframes of mode %0d after one of mode 0 to 3: %0d %0d %0d %0d", m, hit_sequence[0][m],
               hit_sequence[1][m], hit_sequence[2][m], hit_sequence[3][m]);
    $display("  port code 3 %0d; epoch changes in mid-subframe %0d and in mid-pair %0d", hit_port_code3,
             hit_drain_subframe, hit_drain_pair);
    $display("  epoch changes %0d, stale beats dropped %0d, input-off beats dropped %0d, stale eq beats out %0d and gone %0d",
             hit_epoch_changes, hit_dropped_epoch, hit_dropped_input, hit_stale_out, hit_stale_gone);
    $display("  resets with work held %0d, a beat taken in the first cycle after reset %0d, stalls %0d and %0d",
             hit_reset_busy, hit_reset_first, hit_ready_low, hit_long_stall);
    $display("  zero channel mrc %0d sfbc %0d fstd %0d spatial %0d; zero noise %0d; exponents at the ends %0d; saturating words %0d; sinr ceiling %0d",
             hit_zero_channel[0], hit_zero_channel[1], hit_zero_channel[2], hit_zero_channel[3],
             hit_noise_zero, hit_exp_low, hit_saturated_in, hit_sinr_ceiling);
    $display("  spatial REs without noise and with a void layer %0d, with a void layer beside a kept one %0d",
             hit_void_zero_noise, hit_void_beside_kept);
    $display("  singular REs by layer count %0d %0d %0d %0d, near-singular %0d %0d %0d %0d", hit_singular[0],
             hit_singular[1], hit_singular[2], hit_singular[3], hit_near_singular[0], hit_near_singular[1],
             hit_near_singular[2], hit_near_singular[3]);
    $display("  exact latency checked: mrc %0d, mmse narrow %0d, wide %0d; second symbol of a pair one cycle after the first %0d; exact pace checked: other %0d, mmse %0d",
             checked_latency[0], checked_latency[1], checked_latency[2], checked_follow, checked_rate[CLASS_OTHER],
             checked_rate[CLASS_MMSE]);
    $display("  measured: second beat of a pair to its second symbol %0d to %0d cycles", pair_latency_min, pair_latency_max);

    for (int m = 0; m < 4; m++) require(hit_mode[m] > 0, $sformatf("mode %0d", m));
    for (int layers = 1; layers <= 2; layers++)
      for (int pmi = 0; pmi < ((layers == 1) ? 4 : 2); pmi++)
        require(hit_cl[0][layers-1][pmi] > 0, $sformatf("closed loop, 2 ports, %0d layers, pmi %0d", layers, pmi));
    for (int layers = 1; layers <= ((ML > 2) ? 4 : 2); layers++)
      for (int pmi = 0; pmi < 16; pmi++)
        require(hit_cl[1][layers-1][pmi] > 0, $sformatf("closed loop, 4 ports, %0d layers, pmi %0d", layers, pmi));
    for (int d = 0; d < 2; d++) require(hit_ol[0][1][d][0] > 0, $sformatf("open loop, 2 ports, d %0d", d));
    for (int layers = 2; layers <= ((ML > 2) ? 4 : 2); layers++)
      for (int d = 0; d < layers; d++)
        for (int k = 0; k < 4; k++)
          require(hit_ol[1][layers-1][d][k] > 0, $sformatf("open loop, 4 ports, %0d layers, d %0d k %0d", layers, d, k));
    require(hit_ol_restart_token > 0, "open-loop index restart at a token");
    require(hit_ol_restart_epoch > 0, "open-loop index restart at an epoch change");
    require(hit_zero_spatial > 0, "spatial context with one port");
    require(hit_pairs[1][0] + hit_pairs[1][1] > 0, "sfbc pair");
    require(hit_pairs[2][0] > 0 && hit_pairs[2][1] > 0, "both port pairs of sfbc-fstd");
    require(hit_pair_rb > 0 && hit_pair_gap > 0, "pairs across an rb boundary and an allocation gap");
    for (int m = 0; m < 4; m++) begin
      require(hit_token_after[m] > 0, $sformatf("token after mode %0d", m));
      require(hit_last[m] > 0, $sformatf("last flag in mode %0d", m));
      require(hit_left[m] > 0, $sformatf("left in mode %0d", m));
      require(hit_zero_channel[m] > 0, $sformatf("zero channel in mode %0d", m));
    end
    require(hit_port_code3 > 0, "port count code 3");
    for (int from = 0; from < 4; from++)
      for (int to = 0; to < 4; to++)
        require(hit_sequence[from][to] > 0, $sformatf("subframe of mode %0d after one of mode %0d", to, from));
    require(hit_drain_subframe > 0 && hit_drain_pair > 0, "epoch change in mid-subframe and in mid-pair");
    require(hit_dropped_epoch > 0 && hit_dropped_input > 0, "stale and input-off beats dropped");
    require(hit_stale_gone > 0, "beats dropped by an epoch change");
    require(hit_reset_busy > 0 && hit_reset_first > 0, "reset with work held and a beat in the first cycle after");
    require(hit_long_stall > 0, "long stall");
    require(hit_noise_zero > 0 && hit_exp_low > 0 && hit_saturated_in > 0, "zero noise, exponents at the ends, saturating words");
    require(hit_sinr_ceiling > 0, "sinr at its ceiling");
    require(hit_void_zero_noise > 0 && hit_void_beside_kept > 0, "void layers without noise, alone and beside a kept one");
    for (int l = 0; l < ((ML > 2) ? 4 : 2); l++)
      require(hit_singular[l] > 0 && hit_near_singular[l] > 0, $sformatf("singular channel with %0d layers", l + 1));
    require(checked_latency[0] > 0 && checked_latency[1] > 0 && (ML <= 2 || checked_latency[2] > 0), "exact latency");
    require(checked_follow > 0, "pair symbols one cycle apart");
    require(checked_rate[CLASS_OTHER] > 0 && checked_rate[CLASS_MMSE] > 0, "exact pace");
    require(hit_meas > 0, "subframe sinr sum");
    require(hit_sum_ceiling > 0, "subframe sinr sum at its ceiling");
    foreach (kind_count[kind]) $display("  failures of kind %s: %0d", kind, kind_count[kind]);
    $display("%0d passed, %0d failed", (failures == 0) ? 1 : 0, (failures == 0) ? 0 : 1);
  endtask

endmodule
