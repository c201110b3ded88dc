module mqr_llr_arbiter_checker #(
    parameter int NUM_CARRIERS = 2,
    parameter int LANE_W = 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    m_axis_llr_tvalid,
    input logic                    m_axis_llr_tready,
    input logic [            63:0] m_axis_llr_tdata,
    input logic [             7:0] m_axis_llr_tkeep,
    input logic                    m_axis_llr_tlast,
    input logic [            10:0] m_axis_llr_tuser,
    input logic                    busy_reg,
    input logic [      LANE_W-1:0] lane_reg,
    input logic [NUM_CARRIERS-1:0] s_dm_valid,
    input logic [NUM_CARRIERS-1:0] s_dm_ready
);

  default clocking @(posedge clk);
  endclocking

  // nothing leaves in reset or in the cycle after it
  a_reset_quiet: assert property (!rst_n |=> !m_axis_llr_tvalid);

  // axi4-stream hold rule
  a_hold: assert property (disable iff (!rst_n)
      m_axis_llr_tvalid && !m_axis_llr_tready |=> m_axis_llr_tvalid && $stable(m_axis_llr_tdata) &&
      $stable(m_axis_llr_tkeep) && $stable(m_axis_llr_tlast) && $stable(m_axis_llr_tuser));

  // keep is a whole symbol's bits
  a_keep: assert property (disable iff (!rst_n)
      m_axis_llr_tvalid |-> m_axis_llr_tkeep inside {8'h03, 8'h0f, 8'h3f, 8'hff});

  // a group holds its lane
  a_group_lane: assert property (disable iff (!rst_n) busy_reg && $past(busy_reg) |-> $stable(lane_reg));

  // ready only towards a waiting beat
  a_ready_valid: assert property (disable iff (!rst_n) (s_dm_ready & ~s_dm_valid) == '0);

endmodule

bind mqr_llr_arbiter mqr_llr_arbiter_checker #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .LANE_W      (LANE_W)
) u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .m_axis_llr_tvalid(m_axis_llr_tvalid),
    .m_axis_llr_tready(m_axis_llr_tready),
    .m_axis_llr_tdata (m_axis_llr_tdata),
    .m_axis_llr_tkeep (m_axis_llr_tkeep),
    .m_axis_llr_tlast (m_axis_llr_tlast),
    .m_axis_llr_tuser (m_axis_llr_tuser),
    .busy_reg         (busy_reg),
    .lane_reg         (lane_reg),
    .s_dm_valid       (s_dm_valid),
    .s_dm_ready       (s_dm_ready)
);
