`include "mqr_defs.vh"

module mqr_pss_search #(
    parameter integer NUM_ANTENNAS = 4
) (
    input wire clk,
    input wire rst_n,

    input wire cfg_search_start,
    input wire cfg_search_abort,
    input wire [`MQR_HALFFRAMES_W-1:0] cfg_search_halfframes,
    input wire [`MQR_THRESH_W-1:0] cfg_search_thresh,

    input wire s_srch_valid,
    input wire [`MQR_ANT_W-1:0] s_srch_ant,
    input wire [`MQR_SAMPLE_W-1:0] s_srch_data,
    input wire [`MQR_COUNT_W-1:0] s_srch_time,

    output wire m_cand_valid,
    output wire [`MQR_CAND_IDX_W-1:0] m_cand_idx,
    output wire [`MQR_ROOT_W-1:0] m_cand_root,
    output wire [`MQR_TIME_W-1:0] m_cand_time,
    output wire [`MQR_FHYP_W-1:0] m_cand_fhyp,
    output wire [`MQR_METRIC_W-1:0] m_cand_metric,
    output wire pss_done,
    output wire pss_busy,
    output wire pss_overrun,
    output wire pss_failed
);

  localparam integer CORR_W = 18;
  localparam integer TIME_W = 18;
  localparam integer INDEX_W = 14;
  localparam integer ADDR_W = 15;
  localparam integer TAG_W = 4 + ADDR_W + TIME_W;
  localparam integer CTL_W = 4 + 4;
  localparam integer CTL_STAGES = 8;
  localparam [`MQR_TIME_W-1:0] HALF_FRAME_TS = 19'd153600;
  localparam integer LAST_ANT_INDEX = NUM_ANTENNAS - 1;
  localparam [`MQR_ANT_W-1:0] LAST_ANT = LAST_ANT_INDEX[`MQR_ANT_W-1:0];
  localparam [3:0] BLOCK_LAST = 4'd8;
  localparam integer SAMPLES_W = NUM_ANTENNAS * `MQR_SAMPLE_W;
  localparam integer QUEUE_DEPTH = 4;
  localparam integer QUEUE_W = 1 + TIME_W + SAMPLES_W;
  localparam integer QUEUE_LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  // the marked instant and the 126 after it correlate across a lost one
  localparam integer DAMAGE_W = 7;
  localparam [DAMAGE_W-1:0] DAMAGE_AFTER_GAP = 7'd126;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_ARM = 2'd1;
  localparam [1:0] ST_RUN = 2'd2;
  localparam [1:0] ST_RANK = 2'd3;

  // input register
  reg                     in_valid_reg;
  reg [   `MQR_ANT_W-1:0] in_ant_reg;
  reg [`MQR_SAMPLE_W-1:0] in_data_reg;
  reg [  `MQR_TIME_W-1:0] in_time_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_srch_valid;
    end
    in_ant_reg  <= s_srch_ant;
    in_data_reg <= s_srch_data;
    in_time_reg <= s_srch_time[`MQR_TIME_W-1:0];
  end

  // the frame count is not needed, timing repeats every half-frame
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`MQR_COUNT_W-1:`MQR_TIME_W] unused_frame_count = s_srch_time[`MQR_COUNT_W-1:`MQR_TIME_W];
  /* verilator lint_on UNUSEDSIGNAL */

  // instant assembly
  wire                              arrive = in_valid_reg && (in_ant_reg == LAST_ANT);
  wire [             SAMPLES_W-1:0] arrive_samples;

  genvar a;
  generate
    for (a = 0; a < NUM_ANTENNAS - 1; a = a + 1) begin : g_hold
      reg [`MQR_SAMPLE_W-1:0] hold_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          hold_reg <= {`MQR_SAMPLE_W{1'b0}};
        end else if (in_valid_reg && (in_ant_reg == a)) begin
          hold_reg <= in_data_reg;
        end
      end

      assign arrive_samples[a*`MQR_SAMPLE_W+:`MQR_SAMPLE_W] = hold_reg;
    end
  endgenerate

  assign arrive_samples[SAMPLES_W-1-:`MQR_SAMPLE_W] = in_data_reg;

  wire [TIME_W-1:0] arrive_half_time = (in_time_reg >= HALF_FRAME_TS) ?
      in_time_reg[TIME_W-1:0] - HALF_FRAME_TS[TIME_W-1:0] : in_time_reg[TIME_W-1:0];

  // rate-matching queue of whole instants
  reg seq_active_reg;
  reg gap_reg;
  wire queue_in_ready;
  wire queue_valid;
  wire [QUEUE_W-1:0] queue_head;
  wire [QUEUE_LEVEL_W-1:0] queue_level;

  // an arriving instant passes straight through when nothing waits ahead of it
  wire instant = !seq_active_reg && (queue_valid || arrive);
  wire bypass = arrive && !queue_valid && !seq_active_reg;
  wire push = arrive && !bypass && queue_in_ready;
  wire lost = arrive && !bypass && !queue_in_ready;
  wire pop = instant && queue_valid;
  wire [QUEUE_W-1:0] arrive_entry = {gap_reg, arrive_half_time, arrive_samples};
  wire [QUEUE_W-1:0] issue_entry = queue_valid ? queue_head : arrive_entry;

  mqr_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(QUEUE_W)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (1'b0),
      .s_valid(push),
      .s_ready(queue_in_ready),
      .s_data (arrive_entry),
      .m_valid(queue_valid),
      .m_ready(pop),
      .m_data (queue_head),
      .level  (queue_level)
  );

  // the first instant kept after a lost one carries the gap mark
  reg overrun_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      gap_reg     <= 1'b0;
      overrun_reg <= 1'b0;
    end else begin
      if (lost) begin
        gap_reg <= 1'b1;
      end else if (arrive) begin
        gap_reg <= 1'b0;
      end
      overrun_reg <= lost;
    end
  end

  // issued instants whose delay-line window spans a gap
  wire [SAMPLES_W-1:0] issue_samples = issue_entry[0+:SAMPLES_W];
  wire [   TIME_W-1:0] half_time = issue_entry[SAMPLES_W+:TIME_W];
  wire                 issue_gap = issue_entry[QUEUE_W-1];
  reg  [ DAMAGE_W-1:0] damage_reg;
  wire                 damaged = issue_gap || (damage_reg != {DAMAGE_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      damage_reg <= {DAMAGE_W{1'b0}};
    end else if (instant) begin
      if (issue_gap) begin
        damage_reg <= DAMAGE_AFTER_GAP;
      end else if (damage_reg != {DAMAGE_W{1'b0}}) begin
        damage_reg <= damage_reg - 1'b1;
      end
    end
  end

  // instant timing
  wire [INDEX_W-1:0] index = half_time[TIME_W-1:4];
  wire [ ADDR_W-1:0] base_addr = {index, 1'b0} + {1'b0, index};

  reg  [INDEX_W-1:0] prev_index_reg;
  wire               wrap = index < prev_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      prev_index_reg <= {INDEX_W{1'b0}};
    end else if (instant) begin
      prev_index_reg <= index;
    end
  end

  // search state
  reg  [                  1:0] state_reg;
  reg  [`MQR_HALFFRAMES_W-1:0] halfframes_reg;
  reg  [`MQR_HALFFRAMES_W-1:0] hf_reg;
  reg  [    `MQR_THRESH_W-1:0] thresh_reg;
  wire                         rank_done;
  reg                          fail_reg;
  wire                         restart = cfg_search_start || cfg_search_abort || fail_reg;
  wire [`MQR_HALFFRAMES_W-1:0] hf_last = halfframes_reg - 1'b1;

  reg                          tag_acc_en;
  reg                          tag_first;
  reg                          tag_final;
  reg                          tag_pass_end;

  always @(*) begin
    tag_acc_en   = 1'b0;
    tag_first    = 1'b0;
    tag_final    = 1'b0;
    tag_pass_end = 1'b0;
    if ((state_reg == ST_ARM) && wrap) begin
      tag_acc_en = 1'b1;
      tag_first  = 1'b1;
      tag_final  = (hf_last == {`MQR_HALFFRAMES_W{1'b0}});
    end else if ((state_reg == ST_RUN) && wrap) begin
      tag_pass_end = (hf_reg == hf_last);
      tag_acc_en   = (hf_reg != hf_last);
      tag_final    = (hf_reg + 1'b1 == hf_last);
    end else if (state_reg == ST_RUN) begin
      tag_acc_en = 1'b1;
      tag_first  = (hf_reg == {`MQR_HALFFRAMES_W{1'b0}});
      tag_final  = (hf_reg == hf_last);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || cfg_search_abort) begin
      state_reg <= ST_IDLE;
      hf_reg    <= {`MQR_HALFFRAMES_W{1'b0}};
    end else if (cfg_search_start) begin
      state_reg <= ST_ARM;
      hf_reg    <= {`MQR_HALFFRAMES_W{1'b0}};
    end else if (fail_reg) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_ARM: begin
          if (instant && wrap) begin
            state_reg <= ST_RUN;
          end
        end
        ST_RUN: begin
          if (instant && wrap) begin
            if (hf_reg == hf_last) begin
              state_reg <= ST_RANK;
            end else begin
              hf_reg <= hf_reg + 1'b1;
            end
          end
        end
        ST_RANK: begin
          if (rank_done) begin
            state_reg <= ST_IDLE;
          end
        end
        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  // a search fails when it would accumulate an instant spanning a gap
  always @(posedge clk) begin
    if (!rst_n || cfg_search_start || cfg_search_abort) begin
      fail_reg <= 1'b0;
    end else begin
      fail_reg <= instant && damaged && tag_acc_en && !fail_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      halfframes_reg <= {{(`MQR_HALFFRAMES_W - 1) {1'b0}}, 1'b1};
      thresh_reg     <= {`MQR_THRESH_W{1'b0}};
    end else if (cfg_search_start) begin
      halfframes_reg <= (cfg_search_halfframes == {`MQR_HALFFRAMES_W{1'b0}}) ?
          {{(`MQR_HALFFRAMES_W - 1) {1'b0}}, 1'b1} : cfg_search_halfframes;
      thresh_reg <= cfg_search_thresh;
    end
  end

  // instant tags, double buffered by parity
  reg [TAG_W-1:0] tag_reg    [0:1];
  reg             parity_reg;

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      tag_reg[0] <= {TAG_W{1'b0}};
      tag_reg[1] <= {TAG_W{1'b0}};
    end else if (instant) begin
      tag_reg[!parity_reg] <= {
        tag_acc_en, tag_first, tag_final, tag_pass_end, base_addr, half_time
      };
    end
  end

  // mac sequencer
  reg  [3:0] tap_reg;
  reg  [3:0] block_reg;
  wire       seq_end = (tap_reg == 4'd15) && (block_reg == BLOCK_LAST);

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_active_reg <= 1'b0;
      tap_reg        <= 4'd0;
      block_reg      <= 4'd0;
      parity_reg     <= 1'b0;
    end else if (instant) begin
      seq_active_reg <= 1'b1;
      tap_reg        <= 4'd0;
      block_reg      <= 4'd0;
      parity_reg     <= !parity_reg;
    end else if (seq_active_reg) begin
      tap_reg <= tap_reg + 4'd1;
      if (tap_reg == 4'd15) begin
        block_reg <= block_reg + 4'd1;
      end
      if (seq_end) begin
        seq_active_reg <= 1'b0;
      end
    end
  end

  // control pipeline: valid, first, last, parity, block
  reg [CTL_W-1:0] ctl_reg[0:CTL_STAGES-1];

  integer st;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (st = 0; st < CTL_STAGES; st = st + 1) begin
        ctl_reg[st] <= {CTL_W{1'b0}};
      end
    end else begin
      ctl_reg[0] <= {seq_active_reg, tap_reg == 4'd0, tap_reg == 4'd15, parity_reg, block_reg};
      for (st = 1; st < CTL_STAGES; st = st + 1) begin
        ctl_reg[st] <= ctl_reg[st-1];
      end
    end
  end

  wire         acc_en = ctl_reg[2][7];
  wire         acc_first = ctl_reg[2][6];
  wire         tree_load = ctl_reg[3][7] && ctl_reg[3][5];
  wire         corr_valid = ctl_reg[7][7] && ctl_reg[7][5];
  wire         corr_parity = ctl_reg[7][4];
  wire [  3:0] corr_block = ctl_reg[7][3:0];

  // replica rom
  wire [127:0] coef;

  mqr_pss_replica u_replica (
      .clk (clk),
      .en  (seq_active_reg),
      .addr({block_reg, tap_reg}),
      .data(coef)
  );

  // correlators
  wire [NUM_ANTENNAS*CORR_W-1:0] corr_i;
  wire [NUM_ANTENNAS*CORR_W-1:0] corr_q;

  generate
    for (a = 0; a < NUM_ANTENNAS; a = a + 1) begin : g_ant
      mqr_pss_corr u_corr (
          .clk       (clk),
          .rst_n     (rst_n),
          .shift_en  (instant),
          .shift_data(issue_samples[a*`MQR_SAMPLE_W+:`MQR_SAMPLE_W]),
          .tap_sel   (tap_reg),
          .coef      (coef),
          .acc_en    (acc_en),
          .acc_first (acc_first),
          .tree_load (tree_load),
          .corr_i    (corr_i[a*CORR_W+:CORR_W]),
          .corr_q    (corr_q[a*CORR_W+:CORR_W])
      );
    end
  endgenerate

  // block to root and hypothesis
  reg [`MQR_ROOT_W-1:0] corr_root;
  reg [`MQR_FHYP_W-1:0] corr_fhyp;

  always @(*) begin
    case (corr_block)
      4'd0, 4'd1, 4'd2: corr_root = 2'd0;
      4'd3, 4'd4, 4'd5: corr_root = 2'd1;
      default: corr_root = 2'd2;
    endcase
    case (corr_block)
      4'd0, 4'd3, 4'd6: corr_fhyp = 2'd0;
      4'd1, 4'd4, 4'd7: corr_fhyp = 2'd1;
      default: corr_fhyp = 2'd2;
    endcase
  end

  wire [        TAG_W-1:0] corr_tag = tag_reg[corr_parity];

  // combining
  wire                     val_valid;
  wire [`MQR_METRIC_W-1:0] val_metric;
  wire [  `MQR_ROOT_W-1:0] val_root;
  wire [  `MQR_FHYP_W-1:0] val_fhyp;
  wire [       TIME_W-1:0] val_time;
  wire                     pass_end;

  mqr_pss_accum #(
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_accum (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (restart),
      .corr_valid  (corr_valid),
      .corr_root   (corr_root),
      .corr_fhyp   (corr_fhyp),
      .corr_i      (corr_i),
      .corr_q      (corr_q),
      .tag_acc_en  (corr_tag[TAG_W-1]),
      .tag_first   (corr_tag[TAG_W-2]),
      .tag_final   (corr_tag[TAG_W-3]),
      .tag_pass_end(corr_tag[TAG_W-4]),
      .tag_addr    (corr_tag[TIME_W+:ADDR_W]),
      .tag_time    (corr_tag[TIME_W-1:0]),
      .val_valid   (val_valid),
      .val_metric  (val_metric),
      .val_root    (val_root),
      .val_fhyp    (val_fhyp),
      .val_time    (val_time),
      .pass_end    (pass_end)
  );

  // ranking
  mqr_pss_rank u_rank (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (restart),
      .thresh       (thresh_reg),
      .val_valid    (val_valid),
      .val_metric   (val_metric),
      .val_root     (val_root),
      .val_fhyp     (val_fhyp),
      .val_time     (val_time),
      .pass_end     (pass_end),
      .m_cand_valid (m_cand_valid),
      .m_cand_idx   (m_cand_idx),
      .m_cand_root  (m_cand_root),
      .m_cand_time  (m_cand_time),
      .m_cand_fhyp  (m_cand_fhyp),
      .m_cand_metric(m_cand_metric),
      .done         (rank_done)
  );

  assign pss_done = rank_done || fail_reg;
  assign pss_busy = (state_reg != ST_IDLE);
  assign pss_overrun = overrun_reg;
  assign pss_failed = fail_reg;

endmodule
