`include "mqr_defs.vh"

module mqr_rb_bin_map #(
    parameter integer NUM_CARRIERS = 2
) (
    input wire clk,
    input wire rst_n,

    input wire [NUM_CARRIERS-1:0] cfg_input_en,
    input wire [NUM_CARRIERS-1:0] cfg_epoch,
    input wire [NUM_CARRIERS*`MQR_CELL_ID_W-1:0] cfg_cell_id,
    input wire [NUM_CARRIERS*`MQR_NUM_CTX*`MQR_CTX_FIELD_W-1:0] ctx_table,

    input wire s_bin_valid,
    input wire [2*`MQR_FFT_BIN_W-1:0] s_bin_data,
    input wire [`MQR_BIN_IDX_W-1:0] s_bin_index,
    input wire s_bin_first,
    input wire s_bin_last,
    input wire s_bin_eos,
    input wire [`MQR_TAG_W-1:0] s_bin_tag,

    output reg map_valid_reg,
    output reg map_used_reg,
    output reg map_first_reg,
    output reg map_last_reg,
    output reg map_eos_reg,
    output reg [`MQR_TAG_W-1:0] map_tag_reg,
    output reg [2*`MQR_FFT_BIN_W-1:0] map_data_reg,
    output reg map_bank_reg,
    output reg [`MQR_SC_W-1:0] map_offset_reg,
    output reg [`MQR_BIN_IDX_W-1:0] map_phase_reg,

    output reg crs_hit_reg,
    output reg [`MQR_PORT_W-1:0] crs_port_reg,
    output reg [`MQR_CRS_IDX_W-1:0] crs_idx_reg
);

  localparam integer CTX_W = `MQR_CTX_FIELD_W;
  localparam [13:0] DIV6_MUL = 14'd10923;

  `include "mqr_slot.vh"

  `include "mqr_nrb.vh"

  // cell shifts, registered because the cell id is static while a carrier runs
  reg [NUM_CARRIERS*3-1:0] vshift_reg;

  genvar c;
  generate
    for (c = 0; c < NUM_CARRIERS; c = c + 1) begin : g_cell
      wire [`MQR_CELL_ID_W-1:0] cell_id = cfg_cell_id[c*`MQR_CELL_ID_W+:`MQR_CELL_ID_W];
      wire [`MQR_CELL_ID_W+13:0] cell_div6_product = cell_id * DIV6_MUL;
      wire [1:0] cell_div6_low = cell_div6_product[16+:2];
      wire [2:0] cell_times6_low = {cell_div6_low[0], 2'b00} + {cell_div6_low, 1'b0};

      always @(posedge clk) begin
        vshift_reg[c*3+:3] <= cell_id[2:0] - cell_times6_low;
      end
    end
  endgenerate

  // intake and stale drop
  reg in_valid_reg;
  reg [2*`MQR_FFT_BIN_W-1:0] in_data_reg;
  reg [`MQR_BIN_IDX_W-1:0] in_index_reg;
  reg in_first_reg;
  reg in_last_reg;
  reg in_eos_reg;
  reg [`MQR_TAG_W-1:0] in_tag_reg;

  wire [`MQR_CARRIER_W-1:0] in_carrier = `MQR_TAG_CARRIER(s_bin_tag);
  wire in_epoch = cfg_epoch[carrier_slot(NUM_CARRIERS, in_carrier)];
  wire in_enabled = cfg_input_en[carrier_slot(NUM_CARRIERS, in_carrier)];
  wire in_stale = (`MQR_TAG_EPOCH(s_bin_tag) != in_epoch) || !in_enabled;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_bin_valid && !in_stale;
    end
  end

  always @(posedge clk) begin
    in_data_reg  <= s_bin_data;
    in_index_reg <= s_bin_index;
    in_first_reg <= s_bin_first;
    in_last_reg  <= s_bin_last;
    in_eos_reg   <= s_bin_eos;
    in_tag_reg   <= s_bin_tag;
  end

  // subcarrier mapping
  wire [`MQR_CARRIER_W-1:0] carrier = `MQR_TAG_CARRIER(in_tag_reg);
  wire [`MQR_CTX_W-1:0] ctx_sel = `MQR_TAG_CTX(in_tag_reg);
  wire [CTX_W-1:0] ctx = ctx_table[{carrier_slot(NUM_CARRIERS, carrier), ctx_sel}*CTX_W+:CTX_W];
  wire [6:0] nrb = nrb_of(`MQR_CTX_BW(ctx));
  wire [`MQR_SC_W-1:0] nsc_half = {2'b00, nrb, 2'b00} + {3'b000, nrb, 1'b0};
  wire [`MQR_NSIZE_W-1:0] nsize = `MQR_TAG_NSIZE(in_tag_reg);
  wire [11:0] fft_size = 12'd128 << nsize;
  wire [11:0] k = {1'b0, in_index_reg};
  wire [11:0] low_start = fft_size - {1'b0, nsc_half};
  wire in_low = (k >= low_start);
  wire in_high = (k != 12'd0) && (k <= {1'b0, nsc_half});
  wire [11:0] sc_low = k - low_start;
  wire [11:0] sc_high = k + {1'b0, nsc_half} - 12'd1;

  // ramp phase, 2048 steps per turn
  wire [`MQR_TAG_ADV_W-1:0] adv = `MQR_TAG_ADV(in_tag_reg);
  wire [21:0] phase_product = in_index_reg * adv;
  wire [10:0] phase_bins = phase_product[10:0];
  wire [2:0] phase_shift = 3'd4 - nsize;
  wire [10:0] phase = phase_bins << phase_shift;

  // crs shifts of the symbol
  wire [`MQR_SYM_W-1:0] sym = `MQR_TAG_SYM(in_tag_reg);
  wire [`MQR_SYM_W-1:0] nsymb = `MQR_TAG_CPEXT(in_tag_reg) ? 4'd6 : 4'd7;
  wire second_slot = (sym >= nsymb);
  wire [`MQR_SYM_W-1:0] l = second_slot ? sym - nsymb : sym;
  wire [`MQR_PORTS_W-1:0] ports = `MQR_CTX_PORTS(ctx);
  wire group0 = (l == 4'd0) || (l == nsymb - 4'd3);
  wire group1 = (ports == `MQR_PORTS_4) && (l == 4'd1);
  wire [2:0] vshift = vshift_reg[carrier_slot(NUM_CARRIERS, carrier)*3+:3];
  wire [2:0] port_shift = group1 ? (second_slot ? 3'd3 : 3'd0) : ((l == 4'd0) ? 3'd0 : 3'd3);
  wire [3:0] shift_sum = port_shift + vshift;
  wire [2:0] even_shift = (shift_sum >= 4'd6) ? shift_sum[2:0] - 3'd6 : shift_sum[2:0];
  wire [2:0] odd_shift = (even_shift >= 3'd3) ? even_shift - 3'd3 : even_shift + 3'd3;

  always @(posedge clk) begin
    if (!rst_n) begin
      map_valid_reg <= 1'b0;
      map_used_reg  <= 1'b0;
    end else begin
      map_valid_reg <= in_valid_reg;
      map_used_reg  <= in_valid_reg && !in_eos_reg && (in_low || in_high);
    end
  end

  reg [`MQR_SC_W-1:0] map_sc_reg;
  reg map_crs_sym_reg;
  reg map_two_ports_reg;
  reg map_group1_reg;
  reg [2:0] map_even_shift_reg;
  reg [2:0] map_odd_shift_reg;

  always @(posedge clk) begin
    map_first_reg      <= in_first_reg;
    map_last_reg       <= in_last_reg;
    map_eos_reg        <= in_eos_reg;
    map_tag_reg        <= in_tag_reg;
    map_data_reg       <= in_data_reg;
    map_sc_reg         <= in_low ? sc_low[`MQR_SC_W-1:0] : sc_high[`MQR_SC_W-1:0];
    map_bank_reg       <= !in_low;
    map_offset_reg     <= in_low ? sc_low[`MQR_SC_W-1:0] : sc_high[`MQR_SC_W-1:0] - nsc_half;
    map_phase_reg      <= phase;
    map_crs_sym_reg    <= group0 || group1;
    map_two_ports_reg  <= (ports != `MQR_PORTS_1);
    map_group1_reg     <= group1;
    map_even_shift_reg <= even_shift;
    map_odd_shift_reg  <= odd_shift;
  end

  // crs index, m = floor(sc / 6)
  reg [`MQR_SC_W-1:0] div_sc_reg;
  reg [7:0] div_m_reg;
  reg div_crs_sym_reg;
  reg div_two_ports_reg;
  reg div_group1_reg;
  reg [2:0] div_even_shift_reg;
  reg [2:0] div_odd_shift_reg;

  wire [`MQR_SC_W+13:0] sc_div6_product = map_sc_reg * DIV6_MUL;

  always @(posedge clk) begin
    div_sc_reg         <= map_sc_reg;
    div_m_reg          <= sc_div6_product[16+:8];
    div_crs_sym_reg    <= map_crs_sym_reg && map_used_reg;
    div_two_ports_reg  <= map_two_ports_reg;
    div_group1_reg     <= map_group1_reg;
    div_even_shift_reg <= map_even_shift_reg;
    div_odd_shift_reg  <= map_odd_shift_reg;
  end

  wire [`MQR_SC_W-1:0] m_times6 = {1'b0, div_m_reg, 2'b00} + {2'b00, div_m_reg, 1'b0};
  wire [2:0] sc_mod6 = div_sc_reg[2:0] - m_times6[2:0];
  wire even_hit = (sc_mod6 == div_even_shift_reg);
  wire odd_hit = div_two_ports_reg && (sc_mod6 == div_odd_shift_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      crs_hit_reg <= 1'b0;
    end else begin
      crs_hit_reg <= div_crs_sym_reg && (even_hit || odd_hit);
    end
  end

  always @(posedge clk) begin
    crs_port_reg <= {div_group1_reg, odd_hit};
    crs_idx_reg  <= div_m_reg;
  end

endmodule
