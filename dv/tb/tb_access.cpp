// Strided, indexed and segment access tests
#include <algorithm>
#include <cstdio>
#include <string>

#include "tb_program.h"

namespace tb {

namespace {

constexpr uint64_t ACCESS_BASE = PLAIN_BASE + 0xC0000ull;
constexpr uint64_t FAULT_PAIR_VA = 0x00300000ull;
constexpr uint64_t FAULT_PAIR_PA = 0x80C00000ull;
constexpr uint64_t RATE_BASE = PLAIN_BASE + 0xC0000ull;
constexpr uint64_t RATE_SPACING = 0x10000ull;
constexpr uint64_t RATE_INDEX_MASK = 0xFFFCull;
constexpr unsigned RATE_LOADS = 3;
constexpr double RATE_LIMIT = 0.5;
constexpr unsigned FF_ELEMENT = 37;
constexpr unsigned STRIDE_REG = 13;
constexpr uint64_t COALESCE_BASE = PLAIN_BASE + 0xE0000ull;
constexpr uint64_t COALESCE_SPACING = 0x1000ull;
constexpr unsigned COALESCE_WIDTHS = 4;

unsigned log2_of(unsigned value) {
  return static_cast<unsigned>(__builtin_ctz(value));
}

int lmul_log_of(unsigned lmul_code) {
  return lmul_code < 4 ? static_cast<int>(lmul_code) : static_cast<int>(lmul_code) - 8;
}

unsigned lmul_code_of(int lmul_log) {
  return static_cast<unsigned>(lmul_log & 7);
}

unsigned regs_of(int emul_log) {
  return emul_log > 0 ? 1u << std::min(emul_log, 3) : 1u;
}

uint64_t vlmax_of(unsigned sew, unsigned lmul_code) {
  int lmul_log = lmul_log_of(lmul_code);
  return lmul_log >= 0 ? (256u << lmul_log) / sew : (256u >> -lmul_log) / sew;
}

bool vtype_legal(unsigned sew, unsigned lmul_code) {
  int lmul_log = lmul_log_of(lmul_code);
  return lmul_code != 4 && (lmul_log >= 0 || sew <= (64u >> -lmul_log));
}

// Map a page and make the next one fault, with a fix for the first trap when asked
uint64_t fault_boundary(Builder& b, unsigned pair, bool fixable) {
  uint64_t va = FAULT_PAIR_VA + pair * 0x2000ull;
  Mapping page;
  page.va = va;
  page.pa = FAULT_PAIR_PA + pair * 0x2000ull;
  b.program.table.push_back(page);
  Mapping fault;
  fault.kind = Mapping::PAGE_FAULT;
  fault.va = va + 0x1000;
  b.program.table.push_back(fault);
  if (fixable) {
    Mapping fix;
    fix.va = va + 0x1000;
    fix.pa = page.pa + 0x1000;
    b.program.fixes.push_back(fix);
  }
  return va + 0x1000;
}

}  // namespace

// Builders

void Builder::strided(bool store, unsigned eew, unsigned reg, uint64_t base, unsigned stride_reg, int64_t stride,
                      bool masked, unsigned fields) {
  emit(enc::access(store, fields - 1, 2, stride_reg, masked, enc::width_code(eew), reg), base,
       stride_reg ? static_cast<uint64_t>(stride) : 0);
}

void Builder::indexed(bool store, bool ordered, unsigned index_eew, unsigned reg, unsigned vs2, uint64_t base,
                      bool masked, unsigned fields) {
  emit(enc::access(store, fields - 1, ordered ? 3 : 1, vs2, masked, enc::width_code(index_eew), reg), base);
}

void Builder::segment(bool store, unsigned fields, unsigned eew, unsigned reg, uint64_t base, bool masked,
                      bool fault_first) {
  emit(enc::access(store, fields - 1, 0, fault_first ? 0x10 : 0, masked, enc::width_code(eew), reg), base);
}

// Clip an index group to a range under the index EEW, then return to the data type
void Builder::limit_indices(unsigned index_eew, unsigned vs2, uint64_t avl, uint64_t mask, unsigned sew,
                            unsigned lmul_code) {
  int index_emul = static_cast<int>(log2_of(index_eew)) - static_cast<int>(log2_of(sew)) + lmul_log_of(lmul_code);
  if (index_emul < -3 || index_emul > 3) return;
  set(index_eew, lmul_code_of(index_emul), avl);
  int_op(VAND, VX, vs2, vs2, 0, mask, false);
  set(sew, lmul_code, avl);
}

// Random strided, indexed and segment accesses

void random_access(Builder& b, unsigned sew, unsigned lmul_code, bool translate) {
  int lmul_log = lmul_log_of(lmul_code);
  int sew_log = static_cast<int>(log2_of(sew / 8));
  unsigned kind = static_cast<unsigned>(b.pick(7));
  bool indexed = kind == 2 || kind == 3;
  bool strided = kind <= 1;
  bool store = kind == 1 || kind == 3 || kind == 5;
  bool fault_first = kind == 6;
  bool masked = b.chance(0.3);
  unsigned fields = kind >= 4 ? 2 + static_cast<unsigned>(b.pick(7)) : (b.chance(0.3) ? 2 + static_cast<unsigned>(b.pick(7)) : 1);

  // Prefer an EEW whose groups are legal under the current type
  std::vector<unsigned> legal;
  for (int eew_log = 0; eew_log < 4; ++eew_log) {
    int emul = eew_log - sew_log + lmul_log;
    int data_emul = indexed ? lmul_log : emul;
    if (emul >= -3 && emul <= 3 && fields * regs_of(data_emul) <= 8) legal.push_back(8u << eew_log);
  }
  if (legal.empty() && fields > 1) {
    fields = 1;
    for (int eew_log = 0; eew_log < 4; ++eew_log) {
      int emul = eew_log - sew_log + lmul_log;
      if (emul >= -3 && emul <= 3) legal.push_back(8u << eew_log);
    }
  }
  unsigned eew = legal.empty() || b.chance(0.03) ? 8u << b.pick(4) : legal[b.pick(legal.size())];
  int eew_emul = static_cast<int>(log2_of(eew / 8)) - sew_log + lmul_log;
  int data_emul = indexed ? lmul_log : eew_emul;
  unsigned data_bytes = indexed ? sew / 8 : eew / 8;

  // Place the data group, and the index group away from a load destination
  unsigned regs = regs_of(data_emul);
  unsigned span = std::min(32u, fields * regs);
  unsigned reg = regs * static_cast<unsigned>(b.pick((32 - span) / regs + 1));
  if (!store && masked && reg == 0) reg = regs + span <= 32 ? regs : reg;
  if (b.chance(0.03)) reg = static_cast<unsigned>(b.pick(32));
  unsigned index_regs = regs_of(eew_emul);
  unsigned vs2 = index_regs * static_cast<unsigned>(b.pick(32 / index_regs));
  for (unsigned attempt = 0; indexed && !store && attempt < 8 && b.chance(0.95); ++attempt) {
    if (vs2 + index_regs <= reg || reg + span <= vs2) break;
    vs2 = index_regs * static_cast<unsigned>(b.pick(32 / index_regs));
  }

  // Pick the base and stride
  uint64_t base;
  if (!translate)
    base = PLAIN_BASE + b.pick(PLAIN_SIZE - 0x11000);
  else if (indexed)
    base = PAGE4K_VA + b.pick(0x3000);
  else
    base = PAGE4K_VA + (1 + b.pick(PAGE4K_COUNT + 3)) * 0x1000ull - 0x100 + b.pick(0x200);
  if (!b.chance(0.03)) base &= ~static_cast<uint64_t>(data_bytes - 1);
  int64_t segment_bytes = static_cast<int64_t>(fields * data_bytes);
  unsigned stride_reg = STRIDE_REG;
  int64_t stride = 0;
  switch (b.pick(6)) {
    case 0: stride_reg = 0; break;
    case 1: stride = 0; break;
    case 2: stride = segment_bytes * static_cast<int64_t>(1 + b.pick(4)); break;
    case 3: stride = -segment_bytes * static_cast<int64_t>(1 + b.pick(4)); break;
    case 4: stride = static_cast<int64_t>(64 * (1 + b.pick(80))); break;
    default: stride = static_cast<int64_t>(data_bytes) * (static_cast<int64_t>(b.pick(17)) - 8); break;
  }
  if (b.chance(0.03)) stride += 1;

  if (indexed) {
    uint64_t avl = b.chance(0.3) ? 1000 : b.pick(vlmax_of(sew, lmul_code) + 1);
    uint64_t mask = (translate ? 0x7FFFull : 0xFFFFull) & ~static_cast<uint64_t>(b.chance(0.03) ? 0 : data_bytes - 1);
    b.limit_indices(eew, vs2, avl, mask, sew, lmul_code);
    b.indexed(store, b.chance(0.5), eew, reg, vs2, base, masked, fields);
  } else if (strided) {
    b.strided(store, eew, reg, base, stride_reg, stride, masked, fields);
  } else {
    b.segment(store, fields, eew, reg, base, masked, fault_first);
  }
}

namespace {

// Load eight-field segments across a faulting page at each EEW, then resume from vstart
void test_segment_restart(Builder& b) {
  b.map_plain_table();
  b.context = translated_context();
  unsigned pair = 0;
  for (unsigned eew : {8u, 16u, 32u, 64u}) {
    uint64_t vlmax = 256 / eew;
    uint64_t bytes = eew / 8;
    b.set(eew, 0, vlmax);

    // Put fields 0 to k - 1 of segment s before the boundary and the rest after it
    uint64_t boundary = fault_boundary(b, pair++, true);
    uint64_t segment = 1 + b.pick(vlmax - 2);
    uint64_t split = 1 + b.pick(7);
    b.segment(false, 8, eew, 8, boundary - segment * 8 * bytes - split * bytes, eew == 16);
    b.int_op(VADD, VV, 16, 8, 15, 0, false);

    // Store the fields back across another boundary, faulted and resumed too
    boundary = fault_boundary(b, pair++, true);
    segment = 1 + b.pick(vlmax - 2);
    b.segment(true, 8, eew, 8, boundary - segment * 8 * bytes - (1 + b.pick(7)) * bytes, eew == 32);
    b.unit_load(eew, 24, boundary - 8 * bytes, false);
  }
  // Straddle with a strided segment load and an indexed segment store too
  b.set(16, 0, 16);
  uint64_t boundary = fault_boundary(b, pair++, true);
  b.strided(false, 16, 8, boundary - 5 * 24 - 4, STRIDE_REG, 24, false, 4);
  b.whole_store(4, 8, PAGE4K_VA + 0x2000);
  b.set(32, 0, 8);
  boundary = fault_boundary(b, pair++, true);
  b.int_op(VMV, VX, 24, 0, 0, 0x1F8, false);
  b.indexed(true, true, 32, 12, 24, boundary - 0x200, false, 3);

  // Count only the unmasked pairs, because v0 can leave every segment past the boundary inactive
  b.program.min_restarts = static_cast<int>(pair) - 2;
}

// Trim fault-only-first loads at element 37 and trap them at element 0
void test_ff_element(Builder& b) {
  b.map_plain_table();
  b.context = translated_context();
  uint64_t boundary = fault_boundary(b, 0, false);
  const unsigned lmul_codes[] = {1, 2, 3, 3};
  for (unsigned index = 0; index < 4; ++index) {
    unsigned eew = 8u << index;
    unsigned lmul_code = lmul_codes[index];
    uint64_t element = std::min<uint64_t>(FF_ELEMENT, vlmax_of(eew, lmul_code) - 12);
    b.set(eew, lmul_code, 1000);
    b.unit_load(eew, 8, boundary - element * (eew / 8), false, true);
    b.csr_read(csr_number::VL);
    b.int_op(VADD, VV, 16, 8, 8, 0, false);
    b.set(eew, lmul_code, 1000);
    b.unit_load(eew, 8, boundary, false, true);
    b.csr_read(csr_number::VL);
    b.unit_load(eew, 8, boundary - element * (eew / 8), true, true);
  }

  // Do the same with two-field segments
  b.set(8, 1, 64);
  b.segment(false, 2, 8, 8, boundary - 2 * FF_ELEMENT, false, true);
  b.csr_read(csr_number::VL);
  b.set(8, 1, 64);
  b.segment(false, 2, 8, 8, boundary, false, true);
  b.csr_read(csr_number::VL);
}

enum class StrideKind { X0, ZeroRegister, Negative };

void strided_program(Builder& b, StrideKind kind) {
  for (unsigned eew : {8u, 16u, 32u, 64u}) {
    for (unsigned lmul_code : {5u, 6u, 7u, 0u, 1u, 2u, 3u}) {
      if (!vtype_legal(eew, lmul_code)) continue;
      unsigned regs = regs_of(lmul_log_of(lmul_code));
      uint64_t vlmax = vlmax_of(eew, lmul_code);
      uint64_t bytes = eew / 8;
      b.set(eew, lmul_code, b.chance(0.3) ? vlmax : b.pick(vlmax + 1));
      uint64_t base = ACCESS_BASE + 0x1000 + b.pick(0x800) * bytes;
      unsigned stride_reg = kind == StrideKind::X0 ? 0 : STRIDE_REG;
      int64_t stride = kind == StrideKind::Negative ? -static_cast<int64_t>(bytes * (1 + b.pick(8))) : 0;
      bool masked = b.chance(0.5);
      unsigned vd = regs * (1 + static_cast<unsigned>(b.pick(32 / regs - 1)));
      if (b.chance(0.2)) b.write_vstart(b.pick(vlmax));
      b.strided(false, eew, vd, base, stride_reg, stride, masked);
      b.strided(true, eew, vd, base + 0x8000, stride_reg, stride, masked);
      b.unit_load(eew, vd, base + 0x8000 - (kind == StrideKind::Negative ? 8 * bytes : 0), false);

      // Add a two-field segment when the group allows it
      if (regs <= 4) {
        int64_t segment_stride = kind == StrideKind::Negative ? -static_cast<int64_t>(2 * bytes * (1 + b.pick(3))) : 0;
        unsigned reg = 2 * regs * static_cast<unsigned>(b.pick(32 / (2 * regs)));
        if (reg == 0 && masked) reg = 2 * regs;
        b.strided(false, eew, reg, base + 0x100, stride_reg, segment_stride, masked, 2);
        b.strided(true, eew, reg, base + 0x9000, stride_reg, segment_stride, masked, 2);
      }
    }
  }

  // Cross 4 KB pages downwards when the stride is negative
  if (kind != StrideKind::Negative) return;
  b.map_plain_table();
  b.context = translated_context();
  b.set(32, 3, 64);
  b.strided(false, 32, 8, PAGE4K_VA + 0x3010, STRIDE_REG, -64, false);
  b.strided(true, 32, 8, PAGE4K_VA + 0x5020, STRIDE_REG, -96, true);
  b.strided(false, 32, 16, PAGE4K_VA + 0x5020, STRIDE_REG, -96, false);
}

void test_stride_x0(Builder& b) {
  strided_program(b, StrideKind::X0);
}

void test_stride_zero_reg(Builder& b) {
  strided_program(b, StrideKind::ZeroRegister);
}

void test_stride_negative(Builder& b) {
  strided_program(b, StrideKind::Negative);
}

// Use 64-bit indices at SEW 8, with the index group up to eight times the data group
void test_index64_sew8(Builder& b) {
  for (unsigned lmul_code : {0u, 7u, 6u, 5u}) {
    uint64_t vlmax = vlmax_of(8, lmul_code);
    for (unsigned trial = 0; trial < 3; ++trial) {
      uint64_t base = ACCESS_BASE + b.pick(0x100) * 64;
      uint64_t avl = trial == 0 ? vlmax : 1 + b.pick(vlmax);
      b.limit_indices(64, 16, avl, 0xFFF, 8, lmul_code);
      b.indexed(false, false, 64, 1, 16, base, false);
      b.indexed(false, true, 64, 2, 16, base, true);
      b.indexed(true, false, 64, 1, 16, base + 0x2000, false);
      b.indexed(true, true, 64, 2, 16, base + 0x2000, true);
      b.unit_load(8, 3, base + 0x2000, false);
    }
  }

  // An index EMUL of 16 is illegal
  b.set(8, 1, 64);
  b.indexed(false, false, 64, 2, 16, ACCESS_BASE, false);
  b.set(8, 0, 32);
  b.indexed(false, true, 64, 1, 20, ACCESS_BASE, false);
}

// Store through repeated unordered indices, then load those bytes
void test_index_duplicates(Builder& b) {
  struct Shape {
    unsigned sew, lmul_code, index_eew;
    uint64_t mask;
  };
  const Shape shapes[] = {{32, 3, 32, 0x1C}, {8, 0, 8, 0x07}, {16, 1, 64, 0x0E}, {64, 2, 16, 0x18}, {32, 7, 8, 0x0C}};
  for (unsigned round = 0; round < 2; ++round) {
    for (const Shape& shape : shapes) {
      uint64_t vlmax = vlmax_of(shape.sew, shape.lmul_code);
      uint64_t base = ACCESS_BASE + 0x4000 + b.pick(0x40) * 64;
      b.limit_indices(shape.index_eew, 8, vlmax, shape.mask, shape.sew, shape.lmul_code);
      b.indexed(true, false, shape.index_eew, 16, 8, base, round == 1);
      b.unit_load(shape.sew, 24, base, false);
      b.indexed(false, false, shape.index_eew, 24, 8, base, false);
    }
  }
}

// Run ordered and unordered indexed accesses over a few lines
void test_index_order(Builder& b) {
  for (unsigned trial = 0; trial < 32; ++trial) {
    unsigned sew = 8u << b.pick(4);
    unsigned lmul_code;
    do lmul_code = static_cast<unsigned>(b.pick(8)); while (!vtype_legal(sew, lmul_code) || lmul_code == 3);
    unsigned index_eew;
    int index_emul;
    do {
      index_eew = 8u << b.pick(4);
      index_emul = static_cast<int>(log2_of(index_eew)) - static_cast<int>(log2_of(sew)) + lmul_log_of(lmul_code);
    } while (index_emul < -3 || index_emul > 3);
    uint64_t avl = b.chance(0.5) ? 1000 : 1 + b.pick(vlmax_of(sew, lmul_code));
    uint64_t base = ACCESS_BASE + 0x8000 + b.pick(0x100) * 64;
    bool masked = b.chance(0.4);
    b.limit_indices(index_eew, 8, avl, 0xFF & ~static_cast<uint64_t>(sew / 8 - 1), sew, lmul_code);
    b.indexed(false, true, index_eew, 16, 8, base, masked);
    b.indexed(true, true, index_eew, 16, 8, base + 0x4000, masked);
    b.indexed(false, false, index_eew, 24, 8, base + 0x4000, masked);
    b.indexed(true, false, index_eew, 24, 8, base + 0x8000, masked);
    unsigned regs = regs_of(lmul_log_of(lmul_code));
    if (regs <= 2) {
      unsigned fields = 2 + static_cast<unsigned>(b.pick(8 / regs - 1));
      b.indexed(false, true, index_eew, 16, 8, base, masked, fields);
      b.indexed(true, true, index_eew, 16, 8, base + 0x4000, masked, fields);
    }
  }
}

// Fault at a later field of a segment
void test_segment_field_fault(Builder& b) {
  b.map_plain_table();
  b.context = translated_context();
  uint64_t boundary = fault_boundary(b, 0, false);
  uint64_t out = PAGE4K_VA + 0x1000;

  // Unit-stride, fields 2 and 3 of segment 3 on the faulting page
  b.set(32, 0, 8);
  b.segment(false, 4, 32, 8, boundary - 3 * 16 - 8, false);
  b.whole_store(4, 8, out);
  b.segment(true, 4, 32, 16, boundary - 3 * 16 - 8, false);

  // Strided, field 1 of segment 5 on the faulting page
  b.set(16, 0, 16);
  b.strided(false, 16, 4, boundary - 5 * 64 - 2, STRIDE_REG, 64, false, 3);
  b.whole_store(4, 4, out + 0x200);
  b.strided(true, 16, 20, boundary - 5 * 64 - 2, STRIDE_REG, 64, false, 3);

  // Indexed, every segment at one address, from vstart 5
  b.set(16, 0, 16);
  b.int_op(VMV, VX, 24, 0, 0, 0xFE, false);
  b.write_vstart(5);
  b.indexed(false, false, 16, 2, 24, boundary - 0x100, false, 2);
  b.whole_store(2, 2, out + 0x400);
  b.write_vstart(5);
  b.indexed(true, true, 16, 12, 24, boundary - 0x100, false, 2);
}

// Measure vluxei32.v at m8 with random indices over 64 KB against the fixed memory
void test_vluxei32_rate(Builder& b) {
  b.program.fixed_memory = true;
  b.program.query_rate = 0.0;
  b.set(32, 3, 64);
  b.int_op(VAND, VX, 8, 8, 0, RATE_INDEX_MASK, false);

  // Run the loads back to back from a quiet unit into three destinations
  std::vector<size_t> loads;
  const unsigned destinations[RATE_LOADS] = {16, 24, 0};
  b.settle_next();
  for (unsigned load = 0; load < RATE_LOADS; ++load) {
    if (load) b.gap_next(0);
    loads.push_back(b.next_step());
    b.indexed(false, false, 32, destinations[load], 8, RATE_BASE + load * RATE_SPACING, false);
  }

  b.program.measure = [loads](const Timeline& timeline) -> std::string {
    std::vector<uint64_t> writes;
    for (const auto& [step, cycle] : timeline.writes)
      if (std::find(loads.begin(), loads.end(), step) != loads.end()) writes.push_back(cycle);
    auto dispatched = timeline.dispatch.find(loads.front());
    const uint64_t elements = 64ull * RATE_LOADS;
    const uint64_t egs = elements / 4;
    if (dispatched == timeline.dispatch.end() || writes.size() != egs)
      return "the indexed loads made " + std::to_string(writes.size()) + " of " + std::to_string(egs) +
             " register-file writes";
    std::sort(writes.begin(), writes.end());

    // Take the steady rate between the first and the last EG write, and the whole run for reference
    uint64_t span = writes.back() - writes.front();
    uint64_t total = writes.back() - dispatched->second;
    double steady = span ? static_cast<double>(elements - 4) / static_cast<double>(span) : 0.0;
    double overall = total ? static_cast<double>(elements) / static_cast<double>(total) : 0.0;
    unsigned reads = 0;
    for (const BusEvent& event : timeline.bus)
      reads += event.channel == Channel::AR && event.address >= RATE_BASE &&
               event.address < RATE_BASE + RATE_LOADS * RATE_SPACING;
    std::printf("[tb] vluxei32_rate: %llu elements, %u AR, first write %llu cycles after dispatch, %llu cycles "
                "first to last write\n",
                static_cast<unsigned long long>(elements), reads,
                static_cast<unsigned long long>(writes.front() - dispatched->second),
                static_cast<unsigned long long>(span));
    std::printf("[tb] vluxei32_rate: %.3f elements per cycle sustained, %.3f from dispatch, limit %.2f\n", steady,
                overall, RATE_LIMIT);
    if (steady < RATE_LIMIT)
      return "vluxei32.v sustained " + std::to_string(steady) + " elements per cycle, less than 0.5";
    return "";
  };
}

// Count the bursts of strided accesses whose stride is the element size, which fill whole lines
void test_stride_coalesce(Builder& b) {
  b.program.query_rate = 0.0;
  const unsigned widths[COALESCE_WIDTHS] = {8, 16, 32, 64};
  for (unsigned width = 0; width < COALESCE_WIDTHS; ++width) {
    uint64_t base = COALESCE_BASE + width * COALESCE_SPACING;
    b.set(widths[width], 3, 1000);
    b.strided(false, widths[width], 8, base, STRIDE_REG, widths[width] / 8, false);
    b.strided(true, widths[width], 8, base + COALESCE_SPACING / 2, STRIDE_REG, widths[width] / 8, false);
  }

  // Expect one burst per line, as a unit-stride access of the same group makes
  b.program.measure = [](const Timeline& timeline) -> std::string {
    const unsigned lines = 256 / 64;
    for (unsigned width = 0; width < COALESCE_WIDTHS; ++width) {
      uint64_t load_base = COALESCE_BASE + width * COALESCE_SPACING;
      uint64_t store_base = load_base + COALESCE_SPACING / 2;
      unsigned reads = 0;
      unsigned writes = 0;
      for (const BusEvent& event : timeline.bus) {
        reads += event.channel == Channel::AR && event.address >= load_base && event.address < load_base + 256;
        writes += event.channel == Channel::AW && event.address >= store_base && event.address < store_base + 256;
      }
      std::printf("[tb] stride_coalesce: EEW %u, %u AR and %u AW over %u lines\n", 8u << width, reads, writes,
                  lines);
      if (reads != lines || writes != lines)
        return "strided accesses at EEW " + std::to_string(8u << width) + " made " + std::to_string(reads) +
               " AR and " + std::to_string(writes) + " AW bursts over " + std::to_string(lines) + " lines";
    }
    return "";
  };
}

// Give indexed accesses an empty body (vl 0, or vstart at or past vl) behind loads of other registers
void test_index_empty_body(Builder& b) {
  // Move a masked access's index group off v0
  b.avoid_two_eews = true;
  for (unsigned trial = 0; trial < 32; ++trial) {
    unsigned index_eew = 8u << b.pick(4);
    unsigned sew = 8u << b.pick(4);
    unsigned vs2 = 8 * static_cast<unsigned>(b.pick(2));
    b.set(8, 3, 256);
    b.unit_load(8, 16, ACCESS_BASE + b.pick(0x100) * 64, false);
    b.unit_load(8, 24, ACCESS_BASE + 0x4000 + b.pick(0x100) * 64, false);
    b.set(sew, 0, trial % 2 ? 0 : 1 + b.pick(8));
    b.write_vstart(trial % 2 ? b.pick(256) : 8 + b.pick(248));
    b.indexed(b.chance(0.5), b.chance(0.5), index_eew, 4, vs2, ACCESS_BASE + 0x8000, b.chance(0.5),
              1 + static_cast<unsigned>(b.pick(3)));
    b.csr_read(csr_number::VSTART);
    b.int_op(VADD, VV, 2, 4, 6, 0, false);
  }
}

// Chain a vadd on the last field of a segment load, which needs progress by rows
void test_segment_chain(Builder& b) {
  b.program.fixed_memory = true;
  std::vector<std::pair<size_t, size_t>> pairs;
  for (unsigned fields = 2; fields <= 4; ++fields) {
    b.settle_next();
    b.set(32, 1, 16);
    size_t load = b.next_step();
    b.segment(false, fields, 32, 8, ACCESS_BASE + fields * 0x400, false);
    size_t add = b.next_step();
    unsigned last_field = 8 + 2 * (fields - 1);
    b.int_op(VADD, VV, 24, last_field, last_field, 0, false);
    pairs.emplace_back(load, add);
  }

  // Require the vadd's first write before the load's last one
  b.program.measure = [pairs](const Timeline& timeline) -> std::string {
    for (const auto& pair : pairs) {
      uint64_t load_last = 0;
      uint64_t add_first = UINT64_MAX;
      for (const auto& [step, cycle] : timeline.writes) {
        if (step == pair.first) load_last = std::max(load_last, cycle);
        if (step == pair.second) add_first = std::min(add_first, cycle);
      }
      if (load_last == 0 || add_first == UINT64_MAX) return "a segment load or its vadd made no register-file write";
      std::printf("[tb] segment_chain: load step %zu last write at cycle %llu, vadd step %zu first write at cycle %llu\n",
                  pair.first, static_cast<unsigned long long>(load_last), pair.second,
                  static_cast<unsigned long long>(add_first));
      if (add_first >= load_last) return "the vadd on the last field did not chain on the segment load";
    }
    return "";
  };
}

// Measure the register-file write rate of segment and pitched strided loads against the fixed memory
void test_row_rate(Builder& b) {
  struct RateCase {
    unsigned eew;
    unsigned lmul_code;
    unsigned vl;
    unsigned fields;
    unsigned stride;
  };
  const RateCase cases[] = {
      {8, 1, 64, 3, 0},  {8, 2, 128, 2, 0}, {16, 1, 32, 4, 0}, {32, 1, 16, 4, 0},
      {32, 2, 32, 2, 0}, {64, 0, 4, 8, 0},  {32, 2, 32, 1, 16},
  };
  std::vector<std::pair<size_t, RateCase>> loads;
  b.program.fixed_memory = true;
  b.program.query_rate = 0.0;
  uint64_t base = RATE_BASE;
  for (const RateCase& rate_case : cases) {
    b.set(rate_case.eew, rate_case.lmul_code, rate_case.vl);
    b.settle_next();
    loads.emplace_back(b.next_step(), rate_case);
    if (rate_case.stride)
      b.strided(false, rate_case.eew, 8, base, STRIDE_REG, rate_case.stride, false, rate_case.fields);
    else
      b.segment(false, rate_case.fields, rate_case.eew, 8, base, false);
    base += 0x1000;
  }

  // Report EG writes per cycle between each load's first and last write
  b.program.measure = [loads](const Timeline& timeline) -> std::string {
    for (const auto& [step, rate_case] : loads) {
      unsigned egs = rate_case.fields * std::max(1u, rate_case.vl * rate_case.eew / 128);
      auto first = timeline.first_write.find(step);
      auto last = timeline.last_write.find(step);
      auto count = timeline.write_count.find(step);
      auto dispatched = timeline.dispatch.find(step);
      if (first == timeline.first_write.end() || last == timeline.last_write.end() ||
          count == timeline.write_count.end() || dispatched == timeline.dispatch.end() || count->second != egs)
        return "a load of EEW " + std::to_string(rate_case.eew) + " and " + std::to_string(rate_case.fields) +
               " fields did not make its " + std::to_string(egs) + " register-file writes";
      uint64_t span = last->second - first->second;
      std::printf("[tb] row_rate: EEW %u, %u fields, stride %u: %u EG writes in %llu cycles, %.2f EG per cycle, "
                  "first write %llu cycles after dispatch\n",
                  rate_case.eew, rate_case.fields, rate_case.stride ? rate_case.stride : rate_case.fields * rate_case.eew / 8,
                  egs, static_cast<unsigned long long>(span + 1),
                  static_cast<double>(egs) / static_cast<double>(span + 1),
                  static_cast<unsigned long long>(first->second - dispatched->second));
    }
    return "";
  };
}

void test_random_access(Builder& b) {
  random_program(b, 800, false, ArithMix::NONE, true);
}

void test_random_access_xlate(Builder& b) {
  b.map_plain_table();
  b.context = translated_context();
  random_program(b, 800, true, ArithMix::NONE, true);
}

void test_random_access_errors(Builder& b) {
  b.program.error_rate = 0.1;
  b.map_plain_table();
  b.context = translated_context();
  random_program(b, 600, true, ArithMix::NONE, true);
}

void test_reset_access(Builder& b) {
  b.program.resets = 4;
  b.map_plain_table();
  b.context = translated_context();
  random_program(b, 600, true, ArithMix::NONE, true);
}

}  // namespace

void add_access_tests(std::map<std::string, TestBuilder>& table) {
  table["segment_restart"] = test_segment_restart;
  table["ff_element"] = test_ff_element;
  table["stride_x0"] = test_stride_x0;
  table["stride_zero_reg"] = test_stride_zero_reg;
  table["stride_negative"] = test_stride_negative;
  table["index64_sew8"] = test_index64_sew8;
  table["index_duplicates"] = test_index_duplicates;
  table["index_order"] = test_index_order;
  table["segment_field_fault"] = test_segment_field_fault;
  table["vluxei32_rate"] = test_vluxei32_rate;
  table["random_access"] = test_random_access;
  table["random_access_xlate"] = test_random_access_xlate;
  table["random_access_errors"] = test_random_access_errors;
  table["reset_access"] = test_reset_access;
  table["index_empty_body"] = test_index_empty_body;
  table["segment_chain"] = test_segment_chain;
  table["stride_coalesce"] = test_stride_coalesce;
  table["row_rate"] = test_row_rate;
}

}  // namespace tb
