`include "mqr_defs.vh"

module tb_sss;
  import "DPI-C" function chandle mqr_tx_dpi_new(
    input int seed,
    input int bw,
    input int cp_ext,
    input int cell_id,
    input int num_rx,
    input int first_sf
  );
  import "DPI-C" function void mqr_tx_dpi_channel(
    input chandle tx,
    input int profile,
    input real doppler_hz,
    input real cfo_hz,
    input real drift_ppm,
    input real snr_db,
    input real backoff_db
  );
  import "DPI-C" function void mqr_tx_dpi_tdd(
    input chandle tx,
    input int tdd
  );
  import "DPI-C" function int mqr_tx_dpi_push(
    input chandle tx,
    input int ports,
    input int cfi,
    input int scheme,
    input int layers,
    input int mod0,
    input int mod1,
    input int pmi,
    input int pa,
    input int pb,
    input int rb0,
    input int rb1,
    input int rb2,
    input int rb3
  );
  import "DPI-C" function string mqr_tx_dpi_error(input chandle tx);
  import "DPI-C" function int mqr_tx_dpi_step(
    input chandle tx,
    output int lane0,
    output int lane1,
    output int lane2,
    output int lane3
  );
  import "DPI-C" function int mqr_tx_dpi_samples_per_subframe(input chandle tx);
  import "DPI-C" function void mqr_tx_dpi_release(
    input chandle tx,
    input int seq
  );
  import "DPI-C" function int mqr_model_sss_trace(
    input int k,
    output int unsigned words[32]
  );

  localparam int NUM_ANTENNAS = 4;
  localparam int INSTANT_CYCLES = 160;
  localparam int SAMPLE_TS = 16;
  localparam int FIRST_TS = 5;
  localparam int FRAME_TS = 307200;
  localparam int HALF_FRAME_TS = 153600;
  localparam int SAMPLES_PER_HALF_FRAME = HALF_FRAME_TS / SAMPLE_TS;
  localparam int HALF_FRAME_CYCLES = SAMPLES_PER_HALF_FRAME * INSTANT_CYCLES;
  localparam int TOLERANCE_TS = 16;
  localparam int BW_1M4 = 0;
  localparam int CHANNEL_FLAT = 0;
  localparam int CHANNEL_FLAT_FADING = 4;

  // pss distance from the start of subframe 0, 3GPP TS 36.211 section 6.11
  localparam int PSS_FDD_TS = 13312;
  localparam int PSS_TDD_NORMAL_TS = 35264;
  localparam int PSS_TDD_EXTENDED_TS = 36352;
  // sss window lead ahead of the pss as the unit captures it
  localparam int SSS_LEAD_FDD_TS = 2560;
  localparam int SSS_LEAD_TDD_TS = 7680;

  // a search starts this far ahead of the window of its first capture
  localparam int WINDOW_MARGIN_TS = 2000;
  localparam int ANY_HALF = -1;

  localparam int EXPECT_CELL = 0;
  localparam int EXPECT_NONE = 1;
  localparam int EXPECT_NO_FALSE_CELL = 2;

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  logic                         cfg_search_start = 1'b0;
  logic                         cfg_search_abort = 1'b0;
  logic                         cfg_tdd = 1'b0;
  logic [`MQR_HALFFRAMES_W-1:0] cfg_search_halfframes = '0;
  logic                         s_srch_valid = 1'b0;
  logic [       `MQR_ANT_W-1:0] s_srch_ant = '0;
  logic [    `MQR_SAMPLE_W-1:0] s_srch_data = '0;
  logic [     `MQR_COUNT_W-1:0] s_srch_time = '0;
  logic                         s_cand_valid = 1'b0;
  logic [  `MQR_CAND_IDX_W-1:0] s_cand_idx = '0;
  logic [      `MQR_ROOT_W-1:0] s_cand_root = '0;
  logic [      `MQR_TIME_W-1:0] s_cand_time = '0;
  logic [      `MQR_FHYP_W-1:0] s_cand_fhyp = '0;
  logic [    `MQR_METRIC_W-1:0] s_cand_metric = '0;
  logic                         pss_done = 1'b0;
  logic                         sss_done;
  logic                         sss_found;
  logic [   `MQR_CELL_ID_W-1:0] sss_cell_id;
  logic [      `MQR_TIME_W-1:0] sss_frame_time;
  logic                         sss_cp_ext;
  logic [    `MQR_METRIC_W-1:0] sss_metric;
  logic                         sss_busy;

  always #1 clk = ~clk;

  mqr_sss_detect #(
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_search_start     (cfg_search_start),
      .cfg_search_abort     (cfg_search_abort),
      .cfg_tdd              (cfg_tdd),
      .cfg_search_halfframes(cfg_search_halfframes),
      .s_srch_valid         (s_srch_valid),
      .s_srch_ant           (s_srch_ant),
      .s_srch_data          (s_srch_data),
      .s_srch_time          (s_srch_time),
      .s_cand_valid         (s_cand_valid),
      .s_cand_idx           (s_cand_idx),
      .s_cand_root          (s_cand_root),
      .s_cand_time          (s_cand_time),
      .s_cand_fhyp          (s_cand_fhyp),
      .s_cand_metric        (s_cand_metric),
      .pss_done             (pss_done),
      .sss_done             (sss_done),
      .sss_found            (sss_found),
      .sss_cell_id          (sss_cell_id),
      .sss_frame_time       (sss_frame_time),
      .sss_cp_ext           (sss_cp_ext),
      .sss_metric           (sss_metric),
      .sss_busy             (sss_busy)
  );

  // every result against the model
  bind mqr_sss_detect mqr_sss_monitor #(.NUM_ANTENNAS(NUM_ANTENNAS)) u_sss_monitor (.*);

  int passed;
  int failed;
  longint cycle;
  bit activity;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  // cell of the transmitter at 1.4 MHz, whose 128-point symbols are the
  // 1.92 Msps search stream itself
  chandle tx;
  chandle next_tx;
  int spsf;
  int pushed;
  longint tx_samples;
  longint tx_first_instant;
  longint instant;
  int tx_errors;
  real tone_amplitude;
  real tone_hz;

  task automatic push_subframes(int upto);
    while (pushed <= upto) begin
      if (mqr_tx_dpi_push(tx, 1, 2, 0, 1, 0, 0, 0, 4, 0, 'h3F, 0, 0, 0) != pushed) begin
        $display("transmitter refused subframe %0d: %s", pushed, mqr_tx_dpi_error(tx));
        tx_errors++;
      end
      pushed++;
    end
  endtask

  function automatic longint instant_ts(longint n);
    return FIRST_TS + SAMPLE_TS * n;
  endfunction

  function automatic logic [`MQR_COUNT_W-1:0] time_word(longint n);
    longint ts = instant_ts(n);
    logic [`MQR_FRAME_CNT_W-1:0] frame = `MQR_FRAME_CNT_W'(ts / FRAME_TS);
    logic [`MQR_TIME_W-1:0] in_frame = `MQR_TIME_W'(ts % FRAME_TS);
    return {frame, in_frame};
  endfunction

  function automatic int clip16(real value);
    longint r = longint'($floor(value + 0.5));
    if (r > 32767) r = 32767;
    if (r < -32768) r = -32768;
    return int'(r);
  endfunction

  // an interferer on top of the cell, with the sum clipped as the converter would
  function automatic int with_tone(int word, int ant, longint n);
    real phase;
    int  value_i;
    int  value_q;
    if (tone_amplitude == 0.0) return word;
    phase   = 2.0 * 3.14159265358979 * (tone_hz * real'(n) / 1.92e6 + 0.21 * ant);
    value_i = clip16(real'($signed(word[15:0])) + tone_amplitude * $cos(phase));
    value_q = clip16(real'($signed(word[31:16])) + tone_amplitude * $sin(phase));
    return {value_q[15:0], value_i[15:0]};
  endfunction

  // one instant every 160 cycles, the antennas in consecutive cycles
  int value[4];
  int beat;

  always @(posedge clk) begin
    int seq;
    if (beat == 0) begin
      if (next_tx != null) begin
        tx = next_tx;
        next_tx = null;
        spsf = mqr_tx_dpi_samples_per_subframe(tx);
        pushed = 0;
        tx_samples = 0;
        tx_first_instant = instant;
        push_subframes(1);
      end
      value = '{0, 0, 0, 0};
      if (tx != null) begin
        if (tx_samples > 0 && tx_samples % spsf == 0) begin
          seq = int'(tx_samples / spsf);
          push_subframes(seq + 1);
          if (seq >= 2) mqr_tx_dpi_release(tx, seq - 2);
        end
        if (mqr_tx_dpi_step(tx, value[0], value[1], value[2], value[3]) != 0) begin
          $display("transmitter failed: %s", mqr_tx_dpi_error(tx));
          tx_errors++;
        end
        tx_samples++;
      end
    end
    if (beat < NUM_ANTENNAS) begin
      s_srch_valid <= 1'b1;
      s_srch_ant   <= beat[`MQR_ANT_W-1:0];
      s_srch_data  <= with_tone(value[beat], beat, instant);
      s_srch_time  <= time_word(instant);
    end else begin
      s_srch_valid <= 1'b0;
    end
    if (beat == NUM_ANTENNAS) instant++;
    beat = beat == INSTANT_CYCLES - 1 ? 0 : beat + 1;
  end

  // scenario of one cell
  int cell_id;
  int first_sf;
  bit tdd;
  bit cp_ext;
  longint frame_start_ts;
  int pss_ts;

  // a new transmitter from the next instant on; with pss_target at 0 or above, from the
  // instant that puts its pss at that time in the half-frame
  task automatic new_cell(int seed, int id, int sf0, bit tdd_mode, bit extended, real cfo_hz,
                          real snr_db, real backoff_db, int profile, int pss_target);
    chandle handle;
    longint lead_samples;
    longint first;
    cell_id = id;
    first_sf = sf0;
    tdd = tdd_mode;
    cp_ext = extended;
    pss_ts = !tdd ? PSS_FDD_TS : extended ? PSS_TDD_EXTENDED_TS : PSS_TDD_NORMAL_TS;
    handle = mqr_tx_dpi_new(seed, BW_1M4, int'(extended), id, NUM_ANTENNAS, sf0);
    if (handle == null) $fatal(1, "transmitter refused its set-up");
    mqr_tx_dpi_tdd(handle, int'(tdd_mode));
    mqr_tx_dpi_channel(handle, profile, 5.0, cfo_hz, 0.0, snr_db, backoff_db);
    // subframe 0 of the transmitter starts (10 - first_sf) mod 10 subframes after its first sample
    lead_samples = longint'((10 - sf0) % 10) * mqr_tx_dpi_samples_per_subframe(handle);
    if (pss_target >= 0) begin
      if ((pss_target - FIRST_TS - pss_ts) % SAMPLE_TS != 0)
        $fatal(1, "pss target %0d off the sample grid", pss_target);
      first = ((pss_target - FIRST_TS - pss_ts) / SAMPLE_TS - lead_samples) % SAMPLES_PER_HALF_FRAME;
      first = instant + 1 + ((first - instant - 1) % SAMPLES_PER_HALF_FRAME + SAMPLES_PER_HALF_FRAME) %
          SAMPLES_PER_HALF_FRAME;
      wait (instant == first);
    end
    next_tx = handle;
    wait (next_tx == null);
    frame_start_ts = instant_ts(tx_first_instant + lead_samples) % FRAME_TS;
    $display(
        "cell %0d, first subframe %0d, %0s, %0s CP, CFO %0.0f Hz, SNR %0.1f dB, backoff %0.1f dB, frame start %0d Ts",
        id, sf0, tdd_mode ? "TDD" : "FDD", extended ? "extended" : "normal", cfo_hz, snr_db,
        backoff_db, frame_start_ts);
  endtask

  // time in frame of the stream, relative to the cell's frame start
  function automatic longint frame_position();
    longint offset = (instant_ts(instant) - frame_start_ts) % FRAME_TS;
    return offset < 0 ? offset + FRAME_TS : offset;
  endfunction

  // waits until the stream is at a time in the cell's frame
  task automatic wait_frame_point(longint point_ts);
    longint distance = (point_ts - frame_position() + 2 * FRAME_TS) % FRAME_TS;
    longint target = instant + (distance + SAMPLE_TS - 1) / SAMPLE_TS;
    wait (instant >= target);
  endtask

  // waits until shortly before the next sss window of the given half-frame (ANY_HALF for
  // the nearer one), and returns the window's start in the frame
  task automatic wait_before_window(int half, output longint window_ts);
    longint lead = tdd ? SSS_LEAD_TDD_TS : SSS_LEAD_FDD_TS;
    longint first = (pss_ts - lead - WINDOW_MARGIN_TS + FRAME_TS) % FRAME_TS;
    longint now = frame_position();
    longint point = first + (half == 1 ? HALF_FRAME_TS : 0);
    if (half == ANY_HALF && (point - now + FRAME_TS) % FRAME_TS >= HALF_FRAME_TS)
      point += HALF_FRAME_TS;
    point = point % FRAME_TS;
    wait_frame_point(point);
    window_ts = point + WINDOW_MARGIN_TS;
  endtask

  function automatic int true_pss_time();
    return int'((frame_start_ts + pss_ts) % HALF_FRAME_TS);
  endfunction

  // candidate list at the true pss time: root step from the true root, and fhyp
  int cand_count;
  int cand_root_step[8];
  int cand_fhyp[8];

  task automatic start_search(int halfframes);
    @(posedge clk);
    cfg_tdd <= tdd;
    cfg_search_halfframes <= halfframes[`MQR_HALFFRAMES_W-1:0];
    cfg_search_start <= 1'b1;
    @(posedge clk);
    cfg_search_start <= 1'b0;
  endtask

  task automatic send_candidates();
    int root = cell_id % 3;
    for (int k = 0; k < cand_count; k++) begin
      @(posedge clk);
      s_cand_valid <= 1'b1;
      s_cand_idx <= k[`MQR_CAND_IDX_W-1:0];
      s_cand_root <= `MQR_ROOT_W'((root + cand_root_step[k]) % 3);
      s_cand_time <= `MQR_TIME_W'(true_pss_time());
      s_cand_fhyp <= cand_fhyp[k][`MQR_FHYP_W-1:0];
      s_cand_metric <= `MQR_METRIC_W'(1000 - k);
    end
    @(posedge clk);
    s_cand_valid <= 1'b0;
    pss_done <= 1'b1;
    @(posedge clk);
    pss_done <= 1'b0;
  endtask

  function automatic int captures_of(int halfframes);
    return halfframes < 2 ? 2 : halfframes > 8 ? 8 : halfframes;
  endfunction

  // the model's view of every candidate of the last search, for the log
  function automatic void show_trace();
    int unsigned words[32];
    string estimates;
    for (int k = 0; k < cand_count; k++) begin
      if (mqr_model_sss_trace(k, words) == 0) continue;
      estimates = "";
      for (int i = 0; i < int'(words[7]); i++)
      estimates = {estimates, $sformatf(" %0d", int'(words[9+3*i]))};
      $display("  candidate %0d: best %0d, %0s, cell %0d, half %0d, cp %0d, estimates%0s", k,
               words[0], words[6] ? "passes" : "fails",
               3 * words[3] + (cell_id % 3 + cand_root_step[k]) % 3, words[4], words[5], estimates);
    end
  endfunction

  // one search from its start to sss_done, judged against the transmitter's cell and the model
  task automatic detect(string name, int halfframes, int half, int outcome);
    int compared = mqr_monitors_pkg::sss_compared;
    int mismatched = mqr_monitors_pkg::sss_mismatched;
    longint limit = longint'(cand_count * (captures_of(halfframes) + 1) + 2) * HALF_FRAME_CYCLES;
    longint started;
    longint waited;
    longint expected_time;
    longint error_ts;
    longint window_ts;
    bit done;
    bit found;
    bit found_cp_ext;
    int found_cell;
    int frame_time;
    int metric;

    wait_before_window(half, window_ts);
    start_search(halfframes);
    send_candidates();
    started = cycle;
    fork
      wait (sss_done);
      #(2 * limit);
    join_any
    disable fork;
    done   = sss_done;
    waited = cycle - started;
    check(done, $sformatf("%s: sss_done within %0d cycles", name, limit));
    if (!done) return;
    found = sss_found;
    found_cell = sss_cell_id;
    found_cp_ext = sss_cp_ext;
    frame_time = sss_frame_time;
    metric = sss_metric;
    // the monitor takes sss_done at the next edge
    @(posedge clk);
    @(negedge clk);

    expected_time = frame_start_ts;
    error_ts = longint'(frame_time) - expected_time;
    if (error_ts > FRAME_TS / 2) error_ts -= FRAME_TS;
    if (error_ts < -FRAME_TS / 2) error_ts += FRAME_TS;
    $display(
        "%s: found %0d cell %0d cp_ext %0d frame time %0d (expected %0d) metric %0d after %0d cycles",
        name, found, found_cell, found_cp_ext, frame_time, expected_time, metric, waited);
    case (outcome)
      EXPECT_CELL: begin
        check(found, $sformatf("%s: a cell found", name));
        check(found && found_cell == cell_id, $sformatf(
              "%s: cell %0d, transmitted %0d", name, found_cell, cell_id));
        check(found && found_cp_ext == cp_ext, $sformatf("%s: CP type", name));
        check(found && error_ts <= TOLERANCE_TS && error_ts >= -TOLERANCE_TS, $sformatf(
              "%s: frame time off by %0d Ts", name, error_ts));
      end
      EXPECT_NONE: check(!found, $sformatf("%s: no cell", name));
      default:
      check(
          !found || (found_cell == cell_id && found_cp_ext == cp_ext &&
                           error_ts <= TOLERANCE_TS && error_ts >= -TOLERANCE_TS),
          $sformatf("%s: no cell but the transmitted one", name));
    endcase
    show_trace();
    check(mqr_monitors_pkg::sss_compared == compared + 1, $sformatf(
          "%s: result compared with the model", name));
    check(mqr_monitors_pkg::sss_mismatched == mismatched, $sformatf(
          "%s: result equal to the model", name));
  endtask

  // a search stopped while it waits for or works on a capture, stop_ts after the window
  // of its first capture opened: no result follows
  task automatic stopped(string name, int halfframes, int stop_ts, bit restart);
    longint window_ts;
    wait_before_window(ANY_HALF, window_ts);
    start_search(halfframes);
    send_candidates();
    wait_frame_point((window_ts + stop_ts) % FRAME_TS);
    check(sss_busy, $sformatf("%s: busy before the stop", name));
    @(posedge clk);
    if (restart) cfg_search_start <= 1'b1;
    else cfg_search_abort <= 1'b1;
    @(posedge clk);
    cfg_search_start <= 1'b0;
    cfg_search_abort <= 1'b0;
    // longer than what is left of the transform and the hypothesis test of a capture
    @(negedge clk);
    activity = 0;
    #(2 * 120000);
    check(!activity, $sformatf("%s: idle with no result after the stop", name));
    check(!sss_found, $sformatf("%s: no cell held", name));
  endtask

  function automatic void candidates(int count, int roots[8], int fhyps[8]);
    cand_count = count;
    for (int k = 0; k < 8; k++) begin
      cand_root_step[k] = roots[k];
      cand_fhyp[k] = fhyps[k];
    end
  endfunction

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    tone_amplitude = 0.0;
    tone_hz = 0.0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;

    // FDD, normal CP, the pss 1,205 Ts into its half-frame, so that the sss window opens in
    // the half-frame before: a wrong root, the true candidate, and the true candidate under
    // the wrong hypothesis, whose estimate clamps and which can only lose
    new_cell(seed, 301, 3, 0, 0, 2000.0, 10.0, 12.0, CHANNEL_FLAT, 1205);
    candidates(3, '{1, 0, 0, 0, 0, 0, 0, 0}, '{1, 1, 0, 0, 0, 0, 0, 0});
    detect("fdd_ranked", 2, ANY_HALF, EXPECT_CELL);

    // TDD, extended CP, the first capture in the half-frame of subframe 5; an offset
    // above the estimate's range, and H below the least count of captures
    new_cell(seed + 1, 89, 7, 1, 1, 8500.0, 10.0, 12.0, CHANNEL_FLAT, -1);
    candidates(2, '{0, 0, 0, 0, 0, 0, 0, 0}, '{1, 2, 0, 0, 0, 0, 0, 0});
    detect("tdd_extended_second_half", 1, 1, EXPECT_CELL);

    // TDD, normal CP, the first capture in subframe 0's half-frame, and an offset
    // below the estimate's range
    new_cell(seed + 2, 17, 0, 1, 0, -8500.0, 10.0, 12.0, CHANNEL_FLAT_FADING, -1);
    candidates(2, '{0, 0, 0, 0, 0, 0, 0, 0}, '{1, 0, 0, 0, 0, 0, 0, 0});
    detect("tdd_normal_first_half", 2, 0, EXPECT_CELL);

    // FDD, extended CP, a cell near full scale: the metrics clamp; H above the most captures
    new_cell(seed + 3, 500, 5, 0, 1, -1000.0, 30.0, 0.0, CHANNEL_FLAT, -1);
    candidates(1, '{0, 0, 0, 0, 0, 0, 0, 0}, '{1, 0, 0, 0, 0, 0, 0, 0});
    detect("full_scale_long", 12, ANY_HALF, EXPECT_CELL);

    // a noiseless cell far below full scale, and 12 dB lower again: the metrics follow the level of each capture
    new_cell(seed + 6, 226, 4, 0, 0, 0.0, 200.0, 46.0, CHANNEL_FLAT, -1);
    candidates(1, '{0, 0, 0, 0, 0, 0, 0, 0}, '{1, 0, 0, 0, 0, 0, 0, 0});
    detect("low_level", 1, ANY_HALF, EXPECT_CELL);
    new_cell(seed + 7, 226, 6, 0, 0, 0.0, 200.0, 58.0, CHANNEL_FLAT, -1);
    candidates(1, '{0, 0, 0, 0, 0, 0, 0, 0}, '{1, 0, 0, 0, 0, 0, 0, 0});
    detect("lower_level", 1, ANY_HALF, EXPECT_CELL);

    // a clipped interferer on one subcarrier: capture, bins and estimates clamp
    new_cell(seed + 4, 0, 1, 0, 0, 0.0, 10.0, 12.0, CHANNEL_FLAT, -1);
    tone_amplitude = 46000.0;
    tone_hz = 84000.0;
    candidates(1, '{0, 0, 0, 0, 0, 0, 0, 0}, '{2, 0, 0, 0, 0, 0, 0, 0});
    detect("interferer", 2, ANY_HALF, EXPECT_NO_FALSE_CELL);
    tone_amplitude = 0.0;

    // stops: an abort in the first capture's transform, a restart while the second
    // capture waits, then an empty list
    new_cell(seed + 5, 250, 9, 0, 0, 500.0, 10.0, 12.0, CHANNEL_FLAT, -1);
    candidates(2, '{0, 0, 0, 0, 0, 0, 0, 0}, '{1, 1, 0, 0, 0, 0, 0, 0});
    stopped("abort_in_transform", 2, SSS_LEAD_FDD_TS + 2048 + 2000, 0);
    stopped("restart_while_armed", 2, HALF_FRAME_TS / 2, 1);
    candidates(0, '{0, 0, 0, 0, 0, 0, 0, 0}, '{0, 0, 0, 0, 0, 0, 0, 0});
    detect("empty_list", 2, ANY_HALF, EXPECT_NONE);

    check(tx_errors == 0, $sformatf("%0d transmitter errors", tx_errors));
    $display("%0d cycles", cycle);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_sss failed");
    $finish;
  end

  // cycle watchdog over the whole bench, and any output of a stopped search
  always @(posedge clk) begin
    cycle++;
    if (sss_done || sss_busy) activity = 1;
    if (cycle > 200_000_000) begin
      $display("watchdog: bench still running after %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $error("watchdog");
      $finish;
    end
  end

endmodule
