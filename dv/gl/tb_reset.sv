`include "mqr_defs.vh"

module tb_reset;
  localparam int L = 2;
  localparam int RESET_CYCLES = 4;
  localparam int CHECK_CYCLES = 32;

  logic clk = 0;
  logic rst_n;
  always #1 clk = ~clk;

  logic [L*32-1:0] s_axis_rx_tdata;
  logic [L-1:0] s_axis_rx_tvalid;
  wire [L-1:0] s_axis_rx_tready;
  wire [63:0] m_axis_llr_tdata;
  wire [7:0] m_axis_llr_tkeep;
  wire m_axis_llr_tlast;
  wire [`MQR_LLR_USER_W-1:0] m_axis_llr_tuser;
  wire m_axis_llr_tvalid;
  logic m_axis_llr_tready;
  logic [11:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_awvalid;
  wire s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  wire s_axil_wready;
  wire [1:0] s_axil_bresp;
  wire s_axil_bvalid;
  logic s_axil_bready;
  logic [11:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_arvalid;
  wire s_axil_arready;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire s_axil_rvalid;
  logic s_axil_rready;
  wire irq;

  mqr_rx_small dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_rx_tdata  (s_axis_rx_tdata),
      .s_axis_rx_tvalid (s_axis_rx_tvalid),
      .s_axis_rx_tready (s_axis_rx_tready),
      .m_axis_llr_tdata (m_axis_llr_tdata),
      .m_axis_llr_tkeep (m_axis_llr_tkeep),
      .m_axis_llr_tlast (m_axis_llr_tlast),
      .m_axis_llr_tuser (m_axis_llr_tuser),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (s_axil_awprot),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (s_axil_arprot),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .irq              (irq)
  );

  wire [L+7-1:0] control = {
    s_axis_rx_tready,
    m_axis_llr_tvalid,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    irq
  };

  int errors = 0;
  int skip_reset = 0;

  // idle inputs; with +skip_reset the reset never comes and the check must fail
  initial begin
    void'($value$plusargs("skip_reset=%d", skip_reset));
    s_axis_rx_tdata = '0;
    s_axis_rx_tvalid = '0;
    m_axis_llr_tready = 1'b1;
    s_axil_awaddr = '0;
    s_axil_awprot = '0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_wvalid = 1'b0;
    s_axil_bready = 1'b1;
    s_axil_araddr = '0;
    s_axil_arprot = '0;
    s_axil_arvalid = 1'b0;
    s_axil_rready = 1'b1;
    rst_n = skip_reset ? 1'b1 : 1'b0;

    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // control outputs known from the first edge after reset on
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        errors++;
        $display("cycle %0d after reset: control outputs %b", cycle, control);
      end
    end

    if (errors == 0) $display("TEST reset_known PASSED");
    else $display("TEST reset_known FAILED, %0d cycles with unknown control outputs", errors);
    $finish;
  end
endmodule
