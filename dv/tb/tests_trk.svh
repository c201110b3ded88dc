  // group heads back to back when reception starts and across two subframe
  // boundaries, so that a head reaches the walker right after it has moved
  // its window positions
  task automatic test_burst_boundary();
    plan[0].push_back(idle_plan(2));
    for (int m = 0; m < 4; m++) plan[0].push_back(sf_plan(2, 1, m, all_rbs()));
    standard_transmitters(1, 8);
    initialize();
    fork
      begin
`ifdef MQR_MONITORS
        wait (dut.u_rx.cfg_rx_en[0] === 1'b1);
`else
        fail("the start of reception is read inside the receiver, which needs MQR_MONITORS");
`endif
        drv_burst(0, 4);
        for (int s = 2; s <= 3; s++) begin
          wait_position(0, longint'(s) * spsf - 2);
          drv_burst(0, 4);
        end
      end
      watch_lanes(0, 1, plan[0].size() - 1);
      traffic(0, plan[0].size() - 1);
    join
    check_carrier(0, "after the run");
  endtask

  // frequency word error against an offset in Hz, in words, wrapped to 24 bits
  function automatic int freq_error_words(int word, real hz);
    return ((word - freq_word(hz)) <<< 8) >>> 8;
  endfunction

  // the acquisition subframe over a noiseless flat channel with a frequency
  // offset and the initial word at 0: the loops may take no statistics from
  // before the acquisition correction, so TRK_FREQ holds the initial word
  // until the correction and stays on the offset from then on, and no LLR
  // sign after the acquisition subframe is wrong. The tolerance covers the
  // angle error of the vectoring CORDIC, up to 10 units of 2^-16 turn on the
  // acquisition sum (2.3 Hz) and on a CRS statistic (0.5 Hz)
  localparam real ACQ_FREQ_TOLERANCE_HZ = 5.0;

  task automatic test_acq_freq(real cfo, int gains);
    int last_seq = 3;
    int readings = 0;
    int worst = 0;
    plan[0].push_back(idle_plan(1));
    for (int i = 1; i <= last_seq; i++) plan[0].push_back(sf_plan(1, 0, 1, all_rbs()));
    open_transmitter(0, 307, 4, CHANNEL_FLAT, 0.0, cfo, 0.0, NO_NOISE);
    freq_init_hz[0] = 0.0;
    loop_gain = gains;
    plan[0][1].check_signs = 0;
    initialize();
    fork
      traffic(0, last_seq);
      begin
        int word;
        int moved = 0;
        // the acquisition subframe runs on the initial word
        wait_position(0, longint'(spsf) + 4096);
        while (drv_position(0) < 2 * longint'(spsf) - 2048) begin
          reg_read(carrier_base(0) + REG_TRK_FREQ, word);
          if (word != 0 && moved++ == 0)
            fail($sformatf("TRK_FREQ 0x%06x at sample %0d of the acquisition subframe, expected 0", word & 'hFFFFFF,
                           drv_position(0) - spsf));
          wait_cycles(2000);
        end
        if (moved != 0) $display("TRK_FREQ off the initial word in %0d readings of the acquisition subframe", moved);
        // the correction lands at the close of its last window
        wait_position(0, 2 * longint'(spsf) + 64);
        while (drv_position(0) < longint'(last_seq + 1) * spsf) begin
          int error;
          reg_read(carrier_base(0) + REG_TRK_FREQ, word);
          error = freq_error_words(word, cfo);
          if (error < 0) error = -error;
          if (error > worst) worst = error;
          if (readings == 0)
            $display("TRK_FREQ after the acquisition: %.1f Hz, offset %.1f Hz", real'(freq_error_words(word, 0.0)) *
                     30.72e6 / 4294967296.0, cfo);
          readings++;
          wait_cycles(2000);
        end
      end
    join
    $display("TRK_FREQ: %0d readings from the correction on, worst %.2f Hz from the offset %.1f Hz", readings,
             real'(worst) * 30.72e6 / 4294967296.0, cfo);
    if (real'(worst) * 30.72e6 / 4294967296.0 > ACQ_FREQ_TOLERANCE_HZ)
      fail($sformatf("TRK_FREQ up to %.2f Hz from the offset %.1f Hz after the acquisition, limit %.1f Hz",
                     real'(worst) * 30.72e6 / 4294967296.0, cfo, ACQ_FREQ_TOLERANCE_HZ));
    check_counters(0, 0, 0, 0, 0);
  endtask

  // an offset near half the subcarrier spacing with the timing loop alone:
  // nothing drifts, so the window may slip at most once
  task automatic test_acq_timing(real cfo, int window_backoff);
    int last_seq = 4;
    int value;
    plan[0].push_back(idle_plan(1));
    for (int i = 1; i <= last_seq; i++) plan[0].push_back(sf_plan(1, 0, 1, all_rbs()));
    open_transmitter(0, 412, 7, CHANNEL_FLAT, 0.0, cfo, 0.0, NO_NOISE);
    freq_init_hz[0] = 0.0;
    loop_gain = 'h41FF;
    backoff = window_backoff;
    plan[0][1].check_signs = 0;
    initialize();
    traffic(0, last_seq);
    read_counter(0, REG_TRK_SLIPS, value);
    $display("window slips: %0d at an offset of %.1f Hz, backoff %0d", value, cfo, window_backoff);
    if (value > 1) fail($sformatf("%0d window slips with no drift at an offset of %.1f Hz, at most 1 allowed", value, cfo));
    check_counters(0, 0, 0, 0, 0);
  endtask
