// AES flow programs
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "tb_program.h"

namespace tb {

namespace {

using enc::OPIVV;
using enc::OPMVV;

// LMUL codes
constexpr unsigned MF2 = 7, M1 = 0, M2 = 1, M4 = 2, M8 = 3;

constexpr Verdict LEGAL = Verdict::LEGAL;
constexpr unsigned SEW = 32;
constexpr unsigned GROUP_ELEMENTS = 4;
constexpr uint64_t CHAIN_BASE = PLAIN_BASE + 0x58000ull;
constexpr uint64_t CHAIN_BOUND = 100;
constexpr uint64_t MIX_BASE = PLAIN_BASE + 0x20000ull;
constexpr uint64_t MIX_SIZE = 0x10000ull;

// OP-VE funct6 values
constexpr unsigned ROUND_VV = 0x28, ROUND_VS = 0x29, KEY_128 = 0x22, KEY_256 = 0x2A;

// Bits 19 to 15 of the rounds
constexpr unsigned DM = 0, DF = 1, EM = 2, EF = 3, Z = 7;

enum Path { DIRECT, ROUNDING, MULTIPLIER, DIVIDER, AES, PATH_COUNT };
const char* const kPathNames[PATH_COUNT] = {"direct", "rounding", "multiplier", "divider", "AES"};

enum Shape { TWO_SOURCE, AES_VV, AES_VS, AES_KEY };

struct Operation {
  const char* name;
  Path path;
  Shape shape;
  unsigned funct6;
  unsigned field;  // funct3 of an OP-V form, bits 19 to 15 of a round
};

const Operation kOperations[] = {
    {"vadd.vv", DIRECT, TWO_SOURCE, 0x00, OPIVV},
    {"vxor.vv", DIRECT, TWO_SOURCE, 0x0B, OPIVV},
    {"vsadd.vv", ROUNDING, TWO_SOURCE, 0x21, OPIVV},
    {"vssrl.vv", ROUNDING, TWO_SOURCE, 0x2A, OPIVV},
    {"vaadd.vv", ROUNDING, TWO_SOURCE, 0x09, OPMVV},
    {"vmacc.vv", MULTIPLIER, TWO_SOURCE, 0x2D, OPMVV},
    {"vmul.vv", MULTIPLIER, TWO_SOURCE, 0x25, OPMVV},
    {"vdiv.vv", DIVIDER, TWO_SOURCE, 0x21, OPMVV},
    {"vremu.vv", DIVIDER, TWO_SOURCE, 0x22, OPMVV},
    {"vaesem.vs", AES, AES_VS, ROUND_VS, EM},
    {"vaeskf1.vi", AES, AES_KEY, KEY_128, 0},
    {"vaesef.vs", AES, AES_VS, ROUND_VS, EF},
    {"vaesdm.vv", AES, AES_VV, ROUND_VV, DM},
    {"vaesz.vs", AES, AES_VS, ROUND_VS, Z},
    {"vaeskf2.vi", AES, AES_KEY, KEY_256, 0},
    {"vaesdf.vs", AES, AES_VS, ROUND_VS, DF},
    {"vaesem.vv", AES, AES_VV, ROUND_VV, EM},
    {"vaesef.vv", AES, AES_VV, ROUND_VV, EF},
    {"vaesdm.vs", AES, AES_VS, ROUND_VS, DM},
    {"vaesdf.vv", AES, AES_VV, ROUND_VV, DF},
};

const Operation& operation_named(const char* name) {
  for (const Operation& operation : kOperations)
    if (std::string(operation.name) == name) return operation;
  std::fprintf(stderr, "[tb] no AES flow operation named %s\n", name);
  std::abort();
}

bool is_aes(const Operation& operation) { return operation.path == AES; }

unsigned regs_of(unsigned lmul_code) { return lmul_code < 4 ? 1u << lmul_code : 1u; }

uint64_t vlmax_of(unsigned lmul_code) {
  return lmul_code < 4 ? (256u << lmul_code) / SEW : (256u >> (8 - lmul_code)) / SEW;
}

const char* lmul_name(unsigned lmul_code) {
  switch (lmul_code) {
    case MF2: return "mf2";
    case M1: return "m1";
    case M2: return "m2";
    case M4: return "m4";
    default: return "m8";
  }
}

uint32_t aes_insn(unsigned funct6, unsigned vs2, unsigned field, unsigned vd) {
  return (funct6 & 0x3F) << 26 | 1u << 25 | (vs2 & 31) << 20 | (field & 31) << 15 | 2u << 12 | (vd & 31) << 7 | 0x77;
}

// Registers of one instruction. The key of a .vs form is one register, and
// the round number goes to bits 19 to 15 of the key schedule.
struct Operands {
  unsigned vd = 0;
  unsigned vs2 = 0;
  unsigned vs1 = 0;
  unsigned key = 0;
  unsigned round = 1;
};

Step& issue(Builder& b, const Operation& operation, const Operands& operands) {
  switch (operation.shape) {
    case AES_VV:
      return b.emit(aes_insn(operation.funct6, operands.vs2, operation.field, operands.vd));
    case AES_VS:
      return b.emit(aes_insn(operation.funct6, operands.key, operation.field, operands.vd));
    case AES_KEY:
      return b.emit(aes_insn(operation.funct6, operands.vs2, operands.round, operands.vd));
    default:
      return b.emit(enc::op(operation.funct6, false, operands.vs2, operands.vs1, operation.field, operands.vd));
  }
}

uint64_t writes_of(const Timeline& timeline, size_t step) {
  auto found = timeline.write_count.find(step);
  return found == timeline.write_count.end() ? 0 : found->second;
}

void add_problem(std::string& problem, const std::string& text) {
  problem += (problem.empty() ? "" : "; ") + text;
}

// Result-path pairs

enum Relation { INDEPENDENT, READS_RESULT, SAME_DESTINATION, OVERWRITES_SOURCE, RELATION_COUNT };
const char* const kRelationNames[RELATION_COUNT] = {"independent", "reads result", "same vd", "overwrites source"};

// The first instruction writes v8 from v24 and v0, with a .vs key in v26.
// The second is placed by its relation to the first.
Operands first_operands(unsigned round) {
  Operands operands;
  operands.vd = 8;
  operands.vs2 = 24;
  operands.vs1 = 0;
  operands.key = 26;
  operands.round = round;
  return operands;
}

Operands second_operands(Relation relation, unsigned round) {
  Operands operands;
  operands.round = round;
  switch (relation) {
    case INDEPENDENT:
      operands.vd = 16;
      operands.vs2 = 0;
      operands.vs1 = 24;
      operands.key = 2;
      break;
    case READS_RESULT:
      operands.vd = 16;
      operands.vs2 = 8;
      operands.vs1 = 24;
      operands.key = 8;
      break;
    case SAME_DESTINATION:
      operands.vd = 8;
      operands.vs2 = 0;
      operands.vs1 = 8;
      operands.key = 2;
      break;
    default:
      operands.vd = 24;
      operands.vs2 = 0;
      operands.vs1 = 16;
      operands.key = 2;
      break;
  }
  return operands;
}

struct Pair {
  std::string name;
  size_t first;
  size_t second;
  bool first_divides;
  bool dependent;
  uint64_t egs;
};

// Take the operations of each path in turn
class Rotation {
 public:
  const Operation& next(Path path) {
    std::vector<const Operation*> members;
    for (const Operation& operation : kOperations)
      if (operation.path == path) members.push_back(&operation);
    return *members[turn_[path]++ % members.size()];
  }

 private:
  size_t turn_[PATH_COUNT] = {};
};

unsigned random_round(Builder& b) { return static_cast<unsigned>(b.pick(32)); }

void add_pair(Builder& b, std::vector<Pair>& pairs, const Operation& first, const Operation& second,
              Relation relation, unsigned lmul_code, uint64_t vl) {
  b.settle_next();
  size_t first_step = b.next_step();
  issue(b, first, first_operands(random_round(b)));
  b.gap_next(0);
  size_t second_step = b.next_step();
  issue(b, second, second_operands(relation, random_round(b)));
  std::string name = std::string(first.name) + " then " + second.name + " " + lmul_name(lmul_code) + " vl " +
                     std::to_string(vl) + " (" +
                     kPathNames[first.path] + " to " + kPathNames[second.path] + ", " + kRelationNames[relation] + ")";
  bool dependent = relation == READS_RESULT || relation == SAME_DESTINATION;
  pairs.push_back({name, first_step, second_step, first.path == DIVIDER, dependent, vl / GROUP_ELEMENTS});
}

// A path order that holds every ordered pair of paths once
const Path kPathWalk[] = {DIRECT,     DIRECT,   ROUNDING,   DIRECT,   MULTIPLIER, DIRECT,     DIVIDER,
                          DIRECT,     AES,      ROUNDING,   ROUNDING, MULTIPLIER, ROUNDING,   DIVIDER,
                          ROUNDING,   AES,      MULTIPLIER, MULTIPLIER, DIVIDER,  MULTIPLIER, AES,
                          DIVIDER,    DIVIDER,  AES,        AES,      DIRECT};

// Draw legal registers for one instruction of a back-to-back stream
Operands stream_operands(Builder& b, unsigned lmul_code) {
  unsigned size = regs_of(lmul_code);
  unsigned count = 32 / size;
  Operands operands;
  operands.vd = static_cast<unsigned>(b.pick(count)) * size;
  operands.vs2 = b.chance(0.2) ? operands.vd : static_cast<unsigned>(b.pick(count)) * size;
  operands.vs1 = static_cast<unsigned>(b.pick(count)) * size;
  do {
    operands.key = static_cast<unsigned>(b.pick(32));
  } while (operands.key >= operands.vd && operands.key < operands.vd + size);
  operands.round = random_round(b);
  return operands;
}

void test_zvkned_pairs(Builder& b) {
  std::vector<Pair> pairs;

  // Start with a final round beside an independent add, and a multiply-add before a round
  b.set(SEW, M8, vlmax_of(M8));
  {
    b.settle_next();
    size_t first = b.next_step();
    Operands round;
    round.vd = 8;
    round.key = 26;
    issue(b, operation_named("vaesef.vs"), round);
    b.gap_next(0);
    size_t second = b.next_step();
    Operands add;
    add.vd = 16;
    add.vs2 = 0;
    add.vs1 = 24;
    issue(b, operation_named("vadd.vv"), add);
    pairs.push_back({"vaesef.vs v8, v26 then vadd.vv v16, v0, v24 m8", first, second, false, false, 16});
  }
  for (Relation relation : {INDEPENDENT, READS_RESULT, SAME_DESTINATION})
    add_pair(b, pairs, operation_named("vmacc.vv"), operation_named("vaesem.vs"), relation, M8, vlmax_of(M8));

  // Run every ordered pair of paths in each relation, settled before each
  // pair. A pair with a divide at m8 runs at vl 16, because a full group
  // takes the divider over a thousand cycles.
  Rotation rotation;
  for (unsigned lmul_code : {M8, M1}) {
    uint64_t current = 0;
    for (unsigned first = 0; first < PATH_COUNT; ++first) {
      for (unsigned second = 0; second < PATH_COUNT; ++second) {
        bool divides = first == DIVIDER || second == DIVIDER;
        uint64_t vl = divides && lmul_code == M8 ? 16 : vlmax_of(lmul_code);
        if (vl != current) b.set(SEW, lmul_code, vl);
        current = vl;
        for (unsigned relation = 0; relation < RELATION_COUNT; ++relation)
          add_pair(b, pairs, rotation.next(static_cast<Path>(first)), rotation.next(static_cast<Path>(second)),
                   static_cast<Relation>(relation), lmul_code, vl);
      }
    }
  }

  // Walk the path order back to back on random registers
  std::printf("[tb] zvkned_pairs: %zu settled pairs, then back-to-back walks at m8, m2 and m1\n", pairs.size());
  for (unsigned lmul_code : {M8, M2, M1}) {
    b.settle_next();
    b.set(SEW, lmul_code, vlmax_of(lmul_code));
    for (Path path : kPathWalk) {
      const Operation& operation = rotation.next(path);
      b.gap_next(0);
      issue(b, operation, stream_operands(b, lmul_code));
    }
  }
  for (Step& step : b.program.steps) step.verdict = LEGAL;

  b.program.measure = [pairs](const Timeline& timeline) -> std::string {
    std::string problem;
    unsigned together = 0;
    for (const Pair& pair : pairs) {
      int64_t first_begin = cycle_of(timeline.first_write, pair.first);
      int64_t first_end = cycle_of(timeline.last_write, pair.first);
      int64_t second_begin = cycle_of(timeline.first_write, pair.second);
      int64_t second_end = cycle_of(timeline.last_write, pair.second);
      int64_t dispatch = cycle_of(timeline.dispatch, pair.first);
      if (first_begin < 0 || second_begin < 0 || dispatch < 0) {
        add_problem(problem, pair.name + ": an instruction never wrote");
        continue;
      }

      // Count the cycles in which both instructions wrote
      std::vector<uint64_t> first_cycles, second_cycles;
      for (const auto& write : timeline.writes) {
        if (write.first == pair.first) first_cycles.push_back(write.second);
        if (write.first == pair.second) second_cycles.push_back(write.second);
      }
      unsigned shared = 0;
      for (uint64_t cycle : second_cycles)
        shared += static_cast<unsigned>(std::count(first_cycles.begin(), first_cycles.end(), cycle));
      together += shared;

      std::printf("[tb] %s: writes %lld to %lld and %lld to %lld after the first dispatch, %u cycles shared\n",
                  pair.name.c_str(), static_cast<long long>(first_begin - dispatch),
                  static_cast<long long>(first_end - dispatch), static_cast<long long>(second_begin - dispatch),
                  static_cast<long long>(second_end - dispatch), shared);
      if (writes_of(timeline, pair.first) != pair.egs || writes_of(timeline, pair.second) != pair.egs)
        add_problem(problem, pair.name + ": " + std::to_string(writes_of(timeline, pair.first)) + " and " +
                                 std::to_string(writes_of(timeline, pair.second)) + " EG writes, " +
                                 std::to_string(pair.egs) + " each expected");

      // Independent work behind a divide starts after its last write
      if (pair.first_divides && second_begin <= first_end)
        add_problem(problem, pair.name + ": wrote " + std::to_string(first_end - second_begin + 1) +
                                 " cycles before the divide's last write");

      // A dependent first EG needs the first EG of its producer
      if (pair.dependent && second_begin <= first_begin)
        add_problem(problem, pair.name + ": the dependent instruction wrote first");
    }
    std::printf("[tb] zvkned_pairs: %zu pairs checked, %u cycles in which both of a pair wrote\n", pairs.size(),
                together);
    return problem;
  };
}

// Chained rounds behind the load of their state

void test_zvkned_chain(Builder& b) {
  b.program.fixed_memory = true;
  struct Trial {
    std::string name;
    size_t load;
    size_t round;
  };
  std::vector<Trial> trials;
  const char* chained[] = {"vaesz.vs", "vaesz.vs", "vaesz.vs", "vaesem.vs", "vaesdm.vv"};
  unsigned index = 0;
  for (const char* name : chained) {
    b.settle_next();
    b.set(SEW, M8, vlmax_of(M8));
    size_t load = b.next_step();
    b.unit_load(SEW, 8, CHAIN_BASE + index * 0x1000, false);
    b.gap_next(0);
    size_t round = b.next_step();
    Operands operands;
    operands.vd = 8;
    operands.vs2 = 24;
    operands.key = 24;
    issue(b, operation_named(name), operands);
    trials.push_back({name, load, round});
    ++index;
  }
  for (Step& step : b.program.steps) step.verdict = LEGAL;

  b.program.measure = [trials](const Timeline& timeline) -> std::string {
    std::string problem;
    for (const Trial& trial : trials) {
      int64_t load = cycle_of(timeline.first_write, trial.load);
      int64_t load_last = cycle_of(timeline.last_write, trial.load);
      int64_t first = cycle_of(timeline.first_write, trial.round);
      int64_t last = cycle_of(timeline.last_write, trial.round);
      uint64_t writes = writes_of(timeline, trial.round);
      if (load < 0 || first < 0) {
        add_problem(problem, trial.name + " or its load never wrote");
        continue;
      }
      int64_t span = last - first;
      double rate = static_cast<double>(writes - 1) / static_cast<double>(span > 0 ? span : 1);
      bool late = last - load > static_cast<int64_t>(CHAIN_BOUND);
      std::printf("[tb] vle32.v then %s e32 m8: round first write %lld and last write %lld cycles after the "
                  "load's first (load's last %lld), %llu EG writes, %.2f EGs per cycle (bound %llu)%s\n",
                  trial.name.c_str(), static_cast<long long>(first - load), static_cast<long long>(last - load),
                  static_cast<long long>(load_last - load), static_cast<unsigned long long>(writes), rate,
                  static_cast<unsigned long long>(CHAIN_BOUND), late ? " MISSED" : "");
      if (first <= load) add_problem(problem, trial.name + " wrote before the load's first write");
      if (writes != 16) add_problem(problem, trial.name + " made " + std::to_string(writes) + " EG writes, 16 expected");
      if (late)
        add_problem(problem, trial.name + " finished " + std::to_string(last - load) +
                                 " cycles after the load's first write");
    }
    return problem;
  };
}

// Rates from registers

void test_zvkned_rate(Builder& b) {
  b.program.fixed_memory = true;
  struct Trial {
    std::string name;
    size_t step;
  };
  std::vector<Trial> trials;
  b.set(SEW, M8, vlmax_of(M8));
  for (const Operation& operation : kOperations) {
    if (!is_aes(operation)) continue;

    // Run each form from separate registers, and the .vv forms and key schedule also with vd = vs2
    for (bool shared : {false, true}) {
      if (shared && operation.shape == AES_VS) continue;
      Operands operands;
      operands.vd = 16;
      operands.vs2 = shared ? 16 : 8;
      operands.key = 8;
      operands.round = operation.funct6 == KEY_128 ? 3 : 9;
      b.settle_next();
      trials.push_back({std::string(operation.name) + (shared ? " vd = vs2" : ""), b.next_step()});
      issue(b, operation, operands);
    }
  }
  for (Step& step : b.program.steps) step.verdict = LEGAL;

  b.program.measure = [trials](const Timeline& timeline) -> std::string {
    std::string problem;
    double worst = 1e9;
    for (const Trial& trial : trials) {
      int64_t dispatch = cycle_of(timeline.dispatch, trial.step);
      int64_t first = cycle_of(timeline.first_write, trial.step);
      int64_t last = cycle_of(timeline.last_write, trial.step);
      uint64_t writes = writes_of(timeline, trial.step);
      if (dispatch < 0 || first < 0 || last < 0) {
        add_problem(problem, trial.name + " never wrote");
        continue;
      }
      uint64_t span = static_cast<uint64_t>(last - first);
      double per_cycle = static_cast<double>(writes - 1) / static_cast<double>(span ? span : 1);
      bool missed = per_cycle + 1e-9 < 1.0 || writes != 16;
      worst = std::min(worst, per_cycle);
      std::printf("[tb] %s e32 m8: %llu EG writes, first %lld and last %lld cycles after dispatch, %.2f EGs per "
                  "cycle sustained%s\n",
                  trial.name.c_str(), static_cast<unsigned long long>(writes), static_cast<long long>(first - dispatch),
                  static_cast<long long>(last - dispatch), per_cycle, missed ? " MISSED" : "");
      if (missed) {
        char text[160];
        std::snprintf(text, sizeof text, "%s sustained %.2f EGs per cycle over %llu writes, 1 over 16 required",
                      trial.name.c_str(), per_cycle, static_cast<unsigned long long>(writes));
        add_problem(problem, text);
      }
    }
    std::printf("[tb] zvkned_rate: lowest sustained rate %.2f EGs per cycle over %zu instructions\n", worst,
                trials.size());
    return problem;
  };
}

// Generated streams

struct MixState {
  unsigned lmul_code = M1;
  uint64_t vl = 0;
};

// Mostly whole groups, now and then a vl that keeps AES out until the next change
void mix_type(Builder& b, MixState& state) {
  const unsigned lmul_codes[] = {MF2, M1, M2, M4, M8};
  state.lmul_code = lmul_codes[b.pick(5)];
  uint64_t vlmax = vlmax_of(state.lmul_code);
  uint64_t avl = GROUP_ELEMENTS * b.pick(vlmax / GROUP_ELEMENTS + 1);
  if (b.chance(0.3)) avl = vlmax;
  if (b.chance(0.1)) avl = vlmax + 1 + b.pick(100);
  if (b.chance(0.15)) avl = b.pick(vlmax + 1);
  b.set(SEW, state.lmul_code, avl);
  state.vl = std::min(avl, vlmax);
}

void mix_aes(Builder& b, const MixState& state) {
  std::vector<const Operation*> rounds;
  for (const Operation& operation : kOperations)
    if (is_aes(operation)) rounds.push_back(&operation);
  const Operation& operation = *rounds[b.pick(rounds.size())];

  // Start from a later EG now and then, at times from vl itself
  if (state.vl >= GROUP_ELEMENTS && b.chance(0.08))
    b.write_vstart(GROUP_ELEMENTS * (1 + b.pick(state.vl / GROUP_ELEMENTS)));
  issue(b, operation, stream_operands(b, state.lmul_code));
}

void mix_integer(Builder& b, const MixState& state, bool masked) {
  std::vector<const Operation*> integer;
  for (const Operation& operation : kOperations)
    if (!is_aes(operation)) integer.push_back(&operation);
  const Operation* operation = integer[b.pick(integer.size())];

  // Keep divides rare, because each takes many cycles per element
  if (operation->path == DIVIDER && b.chance(0.7)) operation = integer[0];
  unsigned size = regs_of(state.lmul_code);
  unsigned vd = pick_group(b, size, masked);
  unsigned vs2 = pick_group(b, size, masked);
  unsigned vs1 = pick_group(b, size, masked);
  b.emit(enc::op(operation->funct6, masked, vs2, vs1, operation->field, vd));
}

void random_zvkned(Builder& b, unsigned length) {
  MixState state;
  mix_type(b, state);
  for (unsigned index = 0; index < length; ++index) {
    if (b.chance(0.08)) mix_type(b, state);
    bool whole = state.vl % GROUP_ELEMENTS == 0;
    bool masked = b.chance(0.3);
    unsigned size = regs_of(state.lmul_code);
    unsigned kind = static_cast<unsigned>(b.pick(100));
    uint64_t base = MIX_BASE + (b.pick(MIX_SIZE - 0x800) & ~3ull);

    if (kind < 50 && whole) {
      mix_aes(b, state);
    } else if (kind < 62) {
      if (state.vl > 1 && b.chance(0.1)) b.write_vstart(1 + b.pick(state.vl - 1));
      b.unit_load(SEW, pick_group(b, size, masked), base, masked);
    } else if (kind < 70) {
      b.unit_store(SEW, pick_group(b, size, masked), base, masked);
    } else if (kind < 74) {
      unsigned registers = 1u << b.pick(4);
      unsigned reg = static_cast<unsigned>(b.pick(32 / registers)) * registers;
      if (b.chance(0.5))
        b.whole_load(registers, SEW, reg, base);
      else
        b.whole_store(registers, reg, base);
    } else {
      mix_integer(b, state, masked);
    }
  }
  for (Step& step : b.program.steps) step.verdict = LEGAL;
}

}  // namespace

void add_zvkned_flow_tests(std::map<std::string, TestBuilder>& table) {
  table["zvkned_pairs"] = test_zvkned_pairs;
  table["zvkned_chain"] = test_zvkned_chain;
  table["zvkned_rate"] = test_zvkned_rate;
  table["random_zvkned"] = [](Builder& b) { random_zvkned(b, 700); };
}

}  // namespace tb
