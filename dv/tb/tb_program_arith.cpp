// Arithmetic and permute programs
#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "tb_program.h"

namespace tb {

namespace {

constexpr unsigned OPIVV = enc::OPIVV, OPIVI = enc::OPIVI, OPIVX = enc::OPIVX;
constexpr unsigned OPMVV = enc::OPMVV, OPMVX = enc::OPMVX, OPFVV = enc::OPFVV, OPFVF = enc::OPFVF;
constexpr unsigned SCALAR_REG = 11;
constexpr uint64_t FP_ONE32 = 0xFFFFFFFF3F800000ull;
constexpr uint64_t FP_ONE64 = 0x3FF0000000000000ull;

int lmul_log_of(unsigned lmul_code) {
  return lmul_code < 4 ? static_cast<int>(lmul_code) : static_cast<int>(lmul_code) - 8;
}

unsigned regs_of(int emul_log) {
  return emul_log > 0 ? 1u << emul_log : 1;
}

uint64_t vlmax_of(unsigned sew, unsigned lmul_code) {
  int lmul_log = lmul_log_of(lmul_code);
  return lmul_log >= 0 ? (256u << lmul_log) / sew : (256u >> -lmul_log) / sew;
}

bool groups_overlap(unsigned a, unsigned a_regs, unsigned b, unsigned b_regs) {
  return a < b + b_regs && b < a + a_regs;
}

// A register group and its size, for the overlap search
struct Group {
  unsigned reg;
  unsigned regs;
};

// Emits one vector operation; .vx forms name x11 and carry the scalar
void op(Builder& b, unsigned funct6, unsigned funct3, unsigned vd, unsigned vs2, unsigned vs1, bool masked,
        uint64_t scalar = 0) {
  bool scalar_form = funct3 == OPIVX || funct3 == OPMVX || funct3 == OPFVF;
  b.emit(enc::op(funct6, masked, vs2, scalar_form ? SCALAR_REG : vs1, funct3, vd), scalar_form ? scalar : 0);
}

// Picks a group for a source, often the most recent destination to chain
unsigned pick_source(Builder& b, int emul_log, const ArithState& state) {
  unsigned regs = regs_of(emul_log);
  if (b.chance(0.4) && state.recent % regs == 0) return state.recent;
  return static_cast<unsigned>(b.pick(32 / regs)) * regs;
}

// Picks a destination clear of the sources and of v0 when masked, except
// now and then, so that legal overlaps and illegal ones also occur
unsigned pick_dest(Builder& b, int emul_log, const std::vector<Group>& sources, bool masked) {
  unsigned regs = regs_of(emul_log);
  unsigned vd = static_cast<unsigned>(b.pick(32 / regs)) * regs;
  if (b.chance(0.08)) return b.chance(0.3) ? static_cast<unsigned>(b.pick(32)) : vd;
  for (unsigned attempt = 0; attempt < 16; ++attempt) {
    bool clear = !(masked && vd == 0);
    for (const Group& source : sources) clear = clear && !groups_overlap(vd, regs, source.reg, source.regs);
    if (clear) break;
    vd = static_cast<unsigned>(b.pick(32 / regs)) * regs;
  }
  return vd;
}

uint64_t random_scalar(Builder& b, unsigned sew) {
  uint64_t value = b.random()();
  uint64_t top = 1ull << (sew - 1);
  switch (b.pick(6)) {
    case 0: return top;
    case 1: return top - 1;
    case 2: return ~0ull;
    case 3: return b.pick(4);
    default: return value;
  }
}

uint64_t fp_scalar(Builder& b, unsigned sew) {
  if (sew == 64) return b.chance(0.3) ? FP_ONE64 : b.random()();
  if (b.chance(0.1)) return b.random()() & 0xFFFFFFFFull;
  return 0xFFFFFFFF00000000ull | (b.random()() & 0xFFFFFFFFull);
}

// Single-width fixed point, multiply and divide: funct6, funct3 set, immediate
struct SingleOp {
  unsigned funct6;
  bool multiply_group;
  bool immediate;
};

const SingleOp single_ops[] = {
    {0x20, false, true},  {0x21, false, true},  {0x22, false, false}, {0x23, false, false},
    {0x27, false, false}, {0x2A, false, true},  {0x2B, false, true},  {0x08, true, false},
    {0x09, true, false},  {0x0A, true, false},  {0x0B, true, false},  {0x24, true, false},
    {0x25, true, false},  {0x26, true, false},  {0x27, true, false},  {0x29, true, false},
    {0x2B, true, false},  {0x2D, true, false},  {0x2F, true, false},
};

const unsigned divide_ops[] = {0x20, 0x21, 0x22, 0x23};
const unsigned widen_ops[] = {0x30, 0x31, 0x32, 0x33, 0x34, 0x35, 0x36, 0x37,
                              0x38, 0x3A, 0x3B, 0x3C, 0x3D, 0x3E, 0x3F};

void random_single(Builder& b, unsigned sew, int lmul_log, ArithState& state, bool divide) {
  SingleOp entry = divide ? SingleOp{divide_ops[b.pick(4)], true, false} : single_ops[b.pick(19)];
  unsigned form = static_cast<unsigned>(b.pick(entry.immediate ? 3 : 2));
  unsigned funct3 = entry.multiply_group ? (form == 0 ? OPMVV : OPMVX)
                                         : (form == 0 ? OPIVV : form == 1 ? OPIVX : OPIVI);
  bool masked = b.chance(0.3);
  unsigned regs = regs_of(lmul_log);
  unsigned vs2 = pick_source(b, lmul_log, state);
  unsigned vs1 = funct3 == OPIVI ? static_cast<unsigned>(b.pick(32)) : pick_source(b, lmul_log, state);
  std::vector<Group> sources = {{vs2, regs}};
  if (form == 0) sources.push_back({vs1, regs});
  unsigned vd = pick_dest(b, lmul_log, sources, masked);
  if (b.chance(0.1)) vd = vs2;
  if (masked && vd == 0 && b.chance(0.9)) vd = regs % 32;
  op(b, entry.funct6, funct3, vd, vs2, vs1, masked, random_scalar(b, sew));
  state.recent = vd;
}

void random_widen(Builder& b, unsigned sew, int lmul_log, ArithState& state) {
  unsigned funct6 = widen_ops[b.pick(15)];
  unsigned funct3 = funct6 == 0x3E || b.chance(0.5) ? OPMVX : OPMVV;
  bool wide_source = funct6 >= 0x34 && funct6 <= 0x37;
  bool masked = b.chance(0.3);
  int wide_log = std::min(lmul_log + 1, 3);
  unsigned vs2 = pick_source(b, wide_source ? wide_log : lmul_log, state);
  unsigned vs1 = pick_source(b, lmul_log, state);
  std::vector<Group> sources = {{vs2, regs_of(wide_source ? wide_log : lmul_log)}};
  if (funct3 == OPMVV) sources.push_back({vs1, regs_of(lmul_log)});
  unsigned vd = pick_dest(b, wide_log, sources, masked);

  // Put a narrow source in the upper half of the destination, as RVV 1.0 allows
  if (!wide_source && lmul_log >= 0 && lmul_log < 3 && b.chance(0.1)) vs2 = vd + regs_of(lmul_log);
  if (wide_source && b.chance(0.1)) vs2 = vd;
  op(b, funct6, funct3, vd, vs2, vs1, masked, random_scalar(b, sew));
  state.recent = vd;
}

void random_narrow(Builder& b, unsigned sew, int lmul_log, ArithState& state) {
  unsigned funct6 = 0x2C + static_cast<unsigned>(b.pick(4));
  unsigned form = static_cast<unsigned>(b.pick(3));
  unsigned funct3 = form == 0 ? OPIVV : form == 1 ? OPIVX : OPIVI;
  bool masked = b.chance(0.3);
  int wide_log = std::min(lmul_log + 1, 3);
  unsigned vs2 = pick_source(b, wide_log, state);
  unsigned vs1 = form == 2 ? static_cast<unsigned>(b.pick(32)) : pick_source(b, lmul_log, state);
  std::vector<Group> sources = {{vs2, regs_of(wide_log)}};
  if (form == 0) sources.push_back({vs1, regs_of(lmul_log)});
  unsigned vd = pick_dest(b, lmul_log, sources, masked);

  // Narrow into the lowest register of the source
  if (b.chance(0.15)) vd = vs2;
  uint64_t shift = b.chance(0.7) ? b.pick(2 * sew) : b.random()();
  op(b, funct6, funct3, vd, vs2, vs1, masked, shift);
  state.recent = vd;
}

void random_reduction(Builder& b, int lmul_log, ArithState& state) {
  bool widening = b.chance(0.2);
  unsigned funct6 = widening ? 0x30 + static_cast<unsigned>(b.pick(2)) : static_cast<unsigned>(b.pick(8));
  unsigned vs2 = pick_source(b, lmul_log, state);
  unsigned vs1 = static_cast<unsigned>(b.pick(32));
  unsigned vd = b.chance(0.2) ? vs1 : static_cast<unsigned>(b.pick(32));
  op(b, funct6, widening ? OPIVV : OPMVV, vd, vs2, vs1, b.chance(0.3));
  state.recent = vd;
}

void random_gather(Builder& b, unsigned sew, int lmul_log, ArithState& state) {
  unsigned kind = static_cast<unsigned>(b.pick(4));
  bool masked = b.chance(0.3);
  unsigned regs = regs_of(lmul_log);
  unsigned vs2 = pick_source(b, lmul_log, state);
  int index_log = kind == 3 ? lmul_log + 4 - static_cast<int>(sew_code_of(sew)) - 3 : lmul_log;
  if (index_log > 3) index_log = 3;
  unsigned vs1 = kind == 0 || kind == 3 ? pick_source(b, index_log, state) : static_cast<unsigned>(b.pick(32));
  std::vector<Group> sources = {{vs2, regs}};
  if (kind == 0 || kind == 3) sources.push_back({vs1, regs_of(index_log)});
  unsigned vd = pick_dest(b, lmul_log, sources, masked);
  uint64_t index = b.chance(0.8) ? b.pick(2048) : b.random()();
  switch (kind) {
    case 0: op(b, 0x0C, OPIVV, vd, vs2, vs1, masked); break;
    case 1: op(b, 0x0C, OPIVX, vd, vs2, vs1, masked, index); break;
    case 2: op(b, 0x0C, OPIVI, vd, vs2, vs1, masked); break;
    default: op(b, 0x0E, OPIVV, vd, vs2, vs1, masked); break;
  }
  state.recent = vd;
}

void random_slide(Builder& b, unsigned sew, int lmul_log, ArithState& state) {
  unsigned kind = static_cast<unsigned>(b.pick(sew >= 32 ? 4 : 3));
  bool up = b.chance(0.5);
  bool masked = b.chance(0.3);
  unsigned vs2 = pick_source(b, lmul_log, state);
  std::vector<Group> sources = {{vs2, regs_of(lmul_log)}};
  unsigned vd = pick_dest(b, lmul_log, sources, masked);
  if (!up && b.chance(0.15)) vd = vs2;
  uint64_t offset = b.chance(0.85) ? b.pick(40) : b.random()();
  unsigned funct6 = up ? 0x0E : 0x0F;
  switch (kind) {
    case 0: op(b, funct6, OPIVX, vd, vs2, 0, masked, offset); break;
    case 1: op(b, funct6, OPIVI, vd, vs2, static_cast<unsigned>(b.pick(32)), masked); break;
    case 2: op(b, funct6, OPMVX, vd, vs2, 0, masked, random_scalar(b, sew)); break;
    default: op(b, funct6, OPFVF, vd, vs2, 0, masked, fp_scalar(b, sew)); break;
  }
  state.recent = vd;
}

void random_compress(Builder& b, int lmul_log, ArithState& state) {
  unsigned regs = regs_of(lmul_log);
  unsigned vs2 = pick_source(b, lmul_log, state);
  unsigned vs1 = static_cast<unsigned>(b.pick(32));
  std::vector<Group> sources = {{vs2, regs}, {vs1, 1}};
  unsigned vd = pick_dest(b, lmul_log, sources, false);
  op(b, 0x17, OPMVV, vd, vs2, vs1, b.chance(0.03));
  state.recent = vd;
}

void random_whole_move(Builder& b, ArithState& state) {
  unsigned regs = 1u << b.pick(4);
  unsigned vs2 = static_cast<unsigned>(b.pick(32 / regs)) * regs;
  unsigned vd = static_cast<unsigned>(b.pick(32 / regs)) * regs;
  if (b.chance(0.03)) vd = static_cast<unsigned>(b.pick(32));
  op(b, 0x27, OPIVI, vd, vs2, regs - 1, false);
  state.recent = vd;
}

void random_mask(Builder& b, unsigned sew, int lmul_log, ArithState& state) {
  unsigned vs2 = static_cast<unsigned>(b.pick(32));
  unsigned vs1 = static_cast<unsigned>(b.pick(32));
  if (b.chance(0.4)) vs2 = state.recent;
  bool masked = b.chance(0.3);
  unsigned vd = static_cast<unsigned>(b.pick(32));
  switch (b.pick(8)) {
    case 0:
    case 1:
      op(b, 0x18 + static_cast<unsigned>(b.pick(8)), OPMVV, vd, vs2, vs1, false);
      break;
    case 2: {
      // Set-before, set-including and set-only first
      if (vd == vs2 || (masked && vd == 0)) vd = (vs2 + 1 + static_cast<unsigned>(b.pick(30))) % 32;
      if (masked && vd == 0) vd = vs2 == 1 ? 2 : 1;
      op(b, 0x14, OPMVV, vd, vs2, 1 + static_cast<unsigned>(b.pick(3)), masked);
      break;
    }
    case 3: {
      std::vector<Group> sources = {{vs2, 1}};
      vd = pick_dest(b, lmul_log, sources, masked);
      op(b, 0x14, OPMVV, vd, vs2, 0x10, masked);
      break;
    }
    case 4: {
      vd = pick_dest(b, lmul_log, {}, masked);
      op(b, 0x14, OPMVV, vd, 0, 0x11, masked);
      break;
    }
    case 5:
      op(b, 0x10, OPMVV, 5, vs2, b.chance(0.5) ? 0x10 : 0x11, masked);
      break;
    case 6:
      if (sew >= 32 && b.chance(0.4))
        op(b, 0x10, OPFVV, 5, vs2, 0, false);
      else
        op(b, 0x10, OPMVV, 5, vs2, 0, false);
      break;
    default:
      if (sew >= 32 && b.chance(0.4))
        op(b, 0x10, OPFVF, vd, 0, 0, false, fp_scalar(b, sew));
      else
        op(b, 0x10, OPMVX, vd, 0, 0, false, random_scalar(b, sew));
      break;
  }
  state.recent = vd;
}

}  // namespace

void random_arith(Builder& builder, unsigned sew, unsigned lmul_code, ArithState& state) {
  int lmul_log = lmul_log_of(lmul_code);
  unsigned roll = static_cast<unsigned>(builder.pick(state.permutes ? 100 : 51));
  if (roll < 4) {
    builder.csr(csr_number::VXRM, 5, static_cast<unsigned>(builder.pick(4)), 0, 0);
  } else if (roll < 28) {
    random_single(builder, sew, lmul_log, state, false);
  } else if (roll < 31) {
    random_single(builder, sew, lmul_log, state, true);
  } else if (roll < 43) {
    random_widen(builder, sew, lmul_log, state);
  } else if (roll < 51) {
    random_narrow(builder, sew, lmul_log, state);
  } else if (roll < 60) {
    random_reduction(builder, lmul_log, state);
  } else if (roll < 67) {
    random_gather(builder, sew, lmul_log, state);
  } else if (roll < 76) {
    random_slide(builder, sew, lmul_log, state);
  } else if (roll < 79) {
    random_compress(builder, lmul_log, state);
  } else if (roll < 83) {
    random_whole_move(builder, state);
  } else {
    random_mask(builder, sew, lmul_log, state);
  }
}

// Directed tests

namespace {

// Broadcasts a scalar into a group with vmv.v.x
void splat(Builder& b, unsigned vd, uint64_t value) {
  b.int_op(VMV, VX, vd, 0, 0, value, false);
}

void write_vxrm(Builder& b, unsigned mode) {
  b.csr(csr_number::VXRM, 5, mode, 0, 0);
}

void test_vxrm_modes(Builder& b) {
  for (unsigned mode = 0; mode < 4; ++mode) {
    write_vxrm(b, mode);
    b.csr_read(csr_number::VXRM);
    for (unsigned sew : {8u, 16u, 32u, 64u}) {
      // Average 4 + 1 and 5 + 2, that is 2.5 and 3.5
      b.set(sew, 0, 256 / sew);
      splat(b, 2, 4);
      splat(b, 3, 1);
      op(b, 0x08, OPMVV, 4, 2, 3, false);
      splat(b, 2, 5);
      op(b, 0x08, OPMVX, 5, 2, 0, false, 2);
      op(b, 0x09, OPMVX, 6, 2, 0, false, static_cast<uint64_t>(-8));
      op(b, 0x0A, OPMVV, 7, 3, 2, false);
      op(b, 0x0B, OPMVX, 8, 2, 0, false, 8);

      // Shift 11, 10 and 9 right by two, and -11 arithmetically
      splat(b, 9, 11);
      op(b, 0x2A, OPIVI, 10, 9, 2, false);
      splat(b, 9, 10);
      op(b, 0x2A, OPIVX, 11, 9, 0, false, 2);
      splat(b, 9, 9);
      op(b, 0x2A, OPIVI, 12, 9, 2, false);
      splat(b, 9, static_cast<uint64_t>(-11));
      op(b, 0x2B, OPIVI, 13, 9, 2, false);

      // Round a fractional product and a narrowing clip
      splat(b, 14, 3);
      splat(b, 15, 1ull << (sew - 2));
      op(b, 0x27, OPIVV, 16, 14, 15, false);
      if (sew <= 32) {
        b.set(sew * 2, 1, 512 / (sew * 2));
        splat(b, 18, 0x18);
        b.set(sew, 0, 256 / sew);
        op(b, 0x2E, OPIVI, 20, 18, 4, false);
        op(b, 0x2F, OPIVI, 21, 18, 4, false);
      }
    }
  }
}

void test_vxsat_sticky(Builder& b) {
  for (unsigned sew : {8u, 16u, 32u, 64u}) {
    b.csr(csr_number::VXSAT, 5, 0, 0, 0);
    b.set(sew, 1, 512 / sew);
    uint64_t top = (1ull << (sew - 1)) - 1;

    // Saturate once, then stay set through a clean instruction
    splat(b, 2, top);
    op(b, 0x21, OPIVI, 4, 2, 1, false);
    b.csr_read(csr_number::VXSAT);
    op(b, 0x21, OPIVI, 6, 4, 0, false);
    b.csr_read(csr_number::VXSAT);
    b.csr_read(csr_number::VCSR);

    // Clear it, then saturate only in masked-off elements
    b.csr(csr_number::VXSAT, 5, 0, 0, 0);
    b.int_op(VMSNE, VV, 0, 2, 2, 0, false);
    op(b, 0x21, OPIVI, 4, 2, 1, true);
    b.csr_read(csr_number::VXSAT);

    // Saturate each kind in turn, clearing between
    op(b, 0x20, OPIVX, 4, 2, 0, false, ~0ull);
    b.csr(csr_number::VCSR, 5, 0, 0, 0);
    op(b, 0x22, OPIVX, 4, 6, 0, false, ~0ull);
    b.csr(csr_number::VXSAT, 7, 1, 0, 0);
    op(b, 0x23, OPIVX, 4, 2, 0, false, 1ull << (sew - 1));
    b.csr_read(csr_number::VXSAT);
    b.csr(csr_number::VXSAT, 5, 0, 0, 0);
    splat(b, 8, 1ull << (sew - 1));
    op(b, 0x27, OPIVV, 10, 8, 8, false);
    b.csr_read(csr_number::VXSAT);
    if (sew <= 32) {
      b.csr(csr_number::VXSAT, 5, 0, 0, 0);
      b.set(sew * 2, 2, 1024 / (sew * 2));
      splat(b, 12, 0x7FFF);
      b.set(sew, 1, 512 / sew);
      op(b, 0x2E, OPIVI, 16, 12, 0, false);
      b.csr_read(csr_number::VXSAT);
      op(b, 0x2F, OPIVI, 18, 12, 0, false);
      b.csr_read(csr_number::VCSR);
    }
  }
}

void test_vsmul_min(Builder& b) {
  for (unsigned sew : {8u, 16u, 32u, 64u}) {
    for (unsigned lmul_code : {0u, 3u}) {
      for (unsigned mode = 0; mode < 4; ++mode) {
        write_vxrm(b, mode);
        b.csr(csr_number::VXSAT, 5, 0, 0, 0);
        b.set(sew, lmul_code, vlmax_of(sew, lmul_code));
        uint64_t most_negative = 1ull << (sew - 1);
        splat(b, 8, most_negative);
        op(b, 0x27, OPIVV, 16, 8, 8, false);
        b.csr_read(csr_number::VXSAT);
        op(b, 0x27, OPIVX, 24, 8, 0, false, most_negative);
        op(b, 0x27, OPIVX, 16, 8, 0, false, most_negative + 1);
        op(b, 0x27, OPIVX, 24, 8, 0, false, 1);
        b.csr_read(csr_number::VCSR);
      }
    }
  }
}

void test_divide_corners(Builder& b) {
  for (unsigned sew : {8u, 16u, 32u, 64u}) {
    b.set(sew, 1, 512 / sew);
    uint64_t most_negative = 1ull << (sew - 1);

    // Divide by zero and the signed overflow, in both forms
    splat(b, 2, most_negative);
    splat(b, 4, 0);
    splat(b, 6, ~0ull);
    for (unsigned funct6 : {0x20u, 0x21u, 0x22u, 0x23u}) {
      op(b, funct6, OPMVV, 8, 2, 4, false);
      op(b, funct6, OPMVV, 10, 2, 6, false);
      op(b, funct6, OPMVX, 12, 6, 0, false, 0);
      op(b, funct6, OPMVX, 14, 2, 0, false, ~0ull);
      op(b, funct6, OPMVV, 16, 6, 2, b.chance(0.5));
    }
  }
}

void test_widen_m4(Builder& b) {
  for (unsigned sew : {8u, 16u, 32u}) {
    b.set(sew, 2, vlmax_of(sew, 2));
    for (unsigned funct6 : widen_ops) {
      bool wide_source = funct6 >= 0x34 && funct6 <= 0x37;
      bool vector = funct6 != 0x3E;
      bool masked = b.chance(0.3);
      unsigned wide_vs2 = masked ? 24 : 0;
      op(b, funct6, vector ? OPMVV : OPMVX, 16, wide_source ? wide_vs2 : 8, 12, masked, b.random()());
    }

    // Narrow the m8 result back, and chain a widening op into a store
    op(b, 0x2F, OPIVI, 8, 16, 3, false);
    op(b, 0x3B, OPMVV, 16, 8, 4, false);
    b.set(sew * 2, 3, vlmax_of(sew * 2, 3));
    b.unit_store(sew * 2, 16, PLAIN_BASE + 0x60000 + sew * 0x100, false);
  }
}

void test_narrow_overlap(Builder& b) {
  for (unsigned sew : {8u, 16u, 32u}) {
    for (unsigned lmul_code : {6u, 7u, 0u, 1u, 2u}) {
      if (lmul_log_of(lmul_code) < 0 && sew > (64u >> -lmul_log_of(lmul_code))) continue;
      unsigned wide_regs = regs_of(lmul_log_of(lmul_code) + 1);
      b.set(sew, lmul_code, vlmax_of(sew, lmul_code) - b.pick(3));
      for (unsigned funct6 = 0x2C; funct6 <= 0x2F; ++funct6) {
        unsigned vs2 = wide_regs * (1 + static_cast<unsigned>(b.pick(32 / wide_regs - 1)));
        op(b, funct6, OPIVI, vs2, vs2, static_cast<unsigned>(b.pick(32)), false);
        op(b, funct6, OPIVX, vs2, vs2, 0, b.chance(0.5), b.pick(2 * sew));
      }
    }
  }
}

// Cycles from an instruction's dispatch to its last register-file write
std::string report_span(const Timeline& timeline, size_t step, const char* what, uint64_t* span) {
  int64_t dispatch = cycle_of(timeline.dispatch, step);
  int64_t last = cycle_of(timeline.last_write, step);
  if (dispatch < 0 || last < 0) return std::string(what) + " was not dispatched or never wrote";
  *span = static_cast<uint64_t>(last - dispatch);
  return "";
}

void test_div_m8_cycles(Builder& b) {
  b.program.fixed_memory = true;
  std::vector<std::pair<unsigned, size_t>> divides;
  for (unsigned sew : {8u, 16u, 32u, 64u}) {
    b.settle_next();
    b.set(sew, 3, vlmax_of(sew, 3));
    size_t step = b.next_step();
    op(b, 0x21, OPMVV, 16, 8, 24, false);
    divides.emplace_back(sew, step);
  }

  // Report the cycles and check that the divider is not faster than one element per cycle
  b.program.measure = [divides](const Timeline& timeline) -> std::string {
    for (const auto& divide : divides) {
      uint64_t span = 0;
      std::string problem = report_span(timeline, divide.second, "the m8 vdiv", &span);
      if (!problem.empty()) return problem;
      uint64_t elements = vlmax_of(divide.first, 3);
      std::printf("[tb] vdiv.vv e%u m8: %llu elements, %llu cycles from dispatch to the last write, %.2f cycles per "
                  "element\n",
                  divide.first, static_cast<unsigned long long>(elements), static_cast<unsigned long long>(span),
                  static_cast<double>(span) / static_cast<double>(elements));
      if (span < elements) return "an m8 vdiv finished faster than one element per cycle";
    }
    return "";
  };
}

void test_div_then_int(Builder& b) {
  b.program.fixed_memory = true;
  std::vector<std::pair<size_t, std::vector<size_t>>> trials;
  for (unsigned sew : {8u, 32u, 64u}) {
    b.settle_next();
    b.set(sew, 3, vlmax_of(sew, 3));
    size_t divide = b.next_step();
    op(b, 0x20, OPMVV, 16, 8, 24, false);

    // Independent integer work on other registers, back to back
    b.set(sew, 0, vlmax_of(sew, 0));
    std::vector<size_t> later;
    for (unsigned index = 0; index < 3; ++index) {
      b.gap_next(0);
      later.push_back(b.next_step());
      b.int_op(index == 1 ? VXOR : VADD, VV, 4 + index, 0, 1 + index, 0, false);
    }
    trials.emplace_back(divide, later);
  }

  // The integer pipe executes in order, so nothing may write before the divide's last EG
  b.program.measure = [trials](const Timeline& timeline) -> std::string {
    for (const auto& trial : trials) {
      int64_t divide_last = cycle_of(timeline.last_write, trial.first);
      int64_t divide_dispatch = cycle_of(timeline.dispatch, trial.first);
      if (divide_last < 0 || divide_dispatch < 0) return "the divide was not dispatched or never wrote";
      for (size_t step : trial.second) {
        int64_t write = cycle_of(timeline.first_write, step);
        if (write < 0) return "the integer op of step " + std::to_string(step) + " never wrote";
        std::printf("[tb] divide step %zu: last write %lld cycles after dispatch, integer op step %zu writes %lld "
                    "cycles after it\n",
                    trial.first, static_cast<long long>(divide_last - divide_dispatch), step,
                    static_cast<long long>(write - divide_last));
        if (write <= divide_last)
          return "the integer op of step " + std::to_string(step) + " wrote before the older divide finished";
      }
    }
    return "";
  };
}

void test_scalar_vl0(Builder& b) {
  for (unsigned sew : {8u, 16u, 32u, 64u}) {
    b.vsetivli(5, 0, enc::vtype(sew_code_of(sew), 0));
    op(b, 0x10, OPMVV, 5, 0, 0x11, false);
    op(b, 0x10, OPMVV, 6, 0, 0x10, false);
    op(b, 0x10, OPMVV, 7, 8, 0, false);
    op(b, 0x10, OPMVV, 5, 9, 0x11, true);
    op(b, 0x10, OPMVX, 8, 0, 0, false, 0x1234);
    if (sew >= 32) {
      op(b, 0x10, OPFVV, 5, 10, 0, false);
      op(b, 0x10, OPFVF, 10, 0, 0, false, FP_ONE32);
    }
    b.int_op(VADD, VV, 12, 8, 10, 0, false);
    b.csr_read(csr_number::VSTART);
  }

  // Run them again with vstart set and vl 0
  b.write_vstart(3);
  op(b, 0x10, OPMVV, 7, 8, 0, false);
  b.csr_read(csr_number::VSTART);
}

void test_gather_past_vlmax(Builder& b) {
  for (unsigned sew : {8u, 16u, 32u, 64u}) {
    for (unsigned lmul_code : {6u, 0u, 3u}) {
      if (lmul_log_of(lmul_code) < 0 && sew > 16) continue;
      uint64_t vlmax = vlmax_of(sew, lmul_code);
      b.set(sew, lmul_code, vlmax);

      // Indices i * 3, so that the upper two thirds fall past VLMAX
      b.emit(enc::op(0x14, false, 0, 0x11, OPMVV, 8));
      op(b, 0x25, OPMVX, 8, 8, 0, false, 3);
      op(b, 0x0C, OPIVV, 16, 0, 8, false);
      op(b, 0x0C, OPIVV, 24, 16, 8, true);
      op(b, 0x0C, OPIVX, 16, 0, 0, false, vlmax);
      op(b, 0x0C, OPIVX, 16, 0, 0, false, ~0ull);
      op(b, 0x0C, OPIVX, 16, 0, 0, false, vlmax - 1);
      op(b, 0x0C, OPIVI, 16, 0, 31, false);
      int index_log = lmul_log_of(lmul_code) + 1 - static_cast<int>(sew_code_of(sew));
      if (index_log >= -3 && index_log <= 3) {
        bool masked = b.chance(0.5);
        op(b, 0x0E, OPIVV, 16, masked ? 24 : 0, 8, masked);
      }
    }
  }
}

void test_slideup_past_vl(Builder& b) {
  for (unsigned sew : {8u, 32u, 64u}) {
    for (unsigned lmul_code : {0u, 2u}) {
      uint64_t vlmax = vlmax_of(sew, lmul_code);
      uint64_t vl = vlmax / 2 + 1;
      b.set(sew, lmul_code, vl);
      op(b, 0x0E, OPIVX, 16, 8, 0, false, vl);
      op(b, 0x0E, OPIVX, 16, 8, 0, false, vl + 5);
      op(b, 0x0E, OPIVX, 16, 8, 0, true, vl - 1);
      op(b, 0x0E, OPIVX, 16, 8, 0, false, ~0ull);
      op(b, 0x0E, OPIVI, 20, 8, 31, false);
      b.write_vstart(vl / 2);
      op(b, 0x0E, OPIVX, 16, 8, 0, false, 1);
      op(b, 0x0F, OPIVX, 16, 8, 0, false, vlmax - 1);
    }
  }
}

void test_compress_zero_mask(Builder& b) {
  for (unsigned sew : {8u, 16u, 32u, 64u}) {
    for (unsigned lmul_code : {0u, 3u}) {
      b.set(sew, lmul_code, vlmax_of(sew, lmul_code) - 1);
      b.int_op(VMSNE, VV, 1, 8, 8, 0, false);
      op(b, 0x17, OPMVV, 16, 8, 1, false);
      b.int_op(VMSEQ, VV, 2, 8, 8, 0, false);
      op(b, 0x17, OPMVV, 24, 8, 2, false);
      op(b, 0x10, OPMVV, 5, 1, 0x10, false);
    }
  }
}

void test_gather_war(Builder& b) {
  for (unsigned sew : {8u, 64u}) {
    for (unsigned lmul_code : {1u, 3u}) {
      uint64_t vlmax = vlmax_of(sew, lmul_code);
      b.set(sew, lmul_code, vlmax);
      b.emit(enc::op(0x14, false, 0, 0x11, OPMVV, 24));
      b.int_op(VRSUB, VX, 24, 24, 0, vlmax - 1, false);

      // Overwrite the gather's data and index sources right behind it
      b.settle_next();
      op(b, 0x0C, OPIVV, 16, 8, 24, false);
      b.gap_next(0);
      b.int_op(VADD, VI, 8, 8, 1, 0, false);
      b.gap_next(0);
      b.int_op(VXOR, VV, 24, 24, 24, 0, false);

      // The same behind a slide and a reduction
      b.settle_next();
      op(b, 0x0F, OPIVX, 16, 8, 0, false, 1);
      b.gap_next(0);
      b.int_op(VADD, VI, 8, 8, 3, 0, false);
      b.settle_next();
      op(b, 0x00, OPMVV, 2, 8, 3, false);
      b.gap_next(0);
      b.int_op(VSUB, VV, 8, 8, 0, 0, false);
      b.gap_next(0);
      op(b, 0x10, OPMVX, 3, 0, 0, false, 7);
    }
  }
}

void test_permute_rate(Builder& b) {
  b.program.fixed_memory = true;
  struct Trial {
    std::string name;
    size_t step;
    uint64_t egs;
    uint64_t elements;
    bool limited;
    double required;
  };
  std::vector<Trial> trials;
  auto measure_next = [&](const std::string& name, uint64_t egs, uint64_t elements, bool limited,
                          double required = 0.0) {
    b.settle_next();
    trials.push_back({name, b.next_step(), egs, elements, limited, required});
  };

  for (unsigned sew : {8u, 64u}) {
    uint64_t vlmax = vlmax_of(sew, 3);
    std::string suffix = " e" + std::to_string(sew);
    b.set(sew, 3, vlmax);
    measure_next("vslideup.vx m8" + suffix, 16, vlmax, true);
    op(b, 0x0E, OPIVX, 16, 8, 0, false, 3);
    measure_next("vslidedown.vi m8" + suffix, 16, vlmax, true);
    op(b, 0x0F, OPIVI, 16, 8, 5, false);
    measure_next("vslide1up.vx m8" + suffix, 16, vlmax, true);
    op(b, 0x0E, OPMVX, 16, 8, 0, false, 7);
    measure_next("vslide1down.vx m8" + suffix, 16, vlmax, true);
    op(b, 0x0F, OPMVX, 16, 8, 0, false, 7);
    measure_next("vmv8r.v" + suffix, 16, vlmax, true);
    op(b, 0x27, OPIVI, 16, 8, 7, false);
    measure_next("vmv4r.v" + suffix, 8, vlmax / 2, true);
    op(b, 0x27, OPIVI, 4, 24, 3, false);

    // Reverse the indices so that every element reads a source EG, and build
    // the compress mask first, because its reads of the gather's source in the
    // integer pipe would take the gather's banks
    b.emit(enc::op(0x14, false, 0, 0x11, OPMVV, 24));
    b.int_op(VRSUB, VX, 24, 24, 0, vlmax - 1, false);
    b.int_op(VMSEQ, VV, 1, 8, 8, 0, false);

    // Hold the gather to one element per cycle at SEW 64, where every second element ends an EG
    measure_next("vrgather.vv m8" + suffix, 16, vlmax, false, sew == 64 ? 1.0 : 0.0);
    op(b, 0x0C, OPIVV, 16, 8, 24, false);
    measure_next("vcompress.vm m8" + suffix, 16, vlmax, false);
    op(b, 0x17, OPMVV, 16, 8, 1, false);
    measure_next("vredsum.vs m8" + suffix, 1, vlmax, false);
    op(b, 0x00, OPMVV, 2, 8, 3, false);
  }

  // Make the gather's writes wait for an older divide to read its destination,
  // so that complete EGs queue behind the write register, and start a compress
  // in the same pipe while the last one waits
  b.settle_next();
  b.set(64, 3, vlmax_of(64, 3));
  op(b, 0x21, OPMVV, 0, 16, 8, false);
  op(b, 0x0C, OPIVV, 16, 8, 24, false);
  op(b, 0x17, OPMVV, 24, 8, 1, false);

  // Slides and whole-register moves write one EG per cycle from the first to the last
  b.program.measure = [trials](const Timeline& timeline) -> std::string {
    std::string problem;
    for (const Trial& trial : trials) {
      int64_t first = cycle_of(timeline.first_write, trial.step);
      int64_t last = cycle_of(timeline.last_write, trial.step);
      int64_t dispatch = cycle_of(timeline.dispatch, trial.step);
      if (first < 0 || last < 0 || dispatch < 0) return trial.name + " never wrote";
      uint64_t span = static_cast<uint64_t>(last - first + 1);
      uint64_t total = static_cast<uint64_t>(last - dispatch);
      std::printf("[tb] %s: %llu EGs written in %llu cycles, first write %lld and last write %llu cycles after "
                  "dispatch, %.2f elements per cycle",
                  trial.name.c_str(), static_cast<unsigned long long>(trial.egs),
                  static_cast<unsigned long long>(span), static_cast<long long>(first - dispatch),
                  static_cast<unsigned long long>(total),
                  static_cast<double>(trial.elements) / static_cast<double>(total ? total : 1));

      // Count the elements after the first write, which carries the first EG
      if (trial.required > 0) {
        uint64_t after_first = trial.elements - trial.elements / trial.egs;
        double sustained = static_cast<double>(after_first) / static_cast<double>(span > 1 ? span - 1 : 1);
        bool missed = sustained + 1e-9 < trial.required;
        std::printf(", %.2f sustained (one destination element per cycle, at least %.2f)%s", sustained,
                    trial.required, missed ? " MISSED" : "");
        if (missed && problem.empty()) {
          char text[160];
          std::snprintf(text, sizeof text, "%s sustained %.2f elements per cycle, %.2f required", trial.name.c_str(),
                        sustained, trial.required);
          problem = text;
        }
      }
      std::printf("\n");
      if (trial.limited && span > trial.egs && problem.empty())
        problem = trial.name + " took " + std::to_string(span) + " cycles for " + std::to_string(trial.egs) +
                  " EGs";
    }
    return problem;
  };
}

void test_arith_illegal(Builder& b) {
  // Widening past LMUL 4 or SEW 32, and misaligned wide groups
  b.set(8, 3, 64);
  op(b, 0x30, OPMVV, 16, 8, 0, false);
  b.set(64, 0, 4);
  op(b, 0x3B, OPMVX, 16, 8, 0, false, 3);
  op(b, 0x30, OPIVV, 16, 8, 0, false);
  b.set(16, 1, 16);
  op(b, 0x31, OPMVV, 18, 8, 12, false);
  op(b, 0x35, OPMVV, 16, 10, 12, false);
  op(b, 0x2C, OPIVI, 8, 10, 1, false);

  // Overlaps that RVV 1.0 section 5.2 forbids
  op(b, 0x31, OPMVV, 8, 8, 12, false);
  op(b, 0x2C, OPIVI, 10, 8, 1, false);
  op(b, 0x0C, OPIVV, 8, 8, 12, false);
  op(b, 0x0C, OPIVV, 8, 12, 8, false);
  op(b, 0x0C, OPIVX, 8, 8, 0, false, 1);
  op(b, 0x0E, OPIVX, 8, 8, 0, false, 1);
  op(b, 0x0E, OPMVX, 8, 8, 0, false, 1);
  op(b, 0x17, OPMVV, 8, 8, 12, false);
  op(b, 0x17, OPMVV, 8, 12, 9, false);
  op(b, 0x14, OPMVV, 8, 8, 0x10, false);
  op(b, 0x14, OPMVV, 3, 3, 1, false);
  op(b, 0x14, OPMVV, 0, 3, 2, true);
  op(b, 0x25, OPMVV, 0, 8, 12, true);

  // Reserved encodings
  op(b, 0x17, OPMVV, 8, 12, 1, true);
  op(b, 0x19, OPMVV, 8, 12, 1, true);
  op(b, 0x10, OPMVX, 8, 0, 0, true, 1);
  op(b, 0x10, OPMVX, 8, 4, 0, false, 1);
  op(b, 0x10, OPMVV, 5, 4, 0, true);
  op(b, 0x14, OPMVV, 8, 4, 0x11, false);
  op(b, 0x27, OPIVI, 8, 12, 2, false);
  op(b, 0x27, OPIVI, 8, 12, 0, true);
  op(b, 0x0F, OPIVV, 8, 12, 4, false);
  op(b, 0x30, OPIVX, 8, 12, 0, false, 1);
  op(b, 0x3E, OPMVV, 16, 8, 12, false);

  // Misaligned groups of permutes and whole-register moves
  op(b, 0x0F, OPIVI, 9, 12, 1, false);
  op(b, 0x00, OPMVV, 8, 13, 1, false);
  op(b, 0x27, OPIVI, 10, 12, 3, false);
  op(b, 0x27, OPIVI, 8, 6, 3, false);

  // vstart not 0 where RVV 1.0 forbids it
  const unsigned vstart_ops[][3] = {{0x00, OPMVV, 1}, {0x31, OPIVV, 1}, {0x17, OPMVV, 1},
                                    {0x14, OPMVV, 0x10}, {0x10, OPMVV, 0x10}, {0x10, OPMVV, 0x11},
                                    {0x14, OPMVV, 1}, {0x14, OPMVV, 2}, {0x14, OPMVV, 3}};
  for (const auto& row : vstart_ops) {
    b.write_vstart(1);
    op(b, row[0], row[1], row[0] == 0x10 ? 5 : 16, 8, row[2], false);
  }
  b.csr_read(csr_number::VSTART);

  // FP moves and slides need SEW 32 or 64
  b.set(16, 0, 8);
  op(b, 0x10, OPFVV, 5, 8, 0, false);
  op(b, 0x10, OPFVF, 8, 0, 0, false, FP_ONE32);
  op(b, 0x0E, OPFVF, 8, 12, 0, false, FP_ONE32);

  // Depend on vtype while vill is set
  b.vsetvli(5, 10, 8, enc::vtype(3, 6));
  op(b, 0x27, OPIVI, 8, 12, 0, false);
  op(b, 0x10, OPMVV, 5, 8, 0, false);
  op(b, 0x21, OPIVV, 8, 12, 4, false);
  b.csr_read(csr_number::VTYPE);
}

void test_random_arith(Builder& b) {
  random_program(b, 800, false, ArithMix::ALL);
}

void test_random_arith_xlate(Builder& b) {
  b.map_plain_table();
  b.context.priv = 1;
  b.context.xlate = true;
  b.context.asid = 1;
  random_program(b, 800, true, ArithMix::ALL);
}

void test_random_fixed_mul(Builder& b) {
  random_program(b, 800, false, ArithMix::INTEGER_PIPE);
}

}  // namespace

void add_arith_tests(std::map<std::string, TestBuilder>& table) {
  table["vxrm_modes"] = test_vxrm_modes;
  table["vxsat_sticky"] = test_vxsat_sticky;
  table["vsmul_min"] = test_vsmul_min;
  table["divide_corners"] = test_divide_corners;
  table["widen_m4"] = test_widen_m4;
  table["narrow_overlap"] = test_narrow_overlap;
  table["div_m8_cycles"] = test_div_m8_cycles;
  table["div_then_int"] = test_div_then_int;
  table["scalar_vl0"] = test_scalar_vl0;
  table["gather_past_vlmax"] = test_gather_past_vlmax;
  table["slideup_past_vl"] = test_slideup_past_vl;
  table["compress_zero_mask"] = test_compress_zero_mask;
  table["gather_war"] = test_gather_war;
  table["permute_rate"] = test_permute_rate;
  table["arith_illegal"] = test_arith_illegal;
  table["random_arith"] = test_random_arith;
  table["random_fixed_mul"] = test_random_fixed_mul;
  table["random_arith_xlate"] = test_random_arith_xlate;
}

}  // namespace tb
