  // no stream beat of a quiet carrier, in reset or from IDLE to the next input enable
  bit [NC-1:0] quiet = '0;

  always @(posedge clk) begin
    for (int c = 0; c < NC; c++) begin
      if (!quiet[c]) continue;
`ifdef MQR_MONITORS
      if (dut.u_rx.fe_valid === 1'b1 && dut.u_rx.fe_lane / NA == c) fail($sformatf("fe beat of quiet carrier %0d", c));
      if (dut.u_rx.td_valid === 1'b1 && dut.u_rx.td_lane / NA == c) fail($sformatf("td beat of quiet carrier %0d", c));
      if (dut.u_rx.bin_valid === 1'b1 && dut.u_rx.bin_tag[`MQR_TAG_CARRIER_LSB] == c)
        fail($sformatf("bin of quiet carrier %0d", c));
      if (dut.u_rx.crs_valid === 1'b1 && dut.u_rx.crs_tag[`MQR_TAG_CARRIER_LSB] == c)
        fail($sformatf("crs beat of quiet carrier %0d", c));
      if (dut.u_rx.re_valid[c] === 1'b1) fail($sformatf("re beat of quiet carrier %0d", c));
      if (dut.u_rx.ch_valid[c] === 1'b1) fail($sformatf("ch beat of quiet carrier %0d", c));
      if (dut.u_rx.eq_valid[c] === 1'b1) fail($sformatf("eq beat of quiet carrier %0d", c));
      if (dut.u_rx.dm_valid[c] === 1'b1) fail($sformatf("dm beat of quiet carrier %0d", c));
`endif
      if (m_axis_llr_tvalid === 1'b1 && m_axis_llr_tuser[`MQR_LLR_USER_CARRIER_LSB] == c)
        fail($sformatf("LLR beat of quiet carrier %0d", c));
    end
  end

  // without the monitors a quiet carrier is checked at the LLR port only
`ifndef MQR_MONITORS
  initial begin
    wait (quiet != '0);
    $display("quiet carriers: internal stream beats not checked without MQR_MONITORS, LLR port checked");
  end
`endif

  // bins of the symbol on the FFT output
  int bins_open[NC];
  int bins_size[NC];

`ifdef MQR_MONITORS
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NC; c++) bins_open[c] = 0;
    end else if (dut.u_rx.bin_valid === 1'b1 && dut.u_rx.bin_eos !== 1'b1) begin
      int c;
      c = dut.u_rx.bin_tag[`MQR_TAG_CARRIER_LSB];
      if (c < NC) begin
        if (dut.u_rx.bin_first === 1'b1) begin
          if (bins_open[c] != 0) fail($sformatf("carrier %0d: FFT symbol cut after %0d bins", c, bins_open[c]));
          bins_open[c] = 0;
          bins_size[c] = 128 << dut.u_rx.bin_tag[`MQR_TAG_NSIZE_LSB+:3];
        end
        bins_open[c]++;
        if (dut.u_rx.bin_last === 1'b1) begin
          if (bins_open[c] != bins_size[c])
            fail($sformatf("carrier %0d: FFT symbol of %0d bins, expected %0d", c, bins_open[c], bins_size[c]));
          bins_open[c] = 0;
        end
      end
    end
  end
`endif

  // LLR beats after a drain
  bit [1:0] log_beats = '0;

  always @(posedge clk)
    if (m_axis_llr_tvalid === 1'b1 && m_axis_llr_tready === 1'b1 && log_beats[m_axis_llr_tuser[0]])
      $display("cycle %0d: LLR beat after the drain, carrier %0d sf %0d sym %0d layer %0d", cycle,
               m_axis_llr_tuser[`MQR_LLR_USER_CARRIER_LSB], m_axis_llr_tuser[`MQR_LLR_USER_SF_LSB+:4],
               m_axis_llr_tuser[`MQR_LLR_USER_SYM_LSB+:4], m_axis_llr_tuser[`MQR_LLR_USER_LAYER_LSB+:2]);

  // direct AXI4-Lite lines, the software model locked out
  task automatic direct_begin();
    software.write_lock.get();
    software.read_lock.get();
    direct_awvalid <= 0;
    direct_wvalid <= 0;
    direct_arvalid <= 0;
    direct_bready <= 0;
    direct_rready <= 0;
    direct_write <= 1;
    direct_read <= 1;
    @(posedge clk);
  endtask

  task automatic direct_end();
    direct_awvalid <= 0;
    direct_wvalid <= 0;
    direct_arvalid <= 0;
    direct_bready <= 0;
    direct_rready <= 0;
    @(posedge clk);
    direct_write <= 0;
    direct_read <= 0;
    @(posedge clk);
    software.read_lock.put();
    software.write_lock.put();
  endtask

  // one write, and the cycle of its response. Each line is written only when it changes, and bready stays high
  // for direct_end, because the next access may start in the time step of this response, and under Verilator
  // only the first of two non-blocking writes to one variable in a step of a suspended process takes effect
  task automatic direct_write_word(int address, int data, output int resp, output longint response_cycle);
    bit address_done = 0;
    bit data_done = 0;
    resp = -1;
    response_cycle = -1;
    direct_awaddr <= 12'(address);
    direct_wdata <= data;
    direct_awvalid <= 1;
    direct_wvalid <= 1;
    direct_bready <= 1;
    for (int waited = 0; waited < 200 && resp < 0; waited++) begin
      @(posedge clk);
      if (!address_done && s_axil_awready === 1'b1) begin
        address_done = 1;
        direct_awvalid <= 0;
      end
      if (!data_done && s_axil_wready === 1'b1) begin
        data_done = 1;
        direct_wvalid <= 0;
      end
      if (s_axil_bvalid === 1'b1) begin
        resp = s_axil_bresp;
        response_cycle = cycle;
      end
    end
    if (resp < 0) begin
      if (!address_done) direct_awvalid <= 0;
      if (!data_done) direct_wvalid <= 0;
      fail($sformatf("no response to the write of 0x%03x", address));
    end
  endtask

  // accesses in the first cycle after reset
  task automatic first_cycle_after_reset(int staged_address, int staged_value);
    bit read_done = 0;
    bit write_done = 0;
    bit address_done = 0;
    bit data_done = 0;
    bit read_taken = 0;
    int resyncs[NC];
    for (int c = 0; c < NC; c++) resyncs[c] = drv_resyncs(c);
    decoder.hold_ready_high = 40;
    @(posedge clk);
    direct_araddr <= 12'(carrier_base(0) + REG_CELL_CFG);
    direct_arvalid <= 1;
    direct_rready <= 1;
    direct_awaddr <= 12'(staged_address);
    direct_awvalid <= 1;
    direct_wdata <= staged_value;
    direct_wvalid <= 1;
    direct_bready <= 1;
    rst_n <= 1;
    @(posedge clk);
    if (s_axil_arready !== 1'b0 || s_axil_awready !== 1'b0 || s_axil_wready !== 1'b0)
      fail("AXI4-Lite ready high in the first cycle after reset");
    if (s_axis_rx_tvalid !== '1) fail($sformatf("no sample offered on every lane after reset (%b)", s_axis_rx_tvalid));
    if (m_axis_llr_tready !== 1'b1) fail("LLR tready not held high in the first cycle after reset");
    if (m_axis_llr_tvalid !== 1'b0) fail("m_axis_llr_tvalid high in the first cycle after reset");
    for (int waited = 0; waited < 100 && !(read_done && write_done); waited++) begin
      @(posedge clk);
      if (waited == 0 && s_axil_arready !== 1'b1)
        fail("read presented in the first cycle after reset not accepted in the second");
      if (waited == 0 && (s_axil_awready !== 1'b1 || s_axil_wready !== 1'b1))
        fail("write presented in the first cycle after reset not accepted in the second");
      if (!read_taken && s_axil_arready === 1'b1) begin
        read_taken = 1;
        direct_arvalid <= 0;
      end
      if (!address_done && s_axil_awready === 1'b1) begin
        address_done = 1;
        direct_awvalid <= 0;
      end
      if (!data_done && s_axil_wready === 1'b1) begin
        data_done = 1;
        direct_wvalid <= 0;
      end
      if (!read_done && s_axil_rvalid === 1'b1) begin
        read_done = 1;
        if (s_axil_rdata !== 32'h50000 || s_axil_rresp !== 2'b00)
          fail($sformatf("CELL_CFG after reset reads 0x%08x resp %0d, expected 0x00050000 OKAY", s_axil_rdata,
                         s_axil_rresp));
      end
      if (!write_done && s_axil_bvalid === 1'b1) begin
        write_done = 1;
        if (s_axil_bresp !== 2'b00) fail($sformatf("write after reset answered %0d, expected OKAY", s_axil_bresp));
      end
      if (s_axis_rx_tready !== '0) fail("a sample accepted after reset with every input disabled");
      if (m_axis_llr_tvalid !== 1'b0) fail("m_axis_llr_tvalid high after reset before any input");
    end
    if (!read_done) fail("no read data after reset");
    if (!write_done) fail("no write response after reset");
    for (int c = 0; c < NC; c++)
      if (drv_resyncs(c) != resyncs[c]) fail($sformatf("carrier %0d: samples accepted before its input enable", c));
  endtask

  // enable writes and STATUS reads are repeated back to back until an enable is accepted, so that the first
  // of each lands within two cycles of IDLE rising
  task automatic enable_after_drain(int c, int epoch, output longint enable_cycle, output longint idle_cycle);
    int base = carrier_base(c);
    int value;
    bit enabled = 0;
    bit address_done = 0;
    bit data_done = 0;
    int refused = 0;
    int reads = 0;
    longint start = cycle;
    bit finished = 0;
    bit [2:0] lines = 3'b111;
    bit [2:0] lines_before;
    idle_cycle = -1;
    enable_cycle = -1;
    decoder.hold_ready_high = 1 << 30;
    drv_mark_gap(c);
    direct_awaddr <= 12'(base + REG_CTRL);
    direct_wdata <= 1;
    direct_araddr <= 12'(base + REG_STATUS);
    direct_awvalid <= 1;
    direct_wvalid <= 1;
    direct_arvalid <= 1;
    direct_bready <= 1;
    direct_rready <= 1;

    // awvalid, wvalid and arvalid are worked out in lines and written at most once at the end of each step,
    // because under Verilator only the first of two non-blocking writes to one variable in a step of a suspended
    // process takes effect
    while (!finished) begin
      lines_before = lines;
      @(posedge clk);
      if (!address_done && s_axil_awready === 1'b1) begin
        address_done = 1;
        lines[0] = 0;
      end
      if (!data_done && s_axil_wready === 1'b1) begin
        data_done = 1;
        lines[1] = 0;
      end
      if (lines[2] && s_axil_arready === 1'b1) lines[2] = 0;

      // a write takes effect, and a read samples, in the cycle before its response
      if (s_axil_bvalid === 1'b1) begin
        if (s_axil_bresp === 2'b00) begin
          enabled = 1;
          enable_cycle = cycle;
        end else begin
          refused++;
          if (idle_cycle >= 0 && cycle >= idle_cycle)
            fail($sformatf("carrier %0d: input enable refused at cycle %0d after IDLE read 1 at cycle %0d", c, cycle,
                           idle_cycle));
          address_done = 0;
          data_done = 0;
          lines[1:0] = 2'b11;
        end
      end
      if (!enabled && s_axis_rx_tready[c*NA+:NA] !== '0)
        fail($sformatf("carrier %0d: sample accepted before its input enable took effect", c));
      if (s_axil_rvalid === 1'b1) begin
        value = s_axil_rdata;
        reads++;
        if (value[1] != epoch[0] || value[6:4] != 0)
          fail($sformatf("carrier %0d STATUS 0x%08x after the drain, expected epoch %0d and an empty queue", c, value,
                         epoch));
        if (value[0]) begin
          if (idle_cycle < 0) idle_cycle = cycle;
          quiet[c] = 1;
          if (bins_open[c] != 0)
            fail($sformatf("carrier %0d: IDLE read with %0d bins of an FFT symbol out", c, bins_open[c]));
          if (value[11:8] != 0) fail($sformatf("carrier %0d STATUS 0x%08x: contexts in use while idle", c, value));
        end else if (idle_cycle >= 0 && !enabled) begin
          fail($sformatf("carrier %0d: IDLE fell at cycle %0d without an input enable", c, cycle));
        end
        lines[2] = 1;
      end
      finished = enabled || cycle - start >= SUBFRAME_CYCLES / 2;
      if (finished) lines = 3'b000;
      if (lines[0] != lines_before[0]) direct_awvalid <= lines[0];
      if (lines[1] != lines_before[1]) direct_wvalid <= lines[1];
      if (lines[2] != lines_before[2]) direct_arvalid <= lines[2];
    end
    quiet[c] = 0;
    decoder.hold_ready_high = 0;
    if (!enabled) fail($sformatf("carrier %0d: no input enable accepted within half a subframe of the drain", c));
    else if (idle_cycle < 0) fail($sformatf("carrier %0d: input enable accepted before IDLE was read as 1", c));
    $display("carrier %0d: IDLE read at cycle %0d, input enabled at cycle %0d, %0d enables refused, %0d reads", c,
             idle_cycle, enable_cycle, refused, reads);
  endtask

  // drain on the direct lines
  task automatic direct_drain(int c, output longint response_cycle);
    int resp;
    direct_write_word(carrier_base(c) + REG_CTRL, 0, resp, response_cycle);
    if (resp != RESP_OKAY) fail($sformatf("carrier %0d: drain write answered %0d", c, resp));
    if (s_axis_rx_tready[c*NA+:NA] !== '0)
      fail($sformatf("carrier %0d: lane tready high in the cycle of the drain response", c));
  endtask

  // mark the next accepted sample as the first, because a drain can be shorter than a sample period
  function automatic void drv_mark_gap(int c);
`ifdef MQR_BUILD_LARGE
    if (c == 1) driver1.in_gap = 1;
    else
`endif
      driver0.in_gap = 1;
  endfunction

  // first sample and timing after the enable
  task automatic restart_input(int c, int resyncs_before, output longint base_index);
    longint start = cycle;
    for (int a = 0; a < NA; a++) peak_seen[c*NA+a] = 0;
    while (drv_resyncs(c) == resyncs_before && cycle - start < 1000) @(posedge clk);
    if (drv_resyncs(c) == resyncs_before) begin
      fail($sformatf("carrier %0d: no sample accepted within 1000 cycles of the input enable", c));
      base_index = drv_position(c);
    end else begin
      base_index = drv_resync_index(c);
    end
    drv_allow_stall(c, 0);
    $display("carrier %0d: first sample %0d accepted at cycle %0d", c, base_index, cycle);
    reg_write(carrier_base(c) + REG_FRAME_OFFSET, frame_offset_of(c, base_index));
    reg_write(carrier_base(c) + REG_FREQ_INIT, freq_word(freq_init_hz[c]));
  endtask

  // an FFT symbol part way out, or a two-layer group held after its first beat
  task automatic wait_situation(int c, string situation);
    if (situation == "fft") begin
`ifdef MQR_MONITORS
      do @(posedge clk);
      while (!(dut.u_rx.bin_valid === 1'b1 && dut.u_rx.bin_first === 1'b1 && dut.u_rx.bin_eos !== 1'b1 &&
               dut.u_rx.bin_tag[`MQR_TAG_CARRIER_LSB] == c));
      wait_cycles(100 + $urandom_range(1500));
      if (bins_open[c] == 0) fail($sformatf("carrier %0d: no FFT symbol in progress", c));
      $display("carrier %0d: %0d of %0d bins out at cycle %0d", c, bins_open[c], bins_size[c], cycle);
`else
      fail("an FFT symbol in progress is found inside the receiver, which needs MQR_MONITORS");
`endif
    end else begin
      forever begin
        @(negedge clk);
        if (m_axis_llr_tvalid === 1'b1 && m_axis_llr_tready === 1'b1 &&
            m_axis_llr_tuser[`MQR_LLR_USER_CARRIER_LSB] == c && m_axis_llr_tuser[`MQR_LLR_USER_LAYER_LSB+:2] == 0 &&
            decoder.expected[c].size() > 1 && decoder.expected[c][0].layers > 1)
          break;
      end
      decoder.hold_ready_low = 1 << 30;
      wait_cycles(2 + $urandom_range(40));
      if (decoder.group_open[c] != 1 || m_axis_llr_tvalid !== 1'b1 ||
          m_axis_llr_tuser[`MQR_LLR_USER_LAYER_LSB+:2] != 1)
        fail($sformatf("carrier %0d: no group held half sent (open %0d, tvalid %b)", c, decoder.group_open[c],
                       m_axis_llr_tvalid));
      $display("carrier %0d: group held after its first beat at cycle %0d", c, cycle);
    end
  endtask

  // two-layer groups in the event subframe, signs unchecked because spatial multiplexing equalizes to zero
  task automatic mid_event_plan(int c, string situation, int event_seq, int last_seq);
    for (int n = 0; n < NC; n++) begin
      plan[n].push_back(idle_plan(2));
      for (int seq = 1; seq <= last_seq; seq++) begin
        plan_t p = sf_plan(2, 1, (seq + n) % 4, seq % 3 == 1 ? random_rbs() : all_rbs());
        if (situation == "llr" && n == c && seq == event_seq) begin
          p = sf_plan(2, 2, 1, all_rbs());
          p.layers = 2;
          p.mod1 = 0;
          p.check_signs = 0;
        end
        plan[n].push_back(p);
      end
    end
  endtask

  // reset in a situation of carrier 0
  task automatic test_reset_mid(string situation);
    longint base_index;
    int c = 0;
    int event_seq = 3;
    int last_seq = 7;
    int staged_address = carrier_base(0) + REG_DESC_RB0 + 8;
    int staged_value = 'h0F0F_A5A5;
    mid_event_plan(c, situation, event_seq, last_seq);
    standard_transmitters(93, 4);
    initialize();
    configure_carrier(c, cell_id_of[c]);
    bring_up(c, base_index);
    receive(c, next_seq(c), event_seq);
    check_lanes(c, 1, "before the reset");

    wait_position(c, longint'(event_seq) * spsf + spsf / 3);
    isr_enable = 0;
    direct_begin();
    wait_situation(c, situation);
    drv_allow_stall(c, 1);
    rst_n <= 0;
    @(posedge clk);
    quiet <= '1;
    $display("reset at cycle %0d, %0d beats pending", cycle, decoder.pending(c));
    repeat (7) @(posedge clk);
    // a reset may cut a group
    decoder.group_open[c] = 0;
    void'(decoder.flush(c));
    decoder.hold_ready_low = 0;
    first_cycle_after_reset(staged_address, staged_value);
    direct_end();
    isr_enable = 1;

    check_reset_values(staged_address, staged_value);
    initialize();
    quiet = '0;
    configure_carrier(c, cell_id_of[c]);
    bring_up(c, base_index);
    receive(c, next_seq(c), last_seq);
    wait_position(c, longint'(last_seq + 1) * spsf);
    wait_drained(c, 2 * SUBFRAME_CYCLES);
    check_carrier(c, "after the restart");
  endtask

  // drain in a situation of carrier c, the other carrier received throughout
  task automatic test_drain_mid(string situation, int c);
    longint base_index;
    longint drain_cycle;
    longint enable_cycle;
    longint idle_cycle;
    int event_seq = 3;
    int last_seq = 8;
    int value;
    int epoch;
    int pending_at;
    int open_at;
    int offered_at;
    int sent;
    int resyncs;
    mid_event_plan(c, situation, event_seq, last_seq);
    standard_transmitters(120, 7);
    initialize();
    for (int n = 0; n < NC; n++)
      if (n != c) start_carrier(n, 1, last_seq);
    configure_carrier(c, cell_id_of[c]);
    bring_up(c, base_index);
    receive(c, next_seq(c), event_seq);
    check_lanes(c, 1, "before the drain");
    reg_read(carrier_base(c) + REG_STATUS, value);
    epoch = !value[1];

    // drain
    wait_position(c, longint'(event_seq) * spsf + spsf / 3);
    isr_enable = 0;
    direct_begin();
    wait_situation(c, situation);
    drv_allow_stall(c, 1);
    direct_drain(c, drain_cycle);
    pending_at = decoder.pending(c);
    log_beats[c] = 1;
    open_at = decoder.group_open[c];
    offered_at = m_axis_llr_tvalid === 1'b1 && m_axis_llr_tuser[`MQR_LLR_USER_CARRIER_LSB] == c;
    $display("carrier %0d: drain at cycle %0d, %0d beats pending, %0d beats of the open group sent", c, drain_cycle,
             pending_at, open_at);
    if (situation == "llr") begin
      wait_cycles(200 + $urandom_range(200));
      if (m_axis_llr_tvalid !== 1'b1 || m_axis_llr_tuser[`MQR_LLR_USER_CARRIER_LSB] != c)
        fail("the second beat of the held group was withdrawn by the drain");
      decoder.hold_ready_low = 0;
    end

    // first cycles after idle
    resyncs = drv_resyncs(c);
    enable_after_drain(c, epoch, enable_cycle, idle_cycle);
    direct_end();
    isr_enable = 1;

    // only the rest of a group already on the bus may follow the drain
    log_beats[c] = 0;
    sent = pending_at - decoder.pending(c);
    begin
      int layers = decoder.expected[c].size() > 0 ? decoder.expected[c][0].layers : 1;
      int least = open_at != 0 ? (situation == "llr" ? 2 : layers) - open_at : 0;
      int most = least + (offered_at && open_at == 0 ? layers : 0);
      $display("carrier %0d: %0d beats after the drain, %0d to %0d allowed", c, sent, least, most);
      if (sent < least || sent > most)
        fail($sformatf("carrier %0d: %0d LLR beats after the drain, expected %0d to %0d", c, sent, least, most));
    end
    void'(decoder.flush(c));

    restart_input(c, resyncs, base_index);
    reg_read(carrier_base(c) + REG_CTRL, value);
    if (value != 1) fail($sformatf("carrier %0d CTRL 0x%08x after the enable, expected 1", c, value));
    reg_read(carrier_base(c) + REG_STATUS, value);
    if (value[0] || value[1] != epoch[0])
      fail($sformatf("carrier %0d STATUS 0x%08x after the enable, expected busy and epoch %0d", c, value, epoch));
    if (irq_events[irq_carrier_bit(c, IRQ_IDLE)] == 0) begin
      wait_cycles(1000);
      if (irq_events[irq_carrier_bit(c, IRQ_IDLE)] == 0) fail("IDLE interrupt not raised by the drain");
    end
    receive(c, next_seq(c), last_seq);
    wait_position(c, longint'(last_seq + 1) * spsf);
    wait_drained(c, 2 * SUBFRAME_CYCLES);
    check_lanes(c, 1, "after the restart");
    wait fork;
    for (int n = 0; n < NC; n++) check_counters(n, 0, 0, 0, 0);
  endtask

  // drains at swept delays
  int sweep_poll[] = '{0, 1, 2, 3, 5, 9, 60, 500};
  int sweep_enable[] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 1000};

  task automatic test_drain_sweep(int rounds);
    longint base_index;
    int c = 0;
    int seq;
    int value;
    int resp;
    int epoch = 0;
    real true_cfo;
    plan[c].push_back(idle_plan(2));
    for (int i = 1; i < 4 * rounds + 6; i++) plan[c].push_back(sf_plan(2, 1, i % 2, all_rbs()));
    standard_transmitters(60 + seed, 6);
    true_cfo = freq_init_hz[c];
    initialize();
    configure_carrier(c, cell_id_of[c]);
    bring_up(c, base_index);
    seq = next_seq(c);
    receive(c, seq, seq + 1);
    for (int round = 0; round < rounds; round++) begin
      int drain_phase = (3 * round + seed) % 10;
      int poll_delay = sweep_poll[(round + 3 * seed) % sweep_poll.size()];
      int enable_delay = sweep_enable[(7 * round + seed) % sweep_enable.size()];
      int timing_delay = (3 * round + 7 * seed) % 10;
      bit word_off = (round + seed) % 2;
      longint drain_cycle;
      longint response_cycle;
      longint idle_cycle;
      longint enable_cycle;
      int resyncs;
      int first_seq;
      int mismatches_before = monitor_mismatches();

      wait_position(c, longint'(seq + 1) * spsf + spsf / 2);
      while (m_axis_llr_tvalid !== 1'b1 && drv_position(c) < longint'(seq + 2) * spsf) @(posedge clk);

      // drain at a phase of the sample period
      isr_enable = 0;
      direct_begin();
      do @(posedge clk); while (!(s_axis_rx_tvalid[c*NA] === 1'b1 && s_axis_rx_tready[c*NA] === 1'b1));
      repeat (drain_phase) @(posedge clk);
      drv_allow_stall(c, 1);
      direct_drain(c, drain_cycle);
      epoch = !epoch;
      direct_end();
      isr_enable = 1;

      // idle poll
      wait_cycles(poll_delay);
      idle_cycle = -1;
      for (int polls = 0; polls < 2000 && idle_cycle < 0; polls++) begin
        reg_read(carrier_base(c) + REG_STATUS, value);
        if (value[1] != epoch[0] || value[6:4] != 0)
          fail($sformatf("STATUS 0x%08x after the drain, expected epoch %0d and an empty queue", value, epoch));
        if (value[0]) idle_cycle = cycle;
        else wait_cycles(20);
      end
      if (idle_cycle < 0) fail("carrier never became idle after the drain");
      check_lanes(c, 0, "after the drain");
      void'(decoder.flush(c));

      // enable and timing writes
      wait_cycles(enable_delay);
      resyncs = drv_resyncs(c);
      for (int a = 0; a < NA; a++) peak_seen[c*NA+a] = 0;
      isr_enable = 0;
      direct_begin();
      drv_mark_gap(c);
      direct_write_word(carrier_base(c) + REG_CTRL, 1, resp, enable_cycle);
      if (resp != RESP_OKAY) fail($sformatf("enable after IDLE answered %0d", resp));
      while (drv_resyncs(c) == resyncs && cycle - enable_cycle < 1000) @(posedge clk);
      base_index = drv_resync_index(c);
      drv_allow_stall(c, 0);
      repeat (timing_delay) @(posedge clk);
      freq_init_hz[c] = word_off ? true_cfo - 3000.0 : true_cfo;
      direct_write_word(carrier_base(c) + REG_FRAME_OFFSET, frame_offset_of(c, base_index), resp, response_cycle);
      direct_write_word(carrier_base(c) + REG_FREQ_INIT, freq_word(freq_init_hz[c]), resp, response_cycle);
      direct_end();
      isr_enable = 1;
      first_seq = next_seq(c);
      plan[c][first_seq].check_signs = !word_off;
      $display("round %0d: drain phase %0d at cycle %0d, poll after %0d, IDLE read at cycle %0d, enable %0d later",
               round, drain_phase, drain_cycle, poll_delay, idle_cycle, enable_delay);
      $display("round %0d: enable response at cycle %0d, timing writes %0d after sample %0d, word %s, subframe %0d",
               round, enable_cycle, timing_delay, base_index, word_off ? "3 kHz off" : "exact", first_seq);

      // acquisition within 50 Hz
      receive(c, first_seq, first_seq + 1);
      wait_position(c, longint'(first_seq + 1) * spsf + spsf / 4);
      reg_read(carrier_base(c) + REG_TRK_FREQ, value);
      value = ((value - freq_word(true_cfo)) <<< 8) >>> 8;
      if (value > freq_word(50.0) || value < -freq_word(50.0))
        fail($sformatf("round %0d: TRK_FREQ %0d words from the offset after the acquisition", round, value));
      wait_position(c, longint'(first_seq + 1) * spsf + spsf / 2);
      $display("round %0d: %0d monitor mismatches", round, monitor_mismatches() - mismatches_before);
      seq = first_seq;
    end
    wait_position(c, longint'(seq + 2) * spsf);
    wait_drained(c, 2 * SUBFRAME_CYCLES);
    check_counters(c, 0, 0, 0, 0);
  endtask

  function automatic longint monitor_mismatches();
    longint total = 0;
`ifdef MQR_MONITORS
    for (int u = 0; u < $size(dut.u_rx.u_monitors.mismatches); u++) total += dut.u_rx.u_monitors.mismatches[u];
`endif
    return total;
  endfunction

  // search input
  task automatic search_input(output longint base_index);
    reg_write(carrier_base(0) + REG_GAIN, gain_word);
    reg_write(carrier_base(0) + REG_DC_SHIFT, dc_shift);
    enable_input(0, base_index);
  endtask

  // reset or drain during a PSS search, then during an SSS detection, then a whole search
  task automatic test_search_event(bit use_reset);
    longint base_index;
    longint enable_cycle;
    longint idle_cycle;
    int value;
    int resyncs;
    int cell_id = 301;
    int epoch = 0;
    int staged_address = carrier_base(0) + REG_DESC_RB0 + 8;
    int staged_value = 'h0F0F_A5A5;
    int half_frame = FRAME_TS / 2;
    for (int s = 0; s < 100; s++) begin
      plan[0].push_back(sf_plan(2, 1, 0, all_rbs()));
      plan[0][s].push = 0;
    end
    open_transmitter(0, cell_id, 3, CHANNEL_MULTIPATH, 5.0, 2000.0, 0.0, 20.0);
    initialize();
    search_input(base_index);
    for (int phase = 0; phase < 3; phase++) begin
      // start shortly before a half-frame wrap of the sample counter, to keep the wait for it short
      while ((drv_position(0) - base_index) % half_frame < half_frame - 4000) wait_cycles(100);
      reg_write(REG_SEARCH_CFG, 0 | (1 << 8) | (search_threshold << 16));
      reg_write(REG_SEARCH_CTRL, 1);
      $display("search %0d started at cycle %0d", phase, cycle);
      if (phase == 2) break;
      if (phase == 0) begin
        wait_cycles(2 * SUBFRAME_CYCLES + $urandom_range(SUBFRAME_CYCLES));
        reg_read(REG_SEARCH_STATUS, value);
        if (value[2:0] != 3'b001) fail($sformatf("SEARCH_STATUS 0x%08x, expected the PSS search busy", value));
      end else begin
        longint start = cycle;
        do begin
          wait_cycles(5000);
          reg_read(REG_SEARCH_STATUS, value);
        end while (!value[1] && cycle - start < 20 * SUBFRAME_CYCLES);
        wait_cycles(SUBFRAME_CYCLES / 4 + $urandom_range(SUBFRAME_CYCLES / 4));
        reg_read(REG_SEARCH_STATUS, value);
        if (value[2:0] != 3'b011) fail($sformatf("SEARCH_STATUS 0x%08x, expected the SSS detection busy", value));
      end
      $display("%s during search %0d at cycle %0d, SEARCH_STATUS 0x%08x", use_reset ? "reset" : "drain", phase,
               cycle, value);

      isr_enable = 0;
      direct_begin();
      drv_allow_stall(0, 1);
      if (use_reset) begin
        rst_n <= 0;
        @(posedge clk);
        quiet <= '1;
        repeat (7) @(posedge clk);
        first_cycle_after_reset(staged_address, staged_value);
        direct_end();
        isr_enable = 1;
        check_reset_values(staged_address, staged_value);
        initialize();
        quiet = '0;
        search_input(base_index);
      end else begin
        direct_drain(0, enable_cycle);
        epoch = !epoch;
        resyncs = drv_resyncs(0);
        enable_after_drain(0, epoch, enable_cycle, idle_cycle);
        direct_end();
        isr_enable = 1;
        restart_input(0, resyncs, base_index);
        // software stops the interrupted search
        reg_write(REG_SEARCH_CTRL, 2);
        reg_read(REG_SEARCH_STATUS, value);
        if (value[0]) fail($sformatf("SEARCH_STATUS 0x%08x after the abort, expected not busy", value));
      end
    end

    begin
      bit done = 0;
      longint start = cycle;
      int result;
      int frame_time;
      int expected_time;
      int error_ts;
      int fhyp = 1;
      int first_rx;
      fork
        begin
          @(search_done);
          done = 1;
        end
      join_none
      while (!done && cycle - start < 50 * SUBFRAME_CYCLES) wait_cycles(1000);
      if (!done) begin
        fail("search after the reset never finished");
        return;
      end
      reg_read(REG_SSS_RESULT, result);
      reg_read(REG_SSS_TIME, frame_time);
      expected_time = frame_offset_of(0, base_index);
      error_ts = frame_time - expected_time;
      if (error_ts > FRAME_TS / 2) error_ts -= FRAME_TS;
      if (error_ts < -FRAME_TS / 2) error_ts += FRAME_TS;
      $display("search: SSS_RESULT 0x%08x, frame time %0d, expected %0d", result, frame_time, expected_time);
      if (!result[0] || result[24:16] != cell_id || result[1])
        fail($sformatf("SSS_RESULT 0x%08x, expected cell %0d found with normal CP", result, cell_id));
      if (error_ts > 16 || error_ts < -16)
        fail($sformatf("frame time %0d, expected %0d (error %0d Ts)", frame_time, expected_time, error_ts));
      if (mqr_monitors_pkg::sss_monitor_on && mqr_monitors_pkg::sss_compared != 1)
        fail($sformatf("%0d SSS results compared with the model, expected 1", mqr_monitors_pkg::sss_compared));

      // reception on the result, the first subframe on the coarse frequency
      for (int i = 7; i >= 0; i--) begin
        reg_read(REG_CAND_INFO + 16 * i, value);
        if (value[0] && value[5:4] == result[24:16] % 3) fhyp = value[9:8];
      end
      configure_carrier(0, result[24:16]);
      reg_write(carrier_base(0) + REG_FRAME_OFFSET, frame_time);
      reg_write(carrier_base(0) + REG_FREQ_INIT, freq_word((fhyp - 1) * 9000.0));
      first_rx = next_seq(0);
      if (first_rx + 2 >= plan[0].size()) begin
        fail("search took longer than the plan");
        return;
      end
      for (int s = first_rx; s < first_rx + 2; s++) plan[0][s].push = 1;
      plan[0][first_rx].check_signs = 0;
      receive(0, first_rx, first_rx + 1);
      wait_position(0, longint'(first_rx + 2) * spsf);
      wait_drained(0, 2 * SUBFRAME_CYCLES);
    end
  endtask
