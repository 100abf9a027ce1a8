// Vector loads and stores
#include "kdy_model.h"
#include "kdy_model_util.h"

namespace kdy {

namespace {

enum class Mode { Unit, FaultFirst, Whole, Mask };

constexpr unsigned kUnitStride = 0x00;
constexpr unsigned kWholeReg = 0x08;
constexpr unsigned kMaskLs = 0x0b;
constexpr unsigned kFaultFirst = 0x10;

unsigned element_bytes(unsigned width) {
  return width == 0 ? 1 : 1u << (width - 4);
}

unsigned whole_regs(unsigned nf) {
  unsigned regs = nf + 1;
  return (regs == 1 || regs == 2 || regs == 4 || regs == 8) ? regs : 0;
}

}  // namespace

bool Model::translate(const Dispatch& d, uint64_t va, unsigned size, bool store,
                      uint64_t* pa, uint8_t* cause) const {
  uint8_t page_cause = store ? 15 : 13;
  uint8_t access_cause = store ? 7 : 5;

  // Check alignment before anything else
  if (va % size) {
    *cause = store ? 6 : 4;
    return false;
  }

  // Pass untranslated addresses below the physical limit
  if (!d.xlate) {
    if (va >> 40) {
      *cause = access_cause;
      return false;
    }
    *pa = va;
    return true;
  }

  // Require bits 63 to 38 to match, as Sv39 does. A VA with only bit 38 set
  // therefore faults here rather than at the walker.
  uint64_t upper = va >> 38;
  if (upper != 0 && upper != (~0ull >> 38)) {
    *cause = page_cause;
    return false;
  }

  // Check the leaf the walker returns
  WalkResult leaf = pt_.walk((va >> 12) & ((1ull << 27) - 1));
  if (leaf.page_fault) {
    *cause = page_cause;
    return false;
  }
  if (leaf.access_fault) {
    *cause = access_cause;
    return false;
  }
  // Treat translated M-mode accesses like S-mode ones
  bool user = d.priv == 0;
  bool permitted = leaf.a && (store ? leaf.w && leaf.d : leaf.r || (d.mxr && leaf.x));
  if (leaf.u && !user && !d.sum) permitted = false;
  if (!leaf.u && user) permitted = false;
  if (!permitted) {
    *cause = page_cause;
    return false;
  }

  // Join page base and offset
  unsigned offset_bits = leaf.size == PAGE_1G ? 30 : leaf.size == PAGE_2M ? 21 : 12;
  uint64_t offset_mask = (1ull << offset_bits) - 1;
  *pa = ((leaf.ppn << 12) & ~offset_mask & ((1ull << 40) - 1)) | (va & offset_mask);
  return true;
}

Outcome Model::execute_load(const Dispatch& d) {
  uint32_t insn = d.insn;
  unsigned vd = rd_field(insn), lumop = rs2_field(insn), width = funct3(insn);
  bool vm = vm_bit(insn);
  unsigned element_size = element_bytes(width);
  VType t = decode_vtype(vtype_);

  // Decode the addressing mode
  Mode mode;
  if (lumop == kUnitStride) mode = Mode::Unit;
  else if (lumop == kFaultFirst) mode = Mode::FaultFirst;
  else if (lumop == kWholeReg) mode = Mode::Whole;
  else if (lumop == kMaskLs) mode = Mode::Mask;
  else return illegal(insn, "reserved");

  // Check the encoding and find evl
  if (mew_bit(insn)) return illegal(insn, "reserved");
  uint64_t evl;
  switch (mode) {
    case Mode::Whole: {
      unsigned regs = whole_regs(nf_field(insn));
      if (!vm || !regs) return illegal(insn, "reserved");
      if (vd % regs) return illegal(insn, "alignment");
      evl = regs * kVlenBytes / element_size;
      break;
    }
    case Mode::Mask:
      if (!vm || width != 0) return illegal(insn, "reserved");
      if (t.vill) return illegal(insn, "vill");
      evl = (vl_ + 7) / 8;
      break;
    default: {
      if (t.vill) return illegal(insn, "vill");
      int emul = t.lmul_log2 + __builtin_ctz(element_size * 8) - __builtin_ctz(t.sew);
      if (emul < -3 || emul > 3) return illegal(insn, "EMUL out of range");
      if (!aligned(vd, emul)) return illegal(insn, "alignment");
      if (!vm && vd == 0) return illegal(insn, "v0 destination");
      evl = vl_;
      break;
    }
  }

  if (vstart_ >= evl) return finish_empty();

  Outcome out;
  bool enabled[sizeof(vrf_)] = {};
  uint64_t first = vstart_;
  uint64_t end = evl;
  for (uint64_t i = first; i < evl; ++i) {
    if (!vm && !get_bit(vrf_, 0, i)) continue;

    // Translate and check the element
    uint64_t va = d.rs1 + i * element_size;
    uint64_t pa = 0;
    uint8_t cause = 0;
    if (!translate(d, va, element_size, false, &pa, &cause)) {
      // Trim vl rather than trap past element 0
      end = i;
      if (mode == Mode::FaultFirst && i != 0) {
        vl_ = i;
        break;
      }
      out.rsp.kind = RSP_TRAP;
      out.rsp.cause = cause;
      out.rsp.tval = va;
      out.rsp.vstart = uint8_t(i);
      break;
    }

    // Read the element bytes
    for (unsigned k = 0; k < element_size; ++k) {
      uint8_t value = mem_.read(pa + k);
      out.accesses.push_back({pa + k, false, value});
      unsigned byte = unsigned(vd * kVlenBytes + i * element_size + k);
      vrf_[byte] = value;
      vrf_known_[byte] = 0xff;
      enabled[byte] = true;
    }
  }

  // Keep the whole original body: EGs past a fault or trim are still written,
  // with every byte enable low.
  vstart_ = out.rsp.kind == RSP_TRAP ? end : 0;
  collect_writes(out, vd, element_size * 8, first, evl, enabled);
  return out;
}

Outcome Model::execute_store(const Dispatch& d) {
  uint32_t insn = d.insn;
  unsigned vs3 = rd_field(insn), sumop = rs2_field(insn), width = funct3(insn);
  bool vm = vm_bit(insn);
  unsigned element_size = element_bytes(width);
  VType t = decode_vtype(vtype_);

  // Decode the addressing mode and check it
  if (mew_bit(insn)) return illegal(insn, "reserved");
  uint64_t evl;
  if (sumop == kWholeReg) {
    unsigned regs = whole_regs(nf_field(insn));
    if (!vm || !regs || width != 0) return illegal(insn, "reserved");
    if (vs3 % regs) return illegal(insn, "alignment");
    evl = regs * kVlenBytes;
  } else if (sumop == kMaskLs) {
    if (!vm || width != 0) return illegal(insn, "reserved");
    if (t.vill) return illegal(insn, "vill");
    evl = (vl_ + 7) / 8;
  } else if (sumop == kUnitStride) {
    if (t.vill) return illegal(insn, "vill");
    int emul = t.lmul_log2 + __builtin_ctz(element_size * 8) - __builtin_ctz(t.sew);
    if (emul < -3 || emul > 3) return illegal(insn, "EMUL out of range");
    if (!aligned(vs3, emul)) return illegal(insn, "alignment");
    evl = vl_;
  } else {
    return illegal(insn, "reserved");
  }

  if (vstart_ >= evl) return finish_empty();

  Outcome out;
  for (uint64_t i = vstart_; i < evl; ++i) {
    if (!vm && !get_bit(vrf_, 0, i)) continue;

    // Stop at the first faulting element
    uint64_t va = d.rs1 + i * element_size;
    uint64_t pa = 0;
    uint8_t cause = 0;
    if (!translate(d, va, element_size, true, &pa, &cause)) {
      out.rsp.kind = RSP_TRAP;
      out.rsp.cause = cause;
      out.rsp.tval = va;
      out.rsp.vstart = uint8_t(i);
      vstart_ = i;
      return out;
    }

    // Write the element bytes
    for (unsigned k = 0; k < element_size; ++k) {
      uint8_t value = vrf_[vs3 * kVlenBytes + i * element_size + k];
      mem_.write(pa + k, value);
      out.accesses.push_back({pa + k, true, value});
    }
  }

  vstart_ = 0;
  return out;
}

}  // namespace kdy
