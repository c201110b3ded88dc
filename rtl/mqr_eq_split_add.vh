// left + right + carry_in in two halves, the upper one formed for either carry of
// the lower, so that no carry runs the whole width in one cycle; the
// includer declares ADD_W and ADD_LOW_W as localparams
function automatic [ADD_W-1:0] split_add;
  input [ADD_W-1:0] left;
  input [ADD_W-1:0] right;
  input carry_in;
  reg [ADD_LOW_W:0] low;
  reg [ADD_W-ADD_LOW_W-1:0] high_zero;
  reg [ADD_W-ADD_LOW_W-1:0] high_one;
  begin
    low = {1'b0, left[ADD_LOW_W-1:0]} + {1'b0, right[ADD_LOW_W-1:0]} + {{ADD_LOW_W{1'b0}}, carry_in};
    high_zero = left[ADD_W-1:ADD_LOW_W] + right[ADD_W-1:ADD_LOW_W];
    high_one = left[ADD_W-1:ADD_LOW_W] + right[ADD_W-1:ADD_LOW_W] + {{(ADD_W - ADD_LOW_W - 1) {1'b0}}, 1'b1};
    split_add = {low[ADD_LOW_W] ? high_one : high_zero, low[ADD_LOW_W-1:0]};
  end
endfunction
