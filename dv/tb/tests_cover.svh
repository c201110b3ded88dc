  // a drain before reception, a descriptor waiting ahead of a subframe that
  // has none, and output stalls of tens and hundreds of cycles
  task automatic test_ahead_stall();
    longint base_index;
    int start_seq;
    int underruns_before;
    int value;
    for (int s = 0; s < 4; s++) plan[0].push_back(idle_plan(2));
    plan[0].push_back(sf_plan(2, 1, 1, all_rbs()));
    plan[0].push_back(idle_plan(2));
    plan[0].push_back(sf_plan(2, 1, 2, all_rbs()));
    plan[0].push_back(sf_plan(2, 1, 3, random_rbs()));
    standard_transmitters(9, 4);
    initialize();
    configure_carrier(0, cell_id_of[0]);

    // drain of a carrier that is not receiving, then the input again once idle
    bring_up(0, base_index);
    wait_cycles(2000);
    drv_allow_stall(0, 1);
    reg_write(carrier_base(0) + REG_CTRL, 0);
    wait_idle(0, 200, "after the drain before reception", value);
    bring_up(0, base_index);
    start_seq = next_seq(0);
    if (start_seq > 4)
      fail($sformatf("reception would start at subframe %0d, after the plan's first one", start_seq));

    fork
      receive(0, start_seq, 4);
      // stalls of 40, 300 and 600 cycles while LLRs wait, one per scheduled subframe
      for (int s = 0; s < 3; s++) begin
        int lengths[3] = '{40, 300, 600};
        int seq = s == 0 ? 4 : 5 + s;
        wait_position(0, longint'(seq) * spsf + spsf / 3);
        while (m_axis_llr_tvalid !== 1'b1) @(posedge clk);
        decoder.hold_ready_low = lengths[s];
      end
    join_none

    // the descriptor of subframe 6 is pushed before subframe 5 starts, which has
    // none, so subframe 5 finds it ahead at the head: skipped, and no underrun
    wait_position(0, 4 * longint'(spsf) + spsf / 2);
    push_descriptor(0, 6);
    wait_position(0, 5 * longint'(spsf) - spsf / 10);
    read_counter(0, REG_CNT_UNDERRUN, underruns_before);
    wait_position(0, 5 * longint'(spsf) + spsf / 2);
    read_counter(0, REG_CNT_UNDERRUN, value);
    if (value != underruns_before)
      fail($sformatf(
           "CNT_UNDERRUN went from %0d to %0d at a subframe whose head was ahead",
           underruns_before,
           value
           ));
    read_counter(0, REG_CNT_LATE, value);
    if (value != 0)
      fail($sformatf("CNT_LATE %0d after a descriptor waited ahead, expected 0", value));
    push_descriptor(0, 7);

    wait_position(0, 8 * longint'(spsf));
    wait_drained(0, 2 * SUBFRAME_CYCLES);
    wait fork;
    check_carrier(0, "after the run");
  endtask
