module mqr_fft_tw_checker #(
    parameter int DATA_W = 20,
    parameter int ACC_W  = 39
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic [ACC_W-1:0] acc_re_scaled,
    input logic [ACC_W-1:0] acc_im_scaled
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic bit fits(logic [ACC_W-1:0] value);
    logic [ACC_W-1:0] top = value >> (DATA_W - 1);
    return (top == '0) || (top == {ACC_W{1'b1}} >> (DATA_W - 1));
  endfunction

  a_product_fits :
  assert property (valid |-> fits(acc_re_scaled) && fits(acc_im_scaled));

endmodule

bind mqr_fft_tw mqr_fft_tw_checker #(
    .DATA_W(DATA_W),
    .ACC_W (DATA_W + 19)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .valid        (valid_reg[3]),
    .acc_re_scaled(acc_re_scaled),
    .acc_im_scaled(acc_im_scaled)
);
