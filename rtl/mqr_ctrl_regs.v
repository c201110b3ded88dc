`include "mqr_defs.vh"

module mqr_ctrl_regs #(
    parameter integer NUM_CARRIERS = 2,
    parameter integer NUM_ANTENNAS = 4,
    parameter integer MAX_LAYERS   = 4
) (
    input wire clk,
    input wire rst_n,

    // register access, word offset inside the global window
    input  wire        wr_valid,
    input  wire [ 7:0] wr_offset,
    input  wire [31:0] wr_data,
    input  wire [ 3:0] wr_strb,
    output reg         wr_error,
    input  wire [ 7:0] rd_offset,
    output reg  [31:0] rd_data,
    output reg         rd_error,

    // interrupts
    input  wire [NUM_CARRIERS-1:0] evt_underrun,
    input  wire [NUM_CARRIERS-1:0] evt_late,
    input  wire [NUM_CARRIERS-1:0] evt_refused,
    input  wire [NUM_CARRIERS-1:0] evt_no_context,
    input  wire [NUM_CARRIERS-1:0] evt_idle,
    output wire                    irq,

    // search control
    output wire                         cfg_search_start,
    output wire                         cfg_search_abort,
    output wire [   `MQR_CARRIER_W-1:0] cfg_search_carrier,
    output wire [`MQR_HALFFRAMES_W-1:0] cfg_search_halfframes,
    output wire [    `MQR_THRESH_W-1:0] cfg_search_thresh,

    // search results
    input wire                       pss_cand_valid,
    input wire [`MQR_CAND_IDX_W-1:0] pss_cand_idx,
    input wire [    `MQR_ROOT_W-1:0] pss_cand_root,
    input wire [    `MQR_TIME_W-1:0] pss_cand_time,
    input wire [    `MQR_FHYP_W-1:0] pss_cand_fhyp,
    input wire [  `MQR_METRIC_W-1:0] pss_cand_metric,
    input wire                       pss_done,
    input wire                       pss_busy,
    input wire                       pss_overrun,
    input wire                       pss_failed,
    input wire                       sss_done,
    input wire                       sss_found,
    input wire [ `MQR_CELL_ID_W-1:0] sss_cell_id,
    input wire [    `MQR_TIME_W-1:0] sss_frame_time,
    input wire                       sss_cp_ext,
    input wire [  `MQR_METRIC_W-1:0] sss_metric,
    input wire                       sss_busy,

    // input lanes
    input wire [NUM_CARRIERS*NUM_ANTENNAS*`MQR_FIFO_LEVEL_W-1:0] fe_fifo_peak,
    input wire [                  NUM_CARRIERS*NUM_ANTENNAS-1:0] fe_overflow
);

  localparam integer LANES = NUM_CARRIERS * NUM_ANTENNAS;
  localparam integer COUNTER_W = 16;
  localparam integer CARRIER_IRQ_LSB = 8;
  localparam integer CARRIER_IRQ_STRIDE = 8;

  // word offsets
  localparam [7:0] OFF_BUILD = 8'h00;
  localparam [7:0] OFF_IRQ_STATUS = 8'h01;
  localparam [7:0] OFF_IRQ_ENABLE = 8'h02;
  localparam [7:0] OFF_IRQ_PENDING = 8'h03;
  localparam [7:0] OFF_SEARCH_CTRL = 8'h04;
  localparam [7:0] OFF_SEARCH_CFG = 8'h05;
  localparam [7:0] OFF_SEARCH_STATUS = 8'h06;
  localparam [7:0] OFF_SEARCH_OVERRUNS = 8'h07;
  localparam [7:0] OFF_SSS_RESULT = 8'h08;
  localparam [7:0] OFF_SSS_TIME = 8'h09;
  localparam [7:0] OFF_SSS_METRIC = 8'h0A;
  localparam [2:0] BLOCK_CAND = 3'b001;
  localparam [1:0] CAND_INFO = 2'd0;
  localparam [1:0] CAND_TIME = 2'd1;
  localparam [1:0] CAND_METRIC = 2'd2;
  localparam [4:0] BLOCK_LANE = 5'b01000;

  // interrupt bits
  localparam integer IRQ_SEARCH_DONE = 0;
  localparam integer IRQ_PSS_DONE = 1;
  localparam integer IRQ_OVERFLOW = 2;
  localparam integer IRQ_SEARCH_LOST = 3;
  localparam integer IRQ_UNDERRUN = 0;
  localparam integer IRQ_LATE = 1;
  localparam integer IRQ_REFUSED = 2;
  localparam integer IRQ_NO_CONTEXT = 3;
  localparam integer IRQ_IDLE = 4;

  // register fields
  localparam integer BUILD_CARRIERS_LSB = 0;
  localparam integer BUILD_ANTENNAS_LSB = 4;
  localparam integer BUILD_LAYERS_LSB = 8;
  localparam integer SEARCH_START = 0;
  localparam integer SEARCH_ABORT = 1;
  localparam integer SEARCH_CARRIER_LSB = 0;
  localparam integer SEARCH_HALFFRAMES_LSB = 8;
  localparam integer SEARCH_THRESH_LSB = 16;
  localparam integer STATUS_BUSY = 0;
  localparam integer STATUS_PSS_DONE = 1;
  localparam integer STATUS_DONE = 2;
  localparam integer STATUS_OVERRUN = 3;
  localparam integer STATUS_FAILED = 4;
  localparam integer SSS_FOUND = 0;
  localparam integer SSS_CP_EXT = 1;
  localparam integer SSS_CELL_ID_LSB = 16;
  localparam integer CAND_VALID = 0;
  localparam integer CAND_ROOT_LSB = 4;
  localparam integer CAND_FHYP_LSB = 8;
  localparam integer LANE_PEAK_LSB = 0;
  localparam integer LANE_OVERFLOWS_LSB = 16;

  localparam [`MQR_HALFFRAMES_W-1:0] HALFFRAMES_RESET = 4'd4;
  localparam [3:0] BUILD_CARRIERS = NUM_CARRIERS[3:0];
  localparam [3:0] BUILD_ANTENNAS = NUM_ANTENNAS[3:0];
  localparam [3:0] BUILD_LAYERS = MAX_LAYERS[3:0];
  localparam [3:0] LANE_COUNT = LANES[3:0];
  localparam [1:0] CARRIER_COUNT = NUM_CARRIERS[1:0];

  // interrupts
  reg     [                 31:0] irq_status_reg;
  reg     [                 31:0] irq_enable_reg;
  reg                             irq_reg;

  // search
  reg                             start_reg;
  reg                             abort_reg;
  reg     [   `MQR_CARRIER_W-1:0] search_carrier_reg;
  reg     [`MQR_HALFFRAMES_W-1:0] halfframes_reg;
  reg     [    `MQR_THRESH_W-1:0] thresh_reg;
  reg                             pss_done_reg;
  reg                             search_overrun_reg;
  reg                             search_failed_reg;
  reg     [        COUNTER_W-1:0] search_overruns_reg;
  reg                             sss_done_reg;
  reg                             sss_found_reg;
  reg                             sss_cp_ext_reg;
  reg     [   `MQR_CELL_ID_W-1:0] sss_cell_id_reg;
  reg     [      `MQR_TIME_W-1:0] sss_time_reg;
  reg     [    `MQR_METRIC_W-1:0] sss_metric_reg;
  reg     [    `MQR_NUM_CAND-1:0] cand_valid_reg;
  reg     [      `MQR_ROOT_W-1:0] cand_root_reg         [0:`MQR_NUM_CAND-1];
  reg     [      `MQR_FHYP_W-1:0] cand_fhyp_reg         [0:`MQR_NUM_CAND-1];
  reg     [      `MQR_TIME_W-1:0] cand_time_reg         [0:`MQR_NUM_CAND-1];
  reg     [    `MQR_METRIC_W-1:0] cand_metric_reg       [0:`MQR_NUM_CAND-1];

  // lane overflow counters
  reg     [        COUNTER_W-1:0] overflow_count_reg    [        0:LANES-1];

  reg                             we_irq_status;
  reg                             we_irq_enable;
  reg                             we_search_cfg;
  reg                             issue_start;
  reg                             issue_abort;
  reg     [            LANES-1:0] clear_overflow;
  reg                             clear_search_overruns;
  reg     [                 31:0] wr_current;
  reg     [                 31:0] search_cfg_value;
  reg     [                 31:0] irq_mask;
  reg     [                 31:0] irq_set;

  wire    [                 31:0] byte_mask;
  wire                            any_strobe;
  wire    [                 31:0] merged;
  wire    [                 31:0] written_ones;
  wire                            search_busy;
  wire    [                  2:0] lane_index;

  integer                         c;
  integer                         l;

  assign byte_mask = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};
  assign any_strobe = |wr_strb;
  assign merged = (wr_current & ~byte_mask) | (wr_data & byte_mask);
  assign written_ones = wr_data & byte_mask;

  assign search_busy = pss_busy || sss_busy || start_reg;

  // interrupt bits that the build has, and their sources
  always @(*) begin
    irq_mask = 32'd0;
    irq_set = 32'd0;
    irq_mask[IRQ_SEARCH_DONE] = 1'b1;
    irq_mask[IRQ_PSS_DONE] = 1'b1;
    irq_mask[IRQ_OVERFLOW] = 1'b1;
    irq_mask[IRQ_SEARCH_LOST] = 1'b1;
    irq_set[IRQ_SEARCH_DONE] = sss_done && !issue_start;
    irq_set[IRQ_PSS_DONE] = pss_done && !issue_start;
    irq_set[IRQ_OVERFLOW] = |fe_overflow;
    irq_set[IRQ_SEARCH_LOST] = pss_overrun;
    for (c = 0; c < NUM_CARRIERS; c = c + 1) begin
      irq_mask[CARRIER_IRQ_LSB+CARRIER_IRQ_STRIDE*c+IRQ_UNDERRUN] = 1'b1;
      irq_mask[CARRIER_IRQ_LSB+CARRIER_IRQ_STRIDE*c+IRQ_LATE] = 1'b1;
      irq_mask[CARRIER_IRQ_LSB+CARRIER_IRQ_STRIDE*c+IRQ_REFUSED] = 1'b1;
      irq_mask[CARRIER_IRQ_LSB+CARRIER_IRQ_STRIDE*c+IRQ_NO_CONTEXT] = 1'b1;
      irq_mask[CARRIER_IRQ_LSB+CARRIER_IRQ_STRIDE*c+IRQ_IDLE] = 1'b1;
      irq_set[CARRIER_IRQ_LSB+CARRIER_IRQ_STRIDE*c+IRQ_UNDERRUN] = evt_underrun[c];
      irq_set[CARRIER_IRQ_LSB+CARRIER_IRQ_STRIDE*c+IRQ_LATE] = evt_late[c];
      irq_set[CARRIER_IRQ_LSB+CARRIER_IRQ_STRIDE*c+IRQ_REFUSED] = evt_refused[c];
      irq_set[CARRIER_IRQ_LSB+CARRIER_IRQ_STRIDE*c+IRQ_NO_CONTEXT] = evt_no_context[c];
      irq_set[CARRIER_IRQ_LSB+CARRIER_IRQ_STRIDE*c+IRQ_IDLE] = evt_idle[c];
    end
  end

  assign lane_index = wr_offset[2:0];

  always @(*) begin
    search_cfg_value = 32'd0;
    search_cfg_value[SEARCH_CARRIER_LSB+:`MQR_CARRIER_W] = search_carrier_reg;
    search_cfg_value[SEARCH_HALFFRAMES_LSB+:`MQR_HALFFRAMES_W] = halfframes_reg;
    search_cfg_value[SEARCH_THRESH_LSB+:`MQR_THRESH_W] = thresh_reg;
  end

  // current value of the read-write register being written
  always @(*) begin
    wr_current = 32'd0;
    case (wr_offset)
      OFF_IRQ_ENABLE: wr_current = irq_enable_reg;
      OFF_SEARCH_CFG: wr_current = search_cfg_value;
      default: wr_current = 32'd0;
    endcase
  end

  // write decode and refusal
  always @(*) begin
    wr_error = 1'b0;
    we_irq_status = 1'b0;
    we_irq_enable = 1'b0;
    we_search_cfg = 1'b0;
    issue_start = 1'b0;
    issue_abort = 1'b0;
    clear_overflow = {LANES{1'b0}};
    clear_search_overruns = 1'b0;
    if (wr_valid) begin
      if (wr_offset[7:3] == BLOCK_LANE) begin
        if ({1'b0, lane_index} < LANE_COUNT) begin
          for (l = 0; l < LANES; l = l + 1) begin
            clear_overflow[l] = any_strobe && (lane_index == l[2:0]);
          end
        end else begin
          wr_error = 1'b1;
        end
      end else begin
        case (wr_offset)
          OFF_IRQ_STATUS: we_irq_status = 1'b1;
          OFF_IRQ_ENABLE: we_irq_enable = 1'b1;
          OFF_SEARCH_OVERRUNS: clear_search_overruns = any_strobe;
          OFF_SEARCH_CTRL: begin
            if (written_ones[SEARCH_ABORT]) begin
              issue_abort = 1'b1;
            end else if (written_ones[SEARCH_START]) begin
              if (search_busy) begin
                wr_error = 1'b1;
              end else begin
                issue_start = 1'b1;
              end
            end
          end
          OFF_SEARCH_CFG: begin
            if (search_busy ||
                ({1'b0, merged[SEARCH_CARRIER_LSB+:`MQR_CARRIER_W]} >= CARRIER_COUNT) ||
                (merged[SEARCH_HALFFRAMES_LSB+:`MQR_HALFFRAMES_W] == {`MQR_HALFFRAMES_W{1'b0}}))
            begin
              wr_error = 1'b1;
            end else begin
              we_search_cfg = 1'b1;
            end
          end
          default: wr_error = 1'b1;
        endcase
      end
    end
  end

  // interrupt status, enable and line
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= 32'd0;
      irq_enable_reg <= 32'd0;
      irq_reg        <= 1'b0;
    end else begin
      irq_status_reg <= ((irq_status_reg & ~({32{we_irq_status}} & written_ones)) | irq_set) & irq_mask;
      if (we_irq_enable) begin
        irq_enable_reg <= merged & irq_mask;
      end
      irq_reg <= |(irq_status_reg & irq_enable_reg);
    end
  end

  // search control
  always @(posedge clk) begin
    if (!rst_n) begin
      start_reg          <= 1'b0;
      abort_reg          <= 1'b0;
      search_carrier_reg <= {`MQR_CARRIER_W{1'b0}};
      halfframes_reg     <= HALFFRAMES_RESET;
      thresh_reg         <= {`MQR_THRESH_W{1'b0}};
    end else begin
      start_reg <= issue_start;
      abort_reg <= issue_abort;
      if (we_search_cfg) begin
        search_carrier_reg <= merged[SEARCH_CARRIER_LSB+:`MQR_CARRIER_W];
        halfframes_reg     <= merged[SEARCH_HALFFRAMES_LSB+:`MQR_HALFFRAMES_W];
        thresh_reg         <= merged[SEARCH_THRESH_LSB+:`MQR_THRESH_W];
      end
    end
  end

  // search results, a start discards results of the same cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      pss_done_reg       <= 1'b0;
      search_overrun_reg <= 1'b0;
      search_failed_reg  <= 1'b0;
      sss_done_reg       <= 1'b0;
      sss_found_reg      <= 1'b0;
      sss_cp_ext_reg     <= 1'b0;
      sss_cell_id_reg    <= {`MQR_CELL_ID_W{1'b0}};
      sss_time_reg       <= {`MQR_TIME_W{1'b0}};
      sss_metric_reg     <= {`MQR_METRIC_W{1'b0}};
      cand_valid_reg     <= {`MQR_NUM_CAND{1'b0}};
    end else if (issue_start) begin
      pss_done_reg       <= 1'b0;
      search_overrun_reg <= 1'b0;
      search_failed_reg  <= 1'b0;
      sss_done_reg       <= 1'b0;
      sss_found_reg      <= 1'b0;
      sss_cp_ext_reg     <= 1'b0;
      sss_cell_id_reg    <= {`MQR_CELL_ID_W{1'b0}};
      cand_valid_reg     <= {`MQR_NUM_CAND{1'b0}};
    end else begin
      if (pss_done) begin
        pss_done_reg <= 1'b1;
        search_failed_reg <= pss_failed;
      end
      if (pss_overrun) begin
        search_overrun_reg <= 1'b1;
      end
      if (sss_done) begin
        sss_done_reg    <= 1'b1;
        sss_found_reg   <= sss_found;
        sss_cp_ext_reg  <= sss_cp_ext;
        sss_cell_id_reg <= sss_cell_id;
        sss_time_reg    <= sss_frame_time;
        sss_metric_reg  <= sss_metric;
      end
      if (pss_cand_valid) begin
        cand_valid_reg[pss_cand_idx] <= 1'b1;
      end
    end
  end

  // candidate fields are qualified by their valid bit and carry no reset
  always @(posedge clk) begin
    if (pss_cand_valid) begin
      cand_root_reg[pss_cand_idx]   <= pss_cand_root;
      cand_fhyp_reg[pss_cand_idx]   <= pss_cand_fhyp;
      cand_time_reg[pss_cand_idx]   <= pss_cand_time;
      cand_metric_reg[pss_cand_idx] <= pss_cand_metric;
    end
  end

  // overflow counters, a pulse in the clearing cycle counts after the clear
  always @(posedge clk) begin
    for (l = 0; l < LANES; l = l + 1) begin
      if (!rst_n) begin
        overflow_count_reg[l] <= {COUNTER_W{1'b0}};
      end else if (clear_overflow[l]) begin
        overflow_count_reg[l] <= {{(COUNTER_W - 1) {1'b0}}, fe_overflow[l]};
      end else if (fe_overflow[l] && (overflow_count_reg[l] != {COUNTER_W{1'b1}})) begin
        overflow_count_reg[l] <= overflow_count_reg[l] + 1'b1;
      end
    end
  end

  // lost search instants, counted like the overflows
  always @(posedge clk) begin
    if (!rst_n) begin
      search_overruns_reg <= {COUNTER_W{1'b0}};
    end else if (clear_search_overruns) begin
      search_overruns_reg <= {{(COUNTER_W - 1) {1'b0}}, pss_overrun};
    end else if (pss_overrun && (search_overruns_reg != {COUNTER_W{1'b1}})) begin
      search_overruns_reg <= search_overruns_reg + 1'b1;
    end
  end

  // read mux
  always @(*) begin : read_mux
    reg [2:0] entry;
    reg [2:0] lane;
    entry = rd_offset[4:2];
    lane = rd_offset[2:0];
    rd_data = 32'd0;
    rd_error = 1'b0;
    if (rd_offset[7:5] == BLOCK_CAND) begin
      case (rd_offset[1:0])
        CAND_INFO: begin
          rd_data[CAND_VALID] = cand_valid_reg[entry];
          rd_data[CAND_ROOT_LSB+:`MQR_ROOT_W] = cand_valid_reg[entry] ? cand_root_reg[entry] : {`MQR_ROOT_W{1'b0}};
          rd_data[CAND_FHYP_LSB+:`MQR_FHYP_W] = cand_valid_reg[entry] ? cand_fhyp_reg[entry] : {`MQR_FHYP_W{1'b0}};
        end
        CAND_TIME:
        rd_data[`MQR_TIME_W-1:0] = cand_valid_reg[entry] ? cand_time_reg[entry] : {`MQR_TIME_W{1'b0}};
        CAND_METRIC:
        rd_data[`MQR_METRIC_W-1:0] = cand_valid_reg[entry] ? cand_metric_reg[entry] : {`MQR_METRIC_W{1'b0}};
        default: rd_error = 1'b1;
      endcase
    end else if (rd_offset[7:3] == BLOCK_LANE) begin
      if ({1'b0, lane} < LANE_COUNT) begin
        for (l = 0; l < LANES; l = l + 1) begin
          if (lane == l[2:0]) begin
            rd_data[LANE_PEAK_LSB+:`MQR_FIFO_LEVEL_W] =
                fe_fifo_peak[l*`MQR_FIFO_LEVEL_W+:`MQR_FIFO_LEVEL_W];
            rd_data[LANE_OVERFLOWS_LSB+:COUNTER_W] = overflow_count_reg[l];
          end
        end
      end else begin
        rd_error = 1'b1;
      end
    end else begin
      case (rd_offset)
        OFF_BUILD: begin
          rd_data[BUILD_CARRIERS_LSB+:4] = BUILD_CARRIERS;
          rd_data[BUILD_ANTENNAS_LSB+:4] = BUILD_ANTENNAS;
          rd_data[BUILD_LAYERS_LSB+:4]   = BUILD_LAYERS;
        end
        OFF_IRQ_STATUS: rd_data = irq_status_reg;
        OFF_IRQ_ENABLE: rd_data = irq_enable_reg;
        OFF_IRQ_PENDING: rd_data = irq_status_reg & irq_enable_reg;
        OFF_SEARCH_CTRL: rd_data = 32'd0;
        OFF_SEARCH_CFG: rd_data = search_cfg_value;
        OFF_SEARCH_STATUS: begin
          rd_data[STATUS_BUSY] = search_busy;
          rd_data[STATUS_PSS_DONE] = pss_done_reg;
          rd_data[STATUS_DONE] = sss_done_reg;
          rd_data[STATUS_OVERRUN] = search_overrun_reg;
          rd_data[STATUS_FAILED] = search_failed_reg;
        end
        OFF_SEARCH_OVERRUNS: rd_data[COUNTER_W-1:0] = search_overruns_reg;
        OFF_SSS_RESULT: begin
          rd_data[SSS_FOUND] = sss_found_reg;
          rd_data[SSS_CP_EXT] = sss_cp_ext_reg;
          rd_data[SSS_CELL_ID_LSB+:`MQR_CELL_ID_W] = sss_cell_id_reg;
        end
        OFF_SSS_TIME: rd_data[`MQR_TIME_W-1:0] = sss_time_reg;
        OFF_SSS_METRIC: rd_data[`MQR_METRIC_W-1:0] = sss_metric_reg;
        default: rd_error = 1'b1;
      endcase
    end
  end

  assign irq = irq_reg;
  assign cfg_search_start = start_reg;
  assign cfg_search_abort = abort_reg;
  assign cfg_search_carrier = search_carrier_reg;
  assign cfg_search_halfframes = halfframes_reg;
  assign cfg_search_thresh = thresh_reg;

endmodule
