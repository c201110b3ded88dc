// operation tables of the folded solver; the includer declares nothing,
// every function takes the layer limit and the column as arguments

localparam integer SCHED_PIVOT_LAT = 7;
localparam integer SCHED_MUL_LAT = 4;
localparam integer SCHED_ADD_LAT = 2;

// operand register, product, round
localparam integer SCHED_L_LAT = 1 + SCHED_MUL_LAT + 1;

// operand register, product, sum, subtraction
localparam integer SCHED_DOT_LAT = 1 + SCHED_MUL_LAT + SCHED_ADD_LAT + 1;

localparam [1:0] OP_TRAIL_I = 2'd0;
localparam [1:0] OP_TRAIL_Q = 2'd1;
localparam [1:0] OP_MUL_I = 2'd2;
localparam [1:0] OP_MUL_Q = 2'd3;

localparam [1:0] TARGET_S = 2'd0;
localparam [1:0] TARGET_W = 2'd1;
localparam [1:0] TARGET_B = 2'd2;

function automatic integer sched_window;
  input integer max_layers;
  begin
    sched_window = (max_layers > 2) ? 8 : 4;
  end
endfunction

function automatic integer col_row_ops;
  input integer col;
  input integer row;
  begin
    col_row_ops = 3 + 2 * (row - col - 1) + 2 * col;
  end
endfunction

function automatic integer col_ops;
  input integer max_layers;
  input integer col;
  integer i;
  begin
    col_ops = 0;
    for (i = col + 1; i < max_layers; i = i + 1) begin
      col_ops = col_ops + col_row_ops(col, i);
    end
  end
endfunction

function automatic integer col_units;
  input integer max_layers;
  input integer col;
  begin
    col_units = (col_ops(max_layers, col) + sched_window(max_layers) - 1) / sched_window(max_layers);
  end
endfunction

function automatic integer col_cycles;
  input integer max_layers;
  input integer col;
  begin
    col_cycles = (col_ops(max_layers, col) + col_units(max_layers, col) - 1) /
        col_units(max_layers, col);
  end
endfunction

// {target, kind, row, k}: row by row, the diagonal first, then the other
// trailing entries, then w, then the entries of b left of the column
function automatic [7:0] col_op;
  input integer max_layers;
  input integer col;
  input integer op;
  integer i;
  integer start;
  integer local_op;
  integer base;
  reg [1:0] row;
  reg [1:0] k;
  reg [1:0] kind;
  reg [1:0] target;
  reg [31:0] entry;
  begin
    col_op = 8'd0;
    start  = 0;
    for (i = col + 1; i < max_layers; i = i + 1) begin
      local_op = op - start;
      if (local_op >= 0 && local_op < col_row_ops(col, i)) begin
        base = 1 + 2 * (i - col - 1);
        row  = i[1:0];
        if (local_op == 0) begin
          target = TARGET_S;
          kind   = OP_TRAIL_I;
          k      = row;
        end else if (local_op < base) begin
          target = TARGET_S;
          kind   = ((local_op - 1) % 2 == 0) ? OP_TRAIL_I : OP_TRAIL_Q;
          entry  = col + 1 + (local_op - 1) / 2;
          k      = entry[1:0];
        end else if (local_op < base + 2) begin
          target = TARGET_W;
          kind   = (local_op == base) ? OP_MUL_I : OP_MUL_Q;
          k      = 2'd0;
        end else begin
          target = TARGET_B;
          kind   = ((local_op - base - 2) % 2 == 0) ? OP_MUL_I : OP_MUL_Q;
          entry  = (local_op - base - 2) / 2;
          k      = entry[1:0];
        end
        col_op = {target, kind, row, k};
      end
      start = start + col_row_ops(col, i);
    end
  end
endfunction

// cycle of l component e after the pivot: in the large build column 1
// places its components in pairs four cycles apart and column 2 starts one
// cycle late, so that both share one multiplier on the grid (column 1 takes
// the cycles of 0 and 1 modulo 4, column 2 those of 2 and 3)
function automatic integer col_l_offset;
  input integer max_layers;
  input integer col;
  input integer e;
  begin
    if (max_layers > 2 && col == 1) begin
      col_l_offset = (e / 2) * 4 + e % 2;
    end else if (max_layers > 2 && col == 2) begin
      col_l_offset = 1 + e;
    end else begin
      col_l_offset = e;
    end
  end
endfunction

// the l multiplier of column 1 serves column 2 in the large build
function automatic integer col_l_host;
  input integer max_layers;
  input integer col;
  begin
    col_l_host = (max_layers > 2 && col == 1) ? 1 : 0;
  end
endfunction

function automatic integer col_l_guest;
  input integer max_layers;
  input integer col;
  begin
    col_l_guest = (max_layers > 2 && col == 2) ? 1 : 0;
  end
endfunction

// l of row i (I, then Q) leaves the round stage at l_time
function automatic integer col_l_time;
  input integer max_layers;
  input integer col;
  input integer row;
  input integer part;
  begin
    col_l_time = SCHED_PIVOT_LAT + col_l_offset(max_layers, col, 2 * (row - col - 1) + part) +
        SCHED_L_LAT;
  end
endfunction

// first cycle of the dot products, padded so that the column latency is
// one more than a multiple of four, which keeps the pivots of the columns
// apart in the shared pivot unit
function automatic integer col_dot_start;
  input integer max_layers;
  input integer col;
  integer e;
  integer need;
  integer start;
  integer finish;
  reg [7:0] info;
  begin
    start = 0;
    for (e = 0; e < col_ops(max_layers, col); e = e + 1) begin
      info = col_op(max_layers, col, e);
      need = col_l_time(max_layers, col, {30'd0, info[3:2]}, 1) - e / col_units(max_layers, col);
      if (need > start) begin
        start = need;
      end
    end
    finish = start + col_cycles(max_layers, col) + SCHED_DOT_LAT;
    col_dot_start = start + ((1 - finish) % 4 + 4) % 4;
  end
endfunction

function automatic integer col_latency;
  input integer max_layers;
  input integer col;
  begin
    col_latency = col_dot_start(max_layers, col) + col_cycles(max_layers, col) +
        SCHED_DOT_LAT;
  end
endfunction

// column start times from the core start; the last column has only its pivot
function automatic integer col_start;
  input integer max_layers;
  input integer col;
  integer j;
  begin
    col_start = 0;
    for (j = 0; j < col; j = j + 1) begin
      col_start = col_start + col_latency(max_layers, j);
    end
  end
endfunction

// substitution: v and r of layer l leave at SCHED_V_TIME + l; then a pool
// of dot products (squares of m, then conj(m) v), the products m r on one
// multiplier, and the sums of one layer per cycle
localparam integer SCHED_V_START = 2;
localparam integer SCHED_V_TIME = SCHED_V_START + 1 + SCHED_MUL_LAT + 2;
localparam integer SCHED_POOL_LAT = 1 + SCHED_MUL_LAT + SCHED_ADD_LAT;

// m r on a multiplier of its own, or with two layers on the pool's dot unit
function automatic integer sched_mr_lat;
  input integer max_layers;
  begin
    sched_mr_lat = (max_layers == 2) ? 1 + SCHED_MUL_LAT + SCHED_ADD_LAT : 1 + SCHED_MUL_LAT + 1;
  end
endfunction

function automatic integer sched_pair_row;
  input integer max_layers;
  input integer p;
  integer i;
  begin
    sched_pair_row = 0;
    for (i = 1; i < max_layers; i = i + 1) begin
      if (p >= i * (i - 1) / 2) begin
        sched_pair_row = i;
      end
    end
  end
endfunction

function automatic integer sched_pair_col;
  input integer max_layers;
  input integer p;
  integer row;
  begin
    row = sched_pair_row(max_layers, p);
    sched_pair_col = p - row * (row - 1) / 2;
  end
endfunction

function automatic integer sched_pool_pair;
  input integer max_layers;
  input integer op;
  integer np;
  begin
    np = max_layers * (max_layers - 1) / 2;
    sched_pool_pair = (op < np) ? op : (op - np) / 2;
  end
endfunction

function automatic integer subst_pool_units;
  input integer max_layers;
  begin
    subst_pool_units = (3 * (max_layers * (max_layers - 1) / 2) + sched_window(max_layers) - 1) /
        sched_window(max_layers);
  end
endfunction

function automatic integer subst_pool_start;
  input integer max_layers;
  integer e;
  integer np;
  integer need;
  begin
    np = max_layers * (max_layers - 1) / 2;
    subst_pool_start = 0;
    for (e = np; e < 3 * np; e = e + 1) begin
      need = SCHED_V_TIME + sched_pair_row(max_layers, sched_pool_pair(max_layers, e)) -
          e / subst_pool_units(max_layers);
      if (need > subst_pool_start) begin
        subst_pool_start = need;
      end
    end
  end
endfunction

function automatic integer subst_mr_start;
  input integer max_layers;
  integer e;
  integer np;
  integer need;
  begin
    np = max_layers * (max_layers - 1) / 2;
    subst_mr_start = 0;
    for (e = 0; e < np; e = e + 1) begin
      need = subst_pool_start(max_layers) + e / subst_pool_units(max_layers) + SCHED_POOL_LAT - e;
      if (need > subst_mr_start) begin
        subst_mr_start = need;
      end
      need = SCHED_V_TIME + sched_pair_row(max_layers, e) - e;
      if (need > subst_mr_start) begin
        subst_mr_start = need;
      end
    end
  end
endfunction

function automatic integer subst_sum_start;
  input integer max_layers;
  integer e;
  integer np;
  integer need;
  begin
    np = max_layers * (max_layers - 1) / 2;
    subst_sum_start = SCHED_V_TIME;
    for (e = np; e < 3 * np; e = e + 1) begin
      need = subst_pool_start(max_layers) + e / subst_pool_units(max_layers) + SCHED_POOL_LAT -
          sched_pair_col(max_layers, sched_pool_pair(max_layers, e));
      if (need > subst_sum_start) begin
        subst_sum_start = need;
      end
    end
    for (e = 0; e < np; e = e + 1) begin
      need = subst_mr_start(max_layers) + e + sched_mr_lat(max_layers) - sched_pair_col(max_layers, e);
      if (need > subst_sum_start) begin
        subst_sum_start = need;
      end
    end
  end
endfunction

// q of layer l leaves at subst_latency + l, and n four cycles after it
function automatic integer subst_latency;
  input integer max_layers;
  begin
    subst_latency = subst_sum_start(max_layers) + 2;
  end
endfunction

// scale: norm, reciprocal, product, word
localparam integer SCHED_SCALE_LAT = 2 + 5 + SCHED_MUL_LAT + 1;

function automatic integer sched_pow2;
  input integer n;
  begin
    sched_pow2 = 1;
    while (sched_pow2 < n) begin
      sched_pow2 = sched_pow2 * 2;
    end
  end
endfunction
