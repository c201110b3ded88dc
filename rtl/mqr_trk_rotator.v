`include "mqr_defs.vh"

module mqr_trk_rotator #(
    parameter integer SIDE_W = 8
) (
    input wire clk,
    input wire rst_n,

    input wire                          s_valid,
    input wire [`MQR_COND_SAMPLE_W-1:0] s_data,
    input wire [                  31:0] s_phase,
    input wire [            SIDE_W-1:0] s_side,

    output wire                          m_valid,
    output wire [`MQR_COND_SAMPLE_W-1:0] m_data,
    output wire [            SIDE_W-1:0] m_side
);

  localparam integer SAMPLE_W = `MQR_COND_SAMPLE_W;
  localparam integer COND_W = `MQR_COND_W;
  localparam integer TABLE_W = 24;
  localparam integer COARSE_W = TABLE_W + 1;
  localparam integer TRUNCATE = 6;
  localparam integer SHORT_W = TABLE_W - TRUNCATE + 1;
  localparam integer FINE_W = 21;
  localparam integer VERSINE_W = 10;
  localparam integer CROSS_W = 12;
  localparam integer CROSS_SHIFT = 20;
  localparam integer RESIDUE_W = 16;
  localparam integer RESIDUE_SHIFT = 11;
  localparam signed [RESIDUE_SHIFT+1:0] RESIDUE_SCALE = 3217;
  localparam integer CORR_W = SHORT_W + FINE_W + 1;
  localparam integer FINE_SHIFT = 23;
  localparam integer STEP_W = CORR_W - FINE_SHIFT;
  localparam integer PAIR_W = COARSE_W + 2;
  localparam integer PAIR_FRAC = 25;
  localparam integer SUM_W = COND_W + PAIR_W + 1;
  localparam integer ROUND_W = SUM_W - PAIR_FRAC;

  function [2*TABLE_W-1:0] octant_table;
    input [8:0] index;
    reg [2*TABLE_W-1:0] value;
    begin
      case (index)
        `include "mqr_trk_octant_table.vh"
        default: value = {2 * TABLE_W{1'b0}};
      endcase
      octant_table = value;
    end
  endfunction

  function signed [FINE_W-1:0] fine_table;
    input [3:0] index;
    reg signed [FINE_W-1:0] value;
    begin
      case (index)
        `include "mqr_trk_fine_table.vh"
        default: value = {FINE_W{1'b0}};
      endcase
      fine_table = value;
    end
  endfunction

  function signed [VERSINE_W-1:0] versine_table;
    input [3:0] index;
    reg signed [VERSINE_W-1:0] value;
    begin
      case (index)
        `include "mqr_trk_versine_table.vh"
        default: value = {VERSINE_W{1'b0}};
      endcase
      versine_table = value;
    end
  endfunction

  function signed [CROSS_W-1:0] cross_table;
    input [3:0] index;
    reg signed [CROSS_W-1:0] value;
    begin
      case (index)
        `include "mqr_trk_cross_table.vh"
        default: value = {CROSS_W{1'b0}};
      endcase
      cross_table = value;
    end
  endfunction

  // the fraction bits of the rounded sum are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  function signed [COND_W-1:0] round_sat;
    input signed [SUM_W-1:0] sum;
    reg signed [  SUM_W:0] rounded;
    reg signed [ROUND_W:0] shifted;
    begin
      rounded = {sum[SUM_W-1], sum} + (1 <<< (PAIR_FRAC - 1));
      shifted = rounded[SUM_W:PAIR_FRAC];
      if (shifted > (1 <<< (COND_W - 1)) - 1) begin
        round_sat = {1'b0, {(COND_W - 1) {1'b1}}};
      end else if (shifted < -(1 <<< (COND_W - 1))) begin
        round_sat = {1'b1, {(COND_W - 1) {1'b0}}};
      end else begin
        round_sat = shifted[COND_W-1:0];
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // input register; the phase comes through the tracking unit's carrier
  // select, which leaves no time for the residue products in the same cycle
  reg in_valid_reg;
  reg [SAMPLE_W-1:0] in_data_reg;
  reg [31:0] in_phase_reg;
  reg [SIDE_W-1:0] in_side_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    in_data_reg  <= s_data;
    in_phase_reg <= s_phase;
    in_side_reg  <= s_side;
  end

  // eighth-wave lookup. The pair leaves stage 1 as magnitudes with their
  // signs, because a negation after the table does not fit the cycle. The
  // later stages fold the signs in exactly: for a negative C, C >>> 6 is
  // -(|C| >> 6) less 1 when |C| has bits below bit 6.
  wire [15:0] phase = in_phase_reg[31:16];
  wire [1:0] quadrant = phase[15:14];
  wire upper = phase[13];
  wire [8:0] index = upper ? ~phase[12:4] : phase[12:4];
  wire [2*TABLE_W-1:0] entry = octant_table(index);
  wire [TABLE_W-1:0] entry_cos = entry[TABLE_W+:TABLE_W];
  wire [TABLE_W-1:0] entry_sin = entry[0+:TABLE_W];
  wire swap = quadrant[0] ^ upper;
  wire [TABLE_W-1:0] cos_mag = swap ? entry_sin : entry_cos;
  wire [TABLE_W-1:0] sin_mag = swap ? entry_cos : entry_sin;
  wire cos_neg = quadrant[1] ^ quadrant[0];
  wire sin_neg = quadrant[1];
  wire cos_low = |cos_mag[TRUNCATE-1:0];
  wire sin_low = |sin_mag[TRUNCATE-1:0];

  // residue below the 16-bit phase, as r = 2 pi u / 2^32 in units of 2^-30
  // added to the fine sine and r sin d added to the fine versine
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [RESIDUE_W-1:0] residue = {~in_phase_reg[15], in_phase_reg[14:0]};
  wire signed [CROSS_W-1:0] cross_word = cross_table(phase[3:0]);
  wire signed [RESIDUE_SHIFT+FINE_W-1:0] residue_scaled = residue * RESIDUE_SCALE
      + (1 <<< (RESIDUE_SHIFT - 1));
  wire signed [CROSS_SHIFT+VERSINE_W-1:0] cross_scaled = residue * cross_word
      + (1 <<< (CROSS_SHIFT - 1));
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [FINE_W-1:0] residue_angle = residue_scaled[RESIDUE_SHIFT+:FINE_W];
  wire signed [VERSINE_W-1:0] cross_term = cross_scaled[CROSS_SHIFT+:VERSINE_W];

  wire signed [VERSINE_W-1:0] versine_word = versine_table(phase[3:0]) + cross_term;
  wire signed [FINE_W-1:0] fine_word = fine_table(phase[3:0]) + residue_angle;
  wire signed [VERSINE_W:0] versine = {versine_word[VERSINE_W-1], versine_word};
  wire signed [FINE_W:0] fine = {fine_word[FINE_W-1], fine_word};

  reg v1_reg;
  reg [SAMPLE_W-1:0] data1_reg;
  reg [SIDE_W-1:0] side1_reg;
  reg [TABLE_W-1:0] cos_mag1_reg;
  reg [TABLE_W-1:0] sin_mag1_reg;
  reg cos_neg1_reg;
  reg sin_neg1_reg;
  reg cos_low1_reg;
  reg sin_low1_reg;
  reg signed [VERSINE_W:0] versine1_reg;
  reg signed [FINE_W:0] fine1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      v1_reg <= 1'b0;
    end else begin
      v1_reg <= in_valid_reg;
    end
  end

  always @(posedge clk) begin
    data1_reg    <= in_data_reg;
    side1_reg    <= in_side_reg;
    cos_mag1_reg <= cos_mag;
    sin_mag1_reg <= sin_mag;
    cos_neg1_reg <= cos_neg;
    sin_neg1_reg <= sin_neg;
    cos_low1_reg <= cos_low;
    sin_low1_reg <= sin_low;
    versine1_reg <= versine;
    fine1_reg    <= fine;
  end

  // signed fine values, and the terms of the truncation of a negative pair.
  // The fine sine is only inverted here, because a negation ahead of its
  // multiplier does not fit the cycle; the sum adds the multiplicand once
  // more for the missing 1.
  wire cos_fine_invert = !cos_neg1_reg;
  wire sin_fine_invert = sin_neg1_reg;
  wire signed [VERSINE_W:0] cos_versine = cos_neg1_reg ? -versine1_reg : versine1_reg;
  wire signed [VERSINE_W:0] sin_versine = sin_neg1_reg ? -versine1_reg : versine1_reg;
  wire signed [FINE_W:0] cos_fine = fine1_reg ^ {(FINE_W + 1) {cos_fine_invert}};
  wire signed [FINE_W:0] sin_fine = fine1_reg ^ {(FINE_W + 1) {sin_fine_invert}};
  wire signed [SHORT_W-1:0] cos_short = {1'b0, cos_mag1_reg[TABLE_W-1:TRUNCATE]};
  wire signed [SHORT_W-1:0] sin_short = {1'b0, sin_mag1_reg[TABLE_W-1:TRUNCATE]};

  // fine products, the fine value split at bit 11 so that each multiplier is
  // 19 x 12 and its sums wait for the next stage
  localparam integer FINE_SPLIT = 11;
  localparam integer VPROD_W = SHORT_W + VERSINE_W + 1;
  localparam integer FPROD_W = SHORT_W + FINE_SPLIT + 1;

  wire signed [FINE_W-FINE_SPLIT:0] cos_fine_high = cos_fine[FINE_W:FINE_SPLIT];
  wire signed [FINE_W-FINE_SPLIT:0] sin_fine_high = sin_fine[FINE_W:FINE_SPLIT];
  wire signed [FINE_SPLIT:0] cos_fine_low = {1'b0, cos_fine[FINE_SPLIT-1:0]};
  wire signed [FINE_SPLIT:0] sin_fine_low = {1'b0, sin_fine[FINE_SPLIT-1:0]};

  reg vp_reg;
  reg [SAMPLE_W-1:0] datap_reg;
  reg [SIDE_W-1:0] sidep_reg;
  reg [TABLE_W-1:0] cos_magp_reg;
  reg [TABLE_W-1:0] sin_magp_reg;
  reg cos_negp_reg;
  reg sin_negp_reg;
  reg signed [VPROD_W-1:0] cos_versine_prod_reg;
  reg signed [VPROD_W-1:0] sin_versine_prod_reg;
  reg signed [FPROD_W-1:0] cos_fine_high_prod_reg;
  reg signed [FPROD_W-1:0] cos_fine_low_prod_reg;
  reg signed [FPROD_W-1:0] sin_fine_high_prod_reg;
  reg signed [FPROD_W-1:0] sin_fine_low_prod_reg;
  reg signed [VERSINE_W:0] cos_versine_low_reg;
  reg signed [VERSINE_W:0] sin_versine_low_reg;
  reg signed [FINE_W:0] cos_fine_low_reg;
  reg signed [FINE_W:0] sin_fine_low_reg;
  reg signed [SHORT_W-1:0] cos_fine_carry_reg;
  reg signed [SHORT_W-1:0] sin_fine_carry_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      vp_reg <= 1'b0;
    end else begin
      vp_reg <= v1_reg;
    end
  end

  always @(posedge clk) begin
    datap_reg <= data1_reg;
    sidep_reg <= side1_reg;
    cos_magp_reg <= cos_mag1_reg;
    sin_magp_reg <= sin_mag1_reg;
    cos_negp_reg <= cos_neg1_reg;
    sin_negp_reg <= sin_neg1_reg;
    cos_versine_prod_reg <= cos_short * cos_versine;
    sin_versine_prod_reg <= sin_short * sin_versine;
    cos_fine_high_prod_reg <= sin_short * sin_fine_high;
    cos_fine_low_prod_reg <= sin_short * sin_fine_low;
    sin_fine_high_prod_reg <= cos_short * cos_fine_high;
    sin_fine_low_prod_reg <= cos_short * cos_fine_low;
    cos_versine_low_reg <= (cos_neg1_reg && cos_low1_reg) ? -versine1_reg : $signed(
        {(VERSINE_W + 1) {1'b0}}
    );
    sin_versine_low_reg <= (sin_neg1_reg && sin_low1_reg) ? -versine1_reg : $signed(
        {(VERSINE_W + 1) {1'b0}}
    );
    cos_fine_low_reg <= (cos_neg1_reg && cos_low1_reg) ? fine1_reg : $signed({(FINE_W + 1) {1'b0}});
    sin_fine_low_reg <= (sin_neg1_reg && sin_low1_reg) ? -fine1_reg : $signed(
        {(FINE_W + 1) {1'b0}}
    );
    cos_fine_carry_reg <= sin_fine_invert ? sin_short : $signed({SHORT_W{1'b0}});
    sin_fine_carry_reg <= cos_fine_invert ? cos_short : $signed({SHORT_W{1'b0}});
  end

  // fine rotation, with the rounding constant of the correction
  localparam signed [CORR_W-1:0] CORR_HALF = 1 <<< (FINE_SHIFT - 1);

  function signed [CORR_W-1:0] corr_sum;
    input signed [VPROD_W-1:0] versine_prod;
    input signed [FPROD_W-1:0] fine_high_prod;
    input signed [FPROD_W-1:0] fine_low_prod;
    input signed [VERSINE_W:0] versine_low;
    input signed [FINE_W:0] fine_low;
    input signed [SHORT_W-1:0] fine_carry;
    reg signed [CORR_W-1:0] high;
    begin
      high = {{(CORR_W - FPROD_W) {fine_high_prod[FPROD_W-1]}}, fine_high_prod};
      corr_sum = {{(CORR_W - VPROD_W) {versine_prod[VPROD_W-1]}}, versine_prod}
          + (high <<< FINE_SPLIT)
          + {{(CORR_W - FPROD_W) {fine_low_prod[FPROD_W-1]}}, fine_low_prod}
          + {{(CORR_W - VERSINE_W - 1) {versine_low[VERSINE_W]}}, versine_low}
          + {{(CORR_W - FINE_W - 1) {fine_low[FINE_W]}}, fine_low}
          + {{(CORR_W - SHORT_W) {fine_carry[SHORT_W-1]}}, fine_carry}
          + CORR_HALF;
    end
  endfunction

  reg vf1_reg;
  reg [SAMPLE_W-1:0] dataf1_reg;
  reg [SIDE_W-1:0] sidef1_reg;
  reg [TABLE_W-1:0] cos_magf1_reg;
  reg [TABLE_W-1:0] sin_magf1_reg;
  reg cos_negf1_reg;
  reg sin_negf1_reg;
  reg signed [CORR_W-1:0] cos_corr_reg;
  reg signed [CORR_W-1:0] sin_corr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      vf1_reg <= 1'b0;
    end else begin
      vf1_reg <= vp_reg;
    end
  end

  always @(posedge clk) begin
    dataf1_reg <= datap_reg;
    sidef1_reg <= sidep_reg;
    cos_magf1_reg <= cos_magp_reg;
    sin_magf1_reg <= sin_magp_reg;
    cos_negf1_reg <= cos_negp_reg;
    sin_negf1_reg <= sin_negp_reg;
    cos_corr_reg <= corr_sum(
        cos_versine_prod_reg,
        cos_fine_high_prod_reg,
        cos_fine_low_prod_reg,
        cos_versine_low_reg,
        sin_fine_low_reg,
        cos_fine_carry_reg
    );
    sin_corr_reg <= corr_sum(
        sin_versine_prod_reg,
        sin_fine_high_prod_reg,
        sin_fine_low_prod_reg,
        sin_versine_low_reg,
        cos_fine_low_reg,
        sin_fine_carry_reg
    );
  end

  // corrected cosine and sine: -2|C| - step is ~(2|C|) + ~step + 2
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [  STEP_W-1:0] cos_step = cos_corr_reg[CORR_W-1:FINE_SHIFT];
  wire signed [  STEP_W-1:0] sin_step = sin_corr_reg[CORR_W-1:FINE_SHIFT];
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [  PAIR_W-1:0] cos_twice = {2'b00, cos_magf1_reg, 1'b0} ^ {PAIR_W{cos_negf1_reg}};
  wire        [  PAIR_W-1:0] sin_twice = {2'b00, sin_magf1_reg, 1'b0} ^ {PAIR_W{sin_negf1_reg}};
  wire        [  PAIR_W-1:0] cos_step_not = ~{{(PAIR_W - STEP_W) {cos_step[STEP_W-1]}}, cos_step};
  wire        [  PAIR_W-1:0] sin_step_not = ~{{(PAIR_W - STEP_W) {sin_step[STEP_W-1]}}, sin_step};

  // the pair and the sample are registered once for each product, so that
  // a register bit drives one 19 x 14 multiplier pair and not two; the flat
  // synthesis of the small build missed by 270 ps behind a shared copy
  reg                        vf2_reg;
  reg         [  SIDE_W-1:0] sidef2_reg;
  reg signed  [  COND_W-1:0] i_ic2_reg;
  reg signed  [  COND_W-1:0] q_qs2_reg;
  reg signed  [  COND_W-1:0] q_qc2_reg;
  reg signed  [  COND_W-1:0] i_is2_reg;
  reg signed  [  PAIR_W-1:0] cos_ic2_reg;
  reg signed  [  PAIR_W-1:0] sin_qs2_reg;
  reg signed  [  PAIR_W-1:0] cos_qc2_reg;
  reg signed  [  PAIR_W-1:0] sin_is2_reg;

  wire signed [  PAIR_W-1:0] cos_corrected = cos_twice + cos_step_not + {{(PAIR_W - 2) {1'b0}}, cos_negf1_reg, !cos_negf1_reg};
  wire signed [  PAIR_W-1:0] sin_corrected = sin_twice + sin_step_not + {{(PAIR_W - 2) {1'b0}}, sin_negf1_reg, !sin_negf1_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      vf2_reg <= 1'b0;
    end else begin
      vf2_reg <= vf1_reg;
    end
  end

  always @(posedge clk) begin
    sidef2_reg <= sidef1_reg;
  end

  (* keep *)
  always @(posedge clk) begin
    i_ic2_reg    <= dataf1_reg[0+:COND_W];
    q_qs2_reg    <= dataf1_reg[COND_W+:COND_W];
    q_qc2_reg    <= dataf1_reg[COND_W+:COND_W];
    i_is2_reg    <= dataf1_reg[0+:COND_W];
    cos_ic2_reg  <= cos_corrected;
    sin_qs2_reg  <= sin_corrected;
    cos_qc2_reg  <= cos_corrected;
    sin_is2_reg  <= sin_corrected;
  end

  // partial products, the pair split at bit 13 so that each multiplier is 19 x 14
  localparam integer SPLIT = 13;
  localparam integer PART_W = COND_W + PAIR_W - SPLIT + 1;
  localparam integer MUL_X_W = COND_W;
  localparam integer MUL_Z_W = PAIR_W;

  `include "mqr_split_mul.vh"


  reg                      v2_reg;
  reg         [SIDE_W-1:0] side2_reg;
  reg signed  [PART_W-1:0] ic_high2_reg;
  reg signed  [PART_W-1:0] ic_low2_reg;
  reg signed  [PART_W-1:0] qs_high2_reg;
  reg signed  [PART_W-1:0] qs_low2_reg;
  reg signed  [PART_W-1:0] qc_high2_reg;
  reg signed  [PART_W-1:0] qc_low2_reg;
  reg signed  [PART_W-1:0] is_high2_reg;
  reg signed  [PART_W-1:0] is_low2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      v2_reg <= 1'b0;
    end else begin
      v2_reg <= vf2_reg;
    end
  end

  always @(posedge clk) begin
    side2_reg    <= sidef2_reg;
    ic_high2_reg <= part_high(i_ic2_reg, cos_ic2_reg);
    ic_low2_reg  <= part_low(i_ic2_reg, cos_ic2_reg);
    qs_high2_reg <= part_high(q_qs2_reg, sin_qs2_reg);
    qs_low2_reg  <= part_low(q_qs2_reg, sin_qs2_reg);
    qc_high2_reg <= part_high(q_qc2_reg, cos_qc2_reg);
    qc_low2_reg  <= part_low(q_qc2_reg, cos_qc2_reg);
    is_high2_reg <= part_high(i_is2_reg, sin_is2_reg);
    is_low2_reg  <= part_low(i_is2_reg, sin_is2_reg);
  end

  // sums
  function signed [SUM_W-1:0] widen;
    input signed [PART_W-1:0] part;
    begin
      widen = {{(SUM_W - PART_W) {part[PART_W-1]}}, part};
    end
  endfunction

  reg                     v3_reg;
  reg        [SIDE_W-1:0] side3_reg;
  reg signed [ SUM_W-1:0] yi3_reg;
  reg signed [ SUM_W-1:0] yq3_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      v3_reg <= 1'b0;
    end else begin
      v3_reg <= v2_reg;
    end
  end

  always @(posedge clk) begin
    side3_reg <= side2_reg;
    yi3_reg <= ((widen(
        ic_high2_reg
    ) + widen(
        qs_high2_reg
    )) <<< SPLIT) + widen(
        ic_low2_reg
    ) + widen(
        qs_low2_reg
    );
    yq3_reg <= ((widen(
        qc_high2_reg
    ) - widen(
        is_high2_reg
    )) <<< SPLIT) + widen(
        qc_low2_reg
    ) - widen(
        is_low2_reg
    );
  end

  // rounding
  reg                v4_reg;
  reg [  SIDE_W-1:0] side4_reg;
  reg [SAMPLE_W-1:0] data4_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      v4_reg <= 1'b0;
    end else begin
      v4_reg <= v3_reg;
    end
  end

  always @(posedge clk) begin
    side4_reg <= side3_reg;
    data4_reg <= {round_sat(yq3_reg), round_sat(yi3_reg)};
  end

  assign m_valid = v4_reg;
  assign m_data  = data4_reg;
  assign m_side  = side4_reg;

endmodule
