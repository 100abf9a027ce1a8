// Arithmetic model internals
#ifndef KDY_MODEL_ARITH_H
#define KDY_MODEL_ARITH_H

#include <cstdint>

namespace kdy {

using Wide = unsigned __int128;
using SignedWide = __int128;

enum class ArithOp {
  Saddu, Sadd, Ssubu, Ssub, Smul, Ssrl, Ssra, Nsrl, Nsra, Nclipu, Nclip,
  Aaddu, Aadd, Asubu, Asub,
  Divu, Div, Remu, Rem,
  Mulhu, Mul, Mulhsu, Mulh, Madd, Nmsub, Macc, Nmsac,
  Waddu, Wadd, Wsubu, Wsub, WadduW, WaddW, WsubuW, WsubW,
  Wmulu, Wmulsu, Wmul, Wmaccu, Wmacc, Wmaccus, Wmaccsu
};

// Element widths relative to SEW
enum class Shape { Single, Widen, WidenWide, Narrow };

// Rounding increment of v >> shift under vxrm (0 rnu, 1 rne, 2 rdn, 3 rod)
unsigned rounding_increment(Wide v, unsigned shift, unsigned vxrm);

// Right shift of an unsigned or signed value with vxrm rounding
Wide round_shift_unsigned(Wide v, unsigned shift, unsigned vxrm);
SignedWide round_shift_signed(SignedWide v, unsigned shift, unsigned vxrm);

// Fixed-point operations; a and b are SEW bits, or 2 x SEW for the
// narrowing source a. Set *saturated when the result was clipped.
uint64_t fixed_point(ArithOp op, uint64_t a, uint64_t b, unsigned sew,
                     unsigned vxrm, bool* saturated);

// Multiply, divide and widening operations; c is the old destination
uint64_t multiply_divide(ArithOp op, uint64_t a, uint64_t b, uint64_t c,
                         unsigned sew);

}  // namespace kdy

#endif
