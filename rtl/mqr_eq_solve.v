`include "mqr_defs.vh"
`include "mqr_eq_defs.vh"

module mqr_eq_solve #(
    parameter integer MAX_LAYERS = 4,
    parameter integer SIDE_W = 1
) (
    input wire clk,
    input wire rst_n,

    input wire s_valid,
    input wire [`MQR_LAYER_W-1:0] s_layers,
    input wire [MAX_LAYERS*`MQR_GRAM_W-1:0] s_a_diag,
    input wire [((MAX_LAYERS*(MAX_LAYERS-1))/2)*2*`MQR_GRAM_W-1:0] s_a_off,
    input wire signed [`MQR_GRAM_EXP_W-1:0] s_a_exp,
    input wire [MAX_LAYERS*2*`MQR_GRAM_W-1:0] s_z,
    input wire signed [`MQR_GRAM_EXP_W-1:0] s_z_exp,
    input wire [`MQR_SIGMA_MANT_W-1:0] s_sigma_mant,
    input wire signed [`MQR_GRAM_EXP_W-1:0] s_sigma_exp,
    input wire [SIDE_W-1:0] s_side,

    output wire m_valid,
    output wire [`MQR_LAYER_W-1:0] m_layers,
    output wire [MAX_LAYERS*2*`MQR_EQ_W-1:0] m_x,
    output wire [MAX_LAYERS*`MQR_SINR_W-1:0] m_sinr,
    output wire [SIDE_W-1:0] m_side
);

  `include "mqr_eq_solve_sched.vh"

  localparam integer GW = `MQR_GRAM_W;
  localparam integer CW = 2 * GW;
  localparam integer RW = `MQR_EQ_RECIP_W;
  localparam integer KD_W = `MQR_SOLVE_KD_W;
  localparam integer EW = `MQR_GRAM_EXP_W;
  localparam integer MW = `MQR_SIGMA_MANT_W;
  localparam integer LW = `MQR_LAYER_W;
  localparam integer FRAC = `MQR_EQ_SOLVE_FRAC;
  localparam integer QF = `MQR_SOLVE_Q_FRAC;
  localparam integer NW = `MQR_SOLVE_N_W;
  localparam integer EQ_W = `MQR_EQ_W;
  localparam integer SINR_W = `MQR_SINR_W;
  localparam integer NOFF = MAX_LAYERS * (MAX_LAYERS - 1) / 2;
  localparam integer MAT_W = MAX_LAYERS * MAX_LAYERS * CW;
  localparam integer VEC_W = MAX_LAYERS * CW;
  localparam integer PL = SCHED_PIVOT_LAT;
  localparam integer PIVOT_W = RW + KD_W;

  // an re of one or two layers waits four cycles more in the large build,
  // so that it never starts inside the window of a wider re before it
  localparam integer WINDOW = sched_window(MAX_LAYERS);
  localparam integer NARROW_WAIT = WINDOW - 4;
  localparam integer WAIT_MAX = 1 + NARROW_WAIT + 3;

  // core stages, counted from the core input registers
  localparam integer LAST_COL = col_start(MAX_LAYERS, MAX_LAYERS - 1);
  localparam integer SUBST_START = LAST_COL + PL;
  localparam integer SCALE_START = SUBST_START + subst_latency(MAX_LAYERS);
  localparam integer WORD_TIME = SCALE_START + SCHED_SCALE_LAT + MAX_LAYERS - 1;
  localparam integer CORE_LAT = WORD_TIME + 1;
  localparam integer LATENCY = WAIT_MAX + 1 + CORE_LAT;
  // fifo depths are powers of two, so that no read can pass the array's end
  localparam integer IN_FLIGHT = sched_pow2(LATENCY / 4 + 2);
  localparam integer META_FLIGHT = sched_pow2((WAIT_MAX + 1 + SUBST_START) / 4 + 2);
  localparam integer SIDE_FIFO_W = LW + SIDE_W;
  localparam integer SIDE_CHUNK_W = 4096 / IN_FLIGHT;
  localparam integer SIDE_CHUNKS = (SIDE_FIFO_W + SIDE_CHUNK_W - 1) / SIDE_CHUNK_W;

  localparam integer IN_W = LW + MAX_LAYERS * GW + NOFF * CW + MAX_LAYERS * CW;
  localparam integer META_W = MW + 3 * EW;

  genvar i;
  genvar k;
  genvar j;

  // grid of core starts, one every four cycles
  reg [1:0] phase_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= 2'd0;
    end else begin
      phase_reg <= phase_reg + 2'd1;
    end
  end

  // two input entries, since an re can arrive while the one before it waits
  // for its start
  reg [IN_W-1:0] entry_reg[0:1];
  reg [1:0] entry_valid_reg;
  reg [2:0] entry_age_reg[0:1];
  reg write_ptr_reg;
  reg read_ptr_reg;

  wire [IN_W-1:0] in_word = {s_z, s_a_off, s_a_diag, s_layers};
  wire [LW-1:0] head_layers = entry_reg[read_ptr_reg][LW-1:0];
  wire [2:0] head_wait = (NARROW_WAIT > 0 && !head_layers[LW-1]) ? 3'd5 : 3'd1;
  wire start = entry_valid_reg[read_ptr_reg] && (entry_age_reg[read_ptr_reg] >= head_wait) &&
      (phase_reg == 2'd0);

  always @(posedge clk) begin
    if (s_valid) begin
      entry_reg[write_ptr_reg] <= in_word;
    end
  end

  integer e;

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_reg <= 2'b00;
      write_ptr_reg <= 1'b0;
      read_ptr_reg <= 1'b0;
      entry_age_reg[0] <= 3'd0;
      entry_age_reg[1] <= 3'd0;
    end else begin
      for (e = 0; e < 2; e = e + 1) begin
        if (s_valid && (write_ptr_reg == e[0])) begin
          entry_valid_reg[e] <= 1'b1;
          entry_age_reg[e]   <= 3'd1;
        end else if (start && (read_ptr_reg == e[0])) begin
          entry_valid_reg[e] <= 1'b0;
        end else if (entry_valid_reg[e] && (entry_age_reg[e] != 3'd7)) begin
          entry_age_reg[e] <= entry_age_reg[e] + 3'd1;
        end
      end
      if (s_valid) begin
        write_ptr_reg <= !write_ptr_reg;
      end
      if (start) begin
        read_ptr_reg <= !read_ptr_reg;
      end
    end
  end

  // core timing and layer count
  reg [CORE_LAT:0] core_valid_reg;
  wire [CORE_LAT:0] core_valid_at = core_valid_reg;
  wire [(SUBST_START+1)*LW-1:0] core_layers_at;

  always @(posedge clk) begin
    if (!rst_n) begin
      core_valid_reg <= {(CORE_LAT + 1) {1'b0}};
    end else begin
      core_valid_reg <= {core_valid_reg[CORE_LAT-1:0], start};
    end
  end

  // fields that the factorization does not use wait in order
  wire [META_W-1:0] meta_at_subst;
  wire meta_in_ready;
  wire meta_out_valid;
  wire [$clog2(META_FLIGHT+1)-1:0] meta_level;

  mqr_fifo #(
      .DEPTH(META_FLIGHT),
      .WIDTH(META_W)
  ) u_meta_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (1'b0),
      .s_valid(s_valid),
      .s_ready(meta_in_ready),
      .s_data ({s_sigma_mant, s_sigma_exp, s_a_exp, s_z_exp}),
      .m_valid(meta_out_valid),
      .m_ready(core_valid_at[SUBST_START]),
      .m_data (meta_at_subst),
      .level  (meta_level)
  );

  // sideband and layer count, in arrays of at most 4096 bits
  wire [SIDE_CHUNKS-1:0] side_chunk_ready;
  wire [SIDE_CHUNKS-1:0] side_chunk_valid;
  wire [SIDE_CHUNKS*SIDE_CHUNK_W-1:0] side_in_word = {
    {(SIDE_CHUNKS * SIDE_CHUNK_W - SIDE_FIFO_W) {1'b0}}, s_layers, s_side
  };
  wire [SIDE_CHUNKS*SIDE_CHUNK_W-1:0] side_out_word;
  wire side_in_ready = side_chunk_ready[0];
  wire side_out_valid = side_chunk_valid[0];

  generate
    for (j = 0; j < SIDE_CHUNKS; j = j + 1) begin : g_side_chunk
      wire [$clog2(IN_FLIGHT+1)-1:0] level;

      mqr_fifo #(
          .DEPTH(IN_FLIGHT),
          .WIDTH(SIDE_CHUNK_W)
      ) u_side_fifo (
          .clk    (clk),
          .rst_n  (rst_n),
          .clear  (1'b0),
          .s_valid(s_valid),
          .s_ready(side_chunk_ready[j]),
          .s_data (side_in_word[j*SIDE_CHUNK_W+:SIDE_CHUNK_W]),
          .m_valid(side_chunk_valid[j]),
          .m_ready(m_valid),
          .m_data (side_out_word[j*SIDE_CHUNK_W+:SIDE_CHUNK_W]),
          .level  (level)
      );
    end
  endgenerate

  assign {m_layers, m_side} = side_out_word[SIDE_FIFO_W-1:0];

  // core input: full matrix, inactive layers cleared
  wire [IN_W-1:0] head = entry_reg[read_ptr_reg];
  wire [MAX_LAYERS*GW-1:0] head_diag = head[LW+:MAX_LAYERS*GW];
  wire [NOFF*CW-1:0] head_off = head[LW+MAX_LAYERS*GW+:NOFF*CW];
  wire [MAX_LAYERS*CW-1:0] head_z = head[LW+MAX_LAYERS*GW+NOFF*CW+:MAX_LAYERS*CW];
  wire [LW:0] head_count = {1'b0, head_layers} + {{LW{1'b0}}, 1'b1};

  reg [MAT_W-1:0] s_in_reg;
  reg [VEC_W-1:0] w_in_reg;
  reg [LW-1:0] layers_in_reg;
  wire [MAT_W-1:0] b_in;

  generate
    for (i = 0; i < MAX_LAYERS; i = i + 1) begin : g_in_row
      always @(posedge clk) begin
        w_in_reg[i*CW+:CW] <= (i < head_count) ? head_z[i*CW+:CW] : {CW{1'b0}};
      end

      for (k = 0; k < MAX_LAYERS; k = k + 1) begin : g_in_col
        if (k == i) begin : g_diag
          always @(posedge clk) begin
            s_in_reg[(i*MAX_LAYERS+k)*CW+:CW] <= (i < head_count) ?
                {{GW{1'b0}}, head_diag[i*GW+:GW]} : {CW{1'b0}};
          end

          assign b_in[(i*MAX_LAYERS+k)*CW+:CW] = {
            {GW{1'b0}}, {(GW - FRAC - 1) {1'b0}}, 1'b1, {FRAC{1'b0}}
          };
        end else if (k < i) begin : g_lower
          always @(posedge clk) begin
            s_in_reg[(i*MAX_LAYERS+k)*CW+:CW] <= (i < head_count) ?
                head_off[((i*(i-1))/2+k)*CW+:CW] : {CW{1'b0}};
          end

          assign b_in[(i*MAX_LAYERS+k)*CW+:CW] = {CW{1'b0}};
        end else begin : g_upper
          always @(posedge clk) begin
            s_in_reg[(i*MAX_LAYERS+k)*CW+:CW] <= {CW{1'b0}};
          end

          assign b_in[(i*MAX_LAYERS+k)*CW+:CW] = {CW{1'b0}};
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    layers_in_reg <= head_layers;
  end

  mqr_eq_solve_taps #(
      .W    (LW),
      .DEPTH(SUBST_START)
  ) u_layers_taps (
      .clk (clk),
      .in  (layers_in_reg),
      .taps(core_layers_at)
  );

  // columns, and one pivot unit for all of them: column j starts at a time
  // of j modulo 4 on the grid, so no two pivots meet
  wire [MAT_W-1:0] col_s[0:MAX_LAYERS-1];
  wire [VEC_W-1:0] col_w[0:MAX_LAYERS-1];
  wire [MAT_W-1:0] col_b[0:MAX_LAYERS-1];
  wire [GW+PIVOT_W:0] l_guest_link[0:MAX_LAYERS];
  wire [GW-1:0] l_word_link[0:MAX_LAYERS];
  wire [MAX_LAYERS*GW-1:0] pivot_slots;
  wire [MAX_LAYERS-1:0] pivot_busy;
  wire [RW-1:0] pivot_recip;
  wire [KD_W-1:0] pivot_kd;

  assign col_s[0] = s_in_reg;
  assign l_guest_link[MAX_LAYERS-1] = {(GW + PIVOT_W + 1) {1'b0}};
  assign l_guest_link[MAX_LAYERS] = {(GW + PIVOT_W + 1) {1'b0}};
  assign l_word_link[MAX_LAYERS-1] = {GW{1'b0}};
  assign l_word_link[MAX_LAYERS] = {GW{1'b0}};
  assign col_w[0] = w_in_reg;
  assign col_b[0] = b_in;

  generate
    for (j = 0; j < MAX_LAYERS; j = j + 1) begin : g_pivot_slot
      localparam integer AT = col_start(MAX_LAYERS, j);
      assign pivot_slots[j*GW+:GW] = core_valid_at[AT] ?
          col_s[j][(j*MAX_LAYERS+j)*CW+:GW] : {GW{1'b0}};
      assign pivot_busy[j] = core_valid_at[AT];
    end

    for (j = 0; j < MAX_LAYERS - 1; j = j + 1) begin : g_col
      localparam integer AT = col_start(MAX_LAYERS, j);
      wire [GW-1:0] l_word_before;

      if (j > 0) begin : g_before
        assign l_word_before = l_word_link[j-1];
      end else begin : g_first
        assign l_word_before = {GW{1'b0}};
      end

      mqr_eq_solve_col #(
          .MAX_LAYERS(MAX_LAYERS),
          .COL       (j)
      ) u_col (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (core_valid_at[AT]),
          .in_layers(core_layers_at[AT*LW+:LW]),
          .in_s     (col_s[j]),
          .in_w     (col_w[j]),
          .in_b     (col_b[j]),
          .in_recip (pivot_recip),
          .in_kd      (pivot_kd),
          .in_l_guest (l_guest_link[j+1]),
          .out_l_guest(l_guest_link[j]),
          .in_l_word  (l_word_before),
          .out_l_word (l_word_link[j]),
          .out_s    (col_s[j+1]),
          .out_w    (col_w[j+1]),
          .out_b    (col_b[j+1])
      );
    end
  endgenerate

  reg [GW-1:0] pivot_pick;
  integer n;

  always @* begin
    pivot_pick = {GW{1'b0}};
    for (n = 0; n < MAX_LAYERS; n = n + 1) begin
      pivot_pick = pivot_pick | pivot_slots[n*GW+:GW];
    end
  end

  mqr_eq_solve_pivot u_pivot (
      .clk  (clk),
      .diag (pivot_pick),
      .recip(pivot_recip),
      .kd   (pivot_kd)
  );

  // every pivot again at the substitution
  wire [(LAST_COL+1)*PIVOT_W-1:0] pivot_at;
  wire [MAX_LAYERS*RW-1:0] recip_at_subst;
  wire [MAX_LAYERS*KD_W-1:0] kd_at_subst;

  mqr_eq_solve_taps #(
      .W    (PIVOT_W),
      .DEPTH(LAST_COL)
  ) u_pivot_taps (
      .clk (clk),
      .in  ({pivot_kd, pivot_recip}),
      .taps(pivot_at)
  );

  generate
    for (j = 0; j < MAX_LAYERS; j = j + 1) begin : g_pivot_subst
      localparam integer AGE = LAST_COL - col_start(MAX_LAYERS, j);
      assign {kd_at_subst[j*KD_W+:KD_W], recip_at_subst[j*RW+:RW]} = pivot_at[AGE*PIVOT_W+:PIVOT_W];
    end
  endgenerate

  // substitution, one layer per cycle at its output
  wire [VEC_W-1:0] u_at_subst;
  wire [MAT_W-1:0] m_at_subst;

  mqr_eq_solve_delay #(
      .W    (VEC_W + MAT_W),
      .DEPTH(PL)
  ) u_factor_wait (
      .clk(clk),
      .in ({col_w[MAX_LAYERS-1], col_b[MAX_LAYERS-1]}),
      .out({u_at_subst, m_at_subst})
  );

  wire [LW-1:0] q_layer;
  wire [QF+9:0] q_stream;
  wire [LW:0] q_count;
  wire [KD_W-1:0] q_kmin;
  wire signed [EW-1:0] q_a_exp;
  wire signed [EW-1:0] q_z_exp;
  wire [2*NW-1:0] n_stream;

  mqr_eq_solve_subst #(
      .MAX_LAYERS(MAX_LAYERS)
  ) u_subst (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (core_valid_at[SUBST_START]),
      .in_u         (u_at_subst),
      .in_m         (m_at_subst),
      .in_recip     (recip_at_subst),
      .in_kd        (kd_at_subst),
      .in_layers    (core_layers_at[SUBST_START*LW+:LW]),
      .in_sigma_mant(meta_at_subst[META_W-1-:MW]),
      .in_sigma_exp (meta_at_subst[2*EW+:EW]),
      .in_a_exp     (meta_at_subst[EW+:EW]),
      .in_z_exp     (meta_at_subst[0+:EW]),
      .out_layer    (q_layer),
      .out_q        (q_stream),
      .out_count    (q_count),
      .out_kmin     (q_kmin),
      .out_a_exp    (q_a_exp),
      .out_z_exp    (q_z_exp),
      .out_n        (n_stream)
  );

  wire [2*EQ_W-1:0] x_stream;
  wire [SINR_W-1:0] sinr_stream;

  mqr_eq_solve_scale u_scale (
      .clk     (clk),
      .in_layer(q_layer),
      .in_q    (q_stream),
      .in_count(q_count),
      .in_kmin (q_kmin),
      .in_a_exp(q_a_exp),
      .in_z_exp(q_z_exp),
      .in_n    (n_stream),
      .out_x   (x_stream),
      .out_sinr(sinr_stream)
  );

  // the layers of an re leave the scale on consecutive cycles
  wire [MAX_LAYERS*(2*EQ_W+SINR_W)-1:0] layer_at;

  mqr_eq_solve_taps #(
      .W    (2 * EQ_W + SINR_W),
      .DEPTH(MAX_LAYERS - 1)
  ) u_layer_taps (
      .clk (clk),
      .in  ({sinr_stream, x_stream}),
      .taps(layer_at)
  );

  reg [MAX_LAYERS*2*EQ_W-1:0] x_reg;
  reg [MAX_LAYERS*SINR_W-1:0] sinr_reg;

  generate
    for (j = 0; j < MAX_LAYERS; j = j + 1) begin : g_word
      localparam integer AGE = MAX_LAYERS - 1 - j;

      always @(posedge clk) begin
        if (core_valid_at[WORD_TIME]) begin
          {sinr_reg[j*SINR_W+:SINR_W], x_reg[j*2*EQ_W+:2*EQ_W]} <=
              layer_at[AGE*(2*EQ_W+SINR_W)+:2*EQ_W+SINR_W];
        end
      end
    end
  endgenerate

  // fixed latency: the word waits until LATENCY cycles after its s_valid
  reg [LATENCY-1:0] valid_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= {LATENCY{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[LATENCY-2:0], s_valid};
    end
  end

  assign m_valid = valid_pipe_reg[LATENCY-1];
  assign m_x = x_reg;
  assign m_sinr = sinr_reg;

endmodule
