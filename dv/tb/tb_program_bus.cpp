// Bus backpressure and page crossing programs
#include <vector>

#include "tb_program.h"

namespace tb {

namespace {

constexpr uint64_t BUS_BASE = PLAIN_BASE + 0x30000ull;
constexpr uint64_t BUS_ROUND_SPAN = 0x1000ull;
constexpr unsigned BUS_ROUNDS = 6;
constexpr unsigned STRIDE_REG = 13;
constexpr unsigned INDEX_GROUP = 24;
constexpr unsigned PAGE_TRIALS = 1;
constexpr unsigned PLAIN_TRIALS = 4;

uint64_t vlmax_of(unsigned sew, unsigned lmul_code) {
  return (256u << lmul_code) / sew;
}

// An encoding that RVV 1.0 and Zvbb reserve, so that it traps and the core kills what follows
void reserved(Builder& b) {
  b.emit(enc::op(0x01, false, 4, 6, enc::OPIVI, 2)).verdict = Verdict::ILLEGAL;
}

// Element offsets i << shift in the index group, under the current type
void index_step(Builder& b, unsigned shift) {
  b.emit(enc::op(0x14, false, 0, 0x11, enc::OPMVV, INDEX_GROUP));
  b.int_op(VSLL, VI, INDEX_GROUP, INDEX_GROUP, shift, 0, false);
}

void bus_round(Builder& b, unsigned round) {
  unsigned sew = 8u << b.pick(4);
  unsigned lmul_code = static_cast<unsigned>(b.pick(4));
  unsigned bytes = sew / 8;
  uint64_t vlmax = vlmax_of(sew, lmul_code);
  uint64_t base = BUS_BASE + round * BUS_ROUND_SPAN + b.pick(16) * bytes;
  b.set(sew, lmul_code, vlmax - b.pick(3));

  // A load right behind an older store that it overlaps
  b.unit_store(sew, 8, base, b.chance(0.3));
  b.gap_next(0);
  b.unit_load(sew, 16, base + bytes * b.pick(24), false);

  // A store right behind an older load of its line
  b.unit_load(sew, 16, base + 0x400, false);
  b.gap_next(0);
  b.unit_store(sew, 8, base + 0x400 + bytes * b.pick(8), b.chance(0.3));
  b.unit_load(sew, 16, base + 0x400, false);

  // Strided and indexed stores, each read back at once
  b.strided(true, sew, 8, base + 0x800, STRIDE_REG, bytes * (2 + b.pick(3)), b.chance(0.3));
  b.gap_next(0);
  b.unit_load(sew, 16, base + 0x800, false);
  index_step(b, sew == 8 ? 0 : sew_code_of(sew) + 1);
  b.indexed(true, b.chance(0.5), sew, 8, INDEX_GROUP, base + 0xA00, b.chance(0.3));
  b.gap_next(0);
  b.indexed(false, false, sew, 16, INDEX_GROUP, base + 0xA00, false);

  // Segment stores need nf x LMUL of at most eight registers
  if (lmul_code < 3) {
    b.segment(true, 2, sew, 8, base + 0xC00, b.chance(0.3));
    b.gap_next(0);
    b.segment(false, 2, sew, 16, base + 0xC00, false);
  }

  // Stores, then a trap while their bursts are outstanding, and younger ones that the kill flushes
  b.unit_store(sew, 16, base + 0xE00, false);
  b.gap_next(0);
  b.whole_store(8, 8, base + 0x100);
  b.gap_next(0);
  reserved(b);
  b.gap_next(0);
  b.unit_store(sew, 8, base + 0xE00, false);
  b.gap_next(0);
  b.unit_load(sew, 16, base + 0x100, false);
  b.whole_load(8, 8, 24, base + 0x100);
}

void bus_traffic(Builder& b, bool errors) {
  b.program.query_rate = 0.5;
  b.program.min_busy_queries = 40;
  b.program.min_busy_kills = BUS_ROUNDS / 2;
  if (errors) b.program.error_rate = 0.1;
  for (unsigned round = 0; round < BUS_ROUNDS; ++round) bus_round(b, round);
}

// Accesses that cross a 4 KB, 2 MB or 1 GB boundary, with the other pages in between
void cross_boundary(Builder& b, uint64_t boundary, uint64_t other) {
  for (unsigned sew : {8u, 16u, 32u, 64u}) {
    unsigned bytes = sew / 8;
    for (unsigned trial = 0; trial < PAGE_TRIALS; ++trial) {
      b.set(sew, 1, vlmax_of(sew, 1) - b.pick(2));
      uint64_t base = boundary - bytes * (1 + b.pick(48));
      b.unit_store(sew, 8, base, b.chance(0.3));
      b.gap_next(0);
      b.unit_load(sew, 16, base - bytes * b.pick(4), false);

      // Alternate pages back to back, so that the page register must follow
      b.gap_next(0);
      b.unit_load(sew, 20, other - bytes * (1 + b.pick(16)), false);
      b.gap_next(0);
      b.unit_load(sew, 22, base + 64, b.chance(0.3));
    }

    // Segments with one of them straddling the boundary
    b.set(sew, 0, vlmax_of(sew, 0));
    for (unsigned fields : {2u, 3u, 4u, 8u}) {
      uint64_t segment = fields * bytes;
      uint64_t base = boundary - segment * (1 + b.pick(3)) - bytes * (1 + b.pick(fields - 1));
      bool masked = b.chance(0.3);
      b.segment(true, fields, sew, 8, base, masked);
      b.gap_next(0);
      b.segment(false, fields, sew, 16, base, masked);
    }

    // A stride that crosses the boundary between two elements, then one element on each side
    b.strided(false, sew, 24, boundary - bytes * 7, STRIDE_REG, static_cast<int64_t>(bytes * 3), false);
    b.set(sew, 0, 2);
    b.gap_next(0);
    b.strided(true, sew, 8, boundary - bytes, STRIDE_REG, static_cast<int64_t>(other - boundary), false);
  }
}

void test_page_cross_query(Builder& b) {
  b.map_plain_table();
  b.context = translated_context();
  b.program.query_rate = 0.5;
  b.program.min_busy_queries = 40;
  const uint64_t boundaries[] = {PAGE4K_VA + 0x2000, PAGE4K_VA + 0x6000, PAGE2M_VA + 0x200000,
                                 PAGE1G_VA + 0x40000000};
  for (unsigned index = 0; index < 4; ++index) cross_boundary(b, boundaries[index], boundaries[(index + 1) % 4]);

  // One element on each of seven 4 KB pages
  b.set(8, 0, 7);
  b.strided(false, 8, 4, PAGE4K_VA + 0x10, STRIDE_REG, 0x1008, false);
  b.gap_next(0);
  b.strided(true, 8, 4, PAGE4K_VA + 0x20, STRIDE_REG, 0x1008, false);

  // The same address untranslated and translated, back to back
  Context plain;
  for (unsigned trial = 0; trial < PLAIN_TRIALS; ++trial) {
    uint64_t address = PAGE1G_VA + 0x40 * (1 + b.pick(32));
    b.context = plain;
    b.set(32, 0, 8);
    b.unit_store(32, 8, address, false);
    b.context = translated_context();
    b.gap_next(0);
    b.unit_load(32, 16, address, false);
    b.context = plain;
    b.gap_next(0);
    b.unit_load(32, 17, address, false);
  }

  // A user page with SUM set and then clear, and a read-only page loaded and then stored
  uint64_t extra = PAGE4K_VA + PAGE4K_COUNT * 0x1000ull;
  b.context = translated_context();
  b.context.sum = true;
  b.set(64, 0, 4);
  b.unit_load(64, 8, extra + 0x3000 + 0x80, false);
  b.context.sum = false;
  b.gap_next(0);
  b.unit_load(64, 9, extra + 0x3000 + 0x80, false);
  b.gap_next(0);
  b.unit_load(64, 10, extra + 0x2000 + 0x80, false);
  b.gap_next(0);
  b.unit_store(64, 10, extra + 0x2000 + 0x80, false);
}

}  // namespace

void add_bus_tests(std::map<std::string, TestBuilder>& table) {
  table["bus_traffic"] = [](Builder& b) { bus_traffic(b, false); };
  table["bus_traffic_errors"] = [](Builder& b) { bus_traffic(b, true); };
  table["bus_traffic_reset"] = [](Builder& b) {
    bus_traffic(b, false);
    b.program.resets = 3;
    b.program.dispatch_after_reset = true;
    b.program.min_busy_kills = 0;
  };
  table["page_cross_query"] = test_page_cross_query;
}

}  // namespace tb
