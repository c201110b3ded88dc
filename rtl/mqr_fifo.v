module mqr_fifo #(
    parameter integer DEPTH = 16,
    parameter integer WIDTH = 32
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       clear,
    input  wire                       s_valid,
    output wire                       s_ready,
    input  wire [          WIDTH-1:0] s_data,
    output wire                       m_valid,
    input  wire                       m_ready,
    output wire [          WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH+1)-1:0] level
);

  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer LEVEL_W = $clog2(DEPTH + 1);
  localparam integer LAST = DEPTH - 1;
  localparam [PTR_W-1:0] LAST_PTR = LAST[PTR_W-1:0];

  reg  [  WIDTH-1:0] mem      [0:DEPTH-1];
  reg  [  PTR_W-1:0] wr_ptr_reg;
  reg  [  PTR_W-1:0] rd_ptr_reg;
  reg  [LEVEL_W-1:0] level_reg;

  wire               push = s_valid && s_ready;
  wire               pop = m_valid && m_ready;

  assign s_ready = (level_reg != DEPTH[LEVEL_W-1:0]);
  assign m_valid = (level_reg != {LEVEL_W{1'b0}});
  assign level   = level_reg;

  // read mux. a depth that is not a power of two leaves pointer codes past
  // the last entry, which the pointers never take; entry 0 is read there, so
  // that the read is defined and a netlist can be proved equal to it
  generate
    if (DEPTH == (1 << PTR_W)) begin : g_read_whole
      assign m_data = mem[rd_ptr_reg];
    end else begin : g_read_part
      reg     [WIDTH-1:0] read_data;
      integer             entry;

      always @(*) begin
        read_data = mem[0];
        for (entry = 1; entry < DEPTH; entry = entry + 1) begin
          if (rd_ptr_reg == entry[PTR_W-1:0]) begin
            read_data = mem[entry];
          end
        end
      end

      assign m_data = read_data;
    end
  endgenerate

  always @(posedge clk) begin
    if (push) begin
      mem[wr_ptr_reg] <= s_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      level_reg  <= {LEVEL_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= (wr_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= (rd_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
      end
      if (push && !pop) begin
        level_reg <= level_reg + 1'b1;
      end else if (pop && !push) begin
        level_reg <= level_reg - 1'b1;
      end
    end
  end

endmodule
