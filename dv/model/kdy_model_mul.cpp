// Multiply, divide and widening arithmetic
#include "kdy_model_arith.h"
#include "kdy_model_util.h"

namespace kdy {

uint64_t multiply_divide(ArithOp op, uint64_t a, uint64_t b, uint64_t c,
                         unsigned sew) {
  uint64_t mask = width_mask(sew);
  unsigned wide_bits = 2 * sew;
  uint64_t wide_mask = width_mask(wide_bits);
  SignedWide sa = SignedWide(int64_t(sign_extend(a, sew)));
  SignedWide sb = SignedWide(int64_t(sign_extend(b, sew)));
  Wide ua = a & mask, ub = b & mask, uc = c & mask;
  SignedWide wide_a = SignedWide(int64_t(sign_extend(a, wide_bits)));
  SignedWide wide_c = SignedWide(int64_t(sign_extend(c, wide_bits)));
  int64_t most_negative = int64_t(sign_extend(uint64_t(1) << (sew - 1), sew));

  switch (op) {
    // Single-width multiply and multiply-add
    case ArithOp::Mul: return uint64_t(ua * ub) & mask;
    case ArithOp::Mulhu: return uint64_t((ua * ub) >> sew) & mask;
    case ArithOp::Mulh: return uint64_t((sa * sb) >> sew) & mask;
    case ArithOp::Mulhsu: return uint64_t((sa * SignedWide(ub)) >> sew) & mask;
    case ArithOp::Macc: return uint64_t(ua * ub + uc) & mask;
    case ArithOp::Nmsac: return uint64_t(uc - ua * ub) & mask;
    case ArithOp::Madd: return uint64_t(ub * uc + ua) & mask;
    case ArithOp::Nmsub: return uint64_t(ua - ub * uc) & mask;

    // Division by zero and overflow give the RISC-V results
    case ArithOp::Divu: return ub == 0 ? mask : uint64_t(ua / ub);
    case ArithOp::Remu: return ub == 0 ? uint64_t(ua) : uint64_t(ua % ub);
    case ArithOp::Div:
      if (sb == 0) return mask;
      if (sa == most_negative && sb == -1) return uint64_t(sa) & mask;
      return uint64_t(sa / sb) & mask;
    case ArithOp::Rem:
      if (sb == 0) return uint64_t(ua);
      if (sa == most_negative && sb == -1) return 0;
      return uint64_t(sa % sb) & mask;

    // Widening add and subtract
    case ArithOp::Waddu: return uint64_t(ua + ub) & wide_mask;
    case ArithOp::Wadd: return uint64_t(sa + sb) & wide_mask;
    case ArithOp::Wsubu: return uint64_t(ua - ub) & wide_mask;
    case ArithOp::Wsub: return uint64_t(sa - sb) & wide_mask;
    case ArithOp::WadduW: return uint64_t((a & wide_mask) + ub) & wide_mask;
    case ArithOp::WaddW: return uint64_t(wide_a + sb) & wide_mask;
    case ArithOp::WsubuW: return uint64_t((a & wide_mask) - ub) & wide_mask;
    case ArithOp::WsubW: return uint64_t(wide_a - sb) & wide_mask;

    // Widening multiply and multiply-add
    case ArithOp::Wmulu: return uint64_t(ua * ub) & wide_mask;
    case ArithOp::Wmulsu: return uint64_t(sa * SignedWide(ub)) & wide_mask;
    case ArithOp::Wmul: return uint64_t(sa * sb) & wide_mask;
    case ArithOp::Wmaccu: return uint64_t(ua * ub + Wide(c)) & wide_mask;
    case ArithOp::Wmacc: return uint64_t(sa * sb + wide_c) & wide_mask;
    case ArithOp::Wmaccsu: return uint64_t(sb * SignedWide(ua) + wide_c) & wide_mask;
    case ArithOp::Wmaccus: return uint64_t(SignedWide(ub) * sa + wide_c) & wide_mask;
    default: return 0;
  }
}

}  // namespace kdy
