`include "mqr_defs.vh"

module mqr_crs_est_checker #(
    parameter int NUM_CARRIERS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic in_push,
    input logic in_ready,
    input logic [`MQR_TAG_W-1:0] push_tag,
    input logic head_go,
    input logic seq_match,
    input logic gold_start,
    input logic gold_busy,
    input logic gold_done,
    input logic seq_pending,
    input logic [`MQR_CELL_ID_W-1:0] gold_cell_id,
    input logic [`MQR_SF_W-1:0] gold_sf,
    input logic [`MQR_SYM_W-1:0] gold_sym,
    input logic gold_cp_ext,
    input logic [`MQR_TAG_W-1:0] head_tag,
    input logic [NUM_CARRIERS*`MQR_CELL_ID_W-1:0] cfg_cell_id,
    input logic ls_valid,
    input logic ls_last,
    input logic ls_bank,
    input logic wait_valid_reg,
    input logic pass_start,
    input logic pass_busy,
    input logic active_valid_reg,
    input logic act_bank,
    input logic [1:0] scratch_read,
    input logic [1:0] scratch_write,
    input logic combine_start,
    input logic combine_busy,
    input logic [NUM_CARRIERS-1:0] est_done,
    input logic [NUM_CARRIERS-1:0] crs_stat_valid,
    input logic [NUM_CARRIERS-1:0] crs_meas_valid,
    input logic combine_publish,
    input logic [`MQR_NOISE_W-1:0] combine_noise
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // the input queue absorbs every crs re
  in_no_overflow :
  assert property (in_push |-> in_ready);

  // symbol exponents of the fft, so the word exponent (less 2) fits its field
  push_exp_range :
  assert property (in_push |-> ($signed(`MQR_TAG_EXP(push_tag)) >= -13) && ($signed(`MQR_TAG_EXP(push_tag)) <= 9));

  // estimation only with the sequence of its symbol
  head_has_sequence :
  assert property (head_go |-> seq_match);
  gold_one_at_a_time :
  assert property (gold_start |-> !gold_busy);

  // inputs of the sequence generated last, against the head RE and the
  // present cell ID of its carrier
  localparam int GOLD_ID_W = `MQR_CELL_ID_W + `MQR_CARRIER_W + `MQR_SF_W + `MQR_SYM_W + 1;
  logic [GOLD_ID_W-1:0] gold_pending_id;
  logic [GOLD_ID_W-1:0] gold_used_id;
  logic [`MQR_CARRIER_W-1:0] head_carrier;
  logic [GOLD_ID_W-1:0] head_id;

  always_comb begin
    head_carrier = `MQR_TAG_CARRIER(head_tag);
    head_id = {cfg_cell_id[(NUM_CARRIERS == 1 ? 0 : int'(head_carrier))*`MQR_CELL_ID_W+:`MQR_CELL_ID_W],
               head_carrier, `MQR_TAG_SF(head_tag), `MQR_TAG_SYM(head_tag), `MQR_TAG_CPEXT(head_tag)};
  end

  always_ff @(posedge clk) begin
    if (gold_start) gold_pending_id <= {gold_cell_id, head_carrier, gold_sf, gold_sym, gold_cp_ext};
    if (seq_pending && gold_done) gold_used_id <= gold_pending_id;
  end

  sequence_of_head :
  assert property (head_go |-> gold_used_id == head_id);

  // at most one pass waits, and a pass never reads the bank being written
  pass_queue :
  assert property (ls_valid && ls_last |-> !wait_valid_reg || pass_start);
  pass_start_idle :
  assert property (pass_start |-> !pass_busy);
  scratch_banks :
  assert property (active_valid_reg && ls_valid |-> (ls_bank != act_bank));
  scratch_read_write_apart :
  assert property ((scratch_read & scratch_write) == '0);
  combine_idle :
  assert property (combine_start |-> !combine_busy);

  // noise mantissa normalized unless zero
  noise_normalized :
  assert property (combine_publish |-> (combine_noise == '0) || combine_noise[9]);

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_carrier
    done_pulse :
    assert property (est_done[c] |=> !est_done[c]);
    stat_with_done :
    assert property (crs_stat_valid[c] |-> est_done[c]);
    meas_with_stat :
    assert property (crs_meas_valid[c] == crs_stat_valid[c]);
  end

endmodule

bind mqr_crs_est mqr_crs_est_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_push         (in_push),
    .in_ready        (in_ready),
    .push_tag        (s_crs_tag),
    .head_go         (head_go),
    .seq_match       (seq_match),
    .gold_start      (gold_start),
    .gold_busy       (gold_busy),
    .gold_done       (gold_done),
    .seq_pending     (seq_pending_reg),
    .gold_cell_id    (u_gold.cell_id),
    .gold_sf         (u_gold.sf),
    .gold_sym        (u_gold.sym),
    .gold_cp_ext     (u_gold.cp_ext),
    .head_tag        (head_tag),
    .cfg_cell_id     (cfg_cell_id),
    .ls_valid        (ls_valid),
    .ls_last         (ls_last),
    .ls_bank         (ls_bank),
    .wait_valid_reg  (wait_valid_reg),
    .pass_start      (pass_start),
    .pass_busy       (pass_busy),
    .active_valid_reg(active_valid_reg),
    .act_bank        (act_bank),
    .scratch_read    (scratch_read),
    .scratch_write   (scratch_write),
    .combine_start   (u_stats.combine_start),
    .combine_busy    (u_stats.combine_busy),
    .est_done        (est_done),
    .crs_stat_valid  (crs_stat_valid),
    .crs_meas_valid  (crs_meas_valid),
    .combine_publish (combine_publish),
    .combine_noise   (publish_noise)
);

// estimate store: no bank is read and written in the same cycle
module mqr_crs_store_checker (
    input logic clk,
    input logic rst_n,
    input logic [7:0] bank_read,
    input logic [7:0] bank_write
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  bank_read_write_apart :
  assert property ((bank_read & bank_write) == '0);

endmodule

bind mqr_crs_store mqr_crs_store_checker u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .bank_read (bank_read),
    .bank_write(bank_write)
);

// estimate store banks by (group, slot): a bank fills from the first CRS RE of its
// symbol at the input to the symbol's est_done, is written only while it fills and
// read only while it does not
module mqr_crs_store_fill_checker #(
    parameter int NUM_CARRIERS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CARRIERS-1:0] clear,
    input logic [NUM_CARRIERS-1:0] cfg_input_en,
    input logic [NUM_CARRIERS-1:0] cfg_epoch,
    input logic [NUM_CARRIERS-1:0] cfg_cp_ext,
    input logic in_push,
    input logic [`MQR_PORT_W-1:0] in_port,
    input logic [`MQR_TAG_W-1:0] in_tag,
    input logic ls_valid,
    input logic [`MQR_PORT_W-1:0] ls_port,
    input logic [`MQR_EST_SLOT_W-1:0] ls_slot,
    input logic [`MQR_TAG_W-1:0] ls_tag,
    input logic [NUM_CARRIERS-1:0] est_done,
    input logic [NUM_CARRIERS*`MQR_SYM_W-1:0] est_done_sym,
    input logic [NUM_CARRIERS*`MQR_CTX_W-1:0] est_done_ctx,
    input logic [NUM_CARRIERS*`MQR_EST_SLOT_W-1:0] est_done_slot,
    input logic [NUM_CARRIERS-1:0] est_rd_en,
    input logic [NUM_CARRIERS*(`MQR_PORT_W+`MQR_EST_SLOT_W+`MQR_CRS_IDX_W)-1:0] est_rd_addr
);

  import mqr_crs_taps_pkg::*;

  localparam int NC = NUM_CARRIERS;
  localparam int ADDR_W = `MQR_PORT_W + `MQR_EST_SLOT_W + `MQR_CRS_IDX_W;
  localparam int BANKS = 8;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic int bank_of(input int group, input bit cp_ext, input int sym, input int ctx);
    int ordinal;
    ordinal = crs_ordinal(group, cp_ext, sym);
    return (ordinal < 0) ? -1 : store_slot(group, ordinal, ctx);
  endfunction

  logic [NC-1:0][BANKS-1:0] filling;
  logic [NC-1:0][BANKS-1:0][`MQR_CTX_W+`MQR_SYM_W-1:0] filler;

  // bank of the crs re at the input, and of each carrier's est_done
  int in_bank;
  int done_bank[NC];

  // violations, one bit per carrier
  logic [NC-1:0] outside_crs_symbol;
  logic [NC-1:0] taken_twice;
  logic [NC-1:0] write_outside;
  logic [NC-1:0] read_while_filling;
  logic [NC-1:0] done_unmatched;

  always_comb begin
    in_bank = bank_of(in_port[1], `MQR_TAG_CPEXT(in_tag), int'(`MQR_TAG_SYM(in_tag)), int'(`MQR_TAG_CTX(in_tag)));
    for (int c = 0; c < NC; c++) begin
      int ls_bank;
      int rd_bank;
      logic [ADDR_W-1:0] address;
      logic [`MQR_CTX_W+`MQR_SYM_W-1:0] done_id;
      int done_group;
      outside_crs_symbol[c] = in_push && (int'(`MQR_TAG_CARRIER(in_tag)) == c) && (in_bank < 0);
      taken_twice[c] = in_push && (int'(`MQR_TAG_CARRIER(in_tag)) == c) && !clear[c] && (in_bank >= 0) &&
          filling[c][in_bank] && (filler[c][in_bank] != {`MQR_TAG_CTX(in_tag), `MQR_TAG_SYM(in_tag)});

      // a write of a symbol already stale is not judged
      ls_bank = 4 * int'(ls_port[1]) + int'(ls_slot);
      write_outside[c] = ls_valid && (int'(`MQR_TAG_CARRIER(ls_tag)) == c) && cfg_input_en[c] &&
          (`MQR_TAG_EPOCH(ls_tag) == cfg_epoch[c]) && !clear[c] && !filling[c][ls_bank];

      address = est_rd_addr[c*ADDR_W+:ADDR_W];
      rd_bank = 4 * int'(address[ADDR_W-1]) + int'(address[`MQR_CRS_IDX_W+:`MQR_EST_SLOT_W]);
      read_while_filling[c] = est_rd_en[c] && filling[c][rd_bank];

      done_id = {est_done_ctx[c*`MQR_CTX_W+:`MQR_CTX_W], est_done_sym[c*`MQR_SYM_W+:`MQR_SYM_W]};
      done_group = crs_group(cfg_cp_ext[c], int'(est_done_sym[c*`MQR_SYM_W+:`MQR_SYM_W]));
      done_bank[c] = (done_group < 0) ? -1 : 4 * done_group + int'(est_done_slot[c*`MQR_EST_SLOT_W+:`MQR_EST_SLOT_W]);
      done_unmatched[c] = est_done[c] &&
          ((done_bank[c] < 0) || !(filling[c][done_bank[c]] && filler[c][done_bank[c]] == done_id));
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NC; c++) begin
      if (!rst_n || clear[c]) begin
        filling[c] <= '0;
      end else begin
        if (est_done[c] && done_bank[c] >= 0) begin
          filling[c][done_bank[c]] <= 1'b0;
        end
        if (in_push && int'(`MQR_TAG_CARRIER(in_tag)) == c && in_bank >= 0 && !filling[c][in_bank]) begin
          filling[c][in_bank] <= 1'b1;
          filler[c][in_bank]  <= {`MQR_TAG_CTX(in_tag), `MQR_TAG_SYM(in_tag)};
        end
      end
    end
  end

  for (genvar c = 0; c < NC; c++) begin : g_carrier
    crs_re_of_crs_symbol :
    assert property (!outside_crs_symbol[c]);
    bank_taken_after_done :
    assert property (!taken_twice[c]);
    bank_written_while_filling :
    assert property (!write_outside[c]);
    bank_read_after_done :
    assert property (!read_while_filling[c]);
    done_ends_fill :
    assert property (!done_unmatched[c]);
  end

endmodule

bind mqr_crs_est mqr_crs_store_fill_checker #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_fill_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .cfg_input_en (cfg_input_en),
    .cfg_epoch    (cfg_epoch),
    .cfg_cp_ext   (cfg_cp_ext),
    .in_push      (in_push),
    .in_port      (s_crs_port),
    .in_tag       (s_crs_tag),
    .ls_valid     (ls_valid),
    .ls_port      (ls_port),
    .ls_slot      (ls_slot),
    .ls_tag       (ls_tag),
    .est_done     (est_done),
    .est_done_sym (est_done_sym),
    .est_done_ctx (est_done_ctx),
    .est_done_slot(est_done_slot),
    .est_rd_en    (est_rd_en),
    .est_rd_addr  (est_rd_addr)
);

// previous-symbol store: reads on even m, paired writes on the cycles between
module mqr_crs_prev_checker #(
    parameter int LANE_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic rd_en,
    input logic [LANE_W-1:0] rd_lane,
    input logic [`MQR_CRS_IDX_W-1:0] rd_m,
    input logic read_word,
    input logic write_pending
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  read_write_apart :
  assert property (!(read_word && write_pending));

  // an odd m is taken from the word read for its even neighbour
  odd_after_even :
  assert property (rd_en && rd_m[0] |-> $past(read_word) && ($past(rd_m) == {rd_m[`MQR_CRS_IDX_W-1:1], 1'b0}) &&
                   ($past(rd_lane) == rd_lane));

endmodule

bind mqr_crs_prev mqr_crs_prev_checker #(
    .LANE_W(LANE_W)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .rd_en        (rd_en),
    .rd_lane      (rd_lane),
    .rd_m         (rd_m),
    .read_word    (read_word),
    .write_pending(write_pending_reg)
);
