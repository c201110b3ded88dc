`include "mqr_defs.vh"

// RE buffer at its ports with 1.4 MHz symbols: an FFT that takes every free
// slot, a CRS estimator that answers each CRS symbol after a random delay, and
// an interpolator that holds six beats and releases each symbol after its last
// beat, at a random rate. Expected REs, the estimates each symbol waits for and
// the releases each CRS symbol waits for follow the specification, not the
// design.
module tb_rb_gate;

  import mqr_crs_taps_pkg::*;

  parameter int NA = 2;
  parameter int WATCHDOG_CYCLES = 2000000;

  localparam int NC = 1;
  localparam int CW = `MQR_CTX_FIELD_W;
  localparam int NCTX = `MQR_NUM_CTX;
  localparam int TW = `MQR_TAG_W;
  localparam int NBIN = 128;
  localparam int NRB = 6;
  localparam int NSC = 72;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic cfg_input_en = 1'b0;
  logic cfg_epoch = 1'b0;
  logic [`MQR_CELL_ID_W-1:0] cfg_cell_id = '0;
  logic cfg_cp_ext = 1'b0;
  logic cfg_tdd = 1'b0;
  logic [NCTX*CW-1:0] ctx_table = '0;

  logic s_bin_valid = 1'b0;
  logic [2*`MQR_FFT_BIN_W-1:0] s_bin_data = '0;
  logic [`MQR_BIN_IDX_W-1:0] s_bin_index = '0;
  logic s_bin_first = 1'b0;
  logic s_bin_last = 1'b0;
  logic s_bin_eos = 1'b0;
  logic [TW-1:0] s_bin_tag = '0;
  logic [NA-1:0] rb_slot_free;
  logic [NA-1:0] fft_slot_take = '0;

  logic m_crs_valid;
  logic [`MQR_EST_RE_W-1:0] m_crs_data;
  logic [`MQR_CRS_IDX_W-1:0] m_crs_idx;
  logic [`MQR_PORT_W-1:0] m_crs_port;
  logic m_crs_last;
  logic [TW-1:0] m_crs_tag;

  logic est_done = 1'b0;
  logic [`MQR_SYM_W-1:0] est_done_sym = '0;
  logic [`MQR_CTX_W-1:0] est_done_ctx = '0;
  logic [`MQR_EST_SLOT_W-1:0] est_done_slot = '0;
  logic est_release = 1'b0;

  logic m_re_valid;
  logic m_re_ready = 1'b0;
  logic [NA*`MQR_RE_W-1:0] m_re_data;
  logic [NA*`MQR_EXP_W-1:0] m_re_exp;
  logic [`MQR_SC_W-1:0] m_re_sc;
  logic [TW-1:0] m_re_tag;
  logic m_re_last;
  logic m_re_eos;
  logic [`MQR_RE_LEFT_W-1:0] m_re_left;
  logic [`MQR_MAX_PORTS*`MQR_EST_SLOT_W-1:0] m_re_est_slot;
  logic rb_busy;

  mqr_re_buffer #(
      .NUM_CARRIERS(NC),
      .NUM_ANTENNAS(NA)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_input_en (cfg_input_en),
      .cfg_epoch    (cfg_epoch),
      .cfg_cell_id  (cfg_cell_id),
      .cfg_cp_ext   (cfg_cp_ext),
      .cfg_tdd      (cfg_tdd),
      .ctx_table    (ctx_table),
      .s_bin_valid  (s_bin_valid),
      .s_bin_data   (s_bin_data),
      .s_bin_index  (s_bin_index),
      .s_bin_first  (s_bin_first),
      .s_bin_last   (s_bin_last),
      .s_bin_eos    (s_bin_eos),
      .s_bin_tag    (s_bin_tag),
      .rb_slot_free (rb_slot_free),
      .fft_slot_take(fft_slot_take),
      .m_crs_valid  (m_crs_valid),
      .m_crs_data   (m_crs_data),
      .m_crs_idx    (m_crs_idx),
      .m_crs_port   (m_crs_port),
      .m_crs_last   (m_crs_last),
      .m_crs_tag    (m_crs_tag),
      .est_done     (est_done),
      .est_done_sym (est_done_sym),
      .est_done_ctx (est_done_ctx),
      .est_done_slot(est_done_slot),
      .est_release  (est_release),
      .m_re_valid   (m_re_valid),
      .m_re_ready   (m_re_ready),
      .m_re_data    (m_re_data),
      .m_re_exp     (m_re_exp),
      .m_re_sc      (m_re_sc),
      .m_re_tag     (m_re_tag),
      .m_re_last    (m_re_last),
      .m_re_eos     (m_re_eos),
      .m_re_left    (m_re_left),
      .m_re_est_slot(m_re_est_slot),
      .rb_busy      (rb_busy)
  );

  // results
  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) $display("FAIL @%0d: %s", cycle, what);
    end
  endfunction

  // scenario
  typedef struct {
    string name;
    bit cp_ext;
    int ports[NCTX];
    int cfi[NCTX];
    int nsym[NCTX];
    logic [NRB-1:0] rbmap[NCTX];
    int first_sf;
    int subframes;
    int done_min;
    int done_max;
    int ready_pct;
    int stall_at;
    int stall_cycles;
    int drain_at;
    int gap_max;
    int full_sym;
    int hold_subframe;
    int hold_sym;
    int hold_cycles;
    int reuse_sym;
    int early_bin;
    bit early_across;
    int seed;
    int stall_min;
    int stall_max;
    int epochs;
    int outside_sym;
    int guard_sym;
    int need_written;
    int need_unread;
    int need_unreleased;
  } scenario_t;

  scenario_t sc;
  int run = 0;

  function automatic logic [CW-1:0] make_ctx(input int sf, input int nsym, input int ports, input int cfi,
                                             input logic [NRB-1:0] rbmap);
    logic [CW-1:0] c;
    c = '0;
    c[`MQR_CTX_SF_LSB+:`MQR_SF_W] = `MQR_SF_W'(sf);
    c[`MQR_CTX_NSYM_LSB+:`MQR_SYM_W] = `MQR_SYM_W'(nsym);
    c[`MQR_CTX_BW_LSB+:`MQR_BW_W] = `MQR_BW_1M4;
    c[`MQR_CTX_PORTS_LSB+:`MQR_PORTS_W] = (ports == 4) ? `MQR_PORTS_4 : (ports == 2) ? `MQR_PORTS_2 : `MQR_PORTS_1;
    c[`MQR_CTX_CFI_LSB+:`MQR_CTX_CFI_W] = `MQR_CTX_CFI_W'(cfi);
    c[`MQR_CTX_RB_LSB+:NRB] = rbmap;
    return c;
  endfunction

  function automatic int first_data(input int cfi);
    return (cfi == 0) ? 1 : cfi;
  endfunction

  // the crs symbols whose estimates a data symbol waits for: its taps at or
  // after it (RE buffer, section Read gating)
  function automatic void needed(input int ctx, input int sym, output int need[$]);
    need = {};
    for (int g = 0; g < 2; g++) begin
      int ordinal[2];
      int tap_sym[2];
      int taps;
      taps = crs_taps(g, sc.ports[ctx], sc.cp_ext, sc.nsym[ctx], sym, ordinal, tap_sym);
      for (int t = 0; t < taps; t++) if (tap_sym[t] >= sym) need.push_back(tap_sym[t]);
    end
  endfunction

  // data subcarriers of a symbol (section Data REs of the RE buffer)
  function automatic void data_scs(input int ctx, input int sf, input int sym, output int scs[$]);
    int nsymb;
    int l;
    int cell_id;
    bit crs0;
    bit crs1;
    bit central;
    scs = {};
    nsymb = sc.cp_ext ? 6 : 7;
    l = sym % nsymb;
    cell_id = int'(cfg_cell_id);
    if (sym < first_data(sc.cfi[ctx]) || sc.rbmap[ctx] == '0) return;
    crs0 = (l == 0) || (l == nsymb - 3);
    crs1 = (l == 1) && (sc.ports[ctx] == 4);
    // synchronization and broadcast symbols cover the whole band at 1.4 MHz
    central = ((sf == 0 || sf == 5) && (sym == nsymb - 2 || sym == nsymb - 1)) ||
        (sf == 0 && sym >= nsymb && sym <= nsymb + 3);
    if (central) return;
    for (int s = 0; s < NSC; s++) begin
      if (!sc.rbmap[ctx][s/12]) continue;
      if (crs0 && sc.ports[ctx] == 1 && (s % 6) == (((l == 0) ? 0 : 3) + cell_id % 6) % 6) continue;
      if (crs0 && sc.ports[ctx] != 1 && (s % 3) == cell_id % 3) continue;
      if (crs1 && (s % 3) == cell_id % 3) continue;
      scs.push_back(s);
    end
  endfunction

  function automatic int est_slot_of(input int ctx, input int sym);
    int group;
    group = crs_group(sc.cp_ext, sym);
    return (group < 0) ? -1 : estimate_slot(group, crs_ordinal(group, sc.cp_ext, sym), ctx);
  endfunction

  function automatic int key_of(input int r, input int sf, input int sym);
    return (r * 16 + sf) * 16 + sym;
  endfunction

  // estimate slot of a crs symbol, 4 per group as in taps_of
  function automatic int store_slot_of(input int ctx, input int sym);
    if (crs_group(sc.cp_ext, sym) == 0) return crs_ordinal(0, sc.cp_ext, sym);
    return 4 + est_slot_of(ctx, sym);
  endfunction

  // stall placements and drain points of a seed, the same in every simulator
  int unsigned draw_state;

  function automatic int draw(input int low, input int high);
    draw_state = draw_state * 32'd1664525 + 32'd1013904223;
    return low + int'((draw_state >> 8) % (high - low + 1));
  endfunction

  // estimate slots that a data symbol reads, 4 per group, and the crs symbol it
  // reads in each (Interpolator, section Taps)
  function automatic void taps_of(input int ctx, input int sym, output int slots[$], output int taps[$]);
    slots = {};
    taps  = {};
    for (int g = 0; g < 2; g++) begin
      int ordinal[2];
      int tap_sym[2];
      int count;
      count = crs_taps(g, sc.ports[ctx], sc.cp_ext, sc.nsym[ctx], sym, ordinal, tap_sym);
      for (int t = 0; t < count; t++) begin
        slots.push_back(store_slot(g, ordinal[t], ctx));
        taps.push_back(tap_sym[t]);
      end
    end
  endfunction

  // data symbols from their first bin until their release
  typedef struct {
    int key;
    int sf;
    int sym;
    int slots[$];
    int taps[$];
  } reader_t;

  reader_t readers[$];
  longint release_time[int];
  int reuse_checks = 0;
  int waiting_key = -1;
  int writing_key = -1;
  bit delivered[int];

  // estimate store: the crs symbol that last took each slot, and the cycle its
  // est_done reached the design
  int store_key[8];
  longint store_done[8];
  int read_checks = 0;

  // crs symbols taken while a symbol of the subframe before was being written,
  // unread or unreleased, one bit per symbol
  int across_mask[3];

  function automatic bit released(input int key);
    return release_time.exists(key) && release_time[key] < cycle;
  endfunction

  // a crs symbol is taken only when no unreleased symbol reads the older
  // occupant of its estimate slot (RE buffer, section Estimate guard), and it
  // then occupies the slot
  function automatic void check_reuse(input int ctx, input int sf, input int sym);
    int slot;
    int group;
    int state;
    int pos[4];
    int count;
    slot = -1;
    group = crs_group(sc.cp_ext, sym);
    if (group < 0) return;
    count = crs_symbols(group, sc.ports[ctx], sc.cp_ext, sc.nsym[ctx], pos);
    for (int i = 0; i < count; i++) if (pos[i] == sym) slot = store_slot(group, i, ctx);
    if (slot < 0) return;
    reuse_checks++;
    state = 3;
    foreach (readers[i]) begin
      if (released(readers[i].key)) continue;
      foreach (readers[i].slots[j]) begin
        check(readers[i].slots[j] != slot || (readers[i].sf == sf && readers[i].taps[j] == sym), $sformatf(
              "sf %0d sym %0d taken into estimate slot %0d while sf %0d sym %0d, unreleased, reads sym %0d there",
              sf, sym, slot, readers[i].sf, readers[i].sym, readers[i].taps[j]));
      end
      if (readers[i].sf != sf) begin
        if (readers[i].key == writing_key) state = 0;
        else if (!delivered.exists(readers[i].key) && state > 1) state = 1;
        else if (state > 2) state = 2;
      end
    end
    if (state < 3) across_mask[state] |= 1 << sym;
    store_key[slot]  = key_of(run, sf, sym);
    store_done[slot] = -1;
  endfunction

  // the estimates a symbol reads are those of the crs symbols it names, complete.
  // Slots change only at takes and a crs symbol is taken once, so a symbol that
  // finds them at its first beat and at its release found them throughout
  function automatic void check_reads(input int key, input string when);
    bit found;
    found = 1'b0;
    foreach (readers[i]) begin
      if (readers[i].key != key) continue;
      found = 1'b1;
      foreach (readers[i].slots[j]) begin
        int slot;
        int want;
        slot = readers[i].slots[j];
        want = key_of(run, readers[i].sf, readers[i].taps[j]);
        check(store_key[slot] == want && store_done[slot] >= 0 && store_done[slot] < cycle, $sformatf(
              "sf %0d sym %0d at its %s reads slot %0d, which holds key %0d (done at %0d), not sym %0d", readers[i].sf,
              readers[i].sym, when, slot, store_key[slot], store_done[slot], readers[i].taps[j]));
      end
      read_checks++;
    end
    check(found, $sformatf("%s of key %0d, which no symbol sent reads", when, key));
  endfunction

  // expected output: symbols with data REs and tokens, in order
  typedef struct {
    bit token;
    int ctx;
    int sf;
    int sym;
    int scs[$];
    logic [`MQR_RE_W-1:0] data[NA][NSC];
    logic [`MQR_EXP_W-1:0] exp[NA][NSC];
  } expect_t;

  expect_t expected[$];
  expect_t building;
  localparam int SHIFTS = 7;
  localparam int TABLE_FRAC = 26;
  int shifts_drawn[SHIFTS] = '{default: 0};
  int crs_checked = 0;
  longint done_time[int];
  int waits_beyond = 0;

  // fft model
  function automatic logic [6:0] bit_reverse(input logic [6:0] value);
    for (int b = 0; b < 7; b++) bit_reverse[b] = value[6-b];
  endfunction

  // block exponents over the FFT's range of -13 to 9, different per antenna
  function automatic int symbol_exp(input int ant, input int sf, input int sym);
    return ((sf * 14 + sym + 5 * ant) % 23) - 13;
  endfunction

  // bins with components of 16 to 24 bits, so that every shift of the stored RE occurs, and the
  // edges of the 18-bit word at each shift now and then. Each part comes from one draw, as the
  // bins always have, so the draws of the scenarios stay the same
  function automatic logic signed [`MQR_FFT_BIN_W-1:0] bin_part(input logic [31:0] draw);
    int width;
    int n;
    longint step;
    longint corner;
    width = 16 + int'(draw[31:28]) % 9;
    if (draw[27:24] == 4'd0) begin
      n = int'(draw[31:28]) % 7;
      step = 64'sd1 <<< n;
      case (draw[2:0])
        3'd0: corner = -(64'sd1 <<< (17 + n));
        3'd1: corner = ((64'sd1 <<< 17) - 1) * step;
        3'd2: corner = (64'sd1 <<< (17 + n)) - step / 2 - 1;
        3'd3: corner = (64'sd1 <<< (17 + n)) - step / 2;
        3'd4: corner = -(64'sd1 <<< (`MQR_FFT_BIN_W - 1));
        3'd5: corner = (64'sd1 <<< (`MQR_FFT_BIN_W - 1)) - 1;
        3'd6: corner = -(64'sd1 <<< (17 + n)) - step / 2 - 1;
        default: corner = -(64'sd1 <<< (17 + n)) - step / 2;
      endcase
      return `MQR_FFT_BIN_W'(clip(corner, `MQR_FFT_BIN_W));
    end
    return $signed(draw[`MQR_FFT_BIN_W-1:0]) >>> (`MQR_FFT_BIN_W - width);
  endfunction

  // window advance of a symbol, the same on every antenna, over the whole signed field
  function automatic int symbol_adv(input int sf, input int sym);
    return ((sf * 14 + sym) * 389) % 2048 - 1024;
  endfunction

  // ramp removal of a bin (RE buffer, section Ramp removal), with the table computed here
  function automatic longint table_entry(input int r, input bit sine);
    real value;
    value = real'(64'sd1 <<< TABLE_FRAC) * (sine ? $sin(2.0 * 3.14159265358979323846 * r / 2048.0) :
                       $cos(2.0 * 3.14159265358979323846 * r / 2048.0));
    return longint'($floor(value + 0.5));
  endfunction

  function automatic longint round_part(input longint value, input int bits);
    return (value + (64'sd1 <<< (bits - 1))) >>> bits;
  endfunction

  function automatic longint clip(input longint value, input int width);
    longint high;
    high = (64'sd1 <<< (width - 1)) - 1;
    return (value > high) ? high : (value < -high - 1) ? -high - 1 : value;
  endfunction

  function automatic void ramp_re(input logic signed [`MQR_FFT_BIN_W-1:0] x, input logic signed [`MQR_FFT_BIN_W-1:0] y,
                                  input int k, input int adv, output logic [`MQR_EST_RE_W-1:0] crs,
                                  output logic [`MQR_RE_W-1:0] re, output int shift);
    int phase;
    int quadrant;
    longint c;
    longint s;
    longint u;
    longint v;
    longint turn_i[SHIFTS];
    longint turn_q[SHIFTS];
    // N = 128, so the phase is (k·adv mod 128) · 16
    phase = ((k * adv) & 127) * 16;
    quadrant = phase / 512;
    c = table_entry(phase % 512, 1'b0);
    s = table_entry(phase % 512, 1'b1);
    u = longint'(x) * c - longint'(y) * s;
    v = longint'(x) * s + longint'(y) * c;
    for (int n = 0; n < SHIFTS; n++) begin
      longint round_u;
      longint round_v;
      round_u = round_part(u, TABLE_FRAC + n);
      round_v = round_part(v, TABLE_FRAC + n);
      case (quadrant)
        0: begin
          turn_i[n] = round_u;
          turn_q[n] = round_v;
        end
        1: begin
          turn_i[n] = -round_v;
          turn_q[n] = round_u;
        end
        2: begin
          turn_i[n] = -round_u;
          turn_q[n] = -round_v;
        end
        default: begin
          turn_i[n] = round_v;
          turn_q[n] = -round_u;
        end
      endcase
    end
    crs = {`MQR_EST_W'(clip(turn_q[0], `MQR_EST_W)), `MQR_EST_W'(clip(turn_i[0], `MQR_EST_W))};
    shift = SHIFTS - 1;
    for (int n = SHIFTS - 2; n >= 0; n--) begin
      if (clip(turn_i[n], 18) == turn_i[n] && clip(turn_q[n], 18) == turn_q[n]) shift = n;
    end
    re = {18'(clip(turn_q[shift], 18)), 18'(clip(turn_i[shift], 18))};
  endfunction

  // crs res as the bins written give them
  logic [`MQR_EST_RE_W-1:0] written_crs[int];

  function automatic int bin_key(input int ant, input int ctx, input int sym, input int sc_index);
    return ((ctx * 16 + sym) * NA + ant) * NSC + sc_index;
  endfunction

  // subcarrier of crs re m of a port (RE buffer, section CRS handoff)
  function automatic int crs_sc(input int sf, input int sym, input int port, input int m);
    int nsymb;
    int l;
    int ns;
    int shift;
    nsymb = sc.cp_ext ? 6 : 7;
    l = sym % nsymb;
    ns = 2 * sf + ((sym >= nsymb) ? 1 : 0);
    case (port)
      0: shift = (l == 0) ? 0 : 3;
      1: shift = (l == 0) ? 3 : 0;
      2: shift = 3 * (ns % 2);
      default: shift = 3 + 3 * (ns % 2);
    endcase
    return 6 * m + (shift + int'(cfg_cell_id) % 6) % 6;
  endfunction

  function automatic logic [TW-1:0] make_tag(input int ant, input int ctx, input int sf, input int sym);
    logic [TW-1:0] t;
    t = '0;
    t[`MQR_TAG_ANT_LSB+:`MQR_ANT_W] = `MQR_ANT_W'(ant);
    t[`MQR_TAG_CTX_LSB+:`MQR_CTX_W] = `MQR_CTX_W'(ctx);
    t[`MQR_TAG_EPOCH_LSB] = cfg_epoch;
    t[`MQR_TAG_SF_LSB+:`MQR_SF_W] = `MQR_SF_W'(sf);
    t[`MQR_TAG_SYM_LSB+:`MQR_SYM_W] = `MQR_SYM_W'(sym);
    t[`MQR_TAG_CPEXT_LSB] = sc.cp_ext;
    t[`MQR_TAG_EXP_LSB+:`MQR_EXP_W] = `MQR_EXP_W'(symbol_exp(ant, sf, sym));
    t[`MQR_TAG_ADV_LSB+:`MQR_TAG_ADV_W] = `MQR_TAG_ADV_W'(symbol_adv(sf, sym));
    return t;
  endfunction

  bit drained;
  bit taken_ahead;

  // bins and takes set in a cycle reach the design at its falling edge, see below
  logic [NA-1:0] take_bits = '0;
  logic bin_valid = 1'b0;
  logic [2*`MQR_FFT_BIN_W-1:0] bin_data = '0;
  logic [`MQR_BIN_IDX_W-1:0] bin_index = '0;
  logic bin_first = 1'b0;
  logic bin_last = 1'b0;
  logic bin_eos = 1'b0;
  logic [TW-1:0] bin_tag = '0;

  int early_takes = 0;
  int boundary_takes = 0;
  int drains_after_take = 0;

  // with early_bin set, antenna 0's slot for the next symbol is taken from that
  // bin of the present symbol on, as the shared fft commits a lane's next item
  // once the take of its present one has closed
  task automatic send_symbol(input int ctx, input int sf, input int sym, input int drain_bin,
                             input int next_sym = -1, input int next_ctx = -1, input int next_sf = -1);
    writing_key = key_of(run, sf, sym);
    building.token = 1'b0;
    building.ctx = ctx;
    building.sf = sf;
    building.sym = sym;
    data_scs(ctx, sf, sym, building.scs);
    if (building.scs.size() != 0) begin
      reader_t r;
      r.key = key_of(run, sf, sym);
      r.sf  = sf;
      r.sym = sym;
      taps_of(ctx, sym, r.slots, r.taps);
      readers.push_back(r);
    end
    for (int a = 0; a < NA; a++) begin
      if (a == 0 && taken_ahead) begin
        taken_ahead = 1'b0;
      end else begin
        if (a == 0) waiting_key = key_of(run, sf, sym);
        while (!rb_slot_free[a]) @(posedge clk);
        if (a == 0) begin
          waiting_key = -1;
          check_reuse(ctx, sf, sym);
        end
        take_bits[a] = 1'b1;
        @(posedge clk);
        take_bits[a] = 1'b0;
      end
      repeat ($urandom_range(0, 3)) @(posedge clk);
      for (int i = 0; i < NBIN; i++) begin
        logic [6:0] k;
        logic [2*`MQR_FFT_BIN_W-1:0] value;
        logic signed [`MQR_FFT_BIN_W-1:0] value_i;
        logic signed [`MQR_FFT_BIN_W-1:0] value_q;
        logic [`MQR_RE_W-1:0] re;
        logic [`MQR_EST_RE_W-1:0] crs;
        int shift;
        int s;
        if (drain_bin >= 0 && a == NA - 1 && i == drain_bin) begin
          drained = 1'b1;
          if (taken_ahead) drains_after_take++;
          taken_ahead = 1'b0;
          writing_key = -1;
          bin_valid = 1'b0;
          return;
        end

        // take ahead
        take_bits[0] = 1'b0;
        if (a == 0 && sc.early_bin >= 0 && i >= sc.early_bin && next_sym >= 0 && !taken_ahead && rb_slot_free[0]) begin
          check_reuse(next_ctx, next_sf, next_sym);
          take_bits[0] = 1'b1;
          taken_ahead = 1'b1;
          early_takes++;
          if (next_sf != sf) boundary_takes++;
        end

        k = bit_reverse(7'(i));
        value = {bin_part($urandom), bin_part($urandom)};
        bin_valid = 1'b1;
        bin_index = `MQR_BIN_IDX_W'(k);
        bin_first = (i == 0);
        bin_last  = (i == NBIN - 1);
        bin_eos   = 1'b0;
        bin_tag   = make_tag(a, ctx, sf, sym);
        bin_data  = value;
        if (k >= NBIN - NSC / 2) s = int'(k) - NBIN + NSC / 2;
        else if (k >= 1 && k <= NSC / 2) s = int'(k) + NSC / 2 - 1;
        else s = -1;
        value_i = value[`MQR_FFT_BIN_W-1:0];
        value_q = value[`MQR_FFT_BIN_W+:`MQR_FFT_BIN_W];
        ramp_re(value_i, value_q, int'(k), symbol_adv(sf, sym), crs, re, shift);
        if (s >= 0) begin
          building.data[a][s] = re;
          building.exp[a][s] = `MQR_EXP_W'(symbol_exp(a, sf, sym) - `MQR_FFT_BIN_FRAC + shift);
          shifts_drawn[shift]++;
          written_crs[bin_key(a, ctx, sym, s)] = crs;
        end
        @(posedge clk);
      end
      take_bits[0] = 1'b0;
      bin_valid = 1'b0;
      bin_first = 1'b0;
      bin_last  = 1'b0;
    end
    writing_key = -1;
    if (building.scs.size() != 0) expected.push_back(building);
  endtask

  task automatic send_token(input int ctx, input int sf);
    expect_t t;
    bin_valid = 1'b1;
    bin_eos   = 1'b1;
    bin_first = 1'b0;
    bin_last  = 1'b0;
    bin_tag   = make_tag(0, ctx, sf, 0);
    t.token = 1'b1;
    t.ctx = ctx;
    t.sf = sf;
    t.sym = 0;
    expected.push_back(t);
    @(posedge clk);
    bin_valid = 1'b0;
    bin_eos   = 1'b0;
  endtask

  // crs estimator model: est_done for each crs symbol once every antenna has
  // delivered its last crs re, in arrival order, after a random delay
  typedef struct {
    int ctx;
    int sf;
    int sym;
    longint due;
  } done_t;
  done_t done_queue[$];
  int crs_lasts[int];
  int done_waiting = 0;
  int done_waiting_max = 0;

  always @(posedge clk) begin
    if (cfg_input_en && m_crs_valid && `MQR_TAG_EPOCH(m_crs_tag) == cfg_epoch) begin
      int key;
      key = bin_key(int'(`MQR_TAG_ANT(m_crs_tag)), int'(`MQR_TAG_CTX(m_crs_tag)), int'(`MQR_TAG_SYM(m_crs_tag)),
                    crs_sc(int'(`MQR_TAG_SF(m_crs_tag)), int'(`MQR_TAG_SYM(m_crs_tag)), int'(m_crs_port),
                           int'(m_crs_idx)));
      check(written_crs.exists(key) && m_crs_data == written_crs[key], $sformatf(
            "sf %0d sym %0d antenna %0d port %0d m %0d: crs re %h, expected %h", `MQR_TAG_SF(m_crs_tag),
            `MQR_TAG_SYM(m_crs_tag), `MQR_TAG_ANT(m_crs_tag), m_crs_port, m_crs_idx, m_crs_data,
            written_crs.exists(key) ? written_crs[key] : 'x));
      crs_checked++;
    end
    if (!cfg_input_en) begin
      done_queue.delete();
      crs_lasts.delete();
    end else if (m_crs_valid && m_crs_last && `MQR_TAG_EPOCH(m_crs_tag) == cfg_epoch) begin
      int k;
      k = key_of(run, int'(`MQR_TAG_SF(m_crs_tag)), int'(`MQR_TAG_SYM(m_crs_tag)));
      crs_lasts[k] = crs_lasts.exists(k) ? crs_lasts[k] + 1 : 1;
      check(crs_lasts[k] <= NA, $sformatf("sf %0d sym %0d: last crs re %0d times", `MQR_TAG_SF(m_crs_tag),
                                          `MQR_TAG_SYM(m_crs_tag), crs_lasts[k]));
      if (crs_lasts[k] == NA) begin
        done_t d;
        d.ctx = int'(`MQR_TAG_CTX(m_crs_tag));
        d.sf  = int'(`MQR_TAG_SF(m_crs_tag));
        d.sym = int'(`MQR_TAG_SYM(m_crs_tag));
        d.due = cycle + $urandom_range(sc.done_min, sc.done_max);
        if (done_queue.size() != 0 && done_queue[$].due >= d.due) d.due = done_queue[$].due + 1;
        done_queue.push_back(d);
      end
    end
  end

  always @(posedge clk) begin
    est_done <= 1'b0;
    if (cfg_input_en && done_queue.size() != 0 && done_queue[0].due <= cycle) begin
      done_t d;
      int k;
      d = done_queue.pop_front();
      k = store_slot_of(d.ctx, d.sym);
      check(store_key[k] == key_of(run, d.sf, d.sym), $sformatf(
            "estimates of sf %0d sym %0d done in slot %0d, which another crs symbol has taken since", d.sf, d.sym, k));
      store_done[k] = cycle + 1;
      est_done <= 1'b1;
      est_done_ctx <= `MQR_CTX_W'(d.ctx);
      est_done_sym <= `MQR_SYM_W'(d.sym);
      est_done_slot <= `MQR_EST_SLOT_W'(est_slot_of(d.ctx, d.sym));
      done_time[key_of(run, d.sf, d.sym)] = cycle + 1;
    end
  end

  // interpolator: its skid and stages up to the read stage hold six beats, a
  // beat leaves the read stage at the sink's rate, and a symbol is released in
  // the cycle after its last beat leaves. A stall stops the input and the read
  // stage, a hold only the read stage
  localparam int IP_BEATS = 6;

  typedef struct {
    bit last;
    int key;
  } ip_beat_t;

  ip_beat_t ip_pipe[$];
  longint stall_from = 0;
  longint stall_until = 0;
  longint hold_until = 0;
  int hold_key = -1;
  int hold_waiting = -1;
  longint hold_released = 0;
  wire [3:0] ring_used;

  // stalls placed at the first beat of a symbol: the offset from it and the length
  int trigger_offset[int];
  int trigger_length[int];
  longint placed_from = 0;
  longint placed_until = 0;
  bit ip_in_symbol = 1'b0;

  always @(posedge clk) begin
    bit stalled;
    stalled = (cycle >= stall_from && cycle < stall_until) || (cycle >= placed_from && cycle < placed_until);
    est_release <= 1'b0;
    if (!cfg_input_en) begin
      ip_pipe.delete();
      readers.delete();
      ip_in_symbol = 1'b0;
    end else begin
      if (m_re_valid && m_re_ready && `MQR_TAG_EPOCH(m_re_tag) == cfg_epoch) begin
        ip_beat_t b;
        b.last = m_re_last;
        b.key  = key_of(run, int'(`MQR_TAG_SF(m_re_tag)), int'(`MQR_TAG_SYM(m_re_tag)));
        ip_pipe.push_back(b);
        if (b.last && b.key == hold_key) hold_until = cycle + 64'(sc.hold_cycles);
        if (!m_re_eos && !ip_in_symbol) begin
          check_reads(b.key, "first beat");
          if (trigger_offset.exists(b.key)) begin
            placed_from  = cycle + 64'(trigger_offset[b.key]);
            placed_until = placed_from + 64'(trigger_length[b.key]);
            trigger_offset.delete(b.key);
          end
        end
        if (!m_re_eos) ip_in_symbol = !b.last;
        if (b.last) delivered[b.key] = 1'b1;
      end
      if (ip_pipe.size() != 0 && cycle >= hold_until && !stalled && $urandom_range(0, 99) < sc.ready_pct) begin
        ip_beat_t b;
        b = ip_pipe.pop_front();
        if (b.last) begin
          check_reads(b.key, "release");
          check(!release_time.exists(b.key), $sformatf("key %0d released twice", b.key));
          est_release <= 1'b1;
          release_time[b.key] = cycle + 1;
          if (b.key == hold_key) begin
            hold_waiting  = waiting_key;
            hold_released = cycle + 1;
          end
        end
      end
      while (readers.size() != 0 && released(readers[0].key)) void'(readers.pop_front());
    end
    m_re_ready <= (ip_pipe.size() < IP_BEATS) && !stalled;
  end

  // estimate slot of the latest crs symbol of each configured port's group at or
  // before the symbol, 0 for a port that is not configured
  function automatic logic [`MQR_MAX_PORTS*`MQR_EST_SLOT_W-1:0] est_slot_field(input int ctx, input int sym);
    logic [`MQR_MAX_PORTS*`MQR_EST_SLOT_W-1:0] field;
    field = '0;
    for (int p = 0; p < sc.ports[ctx]; p++) begin
      int pos[4];
      int count;
      count = crs_symbols(p / 2, 4, sc.cp_ext, sc.nsym[ctx], pos);
      for (int i = 0; i < count; i++) begin
        if (pos[i] <= sym) field[p*`MQR_EST_SLOT_W+:`MQR_EST_SLOT_W] = `MQR_EST_SLOT_W'(estimate_slot(p / 2, i, ctx));
      end
    end
    return field;
  endfunction

  // output check
  logic [`MQR_MAX_PORTS*`MQR_EST_SLOT_W-1:0] want_est_slot;
  int beat_index = 0;
  int symbols_done = 0;
  int tokens_done = 0;
  always @(posedge clk) begin
    if (rst_n && m_re_valid && m_re_ready && `MQR_TAG_EPOCH(m_re_tag) == cfg_epoch && cfg_input_en) begin
      if (expected.size() == 0) begin
        check(1'b0, "beat with nothing expected");
      end else if (expected[0].token) begin
        check(m_re_eos && int'(`MQR_TAG_SF(m_re_tag)) == expected[0].sf && int'(`MQR_TAG_CTX(m_re_tag)
              ) == expected[0].ctx, $sformatf(
              "token of subframe %0d expected, eos %0d sf %0d sym %0d sc %0d",
              expected[0].sf,
              m_re_eos,
              `MQR_TAG_SF(m_re_tag),
              `MQR_TAG_SYM(m_re_tag),
              m_re_sc
              ));
        void'(expected.pop_front());
        tokens_done++;
      end else begin
        expect_t e;
        int s;
        int left;
        e = expected[0];
        s = e.scs[beat_index];
        left = e.scs.size() - beat_index - 1;
        check(!m_re_eos && int'(`MQR_TAG_SF(m_re_tag)) == e.sf && int'(`MQR_TAG_SYM(m_re_tag)) == e.sym && int'(
              `MQR_TAG_CTX(m_re_tag)
              ) == e.ctx && int'(m_re_sc) == s && int'(m_re_left) == left && m_re_last == (left == 0), $sformatf(
              "sf %0d sym %0d re %0d: expected sc %0d left %0d, got eos %0d sf %0d sym %0d sc %0d left %0d",
              e.sf,
              e.sym,
              beat_index,
              s,
              left,
              m_re_eos,
              `MQR_TAG_SF(m_re_tag),
              `MQR_TAG_SYM(m_re_tag),
              m_re_sc,
              m_re_left
              ));
        for (int a = 0; a < NA; a++) begin
          check(m_re_data[a*`MQR_RE_W+:`MQR_RE_W] == e.data[a][s], $sformatf(
                "sf %0d sym %0d sc %0d antenna %0d data", e.sf, e.sym, s, a));
          check(m_re_exp[a*`MQR_EXP_W+:`MQR_EXP_W] == e.exp[a][s], $sformatf(
                "sf %0d sym %0d sc %0d antenna %0d exponent %0d, expected %0d", e.sf, e.sym, s, a,
                $signed(m_re_exp[a*`MQR_EXP_W+:`MQR_EXP_W]), $signed(e.exp[a][s])));
        end
        if (beat_index == 0) want_est_slot = est_slot_field(e.ctx, e.sym);
        check(m_re_est_slot == want_est_slot, $sformatf("sf %0d sym %0d sc %0d: estimate slots %h, expected %h", e.sf,
                                                        e.sym, s, m_re_est_slot, want_est_slot));
        if (beat_index == 0) begin
          int need[$];
          needed(e.ctx, e.sym, need);
          foreach (need[i]) begin
            int k;
            k = key_of(run, e.sf, need[i]);
            check(done_time.exists(k) && done_time[k] < cycle, $sformatf(
                  "sf %0d sym %0d left before the estimates of symbol %0d", e.sf, e.sym, need[i]));
            if (need[i] > e.sym) waits_beyond++;
          end
        end
        if (left == 0) begin
          void'(expected.pop_front());
          beat_index = 0;
          symbols_done++;
        end else begin
          beat_index++;
        end
      end
    end
  end

  // the cases the scenarios are built to reach
  assign ring_used = u_dut.g_carrier[0].u_reader.alloc_seq_reg - u_dut.g_carrier[0].u_reader.rd_seq_reg;
  wire alloc_now = u_dut.g_carrier[0].u_reader.alloc;
  wire [3:0] alloc_sym = u_dut.g_carrier[0].u_reader.ev_sym;
  int last_slot_syms[int];
  int boundary_held = 0;
  int estimated_unread = 0;
  int estimated_unread_max = 0;

  always @(posedge clk) begin
    if (rst_n && cfg_input_en) begin
      // a crs symbol written into the last free slot while the data before it waits
      if (alloc_now && ring_used == 4'd7) last_slot_syms[int'(alloc_sym)] = 1;
      if (alloc_now && alloc_sym == 4'd0 && ring_used >= 4'd2) boundary_held++;
    end
  end

  // symbols the fft waits for with every ring entry held, and with room left,
  // where only the estimate guard holds the lane back
  int outside_mask = 0;
  int guard_cycles[int];

  // a stall at the end of each subframe but the last, at the first beat of one
  // of its last data symbols
  task automatic place_stalls(input scenario_t s, input int first_index, input int count);
    for (int f = first_index; f + 1 < first_index + count; f++) begin
      int ctx;
      int sf;
      int sym;
      int scs[$];
      ctx = f % NCTX;
      sf  = (s.first_sf + f) % 10;
      sym = draw(s.nsym[ctx] - 5, s.nsym[ctx] - 1);
      data_scs(ctx, sf, sym, scs);
      while (scs.size() == 0 && sym > 0) begin
        sym--;
        data_scs(ctx, sf, sym, scs);
      end
      trigger_offset[key_of(run, sf, sym)] = draw(0, 400);
      trigger_length[key_of(run, sf, sym)] = draw(s.stall_min, s.stall_max);
    end
  endtask

  function automatic string symbol_list(input int mask);
    string text;
    text = "";
    for (int l = 0; l < 16; l++) if (mask[l]) text = {text, (text == "") ? "" : " ", $sformatf("%0d", l)};
    return (text == "") ? "none" : text;
  endfunction

  int guard_mask = 0;

  // estimates that arrived for crs symbols still in the ring
  int done_count = 0;
  int crs_read = 0;
  always @(posedge clk) begin
    if (!cfg_input_en) begin
      done_count <= 0;
      crs_read   <= 0;
    end else begin
      if (est_done) done_count <= done_count + 1;
      if (u_dut.g_carrier[0].u_reader.free_entry && (|u_dut.g_carrier[0].u_reader.u_guard.free_self)) begin
        crs_read <= crs_read + 1;
      end
    end
    if (done_count - crs_read > estimated_unread_max) estimated_unread_max = done_count - crs_read;
  end

  // one scenario: contexts, subframes, then every expected beat must leave
  task automatic run_scenario(input scenario_t s);
    int sent;
    int sf;
    int syms;
    int drain_bin;
    int index;
    int epoch_drains;
    sc = s;
    run++;
    draw_state = 32'(s.seed) * 32'd2654435761;
    across_mask = '{0, 0, 0};
    outside_mask = 0;
    guard_mask = 0;
    guard_cycles.delete();
    delivered.delete();
    trigger_offset.delete();
    trigger_length.delete();
    placed_from = 0;
    placed_until = 0;
    read_checks = 0;
    boundary_takes = 0;
    drains_after_take = 0;
    epoch_drains = 0;
    hold_key = (s.hold_sym >= 0) ? key_of(run, (s.first_sf + s.hold_subframe) % 10, s.hold_sym) : -1;
    hold_waiting = -1;
    reuse_checks = 0;
    last_slot_syms.delete();
    boundary_held = 0;
    estimated_unread_max = 0;
    drained = 1'b0;
    taken_ahead = 1'b0;
    early_takes = 0;
    cfg_cp_ext <= s.cp_ext;
    for (int c = 0; c < NCTX; c++) begin
      ctx_table[c*CW+:CW] <= make_ctx((s.first_sf + c) % 10, s.nsym[c], s.ports[c], s.cfi[c], s.rbmap[c]);
    end
    cfg_epoch <= ~cfg_epoch;
    @(posedge clk);
    cfg_input_en <= 1'b1;
    @(posedge clk);
    stall_from = cycle + 64'(s.stall_at);
    stall_until = stall_from + 64'(s.stall_cycles);
    sent = 0;
    index = 0;
    for (int e = 0; e < s.epochs; e++) begin
      int drain_subframe;
      int drain_mode;
      int epoch_drain_bin;
      drain_subframe = -1;
      if (e > 0) begin
        // the next epoch starts behind the clear, with the following subframe
        run++;
        cfg_epoch <= ~cfg_epoch;
        @(posedge clk);
        cfg_input_en <= 1'b1;
        @(posedge clk);
      end
      if (e + 1 < s.epochs) begin
        drain_subframe = draw(0, s.subframes - 1);
        drain_mode = draw(0, 2);
        epoch_drain_bin = draw(0, NBIN - 1);
      end
      if (s.stall_max > 0) place_stalls(s, index, (drain_subframe >= 0) ? drain_subframe + 1 : s.subframes);
      for (int f = 0; f < s.subframes; f++) begin
        int ctx;
        int next_ctx;
        int next_sf;
        bit across;
        ctx = index % NCTX;
        sf = (s.first_sf + index) % 10;
        next_ctx = (index + 1) % NCTX;
        next_sf = (s.first_sf + index + 1) % 10;
        across = s.early_across && (e + 1 < s.epochs || f + 1 < s.subframes);
        for (int l = 0; l < s.nsym[ctx]; l++) begin
          drain_bin = (s.drain_at == sent) ? 50 : -1;
          if (f == drain_subframe && drain_mode < 2 && l + 1 == s.nsym[ctx]) drain_bin = epoch_drain_bin;
          if (l + 1 < s.nsym[ctx]) send_symbol(ctx, sf, l, drain_bin, l + 1, ctx, sf);
          else if (across) send_symbol(ctx, sf, l, drain_bin, 0, next_ctx, next_sf);
          else send_symbol(ctx, sf, l, drain_bin);
          sent++;
          if (drained) break;
          repeat ($urandom_range(0, s.gap_max)) @(posedge clk);
        end
        index++;
        if (drained) break;
        send_token(ctx, sf);
        if (f == drain_subframe) begin
          // drain behind the token, with the next subframe's symbol 0 taken
          repeat (draw(0, 200)) @(posedge clk);
          drained = 1'b1;
          if (taken_ahead) drains_after_take++;
          taken_ahead = 1'b0;
          break;
        end
      end
      if (drained && e + 1 < s.epochs) begin
        cfg_input_en <= 1'b0;
        repeat (8) @(posedge clk);
        check(!rb_busy || m_re_valid, $sformatf("%s: busy 8 cycles after the input enable fell", s.name));
        expected.delete();
        beat_index = 0;
        drained = 1'b0;
        epoch_drains++;
      end
      if (drained) break;
    end
    if (drained) begin
      // the rest of the scenario starts again behind a clear
      int held;
      held = ring_used;
      check(held >= 4, $sformatf("%s: drain met %0d symbols in the ring, at least 4 wanted", s.name, held));
      cfg_input_en <= 1'b0;
      repeat (8) @(posedge clk);
      check(!rb_busy || m_re_valid, $sformatf("%s: busy 8 cycles after the input enable fell", s.name));
      expected.delete();
      beat_index = 0;
      run++;
      cfg_epoch <= ~cfg_epoch;
      @(posedge clk);
      cfg_input_en <= 1'b1;
      @(posedge clk);
      for (int f = 0; f < 2; f++) begin
        int ctx;
        ctx = f % NCTX;
        sf  = (s.first_sf + f) % 10;
        for (int l = 0; l < s.nsym[ctx]; l++) begin
          send_symbol(ctx, sf, l, -1);
          repeat ($urandom_range(0, s.gap_max)) @(posedge clk);
        end
        send_token(ctx, sf);
      end
    end
    while (expected.size() != 0 || ip_pipe.size() != 0) @(posedge clk);
    repeat (20) @(posedge clk);
    check(!rb_busy, $sformatf("%s: busy after its last beat", s.name));
    check(readers.size() == 0, $sformatf("%s: %0d symbols never released", s.name, readers.size()));
    if (s.hold_sym >= 0 && s.reuse_sym >= 0) begin
      int reuse_key;
      int reuse_scs[$];
      reuse_key = key_of(run, (s.first_sf + s.hold_subframe + 1) % 10, s.reuse_sym);
      data_scs((s.hold_subframe + 1) % NCTX, (s.first_sf + s.hold_subframe + 1) % 10, s.reuse_sym, reuse_scs);
      check(hold_waiting == reuse_key, $sformatf(
            "%s: the fft was not waiting to take symbol %0d of the next subframe at the release", s.name, s.reuse_sym));
      if (reuse_scs.size() != 0) begin
        check(release_time.exists(reuse_key), $sformatf("%s: symbol %0d never released", s.name, s.reuse_sym));
      end
      $display("%s: sf %0d sym %0d released at cycle %0d after a hold of %0d cycles, with the fft waiting on the symbol %0d after it",
               s.name, (s.first_sf + s.hold_subframe) % 10, s.hold_sym, hold_released, s.hold_cycles, s.reuse_sym);
    end
    if (s.full_sym >= 0) begin
      int full_syms[$];
      foreach (last_slot_syms[k]) full_syms.push_back(k);
      check(last_slot_syms.exists(s.full_sym), $sformatf(
            "%s: symbol %0d was never written into the last free slot", s.name, s.full_sym));
      $display("%s: symbols written into the last free slot: %p", s.name, full_syms);
    end
    if (s.early_bin >= 0) begin
      check(early_takes != 0, $sformatf("%s: no slot was taken during the symbol before", s.name));
    end
    $display(
        "%s: done at cycle %0d, %0d symbols and %0d tokens out, %0d waits for a later crs symbol, %0d subframe starts behind unread symbols, at most %0d estimates waiting, %0d crs takes checked against releases, %0d takes during the symbol before",
        s.name, cycle, symbols_done, tokens_done, waits_beyond, boundary_held, estimated_unread_max, reuse_checks,
        early_takes);
    check(epoch_drains == s.epochs - 1, $sformatf("%s: %0d drains, %0d wanted", s.name, epoch_drains, s.epochs - 1));
    foreach (guard_cycles[k]) if (guard_cycles[k] >= 16) guard_mask |= 1 << (k % 16);
    if (s.seed != 0) begin
      $display(
          "%s seed %0d: %0d takes across the boundary, %0d drains (%0d with the next slot taken), crs symbols taken while the subframe before was written: %s, unread: %s, unreleased: %s; waits outside a full ring: %s, waits on the guard: %s; %0d symbols checked against the estimates they read",
          s.name, s.seed, boundary_takes, epoch_drains, drains_after_take, symbol_list(across_mask[0]),
          symbol_list(across_mask[1]), symbol_list(across_mask[2]), symbol_list(outside_mask), symbol_list(guard_mask),
          read_checks);
    end
    cfg_input_en <= 1'b0;
    repeat (10) @(posedge clk);
  endtask

  // a scenario over several seeds, which must reach its cases on one of them
  task automatic run_seeds(input scenario_t s, input int seeds);
    int written;
    int unread;
    int unreleased;
    int outside;
    int guard;
    int taken_drains;
    taken_drains = 0;
    written = 0;
    unread = 0;
    unreleased = 0;
    outside = 0;
    guard = 0;
    for (int k = 1; k <= seeds; k++) begin
      s.seed = k;
      run_scenario(s);
      written |= across_mask[0];
      unread |= across_mask[1];
      unreleased |= across_mask[2];
      outside |= outside_mask;
      guard |= guard_mask;
      taken_drains += drains_after_take;
    end
    if (s.epochs > 1) begin
      check(taken_drains != 0, $sformatf("%s: no drain came with the next subframe's symbol 0 taken", s.name));
    end
    check((written & s.need_written) == s.need_written, $sformatf(
          "%s: crs symbols %s not taken while the subframe before was written", s.name,
          symbol_list(s.need_written & ~written)));
    check((unread & s.need_unread) == s.need_unread, $sformatf(
          "%s: crs symbols %s not taken while the subframe before was unread", s.name,
          symbol_list(s.need_unread & ~unread)));
    check((unreleased & s.need_unreleased) == s.need_unreleased, $sformatf(
          "%s: crs symbols %s not taken while the subframe before was unreleased", s.name,
          symbol_list(s.need_unreleased & ~unreleased)));
    if (s.outside_sym >= 0) begin
      check(outside[s.outside_sym], $sformatf("%s: symbol %0d never waited outside a full ring", s.name, s.outside_sym));
    end
    if (s.guard_sym >= 0) begin
      check(guard[s.guard_sym], $sformatf("%s: the guard never held symbol %0d with room in the ring", s.name,
                                          s.guard_sym));
    end
  endtask

  function automatic scenario_t base(input string name, input bit cp_ext, input int ports, input int cfi);
    scenario_t s;
    s.name   = name;
    s.cp_ext = cp_ext;
    for (int c = 0; c < NCTX; c++) begin
      s.ports[c] = ports;
      s.cfi[c]   = cfi;
      s.nsym[c]  = cp_ext ? 12 : 14;
      s.rbmap[c] = 6'b111111;
    end
    s.first_sf = 1;
    s.subframes = 3;
    s.done_min = 30;
    s.done_max = 120;
    s.ready_pct = 90;
    s.stall_at = 0;
    s.stall_cycles = 0;
    s.drain_at = -1;
    s.gap_max = 20;
    s.full_sym = -1;
    s.hold_subframe = 0;
    s.hold_sym = -1;
    s.hold_cycles = 0;
    s.reuse_sym = -1;
    s.early_bin = -1;
    s.early_across = 1'b0;
    s.seed = 0;
    s.stall_min = 0;
    s.stall_max = 0;
    s.epochs = 1;
    s.outside_sym = -1;
    s.guard_sym = -1;
    s.need_written = 0;
    s.need_unread = 0;
    s.need_unreleased = 0;
    return s;
  endfunction

  initial begin
    scenario_t s;
    cfg_cell_id = `MQR_CELL_ID_W'($urandom_range(0, 503));
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // one port, cfi 1: symbols 1 to 3 wait for symbol 4, which is written into
    // the last free slot behind the unread end of the subframe before
    s = base("one_port_slots", 1'b0, 1, 1);
    s.done_min = 300;
    s.done_max = 600;
    s.full_sym = 4;
    s.ready_pct = 12;
    run_scenario(s);

    // four ports, cfi 1: symbols 2 to 7 wait for symbol 8, written into the last slot
    s = base("four_port_slots", 1'b0, 4, 1);
    s.done_min = 400;
    s.done_max = 700;
    s.full_sym = 8;
    s.ready_pct = 12;
    run_scenario(s);

    // two ports, quick estimates, a slow sink: many estimates wait for the reader
    s = base("two_port_queue", 1'b0, 2, 2);
    s.done_min = 0;
    s.done_max = 10;
    s.ready_pct = 20;
    s.gap_max = 0;
    run_scenario(s);

    // subframe boundary with the last symbols of the subframe before unread
    s = base("boundary_stall", 1'b0, 4, 3);
    s.stall_at = 3000;
    s.stall_cycles = 4000;
    s.subframes = 4;
    s.full_sym = 0;
    s.ready_pct = 12;
    run_scenario(s);

    // port counts that change from subframe to subframe, sparse allocations
    s = base("port_change", 1'b0, 1, 2);
    s.ports = '{4, 1, 2, 4};
    s.cfi = '{1, 3, 2, 2};
    s.rbmap = '{6'b000001, 6'b100000, 6'b000000, 6'b010010};
    s.subframes = 6;
    s.first_sf = 8;
    run_scenario(s);

    // a drain in the middle of a symbol while data symbols wait for symbol 8
    s = base("drain_waiting", 1'b0, 4, 1);
    s.done_min = 500;
    s.done_max = 800;
    s.drain_at = 8;
    run_scenario(s);

    // extended cp: crs symbols 0, 3, 6 and 9, and 1 and 7 for ports 2 and 3
    s = base("extended_one_port", 1'b1, 1, 1);
    s.done_min = 300;
    s.done_max = 600;
    s.full_sym = 3;
    s.ready_pct = 12;
    run_scenario(s);

    // symbol 0 waits long for its estimates, so symbols 0 to 6 hold every other
    // slot when symbol 7 is written
    s = base("extended_four_port", 1'b1, 4, 1);
    s.done_min = 1500;
    s.done_max = 2500;
    s.full_sym = 7;
    run_scenario(s);

    // the last beats of symbol 13 wait in the interpolator for 20,000 cycles:
    // symbol 7 of the next subframe refills the estimate slot of symbol 7,
    // which symbol 13 extrapolates from, and must wait for the release
    s = base("release_hold", 1'b0, 1, 1);
    s.subframes = 2;
    s.hold_sym = 13;
    s.hold_cycles = 20000;
    s.reuse_sym = 7;
    run_scenario(s);

    // shorter downlink parts: symbol 8 is past the last group 1 symbol, and
    // group 0 ends at symbol 7
    s = base("short_subframes", 1'b0, 4, 1);
    s.nsym = '{9, 8, 12, 3};
    s.subframes = 4;
    s.done_min = 200;
    s.done_max = 400;
    run_scenario(s);

    // release_hold with the next slot taken from bin 16 of the symbol before:
    // symbol 7 must still wait for the release while symbol 6 is written
    s = base("release_hold_early", 1'b0, 1, 1);
    s.subframes = 2;
    s.hold_sym = 13;
    s.hold_cycles = 20000;
    s.reuse_sym = 7;
    s.early_bin = 16;
    run_scenario(s);

    // two_port_queue with the next slot taken from bin 16 of the symbol before
    s = base("two_port_queue_early", 1'b0, 2, 2);
    s.done_min = 0;
    s.done_max = 10;
    s.ready_pct = 20;
    s.gap_max = 0;
    s.early_bin = 16;
    run_scenario(s);

    // four ports with quick estimates and the next slot taken early, over three
    // subframe boundaries
    s = base("four_port_early", 1'b0, 4, 1);
    s.subframes = 4;
    s.ready_pct = 25;
    s.done_min = 0;
    s.done_max = 40;
    s.early_bin = 16;
    run_scenario(s);

    // early takes across the subframe boundary: symbol 0 of the next subframe is
    // taken while the last symbol is written, and a stall at the end of each
    // subframe leaves its last symbols unread while the next one's crs symbols
    // take their slots
    s = base("boundary_early_one_port", 1'b0, 1, 1);
    s.gap_max = 4;
    s.early_bin = 16;
    s.early_across = 1'b1;
    s.stall_min = 1200;
    s.stall_max = 3600;
    s.need_written = 'b1;
    s.need_unread = 'b1_0000;
    run_seeds(s, 3);

    s.name = "boundary_early_two_port";
    s.ports = '{2, 2, 2, 2};
    s.cfi = '{2, 2, 2, 2};
    run_seeds(s, 3);

    s.name = "boundary_early_four_port";
    s.ports = '{4, 4, 4, 4};
    s.cfi = '{1, 1, 1, 1};
    s.need_unread = 'b1_0010;
    run_seeds(s, 3);

    // extended cp: symbols 10 and 11 extrapolate from 6 and 9, so the guard keeps
    // the next subframe's symbol 6 out while they are unread
    s = base("boundary_early_ext_one_port", 1'b1, 1, 1);
    s.gap_max = 4;
    s.early_bin = 16;
    s.early_across = 1'b1;
    s.stall_min = 1200;
    s.stall_max = 3600;
    s.need_written = 'b1;
    s.need_unread = 'b1000;
    s.guard_sym = 6;
    run_seeds(s, 3);

    s.name = "boundary_early_ext_two_port";
    s.ports = '{2, 2, 2, 2};
    s.cfi = '{2, 2, 2, 2};
    run_seeds(s, 2);

    s.name = "boundary_early_ext_four_port";
    s.ports = '{4, 4, 4, 4};
    s.cfi = '{1, 1, 1, 1};
    s.need_unread = 'b1010;
    run_seeds(s, 3);

    // three epochs, each but the last drained at the end of a subframe, during
    // its last symbol or behind its token, with the next symbol 0 taken
    s = base("boundary_early_drain", 1'b0, 4, 2);
    s.gap_max = 4;
    s.early_bin = 16;
    s.early_across = 1'b1;
    s.stall_min = 1200;
    s.stall_max = 3600;
    s.subframes = 2;
    s.epochs = 3;
    s.need_written = 'b1;
    run_seeds(s, 2);

    // a short subframe before a full one, its last symbol held in the
    // interpolator: after 3 symbols the guard keeps the next symbol 0 out, and
    // after 9 symbols the next symbol 4
    s = base("short_boundary_three", 1'b0, 4, 1);
    s.nsym = '{3, 14, 14, 14};
    s.subframes = 2;
    s.gap_max = 4;
    s.early_bin = 16;
    s.early_across = 1'b1;
    s.hold_sym = 2;
    s.hold_cycles = 4000;
    s.reuse_sym = 0;
    s.guard_sym = 0;
    run_seeds(s, 1);

    s.name = "short_boundary_nine";
    s.nsym = '{9, 14, 14, 14};
    s.hold_sym = 8;
    s.reuse_sym = 4;
    s.guard_sym = 4;
    run_seeds(s, 1);

    // after 12 symbols the last one reads only slot 3 of group 0 and the group 1
    // slots of its own context, so the next subframe's symbols 7 and 8 take
    // their slots while it is unreleased
    s.name = "short_boundary_twelve";
    s.nsym = '{12, 14, 14, 14};
    s.hold_sym = 11;
    s.reuse_sym = -1;
    s.guard_sym = -1;
    s.need_unreleased = 'b1_1000_0000;
    run_seeds(s, 1);

    // symbol 0 estimated only after symbol 7 is written, so symbols 0 to 7 hold
    // every slot and symbol 8 waits outside the full ring
    s = base("four_port_outside", 1'b0, 4, 1);
    s.subframes = 2;
    s.gap_max = 4;
    s.done_min = 2400;
    s.done_max = 2800;
    s.outside_sym = 8;
    run_seeds(s, 1);

    for (int k = 0; k < SHIFTS; k++) begin
      check(shifts_drawn[k] != 0, $sformatf("no data re with shift %0d was written", k));
    end
    check(crs_checked != 0, "no crs re was checked");
    $display("data res written with shifts 0 to 6: %0d, %0d, %0d, %0d, %0d, %0d, %0d; %0d crs res checked",
             shifts_drawn[0], shifts_drawn[1], shifts_drawn[2], shifts_drawn[3], shifts_drawn[4],
             shifts_drawn[5], shifts_drawn[6], crs_checked);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // cycle watchdog
  always @(posedge clk) begin
    if (cycle == WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles, %0d beats still expected", cycle, expected.size());
      if (expected.size() != 0) begin
        $display("%s seed %0d: next sf %0d sym %0d (token %0d) at its beat %0d, %0d ring entries, slot free %b, fft waiting on sf %0d sym %0d, %0d beats in the interpolator, %0d estimates due, %0d symbols unreleased",
                 sc.name, sc.seed, expected[0].sf, expected[0].sym, expected[0].token, beat_index, ring_used, rb_slot_free,
                 (waiting_key >= 0) ? (waiting_key / 16) % 16 : -1, (waiting_key >= 0) ? waiting_key % 16 : -1,
                 ip_pipe.size(), done_queue.size(), readers.size());
      end
      failed++;
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end
  end

  // waits outside a full ring and on the guard, store cleared with the carrier.
  // This block stays last, because a process declared before others changes
  // their random seeds and with them the draws of the scenarios above
  always @(posedge clk) begin
    if (rst_n && cfg_input_en && waiting_key >= 0) begin
      if (ring_used == 4'd8) outside_mask |= 1 << (waiting_key % 16);
      else guard_cycles[waiting_key] = guard_cycles.exists(waiting_key) ? guard_cycles[waiting_key] + 1 : 1;
    end
    if (!cfg_input_en) begin
      for (int k = 0; k < 8; k++) begin
        store_key[k]  = -1;
        store_done[k] = -1;
      end
    end
  end

  // the bins and takes of a cycle are driven at its falling edge, so the design
  // sees them at the next rising edge. Under Verilator, inputs given two
  // nonblocking assignments in one cycle by the scenario's process lost takes,
  // and the bench failed where the simulator passed
  always @(negedge clk) begin
    fft_slot_take <= take_bits;
    s_bin_valid <= bin_valid;
    s_bin_data <= bin_data;
    s_bin_index <= bin_index;
    s_bin_first <= bin_first;
    s_bin_last <= bin_last;
    s_bin_eos <= bin_eos;
    s_bin_tag <= bin_tag;
  end

endmodule
