`include "mqr_defs.vh"

module mqr_fft_sched #(
    parameter integer NUM_CARRIERS = 2,
    parameter integer NUM_ANTENNAS = 4
) (
    input wire clk,
    input wire rst_n,

    input wire [NUM_CARRIERS-1:0] cfg_input_en,
    input wire [NUM_CARRIERS-1:0] cfg_epoch,

    input wire done_valid,
    input wire [$clog2(NUM_CARRIERS*NUM_ANTENNAS)-1:0] done_lane,
    input wire done_half,
    input wire [`MQR_TAG_W-1:0] done_tag,
    input wire [`MQR_FFT_SHIFT_W-1:0] done_shift,

    input wire token_valid,
    input wire [`MQR_TAG_W-1:0] token_tag,

    output wire [2*NUM_CARRIERS*NUM_ANTENNAS-1:0] half_free,
    output wire [NUM_CARRIERS-1:0] token_free,

    input  wire [NUM_CARRIERS*NUM_ANTENNAS-1:0] rb_slot_free,
    output wire [NUM_CARRIERS*NUM_ANTENNAS-1:0] fft_slot_take,

    output wire issue_valid,
    output wire issue_eos,
    output wire [$clog2(NUM_CARRIERS*NUM_ANTENNAS)-1:0] issue_lane,
    output wire issue_half,
    output wire [`MQR_BIN_IDX_W-1:0] issue_pos,
    output wire [`MQR_NSIZE_W-1:0] issue_nsize,
    output wire [`MQR_FFT_SHIFT_W-1:0] issue_shift,

    output wire start_valid,
    output wire [`MQR_TAG_W-1:0] start_tag,

    output wire [NUM_CARRIERS-1:0] carrier_held
);

  localparam integer LANES = NUM_CARRIERS * NUM_ANTENNAS;
  localparam integer SYMBOLS = 2 * LANES;
  localparam integer ENTRIES = SYMBOLS + NUM_CARRIERS;
  localparam integer LANE_INDEX_W = $clog2(LANES);
  localparam integer SYMBOL_W = LANE_INDEX_W + 1;
  localparam integer ENTRY_W = $clog2(ENTRIES);
  localparam [ENTRY_W-1:0] SYMBOLS_CODE = SYMBOLS[ENTRY_W-1:0];
  localparam integer SIZE_W = 12;
  localparam integer WAIT_W = 13;
  localparam integer EXP_BIAS = 15;
  localparam [`MQR_TAG_W-1:0] EXP_MASK = {{(`MQR_TAG_W - `MQR_EXP_W) {1'b0}}, {`MQR_EXP_W{1'b1}}} << `MQR_TAG_EXP_LSB;

  reg  [         ENTRIES-1:0] entry_valid_reg;
  reg  [      `MQR_TAG_W-1:0] entry_tag_reg   [0:ENTRIES-1];
  reg  [`MQR_FFT_SHIFT_W-1:0] entry_shift_reg [0:SYMBOLS-1];
  reg  [         ENTRIES-1:0] older_reg       [0:ENTRIES-1];

  // entry carrier and freshness
  wire [         ENTRIES-1:0] entry_fresh;
  wire [         ENTRIES-1:0] entry_eligible;

  genvar entry;
  genvar other;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_fresh
      localparam integer CARRIER = (entry < SYMBOLS) ? entry / (2 * NUM_ANTENNAS) : entry - SYMBOLS;
      wire epoch = entry_tag_reg[entry][`MQR_TAG_EPOCH_LSB];

      assign entry_fresh[entry] = cfg_input_en[CARRIER] && (epoch == cfg_epoch[CARRIER]);
    end

    for (entry = 0; entry < SYMBOLS; entry = entry + 1) begin : g_symbol
      localparam integer LANE = entry / 2;
      localparam integer CARRIER = entry / (2 * NUM_ANTENNAS);
      localparam integer SIBLING = entry ^ 1;
      localparam integer TOKEN = SYMBOLS + CARRIER;

      wire head = entry_valid_reg[entry] && !(entry_valid_reg[SIBLING] && older_reg[SIBLING][entry]);
      wire behind_token = entry_valid_reg[TOKEN] && older_reg[TOKEN][entry];

      assign entry_eligible[entry] = head && entry_fresh[entry] && rb_slot_free[LANE] && !behind_token;
    end

    for (entry = SYMBOLS; entry < ENTRIES; entry = entry + 1) begin : g_token
      localparam integer CARRIER = entry - SYMBOLS;
      localparam integer FIRST = 2 * NUM_ANTENNAS * CARRIER;

      wire [2*NUM_ANTENNAS-1:0] ahead;
      for (other = 0; other < 2 * NUM_ANTENNAS; other = other + 1) begin : g_ahead
        assign ahead[other] = entry_valid_reg[FIRST+other] && older_reg[FIRST+other][entry];
      end

      assign entry_eligible[entry] = entry_valid_reg[entry] && entry_fresh[entry] && !(|ahead);
    end
  endgenerate

  // oldest eligible entry
  wire [ENTRIES-1:0] oldest;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_oldest
      wire [ENTRIES-1:0] beaten;
      for (other = 0; other < ENTRIES; other = other + 1) begin : g_beaten
        if (other == entry) begin : g_self
          assign beaten[other] = 1'b0;
        end else begin : g_pair
          assign beaten[other] = entry_eligible[other] && older_reg[other][entry];
        end
      end
      assign oldest[entry] = entry_eligible[entry] && !(|beaten);
    end
  endgenerate

  // one-hot select of the oldest entry's fields
  reg [ENTRY_W-1:0] oldest_index;
  reg [`MQR_TAG_W-1:0] oldest_tag;
  reg [`MQR_FFT_SHIFT_W-1:0] oldest_shift;
  integer k;
  always @(*) begin
    oldest_index = {ENTRY_W{1'b0}};
    oldest_tag   = {`MQR_TAG_W{1'b0}};
    oldest_shift = {`MQR_FFT_SHIFT_W{1'b0}};
    for (k = 0; k < ENTRIES; k = k + 1) begin
      oldest_index = oldest_index | ({ENTRY_W{oldest[k]}} & k[ENTRY_W-1:0]);
      oldest_tag   = oldest_tag | ({`MQR_TAG_W{oldest[k]}} & entry_tag_reg[k]);
    end
    for (k = 0; k < SYMBOLS; k = k + 1) begin
      oldest_shift = oldest_shift | ({`MQR_FFT_SHIFT_W{oldest[k]}} & entry_shift_reg[k]);
    end
  end

  // candidate register
  reg cand_valid_reg;
  reg [ENTRIES-1:0] cand_onehot_reg;
  reg cand_token_reg;
  reg [LANE_INDEX_W-1:0] cand_lane_reg;
  reg cand_half_reg;
  reg [`MQR_NSIZE_W-1:0] cand_nsize_reg;
  reg [SIZE_W-1:0] cand_size_reg;
  reg [`MQR_FFT_SHIFT_W-1:0] cand_shift_reg;
  reg [`MQR_TAG_W-1:0] cand_tag_reg;

  // a token takes the size of the item started before it, so that it
  // trails that item through the delay lines instead of draining them
  reg [`MQR_NSIZE_W-1:0] last_nsize_reg;

  wire oldest_token = (oldest_index >= SYMBOLS_CODE);
  wire [`MQR_NSIZE_W-1:0] oldest_nsize = oldest_token ? last_nsize_reg : `MQR_TAG_NSIZE(oldest_tag);
  wire [SYMBOL_W-1:0] oldest_symbol = oldest_token ? {SYMBOL_W{1'b0}} : oldest_index[SYMBOL_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      cand_valid_reg  <= 1'b0;
      cand_onehot_reg <= {ENTRIES{1'b0}};
    end else begin
      cand_valid_reg  <= |oldest;
      cand_onehot_reg <= oldest;
    end
  end

  always @(posedge clk) begin
    cand_token_reg <= oldest_token;
    cand_lane_reg  <= oldest_symbol[SYMBOL_W-1:1];
    cand_half_reg  <= oldest_symbol[0];
    cand_nsize_reg <= oldest_nsize;
    cand_size_reg  <= {{(SIZE_W - 8) {1'b0}}, 8'd128} << oldest_nsize;
    cand_shift_reg <= oldest_shift;
    cand_tag_reg   <= oldest_tag;
  end

  // start rule: the input is free and the output of the last item ends in time
  reg [WAIT_W-1:0] input_wait_reg;
  reg [WAIT_W-1:0] output_wait_reg;
  reg commit_prev_reg;

  wire still_eligible = |(cand_onehot_reg & entry_eligible);
  wire size_ok = (input_wait_reg == {WAIT_W{1'b0}}) && (output_wait_reg < {1'b0, cand_size_reg});
  wire commit = cand_valid_reg && still_eligible && size_ok && !commit_prev_reg;

  // waits after the committed item
  wire [WAIT_W-1:0] commit_input_wait = cand_token_reg ? {WAIT_W{1'b0}} : {1'b0, cand_size_reg} - 1'b1;
  wire [WAIT_W-1:0] commit_output_wait = cand_token_reg ? {1'b0, cand_size_reg} - 1'b1 :
      {cand_size_reg, 1'b0} - {{(WAIT_W - 2) {1'b0}}, 2'd2};

  always @(posedge clk) begin
    if (!rst_n) begin
      input_wait_reg  <= {WAIT_W{1'b0}};
      output_wait_reg <= {WAIT_W{1'b0}};
      commit_prev_reg <= 1'b0;
      last_nsize_reg  <= `MQR_NSIZE_128;
    end else begin
      commit_prev_reg <= commit;
      if (commit) begin
        input_wait_reg  <= commit_input_wait;
        output_wait_reg <= commit_output_wait;
        last_nsize_reg  <= cand_nsize_reg;
      end else begin
        if (input_wait_reg != {WAIT_W{1'b0}}) begin
          input_wait_reg <= input_wait_reg - 1'b1;
        end
        if (output_wait_reg != {WAIT_W{1'b0}}) begin
          output_wait_reg <= output_wait_reg - 1'b1;
        end
      end
    end
  end

  // entries
  wire [SYMBOL_W-1:0] done_symbol = {done_lane, done_half};
  wire [ENTRY_W-1:0] done_entry = {{(ENTRY_W - SYMBOL_W) {1'b0}}, done_symbol};
  wire [`MQR_CARRIER_W-1:0] token_carrier = `MQR_TAG_CARRIER(token_tag);
  wire [ENTRY_W-1:0] token_entry = SYMBOLS[ENTRY_W-1:0] + {{(ENTRY_W - `MQR_CARRIER_W) {1'b0}}, token_carrier};
  wire [ENTRIES-1:0] arrive;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_arrive
      localparam [ENTRY_W-1:0] CODE = entry;
      assign arrive[entry] = (done_valid && (done_entry == CODE)) || (token_valid && (token_entry == CODE));
    end
  endgenerate

  wire [ENTRIES-1:0] leave = (commit ? cand_onehot_reg : {ENTRIES{1'b0}}) | (entry_valid_reg & ~entry_fresh);

  integer i;
  always @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_reg <= {ENTRIES{1'b0}};
    end else begin
      entry_valid_reg <= (entry_valid_reg & ~leave) | arrive;
    end
  end

  // an arriving entry is younger than every valid one
  always @(posedge clk) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (!rst_n || arrive[i]) begin
        older_reg[i] <= {ENTRIES{1'b0}};
      end else begin
        older_reg[i] <= older_reg[i] | (arrive & {ENTRIES{entry_valid_reg[i]}});
      end
    end
  end

  always @(posedge clk) begin
    if (done_valid) begin
      entry_tag_reg[done_entry] <= done_tag;
      entry_shift_reg[done_symbol] <= done_shift;
    end
    if (token_valid) begin
      entry_tag_reg[token_entry] <= token_tag;
    end
  end

  // read-out
  reg read_valid_reg;
  reg read_eos_reg;
  reg [LANE_INDEX_W-1:0] read_lane_reg;
  reg read_half_reg;
  reg [`MQR_BIN_IDX_W-1:0] read_pos_reg;
  reg [`MQR_BIN_IDX_W-1:0] read_end_reg;
  reg [`MQR_NSIZE_W-1:0] read_nsize_reg;
  reg [`MQR_FFT_SHIFT_W-1:0] read_shift_reg;
  reg [LANES-1:0] take_reg;
  reg start_valid_reg;
  reg [`MQR_TAG_W-1:0] start_tag_reg;

  wire read_done = read_valid_reg && (read_pos_reg == read_end_reg);
  // exponent floor(log2(N) / 2) + 4 - shift, cleared for a token
  wire [`MQR_EXP_W-1:0] start_halvings = ({{(`MQR_EXP_W - `MQR_NSIZE_W) {1'b0}}, cand_nsize_reg} + EXP_BIAS[`MQR_EXP_W-1:0]) >> 1;
  wire [`MQR_EXP_W-1:0] start_exp = start_halvings - {{(`MQR_EXP_W - `MQR_FFT_SHIFT_W) {1'b0}}, cand_shift_reg};
  wire [`MQR_TAG_W-1:0] start_exp_field = cand_token_reg ? {`MQR_TAG_W{1'b0}} : ({{(`MQR_TAG_W - `MQR_EXP_W) {1'b0}}, start_exp} << `MQR_TAG_EXP_LSB);

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg  <= 1'b0;
      take_reg        <= {LANES{1'b0}};
      start_valid_reg <= 1'b0;
    end else begin
      if (commit) begin
        read_valid_reg <= 1'b1;
      end else if (read_done) begin
        read_valid_reg <= 1'b0;
      end
      take_reg        <= (commit && !cand_token_reg) ? ({{(LANES - 1) {1'b0}}, 1'b1} << cand_lane_reg) : {LANES{1'b0}};
      start_valid_reg <= commit;
    end
  end

  // the fields of a read load whenever no read holds them, which every
  // commit finds true, so that commit, late from rb_slot_free, does not
  // enable some fifty registers
  wire read_free = !read_valid_reg || read_done;

  always @(posedge clk) begin
    if (read_free) begin
      read_eos_reg <= cand_token_reg;
      read_lane_reg <= cand_lane_reg;
      read_half_reg <= cand_half_reg;
      read_end_reg <= cand_token_reg ? {`MQR_BIN_IDX_W{1'b0}} : cand_size_reg[`MQR_BIN_IDX_W-1:0] - 1'b1;
      read_nsize_reg <= cand_nsize_reg;
      read_shift_reg <= cand_shift_reg;
      start_tag_reg <= (cand_tag_reg & ~EXP_MASK) | start_exp_field;
    end
    if (commit) begin
      read_pos_reg <= {`MQR_BIN_IDX_W{1'b0}};
    end else if (read_valid_reg) begin
      read_pos_reg <= read_pos_reg + 1'b1;
    end
  end

  assign issue_valid   = read_valid_reg;
  assign issue_eos     = read_eos_reg;
  assign issue_lane    = read_lane_reg;
  assign issue_half    = read_half_reg;
  assign issue_pos     = read_pos_reg;
  assign issue_nsize   = read_nsize_reg;
  assign issue_shift   = read_shift_reg;
  assign fft_slot_take = take_reg;
  assign start_valid   = start_valid_reg;
  assign start_tag     = start_tag_reg;

  // free halves and token entries, counting events not yet in the entries
  wire [`MQR_CARRIER_W-1:0] done_carrier = `MQR_TAG_CARRIER(done_tag);
  wire [`MQR_CARRIER_W-1:0] read_carrier = `MQR_TAG_CARRIER(start_tag_reg);

  generate
    for (entry = 0; entry < SYMBOLS; entry = entry + 1) begin : g_half_free
      localparam [SYMBOL_W-1:0] CODE = entry;
      wire reading = read_valid_reg && !read_eos_reg && ({read_lane_reg, read_half_reg} == CODE);
      wire arriving = done_valid && (done_symbol == CODE);
      assign half_free[entry] = !entry_valid_reg[entry] && !reading && !arriving;
    end

    for (entry = 0; entry < NUM_CARRIERS; entry = entry + 1) begin : g_token_free
      localparam [`MQR_CARRIER_W-1:0] CODE = entry;
      wire arriving = token_valid && (token_carrier == CODE);
      assign token_free[entry] = !entry_valid_reg[SYMBOLS+entry] && !arriving;
    end

    for (entry = 0; entry < NUM_CARRIERS; entry = entry + 1) begin : g_held
      localparam integer FIRST = 2 * NUM_ANTENNAS * entry;
      localparam [`MQR_CARRIER_W-1:0] CODE = entry;
      wire reading = read_valid_reg && (read_carrier == CODE);
      wire arriving = (done_valid && (done_carrier == CODE)) || (token_valid && (token_carrier == CODE));
      assign carrier_held[entry] = (|entry_valid_reg[FIRST+:2*NUM_ANTENNAS]) || entry_valid_reg[SYMBOLS+entry] || reading || arriving;
    end
  endgenerate

endmodule
