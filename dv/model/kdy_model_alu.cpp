// Integer operations
#include <cstring>

#include "kdy_model.h"
#include "kdy_model_util.h"

namespace kdy {

namespace {

enum class IntOp {
  Add, Sub, Rsub, Minu, Min, Maxu, Max, And, Or, Xor, Sll, Srl, Sra,
  Adc, Madc, Sbc, Msbc, Merge, Seq, Sne, Sltu, Slt, Sleu, Sle, Sgtu, Sgt
};

constexpr unsigned kVv = 1, kVx = 2, kVi = 4, kAll = kVv | kVx | kVi;

struct IntEntry {
  unsigned funct6;
  IntOp op;
  unsigned forms;
};

const IntEntry kIntTable[] = {
    {0x00, IntOp::Add, kAll},        {0x02, IntOp::Sub, kVv | kVx},
    {0x03, IntOp::Rsub, kVx | kVi},  {0x04, IntOp::Minu, kVv | kVx},
    {0x05, IntOp::Min, kVv | kVx},   {0x06, IntOp::Maxu, kVv | kVx},
    {0x07, IntOp::Max, kVv | kVx},   {0x09, IntOp::And, kAll},
    {0x0a, IntOp::Or, kAll},         {0x0b, IntOp::Xor, kAll},
    {0x10, IntOp::Adc, kAll},        {0x11, IntOp::Madc, kAll},
    {0x12, IntOp::Sbc, kVv | kVx},   {0x13, IntOp::Msbc, kVv | kVx},
    {0x17, IntOp::Merge, kAll},      {0x18, IntOp::Seq, kAll},
    {0x19, IntOp::Sne, kAll},        {0x1a, IntOp::Sltu, kVv | kVx},
    {0x1b, IntOp::Slt, kVv | kVx},   {0x1c, IntOp::Sleu, kAll},
    {0x1d, IntOp::Sle, kAll},        {0x1e, IntOp::Sgtu, kVx | kVi},
    {0x1f, IntOp::Sgt, kVx | kVi},   {0x25, IntOp::Sll, kAll},
    {0x28, IntOp::Srl, kAll},        {0x29, IntOp::Sra, kAll},
};

bool mask_result(IntOp op) {
  return op == IntOp::Madc || op == IntOp::Msbc ||
         (op >= IntOp::Seq && op <= IntOp::Sgt);
}

bool is_shift(IntOp op) {
  return op == IntOp::Sll || op == IntOp::Srl || op == IntOp::Sra;
}

// Bits below the lowest unknown input bit are known after a carry chain
uint64_t carry_known(uint64_t ka, uint64_t kb, bool kc, uint64_t mask) {
  uint64_t unknown = ~(ka & kb) & mask;
  if (!kc) unknown |= 1;
  if (!unknown) return mask;
  return (unknown & (~unknown + 1)) - 1;
}

struct Operands {
  uint64_t a, ka;  // vs2
  uint64_t b, kb;  // vs1, rs1 or immediate
  bool c, kc;      // v0 as carry or select
};

struct Result {
  uint64_t value;
  uint64_t known;
};

Result compute(IntOp op, const Operands& x, unsigned sew) {
  uint64_t mask = width_mask(sew);
  bool all_known = (x.ka & x.kb & mask) == mask;
  int64_t sa = int64_t(sign_extend(x.a, sew));
  int64_t sb = int64_t(sign_extend(x.b, sew));
  uint64_t a = x.a & mask, b = x.b & mask;
  unsigned amount = unsigned(b & (sew - 1));
  bool amount_known = (x.kb & (sew - 1)) == (sew - 1);
  uint64_t whole = all_known ? mask : 0;

  switch (op) {
    case IntOp::Add:
      return {(a + b) & mask, carry_known(x.ka, x.kb, true, mask)};
    case IntOp::Sub:
      return {(a - b) & mask, carry_known(x.ka, x.kb, true, mask)};
    case IntOp::Rsub:
      return {(b - a) & mask, carry_known(x.ka, x.kb, true, mask)};
    case IntOp::Adc:
      return {(a + b + x.c) & mask, carry_known(x.ka, x.kb, x.kc, mask)};
    case IntOp::Sbc:
      return {(a - b - x.c) & mask, carry_known(x.ka, x.kb, x.kc, mask)};
    case IntOp::Minu: return {a < b ? a : b, whole};
    case IntOp::Maxu: return {a > b ? a : b, whole};
    case IntOp::Min: return {uint64_t(sa < sb ? sa : sb) & mask, whole};
    case IntOp::Max: return {uint64_t(sa > sb ? sa : sb) & mask, whole};
    case IntOp::And:
      return {a & b, ((x.ka & x.kb) | (x.ka & ~a) | (x.kb & ~b)) & mask};
    case IntOp::Or:
      return {a | b, ((x.ka & x.kb) | (x.ka & a) | (x.kb & b)) & mask};
    case IntOp::Xor: return {a ^ b, x.ka & x.kb & mask};
    case IntOp::Sll:
      return {(a << amount) & mask,
              amount_known ? ((x.ka << amount) | width_mask(amount)) & mask : 0};
    case IntOp::Srl:
      return {a >> amount,
              amount_known ? ((x.ka & mask) >> amount | ~(mask >> amount)) & mask
                           : 0};
    case IntOp::Sra:
      return {uint64_t(sa >> amount) & mask,
              amount_known
                  ? uint64_t(int64_t(sign_extend(x.ka, sew)) >> amount) & mask
                  : 0};
    case IntOp::Merge:
      if (x.kc) return x.c ? Result{b, x.kb & mask} : Result{a, x.ka & mask};
      return {x.c ? b : a, x.ka & x.kb & ~(a ^ b) & mask};
    default:
      break;
  }

  // Compute mask results as bit 0
  bool bit = false;
  bool bit_known = all_known;
  unsigned __int128 wide_a = a, wide_b = b;
  switch (op) {
    case IntOp::Madc:
      bit = ((wide_a + wide_b + x.c) >> sew) & 1;
      bit_known = all_known && x.kc;
      break;
    case IntOp::Msbc:
      bit = wide_a < wide_b + x.c;
      bit_known = all_known && x.kc;
      break;
    case IntOp::Seq: bit = a == b; break;
    case IntOp::Sne: bit = a != b; break;
    case IntOp::Sltu: bit = a < b; break;
    case IntOp::Slt: bit = sa < sb; break;
    case IntOp::Sleu: bit = a <= b; break;
    case IntOp::Sle: bit = sa <= sb; break;
    case IntOp::Sgtu: bit = a > b; break;
    case IntOp::Sgt: bit = sa > sb; break;
    default: break;
  }
  return {bit, bit_known};
}

}  // namespace

Outcome Model::execute_integer(const Dispatch& d) {
  uint32_t insn = d.insn;
  unsigned category = funct3(insn);
  unsigned form = category == 0 ? kVv : category == 4 ? kVx : kVi;

  // Look up the operation
  const IntEntry* entry = nullptr;
  for (const IntEntry& row : kIntTable)
    if (row.funct6 == funct6(insn)) entry = &row;
  if (!entry || !(entry->forms & form)) return illegal(insn, pending_class(insn));
  IntOp op = entry->op;

  VType t = decode_vtype(vtype_);
  unsigned vd = rd_field(insn), vs1 = rs1_field(insn), vs2 = rs2_field(insn);
  bool vm = vm_bit(insn);
  bool mask_dest = mask_result(op);
  bool carry_in = (op == IntOp::Adc || op == IntOp::Sbc) ||
                  ((op == IntOp::Madc || op == IntOp::Msbc) && !vm);
  bool select = op == IntOp::Merge && !vm;
  bool masked = !vm && !carry_in && !select;
  bool reads_vs2 = !(op == IntOp::Merge && vm);

  // Check encoding and vtype
  if ((op == IntOp::Adc || op == IntOp::Sbc) && vm) return illegal(insn, "reserved");
  if (op == IntOp::Merge && vm && vs2 != 0) return illegal(insn, "reserved");
  if (t.vill) return illegal(insn, "vill");
  if (!vm && vd == 0 && !mask_dest) return illegal(insn, "v0 destination");

  // Check register groups
  unsigned regs = group_regs(t.lmul_log2);
  if (!mask_dest && !aligned(vd, t.lmul_log2)) return illegal(insn, "alignment");
  if (reads_vs2 && !aligned(vs2, t.lmul_log2)) return illegal(insn, "alignment");
  if (form == kVv && !aligned(vs1, t.lmul_log2)) return illegal(insn, "alignment");
  if (mask_dest && regs > 1) {
    if (overlap(vd, 1, vs2, regs) && vd != vs2) return illegal(insn, "overlap");
    if (form == kVv && overlap(vd, 1, vs1, regs) && vd != vs1)
      return illegal(insn, "overlap");
  }

  if (vstart_ >= vl_) return finish_empty();

  // Snapshot sources so overlapping destinations read old values
  uint8_t data[sizeof(vrf_)], known[sizeof(vrf_)];
  std::memcpy(data, vrf_, sizeof(vrf_));
  std::memcpy(known, vrf_known_, sizeof(vrf_known_));
  bool enabled[sizeof(vrf_)] = {};

  // Form the scalar operand
  unsigned bytes = t.sew / 8;
  uint64_t mask = width_mask(t.sew);
  uint64_t scalar = 0;
  if (form == kVx)
    scalar = d.rs1 & mask;
  else if (form == kVi)
    scalar = (is_shift(op) ? vs1 : sign_extend(vs1, 5)) & mask;

  uint64_t first = vstart_;
  for (uint64_t i = first; i < vl_; ++i) {
    bool v0 = get_bit(data, 0, i);
    bool v0_known = get_bit(known, 0, i);
    if (masked && !v0 && v0_known) continue;

    Operands x;
    x.a = reads_vs2 ? get_elem(data, vs2, i, bytes) : 0;
    x.ka = reads_vs2 ? get_elem(known, vs2, i, bytes) : mask;
    x.b = form == kVv ? get_elem(data, vs1, i, bytes) : scalar;
    x.kb = form == kVv ? get_elem(known, vs1, i, bytes) : mask;
    // vmv.v.* acts as a merge whose select bits are all set
    x.c = (carry_in || select) ? v0 : op == IntOp::Merge;
    x.kc = !(carry_in || select) || v0_known;
    Result r = compute(op, x, t.sew);

    // Write the element or mask bit. An unknown mask bit may or may not
    // let the write through, so only bits equal either way stay known.
    bool writes = !masked || v0;
    if (mask_dest) {
      bool old = get_bit(vrf_, vd, i);
      bool old_known = get_bit(vrf_known_, vd, i);
      bool bit_known = r.known != 0;
      if (masked && !v0_known) bit_known = bit_known && old_known && old == bool(r.value);
      put_bit(vrf_, vd, i, writes ? r.value != 0 : old);
      put_bit(vrf_known_, vd, i, bit_known);
    } else {
      uint64_t old = get_elem(vrf_, vd, i, bytes);
      uint64_t old_known = get_elem(vrf_known_, vd, i, bytes);
      if (masked && !v0_known) r.known &= old_known & ~(old ^ r.value);
      put_elem(vrf_, vd, i, bytes, writes ? r.value : old);
      put_elem(vrf_known_, vd, i, bytes, r.known);
      if (writes)
        for (unsigned k = 0; k < bytes; ++k)
          enabled[vd * kVlenBytes + i * bytes + k] = true;
    }
  }

  // Enable every byte holding a body bit of a mask result
  if (mask_dest)
    for (uint64_t byte = first / 8; byte <= (vl_ - 1) / 8; ++byte)
      enabled[vd * kVlenBytes + byte] = true;

  vstart_ = 0;
  Outcome out;
  collect_writes(out, vd, mask_dest ? 1 : t.sew, first, vl_, enabled);
  return out;
}

Outcome Model::execute_extend(const Dispatch& d) {
  uint32_t insn = d.insn;
  unsigned vd = rd_field(insn), vs2 = rs2_field(insn), kind = rs1_field(insn);
  bool vm = vm_bit(insn);
  bool sign = kind & 1;
  unsigned factor_log2 = 3 - (kind - 2) / 2;

  // Check vtype, widths and groups
  VType t = decode_vtype(vtype_);
  if (t.vill) return illegal(insn, "vill");
  unsigned source_bits = t.sew >> factor_log2;
  int source_emul = t.lmul_log2 - int(factor_log2);
  if (source_bits < 8 || source_emul < -3) return illegal(insn, "EMUL out of range");
  if (!vm && vd == 0) return illegal(insn, "v0 destination");
  if (!aligned(vd, t.lmul_log2) || !aligned(vs2, source_emul))
    return illegal(insn, "alignment");
  unsigned regs = group_regs(t.lmul_log2), source_regs = group_regs(source_emul);
  if (overlap(vd, regs, vs2, source_regs) &&
      !(source_emul >= 0 && vs2 + source_regs == vd + regs))
    return illegal(insn, "overlap");

  if (vstart_ >= vl_) return finish_empty();

  uint8_t data[sizeof(vrf_)], known[sizeof(vrf_)];
  std::memcpy(data, vrf_, sizeof(vrf_));
  std::memcpy(known, vrf_known_, sizeof(vrf_known_));
  bool enabled[sizeof(vrf_)] = {};

  unsigned bytes = t.sew / 8, source_bytes = source_bits / 8;
  uint64_t mask = width_mask(t.sew);
  uint64_t first = vstart_;
  for (uint64_t i = first; i < vl_; ++i) {
    bool v0 = get_bit(data, 0, i);
    bool v0_known = get_bit(known, 0, i);
    if (!vm && !v0 && v0_known) continue;

    // Extend the source element and its known bits
    uint64_t value = get_elem(data, vs2, i, source_bytes);
    uint64_t value_known = get_elem(known, vs2, i, source_bytes);
    uint64_t result, result_known;
    if (sign) {
      result = sign_extend(value, source_bits) & mask;
      result_known = sign_extend(value_known, source_bits) & mask;
    } else {
      result = value;
      result_known = value_known | (mask & ~width_mask(source_bits));
    }

    uint64_t old = get_elem(vrf_, vd, i, bytes);
    uint64_t old_known = get_elem(vrf_known_, vd, i, bytes);
    bool writes = vm || v0;
    if (!vm && !v0_known) result_known &= old_known & ~(old ^ result);
    put_elem(vrf_, vd, i, bytes, writes ? result : old);
    put_elem(vrf_known_, vd, i, bytes, result_known);
    if (writes)
      for (unsigned k = 0; k < bytes; ++k) enabled[vd * kVlenBytes + i * bytes + k] = true;
  }

  vstart_ = 0;
  Outcome out;
  collect_writes(out, vd, t.sew, first, vl_, enabled);
  return out;
}

}  // namespace kdy
