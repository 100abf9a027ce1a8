// Test programs and generator
#include "tb_program.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <string>

namespace tb {

namespace enc {

uint32_t vtype(unsigned sew_code, unsigned lmul_code, bool ta, bool ma) {
  return (ma ? 0x80u : 0u) | (ta ? 0x40u : 0u) | ((sew_code & 7) << 3) | (lmul_code & 7);
}

uint32_t op(unsigned funct6, bool masked, unsigned vs2, unsigned vs1, unsigned funct3, unsigned vd) {
  return (funct6 & 0x3F) << 26 | (masked ? 0u : 1u) << 25 | (vs2 & 31) << 20 | (vs1 & 31) << 15 |
         (funct3 & 7) << 12 | (vd & 31) << 7 | 0x57;
}

uint32_t vsetvli(unsigned rd, unsigned rs1, uint32_t zimm11) {
  return (zimm11 & 0x7FF) << 20 | (rs1 & 31) << 15 | 7u << 12 | (rd & 31) << 7 | 0x57;
}

uint32_t vsetivli(unsigned rd, unsigned uimm5, uint32_t zimm10) {
  return 3u << 30 | (zimm10 & 0x3FF) << 20 | (uimm5 & 31) << 15 | 7u << 12 | (rd & 31) << 7 | 0x57;
}

uint32_t vsetvl(unsigned rd, unsigned rs1, unsigned rs2) {
  return 1u << 31 | (rs2 & 31) << 20 | (rs1 & 31) << 15 | 7u << 12 | (rd & 31) << 7 | 0x57;
}

uint32_t width_code(unsigned eew) {
  switch (eew) {
    case 8: return 0;
    case 16: return 5;
    case 32: return 6;
    default: return 7;
  }
}

uint32_t load(unsigned nf, bool mew, unsigned lumop, bool masked, unsigned rs1, unsigned width, unsigned vd) {
  return (nf & 7) << 29 | (mew ? 1u : 0u) << 28 | (masked ? 0u : 1u) << 25 | (lumop & 31) << 20 |
         (rs1 & 31) << 15 | (width & 7) << 12 | (vd & 31) << 7 | 0x07;
}

uint32_t store(unsigned nf, bool mew, unsigned sumop, bool masked, unsigned rs1, unsigned width, unsigned vs3) {
  return (nf & 7) << 29 | (mew ? 1u : 0u) << 28 | (masked ? 0u : 1u) << 25 | (sumop & 31) << 20 |
         (rs1 & 31) << 15 | (width & 7) << 12 | (vs3 & 31) << 7 | 0x27;
}

uint32_t csr(unsigned number, unsigned funct3, unsigned rs1, unsigned rd) {
  return (number & 0xFFF) << 20 | (rs1 & 31) << 15 | (funct3 & 7) << 12 | (rd & 31) << 7 | 0x73;
}

uint32_t sfence_vma(unsigned rs1, unsigned rs2) {
  return 0x09u << 25 | (rs2 & 31) << 20 | (rs1 & 31) << 15 | 0x73;
}

uint32_t access(bool store, unsigned nf, unsigned mop, unsigned mode, bool masked, unsigned width, unsigned reg) {
  uint32_t insn = store ? enc::store(nf, false, mode, masked, 12, width, reg)
                        : enc::load(nf, false, mode, masked, 12, width, reg);
  return insn | (mop & 3) << 26;
}

}  // namespace enc

bool is_vector_memory(uint32_t insn) {
  unsigned opcode = insn & 0x7F;
  unsigned width = (insn >> 12) & 7;
  return (opcode == 0x07 || opcode == 0x27) && (width == 0 || width >= 5);
}

bool is_indexed(uint32_t insn) {
  return is_vector_memory(insn) && ((insn >> 26) & 1);
}

// Strided, indexed and segment accesses, whose fields move one transfer each in element order
bool is_element_access(uint32_t insn) {
  unsigned mop = (insn >> 26) & 3;
  unsigned nf = insn >> 29;
  unsigned lumop = (insn >> 20) & 31;
  return is_vector_memory(insn) && (mop != 0 || (nf != 0 && lumop != 0x08));
}

// Strided access of one field whose stride is minus its EEW
bool descending_stride(uint32_t insn, uint64_t stride) {
  unsigned width = (insn >> 12) & 7;
  int64_t bytes = width == 0 ? 1 : 1 << (width - 4);
  bool strided = is_vector_memory(insn) && ((insn >> 26) & 3) == 2;
  return strided && (insn >> 29) == 0 && ((insn >> 20) & 31) != 0 && static_cast<int64_t>(stride) == -bytes;
}

// Data bytes of one field: the width field, or SEW for indexed accesses
unsigned element_bytes(uint32_t insn, uint64_t vtype) {
  unsigned width = (insn >> 12) & 7;
  if (is_indexed(insn)) return 1u << ((vtype >> 3) & 3);
  return width == 0 ? 1 : 1u << (width - 4);
}

std::vector<FieldSpan> field_spans(const std::vector<kdy::MemAccess>& accesses) {
  std::map<std::pair<uint64_t, unsigned>, FieldSpan> spans;
  for (const kdy::MemAccess& access : accesses) {
    auto entry = spans.emplace(std::make_pair(access.element, access.field), FieldSpan{&access, &access});
    FieldSpan& span = entry.first->second;
    if (access.va < span.low->va) span.low = &access;
    if (access.va > span.high->va) span.high = &access;
  }
  std::vector<FieldSpan> result;
  for (const auto& entry : spans) result.push_back(entry.second);
  return result;
}

namespace {

const unsigned int_funct6[INT_OP_COUNT] = {
    0x00, 0x02, 0x03, 0x09, 0x0A, 0x0B, 0x25, 0x28, 0x29, 0x04, 0x05, 0x06, 0x07,
    0x17, 0x17, 0x10, 0x12, 0x11, 0x13, 0x18, 0x19, 0x1A, 0x1B, 0x1C, 0x1D, 0x1E, 0x1F};

constexpr uint64_t LINE_BYTES = 64;
constexpr uint64_t CHAIN_LIMIT = 4;
constexpr unsigned WRAP_ROUNDS = 3;
constexpr unsigned STORE_TABLE_ENTRIES = 16;
constexpr unsigned WRAP_STORES = 40;
static_assert(WRAP_STORES > 2 * STORE_TABLE_ENTRIES, "every store-table entry must be reused");
constexpr uint64_t WRAP_VA = 0x00200000ull;
constexpr uint64_t WRAP_PA = 0x80A00000ull;
constexpr uint64_t STALL_BASE = PLAIN_BASE + 0x80000ull;
constexpr uint64_t STALL_SPAN = 0x400;
constexpr uint64_t STALL_COPY_BASE = PLAIN_BASE + 0xA0000ull;
constexpr unsigned STALL_TRIALS_PER_KIND = 24;
constexpr uint64_t LOOP_ELEMENTS = 256;
constexpr uint64_t LOOP_VLMAX = 64;
constexpr unsigned LOOP_COUNT_CYCLES = 1;
constexpr unsigned LOOP_ADDRESS_CYCLES = 3;
constexpr uint64_t LOOP_LIMIT = 240;
constexpr uint64_t LOOP_A_BASE = PLAIN_BASE + 0x50000ull;
constexpr uint64_t LOOP_B_BASE = PLAIN_BASE + 0x51000ull;
constexpr uint64_t LOOP_C_BASE = PLAIN_BASE + 0x52000ull;

}  // namespace

unsigned sew_code_of(unsigned sew) {
  return sew == 8 ? 0 : sew == 16 ? 1 : sew == 32 ? 2 : 3;
}

Context translated_context() {
  Context context;
  context.priv = 1;
  context.xlate = true;
  context.asid = 1;
  return context;
}

void apply_mapping(kdy::PageTable& table, const Mapping& mapping) {
  switch (mapping.kind) {
    case Mapping::MAP:
      table.map(mapping.va, mapping.pa, mapping.size, mapping.r, mapping.w, mapping.x, mapping.u, mapping.a,
                mapping.d);
      break;
    case Mapping::PAGE_FAULT:
      table.map_fault(mapping.va, mapping.size, false);
      break;
    case Mapping::ACCESS_FAULT:
      table.map_fault(mapping.va, mapping.size, true);
      break;
    case Mapping::UNMAP:
      table.unmap(mapping.va);
      break;
  }
}

// Builder

Step& Builder::emit(uint32_t insn, uint64_t rs1, uint64_t rs2) {
  if (avoid_two_eews) insn = with_one_eew(insn, vtype_);
  vtype_ = vtype_after(insn, rs2, vtype_);
  Step step;
  step.dispatch.insn = insn;
  step.dispatch.rs1 = rs1;
  step.dispatch.rs2 = rs2;
  step.dispatch.priv = context.priv;
  step.dispatch.xlate = context.xlate;
  step.dispatch.asid = context.asid;
  step.dispatch.sum = context.sum;
  step.dispatch.mxr = context.mxr;
  step.dispatch.frm = context.frm;
  step.drain = drain_pending_ || !remap_pending_.empty();
  step.settle = settle_pending_;
  step.gap = gap_pending_;
  step.hold_step = hold_step_pending_;
  step.hold_cycles = hold_cycles_pending_;
  step.table = remap_pending_;
  drain_pending_ = false;
  settle_pending_ = false;
  gap_pending_ = -1;
  hold_step_pending_ = -1;
  hold_cycles_pending_ = 0;
  remap_pending_.clear();
  program.steps.push_back(step);
  return program.steps.back();
}

void Builder::vsetvli(unsigned rd, unsigned rs1, uint64_t avl, uint32_t vtype) {
  emit(enc::vsetvli(rd, rs1, vtype), rs1 ? avl : 0);
}

void Builder::vsetivli(unsigned rd, unsigned avl, uint32_t vtype) {
  emit(enc::vsetivli(rd, avl, vtype));
}

void Builder::vsetvl(unsigned rd, unsigned rs1, uint64_t avl, uint64_t vtype) {
  emit(enc::vsetvl(rd, rs1, 12), rs1 ? avl : 0, vtype);
}

void Builder::set(unsigned sew, unsigned lmul_code, uint64_t avl) {
  vsetvli(5, 10, avl, enc::vtype(sew_code_of(sew), lmul_code));
}

void Builder::csr(unsigned number, unsigned funct3, unsigned rs1, uint64_t value, unsigned rd) {
  bool immediate = funct3 >= 5;
  emit(enc::csr(number, funct3, rs1, rd), (immediate || rs1 == 0) ? 0 : value);
}

void Builder::int_op(IntOp operation, Form form, unsigned vd, unsigned vs2, unsigned vs1, uint64_t scalar,
                     bool masked) {
  unsigned funct3 = form == VV ? enc::OPIVV : form == VX ? enc::OPIVX : enc::OPIVI;
  bool use_mask = masked;
  unsigned source2 = vs2;

  // Select the carry and merge forms
  if (operation == VADC || operation == VSBC || operation == VMERGE) use_mask = true;
  if (operation == VMV) {
    use_mask = false;
    source2 = 0;
  }

  unsigned field = form == VX ? 11 : vs1;
  emit(enc::op(int_funct6[operation], use_mask, source2, field, funct3, vd), form == VX ? scalar : 0);
}

void Builder::extend(bool sign, unsigned factor, unsigned vd, unsigned vs2, bool masked) {
  unsigned code = factor == 8 ? 2 : factor == 4 ? 4 : 6;
  emit(enc::op(0x12, masked, vs2, code + (sign ? 1 : 0), enc::OPMVV, vd));
}

void Builder::unit_load(unsigned eew, unsigned vd, uint64_t base, bool masked, bool fault_first) {
  emit(enc::load(0, false, fault_first ? 0x10 : 0, masked, 12, enc::width_code(eew), vd), base);
}

void Builder::unit_store(unsigned eew, unsigned vs3, uint64_t base, bool masked) {
  emit(enc::store(0, false, 0, masked, 12, enc::width_code(eew), vs3), base);
}

void Builder::whole_load(unsigned nf, unsigned eew, unsigned vd, uint64_t base) {
  emit(enc::load(nf - 1, false, 0x08, false, 12, enc::width_code(eew), vd), base);
}

void Builder::whole_store(unsigned nf, unsigned vs3, uint64_t base) {
  emit(enc::store(nf - 1, false, 0x08, false, 12, 0, vs3), base);
}

void Builder::mask_load(unsigned vd, uint64_t base) {
  emit(enc::load(0, false, 0x0B, false, 12, 0, vd), base);
}

void Builder::mask_store(unsigned vs3, uint64_t base) {
  emit(enc::store(0, false, 0x0B, false, 12, 0, vs3), base);
}

void Builder::sfence() {
  emit(enc::sfence_vma(0, 0));
}

// Sv39 layout shared by the translated tests
void Builder::map_plain_table() {
  auto add = [this](uint64_t va, uint64_t pa, kdy::PageSize size) {
    Mapping mapping;
    mapping.va = va;
    mapping.pa = pa;
    mapping.size = size;
    program.table.push_back(mapping);
  };

  // Scatter the 4 KB pages so that a crossing changes the frame
  for (unsigned page = 0; page < PAGE4K_COUNT; ++page)
    add(PAGE4K_VA + page * 0x1000ull, 0x80800000ull + (PAGE4K_COUNT - 1 - page) * 0x3000ull, kdy::PAGE_4K);
  add(PAGE2M_VA, 0x81600000ull, kdy::PAGE_2M);
  add(PAGE2M_VA + 0x200000ull, 0x81200000ull, kdy::PAGE_2M);
  add(PAGE1G_VA, 0x140000000ull, kdy::PAGE_1G);
  add(PAGE1G_VA + 0x40000000ull, 0x100000000ull, kdy::PAGE_1G);

  // Add a restartable fault, an access fault, a read-only page and a user page
  uint64_t fault_va = PAGE4K_VA + PAGE4K_COUNT * 0x1000ull;
  Mapping fault;
  fault.kind = Mapping::PAGE_FAULT;
  fault.va = fault_va;
  program.table.push_back(fault);
  Mapping fix;
  fix.va = fault_va;
  fix.pa = 0x80900000ull;
  program.fixes.push_back(fix);

  Mapping access = fault;
  access.kind = Mapping::ACCESS_FAULT;
  access.va = fault_va + 0x1000;
  program.table.push_back(access);

  Mapping read_only;
  read_only.va = fault_va + 0x2000;
  read_only.pa = 0x80902000ull;
  read_only.w = false;
  read_only.d = false;
  program.table.push_back(read_only);

  Mapping user = read_only;
  user.va = fault_va + 0x3000;
  user.pa = 0x80903000ull;
  user.w = true;
  user.d = true;
  user.u = true;
  program.table.push_back(user);
}

// Fill every register from memory before any test reads it
void Builder::load_registers() {
  Context saved = context;
  context = Context();
  set(8, 3, 256);
  for (unsigned group = 0; group < 4; ++group) unit_load(8, group * 8, PLAIN_BASE + 0xF0000 + group * 0x100, false);
  context = saved;
}

void Builder::init_registers() {
  std::vector<Step> body;
  body.swap(program.steps);
  load_registers();
  program.prologue = program.steps;
  program.steps.swap(body);
}

// Random generator

namespace {

struct GeneratorState {
  unsigned sew = 8;
  unsigned lmul_code = 3;
};

unsigned group_size(unsigned lmul_code) {
  return lmul_code >= 4 ? 1 : 1u << lmul_code;
}

unsigned aligned_register(Builder& builder, unsigned group) {
  return static_cast<unsigned>(builder.pick(32 / group)) * group;
}

uint64_t random_base(Builder& builder, bool translate, unsigned eew) {
  uint64_t base;
  if (!translate) {
    base = PLAIN_BASE + builder.pick(PLAIN_SIZE - 0x1000);
  } else {
    switch (builder.pick(4)) {
      case 0: base = PAGE4K_VA + builder.pick((PAGE4K_COUNT + 4) * 0x1000ull - 0x200); break;
      case 1: base = PAGE4K_VA + (1 + builder.pick(PAGE4K_COUNT + 3)) * 0x1000ull - 0x100 + builder.pick(0x200); break;
      case 2: base = PAGE2M_VA + 0x200000ull - 0x180 + builder.pick(0x300); break;
      default: base = PAGE1G_VA + 0x40000000ull - 0x180 + builder.pick(0x300); break;
    }
  }
  if (!builder.chance(0.03)) base &= ~static_cast<uint64_t>(eew / 8 - 1);
  return base;
}

void random_vset(Builder& builder, GeneratorState& state) {
  const unsigned lmul_codes[] = {5, 6, 7, 0, 1, 2, 3};
  unsigned lmul_code = lmul_codes[builder.pick(7)];
  unsigned max_sew_code = lmul_code >= 5 ? lmul_code - 5 : 3;
  unsigned sew_code = static_cast<unsigned>(builder.pick(max_sew_code + 1));

  // Now and then ask for an illegal type
  if (builder.chance(0.05)) {
    sew_code = static_cast<unsigned>(builder.pick(8));
    lmul_code = static_cast<unsigned>(builder.pick(8));
  }
  uint32_t vtype = enc::vtype(sew_code, lmul_code, builder.chance(0.5), builder.chance(0.5));
  uint64_t avl;
  switch (builder.pick(5)) {
    case 0: avl = 0; break;
    case 1: avl = 1 + builder.pick(8); break;
    case 2: avl = 1000; break;
    default: avl = builder.pick(300); break;
  }
  unsigned rs1 = builder.chance(0.1) ? 0 : 10;
  unsigned rd = builder.chance(0.2) ? 0 : 5;
  switch (builder.pick(3)) {
    case 0: builder.vsetvli(rd, rs1, avl, vtype); break;
    case 1: builder.vsetivli(rd, static_cast<unsigned>(avl & 31), vtype); break;
    default: {
      uint64_t wide = vtype;
      if (builder.chance(0.05)) wide |= 1ull << (8 + builder.pick(55));
      builder.vsetvl(rd, rs1, avl, wide);
      break;
    }
  }
  state.sew = 8u << (sew_code & 3);
  state.lmul_code = lmul_code;
}

void random_csr(Builder& builder) {
  static const unsigned numbers[] = {csr_number::VSTART, csr_number::VXSAT, csr_number::VXRM, csr_number::VCSR,
                                     csr_number::VL, csr_number::VTYPE, csr_number::VLENB};
  unsigned number = numbers[builder.pick(7)];
  unsigned funct3 = static_cast<unsigned>(builder.pick(3)) + 1 + (builder.chance(0.4) ? 4 : 0);
  bool read_only = number >= csr_number::VL;

  // Keep most read-only accesses non-writing
  unsigned rs1 = builder.chance(read_only ? 0.8 : 0.2) ? 0 : 11 + static_cast<unsigned>(builder.pick(20));
  if (read_only && rs1 == 0 && (funct3 & 3) == 1) funct3 += 1;
  builder.csr(number, funct3, funct3 >= 5 ? rs1 & 31 : rs1 ? 11 : 0, builder.random()() & 0xFFFF, builder.chance(0.1) ? 0 : 5);
}

void random_int(Builder& builder, const GeneratorState& state) {
  unsigned group = group_size(state.lmul_code);
  auto operation = static_cast<IntOp>(builder.pick(INT_OP_COUNT));
  auto form = static_cast<Form>(builder.pick(3));
  bool shift = operation == VSLL || operation == VSRL || operation == VSRA;
  bool no_immediate = operation == VSUB || operation == VMINU || operation == VMIN || operation == VMAXU ||
                      operation == VMAX || operation == VSBC || operation == VMSBC || operation == VMSLTU ||
                      operation == VMSLT;
  bool no_vector = operation == VRSUB || operation == VMSGTU || operation == VMSGT;
  if (form == VI && no_immediate) form = VV;
  if (form == VV && no_vector) form = VX;
  bool mask_result = operation == VMADC || operation == VMSBC || operation >= VMSEQ;
  bool masked = builder.chance(0.3) && operation != VMV;

  // Mostly legal registers, with an occasional misaligned group
  unsigned vd = mask_result ? static_cast<unsigned>(builder.pick(32)) : aligned_register(builder, group);
  unsigned vs2 = aligned_register(builder, group);
  unsigned vs1 = aligned_register(builder, group);
  if (builder.chance(0.03)) vd = static_cast<unsigned>(builder.pick(32));
  if (masked && vd == 0 && !mask_result && builder.chance(0.9)) vd = group;
  if ((operation == VADC || operation == VSBC) && vd == 0 && builder.chance(0.9)) vd = group;
  if (mask_result && builder.chance(0.8)) {
    // Move a mask destination off the sources
    for (unsigned attempt = 0; attempt < 8; ++attempt) {
      bool overlap = (vd >= vs2 && vd < vs2 + group && vd != vs2) || (form == VV && vd >= vs1 && vd < vs1 + group && vd != vs1);
      if (!overlap) break;
      vd = static_cast<unsigned>(builder.pick(32));
    }
  }
  uint64_t scalar = builder.random()();
  if (form == VI) vs1 = static_cast<unsigned>(builder.pick(32));
  if (shift && form == VX) scalar &= 0x7F;
  builder.int_op(operation, form, vd, vs2, vs1, scalar, masked);
}

void random_extend(Builder& builder, const GeneratorState& state) {
  unsigned group = group_size(state.lmul_code);
  unsigned factor = 2u << builder.pick(3);
  builder.extend(builder.chance(0.5), factor, aligned_register(builder, group), aligned_register(builder, group),
                 builder.chance(0.3));
}

void random_memory(Builder& builder, const GeneratorState& state, bool translate) {
  // Prefer an EEW whose EMUL is legal under the current type
  int lmul_log = state.lmul_code < 4 ? static_cast<int>(state.lmul_code) : static_cast<int>(state.lmul_code) - 8;
  int sew_log = static_cast<int>(sew_code_of(state.sew));
  std::vector<unsigned> legal;
  for (int eew_log = 0; eew_log < 4; ++eew_log)
    if (eew_log - sew_log + lmul_log >= -3 && eew_log - sew_log + lmul_log <= 3) legal.push_back(8u << eew_log);
  unsigned eew = legal.empty() || builder.chance(0.05) ? 8u << builder.pick(4) : legal[builder.pick(legal.size())];
  unsigned kind = static_cast<unsigned>(builder.pick(10));
  bool masked = builder.chance(0.3);

  // Pick a register group that fits the memory EMUL when one exists
  int emul_log = static_cast<int>(eew == 8 ? 0 : eew == 16 ? 1 : eew == 32 ? 2 : 3) -
                 static_cast<int>(state.sew == 8 ? 0 : state.sew == 16 ? 1 : state.sew == 32 ? 2 : 3) +
                 (state.lmul_code < 4 ? static_cast<int>(state.lmul_code) : static_cast<int>(state.lmul_code) - 8);
  unsigned group = emul_log > 0 ? 1u << std::min(emul_log, 3) : 1;
  unsigned vd = aligned_register(builder, group);
  if (masked && vd == 0) vd = group % 32;

  uint64_t base = random_base(builder, translate, eew);
  if (kind < 4) {
    builder.unit_load(eew, vd, base, masked);
  } else if (kind < 7) {
    builder.unit_store(eew, vd, base, masked);
  } else if (kind == 7) {
    builder.unit_load(eew, vd, base, masked, true);
  } else if (kind == 8) {
    unsigned nf = 1u << builder.pick(4);
    unsigned reg = static_cast<unsigned>(builder.pick(32 / nf)) * nf;
    if (builder.chance(0.5))
      builder.whole_load(nf, eew, reg, base);
    else
      builder.whole_store(nf, reg, base & ~7ull);
  } else {
    if (builder.chance(0.5))
      builder.mask_load(vd, base);
    else
      builder.mask_store(vd, base);
  }
}

// Run one or two static loads a few times at a fixed stride each, as a
// strip-mined loop does, so that the prefetcher trains. The stream draws from
// its own generator, which leaves the rest of the program as it was.
void random_stream(Builder& builder, Random& stream, bool translate) {
  static const int64_t strides[] = {32, 64, 100, 128, 200, 256, 512, 1000, 4096, 12000, -64, -256, -1000};
  unsigned loads = 1 + static_cast<unsigned>(stream() % 2);
  unsigned runs = 3 + static_cast<unsigned>(stream() % 6);
  struct Walk {
    unsigned regs, reg;
    bool whole;
    int64_t stride;
    uint64_t base;
  } walks[2];
  for (unsigned load = 0; load < loads; ++load) {
    Walk& walk = walks[load];
    walk.whole = stream() % 10 < 7;
    walk.regs = walk.whole ? 1u << (stream() % 4) : 8;
    walk.reg = static_cast<unsigned>(stream() % (32 / walk.regs)) * walk.regs;
    if (!walk.whole && walk.reg == 0) walk.reg = 8;
    walk.stride = strides[stream() % (sizeof(strides) / sizeof(strides[0]))];

    // Keep the walk inside the memory that the random accesses use
    uint64_t span = static_cast<uint64_t>(std::llabs(walk.stride)) * runs + 256;
    if (translate)
      walk.base = PAGE4K_VA + stream() % ((PAGE4K_COUNT + 4) * 0x1000ull - std::min<uint64_t>(span, 0x8000));
    else
      walk.base = PLAIN_BASE + stream() % (PLAIN_SIZE - span);
    if (walk.stride < 0) walk.base += span - 256;
  }
  for (unsigned run = 0; run < runs; ++run) {
    for (unsigned load = 0; load < loads; ++load) {
      const Walk& walk = walks[load];
      uint64_t base = walk.base + static_cast<uint64_t>(walk.stride * static_cast<int64_t>(run));
      if (walk.whole)
        builder.whole_load(walk.regs, 8, walk.reg, base);
      else
        builder.unit_load(8, walk.reg, base, false);
    }
  }
}

}  // namespace

void random_program(Builder& builder, unsigned length, bool translate, ArithMix mix,
                    bool every_mode, bool coalesce, bool keep_two_eews) {
  builder.avoid_two_eews = !keep_two_eews;
  GeneratorState state;
  ArithState arith_state;
  arith_state.permutes = mix == ArithMix::ALL;
  Random stream(builder.stream_seed * 0x9E3779B97F4A7C15ull + length);
  builder.set(state.sew, state.lmul_code, 256);
  for (unsigned index = 0; index < length; ++index) {
    if (stream() % 100 < 3) random_stream(builder, stream, translate);
    unsigned roll = static_cast<unsigned>(builder.pick(100));
    if (mix != ArithMix::NONE && roll >= 18 && roll < 80) {
      random_arith(builder, state.sew, state.lmul_code, arith_state);
    } else if (roll < 8) {
      random_vset(builder, state);
    } else if (roll < 14) {
      random_csr(builder);
    } else if (roll < 18) {
      builder.write_vstart(builder.pick(48));
    } else if (roll < 50) {
      random_int(builder, state);
    } else if (roll < 54) {
      random_extend(builder, state);
    } else if (roll < 97) {
      if (coalesce && builder.chance(0.6))
        random_coalesce_access(builder, translate, state.sew, state.lmul_code);
      else if (every_mode && builder.chance(0.6))
        random_access(builder, state.sew, state.lmul_code, translate);
      else
        random_memory(builder, state, translate);
    } else {
      builder.sfence();
    }
  }
}

// Directed tests

namespace {

void test_vset(Builder& b) {
  const uint64_t avls[] = {0, 1, 3, 17, 31, 32, 64, 128, 255, 256, 257, 100000};
  for (unsigned sew_code = 0; sew_code < 8; ++sew_code) {
    for (unsigned lmul_code = 0; lmul_code < 8; ++lmul_code) {
      uint32_t vtype = enc::vtype(sew_code, lmul_code, sew_code & 1, lmul_code & 1);
      uint64_t avl = avls[b.pick(12)];
      b.vsetvli(5, 10, avl, vtype);
      b.vsetivli(5, static_cast<unsigned>(avl & 31), vtype);
      b.vsetvl(5, 10, avl, vtype);
      b.vsetvli(5, 0, 0, vtype);
      b.vsetvli(0, 0, 0, vtype);
      b.csr_read(csr_number::VL);
      b.csr_read(csr_number::VTYPE);
    }
  }

  // Cover every AVL against one legal and one fractional type
  for (uint64_t avl : avls) {
    b.vsetvli(5, 10, avl, enc::vtype(0, 3));
    b.vsetvl(6, 10, avl, enc::vtype(3, 7));
    b.vsetivli(7, static_cast<unsigned>(avl & 31), enc::vtype(1, 6));
  }

  // Set each reserved vtype bit through vsetvl
  for (unsigned bit = 8; bit < 64; ++bit) {
    b.vsetvl(5, 10, 100, (1ull << bit) | enc::vtype(1, 1));
    b.csr_read(csr_number::VTYPE);
  }

  // Keep vl across a type change with rs1 = rd = x0
  b.vsetvli(5, 10, 37, enc::vtype(0, 1));
  b.vsetvli(0, 0, 0, enc::vtype(1, 0));
  b.vsetvli(0, 0, 0, enc::vtype(3, 3));
  b.csr_read(csr_number::VL);
}

void test_csr(Builder& b) {
  const unsigned numbers[] = {csr_number::VSTART, csr_number::VXSAT, csr_number::VXRM, csr_number::VCSR,
                              csr_number::VL, csr_number::VTYPE, csr_number::VLENB};
  for (unsigned number : numbers) {
    for (unsigned funct3 : {1u, 2u, 3u, 5u, 6u, 7u}) {
      uint64_t value = b.random()();
      b.csr(number, funct3, funct3 >= 5 ? static_cast<unsigned>(value & 31) : 11, value);
      b.csr_read(number);
      b.csr(number, funct3, 0, 0);
      b.csr_read(number);
    }
  }

  // Check that vstart is cleared by an instruction and kept by other CSRs
  b.set(32, 0, 8);
  b.write_vstart(5);
  b.csr_read(csr_number::VXRM);
  b.csr_read(csr_number::VSTART);
  b.int_op(VADD, VV, 2, 4, 6, 0, false);
  b.csr_read(csr_number::VSTART);
  b.write_vstart(0x1FF);
  b.csr_read(csr_number::VSTART);
  b.csr(csr_number::VCSR, 1, 11, 0x7);
  b.csr_read(csr_number::VXRM);
  b.csr_read(csr_number::VXSAT);
  b.csr(csr_number::VXRM, 5, 2, 0);
  b.csr_read(csr_number::VCSR);
}

void test_illegal(Builder& b) {
  // Depend on vtype while vill is set after reset
  b.program.prologue.clear();
  b.int_op(VADD, VV, 2, 4, 6, 0, false);
  b.unit_load(32, 2, PLAIN_BASE, false);
  b.load_registers();
  b.set(32, 1, 16);

  // Reserved and unimplemented encodings
  b.emit(enc::op(0x01, false, 4, 6, enc::OPIVI, 2));
  b.emit(enc::op(0x11, false, 4, 6, enc::OPMVV, 2));
  b.emit(enc::op(0x0B, false, 4, 6, enc::OPFVV, 2));
  b.emit(enc::load(0, false, 0, false, 12, 1, 2), PLAIN_BASE);

  // Misaligned groups and EMUL out of range
  b.int_op(VADD, VV, 3, 4, 6, 0, false);
  b.int_op(VADD, VV, 2, 5, 6, 0, false);
  b.set(8, 3, 64);
  b.unit_load(64, 0, PLAIN_BASE, false);
  b.set(64, 0, 4);
  b.extend(false, 8, 8, 16, false);
  b.set(32, 1, 16);

  // Overlaps that section 5.2 forbids
  b.int_op(VMSEQ, VV, 5, 4, 8, 0, false);
  b.int_op(VMSEQ, VV, 4, 4, 8, 0, false);
  b.set(32, 2, 16);
  b.extend(false, 2, 8, 8, false);
  b.extend(false, 2, 8, 10, false);

  // Masked writes to v0 and carry ops into v0
  b.int_op(VADD, VV, 0, 4, 8, 0, true);
  b.int_op(VADC, VV, 0, 4, 8, 0, true);
  b.int_op(VSBC, VV, 0, 4, 8, 0, true);
  b.int_op(VMSEQ, VV, 0, 4, 8, 0, true);

  // Whole-register encodings
  b.whole_load(3, 8, 0, PLAIN_BASE);
  b.whole_load(2, 8, 1, PLAIN_BASE);
  b.whole_store(4, 2, PLAIN_BASE);
  b.emit(enc::load(0, true, 0, false, 12, 0, 2), PLAIN_BASE);
  b.emit(enc::store(0, true, 0, false, 12, 0, 2), PLAIN_BASE);

  // Writes to read-only CSRs
  b.csr(csr_number::VL, 1, 11, 3);
  b.csr(csr_number::VTYPE, 5, 1, 0);
  b.csr(csr_number::VLENB, 2, 11, 1);
  b.csr_read(csr_number::VL);

  // Floating-point width and rounding mode
  b.set(16, 0, 8);
  b.emit(enc::op(0x00, false, 4, 6, enc::OPFVV, 2));
  b.set(32, 0, 8);
  b.context.frm = 5;
  b.emit(enc::op(0x00, false, 4, 6, enc::OPFVF, 2), 0xFFFFFFFF3F800000ull);
  b.context.frm = 0;

  // Trap on an illegal vset result
  b.vsetvli(5, 10, 8, enc::vtype(3, 6));
  b.int_op(VADD, VV, 2, 4, 6, 0, false);
  b.csr_read(csr_number::VTYPE);
}

void test_chain(Builder& b) {
  for (unsigned lmul_code : {0u, 1u, 2u, 3u, 7u}) {
    unsigned group = group_size(lmul_code);
    b.set(32, lmul_code, 256);
    uint64_t base = PLAIN_BASE + 0x1000 + b.pick(0x800) * 4;
    b.unit_load(32, 0 + 8, base, false);
    b.int_op(VADD, VV, 16, 8, 8, 0, false);
    b.int_op(VADD, VX, 24, 16, 0, b.random()(), false);
    b.unit_store(32, 24, base + 0x2000, false);
    b.unit_load(32, 8 + group % 8, base + 0x2000, false);
  }
}

void test_integer(Builder& b) {
  for (unsigned sew : {8u, 16u, 32u, 64u}) {
    for (unsigned lmul_code : {5u, 6u, 7u, 0u, 1u, 2u, 3u}) {
      int lmul_log = lmul_code < 4 ? static_cast<int>(lmul_code) : static_cast<int>(lmul_code) - 8;
      if (lmul_log < 0 && sew > static_cast<unsigned>(64 >> -lmul_log)) continue;
      unsigned group = group_size(lmul_code);
      unsigned vlmax = lmul_log >= 0 ? (256u << lmul_log) / sew : (256u >> -lmul_log) / sew;
      b.set(sew, lmul_code, 1 + b.pick(vlmax));
      for (unsigned operation = 0; operation < INT_OP_COUNT; ++operation) {
        for (Form form : {VV, VX, VI}) {
          auto op = static_cast<IntOp>(operation);
          bool no_immediate = op == VSUB || op == VMINU || op == VMIN || op == VMAXU || op == VMAX ||
                              op == VSBC || op == VMSBC || op == VMSLTU || op == VMSLT;
          bool no_vector = op == VRSUB || op == VMSGTU || op == VMSGT;
          if ((form == VI && no_immediate) || (form == VV && no_vector)) continue;

          // Keep the destination clear of the sources and of v0
          bool masked = op != VMV && b.chance(0.5);
          unsigned vd = group * 3 % 32 == 0 ? 8 : group * 3;
          unsigned vs2 = group * 1;
          unsigned vs1 = group * 2 % 32;
          if (group == 8) {
            vd = 24;
            vs2 = 8;
            vs1 = 16;
          }
          b.int_op(op, form, vd, vs2, form == VI ? static_cast<unsigned>(b.pick(32)) : vs1, b.random()(), masked);
          if (b.chance(0.1)) b.write_vstart(b.pick(vlmax));
        }
      }
      for (unsigned factor : {2u, 4u, 8u}) {
        if (sew / factor < 8) continue;
        b.extend(b.chance(0.5), factor, group == 8 ? 16 : group * 2 % 32, group == 8 ? 8 : group, b.chance(0.5));
      }
    }
  }
}

void test_bank_conflict(Builder& b) {
  for (unsigned sew : {8u, 16u, 32u, 64u}) {
    b.set(sew, 3, 256);
    b.int_op(VADD, VV, 16, 0, 8, 0, false);
    b.int_op(VADD, VV, 24, 16, 8, 0, false);
    b.int_op(VSUB, VV, 8, 24, 16, 0, false);
    b.int_op(VMSLTU, VV, 1, 16, 24, 0, false);
    b.int_op(VADC, VV, 16, 24, 8, 0, true);
  }
}

void test_unit_stride(Builder& b) {
  for (unsigned eew : {8u, 16u, 32u, 64u}) {
    for (unsigned sew : {8u, 16u, 32u, 64u}) {
      for (unsigned lmul_code : {5u, 6u, 7u, 0u, 1u, 2u, 3u}) {
        unsigned sew_log = sew_code_of(sew);
        int lmul_log = lmul_code < 4 ? static_cast<int>(lmul_code) : static_cast<int>(lmul_code) - 8;
        if (lmul_log < 0 && sew > static_cast<unsigned>(64 >> -lmul_log)) continue;
        int emul_log = static_cast<int>(sew_code_of(eew)) - static_cast<int>(sew_log) + lmul_log;
        if (emul_log < -3 || emul_log > 3) continue;
        unsigned group = emul_log > 0 ? 1u << emul_log : 1;
        unsigned vlmax = lmul_log >= 0 ? (256u << lmul_log) / sew : (256u >> -lmul_log) / sew;
        unsigned vls[] = {0, 1, vlmax / 2, vlmax - 1, vlmax, static_cast<unsigned>(b.pick(vlmax + 1))};
        for (unsigned vl : vls) {
          b.set(sew, lmul_code, vl);
          uint64_t base = PLAIN_BASE + 0x4000 + b.pick(0x100) * 64 + b.pick(64 / (eew / 8)) * (eew / 8);
          bool masked = b.chance(0.5);
          unsigned vd = group * (1 + static_cast<unsigned>(b.pick(32 / group - 1)));
          if (b.chance(0.25)) b.write_vstart(b.pick(vl + 2));
          b.unit_load(eew, vd, base, masked);
          if (b.chance(0.25)) b.write_vstart(b.pick(vl + 2));
          b.unit_store(eew, vd, base + 0x40000, masked);
        }
      }
    }
  }
}

void test_offgrid(Builder& b) {
  for (unsigned eew : {8u, 16u, 32u, 64u}) {
    for (unsigned offset = 0; offset < 64; offset += eew / 8) {
      b.set(eew, 1, 2 + b.pick(60));
      uint64_t base = PLAIN_BASE + 0x8000 + offset;
      b.unit_load(eew, 4, base, b.chance(0.3));
      b.unit_store(eew, 4, base + 0x1000 + 64 * b.pick(4), b.chance(0.3));
    }
  }
}

void test_page_cross(Builder& b) {
  b.map_plain_table();
  b.context = translated_context();
  const uint64_t boundaries[] = {PAGE4K_VA + 0x1000, PAGE4K_VA + 0x3000, PAGE2M_VA + 0x200000, PAGE1G_VA + 0x40000000};
  for (uint64_t boundary : boundaries) {
    for (unsigned eew : {8u, 16u, 32u, 64u}) {
      b.set(eew, 3, 256);
      for (unsigned trial = 0; trial < 4; ++trial) {
        uint64_t base = boundary - (eew / 8) * (1 + b.pick(100));
        bool masked = b.chance(0.3);
        b.unit_store(eew, 8, base, masked);
        b.unit_load(eew, 16, base - eew / 8 * b.pick(4), masked);
      }
    }
    b.whole_load(8, 64, 0 + 8, boundary - 0x80);
    b.whole_store(4, 16, boundary - 0x40);
    b.set(8, 3, 256);
    b.mask_store(24, boundary - 0x10);
    b.mask_load(1, boundary - 0x11);
  }
}

void test_fault_restart(Builder& b) {
  b.program.min_restarts = 3;
  b.map_plain_table();
  b.context = translated_context();
  uint64_t boundary = PAGE4K_VA + PAGE4K_COUNT * 0x1000ull;

  // Fault at the boundary, restarted from vstart after the fix
  b.set(32, 3, 256);
  b.unit_store(32, 8, boundary - 0x40, false);
  b.unit_load(32, 16, boundary - 0x80, true);
  b.int_op(VADD, VV, 24, 16, 8, 0, false);

  // Fault again on a fresh page of each size
  Mapping fault;
  fault.kind = Mapping::PAGE_FAULT;
  fault.va = PAGE2M_VA + 0x400000ull;
  fault.size = kdy::PAGE_2M;
  b.program.table.push_back(fault);
  Mapping fix = fault;
  fix.kind = Mapping::MAP;
  fix.pa = 0x81800000ull;
  b.program.fixes.push_back(fix);
  b.set(64, 3, 128);
  b.unit_load(64, 8, fault.va - 0x80, false);
  b.unit_store(64, 8, fault.va - 0x40, false);

  fault.va = PAGE1G_VA + 0x80000000ull;
  fault.size = kdy::PAGE_1G;
  b.program.table.push_back(fault);
  fix = fault;
  fix.kind = Mapping::MAP;
  fix.pa = 0x180000000ull;
  b.program.fixes.push_back(fix);
  b.set(16, 2, 64);
  b.unit_store(16, 4, fault.va - 0x20, false);
  b.unit_load(16, 12, fault.va - 0x40, false);

  // Take the faults that are not fixed
  b.set(8, 0, 32);
  b.unit_load(8, 2, boundary + 0x1000 - 8, false);
  b.unit_store(8, 2, boundary + 0x2000 - 8, false);
  b.unit_load(8, 2, boundary + 0x3000 - 8, false);
  b.context.sum = true;
  b.unit_load(8, 2, boundary + 0x3000 - 8, false);
  b.context.priv = 0;
  b.unit_load(8, 2, boundary - 8, false);
}

void test_misaligned(Builder& b) {
  b.set(32, 1, 16);
  b.unit_load(32, 2, PLAIN_BASE + 0x10002, false);
  b.unit_store(32, 2, PLAIN_BASE + 0x10001, false);
  b.set(64, 1, 8);
  b.unit_load(64, 2, PLAIN_BASE + 0x10004, true);
  b.write_vstart(3);
  b.unit_store(64, 2, PLAIN_BASE + 0x10004, false);
  b.set(16, 0, 4);
  b.unit_load(16, 2, PLAIN_BASE + 0x10001, false, true);
  b.context.priv = 1;
  b.unit_load(16, 2, 0x10000000001ull, false);
  b.unit_store(16, 2, 0x10000000000ull, false);

  // Replay the steps on a model of their own. Every access below 2^40 must
  // complete, and the two above it take access faults at element 0.
  kdy::Memory memory;
  kdy::PageTable table;
  kdy::Model model(memory, table);
  model.reset();
  for (const Step& step : b.program.prologue) model.dispatch(step.dispatch);
  std::string problem;
  unsigned accesses = 0;
  for (size_t index = 0; index < b.program.steps.size(); ++index) {
    const kdy::Dispatch& dispatch = b.program.steps[index].dispatch;
    kdy::Response rsp = model.dispatch(dispatch).rsp;
    bool trapped = rsp.kind == kdy::RSP_TRAP;
    if (trapped) model.kill();
    if (!is_vector_memory(dispatch.insn)) continue;
    ++accesses;
    bool store = (dispatch.insn & 0x7F) == 0x27;
    bool above = dispatch.rs1 >= 1ull << 40;
    bool right = above ? trapped && rsp.cause == (store ? 7 : 5) && rsp.tval == dispatch.rs1 && rsp.vstart == 0
                       : !trapped;
    if (right || !problem.empty()) continue;
    char text[160];
    std::snprintf(text, sizeof text, "step %zu at 0x%llx gives kind %u cause %u, expected %s", index,
                  static_cast<unsigned long long>(dispatch.rs1), rsp.kind, rsp.cause,
                  above ? "an access fault" : "the access");
    problem = text;
  }
  b.program.measure = [problem, accesses](const Timeline&) -> std::string {
    std::printf("[tb] misaligned: %u accesses replayed, %s\n", accesses, problem.empty() ? "as stated" : "with a difference");
    return problem;
  };
}

void test_ordering(Builder& b) {
  for (unsigned trial = 0; trial < 24; ++trial) {
    unsigned eew = 8u << b.pick(4);
    b.set(eew, 1 + b.pick(2), 256);
    uint64_t base = PLAIN_BASE + 0x20000 + b.pick(0x40) * 16;

    // Load after an older overlapping store
    b.unit_store(eew, 8, base, b.chance(0.3));
    b.unit_load(8, 16, base + b.pick(32), false);

    // Store after an older load of its line
    b.unit_load(eew, 24, base + 0x400, false);
    b.unit_store(eew, 4, base + 0x400 + (eew / 8) * b.pick(4), b.chance(0.3));
    b.unit_store(eew, 12, base + 0x400, false);
    b.unit_load(eew, 20, base + 0x400, false);
  }
}

void test_query(Builder& b) {
  b.program.query_rate = 0.5;
  b.program.min_quiet_queries = 5;
  b.program.min_busy_queries = 20;
  for (unsigned trial = 0; trial < 12; ++trial) {
    b.set(32, 3, 64 + b.pick(192));
    b.drain_next();
    b.unit_load(32, 8, PLAIN_BASE + 0x30000 + b.pick(0x100) * 64, false);
    b.unit_store(32, 16, PLAIN_BASE + 0x38000 + b.pick(0x100) * 64, b.chance(0.5));
    b.int_op(VADD, VV, 24, 8, 16, 0, false);
    for (unsigned wait = 0; wait < 6; ++wait) b.int_op(VXOR, VI, 24, 24, 3, 0, false);
    b.drain_next();
    b.csr_read(csr_number::VL);
    for (unsigned wait = 0; wait < 20; ++wait) b.int_op(VOR, VI, 24, 24, 1, 0, false);
  }
}

void test_berr_pair(Builder& b) {
  b.program.paired_errors = true;
  b.set(32, 3, 256);
  for (unsigned trial = 0; trial < 16; ++trial) {
    b.unit_store(32, 8, PLAIN_BASE + 0x50000 + trial * 0x800, false);
    b.unit_load(32, 16, PLAIN_BASE + 0x60000 + trial * 0x800, false);
  }
}

void test_ff_trim(Builder& b) {
  b.map_plain_table();
  b.context = translated_context();
  uint64_t boundary = PAGE4K_VA + PAGE4K_COUNT * 0x1000ull;
  for (unsigned eew : {8u, 16u, 32u, 64u}) {
    b.set(eew, 3, 256);
    b.unit_load(eew, 8, boundary - (eew / 8) * (1 + b.pick(20)), b.chance(0.3), true);
    b.vsetvli(0, 0, 0, enc::vtype(sew_code_of(eew), 3));
    b.int_op(VADD, VV, 16, 8, 24, 0, false);
    b.vsetvli(5, 0, 0, enc::vtype(sew_code_of(eew), 3));
    b.csr_read(csr_number::VL);
  }

  // Fault on element 0 traps
  b.set(32, 0, 8);
  b.unit_load(32, 8, boundary + 0x1000, false, true);
  b.csr_read(csr_number::VL);
}

void test_sfence(Builder& b) {
  b.map_plain_table();
  b.context = translated_context();
  b.set(64, 3, 128);
  for (unsigned trial = 0; trial < 4; ++trial) {
    uint64_t va = PAGE4K_VA + trial * 0x1000ull;
    b.unit_load(64, 8, va, false);
    b.unit_store(64, 16, va + 0x400, false);

    // Move the page after the store, then fence
    Mapping moved;
    moved.va = va;
    moved.pa = 0x80A00000ull + trial * 0x1000ull;
    b.remap_next(moved);
    b.sfence();
    b.unit_load(64, 24, va, false);
    b.unit_store(64, 8, va + 0x800, false);
  }
}

void test_asid(Builder& b) {
  b.map_plain_table();
  b.context = translated_context();
  b.set(32, 2, 128);
  for (unsigned trial = 0; trial < 4; ++trial) {
    uint64_t va = PAGE4K_VA + trial * 0x1000ull;
    b.unit_load(32, 8, va, false);
    b.unit_store(32, 8, va + 0x200, false);

    // Switch ASID and its mapping without a fence
    Mapping other;
    other.va = va;
    other.pa = 0x80B00000ull + trial * 0x2000ull;
    b.remap_next(other);
    b.context.asid = static_cast<uint16_t>(b.context.asid + 1);
    b.unit_load(32, 16, va, false);
    b.unit_store(32, 16, va + 0x600, false);
  }
}

void test_whole_mask(Builder& b) {
  for (unsigned nf : {1u, 2u, 4u, 8u}) {
    for (unsigned eew : {8u, 16u, 32u, 64u}) {
      uint64_t base = PLAIN_BASE + 0x70000 + b.pick(0x100) * 16;
      b.whole_load(nf, eew, nf * static_cast<unsigned>(b.pick(32 / nf)), base);
      b.whole_store(nf, nf * static_cast<unsigned>(b.pick(32 / nf)), base + 0x2000);
    }
  }
  for (unsigned vl : {0u, 1u, 7u, 8u, 9u, 100u, 256u}) {
    b.set(8, 3, vl);
    if (b.chance(0.3)) b.write_vstart(1);
    b.mask_load(static_cast<unsigned>(b.pick(32)), PLAIN_BASE + 0x74000 + b.pick(64));
    b.mask_store(static_cast<unsigned>(b.pick(32)), PLAIN_BASE + 0x75000 + b.pick(64));
  }
}

void test_reset_alone(Builder& b) {
  b.program.prologue.clear();
  b.program.resets = 2;
  b.program.reset_when_idle = true;
  b.csr_read(csr_number::VTYPE);
  b.csr_read(csr_number::VL);
}

void test_reset_first(Builder& b) {
  b.program.dispatch_after_reset = true;
  b.program.resets = 3;
  random_program(b, 200, false);
}

void test_reset_traffic(Builder& b) {
  b.program.resets = 4;
  b.map_plain_table();
  b.context = translated_context();
  random_program(b, 600, true);
}

void test_chain_timing(Builder& b) {
  b.program.fixed_memory = true;
  std::vector<std::pair<size_t, size_t>> pairs;
  for (unsigned trial = 0; trial < 3; ++trial) {
    b.settle_next();
    b.set(32, 3, 64);
    size_t load = b.next_step();
    b.unit_load(32, 8, PLAIN_BASE + 0x40000 + trial * 0x1000, false);
    size_t add = b.next_step();
    b.int_op(VADD, VV, 16, 0, 8, 0, false);
    pairs.emplace_back(load, add);
  }

  // Check the distance between the first EG writes of each pair
  b.program.measure = [pairs](const Timeline& timeline) -> std::string {
    uint64_t worst = 0;
    for (const auto& pair : pairs) {
      auto load = timeline.first_write.find(pair.first);
      auto add = timeline.first_write.find(pair.second);
      if (load == timeline.first_write.end() || add == timeline.first_write.end())
        return "a chained pair has no register-file write";
      if (add->second < load->second) return "the vadd wrote its first EG before the load";
      uint64_t distance = add->second - load->second;
      std::printf("[tb] load step %zu first write at cycle %llu, vadd step %zu at cycle %llu: %llu cycles\n",
                  pair.first, static_cast<unsigned long long>(load->second), pair.second,
                  static_cast<unsigned long long>(add->second), static_cast<unsigned long long>(distance));
      worst = std::max(worst, distance);
    }
    std::printf("[tb] chain_timing: %llu cycles from the load's first EG write to the vadd's, limit %llu\n",
                static_cast<unsigned long long>(worst), static_cast<unsigned long long>(CHAIN_LIMIT));
    if (worst > CHAIN_LIMIT) return "chained vadd wrote its first EG " + std::to_string(worst) + " cycles after the load";
    return "";
  };
}

void test_early_response(Builder& b) {
  b.program.fixed_memory = true;

  // Follow a 256-byte store with a vset and an independent vadd
  b.settle_next();
  b.set(32, 3, 64);
  size_t store = b.next_step();
  b.unit_store(32, 8, PLAIN_BASE + 0x48000, false);
  size_t vset = b.next_step();
  b.set(32, 3, 64);
  size_t store_add = b.next_step();
  b.int_op(VADD, VV, 16, 0, 24, 0, false);

  // Follow a 256-byte load with an independent vadd
  b.settle_next();
  size_t load = b.next_step();
  b.unit_load(32, 8, PLAIN_BASE + 0x49000, false);
  size_t load_add = b.next_step();
  b.int_op(VADD, VV, 16, 0, 24, 0, false);

  // Check that both responses beat the last bus transfer
  b.program.measure = [=](const Timeline& timeline) -> std::string {
    int64_t last_b = cycle_of(timeline.last_write_response, store);
    int64_t vset_rsp = cycle_of(timeline.response, vset);
    int64_t store_add_rsp = cycle_of(timeline.response, store_add);
    int64_t last_r = cycle_of(timeline.last_read_beat, load);
    int64_t load_add_rsp = cycle_of(timeline.response, load_add);
    if (last_b < 0 || vset_rsp < 0 || store_add_rsp < 0 || last_r < 0 || load_add_rsp < 0)
      return "an event of the early-response program was not seen";

    std::printf("[tb] store: last B at cycle %lld, vsetvli response %lld cycles earlier, vadd response %lld cycles "
                "earlier\n",
                static_cast<long long>(last_b), static_cast<long long>(last_b - vset_rsp),
                static_cast<long long>(last_b - store_add_rsp));
    std::printf("[tb] load: last R beat at cycle %lld, vadd response %lld cycles earlier\n",
                static_cast<long long>(last_r), static_cast<long long>(last_r - load_add_rsp));
    if (vset_rsp >= last_b) return "the vsetvli response waited for the store's last B";
    if (store_add_rsp >= last_b) return "the vadd response waited for the store's last B";
    if (load_add_rsp >= last_r) return "the vadd response waited for the load's last R beat";
    return "";
  };
}

// Bus handshakes of one channel inside one address range
struct ChannelSpan {
  unsigned count = 0;
  uint64_t first = 0, last = 0;
};

ChannelSpan channel_span(const std::vector<BusEvent>& events, Channel channel, uint64_t begin, uint64_t end) {
  ChannelSpan span;
  for (const BusEvent& event : events) {
    if (event.channel != channel || event.address < begin || event.address >= end) continue;
    if (span.count == 0) span.first = event.cycle;
    span.last = event.cycle;
    ++span.count;
  }
  return span;
}

}  // namespace

// Strips of the a+b=c loop
std::vector<LoopIteration> abc_loop_body(Builder& b, uint64_t elements, uint64_t a, uint64_t b_base, uint64_t c) {
  std::vector<LoopIteration> iterations;
  uint64_t remaining = elements;
  uint64_t offset = 0;
  while (remaining > 0) {
    LoopIteration iteration;
    uint64_t vl = std::min(remaining, LOOP_VLMAX);
    iteration.a = a + offset;
    iteration.b = b_base + offset;
    iteration.c = c + offset;
    iteration.bytes = 4 * vl;

    // Hold the vsetvli until the core has counted the previous vl off a0
    if (!iterations.empty()) b.hold_next(iterations.back().vset, LOOP_COUNT_CYCLES);
    iteration.vset = b.next_step();
    b.set(32, 3, remaining);

    // Hold the loads until the core has advanced its pointers by the previous vl
    if (!iterations.empty()) b.hold_next(iterations.back().vset, LOOP_ADDRESS_CYCLES);
    iteration.load_a = b.next_step();
    b.unit_load(32, 0, iteration.a, false);
    iteration.load_b = b.next_step();
    b.unit_load(32, 8, iteration.b, false);
    iteration.add = b.next_step();
    b.int_op(VADD, VV, 16, 0, 8, 0, false);
    iteration.store = b.next_step();
    b.unit_store(32, 16, iteration.c, false);

    iterations.push_back(iteration);
    remaining -= vl;
    offset += iteration.bytes;
  }
  return iterations;
}

namespace {

void test_abc_loop(Builder& b) {
  b.program.fixed_memory = true;
  b.program.query_rate = 0.0;
  b.settle_next();
  std::vector<LoopIteration> iterations = abc_loop_body(b, LOOP_ELEMENTS, LOOP_A_BASE, LOOP_B_BASE, LOOP_C_BASE);

  // Time the loop from its first dispatch to its last response or B
  b.program.measure = [iterations](const Timeline& timeline) -> std::string {
    auto find = [](const std::map<size_t, uint64_t>& events, size_t step, uint64_t& value) {
      auto found = events.find(step);
      if (found == events.end()) return false;
      value = found->second;
      return true;
    };
    uint64_t start = 0;
    if (!find(timeline.dispatch, iterations.front().vset, start)) return "the first vsetvli was not dispatched";
    uint64_t finish = start;
    uint64_t total_stall = 0;

    // Print where each iteration spent its cycles, relative to the first dispatch
    for (size_t index = 0; index < iterations.size(); ++index) {
      const LoopIteration& iteration = iterations[index];
      const size_t steps[] = {iteration.vset, iteration.load_a, iteration.load_b, iteration.add, iteration.store};
      uint64_t dispatch[5], response[5];
      uint64_t stall = 0;
      for (unsigned slot = 0; slot < 5; ++slot) {
        uint64_t wanted = 0;
        if (!find(timeline.dispatch, steps[slot], dispatch[slot]) || !find(timeline.wanted, steps[slot], wanted) ||
            !find(timeline.response, steps[slot], response[slot]))
          return "step " + std::to_string(steps[slot]) + " of the loop has no dispatch or response";
        stall += dispatch[slot] - wanted;
        finish = std::max(finish, response[slot]);
        dispatch[slot] -= start;
        response[slot] -= start;
      }
      uint64_t last_b = 0;
      if (!find(timeline.last_write_response, iteration.store, last_b)) return "a store of the loop has no B response";
      finish = std::max(finish, last_b);
      total_stall += stall;

      std::printf("[tb] iteration %zu: dispatch at %llu %llu %llu %llu %llu, responses at %llu %llu %llu %llu %llu, "
                  "%llu cycles waiting for dsp_ready_o\n",
                  index, static_cast<unsigned long long>(dispatch[0]), static_cast<unsigned long long>(dispatch[1]),
                  static_cast<unsigned long long>(dispatch[2]), static_cast<unsigned long long>(dispatch[3]),
                  static_cast<unsigned long long>(dispatch[4]), static_cast<unsigned long long>(response[0]),
                  static_cast<unsigned long long>(response[1]), static_cast<unsigned long long>(response[2]),
                  static_cast<unsigned long long>(response[3]), static_cast<unsigned long long>(response[4]),
                  static_cast<unsigned long long>(stall));

      // Attribute bus handshakes to each access by address
      auto relative = [start](uint64_t value) { return static_cast<unsigned long long>(value - start); };
      const char* names[] = {"a", "b"};
      const uint64_t bases[] = {iteration.a, iteration.b};
      for (unsigned load = 0; load < 2; ++load) {
        uint64_t end = bases[load] + iteration.bytes;
        ChannelSpan ar = channel_span(timeline.bus, Channel::AR, bases[load], end);
        ChannelSpan r = channel_span(timeline.bus, Channel::R, bases[load], end);
        std::printf("[tb]   load %s: %u AR from %llu to %llu, %u R beats from %llu to %llu\n", names[load], ar.count,
                    relative(ar.first), relative(ar.last), r.count, relative(r.first), relative(r.last));
      }
      uint64_t end = iteration.c + iteration.bytes;
      ChannelSpan aw = channel_span(timeline.bus, Channel::AW, iteration.c, end);
      ChannelSpan w = channel_span(timeline.bus, Channel::W, iteration.c, end);
      ChannelSpan bresp = channel_span(timeline.bus, Channel::B, iteration.c, end);
      std::printf("[tb]   store c: %u AW from %llu to %llu, %u W beats from %llu to %llu, %u B from %llu to %llu\n",
                  aw.count, relative(aw.first), relative(aw.last), w.count, relative(w.first), relative(w.last),
                  bresp.count, relative(bresp.first), relative(bresp.last));
    }

    // Show how busy the read data channel was
    ChannelSpan reads = channel_span(timeline.bus, Channel::R, LOOP_A_BASE, LOOP_C_BASE);
    std::printf("[tb] %u R beats in the %llu cycles from the first to the last, %llu cycles waiting for dsp_ready_o\n",
                reads.count, static_cast<unsigned long long>(reads.count ? reads.last - reads.first + 1 : 0),
                static_cast<unsigned long long>(total_stall));

    uint64_t cycles = finish - start;
    std::printf("[tb] abc_loop: %llu cycles from the first dispatch to the last response or B, limit %llu\n",
                static_cast<unsigned long long>(cycles), static_cast<unsigned long long>(LOOP_LIMIT));
    if (cycles > LOOP_LIMIT)
      return "the a+b=c loop took " + std::to_string(cycles) + " cycles, more than " + std::to_string(LOOP_LIMIT);
    return "";
  };
}

// Store X, load X, wrap the store table with other lines, then store X and load X again
void ordering_wrap_rounds(Builder& b, uint64_t line_base, uint64_t other_base, const std::vector<uint64_t>& load_bases) {
  b.set(32, 1, 16);
  for (size_t round = 0; round < load_bases.size() / 2; ++round) {
    uint64_t line = LINE_BYTES * round;
    b.unit_store(32, 8, line_base + line, false);
    b.unit_load(32, 16, load_bases[2 * round] + line, false);
    for (unsigned other = 0; other < WRAP_STORES; ++other)
      b.unit_store(32, 10 + 2 * (other % 3), other_base + LINE_BYTES * ((other + 5 * round) % 64), b.chance(0.25));
    b.int_op(VADD, VV, 8, 8, 16, 0, false);
    b.unit_store(32, 8, line_base + line, false);
    b.unit_load(32, 18, load_bases[2 * round + 1] + line, false);
  }
}

void test_ordering_wrap(Builder& b) {
  uint64_t line_base = PLAIN_BASE + 0x60000 + b.pick(0x40) * 0x100;
  std::vector<uint64_t> load_bases(2 * WRAP_ROUNDS, line_base);
  ordering_wrap_rounds(b, line_base, PLAIN_BASE + 0x68000, load_bases);
}

void test_ordering_wrap_xlate(Builder& b) {
  auto add = [&b](uint64_t va, uint64_t pa) {
    Mapping mapping;
    mapping.va = va;
    mapping.pa = pa;
    b.program.table.push_back(mapping);
  };

  // Give every load of X a fresh alias page, so that each waits for a walk
  std::vector<uint64_t> load_bases;
  add(WRAP_VA, WRAP_PA);
  add(WRAP_VA + 0x1000, WRAP_PA + 0x1000);
  for (unsigned alias = 0; alias < 2 * WRAP_ROUNDS; ++alias) {
    uint64_t va = WRAP_VA + (0x10 + alias) * 0x1000ull;
    add(va, WRAP_PA);
    load_bases.push_back(va);
  }
  b.context = translated_context();
  b.program.min_walks = static_cast<int>(load_bases.size());
  ordering_wrap_rounds(b, WRAP_VA, WRAP_VA + 0x1000, load_bases);
}

void test_load_load(Builder& b) {
  for (unsigned trial = 0; trial < 32; ++trial) {
    unsigned eew = 8u << b.pick(4);
    unsigned lmul_code = static_cast<unsigned>(b.pick(4));
    unsigned group = 1u << lmul_code;
    b.set(eew, lmul_code, 256);
    uint64_t base = PLAIN_BASE + 0x70000 + b.pick(0x100) * LINE_BYTES;

    // Load the same bytes twice, then a shifted line
    b.unit_load(eew, 8, base, b.chance(0.3));
    b.unit_load(eew, 16, base, b.chance(0.3));
    b.unit_load(8, 24, base + b.pick(LINE_BYTES), false);
    if (b.chance(0.3)) b.unit_store(eew, 8 + group % 8, base + LINE_BYTES * group, false);
  }
}

// Register-file writes stalled by WAW and WAR hazards
enum class Stall { WAW, WAR };

struct StallTrial {
  Stall kind = Stall::WAW;
  bool masked_access = false;
  unsigned min_latency = 0;
  size_t access = 0;
  size_t add = 0;
  std::vector<size_t> shorts;
};

// Pick register groups that no other part of the trial touches
class RegisterPicker {
 public:
  explicit RegisterPicker(Builder& builder) : builder_(builder) { used_[0] = true; }

  unsigned take(unsigned group) {
    std::vector<unsigned> free = available(group);
    unsigned reg = free[builder_.pick(free.size())];
    for (unsigned offset = 0; offset < group; ++offset) used_[reg + offset] = true;
    return reg;
  }

  std::vector<unsigned> available(unsigned group) const {
    std::vector<unsigned> free;
    for (unsigned reg = 0; reg < 32; reg += group) {
      bool clear = true;
      for (unsigned offset = 0; offset < group; ++offset) clear = clear && !used_[reg + offset];
      if (clear) free.push_back(reg);
    }
    return free;
  }

 private:
  Builder& builder_;
  bool used_[32] = {};
};

Form legal_form(IntOp operation, Form form) {
  bool no_immediate = operation == VSUB || operation == VMINU || operation == VMIN || operation == VMAXU ||
                      operation == VMAX || operation == VSBC || operation == VMSBC || operation == VMSLTU ||
                      operation == VMSLT;
  bool no_vector = operation == VRSUB || operation == VMSGTU || operation == VMSGT;
  if (form == VI && no_immediate) return VV;
  if (form == VV && no_vector) return VX;
  return form;
}

// Emit a vset whose body is one EG, then two or three ops back to back
std::vector<size_t> short_ops(Builder& b, const RegisterPicker& picker, unsigned& short_group) {
  unsigned sew, lmul_code, avl;
  if (b.chance(0.6)) {
    lmul_code = 5 + static_cast<unsigned>(b.pick(3));
    sew = 8u << b.pick(lmul_code - 4);
    avl = 1 + static_cast<unsigned>(b.pick(31));
  } else {
    lmul_code = static_cast<unsigned>(b.pick(2));
    sew = 8u << b.pick(4);
    avl = 1 + static_cast<unsigned>(b.pick(128 / sew));
  }
  short_group = group_size(lmul_code);
  b.gap_next(0);
  b.vsetivli(5, avl, enc::vtype(sew_code_of(sew), lmul_code, b.chance(0.5), b.chance(0.5)));

  static const IntOp operations[] = {VADD, VSUB,  VRSUB, VAND,  VOR,   VXOR, VSLL,   VSRL,  VSRA,
                                     VMINU, VMAX, VMERGE, VMV, VADC, VMSEQ, VMSLTU, VMADC};
  std::vector<unsigned> free = picker.available(short_group);
  std::vector<size_t> steps;
  unsigned count = 2 + static_cast<unsigned>(b.pick(2));
  for (unsigned index = 0; index < count; ++index) {
    IntOp operation = operations[b.pick(sizeof(operations) / sizeof(operations[0]))];
    Form form = legal_form(operation, static_cast<Form>(b.pick(3)));
    unsigned vd = free[b.pick(free.size())];
    unsigned vs2 = free[b.pick(free.size())];
    unsigned vs1 = form == VI ? static_cast<unsigned>(b.pick(32)) : free[b.pick(free.size())];

    // Keep a mask destination off its source groups
    bool mask_result = operation == VMSEQ || operation == VMSLTU || operation == VMADC;
    if (mask_result && (vd == vs2 || (form == VV && vd == vs1))) operation = VXOR;
    uint64_t scalar = b.random()();
    if (operation == VSLL || operation == VSRL || operation == VSRA) scalar &= 0x3F;
    bool masked = operation != VMV && b.chance(0.25);
    b.gap_next(0);
    steps.push_back(b.next_step());
    b.int_op(operation, form, vd, vs2, vs1, scalar, masked);
  }
  return steps;
}

void test_stalled_write(Builder& b) {
  std::vector<Stall> kinds;
  for (unsigned index = 0; index < STALL_TRIALS_PER_KIND; ++index) {
    kinds.push_back(Stall::WAW);
    kinds.push_back(Stall::WAR);
  }
  std::shuffle(kinds.begin(), kinds.end(), b.random());

  std::vector<StallTrial> trials;
  for (size_t trial_index = 0; trial_index < kinds.size(); ++trial_index) {
    StallTrial trial;
    trial.kind = kinds[trial_index];

    // Give every trial its own slow window
    SlowWindow window;
    window.begin = STALL_BASE + trial_index * STALL_SPAN;
    window.end = window.begin + STALL_SPAN;
    window.min_latency = 60 + static_cast<unsigned>(b.pick(340));
    window.max_latency = window.min_latency + static_cast<unsigned>(b.pick(200));
    window.max_data_gap = trial.kind == Stall::WAR ? 8 + static_cast<unsigned>(b.pick(56)) : 0;
    b.program.slow_windows.push_back(window);
    trial.min_latency = window.min_latency;

    // Choose the type of the long instruction
    unsigned sew = 8u << b.pick(4);
    unsigned lmul_code = static_cast<unsigned>(b.pick(2));
    unsigned group = group_size(lmul_code);
    unsigned vlmax = 256 * group / sew;
    uint64_t avl = b.chance(0.6) ? vlmax : 1 + b.pick(vlmax);
    uint64_t base = window.begin + b.pick(0x100 / (sew / 8)) * (sew / 8);
    bool whole = b.chance(0.25);
    trial.masked_access = !whole && b.chance(0.2);

    RegisterPicker picker(b);
    unsigned vx = picker.take(group);
    unsigned va = picker.take(group);
    unsigned vb = b.chance(0.3) ? va : picker.take(group);

    b.settle_next();
    b.set(sew, lmul_code, avl);

    // Queue up to three older slow stores so that the store of vX waits for W
    unsigned older_stores = trial.kind == Stall::WAR && b.chance(0.75) ? 1 + static_cast<unsigned>(b.pick(3)) : 0;
    for (unsigned store = 0; store < older_stores; ++store) {
      b.gap_next(0);
      b.unit_store(sew, picker.take(group), window.begin + 0x180 + store * 0x80, false);
    }

    // Start the access whose register write or read is slow
    trial.access = b.next_step();
    if (trial.kind == Stall::WAW) {
      if (whole)
        b.whole_load(group, sew, vx, base);
      else
        b.unit_load(sew, vx, base, trial.masked_access);
      b.gap_next(static_cast<int>(b.pick(window.min_latency / 2 + 1)));
    } else {
      if (whole)
        b.whole_store(group, vx, base);
      else
        b.unit_store(sew, vx, base, trial.masked_access);
      b.gap_next(static_cast<int>(b.pick(32)));
    }

    // Overwrite vX, then run the short ops at once
    trial.add = b.next_step();
    b.int_op(VADD, VV, vx, va, vb, 0, false);
    unsigned short_group = 1;
    trial.shorts = short_ops(b, picker, short_group);

    // Read vX, or reload the stored bytes, after a varying gap
    b.gap_next(b.chance(0.4) ? 0 : static_cast<int>(b.pick(window.max_latency)));
    if (trial.kind == Stall::WAR) {
      unsigned target = b.chance(0.3) ? vx : picker.take(group);
      if (whole) {
        b.whole_load(group, sew, target, base);
      } else {
        b.set(sew, lmul_code, avl);
        b.gap_next(0);
        b.unit_load(sew, target, base, false);
      }
    } else {
      unsigned choice = static_cast<unsigned>(b.pick(3));
      if (choice == 2 && short_group == 1) {
        std::vector<unsigned> free = picker.available(1);
        b.int_op(VADD, VV, free[b.pick(free.size())], vx, free[b.pick(free.size())], 0, false);
      } else if (choice == 1) {
        b.set(sew, lmul_code, avl);
        b.gap_next(0);
        b.unit_store(sew, vx, STALL_COPY_BASE + trial_index * 0x100, false);
      } else {
        b.set(sew, lmul_code, avl);
        b.gap_next(0);
        b.int_op(VXOR, VV, picker.take(group), vx, va, 0, false);
      }
    }
    trials.push_back(trial);
  }

  // Report the stalls and check that each WAW vadd waited for the load's data
  b.program.measure = [trials](const Timeline& timeline) -> std::string {
    struct Summary {
      size_t trials = 0;
      int64_t shortest = -1;
      int64_t longest = 0;
      size_t overtaken = 0;
    } summaries[2];

    for (const StallTrial& trial : trials) {
      int64_t access_dispatch = cycle_of(timeline.dispatch, trial.access);
      int64_t add_dispatch = cycle_of(timeline.dispatch, trial.add);
      int64_t add_write = cycle_of(timeline.first_write, trial.add);
      if (access_dispatch < 0 || add_dispatch < 0 || add_write < 0)
        return "the vadd of step " + std::to_string(trial.add) + " was not dispatched or never wrote";
      int64_t wait = add_write - add_dispatch;

      size_t ahead = 0;
      for (size_t step : trial.shorts) {
        int64_t write = cycle_of(timeline.first_write, step);
        if (write < 0) return "the short op of step " + std::to_string(step) + " never wrote";
        if (write < add_write) ++ahead;
      }
      bool waw = trial.kind == Stall::WAW;
      std::printf("[tb] %s step %zu: vadd dispatched at cycle %lld, first write %lld cycles later, %zu of %zu short "
                  "ops wrote before it\n",
                  waw ? "WAW" : "WAR", trial.add, static_cast<long long>(add_dispatch), static_cast<long long>(wait),
                  ahead, trial.shorts.size());

      // Data cannot arrive before the AR is accepted plus the window's shortest latency
      if (waw && !trial.masked_access && add_write < access_dispatch + static_cast<int64_t>(trial.min_latency))
        return "the vadd of step " + std::to_string(trial.add) + " wrote at cycle " + std::to_string(add_write) +
               ", before the load of step " + std::to_string(trial.access) + " could have its data";

      Summary& summary = summaries[waw ? 0 : 1];
      ++summary.trials;
      summary.shortest = summary.shortest < 0 ? wait : std::min(summary.shortest, wait);
      summary.longest = std::max(summary.longest, wait);
      if (ahead) ++summary.overtaken;
    }
    for (unsigned kind = 0; kind < 2; ++kind)
      std::printf("[tb] stalled_write %s: %zu trials, vadd write %lld to %lld cycles after dispatch, short ops ahead "
                  "of it in %zu trials\n",
                  kind == 0 ? "WAW" : "WAR", summaries[kind].trials, static_cast<long long>(summaries[kind].shortest),
                  static_cast<long long>(summaries[kind].longest), summaries[kind].overtaken);
    return "";
  };
}

void test_random(Builder& b) {
  random_program(b, 800, false);
}

void test_random_long(Builder& b) {
  random_program(b, 4000, false);
}

void test_random_xlate(Builder& b) {
  b.map_plain_table();
  b.context = translated_context();
  random_program(b, 800, true);
}

void test_random_errors(Builder& b) {
  b.program.error_rate = 0.1;
  b.map_plain_table();
  b.context = translated_context();
  random_program(b, 600, true);
}

}  // namespace

const std::map<std::string, TestBuilder>& tests() {
  static const std::map<std::string, TestBuilder> table = [] {
    std::map<std::string, TestBuilder> entries = {
      {"vset", test_vset},
      {"csr", test_csr},
      {"illegal", test_illegal},
      {"chain", test_chain},
      {"integer", test_integer},
      {"bank_conflict", test_bank_conflict},
      {"unit_stride", test_unit_stride},
      {"offgrid", test_offgrid},
      {"page_cross", test_page_cross},
      {"fault_restart", test_fault_restart},
      {"misaligned", test_misaligned},
      {"ordering", test_ordering},
      {"query", test_query},
      {"berr_pair", test_berr_pair},
      {"ff_trim", test_ff_trim},
      {"sfence", test_sfence},
      {"asid", test_asid},
      {"whole_mask", test_whole_mask},
      {"reset_alone", test_reset_alone},
      {"reset_first", test_reset_first},
      {"reset_traffic", test_reset_traffic},
      {"random", test_random},
      {"random_xlate", test_random_xlate},
      {"random_errors", test_random_errors},
      {"random_long", test_random_long},
      {"chain_timing", test_chain_timing},
      {"early_response", test_early_response},
      {"abc_loop", test_abc_loop},
      {"ordering_wrap", test_ordering_wrap},
      {"ordering_wrap_xlate", test_ordering_wrap_xlate},
      {"load_load", test_load_load},
      {"stalled_write", test_stalled_write},
      {"fp_arith", test_fp_arith},
      {"fp_reduction", test_fp_reduction},
      {"fp_eew", test_fp_eew},
      {"fp_frm", test_fp_frm},
      {"fp_nanbox", test_fp_nanbox},
      {"fp_fflags", test_fp_fflags},
      {"fp_chain", test_fp_chain},
      {"fp_age", test_fp_age},
      {"fp_estimate", test_fp_estimate},
      {"random_fp", [](Builder& b) { random_fp(b, 800, false); }},
      {"random_fp_red", [](Builder& b) { random_fp(b, 600, true); }},
      {"random_fp_reset",
       [](Builder& b) {
         b.program.resets = 4;
         b.program.dispatch_after_reset = true;
         random_fp(b, 600, false);
       }},
      {"fp16_sweep", test_fp16_sweep},
      {"fp16_estimate", test_fp16_estimate},
      {"random_fp16", [](Builder& b) { random_fp16(b, 800, false); }},
      {"random_fp16_red", [](Builder& b) { random_fp16(b, 600, true); }},
    };
    add_access_tests(entries);
    add_coalesce_tests(entries);
    add_arith_tests(entries);
    add_eew_tests(entries);
    add_datapath_tests(entries);
    add_bus_tests(entries);
    add_half_tests(entries);
    add_overlap_tests(entries);
    add_bank_tests(entries);
    add_zvbb_tests(entries);
    add_block_tests(entries);
    add_zvkned_tests(entries);
    add_zvkned_flow_tests(entries);
    add_misal_tests(entries);
    add_misal_flow_tests(entries);
    add_prefetch_tests(entries);
    add_slot_tests(entries);
    add_slot_pipe_tests(entries);
    return entries;
  }();
  return table;
}

}  // namespace tb
