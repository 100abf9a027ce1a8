// Registers read at two EEWs
#include <algorithm>
#include <cstdio>
#include <string>

#include "kdy_model_util.h"
#include "tb_program.h"

namespace tb {

namespace {

constexpr unsigned SCALAR_REG = 11;
constexpr uint64_t EEW_BASE = PLAIN_BASE + 0x40000ull;
constexpr uint64_t INDEX_MASK = 0xFF8ull;
constexpr uint64_t FP_ONE32 = 0xFFFFFFFF3F800000ull;
constexpr uint64_t FP_ONE64 = 0x3FF0000000000000ull;
constexpr unsigned MIN_RANDOM_CONFLICTS = 10;

unsigned field_shift(kdy::SourceField field) {
  switch (field) {
    case kdy::SourceField::Vd: return 7;
    case kdy::SourceField::Vs1: return 15;
    default: return 20;
  }
}

unsigned power_floor(unsigned value) {
  unsigned power = 1;
  while (power * 2 <= value && power < 8) power *= 2;
  return power;
}

// True when a group shares a register with a group of another EEW
bool clashes(const kdy::SourceGroup* groups, unsigned count, unsigned which) {
  const kdy::SourceGroup& group = groups[which];
  for (unsigned g = 0; g < count; ++g) {
    if (g == which || groups[g].eew == group.eew) continue;
    if (group.reg < groups[g].reg + groups[g].regs && groups[g].reg < group.reg + group.regs) return true;
  }
  return false;
}

// Moves one field to the next aligned base clear of every other operand,
// and of the destination too when keep_dest is set
bool move_field(uint32_t& insn, kdy::SourceGroup* groups, unsigned count, unsigned which, bool keep_dest) {
  kdy::SourceGroup& moving = groups[which];
  unsigned shift = field_shift(moving.field);
  unsigned align = power_floor(moving.regs);
  unsigned widest = 1;
  bool dest_is_source = false;
  for (unsigned g = 0; g < count; ++g) {
    widest = std::max(widest, groups[g].regs);
    dest_is_source |= groups[g].field == kdy::SourceField::Vd;
  }

  // Keep clear of a destination that is not a source, at the widest group size
  unsigned dest = (insn >> 7) & 31;
  for (unsigned step = 1; step < 32; ++step) {
    unsigned reg = (moving.reg + step * align) % 32;
    reg -= reg % align;
    if (reg + moving.regs > 32) continue;
    bool clear = !keep_dest || dest_is_source || !(reg < dest + widest && dest < reg + moving.regs);
    for (unsigned g = 0; g < count && clear; ++g)
      clear = g == which || !(reg < groups[g].reg + groups[g].regs && groups[g].reg < reg + moving.regs);
    if (!clear) continue;
    insn = (insn & ~(31u << shift)) | reg << shift;
    moving.reg = reg;
    return true;
  }
  return false;
}

}  // namespace

uint32_t with_one_eew(uint32_t insn, uint64_t vtype) {
  if (!kdy::reads_two_eews(insn, vtype)) return insn;
  kdy::SourceGroup groups[kdy::kMaxSourceGroups];
  unsigned count = kdy::source_groups(insn, vtype, groups);

  // Leave a group past v31, which is illegal for its own reason
  for (unsigned g = 0; g < count; ++g)
    if (groups[g].regs > 8 || groups[g].reg + groups[g].regs > 32) return insn;

  // Move vs1, then vs2, then the data or multiply-add destination
  for (kdy::SourceField field : {kdy::SourceField::Vs1, kdy::SourceField::Vs2, kdy::SourceField::Vd})
    for (unsigned g = 0; g < count; ++g)
      if (groups[g].field == field && clashes(groups, count, g) && !move_field(insn, groups, count, g, true))
        move_field(insn, groups, count, g, false);
  if (kdy::reads_two_eews(insn, vtype)) std::printf("[tb] no register move keeps 0x%08x at one EEW\n", insn);
  return insn;
}

uint64_t vtype_after(uint32_t insn, uint64_t rs2, uint64_t vtype) {
  if ((insn & 0x7F) != kdy::kOpVector || ((insn >> 12) & 7) != 7) return vtype;
  uint64_t requested;
  if (!(insn >> 31))
    requested = (insn >> 20) & 0x7FF;
  else if ((insn >> 30) == 3)
    requested = (insn >> 20) & 0x3FF;
  else if ((insn >> 25) == 0x40)
    requested = rs2;
  else
    return vtype;
  return kdy::vtype_illegal(requested) ? kdy::kVill : requested;
}

namespace {

constexpr unsigned OPIVV = enc::OPIVV, OPFVV = enc::OPFVV, OPMVV = enc::OPMVV, OPIVI = enc::OPIVI;
constexpr unsigned OPIVX = enc::OPIVX, OPFVF = enc::OPFVF, OPMVX = enc::OPMVX;
constexpr Verdict LEGAL = Verdict::LEGAL, ILLEGAL = Verdict::ILLEGAL;

// One directed encoding with the type it runs under
struct Case {
  unsigned sew;
  unsigned lmul_code;
  uint32_t insn;
  Verdict verdict;
};

uint32_t op(unsigned funct6, bool masked, unsigned vs2, unsigned vs1, unsigned funct3, unsigned vd) {
  return enc::op(funct6, masked, vs2, vs1, funct3, vd);
}

uint32_t store(unsigned fields, unsigned mop, unsigned mode, bool masked, unsigned eew, unsigned vs3) {
  return enc::access(true, fields - 1, mop, mode, masked, enc::width_code(eew), vs3);
}

uint32_t load(unsigned fields, unsigned mop, unsigned mode, bool masked, unsigned eew, unsigned vd) {
  return enc::access(false, fields - 1, mop, mode, masked, enc::width_code(eew), vd);
}

// Every case is legal but for the rule, and each legal one has an illegal neighbour
const Case kCases[] = {
    // Single-width integer, carry, merge and compare
    {32, 0, op(0x00, true, 0, 2, OPIVV, 1), ILLEGAL},
    {32, 0, op(0x00, true, 2, 0, OPIVV, 1), ILLEGAL},
    {32, 0, op(0x00, false, 0, 2, OPIVV, 1), LEGAL},
    {32, 0, op(0x00, true, 2, 2, OPIVV, 1), LEGAL},
    {32, 0, op(0x00, true, 0, SCALAR_REG, OPIVX, 1), ILLEGAL},
    {32, 0, op(0x25, true, 0, 3, OPIVI, 1), ILLEGAL},
    {32, 1, op(0x00, true, 0, 4, OPIVV, 2), ILLEGAL},
    {32, 0, op(0x10, true, 0, 2, OPIVV, 1), ILLEGAL},
    {32, 0, op(0x10, true, 2, 5, OPIVI, 1), LEGAL},
    {32, 0, op(0x11, true, 2, 0, OPIVV, 1), ILLEGAL},
    {32, 0, op(0x11, false, 0, 2, OPIVV, 1), LEGAL},
    {32, 0, op(0x13, true, 0, SCALAR_REG, OPIVX, 1), ILLEGAL},
    {32, 0, op(0x17, true, 0, 2, OPIVV, 1), ILLEGAL},
    {32, 0, op(0x17, false, 0, 0, OPIVV, 1), LEGAL},
    {32, 0, op(0x18, true, 0, 2, OPIVV, 1), ILLEGAL},
    {32, 0, op(0x18, true, 2, 3, OPIVV, 0), LEGAL},
    {32, 1, op(0x18, false, 2, 4, OPIVV, 2), LEGAL},
    {32, 0, op(0x12, true, 0, 6, OPMVV, 2), ILLEGAL},
    {32, 0, op(0x12, true, 3, 6, OPMVV, 2), LEGAL},

    // Widening, narrowing and multiply-add
    {16, 0, op(0x35, false, 4, 5, OPMVV, 4), ILLEGAL},
    {16, 0, op(0x35, false, 6, 7, OPMVV, 4), ILLEGAL},
    {16, 0, op(0x35, false, 4, 6, OPMVV, 4), LEGAL},
    {16, 0, op(0x31, false, 5, 6, OPMVV, 4), LEGAL},
    {16, 0, op(0x31, false, 6, 6, OPMVV, 4), LEGAL},
    {16, 0, op(0x37, true, 0, SCALAR_REG, OPMVX, 4), ILLEGAL},
    {16, 0, op(0x3D, false, 6, 5, OPMVV, 4), ILLEGAL},
    {16, 0, op(0x3D, false, 5, 6, OPMVV, 4), ILLEGAL},
    {16, 0, op(0x3D, false, 6, 7, OPMVV, 4), LEGAL},
    {16, 0, op(0x3D, false, 5, SCALAR_REG, OPMVX, 4), ILLEGAL},
    {16, 0, op(0x3E, false, 5, SCALAR_REG, OPMVX, 4), ILLEGAL},
    {16, 0, op(0x3E, false, 6, SCALAR_REG, OPMVX, 4), LEGAL},
    {16, 0, op(0x2C, false, 4, 5, OPIVV, 4), ILLEGAL},
    {16, 0, op(0x2C, false, 4, 6, OPIVV, 4), LEGAL},
    {16, 0, op(0x2F, false, 4, 5, OPIVV, 8), ILLEGAL},
    {16, 0, op(0x2C, true, 0, 1, OPIVI, 2), ILLEGAL},
    {8, 1, op(0x2E, false, 4, 6, OPIVV, 8), ILLEGAL},
    {32, 0, op(0x2D, false, 3, 2, OPMVV, 2), LEGAL},
    {32, 0, op(0x2D, true, 3, 0, OPMVV, 2), ILLEGAL},
    {32, 0, op(0x29, true, 0, SCALAR_REG, OPMVX, 2), ILLEGAL},

    // Fixed point
    {32, 0, op(0x27, true, 0, 2, OPIVV, 1), ILLEGAL},
    {32, 0, op(0x09, true, 2, 2, OPMVV, 1), LEGAL},
    {32, 0, op(0x2A, true, 0, 1, OPIVI, 1), ILLEGAL},

    // Floating point and conversions
    {32, 0, op(0x00, true, 0, 2, OPFVV, 1), ILLEGAL},
    {32, 0, op(0x00, true, 2, 3, OPFVV, 1), LEGAL},
    {32, 0, op(0x2C, false, 3, 2, OPFVV, 2), LEGAL},
    {32, 0, op(0x2C, true, 3, 0, OPFVV, 2), ILLEGAL},
    {32, 0, op(0x34, false, 4, 5, OPFVV, 4), ILLEGAL},
    {32, 0, op(0x34, false, 4, 6, OPFVV, 4), LEGAL},
    {32, 0, op(0x3C, false, 6, 5, OPFVV, 4), ILLEGAL},
    {32, 0, op(0x3C, false, 5, 1, OPFVF, 4), ILLEGAL},
    {32, 0, op(0x3C, false, 6, 7, OPFVV, 4), LEGAL},
    {32, 0, op(0x17, true, 0, 1, OPFVF, 1), ILLEGAL},
    {32, 0, op(0x17, true, 2, 1, OPFVF, 1), LEGAL},
    {32, 0, op(0x18, true, 0, 1, OPFVF, 1), ILLEGAL},
    {32, 0, op(0x12, true, 0, 0x0C, OPFVV, 4), ILLEGAL},
    {32, 0, op(0x12, true, 0, 0x11, OPFVV, 2), ILLEGAL},
    {32, 0, op(0x12, true, 2, 0x14, OPFVV, 4), LEGAL},
    {32, 0, op(0x13, true, 0, 0x04, OPFVV, 1), ILLEGAL},
    {64, 0, op(0x00, true, 0, 1, OPFVF, 1), ILLEGAL},

    // Reductions, single-width and widening
    {32, 2, op(0x00, false, 4, 5, OPMVV, 1), LEGAL},
    {32, 2, op(0x00, true, 4, 0, OPMVV, 1), ILLEGAL},
    {32, 2, op(0x00, true, 0, 8, OPMVV, 1), ILLEGAL},
    {32, 2, op(0x31, false, 4, 5, OPIVV, 1), ILLEGAL},
    {32, 2, op(0x30, false, 4, 7, OPIVV, 1), ILLEGAL},
    {32, 2, op(0x31, false, 4, 8, OPIVV, 1), LEGAL},
    {32, 2, op(0x31, false, 4, 6, OPFVV, 1), ILLEGAL},
    {32, 2, op(0x33, false, 4, 8, OPFVV, 1), LEGAL},
    {32, 2, op(0x03, false, 4, 7, OPFVV, 1), LEGAL},
    {32, 2, op(0x03, true, 4, 0, OPFVV, 1), ILLEGAL},

    // Permutes
    {8, 0, op(0x0E, false, 4, 4, OPIVV, 8), ILLEGAL},
    {16, 0, op(0x0E, false, 4, 4, OPIVV, 8), LEGAL},
    {32, 1, op(0x0E, false, 4, 5, OPIVV, 8), ILLEGAL},
    {32, 1, op(0x0E, false, 4, 6, OPIVV, 8), LEGAL},
    {64, 2, op(0x0E, false, 4, 7, OPIVV, 8), ILLEGAL},
    {32, 0, op(0x0C, false, 4, 4, OPIVV, 8), LEGAL},
    {32, 0, op(0x0C, true, 0, 4, OPIVV, 8), ILLEGAL},
    {32, 0, op(0x0C, true, 0, 1, OPIVI, 8), ILLEGAL},
    {32, 1, op(0x17, false, 4, 5, OPMVV, 8), ILLEGAL},
    {32, 1, op(0x17, false, 4, 6, OPMVV, 8), LEGAL},
    {32, 0, op(0x0E, true, 0, SCALAR_REG, OPIVX, 8), ILLEGAL},
    {32, 0, op(0x0F, true, 0, SCALAR_REG, OPMVX, 8), ILLEGAL},
    {32, 0, op(0x0E, true, 0, 1, OPFVF, 8), ILLEGAL},
    {32, 0, op(0x0F, true, 4, 2, OPIVI, 8), LEGAL},

    // Mask instructions read EEW 1 only
    {32, 0, op(0x19, false, 2, 2, OPMVV, 1), LEGAL},
    {32, 0, op(0x10, true, 0, 0x10, OPMVV, 5), LEGAL},
    {32, 0, op(0x10, true, 0, 0x11, OPMVV, 5), LEGAL},
    {32, 0, op(0x14, true, 0, 0x10, OPMVV, 8), LEGAL},
    {32, 0, op(0x14, true, 0, 0x01, OPMVV, 8), LEGAL},

    // Loads and stores
    {32, 0, store(1, 0, 0, true, 32, 0), ILLEGAL},
    {32, 0, store(1, 0, 0, true, 8, 0), ILLEGAL},
    {32, 0, store(1, 0, 0, false, 32, 0), LEGAL},
    {32, 0, store(1, 0, 0, true, 32, 2), LEGAL},
    {32, 0, store(1, 2, 13, true, 16, 0), ILLEGAL},
    {32, 0, load(1, 0, 0, true, 32, 8), LEGAL},
    {32, 0, load(1, 1, 0, true, 32, 8), ILLEGAL},
    {32, 0, load(1, 3, 0, true, 16, 8), ILLEGAL},
    {32, 0, load(1, 1, 4, true, 16, 8), LEGAL},
    {32, 0, store(1, 1, 8, false, 8, 8), ILLEGAL},
    {32, 0, store(1, 1, 8, false, 32, 8), LEGAL},
    {32, 1, store(1, 1, 9, false, 16, 8), ILLEGAL},
    {32, 1, store(1, 3, 8, false, 64, 8), ILLEGAL},
    {32, 0, store(2, 1, 9, false, 8, 8), ILLEGAL},
    {32, 0, store(2, 1, 9, false, 32, 8), LEGAL},
    {32, 0, store(2, 0, 0, true, 32, 0), ILLEGAL},
    {32, 0, store(2, 0, 0, true, 32, 2), LEGAL},
    {32, 0, store(3, 2, 13, true, 32, 0), ILLEGAL},
};

uint64_t scalar_for(Builder& b, const Case& row) {
  unsigned opcode = row.insn & 0x7F;
  unsigned funct3 = (row.insn >> 12) & 7;
  if (opcode != kdy::kOpVector) return EEW_BASE + b.pick(0x100) * 8;
  if (funct3 == OPFVF) return row.sew == 64 ? FP_ONE64 : FP_ONE32;
  return b.pick(16);
}

void expect(Builder& b, uint32_t insn, Verdict verdict, uint64_t rs1, uint64_t rs2 = 0) {
  Step& step = b.emit(insn, rs1, rs2);
  step.verdict = verdict;
}

// Clip a group to 8-byte offsets below 4 KB at e64, so that it serves as
// indices of every EEW (the upper bytes of each element are zero)
void clip_indices(Builder& b, unsigned reg) {
  b.set(64, 2, 1000);
  b.int_op(VAND, VX, reg, reg, 0, INDEX_MASK, false);
}

void test_eew_illegal(Builder& b) {
  // Give the index and store-data groups of the cases small offsets
  clip_indices(b, 4);
  clip_indices(b, 8);

  // Run each case under its own type, then read the CSRs a trap must keep
  unsigned sew = 0, lmul_code = 8;
  for (const Case& row : kCases) {
    if (row.sew != sew || row.lmul_code != lmul_code) {
      sew = row.sew;
      lmul_code = row.lmul_code;
      b.set(sew, lmul_code, 1000);
    }
    bool strided = (row.insn & 0x7F) != kdy::kOpVector && ((row.insn >> 26) & 3) == 2;
    expect(b, row.insn, row.verdict, scalar_for(b, row), strided ? 8 * (1 + b.pick(4)) : 0);
    if (row.verdict == ILLEGAL && b.chance(0.3)) {
      b.csr_read(csr_number::VL);
      b.csr_read(csr_number::VTYPE);
    }
  }

  // Keep vstart on a trap, then clear it with a legal instruction
  b.set(32, 0, 8);
  b.write_vstart(3);
  expect(b, op(0x00, true, 0, 2, OPIVV, 1), ILLEGAL, 0);
  b.csr_read(csr_number::VSTART);
  expect(b, store(1, 1, 8, false, 8, 8), ILLEGAL, EEW_BASE);
  b.csr_read(csr_number::VSTART);
  expect(b, op(0x00, true, 2, 2, OPIVV, 1), LEGAL, 0);
  b.csr_read(csr_number::VSTART);

  // Run every case again back to back, each with its vset just ahead
  for (const Case& row : kCases) {
    b.set(row.sew, row.lmul_code, 1 + b.pick(64));
    b.gap_next(0);
    expect(b, row.insn, row.verdict, scalar_for(b, row), 8);
  }
  b.csr_read(csr_number::VL);
  b.csr_read(csr_number::VTYPE);
  b.csr_read(csr_number::VSTART);
}

// Generated programs that keep every encoding that reads a register at two EEWs
void test_random_eew(Builder& b) {
  random_program(b, 800, false, ArithMix::ALL, true, false, true);
  random_fp(b, 400, true, true);

  // Count them, so that a run without any fails
  unsigned conflicts = 0;
  uint64_t vtype = kdy::kVill;
  for (const Step& step : b.program.prologue) vtype = vtype_after(step.dispatch.insn, step.dispatch.rs2, vtype);
  for (const Step& step : b.program.steps) {
    if (kdy::reads_two_eews(step.dispatch.insn, vtype)) ++conflicts;
    vtype = vtype_after(step.dispatch.insn, step.dispatch.rs2, vtype);
  }
  std::printf("[tb] %u of %zu steps read a register at two EEWs\n", conflicts, b.program.steps.size());
  b.program.measure = [conflicts](const Timeline&) -> std::string {
    if (conflicts >= MIN_RANDOM_CONFLICTS) return "";
    return "only " + std::to_string(conflicts) + " steps read a register at two EEWs";
  };
}

}  // namespace

void add_eew_tests(std::map<std::string, TestBuilder>& table) {
  table["eew_illegal"] = test_eew_illegal;
  table["random_eew"] = test_random_eew;
}

}  // namespace tb
