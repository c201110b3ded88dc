  // the half-band chain of the search carrier across drains and switches of
  // SEARCH_CFG's carrier, with no search running. The chain's bound checker
  // holds every output time whole, and the monitor compares every srch beat
  // with the model

  // nothing is received, so only the front end's monitor sees transactions
  function automatic void front_end_monitor_only();
`ifdef MQR_MONITORS
    for (int u = 0; u < $size(dut.u_rx.u_monitors.enabled); u++)
      if (dut.u_rx.u_monitors.unit_name[u] != "frontend") dut.u_rx.u_monitors.enabled[u] = 0;
    $display("no reception: the unit monitors behind the front end are off and not checked");
`else
    fail("the srch beats are compared in the monitors, which need MQR_MONITORS");
`endif
  endfunction

  // cycles of one output period of the chain at 20 MHz, and a time after the
  // enable by which it has given eleven output times
  localparam int SRCH_PERIOD = 160;
  localparam int SRCH_SETTLED = 1920;

  // drains of carrier 0 from first to last cycles after its input enable, one
  // a round, each enable one cycle after a sample is drawn so that the sweep
  // meets every cycle of the chain's output times
  task automatic test_srch_drain_sweep(int first, int last);
    int c = 0;
    int value;
    for (int n = 0; n < NC; n++)
      for (int s = 0; s < 4; s++) begin
        // traffic on every RB, with no descriptor
        plan[n].push_back(sf_plan(2, 1, 1, all_rbs()));
        plan[n][s].push = 0;
      end
    for (int n = 0; n < NC; n++) open_transmitter(n, 19 + 7 * n, 2, CHANNEL_MULTIPATH, 5.0, 300.0, 0.0, 40.0);
    for (int n = 0; n < NC; n++) drv_allow_stall(n, 1);
    front_end_monitor_only();
    for (int n = 0; n < NC; n++) reg_write(carrier_base(n) + REG_GAIN, gain_word);
    reg_read(REG_SEARCH_CFG, value);
    if (value[0] != c) fail($sformatf("SEARCH_CFG 0x%08x, expected carrier %0d after reset", value, c));
    for (int delay = first; delay <= last; delay++) begin
      longint enable_cycle;
      longint drain_cycle;
      longint position;
      longint issued;
      int resp;
      int status;
      direct_begin();
      position = drv_position(c);
      while (drv_position(c) == position) @(posedge clk);
      issued = cycle;
      direct_write_word(carrier_base(c) + REG_CTRL, 1, resp, enable_cycle);
      if (resp != RESP_OKAY) fail($sformatf("input enable answered %0d", resp));
      // both writes take as long from their start to their response
      while (cycle < enable_cycle + delay - (enable_cycle - issued)) @(posedge clk);
      direct_write_word(carrier_base(c) + REG_CTRL, 0, resp, drain_cycle);
      if (resp != RESP_OKAY) fail($sformatf("drain answered %0d", resp));
      direct_end();
      if (drain_cycle - enable_cycle != delay)
        fail($sformatf("drain %0d cycles after the enable, meant %0d", drain_cycle - enable_cycle, delay));
      wait_idle(c, 50, $sformatf("after the drain %0d cycles after the enable", delay), status);
      void'(decoder.flush(c));
    end
    $display("drains from %0d to %0d cycles after the input enable done at cycle %0d", first, last, cycle);

    // drains over one output period of a chain that has run for eleven, each
    // followed by the input enable as soon as the carrier is idle, a few
    // cycles later, while the chain's flush may still run
    begin
      longint enable_cycle;
      longint idle_cycle;
      longint issued;
      longint latency;
      int resp;
      int epoch;
      reg_read(carrier_base(c) + REG_STATUS, value);
      epoch = value[1];
      // a PSS search runs through these drains, as software may leave it
      reg_write(REG_SEARCH_CFG, c | (1 << 8) | (search_threshold << 16));
      reg_write(REG_SEARCH_CTRL, 1);
      direct_begin();
      issued = cycle;
      direct_write_word(carrier_base(c) + REG_CTRL, 1, resp, enable_cycle);
      if (resp != RESP_OKAY) fail($sformatf("input enable answered %0d", resp));
      latency = enable_cycle - issued;
      for (int delay = SRCH_SETTLED; delay < SRCH_SETTLED + SRCH_PERIOD; delay++) begin
        longint drain_cycle;
        while (cycle < enable_cycle + delay - latency) @(posedge clk);
        direct_drain(c, drain_cycle);
        if (drain_cycle - enable_cycle != delay)
          fail($sformatf("drain %0d cycles after the enable, meant %0d", drain_cycle - enable_cycle, delay));
        epoch = !epoch;
        enable_after_drain(c, epoch, enable_cycle, idle_cycle);
        void'(decoder.flush(c));
      end
      direct_end();
      reg_write(REG_SEARCH_CTRL, 2);
    end
    $display("drains from %0d to %0d cycles after the input enable, each enable right after IDLE, done at cycle %0d",
             SRCH_SETTLED, SRCH_SETTLED + SRCH_PERIOD - 1, cycle);
  endtask

  // both carriers at the nominal rate, and the search carrier switched
  // every 150 to 290 cycles
  task automatic test_srch_switch(int writes);
    longint base_index;
    for (int n = 0; n < NC; n++)
      for (int s = 0; s < 4; s++) begin
        // traffic on every RB, with no descriptor
        plan[n].push_back(sf_plan(2, 1, 1, all_rbs()));
        plan[n][s].push = 0;
      end
    for (int n = 0; n < NC; n++) open_transmitter(n, 23 + 7 * n, 5, CHANNEL_MULTIPATH, 5.0, 300.0, 0.0, 40.0);
    front_end_monitor_only();
    initialize();
    for (int n = 0; n < NC; n++) begin
      reg_write(carrier_base(n) + REG_GAIN, gain_word);
      enable_input(n, base_index);
    end
    for (int w = 0; w < writes; w++) begin
      wait_cycles(150 + $urandom_range(140));
      reg_write(REG_SEARCH_CFG, ((w + 1) % NC) | (4 << 8));
    end
    wait_cycles(2000);
    for (int n = 0; n < NC; n++) check_lanes(n, 1, "after the switches");
    $display("%0d writes of SEARCH_CFG done at cycle %0d", writes, cycle);
  endtask
