  // one subframe, received as early as the stream allows, for runs on the
  // synthesized netlist

  // the stream starts this many samples ahead of subframe 1, which leaves
  // the bring-up about 500 samples before the receive enable is due
  localparam int SHORT_LEAD = 4608;

  task automatic test_short(string name);
    longint base_index;
    if (NC != 1) begin
      fail($sformatf("%s runs on the small build only", name));
      return;
    end

    plan[0].push_back(idle_plan(2));
    if (name == "short_sfbc") begin
      plan[0].push_back(sf_plan(2, 1, 1, all_rbs()));
      standard_transmitters(1, 8);
    end else begin
      plan[0].push_back(sm_plan(sm(2, 2, 2, 0, 1, 3), all_rbs()));
      open_transmitter(0, 31, 2, CHANNEL_UNITARY, 0.0, 300.0, 0.0, MMSE_SNR_DB);
    end
    // set before the next edge, where start_streams reads it
    stream_start = spsf - SHORT_LEAD;
    initialize();

    fork
      watch_lanes(0, 1, 1);
      begin
        configure_carrier(0, cell_id_of[0]);
        bring_up(0, base_index);
        receive(0, 1, 1);
        wait_position(0, 2 * longint'(spsf));
        wait_drained(0, 2 * SUBFRAME_CYCLES);
      end
    join
    check_carrier(0, "after the run");
  endtask
