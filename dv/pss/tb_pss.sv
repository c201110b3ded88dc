`include "mqr_defs.vh"

module tb_pss;

  localparam int NA = 2;
  localparam int SPACING = 150;
  localparam int LEAD_INSTANTS = 120;
  localparam int PHASE_TS = 5;
  localparam int FIRST_TIME = 153600 - 16 * LEAD_INSTANTS + PHASE_TS;
  localparam int ARM_START = 20;
  localparam int ARM_ABORT = 40;
  localparam int RUN_START = 60;
  localparam int RUN_ABORT = 2000;
  localparam int FIRST_START = 2100;
  localparam int RESTART = 5000;
  localparam int SEARCH_WRAP = LEAD_INSTANTS + 9600;

  import "DPI-C" function int tb_pss_build(
    input int  seed,
    input int  num_antennas,
    input int  num_instants,
    input int  first_time,
    input int  root,
    input int  true_time,
    input real freq_hz,
    input real amplitude,
    input real noise_sigma
  );
  import "DPI-C" function int tb_pss_sample(
    input int instant,
    input int ant
  );
  import "DPI-C" function int tb_pss_time(input int instant);
  import "DPI-C" function int tb_pss_corr_float(
    input int instant,
    input int ant,
    input int block,
    input int corr_i,
    input int corr_q
  );
  import "DPI-C" function int tb_pss_corr_exact(
    input int instant,
    input int ant,
    input int block,
    input int corr_i,
    input int corr_q
  );
  import "DPI-C" function int tb_pss_model_search(
    input int num_instants,
    input int start_instant,
    input int halfframes,
    input int thresh
  );
  import "DPI-C" function int tb_pss_model_cand(
    input int index,
    input int field
  );

  logic                         clk;
  logic                         rst_n;
  logic                         cfg_search_start;
  logic                         cfg_search_abort;
  logic [`MQR_HALFFRAMES_W-1:0] cfg_search_halfframes;
  logic [    `MQR_THRESH_W-1:0] cfg_search_thresh;
  logic                         s_srch_valid;
  logic [       `MQR_ANT_W-1:0] s_srch_ant;
  logic [    `MQR_SAMPLE_W-1:0] s_srch_data;
  logic [     `MQR_COUNT_W-1:0] s_srch_time;
  logic                         m_cand_valid;
  logic [  `MQR_CAND_IDX_W-1:0] m_cand_idx;
  logic [      `MQR_ROOT_W-1:0] m_cand_root;
  logic [      `MQR_TIME_W-1:0] m_cand_time;
  logic [      `MQR_FHYP_W-1:0] m_cand_fhyp;
  logic [    `MQR_METRIC_W-1:0] m_cand_metric;
  logic                         pss_done;
  logic                         pss_busy;
  logic                         pss_overrun;
  logic                         pss_failed;

  mqr_pss_search #(
      .NUM_ANTENNAS(NA)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_search_start     (cfg_search_start),
      .cfg_search_abort     (cfg_search_abort),
      .cfg_search_halfframes(cfg_search_halfframes),
      .cfg_search_thresh    (cfg_search_thresh),
      .s_srch_valid         (s_srch_valid),
      .s_srch_ant           (s_srch_ant),
      .s_srch_data          (s_srch_data),
      .s_srch_time          (s_srch_time),
      .m_cand_valid         (m_cand_valid),
      .m_cand_idx           (m_cand_idx),
      .m_cand_root          (m_cand_root),
      .m_cand_time          (m_cand_time),
      .m_cand_fhyp          (m_cand_fhyp),
      .m_cand_metric        (m_cand_metric),
      .pss_done             (pss_done),
      .pss_busy             (pss_busy),
      .pss_overrun          (pss_overrun),
      .pss_failed           (pss_failed)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int passed;
  int failed;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  // search stream
  int instants_sent;

  int num_instants;
  int halfframes;
  int thresh;
  longint watchdog_cycles;

  task automatic drive_stream();
    for (int i = 0; i < num_instants; i++) begin
      for (int a = 0; a < NA; a++) begin
        @(posedge clk);
        s_srch_valid <= 1'b1;
        s_srch_ant   <= a[`MQR_ANT_W-1:0];
        s_srch_data  <= tb_pss_sample(i, a);
        s_srch_time  <= tb_pss_time(i);
      end
      @(posedge clk);
      s_srch_valid <= 1'b0;
      instants_sent = i + 1;
      repeat (SPACING - NA - 1) @(posedge clk);
    end
  endtask

  // correlator probes
  logic [17:0] probe_i[NA];
  logic [17:0] probe_q[NA];

  for (genvar a = 0; a < NA; a++) begin : g_probe
    assign probe_i[a] = u_dut.g_ant[a].u_corr.corr_i;
    assign probe_q[a] = u_dut.g_ant[a].u_corr.corr_q;
  end

  int instants_seen;
  int corr_instant;
  int corr_float_bad;
  int corr_exact_bad;
  int corr_count;

  always @(posedge clk) begin
    if (rst_n && u_dut.corr_valid) begin
      if (u_dut.corr_block == 4'd0) begin
        corr_instant = instants_seen - 1;
      end
      for (int a = 0; a < NA; a++) begin
        int ci;
        int cq;
        ci = $signed(probe_i[a]);
        cq = $signed(probe_q[a]);
        corr_count++;
        if (!tb_pss_corr_float(corr_instant, a, u_dut.corr_block, ci, cq)) begin
          if (corr_float_bad < 5) begin
            $display("correlator off the reference: instant %0d ant %0d block %0d (%0d, %0d)",
                     corr_instant, a, u_dut.corr_block, ci, cq);
          end
          corr_float_bad++;
        end
        if (!tb_pss_corr_exact(corr_instant, a, u_dut.corr_block, ci, cq)) begin
          if (corr_exact_bad < 5) begin
            $display("correlator differs from the model: instant %0d ant %0d block %0d (%0d, %0d)",
                     corr_instant, a, u_dut.corr_block, ci, cq);
          end
          corr_exact_bad++;
        end
      end
    end
    if (rst_n && u_dut.instant) begin
      instants_seen++;
    end
  end

  // candidate monitor
  int cand_count;
  int cand_root[8];
  int cand_time[8];
  int cand_fhyp[8];
  int cand_metric[8];
  int cand_idx_bad;
  int done_count;
  int done_gap_bad;
  bit last_was_cand;
  longint cycle;

  // cycle of the last beat of every instant, and what the DUT saw in the cycle of an abort
  longint instant_end[$];
  longint first_cand_cycle[$];
  longint done_cycle[$];
  int abort_cand_idx = -1;
  bit abort_with_cand = 0;

  always @(posedge clk) begin
    cycle++;
    if (rst_n && s_srch_valid && s_srch_ant == NA - 1) instant_end.push_back(cycle);
    if (rst_n && m_cand_valid && m_cand_idx == '0) first_cand_cycle.push_back(cycle);
    if (rst_n && pss_done) done_cycle.push_back(cycle);
    if (rst_n && cfg_search_abort) begin
      abort_with_cand = m_cand_valid;
      abort_cand_idx = m_cand_idx;
    end
    if (rst_n && m_cand_valid) begin
      if (cand_count < 8) begin
        if (m_cand_idx != cand_count[`MQR_CAND_IDX_W-1:0]) begin
          cand_idx_bad++;
        end
        cand_root[cand_count]   = m_cand_root;
        cand_time[cand_count]   = m_cand_time;
        cand_fhyp[cand_count]   = m_cand_fhyp;
        cand_metric[cand_count] = m_cand_metric;
      end
      cand_count++;
    end
    if (rst_n && pss_done) begin
      done_count++;
      if (cand_count > 0 && !last_was_cand) begin
        done_gap_bad++;
      end
    end
    last_was_cand = rst_n && m_cand_valid;
  end

  always @(posedge clk) begin
    if (cycle > watchdog_cycles) begin
      $display("watchdog: no result after %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $error("watchdog");
      $finish;
    end
  end

  task automatic pulse_start();
    @(posedge clk);
    cfg_search_start <= 1'b1;
    @(posedge clk);
    cfg_search_start <= 1'b0;
  endtask

  task automatic pulse_abort();
    @(posedge clk);
    cfg_search_abort <= 1'b1;
    @(posedge clk);
    cfg_search_abort <= 1'b0;
  endtask

  task automatic wait_instants(input int count);
    wait (instants_sent == count);
    repeat (50) @(posedge clk);
  endtask

  // the instant of the second wrap after an instant: it ends the pass of a one-half-frame search
  function automatic int second_wrap(int after);
    int wraps = 0;
    for (int i = after + 1; i < num_instants; i++) begin
      if ((tb_pss_time(i) & 'h7FFFF) % 153600 < (tb_pss_time(i - 1) & 'h7FFFF) % 153600) wraps++;
      if (wraps == 2) return i;
    end
    return num_instants - 1;
  endfunction

  // a search on noise with a threshold of 0 sends eight candidates and then pss_done; a second search,
  // started right after it, is aborted in the cycle of its eighth candidate
  task automatic run_abort_eighth();
    int start_instant, wrap_a, wrap_b, expected;
    longint latency, abort_cycle;
    int cands_before, done_before;
    wait_instants(ARM_START);
    start_instant = instants_sent;
    pulse_start();
    wait (done_count == 1);
    @(negedge clk);
    check(cand_count == 8, $sformatf("eight candidates on noise at threshold 0, got %0d", cand_count));
    check(done_cycle[0] == first_cand_cycle[0] + 8, "pss_done in the cycle after the eighth candidate");
    expected = tb_pss_model_search(num_instants, start_instant, 1, 0);
    check(expected == 8, $sformatf("model candidate count %0d", expected));
    for (int c = 0; c < expected && c < cand_count; c++)
      check(cand_root[c] == tb_pss_model_cand(c, 0) && cand_time[c] == tb_pss_model_cand(c, 1) &&
            cand_fhyp[c] == tb_pss_model_cand(c, 2) && cand_metric[c] == tb_pss_model_cand(c, 3),
            $sformatf("candidate %0d: %0d %0d %0d %0d against the model", c, cand_root[c], cand_time[c],
                      cand_fhyp[c], cand_metric[c]));

    // the instant that ended the pass is the second wrap after the start
    wrap_a = second_wrap(start_instant);
    latency = first_cand_cycle[0] - instant_end[wrap_a];
    $display("first candidate %0d cycles after the last beat of instant %0d, which ended the pass", latency, wrap_a);

    // the second search ends its pass two wraps later
    start_instant = instants_sent;
    pulse_start();
    wrap_b = second_wrap(start_instant);
    wait (instant_end.size() > wrap_b);
    abort_cycle = instant_end[wrap_b] + latency + 7;
    while (cycle < abort_cycle - 1) @(negedge clk);
    cfg_search_abort = 1'b1;
    @(negedge clk);
    cfg_search_abort = 1'b0;
    cands_before = cand_count;
    done_before = done_count;
    check(abort_with_cand && abort_cand_idx == 7, $sformatf(
          "abort in the cycle of the eighth candidate (candidate valid %0b, rank %0d)", abort_with_cand,
          abort_cand_idx));
    check(!pss_busy, "idle the cycle after the abort");
    repeat (5 * SPACING) @(posedge clk);
    @(negedge clk);
    check(cand_count == cands_before && done_count == done_before, $sformatf(
          "nothing after the abort: %0d candidates and %0d pss_done", cand_count - cands_before,
          done_count - done_before));
    check(cand_count == 16, $sformatf("eight candidates of the aborted search up to its abort, got %0d",
                                      cand_count - 8));
  endtask

  int  seed;
  bit  abort_eighth;
  int  root;
  int  true_time;
  int  expected_fhyp;
  real freq_hz;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("halfframes=%d", halfframes)) begin
      halfframes = 2;
    end
    if (!$value$plusargs("thresh=%d", thresh)) begin
      thresh = 96;
    end
    abort_eighth = $test$plusargs("abort_eighth");
    if (abort_eighth) begin
      halfframes = 1;
      thresh = 0;
    end
    num_instants = abort_eighth ? LEAD_INSTANTS + 3 * 9600 + 100 : SEARCH_WRAP + halfframes * 9600 + 100;
    watchdog_cycles = longint'(num_instants) * SPACING + 20000;
    root = seed % 3;
    true_time = 16 * ((seed * 2711) % 9600) + PHASE_TS;
    expected_fhyp = (seed / 3) % 3;
    freq_hz = (expected_fhyp - 1) * 9000.0 + 1200.0;
    $display("seed %0d: root %0d, time %0d Ts, offset %0.0f Hz, %0d half-frames, threshold %0d",
             seed, root, true_time, freq_hz, halfframes, thresh);
    check(tb_pss_build(seed, NA, num_instants, FIRST_TIME, root, true_time, freq_hz, abort_eighth ? 0.0 : 3000.0,
                       2500.0) == 0, "stimulus built");

    cfg_search_start      = 1'b0;
    cfg_search_abort      = 1'b0;
    cfg_search_halfframes = halfframes[`MQR_HALFFRAMES_W-1:0];
    cfg_search_thresh     = thresh[`MQR_THRESH_W-1:0];
    s_srch_valid          = 1'b0;
    s_srch_ant            = '0;
    s_srch_data           = '0;
    s_srch_time           = '0;
    rst_n                 = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    fork
      drive_stream();
    join_none

    if (abort_eighth) begin
      run_abort_eighth();
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) $error("tb_pss failed");
      $finish;
    end

    // searches stopped before and during their first half-frame leave nothing behind
    wait_instants(ARM_START);
    pulse_start();
    @(negedge clk);
    check(pss_busy, "busy after start");
    wait_instants(ARM_ABORT);
    pulse_abort();
    @(negedge clk);
    check(!pss_busy, "idle the cycle after an abort while armed");
    wait_instants(RUN_START);
    pulse_start();
    wait_instants(RUN_ABORT);
    check(u_dut.state_reg == 2'd2, "accumulating before the abort");
    pulse_abort();
    @(negedge clk);
    check(!pss_busy, "idle the cycle after an abort while accumulating");

    // a restart during the first half-frame begins the search again
    wait_instants(FIRST_START);
    check(cand_count == 0 && done_count == 0, "no result from the aborted searches");
    pulse_start();
    wait_instants(RESTART);
    pulse_start();
    @(negedge clk);
    check(pss_busy && u_dut.state_reg == 2'd1, "armed again after the restart");
    wait (done_count == 1);
    @(negedge clk);
    check(!pss_busy, "idle after done");

    check(cand_idx_bad == 0, "candidate ranks count up from 0");
    check(done_gap_bad == 0, "done follows the last candidate");
    check(cand_count >= 1, "at least one candidate");
    if (cand_count >= 1) begin
      check(
          cand_root[0] == root && cand_time[0] == true_time && cand_fhyp[0] == expected_fhyp,
          $sformatf(
          "strongest candidate root %0d time %0d fhyp %0d", cand_root[0], cand_time[0], cand_fhyp[0]
          ));
    end

    for (int c = 0; c < cand_count && c < 8; c++) begin
      $display("candidate %0d: root %0d time %0d fhyp %0d metric %0d", c, cand_root[c],
               cand_time[c], cand_fhyp[c], cand_metric[c]);
    end
    $display("%0d correlator outputs compared", corr_count);
    check(corr_count > 0 && corr_float_bad == 0, $sformatf(
          "%0d correlator outputs against the double-precision reference, %0d off",
          corr_count,
          corr_float_bad
          ));
    check(corr_exact_bad == 0, $sformatf(
          "%0d correlator outputs against the model, %0d differ", corr_count, corr_exact_bad));

    begin
      int expected;
      expected = tb_pss_model_search(num_instants, RESTART, halfframes, thresh);
      check(expected == cand_count, $sformatf("candidate count %0d, model %0d", cand_count, expected
            ));
      for (int c = 0; c < expected && c < cand_count; c++) begin
        check(cand_root[c] == tb_pss_model_cand(c, 0) && cand_time[c] == tb_pss_model_cand(c, 1
              ) && cand_fhyp[c] == tb_pss_model_cand(c, 2) && cand_metric[c] == tb_pss_model_cand(
              c, 3), $sformatf(
              "candidate %0d: %0d %0d %0d %0d, model %0d %0d %0d %0d",
              c,
              cand_root[c],
              cand_time[c],
              cand_fhyp[c],
              cand_metric[c],
              tb_pss_model_cand(
                  c, 0
              ),
              tb_pss_model_cand(
                  c, 1
              ),
              tb_pss_model_cand(
                  c, 2
              ),
              tb_pss_model_cand(
                  c, 3
              )
              ));
      end
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("tb_pss failed");
    end
    $finish;
  end

endmodule
