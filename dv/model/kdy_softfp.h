// Bit-exact IEEE 754 arithmetic for the model
#ifndef KDY_SOFTFP_H
#define KDY_SOFTFP_H

#include <cstdint>

namespace kdy {
namespace fp {

// Flags in fflags order
constexpr uint8_t kNv = 0x10, kDz = 0x08, kOf = 0x04, kUf = 0x02, kNx = 0x01;

// RISC-V rounding modes, plus round to odd for vfncvt.rod.f.f.w
enum Rounding { RNE = 0, RTZ = 1, RDN = 2, RUP = 3, RMM = 4, ROD = 8 };

struct Format {
  unsigned width;
  unsigned exponent_bits;
  unsigned fraction_bits;
};

constexpr Format kF16 = {16, 5, 10};
constexpr Format kBF16 = {16, 8, 7};
constexpr Format kF32 = {32, 8, 23};
constexpr Format kF64 = {64, 11, 52};

// IEEE format of an FP element (bfloat16 is always named directly)
inline const Format& format_of(unsigned width) {
  return width == 64 ? kF64 : width == 16 ? kF16 : kF32;
}

uint64_t canonical_nan(const Format& f);
bool is_nan(const Format& f, uint64_t a);
bool is_signaling(const Format& f, uint64_t a);

uint64_t add(const Format& f, uint64_t a, uint64_t b, int rm, uint8_t& flags);
uint64_t sub(const Format& f, uint64_t a, uint64_t b, int rm, uint8_t& flags);
uint64_t mul(const Format& f, uint64_t a, uint64_t b, int rm, uint8_t& flags);
uint64_t fma(const Format& f, uint64_t a, uint64_t b, uint64_t c, int rm, uint8_t& flags);
uint64_t div(const Format& f, uint64_t a, uint64_t b, int rm, uint8_t& flags);
uint64_t sqrt(const Format& f, uint64_t a, int rm, uint8_t& flags);

uint64_t min(const Format& f, uint64_t a, uint64_t b, uint8_t& flags);
uint64_t max(const Format& f, uint64_t a, uint64_t b, uint8_t& flags);
bool equal(const Format& f, uint64_t a, uint64_t b, uint8_t& flags);
bool less(const Format& f, uint64_t a, uint64_t b, uint8_t& flags);
bool less_equal(const Format& f, uint64_t a, uint64_t b, uint8_t& flags);
unsigned classify(const Format& f, uint64_t a);

// Integers of int_bits (8, 16, 32 or 64), saturating as RISC-V does
uint64_t to_int(const Format& f, uint64_t a, unsigned int_bits, bool is_signed, int rm, uint8_t& flags);
uint64_t from_int(const Format& f, uint64_t value, unsigned int_bits, bool is_signed, int rm, uint8_t& flags);
uint64_t convert(const Format& from, const Format& to, uint64_t a, int rm, uint8_t& flags);

uint64_t rec7(const Format& f, uint64_t a, int rm, uint8_t& flags);
uint64_t rsqrt7(const Format& f, uint64_t a, uint8_t& flags);

}  // namespace fp
}  // namespace kdy

#endif
