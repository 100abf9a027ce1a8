// FP divide operand unpack

module kdy_fpu_div_unpack (
    dbl_i,
    half_i,
    value_i,
    sign_o,
    exp_o,
    mant_o,
    zero_o,
    inf_o,
    nan_o,
    snan_o
);

  localparam EXP_W = 13;
  localparam MANT_W = 53;

  input wire dbl_i;
  input wire half_i;
  input wire [63:0] value_i;
  output wire sign_o;
  output reg [EXP_W-1:0] exp_o;
  output reg [MANT_W-1:0] mant_o;
  output wire zero_o;
  output wire inf_o;
  output wire nan_o;
  output wire snan_o;

  // Split the fields, with a narrow operand already in binary64 positions
  wire [10:0] exp_field = value_i[62:52];
  wire [51:0] frac_top = value_i[51:0];
  wire exp_zero = (exp_field == 11'd0);
  wire exp_ones = half_i ? (exp_field[4:0] == 5'h1f) :
                           ((exp_field[7:0] == 8'hff) & (!dbl_i | (exp_field[10:8] == 3'h7)));
  wire frac_zero = (frac_top == 52'd0);

  assign sign_o = value_i[63];
  assign zero_o = exp_zero & frac_zero;
  assign inf_o  = exp_ones & frac_zero;
  assign nan_o  = exp_ones & ~frac_zero;
  assign snan_o = nan_o & ~frac_top[51];

  // Normalize a subnormal fraction to a leading one at the top
  // The count comes from a tree rather than a search down the fraction, and
  // the subnormal exponent subtracts it from a constant of the format.
  wire [5:0] lead_zeros;

  kdy_fpu_fma_lzc #(
      .WIDTH  (MANT_W),
      .COUNT_W(6)
  ) u_lzc (
      .data_i ({1'b0, frac_top}),
      .count_o(lead_zeros)
  );

  wire [EXP_W-1:0] bias = dbl_i ? 13'd1023 : (half_i ? 13'd15 : 13'd127);
  wire [EXP_W-1:0] sub_base = dbl_i ? -13'sd1022 : (half_i ? -13'sd14 : -13'sd126);
  wire [EXP_W-1:0] sub_exp = frac_zero ? {EXP_W{1'b0}} : sub_base - {7'd0, lead_zeros};

  always @* begin
    if (exp_zero) begin
      mant_o = {1'b0, frac_top} << lead_zeros;
      exp_o  = sub_exp;
    end else begin
      mant_o = {1'b1, frac_top};
      exp_o  = {2'd0, exp_field} - bias;
    end
  end

endmodule
