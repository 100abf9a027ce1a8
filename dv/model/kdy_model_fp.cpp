// Floating-point operations
#include <cstring>

#include "kdy_model.h"
#include "kdy_model_util.h"
#include "kdy_softfp.h"

namespace kdy {

namespace {

enum class FpOp {
  Add, Sub, Rsub, Mul, Div, Rdiv, Min, Max, Sgnj, Sgnjn, Sgnjx,
  Madd, Nmadd, Msub, Nmsub, Macc, Nmacc, Msac, Nmsac,
  Eq, Le, Lt, Ne, Gt, Ge, Merge,
  Wadd, Wsub, WaddW, WsubW, Wmul, Wmacc, Wnmacc, Wmsac, Wnmsac,
  Redusum, Redosum, Redmin, Redmax, Wredusum, Wredosum,
  Unary0, Unary1
};

constexpr unsigned kV = 1, kF = 2, kVF = kV | kF;

struct FpEntry {
  unsigned funct6;
  FpOp op;
  unsigned forms;
};

const FpEntry kFpTable[] = {
    {0x00, FpOp::Add, kVF},      {0x01, FpOp::Redusum, kV},  {0x02, FpOp::Sub, kVF},
    {0x03, FpOp::Redosum, kV},   {0x04, FpOp::Min, kVF},     {0x05, FpOp::Redmin, kV},
    {0x06, FpOp::Max, kVF},      {0x07, FpOp::Redmax, kV},   {0x08, FpOp::Sgnj, kVF},
    {0x09, FpOp::Sgnjn, kVF},    {0x0a, FpOp::Sgnjx, kVF},   {0x12, FpOp::Unary0, kV},
    {0x13, FpOp::Unary1, kV},    {0x17, FpOp::Merge, kF},    {0x18, FpOp::Eq, kVF},
    {0x19, FpOp::Le, kVF},       {0x1b, FpOp::Lt, kVF},      {0x1c, FpOp::Ne, kVF},
    {0x1d, FpOp::Gt, kF},        {0x1f, FpOp::Ge, kF},       {0x20, FpOp::Div, kVF},
    {0x21, FpOp::Rdiv, kF},      {0x24, FpOp::Mul, kVF},     {0x27, FpOp::Rsub, kF},
    {0x28, FpOp::Madd, kVF},     {0x29, FpOp::Nmadd, kVF},   {0x2a, FpOp::Msub, kVF},
    {0x2b, FpOp::Nmsub, kVF},    {0x2c, FpOp::Macc, kVF},    {0x2d, FpOp::Nmacc, kVF},
    {0x2e, FpOp::Msac, kVF},     {0x2f, FpOp::Nmsac, kVF},   {0x30, FpOp::Wadd, kVF},
    {0x31, FpOp::Wredusum, kV},  {0x32, FpOp::Wsub, kVF},    {0x33, FpOp::Wredosum, kV},
    {0x34, FpOp::WaddW, kVF},    {0x36, FpOp::WsubW, kVF},   {0x38, FpOp::Wmul, kVF},
    {0x3c, FpOp::Wmacc, kVF},    {0x3d, FpOp::Wnmacc, kVF},  {0x3e, FpOp::Wmsac, kVF},
    {0x3f, FpOp::Wnmsac, kVF},
};

// Conversion kinds of VFUNARY0, by vs1 field
enum class Cvt { None, FToU, FToI, UToF, IToF, FToF, FToFOdd, BfToF, FToBf };

struct CvtEntry {
  unsigned code;
  Cvt kind;
  int dest_factor;   // destination EEW over SEW, as a log2
  int source_factor; // vs2 EEW over SEW, as a log2
  bool rtz;
};

const CvtEntry kCvtTable[] = {
    {0x00, Cvt::FToU, 0, 0, false},  {0x01, Cvt::FToI, 0, 0, false},  {0x02, Cvt::UToF, 0, 0, false},
    {0x03, Cvt::IToF, 0, 0, false},  {0x06, Cvt::FToU, 0, 0, true},   {0x07, Cvt::FToI, 0, 0, true},
    {0x08, Cvt::FToU, 1, 0, false},  {0x09, Cvt::FToI, 1, 0, false},  {0x0a, Cvt::UToF, 1, 0, false},
    {0x0b, Cvt::IToF, 1, 0, false},  {0x0c, Cvt::FToF, 1, 0, false},  {0x0e, Cvt::FToU, 1, 0, true},
    {0x0f, Cvt::FToI, 1, 0, true},   {0x10, Cvt::FToU, 0, 1, false},  {0x11, Cvt::FToI, 0, 1, false},
    {0x12, Cvt::UToF, 0, 1, false},  {0x13, Cvt::IToF, 0, 1, false},  {0x14, Cvt::FToF, 0, 1, false},
    {0x15, Cvt::FToFOdd, 0, 1, false}, {0x16, Cvt::FToU, 0, 1, true}, {0x17, Cvt::FToI, 0, 1, true},
    {0x0d, Cvt::BfToF, 1, 0, false},   {0x1d, Cvt::FToBf, 0, 1, false},
};

enum class Un1 { Sqrt, Rsqrt7, Rec7, Class };

bool is_fused(FpOp op) { return op >= FpOp::Madd && op <= FpOp::Nmsac; }
bool is_compare(FpOp op) { return op >= FpOp::Eq && op <= FpOp::Ge; }
bool is_widening(FpOp op) { return op >= FpOp::Wadd && op <= FpOp::Wnmsac; }
bool is_wide_fused(FpOp op) { return op >= FpOp::Wmacc && op <= FpOp::Wnmsac; }
bool is_reduction(FpOp op) { return op >= FpOp::Redusum && op <= FpOp::Wredosum; }

bool fp_width(unsigned bits) { return bits == 16 || bits == 32 || bits == 64; }

bool is_bfloat(const CvtEntry* cvt) { return cvt && (cvt->kind == Cvt::BfToF || cvt->kind == Cvt::FToBf); }

// Element bytes, all known or not
bool element_known(const uint8_t* known, unsigned reg, uint64_t index, unsigned bytes) {
  for (unsigned k = 0; k < bytes; ++k)
    if (known[reg * kVlenBytes + index * bytes + k] != 0xff) return false;
  return true;
}

// Takes a scalar of SEW bits, the canonical NaN unless every bit above it is set
uint64_t boxed_scalar(uint64_t value, unsigned bits) {
  if (bits == 64) return value;
  if ((value | width_mask(bits)) != ~0ull) return fp::canonical_nan(fp::format_of(bits));
  return value & width_mask(bits);
}

// Exact conversion of an element of bits to twice its width
uint64_t widen(uint64_t value, unsigned bits, uint8_t& flags) {
  return fp::convert(fp::format_of(bits), fp::format_of(2 * bits), value, fp::RNE, flags);
}

uint64_t negate(const fp::Format& f, uint64_t value) { return value ^ (1ull << (f.width - 1)); }

// One element of a single-width or widening arithmetic op
uint64_t arithmetic(FpOp op, const fp::Format& f, uint64_t a, uint64_t b, uint64_t c, int rm, uint8_t& flags) {
  switch (op) {
    case FpOp::Add: return fp::add(f, a, b, rm, flags);
    case FpOp::Sub: return fp::sub(f, a, b, rm, flags);
    case FpOp::Rsub: return fp::sub(f, b, a, rm, flags);
    case FpOp::Mul: return fp::mul(f, a, b, rm, flags);
    case FpOp::Div: return fp::div(f, a, b, rm, flags);
    case FpOp::Rdiv: return fp::div(f, b, a, rm, flags);
    case FpOp::Min: return fp::min(f, a, b, flags);
    case FpOp::Max: return fp::max(f, a, b, flags);
    case FpOp::Sgnj: return (a & ~(1ull << (f.width - 1))) | (b & (1ull << (f.width - 1)));
    case FpOp::Sgnjn: return (a & ~(1ull << (f.width - 1))) | (~b & (1ull << (f.width - 1)));
    case FpOp::Sgnjx: return a ^ (b & (1ull << (f.width - 1)));
    case FpOp::Madd: return fp::fma(f, b, c, a, rm, flags);
    case FpOp::Nmadd: return fp::fma(f, negate(f, b), c, negate(f, a), rm, flags);
    case FpOp::Msub: return fp::fma(f, b, c, negate(f, a), rm, flags);
    case FpOp::Nmsub: return fp::fma(f, negate(f, b), c, a, rm, flags);
    case FpOp::Macc:
    case FpOp::Wmacc: return fp::fma(f, b, a, c, rm, flags);
    case FpOp::Nmacc:
    case FpOp::Wnmacc: return fp::fma(f, negate(f, b), a, negate(f, c), rm, flags);
    case FpOp::Msac:
    case FpOp::Wmsac: return fp::fma(f, b, a, negate(f, c), rm, flags);
    case FpOp::Nmsac:
    case FpOp::Wnmsac: return fp::fma(f, negate(f, b), a, c, rm, flags);
    case FpOp::Wadd:
    case FpOp::WaddW: return fp::add(f, a, b, rm, flags);
    case FpOp::Wsub:
    case FpOp::WsubW: return fp::sub(f, a, b, rm, flags);
    case FpOp::Wmul: return fp::mul(f, a, b, rm, flags);
    default: return 0;
  }
}

bool compare(FpOp op, const fp::Format& f, uint64_t a, uint64_t b, uint8_t& flags) {
  switch (op) {
    case FpOp::Eq: return fp::equal(f, a, b, flags);
    case FpOp::Ne: return !fp::equal(f, a, b, flags);
    case FpOp::Le: return fp::less_equal(f, a, b, flags);
    case FpOp::Lt: return fp::less(f, a, b, flags);
    case FpOp::Gt: return fp::less(f, b, a, flags);
    case FpOp::Ge: return fp::less_equal(f, b, a, flags);
    default: return false;
  }
}

uint64_t convert(const CvtEntry& cvt, unsigned sew, uint64_t a, int rm, uint8_t& flags) {
  unsigned dest_bits = sew << cvt.dest_factor;
  unsigned source_bits = sew << cvt.source_factor;
  int mode = cvt.rtz ? int(fp::RTZ) : rm;
  switch (cvt.kind) {
    case Cvt::FToU: return fp::to_int(fp::format_of(source_bits), a, dest_bits, false, mode, flags);
    case Cvt::FToI: return fp::to_int(fp::format_of(source_bits), a, dest_bits, true, mode, flags);
    case Cvt::UToF: return fp::from_int(fp::format_of(dest_bits), a, source_bits, false, mode, flags);
    case Cvt::IToF: return fp::from_int(fp::format_of(dest_bits), a, source_bits, true, mode, flags);
    case Cvt::FToF:
      return fp::convert(fp::format_of(source_bits), fp::format_of(dest_bits), a, mode, flags);
    case Cvt::FToFOdd:
      return fp::convert(fp::format_of(source_bits), fp::format_of(dest_bits), a, fp::ROD, flags);
    case Cvt::BfToF: return fp::convert(fp::kBF16, fp::kF32, a, mode, flags);
    case Cvt::FToBf: return fp::convert(fp::kF32, fp::kBF16, a, mode, flags);
    default: return 0;
  }
}

}  // namespace

Outcome Model::execute_fp(const Dispatch& d) {
  uint32_t insn = d.insn;
  unsigned form = funct3(insn) == 1 ? kV : kF;
  unsigned vd = rd_field(insn), vs1 = rs1_field(insn), vs2 = rs2_field(insn);
  bool vm = vm_bit(insn);

  // Look up the operation and its unary variant
  const FpEntry* entry = nullptr;
  for (const FpEntry& row : kFpTable)
    if (row.funct6 == funct6(insn)) entry = &row;
  if (!entry) return illegal(insn, pending_class(insn));
  if (!(entry->forms & form)) return illegal(insn, "reserved");
  FpOp op = entry->op;
  const CvtEntry* cvt = nullptr;
  Un1 unary = Un1::Sqrt;
  if (op == FpOp::Unary0) {
    for (const CvtEntry& row : kCvtTable)
      if (row.code == vs1) cvt = &row;
    if (!cvt) return illegal(insn, "reserved");
  }
  if (op == FpOp::Unary1) {
    if (vs1 == 0x00) unary = Un1::Sqrt;
    else if (vs1 == 0x04) unary = Un1::Rsqrt7;
    else if (vs1 == 0x05) unary = Un1::Rec7;
    else if (vs1 == 0x10) unary = Un1::Class;
    else return illegal(insn, "reserved");
  }
  if (op == FpOp::Merge && vm && vs2 != 0) return illegal(insn, "reserved");

  // Check vtype and the rounding mode
  VType t = decode_vtype(vtype_);
  if (t.vill) return illegal(insn, "vill");
  if (d.frm > 4) return illegal(insn, "reserved rounding mode");
  int rm = d.frm;
  unsigned sew = t.sew;

  // Work out operand widths: destination, vs2 and the vs1 or scalar operand
  bool mask_dest = is_compare(op);
  bool reduction = is_reduction(op);
  bool wide_reduction = op == FpOp::Wredusum || op == FpOp::Wredosum;
  int dest_factor = (is_widening(op) || wide_reduction) ? 1 : 0;
  int source_factor = (op == FpOp::WaddW || op == FpOp::WsubW) ? 1 : 0;
  bool dest_fp = true, source_fp = true;
  if (cvt) {
    dest_factor = cvt->dest_factor;
    source_factor = cvt->source_factor;
    dest_fp = cvt->kind != Cvt::FToU && cvt->kind != Cvt::FToI;
    source_fp = cvt->kind != Cvt::UToF && cvt->kind != Cvt::IToF;
  }
  if (op == FpOp::Unary1 && unary == Un1::Class) dest_fp = false;
  unsigned dest_bits = sew << dest_factor;
  unsigned source_bits = sew << source_factor;
  bool uses_scalar_or_vs1 = op != FpOp::Unary0 && op != FpOp::Unary1;

  // Check the FP operand EEW and the EMUL of every operand
  if (is_bfloat(cvt) && sew != 16) return illegal(insn, "bfloat16 conversion SEW");
  if (dest_bits > 64 || source_bits > 64) return illegal(insn, "EEW above ELEN");
  if ((dest_fp && !mask_dest && !fp_width(dest_bits)) || (source_fp && !fp_width(source_bits)) ||
      (uses_scalar_or_vs1 && !fp_width(sew)))
    return illegal(insn, "FP operand EEW");
  int dest_emul = t.lmul_log2 + dest_factor;
  int source_emul = t.lmul_log2 + source_factor;
  // A reduction's vd and vs1 are single elements, so only vs2 has an EMUL
  if ((!reduction && dest_emul > 3) || source_emul > 3) return illegal(insn, "EMUL out of range");
  if (!vm && vd == 0 && !mask_dest && !reduction) return illegal(insn, "v0 destination");

  // Check register groups
  unsigned dest_regs = group_regs(dest_emul), source_regs = group_regs(source_emul);
  unsigned regs = group_regs(t.lmul_log2);
  bool reads_vs2 = !(op == FpOp::Merge && vm);
  bool vector_vs1 = form == kV && uses_scalar_or_vs1 && !reduction;
  if (!mask_dest && !reduction && !aligned(vd, dest_emul)) return illegal(insn, "alignment");
  if (reads_vs2 && !aligned(vs2, source_emul)) return illegal(insn, "alignment");
  if (vector_vs1 && !aligned(vs1, t.lmul_log2)) return illegal(insn, "alignment");
  if (mask_dest && regs > 1) {
    if (overlap(vd, 1, vs2, regs) && vd != vs2) return illegal(insn, "overlap");
    if (vector_vs1 && overlap(vd, 1, vs1, regs) && vd != vs1) return illegal(insn, "overlap");
  }
  if (!reduction && dest_factor > source_factor && overlap(vd, dest_regs, vs2, source_regs) &&
      !(source_emul >= 0 && vs2 + source_regs == vd + dest_regs))
    return illegal(insn, "overlap");
  if (!reduction && vector_vs1 && dest_factor > 0 && overlap(vd, dest_regs, vs1, regs) &&
      !(t.lmul_log2 >= 0 && vs1 + regs == vd + dest_regs))
    return illegal(insn, "overlap");
  if (!reduction && dest_factor < source_factor && overlap(vd, dest_regs, vs2, source_regs) && vd != vs2)
    return illegal(insn, "overlap");
  if (reduction && vstart_ != 0) return illegal(insn, "reduction with vstart not 0");

  if (vstart_ >= vl_) return finish_empty();

  uint8_t data[sizeof(vrf_)], known[sizeof(vrf_)];
  std::memcpy(data, vrf_, sizeof(vrf_));
  std::memcpy(known, vrf_known_, sizeof(vrf_known_));
  bool enabled[sizeof(vrf_)] = {};

  const fp::Format& format = fp::format_of(sew);
  const fp::Format& wide = fp::format_of(2 * sew);
  unsigned bytes = sew / 8, dest_bytes = dest_bits / 8, source_bytes = source_bits / 8;
  uint64_t scalar = form == kF ? boxed_scalar(d.rs1, sew) : 0;
  uint8_t flags = 0;
  uint64_t first = vstart_;
  Outcome out;

  // Reductions run in element order from vs1[0]
  if (reduction) {
    const fp::Format& acc_format = wide_reduction ? wide : format;
    uint64_t acc = get_elem(data, vs1, 0, dest_bytes);
    bool acc_known = element_known(known, vs1, 0, dest_bytes);
    for (uint64_t i = 0; i < vl_; ++i) {
      bool v0 = get_bit(data, 0, i);
      if (!vm && !get_bit(known, 0, i)) acc_known = false;
      if (!vm && !v0) continue;
      uint64_t element = get_elem(data, vs2, i, bytes);
      acc_known = acc_known && element_known(known, vs2, i, bytes);
      if (wide_reduction) element = widen(element, sew, flags);
      if (op == FpOp::Redmin) acc = fp::min(acc_format, acc, element, flags);
      else if (op == FpOp::Redmax) acc = fp::max(acc_format, acc, element, flags);
      else acc = fp::add(acc_format, acc, element, rm, flags);
    }
    put_elem(vrf_, vd, 0, dest_bytes, acc);
    put_elem(vrf_known_, vd, 0, dest_bytes, acc_known ? ~0ull : 0);
    for (unsigned k = 0; k < dest_bytes; ++k) enabled[vd * kVlenBytes + k] = true;
    vstart_ = 0;
    collect_writes(out, vd, dest_bits, 0, 1, enabled);
    out.rsp.fflags = flags;
    return out;
  }

  for (uint64_t i = first; i < vl_; ++i) {
    bool v0 = get_bit(data, 0, i);
    bool v0_known = get_bit(known, 0, i);
    bool masked = !vm && op != FpOp::Merge;
    if (masked && !v0 && v0_known) continue;

    // Gather the operands of this element
    uint64_t a = reads_vs2 ? get_elem(data, vs2, i, source_bytes) : 0;
    bool inputs_known = !reads_vs2 || element_known(known, vs2, i, source_bytes);
    uint64_t b = scalar;
    if (vector_vs1) {
      b = get_elem(data, vs1, i, bytes);
      inputs_known = inputs_known && element_known(known, vs1, i, bytes);
    }
    uint64_t c = 0;
    if (is_fused(op) || is_wide_fused(op)) {
      c = get_elem(data, vd, i, dest_bytes);
      inputs_known = inputs_known && element_known(known, vd, i, dest_bytes);
    }

    // Compute the element
    uint64_t result = 0;
    bool bit = false;
    if (mask_dest) {
      bit = compare(op, format, a, b, flags);
    } else if (op == FpOp::Merge) {
      if (!vm && !v0_known) inputs_known = false;
      result = (vm || v0) ? b : a;
    } else if (cvt) {
      result = convert(*cvt, sew, a, rm, flags);
    } else if (op == FpOp::Unary1) {
      switch (unary) {
        case Un1::Sqrt: result = fp::sqrt(format, a, rm, flags); break;
        case Un1::Rsqrt7: result = fp::rsqrt7(format, a, flags); break;
        case Un1::Rec7: result = fp::rec7(format, a, rm, flags); break;
        case Un1::Class: result = fp::classify(format, a); break;
      }
    } else if (is_widening(op)) {
      uint64_t wide_a = source_factor ? a : widen(a, sew, flags);
      uint64_t wide_b = widen(b, sew, flags);
      result = arithmetic(op, wide, wide_a, wide_b, c, rm, flags);
    } else {
      result = arithmetic(op, format, a, b, c, rm, flags);
    }

    // Write the element or mask bit as the integer ops do
    bool writes = !masked || v0;
    if (mask_dest) {
      bool old = get_bit(vrf_, vd, i);
      bool old_known = get_bit(vrf_known_, vd, i);
      bool bit_known = inputs_known;
      if (masked && !v0_known) bit_known = bit_known && old_known && old == bit;
      put_bit(vrf_, vd, i, writes ? bit : old);
      put_bit(vrf_known_, vd, i, bit_known);
    } else {
      uint64_t old = get_elem(vrf_, vd, i, dest_bytes);
      uint64_t old_known = get_elem(vrf_known_, vd, i, dest_bytes);
      uint64_t result_known = inputs_known ? width_mask(dest_bits) : 0;
      if (masked && !v0_known) result_known &= old_known & ~(old ^ result);
      put_elem(vrf_, vd, i, dest_bytes, writes ? result : old);
      put_elem(vrf_known_, vd, i, dest_bytes, result_known);
      if (writes)
        for (unsigned k = 0; k < dest_bytes; ++k) enabled[vd * kVlenBytes + i * dest_bytes + k] = true;
    }
  }

  if (mask_dest)
    for (uint64_t byte = first / 8; byte <= (vl_ - 1) / 8; ++byte) enabled[vd * kVlenBytes + byte] = true;

  vstart_ = 0;
  collect_writes(out, vd, mask_dest ? 1 : dest_bits, first, vl_, enabled);
  out.rsp.fflags = flags;
  return out;
}

}  // namespace kdy
