module mqr_ctrl_axil #(
    parameter integer ADDR_W = 12
) (
    input wire clk,
    input wire rst_n,

    input  wire [ADDR_W-1:0] s_axil_awaddr,
    input  wire              s_axil_awvalid,
    output wire              s_axil_awready,
    input  wire [      31:0] s_axil_wdata,
    input  wire [       3:0] s_axil_wstrb,
    input  wire              s_axil_wvalid,
    output wire              s_axil_wready,
    output wire [       1:0] s_axil_bresp,
    output wire              s_axil_bvalid,
    input  wire              s_axil_bready,
    input  wire [ADDR_W-1:0] s_axil_araddr,
    input  wire              s_axil_arvalid,
    output wire              s_axil_arready,
    output wire [      31:0] s_axil_rdata,
    output wire [       1:0] s_axil_rresp,
    output wire              s_axil_rvalid,
    input  wire              s_axil_rready,

    // register file side, one access per cycle each way
    output wire              wr_valid,
    output wire [ADDR_W-1:0] wr_addr,
    output wire [      31:0] wr_data,
    output wire [       3:0] wr_strb,
    input  wire              wr_error,
    output wire [ADDR_W-1:0] rd_addr,
    input  wire [      31:0] rd_data,
    input  wire              rd_error
);

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  reg               live_reg;

  reg               aw_held_reg;
  reg  [ADDR_W-1:0] aw_addr_reg;
  reg               w_held_reg;
  reg  [      31:0] w_data_reg;
  reg  [       3:0] w_strb_reg;
  reg               b_valid_reg;
  reg  [       1:0] b_resp_reg;

  reg               ar_held_reg;
  reg  [ADDR_W-1:0] ar_addr_reg;
  reg               r_valid_reg;
  reg  [       1:0] r_resp_reg;
  reg  [      31:0] r_data_reg;

  wire              aw_take;
  wire              w_take;
  wire              ar_take;
  wire              write_fire;
  wire              read_fire;

  // rst_n gates the handshake outputs so that nothing moves in the first
  // reset cycle, before the synchronous reset has cleared the registers
  assign s_axil_awready = rst_n && live_reg && !aw_held_reg;
  assign s_axil_wready = rst_n && live_reg && !w_held_reg;
  assign s_axil_arready = rst_n && live_reg && !ar_held_reg;
  assign s_axil_bvalid = rst_n && b_valid_reg;
  assign s_axil_bresp = b_resp_reg;
  assign s_axil_rvalid = rst_n && r_valid_reg;
  assign s_axil_rresp = r_resp_reg;
  assign s_axil_rdata = r_data_reg;

  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take = s_axil_wvalid && s_axil_wready;
  assign ar_take = s_axil_arvalid && s_axil_arready;

  assign write_fire = aw_held_reg && w_held_reg && (!b_valid_reg || s_axil_bready);
  assign read_fire = ar_held_reg && (!r_valid_reg || s_axil_rready);

  assign wr_valid = write_fire;
  assign wr_addr = aw_addr_reg;
  assign wr_data = w_data_reg;
  assign wr_strb = w_strb_reg;
  assign rd_addr = ar_addr_reg;

  // handshake state
  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg    <= 1'b0;
      aw_held_reg <= 1'b0;
      w_held_reg  <= 1'b0;
      b_valid_reg <= 1'b0;
      b_resp_reg  <= RESP_OKAY;
      ar_held_reg <= 1'b0;
      r_valid_reg <= 1'b0;
      r_resp_reg  <= RESP_OKAY;
      r_data_reg  <= 32'd0;
    end else begin
      live_reg <= 1'b1;

      if (aw_take) begin
        aw_held_reg <= 1'b1;
      end else if (write_fire) begin
        aw_held_reg <= 1'b0;
      end

      if (w_take) begin
        w_held_reg <= 1'b1;
      end else if (write_fire) begin
        w_held_reg <= 1'b0;
      end

      if (write_fire) begin
        b_valid_reg <= 1'b1;
        b_resp_reg  <= wr_error ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_bready) begin
        b_valid_reg <= 1'b0;
      end

      if (ar_take) begin
        ar_held_reg <= 1'b1;
      end else if (read_fire) begin
        ar_held_reg <= 1'b0;
      end

      if (read_fire) begin
        r_valid_reg <= 1'b1;
        r_resp_reg  <= rd_error ? RESP_SLVERR : RESP_OKAY;
        r_data_reg  <= rd_error ? 32'd0 : rd_data;
      end else if (s_axil_rready) begin
        r_valid_reg <= 1'b0;
      end
    end
  end

  // request payloads carry no reset
  always @(posedge clk) begin
    if (aw_take) begin
      aw_addr_reg <= s_axil_awaddr;
    end
    if (w_take) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
    if (ar_take) begin
      ar_addr_reg <= s_axil_araddr;
    end
  end

endmodule
