// FMA significand multiplier

module kdy_fpu_fma_mul (
    dual_i,
    x_i,
    y_i,
    sum_o,
    carry_o
);

  localparam SIG_W = 53;
  localparam PROD_W = 2 * SIG_W;
  localparam LEVELS = tree_levels(SIG_W);

  input wire dual_i;
  input wire [SIG_W-1:0] x_i;
  input wire [SIG_W-1:0] y_i;
  output wire [PROD_W-1:0] sum_o;
  output wire [PROD_W-1:0] carry_o;

  // Count the rows left after one level of 3:2 compression
  function integer next_rows;
    input integer rows;
    begin
      next_rows = 2 * (rows / 3) + (rows % 3);
    end
  endfunction

  function integer rows_at;
    input integer level;
    integer step;
    begin
      rows_at = SIG_W;
      for (step = 0; step < level; step = step + 1) begin
        rows_at = next_rows(rows_at);
      end
    end
  endfunction

  function integer tree_levels;
    input integer rows;
    integer left;
    begin
      tree_levels = 0;
      left = rows;
      while (left > 2) begin
        left = next_rows(left);
        tree_levels = tree_levels + 1;
      end
    end
  endfunction

  // Split the operands for the two binary32 products
  // In dual mode x and y carry one significand in bits 23:0 and one in
  // bits 52:29. Each row keeps only the half of x that matches its y bit,
  // so the cross products vanish and the results land in bits 47:0 and
  // 105:58 with nothing between them.
  localparam [SIG_W-1:0] LOW_HALF = {{(SIG_W - 24) {1'b0}}, {24{1'b1}}};
  localparam [SIG_W-1:0] HIGH_HALF = {{24{1'b1}}, {(SIG_W - 24) {1'b0}}};

  wire [PROD_W*SIG_W-1:0] tree[0:LEVELS];

  genvar row;
  genvar level;
  genvar group;
  generate
    // Form the partial products
    for (row = 0; row < SIG_W; row = row + 1) begin : g_row
      wire [ SIG_W-1:0] half = !dual_i ? {SIG_W{1'b1}} : (row < 29) ? LOW_HALF : HIGH_HALF;
      wire [ SIG_W-1:0] part = x_i & half & {SIG_W{y_i[row]}};
      wire [PROD_W-1:0] wide = {{SIG_W{1'b0}}, part};
      assign tree[0][row*PROD_W+:PROD_W] = wide << row;
    end

    // Compress three rows into two per level
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam ROWS = rows_at(level);
      localparam GROUPS = ROWS / 3;
      localparam LEFT = ROWS % 3;
      localparam NEXT = 2 * GROUPS + LEFT;
      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        wire [PROD_W-1:0] in_a = tree[level][(3*group)*PROD_W+:PROD_W];
        wire [PROD_W-1:0] in_b = tree[level][(3*group+1)*PROD_W+:PROD_W];
        wire [PROD_W-1:0] in_c = tree[level][(3*group+2)*PROD_W+:PROD_W];
        wire [PROD_W-1:0] majority = (in_a & in_b) | (in_a & in_c) | (in_b & in_c);
        assign tree[level+1][(2*group)*PROD_W+:PROD_W]   = in_a ^ in_b ^ in_c;
        assign tree[level+1][(2*group+1)*PROD_W+:PROD_W] = majority << 1;
      end
      for (row = 0; row < LEFT; row = row + 1) begin : g_pass
        assign tree[level+1][(2*GROUPS+row)*PROD_W+:PROD_W] =
            tree[level][(3*GROUPS+row)*PROD_W+:PROD_W];
      end
      assign tree[level+1][PROD_W*SIG_W-1:NEXT*PROD_W] = {(PROD_W * (SIG_W - NEXT)) {1'b0}};
    end
  endgenerate

  assign sum_o   = tree[LEVELS][0+:PROD_W];
  assign carry_o = tree[LEVELS][PROD_W+:PROD_W];

endmodule
