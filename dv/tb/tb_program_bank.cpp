// Register-bank contention and pipe rates
#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "tb_program.h"

namespace tb {

namespace {

using enc::OPFVF;
using enc::OPFVV;
using enc::OPIVI;
using enc::OPIVV;
using enc::OPIVX;
using enc::OPMVV;
using enc::OPMVX;

// funct6 of the instructions used here
constexpr unsigned VRGATHER = 0x0C, VSLIDEUP = 0x0E, VSLIDEDOWN = 0x0F;
constexpr unsigned VMUNARY0 = 0x14, VCOMPRESS = 0x17, VREDSUM = 0x00, VREDMAXU = 0x06;
constexpr unsigned VMUL = 0x25, VMACC = 0x2D, VWADD = 0x31, VWMUL = 0x3B, VWMACC = 0x3D;
constexpr unsigned VFADD = 0x00, VFREDUSUM = 0x01, VFREDOSUM = 0x03, VFMUL = 0x24, VFMACC = 0x2C;
constexpr unsigned VFWADD = 0x30, VFWREDUSUM = 0x31, VFWMACC = 0x3C, VFUNARY0 = 0x12, CVT_F_X = 0x03;
constexpr unsigned VIOTA = 0x10, VID = 0x11;

// LMUL codes
constexpr unsigned MF4 = 6, MF2 = 7, M1 = 0, M2 = 1, M4 = 2, M8 = 3;

constexpr unsigned CONTENTION_ROUNDS = 99;
constexpr unsigned NO_REGISTER = 32;
constexpr uint64_t STORE_BASE = PLAIN_BASE + 0x40000ull;
constexpr uint64_t LOAD_BASE = PLAIN_BASE + 0x60000ull;
constexpr uint64_t RATE_LOAD_BASE = PLAIN_BASE + 0x70000ull;
constexpr uint64_t RATE_STORE_BASE = PLAIN_BASE + 0x71000ull;

unsigned regs_of(unsigned lmul_code) { return lmul_code < 4 ? 1u << lmul_code : 1u; }

// Registers of a widening destination, which has twice the LMUL
unsigned wide_regs_of(unsigned lmul_code) { return lmul_code < 4 ? 2u << lmul_code : 1u; }

const char* lmul_name(unsigned lmul_code) {
  switch (lmul_code) {
    case MF4: return "mf4";
    case MF2: return "mf2";
    case M1: return "m1";
    case M2: return "m2";
    case M4: return "m4";
    default: return "m8";
  }
}

uint64_t vlmax_of(unsigned sew, unsigned lmul_code) {
  return lmul_code < 4 ? (256u << lmul_code) / sew : (256u >> (8 - lmul_code)) / sew;
}

void op(Builder& b, unsigned funct6, unsigned funct3, unsigned vd, unsigned vs2, unsigned vs1, bool masked = false,
        uint64_t scalar = 0) {
  b.emit(enc::op(funct6, masked, vs2, vs1, funct3, vd), scalar);
}

// Free registers of one round, v0 kept as the mask
class RegisterPool {
 public:
  explicit RegisterPool(Builder& b) : builder_(b) {}

  // Take an aligned free group, of the given parity when it is one register
  unsigned take(unsigned count, int parity = -1) {
    std::vector<unsigned> candidates;
    for (unsigned reg = count; reg + count <= 32; reg += count) {
      if (count == 1 && parity >= 0 && static_cast<int>(reg % 2) != parity) continue;
      if ((used_ & bits(reg, count)) == 0) candidates.push_back(reg);
    }
    if (candidates.empty()) return NO_REGISTER;
    unsigned reg = candidates[builder_.pick(candidates.size())];
    used_ |= bits(reg, count);
    return reg;
  }

 private:
  static uint32_t bits(unsigned reg, unsigned count) { return ((1u << count) - 1u) << reg; }

  Builder& builder_;
  uint32_t used_ = 1;
};

struct FpGroups {
  unsigned sew;
  unsigned lmul_code;
  unsigned vd;
  unsigned vs2;
  unsigned vs1;
};

// Pick the parity of a one-register group from the round's alignment bits
int parity_of(unsigned alignment, unsigned bit, unsigned count) {
  return count == 1 ? static_cast<int>((alignment >> bit) & 1) : -1;
}

// Largest SEW that a fractional LMUL allows with ELEN 64
unsigned max_sew_of(unsigned lmul_code) { return lmul_code == MF4 ? 16 : lmul_code == MF2 ? 32 : 64; }

unsigned pick_sew(Builder& b, unsigned lmul_code, unsigned limit) {
  unsigned top = std::min(max_sew_of(lmul_code), limit);
  unsigned choices = top == 64 ? 4 : top == 32 ? 3 : top == 16 ? 2 : 1;
  return 8u << b.pick(choices);
}

// LMUL of the neighbours, at most m2 so that their destinations fit beside an m8 vd
unsigned neighbour_lmul(unsigned fp_lmul_code) { return fp_lmul_code >= 4 || fp_lmul_code < M2 ? fp_lmul_code : M2; }

unsigned wide_lmul_of(unsigned lmul_code) {
  return lmul_code == MF4 ? MF2 : lmul_code == MF2 ? M1 : lmul_code + 1;
}

void next_gap(Builder& b, unsigned alignment) {
  b.gap_next(b.chance(0.75) ? 0 : static_cast<int>(1 + (alignment + b.pick(3)) % 3));
}

// Integer widening multiply-add on the FP sources, so that both pipes walk the same banks
void integer_widening(Builder& b, RegisterPool& pool, const FpGroups& fp, uint64_t avl, unsigned alignment,
                      bool masked) {
  unsigned lmul_code = neighbour_lmul(fp.lmul_code);
  if (lmul_code < 4 && b.chance(0.3)) lmul_code = static_cast<unsigned>(b.pick(lmul_code + 1));
  unsigned count = wide_regs_of(lmul_code);
  unsigned vd = pool.take(count, parity_of(alignment, 0, count));
  if (vd == NO_REGISTER) return;
  b.set(pick_sew(b, lmul_code, 32), lmul_code, avl);
  next_gap(b, alignment);
  op(b, VWMACC, OPMVV, vd, fp.vs2, fp.vs1, masked);
}

void integer_add(Builder& b, RegisterPool& pool, const FpGroups& fp, uint64_t avl, unsigned alignment, bool masked) {
  unsigned lmul_code = neighbour_lmul(fp.lmul_code);
  unsigned count = regs_of(lmul_code);
  unsigned vd = pool.take(count, parity_of(alignment, 1, count));
  if (vd == NO_REGISTER) return;
  b.set(pick_sew(b, lmul_code, 64), lmul_code, avl);
  next_gap(b, alignment);
  b.int_op(VADD, VV, vd, fp.vs1, fp.vs2, 0, masked);
}

// A gather, a slide or an integer reduction over an FP source
void permute_work(Builder& b, RegisterPool& pool, const FpGroups& fp, uint64_t avl, unsigned alignment,
                  bool masked) {
  unsigned lmul_code = neighbour_lmul(fp.lmul_code);
  unsigned count = regs_of(lmul_code);
  unsigned kind = static_cast<unsigned>(b.pick(4));
  b.set(pick_sew(b, lmul_code, 64), lmul_code, avl);

  // Mask the gather indices to 0 to 15, so that most of them read an element
  if (kind == 0) {
    unsigned index = pool.take(count, parity_of(alignment, 2, count));
    unsigned vd = pool.take(count, parity_of(alignment, 0, count));
    if (index == NO_REGISTER || vd == NO_REGISTER) return;
    b.int_op(VAND, VI, index, fp.vs1, 15, 0, false);
    next_gap(b, alignment);
    op(b, VRGATHER, OPIVV, vd, fp.vs2, index, masked);
  } else if (kind == 1 || kind == 2) {
    unsigned vd = pool.take(count, parity_of(alignment, 1, count));
    if (vd == NO_REGISTER) return;
    next_gap(b, alignment);
    op(b, kind == 1 ? VSLIDEUP : VSLIDEDOWN, OPIVX, vd, fp.vs2, 11, masked, b.pick(avl + 2));
  } else {
    unsigned vd = pool.take(1, parity_of(alignment, 2, 1));
    if (vd == NO_REGISTER) return;
    next_gap(b, alignment);
    op(b, b.chance(0.5) ? VREDSUM : VREDMAXU, OPMVV, vd, fp.vs2, fp.vs2, masked);
  }
}

// FP reduction over a narrow source, widening, or single width over the wide result
void fp_reduction(Builder& b, RegisterPool& pool, const FpGroups& fp, uint64_t avl, unsigned alignment,
                  bool masked) {
  unsigned vd = pool.take(1, parity_of(alignment, 1, 1));
  if (vd == NO_REGISTER) return;
  unsigned kind = static_cast<unsigned>(b.pick(3));
  if (kind == 0) {
    b.set(fp.sew, fp.lmul_code, avl);
    next_gap(b, alignment);
    op(b, b.chance(0.5) ? VFREDUSUM : VFREDOSUM, OPFVV, vd, fp.vs2, fp.vs1, masked);
  } else if (kind == 1) {
    b.set(fp.sew, fp.lmul_code, avl);
    next_gap(b, alignment);
    op(b, VFWREDUSUM, OPFVV, vd, fp.vs1, vd, masked);
  } else {
    b.set(fp.sew * 2, wide_lmul_of(fp.lmul_code), avl);
    next_gap(b, alignment);
    op(b, VFREDUSUM, OPFVV, vd, fp.vd, fp.vs2, masked);
  }
}

// Store an FP source, load into a group on the same banks, and store the FP result
void memory_work(Builder& b, RegisterPool& pool, const FpGroups& fp, uint64_t avl, unsigned alignment,
                 unsigned round, bool masked) {
  unsigned lmul_code = neighbour_lmul(fp.lmul_code);
  unsigned eew = pick_sew(b, lmul_code, 64);
  uint64_t offset = static_cast<uint64_t>(round % 16) * 0x400;
  b.set(eew, lmul_code, avl);
  next_gap(b, alignment);
  b.unit_store(eew, b.chance(0.5) ? fp.vs2 : fp.vs1, STORE_BASE + offset, masked);

  unsigned count = regs_of(lmul_code);
  unsigned vd = pool.take(count, static_cast<int>(fp.vs2 % 2));
  if (vd == NO_REGISTER) return;
  next_gap(b, alignment);
  b.unit_load(eew, vd, LOAD_BASE + offset, masked);

  if (b.chance(0.5)) {
    b.set(fp.sew * 2, wide_lmul_of(fp.lmul_code), avl);
    next_gap(b, alignment);
    b.unit_store(fp.sew * 2, fp.vd, STORE_BASE + 0x4000 + offset, false);
  }
}

// FP widening multiply-adds beside and behind work of every other pipe on the same banks
void test_bank_contention(Builder& b) {
  const unsigned sews[] = {16, 16, 16, 16, 16, 32, 32, 32, 32};
  const unsigned lmuls[] = {MF4, MF2, M1, M2, M4, MF2, M1, M2, M4};
  const unsigned shapes = sizeof sews / sizeof sews[0];
  std::vector<std::pair<unsigned, size_t>> watched;

  for (unsigned round = 0; round < CONTENTION_ROUNDS; ++round) {
    FpGroups fp;
    fp.sew = sews[round % shapes];
    fp.lmul_code = lmuls[round % shapes];
    unsigned pass = round / shapes;
    unsigned alignment = pass % 8;
    uint64_t vlmax = vlmax_of(fp.sew, fp.lmul_code);
    uint64_t avl = pass % 3 == 0 ? vlmax : pass % 3 == 1 ? 1 : 1 + b.pick(vlmax);
    bool masked = (pass / 3) % 2 == 1;

    // Place vd, vs2 and vs1, one-register groups by the alignment bits
    RegisterPool pool(b);
    unsigned wide = wide_regs_of(fp.lmul_code);
    unsigned narrow = regs_of(fp.lmul_code);
    fp.vd = pool.take(wide, parity_of(alignment, 0, wide));
    fp.vs2 = pool.take(narrow, parity_of(alignment, 1, narrow));
    fp.vs1 = pool.take(narrow, parity_of(alignment, 2, narrow));
    std::printf("[tb] round %u: e%u %s, avl %llu, %s, vd v%u, vs2 v%u, vs1 v%u\n", round, fp.sew,
                lmul_name(fp.lmul_code), static_cast<unsigned long long>(avl), masked ? "masked" : "unmasked", fp.vd,
                fp.vs2, fp.vs1);

    // Start integer work first in half of the rounds, so that the FP pipe joins a busy bank walk
    bool integer_first = round % 4 < 2;
    if (integer_first) integer_widening(b, pool, fp, avl, alignment, masked);
    b.set(fp.sew, fp.lmul_code, avl);
    next_gap(b, alignment);
    watched.push_back({round, b.next_step()});
    op(b, VFWMACC, OPFVV, fp.vd, fp.vs2, fp.vs1, masked);

    // Accumulate into the same vd back to back, which chains through C
    if (round % 3 != 2) {
      next_gap(b, alignment);
      op(b, VFWMACC, OPFVV, fp.vd, fp.vs1, fp.vs2, masked != (round % 5 == 0));
    }

    // Run the other pipes beside it, in an order that turns with the round
    for (unsigned slot = 0; slot < 5; ++slot) {
      switch ((slot + round) % 5) {
        case 0:
          if (!integer_first) integer_widening(b, pool, fp, avl, alignment, masked);
          break;
        case 1:
          integer_add(b, pool, fp, avl, alignment, masked);
          break;
        case 2:
          permute_work(b, pool, fp, avl, alignment, masked);
          break;
        case 3:
          if (round % 3 != 1) fp_reduction(b, pool, fp, avl, alignment, masked);
          break;
        default:
          memory_work(b, pool, fp, avl, alignment, round, masked);
          break;
      }
    }

    // Close some rounds with the other source width on the same groups, so both widths queue in the FP pipe
    if (round % 4 == 3 && fp.lmul_code != MF4) {
      b.set(fp.sew == 16 ? 32 : 16, fp.lmul_code, avl);
      next_gap(b, alignment);
      op(b, VFWMACC, OPFVV, fp.vd, fp.vs2, fp.vs1, masked);
    }
  }

  // Every step of this program must execute
  for (Step& step : b.program.steps) step.verdict = Verdict::LEGAL;

  // Print how the first multiply-add of each round wrote under contention
  b.program.measure = [watched](const Timeline& timeline) -> std::string {
    std::map<size_t, std::vector<uint64_t>> cycles;
    for (const auto& write : timeline.writes) cycles[write.first].push_back(write.second);
    uint64_t worst_gap = 0;
    unsigned worst_round = 0;
    for (const auto& [round, step] : watched) {
      const std::vector<uint64_t>& writes = cycles[step];
      uint64_t gap = 0;
      for (size_t index = 1; index < writes.size(); ++index) gap = std::max(gap, writes[index] - writes[index - 1]);
      int64_t dispatch = cycle_of(timeline.dispatch, step);
      std::printf("[tb] round %u vfwmacc.vv: %zu writes, first %lld and last %lld cycles after dispatch, longest "
                  "gap %llu\n",
                  round, writes.size(), writes.empty() ? -1ll : static_cast<long long>(writes.front() - dispatch),
                  writes.empty() ? -1ll : static_cast<long long>(writes.back() - dispatch),
                  static_cast<unsigned long long>(gap));
      if (gap > worst_gap) {
        worst_gap = gap;
        worst_round = round;
      }
    }
    std::printf("[tb] longest gap between two writes of one multiply-add: %llu cycles (round %u)\n",
                static_cast<unsigned long long>(worst_gap), worst_round);
    return std::string();
  };
}

// One measured instruction, with its stated sustained rate or 0
struct RateTrial {
  std::string name;
  size_t step;
  uint64_t egs;
  uint64_t elements;
  double required;
  const char* source;
};

// Rates of every pipe from a quiet unit with the fixed memory, the gather's
// asserted only when asked, so that a miss there does not hide the others
void pipe_rate(Builder& b, bool check_gather) {
  b.program.fixed_memory = true;
  std::vector<RateTrial> trials;
  auto measure_next = [&](const std::string& name, uint64_t egs, uint64_t elements, double required,
                          const char* source) {
    b.settle_next();
    trials.push_back({name, b.next_step(), egs, elements, required, source});
  };

  // Two sources on the same bank sequence
  // Keady-VPU architecture, Register file
  for (unsigned sew : {8u, 16u, 32u, 64u}) {
    uint64_t vlmax = vlmax_of(sew, M8);
    b.set(sew, M8, vlmax);
    measure_next("vadd.vv v16, v0, v8 e" + std::to_string(sew) + " m8", 16, vlmax, vlmax / 16.0,
                 "one EG per cycle");
    b.int_op(VADD, VV, 16, 0, 8, 0, false);
  }

  // Single-width binary32 and binary64
  // Keady-VPU architecture, Half precision and bfloat16 (binary32 at four elements per cycle)
  // Keady-VPU microarchitecture, FP fused multiply-add (one EG per cycle)
  for (unsigned sew : {32u, 64u}) {
    uint64_t vlmax = vlmax_of(sew, M8);
    std::string suffix = " e" + std::to_string(sew) + " m8";
    b.set(sew, M8, vlmax);
    measure_next("vfadd.vv" + suffix, 16, vlmax, vlmax / 16.0, "one EG per cycle");
    op(b, VFADD, OPFVV, 24, 8, 16);
    measure_next("vfmul.vv" + suffix, 16, vlmax, vlmax / 16.0, "one EG per cycle");
    op(b, VFMUL, OPFVV, 24, 8, 16);
    measure_next("vfmacc.vv" + suffix, 16, vlmax, vlmax / 16.0, "one EG per cycle");
    op(b, VFMACC, OPFVV, 16, 8, 24);
    measure_next("vfmacc.vf" + suffix, 16, vlmax, vlmax / 16.0, "one EG per cycle");
    op(b, VFMACC, OPFVF, 16, 8, 10, false, sew == 32 ? 0xFFFFFFFF3F800000ull : 0x3FF0000000000000ull);
    measure_next("vfcvt.f.x.v" + suffix, 16, vlmax, 0, nullptr);
    op(b, VFUNARY0, OPFVV, 16, 8, CVT_F_X);
  }

  // Widening, one destination EG per cycle
  // Keady-VPU microarchitecture, FP pipe
  // Keady-VPU interface specification, Floating point (binary16)
  b.set(32, M4, 32);
  measure_next("vfwmacc.vv e32 m4", 16, 32, 2.0, "one destination EG per cycle");
  op(b, VFWMACC, OPFVV, 16, 12, 8);
  measure_next("vfwadd.vv e32 m4", 16, 32, 2.0, "one destination EG per cycle");
  op(b, VFWADD, OPFVV, 16, 12, 8);
  b.set(16, M4, 64);
  measure_next("vfwmacc.vv e16 m4", 16, 64, 4.0, "one destination EG per cycle");
  op(b, VFWMACC, OPFVV, 16, 12, 8);

  // Integer multiplies, one EG per cycle through the multiplier
  // Keady-VPU microarchitecture, Integer pipe and Arithmetic units
  for (unsigned sew : {8u, 16u, 32u}) {
    uint64_t vlmax = vlmax_of(sew, M4);
    std::string suffix = " e" + std::to_string(sew) + " m4";
    b.set(sew, M4, vlmax);
    measure_next("vwmacc.vv" + suffix, 16, vlmax, vlmax / 16.0, "one destination EG per cycle");
    op(b, VWMACC, OPMVV, 16, 8, 12);
    measure_next("vwmacc.vx" + suffix, 16, vlmax, vlmax / 16.0, "one destination EG per cycle");
    op(b, VWMACC, OPMVX, 16, 8, 11, false, 3);
    measure_next("vwmul.vv" + suffix, 16, vlmax, vlmax / 16.0, "one destination EG per cycle");
    op(b, VWMUL, OPMVV, 16, 8, 12);
    measure_next("vwadd.vv" + suffix, 16, vlmax, 0, nullptr);
    op(b, VWADD, OPMVV, 16, 8, 12);
  }
  b.set(32, M8, 64);
  measure_next("vmul.vv e32 m8", 16, 64, 4.0, "one EG per cycle");
  op(b, VMUL, OPMVV, 16, 8, 24);
  measure_next("vmacc.vv e32 m8", 16, 64, 4.0, "one EG per cycle");
  op(b, VMACC, OPMVV, 16, 8, 24);
  measure_next("vmacc.vx e32 m8", 16, 64, 4.0, "one EG per cycle");
  op(b, VMACC, OPMVX, 16, 8, 11, false, 3);

  // Permute pipe, with reversed in-range indices and an all-ones mask
  // Keady-VPU microarchitecture, Permute pipe
  measure_next("vid.v e32 m8", 16, 64, 4.0, "one destination EG per cycle");
  op(b, VMUNARY0, OPMVV, 24, 0, VID);
  b.int_op(VRSUB, VX, 24, 24, 0, 63, false);
  b.int_op(VMSEQ, VV, 1, 8, 8, 0, false);
  measure_next("viota.m e32 m8", 16, 64, 4.0, "one destination EG per cycle");
  op(b, VMUNARY0, OPMVV, 16, 1, VIOTA);
  measure_next("vrgather.vv e32 m8", 16, 64, check_gather ? 1.0 : 0.0, "one destination element per cycle");
  op(b, VRGATHER, OPIVV, 16, 8, 24);
  measure_next("vcompress.vm e32 m8", 16, 64, 1.0, "one source element per cycle");
  op(b, VCOMPRESS, OPMVV, 16, 8, 1);
  measure_next("vredsum.vs e32 m8", 1, 64, 0, nullptr);
  op(b, VREDSUM, OPMVV, 2, 8, 3);
  measure_next("vfredusum.vs e32 m8", 1, 64, 0, nullptr);
  op(b, VFREDUSUM, OPFVV, 2, 8, 3);
  measure_next("vfredosum.vs e32 m8", 1, 64, 0, nullptr);
  op(b, VFREDOSUM, OPFVV, 2, 8, 3);

  // Loads and stores against the fixed memory
  measure_next("vle32.v e32 m8", 16, 64, 0, nullptr);
  b.unit_load(32, 16, RATE_LOAD_BASE, false);
  b.settle_next();
  size_t store_step = b.next_step();
  b.unit_store(32, 8, RATE_STORE_BASE, false);
  for (Step& step : b.program.steps) step.verdict = Verdict::LEGAL;

  b.program.measure = [trials, store_step](const Timeline& timeline) -> std::string {
    std::string problem;
    for (const RateTrial& trial : trials) {
      int64_t dispatch = cycle_of(timeline.dispatch, trial.step);
      int64_t first = cycle_of(timeline.first_write, trial.step);
      int64_t last = cycle_of(timeline.last_write, trial.step);
      if (dispatch < 0 || first < 0 || last < 0) {
        problem += (problem.empty() ? "" : "; ") + trial.name + " never wrote";
        continue;
      }
      uint64_t total = static_cast<uint64_t>(last - dispatch);
      uint64_t span = static_cast<uint64_t>(last - first);
      double from_dispatch = static_cast<double>(trial.elements) / static_cast<double>(total ? total : 1);

      // Leave out the first EG's elements, which the first write carries
      uint64_t per_eg = trial.elements / trial.egs;
      double sustained =
          trial.egs > 1 ? static_cast<double>(trial.elements - per_eg) / static_cast<double>(span ? span : 1) : 0.0;
      std::printf("[tb] %s: %llu EGs, first write %lld and last write %llu cycles after dispatch, %.2f elements "
                  "per cycle from dispatch",
                  trial.name.c_str(), static_cast<unsigned long long>(trial.egs),
                  static_cast<long long>(first - dispatch), static_cast<unsigned long long>(total), from_dispatch);
      if (trial.egs > 1) std::printf(", %.2f sustained", sustained);
      if (trial.required > 0)
        std::printf(" (%s, at least %.2f)%s\n", trial.source, trial.required,
                    sustained + 1e-9 < trial.required ? " MISSED" : "");
      else
        std::printf(" (no stated figure)\n");
      if (trial.required > 0 && sustained + 1e-9 < trial.required) {
        char text[160];
        std::snprintf(text, sizeof text, "%s sustained %.2f elements per cycle, %.2f required", trial.name.c_str(),
                      sustained, trial.required);
        problem += (problem.empty() ? "" : "; ") + std::string(text);
      }
    }

    // Report the store by its last B response
    int64_t dispatch = cycle_of(timeline.dispatch, store_step);
    int64_t done = cycle_of(timeline.last_write_response, store_step);
    if (dispatch < 0 || done < 0) {
      problem += (problem.empty() ? "" : "; ") + std::string("vse32.v e32 m8 never had its B response");
    } else {
      uint64_t total = static_cast<uint64_t>(done - dispatch);
      std::printf("[tb] vse32.v e32 m8: last B response %llu cycles after dispatch, %.2f elements per cycle from "
                  "dispatch (no stated figure)\n",
                  static_cast<unsigned long long>(total), 64.0 / static_cast<double>(total ? total : 1));
    }
    return problem;
  };
}

void test_pipe_rate(Builder& b) { pipe_rate(b, false); }
void test_gather_rate(Builder& b) { pipe_rate(b, true); }

}  // namespace

void add_bank_tests(std::map<std::string, TestBuilder>& table) {
  table["bank_contention"] = test_bank_contention;
  table["pipe_rate"] = test_pipe_rate;
  table["gather_rate"] = test_gather_rate;
}

}  // namespace tb
