  // PDSCH power per antenna port in every scheme, and a channel of zeros

  // Subframes of one layer of 256QAM in closed loop at PMI 0 to 3, then the
  // same as transmit diversity, on a noiseless flat channel. P_A and P_B set
  // each port's PDSCH EPRE against its own CRS EPRE in both schemes, so every
  // equalized point must lie within 1 LSB of the transmitted one. Four ports
  // add up in phase over the flat channel at some PMIs, so the four-port form
  // of the large build is sent 3 dB lower, which keeps its samples unclipped.
  task automatic test_power_schemes();
    int ports = MAX_LAYERS >= 4 ? 4 : 2;
    int cell_id = $urandom_range(503);
    for (int c = 0; c < NC; c++) begin
      plan[c].push_back(idle_plan(ports));
      for (int i = 0; i < 5; i++) begin
        plan_t p = sm_plan(sm(ports, i < 4 ? 2 : 1, 1, i < 4 ? i : 0, 3, 0), all_rbs());
        p.cfi = 1;
        p.nsym = 6;
        p.pa = 4;
        p.pb = 1;
        if (ports == 4) p.level_db = -3.0;
        plan[c].push_back(p);
      end
    end
    power_points_run(CHANNEL_FLAT, cell_id, 5);
  endtask

  // open loop and more than one layer over the unitary channel, with P_A and
  // P_B away from 0 dB in two subframes. The subframe at P_A +3 dB is sent
  // 3 dB lower, because four ports at twice their CRS EPRE would clip the
  // 16-bit samples of the transmitter, and so is every subframe of the large
  // build, whose four receive antennas see more of its peaks.
  task automatic test_power_layers();
    sm_entry_t list[$];
    int cell_id = $urandom_range(503);
    if (MAX_LAYERS >= 4)
      list = {sm(2, 3, 2, 0, 3, 3), sm(4, 3, 4, 0, 3, 2), sm(4, 2, 3, 6, 3, 3), sm(4, 2, 4, 14, 2, 3),
              sm(4, 3, 3, 0, 3, 1), sm(4, 2, 2, 10, 3, 3)};
    else
      list = {sm(2, 3, 2, 0, 3, 3), sm(2, 2, 2, 0, 3, 2), sm(2, 2, 2, 1, 3, 3), sm(4, 3, 2, 0, 2, 3),
              sm(4, 2, 2, 10, 3, 3), sm(4, 2, 1, 9, 3, 0)};
    sm_plans(list, 0);
    for (int c = 0; c < NC; c++) begin
      if (MAX_LAYERS >= 4)
        for (int s = 1; s < plan[c].size(); s++) plan[c][s].level_db = -3.0;
      plan[c][2].pa = 2;
      plan[c][2].pb = 2;
      plan[c][5].pa = 7;
      plan[c][5].pb = 3;
      plan[c][5].level_db = -3.0;
    end
    power_points_run(CHANNEL_UNITARY, cell_id, 3);
  endtask

  task automatic power_points_run(int profile, int cell_id, int sf0);
    for (int m = 0; m < 4; m++) ber_limit[m] = 0.0;
    for (int c = 0; c < NC; c++)
      for (int s = 0; s < plan[c].size(); s++) begin
        sm_points_checked[c * 16 + s] = 0;
        sm_points_worst[c * 16 + s] = 0.0;
        sm_points_over[c * 16 + s] = 0;
      end
    sm_check_points = 1;
`ifndef MQR_MONITORS
    fail("equalized points are read inside the receiver and were not checked without MQR_MONITORS");
`endif
    $display("cell %0d", cell_id);
    sm_run(profile, NO_NOISE, cell_id, sf0);
    for (int c = 0; c < NC; c++)
      for (int s = 1; s < plan[c].size(); s++) begin
        int key = c * 16 + s;
        int groups = mqr_tx_dpi_groups(tx[c], s);
        sm_judge(c, s);
        $display("equalized points: %s, P_A %0d, P_B %0d: %0d of %0d REs checked, %0d covered layer points over 1 LSB, %s",
                 sm_label(c, s), plan[c][s].pa, plan[c][s].pb, sm_points_checked[key], groups,
                 sm_points_over[key], $sformatf("worst error %.3f LSB", sm_points_worst[key]));
        if (sm_points_checked[key] != groups)
          fail($sformatf("%s: %0d REs equalized, %0d transmitted", sm_label(c, s), sm_points_checked[key], groups));
        if (sm_points_over[key] != 0)
          for (int sym = 0; sym < 14; sym++)
            if (sm_symbol_worst.exists(key * 16 + sym))
              $display("equalized points: %s: symbol %0d: worst error %.3f LSB", sm_label(c, s), sym,
                       sm_symbol_worst[key * 16 + sym]);
      end
    $display("equalized points: worst error %.3f LSB over every layer", sm_point_worst);
    // a clipped input breaks the flat channel, so the points could not be judged
    for (int c = 0; c < NC; c++) check_input_clips(c);
  endtask

  // Four-port spatial multiplexing of 256QAM on carrier 0 over a noiseless
  // unitary channel, with the input level falling by 1.2 dB per subframe
  // from 3,400 rms per component, so that the points meet the FFT's block
  // exponent at many places of its range. Then open loop at P_A +3 dB and
  // P_B 0 across a change from two to four CRS ports, four layers of 64QAM
  // and 256QAM with the sink dropping ready on a quarter of its cycles, and
  // closed loop at PMI 8, at levels 0.6 dB between those of the first six.
  localparam real RAMP_TOP_RMS = 3400.0;
  localparam real RAMP_RMS_SPAN_DB = 0.25;
  localparam int RAMP_PEAK_LIMIT = 30000;
  localparam int RAMP_CELL = 311;
  localparam int RAMP_DROP_PERCENT = 25;

  typedef struct {
    sm_entry_t entry;
    int cfi;
    int pa;
    int pb;
    real below_top_db;
    // The transmitter's level that puts the subframe's rms there. It depends on
    // P_A, P_B and the port count, and the test fails if the rms misses.
    real level_db;
  } ramp_entry_t;

  function automatic ramp_entry_t ramp_entry(sm_entry_t entry, int cfi, int pa, int pb, real below_top_db,
                                             real level_db);
    ramp_entry_t e;
    e.entry = entry;
    e.cfi = cfi;
    e.pa = pa;
    e.pb = pb;
    e.below_top_db = below_top_db;
    e.level_db = level_db;
    return e;
  endfunction

  ramp_entry_t ramp_list[$];

  task automatic ramp_drop_ready(int seq);
    wait_position(0, longint'(seq) * spsf);
    decoder.drop_percent = RAMP_DROP_PERCENT;
    $display("LLR sink: ready dropped on %0d %% of cycles from sample %0d", RAMP_DROP_PERCENT, drv_position(0));
    wait_position(0, longint'(seq + 1) * spsf + spsf / 4);
    decoder.drop_percent = 10;
    $display("LLR sink: ready dropped on 10 %% of cycles from sample %0d", drv_position(0));
  endtask

  task automatic test_power_ramp();
    int last_seq, drop_seq;
    string pa_name[8] = '{"-6", "-4.77", "-3", "-1.77", "0", "+1", "+2", "+3"};
    if (MAX_LAYERS < 4) begin
      fail("four-layer subframes need the large build");
      return;
    end
    ramp_list = {ramp_entry(sm(4, 2, 3, 0, 3, 3), 1, 7, 2, 0.0, -6.56),
                 ramp_entry(sm(4, 3, 4, 0, 3, 3), 1, 7, 2, 1.2, -7.77),
                 ramp_entry(sm(4, 3, 2, 0, 3, 3), 1, 4, 3, 2.4, -5.75),
                 ramp_entry(sm(4, 3, 2, 0, 3, 3), 2, 7, 1, 3.6, -10.22),
                 ramp_entry(sm(4, 2, 2, 9, 3, 3), 1, 4, 1, 4.8, -8.77),
                 ramp_entry(sm(4, 2, 2, 13, 3, 3), 2, 4, 2, 6.0, -9.56),
                 ramp_entry(sm(2, 3, 2, 0, 3, 3), 1, 7, 0, 0.6, -4.93),
                 ramp_entry(sm(4, 3, 2, 0, 3, 3), 1, 7, 0, 1.8, -8.97),
                 ramp_entry(sm(4, 3, 4, 0, 2, 3), 1, 7, 1, 3.0, -9.76),
                 ramp_entry(sm(4, 2, 3, 8, 3, 3), 1, 7, 1, 4.2, -11.09)};
    drop_seq = 9;

    // carrier 0 alone; carrier 1 streams with its input disabled
    plan[0].push_back(idle_plan(4));
    foreach (ramp_list[i]) begin
      plan_t p = sm_plan(ramp_list[i].entry, all_rbs());
      p.cfi = ramp_list[i].cfi;
      p.pa = ramp_list[i].pa;
      p.pb = ramp_list[i].pb;
      p.nsym = 14;
      p.level_db = ramp_list[i].level_db;
      plan[0].push_back(p);
    end
    last_seq = plan[0].size() - 1;
    for (int m = 0; m < 4; m++) ber_limit[m] = 0.0;
    for (int s = 0; s < plan[0].size(); s++) begin
      sm_points_checked[s] = 0;
      sm_points_worst[s] = 0.0;
      sm_points_over[s] = 0;
    end
    sm_check_points = 1;
`ifndef MQR_MONITORS
    fail("equalized points are read inside the receiver and were not checked without MQR_MONITORS");
`endif
    gain_word = 4096;
    dc_shift = 0;
    loop_gain = 'hFFFF;
    backoff = 4;
    llr_scale = 1;
    driver0.measure_level = 1;
    open_transmitter(0, RAMP_CELL, 1, CHANNEL_UNITARY, 0.0, 0.0, 0.0, NO_NOISE);
    sm_record(0);
    for (int s = 1; s < plan[0].size(); s++) $display("plan: %s", sm_label(0, s));
    plan[1].push_back(idle_plan(4));
    open_transmitter(1, RAMP_CELL + 7, 1, CHANNEL_UNITARY, 0.0, 0.0, 0.0, NO_NOISE);
    initialize();
    fork
      traffic(0, last_seq);
      watch_lanes(0, 1, last_seq);
      ramp_drop_ready(drop_seq);
    join
    check_counters(0, 0, 0, 0, 0);
    check_lanes(0, 1, "after the run");

    for (int s = 1; s <= last_seq; s++) begin
      ramp_entry_t e = ramp_list[s - 1];
      int groups = mqr_tx_dpi_groups(tx[0], s);
      real rms = driver0.level_count.exists(s) ? $sqrt(driver0.level_energy[s] / driver0.level_count[s]) : 0.0;
      real target = RAMP_TOP_RMS * 10.0 ** (-e.below_top_db / 20.0);
      real miss_db = rms > 0.0 ? 20.0 * $log10(rms / target) : -100.0;
      int peak = driver0.level_peak.exists(s) ? driver0.level_peak[s] : 0;
      sm_judge(0, s);
      $display("equalized points: %s, CFI %0d, P_A %s dB, P_B %0d: input %.0f rms (%.1f dB below %.0f), peak %0d",
               sm_label(0, s), e.cfi, pa_name[e.pa], e.pb, rms, -20.0 * $log10(rms / RAMP_TOP_RMS),
               RAMP_TOP_RMS, peak);
      $display("equalized points: subframe %0d: %0d of %0d REs checked, %0d covered layer points over 1 LSB, worst error %.3f LSB%s",
               s, sm_points_checked[s], groups, sm_points_over[s], sm_points_worst[s],
               sm_worst_point.exists(s) ? {" at ", sm_worst_point[s]} : "");
      if (miss_db > RAMP_RMS_SPAN_DB || miss_db < -RAMP_RMS_SPAN_DB)
        fail($sformatf("subframe %0d: input %.0f rms, expected %.0f within %.2f dB", s, rms, target,
                       RAMP_RMS_SPAN_DB));
      if (peak >= RAMP_PEAK_LIMIT)
        fail($sformatf("subframe %0d: input peak %0d, limit %0d", s, peak, RAMP_PEAK_LIMIT));
      if (sm_points_checked[s] != groups)
        fail($sformatf("%s: %0d REs equalized, %0d transmitted", sm_label(0, s), sm_points_checked[s], groups));
      if (sm_points_over[s] != 0)
        for (int sym = 0; sym < 14; sym++)
          if (sm_symbol_worst.exists(s * 16 + sym))
            $display("equalized points: subframe %0d symbol %0d: worst error %.3f LSB", s, sym,
                     sm_symbol_worst[s * 16 + sym]);
    end
    $display("equalized points: worst error %.3f LSB over every layer", sm_point_worst);
    check_input_clips(0);
    report_fft_sat(0);
  endtask

  // Four-port spatial multiplexing of 256QAM at the full input level, on
  // carrier 0 over a noiseless unitary channel at P_A +3 dB: closed loop with
  // three layers and open loop with four or two, taking turns, at CFI 1 and 2
  // and P_B 0 to 3. The first six subframes are sent at 3,500 rms per
  // component and the last six aimed at 6,000, each lowered where a peak
  // would pass 30,000. The levels come from a first pass of the same
  // transmitter over its unrounded samples, since the channel is linear.
  localparam real FULL_LOW_RMS = 3500.0;
  localparam real FULL_HIGH_RMS = 6000.0;
  localparam real FULL_PEAK_LIMIT = 30000.0;
  // the unrounded peak aimed at, so that the rounded samples stay within the limit
  localparam real FULL_PEAK_AIM = 29990.0;
  localparam real FULL_RMS_SPAN_DB = 0.05;
  localparam int FULL_CELL = 229;
  localparam int FULL_PA = 7;

  typedef struct {
    sm_entry_t entry;
    int cfi;
    int pb;
    real rms;
  } full_entry_t;

  function automatic full_entry_t full_entry(int layers, int pmi, int cfi, int pb, real rms);
    full_entry_t e;
    e.entry = sm(4, layers == 3 ? 2 : 3, layers, layers == 3 ? pmi : 0, 3, 3);
    e.cfi = cfi;
    e.pb = pb;
    e.rms = rms;
    return e;
  endfunction

  task automatic test_power_full();
    full_entry_t list[$];
    real planned_rms[int];
    chandle scout;
    int last_seq;
    if (MAX_LAYERS < 4) begin
      fail("four-layer subframes need the large build");
      return;
    end
    list = {full_entry(3, 3, 1, 1, FULL_LOW_RMS), full_entry(4, 0, 1, 3, FULL_LOW_RMS),
            full_entry(3, 10, 1, 3, FULL_LOW_RMS), full_entry(4, 0, 1, 2, FULL_LOW_RMS),
            full_entry(3, $urandom_range(15), 2, 0, FULL_LOW_RMS), full_entry(2, 0, 2, 1, FULL_LOW_RMS),
            full_entry(3, 3, 2, 1, FULL_HIGH_RMS), full_entry(4, 0, 2, 0, FULL_HIGH_RMS),
            full_entry(3, 2, 2, 3, FULL_HIGH_RMS), full_entry(2, 0, 1, 2, FULL_HIGH_RMS),
            full_entry(3, $urandom_range(15), 1, 0, FULL_HIGH_RMS), full_entry(4, 0, 2, 1, FULL_HIGH_RMS)};

    // carrier 0 alone; carrier 1 streams with its input disabled
    plan[0].push_back(idle_plan(4));
    foreach (list[i]) begin
      plan_t p = sm_plan(list[i].entry, all_rbs());
      p.cfi = list[i].cfi;
      p.pa = FULL_PA;
      p.pb = list[i].pb;
      p.nsym = 14;
      p.level_db = 0.0;
      plan[0].push_back(p);
    end
    last_seq = plan[0].size() - 1;

    // first pass at 0 dB: the level of each subframe from its rms and peak
    scout = mqr_tx_dpi_new(seed * 2, 5, int'(cp_ext), FULL_CELL, NA, 1);
    mqr_tx_dpi_channel(scout, CHANNEL_UNITARY, 0.0, 0.0, 0.0, NO_NOISE, 12.0);
    for (int s = 0; s <= last_seq; s++) begin
      plan_t p = plan[0][s];
      mqr_tx_dpi_control(scout, p.sparse_control);
      mqr_tx_dpi_level(scout, 0.0);
      mqr_tx_dpi_pdsch_symbols(scout, p.nsym);
      void'(mqr_tx_dpi_push(scout, p.ports, p.cfi, p.scheme, p.layers, p.mod0, p.mod1, p.pmi, p.pa, p.pb,
                            p.rb[31:0], p.rb[63:32], p.rb[95:64], {28'd0, p.rb[99:96]}));
    end
    if (mqr_tx_dpi_run_to(scout, last_seq) != 0) fail("the first pass of the transmitter failed");
    for (int s = 1; s <= last_seq; s++) begin
      real rms, peak, gain;
      mqr_tx_dpi_level_of(scout, s, rms, peak);
      if (rms <= 0.0 || peak <= 0.0) begin
        fail($sformatf("subframe %0d: no level from the first pass", s));
        continue;
      end
      gain = list[s-1].rms / rms;
      if (peak * gain > FULL_PEAK_AIM) gain = FULL_PEAK_AIM / peak;
      plan[0][s].level_db = 20.0 * $log10(gain);
      planned_rms[s] = rms * gain;
    end
    mqr_tx_dpi_free(scout);

    for (int s = 0; s < plan[0].size(); s++) begin
      sm_points_checked[s] = 0;
      sm_points_worst[s] = 0.0;
      sm_points_over[s] = 0;
    end
    for (int m = 0; m < 4; m++) ber_limit[m] = 0.0;
    sm_check_points = 1;
`ifndef MQR_MONITORS
    fail("equalized points are read inside the receiver and were not checked without MQR_MONITORS");
`endif
    gain_word = 4096;
    dc_shift = 0;
    loop_gain = 'hFFFF;
    backoff = 4;
    llr_scale = 1;
    driver0.measure_level = 1;
    open_transmitter(0, FULL_CELL, 1, CHANNEL_UNITARY, 0.0, 0.0, 0.0, NO_NOISE);
    sm_record(0);
    for (int s = 1; s <= last_seq; s++)
      $display("plan: %s, CFI %0d, P_B %0d, level %.2f dB", sm_label(0, s), plan[0][s].cfi, plan[0][s].pb,
               plan[0][s].level_db);
    plan[1].push_back(idle_plan(4));
    open_transmitter(1, FULL_CELL + 7, 1, CHANNEL_UNITARY, 0.0, 0.0, 0.0, NO_NOISE);
    initialize();
    fork
      traffic(0, last_seq);
      watch_lanes(0, 1, last_seq);
    join
    check_counters(0, 0, 0, 0, 0);
    check_lanes(0, 1, "after the run");

    for (int s = 1; s <= last_seq; s++) begin
      int groups = mqr_tx_dpi_groups(tx[0], s);
      real rms = driver0.level_count.exists(s) ? $sqrt(driver0.level_energy[s] / driver0.level_count[s]) : 0.0;
      real miss_db = rms > 0.0 && planned_rms.exists(s) ? 20.0 * $log10(rms / planned_rms[s]) : -100.0;
      int peak = driver0.level_peak.exists(s) ? driver0.level_peak[s] : 0;
      sm_judge(0, s);
      $display("equalized points: subframe %0d, CFI %0d, P_B %0d: input %.0f rms (aimed at %.0f), peak %0d, %0d of %0d REs checked",
               s, plan[0][s].cfi, plan[0][s].pb, rms, list[s-1].rms, peak, sm_points_checked[s], groups);
      if (miss_db > FULL_RMS_SPAN_DB || miss_db < -FULL_RMS_SPAN_DB)
        fail($sformatf("subframe %0d: input %.0f rms, planned %.0f within %.2f dB", s, rms,
                       planned_rms.exists(s) ? planned_rms[s] : 0.0, FULL_RMS_SPAN_DB));
      if (real'(peak) > FULL_PEAK_LIMIT)
        fail($sformatf("subframe %0d: input peak %0d, limit %.0f", s, peak, FULL_PEAK_LIMIT));
      if (sm_points_checked[s] != groups)
        fail($sformatf("%s: %0d REs equalized, %0d transmitted", sm_label(0, s), sm_points_checked[s], groups));
      if (sm_points_over[s] != 0)
        for (int sym = 0; sym < 14; sym++)
          if (sm_symbol_worst.exists(s * 16 + sym))
            $display("equalized points: subframe %0d symbol %0d: worst error %.3f LSB", s, sym,
                     sm_symbol_worst[s * 16 + sym]);
    end
    $display("equalized points: worst error %.3f LSB over the covered points, %0d points not covered by the rule",
             sm_covered_worst_all, sm_uncovered_all);
    check_input_clips(0);
    report_fft_sat(0);
  endtask

  // channel of zeros: GAIN 0 from subframe 3 on, after one subframe of normal
  // reception whose MEAS_SINR shows that the register is loaded. Every layer
  // must leave void, with symbol, SINR and LLRs 0.

  bit zero_watch = 0;
  bit zero_seq[int];
  longint zero_res[int];
  longint zero_res_symbol[int];
  longint zero_res_sinr[int];
  longint zero_llrs_seen[int];
  longint zero_llrs_set[int];

`ifdef MQR_MONITORS
  always @(posedge clk) begin
    logic [`MQR_TAG_W-1:0] tag;
    int seq, key;
    if (zero_watch)
      for (int c = 0; c < NC; c++)
        if (dut.u_rx.eq_valid[c] && dut.u_rx.eq_ready[c] && !dut.u_rx.eq_eos[c]) begin
          tag = dut.u_rx.eq_tag[c*`MQR_TAG_W+:`MQR_TAG_W];
          seq = sm_seq_of(c, int'(`MQR_TAG_SF(tag)));
          key = c * 16 + seq;
          if (zero_seq.exists(key)) begin
            zero_res[key]++;
            if (dut.u_rx.eq_sym[c*MAX_LAYERS*2*`MQR_EQ_W+:MAX_LAYERS*2*`MQR_EQ_W] != 0) zero_res_symbol[key]++;
            if (dut.u_rx.eq_sinr[c*MAX_LAYERS*`MQR_SINR_W+:MAX_LAYERS*`MQR_SINR_W] != 0) begin
              if (zero_res_sinr[key] < 3)
                $display("zero channel: %s: symbol %0d subcarrier %0d: SINR words 0x%0h", sm_label(c, seq),
                         int'(`MQR_TAG_SYM(tag)), int'(dut.u_rx.eq_sc[c*`MQR_SC_W+:`MQR_SC_W]),
                         dut.u_rx.eq_sinr[c*MAX_LAYERS*`MQR_SINR_W+:MAX_LAYERS*`MQR_SINR_W]);
              zero_res_sinr[key]++;
            end
          end
        end
  end
`endif

  always @(posedge clk) begin
    int c, key;
    if (zero_watch && m_axis_llr_tvalid && m_axis_llr_tready) begin
      c = m_axis_llr_tuser[`MQR_LLR_USER_CARRIER_LSB];
      key = c * 16 + sm_seq_of(c, int'(m_axis_llr_tuser[`MQR_LLR_USER_SF_LSB+:4]));
      if (zero_seq.exists(key))
        for (int i = 0; i < 8; i++)
          if (m_axis_llr_tkeep[i]) begin
            zero_llrs_seen[key]++;
            if (m_axis_llr_tdata[8*i+:8] != 0) zero_llrs_set[key]++;
          end
    end
  end

  // MEAS_SINR of a subframe, read a quarter into the next one, where its last
  // LLR has left. GAIN 0 is written in symbol 3 of the tracking-only subframe
  // 2, which holds no CRS of ports 0 and 1 and no PDSCH.
  task automatic zero_read_meas(int c, int seq);
    int value;
    reg_read(carrier_base(c) + REG_MEAS_SINR, value);
    $display("zero channel: carrier %0d: MEAS_SINR %0d after subframe %0d", c, value, seq);
    if (seq == 1 && value == 0) fail($sformatf("carrier %0d: MEAS_SINR 0 after a subframe of a live channel", c));
    if (zero_seq.exists(c * 16 + seq) && value != 0)
      fail($sformatf("%s: MEAS_SINR %0d over a channel of zeros, expected 0", sm_label(c, seq), value));
  endtask

  task automatic zero_watch_meas(int c);
    for (int seq = 1; seq < plan[c].size() - 1; seq++) begin
      wait_position(c, longint'(seq + 1) * spsf + spsf / 4);
      zero_read_meas(c, seq);
      if (seq == 1) begin
        reg_write(carrier_base(c) + REG_GAIN, 0);
        $display("zero channel: carrier %0d: GAIN 0 from sample %0d", c, drv_position(c));
      end
    end
  endtask

  task automatic test_zero_channel();
    sm_entry_t list[$];
    int wide = MAX_LAYERS >= 4 ? 4 : 2;
    int cell_id = $urandom_range(503);
    list = {sm(2, 1, 1, 0, 1, 0), sm(2, 2, 2, 1, 2, 3), sm(2, 2, 1, 2, 3, 0), sm(2, 3, 2, 0, 3, 1),
            sm(4, 1, 1, 0, 3, 0), sm(4, 2, wide, 5, 2, 3), sm(4, 3, wide, 0, 3, 2)};
    for (int c = 0; c < NC; c++) begin
      plan[c].push_back(idle_plan(2));
      plan[c].push_back(sf_plan(2, 1, 0, all_rbs()));
      plan[c].push_back(sf_plan(2, 1, 0, '0));
      foreach (list[i]) begin
        int key = c * 16 + plan[c].size();
        zero_seq[key] = 1;
        zero_res[key] = 0;
        zero_res_symbol[key] = 0;
        zero_res_sinr[key] = 0;
        zero_llrs_seen[key] = 0;
        zero_llrs_set[key] = 0;
        plan[c].push_back(sm_plan(list[i], all_rbs()));
        plan[c][$].check_signs = 0;
      end
    end
    zero_watch = 1;
`ifndef MQR_MONITORS
    fail("equalized layers are read inside the receiver and were not checked without MQR_MONITORS");
`endif
    $display("cell %0d", cell_id);
    fork
      sm_run(CHANNEL_FLAT, NO_NOISE, cell_id, 2);
      zero_watch_meas(0);
      if (NC > 1) zero_watch_meas(NC - 1);
    join
    for (int c = 0; c < NC; c++) zero_read_meas(c, plan[c].size() - 1);
    for (int c = 0; c < NC; c++)
      for (int s = 3; s < plan[c].size(); s++) begin
        int key = c * 16 + s;
        int groups = mqr_tx_dpi_groups(tx[c], s);
        $display("zero channel: %s: %0d of %0d REs, %0d with a symbol and %0d with an SINR not 0, %0d of %0d LLRs not 0",
                 sm_label(c, s), zero_res[key], groups, zero_res_symbol[key], zero_res_sinr[key],
                 zero_llrs_set[key], zero_llrs_seen[key]);
        if (zero_res[key] != groups)
          fail($sformatf("%s: %0d REs equalized, %0d transmitted", sm_label(c, s), zero_res[key], groups));
        if (zero_llrs_seen[key] == 0) fail($sformatf("%s: no LLR seen", sm_label(c, s)));
        if (zero_res_symbol[key] != 0)
          fail($sformatf("%s: %0d REs with an equalized symbol over a channel of zeros", sm_label(c, s),
                         zero_res_symbol[key]));
        if (zero_res_sinr[key] != 0)
          fail($sformatf("%s: %0d REs with an SINR over a channel of zeros", sm_label(c, s), zero_res_sinr[key]));
        if (zero_llrs_set[key] != 0)
          fail($sformatf("%s: %0d of %0d LLRs not 0 over a channel of zeros", sm_label(c, s), zero_llrs_set[key],
                         zero_llrs_seen[key]));
      end
  endtask

  task automatic run_power(string name);
    string base = name.substr(0, 4) == "large" ? name.substr(6, name.len() - 1) : name;
    if (name.substr(0, 4) == "large" && NC != 2) begin
      fail($sformatf("%s runs on the large build only", name));
      return;
    end
    case (base)
      "power_schemes": test_power_schemes();
      "power_layers": test_power_layers();
      "zero_channel": test_zero_channel();
      "power_ramp": test_power_ramp();
      "power_full": test_power_full();
      default: fail($sformatf("no test named %s", name));
    endcase
  endtask
