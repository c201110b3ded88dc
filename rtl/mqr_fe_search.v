`include "mqr_defs.vh"

module mqr_fe_search #(
    parameter integer NUM_ANTENNAS = 4
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire [`MQR_BW_W-1:0] rate,

    input wire                     s_valid,
    input wire [   `MQR_ANT_W-1:0] s_ant,
    input wire [`MQR_SAMPLE_W-1:0] s_data,
    input wire [ `MQR_COUNT_W-1:0] s_time,

    output wire                     m_valid,
    output wire [   `MQR_ANT_W-1:0] m_ant,
    output wire [`MQR_SAMPLE_W-1:0] m_data,
    output wire [ `MQR_COUNT_W-1:0] m_time,
    output wire                     idle
);

  localparam integer STAGES = 4;
  localparam integer TIME_W = `MQR_TIME_W;
  localparam integer FRAMES_W = `MQR_FRAME_CNT_W;

  wire [                              STAGES:0] valid;
  wire [      STAGES*`MQR_ANT_W+`MQR_ANT_W-1:0] ant;
  wire [STAGES*`MQR_SAMPLE_W+`MQR_SAMPLE_W-1:0] data;
  wire [  STAGES*`MQR_COUNT_W+`MQR_COUNT_W-1:0] stamp;
  wire [                            STAGES-1:0] stage_busy;

  assign valid[0] = s_valid;
  assign ant[0+:`MQR_ANT_W] = s_ant;
  assign data[0+:`MQR_SAMPLE_W] = s_data;
  assign stamp[0+:`MQR_COUNT_W] = s_time;

  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      mqr_fe_halfband #(
          .NUM_ANTENNAS(NUM_ANTENNAS)
      ) u_halfband (
          .clk    (clk),
          .rst_n  (rst_n),
          .flush  (flush),
          .s_valid(valid[stage]),
          .s_ant  (ant[stage*`MQR_ANT_W+:`MQR_ANT_W]),
          .s_data (data[stage*`MQR_SAMPLE_W+:`MQR_SAMPLE_W]),
          .s_time (stamp[stage*`MQR_COUNT_W+:`MQR_COUNT_W]),
          .m_valid(valid[stage+1]),
          .m_ant  (ant[(stage+1)*`MQR_ANT_W+:`MQR_ANT_W]),
          .m_data (data[(stage+1)*`MQR_SAMPLE_W+:`MQR_SAMPLE_W]),
          .m_time (stamp[(stage+1)*`MQR_COUNT_W+:`MQR_COUNT_W]),
          .busy   (stage_busy[stage])
      );
    end
  endgenerate

  assign idle = !(|stage_busy);

  // stage count and group delay by bandwidth
  reg [2:0] stages_used;
  reg [6:0] delay_ts;
  always @(*) begin
    case (rate)
      `MQR_BW_1M4: begin
        stages_used = 3'd0;
        delay_ts    = 7'd0;
      end
      `MQR_BW_3M: begin
        stages_used = 3'd1;
        delay_ts    = 7'd40;
      end
      `MQR_BW_5M: begin
        stages_used = 3'd2;
        delay_ts    = 7'd60;
      end
      `MQR_BW_10M: begin
        stages_used = 3'd3;
        delay_ts    = 7'd70;
      end
      default: begin
        stages_used = 3'd4;
        delay_ts    = 7'd75;
      end
    endcase
  end

  // output tap
  reg                            tap_valid_reg;
  reg        [   `MQR_ANT_W-1:0] tap_ant_reg;
  reg        [`MQR_SAMPLE_W-1:0] tap_data_reg;
  reg        [     FRAMES_W-1:0] tap_frame_reg;
  reg signed [         TIME_W:0] tap_time_reg;

  // chain output select
  reg                            tap_valid;
  reg        [   `MQR_ANT_W-1:0] tap_ant;
  reg        [`MQR_SAMPLE_W-1:0] tap_data;
  reg        [ `MQR_COUNT_W-1:0] tap_stamp;

  always @(*) begin
    case (stages_used)
      3'd0: begin
        tap_valid = valid[0];
        tap_ant   = ant[0+:`MQR_ANT_W];
        tap_data  = data[0+:`MQR_SAMPLE_W];
        tap_stamp = stamp[0+:`MQR_COUNT_W];
      end
      3'd1: begin
        tap_valid = valid[1];
        tap_ant   = ant[`MQR_ANT_W+:`MQR_ANT_W];
        tap_data  = data[`MQR_SAMPLE_W+:`MQR_SAMPLE_W];
        tap_stamp = stamp[`MQR_COUNT_W+:`MQR_COUNT_W];
      end
      3'd2: begin
        tap_valid = valid[2];
        tap_ant   = ant[2*`MQR_ANT_W+:`MQR_ANT_W];
        tap_data  = data[2*`MQR_SAMPLE_W+:`MQR_SAMPLE_W];
        tap_stamp = stamp[2*`MQR_COUNT_W+:`MQR_COUNT_W];
      end
      3'd3: begin
        tap_valid = valid[3];
        tap_ant   = ant[3*`MQR_ANT_W+:`MQR_ANT_W];
        tap_data  = data[3*`MQR_SAMPLE_W+:`MQR_SAMPLE_W];
        tap_stamp = stamp[3*`MQR_COUNT_W+:`MQR_COUNT_W];
      end
      default: begin
        tap_valid = valid[4];
        tap_ant   = ant[4*`MQR_ANT_W+:`MQR_ANT_W];
        tap_data  = data[4*`MQR_SAMPLE_W+:`MQR_SAMPLE_W];
        tap_stamp = stamp[4*`MQR_COUNT_W+:`MQR_COUNT_W];
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tap_valid_reg <= 1'b0;
    end else begin
      tap_valid_reg <= tap_valid;
    end
  end

  always @(posedge clk) begin
    tap_ant_reg   <= tap_ant;
    tap_data_reg  <= tap_data;
    tap_frame_reg <= tap_stamp[TIME_W+:FRAMES_W];
    tap_time_reg  <= $signed({1'b0, tap_stamp[0+:TIME_W]}) - $signed({13'd0, delay_ts});
  end

  // remove the group delay, borrowing from the frame count
  reg                      out_valid_reg;
  reg  [   `MQR_ANT_W-1:0] out_ant_reg;
  reg  [`MQR_SAMPLE_W-1:0] out_data_reg;
  reg  [ `MQR_COUNT_W-1:0] out_time_reg;

  wire [       TIME_W-1:0] wrapped_time = tap_time_reg[TIME_W-1:0] + 19'd307200;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= tap_valid_reg;
    end
  end

  always @(posedge clk) begin
    out_ant_reg  <= tap_ant_reg;
    out_data_reg <= tap_data_reg;
    if (tap_time_reg < 0) begin
      out_time_reg <= {tap_frame_reg - 1'b1, wrapped_time};
    end else begin
      out_time_reg <= {tap_frame_reg, tap_time_reg[TIME_W-1:0]};
    end
  end

  assign m_valid = out_valid_reg;
  assign m_ant   = out_ant_reg;
  assign m_data  = out_data_reg;
  assign m_time  = out_time_reg;

endmodule
