// Vector loads and stores
#include <vector>

#include "kdy_model.h"
#include "kdy_model_util.h"

namespace kdy {

namespace {

enum class Mode { Unit, FaultFirst, Whole, Mask, Strided, Indexed };

constexpr unsigned kUnitStride = 0x00;
constexpr unsigned kWholeReg = 0x08;
constexpr unsigned kMaskLs = 0x0b;
constexpr unsigned kFaultFirst = 0x10;

constexpr unsigned kMopUnit = 0;
constexpr unsigned kMopIndexedUnordered = 1;
constexpr unsigned kMopStrided = 2;
constexpr unsigned kMopIndexedOrdered = 3;

unsigned element_bytes(unsigned width) {
  return width == 0 ? 1 : 1u << (width - 4);
}

unsigned whole_regs(unsigned nf) {
  unsigned regs = nf + 1;
  return (regs == 1 || regs == 2 || regs == 4 || regs == 8) ? regs : 0;
}

unsigned log2_of(unsigned value) { return unsigned(__builtin_ctz(value)); }

constexpr uint64_t kLineBytes = 64;
constexpr uint64_t kPageBytes = 4096;

// How active segments of one access merge into line requests
enum class Merge { Line, Pitch, Descending, Indexed, Never };

struct RunStart {
  uint64_t element = 0;
  uint64_t va = 0;
  uint64_t row = 0;
};

bool joins(Merge merge, bool row_limit, const RunStart& first, uint64_t element, uint64_t va,
           uint64_t row, uint64_t segment_bytes) {
  if (row_limit && row != first.row) return false;
  switch (merge) {
    case Merge::Pitch: return true;
    case Merge::Descending: return va / kEgBytes == first.va / kEgBytes;
    case Merge::Indexed: return va - first.va == segment_bytes * (element - first.element);
    default: return false;
  }
}

// Number the line requests of an access in issue order. The accesses hold
// whole segments in element order, fields in order.
void assign_requests(std::vector<MemAccess>& accesses, Merge merge, bool row_limit,
                     unsigned fields, unsigned data_bytes) {
  if (accesses.empty()) return;

  // Give a plain unit-stride access one request per line
  if (merge == Merge::Line) {
    uint32_t request = 0;
    uint64_t line = accesses.front().va / kLineBytes;
    for (MemAccess& access : accesses) {
      if (access.va / kLineBytes != line) ++request;
      line = access.va / kLineBytes;
      access.request = access.request_alone = request;
    }
    return;
  }

  uint64_t segment_bytes = uint64_t(fields) * data_bytes;
  uint64_t row_segments = kEgBytes / data_bytes;
  RunStart run, alone;
  bool alone_open = false;
  uint64_t run_count = 0;
  uint64_t last_run = 0, last_line = 0;
  uint32_t request = 0, request_alone = 0;
  bool first_segment = true;

  for (size_t start = 0; start + segment_bytes <= accesses.size(); start += segment_bytes) {
    uint64_t element = accesses[start].element;
    uint64_t va = accesses[start].va;
    uint64_t row = element / row_segments;
    uint64_t first_line = va / kLineBytes;
    bool crosses = (va + segment_bytes - 1) / kLineBytes != first_line;

    // Extend the run or start another
    if (first_segment || !joins(merge, row_limit, run, element, va, row, segment_bytes)) {
      run = {element, va, row};
      ++run_count;
    }

    // Split the run at each line
    for (size_t byte = start; byte < start + segment_bytes; ++byte) {
      uint64_t line = accesses[byte].va / kLineBytes;
      if (!first_segment && (run_count != last_run || line != last_line)) ++request;
      first_segment = false;
      last_run = run_count;
      last_line = line;
      accesses[byte].request = request;
    }

    // Keep a segment that crosses a line out of every merge
    bool merged = alone_open && !crosses && first_line == alone.va / kLineBytes &&
                  joins(merge, row_limit, alone, element, va, row, segment_bytes);
    if (start > 0 && !merged) ++request_alone;
    if (!merged) alone = {element, va, row};
    alone_open = !crosses;
    for (size_t byte = start; byte < start + segment_bytes; ++byte) {
      if (crosses && byte > start && accesses[byte].va / kLineBytes != accesses[byte - 1].va / kLineBytes)
        ++request_alone;
      accesses[byte].request_alone = request_alone;
    }
  }
}

}  // namespace

// Decoded shape of one memory instruction
struct AccessShape {
  Mode mode = Mode::Unit;
  unsigned reg = 0;            // vd or vs3
  unsigned fields = 1;         // nf + 1 for segments, 1 otherwise
  unsigned data_bytes = 1;     // bytes of one data element
  unsigned field_regs = 1;     // registers of one field's group
  unsigned index_reg = 0;
  unsigned index_bytes = 0;
  uint64_t evl = 0;
  bool masked = false;
};

bool translate(const PageTable& table, const Dispatch& d, uint64_t va, bool store, uint64_t* pa,
               uint8_t* cause) {
  uint8_t page_cause = store ? 15 : 13;
  uint8_t access_cause = store ? 7 : 5;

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
  WalkResult leaf = table.walk((va >> 12) & ((1ull << 27) - 1));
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

bool Model::translate(const Dispatch& d, uint64_t va, bool store, uint64_t* pa,
                      uint8_t* cause) const {
  return kdy::translate(pt_, d, va, store, pa, cause);
}

bool Model::decode_access(uint32_t insn, bool store, AccessShape& a, Outcome& trap) {
  unsigned mop = mop_field(insn), mode_field = rs2_field(insn), width = funct3(insn);
  unsigned nf = nf_field(insn);
  VType t = decode_vtype(vtype_);
  a.reg = rd_field(insn);
  a.masked = !vm_bit(insn);
  a.data_bytes = element_bytes(width);

  // Pick the addressing mode
  if (mew_bit(insn)) return trap = illegal(insn, "reserved"), false;
  if (mop == kMopStrided) {
    a.mode = Mode::Strided;
  } else if (mop == kMopIndexedUnordered || mop == kMopIndexedOrdered) {
    a.mode = Mode::Indexed;
  } else if (mode_field == kUnitStride) {
    a.mode = Mode::Unit;
  } else if (mode_field == kFaultFirst && !store) {
    a.mode = Mode::FaultFirst;
  } else if (mode_field == kWholeReg) {
    a.mode = Mode::Whole;
  } else if (mode_field == kMaskLs) {
    a.mode = Mode::Mask;
  } else {
    return trap = illegal(insn, "reserved"), false;
  }

  // Whole-register accesses need no vtype
  if (a.mode == Mode::Whole) {
    unsigned regs = whole_regs(nf);
    if (a.masked || !regs || (store && width != 0)) return trap = illegal(insn, "reserved"), false;
    if (a.reg % regs) return trap = illegal(insn, "alignment"), false;
    if (store) a.data_bytes = 1;
    a.evl = regs * kVlenBytes / a.data_bytes;
    return true;
  }
  if (a.mode == Mode::Mask) {
    if (a.masked || width != 0 || nf != 0) return trap = illegal(insn, "reserved"), false;
    if (t.vill) return trap = illegal(insn, "vill"), false;
    a.evl = (vl_ + 7) / 8;
    return true;
  }
  if (t.vill) return trap = illegal(insn, "vill"), false;

  // Work out the data and index groups. Indexed accesses take SEW data and
  // an index EEW from the width field.
  a.fields = nf + 1;
  int data_emul;
  if (a.mode == Mode::Indexed) {
    a.index_bytes = a.data_bytes;
    a.index_reg = mode_field;
    a.data_bytes = t.sew / 8;
    data_emul = t.lmul_log2;
    int index_emul = t.lmul_log2 + int(log2_of(a.index_bytes * 8)) - int(log2_of(t.sew));
    if (index_emul < -3 || index_emul > 3) return trap = illegal(insn, "EMUL out of range"), false;
    if (!aligned(a.index_reg, index_emul)) return trap = illegal(insn, "alignment"), false;
  } else {
    data_emul = t.lmul_log2 + int(log2_of(a.data_bytes * 8)) - int(log2_of(t.sew));
    if (data_emul < -3 || data_emul > 3) return trap = illegal(insn, "EMUL out of range"), false;
  }
  a.field_regs = group_regs(data_emul);
  if (a.fields * a.field_regs > 8) return trap = illegal(insn, "EMUL out of range"), false;
  if (!aligned(a.reg, data_emul)) return trap = illegal(insn, "alignment"), false;
  if (a.reg + a.fields * a.field_regs > kRegCount) return trap = illegal(insn, "register range"), false;
  if (!store && a.masked && a.reg == 0) return trap = illegal(insn, "v0 destination"), false;

  // Keep an indexed load destination off its index group (RVV 1.0 section 5.2)
  if (!store && a.mode == Mode::Indexed) {
    int index_emul = t.lmul_log2 + int(log2_of(a.index_bytes * 8)) - int(log2_of(t.sew));
    unsigned index_regs = group_regs(index_emul);
    unsigned dest_regs = a.fields * a.field_regs;
    if (overlap(a.reg, dest_regs, a.index_reg, index_regs)) {
      bool allowed;
      if (a.fields > 1)
        allowed = false;
      else if (a.data_bytes == a.index_bytes)
        allowed = true;
      else if (a.data_bytes < a.index_bytes)
        allowed = a.reg == a.index_reg;
      else
        allowed = index_emul >= 0 && a.index_reg + index_regs == a.reg + dest_regs;
      if (!allowed) return trap = illegal(insn, "overlap"), false;
    }
  }
  a.evl = vl_;
  return true;
}

Outcome Model::execute_memory(const Dispatch& d, bool store) {
  uint32_t insn = d.insn;
  AccessShape a;
  Outcome decode_trap;
  if (!decode_access(insn, store, a, decode_trap)) return decode_trap;
  if (vstart_ >= a.evl) return finish_empty();

  // Read every index before any destination byte changes
  std::vector<uint64_t> offsets(a.evl, 0);
  if (a.mode == Mode::Indexed)
    for (uint64_t i = vstart_; i < a.evl; ++i)
      offsets[i] = get_elem(vrf_, a.index_reg, i, a.index_bytes);

  Outcome out;
  bool enabled[sizeof(vrf_)] = {};
  uint64_t first = vstart_;
  uint64_t fault_at = a.evl;
  int64_t stride = int64_t(d.rs2);
  uint64_t segment_bytes = uint64_t(a.fields) * a.data_bytes;

  for (uint64_t i = first; i < a.evl; ++i) {
    if (a.masked && !get_bit(vrf_, 0, i)) continue;

    // Find the segment's first byte
    uint64_t base;
    switch (a.mode) {
      case Mode::Strided: base = d.rs1 + uint64_t(int64_t(i) * stride); break;
      case Mode::Indexed: base = d.rs1 + offsets[i]; break;
      default: base = d.rs1 + i * segment_bytes; break;
    }

    // Check the segment's first page, then the next page when it crosses.
    // The subtraction wraps correctly for a segment at the top of the
    // address space.
    uint64_t first_page_bytes = ((base | (kPageBytes - 1)) + 1) - base;
    bool crosses = first_page_bytes < segment_bytes;
    uint64_t pa_first = 0, pa_second = 0;
    uint8_t cause = 0;
    uint64_t fault_va = base;
    bool checked = translate(d, base, store, &pa_first, &cause);
    if (checked && crosses) {
      fault_va = base + first_page_bytes;
      checked = translate(d, fault_va, store, &pa_second, &cause);
    }
    if (!checked) {
      fault_at = i;
      if (a.mode == Mode::FaultFirst && i != 0) {
        vl_ = i;
        break;
      }
      out.rsp.kind = RSP_TRAP;
      out.rsp.cause = cause;
      out.rsp.tval = fault_va;
      out.rsp.vstart = uint8_t(i);
      break;
    }

    // Perform the fields in order, each at ascending addresses
    for (unsigned f = 0; f < a.fields; ++f) {
      unsigned field_reg = a.reg + f * a.field_regs;
      for (unsigned k = 0; k < a.data_bytes; ++k) {
        uint64_t offset = uint64_t(f) * a.data_bytes + k;
        unsigned byte = unsigned(field_reg * kVlenBytes + i * a.data_bytes + k);
        MemAccess access;
        access.pa = offset < first_page_bytes ? pa_first + offset
                                              : pa_second + (offset - first_page_bytes);
        access.write = store;
        access.element = i;
        access.field = f;
        access.field_bytes = a.data_bytes;
        access.offset = k;
        access.va = base + offset;
        if (store) {
          access.value = vrf_[byte];
          mem_.write(access.pa, access.value);
        } else {
          access.value = mem_.read(access.pa);
          vrf_[byte] = access.value;
          vrf_known_[byte] = 0xff;
          enabled[byte] = true;
        }
        out.accesses.push_back(access);
      }
    }
  }

  vstart_ = out.rsp.kind == RSP_TRAP ? fault_at : 0;

  // Pick the merge rule of the coalescing table
  // Rows bound every merge except the linear ones (a stride of EEW, or
  // indices stepping by EEW, with nf = 1)
  Merge merge = Merge::Never;
  bool row_limit = a.fields > 1;
  if (a.mode == Mode::Indexed) {
    merge = Merge::Indexed;
  } else if (a.mode == Mode::Strided) {
    int64_t step = rs2_field(insn) ? stride : 0;
    int64_t size = int64_t(a.data_bytes);
    int64_t pitch = step > 0 && step % size == 0 ? step / size : 0;
    if (pitch >= int64_t(a.fields) && pitch <= 8) {
      merge = Merge::Pitch;
      row_limit = pitch > 1;
    } else if (a.fields == 1 && step == -size && d.rs1 % a.data_bytes == 0) {
      merge = Merge::Descending;
      row_limit = true;
    }
  } else {
    merge = a.fields > 1 ? Merge::Pitch : Merge::Line;
  }
  assign_requests(out.accesses, merge, row_limit, a.fields, a.data_bytes);
  if (store) return out;

  // Train the prefetcher with a unit-stride load that cleared translation.
  // The footprint counts from the base up to the trimmed vl.
  bool unit_stride = a.mode != Mode::Strided && a.mode != Mode::Indexed;
  if (unit_stride && out.rsp.kind != RSP_TRAP && kdypf_enabled(kdypf_)) {
    uint64_t evl = fault_at < a.evl ? fault_at : a.evl;
    out.trains = true;
    out.training = prefetcher_.train(d, evl * segment_bytes, kdypf_distance(kdypf_));
  }

  // Keep every field's original body: EGs past a fault or trim are still
  // written, with every byte enable low.
  for (unsigned f = 0; f < a.fields; ++f)
    collect_writes(out, a.reg + f * a.field_regs, a.data_bytes * 8, first, a.evl, enabled);
  return out;
}

}  // namespace kdy
