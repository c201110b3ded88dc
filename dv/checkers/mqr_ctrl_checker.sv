`include "mqr_defs.vh"

module mqr_ctrl_checker #(
    parameter integer NUM_CARRIERS = 2
) (
    input logic clk,
    input logic rst_n,

    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic irq,

    input logic [NUM_CARRIERS-1:0] cfg_input_en,
    input logic [NUM_CARRIERS-1:0] cfg_rx_en,
    input logic [NUM_CARRIERS-1:0] cfg_epoch,
    input logic cfg_search_start,
    input logic cfg_search_abort,
    input logic [NUM_CARRIERS-1:0] trk_sf_req,
    input logic [NUM_CARRIERS-1:0] ctx_grant_valid,
    input logic [NUM_CARRIERS-1:0] ctx_grant_hit
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic       settled;
  logic [3:0] writes_open;
  logic [3:0] data_open;
  logic [3:0] reads_open;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  // accepted requests not yet answered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_open <= '0;
      data_open   <= '0;
      reads_open  <= '0;
    end else begin
      writes_open <= writes_open + (s_axil_awvalid && s_axil_awready) - (s_axil_bvalid && s_axil_bready);
      data_open <= data_open + (s_axil_wvalid && s_axil_wready) - (s_axil_bvalid && s_axil_bready);
      reads_open  <= reads_open + (s_axil_arvalid && s_axil_arready) - (s_axil_rvalid && s_axil_rready);
    end
  end

  // nothing moves in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready &&
                   !s_axil_bvalid && !s_axil_rvalid && !irq);

  a_quiet_after_reset :
  assert property (@(posedge clk) rst_n && !settled |-> !s_axil_awready && !s_axil_wready &&
                   !s_axil_arready);

  // responses hold until taken
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rresp
  ) && $stable(
      s_axil_rdata
  ));

  a_b_code :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid |-> (s_axil_bresp == RESP_OKAY) || (s_axil_bresp == RESP_SLVERR));

  a_r_code :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_rvalid |-> (s_axil_rresp == RESP_OKAY) || (s_axil_rresp == RESP_SLVERR));

  a_r_error_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_rvalid && (s_axil_rresp == RESP_SLVERR) |-> s_axil_rdata == 32'd0);

  // a response only for an accepted request
  a_b_after_request :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid |-> (writes_open != 0) && (data_open != 0));

  a_r_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> reads_open != 0);

  a_one_write_held :
  assert property (@(posedge clk) disable iff (!rst_n) writes_open <= 2 && data_open <= 2);

  a_one_read_held :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open <= 2);

  a_search_pulses :
  assert property (@(posedge clk) disable iff (!rst_n) !(cfg_search_start && cfg_search_abort));

  a_search_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_search_start |=> !cfg_search_start);

  genvar c;
  generate
    for (c = 0; c < NUM_CARRIERS; c++) begin : gen_carrier
      a_grant_latency :
      assert property (@(posedge clk) disable iff (!rst_n)
                       trk_sf_req[c] |-> ##2 ctx_grant_valid[c]);

      a_grant_requested :
      assert property (@(posedge clk) disable iff (!rst_n) settled && $past(
          settled
      ) && ctx_grant_valid[c] |-> $past(
          trk_sf_req[c], 2
      ));

      a_hit_in_grant :
      assert property (@(posedge clk) disable iff (!rst_n) ctx_grant_hit[c] |-> ctx_grant_valid[c]);

      a_rx_needs_input :
      assert property (@(posedge clk) disable iff (!rst_n) cfg_rx_en[c] |-> cfg_input_en[c]);

      a_epoch_on_drain :
      assert property (@(posedge clk) disable iff (!rst_n) settled |-> ($changed(
          cfg_epoch[c]
      ) == $fell(
          cfg_input_en[c]
      )));
    end
  endgenerate

endmodule

bind mqr_ctrl mqr_ctrl_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_mqr_ctrl_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axil_awvalid  (s_axil_awvalid),
    .s_axil_awready  (s_axil_awready),
    .s_axil_wvalid   (s_axil_wvalid),
    .s_axil_wready   (s_axil_wready),
    .s_axil_bresp    (s_axil_bresp),
    .s_axil_bvalid   (s_axil_bvalid),
    .s_axil_bready   (s_axil_bready),
    .s_axil_arvalid  (s_axil_arvalid),
    .s_axil_arready  (s_axil_arready),
    .s_axil_rdata    (s_axil_rdata),
    .s_axil_rresp    (s_axil_rresp),
    .s_axil_rvalid   (s_axil_rvalid),
    .s_axil_rready   (s_axil_rready),
    .irq             (irq),
    .cfg_input_en    (cfg_input_en),
    .cfg_rx_en       (cfg_rx_en),
    .cfg_epoch       (cfg_epoch),
    .cfg_search_start(cfg_search_start),
    .cfg_search_abort(cfg_search_abort),
    .trk_sf_req      (trk_sf_req),
    .ctx_grant_valid (ctx_grant_valid),
    .ctx_grant_hit   (ctx_grant_hit)
);
