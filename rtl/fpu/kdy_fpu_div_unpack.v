// FP divide operand unpack

module kdy_fpu_div_unpack (
    dbl_i,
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
  input wire [63:0] value_i;
  output wire sign_o;
  output reg [EXP_W-1:0] exp_o;
  output reg [MANT_W-1:0] mant_o;
  output wire zero_o;
  output wire inf_o;
  output wire nan_o;
  output wire snan_o;

  integer k;

  // Split the fields, with a binary32 operand already in binary64 positions
  wire [10:0] exp_field = value_i[62:52];
  wire [51:0] frac_top = value_i[51:0];
  wire exp_zero = (exp_field == 11'd0);
  wire exp_ones = (exp_field[7:0] == 8'hff) & (!dbl_i | (exp_field[10:8] == 3'h7));
  wire frac_zero = (frac_top == 52'd0);

  assign sign_o = value_i[63];
  assign zero_o = exp_zero & frac_zero;
  assign inf_o  = exp_ones & frac_zero;
  assign nan_o  = exp_ones & ~frac_zero;
  assign snan_o = nan_o & ~frac_top[51];

  // Normalize a subnormal fraction to a leading one at the top. The exponent
  // is picked as a constant per leading-one position, so no subtraction
  // follows the search.
  reg [5:0] lead_zeros;
  reg [EXP_W-1:0] sub_exp;
  reg found;
  wire [EXP_W-1:0] bias = dbl_i ? 13'd1023 : 13'd127;

  always @* begin
    lead_zeros = 6'd0;
    sub_exp = {EXP_W{1'b0}};
    found = 1'b0;
    for (k = 51; k >= 0; k = k - 1) begin
      if (!found && frac_top[k]) begin
        lead_zeros = 6'd52 - k[5:0];
        sub_exp = dbl_i ? (-13'sd1074 + k[12:0]) : (-13'sd178 + k[12:0]);
        found = 1'b1;
      end
    end
    if (exp_zero) begin
      mant_o = {1'b0, frac_top} << lead_zeros;
      exp_o  = sub_exp;
    end else begin
      mant_o = {1'b1, frac_top};
      exp_o  = {2'd0, exp_field} - bias;
    end
  end

endmodule
