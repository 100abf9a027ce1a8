// Bit-manipulation programs
#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "tb_program.h"

namespace tb {

namespace {

using enc::OPFVF;
using enc::OPFVV;
using enc::OPIVI;
using enc::OPIVV;
using enc::OPIVX;
using enc::OPMVV;
using enc::OPMVX;

// funct6 of the new instructions
constexpr unsigned VANDN = 0x01, VXUNARY0 = 0x12, VROR = 0x14, VROL = 0x15, VWSLL = 0x35;

// VXUNARY0 codes
constexpr unsigned VZEXT_VF8 = 0x02, VSEXT_VF8 = 0x03, VZEXT_VF4 = 0x04, VSEXT_VF4 = 0x05;
constexpr unsigned VZEXT_VF2 = 0x06, VSEXT_VF2 = 0x07, VBREV8 = 0x08, VREV8 = 0x09, VBREV = 0x0A;
constexpr unsigned VCLZ = 0x0C, VCTZ = 0x0D, VCPOP = 0x0E;

// RVV 1.0 instructions on the same funct6 values
constexpr unsigned VREDAND = 0x01, VFREDUSUM = 0x01, VSBC = 0x12, VFUNARY0 = 0x12, VMUNARY0 = 0x14;
constexpr unsigned VWADD_W = 0x35;
constexpr unsigned VMSBF = 0x01, VMSOF = 0x02, VMSIF = 0x03, VIOTA = 0x10, VID = 0x11;
constexpr unsigned CVT_XU_F = 0x00, CVT_X_F = 0x01, CVT_F_XU = 0x02, CVT_F_X = 0x03, CVT_RTZ_XU_F = 0x06;
constexpr unsigned CVT_RTZ_X_F = 0x07, WCVT_F_F = 0x0C, NCVT_F_F = 0x14;

// LMUL codes
constexpr unsigned MF8 = 5, MF4 = 6, MF2 = 7, M1 = 0, M2 = 1, M4 = 2, M8 = 3;

constexpr Verdict LEGAL = Verdict::LEGAL, ILLEGAL = Verdict::ILLEGAL;
constexpr uint64_t CHAIN_LIMIT = 4;
constexpr uint64_t CHAIN_BASE = PLAIN_BASE + 0x48000ull;
constexpr uint64_t MIX_BASE = PLAIN_BASE + 0x20000ull;
constexpr uint64_t MIX_SIZE = 0x10000ull;
constexpr unsigned SCALAR_REG = 11;

struct Instruction {
  const char* name;
  unsigned funct6;
  unsigned funct3;
  unsigned code;
};

// Positions in the table below
enum SingleWidth { ANDN_VV, ANDN_VX, BREV, BREV8, REV8, CLZ, CTZ, CPOP, ROL_VV, ROL_VX, ROR_VV, ROR_VX, ROR_VI };

const Instruction kSingleWidth[] = {
    {"vandn.vv", VANDN, OPIVV, 0},
    {"vandn.vx", VANDN, OPIVX, 0},
    {"vbrev.v", VXUNARY0, OPMVV, VBREV},
    {"vbrev8.v", VXUNARY0, OPMVV, VBREV8},
    {"vrev8.v", VXUNARY0, OPMVV, VREV8},
    {"vclz.v", VXUNARY0, OPMVV, VCLZ},
    {"vctz.v", VXUNARY0, OPMVV, VCTZ},
    {"vcpop.v", VXUNARY0, OPMVV, VCPOP},
    {"vrol.vv", VROL, OPIVV, 0},
    {"vrol.vx", VROL, OPIVX, 0},
    {"vror.vv", VROR, OPIVV, 0},
    {"vror.vx", VROR, OPIVX, 0},
    {"vror.vi", VROR, OPIVI, 0},
};

const Instruction kWidening[] = {
    {"vwsll.vv", VWSLL, OPIVV, 0},
    {"vwsll.vx", VWSLL, OPIVX, 0},
    {"vwsll.vi", VWSLL, OPIVI, 0},
};

unsigned regs_of(unsigned lmul_code) { return lmul_code < 4 ? 1u << lmul_code : 1u; }

// A widening destination has twice the LMUL, and at least one register
unsigned wide_regs_of(unsigned lmul_code) { return lmul_code < 4 ? 2u << lmul_code : 1u; }

uint64_t vlmax_of(unsigned sew, unsigned lmul_code) {
  return lmul_code < 4 ? (256u << lmul_code) / sew : (256u >> (8 - lmul_code)) / sew;
}

// SEW may not pass LMUL x ELEN
bool legal_type(unsigned sew, unsigned lmul_code) { return lmul_code < 4 || sew <= (64u >> (8 - lmul_code)); }

uint64_t ones_of(unsigned sew) { return sew == 64 ? ~0ull : (1ull << sew) - 1; }

bool unary(const Instruction& instruction) { return instruction.funct3 == OPMVV; }

bool reads_vs1(const Instruction& instruction) { return instruction.funct3 == OPIVV; }

// Encode one new instruction. The amount goes to x[rs1] of a .vx form and
// to the immediate of a .vi form, and vror.vi keeps its bit 5 in bit 26.
Step& issue(Builder& b, const Instruction& instruction, unsigned vd, unsigned vs2, unsigned vs1, uint64_t amount,
            bool masked) {
  unsigned funct6 = instruction.funct6;
  unsigned field = vs1;
  uint64_t scalar = 0;
  if (instruction.funct3 == OPMVV) field = instruction.code;
  if (instruction.funct3 == OPIVX) {
    field = SCALAR_REG;
    scalar = amount;
  }
  if (instruction.funct3 == OPIVI) {
    field = static_cast<unsigned>(amount & 31);
    if (funct6 == VROR) funct6 |= static_cast<unsigned>(amount >> 5 & 1);
  }
  return b.emit(enc::op(funct6, masked, vs2, field, instruction.funct3, vd), scalar);
}

void expect(Builder& b, Verdict verdict, unsigned funct6, unsigned funct3, unsigned vd, unsigned vs2, unsigned vs1,
            bool masked = false, uint64_t scalar = 0) {
  b.emit(enc::op(funct6, masked, vs2, vs1, funct3, vd), scalar).verdict = verdict;
}

void read_state(Builder& b) {
  b.csr_read(csr_number::VSTART);
  b.csr_read(csr_number::VL);
  b.csr_read(csr_number::VTYPE);
}

// Amounts and data at the edges of an element
std::vector<uint64_t> edge_values(unsigned sew) {
  uint64_t ones = ones_of(sew);
  return {0, 1, ones, 1ull << (sew - 1), 0x0123456789ABCDEFull & ones, 0x80, 0x5555555555555555ull & ones,
          1ull << (sew - 8)};
}

std::vector<uint64_t> edge_amounts(unsigned sew) {
  uint64_t ones = ones_of(sew);
  return {0, 1, sew - 1ull, sew, sew + 1ull, 2ull * sew - 1, (2ull * sew) & ones, ones};
}

// Every new instruction beside every RVV 1.0 instruction that shares its funct6
void test_zvbb_decode(Builder& b) {
  for (unsigned sew : {8u, 16u, 32u, 64u}) {
    b.set(sew, M1, vlmax_of(sew, M1));
    for (const Instruction& instruction : kSingleWidth)
      issue(b, instruction, 4, 8, 9, b.random()(), b.chance(0.5)).verdict = LEGAL;

    // Rotate by immediates below, at and above 32
    for (unsigned amount : {0u, 7u, 31u, 32u, 33u, 40u, 47u, 63u})
      issue(b, kSingleWidth[ROR_VI], 5, 8, 0, amount, false).verdict = LEGAL;
    if (sew <= 32)
      for (const Instruction& instruction : kWidening)
        issue(b, instruction, 6, 8, 9, b.random()(), false).verdict = LEGAL;
  }

  // Reductions on 000001
  b.set(32, M1, 8);
  expect(b, LEGAL, VREDAND, OPMVV, 1, 8, 9);
  issue(b, kSingleWidth[ANDN_VV], 2, 1, 8, 0, false).verdict = LEGAL;
  expect(b, LEGAL, VFREDUSUM, OPFVV, 1, 8, 9);
  issue(b, kSingleWidth[ANDN_VX], 3, 1, 0, 0xF0F0F0F0F0F0F0F0ull, true).verdict = LEGAL;
  expect(b, ILLEGAL, VANDN, OPIVI, 3, 8, 5);
  expect(b, ILLEGAL, VANDN, OPMVX, 3, 8, SCALAR_REG, false, 5);
  expect(b, ILLEGAL, VANDN, OPFVF, 3, 8, SCALAR_REG, false, 0xFFFFFFFF3F800000ull);

  // Carries and conversions on 010010
  expect(b, LEGAL, VSBC, OPIVV, 4, 8, 9, true);
  issue(b, kSingleWidth[CLZ], 5, 4, 0, 0, false).verdict = LEGAL;
  expect(b, LEGAL, VSBC, OPIVX, 4, 8, SCALAR_REG, true, 0x12345678);
  issue(b, kSingleWidth[CTZ], 5, 4, 0, 0, true).verdict = LEGAL;
  for (unsigned code : {VZEXT_VF2, VSEXT_VF2, VZEXT_VF4, VSEXT_VF4}) {
    expect(b, LEGAL, VXUNARY0, OPMVV, 4, 9, code, b.chance(0.5));
    issue(b, kSingleWidth[CPOP], 5, 4, 0, 0, false).verdict = LEGAL;
  }
  for (unsigned code : {CVT_XU_F, CVT_X_F, CVT_F_XU, CVT_F_X, CVT_RTZ_XU_F, CVT_RTZ_X_F}) {
    expect(b, LEGAL, VFUNARY0, OPFVV, 4, 9, code);
    issue(b, kSingleWidth[BREV], 5, 4, 0, 0, false).verdict = LEGAL;
  }
  expect(b, LEGAL, VFUNARY0, OPFVV, 6, 9, WCVT_F_F);
  expect(b, LEGAL, VFUNARY0, OPFVV, 4, 6, NCVT_F_F);
  issue(b, kSingleWidth[BREV8], 5, 4, 0, 0, false).verdict = LEGAL;
  issue(b, kSingleWidth[REV8], 5, 4, 0, 0, false).verdict = LEGAL;
  for (unsigned code : {0x00u, 0x01u, 0x0Bu, 0x0Fu, 0x10u, 0x1Fu}) expect(b, ILLEGAL, VXUNARY0, OPMVV, 4, 9, code);
  expect(b, ILLEGAL, VSBC, OPIVI, 4, 8, 3, true);
  expect(b, ILLEGAL, VXUNARY0, OPMVX, 4, 8, SCALAR_REG, false, 1);
  b.set(64, M1, 4);
  for (unsigned code : {VZEXT_VF8, VSEXT_VF8}) {
    expect(b, LEGAL, VXUNARY0, OPMVV, 4, 9, code);
    issue(b, kSingleWidth[CLZ], 5, 4, 0, 0, false).verdict = LEGAL;
  }

  // Mask unary ops on 010100
  b.set(32, M1, 8);
  for (unsigned code : {VMSBF, VMSOF, VMSIF}) {
    expect(b, LEGAL, VMUNARY0, OPMVV, 3, 9, code);
    issue(b, kSingleWidth[ROR_VV], 5, 8, 3, 0, false).verdict = LEGAL;
  }
  expect(b, LEGAL, VMUNARY0, OPMVV, 4, 9, VIOTA);
  issue(b, kSingleWidth[ROR_VX], 5, 4, 0, 35, false).verdict = LEGAL;
  expect(b, LEGAL, VMUNARY0, OPMVV, 4, 0, VID);
  issue(b, kSingleWidth[ROR_VI], 5, 8, 0, 36, true).verdict = LEGAL;
  issue(b, kSingleWidth[ROR_VI], 6, 8, 0, 4, true).verdict = LEGAL;
  expect(b, ILLEGAL, VMUNARY0, OPFVV, 4, 8, 9);

  // Rotates left on 010101, which RVV 1.0 leaves free
  issue(b, kSingleWidth[ROL_VV], 5, 4, 8, 0, false).verdict = LEGAL;
  issue(b, kSingleWidth[ROL_VX], 6, 4, 0, 0x61, true).verdict = LEGAL;
  expect(b, ILLEGAL, VROL, OPMVV, 4, 8, 9);
  expect(b, ILLEGAL, VROL, OPFVV, 4, 8, 9);

  // Widening adds on 110101
  expect(b, LEGAL, VWADD_W, OPMVV, 4, 6, 9);
  issue(b, kWidening[0], 6, 4, 5, 0, false).verdict = LEGAL;
  expect(b, LEGAL, VWADD_W, OPMVX, 4, 6, SCALAR_REG, true, 0x8000);
  issue(b, kWidening[1], 6, 4, 0, 40, true).verdict = LEGAL;
  issue(b, kWidening[2], 6, 4, 0, 31, false).verdict = LEGAL;
  expect(b, ILLEGAL, VWSLL, OPFVV, 4, 8, 9);
  expect(b, ILLEGAL, VWSLL, OPFVF, 4, 8, SCALAR_REG, false, 0xFFFFFFFF3F800000ull);
  read_state(b);

  // Rotate right by 40 at e64, and every other immediate at every SEW
  b.set(64, M1, 4);
  issue(b, kSingleWidth[ROR_VI], 4, 8, 0, 40, false).verdict = LEGAL;
  for (unsigned sew : {8u, 16u, 32u, 64u}) {
    b.set(sew, M2, vlmax_of(sew, M2));
    for (unsigned amount = 0; amount < 64; ++amount)
      issue(b, kSingleWidth[ROR_VI], 4 + 2 * (amount % 2), 8, 0, amount, amount % 3 == 0).verdict = LEGAL;
  }
}

// Register checks: misaligned groups, masked writes to v0 and forbidden widening overlaps
void test_zvbb_illegal(Builder& b) {
  b.set(8, M1, 32);
  b.write_vstart(3);
  issue(b, kSingleWidth[CLZ], 0, 8, 0, 0, true).verdict = ILLEGAL;
  read_state(b);
  b.set(8, M2, 64);
  b.write_vstart(3);
  issue(b, kSingleWidth[CLZ], 3, 8, 0, 0, false).verdict = ILLEGAL;
  read_state(b);

  // Run the legal twins, which clear vstart
  b.set(8, M1, 32);
  issue(b, kSingleWidth[CLZ], 1, 8, 0, 0, true).verdict = LEGAL;
  b.set(8, M2, 64);
  issue(b, kSingleWidth[CLZ], 2, 8, 0, 0, false).verdict = LEGAL;
  b.csr_read(csr_number::VSTART);

  // Read v0 as a source under its own mask
  b.set(32, M1, 8);
  issue(b, kSingleWidth[CLZ], 8, 0, 0, 0, true).verdict = ILLEGAL;
  issue(b, kSingleWidth[ANDN_VV], 8, 9, 0, 0, true).verdict = ILLEGAL;
  issue(b, kSingleWidth[ROR_VI], 8, 0, 0, 3, true).verdict = ILLEGAL;
  issue(b, kWidening[0], 8, 0, 9, 0, true).verdict = ILLEGAL;
  issue(b, kSingleWidth[CLZ], 8, 0, 0, 0, false).verdict = LEGAL;

  // Apply the same checks to every form at every SEW
  for (unsigned sew : {8u, 16u, 32u, 64u}) {
    b.set(sew, M1, vlmax_of(sew, M1));
    for (const Instruction& instruction : kSingleWidth) {
      issue(b, instruction, 0, 8, 9, 33, true).verdict = ILLEGAL;
      issue(b, instruction, 1, 8, 9, 33, true).verdict = LEGAL;
    }
    b.set(sew, M2, vlmax_of(sew, M2));
    b.write_vstart(1);
    for (const Instruction& instruction : kSingleWidth) {
      issue(b, instruction, 5, 8, 10, 33, false).verdict = ILLEGAL;
      issue(b, instruction, 4, 9, 10, 33, false).verdict = ILLEGAL;
      if (reads_vs1(instruction)) issue(b, instruction, 4, 8, 11, 33, false).verdict = ILLEGAL;
    }
    b.csr_read(csr_number::VSTART);
    b.set(sew, M8, vlmax_of(sew, M8));
    for (const Instruction& instruction : kSingleWidth) issue(b, instruction, 12, 16, 24, 33, false).verdict = ILLEGAL;
    read_state(b);
  }

  // Widening at e64 and m8, misaligned, on v0 and on the low half of vd
  b.set(64, M1, 4);
  for (const Instruction& instruction : kWidening) issue(b, instruction, 4, 8, 9, 3, false).verdict = ILLEGAL;
  b.set(32, M8, 64);
  for (const Instruction& instruction : kWidening) issue(b, instruction, 16, 8, 24, 3, false).verdict = ILLEGAL;
  b.set(16, M1, 16);
  for (const Instruction& instruction : kWidening) {
    issue(b, instruction, 5, 8, 9, 3, false).verdict = ILLEGAL;
    issue(b, instruction, 0, 8, 9, 3, true).verdict = ILLEGAL;
    issue(b, instruction, 4, 4, 9, 3, false).verdict = ILLEGAL;
    if (reads_vs1(instruction)) issue(b, instruction, 4, 8, 4, 3, false).verdict = ILLEGAL;
  }
  b.set(16, M2, 32);
  for (const Instruction& instruction : kWidening) {
    issue(b, instruction, 8, 9, 12, 3, false).verdict = ILLEGAL;
    issue(b, instruction, 8, 8, 12, 3, false).verdict = ILLEGAL;
    issue(b, instruction, 8, 10, 12, 3, false).verdict = LEGAL;
    if (reads_vs1(instruction)) issue(b, instruction, 8, 12, 9, 3, false).verdict = ILLEGAL;
  }

  // Overlap a fractional source with its destination
  b.set(16, MF2, 8);
  for (const Instruction& instruction : kWidening) issue(b, instruction, 4, 4, 9, 3, false).verdict = ILLEGAL;
  issue(b, kWidening[0], 4, 8, 4, 3, false).verdict = ILLEGAL;
  issue(b, kWidening[0], 4, 5, 6, 3, false).verdict = LEGAL;
  read_state(b);
}

// Widening shifts on the high half of their destination, masked and from vstart
void test_zvbb_vwsll(Builder& b) {
  for (unsigned sew : {8u, 16u, 32u}) {
    for (unsigned lmul_code : {MF8, MF4, MF2, M1, M2, M4}) {
      if (!legal_type(sew, lmul_code)) continue;
      unsigned narrow = regs_of(lmul_code);
      uint64_t vlmax = vlmax_of(sew, lmul_code);
      unsigned vd = 8;
      unsigned high = lmul_code < 4 ? vd + narrow : 24;
      unsigned other = 24 + (lmul_code < 4 && narrow == 4 ? 4 : 0);

      for (const Instruction& instruction : kWidening) {
        for (unsigned trial = 0; trial < 4; ++trial) {
          bool masked = trial % 2 == 1;
          uint64_t vl = trial < 2 ? vlmax : 1 + b.pick(vlmax);
          b.set(sew, lmul_code, vl);
          if (trial == 3) b.write_vstart(b.pick(vl));

          // Put vs2, then vs1, on the high half where LMUL is 1 or more
          unsigned vs2 = trial % 2 == 0 ? high : other;
          unsigned vs1 = trial % 2 == 0 ? other : high;
          uint64_t amount = trial == 0 ? sew + b.pick(sew) : b.pick(2 * sew);
          issue(b, instruction, vd, vs2, vs1, amount, masked).verdict = LEGAL;

          // Refill the destination so that the next trial starts from fresh sources
          b.set(8, M8, 256);
          b.unit_load(8, 8, PLAIN_BASE + 0xF0000 + 0x100 * (trial + 1), false);
        }
      }
    }
  }

  // Read the result back at once at its own width
  b.set(16, M2, 32);
  issue(b, kWidening[0], 8, 10, 12, 0, false).verdict = LEGAL;
  b.set(32, M4, 32);
  issue(b, kSingleWidth[CPOP], 16, 8, 0, 0, false).verdict = LEGAL;
  b.unit_store(32, 8, PLAIN_BASE + 0x30000, false);
}

// Edge values and amounts through every form at every SEW
void test_zvbb_values(Builder& b) {
  for (unsigned sew : {8u, 16u, 32u, 64u}) {
    std::vector<uint64_t> values = edge_values(sew);
    std::vector<uint64_t> amounts = edge_amounts(sew);
    unsigned regs = fill(b, sew, 8, values, 30);
    fill(b, sew, 16, amounts, 30);
    unsigned lmul_code = regs == 1 ? M1 : M2;
    b.set(sew, lmul_code, values.size());

    for (const Instruction& instruction : kSingleWidth) {
      if (instruction.funct3 == OPIVV || unary(instruction)) {
        issue(b, instruction, 24, 8, 16, 0, false).verdict = LEGAL;
        issue(b, instruction, 26, 16, 8, 0, true).verdict = LEGAL;
        continue;
      }
      for (uint64_t amount : amounts) {
        if (instruction.funct3 == OPIVI && amount > 63) continue;
        issue(b, instruction, 24, 8, 0, amount, false).verdict = LEGAL;
      }
      issue(b, instruction, 26, 8, 0, 0xFFFFFFFFFFFFFF00ull | sew, true).verdict = LEGAL;
    }

    // Shift each value across the whole wide element
    if (sew <= 32) {
      for (const Instruction& instruction : kWidening) {
        if (instruction.funct3 == OPIVV) {
          issue(b, instruction, 24, 8, 16, 0, false).verdict = LEGAL;
          issue(b, instruction, 28, 16, 8, 0, true).verdict = LEGAL;
          continue;
        }
        for (uint64_t amount : amounts) {
          if (instruction.funct3 == OPIVI && amount > 31) continue;
          issue(b, instruction, 24, 8, 0, amount, false).verdict = LEGAL;
        }
      }
    }

    // Count from vstart and with vl short of the values
    b.set(sew, lmul_code, values.size() - 1);
    b.write_vstart(2);
    issue(b, kSingleWidth[CLZ], 24, 8, 0, 0, false).verdict = LEGAL;
    b.write_vstart(1);
    issue(b, kSingleWidth[CTZ], 24, 8, 0, 0, true).verdict = LEGAL;
    b.set(sew, lmul_code, 0);
    issue(b, kSingleWidth[CPOP], 24, 8, 0, 0, false).verdict = LEGAL;
  }
}

// Chained counts and rotates at e64 behind the load of their source
void test_zvbb_chain(Builder& b) {
  b.program.fixed_memory = true;
  struct Pair {
    const char* name;
    size_t load;
    size_t use;
  };
  std::vector<Pair> pairs;
  const Instruction* chained[] = {&kSingleWidth[CPOP], &kSingleWidth[CPOP], &kSingleWidth[CPOP], &kSingleWidth[CLZ],
                                  &kSingleWidth[CTZ], &kSingleWidth[ROR_VI], &kSingleWidth[ANDN_VV]};
  unsigned trial = 0;
  for (const Instruction* instruction : chained) {
    b.settle_next();
    b.set(64, M8, 32);
    size_t load = b.next_step();
    b.unit_load(64, 8, CHAIN_BASE + trial * 0x1000, false);
    size_t use = b.next_step();
    issue(b, *instruction, 16, 8, 24, 40, false);
    pairs.push_back({instruction->name, load, use});
    ++trial;
  }
  for (Step& step : b.program.steps) step.verdict = LEGAL;

  b.program.measure = [pairs](const Timeline& timeline) -> std::string {
    std::string problem;
    for (const Pair& pair : pairs) {
      int64_t load = cycle_of(timeline.first_write, pair.load);
      int64_t use = cycle_of(timeline.first_write, pair.use);
      if (load < 0 || use < 0) {
        problem += (problem.empty() ? "" : "; ") + std::string(pair.name) + " or its load never wrote";
        continue;
      }
      int64_t distance = use - load;
      std::printf("[tb] %s e64 m8: load first write at cycle %lld, chained first write at cycle %lld, %lld cycles "
                  "(limit %llu)%s\n",
                  pair.name, static_cast<long long>(load), static_cast<long long>(use),
                  static_cast<long long>(distance), static_cast<unsigned long long>(CHAIN_LIMIT),
                  distance > static_cast<int64_t>(CHAIN_LIMIT) || distance < 0 ? " MISSED" : "");
      if (distance < 0 || distance > static_cast<int64_t>(CHAIN_LIMIT))
        problem += (problem.empty() ? "" : "; ") + std::string(pair.name) + " wrote its first EG " +
                   std::to_string(distance) + " cycles after the load's";
    }
    return problem;
  };
}

// One EG per cycle for every single-width form at m8 and one destination EG per cycle for vwsll at m4
void test_zvbb_rate(Builder& b) {
  b.program.fixed_memory = true;
  struct Trial {
    std::string name;
    size_t step;
    uint64_t egs;
    uint64_t elements;
  };
  std::vector<Trial> trials;
  auto measure_next = [&](const std::string& name, uint64_t egs, uint64_t elements) {
    b.settle_next();
    trials.push_back({name, b.next_step(), egs, elements});
  };

  for (unsigned sew : {8u, 16u, 32u, 64u}) {
    uint64_t vlmax = vlmax_of(sew, M8);
    b.set(sew, M8, vlmax);
    for (const Instruction& instruction : kSingleWidth) {
      measure_next(std::string(instruction.name) + " e" + std::to_string(sew) + " m8", 16, vlmax);
      issue(b, instruction, 16, 8, 24, sew + 3, false);
    }
  }
  for (unsigned sew : {8u, 16u, 32u}) {
    uint64_t vlmax = vlmax_of(sew, M4);
    b.set(sew, M4, vlmax);
    for (const Instruction& instruction : kWidening) {
      measure_next(std::string(instruction.name) + " e" + std::to_string(sew) + " m4", 16, vlmax);
      issue(b, instruction, 16, 8, 12, sew - 3, false);
    }
  }
  for (Step& step : b.program.steps) step.verdict = LEGAL;

  b.program.measure = [trials](const Timeline& timeline) -> std::string {
    std::string problem;
    double worst = 1e9;
    for (const Trial& trial : trials) {
      int64_t dispatch = cycle_of(timeline.dispatch, trial.step);
      int64_t first = cycle_of(timeline.first_write, trial.step);
      int64_t last = cycle_of(timeline.last_write, trial.step);
      auto writes = timeline.write_count.find(trial.step);
      if (dispatch < 0 || first < 0 || last < 0 || writes == timeline.write_count.end()) {
        problem += (problem.empty() ? "" : "; ") + trial.name + " never wrote";
        continue;
      }
      uint64_t span = static_cast<uint64_t>(last - first);
      double per_cycle = static_cast<double>(writes->second - 1) / static_cast<double>(span ? span : 1);
      bool missed = per_cycle + 1e-9 < 1.0 || writes->second != trial.egs;
      worst = std::min(worst, per_cycle);
      std::printf("[tb] %s: %llu EG writes, first %lld and last %lld cycles after dispatch, %.2f EGs and %.2f "
                  "elements per cycle sustained%s\n",
                  trial.name.c_str(), static_cast<unsigned long long>(writes->second),
                  static_cast<long long>(first - dispatch), static_cast<long long>(last - dispatch), per_cycle,
                  per_cycle * static_cast<double>(trial.elements) / static_cast<double>(trial.egs),
                  missed ? " MISSED" : "");
      if (missed) {
        char text[160];
        std::snprintf(text, sizeof text, "%s sustained %.2f EGs per cycle over %llu writes, 1 required",
                      trial.name.c_str(), per_cycle, static_cast<unsigned long long>(writes->second));
        problem += (problem.empty() ? "" : "; ") + std::string(text);
      }
    }
    std::printf("[tb] zvbb_rate: lowest sustained rate %.2f EGs per cycle over %zu instructions\n", worst,
                trials.size());
    return problem;
  };
}

// Generated programs of every new instruction with loads, stores and adds on the same registers
struct MixState {
  unsigned sew = 8;
  unsigned lmul_code = M1;
  uint64_t vl = 0;
};

void mix_type(Builder& b, MixState& state) {
  const unsigned lmul_codes[] = {MF8, MF4, MF2, M1, M2, M4, M8};
  do {
    state.lmul_code = lmul_codes[b.pick(7)];
    state.sew = 8u << b.pick(4);
  } while (!legal_type(state.sew, state.lmul_code));
  uint64_t vlmax = vlmax_of(state.sew, state.lmul_code);
  uint64_t avl = b.pick(vlmax + 1);
  if (b.chance(0.3)) avl = vlmax;
  if (b.chance(0.08)) avl = vlmax + 1 + b.pick(200);
  if (b.chance(0.05)) avl = 0;
  b.set(state.sew, state.lmul_code, avl);
  state.vl = std::min(avl, vlmax);
}

uint64_t mix_amount(Builder& b, unsigned sew) {
  switch (b.pick(4)) {
    case 0: return b.pick(sew);
    case 1: return sew + b.pick(sew + 1);
    case 2: return b.pick(64);
    default: return b.random()();
  }
}

void mix_single(Builder& b, const MixState& state, bool masked) {
  const Instruction& instruction = kSingleWidth[b.pick(sizeof kSingleWidth / sizeof kSingleWidth[0])];
  unsigned size = regs_of(state.lmul_code);
  unsigned vd = pick_group(b, size, masked);
  unsigned vs2 = b.chance(0.3) ? vd : pick_group(b, size, masked);
  unsigned vs1 = pick_group(b, size, masked);
  uint64_t amount = instruction.funct3 == OPIVI ? b.pick(64) : mix_amount(b, state.sew);
  issue(b, instruction, vd, vs2, vs1, amount, masked);
}

void mix_widening(Builder& b, const MixState& state, bool masked) {
  const Instruction& instruction = kWidening[b.pick(3)];
  unsigned size = regs_of(state.lmul_code);
  unsigned wide = wide_regs_of(state.lmul_code);
  unsigned vd = pick_group(b, wide, masked);

  // Draw sources clear of vd, or on its high half where the source LMUL is 1 or more
  auto source = [&]() {
    if (state.lmul_code < 4 && b.chance(0.3)) return vd + size;
    unsigned reg;
    do {
      reg = pick_group(b, size, masked);
    } while (reg + size > vd && reg < vd + wide);
    return reg;
  };
  unsigned vs2 = source();
  unsigned vs1 = source();
  uint64_t amount = instruction.funct3 == OPIVI ? b.pick(32) : mix_amount(b, 2 * state.sew);
  issue(b, instruction, vd, vs2, vs1, amount, masked);
}

void random_zvbb(Builder& b, unsigned length) {
  MixState state;
  mix_type(b, state);
  for (unsigned index = 0; index < length; ++index) {
    if (b.chance(0.1)) mix_type(b, state);
    bool masked = b.chance(0.4);
    unsigned size = regs_of(state.lmul_code);
    unsigned kind = static_cast<unsigned>(b.pick(100));

    // Start the next instruction from vstart now and then
    if (kind < 5 && state.vl > 1) {
      b.write_vstart(1 + b.pick(state.vl - 1));
      kind = 5 + static_cast<unsigned>(b.pick(75));
    }

    bool widening_type = state.sew <= 32 && state.lmul_code != M8;
    if (kind < 65) {
      mix_single(b, state, masked);
    } else if (kind < 80) {
      if (widening_type)
        mix_widening(b, state, masked);
      else
        mix_single(b, state, masked);
    } else if (kind < 88) {
      uint64_t base = MIX_BASE + (b.pick(MIX_SIZE - 0x800) & ~static_cast<uint64_t>(state.sew / 8 - 1));
      b.unit_load(state.sew, pick_group(b, size, masked), base, masked);
    } else if (kind < 94) {
      uint64_t base = MIX_BASE + (b.pick(MIX_SIZE - 0x800) & ~static_cast<uint64_t>(state.sew / 8 - 1));
      b.unit_store(state.sew, pick_group(b, size, masked), base, masked);
    } else {
      b.int_op(VADD, VV, pick_group(b, size, masked), pick_group(b, size, masked), pick_group(b, size, masked), 0,
               masked);
    }
  }
  for (Step& step : b.program.steps) step.verdict = LEGAL;
}

}  // namespace

// Pick an aligned register group at random, clear of v0 if asked
unsigned pick_group(Builder& b, unsigned size, bool avoid_v0) {
  unsigned count = 32 / size;
  unsigned reg = static_cast<unsigned>(b.pick(count)) * size;
  if (avoid_v0 && reg == 0) reg = size * (1 + static_cast<unsigned>(b.pick(count - 1)));
  return reg;
}

void add_zvbb_tests(std::map<std::string, TestBuilder>& table) {
  table["zvbb_decode"] = test_zvbb_decode;
  table["zvbb_illegal"] = test_zvbb_illegal;
  table["zvbb_vwsll"] = test_zvbb_vwsll;
  table["zvbb_values"] = test_zvbb_values;
  table["zvbb_chain"] = test_zvbb_chain;
  table["zvbb_rate"] = test_zvbb_rate;
  table["random_zvbb"] = [](Builder& b) { random_zvbb(b, 700); };
}

}  // namespace tb
