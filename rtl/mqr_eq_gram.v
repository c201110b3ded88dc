`include "mqr_defs.vh"
`include "mqr_eq_defs.vh"

module mqr_eq_gram #(
    parameter integer MAX_LAYERS = 4,
    parameter integer SIDE_W = 1
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire item_valid,
    input wire item_first,
    input wire item_last,
    input wire item_half,
    input wire [2*`MQR_EQ_HEFF_RE_W-1:0] item_heff,
    input wire [`MQR_RE_W-1:0] item_y,
    input wire [5:0] item_cross_shift,
    input wire [5:0] item_energy_shift,
    input wire [`MQR_LAYER_W-1:0] item_layers,
    input wire [`MQR_NOISE_W-1:0] item_noise,
    input wire signed [6:0] item_xe,
    input wire signed [6:0] item_ge,
    input wire [SIDE_W-1:0] item_side,

    output wire out_valid,
    output wire [`MQR_LAYER_W-1:0] out_layers,
    output wire [MAX_LAYERS*`MQR_GRAM_W-1:0] out_a_diag,
    output wire [(MAX_LAYERS*(MAX_LAYERS-1)/2)*2*`MQR_GRAM_W-1:0] out_a_off,
    output wire signed [`MQR_GRAM_EXP_W-1:0] out_a_exp,
    output wire [MAX_LAYERS*2*`MQR_GRAM_W-1:0] out_z,
    output wire signed [`MQR_GRAM_EXP_W-1:0] out_z_exp,
    output wire [9:0] out_sigma_mant,
    output wire signed [`MQR_GRAM_EXP_W-1:0] out_sigma_exp,
    output wire [MAX_LAYERS-1:0] out_void,
    output wire [SIDE_W-1:0] out_side
);

  localparam integer RE_W = `MQR_RE_W;
  localparam integer BIN_W = `MQR_BIN_W;
  localparam integer HRE_W = `MQR_EQ_HEFF_RE_W;
  localparam integer HEFF_W = `MQR_EQ_HEFF_W;
  localparam integer ACC_W = `MQR_EQ_GRAM_ACC_W;
  localparam integer OUT_W = `MQR_GRAM_W;
  localparam integer EXP_W = `MQR_GRAM_EXP_W;
  localparam integer NL = 4;
  localparam integer NOFF = 6;
  localparam integer NOFF_OUT = MAX_LAYERS * (MAX_LAYERS - 1) / 2;
  localparam integer WIDE_W = ACC_W + 23;
  localparam integer PRE_W = OUT_W + 2;
  localparam integer TERM_LAT = 5;
  localparam integer INFO_W = `MQR_LAYER_W + `MQR_NOISE_W + 14 + SIDE_W;
  localparam integer HEFF_FRAC = `MQR_EQ_HEFF_FRAC;
  localparam integer G_EXP_OFFSET_INT = -2 * HEFF_FRAC;
  localparam integer Z_EXP_OFFSET_INT = -HEFF_FRAC;
  localparam integer NOISE_LIMIT_INT = ACC_W - 2;
  localparam signed [7:0] G_EXP_OFFSET = G_EXP_OFFSET_INT[7:0];
  localparam signed [8:0] A_EXP_OFFSET = G_EXP_OFFSET_INT[8:0];
  localparam signed [8:0] Z_EXP_OFFSET = Z_EXP_OFFSET_INT[8:0];
  localparam signed [7:0] NOISE_LIMIT = NOISE_LIMIT_INT[7:0];

  integer l;

  // operands, layers 0 and 1 of the antenna kept for the cross terms
  wire [HRE_W-1:0] heff_low = item_heff[0+:HRE_W];
  wire [HRE_W-1:0] heff_high = item_heff[HRE_W+:HRE_W];
  wire [HRE_W-1:0] y_wide = {
    {(HEFF_W - BIN_W) {item_y[RE_W-1]}},
    item_y[BIN_W+:BIN_W],
    {(HEFF_W - BIN_W) {item_y[BIN_W-1]}},
    item_y[0+:BIN_W]
  };

  reg [HRE_W-1:0] prev_low_reg;
  reg [HRE_W-1:0] prev_high_reg;

  always @(posedge clk) begin
    if (item_valid && !item_half) begin
      prev_low_reg  <= heff_low;
      prev_high_reg <= heff_high;
    end
  end

  // terms of the layer pair of the item
  wire signed [ACC_W-1:0] diag_low_i;
  wire signed [ACC_W-1:0] diag_low_q;
  wire signed [ACC_W-1:0] diag_high_i;
  wire signed [ACC_W-1:0] diag_high_q;
  wire signed [ACC_W-1:0] pair_i;
  wire signed [ACC_W-1:0] pair_q;
  wire signed [ACC_W-1:0] z_low_i;
  wire signed [ACC_W-1:0] z_low_q;
  wire signed [ACC_W-1:0] z_high_i;
  wire signed [ACC_W-1:0] z_high_q;

  mqr_eq_gram_term #(
      .DIAG(1)
  ) u_diag_low (
      .clk   (clk),
      .a     (heff_low),
      .b     (heff_low),
      .shift (item_energy_shift),
      .term_i(diag_low_i),
      .term_q(diag_low_q)
  );

  mqr_eq_gram_term #(
      .DIAG(1)
  ) u_diag_high (
      .clk   (clk),
      .a     (heff_high),
      .b     (heff_high),
      .shift (item_energy_shift),
      .term_i(diag_high_i),
      .term_q(diag_high_q)
  );

  mqr_eq_gram_term #(
      .DIAG(0)
  ) u_pair (
      .clk   (clk),
      .a     (heff_high),
      .b     (heff_low),
      .shift (item_energy_shift),
      .term_i(pair_i),
      .term_q(pair_q)
  );

  mqr_eq_gram_term #(
      .DIAG(0),
      .B_W (BIN_W)
  ) u_z_low (
      .clk   (clk),
      .a     (heff_low),
      .b     (y_wide),
      .shift (item_cross_shift),
      .term_i(z_low_i),
      .term_q(z_low_q)
  );

  mqr_eq_gram_term #(
      .DIAG(0),
      .B_W (BIN_W)
  ) u_z_high (
      .clk   (clk),
      .a     (heff_high),
      .b     (y_wide),
      .shift (item_cross_shift),
      .term_i(z_high_i),
      .term_q(z_high_q)
  );

  // cross terms of layers 2 and 3 with layers 0 and 1; two of them form
  // conj(b)·a and take the conjugate, so that each operand is split in one
  // term only and the multipliers share no operand decoding
  wire signed [ACC_W-1:0] cross_i[0:3];
  wire signed [ACC_W-1:0] cross_q[0:3];

  generate
    if (MAX_LAYERS > 2) begin : g_cross
      mqr_eq_gram_term #(
          .DIAG(0)
      ) u_cross_20 (
          .clk   (clk),
          .a     (heff_low),
          .b     (prev_low_reg),
          .shift (item_energy_shift),
          .term_i(cross_i[0]),
          .term_q(cross_q[0])
      );

      mqr_eq_gram_term #(
          .DIAG(0),
          .SWAP(1)
      ) u_cross_21 (
          .clk   (clk),
          .a     (prev_high_reg),
          .b     (heff_low),
          .shift (item_energy_shift),
          .term_i(cross_i[1]),
          .term_q(cross_q[1])
      );

      mqr_eq_gram_term #(
          .DIAG(0),
          .SWAP(1)
      ) u_cross_30 (
          .clk   (clk),
          .a     (prev_low_reg),
          .b     (heff_high),
          .shift (item_energy_shift),
          .term_i(cross_i[2]),
          .term_q(cross_q[2])
      );

      mqr_eq_gram_term #(
          .DIAG(0)
      ) u_cross_31 (
          .clk   (clk),
          .a     (heff_high),
          .b     (prev_high_reg),
          .shift (item_energy_shift),
          .term_i(cross_i[3]),
          .term_q(cross_q[3])
      );
    end else begin : g_no_cross
      assign cross_i[0] = {ACC_W{1'b0}};
      assign cross_q[0] = {ACC_W{1'b0}};
      assign cross_i[1] = {ACC_W{1'b0}};
      assign cross_q[1] = {ACC_W{1'b0}};
      assign cross_i[2] = {ACC_W{1'b0}};
      assign cross_q[2] = {ACC_W{1'b0}};
      assign cross_i[3] = {ACC_W{1'b0}};
      assign cross_q[3] = {ACC_W{1'b0}};
    end
  endgenerate

  // item control and re fields alongside the terms
  reg [TERM_LAT-1:0] valid_reg;
  reg [TERM_LAT-1:0] first_reg;
  reg [TERM_LAT-1:0] last_reg;
  reg [TERM_LAT-1:0] half_reg;
  reg [  INFO_W-1:0] info_reg  [0:TERM_LAT-1];

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_reg <= {TERM_LAT{1'b0}};
    end else begin
      valid_reg <= {valid_reg[TERM_LAT-2:0], item_valid};
    end
  end

  always @(posedge clk) begin
    first_reg <= {first_reg[TERM_LAT-2:0], item_first};
    last_reg <= {last_reg[TERM_LAT-2:0], item_last};
    half_reg <= {half_reg[TERM_LAT-2:0], item_half};
    info_reg[0] <= {item_side, item_ge, item_xe, item_noise, item_layers};
    for (l = 1; l < TERM_LAT; l = l + 1) begin
      info_reg[l] <= info_reg[l-1];
    end
  end

  wire term_valid = valid_reg[TERM_LAT-1];
  wire term_last = last_reg[TERM_LAT-1];
  wire [INFO_W-1:0] term_info = info_reg[TERM_LAT-1];
  wire [INFO_W-1:0] early_info = info_reg[TERM_LAT-2];
  wire early_valid = valid_reg[TERM_LAT-2];
  wire early_half = half_reg[TERM_LAT-2];
  wire early_first = first_reg[TERM_LAT-2];
  wire early_wide = early_info[1];

  // noise term in the lsb of g, exponent ge - 10, a cycle ahead of the terms
  wire [9:0] early_nm = early_info[`MQR_LAYER_W+:10];
  wire signed [5:0] early_ne = early_info[`MQR_LAYER_W+10+:6];
  wire signed [6:0] early_ge = early_info[`MQR_LAYER_W+16+7+:7];
  wire signed [7:0] noise_q = $signed(
      {early_ne[5], early_ne[5], early_ne}
  ) - $signed(
      {early_ge[6], early_ge}
  ) - G_EXP_OFFSET;
  wire [7:0] noise_right = -noise_q;
  reg [ACC_W-1:0] noise_term;
  reg [ACC_W+10:0] noise_wide;

  always @(*) begin
    noise_wide = {(ACC_W + 11) {1'b0}};
    if (noise_q >= 8'sd0) begin
      if (noise_q > NOISE_LIMIT) begin
        noise_term = (early_nm == 10'd0) ? {ACC_W{1'b0}} : {2'b00, {(ACC_W - 2) {1'b1}}};
      end else begin
        noise_wide = {{(ACC_W + 1) {1'b0}}, early_nm} << noise_q[5:0];
        noise_term = (noise_wide > {{13{1'b0}}, {(ACC_W - 2) {1'b1}}}) ? {2'b00, {(ACC_W - 2) {1'b1}}} :
            noise_wide[ACC_W-1:0];
      end
    end else if (noise_q <= -8'sd11) begin
      noise_term = {ACC_W{1'b0}};
    end else begin
      noise_wide = ({{(ACC_W + 1) {1'b0}}, early_nm} + ({{(ACC_W + 10) {1'b0}}, 1'b1} << (noise_right[3:0] - 4'd1))) >>
          noise_right[3:0];
      noise_term = noise_wide[ACC_W-1:0];
    end
  end

  // accumulation over the antennas
  reg [ACC_W-1:0] noise_term_reg;
  reg [INFO_W-1:0] acc_info_reg;
  reg acc_done_reg;

  always @(posedge clk) begin
    if (early_valid) begin
      noise_term_reg <= noise_term;
    end
  end

  always @(posedge clk) begin
    if (term_valid && term_last) begin
      acc_info_reg <= term_info;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      acc_done_reg <= 1'b0;
    end else begin
      acc_done_reg <= term_valid && term_last;
    end
  end

  // every sum is kept in two halves, and the carry out of the lower half is
  // added into the upper half a cycle later, so that no carry crosses the
  // word in the loop. the normalization stage adds the last pending carry
  localparam integer LOW_W = ACC_W / 2;
  localparam integer HIGH_W = ACC_W - LOW_W;
  localparam integer PEND_W = ACC_W + 1;
  localparam integer NACC = NL + 2 * NOFF + 2 * NL;
  localparam integer OFF_I_BASE = NL;
  localparam integer OFF_Q_BASE = NL + NOFF;
  localparam integer Z_I_BASE = NL + 2 * NOFF;
  localparam integer Z_Q_BASE = NL + 2 * NOFF + NL;
  localparam integer GROUP_LOW = 0;
  localparam integer GROUP_HIGH = 1;
  localparam integer GROUP_CROSS = 2;

  // {pending carry, upper half, lower half} + term
  function automatic [PEND_W-1:0] pending_add;
    input [PEND_W-1:0] base;
    input [ACC_W-1:0] term;
    reg [LOW_W:0] low;
    reg [HIGH_W-1:0] high;
    begin
      low = {1'b0, base[LOW_W-1:0]} + {1'b0, term[LOW_W-1:0]};
      high = base[ACC_W-1:LOW_W] + term[ACC_W-1:LOW_W] + {{(HIGH_W - 1) {1'b0}}, base[ACC_W]};
      pending_add = {low[LOW_W], high, low[LOW_W-1:0]};
    end
  endfunction

  // layer pair of an item that feeds each sum
  function automatic integer acc_group;
    input integer index;
    begin
      if (index < OFF_I_BASE) begin
        acc_group = (index < 2) ? GROUP_LOW : GROUP_HIGH;
      end else if (index < Z_I_BASE) begin
        case ((index - OFF_I_BASE) % NOFF)
          0: acc_group = GROUP_LOW;
          NOFF - 1: acc_group = GROUP_HIGH;
          default: acc_group = GROUP_CROSS;
        endcase
      end else begin
        acc_group = ((index - Z_I_BASE) % NL < 2) ? GROUP_LOW : GROUP_HIGH;
      end
    end
  endfunction

  // terms of the sums
  wire [ACC_W-1:0] acc_term[0:NACC-1];

  assign acc_term[0] = diag_low_i;
  assign acc_term[1] = diag_high_i;
  assign acc_term[2] = diag_low_i;
  assign acc_term[3] = diag_high_i;

  assign acc_term[OFF_I_BASE+0] = pair_i;
  assign acc_term[OFF_I_BASE+1] = cross_i[0];
  assign acc_term[OFF_I_BASE+2] = cross_i[1];
  assign acc_term[OFF_I_BASE+3] = cross_i[2];
  assign acc_term[OFF_I_BASE+4] = cross_i[3];
  assign acc_term[OFF_I_BASE+5] = pair_i;
  assign acc_term[OFF_Q_BASE+0] = pair_q;
  assign acc_term[OFF_Q_BASE+1] = cross_q[0];
  assign acc_term[OFF_Q_BASE+2] = cross_q[1];
  assign acc_term[OFF_Q_BASE+3] = cross_q[2];
  assign acc_term[OFF_Q_BASE+4] = cross_q[3];
  assign acc_term[OFF_Q_BASE+5] = pair_q;

  assign acc_term[Z_I_BASE+0] = z_low_i;
  assign acc_term[Z_I_BASE+1] = z_high_i;
  assign acc_term[Z_I_BASE+2] = z_low_i;
  assign acc_term[Z_I_BASE+3] = z_high_i;
  assign acc_term[Z_Q_BASE+0] = z_low_q;
  assign acc_term[Z_Q_BASE+1] = z_high_q;
  assign acc_term[Z_Q_BASE+2] = z_low_q;
  assign acc_term[Z_Q_BASE+3] = z_high_q;

  // the diagonal sums start from the noise term, so that the normalization
  // stage need not add it. the sums are exact, which leaves every result as
  // if the noise came last, and a sticky flag of nonzero terms stands in for
  // the test of the sum without noise that marks a void layer
  wire [PEND_W-1:0] noise_low_start = pending_add({1'b0, noise_term_reg}, diag_low_i);
  wire [PEND_W-1:0] noise_high_start = pending_add({1'b0, noise_term_reg}, diag_high_i);

  wire group_en_next[0:2];

  assign group_en_next[GROUP_LOW]   = early_valid && !early_half;
  assign group_en_next[GROUP_HIGH]  = early_valid && early_half;
  assign group_en_next[GROUP_CROSS] = early_valid && early_half && early_wide;

  wire [ACC_W-1:0] acc_total[0:NACC-1];
  wire [NL-1:0] diag_energy;

  genvar a;
  generate
    for (a = 0; a < NACC; a = a + 1) begin : g_acc
      localparam integer GROUP = acc_group(a);

      reg [LOW_W-1:0] low_reg;
      reg [HIGH_W-1:0] high_reg;
      reg carry_reg;
      reg [1:0] en_reg;
      reg [1:0] keep_reg;

      wire [PEND_W-1:0] start;
      wire [PEND_W-1:0] sum = pending_add({carry_reg, high_reg, low_reg}, acc_term[a]);

      if (a < NL) begin : g_noise
        assign start = (a % 2 == 0) ? noise_low_start : noise_high_start;
      end else begin : g_zero
        assign start = {1'b0, acc_term[a]};
      end

      // one copy of the enable and of the keep select for each half, so that
      // each drives about 28 bits; the keep attribute stops synthesis from
      // joining the copies again
      (* keep *)
      always @(posedge clk) begin
        if (!rst_n || clear) begin
          en_reg <= 2'b00;
        end else begin
          en_reg <= {2{group_en_next[GROUP]}};
        end
      end

      (* keep *)
      always @(posedge clk) begin
        keep_reg <= {2{!early_first}};
      end

      always @(posedge clk) begin
        if (en_reg[0]) begin
          low_reg   <= keep_reg[0] ? sum[LOW_W-1:0] : start[LOW_W-1:0];
          carry_reg <= keep_reg[0] ? sum[ACC_W] : start[ACC_W];
        end
        if (en_reg[1]) begin
          high_reg <= keep_reg[1] ? sum[ACC_W-1:LOW_W] : start[ACC_W-1:LOW_W];
        end
      end

      assign acc_total[a] = {high_reg + {{(HIGH_W - 1) {1'b0}}, carry_reg}, low_reg};

      if (a < NL) begin : g_energy
        reg energy_reg;

        always @(posedge clk) begin
          if (en_reg[0]) begin
            energy_reg <= (keep_reg[0] && energy_reg) || (acc_term[a] != {ACC_W{1'b0}});
          end
        end

        assign diag_energy[a] = energy_reg;
      end
    end
  endgenerate

  // inactive layers to zero
  wire [`MQR_LAYER_W-1:0] acc_layers = acc_info_reg[0+:`MQR_LAYER_W];
  reg [ACC_W-1:0] norm_diag_reg[0:NL-1];
  reg signed [ACC_W-1:0] norm_off_i_reg[0:NOFF-1];
  reg signed [ACC_W-1:0] norm_off_q_reg[0:NOFF-1];
  reg signed [ACC_W-1:0] norm_z_i_reg[0:NL-1];
  reg signed [ACC_W-1:0] norm_z_q_reg[0:NL-1];
  reg [INFO_W-1:0] norm_info_reg;
  reg [NL-1:0] norm_void_reg;
  reg [5:0] norm_valid_reg;

  function automatic active;
    input [`MQR_LAYER_W-1:0] layers;
    input integer layer;
    begin
      active = (layer <= {30'd0, layers}) && (layer < MAX_LAYERS);
    end
  endfunction

  // off-diagonal entry order (1,0), (2,0), (2,1), (3,0), (3,1), (3,2)
  function automatic integer off_row;
    input integer index;
    begin
      off_row = (index == 0) ? 1 : (index < 3) ? 2 : 3;
    end
  endfunction

  function automatic integer off_column;
    input integer index;
    begin
      off_column = (index == 2 || index == 4) ? 1 : (index == 5) ? 2 : 0;
    end
  endfunction

  // a layer without channel energy is void
  always @(posedge clk) begin
    for (l = 0; l < NL; l = l + 1) begin
      norm_void_reg[l] <= active(acc_layers, l) && !diag_energy[l];
    end
  end

  always @(posedge clk) begin
    for (l = 0; l < NL; l = l + 1) begin
      norm_diag_reg[l] <= active(acc_layers, l) ? acc_total[l] : {ACC_W{1'b0}};
      norm_z_i_reg[l]  <= active(acc_layers, l) ? acc_total[Z_I_BASE+l] : {ACC_W{1'b0}};
      norm_z_q_reg[l]  <= active(acc_layers, l) ? acc_total[Z_Q_BASE+l] : {ACC_W{1'b0}};
    end
    for (l = 0; l < NOFF; l = l + 1) begin
      norm_off_i_reg[l] <= active(acc_layers, off_row(l)) ? acc_total[OFF_I_BASE+l] : {ACC_W{1'b0}};
      norm_off_q_reg[l] <= active(acc_layers, off_row(l)) ? acc_total[OFF_Q_BASE+l] : {ACC_W{1'b0}};
    end
    norm_info_reg <= acc_info_reg;
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      norm_valid_reg <= 6'd0;
    end else begin
      norm_valid_reg <= {norm_valid_reg[4:0], acc_done_reg};
    end
  end

  // largest diagonal and magnitude of z, in two steps
  function automatic [ACC_W-1:0] magnitude;
    input signed [ACC_W-1:0] x;
    begin
      magnitude = x[ACC_W-1] ? ~x : x;
    end
  endfunction

  reg [ACC_W-1:0] max_low_reg;
  reg [ACC_W-1:0] max_high_reg;
  reg [ACC_W-1:0] or_low_reg;
  reg [ACC_W-1:0] or_high_reg;
  reg [ACC_W-1:0] max_diag_reg;
  reg [ACC_W-1:0] or_z_reg;

  always @(posedge clk) begin
    max_low_reg <= (norm_diag_reg[1] > norm_diag_reg[0]) ? norm_diag_reg[1] : norm_diag_reg[0];
    max_high_reg <= (norm_diag_reg[3] > norm_diag_reg[2]) ? norm_diag_reg[3] : norm_diag_reg[2];
    or_low_reg <= magnitude(
        norm_z_i_reg[0]
    ) | magnitude(
        norm_z_q_reg[0]
    ) | magnitude(
        norm_z_i_reg[1]
    ) | magnitude(
        norm_z_q_reg[1]
    );
    or_high_reg <= magnitude(
        norm_z_i_reg[2]
    ) | magnitude(
        norm_z_q_reg[2]
    ) | magnitude(
        norm_z_i_reg[3]
    ) | magnitude(
        norm_z_q_reg[3]
    );
    max_diag_reg <= (max_high_reg > max_low_reg) ? max_high_reg : max_low_reg;
    or_z_reg <= or_low_reg | or_high_reg;
  end

  // entries wait for the shift amounts
  reg [ACC_W-1:0] wait_diag_reg[0:2][0:NL-1];
  reg signed [ACC_W-1:0] wait_off_i_reg[0:2][0:NOFF-1];
  reg signed [ACC_W-1:0] wait_off_q_reg[0:2][0:NOFF-1];
  reg signed [ACC_W-1:0] wait_z_i_reg[0:2][0:NL-1];
  reg signed [ACC_W-1:0] wait_z_q_reg[0:2][0:NL-1];
  reg [INFO_W-1:0] wait_info_reg[0:2];
  reg [NL-1:0] wait_void_reg[0:2];
  integer w;

  always @(posedge clk) begin
    for (l = 0; l < NL; l = l + 1) begin
      wait_diag_reg[0][l] <= norm_diag_reg[l];
      wait_z_i_reg[0][l]  <= norm_z_i_reg[l];
      wait_z_q_reg[0][l]  <= norm_z_q_reg[l];
    end
    for (l = 0; l < NOFF; l = l + 1) begin
      wait_off_i_reg[0][l] <= norm_off_i_reg[l];
      wait_off_q_reg[0][l] <= norm_off_q_reg[l];
    end
    wait_info_reg[0] <= norm_info_reg;
    wait_void_reg[0] <= norm_void_reg;
    for (w = 1; w < 3; w = w + 1) begin
      for (l = 0; l < NL; l = l + 1) begin
        wait_diag_reg[w][l] <= wait_diag_reg[w-1][l];
        wait_z_i_reg[w][l]  <= wait_z_i_reg[w-1][l];
        wait_z_q_reg[w][l]  <= wait_z_q_reg[w-1][l];
      end
      for (l = 0; l < NOFF; l = l + 1) begin
        wait_off_i_reg[w][l] <= wait_off_i_reg[w-1][l];
        wait_off_q_reg[w][l] <= wait_off_q_reg[w-1][l];
      end
      wait_info_reg[w] <= wait_info_reg[w-1];
      wait_void_reg[w] <= wait_void_reg[w-1];
    end
  end

  // block exponents
  function automatic [5:0] leading_one;
    input [ACC_W-1:0] x;
    integer b;
    begin
      leading_one = 6'd0;
      for (b = 1; b < ACC_W; b = b + 1) begin
        if (x[b]) begin
          leading_one = b[5:0];
        end
      end
    end
  endfunction

  wire [INFO_W-1:0] exp_info = wait_info_reg[1];
  wire signed [6:0] exp_xe = exp_info[`MQR_LAYER_W+16+:7];
  wire signed [6:0] exp_ge = exp_info[`MQR_LAYER_W+16+7+:7];
  wire signed [5:0] exp_ne = exp_info[`MQR_LAYER_W+10+:6];
  wire signed [6:0] shift_a = $signed({1'b0, leading_one(max_diag_reg)}) - 7'sd22;
  wire signed [6:0] shift_z = $signed({1'b0, leading_one(or_z_reg)}) - 7'sd20;

  // heff carries the exponent eh - 5, so g has ge - 10 and z has xe - 5
  wire signed [8:0] a_exp_next = $signed(
      {exp_ge[6], exp_ge[6], exp_ge}
  ) + $signed(
      {shift_a[6], shift_a[6], shift_a}
  ) + A_EXP_OFFSET;
  wire signed [8:0] z_exp_next = $signed(
      {exp_xe[6], exp_xe[6], exp_xe}
  ) + $signed(
      {shift_z[6], shift_z[6], shift_z}
  ) + Z_EXP_OFFSET;
  wire signed [9:0] sigma_exp_next = $signed(
      {{4{exp_ne[5]}}, exp_ne}
  ) - $signed(
      {a_exp_next[8], a_exp_next}
  );

  reg [5:0] right_a_reg;
  reg [5:0] right_z_reg;
  reg signed [EXP_W-1:0] a_exp_reg[0:2];
  reg signed [EXP_W-1:0] z_exp_reg[0:2];
  reg signed [EXP_W-1:0] sigma_exp_reg[0:2];

  function automatic signed [EXP_W-1:0] sat_exp;
    input signed [9:0] x;
    begin
      if (x > 10'sd127) begin
        sat_exp = 8'sd127;
      end else if (x < -10'sd128) begin
        sat_exp = -8'sd128;
      end else begin
        sat_exp = x[EXP_W-1:0];
      end
    end
  endfunction

  wire signed [6:0] right_a_next = shift_a + 7'sd22;
  wire signed [6:0] right_z_next = shift_z + 7'sd22;

  always @(posedge clk) begin
    right_a_reg <= right_a_next[5:0];
    right_z_reg <= right_z_next[5:0];
    a_exp_reg[0] <= sat_exp({a_exp_next[8], a_exp_next});
    z_exp_reg[0] <= sat_exp({z_exp_next[8], z_exp_next});
    sigma_exp_reg[0] <= sat_exp(sigma_exp_next);
    a_exp_reg[1] <= a_exp_reg[0];
    z_exp_reg[1] <= z_exp_reg[0];
    sigma_exp_reg[1] <= sigma_exp_reg[0];
    a_exp_reg[2] <= a_exp_reg[1];
    z_exp_reg[2] <= z_exp_reg[1];
    sigma_exp_reg[2] <= sigma_exp_reg[1];
  end

  // scale by 2^(1 - s) with one extra bit, then round half up into the word
  function automatic signed [PRE_W-1:0] prescale;
    input signed [ACC_W-1:0] x;
    input [5:0] right;
    reg signed [WIDE_W-1:0] wide;
    begin
      wide = $signed({x, 23'd0}) >>> right;
      if (wide > $signed({{(WIDE_W - PRE_W + 1) {1'b0}}, {(PRE_W - 1) {1'b1}}})) begin
        prescale = {1'b0, {(PRE_W - 1) {1'b1}}};
      end else if (wide < $signed({{(WIDE_W - PRE_W + 1) {1'b1}}, {(PRE_W - 1) {1'b0}}})) begin
        prescale = {1'b1, {(PRE_W - 1) {1'b0}}};
      end else begin
        prescale = wide[PRE_W-1:0];
      end
    end
  endfunction

  function automatic [OUT_W-1:0] finish;
    input signed [PRE_W-1:0] x;
    reg signed [  PRE_W:0] sum;
    reg signed [PRE_W-1:0] half;
    begin
      sum  = $signed({x[PRE_W-1], x}) + $signed({{PRE_W{1'b0}}, 1'b1});
      half = sum[PRE_W:1];
      if (half > $signed({{(PRE_W - OUT_W + 1) {1'b0}}, {(OUT_W - 1) {1'b1}}})) begin
        finish = {1'b0, {(OUT_W - 1) {1'b1}}};
      end else if (half < $signed({{(PRE_W - OUT_W + 1) {1'b1}}, {(OUT_W - 1) {1'b0}}})) begin
        finish = {1'b1, {(OUT_W - 1) {1'b0}}};
      end else begin
        finish = half[OUT_W-1:0];
      end
    end
  endfunction

  reg signed [PRE_W-1:0] pre_diag_reg[0:NL-1];
  reg signed [PRE_W-1:0] pre_off_i_reg[0:NOFF-1];
  reg signed [PRE_W-1:0] pre_off_q_reg[0:NOFF-1];
  reg signed [PRE_W-1:0] pre_z_i_reg[0:NL-1];
  reg signed [PRE_W-1:0] pre_z_q_reg[0:NL-1];
  reg [OUT_W-1:0] out_diag_reg[0:NL-1];
  reg [OUT_W-1:0] out_off_i_reg[0:NOFF-1];
  reg [OUT_W-1:0] out_off_q_reg[0:NOFF-1];
  reg [OUT_W-1:0] out_z_i_reg[0:NL-1];
  reg [OUT_W-1:0] out_z_q_reg[0:NL-1];
  reg [INFO_W-1:0] pre_info_reg;
  reg [INFO_W-1:0] out_info_reg;
  reg [NL-1:0] pre_void_reg;
  reg [NL-1:0] out_void_reg;

  // a void layer is cut off from the others, and its pivot lies above
  // every other, so that it sets neither kmin nor their results
  localparam [OUT_W-1:0] VOID_DIAG = {1'b0, {(OUT_W - 1) {1'b1}}};
  reg [NOFF-1:0] off_void;

  always @(*) begin
    for (l = 0; l < NOFF; l = l + 1) begin
      off_void[l] = pre_void_reg[off_row(l)] || pre_void_reg[off_column(l)];
    end
  end

  always @(posedge clk) begin
    for (l = 0; l < NL; l = l + 1) begin
      pre_diag_reg[l] <= prescale(wait_diag_reg[2][l], right_a_reg);
      pre_z_i_reg[l]  <= prescale(wait_z_i_reg[2][l], right_z_reg);
      pre_z_q_reg[l]  <= prescale(wait_z_q_reg[2][l], right_z_reg);
      out_diag_reg[l] <= pre_void_reg[l] ? VOID_DIAG : finish(pre_diag_reg[l]);
      out_z_i_reg[l]  <= pre_void_reg[l] ? {OUT_W{1'b0}} : finish(pre_z_i_reg[l]);
      out_z_q_reg[l]  <= pre_void_reg[l] ? {OUT_W{1'b0}} : finish(pre_z_q_reg[l]);
    end
    for (l = 0; l < NOFF; l = l + 1) begin
      pre_off_i_reg[l] <= prescale(wait_off_i_reg[2][l], right_a_reg);
      pre_off_q_reg[l] <= prescale(wait_off_q_reg[2][l], right_a_reg);
      out_off_i_reg[l] <= off_void[l] ? {OUT_W{1'b0}} : finish(pre_off_i_reg[l]);
      out_off_q_reg[l] <= off_void[l] ? {OUT_W{1'b0}} : finish(pre_off_q_reg[l]);
    end
    pre_info_reg <= wait_info_reg[2];
    out_info_reg <= pre_info_reg;
    pre_void_reg <= wait_void_reg[2];
    out_void_reg <= pre_void_reg;
  end

  // solver words
  genvar g;
  generate
    for (g = 0; g < MAX_LAYERS; g = g + 1) begin : g_layer
      assign out_a_diag[g*OUT_W+:OUT_W] = out_diag_reg[g];
      assign out_z[g*2*OUT_W+:2*OUT_W]  = {out_z_q_reg[g], out_z_i_reg[g]};
    end
    for (g = 0; g < NOFF_OUT; g = g + 1) begin : g_off
      assign out_a_off[g*2*OUT_W+:2*OUT_W] = {out_off_q_reg[g], out_off_i_reg[g]};
    end
  endgenerate

  assign out_valid = norm_valid_reg[5];
  assign out_layers = out_info_reg[0+:`MQR_LAYER_W];
  assign out_a_exp = a_exp_reg[2];
  assign out_z_exp = z_exp_reg[2];
  assign out_sigma_mant = out_info_reg[`MQR_LAYER_W+:10];
  assign out_sigma_exp = sigma_exp_reg[2];
  assign out_void = out_void_reg[MAX_LAYERS-1:0];
  assign out_side = out_info_reg[INFO_W-1-:SIDE_W];

endmodule
