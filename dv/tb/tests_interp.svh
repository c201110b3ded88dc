  // time interpolation: channel accuracy at 300 Hz Doppler, RE-buffer gating
  // with every slot busy, and the tail of the latency test

  // stream events seen inside the receiver, for the tests below
  longint last_bin_first[NC];
  logic [`MQR_TAG_W-1:0] last_bin_tag[NC];
  logic [`MQR_TAG_W-1:0] last_re_tag[NC];
  bit latency_trace = 0;
  longint trace_start;

  typedef struct {
    longint cycle;
    int c;
    int ant;
    int sf;
    int sym;
    bit token;
    bit last;
  } bin_event_t;

  typedef struct {
    longint first;
    longint last;
  } span_t;

  bin_event_t bin_events[$];
  span_t re_spans[NC][int];
  int wait_re[NC][$];
  int wait_dm[NC][$];
  int wait_llr[$];

`ifdef MQR_MONITORS
  // locals are assigned, not initialized, because a static initializer runs once
  always @(posedge clk) begin
    logic [`MQR_TAG_W-1:0] tag;
    int c;
    int key;
    bit re_take;
    tag = dut.u_rx.u_monitors.bin_tag;
    c = int'(`MQR_TAG_CARRIER(tag));
    if (dut.u_rx.u_monitors.bin_valid === 1'b1 && c < NC) begin
      if ((dut.u_rx.u_monitors.bin_first || dut.u_rx.u_monitors.bin_eos) && `MQR_TAG_ANT(tag) == 0) begin
        last_bin_first[c] = cycle;
        last_bin_tag[c] = tag;
      end
      if (latency_trace && (dut.u_rx.u_monitors.bin_first || dut.u_rx.u_monitors.bin_eos ||
                            dut.u_rx.u_monitors.bin_last)) begin
        bin_event_t e;
        e.cycle = cycle;
        e.c = c;
        e.ant = int'(`MQR_TAG_ANT(tag));
        e.sf = int'(`MQR_TAG_SF(tag));
        e.sym = int'(`MQR_TAG_SYM(tag));
        e.token = dut.u_rx.u_monitors.bin_eos;
        e.last = dut.u_rx.u_monitors.bin_last;
        bin_events.push_back(e);
      end
    end
    for (int n = 0; n < NC; n++) begin
      re_take = dut.u_rx.u_monitors.re_valid[n] && dut.u_rx.u_monitors.re_ready[n];
      tag = dut.u_rx.u_monitors.re_tag[n*`MQR_TAG_W+:`MQR_TAG_W];
      if (re_take && !dut.u_rx.u_monitors.re_eos[n]) begin
        key = int'(`MQR_TAG_SF(tag)) * 16 + int'(`MQR_TAG_SYM(tag));
        last_re_tag[n] = tag;
        if (latency_trace) begin
          if (!re_spans[n].exists(key)) re_spans[n][key].first = cycle;
          re_spans[n][key].last = cycle;
        end
      end
      if (latency_trace) begin
        wait_re[n].push_back((wait_re[n].size() ? wait_re[n][$] : 0) +
                             int'(dut.u_rx.u_monitors.re_valid[n] && !dut.u_rx.u_monitors.re_ready[n]));
        wait_dm[n].push_back((wait_dm[n].size() ? wait_dm[n][$] : 0) +
                             int'(dut.u_rx.u_monitors.dm_valid[n] && !dut.u_rx.u_monitors.dm_ready[n]));
      end
    end
    if (latency_trace)
      wait_llr.push_back((wait_llr.size() ? wait_llr[$] : 0) + int'(m_axis_llr_tvalid && !m_axis_llr_tready));
  end
`endif

  // accuracy sums per carrier, port group, kind (CRS symbol, between two, after the last) and
  // estimate (0 the receiver's, 1 the most recent CRS symbol alone): |e|^2, e t* and |t|^2
  real acc_ee[2][2][3][2];
  real acc_et_re[2][2][3][2];
  real acc_et_im[2][2][3][2];
  real acc_tt[2][2][3][2];
  longint acc_count[2][2][3][2];

  mqr_monitors_pkg::ip_accuracy_t acc_records[$];
  // transmitted offset less the receiver's frequency after its acquisition, per carrier
  real acc_residual_hz[2];

  // sample at the centre of the useful part of a symbol of a 20 MHz normal-CP subframe
  function automatic longint window_centre(int seq, int sym);
    longint start = longint'(seq) * spsf;
    for (int i = 0; i < sym; i++) start += (i % 7 == 0 ? 160 : 144) + 2048;
    return start + (sym % 7 == 0 ? 160 : 144) + 1024;
  endfunction

  task automatic accuracy_take(mqr_monitors_pkg::ip_accuracy_t r);
    int seq = (r.sf - first_sf[r.c] + 10) % 10;
    real angle = 2.0 * 3.14159265358979 * acc_residual_hz[r.c] * real'(window_centre(seq, r.sym)) / 30.72e6;
    for (int a = 0; a < NA; a++)
      for (int p = 0; p < 4; p++) begin
        real t_re;
        real t_im;
        int g = p / 2;
        int k = r.kind[p];
        real e_re[2];
        real e_im[2];
        if (p >= plan[r.c][seq].ports) continue;
        mqr_tx_dpi_true_channel(tx[r.c], seq, r.sym, a, p, r.sc, t_re, t_im);
        // the receiver's frequency error turns the channel it sees
        begin
          real turned_re = t_re * $cos(angle) - t_im * $sin(angle);
          t_im = t_re * $sin(angle) + t_im * $cos(angle);
          t_re = turned_re;
        end
        e_re[0] = real'(r.got_re[a*4+p]) * (2.0 ** r.got_exp[a]);
        e_im[0] = real'(r.got_im[a*4+p]) * (2.0 ** r.got_exp[a]);
        e_re[1] = real'(r.recent_re[a*4+p]) * (2.0 ** r.recent_exp[a]);
        e_im[1] = real'(r.recent_im[a*4+p]) * (2.0 ** r.recent_exp[a]);
        for (int e = 0; e < 2; e++) begin
          acc_ee[r.c][g][k][e] += e_re[e] * e_re[e] + e_im[e] * e_im[e];
          acc_et_re[r.c][g][k][e] += e_re[e] * t_re + e_im[e] * t_im;
          acc_et_im[r.c][g][k][e] += e_im[e] * t_re - e_re[e] * t_im;
          acc_tt[r.c][g][k][e] += t_re * t_re + t_im * t_im;
          acc_count[r.c][g][k][e]++;
        end
      end
  endtask

`ifdef MQR_MONITORS
  always @(posedge clk)
    while (mqr_monitors_pkg::ip_accuracy.size() > 0) acc_records.push_back(mqr_monitors_pkg::ip_accuracy.pop_front());
`endif

  function automatic real word_hz(int word);
    int w = word & 'hFFFFFF;
    if (w >= 'h800000) w -= 'h1000000;
    return real'(w) * 30.72e6 / 4294967296.0;
  endfunction

  // error of estimate e of a carrier's group over the given kinds, after the complex receive
  // gain g fitted on the REs of CRS symbols, relative to the channel power, in dB
  function automatic real accuracy_db(int c, int g, int kind_first, int kind_last, int e, real gain_re,
                                      real gain_im);
    real error = 0.0;
    real power = 0.0;
    real gain_power = gain_re * gain_re + gain_im * gain_im;
    for (int k = kind_first; k <= kind_last; k++) begin
      error += acc_ee[c][g][k][e] - 2.0 * (gain_re * acc_et_re[c][g][k][e] + gain_im * acc_et_im[c][g][k][e]) +
          gain_power * acc_tt[c][g][k][e];
      power += gain_power * acc_tt[c][g][k][e];
    end
    if (power <= 0.0 || error <= 0.0) return 0.0;
    return 10.0 * $log10(error / power);
  endfunction

  // 300 Hz of Doppler, 4 ports: the interpolated channel must be nearer the transmitter's
  // true channel than the most recent CRS symbol alone, in each port group
  task automatic test_doppler(int profile);
    int last_seq = 5;
    int acquired_word[NC];
    for (int c = 0; c < NC; c++) begin
      plan[c].push_back(idle_plan(4));
      for (int i = 0; i < last_seq; i++) plan[c].push_back(sf_plan(4, 1, 1, all_rbs()));
      open_transmitter(c, 61 + 7 * c, 3, profile, 300.0, 300.0 - 200.0 * c, 0.0, 40.0);
    end
`ifdef MQR_MONITORS
    mqr_monitors_pkg::ip_accuracy_on = 1;
`else
    fail("the interpolated channel is read inside the receiver and was not compared without MQR_MONITORS");
`endif
    // the specification sets no sign-error limit at 300 Hz, so the rates are printed and not judged
    for (int m = 0; m < 4; m++) ber_limit[m] = 1.0;
    initialize();
    for (int c = 0; c < NC; c++) begin
      automatic int cc = c;
      start_carrier(cc, 1, last_seq);
      // the acquisition sets the frequency in subframe 1, and the loops are off after it
      fork
        begin
          wait_position(cc, 2 * longint'(spsf) + spsf / 8);
          read_counter(cc, REG_TRK_FREQ, acquired_word[cc]);
        end
      join_none
    end
    wait fork;

    // the channel is compared from subframe 2 on, once the frequency stays where the acquisition put it
    for (int c = 0; c < NC; c++) begin
      int value;
      read_counter(c, REG_TRK_FREQ, value);
      if ((value & 'hFFFFFF) != (acquired_word[c] & 'hFFFFFF))
        fail($sformatf("carrier %0d: TRK_FREQ moved from 0x%06x to 0x%06x after the acquisition", c,
                       acquired_word[c] & 'hFFFFFF, value & 'hFFFFFF));
      acc_residual_hz[c] = cfo_hz[c] - word_hz(acquired_word[c]);
      $display("doppler: carrier %0d: offset %.1f Hz, frequency after the acquisition %.1f Hz", c, cfo_hz[c],
               word_hz(acquired_word[c]));
    end
    foreach (acc_records[i])
      if ((acc_records[i].sf - first_sf[acc_records[i].c] + 10) % 10 >= 2) accuracy_take(acc_records[i]);

    for (int c = 0; c < NC; c++) begin
      int value;
      real et_re = 0.0;
      real et_im = 0.0;
      real tt = 0.0;
      real gain_re;
      real gain_im;
      check_carrier(c, "after the run");
      // the true channel takes the nominal window, which a slip would move
      read_counter(c, REG_TRK_SLIPS, value);
      if (value != 0) fail($sformatf("carrier %0d: %0d window slips, the comparison assumes none", c, value));
      for (int g = 0; g < 2; g++) begin
        et_re += acc_et_re[c][g][0][0];
        et_im += acc_et_im[c][g][0][0];
        tt += acc_tt[c][g][0][0];
      end
      if (tt <= 0.0) begin
        fail($sformatf("carrier %0d: no RE of a CRS symbol compared", c));
        continue;
      end
      // the gain takes the receive scaling and the fixed phase between the two oscillators
      gain_re = et_re / tt;
      gain_im = et_im / tt;
      $display("doppler: carrier %0d: receive gain %.4e at %.1f degrees, CRS symbols %.2f dB over %0d channel values",
               c, $sqrt(gain_re * gain_re + gain_im * gain_im), $atan2(gain_im, gain_re) * 180.0 / 3.14159265,
               accuracy_db(c, 0, 0, 0, 0, gain_re, gain_im), acc_count[c][0][0][0] + acc_count[c][1][0][0]);
      for (int g = 0; g < 2; g++) begin
        real interpolated = accuracy_db(c, g, 1, 2, 0, gain_re, gain_im);
        real recent = accuracy_db(c, g, 1, 2, 1, gain_re, gain_im);
        if (acc_count[c][g][1][0] == 0 || acc_count[c][g][2][0] == 0) begin
          fail($sformatf("carrier %0d group %0d: no RE between or after its CRS symbols compared", c, g));
          continue;
        end
        $display("doppler: carrier %0d group %0d: between CRS symbols %.2f dB (most recent alone %.2f dB), after the last %.2f dB (%.2f dB), together %.2f dB (%.2f dB)",
                 c, g, accuracy_db(c, g, 1, 1, 0, gain_re, gain_im), accuracy_db(c, g, 1, 1, 1, gain_re, gain_im),
                 accuracy_db(c, g, 2, 2, 0, gain_re, gain_im), accuracy_db(c, g, 2, 2, 1, gain_re, gain_im),
                 interpolated, recent);
        if (interpolated >= recent)
          fail($sformatf("carrier %0d group %0d: interpolated channel error %.2f dB, not below the %.2f dB of the most recent CRS symbol",
                         c, g, interpolated, recent));
      end
    end
  endtask

  // LLR sink stalls that back the lane up until the RE buffer is full. Each stall starts
  // when the lane takes the first RE of a trigger symbol of the subframe before a boundary,
  // and ends once the FFT has committed no symbol of the carrier for longer than a symbol
  // (the buffer has no free slot). The first symbol that the FFT commits after the stall
  // is the one that waited outside the full buffer.
  localparam int GATING_GAP = 26000;

  task automatic gating_stall(int c, int seq, int trigger_sym, output int held_sf, output int held_sym);
    int prev_sf = (first_sf[c] + seq - 1) % 10;
    longint start;
    longint quiet;
    logic [`MQR_TAG_W-1:0] stuck;
    held_sf = -1;
    held_sym = -1;
`ifdef MQR_MONITORS
    forever begin
      logic [`MQR_TAG_W-1:0] tag;
      @(posedge clk);
      tag = dut.u_rx.u_monitors.re_tag[c*`MQR_TAG_W+:`MQR_TAG_W];
      if (dut.u_rx.u_monitors.re_valid[c] && dut.u_rx.u_monitors.re_ready[c] && `MQR_TAG_SF(tag) == prev_sf &&
          `MQR_TAG_SYM(tag) == trigger_sym)
        break;
    end
    decoder.hold_ready_low = 1 << 30;
    start = cycle;
    while (cycle - last_bin_first[c] < GATING_GAP && cycle - start < 2 * SUBFRAME_CYCLES) @(posedge clk);
    decoder.hold_ready_low = 0;
    stuck = last_re_tag[c];
    quiet = cycle - last_bin_first[c];
    if (quiet < GATING_GAP) begin
      fail($sformatf("carrier %0d: the FFT kept committing symbols through a %0d-cycle stall", c, cycle - start));
      return;
    end
    while (cycle - last_bin_first[c] >= GATING_GAP && cycle - start < 3 * SUBFRAME_CYCLES) @(posedge clk);
    held_sf = int'(`MQR_TAG_SF(last_bin_tag[c]));
    held_sym = int'(`MQR_TAG_SYM(last_bin_tag[c]));
    $display("gating: stall from sf %0d sym %0d for %0d cycles: lane stopped in sf %0d sym %0d, the FFT held sf %0d sym %0d",
             prev_sf, trigger_sym, cycle - start, int'(`MQR_TAG_SF(stuck)), int'(`MQR_TAG_SYM(stuck)), held_sf,
             held_sym);
`else
    fail("the RE buffer's state is read inside the receiver and the stall was not placed without MQR_MONITORS");
`endif
  endtask

  // 1 port: CRS symbol 4 outside a full buffer that holds the previous subframe's last
  // symbols; 4 ports: symbols 7 and 8, with data symbols 2 to 7 waiting for CRS symbol 8
  task automatic test_gating(int ports);
    int triggers[$];
    int hits = 0;
    int last_seq;
    triggers = ports == 1 ? '{8, 9, 10, 11} : '{12, 13, 13, 13};
    last_seq = triggers.size() + 2;
    check_latency = 0;
    plan[0].push_back(idle_plan(ports));
    for (int i = 1; i <= last_seq; i++) plan[0].push_back(sf_plan(ports, ports == 1 ? 0 : 1, i % 4, all_rbs()));
    open_transmitter(0, 91 + ports, 2, CHANNEL_MULTIPATH, 5.0, 300.0, 0.0, 40.0);
    initialize();
    start_carrier(0, 1, last_seq);
    foreach (triggers[i]) begin
      int held_sf;
      int held_sym;
      int new_sf = (first_sf[0] + i + 2) % 10;
      gating_stall(0, i + 2, triggers[i], held_sf, held_sym);
      if (held_sf == new_sf && (ports == 1 ? held_sym == 4 : (held_sym == 7 || held_sym == 8))) hits++;
    end
    wait fork;
    check_carrier(0, "after the run");
    $display("gating: %0d of %0d stalls left the intended CRS symbol outside a full buffer", hits, triggers.size());
    if (hits == 0)
      fail($sformatf("no stall left %s outside a full RE buffer", ports == 1 ? "CRS symbol 4" : "symbol 7 or 8"));
  endtask

  // extended CP on four ports: stalls from the last symbols of a subframe fill the RE
  // buffer while CRS symbols 6 and 7 of the next subframe wait, and every LLR must still match
  task automatic test_gating_ext();
    int triggers[3] = '{10, 11, 11};
    int last_seq = 5;
    int hits = 0;
    cp_ext = 1;
    check_latency = 0;
    plan[0].push_back(idle_plan(4));
    for (int i = 1; i <= last_seq; i++) plan[0].push_back(sf_plan(4, 1, i % 4, all_rbs()));
    open_transmitter(0, 94, 2, CHANNEL_MULTIPATH, 5.0, 300.0, 0.0, 40.0);
    initialize();
    start_carrier(0, 1, last_seq);
    foreach (triggers[i]) begin
      int held_sf;
      int held_sym;
      gating_stall(0, i + 2, triggers[i], held_sf, held_sym);
      if (held_sf == (first_sf[0] + i + 2) % 10 && (held_sym == 6 || held_sym == 7)) hits++;
    end
    wait fork;
    check_carrier(0, "after the run");
    $display("gating: %0d of %0d stalls left CRS symbol 6 or 7 outside a full buffer", hits, $size(triggers));
    if (hits == 0) fail("no stall left CRS symbol 6 or 7 outside a full RE buffer");
  endtask

  // the tail of the worst subframe of the latency test, relative to its last input sample
  task automatic latency_breakdown(int worst_c, int worst_seq);
    longint t = drv_last_sample(worst_c, worst_seq);
    int sf = (first_sf[worst_c] + worst_seq) % 10;
    longint done = decoder.last_llr_cycle[worst_c][worst_seq];
    longint t_index = t - trace_start;
    longint done_index = done - trace_start;
    $display("tail: carrier %0d subframe %0d (sf %0d), last input sample at cycle %0d (T), last LLR at T + %0d",
             worst_c, worst_seq, sf, t, done - t);
    foreach (bin_events[i]) begin
      bin_event_t e = bin_events[i];
      if (e.sf != sf || e.token || !(e.sym == 8 || e.sym == 11 || e.sym == 13)) continue;
      $display("tail: bin: carrier %0d antenna %0d sym %0d %s bin at T %s %0d", e.c, e.ant, e.sym,
               e.last ? "last" : "first", e.cycle >= t ? "+" : "-", e.cycle >= t ? e.cycle - t : t - e.cycle);
    end
    foreach (bin_events[i]) begin
      bin_event_t e = bin_events[i];
      if (e.last || e.cycle < t - 2 * 22080 || e.cycle > done) continue;
      if (e.token)
        $display("tail: FFT item: T %s %0d carrier %0d token of sf %0d", e.cycle >= t ? "+" : "-",
                 e.cycle >= t ? e.cycle - t : t - e.cycle, e.c, e.sf);
      else
        $display("tail: FFT item: T %s %0d carrier %0d antenna %0d sf %0d sym %0d", e.cycle >= t ? "+" : "-",
                 e.cycle >= t ? e.cycle - t : t - e.cycle, e.c, e.ant, e.sf, e.sym);
    end
    for (int c = 0; c < NC; c++)
      for (int s = 8; s < 14; s++) begin
        int key = sf * 16 + s;
        if (!re_spans[c].exists(key)) continue;
        $display("tail: re: carrier %0d sym %0d first RE T %s %0d, last RE T + %0d", c, s,
                 re_spans[c][key].first >= t ? "+" : "-",
                 re_spans[c][key].first >= t ? re_spans[c][key].first - t : t - re_spans[c][key].first,
                 re_spans[c][key].last - t);
      end
    if (t_index >= 0 && done_index < wait_llr.size()) begin
      for (int c = 0; c < NC; c++)
        $display("tail: carrier %0d from T to the last LLR: re stream held by its ready %0d cycles, demapper held by the arbiter %0d cycles",
                 c, wait_re[c][done_index] - wait_re[c][t_index], wait_dm[c][done_index] - wait_dm[c][t_index]);
      $display("tail: LLR port held by the sink %0d cycles from T to the last LLR",
               wait_llr[done_index] - wait_llr[t_index]);
    end else begin
      fail("the cycle trace does not cover the worst subframe's tail");
    end
  endtask
