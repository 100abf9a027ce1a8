// Test plan cover points
#ifndef TB_COVER_H
#define TB_COVER_H

#include <bitset>
#include <cstdint>
#include <deque>
#include <vector>

#include "kdy_model.h"

namespace tb {

struct ByteExpect;

enum CoverPoint {
  // Strided, indexed and segment accesses
  COVER_SEGMENT_NF8_STRADDLE_FAULT,
  COVER_SEGMENT_RESTART,
  COVER_FF_TRIM,
  COVER_FF_FAULT_FIRST,
  COVER_STRIDE_X0,
  COVER_STRIDE_ZERO_REGISTER,
  COVER_STRIDE_NEGATIVE,
  COVER_INDEX64_SEW8,
  COVER_INDEX_STORE_DUPLICATE,
  COVER_ORDERED_INDEX_SEGMENT,
  COVER_SEGMENT_FIELD_FAULT_UNIT,
  COVER_SEGMENT_FIELD_FAULT_STRIDED,
  COVER_SEGMENT_FIELD_FAULT_INDEXED,
  COVER_INDEX_EMPTY_BODY,

  // Floating point
  COVER_FP_VSTART,
  COVER_FP_WIDEN_CONVERT_E16,
  COVER_FP_NARROW_CONVERT_E16,
  COVER_FP_RESERVED_FRM,
  COVER_FP_SCALAR_NOT_BOXED,
  COVER_FP_FLAG_NV,
  COVER_FP_FLAG_DZ,
  COVER_FP_FLAG_OF,
  COVER_FP_FLAG_UF,
  COVER_FP_FLAG_NX,
  COVER_FP_REDUCTION_VL0,
  COVER_FP_REDUCTION_VSTART,
  COVER_FP_BEHIND_REDUCTION,
  COVER_REDUCTION_BEHIND_FP,
  COVER_FP16_SUBNORMAL,
  COVER_FP16_OVERFLOW,
  COVER_FP16_NAN,
  COVER_FP16_SCALAR_NOT_BOXED,
  COVER_FP_E8_VFWCVT_F_X,
  COVER_FP_E8_VFWCVT_F_XU,
  COVER_FP_E8_VFNCVT_X_F,
  COVER_FP_E8_VFNCVT_XU_F,
  COVER_FP_E8_VFNCVT_RTZ_X_F,
  COVER_FP_E8_VFNCVT_RTZ_XU_F,
  COVER_FP_BF16_WIDEN,
  COVER_FP_BF16_NARROW,
  COVER_RESET_IN_TRAFFIC,
  COVER_DISPATCH_AFTER_RESET,

  // Arithmetic and permute
  COVER_VXRM_RNU,
  COVER_VXRM_RNE,
  COVER_VXRM_RDN,
  COVER_VXRM_ROD,
  COVER_VXSAT_SET,
  COVER_VSMUL_SATURATE,
  COVER_DIVIDE_BY_ZERO,
  COVER_DIVIDE_OVERFLOW,
  COVER_WIDEN_LMUL4,
  COVER_NARROW_VD_VS2,
  COVER_SCALAR_VL0,
  COVER_GATHER_PAST_VLMAX,
  COVER_SLIDEUP_PAST_VL,
  COVER_COMPRESS_ZERO_MASK,
  COVER_OVERWRITE_GATHER_SOURCE,
  COVER_OVERWRITE_SLIDE_SOURCE,
  COVER_OVERWRITE_REDUCTION_SOURCE,
  COVER_WIDEN_LMUL8_ILLEGAL,

  // Bit manipulation, each operation at each SEW in this order
  COVER_VANDN_E8,
  COVER_VANDN_E16,
  COVER_VANDN_E32,
  COVER_VANDN_E64,
  COVER_VBREV_E8,
  COVER_VBREV_E16,
  COVER_VBREV_E32,
  COVER_VBREV_E64,
  COVER_VBREV8_E8,
  COVER_VBREV8_E16,
  COVER_VBREV8_E32,
  COVER_VBREV8_E64,
  COVER_VREV8_E8,
  COVER_VREV8_E16,
  COVER_VREV8_E32,
  COVER_VREV8_E64,
  COVER_VCLZ_E8,
  COVER_VCLZ_E16,
  COVER_VCLZ_E32,
  COVER_VCLZ_E64,
  COVER_VCTZ_E8,
  COVER_VCTZ_E16,
  COVER_VCTZ_E32,
  COVER_VCTZ_E64,
  COVER_VCPOP_E8,
  COVER_VCPOP_E16,
  COVER_VCPOP_E32,
  COVER_VCPOP_E64,
  COVER_VROL_E8,
  COVER_VROL_E16,
  COVER_VROL_E32,
  COVER_VROL_E64,
  COVER_VROR_E8,
  COVER_VROR_E16,
  COVER_VROR_E32,
  COVER_VROR_E64,
  COVER_VWSLL_E8,
  COVER_VWSLL_E16,
  COVER_VWSLL_E32,
  COVER_ROTATE_AT_SEW,
  COVER_ROTATE_ABOVE_SEW,
  COVER_VROR_VI_HIGH,
  COVER_VWSLL_PAST_SEW,
  COVER_VCLZ_ZERO,
  COVER_VCTZ_ZERO,
  COVER_VCPOP_ZERO,

  // AES, each form in this order, then the key schedules' round numbers
  COVER_VAESEF_VV,
  COVER_VAESEF_VS,
  COVER_VAESEM_VV,
  COVER_VAESEM_VS,
  COVER_VAESDF_VV,
  COVER_VAESDF_VS,
  COVER_VAESDM_VV,
  COVER_VAESDM_VS,
  COVER_VAESZ_VS,
  COVER_VAESKF1_VI,
  COVER_VAESKF2_VI,
  COVER_VAESKF1_ROUND_IN_RANGE,
  COVER_VAESKF1_ROUND_OUT_OF_RANGE,
  COVER_VAESKF2_ROUND_IN_RANGE,
  COVER_VAESKF2_ROUND_OUT_OF_RANGE,

  // Change of integer-pipe result path between consecutive integer-pipe
  // instructions, from the first path to the second, in IntegerPath order
  COVER_PATH_DIRECT_ROUNDING,
  COVER_PATH_DIRECT_MULTIPLIER,
  COVER_PATH_DIRECT_DIVIDER,
  COVER_PATH_DIRECT_AES,
  COVER_PATH_ROUNDING_DIRECT,
  COVER_PATH_ROUNDING_MULTIPLIER,
  COVER_PATH_ROUNDING_DIVIDER,
  COVER_PATH_ROUNDING_AES,
  COVER_PATH_MULTIPLIER_DIRECT,
  COVER_PATH_MULTIPLIER_ROUNDING,
  COVER_PATH_MULTIPLIER_DIVIDER,
  COVER_PATH_MULTIPLIER_AES,
  COVER_PATH_DIVIDER_DIRECT,
  COVER_PATH_DIVIDER_ROUNDING,
  COVER_PATH_DIVIDER_MULTIPLIER,
  COVER_PATH_DIVIDER_AES,
  COVER_PATH_AES_DIRECT,
  COVER_PATH_AES_ROUNDING,
  COVER_PATH_AES_MULTIPLIER,
  COVER_PATH_AES_DIVIDER,

  // Misaligned elements: read chunks of each size, crossings and straddle faults
  COVER_MISAL_CHUNK_1,
  COVER_MISAL_CHUNK_2,
  COVER_MISAL_CHUNK_4,
  COVER_MISAL_CHUNK_8,
  COVER_MISAL_LINE_STRADDLE,
  COVER_MISAL_PAGE_STRADDLE,
  COVER_MISAL_FAULT_FIRST_PAGE_LOAD,
  COVER_MISAL_FAULT_FIRST_PAGE_STORE,
  COVER_MISAL_FAULT_SECOND_PAGE_LOAD,
  COVER_MISAL_FAULT_SECOND_PAGE_STORE,

  // Prefetches as the bus shows them: the distance of the training load,
  // a negative stride, a load with filtered lines, an error beat, a flush
  // with a prefetch in flight, each side of the slot 15 rule and a drop
  // that only a full queue explains
  COVER_PREFETCH_DISTANCE_1,
  COVER_PREFETCH_DISTANCE_2,
  COVER_PREFETCH_DISTANCE_3,
  COVER_PREFETCH_DISTANCE_4,
  COVER_PREFETCH_NEGATIVE_STRIDE,
  COVER_PREFETCH_FILTERED,
  COVER_PREFETCH_ERROR,
  COVER_PREFETCH_FLUSH_CSR,
  COVER_PREFETCH_FLUSH_SFENCE,
  COVER_PREFETCH_DEMAND_NOT_SLOT15,
  COVER_PREFETCH_WAITS_SLOT15,
  COVER_PREFETCH_QUEUE_FULL,

  // Lines passed over for a later one, by the check that drops them, and a
  // line of the catch-up footprints of a first confident load
  COVER_PREFETCH_DROP_MISS,
  COVER_PREFETCH_DROP_PERMISSION,
  COVER_PREFETCH_DROP_REGION,
  COVER_PREFETCH_DROP_CANONICAL,
  COVER_PREFETCH_CATCH_UP,
  COVER_COUNT
};

// Result paths of the integer pipe
enum class IntegerPath { NONE = -1, DIRECT, ROUNDING, MULTIPLIER, DIVIDER, AES };

// Counts each cover point once the design has answered the instruction as
// the model did. In a coverage build the counters also go to the coverage
// data, under the page v_user/tb_cover.
class Cover {
 public:
  Cover();
  ~Cover();
  Cover(const Cover&) = delete;
  Cover& operator=(const Cover&) = delete;
  static const char* name(CoverPoint point);

  // The bench's cover points, for the bus checker, or null
  static Cover* current() { return current_; }

  // One read transfer of an accepted AR, with the bytes that the model
  // expects in it and the data EEW of their access
  void read_transfer(const std::vector<ByteExpect>& transfer, unsigned size_bytes, unsigned field_bytes);

  // Call before the model executes an instruction, then after it
  void before(const kdy::Model& model);
  void dispatch(const kdy::Dispatch& dispatch, const kdy::Model& model, const kdy::Outcome& outcome);
  void response(bool matched);
  void clear() {
    outstanding_.clear();
    last_path_ = IntegerPath::NONE;
  }
  void hit(CoverPoint point) { ++counts_[point]; }
  void report() const;

 private:
  struct Profile {
    std::bitset<COVER_COUNT> points;
    uint32_t gather_sources = 0;
    uint32_t slide_sources = 0;
    uint32_t reduction_sources = 0;
    bool fp_reduction = false;
    bool fp_operation = false;
  };
  struct State {
    uint64_t vl = 0, vtype = 0, vstart = 0, vxrm = 0;
    uint8_t vrf[32 * 32] = {};
  };

  Profile classify(const kdy::Dispatch& dispatch, const kdy::Model& model, const kdy::Outcome& outcome) const;
  bool active(uint32_t insn, uint64_t element) const;
  uint64_t element(unsigned reg, uint64_t index, unsigned bytes) const;

  static Cover* current_;
  State state_;
  IntegerPath last_path_ = IntegerPath::NONE;
  std::deque<Profile> outstanding_;
  uint32_t counts_[COVER_COUNT] = {};
};

}  // namespace tb

#endif
