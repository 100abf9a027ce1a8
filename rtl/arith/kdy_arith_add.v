// Prefix adder

module kdy_arith_add #(
    parameter WIDTH = 64
) (
    a_i,
    b_i,
    carry_i,
    sum_o
);

  input wire [WIDTH-1:0] a_i;
  input wire [WIDTH-1:0] b_i;
  input wire carry_i;
  output wire [WIDTH-1:0] sum_o;

  kdy_arith_seg_add #(
      .WIDTH(WIDTH)
  ) u_add (
      .a_i    (a_i),
      .b_i    (b_i),
      .carry_i(carry_i),
      .kill_i ({WIDTH{1'b0}}),
      .sum_o  (sum_o)
  );

endmodule
