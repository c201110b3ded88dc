`include "mqr_defs.vh"

module mqr_pss_search_checker #(
    parameter integer NUM_ANTENNAS = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       cfg_search_start,
    input logic                       cfg_search_abort,
    input logic                       s_srch_valid,
    input logic [     `MQR_ANT_W-1:0] s_srch_ant,
    input logic                       m_cand_valid,
    input logic [`MQR_CAND_IDX_W-1:0] m_cand_idx,
    input logic [    `MQR_TIME_W-1:0] m_cand_time,
    input logic [    `MQR_FHYP_W-1:0] m_cand_fhyp,
    input logic                       pss_done,
    input logic                       pss_busy,
    input logic                       instant,
    input logic                       seq_active,
    input logic                       arrive,
    input logic                       bypass,
    input logic                       push,
    input logic                       pop,
    input logic                       lost,
    input logic                       queue_valid,
    input logic [                2:0] queue_level,
    input logic                       overrun,
    input logic                       gap,
    input logic                       issue_gap,
    input logic                       damaged,
    input logic                       accumulate,
    input logic                       fail,
    input logic                       ram_read,
    input logic                       ram_write,
    input logic                       rank_collect,
    input logic                       noise_add
);

  localparam int MAC_CYCLES = 144;
  localparam int QUEUE_DEPTH = 4;
  localparam int DAMAGED_SPAN = 127;

  // search stream
  a_stream_ant :
  assert property (@(posedge clk) disable iff (!rst_n) s_srch_valid |-> (s_srch_ant < NUM_ANTENNAS))
  else $error("search beat of an antenna the build lacks");

  // correlator input
  a_instant_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) instant |=> !instant [* MAC_CYCLES])
  else $error("instants into the correlators closer than %0d cycles", MAC_CYCLES + 1);

  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) instant |-> !seq_active)
  else $error("instant while the mac sequence runs");

  // rate-matching queue
  a_queue_level :
  assert property (@(posedge clk) disable iff (!rst_n) queue_level <= QUEUE_DEPTH)
  else $error("instant queue above its depth");

  a_queue_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) arrive |-> $onehot({bypass, push, lost}))
  else $error("arriving instant not exactly once issued, queued or lost");

  a_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n) bypass |-> !queue_valid)
  else $error("arriving instant passed a waiting one");

  a_queue_no_stall :
  assert property (@(posedge clk) disable iff (!rst_n) (queue_valid && !seq_active) |-> (instant && pop))
  else $error("waiting instant held while the correlators are free");

  a_queue_pop :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> (queue_valid && instant))
  else $error("queue popped without an instant");

  a_lost_full :
  assert property (@(posedge clk) disable iff (!rst_n) lost |-> (queue_level == QUEUE_DEPTH))
  else $error("instant lost with room in the queue");

  a_lost_reported :
  assert property (@(posedge clk) disable iff (!rst_n) lost |=> overrun)
  else $error("lost instant not reported");

  a_overrun_cause :
  assert property (@(posedge clk) disable iff (!rst_n) overrun |-> $past(lost))
  else $error("overrun reported without a lost instant");

  a_gap_marked :
  assert property (@(posedge clk) disable iff (!rst_n) lost |=> gap)
  else $error("lost instant left no gap mark");

  // instants issued since the last one with a gap mark, counted here rather
  // than by a nested repetition, which Verilator does not take
  int since_gap;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_gap <= DAMAGED_SPAN;
    end else if (instant && issue_gap) begin
      since_gap <= 1;
    end else if (instant && since_gap < DAMAGED_SPAN) begin
      since_gap <= since_gap + 1;
    end
  end

  a_gap_damages :
  assert property (@(posedge clk) disable iff (!rst_n)
    (instant && (issue_gap || since_gap < DAMAGED_SPAN)) |-> damaged)
  else $error("instant spanning a gap not marked as damaged");

  // a damaged instant ends the search instead of entering the half-frame memory
  a_damaged_fails :
  assert property (@(posedge clk) disable iff (!rst_n)
    (instant && damaged && accumulate && !cfg_search_start && !cfg_search_abort) |=> fail)
  else $error("damaged instant accumulated");

  a_fail_done :
  assert property (@(posedge clk) disable iff (!rst_n) fail |-> (pss_done && pss_busy && !m_cand_valid))
  else $error("failed search not ended with done");

  // half-frame memory is single port
  a_ram_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_read && ram_write))
  else $error("half-frame memory read and written in one cycle");

  // the level pipeline of the ranker reads a noise sum that no longer moves
  a_noise_settled :
  assert property (@(posedge clk) disable iff (!rst_n) noise_add |-> rank_collect)
  else $error("noise sum updated after the pass end");

  // candidate output
  a_cand_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (m_cand_valid || pss_done) |-> pss_busy)
  else $error("candidate or done while idle");

  a_cand_first :
  assert property (@(posedge clk) disable iff (!rst_n) (m_cand_valid && !$past(
      m_cand_valid
  )) |-> (m_cand_idx == '0))
  else $error("first candidate not rank 0");

  a_cand_next :
  assert property (@(posedge clk) disable iff (!rst_n) (m_cand_valid && $past(
      m_cand_valid
  )) |-> (m_cand_idx == $past(
      m_cand_idx
  ) + 1'b1))
  else $error("candidate ranks not consecutive");

  a_cand_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_cand_valid |-> (m_cand_time < 153600) && (m_cand_fhyp <= 2))
  else $error("candidate field out of range");

  a_done_after_cand :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      m_cand_valid
  ) && !m_cand_valid && !$past(
      cfg_search_start || cfg_search_abort
  )) |-> pss_done)
  else $error("candidates stopped without done");

  a_cand_then_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    (m_cand_valid && (m_cand_idx == 3'd7) && !cfg_search_start && !cfg_search_abort) |=> pss_done)
  else $error("no done after the eighth candidate");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pss_done |=> !pss_done && !m_cand_valid)
  else $error("done longer than one cycle or followed by a candidate");

  a_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (pss_done && !cfg_search_start) |=> !pss_busy)
  else $error("busy after done");

  // start and abort
  a_start_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cfg_search_start && !cfg_search_abort) |=> pss_busy)
  else $error("not busy after start");

  a_abort_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    cfg_search_abort |=> !pss_busy && !m_cand_valid && !pss_done)
  else $error("activity after abort");

endmodule

bind mqr_pss_search mqr_pss_search_checker #(
    .NUM_ANTENNAS(NUM_ANTENNAS)
) u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg_search_start(cfg_search_start),
    .cfg_search_abort(cfg_search_abort),
    .s_srch_valid    (s_srch_valid),
    .s_srch_ant      (s_srch_ant),
    .m_cand_valid    (m_cand_valid),
    .m_cand_idx      (m_cand_idx),
    .m_cand_time     (m_cand_time),
    .m_cand_fhyp     (m_cand_fhyp),
    .pss_done        (pss_done),
    .pss_busy        (pss_busy),
    .instant         (instant),
    .seq_active      (seq_active_reg),
    .arrive          (arrive),
    .bypass          (bypass),
    .push            (push),
    .pop             (pop),
    .lost            (lost),
    .queue_valid     (queue_valid),
    .queue_level     (queue_level),
    .overrun         (overrun_reg),
    .gap             (gap_reg),
    .issue_gap       (issue_gap),
    .damaged         (damaged),
    .accumulate      (tag_acc_en),
    .fail            (fail_reg),
    .ram_read        (u_accum.read_en),
    .ram_write       (u_accum.write_en),
    .rank_collect    (u_rank.state_reg == u_rank.ST_COLLECT),
    .noise_add       (u_rank.a_valid_reg && !u_rank.a_replay_reg)
);
