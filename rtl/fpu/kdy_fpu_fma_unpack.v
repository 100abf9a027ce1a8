// FMA operand unpack

module kdy_fpu_fma_unpack (
    dbl_i,
    raw_i,
    sign_o,
    exp_o,
    sig_o,
    zero_o,
    inf_o,
    nan_o,
    snan_o
);

  // SIG_W 53 takes both formats, with binary32 at the top of the field;
  // SIG_W 24 takes binary32 only
  parameter SIG_W = 53;
  parameter EXP_W = 13;

  localparam LZ_W = (SIG_W > 32) ? 6 : 5;

  input wire dbl_i;
  input wire [63:0] raw_i;
  output wire sign_o;
  output wire [EXP_W-1:0] exp_o;
  output wire [SIG_W-1:0] sig_o;
  output wire zero_o;
  output wire inf_o;
  output wire nan_o;
  output wire snan_o;

  // Select the format fields
  wire [10:0] exp_field = dbl_i ? raw_i[62:52] : {3'b000, raw_i[30:23]};
  wire [51:0] frac = dbl_i ? raw_i[51:0] : {raw_i[22:0], 29'd0};
  wire exp_zero = (exp_field == 11'd0);
  wire exp_ones = dbl_i ? (&raw_i[62:52]) : (&raw_i[30:23]);
  wire frac_zero = (frac == 52'd0);
  wire [10:0] bias = dbl_i ? 11'd1023 : 11'd127;

  assign sign_o = dbl_i ? raw_i[63] : raw_i[31];
  assign zero_o = exp_zero & frac_zero;
  assign inf_o  = exp_ones & frac_zero;
  assign nan_o  = exp_ones & ~frac_zero;
  assign snan_o = nan_o & ~frac[51];

  // Normalize subnormals so the multiplier sees a leading one
  wire [SIG_W-1:0] sig_raw = {~exp_zero, frac[51-:SIG_W-1]};
  wire [ LZ_W-1:0] lead_zeros;

  kdy_fpu_fma_lzc #(
      .WIDTH  (SIG_W),
      .COUNT_W(LZ_W)
  ) u_lzc (
      .data_i (sig_raw),
      .count_o(lead_zeros)
  );

  // Subnormals take the exponent of the smallest normal, less the shift
  wire [10:0] exp_low = exp_field | {10'd0, exp_zero};
  wire [EXP_W-1:0] exp_raw = {{(EXP_W - 11) {1'b0}}, exp_low} - {{(EXP_W - 11) {1'b0}}, bias};
  wire [EXP_W-1:0] exp_norm = exp_raw - {{(EXP_W - LZ_W) {1'b0}}, lead_zeros};

  assign sig_o = sig_raw << lead_zeros;
  assign exp_o = exp_norm;

endmodule
