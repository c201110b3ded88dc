module mqr_fft_delay #(
    parameter integer DEPTH = 16,
    parameter integer WIDTH = 59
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
  // arrays up to this size are flops in the wrappers
  localparam integer FLOP_BITS = 4096;
  localparam integer MACRO_256X128 = 5;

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
    if (DEPTH * WIDTH > FLOP_BITS) begin : g_pairs
      // one single-port ram of sample pairs: a pair is written in even cycles
      // and read in odd ones, so the port serves both. the read leads the write
      // by two pairs, which with the three registers of the read keeps the
      // delay at DEPTH
      localparam integer PAIR_DEPTH = DEPTH / 2;
      localparam integer PAIR_ADDR_W = $clog2(PAIR_DEPTH);
      localparam [PAIR_ADDR_W-1:0] READ_LEAD = 2;

      wire                   odd = count_reg[0];
      wire [PAIR_ADDR_W-1:0] pair_index = count_reg[COUNT_W-1:1];

      reg                    ram_write_reg;
      reg  [PAIR_ADDR_W-1:0] ram_addr_reg;
      reg  [      WIDTH-1:0] first_reg;
      reg  [    2*WIDTH-1:0] write_pair_reg;
      reg  [    2*WIDTH-1:0] read_pair_reg;
      reg  [      WIDTH-1:0] out_reg;
      wire [    2*WIDTH-1:0] ram_data;

      always @(posedge clk) begin
        if (!rst_n) begin
          ram_write_reg <= 1'b0;
          ram_addr_reg  <= {PAIR_ADDR_W{1'b0}};
        end else begin
          ram_write_reg <= odd;
          ram_addr_reg  <= odd ? pair_index : pair_index + READ_LEAD;
        end
      end

      // pair assembly and split
      always @(posedge clk) begin
        if (odd) begin
          write_pair_reg <= {in_data, first_reg};
          out_reg        <= read_pair_reg[0+:WIDTH];
        end else begin
          first_reg     <= in_data;
          read_pair_reg <= ram_data;
          out_reg       <= read_pair_reg[WIDTH+:WIDTH];
        end
      end

      mqr_ram_sp #(
          .DEPTH(PAIR_DEPTH),
          .WIDTH(2 * WIDTH),
          .MACRO(MACRO_256X128)
      ) u_line (
          .clk  (clk),
          .en   (1'b1),
          .we   (ram_write_reg),
          .addr (ram_addr_reg),
          .wdata(write_pair_reg),
          .rdata(ram_data)
      );

      assign out_data = out_reg;
    end else if (DEPTH >= 32) begin : g_ram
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
