  // twelve RBs around DC, so the drift between a data symbol and its CRS
  // symbol turns no subcarrier by more than about 0.12 rad at 80 ppm
  function automatic bit [99:0] central_rbs();
    bit [99:0] rb = '0;
    for (int i = 44; i < 56; i++) rb[i] = 1;
    return rb;
  endfunction

  // A sample clock 80 ppm off drifts by one sample every 12,500 samples, and
  // LOOP_GAIN 0xF062 gives the timing loop a proportional shift of 0 and no
  // integral term, so the window slips at the first update after each whole
  // sample of drift. From the reference update in symbol 0 of the subframe
  // after the acquisition subframe the first four
  // slips then come from the updates of symbols 7, 0, 4 and 11 and land on
  // symbols 10, 3, 7 and 0. Each whole sample is reached at least 18/256
  // sample of drift away from the nearest update.
  task automatic test_slip_landing(real drift_ppm);
    longint base_index;
    int first_seq;
    int last_seq = 4;
    int value;
    int slips;
    real drift;
    plan[0].push_back(idle_plan(2));
    for (int seq = 1; seq <= last_seq; seq++) plan[0].push_back(sf_plan(2, 1, (seq - 1) % 2, central_rbs()));
    open_transmitter(0, 150, 1, CHANNEL_FLAT, 0.0, 300.0, drift_ppm, 40.0);
    loop_gain = 'hF062;
    initialize();
    configure_carrier(0, cell_id_of[0]);
    bring_up(0, base_index);
    first_seq = next_seq(0);
    if (first_seq != 1) fail($sformatf("reception would start at subframe %0d, expected 1", first_seq));
    fork
      watch_lanes(0, first_seq, last_seq);
    join_none
    receive(0, first_seq, last_seq);
    wait_position(0, longint'(last_seq + 1) * spsf);
    wait_drained(0, 2 * SUBFRAME_CYCLES);
    wait fork;

    // one slip per whole sample of drift since the loop's reference
    slips = model_slips(0);
    drift = -loop_drift(drift_ppm, first_seq, last_seq);
    read_counter(0, REG_TRK_SLIPS, value);
    $display("window slips %0d (sum %0d), drift %.2f samples", value, slips, drift);
    if (model_updates(0) == 0) fail("no loop update of the model");
    if (value != model_slip_events(0))
      fail($sformatf("TRK_SLIPS %0d, the model made %0d slips", value, model_slip_events(0)));
    if (real'(slips) < drift - 1.0 || real'(slips) > drift + 1.0)
      fail($sformatf("window slips sum to %0d for a drift of %.2f samples", slips, drift));
    check_carrier(0, "after the run");
  endtask

  // Drain in the middle of a subframe with an empty allocation, after every
  // LLR of the subframe before has left, so that the carrier is receiving and
  // nothing of it is in flight on the output.
  task automatic test_drain_quiet();
    longint base_index;
    int first_seq;
    int last_seq = 5;
    int value;
    int epoch;
    plan[0].push_back(idle_plan(2));
    plan[0].push_back(sf_plan(2, 1, 0, all_rbs()));
    plan[0].push_back(sf_plan(2, 1, 0, '0));
    plan[0].push_back(sf_plan(2, 1, 0, '0));
    plan[0].push_back(sf_plan(2, 1, 1, all_rbs()));
    plan[0].push_back(sf_plan(2, 1, 3, random_rbs()));
    standard_transmitters(33, 5);
    initialize();
    configure_carrier(0, cell_id_of[0]);
    bring_up(0, base_index);
    first_seq = next_seq(0);
    if (first_seq != 1) fail($sformatf("reception would start at subframe %0d, expected 1", first_seq));
    receive(0, first_seq, 3);
    check_lanes(0, 1, "before the drain");

    // state at the drain
    wait_drained(0, SUBFRAME_CYCLES);
    wait_position(0, 2 * longint'(spsf) + spsf * 6 / 10);
    reg_read(carrier_base(0) + REG_STATUS, value);
    epoch = value[1];
    if (value[6:4] != 1 || value[11:8] == 0)
      fail($sformatf("STATUS 0x%08x before the drain, expected one queued descriptor and a busy context", value));
    if (m_axis_llr_tvalid !== 1'b0) fail("LLR output busy before the drain");
    drv_allow_stall(0, 1);
    reg_write(carrier_base(0) + REG_CTRL, 0);
    $display("drain written at cycle %0d in subframe %0d", cycle, drv_position(0) / spsf);

    // epoch, queue and idle
    reg_read(carrier_base(0) + REG_CTRL, value);
    if (value != 0) fail($sformatf("CTRL 0x%08x after the drain, expected 0", value));
    reg_read(carrier_base(0) + REG_STATUS, value);
    if (value[1] == epoch) fail($sformatf("EPOCH not toggled by the drain, STATUS 0x%08x", value));
    if (value[6:4] != 0) fail($sformatf("queue not emptied by the drain, STATUS 0x%08x", value));
    wait_idle(0, 500, "after the drain", value);
    if (value[11:8] != 0) fail($sformatf("contexts still in use when idle, STATUS 0x%08x", value));
    check_lanes(0, 0, "after the drain");
    wait_cycles(1000);
    if (irq_events[irq_carrier_bit(0, IRQ_IDLE)] == 0) fail("IDLE interrupt not raised by the drain");

    // reception again
    bring_up(0, base_index);
    first_seq = next_seq(0);
    if (first_seq > 4) fail($sformatf("reception would start again at subframe %0d, after the plan's", first_seq));
    else begin
      fork
        watch_lanes(0, first_seq, last_seq);
      join_none
      receive(0, first_seq, last_seq);
      wait_position(0, longint'(last_seq + 1) * spsf);
      wait_drained(0, 2 * SUBFRAME_CYCLES);
      wait fork;
    end
    check_carrier(0, "after the restart");
  endtask

  // open loop on four ports with three layers, 16QAM on either codeword
  task automatic test_mmse_ol_three_layers();
    sm_entry_t list[$];
    list = {sm(4, 3, 3, 0, 1, 0), sm(4, 3, 3, 0, 0, 1)};
    sm_plans(list, 0);
    sm_run(CHANNEL_UNITARY, MMSE_SNR_DB, 212, 4);
  endtask

  task automatic run_cover2(string name);
    case (name)
      "slip_later": test_slip_landing(-80.0);
      "slip_earlier": test_slip_landing(80.0);
      "drain_quiet": test_drain_quiet();
      "large_mmse_ol3": begin
        if (MAX_LAYERS < 3) fail("large_mmse_ol3 runs on the large build only");
        else test_mmse_ol_three_layers();
      end
      default: fail($sformatf("no test named %s", name));
    endcase
  endtask
