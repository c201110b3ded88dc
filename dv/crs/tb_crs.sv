`include "mqr_defs.vh"

module tb_crs #(
    parameter int NC = 2,
    parameter int NA = 4
);

  localparam int RE_W = `MQR_EST_RE_W;
  localparam int EST_W = `MQR_EST_W;
  localparam int EXP_W = `MQR_EXP_W;
  localparam int TAG_W = `MQR_TAG_W;
  localparam int CTX_W = `MQR_CTX_FIELD_W;
  localparam int ADDR_W = `MQR_PORT_W + `MQR_EST_SLOT_W + `MQR_CRS_IDX_W;
  localparam int EST_RD_LATENCY = 3;
  localparam int RE_GAP = 2;
  localparam int DONE_TIMEOUT = 2000;
  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int FULL_SCALE = (1 << (EST_W - 1)) - 1;
  localparam int WORD_FRAC = `MQR_FFT_BIN_FRAC;
  // the rms levels of the REs scale with the fraction bits below the 16-bit input
  localparam real LEVEL = real'(1 << (`MQR_FFT_BIN_FRAC - 2));

  `include "mqr_model_dpi.svh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  logic [NC-1:0] input_en;
  logic [NC-1:0] epoch;
  logic [NC*`MQR_CELL_ID_W-1:0] cell_id;
  logic [NC*`MQR_NUM_CTX*CTX_W-1:0] ctx_table;

  logic s_valid;
  logic [RE_W-1:0] s_data;
  logic [`MQR_CRS_IDX_W-1:0] s_idx;
  logic [`MQR_PORT_W-1:0] s_port;
  logic s_last;
  logic [TAG_W-1:0] s_tag;

  wire [NC-1:0] est_done;
  wire [NC*`MQR_SYM_W-1:0] est_done_sym;
  wire [NC*`MQR_CTX_W-1:0] est_done_ctx;
  wire [NC*`MQR_EST_SLOT_W-1:0] est_done_slot;
  logic [NC-1:0] est_rd_en;
  logic [NC*ADDR_W-1:0] est_rd_addr;
  wire [NC*NA*RE_W-1:0] est_rd_data;
  wire [NC*NA*EXP_W-1:0] est_rd_exp;
  wire [NC*`MQR_NOISE_W-1:0] est_rd_noise;
  wire [NC-1:0] crs_stat_valid;
  wire [NC*TAG_W-1:0] crs_stat_tag;
  wire [NC*40-1:0] crs_stat_freq;
  wire [NC*40-1:0] crs_stat_time;
  wire [NC-1:0] crs_meas_valid;
  wire [NC*32-1:0] crs_meas_rsrp;
  wire [NC*32-1:0] crs_meas_rssi;
  wire [NC-1:0] est_busy;

  mqr_crs_est #(
      .NUM_CARRIERS(NC),
      .NUM_ANTENNAS(NA)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_input_en  (input_en),
      .cfg_epoch     (epoch),
      .cfg_cell_id   (cell_id),
      .cfg_cp_ext    ({NC{1'b0}}),
      .ctx_table     (ctx_table),
      .s_crs_valid   (s_valid),
      .s_crs_data    (s_data),
      .s_crs_idx     (s_idx),
      .s_crs_port    (s_port),
      .s_crs_last    (s_last),
      .s_crs_tag     (s_tag),
      .est_done      (est_done),
      .est_done_sym  (est_done_sym),
      .est_done_ctx  (est_done_ctx),
      .est_done_slot (est_done_slot),
      .est_rd_en     (est_rd_en),
      .est_rd_addr   (est_rd_addr),
      .est_rd_data   (est_rd_data),
      .est_rd_exp    (est_rd_exp),
      .est_rd_noise  (est_rd_noise),
      .crs_stat_valid(crs_stat_valid),
      .crs_stat_tag  (crs_stat_tag),
      .crs_stat_freq (crs_stat_freq),
      .crs_stat_time (crs_stat_time),
      .crs_meas_valid(crs_meas_valid),
      .crs_meas_rsrp (crs_meas_rsrp),
      .crs_meas_rssi (crs_meas_rssi),
      .est_busy      (est_busy)
  );

  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // model of the symbol in flight
  int h_re[NA][4][200];
  int h_im[NA][4][200];
  int sym_exp[NA];
  logic [TAG_W-1:0] sym_tag;

  // results of the running case
  string case_name;
  int compared;
  int wrong;
  int passed = 0;
  int failed = 0;

  function automatic int ports_of(input int ports_code);
    return (ports_code == 2) ? 4 : (ports_code == 1) ? 2 : 1;
  endfunction

  function automatic int nrb_of(input int bw);
    case (bw)
      0: return 6;
      1: return 15;
      2: return 25;
      3: return 50;
      4: return 75;
      default: return 100;
    endcase
  endfunction

  function automatic int draw(input int low, input int high);
    int value;
    value = $urandom_range(0, high - low);
    return low + value;
  endfunction

  function automatic int sext(input logic [EST_W-1:0] value);
    return int'($signed(value));
  endfunction

  task automatic check(input string what, input logic [63:0] expected, input logic [63:0] got);
    compared++;
    if (expected !== got) begin
      wrong++;
      if (wrong <= 6) begin
        $display("ERROR: %s, cycle %0d: %s expected %0h got %0h", case_name, cycle, what, expected, got);
      end
    end
  endtask

  task automatic check_re(input string what, input int expected_re, input int expected_im,
                          input logic [RE_W-1:0] got);
    compared++;
    if (expected_re != sext(got[0+:EST_W]) || expected_im != sext(got[EST_W+:EST_W])) begin
      wrong++;
      if (wrong <= 6) begin
        $display("ERROR: %s, cycle %0d: %s expected (%0d, %0d) got (%0d, %0d)", case_name, cycle, what,
                 expected_re, expected_im, sext(got[0+:EST_W]), sext(got[EST_W+:EST_W]));
      end
    end
  endtask

  task automatic begin_case(input string name);
    case_name = name;
    compared = 0;
    wrong = 0;
  endtask

  task automatic end_case();
    $display("%s: %0d values compared with the model, %0d wrong", case_name, compared, wrong);
    if (wrong == 0 && compared > 0) begin
      passed++;
    end else begin
      $display("ERROR: %s failed", case_name);
      failed++;
    end
  endtask

  task automatic set_context(input int carrier, input int ctx, input int sf, input int bw, input int ports_code);
    logic [CTX_W-1:0] word;
    word = '0;
    word[`MQR_CTX_SF_LSB+:`MQR_SF_W] = sf[`MQR_SF_W-1:0];
    word[`MQR_CTX_NSYM_LSB+:`MQR_SYM_W] = 4'd14;
    word[`MQR_CTX_BW_LSB+:`MQR_BW_W] = bw[`MQR_BW_W-1:0];
    word[`MQR_CTX_PORTS_LSB+:`MQR_PORTS_W] = ports_code[`MQR_PORTS_W-1:0];
    ctx_table[(carrier*`MQR_NUM_CTX+ctx)*CTX_W+:CTX_W] = word;
  endtask

  function automatic logic [CTX_W-1:0] context_of(input int carrier, input int ctx);
    return ctx_table[(carrier*`MQR_NUM_CTX+ctx)*CTX_W+:CTX_W];
  endfunction

  // channel of an antenna, a rotating phasor with noise, or for full scale
  // every RE at a corner of the bin word
  task automatic channel_value(input int kind, input int ant, input int m, input real amplitude,
                               input real phase, input real step, output int y_re, output int y_im);
    if (kind == 1) begin
      y_re = ((m + ant) % 4 < 2) ? -FULL_SCALE - 1 : FULL_SCALE;
      y_im = ((m + ant) % 2 == 0) ? -FULL_SCALE - 1 : FULL_SCALE;
      if (ant == 0) begin
        y_re = -FULL_SCALE - 1;
        y_im = -FULL_SCALE - 1;
      end
    end else begin
      y_re = int'(LEVEL * (amplitude * $cos(phase + step * m) + draw(-4000, 4000)) + draw(0, 15));
      y_im = int'(LEVEL * (amplitude * $sin(phase + step * m) + draw(-4000, 4000)) + draw(0, 15));
    end
  endtask

  // one CRS symbol of every antenna in subcarrier order, with its model
  task automatic send_symbol(input int carrier, input int ctx, input int sym, input int kind);
    logic [CTX_W-1:0] word;
    int ports_code;
    int sf;
    int nrb;
    int cell_number;
    word = context_of(carrier, ctx);
    ports_code = int'(`MQR_CTX_PORTS(word));
    sf = int'(`MQR_CTX_SF(word));
    nrb = nrb_of(int'(`MQR_CTX_BW(word)));
    cell_number = int'(cell_id[carrier*`MQR_CELL_ID_W+:`MQR_CELL_ID_W]);
    for (int a = 0; a < NA; a++) begin
      real amplitude;
      real phase;
      real step;
      int last_sc;
      amplitude = 8000.0 + draw(0, 160000);
      phase = draw(0, 6283) / 1000.0;
      step = draw(-100, 100) / 1000.0;
      sym_exp[a] = draw(-13, 9);
      for (int p = 0; p < 4; p++)
        for (int m = 0; m < 200; m++) begin
          h_re[a][p][m] = 0;
          h_im[a][p][m] = 0;
        end
      last_sc = -1;
      for (int sc = 0; sc < 12 * nrb; sc++)
        if (mqr_dpi_crs_port(cell_number, ports_code, 0, sf, sym, sc) >= 0) last_sc = sc;
      for (int sc = 0; sc < 12 * nrb; sc++) begin
        int port;
        int m;
        int y_re;
        int y_im;
        port = mqr_dpi_crs_port(cell_number, ports_code, 0, sf, sym, sc);
        if (port < 0) continue;
        m = sc / 6;
        channel_value(kind, a, m + 7 * port, amplitude, phase, step, y_re, y_im);
        mqr_dpi_crs_ls(cell_number, 0, sf, sym, nrb, m, y_re, y_im, h_re[a][port][m], h_im[a][port][m]);
        s_valid <= 1'b1;
        s_data <= {y_im[EST_W-1:0], y_re[EST_W-1:0]};
        s_idx <= m[`MQR_CRS_IDX_W-1:0];
        s_port <= port[`MQR_PORT_W-1:0];
        s_last <= (sc == last_sc);
        s_tag <= '0;
        s_tag[`MQR_TAG_CARRIER_LSB+:`MQR_CARRIER_W] <= carrier[`MQR_CARRIER_W-1:0];
        s_tag[`MQR_TAG_ANT_LSB+:`MQR_ANT_W] <= a[`MQR_ANT_W-1:0];
        s_tag[`MQR_TAG_CTX_LSB+:`MQR_CTX_W] <= ctx[`MQR_CTX_W-1:0];
        s_tag[`MQR_TAG_EPOCH_LSB] <= epoch[carrier];
        s_tag[`MQR_TAG_SF_LSB+:`MQR_SF_W] <= sf[`MQR_SF_W-1:0];
        s_tag[`MQR_TAG_SYM_LSB+:`MQR_SYM_W] <= sym[`MQR_SYM_W-1:0];
        s_tag[`MQR_TAG_EXP_LSB+:EXP_W] <= sym_exp[a][EXP_W-1:0];
        @(negedge clk);
        s_valid <= 1'b0;
        repeat (RE_GAP) @(negedge clk);
      end
    end
    sym_tag = '0;
    sym_tag[`MQR_TAG_CARRIER_LSB+:`MQR_CARRIER_W] = carrier[`MQR_CARRIER_W-1:0];
    sym_tag[`MQR_TAG_CTX_LSB+:`MQR_CTX_W] = ctx[`MQR_CTX_W-1:0];
    sym_tag[`MQR_TAG_EPOCH_LSB] = epoch[carrier];
    sym_tag[`MQR_TAG_SF_LSB+:`MQR_SF_W] = sf[`MQR_SF_W-1:0];
    sym_tag[`MQR_TAG_SYM_LSB+:`MQR_SYM_W] = sym[`MQR_SYM_W-1:0];
    sym_tag[`MQR_TAG_EXP_LSB+:EXP_W] = sym_exp[0][EXP_W-1:0];
  endtask

  // est_done against the model, then every estimate of the configured ports
  task automatic finish_symbol(input int carrier);
    int ctx;
    int sym;
    int sf;
    int ports_code;
    int nrb;
    int group;
    int slot;
    int noise;
    int freq_re;
    int freq_im;
    int time_re;
    int time_im;
    int rsrp;
    int rssi;
    int waited;
    logic [NA*EXP_W-1:0] exps;
    logic [CTX_W-1:0] word;
    ctx = int'(`MQR_TAG_CTX(sym_tag));
    sym = int'(`MQR_TAG_SYM(sym_tag));
    sf = int'(`MQR_TAG_SF(sym_tag));
    word = context_of(carrier, ctx);
    ports_code = int'(`MQR_CTX_PORTS(word));
    nrb = nrb_of(int'(`MQR_CTX_BW(word)));
    group = mqr_dpi_crs_group(ports_code, 0, sym);
    slot = mqr_dpi_est_slot(2 * group, ctx, 0, sym);

    for (int a = 0; a < NA; a++)
      for (int p = 2 * group; p < 2 * group + 2; p++)
        for (int m = 0; m < 2 * nrb; m++)
          mqr_dpi_crs_put(carrier, a, p, m, h_re[a][p][m], h_im[a][p][m], sym_exp[a] - WORD_FRAC);
    mqr_dpi_crs_done(carrier, NA, nrb, ports_code, group, sf, ctx, noise, freq_re, freq_im, time_re, time_im,
                     rsrp, rssi);

    waited = 0;
    while (!est_done[carrier] && waited < DONE_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    compared++;
    if (!est_done[carrier]) begin
      wrong++;
      $display("ERROR: %s, cycle %0d: no est_done of sym %0d within %0d cycles", case_name, cycle, sym,
               DONE_TIMEOUT);
      return;
    end
    check($sformatf("est_done sym, ctx, slot of sym %0d", sym), {sym[3:0], ctx[1:0], slot[1:0]},
          {est_done_sym[carrier*`MQR_SYM_W+:`MQR_SYM_W], est_done_ctx[carrier*`MQR_CTX_W+:`MQR_CTX_W],
           est_done_slot[carrier*`MQR_EST_SLOT_W+:`MQR_EST_SLOT_W]});
    for (int k = 0; k < NC; k++)
      if (k != carrier) check("est_done of the other carrier", 0, est_done[k]);
    if (group == 0) begin
      check($sformatf("crs_stat_valid, crs_meas_valid of sym %0d", sym), 2'b11,
            {crs_stat_valid[carrier], crs_meas_valid[carrier]});
      check($sformatf("crs_stat_tag of sym %0d", sym), sym_tag, crs_stat_tag[carrier*TAG_W+:TAG_W]);
      check($sformatf("crs_stat_freq of sym %0d", sym), {freq_im[19:0], freq_re[19:0]},
            crs_stat_freq[carrier*40+:40]);
      check($sformatf("crs_stat_time of sym %0d", sym), {time_im[19:0], time_re[19:0]},
            crs_stat_time[carrier*40+:40]);
      check($sformatf("crs_meas_rsrp of sym %0d", sym), rsrp[31:0], crs_meas_rsrp[carrier*32+:32]);
      check($sformatf("crs_meas_rssi of sym %0d", sym), rssi[31:0], crs_meas_rssi[carrier*32+:32]);
    end else begin
      check($sformatf("crs_stat_valid, crs_meas_valid of sym %0d", sym), 2'b00,
            {crs_stat_valid[carrier], crs_meas_valid[carrier]});
    end
    @(negedge clk);

    for (int a = 0; a < NA; a++) begin
      int word_exp;
      word_exp = sym_exp[a] - WORD_FRAC;
      exps[a*EXP_W+:EXP_W] = word_exp[EXP_W-1:0];
    end
    for (int p = 2 * group; p < 2 * group + 2 && p < ports_of(ports_code); p++)
      for (int m = 0; m < 2 * nrb + EST_RD_LATENCY; m++) begin
        @(negedge clk);
        if (m < 2 * nrb) begin
          est_rd_en[carrier] <= 1'b1;
          est_rd_addr[carrier*ADDR_W+:ADDR_W] <= {p[1:0], slot[1:0], m[7:0]};
        end else begin
          est_rd_en[carrier] <= 1'b0;
        end
        if (m >= EST_RD_LATENCY) begin
          int n;
          n = m - EST_RD_LATENCY;
          for (int a = 0; a < NA; a++)
            check_re($sformatf("sym %0d antenna %0d port %0d m %0d", sym, a, p, n), h_re[a][p][n], h_im[a][p][n],
                     est_rd_data[(carrier*NA+a)*RE_W+:RE_W]);
          check($sformatf("exponents of sym %0d port %0d m %0d", sym, p, n), exps,
                est_rd_exp[carrier*NA*EXP_W+:NA*EXP_W]);
          check($sformatf("noise of sym %0d port %0d m %0d", sym, p, n), noise[15:0],
                est_rd_noise[carrier*`MQR_NOISE_W+:`MQR_NOISE_W]);
        end
      end
    est_rd_en[carrier] <= 1'b0;
    @(negedge clk);
  endtask

  task automatic symbol(input int carrier, input int ctx, input int sym, input int kind);
    send_symbol(carrier, ctx, sym, kind);
    finish_symbol(carrier);
  endtask

  // the CRS symbols of one subframe, one after another
  task automatic subframe(input int carrier, input int ctx, input int sf, input int bw, input int ports_code);
    set_context(carrier, ctx, sf, bw, ports_code);
    for (int sym = 0; sym < 14; sym++)
      if (mqr_dpi_crs_group(ports_code, 0, sym) >= 0) symbol(carrier, ctx, sym, 0);
  endtask

  task automatic drain(input int carrier);
    int waited;
    input_en[carrier] <= 1'b0;
    epoch[carrier] <= !epoch[carrier];
    @(negedge clk);
    waited = 0;
    while (est_busy[carrier] && waited < DONE_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    mqr_dpi_crs_clear(carrier);
    repeat (4) @(negedge clk);
  endtask

  initial begin
    input_en = '0;
    epoch = '0;
    cell_id = '0;
    ctx_table = '0;
    s_valid = 1'b0;
    s_data = '0;
    s_idx = '0;
    s_port = '0;
    s_last = 1'b0;
    s_tag = '0;
    est_rd_en = '0;
    est_rd_addr = '0;
    for (int c = 0; c < NC; c++) mqr_dpi_crs_clear(c);
    repeat (4) @(negedge clk);
    rst_n <= 1'b1;
    repeat (4) @(negedge clk);

    // same subframe and symbol after a drain under a new cell ID
    begin_case("cell ID change across a drain");
    cell_id[0+:`MQR_CELL_ID_W] = 9'd10;
    set_context(0, 0, 3, 0, 0);
    input_en[0] <= 1'b1;
    repeat (4) @(negedge clk);
    symbol(0, 0, 0, 0);
    drain(0);
    cell_id[0+:`MQR_CELL_ID_W] = 9'd11;
    input_en[0] <= 1'b1;
    repeat (4) @(negedge clk);
    symbol(0, 0, 0, 0);
    end_case();

    // the same while the carrier stays enabled, as after a stop by RX_EN
    begin_case("cell ID change with the carrier enabled");
    cell_id[0+:`MQR_CELL_ID_W] = 9'd12;
    repeat (4) @(negedge clk);
    symbol(0, 0, 0, 0);
    end_case();

    // every RE at a corner of the 24-bit word: both parts at -2^23 in antenna 0
    begin_case("least squares at full scale");
    cell_id[0+:`MQR_CELL_ID_W] = 9'd301;
    set_context(0, 1, 5, 1, 1);
    symbol(0, 1, 0, 1);
    symbol(0, 1, 4, 1);
    end_case();

    begin_case("random subframe, one port");
    cell_id[0+:`MQR_CELL_ID_W] = 9'(draw(0, 503));
    subframe(0, 2, 7, 2, 0);
    end_case();

    input_en <= '1;
    begin_case("random subframe, two ports");
    subframe(NC - 1, 3, 8, 1, 1);
    end_case();

    begin_case("random subframe, four ports");
    cell_id[(NC-1)*`MQR_CELL_ID_W+:`MQR_CELL_ID_W] = 9'(draw(0, 503));
    subframe(NC - 1, 0, 9, 0, 2);
    end_case();

    if (NC > 1) begin
      begin_case("carriers in turn, four ports");
      cell_id[0+:`MQR_CELL_ID_W] = 9'(draw(0, 503));
      set_context(0, 3, 1, 3, 2);
      set_context(1, 1, 1, 3, 2);
      for (int sym = 0; sym < 14; sym++)
        if (mqr_dpi_crs_group(2, 0, sym) >= 0) begin
          symbol(0, 3, sym, 0);
          symbol(1, 1, sym, 0);
        end
      end_case();
    end

    begin_case("20 MHz symbol, two ports");
    set_context(0, 2, 2, 5, 1);
    symbol(0, 2, 0, 0);
    end_case();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_crs failed");
    end
    $finish;
  end

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $display("ERROR: cycle watchdog in %s", case_name);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_crs: cycle watchdog");
  end

endmodule
