// Keady-VPU reference model core
#include "kdy_model.h"

#include <algorithm>
#include <cstring>

#include "kdy_model_util.h"

namespace kdy {

namespace {

// Vector encodings whose pipe is not built yet. Each row traps as illegal
// until its class gets an execute path ahead of this table.
struct PendingClass {
  const char* name;
  bool (*match)(uint32_t insn);
};

bool is_opv(uint32_t insn, unsigned category_set) {
  return opcode(insn) == kOpVector && ((category_set >> funct3(insn)) & 1);
}

constexpr unsigned kOpi = (1u << 0) | (1u << 3) | (1u << 4);

constexpr uint32_t kOpVectorCrypto = 0x77;

bool vector_width(unsigned width) { return width == 0 || width >= 5; }

bool is_vmem(uint32_t insn) {
  return (opcode(insn) == kOpLoadFp || opcode(insn) == kOpStoreFp) &&
         vector_width(funct3(insn));
}

const PendingClass kPending[] = {
    {"floating point",
     [](uint32_t i) { return is_opv(i, (1u << 1) | (1u << 5)); }},
    {"multiply, divide, mask, reduction and permute",
     [](uint32_t i) { return is_opv(i, (1u << 2) | (1u << 6)); }},
    {"gather and slide",
     [](uint32_t i) {
       return is_opv(i, kOpi) && funct6(i) >= 0x0c && funct6(i) <= 0x0f;
     }},
    {"fixed point, narrowing and whole-register move",
     [](uint32_t i) {
       return is_opv(i, kOpi) && funct6(i) >= 0x20 && funct6(i) <= 0x2f;
     }},
    {"widening integer reduction",
     [](uint32_t i) {
       return is_opv(i, 1u << 0) && (funct6(i) == 0x30 || funct6(i) == 0x31);
     }},
};

}  // namespace

const char* pending_class(uint32_t insn) {
  for (const PendingClass& row : kPending)
    if (row.match(insn)) return row.name;
  return "reserved";
}

Model::Model(Memory& mem, const PageTable& pt) : mem_(mem), pt_(pt) { reset(); }

void Model::reset() {
  trap_pending_ = false;
  vtype_ = kVill;
  vl_ = 0;
  vstart_ = 0;
  vxrm_ = 0;
  vxsat_ = 0;
  kdypf_ = kKdypfReset;
  prefetcher_.flush();
  std::memset(vrf_known_, 0, sizeof(vrf_known_));
  illegal_reason_.clear();
}

void Model::kill() { trap_pending_ = false; }

void Model::set_vreg(unsigned r, const uint8_t* data) {
  std::memcpy(&vrf_[r * kVlenBytes], data, kVlenBytes);
  std::memset(&vrf_known_[r * kVlenBytes], 0xff, kVlenBytes);
}

Outcome Model::dispatch(const Dispatch& d) {
  if (trap_pending_) {
    Outcome out;
    out.flushed = true;
    return out;
  }
  Outcome out = execute(d);
  if (out.rsp.kind == RSP_TRAP) trap_pending_ = true;
  return out;
}

Outcome Model::execute(const Dispatch& d) {
  uint32_t insn = d.insn;

  // Refuse a register read at two EEWs ahead of every other check
  if (reads_two_eews(insn, vtype_)) return illegal(insn, "register read at two EEWs");

  // Route implemented classes
  switch (opcode(insn)) {
    case kOpVector:
      if (funct3(insn) == 7) return execute_vset(d);
      if (bitmanip_class(insn)) return execute_bitmanip(d);
      if (arith_class(insn)) return execute_arith(d);
      if (funct3(insn) == 2 && funct6(insn) == 0x12 && rs1_field(insn) >= 2 &&
          rs1_field(insn) <= 7)
        return execute_extend(d);
      if ((kOpi >> funct3(insn)) & 1) return execute_integer(d);
      if (funct3(insn) == 1 || funct3(insn) == 5) return execute_fp(d);
      break;
    case kOpLoadFp:
    case kOpStoreFp:
      if (is_vmem(insn)) return execute_memory(d, opcode(insn) == kOpStoreFp);
      break;
    case kOpVectorCrypto:
      return execute_aes(d);
    case kOpSystem:
      return execute_system(d);
    default:
      break;
  }

  return illegal(insn, pending_class(insn));
}

Outcome Model::illegal(uint32_t insn, const char* reason) {
  Outcome out;
  out.rsp.kind = RSP_TRAP;
  out.rsp.cause = 2;
  out.rsp.tval = insn;
  out.rsp.vstart = uint8_t(vstart_);
  illegal_reason_ = reason;
  return out;
}

Outcome Model::finish_empty() {
  vstart_ = 0;
  return Outcome();
}

Outcome Model::execute_vset(const Dispatch& d) {
  uint32_t insn = d.insn;
  unsigned rd = rd_field(insn);
  unsigned rs1 = rs1_field(insn);
  uint64_t requested;
  bool immediate_avl = false;

  // Pick the form
  if (field(insn, 31, 1) == 0) {
    requested = field(insn, 20, 11);
  } else if (field(insn, 30, 2) == 3) {
    requested = field(insn, 20, 10);
    immediate_avl = true;
  } else if (field(insn, 25, 7) == 0x40) {
    requested = d.rs2;
  } else {
    return illegal(insn, "reserved");
  }

  // Apply vtype and vl
  if (vtype_illegal(requested)) {
    vtype_ = kVill;
    vl_ = 0;
  } else {
    uint64_t old_vl = vl_;
    vtype_ = requested;
    uint64_t vlmax = decode_vtype(vtype_).vlmax;
    if (immediate_avl)
      vl_ = std::min<uint64_t>(rs1, vlmax);
    else if (rs1 != 0)
      vl_ = std::min<uint64_t>(d.rs1, vlmax);
    else if (rd != 0)
      vl_ = vlmax;
    else
      vl_ = std::min(old_vl, vlmax);
  }
  vstart_ = 0;

  Outcome out;
  out.rsp.kind = RSP_SCALAR;
  out.rsp.scalar = vl_;
  return out;
}

Outcome Model::execute_system(const Dispatch& d) {
  uint32_t insn = d.insn;
  unsigned category = funct3(insn);

  // Handle sfence.vma, which also flushes the prefetcher
  if ((insn & 0xfe007fff) == 0x12000073) {
    prefetcher_.flush();
    Outcome out;
    out.prefetch_flush = true;
    return out;
  }
  if (category == 0 || category == 4) return illegal(insn, "reserved");

  // Read the old value
  unsigned csr = field(insn, 20, 12);
  uint64_t old_value;
  bool read_only = false;
  switch (csr) {
    case 0x008: old_value = vstart_; break;
    case 0x009: old_value = vxsat_; break;
    case 0x00a: old_value = vxrm_; break;
    case 0x00f: old_value = (vxrm_ << 1) | vxsat_; break;
    case 0xc20: old_value = vl_; read_only = true; break;
    case 0xc21: old_value = vtype_; read_only = true; break;
    case 0xc22: old_value = kVlenBytes; read_only = true; break;
    case kCsrKdypf: old_value = kdypf_; break;
    default: return illegal(insn, "not a vector CSR");
  }

  // Work out whether it writes
  unsigned op = category & 3;
  uint64_t source = category & 4 ? rs1_field(insn) : d.rs1;
  bool writes = op == 1 || rs1_field(insn) != 0;
  if (writes && read_only) return illegal(insn, "write to a read-only CSR");

  // Apply the write with the CSR's own field widths
  if (writes) {
    uint64_t value = op == 1 ? source
                     : op == 2 ? old_value | source
                               : old_value & ~source;
    switch (csr) {
      case 0x008: vstart_ = value & 0xff; break;
      case 0x009: vxsat_ = value & 1; break;
      case 0x00a: vxrm_ = value & 3; break;
      case 0x00f:
        vxsat_ = value & 1;
        vxrm_ = (value >> 1) & 3;
        break;
      case kCsrKdypf:
        kdypf_ = kdypf_legalize(value);
        prefetcher_.flush();
        break;
    }
  }

  Outcome out;
  out.prefetch_flush = writes && csr == kCsrKdypf;
  out.rsp.kind = RSP_SCALAR;
  out.rsp.scalar = old_value;
  return out;
}

void Model::collect_writes(Outcome& out, unsigned vd, unsigned elem_bits,
                           uint64_t first, uint64_t end,
                           const bool* enabled) const {
  if (end <= first) return;
  uint64_t first_byte = first * elem_bits / 8;
  uint64_t last_byte = (end * elem_bits - 1) / 8;
  unsigned first_eg = vd * 2 + unsigned(first_byte / kEgBytes);
  unsigned last_eg = vd * 2 + unsigned(last_byte / kEgBytes);

  for (unsigned eg = first_eg; eg <= last_eg; ++eg) {
    EgWrite write;
    write.eg = eg;
    for (unsigned k = 0; k < kEgBytes; ++k) {
      unsigned byte = eg * kEgBytes + k;
      write.data[k] = vrf_[byte];
      write.known[k] = vrf_known_[byte];
      if (enabled[byte]) write.be |= uint16_t(1u << k);
    }
    out.writes.push_back(write);
  }
}

}  // namespace kdy
