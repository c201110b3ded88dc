`include "mqr_defs.vh"

module mqr_ip_fetch #(
    parameter integer NUM_ANTENNAS = 4
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire f_valid,
    input wire [`MQR_MAX_PORTS-1:0] f_active,
    input wire [`MQR_MAX_PORTS*`MQR_CRS_IDX_W-1:0] f_m,
    input wire [`MQR_MAX_PORTS*`MQR_EST_SLOT_W-1:0] f_slot,
    input wire f_closes,
    output wire f_move,

    output wire est_rd_en,
    output wire [`MQR_PORT_W+`MQR_EST_SLOT_W+`MQR_CRS_IDX_W-1:0] est_rd_addr,
    input wire [NUM_ANTENNAS*`MQR_RE_W-1:0] est_rd_data,
    input wire [NUM_ANTENNAS*`MQR_EXP_W-1:0] est_rd_exp,
    input wire [`MQR_NOISE_W-1:0] est_rd_noise,

    output wire [`MQR_MAX_PORTS*NUM_ANTENNAS*`MQR_RE_W-1:0] lower,
    output wire [`MQR_MAX_PORTS*NUM_ANTENNAS*`MQR_RE_W-1:0] upper,
    output wire [`MQR_MAX_PORTS*NUM_ANTENNAS*`MQR_EXP_W-1:0] est_exp,
    output wire [`MQR_NOISE_W-1:0] noise
);

  localparam integer NA = NUM_ANTENNAS;
  localparam integer NP = `MQR_MAX_PORTS;
  localparam integer RE_W = `MQR_RE_W;
  localparam integer EXP_W = `MQR_EXP_W;
  localparam integer CRS_W = `MQR_CRS_IDX_W;
  localparam integer SLOT_W = `MQR_EST_SLOT_W;
  localparam integer NOISE_W = `MQR_NOISE_W;
  localparam integer NUM_READS = 2 * NP;
  localparam integer READ_IDX_W = $clog2(NUM_READS);

  integer p;
  integer j;

  // reads each port needs, lower then upper
  reg [NUM_READS-1:0] need;
  reg [NUM_READS-1:0] shift_mask;
  reg [NUM_READS-1:0] issued_reg;
  reg [NP*CRS_W-1:0] base_reg;
  reg [NP-1:0] bracket_valid_reg;
  reg [CRS_W-1:0] base_plus1;
  reg [CRS_W-1:0] port_m;

  always @(*) begin
    for (p = 0; p < NP; p = p + 1) begin
      port_m = f_m[p*CRS_W+:CRS_W];
      base_plus1 = base_reg[p*CRS_W+:CRS_W] + 1'b1;
      if (!f_active[p]) begin
        need[2*p] = 1'b0;
        need[2*p+1] = 1'b0;
        shift_mask[2*p] = 1'b0;
        shift_mask[2*p+1] = 1'b0;
      end else if (bracket_valid_reg[p] && (port_m == base_reg[p*CRS_W+:CRS_W])) begin
        need[2*p] = 1'b0;
        need[2*p+1] = 1'b0;
        shift_mask[2*p] = 1'b0;
        shift_mask[2*p+1] = 1'b0;
      end else if (bracket_valid_reg[p] && (port_m == base_plus1)) begin
        need[2*p] = 1'b0;
        need[2*p+1] = 1'b1;
        shift_mask[2*p] = 1'b0;
        shift_mask[2*p+1] = 1'b1;
      end else begin
        need[2*p] = 1'b1;
        need[2*p+1] = 1'b1;
        shift_mask[2*p] = 1'b0;
        shift_mask[2*p+1] = 1'b0;
      end
    end
  end

  wire [NUM_READS-1:0] pending = need & ~issued_reg;
  wire pending_le1 = ((pending & (pending - 1'b1)) == {NUM_READS{1'b0}});

  assign f_move = f_valid && pending_le1 && !flush;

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
  wire [`MQR_PORT_W-1:0] read_port = grant_index[READ_IDX_W-1:1];
  wire read_upper = grant_index[0];
  wire [CRS_W-1:0] read_m_base = f_m[read_port*CRS_W+:CRS_W];
  wire [CRS_W-1:0] read_m = read_upper ? read_m_base + 1'b1 : read_m_base;

  assign est_rd_en   = read_issue;
  assign est_rd_addr = {read_port, f_slot[read_port*SLOT_W+:SLOT_W], read_m};

  // read in flight and bracket state; the store returns est_rd_data
  // EST_RD_LATENCY = 3 cycles after est_rd_en, so each read is tracked by a
  // three-stage delay line and taken into the bracket in the cycle its data
  // is valid
  reg rd_valid_reg;
  reg [`MQR_PORT_W-1:0] rd_port_reg;
  reg rd_upper_reg;
  reg rd_shift_reg;
  reg rd_valid_d2_reg;
  reg [`MQR_PORT_W-1:0] rd_port_d2_reg;
  reg rd_upper_d2_reg;
  reg rd_shift_d2_reg;
  reg rd_valid_d3_reg;
  reg [`MQR_PORT_W-1:0] rd_port_d3_reg;
  reg rd_upper_d3_reg;
  reg rd_shift_d3_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= 1'b0;
      rd_port_reg <= {`MQR_PORT_W{1'b0}};
      rd_upper_reg <= 1'b0;
      rd_shift_reg <= 1'b0;
      rd_valid_d2_reg <= 1'b0;
      rd_port_d2_reg <= {`MQR_PORT_W{1'b0}};
      rd_upper_d2_reg <= 1'b0;
      rd_shift_d2_reg <= 1'b0;
      rd_valid_d3_reg <= 1'b0;
      rd_port_d3_reg <= {`MQR_PORT_W{1'b0}};
      rd_upper_d3_reg <= 1'b0;
      rd_shift_d3_reg <= 1'b0;
      issued_reg <= {NUM_READS{1'b0}};
      bracket_valid_reg <= {NP{1'b0}};
      base_reg <= {NP * CRS_W{1'b0}};
    end else begin
      rd_valid_reg <= read_issue;
      rd_port_reg  <= read_port;
      rd_upper_reg <= read_upper;
      rd_shift_reg <= |(grant & shift_mask);
      rd_valid_d2_reg <= rd_valid_reg;
      rd_port_d2_reg <= rd_port_reg;
      rd_upper_d2_reg <= rd_upper_reg;
      rd_shift_d2_reg <= rd_shift_reg;
      rd_valid_d3_reg <= rd_valid_d2_reg;
      rd_port_d3_reg <= rd_port_d2_reg;
      rd_upper_d3_reg <= rd_upper_d2_reg;
      rd_shift_d3_reg <= rd_shift_d2_reg;
      if (flush || f_move) begin
        issued_reg <= {NUM_READS{1'b0}};
      end else if (read_issue) begin
        issued_reg <= issued_reg | grant;
      end
      if (flush) begin
        bracket_valid_reg <= {NP{1'b0}};
      end else if (f_move) begin
        for (p = 0; p < NP; p = p + 1) begin
          if (f_closes) begin
            bracket_valid_reg[p] <= 1'b0;
          end else if (f_active[p]) begin
            bracket_valid_reg[p] <= 1'b1;
            base_reg[p*CRS_W+:CRS_W] <= f_m[p*CRS_W+:CRS_W];
          end
        end
      end
    end
  end

  // bracket estimates; read data goes straight into them, so an re uses
  // them four cycles after its last read (EST_RD_LATENCY + 1)
  reg [NP*NA*RE_W-1:0] lower_reg;
  reg [NP*NA*RE_W-1:0] upper_reg;
  reg [NP*NA*EXP_W-1:0] est_exp_reg;
  reg [NOISE_W-1:0] noise_reg;
  reg [NP*NA*RE_W-1:0] lower_eff;
  reg [NP*NA*RE_W-1:0] upper_eff;
  reg [NP*NA*EXP_W-1:0] est_exp_eff;
  reg [NOISE_W-1:0] noise_eff;

  always @(*) begin
    lower_eff   = lower_reg;
    upper_eff   = upper_reg;
    est_exp_eff = est_exp_reg;
    noise_eff   = noise_reg;
    if (rd_valid_d3_reg) begin
      if (!rd_upper_d3_reg) begin
        lower_eff[rd_port_d3_reg*NA*RE_W+:NA*RE_W] = est_rd_data;
      end else begin
        if (rd_shift_d3_reg) begin
          lower_eff[rd_port_d3_reg*NA*RE_W+:NA*RE_W] = upper_reg[rd_port_d3_reg*NA*RE_W+:NA*RE_W];
        end
        upper_eff[rd_port_d3_reg*NA*RE_W+:NA*RE_W] = est_rd_data;
      end
      est_exp_eff[rd_port_d3_reg*NA*EXP_W+:NA*EXP_W] = est_rd_exp;
      if (rd_port_d3_reg == {`MQR_PORT_W{1'b0}}) begin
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
