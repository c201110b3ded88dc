`include "mqr_defs.vh"

module tb_eq_solve;

  parameter int MAX_LAYERS = 4;
  parameter int CASES = 400;

  localparam int LATENCY = `MQR_EQ_SOLVE_LAT(MAX_LAYERS);
  localparam int NOFF = MAX_LAYERS * (MAX_LAYERS - 1) / 2;
  localparam int GW = `MQR_GRAM_W;
  localparam int SIDE_W = 32;
  localparam longint WATCHDOG_CYCLES = 400_000;
  // an re of three or four layers takes 8 cycles, any other 4
  localparam int WIDE_SPACING = (MAX_LAYERS > 2) ? 8 : 4;
  localparam int NARROW_SPACING = 4;

  localparam int KIND_POINTS = 0;
  localparam int KIND_NOISY = 1;
  localparam int KIND_SINGULAR = 2;
  localparam int KIND_RAW = 3;
  localparam int KIND_HALF = 4;
  localparam int KIND_CHANNEL = 5;
  localparam int KINDS = 6;
  localparam int HALF_CASES = 16;
  localparam int CHANNEL_CASES = 1500;

  // budgets of the specification, section Error budget, in LSB
  localparam real BUDGET_FIXED = 0.504;
  localparam real BUDGET_PER_KAPPA = 0.0029;
  // channel words to the point, kappa up to 4 and no noise
  localparam real CHANNEL_BOUND = 0.53;
  localparam real SINR_ABS = 1.0;
  localparam real SINR_REL = 0.01;
  // a layer of a singular pair (exact sinr about 1) must stay below 2
  localparam real SINGULAR_EXACT = 72.0;
  localparam real SINGULAR_LIMIT = 128.0;

  import "DPI-C" function int tb_eq_solve_half_misses();

  import "DPI-C" function void tb_eq_solve_case(
    input int seed,
    input int kind,
    input int max_layers,
    output int layers,
    output int a_diag[4],
    output int a_off_re[6],
    output int a_off_im[6],
    output int a_exp,
    output int z_re[4],
    output int z_im[4],
    output int z_exp,
    output int sigma_mant,
    output int sigma_exp,
    output int model_x_re[4],
    output int model_x_im[4],
    output int model_sinr[4],
    output real ref_x_re[4],
    output real ref_x_im[4],
    output real ref_sinr[4],
    output real kappa
  );

  typedef struct {
    int kind;
    int layers;
    longint issued;
    int model_x_re[4];
    int model_x_im[4];
    int model_sinr[4];
    real ref_x_re[4];
    real ref_x_im[4];
    real ref_sinr[4];
    real kappa;
  } expect_t;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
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

  logic s_valid = 1'b0;
  logic [`MQR_LAYER_W-1:0] s_layers = '0;
  logic [MAX_LAYERS*GW-1:0] s_a_diag = '0;
  logic [NOFF*2*GW-1:0] s_a_off = '0;
  logic signed [`MQR_GRAM_EXP_W-1:0] s_a_exp = '0;
  logic [MAX_LAYERS*2*GW-1:0] s_z = '0;
  logic signed [`MQR_GRAM_EXP_W-1:0] s_z_exp = '0;
  logic [`MQR_SIGMA_MANT_W-1:0] s_sigma_mant = '0;
  logic signed [`MQR_GRAM_EXP_W-1:0] s_sigma_exp = '0;
  logic [SIDE_W-1:0] s_side = '0;
  logic m_valid;
  logic [`MQR_LAYER_W-1:0] m_layers;
  logic [MAX_LAYERS*2*`MQR_EQ_W-1:0] m_x;
  logic [MAX_LAYERS*`MQR_SINR_W-1:0] m_sinr;
  logic [SIDE_W-1:0] m_side;

  mqr_eq_solve #(
      .MAX_LAYERS(MAX_LAYERS),
      .SIDE_W    (SIDE_W)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (s_valid),
      .s_layers    (s_layers),
      .s_a_diag    (s_a_diag),
      .s_a_off     (s_a_off),
      .s_a_exp     (s_a_exp),
      .s_z         (s_z),
      .s_z_exp     (s_z_exp),
      .s_sigma_mant(s_sigma_mant),
      .s_sigma_exp (s_sigma_exp),
      .s_side      (s_side),
      .m_valid     (m_valid),
      .m_layers    (m_layers),
      .m_x         (m_x),
      .m_sinr      (m_sinr),
      .m_side      (m_side)
  );

  expect_t pending[$];
  int mismatches = 0;
  int bound_failures = 0;
  int received = 0;
  int passed_cases = 0;
  int failed_cases = 0;
  real worst_err[KINDS];
  real worst_sinr_rel[KINDS];
  int checked_layers[KINDS];
  int checked_singular = 0;
  int worst_singular = 0;

  initial begin
    for (int k = 0; k < KINDS; k++) begin
      worst_err[k] = 0.0;
      worst_sinr_rel[k] = 0.0;
      checked_layers[k] = 0;
    end
  end

  // output check against the model and the double-precision reference
  always @(posedge clk) begin
    if (rst_n && m_valid) begin
      expect_t e;
      bit ok;
      ok = 1'b1;
      if (pending.size() == 0) begin
        $display("FAIL result without a pending RE at cycle %0d", cycle);
        mismatches++;
        failed_cases++;
      end else begin
        e = pending.pop_front();
        if (cycle - e.issued != LATENCY) begin
          $display("FAIL latency %0d, expected %0d", cycle - e.issued, LATENCY);
          ok = 1'b0;
        end
        if (m_layers != e.layers - 1) begin
          $display("FAIL layer count %0d, expected %0d", m_layers + 1, e.layers);
          ok = 1'b0;
        end
        for (int l = 0; l < MAX_LAYERS; l++) begin
          int xi;
          int xq;
          int sinr;
          xi   = $signed(m_x[l*32+:16]);
          xq   = $signed(m_x[l*32+16+:16]);
          sinr = m_sinr[l*16+:16];
          if ($isunknown(m_x[l*32+:32]) || $isunknown(m_sinr[l*16+:16])) begin
            $display("FAIL unknown output bits, case %0d layer %0d", m_side, l);
            ok = 1'b0;
          end
          if (xi != e.model_x_re[l] || xq != e.model_x_im[l] || sinr != e.model_sinr[l]) begin
            if (mismatches < 20) begin
              $display(
                  "MISMATCH case %0d kind %0d layer %0d: rtl (%0d, %0d, %0d) model (%0d, %0d, %0d)",
                  m_side, e.kind, l, xi, xq, sinr, e.model_x_re[l], e.model_x_im[l],
                  e.model_sinr[l]);
            end
            mismatches++;
            ok = 1'b0;
          end
          if (l < e.layers && e.kind != KIND_RAW && e.kind != KIND_HALF) begin
            real err;
            real bound;
            err = (xi - e.ref_x_re[l]) < 0 ? e.ref_x_re[l] - xi : xi - e.ref_x_re[l];
            if ((xq - e.ref_x_im[l]) < 0 ? e.ref_x_im[l] - xq > err : xq - e.ref_x_im[l] > err) begin
              err = (xq - e.ref_x_im[l]) < 0 ? e.ref_x_im[l] - xq : xq - e.ref_x_im[l];
            end
            bound = (e.kind == KIND_CHANNEL) ? CHANNEL_BOUND : BUDGET_FIXED + BUDGET_PER_KAPPA * e.kappa;
            checked_layers[e.kind]++;
            if (e.kind != KIND_SINGULAR) begin
              if (err > worst_err[e.kind]) worst_err[e.kind] = err;
              if (err > bound) begin
                $display(
                    "FAIL case %0d kind %0d layer %0d: %0.3f LSB from the reference, bound %0.3f",
                    m_side, e.kind, l, err, bound);
                bound_failures++;
                ok = 1'b0;
              end
            end
            if (e.kind != KIND_POINTS && e.kind != KIND_CHANNEL) begin
              real target;
              real rel;
              target = e.ref_sinr[l] > 65535.0 ? 65535.0 : e.ref_sinr[l];
              rel = (sinr - target) < 0 ? target - sinr : sinr - target;
              if (e.kind == KIND_SINGULAR && target <= SINGULAR_EXACT) begin
                checked_singular++;
                if (sinr > worst_singular) worst_singular = sinr;
                if (sinr > SINGULAR_LIMIT) begin
                  $display("FAIL case %0d layer %0d of a singular pair: sinr %0d, limit %0.0f",
                           m_side, l, sinr, SINGULAR_LIMIT);
                  bound_failures++;
                  ok = 1'b0;
                end
              end else if (rel > SINR_ABS + SINR_REL * target) begin
                $display("FAIL case %0d kind %0d layer %0d: sinr %0d, reference %0.2f", m_side,
                         e.kind, l, sinr, e.ref_sinr[l]);
                bound_failures++;
                ok = 1'b0;
              end
              if (target >= 1.0 && rel / target > worst_sinr_rel[e.kind]) begin
                worst_sinr_rel[e.kind] = rel / target;
              end
            end
          end
        end
        if (ok) passed_cases++;
        else failed_cases++;
      end
      received++;
    end
  end

  longint last_issued = -100;
  int last_layers = 1;
  // REs at the closest spacing, by the widths of the one before and this one
  int closest[2][2] = '{'{0, 0}, '{0, 0}};
  int flushes = 0;
  int flushed_res = 0;

  // use of the multipliers: one busy flag per unit of the folded solver, in
  // which every multiplier starts a product when the flag is set; column 2 of
  // the large build has no l unit of its own
  `include "mqr_eq_solve_sched.vh"

  localparam int COLS = MAX_LAYERS - 1;
  localparam int POOL_UNITS = subst_pool_units(MAX_LAYERS);
  localparam int POOL_CYCLES = (3 * NOFF + POOL_UNITS - 1) / POOL_UNITS;
  localparam int SCALE_START = col_start(MAX_LAYERS, MAX_LAYERS - 1) + SCHED_PIVOT_LAT +
      subst_latency(MAX_LAYERS);
  localparam int UNITS = 1 + 2 * COLS + 1 + 1 + POOL_UNITS + 1 + 1;
  localparam int FULL_RES = 100;

  logic [UNITS-1:0] unit_busy;
  string unit_name[UNITS];
  bit unit_shown[UNITS];
  int unit_count[UNITS];
  bit measuring = 1'b0;
  int measured_cycles = 0;

  assign unit_busy[0] = |dut.pivot_busy;
  for (genvar j = 0; j < COLS; j++) begin : g_col_busy
    localparam int NDU = col_units(MAX_LAYERS, j);
    localparam int NC = col_cycles(MAX_LAYERS, j);
    if (col_l_guest(MAX_LAYERS, j) != 0) begin : g_guest
      assign unit_busy[1+2*j] = 1'b0;
    end else begin : g_own
      assign unit_busy[1+2*j] = |{dut.g_col[j].u_col.l_guest_busy, dut.g_col[j].u_col.l_busy};
    end
    // of the dot units of a column the last has the fewest operations
    assign unit_busy[2+2*j] = |dut.g_col[j].u_col.dot_busy[(NDU-1)*NC+:NC];
  end
  assign unit_busy[1+2*COLS] = |dut.u_subst.valid_at[SCHED_V_START+:MAX_LAYERS];
  assign unit_busy[2+2*COLS] = |dut.u_subst.mr_busy;
  for (genvar d = 0; d < POOL_UNITS; d++) begin : g_pool_busy
    assign unit_busy[3+2*COLS+d] = |dut.u_subst.pool_busy[d*POOL_CYCLES+:POOL_CYCLES];
  end
  assign unit_busy[3+2*COLS+POOL_UNITS] = |dut.core_valid_at[SCALE_START+:MAX_LAYERS];
  assign unit_busy[4+2*COLS+POOL_UNITS] = 1'b0;

  initial begin
    unit_name[0] = "pivot";
    for (int j = 0; j < COLS; j++) begin
      unit_name[1+2*j] = $sformatf("l of column %0d", j);
      unit_name[2+2*j] = $sformatf("last dot unit of column %0d", j);
    end
    unit_name[1+2*COLS] = "v";
    unit_name[2+2*COLS] = "g";
    for (int d = 0; d < POOL_UNITS; d++) unit_name[3+2*COLS+d] = $sformatf("pool unit %0d", d);
    unit_name[3+2*COLS+POOL_UNITS] = "scale";
    unit_name[4+2*COLS+POOL_UNITS] = "";
    foreach (unit_count[u]) begin
      unit_count[u] = 0;
      unit_shown[u] = (unit_name[u] != "");
    end
    // column 2 of the large build uses column 1's l multiplier, and the
    // small build's g runs on the pool
    if (MAX_LAYERS > 2) unit_shown[1+2*(COLS-1)] = 1'b0;
    else unit_shown[2+2*COLS] = 1'b0;
  end

  always @(posedge clk) begin
    if (measuring) begin
      measured_cycles++;
      for (int u = 0; u < UNITS; u++) if (unit_busy[u]) unit_count[u]++;
    end
  end

  int full_layers = 0;

  function automatic int cases_of(input int kind);
    return (kind == KIND_HALF) ? HALF_CASES : (kind == KIND_CHANNEL) ? CHANNEL_CASES : CASES;
  endfunction

  task automatic issue(input int seed, input int kind);
    expect_t e;
    int a_diag[4];
    int a_off_re[6];
    int a_off_im[6];
    int z_re[4];
    int z_im[4];
    int a_exp;
    int z_exp;
    int sigma_mant;
    int sigma_exp;
    // in the phase of full REs, the next seed that draws the most layers
    do begin
      tb_eq_solve_case(seed, kind, MAX_LAYERS, e.layers, a_diag, a_off_re, a_off_im, a_exp, z_re,
                       z_im, z_exp, sigma_mant, sigma_exp, e.model_x_re, e.model_x_im,
                       e.model_sinr, e.ref_x_re, e.ref_x_im, e.ref_sinr, e.kappa);
      if (full_layers != 0 && e.layers != full_layers) seed += 100000;
    end while (full_layers != 0 && e.layers != full_layers);
    e.kind = kind;
    // the closest start the solver takes after the re before
    while (cycle + 1 < last_issued + ((e.layers > 2) ? WIDE_SPACING : NARROW_SPACING)) begin
      s_valid <= 1'b0;
      @(posedge clk);
    end
    for (int i = 0; i < MAX_LAYERS; i++) begin
      s_a_diag[i*GW+:GW] <= a_diag[i][GW-1:0];
      s_z[i*2*GW+:2*GW]  <= {z_im[i][GW-1:0], z_re[i][GW-1:0]};
    end
    for (int i = 0; i < NOFF; i++) begin
      s_a_off[i*2*GW+:2*GW] <= {a_off_im[i][GW-1:0], a_off_re[i][GW-1:0]};
    end
    s_layers <= e.layers - 1;
    s_a_exp <= a_exp;
    s_z_exp <= z_exp;
    s_sigma_mant <= sigma_mant;
    s_sigma_exp <= sigma_exp;
    s_side <= seed;
    s_valid <= 1'b1;
    e.issued = cycle + 1;
    if (e.issued - last_issued == ((e.layers > 2) ? WIDE_SPACING : NARROW_SPACING)) begin
      closest[last_layers > 2][e.layers > 2]++;
    end
    last_issued = e.issued;
    last_layers = e.layers;
    pending.push_back(e);
    @(posedge clk);
  endtask

  task automatic flush_after(input int wait_cycles);
    s_valid <= 1'b0;
    repeat (wait_cycles) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    flushed_res += pending.size();
    pending.delete();
    flushes++;
    last_issued = -100;
  endtask

  initial begin
    int seed;
    seed = 1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int kind = 0; kind < KINDS; kind++) begin
      for (int c = 0; c < cases_of(kind); c++) begin
        issue(seed, kind);
        seed++;
        // an epoch change drops every RE in the solver, wherever it is
        if ((kind == KIND_NOISY || kind == KIND_RAW) && c % 50 == 25) begin
          flush_after(c % 11);
        end
        // at the closest spacing for the first half of each kind, then with
        // random gaps.
        // s_valid is cleared only ahead of a gap, because Verilator 5.052
        // keeps the first of two non-blocking writes in one time step here
        if (c >= cases_of(kind) / 2) begin
          int gap;
          gap = $urandom_range(0, 8);
          if (gap > 0) s_valid <= 1'b0;
          repeat (gap) @(posedge clk);
        end
      end
    end
    // REs of the most layers at their closest spacing; the units are counted
    // while every stage holds them, from one latency after the first to the last
    s_valid <= 1'b0;
    repeat (LATENCY + 10) @(posedge clk);
    full_layers = MAX_LAYERS;
    fork
      begin
        for (int c = 0; c < FULL_RES; c++) begin
          issue(seed, KIND_NOISY);
          seed++;
        end
      end
      begin
        @(posedge s_valid);
        repeat (LATENCY + 8) @(posedge clk);
        measuring = 1'b1;
        repeat ((FULL_RES * WIDE_SPACING - LATENCY - 16) / WIDE_SPACING * WIDE_SPACING) @(posedge clk);
        measuring = 1'b0;
      end
    join
    full_layers = 0;
    s_valid <= 1'b0;
    repeat (LATENCY + 10) @(posedge clk);
    if (pending.size() != 0) begin
      $display("FAIL %0d REs without a result", pending.size());
      failed_cases += pending.size();
    end
    if (tb_eq_solve_half_misses() != 0) begin
      $display("FAIL the directed cases of a sum with a fraction of one half missed it (%0d)",
               tb_eq_solve_half_misses());
      failed_cases++;
    end
    if (closest[0][0] == 0 || (MAX_LAYERS > 2 &&
        (closest[0][1] == 0 || closest[1][0] == 0 || closest[1][1] == 0))) begin
      $display("FAIL a change of width at the closest spacing was not driven");
      failed_cases++;
    end
    $display("eq_solve MAX_LAYERS=%0d: %0d REs, %0d model mismatches, %0d bound failures",
             MAX_LAYERS, received, mismatches, bound_failures);
    $display("  multipliers over %0d cycles of %0d-layer REs, one every %0d cycles:", measured_cycles,
             MAX_LAYERS, WIDE_SPACING);
    for (int u = 0; u < UNITS; u++) begin
      if (!unit_shown[u]) continue;
      $display("    %s: busy in %0d cycles (%0.1f %%)", unit_name[u], unit_count[u],
               100.0 * unit_count[u] / measured_cycles);
      if (2 * unit_count[u] < measured_cycles) begin
        $display("FAIL %s works in fewer than half of the cycles", unit_name[u]);
        failed_cases++;
      end
    end
    $display(
        "  closest spacing: %0d narrow after narrow, %0d wide after narrow, %0d narrow after wide, %0d wide after wide",
        closest[0][0], closest[0][1], closest[1][0], closest[1][1]);
    $display("  %0d flushes dropped %0d REs in flight; %0d directed REs with a half in a sum",
             flushes, flushed_res, HALF_CASES);
    $display(
        "  noiseless, kappa <= 4: worst %0.4f LSB from the exact solution (bound %0.3f + %0.4f kappa), %0d layers",
        worst_err[KIND_POINTS], BUDGET_FIXED, BUDGET_PER_KAPPA, checked_layers[KIND_POINTS]);
    $display(
        "  channel words, kappa <= 4: worst %0.4f LSB from the exact solution (bound %0.2f), %0d layers",
        worst_err[KIND_CHANNEL], CHANNEL_BOUND, checked_layers[KIND_CHANNEL]);
    $display(
        "  noisy, kappa <= 16: worst %0.4f LSB from exact mmse, worst sinr error %0.5f relative, %0d layers",
        worst_err[KIND_NOISY], worst_sinr_rel[KIND_NOISY], checked_layers[KIND_NOISY]);
    $display("  singular: %0d layers of singular pairs, highest sinr word %0d (limit %0.0f)",
             checked_singular, worst_singular, SINGULAR_LIMIT);
    $display("  singular: other layers, worst sinr error %0.5f relative",
             worst_sinr_rel[KIND_SINGULAR]);
    $display("%0d passed, %0d failed", passed_cases, failed_cases);
    $finish;
  end

endmodule
