  // tracking loops: the model's timer, acquisition and loop updates, against
  // trk_freq, trk_timing, trk_slip and the window of every td symbol

  import "DPI-C" function void mqr_dpi_trk_corr(
    inout longint sum_re,
    inout longint sum_im,
    input int y,
    input int s
  );
  import "DPI-C" function int mqr_dpi_trk_acq_angle(
    input longint sum_re,
    input longint sum_im
  );
  import "DPI-C" function int mqr_dpi_trk_cfo(input int alpha);
  import "DPI-C" function int mqr_dpi_trk_loop(
    input longint freq,
    input longint timing,
    input int cpext,
    input int sym,
    input int nsize,
    input int slip,
    input int gains,
    inout int rf,
    inout int cf,
    inout int rt,
    inout int tm,
    inout int timing_ref,
    inout int have_timing_ref,
    output int alpha,
    output int beta,
    output int ef,
    output int et,
    output int e
  );
  import "DPI-C" function int mqr_dpi_trk_stat_taken(
    input int corrected,
    input int fill_windows,
    input int sym
  );
  import "DPI-C" function int mqr_dpi_trk_freq_word(
    input int freq_init,
    input int cfo,
    input int cf
  );

  localparam integer REF_FRAME = 307200;
  localparam integer REF_SUBFRAME = 30720;
  localparam integer REF_BOUNDARY = 0;
  localparam integer REF_OPEN = 1;
  localparam integer REF_WINDOW = 2;

  // a model update must show at the ports within this many cycles of the
  // acceptance of the group head that closes its window
  localparam integer REF_LAG = 64;

  typedef struct {
    longint cycle;
    int freq;
    int timing;
    int slip;
    int sf;
    int sym;
    bit freq_done;
    bit timing_done;
  } trk_expect_t;

  longint ref_cycle;

  // timer
  int ref_state[NC];
  int ref_sf[NC];
  int ref_sym[NC];
  int ref_boundary[NC];
  int ref_count[NC];
  int ref_size[NC];
  int ref_backoff[NC];
  int ref_cpext[NC];
  int ref_sf_slip[NC];

  // acquisition
  bit ref_acq_next[NC];
  bit ref_acq[NC];
  bit ref_acq_frozen[NC];
  longint ref_acq_re[NC];
  longint ref_acq_im[NC];
  int ref_acq_alpha[NC];
  int ref_cfo[NC];
  bit ref_corrected[NC];
  longint ref_corrected_cycle[NC];
  int ref_sym_start[NC];
  int ref_prev_start[NC];
  int ref_prev_sym[NC];
  int ref_store_index[NC];
  int ref_read_index[NC];
  int ref_store[LANES][128];

  // loops
  int ref_rf[NC];
  int ref_cf[NC];
  int ref_rt[NC];
  int ref_tm[NC];
  int ref_timing_ref[NC];
  // kept public, because without it release 5.052 of Verilator made this
  // array a local of the clocked block below and cleared it every cycle, so
  // the model's loop took a new reference at every update and never slipped
  int ref_have_timing_ref[NC]  /* verilator public_flat_rw */;
  int ref_freq[NC];
  bit ref_pend[NC];
  int ref_pend_sf[NC];
  int ref_pend_sym[NC];
  int ref_pend_rf[NC];
  int ref_pend_cf[NC];
  int ref_pend_rt[NC];
  int ref_pend_tm[NC];
  int ref_pend_slip[NC];

  // what the ports must show
  trk_expect_t ref_expect[NC][$];
  trk_expect_t ref_slips[NC][$];
  bit ref_shown_known[NC];
  int ref_shown_freq[NC];
  int ref_shown_timing[NC];
  int ref_window_stamp[NC][160];
  int ref_window_slip[NC][160];
  bit ref_window_valid[NC][160];
  // oscillator phase of window sample 0 and the frequency word of the window, for the exact computation
  int unsigned ref_window_phase[NC][160];
  int ref_window_freq[NC][160];
  // windows that took a fill sample, and the window of the current group head
  bit ref_window_fill[NC][160];
  int ref_head_key[NC];

  // totals of the model, read by the tests
  int trk_model_slip_sum[NC];
  int trk_model_slip_events[NC];
  int trk_model_updates[NC];
  int trk_model_dropped[NC];
  int trk_model_cfo[NC];
  int trk_model_worst_lag;

  always @(posedge clk) ref_cycle <= ref_cycle + 1;

  function automatic int ref_dist(input int a, input int b);
    return a >= b ? a - b : a - b + REF_FRAME;
  endfunction

  function automatic int ref_cp(input int cpext, input int sym);
    if (cpext != 0) return 512;
    return sym == 0 || sym == 7 ? 160 : 144;
  endfunction

  function automatic int ref_start_of(input int cpext, input int sym);
    return symbol_start(cpext, sym) - ref_cp(cpext, sym);
  endfunction

  function automatic int ref_last_sym(input int cpext);
    return cpext != 0 ? 11 : 13;
  endfunction

  function automatic int ref_log2(input int value);
    int r;
    r = 0;
    while ((1 << r) < value) r++;
    return r;
  endfunction

  function automatic void ref_push(input int c, input int slip);
    trk_expect_t x;
    x.cycle = ref_cycle;
    x.freq = ref_freq[c];
    x.timing = ref_tm[c];
    x.slip = slip;
    x.sf = ref_sf[c];
    x.sym = ref_sym[c];
    x.freq_done = 0;
    x.timing_done = 0;
    ref_expect[c].push_back(x);
    if (slip != 0) ref_slips[c].push_back(x);
  endfunction

  function automatic void ref_clear(input int c);
    ref_expect[c].delete();
    ref_slips[c].delete();
    ref_shown_known[c] = 0;
    ref_pend[c] = 0;
    ref_store_index[c] = -1;
    ref_read_index[c] = -1;
    ref_head_key[c] = -1;
    for (int k = 0; k < 160; k++) begin
      ref_window_valid[c][k] = 0;
      ref_window_fill[c][k] = 0;
    end
  endfunction

  // step 1, on the head that starts reception
  function automatic void ref_start(input int c, input int t);
    int offset;
    int next;
    offset = int'(cfg_frame_offset[c*19+:19]);
    next = (ref_dist(t, offset) / REF_SUBFRAME + 1) % 10;
    ref_clear(c);
    ref_sf[c] = next;
    ref_sym[c] = 0;
    ref_boundary[c] = (offset + next * REF_SUBFRAME) % REF_FRAME;
    ref_state[c] = REF_BOUNDARY;
    ref_acq_next[c] = 1;
    ref_acq[c] = 0;
    ref_cfo[c] = 0;
    ref_corrected[c] = 0;
    ref_rf[c] = 0;
    ref_cf[c] = 0;
    ref_rt[c] = 0;
    ref_tm[c] = 0;
    ref_timing_ref[c] = 0;
    ref_have_timing_ref[c] = 0;
    ref_freq[c] = sext(64'(cfg_freq_init[c*`MQR_FREQ_W+:`MQR_FREQ_W]), `MQR_FREQ_W);
    ref_push(c, 0);
  endfunction

  // cp correlation: the head's action on its group
  function automatic void ref_correlate(input int c, input int t, input int step);
    int starts[2];
    int syms[2];
    ref_store_index[c] = -1;
    ref_read_index[c] = -1;
    if (!ref_acq[c] || ref_acq_frozen[c]) return;
    starts[0] = ref_sym_start[c];
    syms[0] = ref_sym[c];
    starts[1] = ref_prev_start[c];
    syms[1] = ref_prev_sym[c];
    for (int k = 0; k < 2; k++) begin
      int cp;
      int e;
      if (syms[k] < 0) continue;
      cp = ref_cp(ref_cpext[c], syms[k]);
      e = ref_dist(t, starts[k]);
      if (e >= cp - 128 && e < cp) ref_store_index[c] = (e - cp + 128) >> ref_log2(step);
      if (syms[k] < ref_last_sym(ref_cpext[c]) && e >= cp + 1920 && e < cp + 2048)
        ref_read_index[c] = (e - cp - 1920) >> ref_log2(step);
    end
  endfunction

  // a fill beat of any lane inside a window marks the window
  function automatic void ref_fill_beat(input int lane, input bit fill);
    int c;
    c = lane / NA;
    if (fill && ref_head_key[c] >= 0) ref_window_fill[c][ref_head_key[c]] = 1;
  endfunction

  // value is the correlator's 16-bit sample, bits 18:3 of each rotated part
  function automatic void ref_correlate_beat(input int lane, input int value);
    int c;
    c = lane / NA;
    if (ref_store_index[c] >= 0) ref_store[lane][ref_store_index[c]] = value;
    if (ref_read_index[c] >= 0)
      mqr_dpi_trk_corr(ref_acq_re[c], ref_acq_im[c], value, ref_store[lane][ref_read_index[c]]);
  endfunction

  // step 5
  function automatic void ref_close(input int c, input int step);
    int slip;
    slip = 0;
    if (ref_pend[c] && (ref_pend_sf[c] != ref_sf[c] || ref_sym[c] >= ref_pend_sym[c] + 2)) begin
      if (ref_pend_sf[c] != ref_sf[c] || ref_sym[c] != ref_pend_sym[c] + 2)
        fail(U_TRK, transactions[U_TRK], $sformatf(
             "carrier %0d statistics of sf %0d sym %0d applied late, at sf %0d sym %0d", c,
             ref_pend_sf[c], ref_pend_sym[c], ref_sf[c], ref_sym[c]));
      ref_rf[c] = ref_pend_rf[c];
      ref_cf[c] = ref_pend_cf[c];
      ref_rt[c] = ref_pend_rt[c];
      ref_tm[c] = ref_pend_tm[c];
      slip = ref_pend_slip[c];
      ref_pend[c] = 0;
    end
    if (ref_acq[c] && ref_sym[c] == ref_last_sym(ref_cpext[c])) begin
      ref_cfo[c] = mqr_dpi_trk_cfo(ref_acq_alpha[c]);
      ref_corrected[c] = 1;
      ref_corrected_cycle[c] = ref_cycle;
      trk_model_cfo[c] = ref_cfo[c];
      if (debug)
        $display("%0t [tracking] carrier %0d acquisition sum (%0d, %0d) angle %0d cfo %0d", $time,
                 c, ref_acq_re[c], ref_acq_im[c], ref_acq_alpha[c], ref_cfo[c]);
    end
    if (slip != 0) begin
      ref_boundary[c] = (ref_boundary[c] + slip * step + REF_FRAME) % REF_FRAME;
      ref_sf_slip[c] += slip;
      trk_model_slip_sum[c] += slip;
      trk_model_slip_events[c]++;
    end
    ref_freq[c] = mqr_dpi_trk_freq_word(
        sext(64'(cfg_freq_init[c*`MQR_FREQ_W+:`MQR_FREQ_W]), `MQR_FREQ_W), ref_cfo[c], ref_cf[c]);
    ref_push(c, slip);

    ref_prev_start[c] = ref_sym_start[c];
    ref_prev_sym[c] = ref_sym[c];
    if (ref_sym[c] == ref_last_sym(ref_cpext[c])) begin
      ref_sf[c] = (ref_sf[c] + 1) % 10;
      ref_sym[c] = 0;
      ref_boundary[c] = (ref_boundary[c] + REF_SUBFRAME) % REF_FRAME;
      ref_sym_start[c] = ref_boundary[c];
      ref_acq[c] = 0;
      ref_state[c] = REF_BOUNDARY;
    end else begin
      ref_sym[c]++;
      ref_sym_start[c] = (ref_boundary[c] + ref_start_of(ref_cpext[c], ref_sym[c])) % REF_FRAME;
      ref_state[c] = REF_OPEN;
    end
  endfunction

  // steps 2 to 5 on a head of a receiving carrier; returns 0 when reception stops
  function automatic bit ref_head(input int c, input int stamp, input int step);
    int t;
    t = stamp[18:0];
    ref_head_key[c] = -1;
    ref_correlate(c, t, step);
    case (ref_state[c])
      REF_BOUNDARY: begin
        if (ref_dist(t, ref_boundary[c]) < 2048) begin
          if (!cfg_rx_en[c]) return 0;
          ref_sym[c] = 0;
          ref_sf_slip[c] = 0;
          ref_backoff[c] = int'(cfg_backoff[c*`MQR_BACKOFF_W+:`MQR_BACKOFF_W]) * step;
          ref_cpext[c] = int'(cfg_cp_ext[c]);
          ref_sym_start[c] = ref_boundary[c];
          ref_acq[c] = ref_acq_next[c];
          ref_acq_next[c] = 0;
          if (ref_acq[c]) begin
            ref_acq_re[c] = 0;
            ref_acq_im[c] = 0;
            ref_acq_frozen[c] = 0;
            ref_prev_sym[c] = -1;
          end
          ref_state[c] = REF_OPEN;
        end
      end
      REF_OPEN: begin
        int w;
        w = (ref_boundary[c] + symbol_start(ref_cpext[c], ref_sym[c]) - ref_backoff[c]) %
            REF_FRAME;
        if (ref_dist(t, w) < 2048) begin
          int key;
          key = ref_sf[c] * 16 + ref_sym[c];
          ref_window_stamp[c][key] = stamp;
          ref_window_slip[c][key] = ref_sf_slip[c];
          ref_window_valid[c][key] = 1;
          ref_window_phase[c][key] = trk_head_phase[c];
          ref_window_freq[c][key] = ref_freq[c];
          ref_window_fill[c][key] = 0;
          ref_head_key[c] = key;
          ref_size[c] = 2048 / step;
          ref_count[c] = 1;
          if (ref_acq[c] && ref_sym[c] == ref_last_sym(ref_cpext[c])) begin
            ref_acq_frozen[c] = 1;
            ref_acq_alpha[c] = mqr_dpi_trk_acq_angle(ref_acq_re[c], ref_acq_im[c]);
          end
          ref_state[c] = REF_WINDOW;
        end
      end
      default: begin
        ref_head_key[c] = ref_sf[c] * 16 + ref_sym[c];
        if (ref_count[c] == ref_size[c] - 1) ref_close(c, step);
        else ref_count[c]++;
      end
    endcase
    return 1;
  endfunction

  // loop statistics from the crs estimator
  function automatic void ref_statistics(input int c);
    logic [`MQR_TAG_W-1:0] tag;
    int rf, cf, rt, tm, alpha, beta, ef, et, e, slip, gains;
    int fills;
    tag = crs_stat_tag[c*`MQR_TAG_W+:`MQR_TAG_W];
    if (stale(c, tag_epoch(tag)) || !trk_receiving[c]) return;
    transactions[U_TRK]++;
    fills = 0;
    for (int k = 0; k < 16; k++) if (ref_window_fill[c][tag_sf(tag)*16+k]) fills |= 1 << k;
    // statistics in the cycle of the close that applies the correction are dropped too
    if (!mqr_dpi_trk_stat_taken(int'(ref_corrected[c] && ref_cycle > ref_corrected_cycle[c]), fills, tag_sym(tag)))
    begin
      trk_model_dropped[c]++;
      if (debug)
        $display("%0t [tracking] carrier %0d sf %0d sym %0d: statistics dropped, %0s", $time, c, tag_sf(tag),
                 tag_sym(tag), ref_corrected[c] ? $sformatf("fill windows %04x", fills) :
                 "before the acquisition correction");
      return;
    end
    if (ref_pend[c])
      fail(U_TRK, transactions[U_TRK], $sformatf(
           "carrier %0d statistics of sf %0d sym %0d replace those of sf %0d sym %0d", c,
           tag_sf(tag), tag_sym(tag), ref_pend_sf[c], ref_pend_sym[c]));
    gains = int'(cfg_freq_gain_p[c*4+:4]) | int'(cfg_freq_gain_i[c*4+:4]) << 4 |
        int'(cfg_time_gain_p[c*4+:4]) << 8 | int'(cfg_time_gain_i[c*4+:4]) << 12;
    rf = ref_rf[c];
    cf = ref_cf[c];
    rt = ref_rt[c];
    tm = ref_tm[c];
    slip = mqr_dpi_trk_loop(longint'(crs_stat_freq[c*40+:40]), longint'(crs_stat_time[c*40+:40]),
                            tag_cpext(tag), tag_sym(tag), tag_nsize(tag),
                            sext(64'(`MQR_TAG_SLIP(tag)), `MQR_TAG_SLIP_W), gains, rf, cf, rt, tm,
                            ref_timing_ref[c], ref_have_timing_ref[c], alpha, beta, ef, et, e);
    ref_pend[c] = 1;
    ref_pend_sf[c] = tag_sf(tag);
    ref_pend_sym[c] = tag_sym(tag);
    ref_pend_rf[c] = rf;
    ref_pend_cf[c] = cf;
    ref_pend_rt[c] = rt;
    ref_pend_tm[c] = tm;
    ref_pend_slip[c] = slip;
    trk_model_updates[c]++;
    if (debug)
      $display("%0t [tracking] carrier %0d sf %0d sym %0d: alpha %0d beta %0d ef %0d et %0d ref %0d e %0d rf %0d cf %0d rt %0d tm %0d slip %0d",
               $time, c, tag_sf(tag), tag_sym(tag), alpha, beta, ef, et, ref_timing_ref[c], e, rf, cf, rt,
               tm, slip);
  endfunction

  // one field of the ports against the expected changes
  function automatic void ref_compare_field(input int c, input bit timing, input int got);
    int want;
    bit done;
    int shown;
    shown = timing ? ref_shown_timing[c] : ref_shown_freq[c];
    if (ref_expect[c].size() > 0) begin
      want = timing ? ref_expect[c][0].timing : ref_expect[c][0].freq;
      done = timing ? ref_expect[c][0].timing_done : ref_expect[c][0].freq_done;
    end else begin
      done = 1;
    end
    if (!done) begin
      longint age;
      age = ref_cycle - ref_expect[c][0].cycle;
      if (got == want && (!ref_shown_known[c] || got != shown || age > REF_LAG)) begin
        checks[U_TRK]++;
        if (age > trk_model_worst_lag && got != shown) trk_model_worst_lag = int'(age);
        done = 1;
      end else if (age > REF_LAG || (ref_shown_known[c] && got != shown)) begin
        mismatch(U_TRK, transactions[U_TRK], $sformatf(
                 "carrier %0d %s after the close of sf %0d sym %0d", c,
                 timing ? "trk_timing" : "trk_freq", ref_expect[c][0].sf, ref_expect[c][0].sym),
                 $sformatf("%0d", want), $sformatf("%0d", got));
        done = 1;
      end
      if (done) begin
        if (timing) begin
          ref_expect[c][0].timing_done = 1;
          ref_shown_timing[c] = got;
        end else begin
          ref_expect[c][0].freq_done = 1;
          ref_shown_freq[c] = got;
        end
      end
    end else if (ref_shown_known[c] && got != shown) begin
      mismatch(U_TRK, transactions[U_TRK], $sformatf(
               "carrier %0d %s changed with no window close", c, timing ? "trk_timing" : "trk_freq"),
               $sformatf("%0d", shown), $sformatf("%0d", got));
      if (timing) ref_shown_timing[c] = got;
      else ref_shown_freq[c] = got;
    end
  endfunction

  function automatic void ref_compare(input int c);
    int got_freq;
    int got_timing;
    got_freq = sext(64'(trk_freq[c*`MQR_FREQ_W+:`MQR_FREQ_W]), `MQR_FREQ_W);
    got_timing = sext(64'(trk_timing[c*16+:16]), 16);
    ref_compare_field(c, 0, got_freq);
    ref_compare_field(c, 1, got_timing);
    if (ref_expect[c].size() > 0 && ref_expect[c][0].freq_done && ref_expect[c][0].timing_done)
    begin
      void'(ref_expect[c].pop_front());
      ref_shown_known[c] = 1;
    end

    if (trk_slip[c]) begin
      checks[U_TRK]++;
      if (ref_slips[c].size() > 0 && ref_slips[c][0].cycle < ref_cycle) begin
        void'(ref_slips[c].pop_front());
      end else begin
        mismatch(U_TRK, transactions[U_TRK], $sformatf("carrier %0d trk_slip", c), "no slip",
                 "a slip");
      end
    end
    if (ref_slips[c].size() > 0 && ref_cycle - ref_slips[c][0].cycle > REF_LAG) begin
      checks[U_TRK]++;
      mismatch(U_TRK, transactions[U_TRK], $sformatf(
               "carrier %0d trk_slip at the close of sf %0d sym %0d", c, ref_slips[c][0].sf,
               ref_slips[c][0].sym), $sformatf("a slip of %0d", ref_slips[c][0].slip), "none");
      void'(ref_slips[c].pop_front());
    end
  endfunction

  // the window of a td symbol against the model's timer
  function automatic void ref_check_window(input int c, input logic [`MQR_TAG_W-1:0] tag,
                                           input int start);
    int key;
    int slip;
    key = tag_sf(tag) * 16 + tag_sym(tag);
    slip = sext(64'(`MQR_TAG_SLIP(tag)), `MQR_TAG_SLIP_W);
    if (!ref_window_valid[c][key]) begin
      fail(U_TRK, transactions[U_TRK], $sformatf(
           "carrier %0d sf %0d sym %0d on td with no window of the model", c, tag_sf(tag),
           tag_sym(tag)));
      return;
    end
    check(U_TRK, transactions[U_TRK], $sformatf("carrier %0d sf %0d sym %0d window stamp", c,
                                                tag_sf(tag), tag_sym(tag)),
          192'(ref_window_stamp[c][key]), 192'(start));
    check(U_TRK, transactions[U_TRK], $sformatf("carrier %0d sf %0d sym %0d tag slip", c,
                                                tag_sf(tag), tag_sym(tag)),
          192'(ref_window_slip[c][key]), 192'(slip));
  endfunction

  final begin
    for (int c = 0; c < NC; c++)
      $display("[tracking] model: carrier %0d, %0d loop updates, %0d statistics dropped, %0d slips (sum %0d), cfo word %0d, worst lag %0d cycles",
               c, trk_model_updates[c], trk_model_dropped[c], trk_model_slip_events[c], trk_model_slip_sum[c],
               trk_model_cfo[c], trk_model_worst_lag);
  end
