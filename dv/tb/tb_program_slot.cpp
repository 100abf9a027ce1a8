// Permute pipe slots: one-EG permutes behind a write that waits for load data
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "tb_program.h"

namespace tb {

namespace {

using enc::OPIVI;
using enc::OPIVV;
using enc::OPMVV;
using enc::OPMVX;

// funct6 of the instructions used here
constexpr unsigned VRGATHER = 0x0C, VSLIDEUP = 0x0E, VSLIDEDOWN = 0x0F, VMAND = 0x19, VDIVU = 0x20;

// LMUL codes
constexpr unsigned MF4 = 6, MF2 = 7, M1 = 0, M8 = 3;

constexpr uint64_t LOAD_BASE = 0x7F000000ull;
constexpr uint64_t STORE_BASE = 0x7F010000ull;
constexpr uint64_t REORDER_BASE = 0x7F020000ull;
constexpr uint64_t LINE = 64;
constexpr uint64_t DIVISOR = 3;

// Cycles that idle_o must stay high at the end, and that the stores wait after the last permute
constexpr unsigned IDLE_HOLD = 100;
constexpr unsigned STORE_HOLD = 60;

// Latency of each of the four loads of slot_reorder, so that they return third, fourth, second and first
constexpr unsigned REORDER_LATENCY[4] = {160, 120, 30, 60};
constexpr unsigned REORDER_RETURN_ORDER[4] = {2, 3, 1, 0};

// Emits an unmasked vector operation that the model must find legal
void op(Builder& b, unsigned funct6, unsigned funct3, unsigned vd, unsigned vs2, unsigned vs1, uint64_t rs1 = 0) {
  b.emit(enc::op(funct6, false, vs2, vs1, funct3, vd), rs1).verdict = Verdict::LEGAL;
}

// Store every register, so that the final memory comparison checks them all
void store_registers(Builder& b, size_t after) {
  b.hold_next(after, STORE_HOLD);
  for (unsigned group = 0; group < 4; ++group) b.whole_store(8, group * 8, STORE_BASE + group * 256);
}

void print_step(const Timeline& timeline, const char* name, size_t step) {
  std::printf("[tb] %s (step %zu): dispatch %lld, first write %lld, last write %lld, %llu writes\n", name, step,
              static_cast<long long>(cycle_of(timeline.dispatch, step)),
              static_cast<long long>(cycle_of(timeline.first_write, step)),
              static_cast<long long>(cycle_of(timeline.last_write, step)),
              static_cast<unsigned long long>(timeline.write_count.count(step) ? timeline.write_count.at(step) : 0));
}

enum class Older { SLIDEDOWN, SLIDEUP, MASK_AND, GATHER };

// What holds the older permute's write to v10: the load that has yet to
// write v10, or an m8 divide that has yet to read it
enum class Lead { LOAD, DIVIDE };

struct SlotSteps {
  size_t lead = 0, older = 0, gather = 0, add = 0, last = 0;
};

// The reported sequence: vl8re8.v v8, a one-EG permute into v10 whose write
// waits for the load, an independent vrgather.vi held behind that write, a
// vadd of both, then from an idle unit one more one-EG vslidedown. With the
// divide as the lead, the permute's write waits for the divide to read v10.
void slot_case(Builder& b, Older older, unsigned sew, unsigned lmul_code, uint64_t avl, Lead lead = Lead::LOAD) {
  b.program.fixed_memory = true;
  b.program.idle_hold = IDLE_HOLD;
  SlotSteps steps;

  // Load v8 to v15, or divide them into v24 to v31, from an idle unit
  if (lead == Lead::DIVIDE) {
    b.settle_next();
    b.set(64, M8, 32);
  }
  b.settle_next();
  steps.lead = b.next_step();
  if (lead == Lead::LOAD)
    b.whole_load(8, 8, 8, LOAD_BASE);
  else
    op(b, VDIVU, OPMVX, 24, 8, 11, DIVISOR);

  // Set a one-EG body and offer the rest in consecutive cycles
  b.gap_next(0);
  b.set(sew, lmul_code, avl);
  b.gap_next(0);
  steps.older = b.next_step();
  switch (older) {
    case Older::SLIDEDOWN: op(b, VSLIDEDOWN, OPIVI, 10, 2, 1); break;
    case Older::SLIDEUP: op(b, VSLIDEUP, OPIVI, 10, 2, 1); break;
    case Older::MASK_AND: op(b, VMAND, OPMVV, 10, 2, 3); break;
    case Older::GATHER: op(b, VRGATHER, OPIVI, 10, 2, 2); break;
  }
  b.gap_next(0);
  steps.gather = b.next_step();
  op(b, VRGATHER, OPIVI, 20, 4, 5);
  b.gap_next(0);
  steps.add = b.next_step();
  b.int_op(VADD, VV, 24, 10, 20, 0, false);

  // Slide once more from an idle unit
  b.settle_next();
  steps.last = b.next_step();
  op(b, VSLIDEDOWN, OPIVI, 12, 6, 1);

  // Store the registers
  store_registers(b, steps.last);

  // Check that the older permute's write waited for the lead while the gather ran
  b.program.measure = [steps, lead](const Timeline& timeline) -> std::string {
    print_step(timeline, lead == Lead::LOAD ? "vl8re8.v v8" : "vdivu.vx v24, v8", steps.lead);
    print_step(timeline, "older permute into v10", steps.older);
    print_step(timeline, "vrgather.vi v20", steps.gather);
    print_step(timeline, "vadd.vv v24", steps.add);
    print_step(timeline, "vslidedown.vi v12 from idle", steps.last);
    int64_t lead_write = cycle_of(timeline.first_write, steps.lead);
    int64_t older_write = cycle_of(timeline.first_write, steps.older);
    int64_t gather_dispatch = cycle_of(timeline.dispatch, steps.gather);
    if (lead_write < 0 || older_write < 0 || gather_dispatch < 0) return "a step of the sequence never ran";
    if (older_write <= lead_write)
      return "the older permute wrote before the load or divide wrote, so its write did not wait";
    if (gather_dispatch >= older_write) return "the gather came after the older permute's write, not while it waited";
    return "";
  };
}

void test_slot_slidedown(Builder& b) { slot_case(b, Older::SLIDEDOWN, 16, MF4, 4); }
void test_slot_slideup(Builder& b) { slot_case(b, Older::SLIDEUP, 16, MF4, 4); }
// vmand.mm keeps the tail bits of v10, so behind the load it waits to read
// v10 and the gather waits behind it; a divide that has yet to read v10
// holds only its write
void test_slot_vmand(Builder& b) { slot_case(b, Older::MASK_AND, 16, MF4, 4, Lead::DIVIDE); }
void test_slot_gather(Builder& b) { slot_case(b, Older::GATHER, 16, MF4, 4); }
void test_slot_e8m1(Builder& b) { slot_case(b, Older::SLIDEDOWN, 8, M1, 8); }

// Two one-EG vrgather.vv at e16 mf2 behind four vl1re16.v whose R beats
// return out of order across IDs: the first gather writes v10, whose beats
// return first, and the second one, independent of the loads, runs while
// that write waits
void test_slot_reorder(Builder& b) {
  b.program.cold_memory = true;
  b.program.warm_lines = true;
  b.program.idle_hold = IDLE_HOLD;
  std::vector<size_t> loads;
  std::vector<uint64_t> bases;

  // Give each load's line its own latency in the memory with every line warm
  for (unsigned load = 0; load < 4; ++load) {
    uint64_t base = REORDER_BASE + load * LINE;
    bases.push_back(base);
    b.program.slow_windows.push_back({base, base + LINE, REORDER_LATENCY[load], REORDER_LATENCY[load], 0});
  }

  // Load v8 to v11 from an idle unit, one line each
  for (unsigned load = 0; load < 4; ++load) {
    if (load == 0)
      b.settle_next();
    else
      b.gap_next(0);
    loads.push_back(b.next_step());
    b.whole_load(1, 16, 8 + load, bases[load]);
  }

  // Gather into the third load's register, then into a free one
  b.gap_next(0);
  b.set(16, MF2, 8);
  b.gap_next(0);
  size_t first = b.next_step();
  op(b, VRGATHER, OPIVV, 10, 2, 3);
  b.gap_next(0);
  size_t second = b.next_step();
  op(b, VRGATHER, OPIVV, 20, 4, 5);

  // Gather once more from an idle unit
  b.settle_next();
  size_t last = b.next_step();
  op(b, VRGATHER, OPIVV, 14, 6, 7);

  // Store the registers
  store_registers(b, last);

  // Check the return order and that the first gather's write waited for its load
  b.program.measure = [loads, bases, first, second, last](const Timeline& timeline) -> std::string {
    int64_t first_beat[4] = {-1, -1, -1, -1}, last_beat[4] = {-1, -1, -1, -1};
    int id[4] = {-1, -1, -1, -1};
    for (const BusEvent& event : timeline.bus) {
      if (event.channel != Channel::R) continue;
      for (unsigned load = 0; load < 4; ++load) {
        if (event.address < bases[load] || event.address >= bases[load] + LINE) continue;
        if (first_beat[load] < 0) first_beat[load] = static_cast<int64_t>(event.cycle);
        last_beat[load] = static_cast<int64_t>(event.cycle);
        id[load] = static_cast<int>(event.id);
      }
    }
    for (unsigned load = 0; load < 4; ++load) {
      std::printf("[tb] vl1re16.v v%u (step %zu): dispatch %lld, R beats on ID %d from cycle %lld to %lld\n",
                  8 + load, loads[load], static_cast<long long>(cycle_of(timeline.dispatch, loads[load])), id[load],
                  static_cast<long long>(first_beat[load]), static_cast<long long>(last_beat[load]));
      if (first_beat[load] < 0) return "a load of slot_reorder had no R beat";
    }
    print_step(timeline, "vrgather.vv v10", first);
    print_step(timeline, "vrgather.vv v20", second);
    print_step(timeline, "vrgather.vv v14 from idle", last);
    for (unsigned rank = 1; rank < 4; ++rank) {
      unsigned before = REORDER_RETURN_ORDER[rank - 1], after = REORDER_RETURN_ORDER[rank];
      if (last_beat[before] >= first_beat[after])
        return "the loads did not return in the order 3, 4, 2, 1 (load " + std::to_string(before + 1) +
               " ended after load " + std::to_string(after + 1) + " began)";
    }
    if (id[0] == id[2] || id[0] == id[3] || id[1] == id[2] || id[1] == id[3])
      return "the loads that return out of order share a read ID";
    int64_t gather_write = cycle_of(timeline.first_write, first);
    int64_t load_write = cycle_of(timeline.first_write, loads[2]);
    int64_t second_dispatch = cycle_of(timeline.dispatch, second);
    if (gather_write < 0 || load_write < 0 || second_dispatch < 0) return "a gather or load never ran";
    if (gather_write <= load_write) return "the first gather wrote before the load of v10, so its write did not wait";
    if (second_dispatch >= gather_write) return "the second gather came after the first one's write, not while it waited";
    return "";
  };
}

}  // namespace

void add_slot_tests(std::map<std::string, TestBuilder>& table) {
  table["slot_slidedown"] = test_slot_slidedown;
  table["slot_slideup"] = test_slot_slideup;
  table["slot_vmand"] = test_slot_vmand;
  table["slot_gather"] = test_slot_gather;
  table["slot_e8m1"] = test_slot_e8m1;
  table["slot_reorder"] = test_slot_reorder;
}

}  // namespace tb
