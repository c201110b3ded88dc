  // sample-clock drift of 20 ppm with the carrier offset of the same
  // oscillator, on every carrier of the build

  int drift_subframes = 8;

  // the model's signed slip total of a carrier, which the tracking monitor
  // checks slip by slip against trk_slip
  function automatic int model_slips(int c);
`ifdef MQR_MONITORS
    return dut.u_rx.u_monitors.trk_model_slip_sum[c];
`else
    return 0;
`endif
  endfunction

  function automatic int model_slip_events(int c);
`ifdef MQR_MONITORS
    return dut.u_rx.u_monitors.trk_model_slip_events[c];
`else
    return -1;
`endif
  endfunction

  function automatic int model_updates(int c);
`ifdef MQR_MONITORS
    return dut.u_rx.u_monitors.trk_model_updates[c];
`else
    return 0;
`endif
  endfunction

  // a receiver clock slow by p ppm (positive drift in the transmitter) moves
  // the signal earlier by p ppm of its samples and raises the carrier by
  // p ppm of 675 MHz, 13.5 kHz at 20 ppm
  task automatic test_drift(real drift_ppm, int profile);
    real cfo = drift_ppm * 675.0;
    int settled_seq = 4;
    longint settled_position;
    int settled_slips[NC];
    void'($value$plusargs("drift_cfo=%f", cfo));
    for (int c = 0; c < NC; c++) begin
      plan[c].push_back(idle_plan(2));
      for (int i = 0; i < drift_subframes; i++) plan[c].push_back(sf_plan(2, 1, 1, all_rbs()));
      open_transmitter(c, 150 + 7 * c, 1, profile, 5.0, cfo - 200.0 * c, drift_ppm, 40.0);
    end
    settled_position = longint'(settled_seq) * spsf;
    loop_gain = slip_loop_gain;
    initialize();
    for (int c = 0; c < NC; c++) begin
      automatic int cc = c;
      start_carrier(cc, 1, plan[cc].size() - 1);
      fork
        begin
          wait_position(cc, settled_position);
          settled_slips[cc] = model_slips(cc);
        end
      join_none
    end
    wait fork;

    for (int c = 0; c < NC; c++) begin
      int value;
      int slips = model_slips(c);
      real drift = -loop_drift(drift_ppm, 1, plan[c].size() - 1);
      real late_drift = -drift_ppm * 1.0e-6 * real'(longint'(plan[c].size()) * spsf - settled_position);
      int late_slips = slips - settled_slips[c];

      // with the tracking monitor off the model makes no update, and the slips are not known
      if (model_updates(c) == 0) fail($sformatf("carrier %0d: no loop update of the model", c));
      read_counter(c, REG_TRK_SLIPS, value);
      $display("carrier %0d: window slips %0d (sum %0d), %0d since subframe %0d; drift %.2f samples, %.2f since",
               c, value, slips, late_slips, settled_seq, drift, late_drift);
      if (value != model_slip_events(c))
        fail($sformatf("carrier %0d: TRK_SLIPS %0d, the model made %0d slips", c, value, model_slip_events(c)));
      // the loop takes the delay at its first update as its reference, so
      // the drift counts from the subframe after the acquisition subframe
      if (real'(slips) < drift - 1.0 || real'(slips) > drift + 1.0)
        fail($sformatf("carrier %0d: window slips sum to %0d for a drift of %.2f samples", c, slips, drift));
      if (real'(late_slips) < late_drift - 1.0 || real'(late_slips) > late_drift + 1.0)
        fail($sformatf("carrier %0d: window slips sum to %0d after subframe %0d for a drift of %.2f samples", c,
                       late_slips, settled_seq, late_drift));
      check_carrier(c, "after the run");
    end
  endtask

  task automatic run_drift();
    real ppm = 20.0;
    int profile = CHANNEL_FLAT;
    bit both = 0;
    case (test_name)
      "drift_neg_flat": ppm = -20.0;
      "drift_pos_multipath": profile = CHANNEL_MULTIPATH;
      "drift_neg_multipath": begin
        ppm = -20.0;
        profile = CHANNEL_MULTIPATH;
      end
      "large_drift_pos_flat": both = 1;
      "large_drift_neg_flat": begin
        ppm = -20.0;
        both = 1;
      end
      "large_drift_pos_multipath": begin
        profile = CHANNEL_MULTIPATH;
        both = 1;
      end
      "large_drift_neg_multipath": begin
        ppm = -20.0;
        profile = CHANNEL_MULTIPATH;
        both = 1;
      end
      default: ;
    endcase
    void'($value$plusargs("drift_ppm=%f", ppm));
    if (both != (NC == 2)) fail($sformatf("%s does not run on this build", test_name));
    test_drift(ppm, profile);
  endtask
