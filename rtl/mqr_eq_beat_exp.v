`include "mqr_defs.vh"

module mqr_eq_beat_exp #(
    parameter integer NUM_ANTENNAS = 4
) (
    input  wire        [NUM_ANTENNAS*`MQR_EXP_W-1:0] h_exp,
    input  wire        [NUM_ANTENNAS*`MQR_EXP_W-1:0] y_exp,
    output reg         [    `MQR_MAX_ANTENNAS*6-1:0] cross_shift,
    output reg         [    `MQR_MAX_ANTENNAS*6-1:0] energy_shift,
    output wire signed [        `MQR_BEAT_EXP_W-1:0] cross_max,
    output wire signed [        `MQR_BEAT_EXP_W-1:0] energy_max
);

  localparam integer NA = NUM_ANTENNAS;
  localparam integer EXP_W = `MQR_EXP_W;
  localparam integer BEAT_EXP_W = `MQR_BEAT_EXP_W;
  localparam integer MAX_ANT = `MQR_MAX_ANTENNAS;
  localparam signed [BEAT_EXP_W-1:0] EXP_FLOOR = -7'sd64;

  function automatic signed [BEAT_EXP_W-1:0] exp_max;
    input signed [BEAT_EXP_W-1:0] x;
    input signed [BEAT_EXP_W-1:0] y;
    begin
      exp_max = (y > x) ? y : x;
    end
  endfunction

  reg signed [BEAT_EXP_W-1:0] cross_term[0:MAX_ANT-1];
  reg signed [BEAT_EXP_W-1:0] energy_term[0:MAX_ANT-1];

  integer a;

  // absent antennas at the lowest exponent
  always @(*) begin
    for (a = 0; a < MAX_ANT; a = a + 1) begin
      if (a < NA) begin
        cross_term[a] = $signed({h_exp[a*EXP_W+EXP_W-1], h_exp[a*EXP_W+:EXP_W]}) +
            $signed({y_exp[a*EXP_W+EXP_W-1], y_exp[a*EXP_W+:EXP_W]});
        energy_term[a] = $signed({h_exp[a*EXP_W+:EXP_W], 1'b0});
      end else begin
        cross_term[a]  = EXP_FLOOR;
        energy_term[a] = EXP_FLOOR;
      end
    end
  end

  // the maxima as a tree of two levels
  assign cross_max = exp_max(
      exp_max(cross_term[0], cross_term[1]), exp_max(cross_term[2], cross_term[3])
  );
  assign energy_max = exp_max(
      exp_max(energy_term[0], energy_term[1]), exp_max(energy_term[2], energy_term[3])
  );

  // shift of each antenna to the maximum, at most 63
  reg signed [BEAT_EXP_W:0] exp_diff;

  always @(*) begin
    for (a = 0; a < MAX_ANT; a = a + 1) begin
      exp_diff = cross_max - cross_term[a];
      cross_shift[a*6+:6] = (exp_diff > 8'sd63) ? 6'd63 : exp_diff[5:0];
      exp_diff = energy_max - energy_term[a];
      energy_shift[a*6+:6] = (exp_diff > 8'sd63) ? 6'd63 : exp_diff[5:0];
    end
  end

endmodule
