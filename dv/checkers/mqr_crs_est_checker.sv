`include "mqr_defs.vh"

module mqr_crs_est_checker #(
    parameter int NUM_CARRIERS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic in_push,
    input logic in_ready,
    input logic head_go,
    input logic seq_match,
    input logic gold_start,
    input logic gold_busy,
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

  // estimation only with the sequence of its symbol
  head_has_sequence :
  assert property (head_go |-> seq_match);
  gold_one_at_a_time :
  assert property (gold_start |-> !gold_busy);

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
    .head_go         (head_go),
    .seq_match       (seq_match),
    .gold_start      (gold_start),
    .gold_busy       (gold_busy),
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

// estimate store: a bank is written only between the take of its CRS symbol
// and its est_done, and read only after it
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
