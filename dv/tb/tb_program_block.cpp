// Blocked check answer programs
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "tb_program.h"

namespace tb {

namespace {

using enc::OPFVV;
using enc::OPMVV;
using enc::OPMVX;

// LMUL codes
constexpr unsigned M1 = 0, M4 = 2, M8 = 3;

// funct6 values outside the integer op table
constexpr unsigned VDIVU = 0x20, VREMU = 0x22, VFDIV = 0x20, VMUL = 0x25, VMUNARY0 = 0x14, VMFLT = 0x1B;
constexpr unsigned VID = 0x11;

constexpr unsigned SCALAR_REG = 11;
constexpr unsigned STRIDE_REG = 13;

// Each case owns one window, so its bus traffic is told apart by address
constexpr uint64_t WINDOW_BASE = PLAIN_BASE + 0x10000ull;
constexpr uint64_t WINDOW_SIZE = 0x4000ull;
constexpr unsigned WINDOW_COUNT = 52;
constexpr uint64_t WINDOW_MIDDLE = 0x2000ull;
constexpr uint64_t STRIDE_SPAN = 0x1F00ull;
constexpr uint64_t INDEX_RANGE = 0x1000ull;

// Register groups of every program
constexpr unsigned DATA_REG = 8;
constexpr unsigned DIVIDEND_REG = 16;
constexpr unsigned DIVISOR_REG = 24;

enum class Producer { INTEGER, FLOAT };
enum class Form { UNIT, STRIDED, INDEXED, SEGMENT };
enum class Hazard { WAR, WAW };
enum class MaskSource { COMPARE, DIRECT, FLOAT_COMPARE, LATE_LOW, LATE_HIGH };

const char* mask_source_name(MaskSource source) {
  switch (source) {
    case MaskSource::COMPARE: return "vdiv then vmsgtu";
    case MaskSource::DIRECT: return "vdivu into v0";
    case MaskSource::FLOAT_COMPARE: return "vfdiv then vmflt";
    case MaskSource::LATE_LOW: return "vmsgtu of EG 0 behind a vdiv";
    default: return "vdivu of EG 1 from vstart";
  }
}

unsigned sew_code(unsigned sew) {
  return static_cast<unsigned>(__builtin_ctz(sew / 8));
}

unsigned log2_of(uint64_t value) {
  return static_cast<unsigned>(__builtin_ctzll(value));
}

unsigned lmul_code_of(int lmul_log) {
  return static_cast<unsigned>(lmul_log & 7);
}

std::string lmul_name(int lmul_log) {
  return lmul_log >= 0 ? "m" + std::to_string(1 << lmul_log) : "mf" + std::to_string(1 << -lmul_log);
}

unsigned regs_of(int lmul_log) {
  return lmul_log > 0 ? 1u << lmul_log : 1u;
}

uint64_t vlmax_of(unsigned sew, int lmul_log) {
  return lmul_log >= 0 ? (256ull << lmul_log) / sew : (256ull >> -lmul_log) / sew;
}

bool type_legal(unsigned sew, int lmul_log) {
  return lmul_log >= -3 && lmul_log <= 3 && (lmul_log >= 0 || sew <= (64u >> -lmul_log));
}

// Stop the build of a program whose windows would reach the register fill
uint64_t window_of(size_t index) {
  if (index >= WINDOW_COUNT) {
    std::fprintf(stderr, "case %zu has no memory window\n", index);
    std::exit(2);
  }
  return WINDOW_BASE + index * WINDOW_SIZE;
}

// Pick most of VLMAX, so that the blocked group has many body EGs
uint64_t long_vl(Builder& b, uint64_t vlmax) {
  return b.chance(0.5) ? vlmax : vlmax / 2 + 1 + b.pick(vlmax / 2);
}

struct Case {
  std::string label;
  size_t producer = 0;
  size_t access = 0;
  uint64_t window = 0;
  bool store = false;
};

struct Traffic {
  size_t count = 0;
  size_t before = 0;
  int64_t first = -1;
  int64_t last = -1;
};

// Count the handshakes of one channel in a case window, and those before a cycle
Traffic traffic_of(const Timeline& timeline, Channel channel, uint64_t window, int64_t limit) {
  Traffic traffic;
  for (const BusEvent& event : timeline.bus) {
    if (event.channel != channel || event.address < window || event.address >= window + WINDOW_SIZE) continue;
    int64_t cycle = static_cast<int64_t>(event.cycle);
    if (traffic.first < 0) traffic.first = cycle;
    traffic.last = cycle;
    ++traffic.count;
    if (cycle < limit) ++traffic.before;
  }
  return traffic;
}

// Check that the producer wrote between two cycles, so the port was allowed, then refused, then allowed again
bool written_between(const Timeline& timeline, size_t producer, int64_t first, int64_t last) {
  for (const auto& write : timeline.writes)
    if (write.first == producer && static_cast<int64_t>(write.second) > first &&
        static_cast<int64_t>(write.second) < last)
      return true;
  return false;
}

// Cycle of an event from an origin, signed, or "never"
std::string relative(int64_t cycle, int64_t origin) {
  if (cycle < 0) return "never";
  char text[24];
  std::snprintf(text, sizeof(text), "%+lld", static_cast<long long>(cycle - origin));
  return text;
}

// Fill operands that differ from case to case, so that a stale read shows in the data
void refresh_operands(Builder& b, Producer producer, unsigned sew) {
  b.gap_next(0);
  b.int_op(VXOR, VX, DIVIDEND_REG, DIVIDEND_REG, 0, b.random()(), false);
  b.gap_next(0);
  if (producer == Producer::INTEGER)
    b.int_op(VSRL, VX, DIVISOR_REG, DIVIDEND_REG, 0, sew - 4, false);
  else
    b.int_op(VXOR, VX, DIVISOR_REG, DIVIDEND_REG, 0, b.random()(), false);
}

// Emit one slow divide under the current type and return its step
size_t divide(Builder& b, Producer producer, unsigned vd, unsigned vs2, unsigned vs1) {
  size_t step = b.next_step();
  b.gap_next(0);
  if (producer == Producer::FLOAT)
    b.emit(enc::op(VFDIV, false, vs2, vs1, OPFVV, vd));
  else
    b.emit(enc::op(VDIVU + static_cast<unsigned>(b.pick(4)), false, vs2, vs1, OPMVV, vd));
  return step;
}

unsigned producer_sew(Builder& b, Producer producer) {
  if (producer == Producer::FLOAT) return b.chance(0.15) ? 16u : 32u << b.pick(2);
  return 8u << b.pick(4);
}

const char* producer_name(Producer producer) {
  return producer == Producer::FLOAT ? "vfdiv.vv" : "vdiv.vv";
}

// Build offsets (i * odd mod 2^k) xor c, scaled by the element size, so that no two elements meet
void distinct_indices(Builder& b, unsigned reg, uint64_t count, unsigned element_bytes) {
  unsigned bits = 0;
  while ((1ull << bits) < count) ++bits;
  uint64_t span = 1ull << bits;
  b.gap_next(0);
  b.emit(enc::op(VMUNARY0, false, 0, VID, OPMVV, reg));
  b.gap_next(0);
  b.emit(enc::op(VMUL, false, reg, SCALAR_REG, OPMVX, reg), 1 + 2 * b.pick(64));
  b.gap_next(0);
  b.int_op(VAND, VX, reg, reg, 0, span - 1, false);
  b.gap_next(0);
  b.int_op(VXOR, VX, reg, reg, 0, b.pick(span), false);
  b.gap_next(0);
  b.int_op(VSLL, VX, reg, reg, 0, log2_of(element_bytes), false);
}

// Clip random offsets to the window at the element alignment
void random_indices(Builder& b, unsigned reg, unsigned index_eew, unsigned element_bytes) {
  uint64_t range = index_eew == 8 ? 0x100 : INDEX_RANGE;
  b.gap_next(0);
  b.int_op(VXOR, VX, reg, reg, 0, b.random()(), false);
  b.gap_next(0);
  b.int_op(VAND, VX, reg, reg, 0, (range - 1) & ~static_cast<uint64_t>(element_bytes - 1), false);
}

// Pick a data type for an index group of the given EMUL
bool index_type(Builder& b, unsigned index_eew, int index_emul, unsigned& sew, int& lmul_log) {
  std::vector<unsigned> choices;
  for (unsigned candidate : {8u, 16u, 32u, 64u}) {
    int data_log = index_emul + static_cast<int>(log2_of(candidate)) - static_cast<int>(log2_of(index_eew));
    if (type_legal(candidate, data_log)) choices.push_back(candidate);
  }
  if (choices.empty()) return false;
  sew = choices[b.pick(choices.size())];
  lmul_log = index_emul + static_cast<int>(log2_of(sew)) - static_cast<int>(log2_of(index_eew));
  return true;
}

// Pick a stride in element units that keeps the access inside the window
int64_t pick_stride(Builder& b, unsigned bytes, uint64_t& vl) {
  int64_t stride;
  switch (b.pick(6)) {
    case 0: stride = bytes; break;
    case 1: stride = -static_cast<int64_t>(bytes); break;
    case 2: stride = static_cast<int64_t>(bytes * (2 + b.pick(7))); break;
    case 3: stride = -static_cast<int64_t>(bytes * (2 + b.pick(7))); break;
    case 4: stride = 64; break;
    default: stride = static_cast<int64_t>(bytes * (9 + b.pick(24))); break;
  }
  uint64_t magnitude = static_cast<uint64_t>(stride < 0 ? -stride : stride);
  vl = std::max<uint64_t>(1, std::min(vl, STRIDE_SPAN / magnitude));
  return stride;
}

// Emit a unit-stride, strided or segment access of the data group at a new type
size_t plain_access(Builder& b, Form form, bool store, unsigned sew, uint64_t window, bool masked, std::string& label) {
  unsigned bytes = sew / 8;
  char text[96];
  if (form == Form::SEGMENT) {
    unsigned fields = 2 + static_cast<unsigned>(b.pick(7));
    unsigned regs = 1;
    while (regs * 2 * fields <= 8) regs *= 2;
    if (regs > 1 && b.chance(0.25)) regs /= 2;
    int lmul_log = static_cast<int>(log2_of(regs));
    uint64_t vl = long_vl(b, vlmax_of(sew, lmul_log));
    b.gap_next(0);
    b.set(sew, lmul_code_of(lmul_log), vl);
    size_t step = b.next_step();
    b.gap_next(0);
    b.segment(store, fields, sew, DATA_REG, window + bytes * b.pick(64 / bytes), masked);
    std::snprintf(text, sizeof(text), "%s%ue%u m%u vl %llu", store ? "vsseg" : "vlseg", fields, sew, regs,
                  static_cast<unsigned long long>(vl));
    label = std::string(text) + (masked ? " masked" : "");
    return step;
  }

  uint64_t vl = long_vl(b, vlmax_of(sew, 3));
  int64_t stride = 0;
  if (form == Form::STRIDED) stride = pick_stride(b, bytes, vl);
  b.gap_next(0);
  b.set(sew, M8, vl);
  size_t step = b.next_step();
  b.gap_next(0);
  if (form == Form::STRIDED) {
    b.strided(store, sew, DATA_REG, window + WINDOW_MIDDLE + bytes * b.pick(16), STRIDE_REG, stride, masked);
    std::snprintf(text, sizeof(text), "%s%u m8 vl %llu stride %lld", store ? "vsse" : "vlse", sew,
                  static_cast<unsigned long long>(vl), static_cast<long long>(stride));
  } else if (store) {
    b.unit_store(sew, DATA_REG, window + bytes * b.pick(64 / bytes), masked);
    std::snprintf(text, sizeof(text), "vse%u m8 vl %llu", sew, static_cast<unsigned long long>(vl));
  } else {
    b.unit_load(sew, DATA_REG, window + bytes * b.pick(64 / bytes), masked);
    std::snprintf(text, sizeof(text), "vle%u m8 vl %llu", sew, static_cast<unsigned long long>(vl));
  }
  label = std::string(text) + (masked ? " masked" : "");
  return step;
}

struct IndexPlan {
  unsigned index_eew = 8;
  bool ordered = false;
  unsigned reg = 0;
};

// Set an index group for a data group at m8 before the slow producer starts
IndexPlan ready_indices(Builder& b, bool store, unsigned sew, uint64_t vl, unsigned reg) {
  IndexPlan plan;
  plan.index_eew = 8u << b.pick(log2_of(sew / 8) + 1);
  plan.ordered = b.chance(0.5);
  plan.reg = reg;
  int index_emul = 3 + static_cast<int>(log2_of(plan.index_eew)) - static_cast<int>(log2_of(sew));
  b.gap_next(0);
  b.set(plan.index_eew, lmul_code_of(index_emul), vl);
  if ((!store || plan.ordered) && b.chance(0.5))
    random_indices(b, reg, plan.index_eew, sew / 8);
  else
    distinct_indices(b, reg, vl, sew / 8);
  return plan;
}

size_t index_access(Builder& b, const IndexPlan& plan, bool store, unsigned sew, uint64_t vl, uint64_t window,
                    bool masked, std::string& label) {
  b.gap_next(0);
  b.set(sew, M8, vl);
  size_t step = b.next_step();
  b.gap_next(0);
  b.indexed(store, plan.ordered, plan.index_eew, DATA_REG, plan.reg, window, masked);
  char text[96];
  std::snprintf(text, sizeof(text), "%s%sei%u e%u m8 vl %llu", store ? "vs" : "vl", plan.ordered ? "ox" : "ux",
                plan.index_eew, sew, static_cast<unsigned long long>(vl));
  label = text;
  return step;
}

void finish(Builder& b, const char* name, size_t cases) {
  for (Step& step : b.program.steps) step.verdict = Verdict::LEGAL;
  std::printf("[tb] %s: %zu cases, each from a quiet unit in its own memory window\n", name, cases);
}

// Require the wait in at least half of the cases
std::string require_half(const char* what, size_t hits, size_t total) {
  std::printf("[tb] %zu of %zu cases %s\n", hits, total, what);
  if (hits * 2 >= total) return "";
  return "fewer than half of the cases " + std::string(what);
}

// Store data

void test_block_store_data(Builder& b) {
  std::vector<std::pair<Form, Producer>> plan;
  for (unsigned round = 0; round < 4; ++round)
    for (Form form : {Form::UNIT, Form::STRIDED, Form::INDEXED, Form::SEGMENT})
      for (Producer producer : {Producer::INTEGER, Producer::FLOAT}) plan.push_back({form, producer});
  std::shuffle(plan.begin(), plan.end(), b.random());

  std::vector<Case> cases;
  for (size_t index = 0; index < plan.size(); ++index) {
    Form form = plan[index].first;
    Producer producer = plan[index].second;
    Case entry;
    entry.window = window_of(index);
    entry.store = true;
    unsigned psew = producer_sew(b, producer);
    unsigned sew = 8u << b.pick(4);
    uint64_t vl = long_vl(b, vlmax_of(sew, 3));

    // Set the index group first, because the divide holds the integer pipe
    b.settle_next();
    IndexPlan indices;
    if (form == Form::INDEXED) indices = ready_indices(b, true, sew, vl, 0);

    // Write the whole data group slowly
    b.gap_next(0);
    b.set(psew, M8, vlmax_of(psew, 3));
    refresh_operands(b, producer, psew);
    entry.producer = divide(b, producer, DATA_REG, DIVIDEND_REG, DIVISOR_REG);

    // Store it at once
    std::string access;
    if (form == Form::INDEXED)
      entry.access = index_access(b, indices, true, sew, vl, entry.window, false, access);
    else
      entry.access = plain_access(b, form, true, sew, entry.window, b.chance(0.25), access);
    entry.label = access + " behind " + producer_name(producer) + " e" + std::to_string(psew) + " m8";
    cases.push_back(entry);
  }
  finish(b, "block_store_data", cases.size());

  b.program.measure = [cases](const Timeline& timeline) -> std::string {
    size_t overlapped = 0;
    for (size_t index = 0; index < cases.size(); ++index) {
      const Case& entry = cases[index];
      int64_t dispatch = cycle_of(timeline.dispatch, entry.access);
      int64_t first = cycle_of(timeline.first_write, entry.producer);
      int64_t last = cycle_of(timeline.last_write, entry.producer);
      if (dispatch < 0 || first < 0 || last < 0)
        return "case " + std::to_string(index) + " was not dispatched or its producer never wrote";
      Traffic beats = traffic_of(timeline, Channel::W, entry.window, last);
      std::printf("[tb] case %zu, store data of %s: group written %s to %s after dispatch, %zu W beats "
                  "%s to %s, %zu of them before the last EG was written\n",
                  index, entry.label.c_str(), relative(first, dispatch).c_str(), relative(last, dispatch).c_str(),
                  beats.count, relative(beats.first, dispatch).c_str(), relative(beats.last, dispatch).c_str(),
                  beats.before);
      if (written_between(timeline, entry.producer, beats.first, beats.last)) ++overlapped;
    }
    return require_half("sent W beats, then waited for a later EG of the producer", overlapped, cases.size());
  };
}

// Index fetch

void test_block_index(Builder& b) {
  struct Choice {
    unsigned index_eew;
    bool ordered;
    bool store;
  };
  std::vector<Choice> plan;
  for (unsigned round = 0; round < 2; ++round)
    for (unsigned index_eew : {8u, 16u, 32u, 64u})
      for (bool ordered : {false, true})
        for (bool store : {false, true}) plan.push_back({index_eew, ordered, store});
  std::shuffle(plan.begin(), plan.end(), b.random());

  std::vector<Case> cases;
  for (size_t index = 0; index < plan.size(); ++index) {
    const Choice& choice = plan[index];
    Case entry;
    entry.window = window_of(index);
    entry.store = choice.store;

    // Prefer a large index group, so that the fetch crosses many EGs
    int index_emul = b.chance(0.6) ? 3 : b.chance(0.75) ? 2 : 1;
    unsigned sew = 8;
    int lmul_log = 0;
    if (!index_type(b, choice.index_eew, index_emul, sew, lmul_log)) {
      index_emul = 3;
      index_type(b, choice.index_eew, index_emul, sew, lmul_log);
    }
    unsigned regs = regs_of(lmul_log);
    unsigned fields = 1;
    if ((!choice.store || choice.ordered) && regs * 2 <= 8 && b.chance(0.2))
      fields = 2 + static_cast<unsigned>(b.pick(8 / regs - 1));
    uint64_t vl = long_vl(b, vlmax_of(sew, lmul_log));
    bool distinct = fields == 1 && ((choice.store && !choice.ordered) || b.chance(0.3));
    bool masked = b.chance(0.2);

    // Compute the offsets, then pass them through a divide into the index group
    b.settle_next();
    b.gap_next(0);
    b.set(choice.index_eew, lmul_code_of(index_emul), vl);
    if (distinct)
      distinct_indices(b, DIVISOR_REG, vl, sew / 8);
    else
      random_indices(b, DIVISOR_REG, choice.index_eew, sew / 8);
    bool remainder = b.chance(0.5);
    uint64_t divisor = remainder ? (choice.index_eew == 8 ? 0x100 : INDEX_RANGE) : 1;
    entry.producer = b.next_step();
    b.gap_next(0);
    b.emit(enc::op(remainder ? VREMU : VDIVU, false, DIVISOR_REG, SCALAR_REG, OPMVX, DIVIDEND_REG), divisor);

    // Issue the access behind it
    b.gap_next(0);
    b.set(sew, lmul_code_of(lmul_log), vl);
    entry.access = b.next_step();
    b.gap_next(0);
    b.indexed(choice.store, choice.ordered, choice.index_eew, DATA_REG, DIVIDEND_REG, entry.window, masked, fields);

    char text[128];
    std::string segments = fields > 1 ? "seg" + std::to_string(fields) : "";
    std::snprintf(text, sizeof(text), "%s%s%sei%u e%u %s vl %llu%s, index from %s", choice.store ? "vs" : "vl",
                  choice.ordered ? "ox" : "ux", segments.c_str(), choice.index_eew, sew, lmul_name(lmul_log).c_str(),
                  static_cast<unsigned long long>(vl), masked ? " masked" : "", remainder ? "vremu.vx" : "vdivu.vx");
    entry.label = text;
    cases.push_back(entry);
  }
  finish(b, "block_index", cases.size());

  b.program.measure = [cases](const Timeline& timeline) -> std::string {
    size_t overlapped = 0;
    for (size_t index = 0; index < cases.size(); ++index) {
      const Case& entry = cases[index];
      int64_t dispatch = cycle_of(timeline.dispatch, entry.access);
      int64_t first = cycle_of(timeline.first_write, entry.producer);
      int64_t last = cycle_of(timeline.last_write, entry.producer);
      if (dispatch < 0 || first < 0 || last < 0)
        return "case " + std::to_string(index) + " was not dispatched or its index producer never wrote";
      Traffic requests = traffic_of(timeline, entry.store ? Channel::AW : Channel::AR, entry.window, last);
      std::printf("[tb] case %zu, index fetch of %s: index group written %s to %s after dispatch, %zu %s "
                  "%s to %s, %zu of them before the last index EG was written\n",
                  index, entry.label.c_str(), relative(first, dispatch).c_str(), relative(last, dispatch).c_str(),
                  requests.count, entry.store ? "AW" : "AR", relative(requests.first, dispatch).c_str(),
                  relative(requests.last, dispatch).c_str(), requests.before);
      if (written_between(timeline, entry.producer, requests.first, requests.last)) ++overlapped;
    }
    return require_half("made requests, then waited for a later index EG", overlapped, cases.size());
  };
}

// Load write

void test_block_load_write(Builder& b) {
  struct Choice {
    Hazard hazard;
    Form form;
    Producer producer;
  };
  std::vector<Choice> plan;
  for (unsigned round = 0; round < 2; ++round)
    for (Hazard hazard : {Hazard::WAR, Hazard::WAW})
      for (Form form : {Form::UNIT, Form::STRIDED, Form::INDEXED, Form::SEGMENT})
        for (Producer producer : {Producer::INTEGER, Producer::FLOAT}) plan.push_back({hazard, form, producer});
  std::shuffle(plan.begin(), plan.end(), b.random());

  std::vector<Case> cases;
  for (size_t index = 0; index < plan.size(); ++index) {
    const Choice& choice = plan[index];
    Case entry;
    entry.window = window_of(index);
    unsigned psew = producer_sew(b, choice.producer);
    unsigned sew = 8u << b.pick(4);
    uint64_t vl = long_vl(b, vlmax_of(sew, 3));

    // Cover the whole destination, or only its low or high half
    unsigned part = b.chance(0.6) ? 0 : 1 + static_cast<unsigned>(b.pick(2));
    unsigned overlap_reg = DATA_REG + (part == 2 ? 4 : 0);

    b.settle_next();
    IndexPlan indices;
    if (choice.form == Form::INDEXED) indices = ready_indices(b, false, sew, vl, 0);

    // Read or write the destination slowly
    b.gap_next(0);
    b.set(psew, part ? M4 : M8, vlmax_of(psew, part ? 2 : 3));
    refresh_operands(b, choice.producer, psew);
    if (choice.hazard == Hazard::WAW)
      entry.producer = divide(b, choice.producer, overlap_reg, DIVIDEND_REG, DIVISOR_REG);
    else
      entry.producer = divide(b, choice.producer, DIVIDEND_REG, overlap_reg, DIVISOR_REG);

    // Load into it at once
    std::string access;
    if (choice.form == Form::INDEXED)
      entry.access = index_access(b, indices, false, sew, vl, entry.window, false, access);
    else
      entry.access = plain_access(b, choice.form, false, sew, entry.window, b.chance(0.2), access);
    static const char* const parts[] = {"all", "the low half", "the high half"};
    entry.label = access + ", " + (choice.hazard == Hazard::WAW ? "WAW" : "WAR") + " with " +
                  producer_name(choice.producer) + " e" + std::to_string(psew) + " on " + parts[part] +
                  " of the group";
    cases.push_back(entry);
  }
  finish(b, "block_load_write", cases.size());

  b.program.measure = [cases](const Timeline& timeline) -> std::string {
    size_t held = 0;
    for (size_t index = 0; index < cases.size(); ++index) {
      const Case& entry = cases[index];
      int64_t dispatch = cycle_of(timeline.dispatch, entry.access);
      int64_t first = cycle_of(timeline.first_write, entry.producer);
      int64_t last = cycle_of(timeline.last_write, entry.producer);
      int64_t load_first = cycle_of(timeline.first_write, entry.access);
      int64_t load_last = cycle_of(timeline.last_write, entry.access);
      if (dispatch < 0 || first < 0 || last < 0 || load_first < 0)
        return "case " + std::to_string(index) + " was not dispatched or never wrote";
      Traffic beats = traffic_of(timeline, Channel::R, entry.window, last);
      auto writes = timeline.write_count.find(entry.access);
      std::printf("[tb] case %zu, load write of %s: producer wrote %s to %s after dispatch, %zu R beats "
                  "%s to %s, %llu EG writes %s to %s, the last %s cycles from the last R beat\n",
                  index, entry.label.c_str(), relative(first, dispatch).c_str(), relative(last, dispatch).c_str(),
                  beats.count, relative(beats.first, dispatch).c_str(), relative(beats.last, dispatch).c_str(),
                  static_cast<unsigned long long>(writes == timeline.write_count.end() ? 0 : writes->second),
                  relative(load_first, dispatch).c_str(), relative(load_last, dispatch).c_str(),
                  relative(beats.last < 0 ? -1 : load_last, beats.last).c_str());
      if (written_between(timeline, entry.producer, load_first, load_last)) ++held;
    }
    return require_half("wrote EGs, then waited for the producer", held, cases.size());
  };
}

// Mask read

void test_block_mask(Builder& b) {
  struct Choice {
    MaskSource source;
    bool store;
    Form form;
  };
  std::vector<Choice> plan;
  unsigned turn = 0;
  for (unsigned round = 0; round < 3; ++round)
    for (MaskSource source : {MaskSource::COMPARE, MaskSource::DIRECT, MaskSource::FLOAT_COMPARE,
                              MaskSource::LATE_LOW, MaskSource::LATE_HIGH})
      for (bool store : {false, true}) plan.push_back({source, store, static_cast<Form>(turn++ % 4)});
  std::shuffle(plan.begin(), plan.end(), b.random());

  constexpr unsigned MASK_A = 2, MASK_B = 3;
  std::vector<Case> cases;
  for (size_t index = 0; index < plan.size(); ++index) {
    const Choice& choice = plan[index];
    Case entry;
    entry.window = window_of(index);
    entry.store = choice.store;

    // Use both v0 EGs in most cases (e8 with vl above 128)
    unsigned sew = b.chance(0.6) ? 8u : 8u << b.pick(4);
    uint64_t vl = sew == 8 ? 129 + b.pick(128) : long_vl(b, vlmax_of(sew, 3));

    b.settle_next();
    IndexPlan indices;
    if (choice.form == Form::INDEXED) indices = ready_indices(b, choice.store, sew, vl, DIVIDEND_REG);

    // Write v0 slowly
    switch (choice.source) {
      case MaskSource::COMPARE:
        b.gap_next(0);
        b.set(8, M8, 256);
        b.gap_next(0);
        b.int_op(VXOR, VX, DIVISOR_REG, DIVISOR_REG, 0, b.random()(), false);
        b.gap_next(0);
        b.emit(enc::op(VDIVU, false, DIVISOR_REG, DIVIDEND_REG, OPMVV, DIVISOR_REG));
        entry.producer = b.next_step();
        b.gap_next(0);
        b.int_op(VMSGTU, VX, 0, DIVISOR_REG, 0, 0, false);
        break;
      case MaskSource::FLOAT_COMPARE: {
        unsigned fsew = producer_sew(b, Producer::FLOAT);
        b.gap_next(0);
        b.set(fsew, M8, vlmax_of(fsew, 3));
        b.gap_next(0);
        b.int_op(VXOR, VX, DIVISOR_REG, DIVISOR_REG, 0, b.random()(), false);
        b.gap_next(0);
        b.emit(enc::op(VFDIV, false, DIVISOR_REG, DIVIDEND_REG, OPFVV, DIVISOR_REG));
        entry.producer = b.next_step();
        b.gap_next(0);
        b.emit(enc::op(VMFLT, false, DIVISOR_REG, DIVIDEND_REG, OPFVV, 0));
        break;
      }
      case MaskSource::DIRECT:
      case MaskSource::LATE_HIGH: {
        unsigned dsew = b.chance(0.7) ? 8 : 16;
        uint64_t count = vlmax_of(dsew, 0);
        b.gap_next(0);
        b.set(dsew, M1, count);
        b.gap_next(0);
        b.int_op(VXOR, VX, MASK_A, MASK_A, 0, b.random()(), false);
        if (choice.source == MaskSource::LATE_HIGH) {
          b.gap_next(0);
          b.write_vstart(count / 2);
        }
        entry.producer = b.next_step();
        b.gap_next(0);
        b.emit(enc::op(VDIVU, false, MASK_A, MASK_B, OPMVV, 0));
        break;
      }
      case MaskSource::LATE_LOW: {
        unsigned psew = 8u << b.pick(4);
        b.gap_next(0);
        b.set(psew, M8, vlmax_of(psew, 3));
        b.gap_next(0);
        b.int_op(VXOR, VX, DIVISOR_REG, DIVISOR_REG, 0, b.random()(), false);
        b.gap_next(0);
        b.emit(enc::op(VDIVU, false, DIVISOR_REG, DIVIDEND_REG, OPMVV, DIVISOR_REG));
        b.gap_next(0);
        b.set(8, M1, 1 + b.pick(32));
        entry.producer = b.next_step();
        b.gap_next(0);
        b.int_op(VMSGTU, VX, 0, MASK_A, 0, b.pick(256), false);
        break;
      }
    }

    // Issue the masked access at once
    std::string access;
    if (choice.form == Form::INDEXED) {
      entry.access = index_access(b, indices, choice.store, sew, vl, entry.window, true, access);
    } else {
      entry.access = plain_access(b, choice.form, choice.store, sew, entry.window, true, access);
    }
    entry.label = access + ", v0 from " + mask_source_name(choice.source);
    cases.push_back(entry);
  }
  finish(b, "block_mask", cases.size());

  b.program.measure = [cases](const Timeline& timeline) -> std::string {
    size_t waited = 0;
    for (size_t index = 0; index < cases.size(); ++index) {
      const Case& entry = cases[index];
      int64_t dispatch = cycle_of(timeline.dispatch, entry.access);
      int64_t last = cycle_of(timeline.last_write, entry.producer);
      if (dispatch < 0 || last < 0) return "case " + std::to_string(index) + " was not dispatched or v0 never written";
      Traffic requests = traffic_of(timeline, entry.store ? Channel::AW : Channel::AR, entry.window, last);
      std::printf("[tb] case %zu, v0 of %s: v0 written %s after dispatch, %zu %s from %s, %zu of them before it\n",
                  index, entry.label.c_str(), relative(last, dispatch).c_str(), requests.count,
                  entry.store ? "AW" : "AR", relative(requests.first, dispatch).c_str(), requests.before);
      if (last > dispatch) ++waited;
    }
    return require_half("were dispatched before their v0 was written", waited, cases.size());
  };
}

}  // namespace

void add_block_tests(std::map<std::string, TestBuilder>& table) {
  table["block_store_data"] = test_block_store_data;
  table["block_index"] = test_block_index;
  table["block_load_write"] = test_block_load_write;
  table["block_mask"] = test_block_mask;
}

}  // namespace tb
