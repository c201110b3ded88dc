`include "mqr_defs.vh"

module mqr_crs_combine #(
    parameter integer NUM_ANTENNAS = 4,
    parameter integer NOISE_ACC_W = 62,
    parameter integer ACC_W = 60
) (
    input wire clk,
    input wire rst_n,

    input wire start,
    input wire [`MQR_BW_W-1:0] bw,
    input wire two_ports,
    input wire [NUM_ANTENNAS*NOISE_ACC_W-1:0] noise_acc,
    input wire [NUM_ANTENNAS*ACC_W-1:0] freq_i_acc,
    input wire [NUM_ANTENNAS*ACC_W-1:0] freq_q_acc,
    input wire [NUM_ANTENNAS*ACC_W-1:0] time_i_acc,
    input wire [NUM_ANTENNAS*ACC_W-1:0] time_q_acc,
    input wire [NUM_ANTENNAS*ACC_W-1:0] rsrp_acc,
    input wire [NUM_ANTENNAS*ACC_W-1:0] rssi_acc,
    input wire [NUM_ANTENNAS*`MQR_EXP_W-1:0] exp_cur,
    input wire [NUM_ANTENNAS*`MQR_EXP_W-1:0] exp_prev,
    output wire busy,

    output reg done_reg,
    output reg [`MQR_NOISE_W-1:0] noise_reg,
    output reg [39:0] freq_reg,
    output reg [39:0] time_reg,
    output reg [31:0] rsrp_reg,
    output reg [31:0] rssi_reg
);

  localparam integer NA = NUM_ANTENNAS;
  localparam integer EXP_W = `MQR_EXP_W;
  localparam integer STAT_W = 20;
  localparam integer ANT_IDX_W = (NA > 1) ? $clog2(NA) : 1;

  localparam integer LAST_ANT = NA - 1;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_MAX = 3'd1;
  localparam [2:0] ST_ACC = 3'd2;
  localparam [2:0] ST_DRAIN = 3'd3;
  localparam [2:0] ST_NORM = 3'd4;
  localparam [2:0] ST_SHIFT = 3'd5;
  localparam [2:0] ST_MULT = 3'd6;
  localparam [2:0] ST_OUT = 3'd7;

  // reciprocal of 6 * antennas * ports * (2 NRB - 2), as {q, Rm}
  function [20:0] reciprocal;
    input integer nrb;
    input integer ports;
    integer count;
    integer q;
    integer mant;
    begin
      count = 6 * NA * ports * (2 * nrb - 2);
      q = 0;
      while ((1 << q) < count) begin
        q = q + 1;
      end
      mant = (1 << (15 + q)) / count;
      reciprocal = {q[4:0], mant[15:0]};
    end
  endfunction

  localparam [20:0] RECIP_1M4_1 = reciprocal(6, 1);
  localparam [20:0] RECIP_1M4_2 = reciprocal(6, 2);
  localparam [20:0] RECIP_3M_1 = reciprocal(15, 1);
  localparam [20:0] RECIP_3M_2 = reciprocal(15, 2);
  localparam [20:0] RECIP_5M_1 = reciprocal(25, 1);
  localparam [20:0] RECIP_5M_2 = reciprocal(25, 2);
  localparam [20:0] RECIP_10M_1 = reciprocal(50, 1);
  localparam [20:0] RECIP_10M_2 = reciprocal(50, 2);
  localparam [20:0] RECIP_15M_1 = reciprocal(75, 1);
  localparam [20:0] RECIP_15M_2 = reciprocal(75, 2);
  localparam [20:0] RECIP_20M_1 = reciprocal(100, 1);
  localparam [20:0] RECIP_20M_2 = reciprocal(100, 2);

  reg [20:0] recip;
  always @(*) begin
    case (bw)
      `MQR_BW_1M4: recip = two_ports ? RECIP_1M4_2 : RECIP_1M4_1;
      `MQR_BW_3M: recip = two_ports ? RECIP_3M_2 : RECIP_3M_1;
      `MQR_BW_5M: recip = two_ports ? RECIP_5M_2 : RECIP_5M_1;
      `MQR_BW_10M: recip = two_ports ? RECIP_10M_2 : RECIP_10M_1;
      `MQR_BW_15M: recip = two_ports ? RECIP_15M_2 : RECIP_15M_1;
      default: recip = two_ports ? RECIP_20M_2 : RECIP_20M_1;
    endcase
  end

  function [5:0] top_one;
    input [NOISE_ACC_W-1:0] value;
    integer b;
    begin
      top_one = 6'd0;
      for (b = 0; b < NOISE_ACC_W; b = b + 1) begin
        if (value[b]) begin
          top_one = b[5:0];
        end
      end
    end
  endfunction

  // bits needed by a signed value, less one
  function [5:0] top_sign;
    input [ACC_W-1:0] value;
    integer b;
    begin
      top_sign = 6'd0;
      for (b = 0; b < ACC_W - 1; b = b + 1) begin
        if (value[b] != value[ACC_W-1]) begin
          top_sign = b[5:0] + 6'd1;
        end
      end
    end
  endfunction

  reg [2:0] state_reg;
  reg [ANT_IDX_W-1:0] ant_reg;
  reg [20:0] recip_reg;

  // exponent maxima
  reg signed [EXP_W-1:0] exp_max_reg;
  reg signed [EXP_W:0] freq_exp_max_reg;
  reg signed [EXP_W-1:0] exp_max;
  reg signed [EXP_W:0] freq_exp_max;
  reg signed [EXP_W-1:0] exp_a;
  reg signed [EXP_W:0] freq_exp_a;
  integer a;
  always @(*) begin
    exp_max = $signed(exp_cur[0+:EXP_W]);
    freq_exp_max = $signed(exp_cur[0+:EXP_W]) + $signed(exp_prev[0+:EXP_W]);
    for (a = 1; a < NA; a = a + 1) begin
      exp_a = exp_cur[a*EXP_W+:EXP_W];
      freq_exp_a = exp_a + $signed(exp_prev[a*EXP_W+:EXP_W]);
      if (exp_a > exp_max) begin
        exp_max = exp_a;
      end
      if (freq_exp_a > freq_exp_max) begin
        freq_exp_max = freq_exp_a;
      end
    end
  end

  // aligned sums, one antenna per cycle
  wire signed [EXP_W-1:0] ant_exp = exp_cur[ant_reg*EXP_W+:EXP_W];
  wire signed [EXP_W-1:0] ant_prev_exp = exp_prev[ant_reg*EXP_W+:EXP_W];
  wire signed [EXP_W:0] ant_freq_exp = ant_exp + ant_prev_exp;
  wire [EXP_W:0] exp_gap = exp_max_reg - ant_exp;
  wire [7:0] power_shift = {exp_gap, 1'b0};
  wire [EXP_W+1:0] freq_shift = freq_exp_max_reg - ant_freq_exp;
  wire signed [ACC_W-1:0] ant_freq_i = freq_i_acc[ant_reg*ACC_W+:ACC_W];
  wire signed [ACC_W-1:0] ant_freq_q = freq_q_acc[ant_reg*ACC_W+:ACC_W];
  wire signed [ACC_W-1:0] ant_time_i = time_i_acc[ant_reg*ACC_W+:ACC_W];
  wire signed [ACC_W-1:0] ant_time_q = time_q_acc[ant_reg*ACC_W+:ACC_W];

  // antenna operands, then their shifted values, one stage each
  reg pick_valid_reg;
  reg [7:0] pick_power_shift_reg;
  reg [EXP_W+1:0] pick_freq_shift_reg;
  reg [NOISE_ACC_W-1:0] pick_noise_reg;
  reg signed [ACC_W-1:0] pick_freq_i_reg;
  reg signed [ACC_W-1:0] pick_freq_q_reg;
  reg signed [ACC_W-1:0] pick_time_i_reg;
  reg signed [ACC_W-1:0] pick_time_q_reg;
  reg [ACC_W-1:0] pick_rsrp_reg;
  reg [ACC_W-1:0] pick_rssi_reg;
  reg align_valid_reg;
  reg pick_first_reg;
  reg align_first_reg;
  reg [NOISE_ACC_W-1:0] align_noise_reg;
  reg signed [ACC_W-1:0] align_freq_i_reg;
  reg signed [ACC_W-1:0] align_freq_q_reg;
  reg signed [ACC_W-1:0] align_time_i_reg;
  reg signed [ACC_W-1:0] align_time_q_reg;
  reg [ACC_W-1:0] align_rsrp_reg;
  reg [ACC_W-1:0] align_rssi_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg  <= 1'b0;
      align_valid_reg <= 1'b0;
    end else begin
      pick_valid_reg  <= (state_reg == ST_ACC);
      align_valid_reg <= pick_valid_reg;
    end
  end

  always @(posedge clk) begin
    pick_first_reg       <= (ant_reg == {ANT_IDX_W{1'b0}});
    align_first_reg      <= pick_first_reg;
    pick_power_shift_reg <= power_shift;
    pick_freq_shift_reg  <= freq_shift;
    pick_noise_reg       <= noise_acc[ant_reg*NOISE_ACC_W+:NOISE_ACC_W];
    pick_freq_i_reg      <= ant_freq_i;
    pick_freq_q_reg      <= ant_freq_q;
    pick_time_i_reg      <= ant_time_i;
    pick_time_q_reg      <= ant_time_q;
    pick_rsrp_reg        <= rsrp_acc[ant_reg*ACC_W+:ACC_W];
    pick_rssi_reg        <= rssi_acc[ant_reg*ACC_W+:ACC_W];
    align_noise_reg      <= pick_noise_reg >> pick_power_shift_reg;
    align_freq_i_reg     <= pick_freq_i_reg >>> pick_freq_shift_reg;
    align_freq_q_reg     <= pick_freq_q_reg >>> pick_freq_shift_reg;
    align_time_i_reg     <= pick_time_i_reg >>> pick_power_shift_reg;
    align_time_q_reg     <= pick_time_q_reg >>> pick_power_shift_reg;
    align_rsrp_reg       <= pick_rsrp_reg >> pick_power_shift_reg;
    align_rssi_reg       <= pick_rssi_reg >> pick_power_shift_reg;
  end

  // aligned sums, split accumulators
  wire [NOISE_ACC_W+6*ACC_W-1:0] acc_values = {
    align_rssi_reg,
    align_rsrp_reg,
    align_time_q_reg,
    align_time_i_reg,
    align_freq_q_reg,
    align_freq_i_reg,
    align_noise_reg
  };
  wire [NOISE_ACC_W+6*ACC_W-1:0] acc_sums;

  mqr_crs_accum #(
      .WIDTH(NOISE_ACC_W),
      .LOW_W(NOISE_ACC_W / 2)
  ) u_noise_acc (
      .clk  (clk),
      .clear(1'b0),
      .load (align_first_reg),
      .valid(align_valid_reg),
      .value(acc_values[0+:NOISE_ACC_W]),
      .sum  (acc_sums[0+:NOISE_ACC_W])
  );

  genvar i;
  generate
    for (i = 0; i < 6; i = i + 1) begin : g_acc
      mqr_crs_accum #(
          .WIDTH(ACC_W),
          .LOW_W(ACC_W / 2)
      ) u_acc (
          .clk  (clk),
          .clear(1'b0),
          .load (align_first_reg),
          .valid(align_valid_reg),
          .value(acc_values[NOISE_ACC_W+i*ACC_W+:ACC_W]),
          .sum  (acc_sums[NOISE_ACC_W+i*ACC_W+:ACC_W])
      );
    end
  endgenerate

  reg [NOISE_ACC_W-1:0] noise_sum_reg;
  reg signed [ACC_W-1:0] freq_i_sum_reg;
  reg signed [ACC_W-1:0] freq_q_sum_reg;
  reg signed [ACC_W-1:0] time_i_sum_reg;
  reg signed [ACC_W-1:0] time_q_sum_reg;
  reg [ACC_W-1:0] rsrp_sum_reg;
  reg [ACC_W-1:0] rssi_sum_reg;

  // normalization
  reg [5:0] noise_top_reg;
  reg [5:0] rsrp_top_reg;
  reg [5:0] rssi_top_reg;
  reg [5:0] freq_shift_reg;
  reg [5:0] time_shift_reg;
  wire [5:0] freq_i_bits = top_sign(freq_i_sum_reg);
  wire [5:0] freq_q_bits = top_sign(freq_q_sum_reg);
  wire [5:0] time_i_bits = top_sign(time_i_sum_reg);
  wire [5:0] time_q_bits = top_sign(time_q_sum_reg);
  wire [5:0] freq_bits = (freq_i_bits > freq_q_bits) ? freq_i_bits : freq_q_bits;
  wire [5:0] time_bits = (time_i_bits > time_q_bits) ? time_i_bits : time_q_bits;

  reg [15:0] noise_mant_reg;
  reg [23:0] rsrp_mant_reg;
  reg [23:0] rssi_mant_reg;
  reg [31:0] product_reg;
  wire [15:0] recip_mant = recip_reg[15:0];
  wire [4:0] recip_q = recip_reg[20:16];

  wire [NOISE_ACC_W-1:0] noise_norm = (noise_top_reg <= 6'd15) ? noise_sum_reg << (6'd15 - noise_top_reg) :
      noise_sum_reg >> (noise_top_reg - 6'd15);
  wire [ACC_W-1:0] rsrp_norm = (rsrp_top_reg <= 6'd23) ? rsrp_sum_reg << (6'd23 - rsrp_top_reg) :
      rsrp_sum_reg >> (rsrp_top_reg - 6'd23);
  wire [ACC_W-1:0] rssi_norm = (rssi_top_reg <= 6'd23) ? rssi_sum_reg << (6'd23 - rssi_top_reg) :
      rssi_sum_reg >> (rssi_top_reg - 6'd23);

  // noise word
  wire signed [9:0] two_e = {{3{exp_max_reg[EXP_W-1]}}, exp_max_reg, 1'b0};
  wire signed [9:0] noise_top = {4'd0, noise_top_reg};
  wire signed [9:0] recip_shift = {5'd0, recip_q};
  wire signed [9:0] noise_exp_base = noise_top + two_e - recip_shift;
  // one step below the plain sigma^2 of the estimates: they are root two
  // times the channel, so their power is halved
  wire signed [9:0] noise_exp = product_reg[31] ? noise_exp_base - 10'sd9 : noise_exp_base - 10'sd10;
  wire [9:0] noise_mant = product_reg[31] ? product_reg[31:22] : product_reg[30:21];
  wire noise_zero = (noise_sum_reg == {NOISE_ACC_W{1'b0}});
  wire [`MQR_NOISE_W-1:0] noise_word = noise_zero ? 16'd0 :
      (noise_exp > 10'sd31) ? {6'd31, 10'h3ff} :
      (noise_exp < -10'sd32) ? 16'd0 : {noise_exp[5:0], noise_mant};

  wire signed [9:0] rsrp_top = {4'd0, rsrp_top_reg};
  wire signed [9:0] rssi_top = {4'd0, rssi_top_reg};
  wire signed [9:0] rsrp_exp = rsrp_top - 10'sd24 + two_e;
  wire signed [9:0] rssi_exp = rssi_top - 10'sd24 + two_e;
  wire rsrp_zero = (rsrp_sum_reg == {ACC_W{1'b0}});
  wire rssi_zero = (rssi_sum_reg == {ACC_W{1'b0}});
  wire signed [ACC_W-1:0] freq_i_scaled = freq_i_sum_reg >>> freq_shift_reg;
  wire signed [ACC_W-1:0] freq_q_scaled = freq_q_sum_reg >>> freq_shift_reg;
  wire signed [ACC_W-1:0] time_i_scaled = time_i_sum_reg >>> time_shift_reg;
  wire signed [ACC_W-1:0] time_q_scaled = time_q_sum_reg >>> time_shift_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      ant_reg   <= {ANT_IDX_W{1'b0}};
      done_reg  <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            state_reg <= ST_MAX;
          end
        end
        ST_MAX: begin
          state_reg <= ST_ACC;
          ant_reg   <= {ANT_IDX_W{1'b0}};
        end
        ST_ACC: begin
          ant_reg <= ant_reg + {{(ANT_IDX_W - 1) {1'b0}}, 1'b1};
          if (ant_reg == LAST_ANT[ANT_IDX_W-1:0]) begin
            state_reg <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (!pick_valid_reg && !align_valid_reg) begin
            state_reg <= ST_NORM;
          end
        end
        ST_NORM:  state_reg <= ST_SHIFT;
        ST_SHIFT: state_reg <= ST_MULT;
        ST_MULT:  state_reg <= ST_OUT;
        ST_OUT: begin
          state_reg <= ST_IDLE;
          done_reg  <= 1'b1;
        end
        default:  state_reg <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if ((state_reg == ST_DRAIN) && !pick_valid_reg && !align_valid_reg) begin
      noise_sum_reg  <= acc_sums[0+:NOISE_ACC_W];
      freq_i_sum_reg <= acc_sums[NOISE_ACC_W+0*ACC_W+:ACC_W];
      freq_q_sum_reg <= acc_sums[NOISE_ACC_W+1*ACC_W+:ACC_W];
      time_i_sum_reg <= acc_sums[NOISE_ACC_W+2*ACC_W+:ACC_W];
      time_q_sum_reg <= acc_sums[NOISE_ACC_W+3*ACC_W+:ACC_W];
      rsrp_sum_reg   <= acc_sums[NOISE_ACC_W+4*ACC_W+:ACC_W];
      rssi_sum_reg   <= acc_sums[NOISE_ACC_W+5*ACC_W+:ACC_W];
    end
    case (state_reg)
      ST_IDLE: begin
        recip_reg <= recip;
      end
      ST_MAX: begin
        exp_max_reg      <= exp_max;
        freq_exp_max_reg <= freq_exp_max;
      end
      ST_NORM: begin
        noise_top_reg  <= top_one(noise_sum_reg);
        rsrp_top_reg   <= top_one({{(NOISE_ACC_W - ACC_W) {1'b0}}, rsrp_sum_reg});
        rssi_top_reg   <= top_one({{(NOISE_ACC_W - ACC_W) {1'b0}}, rssi_sum_reg});
        freq_shift_reg <= (freq_bits > 6'd19) ? freq_bits - 6'd19 : 6'd0;
        time_shift_reg <= (time_bits > 6'd19) ? time_bits - 6'd19 : 6'd0;
      end
      ST_SHIFT: begin
        noise_mant_reg <= noise_norm[15:0];
        rsrp_mant_reg  <= rsrp_norm[23:0];
        rssi_mant_reg  <= rssi_norm[23:0];
      end
      ST_MULT: begin
        product_reg <= noise_mant_reg * recip_mant;
      end
      ST_OUT: begin
        noise_reg <= noise_word;
        freq_reg  <= {freq_q_scaled[STAT_W-1:0], freq_i_scaled[STAT_W-1:0]};
        time_reg  <= {time_q_scaled[STAT_W-1:0], time_i_scaled[STAT_W-1:0]};
        rsrp_reg  <= rsrp_zero ? 32'd0 : {rsrp_exp[7:0], rsrp_mant_reg};
        rssi_reg  <= rssi_zero ? 32'd0 : {rssi_exp[7:0], rssi_mant_reg};
      end
      default: begin
      end
    endcase
  end

  assign busy = (state_reg != ST_IDLE);

endmodule
