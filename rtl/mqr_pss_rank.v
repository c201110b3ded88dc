`include "mqr_defs.vh"

module mqr_pss_rank (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     clear,
    input wire [`MQR_THRESH_W-1:0] thresh,

    input wire                     val_valid,
    input wire [`MQR_METRIC_W-1:0] val_metric,
    input wire [  `MQR_ROOT_W-1:0] val_root,
    input wire [  `MQR_FHYP_W-1:0] val_fhyp,
    input wire [             17:0] val_time,
    input wire                     pass_end,

    output wire                       m_cand_valid,
    output wire [`MQR_CAND_IDX_W-1:0] m_cand_idx,
    output wire [    `MQR_ROOT_W-1:0] m_cand_root,
    output wire [    `MQR_TIME_W-1:0] m_cand_time,
    output wire [    `MQR_FHYP_W-1:0] m_cand_fhyp,
    output wire [  `MQR_METRIC_W-1:0] m_cand_metric,
    output wire                       done
);

  localparam integer TIME_W = 18;
  localparam integer ENTRY_W = `MQR_METRIC_W + `MQR_ROOT_W + `MQR_FHYP_W + TIME_W;
  localparam integer NUM_ROOTS = 3;
  localparam integer NUM_CAND = `MQR_NUM_CAND;
  localparam integer NOISE_W = 39;
  localparam integer FLOOR_W = 25;
  localparam integer FLOOR_SHIFT = 21;
  localparam integer LEVEL_W = FLOOR_W + `MQR_THRESH_W;
  localparam integer THRESH_HALF = `MQR_THRESH_W / 2;
  localparam integer PART_W = FLOOR_W + THRESH_HALF;
  localparam [TIME_W-1:0] PSS_SPAN_TS = 18'd2032;
  localparam [TIME_W-1:0] HALF_FRAME_LESS_SPAN = 18'd151568;
  localparam [2:0] STEP_LAST = 3'd5;
  localparam [1:0] GAP_START = 2'd3;
  localparam [`MQR_CAND_IDX_W-1:0] RANK_LAST = 3'd7;
  localparam integer TIME_LSB = 0;
  localparam integer FHYP_LSB = TIME_W;
  localparam integer ROOT_LSB = FHYP_LSB + `MQR_FHYP_W;
  localparam integer METRIC_LSB = ROOT_LSB + `MQR_ROOT_W;

  localparam [2:0] ST_COLLECT = 3'd0;
  localparam [2:0] ST_REPLAY = 3'd1;
  localparam [2:0] ST_DRAIN = 3'd2;
  localparam [2:0] ST_FLOOR = 3'd3;
  localparam [2:0] ST_LEVEL = 3'd4;
  localparam [2:0] ST_OUTPUT = 3'd5;
  localparam [2:0] ST_DONE = 3'd6;

  reg [2:0] state_reg;
  reg [2:0] step_reg;
  reg [1:0] gap_reg;

  // time of the first pss sample
  wire [TIME_W-1:0] start_time = (val_time >= PSS_SPAN_TS) ? val_time - PSS_SPAN_TS :
      val_time + HALF_FRAME_LESS_SPAN;

  // entry of a root in the per-root arrays
  // root 3 does not occur; it reads root 2 so that no read passes the end
  function [1:0] root_slot;
    input [1:0] root;
    root_slot = root[1] ? 2'd2 : {1'b0, root[0]};
  endfunction

  // replay source
  reg [ENTRY_W-1:0] first0_reg[0:NUM_ROOTS-1];
  reg [ENTRY_W-1:0] first1_reg[0:NUM_ROOTS-1];
  reg [1:0] first_count_reg[0:NUM_ROOTS-1];

  wire [1:0] replay_root = step_reg[2:1];
  wire replay_second = step_reg[0];
  wire [1:0] replay_count = first_count_reg[root_slot(replay_root)];
  wire [ENTRY_W-1:0] replay_first0 = first0_reg[root_slot(replay_root)];
  wire [ENTRY_W-1:0] replay_first1 = first1_reg[root_slot(replay_root)];
  wire               replay_fire = (state_reg == ST_REPLAY) && (gap_reg == 2'd0) &&
      (replay_count > {1'b0, replay_second});
  wire [ENTRY_W-1:0] replay_entry = replay_second ? replay_first1 : replay_first0;

  // filter input
  reg a_valid_reg;
  reg a_replay_reg;
  reg [ENTRY_W-1:0] a_entry_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      a_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= val_valid || replay_fire;
    end
    a_replay_reg <= !val_valid;
    a_entry_reg  <= val_valid ? {val_metric, val_root, val_fhyp, start_time} : replay_entry;
  end

  // peak filter
  reg [ENTRY_W-1:0] old_reg[0:NUM_ROOTS-1];
  reg [ENTRY_W-1:0] mid_reg[0:NUM_ROOTS-1];
  reg [1:0] count_reg[0:NUM_ROOTS-1];

  wire [1:0] a_root = a_entry_reg[ROOT_LSB+:`MQR_ROOT_W];
  wire [`MQR_METRIC_W-1:0] a_metric = a_entry_reg[METRIC_LSB+:`MQR_METRIC_W];
  wire [ENTRY_W-1:0] a_mid = mid_reg[root_slot(a_root)];
  wire [ENTRY_W-1:0] a_old = old_reg[root_slot(a_root)];
  wire [1:0] a_count = count_reg[root_slot(a_root)];
  wire [1:0] a_first_count = first_count_reg[root_slot(a_root)];
  wire [`MQR_METRIC_W-1:0] mid_metric = a_mid[METRIC_LSB+:`MQR_METRIC_W];
  wire [`MQR_METRIC_W-1:0] old_metric = a_old[METRIC_LSB+:`MQR_METRIC_W];
  wire is_peak = a_valid_reg && (a_count == 2'd2) && (mid_metric > old_metric) &&
      (mid_metric >= a_metric);

  integer r;
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      for (r = 0; r < NUM_ROOTS; r = r + 1) begin
        count_reg[r] <= 2'd0;
        first_count_reg[r] <= 2'd0;
      end
    end else if (a_valid_reg) begin
      if (a_count != 2'd2) begin
        count_reg[a_root] <= a_count + 2'd1;
      end
      if (!a_replay_reg && (a_first_count != 2'd2)) begin
        first_count_reg[a_root] <= a_first_count + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (a_valid_reg) begin
      old_reg[a_root] <= a_mid;
      mid_reg[a_root] <= a_entry_reg;
      if (!a_replay_reg && (a_first_count == 2'd0)) begin
        first0_reg[a_root] <= a_entry_reg;
      end
      if (!a_replay_reg && (a_first_count == 2'd1)) begin
        first1_reg[a_root] <= a_entry_reg;
      end
    end
  end

  // noise sum
  reg [NOISE_W-1:0] noise_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      noise_reg <= {NOISE_W{1'b0}};
    end else if (a_valid_reg && !a_replay_reg) begin
      noise_reg <= noise_reg + {{(NOISE_W - `MQR_METRIC_W) {1'b0}}, a_metric};
    end
  end

  // peak register
  reg               peak_valid_reg;
  reg [ENTRY_W-1:0] peak_entry_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      peak_valid_reg <= 1'b0;
    end else begin
      peak_valid_reg <= is_peak;
    end
    peak_entry_reg <= a_mid;
  end

  // insertion-sorted list
  reg [ENTRY_W-1:0] list_reg[0:NUM_CAND-1];
  reg [NUM_CAND-1:0] list_valid_reg;
  wire [NUM_CAND-1:0] keep;

  genvar k;
  generate
    for (k = 0; k < NUM_CAND; k = k + 1) begin : g_keep
      assign keep[k] = list_valid_reg[k] &&
          (list_reg[k][METRIC_LSB+:`MQR_METRIC_W] >= peak_entry_reg[METRIC_LSB+:`MQR_METRIC_W]);
    end
  endgenerate

  integer s;
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      list_valid_reg <= {NUM_CAND{1'b0}};
    end else if (peak_valid_reg) begin
      list_valid_reg <= {list_valid_reg[NUM_CAND-2:0], 1'b1};
    end
  end

  always @(posedge clk) begin
    if (peak_valid_reg) begin
      if (!keep[0]) begin
        list_reg[0] <= peak_entry_reg;
      end
      for (s = 1; s < NUM_CAND; s = s + 1) begin
        if (!keep[s]) begin
          list_reg[s] <= keep[s-1] ? peak_entry_reg : list_reg[s-1];
        end
      end
    end
  end

  // noise floor and level
  // the low bits fall away with the floor shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NOISE_W+6:0] floor_full = {noise_reg, 6'd0} + {3'd0, noise_reg, 3'd0} + {7'd0, noise_reg};
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [FLOOR_W-1:0] floor_reg;
  reg  [ PART_W-1:0] level_lo_reg;
  reg  [ PART_W-1:0] level_hi_reg;
  reg  [LEVEL_W-1:0] level_reg;

  // the level takes two cycles after the floor, through two partial products;
  // the noise sum stops in ST_COLLECT, so the level has settled long before
  // ST_OUTPUT reads it
  always @(posedge clk) begin
    floor_reg    <= floor_full[FLOOR_SHIFT+:FLOOR_W];
    level_lo_reg <= thresh[THRESH_HALF-1:0] * floor_reg;
    level_hi_reg <= thresh[`MQR_THRESH_W-1:THRESH_HALF] * floor_reg;
    level_reg    <= {level_hi_reg, {THRESH_HALF{1'b0}}} + {{THRESH_HALF{1'b0}}, level_lo_reg};
  end

  // output
  reg [`MQR_CAND_IDX_W-1:0] rank_reg;
  reg out_valid_reg;
  reg [`MQR_CAND_IDX_W-1:0] out_idx_reg;
  reg [ENTRY_W-1:0] out_entry_reg;
  reg done_reg;
  wire [ENTRY_W-1:0] rank_entry = list_reg[rank_reg];
  wire [LEVEL_W:0] scaled_metric = {
    {(LEVEL_W - `MQR_METRIC_W - 3) {1'b0}}, rank_entry[METRIC_LSB+:`MQR_METRIC_W], 4'd0
  };
  wire rank_pass = list_valid_reg[rank_reg] && (scaled_metric >= {1'b0, level_reg});

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      state_reg     <= ST_COLLECT;
      step_reg      <= 3'd0;
      gap_reg       <= 2'd0;
      rank_reg      <= {`MQR_CAND_IDX_W{1'b0}};
      out_valid_reg <= 1'b0;
      done_reg      <= 1'b0;
    end else begin
      out_valid_reg <= 1'b0;
      done_reg      <= 1'b0;
      case (state_reg)
        ST_COLLECT: begin
          if (pass_end) begin
            state_reg <= ST_REPLAY;
            step_reg  <= 3'd0;
            gap_reg   <= GAP_START;
          end
        end
        ST_REPLAY: begin
          gap_reg <= gap_reg - 2'd1;
          if (gap_reg == 2'd0) begin
            gap_reg <= GAP_START;
            if (step_reg == STEP_LAST) begin
              state_reg <= ST_DRAIN;
            end else begin
              step_reg <= step_reg + 3'd1;
            end
          end
        end
        ST_DRAIN: begin
          gap_reg <= gap_reg - 2'd1;
          if (gap_reg == 2'd0) begin
            state_reg <= ST_FLOOR;
          end
        end
        ST_FLOOR: begin
          state_reg <= ST_LEVEL;
        end
        ST_LEVEL: begin
          state_reg <= ST_OUTPUT;
          rank_reg  <= {`MQR_CAND_IDX_W{1'b0}};
        end
        ST_OUTPUT: begin
          if (rank_pass) begin
            out_valid_reg <= 1'b1;
            rank_reg <= rank_reg + 1'b1;
            if (rank_reg == RANK_LAST) begin
              state_reg <= ST_DONE;
            end
          end else begin
            done_reg  <= 1'b1;
            state_reg <= ST_COLLECT;
          end
        end
        ST_DONE: begin
          done_reg  <= 1'b1;
          state_reg <= ST_COLLECT;
        end
        default: begin
          state_reg <= ST_COLLECT;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    out_idx_reg   <= rank_reg;
    out_entry_reg <= rank_entry;
  end

  assign m_cand_valid = out_valid_reg;
  assign m_cand_idx = out_idx_reg;
  assign m_cand_metric = out_entry_reg[METRIC_LSB+:`MQR_METRIC_W];
  assign m_cand_root = out_entry_reg[ROOT_LSB+:`MQR_ROOT_W];
  assign m_cand_fhyp = out_entry_reg[FHYP_LSB+:`MQR_FHYP_W];
  assign m_cand_time = {{(`MQR_TIME_W - TIME_W) {1'b0}}, out_entry_reg[TIME_LSB+:TIME_W]};
  assign done = done_reg;

endmodule
