// Integer and FP pipe slots behind a waiting write
#include <cstdio>
#include <map>
#include <string>
#include <tuple>
#include <vector>

#include "tb_program.h"

namespace tb {

namespace {

using enc::OPFVV;
using enc::OPIVV;
using enc::OPMVV;

constexpr uint32_t OPCODE_VECTOR_CRYPTO = 0x77;

// LMUL codes
constexpr unsigned M1 = 0, MF4 = 6, MF2 = 7;

constexpr uint64_t LOAD_BASE = PLAIN_BASE + 0xC0000ull;
constexpr uint64_t STORE_BASE = PLAIN_BASE + 0x80000ull;
constexpr uint64_t PAIR_STORE_BYTES = 4 * 256;

// A one-EG divide takes longer than the 24-cycle load, so the loads of pairs
// with an older divide come from a slow window to keep its write waiting
constexpr uint64_t SLOW_BASE = PLAIN_BASE + 0xD0000ull;
constexpr uint64_t SLOW_SIZE = 0x10000ull;
constexpr unsigned SLOW_LATENCY = 150;

// Cycles that the older write must be held past its own latency, and that
// the younger instruction must have been in the unit before that write
constexpr int64_t MIN_WAIT = 8;
constexpr int64_t MIN_LEAD = 8;

enum class Path { DIRECT, ROUND, MULTIPLY, DIVIDE, AES, FMA };

struct Operation {
  const char* name;
  unsigned funct6;
  unsigned funct3;
  Path path;
  int code;  // fixed vs1 field of the AES forms, else -1
};

const Operation kVadd = {"vadd.vv", 0x00, OPIVV, Path::DIRECT, -1};
const Operation kVsadd = {"vsadd.vv", 0x21, OPIVV, Path::ROUND, -1};
const Operation kVaadd = {"vaadd.vv", 0x09, OPMVV, Path::ROUND, -1};
const Operation kVssrl = {"vssrl.vv", 0x2A, OPIVV, Path::ROUND, -1};
const Operation kVnclip = {"vnclip.wv", 0x2F, OPIVV, Path::ROUND, -1};
const Operation kVmul = {"vmul.vv", 0x25, OPMVV, Path::MULTIPLY, -1};
const Operation kVmacc = {"vmacc.vv", 0x2D, OPMVV, Path::MULTIPLY, -1};
const Operation kVsmul = {"vsmul.vv", 0x27, OPIVV, Path::MULTIPLY, -1};
const Operation kVdiv = {"vdiv.vv", 0x21, OPMVV, Path::DIVIDE, -1};
const Operation kVaesz = {"vaesz.vs", 0x29, OPMVV, Path::AES, 7};
const Operation kVaesem = {"vaesem.vv", 0x28, OPMVV, Path::AES, 2};
const Operation kVfadd = {"vfadd.vv", 0x00, OPFVV, Path::FMA, -1};
const Operation kVfmul = {"vfmul.vv", 0x24, OPFVV, Path::FMA, -1};
const Operation kVfmacc = {"vfmacc.vv", 0x2C, OPFVV, Path::FMA, -1};

// The multiply-adds and AES read vd, so behind the load they would wait on
// v10 as a source, not as a write, and they only take the younger place
const std::vector<const Operation*> kIntegerOlder = {&kVadd,   &kVsadd, &kVaadd, &kVssrl,
                                                     &kVnclip, &kVmul,  &kVsmul, &kVdiv};
const std::vector<const Operation*> kIntegerYounger = {&kVadd,  &kVsadd, &kVaadd, &kVssrl, &kVnclip, &kVmul,
                                                       &kVmacc, &kVsmul, &kVdiv,  &kVaesz, &kVaesem};
const std::vector<const Operation*> kFloatOlder = {&kVfadd, &kVfmul};
const std::vector<const Operation*> kFloatYounger = {&kVfadd, &kVfmul, &kVfmacc};

struct Shape {
  unsigned sew;
  unsigned lmul_code;
  uint64_t vl;
  const char* name;
};

const Shape E16_MF4 = {16, MF4, 4, "e16 mf4 vl 4"};
const Shape E8_M1 = {8, M1, 8, "e8 m1 vl 8"};
const Shape E32_MF2 = {32, MF2, 4, "e32 mf2 vl 4"};
const std::vector<const Shape*> kIntegerShapes = {&E16_MF4, &E8_M1};

// FP bodies of one EG, at vl 1 and 2
const Shape E32_MF2_VL1 = {32, MF2, 1, "e32 mf2 vl 1"};
const Shape E32_MF2_VL2 = {32, MF2, 2, "e32 mf2 vl 2"};
const Shape E64_M1_VL1 = {64, M1, 1, "e64 m1 vl 1"};
const Shape E64_M1_VL2 = {64, M1, 2, "e64 m1 vl 2"};
const std::vector<const Shape*> kFpShapes = {&E32_MF2_VL1, &E32_MF2_VL2, &E64_M1_VL1, &E64_M1_VL2};

// Registers of each role. The older one writes v10 inside the load's v8 to
// v15, and the wide vs2 of vnclip is an even pair at e8 m1.
struct Registers {
  unsigned vd, vs2, vs1;
};

constexpr Registers OLDER = {10, 4, 2};
constexpr Registers YOUNGER = {20, 16, 6};
constexpr Registers AFTER = {12, 18, 3};
constexpr Registers CONSUMER = {24, 10, 20};

struct Pair {
  const Operation* older = nullptr;
  const Operation* younger = nullptr;
  const Shape* shape = nullptr;
  size_t older_alone = 0, younger_alone = 0;
  size_t load = 0, older_step = 0, younger_step = 0, consumer = 0, after = 0;
  uint64_t load_base = 0;
};

// Emits an unmasked operation that the model must find legal
void emit_op(Builder& b, const Operation& operation, const Registers& regs) {
  unsigned vs1 = operation.code >= 0 ? static_cast<unsigned>(operation.code) : regs.vs1;
  uint32_t insn = enc::op(operation.funct6, false, regs.vs2, vs1, operation.funct3, regs.vd);
  if (operation.path == Path::AES) insn = (insn & ~0x7Fu) | OPCODE_VECTOR_CRYPTO;
  b.emit(insn).verdict = Verdict::LEGAL;
}

std::vector<Pair> cross(const std::vector<const Operation*>& olders, const std::vector<const Operation*>& youngers,
                        const std::vector<const Shape*>& shapes) {
  std::vector<Pair> pairs;
  for (const Shape* shape : shapes)
    for (const Operation* older : olders)
      for (const Operation* younger : youngers) {
        Pair pair;
        pair.older = older;
        pair.younger = younger;
        pair.shape = shape;
        pairs.push_back(pair);
      }
  return pairs;
}

// Each pair offers in consecutive cycles a whole-register load of v8 to v15,
// a one-EG operation into v10 whose write waits for the load, an independent
// one-EG operation of the same pipe into v20 and an add of both into v24.
// The operations are timed alone only after the last pair, so that the first
// pair meets a pipe fresh out of reset.
void slot_program(Builder& b, std::vector<Pair> pairs, bool fixed) {
  b.program.fixed_memory = fixed;
  b.program.slow_windows.push_back({SLOW_BASE, SLOW_BASE + SLOW_SIZE, SLOW_LATENCY, SLOW_LATENCY, 0});

  for (size_t index = 0; index < pairs.size(); ++index) {
    Pair& pair = pairs[index];
    pair.load_base = (pair.older->path == Path::DIVIDE ? SLOW_BASE : LOAD_BASE) + index * 256;

    // Load v8 to v15 from an idle unit
    b.settle_next();
    pair.load = b.next_step();
    b.whole_load(8, 8, 8, pair.load_base);

    // Set a one-EG body and offer both operations in consecutive cycles
    b.gap_next(0);
    b.set(pair.shape->sew, pair.shape->lmul_code, pair.shape->vl);
    b.gap_next(0);
    pair.older_step = b.next_step();
    emit_op(b, *pair.older, OLDER);
    b.gap_next(0);
    pair.younger_step = b.next_step();
    emit_op(b, *pair.younger, YOUNGER);
    b.gap_next(0);
    pair.consumer = b.next_step();
    emit_op(b, pair.older->path == Path::FMA ? kVfadd : kVadd, CONSUMER);

    // Repeat the older operation into v12 from an idle unit
    b.settle_next();
    pair.after = b.next_step();
    emit_op(b, *pair.older, AFTER);

    // Store every register
    uint64_t store_base = STORE_BASE + index * PAIR_STORE_BYTES;
    for (unsigned group = 0; group < 4; ++group) b.whole_store(8, group * 8, store_base + group * 256);
  }

  // Time each operation alone from an idle unit
  std::map<std::tuple<const Operation*, const Shape*, bool>, size_t> alone;
  auto time_alone = [&](const Operation* operation, const Shape* shape, bool older) {
    auto key = std::make_tuple(operation, shape, older);
    auto found = alone.find(key);
    if (found != alone.end()) return found->second;
    b.settle_next();
    b.set(shape->sew, shape->lmul_code, shape->vl);
    b.gap_next(0);
    size_t step = b.next_step();
    emit_op(b, *operation, older ? OLDER : YOUNGER);
    alone[key] = step;
    return step;
  };
  for (Pair& pair : pairs) {
    pair.older_alone = time_alone(pair.older, pair.shape, true);
    pair.younger_alone = time_alone(pair.younger, pair.shape, false);
  }

  // Name each pair as it is offered
  std::map<size_t, size_t> pair_of_step;
  for (size_t index = 0; index < pairs.size(); ++index) pair_of_step[pairs[index].older_step] = index;
  size_t count = pairs.size();
  b.program.observe = [pairs, pair_of_step, count](size_t step, const kdy::Dispatch&, const kdy::Outcome&) {
    auto found = pair_of_step.find(step);
    if (found == pair_of_step.end()) return;
    const Pair& pair = pairs[found->second];
    std::printf("[tb] pair %zu of %zu offered: %s v10 behind the load, then %s v20 and the add, %s\n",
                found->second + 1, count, pair.older->name, pair.younger->name, pair.shape->name);
  };

  // Check that every older write waited for the load while the younger one was in the pipe
  b.program.measure = [pairs, fixed](const Timeline& timeline) -> std::string {
    std::string problem;
    size_t overlapped = 0, reordered = 0;
    for (size_t index = 0; index < pairs.size(); ++index) {
      const Pair& pair = pairs[index];
      int64_t older_dispatch = cycle_of(timeline.dispatch, pair.older_step);
      int64_t older_write = cycle_of(timeline.first_write, pair.older_step);
      int64_t younger_dispatch = cycle_of(timeline.dispatch, pair.younger_step);
      int64_t younger_write = cycle_of(timeline.first_write, pair.younger_step);
      int64_t older_alone = cycle_of(timeline.first_write, pair.older_alone) -
                            cycle_of(timeline.dispatch, pair.older_alone);
      int64_t younger_alone = cycle_of(timeline.first_write, pair.younger_alone) -
                              cycle_of(timeline.dispatch, pair.younger_alone);
      int64_t load_last = cycle_of(timeline.last_write, pair.load);
      int64_t consumer_write = cycle_of(timeline.first_write, pair.consumer);
      int64_t after_write = cycle_of(timeline.first_write, pair.after);
      if (older_write < 0 || younger_write < 0 || younger_dispatch < 0 || load_last < 0 || consumer_write < 0 ||
          after_write < 0) {
        std::printf("[tb] pair %zu (%s then %s, %s) did not complete\n", index + 1, pair.older->name,
                    pair.younger->name, pair.shape->name);
        if (problem.empty()) problem = "pair " + std::to_string(index + 1) + " did not complete";
        continue;
      }

      // Count the loads whose R beats came back out of address order
      uint64_t previous = 0;
      bool out_of_order = false;
      for (const BusEvent& event : timeline.bus) {
        if (event.channel != Channel::R || event.address < pair.load_base || event.address >= pair.load_base + 256)
          continue;
        out_of_order = out_of_order || event.address < previous;
        previous = event.address;
      }
      if (out_of_order) ++reordered;

      int64_t wait = older_write - older_dispatch - older_alone;
      int64_t lead = older_write - younger_dispatch;
      bool held = wait >= MIN_WAIT && lead >= MIN_LEAD;
      if (held) ++overlapped;
      std::printf("[tb] pair %zu, %s: %s v10 written at %lld, %lld cycles after dispatch (%lld alone), "
                  "%s v20 dispatched %lld cycles before that write and written %lld cycles after it (%lld alone), "
                  "the add %lld cycles after it, load's last write %lld%s\n",
                  index + 1, pair.shape->name, pair.older->name, static_cast<long long>(older_write),
                  static_cast<long long>(older_write - older_dispatch), static_cast<long long>(older_alone),
                  pair.younger->name, static_cast<long long>(lead), static_cast<long long>(younger_write - older_write),
                  static_cast<long long>(younger_alone), static_cast<long long>(consumer_write - older_write),
                  static_cast<long long>(load_last),
                  held ? "" : ", the older write did not wait");
      if (fixed && !held && problem.empty())
        problem = "pair " + std::to_string(index + 1) + " (" + pair.older->name + " then " + pair.younger->name +
                  ") did not hold the older write for the load while the younger one ran";
    }
    std::printf("[tb] %zu of %zu pairs held the older write for the load while the younger one ran, %zu loads "
                "returned out of order\n",
                overlapped, pairs.size(), reordered);

    // Require half of the pairs to overlap in the random memory, whose load may return early
    if (!fixed && problem.empty() && overlapped * 2 < pairs.size())
      problem = "only " + std::to_string(overlapped) + " of " + std::to_string(pairs.size()) +
                " pairs held the older write while the younger one ran";
    return problem;
  };
}

// Draw pairs at random, with AES only at SEW 32
std::vector<Pair> random_pairs(Builder& b, const std::vector<const Operation*>& olders,
                               const std::vector<const Operation*>& youngers, const std::vector<const Shape*>& shapes,
                               unsigned count) {
  std::vector<Pair> pairs;
  while (pairs.size() < count) {
    Pair pair;
    pair.shape = shapes[b.pick(shapes.size())];
    pair.older = olders[b.pick(olders.size())];
    pair.younger = youngers[b.pick(youngers.size())];
    if (pair.younger->path == Path::AES && pair.shape->sew != 32) continue;
    pairs.push_back(pair);
  }
  return pairs;
}

void test_slot_int_direct(Builder& b) { slot_program(b, cross(kIntegerOlder, {&kVadd}, kIntegerShapes), true); }

void test_slot_int_fixp(Builder& b) {
  slot_program(b, cross(kIntegerOlder, {&kVsadd, &kVaadd, &kVssrl, &kVnclip}, kIntegerShapes), true);
}

void test_slot_int_mul(Builder& b) {
  slot_program(b, cross(kIntegerOlder, {&kVmul, &kVmacc, &kVsmul}, kIntegerShapes), true);
}

void test_slot_int_div(Builder& b) { slot_program(b, cross(kIntegerOlder, {&kVdiv}, kIntegerShapes), true); }

void test_slot_int_aes(Builder& b) { slot_program(b, cross(kIntegerOlder, {&kVaesz, &kVaesem}, {&E32_MF2}), true); }

void test_slot_int_random(Builder& b) {
  slot_program(b, random_pairs(b, kIntegerOlder, kIntegerYounger, {&E16_MF4, &E8_M1, &E32_MF2}, 32), false);
}

void test_slot_fp(Builder& b) { slot_program(b, cross(kFloatOlder, kFloatYounger, kFpShapes), true); }

void test_slot_fp_random(Builder& b) {
  slot_program(b, random_pairs(b, kFloatOlder, kFloatYounger, kFpShapes, 16), false);
}

}  // namespace

void add_slot_pipe_tests(std::map<std::string, TestBuilder>& table) {
  table["slot_int_direct"] = test_slot_int_direct;
  table["slot_int_fixp"] = test_slot_int_fixp;
  table["slot_int_mul"] = test_slot_int_mul;
  table["slot_int_div"] = test_slot_int_div;
  table["slot_int_aes"] = test_slot_int_aes;
  table["slot_int_random"] = test_slot_int_random;
  table["slot_fp"] = test_slot_fp;
  table["slot_fp_random"] = test_slot_fp_random;
}

}  // namespace tb
