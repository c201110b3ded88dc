`include "mqr_defs.vh"

module mqr_dm_dim (
    input  wire                         clk,
    input  wire signed [ `MQR_EQ_W-1:0] x,
    input  wire        [`MQR_MOD_W-1:0] mod,
    output wire        [      4*25-1:0] delta
);

  localparam integer Y_W = 19;
  localparam integer Y_SHIFT = `MQR_EQ_FRAC + 4;
  localparam integer D_W = 24;
  localparam integer DELTA_W = 25;
  localparam integer LEVELS = 8;
  localparam integer SETS = 8;
  localparam [D_W-1:0] D_MAX = {1'b0, {(D_W - 1) {1'b1}}};

  // gray bit c(j) of magnitude 2*index+1 with q bits per dimension
  function automatic magnitude_bit;
    input integer q;
    input integer index;
    input integer j;
    integer code;
    integer bit_pos;
    integer magnitude;
    integer result;
    begin
      result = 0;
      for (code = 0; code < (1 << (q - 1)); code = code + 1) begin
        magnitude = 1;
        for (bit_pos = q - 1; bit_pos >= 1; bit_pos = bit_pos - 1) begin
          if (((code >> (bit_pos - 1)) % 2) != 0) begin
            magnitude = (1 << (q - bit_pos)) + magnitude;
          end else begin
            magnitude = (1 << (q - bit_pos)) - magnitude;
          end
        end
        if (magnitude == 2 * index + 1) begin
          result = (code >> (j - 1)) % 2;
        end
      end
      magnitude_bit = (result != 0);
    end
  endfunction

  // entry (q-2)*32 + index*4 + j
  function automatic [95:0] gray_table;
    input integer unused;
    integer q;
    integer index;
    integer j;
    begin
      gray_table = 96'd0;
      for (q = 2; q <= 4; q = q + 1) begin
        for (index = 0; index < (1 << (q - 1)); index = index + 1) begin
          for (j = 1; j < q; j = j + 1) begin
            gray_table[(q-2)*32+index*4+j] = magnitude_bit(q, index, j);
          end
        end
      end
    end
  endfunction

  localparam [95:0] GRAY_TABLE = gray_table(0);

  // stage 0: input register, with the grid gain chosen ahead of it and
  // split at bit 9 so that each multiply of stage 1 is short
  reg signed [ `MQR_EQ_W-1:0] x_reg;
  reg        [`MQR_MOD_W-1:0] mod_s0_reg;
  reg        [          16:0] gain;
  reg        [           7:0] gain_high_reg;
  reg        [           8:0] gain_low_reg;

  always @(*) begin
    case (mod)
      `MQR_MOD_QPSK:  gain = 17'd5793;
      `MQR_MOD_16QAM: gain = 17'd12953;
      `MQR_MOD_64QAM: gain = 17'd26546;
      default:        gain = 17'd53406;
    endcase
  end

  always @(posedge clk) begin
    x_reg         <= x;
    mod_s0_reg    <= mod;
    gain_high_reg <= gain[16:9];
    gain_low_reg  <= gain[8:0];
  end

  // stage 1: partial products of the grid gain
  reg signed [          24:0] part_high_reg;
  reg signed [          25:0] part_low_reg;
  reg        [`MQR_MOD_W-1:0] mod_s1_reg;

  always @(posedge clk) begin
    part_high_reg <= x_reg * $signed({1'b0, gain_high_reg});
    part_low_reg  <= x_reg * $signed({1'b0, gain_low_reg});
    mod_s1_reg    <= mod_s0_reg;
  end

  // stage 2: join and round to 8 fraction bits; the product fits 32 bits,
  // because |x| <= 2^15 and the gain is below 2^16
  reg signed [       Y_W-1:0] y_reg;
  reg        [`MQR_MOD_W-1:0] mod_s2_reg;
  wire signed [31:0] product_rounded = ({{7{part_high_reg[24]}}, part_high_reg} <<< 9) +
      {{6{part_low_reg[25]}}, part_low_reg} + (32'sd1 <<< (Y_SHIFT - 1));

  always @(posedge clk) begin
    y_reg      <= product_rounded[Y_SHIFT+:Y_W];
    mod_s2_reg <= mod_s1_reg;
  end

  // stage 3: 2*m*y for each odd magnitude m
  reg signed [       D_W-1:0] twice_my_reg [0:LEVELS-1];
  reg signed [       D_W-1:0] twice_my     [0:LEVELS-1];
  reg        [`MQR_MOD_W-1:0] mod_s3_reg;
  wire signed [D_W-1:0] y_ext = {{(D_W - Y_W) {y_reg[Y_W-1]}}, y_reg};
  integer level;

  reg signed [D_W+7:0] twice_my_full;

  always @(*) begin
    for (level = 0; level < LEVELS; level = level + 1) begin
      twice_my_full = y_ext * $signed({1'b0, level[2:0], 1'b1, 1'b0});
      twice_my[level] = twice_my_full[D_W-1:0];
    end
  end

  always @(posedge clk) begin
    for (level = 0; level < LEVELS; level = level + 1) begin
      twice_my_reg[level] <= twice_my[level];
    end
    mod_s3_reg <= mod_s2_reg;
  end

  // stage 4: level metrics for both signs
  reg signed [       D_W-1:0] metric_pos_reg[0:LEVELS-1];
  reg signed [       D_W-1:0] metric_neg_reg[0:LEVELS-1];
  reg        [`MQR_MOD_W-1:0] mod_s4_reg;

  function automatic signed [D_W-1:0] square;
    input integer index;
    integer value;
    begin
      value  = (2 * index + 1) * (2 * index + 1) * 256;
      square = value[D_W-1:0];
    end
  endfunction

  always @(posedge clk) begin
    for (level = 0; level < LEVELS; level = level + 1) begin
      metric_pos_reg[level] <= square(level) - twice_my_reg[level];
      metric_neg_reg[level] <= square(level) + twice_my_reg[level];
    end
    mod_s4_reg <= mod_s3_reg;
  end

  // stage 5: candidate sets, set 2*bit+value, unused levels masked
  reg signed [D_W-1:0] candidate_reg[0:SETS*LEVELS-1];
  reg signed [D_W-1:0] candidate    [0:SETS*LEVELS-1];
  reg signed [D_W-1:0] masked_pos   [0:LEVELS-1];
  reg signed [D_W-1:0] masked_neg   [0:LEVELS-1];
  reg signed [D_W-1:0] either_sign  [0:LEVELS-1];
  reg        [    3:0] level_count;
  reg                  gray;
  integer bit_index;

  always @(*) begin
    level_count = 4'd1 << mod_s4_reg;
    for (level = 0; level < LEVELS; level = level + 1) begin
      masked_pos[level] = (level < level_count) ? metric_pos_reg[level] : D_MAX;
      masked_neg[level] = (level < level_count) ? metric_neg_reg[level] : D_MAX;
      either_sign[level] = (masked_pos[level] < masked_neg[level]) ? masked_pos[level] : masked_neg[level];
      candidate[0*LEVELS+level] = masked_pos[level];
      candidate[1*LEVELS+level] = masked_neg[level];
      for (bit_index = 1; bit_index < 4; bit_index = bit_index + 1) begin
        case (mod_s4_reg)
          `MQR_MOD_16QAM: gray = GRAY_TABLE[0*32+level*4+bit_index];
          `MQR_MOD_64QAM: gray = GRAY_TABLE[1*32+level*4+bit_index];
          `MQR_MOD_256QAM: gray = GRAY_TABLE[2*32+level*4+bit_index];
          default: gray = 1'b0;
        endcase
        if (bit_index > mod_s4_reg) begin
          candidate[(2*bit_index)*LEVELS+level]   = D_MAX;
          candidate[(2*bit_index+1)*LEVELS+level] = D_MAX;
        end else if (gray) begin
          candidate[(2*bit_index)*LEVELS+level]   = D_MAX;
          candidate[(2*bit_index+1)*LEVELS+level] = either_sign[level];
        end else begin
          candidate[(2*bit_index)*LEVELS+level]   = either_sign[level];
          candidate[(2*bit_index+1)*LEVELS+level] = D_MAX;
        end
      end
    end
  end

  integer entry;

  always @(posedge clk) begin
    for (entry = 0; entry < SETS * LEVELS; entry = entry + 1) begin
      candidate_reg[entry] <= candidate[entry];
    end
  end

  // stage 6: eight to two per set
  reg signed [D_W-1:0] pair_reg   [0:SETS*2-1];
  reg signed [D_W-1:0] pair       [0:SETS*2-1];
  reg signed [D_W-1:0] first_level[0:SETS*4-1];
  integer set;

  always @(*) begin
    for (set = 0; set < SETS; set = set + 1) begin
      for (level = 0; level < 4; level = level + 1) begin
        first_level[set*4+level] = (candidate_reg[set*LEVELS+2*level] < candidate_reg[set*LEVELS+2*level+1]) ?
            candidate_reg[set*LEVELS+2*level] : candidate_reg[set*LEVELS+2*level+1];
      end
      pair[2*set] = (first_level[set*4] < first_level[set*4+1]) ? first_level[set*4] : first_level[set*4+1];
      pair[2*set+1] = (first_level[set*4+2] < first_level[set*4+3]) ?
          first_level[set*4+2] : first_level[set*4+3];
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < SETS * 2; entry = entry + 1) begin
      pair_reg[entry] <= pair[entry];
    end
  end

  // stage 7: set minimum
  reg signed [D_W-1:0] set_min_reg[0:SETS-1];

  always @(posedge clk) begin
    for (set = 0; set < SETS; set = set + 1) begin
      set_min_reg[set] <= (pair_reg[2*set] < pair_reg[2*set+1]) ? pair_reg[2*set] : pair_reg[2*set+1];
    end
  end

  // stage 8: min over bit 1 minus min over bit 0
  reg signed [DELTA_W-1:0] delta_reg[0:3];

  always @(posedge clk) begin
    for (bit_index = 0; bit_index < 4; bit_index = bit_index + 1) begin
      delta_reg[bit_index] <= {set_min_reg[2*bit_index+1][D_W-1], set_min_reg[2*bit_index+1]} -
          {set_min_reg[2*bit_index][D_W-1], set_min_reg[2*bit_index]};
    end
  end

  genvar out_bit;
  generate
    for (out_bit = 0; out_bit < 4; out_bit = out_bit + 1) begin : g_delta
      assign delta[out_bit*DELTA_W+:DELTA_W] = delta_reg[out_bit];
    end
  endgenerate

endmodule
