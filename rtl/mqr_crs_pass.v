`include "mqr_defs.vh"

module mqr_crs_pass #(
    parameter integer NOISE_ACC_W = 62,
    parameter integer ACC_W = 60
) (
    input wire clk,
    input wire rst_n,

    input wire start,
    input wire [6:0] nrb,
    input wire two_ports,
    input wire group0,
    input wire prev_ok,
    output wire busy,

    output wire rd_en,
    output wire [`MQR_CRS_IDX_W-1:0] rd_m,
    input wire [`MQR_EST_RE_W-1:0] rd_even,
    input wire [`MQR_EST_RE_W-1:0] rd_odd,
    input wire [`MQR_EST_RE_W-1:0] rd_prev,

    output wire prev_wr_en,
    output wire [`MQR_CRS_IDX_W-1:0] prev_wr_m,
    output wire [`MQR_EST_RE_W-1:0] prev_wr_data,

    output reg done_reg,
    output wire [NOISE_ACC_W-1:0] noise_acc,
    output wire [ACC_W-1:0] freq_i_acc,
    output wire [ACC_W-1:0] freq_q_acc,
    output wire [ACC_W-1:0] time_i_acc,
    output wire [ACC_W-1:0] time_q_acc,
    output wire [ACC_W-1:0] rsrp_acc,
    output wire [ACC_W-1:0] rssi_acc
);

  localparam integer W = `MQR_EST_W;
  localparam integer D_W = W + 2;
  localparam integer SQ_W = 2 * D_W;
  localparam integer PROD_W = 2 * W;
  localparam integer M_W = `MQR_CRS_IDX_W;

  // read sequencing
  reg issue_busy_reg;
  reg [M_W-1:0] issue_m_reg;
  reg [M_W-1:0] last_m_reg;
  reg two_ports_reg;
  reg group0_reg;
  reg prev_ok_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_busy_reg <= 1'b0;
      issue_m_reg    <= {M_W{1'b0}};
    end else if (start) begin
      issue_busy_reg <= 1'b1;
      issue_m_reg    <= {M_W{1'b0}};
    end else if (issue_busy_reg) begin
      issue_m_reg <= issue_m_reg + {{(M_W - 1) {1'b0}}, 1'b1};
      if (issue_m_reg == last_m_reg) begin
        issue_busy_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      last_m_reg    <= {nrb, 1'b0} - {{(M_W - 1) {1'b0}}, 1'b1};
      two_ports_reg <= two_ports;
      group0_reg    <= group0;
      prev_ok_reg   <= prev_ok;
    end
  end

  assign rd_en = issue_busy_reg;
  assign rd_m  = issue_m_reg;

  // returned estimates and their history
  reg in_valid_reg;
  reg in_last_reg;
  reg [M_W-1:0] in_m_reg;
  reg [`MQR_EST_RE_W-1:0] even_m1_reg;
  reg [`MQR_EST_RE_W-1:0] even_m2_reg;
  reg [`MQR_EST_RE_W-1:0] odd_m1_reg;
  reg [`MQR_EST_RE_W-1:0] odd_m2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
      in_last_reg  <= 1'b0;
    end else begin
      in_valid_reg <= issue_busy_reg;
      in_last_reg  <= issue_busy_reg && (issue_m_reg == last_m_reg);
    end
  end

  always @(posedge clk) begin
    in_m_reg <= issue_m_reg;
    if (in_valid_reg) begin
      even_m1_reg <= rd_even;
      even_m2_reg <= even_m1_reg;
      odd_m1_reg  <= rd_odd;
      odd_m2_reg  <= odd_m1_reg;
    end
  end

  assign prev_wr_en   = in_valid_reg && group0_reg;
  assign prev_wr_m    = in_m_reg;
  assign prev_wr_data = rd_even;

  // second differences and product operands
  function signed [D_W-1:0] second_diff;
    input [W-1:0] older;
    input [W-1:0] middle;
    input [W-1:0] newer;
    begin
      second_diff = {{(D_W - W) {older[W-1]}}, older} - {{(D_W - W - 1) {middle[W-1]}}, middle, 1'b0} +
          {{(D_W - W) {newer[W-1]}}, newer};
    end
  endfunction

  reg a_valid_reg;
  reg a_last_reg;
  reg a_diff_reg;
  reg signed [D_W-1:0] a_d_even_i_reg;
  reg signed [D_W-1:0] a_d_even_q_reg;
  reg signed [D_W-1:0] a_d_odd_i_reg;
  reg signed [D_W-1:0] a_d_odd_q_reg;
  reg signed [W-1:0] a_cur_i_reg;
  reg signed [W-1:0] a_cur_q_reg;
  reg signed [W-1:0] a_prev_i_reg;
  reg signed [W-1:0] a_prev_q_reg;
  reg signed [W-1:0] a_before_i_reg;
  reg signed [W-1:0] a_before_q_reg;
  reg signed [W-1:0] a_odd_i_reg;
  reg signed [W-1:0] a_odd_q_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 1'b0;
      a_last_reg  <= 1'b0;
    end else begin
      a_valid_reg <= in_valid_reg;
      a_last_reg  <= in_last_reg;
    end
  end

  wire signed [D_W-1:0] odd_diff_i = second_diff(odd_m2_reg[0+:W], odd_m1_reg[0+:W], rd_odd[0+:W]);
  wire signed [D_W-1:0] odd_diff_q = second_diff(odd_m2_reg[W+:W], odd_m1_reg[W+:W], rd_odd[W+:W]);

  always @(posedge clk) begin
    a_diff_reg <= (in_m_reg >= 8'd2);
    a_d_even_i_reg <= second_diff(even_m2_reg[0+:W], even_m1_reg[0+:W], rd_even[0+:W]);
    a_d_even_q_reg <= second_diff(even_m2_reg[W+:W], even_m1_reg[W+:W], rd_even[W+:W]);
    a_d_odd_i_reg <= two_ports_reg ? odd_diff_i : {D_W{1'b0}};
    a_d_odd_q_reg <= two_ports_reg ? odd_diff_q : {D_W{1'b0}};
    a_cur_i_reg <= rd_even[0+:W];
    a_cur_q_reg <= rd_even[W+:W];
    a_prev_i_reg <= prev_ok_reg ? rd_prev[0+:W] : {W{1'b0}};
    a_prev_q_reg <= prev_ok_reg ? rd_prev[W+:W] : {W{1'b0}};
    a_before_i_reg <= (in_m_reg >= 8'd1) ? even_m1_reg[0+:W] : {W{1'b0}};
    a_before_q_reg <= (in_m_reg >= 8'd1) ? even_m1_reg[W+:W] : {W{1'b0}};
    a_odd_i_reg <= two_ports_reg ? rd_odd[0+:W] : {W{1'b0}};
    a_odd_q_reg <= two_ports_reg ? rd_odd[W+:W] : {W{1'b0}};
  end

  // products, two stages each
  localparam integer MULT_STAGES = 2;

  reg [MULT_STAGES-1:0] b_valid_reg;
  reg [MULT_STAGES-1:0] b_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= {MULT_STAGES{1'b0}};
      b_last_reg  <= {MULT_STAGES{1'b0}};
    end else begin
      b_valid_reg <= {b_valid_reg[0], a_valid_reg};
      b_last_reg  <= {b_last_reg[0], a_last_reg};
    end
  end

  wire signed [D_W-1:0] diff_gate_even_i = a_diff_reg ? a_d_even_i_reg : {D_W{1'b0}};
  wire signed [D_W-1:0] diff_gate_even_q = a_diff_reg ? a_d_even_q_reg : {D_W{1'b0}};
  wire signed [D_W-1:0] diff_gate_odd_i = a_diff_reg ? a_d_odd_i_reg : {D_W{1'b0}};
  wire signed [D_W-1:0] diff_gate_odd_q = a_diff_reg ? a_d_odd_q_reg : {D_W{1'b0}};

  wire signed [SQ_W-1:0] b_sq_even_i;
  wire signed [SQ_W-1:0] b_sq_even_q;
  wire signed [SQ_W-1:0] b_sq_odd_i;
  wire signed [SQ_W-1:0] b_sq_odd_q;
  wire signed [PROD_W-1:0] b_freq_ii;
  wire signed [PROD_W-1:0] b_freq_qq;
  wire signed [PROD_W-1:0] b_freq_qi;
  wire signed [PROD_W-1:0] b_freq_iq;
  wire signed [PROD_W-1:0] b_time_ii;
  wire signed [PROD_W-1:0] b_time_qq;
  wire signed [PROD_W-1:0] b_time_qi;
  wire signed [PROD_W-1:0] b_time_iq;
  wire signed [PROD_W-1:0] b_pow_even_i;
  wire signed [PROD_W-1:0] b_pow_even_q;
  wire signed [PROD_W-1:0] b_pow_odd_i;
  wire signed [PROD_W-1:0] b_pow_odd_q;

  // squares of the second differences
  wire signed [4*D_W-1:0] diff_operands = {
    diff_gate_odd_q, diff_gate_odd_i, diff_gate_even_q, diff_gate_even_i
  };
  wire signed [4*SQ_W-1:0] diff_squares;

  genvar i;
  generate
    for (i = 0; i < 4; i = i + 1) begin : g_square
      mqr_crs_mult #(
          .A_W    (D_W),
          .B_W    (D_W),
          .PIECE_W((D_W + 2) / 3)
      ) u_mult (
          .clk        (clk),
          .a          (diff_operands[i*D_W+:D_W]),
          .b          (diff_operands[i*D_W+:D_W]),
          .product_reg(diff_squares[i*SQ_W+:SQ_W])
      );
    end
  endgenerate

  assign b_sq_even_i = diff_squares[0*SQ_W+:SQ_W];
  assign b_sq_even_q = diff_squares[1*SQ_W+:SQ_W];
  assign b_sq_odd_i  = diff_squares[2*SQ_W+:SQ_W];
  assign b_sq_odd_q  = diff_squares[3*SQ_W+:SQ_W];

  // products of estimates: {a, b} operand pairs
  localparam integer PRODUCTS = 12;
  wire signed [PRODUCTS*W-1:0] left_operands = {
    a_odd_q_reg,
    a_odd_i_reg,
    a_cur_q_reg,
    a_cur_i_reg,
    a_cur_i_reg,
    a_cur_q_reg,
    a_cur_q_reg,
    a_cur_i_reg,
    a_cur_i_reg,
    a_cur_q_reg,
    a_cur_q_reg,
    a_cur_i_reg
  };
  wire signed [PRODUCTS*W-1:0] right_operands = {
    a_odd_q_reg,
    a_odd_i_reg,
    a_cur_q_reg,
    a_cur_i_reg,
    a_before_q_reg,
    a_before_i_reg,
    a_before_q_reg,
    a_before_i_reg,
    a_prev_q_reg,
    a_prev_i_reg,
    a_prev_q_reg,
    a_prev_i_reg
  };
  wire signed [PRODUCTS*PROD_W-1:0] products;

  generate
    for (i = 0; i < PRODUCTS; i = i + 1) begin : g_product
      mqr_crs_mult #(
          .A_W    (W),
          .B_W    (W),
          .PIECE_W(W / 3)
      ) u_mult (
          .clk        (clk),
          .a          (left_operands[i*W+:W]),
          .b          (right_operands[i*W+:W]),
          .product_reg(products[i*PROD_W+:PROD_W])
      );
    end
  endgenerate

  assign b_freq_ii    = products[0*PROD_W+:PROD_W];
  assign b_freq_qq    = products[1*PROD_W+:PROD_W];
  assign b_freq_qi    = products[2*PROD_W+:PROD_W];
  assign b_freq_iq    = products[3*PROD_W+:PROD_W];
  assign b_time_ii    = products[4*PROD_W+:PROD_W];
  assign b_time_qq    = products[5*PROD_W+:PROD_W];
  assign b_time_qi    = products[6*PROD_W+:PROD_W];
  assign b_time_iq    = products[7*PROD_W+:PROD_W];
  assign b_pow_even_i = products[8*PROD_W+:PROD_W];
  assign b_pow_even_q = products[9*PROD_W+:PROD_W];
  assign b_pow_odd_i  = products[10*PROD_W+:PROD_W];
  assign b_pow_odd_q  = products[11*PROD_W+:PROD_W];

  // pair sums in halves, whose carries join in stage d (stage e for the noise and the rssi)
  localparam integer NOISE_LOW_W = SQ_W / 2;
  localparam integer NOISE_HIGH_W = SQ_W - NOISE_LOW_W;
  localparam integer NOISE_SUM_W = SQ_W + 2;
  localparam integer PAIR_W = PROD_W + 1;
  localparam integer PAIR_LOW_W = PAIR_W / 2;
  localparam integer PAIR_HIGH_W = PAIR_W - PAIR_LOW_W;
  localparam integer RSSI_W = PROD_W + 2;

  // {high half, low half with its carry} of x + y, or of x - y as x + ~y + 1
  function [PAIR_W:0] pair_halves;
    input [PAIR_W-1:0] x;
    input [PAIR_W-1:0] y;
    input subtract;
    reg [PAIR_W-1:0] y_term;
    begin
      y_term = subtract ? ~y : y;
      pair_halves = {
        x[PAIR_W-1:PAIR_LOW_W] + y_term[PAIR_W-1:PAIR_LOW_W],
        {1'b0, x[PAIR_LOW_W-1:0]} + {1'b0, y_term[PAIR_LOW_W-1:0]} + {{PAIR_LOW_W{1'b0}}, subtract}
      };
    end
  endfunction

  function [PAIR_W-1:0] pair_join;
    input [PAIR_W:0] halves;
    begin
      pair_join = {
        halves[PAIR_W:PAIR_LOW_W+1] + {{(PAIR_HIGH_W - 1) {1'b0}}, halves[PAIR_LOW_W]},
        halves[PAIR_LOW_W-1:0]
      };
    end
  endfunction

  function [PAIR_W-1:0] signed_pair;
    input [PROD_W-1:0] value;
    begin
      signed_pair = {value[PROD_W-1], value};
    end
  endfunction

  reg c_valid_reg;
  reg c_last_reg;
  reg [NOISE_LOW_W:0] c_noise_even_low_reg;
  reg [NOISE_HIGH_W:0] c_noise_even_high_reg;
  reg [NOISE_LOW_W:0] c_noise_odd_low_reg;
  reg [NOISE_HIGH_W:0] c_noise_odd_high_reg;
  reg [PAIR_W:0] c_freq_i_reg;
  reg [PAIR_W:0] c_freq_q_reg;
  reg [PAIR_W:0] c_time_i_reg;
  reg [PAIR_W:0] c_time_q_reg;
  reg [PAIR_W:0] c_pow_even_reg;
  reg [PAIR_W:0] c_pow_odd_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      c_valid_reg <= 1'b0;
      c_last_reg  <= 1'b0;
    end else begin
      c_valid_reg <= b_valid_reg[MULT_STAGES-1];
      c_last_reg  <= b_last_reg[MULT_STAGES-1];
    end
  end

  always @(posedge clk) begin
    c_noise_even_low_reg <= {1'b0, b_sq_even_i[0+:NOISE_LOW_W]} + {1'b0, b_sq_even_q[0+:NOISE_LOW_W]};
    c_noise_even_high_reg <= {1'b0, b_sq_even_i[SQ_W-1:NOISE_LOW_W]} +
        {1'b0, b_sq_even_q[SQ_W-1:NOISE_LOW_W]};
    c_noise_odd_low_reg <= {1'b0, b_sq_odd_i[0+:NOISE_LOW_W]} + {1'b0, b_sq_odd_q[0+:NOISE_LOW_W]};
    c_noise_odd_high_reg <= {1'b0, b_sq_odd_i[SQ_W-1:NOISE_LOW_W]} + {1'b0, b_sq_odd_q[SQ_W-1:NOISE_LOW_W]};
    c_freq_i_reg <= pair_halves(signed_pair(b_freq_ii), signed_pair(b_freq_qq), 1'b0);
    c_freq_q_reg <= pair_halves(signed_pair(b_freq_qi), signed_pair(b_freq_iq), 1'b1);
    c_time_i_reg <= pair_halves(signed_pair(b_time_ii), signed_pair(b_time_qq), 1'b0);
    c_time_q_reg <= pair_halves(signed_pair(b_time_qi), signed_pair(b_time_iq), 1'b1);
    c_pow_even_reg <= pair_halves({1'b0, b_pow_even_i}, {1'b0, b_pow_even_q}, 1'b0);
    c_pow_odd_reg <= pair_halves({1'b0, b_pow_odd_i}, {1'b0, b_pow_odd_q}, 1'b0);
  end

  // symbol totals
  reg d_valid_reg;
  reg d_last_reg;
  reg [NOISE_LOW_W+1:0] d_noise_low_reg;
  reg [NOISE_HIGH_W+1:0] d_noise_high_reg;
  reg [PAIR_W-1:0] d_freq_i_reg;
  reg [PAIR_W-1:0] d_freq_q_reg;
  reg [PAIR_W-1:0] d_time_i_reg;
  reg [PAIR_W-1:0] d_time_q_reg;
  reg [PAIR_W-1:0] d_rsrp_reg;
  reg [PAIR_LOW_W+1:0] d_rssi_low_reg;
  reg [PAIR_HIGH_W:0] d_rssi_high_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      d_valid_reg <= 1'b0;
      d_last_reg  <= 1'b0;
    end else begin
      d_valid_reg <= c_valid_reg;
      d_last_reg  <= c_last_reg;
    end
  end

  always @(posedge clk) begin
    d_noise_low_reg <= {1'b0, c_noise_even_low_reg} + {1'b0, c_noise_odd_low_reg};
    d_noise_high_reg <= {1'b0, c_noise_even_high_reg} + {1'b0, c_noise_odd_high_reg};
    d_freq_i_reg <= pair_join(c_freq_i_reg);
    d_freq_q_reg <= pair_join(c_freq_q_reg);
    d_time_i_reg <= pair_join(c_time_i_reg);
    d_time_q_reg <= pair_join(c_time_q_reg);
    d_rsrp_reg <= pair_join(c_pow_even_reg);
    d_rssi_low_reg <= {1'b0, c_pow_even_reg[PAIR_LOW_W:0]} + {1'b0, c_pow_odd_reg[PAIR_LOW_W:0]};
    d_rssi_high_reg <= {1'b0, c_pow_even_reg[PAIR_W:PAIR_LOW_W+1]} + {1'b0, c_pow_odd_reg[PAIR_W:PAIR_LOW_W+1]};
  end

  // the noise and rssi sums are the widest adds of the pass, so they are formed in
  // halves and the carries of the low half join the high half here
  reg e_valid_reg;
  reg e_last_reg;
  reg [NOISE_SUM_W-1:0] e_noise_reg;
  reg [RSSI_W-1:0] e_rssi_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      e_valid_reg <= 1'b0;
      e_last_reg  <= 1'b0;
    end else begin
      e_valid_reg <= d_valid_reg;
      e_last_reg  <= d_last_reg;
    end
  end

  always @(posedge clk) begin
    e_noise_reg <= {
      d_noise_high_reg + {{NOISE_HIGH_W{1'b0}}, d_noise_low_reg[NOISE_LOW_W+:2]},
      d_noise_low_reg[0+:NOISE_LOW_W]
    };
    e_rssi_reg <= {
      d_rssi_high_reg + {{(PAIR_HIGH_W - 1) {1'b0}}, d_rssi_low_reg[PAIR_LOW_W+:2]},
      d_rssi_low_reg[0+:PAIR_LOW_W]
    };
  end

  // accumulation, the noise and the rssi one cycle behind the others
  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg <= 1'b0;
    end else begin
      done_reg <= e_valid_reg && e_last_reg;
    end
  end

  localparam integer ACC_COUNT = 7;
  wire [NOISE_ACC_W+6*ACC_W-1:0] acc_values = {
    {{(ACC_W - RSSI_W) {1'b0}}, e_rssi_reg},
    {{(ACC_W - PAIR_W) {1'b0}}, d_rsrp_reg},
    {{(ACC_W - PAIR_W) {d_time_q_reg[PAIR_W-1]}}, d_time_q_reg},
    {{(ACC_W - PAIR_W) {d_time_i_reg[PAIR_W-1]}}, d_time_i_reg},
    {{(ACC_W - PAIR_W) {d_freq_q_reg[PAIR_W-1]}}, d_freq_q_reg},
    {{(ACC_W - PAIR_W) {d_freq_i_reg[PAIR_W-1]}}, d_freq_i_reg},
    {{(NOISE_ACC_W - NOISE_SUM_W) {1'b0}}, e_noise_reg}
  };
  wire [NOISE_ACC_W+6*ACC_W-1:0] acc_sums;

  mqr_crs_accum #(
      .WIDTH(NOISE_ACC_W),
      .LOW_W(NOISE_ACC_W / 2)
  ) u_noise_acc (
      .clk  (clk),
      .clear(start),
      .load (1'b0),
      .valid(e_valid_reg),
      .value(acc_values[0+:NOISE_ACC_W]),
      .sum  (acc_sums[0+:NOISE_ACC_W])
  );

  generate
    for (i = 0; i < ACC_COUNT - 1; i = i + 1) begin : g_acc
      wire acc_valid = (i == ACC_COUNT - 2) ? e_valid_reg : d_valid_reg;

      mqr_crs_accum #(
          .WIDTH(ACC_W),
          .LOW_W(ACC_W / 2)
      ) u_acc (
          .clk  (clk),
          .clear(start),
          .load (1'b0),
          .valid(acc_valid),
          .value(acc_values[NOISE_ACC_W+i*ACC_W+:ACC_W]),
          .sum  (acc_sums[NOISE_ACC_W+i*ACC_W+:ACC_W])
      );
    end
  endgenerate

  assign noise_acc = acc_sums[0+:NOISE_ACC_W];
  assign freq_i_acc = acc_sums[NOISE_ACC_W+0*ACC_W+:ACC_W];
  assign freq_q_acc = acc_sums[NOISE_ACC_W+1*ACC_W+:ACC_W];
  assign time_i_acc = acc_sums[NOISE_ACC_W+2*ACC_W+:ACC_W];
  assign time_q_acc = acc_sums[NOISE_ACC_W+3*ACC_W+:ACC_W];
  assign rsrp_acc = acc_sums[NOISE_ACC_W+4*ACC_W+:ACC_W];
  assign rssi_acc = acc_sums[NOISE_ACC_W+5*ACC_W+:ACC_W];

  assign busy = issue_busy_reg || in_valid_reg || a_valid_reg || (|b_valid_reg) || c_valid_reg || d_valid_reg ||
      e_valid_reg;

endmodule
