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
        $display("equalized points: %s, P_A %0d, P_B %0d: %0d of %0d REs checked, %0d layer points over 1 LSB, %s",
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
      default: fail($sformatf("no test named %s", name));
    endcase
  endtask
