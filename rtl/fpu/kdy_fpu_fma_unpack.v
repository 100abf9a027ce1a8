// FMA operand unpack

module kdy_fpu_fma_unpack (
    dbl_i,
    half_i,
    raw_i,
    sign_o,
    exp_o,
    lead_o,
    sig_o,
    zero_o,
    inf_o,
    nan_o,
    snan_o
);

  // SIG_W 53 also takes binary64, with the binary32 fields at the top, and
  // SIG_W 24 takes the binary32 fields only. Binary16 uses the binary32
  // fields, and binary64 wins over it.
  parameter SIG_W = 53;
  parameter EXP_W = 13;

  // NORM 0 leaves subnormal significands as they are
  parameter NORM = 1;

  input wire dbl_i;
  input wire half_i;
  input wire [63:0] raw_i;
  output wire sign_o;
  output wire [EXP_W-1:0] exp_o;
  output wire [5:0] lead_o;
  output wire [SIG_W-1:0] sig_o;
  output wire zero_o;
  output wire inf_o;
  output wire nan_o;
  output wire snan_o;

  // Unpack as binary32, or move binary16 into the binary32 fields
  // A binary16 exponent of 1 to 30 gains 112 by copying its top bit down
  // through three inverted bits, so no adder joins the exponent path.
  wire half_exp_zero = (raw_i[14:10] == 5'd0);
  wire single_exp_zero = half_i ? half_exp_zero : (raw_i[30:23] == 8'd0);
  wire single_exp_ones = half_i ? (&raw_i[14:10]) : (&raw_i[30:23]);
  wire [7:0] single_exp_raw = half_i ? {raw_i[14], {3{~raw_i[14]}}, raw_i[13:10]} : raw_i[30:23];
  wire [22:0] single_frac = half_i ? {raw_i[9:0], 13'd0} : raw_i[22:0];
  wire single_frac_zero = (single_frac == 23'd0);
  wire [23:0] single_sig_raw = {~single_exp_zero, single_frac};
  wire [4:0] single_lead;

  generate
    if (NORM) begin : g_single_lead
      kdy_fpu_fma_lzc #(
          .WIDTH  (24),
          .COUNT_W(5)
      ) u_single_lzc (
          .data_i (single_sig_raw),
          .count_o(single_lead)
      );
    end else begin : g_single_keep
      assign single_lead = 5'd0;
    end
  endgenerate

  // Give subnormals the smallest normal exponent
  // The shift count leaves separately, so that no exponent waits for it.
  wire [EXP_W-1:0] single_exp = {{(EXP_W - 8) {1'b0}}, single_exp_raw | {7'd0, single_exp_zero}} - 127;
  wire [23:0] single_sig = single_sig_raw << single_lead;

  wire single_zero = single_exp_zero & single_frac_zero;
  wire single_inf = single_exp_ones & single_frac_zero;
  wire single_nan = single_exp_ones & ~single_frac_zero;
  wire single_snan = single_nan & ~single_frac[22];
  wire single_sign = half_i ? raw_i[15] : raw_i[31];

  generate
    if (SIG_W > 24) begin : g_double

      // Unpack as binary64, in parallel so the format picks a finished result
      wire double_exp_zero = (raw_i[62:52] == 11'd0);
      wire double_exp_ones = &raw_i[62:52];
      wire double_frac_zero = (raw_i[51:0] == 52'd0);
      wire [52:0] double_sig_raw = {~double_exp_zero, raw_i[51:0]};
      wire [5:0] double_lead;

      if (NORM) begin : g_double_lead
        kdy_fpu_fma_lzc #(
            .WIDTH  (53),
            .COUNT_W(6)
        ) u_double_lzc (
            .data_i (double_sig_raw),
            .count_o(double_lead)
        );
      end else begin : g_double_keep
        assign double_lead = 6'd0;
      end

      wire [EXP_W-1:0] double_exp = {{(EXP_W - 11) {1'b0}}, raw_i[62:52] | {10'd0, double_exp_zero}} - 1023;
      wire [52:0] double_sig = double_sig_raw << double_lead;

      wire double_zero = double_exp_zero & double_frac_zero;
      wire double_inf = double_exp_ones & double_frac_zero;
      wire double_nan = double_exp_ones & ~double_frac_zero;
      wire double_snan = double_nan & ~raw_i[51];

      assign sign_o = dbl_i ? raw_i[63] : single_sign;
      assign exp_o  = dbl_i ? double_exp : single_exp;
      assign lead_o = dbl_i ? double_lead : {1'b0, single_lead};
      assign sig_o  = dbl_i ? double_sig : {single_sig, {(SIG_W - 24) {1'b0}}};
      assign zero_o = dbl_i ? double_zero : single_zero;
      assign inf_o  = dbl_i ? double_inf : single_inf;
      assign nan_o  = dbl_i ? double_nan : single_nan;
      assign snan_o = dbl_i ? double_snan : single_snan;
    end else begin : g_single
      // Waive the format select and the upper word, which binary32 lacks
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_inputs = dbl_i | (|raw_i[63:32]);
      /* verilator lint_on UNUSEDSIGNAL */

      assign sign_o = single_sign;
      assign exp_o  = single_exp;
      assign lead_o = {1'b0, single_lead};
      assign sig_o  = single_sig;
      assign zero_o = single_zero;
      assign inf_o  = single_inf;
      assign nan_o  = single_nan;
      assign snan_o = single_snan;
    end
  endgenerate

endmodule
