// Source EEW rule of the reference model
#include "kdy_model.h"
#include "kdy_model_util.h"

namespace kdy {

namespace {

constexpr unsigned kMaskEew = 1;

// Collects the groups of one instruction as the decode finds them
struct SourceList {
  unsigned count = 0;
  SourceGroup* groups = nullptr;
  const VType* type = nullptr;

  // Adds a group of EEW eew, or of one register when single is set
  void add(SourceField field, unsigned reg, unsigned eew, bool single = false) {
    unsigned regs = 1;
    if (!single && eew != kMaskEew) {
      int emul = type->lmul_log2 + log2_ratio(eew, type->sew);
      regs = group_regs(emul > 3 ? 3 : emul);
    }
    groups[count++] = SourceGroup{field, reg, regs, eew};
  }

  static int log2_ratio(unsigned eew, unsigned sew) {
    int ratio = 0;
    for (; eew > sew; eew >>= 1) ++ratio;
    for (; eew < sew; eew <<= 1) --ratio;
    return ratio;
  }
};

unsigned memory_eew(unsigned width) {
  switch (width) {
    case 0: return 8;
    case 5: return 16;
    case 6: return 32;
    default: return 64;
  }
}

// Loads and stores: index group, store data and mask
void memory_sources(uint32_t insn, SourceList& list) {
  bool store = opcode(insn) == kOpStoreFp;
  unsigned mop = mop_field(insn);
  bool indexed = mop == 1 || mop == 3;
  unsigned eew = memory_eew(funct3(insn));
  unsigned sew = list.type->sew;

  // Leave out whole-register and mask accesses, which are never masked
  if (mop == 0 && rs2_field(insn) != 0) return;

  if (indexed) list.add(SourceField::Vs2, rs2_field(insn), eew);
  if (store) {
    unsigned data_eew = indexed ? sew : eew;
    unsigned fields = nf_field(insn) + 1;
    int emul = list.type->lmul_log2 + SourceList::log2_ratio(data_eew, sew);
    unsigned field_regs = group_regs(emul > 3 ? 3 : emul);
    list.groups[list.count++] =
        SourceGroup{SourceField::Vd, rd_field(insn), fields * field_regs, data_eew};
  }
}

// OPIVV, OPIVX and OPIVI
void integer_sources(uint32_t insn, SourceList& list) {
  unsigned f6 = funct6(insn);
  bool vv = funct3(insn) == 0;
  unsigned sew = list.type->sew;
  unsigned vs1 = rs1_field(insn), vs2 = rs2_field(insn);

  // Whole-register moves read one group and are never masked
  if (f6 == 0x27 && funct3(insn) == 3) return;

  // vmv.v reads only vs1
  if (f6 == 0x17 && vm_bit(insn)) {
    if (vv) list.add(SourceField::Vs1, vs1, sew);
    return;
  }

  // Narrowing shifts and clips read a double-width vs2
  if (f6 >= 0x2c && f6 <= 0x2f) {
    list.add(SourceField::Vs2, vs2, 2 * sew);
    if (vv) list.add(SourceField::Vs1, vs1, sew);
    return;
  }

  // Widening reductions read a double-width vs1[0]
  if (vv && (f6 == 0x30 || f6 == 0x31)) {
    list.add(SourceField::Vs2, vs2, sew);
    list.add(SourceField::Vs1, vs1, 2 * sew, true);
    return;
  }

  list.add(SourceField::Vs2, vs2, sew);
  if (!vv) return;
  if (f6 == 0x0e)
    list.add(SourceField::Vs1, vs1, 16);
  else
    list.add(SourceField::Vs1, vs1, sew);
}

// OPMVV and OPMVX
void multiply_sources(uint32_t insn, SourceList& list) {
  unsigned f6 = funct6(insn);
  bool vv = funct3(insn) == 2;
  unsigned sew = list.type->sew;
  unsigned vs1 = rs1_field(insn), vs2 = rs2_field(insn), vd = rd_field(insn);

  // Reductions read vs1[0] at SEW
  if (vv && f6 <= 0x07) {
    list.add(SourceField::Vs2, vs2, sew);
    list.add(SourceField::Vs1, vs1, sew, true);
    return;
  }

  // Scalar moves, vcpop.m and vfirst.m; vmv.s.x reads no vector
  if (f6 == 0x10) {
    if (!vv) return;
    if (vs1 == 0x10 || vs1 == 0x11)
      list.add(SourceField::Vs2, vs2, kMaskEew);
    else
      list.add(SourceField::Vs2, vs2, sew, true);
    return;
  }

  // The Zvbb unary codes read vs2 at SEW
  if (vv && f6 == 0x12 && vs1 >= 0x08) {
    list.add(SourceField::Vs2, vs2, sew);
    return;
  }

  // vzext and vsext read SEW / factor
  if (vv && f6 == 0x12) {
    unsigned factor = vs1 <= 3 ? 8 : vs1 <= 5 ? 4 : 2;
    if (sew / factor >= 8) list.add(SourceField::Vs2, vs2, sew / factor);
    return;
  }

  // vmsbf, vmsif, vmsof and viota read a mask; vid reads none
  if (vv && f6 == 0x14) {
    if (vs1 != 0x11) list.add(SourceField::Vs2, vs2, kMaskEew);
    return;
  }

  // vcompress selects with a mask in vs1
  if (vv && f6 == 0x17) {
    list.add(SourceField::Vs2, vs2, sew);
    list.add(SourceField::Vs1, vs1, kMaskEew);
    return;
  }

  // Mask-logical instructions
  if (vv && f6 >= 0x18 && f6 <= 0x1f) {
    list.add(SourceField::Vs2, vs2, kMaskEew);
    list.add(SourceField::Vs1, vs1, kMaskEew);
    return;
  }

  // Widening .w forms read a double-width vs2
  bool wide_vs2 = f6 >= 0x34 && f6 <= 0x37;
  list.add(SourceField::Vs2, vs2, wide_vs2 ? 2 * sew : sew);
  if (vv) list.add(SourceField::Vs1, vs1, sew);

  // Multiply-adds also read the destination
  bool single_madd = f6 == 0x29 || f6 == 0x2b || f6 == 0x2d || f6 == 0x2f;
  bool widening_madd = f6 >= 0x3c;
  if (single_madd) list.add(SourceField::Vd, vd, sew);
  if (widening_madd) list.add(SourceField::Vd, vd, 2 * sew);
}

// OPFVV and OPFVF
void float_sources(uint32_t insn, SourceList& list) {
  unsigned f6 = funct6(insn);
  bool vv = funct3(insn) == 1;
  unsigned sew = list.type->sew;
  unsigned vs1 = rs1_field(insn), vs2 = rs2_field(insn), vd = rd_field(insn);

  // Reductions read vs1[0], at twice SEW for the widening ones
  bool reduction = f6 == 0x01 || f6 == 0x03 || f6 == 0x05 || f6 == 0x07;
  bool widening_reduction = f6 == 0x31 || f6 == 0x33;
  if (vv && (reduction || widening_reduction)) {
    list.add(SourceField::Vs2, vs2, sew);
    list.add(SourceField::Vs1, vs1, widening_reduction ? 2 * sew : sew, true);
    return;
  }

  // vfmv.f.s reads vs2[0]; vfmv.s.f reads no vector
  if (f6 == 0x10) {
    if (vv) list.add(SourceField::Vs2, vs2, sew, true);
    return;
  }

  // vfmv.v.f reads no vector
  if (f6 == 0x17 && vm_bit(insn)) return;

  // Conversions: narrowing ones read a double-width vs2
  if (vv && f6 == 0x12) {
    list.add(SourceField::Vs2, vs2, vs1 >= 0x10 ? 2 * sew : sew);
    return;
  }
  if (vv && f6 == 0x13) {
    list.add(SourceField::Vs2, vs2, sew);
    return;
  }

  bool wide_vs2 = f6 == 0x34 || f6 == 0x36;
  list.add(SourceField::Vs2, vs2, wide_vs2 ? 2 * sew : sew);
  if (vv) list.add(SourceField::Vs1, vs1, sew);

  // Multiply-adds also read the destination
  if (f6 >= 0x28 && f6 <= 0x2f) list.add(SourceField::Vd, vd, sew);
  if (f6 >= 0x3c) list.add(SourceField::Vd, vd, 2 * sew);
}

}  // namespace

unsigned source_groups(uint32_t insn, uint64_t vtype, SourceGroup* groups) {
  VType type = decode_vtype(vtype);
  if (type.vill) return 0;
  SourceList list;
  list.groups = groups;
  list.type = &type;

  // Decode by class
  unsigned category = funct3(insn);
  switch (opcode(insn)) {
    case kOpVector:
      if (category == 0 || category == 3 || category == 4)
        integer_sources(insn, list);
      else if (category == 2 || category == 6)
        multiply_sources(insn, list);
      else if (category == 1 || category == 5)
        float_sources(insn, list);
      else
        return 0;
      break;
    case kOpLoadFp:
    case kOpStoreFp:
      if (category != 0 && category < 5) return 0;
      memory_sources(insn, list);
      break;
    default:
      return 0;
  }

  // Count v0 as a mask source, also as carry and merge select
  if (!vm_bit(insn)) list.add(SourceField::V0, 0, kMaskEew);
  return list.count;
}

bool reads_two_eews(uint32_t insn, uint64_t vtype) {
  SourceGroup groups[kMaxSourceGroups];
  unsigned count = source_groups(insn, vtype, groups);

  // Give each register the first EEW that reads it
  unsigned eew_of[kRegCount] = {};
  for (unsigned g = 0; g < count; ++g) {
    for (unsigned r = groups[g].reg; r < groups[g].reg + groups[g].regs && r < kRegCount; ++r) {
      if (eew_of[r] && eew_of[r] != groups[g].eew) return true;
      eew_of[r] = groups[g].eew;
    }
  }
  return false;
}

}  // namespace kdy
