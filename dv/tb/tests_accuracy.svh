  // accuracy run: one mode on both carriers over the multipath channel at 300 Hz
  // Doppler, with the stream data that the NumPy model reads written to files

  localparam real ACCURACY_SNR_DB = 25.0;
  localparam real ACCURACY_DOPPLER_HZ = 300.0;

  bit acc_dump = 0;
  string dump_dir = "";
  int acc_td_file;
  int acc_crs_file;
  int acc_ch_file;
  int acc_eq_file;
  int acc_sat_file;

  function automatic int acc_signed(logic [63:0] word, int width);
    longint value = longint'(word & ((64'd1 << width) - 1));
    if (value >= (longint'(1) << (width - 1))) value -= longint'(1) << width;
    return int'(value);
  endfunction

  function automatic string acc_re(logic [`MQR_RE_W-1:0] word);
    return $sformatf(" %0d %0d", acc_signed(64'(word[17:0]), 18), acc_signed(64'(word[35:18]), 18));
  endfunction

  function automatic string acc_est(logic [`MQR_EST_RE_W-1:0] word);
    return $sformatf(" %0d %0d", acc_signed(64'(word[`MQR_EST_W-1:0]), `MQR_EST_W),
                     acc_signed(64'(word[`MQR_EST_W+:`MQR_EST_W]), `MQR_EST_W));
  endfunction

`ifdef MQR_MONITORS
  // windowed samples with the window and frequency word of each symbol, CRS
  // REs, channel beats, equalized points and saturated FFT symbols
  always @(posedge clk) begin
    logic [`MQR_TAG_W-1:0] tag;
    string line;
    int c;
    if (acc_dump && rst_n) begin
      if (dut.u_rx.td_valid && dut.u_rx.td_ready && !dut.u_rx.td_eos) begin
        tag = dut.u_rx.td_tag;
        c = int'(`MQR_TAG_CARRIER(tag));
        if (dut.u_rx.td_first)
          $fwrite(acc_td_file, "S %0d %0d %0d %0d %0d %0d %0d %0d\n", dut.u_rx.td_lane, c, `MQR_TAG_ANT(tag), `MQR_TAG_SF(tag),
                  `MQR_TAG_SYM(tag), acc_signed(64'(`MQR_TAG_ADV(tag)), `MQR_TAG_ADV_W),
                  acc_signed(64'(`MQR_TAG_SLIP(tag)), `MQR_TAG_SLIP_W),
                  int'(dut.u_rx.trk_freq[c*`MQR_FREQ_W+:`MQR_FREQ_W]));
        $fwrite(acc_td_file, "%0d %0d %0d\n", dut.u_rx.td_lane, acc_signed(64'(dut.u_rx.td_data[`MQR_COND_W-1:0]), `MQR_COND_W),
                acc_signed(64'(dut.u_rx.td_data[`MQR_COND_W+:`MQR_COND_W]), `MQR_COND_W));
      end
      if (dut.u_rx.crs_valid) begin
        tag = dut.u_rx.crs_tag;
        $fwrite(acc_crs_file, "%0d %0d %0d %0d %0d %0d%s\n", `MQR_TAG_CARRIER(tag), `MQR_TAG_ANT(tag),
                `MQR_TAG_SF(tag), `MQR_TAG_SYM(tag), dut.u_rx.crs_port, dut.u_rx.crs_idx, acc_est(dut.u_rx.crs_data));
      end
      if (dut.u_rx.bin_valid && dut.u_rx.bin_last && !dut.u_rx.bin_eos) begin
        tag = dut.u_rx.bin_tag;
        c = int'(`MQR_TAG_CARRIER(tag));
        $fwrite(acc_sat_file, "%0d %0d %0d %0d %0d %0d\n", c, `MQR_TAG_ANT(tag), `MQR_TAG_SF(tag), `MQR_TAG_SYM(tag),
                acc_signed(64'(`MQR_TAG_EXP(tag)), `MQR_EXP_W), dut.u_rx.fft_sat[c]);
      end
      for (c = 0; c < NC; c++) begin
        if (dut.u_rx.ch_valid[c] && dut.u_rx.ch_ready[c] && !dut.u_rx.ch_eos[c]) begin
          tag = dut.u_rx.ch_tag[c*`MQR_TAG_W+:`MQR_TAG_W];
          line = $sformatf("%0d %0d %0d %0d %0d", c, `MQR_TAG_SF(tag), `MQR_TAG_SYM(tag),
                           dut.u_rx.ch_sc[c*`MQR_SC_W+:`MQR_SC_W], dut.u_rx.ch_noise[c*`MQR_NOISE_W+:`MQR_NOISE_W]);
          for (int a = 0; a < NA; a++)
            line = {line, $sformatf(" %0d", acc_signed(64'(dut.u_rx.ch_y_exp[(c*NA+a)*`MQR_EXP_W+:`MQR_EXP_W]),
                                                       `MQR_EXP_W)), acc_re(dut.u_rx.ch_y[(c*NA+a)*`MQR_RE_W+:`MQR_RE_W])};
          for (int a = 0; a < NA; a++) begin
            line = {line, $sformatf(" %0d", acc_signed(64'(dut.u_rx.ch_h_exp[(c*NA+a)*`MQR_EXP_W+:`MQR_EXP_W]),
                                                       `MQR_EXP_W))};
            for (int p = 0; p < `MQR_MAX_PORTS; p++)
              line = {line, acc_re(dut.u_rx.ch_h[((c*NA+a)*`MQR_MAX_PORTS+p)*`MQR_RE_W+:`MQR_RE_W])};
          end
          $fwrite(acc_ch_file, "%s\n", line);
        end
        if (dut.u_rx.eq_valid[c] && dut.u_rx.eq_ready[c] && !dut.u_rx.eq_eos[c]) begin
          tag = dut.u_rx.eq_tag[c*`MQR_TAG_W+:`MQR_TAG_W];
          line = $sformatf("%0d %0d %0d %0d", c, `MQR_TAG_SF(tag), `MQR_TAG_SYM(tag),
                           dut.u_rx.eq_sc[c*`MQR_SC_W+:`MQR_SC_W]);
          for (int l = 0; l < MAX_LAYERS; l++)
            line = {line, $sformatf(" %0d %0d %0d",
                                    acc_signed(64'(dut.u_rx.eq_sym[(c*MAX_LAYERS+l)*2*`MQR_EQ_W+:`MQR_EQ_W]),
                                               `MQR_EQ_W),
                                    acc_signed(64'(dut.u_rx.eq_sym[(c*MAX_LAYERS+l)*2*`MQR_EQ_W+`MQR_EQ_W+:`MQR_EQ_W]),
                                               `MQR_EQ_W),
                                    dut.u_rx.eq_sinr[(c*MAX_LAYERS+l)*`MQR_SINR_W+:`MQR_SINR_W])};
          $fwrite(acc_eq_file, "%s\n", line);
        end
      end
    end
  end
`endif

  // stream files, with the LLR beats and the CRS estimates for +dump_dir
  function automatic bit acc_open(string dir);
    acc_td_file = $fopen({dir, "/td.txt"}, "w");
    acc_crs_file = $fopen({dir, "/crs.txt"}, "w");
    acc_ch_file = $fopen({dir, "/ch.txt"}, "w");
    acc_eq_file = $fopen({dir, "/eq.txt"}, "w");
    acc_sat_file = $fopen({dir, "/sat.txt"}, "w");
    if (acc_td_file == 0 || acc_crs_file == 0 || acc_ch_file == 0 || acc_eq_file == 0 || acc_sat_file == 0) begin
      fail($sformatf("cannot write the stream files under %s", dir));
      return 0;
    end
`ifdef MQR_MONITORS
    if (dump_dir != "") begin
      decoder.dump_file = $fopen({dir, "/llr.txt"}, "w");
      dut.u_rx.u_monitors.est_dump_file = $fopen({dir, "/est.txt"}, "w");
      if (decoder.dump_file == 0 || dut.u_rx.u_monitors.est_dump_file == 0) begin
        fail($sformatf("cannot write the LLR and estimate files under %s", dir));
        return 0;
      end
    end
`else
    fail("the stream data are read inside the receiver and were not written without MQR_MONITORS");
`endif
    acc_dump = 1;
    return 1;
  endfunction

  task automatic acc_close();
    acc_dump = 0;
    $fclose(acc_td_file);
    $fclose(acc_crs_file);
    $fclose(acc_ch_file);
    $fclose(acc_eq_file);
    $fclose(acc_sat_file);
`ifdef MQR_MONITORS
    if (dump_dir != "") begin
      $fclose(decoder.dump_file);
      $fclose(dut.u_rx.u_monitors.est_dump_file);
      decoder.dump_file = 0;
      dut.u_rx.u_monitors.est_dump_file = 0;
    end
`endif
  endtask

  // the run's settings and the transmitter's records, for the model
  task automatic acc_write_plan(string dir, string mode, real backoff_db, bit accuracy_run = 1);
    int file = $fopen({dir, "/plan.txt"}, "w");
    int sym, sc, layers, bits, nbits;
    if (file == 0) begin
      fail($sformatf("cannot write %s/plan.txt", dir));
      return;
    end
    if (accuracy_run)
      $fwrite(file, "mode %s\nseed %0d\nbackoff %.3f\nsnr %.1f\ndoppler %.1f\nantennas %0d\n", mode, seed, backoff_db,
              ACCURACY_SNR_DB, ACCURACY_DOPPLER_HZ, NA);
    else
      $fwrite(file, "mode %s\nseed %0d\nantennas %0d\n", mode, seed, NA);
    for (int c = 0; c < NC; c++) begin
      $fwrite(file, "carrier %0d %0d %0d %0d\n", c, cell_id_of[c], first_sf[c], seed * 2 + c);
      for (int s = 1; s < plan[c].size(); s++) begin
        plan_t p = plan[c][s];
        int groups = mqr_tx_dpi_groups(tx[c], s);
        $fwrite(file, "subframe %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", c, s, mqr_tx_dpi_sf(tx[c], s),
                p.ports, p.cfi, p.scheme, p.layers, p.pmi, p.mod0, p.mod1, p.pa, p.pb, groups);
        for (int i = 0; i < groups; i++) begin
          if (mqr_tx_dpi_group(tx[c], s, i, sym, sc, layers, bits, nbits) != 0)
            fail($sformatf("carrier %0d subframe %0d: record %0d missing", c, s, i));
          $fwrite(file, "%0d %0d %0d %0d %0d\n", sym, sc, layers, bits, nbits);
        end
      end
    end
    $fclose(file);
  endtask

  // modes: sfbc2, sfbc4, mmse2 (closed loop, two ports) and mmse4 (open loop, four ports)
  task automatic test_accuracy();
    string mode = "sfbc2";
    string dir = ".";
    real backoff_db = 12.0;
    int subframes = 6;
    int value;
    sm_entry_t e;
    void'($value$plusargs("acc_mode=%s", mode));
    void'($value$plusargs("acc_dir=%s", dir));
    void'($value$plusargs("acc_backoff=%f", backoff_db));
    void'($value$plusargs("acc_subframes=%d", subframes));
    case (mode)
      "sfbc2": e = sm(2, 1, 1, 0, 1, 0);
      "sfbc4": e = sm(4, 1, 1, 0, 1, 0);
      "mmse2": e = sm(2, 2, 2, 0, 1, 1);
      "mmse4": e = sm(4, 3, 4, 0, 1, 1);
      default: begin
        fail($sformatf("no accuracy mode %s", mode));
        return;
      end
    endcase
    if (subframes > 9) fail($sformatf("%0d subframes, at most 9 so that subframe numbers stay apart", subframes));
    // the SINR is measured instead of the signs
    check_signs_default = 0;
    for (int c = 0; c < NC; c++) begin
      plan[c].push_back(idle_plan(e.ports));
      for (int s = 0; s < subframes; s++) begin
        plan[c].push_back(sm_plan(e, all_rbs()));
        plan[c][s + 1].check_signs = 0;
      end
    end
    for (int c = 0; c < NC; c++) begin
      open_transmitter(c, 61 + 7 * c, 3, CHANNEL_MULTIPATH, ACCURACY_DOPPLER_HZ, 300.0 - 200.0 * c, 0.0,
                       ACCURACY_SNR_DB);
      mqr_tx_dpi_channel(tx[c], CHANNEL_MULTIPATH, ACCURACY_DOPPLER_HZ, 300.0 - 200.0 * c, 0.0, ACCURACY_SNR_DB,
                         backoff_db);
    end
    if (!acc_open(dir)) return;
    initialize();
    for (int c = 0; c < NC; c++) begin
      automatic int cc = c;
      fork
        traffic(cc, plan[cc].size() - 1);
        watch_lanes(cc, 1, plan[cc].size() - 1);
      join_none
    end
    wait fork;
    acc_dump = 0;
    for (int c = 0; c < NC; c++) begin
      check_counters(c, 0, 0, 0, 0);
      check_lanes(c, 1, "after the run");
      read_counter(c, 'h06C, value);
      $display("accuracy: carrier %0d: FFT_SAT %0d", c, value);
    end
    acc_close();
    acc_write_plan(dir, mode, backoff_db);
  endtask
