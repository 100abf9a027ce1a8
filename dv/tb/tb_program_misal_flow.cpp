// Misaligned element rates and random streams
#include <algorithm>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "tb_program.h"

namespace tb {

namespace {

constexpr unsigned M1 = 0, M8 = 3;
constexpr unsigned STRIDE_REG = 13;
constexpr unsigned SCALAR_REG = 11;
constexpr unsigned VMUL = 0x25, VMUNARY0 = 0x14, VID = 0x11;

constexpr uint64_t RATE_BASE = PLAIN_BASE + 0x60000ull;
constexpr uint64_t RATE_GATHER_BASE = PLAIN_BASE + 0x80000ull;
constexpr uint64_t RATE_BOUND = 12;
constexpr uint64_t OFFSET_RATE_BASE = PLAIN_BASE + 0x64000ull;
constexpr uint64_t PAGE_BYTES = 0x1000ull;

constexpr uint64_t STREAM_BASE = PLAIN_BASE + 0x10000ull;
constexpr uint64_t STREAM_PAGES = 0xC0;
constexpr uint64_t ADDRESS_LIMIT = 1ull << 40;
constexpr unsigned STRADDLE_STEPS = 700;
constexpr uint64_t STRADDLE_MIN = 200;

// Page pairs of the translated stream, each with its own kind of first or second page
constexpr uint64_t PAIR_VA = 0x00200000ull;
constexpr uint64_t PAIR_PA = 0x80A00000ull;
enum class PairKind { FIXED_LATER, READ_ONLY, READ_ONLY_FIRST, USER, USER_FIRST, ACCESS_FAULT, PAGE_FAULT };
constexpr PairKind PAIR_KINDS[] = {
    PairKind::FIXED_LATER, PairKind::FIXED_LATER, PairKind::FIXED_LATER, PairKind::FIXED_LATER, PairKind::READ_ONLY,
    PairKind::READ_ONLY_FIRST, PairKind::USER, PairKind::USER_FIRST, PairKind::ACCESS_FAULT, PairKind::PAGE_FAULT,
};
constexpr unsigned PAIR_COUNT = sizeof(PAIR_KINDS) / sizeof(PAIR_KINDS[0]);

int lmul_log_of(unsigned lmul_code) {
  return lmul_code < 4 ? static_cast<int>(lmul_code) : static_cast<int>(lmul_code) - 8;
}

unsigned lmul_code_of(int lmul_log) {
  return static_cast<unsigned>(lmul_log & 7);
}

int log2_of(unsigned value) {
  return __builtin_ctz(value);
}

unsigned regs_of(int emul_log) {
  return emul_log > 0 ? 1u << emul_log : 1u;
}

uint64_t vlmax_of(unsigned sew, unsigned lmul_code) {
  int lmul_log = lmul_log_of(lmul_code);
  return lmul_log >= 0 ? (256ull << lmul_log) / sew : (256ull >> -lmul_log) / sew;
}

bool vtype_legal(unsigned sew, int lmul_log) {
  return lmul_log >= -3 && lmul_log <= 3 && (lmul_log >= 0 || sew <= (64u >> -lmul_log));
}

// Rates

struct RatePair {
  std::string name;
  size_t aligned;
  size_t misaligned;
  bool store;
  bool bounded;
};

struct RateRun {
  std::string name;
  size_t step;
  uint64_t elements;
  unsigned elements_per_eg;
};

// Issue an aligned and a misaligned unit-stride access of the same length, each from a quiet unit
RatePair unit_pair(Builder& b, const std::string& name, bool store, uint64_t aligned_base, uint64_t misaligned_base,
                   bool bounded) {
  RatePair pair{name, 0, 0, store, bounded};
  b.settle_next();
  pair.aligned = b.next_step();
  if (store)
    b.unit_store(32, 8, aligned_base, false);
  else
    b.unit_load(32, 8, aligned_base, false);
  b.settle_next();
  pair.misaligned = b.next_step();
  if (store)
    b.unit_store(32, 8, misaligned_base, false);
  else
    b.unit_load(32, 16, misaligned_base, false);
  return pair;
}

// Touch one page so that its translation is cached before a measured pair
void warm_page(Builder& b, uint64_t va) {
  b.set(8, M1, 1);
  b.unit_load(8, 24, va, false);
  b.set(32, M8, 64);
}

std::string report_pair(const Timeline& timeline, const RatePair& pair) {
  const auto& events = pair.store ? timeline.last_write_response : timeline.last_write;
  int64_t aligned_dispatch = cycle_of(timeline.dispatch, pair.aligned);
  int64_t misaligned_dispatch = cycle_of(timeline.dispatch, pair.misaligned);
  int64_t aligned_end = cycle_of(events, pair.aligned);
  int64_t misaligned_end = cycle_of(events, pair.misaligned);
  if (aligned_dispatch < 0 || misaligned_dispatch < 0 || aligned_end < 0 || misaligned_end < 0)
    return pair.name + ": an access has no dispatch or no last " + (pair.store ? "B" : "EG write");
  if (!pair.store) {
    auto aligned_writes = timeline.write_count.find(pair.aligned);
    auto misaligned_writes = timeline.write_count.find(pair.misaligned);
    if (aligned_writes == timeline.write_count.end() || misaligned_writes == timeline.write_count.end() ||
        aligned_writes->second != 16 || misaligned_writes->second != 16)
      return pair.name + ": a load did not make its 16 EG writes";
  }

  int64_t aligned = aligned_end - aligned_dispatch;
  int64_t misaligned = misaligned_end - misaligned_dispatch;
  int64_t extra = misaligned - aligned;
  std::printf("[tb] %s, last %s %lld cycles after dispatch aligned, %lld misaligned, %+lld cycles%s\n",
              pair.name.c_str(), pair.store ? "B" : "EG write", static_cast<long long>(aligned),
              static_cast<long long>(misaligned), static_cast<long long>(extra),
              pair.bounded ? (extra > static_cast<int64_t>(RATE_BOUND) ? ", MISSED" : "") : ", printed only");
  if (pair.bounded && extra > static_cast<int64_t>(RATE_BOUND))
    return pair.name + ": the misaligned access ended " + std::to_string(extra) + " cycles after the aligned one, " +
           "limit " + std::to_string(RATE_BOUND);
  return "";
}

std::string report_run(const Timeline& timeline, const RateRun& run) {
  int64_t dispatch = cycle_of(timeline.dispatch, run.step);
  int64_t first = cycle_of(timeline.first_write, run.step);
  int64_t last = cycle_of(timeline.last_write, run.step);
  auto writes = timeline.write_count.find(run.step);
  uint64_t egs = run.elements / run.elements_per_eg;
  if (dispatch < 0 || first < 0 || last < 0 || writes == timeline.write_count.end() || writes->second != egs)
    return run.name + " did not make its " + std::to_string(egs) + " EG writes";
  double span = static_cast<double>(last - first);
  double total = static_cast<double>(last - dispatch);
  double steady = span > 0 ? static_cast<double>(run.elements - run.elements_per_eg) / span : 0.0;
  double overall = total > 0 ? static_cast<double>(run.elements) / total : 0.0;
  std::printf("[tb] %s, %llu elements, last write %lld cycles after dispatch, %.3f elements per cycle "
              "sustained, %.3f from dispatch\n",
              run.name.c_str(), static_cast<unsigned long long>(run.elements), static_cast<long long>(last - dispatch),
              steady, overall);
  return "";
}

Measure measure_rates(const std::vector<RatePair>& pairs, const std::vector<RateRun>& runs) {
  return [pairs, runs](const Timeline& timeline) -> std::string {
    std::string problem;
    for (const RatePair& pair : pairs) {
      std::string text = report_pair(timeline, pair);
      if (!text.empty() && problem.empty()) problem = text;
    }
    for (const RateRun& run : runs) {
      std::string text = report_run(timeline, run);
      if (!text.empty() && problem.empty()) problem = text;
    }
    return problem;
  };
}

void test_misal_rate(Builder& b) {
  b.program.fixed_memory = true;
  b.program.query_rate = 0.0;
  std::vector<RatePair> pairs;
  std::vector<RateRun> runs;

  // Compare line start plus one with line start, on one page
  b.set(32, M8, 64);
  pairs.push_back(unit_pair(b, "vle32.v m8 from a line start + 1", false, RATE_BASE + 0x400, RATE_BASE + 0x401, true));
  pairs.push_back(unit_pair(b, "vse32.v m8 from a line start + 1", true, RATE_BASE + 0x800, RATE_BASE + 0x801, true));

  // Reach a page that misses in the micro-TLB with the last byte
  b.map_plain_table();
  b.context = translated_context();
  b.sfence();
  warm_page(b, PAGE4K_VA + 0x1000);
  pairs.push_back(
      unit_pair(b, "vle32.v m8 into a new page", false, PAGE4K_VA + 0x1F00, PAGE4K_VA + 0x1F01, false));
  warm_page(b, PAGE4K_VA + 0x4000);
  pairs.push_back(unit_pair(b, "vse32.v m8 into a new page", true, PAGE4K_VA + 0x4F00, PAGE4K_VA + 0x4F01, false));
  b.context = Context();

  // Run strided loads with an element-aligned stride for reference and odd strides from an odd base
  b.set(64, M8, 32);
  const struct {
    const char* name;
    uint64_t base;
    int64_t stride;
  } strided_cases[] = {
      {"vlse64.v m8, stride 72", RATE_BASE + 0x1000, 72},
      {"vlse64.v m8, stride 73 from an odd base", RATE_BASE + 0x2001, 73},
      {"vlse64.v m8, stride 9 from an odd base", RATE_BASE + 0x3003, 9},
  };
  for (const auto& strided_case : strided_cases) {
    b.settle_next();
    runs.push_back({strided_case.name, b.next_step(), 32, 2});
    b.strided(false, 64, 16, strided_case.base, STRIDE_REG, strided_case.stride, false);
  }

  // Gather over 64 KB at multiples of 8, then at odd offsets
  b.int_op(VAND, VX, 24, 8, 0, 0xFFFF, false);
  b.int_op(VOR, VX, 24, 24, 0, 1, false);
  b.int_op(VAND, VX, 8, 8, 0, 0xFFF8, false);
  b.settle_next();
  runs.push_back({"vluxei64.v m8 at offsets that are multiples of 8", b.next_step(), 32, 2});
  b.indexed(false, false, 64, 16, 8, RATE_GATHER_BASE, false);
  b.settle_next();
  runs.push_back({"vluxei64.v m8 at odd offsets", b.next_step(), 32, 2});
  b.indexed(false, false, 64, 0, 24, RATE_GATHER_BASE, false);

  b.program.measure = measure_rates(pairs, runs);
}

// Compare line start plus 3, 7, 15 and 63 with line start, each pair in a page of its own
void test_misal_rate_offsets(Builder& b) {
  b.program.fixed_memory = true;
  b.program.query_rate = 0.0;
  std::vector<RatePair> pairs;
  b.set(32, M8, 64);
  uint64_t page = OFFSET_RATE_BASE;
  for (uint64_t offset : {3u, 7u, 15u, 63u}) {
    std::string from = " from a line start + " + std::to_string(offset);
    pairs.push_back(unit_pair(b, "vle32.v m8" + from, false, page + 0x100, page + 0x100 + offset, true));
    pairs.push_back(unit_pair(b, "vse32.v m8" + from, true, page + 0x800, page + 0x800 + offset, true));
    page += PAGE_BYTES;
  }
  b.program.measure = measure_rates(pairs, {});
}

// Random streams

struct StreamState {
  bool translate = false;
  bool straddle = false;
  unsigned sew = 32;
  unsigned lmul_code = M1;
  uint64_t avl = 8;
};

enum Mode { UNIT, FIRST, WHOLE, STRIDED, INDEXED, SEGMENT, SEGMENT_FIRST, MASK, INTEGER, MODE_COUNT };

uint64_t pick_avl(Builder& b, uint64_t vlmax) {
  switch (b.pick(6)) {
    case 0: return b.chance(0.3) ? 0 : 1;
    case 1: return 1 + b.pick(8);
    case 2: return vlmax;
    case 3: return 1000;
    default: return b.pick(vlmax + 1);
  }
}

void set_type(Builder& b, StreamState& state, unsigned sew, int lmul_log) {
  state.sew = sew;
  state.lmul_code = lmul_code_of(lmul_log);
  state.avl = pick_avl(b, vlmax_of(sew, state.lmul_code));
  b.set(sew, state.lmul_code, state.avl);
}

void random_type(Builder& b, StreamState& state) {
  for (;;) {
    unsigned sew = 8u << b.pick(4);
    int lmul_log = static_cast<int>(b.pick(7)) - 3;
    if (!vtype_legal(sew, lmul_log)) continue;
    set_type(b, state, sew, lmul_log);
    return;
  }
}

// Move the low address bits off the element size, often so that the first element crosses a line or a beat
uint64_t misalign(Builder& b, uint64_t address, unsigned bytes) {
  if (bytes == 1 || b.chance(0.1)) return address;
  uint64_t step = 1 + b.pick(bytes - 1);
  switch (b.pick(4)) {
    case 0: return (address | 63) - bytes + 1 + step;
    case 1: return (address | 15) - bytes + 1 + step;
    default: return (address & ~static_cast<uint64_t>(bytes - 1)) + step;
  }
}

// A page boundary of the translated layout, among 4 KB, 2 MB and 1 GB pages and the page pairs
uint64_t translated_boundary(Builder& b) {
  switch (b.pick(6)) {
    case 0: return PAGE4K_VA + (1 + b.pick(PAGE4K_COUNT)) * 0x1000ull;
    case 1: return PAGE2M_VA + 0x200000ull;
    case 2: return PAGE1G_VA + 0x40000000ull;
    default: return PAIR_VA + b.pick(PAIR_COUNT) * 0x2000ull + 0x1000;
  }
}

// A base near a page boundary of the translated layout, or anywhere in plain memory
uint64_t stream_base(Builder& b, const StreamState& state, unsigned bytes, bool descending) {
  uint64_t boundary;
  if (!state.translate) {
    boundary = STREAM_BASE + (1 + b.pick(STREAM_PAGES)) * 0x1000ull;
    if (b.chance(0.4)) return misalign(b, boundary - 0x1000 + b.pick(0x1000), bytes);

    // Now and then straddle 2^40, above which an untranslated element faults
    if (b.chance(0.03)) boundary = ADDRESS_LIMIT;
  } else {
    boundary = translated_boundary(b);
  }
  uint64_t distance = b.chance(0.5) ? b.pick(2 * bytes * 8) : b.pick(0x180);
  uint64_t base = descending ? boundary + distance : boundary - distance - 1;
  return misalign(b, base, bytes);
}

// A base that puts one field of an early element across a page boundary of the translated
// layout, with 1 to EEW - 1 bytes of it below the boundary. Consecutive elements lie pitch bytes apart.
uint64_t straddle_base(Builder& b, unsigned bytes, unsigned fields, int64_t pitch, uint64_t elements) {
  uint64_t boundary = translated_boundary(b);
  uint64_t element = pitch ? b.pick(std::min<uint64_t>(elements, 16)) : 0;
  uint64_t field = b.pick(fields);
  uint64_t below = 1 + b.pick(bytes - 1);
  return boundary - below - field * bytes - element * static_cast<uint64_t>(pitch);
}

int64_t pick_stride(Builder& b, const StreamState& state, unsigned bytes, unsigned fields, unsigned& stride_reg) {
  int64_t segment = static_cast<int64_t>(bytes * fields);
  int64_t odd = static_cast<int64_t>(b.pick(2)) * 2 - 1;
  int64_t reach = state.translate ? 4 : 80;
  stride_reg = STRIDE_REG;
  switch (b.pick(9)) {
    case 0: stride_reg = 0; return 0;
    case 1: return 0;
    case 2: return segment * static_cast<int64_t>(1 + b.pick(4)) + odd;
    case 3: return -segment * static_cast<int64_t>(1 + b.pick(4)) + odd;
    case 4: return -static_cast<int64_t>(bytes);
    case 5: return static_cast<int64_t>(bytes);
    case 6: return 64 * static_cast<int64_t>(1 + b.pick(reach)) + odd * static_cast<int64_t>(1 + b.pick(7));
    case 7: return static_cast<int64_t>(b.pick(2 * bytes * fields + 8)) - static_cast<int64_t>(bytes * fields + 4);
    default: return segment * static_cast<int64_t>(1 + b.pick(8)) + static_cast<int64_t>(b.pick(bytes));
  }
}

// Pick a data group of fields registers of EMUL each, off v0 when masked and off an avoided group
unsigned data_group(Builder& b, unsigned regs, unsigned fields, bool avoid_v0, unsigned avoid, unsigned avoid_regs) {
  unsigned span = regs * fields;
  std::vector<unsigned> choices;
  for (unsigned reg = 0; reg + span <= 32; reg += regs) {
    if (avoid_v0 && reg == 0) continue;
    if (avoid_regs && reg < avoid + avoid_regs && avoid < reg + span) continue;
    choices.push_back(reg);
  }
  if (choices.empty()) return avoid_v0 ? regs : 0;
  return choices[b.pick(choices.size())];
}

// Run a few steps under the index EEW and return to the data type. A fractional index group is
// widened to a legal LMUL, which still covers every index because the group is one register.
void under_index_type(Builder& b, const StreamState& state, int index_lmul_log, unsigned index_eew,
                      const std::function<void()>& body) {
  int lmul_log = std::max(index_lmul_log, log2_of(index_eew) - 6);
  b.set(index_eew, lmul_code_of(lmul_log), state.avl);
  body();
  b.set(state.sew, state.lmul_code, state.avl);
}

// Fill the index group with random, repeated or pitched offsets that keep their low bits, and
// return the offset of element 0. A straddling stream takes only the repeated and pitched offsets,
// whose element 0 is known.
uint64_t make_indices(Builder& b, const StreamState& state, unsigned index_eew, int index_lmul_log, unsigned vs2,
                      unsigned fields) {
  uint64_t limit = state.translate ? 0x3FFFull : 0xFFFFull;
  uint64_t bytes = state.sew / 8;
  uint64_t first = 0;
  switch (state.straddle ? b.pick(2) : b.pick(4)) {
    case 0:
      under_index_type(b, state, index_lmul_log, index_eew, [&] {
        first = b.pick(0x100) * bytes + 1 + b.pick(bytes);
        b.int_op(VMV, VX, vs2, 0, 0, first, false);
      });
      break;
    case 1:
      under_index_type(b, state, index_lmul_log, index_eew, [&] {
        uint64_t pitch = fields * bytes * (b.chance(0.7) ? 1 : 2);
        b.emit(enc::op(VMUNARY0, false, 0, VID, enc::OPMVV, vs2));
        b.emit(enc::op(VMUL, false, vs2, SCALAR_REG, enc::OPMVX, vs2), pitch);
        first = b.pick(64);
        b.int_op(VADD, VX, vs2, vs2, 0, first, false);
      });
      break;
    default:
      under_index_type(b, state, index_lmul_log, index_eew,
                       [&] { b.int_op(VAND, VX, vs2, vs2, 0, limit, false); });
      break;
  }
  return index_eew < 64 ? first & ((1ull << index_eew) - 1) : first;
}

void stream_access(Builder& b, StreamState& state) {
  Mode mode = static_cast<Mode>(b.pick(MODE_COUNT));
  bool store = mode != FIRST && mode != SEGMENT_FIRST && b.chance(0.5);
  bool masked = b.chance(0.3);
  unsigned fields = 1;
  if (mode == SEGMENT || mode == SEGMENT_FIRST) fields = 2 + static_cast<unsigned>(b.pick(7));
  if ((mode == STRIDED || mode == INDEXED) && b.chance(0.3)) fields = 2 + static_cast<unsigned>(b.pick(7));

  if (b.chance(0.1)) random_type(b, state);
  if (mode == INTEGER) {
    unsigned regs = regs_of(lmul_log_of(state.lmul_code));
    unsigned vd = data_group(b, regs, 1, masked, 0, 0);
    b.int_op(VADD, VV, vd, data_group(b, regs, 1, false, 0, 0), data_group(b, regs, 1, false, 0, 0), 0, masked);
    return;
  }
  if (mode == WHOLE) {
    unsigned registers = 1u << b.pick(4);
    unsigned eew = 8u << b.pick(4);
    unsigned reg = registers * static_cast<unsigned>(b.pick(32 / registers));
    unsigned bytes = store ? 1 : eew / 8;
    uint64_t base = state.straddle ? straddle_base(b, bytes, 1, bytes, registers * 32 / bytes)
                                   : stream_base(b, state, eew / 8, false);
    if (store)
      b.whole_store(registers, reg, base);
    else
      b.whole_load(registers, eew, reg, base);
    return;
  }
  if (mode == MASK) {
    uint64_t base = stream_base(b, state, 1, false);
    unsigned reg = static_cast<unsigned>(b.pick(32));
    if (store)
      b.mask_store(reg, base);
    else
      b.mask_load(reg, base);
    return;
  }

  // Pick the EEW, then a type under which the groups are legal
  unsigned eew = b.chance(0.85) ? 16u << b.pick(3) : 8;
  int lmul_log = lmul_log_of(state.lmul_code);
  auto fits = [&](unsigned sew, int type_lmul_log) {
    int emul_log = mode == INDEXED ? type_lmul_log : log2_of(eew) - log2_of(sew) + type_lmul_log;
    int index_log = log2_of(eew) - log2_of(sew) + type_lmul_log;
    if (mode == INDEXED && (sew == 8 || index_log < -3 || index_log > 3)) return false;
    return vtype_legal(sew, type_lmul_log) && emul_log >= -3 && emul_log <= 3 && fields * regs_of(emul_log) <= 8;
  };
  if (!fits(state.sew, lmul_log)) {
    std::vector<std::pair<unsigned, int>> types;
    for (unsigned sew = 8; sew <= 64; sew *= 2)
      for (int type_lmul_log = -3; type_lmul_log <= 3; ++type_lmul_log)
        if (fits(sew, type_lmul_log)) types.emplace_back(sew, type_lmul_log);
    if (types.empty()) return;
    auto chosen = types[b.pick(types.size())];
    set_type(b, state, chosen.first, chosen.second);
    lmul_log = chosen.second;
  }
  if (b.chance(0.05)) {
    state.avl = 1000;
    b.set(state.sew, state.lmul_code, state.avl);
  }

  unsigned data_bytes = mode == INDEXED ? state.sew / 8 : eew / 8;
  int data_log = mode == INDEXED ? lmul_log : log2_of(eew) - log2_of(state.sew) + lmul_log;
  unsigned regs = regs_of(data_log);

  // Place the index group first, so that a load destination can keep clear of it
  unsigned vs2 = 0;
  unsigned index_regs = 0;
  uint64_t first_offset = 0;
  int index_log = log2_of(eew) - log2_of(state.sew) + lmul_log;
  if (mode == INDEXED) {
    index_regs = regs_of(index_log);
    vs2 = index_regs * static_cast<unsigned>(b.pick(32 / index_regs));
    if (masked && vs2 == 0) vs2 = index_regs % 32;
    first_offset = make_indices(b, state, eew, index_log, vs2, fields);
  }
  unsigned reg = data_group(b, regs, fields, masked, vs2, index_regs);

  // Start some accesses part way, at or past vl too
  if (b.chance(0.12)) b.write_vstart(b.pick(std::min<uint64_t>(state.avl, 64) + 2));

  unsigned stride_reg = STRIDE_REG;
  int64_t stride = 0;
  if (mode == STRIDED) stride = pick_stride(b, state, data_bytes, fields, stride_reg);
  uint64_t base;
  if (state.straddle) {
    int64_t pitch = mode == STRIDED ? stride : mode == INDEXED ? 0 : static_cast<int64_t>(data_bytes * fields);
    uint64_t vl = std::min(state.avl, vlmax_of(state.sew, state.lmul_code));
    base = straddle_base(b, data_bytes, fields, pitch, vl) - first_offset;
  } else {
    base = stream_base(b, state, data_bytes, stride < 0);
  }
  if (!state.straddle && mode == STRIDED && stride == -static_cast<int64_t>(data_bytes) && b.chance(0.5))
    base &= ~static_cast<uint64_t>(data_bytes - 1);

  switch (mode) {
    case UNIT:
      if (store)
        b.unit_store(eew, reg, base, masked);
      else
        b.unit_load(eew, reg, base, masked);
      break;
    case FIRST: b.unit_load(eew, reg, base, masked, true); break;
    case STRIDED: b.strided(store, eew, reg, base, stride_reg, stride, masked, fields); break;
    case INDEXED: b.indexed(store, b.chance(0.5), eew, reg, vs2, base, masked, fields); break;
    case SEGMENT: b.segment(store, fields, eew, reg, base, masked); break;
    case SEGMENT_FIRST: b.segment(false, fields, eew, reg, base, masked, true); break;
    default: break;
  }
  if (mode == FIRST || mode == SEGMENT_FIRST) b.csr_read(csr_number::VL);

  // Read back what a store wrote, or chain an add on a loaded group
  if (store && b.chance(0.3) && fields == 1 && mode != INDEXED)
    b.unit_load(eew, data_group(b, regs, 1, false, 0, 0), base, false);
  else if (!store && b.chance(0.2)) {
    unsigned group = regs_of(lmul_log);
    unsigned source = reg / group * group;
    b.int_op(VADD, VV, data_group(b, group, 1, false, source, group), source, source, 0, false);
  }
}

// Map page pairs whose second page faults, refuses, or is fixed after its first fault
void map_pairs(Builder& b) {
  for (unsigned pair = 0; pair < PAIR_COUNT; ++pair) {
    Mapping first;
    first.va = PAIR_VA + pair * 0x2000ull;
    first.pa = PAIR_PA + pair * 0x2000ull;
    Mapping second = first;
    second.va += 0x1000;
    second.pa += 0x1000;
    switch (PAIR_KINDS[pair]) {
      case PairKind::FIXED_LATER: {
        Mapping fault;
        fault.kind = Mapping::PAGE_FAULT;
        fault.va = second.va;
        b.program.table.push_back(fault);
        b.program.fixes.push_back(second);
        b.program.table.push_back(first);
        continue;
      }
      case PairKind::READ_ONLY: second.w = false; break;
      case PairKind::READ_ONLY_FIRST: first.w = false; break;
      case PairKind::USER: second.u = true; break;
      case PairKind::USER_FIRST: first.u = true; break;
      case PairKind::ACCESS_FAULT: second.kind = Mapping::ACCESS_FAULT; break;
      case PairKind::PAGE_FAULT: second.kind = Mapping::PAGE_FAULT; break;
    }
    b.program.table.push_back(first);
    b.program.table.push_back(second);
  }
}

void random_stream(Builder& b, unsigned length, bool translate, bool straddle = false) {
  StreamState state;
  state.translate = translate;
  state.straddle = straddle;
  if (translate) {
    b.map_plain_table();
    map_pairs(b);
    b.context = translated_context();

    // Straddle two of the fixed pages with unmasked loads, so that at least two restarts happen
    b.set(32, M1, 8);
    b.unit_load(32, 8, PAIR_VA + 0x1000 - 9, false);
    b.set(64, M1, 4);
    b.strided(false, 64, 8, PAIR_VA + 0x2000 + 0x1000 - 0x43, STRIDE_REG, 0x21, false);
    b.program.min_restarts = 2;
  }
  set_type(b, state, 32, 0);
  for (unsigned index = 0; index < length; ++index) {
    if (translate && b.chance(0.02))
      b.sfence();
    else
      stream_access(b, state);
  }

  // Count the accesses whose base is off the element size
  uint64_t vtype = 1ull << 63;
  unsigned accesses = 0;
  unsigned misaligned = 0;
  unsigned indexed = 0;
  for (const Step& step : b.program.steps) {
    const kdy::Dispatch& dispatch = step.dispatch;
    if (is_vector_memory(dispatch.insn)) {
      unsigned bytes = element_bytes(dispatch.insn, vtype);
      ++accesses;
      misaligned += dispatch.rs1 % bytes != 0;
      indexed += is_indexed(dispatch.insn);
    }
    vtype = vtype_after(dispatch.insn, dispatch.rs2, vtype);
  }
  std::printf("[tb] random stream: %zu steps, %u memory accesses, %u from a base off the element size, %u indexed\n",
              b.program.steps.size(), accesses, misaligned, indexed);
}

// Fields across a 4 KB page, counted from the model's outcome of each access as it is dispatched

enum AccessClass { UNIT_CLASS, FIRST_CLASS, WHOLE_CLASS, STRIDED_CLASS, INDEXED_CLASS, SEGMENT_CLASS, CLASS_COUNT };
const char* const kClassNames[CLASS_COUNT] = {"unit-stride", "fault-only-first", "whole-register",
                                              "strided",     "indexed",          "segment"};

AccessClass access_class(uint32_t insn) {
  unsigned mop = insn >> 26 & 3;
  unsigned lumop = insn >> 20 & 31;
  if (mop == 2) return STRIDED_CLASS;
  if (mop & 1) return INDEXED_CLASS;
  if (lumop == 0x08) return WHOLE_CLASS;
  if (insn >> 29) return SEGMENT_CLASS;
  return lumop == 0x10 ? FIRST_CLASS : UNIT_CLASS;
}

struct StraddleCount {
  uint64_t fields[CLASS_COUNT] = {};
  uint64_t accesses = 0;
};

void test_random_straddle(Builder& b) {
  random_stream(b, STRADDLE_STEPS, true, true);
  auto count = std::make_shared<StraddleCount>();
  b.program.observe = [count](size_t, const kdy::Dispatch& dispatch, const kdy::Outcome& outcome) {
    uint64_t crossing = 0;
    for (const FieldSpan& span : field_spans(outcome.accesses))
      crossing += span.low->va / PAGE_BYTES != span.high->va / PAGE_BYTES;
    if (!crossing) return;
    count->fields[access_class(dispatch.insn)] += crossing;
    ++count->accesses;
  };
  b.program.measure = [count](const Timeline&) -> std::string {
    uint64_t total = 0;
    std::string classes;
    for (unsigned index = 0; index < CLASS_COUNT; ++index) {
      total += count->fields[index];
      classes += std::string(index ? ", " : "") + kClassNames[index] + " " + std::to_string(count->fields[index]);
    }
    std::printf("[tb] random_straddle: %llu fields across a 4 KB page in %llu accesses (%s), at least %llu "
                "required\n",
                static_cast<unsigned long long>(total), static_cast<unsigned long long>(count->accesses),
                classes.c_str(), static_cast<unsigned long long>(STRADDLE_MIN));
    if (total >= STRADDLE_MIN) return "";
    return "only " + std::to_string(total) + " fields crossed a page, " + std::to_string(STRADDLE_MIN) + " required";
  };
}

void test_random_misal_1(Builder& b) {
  random_stream(b, 700, false);
}

void test_random_misal_2(Builder& b) {
  b.program.error_rate = 0.05;
  random_stream(b, 700, true);
}

}  // namespace

void add_misal_flow_tests(std::map<std::string, TestBuilder>& table) {
  table["misal_rate"] = test_misal_rate;
  table["random_misal_1"] = test_random_misal_1;
  table["random_misal_2"] = test_random_misal_2;
  table["misal_rate_offsets"] = test_misal_rate_offsets;
  table["random_straddle"] = test_random_straddle;
}

}  // namespace tb
