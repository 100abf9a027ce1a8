// Test plan cover points
#include "tb_cover.h"

#include <cstdio>
#include <cstring>
#include <map>
#include <set>
#include <string>
#include <unordered_map>
#include <utility>

#include "tb_env.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace tb {
namespace {

const char* const cover_names[COVER_COUNT] = {
    "segment_nf8_straddle_fault",
    "segment_restart",
    "ff_trim",
    "ff_fault_first",
    "stride_x0",
    "stride_zero_register",
    "stride_negative",
    "index64_sew8",
    "index_store_duplicate",
    "ordered_index_segment",
    "segment_field_fault_unit",
    "segment_field_fault_strided",
    "segment_field_fault_indexed",
    "index_empty_body",
    "fp_vstart",
    "fp_widen_convert_e16",
    "fp_narrow_convert_e16",
    "fp_reserved_frm",
    "fp_scalar_not_boxed",
    "fp_flag_nv",
    "fp_flag_dz",
    "fp_flag_of",
    "fp_flag_uf",
    "fp_flag_nx",
    "fp_reduction_vl0",
    "fp_reduction_vstart",
    "fp_behind_reduction",
    "reduction_behind_fp",
    "fp16_subnormal",
    "fp16_overflow",
    "fp16_nan",
    "fp16_scalar_not_boxed",
    "fp_e8_vfwcvt_f_x",
    "fp_e8_vfwcvt_f_xu",
    "fp_e8_vfncvt_x_f",
    "fp_e8_vfncvt_xu_f",
    "fp_e8_vfncvt_rtz_x_f",
    "fp_e8_vfncvt_rtz_xu_f",
    "fp_bf16_widen",
    "fp_bf16_narrow",
    "reset_in_traffic",
    "dispatch_after_reset",
    "vxrm_rnu",
    "vxrm_rne",
    "vxrm_rdn",
    "vxrm_rod",
    "vxsat_set",
    "vsmul_saturate",
    "divide_by_zero",
    "divide_overflow",
    "widen_lmul4",
    "narrow_vd_vs2",
    "scalar_vl0",
    "gather_past_vlmax",
    "slideup_past_vl",
    "compress_zero_mask",
    "overwrite_gather_source",
    "overwrite_slide_source",
    "overwrite_reduction_source",
    "widen_lmul8_illegal",
    "vandn_e8",
    "vandn_e16",
    "vandn_e32",
    "vandn_e64",
    "vbrev_e8",
    "vbrev_e16",
    "vbrev_e32",
    "vbrev_e64",
    "vbrev8_e8",
    "vbrev8_e16",
    "vbrev8_e32",
    "vbrev8_e64",
    "vrev8_e8",
    "vrev8_e16",
    "vrev8_e32",
    "vrev8_e64",
    "vclz_e8",
    "vclz_e16",
    "vclz_e32",
    "vclz_e64",
    "vctz_e8",
    "vctz_e16",
    "vctz_e32",
    "vctz_e64",
    "vcpop_e8",
    "vcpop_e16",
    "vcpop_e32",
    "vcpop_e64",
    "vrol_e8",
    "vrol_e16",
    "vrol_e32",
    "vrol_e64",
    "vror_e8",
    "vror_e16",
    "vror_e32",
    "vror_e64",
    "vwsll_e8",
    "vwsll_e16",
    "vwsll_e32",
    "rotate_at_sew",
    "rotate_above_sew",
    "vror_vi_high",
    "vwsll_past_sew",
    "vclz_zero",
    "vctz_zero",
    "vcpop_zero",
    "vaesef_vv",
    "vaesef_vs",
    "vaesem_vv",
    "vaesem_vs",
    "vaesdf_vv",
    "vaesdf_vs",
    "vaesdm_vv",
    "vaesdm_vs",
    "vaesz_vs",
    "vaeskf1_vi",
    "vaeskf2_vi",
    "vaeskf1_round_in_range",
    "vaeskf1_round_out_of_range",
    "vaeskf2_round_in_range",
    "vaeskf2_round_out_of_range",
    "path_direct_rounding",
    "path_direct_multiplier",
    "path_direct_divider",
    "path_direct_aes",
    "path_rounding_direct",
    "path_rounding_multiplier",
    "path_rounding_divider",
    "path_rounding_aes",
    "path_multiplier_direct",
    "path_multiplier_rounding",
    "path_multiplier_divider",
    "path_multiplier_aes",
    "path_divider_direct",
    "path_divider_rounding",
    "path_divider_multiplier",
    "path_divider_aes",
    "path_aes_direct",
    "path_aes_rounding",
    "path_aes_multiplier",
    "path_aes_divider",
    "misal_chunk_1",
    "misal_chunk_2",
    "misal_chunk_4",
    "misal_chunk_8",
    "misal_line_straddle",
    "misal_page_straddle",
    "misal_fault_first_page_load",
    "misal_fault_first_page_store",
    "misal_fault_second_page_load",
    "misal_fault_second_page_store",
    "prefetch_distance_1",
    "prefetch_distance_2",
    "prefetch_distance_3",
    "prefetch_distance_4",
    "prefetch_negative_stride",
    "prefetch_filtered",
    "prefetch_error",
    "prefetch_flush_csr",
    "prefetch_flush_sfence",
    "prefetch_demand_not_slot15",
    "prefetch_waits_slot15",
    "prefetch_queue_full",
    "prefetch_drop_miss",
    "prefetch_drop_permission",
    "prefetch_drop_region",
    "prefetch_drop_canonical",
    "prefetch_catch_up",
};

constexpr unsigned OPIVV = 0, OPFVV = 1, OPMVV = 2, OPIVI = 3, OPIVX = 4, OPFVF = 5, OPMVX = 6;
constexpr uint8_t CAUSE_ILLEGAL = 2;

unsigned field(uint32_t insn, unsigned low, unsigned bits) {
  return insn >> low & ((1u << bits) - 1);
}

std::bitset<COVER_COUNT> bit(CoverPoint point) {
  return std::bitset<COVER_COUNT>().set(point);
}

// Registers of a group of the given size, as a mask
uint32_t group(unsigned reg, unsigned size) {
  uint32_t mask = 0;
  for (unsigned index = 0; index < size && reg + index < 32; ++index) mask |= 1u << (reg + index);
  return mask;
}

// Bytes of an element of a memory width code
unsigned width_bytes(unsigned width) {
  return width == 0 ? 1 : 1u << (width - 4);
}

// True when some expected register write enables a byte
bool changing(const kdy::Outcome& outcome) {
  for (const kdy::EgWrite& write : outcome.writes)
    if (write.be) return true;
  return false;
}

bool is_fp_reduction(unsigned funct6) {
  return funct6 == 0x01 || funct6 == 0x03 || funct6 == 0x05 || funct6 == 0x07 || funct6 == 0x31 || funct6 == 0x33;
}

// An FP instruction that computes binary16 results, as opposed to moving
// bits, comparing or writing another format
bool half_result(unsigned funct3, unsigned funct6, unsigned vs1, unsigned sew_bytes) {
  if (funct3 != OPFVV && funct3 != OPFVF) return false;
  if (sew_bytes == 1) return funct3 == OPFVV && funct6 == 0x12 && (vs1 == 0x0A || vs1 == 0x0B);
  if (sew_bytes != 2) return false;
  switch (funct6) {
    case 0x00: case 0x02: case 0x04: case 0x06: case 0x20: case 0x21: case 0x24: case 0x27:
      return true;
    case 0x01: case 0x03: case 0x05: case 0x07:
      return funct3 == OPFVV;
    case 0x12:
      return funct3 == OPFVV && (vs1 == 0x02 || vs1 == 0x03 || (vs1 >= 0x12 && vs1 <= 0x15));
    case 0x13:
      return funct3 == OPFVV && (vs1 == 0x00 || vs1 == 0x04 || vs1 == 0x05);
    default:
      return funct6 >= 0x28 && funct6 <= 0x2F;
  }
}

// Bit-manipulation operation in the order of its cover points, or -1
int bitmanip_operation(unsigned funct3, unsigned funct6, unsigned vs1) {
  bool vector_scalar = funct3 == OPIVV || funct3 == OPIVX;
  if (funct6 == 0x01 && vector_scalar) return 0;
  if (funct6 == 0x12 && funct3 == OPMVV) {
    switch (vs1) {
      case 0x0A: return 1;
      case 0x08: return 2;
      case 0x09: return 3;
      case 0x0C: return 4;
      case 0x0D: return 5;
      case 0x0E: return 6;
      default: return -1;
    }
  }
  if (funct6 == 0x15 && vector_scalar) return 7;
  if ((funct6 == 0x14 && (vector_scalar || funct3 == OPIVI)) || (funct6 == 0x15 && funct3 == OPIVI)) return 8;
  if (funct6 == 0x35 && (vector_scalar || funct3 == OPIVI)) return 9;
  return -1;
}

constexpr unsigned OPCODE_VECTOR = 0x57, OPCODE_VECTOR_CRYPTO = 0x77;
constexpr unsigned AES_VV = 0x28, AES_VS = 0x29, AES_KF1 = 0x22, AES_KF2 = 0x2A;

// AES form in the order of its cover points, or -1
int aes_form(unsigned funct6, unsigned vs1) {
  if (funct6 == AES_VV && vs1 <= 3) return 2 * (3 - static_cast<int>(vs1));
  if (funct6 == AES_VS && vs1 <= 3) return 2 * (3 - static_cast<int>(vs1)) + 1;
  if (funct6 == AES_VS && vs1 == 7) return 8;
  if (funct6 == AES_KF1) return 9;
  if (funct6 == AES_KF2) return 10;
  return -1;
}

// The path that a legal instruction takes through the integer pipe, or NONE
// for one that runs in another pipe
IntegerPath integer_path(uint32_t insn) {
  unsigned opcode = field(insn, 0, 7);
  unsigned funct3 = field(insn, 12, 3);
  unsigned funct6 = field(insn, 26, 6);
  if (opcode == OPCODE_VECTOR_CRYPTO) return IntegerPath::AES;
  if (opcode != OPCODE_VECTOR) return IntegerPath::NONE;

  if (funct3 == OPIVV || funct3 == OPIVX || funct3 == OPIVI) {
    if (funct6 >= 0x20 && funct6 <= 0x23) return IntegerPath::ROUNDING;
    if (funct6 == 0x2A || funct6 == 0x2B || (funct6 >= 0x2C && funct6 <= 0x2F)) return IntegerPath::ROUNDING;
    if (funct6 == 0x27) return funct3 == OPIVI ? IntegerPath::NONE : IntegerPath::MULTIPLIER;
    if (funct6 == 0x0C || funct6 == 0x0E || funct6 == 0x0F) return IntegerPath::NONE;
    if (funct3 == OPIVV && (funct6 == 0x30 || funct6 == 0x31)) return IntegerPath::NONE;
    return IntegerPath::DIRECT;
  }
  if (funct3 == OPMVV || funct3 == OPMVX) {
    if (funct6 >= 0x08 && funct6 <= 0x0B) return IntegerPath::ROUNDING;
    if (funct6 >= 0x20 && funct6 <= 0x23) return IntegerPath::DIVIDER;
    if (funct6 >= 0x24) return funct6 >= 0x30 && funct6 <= 0x37 ? IntegerPath::DIRECT : IntegerPath::MULTIPLIER;
    if (funct6 == 0x12) return IntegerPath::DIRECT;
  }
  return IntegerPath::NONE;
}

// Cover point of a change from one path to another
CoverPoint path_change(IntegerPath from, IntegerPath to) {
  int first = static_cast<int>(from), second = static_cast<int>(to);
  return static_cast<CoverPoint>(COVER_PATH_DIRECT_ROUNDING + 4 * first + (second > first ? second - 1 : second));
}

constexpr uint64_t PAGE_BYTES = 4096;

// Chunk size of a misaligned read, as a cover point
CoverPoint chunk_point(unsigned size_bytes) {
  return size_bytes == 1 ? COVER_MISAL_CHUNK_1
         : size_bytes == 2 ? COVER_MISAL_CHUNK_2
         : size_bytes == 4 ? COVER_MISAL_CHUNK_4
                           : COVER_MISAL_CHUNK_8;
}

}  // namespace

Cover* Cover::current_ = nullptr;

Cover::Cover() {
#if VM_COVERAGE
  for (unsigned point = 0; point < COVER_COUNT; ++point)
    VL_COVER_INSERT(Verilated::threadContextp()->coveragep(), "tb", &counts_[point], "page", "v_user/tb_cover",
                    "comment", cover_names[point]);
#endif
  current_ = this;
}

Cover::~Cover() {
  if (current_ == this) current_ = nullptr;
}

// A narrow read counts when it carries parts of two fields, or only part of one
void Cover::read_transfer(const std::vector<ByteExpect>& transfer, unsigned size_bytes, unsigned field_bytes) {
  if (transfer.empty() || size_bytes > 8 || (size_bytes & (size_bytes - 1)) != 0) return;
  std::set<std::pair<uint64_t, unsigned>> fields;
  for (const ByteExpect& expect : transfer) fields.insert({expect.element, expect.field});
  bool serials_differ = false;
  for (const ByteExpect& expect : transfer) serials_differ = serials_differ || expect.serial != transfer.front().serial;
  if (serials_differ) return;
  if (fields.size() > 1 || size_bytes < field_bytes) ++counts_[chunk_point(size_bytes)];
}

const char* Cover::name(CoverPoint point) {
  return cover_names[point];
}

void Cover::before(const kdy::Model& model) {
  state_.vl = model.vl();
  state_.vtype = model.vtype();
  state_.vstart = model.vstart();
  state_.vxrm = model.vxrm();
  std::memcpy(state_.vrf, model.vreg(0), sizeof(state_.vrf));
}

void Cover::dispatch(const kdy::Dispatch& dispatch, const kdy::Model& model, const kdy::Outcome& outcome) {
  if (outcome.flushed) return;
  Profile profile = classify(dispatch, model, outcome);

  // Compare with the instructions still waiting for their response
  uint32_t insn = dispatch.insn;
  unsigned funct3 = field(insn, 12, 3);
  bool vector_op = field(insn, 0, 7) == 0x57 && funct3 != 7;
  bool integer = vector_op && funct3 != OPFVV && funct3 != OPFVF;
  bool done = outcome.rsp.kind != kdy::RSP_TRAP;
  unsigned lmul_code = state_.vtype & 7;
  uint32_t written = group(field(insn, 7, 5), lmul_code < 4 ? 1u << lmul_code : 1);
  for (const Profile& older : outstanding_) {
    if (integer && done && (written & older.gather_sources)) profile.points |= bit(COVER_OVERWRITE_GATHER_SOURCE);
    if (integer && done && (written & older.slide_sources)) profile.points |= bit(COVER_OVERWRITE_SLIDE_SOURCE);
    if (integer && done && (written & older.reduction_sources))
      profile.points |= bit(COVER_OVERWRITE_REDUCTION_SOURCE);
    if (done && profile.fp_operation && older.fp_reduction) profile.points |= bit(COVER_FP_BEHIND_REDUCTION);
    if (done && profile.fp_reduction && older.fp_operation) profile.points |= bit(COVER_REDUCTION_BEHIND_FP);
  }

  // Follow the integer pipe's result path over the instructions that reach it
  IntegerPath path = integer_path(insn);
  bool body = state_.vstart < state_.vl;
  if (path != IntegerPath::NONE && done && body) {
    if (last_path_ != IntegerPath::NONE && last_path_ != path) profile.points |= bit(path_change(last_path_, path));
    last_path_ = path;
  }
  outstanding_.push_back(profile);
}

void Cover::response(bool matched) {
  if (outstanding_.empty()) return;
  std::bitset<COVER_COUNT> points = outstanding_.front().points;
  outstanding_.pop_front();
  if (!matched) return;
  for (unsigned point = 0; point < COVER_COUNT; ++point)
    if (points.test(point)) ++counts_[point];
}

void Cover::report() const {
  unsigned hit = 0;
  std::string names;
  for (unsigned point = 0; point < COVER_COUNT; ++point) {
    if (!counts_[point]) continue;
    ++hit;
    names += std::string(" ") + cover_names[point];
  }
  std::printf("[tb] %u of %u test plan cover points hit:%s\n", hit, static_cast<unsigned>(COVER_COUNT), names.c_str());
}

// Mask bit of an element in v0 before the instruction, or true when unmasked
bool Cover::active(uint32_t insn, uint64_t index) const {
  if (field(insn, 25, 1)) return true;
  return index < 256 && (state_.vrf[index / 8] >> (index % 8) & 1);
}

// Element of a register group before the instruction, little-endian
uint64_t Cover::element(unsigned reg, uint64_t index, unsigned bytes) const {
  uint64_t value = 0;
  uint64_t offset = reg * 32ull + index * bytes;
  for (unsigned byte = 0; byte < bytes && offset + byte < sizeof(state_.vrf); ++byte)
    value |= static_cast<uint64_t>(state_.vrf[offset + byte]) << (8 * byte);
  return value;
}

Cover::Profile Cover::classify(const kdy::Dispatch& dispatch, const kdy::Model& model,
                               const kdy::Outcome& outcome) const {
  Profile profile;
  uint32_t insn = dispatch.insn;
  const kdy::Response& rsp = outcome.rsp;
  unsigned opcode = field(insn, 0, 7);
  unsigned funct3 = field(insn, 12, 3);
  unsigned funct6 = field(insn, 26, 6);
  unsigned vd = field(insn, 7, 5);
  unsigned vs1 = field(insn, 15, 5);
  unsigned vs2 = field(insn, 20, 5);
  bool done = rsp.kind != kdy::RSP_TRAP;
  bool illegal = rsp.kind == kdy::RSP_TRAP && rsp.cause == CAUSE_ILLEGAL;
  bool fault = rsp.kind == kdy::RSP_TRAP && rsp.cause != CAUSE_ILLEGAL;
  auto set = [&profile](CoverPoint point) { profile.points |= bit(point); };

  // Vector type before the instruction
  unsigned sew_bytes = 1u << (state_.vtype >> 3 & 3);
  unsigned lmul_code = state_.vtype & 7;
  unsigned group_size = lmul_code < 4 ? 1u << lmul_code : 1;
  uint64_t vlmax = lmul_code < 4 ? (32u / sew_bytes) << lmul_code : (32u / sew_bytes) >> (8 - lmul_code);
  uint64_t vl = state_.vl;
  uint64_t vstart = state_.vstart;

  // Memory accesses
  bool load = opcode == 0x07;
  bool store = opcode == 0x27;
  unsigned width = funct3;
  if ((load || store) && (width == 0 || width >= 5)) {
    unsigned mop = field(insn, 26, 2);
    unsigned nf = field(insn, 29, 3) + 1;
    unsigned lumop = vs2;
    bool indexed = mop & 1;
    bool whole = mop == 0 && lumop == 0x08;
    bool segment = nf > 1 && !whole;
    bool fault_first = load && mop == 0 && lumop == 0x10;
    bool page_fault = fault && (rsp.cause == 13 || rsp.cause == 15);
    unsigned field_bytes = indexed ? sew_bytes : width_bytes(width);

    if (mop == 0 && nf == 8 && (lumop == 0 || lumop == 0x10) && page_fault &&
        rsp.tval > dispatch.rs1 + rsp.vstart * 8ull * field_bytes)
      set(COVER_SEGMENT_NF8_STRADDLE_FAULT);
    if (segment && vstart > 0 && done) set(COVER_SEGMENT_RESTART);
    if (fault_first && done && model.vl() < vl && model.vl() > 0) set(COVER_FF_TRIM);
    if (fault_first && fault && rsp.vstart == 0) set(COVER_FF_FAULT_FIRST);

    bool accessed = done && !outcome.accesses.empty();
    if (mop == 2 && vs2 == 0 && accessed) set(COVER_STRIDE_X0);
    if (mop == 2 && vs2 != 0 && dispatch.rs2 == 0 && accessed) set(COVER_STRIDE_ZERO_REGISTER);
    if (mop == 2 && static_cast<int64_t>(dispatch.rs2) < 0 && accessed) set(COVER_STRIDE_NEGATIVE);
    if (indexed && width == 7 && sew_bytes == 1 && done) set(COVER_INDEX64_SEW8);
    if (mop == 3 && nf > 1 && accessed) set(COVER_ORDERED_INDEX_SEGMENT);
    if (indexed && done && (vl == 0 || vstart >= vl)) set(COVER_INDEX_EMPTY_BODY);

    // Two elements of one unordered indexed store on the same byte
    if (store && mop == 1 && accessed) {
      std::unordered_map<uint64_t, uint64_t> element_of;
      for (const kdy::MemAccess& access : outcome.accesses) {
        auto entry = element_of.emplace(access.pa, access.element);
        if (!entry.second && entry.first->second != access.element) set(COVER_INDEX_STORE_DUPLICATE);
      }
    }

    // Fields whose bytes cross a line or a page
    if (accessed) {
      for (const FieldSpan& span : field_spans(outcome.accesses)) {
        if (span.low->pa / 64 != span.high->pa / 64) set(COVER_MISAL_LINE_STRADDLE);
        if (span.low->va / PAGE_BYTES != span.high->va / PAGE_BYTES) set(COVER_MISAL_PAGE_STRADDLE);
      }
    }

    // A fault on the first or the second page of a straddling element or segment
    bool translation_fault = fault && (rsp.cause == 5 || rsp.cause == 7 || page_fault);
    if (translation_fault && !whole && lumop != 0x0B) {
      uint64_t address = dispatch.rs1;
      if (mop == 0) address += rsp.vstart * nf * field_bytes;
      if (mop == 2) address += rsp.vstart * dispatch.rs2;
      if (indexed) address += element(vs2, rsp.vstart, width_bytes(width));
      uint64_t last = address + nf * field_bytes - 1;
      uint64_t boundary = (address / PAGE_BYTES + 1) * PAGE_BYTES;
      if (address / PAGE_BYTES != last / PAGE_BYTES) {
        if (rsp.tval == address)
          set(store ? COVER_MISAL_FAULT_FIRST_PAGE_STORE : COVER_MISAL_FAULT_FIRST_PAGE_LOAD);
        if (rsp.tval == boundary)
          set(store ? COVER_MISAL_FAULT_SECOND_PAGE_STORE : COVER_MISAL_FAULT_SECOND_PAGE_LOAD);
      }
    }

    // A fault on a later field of the segment at vstart
    if (segment && fault) {
      uint64_t base = dispatch.rs1;
      if (mop == 0) base += rsp.vstart * nf * field_bytes;
      if (mop == 2) base += rsp.vstart * dispatch.rs2;
      if (indexed) base += element(vs2, rsp.vstart, width_bytes(width));
      if (rsp.tval > base && rsp.tval < base + nf * field_bytes)
        set(mop == 0 ? COVER_SEGMENT_FIELD_FAULT_UNIT : mop == 2 ? COVER_SEGMENT_FIELD_FAULT_STRIDED
                                                                 : COVER_SEGMENT_FIELD_FAULT_INDEXED);
    }
    return profile;
  }

  // AES forms and round numbers that reached the datapath
  if (opcode == OPCODE_VECTOR_CRYPTO) {
    int form = aes_form(funct6, vs1);
    if (form < 0 || !done || vstart >= vl) return profile;
    set(static_cast<CoverPoint>(COVER_VAESEF_VV + form));
    unsigned round = vs1 & 15;
    if (funct6 == AES_KF1)
      set(round >= 1 && round <= 10 ? COVER_VAESKF1_ROUND_IN_RANGE : COVER_VAESKF1_ROUND_OUT_OF_RANGE);
    if (funct6 == AES_KF2)
      set(round >= 2 && round <= 14 ? COVER_VAESKF2_ROUND_IN_RANGE : COVER_VAESKF2_ROUND_OUT_OF_RANGE);
    return profile;
  }
  if (opcode != 0x57 || funct3 == 7) return profile;

  // Floating point
  bool fp = funct3 == OPFVV || funct3 == OPFVF;
  if (fp) {
    bool reduction = funct3 == OPFVV && is_fp_reduction(funct6);
    profile.fp_reduction = reduction && done;
    profile.fp_operation = !reduction && done;
    if (!reduction && vstart > 0 && done) set(COVER_FP_VSTART);
    if (funct3 == OPFVV && funct6 == 0x12 && sew_bytes == 2 && done) {
      if (vs1 == 0x0A || vs1 == 0x0B) set(COVER_FP_WIDEN_CONVERT_E16);
      if (vs1 == 0x10 || vs1 == 0x11 || vs1 == 0x16 || vs1 == 0x17) set(COVER_FP_NARROW_CONVERT_E16);
    }
    if (dispatch.frm >= 5 && illegal) set(COVER_FP_RESERVED_FRM);
    if (funct3 == OPFVF && sew_bytes == 4 && dispatch.rs1 >> 32 != 0xFFFFFFFFull && done)
      set(COVER_FP_SCALAR_NOT_BOXED);
    if (funct3 == OPFVF && sew_bytes == 2 && dispatch.rs1 >> 16 != 0xFFFFFFFFFFFFull && done)
      set(COVER_FP16_SCALAR_NOT_BOXED);

    // Subnormal and NaN binary16 elements that an operation wrote, and overflow
    if (done && half_result(funct3, funct6, vs1, sew_bytes)) {
      for (const kdy::EgWrite& write : outcome.writes)
        for (unsigned byte = 0; byte < 16; byte += 2) {
          if ((write.be >> byte & 3) != 3 || write.known[byte] != 0xFF || write.known[byte + 1] != 0xFF) continue;
          unsigned value = write.data[byte] | write.data[byte + 1] << 8;
          unsigned exponent = value >> 10 & 0x1F, fraction = value & 0x3FF;
          if (exponent == 0 && fraction) set(COVER_FP16_SUBNORMAL);
          if (exponent == 0x1F && fraction) set(COVER_FP16_NAN);
        }
      if (rsp.fflags & 0x04) set(COVER_FP16_OVERFLOW);
    }

    // Conversions of SEW 8 and of bfloat16 that wrote their destination
    bool converted = funct3 == OPFVV && funct6 == 0x12 && done && changing(outcome);
    if (converted && sew_bytes == 1) {
      switch (vs1) {
        case 0x0B: set(COVER_FP_E8_VFWCVT_F_X); break;
        case 0x0A: set(COVER_FP_E8_VFWCVT_F_XU); break;
        case 0x11: set(COVER_FP_E8_VFNCVT_X_F); break;
        case 0x10: set(COVER_FP_E8_VFNCVT_XU_F); break;
        case 0x17: set(COVER_FP_E8_VFNCVT_RTZ_X_F); break;
        case 0x16: set(COVER_FP_E8_VFNCVT_RTZ_XU_F); break;
        default: break;
      }
    }
    if (converted && sew_bytes == 2 && vs1 == 0x0D) set(COVER_FP_BF16_WIDEN);
    if (converted && sew_bytes == 2 && vs1 == 0x1D) set(COVER_FP_BF16_NARROW);
    if (done && (rsp.fflags & 0x10)) set(COVER_FP_FLAG_NV);
    if (done && (rsp.fflags & 0x08)) set(COVER_FP_FLAG_DZ);
    if (done && (rsp.fflags & 0x04)) set(COVER_FP_FLAG_OF);
    if (done && (rsp.fflags & 0x02)) set(COVER_FP_FLAG_UF);
    if (done && (rsp.fflags & 0x01)) set(COVER_FP_FLAG_NX);
    if (reduction && vl == 0 && done && outcome.writes.empty()) set(COVER_FP_REDUCTION_VL0);
    if (reduction && vstart > 0 && illegal) set(COVER_FP_REDUCTION_VSTART);
    if (funct3 == OPFVV && funct6 == 0x10 && vs1 == 0 && vl == 0 && rsp.kind == kdy::RSP_SCALAR)
      set(COVER_SCALAR_VL0);
  }

  // Sources that an older permute instruction reads
  bool ivv = funct3 == OPIVV, ivx = funct3 == OPIVX, ivi = funct3 == OPIVI;
  bool mvv = funct3 == OPMVV, mvx = funct3 == OPMVX;
  bool gather = (funct6 == 0x0C && (ivv || ivx || ivi)) || (funct6 == 0x0E && ivv);
  bool slide = (funct6 == 0x0E || funct6 == 0x0F) && (ivx || ivi || mvx || funct3 == OPFVF);
  bool reduction = (mvv && funct6 <= 0x07) || (ivv && (funct6 == 0x30 || funct6 == 0x31)) ||
                   (funct3 == OPFVV && is_fp_reduction(funct6));
  if (gather) profile.gather_sources = group(vs2, group_size) | (ivv ? group(vs1, group_size) : 0);
  if (slide) profile.slide_sources = group(vs2, group_size);
  if (reduction) profile.reduction_sources = group(vs2, group_size) | group(vs1, 1);

  // Fixed-point rounding under each vxrm
  bool rounding = ((mvv || mvx) && funct6 >= 0x08 && funct6 <= 0x0B) || ((ivv || ivx) && funct6 == 0x27) ||
                  ((ivv || ivx || ivi) && (funct6 == 0x2A || funct6 == 0x2B || funct6 == 0x2E || funct6 == 0x2F));
  if (rounding && done) set(static_cast<CoverPoint>(COVER_VXRM_RNU + (state_.vxrm & 3)));
  if (done && rsp.vxsat) set(COVER_VXSAT_SET);
  if ((ivv || ivx) && funct6 == 0x27 && done && rsp.vxsat) set(COVER_VSMUL_SATURATE);

  // Divide by zero and signed overflow on an active element
  if ((mvv || mvx) && funct6 >= 0x20 && funct6 <= 0x23 && done) {
    bool is_signed = funct6 & 1;
    uint64_t sign = 1ull << (8 * sew_bytes - 1);
    uint64_t ones = sew_bytes == 8 ? ~0ull : (1ull << (8 * sew_bytes)) - 1;
    for (uint64_t index = vstart; index < vl; ++index) {
      if (!active(insn, index)) continue;
      uint64_t divisor = (mvv ? element(vs1, index, sew_bytes) : dispatch.rs1) & ones;
      uint64_t dividend = element(vs2, index, sew_bytes);
      if (divisor == 0) set(COVER_DIVIDE_BY_ZERO);
      if (is_signed && dividend == sign && divisor == ones) set(COVER_DIVIDE_OVERFLOW);
    }
  }

  // Widening at LMUL 4 and 8, narrowing onto its own source
  bool widening = (mvv || mvx) && funct6 >= 0x30;
  if (widening && lmul_code == 2 && done && !outcome.writes.empty()) set(COVER_WIDEN_LMUL4);
  if (widening && lmul_code == 3 && illegal) set(COVER_WIDEN_LMUL8_ILLEGAL);
  if ((ivv || ivx || ivi) && funct6 >= 0x2C && funct6 <= 0x2F && vd == vs2 && done) set(COVER_NARROW_VD_VS2);

  // Scalar results at vl 0
  if (mvv && funct6 == 0x10 && (vs1 == 0x00 || vs1 == 0x10 || vs1 == 0x11) && vl == 0 &&
      rsp.kind == kdy::RSP_SCALAR)
    set(COVER_SCALAR_VL0);

  // Gather indices at or past VLMAX
  if (gather && done) {
    bool past = (ivx && dispatch.rs1 >= vlmax) || (ivi && vs1 >= vlmax);
    unsigned index_bytes = funct6 == 0x0E ? 2 : sew_bytes;
    for (uint64_t index = vstart; ivv && index < vl && !past; ++index)
      past = active(insn, index) && element(vs1, index, index_bytes) >= vlmax;
    if (past) set(COVER_GATHER_PAST_VLMAX);
  }
  if (funct6 == 0x0E && ivx && vl > 0 && dispatch.rs1 >= vl && done) set(COVER_SLIDEUP_PAST_VL);

  // Compress with no mask bit set in the body
  if (mvv && funct6 == 0x17 && vl > 0 && done) {
    bool empty = true;
    for (uint64_t index = 0; index < vl && empty; ++index) empty = !(state_.vrf[vs1 * 32 + index / 8] >> (index % 8) & 1);
    if (empty) set(COVER_COMPRESS_ZERO_MASK);
  }

  // Bit manipulation at each SEW, its amounts at and past SEW, and zero counts
  int bitmanip = bitmanip_operation(funct3, funct6, vs1);
  if (bitmanip >= 0 && done && vstart < vl) {
    unsigned sew_index = sew_bytes == 1 ? 0 : sew_bytes == 2 ? 1 : sew_bytes == 4 ? 2 : 3;
    set(static_cast<CoverPoint>(COVER_VANDN_E8 + 4 * bitmanip + sew_index));
    uint64_t sew_bits = 8ull * sew_bytes;
    bool rotate = bitmanip == 7 || bitmanip == 8;
    bool count = bitmanip >= 4 && bitmanip <= 6;
    for (uint64_t index = vstart; index < vl; ++index) {
      if (!active(insn, index)) continue;
      uint64_t amount = ivv ? element(vs1, index, sew_bytes) : ivx ? dispatch.rs1 : vs1;
      if (ivi && rotate) amount |= (funct6 & 1) << 5;
      if (rotate && amount == sew_bits) set(COVER_ROTATE_AT_SEW);
      if (rotate && amount > sew_bits) set(COVER_ROTATE_ABOVE_SEW);
      if (rotate && ivi && amount >= 32) set(COVER_VROR_VI_HIGH);
      if (bitmanip == 9 && (amount & (2 * sew_bits - 1)) >= sew_bits) set(COVER_VWSLL_PAST_SEW);
      if (count && element(vs2, index, sew_bytes) == 0)
        set(bitmanip == 4 ? COVER_VCLZ_ZERO : bitmanip == 5 ? COVER_VCTZ_ZERO : COVER_VCPOP_ZERO);
    }
  }
  return profile;
}

}  // namespace tb
