`include "mqr_defs.vh"
`include "mqr_eq_defs.vh"

module mqr_eq_solve_scale (
    input wire clk,
    input wire [`MQR_LAYER_W-1:0] in_layer,
    input wire [`MQR_SOLVE_Q_FRAC+9:0] in_q,
    input wire [`MQR_LAYER_W:0] in_count,
    input wire [`MQR_SOLVE_KD_W-1:0] in_kmin,
    input wire signed [`MQR_GRAM_EXP_W-1:0] in_a_exp,
    input wire signed [`MQR_GRAM_EXP_W-1:0] in_z_exp,
    input wire [2*`MQR_SOLVE_N_W-1:0] in_n,
    output wire [2*`MQR_EQ_W-1:0] out_x,
    output wire [`MQR_SINR_W-1:0] out_sinr
);

  localparam integer RW = `MQR_EQ_RECIP_W;
  localparam integer BN_W = `MQR_EQ_NORM_W;
  localparam integer RQ_W = 18;
  localparam integer KD_W = `MQR_SOLVE_KD_W;
  localparam integer NW = `MQR_SOLVE_N_W;
  localparam integer QF = `MQR_SOLVE_Q_FRAC;
  localparam integer SW = `MQR_SOLVE_SHIFT_W;
  localparam integer EW = `MQR_GRAM_EXP_W;
  localparam integer LW = `MQR_LAYER_W;
  localparam integer EQ_W = `MQR_EQ_W;
  localparam integer SINR_W = `MQR_SINR_W;
  localparam integer NPRIME_W = `MQR_EQ_NPRIME_W;
  localparam integer HALF_W = NPRIME_W + 1;
  localparam integer XP_W = NPRIME_W + RW + 1;
  localparam integer X_SHIFT = NPRIME_W + RW - 19;
  localparam integer SP_W = BN_W + RQ_W + 2;
  localparam signed [SW-1:0] SHIFT_TWELVE = 12;
  localparam [QF:0] R_ONE = 1 << QF;
  localparam [QF+9:0] Q_ONE = 1 << QF;
  localparam signed [XP_W-1:0] X_HALF = 1 << (X_SHIFT - 1);
  localparam signed [XP_W-X_SHIFT-1:0] X_MAX = 32767;
  localparam signed [XP_W-X_SHIFT-1:0] X_MIN = -32768;
  localparam [SP_W-1:0] SINR_MAX = 65535;

  // one layer per cycle; stages counted from the arrival of q, and n
  // arrives at ST_N
  localparam integer ML = `MQR_SOLVE_MUL_LAT;
  localparam integer AL = `MQR_SOLVE_ADD_LAT;
  localparam integer ST_NORM = 2;
  localparam integer ST_RECIP = ST_NORM + 5;
  localparam integer ST_N = 2 * AL;
  localparam integer ST_NPRIME = ST_N + 2;
  localparam integer ST_XIN = (ST_NPRIME > ST_RECIP) ? ST_NPRIME : ST_RECIP;
  localparam integer ST_PROD = ST_XIN + ML;

  localparam integer HALF_IN_W = NW;

  `include "mqr_eq_half.vh"

  function automatic [EQ_W-1:0] round_symbol;
    input signed [XP_W-1:0] value;
    reg signed [XP_W-1:0] rounded;
    reg signed [XP_W-X_SHIFT-1:0] scaled;
    begin
      rounded = value + X_HALF;
      scaled  = rounded[XP_W-1:X_SHIFT];
      if (scaled > X_MAX) begin
        round_symbol = 16'h7fff;
      end else if (scaled < X_MIN) begin
        round_symbol = 16'h8000;
      end else begin
        round_symbol = scaled[EQ_W-1:0];
      end
    end
  endfunction

  function automatic [SINR_W-1:0] round_sinr;
    input [SP_W-2:0] value;
    input signed [7:0] u;
    reg [SP_W-1:0] rounded;
    begin
      if (u >= 8'sd40) begin
        round_sinr = {SINR_W{1'b0}};
      end else begin
        rounded = (({1'b0, value} >> (u[5:0] - 6'd1)) + 1'b1) >> 1;
        round_sinr = (rounded > SINR_MAX) ? 16'hffff : rounded[SINR_W-1:0];
      end
    end
  endfunction

  wire [KD_W-1:0] kmin_at_norm;
  wire signed [EW-1:0] a_exp_at_norm;
  wire signed [EW-1:0] z_exp_at_norm;

  mqr_eq_solve_delay #(
      .W    (KD_W + 2 * EW),
      .DEPTH(ST_NORM)
  ) u_meta_norm (
      .clk(clk),
      .in ({in_kmin, in_a_exp, in_z_exp}),
      .out({kmin_at_norm, a_exp_at_norm, z_exp_at_norm})
  );

  wire [QF+9:0] q_in = in_q;
  wire [2*NW-1:0] n_in = in_n;
  wire [LW:0] count_at_q = in_count;

  // void layers, bias, normalized bias and q
  reg void_reg;
  reg zero_reg;
  reg [QF:0] beta_reg;
  reg [QF-1:0] q_low_reg;

  always @(posedge clk) begin
    void_reg  <= (q_in >= Q_ONE) || ({1'b0, in_layer} >= count_at_q);
    zero_reg  <= (q_in == {(QF + 10) {1'b0}});
    beta_reg  <= R_ONE - q_in[QF:0];
    q_low_reg <= q_in[QF-1:0];
  end

  wire [BN_W-1:0] bn;
  wire [5:0] kb;
  wire [15:0] qn;
  wire [5:0] kq;

  mqr_eq_solve_norm #(
      .X_W (QF + 1),
      .XN_W(BN_W)
  ) u_beta_norm (
      .clk(clk),
      .x  (beta_reg),
      .xn (bn),
      .k  (kb)
  );

  mqr_eq_solve_norm #(
      .X_W(QF)
  ) u_q_norm (
      .clk(clk),
      .x  (q_low_reg),
      .xn (qn),
      .k  (kq)
  );

  wire [  RW-1:0] recip_b;
  wire [RQ_W-1:0] recip_q;

  mqr_eq_recip #(
      .X_W(BN_W)
  ) u_recip_b (
      .clk(clk),
      .x  (bn),
      .r  (recip_b)
  );

  mqr_eq_recip u_recip_q (
      .clk(clk),
      .x  (qn),
      .r  (recip_q)
  );

  reg [1:0] flags_norm_reg;

  always @(posedge clk) begin
    flags_norm_reg <= {zero_reg, void_reg};
  end

  // scale exponents
  reg signed [SW-1:0] s_reg;
  reg signed [7:0] u_reg;
  reg [BN_W-1:0] bn_reg;
  reg [1:0] flags_shift_reg;

  always @(posedge clk) begin
    s_reg <= $signed(
        {{(SW - EW) {a_exp_at_norm[EW-1]}}, a_exp_at_norm}
    ) - $signed(
        {{(SW - EW) {z_exp_at_norm[EW-1]}}, z_exp_at_norm}
    ) + $signed(
        {{(SW - KD_W) {1'b0}}, kmin_at_norm}
    ) + $signed(
        {{(SW - 6) {1'b0}}, kb}
    ) - SHIFT_TWELVE;
    u_reg <= 8'sd30 + $signed({2'b00, kq}) - $signed({2'b00, kb});
    bn_reg <= bn;
    flags_shift_reg <= flags_norm_reg;
  end

  wire signed [SW-1:0] s_at_n;

  mqr_eq_solve_delay #(
      .W    (SW),
      .DEPTH(ST_N - ST_NORM - 1)
  ) u_s_n (
      .clk(clk),
      .in (s_reg),
      .out(s_at_n)
  );

  // n scaled to N' as in the single-layer path
  reg  [  2*HALF_W-1:0] half_reg;
  reg  [2*NPRIME_W-1:0] nprime_reg;
  wire [2*NPRIME_W-1:0] nprime_at_x;

  always @(posedge clk) begin
    half_reg   <= {scale_half(n_in[NW+:NW], s_at_n), scale_half(n_in[0+:NW], s_at_n)};
    nprime_reg <= {round_half(half_reg[HALF_W+:HALF_W]), round_half(half_reg[0+:HALF_W])};
  end

  mqr_eq_solve_delay #(
      .W    (2 * NPRIME_W),
      .DEPTH(ST_XIN - ST_NPRIME)
  ) u_nprime_x (
      .clk(clk),
      .in (nprime_reg),
      .out(nprime_at_x)
  );

  wire [BN_W-1:0] bn_at_x;
  wire [RW-1:0] recip_b_at_x;
  wire [RQ_W-1:0] recip_q_at_x;
  wire signed [7:0] u_at_prod;
  wire [1:0] flags_at_prod;

  mqr_eq_solve_delay #(
      .W    (BN_W),
      .DEPTH(ST_XIN - ST_NORM - 1)
  ) u_bn_x (
      .clk(clk),
      .in (bn_reg),
      .out(bn_at_x)
  );

  mqr_eq_solve_delay #(
      .W    (RW + RQ_W),
      .DEPTH(ST_XIN - ST_RECIP)
  ) u_recip_x (
      .clk(clk),
      .in ({recip_q, recip_b}),
      .out({recip_q_at_x, recip_b_at_x})
  );

  mqr_eq_solve_delay #(
      .W    (10),
      .DEPTH(ST_PROD - ST_NORM - 1)
  ) u_flags_prod (
      .clk(clk),
      .in ({u_reg, flags_shift_reg}),
      .out({u_at_prod, flags_at_prod})
  );

  // products
  wire signed [XP_W-1:0] x_prod_i;
  wire signed [XP_W-1:0] x_prod_q;
  wire signed [SP_W-1:0] sinr_prod;

  mqr_eq_solve_mul #(
      .A_W(NPRIME_W),
      .B_W(RW + 1)
  ) u_x_i (
      .clk(clk),
      .a  (nprime_at_x[0+:NPRIME_W]),
      .b  ({1'b0, recip_b_at_x}),
      .p  (x_prod_i)
  );

  mqr_eq_solve_mul #(
      .A_W(NPRIME_W),
      .B_W(RW + 1)
  ) u_x_q (
      .clk(clk),
      .a  (nprime_at_x[NPRIME_W+:NPRIME_W]),
      .b  ({1'b0, recip_b_at_x}),
      .p  (x_prod_q)
  );

  mqr_eq_solve_mul #(
      .A_W(BN_W + 1),
      .B_W(RQ_W + 1)
  ) u_sinr (
      .clk(clk),
      .a  ({1'b0, bn_at_x}),
      .b  ({1'b0, recip_q_at_x}),
      .p  (sinr_prod)
  );

  // round into the words
  reg [2*EQ_W-1:0] x_reg;
  reg [SINR_W-1:0] sinr_reg;

  always @(posedge clk) begin
    if (flags_at_prod[0]) begin
      x_reg <= {(2 * EQ_W) {1'b0}};
      sinr_reg <= {SINR_W{1'b0}};
    end else begin
      x_reg <= {round_symbol(x_prod_q), round_symbol(x_prod_i)};
      if (flags_at_prod[1] || (u_at_prod <= 8'sd0)) begin
        sinr_reg <= 16'hffff;
      end else begin
        sinr_reg <= round_sinr(sinr_prod[SP_W-2:0], u_at_prod);
      end
    end
  end

  assign out_x = x_reg;
  assign out_sinr = sinr_reg;

endmodule
