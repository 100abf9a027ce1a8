// Reductions, permutes, mask operations and scalar moves
#include <cstring>

#include "kdy_model.h"
#include "kdy_model_util.h"

namespace kdy {

namespace {

constexpr unsigned kOpivv = 0, kOpfvv = 1, kOpmvv = 2, kOpivx = 4,
                   kOpfvf = 5, kOpmvx = 6;

constexpr uint64_t kCanonicalNan16 = 0x7e00ull;
constexpr uint64_t kCanonicalNan32 = 0x7fc00000ull;

struct Snapshot {
  uint8_t data[kRegCount * kVlenBytes];
  uint8_t known[kRegCount * kVlenBytes];
};

bool whole_known(const uint8_t* known, unsigned reg, uint64_t index, unsigned bytes) {
  return get_elem(known, reg, index, bytes) == width_mask(bytes * 8);
}

// Takes an FP scalar of SEW bits, which must be NaN-boxed below 64 bits
uint64_t fp_scalar(uint64_t value, unsigned sew) {
  if (sew == 64) return value;
  if ((value | width_mask(sew)) == ~0ull) return value & width_mask(sew);
  return sew == 16 ? kCanonicalNan16 : kCanonicalNan32;
}

bool fp_sew(unsigned sew) { return sew == 16 || sew == 32 || sew == 64; }

int log2_of(unsigned value) {
  int result = 0;
  while (value > 1) {
    value >>= 1;
    ++result;
  }
  return result;
}

}  // namespace

Outcome Model::execute_reduction(const Dispatch& d) {
  uint32_t insn = d.insn;
  unsigned code = funct6(insn);
  unsigned vd = rd_field(insn), vs1 = rs1_field(insn), vs2 = rs2_field(insn);
  bool vm = vm_bit(insn);
  bool widening = funct3(insn) == kOpivv;

  // Check vtype, vstart and the source group
  VType t = decode_vtype(vtype_);
  if (t.vill) return illegal(insn, "vill");
  if (vstart_ != 0) return illegal(insn, "vstart");
  if (widening && t.sew > 32) return illegal(insn, "EMUL out of range");
  if (!aligned(vs2, t.lmul_log2)) return illegal(insn, "alignment");

  if (vl_ == 0) return finish_empty();

  Snapshot s;
  std::memcpy(s.data, vrf_, sizeof(vrf_));
  std::memcpy(s.known, vrf_known_, sizeof(vrf_known_));
  bool enabled[sizeof(vrf_)] = {};

  // Fold the active elements into vs1[0] in element order
  unsigned sew = t.sew, bytes = sew / 8;
  unsigned dest_bits = widening ? 2 * sew : sew, dest_bytes = dest_bits / 8;
  uint64_t mask = width_mask(dest_bits);
  uint64_t total = get_elem(s.data, vs1, 0, dest_bytes);
  bool known = whole_known(s.known, vs1, 0, dest_bytes);
  for (uint64_t i = 0; i < vl_; ++i) {
    if (!vm) {
      known = known && get_bit(s.known, 0, i);
      if (!get_bit(s.data, 0, i)) continue;
    }
    uint64_t x = get_elem(s.data, vs2, i, bytes);
    known = known && whole_known(s.known, vs2, i, bytes);
    int64_t sx = int64_t(sign_extend(x, sew));
    int64_t st = int64_t(sign_extend(total, dest_bits));
    if (widening) {
      total += code == 0x31 ? uint64_t(sx) : x;
    } else {
      switch (code) {
        case 0x00: total += x; break;
        case 0x01: total &= x; break;
        case 0x02: total |= x; break;
        case 0x03: total ^= x; break;
        case 0x04: total = x < total ? x : total; break;
        case 0x05: total = sx < st ? x : total; break;
        case 0x06: total = x > total ? x : total; break;
        default: total = sx > st ? x : total; break;
      }
    }
    total &= mask;
  }

  write_element(vd, 0, dest_bytes, total, known ? ~0ull : 0, false, s.data, s.known, enabled);
  vstart_ = 0;
  Outcome out;
  collect_writes(out, vd, dest_bits, 0, 1, enabled);
  return out;
}

Outcome Model::execute_gather(const Dispatch& d) {
  uint32_t insn = d.insn;
  unsigned category = funct3(insn);
  unsigned vd = rd_field(insn), vs1 = rs1_field(insn), vs2 = rs2_field(insn);
  bool vm = vm_bit(insn);
  bool index16 = funct6(insn) == 0x0e;

  // Work out the index width and group
  VType t = decode_vtype(vtype_);
  if (t.vill) return illegal(insn, "vill");
  unsigned index_bits = index16 ? 16 : t.sew;
  int index_emul = t.lmul_log2 + log2_of(index_bits) - log2_of(t.sew);
  if (index_emul < -3 || index_emul > 3) return illegal(insn, "EMUL out of range");
  bool vector_index = category == kOpivv;

  // Check v0, alignment and overlap; vd may share no register with a source
  unsigned regs = group_regs(t.lmul_log2);
  if (!vm && vd == 0) return illegal(insn, "v0 destination");
  if (!aligned(vd, t.lmul_log2) || !aligned(vs2, t.lmul_log2) ||
      (vector_index && !aligned(vs1, index_emul)))
    return illegal(insn, "alignment");
  if (overlap(vd, regs, vs2, regs) ||
      (vector_index && overlap(vd, regs, vs1, group_regs(index_emul))))
    return illegal(insn, "overlap");

  if (vstart_ >= vl_) return finish_empty();

  Snapshot s;
  std::memcpy(s.data, vrf_, sizeof(vrf_));
  std::memcpy(s.known, vrf_known_, sizeof(vrf_known_));
  bool enabled[sizeof(vrf_)] = {};

  // Gather, with zero for an index at or past VLMAX
  unsigned bytes = t.sew / 8, index_bytes = index_bits / 8;
  uint64_t first = vstart_;
  for (uint64_t i = first; i < vl_; ++i) {
    uint64_t index = category == kOpivx ? d.rs1 : vs1;
    bool known = true;
    if (vector_index) {
      index = get_elem(s.data, vs1, i, index_bytes);
      known = whole_known(s.known, vs1, i, index_bytes);
    }
    uint64_t value = 0;
    if (index < t.vlmax) {
      value = get_elem(s.data, vs2, index, bytes);
      known = known && whole_known(s.known, vs2, index, bytes);
    }
    write_element(vd, i, bytes, value, known ? ~0ull : 0, !vm, s.data, s.known, enabled);
  }

  vstart_ = 0;
  Outcome out;
  collect_writes(out, vd, t.sew, first, vl_, enabled);
  return out;
}

Outcome Model::execute_slide(const Dispatch& d) {
  uint32_t insn = d.insn;
  unsigned category = funct3(insn);
  unsigned vd = rd_field(insn), vs1 = rs1_field(insn), vs2 = rs2_field(insn);
  bool vm = vm_bit(insn);
  bool floating = category == kOpfvf;
  bool by_one = floating || category == kOpmvx;
  bool up = funct6(insn) == 0x0e;

  // Check vtype, v0, alignment and the slide-up overlap
  VType t = decode_vtype(vtype_);
  if (t.vill) return illegal(insn, "vill");
  if (floating && !fp_sew(t.sew)) return illegal(insn, "FP width");
  unsigned regs = group_regs(t.lmul_log2);
  if (!vm && vd == 0) return illegal(insn, "v0 destination");
  if (!aligned(vd, t.lmul_log2) || !aligned(vs2, t.lmul_log2)) return illegal(insn, "alignment");
  if (up && overlap(vd, regs, vs2, regs)) return illegal(insn, "overlap");

  if (vstart_ >= vl_) return finish_empty();

  Snapshot s;
  std::memcpy(s.data, vrf_, sizeof(vrf_));
  std::memcpy(s.known, vrf_known_, sizeof(vrf_known_));
  bool enabled[sizeof(vrf_)] = {};

  // Pick the offset and the inserted scalar
  unsigned bytes = t.sew / 8;
  uint64_t offset = by_one ? 1 : category == kOpivx ? d.rs1 : vs1;
  uint64_t scalar = floating ? fp_scalar(d.rs1, t.sew) : d.rs1 & width_mask(t.sew);

  uint64_t first = vstart_;
  for (uint64_t i = first; i < vl_; ++i) {
    uint64_t value = 0;
    bool known = true;
    if (up) {
      // Elements below the offset are left alone
      if (i < offset) {
        if (!by_one) continue;
        value = scalar;
      } else {
        value = get_elem(s.data, vs2, i - offset, bytes);
        known = whole_known(s.known, vs2, i - offset, bytes);
      }
    } else if (by_one && i + 1 == vl_) {
      value = scalar;
    } else if (offset < t.vlmax && i + offset < t.vlmax) {
      value = get_elem(s.data, vs2, i + offset, bytes);
      known = whole_known(s.known, vs2, i + offset, bytes);
    }
    write_element(vd, i, bytes, value, known ? ~0ull : 0, !vm, s.data, s.known, enabled);
  }

  vstart_ = 0;
  Outcome out;
  collect_writes(out, vd, t.sew, first, vl_, enabled);
  return out;
}

Outcome Model::execute_compress(const Dispatch& d) {
  uint32_t insn = d.insn;
  unsigned vd = rd_field(insn), vs1 = rs1_field(insn), vs2 = rs2_field(insn);

  // Check the encoding, vstart, alignment and overlap
  if (!vm_bit(insn)) return illegal(insn, "reserved");
  VType t = decode_vtype(vtype_);
  if (t.vill) return illegal(insn, "vill");
  if (vstart_ != 0) return illegal(insn, "vstart");
  unsigned regs = group_regs(t.lmul_log2);
  if (!aligned(vd, t.lmul_log2) || !aligned(vs2, t.lmul_log2)) return illegal(insn, "alignment");
  if (overlap(vd, regs, vs2, regs) || overlap(vd, regs, vs1, 1)) return illegal(insn, "overlap");

  if (vl_ == 0) return finish_empty();

  Snapshot s;
  std::memcpy(s.data, vrf_, sizeof(vrf_));
  std::memcpy(s.known, vrf_known_, sizeof(vrf_known_));
  bool enabled[sizeof(vrf_)] = {};

  // Pack the selected elements from element 0 up
  unsigned bytes = t.sew / 8;
  uint64_t packed = 0;
  for (uint64_t i = 0; i < vl_; ++i) {
    if (!get_bit(s.data, vs1, i)) continue;
    bool known = get_bit(s.known, vs1, i) && whole_known(s.known, vs2, i, bytes);
    write_element(vd, packed, bytes, get_elem(s.data, vs2, i, bytes), known ? ~0ull : 0, false,
                  s.data, s.known, enabled);
    ++packed;
  }

  vstart_ = 0;
  Outcome out;
  collect_writes(out, vd, t.sew, 0, vl_, enabled);
  return out;
}

Outcome Model::execute_whole_move(const Dispatch& d) {
  uint32_t insn = d.insn;
  unsigned vd = rd_field(insn), vs2 = rs2_field(insn), count_code = rs1_field(insn);

  // Take nr from simm5 = nr - 1
  if (!vm_bit(insn) || !(count_code == 0 || count_code == 1 || count_code == 3 || count_code == 7))
    return illegal(insn, "reserved");
  VType t = decode_vtype(vtype_);
  if (t.vill) return illegal(insn, "vill");
  unsigned regs = count_code + 1;
  int emul = log2_of(regs);
  if (!aligned(vd, emul) || !aligned(vs2, emul)) return illegal(insn, "alignment");

  uint64_t evl = uint64_t(regs) * kVlenBits / t.sew;
  if (vstart_ >= evl) return finish_empty();

  Snapshot s;
  std::memcpy(s.data, vrf_, sizeof(vrf_));
  std::memcpy(s.known, vrf_known_, sizeof(vrf_known_));
  bool enabled[sizeof(vrf_)] = {};

  unsigned bytes = t.sew / 8;
  uint64_t first = vstart_;
  for (uint64_t i = first; i < evl; ++i)
    write_element(vd, i, bytes, get_elem(s.data, vs2, i, bytes), get_elem(s.known, vs2, i, bytes),
                  false, s.data, s.known, enabled);

  vstart_ = 0;
  Outcome out;
  collect_writes(out, vd, t.sew, first, evl, enabled);
  return out;
}

Outcome Model::execute_mask_logical(const Dispatch& d) {
  uint32_t insn = d.insn;
  unsigned code = funct6(insn);
  unsigned vd = rd_field(insn), vs1 = rs1_field(insn), vs2 = rs2_field(insn);

  if (!vm_bit(insn)) return illegal(insn, "reserved");
  VType t = decode_vtype(vtype_);
  if (t.vill) return illegal(insn, "vill");
  if (vstart_ >= vl_) return finish_empty();

  Snapshot s;
  std::memcpy(s.data, vrf_, sizeof(vrf_));
  std::memcpy(s.known, vrf_known_, sizeof(vrf_known_));
  bool enabled[sizeof(vrf_)] = {};

  // Combine the body bits; tail bits of the last byte keep their value
  uint64_t first = vstart_;
  for (uint64_t i = first; i < vl_; ++i) {
    bool a = get_bit(s.data, vs2, i), b = get_bit(s.data, vs1, i);
    bool result;
    switch (code) {
      case 0x18: result = a && !b; break;
      case 0x19: result = a && b; break;
      case 0x1a: result = a || b; break;
      case 0x1b: result = a != b; break;
      case 0x1c: result = a || !b; break;
      case 0x1d: result = !(a && b); break;
      case 0x1e: result = !(a || b); break;
      default: result = a == b; break;
    }
    put_bit(vrf_, vd, i, result);
    put_bit(vrf_known_, vd, i, get_bit(s.known, vs2, i) && get_bit(s.known, vs1, i));
  }
  for (uint64_t byte = first / 8; byte <= (vl_ - 1) / 8; ++byte)
    enabled[vd * kVlenBytes + byte] = true;

  vstart_ = 0;
  Outcome out;
  collect_writes(out, vd, 1, first, vl_, enabled);
  return out;
}

Outcome Model::execute_mask_unary(const Dispatch& d) {
  uint32_t insn = d.insn;
  unsigned vd = rd_field(insn), kind = rs1_field(insn), vs2 = rs2_field(insn);
  bool vm = vm_bit(insn);
  bool set_first = kind >= 1 && kind <= 3;

  if (!set_first && kind != 0x10 && kind != 0x11) return illegal(insn, "reserved");
  if (kind == 0x11 && vs2 != 0) return illegal(insn, "reserved");
  VType t = decode_vtype(vtype_);
  if (t.vill) return illegal(insn, "vill");
  if (kind != 0x11 && vstart_ != 0) return illegal(insn, "vstart");
  if (!vm && vd == 0) return illegal(insn, "v0 destination");
  if (!set_first && !aligned(vd, t.lmul_log2)) return illegal(insn, "alignment");
  if (set_first && vd == vs2) return illegal(insn, "overlap");
  if (kind == 0x10 && overlap(vd, group_regs(t.lmul_log2), vs2, 1)) return illegal(insn, "overlap");

  if (vstart_ >= vl_) return finish_empty();

  Snapshot s;
  std::memcpy(s.data, vrf_, sizeof(vrf_));
  std::memcpy(s.known, vrf_known_, sizeof(vrf_known_));
  bool enabled[sizeof(vrf_)] = {};
  unsigned bytes = t.sew / 8;
  uint64_t first = vstart_;
  Outcome out;

  // Set-before-first, set-including-first and set-only-first over active bits
  if (set_first) {
    bool found = false, known = true;
    for (uint64_t i = 0; i < vl_; ++i) {
      bool active = vm || get_bit(s.data, 0, i);
      if (!vm) known = known && get_bit(s.known, 0, i);
      if (!active) continue;
      bool bit = get_bit(s.data, vs2, i);
      known = known && get_bit(s.known, vs2, i);
      bool result = kind == 1 ? !found && !bit : kind == 3 ? !found : !found && bit;
      found = found || bit;
      put_bit(vrf_, vd, i, result);
      put_bit(vrf_known_, vd, i, known);
    }
    for (uint64_t byte = 0; byte <= (vl_ - 1) / 8; ++byte) enabled[vd * kVlenBytes + byte] = true;
    vstart_ = 0;
    collect_writes(out, vd, 1, 0, vl_, enabled);
    return out;
  }

  // Count the active set bits below each element, or write the index
  uint64_t count = 0;
  bool known = true;
  for (uint64_t i = first; i < vl_; ++i) {
    bool active = vm || get_bit(s.data, 0, i);
    uint64_t value = kind == 0x11 ? i : count;
    write_element(vd, i, bytes, value, known ? ~0ull : 0, !vm, s.data, s.known, enabled);
    if (kind == 0x10 && active) {
      count += get_bit(s.data, vs2, i);
      known = known && get_bit(s.known, vs2, i);
    }
    if (!vm) known = known && get_bit(s.known, 0, i);
  }

  vstart_ = 0;
  collect_writes(out, vd, t.sew, first, vl_, enabled);
  return out;
}

Outcome Model::execute_scalar_move(const Dispatch& d) {
  uint32_t insn = d.insn;
  unsigned category = funct3(insn);
  unsigned vd = rd_field(insn), vs1 = rs1_field(insn), vs2 = rs2_field(insn);
  bool vm = vm_bit(insn);
  bool floating = category == kOpfvv || category == kOpfvf;
  bool to_scalar = category == kOpmvv || category == kOpfvv;
  bool count_kind = category == kOpmvv && (vs1 == 0x10 || vs1 == 0x11);

  // Check the encoding
  if (category == kOpmvv && vs1 != 0 && !count_kind) return illegal(insn, "reserved");
  if (!to_scalar && vs2 != 0) return illegal(insn, "reserved");
  if (!count_kind && !vm) return illegal(insn, "reserved");
  VType t = decode_vtype(vtype_);
  if (t.vill) return illegal(insn, "vill");
  if (floating && !fp_sew(t.sew)) return illegal(insn, "FP width");
  if (count_kind && vstart_ != 0) return illegal(insn, "vstart");

  Outcome out;
  unsigned bytes = t.sew / 8;

  // Count or find the active set bits of vs2
  if (count_kind) {
    uint64_t count = 0;
    int64_t first_set = -1;
    for (uint64_t i = 0; i < vl_; ++i) {
      if (!get_bit(vrf_, vs2, i) || (!vm && !get_bit(vrf_, 0, i))) continue;
      if (first_set < 0) first_set = int64_t(i);
      ++count;
    }
    vstart_ = 0;
    out.rsp.kind = RSP_SCALAR;
    out.rsp.scalar = vs1 == 0x10 ? count : uint64_t(first_set);
    return out;
  }

  // Read element 0 whatever vl and vstart are
  if (to_scalar) {
    uint64_t value = get_elem(vrf_, vs2, 0, bytes);
    vstart_ = 0;
    out.rsp.kind = RSP_SCALAR;
    out.rsp.scalar = floating ? value | ~width_mask(t.sew) : sign_extend(value, t.sew);
    return out;
  }

  // Write element 0 when vstart < vl
  if (vstart_ >= vl_) return finish_empty();
  bool enabled[sizeof(vrf_)] = {};
  uint64_t value = floating ? fp_scalar(d.rs1, t.sew) : d.rs1;
  write_element(vd, 0, bytes, value, ~0ull, false, vrf_, vrf_known_, enabled);
  vstart_ = 0;
  collect_writes(out, vd, t.sew, 0, 1, enabled);
  return out;
}

}  // namespace kdy
