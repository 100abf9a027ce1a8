// Floating-point test programs
#include <algorithm>
#include <vector>

#include "tb_program.h"

namespace tb {

namespace {

enum FpKind { SINGLE, FUSED, COMPARE, MERGE, WIDEN, WIDEN_WIDE, WIDEN_FUSED, CONVERT, UNARY, REDUCE, WIDE_REDUCE };

constexpr unsigned V = 1, F = 2, VF = V | F;

struct FpInsn {
  unsigned funct6;
  unsigned forms;
  FpKind kind;
};

const FpInsn kFpInsns[] = {
    {0x00, VF, SINGLE},      {0x02, VF, SINGLE},      {0x04, VF, SINGLE},      {0x06, VF, SINGLE},
    {0x08, VF, SINGLE},      {0x09, VF, SINGLE},      {0x0a, VF, SINGLE},      {0x20, VF, SINGLE},
    {0x21, F, SINGLE},       {0x24, VF, SINGLE},      {0x27, F, SINGLE},       {0x28, VF, FUSED},
    {0x29, VF, FUSED},       {0x2a, VF, FUSED},       {0x2b, VF, FUSED},       {0x2c, VF, FUSED},
    {0x2d, VF, FUSED},       {0x2e, VF, FUSED},       {0x2f, VF, FUSED},       {0x18, VF, COMPARE},
    {0x19, VF, COMPARE},     {0x1b, VF, COMPARE},     {0x1c, VF, COMPARE},     {0x1d, F, COMPARE},
    {0x1f, F, COMPARE},      {0x17, F, MERGE},        {0x30, VF, WIDEN},       {0x32, VF, WIDEN},
    {0x38, VF, WIDEN},       {0x34, VF, WIDEN_WIDE},  {0x36, VF, WIDEN_WIDE},  {0x3c, VF, WIDEN_FUSED},
    {0x3d, VF, WIDEN_FUSED}, {0x3e, VF, WIDEN_FUSED}, {0x3f, VF, WIDEN_FUSED}, {0x12, V, CONVERT},
    {0x13, V, UNARY},        {0x01, V, REDUCE},       {0x03, V, REDUCE},       {0x05, V, REDUCE},
    {0x07, V, REDUCE},       {0x31, V, WIDE_REDUCE},  {0x33, V, WIDE_REDUCE},
};

// VFUNARY0 codes with destination and vs2 EEW over SEW, as log2
struct Conversion {
  unsigned code;
  int dest_factor;
  int source_factor;
};

const Conversion kConversions[] = {
    {0x00, 0, 0}, {0x01, 0, 0}, {0x02, 0, 0}, {0x03, 0, 0}, {0x06, 0, 0}, {0x07, 0, 0}, {0x08, 1, 0},
    {0x09, 1, 0}, {0x0a, 1, 0}, {0x0b, 1, 0}, {0x0c, 1, 0}, {0x0e, 1, 0}, {0x0f, 1, 0}, {0x10, 0, 1},
    {0x11, 0, 1}, {0x12, 0, 1}, {0x13, 0, 1}, {0x14, 0, 1}, {0x15, 0, 1}, {0x16, 0, 1}, {0x17, 0, 1},
    {0x0d, 1, 0}, {0x1d, 0, 1},
};

// The conversions that are legal at SEW 8, between 8-bit integers and binary16
const unsigned kByteConversions[] = {0x0a, 0x0b, 0x10, 0x11, 0x16, 0x17};

const unsigned kUnaryCodes[] = {0x00, 0x04, 0x05, 0x10};

constexpr uint64_t BOX = 0xFFFFFFFF00000000ull;
constexpr uint64_t BOX16 = 0xFFFFFFFFFFFF0000ull;

const uint16_t kSpecial16[] = {0x0000, 0x8000, 0x0001, 0x83FF, 0x0400, 0x3C00, 0xBC00, 0x3E00, 0x7BFF,
                               0x7C00, 0xFC00, 0x7E00, 0x7E12, 0x7C01, 0x4200, 0x1400, 0x6801, 0xF800,
                               0x03FF, 0x3BFF, 0x5BF8, 0xD800, 0x5800, 0x57F0};

const uint32_t kSpecial32[] = {0x00000000, 0x80000000, 0x00000001, 0x807FFFFF, 0x00800000, 0x3F800000,
                               0xBF800000, 0x3FC00000, 0x7F7FFFFF, 0x7F800000, 0xFF800000, 0x7FC00000,
                               0x7FC12345, 0x7F800001, 0x40400000, 0x34000000, 0x4B000001, 0xCF000000};

const uint64_t kSpecial64[] = {0x0000000000000000ull, 0x8000000000000000ull, 0x0000000000000001ull,
                               0x800FFFFFFFFFFFFFull, 0x0010000000000000ull, 0x3FF0000000000000ull,
                               0xBFF0000000000000ull, 0x3FF8000000000000ull, 0x7FEFFFFFFFFFFFFFull,
                               0x7FF0000000000000ull, 0xFFF0000000000000ull, 0x7FF8000000000000ull,
                               0x7FF8000000012345ull, 0x7FF0000000000001ull, 0x4008000000000000ull,
                               0x3CB0000000000000ull, 0x4330000000000001ull, 0xC3E0000000000000ull};

int lmul_log_of(unsigned lmul_code) { return lmul_code < 4 ? int(lmul_code) : int(lmul_code) - 8; }
unsigned lmul_code_of(int lmul_log) { return unsigned(lmul_log) & 7; }
unsigned regs_of(int emul) { return emul > 0 ? 1u << emul : 1u; }
int sew_log_of(unsigned sew) { return sew == 8 ? 0 : sew == 16 ? 1 : sew == 32 ? 2 : 3; }

bool groups_overlap(unsigned a, unsigned a_regs, unsigned b, unsigned b_regs) {
  return a < b + b_regs && b < a + a_regs;
}

// An FP value of SEW bits: special, near one or random bits
uint64_t fp_value(Builder& b, unsigned sew) {
  unsigned roll = unsigned(b.pick(10));
  if (sew == 16) {
    if (roll < 4) return kSpecial16[b.pick(sizeof(kSpecial16) / sizeof(kSpecial16[0]))];
    if (roll < 7) return (uint64_t(0x0C + b.pick(0x08)) << 10) | (b.random()() & 0x3FF) | (b.pick(2) << 15);
    return b.random()() & 0xFFFFull;
  }
  if (sew == 64) {
    if (roll < 4) return kSpecial64[b.pick(sizeof(kSpecial64) / sizeof(kSpecial64[0]))];
    if (roll < 7) return (uint64_t(0x3F0 + b.pick(0x20)) << 52) | (b.random()() >> 12) | (b.pick(2) << 63);
    return b.random()();
  }
  if (roll < 4) return kSpecial32[b.pick(sizeof(kSpecial32) / sizeof(kSpecial32[0]))];
  if (roll < 7) return (uint64_t(0x70 + b.pick(0x20)) << 23) | (b.random()() & 0x7FFFFF) | (b.pick(2) << 31);
  return b.random()() & 0xFFFFFFFFull;
}

// The scalar register: NaN-boxed below SEW 64 but now and then not
uint64_t fp_scalar(Builder& b, unsigned sew) {
  uint64_t value = fp_value(b, sew);
  if (sew == 64) return value;
  if (sew == 16) {
    if (!b.chance(0.08)) return BOX16 | value;

    // Break the box in bits 31 to 16 only, at one bit, or everywhere
    switch (b.pick(3)) {
      case 0: return BOX | (b.random()() & 0xFFFE0000ull) | value;
      case 1: return (BOX16 & ~(uint64_t(1) << (16 + b.pick(48)))) | value;
      default: return value;
    }
  }
  if (b.chance(0.05)) return (b.random()() & ~BOX) | (uint64_t(b.random()() & 0xFFFFFFFEu) << 32) | value;
  return BOX | value;
}

uint64_t vlmax_of(unsigned sew, int lmul_log) {
  return lmul_log >= 0 ? (256u << lmul_log) / sew : (256u >> -lmul_log) / sew;
}

// Registers and widths of one FP instruction
struct Shape {
  int dest_emul = 0;
  int source_emul = 0;
  bool mask_dest = false;
  bool reduction = false;
  bool vector_vs1 = false;
};

Shape shape_of(const FpInsn& insn, unsigned form, unsigned code, int lmul_log) {
  Shape s;
  s.dest_emul = lmul_log;
  s.source_emul = lmul_log;
  s.vector_vs1 = form == V;
  switch (insn.kind) {
    case COMPARE: s.mask_dest = true; break;
    case WIDEN:
    case WIDEN_FUSED: s.dest_emul = lmul_log + 1; break;
    case WIDEN_WIDE:
      s.dest_emul = lmul_log + 1;
      s.source_emul = lmul_log + 1;
      break;
    case CONVERT:
      for (const Conversion& c : kConversions)
        if (c.code == code) {
          s.dest_emul = lmul_log + c.dest_factor;
          s.source_emul = lmul_log + c.source_factor;
        }
      s.vector_vs1 = false;
      break;
    case UNARY: s.vector_vs1 = false; break;
    case REDUCE:
    case WIDE_REDUCE:
      s.reduction = true;
      s.vector_vs1 = false;
      break;
    default: break;
  }
  return s;
}

struct Registers {
  unsigned vd, vs2, vs1;
};

// Picks registers that keep clear of the overlap rules, but for a few
Registers pick_registers(Builder& b, const FpInsn& insn, const Shape& s, int lmul_log, bool masked, int recent) {
  unsigned dest_regs = s.mask_dest || s.reduction ? 1 : regs_of(s.dest_emul);
  unsigned source_regs = regs_of(s.source_emul);
  unsigned regs = regs_of(lmul_log);
  Registers r{};
  for (unsigned attempt = 0; attempt < 16; ++attempt) {
    r.vd = unsigned(b.pick(32 / dest_regs)) * dest_regs;
    r.vs2 = unsigned(b.pick(32 / source_regs)) * source_regs;
    r.vs1 = unsigned(b.pick(32 / regs)) * regs;
    if (recent >= 0 && b.chance(0.5) && unsigned(recent) % source_regs == 0) r.vs2 = unsigned(recent);
    if (b.chance(0.03)) return r;
    if (masked && r.vd == 0 && !s.mask_dest && !s.reduction) continue;
    if (insn.kind == MERGE && r.vd == 0) continue;
    if (s.reduction) return r;
    bool clash_vs2 = groups_overlap(r.vd, dest_regs, r.vs2, source_regs) && r.vd != r.vs2;
    if (s.dest_emul > s.source_emul || s.mask_dest) clash_vs2 = groups_overlap(r.vd, dest_regs, r.vs2, source_regs);
    bool clash_vs1 = s.vector_vs1 && (s.dest_emul > lmul_log || s.mask_dest) &&
                     groups_overlap(r.vd, dest_regs, r.vs1, regs);
    if (!clash_vs2 && !clash_vs1) return r;
  }
  return r;
}

void emit_fp(Builder& b, const FpInsn& insn, unsigned form, unsigned code, const Registers& r, bool masked,
             unsigned sew) {
  unsigned funct3 = form == V ? enc::OPFVV : enc::OPFVF;
  unsigned vs1_field = (insn.kind == CONVERT || insn.kind == UNARY) ? code : form == F ? 10 : r.vs1;
  unsigned vs2 = r.vs2;
  bool use_mask = masked;
  if (insn.kind == MERGE) {
    use_mask = !masked;
    if (!use_mask) vs2 = 0;
  }
  uint64_t scalar = form == F ? fp_scalar(b, sew) : 0;
  b.emit(enc::op(insn.funct6, use_mask, vs2, vs1_field, funct3, r.vd), scalar);
}

struct FpState {
  unsigned sew = 32;
  int lmul_log = 0;
  int recent = -1;
  bool half = false;
};

// Draws binary32 and binary64 mostly, or binary16 and the SEW 8 conversions
void fp_vset(Builder& b, FpState& state) {
  unsigned roll = unsigned(b.pick(20));
  if (state.half)
    state.sew = roll < 11 ? 16 : roll < 15 ? 8 : roll < 18 ? 32 : 64;
  else
    state.sew = roll < 9 ? 32 : roll < 17 ? 64 : roll < 19 ? 16 : 8;
  int lowest = std::max(-3, sew_log_of(state.sew) - 3);
  state.lmul_log = lowest + int(b.pick(unsigned(3 - lowest + 1)));
  uint64_t vlmax = vlmax_of(state.sew, state.lmul_log);
  uint64_t avl;
  switch (b.pick(6)) {
    case 0: avl = 0; break;
    case 1: avl = 1 + b.pick(4); break;
    case 2: avl = vlmax; break;
    default: avl = 1 + b.pick(vlmax + 8); break;
  }
  b.set(state.sew, lmul_code_of(state.lmul_log), avl);
}

void pick_rounding(Builder& b) {
  if (b.chance(0.3)) b.context.frm = uint8_t(b.pick(5));
  if (b.chance(0.01)) b.context.frm = uint8_t(5 + b.pick(3));
}

const FpInsn& insn_of(unsigned funct6) {
  for (const FpInsn& insn : kFpInsns)
    if (insn.funct6 == funct6) return insn;
  return kFpInsns[0];
}

const Conversion& conversion_of(unsigned code) {
  for (const Conversion& c : kConversions)
    if (c.code == code) return c;
  return kConversions[0];
}

// One random FP instruction under the current type
void random_fp_insn(Builder& b, FpState& state, bool reductions) {
  const FpInsn* insn;
  bool want_reduction = reductions && b.chance(0.4);

  // Keep to the six conversions at SEW 8 but for a few illegal ones
  bool byte_conversion = state.sew == 8 && !b.chance(0.05);
  if (byte_conversion) want_reduction = false;
  for (unsigned attempt = 0;; ++attempt) {
    insn = byte_conversion ? &insn_of(0x12) : &kFpInsns[b.pick(sizeof(kFpInsns) / sizeof(kFpInsns[0]))];
    if ((insn->kind == REDUCE || insn->kind == WIDE_REDUCE) != want_reduction) continue;

    // Keep widening forms at e64 rare, since they are illegal there
    bool widens = (insn->kind >= WIDEN && insn->kind <= WIDEN_FUSED) || insn->kind == WIDE_REDUCE;
    if (widens && state.sew == 64 && attempt < 4 && b.chance(0.8)) continue;
    break;
  }

  // Prefer the forms and widths that are legal under this type
  unsigned form = insn->forms == VF ? (b.chance(0.5) ? V : F) : insn->forms;
  unsigned code = 0;
  if (insn->kind == CONVERT) {
    for (unsigned attempt = 0; attempt < 8; ++attempt) {
      const Conversion* c = &kConversions[b.pick(sizeof(kConversions) / sizeof(kConversions[0]))];
      if (byte_conversion) c = &conversion_of(kByteConversions[b.pick(6)]);
      code = c->code;
      int top = std::max(c->dest_factor, c->source_factor);
      bool bfloat = code == 0x0d || code == 0x1d;
      if (bfloat && state.sew != 16 && attempt < 7) continue;
      if (state.lmul_log + top <= 3 && (state.sew << top) <= 64) break;
    }
  }
  if (insn->kind == UNARY) code = kUnaryCodes[b.pick(4)];
  bool masked = insn->kind == MERGE ? b.chance(0.7) : b.chance(0.4);
  Shape s = shape_of(*insn, form, code, state.lmul_log);
  Registers r = pick_registers(b, *insn, s, state.lmul_log, masked, state.recent);
  pick_rounding(b);
  emit_fp(b, *insn, form, code, r, masked, state.sew);
  state.recent = s.mask_dest || s.reduction || s.dest_emul != state.lmul_log ? -1 : int(r.vd);
}

uint64_t random_fp_base(Builder& b, unsigned eew) {
  return (PLAIN_BASE + b.pick(PLAIN_SIZE - 0x1000)) & ~uint64_t(eew / 8 - 1);
}

// Loads, stores and integer ops on FP registers, for chaining
void random_fp_neighbour(Builder& b, FpState& state) {
  unsigned regs = regs_of(state.lmul_log);
  unsigned reg = state.recent >= 0 && b.chance(0.6) ? unsigned(state.recent) : unsigned(b.pick(32 / regs)) * regs;
  bool masked = b.chance(0.2) && reg != 0;
  switch (b.pick(4)) {
    case 0: b.unit_load(state.sew, reg, random_fp_base(b, state.sew), masked); state.recent = int(reg); break;
    case 1: b.unit_store(state.sew, reg, random_fp_base(b, state.sew), masked); break;
    case 2: {
      unsigned vd = unsigned(b.pick(32 / regs)) * regs;
      if (vd == 0 && masked) vd = regs % 32;
      b.int_op(b.chance(0.5) ? VADD : VXOR, VV, vd, reg, unsigned(b.pick(32 / regs)) * regs, 0, masked);
      state.recent = int(vd);
      break;
    }
    default: b.int_op(VMSNE, VX, 0, reg, 0, b.random()(), false); break;
  }
}

void random_fp_program(Builder& b, unsigned length, bool reductions, bool half) {
  FpState state;
  state.half = half;
  if (half) state.sew = 16;
  b.set(state.sew, 0, 8);
  for (unsigned index = 0; index < length; ++index) {
    unsigned roll = unsigned(b.pick(100));
    if (roll < 6) {
      fp_vset(b, state);
    } else if (roll < 9) {
      b.write_vstart(b.pick(vlmax_of(state.sew, state.lmul_log)));
    } else if (roll < 70) {
      random_fp_insn(b, state, reductions);
    } else {
      random_fp_neighbour(b, state);
    }
  }
  b.context.frm = 0;
}

// Fills a register group with one value per element from the scalar
void splat(Builder& b, unsigned vd, uint64_t scalar) {
  b.emit(enc::op(0x17, false, 0, 10, enc::OPFVF, vd), scalar);
}

void sweep_type(Builder& b, unsigned sew, unsigned lmul_code, bool reductions) {
  int lmul_log = lmul_log_of(lmul_code);
  uint64_t vlmax = vlmax_of(sew, lmul_log);
  b.set(sew, lmul_code, 1 + b.pick(vlmax));

  // Sprinkle special values over the source registers, which SEW 8 cannot
  unsigned regs = regs_of(lmul_log);
  for (unsigned reg = regs; reg < 32 && sew != 8; reg += 4 * regs) {
    b.int_op(VMSLTU, VX, 0, 24, 0, b.random()(), false);
    uint64_t box = sew == 64 ? 0 : sew == 32 ? BOX : BOX16;
    b.emit(enc::op(0x17, true, reg, 10, enc::OPFVF, reg), fp_scalar(b, sew) | box);
  }

  unsigned step = 0;
  for (const FpInsn& insn : kFpInsns) {
    bool reduction = insn.kind == REDUCE || insn.kind == WIDE_REDUCE;
    if (reduction != reductions) continue;
    if (sew == 8 && insn.kind != CONVERT) continue;
    for (unsigned form : {V, F}) {
      if (!(insn.forms & form)) continue;
      std::vector<unsigned> codes = {0};
      if (insn.kind == CONVERT)
        for (const Conversion& c : kConversions) codes.push_back(c.code);
      if (insn.kind == UNARY) codes.assign(std::begin(kUnaryCodes), std::end(kUnaryCodes));
      if (insn.kind == CONVERT) codes.erase(codes.begin());
      if (insn.kind == CONVERT && sew == 8) codes.assign(std::begin(kByteConversions), std::end(kByteConversions));
      for (unsigned code : codes) {
        bool masked = insn.kind == MERGE ? true : b.chance(0.5);
        Shape s = shape_of(insn, form, code, lmul_log);
        Registers r = pick_registers(b, insn, s, lmul_log, masked, -1);
        b.context.frm = uint8_t(step++ % 5);
        emit_fp(b, insn, form, code, r, masked, sew);
        if (b.chance(0.1)) b.write_vstart(b.pick(vlmax));
      }
    }
  }
  b.context.frm = 0;
}

void sweep_fp(Builder& b, bool reductions) {
  // Move a source that the random registers put at two EEWs
  b.avoid_two_eews = true;
  for (unsigned sew : {32u, 64u})
    for (unsigned lmul_code : {7u, 0u, 1u, 2u, 3u}) {
      if (sew == 64 && lmul_code == 7) continue;
      sweep_type(b, sew, lmul_code, reductions);
    }
  b.avoid_two_eews = false;
}

}  // namespace

void random_fp(Builder& b, unsigned length, bool reductions, bool keep_two_eews) {
  b.avoid_two_eews = !keep_two_eews;
  random_fp_program(b, length, reductions, false);
}

void random_fp16(Builder& b, unsigned length, bool reductions) {
  b.avoid_two_eews = true;
  random_fp_program(b, length, reductions, true);
}

// Every binary16 bit pattern through vfrec7 and vfrsqrt7, frm stepping
void test_fp16_estimate(Builder& b) {
  b.set(16, 3, 128);
  for (unsigned start = 0; start < 0x10000; start += 128) {
    b.context.frm = uint8_t((start / 128) % 5);
    b.emit(enc::op(0x14, false, 0, 0x11, enc::OPMVV, 8));
    b.int_op(VADD, VX, 8, 8, 0, start, false);
    b.emit(enc::op(0x13, false, 8, 0x05, enc::OPFVV, 16));
    b.emit(enc::op(0x13, false, 8, 0x04, enc::OPFVV, 24));
  }

  // Repeat the smallest subnormals of both signs, whose reciprocal
  // overflows, under every rounding mode
  for (uint8_t frm = 0; frm < 5; ++frm) {
    b.context.frm = frm;
    for (unsigned start : {0x0000u, 0x0080u, 0x8000u, 0x8080u}) {
      b.emit(enc::op(0x14, false, 0, 0x11, enc::OPMVV, 8));
      b.int_op(VADD, VX, 8, 8, 0, start, false);
      b.emit(enc::op(0x13, false, 8, 0x05, enc::OPFVV, 16));
    }
  }
  b.context.frm = 0;
}

void test_fp16_sweep(Builder& b) {
  b.avoid_two_eews = true;
  for (unsigned lmul_code : {6u, 7u, 0u, 1u, 2u, 3u}) {
    sweep_type(b, 16, lmul_code, false);
    sweep_type(b, 16, lmul_code, true);
  }
  for (unsigned lmul_code : {5u, 6u, 7u, 0u, 1u, 2u}) sweep_type(b, 8, lmul_code, false);
  b.avoid_two_eews = false;
}

void test_fp_arith(Builder& b) { sweep_fp(b, false); }

void test_fp_reduction(Builder& b) {
  sweep_fp(b, true);

  // Reductions at vl 0, with vstart not 0 and with every element masked off
  b.set(32, 0, 0);
  b.emit(enc::op(0x03, false, 8, 12, enc::OPFVV, 4));
  b.set(32, 1, 16);
  b.write_vstart(3);
  b.emit(enc::op(0x01, false, 8, 12, enc::OPFVV, 4));
  b.int_op(VMSNE, VV, 0, 8, 8, 0, false);
  b.emit(enc::op(0x07, true, 8, 12, enc::OPFVV, 4));
  b.emit(enc::op(0x33, true, 8, 12, enc::OPFVV, 5));
}

void test_fp_eew(Builder& b) {
  for (unsigned sew : {8u, 16u, 32u, 64u}) {
    for (int lmul_log = -3; lmul_log <= 3; ++lmul_log) {
      if (lmul_log < sew_log_of(sew) - 3) continue;
      b.set(sew, lmul_code_of(lmul_log), 1 + b.pick(vlmax_of(sew, lmul_log)));

      // Every conversion, then one instruction of each other kind
      for (const Conversion& c : kConversions) {
        b.emit(enc::op(0x12, false, 16, c.code, enc::OPFVV, 8));
      }
      for (unsigned funct6 : {0x00u, 0x30u, 0x34u, 0x3cu, 0x18u, 0x13u, 0x03u, 0x33u}) {
        const FpInsn& insn = insn_of(funct6);

        // Legal reductions belong to fp_reduction
        bool reduction = insn.kind == REDUCE || insn.kind == WIDE_REDUCE;
        if (reduction && sew >= 32 && (sew << (insn.kind == WIDE_REDUCE)) <= 64) continue;
        Shape s = shape_of(insn, V, 0x10, lmul_log);
        Registers r = pick_registers(b, insn, s, lmul_log, false, -1);
        emit_fp(b, insn, V, 0x10, r, false, sew);
      }
      splat(b, 24, BOX | 0x3F800000);
    }
  }
}

void test_fp_frm(Builder& b) {
  b.set(32, 0, 8);
  for (uint8_t frm = 0; frm < 8; ++frm) {
    b.context.frm = frm;
    b.emit(enc::op(0x00, false, 8, 12, enc::OPFVV, 16));
    b.emit(enc::op(0x08, false, 8, 12, enc::OPFVV, 17));
    b.emit(enc::op(0x18, false, 8, 0, enc::OPFVF, 18), BOX | 0x3F800000);
    b.emit(enc::op(0x12, false, 8, 0x01, enc::OPFVV, 19));
    b.emit(enc::op(0x13, false, 8, 0x10, enc::OPFVV, 20));
    b.emit(enc::op(0x2c, false, 8, 0, enc::OPFVF, 21), BOX | 0x40400000);
  }

  // Reserved frm also traps at vl 0 and with vstart at vl
  b.set(64, 0, 0);
  b.context.frm = 7;
  b.emit(enc::op(0x00, false, 8, 12, enc::OPFVV, 16));
  b.set(64, 0, 2);
  b.write_vstart(3);
  b.context.frm = 6;
  b.emit(enc::op(0x24, false, 8, 12, enc::OPFVV, 16));
  b.context.frm = 0;
  b.emit(enc::op(0x24, false, 8, 12, enc::OPFVV, 16));
}

void test_fp_nanbox(Builder& b) {
  const uint64_t uppers[] = {0xFFFFFFFFull, 0x00000000ull, 0xFFFFFFFEull, 0x7FFFFFFFull, 0x12345678ull};
  const uint32_t values[] = {0x3F800000, 0xC0490FDB, 0x7F800001, 0x00000001};
  b.set(32, 1, 16);
  for (uint64_t upper : uppers) {
    for (uint32_t value : values) {
      uint64_t scalar = upper << 32 | value;
      b.emit(enc::op(0x00, false, 8, 10, enc::OPFVF, 16), scalar);
      b.emit(enc::op(0x17, false, 0, 10, enc::OPFVF, 18), scalar);
      b.emit(enc::op(0x17, true, 8, 10, enc::OPFVF, 20), scalar);
      b.emit(enc::op(0x18, true, 8, 10, enc::OPFVF, 2), scalar);
      b.emit(enc::op(0x08, true, 8, 10, enc::OPFVF, 22), scalar);
      b.emit(enc::op(0x1f, true, 8, 10, enc::OPFVF, 3), scalar);
      b.emit(enc::op(0x2c, true, 8, 10, enc::OPFVF, 26), scalar);
      b.emit(enc::op(0x30, true, 12, 10, enc::OPFVF, 28), scalar);
      b.emit(enc::op(0x3c, true, 12, 10, enc::OPFVF, 24), scalar);
    }
  }

  // Binary64 scalars are taken whole
  b.set(64, 0, 4);
  b.emit(enc::op(0x17, true, 8, 10, enc::OPFVF, 18), 0x000000003F800000ull);
  b.emit(enc::op(0x00, true, 8, 10, enc::OPFVF, 19), 0xFFFFFFFF3F800000ull);
}

void test_fp_fflags(Builder& b) {
  for (unsigned sew : {32u, 64u}) {
    bool wide = sew == 64;
    uint64_t box = wide ? 0 : BOX;
    auto value = [&](uint32_t single, uint64_t dbl) { return wide ? dbl : box | single; };
    b.set(sew, 0, 4);

    // Operands: sNaN, qNaN, zero, one, largest, smallest normal, three, minus one
    splat(b, 8, value(0x7F800001, 0x7FF0000000000001ull));
    splat(b, 9, value(0x7FC00000, 0x7FF8000000000000ull));
    splat(b, 10, value(0x00000000, 0));
    splat(b, 11, value(0x3F800000, 0x3FF0000000000000ull));
    splat(b, 12, value(0x7F7FFFFF, 0x7FEFFFFFFFFFFFFFull));
    splat(b, 13, value(0x00800000, 0x0010000000000000ull));
    splat(b, 14, value(0x40400000, 0x4008000000000000ull));
    splat(b, 15, value(0xBF800000, 0xBFF0000000000000ull));

    // One flag at a time, then none
    b.emit(enc::op(0x00, false, 8, 11, enc::OPFVV, 16));
    b.emit(enc::op(0x20, false, 11, 10, enc::OPFVV, 16));
    b.emit(enc::op(0x24, false, 12, 12, enc::OPFVV, 16));
    b.emit(enc::op(0x24, false, 13, 13, enc::OPFVV, 16));
    b.emit(enc::op(0x20, false, 11, 14, enc::OPFVV, 16));
    b.emit(enc::op(0x00, false, 11, 11, enc::OPFVV, 16));
    b.emit(enc::op(0x13, false, 15, 0x00, enc::OPFVV, 16));
    b.emit(enc::op(0x12, false, 12, 0x01, enc::OPFVV, 16));
    b.emit(enc::op(0x1b, false, 9, 11, enc::OPFVV, 17));
    b.emit(enc::op(0x18, false, 9, 11, enc::OPFVV, 17));
    b.emit(enc::op(0x18, false, 8, 11, enc::OPFVV, 17));
    b.emit(enc::op(0x13, false, 10, 0x05, enc::OPFVV, 16));
    b.emit(enc::op(0x13, false, 15, 0x04, enc::OPFVV, 16));
    b.emit(enc::op(0x04, false, 8, 11, enc::OPFVV, 16));
    b.emit(enc::op(0x08, false, 8, 11, enc::OPFVV, 16));
    b.emit(enc::op(0x13, false, 8, 0x10, enc::OPFVV, 16));

    // A masked-off signaling NaN raises nothing
    b.int_op(VMSNE, VV, 0, 11, 11, 0, false);
    b.emit(enc::op(0x00, true, 8, 11, enc::OPFVV, 16));
    b.emit(enc::op(0x2c, true, 8, 11, enc::OPFVV, 16));
  }

  // Narrowing overflow and underflow
  b.set(64, 0, 4);
  splat(b, 12, 0x7FEFFFFFFFFFFFFFull);
  splat(b, 13, 0x0000000000000001ull);
  b.set(32, 7, 4);
  b.emit(enc::op(0x12, false, 12, 0x14, enc::OPFVV, 16));
  b.emit(enc::op(0x12, false, 13, 0x14, enc::OPFVV, 16));
  b.emit(enc::op(0x12, false, 12, 0x15, enc::OPFVV, 17));
}

void test_fp_chain(Builder& b) {
  for (unsigned sew : {32u, 64u}) {
    for (unsigned lmul_code : {0u, 1u, 2u, 3u}) {
      unsigned regs = 1u << lmul_code;
      b.set(sew, lmul_code, 256);
      uint64_t base = PLAIN_BASE + 0x3000 + b.pick(0x400) * 8;

      // Load into the FP pipe, chain FP to FP, then to integer and store
      b.unit_load(sew, 8, base, false);
      b.emit(enc::op(0x12, false, 8, 0x03, enc::OPFVV, 16));
      b.emit(enc::op(0x24, false, 16, 10, enc::OPFVF, 24), sew == 32 ? BOX | 0x3FC00000 : 0x3FF8000000000000ull);
      b.int_op(VADD, VV, 8 + regs % 8, 24, 16, 0, false);
      b.unit_store(sew, 24, base + 0x4000, false);
      b.emit(enc::op(0x2c, false, 24, 16, enc::OPFVV, 8));
      b.unit_store(sew, 8, base + 0x8000, false);
    }
  }
}

void test_fp_age(Builder& b) {
  b.set(32, 1, 16);
  splat(b, 4, BOX | 0x3F800000);

  // FP-pipe work right behind a reduction, dependent and independent
  for (unsigned round = 0; round < 3; ++round) {
    b.emit(enc::op(0x01, false, 8, 4, enc::OPFVV, 2));
    b.emit(enc::op(0x00, false, 2, 2, enc::OPFVV, 18));
    b.emit(enc::op(0x24, false, 12, 16, enc::OPFVV, 20));
    b.emit(enc::op(0x2c, false, 20, 16, enc::OPFVV, 24));
    b.emit(enc::op(0x33, false, 8, 4, enc::OPFVV, 6));
    b.emit(enc::op(0x30, false, 12, 16, enc::OPFVV, 24));

    // A reduction right behind FP-pipe work it depends on, and one it does not
    b.emit(enc::op(0x24, false, 12, 16, enc::OPFVV, 20));
    b.emit(enc::op(0x03, false, 20, 4, enc::OPFVV, 2));
    b.emit(enc::op(0x20, false, 12, 16, enc::OPFVV, 28));
    b.emit(enc::op(0x07, false, 8, 4, enc::OPFVV, 3));
  }

  // Dot product over two strips: vle32, vle32, vfmul.vv, vfredusum.vs
  const uint64_t a_base = PLAIN_BASE + 0x60000, b_base = PLAIN_BASE + 0x61000;
  b.set(32, 0, 8);
  splat(b, 1, BOX);
  b.set(32, 2, 16);
  for (unsigned strip = 0; strip < 2; ++strip) {
    b.unit_load(32, 8, a_base + strip * 64, false);
    b.unit_load(32, 12, b_base + strip * 64, false);
    b.emit(enc::op(0x12, false, 8, 0x03, enc::OPFVV, 8));
    b.emit(enc::op(0x12, false, 12, 0x03, enc::OPFVV, 12));
    b.emit(enc::op(0x24, false, 8, 12, enc::OPFVV, 16));
    b.emit(enc::op(0x01, false, 16, 1, enc::OPFVV, 1));
  }
  b.set(32, 0, 1);
  b.unit_store(32, 1, a_base + 0x800, false);
}

// Every entry of the vfrec7 and vfrsqrt7 tables, then the special operands, at e32 and e64
void test_fp_estimate(Builder& b) {
  for (unsigned sew : {32u, 64u}) {
    unsigned shift = sew == 32 ? 16 : 45;
    uint64_t one = sew == 32 ? 0x3F800000ull : 0x3FF0000000000000ull;
    uint64_t two = sew == 32 ? 0x40000000ull : 0x4000000000000000ull;
    b.set(sew, 3, 256);

    // Build the operands: 1.0 and 2.0 with each of the upper seven significand bits
    for (unsigned half = 0; half < 2; ++half) {
      unsigned vlmax = 8 * 256 / sew;
      for (unsigned start = 0; start < 128; start += vlmax) {
        b.emit(enc::op(0x14, false, 0, 0x11, enc::OPMVV, 8));
        b.int_op(VADD, VX, 8, 8, 0, start, false);
        b.int_op(VSLL, VX, 8, 8, 0, shift, false);
        b.int_op(VADD, VX, 8, 8, 0, half ? two : one, false);

        // Take the reciprocal and square-root estimates of each
        b.emit(enc::op(0x13, false, 8, 0x05, enc::OPFVV, 16));
        b.emit(enc::op(0x13, false, 8, 0x04, enc::OPFVV, 24));
      }
    }

    // Add subnormal and negative operands
    b.int_op(VSRL, VX, 8, 8, 0, 12, false);
    b.emit(enc::op(0x13, false, 8, 0x05, enc::OPFVV, 16));
    b.emit(enc::op(0x13, false, 8, 0x04, enc::OPFVV, 24));
    b.emit(enc::op(0x09, false, 8, 8, enc::OPFVV, 16));
    b.emit(enc::op(0x13, false, 16, 0x05, enc::OPFVV, 24));

    // Take the square root and both estimates of infinities, zeros and NaNs
    const uint64_t specials32[] = {0x7F800000, 0xFF800000, 0x00000000, 0x80000000, 0x7FC00000, 0x7F800001};
    const uint64_t specials64[] = {0x7FF0000000000000ull, 0xFFF0000000000000ull, 0, 0x8000000000000000ull,
                                   0x7FF8000000000000ull, 0x7FF0000000000001ull};
    for (unsigned index = 0; index < 6; ++index) {
      splat(b, 8, sew == 32 ? BOX | specials32[index] : specials64[index]);
      b.emit(enc::op(0x13, false, 8, 0x00, enc::OPFVV, 16));
      b.emit(enc::op(0x13, false, 8, 0x05, enc::OPFVV, 24));
      b.emit(enc::op(0x13, false, 8, 0x04, enc::OPFVV, 16));
    }
  }
}

}  // namespace tb
