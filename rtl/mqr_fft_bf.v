`include "mqr_defs.vh"

module mqr_fft_bf #(
    parameter integer LOG_DELAY = 10,
    parameter integer ROTATE = 0,
    parameter integer DATA_W = 20,
    parameter integer OUT_W = 20,
    parameter integer SHIFT = 1
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             in_valid,
    input  wire                             in_eos,
    input  wire        [`MQR_BIN_IDX_W-1:0] in_pos,
    input  wire        [  `MQR_NSIZE_W-1:0] in_nsize,
    input  wire signed [        DATA_W-1:0] in_re,
    input  wire signed [        DATA_W-1:0] in_im,
    output wire                             out_valid,
    output wire                             out_eos,
    output wire        [`MQR_BIN_IDX_W-1:0] out_pos,
    output wire        [  `MQR_NSIZE_W-1:0] out_nsize,
    output wire signed [         OUT_W-1:0] out_re,
    output wire signed [         OUT_W-1:0] out_im
);

  localparam integer DELAY = 1 << LOG_DELAY;
  localparam integer SIDE_W = 1 + `MQR_BIN_IDX_W + `MQR_NSIZE_W;
  localparam integer LINE_W = SIDE_W + 2 * DATA_W;
  localparam integer SUM_W = DATA_W + 2;
  localparam [3:0] LOG_DELAY_CODE = LOG_DELAY[3:0];
  localparam signed [SUM_W-1:0] ROUND = 1 <<< (SHIFT - 1);

  // stage mode from the sample at the input
  wire [3:0] log_size = {1'b0, in_nsize} + 4'd7;
  wire in_active = in_valid && !in_eos && (log_size > LOG_DELAY_CODE);
  wire butterfly = in_active && in_pos[LOG_DELAY];
  wire bypass = in_valid && !in_active;

  // delay line
  wire [LINE_W-1:0] line_in;
  wire [LINE_W-1:0] line_out;
  wire line_primed;

  mqr_fft_delay #(
      .DEPTH(DELAY),
      .WIDTH(LINE_W)
  ) u_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (line_in),
      .out_data(line_out),
      .primed  (line_primed)
  );

  wire                             held_valid = line_out[LINE_W-1] && line_primed;
  wire        [`MQR_BIN_IDX_W-1:0] held_pos = line_out[2*DATA_W+`MQR_NSIZE_W+:`MQR_BIN_IDX_W];
  wire        [  `MQR_NSIZE_W-1:0] held_nsize = line_out[2*DATA_W+:`MQR_NSIZE_W];
  wire signed [        DATA_W-1:0] held_im = line_out[DATA_W+:DATA_W];
  wire signed [        DATA_W-1:0] held_re = line_out[0+:DATA_W];

  // trivial rotation by -j
  wire                             rotate_now;
  generate
    if (ROTATE != 0) begin : g_rotate
      assign rotate_now = in_pos[LOG_DELAY] && in_pos[LOG_DELAY+1];
    end else begin : g_no_rotate
      assign rotate_now = 1'b0;
    end
  endgenerate

  wire signed [DATA_W-1:0] lower_re = rotate_now ? in_im : in_re;
  wire signed [DATA_W-1:0] lower_im = rotate_now ? -in_re : in_im;

  // butterfly with rounding
  wire signed [ SUM_W-1:0] held_re_wide = {{2{held_re[DATA_W-1]}}, held_re};
  wire signed [ SUM_W-1:0] held_im_wide = {{2{held_im[DATA_W-1]}}, held_im};
  wire signed [ SUM_W-1:0] lower_re_wide = {{2{lower_re[DATA_W-1]}}, lower_re};
  wire signed [ SUM_W-1:0] lower_im_wide = {{2{lower_im[DATA_W-1]}}, lower_im};
  wire signed [ SUM_W-1:0] sum_re = held_re_wide + lower_re_wide + ROUND;
  wire signed [ SUM_W-1:0] sum_im = held_im_wide + lower_im_wide + ROUND;
  wire signed [ SUM_W-1:0] diff_re = held_re_wide - lower_re_wide + ROUND;
  wire signed [ SUM_W-1:0] diff_im = held_im_wide - lower_im_wide + ROUND;

  // the top bits are sign copies, checked by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ SUM_W-1:0] sum_re_scaled = sum_re >>> SHIFT;
  wire signed [ SUM_W-1:0] sum_im_scaled = sum_im >>> SHIFT;
  wire signed [ SUM_W-1:0] diff_re_scaled = diff_re >>> SHIFT;
  wire signed [ SUM_W-1:0] diff_im_scaled = diff_im >>> SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */

  wire signed [DATA_W-1:0] diff_re_line = diff_re_scaled[DATA_W-1:0];
  wire signed [DATA_W-1:0] diff_im_line = diff_im_scaled[DATA_W-1:0];

  // line write: differences in butterfly, the input otherwise, and tokens never
  wire signed [DATA_W-1:0] line_write_re = butterfly ? diff_re_line : in_re;
  wire signed [DATA_W-1:0] line_write_im = butterfly ? diff_im_line : in_im;

  assign line_in = {in_active, in_pos, in_nsize, line_write_im, line_write_re};

  // output register
  reg                             out_valid_reg;
  reg                             out_eos_reg;
  reg        [`MQR_BIN_IDX_W-1:0] out_pos_reg;
  reg        [  `MQR_NSIZE_W-1:0] out_nsize_reg;
  reg signed [         OUT_W-1:0] out_re_reg;
  reg signed [         OUT_W-1:0] out_im_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else if (bypass) begin
      out_valid_reg <= 1'b1;
    end else begin
      out_valid_reg <= held_valid;
    end
  end

  always @(posedge clk) begin
    if (bypass) begin
      out_eos_reg   <= in_eos;
      out_pos_reg   <= in_pos;
      out_nsize_reg <= in_nsize;
      out_re_reg    <= in_re[OUT_W-1:0];
      out_im_reg    <= in_im[OUT_W-1:0];
    end else if (butterfly) begin
      out_eos_reg   <= 1'b0;
      out_pos_reg   <= held_pos;
      out_nsize_reg <= held_nsize;
      out_re_reg    <= sum_re_scaled[OUT_W-1:0];
      out_im_reg    <= sum_im_scaled[OUT_W-1:0];
    end else begin
      out_eos_reg   <= 1'b0;
      out_pos_reg   <= held_pos;
      out_nsize_reg <= held_nsize;
      out_re_reg    <= held_re[OUT_W-1:0];
      out_im_reg    <= held_im[OUT_W-1:0];
    end
  end

  assign out_valid = out_valid_reg;
  assign out_eos   = out_eos_reg;
  assign out_pos   = out_pos_reg;
  assign out_nsize = out_nsize_reg;
  assign out_re    = out_re_reg;
  assign out_im    = out_im_reg;

endmodule
