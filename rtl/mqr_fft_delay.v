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

      // write and read data are registered, so that the butterfly sums run
      // from flop to flop, clear of the RAM row select and the write fan-out.
      // the write lags count_reg by a cycle and the read address leads it by
      // two, which keeps the delay at DEPTH
      localparam [ADDR_W-1:0] READ_LEAD = 2;

      reg  [ADDR_W-1:0] read_addr_reg;
      reg  [ADDR_W-1:0] write_addr_reg;
      reg  [ WIDTH-1:0] write_data_reg;
      reg  [ WIDTH-1:0] read_data_reg;
      wire [ WIDTH-1:0] ram_data;

      always @(posedge clk) begin
        if (!rst_n) begin
          read_addr_reg  <= READ_LEAD;
          write_addr_reg <= LAST_COUNT;
        end else begin
          read_addr_reg  <= read_addr_reg + 1'b1;
          write_addr_reg <= count_reg;
        end
      end

      always @(posedge clk) begin
        write_data_reg <= in_data;
        read_data_reg  <= ram_data;
      end

      mqr_ram_2p #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_line (
          .clk    (clk),
          .wr_en  (1'b1),
          .wr_addr(write_addr_reg),
          .wr_data(write_data_reg),
          .rd_en  (1'b1),
          .rd_addr(read_addr_reg),
          .rd_data(ram_data)
      );

      assign out_data = read_data_reg;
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
