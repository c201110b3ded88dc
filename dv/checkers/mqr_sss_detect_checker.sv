`include "mqr_defs.vh"

module mqr_sss_detect_checker #(
    parameter integer NUM_ANTENNAS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic cfg_search_start,
    input logic cfg_search_abort,
    input logic pss_done,
    input logic sss_done,
    input logic sss_found,
    input logic sss_busy,
    input logic capture_write,
    input logic transform_read,
    input logic q_valid,
    input logic state_idle,
    input logic estimate_read,
    input logic transform_active,
    input logic [3:0] estimate,
    input logic [4:0] bin_shift,
    input logic [4:0] transform_shift
);

  // the capture memory is single port
  a_capture_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(capture_write && transform_read))
  else $error("capture memory written and read in one cycle");

  // fine frequency estimate
  logic signed [3:0] estimate_value;
  assign estimate_value = estimate;

  a_estimate_order :
  assert property (@(posedge clk) disable iff (!rst_n) !(estimate_read && transform_active))
  else $error("estimate and transform read the capture memory together");

  a_estimate_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (estimate_value >= -4) && (estimate_value <= 4))
  else $error("frequency estimate outside -4 to 4");

  // bin scale
  a_shift_range :
  assert property (@(posedge clk) disable iff (!rst_n) (bin_shift >= 1) && (bin_shift <= 20))
  else $error("bin shift outside 1 to 20");

  a_shift_held :
  assert property (@(posedge clk) disable iff (!rst_n) (transform_active && $past(
      transform_active
  )) |-> $stable(
      transform_shift
  ))
  else $error("bin shift changed within a transform");

  // the metric memory takes one read or write per test result
  a_metric_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) q_valid |=> !q_valid [* 3])
  else $error("hypothesis metrics closer than four cycles");

  // the candidate list ends while the detector is idle
  a_list_idle :
  assert property (@(posedge clk) disable iff (!rst_n) pss_done |-> state_idle)
  else $error("candidate list ended while the detector works");

  // result
  a_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) sss_done |-> sss_busy)
  else $error("done while idle");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sss_done |=> !sss_done)
  else $error("done longer than one cycle");

  a_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sss_done && !cfg_search_start && !cfg_search_abort && !pss_done) |=> !sss_busy)
  else $error("busy after done");

  a_found_at_done :
  assert property (@(posedge clk) disable iff (!rst_n) (sss_found && !$past(
      sss_found
  )) |-> sss_done)
  else $error("found raised outside done");

  a_found_held :
  assert property (@(posedge clk) disable iff (!rst_n) (!sss_found && $past(
      sss_found
  )) |-> $past(
      cfg_search_start
  ))
  else $error("found dropped without a start");

  // start and abort
  a_abort_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cfg_search_start || cfg_search_abort) |=> !sss_busy && !sss_done)
  else $error("activity after start or abort");

  a_busy_from_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pss_done && !cfg_search_start && !cfg_search_abort) |=> sss_busy)
  else $error("not busy after the candidate list");

endmodule

bind mqr_sss_detect mqr_sss_detect_checker #(
    .NUM_ANTENNAS(NUM_ANTENNAS)
) u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg_search_start(cfg_search_start),
    .cfg_search_abort(cfg_search_abort),
    .pss_done        (pss_done),
    .sss_done        (sss_done),
    .sss_found       (sss_found),
    .sss_busy        (sss_busy),
    .capture_write   (u_capture.b6_valid_reg),
    .transform_read  (u_transform.rd_en),
    .q_valid         (q_valid),
    .state_idle      (state_reg == 4'd0),
    .estimate_read   (u_transform.u_freq_est.rd_en),
    .transform_active(u_transform.active_reg),
    .estimate        (u_transform.u_freq_est.estimate),
    .bin_shift       (u_transform.u_freq_est.bin_shift),
    .transform_shift (u_transform.shift_reg)
);

// the transform answers each start with one done, and a clear cancels the start
module mqr_sss_transform_checker (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic start,
    input logic done
);

  logic pending;

  always @(posedge clk)
    if (!rst_n || clear) pending <= 1'b0;
    else if (start) pending <= 1'b1;
    else if (done) pending <= 1'b0;

  a_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> pending)
  else $error("transform done with no start pending");

  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !pending)
  else $error("transform started while the one before runs");

endmodule

bind mqr_sss_transform mqr_sss_transform_checker u_handshake_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(clear),
    .start(start),
    .done (done)
);
