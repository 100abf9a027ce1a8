// Segmented prefix adder

module kdy_arith_seg_add #(
    parameter WIDTH = 64
) (
    a_i,
    b_i,
    carry_i,
    kill_i,
    sum_o
);

  input wire [WIDTH-1:0] a_i;
  input wire [WIDTH-1:0] b_i;
  input wire carry_i;
  input wire [WIDTH-1:0] kill_i;
  output wire [WIDTH-1:0] sum_o;

  integer i;
  integer span;

  // Combine generate and propagate over doubling spans. A set kill bit
  // clears the propagate term of its bit in the network, so no carry from
  // below passes it.
  reg [WIDTH-1:0] generate_bits;
  reg [WIDTH-1:0] propagate_bits;
  reg [WIDTH-1:0] group_generate;
  reg [WIDTH-1:0] group_propagate;

  always @* begin
    generate_bits = a_i & b_i;
    propagate_bits = a_i ^ b_i;
    group_generate = generate_bits;
    group_propagate = propagate_bits & ~kill_i;
    group_generate[0] = generate_bits[0] | (group_propagate[0] & carry_i);
    for (span = 1; span < WIDTH; span = span * 2) begin
      for (i = WIDTH - 1; i >= 0; i = i - 1) begin
        if ((i / span) % 2 == 1) begin
          group_generate[i] = group_generate[i] |
                              (group_propagate[i] & group_generate[(i/span)*span-1]);
          group_propagate[i] = group_propagate[i] & group_propagate[(i/span)*span-1];
        end
      end
    end
  end

  // Drop the carry into every killed bit
  assign sum_o = propagate_bits ^ ({group_generate[WIDTH-2:0], carry_i} & ~kill_i);

endmodule
