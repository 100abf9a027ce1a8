// Multiplier carry-save tree

module kdy_mul_tree #(
    parameter WIDTH  = 128,
    parameter ROWS   = 7,
    parameter LEVELS = 4
) (
    rows_i,
    kill_i,
    sum_o,
    carry_o
);

  input wire [ROWS*WIDTH-1:0] rows_i;
  input wire [WIDTH-1:0] kill_i;
  output wire [WIDTH-1:0] sum_o;
  output wire [WIDTH-1:0] carry_o;

  integer r;
  integer level;
  integer count;
  integer next;
  integer group;

  reg [WIDTH-1:0] tree[0:LEVELS][0:ROWS-1];
  reg [WIDTH-2:0] majority;

  // Reduce three rows to two at every level, killing carries where asked
  always @* begin
    majority = {(WIDTH - 1) {1'b0}};
    next = 0;
    for (level = 0; level <= LEVELS; level = level + 1) begin
      for (r = 0; r < ROWS; r = r + 1) begin
        tree[level][r] = {WIDTH{1'b0}};
      end
    end
    for (r = 0; r < ROWS; r = r + 1) begin
      tree[0][r] = rows_i[WIDTH*r+:WIDTH];
    end
    count = ROWS;
    for (level = 0; level < LEVELS; level = level + 1) begin
      next = 0;
      for (group = 0; group < ROWS; group = group + 3) begin
        if (group + 2 < count) begin
          tree[level+1][next] = tree[level][group] ^ tree[level][group+1] ^ tree[level][group+2];
          majority = tree[level][group][WIDTH-2:0] & tree[level][group+1][WIDTH-2:0] |
                     tree[level][group][WIDTH-2:0] & tree[level][group+2][WIDTH-2:0] |
                     tree[level][group+1][WIDTH-2:0] & tree[level][group+2][WIDTH-2:0];
          tree[level+1][next+1] = {majority, 1'b0} & ~kill_i;
          next = next + 2;
        end else begin
          for (r = group; r < count; r = r + 1) begin
            tree[level+1][next] = tree[level][r];
            next = next + 1;
          end
        end
      end
      count = next;
    end
  end

  assign sum_o   = tree[LEVELS][0];
  assign carry_o = tree[LEVELS][1];

endmodule
