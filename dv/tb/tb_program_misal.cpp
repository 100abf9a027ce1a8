// Misaligned element programs
#include <algorithm>
#include <cstdio>
#include <limits>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "kdy_model.h"
#include "tb_program.h"

namespace tb {

namespace {

constexpr unsigned M1 = 0, M2 = 1, M4 = 2, M8 = 3;
constexpr unsigned STRIDE_REG = 13;
constexpr unsigned INDEX_REG = 4, INDEX_SCRATCH = 5, DATA_REG = 8;
constexpr uint64_t PAGE_BYTES = 0x1000ull;
constexpr uint64_t LINE_BYTES = 64;
constexpr uint64_t BEAT_BYTES = 16;
constexpr unsigned BURST_LIMIT = 4;
constexpr uint64_t PIECES_BASE = PLAIN_BASE + 0x20000ull;
constexpr uint64_t BURSTS_BASE = PLAIN_BASE + 0x30000ull;
constexpr uint64_t OVERLAP_BASE = PLAIN_BASE + 0x40000ull;
constexpr uint64_t QUERY_BASE = PLAIN_BASE + 0x50000ull;
constexpr uint64_t TRAFFIC_BASE = PLAIN_BASE + 0x60000ull;
constexpr uint64_t PAIR_VA = 0x00A00000ull;
constexpr uint64_t PAIR_PA = 0x81000000ull;
constexpr uint64_t PAIR_SPACING = 0x4000ull;
constexpr uint64_t PHYSICAL_LIMIT = 1ull << 40;
constexpr uint64_t FF_ELEMENT = 37;
constexpr uint8_t LOAD_ACCESS_FAULT = 5, STORE_ACCESS_FAULT = 7;
constexpr uint8_t LOAD_PAGE_FAULT = 13, STORE_PAGE_FAULT = 15;
constexpr unsigned QUERY_STORES = 48;
constexpr unsigned KILL_ROUNDS = 8;
constexpr unsigned STRADDLE_KILLS = 2;
constexpr unsigned RESET_ROUNDS = 40;

// Smallest integer LMUL whose VLMAX holds vl elements of the given SEW
unsigned lmul_for(unsigned sew, uint64_t vl) {
  unsigned code = 0;
  while (code < M8 && (256u << code) / sew < vl) ++code;
  return code;
}

// Set the mask bits of elements 0 to 63 (and again from 64) from one pattern
void set_mask(Builder& b, uint64_t bits) {
  b.set(64, M1, 4);
  b.int_op(VMV, VX, 0, 0, 0, bits, false);
}

// Frame of page 0 or 1 of a pair, swapped so that a crossing changes the frame
uint64_t pair_frame(unsigned pair, unsigned page) {
  return PAIR_PA + pair * PAIR_SPACING + (1 - page) * PAGE_BYTES;
}

// Two 4 KB pages, each mapped or faulting, and a fix for each page fault when
// asked; returns the boundary between them
uint64_t page_pair(Builder& b, unsigned pair, Mapping::Kind first, Mapping::Kind second, bool fixable) {
  uint64_t va = PAIR_VA + pair * PAIR_SPACING;
  const Mapping::Kind kinds[2] = {first, second};
  for (unsigned page = 0; page < 2; ++page) {
    Mapping mapping;
    mapping.kind = kinds[page];
    mapping.va = va + page * PAGE_BYTES;
    mapping.pa = pair_frame(pair, page);
    b.program.table.push_back(mapping);
    if (fixable && kinds[page] == Mapping::PAGE_FAULT) {
      Mapping fix = mapping;
      fix.kind = Mapping::MAP;
      b.program.fixes.push_back(fix);
    }
  }
  return va + PAGE_BYTES;
}

// Outcomes that the specification gives for single steps

struct Expectation {
  size_t step = 0;
  kdy::RspKind kind = kdy::RSP_DONE;
  uint8_t cause = 0;
  uint64_t tval = 0;
  uint64_t vstart = 0;
  uint64_t scalar = 0;
  bool restarts = false;
};

std::string describe(const kdy::Response& rsp) {
  char text[120];
  if (rsp.kind == kdy::RSP_TRAP)
    std::snprintf(text, sizeof text, "trap cause %u tval 0x%llx vstart %u", rsp.cause,
                  static_cast<unsigned long long>(rsp.tval), rsp.vstart);
  else if (rsp.kind == kdy::RSP_SCALAR)
    std::snprintf(text, sizeof text, "scalar 0x%llx", static_cast<unsigned long long>(rsp.scalar));
  else
    std::snprintf(text, sizeof text, "done");
  return text;
}

class Checklist {
 public:
  void done(size_t step) { add(step, kdy::RSP_DONE); }
  void scalar(size_t step, uint64_t value) { add(step, kdy::RSP_SCALAR).scalar = value; }
  void trap(size_t step, uint8_t cause, uint64_t tval, uint64_t vstart, bool restarts) {
    Expectation& entry = add(step, kdy::RSP_TRAP);
    entry.cause = cause;
    entry.tval = tval;
    entry.vstart = vstart;
    entry.restarts = restarts;
  }

  // Mark the step just emitted
  void done_last(const Builder& b) { done(b.next_step() - 1); }

  // Replay the program as the core of the harness runs it, on a model of its
  // own, and hold each listed step to its outcome. The harness holds the
  // design to the model, so this also holds the design to the listed outcomes.
  void install(Builder& b, const Measure& extra = Measure()) {
    std::string problem = replay(b.program);
    size_t count = list_.size();
    b.program.measure = [problem, count, extra](const Timeline& timeline) -> std::string {
      std::printf("[tb] %zu step outcomes checked against their stated values: %s\n", count,
                  problem.empty() ? "all match" : problem.c_str());
      std::string result = problem;
      if (extra) {
        std::string more = extra(timeline);
        if (!more.empty()) result += (result.empty() ? "" : "; ") + more;
      }
      return result;
    };
  }

 private:
  Expectation& add(size_t step, kdy::RspKind kind) {
    Expectation entry;
    entry.step = step;
    entry.kind = kind;
    list_.push_back(entry);
    return list_.back();
  }

  std::string replay(const Program& program) const {
    kdy::Memory memory;
    kdy::PageTable table;
    for (const Mapping& mapping : program.table) apply_mapping(table, mapping);
    std::vector<Mapping> fixes = program.fixes;
    kdy::Model model(memory, table);
    model.reset();
    for (const Step& step : program.prologue) model.dispatch(step.dispatch);

    // Kill after every trap, and dispatch a step again once its page is fixed
    std::map<size_t, std::vector<kdy::Response>> seen;
    for (size_t index = 0; index < program.steps.size(); ++index) {
      const Step& step = program.steps[index];
      for (const Mapping& mapping : step.table) apply_mapping(table, mapping);
      kdy::Response rsp = model.dispatch(step.dispatch).rsp;
      seen[index].push_back(rsp);
      if (rsp.kind != kdy::RSP_TRAP) continue;
      model.kill();
      if (rsp.cause != LOAD_PAGE_FAULT && rsp.cause != STORE_PAGE_FAULT) continue;
      for (auto fix = fixes.begin(); fix != fixes.end(); ++fix) {
        if (rsp.tval < fix->va || rsp.tval >= fix->va + PAGE_BYTES) continue;
        apply_mapping(table, *fix);
        fixes.erase(fix);
        --index;
        break;
      }
    }

    std::string problem;
    unsigned wrong = 0;
    for (const Expectation& entry : list_) {
      const std::vector<kdy::Response>& responses = seen[entry.step];
      std::string why;
      if (responses.empty()) {
        why = "never dispatched";
      } else {
        const kdy::Response& first = responses.front();
        bool match = first.kind == entry.kind;
        if (entry.kind == kdy::RSP_SCALAR) match = match && first.scalar == entry.scalar;
        if (entry.kind == kdy::RSP_TRAP)
          match = match && first.cause == entry.cause && first.tval == entry.tval && first.vstart == entry.vstart;
        bool restarted = responses.size() == 2 && responses.back().kind != kdy::RSP_TRAP;
        if (!match) why = "gives " + describe(first);
        else if (entry.restarts && !restarted) why = "is not restarted to completion";
        else if (!entry.restarts && responses.size() != 1) why = "is dispatched again";
      }
      if (why.empty()) continue;
      kdy::Response expected;
      expected.kind = entry.kind;
      expected.cause = entry.cause;
      expected.tval = entry.tval;
      expected.vstart = static_cast<uint8_t>(entry.vstart);
      expected.scalar = entry.scalar;
      if (++wrong <= 4)
        problem += (problem.empty() ? "" : "; ") + std::string("step ") + std::to_string(entry.step) + " " + why +
                   ", expected " + describe(expected);
    }
    if (wrong > 4) problem += "; " + std::to_string(wrong - 4) + " more steps differ";
    return problem;
  }

  std::vector<Expectation> list_;
};

// Read bursts of an access under the chunk rule: size 16 for a fully active
// beat, otherwise the largest naturally aligned chunk of at most EEW bytes at
// the lowest remaining active byte, consecutive chunks of one size sharing a
// burst of up to four transfers within one request. A narrow burst never
// leaves its 16-byte beat.

struct Chunk {
  uint64_t address;
  unsigned size;
};

std::vector<uint64_t> burst_addresses(const std::map<uint64_t, std::vector<uint64_t>>& requests, unsigned eew_bytes) {
  std::vector<uint64_t> bursts;
  for (const auto& [key, bytes] : requests) {
    std::vector<uint64_t> sorted = bytes;
    std::sort(sorted.begin(), sorted.end());
    auto active = [&sorted](uint64_t address) { return std::binary_search(sorted.begin(), sorted.end(), address); };

    // Split into chunks in address order
    std::vector<Chunk> chunks;
    size_t position = 0;
    while (position < sorted.size()) {
      uint64_t address = sorted[position];
      uint64_t beat = address / BEAT_BYTES * BEAT_BYTES;
      bool full = address == beat;
      for (uint64_t offset = 0; full && offset < BEAT_BYTES; ++offset) full = active(beat + offset);
      unsigned size = full ? static_cast<unsigned>(BEAT_BYTES) : eew_bytes;
      while (!full && size > 1) {
        bool fits = address % size == 0;
        for (uint64_t offset = 0; fits && offset < size; ++offset) fits = active(address + offset);
        if (fits) break;
        size /= 2;
      }
      chunks.push_back({address, size});
      position += size;
    }

    // Join consecutive chunks of one size
    unsigned length = 0;
    for (size_t index = 0; index < chunks.size(); ++index) {
      const Chunk& chunk = chunks[index];
      bool joins = index > 0 && length < BURST_LIMIT && chunks[index - 1].size == chunk.size &&
                   chunks[index - 1].address + chunk.size == chunk.address &&
                   chunk.address / LINE_BYTES == chunks[index - 1].address / LINE_BYTES &&
                   (chunk.size == BEAT_BYTES || chunk.address / BEAT_BYTES == chunks[index - 1].address / BEAT_BYTES);
      if (joins) {
        ++length;
        continue;
      }
      bursts.push_back(chunk.address);
      length = 1;
    }
  }
  std::sort(bursts.begin(), bursts.end());
  return bursts;
}

// Bytes of an aligned unit-stride access from vstart 0, keyed by request:
// the line for nf = 1, and the row and line for segments
std::map<uint64_t, std::vector<uint64_t>> unit_requests(uint64_t base, unsigned eew_bytes, unsigned fields,
                                                        uint64_t vl, uint64_t mask, bool masked) {
  std::map<uint64_t, std::vector<uint64_t>> requests;
  uint64_t row_segments = BEAT_BYTES / eew_bytes;
  for (uint64_t element = 0; element < vl; ++element) {
    if (masked && !(mask >> (element % 64) & 1)) continue;
    for (unsigned field = 0; field < fields; ++field)
      for (unsigned byte = 0; byte < eew_bytes; ++byte) {
        uint64_t address = base + (element * fields + field) * eew_bytes + byte;
        uint64_t row = fields > 1 ? element / row_segments : 0;
        requests[(address / LINE_BYTES) << 16 | row].push_back(address);
      }
  }
  return requests;
}

// Pieces of 3, 5, 6 and 7 bytes at line ends, and their remainders at line starts

void test_misal_pieces(Builder& b) {
  Checklist checks;
  uint64_t area = PIECES_BASE;
  uint64_t stores = PIECES_BASE + 0x8000;

  // Strided elements that end lines at every offset
  struct Strided {
    unsigned eew;
    uint64_t offset;
    int64_t stride;
    uint64_t vl;
  };
  const Strided strided[] = {
      {32, 0x1001, 6, 16},       // element 10 spans 0x103D to 0x1040
      {32, 0x0C0 + 61, 65, 8},   // 3, 2 and 1 bytes before the line end
      {64, 0x200 + 57, 65, 8},   // 7 down to 1 byte before the line end
      {64, 0x400 + 59, 194, 8},  // 5, 3 and 1
      {64, 0x800 + 57, -63, 8},  // 7 down to 1, moving down the lines
      {32, 0x900 + 62, 63, 8},   // 2, then 1
      {32, 0xA00 + 61, -4, 16},  // stride -EEW from a misaligned base
      {64, 0xB00 + 3, -8, 8},
      {32, 0xB80 + 60, -4, 8},   // the reversed request, for comparison
  };
  for (const Strided& access : strided) {
    b.set(access.eew, lmul_for(access.eew, access.vl), access.vl);
    bool masked = b.chance(0.3);
    b.strided(false, access.eew, DATA_REG, area + access.offset, STRIDE_REG, access.stride, masked);
    checks.done_last(b);
    b.strided(true, access.eew, DATA_REG, stores + access.offset, STRIDE_REG, access.stride, masked);
    checks.done_last(b);
  }

  // Data EEW above SEW
  b.set(16, M1, 16);
  b.strided(false, 64, DATA_REG, area + 0xC00 + 58, STRIDE_REG, 66, false);
  checks.done_last(b);
  b.strided(true, 64, DATA_REG, stores + 0xC00 + 58, STRIDE_REG, 66, false);
  checks.done_last(b);

  // Indexed elements at line ends (7, 6, 5, 3, 4, 2, 1 and 2 bytes before them at e64)
  const std::vector<uint64_t> index_sets[] = {
      {61, 126, 191, 253, 318, 383, 449, 510},
      {57, 122, 187, 253, 316, 382, 447, 510},
  };
  for (unsigned set = 0; set < 2; ++set) {
    unsigned sew = set ? 64 : 32;
    fill(b, 32, INDEX_REG, index_sets[set], INDEX_SCRATCH);
    b.set(sew, lmul_for(sew, 8), 8);
    uint64_t base = area + 0x1000 + set * 0x400;
    b.indexed(false, false, 32, DATA_REG, INDEX_REG, base, false);
    checks.done_last(b);
    b.indexed(false, true, 32, 16, INDEX_REG, base, b.chance(0.5));
    checks.done_last(b);
    b.indexed(true, true, 32, DATA_REG, INDEX_REG, stores + 0x1000 + set * 0x400, false);
    checks.done_last(b);
    b.indexed(true, false, 32, 16, INDEX_REG, stores + 0x1200 + set * 0x400, b.chance(0.5));
    checks.done_last(b);
    b.set(sew, lmul_for(sew, 4), 4);
    b.indexed(false, false, 32, DATA_REG, INDEX_REG, base + 0x200, false, 2);
    checks.done_last(b);
  }

  // Zero strides, through a register and through x0
  b.set(64, M1, 4);
  b.strided(false, 64, DATA_REG, area + 0x1800 + 59, STRIDE_REG, 0, false);
  checks.done_last(b);
  b.strided(false, 64, DATA_REG, area + 0x1840 + 58, 0, 0, b.chance(0.5));
  checks.done_last(b);
  b.strided(true, 64, DATA_REG, stores + 0x1800 + 57, STRIDE_REG, 0, false);
  checks.done_last(b);
  b.set(32, M1, 8);
  b.strided(false, 32, DATA_REG, area + 0x1880 + 61, STRIDE_REG, 0, false);
  checks.done_last(b);
  b.strided(true, 32, DATA_REG, stores + 0x1880 + 62, 0, 0, false);
  checks.done_last(b);

  // Segments whose fields cross lines
  b.set(32, M1, 8);
  b.segment(false, 3, 32, DATA_REG, area + 0x1C00 + 61, false);
  checks.done_last(b);
  b.segment(true, 3, 32, DATA_REG, stores + 0x1C00 + 63, false);
  checks.done_last(b);
  b.set(64, M2, 8);
  uint64_t place = 0x2000;
  for (uint64_t offset : {57u, 58u, 59u, 61u}) {
    b.segment(false, 2, 64, DATA_REG, area + place + offset, b.chance(0.3));
    checks.done_last(b);
    b.segment(true, 2, 64, DATA_REG, stores + place + offset, false);
    checks.done_last(b);
    place += 0x100;
  }
  b.strided(false, 64, DATA_REG, area + 0x2800 + 57, STRIDE_REG, 67, false, 2);
  checks.done_last(b);
  b.strided(true, 32, DATA_REG, stores + 0x2800 + 61, STRIDE_REG, 13, false, 3);
  checks.done_last(b);

  // Unit-stride runs: 8-byte chunks that carry two elements, and long runs
  b.set(64, M4, 16);
  b.unit_load(64, DATA_REG, area + 0x3000 + 4, false);
  checks.done_last(b);
  b.unit_store(64, DATA_REG, stores + 0x3000 + 1, b.chance(0.5));
  checks.done_last(b);
  b.set(32, M8, 64);
  b.unit_load(32, DATA_REG, area + 0x3200 + 1, false);
  checks.done_last(b);
  b.unit_store(32, DATA_REG, stores + 0x3200 + 3, true);
  checks.done_last(b);
  b.set(16, M2, 32);
  b.unit_load(16, DATA_REG, area + 0x3400 + 63, b.chance(0.5));
  checks.done_last(b);
  b.whole_load(2, 32, DATA_REG, area + 0x3600 + 6);
  checks.done_last(b);
  b.whole_store(2, DATA_REG, stores + 0x3600 + 5);
  checks.done_last(b);

  checks.install(b);
}

// Aligned masked and segment loads keep one element-sized transfer per field

struct BurstCase {
  const char* name;
  unsigned eew;
  unsigned fields;
  uint64_t vl;
  bool masked;
  uint64_t mask;
};

void test_misal_aligned_bursts(Builder& b) {
  b.program.bus_shape = true;
  Checklist checks;
  const BurstCase cases[] = {
      {"vlseg2e32.v vl 3", 32, 2, 3, false, 0},
      {"vlseg2e32.v vl 5", 32, 2, 5, false, 0},
      {"vlseg3e16.v vl 7", 16, 3, 7, false, 0},
      {"vlseg4e64.v vl 3", 64, 4, 3, false, 0},
      {"vlseg2e16.v vl 9", 16, 2, 9, false, 0},
      {"vlseg2e32.v vl 8 masked", 32, 2, 8, true, 0xA5},
      {"vlseg3e8.v vl 21 masked", 8, 3, 21, true, 0x1F3C5Aull},
      {"vle32.v vl 16 masked", 32, 1, 16, true, 0x5A5A},
      {"vle32.v vl 16 one off", 32, 1, 16, true, 0xFFFE},
      {"vle64.v vl 8 masked", 64, 1, 8, true, 0xB6},
      {"vle16.v vl 32 masked", 16, 1, 32, true, 0x0F0F3C3Cull},
      {"vle8.v vl 64 masked", 8, 1, 64, true, 0xF0F0FFFF0000FF0Full},
      {"vle16.v vl 13", 16, 1, 13, false, 0},
  };

  struct Measured {
    std::string name;
    size_t step;
    std::vector<uint64_t> bursts;
  };
  std::vector<Measured> measured;
  unsigned index = 0;
  for (const BurstCase& entry : cases) {
    uint64_t base = BURSTS_BASE + index++ * 0x100;
    unsigned eew_bytes = entry.eew / 8;
    if (entry.masked) set_mask(b, entry.mask);
    b.set(entry.eew, lmul_for(entry.eew, entry.vl), entry.vl);
    b.settle_next();
    measured.push_back({entry.name, b.next_step(),
                        burst_addresses(unit_requests(base, eew_bytes, entry.fields, entry.vl, entry.mask, entry.masked),
                                        eew_bytes)});
    if (entry.fields > 1)
      b.segment(false, entry.fields, entry.eew, DATA_REG, base, entry.masked);
    else
      b.unit_load(entry.eew, DATA_REG, base, entry.masked);
    checks.done_last(b);
  }

  // Give each load the AR bursts between its dispatch and the next one's, which waits for a quiet unit
  checks.install(b, [measured](const Timeline& timeline) -> std::string {
    std::string problem;
    for (size_t index = 0; index < measured.size(); ++index) {
      auto start = timeline.dispatch.find(measured[index].step);
      if (start == timeline.dispatch.end()) return measured[index].name + " was never dispatched";
      uint64_t end = std::numeric_limits<uint64_t>::max();
      if (index + 1 < measured.size()) {
        auto next = timeline.dispatch.find(measured[index + 1].step);
        if (next != timeline.dispatch.end()) end = next->second;
      }
      std::vector<uint64_t> seen;
      for (const BusEvent& event : timeline.bus)
        if (event.channel == Channel::AR && event.cycle >= start->second && event.cycle < end)
          seen.push_back(event.address);
      std::sort(seen.begin(), seen.end());
      const std::vector<uint64_t>& want = measured[index].bursts;
      std::printf("[tb] %s: %zu AR bursts, expected %zu\n", measured[index].name.c_str(), seen.size(), want.size());
      if (seen != want && problem.empty()) {
        problem = measured[index].name + " made " + std::to_string(seen.size()) + " AR bursts, expected " +
                  std::to_string(want.size());
        for (size_t k = 0; k < std::max(seen.size(), want.size()); ++k) {
          bool differs = k >= seen.size() || k >= want.size() || seen[k] != want[k];
          if (!differs) continue;
          char text[96];
          std::snprintf(text, sizeof text, " (first difference: seen 0x%llx, expected 0x%llx)",
                        k < seen.size() ? static_cast<unsigned long long>(seen[k]) : 0ull,
                        k < want.size() ? static_cast<unsigned long long>(want[k]) : 0ull);
          problem += text;
          break;
        }
      }
    }
    return problem;
  });
}

// Straddles of a line and a page, with faults on either page

enum class Mode { UNIT, STRIDED, INDEXED, SEGMENT };

const char* mode_name(Mode mode) {
  switch (mode) {
    case Mode::UNIT: return "unit-stride";
    case Mode::STRIDED: return "strided";
    case Mode::INDEXED: return "indexed";
    default: return "segment";
  }
}

struct Placement {
  Mode mode;
  bool store;
  unsigned eew;
  uint64_t boundary;
  unsigned index;
  uint64_t below;
  bool masked;
  bool from_vstart;
};

// Put element or segment `index` across the boundary with `below` of its bytes
// under it, and return the address of that element or segment. The step of
// the access is the last one emitted.
uint64_t straddle(Builder& b, const Placement& at) {
  uint64_t bytes = at.eew / 8;
  uint64_t address = at.boundary - at.below;
  uint64_t stride = 3 * bytes + 1;
  uint64_t index_base = at.boundary - 0x100;
  if (at.mode == Mode::INDEXED) {
    std::vector<uint64_t> offsets;
    for (unsigned element = 0; element < 8; ++element)
      offsets.push_back(address - index_base + element * (bytes + 3) - at.index * (bytes + 3));
    fill(b, 32, INDEX_REG, offsets, INDEX_SCRATCH);
  }
  if (at.masked) set_mask(b, ~((1ull << at.index) - 1));
  b.set(at.eew, lmul_for(at.eew, 8), 8);
  if (at.from_vstart) b.write_vstart(at.index);
  switch (at.mode) {
    case Mode::UNIT:
      if (at.store)
        b.unit_store(at.eew, DATA_REG, address - at.index * bytes, at.masked);
      else
        b.unit_load(at.eew, DATA_REG, address - at.index * bytes, at.masked);
      break;
    case Mode::STRIDED:
      b.strided(at.store, at.eew, DATA_REG, address - at.index * stride, STRIDE_REG, static_cast<int64_t>(stride),
                at.masked);
      break;
    case Mode::INDEXED:
      b.indexed(at.store, at.store, 32, DATA_REG, INDEX_REG, index_base, at.masked);
      break;
    case Mode::SEGMENT:
      b.segment(at.store, 2, at.eew, DATA_REG, address - at.index * 2 * bytes, at.masked);
      break;
  }
  return address;
}

// Dispatch the last step again after a remap of the faulting page, and vstart
// still holds the faulting element. A new ASID, or sfence.vma under the same
// ASID, empties the micro-TLB.
void retry_after_remap(Builder& b, unsigned pair, unsigned page, bool fence = false) {
  Step last = b.program.steps.back();
  Mapping mapping;
  mapping.va = PAIR_VA + pair * PAIR_SPACING + page * PAGE_BYTES;
  mapping.pa = pair_frame(pair, page);
  b.remap_next(mapping);
  if (fence)
    b.sfence();
  else
    b.context.asid = static_cast<uint16_t>(b.context.asid + 1);
  b.emit(last.dispatch.insn, last.dispatch.rs1, last.dispatch.rs2);
}

void test_misal_straddle(Builder& b) {
  b.program.min_restarts = 16;
  b.context = translated_context();
  Checklist checks;
  const Mode modes[] = {Mode::UNIT, Mode::STRIDED, Mode::INDEXED, Mode::SEGMENT};
  unsigned pair = 0;

  // Both pages mapped, in frames that are not adjacent
  for (Mode mode : modes)
    for (bool store : {false, true}) {
      unsigned eew = store ? 64 : 32;
      uint64_t below = 1 + b.pick(eew / 8 - 1) + (mode == Mode::SEGMENT ? (eew / 8) * b.pick(2) : 0);
      uint64_t boundary = page_pair(b, pair++, Mapping::MAP, Mapping::MAP, false);
      straddle(b, {mode, store, eew, boundary, static_cast<unsigned>(1 + b.pick(5)), below, false, false});
      checks.done_last(b);
    }

  // A page fault or an access fault on the first or the second page
  unsigned count = 0;
  for (Mapping::Kind kind : {Mapping::PAGE_FAULT, Mapping::ACCESS_FAULT})
    for (bool second : {false, true})
      for (Mode mode : modes)
        for (bool store : {false, true}) {
          unsigned eew = count % 2 ? 64 : 32;
          uint64_t bytes = eew / 8;
          unsigned index = static_cast<unsigned>(1 + b.pick(5));
          uint64_t below = 1 + b.pick(bytes - 1) + (mode == Mode::SEGMENT ? bytes * b.pick(2) : 0);
          bool page_fault = kind == Mapping::PAGE_FAULT;

          // A first-page fault needs the earlier elements inactive or below vstart
          bool masked = !second && (count / 2 + count / 16) % 2 == 0;
          bool from_vstart = !second && !masked;
          ++count;

          uint64_t boundary = page_pair(b, pair, second ? Mapping::MAP : kind, second ? kind : Mapping::MAP, page_fault);
          uint64_t address = straddle(b, {mode, store, eew, boundary, index, below, masked, from_vstart});
          uint8_t cause = page_fault ? (store ? STORE_PAGE_FAULT : LOAD_PAGE_FAULT)
                                     : (store ? STORE_ACCESS_FAULT : LOAD_ACCESS_FAULT);
          checks.trap(b.next_step() - 1, cause, second ? boundary : address, index, page_fault);
          if (!page_fault) {
            retry_after_remap(b, pair, second ? 1 : 0);
            checks.done_last(b);
          }
          std::printf("[tb] misal_straddle: %s %s e%u, element %u with %llu bytes below 0x%llx, %s fault on the %s "
                      "page\n",
                      mode_name(mode), store ? "store" : "load", eew, index, static_cast<unsigned long long>(below),
                      static_cast<unsigned long long>(boundary), page_fault ? "page" : "access",
                      second ? "second" : "first");
          ++pair;
        }

  // A whole-register load with element 5 across a faulting second page
  uint64_t boundary = page_pair(b, pair++, Mapping::MAP, Mapping::PAGE_FAULT, true);
  b.whole_load(2, 32, DATA_REG, boundary - 2 - 5 * 4);
  checks.trap(b.next_step() - 1, LOAD_PAGE_FAULT, boundary, 5, true);
  b.program.min_restarts += 1;

  // Untranslated elements that cross 2^40
  b.context = Context();
  b.context.priv = 1;
  b.set(32, M1, 4);
  b.unit_load(32, DATA_REG, PHYSICAL_LIMIT - 2, false);
  checks.trap(b.next_step() - 1, LOAD_ACCESS_FAULT, PHYSICAL_LIMIT, 0, false);
  b.unit_store(32, DATA_REG, PHYSICAL_LIMIT - 1 - 2 * 4, false);
  checks.trap(b.next_step() - 1, STORE_ACCESS_FAULT, PHYSICAL_LIMIT, 2, false);
  b.set(64, M1, 4);
  b.strided(false, 64, DATA_REG, PHYSICAL_LIMIT - 3 - 20, STRIDE_REG, 10, false);
  checks.trap(b.next_step() - 1, LOAD_ACCESS_FAULT, PHYSICAL_LIMIT, 2, false);

  checks.install(b);
}

// Straddles whose second page faults, retried from vstart after the page is
// mapped under the same ASID

void test_misal_retry(Builder& b) {
  b.context = translated_context();
  Checklist checks;
  const Mode modes[] = {Mode::UNIT, Mode::STRIDED, Mode::INDEXED, Mode::SEGMENT};
  unsigned pair = 0;
  for (Mapping::Kind kind : {Mapping::PAGE_FAULT, Mapping::ACCESS_FAULT})
    for (Mode mode : modes)
      for (bool store : {false, true}) {
        unsigned eew = (pair / 2 + pair / 8) % 2 ? 64 : 32;
        uint64_t bytes = eew / 8;
        unsigned index = static_cast<unsigned>(1 + b.pick(5));
        uint64_t below = 1 + b.pick(bytes - 1) + (mode == Mode::SEGMENT ? bytes * b.pick(2) : 0);
        bool page_fault = kind == Mapping::PAGE_FAULT;
        uint8_t cause = page_fault ? (store ? STORE_PAGE_FAULT : LOAD_PAGE_FAULT)
                                   : (store ? STORE_ACCESS_FAULT : LOAD_ACCESS_FAULT);

        // Take the fault, then remap, fence and dispatch the access again
        uint64_t boundary = page_pair(b, pair, Mapping::MAP, kind, false);
        straddle(b, {mode, store, eew, boundary, index, below, false, false});
        checks.trap(b.next_step() - 1, cause, boundary, index, false);
        retry_after_remap(b, pair, 1, true);
        checks.done_last(b);
        std::printf("[tb] misal_retry: %s %s e%u, element %u with %llu bytes below 0x%llx, %s fault on the second "
                    "page\n",
                    mode_name(mode), store ? "store" : "load", eew, index, static_cast<unsigned long long>(below),
                    static_cast<unsigned long long>(boundary), page_fault ? "page" : "access");
        ++pair;
      }
  checks.install(b);
}

// Fault-only-first loads with a straddling element 0 and element 37

void test_misal_ff(Builder& b) {
  b.context = translated_context();
  Checklist checks;
  uint64_t trim = page_pair(b, 0, Mapping::MAP, Mapping::PAGE_FAULT, false);

  // Trim vl at a straddling element 37, then use the trimmed vl
  struct Trim {
    unsigned eew;
    unsigned lmul;
    unsigned fields;
    uint64_t below;
  };
  const Trim trims[] = {{32, M8, 1, 2}, {16, M4, 1, 1}, {64, M8, 1, 5}, {16, M4, 2, 3}, {32, M4, 2, 6}};
  for (const Trim& entry : trims) {
    uint64_t bytes = entry.eew / 8;
    uint64_t vlmax = (256u << entry.lmul) / entry.eew;
    uint64_t element = std::min<uint64_t>(FF_ELEMENT, vlmax - 3);
    uint64_t base = trim - entry.below - element * entry.fields * bytes;
    b.set(entry.eew, entry.lmul, vlmax);
    if (entry.fields > 1)
      b.segment(false, entry.fields, entry.eew, DATA_REG, base, false, true);
    else
      b.unit_load(entry.eew, DATA_REG, base, false, true);
    checks.done_last(b);
    b.csr_read(csr_number::VL);
    checks.scalar(b.next_step() - 1, element);
    b.vsetvli(0, 0, 0, enc::vtype(sew_code_of(entry.eew), entry.lmul));
    b.int_op(VADD, VV, 24, DATA_REG, DATA_REG, 0, false);
    b.csr_read(csr_number::VL);
    checks.scalar(b.next_step() - 1, element);
  }

  // Trap at a straddling element 0 on either page, restarted after the fix
  struct Trap {
    unsigned eew;
    uint64_t vl;
    uint64_t below;
    bool second;
    Mapping::Kind kind;
  };
  const Trap traps[] = {
      {32, 16, 2, true, Mapping::PAGE_FAULT},
      {64, 16, 5, false, Mapping::PAGE_FAULT},
      {16, 16, 1, true, Mapping::ACCESS_FAULT},
      {32, 8, 3, false, Mapping::ACCESS_FAULT},
  };
  unsigned pair = 1;
  for (const Trap& entry : traps) {
    bool page_fault = entry.kind == Mapping::PAGE_FAULT;
    uint64_t boundary = page_pair(b, pair, entry.second ? Mapping::MAP : entry.kind,
                                  entry.second ? entry.kind : Mapping::MAP, page_fault);
    b.set(entry.eew, lmul_for(entry.eew, entry.vl), entry.vl);
    b.unit_load(entry.eew, DATA_REG, boundary - entry.below, false, true);
    checks.trap(b.next_step() - 1, page_fault ? LOAD_PAGE_FAULT : LOAD_ACCESS_FAULT,
                entry.second ? boundary : boundary - entry.below, 0, page_fault);
    b.csr_read(csr_number::VL);
    checks.scalar(b.next_step() - 1, entry.vl);
    ++pair;
  }

  // A two-field segment with field 1 across the boundary at segment 0
  b.set(32, M1, 8);
  b.segment(false, 2, 32, DATA_REG, trim - 5, false, true);
  checks.trap(b.next_step() - 1, LOAD_PAGE_FAULT, trim, 0, false);
  b.csr_read(csr_number::VL);
  checks.scalar(b.next_step() - 1, 8);

  checks.install(b);
}

// Eight-field segments across a faulting page, resumed from vstart

void test_misal_seg8(Builder& b) {
  b.context = translated_context();
  b.program.min_restarts = 6;
  Checklist checks;
  struct Case {
    unsigned eew;
    uint64_t vl;
    unsigned segment;
    unsigned field;
    uint64_t below;
    bool store;
    bool first_page;
    bool masked;
  };
  const Case cases[] = {
      {32, 8, 3, 5, 1, false, false, false}, {16, 16, 9, 6, 1, false, false, true},
      {64, 4, 2, 3, 5, false, false, false}, {32, 8, 5, 2, 3, true, false, false},
      {32, 8, 4, 7, 2, false, true, false},  {64, 4, 1, 0, 7, true, true, false},
  };
  unsigned pair = 0;
  for (const Case& entry : cases) {
    uint64_t bytes = entry.eew / 8;
    uint64_t boundary = page_pair(b, pair++, entry.first_page ? Mapping::PAGE_FAULT : Mapping::MAP,
                                  entry.first_page ? Mapping::MAP : Mapping::PAGE_FAULT, true);
    uint64_t address = boundary - entry.field * bytes - entry.below;
    if (entry.masked) set_mask(b, ~0ull << 2);
    b.set(entry.eew, M1, entry.vl);
    if (entry.first_page) b.write_vstart(entry.segment);
    b.segment(entry.store, 8, entry.eew, DATA_REG, address - entry.segment * 8 * bytes, entry.masked);
    checks.trap(b.next_step() - 1, entry.store ? STORE_PAGE_FAULT : LOAD_PAGE_FAULT,
                entry.first_page ? address : boundary, entry.segment, true);
    b.int_op(VADD, VV, 24, DATA_REG, DATA_REG + 7, 0, false);
    if (!entry.store) {
      b.segment(true, 8, entry.eew, DATA_REG, PAIR_VA + 0x100 + (pair % 8) * 0x1FF, false);
      checks.done_last(b);
    }
  }
  checks.install(b);
}


// Overlapping misaligned elements of one store, then loads of them

void test_misal_overlap(Builder& b) {
  Checklist checks;
  uint64_t area = OVERLAP_BASE;

  // Ordered and unordered indexed stores at e32, some elements across a line
  fill(b, 32, INDEX_REG, {1, 3, 2, 62, 63, 61, 3, 65}, INDEX_SCRATCH);
  b.set(32, M1, 8);
  b.indexed(true, true, 32, DATA_REG, INDEX_REG, area, false);
  checks.done_last(b);
  b.indexed(false, true, 32, 16, INDEX_REG, area, false);
  checks.done_last(b);
  b.indexed(true, false, 32, 12, INDEX_REG, area + 0x100, false);
  checks.done_last(b);
  b.indexed(false, false, 32, 20, INDEX_REG, area + 0x100, false);
  checks.done_last(b);
  set_mask(b, 0xDB);
  b.set(32, M1, 8);
  b.indexed(true, true, 32, 12, INDEX_REG, area + 0x180, true);
  checks.done_last(b);
  b.set(8, M4, 72);
  b.unit_load(8, 24, area, false);
  b.unit_load(8, 24, area + 0x100, false);
  b.unit_load(8, 24, area + 0x180, false);

  // The same at e64
  fill(b, 32, INDEX_REG, {5, 9, 1, 60, 57, 63, 5, 13}, INDEX_SCRATCH);
  b.set(64, M2, 8);
  b.indexed(true, true, 32, DATA_REG, INDEX_REG, area + 0x200, false);
  checks.done_last(b);
  b.indexed(false, true, 32, 16, INDEX_REG, area + 0x200, false);
  checks.done_last(b);
  b.indexed(true, false, 32, 12, INDEX_REG, area + 0x300, false);
  checks.done_last(b);
  b.indexed(false, false, 32, 20, INDEX_REG, area + 0x300, false);
  checks.done_last(b);

  // Strided stores whose elements overlap their neighbours, both ways
  b.set(64, M2, 8);
  b.strided(true, 64, DATA_REG, area + 0x400 + 1, STRIDE_REG, 3, false);
  checks.done_last(b);
  b.strided(false, 64, 16, area + 0x400 + 1, STRIDE_REG, 3, false);
  checks.done_last(b);
  b.set(32, M1, 8);
  b.strided(true, 32, DATA_REG, area + 0x480 + 30, STRIDE_REG, -3, false);
  checks.done_last(b);
  b.set(8, M4, 72);
  b.unit_load(8, 24, area + 0x400, false);
  b.unit_load(8, 24, area + 0x480, false);

  // Two overlapping stores back to back, then a load across both
  b.set(32, M2, 16);
  b.unit_store(32, DATA_REG, area + 0x500 + 1, false);
  checks.done_last(b);
  b.unit_store(32, 16, area + 0x500 + 3, true);
  checks.done_last(b);
  b.unit_load(32, 24, area + 0x500 + 2, false);
  checks.done_last(b);
  checks.install(b);
}

// Stores of single elements across a line or a page, under query traffic,
// with queries aimed at the line that each store's split element reaches

void test_misal_query(Builder& b) {
  b.program.query_rate = 0.5;
  b.program.min_busy_queries = 40;
  Checklist checks;
  for (unsigned trial = 0; trial < QUERY_STORES; ++trial) {
    unsigned eew = trial % 2 ? 64 : 32;
    uint64_t bytes = eew / 8;
    uint64_t line = QUERY_BASE + trial * 0x140;
    b.set(eew, M1, 1);
    b.drain_next();
    b.unit_store(eew, DATA_REG, line + LINE_BYTES - 1 - b.pick(bytes - 1), false);
    checks.done_last(b);
    b.program.query_lines.push_back(line + LINE_BYTES);
    for (unsigned wait = 0; wait < 6; ++wait) b.int_op(VXOR, VI, 24, 24, 3, 0, false);
  }

  // The same across a page, where the second line lies in another frame
  b.context = translated_context();
  for (unsigned pair = 0; pair < 8; ++pair) {
    uint64_t boundary = page_pair(b, pair, Mapping::MAP, Mapping::MAP, false);
    unsigned eew = pair % 2 ? 64 : 32;
    b.set(eew, M1, 2);
    b.drain_next();
    b.unit_store(eew, DATA_REG, boundary - 1 - b.pick(eew / 8 - 1), false);
    checks.done_last(b);
    b.program.query_lines.push_back(pair_frame(pair, 1));
    for (unsigned wait = 0; wait < 6; ++wait) b.int_op(VXOR, VI, 24, 24, 3, 0, false);
    b.unit_load(eew, 16, boundary - 1 - b.pick(eew / 8 - 1), false);
    checks.done_last(b);
  }
  checks.install(b);
}

// A kill while the chunk reads of an older misaligned load are in flight, at
// every kill

void test_misal_kill(Builder& b) {
  b.program.min_busy_kills = 3;
  b.program.min_chunk_read_kills = KILL_ROUNDS + STRADDLE_KILLS;
  Checklist checks;
  uint32_t reserved = enc::load(0, true, 0, false, 12, enc::width_code(32), 16);
  for (unsigned round = 0; round < KILL_ROUNDS; ++round) {
    uint64_t area = TRAFFIC_BASE + round * 0x1000;

    // Odd addresses with an odd stride give four chunks for most elements
    b.set(64, M4, 16);
    b.strided(true, 64, 24, area + 0x800 + 1 + 2 * b.pick(30), STRIDE_REG, 9 + 2 * b.pick(8), false);
    checks.done_last(b);
    b.strided(false, 64, DATA_REG, area + 1 + 2 * b.pick(30), STRIDE_REG, 9 + 2 * b.pick(8), false);
    checks.done_last(b);
    b.gap_next(0);
    b.emit(reserved, area).verdict = Verdict::ILLEGAL;

    // Younger misaligned work, flushed by the kill and offered again after it
    b.unit_load(64, 16, area + 0x400 + 3, false);
    b.strided(false, 64, 20, area + 0x600 + 1, STRIDE_REG, -7, false);
    b.unit_store(64, DATA_REG, area + 0xC00 + 5, false);
  }

  // A straddle fault behind a misaligned load, with younger loads behind it
  b.context = translated_context();
  for (unsigned pair = 0; pair < STRADDLE_KILLS; ++pair) {
    uint64_t boundary = page_pair(b, pair, Mapping::MAP, Mapping::ACCESS_FAULT, false);
    b.set(64, M4, 16);
    b.strided(false, 64, DATA_REG, boundary - 0x800 + 3, STRIDE_REG, 25, false);
    checks.done_last(b);
    b.set(32, M1, 8);
    b.unit_load(32, 16, boundary - 2 - 5 * 4, false);
    checks.trap(b.next_step() - 1, LOAD_ACCESS_FAULT, boundary, 5, false);
    b.unit_load(64, 24, boundary - 0x400 + 1, false);
  }
  checks.install(b);
}

// Resets while chunk reads and split writes are in flight

void test_misal_reset(Builder& b) {
  b.program.resets = 4;
  b.program.dispatch_after_reset = true;
  for (unsigned round = 0; round < RESET_ROUNDS; ++round) {
    uint64_t area = TRAFFIC_BASE + (round % 16) * 0x1000;
    unsigned eew = 16u << b.pick(3);
    uint64_t bytes = eew / 8;
    b.set(eew, M2, 256 / eew * 2);
    uint64_t odd = 1 + 2 * b.pick(20);
    switch (b.pick(4)) {
      case 0:
        b.strided(false, eew, DATA_REG, area + odd, STRIDE_REG, static_cast<int64_t>(bytes + odd), b.chance(0.3));
        break;
      case 1:
        b.unit_load(eew, DATA_REG, area + odd, b.chance(0.3));
        break;
      case 2:
        b.segment(false, 2, eew, DATA_REG, area + odd, false);
        break;
      default:
        b.strided(true, eew, DATA_REG, area + 0x800 + odd, STRIDE_REG, static_cast<int64_t>(3 * bytes + 1), false);
        break;
    }
    b.unit_store(eew, 16, area + 0xA00 + odd, false);
  }
}

}  // namespace

void add_misal_tests(std::map<std::string, TestBuilder>& table) {
  table.emplace("misal_pieces", test_misal_pieces);
  table.emplace("misal_aligned_bursts", test_misal_aligned_bursts);
  table.emplace("misal_straddle", test_misal_straddle);
  table.emplace("misal_retry", test_misal_retry);
  table.emplace("misal_ff", test_misal_ff);
  table.emplace("misal_seg8", test_misal_seg8);
  table.emplace("misal_overlap", test_misal_overlap);
  table.emplace("misal_query", test_misal_query);
  table.emplace("misal_kill", test_misal_kill);
  table.emplace("misal_reset", test_misal_reset);
}

}  // namespace tb
