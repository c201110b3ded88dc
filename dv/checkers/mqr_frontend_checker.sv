`include "mqr_defs.vh"

module mqr_frontend_checker #(
    parameter int NUM_CARRIERS = 2,
    parameter int NUM_ANTENNAS = 4,
    parameter int ENTRY_W = `MQR_COUNT_W + `MQR_SAMPLE_W
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic [        NUM_CARRIERS*NUM_ANTENNAS-1:0] s_axis_rx_tvalid,
    input logic [        NUM_CARRIERS*NUM_ANTENNAS-1:0] s_axis_rx_tready,
    input logic [                     NUM_CARRIERS-1:0] cfg_input_en,
    input logic                                         m_fe_valid,
    input logic                                         m_fe_ready,
    input logic [                      `MQR_LANE_W-1:0] m_fe_lane,
    input logic [               `MQR_COND_SAMPLE_W-1:0] m_fe_data,
    input logic [                     `MQR_COUNT_W-1:0] m_fe_time,
    input logic                                         m_fe_fill,
    input logic                                         m_srch_valid,
    input logic [                       `MQR_ANT_W-1:0] m_srch_ant,
    input logic [        NUM_CARRIERS*NUM_ANTENNAS-1:0] fe_overflow,
    input logic [        NUM_CARRIERS*NUM_ANTENNAS-1:0] fifo_in_ready,
    input logic                                         dp_valid,
    input logic [               `MQR_COND_SAMPLE_W-1:0] dp_data,
    input logic [                    `MQR_SAMPLE_W-1:0] dp_search_data,
    input logic                                         dp_fill,
    input logic                                         out_in_ready,
    input logic [                                  4:0] in_flight,
    input logic [        NUM_CARRIERS*NUM_ANTENNAS-1:0] fifo_out_valid,
    input logic [                     `MQR_COUNT_W-1:0] in_index        [NUM_CARRIERS*NUM_ANTENNAS],
    input logic [                     `MQR_COUNT_W-1:0] out_index       [NUM_CARRIERS*NUM_ANTENNAS],
    input logic [NUM_CARRIERS*NUM_ANTENNAS*ENTRY_W-1:0] fifo_out_entry,
    input logic                                         issuing,
    input logic                                         flush_request,
    input logic                                         search_flush,
    input logic                                         search_input,
    input logic                                         feeding,
    input logic                                         chain_idle
);

  localparam int LANES = NUM_CARRIERS * NUM_ANTENNAS;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // input handshake
  a_tready_reset :
  assert property (disable iff (1'b0) !rst_n |-> s_axis_rx_tready == '0);
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_tready :
    assert property (s_axis_rx_tready[lane] == cfg_input_en[lane/NUM_ANTENNAS]);
    a_drop_full :
    assert property (fe_overflow[lane] |-> $past(s_axis_rx_tvalid[lane] && !fifo_in_ready[lane]));

    // the head of the fifo lies between the issued and the input index, so
    // every slot before it that was not written is owed as a fill
    wire [`MQR_COUNT_W-1:0] head_index = fifo_out_entry[lane*ENTRY_W+`MQR_SAMPLE_W+:`MQR_COUNT_W];
    wire [`MQR_COUNT_W-1:0] head_ahead = head_index - out_index[lane];
    wire [`MQR_COUNT_W-1:0] input_ahead = in_index[lane] - out_index[lane];

    a_head_between :
    assert property (fifo_out_valid[lane] |-> head_ahead < input_ahead);

    // the lanes of a carrier have issued the same number of samples between groups
    a_lanes_aligned :
    assert property (!issuing && cfg_input_en[lane/NUM_ANTENNAS] |->
        out_index[lane] == out_index[(lane/NUM_ANTENNAS)*NUM_ANTENNAS]);
  end

  // fe stream
  a_fe_stable :
  assert property (m_fe_valid && !m_fe_ready |=> m_fe_valid && $stable(
      {m_fe_lane, m_fe_data, m_fe_time, m_fe_fill}
  ));
  a_fill_zero :
  assert property (m_fe_valid && m_fe_fill |-> m_fe_data == '0);
  a_time_range :
  assert property (m_fe_valid |-> m_fe_time[`MQR_TIME_W-1:0] < `MQR_FRAME_TS);
  a_out_room :
  assert property (dp_valid |-> out_in_ready);

  // both words come from one product, so the search word lies within 1/2 +
  // 1/16 input LSB of the conditioned one, and up to 7/8 LSB off where both
  // saturate at the top
  function automatic int unsigned search_gap(input logic signed [`MQR_COND_W-1:0] cond,
                                             input logic signed [`MQR_IQ_W-1:0] search);
    int gap = 8 * int'(search) - int'(cond);
    return (gap < 0) ? -gap : gap;
  endfunction

  wire signed [`MQR_COND_W-1:0] cond_i = dp_data[0+:`MQR_COND_W];
  wire signed [`MQR_COND_W-1:0] cond_q = dp_data[`MQR_COND_W+:`MQR_COND_W];
  wire signed [`MQR_IQ_W-1:0] search_i = dp_search_data[0+:`MQR_IQ_W];
  wire signed [`MQR_IQ_W-1:0] search_q = dp_search_data[`MQR_IQ_W+:`MQR_IQ_W];
  wire [2:0] gap_limit_i = (cond_i > 19'sd262136) ? 3'd7 : 3'd4;
  wire [2:0] gap_limit_q = (cond_q > 19'sd262136) ? 3'd7 : 3'd4;

  wire copy_i = search_gap(cond_i, search_i) <= gap_limit_i;
  wire copy_q = search_gap(cond_q, search_q) <= gap_limit_q;

  a_search_copy :
  assert property (dp_valid |-> copy_i && copy_q);
  a_search_fill :
  assert property (dp_valid && dp_fill |-> dp_data == '0 && dp_search_data == '0);
  a_flight_bound :
  assert property (in_flight <= 5'd16);

  // groups leave whole: antennas in order with one time stamp
  logic                    expect_next_reg;
  logic [ `MQR_LANE_W-1:0] next_lane_reg;
  logic [`MQR_COUNT_W-1:0] group_time_reg;
  wire                     fe_move = m_fe_valid && m_fe_ready;
  wire                     group_tail = (m_fe_lane % NUM_ANTENNAS) == NUM_ANTENNAS - 1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_next_reg <= 1'b0;
    end else if (fe_move) begin
      expect_next_reg <= !group_tail;
      next_lane_reg   <= m_fe_lane + 1'b1;
      group_time_reg  <= m_fe_time;
    end
  end

  a_group_lane :
  assert property (fe_move && expect_next_reg |-> m_fe_lane == next_lane_reg && m_fe_time == group_time_reg);
  a_group_head :
  assert property (fe_move && !expect_next_reg |-> (m_fe_lane % NUM_ANTENNAS) == 0);

  // search antennas leave in consecutive cycles in ascending order
  a_srch_order :
  assert property (m_srch_valid && m_srch_ant != NUM_ANTENNAS - 1 |=> m_srch_valid && m_srch_ant == $past(
      m_srch_ant
  ) + 1'b1);
  a_srch_head :
  assert property (m_srch_valid && m_srch_ant != 0 |-> $past(m_srch_valid));

  // the chain takes whole groups and is flushed only between them, while no
  // stage holds an output
  a_chain_group :
  assert property (feeding |-> search_input);
  a_flush_between :
  assert property (search_flush |-> !feeding && !search_input && chain_idle);

  // a request is flushed within 20 cycles of the input change, which it sees one cycle late
  a_flush_bound :
  assert property (flush_request |-> ##[0:19] search_flush);

endmodule

bind mqr_frontend mqr_frontend_checker #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .NUM_ANTENNAS(NUM_ANTENNAS)
) u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axis_rx_tvalid(s_axis_rx_tvalid),
    .s_axis_rx_tready(s_axis_rx_tready),
    .cfg_input_en    (cfg_input_en),
    .m_fe_valid      (m_fe_valid),
    .m_fe_ready      (m_fe_ready),
    .m_fe_lane       (m_fe_lane),
    .m_fe_data       (m_fe_data),
    .m_fe_time       (m_fe_time),
    .m_fe_fill       (m_fe_fill),
    .m_srch_valid    (m_srch_valid),
    .m_srch_ant      (m_srch_ant),
    .fe_overflow     (fe_overflow),
    .fifo_in_ready   (fifo_in_ready),
    .dp_valid        (dp_valid),
    .dp_data         (dp_data),
    .dp_search_data  (dp_search_data),
    .dp_fill         (dp_fill),
    .out_in_ready    (out_in_ready),
    .in_flight       (in_flight_reg),
    .fifo_out_valid  (fifo_out_valid),
    .in_index        (in_index_reg),
    .out_index       (out_index_reg),
    .fifo_out_entry  (fifo_out_entry),
    .issuing         (issuing_reg),
    .flush_request   (flush_request),
    .search_flush    (search_flush),
    .search_input    (search_input),
    .feeding         (feeding_reg),
    .chain_idle      (chain_idle)
);
