// Element-wise arithmetic and class routing
#include <cstring>

#include "kdy_model.h"
#include "kdy_model_arith.h"
#include "kdy_model_util.h"

namespace kdy {

namespace {

constexpr unsigned kOpivv = 0, kOpfvv = 1, kOpmvv = 2, kOpivi = 3, kOpivx = 4,
                   kOpfvf = 5, kOpmvx = 6;
constexpr unsigned kVv = 1, kVx = 2, kVi = 4;

struct ElementEntry {
  bool multiply_group;  // OPM encodings, else OPI
  unsigned funct6;
  ArithOp op;
  unsigned forms;
  Shape shape;
  bool reads_vd;
  bool unsigned_immediate;
};

const ElementEntry kElementTable[] = {
    {false, 0x20, ArithOp::Saddu, kVv | kVx | kVi, Shape::Single, false, false},
    {false, 0x21, ArithOp::Sadd, kVv | kVx | kVi, Shape::Single, false, false},
    {false, 0x22, ArithOp::Ssubu, kVv | kVx, Shape::Single, false, false},
    {false, 0x23, ArithOp::Ssub, kVv | kVx, Shape::Single, false, false},
    {false, 0x27, ArithOp::Smul, kVv | kVx, Shape::Single, false, false},
    {false, 0x2a, ArithOp::Ssrl, kVv | kVx | kVi, Shape::Single, false, true},
    {false, 0x2b, ArithOp::Ssra, kVv | kVx | kVi, Shape::Single, false, true},
    {false, 0x2c, ArithOp::Nsrl, kVv | kVx | kVi, Shape::Narrow, false, true},
    {false, 0x2d, ArithOp::Nsra, kVv | kVx | kVi, Shape::Narrow, false, true},
    {false, 0x2e, ArithOp::Nclipu, kVv | kVx | kVi, Shape::Narrow, false, true},
    {false, 0x2f, ArithOp::Nclip, kVv | kVx | kVi, Shape::Narrow, false, true},
    {true, 0x08, ArithOp::Aaddu, kVv | kVx, Shape::Single, false, false},
    {true, 0x09, ArithOp::Aadd, kVv | kVx, Shape::Single, false, false},
    {true, 0x0a, ArithOp::Asubu, kVv | kVx, Shape::Single, false, false},
    {true, 0x0b, ArithOp::Asub, kVv | kVx, Shape::Single, false, false},
    {true, 0x20, ArithOp::Divu, kVv | kVx, Shape::Single, false, false},
    {true, 0x21, ArithOp::Div, kVv | kVx, Shape::Single, false, false},
    {true, 0x22, ArithOp::Remu, kVv | kVx, Shape::Single, false, false},
    {true, 0x23, ArithOp::Rem, kVv | kVx, Shape::Single, false, false},
    {true, 0x24, ArithOp::Mulhu, kVv | kVx, Shape::Single, false, false},
    {true, 0x25, ArithOp::Mul, kVv | kVx, Shape::Single, false, false},
    {true, 0x26, ArithOp::Mulhsu, kVv | kVx, Shape::Single, false, false},
    {true, 0x27, ArithOp::Mulh, kVv | kVx, Shape::Single, false, false},
    {true, 0x29, ArithOp::Madd, kVv | kVx, Shape::Single, true, false},
    {true, 0x2b, ArithOp::Nmsub, kVv | kVx, Shape::Single, true, false},
    {true, 0x2d, ArithOp::Macc, kVv | kVx, Shape::Single, true, false},
    {true, 0x2f, ArithOp::Nmsac, kVv | kVx, Shape::Single, true, false},
    {true, 0x30, ArithOp::Waddu, kVv | kVx, Shape::Widen, false, false},
    {true, 0x31, ArithOp::Wadd, kVv | kVx, Shape::Widen, false, false},
    {true, 0x32, ArithOp::Wsubu, kVv | kVx, Shape::Widen, false, false},
    {true, 0x33, ArithOp::Wsub, kVv | kVx, Shape::Widen, false, false},
    {true, 0x34, ArithOp::WadduW, kVv | kVx, Shape::WidenWide, false, false},
    {true, 0x35, ArithOp::WaddW, kVv | kVx, Shape::WidenWide, false, false},
    {true, 0x36, ArithOp::WsubuW, kVv | kVx, Shape::WidenWide, false, false},
    {true, 0x37, ArithOp::WsubW, kVv | kVx, Shape::WidenWide, false, false},
    {true, 0x38, ArithOp::Wmulu, kVv | kVx, Shape::Widen, false, false},
    {true, 0x3a, ArithOp::Wmulsu, kVv | kVx, Shape::Widen, false, false},
    {true, 0x3b, ArithOp::Wmul, kVv | kVx, Shape::Widen, false, false},
    {true, 0x3c, ArithOp::Wmaccu, kVv | kVx, Shape::Widen, true, false},
    {true, 0x3d, ArithOp::Wmacc, kVv | kVx, Shape::Widen, true, false},
    {true, 0x3e, ArithOp::Wmaccus, kVx, Shape::Widen, true, false},
    {true, 0x3f, ArithOp::Wmaccsu, kVv | kVx, Shape::Widen, true, false},
};

bool multiply_group(unsigned category) {
  return category == kOpmvv || category == kOpmvx;
}

unsigned form_of(unsigned category) {
  switch (category) {
    case kOpivv:
    case kOpmvv: return kVv;
    case kOpivi: return kVi;
    default: return kVx;
  }
}

const ElementEntry* find_element(uint32_t insn) {
  bool group = multiply_group(funct3(insn));
  for (const ElementEntry& row : kElementTable)
    if (row.multiply_group == group && row.funct6 == funct6(insn) &&
        (row.forms & form_of(funct3(insn))))
      return &row;
  return nullptr;
}

bool fixed_point_op(ArithOp op) {
  return op <= ArithOp::Asub;
}

// Checks a source group against the destination under the overlap rules of
// RVV 1.0 section 5.2
bool overlap_allowed(unsigned vd, unsigned dest_bits, int dest_emul, unsigned source,
                     unsigned source_bits, int source_emul) {
  unsigned dest_regs = group_regs(dest_emul), source_regs = group_regs(source_emul);
  if (!overlap(vd, dest_regs, source, source_regs)) return true;
  if (dest_bits == source_bits) return vd == source && dest_regs == source_regs;
  if (dest_bits > source_bits)
    return source_emul >= 0 && source + source_regs == vd + dest_regs;
  return source == vd;
}

}  // namespace

bool arith_class(uint32_t insn) {
  if (opcode(insn) != kOpVector) return false;
  unsigned category = funct3(insn), code = funct6(insn);
  switch (category) {
    case kOpivv:
    case kOpivx:
    case kOpivi:
      if (code >= 0x0c && code <= 0x0f) return true;
      if (code >= 0x20 && code <= 0x2f) return code != 0x25 && code != 0x28 && code != 0x29;
      return code == 0x30 || code == 0x31;
    case kOpmvv:
      return !(code == 0x12 && rs1_field(insn) >= 2 && rs1_field(insn) <= 7);
    case kOpmvx:
      return true;
    case kOpfvv:
      return code == 0x10 && rs1_field(insn) == 0;
    case kOpfvf:
      return code == 0x0e || code == 0x0f || (code == 0x10 && rs2_field(insn) == 0);
    default:
      return false;
  }
}

Outcome Model::execute_arith(const Dispatch& d) {
  uint32_t insn = d.insn;
  unsigned category = funct3(insn), code = funct6(insn);
  bool vector_form = category == kOpivv || category == kOpmvv;

  // Route the FP moves and slides
  if (category == kOpfvv || category == kOpfvf)
    return code == 0x10 ? execute_scalar_move(d) : execute_slide(d);

  if (!multiply_group(category)) {
    if (code == 0x0c || (code == 0x0e && vector_form)) return execute_gather(d);
    if ((code == 0x0e || code == 0x0f) && !vector_form) return execute_slide(d);
    if (code == 0x27 && category == kOpivi) return execute_whole_move(d);
    if ((code == 0x30 || code == 0x31) && vector_form) return execute_reduction(d);
  } else if (vector_form) {
    if (code <= 0x07) return execute_reduction(d);
    if (code == 0x10) return execute_scalar_move(d);
    if (code == 0x14) return execute_mask_unary(d);
    if (code == 0x17) return execute_compress(d);
    if (code >= 0x18 && code <= 0x1f) return execute_mask_logical(d);
  } else {
    if (code == 0x0e || code == 0x0f) return execute_slide(d);
    if (code == 0x10) return execute_scalar_move(d);
  }

  if (find_element(insn)) return execute_elementwise(d);
  return illegal(insn, "reserved");
}

void Model::write_element(unsigned vd, uint64_t index, unsigned bytes, uint64_t value,
                          uint64_t known, bool masked, const uint8_t* v0_data,
                          const uint8_t* v0_known, bool* enabled) {
  bool v0 = get_bit(v0_data, 0, index);
  bool v0_is_known = get_bit(v0_known, 0, index);
  if (masked && !v0 && v0_is_known) return;

  // An unknown mask bit keeps only the bits that are equal either way
  uint64_t mask = width_mask(bytes * 8);
  uint64_t old = get_elem(vrf_, vd, index, bytes);
  uint64_t old_known = get_elem(vrf_known_, vd, index, bytes);
  bool writes = !masked || v0;
  known &= mask;
  if (masked && !v0_is_known) known &= old_known & ~(old ^ value);
  put_elem(vrf_, vd, index, bytes, writes ? value & mask : old);
  put_elem(vrf_known_, vd, index, bytes, known);
  if (writes)
    for (unsigned k = 0; k < bytes; ++k) enabled[vd * kVlenBytes + index * bytes + k] = true;
}

Outcome Model::execute_elementwise(const Dispatch& d) {
  uint32_t insn = d.insn;
  const ElementEntry& entry = *find_element(insn);
  unsigned form = form_of(funct3(insn));
  unsigned vd = rd_field(insn), vs1 = rs1_field(insn), vs2 = rs2_field(insn);
  bool vm = vm_bit(insn);

  // Work out the element widths and groups
  VType t = decode_vtype(vtype_);
  if (t.vill) return illegal(insn, "vill");
  bool wide_dest = entry.shape == Shape::Widen || entry.shape == Shape::WidenWide;
  bool wide_source = entry.shape == Shape::WidenWide || entry.shape == Shape::Narrow;
  if ((wide_dest || wide_source) && (t.sew > 32 || t.lmul_log2 > 2))
    return illegal(insn, "EMUL out of range");
  unsigned dest_bits = wide_dest ? 2 * t.sew : t.sew;
  int dest_emul = wide_dest ? t.lmul_log2 + 1 : t.lmul_log2;
  unsigned source_bits = wide_source ? 2 * t.sew : t.sew;
  int source_emul = wide_source ? t.lmul_log2 + 1 : t.lmul_log2;

  // Check v0, alignment and overlap
  if (!vm && vd == 0) return illegal(insn, "v0 destination");
  if (!aligned(vd, dest_emul) || !aligned(vs2, source_emul) ||
      (form == kVv && !aligned(vs1, t.lmul_log2)))
    return illegal(insn, "alignment");
  if (!overlap_allowed(vd, dest_bits, dest_emul, vs2, source_bits, source_emul) ||
      (form == kVv && !overlap_allowed(vd, dest_bits, dest_emul, vs1, t.sew, t.lmul_log2)))
    return illegal(insn, "overlap");

  if (vstart_ >= vl_) return finish_empty();

  // Snapshot sources so overlapping destinations read old values
  uint8_t data[sizeof(vrf_)], known[sizeof(vrf_)];
  std::memcpy(data, vrf_, sizeof(vrf_));
  std::memcpy(known, vrf_known_, sizeof(vrf_known_));
  bool enabled[sizeof(vrf_)] = {};

  // Form the scalar operand
  uint64_t sew_mask = width_mask(t.sew);
  uint64_t scalar = 0;
  if (form == kVx)
    scalar = d.rs1 & sew_mask;
  else if (form == kVi)
    scalar = (entry.unsigned_immediate ? vs1 : sign_extend(vs1, 5)) & sew_mask;

  unsigned dest_bytes = dest_bits / 8, source_bytes = source_bits / 8, sew_bytes = t.sew / 8;
  bool saturated = false;
  uint64_t first = vstart_;
  for (uint64_t i = first; i < vl_; ++i) {
    if (!vm && !get_bit(data, 0, i) && get_bit(known, 0, i)) continue;
    uint64_t a = get_elem(data, vs2, i, source_bytes);
    bool inputs_known = get_elem(known, vs2, i, source_bytes) == width_mask(source_bits);
    uint64_t b = scalar;
    if (form == kVv) {
      b = get_elem(data, vs1, i, sew_bytes);
      inputs_known = inputs_known && get_elem(known, vs1, i, sew_bytes) == sew_mask;
    }
    uint64_t c = get_elem(data, vd, i, dest_bytes);
    if (entry.reads_vd)
      inputs_known = inputs_known && get_elem(known, vd, i, dest_bytes) == width_mask(dest_bits);

    bool element_saturated = false;
    uint64_t result = fixed_point_op(entry.op)
                          ? fixed_point(entry.op, a, b, t.sew, unsigned(vxrm_), &element_saturated)
                          : multiply_divide(entry.op, a, b, c, t.sew);

    // Count saturation only where the element is written
    bool active = vm || get_bit(data, 0, i);
    if (active && element_saturated) saturated = true;
    write_element(vd, i, dest_bytes, result, inputs_known ? ~0ull : 0, !vm, data, known,
                  enabled);
  }

  vstart_ = 0;
  Outcome out;
  if (saturated) {
    vxsat_ = 1;
    out.rsp.vxsat = true;
  }
  collect_writes(out, vd, dest_bits, first, vl_, enabled);
  return out;
}

}  // namespace kdy
