`include "mqr_defs.vh"

module mqr_sss_detect #(
    parameter integer NUM_ANTENNAS = 4
) (
    input wire clk,
    input wire rst_n,

    input wire cfg_search_start,
    input wire cfg_search_abort,
    input wire cfg_tdd,
    input wire [`MQR_HALFFRAMES_W-1:0] cfg_search_halfframes,

    input wire s_srch_valid,
    input wire [`MQR_ANT_W-1:0] s_srch_ant,
    input wire [`MQR_SAMPLE_W-1:0] s_srch_data,
    input wire [`MQR_COUNT_W-1:0] s_srch_time,

    input wire s_cand_valid,
    input wire [`MQR_CAND_IDX_W-1:0] s_cand_idx,
    input wire [`MQR_ROOT_W-1:0] s_cand_root,
    input wire [`MQR_TIME_W-1:0] s_cand_time,
    input wire [`MQR_FHYP_W-1:0] s_cand_fhyp,
    input wire [`MQR_METRIC_W-1:0] s_cand_metric,
    input wire pss_done,

    output wire sss_done,
    output wire sss_found,
    output wire [`MQR_CELL_ID_W-1:0] sss_cell_id,
    output wire [`MQR_TIME_W-1:0] sss_frame_time,
    output wire sss_cp_ext,
    output wire [`MQR_METRIC_W-1:0] sss_metric,
    output wire sss_busy
);

  localparam integer NUM_CAND = `MQR_NUM_CAND;
  localparam integer CAND_TIME_W = 18;
  localparam integer INDEX_W = 10;
  localparam integer SUM_W = 36;
  localparam [2:0] DRAIN_START = 3'd3;
  localparam integer CAPTURE_W = `MQR_HALFFRAMES_W;
  localparam [CAPTURE_W-1:0] MIN_CAPTURES = 2;
  localparam [CAPTURE_W-1:0] MAX_CAPTURES = 8;
  localparam [`MQR_TIME_W-1:0] HALF_FRAME_TS = 19'd153600;
  localparam [`MQR_TIME_W-1:0] FRAME_TS = 19'd307200;
  localparam [`MQR_TIME_W-1:0] PSS_OFFSET_FDD = 19'd13312;
  localparam [`MQR_TIME_W-1:0] PSS_OFFSET_TDD_NORMAL = 19'd35264;
  localparam [`MQR_TIME_W-1:0] PSS_OFFSET_TDD_EXTENDED = 19'd36352;
  localparam [`MQR_METRIC_W-1:0] METRIC_MAX = {`MQR_METRIC_W{1'b1}};

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_EMPTY = 4'd1;
  localparam [3:0] ST_ARM = 4'd2;
  localparam [3:0] ST_CAPTURE = 4'd3;
  localparam [3:0] ST_TRANSFORM = 4'd4;
  localparam [3:0] ST_TEST = 4'd5;
  localparam [3:0] ST_DRAIN = 4'd6;
  localparam [3:0] ST_EVAL = 4'd7;
  localparam [3:0] ST_OFFSET = 4'd8;
  localparam [3:0] ST_TIME = 4'd9;
  localparam [3:0] ST_REPORT = 4'd10;

  wire restart = cfg_search_start || cfg_search_abort;

  // candidate store
  reg [CAND_TIME_W-1:0] cand_time_reg[0:NUM_CAND-1];
  reg [`MQR_ROOT_W-1:0] cand_root_reg[0:NUM_CAND-1];
  reg [`MQR_FHYP_W-1:0] cand_fhyp_reg[0:NUM_CAND-1];
  reg [`MQR_CAND_IDX_W:0] cand_count_reg;

  // candidates are ranked by their own sss metric, and their time lies in one half-frame
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`MQR_METRIC_W-1:0] unused_cand_metric = s_cand_metric;
  wire unused_cand_time = s_cand_time[`MQR_TIME_W-1];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (s_cand_valid) begin
      cand_time_reg[s_cand_idx] <= s_cand_time[CAND_TIME_W-1:0];
      cand_root_reg[s_cand_idx] <= s_cand_root;
      cand_fhyp_reg[s_cand_idx] <= s_cand_fhyp;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      cand_count_reg <= {(`MQR_CAND_IDX_W + 1) {1'b0}};
    end else if (s_cand_valid) begin
      cand_count_reg <= cand_count_reg + 1'b1;
    end
  end

  // sequence state
  reg  [                3:0] state_reg;
  reg  [  `MQR_CAND_IDX_W:0] cand_reg;
  reg  [      CAPTURE_W-1:0] captures_reg;
  reg  [      CAPTURE_W-1:0] capture_reg;
  reg                        flip_reg;
  reg                        tdd_reg;
  reg  [    `MQR_TIME_W-1:0] first_time_reg;
  reg  [                2:0] drain_reg;
  reg                        done_reg;

  wire [`MQR_CAND_IDX_W-1:0] cand_slot = cand_reg[`MQR_CAND_IDX_W-1:0];
  wire [    `MQR_ROOT_W-1:0] cand_root = cand_root_reg[cand_slot];
  wire                       capture_done;
  wire [    `MQR_TIME_W-1:0] capture_time;
  wire                       transform_done;
  wire                       test_done;
  wire                       last_cand = (cand_reg + 1'b1 == cand_count_reg);
  wire                       first_capture = (capture_reg == {CAPTURE_W{1'b0}});
  wire                       last_capture = (capture_reg + 1'b1 == captures_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      tdd_reg <= 1'b0;
      captures_reg <= MIN_CAPTURES;
    end else if (cfg_search_start) begin
      tdd_reg <= cfg_tdd;
      if (cfg_search_halfframes < MIN_CAPTURES) begin
        captures_reg <= MIN_CAPTURES;
      end else if (cfg_search_halfframes > MAX_CAPTURES) begin
        captures_reg <= MAX_CAPTURES;
      end else begin
        captures_reg <= cfg_search_halfframes;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      state_reg <= ST_IDLE;
      cand_reg <= {(`MQR_CAND_IDX_W + 1) {1'b0}};
      capture_reg <= {CAPTURE_W{1'b0}};
      flip_reg <= 1'b0;
      drain_reg <= 3'd0;
      done_reg <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (pss_done) begin
            cand_reg <= {(`MQR_CAND_IDX_W + 1) {1'b0}};
            capture_reg <= {CAPTURE_W{1'b0}};
            state_reg <= (cand_count_reg == {(`MQR_CAND_IDX_W + 1) {1'b0}}) ? ST_EMPTY : ST_ARM;
          end
        end
        ST_EMPTY: begin
          done_reg  <= 1'b1;
          state_reg <= ST_IDLE;
        end
        ST_ARM: begin
          state_reg <= ST_CAPTURE;
        end
        ST_CAPTURE: begin
          if (capture_done) begin
            state_reg <= ST_TRANSFORM;
            if (first_capture) begin
              first_time_reg <= capture_time;
              flip_reg <= 1'b0;
            end else begin
              flip_reg <= (capture_time >= HALF_FRAME_TS) != (first_time_reg >= HALF_FRAME_TS);
            end
          end
        end
        ST_TRANSFORM: begin
          if (transform_done) begin
            state_reg <= ST_TEST;
          end
        end
        ST_TEST: begin
          if (test_done) begin
            state_reg <= ST_DRAIN;
            drain_reg <= DRAIN_START;
          end
        end
        ST_DRAIN: begin
          drain_reg <= drain_reg - 3'd1;
          if (drain_reg == 3'd0) begin
            if (!last_capture) begin
              capture_reg <= capture_reg + 1'b1;
              state_reg   <= ST_ARM;
            end else begin
              state_reg <= ST_EVAL;
            end
          end
        end
        ST_EVAL: begin
          capture_reg <= {CAPTURE_W{1'b0}};
          if (last_cand) begin
            state_reg <= ST_OFFSET;
          end else begin
            cand_reg  <= cand_reg + 1'b1;
            state_reg <= ST_ARM;
          end
        end
        ST_OFFSET: begin
          state_reg <= ST_TIME;
        end
        ST_TIME: begin
          state_reg <= ST_REPORT;
        end
        ST_REPORT: begin
          done_reg  <= 1'b1;
          state_reg <= ST_IDLE;
        end
        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  // capture
  wire                     arm = (state_reg == ST_ARM);
  wire                     cap_rd_en;
  wire [             10:0] cap_rd_addr;
  wire [`MQR_SAMPLE_W-1:0] cap_rd_data;

  mqr_sss_capture #(
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_capture (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (restart),
      .arm         (arm),
      .arm_time    (cand_time_reg[cand_slot]),
      .arm_fhyp    (cand_fhyp_reg[cand_slot]),
      .tdd         (tdd_reg),
      .s_srch_valid(s_srch_valid),
      .s_srch_ant  (s_srch_ant),
      .s_srch_data (s_srch_data),
      .s_srch_time (s_srch_time),
      .done        (capture_done),
      .capture_time(capture_time),
      .rd_en       (cap_rd_en),
      .rd_addr     (cap_rd_addr),
      .rd_data     (cap_rd_data)
  );

  // transform
  wire         g_rd_en;
  wire [  4:0] g_rd_addr;
  wire [199:0] g_rd_data;

  mqr_sss_transform #(
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_transform (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (restart),
      .start    ((state_reg == ST_CAPTURE) && capture_done),
      .root     (cand_root),
      .tdd      (tdd_reg),
      .done     (transform_done),
      .rd_en    (cap_rd_en),
      .rd_addr  (cap_rd_addr),
      .rd_data  (cap_rd_data),
      .g_rd_en  (g_rd_en),
      .g_rd_addr(g_rd_addr),
      .g_rd_data(g_rd_data)
  );

  // hypothesis tests
  wire                     q_valid;
  wire [      INDEX_W-1:0] q_index;
  wire [`MQR_METRIC_W-1:0] q_metric;

  mqr_sss_group_test u_group_test (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (restart),
      .start    ((state_reg == ST_TRANSFORM) && transform_done),
      .nid2     (cand_root),
      .done     (test_done),
      .g_rd_en  (g_rd_en),
      .g_rd_addr(g_rd_addr),
      .g_rd_data(g_rd_data),
      .q_valid  (q_valid),
      .q_index  (q_index),
      .q_metric (q_metric)
  );

  // combine the captures
  wire [      INDEX_W-1:0] target = {q_index[INDEX_W-1:2], q_index[1] ^ flip_reg, q_index[0]};
  wire [`MQR_METRIC_W-1:0] stored;
  wire                     store_en = q_valid && first_capture;
  wire                     load_en = q_valid && !first_capture;

  reg                      c1_valid_reg;
  reg  [      INDEX_W-1:0] c1_index_reg;
  reg  [`MQR_METRIC_W-1:0] c1_metric_reg;
  wire [`MQR_METRIC_W-1:0] combined;

  // the running sum goes back in the cycle after its read, which is free because
  // the hypothesis metrics arrive at most one in four cycles
  wire                     write_back = c1_valid_reg && !last_capture;

  mqr_ram_sp #(
      .DEPTH(2048),
      .WIDTH(`MQR_METRIC_W)
  ) u_metric_ram (
      .clk  (clk),
      .en   (q_valid || write_back),
      .we   (store_en || write_back),
      .addr (write_back ? {1'b0, c1_index_reg} : {1'b0, target}),
      .wdata(write_back ? combined : q_metric),
      .rdata(stored)
  );

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      c1_valid_reg <= 1'b0;
    end else begin
      c1_valid_reg <= load_en;
    end
    c1_index_reg  <= target;
    c1_metric_reg <= q_metric;
  end

  wire [`MQR_METRIC_W:0] combined_full = {1'b0, stored} + {1'b0, c1_metric_reg};
  assign combined = combined_full[`MQR_METRIC_W] ? METRIC_MAX : combined_full[`MQR_METRIC_W-1:0];

  reg f_valid_reg;
  reg [INDEX_W-1:0] f_index_reg;
  reg [`MQR_METRIC_W-1:0] f_metric_reg;

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      f_valid_reg <= 1'b0;
    end else begin
      f_valid_reg <= c1_valid_reg && last_capture;
    end
    f_index_reg  <= c1_index_reg;
    f_metric_reg <= combined;
  end

  // best hypothesis of the candidate
  reg [`MQR_METRIC_W-1:0] best_metric_reg;
  reg [INDEX_W-1:0] best_index_reg;
  reg [SUM_W-1:0] sum_reg;
  wire better = (f_metric_reg > best_metric_reg) ||
      ((f_metric_reg == best_metric_reg) && (f_index_reg < best_index_reg));

  always @(posedge clk) begin
    if (!rst_n || arm) begin
      best_metric_reg <= {`MQR_METRIC_W{1'b0}};
      best_index_reg  <= {INDEX_W{1'b1}};
      sum_reg         <= {SUM_W{1'b0}};
    end else if (f_valid_reg) begin
      sum_reg <= sum_reg + {{(SUM_W - `MQR_METRIC_W) {1'b0}}, f_metric_reg};
      if (better) begin
        best_metric_reg <= f_metric_reg;
        best_index_reg  <= f_index_reg;
      end
    end
  end

  // best candidate
  wire [SUM_W-1:0] best_scaled = {{(SUM_W - `MQR_METRIC_W - 7) {1'b0}}, best_metric_reg, 7'd0};
  wire passes = (best_metric_reg != {`MQR_METRIC_W{1'b0}}) && (best_scaled >= sum_reg);

  reg win_found_reg;
  reg [`MQR_METRIC_W-1:0] win_metric_reg;
  reg [INDEX_W-1:0] win_index_reg;
  reg [`MQR_ROOT_W-1:0] win_root_reg;
  reg [`MQR_TIME_W-1:0] win_time_reg;

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      win_found_reg <= 1'b0;
    end else if ((state_reg == ST_EVAL) && passes &&
                 (!win_found_reg || (best_metric_reg > win_metric_reg))) begin
      win_found_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if ((state_reg == ST_EVAL) && passes && (!win_found_reg || (best_metric_reg > win_metric_reg))) begin
      win_metric_reg <= best_metric_reg;
      win_index_reg  <= best_index_reg;
      win_root_reg   <= cand_root;
      win_time_reg   <= first_time_reg;
    end
  end

  // frame timing and cell id
  wire                      win_half = win_index_reg[1];
  wire                      win_ext = win_index_reg[0];
  wire [               7:0] win_group = win_index_reg[INDEX_W-1:2];
  reg  [   `MQR_TIME_W-1:0] pss_offset;
  reg  [   `MQR_TIME_W-1:0] offset_reg;
  reg  [   `MQR_TIME_W-1:0] frame_time_reg;
  reg  [`MQR_CELL_ID_W-1:0] cell_id_reg;

  always @(*) begin
    if (!tdd_reg) begin
      pss_offset = PSS_OFFSET_FDD;
    end else if (win_ext) begin
      pss_offset = PSS_OFFSET_TDD_EXTENDED;
    end else begin
      pss_offset = PSS_OFFSET_TDD_NORMAL;
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_OFFSET) begin
      offset_reg  <= pss_offset + (win_half ? HALF_FRAME_TS : {`MQR_TIME_W{1'b0}});
      cell_id_reg <= {win_group, 1'b0} + {1'b0, win_group} + {7'd0, win_root_reg};
    end
    if (state_reg == ST_TIME) begin
      frame_time_reg <= (win_time_reg >= offset_reg) ? win_time_reg - offset_reg :
          win_time_reg + (FRAME_TS - offset_reg);
    end
  end

  // result registers
  reg                      out_found_reg;
  reg [`MQR_CELL_ID_W-1:0] out_cell_id_reg;
  reg [   `MQR_TIME_W-1:0] out_frame_time_reg;
  reg                      out_cp_ext_reg;
  reg [ `MQR_METRIC_W-1:0] out_metric_reg;

  always @(posedge clk) begin
    if (!rst_n || cfg_search_start) begin
      out_found_reg      <= 1'b0;
      out_cell_id_reg    <= {`MQR_CELL_ID_W{1'b0}};
      out_frame_time_reg <= {`MQR_TIME_W{1'b0}};
      out_cp_ext_reg     <= 1'b0;
      out_metric_reg     <= {`MQR_METRIC_W{1'b0}};
    end else if ((state_reg == ST_REPORT) && win_found_reg) begin
      out_found_reg      <= 1'b1;
      out_cell_id_reg    <= cell_id_reg;
      out_frame_time_reg <= frame_time_reg;
      out_cp_ext_reg     <= win_ext;
      out_metric_reg     <= win_metric_reg;
    end
  end

  assign sss_done = done_reg;
  assign sss_found = out_found_reg;
  assign sss_cell_id = out_cell_id_reg;
  assign sss_frame_time = out_frame_time_reg;
  assign sss_cp_ext = out_cp_ext_reg;
  assign sss_metric = out_metric_reg;
  assign sss_busy = (state_reg != ST_IDLE) || done_reg;

endmodule
