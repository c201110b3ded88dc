`include "mqr_defs.vh"

module tb_eq_rate;

  parameter int NA = 4;
  parameter int ML = 4;
  parameter int RES = 3000;

  localparam int CTX_W = `MQR_CTX_FIELD_W;
  localparam longint WATCHDOG_CYCLES = 200_000;
  localparam int WARMUP = 200;
  // closest acceptance of the specification (Equalizer, section Rates and ordering)
  localparam int NARROW_PERIOD = 4;
  localparam int WIDE_PERIOD = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $display("0 passed, 1 failed");
      $finish;
    end
  end

  // four spatial contexts, one per layer count (the small build caps at two)
  logic [`MQR_NUM_CTX*CTX_W-1:0] ctx_table;

  initial begin
    ctx_table = '0;
    for (int c = 0; c < `MQR_NUM_CTX; c++) begin
      ctx_table[c*CTX_W+`MQR_CTX_SCHEME_LSB+:`MQR_SCHEME_W] = (c % 2) ? `MQR_SCHEME_OLSM : `MQR_SCHEME_CLSM;
      ctx_table[c*CTX_W+`MQR_CTX_PORTS_LSB+:`MQR_PORTS_W] = (ML > 2) ? `MQR_PORTS_4 : `MQR_PORTS_2;
      ctx_table[c*CTX_W+`MQR_CTX_LAYERS_LSB+:`MQR_LAYER_W] = c[1:0];
    end
  end

  logic s_ch_valid = 1'b0;
  logic s_ch_ready;
  logic [NA*`MQR_RE_W-1:0] s_ch_y = '0;
  logic [NA*`MQR_EXP_W-1:0] s_ch_y_exp = '0;
  logic [NA*`MQR_MAX_PORTS*`MQR_RE_W-1:0] s_ch_h = '0;
  logic [NA*`MQR_EXP_W-1:0] s_ch_h_exp = '0;
  logic [`MQR_NOISE_W-1:0] s_ch_noise = '0;
  logic [`MQR_SC_W-1:0] s_ch_sc = '0;
  logic [`MQR_TAG_W-1:0] s_ch_tag = '0;
  logic m_eq_valid;
  logic m_eq_ready = 1'b1;
  logic [ML*2*`MQR_EQ_W-1:0] m_eq_sym;
  logic [ML*`MQR_SINR_W-1:0] m_eq_sinr;
  logic [`MQR_SC_W-1:0] m_eq_sc;
  logic [`MQR_TAG_W-1:0] m_eq_tag;
  logic m_eq_last;
  logic m_eq_eos;
  logic [`MQR_RE_LEFT_W-1:0] m_eq_left;
  logic eq_meas_valid;
  logic [31:0] eq_meas_sinr;
  logic eq_busy;

  mqr_equalizer #(
      .NUM_ANTENNAS(NA),
      .MAX_LAYERS  (ML)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_input_en (1'b1),
      .cfg_epoch    (1'b0),
      .ctx_table    (ctx_table),
      .s_ch_valid   (s_ch_valid),
      .s_ch_ready   (s_ch_ready),
      .s_ch_y       (s_ch_y),
      .s_ch_y_exp   (s_ch_y_exp),
      .s_ch_h       (s_ch_h),
      .s_ch_h_exp   (s_ch_h_exp),
      .s_ch_noise   (s_ch_noise),
      .s_ch_sc      (s_ch_sc),
      .s_ch_tag     (s_ch_tag),
      .s_ch_last    (1'b0),
      .s_ch_eos     (1'b0),
      .s_ch_left    ('0),
      .m_eq_valid   (m_eq_valid),
      .m_eq_ready   (m_eq_ready),
      .m_eq_sym     (m_eq_sym),
      .m_eq_sinr    (m_eq_sinr),
      .m_eq_sc      (m_eq_sc),
      .m_eq_tag     (m_eq_tag),
      .m_eq_last    (m_eq_last),
      .m_eq_eos     (m_eq_eos),
      .m_eq_left    (m_eq_left),
      .eq_meas_valid(eq_meas_valid),
      .eq_meas_sinr (eq_meas_sinr),
      .eq_busy      (eq_busy)
  );

  // random words, and a context, hence a layer count, drawn afresh for every re
  function automatic int layers_of(input logic [`MQR_TAG_W-1:0] tag);
    int field;
    field = `MQR_TAG_CTX(tag);
    return (field + 1 > ML) ? ML : field + 1;
  endfunction

  task automatic next_beat(input int index);
    for (int a = 0; a < NA; a++) begin
      s_ch_y[a*`MQR_RE_W+:`MQR_RE_W] <= {$urandom, $urandom};
      s_ch_y_exp[a*`MQR_EXP_W+:`MQR_EXP_W] <= $urandom_range(0, 7);
      s_ch_h_exp[a*`MQR_EXP_W+:`MQR_EXP_W] <= $urandom_range(0, 7);
      for (int p = 0; p < `MQR_MAX_PORTS; p++) begin
        s_ch_h[(a*`MQR_MAX_PORTS+p)*`MQR_RE_W+:`MQR_RE_W] <= {$urandom, $urandom};
      end
    end
    s_ch_noise <= $urandom;
    s_ch_sc <= index[`MQR_SC_W-1:0];
    s_ch_tag <= '0;
    s_ch_tag[`MQR_TAG_CTX_LSB+:`MQR_CTX_W] <= $urandom_range(0, `MQR_NUM_CTX - 1);
  endtask

  // acceptance and output at the ports
  int accepted = 0;
  int delivered = 0;
  int failures = 0;
  longint first_take = -1;
  longint last_take = 0;
  longint last_period = 0;
  longint needed = 0;
  longint first_out = -1;
  longint last_out = 0;
  int wide_count = 0;
  int changes = 0;
  int last_layers = 0;
  int expected_sc[$];
  longint accept_cycle[$];
  int accept_items[$];
  // latency from acceptance to m_eq, by the RE's items
  longint latency_min[2] = '{0, 0};
  longint latency_max[2] = '{0, 0};
  int latency_seen[2] = '{0, 0};

  always @(posedge clk) begin
    if (rst_n && s_ch_valid && s_ch_ready) begin
      int n;
      n = layers_of(s_ch_tag);
      if (accepted >= WARMUP && accepted < WARMUP + RES) begin
        if (first_take < 0) first_take = cycle;
        else needed += last_period;
        last_take = cycle;
        if (n > 2) wide_count++;
        if (n > 2 != last_layers > 2) changes++;
      end
      last_period = (n > 2 && ML > 2) ? WIDE_PERIOD : NARROW_PERIOD;
      last_layers = n;
      expected_sc.push_back(s_ch_sc);
      accept_cycle.push_back(cycle);
      accept_items.push_back((n > 2) ? 2 * NA : NA);
      accepted++;
    end
    if (rst_n && m_eq_valid && m_eq_ready) begin
      int sc;
      int items;
      longint took;
      sc = expected_sc.pop_front();
      items = accept_items.pop_front();
      took = cycle - accept_cycle.pop_front();
      if (latency_seen[items > NA] == 0 || took < latency_min[items > NA]) latency_min[items > NA] = took;
      if (latency_seen[items > NA] == 0 || took > latency_max[items > NA]) latency_max[items > NA] = took;
      latency_seen[items > NA]++;
      if (m_eq_sc != sc[`MQR_SC_W-1:0]) begin
        if (failures < 10) $display("FAIL output out of order: sc %0d, expected %0d", m_eq_sc, sc);
        failures++;
      end
      if (delivered >= WARMUP && delivered < WARMUP + RES) begin
        if (first_out < 0) first_out = cycle;
        last_out = cycle;
      end
      delivered++;
    end
  end

  initial begin
    int index;
    index = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    next_beat(index);
    s_ch_valid <= 1'b1;
    while (accepted < 2 * WARMUP + RES) begin
      @(posedge clk);
      if (s_ch_ready) begin
        index++;
        next_beat(index);
      end
    end
    s_ch_valid <= 1'b0;
    repeat (400) @(posedge clk);
    // every re is taken at its own closest spacing, and the output keeps pace
    if (last_take - first_take != needed) begin
      $display("FAIL input: %0d REs took %0d cycles, %0d at the specified rate", RES,
               last_take - first_take, needed);
      failures++;
    end
    if (last_out - first_out > needed + 8) begin
      $display("FAIL output: %0d REs left in %0d cycles, input took %0d", RES, last_out - first_out,
               needed);
      failures++;
    end
    // the specification's figure (Equalizer, section Rates and ordering):
    // n + 16 + LAT to the fifo, and one cycle through it
    for (int w = 0; w < 2; w++) begin
      int items;
      items = w ? 2 * NA : NA;
      if (latency_seen[w] != 0 && (latency_min[w] != latency_max[w] ||
          latency_min[w] != items + 16 + `MQR_EQ_SOLVE_LAT(ML) + 1)) begin
        $display("FAIL latency with %0d items: %0d to %0d cycles, specified %0d", items,
                 latency_min[w], latency_max[w], items + 16 + `MQR_EQ_SOLVE_LAT(ML) + 1);
        failures++;
      end
    end
    if (delivered != accepted) begin
      $display("FAIL %0d REs accepted, %0d delivered", accepted, delivered);
      failures++;
    end
    if (ML > 2 && (wide_count == 0 || wide_count == RES || changes < RES / 4)) begin
      $display("FAIL the stream did not mix widths (%0d wide, %0d changes)", wide_count, changes);
      failures++;
    end
    $display(
        "eq_rate NA=%0d ML=%0d: %0d REs (%0d of three or four layers, %0d width changes) accepted in %0d cycles against %0d at one per 4 or 8, delivered in %0d",
        NA, ML, RES, wide_count, changes, last_take - first_take, needed, last_out - first_out);
    $display("  latency from acceptance to m_eq: %0d to %0d cycles with %0d items, %0d to %0d with %0d",
             latency_min[0], latency_max[0], NA, latency_min[1], latency_max[1], 2 * NA);
    $display("%0d passed, %0d failed", (failures == 0) ? 1 : 0, (failures == 0) ? 0 : 1);
    $finish;
  end

endmodule
