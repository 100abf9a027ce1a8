// Integer lane

module kdy_alu_lane (
    op_i,
    sew_i,
    vm_i,
    vxrm_i,
    a_i,
    b_i,
    v0_byte_i,
    res_o,
    flag_o,
    inc_o,
    sat_hi_o,
    sat_lo_o
);

  // Shared tables define more constants than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  `include "kdy_uop.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [KDY_ISS_OP_W-1:0] op_i;
  input wire [1:0] sew_i;
  input wire vm_i;
  input wire [1:0] vxrm_i;
  input wire [KDY_ELEN-1:0] a_i;
  input wire [KDY_ELEN-1:0] b_i;
  input wire [7:0] v0_byte_i;
  output reg [KDY_ELEN-1:0] res_o;
  output reg [7:0] flag_o;
  output reg [7:0] inc_o;
  output reg [7:0] sat_hi_o;
  output reg [7:0] sat_lo_o;

  localparam BYTES = 8;

  integer j;
  integer k;
  integer bit_idx;
  integer stage;

  // Element layout per byte
  reg [2:0] elem_mask;
  reg [BYTES-1:0] byte_start;
  reg [2:0] top_of[0:BYTES-1];

  always @* begin
    elem_mask = (3'd1 << sew_i) - 3'd1;
    for (j = 0; j < BYTES; j = j + 1) begin
      byte_start[j] = ((j[2:0] & elem_mask) == 3'd0);
      top_of[j]     = j[2:0] | elem_mask;
    end
  end

  // Decode
  wire op_add = (op_i == KDY_ALU_ADD) | (op_i == KDY_ALU_ADC) | (op_i == KDY_ALU_MADC) |
                (op_i == KDY_ALU_SADDU) | (op_i == KDY_ALU_SADD) |
                (op_i == KDY_ALU_AADDU) | (op_i == KDY_ALU_AADD);
  wire op_rsub = (op_i == KDY_ALU_RSUB);
  wire op_sbc = (op_i == KDY_ALU_SBC) | (op_i == KDY_ALU_MSBC);
  wire op_cin  = (op_i == KDY_ALU_ADC) | (op_i == KDY_ALU_SBC) |
                 (op_i == KDY_ALU_MADC) | (op_i == KDY_ALU_MSBC);
  wire op_signed = (op_i == KDY_ALU_MIN) | (op_i == KDY_ALU_MAX) |
                   (op_i == KDY_ALU_MSLT) | (op_i == KDY_ALU_MSLE) |
                   (op_i == KDY_ALU_MSGT);
  wire op_avg = (op_i == KDY_ALU_AADDU) | (op_i == KDY_ALU_AADD) |
                (op_i == KDY_ALU_ASUBU) | (op_i == KDY_ALU_ASUB);
  wire op_fx_signed = (op_i == KDY_ALU_SADD) | (op_i == KDY_ALU_SSUB) |
                      (op_i == KDY_ALU_AADD) | (op_i == KDY_ALU_ASUB);
  wire op_scale = (op_i == KDY_ALU_SSRL) | (op_i == KDY_ALU_SSRA);
  wire op_rol = (op_i == KDY_ALU_ROL);
  wire op_ror = (op_i == KDY_ALU_ROR);

  // Build the spaced adder operands
  reg [71:0] add_x;
  reg [71:0] add_y;
  reg [72:0] add_sum;
  reg elem_cin;
  reg [63:0] x_src;
  reg [63:0] y_src;

  always @* begin
    x_src = op_rsub ? b_i : a_i;
    y_src = op_rsub ? ~a_i : (op_add ? b_i : ~b_i);
    for (j = 0; j < BYTES; j = j + 1) begin
      // A spacer bit below each byte kills, injects or passes the carry
      if (op_cin && !vm_i) begin
        elem_cin = op_sbc ? ~v0_byte_i[j] : v0_byte_i[j];
      end else begin
        elem_cin = ~op_add;
      end
      add_x[9*j]      = byte_start[j] ? elem_cin : 1'b1;
      add_y[9*j]      = byte_start[j] ? elem_cin : 1'b0;
      add_x[9*j+1+:8] = x_src[8*j+:8];
      add_y[9*j+1+:8] = y_src[8*j+:8];
    end
    add_sum = {1'b0, add_x} + {1'b0, add_y};
  end

  // Carry, equality and order per byte
  reg [BYTES-1:0] carry_out;
  reg [BYTES-1:0] eq_run;
  reg [BYTES-1:0] ltu_top;
  reg [BYTES-1:0] lt_top;
  reg [BYTES-1:0] less_byte;
  reg [     63:0] sum;

  always @* begin
    for (j = 0; j < BYTES; j = j + 1) begin
      sum[8*j+:8] = add_sum[9*j+1+:8];
      if (j == BYTES - 1) begin
        carry_out[j] = add_sum[72];
      end else begin
        carry_out[j] = add_sum[9*(j+1)];
      end
      if (j == 0) begin
        eq_run[j] = (a_i[7:0] == b_i[7:0]);
      end else begin
        eq_run[j] = (a_i[8*j+:8] == b_i[8*j+:8]) & (byte_start[j] | eq_run[j-1]);
      end
      ltu_top[j] = ~carry_out[j];
      lt_top[j]  = (a_i[8*j+7] ^ b_i[8*j+7]) ? a_i[8*j+7] : ltu_top[j];
    end
    for (j = 0; j < BYTES; j = j + 1) begin
      less_byte[j] = op_signed ? lt_top[top_of[j]] : ltu_top[top_of[j]];
    end
  end

  // Shift amount per byte, from the low bits of its element. A rotate
  // shifts both ways, by the amount and by its complement to SEW, and ORs
  // the two results.
  reg [5:0] amount[0:BYTES-1];
  reg [5:0] amount_left[0:BYTES-1];
  reg [5:0] amount_mask;
  reg [5:0] amount_rest;
  reg [BYTES-1:0] sign_fill;
  reg [2:0] base_byte;

  always @* begin
    amount_mask = {sew_i == 2'd3, sew_i >= 2'd2, sew_i >= 2'd1, 3'b111};
    for (j = 0; j < BYTES; j = j + 1) begin
      base_byte = j[2:0] & ~elem_mask;
      amount_rest = (~b_i[{base_byte, 3'b000}+:6] + 6'd1) & amount_mask;
      amount[j] = b_i[{base_byte, 3'b000}+:6] & amount_mask;
      amount_left[j] = amount[j];
      if (op_rol) amount[j] = amount_rest;
      if (op_ror) amount_left[j] = amount_rest;
      sign_fill[j] = ((op_i == KDY_ALU_SRA) | (op_i == KDY_ALU_SSRA)) & a_i[8*top_of[j]+7];
    end
  end

  // Shift within elements, one power of two per stage
  reg [63:0] shl;
  reg [63:0] shr;
  reg [63:0] shl_next;
  reg [63:0] shr_next;
  reg [ 5:0] bit_pos;
  reg [ 5:0] elem_bits_m1;
  reg [ 5:0] below;
  reg [ 5:0] above;

  always @* begin
    shl = a_i;
    shr = a_i;
    elem_bits_m1 = {elem_mask, 3'b111};
    for (stage = 0; stage < 6; stage = stage + 1) begin
      for (bit_idx = 0; bit_idx < 64; bit_idx = bit_idx + 1) begin
        bit_pos = bit_idx[5:0] & elem_bits_m1;
        shl_next[bit_idx] = shl[bit_idx];
        shr_next[bit_idx] = shr[bit_idx];
        // Indices wrap only where the element edge already forces zero or fill
        below = bit_idx[5:0] - (6'd1 << stage);
        above = bit_idx[5:0] + (6'd1 << stage);
        if (amount_left[bit_idx>>3][stage]) begin
          if (bit_pos >= (6'd1 << stage)) begin
            shl_next[bit_idx] = shl[below];
          end else begin
            shl_next[bit_idx] = 1'b0;
          end
        end
        if (amount[bit_idx>>3][stage]) begin
          if ({1'b0, bit_pos} + (7'd1 << stage) <= {1'b0, elem_bits_m1}) begin
            shr_next[bit_idx] = shr[above];
          end else begin
            shr_next[bit_idx] = sign_fill[bit_idx>>3];
          end
        end
      end
      shl = shl_next;
      shr = shr_next;
    end
  end

  // Sum with one extra top bit per element, halved
  reg [BYTES-1:0] top_bit;
  reg [     63:0] avg;
  reg [      5:0] avg_pos;

  always @* begin
    for (j = 0; j < BYTES; j = j + 1) begin
      top_bit[j] = (op_fx_signed & x_src[8*j+7]) ^
                   (op_fx_signed ? y_src[8*j+7] : ~op_add) ^ carry_out[j];
    end
    for (bit_idx = 0; bit_idx < 64; bit_idx = bit_idx + 1) begin
      avg_pos = bit_idx[5:0] & elem_bits_m1;
      if (avg_pos == elem_bits_m1) begin
        avg[bit_idx] = top_bit[bit_idx>>3];
      end else begin
        avg[bit_idx] = sum[(bit_idx+1)&63];
      end
    end
  end

  // Reverse the bytes of each element, and the bits of each byte. Bytes
  // mirror within an aligned element by flipping the low index bits.
  reg [63:0] byte_rev;
  reg [63:0] bit_rev8;
  reg [63:0] bit_rev;
  reg [ 2:0] mirror_byte;

  always @* begin
    for (j = 0; j < BYTES; j = j + 1) begin
      mirror_byte = j[2:0] ^ elem_mask;
      byte_rev[8*j+:8] = a_i[{mirror_byte, 3'b000}+:8];
      for (k = 0; k < 8; k = k + 1) begin
        bit_rev8[8*j+k] = a_i[8*j+7-k];
        bit_rev[8*j+k]  = byte_rev[8*j+7-k];
      end
    end
  end

  // Count per byte the set bits for vcpop, or else the zeros above its
  // highest set bit while every higher byte of the element is zero. vctz
  // counts on the reversed element. The set bits are taken straight from A,
  // which keeps the reversal and the zero scan off the vcpop path.
  reg [63:0] count_src;
  reg [BYTES-1:0] byte_zero;
  reg [BYTES-1:0] above_zero;
  reg [3:0] lead_zeros;
  reg [1:0] ones_low;
  reg [1:0] ones_mid;
  reg [1:0] ones_high;
  reg [3:0] byte_count[0:BYTES-1];

  always @* begin
    count_src = (op_i == KDY_ALU_CTZ) ? bit_rev : a_i;
    for (j = 0; j < BYTES; j = j + 1) begin
      byte_zero[j] = (count_src[8*j+:8] == 8'd0);
    end
    for (j = 0; j < BYTES; j = j + 1) begin
      above_zero[j] = 1'b1;
      for (k = 0; k < BYTES; k = k + 1) begin
        if (k > j && k <= top_of[j]) above_zero[j] = above_zero[j] & byte_zero[k];
      end
      lead_zeros = 4'd8;
      for (k = 0; k < 8; k = k + 1) begin
        if (count_src[8*j+k]) lead_zeros = 4'd7 - k[3:0];
      end
      ones_low  = {1'b0, a_i[8*j]} + {1'b0, a_i[8*j+1]} + {1'b0, a_i[8*j+2]};
      ones_mid  = {1'b0, a_i[8*j+3]} + {1'b0, a_i[8*j+4]} + {1'b0, a_i[8*j+5]};
      ones_high = {1'b0, a_i[8*j+6]} + {1'b0, a_i[8*j+7]};
      if (op_i == KDY_ALU_CPOP) begin
        byte_count[j] = {2'd0, ones_low} + {2'd0, ones_mid} + {2'd0, ones_high};
      end else begin
        byte_count[j] = lead_zeros & {4{above_zero[j]}};
      end
    end
  end

  // Add the byte counts per element of 16, 32 and 64 bits. The wider sums
  // stay in carry-save form until one short add each.
  function [6:0] carry_word;
    input [6:0] x;
    input [6:0] y;
    input [6:0] z;
    begin
      carry_word = ((x & y) | (x & z) | (y & z)) << 1;
    end
  endfunction

  reg [6:0] count_word[0:BYTES-1];
  reg [4:0] pair_count[0:3];
  reg [6:0] part_sum;
  reg [6:0] part_carry;
  reg [6:0] quad_sum[0:1];
  reg [6:0] quad_carry[0:1];
  reg [6:0] quad_count[0:1];
  reg [6:0] join_sum;
  reg [6:0] join_carry;
  reg [6:0] full_sum;
  reg [6:0] full_carry;
  reg [6:0] full_count;

  always @* begin
    for (j = 0; j < BYTES; j = j + 1) begin
      count_word[j] = {3'd0, byte_count[j]};
    end
    for (j = 0; j < 4; j = j + 1) begin
      pair_count[j] = {1'b0, byte_count[2*j]} + {1'b0, byte_count[2*j+1]};
    end

    // Compress four byte counts to a sum and a carry word
    for (j = 0; j < 2; j = j + 1) begin
      part_sum = count_word[4*j] ^ count_word[4*j+1] ^ count_word[4*j+2];
      part_carry = carry_word(count_word[4*j], count_word[4*j+1], count_word[4*j+2]);
      quad_sum[j] = part_sum ^ part_carry ^ count_word[4*j+3];
      quad_carry[j] = carry_word(part_sum, part_carry, count_word[4*j+3]);
      quad_count[j] = quad_sum[j] + quad_carry[j];
    end

    // Compress the two quad words to one sum and carry
    join_sum   = quad_sum[0] ^ quad_carry[0] ^ quad_sum[1];
    join_carry = carry_word(quad_sum[0], quad_carry[0], quad_sum[1]);
    full_sum   = join_sum ^ join_carry ^ quad_carry[1];
    full_carry = carry_word(join_sum, join_carry, quad_carry[1]);
    full_count = full_sum + full_carry;
  end

  // Place each count in the low byte of its element
  reg [63:0] count_res;

  always @* begin
    count_res = 64'd0;
    case (sew_i)
      2'd0: begin
        for (j = 0; j < BYTES; j = j + 1) begin
          count_res[8*j+:8] = {4'd0, byte_count[j]};
        end
      end
      2'd1: begin
        for (j = 0; j < 4; j = j + 1) begin
          count_res[16*j+:8] = {3'd0, pair_count[j]};
        end
      end
      2'd2: begin
        for (j = 0; j < 2; j = j + 1) begin
          count_res[32*j+:8] = {1'b0, quad_count[j]};
        end
      end
      default: count_res[7:0] = {1'b0, full_count};
    endcase
  end

  // Select the element result
  always @* begin
    for (j = 0; j < BYTES; j = j + 1) begin
      case (op_i)
        KDY_ALU_AND: res_o[8*j+:8] = a_i[8*j+:8] & b_i[8*j+:8];
        KDY_ALU_ANDN: res_o[8*j+:8] = a_i[8*j+:8] & ~b_i[8*j+:8];
        KDY_ALU_OR: res_o[8*j+:8] = a_i[8*j+:8] | b_i[8*j+:8];
        KDY_ALU_XOR: res_o[8*j+:8] = a_i[8*j+:8] ^ b_i[8*j+:8];
        KDY_ALU_SLL: res_o[8*j+:8] = shl[8*j+:8];
        KDY_ALU_SRL, KDY_ALU_SRA, KDY_ALU_SSRL, KDY_ALU_SSRA: res_o[8*j+:8] = shr[8*j+:8];
        KDY_ALU_ROL, KDY_ALU_ROR: res_o[8*j+:8] = shl[8*j+:8] | shr[8*j+:8];
        KDY_ALU_REV8: res_o[8*j+:8] = byte_rev[8*j+:8];
        KDY_ALU_BREV8: res_o[8*j+:8] = bit_rev8[8*j+:8];
        KDY_ALU_BREV: res_o[8*j+:8] = bit_rev[8*j+:8];
        KDY_ALU_CLZ, KDY_ALU_CTZ, KDY_ALU_CPOP: res_o[8*j+:8] = count_res[8*j+:8];
        KDY_ALU_AADDU, KDY_ALU_AADD, KDY_ALU_ASUBU, KDY_ALU_ASUB: res_o[8*j+:8] = avg[8*j+:8];
        KDY_ALU_MINU, KDY_ALU_MIN: res_o[8*j+:8] = less_byte[j] ? a_i[8*j+:8] : b_i[8*j+:8];
        KDY_ALU_MAXU, KDY_ALU_MAX: res_o[8*j+:8] = less_byte[j] ? b_i[8*j+:8] : a_i[8*j+:8];
        KDY_ALU_MERGE: res_o[8*j+:8] = (vm_i | v0_byte_i[j]) ? b_i[8*j+:8] : a_i[8*j+:8];
        KDY_ALU_MV: res_o[8*j+:8] = b_i[8*j+:8];
        KDY_ALU_ZEXT2, KDY_ALU_ZEXT4, KDY_ALU_ZEXT8, KDY_ALU_SEXT2, KDY_ALU_SEXT4, KDY_ALU_SEXT8:
        res_o[8*j+:8] = a_i[8*j+:8];
        default: res_o[8*j+:8] = sum[8*j+:8];
      endcase
    end
  end

  // Mask bit per element, taken at its top byte
  reg [BYTES-1:0] flag_byte;
  reg             eq_top;
  reg             ltu_e;
  reg             lt_e;

  always @* begin
    for (j = 0; j < BYTES; j = j + 1) begin
      eq_top = eq_run[j];
      ltu_e  = ltu_top[j];
      lt_e   = lt_top[j];
      case (op_i)
        KDY_ALU_MSEQ: flag_byte[j] = eq_top;
        KDY_ALU_MSNE: flag_byte[j] = ~eq_top;
        KDY_ALU_MSLTU: flag_byte[j] = ltu_e;
        KDY_ALU_MSLT: flag_byte[j] = lt_e;
        KDY_ALU_MSLEU: flag_byte[j] = ltu_e | eq_top;
        KDY_ALU_MSLE: flag_byte[j] = lt_e | eq_top;
        KDY_ALU_MSGTU: flag_byte[j] = ~(ltu_e | eq_top);
        KDY_ALU_MSGT: flag_byte[j] = ~(lt_e | eq_top);
        KDY_ALU_MADC: flag_byte[j] = carry_out[j];
        KDY_ALU_MSBC: flag_byte[j] = ~carry_out[j];
        default: flag_byte[j] = 1'b0;
      endcase
    end
    flag_o = 8'd0;
    for (k = 0; k < BYTES; k = k + 1) begin
      case (sew_i)
        2'd0: flag_o[k] = flag_byte[k];
        2'd1: if (k < 4) flag_o[k] = flag_byte[2*k+1];
        2'd2: if (k < 2) flag_o[k] = flag_byte[4*k+3];
        default: if (k < 1) flag_o[k] = flag_byte[7];
      endcase
    end
  end

  // Bits shifted out by the scaling shifts
  reg [BYTES-1:0] half_byte;
  reg [BYTES-1:0] rest_byte;
  reg [     63:0] half_bits;
  reg [     63:0] rest_bits;
  reg [      5:0] out_pos;

  always @* begin
    for (bit_idx = 0; bit_idx < 64; bit_idx = bit_idx + 1) begin
      out_pos = bit_idx[5:0] & elem_bits_m1;
      half_bits[bit_idx] = a_i[bit_idx] & ({1'b0, out_pos} + 7'd1 == {1'b0, amount[bit_idx>>3]});
      rest_bits[bit_idx] = a_i[bit_idx] & ({1'b0, out_pos} + 7'd1 < {1'b0, amount[bit_idx>>3]});
    end
    for (j = 0; j < BYTES; j = j + 1) begin
      half_byte[j] = |half_bits[8*j+:8];
      rest_byte[j] = |rest_bits[8*j+:8];
    end
  end

  // Round by vxrm from the kept LSB, the half bit and the bits below it
  reg [2:0] low_byte;
  reg       keep_lsb;
  reg       half;
  reg       rest;

  always @* begin
    for (j = 0; j < BYTES; j = j + 1) begin
      low_byte = j[2:0] & ~elem_mask;
      half = 1'b0;
      rest = 1'b0;
      for (k = 0; k < BYTES; k = k + 1) begin
        if ((k[2:0] & ~elem_mask) == low_byte) begin
          half = half | half_byte[k];
          rest = rest | rest_byte[k];
        end
      end
      if (op_avg) begin
        keep_lsb = sum[8*low_byte+1];
        half = sum[8*low_byte];
        rest = 1'b0;
      end else begin
        keep_lsb = shr[8*low_byte];
      end
      case (vxrm_i)
        2'd0: inc_o[j] = half;
        2'd1: inc_o[j] = half & (rest | keep_lsb);
        2'd2: inc_o[j] = 1'b0;
        default: inc_o[j] = ~keep_lsb & (half | rest);
      endcase
      if (!(op_avg | op_scale)) inc_o[j] = 1'b0;
    end
  end

  // Saturating add and subtract overflow
  reg sign_a;
  reg sign_y;
  reg sign_sum;

  always @* begin
    for (j = 0; j < BYTES; j = j + 1) begin
      sign_a = x_src[8*top_of[j]+7];
      sign_y = y_src[8*top_of[j]+7];
      sign_sum = sum[8*top_of[j]+7];
      sat_hi_o[j] = 1'b0;
      sat_lo_o[j] = 1'b0;
      case (op_i)
        KDY_ALU_SADDU: sat_hi_o[j] = carry_out[top_of[j]];
        KDY_ALU_SSUBU: sat_lo_o[j] = ~carry_out[top_of[j]];
        KDY_ALU_SADD, KDY_ALU_SSUB: begin
          sat_hi_o[j] = (sign_a == sign_y) & sign_sum & ~sign_a;
          sat_lo_o[j] = (sign_a == sign_y) & ~sign_sum & sign_a;
        end
        default: ;
      endcase
    end
  end

endmodule
