`include "mqr_defs.vh"

module mqr_rx_checker #(
    parameter int NUM_CARRIERS = 2,
    parameter int NUM_ANTENNAS = 4
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [NUM_CARRIERS*NUM_ANTENNAS-1:0] s_axis_rx_tready,
    input logic                                 m_axis_llr_tvalid,
    input logic                                 m_axis_llr_tready,
    input logic [          `MQR_LLR_USER_W-1:0] m_axis_llr_tuser,
    input logic                                 s_axil_awready,
    input logic                                 s_axil_wready,
    input logic                                 s_axil_arready,
    input logic                                 s_axil_bvalid,
    input logic                                 s_axil_rvalid,
    input logic                                 irq,
    input logic [             NUM_CARRIERS-1:0] cfg_input_en
);

  localparam int LANES = NUM_CARRIERS * NUM_ANTENNAS;

  default clocking @(posedge clk);
  endclocking

  // nothing is accepted or offered in reset
  a_rx_ready_reset :
  assert property (!rst_n |-> s_axis_rx_tready == '0);
  a_axil_ready_reset :
  assert property (!rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);
  a_axil_ready_after_reset :
  assert property ($rose(rst_n) |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);
  a_axil_valid_reset :
  assert property (!rst_n |-> !s_axil_bvalid && !s_axil_rvalid && !irq);
  a_llr_valid_reset :
  assert property (!rst_n |-> !m_axis_llr_tvalid);

  // a lane takes no sample while its carrier is disabled or draining
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_rx_ready_drain :
    assert property (!cfg_input_en[lane/NUM_ANTENNAS] |-> !s_axis_rx_tready[lane]);
  end

  // after a drain no group of the carrier starts on the bus but one whose
  // first beat the output stage may already hold. The sink checks the rest.
  wire  llr_held = m_axis_llr_tvalid && !m_axis_llr_tready;
  logic held_reg;

  always_ff @(posedge clk) begin
    held_reg <= rst_n && llr_held;
  end

  wire llr_group_start = m_axis_llr_tvalid && !held_reg &&
      m_axis_llr_tuser[`MQR_LLR_USER_LAYER_LSB+:2] == 2'd0;
  wire [`MQR_CARRIER_W-1:0] llr_carrier = m_axis_llr_tuser[`MQR_LLR_USER_CARRIER_LSB+:`MQR_CARRIER_W];

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    logic [1:0] late_groups_reg;

    always_ff @(posedge clk) begin
      if (!rst_n || cfg_input_en[c]) begin
        late_groups_reg <= '0;
      end else if (llr_group_start && llr_carrier == c && late_groups_reg != 2'd3) begin
        late_groups_reg <= late_groups_reg + 1'b1;
      end
    end

    a_llr_drain :
    assert property (disable iff (!rst_n) late_groups_reg <= 2'd1);
  end

endmodule

bind mqr_rx mqr_rx_checker #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .NUM_ANTENNAS(NUM_ANTENNAS)
) u_port_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axis_rx_tready (s_axis_rx_tready),
    .m_axis_llr_tvalid(m_axis_llr_tvalid),
    .m_axis_llr_tready(m_axis_llr_tready),
    .m_axis_llr_tuser (m_axis_llr_tuser),
    .s_axil_awready   (s_axil_awready),
    .s_axil_wready    (s_axil_wready),
    .s_axil_arready   (s_axil_arready),
    .s_axil_bvalid    (s_axil_bvalid),
    .s_axil_rvalid    (s_axil_rvalid),
    .irq              (irq),
    .cfg_input_en     (cfg_input_en)
);
