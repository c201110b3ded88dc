`include "mqr_defs.vh"

module mqr_eq_sfbc_seq #(
    parameter integer NUM_ANTENNAS = 4,
    parameter integer ACC_W = 40,
    parameter integer SIDE_W = 1
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire in_keep,
    input wire in_eos,
    input wire in_zero,
    input wire in_pair,
    input wire in_fstd,
    input wire [NUM_ANTENNAS*`MQR_RE_W-1:0] in_y,
    input wire [NUM_ANTENNAS*`MQR_EXP_W-1:0] in_y_exp,
    input wire [NUM_ANTENNAS*`MQR_MAX_PORTS*`MQR_RE_W-1:0] in_h,
    input wire [NUM_ANTENNAS*`MQR_EXP_W-1:0] in_h_exp,
    input wire [SIDE_W-1:0] in_side,
    output wire seq_free,
    output wire seq_active,

    output wire beat_valid,
    output wire [2*ACC_W-1:0] beat_c1,
    output wire [2*ACC_W-1:0] beat_c2,
    output wire [ACC_W-1:0] beat_g,
    output wire beat_pair,
    output wire beat_second,
    output wire signed [6:0] beat_xe,
    output wire signed [6:0] beat_ge,
    output wire [SIDE_W-1:0] beat_side
);

  localparam integer NA = NUM_ANTENNAS;
  localparam integer NP = `MQR_MAX_PORTS;
  localparam integer RE_W = `MQR_RE_W;
  localparam integer ANT_W = (NA > 1) ? $clog2(NA) : 1;
  localparam integer LAST_ANT_INT = NA - 1;
  localparam [ANT_W-1:0] LAST_ANT = LAST_ANT_INT[ANT_W-1:0];
  localparam integer MAC_DELAY = 4;
  localparam integer BEAT_W = SIDE_W + 2 + 14;
  localparam integer MAX_ANT = `MQR_MAX_ANTENNAS;

  integer a;

  // port pair of the beat
  reg pair_second_reg;
  reg pair_odd_reg;
  reg [`MQR_PORT_W-1:0] port_a;
  reg [`MQR_PORT_W-1:0] port_b;

  always @(*) begin
    if (!in_pair) begin
      port_a = 2'd0;
      port_b = 2'd1;
    end else if (!in_fstd) begin
      port_a = 2'd0;
      port_b = 2'd1;
    end else if (pair_odd_reg) begin
      port_a = 2'd1;
      port_b = 2'd3;
    end else begin
      port_a = 2'd0;
      port_b = 2'd2;
    end
  end

  // beat exponents
  wire signed [6:0] xe;
  wire signed [6:0] ge;
  wire [MAX_ANT*6-1:0] cross_shift_all;
  wire [MAX_ANT*6-1:0] energy_shift_all;
  wire [NA*6-1:0] cross_shift = cross_shift_all[NA*6-1:0];
  wire [NA*6-1:0] energy_shift = energy_shift_all[NA*6-1:0];

  mqr_eq_beat_exp #(
      .NUM_ANTENNAS(NA)
  ) u_exp (
      .h_exp       (in_h_exp),
      .y_exp       (in_y_exp),
      .cross_max   (xe),
      .energy_max  (ge),
      .cross_shift (cross_shift_all),
      .energy_shift(energy_shift_all)
  );

  // channels of the two ports used
  reg [NA*RE_W-1:0] h_a;
  reg [NA*RE_W-1:0] h_b;

  always @(*) begin
    for (a = 0; a < NA; a = a + 1) begin
      h_a[a*RE_W+:RE_W] = in_zero ? {RE_W{1'b0}} : in_h[(a*NP+{30'd0, port_a})*RE_W+:RE_W];
      h_b[a*RE_W+:RE_W] = in_pair ? in_h[(a*NP+{30'd0, port_b})*RE_W+:RE_W] : {RE_W{1'b0}};
    end
  end

  // antenna sequencer
  reg active_reg;
  reg [ANT_W-1:0] ant_reg;
  wire last_ant = (ant_reg == LAST_ANT);

  assign seq_free   = !active_reg || last_ant;
  assign seq_active = active_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      active_reg <= 1'b0;
      ant_reg <= {ANT_W{1'b0}};
      pair_second_reg <= 1'b0;
      pair_odd_reg <= 1'b0;
    end else begin
      if (in_keep) begin
        active_reg <= 1'b1;
        ant_reg <= {ANT_W{1'b0}};
      end else if (active_reg) begin
        active_reg <= !last_ant;
        ant_reg <= ant_reg + 1'b1;
      end
      if (in_keep) begin
        if (in_eos) begin
          pair_second_reg <= 1'b0;
          pair_odd_reg <= 1'b0;
        end else if (in_pair) begin
          pair_second_reg <= !pair_second_reg;
          if (pair_second_reg) begin
            pair_odd_reg <= !pair_odd_reg;
          end
        end
      end
    end
  end

  // beat held while its antennas pass the mac, antenna 0 at the bottom
  reg [NA*RE_W-1:0] hold_y_reg;
  reg [NA*RE_W-1:0] hold_h_a_reg;
  reg [NA*RE_W-1:0] hold_h_b_reg;
  reg [NA*6-1:0] hold_cross_shift_reg;
  reg [NA*6-1:0] hold_energy_shift_reg;
  reg [BEAT_W-1:0] hold_beat_reg;

  always @(posedge clk) begin
    if (in_keep) begin
      hold_y_reg <= in_y;
      hold_h_a_reg <= h_a;
      hold_h_b_reg <= h_b;
      hold_cross_shift_reg <= cross_shift;
      hold_energy_shift_reg <= energy_shift;
      hold_beat_reg <= {xe, ge, pair_second_reg, in_pair, in_side};
    end else if (active_reg) begin
      hold_y_reg <= hold_y_reg >> RE_W;
      hold_h_a_reg <= hold_h_a_reg >> RE_W;
      hold_h_b_reg <= hold_h_b_reg >> RE_W;
      hold_cross_shift_reg <= hold_cross_shift_reg >> 6;
      hold_energy_shift_reg <= hold_energy_shift_reg >> 6;
    end
  end

  // complex mac over the antennas
  mqr_eq_mac #(
      .ACC_W(ACC_W)
  ) u_mac (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .item_valid  (active_reg),
      .item_first  (ant_reg == {ANT_W{1'b0}}),
      .item_last   (last_ant),
      .y           (hold_y_reg[RE_W-1:0]),
      .h_a         (hold_h_a_reg[RE_W-1:0]),
      .h_b         (hold_h_b_reg[RE_W-1:0]),
      .cross_shift (hold_cross_shift_reg[5:0]),
      .energy_shift(hold_energy_shift_reg[5:0]),
      .beat_valid  (beat_valid),
      .c1          (beat_c1),
      .c2          (beat_c2),
      .g           (beat_g)
  );

  // beat flags alongside the mac
  reg [BEAT_W-1:0] beat_pipe_reg[0:MAC_DELAY-1];
  integer k;

  always @(posedge clk) begin
    if (active_reg && last_ant) begin
      beat_pipe_reg[0] <= hold_beat_reg;
    end
    for (k = 1; k < MAC_DELAY; k = k + 1) begin
      beat_pipe_reg[k] <= beat_pipe_reg[k-1];
    end
  end

  wire [BEAT_W-1:0] beat_flags = beat_pipe_reg[MAC_DELAY-1];

  assign beat_side = beat_flags[SIDE_W-1:0];
  assign beat_pair = beat_flags[SIDE_W];
  assign beat_second = beat_flags[SIDE_W+1];
  assign beat_ge = beat_flags[SIDE_W+2+:7];
  assign beat_xe = beat_flags[SIDE_W+9+:7];

endmodule
