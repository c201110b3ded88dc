  // LLR sink stalls that hold the last REs of symbol 13 short of the interpolator's
  // estimate reads while the next subframe's CRS symbol 7 arrives, which takes estimate
  // slot 2 of port group 0 that symbol 13 extrapolates from

  localparam int REUSE_SYM = 7;
  localparam int REUSE_SLOT = 2;
  localparam int REUSE_LAST_SYM = 13;
  // the highest CRS index of a 20 MHz symbol, read by the last bracket of the band
  localparam int REUSE_TOP_M = 199;
  // samples after the end of the reusing symbol's input at which a stall ends at the latest
  localparam int REUSE_MARGIN = 1000;
  localparam int REUSE_ADDR_W = `MQR_PORT_W + `MQR_EST_SLOT_W + `MQR_CRS_IDX_W;

  typedef struct {
    int lead;
    longint start;
    longint last_out;
    longint taken;
    longint ended;
    int accepted;
    int waiting;
    int waiting_sc;
    int pending_at_take;
    int pending_at_end;
  } reuse_stall_t;

  // REs of symbol 13 whose channel has not appeared on ch, from the left field of the
  // newest one that has, and the subcarrier of the first of them
  task automatic reuse_watch_ch(int c, int sf, inout reuse_stall_t r);
`ifdef MQR_MONITORS
    logic [`MQR_TAG_W-1:0] tag = dut.u_rx.u_monitors.ch_tag[c*`MQR_TAG_W+:`MQR_TAG_W];
    if (dut.u_rx.u_monitors.ch_valid[c] && !dut.u_rx.u_monitors.ch_eos[c] && `MQR_TAG_SF(tag) == sf &&
        `MQR_TAG_SYM(tag) == REUSE_LAST_SYM) begin
      int left = int'(dut.u_rx.u_monitors.ch_left[c*`MQR_RE_LEFT_W+:`MQR_RE_LEFT_W]);
      if (left < r.waiting) begin
        r.waiting = left;
        r.waiting_sc = int'(dut.u_rx.u_monitors.ch_sc[c*`MQR_SC_W+:`MQR_SC_W]) + 1;
      end
    end
`endif
  endtask

  function automatic string reuse_ports(int mask);
    string text = "";
    for (int p = 0; p < 2; p++)
      if (mask[p]) text = {text, text == "" ? "" : " and ", $sformatf("%0d", p)};
    return text;
  endfunction

  // the sink drops ready when the RE buffer hands out the RE of symbol 13 of subframe
  // seq that has lead REs behind it, and raises it once CRS symbol 7 of the next
  // subframe is estimated, or REUSE_MARGIN samples after its input ended. Symbol 13
  // reads index REUSE_TOP_M of slot 2 of each port of group 0 from one of its last 12
  // REs, and pending holds the ports whose read has not been issued yet
  task automatic reuse_stall(int c, int seq, int lead, int ports, output reuse_stall_t r);
    int sf = (first_sf[c] + seq) % 10;
    int next_sf = (first_sf[c] + seq + 1) % 10;
    longint input_end = window_centre(seq + 1, REUSE_SYM) + 1024;
    longint limit = longint'(seq + 2) * spsf;
    int next_ctx = -1;
    int pending = ports == 1 ? 1 : 3;
    bit done = 0;
    r.lead = lead;
    r.start = -1;
    r.last_out = -1;
    r.taken = -1;
    r.ended = -1;
    r.accepted = 0;
    r.waiting = 1 << 20;
    r.waiting_sc = 0;
    r.pending_at_take = 0;
    r.pending_at_end = 0;
`ifdef MQR_MONITORS
    if (lead < 12) begin
      fail($sformatf("a stall from %0d REs before the end of a symbol can follow its last reads", lead));
      return;
    end
    forever begin
      logic [`MQR_TAG_W-1:0] tag;
      @(posedge clk);
      reuse_watch_ch(c, sf, r);
      tag = dut.u_rx.u_monitors.re_tag[c*`MQR_TAG_W+:`MQR_TAG_W];
      if (dut.u_rx.u_monitors.re_valid[c] && dut.u_rx.u_monitors.re_ready[c] && !dut.u_rx.u_monitors.re_eos[c] &&
          `MQR_TAG_SF(tag) == sf && `MQR_TAG_SYM(tag) == REUSE_LAST_SYM &&
          int'(dut.u_rx.u_monitors.re_left[c*`MQR_RE_LEFT_W+:`MQR_RE_LEFT_W]) == lead)
        break;
      if (drv_position(c) > limit) begin
        fail($sformatf("carrier %0d: sf %0d sym %0d never handed out the RE with %0d behind it", c, sf,
                       REUSE_LAST_SYM, lead));
        return;
      end
    end
    decoder.hold_ready_low = 1 << 30;
    r.start = cycle;
    if (lead == 0) r.last_out = cycle;

    while (!done) begin
      logic [`MQR_TAG_W-1:0] tag;
      logic [REUSE_ADDR_W-1:0] address;
      @(posedge clk);
      tag = dut.u_rx.u_monitors.re_tag[c*`MQR_TAG_W+:`MQR_TAG_W];
      if (dut.u_rx.u_monitors.re_valid[c] && dut.u_rx.u_monitors.re_ready[c]) begin
        r.accepted++;
        if (!dut.u_rx.u_monitors.re_eos[c] && dut.u_rx.u_monitors.re_last[c] && `MQR_TAG_SF(tag) == sf &&
            `MQR_TAG_SYM(tag) == REUSE_LAST_SYM)
          r.last_out = cycle;
      end
      reuse_watch_ch(c, sf, r);
      address = dut.u_rx.u_monitors.est_rd_addr[c*REUSE_ADDR_W+:REUSE_ADDR_W];
      if (dut.u_rx.u_monitors.est_rd_en[c] && address[REUSE_ADDR_W-1-:`MQR_PORT_W] < 2 &&
          address[`MQR_CRS_IDX_W+:`MQR_EST_SLOT_W] == REUSE_SLOT && address[`MQR_CRS_IDX_W-1:0] == REUSE_TOP_M)
        pending &= ~(1 << address[REUSE_ADDR_W-1-:`MQR_PORT_W]);
      tag = dut.u_rx.u_monitors.crs_tag;
      if (dut.u_rx.u_monitors.crs_valid && `MQR_TAG_CARRIER(tag) == c && `MQR_TAG_SF(tag) == next_sf &&
          `MQR_TAG_SYM(tag) == REUSE_SYM && r.taken < 0) begin
        r.taken = cycle;
        next_ctx = int'(`MQR_TAG_CTX(tag));
        r.pending_at_take = pending;
      end
      if (next_ctx >= 0 && dut.u_rx.u_monitors.est_done[c] &&
          int'(dut.u_rx.u_monitors.est_done_sym[c*`MQR_SYM_W+:`MQR_SYM_W]) == REUSE_SYM &&
          int'(dut.u_rx.u_monitors.est_done_ctx[c*`MQR_CTX_W+:`MQR_CTX_W]) == next_ctx)
        done = 1;
      if (drv_position(c) >= input_end + REUSE_MARGIN) done = 1;
      if (cycle - r.start > 2 * SUBFRAME_CYCLES) begin
        fail($sformatf("carrier %0d: the stall from sf %0d sym %0d never ended", c, sf, REUSE_LAST_SYM));
        done = 1;
      end
    end
    if (drv_position(c) < input_end)
      fail($sformatf("carrier %0d: the stall from sf %0d sym %0d ended before the input of sf %0d sym %0d", c, sf,
                     REUSE_LAST_SYM, next_sf, REUSE_SYM));
    decoder.hold_ready_low = 0;
    r.ended = cycle;
    r.pending_at_end = pending;

    $display("reuse: sf %0d sym %0d: ready low from the RE with %0d behind it for %0d cycles, %0d REs taken from the RE buffer after it",
             sf, REUSE_LAST_SYM, lead, r.ended - r.start, r.accepted);
    if (r.last_out < 0) $display("reuse:   its last RE stayed in the RE buffer");
    else $display("reuse:   its last RE left the RE buffer at +%0d", r.last_out - r.start);
    $display("reuse:   %0s REs of it (sc %0d up) without a channel on ch at the end, index %0d of slot %0d %0s",
             r.waiting >= (1 << 20) ? "all" : $sformatf("%0d", r.waiting), r.waiting_sc, REUSE_TOP_M, REUSE_SLOT,
             pending == 0 ? "read by every port" : {"unread by port ", reuse_ports(pending)});
    if (r.taken < 0)
      $display("reuse:   CRS symbol %0d of sf %0d did not reach the estimator during the stall", REUSE_SYM, next_sf);
    else
      $display("reuse:   CRS symbol %0d of sf %0d reached the estimator at +%0d, %0s", REUSE_SYM, next_sf,
               r.taken - r.start, r.pending_at_take == 0 ? "after the reads of its slot" :
               {"before the read of port ", reuse_ports(r.pending_at_take)});
    $display("reuse:   state %s", r.pending_at_end != 0 ? "reached" : "not reached");
`else
    fail("the streams inside the receiver place the stall and were not seen without MQR_MONITORS");
`endif
  endtask

  // one port: symbol 13 extrapolates from CRS symbols 7 and 11 in slots 2 and 3; four
  // ports: the same for ports 0 and 1, with ports 2 and 3 on the slot pair of their context
  task automatic test_stall_reuse(int ports, int cell_id);
    int leads[$];
    int last_seq;
    int reached = 0;
    int taken = 0;
    reuse_stall_t r;
    // probes of the channel: +reuse_mod_cycle turns the modulation over QPSK to 256QAM
    // subframe by subframe, and +reuse_no_stall leaves the sink to its random drop
    bit mod_cycle = $test$plusargs("reuse_mod_cycle");
    bit no_stall = $test$plusargs("reuse_no_stall");
    // about 36 REs leave the RE buffer after ready drops, so these keep the last 2 to 6
    // REs of symbol 13 in the RE buffer, and the RE that reads index 199 short of the
    // interpolator's read stage
    leads = '{38, 40, 42};
    last_seq = leads.size() + 1;
    check_latency = 0;
    plan[0].push_back(idle_plan(ports));
    for (int i = 1; i <= last_seq; i++)
      plan[0].push_back(sf_plan(ports, ports == 1 ? 0 : 1, mod_cycle ? (i - 1) % 4 : 0, all_rbs()));
    open_transmitter(0, cell_id, 2, CHANNEL_MULTIPATH, 5.0, 300.0, 0.0, 40.0);
    initialize();
    start_carrier(0, 1, last_seq);
    if (no_stall) $display("reuse: no stall, probe of the channel alone");
    foreach (leads[i]) begin
      if (no_stall) break;
      reuse_stall(0, i + 1, leads[i], ports, r);
      if (r.pending_at_end != 0) reached++;
      if (r.pending_at_take != 0) taken++;
    end
    wait fork;
    check_carrier(0, "after the run");
    $display("reuse: %0d of %0d stalls held a read of slot %0d by symbol %0d past the input of CRS symbol %0d, which took the slot first in %0d",
             reached, leads.size(), REUSE_SLOT, REUSE_LAST_SYM, REUSE_SYM, taken);
    if (reached == 0 && !no_stall)
      fail($sformatf("no stall held a read of slot %0d by symbol %0d past the input of CRS symbol %0d", REUSE_SLOT,
                     REUSE_LAST_SYM, REUSE_SYM));
  endtask

  // a long stall from symbol 12 leaves the next subframe's symbols up to 7 waiting in
  // the FFT, and a short one from symbol 13 keeps its last REs unreleased while they
  // enter the RE buffer behind it, so that the FFT asks for symbol 7's slot while
  // symbol 6 is still being written
  localparam int BACKLOG_LEAD = 34;
  // samples before the end of symbol 7's input at which the first stall ends
  localparam int BACKLOG_EARLY = 350;
  localparam int BACKLOG_HOLD = 5300;

  task automatic backlog_wait_re(int c, int sf, int sym, int left_max, longint limit, output bit found);
    found = 0;
`ifdef MQR_MONITORS
    forever begin
      logic [`MQR_TAG_W-1:0] tag;
      @(posedge clk);
      tag = dut.u_rx.u_monitors.re_tag[c*`MQR_TAG_W+:`MQR_TAG_W];
      if (dut.u_rx.u_monitors.re_valid[c] && dut.u_rx.u_monitors.re_ready[c] && !dut.u_rx.u_monitors.re_eos[c] &&
          `MQR_TAG_SF(tag) == sf && `MQR_TAG_SYM(tag) == sym &&
          int'(dut.u_rx.u_monitors.re_left[c*`MQR_RE_LEFT_W+:`MQR_RE_LEFT_W]) <= left_max) begin
        found = 1;
        return;
      end
      if (drv_position(c) > limit) begin
        fail($sformatf("carrier %0d: sf %0d sym %0d never handed out an RE with %0d or fewer behind it", c, sf, sym,
                       left_max));
        return;
      end
    end
`endif
  endtask

  task automatic test_stall_backlog();
    int seq = 1;
    int sf;
    int next_sf;
    longint input_end;
    longint limit;
    longint start;
    longint released = -1;
    longint taken = -1;
    int blocked = 0;
    bit found;
    check_latency = 0;
    plan[0].push_back(idle_plan(1));
    for (int i = 1; i <= 3; i++) plan[0].push_back(sf_plan(1, 0, 0, all_rbs()));
    open_transmitter(0, 101, 2, CHANNEL_MULTIPATH, 5.0, 300.0, 0.0, 40.0);
    initialize();
    start_carrier(0, 1, 3);
    sf = (first_sf[0] + seq) % 10;
    next_sf = (first_sf[0] + seq + 1) % 10;
    input_end = window_centre(seq + 1, REUSE_SYM) + 1024;
    limit = longint'(seq + 2) * spsf;
`ifdef MQR_MONITORS
    backlog_wait_re(0, sf, 12, 300, limit, found);
    if (!found) return;
    decoder.hold_ready_low = 1 << 30;
    $display("backlog: ready low from sf %0d sym 12 at cycle %0d", sf, cycle);
    while (drv_position(0) < input_end - BACKLOG_EARLY) @(posedge clk);
    decoder.hold_ready_low = 0;
    $display("backlog: ready high at cycle %0d", cycle);

    backlog_wait_re(0, sf, REUSE_LAST_SYM, BACKLOG_LEAD, limit, found);
    if (!found) return;
    decoder.hold_ready_low = 1 << 30;
    start = cycle;
    $display("backlog: ready low from sf %0d sym %0d with %0d REs behind at cycle %0d", sf, REUSE_LAST_SYM,
             int'(dut.u_rx.u_monitors.re_left[`MQR_RE_LEFT_W-1:0]), cycle);
    while (cycle < start + BACKLOG_HOLD) begin
      logic [`MQR_TAG_W-1:0] tag;
      @(posedge clk);
      if (released < 0 && dut.u_rx.est_release[0]) released = cycle;
      if (released < 0 && (|dut.u_rx.u_re_buffer.g_carrier[0].u_reader.lane_block)) blocked++;
      tag = dut.u_rx.u_monitors.crs_tag;
      if (taken < 0 && dut.u_rx.u_monitors.crs_valid && `MQR_TAG_CARRIER(tag) == 0 && `MQR_TAG_SF(tag) == next_sf &&
          `MQR_TAG_SYM(tag) == REUSE_SYM)
        taken = cycle;
    end
    decoder.hold_ready_low = 0;
    $display("backlog: ready high at cycle %0d; first release at %0d, first CRS RE of sf %0d sym %0d at %0d, %0d cycles blocked by the estimate guard before the release",
             cycle, released, next_sf, REUSE_SYM, taken, blocked);
    if (blocked == 0)
      fail($sformatf("the estimate guard never held back sf %0d sym %0d while sf %0d sym %0d was unreleased", next_sf,
                     REUSE_SYM, sf, REUSE_LAST_SYM));
    if (taken >= 0 && (released < 0 || taken <= released))
      fail($sformatf("sf %0d sym %0d reached the CRS estimator before the release of sf %0d sym %0d", next_sf,
                     REUSE_SYM, sf, REUSE_LAST_SYM));
`else
    fail("the streams inside the receiver place the stall and were not seen without MQR_MONITORS");
`endif
    wait fork;
    check_carrier(0, "after the run");
  endtask

  // LLR sink stalls far longer than the receiver's buffers, so the input FIFOs
  // drop runs of thousands of samples. The receiver must keep its time base
  // through them: every granted group still arrives in order, the subframes
  // after the backlog are received right, and once the input stops at the end
  // of the last described subframe no group is left unfinished
  localparam int OVERRUN_FIRST = 2;
  localparam int OVERRUN_CHECKED = 5;
  localparam int OVERRUN_LAST = 6;

  task automatic test_stall_overrun(int stalls, int stall_cycles);
    longint base_index;
    longint drops_ended = -1;
    int value;
    int dropped[NA];
    check_latency = 0;
    // the loops run, so that the statistics of windows with fill samples must be dropped
    loop_gain = slip_loop_gain;
    plan[0].push_back(idle_plan(2));
    for (int i = 1; i <= OVERRUN_LAST; i++) plan[0].push_back(sf_plan(2, 1, i % 2, all_rbs()));
    for (int i = OVERRUN_FIRST; i < OVERRUN_CHECKED; i++) plan[0][i].check_signs = 0;
    standard_transmitters(233, 3);
    initialize();
    configure_carrier(0, cell_id_of[0]);
    bring_up(0, base_index);
    drv_stop(0, longint'(OVERRUN_LAST + 1) * spsf - 1);
    fork
      receive(0, next_seq(0), OVERRUN_LAST);
      begin
        wait_position(0, longint'(OVERRUN_FIRST) * spsf + spsf / 4);
        for (int s = 0; s < stalls; s++) begin
          $display("overrun: ready low at cycle %0d, sample %0d, for %0d cycles", cycle, drv_position(0),
                   stall_cycles);
          decoder.hold_ready_low = stall_cycles;
          wait_cycles(stall_cycles);
        end
        // the lanes stop dropping once the front end issues faster than the input again
        begin
          int previous = -1;
          while (drops_ended < 0 && drv_position(0) < longint'(OVERRUN_CHECKED) * spsf) begin
            reg_read(REG_LANE_STATUS, value);
            if (value[31:16] == previous) drops_ended = drv_position(0);
            previous = value[31:16];
            wait_cycles(2000);
          end
        end
        if (drops_ended < 0)
          fail($sformatf("lane 0 still dropping samples at the start of subframe %0d", OVERRUN_CHECKED));
        else
          $display("overrun: no drop after sample %0d, %0d samples after the stall", drops_ended,
                   drops_ended - (longint'(OVERRUN_FIRST) * spsf + spsf / 4 + stalls * stall_cycles / 10));
      end
    join
    for (int a = 0; a < NA; a++) begin
      reg_read(REG_LANE_STATUS + 4 * a, value);
      dropped[a] = value[31:16];
      $display("overrun: lane %0d dropped %0d samples", a, dropped[a]);
      if (dropped[a] <= 1023 * stalls)
        fail($sformatf("lane %0d dropped %0d samples in %0d stalls, which needs a run above 1023", a, dropped[a],
                       stalls));
    end

    // the input stops after the last sample of the last described subframe
    wait_position(0, longint'(OVERRUN_LAST + 1) * spsf - 1);
    $display("overrun: input stopped at cycle %0d", cycle);
    wait_drained(0, 2 * SUBFRAME_CYCLES);
    check_counters(0, 0, 0, 0, 0);
  endtask
