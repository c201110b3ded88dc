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
