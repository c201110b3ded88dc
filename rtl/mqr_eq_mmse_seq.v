`include "mqr_defs.vh"

module mqr_eq_mmse_seq #(
    parameter integer NUM_ANTENNAS = 4,
    parameter integer SIDE_W = 1
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire in_keep,
    input wire in_restart,
    input wire in_open_loop,
    input wire in_four_ports,
    input wire [`MQR_LAYER_W-1:0] in_layers,
    input wire [`MQR_CTX_PMI_W-1:0] in_pmi,
    input wire [NUM_ANTENNAS*`MQR_RE_W-1:0] in_y,
    input wire [NUM_ANTENNAS*`MQR_EXP_W-1:0] in_y_exp,
    input wire [NUM_ANTENNAS*`MQR_MAX_PORTS*`MQR_RE_W-1:0] in_h,
    input wire [NUM_ANTENNAS*`MQR_EXP_W-1:0] in_h_exp,
    input wire [`MQR_NOISE_W-1:0] in_noise,
    input wire [SIDE_W-1:0] in_side,
    output wire seq_free,

    output wire item_valid,
    output wire [`MQR_PRECODE_ADDR_W-1:0] item_address,
    output wire [`MQR_MAX_PORTS*`MQR_RE_W-1:0] item_h,
    output wire [3+`MQR_RE_W+12+`MQR_LAYER_W+`MQR_NOISE_W+14+SIDE_W-1:0] item_side
);

  localparam integer NA = NUM_ANTENNAS;
  localparam integer NP = `MQR_MAX_PORTS;
  localparam integer RE_W = `MQR_RE_W;
  localparam integer EXP_W = `MQR_EXP_W;
  localparam integer ANT_W = (NA > 1) ? $clog2(NA) : 1;
  localparam integer COUNT_W = 3;
  localparam integer INFO_W = `MQR_LAYER_W + `MQR_NOISE_W + SIDE_W;
  localparam integer ITEMS_NARROW_INT = NA - 1;
  localparam integer ITEMS_WIDE_INT = 2 * NA - 1;
  localparam [COUNT_W-1:0] LAST_ITEM_NARROW = ITEMS_NARROW_INT[COUNT_W-1:0];
  localparam [COUNT_W-1:0] LAST_ITEM_WIDE = ITEMS_WIDE_INT[COUNT_W-1:0];
  localparam integer MAX_ANT = `MQR_MAX_ANTENNAS;

  // open-loop precoder index, d = i mod layers and k = floor(i / layers) mod 4
  reg [1:0] cdd_d_reg;
  reg [1:0] cdd_k_reg;
  wire [1:0] in_cycle = in_four_ports ? cdd_k_reg : 2'd0;
  wire [3:0] in_select = in_open_loop ? {in_cycle, cdd_d_reg} : in_pmi;
  wire [`MQR_PRECODE_ADDR_W-2:0] in_address = {in_open_loop, in_four_ports, in_layers, in_select};

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      cdd_d_reg <= 2'd0;
      cdd_k_reg <= 2'd0;
    end else if (in_restart) begin
      cdd_d_reg <= 2'd0;
      cdd_k_reg <= 2'd0;
    end else if (in_keep) begin
      if (cdd_d_reg == in_layers) begin
        cdd_d_reg <= 2'd0;
        cdd_k_reg <= cdd_k_reg + 2'd1;
      end else begin
        cdd_d_reg <= cdd_d_reg + 2'd1;
      end
    end
  end

  // beat held while its items pass the precoder
  reg [NA*RE_W-1:0] hold_y_reg;
  reg [NA*NP*RE_W-1:0] hold_h_reg;
  reg [NA*EXP_W-1:0] hold_h_exp_reg;
  reg [NA*EXP_W-1:0] hold_y_exp_reg;
  reg [`MQR_PRECODE_ADDR_W-2:0] hold_address_reg;
  reg [INFO_W-1:0] hold_info_reg;

  always @(posedge clk) begin
    if (in_keep) begin
      hold_y_reg <= in_y;
      hold_h_reg <= in_h;
      hold_h_exp_reg <= in_h_exp;
      hold_y_exp_reg <= in_y_exp;
      hold_address_reg <= in_address;
      hold_info_reg <= {in_side, in_noise, in_layers};
    end
  end

  // item sequencer, one re per 4 or 8 cycles
  reg active_reg;
  reg wide_reg;
  reg [COUNT_W-1:0] count_reg;
  wire period_end = (count_reg == (wide_reg ? 3'd7 : 3'd3));

  assign seq_free = !active_reg || period_end;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      active_reg <= 1'b0;
      wide_reg   <= 1'b0;
      count_reg  <= {COUNT_W{1'b0}};
    end else if (in_keep) begin
      active_reg <= 1'b1;
      wide_reg   <= in_layers[1];
      count_reg  <= {COUNT_W{1'b0}};
    end else if (active_reg) begin
      active_reg <= !period_end;
      count_reg  <= count_reg + 1'b1;
    end
  end

  // items, two per antenna (layer pairs) for three or four layers
  wire [COUNT_W-1:0] last_count = wide_reg ? LAST_ITEM_WIDE : LAST_ITEM_NARROW;
  wire [1:0] item_ant = wide_reg ? count_reg[2:1] : count_reg[1:0];
  wire item_half = wide_reg && count_reg[0];
  wire [ANT_W-1:0] item_ant_index = item_ant[ANT_W-1:0];

  // beat exponents from the held words, away from the input ports
  wire signed [6:0] xe;
  wire signed [6:0] ge;
  wire [MAX_ANT*6-1:0] cross_shift_all;
  wire [MAX_ANT*6-1:0] energy_shift_all;
  wire [5:0] cross_shift = cross_shift_all[item_ant*6+:6];
  wire [5:0] energy_shift = energy_shift_all[item_ant*6+:6];

  mqr_eq_beat_exp #(
      .NUM_ANTENNAS(NA)
  ) u_exp (
      .h_exp       (hold_h_exp_reg),
      .y_exp       (hold_y_exp_reg),
      .cross_max   (xe),
      .energy_max  (ge),
      .cross_shift (cross_shift_all),
      .energy_shift(energy_shift_all)
  );

  assign item_valid = active_reg && (count_reg <= last_count);
  assign item_address = {hold_address_reg, item_half};
  assign item_h = hold_h_reg[item_ant_index*NP*RE_W+:NP*RE_W];
  assign item_side = {
    hold_info_reg[INFO_W-1:`MQR_LAYER_W+`MQR_NOISE_W],
    ge,
    xe,
    hold_info_reg[`MQR_LAYER_W+`MQR_NOISE_W-1:0],
    energy_shift,
    cross_shift,
    hold_y_reg[item_ant_index*RE_W+:RE_W],
    item_half,
    (count_reg == last_count),
    (item_ant == 2'd0)
  };

endmodule
