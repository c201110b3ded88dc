  // sustained throughput: both carriers aligned, every RE of every subframe at
  // four layers of 256QAM, both loops on, and the sink dropping ready on 10% of cycles

  localparam int THROUGHPUT_SUBFRAMES = 20;
  localparam int THROUGHPUT_SUBFRAMES_SHORT = 3;
  localparam real THROUGHPUT_DRIFT_PPM = 10.0;

  bit tp_count_llrs = 0;
  longint tp_llrs[int];
  int tp_seq[NC];
  int tp_sf[NC];

  // LLRs per carrier and subframe, counted from tkeep on the output port. The
  // runs are longer than a frame, so a subframe is numbered by the changes of
  // its sf field, every subframe carrying data.
  always @(posedge clk) begin
    int c, sf;
    if (tp_count_llrs && m_axis_llr_tvalid && m_axis_llr_tready) begin
      c = m_axis_llr_tuser[`MQR_LLR_USER_CARRIER_LSB];
      sf = int'(m_axis_llr_tuser[`MQR_LLR_USER_SF_LSB+:4]);
      if (sf != tp_sf[c]) begin
        tp_sf[c] = sf;
        tp_seq[c]++;
      end
      if (!tp_llrs.exists(c * 64 + tp_seq[c])) tp_llrs[c * 64 + tp_seq[c]] = 0;
      tp_llrs[c * 64 + tp_seq[c]] += $countones(m_axis_llr_tkeep);
    end
  end

  // LLRs that the transmitter's records of a subframe call for
  function automatic longint tp_expected_llrs(int c, int seq);
    longint total = 0;
    int sym, sc, layers, bits, nbits;
    int groups = mqr_tx_dpi_groups(tx[c], seq);
    for (int index = 0; index < groups; index++) begin
      if (mqr_tx_dpi_group(tx[c], seq, index, sym, sc, layers, bits, nbits) != 0) begin
        fail($sformatf("carrier %0d subframe %0d: transmitter record %0d missing", c, seq, index));
        continue;
      end
      for (int l = 0; l < layers; l++) total += (nbits >> (4 * l)) & 'hF;
    end
    return total;
  endfunction

  task automatic test_throughput(int subframes);
    sm_entry_t list[$];
    longint worst = 0;
    int value;
    real drift;
    list = {sm(4, 2, 4, 0, 3, 3), sm(4, 3, 4, 0, 3, 3), sm(4, 2, 4, 14, 3, 3), sm(4, 2, 4, 6, 3, 3),
            sm(4, 3, 4, 0, 3, 3), sm(4, 2, 4, 9, 3, 3), sm(4, 2, 4, 3, 3, 3), sm(4, 2, 4, 12, 3, 3)};
    decoder.drop_percent = 10;
    loop_gain = slip_loop_gain;
    for (int c = 0; c < NC; c++) begin
      plan[c].push_back(idle_plan(4));
      for (int s = 0; s < subframes; s++) begin
        sm_entry_t e = list[(s + c * 3) % list.size()];
        plan[c].push_back(sm_plan(e, all_rbs()));
      end
    end

    // the run of sm_run on a sample clock that drifts, so the window slips
    for (int c = 0; c < NC; c++) begin
      open_transmitter(c, 61 + 7 * c, 3, CHANNEL_UNITARY, 0.0, 300.0 - 200.0 * c, THROUGHPUT_DRIFT_PPM, MMSE_SNR_DB);
      for (int s = 1; s < plan[c].size(); s++) $display("plan: %s", sm_label(c, s));
    end
    for (int c = 0; c < NC; c++) begin
      tp_seq[c] = 0;
      tp_sf[c] = -1;
    end
    tp_count_llrs = 1;
    initialize();
    for (int c = 0; c < NC; c++) begin
      automatic int cc = c;
      fork
        traffic(cc, plan[cc].size() - 1);
        watch_lanes(cc, 1, plan[cc].size() - 1);
      join_none
    end
    wait fork;

    // every subframe whole, counted on the port against the records
    for (int c = 0; c < NC; c++) begin
      check_counters(c, 0, 0, 0, 0);
      check_lanes(c, 1, "after the run");
      if (decoder.completed[c].size() != plan[c].size() - 1)
        fail($sformatf("carrier %0d: %0d subframes completed, expected %0d", c, decoder.completed[c].size(),
                       plan[c].size() - 1));
      for (int s = 1; s < plan[c].size(); s++) begin
        longint want = tp_expected_llrs(c, s);
        longint got = tp_llrs.exists(c * 64 + s) ? tp_llrs[c * 64 + s] : 0;
        longint latency = decoder.last_llr_cycle[c].exists(s) ? decoder.last_llr_cycle[c][s] - drv_last_sample(c, s) :
            -1;
        $display("throughput: %s: %0d LLRs of %0d, last LLR %0d cycles after the last input sample",
                 sm_label(c, s), got, want, latency);
        if (got != want) fail($sformatf("%s: %0d LLRs, expected %0d", sm_label(c, s), got, want));
        if (latency < 0) fail($sformatf("%s: subframe never completed", sm_label(c, s)));
        if (latency > worst) worst = latency;
        if (latency > LATENCY_LIMIT)
          fail($sformatf("%s: latency %0d cycles, limit %0d", sm_label(c, s), latency, LATENCY_LIMIT));
      end
    end

    // the loops ran: one window slip per sample of drift, to within one
    drift = loop_drift(THROUGHPUT_DRIFT_PPM, 1, subframes);
    for (int c = 0; c < NC; c++) begin
      read_counter(c, REG_TRK_SLIPS, value);
      $display("throughput: carrier %0d: window slips %0d, drift %.2f samples", c, value, drift);
      if (real'(value) < drift - 1.0 || real'(value) > drift + 1.0)
        fail($sformatf("carrier %0d: %0d window slips for a drift of %.2f samples", c, value, drift));
    end
    for (int lane = 0; lane < L; lane++) begin
      reg_read(REG_LANE_STATUS + 4 * lane, value);
      $display("throughput: lane %0d: input FIFO peak %0d, overflows %0d", lane, value[5:0], value[31:16]);
    end
    $display("throughput: %0d subframes per carrier, worst latency %0d cycles, limit %0d", subframes, worst,
             LATENCY_LIMIT);
  endtask

  task automatic run_throughput(string name);
    if (NC != 2) begin
      fail($sformatf("%s runs on the large build only", name));
      return;
    end
    test_throughput(name == "large_throughput" ? THROUGHPUT_SUBFRAMES : THROUGHPUT_SUBFRAMES_SHORT);
  endtask
