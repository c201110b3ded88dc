`include "mqr_defs.vh"

module mqr_ip_fetch #(
    parameter integer NUM_ANTENNAS = 4,
    parameter integer NUM_TAPS = 2
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire f_valid,
    input wire [`MQR_MAX_PORTS*NUM_TAPS-1:0] f_used,
    input wire [`MQR_MAX_PORTS*NUM_TAPS*`MQR_CRS_IDX_W-1:0] f_m,
    input wire [`MQR_MAX_PORTS*NUM_TAPS*`MQR_EST_SLOT_W-1:0] f_slot,
    input wire f_closes,
    input wire f_credit,
    output wire f_move,
    output wire f_reads_done,

    output wire est_rd_en,
    output wire [`MQR_PORT_W+`MQR_EST_SLOT_W+`MQR_CRS_IDX_W-1:0] est_rd_addr,
    input wire [NUM_ANTENNAS*`MQR_EST_RE_W-1:0] est_rd_data,
    input wire [NUM_ANTENNAS*`MQR_EXP_W-1:0] est_rd_exp,
    input wire [`MQR_NOISE_W-1:0] est_rd_noise,

    output wire [`MQR_MAX_PORTS*NUM_TAPS*NUM_ANTENNAS*`MQR_EST_RE_W-1:0] lower,
    output wire [`MQR_MAX_PORTS*NUM_TAPS*NUM_ANTENNAS*`MQR_EST_RE_W-1:0] upper,
    output wire [`MQR_MAX_PORTS*NUM_TAPS*NUM_ANTENNAS*`MQR_EXP_W-1:0] est_exp,
    output wire [`MQR_NOISE_W-1:0] noise
);

  localparam integer NA = NUM_ANTENNAS;
  localparam integer NB = `MQR_MAX_PORTS * NUM_TAPS;
  localparam integer EST_RE_W = `MQR_EST_RE_W;
  localparam integer EXP_W = `MQR_EXP_W;
  localparam integer CRS_W = `MQR_CRS_IDX_W;
  localparam integer SLOT_W = `MQR_EST_SLOT_W;
  localparam integer NOISE_W = `MQR_NOISE_W;
  localparam integer BRACKET_W = $clog2(NB);
  localparam integer NUM_READS = 2 * NB;
  localparam integer READ_IDX_W = $clog2(NUM_READS);

  integer b;
  integer j;

  // reads each bracket needs, lower then upper
  reg [NUM_READS-1:0] need;
  reg [NUM_READS-1:0] shift_mask;
  reg [NUM_READS-1:0] issued_reg;
  reg [NB*CRS_W-1:0] base_reg;
  reg [NB-1:0] bracket_valid_reg;
  reg [CRS_W-1:0] bracket_m;
  reg bracket_same;
  reg bracket_next;

  always @(*) begin
    for (b = 0; b < NB; b = b + 1) begin
      bracket_m = f_m[b*CRS_W+:CRS_W];
      bracket_same = bracket_valid_reg[b] && (bracket_m == base_reg[b*CRS_W+:CRS_W]);
      bracket_next = bracket_valid_reg[b] && (bracket_m == base_reg[b*CRS_W+:CRS_W] + 1'b1);
      need[2*b] = f_used[b] && !bracket_same && !bracket_next;
      need[2*b+1] = f_used[b] && !bracket_same;
      shift_mask[2*b] = 1'b0;
      shift_mask[2*b+1] = bracket_next;
    end
  end

  wire [NUM_READS-1:0] pending = need & ~issued_reg;
  wire pending_le1 = ((pending & (pending - 1'b1)) == {NUM_READS{1'b0}});

  // the fifo credit gates only the move, so reads go out while it waits
  assign f_move = f_valid && pending_le1 && f_credit && !flush;
  assign f_reads_done = f_valid && pending_le1 && !flush;

  // lowest pending read
  reg [ NUM_READS-1:0] grant;
  reg [READ_IDX_W-1:0] grant_index;

  always @(*) begin
    grant = pending & (~pending + 1'b1);
    grant_index = {READ_IDX_W{1'b0}};
    for (j = 0; j < NUM_READS; j = j + 1) begin
      if (grant[j]) begin
        grant_index = j[READ_IDX_W-1:0];
      end
    end
  end

  wire read_issue = f_valid && (pending != {NUM_READS{1'b0}}) && !flush;
  wire [BRACKET_W-1:0] read_bracket = grant_index[READ_IDX_W-1:1];
  wire [`MQR_PORT_W-1:0] read_port = read_bracket[BRACKET_W-1:BRACKET_W-`MQR_PORT_W];
  wire read_upper = grant_index[0];
  wire [CRS_W-1:0] read_m_base = f_m[read_bracket*CRS_W+:CRS_W];
  wire [CRS_W-1:0] read_m = read_upper ? read_m_base + 1'b1 : read_m_base;

  assign est_rd_en   = read_issue;
  assign est_rd_addr = {read_port, f_slot[read_bracket*SLOT_W+:SLOT_W], read_m};

  // reads in flight, one stage per cycle of the read latency
  reg rd_valid_reg;
  reg [BRACKET_W-1:0] rd_bracket_reg;
  reg rd_upper_reg;
  reg rd_shift_reg;
  reg rd_valid_d2_reg;
  reg [BRACKET_W-1:0] rd_bracket_d2_reg;
  reg rd_upper_d2_reg;
  reg rd_shift_d2_reg;
  reg rd_valid_d3_reg;
  reg [BRACKET_W-1:0] rd_bracket_d3_reg;
  reg rd_upper_d3_reg;
  reg rd_shift_d3_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= 1'b0;
      rd_bracket_reg <= {BRACKET_W{1'b0}};
      rd_upper_reg <= 1'b0;
      rd_shift_reg <= 1'b0;
      rd_valid_d2_reg <= 1'b0;
      rd_bracket_d2_reg <= {BRACKET_W{1'b0}};
      rd_upper_d2_reg <= 1'b0;
      rd_shift_d2_reg <= 1'b0;
      rd_valid_d3_reg <= 1'b0;
      rd_bracket_d3_reg <= {BRACKET_W{1'b0}};
      rd_upper_d3_reg <= 1'b0;
      rd_shift_d3_reg <= 1'b0;
      issued_reg <= {NUM_READS{1'b0}};
      bracket_valid_reg <= {NB{1'b0}};
      base_reg <= {NB * CRS_W{1'b0}};
    end else begin
      rd_valid_reg <= read_issue;
      rd_bracket_reg <= read_bracket;
      rd_upper_reg <= read_upper;
      rd_shift_reg <= |(grant & shift_mask);
      rd_valid_d2_reg <= rd_valid_reg;
      rd_bracket_d2_reg <= rd_bracket_reg;
      rd_upper_d2_reg <= rd_upper_reg;
      rd_shift_d2_reg <= rd_shift_reg;
      rd_valid_d3_reg <= rd_valid_d2_reg;
      rd_bracket_d3_reg <= rd_bracket_d2_reg;
      rd_upper_d3_reg <= rd_upper_d2_reg;
      rd_shift_d3_reg <= rd_shift_d2_reg;
      if (flush || f_move) begin
        issued_reg <= {NUM_READS{1'b0}};
      end else if (read_issue) begin
        issued_reg <= issued_reg | grant;
      end
      if (flush) begin
        bracket_valid_reg <= {NB{1'b0}};
      end else if (f_move) begin
        for (b = 0; b < NB; b = b + 1) begin
          if (f_closes) begin
            bracket_valid_reg[b] <= 1'b0;
          end else if (f_used[b]) begin
            bracket_valid_reg[b] <= 1'b1;
            base_reg[b*CRS_W+:CRS_W] <= f_m[b*CRS_W+:CRS_W];
          end
        end
      end
    end
  end

  // bracket estimates; read data goes straight into them, so an re uses
  // them four cycles after its last read
  reg [NB*NA*EST_RE_W-1:0] lower_reg;
  reg [NB*NA*EST_RE_W-1:0] upper_reg;
  reg [NB*NA*EXP_W-1:0] est_exp_reg;
  reg [NOISE_W-1:0] noise_reg;
  reg [NB*NA*EST_RE_W-1:0] lower_eff;
  reg [NB*NA*EST_RE_W-1:0] upper_eff;
  reg [NB*NA*EXP_W-1:0] est_exp_eff;
  reg [NOISE_W-1:0] noise_eff;

  always @(*) begin
    lower_eff   = lower_reg;
    upper_eff   = upper_reg;
    est_exp_eff = est_exp_reg;
    noise_eff   = noise_reg;
    if (rd_valid_d3_reg) begin
      if (!rd_upper_d3_reg) begin
        lower_eff[rd_bracket_d3_reg*NA*EST_RE_W+:NA*EST_RE_W] = est_rd_data;
      end else begin
        if (rd_shift_d3_reg) begin
          lower_eff[rd_bracket_d3_reg*NA*EST_RE_W+:NA*EST_RE_W] = upper_reg[rd_bracket_d3_reg*NA*EST_RE_W+:NA*EST_RE_W];
        end
        upper_eff[rd_bracket_d3_reg*NA*EST_RE_W+:NA*EST_RE_W] = est_rd_data;
      end
      est_exp_eff[rd_bracket_d3_reg*NA*EXP_W+:NA*EXP_W] = est_rd_exp;
      // ch_noise is that of port 0's first tap
      if (rd_bracket_d3_reg == {BRACKET_W{1'b0}}) begin
        noise_eff = est_rd_noise;
      end
    end
  end

  always @(posedge clk) begin
    lower_reg   <= lower_eff;
    upper_reg   <= upper_eff;
    est_exp_reg <= est_exp_eff;
    noise_reg   <= noise_eff;
  end

  assign lower   = lower_reg;
  assign upper   = upper_reg;
  assign est_exp = est_exp_reg;
  assign noise   = noise_reg;

endmodule
