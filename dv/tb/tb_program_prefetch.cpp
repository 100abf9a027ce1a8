// Stride prefetcher programs
#include <algorithm>
#include <cstdio>
#include <limits>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "tb_program.h"

namespace tb {

namespace {

constexpr uint64_t LINE = 64;
constexpr uint64_t PAGE = 0x1000;
constexpr uint64_t VA_MASK = (1ull << 39) - 1;
constexpr unsigned TABLE_ENTRIES = 4;
constexpr int64_t STRIDE_LIMIT = 32768;
constexpr size_t QUEUE_ENTRIES = 8;
constexpr size_t OUTSTANDING = 16;
constexpr unsigned STRIDE_REG = 13;
constexpr unsigned INDEX_GROUP = 24;
constexpr uint8_t RESP_SLVERR = 2;
constexpr uint8_t RESP_DECERR = 3;
constexpr uint64_t NEVER = std::numeric_limits<uint64_t>::max();

// Memory areas, clear of the prologue's registers at PLAIN_BASE + 0xF0000
constexpr uint64_t LINES_AREA = PLAIN_BASE + 0x20000ull;
constexpr uint64_t TABLE_AREA = PLAIN_BASE + 0x60000ull;
constexpr uint64_t REGION_BASE = PLAIN_BASE + 0x70000ull;
constexpr unsigned REGION_SIZE = 14;
constexpr uint64_t CHECK_VA = 0x02000000ull;
constexpr uint64_t CHECK_PA = PLAIN_BASE + 0x80000ull;
constexpr uint64_t HIGH_VA = 0xFFFFFFC000000000ull;
constexpr uint64_t LOW_TOP_VA = 0x0000003FFFFFF000ull;
constexpr uint64_t TRIM_VA = 0x03000000ull;
constexpr uint64_t TRIM_PA = PLAIN_BASE + 0x90000ull;
constexpr uint64_t FLOW_AREA = PLAIN_BASE + 0xA0000ull;
constexpr uint64_t RATE_AREA = PLAIN_BASE + 0x10000ull;

// Cold-line loop of the rate target
constexpr uint64_t RATE_ELEMENTS = 4096;
constexpr uint64_t RATE_ARRAY = RATE_ELEMENTS * 4;
constexpr uint64_t RATE_SET = 0x10000;
constexpr unsigned RATE_SETS = 5;
constexpr double RATE_BOUND = 1.25;
constexpr unsigned WALK_ROWS = 64;
constexpr uint64_t WALK_PITCH = 1000;

// Latencies of the slow windows
constexpr unsigned HELD_LATENCY = 1200;
constexpr unsigned KILL_LATENCY = 300;
constexpr unsigned IDLE_SLACK = 40;

uint64_t line_of(uint64_t address) {
  return address & ~(LINE - 1);
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

std::string list(const std::vector<uint64_t>& lines) {
  std::string text;
  for (size_t index = 0; index < lines.size() && index < 8; ++index) text += (index ? " " : "") + hex(lines[index]);
  if (lines.size() > 8) text += " ...";
  return text.empty() ? "none" : text;
}

// Value that a write of raw leaves in kdypf
uint64_t read_back(uint64_t raw) {
  unsigned size = std::min(40u, std::max(12u, static_cast<unsigned>((raw >> 3) & 63)));
  uint64_t base = (raw >> 12) & ((1ull << 28) - 1);
  base &= ~((1ull << (size - 12)) - 1);
  return (raw & 7) | uint64_t{size} << 3 | base << 12;
}

uint64_t raw_value(bool enable, unsigned distance, unsigned size, uint64_t base) {
  return (enable ? 1 : 0) | uint64_t{distance - 1} << 1 | uint64_t{size & 63} << 3 | (base & 0xFFFFFFF000ull);
}

// Lines of one footprint, first and last inclusive, modulo 2^64
struct LineRange {
  uint64_t first = 0, last = 0;
  bool holds(uint64_t line) const { return line - first <= last - first; }
};

// Training table as the interface specification states it
class StrideTable {
 public:
  void flush() {
    for (Entry& entry : entries_) entry = Entry();
  }

  std::vector<uint64_t> train(uint32_t word, uint64_t base, uint64_t length, unsigned distance) {
    Entry* entry = nullptr;
    for (Entry& candidate : entries_)
      if (candidate.valid && candidate.word == word) entry = &candidate;

    // Allocate on a miss, round robin, empty or not
    if (!entry) {
      Entry& fresh = entries_[next_];
      next_ = (next_ + 1) % TABLE_ENTRIES;
      fresh = Entry();
      fresh.valid = true;
      fresh.word = word;
      fresh.last_base = base;
      return {};
    }

    int64_t stride = static_cast<int64_t>(base - entry->last_base);
    entry->last_base = base;
    if (stride == 0 || stride >= STRIDE_LIMIT || stride <= -STRIDE_LIMIT) {
      entry->confidence = 0;
      entry->target_valid = false;
      return {};
    }
    if (entry->confidence == 0 || stride != entry->stride) {
      entry->stride = stride;
      entry->confidence = 1;
      entry->target_valid = false;
      return {};
    }

    // Confident: footprints first to D, each in ascending line order
    unsigned first = entry->confidence == 1 ? 1 : distance;
    entry->confidence = 2;
    auto footprint = [&](unsigned k) {
      uint64_t start = base + static_cast<uint64_t>(stride) * k;
      return LineRange{line_of(start), line_of(start + length - 1)};
    };
    std::vector<uint64_t> lines;
    for (unsigned k = first; k <= distance; ++k) {
      LineRange range = footprint(k);
      for (uint64_t line = range.first;; line += LINE) {
        bool skip = footprint(0).holds(line) || footprint(k - 1).holds(line) ||
                    (entry->target_valid && entry->target.holds(line));
        if (!skip) lines.push_back(line);
        if (line == range.last) break;
      }
    }
    entry->target = footprint(distance);
    entry->target_valid = true;
    return lines;
  }

 private:
  struct Entry {
    bool valid = false;
    uint32_t word = 0;
    uint64_t last_base = 0;
    int64_t stride = 0;
    unsigned confidence = 0;
    bool target_valid = false;
    LineRange target;
  };
  Entry entries_[TABLE_ENTRIES];
  unsigned next_ = 0;
};

enum class Kind { UNIT, SEGMENT, WHOLE, MASK, STRIDED, INDEXED, STORE };

struct Access {
  Kind kind = Kind::UNIT;
  unsigned eew = 32;
  unsigned fields = 1;
  unsigned reg = 8;
  bool masked = false;
  bool fault_first = false;
  uint64_t trimmed = 0;  // vl after a fault-only-first trim, 0 when it does not trim
};

// Prefetch lines that one load must put on AR
struct Plan {
  size_t step = 0;
  std::string label;
  std::vector<uint64_t> generated;  // virtual lines in generation order
  std::vector<uint64_t> lines;      // physical lines that pass the checks
  bool complete = true;             // every line must be read, not only some
  unsigned prot = 2;
};

// Builds a program and works out its prefetch lines from the specification
class Script {
 public:
  explicit Script(Builder& builder) : b(builder) {}

  Builder& b;
  StrideTable table;
  uint64_t csr = read_back(0);
  std::map<uint64_t, Mapping> pages;
  std::set<uint64_t> walked;
  std::vector<Plan> plans;
  uint64_t vl = 0;
  bool legal = true;

  unsigned distance() const { return static_cast<unsigned>((csr >> 1) & 3) + 1; }
  bool enabled() const { return csr & 1; }

  void enable(bool on, unsigned distance, unsigned size = 40, uint64_t base = 0) {
    b.prefetch(on, distance, size, base);
    csr = read_back(raw_value(on, distance, size, base));
    table.flush();
  }

  // Any CSR form on kdypf, with the read-back rules of the specification
  void access(unsigned funct3, unsigned rs1, uint64_t value) {
    uint64_t operand = funct3 >= 5 ? rs1 : value;
    bool writes = (funct3 & 3) == 1 || rs1 != 0;
    b.csr(csr_number::KDYPF, funct3, rs1, value);
    if (!writes) return;
    switch (funct3 & 3) {
      case 1: csr = read_back(operand); break;
      case 2: csr = read_back(csr | operand); break;
      default: csr = read_back(csr & ~operand); break;
    }
    table.flush();
  }

  void sfence() {
    b.sfence();
    table.flush();
    walked.clear();
  }

  void set(unsigned sew, unsigned lmul_code, uint64_t avl) {
    b.set(sew, lmul_code, avl);
    vl = std::min<uint64_t>(avl, (256u << lmul_code) / sew);
  }

  void map(uint64_t va, uint64_t pa, bool r = true, bool x = false, bool u = false, bool a = true) {
    Mapping mapping;
    mapping.va = va;
    mapping.pa = pa;
    mapping.r = r;
    mapping.w = r;
    mapping.x = x;
    mapping.u = u;
    mapping.a = a;
    mapping.d = a;
    b.program.table.push_back(mapping);
    pages[va & VA_MASK] = mapping;
  }

  // Touch one byte with a strided load, which never trains, so that the walk fills the micro-TLB
  void walk(uint64_t va) {
    set(8, 0, 1);
    b.strided(false, 8, 31, va, STRIDE_REG, 1, false);
    walked.insert(va & VA_MASK & ~(PAGE - 1));
  }

  // Emit one access and note the lines that it must prefetch
  Plan& load(const Access& access, uint64_t base, const std::string& label, bool settle = true) {
    if (settle) b.settle_next();
    Plan plan;
    plan.step = b.next_step();
    plan.label = label;
    plan.prot = 2 | (b.context.priv != 0 ? 1 : 0);
    uint64_t evl = access.trimmed ? access.trimmed : vl;
    uint64_t length = 0;
    switch (access.kind) {
      case Kind::UNIT:
        b.unit_load(access.eew, access.reg, base, access.masked, access.fault_first);
        length = evl * access.eew / 8;
        break;
      case Kind::SEGMENT:
        b.segment(false, access.fields, access.eew, access.reg, base, access.masked, access.fault_first);
        length = evl * access.fields * access.eew / 8;
        break;
      case Kind::WHOLE:
        b.whole_load(access.fields, access.eew, access.reg, base);
        length = access.fields * 32ull;
        break;
      case Kind::MASK:
        b.mask_load(access.reg, base);
        length = (vl + 7) / 8;
        break;
      case Kind::STRIDED:
        b.strided(false, access.eew, access.reg, base, STRIDE_REG, static_cast<int64_t>(access.fields) * 8,
                  access.masked);
        break;
      case Kind::INDEXED:
        b.indexed(false, false, access.eew, access.reg, INDEX_GROUP, base, access.masked);
        break;
      case Kind::STORE:
        b.unit_store(access.eew, access.reg, base, access.masked);
        break;
    }
    if (legal) b.program.steps.back().verdict = Verdict::LEGAL;

    // Only unit-stride loads with a body train, and only while EN is set
    if (enabled() && length > 0) {
      plan.generated = table.train(b.program.steps.back().dispatch.insn, base, length, distance());
      plan.complete = plan.generated.size() <= QUEUE_ENTRIES && settle;
      for (uint64_t line : plan.generated) {
        uint64_t pa = 0;
        if (passes(line, pa)) plan.lines.push_back(pa);
      }
    }
    plans.push_back(plan);
    return plans.back();
  }

  // The checks of one line under the current context and kdypf
  bool passes(uint64_t va, uint64_t& pa) const {
    const Context& context = b.context;
    if (!context.xlate) {
      if (va >> 40) return false;
      pa = va;
    } else {
      int64_t upper = static_cast<int64_t>(va) >> 38;
      if (upper != 0 && upper != -1) return false;
      uint64_t page = va & VA_MASK & ~(PAGE - 1);
      auto found = pages.find(page);
      if (!walked.count(page) || found == pages.end()) return false;
      const Mapping& leaf = found->second;
      bool readable = leaf.r || (leaf.x && context.mxr);
      bool allowed = leaf.u ? context.priv == 0 || context.sum : context.priv != 0;
      if (!readable || !leaf.a || !allowed) return false;
      pa = leaf.pa + (va & (PAGE - 1));
    }
    unsigned size = static_cast<unsigned>((csr >> 3) & 63);
    return (pa >> size) == ((csr & 0xFFFFFFF000ull) >> size);
  }
};

// Prefetch reads between the dispatch of one plan and that of the next
std::string check_windows(const Timeline& timeline, const std::vector<Plan>& plans, size_t& lines_read) {
  std::vector<uint64_t> starts;
  for (const Plan& plan : plans) {
    auto found = timeline.dispatch.find(plan.step);
    if (found == timeline.dispatch.end()) return "step " + std::to_string(plan.step) + " was not dispatched";
    starts.push_back(found->second);
  }
  const auto& reads = timeline.prefetch_reads;
  if (!reads.empty() && (starts.empty() || reads.front().cycle < starts.front()))
    return "prefetch read of " + hex(reads.front().line) + " at cycle " + std::to_string(reads.front().cycle) +
           " before any training load";
  size_t next = 0;

  for (size_t index = 0; index < plans.size(); ++index) {
    const Plan& plan = plans[index];
    uint64_t end = index + 1 < plans.size() ? starts[index + 1] : NEVER;
    std::vector<uint64_t> seen;
    for (; next < reads.size() && reads[next].cycle < end; ++next) {
      if (reads[next].prot != plan.prot)
        return "prefetch of " + hex(reads[next].line) + " has ARPROT " + std::to_string(reads[next].prot) +
               ", expected " + std::to_string(plan.prot);
      seen.push_back(reads[next].line);
    }
    lines_read += seen.size();
    if (!plan.lines.empty() || !seen.empty())
      std::printf("[tb] step %zu %s: %zu lines generated, %zu pass the checks, %zu read\n", plan.step,
                  plan.label.c_str(), plan.generated.size(), plan.lines.size(), seen.size());

    // Every line in order, or for a crowded queue only lines of the plan in order
    bool matches = seen == plan.lines;
    if (!plan.complete) {
      matches = true;
      size_t cursor = 0;
      for (uint64_t line : seen) {
        while (cursor < plan.lines.size() && plan.lines[cursor] != line) ++cursor;
        if (cursor == plan.lines.size()) {
          matches = false;
          break;
        }
        ++cursor;
      }
    }
    if (!matches)
      return "step " + std::to_string(plan.step) + " (" + plan.label + "): expected " + list(plan.lines) +
             (plan.complete ? "" : " or a part of them") + ", read " + list(seen);
  }
  return "";
}

// Every prefetch read in program order, all planned lines or, when lines may be dropped, some of them
std::string check_sequence(const Timeline& timeline, const std::vector<Plan>& plans, bool every_line) {
  std::vector<uint64_t> expected, seen;
  for (const Plan& plan : plans) expected.insert(expected.end(), plan.lines.begin(), plan.lines.end());
  for (const auto& read : timeline.prefetch_reads) seen.push_back(read.line);
  std::printf("[tb] %zu prefetch lines planned, %zu read\n", expected.size(), seen.size());
  if (every_line) return seen == expected ? "" : "prefetch lines " + list(seen) + ", expected " + list(expected);
  size_t cursor = 0;
  for (uint64_t line : seen) {
    while (cursor < expected.size() && expected[cursor] != line) ++cursor;
    if (cursor == expected.size()) return "prefetch of " + hex(line) + " out of order or not planned";
    ++cursor;
  }
  return "";
}

// The model's predictor must agree with the lines worked out here
std::string check_predictor(const Timeline& timeline, const std::vector<Plan>& plans) {
  std::map<size_t, const std::vector<kdy::PrefetchLine>*> model;
  for (const auto& training : timeline.trainings)
    if (!training.prologue) model[training.step] = &training.event.lines;
  for (const Plan& plan : plans) {
    auto found = model.find(plan.step);
    std::vector<uint64_t> predicted;
    if (found != model.end())
      for (const auto& line : *found->second) predicted.push_back(line.va);
    if (predicted != plan.generated)
      return "the model predicts " + list(predicted) + " for step " + std::to_string(plan.step) + " (" + plan.label +
             "), the specification " + list(plan.generated);
  }
  return "";
}

// Finish a directed program whose lines are all planned
void judge_plans(Script& script, size_t minimum_reads) {
  std::vector<Plan> plans = script.plans;
  script.b.program.measure = [plans, minimum_reads](const Timeline& timeline) -> std::string {
    size_t read = 0;
    std::string error = check_windows(timeline, plans, read);
    if (error.empty()) error = check_predictor(timeline, plans);
    size_t expected = 0;
    for (const Plan& plan : plans) expected += plan.lines.size();
    std::printf("[tb] %zu prefetch lines expected, %zu read, %zu training loads\n", expected, read, plans.size());
    if (error.empty() && read < minimum_reads)
      error = "only " + std::to_string(read) + " prefetch reads, at least " + std::to_string(minimum_reads) + " planned";
    return error;
  };
}

// Fixed memory returns reads in AR order, so a test that holds prefetches in a slow window takes random memory
void directed(Builder& b, bool fixed = true) {
  b.program.fixed_memory = fixed;
  b.program.prefetch_off = true;
  b.program.query_rate = 0.0;
}

// Loop shapes of the distance sweep
struct Shape {
  const char* label;
  Access access;
  unsigned sew, lmul_code;
  uint64_t avl;
  int64_t stride;
  uint64_t offset;
};

const Shape SHAPES[] = {
    {"vle32.v m4", {Kind::UNIT, 32, 1, 8}, 32, 2, 32, 128, 0},
    {"masked vle32.v m2, negative stride", {Kind::UNIT, 32, 1, 16, true}, 32, 1, 16, -192, 0},
    {"vle16.v, misaligned base", {Kind::UNIT, 16, 1, 20}, 16, 0, 16, 48, 40},
    {"vlseg3e16.v", {Kind::SEGMENT, 16, 3, 24}, 16, 0, 16, 96, 8},
    {"vl2re32.v", {Kind::WHOLE, 32, 2, 28}, 32, 0, 8, 320, 16},
    {"vlm.v", {Kind::MASK, 8, 1, 4}, 8, 3, 200, 40, 50},
};

constexpr unsigned LOOP_RUNS = 6;

void test_prefetch_lines(Builder& b) {
  directed(b);
  Script script(b);
  for (unsigned distance = 1; distance <= 4; ++distance) {
    b.settle_next();
    script.enable(true, distance);
    unsigned index = 0;
    for (const Shape& shape : SHAPES) {
      uint64_t base = LINES_AREA + (distance - 1) * 0x10000ull + index++ * 0x2000 + 0x1000 + shape.offset;
      script.set(shape.sew, shape.lmul_code, shape.avl);
      for (unsigned run = 0; run < LOOP_RUNS; ++run)
        script.load(shape.access, base + static_cast<uint64_t>(shape.stride * run),
                    std::string(shape.label) + " D=" + std::to_string(distance) + " run " + std::to_string(run));
    }
  }
  judge_plans(script, 60);
}

// Stride changes, five loads in four entries, a changing vl and loads that never train
void test_prefetch_table(Builder& b) {
  directed(b);
  Script script(b);
  b.settle_next();
  script.enable(true, 2);
  Access unit{Kind::UNIT, 32, 1, 8};

  // Stride change, zero stride, a stride at the limit and one just below it
  uint64_t base = TABLE_AREA;
  script.set(32, 1, 16);
  const int64_t strides[] = {64, 64, 64, 64, 128, 128, 128, 0, 64, 64, STRIDE_LIMIT, -64, -64, STRIDE_LIMIT - 64,
                             64, 64, 64};
  script.load(unit, base, "stride change, first run");
  for (int64_t stride : strides) {
    base += static_cast<uint64_t>(stride);
    script.load(unit, base, "stride change, stride " + std::to_string(stride));
  }

  // Five static loads in turn keep evicting each other, four do not
  uint64_t bases[5];
  for (unsigned load = 0; load < 5; ++load) bases[load] = TABLE_AREA + 0x2000 + load * 0x800;
  for (unsigned count : {5u, 4u}) {
    for (unsigned run = 0; run < 5; ++run)
      for (unsigned load = 0; load < count; ++load) {
        Access access{Kind::UNIT, 32, 1, 16 + 2 * load};
        bases[load] += 64;
        script.load(access, bases[load], std::to_string(count) + " loads, load " + std::to_string(load));
      }
  }

  // Accesses that never train leave a confident entry in place
  Access kept{Kind::UNIT, 32, 1, 26};
  uint64_t kept_base = TABLE_AREA + 0x5000;
  for (unsigned run = 0; run < 3; ++run) script.load(kept, kept_base + run * 64, "kept entry");
  b.int_op(VAND, VX, INDEX_GROUP, INDEX_GROUP, 0, 0x3C, false);
  for (unsigned run = 0; run < 4; ++run) {
    uint64_t other = TABLE_AREA + 0x6000 + run * 64;
    script.load({Kind::STRIDED, 32, 1, 8}, other, "strided");
    script.load({Kind::INDEXED, 32, 1, 10}, other + 0x400, "indexed");
    script.load({Kind::STORE, 32, 1, 12}, other + 0x800, "store");
    script.load({Kind::STORE, 16, 1, 14}, other + 0xC00, "another store");
    script.load({Kind::STRIDED, 16, 0, 16}, other + 0x1000, "zero stride");
  }
  for (unsigned run = 3; run < 5; ++run) script.load(kept, kept_base + run * 64, "kept entry");

  // A row walk whose vl changes from row to row
  Access row{Kind::UNIT, 32, 1, 0};
  const uint64_t lengths[] = {64, 64, 40, 64, 17, 64, 33, 64};
  for (unsigned run = 0; run < 8; ++run) {
    script.set(32, 3, lengths[run]);
    script.load(row, TABLE_AREA + 0x8000 + run * 512, "vl " + std::to_string(script.vl));
  }

  // A fault-only-first load trimmed to 32 elements at a faulting page
  b.context = translated_context();
  for (unsigned page = 0; page < 8; ++page) {
    if (page == 3) {
      Mapping fault;
      fault.kind = Mapping::PAGE_FAULT;
      fault.va = TRIM_VA + page * PAGE;
      b.program.table.push_back(fault);
      continue;
    }
    script.map(TRIM_VA + page * PAGE, TRIM_PA + page * PAGE);
  }
  for (unsigned page : {0u, 1u, 2u, 4u, 5u, 6u, 7u}) script.walk(TRIM_VA + page * PAGE);
  b.settle_next();
  script.enable(true, 4);
  script.set(32, 3, 64);
  Access trim{Kind::UNIT, 32, 1, 8, false, true};
  for (unsigned page = 1; page <= 3; ++page) {
    if (page == 3) trim.trimmed = 32;
    script.load(trim, TRIM_VA + page * PAGE - 128, page == 3 ? "vle32ff.v trimmed to vl 32" : "vle32ff.v");
  }
  b.settle_next();
  script.set(32, 3, 64);
  b.context = Context();
  judge_plans(script, 30);
}

// Lines dropped by the checks, and a disabled prefetcher
void test_prefetch_checks(Builder& b) {
  directed(b);
  Script script(b);
  b.program.min_walks = 8;

  // Pages: training pages, a page never walked, a user page, an execute-only page, one with A clear
  b.context = translated_context();
  for (unsigned page = 0; page < 8; ++page) {
    bool user = page == 3, execute_only = page == 5, accessed = page != 7;
    script.map(CHECK_VA + page * PAGE, CHECK_PA + page * PAGE, !execute_only, execute_only, user, accessed);
  }
  script.map(HIGH_VA, CHECK_PA + 8 * PAGE);
  script.map(LOW_TOP_VA, CHECK_PA + 9 * PAGE);

  // Walk every page but the one that must miss, each under a context that may read it
  for (unsigned page : {0u, 2u, 4u, 6u}) script.walk(CHECK_VA + page * PAGE);
  b.context.sum = true;
  script.walk(CHECK_VA + 3 * PAGE);
  b.context.sum = false;
  b.context.mxr = true;
  script.walk(CHECK_VA + 5 * PAGE);
  b.context.mxr = false;
  script.walk(HIGH_VA);
  script.walk(LOW_TOP_VA);

  // The page with A clear is walked by a fault-only-first load that it trims
  script.set(8, 0, 32);
  b.unit_load(8, 30, CHECK_VA + 7 * PAGE - 16, false, true);

  b.settle_next();
  script.enable(true, 2);
  script.set(32, 0, 8);
  auto walk_to = [&](unsigned reg, uint64_t end, int64_t stride, unsigned runs, const std::string& label) {
    Access access{Kind::UNIT, 32, 1, reg};
    uint64_t base = end - static_cast<uint64_t>(stride * static_cast<int64_t>(runs));
    for (unsigned run = 0; run < runs; ++run) {
      base += static_cast<uint64_t>(stride);
      script.load(access, base, label);
    }
  };

  // Micro-TLB miss: targets run into page 1, never walked
  walk_to(1, CHECK_VA + PAGE - 64, 64, 4, "into a page not in the micro-TLB");

  // A user page from S without SUM, then with it
  walk_to(2, CHECK_VA + 3 * PAGE - 64, 64, 4, "into a user page without SUM");
  b.context.sum = true;
  walk_to(3, CHECK_VA + 3 * PAGE - 64, 64, 4, "into a user page with SUM");
  b.context.sum = false;

  // An execute-only page without MXR, then with it
  walk_to(4, CHECK_VA + 5 * PAGE - 64, 64, 4, "into an execute-only page without MXR");
  b.context.mxr = true;
  walk_to(5, CHECK_VA + 5 * PAGE - 64, 64, 4, "into an execute-only page with MXR");
  b.context.mxr = false;

  // A page with A clear
  walk_to(6, CHECK_VA + 7 * PAGE - 64, 64, 4, "into a page with A clear");

  // Down from the canonical upper half into addresses that alias the top page of the lower half
  walk_to(7, HIGH_VA, -64, 4, "below the upper half");

  // Region edges without translation, with BASE bits below SIZE ignored
  b.context = Context();
  b.settle_next();
  script.enable(true, 2, REGION_SIZE, REGION_BASE + 0x2000);
  script.access(2, 0, 0);
  uint64_t region_end = REGION_BASE + (1ull << REGION_SIZE);
  script.set(32, 0, 8);
  walk_to(9, region_end - 64, 64, 5, "up to the top of the region");
  walk_to(10, REGION_BASE, -64, 5, "down to the bottom of the region");
  walk_to(11, region_end + 0x1000, 64, 5, "outside the region");

  // Disabled
  b.settle_next();
  script.enable(false, 4);
  walk_to(12, REGION_BASE + 0x1000, 64, 5, "disabled");
  b.settle_next();
  script.enable(true, 4, REGION_SIZE, REGION_BASE);
  walk_to(13, REGION_BASE + 0x1800, 64, 3, "enabled again");

  std::vector<Plan> plans = script.plans;
  uint64_t missed_page = (CHECK_VA + PAGE) >> 12;
  b.program.measure = [plans, missed_page](const Timeline& timeline) -> std::string {
    size_t read = 0;
    std::string error = check_windows(timeline, plans, read);
    if (error.empty()) error = check_predictor(timeline, plans);
    unsigned walks = 0;
    for (const auto& walk : timeline.walks) {
      walks += walk.second == missed_page;
      if (walk.second == missed_page && error.empty())
        error = "a walk of page " + hex(missed_page << 12) + " at cycle " + std::to_string(walk.first);
    }
    std::printf("[tb] %zu prefetch reads, %zu walks in all, %u of the page that must miss\n", read,
                timeline.walks.size(), walks);
    if (error.empty() && read == 0) error = "no prefetch read passed the checks";
    return error;
  };
}

// A kdypf write under the data privilege of S and U takes effect (design review row 30)
void test_prefetch_mprv(Builder& b) {
  directed(b);
  Script script(b);
  script.set(32, 0, 16);
  auto run = [&](unsigned reg, uint64_t base, const std::string& label) {
    Access access{Kind::UNIT, 32, 1, reg};
    for (unsigned index = 0; index < 5; ++index) script.load(access, base + index * 64, label);
  };

  // Written with data privilege S, then read and used under U
  b.context.priv = 1;
  b.settle_next();
  script.enable(true, 2);
  b.program.steps.back().verdict = Verdict::LEGAL;
  run(8, FLOW_AREA, "after a write under S");
  b.context.priv = 0;
  script.access(2, 0, 0);
  b.program.steps.back().verdict = Verdict::LEGAL;
  run(9, FLOW_AREA + 0x400, "under U");

  // Disabled from U
  b.settle_next();
  script.enable(false, 2);
  b.program.steps.back().verdict = Verdict::LEGAL;
  run(10, FLOW_AREA + 0x800, "disabled under U");

  // The immediate form leaves SIZE 0, which reads back as 12, so nothing lies in the region
  b.context.priv = 1;
  b.settle_next();
  script.access(5, 5, 0);
  run(11, FLOW_AREA + 0xC00, "region of 4 KB at 0");

  // CSRRS makes SIZE 44 from the legal old value, which reads back as 40
  b.settle_next();
  script.access(2, 11, 40u << 3);
  run(12, FLOW_AREA + 0x1000, "after csrrs");

  // CSRRC clears EN, and CSRRSI with uimm 0 writes nothing
  b.settle_next();
  script.access(6, 0, 0);
  run(13, FLOW_AREA + 0x1400, "after csrrsi with 0");
  b.settle_next();
  script.access(3, 11, 1);
  run(14, FLOW_AREA + 0x1800, "after csrrc of EN");
  b.context.priv = 3;
  script.access(2, 0, 0);
  judge_plans(script, 10);
}

// SLVERR and DECERR on prefetch beats (design review row 31)
void test_prefetch_errors(Builder& b) {
  directed(b);
  b.program.error_rate = 1.0;
  Script script(b);
  b.settle_next();
  script.enable(true, 2);
  script.set(32, 0, 8);
  Access access{Kind::UNIT, 32, 1, 8};
  for (unsigned run = 0; run < 16; ++run) script.load(access, FLOW_AREA + 0x2000 + run * 64, "run " + std::to_string(run));
  b.settle_next();
  b.csr_read(csr_number::VL);
  b.csr_read(csr_number::VSTART);

  std::vector<Plan> plans = script.plans;
  b.program.measure = [plans](const Timeline& timeline) -> std::string {
    size_t read = 0;
    std::string error = check_windows(timeline, plans, read);
    const auto& reports = timeline.error_reports;
    auto reported = [&](uint64_t address, bool prefetch, uint64_t after) {
      return std::any_of(reports.begin(), reports.end(), [&](const BusErrorReport& report) {
        return report.address == address && !report.write && report.prefetch == prefetch && report.cycle >= after;
      });
    };

    // Each failed prefetch beat reported with the flag, and a later demand read of its line with its own report
    unsigned slave_errors = 0, decode_errors = 0, read_again = 0;
    for (const auto& prefetch : timeline.prefetch_reads) {
      slave_errors += prefetch.resp == RESP_SLVERR;
      decode_errors += prefetch.resp == RESP_DECERR;
      if (prefetch.resp == 0 || prefetch.return_cycle == 0) continue;
      if (error.empty() && !reported(prefetch.line, true, prefetch.return_cycle))
        error = "the failed prefetch beat of " + hex(prefetch.line) + " has no report with berr_pf_o set";
      for (const BusEvent& event : timeline.bus) {
        if (event.channel != Channel::AR || line_of(event.address) != prefetch.line ||
            event.cycle <= prefetch.return_cycle)
          continue;
        ++read_again;
        if (error.empty() && !reported(event.address, false, event.cycle))
          error = "the demand read of " + hex(event.address) + " at cycle " + std::to_string(event.cycle) +
                  ", after its line's prefetch failed, has no report of its own";
        break;
      }
    }
    const auto& counts = timeline.prefetch;
    std::printf("[tb] %zu prefetch reads: %u SLVERR, %u DECERR, %llu reports with the prefetch flag, %llu without; "
                "%u failed lines read again on demand\n",
                timeline.prefetch_reads.size(), slave_errors, decode_errors,
                static_cast<unsigned long long>(counts.error_reports),
                static_cast<unsigned long long>(counts.demand_error_reports), read_again);
    if (!error.empty()) return error;
    if (slave_errors == 0 || decode_errors == 0) return "a prefetch beat got no SLVERR or no DECERR";
    if (counts.error_reports != slave_errors + decode_errors)
      return std::to_string(counts.error_reports) + " prefetch error reports for " +
             std::to_string(slave_errors + decode_errors) + " failed prefetch beats";
    if (read_again == 0) return "no failed prefetch line was read again on demand";
    return "";
  };
}

// Flow programs

// Two loads whose eight lines each go to a slow window, so that 16 prefetches stay outstanding
struct Held {
  std::vector<uint64_t> lines;
  size_t last_step = 0;
};

Held hold_sixteen(Script& script, uint64_t area, unsigned latency) {
  Builder& b = script.b;
  Held held;
  script.set(32, 2, 32);
  for (unsigned load = 0; load < 2; ++load) {
    uint64_t base = area + load * 0x1000;
    Access access{Kind::UNIT, 32, 1, 8 + 4 * load};
    for (unsigned run = 0; run < 3; ++run) {
      if (load == 1 && run == 0) b.hold_next(held.last_step, 40);
      Plan& plan = script.load(access, base + run * 128, "held load " + std::to_string(load), false);
      held.last_step = plan.step;
      held.lines.insert(held.lines.end(), plan.lines.begin(), plan.lines.end());
    }
    b.program.slow_windows.push_back({base + 3 * 128, base + 8 * 128, latency, latency, 0});
  }
  return held;
}

enum class Flush { WRITE_SAME, WRITE_OFF, SFENCE };

const char* flush_name(Flush flush) {
  return flush == Flush::WRITE_SAME ? "kdypf write of the same value"
                                    : flush == Flush::WRITE_OFF ? "kdypf write of 0" : "sfence.vma";
}

void emit_flush(Script& script, Flush flush) {
  if (flush == Flush::SFENCE)
    script.sfence();
  else if (flush == Flush::WRITE_SAME)
    script.enable(true, 4);
  else
    script.enable(false, 4);
}

struct FlushTrial {
  std::string label;
  std::vector<uint64_t> held, waiting;
  size_t last_training = 0, flush = 0, marker = 0;
  size_t stages = 0;  // lines behind the held ones, 0 for a flush in generation
};

// No line after an answered flush, and idle_o right after the last held beat
void judge_flush(Builder& b, const std::vector<FlushTrial>& trials) {
  b.program.measure = [trials](const Timeline& timeline) -> std::string {
    const auto& reads = timeline.prefetch_reads;
    unsigned generation_met = 0, dropped_met = 0, generation_trials = 0;
    for (const FlushTrial& trial : trials) {
      auto response = timeline.response.find(trial.flush);
      auto trained = timeline.response.find(trial.last_training);
      auto training_dispatch = timeline.dispatch.find(trial.last_training);
      auto marker = timeline.dispatch.find(trial.marker);
      if (response == timeline.response.end() || trained == timeline.response.end() ||
          training_dispatch == timeline.dispatch.end() || marker == timeline.dispatch.end())
        return "trial " + trial.label + " did not run";
      uint64_t flush_cycle = response->second;

      // Count the held lines that were outstanding when the flush was answered
      std::set<uint64_t> held(trial.held.begin(), trial.held.end()), waiting(trial.waiting.begin(), trial.waiting.end());
      unsigned outstanding = 0, waiting_before = 0;
      uint64_t last_return = 0;
      for (const auto& read : reads) {
        if (held.count(read.line) && read.cycle < flush_cycle &&
            (read.return_cycle == 0 || read.return_cycle > flush_cycle))
          ++outstanding;
        if (held.count(read.line)) last_return = std::max(last_return, read.return_cycle);
        if (waiting.count(read.line) && read.cycle <= flush_cycle && read.cycle >= training_dispatch->second)
          ++waiting_before;
        if (read.cycle > flush_cycle && read.cycle < marker->second + 1)
          return trial.label + ": prefetch of " + hex(read.line) + " at cycle " + std::to_string(read.cycle) +
                 ", after the flush was answered at cycle " + std::to_string(flush_cycle);
      }

      if (trial.held.empty()) {
        // No line may follow the flush. With at most eight lines only the flush can have dropped the unread ones,
        // and with fewer cycles than lines since the training load some were not yet generated.
        uint64_t after = flush_cycle - trained->second;
        bool in_generation = after + 2 < trial.waiting.size();
        generation_met += in_generation;
        dropped_met += trial.waiting.size() <= QUEUE_ENTRIES && waiting_before < trial.waiting.size();
        ++generation_trials;
        std::printf("[tb] %s: flush answered %llu cycles after the training load, %u of %zu lines read before it%s\n",
                    trial.label.c_str(), static_cast<unsigned long long>(after), waiting_before,
                    trial.waiting.size(), in_generation ? ", so generation was still running" : "");
        continue;
      }

      // 16 held lines outstanding and the waiting lines never read, then idle_o soon after the last return
      uint64_t idle = marker->second;
      std::printf("[tb] %s: %u prefetches outstanding at the flush, %u waiting lines read, last held line returned "
                  "at %llu, idle_o high by %llu\n",
                  trial.label.c_str(), outstanding, waiting_before, static_cast<unsigned long long>(last_return),
                  static_cast<unsigned long long>(idle));
      if (outstanding != OUTSTANDING)
        return trial.label + ": " + std::to_string(outstanding) + " prefetches outstanding at the flush, not 16";
      if (waiting_before != 0) return trial.label + ": a waiting line went out while 16 were outstanding";
      if (last_return == 0 || idle < last_return) return trial.label + ": idle_o rose before the last prefetch beat";
      if (idle > last_return + IDLE_SLACK)
        return trial.label + ": idle_o rose " + std::to_string(idle - last_return) + " cycles after the last beat";
    }
    for (const auto& read : reads) {
      bool planned = false;
      for (const FlushTrial& trial : trials)
        planned |= std::count(trial.held.begin(), trial.held.end(), read.line) > 0 ||
                   std::count(trial.waiting.begin(), trial.waiting.end(), read.line) > 0;
      if (!planned) return "prefetch of " + hex(read.line) + " that no training load asked for";
    }
    if (generation_trials == 0) return "";
    std::printf("[tb] %u of %u flushes dropped lines that no full queue explains, %u came while lines were still "
                "generated\n",
                dropped_met, generation_trials, generation_met);
    return dropped_met ? "" : "no flush dropped a line that was still on its way to AR";
  };
}

// Flush, then a step that waits for idle_o
void end_trial(Script& script, Flush flush, FlushTrial& trial, std::vector<FlushTrial>& trials) {
  trial.flush = script.b.next_step();
  emit_flush(script, flush);
  script.b.settle_next();
  trial.marker = script.b.next_step();
  script.b.csr_read(csr_number::KDYPF);
  trials.push_back(trial);
}

// A kdypf write and sfence.vma with lines behind 16 outstanding prefetches (design review row 28)
void test_prefetch_flush(Builder& b) {
  directed(b, false);
  Script script(b);
  std::vector<FlushTrial> trials;
  uint64_t area = FLOW_AREA;

  // Lines in the register, the lookup and the queue behind 16 outstanding prefetches
  const std::pair<int64_t, Flush> waits[] = {{16, Flush::WRITE_SAME}, {32, Flush::WRITE_SAME},
                                             {48, Flush::WRITE_SAME}, {16, Flush::SFENCE},
                                             {32, Flush::SFENCE},     {48, Flush::SFENCE},
                                             {64, Flush::WRITE_OFF},  {128, Flush::WRITE_SAME}};
  for (const auto& [stride, flush] : waits) {
    FlushTrial trial;
    b.settle_next();
    script.enable(true, 4);
    Held held = hold_sixteen(script, area, HELD_LATENCY);
    trial.held = held.lines;

    script.set(32, stride == 128 ? 2 : 0, stride == 128 ? 32 : 16);
    Access access{Kind::UNIT, 32, 1, 20};
    uint64_t base = area + 0x2000;
    for (unsigned run = 0; run < 3; ++run) {
      if (run == 0) b.hold_next(held.last_step, 40);
      Plan& plan = script.load(access, base + static_cast<uint64_t>(stride) * run, "waiting load", false);
      trial.last_training = plan.step;
      if (run == 2) trial.waiting = plan.lines;
    }
    trial.stages = trial.waiting.size();
    trial.label = std::to_string(trial.stages) + " lines waiting, " + flush_name(flush);
    b.hold_next(trial.last_training, 40);
    end_trial(script, flush, trial, trials);
    area += 0x4000;
  }
  static_assert(OUTSTANDING == 16, "two held loads of eight lines each");
  judge_flush(b, trials);
}

// A flush right behind a load whose data returns at once while its lines are generated (design review row 28).
// Fixed memory has no AR backpressure, so a prefetch is taken in the cycle it is offered.
void test_prefetch_flush_generation(Builder& b) {
  directed(b);
  Script script(b);
  std::vector<FlushTrial> trials;
  uint64_t area = FLOW_AREA;

  // Only element 0 is active: the load reads one byte and its footprint is whole
  script.set(8, 0, 32);
  b.int_op(VMV, VI, 0, 0, 0, 0, false);
  script.set(8, 0, 1);
  b.int_op(VMV, VI, 0, 0, 1, 0, false);
  for (Flush flush : {Flush::WRITE_SAME, Flush::SFENCE, Flush::WRITE_OFF}) {
    for (bool mask_load : {false, true}) {
      FlushTrial trial;
      b.settle_next();
      script.enable(true, 4);
      script.set(8, 3, 256);
      Access access = mask_load ? Access{Kind::MASK, 8, 1, 9} : Access{Kind::UNIT, 8, 1, 8, true};
      uint64_t base = area + (mask_load ? 48 : 1);
      uint64_t stride = mask_load ? 128 : 320;
      for (unsigned run = 0; run < 3; ++run) {
        uint64_t address = base + run * stride;
        Plan& plan = script.load(access, address, mask_load ? "vlm.v" : "masked vle8.v", run == 0);
        trial.last_training = plan.step;
        trial.waiting = plan.lines;
        b.program.slow_windows.push_back({line_of(address), line_of(address + (mask_load ? 31 : 0)) + LINE, 1, 1, 0});
      }
      trial.label = std::to_string(trial.waiting.size()) + " lines of " + (mask_load ? "vlm.v" : "masked vle8.v") +
                    ", " + flush_name(flush);
      b.gap_next(0);
      end_trial(script, flush, trial, trials);
      area += 0x1000;
    }
  }
  judge_flush(b, trials);
}

// Demand reads around read ID 15, and 16 prefetches outstanding
void test_prefetch_slot15(Builder& b) {
  directed(b, false);
  Script script(b);
  b.settle_next();
  script.enable(true, 4);
  Held held = hold_sixteen(script, FLOW_AREA, 600);

  // Demand reads behind the 16 outstanding prefetches
  script.set(32, 3, 64);
  b.int_op(VAND, VX, INDEX_GROUP, INDEX_GROUP, 0, 0x3FFC, false);
  b.hold_next(held.last_step, 40);
  size_t behind = b.next_step();
  script.load({Kind::INDEXED, 32, 1, 16}, FLOW_AREA + 0x4000, "indexed behind held prefetches", false);
  b.gap_next(0);
  script.load({Kind::UNIT, 32, 1, 0}, FLOW_AREA + 0x8000, "unit-stride behind held prefetches", false);

  // Prefetch lines offered while indexed reads use all 16 slots
  b.settle_next();
  script.set(32, 0, 16);
  for (unsigned run = 0; run < 3; ++run) {
    script.load({Kind::UNIT, 32, 1, 4}, FLOW_AREA + 0xC000 + run * 64, "trainer", false);
    if (run == 2) break;
    b.gap_next(0);
  }
  script.set(32, 3, 64);
  b.gap_next(0);
  script.load({Kind::INDEXED, 32, 1, 8}, FLOW_AREA + 0x10000, "indexed beside prefetches", false);
  b.gap_next(0);
  script.load({Kind::INDEXED, 32, 1, 16}, FLOW_AREA + 0x14000, "indexed beside prefetches", false);

  std::vector<Plan> plans = script.plans;
  b.program.measure = [plans, behind](const Timeline& timeline) -> std::string {
    // Outstanding prefetches over time
    const auto& reads = timeline.prefetch_reads;
    auto prefetches_at = [&](uint64_t cycle) {
      unsigned count = 0;
      for (const auto& read : reads) count += read.cycle <= cycle && (read.return_cycle == 0 || read.return_cycle > cycle);
      return count;
    };
    unsigned most = 0;
    for (const auto& read : reads) most = std::max(most, prefetches_at(read.cycle));

    // Demand reads by ID, each outstanding from AR to its last R beat
    std::vector<std::pair<uint64_t, uint64_t>> demand15;
    std::map<unsigned, std::vector<uint64_t>> open;
    std::set<unsigned> ids_beside;
    uint64_t behind_first = 0, behind_last = 0;
    auto dispatched = timeline.dispatch.find(behind);
    auto done = timeline.last_read_beat.find(behind);
    for (const BusEvent& event : timeline.bus) {
      if (event.channel == Channel::AR) {
        open[event.id].push_back(event.cycle);
        if (prefetches_at(event.cycle) > 0) ids_beside.insert(event.id);
        if (event.id == 15 && prefetches_at(event.cycle) > 0)
          return "demand read with ID 15 at cycle " + std::to_string(event.cycle) + " while a prefetch is outstanding";
      } else if (event.channel == Channel::R && event.last && !open[event.id].empty()) {
        if (event.id == 15) demand15.emplace_back(open[15].front(), event.cycle);
        open[event.id].erase(open[event.id].begin());
      }
      if (dispatched != timeline.dispatch.end() && event.channel == Channel::AR && event.cycle >= dispatched->second &&
          behind_first == 0)
        behind_first = event.cycle;
    }
    if (done != timeline.last_read_beat.end()) behind_last = done->second;
    for (const auto& [start, end] : demand15)
      for (const auto& read : reads)
        if (read.cycle >= start && read.cycle < end)
          return "prefetch read at cycle " + std::to_string(read.cycle) + " while slot 15 held a demand read";

    uint64_t first_return = NEVER;
    for (const auto& read : reads)
      if (read.return_cycle) first_return = std::min(first_return, read.return_cycle);
    std::printf("[tb] at most %u prefetches outstanding, demand IDs used beside them: %zu, %zu demand reads on ID 15, "
                "reads behind the held prefetches from %llu to %llu, first prefetch beat at %llu\n",
                most, ids_beside.size(), demand15.size(), static_cast<unsigned long long>(behind_first),
                static_cast<unsigned long long>(behind_last), static_cast<unsigned long long>(first_return));
    if (most != OUTSTANDING) return "at most " + std::to_string(most) + " prefetches were outstanding, not 16";
    if (ids_beside.size() != 15) return "demand reads beside prefetches used " + std::to_string(ids_beside.size()) + " IDs, not 0 to 14";
    if (demand15.empty()) return "no demand read used ID 15";
    if (behind_last == 0 || behind_last >= first_return)
      return "the demand reads behind the held prefetches did not finish before the first prefetch beat";
    return check_sequence(timeline, plans, false);
  };
}

// Kill with prefetches outstanding keeps the table and the lines
void test_prefetch_kill(Builder& b) {
  directed(b);
  Script script(b);
  std::vector<size_t> traps;
  for (unsigned round = 0; round < 3; ++round) {
    b.settle_next();
    script.enable(true, 2);
    script.set(32, 0, 16);
    uint64_t base = FLOW_AREA + round * 0x1000;
    b.program.slow_windows.push_back({base + 3 * 64, base + 10 * 64, KILL_LATENCY, KILL_LATENCY, 0});
    Access access{Kind::UNIT, 32, 1, 8 + round};
    for (unsigned run = 0; run < 6; ++run) {
      if (run) b.gap_next(30);
      script.load(access, base + run * 64, "run " + std::to_string(run), false);
      if (run == 3) {
        b.gap_next(0);
        traps.push_back(b.next_step());
        b.emit(enc::op(0x01, false, 4, 6, enc::OPIVI, 2)).verdict = Verdict::ILLEGAL;
      }
    }
  }

  std::vector<Plan> plans = script.plans;
  b.program.measure = [plans, traps](const Timeline& timeline) -> std::string {
    unsigned busy = 0;
    for (size_t trap : traps) {
      auto response = timeline.response.find(trap);
      if (response == timeline.response.end()) return "a trap was not answered";
      for (const auto& read : timeline.prefetch_reads)
        if (read.cycle <= response->second && read.return_cycle > response->second) {
          ++busy;
          break;
        }
    }
    std::printf("[tb] %u of %zu traps came with prefetches outstanding\n", busy, traps.size());
    std::string error = check_sequence(timeline, plans, true);
    if (error.empty() && busy == 0) error = "no trap came while a prefetch was outstanding";
    return error.empty() ? check_predictor(timeline, plans) : error;
  };
}

// Resets with prefetches outstanding, and a dispatch in the first cycle after each
void test_prefetch_reset(Builder& b) {
  b.program.fixed_memory = true;
  b.program.prefetch_off = true;
  b.program.resets = 3;
  b.program.reset_on_prefetch = true;
  b.program.dispatch_after_reset = true;

  // Read kdypf at the end of the prologue, which reruns after every reset
  b.csr_read(csr_number::KDYPF);
  b.program.prologue.push_back(b.program.steps.back());
  b.program.steps.pop_back();

  // A reset can leave the prologue's vtype in place for the rest of a round
  Script script(b);
  script.legal = false;
  for (unsigned round = 0; round < 12; ++round) {
    b.csr_read(csr_number::KDYPF);
    script.enable(true, 1 + round % 4);
    script.set(32, 1, 16);
    uint64_t base = FLOW_AREA + round * 0x1000;
    b.program.slow_windows.push_back({base + 0x100, base + 0x800, 150, 250, 0});
    Access access{Kind::UNIT, 32, 1, 8};
    for (unsigned run = 0; run < 8; ++run) script.load(access, base + run * 64, "round", false);
  }

  // A reset leaves EN clear until the next round writes kdypf, so only a reset followed by a load that
  // the model has generating lines must be followed by prefetch reads
  b.program.measure = [](const Timeline& timeline) -> std::string {
    uint64_t lost = 0;
    for (const auto& read : timeline.prefetch_reads) lost += read.return_cycle == 0;
    std::printf("[tb] %zu prefetch reads, %llu cut by a reset\n", timeline.prefetch_reads.size(),
                static_cast<unsigned long long>(lost));
    if (lost == 0) return "no reset came while a prefetch was outstanding";

    unsigned followed = 0;
    for (size_t index = 1; index < timeline.resets.size(); ++index) {
      uint64_t begin = timeline.resets[index];
      uint64_t end = index + 1 < timeline.resets.size() ? timeline.resets[index + 1] : NEVER;
      size_t generating = 0, reads = 0;
      for (const auto& training : timeline.trainings)
        generating += training.cycle > begin && training.cycle < end && !training.event.lines.empty();
      for (const auto& read : timeline.prefetch_reads) reads += read.cycle > begin && read.cycle < end;
      std::printf("[tb] reset at cycle %llu: %zu loads generated lines before the next reset, %zu prefetch reads\n",
                  static_cast<unsigned long long>(begin), generating, reads);
      if (generating > 0 && reads == 0)
        return "no prefetch read followed the reset at cycle " + std::to_string(begin) +
               " although the prefetcher was enabled again";
      followed += generating > 0;
    }
    if (followed == 0) return "no reset was followed by a kdypf write that enabled the prefetcher";
    return "";
  };
}

// Steps of one timed run, from the first dispatch to the last response or B
struct Run {
  std::string label;
  size_t first = 0, last = 0;
};

std::string run_cycles(const Timeline& timeline, const Run& run, uint64_t& cycles) {
  auto start = timeline.dispatch.find(run.first);
  if (start == timeline.dispatch.end()) return run.label + " was not dispatched";
  uint64_t finish = start->second;
  for (size_t step = run.first; step <= run.last; ++step) {
    auto response = timeline.response.find(step);
    if (response == timeline.response.end()) return run.label + ": step " + std::to_string(step) + " has no response";
    finish = std::max(finish, response->second);
    auto last_b = timeline.last_write_response.find(step);
    if (last_b != timeline.last_write_response.end()) finish = std::max(finish, last_b->second);
  }
  cycles = finish - start->second;
  return "";
}

// a+b=c over 64 strips in the cold-line memory, and a row walk
void test_prefetch_rate(Builder& b) {
  b.program.cold_memory = true;
  b.program.prefetch_off = true;
  b.program.query_rate = 0.0;
  Script script(b);
  std::vector<Run> runs;

  // Cold at D = 3, warm over the same arrays, then the other distances and the disabled case on fresh arrays
  const std::pair<int, unsigned> setups[] = {{3, 0}, {3, 0}, {1, 1}, {2, 2}, {4, 3}, {0, 4}};
  for (const auto& [distance, set] : setups) {
    uint64_t a = RATE_AREA + set * RATE_SET;
    b.settle_next();
    script.enable(distance > 0, distance > 0 ? distance : 3);
    b.settle_next();
    Run run;
    run.first = b.next_step();
    abc_loop_body(b, RATE_ELEMENTS, a, a + RATE_ARRAY, a + 2 * RATE_ARRAY);
    run.last = b.next_step() - 1;
    run.label = runs.size() == 1 ? "warm D=3" : distance ? "cold D=" + std::to_string(distance) : "cold, disabled";
    runs.push_back(run);
  }

  // Row walk of vle8.v at m1 with a 1,000-byte pitch at D = 3
  uint64_t walk_base = RATE_AREA + RATE_SETS * RATE_SET;
  b.settle_next();
  script.enable(true, 3);
  script.set(8, 0, 32);
  Run walk;
  walk.first = b.next_step();
  for (unsigned row = 0; row < WALK_ROWS; ++row) {
    b.gap_next(3);
    b.unit_load(8, 8, walk_base + row * WALK_PITCH, false);
  }
  walk.last = b.next_step() - 1;
  walk.label = "row walk";
  static_assert(3 * RATE_ARRAY < RATE_SET, "each set leaves a gap for the prefetches past its end");

  b.program.measure = [runs, walk, walk_base](const Timeline& timeline) -> std::string {
    std::vector<uint64_t> cycles(runs.size());
    for (size_t index = 0; index < runs.size(); ++index) {
      std::string error = run_cycles(timeline, runs[index], cycles[index]);
      if (!error.empty()) return error;
    }
    for (size_t index = 0; index < runs.size(); ++index)
      std::printf("[tb] prefetch_rate: %s %llu cycles, %.1f %% of warm\n", runs[index].label.c_str(),
                  static_cast<unsigned long long>(cycles[index]), 100.0 * cycles[index] / cycles[1]);

    // Share of the walk's demand lines whose prefetch came first
    uint64_t walk_cycles = 0;
    std::string error = run_cycles(timeline, walk, walk_cycles);
    if (!error.empty()) return error;
    uint64_t walk_end = walk_base + WALK_ROWS * WALK_PITCH;
    std::map<uint64_t, uint64_t> first_prefetch;
    for (const auto& read : timeline.prefetch_reads)
      if (read.line >= walk_base && read.line < walk_end) first_prefetch.emplace(read.line, read.cycle);
    std::set<uint64_t> demand;
    unsigned early = 0;
    for (const BusEvent& event : timeline.bus) {
      if (event.channel != Channel::AR || event.address < walk_base || event.address >= walk_end) continue;
      if (!demand.insert(line_of(event.address)).second) continue;
      auto found = first_prefetch.find(line_of(event.address));
      early += found != first_prefetch.end() && found->second < event.cycle;
    }
    std::printf("[tb] prefetch_rate: row walk %llu cycles, %zu demand lines, %u prefetched first (%.1f %%), %zu lines "
                "prefetched\n",
                static_cast<unsigned long long>(walk_cycles), demand.size(), early,
                demand.empty() ? 0.0 : 100.0 * early / demand.size(), first_prefetch.size());

    double ratio = static_cast<double>(cycles[0]) / static_cast<double>(cycles[1]);
    if (ratio > RATE_BOUND)
      return "cold a+b=c at D=3 took " + std::to_string(cycles[0]) + " cycles, " + std::to_string(100.0 * ratio) +
             " % of the warm " + std::to_string(cycles[1]);
    if (first_prefetch.empty()) return "the row walk made no prefetch read";
    return "";
  };
}

// A first-release target with the prefetcher enabled over all of memory at D = 3
void with_prefetch(Builder& b, const char* name, bool must_prefetch) {
  b.prefetch(true, 3);
  tests().at(name)(b);
  Measure target = b.program.measure;
  b.program.measure = [target, must_prefetch](const Timeline& timeline) -> std::string {
    std::string error = target ? target(timeline) : "the target test has no measurement";
    std::printf("[tb] %zu prefetch reads with the prefetcher enabled\n", timeline.prefetch_reads.size());
    if (error.empty() && must_prefetch && timeline.prefetch_reads.empty()) error = "no prefetch read was made";
    return error;
  };
}

}  // namespace

void add_prefetch_tests(std::map<std::string, TestBuilder>& table) {
  table["prefetch_lines"] = test_prefetch_lines;
  table["prefetch_table"] = test_prefetch_table;
  table["prefetch_checks"] = test_prefetch_checks;
  table["prefetch_mprv"] = test_prefetch_mprv;
  table["prefetch_errors"] = test_prefetch_errors;
  table["prefetch_flush"] = test_prefetch_flush;
  table["prefetch_flush_generation"] = test_prefetch_flush_generation;
  table["prefetch_slot15"] = test_prefetch_slot15;
  table["prefetch_kill"] = test_prefetch_kill;
  table["prefetch_reset"] = test_prefetch_reset;
  table["prefetch_rate"] = test_prefetch_rate;
  table["abc_loop_prefetch"] = [](Builder& b) { with_prefetch(b, "abc_loop", true); };
  table["chain_timing_prefetch"] = [](Builder& b) { with_prefetch(b, "chain_timing", true); };
  table["vluxei32_rate_prefetch"] = [](Builder& b) { with_prefetch(b, "vluxei32_rate", false); };
}

}  // namespace tb
