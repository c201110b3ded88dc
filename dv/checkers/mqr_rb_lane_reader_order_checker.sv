`include "mqr_defs.vh"

// invariants for the order and progress rules of the lane reader at one
// antenna and 1.4 MHz, which only the proofs read
module mqr_rb_lane_reader_order_checker #(
    parameter int OUT_W = 1
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     clear,
    input logic                                     cfg_tdd,
    input logic [`MQR_NUM_CTX*`MQR_CTX_FIELD_W-1:0] ctx_table,
    input logic                                     ev_valid,
    input logic                                     ev_first,
    input logic                                     ev_eos,
    input logic [                              2:0] vshift_reg,
    input logic [                              3:0] alloc_seq_reg,
    input logic [                              3:0] rd_seq_reg,
    input logic [                 8*`MQR_TAG_W-1:0] entry_tag_reg,
    input logic [             8*`MQR_RE_LEFT_W-1:0] entry_count_reg,
    input logic [                              7:0] entry_counted_reg,
    input logic                                     count_busy,
    input logic [                              2:0] count_idx,
    input logic [                              6:0] count_rb,
    input logic [                              6:0] count_nrb,
    input logic [                            127:0] count_rbmap,
    input logic [                   `MQR_SYM_W-1:0] count_sym,
    input logic [                    `MQR_SF_W-1:0] count_sf,
    input logic                                     count_cp_ext,
    input logic [                 `MQR_PORTS_W-1:0] count_ports,
    input logic [                   `MQR_SYM_W-1:0] count_first,
    input logic                                     count_mask_valid,
    input logic                                     count_mask_last,
    input logic [                             11:0] count_mask,
    input logic [               `MQR_RE_LEFT_W-1:0] count_acc,
    input logic                                     rd_active_reg,
    input logic [               `MQR_RE_LEFT_W-1:0] left_reg,
    input logic [                   `MQR_TAG_W-1:0] act_tag_reg,
    input logic [                 `MQR_PORTS_W-1:0] act_ports_reg,
    input logic [                   `MQR_SYM_W-1:0] act_first_reg,
    input logic [                            127:0] act_rbmap_reg,
    input logic [                              6:0] act_nrb_reg,
    input logic                                     prod_busy_reg,
    input logic [                              6:0] prod_rb_reg,
    input logic                                     cons_valid_reg,
    input logic [                             11:0] cons_mask_reg,
    input logic [                    `MQR_SC_W-1:0] cons_rb_start_reg,
    input logic                                     pick_bank,
    input logic [                              2:0] mask_level,
    input logic [                              1:0] mask_rd_ptr,
    input logic [                             18:0] mask_mem0,
    input logic [                             18:0] mask_mem1,
    input logic [                             18:0] mask_mem2,
    input logic [                             18:0] mask_mem3,
    input logic                                     issued_reg,
    input logic [                    `MQR_SC_W-1:0] issued_sc_reg,
    input logic [               `MQR_RE_LEFT_W-1:0] issued_left_reg,
    input logic                                     issued_last_reg,
    input logic [                              2:0] out_level,
    input logic [                              1:0] out_rd_ptr,
    input logic [                        OUT_W-1:0] out_mem0,
    input logic [                        OUT_W-1:0] out_mem1,
    input logic [                        OUT_W-1:0] out_mem2,
    input logic [                        OUT_W-1:0] out_mem3,
    input logic                                     m_re_valid,
    input logic [                              2:0] stale,
    input logic                                     prev_open,
    input logic [               `MQR_RE_LEFT_W-1:0] prev_left,
    input logic [                    `MQR_SC_W-1:0] prev_sc,
    input logic [                              7:0] wait_count,
    input logic                                     hit_prev,
    input logic                                     bank_prev
);

  localparam int NRB = 6;
  localparam int CTX_W = `MQR_CTX_FIELD_W;
  localparam int LEFT_W = `MQR_RE_LEFT_W;
  localparam int SC_W = `MQR_SC_W;
  localparam int OUT_SC_LSB = `MQR_RE_W + `MQR_EXP_W;
  localparam int OUT_LAST = OUT_SC_LSB + SC_W + `MQR_TAG_W;
  localparam int OUT_EOS = OUT_LAST + 1;
  localparam int OUT_LEFT_LSB = OUT_EOS + 1;
  localparam int GAP_MAX = 24;

  function automatic logic [3:0] count_ones(input logic [11:0] mask);
    count_ones = '0;
    for (int j = 0; j < 12; j++) count_ones += 4'(mask[j]);
  endfunction

  function automatic logic [3:0] lowest_one(input logic [11:0] mask);
    lowest_one = '0;
    for (int j = 11; j >= 0; j--) if (mask[j]) lowest_one = 4'(j);
  endfunction

  function automatic logic [`MQR_SYM_W-1:0] first_data(input logic [`MQR_CTX_CFI_W-1:0] cfi);
    first_data = (cfi == '0) ? 4'd1 : {1'b0, cfi};
  endfunction

  // environment: a symbol of 128 bins or more, so first bins at least 8
  // cycles apart
  logic [3:0] since_first;
  wire first_bin = ev_valid && !ev_eos && ev_first;
  always_ff @(posedge clk) begin
    if (!rst_n || clear) since_first <= 4'd8;
    else if (first_bin) since_first <= 4'd1;
    else if (since_first != 4'd8) since_first <= since_first + 1'b1;
  end
  m_spacing :
  assume property (@(posedge clk) !first_bin || since_first == 4'd8);

  // the context fields, the duplex mode and the cell shift equal their values
  // of the cycle before with no condition, so the solver can merge them across
  // steps. The proof script cuts the cell shift from its register, which
  // follows a cell id that is fixed while the carrier runs.
  localparam int READ_W = `MQR_NRB_MAX + `MQR_PORTS_W + `MQR_CTX_CFI_W + `MQR_SYM_W + `MQR_BW_W;
  wire [`MQR_NUM_CTX-1:0][CTX_W-1:0] ctx_now = ctx_table;
  logic [`MQR_NUM_CTX-1:0][READ_W-1:0] ctx_read;
  logic [`MQR_NUM_CTX-1:0][READ_W-1:0] ctx_prev;
  logic tdd_prev;
  logic [2:0] vshift_prev;
  always_comb begin
    for (int c = 0; c < `MQR_NUM_CTX; c++) begin
      ctx_read[c] = {
        `MQR_CTX_RB(ctx_now[c]),
        `MQR_CTX_PORTS(ctx_now[c]),
        `MQR_CTX_CFI(ctx_now[c]),
        `MQR_CTX_NSYM(ctx_now[c]),
        `MQR_CTX_BW(ctx_now[c])
      };
    end
  end
  always_ff @(posedge clk) begin
    ctx_prev <= ctx_read;
    tdd_prev <= cfg_tdd;
    vshift_prev <= vshift_reg;
  end
  always_comb begin
    m_fixed_ctx : assume (ctx_read == ctx_prev);
    m_fixed_tdd : assume (cfg_tdd == tdd_prev);
    m_fixed_shift : assume (vshift_reg == vshift_prev);
  end

  // data masks of every ring entry
  logic [7:0][NRB-1:0][11:0] entry_mask;
  logic [7:0][NRB-1:0][3:0] entry_ones;
  logic [7:0][LEFT_W-1:0] entry_total;
  logic [7:0][`MQR_TAG_W-1:0] entry_tag;
  logic [7:0][CTX_W-1:0] entry_ctx;
  assign entry_tag = entry_tag_reg;

  for (genvar i = 0; i < 8; i++) begin : g_entry
    assign entry_ctx[i] = ctx_now[`MQR_TAG_CTX(entry_tag[i])];
    for (genvar rb = 0; rb < NRB; rb++) begin : g_rb
      mqr_rb_re_class u_class (
          .rb            (7'(rb)),
          .allocated     (entry_ctx[i][`MQR_CTX_RB_LSB+rb]),
          .sym           (`MQR_TAG_SYM(entry_tag[i])),
          .sf            (`MQR_TAG_SF(entry_tag[i])),
          .cp_ext        (`MQR_TAG_CPEXT(entry_tag[i])),
          .tdd           (cfg_tdd),
          .ports         (`MQR_CTX_PORTS(entry_ctx[i])),
          .vshift        (vshift_reg),
          .nrb           (7'(NRB)),
          .first_data_sym(first_data(`MQR_CTX_CFI(entry_ctx[i]))),
          .data_mask     (entry_mask[i][rb])
      );
      assign entry_ones[i][rb] = count_ones(entry_mask[i][rb]);
    end
    always_comb begin
      entry_total[i] = '0;
      for (int rb = 0; rb < NRB; rb++) entry_total[i] += LEFT_W'(entry_ones[i][rb]);
    end
  end

  // data masks of the symbol being read
  logic [NRB-1:0][11:0] act_mask;
  logic [NRB-1:0][3:0] act_ones;
  logic [LEFT_W-1:0] act_total;
  logic [LEFT_W-1:0] act_rest;
  logic [3:0] act_next_rb;

  for (genvar rb = 0; rb < NRB; rb++) begin : g_act
    mqr_rb_re_class u_class (
        .rb            (7'(rb)),
        .allocated     (act_rbmap_reg[rb]),
        .sym           (`MQR_TAG_SYM(act_tag_reg)),
        .sf            (`MQR_TAG_SF(act_tag_reg)),
        .cp_ext        (`MQR_TAG_CPEXT(act_tag_reg)),
        .tdd           (cfg_tdd),
        .ports         (act_ports_reg),
        .vshift        (vshift_reg),
        .nrb           (act_nrb_reg),
        .first_data_sym(act_first_reg),
        .data_mask     (act_mask[rb])
    );
    assign act_ones[rb] = count_ones(act_mask[rb]);
  end

  always_comb begin
    act_total = '0;
    act_rest = '0;
    act_next_rb = 4'(NRB);
    for (int rb = NRB - 1; rb >= 0; rb--) begin
      act_total += LEFT_W'(act_ones[rb]);
      if (prod_busy_reg && 7'(rb) >= prod_rb_reg) begin
        act_rest += LEFT_W'(act_ones[rb]);
        if (act_mask[rb] != '0) act_next_rb = 4'(rb);
      end
    end
  end

  // ring entries and the count in progress
  wire [3:0] ring_used = alloc_seq_reg - rd_seq_reg;
  wire count_active = count_busy || count_mask_valid;
  wire [`MQR_TAG_W-1:0] count_tag = entry_tag[count_idx];
  wire [CTX_W-1:0] count_ctx = entry_ctx[count_idx];
  logic [LEFT_W-1:0] count_done_sum;
  always_comb begin
    count_done_sum = '0;
    for (int rb = 0; rb < NRB; rb++) begin
      if (7'(rb) + 7'd1 < count_rb) count_done_sum += LEFT_W'(entry_ones[count_idx][rb]);
    end
  end

  for (genvar i = 0; i < 8; i++) begin : g_ring
    wire [2:0] position = 3'(i) - rd_seq_reg[2:0];
    wire in_ring = {1'b0, position} < ring_used;
    always_comb
      i_entry_count :
      assert (!rst_n || !in_ring || !entry_counted_reg[i] ||
        entry_count_reg[i*LEFT_W+:LEFT_W] == entry_total[i]);
    always_comb
      i_entry_counting :
      assert (!rst_n || !in_ring || entry_counted_reg[i] || (count_active && count_idx == 3'(i)));
  end

  // count of the entry at the head of the ring
  wire [2:0] head_idx = rd_seq_reg[2:0];
  wire [`MQR_TAG_W-1:0] head_tag = entry_tag[head_idx];
  wire [CTX_W-1:0] head_ctx = ctx_now[`MQR_TAG_CTX(head_tag)];
  logic [NRB-1:0][11:0] head_mask;
  logic [LEFT_W-1:0] head_total;

  for (genvar rb = 0; rb < NRB; rb++) begin : g_head
    mqr_rb_re_class u_class (
        .rb            (7'(rb)),
        .allocated     (head_ctx[`MQR_CTX_RB_LSB+rb]),
        .sym           (`MQR_TAG_SYM(head_tag)),
        .sf            (`MQR_TAG_SF(head_tag)),
        .cp_ext        (`MQR_TAG_CPEXT(head_tag)),
        .tdd           (cfg_tdd),
        .ports         (`MQR_CTX_PORTS(head_ctx)),
        .vshift        (vshift_reg),
        .nrb           (7'(NRB)),
        .first_data_sym(first_data(`MQR_CTX_CFI(head_ctx))),
        .data_mask     (head_mask[rb])
    );
  end

  always_comb begin
    head_total = '0;
    for (int rb = 0; rb < NRB; rb++) head_total += LEFT_W'(count_ones(head_mask[rb]));
  end

  always_comb
    i_head_count :
    assert (!rst_n || ring_used == 4'd0 || !entry_counted_reg[head_idx] ||
      entry_count_reg[head_idx*LEFT_W+:LEFT_W] == head_total);
  always_comb i_head_counted : assert (!rst_n || !rd_active_reg || entry_counted_reg[head_idx]);

  wire [2:0] count_position = count_idx - rd_seq_reg[2:0];
  always_comb
    i_count_entry :
    assert (!rst_n || !count_active ||
      ({1'b0, count_position} < ring_used && !entry_counted_reg[count_idx]));
  always_comb
    i_count_fields :
    assert (!rst_n || !count_active || (count_nrb == 7'(NRB) && count_rbmap == 128'(
    `MQR_CTX_RB(count_ctx)
    ) && count_sym ==
    `MQR_TAG_SYM(count_tag)
    && count_sf ==
    `MQR_TAG_SF(count_tag)
    && count_cp_ext ==
    `MQR_TAG_CPEXT(count_tag)
    && count_ports ==
    `MQR_CTX_PORTS(count_ctx)
    && count_first == first_data(
        `MQR_CTX_CFI(count_ctx)
    )));
  always_comb
    i_count_stage :
    assert (!rst_n || !count_active ||
      (count_rb <= 7'(NRB) && count_busy == (count_rb != 7'(NRB)) && count_mask_valid == (count_rb != 7'd0) &&
       count_mask_last == (count_rb == 7'(NRB)) && since_first == 4'(count_rb) + 4'd1));
  always_comb
    i_count_mask :
    assert (!rst_n || !count_active || !count_mask_valid ||
      count_mask == entry_mask[count_idx][3'(count_rb-7'd1)]);
  always_comb i_count_sum : assert (!rst_n || !count_active || count_acc == count_done_sum);

  // masks waiting to be read
  logic [3:0][18:0] mask_mem;
  assign mask_mem = {mask_mem3, mask_mem2, mask_mem1, mask_mem0};
  logic [3:0] queued_mask;
  logic [3:0][6:0] queued_rb;
  logic [3:0][11:0] queued_bits;
  logic [LEFT_W-1:0] queued_ones;
  always_comb begin
    queued_ones = '0;
    for (int p = 0; p < 4; p++) begin
      queued_mask[p] = 3'(p) < mask_level;
      {queued_rb[p], queued_bits[p]} = mask_mem[2'(p)+mask_rd_ptr];
      if (queued_mask[p]) queued_ones += LEFT_W'(count_ones(queued_bits[p]));
    end
  end

  logic [2:0] cons_rb;
  logic cons_aligned;
  always_comb begin
    cons_rb = '0;
    cons_aligned = 1'b0;
    for (int rb = 0; rb < NRB; rb++) begin
      if (cons_rb_start_reg == SC_W'(12 * rb)) begin
        cons_rb = 3'(rb);
        cons_aligned = 1'b1;
      end
    end
  end
  wire [3:0] cons_low = lowest_one(cons_mask_reg);
  wire [LEFT_W-1:0] cons_ones = cons_valid_reg ? LEFT_W'(count_ones(cons_mask_reg)) : '0;

  always_comb
    i_read_left :
    assert (!rst_n || !rd_active_reg ||
      (left_reg != '0 && left_reg == cons_ones + queued_ones + act_rest));
  always_comb
    i_read_idle :
    assert (!rst_n || rd_active_reg || (!cons_valid_reg && mask_level == 3'd0 && act_rest == '0));
  always_comb
    i_read_size : assert (!rst_n || !(rd_active_reg || prod_busy_reg) || act_nrb_reg == 7'(NRB));
  always_comb i_read_walk : assert (!rst_n || !prod_busy_reg || prod_rb_reg < 7'(NRB));
  always_comb
    i_read_current :
    assert (!rst_n || !cons_valid_reg ||
      (cons_aligned && cons_mask_reg != '0 &&
       cons_mask_reg == (act_mask[cons_rb] & (12'hfff << cons_low)) &&
       (!prod_busy_reg || 7'(cons_rb) < prod_rb_reg)));
  for (genvar p = 0; p < 4; p++) begin : g_mask
    always_comb
      i_read_queued :
      assert (!rst_n || !queued_mask[p] ||
        (queued_rb[p] < 7'(NRB) && queued_bits[p] != '0 && queued_bits[p] == act_mask[3'(queued_rb[p])] &&
         (!prod_busy_reg || queued_rb[p] < prod_rb_reg) && (!cons_valid_reg || 7'(cons_rb) < queued_rb[p]) &&
         (p == 0 || queued_rb[p == 0 ? 0 : p-1] < queued_rb[p])));
  end

  // last beat taken, queued beats, beat in flight
  logic [3:0][OUT_W-1:0] out_mem;
  assign out_mem = {out_mem3, out_mem2, out_mem1, out_mem0};
  logic [5:0] beat_valid;
  logic [5:0] beat_open;
  logic [5:0] beat_eos;
  logic [5:0][LEFT_W-1:0] beat_left;
  logic [5:0][SC_W-1:0] beat_sc;
  always_comb begin
    beat_valid[0] = stale == 3'd0;
    beat_open[0] = prev_open;
    beat_eos[0] = 1'b0;
    beat_left[0] = prev_left;
    beat_sc[0] = prev_sc;
    for (int p = 0; p < 4; p++) begin
      logic [OUT_W-1:0] beat;
      beat = out_mem[2'(p)+out_rd_ptr];
      beat_valid[p+1] = 3'(p) < out_level && 3'(p) >= stale;
      beat_open[p+1] = !beat[OUT_EOS] && !beat[OUT_LAST];
      beat_eos[p+1] = beat[OUT_EOS];
      beat_left[p+1] = beat[OUT_LEFT_LSB+:LEFT_W];
      beat_sc[p+1] = beat[OUT_SC_LSB+:SC_W];
    end
    beat_valid[5] = issued_reg;
    beat_open[5] = !issued_last_reg;
    beat_eos[5] = 1'b0;
    beat_left[5] = issued_left_reg;
    beat_sc[5] = issued_sc_reg;
  end

  logic chain_ok;
  logic tail_open;
  logic [LEFT_W-1:0] tail_left;
  logic [SC_W-1:0] tail_sc;
  always_comb begin
    chain_ok  = 1'b1;
    tail_open = 1'b0;
    tail_left = '0;
    tail_sc   = '0;
    for (int k = 0; k < 6; k++) begin
      if (beat_valid[k]) begin
        if (tail_open && (beat_eos[k] || beat_left[k] != tail_left - 1'b1 || beat_sc[k] <= tail_sc)) begin
          chain_ok = 1'b0;
        end
        tail_open = beat_open[k];
        tail_left = beat_left[k];
        tail_sc   = beat_sc[k];
      end
    end
  end

  wire [SC_W-1:0] next_sc = cons_valid_reg ? cons_rb_start_reg + SC_W'(cons_low) :
      queued_mask[0] ? SC_W'(12 * queued_rb[0]) : SC_W'(12 * prod_rb_reg);

  always_comb
    i_order_stale : assert (!rst_n || (stale <= out_level && (stale == 3'd0 || !prev_open)));
  always_comb i_order_chain : assert (!rst_n || chain_ok);
  always_comb
    i_order_tail :
    assert (!rst_n ||
      (tail_open == (rd_active_reg && left_reg != act_total) &&
       (!tail_open || (tail_left == left_reg && tail_sc < next_sc))));

  // cycles to the next beat while the sink stays ready
  logic [3:0] to_beat;
  always_comb begin
    if (m_re_valid) to_beat = 4'd0;
    else if (issued_reg) to_beat = 4'd1;
    else if (cons_valid_reg) to_beat = (hit_prev && bank_prev == pick_bank) ? 4'd2 : 4'd3;
    else if (mask_level != 3'd0) to_beat = 4'd4;
    else to_beat = 4'd5 + act_next_rb - 4'(prod_rb_reg);
  end
  always_comb
    i_wait :
    assert (!rst_n || (wait_count <= 8'(GAP_MAX) && (!rd_active_reg || 8'(to_beat) + wait_count <= 8'(GAP_MAX))));

endmodule

bind mqr_rb_lane_reader mqr_rb_lane_reader_order_checker #(
    .OUT_W(OUT_W)
) u_order_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .clear            (clear),
    .cfg_tdd          (cfg_tdd),
    .ctx_table        (ctx_table),
    .ev_valid         (ev_valid),
    .ev_first         (ev_first),
    .ev_eos           (ev_eos),
    .vshift_reg       (vshift_reg),
    .alloc_seq_reg    (alloc_seq_reg),
    .rd_seq_reg       (rd_seq_reg),
    .entry_tag_reg    (entry_tag_reg),
    .entry_count_reg  (entry_count_reg),
    .entry_counted_reg(entry_counted_reg),
    .count_busy       (u_count.busy_reg),
    .count_idx        (u_count.idx_reg),
    .count_rb         (u_count.rb_reg),
    .count_nrb        (u_count.nrb_reg),
    .count_rbmap      (u_count.rbmap_reg),
    .count_sym        (u_count.sym_reg),
    .count_sf         (u_count.sf_reg),
    .count_cp_ext     (u_count.cp_ext_reg),
    .count_ports      (u_count.ports_reg),
    .count_first      (u_count.first_reg),
    .count_mask_valid (u_count.mask_valid_reg),
    .count_mask_last  (u_count.mask_last_reg),
    .count_mask       (u_count.mask_reg),
    .count_acc        (u_count.acc_reg),
    .rd_active_reg    (rd_active_reg),
    .left_reg         (left_reg),
    .act_tag_reg      (act_tag_reg),
    .act_ports_reg    (act_ports_reg),
    .act_first_reg    (act_first_reg),
    .act_rbmap_reg    (act_rbmap_reg),
    .act_nrb_reg      (act_nrb_reg),
    .prod_busy_reg    (prod_busy_reg),
    .prod_rb_reg      (prod_rb_reg),
    .cons_valid_reg   (cons_valid_reg),
    .cons_mask_reg    (cons_mask_reg),
    .cons_rb_start_reg(cons_rb_start_reg),
    .pick_bank        (pick_bank),
    .mask_level       (mask_level),
    .mask_rd_ptr      (u_mask_fifo.rd_ptr_reg),
    .mask_mem0        (u_mask_fifo.mem[0]),
    .mask_mem1        (u_mask_fifo.mem[1]),
    .mask_mem2        (u_mask_fifo.mem[2]),
    .mask_mem3        (u_mask_fifo.mem[3]),
    .issued_reg       (issued_reg),
    .issued_sc_reg    (issued_sc_reg),
    .issued_left_reg  (issued_left_reg),
    .issued_last_reg  (issued_last_reg),
    .out_level        (out_level),
    .out_rd_ptr       (u_out_fifo.rd_ptr_reg),
    .out_mem0         (u_out_fifo.mem[0]),
    .out_mem1         (u_out_fifo.mem[1]),
    .out_mem2         (u_out_fifo.mem[2]),
    .out_mem3         (u_out_fifo.mem[3]),
    .m_re_valid       (m_re_valid),
    .stale            (u_flow_checker.stale),
    .prev_open        (u_flow_checker.prev_open),
    .prev_left        (u_flow_checker.prev_left),
    .prev_sc          (u_flow_checker.prev_sc),
    .wait_count       (u_flow_checker.wait_count),
    .hit_prev         (u_flow_checker.hit_prev),
    .bank_prev        (u_flow_checker.bank_prev)
);
