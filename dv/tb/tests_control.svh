  // control region of CRS and PCFICH alone

  // levels above the flat tests' that put symbol 0, with 216 used REs on one port and 416 on two,
  // 0.1 dB below the top of the FFT window
  localparam real CONTROL_TOP_1PORT_DB = 4.30;
  localparam real CONTROL_TOP_2PORT_DB = 1.45;
  localparam real CONTROL_TOP_SPAN_DB = 0.5;
  localparam int CONTROL_CELL = 150;
  localparam int CONTROL_SUBFRAMES = 4;
  // the largest least-squares estimate of the CRS estimator
  localparam longint EST_MAX = (longint'(1) << (`MQR_EST_W - 1)) - 1;

  bit control_watch = 0;
  int control_first_top;
  real control_level[16];

  // per subframe, symbol and antenna
  longint control_power[16][16][4];
  int control_peak[16][16][4];
  int control_nsize[16][16];
  real control_position[16][16][4];
  bit control_seen[16][16][4];
  int control_fft_sat[16][16];
  int control_crs_sat[16][16];
  int control_crs_count[16][16];
  int control_sat_pulses = 0;

  longint control_bits_standard[4];
  longint control_errors_standard[4];
  bit control_split_taken = 0;

  function automatic int control_seq(int sf);
    return (sf - first_sf[0] + 10) % 10;
  endfunction

  function automatic int bit_length(longint value);
    int length = 0;
    while (value > 0) begin
      value = value >> 1;
      length++;
    end
    return length;
  endfunction

  // mean bin power over all N bins, log2, by the FFT section (Scan and normalization, occupancy term 0),
  // in steps of the former 20-bit bin word, whose window is 28 to 30
  function automatic real window_position(longint power, int peak, int nsize);
    int n = nsize + 7;
    int half_stages = n / 2;
    int size_constant = nsize == 0 ? 46 : (nsize < 3 ? 48 : 50);
    int shift = (size_constant - bit_length(power)) >>> 1;
    if (shift < 0) shift = 0;
    if (26 - bit_length(peak) < shift) shift = 26 - bit_length(peak);
    if ((size_constant - 6) >>> 1 < shift) shift = (size_constant - 6) >>> 1;
    if (power == 0) return -1000.0;
    return $ln(real'(power)) / $ln(2.0) + 2 * shift - 2 * half_stages - 10;
  endfunction

`ifdef MQR_MONITORS
  `include "mqr_model_dpi.svh"

  always @(posedge clk) begin
    logic [`MQR_TAG_W-1:0] tag;
    int seq, sym, ant;
    if (control_watch && rst_n) begin
      // power and peak of every windowed symbol
      if (dut.u_rx.td_valid && dut.u_rx.td_ready && !dut.u_rx.td_eos) begin
        int i_part, q_part, u_i, u_q;
        tag = dut.u_rx.td_tag;
        seq = control_seq(int'(`MQR_TAG_SF(tag)));
        sym = int'(`MQR_TAG_SYM(tag));
        ant = int'(`MQR_TAG_ANT(tag));
        i_part = int'($signed(dut.u_rx.td_data[`MQR_COND_W-1:0]));
        q_part = int'($signed(dut.u_rx.td_data[`MQR_COND_W+:`MQR_COND_W]));
        u_i = i_part >= 0 ? i_part : -i_part - 1;
        u_q = q_part >= 0 ? q_part : -q_part - 1;
        if (dut.u_rx.td_first) begin
          control_power[seq][sym][ant] = 0;
          control_peak[seq][sym][ant] = 0;
          control_nsize[seq][sym] = int'(`MQR_TAG_NSIZE(tag));
        end
        control_power[seq][sym][ant] += longint'(i_part) * i_part + longint'(q_part) * q_part;
        if (u_i > control_peak[seq][sym][ant]) control_peak[seq][sym][ant] = u_i;
        if (u_q > control_peak[seq][sym][ant]) control_peak[seq][sym][ant] = u_q;
        if (dut.u_rx.td_last) begin
          control_position[seq][sym][ant] = window_position(control_power[seq][sym][ant],
                                                            control_peak[seq][sym][ant], control_nsize[seq][sym]);
          control_seen[seq][sym][ant] = 1;
        end
      end

      // saturated symbols at their last bin
      if (dut.u_rx.bin_valid && dut.u_rx.bin_last && !dut.u_rx.bin_eos && dut.u_rx.fft_sat[0]) begin
        tag = dut.u_rx.bin_tag;
        seq = control_seq(int'(`MQR_TAG_SF(tag)));
        control_fft_sat[seq][int'(`MQR_TAG_SYM(tag))]++;
        control_sat_pulses++;
      end

      // the estimator's least-squares products before saturation, the reference symbol from the model
      if (dut.u_rx.crs_valid) begin
        int a, minus_b, x, y;
        longint product_i, product_q;
        tag = dut.u_rx.crs_tag;
        seq = control_seq(int'(`MQR_TAG_SF(tag)));
        sym = int'(`MQR_TAG_SYM(tag));
        mqr_dpi_crs_ls(CONTROL_CELL, 0, int'(`MQR_TAG_SF(tag)), sym, 100, int'(dut.u_rx.crs_idx), 1, 0, a, minus_b);
        x = int'($signed(dut.u_rx.crs_data[`MQR_EST_W-1:0]));
        y = int'($signed(dut.u_rx.crs_data[`MQR_EST_W+:`MQR_EST_W]));
        product_i = longint'(x) * a - longint'(y) * minus_b;
        product_q = longint'(y) * a + longint'(x) * minus_b;
        control_crs_count[seq][sym]++;
        if (product_i > EST_MAX || product_i < -EST_MAX - 1 || product_q > EST_MAX || product_q < -EST_MAX - 1)
          control_crs_sat[seq][sym]++;
      end
    end
  end
`endif

  // sign errors of the flat tests' level, taken when its last subframe has all its LLRs
  always @(posedge clk)
    if (control_watch && !control_split_taken && decoder.completed[0].size() == CONTROL_SUBFRAMES) begin
      control_split_taken = 1;
      for (int m = 0; m < 4; m++) begin
        control_bits_standard[m] = decoder.bits_checked[m];
        control_errors_standard[m] = decoder.bit_errors[m];
      end
    end

  task automatic test_sparse_control();
    int ports_of[CONTROL_SUBFRAMES] = '{2, 1, 2, 1};
    int modulation_of[CONTROL_SUBFRAMES] = '{3, 3, 1, 2};
    string modulation_name[4] = '{"QPSK", "16QAM", "64QAM", "256QAM"};
    int value;
    plan[0].push_back(idle_plan(2));
    for (int level = 0; level < 2; level++) begin
      if (level == 1) control_first_top = plan[0].size();
      for (int i = 0; i < CONTROL_SUBFRAMES; i++) begin
        int seq = plan[0].size();
        int ports = ports_of[i];
        plan_t p = sf_plan(ports, ports == 1 ? 0 : 1, modulation_of[i], all_rbs());
        p.cfi = 3;
        p.sparse_control = 1;
        p.level_db = level == 0 ? 0.0 : (ports == 1 ? CONTROL_TOP_1PORT_DB : CONTROL_TOP_2PORT_DB);
        plan[0].push_back(p);
        control_level[seq] = p.level_db;
        flat_label[seq] = $sformatf("subframe %0d, %0d port%s, %s, %s level", seq, ports, ports == 1 ? "" : "s",
                                    modulation_name[modulation_of[i]], level == 0 ? "flat tests'" : "top");
      end
    end
    check_points = 1;
    control_watch = 1;
    open_transmitter(0, CONTROL_CELL, 1, CHANNEL_FLAT, 0.0, 0.0, 0.0, NO_NOISE);
    initialize();
    read_counter(0, REG_FFT_SAT, value);
    traffic(0, plan[0].size() - 1);
    check_counters(0, 0, 0, 0, 0);
    read_counter(0, REG_FFT_SAT, value);
    if (value != control_sat_pulses)
      fail($sformatf("FFT_SAT %0d, %0d saturated symbols seen on the bin stream", value, control_sat_pulses));
    report_sparse_control(value);
  endtask

  function automatic void report_sparse_control(int fft_sat_register);
    real top_limit = 30.0 - CONTROL_TOP_SPAN_DB / (10.0 * $log10(2.0));
`ifndef MQR_MONITORS
    fail("window positions, FFT_SAT and CRS estimates are read inside the receiver and were not checked");
`endif
    for (int seq = 1; seq < plan[0].size(); seq++) begin
      string line = "";
      bit top = seq >= control_first_top;
      for (int a = 0; a < NA; a++) begin
        real position = control_position[seq][0][a];
        line = {line, $sformatf(" %.2f", (30.0 - position) * 10.0 * $log10(2.0))};
        if (!control_seen[seq][0][a]) fail($sformatf("subframe %0d antenna %0d: symbol 0 never seen", seq, a));
        else if (top && (position < top_limit || position >= 30.0))
          fail($sformatf("subframe %0d antenna %0d: symbol 0 %.2f dB below the top of the window, expected 0 to %.1f",
                         seq, a, (30.0 - position) * 10.0 * $log10(2.0), CONTROL_TOP_SPAN_DB));
      end
      $display("sparse control: %s, level %.2f dB: symbol 0 below the top of the window by%s dB", flat_label[seq],
               control_level[seq], line);
      line = "";
      for (int sym = 0; sym < 14; sym++) line = {line, $sformatf(" %0d", control_fft_sat[seq][sym])};
      $display("sparse control: %s: FFT_SAT by symbol%s", flat_label[seq], line);
      line = "";
      for (int sym = 0; sym < 14; sym++)
        if (control_crs_count[seq][sym] != 0)
          line = {line, $sformatf(" symbol %0d %0d of %0d,", sym, control_crs_sat[seq][sym],
                                  control_crs_count[seq][sym])};
      $display("sparse control: %s: saturated CRS estimates:%s", flat_label[seq], line);
    end
    foreach (flat_symbol_worst[key])
      if (flat_symbol_worst[key] > 1.0)
        $display("sparse control: %s, symbol %0d: equalized points up to %.3f LSB off", flat_label[key / 16], key % 16,
                 flat_symbol_worst[key]);
    $display("sparse control: FFT_SAT %0d, saturated symbols on the bin stream %0d", fft_sat_register,
             control_sat_pulses);
    if (!control_split_taken) fail("the subframes of the flat tests' level never completed");
    for (int m = 0; m < 4; m++) begin
      longint top_bits = decoder.bits_checked[m] - control_bits_standard[m];
      longint top_errors = decoder.bit_errors[m] - control_errors_standard[m];
      if (decoder.bits_checked[m] == 0) continue;
      $display("sparse control: modulation %0d: flat tests' level %0d sign errors in %0d bits (%e), top %0d in %0d (%e)",
               m, control_errors_standard[m], control_bits_standard[m],
               control_bits_standard[m] ? real'(control_errors_standard[m]) / control_bits_standard[m] : 0.0,
               top_errors, top_bits, top_bits ? real'(top_errors) / top_bits : 0.0);
    end
  endfunction
