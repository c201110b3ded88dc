`include "mqr_defs.vh"

module mqr_fe_datapath #(
    parameter integer NUM_CARRIERS = 2,
    parameter integer NUM_ANTENNAS = 4
) (
    input wire clk,
    input wire rst_n,

    input wire [NUM_CARRIERS-1:0] cfg_input_en,

    input wire                     s_valid,
    input wire [  `MQR_LANE_W-1:0] s_lane,
    input wire [`MQR_SAMPLE_W-1:0] s_data,
    input wire [ `MQR_COUNT_W-1:0] s_time,
    input wire                     s_fill,
    input wire [  `MQR_GAIN_W-1:0] s_gain,
    input wire [ `MQR_SHIFT_W-1:0] s_shift,

    output wire                          m_valid,
    output wire [       `MQR_LANE_W-1:0] m_lane,
    output wire [`MQR_COND_SAMPLE_W-1:0] m_data,
    output wire [     `MQR_SAMPLE_W-1:0] m_search_data,
    output wire [      `MQR_COUNT_W-1:0] m_time,
    output wire                          m_fill
);

  localparam integer LANES = NUM_CARRIERS * NUM_ANTENNAS;
  localparam integer ACC_W = 32;
  localparam integer DIFF_W = ACC_W + 1;
  localparam integer Y_W = `MQR_IQ_W + 1;
  localparam integer PROD_W = Y_W + `MQR_GAIN_W + 1;
  localparam integer IQ_W = `MQR_IQ_W;
  localparam integer COND_W = `MQR_COND_W;
  localparam integer COND_SHIFT = 12 - `MQR_COND_FRAC;
  localparam integer INDEX_W = $clog2(LANES);

  // dc accumulators, one per lane and part
  reg signed  [             ACC_W-1:0] acc_i_reg                                   [0:LANES-1];
  reg signed  [             ACC_W-1:0] acc_q_reg                                   [0:LANES-1];

  // stage 1: dc estimate and difference
  reg                                  v1_reg;
  reg         [       `MQR_LANE_W-1:0] lane1_reg;
  reg         [      `MQR_COUNT_W-1:0] time1_reg;
  reg                                  fill1_reg;
  reg         [       `MQR_GAIN_W-1:0] gain1_reg;
  reg         [      `MQR_SHIFT_W-1:0] shift1_reg;
  reg signed  [              IQ_W-1:0] x_i1_reg;
  reg signed  [              IQ_W-1:0] x_q1_reg;
  reg signed  [               Y_W-1:0] dc_i1_reg;
  reg signed  [               Y_W-1:0] dc_q1_reg;
  reg signed  [            DIFF_W-1:0] diff_i1_reg;
  reg signed  [            DIFF_W-1:0] diff_q1_reg;
  reg signed  [             ACC_W-1:0] acc_i1_reg;
  reg signed  [             ACC_W-1:0] acc_q1_reg;

  // stage 2: dc removed
  reg                                  v2_reg;
  reg         [       `MQR_LANE_W-1:0] lane2_reg;
  reg         [      `MQR_COUNT_W-1:0] time2_reg;
  reg                                  fill2_reg;
  reg         [       `MQR_GAIN_W-1:0] gain_i2_reg;
  reg         [       `MQR_GAIN_W-1:0] gain_q2_reg;
  reg signed  [               Y_W-1:0] y_i2_reg;
  reg signed  [               Y_W-1:0] y_q2_reg;

  // stage 3: gain product
  reg                                  v3_reg;
  reg         [       `MQR_LANE_W-1:0] lane3_reg;
  reg         [      `MQR_COUNT_W-1:0] time3_reg;
  reg                                  fill3_reg;
  reg signed  [            PROD_W-1:0] p_i3_reg;
  reg signed  [            PROD_W-1:0] p_q3_reg;

  // stage 4: rounded and saturated
  reg                                  v4_reg;
  reg         [       `MQR_LANE_W-1:0] lane4_reg;
  reg         [      `MQR_COUNT_W-1:0] time4_reg;
  reg                                  fill4_reg;
  reg         [`MQR_COND_SAMPLE_W-1:0] data4_reg;
  reg         [     `MQR_SAMPLE_W-1:0] search4_reg;

  wire signed [              IQ_W-1:0] x_i = s_data[0+:IQ_W];
  wire signed [              IQ_W-1:0] x_q = s_data[IQ_W+:IQ_W];

  wire signed [             ACC_W-1:0] acc_i_read = acc_i_reg[s_lane[INDEX_W-1:0]];
  wire signed [             ACC_W-1:0] acc_q_read = acc_q_reg[s_lane[INDEX_W-1:0]];

  // the fraction bits drop out of each rounding
  /* verilator lint_off UNUSEDSIGNAL */
  function signed [Y_W-1:0] dc_round;
    input signed [ACC_W-1:0] acc;
    reg signed [ACC_W:0] sum;
    begin
      sum = {acc[ACC_W-1], acc} + 33'sd32768;
      dc_round = sum[ACC_W:16];
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function signed [DIFF_W-1:0] dc_diff;
    input signed [IQ_W-1:0] x;
    input signed [ACC_W-1:0] acc;
    begin
      dc_diff = {x[IQ_W-1], x, 16'd0} - {acc[ACC_W-1], acc};
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function signed [IQ_W-1:0] round_search;
    input signed [PROD_W-1:0] p;
    reg signed [ PROD_W-1:0] sum;
    reg signed [PROD_W-13:0] shifted;
    begin
      sum = p + 2048;
      shifted = sum[PROD_W-1:12];
      if (shifted > 32767) begin
        round_search = 16'sh7fff;
      end else if (shifted < -32768) begin
        round_search = 16'sh8000;
      end else begin
        round_search = shifted[IQ_W-1:0];
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  function signed [COND_W-1:0] round_cond;
    input signed [PROD_W-1:0] p;
    reg signed [PROD_W-1:0] sum;
    reg signed [PROD_W-COND_SHIFT-1:0] shifted;
    begin
      sum = p + (1 <<< (COND_SHIFT - 1));
      shifted = sum[PROD_W-1:COND_SHIFT];
      if (shifted > (1 <<< (COND_W - 1)) - 1) begin
        round_cond = {1'b0, {(COND_W - 1) {1'b1}}};
      end else if (shifted < -(1 <<< (COND_W - 1))) begin
        round_cond = {1'b1, {(COND_W - 1) {1'b0}}};
      end else begin
        round_cond = shifted[COND_W-1:0];
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // stage 1
  wire filter_off = (s_shift == {`MQR_SHIFT_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      v1_reg <= 1'b0;
    end else begin
      v1_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    lane1_reg   <= s_lane;
    time1_reg   <= s_time;
    fill1_reg   <= s_fill;
    gain1_reg   <= s_gain;
    shift1_reg  <= s_shift;
    x_i1_reg    <= s_fill ? {IQ_W{1'b0}} : x_i;
    x_q1_reg    <= s_fill ? {IQ_W{1'b0}} : x_q;
    acc_i1_reg  <= acc_i_read;
    acc_q1_reg  <= acc_q_read;
    dc_i1_reg   <= filter_off ? {Y_W{1'b0}} : dc_round(acc_i_read);
    dc_q1_reg   <= filter_off ? {Y_W{1'b0}} : dc_round(acc_q_read);
    diff_i1_reg <= dc_diff(x_i, acc_i_read);
    diff_q1_reg <= dc_diff(x_q, acc_q_read);
  end

  // stage 2 and accumulator update
  // a shift of at least 1 keeps the step inside the accumulator width
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DIFF_W-1:0] step_i = diff_i1_reg >>> shift1_reg;
  wire signed [DIFF_W-1:0] step_q = diff_q1_reg >>> shift1_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire off = (shift1_reg == {`MQR_SHIFT_W{1'b0}});
  wire update = v1_reg && !fill1_reg && !off;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam [`MQR_LANE_W-1:0] LANE_ID = lane;

      always @(posedge clk) begin
        if (!rst_n || !cfg_input_en[lane/NUM_ANTENNAS]) begin
          acc_i_reg[lane] <= {ACC_W{1'b0}};
          acc_q_reg[lane] <= {ACC_W{1'b0}};
        end else if (v1_reg && off && lane1_reg == LANE_ID) begin
          acc_i_reg[lane] <= {ACC_W{1'b0}};
          acc_q_reg[lane] <= {ACC_W{1'b0}};
        end else if (update && lane1_reg == LANE_ID) begin
          acc_i_reg[lane] <= acc_i1_reg + step_i[ACC_W-1:0];
          acc_q_reg[lane] <= acc_q1_reg + step_q[ACC_W-1:0];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      v2_reg <= 1'b0;
    end else begin
      v2_reg <= v1_reg;
    end
  end

  always @(posedge clk) begin
    lane2_reg <= lane1_reg;
    time2_reg <= time1_reg;
    fill2_reg <= fill1_reg;
    y_i2_reg  <= {x_i1_reg[IQ_W-1], x_i1_reg} - dc_i1_reg;
    y_q2_reg  <= {x_q1_reg[IQ_W-1], x_q1_reg} - dc_q1_reg;
  end

  // each gain product reads its own copy of the gain, so that a gain bit
  // drives one multiplier; the flat synthesis of the large build missed by
  // 44 ps behind the shared copy. keep stops synthesis from joining them
  (* keep *)
  always @(posedge clk) begin
    gain_i2_reg <= gain1_reg;
    gain_q2_reg <= gain1_reg;
  end

  // stage 3
  always @(posedge clk) begin
    if (!rst_n) begin
      v3_reg <= 1'b0;
    end else begin
      v3_reg <= v2_reg;
    end
  end

  always @(posedge clk) begin
    lane3_reg <= lane2_reg;
    time3_reg <= time2_reg;
    fill3_reg <= fill2_reg;
    p_i3_reg  <= y_i2_reg * $signed({1'b0, gain_i2_reg});
    p_q3_reg  <= y_q2_reg * $signed({1'b0, gain_q2_reg});
  end

  // stage 4
  always @(posedge clk) begin
    if (!rst_n) begin
      v4_reg <= 1'b0;
    end else begin
      v4_reg <= v3_reg;
    end
  end

  always @(posedge clk) begin
    lane4_reg <= lane3_reg;
    time4_reg <= time3_reg;
    fill4_reg <= fill3_reg;
    if (fill3_reg) begin
      data4_reg   <= {`MQR_COND_SAMPLE_W{1'b0}};
      search4_reg <= {`MQR_SAMPLE_W{1'b0}};
    end else begin
      data4_reg   <= {round_cond(p_q3_reg), round_cond(p_i3_reg)};
      search4_reg <= {round_search(p_q3_reg), round_search(p_i3_reg)};
    end
  end

  assign m_valid = v4_reg;
  assign m_lane = lane4_reg;
  assign m_data = data4_reg;
  assign m_search_data = search4_reg;
  assign m_time = time4_reg;
  assign m_fill = fill4_reg;

endmodule
