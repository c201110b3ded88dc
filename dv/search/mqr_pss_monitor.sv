`include "mqr_defs.vh"

package mqr_pss_monitor_pkg;
  bit pss_monitor_on;
  int pss_compared;
  int pss_mismatched;
endpackage

module mqr_pss_monitor
  import mqr_pss_monitor_pkg::*;
#(
    parameter integer NUM_ANTENNAS = 4
) (
    input wire clk,
    input wire rst_n,

    input wire                         cfg_search_start,
    input wire                         cfg_search_abort,
    input wire [`MQR_HALFFRAMES_W-1:0] cfg_search_halfframes,
    input wire [    `MQR_THRESH_W-1:0] cfg_search_thresh,

    input wire                     s_srch_valid,
    input wire [   `MQR_ANT_W-1:0] s_srch_ant,
    input wire [`MQR_SAMPLE_W-1:0] s_srch_data,
    input wire [ `MQR_COUNT_W-1:0] s_srch_time,

    input wire                       m_cand_valid,
    input wire [`MQR_CAND_IDX_W-1:0] m_cand_idx,
    input wire [    `MQR_ROOT_W-1:0] m_cand_root,
    input wire [    `MQR_TIME_W-1:0] m_cand_time,
    input wire [    `MQR_FHYP_W-1:0] m_cand_fhyp,
    input wire [  `MQR_METRIC_W-1:0] m_cand_metric,
    input wire                       pss_done,
    input wire                       pss_overrun,
    input wire                       pss_failed
);

  localparam integer NA = NUM_ANTENNAS;
  // the delay line ahead of the start, the wait for a wrap and at most 15 half-frames
  localparam integer LEAD = 256;
  localparam integer MAX_INSTANTS = LEAD + 17 * 9600;
  localparam integer MAX_WORDS = MAX_INSTANTS * `MQR_MAX_ANTENNAS;

  import "DPI-C" function int mqr_pss_search(
    input int num_antennas,
    input int num_instants,
    input int unsigned samples[MAX_WORDS],
    input int unsigned times[MAX_INSTANTS],
    input int start_instant,
    input int halfframes,
    input int thresh,
    output int unsigned cand[32]
  );

  bit enabled;
  int max_print;
  int printed;
  longint checks;
  longint mismatches;
  longint searches;
  longint not_compared;

  // instants since reset, or since LEAD instants before the last start
  int unsigned samples[MAX_WORDS];
  int unsigned times[MAX_INSTANTS];
  int num_instants;
  int start_instant;
  int next_ant;
  int unsigned part_data[`MQR_MAX_ANTENNAS];
  bit searching;
  bit lost;
  bit overflow;
  int halfframes_sampled;
  int thresh_sampled;
  int unsigned cands[32];
  int cand_count;

  function automatic void mismatch(input string what, input string expected, input string got);
    mismatches++;
    pss_mismatched++;
    if (printed < max_print) begin
      printed++;
      $error("%0t pss search %0d %s: expected %s got %s", $time, searches, what, expected, got);
    end
  endfunction

  function automatic void check(input string what, input longint expected, input longint got);
    checks++;
    if (expected != got) mismatch(what, $sformatf("%0d", expected), $sformatf("%0d", got));
  endfunction

  // keep the last LEAD instants at the front, so the model sees the delay lines as they are
  function automatic void rebase();
    int drop;
    if (num_instants <= LEAD) return;
    drop = num_instants - LEAD;
    for (int i = 0; i < LEAD; i++) begin
      times[i] = times[i+drop];
      for (int a = 0; a < NA; a++) samples[i*NA+a] = samples[(i+drop)*NA+a];
    end
    num_instants = LEAD;
  endfunction

  function automatic void collect_beat();
    int ant = int'(s_srch_ant);
    if (ant == 0) next_ant = 0;
    if (ant != next_ant) begin
      next_ant = -1;
      return;
    end
    part_data[ant] = s_srch_data;
    next_ant++;
    if (next_ant < NA) return;
    next_ant = -1;
    if (num_instants >= MAX_INSTANTS) begin
      if (searching) overflow = 1;
      rebase();
    end
    for (int a = 0; a < NA; a++) samples[num_instants*NA+a] = part_data[a];
    times[num_instants] = s_srch_time;
    num_instants++;
  endfunction

  function automatic void compare_list();
    int unsigned expected[32];
    int count;
    searches++;
    if (pss_failed) begin
      check("candidates of a failed search", 0, cand_count);
      not_compared++;
      return;
    end
    if (lost || overflow) begin
      $display("[pss] search %0d: %s, list not compared with the model", searches,
               lost ? "an instant was lost" : "the search outran the monitor's buffer");
      not_compared++;
      return;
    end
    count = mqr_pss_search(
        NA,
        num_instants,
        samples,
        times,
        start_instant,
        halfframes_sampled,
        thresh_sampled,
        expected
    );
    pss_compared++;
    if (count < 0) begin
      mismatch("pss_done", "after the model's pass", "before it");
      return;
    end
    check("candidate count", count, cand_count);
    for (int k = 0; k < count && k < cand_count && k < 8; k++) begin
      check($sformatf("candidate %0d root", k), expected[4*k], cands[4*k]);
      check($sformatf("candidate %0d time", k), expected[4*k+1], cands[4*k+1]);
      check($sformatf("candidate %0d fhyp", k), expected[4*k+2], cands[4*k+2]);
      check($sformatf("candidate %0d metric", k), expected[4*k+3], cands[4*k+3]);
    end
  endfunction

  initial begin
    if (!$value$plusargs("mon_print=%d", max_print)) max_print = 20;
    enabled = !$test$plusargs("mon_none") && !$test$plusargs("mon_off_pss");
    pss_monitor_on = enabled;
    num_instants = 0;
    next_ant = -1;
    searching = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      num_instants = 0;
      next_ant = -1;
      searching = 0;
      cand_count = 0;
    end else if (enabled) begin
      if (s_srch_valid) collect_beat();

      // an instant completed in the start cycle is issued before the start
      if (cfg_search_start && !cfg_search_abort) begin
        rebase();
        start_instant = num_instants;
        halfframes_sampled = cfg_search_halfframes;
        thresh_sampled = cfg_search_thresh;
        searching = 1;
        lost = 0;
        overflow = 0;
        cand_count = 0;
      end else if (cfg_search_abort) begin
        searching  = 0;
        cand_count = 0;
      end else if (searching) begin
        if (pss_overrun) lost = 1;
        if (m_cand_valid) begin
          check("candidate rank", cand_count, m_cand_idx);
          if (cand_count < 8) begin
            cands[4*cand_count+0] = m_cand_root;
            cands[4*cand_count+1] = m_cand_time;
            cands[4*cand_count+2] = m_cand_fhyp;
            cands[4*cand_count+3] = m_cand_metric;
          end
          cand_count++;
        end
        if (pss_done) begin
          compare_list();
          searching = 0;
        end
      end else if (m_cand_valid || pss_done) begin
        mismatch("candidate or pss_done", "none outside a search", "one");
      end
    end
  end

  final begin
    if (!enabled) $display("[pss] monitors: switched off by plusarg, not checked");
    else if (searches == 0) $display("[pss] monitors: no transaction seen, not checked");
    else
      $display(
          "[pss] monitors: %0d checks, %0d mismatches (%0d searches, %0d not compared with the model)",
          checks,
          mismatches,
          searches,
          not_compared
      );
  end

endmodule
