`include "mqr_defs.vh"

// ramp rotator of the RE buffer against the C model, one bin per cycle, at
// every FFT size and window advance, with bins of 16 to 24 bits and the
// corners of the 24-bit word
module tb_rb_ramp;

  `include "mqr_model_dpi.svh"

  parameter int BINS = 400000;
  parameter int WATCHDOG_CYCLES = 1000000;

  localparam int W = `MQR_FFT_BIN_W;
  localparam int MANT_W = `MQR_BIN_W;
  localparam int LATENCY = 5;
  localparam int SHIFTS = 7;
  localparam int QUARTER = 512;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic [2*W-1:0] s_data = '0;
  logic [`MQR_BIN_IDX_W-1:0] s_phase = '0;
  logic [`MQR_EST_RE_W-1:0] m_crs_data_reg;
  logic [`MQR_RE_STORE_W-1:0] m_store_data_reg;

  mqr_rb_ramp dut (
      .clk             (clk),
      .s_data          (s_data),
      .s_phase         (s_phase),
      .m_crs_data_reg  (m_crs_data_reg),
      .m_store_data_reg(m_store_data_reg)
  );

  typedef struct {
    logic [`MQR_EST_RE_W-1:0]   crs;
    logic [`MQR_RE_STORE_W-1:0] store;
  } expect_t;

  expect_t pipe[$];
  int passed = 0;
  int failed = 0;
  int cycle = 0;
  bit entry_seen[QUARTER];
  int quadrant_seen[4] = '{default: 0};
  int shift_seen[SHIFTS] = '{default: 0};
  int saturated = 0;

  function automatic logic signed [W-1:0] bin_part(input logic [31:0] draw);
    int width;
    width = 16 + int'(draw[31:28]) % 9;
    if (draw[27:24] == 4'd0) begin
      case (draw[1:0])
        2'd0: return -(1 <<< (W - 1));
        2'd1: return (1 <<< (W - 1)) - 1;
        2'd2: return (1 <<< (MANT_W - 1 + int'(draw[4:2]) % SHIFTS)) - 1;
        default: return -(1 <<< (MANT_W - 1 + int'(draw[4:2]) % SHIFTS));
      endcase
    end
    return $signed(draw[W-1:0]) >>> (W - width);
  endfunction

  // P = ((k * adv) mod N) * (2048 / N), with N = 2^(7 + nsize)
  function automatic int phase_of(input int nsize, input int adv, input int k);
    return ((k * adv) & ((128 << nsize) - 1)) << (4 - nsize);
  endfunction

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed <= 20) $display("FAIL @%0d: %s", cycle, what);
    end
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // the table against the rule of the specification, every entry
  localparam int TABLE_FRAC = 26;
  localparam real TWO_PI = 6.283185307179586;

  function automatic longint table_entry(input int r, input bit sine);
    real value;
    value = real'(64'sd1 <<< TABLE_FRAC) * (sine ? $sin(TWO_PI * r / 2048.0) : $cos(TWO_PI * r / 2048.0));
    return longint'($floor(value + 0.5));
  endfunction

  initial begin
    @(negedge clk);
    for (int r = 0; r < QUARTER; r++) begin
      s_phase <= `MQR_BIN_IDX_W'(r);
      @(negedge clk);
      check(longint'(dut.u_table.cos_value) == table_entry(r, 1'b0), $sformatf(
            "table cosine %0d is %0d, specification %0d", r, dut.u_table.cos_value, table_entry(r, 1'b0)));
      check(longint'(dut.u_table.sin_value) == table_entry(r, 1'b1), $sformatf(
            "table sine %0d is %0d, specification %0d", r, dut.u_table.sin_value, table_entry(r, 1'b1)));
    end

    repeat (LATENCY + 1) @(negedge clk);
    for (int n = 0; n < BINS + LATENCY - 1; n++) begin
      expect_t e;
      if (n < BINS) begin
        int nsize;
        int adv;
        int k;
        int phase;
        int x;
        int y;
        int crs_re;
        int crs_im;
        int data_re;
        int data_im;
        int shift;
        // half of the bins at 2048 points, which alone reach the odd table entries
        nsize = $urandom_range(0, 1) ? 4 : $urandom_range(0, 3);
        adv = $urandom_range(0, 2047) - 1024;
        k = $urandom_range(0, (128 << nsize) - 1);
        x = bin_part($urandom);
        y = bin_part($urandom);
        phase = phase_of(nsize, adv, k);
        crs_re = x;
        crs_im = y;
        mqr_dpi_rb_ramp_crs(nsize, adv, k, crs_re, crs_im);
        data_re = x;
        data_im = y;
        shift = mqr_dpi_rb_ramp_data(nsize, adv, k, data_re, data_im);
        e.crs = {W'(crs_im), W'(crs_re)};
        e.store = {`MQR_RE_SHIFT_W'(shift), MANT_W'(data_im), MANT_W'(data_re)};
        pipe.push_back(e);
        entry_seen[phase%QUARTER] = 1'b1;
        quadrant_seen[phase/QUARTER]++;
        if (shift >= 0 && shift < SHIFTS) shift_seen[shift]++;
        if (crs_re == (1 <<< (W - 1)) - 1 || crs_re == -(1 <<< (W - 1)) || crs_im == (1 <<< (W - 1)) - 1 ||
            crs_im == -(1 <<< (W - 1)))
          saturated++;
        s_data  <= {W'(y), W'(x)};
        s_phase <= `MQR_BIN_IDX_W'(phase);
      end
      @(negedge clk);
      if (n >= LATENCY - 1) begin
        e = pipe.pop_front();
        check(m_crs_data_reg == e.crs, $sformatf("crs re %h, model %h", m_crs_data_reg, e.crs));
        check(m_store_data_reg == e.store, $sformatf("stored re %h, model %h", m_store_data_reg, e.store));
      end
    end

    for (int r = 0; r < QUARTER; r++) check(entry_seen[r], $sformatf("table entry %0d never used", r));
    for (int q = 0; q < 4; q++) check(quadrant_seen[q] != 0, $sformatf("quadrant %0d never used", q));
    for (int s = 0; s < SHIFTS; s++) check(shift_seen[s] != 0, $sformatf("no data re of shift %0d", s));
    check(saturated != 0, "no crs re saturated");
    $display("data res of shifts 0 to 6: %0d, %0d, %0d, %0d, %0d, %0d, %0d; %0d crs res saturated", shift_seen[0],
             shift_seen[1], shift_seen[2], shift_seen[3], shift_seen[4], shift_seen[5], shift_seen[6],
             saturated);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // cycle watchdog
  always @(posedge clk) begin
    if (cycle == WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

endmodule
