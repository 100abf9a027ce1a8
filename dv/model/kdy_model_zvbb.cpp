// Vector bit manipulation
#include <cstring>

#include "kdy_model.h"
#include "kdy_model_util.h"

namespace kdy {

namespace {

constexpr unsigned kOpivv = 0, kOpmvv = 2, kOpivi = 3, kOpivx = 4;
constexpr unsigned kUnary = 0x12;

enum class BitOp { Andn, Ror, Rol, Wsll, Brev8, Rev8, Brev, Clz, Ctz, Cpop };

struct BitEntry {
  unsigned funct3;
  unsigned funct6;
  unsigned vs1;  // VXUNARY0 code, or kAnyVs1
  BitOp op;
};

constexpr unsigned kAnyVs1 = 32;

const BitEntry kBitTable[] = {
    {kOpivv, 0x01, kAnyVs1, BitOp::Andn}, {kOpivx, 0x01, kAnyVs1, BitOp::Andn},
    {kOpivv, 0x14, kAnyVs1, BitOp::Ror},  {kOpivx, 0x14, kAnyVs1, BitOp::Ror},
    {kOpivi, 0x14, kAnyVs1, BitOp::Ror},  {kOpivi, 0x15, kAnyVs1, BitOp::Ror},
    {kOpivv, 0x15, kAnyVs1, BitOp::Rol},  {kOpivx, 0x15, kAnyVs1, BitOp::Rol},
    {kOpivv, 0x35, kAnyVs1, BitOp::Wsll}, {kOpivx, 0x35, kAnyVs1, BitOp::Wsll},
    {kOpivi, 0x35, kAnyVs1, BitOp::Wsll}, {kOpmvv, kUnary, 0x08, BitOp::Brev8},
    {kOpmvv, kUnary, 0x09, BitOp::Rev8},  {kOpmvv, kUnary, 0x0a, BitOp::Brev},
    {kOpmvv, kUnary, 0x0c, BitOp::Clz},   {kOpmvv, kUnary, 0x0d, BitOp::Ctz},
    {kOpmvv, kUnary, 0x0e, BitOp::Cpop},
};

const BitEntry* find_bit(uint32_t insn) {
  if (opcode(insn) != kOpVector) return nullptr;
  for (const BitEntry& row : kBitTable)
    if (row.funct3 == funct3(insn) && row.funct6 == funct6(insn) &&
        (row.vs1 == kAnyVs1 || row.vs1 == rs1_field(insn)))
      return &row;
  return nullptr;
}

uint64_t reverse_bits(uint64_t value, unsigned bits) {
  uint64_t result = 0;
  for (unsigned k = 0; k < bits; ++k) result |= ((value >> k) & 1) << (bits - 1 - k);
  return result;
}

uint64_t reverse_bits_in_bytes(uint64_t value, unsigned bits) {
  uint64_t result = 0;
  for (unsigned byte = 0; byte < bits / 8; ++byte)
    result |= reverse_bits((value >> (8 * byte)) & 0xff, 8) << (8 * byte);
  return result;
}

uint64_t reverse_bytes(uint64_t value, unsigned bits) {
  uint64_t result = 0;
  unsigned count = bits / 8;
  for (unsigned byte = 0; byte < count; ++byte)
    result |= ((value >> (8 * byte)) & 0xff) << (8 * (count - 1 - byte));
  return result;
}

uint64_t rotate_left(uint64_t value, unsigned amount, unsigned bits) {
  uint64_t mask = width_mask(bits);
  value &= mask;
  if (amount == 0) return value;
  return ((value << amount) | (value >> (bits - amount))) & mask;
}

unsigned leading_zeros(uint64_t value, unsigned bits) {
  unsigned count = 0;
  for (int k = int(bits) - 1; k >= 0 && !((value >> k) & 1); --k) ++count;
  return count;
}

unsigned trailing_zeros(uint64_t value, unsigned bits) {
  unsigned count = 0;
  for (unsigned k = 0; k < bits && !((value >> k) & 1); ++k) ++count;
  return count;
}

unsigned set_bits(uint64_t value, unsigned bits) {
  unsigned count = 0;
  for (unsigned k = 0; k < bits; ++k) count += (value >> k) & 1;
  return count;
}

struct BitResult {
  uint64_t value;
  uint64_t known;
};

// One element: a and its known bits from vs2, b and its known bits from
// vs1, x[rs1] or the immediate
BitResult compute(BitOp op, uint64_t a, uint64_t ka, uint64_t b, uint64_t kb, unsigned sew) {
  uint64_t mask = width_mask(sew);
  a &= mask;
  ka &= mask;
  unsigned rotate = unsigned(b & (sew - 1));
  bool rotate_known = (kb & (sew - 1)) == (sew - 1);
  uint64_t whole = ka == mask ? mask : 0;

  switch (op) {
    case BitOp::Andn: {
      uint64_t inverted = ~b & mask;
      return {a & inverted, ((ka & kb) | (ka & ~a) | (kb & b)) & mask};
    }
    case BitOp::Ror:
      rotate = (sew - rotate) % sew;
      return {rotate_left(a, rotate, sew), rotate_known ? rotate_left(ka, rotate, sew) : 0};
    case BitOp::Rol:
      return {rotate_left(a, rotate, sew), rotate_known ? rotate_left(ka, rotate, sew) : 0};
    case BitOp::Wsll: {
      unsigned wide = 2 * sew;
      unsigned shift = unsigned(b & (wide - 1));
      bool shift_known = (kb & (wide - 1)) == (wide - 1);
      uint64_t wide_mask = width_mask(wide);
      uint64_t extended_known = ka | (wide_mask & ~mask);
      return {(a << shift) & wide_mask,
              shift_known ? ((extended_known << shift) | width_mask(shift)) & wide_mask : 0};
    }
    case BitOp::Brev8:
      return {reverse_bits_in_bytes(a, sew), reverse_bits_in_bytes(ka, sew)};
    case BitOp::Rev8:
      return {reverse_bytes(a, sew), reverse_bytes(ka, sew)};
    case BitOp::Brev:
      return {reverse_bits(a, sew), reverse_bits(ka, sew)};
    case BitOp::Clz:
      return {leading_zeros(a, sew), whole};
    case BitOp::Ctz:
      return {trailing_zeros(a, sew), whole};
    case BitOp::Cpop:
      return {set_bits(a, sew), whole};
  }
  return {0, 0};
}

}  // namespace

bool bitmanip_class(uint32_t insn) { return find_bit(insn) != nullptr; }

Outcome Model::execute_bitmanip(const Dispatch& d) {
  uint32_t insn = d.insn;
  BitOp op = find_bit(insn)->op;
  unsigned category = funct3(insn);
  unsigned vd = rd_field(insn), vs1 = rs1_field(insn), vs2 = rs2_field(insn);
  bool vm = vm_bit(insn);
  bool vector_form = category == kOpivv;

  // Check vtype and the widening range
  VType t = decode_vtype(vtype_);
  if (t.vill) return illegal(insn, "vill");
  bool widening = op == BitOp::Wsll;
  if (widening && (t.sew > 32 || t.lmul_log2 > 2)) return illegal(insn, "EMUL out of range");
  unsigned dest_bits = widening ? 2 * t.sew : t.sew;
  int dest_emul = widening ? t.lmul_log2 + 1 : t.lmul_log2;

  // Check v0, alignment and the widening overlap
  if (!vm && vd == 0) return illegal(insn, "v0 destination");
  if (!aligned(vd, dest_emul) || !aligned(vs2, t.lmul_log2) ||
      (vector_form && !aligned(vs1, t.lmul_log2)))
    return illegal(insn, "alignment");
  if (widening) {
    unsigned dest_regs = group_regs(dest_emul), source_regs = group_regs(t.lmul_log2);
    auto clear = [&](unsigned source) {
      return !overlap(vd, dest_regs, source, source_regs) ||
             (t.lmul_log2 >= 0 && source + source_regs == vd + dest_regs);
    };
    if (!clear(vs2) || (vector_form && !clear(vs1))) return illegal(insn, "overlap");
  }

  if (vstart_ >= vl_) return finish_empty();

  // Snapshot sources so overlapping destinations read old values
  uint8_t data[sizeof(vrf_)], known[sizeof(vrf_)];
  std::memcpy(data, vrf_, sizeof(vrf_));
  std::memcpy(known, vrf_known_, sizeof(vrf_known_));
  bool enabled[sizeof(vrf_)] = {};

  // Form the scalar operand; vror.vi takes bit 26 as the top bit of its amount
  uint64_t scalar = 0;
  if (category == kOpivx)
    scalar = d.rs1;
  else if (category == kOpivi)
    scalar = op == BitOp::Ror ? ((funct6(insn) & 1) << 5) | vs1 : vs1;

  unsigned bytes = t.sew / 8, dest_bytes = dest_bits / 8;
  uint64_t first = vstart_;
  for (uint64_t i = first; i < vl_; ++i) {
    if (!vm && !get_bit(data, 0, i) && get_bit(known, 0, i)) continue;
    uint64_t a = get_elem(data, vs2, i, bytes);
    uint64_t ka = get_elem(known, vs2, i, bytes);
    uint64_t b = scalar, kb = ~0ull;
    if (vector_form) {
      b = get_elem(data, vs1, i, bytes);
      kb = get_elem(known, vs1, i, bytes);
    }
    BitResult r = compute(op, a, ka, b, kb, t.sew);
    write_element(vd, i, dest_bytes, r.value, r.known, !vm, data, known, enabled);
  }

  vstart_ = 0;
  Outcome out;
  collect_writes(out, vd, dest_bits, first, vl_, enabled);
  return out;
}

}  // namespace kdy
