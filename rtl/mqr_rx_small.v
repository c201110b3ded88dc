`include "mqr_defs.vh"

module mqr_rx_small (
    input wire clk,
    input wire rst_n,

    input  wire [1*2*`MQR_SAMPLE_W-1:0] s_axis_rx_tdata,
    input  wire [2-1:0] s_axis_rx_tvalid,
    output wire [2-1:0] s_axis_rx_tready,

    output wire [63:0] m_axis_llr_tdata,
    output wire [7:0] m_axis_llr_tkeep,
    output wire m_axis_llr_tlast,
    output wire [`MQR_LLR_USER_W-1:0] m_axis_llr_tuser,
    output wire m_axis_llr_tvalid,
    input wire m_axis_llr_tready,

    input wire [11:0] s_axil_awaddr,
    input wire [2:0] s_axil_awprot,
    input wire s_axil_awvalid,
    output wire s_axil_awready,
    input wire [31:0] s_axil_wdata,
    input wire [3:0] s_axil_wstrb,
    input wire s_axil_wvalid,
    output wire s_axil_wready,
    output wire [1:0] s_axil_bresp,
    output wire s_axil_bvalid,
    input wire s_axil_bready,
    input wire [11:0] s_axil_araddr,
    input wire [2:0] s_axil_arprot,
    input wire s_axil_arvalid,
    output wire s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [1:0] s_axil_rresp,
    output wire s_axil_rvalid,
    input wire s_axil_rready,

    output wire irq
);

  mqr_rx #(
      .NUM_CARRIERS(1),
      .NUM_ANTENNAS(2),
      .MAX_LAYERS(2),
      .AXIL_ADDR_W(12)
  ) u_rx (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_rx_tdata(s_axis_rx_tdata),
      .s_axis_rx_tvalid(s_axis_rx_tvalid),
      .s_axis_rx_tready(s_axis_rx_tready),
      .m_axis_llr_tdata(m_axis_llr_tdata),
      .m_axis_llr_tkeep(m_axis_llr_tkeep),
      .m_axis_llr_tlast(m_axis_llr_tlast),
      .m_axis_llr_tuser(m_axis_llr_tuser),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .irq(irq)
  );

endmodule
