// Half-precision and bfloat16 programs
#include <cstdio>
#include <initializer_list>
#include <string>
#include <vector>

#include "tb_program.h"

namespace tb {

namespace {

using enc::OPFVF;
using enc::OPFVV;
using enc::OPIVI;
using enc::OPMVX;

// VFUNARY0 codes
constexpr unsigned WCVT_F_XU = 0x0a, WCVT_F_X = 0x0b, WCVT_F_F = 0x0c, WCVT_BF16 = 0x0d;
constexpr unsigned NCVT_XU_F = 0x10, NCVT_X_F = 0x11, NCVT_F_F = 0x14, NCVT_ROD = 0x15;
constexpr unsigned NCVT_RTZ_XU_F = 0x16, NCVT_RTZ_X_F = 0x17, NCVT_BF16 = 0x1d, CVT_F_X = 0x03;

// funct6 of the instructions used here
constexpr unsigned VFADD = 0x00, VFREDUSUM = 0x01, VFREDOSUM = 0x03, VFREDMAX = 0x07, VFSLIDE1UP = 0x0e;
constexpr unsigned VFSLIDE1DOWN = 0x0f, VFMV_SCALAR = 0x10, VFUNARY0 = 0x12, VFMERGE = 0x17, VFDIV = 0x20;
constexpr unsigned VFMUL = 0x24, VFMACC = 0x2c, VFWADD = 0x30, VFWADD_W = 0x34, VFWREDUSUM = 0x31;
constexpr unsigned VFWMUL = 0x38, VFWMACC = 0x3c, VSLIDE1DOWN = 0x0f, VMV_WHOLE = 0x27;

// LMUL codes
constexpr unsigned MF8 = 5, MF4 = 6, MF2 = 7, M1 = 0, M2 = 1, M4 = 2, M8 = 3;

constexpr uint64_t BOX16 = 0xFFFFFFFFFFFF0000ull;
constexpr uint64_t BOX32 = 0xFFFFFFFF00000000ull;

const std::vector<uint64_t> kBinary16ToInt8 = {0xC580, 0x5BF8, 0x5C00, 0xD800, 0xD808, 0x7E00, 0x7C01, 0xFC00,
                                               0x7C00, 0x3800, 0x3E00, 0xB800, 0x3C01, 0x0001, 0x8000, 0x57F0};
const std::vector<uint64_t> kInt8 = {0x00, 0x01, 0x7F, 0x80, 0xFF, 0xFB, 0x81, 0x40, 0xC0, 0x10, 0x55, 0xAA,
                                     0x02, 0xFE, 0x7E, 0x33, 0x64, 0x9C, 0x0F, 0xF0, 0x20, 0xE0, 0x08, 0xF8,
                                     0x03, 0xFD, 0x11, 0xEF, 0x5A, 0xA5, 0x70, 0x90};
const std::vector<uint64_t> kBinary32RoundOdd = {0x3F801000, 0x3F800000, 0x7F7FFFFF, 0x477FF000,
                                                 0x477FEFFF, 0x33000001, 0x387FC000, 0x7F800001,
                                                 0xFF800000, 0x80000001, 0x38800000, 0x3F801FFF,
                                                 0xC7800000, 0x7FC00000, 0xB3800001, 0x3F802000};
const std::vector<uint64_t> kBinary64RoundOdd = {0x3FF0000010000000ull, 0x3FF0000000000000ull, 0x47EFFFFFF0000000ull,
                                                 0x47F0000000000000ull, 0x3690000000000001ull, 0x0000000000000001ull,
                                                 0x7FF0000000000001ull, 0xFFF0000000000000ull, 0xBFF0000030000000ull,
                                                 0x380FFFFFF0000000ull, 0x7FF8000000000000ull, 0x3FF0000020000001ull,
                                                 0x36A0000000000000ull, 0xC7EFFFFFE0000001ull, 0x8000000000000000ull,
                                                 0x3FEFFFFFFFFFFFFFull};
const std::vector<uint64_t> kBinary32ToBfloat16 = {0x7FC00000, 0x7F800001, 0xFFC12345, 0x7F7FFFFF,
                                                   0xFF7FFFFF, 0x7F7F8000, 0x3F808000, 0x3F818000,
                                                   0x3F80FFFF, 0x00000001, 0x00400000, 0x007FFFFF,
                                                   0x80008000, 0x807F8000, 0x7F800000, 0xBF80C000};
const std::vector<uint64_t> kBfloat16 = {0x7F81, 0xFFC0, 0x0001, 0x8001, 0x7F80, 0xFF80, 0x3F80, 0x0000,
                                         0x8000, 0x007F, 0x0080, 0x7F7F, 0xFFFF, 0x7FBF, 0xC2F7, 0x0C01};

unsigned regs_of(unsigned lmul_code) { return lmul_code < 4 ? 1u << lmul_code : 1u; }

uint64_t vlmax_of(unsigned sew, unsigned lmul_code) {
  return lmul_code < 4 ? (256u << lmul_code) / sew : (256u >> (8 - lmul_code)) / sew;
}

void fp(Builder& b, unsigned funct6, unsigned funct3, unsigned vd, unsigned vs2, unsigned vs1, bool masked = false,
        uint64_t scalar = 0) {
  b.emit(enc::op(funct6, masked, vs2, vs1, funct3, vd), scalar);
}

void convert(Builder& b, unsigned code, unsigned vd, unsigned vs2, bool masked = false) {
  fp(b, VFUNARY0, OPFVV, vd, vs2, code, masked);
}

}  // namespace

// Fill the first elements of a group by sliding each value in from the top, and return its size
unsigned fill(Builder& b, unsigned sew, unsigned reg, const std::vector<uint64_t>& values, unsigned scratch) {
  unsigned count = static_cast<unsigned>(values.size());
  unsigned lmul_code = count * sew > 256 ? (count * sew > 512 ? M4 : M2) : M1;
  b.set(sew, lmul_code, count);
  for (unsigned index = 0; index < count; ++index) {
    bool last_parity = (count - 1 - index) % 2 == 0;
    unsigned vd = last_parity ? reg : scratch;
    unsigned vs2 = last_parity ? scratch : reg;
    b.emit(enc::op(VSLIDE1DOWN, false, vs2, 11, OPMVX, vd), values[index]);
  }
  return regs_of(lmul_code);
}

namespace {

// Repeat the filled registers over a group of count registers
void replicate(Builder& b, unsigned reg, unsigned filled, unsigned count) {
  for (unsigned offset = filled; offset < count; ++offset)
    b.emit(enc::op(VMV_WHOLE, false, reg + offset % filled, 0, OPIVI, reg + offset));
}

// Run one conversion under each of the five rounding modes
void each_mode(Builder& b, unsigned code, unsigned vd, unsigned vs2, bool masked = false) {
  for (uint8_t frm = 0; frm < 5; ++frm) {
    b.context.frm = frm;
    convert(b, code, vd, vs2, masked);
  }
  b.context.frm = 0;
}

// The six SEW 8 conversions from mf8 to m4, then -5.5 to int8 by round toward zero
void test_half_byte_convert(Builder& b) {
  replicate(b, 16, fill(b, 16, 16, kBinary16ToInt8, 30), 8);
  replicate(b, 4, fill(b, 8, 4, kInt8, 30), 4);

  for (unsigned lmul_code : {MF8, MF4, MF2, M1, M2, M4}) {
    b.set(8, lmul_code, vlmax_of(8, lmul_code));
    each_mode(b, NCVT_X_F, 8, 16);
    each_mode(b, NCVT_XU_F, 8, 16);
    convert(b, NCVT_RTZ_X_F, 8, 16);
    convert(b, NCVT_RTZ_XU_F, 12, 16);
    convert(b, WCVT_F_X, 24, 4);
    convert(b, WCVT_F_XU, 24, 4);

    // Masked, and short of VLMAX
    b.set(8, lmul_code, 1 + b.pick(vlmax_of(8, lmul_code)));
    convert(b, NCVT_RTZ_X_F, 8, 16, true);
    convert(b, NCVT_X_F, 8, 16, true);
    convert(b, WCVT_F_X, 24, 4, true);
    convert(b, WCVT_F_XU, 24, 4, true);
  }

  // Convert -5.5 to int8 by round toward zero at e8 mf2
  fill(b, 16, 2, {0xC580}, 30);
  b.set(8, MF2, 1);
  convert(b, NCVT_RTZ_X_F, 1, 2);
  b.set(8, MF2, 8);
  convert(b, NCVT_RTZ_X_F, 1, 16);
}

// Round to odd at SEW 16 and 32, 0x3F801000 giving 0x3C01 with NX first
void test_half_round_odd(Builder& b) {
  fill(b, 32, 2, {0x3F801000}, 30);
  b.set(16, MF2, 1);
  convert(b, NCVT_ROD, 1, 2);

  replicate(b, 16, fill(b, 32, 16, kBinary32RoundOdd, 28), 8);
  for (unsigned lmul_code : {MF4, MF2, M1, M4}) {
    b.set(16, lmul_code, vlmax_of(16, lmul_code));
    each_mode(b, NCVT_ROD, 8, 16);
    convert(b, NCVT_F_F, 8, 16);
  }

  replicate(b, 16, fill(b, 64, 16, kBinary64RoundOdd, 28), 8);
  for (unsigned lmul_code : {MF2, M1, M4}) {
    b.set(32, lmul_code, vlmax_of(32, lmul_code));
    each_mode(b, NCVT_ROD, 8, 16);
    convert(b, NCVT_ROD, 12, 16, true);
  }
}

// Scalars at SEW 16 that are not NaN-boxed give 0x7e00, and vfmv.f.s boxes its result
void test_half_nanbox(Builder& b) {
  fill(b, 16, 8, {0x3C00, 0x4000, 0xBC00, 0x7C00, 0x0001, 0x7E00, 0x7C01, 0x8000}, 30);
  fill(b, 32, 16, {0x3F800000, 0x40000000, 0xBF800000, 0x7F800000, 0x00000001, 0x7FC00000, 0x7F800001, 0}, 30);
  const uint64_t scalars[] = {0x0000000000003C00ull, BOX16 | 0x3C00, BOX32 | 0x3C00, 0x7FFFFFFFFFFF3C00ull,
                              0xFFFFFFFFFFFE3C00ull, BOX16 | 0x7C01};
  for (uint64_t scalar : scalars) {
    b.set(16, M1, 8);
    fp(b, VFWADD_W, OPFVF, 4, 16, 10, false, scalar);
    fp(b, VFMERGE, OPFVF, 6, 8, 10, true, scalar);
    fp(b, VFADD, OPFVF, 7, 8, 10, false, scalar);
    fp(b, VFMERGE, OPFVF, 10, 0, 10, false, scalar);
    fp(b, VFMV_SCALAR, OPFVF, 11, 0, 10, false, scalar);
    fp(b, VFSLIDE1UP, OPFVF, 12, 8, 10, false, scalar);
    fp(b, VFSLIDE1DOWN, OPFVF, 13, 8, 10, false, scalar);
    fp(b, VFWADD, OPFVF, 14, 8, 10, false, scalar);
    fp(b, VFWMACC, OPFVF, 20, 8, 10, false, scalar);
    fp(b, VFMV_SCALAR, OPFVV, 2, 6, 0);
    fp(b, VFMV_SCALAR, OPFVV, 2, 11, 0);
  }

  // Read element 0 back at every FP width, and at vl 0
  for (unsigned sew : {16u, 32u, 64u}) {
    b.set(sew, M1, 4);
    fp(b, VFMV_SCALAR, OPFVV, 2, 8, 0);
    fp(b, VFMV_SCALAR, OPFVV, 2, 16, 0);
  }
  b.set(16, M1, 0);
  fp(b, VFMV_SCALAR, OPFVV, 2, 8, 0);
}

// Binary16, binary32 and binary64 work in flight together, a reduction behind a
// vfmacc of another width, and a trap with binary16 work in flight
void test_half_mixed(Builder& b) {
  replicate(b, 8, fill(b, 16, 8, {0x3C00, 0x4000, 0x3555, 0xC200, 0x0400, 0x7BFF, 0x3800, 0x8001}, 30), 8);

  // Chain SEW 16, 32 and 64 back to back
  for (unsigned round = 0; round < 3; ++round) {
    b.set(16, M2, 32);
    fp(b, VFADD, OPFVV, 16, 8, 10);
    b.set(32, M2, 16);
    fp(b, VFMUL, OPFVV, 18, 16, 12);
    b.set(64, M2, 8);
    fp(b, VFMACC, OPFVV, 20, 18, 16);
    b.set(16, M1, 16);
    fp(b, VFWMUL, OPFVV, 22, 20, 16);
    b.set(32, M1, 8);
    convert(b, NCVT_F_F, 24, 22);
    fp(b, VFMACC, OPFVF, 26, 22, 10, false, BOX32 | 0x3F800000);
    b.set(16, M1, 16);
    fp(b, VFMACC, OPFVF, 24, 16, 10, false, BOX16 | 0x3C00);
    convert(b, WCVT_F_F, 28, 24);
  }

  // A reduction at SEW 16 behind a running vfmacc at SEW 32
  for (unsigned round = 0; round < 2; ++round) {
    b.set(32, M8, 64);
    fp(b, VFMACC, OPFVV, 16, 8, 24);
    b.set(16, M1, 16);
    fp(b, VFREDUSUM, OPFVV, 1, 2, 3);
    fp(b, VFREDOSUM, OPFVV, 4, 16, 5);
    b.set(16, M8, 128);
    fp(b, VFREDMAX, OPFVV, 6, 16, 7);
    b.set(16, M4, 64);
    fp(b, VFWREDUSUM, OPFVV, 5, 16, 7);
  }

  // A misaligned load completes while binary16 work runs and feeds a vfadd.
  // A second one crosses 2^40 at element 16 and takes an access fault on its
  // upper part, so the core kills what follows.
  b.set(16, M8, 128);
  fp(b, VFMACC, OPFVV, 16, 8, 24);
  b.set(16, M2, 32);
  fp(b, VFDIV, OPFVV, 4, 6, 2);
  b.unit_load(16, 12, PLAIN_BASE + 0x10001, false);
  fp(b, VFADD, OPFVV, 14, 12, 18);
  b.unit_load(16, 20, (1ull << 40) - 0x21, false);
  fp(b, VFADD, OPFVV, 14, 16, 18);
  convert(b, WCVT_F_F, 24, 16);
  b.set(16, M8, 128);
  fp(b, VFMUL, OPFVV, 16, 8, 24);

  // An FP instruction at SEW 8 traps behind binary16 work
  b.set(16, M4, 64);
  fp(b, VFMACC, OPFVV, 16, 8, 12);
  b.set(8, M1, 32);
  fp(b, VFADD, OPFVV, 4, 6, 2);
  b.set(16, M4, 64);
  fp(b, VFWMACC, OPFVV, 24, 8, 12);
  b.context.frm = 7;
  fp(b, VFADD, OPFVV, 4, 8, 12);
  b.context.frm = 0;
  fp(b, VFADD, OPFVV, 4, 8, 12);
}

struct RateTrial {
  const char* name;
  size_t step;
  uint64_t egs;
  uint64_t elements;
};

// Rates of single-width, widening and conversion work at SEW 16 from a quiet unit
void test_half_rate(Builder& b) {
  b.program.fixed_memory = true;
  std::vector<RateTrial> trials;
  auto measure_next = [&](const char* name, uint64_t egs, uint64_t elements) {
    b.settle_next();
    trials.push_back({name, b.next_step(), egs, elements});
  };

  b.set(16, M8, 128);
  measure_next("vfmacc.vv e16 m8", 16, 128);
  fp(b, VFMACC, OPFVV, 16, 8, 24);
  measure_next("vfadd.vv e16 m8", 16, 128);
  fp(b, VFADD, OPFVV, 24, 8, 16);
  measure_next("vfcvt.f.x.v e16 m8", 16, 128);
  convert(b, CVT_F_X, 16, 8);
  b.set(16, M4, 64);
  measure_next("vfwmacc.vv e16 m4", 16, 64);
  fp(b, VFWMACC, OPFVV, 16, 12, 8);
  measure_next("vfwcvt.f.f.v e16 m4", 16, 64);
  convert(b, WCVT_F_F, 24, 8);
  measure_next("vfncvt.f.f.w e16 m4", 8, 64);
  convert(b, NCVT_F_F, 8, 16);

  // Single width and conversions write an EG every two cycles, widening one every cycle
  b.program.measure = [trials](const Timeline& timeline) -> std::string {
    std::string problem;
    for (const RateTrial& trial : trials) {
      int64_t dispatch = cycle_of(timeline.dispatch, trial.step);
      int64_t first = cycle_of(timeline.first_write, trial.step);
      int64_t last = cycle_of(timeline.last_write, trial.step);
      if (dispatch < 0 || first < 0 || last < 0) return std::string(trial.name) + " never wrote";
      uint64_t total = static_cast<uint64_t>(last - dispatch);
      uint64_t span = static_cast<uint64_t>(last - first);
      uint64_t per_eg = trial.elements / trial.egs;
      double sustained = static_cast<double>(trial.elements - per_eg) / static_cast<double>(span ? span : 1);
      std::printf("[tb] %s: %llu EGs, first write %lld and last write %llu cycles after dispatch, %.2f elements per "
                  "cycle from dispatch, %.2f sustained\n",
                  trial.name, static_cast<unsigned long long>(trial.egs), static_cast<long long>(first - dispatch),
                  static_cast<unsigned long long>(total),
                  static_cast<double>(trial.elements) / static_cast<double>(total ? total : 1), sustained);
      if (sustained < 4.0 && problem.empty())
        problem = std::string(trial.name) + " sustained " + std::to_string(sustained) + " elements per cycle";
    }
    return problem;
  };
}

// The bfloat16 conversions on NaNs, overflow, subnormals and ties under each rounding mode
void test_half_bfloat(Builder& b) {
  replicate(b, 16, fill(b, 32, 16, kBinary32ToBfloat16, 28), 8);
  replicate(b, 4, fill(b, 16, 4, kBfloat16, 30), 4);

  for (unsigned lmul_code : {MF4, MF2, M1, M4}) {
    b.set(16, lmul_code, vlmax_of(16, lmul_code));
    each_mode(b, NCVT_BF16, 8, 16);
    each_mode(b, WCVT_BF16, 24, 4);
    b.set(16, lmul_code, 1 + b.pick(vlmax_of(16, lmul_code)));
    convert(b, NCVT_BF16, 8, 16, true);
    convert(b, WCVT_BF16, 24, 4, true);
  }

  // A reserved rounding mode traps, and both are illegal at other SEWs
  b.set(16, M1, 16);
  b.context.frm = 5;
  convert(b, NCVT_BF16, 8, 16);
  b.context.frm = 0;
  b.set(32, M1, 8);
  convert(b, NCVT_BF16, 8, 16);
  convert(b, WCVT_BF16, 24, 4);
  b.set(8, M1, 32);
  convert(b, WCVT_BF16, 24, 4);
  b.set(16, M8, 128);
  convert(b, WCVT_BF16, 24, 4);
  convert(b, NCVT_BF16, 8, 16);
  b.set(16, M4, 64);
  convert(b, NCVT_BF16, 8, 16);
}

}  // namespace

void add_half_tests(std::map<std::string, TestBuilder>& table) {
  table["half_byte_convert"] = test_half_byte_convert;
  table["half_round_odd"] = test_half_round_odd;
  table["half_nanbox"] = test_half_nanbox;
  table["half_mixed"] = test_half_mixed;
  table["half_rate"] = test_half_rate;
  table["half_bfloat"] = test_half_bfloat;
}

}  // namespace tb
