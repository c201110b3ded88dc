  // headroom of the FFT and of the stages after it, and the search at a low input level

  localparam int HEADROOM_CELL = 400;
  localparam int HEADROOM_RB = 60;

  // levels of the multipath test, the first one placing its CRS symbols about 0.2 dB below the top of the FFT window
  localparam real HEADROOM_TOP_DB = 0.70;
  localparam real HEADROOM_STEP_DB = 2.0;
  localparam int HEADROOM_LEVELS = 3;
  localparam real HEADROOM_TOP_SPAN_DB = 0.5;

  // the search: an input backoff that gives about 799 rms per component
  localparam real SEARCH_LEVEL_BACKOFF_DB = 22.6;
  localparam int SEARCH_LEVEL_CELL = 226;
  localparam int SEARCH_LEVEL_SUBFRAMES = 90;

  // the transmitter's samples must fit 16 bits, or the receiver is not to blame for what follows
  function automatic void check_input_clips(int c);
    longint clipped;
    real rms;
    int peak;
    mqr_tx_dpi_output_stats(tx[c], clipped, rms, peak);
    $display("carrier %0d input: %.1f rms per component, peak %0d, %0d components clipped at 16 bits", c, rms, peak,
             clipped);
    if (clipped != 0) fail($sformatf("carrier %0d: the transmitter clipped %0d components at 16 bits", c, clipped));
  endfunction

  function automatic bit [99:0] random_rb_count(int count);
    bit [99:0] rb = '0;
    int placed = 0;
    while (placed < count) begin
      int n = $urandom_range(99);
      if (!rb[n]) begin
        rb[n] = 1;
        placed++;
      end
    end
    return rb;
  endfunction

  function automatic plan_t sfbc4_plan(bit [99:0] rb, int pa, int cfi, int nsym);
    plan_t p = sf_plan(4, 1, 3, rb);
    p.pa = pa;
    p.pb = 0;
    p.cfi = cfi;
    p.nsym = nsym;
    return p;
  endfunction

  // four-port SFBC of 256QAM on a noiseless flat channel, a few RBs with P_B 0 at and above P_A 0 dB
  task automatic test_headroom_sfbc4();
    bit [99:0] single = '0;
    string pa_name[8] = '{"-6", "-4.77", "-3", "-1.77", "0", "+1", "+2", "+3"};
    single[HEADROOM_RB] = 1;
    plan[0].push_back(idle_plan(4));
    plan[0].push_back(sfbc4_plan(random_rb_count(34), 4, 2, 14));
    plan[0].push_back(sfbc4_plan(single, 4, 3, 10));
    plan[0].push_back(sfbc4_plan(random_rb_count(34), 3, 2, 14));
    plan[0].push_back(sfbc4_plan(single, 6, 3, 14));
    for (int seq = 1; seq < plan[0].size(); seq++) begin
      plan_t p = plan[0][seq];
      int count = 0;
      for (int n = 0; n < 100; n++) count += p.rb[n];
      flat_label[seq] = $sformatf("subframe %0d, %0d RB%s, P_A %s dB, P_B 0, CFI %0d, NSYM %0d", seq, count,
                                  count == 1 ? "" : "s", pa_name[p.pa], p.cfi, p.nsym);
    end
    check_points = 1;
    open_transmitter(0, HEADROOM_CELL, 9, CHANNEL_FLAT, 0.0, 0.0, 0.0, NO_NOISE);
    // a second carrier streams with its input disabled
    if (NC > 1) begin
      plan[1].push_back(idle_plan(4));
      open_transmitter(1, HEADROOM_CELL + 7, 9, CHANNEL_FLAT, 0.0, 0.0, 0.0, NO_NOISE);
    end
    initialize();
    traffic(0, plan[0].size() - 1);
    check_counters(0, 0, 0, 0, 0);
    check_input_clips(0);
    report_fft_sat(0);
  endtask

  task automatic report_fft_sat(int c);
    int value;
    read_counter(c, REG_FFT_SAT, value);
    $display("carrier %0d: FFT_SAT %0d", c, value);
  endtask

  // one port at P_A -6 dB and P_B 3 over five equal paths, at three places in the FFT window
  task automatic test_headroom_multipath();
    int value;
    plan[0].push_back(idle_plan(1));
    for (int level = 0; level < HEADROOM_LEVELS; level++) begin
      int seq = plan[0].size();
      plan_t p = sf_plan(1, 0, 2, all_rbs());
      p.pa = 0;
      p.pb = 3;
      p.level_db = HEADROOM_TOP_DB - HEADROOM_STEP_DB * level;
      plan[0].push_back(p);
      control_level[seq] = p.level_db;
      flat_label[seq] = $sformatf("subframe %0d, level %.2f dB", seq, p.level_db);
    end
    check_points = 1;
    points_judged = 0;
    control_watch = 1;
    open_transmitter(0, CONTROL_CELL, 1, CHANNEL_EQUAL_PATHS, 0.0, 0.0, 0.0, NO_NOISE);
    initialize();
    read_counter(0, REG_FFT_SAT, value);
    traffic(0, plan[0].size() - 1);
    check_counters(0, 0, 0, 0, 0);
    check_input_clips(0);
    read_counter(0, REG_FFT_SAT, value);
    if (value != control_sat_pulses)
      fail($sformatf("FFT_SAT %0d, %0d saturated symbols seen on the bin stream", value, control_sat_pulses));
    report_headroom_multipath(value);
  endtask

  function automatic void report_headroom_multipath(int fft_sat_register);
    real top_limit = 30.0 - HEADROOM_TOP_SPAN_DB / (10.0 * $log10(2.0));
    real highest = 0.0;
`ifndef MQR_MONITORS
    fail("window positions, FFT_SAT and CRS estimates are read inside the receiver and were not checked");
`endif
    for (int seq = 1; seq < plan[0].size(); seq++) begin
      for (int sym = 0; sym < 14; sym++) begin
        string line = "";
        for (int a = 0; a < NA; a++) begin
          real position = control_position[seq][sym][a];
          if (!control_seen[seq][sym][a]) fail($sformatf("subframe %0d symbol %0d antenna %0d never seen", seq, sym, a));
          line = {line, $sformatf(" %.2f", (30.0 - position) * 10.0 * $log10(2.0))};
          // the first level must reach the top of the window
          if (seq == 1 && (sym == 4 || sym == 7 || sym == 11) && position > highest) highest = position;
        end
        $display("headroom: %s, symbol %0d: below the top of the window by%s dB, FFT_SAT %0d, saturated CRS estimates %0d of %0d",
                 flat_label[seq], sym, line, control_fft_sat[seq][sym], control_crs_sat[seq][sym],
                 control_crs_count[seq][sym]);
      end
    end
    if (highest < top_limit || highest >= 30.0)
      fail($sformatf("the CRS symbols of the first level reach %.2f dB below the top of the window, expected 0 to %.1f",
                     (30.0 - highest) * 10.0 * $log10(2.0), HEADROOM_TOP_SPAN_DB));
    foreach (flat_symbol_worst[key])
      $display("headroom: %s, symbol %0d: equalized points up to %.3f LSB from the transmitted points",
               flat_label[key / 16], key % 16, flat_symbol_worst[key]);
    $display("headroom: FFT_SAT %0d, saturated symbols on the bin stream %0d", fft_sat_register, control_sat_pulses);
  endfunction

  // a search alone on the stream; the result must name the cell at the transmitter's frame timing
  task automatic search_level_once(string label, longint base_index, int expect_cell);
    int result, frame_time, expected_time, error_ts, info, time_ts;
    bit done = 0;
    longint start = cycle;
    reg_write(REG_SEARCH_CFG, 0 | (1 << 8) | (255 << 16));
    reg_write(REG_SEARCH_CTRL, 1);
    fork
      begin
        @(search_done);
        done = 1;
      end
    join_none
    while (!done && cycle - start < 80 * SUBFRAME_CYCLES) wait_cycles(1000);
    if (!done) begin
      reg_read(REG_SEARCH_STATUS, info);
      fail($sformatf("%s: search never finished, SEARCH_STATUS 0x%08x", label, info));
      for (int i = 0; i < 8; i++) begin
        reg_read(REG_CAND_INFO + 16 * i, info);
        reg_read(REG_CAND_TIME + 16 * i, time_ts);
        $display("%s: candidate %0d: info 0x%08x time %0d", label, i, info, time_ts);
      end
      return;
    end
    for (int i = 0; i < 8; i++) begin
      reg_read(REG_CAND_INFO + 16 * i, info);
      reg_read(REG_CAND_TIME + 16 * i, time_ts);
      if (info[0]) $display("%s: candidate %0d: root %0d fhyp %0d time %0d", label, i, info[5:4], info[9:8], time_ts);
      if (i == 0 && (!info[0] || info[5:4] != expect_cell % 3))
        fail($sformatf("%s: first candidate 0x%08x, expected root %0d", label, info, expect_cell % 3));
    end
    reg_read(REG_SSS_RESULT, result);
    reg_read(REG_SSS_TIME, frame_time);
    reg_read(REG_SSS_METRIC, info);
    expected_time = frame_offset_of(0, base_index);
    error_ts = frame_time - expected_time;
    if (error_ts > FRAME_TS / 2) error_ts -= FRAME_TS;
    if (error_ts < -FRAME_TS / 2) error_ts += FRAME_TS;
    $display("%s: SSS_RESULT 0x%08x, cell %0d, frame time %0d, expected %0d, metric %0d, %0d cycles", label, result,
             result[24:16], frame_time, expected_time, info, cycle - start);
    if (!result[0]) fail($sformatf("%s: search found no cell", label));
    else if (result[24:16] != expect_cell) fail($sformatf("%s: search found cell %0d, expected %0d", label,
                                                          result[24:16], expect_cell));
    if (result[1]) fail($sformatf("%s: search reported extended CP", label));
    if (error_ts > 16 || error_ts < -16)
      fail($sformatf("%s: frame time %0d, expected %0d (error %0d Ts)", label, frame_time, expected_time, error_ts));
  endtask

  // noiseless flat channel, four ports, random allocations at P_A up to 0 dB, and no reception
  task automatic test_search_level(int gain);
    longint base_index;
    int compared;
    for (int s = 0; s < SEARCH_LEVEL_SUBFRAMES; s++) begin
      int scheme = 1 + s % 3;
      plan_t p = sf_plan(4, scheme, $urandom_range(3), random_rbs());
      p.layers = scheme == 1 ? 1 : (scheme == 3 ? 2 : 1 + $urandom_range(1));
      if (scheme == 2) p.pmi = $urandom_range(15);
      if (p.layers > 1) p.mod1 = $urandom_range(3);
      p.pa = $urandom_range(4);
      p.pb = $urandom_range(3);
      p.push = 0;
      plan[0].push_back(p);
    end
    open_transmitter(0, SEARCH_LEVEL_CELL, 3, CHANNEL_FLAT, 0.0, 0.0, 0.0, NO_NOISE);
    mqr_tx_dpi_channel(tx[0], CHANNEL_FLAT, 0.0, 0.0, 0.0, NO_NOISE, SEARCH_LEVEL_BACKOFF_DB);
    initialize();
    reg_write(carrier_base(0) + REG_DC_SHIFT, dc_shift);
    reg_write(carrier_base(0) + REG_GAIN, gain);
    enable_input(0, base_index);
    search_level_once($sformatf("search at GAIN %0d", gain), base_index, SEARCH_LEVEL_CELL);
    check_input_clips(0);
    compared = mqr_monitors_pkg::sss_compared;
    if (mqr_monitors_pkg::sss_monitor_on && compared != 1)
      fail($sformatf("%0d SSS results compared with the model, expected 1", compared));
    check_lanes(0, 1, "after the search");
  endtask
