`include "mqr_defs.vh"

module mqr_rb_lane_reader_flow_checker #(
    parameter int NUM_ANTENNAS = 2
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         clear,
    input logic                                         cfg_input_en,
    input logic [     `MQR_NUM_CTX*`MQR_CTX_FIELD_W-1:0] ctx_table,
    input logic                                         ev_valid,
    input logic [                      `MQR_ANT_W-1:0] ev_ant,
    input logic                                         ev_first,
    input logic                                         ev_last,
    input logic                                         ev_eos,
    input logic                                         wr_hit,
    input logic                                         wr_bank,
    input logic [                    NUM_ANTENNAS-1:0] fft_slot_take,
    input logic [                    NUM_ANTENNAS-1:0] rb_slot_free,
    input logic                                         m_re_valid,
    input logic                                         m_re_ready,
    input logic [                       `MQR_SC_W-1:0] m_re_sc,
    input logic                                         m_re_last,
    input logic                                         m_re_eos,
    input logic [                   `MQR_RE_LEFT_W-1:0] m_re_left,
    input logic [                                  3:0] alloc_seq_reg,
    input logic [                                  3:0] rd_seq_reg,
    input logic [                  NUM_ANTENNAS*4-1:0] held_reg,
    input logic                                         out_push,
    input logic                                         out_ready,
    input logic                                         rd_active_reg,
    input logic [                                  2:0] out_level,
    input logic                                         issued_reg
);

  localparam int NA = NUM_ANTENNAS;
`ifdef FORMAL
  // the proof runs the 1.4 MHz bandwidth: six resource blocks, a pass over
  // them and the mask queue
  localparam int GAP_MAX = 24;
`else
  // a pass over up to 100 empty resource blocks, the mask queue and a bank
  // conflict
  localparam int GAP_MAX = 112;
`endif

`ifdef FORMAL
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  m_reset: assume property (@(posedge clk) started || !rst_n);

  // environment: the fft takes only a free slot, writes one symbol per take
  // and antenna, and writes alternate banks; contexts in use do not change
  logic [NA-1:0] open;
  logic [NA*5-1:0] unwritten;
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      open <= '0;
      unwritten <= '0;
    end else begin
      for (int a = 0; a < NA; a++) begin
        logic first;
        logic last;
        first = ev_valid && !ev_eos && ev_first && ev_ant == `MQR_ANT_W'(a);
        last = ev_valid && !ev_eos && ev_last && ev_ant == `MQR_ANT_W'(a);
        if (first) open[a] <= 1'b1;
        if (last) open[a] <= 1'b0;
        unwritten[a*5+:5] <= unwritten[a*5+:5] + 5'(fft_slot_take[a]) - 5'(first);
      end
    end
  end

  for (genvar a = 0; a < NA; a++) begin : g_env
    m_take: assume property (@(posedge clk) !fft_slot_take[a] || rb_slot_free[a]);
    m_first: assume property (@(posedge clk) !(ev_valid && !ev_eos && ev_first && ev_ant == `MQR_ANT_W'(a)) ||
        (!open[a] && unwritten[a*5+:5] != 5'd0 && !ev_last));
    m_last: assume property (@(posedge clk) !(ev_valid && !ev_eos && !ev_first && ev_ant == `MQR_ANT_W'(a)) || open[a]);
  end
  for (genvar c = 0; c < `MQR_NUM_CTX; c++) begin : g_ctx
    wire [`MQR_CTX_FIELD_W-1:0] ctx_fields = ctx_table[c*`MQR_CTX_FIELD_W+:`MQR_CTX_FIELD_W];
    wire [`MQR_SYM_W+`MQR_PORTS_W+`MQR_CTX_CFI_W+`MQR_NRB_MAX-1:0] ctx_read = {
      `MQR_CTX_NSYM(ctx_fields), `MQR_CTX_PORTS(ctx_fields), `MQR_CTX_CFI(ctx_fields), `MQR_CTX_RB(ctx_fields)
    };
    m_bandwidth: assume property (@(posedge clk) `MQR_CTX_BW(ctx_fields) == `MQR_BW_1M4);
    m_context: assume property (@(posedge clk) !started || ctx_read == $past(ctx_read));
  end
  m_ant: assume property (@(posedge clk) !ev_valid || ev_ant < `MQR_ANT_W'(NA));
  logic hit_prev;
  logic bank_prev;
  always_ff @(posedge clk) begin
    hit_prev  <= wr_hit;
    bank_prev <= wr_bank;
  end
  m_banks: assume property (@(posedge clk) !started || !wr_hit || !hit_prev || wr_bank != bank_prev);
  m_enable: assume property (@(posedge clk) !started || cfg_input_en == $past(cfg_input_en));
`endif

  // slot ownership: no lane holds more than the 8 slots, and no ring entry
  // is opened again before it has been read. Simulation runs these as
  // held_bound, ring_bound and out_no_overflow of the RE buffer checker, so
  // only the proof reads them here.
`ifdef FORMAL
  for (genvar a = 0; a < NA; a++) begin : g_held
    f_held: assert property (@(posedge clk) !rst_n || held_reg[a*4+:4] <= 4'd8);
  end
  f_ring: assert property (@(posedge clk) !rst_n || 4'(alloc_seq_reg - rd_seq_reg) <= 4'd8);
  f_out: assert property (@(posedge clk) !rst_n || !out_push || out_ready);
`endif

  // conservation inside a symbol: each beat has one group fewer left than
  // the one before and a higher subcarrier, and only the last has none left.
  // A clear cuts the symbol being read, so the beats queued before it are
  // left out.
  wire leave = m_re_valid && m_re_ready;
  logic [2:0] stale;
  logic prev_open;
  logic [`MQR_RE_LEFT_W-1:0] prev_left;
  logic [`MQR_SC_W-1:0] prev_sc;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale <= '0;
      prev_open <= 1'b0;
    end else if (clear) begin
      stale <= out_level + 3'(issued_reg) - 3'(leave);
      prev_open <= 1'b0;
    end else if (leave) begin
      if (stale != 3'd0) begin
        stale <= stale - 1'b1;
      end else begin
        prev_open <= !m_re_eos && !m_re_last;
        prev_left <= m_re_left;
        prev_sc <= m_re_sc;
      end
    end
  end
  // re_last_left of the RE buffer checker runs the same rule in simulation
`ifdef FORMAL
  f_last: assert property (@(posedge clk) !rst_n || !m_re_valid || m_re_eos || m_re_last == (m_re_left == '0));
`endif
  f_next: assert property (@(posedge clk) !rst_n || !prev_open || !m_re_valid || stale != 3'd0 ||
      (!m_re_eos && m_re_left == prev_left - 1'b1 && m_re_sc > prev_sc));

  // bounded progress: while the sink is ready, a symbol being read issues a
  // group at least every GAP_MAX cycles
  logic [7:0] wait_count;
  always_ff @(posedge clk) begin
    if (!rst_n || clear || !rd_active_reg || !m_re_ready || (m_re_valid && m_re_ready)) begin
      wait_count <= '0;
    end else if (wait_count != 8'hff) begin
      wait_count <= wait_count + 1'b1;
    end
  end
  f_progress: assert property (@(posedge clk) !rst_n || wait_count <= 8'(GAP_MAX));

endmodule

bind mqr_rb_lane_reader mqr_rb_lane_reader_flow_checker #(
    .NUM_ANTENNAS(NUM_ANTENNAS)
) u_flow_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .cfg_input_en (cfg_input_en),
    .ctx_table    (ctx_table),
    .ev_valid     (ev_valid),
    .ev_ant       (ev_ant),
    .ev_first     (ev_first),
    .ev_last      (ev_last),
    .ev_eos       (ev_eos),
    .wr_hit       (wr_hit),
    .wr_bank      (wr_bank),
    .fft_slot_take(fft_slot_take),
    .rb_slot_free (rb_slot_free),
    .m_re_valid   (m_re_valid),
    .m_re_ready   (m_re_ready),
    .m_re_sc      (m_re_sc),
    .m_re_last    (m_re_last),
    .m_re_eos     (m_re_eos),
    .m_re_left    (m_re_left),
    .alloc_seq_reg(alloc_seq_reg),
    .rd_seq_reg   (rd_seq_reg),
    .held_reg     (held_reg),
    .out_push     (out_push),
    .out_ready    (out_ready),
    .rd_active_reg(rd_active_reg),
    .out_level    (out_level),
    .issued_reg   (issued_reg)
);
