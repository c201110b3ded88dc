`include "mqr_defs.vh"

module mqr_re_buffer_checker #(
    parameter int NUM_ANTENNAS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic cfg_input_en,
    input logic [NUM_ANTENNAS-1:0] fft_slot_take,
    input logic [NUM_ANTENNAS-1:0] rb_slot_free,
    input logic m_re_valid,
    input logic m_re_ready,
    input logic [NUM_ANTENNAS*`MQR_RE_W-1:0] m_re_data,
    input logic [`MQR_SC_W-1:0] m_re_sc,
    input logic [`MQR_TAG_W-1:0] m_re_tag,
    input logic m_re_last,
    input logic m_re_eos,
    input logic [`MQR_RE_LEFT_W-1:0] m_re_left,
    input logic [3:0] alloc_seq_reg,
    input logic [3:0] rd_seq_reg,
    input logic [NUM_ANTENNAS*4-1:0] held_reg,
    input logic [NUM_ANTENNAS-1:0] pending_reg,
    input logic out_push,
    input logic out_ready,
    input logic token_push,
    input logic token_ready,
    input logic alloc,
    input logic ev_symbol,
    input logic ev_first,
    input logic [`MQR_ANT_W-1:0] ev_ant,
    input logic [`MQR_TAG_W-1:0] ev_tag,
    input logic [2:0] ev_idx,
    input logic [8*`MQR_TAG_W-1:0] entry_tag_reg,
    input logic issue,
    input logic wr_hit,
    input logic wr_bank,
    input logic rd_bank
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // re stream handshake
  re_hold :
  assert property (m_re_valid && !m_re_ready |=> m_re_valid && $stable(
      m_re_data
  ) && $stable(
      m_re_sc
  ) && $stable(
      m_re_tag
  ) && $stable(
      m_re_last
  ) && $stable(
      m_re_eos
  ) && $stable(
      m_re_left
  ));
  re_last_left :
  assert property (m_re_valid && !m_re_eos |-> (m_re_last == (m_re_left == '0)));
  re_token_fields :
  assert property (m_re_valid && m_re_eos |-> !m_re_last && (m_re_left == '0));
  re_antenna_zero :
  assert property (m_re_valid |-> (`MQR_TAG_ANT(m_re_tag) == '0));

  // slot credits
  for (genvar a = 0; a < NUM_ANTENNAS; a++) begin : g_lane
    take_needs_free :
    assert property (fft_slot_take[a] |-> rb_slot_free[a]);
    held_bound :
    assert property (held_reg[a*4+:4] <= 4'd8);
    // a symbol's first bin finds its take open, so a lost take is named at
    // that bin and not at the count's wrap when its slot is freed
    first_needs_take :
    assert property (ev_symbol && ev_first && (ev_ant == a) |-> pending_reg[a]);
  end
  free_needs_enable :
  assert property (!cfg_input_en |-> (rb_slot_free == '0));
  ring_bound :
  assert property (4'(alloc_seq_reg - rd_seq_reg) <= 4'd8);

  // no slot is taken twice: a take finds a slot the lane does not hold, and a
  // ring entry is opened only after its last symbol has been read
  for (genvar a = 0; a < NUM_ANTENNAS; a++) begin : g_take
    take_once :
    assert property (fft_slot_take[a] |-> held_reg[a*4+:4] < 4'd8);
  end
  open_once :
  assert property (alloc |-> 4'(alloc_seq_reg - rd_seq_reg) < 4'd8);

  // queues never overflow
  out_no_overflow :
  assert property (out_push |-> out_ready);
  token_no_overflow :
  assert property (token_push |-> token_ready);

  // every antenna brings the symbol that the first one recorded
  logic [`MQR_TAG_W-1:0] entry_tag;
  assign entry_tag = entry_tag_reg[ev_idx*`MQR_TAG_W+:`MQR_TAG_W];
  same_symbol :
  assert property (ev_symbol && ev_first && !alloc |-> (
  `MQR_TAG_SYM(entry_tag)
  ==
  `MQR_TAG_SYM(ev_tag)
  ) && (
  `MQR_TAG_CTX(entry_tag)
  ==
  `MQR_TAG_CTX(ev_tag)
  ));

  // a read never meets a write in its bank
  bank_free :
  assert property (issue && wr_hit |-> (rd_bank != wr_bank));

endmodule

bind mqr_rb_lane_reader mqr_re_buffer_checker #(
    .NUM_ANTENNAS(NUM_ANTENNAS)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .cfg_input_en (cfg_input_en),
    .fft_slot_take(fft_slot_take),
    .rb_slot_free (rb_slot_free),
    .m_re_valid   (m_re_valid),
    .m_re_ready   (m_re_ready),
    .m_re_data    (m_re_data),
    .m_re_sc      (m_re_sc),
    .m_re_tag     (m_re_tag),
    .m_re_last    (m_re_last),
    .m_re_eos     (m_re_eos),
    .m_re_left    (m_re_left),
    .alloc_seq_reg(alloc_seq_reg),
    .rd_seq_reg   (rd_seq_reg),
    .held_reg     (held_reg),
    .pending_reg  (pending_reg),
    .out_push     (out_push),
    .out_ready    (out_ready),
    .token_push   (token_push),
    .token_ready  (token_ready),
    .alloc        (alloc),
    .ev_symbol    (ev_symbol),
    .ev_first     (ev_first),
    .ev_ant       (ev_ant),
    .ev_tag       (ev_tag),
    .ev_idx       (ev_idx),
    .entry_tag_reg(entry_tag_reg),
    .issue        (issue),
    .wr_hit       (wr_hit),
    .wr_bank      (wr_bank),
    .rd_bank      (rd_bank)
);

module mqr_re_buffer_drain_checker #(
    parameter int NUM_CARRIERS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CARRIERS-1:0] cfg_input_en,
    input logic [NUM_CARRIERS-1:0] m_re_valid,
    input logic [NUM_CARRIERS-1:0] rb_busy
);

  // the clear reaches every register in one cycle, and the bins already accepted
  // leave the write pipeline within seven
  localparam int DRAIN_CYCLES = 8;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // with the input enable low, only the output queue keeps a carrier busy
  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    drain_busy :
    assert property ($fell(
        cfg_input_en[c]
    ) ##0 !cfg_input_en[c] [* DRAIN_CYCLES] |-> (!rb_busy[c] || m_re_valid[c]) until
        cfg_input_en[c]);
  end

endmodule

bind mqr_re_buffer mqr_re_buffer_drain_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_drain_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .cfg_input_en(cfg_input_en),
    .m_re_valid  (m_re_valid),
    .rb_busy     (rb_busy)
);

// no CRS symbol takes a slot, and no CRS symbol's estimates complete in it, while
// a symbol that reads the slot's older occupant is unreleased. Symbols are followed from the opening of
// their ring entry to their release, or to their read when they carry no RE,
// and their taps are derived from the tag and context (Interpolator, section
// Taps), not from the estimate guard's counts
module mqr_re_buffer_estimate_checker (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     clear,
    input logic                                     cfg_cp_ext,
    input logic [`MQR_NUM_CTX*`MQR_CTX_FIELD_W-1:0] ctx_table,
    input logic                                     alloc,
    input logic [                   `MQR_TAG_W-1:0] ev_tag,
    input logic                                     free_entry,
    input logic                                     start_empty,
    input logic                                     est_done,
    input logic [                   `MQR_SYM_W-1:0] est_done_sym,
    input logic [                   `MQR_CTX_W-1:0] est_done_ctx,
    input logic [              `MQR_EST_SLOT_W-1:0] est_done_slot,
    input logic                                     est_release
);

  import mqr_crs_taps_pkg::*;

  localparam int CTX_W = `MQR_CTX_FIELD_W;
  localparam int SLOTS = 8;
  localparam int NONE = -1;
  localparam int UNKNOWN = -2;

  typedef struct {
    int seq;
    bit freed;
    int ctx;
    int sym;
    int tap_sym[SLOTS];
    int tap_seq[SLOTS];
  } symbol_t;

  typedef struct {
    int slot;
    int seq;
    int ctx;
    int sym;
  } occupant_t;

  symbol_t symbols[$];
  occupant_t estimating[$];
  int occupant_seq[SLOTS];
  int occupant_ctx[SLOTS];
  int occupant_sym[SLOTS];
  int next_seq;

  function automatic void record(input int k, input int s, input int ctx, input int sym);
    occupant_seq[k] = s;
    occupant_ctx[k] = ctx;
    occupant_sym[k] = sym;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      symbols.delete();
      estimating.delete();
      for (int k = 0; k < SLOTS; k++) occupant_seq[k] = NONE;
      next_seq = 0;
    end else begin
      // estimates complete: the occupant, then every unreleased reader of an older one
      if (est_done) begin
        int k;
        int done_seq;
        k = 4 * crs_group(cfg_cp_ext, int'(est_done_sym)) + int'(est_done_slot);
        done_seq = NONE;
        foreach (estimating[i]) begin
          if (estimating[i].slot == k && estimating[i].ctx == int'(est_done_ctx) &&
              estimating[i].sym == int'(est_done_sym)) begin
            done_seq = estimating[i].seq;
            estimating.delete(i);
            break;
          end
        end
        foreach (symbols[i]) begin
          older_occupant_released :
          assert (done_seq == NONE || symbols[i].tap_seq[k] < 0 || symbols[i].tap_seq[k] >= done_seq)
          else
            $error(
                "estimates of ctx %0d sym %0d done in slot %0d while ctx %0d sym %0d, which reads sym %0d there, is unreleased",
                est_done_ctx,
                est_done_sym,
                k,
                symbols[i].ctx,
                symbols[i].sym,
                symbols[i].tap_sym[k]
            );
        end
      end

      // the oldest read symbol is released, a symbol with no re leaves at its read
      if (est_release) begin
        int found;
        found = NONE;
        foreach (symbols[i]) begin
          if (symbols[i].freed) begin
            found = i;
            break;
          end
        end
        release_pending :
        assert (found != NONE)
        else $error("est_release with no symbol read and unreleased");
        if (found != NONE) symbols.delete(found);
      end
      if (free_entry) begin
        foreach (symbols[i]) begin
          if (!symbols[i].freed) begin
            if (start_empty) symbols.delete(i);
            else symbols[i].freed = 1'b1;
            break;
          end
        end
      end

      // a new ring entry: the slot it takes, then the occupants it reads
      if (alloc) begin
        logic [CTX_W-1:0] ctx_fields;
        symbol_t entry;
        bit cp_ext;
        int ports;
        int nsym;
        int first_data;
        int pos[4];
        int count;
        int ordinal[2];
        int tap_sym[2];
        int taps;
        entry.seq = next_seq;
        entry.freed = 1'b0;
        entry.ctx = int'(`MQR_TAG_CTX(ev_tag));
        entry.sym = int'(`MQR_TAG_SYM(ev_tag));
        ctx_fields = ctx_table[entry.ctx*CTX_W+:CTX_W];
        cp_ext = `MQR_TAG_CPEXT(ev_tag);
        ports = (`MQR_CTX_PORTS(ctx_fields) == `MQR_PORTS_4) ? 4 : (`MQR_CTX_PORTS(ctx_fields) == `MQR_PORTS_2) ? 2 : 1;
        nsym = int'(`MQR_CTX_NSYM(ctx_fields));
        first_data = (`MQR_CTX_CFI(ctx_fields) == 0) ? 1 : int'(`MQR_CTX_CFI(ctx_fields));
        next_seq++;
        for (int k = 0; k < SLOTS; k++) begin
          entry.tap_sym[k] = NONE;
          entry.tap_seq[k] = NONE;
        end
        for (int g = 0; g < 2; g++) begin
          count = crs_symbols(g, ports, cp_ext, nsym, pos);
          for (int i = 0; i < count; i++) begin
            if (pos[i] == entry.sym) begin
              occupant_t o;
              o.slot = store_slot(g, i, entry.ctx);
              o.seq  = entry.seq;
              o.ctx  = entry.ctx;
              o.sym  = entry.sym;
              // the take starts the writes of the slot's store bank
              foreach (symbols[j]) begin
                older_occupant_released_at_take :
                assert (symbols[j].tap_seq[o.slot] < 0 || symbols[j].tap_seq[o.slot] >= o.seq)
                else
                  $error(
                      "ctx %0d sym %0d takes slot %0d, whose store bank it starts to write, while ctx %0d sym %0d, which reads sym %0d there, is unreleased",
                      o.ctx,
                      o.sym,
                      o.slot,
                      symbols[j].ctx,
                      symbols[j].sym,
                      symbols[j].tap_sym[o.slot]
                  );
              end
              estimating.push_back(o);
              record(o.slot, o.seq, o.ctx, o.sym);
              foreach (symbols[j]) begin
                if (symbols[j].ctx == entry.ctx && symbols[j].tap_sym[o.slot] == entry.sym &&
                    symbols[j].tap_seq[o.slot] == NONE)
                  symbols[j].tap_seq[o.slot] = entry.seq;
              end
            end
          end
        end
        if (entry.sym >= first_data && (|`MQR_CTX_RB(ctx_fields))) begin
          for (int g = 0; g < 2; g++) begin
            taps = crs_taps(g, ports, cp_ext, nsym, entry.sym, ordinal, tap_sym);
            for (int t = 0; t < taps; t++) begin
              int k;
              k = store_slot(g, ordinal[t], entry.ctx);
              entry.tap_sym[k] = tap_sym[t];
              if (tap_sym[t] > entry.sym) begin
                entry.tap_seq[k] = NONE;
              end else if (occupant_seq[k] != NONE && occupant_ctx[k] == entry.ctx &&
                           occupant_sym[k] == tap_sym[t]) begin
                entry.tap_seq[k] = occupant_seq[k];
              end else begin
                entry.tap_seq[k] = UNKNOWN;
              end
            end
          end
        end
        symbols.push_back(entry);
      end
    end
  end

endmodule

bind mqr_rb_lane_reader mqr_re_buffer_estimate_checker u_estimate_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .cfg_cp_ext   (cfg_cp_ext),
    .ctx_table    (ctx_table),
    .alloc        (alloc),
    .ev_tag       (ev_tag),
    .free_entry   (free_entry),
    .start_empty  (start_empty),
    .est_done     (est_done),
    .est_done_sym (est_done_sym),
    .est_done_ctx (est_done_ctx),
    .est_done_slot(est_done_slot),
    .est_release  (est_release)
);
