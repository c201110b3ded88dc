`include "mqr_defs.vh"
`include "mqr_eq_defs.vh"

module mqr_eq_solve_subst #(
    parameter integer MAX_LAYERS = 4
) (
    input wire clk,
    input wire rst_n,
    input wire in_valid,
    input wire [MAX_LAYERS*2*`MQR_GRAM_W-1:0] in_u,
    input wire [MAX_LAYERS*MAX_LAYERS*2*`MQR_GRAM_W-1:0] in_m,
    input wire [MAX_LAYERS*`MQR_EQ_RECIP_W-1:0] in_recip,
    input wire [MAX_LAYERS*`MQR_SOLVE_KD_W-1:0] in_kd,
    input wire [`MQR_LAYER_W-1:0] in_layers,
    input wire [`MQR_SIGMA_MANT_W-1:0] in_sigma_mant,
    input wire signed [`MQR_GRAM_EXP_W-1:0] in_sigma_exp,
    input wire signed [`MQR_GRAM_EXP_W-1:0] in_a_exp,
    input wire signed [`MQR_GRAM_EXP_W-1:0] in_z_exp,
    output wire [`MQR_LAYER_W-1:0] out_layer,
    output wire [`MQR_SOLVE_Q_FRAC+9:0] out_q,
    output wire [`MQR_LAYER_W:0] out_count,
    output wire [`MQR_SOLVE_KD_W-1:0] out_kmin,
    output wire signed [`MQR_GRAM_EXP_W-1:0] out_a_exp,
    output wire signed [`MQR_GRAM_EXP_W-1:0] out_z_exp,
    output wire [2*`MQR_SOLVE_N_W-1:0] out_n
);

  `include "mqr_eq_solve_sched.vh"

  localparam integer GW = `MQR_GRAM_W;
  localparam integer CW = 2 * GW;
  localparam integer RW = `MQR_EQ_RECIP_W;
  localparam integer KD_W = `MQR_SOLVE_KD_W;
  localparam integer FRAC = `MQR_EQ_SOLVE_FRAC;
  localparam integer VW = `MQR_SOLVE_V_W;
  localparam integer NW = `MQR_SOLVE_N_W;
  localparam integer QF = `MQR_SOLVE_Q_FRAC;
  localparam integer SW = `MQR_SOLVE_SHIFT_W;
  localparam integer EW = `MQR_GRAM_EXP_W;
  localparam integer MW = `MQR_SIGMA_MANT_W;
  localparam integer LW = `MQR_LAYER_W;
  localparam integer MAT_W = MAX_LAYERS * MAX_LAYERS * CW;
  localparam integer VEC_W = MAX_LAYERS * CW;
  localparam integer PA_W = GW + 1;
  localparam integer C_W = PA_W + VW + 1;
  localparam integer SUM_W = C_W + 3;
  localparam integer MR_W = 2 * QF + 3;
  localparam integer META_W = LW + KD_W + 2 * EW;
  localparam integer M_FRAC = 16;
  localparam integer SQ_SHIFT = 2 * FRAC - M_FRAC;
  localparam integer R_SHIFT_INT = 23 - `MQR_EQ_NORM_W;
  localparam integer H_BASE_INT = `MQR_EQ_NORM_W - 3;
  localparam signed [SW-1:0] R_SHIFT = R_SHIFT_INT[SW-1:0];
  localparam [5:0] H_BASE = H_BASE_INT[5:0];
  localparam [2*GW-SQ_SHIFT:0] MAG_MAX = (1 << QF) - 1;
  localparam [MR_W-1:0] G_HALF = 1 << (M_FRAC - 1);
  localparam [SUM_W-1:0] N_HALF = 1 << (FRAC - 1);

  // pairs (i, l), i > l, in the packing order of the off-diagonal entries
  localparam integer NP = MAX_LAYERS * (MAX_LAYERS - 1) / 2;
  localparam integer NPOOL = 3 * NP;
  localparam integer NDP = subst_pool_units(MAX_LAYERS);
  localparam integer NCP = (NPOOL + NDP - 1) / NDP;

  // stages from the inputs: layer l of v and r leaves at V_TIME + l, the
  // pool starts at POOL_START, the products m r at MR_START, the sums of
  // layer l at SUM_START + l
  localparam integer V_START = SCHED_V_START;
  localparam integer V_TIME = SCHED_V_TIME;
  localparam integer POOL_LAT = SCHED_POOL_LAT;
  localparam integer MR_LAT = sched_mr_lat(MAX_LAYERS);

  // with two layers the one product m r takes the free slot of the pool,
  // whose other three slots hold the square and conj(m) v of the one pair
  localparam integer G_ON_POOL = (MAX_LAYERS == 2) ? 1 : 0;

  localparam integer POOL_START = subst_pool_start(MAX_LAYERS);
  localparam integer MR_START = subst_mr_start(MAX_LAYERS);
  localparam integer SUM_START = subst_sum_start(MAX_LAYERS);

  function automatic integer pair_row;
    input integer p;
    begin
      pair_row = sched_pair_row(MAX_LAYERS, p);
    end
  endfunction

  function automatic integer pair_col;
    input integer p;
    begin
      pair_col = sched_pair_col(MAX_LAYERS, p);
    end
  endfunction

  function automatic integer pair_of;
    input integer row;
    input integer col;
    begin
      pair_of = row * (row - 1) / 2 + col;
    end
  endfunction

  function automatic integer pool_pair;
    input integer op;
    begin
      pool_pair = sched_pool_pair(MAX_LAYERS, op);
    end
  endfunction

  function automatic integer pool_cycle_of;
    input integer op;
    begin
      pool_cycle_of = op / NDP;
    end
  endfunction

  localparam integer OUT_Q = subst_latency(MAX_LAYERS);
  localparam integer DEPTH = OUT_Q + MAX_LAYERS;
  localparam integer V_DEPTH = SUM_START + MAX_LAYERS - V_TIME;
  localparam integer POOL_DEPTH = SUM_START + MAX_LAYERS - POOL_START - POOL_LAT;
  localparam integer G_DEPTH = SUM_START + MAX_LAYERS - MR_START - MR_LAT;

  function automatic [NW-1:0] round_n;
    input signed [SUM_W-1:0] total;
    reg signed [SUM_W-FRAC-1:0] scaled;
    begin
      scaled = total[SUM_W-1:FRAC];
      if (scaled > $signed({{(SUM_W - FRAC - NW + 1) {1'b0}}, {(NW - 1) {1'b1}}})) begin
        round_n = {1'b0, {(NW - 1) {1'b1}}};
      end else if (scaled < $signed({{(SUM_W - FRAC - NW + 1) {1'b1}}, {(NW - 1) {1'b0}}})) begin
        round_n = {1'b1, {(NW - 1) {1'b0}}};
      end else begin
        round_n = scaled[NW-1:0];
      end
    end
  endfunction

  function automatic [QF+9:0] sum_q;
    input [MAX_LAYERS*(QF+8)-1:0] terms;
    integer j;
    begin
      sum_q = {(QF + 10) {1'b0}};
      for (j = 0; j < MAX_LAYERS; j = j + 1) begin
        sum_q = sum_q + {2'b00, terms[j*(QF+8)+:QF+8]};
      end
    end
  endfunction

  // smallest active pivot position
  function automatic [KD_W-1:0] min_kd;
    input [MAX_LAYERS*KD_W-1:0] kd;
    input [LW:0] count;
    integer j;
    begin
      min_kd = kd[0+:KD_W];
      for (j = 1; j < MAX_LAYERS; j = j + 1) begin
        if (j < count && kd[j*KD_W+:KD_W] < min_kd) begin
          min_kd = kd[j*KD_W+:KD_W];
        end
      end
    end
  endfunction

  genvar l;
  genvar i;
  genvar e;
  genvar d;
  genvar c;
  integer n;

  // re timing
  reg [DEPTH:1] valid_pipe_reg;
  wire [DEPTH:0] valid_at = {valid_pipe_reg, in_valid};

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= {DEPTH{1'b0}};
    end else begin
      valid_pipe_reg <= valid_at[DEPTH-1:0];
    end
  end

  // per-re words
  wire [LW:0] count_in = {1'b0, in_layers} + {{LW{1'b0}}, 1'b1};
  reg [KD_W-1:0] kmin_reg;
  reg [LW-1:0] layers_reg;
  reg signed [EW-1:0] a_exp_reg;
  reg signed [EW-1:0] z_exp_reg;
  reg [MAX_LAYERS*6-1:0] h_reg;
  reg [MAX_LAYERS*SW-1:0] t_reg;
  integer j;
  integer jh;

  always @(posedge clk) begin
    kmin_reg   <= min_kd(in_kd, count_in);
    layers_reg <= in_layers;
    a_exp_reg  <= in_a_exp;
    z_exp_reg  <= in_z_exp;
    for (j = 0; j < MAX_LAYERS; j = j + 1) begin
      t_reg[j*SW+:SW] <= $signed(
          {{(SW - KD_W) {1'b0}}, in_kd[j*KD_W+:KD_W]}
      ) - $signed(
          {{(SW - EW) {in_sigma_exp[EW-1]}}, in_sigma_exp}
      ) - R_SHIFT;
    end
  end

  wire [(DEPTH+1)*META_W-1:0] meta_at;
  wire [(DEPTH+1)*LW-1:0] layers_at;

  mqr_eq_solve_taps #(
      .W    (META_W),
      .DEPTH(DEPTH)
  ) u_meta_taps (
      .clk (clk),
      .in  ({layers_reg, kmin_reg, a_exp_reg, z_exp_reg}),
      .taps(meta_at)
  );

  mqr_eq_solve_taps #(
      .W    (LW),
      .DEPTH(DEPTH)
  ) u_layers_taps (
      .clk (clk),
      .in  (in_layers),
      .taps(layers_at)
  );

  // h = 17 + kd - kmin, one cycle after kmin
  wire [MAX_LAYERS*KD_W-1:0] kd_at_one;

  mqr_eq_solve_delay #(
      .W    (MAX_LAYERS * KD_W),
      .DEPTH(1)
  ) u_kd_one (
      .clk(clk),
      .in (in_kd),
      .out(kd_at_one)
  );

  always @(posedge clk) begin
    for (jh = 0; jh < MAX_LAYERS; jh = jh + 1) begin
      h_reg[jh*6+:6] <= H_BASE + {1'b0, kd_at_one[jh*KD_W+:KD_W]} - {1'b0, kmin_reg};
    end
  end

  // operands by age
  localparam integer IN_DEPTH = POOL_START + NCP;
  localparam integer V_IN_DEPTH = V_START + MAX_LAYERS;
  wire [(V_IN_DEPTH+1)*VEC_W-1:0] u_at;
  wire [(IN_DEPTH+1)*MAT_W-1:0] m_at;
  wire [(V_IN_DEPTH+1)*MAX_LAYERS*RW-1:0] recip_at;
  wire [V_IN_DEPTH*MAX_LAYERS*SW-1:0] t_at;
  wire [(V_IN_DEPTH-1)*MAX_LAYERS*6-1:0] h_at;
  wire [(V_IN_DEPTH+1)*MW-1:0] mant_at;

  mqr_eq_solve_taps #(
      .W    (VEC_W),
      .DEPTH(V_START + MAX_LAYERS)
  ) u_u_taps (
      .clk (clk),
      .in  (in_u),
      .taps(u_at)
  );

  mqr_eq_solve_taps #(
      .W    (MAT_W),
      .DEPTH(IN_DEPTH)
  ) u_m_taps (
      .clk (clk),
      .in  (in_m),
      .taps(m_at)
  );

  mqr_eq_solve_taps #(
      .W    (MAX_LAYERS * RW),
      .DEPTH(V_START + MAX_LAYERS)
  ) u_recip_taps (
      .clk (clk),
      .in  (in_recip),
      .taps(recip_at)
  );

  mqr_eq_solve_taps #(
      .W    (MW),
      .DEPTH(V_START + MAX_LAYERS)
  ) u_mant_taps (
      .clk (clk),
      .in  (in_sigma_mant),
      .taps(mant_at)
  );

  mqr_eq_solve_taps #(
      .W    (MAX_LAYERS * SW),
      .DEPTH(V_START + MAX_LAYERS - 1)
  ) u_t_taps (
      .clk (clk),
      .in  (t_reg),
      .taps(t_at)
  );

  mqr_eq_solve_taps #(
      .W    (MAX_LAYERS * 6),
      .DEPTH(V_START + MAX_LAYERS - 2)
  ) u_h_taps (
      .clk (clk),
      .in  (h_reg),
      .taps(h_at)
  );

  // v and r: one layer per cycle, u I, u Q and nm on three multipliers
  localparam integer V_OPND_W = 2 * GW + RW + MW + 6 + SW + 1;
  wire [MAX_LAYERS*V_OPND_W-1:0] v_slots;

  generate
    for (l = 0; l < MAX_LAYERS; l = l + 1) begin : g_v_slot
      localparam integer AGE = V_START + l;
      wire [CW-1:0] u = u_at[AGE*VEC_W+l*CW+:CW];
      wire [RW-1:0] recip = recip_at[AGE*MAX_LAYERS*RW+l*RW+:RW];
      wire [MW-1:0] mant = mant_at[AGE*MW+:MW];
      wire [SW-1:0] t = t_at[(AGE-1)*MAX_LAYERS*SW+l*SW+:SW];
      wire [5:0] h = h_at[(AGE-2)*MAX_LAYERS*6+l*6+:6];
      wire active;

      if (l == 0) begin : g_first
        assign active = 1'b1;
      end else begin : g_later
        assign active = (l <= layers_at[AGE*LW+:LW]);
      end

      assign v_slots[l*V_OPND_W+:V_OPND_W] = valid_at[AGE] ? {active, t, h, mant, recip, u} :
          {V_OPND_W{1'b0}};
    end
  endgenerate

  reg [V_OPND_W-1:0] v_pick;

  always @* begin
    v_pick = {V_OPND_W{1'b0}};
    for (n = 0; n < MAX_LAYERS; n = n + 1) begin
      v_pick = v_pick | v_slots[n*V_OPND_W+:V_OPND_W];
    end
  end

  wire [2*VW-1:0] v_reg;
  wire [QF:0] r_reg;

  mqr_eq_solve_vr u_vr (
      .clk     (clk),
      .in_pick (v_pick),
      .out_v   (v_reg),
      .out_r   (r_reg)
  );

  wire [(V_DEPTH+1)*2*VW-1:0] v_at;
  wire [(V_DEPTH+1)*(QF+1)-1:0] r_at;

  mqr_eq_solve_taps #(
      .W    (2 * VW),
      .DEPTH(V_DEPTH)
  ) u_v_taps (
      .clk (clk),
      .in  (v_reg),
      .taps(v_at)
  );

  mqr_eq_solve_taps #(
      .W    (QF + 1),
      .DEPTH(V_DEPTH)
  ) u_r_taps (
      .clk (clk),
      .in  (r_reg),
      .taps(r_at)
  );

  // pool of dot products: |m|^2 of every pair, then conj(m) v
  localparam integer P_OPND_W = 2 * PA_W + 2 * VW + 2;
  wire [NDP*(POOL_DEPTH+1)*C_W-1:0] pool_results;
  wire [P_OPND_W-1:0] pool_extra;
  wire [NDP*NCP-1:0] pool_busy;
  wire [NP-1:0] mr_busy;

  generate
    for (d = 0; d < NDP; d = d + 1) begin : g_pool
      wire [NCP*P_OPND_W-1:0] slots;

      for (c = 0; c < NCP; c = c + 1) begin : g_slot
        localparam integer E = c * NDP + d;
        if (E < NPOOL) begin : g_op
          localparam integer PAIR = pool_pair(E);
          localparam integer ROW = pair_row(PAIR);
          localparam integer LAYER = pair_col(PAIR);
          localparam integer AGE = POOL_START + c;
          wire active = valid_at[AGE] && (ROW <= layers_at[AGE*LW+:LW]);
          wire [GW-1:0] m_i_word = m_at[AGE*MAT_W+(ROW*MAX_LAYERS+LAYER)*CW+:GW];
          wire [GW-1:0] m_q_word = m_at[AGE*MAT_W+(ROW*MAX_LAYERS+LAYER)*CW+GW+:GW];
          wire [PA_W-1:0] m_i = {m_i_word[GW-1], m_i_word};
          wire [PA_W-1:0] m_q = {m_q_word[GW-1], m_q_word};
          wire [VW-1:0] m_i_x = {{(VW - GW) {m_i_word[GW-1]}}, m_i_word};
          wire [VW-1:0] m_q_x = {{(VW - GW) {m_q_word[GW-1]}}, m_q_word};
          wire [P_OPND_W-1:0] operands;

          if (E < NP) begin : g_square
            assign operands = {1'b1, 1'b0, m_q_x, m_q, m_i_x, m_i};
          end else begin : g_cross
            localparam integer V_AGE = AGE - (V_TIME + ROW);
            wire [VW-1:0] v_i = v_at[V_AGE*2*VW+:VW];
            wire [VW-1:0] v_q = v_at[V_AGE*2*VW+VW+:VW];

            if ((E - NP) % 2 == 0) begin : g_real
              assign operands = {1'b0, 1'b0, v_q, m_q, v_i, m_i};
            end else begin : g_imag
              assign operands = {1'b0, 1'b1, v_i, m_q, v_q, m_i};
            end
          end

          assign slots[c*P_OPND_W+:P_OPND_W] = active ? operands : {P_OPND_W{1'b0}};
          assign pool_busy[d*NCP+c] = active;
        end else begin : g_idle
          assign slots[c*P_OPND_W+:P_OPND_W] = {P_OPND_W{1'b0}};
          assign pool_busy[d*NCP+c] = 1'b0;
        end
      end

      reg [P_OPND_W-1:0] pick;
      integer m;

      always @* begin
        pick = (d == 0) ? pool_extra : {P_OPND_W{1'b0}};
        for (m = 0; m < NCP; m = m + 1) begin
          pick = pick | slots[m*P_OPND_W+:P_OPND_W];
        end
      end

      reg signed [PA_W-1:0] x1_reg;
      reg signed [VW-1:0] y1_reg;
      reg signed [PA_W-1:0] x2_reg;
      reg signed [VW-1:0] y2_reg;
      reg minus_reg;
      reg round_reg;

      always @(posedge clk) begin
        {round_reg, minus_reg, y2_reg, x2_reg, y1_reg, x1_reg} <= pick;
      end

      wire signed [C_W-1:0] sum;

      mqr_eq_solve_dot #(
          .A_W  (PA_W),
          .B_W  (VW),
          .ROUND(SQ_SHIFT)
      ) u_dot (
          .clk  (clk),
          .x1   (x1_reg),
          .y1   (y1_reg),
          .x2   (x2_reg),
          .y2   (y2_reg),
          .minus(minus_reg),
          .round(round_reg),
          .s    (sum)
      );

      wire [(POOL_DEPTH+1)*C_W-1:0] sum_at;

      mqr_eq_solve_taps #(
          .W    (C_W),
          .DEPTH(POOL_DEPTH)
      ) u_sum_taps (
          .clk (clk),
          .in  (sum),
          .taps(sum_at)
      );

      assign pool_results[d*(POOL_DEPTH+1)*C_W+:(POOL_DEPTH+1)*C_W] = sum_at;
    end
  endgenerate

  // age of a pool result at a given stage
  function automatic integer pool_tap;
    input integer op;
    input integer age;
    begin
      pool_tap = age - (POOL_START + pool_cycle_of(op) + POOL_LAT);
    end
  endfunction

  // m r of every pair on one multiplier
  localparam integer MR_OPND_W = QF + QF + 1;
  wire [NP*MR_OPND_W-1:0] mr_slots;

  generate
    for (e = 0; e < NP; e = e + 1) begin : g_mr_slot
      localparam integer ROW = pair_row(e);
      localparam integer AGE = MR_START + e;
      localparam integer SUM_AGE = pool_tap(e, AGE);
      wire active = valid_at[AGE] && (ROW <= layers_at[AGE*LW+:LW]);
      wire [C_W-1:0] square = pool_results[((e%NDP)*(POOL_DEPTH+1)+SUM_AGE)*C_W+:C_W];
      wire [2*GW-SQ_SHIFT:0] square_round = square[2*GW:SQ_SHIFT];
      wire [QF-1:0] mag = (square_round > MAG_MAX) ? {QF{1'b1}} : square_round[QF-1:0];
      wire [QF:0] r = r_at[(AGE-(V_TIME+ROW))*(QF+1)+:QF+1];

      assign mr_slots[e*MR_OPND_W+:MR_OPND_W] = active ? {r, mag} : {MR_OPND_W{1'b0}};
      assign mr_busy[e] = active;
    end
  endgenerate

  reg [MR_OPND_W-1:0] mr_pick;

  always @* begin
    mr_pick = {MR_OPND_W{1'b0}};
    for (n = 0; n < NP; n = n + 1) begin
      mr_pick = mr_pick | mr_slots[n*MR_OPND_W+:MR_OPND_W];
    end
  end

  wire [QF+7:0] g_word;

  generate
    if (G_ON_POOL != 0) begin : g_pool_mr
      // m r + 2^15 as a dot product, the half as its second term, because
      // the pool's own rounding sits at the position of the squares
      wire [QF-1:0] mag = mr_pick[0+:QF];
      wire [QF:0] r = mr_pick[QF+:QF+1];
      wire any = |mr_busy;
      wire [C_W-1:0] sum_now = pool_results[0+:C_W];
      wire [VW-1:0] one = {{(VW - 1) {1'b0}}, 1'b1};
      wire [PA_W-1:0] g_half = {{(PA_W - M_FRAC) {1'b0}}, 1'b1, {(M_FRAC - 1) {1'b0}}};

      assign pool_extra = any ? {
        1'b0, 1'b0, one, g_half, {{(VW - QF - 1) {1'b0}}, r}, {1'b0, mag}
      } : {P_OPND_W{1'b0}};
      assign g_word = sum_now[M_FRAC+:QF+8];
    end else begin : g_own_mr
      reg [QF-1:0] mag_reg;
      reg [QF:0] mr_r_reg;
      wire signed [MR_W-1:0] mr;
      wire [MR_W-1:0] mr_round = mr + G_HALF;
      reg [QF+7:0] g_reg;

      always @(posedge clk) begin
        {mr_r_reg, mag_reg} <= mr_pick;
      end

      mqr_eq_solve_mul #(
          .A_W(QF + 1),
          .B_W(QF + 2)
      ) u_mr (
          .clk(clk),
          .a  ({1'b0, mag_reg}),
          .b  ({1'b0, mr_r_reg}),
          .p  (mr)
      );

      always @(posedge clk) begin
        g_reg <= mr_round[M_FRAC+:QF+8];
      end

      assign pool_extra = {P_OPND_W{1'b0}};
      assign g_word = g_reg;
    end
  endgenerate

  wire [(G_DEPTH+1)*(QF+8)-1:0] g_at;

  mqr_eq_solve_taps #(
      .W    (QF + 8),
      .DEPTH(G_DEPTH)
  ) u_g_taps (
      .clk (clk),
      .in  (g_word),
      .taps(g_at)
  );

  // sums of one layer per cycle
  localparam integer TERMS_W = 2 * MAX_LAYERS * SUM_W + MAX_LAYERS * (QF + 8);
  wire [MAX_LAYERS*TERMS_W-1:0] term_slots;

  generate
    for (l = 0; l < MAX_LAYERS; l = l + 1) begin : g_sum_slot
      localparam integer AGE = SUM_START + l;
      wire [MAX_LAYERS*SUM_W-1:0] c_i;
      wire [MAX_LAYERS*SUM_W-1:0] c_q;
      wire [MAX_LAYERS*(QF+8)-1:0] g;

      for (i = 0; i < MAX_LAYERS; i = i + 1) begin : g_term
        if (i > l) begin : g_below
          localparam integer PAIR = pair_of(i, l);
          localparam integer E_I = NP + 2 * PAIR;
          localparam integer E_Q = E_I + 1;
          localparam integer G_AGE = AGE - (MR_START + PAIR + MR_LAT);
          wire keep = (i <= layers_at[AGE*LW+:LW]);
          wire [C_W-1:0] p_i = pool_results[((E_I%NDP)*(POOL_DEPTH+1)+pool_tap(E_I, AGE))*C_W+:C_W];
          wire [C_W-1:0] p_q = pool_results[((E_Q%NDP)*(POOL_DEPTH+1)+pool_tap(E_Q, AGE))*C_W+:C_W];

          assign c_i[i*SUM_W+:SUM_W] = keep ? {{(SUM_W - C_W) {p_i[C_W-1]}}, p_i} : {SUM_W{1'b0}};
          assign c_q[i*SUM_W+:SUM_W] = keep ? {{(SUM_W - C_W) {p_q[C_W-1]}}, p_q} : {SUM_W{1'b0}};
          assign g[i*(QF+8)+:QF+8] = keep ? g_at[G_AGE*(QF+8)+:QF+8] : {(QF + 8) {1'b0}};
        end else if (i == l) begin : g_diag
          // conj(m_ll) v_l = v_l 2^20
          localparam integer V_AGE = AGE - (V_TIME + l);
          wire signed [VW-1:0] v_i = v_at[V_AGE*2*VW+:VW];
          wire signed [VW-1:0] v_q = v_at[V_AGE*2*VW+VW+:VW];

          assign c_i[i*SUM_W+:SUM_W] = {{(SUM_W - VW - FRAC) {v_i[VW-1]}}, v_i, {FRAC{1'b0}}};
          assign c_q[i*SUM_W+:SUM_W] = {{(SUM_W - VW - FRAC) {v_q[VW-1]}}, v_q, {FRAC{1'b0}}};
          assign g[i*(QF+8)+:QF+8] = {{7{1'b0}}, r_at[V_AGE*(QF+1)+:QF+1]};
        end else begin : g_above
          assign c_i[i*SUM_W+:SUM_W] = {SUM_W{1'b0}};
          assign c_q[i*SUM_W+:SUM_W] = {SUM_W{1'b0}};
          assign g[i*(QF+8)+:QF+8]   = {(QF + 8) {1'b0}};
        end
      end

      assign term_slots[l*TERMS_W+:TERMS_W] = valid_at[AGE] ? {g, c_q, c_i} : {TERMS_W{1'b0}};
    end
  endgenerate

  reg [TERMS_W-1:0] term_pick;

  always @* begin
    term_pick = {TERMS_W{1'b0}};
    for (n = 0; n < MAX_LAYERS; n = n + 1) begin
      term_pick = term_pick | term_slots[n*TERMS_W+:TERMS_W];
    end
  end

  reg [MAX_LAYERS*SUM_W-1:0] c_i_reg;
  reg [MAX_LAYERS*SUM_W-1:0] c_q_reg;
  reg [MAX_LAYERS*(QF+8)-1:0] g_terms_reg;

  always @(posedge clk) begin
    {g_terms_reg, c_q_reg, c_i_reg} <= term_pick;
  end

  // symbol sum: two pairs, then their sum with the rounding half
  wire [SUM_W-1:0] pair0_i;
  wire [SUM_W-1:0] pair0_q;
  wire [SUM_W-1:0] pair1_i;
  wire [SUM_W-1:0] pair1_q;
  wire [SUM_W-1:0] total_i;
  wire [SUM_W-1:0] total_q;

  mqr_eq_solve_add #(
      .W(SUM_W)
  ) u_pair0_i (
      .clk(clk),
      .a  (c_i_reg[0+:SUM_W]),
      .b  (c_i_reg[SUM_W+:SUM_W]),
      .c  (N_HALF),
      .s  (pair0_i)
  );

  mqr_eq_solve_add #(
      .W(SUM_W)
  ) u_pair0_q (
      .clk(clk),
      .a  (c_q_reg[0+:SUM_W]),
      .b  (c_q_reg[SUM_W+:SUM_W]),
      .c  (N_HALF),
      .s  (pair0_q)
  );

  generate
    if (MAX_LAYERS > 2) begin : g_pair1
      mqr_eq_solve_add #(
          .W(SUM_W)
      ) u_pair1_i (
          .clk(clk),
          .a  (c_i_reg[2*SUM_W+:SUM_W]),
          .b  (c_i_reg[(MAX_LAYERS-1)*SUM_W+:SUM_W]),
          .c  ({SUM_W{1'b0}}),
          .s  (pair1_i)
      );

      mqr_eq_solve_add #(
          .W(SUM_W)
      ) u_pair1_q (
          .clk(clk),
          .a  (c_q_reg[2*SUM_W+:SUM_W]),
          .b  (c_q_reg[(MAX_LAYERS-1)*SUM_W+:SUM_W]),
          .c  ({SUM_W{1'b0}}),
          .s  (pair1_q)
      );
    end else begin : g_no_pair1
      assign pair1_i = {SUM_W{1'b0}};
      assign pair1_q = {SUM_W{1'b0}};
    end
  endgenerate

  mqr_eq_solve_add #(
      .W(SUM_W)
  ) u_total_i (
      .clk(clk),
      .a  (pair0_i),
      .b  (pair1_i),
      .c  ({SUM_W{1'b0}}),
      .s  (total_i)
  );

  mqr_eq_solve_add #(
      .W(SUM_W)
  ) u_total_q (
      .clk(clk),
      .a  (pair0_q),
      .b  (pair1_q),
      .c  ({SUM_W{1'b0}}),
      .s  (total_q)
  );

  reg [2*NW-1:0] n_reg;
  reg [QF+9:0] q_reg;

  always @(posedge clk) begin
    n_reg <= {round_n(total_q), round_n(total_i)};
    q_reg <= sum_q(g_terms_reg);
  end

  // the layer of the word at the q output, and its re's fields
  reg [LW-1:0] layer_out;
  reg [META_W-1:0] meta_out;
  integer s;

  always @* begin
    layer_out = {LW{1'b0}};
    meta_out  = {META_W{1'b0}};
    for (s = 0; s < MAX_LAYERS; s = s + 1) begin
      if (valid_at[OUT_Q+s]) begin
        layer_out = s[LW-1:0];
        meta_out  = meta_at[(OUT_Q+s-1)*META_W+:META_W];
      end
    end
  end

  assign out_layer = layer_out;
  assign out_q = q_reg;
  assign out_n = n_reg;
  assign out_count = {1'b0, meta_out[META_W-1-:LW]} + {{LW{1'b0}}, 1'b1};
  assign out_kmin = meta_out[2*EW+:KD_W];
  assign out_a_exp = meta_out[EW+:EW];
  assign out_z_exp = meta_out[0+:EW];

endmodule
