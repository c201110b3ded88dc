`include "mqr_defs.vh"
`include "mqr_eq_defs.vh"

module tb_eq_gram #(
    parameter int NA = 4,
    parameter int ML = 4,
    parameter int CASES = 4000
);

  localparam int NP = `MQR_MAX_PORTS;
  localparam int RE_W = `MQR_RE_W;
  localparam int GW = `MQR_GRAM_W;
  localparam int NOFF = ML * (ML - 1) / 2;
  localparam int INFO_W = 2 + 16 + 14 + 16;
  localparam int ITEM_W = 3 + RE_W + 12 + INFO_W;
  localparam int WATCHDOG_CYCLES = CASES * 8 + 1000;

  import "DPI-C" function void gram_ref_case(
    input int seed,
    input int na,
    input int max_layers,
    output int cfg[6],
    output int h[32],
    output int y[8],
    output int eh[4],
    output int ey[4],
    output int noise,
    output int expected[29]
  );

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // items into the precoder
  logic item_valid;
  logic [`MQR_PRECODE_ADDR_W-1:0] item_address;
  logic [NP*RE_W-1:0] item_h;
  logic [ITEM_W-1:0] item_side;

  wire heff_valid;
  wire [2*`MQR_EQ_HEFF_RE_W-1:0] heff;
  wire [ITEM_W-1:0] heff_side;

  mqr_eq_precode #(
      .ITEM_W(ITEM_W)
  ) u_precode (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (1'b0),
      .item_valid  (item_valid),
      .item_address(item_address),
      .item_h      (item_h),
      .item_side   (item_side),
      .heff_valid  (heff_valid),
      .heff        (heff),
      .heff_side   (heff_side)
  );

  wire gram_valid;
  wire [`MQR_LAYER_W-1:0] gram_layers;
  wire [ML*GW-1:0] gram_a_diag;
  wire [NOFF*2*GW-1:0] gram_a_off;
  wire signed [`MQR_GRAM_EXP_W-1:0] gram_a_exp;
  wire [ML*2*GW-1:0] gram_z;
  wire signed [`MQR_GRAM_EXP_W-1:0] gram_z_exp;
  wire [9:0] gram_sigma_mant;
  wire signed [`MQR_GRAM_EXP_W-1:0] gram_sigma_exp;
  wire [15:0] gram_side;
  wire [ML-1:0] gram_void;

  wire [INFO_W-1:0] heff_info = heff_side[ITEM_W-1-:INFO_W];

  mqr_eq_gram #(
      .MAX_LAYERS(ML),
      .SIDE_W    (16)
  ) u_gram (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (1'b0),
      .item_valid       (heff_valid),
      .item_first       (heff_side[0]),
      .item_last        (heff_side[1]),
      .item_half        (heff_side[2]),
      .item_heff        (heff),
      .item_y           (heff_side[3+:RE_W]),
      .item_cross_shift (heff_side[3+RE_W+:6]),
      .item_energy_shift(heff_side[3+RE_W+6+:6]),
      .item_layers      (heff_info[0+:2]),
      .item_noise       (heff_info[2+:16]),
      .item_xe          (heff_info[18+:7]),
      .item_ge          (heff_info[25+:7]),
      .item_side        (heff_info[INFO_W-1-:16]),
      .out_valid        (gram_valid),
      .out_layers       (gram_layers),
      .out_a_diag       (gram_a_diag),
      .out_a_off        (gram_a_off),
      .out_a_exp        (gram_a_exp),
      .out_z            (gram_z),
      .out_z_exp        (gram_z_exp),
      .out_sigma_mant   (gram_sigma_mant),
      .out_sigma_exp    (gram_sigma_exp),
      .out_side         (gram_side),
      .out_void         (gram_void)
  );

  // expected words, in order
  typedef struct {
    int index;
    int layers;
    int expected[29];
  } case_t;
  case_t queue[$];

  int passed = 0;
  int failed = 0;
  int voids_seen = 0;
  int partial_voids_seen = 0;
  int shown = 0;

  function automatic int sx(input logic [GW-1:0] word);
    return int'($signed(word));
  endfunction

  always @(posedge clk) begin
    if (rst_n && gram_valid) begin
      case_t c;
      int got[29];
      bit ok;
      if (queue.size() == 0) begin
        $display("ERROR: gram result without a case");
        failed++;
      end else begin
        c  = queue.pop_front();
        ok = 1'b1;
        for (int l = 0; l < 4; l++) begin
          got[l] = (l < ML) ? sx(gram_a_diag[l*GW+:GW]) : 0;
          got[16+l] = (l < ML) ? sx(gram_z[l*2*GW+:GW]) : 0;
          got[20+l] = (l < ML) ? sx(gram_z[l*2*GW+GW+:GW]) : 0;
        end
        for (int e = 0; e < 6; e++) begin
          got[4+e]  = (e < NOFF) ? sx(gram_a_off[e*2*GW+:GW]) : 0;
          got[10+e] = (e < NOFF) ? sx(gram_a_off[e*2*GW+GW+:GW]) : 0;
        end
        got[24] = int'(gram_a_exp);
        got[25] = int'(gram_z_exp);
        got[26] = int'(gram_sigma_mant);
        got[27] = int'(gram_sigma_exp);
        // void flags, none at or above the layer count
        got[28] = int'(gram_void);
        if (c.expected[28] != 0) voids_seen++;
        if (c.expected[28] != 0 && c.expected[28] != (1 << (c.layers + 1)) - 1) partial_voids_seen++;
        for (int i = 0; i < 29; i++) begin
          if (got[i] != c.expected[i]) begin
            ok = 1'b0;
          end
        end
        if (int'(gram_layers) != c.layers || int'(gram_side) != (c.index & 16'hffff)) begin
          ok = 1'b0;
        end
        if (ok) begin
          passed++;
        end else begin
          failed++;
          if (shown < 5) begin
            shown++;
            $display("ERROR: case %0d layers %0d", c.index, c.layers + 1);
            for (int i = 0; i < 29; i++) begin
              if (got[i] != c.expected[i]) begin
                $display("  word %0d: got %0d, expected %0d", i, got[i], c.expected[i]);
              end
            end
          end
        end
      end
    end
  end

  // one re per 4 or 8 cycles, items back to back as in the equalizer
  initial begin
    int cfg[6];
    int h[32];
    int y[8];
    int eh[4];
    int ey[4];
    int noise;
    int expected[29];
    item_valid = 1'b0;
    item_address = '0;
    item_h = '0;
    item_side = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int n = 0; n < CASES; n++) begin
      int xe;
      int ge;
      int wide;
      int items;
      int period;
      int select;
      logic [INFO_W-1:0] info;
      case_t c;
      gram_ref_case(n, NA, ML, cfg, h, y, eh, ey, noise, expected);
      c.index = n;
      c.layers = cfg[2];
      c.expected = expected;
      queue.push_back(c);
      xe = -1000;
      ge = -1000;
      for (int a = 0; a < NA; a++) begin
        if (eh[a] + ey[a] > xe) xe = eh[a] + ey[a];
        if (2 * eh[a] > ge) ge = 2 * eh[a];
      end
      wide   = (cfg[2] >= 2);
      items  = wide ? 2 * NA : NA;
      period = wide ? 8 : 4;
      select = cfg[1] ? (cfg[4] * 4 + cfg[5]) : cfg[3];
      info   = {n[15:0], ge[6:0], xe[6:0], noise[15:0], cfg[2][1:0]};
      for (int t = 0; t < period; t++) begin
        if (t < items) begin
          int ant;
          int half;
          int cs;
          int es;
          ant  = wide ? t / 2 : t;
          half = wide ? t % 2 : 0;
          cs   = xe - eh[ant] - ey[ant];
          es   = ge - 2 * eh[ant];
          if (cs > 63) cs = 63;
          if (es > 63) es = 63;
          item_valid   <= 1'b1;
          item_address <= {cfg[1][0], cfg[0][0], cfg[2][1:0], select[3:0], half[0]};
          for (int p = 0; p < NP; p++) begin
            item_h[p*RE_W+:RE_W] <= {h[(ant*NP+p)*2+1][17:0], h[(ant*NP+p)*2][17:0]};
          end
          item_side <= {
            info,
            es[5:0],
            cs[5:0],
            y[ant*2+1][17:0],
            y[ant*2][17:0],
            half[0],
            (t == items - 1),
            (ant == 0)
          };
        end else begin
          item_valid <= 1'b0;
        end
        @(posedge clk);
      end
    end
    item_valid <= 1'b0;
    repeat (200) @(posedge clk);
    if (queue.size() != 0) begin
      $display("ERROR: %0d cases without a result", queue.size());
      failed += queue.size();
    end
    $display("cases with a void layer %0d, with a void layer beside a kept one %0d", voids_seen, partial_voids_seen);
    if (voids_seen == 0 || partial_voids_seen == 0) begin
      $display("ERROR: void layers alone and beside a kept one not both seen");
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_eq_gram failed");
    end
    $finish;
  end

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_eq_gram: cycle watchdog");
  end

endmodule
