module mqr_demapper_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        s_eq_ready,
    input logic        m_dm_valid,
    input logic        m_dm_ready,
    input logic [63:0] m_dm_data,
    input logic [ 7:0] m_dm_keep,
    input logic        m_dm_group_last,
    input logic        m_dm_eos,
    input logic [ 4:0] outstanding_reg,
    input logic        fifo_write,
    input logic        fifo_write_ready
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // nothing is taken in reset
  a_eq_ready_reset: assert property (disable iff (1'b0) !rst_n |-> !s_eq_ready);

  // held beat
  a_stable: assert property (m_dm_valid && !m_dm_ready |=> m_dm_valid && $stable(m_dm_data) && $stable(m_dm_keep));

  // the pipeline never meets a full fifo
  a_no_overflow: assert property (fifo_write |-> fifo_write_ready);
  a_outstanding: assert property (outstanding_reg <= 5'd16);

  // a token carries no data and ends its group
  a_token: assert property (m_dm_valid && m_dm_eos |-> m_dm_keep == 8'h00 && m_dm_group_last);

endmodule

bind mqr_demapper mqr_demapper_checker u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_eq_ready      (s_eq_ready),
    .m_dm_valid      (m_dm_valid),
    .m_dm_ready      (m_dm_ready),
    .m_dm_data       (m_dm_data),
    .m_dm_keep       (m_dm_keep),
    .m_dm_group_last (m_dm_group_last),
    .m_dm_eos        (m_dm_eos),
    .outstanding_reg (outstanding_reg),
    .fifo_write      (valid_pipe_reg[PIPE_STAGES]),
    .fifo_write_ready(fifo_in_ready)
);
