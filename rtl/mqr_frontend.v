`include "mqr_defs.vh"

module mqr_frontend #(
    parameter integer NUM_CARRIERS = 2,
    parameter integer NUM_ANTENNAS = 4
) (
    input wire clk,
    input wire rst_n,

    input wire [NUM_CARRIERS*NUM_ANTENNAS*`MQR_SAMPLE_W-1:0] s_axis_rx_tdata,
    input wire [NUM_CARRIERS*NUM_ANTENNAS-1:0] s_axis_rx_tvalid,
    output wire [NUM_CARRIERS*NUM_ANTENNAS-1:0] s_axis_rx_tready,

    input wire [NUM_CARRIERS-1:0] cfg_input_en,
    input wire [NUM_CARRIERS*`MQR_GAIN_W-1:0] cfg_gain,
    input wire [NUM_CARRIERS*`MQR_SHIFT_W-1:0] cfg_dc_shift,
    input wire [`MQR_CARRIER_W-1:0] cfg_search_carrier,
    input wire [NUM_CARRIERS*`MQR_BW_W-1:0] trk_rate,

    output wire m_fe_valid,
    input wire m_fe_ready,
    output wire [`MQR_LANE_W-1:0] m_fe_lane,
    output wire [`MQR_COND_SAMPLE_W-1:0] m_fe_data,
    output wire [`MQR_COUNT_W-1:0] m_fe_time,
    output wire m_fe_fill,
    output wire [NUM_CARRIERS-1:0] fe_tick,

    output wire m_srch_valid,
    output wire [`MQR_ANT_W-1:0] m_srch_ant,
    output wire [`MQR_SAMPLE_W-1:0] m_srch_data,
    output wire [`MQR_COUNT_W-1:0] m_srch_time,

    output wire [NUM_CARRIERS*NUM_ANTENNAS*`MQR_FIFO_LEVEL_W-1:0] fe_fifo_peak,
    output wire [NUM_CARRIERS*NUM_ANTENNAS-1:0] fe_overflow,
    output wire [NUM_CARRIERS-1:0] fe_busy
);

  localparam integer NC = NUM_CARRIERS;
  localparam integer NA = NUM_ANTENNAS;
  localparam integer LANES = NC * NA;
  localparam integer FIFO_DEPTH = 32;
  localparam integer LEVEL_W = `MQR_FIFO_LEVEL_W;
  localparam integer INDEX_W = `MQR_COUNT_W;
  localparam integer ENTRY_W = INDEX_W + `MQR_SAMPLE_W;
  localparam integer OUT_DEPTH = 16;
  localparam integer OUT_LEVEL_W = 5;
  localparam integer OUT_W = `MQR_LANE_W + `MQR_COND_SAMPLE_W + `MQR_COUNT_W + 1;
  localparam integer FLIGHT_W = 5;
  localparam integer HELD_W = 6;
  localparam integer TIME_W = `MQR_TIME_W;
  localparam integer FRAMES_W = `MQR_FRAME_CNT_W;
  localparam integer ANT_BITS = $clog2(NA);
  localparam integer LANE_BITS = $clog2(LANES);
  localparam integer MAX_NC = `MQR_MAX_CARRIERS;
  localparam integer LAST_ANT_INDEX = NA - 1;
  localparam [`MQR_ANT_W-1:0] LAST_ANT = LAST_ANT_INDEX[`MQR_ANT_W-1:0];
  localparam integer LAST_CARRIER_INDEX = NC - 1;
  localparam [`MQR_CARRIER_W-1:0] LAST_CARRIER = LAST_CARRIER_INDEX[`MQR_CARRIER_W-1:0];

  // input fifos and the input and issue indices of every lane
  wire [        LANES-1:0] fifo_in_ready;
  wire [        LANES-1:0] fifo_out_valid;
  wire [LANES*ENTRY_W-1:0] fifo_out_entry;
  wire [LANES*LEVEL_W-1:0] fifo_level;
  wire [        LANES-1:0] fifo_pop;
  wire [        LANES-1:0] lane_enable;
  wire [        LANES-1:0] lane_owes;
  wire [        LANES-1:0] lane_fill;

  reg  [      INDEX_W-1:0] in_index_reg   [0:LANES-1];
  reg  [      INDEX_W-1:0] out_index_reg  [0:LANES-1];
  reg  [      LEVEL_W-1:0] peak_reg       [0:LANES-1];
  reg  [        LANES-1:0] overflow_reg;
  reg  [           NC-1:0] tick_reg;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire accept = s_axis_rx_tvalid[lane] && s_axis_rx_tready[lane];
      wire write = accept && fifo_in_ready[lane];
      wire drop = accept && !fifo_in_ready[lane];
      wire [LEVEL_W-1:0] level = fifo_level[lane*LEVEL_W+:LEVEL_W];
      wire [INDEX_W-1:0] head_index = fifo_out_entry[lane*ENTRY_W+`MQR_SAMPLE_W+:INDEX_W];

      assign lane_enable[lane] = cfg_input_en[lane/NA];
      assign s_axis_rx_tready[lane] = rst_n && lane_enable[lane];

      mqr_fifo #(
          .DEPTH(FIFO_DEPTH),
          .WIDTH(ENTRY_W)
      ) u_fifo (
          .clk    (clk),
          .rst_n  (rst_n),
          .clear  (!lane_enable[lane]),
          .s_valid(write),
          .s_ready(fifo_in_ready[lane]),
          .s_data ({in_index_reg[lane], s_axis_rx_tdata[lane*`MQR_SAMPLE_W+:`MQR_SAMPLE_W]}),
          .m_valid(fifo_out_valid[lane]),
          .m_ready(fifo_pop[lane]),
          .m_data (fifo_out_entry[lane*ENTRY_W+:ENTRY_W]),
          .level  (fifo_level[lane*LEVEL_W+:LEVEL_W])
      );

      always @(posedge clk) begin
        if (!rst_n || !lane_enable[lane]) begin
          in_index_reg[lane] <= {INDEX_W{1'b0}};
          peak_reg[lane]     <= {LEVEL_W{1'b0}};
          overflow_reg[lane] <= 1'b0;
        end else begin
          if (accept) begin
            in_index_reg[lane] <= in_index_reg[lane] + 1'b1;
          end
          if (level > peak_reg[lane]) begin
            peak_reg[lane] <= level;
          end
          overflow_reg[lane] <= drop;
        end
      end

      assign fe_fifo_peak[lane*LEVEL_W+:LEVEL_W] = peak_reg[lane];

      // a dropped sample is owed as a fill, also when no later sample follows it
      assign lane_owes[lane] = out_index_reg[lane] != in_index_reg[lane];
      assign lane_fill[lane] = !fifo_out_valid[lane] || (head_index != out_index_reg[lane]);
    end
  endgenerate

  assign fe_overflow = overflow_reg;

  // antenna 0 handshakes
  integer carrier_index;
  always @(posedge clk) begin
    for (carrier_index = 0; carrier_index < NC; carrier_index = carrier_index + 1) begin
      if (!rst_n) begin
        tick_reg[carrier_index] <= 1'b0;
      end else begin
        tick_reg[carrier_index] <= s_axis_rx_tvalid[carrier_index*NA] && s_axis_rx_tready[carrier_index*NA];
      end
    end
  end

  assign fe_tick = tick_reg;

  function [`MQR_LANE_W-1:0] lane_of;
    input [`MQR_CARRIER_W-1:0] carrier;
    input [`MQR_ANT_W-1:0] ant;
    begin
      lane_of = ({{(`MQR_LANE_W - `MQR_CARRIER_W) {1'b0}}, carrier} << ANT_BITS)
          | {{(`MQR_LANE_W - `MQR_ANT_W) {1'b0}}, ant};
    end
  endfunction

  // group issue
  reg issuing_reg;
  reg [`MQR_CARRIER_W-1:0] issue_carrier_reg;
  reg [`MQR_ANT_W-1:0] issue_ant_reg;
  reg [`MQR_CARRIER_W-1:0] last_carrier_reg;
  reg [`MQR_COUNT_W-1:0] stamp_reg;
  reg [`MQR_COUNT_W-1:0] count_reg[0:NC-1];
  reg [FLIGHT_W-1:0] in_flight_reg;

  wire [OUT_LEVEL_W-1:0] out_level;
  wire [NC-1:0] carrier_ready;
  wire room = ({1'b0, out_level} + {1'b0, in_flight_reg} + NA[5:0]) <= 6'd16;

  generate
    for (lane = 0; lane < NC; lane = lane + 1) begin : g_ready
      assign carrier_ready[lane] = cfg_input_en[lane] && (&lane_owes[lane*NA+:NA]);
    end
  endgenerate

  // carriers take turns when both are ready
  reg                      start;
  reg [`MQR_CARRIER_W-1:0] start_carrier;
  always @(*) begin
    start         = 1'b0;
    start_carrier = {`MQR_CARRIER_W{1'b0}};
    if (!issuing_reg && room) begin
      if (NC > 1 && carrier_ready[NC-1] && (last_carrier_reg == 0 || !carrier_ready[0])) begin
        start         = 1'b1;
        start_carrier = LAST_CARRIER;
      end else if (carrier_ready[0]) begin
        start = 1'b1;
      end
    end
  end

  // per-carrier values padded to the widest build, so that a carrier index never reads past the end
  wire [MAX_NC*`MQR_COUNT_W-1:0] count_padded;
  wire [MAX_NC*`MQR_BW_W-1:0] rate_padded;
  wire [MAX_NC*`MQR_GAIN_W-1:0] gain_padded;
  wire [MAX_NC*`MQR_SHIFT_W-1:0] shift_padded;
  wire [MAX_NC-1:0] input_en_padded;

  wire issue = start || issuing_reg;
  wire [`MQR_CARRIER_W-1:0] issue_carrier = issuing_reg ? issue_carrier_reg : start_carrier;
  wire [`MQR_ANT_W-1:0] issue_ant = issuing_reg ? issue_ant_reg : {`MQR_ANT_W{1'b0}};
  wire [`MQR_LANE_W-1:0] issue_lane = lane_of(issue_carrier, issue_ant);
  wire [LANE_BITS-1:0] issue_slot = issue_lane[LANE_BITS-1:0];
  wire [ENTRY_W-1:0] head_entry = fifo_out_entry[issue_slot*ENTRY_W+:ENTRY_W];
  wire issue_fill = lane_fill[issue_slot];
  wire group_end = issue && (issue_ant == LAST_ANT);
  wire issue_head = (issue_ant == {`MQR_ANT_W{1'b0}});
  wire [`MQR_COUNT_W-1:0] issue_count = count_padded[issue_carrier*`MQR_COUNT_W+:`MQR_COUNT_W];
  wire [`MQR_COUNT_W-1:0] issue_stamp = issue_head ? issue_count : stamp_reg;
  wire [`MQR_BW_W-1:0] issue_rate = rate_padded[issue_carrier*`MQR_BW_W+:`MQR_BW_W];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_pop
      wire issue_here = issue && issue_lane == lane;

      assign fifo_pop[lane] = issue_here && !lane_fill[lane];

      always @(posedge clk) begin
        if (!rst_n) begin
          out_index_reg[lane] <= {INDEX_W{1'b0}};
        end else if (!cfg_input_en[lane/NA]) begin
          out_index_reg[lane] <= {INDEX_W{1'b0}};
        end else if (issue_here) begin
          out_index_reg[lane] <= out_index_reg[lane] + 1'b1;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      issuing_reg       <= 1'b0;
      issue_carrier_reg <= {`MQR_CARRIER_W{1'b0}};
      issue_ant_reg     <= {`MQR_ANT_W{1'b0}};
      last_carrier_reg  <= {`MQR_CARRIER_W{1'b0}};
    end else begin
      if (start) begin
        issue_carrier_reg <= start_carrier;
        last_carrier_reg  <= start_carrier;
      end
      if (group_end) begin
        issuing_reg   <= 1'b0;
        issue_ant_reg <= {`MQR_ANT_W{1'b0}};
      end else if (issue) begin
        issuing_reg   <= 1'b1;
        issue_ant_reg <= issue_ant + 1'b1;
      end
    end
  end

  // sample counter per carrier
  function [`MQR_COUNT_W-1:0] advance;
    input [`MQR_COUNT_W-1:0] count;
    input [`MQR_BW_W-1:0] rate;
    reg [TIME_W:0] sum;
    reg [4:0] period;
    begin
      case (rate)
        `MQR_BW_1M4: period = 5'd16;
        `MQR_BW_3M: period = 5'd8;
        `MQR_BW_5M: period = 5'd4;
        `MQR_BW_10M: period = 5'd2;
        default: period = 5'd1;
      endcase
      sum = {1'b0, count[0+:TIME_W]} + {15'd0, period};
      if (sum >= 20'd307200) begin
        advance = {count[TIME_W+:FRAMES_W] + 1'b1, sum[TIME_W-1:0] - 19'd307200};
      end else begin
        advance = {count[TIME_W+:FRAMES_W], sum[TIME_W-1:0]};
      end
    end
  endfunction

  always @(posedge clk) begin
    for (carrier_index = 0; carrier_index < NC; carrier_index = carrier_index + 1) begin
      if (!rst_n || !cfg_input_en[carrier_index]) begin
        count_reg[carrier_index] <= {`MQR_COUNT_W{1'b0}};
      end else if (issue && issue_head && issue_carrier == carrier_index[`MQR_CARRIER_W-1:0]) begin
        count_reg[carrier_index] <= advance(count_reg[carrier_index], issue_rate);
      end
    end
  end

  always @(posedge clk) begin
    if (issue && issue_head) begin
      stamp_reg <= issue_count;
    end
  end

  // a carrier that the build lacks reads as disabled
  generate
    for (lane = 0; lane < MAX_NC; lane = lane + 1) begin : g_pad
      if (lane < NC) begin : g_present
        assign input_en_padded[lane] = cfg_input_en[lane];
        assign count_padded[lane*`MQR_COUNT_W+:`MQR_COUNT_W] = count_reg[lane];
        assign rate_padded[lane*`MQR_BW_W+:`MQR_BW_W] = trk_rate[lane*`MQR_BW_W+:`MQR_BW_W];
        assign gain_padded[lane*`MQR_GAIN_W+:`MQR_GAIN_W] = cfg_gain[lane*`MQR_GAIN_W+:`MQR_GAIN_W];
        assign shift_padded[lane*`MQR_SHIFT_W+:`MQR_SHIFT_W] = cfg_dc_shift[lane*`MQR_SHIFT_W+:`MQR_SHIFT_W];
      end else begin : g_absent
        assign input_en_padded[lane] = 1'b0;
        assign count_padded[lane*`MQR_COUNT_W+:`MQR_COUNT_W] = {`MQR_COUNT_W{1'b0}};
        assign rate_padded[lane*`MQR_BW_W+:`MQR_BW_W] = `MQR_BW_20M;
        assign gain_padded[lane*`MQR_GAIN_W+:`MQR_GAIN_W] = {`MQR_GAIN_W{1'b0}};
        assign shift_padded[lane*`MQR_SHIFT_W+:`MQR_SHIFT_W] = {`MQR_SHIFT_W{1'b0}};
      end
    end
  endgenerate

  // issue register
  reg                     iss_valid_reg;
  reg [  `MQR_LANE_W-1:0] iss_lane_reg;
  reg [`MQR_SAMPLE_W-1:0] iss_data_reg;
  reg [ `MQR_COUNT_W-1:0] iss_time_reg;
  reg                     iss_fill_reg;
  reg [  `MQR_GAIN_W-1:0] iss_gain_reg;
  reg [ `MQR_SHIFT_W-1:0] iss_shift_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      iss_valid_reg <= 1'b0;
    end else begin
      iss_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    iss_lane_reg  <= issue_lane;
    iss_data_reg  <= issue_fill ? {`MQR_SAMPLE_W{1'b0}} : head_entry[0+:`MQR_SAMPLE_W];
    iss_time_reg  <= issue_stamp;
    iss_fill_reg  <= issue_fill;
    iss_gain_reg  <= gain_padded[issue_carrier*`MQR_GAIN_W+:`MQR_GAIN_W];
    iss_shift_reg <= shift_padded[issue_carrier*`MQR_SHIFT_W+:`MQR_SHIFT_W];
  end

  // conditioning datapath
  wire                          dp_valid;
  wire [       `MQR_LANE_W-1:0] dp_lane;
  wire [`MQR_COND_SAMPLE_W-1:0] dp_data;
  wire [     `MQR_SAMPLE_W-1:0] dp_search_data;
  wire [      `MQR_COUNT_W-1:0] dp_time;
  wire                          dp_fill;

  mqr_fe_datapath #(
      .NUM_CARRIERS(NC),
      .NUM_ANTENNAS(NA)
  ) u_datapath (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_input_en (cfg_input_en),
      .s_valid      (iss_valid_reg),
      .s_lane       (iss_lane_reg),
      .s_data       (iss_data_reg),
      .s_time       (iss_time_reg),
      .s_fill       (iss_fill_reg),
      .s_gain       (iss_gain_reg),
      .s_shift      (iss_shift_reg),
      .m_valid      (dp_valid),
      .m_lane       (dp_lane),
      .m_data       (dp_data),
      .m_search_data(dp_search_data),
      .m_time       (dp_time),
      .m_fill       (dp_fill)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      in_flight_reg <= {FLIGHT_W{1'b0}};
    end else begin
      in_flight_reg <= in_flight_reg + {{(FLIGHT_W - 1) {1'b0}}, issue} - {{(FLIGHT_W - 1) {1'b0}}, dp_valid};
    end
  end

  // output fifo, never full by the issue rule
  wire [OUT_W-1:0] out_entry;
  /* verilator lint_off UNUSEDSIGNAL */
  wire             out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  mqr_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(OUT_W)
  ) u_out_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (1'b0),
      .s_valid(dp_valid),
      .s_ready(out_in_ready),
      .s_data ({dp_fill, dp_time, dp_data, dp_lane}),
      .m_valid(m_fe_valid),
      .m_ready(m_fe_ready),
      .m_data (out_entry),
      .level  (out_level)
  );

  assign m_fe_lane = out_entry[0+:`MQR_LANE_W];
  assign m_fe_data = out_entry[`MQR_LANE_W+:`MQR_COND_SAMPLE_W];
  assign m_fe_time = out_entry[`MQR_LANE_W+`MQR_COND_SAMPLE_W+:`MQR_COUNT_W];
  assign m_fe_fill = out_entry[OUT_W-1];

  // carrier occupancy for the drain
  reg [HELD_W-1:0] held_reg[0:NC-1];
  wire [`MQR_CARRIER_W-1:0] out_carrier = m_fe_lane[ANT_BITS+:`MQR_CARRIER_W];

  always @(posedge clk) begin
    for (carrier_index = 0; carrier_index < NC; carrier_index = carrier_index + 1) begin
      if (!rst_n) begin
        held_reg[carrier_index] <= {HELD_W{1'b0}};
      end else begin
        held_reg[carrier_index] <= held_reg[carrier_index]
            + {{(HELD_W - 1) {1'b0}}, issue && issue_carrier == carrier_index[`MQR_CARRIER_W-1:0]}
            - {{(HELD_W - 1) {1'b0}}, m_fe_valid && m_fe_ready && out_carrier == carrier_index[`MQR_CARRIER_W-1:0]};
      end
    end
  end

  generate
    for (lane = 0; lane < NC; lane = lane + 1) begin : g_busy
      assign fe_busy[lane] = (|fifo_out_valid[lane*NA+:NA]) || (|lane_owes[lane*NA+:NA])
          || (issuing_reg && issue_carrier_reg == lane)
          || (held_reg[lane] != {HELD_W{1'b0}});
    end
  endgenerate

  // search chain. A change of carrier, rate or enable stops the chain taking
  // groups; the flush waits for the group being fed and for the stages to pass
  // on their outputs, so that no output time is cut and every antenna restarts
  // on the same input sample. The request is held until its flush, because a
  // drain can end before the stages are empty.
  reg [`MQR_CARRIER_W-1:0] request_carrier_reg;
  reg [`MQR_BW_W-1:0] request_rate_reg;
  reg request_enable_reg;
  reg [`MQR_CARRIER_W-1:0] chain_carrier_reg;
  reg [`MQR_BW_W-1:0] chain_rate_reg;
  reg feeding_reg;
  reg flush_pending_reg;
  wire chain_idle;

  wire [`MQR_CARRIER_W-1:0] dp_lane_carrier = dp_lane[ANT_BITS+:`MQR_CARRIER_W];
  wire [`MQR_ANT_W-1:0] dp_lane_ant = {{(`MQR_ANT_W - ANT_BITS) {1'b0}}, dp_lane[ANT_BITS-1:0]};
  wire flush_change = !request_enable_reg || (request_carrier_reg != chain_carrier_reg)
      || (request_rate_reg != chain_rate_reg);
  wire flush_request = flush_change || flush_pending_reg;
  wire search_flush = flush_request && !feeding_reg && chain_idle;
  wire chain_beat = dp_valid && (dp_lane_carrier == chain_carrier_reg);
  wire chain_head = chain_beat && (dp_lane_ant == {`MQR_ANT_W{1'b0}}) && !flush_request;
  wire search_input = chain_beat && (feeding_reg || chain_head);

  always @(posedge clk) begin
    if (!rst_n) begin
      request_carrier_reg <= {`MQR_CARRIER_W{1'b0}};
      request_rate_reg    <= `MQR_BW_20M;
      request_enable_reg  <= 1'b0;
      chain_carrier_reg   <= {`MQR_CARRIER_W{1'b0}};
      chain_rate_reg      <= `MQR_BW_20M;
      feeding_reg         <= 1'b0;
      flush_pending_reg   <= 1'b0;
    end else begin
      request_carrier_reg <= cfg_search_carrier;
      request_rate_reg    <= rate_padded[cfg_search_carrier*`MQR_BW_W+:`MQR_BW_W];
      request_enable_reg  <= input_en_padded[cfg_search_carrier];
      if (search_flush) begin
        chain_carrier_reg <= request_carrier_reg;
        chain_rate_reg    <= request_rate_reg;
      end
      if (search_input) begin
        feeding_reg <= (dp_lane_ant != LAST_ANT);
      end
      flush_pending_reg <= flush_request && !search_flush;
    end
  end

  mqr_fe_search #(
      .NUM_ANTENNAS(NA)
  ) u_search (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (search_flush),
      .rate   (chain_rate_reg),
      .s_valid(search_input),
      .s_ant  (dp_lane_ant),
      .s_data (dp_search_data),
      .s_time (dp_time),
      .idle   (chain_idle),
      .m_valid(m_srch_valid),
      .m_ant  (m_srch_ant),
      .m_data (m_srch_data),
      .m_time (m_srch_time)
  );

endmodule
