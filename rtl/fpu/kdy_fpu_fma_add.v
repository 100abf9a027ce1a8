// FMA compound adder

module kdy_fpu_fma_add (
    a_i,
    b_i,
    sum_o,
    sum_inc_o
);

  parameter WIDTH = 161;

  input wire [WIDTH-1:0] a_i;
  input wire [WIDTH-1:0] b_i;
  output wire [WIDTH:0] sum_o;
  output wire [WIDTH:0] sum_inc_o;

  // Form bit generate and propagate
  wire [WIDTH-1:0] bit_gen = a_i & b_i;
  wire [WIDTH-1:0] bit_prop = a_i ^ b_i;

  // Group every bit with the bits below it
  wire [WIDTH-1:0] prefix_gen;
  wire [WIDTH-1:0] prefix_prop;

  kdy_fpu_fma_prefix #(
      .WIDTH(WIDTH),
      .DOWN (0)
  ) u_prefix (
      .gen_i (bit_gen),
      .prop_i(bit_prop),
      .gen_o (prefix_gen),
      .prop_o(prefix_prop)
  );

  // Take the carries with a carry in of zero and of one
  wire [WIDTH:0] carry = {prefix_gen, 1'b0};
  wire [WIDTH:0] carry_inc = {prefix_gen | prefix_prop, 1'b1};

  assign sum_o     = {carry[WIDTH], bit_prop ^ carry[WIDTH-1:0]};
  assign sum_inc_o = {carry_inc[WIDTH], bit_prop ^ carry_inc[WIDTH-1:0]};

endmodule
