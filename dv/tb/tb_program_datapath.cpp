// Datapath edge programs
#include <algorithm>
#include <vector>

#include "tb_program.h"

namespace tb {

namespace {

constexpr unsigned OPIVV = enc::OPIVV, OPIVX = enc::OPIVX, OPIVI = enc::OPIVI;
constexpr unsigned OPMVV = enc::OPMVV, OPMVX = enc::OPMVX, OPFVV = enc::OPFVV, OPFVF = enc::OPFVF;
constexpr unsigned SCALAR_REG = 11;
constexpr uint64_t BOX = 0xFFFFFFFF00000000ull;
constexpr uint64_t DATA_BASE = PLAIN_BASE + 0x20000ull;
constexpr uint64_t DATA_SPAN = 0x8000ull;
const unsigned kLmulCodes[] = {5, 6, 7, 0, 1, 2, 3};

int lmul_log_of(unsigned lmul_code) {
  return lmul_code < 4 ? static_cast<int>(lmul_code) : static_cast<int>(lmul_code) - 8;
}

uint64_t vlmax_of(unsigned sew, unsigned lmul_code) {
  int lmul_log = lmul_log_of(lmul_code);
  return lmul_log >= 0 ? (256u << lmul_log) / sew : (256u >> -lmul_log) / sew;
}

bool type_legal(unsigned sew, unsigned lmul_code) {
  int lmul_log = lmul_log_of(lmul_code);
  return lmul_log >= 0 || sew <= (64u >> -lmul_log);
}

uint64_t field_mask(unsigned sew) {
  return sew == 64 ? ~0ull : (1ull << sew) - 1;
}

uint64_t most_negative(unsigned sew) {
  return 1ull << (sew - 1);
}

uint64_t most_positive(unsigned sew) {
  return most_negative(sew) - 1;
}

// Emits one vector operation; .vx and .vf forms name x11 or f11 and carry the scalar
void op(Builder& b, unsigned funct6, unsigned funct3, unsigned vd, unsigned vs2, unsigned vs1, bool masked,
        uint64_t scalar = 0) {
  bool scalar_form = funct3 == OPIVX || funct3 == OPMVX || funct3 == OPFVF;
  b.emit(enc::op(funct6, masked, vs2, scalar_form ? SCALAR_REG : vs1, funct3, vd), scalar_form ? scalar : 0);
}

void splat(Builder& b, unsigned vd, uint64_t value) {
  b.int_op(VMV, VX, vd, 0, 0, value, false);
}

void vid(Builder& b, unsigned vd) {
  b.emit(enc::op(0x14, false, 0, 0x11, OPMVV, vd));
}

void move_scalar_in(Builder& b, unsigned vd, uint64_t value) {
  op(b, 0x10, OPMVX, vd, 0, 0, false, value);
}

void move_scalar_out(Builder& b, unsigned vs2) {
  op(b, 0x10, OPMVV, 5, vs2, 0, false);
}

uint64_t data_address(Builder& b) {
  return DATA_BASE + b.pick(DATA_SPAN / 64) * 64;
}

// Mask shapes written into v0 under the current type
enum MaskKind { UNMASKED, EMPTY, ONE_HOT, SPARSE, DENSE, FULL, RANDOM_MASK, MASK_KINDS };

// Writes v0 with vid.v into the temporary group, so the shape follows the
// element index under the current SEW and LMUL
void build_mask(Builder& b, MaskKind kind, uint64_t vl, unsigned temp) {
  switch (kind) {
    case EMPTY:
      b.emit(enc::op(0x1B, false, 0, 0, OPMVV, 0));
      break;
    case FULL:
      b.emit(enc::op(0x1F, false, 0, 0, OPMVV, 0));
      break;
    case ONE_HOT:
      vid(b, temp);
      b.int_op(VMSEQ, VX, 0, temp, 0, b.chance(0.3) && vl ? vl - 1 : b.pick(vl ? vl : 1), false);
      break;
    case SPARSE:
    case DENSE:
      vid(b, temp);
      b.int_op(VAND, VI, temp, temp, 7, 0, false);
      b.int_op(kind == SPARSE ? VMSEQ : VMSNE, VI, 0, temp, kind == SPARSE ? 0 : 3, 0, false);
      break;
    case RANDOM_MASK:
      b.mask_load(0, data_address(b));
      break;
    default:
      break;
  }
}

// Integer reductions

struct Reduction {
  unsigned funct6;
  unsigned funct3;
  bool widening;
};

const Reduction kReductions[] = {
    {0x00, OPMVV, false}, {0x01, OPMVV, false}, {0x02, OPMVV, false}, {0x03, OPMVV, false},
    {0x04, OPMVV, false}, {0x05, OPMVV, false}, {0x06, OPMVV, false}, {0x07, OPMVV, false},
    {0x30, OPIVV, true},  {0x31, OPIVV, true},
};

// A value that the neutral fill of each reduction must not disturb
uint64_t reduction_edge(const Reduction& reduction, unsigned sew, unsigned round) {
  switch (reduction.funct6) {
    case 0x01:
    case 0x05: return field_mask(sew);
    case 0x02: return round % 2 ? 0 : most_negative(sew);
    case 0x03: return round % 2 ? field_mask(sew) : 0;
    case 0x04: return 0;
    case 0x06: return most_positive(sew);
    case 0x07: return most_negative(sew);
    case 0x30: return field_mask(sew);
    case 0x31: return round % 2 ? field_mask(sew) : most_negative(sew);
    default: return round % 2 ? field_mask(sew) : most_negative(sew);
  }
}

uint64_t pick_vl(Builder& b, uint64_t vlmax, unsigned round) {
  switch (round % 6) {
    case 0: return vlmax;
    case 1: return vlmax - 1;
    case 2: return 1;
    case 3: return vlmax / 2 + 1;
    case 4: return 1 + b.pick(vlmax);
    default: return b.chance(0.5) ? 0 : vlmax;
  }
}

// Source group v8, mask temporary v16, scalar sources v1 to v3 and results v4 to v7.
// Every other call fills the source with random bytes, the others with each
// reduction's edge value.
void reduce_type(Builder& b, unsigned sew, unsigned lmul_code, MaskKind kind, unsigned& round) {
  constexpr unsigned SOURCE = 8, TEMP = 16, SHARE = 2;
  uint64_t vlmax = vlmax_of(sew, lmul_code);
  uint64_t vl = pick_vl(b, vlmax, round);
  bool edge = round % 2 == 0;
  if (!edge) {
    b.set(8, 3, 256);
    b.unit_load(8, SOURCE, data_address(b), false);
  }
  b.set(sew, lmul_code, vl);
  if (kind != UNMASKED) build_mask(b, kind, vl, TEMP);
  bool masked = kind != UNMASKED;
  unsigned last = 4;
  unsigned index = 0;
  for (const Reduction& reduction : kReductions) {
    if (reduction.widening && sew == 64) continue;
    if (index++ % SHARE != (round / 2) % SHARE) continue;
    unsigned vd = 4 + index % 4;
    unsigned vs1 = 1 + index % 3;
    if (edge) {
      // Write the scalar right before the reduction
      uint64_t value = reduction_edge(reduction, sew, round / 2);
      splat(b, SOURCE, value);
      move_scalar_in(b, vs1, value);
      b.gap_next(0);
    } else if (index % 3 == 0) {
      // Take the scalar from the previous reduction, back to back
      vs1 = last;
      b.gap_next(0);
    }
    op(b, reduction.funct6, reduction.funct3, vd, SOURCE, vs1, masked);
    last = vd;

    // Read the result right behind the reduction
    if (index % 3 != 2) {
      b.gap_next(0);
      move_scalar_out(b, vd);
    }
  }
  ++round;
}

void test_reduce_sweep(Builder& b) {
  unsigned round = 0;
  for (unsigned sew : {8u, 16u, 32u, 64u}) {
    unsigned rotation = 0;
    for (unsigned lmul_code : kLmulCodes) {
      if (!type_legal(sew, lmul_code)) continue;

      // Every mask shape at LMUL 8, one in turn elsewhere
      if (lmul_code == 3) {
        for (unsigned kind = 0; kind < MASK_KINDS; ++kind)
          reduce_type(b, sew, lmul_code, static_cast<MaskKind>(kind), round);
      } else {
        reduce_type(b, sew, lmul_code, static_cast<MaskKind>(rotation++ % MASK_KINDS), round);
      }
    }
  }
}

// FP reductions

struct FpReduction {
  unsigned funct6;
  bool widening;
};

const FpReduction kFpReductions[] = {{0x01, false}, {0x03, false}, {0x05, false},
                                     {0x07, false}, {0x31, true},  {0x33, true}};

uint64_t fp_pattern(unsigned sew, unsigned index) {
  const uint64_t values32[] = {0x80000000, 0x00000000, 0x7F800000, 0xFF800000, 0x7F7FFFFF, 0xFF7FFFFF,
                               0x7FC00000, 0x7F800001, 0x00000001, 0x3F800000};
  const uint64_t values64[] = {0x8000000000000000ull, 0x0000000000000000ull, 0x7FF0000000000000ull,
                               0xFFF0000000000000ull, 0x7FEFFFFFFFFFFFFFull, 0xFFEFFFFFFFFFFFFFull,
                               0x7FF8000000000000ull, 0x7FF0000000000001ull, 0x0000000000000001ull,
                               0x3FF0000000000000ull};
  return sew == 32 ? BOX | values32[index % 10] : values64[index % 10];
}

// The value whose neutral fill would show: -0 for sums, +inf for min, -inf for max
uint64_t fp_reduction_edge(unsigned funct6, unsigned sew, unsigned round) {
  unsigned choice = round % 4;
  if (choice == 3) return fp_pattern(sew, 4 + round % 6);
  switch (funct6) {
    case 0x05: return fp_pattern(sew, choice == 0 ? 2 : 4);
    case 0x07: return fp_pattern(sew, choice == 0 ? 3 : 5);
    default: return fp_pattern(sew, choice == 0 ? 0 : 1 + choice);
  }
}

void fp_reduce_type(Builder& b, unsigned sew, unsigned lmul_code, MaskKind kind, unsigned& round) {
  constexpr unsigned SOURCE = 8, TEMP = 16;
  uint64_t vlmax = vlmax_of(sew, lmul_code);
  uint64_t vl = pick_vl(b, vlmax, round);
  bool edge = round % 2 == 0;
  if (!edge) {
    b.set(8, 3, 256);
    b.unit_load(8, SOURCE, data_address(b), false);
  }
  b.set(sew, lmul_code, vl);
  if (kind != UNMASKED) build_mask(b, kind, vl, TEMP);
  unsigned last = 4;
  unsigned index = 0;
  for (const FpReduction& reduction : kFpReductions) {
    if (reduction.widening && sew == 64) continue;
    if (index++ % 2 != (round / 2) % 2) continue;
    b.context.frm = static_cast<uint8_t>((round + index) % 5);
    unsigned vd = 4 + index % 4;
    unsigned vs1 = 1 + index % 3;
    if (edge) {
      uint64_t value = fp_reduction_edge(reduction.funct6, sew, round / 2 + index);
      b.emit(enc::op(0x17, false, 0, SCALAR_REG, OPFVF, SOURCE), value);
      b.emit(enc::op(0x10, false, 0, SCALAR_REG, OPFVF, vs1), value);
      b.gap_next(0);
    } else if (index % 3 == 0) {
      vs1 = last;
      b.gap_next(0);
    }
    b.emit(enc::op(reduction.funct6, kind != UNMASKED, SOURCE, vs1, OPFVV, vd));
    last = vd;
    if (index % 3 != 2) {
      b.gap_next(0);
      b.emit(enc::op(0x10, false, vd, 0, OPFVV, 5));
    }
  }
  b.context.frm = 0;
  ++round;
}

void test_fp_reduce_masks(Builder& b) {
  unsigned round = 0;
  for (unsigned sew : {32u, 64u}) {
    unsigned rotation = 0;
    for (unsigned lmul_code : kLmulCodes) {
      if (!type_legal(sew, lmul_code)) continue;
      if (lmul_code == 3) {
        for (unsigned kind = 0; kind < MASK_KINDS; ++kind)
          fp_reduce_type(b, sew, lmul_code, static_cast<MaskKind>(kind), round);
      } else {
        fp_reduce_type(b, sew, lmul_code, static_cast<MaskKind>(rotation++ % MASK_KINDS), round);
      }
    }
  }
}

// Multiplies

// Operands that carry across every 16-bit field of the multiplier
uint64_t carry_pattern(unsigned sew, unsigned index) {
  switch (index % 8) {
    case 0: return ~0ull;
    case 1: return most_negative(sew);
    case 2: return most_positive(sew);
    case 3: return 0x5555555555555555ull;
    case 4: return 0xAAAAAAAAAAAAAAAAull;
    case 5: return 0x8080808080808080ull;
    case 6: return 0x0101010101010101ull;
    default: return 1;
  }
}

// Fills a group with pattern (index & 7) of each element, from an index group
void pattern_group(Builder& b, unsigned vd, unsigned index_group, unsigned sew,
                   uint64_t (*pattern)(unsigned, unsigned)) {
  splat(b, vd, pattern(sew, 0));
  for (unsigned value = 1; value < 8; ++value) {
    b.int_op(VMSEQ, VI, 0, index_group, value, 0, false);
    b.int_op(VMERGE, VX, vd, vd, 0, pattern(sew, value), false);
  }
}

// Leaves (i & 7) in v28 for the first operand and (3i + i / 8) & 7 in v24 for the second
void operand_indices(Builder& b) {
  vid(b, 4);
  b.int_op(VAND, VI, 28, 4, 7, 0, false);
  b.int_op(VSRL, VI, 24, 4, 3, 0, false);
  b.int_op(VADD, VV, 24, 24, 4, 0, false);
  b.int_op(VSLL, VI, 20, 4, 1, 0, false);
  b.int_op(VADD, VV, 24, 24, 20, 0, false);
  b.int_op(VAND, VI, 24, 24, 7, 0, false);
}

void write_vxrm(Builder& b, unsigned mode) {
  b.csr(csr_number::VXRM, 5, mode, 0, 0);
}

// Groups at LMUL 4: v8 and v12 operands, v16 addend, v20 result, v24 wide result
void test_mul_carry(Builder& b) {
  constexpr unsigned A = 8, B = 12, ADDEND = 16, RESULT = 20, WIDE = 24;
  for (unsigned sew : {8u, 16u, 32u, 64u}) {
    uint64_t vlmax = vlmax_of(sew, 2);
    b.set(sew, 2, vlmax);
    operand_indices(b);
    pattern_group(b, A, 28, sew, carry_pattern);
    pattern_group(b, B, 24, sew, carry_pattern);
    b.int_op(VADD, VV, ADDEND, A, B, 0, false);
    b.mask_load(0, data_address(b));

    // Single-width products, .vv and .vx with every pattern
    for (unsigned funct6 : {0x25u, 0x27u, 0x24u, 0x26u}) {
      op(b, funct6, OPMVV, RESULT, A, B, false);
      op(b, funct6, OPMVV, RESULT, B, A, true);
      for (unsigned index = 0; index < 8; ++index)
        op(b, funct6, OPMVX, RESULT, A, 0, index == 5, carry_pattern(sew, index));
    }

    // Multiply-adds, each from a fresh copy of the addend
    for (unsigned funct6 : {0x2Du, 0x2Fu, 0x29u, 0x2Bu}) {
      for (unsigned trial = 0; trial < 3; ++trial) {
        b.int_op(VMV, VV, RESULT, 0, trial == 2 ? A : ADDEND, 0, false);
        if (trial == 0)
          op(b, funct6, OPMVV, RESULT, A, B, false);
        else
          op(b, funct6, OPMVX, RESULT, B, 0, trial == 2, carry_pattern(sew, trial == 1 ? 0 : 1));
      }
    }

    // Widening products and multiply-adds, accumulating in the wide group
    if (sew <= 32) {
      for (unsigned funct6 : {0x38u, 0x3Au, 0x3Bu}) {
        op(b, funct6, OPMVV, WIDE, A, B, false);
        for (unsigned index : {0u, 1u, 4u, 5u})
          op(b, funct6, OPMVX, WIDE, A, 0, false, carry_pattern(sew, index));
      }
      for (unsigned funct6 : {0x3Cu, 0x3Du, 0x3Fu}) {
        op(b, funct6, OPMVV, WIDE, A, B, funct6 == 0x3D);
        op(b, funct6, OPMVX, WIDE, B, 0, false, carry_pattern(sew, 1));
      }
      op(b, 0x3E, OPMVX, WIDE, A, 0, false, carry_pattern(sew, 0));
      op(b, 0x3E, OPMVX, WIDE, B, 0, false, carry_pattern(sew, 1));
    }

    // Fractional products under every rounding mode
    for (unsigned mode = 0; mode < 4; ++mode) {
      write_vxrm(b, mode);
      op(b, 0x27, OPIVV, RESULT, A, B, false);
      for (unsigned index : {0u, 1u, 3u, 4u})
        op(b, 0x27, OPIVX, RESULT, A, 0, index == 3, carry_pattern(sew, index));
      b.csr_read(csr_number::VXSAT);
    }
    write_vxrm(b, 0);

    // Odd vl at a fractional LMUL, where only part of an EG is active
    if (sew <= 32) {
      b.set(sew, 7, vlmax_of(sew, 7) - 1);
      for (unsigned funct6 : {0x25u, 0x27u, 0x24u, 0x26u}) op(b, funct6, OPMVV, RESULT, A, B, false);
      op(b, 0x27, OPIVV, RESULT, A, B, false);
    }
  }
}

// Divides

uint64_t dividend_pattern(unsigned sew, unsigned index) {
  switch (index % 8) {
    case 0: return most_negative(sew);
    case 1: return ~0ull;
    case 2: return 0;
    case 3: return 1;
    case 4: return most_positive(sew);
    case 5: return 0x5555555555555555ull;
    case 6: return most_negative(sew) + 1;
    default: return 0xFEDCBA9876543210ull;
  }
}

uint64_t divisor_pattern(unsigned sew, unsigned index) {
  switch (index % 8) {
    case 0: return 0;
    case 1: return ~0ull;
    case 2: return 1;
    case 3: return most_negative(sew);
    case 4: return 2;
    case 5: return static_cast<uint64_t>(-3);
    case 6: return most_positive(sew);
    default: return 7;
  }
}

void test_divide_sweep(Builder& b) {
  constexpr unsigned A = 8, B = 12, RESULT = 16;
  for (unsigned sew : {8u, 16u, 32u, 64u}) {
    b.set(sew, 0, vlmax_of(sew, 0));
    operand_indices(b);
    pattern_group(b, A, 28, sew, dividend_pattern);
    pattern_group(b, B, 24, sew, divisor_pattern);
    b.mask_load(0, data_address(b));
    for (unsigned funct6 : {0x20u, 0x21u, 0x22u, 0x23u}) {
      op(b, funct6, OPMVV, RESULT, A, B, false);
      for (uint64_t divisor : {uint64_t{0}, ~uint64_t{0}, most_negative(sew)})
        op(b, funct6, OPMVX, RESULT, A, 0, false, divisor);

      // Divide the result again right behind it, in place and masked
      b.gap_next(0);
      op(b, funct6, OPMVV, RESULT, RESULT, B, true);
    }

    // Random operands at a fractional LMUL and an odd vl
    if (sew <= 32) {
      b.set(8, 3, 256);
      b.unit_load(8, 24, data_address(b), false);
      b.set(sew, 7, vlmax_of(sew, 7) - 1);
      for (unsigned funct6 : {0x20u, 0x21u, 0x22u, 0x23u}) op(b, funct6, OPMVV, RESULT, 24, 25, false);
    }
  }
}

// FMA alignment

struct FpFormat {
  unsigned sew;
  unsigned mantissa_bits;
  uint64_t bias;
  uint64_t exponent_mask;
};

const FpFormat kBinary32 = {32, 23, 127, 0xFF};
const FpFormat kBinary64 = {64, 52, 1023, 0x7FF};

// One alignment trial: product exponents and the addend's exponent offset per element
struct AlignTrial {
  int product_exponent;
  int offset;
  unsigned step_log;
};

// Loads random signs and significands into a group, with a zero exponent field
void fp_random_bits(Builder& b, const FpFormat& format, unsigned vd) {
  uint64_t mantissa = (1ull << format.mantissa_bits) - 1;
  b.unit_load(format.sew, vd, data_address(b), false);
  b.int_op(VAND, VX, vd, vd, 0, mantissa | 1ull << (format.sew - 1), false);
}

void fp_random_group(Builder& b, const FpFormat& format, unsigned vd, int exponent) {
  fp_random_bits(b, format, vd);
  uint64_t field = static_cast<uint64_t>(static_cast<int64_t>(format.bias) + exponent);
  b.int_op(VOR, VX, vd, vd, 0, field << format.mantissa_bits, false);
}

// Groups at LMUL 4: v4 index, v8 and v12 factors, v16 addend, v20 result, v24 scratch
void align_trial(Builder& b, const FpFormat& format, const AlignTrial& trial, unsigned& round) {
  constexpr unsigned INDEX = 4, A = 8, B = 12, ADDEND = 16, RESULT = 20, SCRATCH = 24;
  uint64_t vlmax = vlmax_of(format.sew, 2);
  b.context.frm = 0;
  b.set(format.sew, 2, vlmax);
  vid(b, INDEX);

  // Factors with exponents near product_exponent / 2, the second one odd or even by element
  int half = trial.product_exponent / 2;
  fp_random_group(b, format, A, half);
  fp_random_group(b, format, B, trial.product_exponent - half);

  // Addend exponent product + offset - (i << step_log), clamped to subnormal and the largest finite
  int64_t top = static_cast<int64_t>(format.bias) + trial.product_exponent + trial.offset;
  b.int_op(VSLL, VI, SCRATCH, INDEX, trial.step_log, 0, false);
  b.int_op(VRSUB, VX, SCRATCH, SCRATCH, 0, static_cast<uint64_t>(top), false);
  b.int_op(VMAX, VX, SCRATCH, SCRATCH, 0, 0, false);
  b.int_op(VMIN, VX, SCRATCH, SCRATCH, 0, format.exponent_mask - 1, false);
  b.int_op(VSLL, VX, SCRATCH, SCRATCH, 0, format.mantissa_bits, false);
  fp_random_bits(b, format, ADDEND);
  b.int_op(VOR, VV, ADDEND, ADDEND, SCRATCH, 0, false);

  // Every multiply-add form, each under the next rounding mode, vfmacc under all five
  const unsigned addend_forms[] = {0x2C, 0x2D, 0x2E, 0x2F};
  const unsigned multiplicand_forms[] = {0x28, 0x29, 0x2A, 0x2B};
  for (unsigned frm = 0; frm < 5; ++frm) {
    b.context.frm = static_cast<uint8_t>(frm);
    b.int_op(VMV, VV, RESULT, 0, ADDEND, 0, false);
    b.emit(enc::op(0x2C, false, B, A, OPFVV, RESULT));
  }
  for (unsigned form = 0; form < 4; ++form) {
    b.context.frm = static_cast<uint8_t>((form + round) % 5);
    b.int_op(VMV, VV, RESULT, 0, ADDEND, 0, false);
    b.emit(enc::op(addend_forms[form], false, B, A, OPFVV, RESULT));
    b.context.frm = static_cast<uint8_t>((form + round + 2) % 5);
    b.int_op(VMV, VV, RESULT, 0, A, 0, false);
    b.emit(enc::op(multiplicand_forms[form], false, ADDEND, B, OPFVV, RESULT));
  }

  // A .vf form with a scalar factor near one
  b.context.frm = static_cast<uint8_t>(round % 5);
  b.int_op(VMV, VV, RESULT, 0, ADDEND, 0, false);
  uint64_t scalar = format.bias << format.mantissa_bits | (b.random()() & ((1ull << format.mantissa_bits) - 1));
  b.emit(enc::op(0x2D, false, A, SCALAR_REG, OPFVF, RESULT), format.sew == 32 ? BOX | scalar : scalar);

  // Cancellation: the exact error of a rounded product, then of an exact one to zero
  b.emit(enc::op(0x24, false, B, A, OPFVV, RESULT));
  b.emit(enc::op(0x2E, false, B, A, OPFVV, RESULT));
  b.int_op(VAND, VX, SCRATCH, B, 0, ~((1ull << format.mantissa_bits) - 1), false);
  b.emit(enc::op(0x24, false, SCRATCH, A, OPFVV, RESULT));
  b.emit(enc::op(0x2F, false, SCRATCH, A, OPFVV, RESULT));
  b.context.frm = 2;
  b.emit(enc::op(0x24, false, SCRATCH, A, OPFVV, RESULT));
  b.emit(enc::op(0x2E, false, SCRATCH, A, OPFVV, RESULT));

  // The plain add and multiply paths on the same operands
  b.context.frm = static_cast<uint8_t>((round + 1) % 5);
  b.emit(enc::op(0x00, false, ADDEND, A, OPFVV, RESULT));
  b.emit(enc::op(0x02, false, A, ADDEND, OPFVV, RESULT));

  // The widening forms at binary32, accumulating in the scratch group
  if (format.sew == 32) {
    b.context.frm = static_cast<uint8_t>((round + 3) % 5);
    b.emit(enc::op(0x3C + round % 4, false, B, A, OPFVV, SCRATCH));
  }
  b.context.frm = 0;
  ++round;
}

void test_fma_align(Builder& b) {
  unsigned round = 0;
  const AlignTrial trials32[] = {{0, 16, 0},    {0, -16, 0},   {0, 55, 0},     {0, 64, 2},    {0, 120, 3},
                                 {-124, 16, 0}, {-140, 20, 0}, {100, -40, 2}, {-150, 30, 0}};
  const AlignTrial trials64[] = {{0, 8, 0},      {0, 60, 3},     {0, 115, 0},  {0, -100, 0}, {0, 170, 3},
                                 {0, 320, 4},    {0, -200, 3},   {-1060, 20, 0}, {-1075, 40, 1}, {900, -40, 3}};
  for (const AlignTrial& trial : trials32) align_trial(b, kBinary32, trial, round);
  for (const AlignTrial& trial : trials64) align_trial(b, kBinary64, trial, round);
}

// Masked integer results merged with v0

void test_mask_merge(Builder& b) {
  constexpr uint64_t DIVIDE_LIMIT = 32;
  unsigned round = 0;
  for (unsigned sew : {8u, 16u, 32u, 64u}) {
    for (unsigned lmul_code : kLmulCodes) {
      if (!type_legal(sew, lmul_code)) continue;
      int lmul_log = lmul_log_of(lmul_code);
      unsigned regs = lmul_log > 0 ? 1u << lmul_log : 1u;
      uint64_t vlmax = vlmax_of(sew, lmul_code);
      unsigned vs2 = 8, vs1 = 24, vd = regs >= 8 ? 16 : 8 + regs;
      MaskKind kind = static_cast<MaskKind>(1 + round++ % (MASK_KINDS - 1));
      uint64_t vl = pick_vl(b, vlmax, round);
      unsigned sew_code = sew == 8 ? 0 : sew == 16 ? 1 : sew == 32 ? 2 : 3;
      b.vsetvli(5, 10, vl, enc::vtype(sew_code, lmul_code, round % 2, round % 3 == 0));
      build_mask(b, kind, vl, regs >= 8 ? 16 : 8 + 2 * regs);

      // The mask's writer right before each masked op
      b.gap_next(0);
      b.int_op(VADD, VV, vd, vs2, vs1, 0, true);
      b.int_op(VMSLTU, VX, 0, vs2, 0, b.random()(), false);
      b.gap_next(0);
      b.int_op(VMERGE, VV, vd, vs2, vs1, 0, false);
      b.int_op(VMSNE, VI, 0, vs1, 0, 0, false);
      b.gap_next(0);
      b.int_op(VADC, VV, vd, vs2, vs1, 0, false);
      b.gap_next(0);
      b.int_op(VMADC, VV, 1, vs2, vs1, 0, true);

      // Masked results of the other integer units, now and then from a vstart above 0
      if (kind == RANDOM_MASK || round % 4 == 0) b.write_vstart(b.pick(vl + 1));
      b.int_op(VSUB, VX, vd, vs2, 0, b.random()(), true);
      op(b, 0x25, OPMVV, vd, vs2, vs1, true);
      if (vlmax <= DIVIDE_LIMIT) op(b, 0x21, OPMVX, vd, vs2, 0, true, 3);
    }
  }
}

}  // namespace

void add_datapath_tests(std::map<std::string, TestBuilder>& table) {
  table["reduce_sweep"] = test_reduce_sweep;
  table["fp_reduce_masks"] = test_fp_reduce_masks;
  table["mul_carry"] = test_mul_carry;
  table["divide_sweep"] = test_divide_sweep;
  table["fma_align"] = test_fma_align;
  table["mask_merge"] = test_mask_merge;
}

}  // namespace tb
