`include "mqr_defs.vh"
`include "mqr_eq_defs.vh"

module mqr_eq_scale #(
    parameter integer NUM_W  = 42,
    parameter integer SIDE_W = 8
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire item_valid,
    input wire item_zero,
    input wire [2*NUM_W-1:0] item_n,
    input wire signed [7:0] item_xn,
    input wire [NUM_W-2:0] item_d,
    input wire signed [7:0] item_ed,
    input wire [`MQR_NOISE_W-1:0] item_noise,
    input wire [SIDE_W-1:0] item_side,

    output wire out_valid,
    output wire [2*`MQR_EQ_W-1:0] out_sym,
    output wire [`MQR_SINR_W-1:0] out_sinr,
    output wire [SIDE_W-1:0] out_side
);

  localparam integer D_W = NUM_W - 1;
  localparam integer NPRIME_W = `MQR_EQ_NPRIME_W;
  localparam integer SYM_W = NPRIME_W + 19;
  localparam integer SYM_SHIFT = NPRIME_W - 1;
  localparam integer LATENCY = 10;
  localparam integer EQ_W = `MQR_EQ_W;
  localparam integer SINR_W = `MQR_SINR_W;
  localparam integer RECIP_DELAY = 5;
  localparam signed [9:0] SCALE_BIAS = 17 - `MQR_EQ_FRAC;

  function automatic [5:0] leading_one;
    input [D_W-1:0] value;
    integer i;
    begin
      leading_one = 6'd0;
      for (i = 0; i < D_W; i = i + 1) begin
        if (value[i]) begin
          leading_one = i[5:0];
        end
      end
    end
  endfunction

  // valid and sideband delay
  reg [LATENCY-1:0] valid_pipe_reg;
  reg [SIDE_W-1:0] side_pipe_reg[0:LATENCY-1];
  integer k;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_pipe_reg <= {LATENCY{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[LATENCY-2:0], item_valid};
    end
  end

  always @(posedge clk) begin
    side_pipe_reg[0] <= item_side;
    for (k = 1; k < LATENCY; k = k + 1) begin
      side_pipe_reg[k] <= side_pipe_reg[k-1];
    end
  end

  // t1: leading ones
  wire [9:0] noise_mant = item_noise[9:0];
  reg [2*NUM_W-1:0] t1_n_reg;
  reg [D_W-1:0] t1_d_reg;
  reg [5:0] t1_kd_reg;
  reg [3:0] t1_kn_reg;
  reg [9:0] t1_nm_reg;
  reg signed [5:0] t1_ne_reg;
  reg signed [7:0] t1_xn_reg;
  reg signed [7:0] t1_ed_reg;
  reg t1_zero_reg;
  reg t1_noise_zero_reg;

  wire [5:0] kn_wide = leading_one({{(D_W - 10) {1'b0}}, noise_mant});

  always @(posedge clk) begin
    t1_n_reg <= item_n;
    t1_d_reg <= item_d;
    t1_kd_reg <= leading_one(item_d);
    t1_kn_reg <= kn_wide[3:0];
    t1_nm_reg <= noise_mant;
    t1_ne_reg <= item_noise[15:10];
    t1_xn_reg <= item_xn;
    t1_ed_reg <= item_ed;
    t1_zero_reg <= item_zero || (item_d == {D_W{1'b0}});
    t1_noise_zero_reg <= (noise_mant == 10'd0);
  end

  // t2: normalized divisors and scale exponents
  reg [15:0] t2_dn_reg;
  reg [15:0] t2_nn_reg;
  reg [2*NUM_W-1:0] t2_n_reg;
  reg signed [9:0] t2_s_reg;
  reg signed [9:0] t2_u_reg;
  reg t2_zero_reg;
  reg t2_noise_zero_reg;

  localparam integer D_TOP_INT = D_W - 1;
  localparam [5:0] D_TOP = D_TOP_INT[5:0];
  wire [D_W+15:0] d_up = {t1_d_reg, 16'd0} << (D_TOP - t1_kd_reg);

  // dn is the 17 bits from the leading one down, plus one, halved. when all
  // 17 are ones the carry moves the leading one up a place, so dn is 2^15
  // and kd counts one more. a d of 16 bits or fewer stays exact.
  wire [16:0] d_top17 = d_up[D_W-1+:17];
  wire dn_carry = &d_top17;
  wire [16:0] dn_sum = {1'b0, d_top17[16:1]} + {16'd0, d_top17[0]};
  wire [15:0] dn_rounded = dn_carry ? 16'h8000 : dn_sum[15:0];

  always @(posedge clk) begin
    t2_dn_reg <= dn_rounded;
    t2_nn_reg <= {6'd0, t1_nm_reg} << (4'd15 - t1_kn_reg);
    t2_n_reg <= t1_n_reg;
    t2_s_reg <= $signed(
        {4'd0, t1_kd_reg}
    ) + SCALE_BIAS + {{2{t1_ed_reg[7]}}, t1_ed_reg} - {{2{t1_xn_reg[7]}}, t1_xn_reg} +
        $signed({9'd0, dn_carry});
    t2_u_reg <= 10'sd26 + $signed(
        {6'd0, t1_kn_reg}
    ) + {{4{t1_ne_reg[5]}}, t1_ne_reg} - $signed(
        {4'd0, t1_kd_reg}
    ) - {{2{t1_ed_reg[7]}}, t1_ed_reg} - $signed({9'd0, dn_carry});
    t2_zero_reg <= t1_zero_reg;
    t2_noise_zero_reg <= t1_noise_zero_reg;
  end

  // reciprocals
  wire [17:0] recip_d;
  wire [17:0] recip_noise;

  mqr_eq_recip u_recip_d (
      .clk(clk),
      .x  (t2_dn_reg),
      .r  (recip_d)
  );

  mqr_eq_recip u_recip_noise (
      .clk(clk),
      .x  (t2_nn_reg),
      .r  (recip_noise)
  );

  // t3: numerator at twice the target scale, floor; t4: rounded to N'
  localparam integer HALF_W = NPRIME_W + 1;

  localparam integer HALF_IN_W = NUM_W;

  `include "mqr_eq_half.vh"

  reg [2*HALF_W-1:0] nhalf_reg;
  reg [2*NPRIME_W-1:0] nprime_pipe_reg[0:RECIP_DELAY-2];
  reg [15:0] dn_pipe_reg[0:RECIP_DELAY-1];
  reg signed [9:0] u_pipe_reg[0:RECIP_DELAY-1];
  reg [RECIP_DELAY-1:0] zero_pipe_reg;
  reg [RECIP_DELAY-1:0] noise_zero_pipe_reg;

  always @(posedge clk) begin
    nhalf_reg <= {scale_half(t2_n_reg[NUM_W+:NUM_W], t2_s_reg), scale_half(t2_n_reg[0+:NUM_W], t2_s_reg)};
    nprime_pipe_reg[0] <= {round_half(nhalf_reg[HALF_W+:HALF_W]), round_half(nhalf_reg[0+:HALF_W])};
    for (k = 1; k < RECIP_DELAY - 1; k = k + 1) begin
      nprime_pipe_reg[k] <= nprime_pipe_reg[k-1];
    end
    dn_pipe_reg[0] <= t2_dn_reg;
    u_pipe_reg[0] <= t2_u_reg;
    for (k = 1; k < RECIP_DELAY; k = k + 1) begin
      dn_pipe_reg[k] <= dn_pipe_reg[k-1];
      u_pipe_reg[k] <= u_pipe_reg[k-1];
    end
    zero_pipe_reg <= {zero_pipe_reg[RECIP_DELAY-2:0], t2_zero_reg};
    noise_zero_pipe_reg <= {noise_zero_pipe_reg[RECIP_DELAY-2:0], t2_noise_zero_reg};
  end

  // shift by u - 1 now, the rounding bit is added in the next stage
  function automatic [34:0] sinr_shift;
    input [33:0] value;
    input signed [9:0] u;
    begin
      if (u >= 10'sd40) begin
        sinr_shift = 35'd0;
      end else begin
        sinr_shift = {1'b0, value} >> (u[5:0] - 1'b1);
      end
    end
  endfunction

  // t8: partial products of N' in two halves and the reciprocal in three
  // parts of six bits, so that no product needs a long carry chain
  localparam integer NP_LOW_W = NPRIME_W / 2;
  localparam integer NP_HIGH_W = NPRIME_W - NP_LOW_W;
  localparam integer HIGH_PROD_W = NP_HIGH_W + 7;
  localparam integer LOW_PROD_W = NP_LOW_W + 8;

  wire [2*NPRIME_W-1:0] nprime = nprime_pipe_reg[RECIP_DELAY-2];
  wire signed [NP_HIGH_W-1:0] nprime_i_high = nprime[NP_LOW_W+:NP_HIGH_W];
  wire signed [NP_LOW_W:0] nprime_i_low = {1'b0, nprime[0+:NP_LOW_W]};
  wire signed [NP_HIGH_W-1:0] nprime_q_high = nprime[NPRIME_W+NP_LOW_W+:NP_HIGH_W];
  wire signed [NP_LOW_W:0] nprime_q_low = {1'b0, nprime[NPRIME_W+:NP_LOW_W]};
  wire signed [6:0] recip_part[0:2];

  assign recip_part[0] = $signed({1'b0, recip_d[5:0]});
  assign recip_part[1] = $signed({1'b0, recip_d[11:6]});
  assign recip_part[2] = $signed({1'b0, recip_d[17:12]});

  reg signed [HIGH_PROD_W-1:0] sym_i_high_reg[0:2];
  reg signed [LOW_PROD_W-1:0] sym_i_low_reg[0:2];
  reg signed [HIGH_PROD_W-1:0] sym_q_high_reg[0:2];
  reg signed [LOW_PROD_W-1:0] sym_q_low_reg[0:2];
  reg [33:0] sinr_prod_reg;
  reg signed [9:0] t8_u_reg;
  reg t8_zero_reg;
  reg t8_noise_zero_reg;

  always @(posedge clk) begin
    for (k = 0; k < 3; k = k + 1) begin
      sym_i_high_reg[k] <= nprime_i_high * recip_part[k];
      sym_i_low_reg[k]  <= nprime_i_low * recip_part[k];
      sym_q_high_reg[k] <= nprime_q_high * recip_part[k];
      sym_q_low_reg[k]  <= nprime_q_low * recip_part[k];
    end
    sinr_prod_reg <= dn_pipe_reg[RECIP_DELAY-1] * recip_noise;
    t8_u_reg <= u_pipe_reg[RECIP_DELAY-1];
    t8_zero_reg <= zero_pipe_reg[RECIP_DELAY-1];
    t8_noise_zero_reg <= noise_zero_pipe_reg[RECIP_DELAY-1];
  end

  // t9: full products
  function automatic signed [SYM_W-1:0] join_parts;
    input signed [HIGH_PROD_W-1:0] high_0;
    input signed [HIGH_PROD_W-1:0] high_1;
    input signed [HIGH_PROD_W-1:0] high_2;
    input signed [LOW_PROD_W-1:0] low_0;
    input signed [LOW_PROD_W-1:0] low_1;
    input signed [LOW_PROD_W-1:0] low_2;
    reg signed [SYM_W-1:0] wide_high[0:2];
    reg signed [SYM_W-1:0] wide_low [0:2];
    begin
      wide_high[0] = {{(SYM_W - HIGH_PROD_W) {high_0[HIGH_PROD_W-1]}}, high_0};
      wide_high[1] = {{(SYM_W - HIGH_PROD_W) {high_1[HIGH_PROD_W-1]}}, high_1};
      wide_high[2] = {{(SYM_W - HIGH_PROD_W) {high_2[HIGH_PROD_W-1]}}, high_2};
      wide_low[0] = {{(SYM_W - LOW_PROD_W) {low_0[LOW_PROD_W-1]}}, low_0};
      wide_low[1] = {{(SYM_W - LOW_PROD_W) {low_1[LOW_PROD_W-1]}}, low_1};
      wide_low[2] = {{(SYM_W - LOW_PROD_W) {low_2[LOW_PROD_W-1]}}, low_2};
      join_parts = (wide_high[2] <<< (NP_LOW_W + 12)) + (wide_high[1] <<< (NP_LOW_W + 6)) +
          (wide_high[0] <<< NP_LOW_W) + (wide_low[2] <<< 12) + (wide_low[1] <<< 6) + wide_low[0];
    end
  endfunction

  reg signed [SYM_W-1:0] sym_i_reg;
  reg signed [SYM_W-1:0] sym_q_reg;
  reg [34:0] t9_sinr_half_reg;
  reg t9_sinr_max_reg;
  reg t9_zero_reg;

  always @(posedge clk) begin
    sym_i_reg <= join_parts(
        sym_i_high_reg[0],
        sym_i_high_reg[1],
        sym_i_high_reg[2],
        sym_i_low_reg[0],
        sym_i_low_reg[1],
        sym_i_low_reg[2]
    );
    sym_q_reg <= join_parts(
        sym_q_high_reg[0],
        sym_q_high_reg[1],
        sym_q_high_reg[2],
        sym_q_low_reg[0],
        sym_q_low_reg[1],
        sym_q_low_reg[2]
    );
    t9_sinr_half_reg <= sinr_shift(sinr_prod_reg, t8_u_reg);
    t9_sinr_max_reg <= t8_noise_zero_reg || (t8_u_reg <= 10'sd0);
    t9_zero_reg <= t8_zero_reg;
  end

  // t10: round and saturate
  function automatic [EQ_W-1:0] round_symbol;
    input signed [SYM_W-1:0] value;
    reg signed [SYM_W-1:0] rounded;
    reg signed [SYM_W-SYM_SHIFT-1:0] scaled;
    begin
      rounded = value + $signed({{(SYM_W - SYM_SHIFT) {1'b0}}, 1'b1, {(SYM_SHIFT - 1) {1'b0}}});
      scaled  = rounded[SYM_W-1:SYM_SHIFT];
      if (scaled > 20'sd32767) begin
        round_symbol = 16'h7fff;
      end else if (scaled < -20'sd32768) begin
        round_symbol = 16'h8000;
      end else begin
        round_symbol = scaled[EQ_W-1:0];
      end
    end
  endfunction

  function automatic [SINR_W-1:0] sinr_round;
    input [34:0] half;
    reg [35:0] rounded;
    begin
      rounded = ({1'b0, half} + 36'd1) >> 1;
      sinr_round = (rounded > 36'd65535) ? 16'hffff : rounded[SINR_W-1:0];
    end
  endfunction

  reg [2*EQ_W-1:0] sym_reg;
  reg [SINR_W-1:0] sinr_reg;

  always @(posedge clk) begin
    if (t9_zero_reg) begin
      sym_reg  <= {2 * EQ_W{1'b0}};
      sinr_reg <= {SINR_W{1'b0}};
    end else begin
      sym_reg  <= {round_symbol(sym_q_reg), round_symbol(sym_i_reg)};
      sinr_reg <= t9_sinr_max_reg ? 16'hffff : sinr_round(t9_sinr_half_reg);
    end
  end

  assign out_valid = valid_pipe_reg[LATENCY-1];
  assign out_sym   = sym_reg;
  assign out_sinr  = sinr_reg;
  assign out_side  = side_pipe_reg[LATENCY-1];

endmodule
