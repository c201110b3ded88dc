`include "mqr_defs.vh"

module tb_interp #(
    parameter int NA = 4
);

  import mqr_crs_taps_pkg::*;

  localparam int NP = `MQR_MAX_PORTS;
  localparam int RE_W = `MQR_RE_W;
  localparam int EST_W = `MQR_EST_W;
  localparam int EST_RE_W = `MQR_EST_RE_W;
  localparam int BIN_W = `MQR_BIN_W;
  localparam int H_MAX = (1 << (BIN_W - 1)) - 1;
  localparam int EXP_W = `MQR_EXP_W;
  localparam int CTX_W = `MQR_CTX_FIELD_W;
  localparam int ADDR_W = `MQR_PORT_W + `MQR_EST_SLOT_W + `MQR_CRS_IDX_W;
  localparam int NRB = 100;
  localparam int NSC = 12 * NRB;
  localparam int NCRS = 2 * NRB;
  localparam int EST_RD_LATENCY = 3;
  localparam int BASE_LATENCY = 19;
  localparam int WATCHDOG_CYCLES = 200000;

  import "DPI-C" function int tb_interp_estimate(
    input int addr,
    input int antenna,
    input int part
  );
  import "DPI-C" function int tb_interp_exponent(
    input int addr,
    input int antenna
  );
  import "DPI-C" function int tb_interp_noise(input int addr);
  import "DPI-C" function void tb_interp_expected(
    input int num_antennas,
    input int sc,
    input int sym,
    input int cpext,
    input int cell_id,
    input int bw,
    input int nsym,
    input int ctx_number,
    input int ports_code,
    input int scheme,
    input int pa,
    input int pb,
    output int h_re[16],
    output int h_im[16],
    output int h_exp[4],
    output int held[4],
    output int noise
  );

  localparam int CELL_ID = 7;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  logic [`MQR_NUM_CTX*CTX_W-1:0] ctx_table;
  logic s_re_valid;
  wire s_re_ready;
  logic [NA*RE_W-1:0] s_re_data;
  logic [NA*EXP_W-1:0] s_re_exp;
  logic [`MQR_SC_W-1:0] s_re_sc;
  logic [`MQR_TAG_W-1:0] s_re_tag;
  logic s_re_last;
  logic [`MQR_RE_LEFT_W-1:0] s_re_left;

  wire est_rd_en;
  wire [ADDR_W-1:0] est_rd_addr;
  logic [NA*EST_RE_W-1:0] est_rd_data;
  logic [NA*EXP_W-1:0] est_rd_exp;
  logic [`MQR_NOISE_W-1:0] est_rd_noise;

  wire m_ch_valid;
  logic m_ch_ready;
  wire [NA*RE_W-1:0] m_ch_y;
  wire [NA*EXP_W-1:0] m_ch_y_exp;
  wire [`MQR_RE_LEFT_W-1:0] m_ch_left;
  wire [NA*NP*RE_W-1:0] m_ch_h;
  wire [NA*EXP_W-1:0] m_ch_h_exp;
  wire [`MQR_NOISE_W-1:0] m_ch_noise;
  wire [`MQR_SC_W-1:0] m_ch_sc;
  wire [`MQR_TAG_W-1:0] m_ch_tag;
  wire m_ch_last;
  wire m_ch_eos;
  wire ip_busy;

  mqr_interp #(
      .NUM_ANTENNAS(NA)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_input_en (1'b1),
      .cfg_epoch    (1'b0),
      .cfg_cell_id  (9'(CELL_ID)),
      .ctx_table    (ctx_table),
      .s_re_valid   (s_re_valid),
      .s_re_ready   (s_re_ready),
      .s_re_data    (s_re_data),
      .s_re_exp     (s_re_exp),
      .s_re_sc      (s_re_sc),
      .s_re_tag     (s_re_tag),
      .s_re_last    (s_re_last),
      .s_re_eos     (1'b0),
      .s_re_left    (s_re_left),
      .s_re_est_slot({NP{2'd0}}),
      .est_rd_en    (est_rd_en),
      .est_rd_addr  (est_rd_addr),
      .est_rd_data  (est_rd_data),
      .est_rd_exp   (est_rd_exp),
      .est_rd_noise (est_rd_noise),
      .m_ch_valid   (m_ch_valid),
      .m_ch_ready   (m_ch_ready),
      .m_ch_y       (m_ch_y),
      .m_ch_y_exp   (m_ch_y_exp),
      .m_ch_h       (m_ch_h),
      .m_ch_h_exp   (m_ch_h_exp),
      .m_ch_noise   (m_ch_noise),
      .m_ch_sc      (m_ch_sc),
      .m_ch_tag     (m_ch_tag),
      .m_ch_last    (m_ch_last),
      .m_ch_eos     (m_ch_eos),
      .m_ch_left    (m_ch_left),
      .ip_busy      (ip_busy)
  );

  // estimate store: a value per address, three cycles after the read
  logic [EST_RD_LATENCY-1:0] rd_valid_pipe;
  logic [ADDR_W-1:0] rd_addr_pipe[EST_RD_LATENCY];

  always @(posedge clk) begin
    rd_valid_pipe   <= {rd_valid_pipe[EST_RD_LATENCY-2:0], est_rd_en};
    rd_addr_pipe[0] <= est_rd_addr;
    for (int i = 1; i < EST_RD_LATENCY; i++) begin
      rd_addr_pipe[i] <= rd_addr_pipe[i-1];
    end
  end

  always @(*) begin
    int addr;
    addr = int'(rd_addr_pipe[EST_RD_LATENCY-1]);
    for (int a = 0; a < NA; a++) begin
      est_rd_data[a*EST_RE_W+:EST_RE_W] = {
        EST_W'(tb_interp_estimate(addr, a, 1)), EST_W'(tb_interp_estimate(addr, a, 0))
      };
      est_rd_exp[a*EXP_W+:EXP_W] = EXP_W'(tb_interp_exponent(addr, a));
    end
    est_rd_noise = 16'(tb_interp_noise(addr));
  end

  // reads seen per port, slot and m
  int read_count  [NP][4][NCRS];
  int reads_total;

  always @(posedge clk) begin
    if (rst_n && est_rd_en) begin
      int port;
      int slot;
      int m;
      port = int'(est_rd_addr[ADDR_W-1-:`MQR_PORT_W]);
      slot = int'(est_rd_addr[`MQR_CRS_IDX_W+:`MQR_EST_SLOT_W]);
      m = int'(est_rd_addr[`MQR_CRS_IDX_W-1:0]);
      if (m < NCRS) begin
        read_count[port][slot][m]++;
      end
      reads_total++;
    end
  end

  // output stalls, when switched on
  bit stall_on;

  always @(posedge clk) begin
    m_ch_ready <= !stall_on || ($urandom_range(0, 2) != 0);
  end

  // output order and timing
  int cycle;
  int out_count;
  int first_out_cycle;
  int last_out_cycle;
  int accept_cycle;
  int expected_sc[$];
  logic [NA*RE_W-1:0] expected_y[$];
  logic [NA*EXP_W-1:0] expected_y_exp[$];
  logic [`MQR_RE_LEFT_W:0] expected_end[$];

  int passed = 0;
  int failed = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && m_ch_valid && m_ch_ready) begin
      if (out_count == 0) begin
        first_out_cycle = cycle;
      end
      last_out_cycle = cycle;
      out_count++;
      if (expected_sc.size() == 0) begin
        $display("ERROR: ch beat without an re");
        failed++;
      end else begin
        if (int'(m_ch_sc) != expected_sc.pop_front()) begin
          $display("ERROR: ch beat out of order, sc %0d", m_ch_sc);
          failed++;
        end
        check_side();
      end
      check_channel();
    end
    if (rst_n && s_re_valid && s_re_ready) begin
      accept_cycle = cycle;
    end
  end

  function automatic int ports_of(input int ports_code);
    return (ports_code == 2) ? 4 : (ports_code == 1) ? 2 : 1;
  endfunction

  // the data RE, its exponent, left, last and eos pass through unchanged
  int side_errors;

  function automatic void check_side();
    logic [NA*RE_W-1:0] y;
    logic [NA*EXP_W-1:0] y_exp;
    logic [`MQR_RE_LEFT_W:0] beat_end;
    y = expected_y.pop_front();
    y_exp = expected_y_exp.pop_front();
    beat_end = expected_end.pop_front();
    if (m_ch_y !== y || m_ch_y_exp !== y_exp || {m_ch_left, m_ch_last} !== beat_end ||
        m_ch_eos !== 1'b0) begin
      if (side_errors < 5) begin
        $display(
            "ERROR: sc %0d: data RE %h exp %h left %0d last %0d, sent %h exp %h left %0d last %0d",
            m_ch_sc, m_ch_y, m_ch_y_exp, m_ch_left, m_ch_last, y, y_exp,
            beat_end[`MQR_RE_LEFT_W:1], beat_end[0]);
      end
      side_errors++;
      failed++;
    end
  endfunction

  // channel of every beat against the model, from the same store
  int value_checks;
  int value_errors;
  int value_count;
  int value_nonzero;
  int held_count;
  int carry_count;
  int normal_errors;

  function automatic void check_channel();
    logic [CTX_W-1:0] c;
    int h_re[16];
    int h_im[16];
    int h_exp[4];
    int held[4];
    int noise;
    int largest;
    bit ok;
    c = ctx_table[`MQR_TAG_CTX(m_ch_tag)*CTX_W+:CTX_W];
    tb_interp_expected(NA, int'(m_ch_sc), int'(`MQR_TAG_SYM(m_ch_tag)), int'(
                       `MQR_TAG_CPEXT(m_ch_tag)), CELL_ID, int'(`MQR_CTX_BW(c)), int'(
                       `MQR_CTX_NSYM(c)), int'(`MQR_TAG_CTX(m_ch_tag)), int'(`MQR_CTX_PORTS(c)),
                       int'(`MQR_CTX_SCHEME(c)), int'(`MQR_CTX_PA(c)), int'(`MQR_CTX_PB(c)), h_re,
                       h_im, h_exp, held, noise);
    ok = (int'(m_ch_noise) == noise);
    for (int a = 0; a < NA; a++) begin
      ok &= (int'($signed(m_ch_h_exp[a*EXP_W+:EXP_W])) == h_exp[a]);
      largest = 0;
      for (int p = 0; p < NP; p++) begin
        int h_i;
        int h_q;
        h_i = int'($signed(m_ch_h[(a*NP+p)*RE_W+:18]));
        h_q = int'($signed(m_ch_h[(a*NP+p)*RE_W+18+:18]));
        ok &= (h_i == h_re[a*4+p]);
        ok &= (h_q == h_im[a*4+p]);
        if (h_re[a*4+p] != 0 || h_im[a*4+p] != 0) begin
          value_nonzero++;
        end
        largest = (h_i < 0 ? -h_i : h_i) > largest ? (h_i < 0 ? -h_i : h_i) : largest;
        largest = (h_q < 0 ? -h_q : h_q) > largest ? (h_q < 0 ? -h_q : h_q) : largest;
      end
      // the largest component of the antenna in [2^16, 2^17), unless the
      // exponent is at its lower bound
      if (largest > H_MAX || (largest <= H_MAX / 2 && held[a] == 0)) begin
        if (normal_errors < 5) begin
          $display("ERROR: sc %0d antenna %0d: largest channel component %0d, exponent %0d",
                   m_ch_sc, a, largest, $signed(m_ch_h_exp[a*EXP_W+:EXP_W]));
        end
        normal_errors++;
      end
      if (held[a] != 0 && largest != 0) begin
        held_count++;
      end
      if (held[a] == 0 && largest == H_MAX / 2 + 1) begin
        carry_count++;
      end
      for (int p = 0; p < ports_of(int'(`MQR_CTX_PORTS(c))); p++) begin
        value_count++;
      end
    end
    value_checks++;
    if (!ok) begin
      if (value_errors < 5) begin
        $display(
            "ERROR: channel of sc %0d sym %0d differs from the model: antenna 0 port 0 %0d %0d exp %0d, model %0d %0d exp %0d",
            m_ch_sc, `MQR_TAG_SYM(m_ch_tag), $signed(m_ch_h[0+:18]), $signed(m_ch_h[18+:18]),
            $signed(m_ch_h_exp[0+:EXP_W]), h_re[0], h_im[0], h_exp[0]);
      end
      value_errors++;
    end
  endfunction

  function automatic logic [CTX_W-1:0] context_word(input int ports_code, input int nsym,
                                                    input int pa = 4, input int scheme = 0,
                                                    input int pb = 0);
    logic [CTX_W-1:0] c;
    c = '0;
    c[`MQR_CTX_NSYM_LSB+:`MQR_SYM_W] = nsym[`MQR_SYM_W-1:0];
    c[`MQR_CTX_BW_LSB+:3] = `MQR_BW_20M;
    c[`MQR_CTX_PORTS_LSB+:`MQR_PORTS_W] = ports_code[`MQR_PORTS_W-1:0];
    c[`MQR_CTX_PA_LSB+:3] = pa[2:0];
    c[`MQR_CTX_SCHEME_LSB+:2] = scheme[1:0];
    c[`MQR_CTX_PB_LSB+:2] = pb[1:0];
    return c;
  endfunction

  function automatic logic [`MQR_TAG_W-1:0] tag_word(input int ctx, input int sym,
                                                     input bit cp_ext);
    logic [`MQR_TAG_W-1:0] t;
    t = '0;
    t[`MQR_TAG_CTX_LSB+:`MQR_CTX_W] = ctx[`MQR_CTX_W-1:0];
    t[`MQR_TAG_SYM_LSB+:`MQR_SYM_W] = sym[`MQR_SYM_W-1:0];
    t[`MQR_TAG_CPEXT_LSB] = cp_ext;
    return t;
  endfunction

  // sends sc first to last of one symbol back to back
  task automatic send(input int ctx, input int sym, input bit cp_ext, input int first,
                      input int last, input bit close = 1'b1);
    for (int sc = first; sc <= last; sc++) begin
      logic [ NA*RE_W-1:0] y;
      logic [NA*EXP_W-1:0] y_exp;
      for (int a = 0; a < NA; a++) begin
        y[a*RE_W+:RE_W] = RE_W'({$urandom(), $urandom()});
        y_exp[a*EXP_W+:EXP_W] = EXP_W'($urandom_range(0, 24) - 15);
      end
      s_re_valid <= 1'b1;
      s_re_data <= y;
      s_re_exp <= y_exp;
      s_re_sc <= `MQR_SC_W'(sc);
      s_re_tag <= tag_word(ctx, sym, cp_ext);
      s_re_last <= close && (sc == last);
      s_re_left <= `MQR_RE_LEFT_W'(last - sc);
      expected_sc.push_back(sc);
      expected_y.push_back(y);
      expected_y_exp.push_back(y_exp);
      expected_end.push_back({`MQR_RE_LEFT_W'(last - sc), close && (sc == last)});
      do begin
        @(posedge clk);
      end while (!s_re_ready);
    end
    s_re_valid <= 1'b0;
    s_re_last  <= 1'b0;
  endtask

  task automatic drain();
    do begin
      @(posedge clk);
    end while (ip_busy);
  endtask

  // one full symbol: every estimate of every tap read exactly once, nothing
  // else read, and the rate against its limit
  task automatic symbol_case(input string name, input int ports_code, input int nsym, input int ctx,
                             input int sym, input bit cp_ext, input real limit, input int pa = 4,
                             input int scheme = 0, input int pb = 0);
    int  ports;
    int  ordinal [ 2];
    int  tap_sym [ 2];
    int  count;
    int  expected[NP] [4];
    int  group;
    int  slot;
    bit  ok;
    real rate;
    ports = ports_of(ports_code);
    ctx_table[ctx*CTX_W+:CTX_W] = context_word(ports_code, nsym, pa, scheme, pb);
    expected = '{default: 0};
    for (int p = 0; p < ports; p++) begin
      group = p / 2;
      count = crs_taps(group, ports, cp_ext, nsym, sym, ordinal, tap_sym);
      for (int t = 0; t < count; t++) begin
        slot = estimate_slot(group, ordinal[t], ctx);
        expected[p][slot] = 1;
      end
    end
    read_count  = '{default: 0};
    reads_total = 0;
    out_count   = 0;
    send(ctx, sym, cp_ext, 0, NSC - 1);
    drain();
    ok = 1'b1;
    for (int p = 0; p < NP; p++) begin
      for (int s = 0; s < 4; s++) begin
        for (int m = 0; m < NCRS; m++) begin
          if (read_count[p][s][m] != expected[p][s]) begin
            if (ok) begin
              $display("ERROR: %s: port %0d slot %0d m %0d read %0d times, expected %0d", name, p,
                       s, m, read_count[p][s][m], expected[p][s]);
            end
            ok = 1'b0;
          end
        end
      end
    end
    rate = real'(last_out_cycle - first_out_cycle) / real'(out_count - 1);
    $display("%s: %0d REs, %0d reads, %.3f cycles per RE (limit %.3f)", name, out_count,
             reads_total, rate, limit);
    if (out_count != NSC || rate > limit || value_errors != 0) begin
      ok = 1'b0;
    end
    if (ok) begin
      passed++;
    end else begin
      $display("ERROR: %s failed", name);
      failed++;
    end
  endtask

  // the first re of a symbol, which reads both estimates of every tap, then
  // one with no read of its own, each alone in the unit
  task automatic latency_case(input int ports_code, input int taps);
    int latency [2];
    int expected[2];
    expected = '{BASE_LATENCY + 2 * taps - 1, BASE_LATENCY};
    ctx_table[0+:CTX_W] = context_word(ports_code, 14);
    out_count = 0;
    send(0, 2, 1'b0, 0, 0, 1'b0);
    drain();
    latency[0] = first_out_cycle - accept_cycle;
    out_count  = 0;
    send(0, 2, 1'b0, 1, 1);
    drain();
    latency[1] = first_out_cycle - accept_cycle;
    $display(
        "latency, %0d taps: %0d cycles for the first RE (specified %0d), %0d without a read (specified %0d)",
        taps, latency[0], expected[0], latency[1], expected[1]);
    if (latency == expected) begin
      passed++;
    end else begin
      $display("ERROR: latency");
      failed++;
    end
  endtask

  initial begin
    ctx_table  = '0;
    s_re_valid = 1'b0;
    s_re_sc    = '0;
    s_re_tag   = '0;
    s_re_last  = 1'b0;
    s_re_left  = '0;
    s_re_data  = '0;
    s_re_exp   = '0;
    stall_on   = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // rate limits: one RE every four cycles with four ports, and four REs
    // every thirteen cycles with one and two ports
    symbol_case("four ports, symbol 2", 2, 14, 0, 2, 1'b0, 4.0);
    symbol_case("four ports, symbol 12, odd context", 2, 14, 1, 12, 1'b0, 4.0, 7, 1);
    symbol_case("four ports, symbol 8", 2, 14, 2, 8, 1'b0, 4.0);
    symbol_case("four ports, extended CP, symbol 10", 2, 12, 3, 10, 1'b1, 4.0);
    symbol_case("two ports, symbol 5", 1, 14, 0, 5, 1'b0, 3.25);
    symbol_case("two ports, NSYM 11, symbol 10", 1, 11, 1, 10, 1'b0, 3.25, 7);
    symbol_case("one port, symbol 2", 0, 14, 2, 2, 1'b0, 3.25);
    symbol_case("one port, symbol 4", 0, 14, 3, 4, 1'b0, 3.25);
    symbol_case("two ports, symbol 11, P_B 2", 1, 14, 2, 11, 1'b0, 3.25, 4, 0, 2);
    // an amplitude of 2^-1 (P_A 0 dB, P_B 3) on the full-scale estimates
    // rounds some values up to 2^17 at the first exponent
    symbol_case("two ports, symbol 4, P_B 3", 1, 14, 3, 4, 1'b0, 3.25, 4, 0, 3);
    // the zero estimates at the top exponent hold the last antenna's exponent
    symbol_case("two ports, symbol 9", 1, 14, 0, 9, 1'b0, 3.25);
    // the same with the output stalled a third of the time; no rate limit
    stall_on = 1'b1;
    symbol_case("four ports, symbol 3, output stalls", 2, 14, 1, 3, 1'b0, 1000.0);
    stall_on = 1'b0;
    latency_case(0, 2);
    latency_case(2, 8);

    if (expected_sc.size() != 0) begin
      $display("ERROR: %0d REs without a ch beat", expected_sc.size());
      failed++;
    end
    // the comparison means little if most values round to zero
    $display("%0d beats compared with the model, %0d of %0d active channel values nonzero",
             value_checks, value_nonzero, value_count);
    if (value_nonzero * 10 < value_count * 9) begin
      $display("ERROR: fewer than 90%% of the channel values are nonzero");
      failed++;
    end
    if (normal_errors != 0) begin
      $display("ERROR: %0d antenna beats outside the normalized range", normal_errors);
      failed++;
    end
    // the lower bound of the exponent with nonzero values, and a largest
    // component of exactly 2^16 above it, which the carry gives, must be seen
    $display(
        "%0d antenna beats held at the lower exponent bound with nonzero values, %0d with a largest component of 2^16",
        held_count, carry_count);
    if (held_count == 0 || carry_count == 0) begin
      $display("ERROR: the lower exponent bound or the exponent carry was not reached");
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_interp failed");
    end
    $finish;
  end

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_interp: cycle watchdog");
  end

endmodule
