`include "mqr_defs.vh"

module mqr_fft_buffer #(
    parameter integer NUM_CARRIERS = 2,
    parameter integer NUM_ANTENNAS = 4,
    parameter integer DATA_W = 28
) (
    input wire clk,
    input wire rst_n,

    input wire [NUM_CARRIERS-1:0] cfg_input_en,
    input wire [NUM_CARRIERS-1:0] cfg_epoch,
    input wire [NUM_CARRIERS-1:0] cfg_tdd,
    input wire [NUM_CARRIERS*`MQR_NUM_CTX*`MQR_CTX_FIELD_W-1:0] ctx_table,
    input wire [NUM_CARRIERS*`MQR_NUM_CTX*`MQR_RB_COUNT_W-1:0] ctx_rb_count,

    input wire s_td_valid,
    output wire s_td_ready,
    input wire [`MQR_LANE_W-1:0] s_td_lane,
    input wire [`MQR_COND_SAMPLE_W-1:0] s_td_data,
    input wire s_td_first,
    input wire s_td_last,
    input wire s_td_eos,
    input wire [`MQR_TAG_W-1:0] s_td_tag,

    input wire [2*NUM_CARRIERS*NUM_ANTENNAS-1:0] half_free,
    input wire [NUM_CARRIERS-1:0] token_free,

    output wire done_valid,
    output wire [$clog2(NUM_CARRIERS*NUM_ANTENNAS)-1:0] done_lane,
    output wire done_half,
    output wire [`MQR_TAG_W-1:0] done_tag,
    output wire [`MQR_FFT_SHIFT_W-1:0] done_shift,

    output wire token_valid,
    output wire [`MQR_TAG_W-1:0] token_tag,

    output wire [NUM_CARRIERS*NUM_ANTENNAS-1:0] lane_writing,

    input wire issue_valid,
    input wire issue_eos,
    input wire [$clog2(NUM_CARRIERS*NUM_ANTENNAS)-1:0] issue_lane,
    input wire issue_half,
    input wire [`MQR_BIN_IDX_W-1:0] issue_pos,
    input wire [`MQR_NSIZE_W-1:0] issue_nsize,
    input wire [`MQR_FFT_SHIFT_W-1:0] issue_shift,

    output wire pipe_valid,
    output wire pipe_eos,
    output wire [`MQR_BIN_IDX_W-1:0] pipe_pos,
    output wire [`MQR_NSIZE_W-1:0] pipe_nsize,
    output wire signed [DATA_W-1:0] pipe_re,
    output wire signed [DATA_W-1:0] pipe_im
);

  localparam integer LANES = NUM_CARRIERS * NUM_ANTENNAS;
  localparam integer BANKS = 2 * LANES;
  localparam integer LANE_INDEX_W = $clog2(LANES);
  localparam [`MQR_LANE_W:0] LANES_CODE = LANES[`MQR_LANE_W:0];
  localparam integer HALF_DEPTH = `MQR_FFT_MAX;
  localparam integer BANK_DEPTH = HALF_DEPTH;
  localparam integer BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam integer PTR_W = $clog2(HALF_DEPTH);
  localparam integer SAMPLE_W = `MQR_COND_SAMPLE_W;
  localparam integer IQ_W = `MQR_COND_W;
  localparam integer MAG_W = IQ_W - 1;
  localparam integer BEAT_W = `MQR_LANE_W + SAMPLE_W + 3 + `MQR_TAG_W;
  localparam integer SIDE_W = 1 + `MQR_BIN_IDX_W + `MQR_NSIZE_W;
  localparam integer SHIFT_W = `MQR_FFT_SHIFT_W;
  localparam integer SPARSE_W = `MQR_FFT_SPARSE_W;
  localparam integer SQUARE_W = 2 * IQ_W - 1;
  localparam integer POWER_W = SQUARE_W + 12;
  localparam integer LEVEL_W = 6;
  localparam integer LENGTH_W = 5;
  localparam [LEVEL_W:0] TARGET_128 = 7'd46;
  localparam [LEVEL_W:0] TARGET_256 = 7'd48;
  localparam [LEVEL_W:0] TARGET_512 = 7'd48;
  localparam [LEVEL_W:0] TARGET_1024 = 7'd50;
  localparam [LEVEL_W:0] TARGET_2048 = 7'd50;
  // the input is shifted by one more than the symbol's shift
  localparam integer WORD_TOP_VALUE = DATA_W - 2;
  localparam [SHIFT_W-1:0] WORD_TOP = WORD_TOP_VALUE[SHIFT_W-1:0];

  // input register
  wire                   input_ready;
  wire                   beat_valid;
  wire                   beat_ready;
  wire [`MQR_LANE_W-1:0] beat_lane;
  wire [   SAMPLE_W-1:0] beat_data;
  wire                   beat_first;
  wire                   beat_last;
  wire                   beat_eos;
  wire [ `MQR_TAG_W-1:0] beat_tag;

  mqr_skid #(
      .WIDTH(BEAT_W)
  ) u_input (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (1'b0),
      .s_valid(s_td_valid),
      .s_ready(input_ready),
      .s_data ({s_td_lane, s_td_data, s_td_first, s_td_last, s_td_eos, s_td_tag}),
      .m_valid(beat_valid),
      .m_ready(beat_ready),
      .m_data ({beat_lane, beat_data, beat_first, beat_last, beat_eos, beat_tag})
  );

  // gate with the reset, because the empty skid is ready from the second
  // cycle of reset
  assign s_td_ready = rst_n && input_ready;

  // beat decode
  wire [`MQR_CARRIER_W-1:0] beat_carrier = `MQR_TAG_CARRIER(beat_tag);
  wire beat_epoch = `MQR_TAG_EPOCH(beat_tag);
  wire [NUM_CARRIERS-1:0] beat_carrier_hot = {{(NUM_CARRIERS - 1) {1'b0}}, 1'b1} << beat_carrier;
  wire carrier_enabled = |(beat_carrier_hot & cfg_input_en);
  wire epoch_current = |(beat_carrier_hot & ~(cfg_epoch ^{NUM_CARRIERS{beat_epoch}}));
  wire beat_wanted = beat_valid && carrier_enabled && epoch_current;
  wire lane_known = ({1'b0, beat_lane} < LANES_CODE);
  wire [LANE_INDEX_W-1:0] beat_slot = beat_lane[LANE_INDEX_W-1:0];
  wire [LANES-1:0] beat_lane_hot = {{(LANES - 1) {1'b0}}, 1'b1} << beat_slot;
  wire [NUM_CARRIERS-1:0] token_moving;

  reg [LANES-1:0] writing_reg;
  reg [LANES-1:0] next_half_reg;
  reg [PTR_W-1:0] write_ptr_reg[0:LANES-1];
  reg [MAG_W-1:0] scan_reg[0:LANES-1];
  reg [LANES-1:0] pending_valid_reg;
  reg [LANES-1:0] pending_bank_reg;
  reg [BANK_ADDR_W-1:0] pending_addr_reg[0:LANES-1];
  reg [SAMPLE_W-1:0] pending_data_reg[0:LANES-1];

  wire beat_token = beat_wanted && beat_eos;
  wire beat_sample = beat_wanted && !beat_eos && lane_known && (beat_first || writing_reg[beat_slot]);
  // the half being written is the one before next_half
  wire beat_half = beat_first ? next_half_reg[beat_slot] : !next_half_reg[beat_slot];
  wire [PTR_W-1:0] beat_ptr = beat_first ? {PTR_W{1'b0}} : write_ptr_reg[beat_slot];
  wire beat_bank = beat_ptr[0];
  wire [BANK_ADDR_W-1:0] beat_bank_addr = {beat_half, beat_ptr[PTR_W-1:1]};

  // bank use by the read in this cycle
  wire read_sample = issue_valid && !issue_eos;
  wire [BANKS-1:0] bank_read;
  wire [BANKS-1:0] pending_write;

  genvar lane;
  genvar bank;
  genvar carrier;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_bank_use
      for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
        assign bank_read[2*lane+bank] = read_sample && (issue_lane == lane[LANE_INDEX_W-1:0]) && (issue_pos[0] == bank);
        assign pending_write[2*lane+bank] = pending_valid_reg[lane] && (pending_bank_reg[lane] == bank) && !bank_read[2*lane+bank];
      end
    end
  endgenerate

  // a sample meeting a busy bank waits in the lane's queue, which must drain this cycle
  wire [LANE_INDEX_W:0] beat_bank_index = {beat_slot, beat_bank};
  wire beat_bank_busy = bank_read[beat_bank_index] || pending_write[beat_bank_index];
  wire pending_drains = !pending_valid_reg[beat_slot] || (|pending_write[{beat_slot, 1'b0}+:2]);
  wire sample_blocked = beat_bank_busy && !pending_drains;
  wire half_blocked = beat_first && !half_free[{beat_slot, beat_half}];
  wire token_blocked = |(beat_carrier_hot & (~token_free | token_moving));

  assign beat_ready = !(beat_sample && (sample_blocked || half_blocked)) && !(beat_token && token_blocked);

  wire sample_take = beat_valid && beat_ready && beat_sample;
  wire sample_direct = sample_take && !beat_bank_busy;
  wire sample_queue = sample_take && beat_bank_busy;

  // magnitude scan
  wire [MAG_W-1:0] mag_re = beat_data[MAG_W-1:0] ^ {MAG_W{beat_data[IQ_W-1]}};
  wire [MAG_W-1:0] mag_im = beat_data[IQ_W+:MAG_W] ^ {MAG_W{beat_data[SAMPLE_W-1]}};
  wire [MAG_W-1:0] scan_old = beat_first ? {MAG_W{1'b0}} : scan_reg[beat_slot];
  wire [MAG_W-1:0] scan_new = scan_old | mag_re | mag_im;

  reg [LENGTH_W-1:0] scan_length;
  integer bit_index;
  always @(*) begin
    scan_length = {LENGTH_W{1'b0}};
    for (bit_index = 0; bit_index < MAG_W; bit_index = bit_index + 1) begin
      if (scan_new[bit_index]) begin
        scan_length = bit_index[LENGTH_W-1:0] + 1'b1;
      end
    end
  end

  // lane write state
  integer i;
  always @(posedge clk) begin
    if (!rst_n) begin
      writing_reg       <= {LANES{1'b0}};
      next_half_reg     <= {LANES{1'b0}};
      pending_valid_reg <= {LANES{1'b0}};
    end else begin
      for (i = 0; i < LANES; i = i + 1) begin
        if (!cfg_input_en[i/NUM_ANTENNAS]) begin
          writing_reg[i]       <= 1'b0;
          pending_valid_reg[i] <= 1'b0;
        end else begin
          if (sample_take && beat_lane_hot[i]) begin
            writing_reg[i] <= !beat_last;
            if (beat_first) begin
              next_half_reg[i] <= !next_half_reg[i];
            end
          end
          if (sample_queue && beat_lane_hot[i]) begin
            pending_valid_reg[i] <= 1'b1;
          end else if (|pending_write[2*i+:2]) begin
            pending_valid_reg[i] <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < LANES; i = i + 1) begin
      if (sample_take && beat_lane_hot[i]) begin
        write_ptr_reg[i] <= beat_ptr + 1'b1;
        scan_reg[i]      <= scan_new;
      end
      if (sample_queue && beat_lane_hot[i]) begin
        pending_bank_reg[i] <= beat_bank;
        pending_addr_reg[i] <= beat_bank_addr;
        pending_data_reg[i] <= beat_data;
      end
    end
  end

  // occupancy term of the symbol being written
  wire [LANES*SPARSE_W-1:0] lane_sparse;

  mqr_fft_occupancy #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_occupancy (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_tdd     (cfg_tdd),
      .ctx_table   (ctx_table),
      .ctx_rb_count(ctx_rb_count),
      .start_valid (sample_take && beat_first),
      .start_lane  (beat_slot),
      .start_tag   (beat_tag),
      .lane_sparse (lane_sparse)
  );

  // power of the symbol being written
  reg                            square_valid_reg;
  reg         [LANE_INDEX_W-1:0] square_lane_reg;
  reg         [    SQUARE_W-1:0] square_re_reg;
  reg         [    SQUARE_W-1:0] square_im_reg;
  reg         [     POWER_W-1:0] power_reg                          [0:LANES-1];
  reg         [     POWER_W-1:0] total_reg;

  wire signed [        IQ_W-1:0] beat_re = beat_data[IQ_W-1:0];
  wire signed [        IQ_W-1:0] beat_im = beat_data[IQ_W+:IQ_W];
  wire signed [      2*IQ_W-1:0] beat_re_square = beat_re * beat_re;
  wire signed [      2*IQ_W-1:0] beat_im_square = beat_im * beat_im;

  always @(posedge clk) begin
    if (!rst_n) begin
      square_valid_reg <= 1'b0;
    end else begin
      square_valid_reg <= sample_take;
    end
  end

  always @(posedge clk) begin
    square_lane_reg <= beat_slot;
    square_re_reg   <= beat_re_square[SQUARE_W-1:0];
    square_im_reg   <= beat_im_square[SQUARE_W-1:0];
  end

  // the lane's sum is selected a cycle ahead, with the sum being written
  // forwarded, because the lane select ahead of the adder set the critical
  // path of the build
  reg [POWER_W-1:0] power_old_reg;
  wire [POWER_W-1:0] power_sum = power_old_reg + {{(POWER_W - SQUARE_W) {1'b0}}, square_re_reg} +
      {{(POWER_W - SQUARE_W) {1'b0}}, square_im_reg};
  wire power_forward = square_valid_reg && (square_lane_reg == beat_slot);

  always @(posedge clk) begin
    if (beat_first) begin
      power_old_reg <= {POWER_W{1'b0}};
    end else if (power_forward) begin
      power_old_reg <= power_sum;
    end else begin
      power_old_reg <= power_reg[beat_slot];
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < LANES; i = i + 1) begin
      if (square_valid_reg && (square_lane_reg == i[LANE_INDEX_W-1:0])) begin
        power_reg[i] <= power_sum;
      end
    end
    total_reg <= power_sum;
  end

  // completion events wait until the last sample's power is summed
  reg                    event_done_reg   [0:1];
  reg                    event_token_reg  [0:1];
  reg [LANE_INDEX_W-1:0] event_lane_reg   [0:1];
  reg                    event_half_reg   [0:1];
  reg [  `MQR_TAG_W-1:0] event_tag_reg    [0:1];
  reg [    LENGTH_W-1:0] event_length_reg [0:1];
  reg [    SPARSE_W-1:0] event_sparse_reg;
  reg [       LEVEL_W:0] event_target_reg;
  reg [     SHIFT_W-1:0] event_cap_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      event_done_reg[0]  <= 1'b0;
      event_done_reg[1]  <= 1'b0;
      event_token_reg[0] <= 1'b0;
      event_token_reg[1] <= 1'b0;
    end else begin
      event_done_reg[0]  <= sample_take && beat_last && !beat_first;
      event_done_reg[1]  <= event_done_reg[0];
      event_token_reg[0] <= beat_valid && beat_ready && beat_token;
      event_token_reg[1] <= event_token_reg[0];
    end
  end

  // size target less the occupancy term, a cycle ahead of the shift
  wire [`MQR_NSIZE_W-1:0] event_nsize = `MQR_TAG_NSIZE(event_tag_reg[0]);
  reg [LEVEL_W:0] level_target;
  always @(*) begin
    case (event_nsize)
      `MQR_NSIZE_128:  level_target = TARGET_128;
      `MQR_NSIZE_256:  level_target = TARGET_256;
      `MQR_NSIZE_512:  level_target = TARGET_512;
      `MQR_NSIZE_1024: level_target = TARGET_1024;
      default:         level_target = TARGET_2048;
    endcase
  end

  // largest shift, which holds the exponent at its floor for a symbol of
  // near-zero samples
  wire [LEVEL_W:0] level_cap = (level_target - 7'd6) >> 1;

  always @(posedge clk) begin
    event_lane_reg[0]   <= beat_slot;
    event_half_reg[0]   <= beat_half;
    event_tag_reg[0]    <= beat_tag;
    event_length_reg[0] <= scan_length;
    event_sparse_reg    <= lane_sparse[beat_slot*SPARSE_W+:SPARSE_W];
    event_lane_reg[1]   <= event_lane_reg[0];
    event_half_reg[1]   <= event_half_reg[0];
    event_tag_reg[1]    <= event_tag_reg[0];
    event_length_reg[1] <= event_length_reg[0];
    event_target_reg    <= level_target - {{(LEVEL_W + 1 - SPARSE_W) {1'b0}}, event_sparse_reg};
    event_cap_reg       <= level_cap[SHIFT_W-1:0];
  end

  // power level: bit length of the sum
  reg [LEVEL_W-1:0] power_level;
  integer level_index;
  always @(*) begin
    power_level = {LEVEL_W{1'b0}};
    for (level_index = 0; level_index < POWER_W; level_index = level_index + 1) begin
      if (total_reg[level_index]) begin
        power_level = level_index[LEVEL_W-1:0] + 1'b1;
      end
    end
  end

  // shift from the power, held where the largest sample fills the pipeline word
  wire [LEVEL_W:0] level_margin = event_target_reg - {1'b0, power_level};
  wire [SHIFT_W-1:0] power_shift = level_margin[LEVEL_W] ? {SHIFT_W{1'b0}} : level_margin[SHIFT_W:1];
  wire [SHIFT_W-1:0] peak_shift = WORD_TOP - {{(SHIFT_W - LENGTH_W) {1'b0}}, event_length_reg[1]};
  wire [SHIFT_W-1:0] fit_shift = (power_shift < peak_shift) ? power_shift : peak_shift;
  wire [SHIFT_W-1:0] symbol_shift = (fit_shift < event_cap_reg) ? fit_shift : event_cap_reg;

  reg done_valid_reg;
  reg [LANE_INDEX_W-1:0] done_lane_reg;
  reg done_half_reg;
  reg [`MQR_TAG_W-1:0] done_tag_reg;
  reg [SHIFT_W-1:0] done_shift_reg;
  reg token_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg  <= 1'b0;
      token_valid_reg <= 1'b0;
    end else begin
      done_valid_reg  <= event_done_reg[1];
      token_valid_reg <= event_token_reg[1];
    end
  end

  always @(posedge clk) begin
    done_lane_reg  <= event_lane_reg[1];
    done_half_reg  <= event_half_reg[1];
    done_tag_reg   <= event_tag_reg[1];
    done_shift_reg <= symbol_shift;
  end

  assign done_valid  = done_valid_reg;
  assign done_lane   = done_lane_reg;
  assign done_half   = done_half_reg;
  assign done_tag    = done_tag_reg;
  assign done_shift  = done_shift_reg;
  assign token_valid = token_valid_reg;
  assign token_tag   = done_tag_reg;

  // events on their way to the scheduler keep their lane and carrier busy
  wire [LANES-1:0] event_lanes;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_event_lane
      localparam [LANE_INDEX_W-1:0] CODE = lane;
      localparam integer CARRIER = lane / NUM_ANTENNAS;
      localparam integer ANTENNA = lane % NUM_ANTENNAS;
      wire done_here = (event_done_reg[0] && (event_lane_reg[0] == CODE)) || (event_done_reg[1] && (event_lane_reg[1] == CODE));
      wire token_here = (ANTENNA == 0) && token_moving[CARRIER];
      assign event_lanes[lane] = done_here || token_here;
    end

    for (carrier = 0; carrier < NUM_CARRIERS; carrier = carrier + 1) begin : g_event_token
      localparam [`MQR_CARRIER_W-1:0] CODE = carrier;
      wire token_first = event_token_reg[0] && (`MQR_TAG_CARRIER(event_tag_reg[0]) == CODE);
      wire token_second = event_token_reg[1] && (`MQR_TAG_CARRIER(event_tag_reg[1]) == CODE);
      assign token_moving[carrier] = token_first || token_second;
    end
  endgenerate

  assign lane_writing = writing_reg | pending_valid_reg | event_lanes;

  // banks
  wire [BANKS*SAMPLE_W-1:0] bank_rdata;
  wire [BANK_ADDR_W-1:0] issue_bank_addr = {issue_half, issue_pos[PTR_W-1:1]};

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
        wire direct_here = sample_direct && beat_lane_hot[lane] && (beat_bank == bank);
        wire pending_here = pending_write[2*lane+bank];
        wire read_here = bank_read[2*lane+bank];
        wire write_here = direct_here || pending_here;
        wire [BANK_ADDR_W-1:0] bank_addr = pending_here ? pending_addr_reg[lane] : direct_here ? beat_bank_addr : issue_bank_addr;
        wire [SAMPLE_W-1:0] bank_wdata = pending_here ? pending_data_reg[lane] : beat_data;

        mqr_ram_sp #(
            .DEPTH(BANK_DEPTH),
            .WIDTH(SAMPLE_W)
        ) u_ram (
            .clk  (clk),
            .en   (write_here || read_here),
            .we   (write_here),
            .addr (bank_addr),
            .wdata(bank_wdata),
            .rdata(bank_rdata[(2*lane+bank)*SAMPLE_W+:SAMPLE_W])
        );
      end
    end
  endgenerate

  // read select
  reg                         select_valid_reg;
  reg        [    SIDE_W-1:0] select_side_reg;
  reg        [   SHIFT_W-1:0] select_shift_reg;
  reg        [LANE_INDEX_W:0] select_bank_reg;
  reg                         word_valid_reg;
  reg        [    SIDE_W-1:0] word_side_reg;
  reg        [   SHIFT_W-1:0] word_shift_reg;
  reg        [  SAMPLE_W-1:0] word_reg;
  reg                         pipe_valid_reg;
  reg        [    SIDE_W-1:0] pipe_side_reg;
  reg signed [    DATA_W-1:0] pipe_re_reg;
  reg signed [    DATA_W-1:0] pipe_im_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      select_valid_reg <= 1'b0;
      word_valid_reg   <= 1'b0;
      pipe_valid_reg   <= 1'b0;
    end else begin
      select_valid_reg <= issue_valid;
      word_valid_reg   <= select_valid_reg;
      pipe_valid_reg   <= word_valid_reg;
    end
  end

  // normalization shift
  wire signed [  IQ_W-1:0] word_re = word_reg[IQ_W-1:0];
  wire signed [  IQ_W-1:0] word_im = word_reg[IQ_W+:IQ_W];
  wire signed [DATA_W-1:0] word_re_wide = {{(DATA_W - IQ_W - 1) {word_re[IQ_W-1]}}, word_re, 1'b0};
  wire signed [DATA_W-1:0] word_im_wide = {{(DATA_W - IQ_W - 1) {word_im[IQ_W-1]}}, word_im, 1'b0};

  always @(posedge clk) begin
    select_side_reg  <= {issue_eos, issue_pos, issue_nsize};
    select_shift_reg <= issue_shift;
    select_bank_reg  <= {issue_lane, issue_pos[0]};
    word_side_reg    <= select_side_reg;
    word_shift_reg   <= select_shift_reg;
    word_reg         <= bank_rdata[select_bank_reg*SAMPLE_W+:SAMPLE_W];
    pipe_side_reg    <= word_side_reg;
    pipe_re_reg      <= word_re_wide <<< word_shift_reg;
    pipe_im_reg      <= word_im_wide <<< word_shift_reg;
  end

  assign pipe_valid = pipe_valid_reg;
  assign {pipe_eos, pipe_pos, pipe_nsize} = pipe_side_reg;
  assign pipe_re = pipe_re_reg;
  assign pipe_im = pipe_im_reg;

endmodule
