module mqr_fft_delay #(
    parameter integer DEPTH = 16,
    parameter integer WIDTH = 56
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] in_data,
    output wire [WIDTH-1:0] out_data,
    output wire             primed
);

  localparam integer COUNT_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer LAST = DEPTH - 1;
  localparam [COUNT_W-1:0] LAST_COUNT = LAST[COUNT_W-1:0];

  // the line holds no reset, so its output counts only after DEPTH writes
  reg [COUNT_W-1:0] count_reg;
  reg               primed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg  <= {COUNT_W{1'b0}};
      primed_reg <= 1'b0;
    end else begin
      if (count_reg == LAST_COUNT) begin
        count_reg  <= {COUNT_W{1'b0}};
        primed_reg <= 1'b1;
      end else begin
        count_reg <= count_reg + 1'b1;
      end
    end
  end

  assign primed = primed_reg;

  generate
    if (DEPTH >= 32) begin : g_ram
      localparam integer ADDR_W = $clog2(DEPTH);

      wire [ADDR_W-1:0] read_addr = count_reg + 1'b1;

      // the read of the next write address returns the word written DEPTH cycles before
      mqr_ram_2p #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_line (
          .clk    (clk),
          .wr_en  (1'b1),
          .wr_addr(count_reg),
          .wr_data(in_data),
          .rd_en  (1'b1),
          .rd_addr(read_addr),
          .rd_data(out_data)
      );
    end else begin : g_shift
      reg [WIDTH-1:0] line_reg[0:DEPTH-1];

      integer i;
      always @(posedge clk) begin
        line_reg[0] <= in_data;
        for (i = 1; i < DEPTH; i = i + 1) begin
          line_reg[i] <= line_reg[i-1];
        end
      end

      assign out_data = line_reg[DEPTH-1];
    end
  endgenerate

endmodule
