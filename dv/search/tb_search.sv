module tb_search;
  import "DPI-C" function chandle mqr_tx_dpi_new(input int seed, input int bw, input int cp_ext, input int cell_id,
                                                 input int num_rx, input int first_sf);
  import "DPI-C" function void mqr_tx_dpi_channel(input chandle tx, input int profile, input real doppler_hz,
                                                  input real cfo_hz, input real drift_ppm, input real snr_db,
                                                  input real backoff_db);
  import "DPI-C" function void mqr_tx_dpi_tdd(input chandle tx, input int tdd);
  import "DPI-C" function int mqr_tx_dpi_push(input chandle tx, input int ports, input int cfi, input int scheme,
                                              input int layers, input int mod0, input int mod1, input int pmi,
                                              input int pa, input int pb, input int rb0, input int rb1,
                                              input int rb2, input int rb3);
  import "DPI-C" function string mqr_tx_dpi_error(input chandle tx);
  import "DPI-C" function int mqr_tx_dpi_step(input chandle tx, output int lane0, output int lane1,
                                              output int lane2, output int lane3);
  import "DPI-C" function int mqr_tx_dpi_samples_per_subframe(input chandle tx);
  import "DPI-C" function void mqr_tx_dpi_release(input chandle tx, input int seq);

  localparam int NUM_ANTENNAS = 4;
  localparam int LANES = 8;
  localparam int SAMPLE_PERIOD = 10;
  localparam int FRAME_TS = 307200;
  localparam int SUBFRAME_CYCLES = 307200;
  localparam int SETUP_SAMPLES = 100;

  // registers
  localparam int REG_IRQ_STATUS = 'h004;
  localparam int REG_IRQ_ENABLE = 'h008;
  localparam int REG_SEARCH_CTRL = 'h010;
  localparam int REG_SEARCH_CFG = 'h014;
  localparam int REG_SEARCH_STATUS = 'h018;
  localparam int REG_SEARCH_OVERRUNS = 'h01C;
  localparam int REG_SSS_RESULT = 'h020;
  localparam int REG_SSS_TIME = 'h024;
  localparam int REG_SSS_METRIC = 'h028;
  localparam int REG_CAND_INFO = 'h080;
  localparam int REG_CAND_TIME = 'h084;
  localparam int REG_CAND_METRIC = 'h088;
  localparam int REG_LANE_STATUS = 'h100;
  localparam int CARRIER0 = 'h400;
  localparam int REG_CTRL = 'h000;
  localparam int REG_CELL_CFG = 'h008;
  localparam int REG_GAIN = 'h01C;
  localparam int REG_DC_SHIFT = 'h020;

  // SEARCH_STATUS and the search bits of IRQ_STATUS
  localparam int STATUS_BUSY = 'h01;
  localparam int STATUS_PSS_DONE = 'h02;
  localparam int STATUS_DONE = 'h04;
  localparam int STATUS_FIELDS = 'h1F;
  localparam int IRQ_SEARCH_DONE = 'h1;
  localparam int IRQ_PSS_DONE = 'h2;
  localparam int IRQ_SEARCH_FIELDS = 'hF;

  localparam int BW_20MHZ = 5;
  localparam int CHANNEL_FLAT = 0;
  localparam int CHANNEL_MULTIPATH = 1;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = ~clk;

  logic [LANES*32-1:0] rx_tdata;
  logic [   LANES-1:0] rx_tvalid;
  logic [   LANES-1:0] rx_tready;
  logic [        63:0] llr_tdata;
  logic [         7:0] llr_tkeep;
  logic                llr_tlast;
  logic [        10:0] llr_tuser;
  logic                llr_tvalid;
  logic [        11:0] awaddr;
  logic [         2:0] awprot;
  logic                awvalid;
  logic                awready;
  logic [        31:0] wdata;
  logic [         3:0] wstrb;
  logic                wvalid;
  logic                wready;
  logic [         1:0] bresp;
  logic                bvalid;
  logic                bready;
  logic [        11:0] araddr;
  logic [         2:0] arprot;
  logic                arvalid;
  logic                arready;
  logic [        31:0] rdata;
  logic [         1:0] rresp;
  logic                rvalid;
  logic                rready;
  logic                irq;

  mqr_rx_large dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_rx_tdata  (rx_tdata),
      .s_axis_rx_tvalid (rx_tvalid),
      .s_axis_rx_tready (rx_tready),
      .m_axis_llr_tdata (llr_tdata),
      .m_axis_llr_tkeep (llr_tkeep),
      .m_axis_llr_tlast (llr_tlast),
      .m_axis_llr_tuser (llr_tuser),
      .m_axis_llr_tvalid(llr_tvalid),
      .m_axis_llr_tready(1'b1),
      .s_axil_awaddr    (awaddr),
      .s_axil_awprot    (awprot),
      .s_axil_awvalid   (awvalid),
      .s_axil_awready   (awready),
      .s_axil_wdata     (wdata),
      .s_axil_wstrb     (wstrb),
      .s_axil_wvalid    (wvalid),
      .s_axil_wready    (wready),
      .s_axil_bresp     (bresp),
      .s_axil_bvalid    (bvalid),
      .s_axil_bready    (bready),
      .s_axil_araddr    (araddr),
      .s_axil_arprot    (arprot),
      .s_axil_arvalid   (arvalid),
      .s_axil_arready   (arready),
      .s_axil_rdata     (rdata),
      .s_axil_rresp     (rresp),
      .s_axil_rvalid    (rvalid),
      .s_axil_rready    (rready),
      .irq              (irq)
  );

  // the sss detector's results against the model, for every search of the trial
  bind mqr_sss_detect mqr_sss_monitor #(
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_sss_monitor (.*);

  // the PSS searcher's ranked candidates against the model, for every search of the trial
  bind mqr_pss_search mqr_pss_monitor #(
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_pss_monitor (.*);

  bind mqr_rx mqr_coverage #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ANTENNAS(NUM_ANTENNAS),
      .MAX_LAYERS  (MAX_LAYERS)
  ) u_coverage (.*);

  mqr_tb_axil #(
      .ADDR_W(12)
  ) host (
      .clk    (clk),
      .rst_n  (rst_n),
      .awaddr (awaddr),
      .awprot (awprot),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wvalid (wvalid),
      .wready (wready),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready),
      .araddr (araddr),
      .arprot (arprot),
      .arvalid(arvalid),
      .arready(arready),
      .rdata  (rdata),
      .rresp  (rresp),
      .rvalid (rvalid),
      .rready (rready),
      .bus_bready(bready),
      .bus_rready(rready)
  );

  // trial settings
  int seed;
  int cell_id;
  int first_sf;
  int skip_samples;
  real cfo_hz;
  real snr_db = -6.0;
  real doppler_hz = 5.0;
  int profile = CHANNEL_FLAT;
  int halfframes = 4;
  int threshold = 96;
  int tolerance_ts = 16;
  int searches = 1;
  bit abort_in_sss;
  bit expect_none;
  bit tdd;
  bit cp_ext;
  longint watchdog_cycles;
  longint unsigned rng_state;

  function automatic longint unsigned next_random();
    longint unsigned z;
    rng_state = rng_state + 64'h9E3779B97F4A7C15;
    z = rng_state;
    z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
    z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
    return z ^ (z >> 31);
  endfunction

  function automatic int captures_of(int value);
    return value < 2 ? 2 : value > 8 ? 8 : value;
  endfunction

  function automatic real uniform();
    return real'(next_random() >> 11) / 9007199254740992.0;
  endfunction

  // transceiver: one sample on all four lanes every ten cycles
  chandle tx;
  int spsf;
  longint cycle;
  longint position = -1;
  longint base_index = -1;
  int pushed;
  int timer;
  bit streaming;
  int missed;
  int split;
  int tx_errors;

  task automatic push_subframes(int upto);
    // one port, CFI 2, QPSK on all 100 RBs, P_A 0 dB and P_B 0, so every RE has the CRS EPRE
    while (pushed <= upto) begin
      if (mqr_tx_dpi_push(tx, 1, 2, 0, 1, 0, 0, 0, 4, 0, -1, -1, -1, 'hF) != pushed) begin
        $error("transmitter refused subframe %0d: %s", pushed, mqr_tx_dpi_error(tx));
        tx_errors++;
      end
      pushed++;
    end
  endtask

  // next sample, with the subframes it needs pushed and the spent ones released
  task automatic draw_sample(output int value[4]);
    int seq;
    if ((position + 1) % spsf == 0) begin
      seq = int'((position + 1) / spsf);
      push_subframes(seq + 1);
      if (seq >= 2) mqr_tx_dpi_release(tx, seq - 2);
    end
    if (mqr_tx_dpi_step(tx, value[0], value[1], value[2], value[3]) != 0) begin
      $error("transmitter failed: %s", mqr_tx_dpi_error(tx));
      tx_errors++;
    end
    position = position + 1;
  endtask

  always @(posedge clk) begin
    logic [LANES-1:0] taken;
    int value[4];
    cycle <= cycle + 1;
    taken = rx_tvalid & rx_tready;
    if (taken != '0 && taken != rx_tvalid) split++;
    if (taken[0] && base_index < 0) base_index = position;
    rx_tvalid <= rx_tvalid & ~taken;

    if (streaming) begin
      if (timer == 0) begin
        if (base_index >= 0 && (rx_tvalid & ~taken) != '0) missed++;
        draw_sample(value);
        for (int lane = 0; lane < NUM_ANTENNAS; lane++) rx_tdata[32*lane+:32] <= value[lane];
        rx_tvalid <= {{(LANES - NUM_ANTENNAS) {1'b0}}, {NUM_ANTENNAS{1'b1}}};
        timer = SAMPLE_PERIOD - 1;
      end else begin
        timer = timer - 1;
      end
    end
  end

  // register access
  int bus_errors;

  task automatic reg_write(int address, int data);
    int resp;
    host.write(address, data, resp);
    if (resp != 0) begin
      $error("write of 0x%08x to 0x%03x answered %0d", data, address, resp);
      bus_errors++;
    end
  endtask

  task automatic reg_read(int address, output int data);
    int resp;
    host.read(address, data, resp);
    if (resp != 0) begin
      $error("read of 0x%03x answered %0d", address, resp);
      bus_errors++;
    end
  endtask

  // frame start of the transmitter against the carrier's sample counter
  function automatic int expected_frame_time();
    longint frame_start = longint'((10 - first_sf) % 10) * spsf;
    longint offset = (frame_start - base_index) % FRAME_TS;
    if (offset < 0) offset += FRAME_TS;
    return int'(offset);
  endfunction

  // search status, lost instants and input overflows at a point where the specification fixes them
  task automatic check_search_state(input string point, input int expected_status, input int expected_irq,
                                    inout string reason, inout bit correct);
    int status, overruns, interrupts, lane_status;
    reg_read(REG_SEARCH_STATUS, status);
    reg_read(REG_SEARCH_OVERRUNS, overruns);
    reg_read(REG_IRQ_STATUS, interrupts);
    if ((status & STATUS_FIELDS) != expected_status) begin
      reason = $sformatf("%s,%s:status-0x%0x-expected-0x%0x", reason, point, status & STATUS_FIELDS, expected_status);
      correct = 0;
    end
    if (overruns != 0) begin
      reason = $sformatf("%s,%s:overruns-%0d-expected-0", reason, point, overruns);
      correct = 0;
    end
    if ((interrupts & IRQ_SEARCH_FIELDS) != expected_irq) begin
      reason = $sformatf("%s,%s:irq-0x%0x-expected-0x%0x", reason, point, interrupts & IRQ_SEARCH_FIELDS,
                         expected_irq);
      correct = 0;
    end

    // at 20 MHz no instant can be lost unless an input sample was dropped
    for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
      reg_read(REG_LANE_STATUS + 4 * lane, lane_status);
      if (lane_status[31:16] != 0) begin
        reason = $sformatf("%s,%s:lane-%0d-overflows-%0d", reason, point, lane, lane_status[31:16]);
        correct = 0;
      end
    end
  endtask

  task automatic set_up();
    int skipped[4];
    tx = mqr_tx_dpi_new(seed, BW_20MHZ, int'(cp_ext), cell_id, NUM_ANTENNAS, first_sf);
    if (tx == null) $fatal(1, "transmitter refused its set-up");
    mqr_tx_dpi_tdd(tx, int'(tdd));
    mqr_tx_dpi_channel(tx, profile, doppler_hz, cfo_hz, 0.0, snr_db, 12.0);
    spsf = mqr_tx_dpi_samples_per_subframe(tx);
    push_subframes(1);

    // the carrier takes no sample before its enable, so the samples skipped
    // are drawn in zero time, but for the last SETUP_SAMPLES, which stream
    // during the reset and the register writes as before
    while (position < skip_samples - SETUP_SAMPLES) draw_sample(skipped);

    rst_n = 0;
    repeat (20) @(posedge clk);
    rst_n <= 1;
    repeat (2) @(posedge clk);
    streaming = 1;

    reg_write(REG_IRQ_ENABLE, 1);
    // the CP type is left for the search to find
    reg_write(CARRIER0 + REG_CELL_CFG, (BW_20MHZ << 16) | (int'(tdd) << 13));
    reg_write(CARRIER0 + REG_GAIN, 4096);
    reg_write(CARRIER0 + REG_DC_SHIFT, 0);
    reg_write(REG_SEARCH_CFG, 0 | (halfframes << 8) | (threshold << 16));

    // random frame timing: the counter starts at the first sample after the enable
    if (skip_samples > SETUP_SAMPLES && position >= skip_samples) $fatal(1, "the set-up outlasted the %0d samples streamed before the enable", SETUP_SAMPLES);
    while (position < skip_samples) @(posedge clk);
    reg_write(CARRIER0 + REG_CTRL, 1);
    while (base_index < 0) @(posedge clk);
  endtask

  // a search stopped while the SSS detector transforms its first capture, then no result
  task automatic aborted_search(output bit ok, output string reason);
    int status, info, time_ts, value;
    longint search_start, seen, pss_start, abort_at;
    ok = 0;
    reg_write(REG_SEARCH_CTRL, 1);
    search_start = cycle;
    status = 0;
    while (!status[1] && cycle - search_start < watchdog_cycles) begin
      repeat (2000) @(posedge clk);
      reg_read(REG_SEARCH_STATUS, status);
    end
    if (!status[1]) begin
      reason = "abort-case:no-pss-done";
      return;
    end
    seen = position;
    reg_read(REG_CAND_INFO, info);
    reg_read(REG_CAND_TIME, time_ts);
    if (!info[0]) begin
      reason = "abort-case:no-candidate";
      return;
    end

    // first PSS of candidate 0 whose SSS window opens after the list ended, with a margin for the poll
    pss_start = base_index + time_ts;
    while (pss_start - 2560 - 400 <= seen) pss_start += FRAME_TS / 2;
    // the capture ends with the PSS, and its transform takes about 96,000 cycles
    abort_at = pss_start + 2048 + 4000;
    while (position < abort_at) @(posedge clk);
    reg_write(REG_SEARCH_CTRL, 2);
    $display("search 0 aborted at cycle %0d, %0d samples after the end of the first capture's PSS (sample %0d)",
             cycle, position - pss_start - 2048, pss_start + 2048);

    // the transform, the hypothesis test and the selection would have ended well within this wait
    repeat (250000) @(posedge clk);
    reg_read(REG_SEARCH_STATUS, status);
    reg_read(REG_IRQ_STATUS, value);
    if (status[0] || status[2]) reason = $sformatf("abort-case:status-0x%0x-after-abort", status);
    else if (value[0] || irq) reason = "abort-case:search-done-after-abort";
    else begin
      reason = "ok";
      ok = 1;
    end
    // an abort clears nothing, so the finished PSS search stays reported
    check_search_state("abort", STATUS_PSS_DONE, IRQ_PSS_DONE, reason, ok);
    reg_write(REG_IRQ_STATUS, IRQ_SEARCH_DONE | IRQ_PSS_DONE);
  endtask

  // one search from START to the SEARCH_DONE interrupt, judged against the transmitter and the model
  task automatic one_search(input int number, output bit correct, output string reason);
    int value, result, frame_time, metric, status;
    int expected_time, error_ts, got_cell, compared, pss_compared, listed;
    longint search_start;
    bit done;

    compared = mqr_monitors_pkg::sss_compared;
    pss_compared = mqr_pss_monitor_pkg::pss_compared;
    reg_write(REG_SEARCH_CTRL, 1);
    search_start = cycle;
    if (number > 0) begin
      // the start clears the done bits and the result of the search before
      reg_read(REG_SEARCH_STATUS, status);
      reg_read(REG_SSS_RESULT, result);
      correct = 1;
      reason = "after-start";
      if (status[2] || result != 0) begin
        correct = 0;
        reason = $sformatf("start-kept-status-0x%0x-result-0x%0x", status, result);
      end
      check_search_state("start", STATUS_BUSY, 0, reason, correct);
      if (!correct) begin
        $display("%s seed=%0d cell=%0d sf0=%0d cfo=%0.1f result=FAIL reason=%s",
                 number + 1 < searches ? $sformatf("SEARCH %0d", number) : "TRIAL", seed, cell_id, first_sf, cfo_hz,
                 reason);
        return;
      end
    end

    done = 0;
    while (!done && cycle - search_start < watchdog_cycles) begin
      @(posedge clk);
      if (irq) done = 1;
    end
    expected_time = expected_frame_time();

    if (!done) begin
      reg_read(REG_SEARCH_STATUS, status);
      $display("%s seed=%0d cell=%0d sf0=%0d cfo=%0.1f expected_time=%0d cycles=%0d result=FAIL reason=watchdog status=0x%0x",
               number + 1 < searches ? $sformatf("SEARCH %0d", number) : "TRIAL", seed, cell_id, first_sf, cfo_hz,
               expected_time, cycle - search_start, status);
      show_candidates();
      correct = 0;
      reason = "watchdog";
      return;
    end

    reg_read(REG_IRQ_STATUS, value);
    reg_read(REG_SEARCH_STATUS, status);
    reg_read(REG_SSS_RESULT, result);
    reg_read(REG_SSS_TIME, frame_time);
    reg_read(REG_SSS_METRIC, metric);
    listed = 0;
    for (int i = 0; i < 8; i++) begin
      reg_read(REG_CAND_INFO + 16 * i, value);
      if (value[0]) listed++;
    end
    reg_read(REG_IRQ_STATUS, value);
    got_cell = result[24:16];
    error_ts = frame_time - expected_time;
    if (error_ts > FRAME_TS / 2) error_ts -= FRAME_TS;
    if (error_ts < -FRAME_TS / 2) error_ts += FRAME_TS;

    correct = 0;
    if (!value[0] || !status[2]) reason = "irq-without-done";
    else if (expect_none) begin
      // a signal below the threshold: done, and no cell found
      reason = result[0] ? "found-unexpectedly" : "none-ok";
      correct = !result[0];
    end else if (!result[0]) reason = "not-found";
    else if (got_cell != cell_id) reason = "wrong-cell";
    else if (result[1] != cp_ext) reason = cp_ext ? "normal-cp" : "extended-cp";
    else if (error_ts > tolerance_ts || error_ts < -tolerance_ts) reason = "wrong-time";
    else begin
      reason = "ok";
      correct = 1;
    end
    // the monitor compares each result with the model; switched off, that is said in the line
    if (!mqr_monitors_pkg::sss_monitor_on) begin
      reason = {reason, ",model-check-off"};
      // only the monitor's own plusargs may switch it off
      if (!$test$plusargs("mon_none") && !$test$plusargs("mon_off_sss")) correct = 0;
    end else if (mqr_monitors_pkg::sss_compared != compared + 1) begin
      reason = {reason, ",model-not-compared"};
      correct = 0;
    end else if (mqr_monitors_pkg::sss_mismatched != 0) begin
      reason = {reason, ",model-mismatch"};
      correct = 0;
    end
    if (!mqr_pss_monitor_pkg::pss_monitor_on) begin
      reason = {reason, ",pss-check-off"};
      if (!$test$plusargs("mon_none") && !$test$plusargs("mon_off_pss")) correct = 0;
    end else if (mqr_pss_monitor_pkg::pss_compared != pss_compared + 1) begin
      reason = {reason, ",pss-not-compared"};
      correct = 0;
    end else if (mqr_pss_monitor_pkg::pss_mismatched != 0) begin
      reason = {reason, ",pss-mismatch"};
      correct = 0;
    end

    check_search_state("end", STATUS_PSS_DONE | STATUS_DONE, IRQ_PSS_DONE | IRQ_SEARCH_DONE, reason, correct);
    // a search without a cell reports zero outputs of the SSS detector
    if (expect_none && (result != 0 || frame_time != 0 || metric != 0)) begin
      reason = $sformatf("%s,no-cell-result-0x%0x-time-%0d-metric-%0d", reason, result, frame_time, metric);
      correct = 0;
    end

    if (missed != 0 || split != 0 || tx_errors != 0 || bus_errors != 0 || host.errors != 0) begin
      reason = $sformatf("%s,stream-missed=%0d,split=%0d,tx=%0d,bus=%0d", reason, missed, split, tx_errors,
                         bus_errors + host.errors);
      correct = 0;
    end

    $display("%s seed=%0d cell=%0d sf0=%0d cfo=%0.1f expected_time=%0d found=%0d got_cell=%0d frame_time=%0d error_ts=%0d metric=%0d candidates=%0d cycles=%0d result=%s reason=%s",
             number + 1 < searches ? $sformatf("SEARCH %0d", number) : "TRIAL", seed, cell_id, first_sf, cfo_hz,
             expected_time, result[0], got_cell, frame_time, error_ts, metric, listed, cycle - search_start,
             correct ? "PASS" : "FAIL", reason);
    if (!correct) show_candidates();

    // the next search starts from cleared interrupts
    reg_write(REG_IRQ_STATUS, IRQ_SEARCH_DONE | IRQ_PSS_DONE);
  endtask

  task automatic run_trial();
    bit ok;
    string reason;
    set_up();
    if (abort_in_sss) begin
      aborted_search(ok, reason);
      if (!ok) begin
        $display("TRIAL seed=%0d cell=%0d sf0=%0d cfo=%0.1f result=FAIL reason=%s", seed, cell_id, first_sf,
                 cfo_hz, reason);
        show_candidates();
        return;
      end
    end
    for (int n = 0; n < searches; n++) begin
      one_search(n, ok, reason);
      if (!ok) begin
        if (n + 1 < searches)
          $display("TRIAL seed=%0d cell=%0d sf0=%0d cfo=%0.1f result=FAIL reason=search-%0d:%s", seed, cell_id,
                   first_sf, cfo_hz, n, reason);
        return;
      end
    end
  endtask

  task automatic show_candidates();
    int info, time_ts, metric;
    for (int i = 0; i < 8; i++) begin
      reg_read(REG_CAND_INFO + 16 * i, info);
      if (!info[0]) break;
      reg_read(REG_CAND_TIME + 16 * i, time_ts);
      reg_read(REG_CAND_METRIC + 16 * i, metric);
      $display("candidate %0d: root %0d fhyp %0d time %0d metric %0d", i, info[5:4], info[9:8], time_ts, metric);
    end
  endtask

  initial begin
    string channel;
    rx_tdata = '0;
    rx_tvalid = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("snr=%f", snr_db));
    void'($value$plusargs("halfframes=%d", halfframes));
    void'($value$plusargs("threshold=%d", threshold));
    if ($value$plusargs("channel=%s", channel) && channel == "multipath") profile = CHANNEL_MULTIPATH;
    void'($value$plusargs("doppler=%f", doppler_hz));
    void'($value$plusargs("searches=%d", searches));
    abort_in_sss = $test$plusargs("abort_in_sss");
    expect_none = $test$plusargs("expect_none");
    tdd = $test$plusargs("tdd");
    cp_ext = $test$plusargs("cp_ext");
    // the wait for a wrap, the PSS half-frames, then eight candidates of C + 1 half-frames each, and one spare
    if (!$value$plusargs("watchdog=%d", watchdog_cycles))
      watchdog_cycles = longint'(2 + halfframes + 8 * (captures_of(halfframes) + 1)) * 5 * SUBFRAME_CYCLES;

    rng_state = 64'(seed) * 64'h100000001B3 + 64'h5EA2C4;
    cell_id = int'(next_random() % 504);
    first_sf = int'(next_random() % 10);
    skip_samples = int'(next_random() % 30720);
    cfo_hz = (2.0 * uniform() - 1.0) * 13500.0;
    void'($value$plusargs("cfo=%f", cfo_hz));
    $display("search trial: seed %0d, cell %0d, first subframe %0d, %0d samples skipped, CFO %0.1f Hz, SNR %0.1f dB, %s channel, %0d half-frames, threshold %0d, watchdog %0d cycles, %s, %s CP",
             seed, cell_id, first_sf, skip_samples, cfo_hz, snr_db, profile == CHANNEL_FLAT ? "flat" : "multipath",
             halfframes, threshold, watchdog_cycles, tdd ? "TDD" : "FDD", cp_ext ? "extended" : "normal");
    if (searches > 1 || abort_in_sss)
      $display("directed: %0d searches back to back%s", searches,
               abort_in_sss ? ", after one aborted inside the SSS transform" : "");

    run_trial();
    $finish;
  end

endmodule
