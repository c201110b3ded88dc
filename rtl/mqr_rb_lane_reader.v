`include "mqr_defs.vh"

module mqr_rb_lane_reader #(
    parameter integer NUM_ANTENNAS = 4,
    parameter integer ADDR_W = 13
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire cfg_input_en,
    input wire [`MQR_CELL_ID_W-1:0] cfg_cell_id,
    input wire cfg_cp_ext,
    input wire cfg_tdd,
    input wire [`MQR_NUM_CTX*`MQR_CTX_FIELD_W-1:0] ctx_table,

    input wire ev_valid,
    input wire [`MQR_ANT_W-1:0] ev_ant,
    input wire ev_first,
    input wire ev_last,
    input wire ev_eos,
    input wire [`MQR_TAG_W-1:0] ev_tag,
    output wire [NUM_ANTENNAS*3-1:0] wr_slot,

    input wire wr_hit,
    input wire wr_bank,

    input  wire [NUM_ANTENNAS-1:0] fft_slot_take,
    output wire [NUM_ANTENNAS-1:0] rb_slot_free,

    input wire est_done,
    input wire [`MQR_SYM_W-1:0] est_done_sym,
    input wire [`MQR_CTX_W-1:0] est_done_ctx,
    input wire [`MQR_EST_SLOT_W-1:0] est_done_slot,
    input wire est_release,

    output wire rd_en,
    output wire rd_bank,
    output wire [ADDR_W-1:0] rd_addr,
    input wire [NUM_ANTENNAS*`MQR_RE_STORE_W-1:0] rd_data,

    output wire m_re_valid,
    input wire m_re_ready,
    output wire [NUM_ANTENNAS*`MQR_RE_W-1:0] m_re_data,
    output wire [NUM_ANTENNAS*`MQR_EXP_W-1:0] m_re_exp,
    output wire [`MQR_SC_W-1:0] m_re_sc,
    output wire [`MQR_TAG_W-1:0] m_re_tag,
    output wire m_re_last,
    output wire m_re_eos,
    output wire [`MQR_RE_LEFT_W-1:0] m_re_left,
    output wire [`MQR_MAX_PORTS*`MQR_EST_SLOT_W-1:0] m_re_est_slot,

    output wire busy
);

  localparam integer NA = NUM_ANTENNAS;
  localparam integer ANT_IDX_W = (NA > 1) ? $clog2(NA) : 1;
  localparam integer SLOTS = `MQR_RB_SLOTS;
  localparam integer SEQ_W = 4;
  localparam integer IDX_W = 3;
  localparam integer TAG_W = `MQR_TAG_W;
  localparam integer CTX_W = `MQR_CTX_FIELD_W;
  localparam integer EXP_W = `MQR_EXP_W;
  localparam integer RE_W = `MQR_RE_W;
  localparam integer STORE_W = `MQR_RE_STORE_W;
  localparam integer SHIFT_W = `MQR_RE_SHIFT_W;
  localparam [EXP_W-1:0] EXP_FRAC = `MQR_FFT_BIN_FRAC;
  localparam integer SC_W = `MQR_SC_W;
  localparam integer LEFT_W = `MQR_RE_LEFT_W;
  localparam integer EST_W = `MQR_MAX_PORTS * `MQR_EST_SLOT_W;
  localparam integer HELD_W = 4;
  localparam integer RB_W = 7;
  localparam integer SC_PER_RB = 12;
  localparam integer MASK_FIFO_W = RB_W + SC_PER_RB;
  localparam integer TOKEN_FIFO_W = TAG_W + SEQ_W;
  localparam integer RBMAP_W = 128;
  localparam integer OUT_DEPTH = 4;
  localparam integer OUT_LEVEL_W = 3;

  // output beat
  localparam integer OUT_DATA_LSB = 0;
  localparam integer OUT_EXP_LSB = OUT_DATA_LSB + NA * RE_W;
  localparam integer OUT_SC_LSB = OUT_EXP_LSB + NA * EXP_W;
  localparam integer OUT_TAG_LSB = OUT_SC_LSB + SC_W;
  localparam integer OUT_LAST = OUT_TAG_LSB + TAG_W;
  localparam integer OUT_EOS = OUT_LAST + 1;
  localparam integer OUT_LEFT_LSB = OUT_EOS + 1;
  localparam integer OUT_EST_LSB = OUT_LEFT_LSB + LEFT_W;
  localparam integer OUT_W = OUT_EST_LSB + EST_W;

  `include "mqr_nrb.vh"

  function [`MQR_SYM_W-1:0] first_data_of;
    input [`MQR_CTX_CFI_W-1:0] cfi;
    begin
      first_data_of = (cfi == 3'd0) ? 4'd1 : {1'b0, cfi};
    end
  endfunction

  // cell shift
  wire [`MQR_CELL_ID_W+13:0] cell_div6_product = cfg_cell_id * 14'd10923;
  wire [1:0] cell_div6_low = cell_div6_product[16+:2];
  reg [2:0] vshift_reg;

  // the cell id is static while the carrier runs, so its shift is taken one cycle late
  always @(posedge clk) begin
    vshift_reg <= cfg_cell_id[2:0] - ({cell_div6_low[0], 2'b00} + {cell_div6_low, 1'b0});
  end

  // ring state
  reg [SEQ_W-1:0] alloc_seq_reg;
  reg [SEQ_W-1:0] rd_seq_reg;
  reg [NA*SEQ_W-1:0] wr_seq_reg;
  reg [NA*HELD_W-1:0] held_reg;
  reg [NA-1:0] pending_reg;
  reg [NA-1:0] writing_reg;
  reg [NA-1:0] first_seen_reg;
  reg [NA-1:0] last_valid_reg;
  reg [NA*`MQR_SYM_W-1:0] last_sym_reg;
  reg [NA*`MQR_CTX_W-1:0] last_ctx_reg;

  reg [SLOTS*TAG_W-1:0] entry_tag_reg;
  reg [SLOTS*NA*EXP_W-1:0] entry_exp_reg;
  reg [SLOTS*LEFT_W-1:0] entry_count_reg;
  reg [SLOTS*NA-1:0] entry_written_reg;
  reg [SLOTS-1:0] entry_counted_reg;
  reg [SLOTS*EST_W-1:0] entry_est_slot_reg;

  // write events
  wire ev_symbol = ev_valid && !ev_eos && !clear;
  wire [31:0] ev_ant_index = {{(32 - `MQR_ANT_W) {1'b0}}, ev_ant};
  wire [SEQ_W-1:0] ev_seq = wr_seq_reg[ev_ant[ANT_IDX_W-1:0]*SEQ_W+:SEQ_W];
  wire [IDX_W-1:0] ev_idx = ev_seq[IDX_W-1:0];
  wire [`MQR_CTX_W-1:0] ev_ctx_sel = `MQR_TAG_CTX(ev_tag);
  wire [CTX_W-1:0] ev_ctx = ctx_table[ev_ctx_sel*CTX_W+:CTX_W];
  wire [`MQR_SYM_W-1:0] ev_sym = `MQR_TAG_SYM(ev_tag);
  wire ev_cp_ext = `MQR_TAG_CPEXT(ev_tag);
  wire [`MQR_PORTS_W-1:0] ev_ports = `MQR_CTX_PORTS(ev_ctx);
  wire ev_data = (ev_sym >= first_data_of(`MQR_CTX_CFI(ev_ctx))) && (|`MQR_CTX_RB(ev_ctx));
  wire alloc = ev_symbol && ev_first && (ev_seq == alloc_seq_reg);
  wire [IDX_W-1:0] alloc_idx = alloc_seq_reg[IDX_W-1:0];
  wire [EST_W-1:0] alloc_est_slot;

  // rb counting
  wire count_done;
  wire [IDX_W-1:0] count_idx;
  wire [LEFT_W-1:0] count_value;

  mqr_rb_re_count #(
      .IDX_W  (IDX_W),
      .RBMAP_W(RBMAP_W)
  ) u_count (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .start         (alloc),
      .start_idx     (alloc_idx),
      .nrb           (nrb_of(`MQR_CTX_BW(ev_ctx))),
      .rbmap         ({{(RBMAP_W - `MQR_NRB_MAX) {1'b0}}, `MQR_CTX_RB(ev_ctx)}),
      .sym           (ev_sym),
      .sf            (`MQR_TAG_SF(ev_tag)),
      .cp_ext        (ev_cp_ext),
      .tdd           (cfg_tdd),
      .ports         (ev_ports),
      .vshift        (vshift_reg),
      .first_data_sym(first_data_of(`MQR_CTX_CFI(ev_ctx))),
      .done          (count_done),
      .done_idx      (count_idx),
      .done_count    (count_value)
  );

  // token queue
  wire token_valid;
  wire [TOKEN_FIFO_W-1:0] token_data;
  wire token_pop;
  wire token_push = ev_valid && ev_eos && !clear && (ev_ant == {`MQR_ANT_W{1'b0}});
  wire [SEQ_W-1:0] token_seq = token_data[TAG_W+:SEQ_W];
  wire [TAG_W-1:0] token_tag = token_data[0+:TAG_W];
  wire token_ready;
  wire [2:0] token_level;

  mqr_fifo #(
      .DEPTH(4),
      .WIDTH(TOKEN_FIFO_W)
  ) u_token_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .s_valid(token_push),
      .s_ready(token_ready),
      .s_data ({wr_seq_reg[0+:SEQ_W], ev_tag}),
      .m_valid(token_valid),
      .m_ready(token_pop),
      .m_data (token_data),
      .level  (token_level)
  );

  // head of the ring
  wire [IDX_W-1:0] head_idx = rd_seq_reg[IDX_W-1:0];
  wire head_exists = (rd_seq_reg != alloc_seq_reg);
  wire head_written = &entry_written_reg[head_idx*NA+:NA];
  wire head_counted = entry_counted_reg[head_idx];
  wire head_est_ready;
  wire [LEFT_W-1:0] head_count = entry_count_reg[head_idx*LEFT_W+:LEFT_W];
  wire [TAG_W-1:0] head_tag = entry_tag_reg[head_idx*TAG_W+:TAG_W];
  wire [`MQR_CTX_W-1:0] head_ctx_sel = `MQR_TAG_CTX(head_tag);
  wire [CTX_W-1:0] head_ctx = ctx_table[head_ctx_sel*CTX_W+:CTX_W];
  wire token_turn = token_valid && (token_seq == rd_seq_reg);

  reg rd_active_reg;
  wire start = !clear && !rd_active_reg && head_exists && head_written && head_counted && head_est_ready &&
      !token_turn;
  wire start_empty = start && (head_count == {LEFT_W{1'b0}});

  // active symbol
  reg [TAG_W-1:0] act_tag_reg;
  reg [NA*EXP_W-1:0] act_exp_base_reg;
  reg [EST_W-1:0] act_est_slot_reg;
  reg [LEFT_W-1:0] left_reg;
  reg [ADDR_W-1:0] act_slot_base_reg;
  reg [6:0] act_nrb_reg;
  reg [SC_W-1:0] act_nsc_half_reg;
  reg [RBMAP_W-1:0] act_rbmap_reg;
  reg [`MQR_PORTS_W-1:0] act_ports_reg;
  reg [`MQR_SYM_W-1:0] act_first_reg;
  reg prod_busy_reg;
  reg [6:0] prod_rb_reg;

  wire [IDX_W-1:0] slot_num = head_idx;
  wire [ADDR_W-1:0] slot_base = {1'b0, slot_num, 9'd0} + {4'd0, slot_num, 6'd0} +
      {6'd0, slot_num, 4'd0} + {7'd0, slot_num, 3'd0};
  wire [6:0] head_nrb = nrb_of(`MQR_CTX_BW(head_ctx));

  // word exponents of the head symbol, at shift 0
  wire [NA*EXP_W-1:0] head_exp = entry_exp_reg[head_idx*NA*EXP_W+:NA*EXP_W];
  wire [NA*EXP_W-1:0] exp_base;

  genvar e;
  generate
    for (e = 0; e < NA; e = e + 1) begin : g_exp
      assign exp_base[e*EXP_W+:EXP_W] = head_exp[e*EXP_W+:EXP_W] - EXP_FRAC;
    end
  endgenerate

  // rb masks of the active symbol
  wire [11:0] prod_mask;
  wire mask_ready;
  wire mask_valid;
  wire [MASK_FIFO_W-1:0] mask_data;
  wire mask_pop;
  wire [2:0] mask_level;
  wire prod_step = prod_busy_reg && mask_ready;

  mqr_rb_re_class u_read_class (
      .rb            (prod_rb_reg),
      .allocated     (act_rbmap_reg[prod_rb_reg]),
      .sym           (`MQR_TAG_SYM(act_tag_reg)),
      .sf            (`MQR_TAG_SF(act_tag_reg)),
      .cp_ext        (`MQR_TAG_CPEXT(act_tag_reg)),
      .tdd           (cfg_tdd),
      .ports         (act_ports_reg),
      .vshift        (vshift_reg),
      .nrb           (act_nrb_reg),
      .first_data_sym(act_first_reg),
      .data_mask     (prod_mask)
  );

  mqr_fifo #(
      .DEPTH(4),
      .WIDTH(MASK_FIFO_W)
  ) u_mask_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .s_valid(prod_step && (|prod_mask)),
      .s_ready(mask_ready),
      .s_data ({prod_rb_reg, prod_mask}),
      .m_valid(mask_valid),
      .m_ready(mask_pop),
      .m_data (mask_data),
      .level  (mask_level)
  );

  // re selection in the current rb
  reg cons_valid_reg;
  reg [11:0] cons_mask_reg;
  reg [SC_W-1:0] cons_rb_start_reg;
  reg [ADDR_W-1:0] cons_base_lo_reg;
  reg [ADDR_W-1:0] cons_base_hi_reg;
  reg [3:0] cons_split_reg;
  assign mask_pop = !cons_valid_reg && mask_valid;

  wire [RB_W-1:0] load_rb = mask_data[SC_PER_RB+:RB_W];
  wire [SC_W-1:0] load_rb_start = {2'b00, load_rb, 2'b00} + {1'b0, load_rb, 3'b000};
  wire [SC_W-1:0] load_split_full = act_nsc_half_reg - load_rb_start;
  wire [3:0] load_split = (load_rb_start >= act_nsc_half_reg) ? 4'd0 :
      (load_split_full >= 11'd12) ? 4'd12 : load_split_full[3:0];

  reg [3:0] pick;
  integer pick_index;
  always @(*) begin
    pick = 4'd0;
    for (pick_index = 11; pick_index >= 0; pick_index = pick_index - 1) begin
      if (cons_mask_reg[pick_index]) begin
        pick = pick_index[3:0];
      end
    end
  end

  wire [11:0] pick_onehot = 12'd1 << pick;
  wire pick_bank = (pick >= cons_split_reg);
  wire [ADDR_W-1:0] pick_addr = (pick_bank ? cons_base_hi_reg : cons_base_lo_reg) + {{(ADDR_W - 4) {1'b0}}, pick};
  wire [SC_W-1:0] pick_sc = cons_rb_start_reg + {{(SC_W - 4) {1'b0}}, pick};

  wire [OUT_LEVEL_W-1:0] out_level;
  reg issued_reg;
  wire credit_ok = ({1'b0, out_level} + {{OUT_LEVEL_W{1'b0}}, issued_reg}) < OUT_DEPTH[OUT_LEVEL_W:0];
  wire issue = rd_active_reg && cons_valid_reg && credit_ok && !clear && !(wr_hit && (wr_bank == pick_bank));
  wire issue_last = issue && (left_reg == {{(LEFT_W - 1) {1'b0}}, 1'b1});
  wire free_entry = start_empty || issue_last;

  assign rd_en   = issue;
  assign rd_bank = pick_bank;
  assign rd_addr = pick_addr;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      rd_active_reg  <= 1'b0;
      prod_busy_reg  <= 1'b0;
      cons_valid_reg <= 1'b0;
      prod_rb_reg    <= 7'd0;
      left_reg       <= {LEFT_W{1'b0}};
    end else begin
      if (start && !start_empty) begin
        rd_active_reg <= 1'b1;
        prod_busy_reg <= 1'b1;
        prod_rb_reg   <= 7'd0;
        left_reg      <= head_count;
      end else begin
        if (issue) begin
          left_reg <= left_reg - {{(LEFT_W - 1) {1'b0}}, 1'b1};
        end
        if (issue_last) begin
          rd_active_reg <= 1'b0;
        end
        if (prod_step) begin
          prod_rb_reg <= prod_rb_reg + 7'd1;
          if (prod_rb_reg == act_nrb_reg - 7'd1) begin
            prod_busy_reg <= 1'b0;
          end
        end
      end
      if (mask_pop) begin
        cons_valid_reg <= 1'b1;
      end else if (issue && ((cons_mask_reg & ~pick_onehot) == 12'd0)) begin
        cons_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      act_tag_reg <= {
        head_tag[TAG_W-1:`MQR_TAG_ANT_LSB+`MQR_ANT_W],
        {`MQR_ANT_W{1'b0}},
        head_tag[0+:`MQR_TAG_ANT_LSB]
      };
      act_exp_base_reg <= exp_base;
      act_est_slot_reg <= entry_est_slot_reg[head_idx*EST_W+:EST_W];
      act_slot_base_reg <= slot_base;
      act_nrb_reg <= head_nrb;
      act_nsc_half_reg <= {2'b00, head_nrb, 2'b00} + {3'b000, head_nrb, 1'b0};
      act_rbmap_reg <= {{(RBMAP_W - `MQR_NRB_MAX) {1'b0}}, `MQR_CTX_RB(head_ctx)};
      act_ports_reg <= `MQR_CTX_PORTS(head_ctx);
      act_first_reg <= first_data_of(`MQR_CTX_CFI(head_ctx));
    end
    if (mask_pop) begin
      cons_mask_reg <= mask_data[0+:SC_PER_RB];
      cons_rb_start_reg <= load_rb_start;
      cons_base_lo_reg <= act_slot_base_reg + {{(ADDR_W - SC_W) {1'b0}}, load_rb_start};
      cons_base_hi_reg  <= act_slot_base_reg + {{(ADDR_W - SC_W) {1'b0}}, load_rb_start} -
          {{(ADDR_W - SC_W) {1'b0}}, act_nsc_half_reg};
      cons_split_reg <= load_split;
    end else if (issue) begin
      cons_mask_reg <= cons_mask_reg & ~pick_onehot;
    end
  end

  // read sideband
  reg [SC_W-1:0] issued_sc_reg;
  reg [LEFT_W-1:0] issued_left_reg;
  reg issued_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      issued_reg <= 1'b0;
    end else begin
      issued_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      issued_sc_reg   <= pick_sc;
      issued_left_reg <= left_reg - {{(LEFT_W - 1) {1'b0}}, 1'b1};
      issued_last_reg <= (left_reg == {{(LEFT_W - 1) {1'b0}}, 1'b1});
    end
  end

  // per-re exponent, e - 6 + shift
  wire [ NA*RE_W-1:0] read_data;
  wire [NA*EXP_W-1:0] read_exp;

  genvar r;
  generate
    for (r = 0; r < NA; r = r + 1) begin : g_read
      wire [STORE_W-1:0] word = rd_data[r*STORE_W+:STORE_W];
      wire [SHIFT_W-1:0] shift = word[RE_W+:SHIFT_W];

      assign read_data[r*RE_W+:RE_W] = word[0+:RE_W];
      assign read_exp[r*EXP_W+:EXP_W] = act_exp_base_reg[r*EXP_W+:EXP_W] +
          {{(EXP_W - SHIFT_W) {1'b0}}, shift};
    end
  endgenerate

  // output queue
  wire out_ready;
  assign token_pop = token_turn && !rd_active_reg && !issued_reg && out_ready && !clear;
  wire out_push = issued_reg || token_pop;
  wire [OUT_W-1:0] out_beat = token_pop ?
      {{EST_W{1'b0}}, {LEFT_W{1'b0}}, 1'b1, 1'b0, token_tag, {SC_W{1'b0}}, {(NA * EXP_W) {1'b0}},
       {(NA * RE_W) {1'b0}}} :
      {act_est_slot_reg, issued_left_reg, 1'b0, issued_last_reg, act_tag_reg, issued_sc_reg, read_exp,
       read_data};
  wire [OUT_W-1:0] out_head;

  mqr_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(OUT_W)
  ) u_out_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (1'b0),
      .s_valid(out_push),
      .s_ready(out_ready),
      .s_data (out_beat),
      .m_valid(m_re_valid),
      .m_ready(m_re_ready),
      .m_data (out_head),
      .level  (out_level)
  );

  assign m_re_data     = out_head[OUT_DATA_LSB+:NA*RE_W];
  assign m_re_exp      = out_head[OUT_EXP_LSB+:NA*EXP_W];
  assign m_re_sc       = out_head[OUT_SC_LSB+:SC_W];
  assign m_re_tag      = out_head[OUT_TAG_LSB+:TAG_W];
  assign m_re_last     = out_head[OUT_LAST];
  assign m_re_eos      = out_head[OUT_EOS];
  assign m_re_left     = out_head[OUT_LEFT_LSB+:LEFT_W];
  assign m_re_est_slot = out_head[OUT_EST_LSB+:EST_W];

  // ring entries
  integer a;
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      entry_written_reg <= {(SLOTS * NA) {1'b0}};
      entry_counted_reg <= {SLOTS{1'b0}};
    end else begin
      if (alloc) begin
        entry_written_reg[alloc_idx*NA+:NA] <= {NA{1'b0}};
        entry_counted_reg[alloc_idx] <= 1'b0;
      end
      if (ev_symbol && ev_last) begin
        entry_written_reg[ev_idx*NA+ev_ant_index] <= 1'b1;
      end
      if (count_done) begin
        entry_counted_reg[count_idx] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    // the tag of antenna 0 replaces that of an antenna which arrived first
    if (alloc || (ev_symbol && ev_first && (ev_ant_index == 0))) begin
      entry_tag_reg[ev_idx*TAG_W+:TAG_W] <= ev_tag;
    end
    if (alloc) begin
      entry_est_slot_reg[alloc_idx*EST_W+:EST_W] <= alloc_est_slot;
    end
    if (ev_symbol && ev_first) begin
      entry_exp_reg[(ev_idx*NA+ev_ant_index)*EXP_W+:EXP_W] <= `MQR_TAG_EXP(ev_tag);
    end
    if (count_done) begin
      entry_count_reg[count_idx*LEFT_W+:LEFT_W] <= count_value;
    end
  end

  // sequence numbers, credits and lane history
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      alloc_seq_reg  <= {SEQ_W{1'b0}};
      rd_seq_reg     <= {SEQ_W{1'b0}};
      wr_seq_reg     <= {(NA * SEQ_W) {1'b0}};
      held_reg       <= {(NA * HELD_W) {1'b0}};
      pending_reg    <= {NA{1'b0}};
      writing_reg    <= {NA{1'b0}};
      first_seen_reg <= {NA{1'b0}};
      last_valid_reg <= {NA{1'b0}};
      last_sym_reg   <= {(NA * `MQR_SYM_W) {1'b0}};
      last_ctx_reg   <= {(NA * `MQR_CTX_W) {1'b0}};
    end else begin
      if (alloc) begin
        alloc_seq_reg <= alloc_seq_reg + {{(SEQ_W - 1) {1'b0}}, 1'b1};
      end
      if (free_entry) begin
        rd_seq_reg <= rd_seq_reg + {{(SEQ_W - 1) {1'b0}}, 1'b1};
      end
      for (a = 0; a < NA; a = a + 1) begin
        held_reg[a*HELD_W+:HELD_W] <= held_reg[a*HELD_W+:HELD_W] +
            {{(HELD_W - 1) {1'b0}}, fft_slot_take[a]} - {{(HELD_W - 1) {1'b0}}, free_entry};
        // the take stays open one cycle past the first bin, until the guard sees the new symbol
        first_seen_reg[a] <= ev_symbol && ev_first && (ev_ant_index == a);
        if (first_seen_reg[a]) begin
          pending_reg[a] <= 1'b0;
        end
        if (fft_slot_take[a]) begin
          pending_reg[a] <= 1'b1;
        end
        if (ev_symbol && (ev_ant_index == a)) begin
          if (ev_first) begin
            writing_reg[a] <= 1'b1;
            last_valid_reg[a] <= 1'b1;
            last_sym_reg[a*`MQR_SYM_W+:`MQR_SYM_W] <= ev_sym;
            last_ctx_reg[a*`MQR_CTX_W+:`MQR_CTX_W] <= ev_ctx_sel;
          end
          if (ev_last) begin
            writing_reg[a] <= 1'b0;
            wr_seq_reg[a*SEQ_W+:SEQ_W] <= ev_seq + {{(SEQ_W - 1) {1'b0}}, 1'b1};
          end
        end
      end
    end
  end

  // slot credits, estimate gating and the estimate guard
  wire [NA-1:0] lane_leading;
  wire [NA-1:0] lane_block;

  mqr_rb_est_guard #(
      .NUM_ANTENNAS(NA),
      .SLOTS       (SLOTS),
      .IDX_W       (IDX_W)
  ) u_guard (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .cfg_cp_ext     (cfg_cp_ext),
      .ctx_table      (ctx_table),
      .alloc          (alloc),
      .alloc_idx      (alloc_idx),
      .alloc_sym      (ev_sym),
      .alloc_cp_ext   (ev_cp_ext),
      .alloc_ctx      (ev_ctx_sel),
      .alloc_nsym     (`MQR_CTX_NSYM(ev_ctx)),
      .alloc_ports    (ev_ports),
      .alloc_data     (ev_data),
      .alloc_est_slot (alloc_est_slot),
      .est_done       (est_done && !clear),
      .est_done_sym   (est_done_sym),
      .est_done_ctx   (est_done_ctx),
      .est_done_slot  (est_done_slot),
      .head_idx       (head_idx),
      .free_entry     (free_entry),
      .free_empty     (start_empty),
      .head_ready     (head_est_ready),
      .est_release    (est_release),
      .lane_leading   (lane_leading),
      .lane_last_valid(last_valid_reg),
      .lane_last_sym  (last_sym_reg),
      .lane_last_ctx  (last_ctx_reg),
      .lane_block_reg (lane_block)
  );

  genvar g;
  generate
    for (g = 0; g < NA; g = g + 1) begin : g_lane
      wire room = (held_reg[g*HELD_W+:HELD_W] < SLOTS[HELD_W-1:0]);
      // a lane still writing the newest entry leads, because its next take opens a new entry
      assign lane_leading[g] = (wr_seq_reg[g*SEQ_W+:SEQ_W] + {{(SEQ_W - 1) {1'b0}}, writing_reg[g]} == alloc_seq_reg);
      assign rb_slot_free[g] = cfg_input_en && !clear && room && !pending_reg[g] && !lane_block[g];
      assign wr_slot[g*3+:3] = wr_seq_reg[g*SEQ_W+:IDX_W];
    end
  endgenerate

  assign busy = head_exists || (|held_reg) || token_valid || m_re_valid || rd_active_reg || issued_reg;

endmodule
