`include "mqr_defs.vh"

module mqr_fe_halfband #(
    parameter integer NUM_ANTENNAS = 4
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire                     s_valid,
    input wire [   `MQR_ANT_W-1:0] s_ant,
    input wire [`MQR_SAMPLE_W-1:0] s_data,
    input wire [ `MQR_COUNT_W-1:0] s_time,

    output wire                     m_valid,
    output wire [   `MQR_ANT_W-1:0] m_ant,
    output wire [`MQR_SAMPLE_W-1:0] m_data,
    output wire [ `MQR_COUNT_W-1:0] m_time,
    output wire                     busy
);

  `include "mqr_fe_halfband_taps.vh"

  localparam integer IQ_W = `MQR_IQ_W;
  localparam integer HIST = 10;
  localparam integer INDEX_W = $clog2(NUM_ANTENNAS);
  localparam integer PAIR_W = IQ_W + 1;
  localparam integer PROD_W = PAIR_W + 16;
  localparam integer SUM_W = PROD_W + 3;

  // previous inputs per antenna, newest in the low word
  reg [HIST*`MQR_SAMPLE_W-1:0] history_reg[0:NUM_ANTENNAS-1];
  reg [NUM_ANTENNAS-1:0] phase_reg;

  // pair sums
  reg va_reg;
  reg [`MQR_ANT_W-1:0] ant_a_reg;
  reg [`MQR_COUNT_W-1:0] time_a_reg;
  reg signed [PAIR_W-1:0] pair_a_reg[0:5];
  reg signed [IQ_W-1:0] center_i_a_reg;
  reg signed [IQ_W-1:0] center_q_a_reg;

  // products
  reg vb_reg;
  reg [`MQR_ANT_W-1:0] ant_b_reg;
  reg [`MQR_COUNT_W-1:0] time_b_reg;
  reg signed [PROD_W-1:0] prod_b_reg[0:5];
  reg signed [IQ_W-1:0] center_i_b_reg;
  reg signed [IQ_W-1:0] center_q_b_reg;

  // partial sums
  reg vc_reg;
  reg [`MQR_ANT_W-1:0] ant_c_reg;
  reg [`MQR_COUNT_W-1:0] time_c_reg;
  reg signed [SUM_W-1:0] low_i_c_reg;
  reg signed [SUM_W-1:0] low_q_c_reg;
  reg signed [SUM_W-1:0] high_i_c_reg;
  reg signed [SUM_W-1:0] high_q_c_reg;

  // output
  reg vd_reg;
  reg [`MQR_ANT_W-1:0] ant_d_reg;
  reg [`MQR_COUNT_W-1:0] time_d_reg;
  reg [`MQR_SAMPLE_W-1:0] data_d_reg;

  wire [HIST*`MQR_SAMPLE_W-1:0] history = history_reg[s_ant[INDEX_W-1:0]];
  wire [(HIST+1)*`MQR_SAMPLE_W-1:0] window = {history, s_data};

  function signed [IQ_W-1:0] part;
    input [(HIST+1)*`MQR_SAMPLE_W-1:0] taps;
    input integer index;
    input integer quadrature;
    begin
      part = taps[index*`MQR_SAMPLE_W+quadrature*IQ_W+:IQ_W];
    end
  endfunction

  function signed [PAIR_W-1:0] pair;
    input signed [IQ_W-1:0] a;
    input signed [IQ_W-1:0] b;
    begin
      pair = {a[IQ_W-1], a} + {b[IQ_W-1], b};
    end
  endfunction

  function signed [SUM_W-1:0] widen;
    input signed [PROD_W-1:0] value;
    begin
      widen = {{(SUM_W - PROD_W) {value[PROD_W-1]}}, value};
    end
  endfunction

  // centre tap of one half, plus the rounding constant
  function signed [SUM_W-1:0] centre;
    input signed [IQ_W-1:0] value;
    begin
      centre = {{(SUM_W - IQ_W - 15) {value[IQ_W-1]}}, value, 15'd0} + 36'sd32768;
    end
  endfunction

  // the fraction bits of the sum are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  function signed [IQ_W-1:0] sat_out;
    input signed [SUM_W-1:0] sum;
    reg signed [SUM_W-17:0] shifted;
    begin
      shifted = sum[SUM_W-1:16];
      if (shifted > 32767) begin
        sat_out = 16'sh7fff;
      end else if (shifted < -32768) begin
        sat_out = 16'sh8000;
      end else begin
        sat_out = shifted[IQ_W-1:0];
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // delay lines
  genvar ant;
  generate
    for (ant = 0; ant < NUM_ANTENNAS; ant = ant + 1) begin : g_ant
      localparam [`MQR_ANT_W-1:0] ANT_ID = ant;

      always @(posedge clk) begin
        if (!rst_n || flush) begin
          history_reg[ant] <= {HIST * `MQR_SAMPLE_W{1'b0}};
          phase_reg[ant]   <= 1'b0;
        end else if (s_valid && s_ant == ANT_ID) begin
          history_reg[ant] <= window[HIST*`MQR_SAMPLE_W-1:0];
          phase_reg[ant]   <= !phase_reg[ant];
        end
      end
    end
  endgenerate

  wire launch = s_valid && phase_reg[s_ant[INDEX_W-1:0]];

  // pair sums, I in even and Q in odd entries
  always @(posedge clk) begin
    if (!rst_n) begin
      va_reg <= 1'b0;
    end else begin
      va_reg <= launch;
    end
  end

  always @(posedge clk) begin
    ant_a_reg      <= s_ant;
    time_a_reg     <= s_time;
    pair_a_reg[0]  <= pair(part(window, 0, 0), part(window, 10, 0));
    pair_a_reg[1]  <= pair(part(window, 0, 1), part(window, 10, 1));
    pair_a_reg[2]  <= pair(part(window, 2, 0), part(window, 8, 0));
    pair_a_reg[3]  <= pair(part(window, 2, 1), part(window, 8, 1));
    pair_a_reg[4]  <= pair(part(window, 4, 0), part(window, 6, 0));
    pair_a_reg[5]  <= pair(part(window, 4, 1), part(window, 6, 1));
    center_i_a_reg <= part(window, 5, 0);
    center_q_a_reg <= part(window, 5, 1);
  end

  // products
  always @(posedge clk) begin
    if (!rst_n) begin
      vb_reg <= 1'b0;
    end else begin
      vb_reg <= va_reg;
    end
  end

  always @(posedge clk) begin
    ant_b_reg      <= ant_a_reg;
    time_b_reg     <= time_a_reg;
    prod_b_reg[0]  <= pair_a_reg[0] * HB_COEF0;
    prod_b_reg[1]  <= pair_a_reg[1] * HB_COEF0;
    prod_b_reg[2]  <= pair_a_reg[2] * HB_COEF1;
    prod_b_reg[3]  <= pair_a_reg[3] * HB_COEF1;
    prod_b_reg[4]  <= pair_a_reg[4] * HB_COEF2;
    prod_b_reg[5]  <= pair_a_reg[5] * HB_COEF2;
    center_i_b_reg <= center_i_a_reg;
    center_q_b_reg <= center_q_a_reg;
  end

  // partial sums, the centre tap and the rounding constant in the high half
  always @(posedge clk) begin
    if (!rst_n) begin
      vc_reg <= 1'b0;
    end else begin
      vc_reg <= vb_reg;
    end
  end

  always @(posedge clk) begin
    ant_c_reg    <= ant_b_reg;
    time_c_reg   <= time_b_reg;
    low_i_c_reg  <= widen(prod_b_reg[0]) + widen(prod_b_reg[2]);
    low_q_c_reg  <= widen(prod_b_reg[1]) + widen(prod_b_reg[3]);
    high_i_c_reg <= widen(prod_b_reg[4]) + centre(center_i_b_reg);
    high_q_c_reg <= widen(prod_b_reg[5]) + centre(center_q_b_reg);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      vd_reg <= 1'b0;
    end else begin
      vd_reg <= vc_reg;
    end
  end

  always @(posedge clk) begin
    ant_d_reg  <= ant_c_reg;
    time_d_reg <= time_c_reg;
    data_d_reg <= {sat_out(high_q_c_reg + low_q_c_reg), sat_out(high_i_c_reg + low_i_c_reg)};
  end

  assign m_valid = vd_reg;
  assign busy    = va_reg || vb_reg || vc_reg || vd_reg;
  assign m_ant   = ant_d_reg;
  assign m_data  = data_d_reg;
  assign m_time  = time_d_reg;

endmodule
