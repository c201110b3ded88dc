module mqr_fft_delay_checker #(
    parameter int DEPTH = 16,
    parameter int WIDTH = 56
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] in_data,
    input logic [WIDTH-1:0] out_data,
    input logic             primed
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // reference line: the last DEPTH inputs, oldest at the write index
  logic        [WIDTH-1:0] shadow      [DEPTH];
  int unsigned             write_index;

  always_ff @(posedge clk) begin
    shadow[write_index] <= in_data;
    if (!rst_n) begin
      write_index <= 0;
    end else begin
      write_index <= (write_index + 1) % DEPTH;
    end
  end

  // the line returns every word exactly DEPTH cycles later, whatever its ram
  a_delay :
  assert property (primed |-> out_data === shadow[write_index % DEPTH]);

endmodule

bind mqr_fft_delay mqr_fft_delay_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_data (in_data),
    .out_data(out_data),
    .primed  (primed)
);
