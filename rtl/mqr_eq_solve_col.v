`include "mqr_defs.vh"
`include "mqr_eq_defs.vh"

module mqr_eq_solve_col #(
    parameter integer MAX_LAYERS = 4,
    parameter integer COL = 0
) (
    input wire clk,
    input wire rst_n,
    input wire in_valid,
    input wire [`MQR_LAYER_W-1:0] in_layers,
    input wire [MAX_LAYERS*MAX_LAYERS*2*`MQR_GRAM_W-1:0] in_s,
    input wire [MAX_LAYERS*2*`MQR_GRAM_W-1:0] in_w,
    input wire [MAX_LAYERS*MAX_LAYERS*2*`MQR_GRAM_W-1:0] in_b,
    input wire [`MQR_EQ_RECIP_W-1:0] in_recip,
    input wire [`MQR_SOLVE_KD_W-1:0] in_kd,
    input wire [`MQR_GRAM_W+`MQR_EQ_RECIP_W+`MQR_SOLVE_KD_W:0] in_l_guest,
    output wire [`MQR_GRAM_W+`MQR_EQ_RECIP_W+`MQR_SOLVE_KD_W:0] out_l_guest,
    input wire [`MQR_GRAM_W-1:0] in_l_word,
    output wire [`MQR_GRAM_W-1:0] out_l_word,
    output wire [MAX_LAYERS*MAX_LAYERS*2*`MQR_GRAM_W-1:0] out_s,
    output wire [MAX_LAYERS*2*`MQR_GRAM_W-1:0] out_w,
    output wire [MAX_LAYERS*MAX_LAYERS*2*`MQR_GRAM_W-1:0] out_b
);

  `include "mqr_eq_solve_sched.vh"

  localparam integer GW = `MQR_GRAM_W;
  localparam integer CW = 2 * GW;
  localparam integer RW = `MQR_EQ_RECIP_W;
  localparam integer KD_W = `MQR_SOLVE_KD_W;
  localparam integer LW = `MQR_LAYER_W;
  localparam integer FRAC = `MQR_EQ_SOLVE_FRAC;
  localparam integer MAT_W = MAX_LAYERS * MAX_LAYERS * CW;
  localparam integer VEC_W = MAX_LAYERS * CW;
  localparam integer PL = SCHED_PIVOT_LAT;
  localparam integer L_PROD_W = GW + RW + 1;
  localparam integer T_W = 2 * GW + 1 - FRAC;
  localparam integer SUM_W = 2 * GW + 1;

  localparam integer NL = 2 * (MAX_LAYERS - 1 - COL);
  localparam integer NOP = col_ops(MAX_LAYERS, COL);
  localparam integer NDU = col_units(MAX_LAYERS, COL);
  localparam integer NC = col_cycles(MAX_LAYERS, COL);
  localparam integer U0 = col_dot_start(MAX_LAYERS, COL);
  localparam integer T_OUT = col_latency(MAX_LAYERS, COL) - 1;
  localparam integer L_FIRST = col_l_time(MAX_LAYERS, COL, COL + 1, 0);
  localparam integer L_LAST = col_l_offset(MAX_LAYERS, COL, NL - 1);
  localparam integer L_HOST = col_l_host(MAX_LAYERS, COL);
  localparam integer L_GUEST = col_l_guest(MAX_LAYERS, COL);
  localparam integer L_OPND_W = GW + RW + KD_W;
  localparam integer S_DEPTH = (PL + L_LAST > U0 + NC - 1) ? PL + L_LAST : U0 + NC - 1;
  localparam integer L_DEPTH = T_OUT - L_FIRST;
  localparam integer PIVOT_DEPTH = (L_LAST > 1) ? L_LAST : 1;
  localparam integer RES_DEPTH = (NC > 2) ? NC - 1 : 1;
  localparam integer OPND_W = 5 * GW + 1;

  function automatic [GW-1:0] sat_gram;
    input signed [T_W:0] value;
    begin
      if (value > $signed({{(T_W - GW + 2) {1'b0}}, {(GW - 1) {1'b1}}})) begin
        sat_gram = {1'b0, {(GW - 1) {1'b1}}};
      end else if (value < $signed({{(T_W - GW + 2) {1'b1}}, {(GW - 1) {1'b0}}})) begin
        sat_gram = {1'b1, {(GW - 1) {1'b0}}};
      end else begin
        sat_gram = value[GW-1:0];
      end
    end
  endfunction

  // l = sat((p >>> kd + 1) >>> 1), the same as (p + 2^kd) >>> (kd + 1)
  function automatic [GW-1:0] round_l;
    input signed [L_PROD_W-1:0] product;
    input [KD_W-1:0] kd;
    reg signed [L_PROD_W:0] halved;
    begin
      halved = (($signed({product[L_PROD_W-1], product}) >>> kd) + 1) >>> 1;
      if (halved > $signed({{(L_PROD_W - GW + 2) {1'b0}}, {(GW - 1) {1'b1}}})) begin
        round_l = {1'b0, {(GW - 1) {1'b1}}};
      end else if (halved < $signed({{(L_PROD_W - GW + 2) {1'b1}}, {(GW - 1) {1'b0}}})) begin
        round_l = {1'b1, {(GW - 1) {1'b0}}};
      end else begin
        round_l = halved[GW-1:0];
      end
    end
  endfunction

  // dot product that writes a given entry
  function automatic integer op_index;
    input [1:0] target;
    input [1:0] kind;
    input integer row;
    input integer k;
    integer e;
    reg [7:0] info;
    begin
      op_index = -1;
      for (e = 0; e < NOP; e = e + 1) begin
        info = col_op(MAX_LAYERS, COL, e);
        if (info[7:6] == target && info[5:4] == kind && {30'd0, info[3:2]} == row &&
            {30'd0, info[1:0]} == k) begin
          op_index = e;
        end
      end
    end
  endfunction

  // re timing and layer count
  reg [T_OUT:1] valid_pipe_reg;
  wire [T_OUT:0] valid_at = {valid_pipe_reg, in_valid};
  wire [(T_OUT+1)*LW-1:0] layers_at;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= {T_OUT{1'b0}};
    end else begin
      valid_pipe_reg <= valid_at[T_OUT-1:0];
    end
  end

  mqr_eq_solve_taps #(
      .W    (LW),
      .DEPTH(T_OUT)
  ) u_layers_taps (
      .clk (clk),
      .in  (in_layers),
      .taps(layers_at)
  );

  // operands by age
  wire [(S_DEPTH+1)*MAT_W-1:0] s_at;
  wire [(T_OUT+1)*VEC_W-1:0] w_at;
  wire [(T_OUT+1)*MAT_W-1:0] b_at;
  wire [(PIVOT_DEPTH+1)*(RW+KD_W)-1:0] pivot_at;

  mqr_eq_solve_taps #(
      .W    (MAT_W),
      .DEPTH(S_DEPTH)
  ) u_s_taps (
      .clk (clk),
      .in  (in_s),
      .taps(s_at)
  );

  mqr_eq_solve_taps #(
      .W    (VEC_W),
      .DEPTH(T_OUT)
  ) u_w_taps (
      .clk (clk),
      .in  (in_w),
      .taps(w_at)
  );

  mqr_eq_solve_taps #(
      .W    (MAT_W),
      .DEPTH(T_OUT)
  ) u_b_taps (
      .clk (clk),
      .in  (in_b),
      .taps(b_at)
  );

  mqr_eq_solve_taps #(
      .W    (RW + KD_W),
      .DEPTH(PIVOT_DEPTH)
  ) u_pivot_taps (
      .clk (clk),
      .in  ({in_kd, in_recip}),
      .taps(pivot_at)
  );

  genvar e;
  genvar d;
  genvar c;
  genvar i;
  genvar k;

  // column of l, one component per cycle
  wire [NL*(GW+RW+KD_W)-1:0] l_slots;
  wire [NL-1:0] l_busy;

  generate
    for (e = 0; e < NL; e = e + 1) begin : g_l_op
      localparam integer ROW = COL + 1 + e / 2;
      localparam integer OFFSET = col_l_offset(MAX_LAYERS, COL, e);
      localparam integer AGE = PL + OFFSET;
      wire active = valid_at[AGE] && (ROW <= layers_at[AGE*LW+:LW]);
      wire [GW-1:0] entry = s_at[AGE*MAT_W+(ROW*MAX_LAYERS+COL)*CW+(e%2)*GW+:GW];
      wire [RW+KD_W-1:0] pivot = pivot_at[OFFSET*(RW+KD_W)+:RW+KD_W];

      assign l_busy[e] = active;

      assign l_slots[e*(GW+RW+KD_W)+:GW+RW+KD_W] = active ? {pivot, entry} : {(GW + RW + KD_W) {1'b0}};
    end
  endgenerate

  reg [GW+RW+KD_W-1:0] l_pick;
  integer n;

  always @* begin
    l_pick = {(GW + RW + KD_W) {1'b0}};
    for (n = 0; n < NL; n = n + 1) begin
      l_pick = l_pick | l_slots[n*(GW+RW+KD_W)+:GW+RW+KD_W];
    end
  end

  // a guest column hands its components to the host's multiplier, on
  // cycles of the grid that the host leaves free
  wire l_guest_busy = (L_HOST != 0) ? in_l_guest[L_OPND_W] : 1'b0;
  wire [L_OPND_W-1:0] l_guest_pick = (L_HOST != 0) ? in_l_guest[L_OPND_W-1:0] : {L_OPND_W{1'b0}};

  assign out_l_guest = (L_GUEST != 0) ? {|l_busy, l_pick} : {(L_OPND_W + 1) {1'b0}};

  wire [GW-1:0] l_word;

  generate
    if (L_GUEST == 0) begin : g_l_unit
      reg [GW-1:0] l_entry_reg;
      reg [RW-1:0] l_recip_reg;
      reg [KD_W-1:0] l_kd_reg;
      wire [KD_W-1:0] kd_at_round;
      wire signed [L_PROD_W-1:0] l_prod;
      reg [GW-1:0] l_reg;

      always @(posedge clk) begin
        {l_kd_reg, l_recip_reg, l_entry_reg} <= l_pick | l_guest_pick;
      end

      mqr_eq_solve_mul #(
          .A_W(GW),
          .B_W(RW + 1)
      ) u_l_mul (
          .clk(clk),
          .a  (l_entry_reg),
          .b  ({1'b0, l_recip_reg}),
          .p  (l_prod)
      );

      mqr_eq_solve_delay #(
          .W    (KD_W),
          .DEPTH(SCHED_MUL_LAT)
      ) u_kd_round (
          .clk(clk),
          .in (l_kd_reg),
          .out(kd_at_round)
      );

      always @(posedge clk) begin
        l_reg <= round_l(l_prod, kd_at_round);
      end

      assign l_word = l_reg;
    end else begin : g_l_remote
      assign l_word = in_l_word;
    end
  endgenerate

  wire [(L_DEPTH+1)*GW-1:0] l_at;

  assign out_l_word = l_word;

  mqr_eq_solve_taps #(
      .W    (GW),
      .DEPTH(L_DEPTH)
  ) u_l_taps (
      .clk (clk),
      .in  (l_word),
      .taps(l_at)
  );

  // dot products of the trailing update, forward substitution and inverse
  // factor, one unit per NDU of them in a cycle
  wire [NDU*(NC)*GW-1:0] results;
  wire [NDU*NC-1:0] dot_busy;

  generate
    for (d = 0; d < NDU; d = d + 1) begin : g_unit
      wire [NC*OPND_W-1:0] slots;

      for (c = 0; c < NC; c = c + 1) begin : g_slot
        localparam integer E = c * NDU + d;
        if (E < NOP) begin : g_op
          localparam [7:0] INFO = col_op(MAX_LAYERS, COL, E);
          localparam [1:0] TARGET = INFO[7:6];
          localparam [1:0] KIND = INFO[5:4];
          localparam integer ROW = {30'd0, INFO[3:2]};
          localparam integer K = {30'd0, INFO[1:0]};
          localparam integer AGE = U0 + c;
          localparam integer L_I_AGE = AGE - col_l_time(MAX_LAYERS, COL, ROW, 0);
          localparam integer L_Q_AGE = AGE - col_l_time(MAX_LAYERS, COL, ROW, 1);
          localparam integer PART = (KIND == OP_TRAIL_Q || KIND == OP_MUL_Q) ? 1 : 0;

          wire active = valid_at[AGE] && (ROW <= layers_at[AGE*LW+:LW]);
          wire [GW-1:0] l_i = l_at[L_I_AGE*GW+:GW];
          wire [GW-1:0] l_q = l_at[L_Q_AGE*GW+:GW];
          wire [CW-1:0] other;
          wire [GW-1:0] entry;

          if (TARGET == TARGET_S) begin : g_trail
            assign other = s_at[AGE*MAT_W+(K*MAX_LAYERS+COL)*CW+:CW];
            assign entry = s_at[AGE*MAT_W+(ROW*MAX_LAYERS+K)*CW+PART*GW+:GW];
          end else if (TARGET == TARGET_W) begin : g_forward
            assign other = w_at[AGE*VEC_W+COL*CW+:CW];
            assign entry = w_at[AGE*VEC_W+ROW*CW+PART*GW+:GW];
          end else begin : g_inverse
            assign other = b_at[AGE*MAT_W+(COL*MAX_LAYERS+K)*CW+:CW];
            assign entry = b_at[AGE*MAT_W+(ROW*MAX_LAYERS+K)*CW+PART*GW+:GW];
          end

          wire [GW-1:0] other_i = other[0+:GW];
          wire [GW-1:0] other_q = other[GW+:GW];
          wire [OPND_W-1:0] operands;

          if (KIND == OP_TRAIL_I) begin : g_trail_i
            assign operands = {entry, 1'b0, other_q, l_q, other_i, l_i};
          end else if (KIND == OP_TRAIL_Q) begin : g_trail_q
            assign operands = {entry, 1'b1, other_q, l_i, other_i, l_q};
          end else if (KIND == OP_MUL_I) begin : g_mul_i
            assign operands = {entry, 1'b1, other_q, l_q, other_i, l_i};
          end else begin : g_mul_q
            assign operands = {entry, 1'b0, other_i, l_q, other_q, l_i};
          end

          assign slots[c*OPND_W+:OPND_W] = active ? operands : {OPND_W{1'b0}};
          assign dot_busy[d*NC+c] = active;
        end else begin : g_idle
          assign slots[c*OPND_W+:OPND_W] = {OPND_W{1'b0}};
          assign dot_busy[d*NC+c] = 1'b0;
        end
      end

      reg [OPND_W-1:0] pick;
      integer m;

      always @* begin
        pick = {OPND_W{1'b0}};
        for (m = 0; m < NC; m = m + 1) begin
          pick = pick | slots[m*OPND_W+:OPND_W];
        end
      end

      // operands: x1, y1, x2, y2, minus, then the entry to subtract from
      reg signed [GW-1:0] x1_reg;
      reg signed [GW-1:0] y1_reg;
      reg signed [GW-1:0] x2_reg;
      reg signed [GW-1:0] y2_reg;
      reg minus_reg;
      reg [GW-1:0] entry_reg;

      always @(posedge clk) begin
        {entry_reg, minus_reg, y2_reg, x2_reg, y1_reg, x1_reg} <= pick;
      end

      wire signed [SUM_W-1:0] sum;
      wire [GW-1:0] entry_at_sum;

      mqr_eq_solve_dot #(
          .A_W  (GW),
          .B_W  (GW),
          .ROUND(FRAC)
      ) u_dot (
          .clk  (clk),
          .x1   (x1_reg),
          .y1   (y1_reg),
          .x2   (x2_reg),
          .y2   (y2_reg),
          .minus(minus_reg),
          .round(1'b1),
          .s    (sum)
      );

      mqr_eq_solve_delay #(
          .W    (GW),
          .DEPTH(SCHED_MUL_LAT + SCHED_ADD_LAT)
      ) u_entry_wait (
          .clk(clk),
          .in (entry_reg),
          .out(entry_at_sum)
      );

      wire signed [T_W:0] diff = $signed(
          {{(T_W - GW + 1) {entry_at_sum[GW-1]}}, entry_at_sum}
      ) - $signed(
          {sum[SUM_W-1], sum[SUM_W-1:FRAC]}
      );

      reg [GW-1:0] result_reg;

      always @(posedge clk) begin
        result_reg <= sat_gram(diff);
      end

      wire [(RES_DEPTH+1)*GW-1:0] result_at;

      mqr_eq_solve_taps #(
          .W    (GW),
          .DEPTH(RES_DEPTH)
      ) u_result_taps (
          .clk (clk),
          .in  (result_reg),
          .taps(result_at)
      );

      assign results[d*NC*GW+:NC*GW] = result_at[NC*GW-1:0];
    end
  endgenerate

  // the column leaves as whole words; result of cycle c of a unit is NC-1-c
  // cycles old at T_OUT
  wire [LW-1:0] layers_at_out = layers_at[T_OUT*LW+:LW];
  wire [VEC_W-1:0] w_at_out = w_at[T_OUT*VEC_W+:VEC_W];
  wire [MAT_W-1:0] b_at_out = b_at[T_OUT*MAT_W+:MAT_W];
  wire [MAT_W-1:0] s_next;
  wire [VEC_W-1:0] w_next;
  wire [MAT_W-1:0] b_next;

  generate
    for (i = 0; i < MAX_LAYERS; i = i + 1) begin : g_row
      wire keep;

      if (i == 0) begin : g_first
        assign keep = 1'b1;
      end else begin : g_later
        assign keep = (i <= layers_at_out);
      end

      if (i <= COL) begin : g_done
        assign w_next[i*CW+:CW] = w_at_out[i*CW+:CW];
        assign b_next[i*MAX_LAYERS*CW+:MAX_LAYERS*CW] = b_at_out[i*MAX_LAYERS*CW+:MAX_LAYERS*CW];
        assign s_next[i*MAX_LAYERS*CW+:MAX_LAYERS*CW] = {(MAX_LAYERS * CW) {1'b0}};
      end else begin : g_update
        localparam integer W_I = op_index(TARGET_W, OP_MUL_I, i, 0);
        localparam integer W_Q = op_index(TARGET_W, OP_MUL_Q, i, 0);

        assign w_next[i*CW+:CW] = keep ? {
          results[((W_Q%NDU)*NC+NC-1-W_Q/NDU)*GW+:GW],
          results[((W_I%NDU)*NC+NC-1-W_I/NDU)*GW+:GW]
        } : {CW{1'b0}};

        for (k = 0; k < MAX_LAYERS; k = k + 1) begin : g_entry
          if (k > COL && k <= i) begin : g_trail
            localparam integer S_I = op_index(TARGET_S, OP_TRAIL_I, i, k);
            localparam integer S_Q = (k == i) ? S_I : op_index(TARGET_S, OP_TRAIL_Q, i, k);
            wire [GW-1:0] s_i = results[((S_I%NDU)*NC+NC-1-S_I/NDU)*GW+:GW];
            wire [GW-1:0] s_q = (k == i) ? {GW{1'b0}} : results[((S_Q%NDU)*NC+NC-1-S_Q/NDU)*GW+:GW];

            assign s_next[(i*MAX_LAYERS+k)*CW+:CW] = keep ? {s_q, s_i} : {CW{1'b0}};
          end else begin : g_clear
            assign s_next[(i*MAX_LAYERS+k)*CW+:CW] = {CW{1'b0}};
          end

          if (k < COL) begin : g_old
            localparam integer B_I = op_index(TARGET_B, OP_MUL_I, i, k);
            localparam integer B_Q = op_index(TARGET_B, OP_MUL_Q, i, k);

            assign b_next[(i*MAX_LAYERS+k)*CW+:CW] = keep ? {
              results[((B_Q%NDU)*NC+NC-1-B_Q/NDU)*GW+:GW],
              results[((B_I%NDU)*NC+NC-1-B_I/NDU)*GW+:GW]
            } : {CW{1'b0}};
          end else if (k == COL) begin : g_new
            // b_jj is one, so the entry is -l
            localparam integer AGE_I = T_OUT - col_l_time(MAX_LAYERS, COL, i, 0);
            localparam integer AGE_Q = T_OUT - col_l_time(MAX_LAYERS, COL, i, 1);
            wire [GW-1:0] l_i = l_at[AGE_I*GW+:GW];
            wire [GW-1:0] l_q = l_at[AGE_Q*GW+:GW];
            wire signed [T_W:0] neg_i = -$signed({{(T_W - GW + 1) {l_i[GW-1]}}, l_i});
            wire signed [T_W:0] neg_q = -$signed({{(T_W - GW + 1) {l_q[GW-1]}}, l_q});

            assign b_next[(i*MAX_LAYERS+k)*CW+:CW] = keep ? {sat_gram(neg_q), sat_gram(neg_i)} :
                {CW{1'b0}};
          end else begin : g_keep
            assign b_next[(i*MAX_LAYERS+k)*CW+:CW] = b_at_out[(i*MAX_LAYERS+k)*CW+:CW];
          end
        end
      end
    end
  endgenerate

  reg [MAT_W-1:0] s_reg;
  reg [VEC_W-1:0] w_reg;
  reg [MAT_W-1:0] b_reg;

  always @(posedge clk) begin
    s_reg <= s_next;
    w_reg <= w_next;
    b_reg <= b_next;
  end

  assign out_s = s_reg;
  assign out_w = w_reg;
  assign out_b = b_reg;

endmodule
