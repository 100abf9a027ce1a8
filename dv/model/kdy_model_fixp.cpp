// Fixed-point arithmetic
#include "kdy_model_arith.h"
#include "kdy_model_util.h"

namespace kdy {

unsigned rounding_increment(Wide v, unsigned shift, unsigned vxrm) {
  if (shift == 0) return 0;
  unsigned half = unsigned(v >> (shift - 1)) & 1;
  bool below_half = shift >= 2 && (v & ((Wide(1) << (shift - 1)) - 1)) != 0;
  unsigned lsb = unsigned(v >> shift) & 1;
  switch (vxrm & 3) {
    case 0: return half;
    case 1: return half & unsigned(below_half || lsb);
    case 2: return 0;
    default: return unsigned(!lsb && (half || below_half));
  }
}

Wide round_shift_unsigned(Wide v, unsigned shift, unsigned vxrm) {
  return (v >> shift) + rounding_increment(v, shift, vxrm);
}

SignedWide round_shift_signed(SignedWide v, unsigned shift, unsigned vxrm) {
  return (v >> shift) + rounding_increment(Wide(v), shift, vxrm);
}

namespace {

uint64_t clip_unsigned(Wide v, unsigned bits, bool* saturated) {
  Wide max = width_mask(bits);
  if (v > max) {
    *saturated = true;
    return uint64_t(max);
  }
  return uint64_t(v);
}

uint64_t clip_signed(SignedWide v, unsigned bits, bool* saturated) {
  SignedWide max = SignedWide(width_mask(bits - 1));
  SignedWide min = -max - 1;
  if (v > max || v < min) {
    *saturated = true;
    v = v > max ? max : min;
  }
  return uint64_t(v) & width_mask(bits);
}

}  // namespace

uint64_t fixed_point(ArithOp op, uint64_t a, uint64_t b, unsigned sew,
                     unsigned vxrm, bool* saturated) {
  uint64_t mask = width_mask(sew);
  unsigned wide_bits = 2 * sew;
  SignedWide sa = SignedWide(int64_t(sign_extend(a, sew)));
  SignedWide sb = SignedWide(int64_t(sign_extend(b, sew)));
  Wide ua = a & mask, ub = b & mask;
  unsigned amount = unsigned(b & (sew - 1));
  unsigned narrow_amount = unsigned(b & (wide_bits - 1));

  switch (op) {
    // Saturating add and subtract
    case ArithOp::Saddu: return clip_unsigned(ua + ub, sew, saturated);
    case ArithOp::Sadd: return clip_signed(sa + sb, sew, saturated);
    case ArithOp::Ssubu:
      if (ua < ub) {
        *saturated = true;
        return 0;
      }
      return uint64_t(ua - ub);
    case ArithOp::Ssub: return clip_signed(sa - sb, sew, saturated);

    // Averaging add and subtract
    case ArithOp::Aaddu: return uint64_t(round_shift_unsigned(ua + ub, 1, vxrm)) & mask;
    case ArithOp::Aadd: return uint64_t(round_shift_signed(sa + sb, 1, vxrm)) & mask;
    case ArithOp::Asubu:
      return uint64_t(round_shift_signed(SignedWide(ua) - SignedWide(ub), 1, vxrm)) & mask;
    case ArithOp::Asub: return uint64_t(round_shift_signed(sa - sb, 1, vxrm)) & mask;

    // Fractional multiply
    case ArithOp::Smul:
      return clip_signed(round_shift_signed(sa * sb, sew - 1, vxrm), sew, saturated);

    // Scaling shifts
    case ArithOp::Ssrl: return uint64_t(round_shift_unsigned(ua, amount, vxrm)) & mask;
    case ArithOp::Ssra: return uint64_t(round_shift_signed(sa, amount, vxrm)) & mask;

    // Narrowing shifts and clips read a 2 x SEW source
    case ArithOp::Nsrl:
      return uint64_t((a & width_mask(wide_bits)) >> narrow_amount) & mask;
    case ArithOp::Nsra:
      return uint64_t(int64_t(sign_extend(a, wide_bits)) >> narrow_amount) & mask;
    case ArithOp::Nclipu:
      return clip_unsigned(
          round_shift_unsigned(a & width_mask(wide_bits), narrow_amount, vxrm), sew,
          saturated);
    case ArithOp::Nclip:
      return clip_signed(round_shift_signed(SignedWide(int64_t(sign_extend(a, wide_bits))),
                                            narrow_amount, vxrm),
                         sew, saturated);
    default: return 0;
  }
}

}  // namespace kdy
