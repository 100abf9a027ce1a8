// FP conversion element

module kdy_fpu_cvt (
    clk_i,
    cvt_en_i,
    cvt_src_i,
    cvt_src_int_i,
    cvt_src_signed_i,
    cvt_src_fmt_i,
    cvt_dst_int_i,
    cvt_dst_signed_i,
    cvt_dst_fmt_i,
    cvt_rm_i,
    cvt_rod_i,
    cvt_res_o,
    cvt_flags_o
);

  `include "kdy_fpu.vh"

  input wire clk_i;
  input wire cvt_en_i;
  input wire [63:0] cvt_src_i;
  input wire cvt_src_int_i;
  input wire cvt_src_signed_i;
  input wire [1:0] cvt_src_fmt_i;
  input wire cvt_dst_int_i;
  input wire cvt_dst_signed_i;
  input wire [1:0] cvt_dst_fmt_i;
  input wire [2:0] cvt_rm_i;
  input wire cvt_rod_i;
  output wire [63:0] cvt_res_o;
  output wire [4:0] cvt_flags_o;

  function round_up;
    input sign;
    input [2:0] rm;
    input lsb;
    input half;
    input sticky;
    begin
      case (rm)
        KDY_FPU_RNE: round_up = half & (sticky | lsb);
        KDY_FPU_RDN: round_up = sign & (half | sticky);
        KDY_FPU_RUP: round_up = ~sign & (half | sticky);
        KDY_FPU_RMM: round_up = half;
        default: round_up = 1'b0;
      endcase
    end
  endfunction

  // Add one with a prefix carry, because a rippled increment misses the cycle
  function [64:0] increment;
    input [63:0] value;
    reg [63:0] ones;
    integer level;
    integer bit_idx;
    begin
      ones = value;
      for (level = 1; level < 64; level = level * 2) begin
        for (bit_idx = 63; bit_idx >= level; bit_idx = bit_idx - 1) begin
          ones[bit_idx] = ones[bit_idx] & ones[bit_idx-level];
        end
      end
      increment = {ones[63], value ^ {ones[62:0], 1'b1}};
    end
  endfunction

  // Sign-extend or zero-extend an integer source
  reg [63:0] int_raw;

  always @* begin
    case (cvt_src_fmt_i)
      KDY_FPU_FMT_H: int_raw = {{48{cvt_src_signed_i & cvt_src_i[15]}}, cvt_src_i[15:0]};
      KDY_FPU_FMT_S: int_raw = {{32{cvt_src_signed_i & cvt_src_i[31]}}, cvt_src_i[31:0]};
      default: int_raw = cvt_src_i;
    endcase
  end

  wire int_neg = cvt_src_signed_i & int_raw[63];
  wire [64:0] int_neg_raw = increment(~int_raw);
  wire [63:0] int_mag = int_neg ? int_neg_raw[63:0] : int_raw;

  // Split a float source
  wire src_dbl = (cvt_src_fmt_i == KDY_FPU_FMT_D);
  wire flt_sign = src_dbl ? cvt_src_i[63] : cvt_src_i[31];
  wire [10:0] flt_exp = src_dbl ? cvt_src_i[62:52] : {3'd0, cvt_src_i[30:23]};
  wire [51:0] flt_frac = src_dbl ? cvt_src_i[51:0] : {cvt_src_i[22:0], 29'd0};
  wire flt_exp_max = src_dbl ? (&cvt_src_i[62:52]) : (&cvt_src_i[30:23]);
  wire flt_exp_zero = (flt_exp == 11'd0);
  wire flt_frac_zero = (flt_frac == 52'd0);
  wire [12:0] flt_bias = src_dbl ? 13'd1023 : 13'd127;
  wire [12:0] flt_e = {2'b00, flt_exp_zero ? 11'd1 : flt_exp} - flt_bias;

  // Bias the exponent for a float result here, to keep the adds out of the
  // normalizing and denormalizing stages
  wire [12:0] src_e = cvt_src_int_i ? 13'd63 : flt_e;
  wire [12:0] dst_bias = (cvt_dst_fmt_i == KDY_FPU_FMT_D) ? 13'd1022 : 13'd126;

  // Stage 1: unpacked source
  reg s1_sign_q;
  reg [63:0] s1_sig_q;
  reg [12:0] s1_exp_q;
  reg [12:0] s1_fexp_q;
  reg [12:0] s1_fdist_q;
  reg s1_inf_q;
  reg s1_nan_q;
  reg s1_snan_q;
  reg s1_dst_int_q;
  reg s1_dst_signed_q;
  reg [1:0] s1_dst_fmt_q;
  reg [2:0] s1_rm_q;
  reg s1_rod_q;

  always @(posedge clk_i) begin
    if (cvt_en_i) begin
      s1_sign_q <= cvt_src_int_i ? int_neg : flt_sign;
      s1_sig_q <= cvt_src_int_i ? int_mag : {~flt_exp_zero, flt_frac, 11'd0};
      s1_exp_q <= src_e;
      s1_fexp_q <= src_e + dst_bias;
      s1_fdist_q <= 13'd0 - src_e - dst_bias;
      s1_inf_q <= ~cvt_src_int_i & flt_exp_max & flt_frac_zero;
      s1_nan_q <= ~cvt_src_int_i & flt_exp_max & ~flt_frac_zero;
      s1_snan_q <= ~cvt_src_int_i & flt_exp_max & ~flt_frac_zero & ~flt_frac[51];
      s1_dst_int_q <= cvt_dst_int_i;
      s1_dst_signed_q <= cvt_dst_signed_i;
      s1_dst_fmt_q <= cvt_dst_fmt_i;
      s1_rm_q <= cvt_rm_i;
      s1_rod_q <= cvt_rod_i;
    end
  end

  // Count leading zeros in a tree, then shift and adjust the exponents
  // side by side
  reg [31:0] lz1_zero;
  reg [31:0] lz1_count;
  reg [15:0] lz2_zero;
  reg [31:0] lz2_count;
  reg [7:0] lz3_zero;
  reg [23:0] lz3_count;
  reg [3:0] lz4_zero;
  reg [15:0] lz4_count;
  reg [1:0] lz5_zero;
  reg [9:0] lz5_count;
  integer group;

  always @* begin
    for (group = 0; group < 32; group = group + 1) begin
      lz1_zero[group]  = ~s1_sig_q[2*group+1] & ~s1_sig_q[2*group];
      lz1_count[group] = ~s1_sig_q[2*group+1];
    end
    for (group = 0; group < 16; group = group + 1) begin
      lz2_zero[group] = lz1_zero[2*group+1] & lz1_zero[2*group];
      lz2_count[2*group+:2] = lz1_zero[2*group+1] ? {1'b1, lz1_count[2*group]} :
                                                    {1'b0, lz1_count[2*group+1]};
    end
    for (group = 0; group < 8; group = group + 1) begin
      lz3_zero[group] = lz2_zero[2*group+1] & lz2_zero[2*group];
      lz3_count[3*group+:3] = lz2_zero[2*group+1] ? {1'b1, lz2_count[4*group+:2]} :
                                                    {1'b0, lz2_count[4*group+2+:2]};
    end
    for (group = 0; group < 4; group = group + 1) begin
      lz4_zero[group] = lz3_zero[2*group+1] & lz3_zero[2*group];
      lz4_count[4*group+:4] = lz3_zero[2*group+1] ? {1'b1, lz3_count[6*group+:3]} :
                                                    {1'b0, lz3_count[6*group+3+:3]};
    end
    for (group = 0; group < 2; group = group + 1) begin
      lz5_zero[group] = lz4_zero[2*group+1] & lz4_zero[2*group];
      lz5_count[5*group+:5] = lz4_zero[2*group+1] ? {1'b1, lz4_count[8*group+:4]} :
                                                    {1'b0, lz4_count[8*group+4+:4]};
    end
  end

  wire s1_zero = lz5_zero[1] & lz5_zero[0];
  wire [5:0] norm_shift = lz5_zero[1] ? {1'b1, lz5_count[4:0]} : {1'b0, lz5_count[9:5]};
  wire [63:0] norm_sig = s1_sig_q << norm_shift;
  wire [12:0] norm_count = {7'd0, norm_shift};

  reg s2_sign_q;
  reg [63:0] s2_sig_q;
  reg [12:0] s2_exp_q;
  reg [12:0] s2_fexp_q;
  reg [12:0] s2_fdist_q;
  reg s2_zero_q;
  reg s2_inf_q;
  reg s2_nan_q;
  reg s2_snan_q;
  reg s2_dst_int_q;
  reg s2_dst_signed_q;
  reg [1:0] s2_dst_fmt_q;
  reg [2:0] s2_rm_q;
  reg s2_rod_q;

  always @(posedge clk_i) begin
    if (cvt_en_i) begin
      s2_sign_q <= s1_sign_q;
      s2_sig_q <= norm_sig;
      s2_exp_q <= s1_exp_q - norm_count;
      s2_fexp_q <= s1_fexp_q - norm_count;
      s2_fdist_q <= s1_fdist_q + norm_count;
      s2_zero_q <= s1_zero;
      s2_inf_q <= s1_inf_q;
      s2_nan_q <= s1_nan_q;
      s2_snan_q <= s1_snan_q;
      s2_dst_int_q <= s1_dst_int_q;
      s2_dst_signed_q <= s1_dst_signed_q;
      s2_dst_fmt_q <= s1_dst_fmt_q;
      s2_rm_q <= s1_rm_q;
      s2_rod_q <= s1_rod_q;
    end
  end

  // Position the float result with its hidden bit at 62
  wire dst_dbl2 = (s2_dst_fmt_q == KDY_FPU_FMT_D);
  wire [63:0] flt_sig = {1'b0, s2_sig_q[63:1]} | {63'd0, s2_sig_q[0]};
  wire [12:0] flt_exp_sf = s2_fexp_q;
  wire flt_exp_neg = flt_exp_sf[12];
  wire flt_all_ones = dst_dbl2 ? (&flt_sig[62:10]) : (&flt_sig[62:39]);
  wire flt_lsb = dst_dbl2 ? flt_sig[10] : flt_sig[39];
  wire flt_half = dst_dbl2 ? flt_sig[9] : flt_sig[38];
  wire flt_sticky = dst_dbl2 ? (|flt_sig[8:0]) : (|flt_sig[37:0]);
  wire flt_up_unbounded = round_up(s2_sign_q, s2_rm_q, flt_lsb, flt_half, flt_sticky) & ~s2_rod_q;

  // Tininess is detected after rounding, as RISC-V requires
  wire flt_tiny = flt_exp_neg & ((flt_exp_sf != 13'h1fff) | ~(flt_all_ones & flt_up_unbounded));
  wire flt_ovf = ~flt_exp_neg & (flt_exp_sf > (dst_dbl2 ? 13'd2045 : 13'd253));

  // Denormalize a tiny result, keeping lost bits as sticky
  wire [12:0] flt_dist = s2_fdist_q;
  wire flt_far = (flt_dist > 13'd62);
  wire [63:0] flt_kept = flt_sig >> flt_dist[5:0];
  wire [63:0] flt_lost = flt_sig << (7'd64 - {1'b0, flt_dist[5:0]});
  wire flt_lost_any = (flt_dist[5:0] != 6'd0) & (|flt_lost);
  wire [63:0] flt_denorm = flt_far ? {63'd0, |flt_sig} : (flt_kept | {63'd0, flt_lost_any});

  // Align an integer result: value is sig * 2^(exp - 63)
  wire int_ovf = ~s2_exp_q[12] & (s2_exp_q > 13'd63);
  wire int_small = s2_exp_q[12] & (s2_exp_q != 13'h1fff);
  wire [6:0] int_dist = 7'd63 - s2_exp_q[6:0];
  wire [63:0] int_kept = (int_dist[6] | int_small) ? 64'd0 : (s2_sig_q >> int_dist[5:0]);
  wire [63:0] int_rem = int_dist[6] ? s2_sig_q : (s2_sig_q << (7'd64 - int_dist));
  wire int_has_rem = int_dist[6] | (int_dist[5:0] != 6'd0);
  wire int_half = ~int_small & int_has_rem & int_rem[63];
  wire int_sticky = int_small ? ~s2_zero_q : (int_has_rem & (|int_rem[62:0]));

  // Keep the result bits and fold the rest into round and sticky bits
  wire [63:0] flt_final = flt_exp_neg ? flt_denorm : flt_sig;
  wire [53:0] flt_trunc = dst_dbl2 ? {1'b0, flt_final[62:10]} : {30'd0, flt_final[62:39]};
  wire flt_round_half = dst_dbl2 ? flt_final[9] : flt_final[38];
  wire flt_round_sticky = dst_dbl2 ? (|flt_final[8:0]) : (|flt_final[37:0]);

  reg s3_sign_q;
  reg [63:0] s3_base_q;
  reg [10:0] s3_exp_q;
  reg s3_half_q;
  reg s3_sticky_q;
  reg s3_tiny_q;
  reg s3_ovf_q;
  reg s3_zero_q;
  reg s3_inf_q;
  reg s3_nan_q;
  reg s3_snan_q;
  reg s3_dst_int_q;
  reg s3_dst_signed_q;
  reg [1:0] s3_dst_fmt_q;
  reg [2:0] s3_rm_q;
  reg s3_rod_q;

  always @(posedge clk_i) begin
    if (cvt_en_i) begin
      s3_sign_q <= s2_sign_q;
      s3_base_q <= s2_dst_int_q ? int_kept : {10'd0, flt_trunc};
      s3_exp_q <= flt_exp_neg ? 11'd0 : flt_exp_sf[10:0];
      s3_half_q <= s2_dst_int_q ? int_half : flt_round_half;
      s3_sticky_q <= s2_dst_int_q ? int_sticky : flt_round_sticky;
      s3_tiny_q <= ~s2_zero_q & flt_tiny;
      s3_ovf_q <= ~s2_zero_q & (s2_dst_int_q ? int_ovf : flt_ovf);
      s3_zero_q <= s2_zero_q;
      s3_inf_q <= s2_inf_q;
      s3_nan_q <= s2_nan_q;
      s3_snan_q <= s2_snan_q;
      s3_dst_int_q <= s2_dst_int_q;
      s3_dst_signed_q <= s2_dst_signed_q;
      s3_dst_fmt_q <= s2_dst_fmt_q;
      s3_rm_q <= s2_rm_q;
      s3_rod_q <= s2_rod_q;
    end
  end

  // Round
  wire rnd_inexact = s3_half_q | s3_sticky_q;
  wire rnd_up = round_up(s3_sign_q, s3_rm_q, s3_base_q[0], s3_half_q, s3_sticky_q) & ~s3_rod_q;

  // Increment beside the rounding decision, which arrives late
  wire [64:0] rnd_inc = increment(s3_base_q);
  wire [64:0] rnd_sum = rnd_up ? rnd_inc : {1'b0, s3_base_q};

  reg s4_sign_q;
  reg [64:0] s4_mag_q;
  reg [10:0] s4_exp_q;
  reg s4_inexact_q;
  reg s4_tiny_q;
  reg s4_ovf_q;
  reg s4_zero_q;
  reg s4_inf_q;
  reg s4_nan_q;
  reg s4_snan_q;
  reg s4_dst_int_q;
  reg s4_dst_signed_q;
  reg [1:0] s4_dst_fmt_q;
  reg [2:0] s4_rm_q;
  reg s4_rod_q;

  always @(posedge clk_i) begin
    if (cvt_en_i) begin
      s4_sign_q <= s3_sign_q;
      s4_mag_q <= {rnd_sum[64:1], rnd_sum[0] | (s3_rod_q & rnd_inexact)};
      s4_exp_q <= s3_exp_q;
      s4_inexact_q <= rnd_inexact;
      s4_tiny_q <= s3_tiny_q;
      s4_ovf_q <= s3_ovf_q;
      s4_zero_q <= s3_zero_q;
      s4_inf_q <= s3_inf_q;
      s4_nan_q <= s3_nan_q;
      s4_snan_q <= s3_snan_q;
      s4_dst_int_q <= s3_dst_int_q;
      s4_dst_signed_q <= s3_dst_signed_q;
      s4_dst_fmt_q <= s3_dst_fmt_q;
      s4_rm_q <= s3_rm_q;
      s4_rod_q <= s3_rod_q;
    end
  end

  // Pack a float result; the hidden bit carries into the exponent
  wire dst_dbl4 = (s4_dst_fmt_q == KDY_FPU_FMT_D);
  wire [63:0] pack_sum = dst_dbl4 ? ({1'b0, s4_exp_q, 52'd0} + {10'd0, s4_mag_q[53:0]}) :
                                    ({33'd0, s4_exp_q[7:0], 23'd0} + {39'd0, s4_mag_q[24:0]});
  wire pack_top = dst_dbl4 ? (&pack_sum[62:52]) : (&pack_sum[30:23]);
  wire pack_ovf = ~s4_zero_q & (s4_ovf_q | pack_top);
  wire pack_inf = (s4_rm_q == KDY_FPU_RNE) | (s4_rm_q == KDY_FPU_RMM) |
                  ((s4_rm_q == KDY_FPU_RDN) & s4_sign_q) | ((s4_rm_q == KDY_FPU_RUP) & ~s4_sign_q);
  wire pack_to_inf = pack_inf & ~s4_rod_q;
  wire [63:0] flt_inf_bits = dst_dbl4 ? {s4_sign_q, 11'h7ff, 52'd0} : {32'd0, s4_sign_q, 8'hff, 23'd0};
  wire [63:0] flt_max_bits = dst_dbl4 ? {s4_sign_q, 11'h7fe, {52{1'b1}}} :
                                        {32'd0, s4_sign_q, 8'hfe, {23{1'b1}}};
  wire [63:0] flt_nan_bits = dst_dbl4 ? KDY_FPU_QNAN_D : {32'd0, KDY_FPU_QNAN_S};
  wire [63:0] flt_zero_bits = dst_dbl4 ? {s4_sign_q, 63'd0} : {32'd0, s4_sign_q, 31'd0};
  wire [63:0] flt_num_bits = dst_dbl4 ? {s4_sign_q, pack_sum[62:0]} : {32'd0, s4_sign_q, pack_sum[30:0]};

  reg [63:0] flt_res;
  reg [4:0] flt_flags;

  always @* begin
    flt_flags = 5'd0;
    if (s4_nan_q) begin
      flt_res = flt_nan_bits;
      flt_flags[KDY_FPU_NV] = s4_snan_q;
    end else if (s4_inf_q) begin
      flt_res = flt_inf_bits;
    end else if (s4_zero_q) begin
      flt_res = flt_zero_bits;
    end else if (pack_ovf) begin
      flt_res = pack_to_inf ? flt_inf_bits : flt_max_bits;
      flt_flags[KDY_FPU_OF] = 1'b1;
      flt_flags[KDY_FPU_NX] = 1'b1;
    end else begin
      flt_res = flt_num_bits;
      flt_flags[KDY_FPU_UF] = s4_tiny_q & s4_inexact_q;
      flt_flags[KDY_FPU_NX] = s4_inexact_q;
    end
  end

  // Saturate an integer result
  reg int_over;
  reg [63:0] int_max;
  reg [63:0] int_min;

  always @* begin
    case (s4_dst_fmt_q)
      KDY_FPU_FMT_H: begin
        int_over = s4_dst_signed_q ?
            ((s4_mag_q[64:15] != 50'd0) & ~(s4_sign_q & (s4_mag_q == 65'h8000))) :
            (s4_sign_q ? (s4_mag_q != 65'd0) : (s4_mag_q[64:16] != 49'd0));
        int_max = s4_dst_signed_q ? 64'h7fff : 64'hffff;
        int_min = s4_dst_signed_q ? 64'h8000 : 64'h0;
      end
      KDY_FPU_FMT_S: begin
        int_over = s4_dst_signed_q ?
            ((s4_mag_q[64:31] != 34'd0) & ~(s4_sign_q & (s4_mag_q == 65'h8000_0000))) :
            (s4_sign_q ? (s4_mag_q != 65'd0) : (s4_mag_q[64:32] != 33'd0));
        int_max = s4_dst_signed_q ? 64'h7fff_ffff : 64'hffff_ffff;
        int_min = s4_dst_signed_q ? 64'h8000_0000 : 64'h0;
      end
      default: begin
        int_over = s4_dst_signed_q ?
            ((s4_mag_q[64:63] != 2'd0) & ~(s4_sign_q & (s4_mag_q == {2'b01, 63'd0}))) :
            (s4_sign_q ? (s4_mag_q != 65'd0) : s4_mag_q[64]);
        int_max = s4_dst_signed_q ? 64'h7fff_ffff_ffff_ffff : 64'hffff_ffff_ffff_ffff;
        int_min = s4_dst_signed_q ? 64'h8000_0000_0000_0000 : 64'h0;
      end
    endcase
  end

  wire [64:0] int_negated = increment(~s4_mag_q[63:0]);
  wire [63:0] int_signed_val = s4_sign_q ? int_negated[63:0] : s4_mag_q[63:0];
  wire int_invalid = s4_nan_q | s4_inf_q | s4_ovf_q | int_over;

  reg [63:0] int_res;
  reg [4:0] int_flags;
  wire [63:0] int_width_mask = (s4_dst_fmt_q == KDY_FPU_FMT_H) ? 64'hffff :
                               (s4_dst_fmt_q == KDY_FPU_FMT_S) ? 64'hffff_ffff : {64{1'b1}};

  always @* begin
    int_flags = 5'd0;
    if (s4_nan_q) begin
      int_res = int_max;
    end else if (int_invalid) begin
      int_res = s4_sign_q ? int_min : int_max;
    end else begin
      int_res = int_signed_val & int_width_mask;
    end
    int_flags[KDY_FPU_NV] = int_invalid;
    int_flags[KDY_FPU_NX] = ~int_invalid & s4_inexact_q;
  end

  reg [63:0] s5_res_q;
  reg [4:0] s5_flags_q;

  always @(posedge clk_i) begin
    if (cvt_en_i) begin
      s5_res_q <= s4_dst_int_q ? int_res : flt_res;
      s5_flags_q <= s4_dst_int_q ? int_flags : flt_flags;
    end
  end

  // The sign is placed separately, bit 63 of a float result is always clear,
  // and a negation never carries out
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, pack_sum[63], flt_final[63], int_neg_raw[64], int_negated[64]};
  /* verilator lint_on UNUSEDSIGNAL */

  assign cvt_res_o   = s5_res_q;
  assign cvt_flags_o = s5_flags_q;

endmodule
