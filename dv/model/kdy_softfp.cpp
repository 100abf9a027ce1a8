// Bit-exact IEEE 754 arithmetic for the model
#include "kdy_softfp.h"

#include <cmath>

namespace kdy {
namespace fp {

namespace {

using u128 = unsigned __int128;

struct Parts {
  bool sign = false;
  unsigned exponent = 0;  // biased field
  uint64_t fraction = 0;
};

// Finite value (-1)^sign x sig x 2^exp
struct Exact {
  bool sign = false;
  u128 sig = 0;
  int exp = 0;
};

int bias(const Format& f) { return (1 << (f.exponent_bits - 1)) - 1; }
unsigned top_exponent(const Format& f) { return (1u << f.exponent_bits) - 1; }
uint64_t fraction_mask(const Format& f) { return (1ull << f.fraction_bits) - 1; }

Parts unpack(const Format& f, uint64_t a) {
  Parts p;
  p.sign = (a >> (f.width - 1)) & 1;
  p.exponent = unsigned(a >> f.fraction_bits) & top_exponent(f);
  p.fraction = a & fraction_mask(f);
  return p;
}

uint64_t pack(const Format& f, bool sign, uint64_t exponent, uint64_t fraction) {
  return (uint64_t(sign) << (f.width - 1)) | (exponent << f.fraction_bits) | fraction;
}

bool is_inf(const Format& f, uint64_t a) {
  Parts p = unpack(f, a);
  return p.exponent == top_exponent(f) && p.fraction == 0;
}

bool is_zero(const Format& f, uint64_t a) {
  Parts p = unpack(f, a);
  return p.exponent == 0 && p.fraction == 0;
}

bool sign_of(const Format& f, uint64_t a) { return (a >> (f.width - 1)) & 1; }

uint64_t infinity(const Format& f, bool sign) { return pack(f, sign, top_exponent(f), 0); }
uint64_t zero(const Format& f, bool sign) { return pack(f, sign, 0, 0); }

// Exact value of a finite nonzero operand
Exact exact(const Format& f, uint64_t a) {
  Parts p = unpack(f, a);
  Exact x;
  x.sign = p.sign;
  if (p.exponent == 0) {
    x.sig = p.fraction;
    x.exp = 1 - bias(f) - int(f.fraction_bits);
  } else {
    x.sig = p.fraction | (1ull << f.fraction_bits);
    x.exp = int(p.exponent) - bias(f) - int(f.fraction_bits);
  }
  return x;
}

int msb(u128 value) {
  int position = -1;
  while (value) {
    value >>= 1;
    ++position;
  }
  return position;
}

// Shift right, folding every lost bit into bit 0
u128 shift_jam(u128 value, int amount) {
  if (amount <= 0) return value;
  if (amount >= 128) return value != 0;
  u128 lost = value & ((u128(1) << amount) - 1);
  return (value >> amount) | (lost != 0);
}

struct Rounded {
  u128 keep;
  bool inexact;
};

// Rounds sig x 2^exp to a multiple of 2^quantum
Rounded round_at(const Exact& x, int quantum, int rm) {
  Rounded r;
  int shift = quantum - x.exp;
  if (shift <= 0) {
    r.keep = x.sig << -shift;
    r.inexact = false;
    return r;
  }
  bool round_bit, sticky;
  if (shift > 128) {
    r.keep = 0;
    round_bit = false;
    sticky = x.sig != 0;
  } else if (shift == 128) {
    r.keep = 0;
    round_bit = (x.sig >> 127) & 1;
    sticky = (x.sig & ((u128(1) << 127) - 1)) != 0;
  } else {
    r.keep = x.sig >> shift;
    round_bit = (x.sig >> (shift - 1)) & 1;
    sticky = shift > 1 && (x.sig & ((u128(1) << (shift - 1)) - 1)) != 0;
  }
  r.inexact = round_bit || sticky;

  bool increment = false;
  switch (rm) {
    case RNE: increment = round_bit && (sticky || (r.keep & 1)); break;
    case RTZ: break;
    case RDN: increment = r.inexact && x.sign; break;
    case RUP: increment = r.inexact && !x.sign; break;
    case RMM: increment = round_bit; break;
    case ROD:
      if (r.inexact) r.keep |= 1;
      break;
  }
  if (increment) r.keep += 1;
  return r;
}

uint64_t overflow_result(const Format& f, bool sign, int rm) {
  bool to_infinity = rm == RNE || rm == RMM || (rm == RDN && sign) || (rm == RUP && !sign);
  if (to_infinity) return infinity(f, sign);
  return pack(f, sign, top_exponent(f) - 1, fraction_mask(f));
}

// Rounds a finite nonzero exact value into the format
uint64_t round_pack(const Format& f, const Exact& x, int rm, uint8_t& flags) {
  int precision = int(f.fraction_bits) + 1;
  int emin = 1 - bias(f);
  int leading = msb(x.sig) + x.exp;
  int quantum_normal = leading - (precision - 1);
  int quantum = quantum_normal < emin - (precision - 1) ? emin - (precision - 1) : quantum_normal;

  Rounded r = round_at(x, quantum, rm);
  if (r.keep >> precision) {
    r.keep >>= 1;
    quantum += 1;
  }

  // Tininess after rounding, with an unbounded exponent
  if (leading < emin && r.inexact) {
    Rounded unbounded = round_at(x, quantum_normal, rm);
    bool carried = (unbounded.keep >> precision) != 0;
    bool tiny = !(leading == emin - 1 && carried);
    if (tiny) flags |= kUf;
  }
  if (r.inexact) flags |= kNx;

  if (r.keep == 0) return zero(f, x.sign);
  if (!(r.keep >> (precision - 1))) return pack(f, x.sign, 0, uint64_t(r.keep));
  int biased = quantum + (precision - 1) + bias(f);
  if (biased >= int(top_exponent(f))) {
    flags |= kOf | kNx;
    return overflow_result(f, x.sign, rm);
  }
  return pack(f, x.sign, uint64_t(biased), uint64_t(r.keep) & fraction_mask(f));
}

// Normalizes to the leading bit at position 125
Exact normalize_high(Exact x) {
  int shift = 125 - msb(x.sig);
  x.sig <<= shift;
  x.exp -= shift;
  return x;
}

// Sum of two finite nonzero values; a zero sig marks exact cancellation
Exact add_exact(Exact a, Exact b) {
  a = normalize_high(a);
  b = normalize_high(b);
  if (b.exp > a.exp || (b.exp == a.exp && b.sig > a.sig)) {
    Exact t = a;
    a = b;
    b = t;
  }
  b.sig = shift_jam(b.sig, a.exp - b.exp);
  Exact r;
  r.sign = a.sign;
  r.exp = a.exp;
  r.sig = a.sign == b.sign ? a.sig + b.sig : a.sig - b.sig;
  return r;
}

uint64_t exact_zero_sum(const Format& f, bool sign_a, bool sign_b, int rm) {
  if (sign_a == sign_b) return zero(f, sign_a);
  return zero(f, rm == RDN);
}

uint64_t nan_result(const Format& f, uint8_t& flags, bool invalid) {
  if (invalid) flags |= kNv;
  return canonical_nan(f);
}

uint64_t flip(const Format& f, uint64_t a) { return a ^ (1ull << (f.width - 1)); }

u128 isqrt(u128 value, bool& exact_root) {
  u128 root = 0;
  u128 bit = u128(1) << 126;
  u128 rest = value;
  while (bit > rest) bit >>= 2;
  while (bit) {
    if (rest >= root + bit) {
      rest -= root + bit;
      root = (root >> 1) + bit;
    } else {
      root >>= 1;
    }
    bit >>= 2;
  }
  exact_root = rest == 0;
  return root;
}

// Leading zeros of a subnormal fraction within the fraction field
int fraction_leading_zeros(const Format& f, uint64_t fraction) {
  int count = 0;
  for (int bit = int(f.fraction_bits) - 1; bit >= 0 && !((fraction >> bit) & 1); --bit) ++count;
  return count;
}

// Estimate tables of RVV 1.0, each entry rounded from the midpoint of its input interval
struct EstimateTables {
  uint8_t reciprocal[128];
  uint8_t root[128];
  EstimateTables() {
    for (int i = 0; i < 128; ++i)
      reciprocal[i] = uint8_t(std::floor((2.0 / (1.0 + (i + 0.5) / 128.0) - 1.0) * 128.0 + 0.5));
    for (int i = 0; i < 128; ++i) {
      double scale = (i >> 6) ? 1.0 : 2.0;
      double input = scale * (1.0 + ((i & 63) + 0.5) / 64.0);
      root[i] = uint8_t(std::floor((2.0 / std::sqrt(input) - 1.0) * 128.0 + 0.5));
    }
  }
};

const EstimateTables& tables() {
  static const EstimateTables instance;
  return instance;
}

}  // namespace

uint64_t canonical_nan(const Format& f) {
  return pack(f, false, top_exponent(f), 1ull << (f.fraction_bits - 1));
}

bool is_nan(const Format& f, uint64_t a) {
  Parts p = unpack(f, a);
  return p.exponent == top_exponent(f) && p.fraction != 0;
}

bool is_signaling(const Format& f, uint64_t a) {
  return is_nan(f, a) && !((a >> (f.fraction_bits - 1)) & 1);
}

uint64_t add(const Format& f, uint64_t a, uint64_t b, int rm, uint8_t& flags) {
  if (is_nan(f, a) || is_nan(f, b)) return nan_result(f, flags, is_signaling(f, a) || is_signaling(f, b));
  if (is_inf(f, a) && is_inf(f, b) && sign_of(f, a) != sign_of(f, b)) return nan_result(f, flags, true);
  if (is_inf(f, a)) return a;
  if (is_inf(f, b)) return b;
  if (is_zero(f, a) && is_zero(f, b)) return exact_zero_sum(f, sign_of(f, a), sign_of(f, b), rm);
  if (is_zero(f, a)) return b;
  if (is_zero(f, b)) return a;
  Exact sum = add_exact(exact(f, a), exact(f, b));
  if (sum.sig == 0) return zero(f, rm == RDN);
  return round_pack(f, sum, rm, flags);
}

uint64_t sub(const Format& f, uint64_t a, uint64_t b, int rm, uint8_t& flags) {
  if (is_nan(f, b)) return add(f, a, b, rm, flags);
  return add(f, a, flip(f, b), rm, flags);
}

uint64_t mul(const Format& f, uint64_t a, uint64_t b, int rm, uint8_t& flags) {
  if (is_nan(f, a) || is_nan(f, b)) return nan_result(f, flags, is_signaling(f, a) || is_signaling(f, b));
  bool sign = sign_of(f, a) != sign_of(f, b);
  if ((is_inf(f, a) && is_zero(f, b)) || (is_zero(f, a) && is_inf(f, b))) return nan_result(f, flags, true);
  if (is_inf(f, a) || is_inf(f, b)) return infinity(f, sign);
  if (is_zero(f, a) || is_zero(f, b)) return zero(f, sign);
  Exact x = exact(f, a), y = exact(f, b);
  Exact product;
  product.sign = sign;
  product.sig = x.sig * y.sig;
  product.exp = x.exp + y.exp;
  return round_pack(f, product, rm, flags);
}

uint64_t fma(const Format& f, uint64_t a, uint64_t b, uint64_t c, int rm, uint8_t& flags) {
  bool invalid_product = (is_inf(f, a) && is_zero(f, b)) || (is_zero(f, a) && is_inf(f, b));
  if (is_nan(f, a) || is_nan(f, b) || is_nan(f, c))
    return nan_result(f, flags, is_signaling(f, a) || is_signaling(f, b) || is_signaling(f, c) || invalid_product);
  if (invalid_product) return nan_result(f, flags, true);

  bool product_sign = sign_of(f, a) != sign_of(f, b);
  if (is_inf(f, a) || is_inf(f, b)) {
    if (is_inf(f, c) && sign_of(f, c) != product_sign) return nan_result(f, flags, true);
    return infinity(f, product_sign);
  }
  if (is_inf(f, c)) return c;

  bool product_zero = is_zero(f, a) || is_zero(f, b);
  if (product_zero && is_zero(f, c)) return exact_zero_sum(f, product_sign, sign_of(f, c), rm);
  if (product_zero) return c;

  Exact x = exact(f, a), y = exact(f, b);
  Exact product;
  product.sign = product_sign;
  product.sig = x.sig * y.sig;
  product.exp = x.exp + y.exp;
  if (is_zero(f, c)) return round_pack(f, product, rm, flags);
  Exact sum = add_exact(product, exact(f, c));
  if (sum.sig == 0) return zero(f, rm == RDN);
  return round_pack(f, sum, rm, flags);
}

uint64_t div(const Format& f, uint64_t a, uint64_t b, int rm, uint8_t& flags) {
  if (is_nan(f, a) || is_nan(f, b)) return nan_result(f, flags, is_signaling(f, a) || is_signaling(f, b));
  bool sign = sign_of(f, a) != sign_of(f, b);
  if ((is_inf(f, a) && is_inf(f, b)) || (is_zero(f, a) && is_zero(f, b))) return nan_result(f, flags, true);
  if (is_inf(f, a)) return infinity(f, sign);
  if (is_inf(f, b)) return zero(f, sign);
  if (is_zero(f, b)) {
    flags |= kDz;
    return infinity(f, sign);
  }
  if (is_zero(f, a)) return zero(f, sign);

  // Quotient of significands normalized to bit 52, with 74 extra bits
  Exact x = exact(f, a), y = exact(f, b);
  int shift_x = 52 - msb(x.sig), shift_y = 52 - msb(y.sig);
  u128 dividend = (x.sig << shift_x) << 74;
  u128 divisor = y.sig << shift_y;
  Exact q;
  q.sign = sign;
  q.sig = dividend / divisor;
  bool remainder = (dividend % divisor) != 0;
  q.exp = (x.exp - shift_x) - (y.exp - shift_y) - 74;
  q.sig = (q.sig << 1) | remainder;
  q.exp -= 1;
  return round_pack(f, q, rm, flags);
}

uint64_t sqrt(const Format& f, uint64_t a, int rm, uint8_t& flags) {
  if (is_nan(f, a)) return nan_result(f, flags, is_signaling(f, a));
  if (is_zero(f, a)) return a;
  if (sign_of(f, a)) return nan_result(f, flags, true);
  if (is_inf(f, a)) return a;

  // Root of the significand with 120 bits, the exponent made even
  Exact x = exact(f, a);
  int shift = 53 - msb(x.sig);
  u128 sig = x.sig << shift;
  int exp = x.exp - shift;
  if (exp & 1) {
    sig <<= 1;
    exp -= 1;
  }
  sig <<= 66;
  exp -= 66;
  bool exact_root;
  Exact root;
  root.sig = isqrt(sig, exact_root);
  root.exp = exp / 2;
  root.sig = (root.sig << 1) | !exact_root;
  root.exp -= 1;
  return round_pack(f, root, rm, flags);
}

uint64_t min(const Format& f, uint64_t a, uint64_t b, uint8_t& flags) {
  if (is_signaling(f, a) || is_signaling(f, b)) flags |= kNv;
  if (is_nan(f, a) && is_nan(f, b)) return canonical_nan(f);
  if (is_nan(f, a)) return b;
  if (is_nan(f, b)) return a;
  uint8_t unused = 0;
  if (is_zero(f, a) && is_zero(f, b)) return sign_of(f, a) ? a : b;
  return less(f, a, b, unused) ? a : b;
}

uint64_t max(const Format& f, uint64_t a, uint64_t b, uint8_t& flags) {
  if (is_signaling(f, a) || is_signaling(f, b)) flags |= kNv;
  if (is_nan(f, a) && is_nan(f, b)) return canonical_nan(f);
  if (is_nan(f, a)) return b;
  if (is_nan(f, b)) return a;
  uint8_t unused = 0;
  if (is_zero(f, a) && is_zero(f, b)) return sign_of(f, a) ? b : a;
  return less(f, a, b, unused) ? b : a;
}

bool equal(const Format& f, uint64_t a, uint64_t b, uint8_t& flags) {
  if (is_nan(f, a) || is_nan(f, b)) {
    if (is_signaling(f, a) || is_signaling(f, b)) flags |= kNv;
    return false;
  }
  if (is_zero(f, a) && is_zero(f, b)) return true;
  return a == b;
}

// Orders finite and infinite values as signed magnitudes
static bool ordered_less(const Format& f, uint64_t a, uint64_t b, bool or_equal) {
  if (is_zero(f, a) && is_zero(f, b)) return or_equal;
  bool sa = sign_of(f, a), sb = sign_of(f, b);
  uint64_t magnitude_mask = (f.width == 64 ? ~0ull : (1ull << f.width) - 1) >> 1;
  uint64_t ma = a & magnitude_mask, mb = b & magnitude_mask;
  if (a == b) return or_equal;
  if (sa != sb) return sa;
  return sa ? ma > mb : ma < mb;
}

bool less(const Format& f, uint64_t a, uint64_t b, uint8_t& flags) {
  if (is_nan(f, a) || is_nan(f, b)) {
    flags |= kNv;
    return false;
  }
  return ordered_less(f, a, b, false);
}

bool less_equal(const Format& f, uint64_t a, uint64_t b, uint8_t& flags) {
  if (is_nan(f, a) || is_nan(f, b)) {
    flags |= kNv;
    return false;
  }
  return ordered_less(f, a, b, true);
}

unsigned classify(const Format& f, uint64_t a) {
  Parts p = unpack(f, a);
  if (is_nan(f, a)) return is_signaling(f, a) ? 1u << 8 : 1u << 9;
  if (is_inf(f, a)) return p.sign ? 1u << 0 : 1u << 7;
  if (is_zero(f, a)) return p.sign ? 1u << 3 : 1u << 4;
  if (p.exponent == 0) return p.sign ? 1u << 2 : 1u << 5;
  return p.sign ? 1u << 1 : 1u << 6;
}

uint64_t to_int(const Format& f, uint64_t a, unsigned int_bits, bool is_signed, int rm, uint8_t& flags) {
  uint64_t mask = int_bits >= 64 ? ~0ull : (1ull << int_bits) - 1;
  uint64_t max_value = is_signed ? mask >> 1 : mask;
  uint64_t min_value = is_signed ? (~(mask >> 1)) & mask : 0;
  if (is_nan(f, a)) {
    flags |= kNv;
    return max_value;
  }
  bool sign = sign_of(f, a);
  if (is_inf(f, a)) {
    flags |= kNv;
    return sign ? min_value : max_value;
  }
  if (is_zero(f, a)) return 0;

  // Round the magnitude to an integer, in 128 bits
  Exact x = exact(f, a);
  u128 magnitude;
  bool inexact = false;
  if (x.exp >= 0) {
    if (msb(x.sig) + x.exp >= 100) {
      flags |= kNv;
      return sign ? min_value : max_value;
    }
    magnitude = x.sig << x.exp;
  } else {
    Rounded r = round_at(x, 0, rm);
    magnitude = r.keep;
    inexact = r.inexact;
  }

  // Saturate out-of-range results without NX
  u128 limit = sign ? (is_signed ? u128(mask >> 1) + 1 : 0) : u128(max_value);
  if (magnitude > limit) {
    flags |= kNv;
    return sign ? min_value : max_value;
  }
  if (inexact) flags |= kNx;
  uint64_t value = uint64_t(magnitude);
  return (sign ? (0 - value) : value) & mask;
}

uint64_t from_int(const Format& f, uint64_t value, unsigned int_bits, bool is_signed, int rm, uint8_t& flags) {
  uint64_t mask = int_bits >= 64 ? ~0ull : (1ull << int_bits) - 1;
  value &= mask;
  Exact x;
  if (is_signed && int_bits < 64 && ((value >> (int_bits - 1)) & 1)) value |= ~mask;
  x.sign = is_signed && int64_t(value) < 0;
  x.sig = x.sign ? u128(0 - value) : u128(value);
  if (is_signed && int_bits < 64) x.sig &= u128(~0ull);
  x.exp = 0;
  if (x.sig == 0) return zero(f, false);
  return round_pack(f, x, rm, flags);
}

uint64_t convert(const Format& from, const Format& to, uint64_t a, int rm, uint8_t& flags) {
  if (is_nan(from, a)) return nan_result(to, flags, is_signaling(from, a));
  bool sign = sign_of(from, a);
  if (is_inf(from, a)) return infinity(to, sign);
  if (is_zero(from, a)) return zero(to, sign);
  return round_pack(to, exact(from, a), rm, flags);
}

uint64_t rec7(const Format& f, uint64_t a, int rm, uint8_t& flags) {
  Parts p = unpack(f, a);
  if (is_nan(f, a)) return nan_result(f, flags, is_signaling(f, a));
  if (is_inf(f, a)) return zero(f, p.sign);
  if (is_zero(f, a)) {
    flags |= kDz;
    return infinity(f, p.sign);
  }

  // Normalize a subnormal input; two or more leading zeros overflow
  int exponent = int(p.exponent);
  uint64_t fraction = p.fraction;
  if (exponent == 0) {
    int zeros = fraction_leading_zeros(f, fraction);
    if (zeros >= 2) {
      flags |= kOf | kNx;
      return overflow_result(f, p.sign, rm);
    }
    exponent = -zeros;
    fraction = (fraction << (zeros + 1)) & fraction_mask(f);
  }

  unsigned index = unsigned(fraction >> (f.fraction_bits - 7));
  uint64_t out_fraction = uint64_t(tables().reciprocal[index]) << (f.fraction_bits - 7);
  int out_exponent = 2 * bias(f) - 1 - exponent;
  if (out_exponent <= 0) {
    out_fraction = (out_fraction >> 1) | (1ull << (f.fraction_bits - 1));
    if (out_exponent < 0) out_fraction >>= 1;
    out_exponent = 0;
  }
  return pack(f, p.sign, uint64_t(out_exponent), out_fraction);
}

uint64_t rsqrt7(const Format& f, uint64_t a, uint8_t& flags) {
  Parts p = unpack(f, a);
  if (is_nan(f, a)) return nan_result(f, flags, is_signaling(f, a));
  if (is_zero(f, a)) {
    flags |= kDz;
    return infinity(f, p.sign);
  }
  if (p.sign) return nan_result(f, flags, true);
  if (is_inf(f, a)) return zero(f, false);

  int exponent = int(p.exponent);
  uint64_t fraction = p.fraction;
  if (exponent == 0) {
    int zeros = fraction_leading_zeros(f, fraction);
    exponent = -zeros;
    fraction = (fraction << (zeros + 1)) & fraction_mask(f);
  }

  unsigned index = unsigned(((exponent & 1) << 6) | (fraction >> (f.fraction_bits - 6)));
  uint64_t out_fraction = uint64_t(tables().root[index]) << (f.fraction_bits - 7);
  int numerator = 3 * bias(f) - 1 - exponent;
  int out_exponent = numerator >= 0 ? numerator / 2 : -((1 - numerator) / 2);
  return pack(f, false, uint64_t(out_exponent), out_fraction);
}

}  // namespace fp
}  // namespace kdy
