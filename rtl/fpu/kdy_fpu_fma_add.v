// FMA compound adder

module kdy_fpu_fma_add (
    a_i,
    b_i,
    sum_o,
    sum_inc_o
);

  parameter WIDTH = 161;

  localparam LEVELS = clog2(WIDTH);
  localparam STEPS = 2 * LEVELS;

  input wire [WIDTH-1:0] a_i;
  input wire [WIDTH-1:0] b_i;
  output wire [WIDTH:0] sum_o;
  output wire [WIDTH:0] sum_inc_o;

  function integer clog2;
    input integer value;
    integer remain;
    begin
      clog2  = 0;
      remain = value - 1;
      while (remain > 0) begin
        clog2  = clog2 + 1;
        remain = remain >> 1;
      end
    end
  endfunction

  // Form bit generate and propagate
  wire [WIDTH-1:0] bit_gen = a_i & b_i;
  wire [WIDTH-1:0] bit_prop = a_i ^ b_i;

  // Build the prefix tree, up the tree and then back down
  // The carries are written out as a Brent-Kung tree, so that synthesis keeps
  // a logarithmic depth with fan-out of two instead of rippling the adder.
  // After step s, bit i holds the group from bit i down to the lowest bit that
  // the tree has reached.
  wire [WIDTH-1:0] group_gen[0:STEPS-1];
  wire [WIDTH-1:0] group_prop[0:STEPS-1];

  assign group_gen[0]  = bit_gen;
  assign group_prop[0] = bit_prop;

  genvar step;
  genvar bit_index;
  generate
    for (step = 1; step < STEPS; step = step + 1) begin : g_step
      // Up the tree a node closes a span of 2^step bits, and down the tree it
      // fills the gap between two spans that the upward pass left open.
      localparam UP = (step <= LEVELS);
      localparam SPAN = UP ? (1 << step) : (1 << (STEPS - step));
      localparam REACH = SPAN / 2;

      for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin : g_bit
        localparam MERGE = UP ? ((bit_index + 1) % SPAN == 0) :
                                (((bit_index + 1) % SPAN == REACH) && (bit_index >= SPAN));
        if (MERGE) begin : g_merge
          assign group_gen[step][bit_index] = group_gen[step-1][bit_index] |
              (group_prop[step-1][bit_index] & group_gen[step-1][bit_index-REACH]);
          assign group_prop[step][bit_index] = group_prop[step-1][bit_index] &
              group_prop[step-1][bit_index-REACH];
        end else begin : g_pass
          assign group_gen[step][bit_index]  = group_gen[step-1][bit_index];
          assign group_prop[step][bit_index] = group_prop[step-1][bit_index];
        end
      end
    end
  endgenerate

  // Take the carries with a carry in of zero and of one
  wire [WIDTH-1:0] prefix_gen = group_gen[STEPS-1];
  wire [WIDTH-1:0] prefix_prop = group_prop[STEPS-1];
  wire [  WIDTH:0] carry = {prefix_gen, 1'b0};
  wire [  WIDTH:0] carry_inc = {prefix_gen | prefix_prop, 1'b1};

  assign sum_o     = {carry[WIDTH], bit_prop ^ carry[WIDTH-1:0]};
  assign sum_inc_o = {carry_inc[WIDTH], bit_prop ^ carry_inc[WIDTH-1:0]};

endmodule
