`include "mqr_defs.vh"

// inputs of the RE buffer as the FFT, the CRS estimator and the control unit
// drive them, for one carrier at 1.4 MHz
module mqr_re_buffer_env #(
    parameter int NUM_ANTENNAS = 2
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     cfg_input_en,
    input logic                                     cfg_epoch,
    input logic [               `MQR_CELL_ID_W-1:0] cfg_cell_id,
    input logic                                     cfg_cp_ext,
    input logic                                     cfg_tdd,
    input logic [`MQR_NUM_CTX*`MQR_CTX_FIELD_W-1:0] ctx_table,
    input logic                                     s_bin_valid,
    input logic                                     s_bin_first,
    input logic                                     s_bin_last,
    input logic                                     s_bin_eos,
    input logic [                   `MQR_TAG_W-1:0] s_bin_tag,
    input logic [              `MQR_BIN_IDX_W-1:0] s_bin_index,
    input logic [                 NUM_ANTENNAS-1:0] fft_slot_take,
    input logic [                 NUM_ANTENNAS-1:0] rb_slot_free,
    input logic                                     est_done,
    input logic [                   `MQR_SYM_W-1:0] est_done_sym,
    input logic [                   `MQR_CTX_W-1:0] est_done_ctx,
    input logic [              `MQR_EST_SLOT_W-1:0] est_done_slot,
    input logic                                     m_re_valid,
    input logic                                     m_re_ready,
    input logic                                     m_re_last,
    input logic                                     m_re_eos,
    input logic [                   `MQR_TAG_W-1:0] m_re_tag,
    input logic                                     est_release,
    input logic                                     watch_write,
    input logic [                   `MQR_ANT_W-1:0] watch_ant,
    input logic                                     w_bank,
    input logic [                                3:0] ram_watch_write
);

  localparam int NA = NUM_ANTENNAS;
  localparam int CTX_W = `MQR_CTX_FIELD_W;
  localparam int SYM_W = `MQR_SYM_W;
  localparam int ID_W = `MQR_CTX_W + `MQR_SF_W + SYM_W;

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  m_reset :
  assume property (@(posedge clk) started || !rst_n);

  // configuration fixed while the carrier runs
  m_enable :
  assume property (@(posedge clk) cfg_input_en);
  m_fixed :
  assume property (@(posedge clk) !started || {cfg_epoch, cfg_cell_id, cfg_cp_ext, cfg_tdd} == $past(
      {cfg_epoch, cfg_cell_id, cfg_cp_ext, cfg_tdd}
  ));

  // context fields the buffer reads
  function automatic logic [SYM_W-1:0] nsym_of(input logic [CTX_W-1:0] ctx);
    return `MQR_CTX_NSYM(ctx);
  endfunction

  function automatic logic is_crs(input logic [CTX_W-1:0] ctx, input logic [SYM_W-1:0] sym);
    logic g0;
    logic g1;
    g0 = cfg_cp_ext ? (sym == 0 || sym == 3 || sym == 6 || sym == 9) : (sym == 0 || sym == 4 || sym == 7 || sym == 11);
    g1 = `MQR_CTX_PORTS(ctx) == `MQR_PORTS_4 && (sym == 1 || sym == (cfg_cp_ext ? 7 : 8));
    return g0 || g1;
  endfunction

  // estimate slot of a crs symbol (CRS estimator, section Estimate slots)
  function automatic logic [1:0] slot_of(input logic [`MQR_CTX_W-1:0] ctx_sel, input logic [SYM_W-1:0] sym);
    if (sym == 4'd1) return {ctx_sel[0], 1'b0};
    if (sym == (cfg_cp_ext ? 4'd7 : 4'd8)) return {ctx_sel[0], 1'b1};
    if (cfg_cp_ext) return (sym < 4'd3) ? 2'd0 : (sym < 4'd6) ? 2'd1 : (sym < 4'd9) ? 2'd2 : 2'd3;
    return (sym < 4'd4) ? 2'd0 : (sym < 4'd7) ? 2'd1 : (sym < 4'd11) ? 2'd2 : 2'd3;
  endfunction

  wire [`MQR_NUM_CTX-1:0][CTX_W-1:0] ctx_now = ctx_table;
  for (genvar c = 0; c < `MQR_NUM_CTX; c++) begin : g_ctx
    m_bandwidth :
    assume property (@(posedge clk) `MQR_CTX_BW(ctx_now[c]) == `MQR_BW_1M4);
    m_ports :
    assume property (@(posedge clk) `MQR_CTX_PORTS(ctx_now[c]) != 2'd3);
    wire [SYM_W-1:0] nsym = nsym_of(ctx_now[c]);
    m_nsym :
    assume property (@(posedge clk) nsym >= 4'd3 && nsym <= (cfg_cp_ext ? 4'd12 : 4'd14));
    m_cfi :
    assume property (@(posedge clk) `MQR_CTX_CFI(ctx_now[c]) <= 3'd3);
  end

  // bins: carrier 0, this epoch, 128 points
  wire tag_ok = s_bin_tag[`MQR_TAG_CARRIER_LSB+:`MQR_CARRIER_W] == '0 && s_bin_tag[`MQR_TAG_EPOCH_LSB] == cfg_epoch &&
      s_bin_tag[`MQR_TAG_NSIZE_LSB+:`MQR_NSIZE_W] == '0 && s_bin_tag[`MQR_TAG_ANT_LSB+:`MQR_ANT_W] < `MQR_ANT_W'(NA) &&
      s_bin_tag[`MQR_TAG_CPEXT_LSB] == cfg_cp_ext;

  m_tag :
  assume property (@(posedge clk) !s_bin_valid || tag_ok);
  m_index :
  assume property (@(posedge clk) !s_bin_valid || s_bin_index < `MQR_BIN_IDX_W'(128));
  m_bin_flags :
  assume property (@(posedge clk) !s_bin_valid || !s_bin_eos || (!s_bin_first && !s_bin_last));


  // one symbol per take and antenna, bins of one symbol not interleaved with
  // another's; a symbol may skip bins, which only widens the proof
  wire [`MQR_ANT_W-1:0] ant = `MQR_TAG_ANT(s_bin_tag);
  wire [ID_W-1:0] bin_id = {`MQR_TAG_CTX(s_bin_tag), `MQR_TAG_SF(s_bin_tag), `MQR_TAG_SYM(s_bin_tag)};
  wire bin_symbol = s_bin_valid && !s_bin_eos;
  logic [NA-1:0] open;
  logic [NA*4-1:0] unwritten;
  logic [NA*ID_W-1:0] open_id;
  logic [NA*4-1:0] count;
  logic [3:0] new_count;
  logic [15:0][ID_W-1:0] seq_id;
  logic last_valid;
  logic [ID_W-1:0] last_id;
  logic [15:0][NA-1:0] done_mask;

  // a symbol counts as written once its last bin reaches the write stage, 7
  // cycles after the port, because the CRS estimator sees its REs only then
  localparam int WRITE_DELAY = 7;
  logic [WRITE_DELAY-1:0] last_delay;
  logic [WRITE_DELAY-1:0][3:0] last_index;
  logic [WRITE_DELAY-1:0][`MQR_ANT_W-1:0] last_ant;

  wire [3:0] ant_count = count[ant*4+:4];
  wire is_new = ant_count == new_count;
  wire [`MQR_CTX_W-1:0] last_ctx = last_id[ID_W-1-:`MQR_CTX_W];
  wire [`MQR_SF_W-1:0] last_sf = last_id[SYM_W+:`MQR_SF_W];
  wire [SYM_W-1:0] last_sym = last_id[SYM_W-1:0];
  wire last_of_subframe = (last_sym + 4'd1) >= nsym_of(ctx_now[last_ctx]);
  wire [ID_W-1:0] next_id = last_of_subframe ?
      {last_ctx + 2'd1, (last_sf == 4'd9) ? 4'd0 : last_sf + 4'd1, 4'd0} : {last_ctx, last_sf, last_sym + 4'd1};

  // contexts in use from the first bin of their subframe until its token leaves
  logic [`MQR_NUM_CTX-1:0] in_use;
  logic token_sent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= '0;
      unwritten <= '0;
      count <= '0;
      new_count <= '0;
      last_valid <= 1'b0;
      in_use <= '0;
      token_sent <= 1'b0;
      done_mask <= '0;
      last_delay <= '0;
    end else begin
      for (int a = 0; a < NA; a++) begin
        logic first;
        first = bin_symbol && s_bin_first && ant == `MQR_ANT_W'(a);
        if (first) begin
          open[a] <= 1'b1;
          open_id[a*ID_W+:ID_W] <= bin_id;
          count[a*4+:4] <= count[a*4+:4] + 4'd1;
        end
        if (bin_symbol && s_bin_last && ant == `MQR_ANT_W'(a)) open[a] <= 1'b0;
        unwritten[a*4+:4] <= unwritten[a*4+:4] + 4'(fft_slot_take[a]) - 4'(first);
      end
      if (bin_symbol && s_bin_first && is_new) begin
        new_count <= new_count + 4'd1;
        seq_id[new_count] <= bin_id;
        last_valid <= 1'b1;
        last_id <= bin_id;
        in_use[`MQR_TAG_CTX(s_bin_tag)] <= 1'b1;
        done_mask[new_count] <= '0;
        if (!last_valid || last_of_subframe) token_sent <= 1'b0;
      end
      last_delay <= {last_delay[WRITE_DELAY-2:0], bin_symbol && s_bin_last};
      last_index <= {last_index[WRITE_DELAY-2:0], ant_count - 4'd1};
      last_ant <= {last_ant[WRITE_DELAY-2:0], ant};
      if (last_delay[WRITE_DELAY-1]) done_mask[last_index[WRITE_DELAY-1]][last_ant[WRITE_DELAY-1]] <= 1'b1;
      if (s_bin_valid && s_bin_eos) token_sent <= 1'b1;
      if (m_re_valid && m_re_ready && m_re_eos) in_use[`MQR_TAG_CTX(m_re_tag)] <= 1'b0;
    end
  end

  for (genvar a = 0; a < NA; a++) begin : g_lane
    wire own = ant == `MQR_ANT_W'(a);
    m_take :
    assume property (@(posedge clk) !fft_slot_take[a] || rb_slot_free[a]);
    m_first :
    assume property (@(posedge clk) !(bin_symbol && s_bin_first && own) ||
        (open == '0 && unwritten[a*4+:4] != 4'd0 && !s_bin_last));
    m_rest :
    assume property (@(posedge clk) !(bin_symbol && !s_bin_first && own) ||
        (open[a] && bin_id == open_id[a*ID_W+:ID_W]));
    m_alone :
    assume property (@(posedge clk) !(s_bin_valid && own) || open == '0 || open[a]);
  end

  // every antenna brings the same symbols: a new one follows the last in its
  // subframe or opens the next subframe in the next context, which is free.
  // The first may be any symbol, which widens the proof and shortens the
  // path to a symbol with data
  wire [SYM_W-1:0] bin_sym = s_bin_tag[`MQR_TAG_SYM_LSB+:SYM_W];
  wire [`MQR_CTX_W-1:0] bin_ctx_sel = s_bin_tag[`MQR_TAG_CTX_LSB+:`MQR_CTX_W];
  wire bin_opens = bin_symbol && s_bin_first;
  wire new_ok = !last_valid || bin_id == next_id;
  wire old_ok = 4'(new_count - ant_count) <= 4'd8 && bin_id == seq_id[ant_count];

  m_sequence :
  assume property (@(posedge clk) !bin_opens || (is_new ? new_ok : old_ok));
  m_downlink :
  assume property (@(posedge clk) !bin_opens || bin_sym < nsym_of(ctx_now[bin_ctx_sel]));
  m_context_free :
  assume property (@(posedge clk) !(bin_opens && is_new && (bin_sym == 4'd0 || !last_valid)) ||
      !in_use[bin_ctx_sel]);

`ifdef RB_FFT_STREAM
  // bins as the FFT streams them: bit-reversed, so bins of consecutive cycles
  // lie in opposite halves of the band and their writes in opposite banks, and
  // at least 8 cycles between new symbols, because a symbol at 1.4 MHz has 128
  // bins and the RE count takes 8 cycles
  logic bin_prev;
  logic index_msb_prev;
  logic [2:0] since_new;
  always_ff @(posedge clk) begin
    bin_prev <= rst_n && bin_symbol;
    index_msb_prev <= s_bin_index[6];
    if (!rst_n) since_new <= 3'd7;
    else if (bin_opens && is_new) since_new <= '0;
    else if (since_new != 3'd7) since_new <= since_new + 3'd1;
  end
  m_alternate :
  assume property (@(posedge clk) !(bin_prev && bin_symbol) || s_bin_index[6] != index_msb_prev);
  m_symbol_gap :
  assume property (@(posedge clk) !(bin_opens && is_new) || since_new == 3'd7);
`endif

  // a token on antenna 0 once the last symbol of a subframe is written there
  wire [`MQR_SF_W-1:0] bin_sf = s_bin_tag[`MQR_TAG_SF_LSB+:`MQR_SF_W];
  wire token_ok = ant == '0 && !open[0] && last_valid && last_of_subframe && !token_sent && count[3:0] == new_count &&
      bin_ctx_sel == last_ctx && bin_sf == last_sf;

  m_token :
  assume property (@(posedge clk) !(s_bin_valid && s_bin_eos) || token_ok);

  // context fields change only while the context is free
  for (genvar c = 0; c < `MQR_NUM_CTX; c++) begin : g_stable
    m_context_stable :
    assume property (@(posedge clk) !started || !in_use[c] || ctx_now[c] == $past(ctx_now[c]));
  end

  // crs estimator: each crs symbol once every antenna has written it, in order
  logic [3:0] crs_head;
  wire [ID_W-1:0] crs_id = seq_id[crs_head];
  wire [`MQR_CTX_W-1:0] crs_ctx = crs_id[ID_W-1-:`MQR_CTX_W];
  wire [SYM_W-1:0] crs_sym = crs_id[SYM_W-1:0];
  wire crs_written = crs_head != new_count && &done_mask[crs_head];
  wire crs_symbol = is_crs(ctx_now[crs_ctx], crs_sym);

  always_ff @(posedge clk) begin
    if (!rst_n) crs_head <= '0;
    else if (crs_written && (!crs_symbol || est_done)) crs_head <= crs_head + 4'd1;
  end

  wire [1:0] crs_slot = slot_of(crs_ctx, crs_sym);
  wire done_ok = crs_written && crs_symbol && est_done_ctx == crs_ctx && est_done_sym == crs_sym &&
      est_done_slot == crs_slot;

  m_done :
  assume property (@(posedge clk) !est_done || done_ok);

  // interpolator: one release per symbol whose last beat has left, in order,
  // with at most seven symbols between that beat and the release
  logic [3:0] unreleased;
  wire last_leaves = m_re_valid && m_re_ready && m_re_last;

  always_ff @(posedge clk) begin
    if (!rst_n) unreleased <= '0;
    else unreleased <= unreleased + 4'(last_leaves) - 4'(est_release);
  end

  m_release :
  assume property (@(posedge clk) !est_release || unreleased != 4'd0);
  m_release_room :
  assume property (@(posedge clk) !last_leaves || unreleased < 4'd7);

`ifdef RB_FFT_STREAM
  // and releases the oldest of them within 16 cycles
  localparam int RELEASE_MAX = 16;
  logic [4:0] release_wait;
  always_ff @(posedge clk) begin
    if (!rst_n || est_release || unreleased == '0) release_wait <= '0;
    else release_wait <= release_wait + 5'd1;
  end
  m_release_time :
  assume property (@(posedge clk) unreleased == '0 || release_wait < 5'(RELEASE_MAX) || est_release);
`endif

  // the word the port checker follows is the one kept by the watched address
  // of its antenna's and bank's store
  m_watch_word: assume property (@(posedge clk) !watch_write || ram_watch_write[{watch_ant[0], w_bank}]);

endmodule

bind mqr_re_buffer mqr_re_buffer_env #(
    .NUM_ANTENNAS(NUM_ANTENNAS)
) u_env (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg_input_en (cfg_input_en[0]),
    .cfg_epoch    (cfg_epoch[0]),
    .cfg_cell_id  (cfg_cell_id[0+:`MQR_CELL_ID_W]),
    .cfg_cp_ext   (cfg_cp_ext[0]),
    .cfg_tdd      (cfg_tdd[0]),
    .ctx_table    (ctx_table[0+:`MQR_NUM_CTX*`MQR_CTX_FIELD_W]),
    .s_bin_valid  (s_bin_valid),
    .s_bin_first  (s_bin_first),
    .s_bin_last   (s_bin_last),
    .s_bin_eos    (s_bin_eos),
    .s_bin_tag    (s_bin_tag),
    .s_bin_index  (s_bin_index),
    .fft_slot_take(fft_slot_take[0+:NUM_ANTENNAS]),
    .rb_slot_free (rb_slot_free[0+:NUM_ANTENNAS]),
    .est_done     (est_done[0]),
    .est_done_sym (est_done_sym[0+:`MQR_SYM_W]),
    .est_done_ctx (est_done_ctx[0+:`MQR_CTX_W]),
    .est_done_slot(est_done_slot[0+:`MQR_EST_SLOT_W]),
    .m_re_valid   (m_re_valid[0]),
    .m_re_ready   (m_re_ready[0]),
    .m_re_last    (m_re_last[0]),
    .m_re_eos     (m_re_eos[0]),
    .m_re_tag     (m_re_tag[0+:`MQR_TAG_W]),
    .est_release  (est_release[0]),
    .watch_write  (u_ports_checker.g_carrier[0].u_port_checker.w1_write),
    .watch_ant    (u_ports_checker.watch_ant),
    .w_bank       (w_bank),
    .ram_watch_write({
      g_carrier[0].g_antenna[1].u_store.g_bank[1].u_ram.watch_write,
      g_carrier[0].g_antenna[1].u_store.g_bank[0].u_ram.watch_write,
      g_carrier[0].g_antenna[0].u_store.g_bank[1].u_ram.watch_write,
      g_carrier[0].g_antenna[0].u_store.g_bank[0].u_ram.watch_write
    })
);
