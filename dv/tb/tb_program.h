// Test programs
#ifndef TB_PROGRAM_H
#define TB_PROGRAM_H

#include <cstdint>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "kdy_model.h"

namespace tb {

using Random = std::mt19937_64;

struct Mapping {
  enum Kind { MAP, PAGE_FAULT, ACCESS_FAULT, UNMAP };
  Kind kind = MAP;
  uint64_t va = 0;
  uint64_t pa = 0;
  kdy::PageSize size = kdy::PAGE_4K;
  bool r = true, w = true, x = false, u = false, a = true, d = true;
};

// What a directed test requires of the model for one step
enum class Verdict { ANY, LEGAL, ILLEGAL };

struct Step {
  kdy::Dispatch dispatch;
  Verdict verdict = Verdict::ANY;
  bool drain = false;
  bool settle = false;
  int gap = -1;
  int hold_step = -1;
  unsigned hold_cycles = 0;
  std::vector<Mapping> table;
};

// Physical address window served with its own latency and W backpressure
struct SlowWindow {
  uint64_t begin = 0;
  uint64_t end = 0;
  unsigned min_latency = 0;
  unsigned max_latency = 0;
  unsigned max_data_gap = 0;
};

// Handshakes on the AXI channels, with the burst or beat address
enum class Channel { AR, R, AW, W, B };

// Ready pattern of one AXI request channel: the random mix of the memory
// mode, a level that flips every cycle, or long low stretches with short
// high windows
enum class ReadyMode { RANDOM, TOGGLE, STALL };

struct Backpressure {
  ReadyMode ar = ReadyMode::RANDOM;
  ReadyMode aw = ReadyMode::RANDOM;
  ReadyMode w = ReadyMode::RANDOM;
};

struct BusEvent {
  Channel channel = Channel::AR;
  uint64_t cycle = 0;
  uint64_t address = 0;
  unsigned id = 0;
  bool last = false;
};

// One prefetch read on AR, with the candidate line that it was matched to
struct PrefetchRead {
  uint64_t cycle = 0;
  uint64_t line = 0;
  unsigned prot = 0;
  size_t training = SIZE_MAX;
  unsigned candidate = 0;
  uint64_t return_cycle = 0;
  uint8_t resp = 0;
};

// One load that trained the prefetcher, with each candidate line's physical
// address under the harness page table at dispatch (or ~0 when translation
// drops it) and whether that address lies in the region
struct PrefetchTraining {
  size_t step = 0;
  bool prologue = false;
  uint64_t cycle = 0;
  kdy::PrefetchEvent event;
  std::vector<uint64_t> pa;
  std::vector<bool> in_region;
};

// One report on the bus-error output
struct BusErrorReport {
  uint64_t cycle = 0;
  uint64_t address = 0;
  bool write = false;
  bool prefetch = false;
};

struct PrefetchCounts {
  uint64_t reads = 0;
  uint64_t beats = 0;
  uint64_t demand_lines = 0;
  uint64_t demand_lines_prefetched = 0;
  uint64_t error_reports = 0;
  uint64_t demand_error_reports = 0;
};

// Cycles seen for each program step (prologue excluded)
struct Timeline {
  std::map<size_t, uint64_t> wanted;
  std::map<size_t, uint64_t> dispatch;
  std::map<size_t, uint64_t> first_write;
  std::map<size_t, uint64_t> last_write;
  std::map<size_t, uint64_t> write_count;
  std::map<size_t, uint64_t> response;
  std::map<size_t, uint64_t> last_read_beat;
  std::map<size_t, uint64_t> last_write_response;
  std::vector<BusEvent> bus;
  std::vector<std::pair<size_t, uint64_t>> writes;  // step and cycle of every register-file write
  std::vector<std::pair<uint64_t, uint64_t>> walks;  // cycle and VPN of every walk request taken
  std::vector<PrefetchRead> prefetch_reads;
  std::vector<PrefetchTraining> trainings;
  PrefetchCounts prefetch;
  std::vector<BusErrorReport> error_reports;
  std::vector<uint64_t> resets;  // first cycle of every reset, the one before the program included
};

// Cycle of a step in one of the timeline's maps, or -1 when it has none
inline int64_t cycle_of(const std::map<size_t, uint64_t>& events, size_t step) {
  auto found = events.find(step);
  return found == events.end() ? -1 : static_cast<int64_t>(found->second);
}

// Returns an empty string when the measured figure meets its limit
using Measure = std::function<std::string(const Timeline&)>;

// Sees the model's outcome of each program step as the harness dispatches it
using Observe = std::function<void(size_t step, const kdy::Dispatch& dispatch, const kdy::Outcome& outcome)>;

struct Program {
  std::vector<Step> prologue;
  std::vector<Step> steps;
  std::vector<Mapping> table;
  std::vector<Mapping> fixes;
  std::vector<SlowWindow> slow_windows;

  int resets = 0;
  bool reset_when_idle = false;
  bool reset_on_prefetch = false;  // each reset waits up to 3000 cycles for a prefetch read in flight
  bool dispatch_after_reset = false;
  double error_rate = 0.0;
  bool paired_errors = false;
  double query_rate = 0.05;
  int min_quiet_queries = 0;
  int min_busy_queries = 0;
  int min_restarts = 0;
  int min_walks = 0;
  int min_busy_kills = 0;
  int min_chunk_read_kills = 0;
  int min_aes_kills = 0;
  unsigned idle_hold = 0;  // cycles that idle_o must stay high once it rises at the end

  // Physical addresses of lines that queries aim at while a store to them has no B response
  std::vector<uint64_t> query_lines;

  bool fixed_memory = false;
  bool cold_memory = false;
  bool warm_lines = false;
  bool prefetch_off = false;
  bool bus_shape = false;
  Backpressure backpressure;
  Measure measure;
  Observe observe;
};

struct Context {
  uint8_t priv = 3;
  bool xlate = false;
  uint16_t asid = 0;
  bool sum = false;
  bool mxr = false;
  uint8_t frm = 0;
};

// Encoders
namespace enc {
enum Funct3 { OPIVV = 0, OPFVV = 1, OPMVV = 2, OPIVI = 3, OPIVX = 4, OPFVF = 5, OPMVX = 6, OPCFG = 7 };
uint32_t vtype(unsigned sew_code, unsigned lmul_code, bool ta = false, bool ma = false);
uint32_t op(unsigned funct6, bool masked, unsigned vs2, unsigned vs1, unsigned funct3, unsigned vd);
uint32_t vsetvli(unsigned rd, unsigned rs1, uint32_t zimm11);
uint32_t vsetivli(unsigned rd, unsigned uimm5, uint32_t zimm10);
uint32_t vsetvl(unsigned rd, unsigned rs1, unsigned rs2);
uint32_t width_code(unsigned eew);
uint32_t load(unsigned nf, bool mew, unsigned lumop, bool masked, unsigned rs1, unsigned width, unsigned vd);
uint32_t store(unsigned nf, bool mew, unsigned sumop, bool masked, unsigned rs1, unsigned width, unsigned vs3);
uint32_t access(bool store, unsigned nf, unsigned mop, unsigned mode, bool masked, unsigned width, unsigned reg);
uint32_t csr(unsigned number, unsigned funct3, unsigned rs1, unsigned rd);
uint32_t sfence_vma(unsigned rs1, unsigned rs2);
}  // namespace enc

namespace csr_number {
constexpr unsigned VSTART = 0x008, VXSAT = 0x009, VXRM = 0x00A, VCSR = 0x00F;
constexpr unsigned VL = 0xC20, VTYPE = 0xC21, VLENB = 0xC22;
constexpr unsigned KDYPF = 0x7C0;
}  // namespace csr_number

enum IntOp {
  VADD, VSUB, VRSUB, VAND, VOR, VXOR, VSLL, VSRL, VSRA, VMINU, VMIN, VMAXU, VMAX,
  VMERGE, VMV, VADC, VSBC, VMADC, VMSBC, VMSEQ, VMSNE, VMSLTU, VMSLT, VMSLEU,
  VMSLE, VMSGTU, VMSGT, INT_OP_COUNT
};

enum Form { VV, VX, VI };

// Fixed test regions
constexpr uint64_t PLAIN_BASE = 0x80000000ull;
constexpr uint64_t PLAIN_SIZE = 0x00100000ull;
constexpr uint64_t PAGE4K_VA = 0x00100000ull;
constexpr unsigned PAGE4K_COUNT = 8;
constexpr uint64_t PAGE2M_VA = 0x00400000ull;
constexpr uint64_t PAGE1G_VA = 0x80000000ull;

class Builder {
 public:
  explicit Builder(Random& random) : random_(random) {}

  Program program;
  Context context;

  // Move a source of an encoding that reads a register at two EEWs under
  // the current vtype, so that generated programs stay legal for Spike
  bool avoid_two_eews = false;

  // Seeds the loops that random programs add for the prefetcher
  uint64_t stream_seed = 0;

  Step& emit(uint32_t insn, uint64_t rs1 = 0, uint64_t rs2 = 0);
  void drain_next() { drain_pending_ = true; }
  void settle_next() { settle_pending_ = true; }
  void gap_next(int cycles) { gap_pending_ = cycles; }
  void hold_next(size_t step, unsigned cycles) {
    hold_step_pending_ = static_cast<int>(step);
    hold_cycles_pending_ = cycles;
  }
  size_t next_step() const { return program.steps.size(); }
  void remap_next(const Mapping& mapping) { remap_pending_.push_back(mapping); }

  void vsetvli(unsigned rd, unsigned rs1, uint64_t avl, uint32_t vtype);
  void vsetivli(unsigned rd, unsigned avl, uint32_t vtype);
  void vsetvl(unsigned rd, unsigned rs1, uint64_t avl, uint64_t vtype);
  void set(unsigned sew, unsigned lmul_code, uint64_t avl);
  void csr(unsigned number, unsigned funct3, unsigned rs1, uint64_t value, unsigned rd = 5);
  void csr_read(unsigned number) { csr(number, 2, 0, 0); }
  void write_vstart(uint64_t value) { csr(csr_number::VSTART, 1, 11, value, 0); }
  void prefetch(bool enable, unsigned distance, unsigned size_log2 = 40, uint64_t base = 0, unsigned rd = 5) {
    csr(csr_number::KDYPF, 1, 11, kdy::kdypf_value(enable, distance, size_log2, base), rd);
  }
  void int_op(IntOp operation, Form form, unsigned vd, unsigned vs2, unsigned vs1, uint64_t scalar, bool masked);
  void extend(bool sign, unsigned factor, unsigned vd, unsigned vs2, bool masked);
  void unit_load(unsigned eew, unsigned vd, uint64_t base, bool masked, bool fault_first = false);
  void unit_store(unsigned eew, unsigned vs3, uint64_t base, bool masked);
  void whole_load(unsigned nf, unsigned eew, unsigned vd, uint64_t base);
  void whole_store(unsigned nf, unsigned vs3, uint64_t base);
  void mask_load(unsigned vd, uint64_t base);
  void mask_store(unsigned vs3, uint64_t base);
  void strided(bool store, unsigned eew, unsigned reg, uint64_t base, unsigned stride_reg, int64_t stride, bool masked,
               unsigned fields = 1);
  void indexed(bool store, bool ordered, unsigned index_eew, unsigned reg, unsigned vs2, uint64_t base, bool masked,
               unsigned fields = 1);
  void segment(bool store, unsigned fields, unsigned eew, unsigned reg, uint64_t base, bool masked,
               bool fault_first = false);
  void limit_indices(unsigned index_eew, unsigned vs2, uint64_t avl, uint64_t mask, unsigned sew, unsigned lmul_code);
  void sfence();

  void map_plain_table();
  void load_registers();
  void init_registers();

  uint64_t pick(uint64_t bound) { return bound ? random_() % bound : 0; }
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(random_) < p; }
  Random& random() { return random_; }

 private:
  Random& random_;
  uint64_t vtype_ = 1ull << 63;
  bool drain_pending_ = false;
  bool settle_pending_ = false;
  int gap_pending_ = -1;
  int hold_step_pending_ = -1;
  unsigned hold_cycles_pending_ = 0;
  std::vector<Mapping> remap_pending_;
};

using TestBuilder = std::function<void(Builder&)>;
const std::map<std::string, TestBuilder>& tests();
// Mixes of the generated programs
enum class ArithMix { NONE, INTEGER_PIPE, ALL };
void random_program(Builder& builder, unsigned length, bool translate, ArithMix mix = ArithMix::NONE,
                    bool every_mode = false, bool coalesce = false, bool keep_two_eews = false);

// Registers read at two EEWs
uint32_t with_one_eew(uint32_t insn, uint64_t vtype);
uint64_t vtype_after(uint32_t insn, uint64_t rs2, uint64_t vtype);
void add_eew_tests(std::map<std::string, TestBuilder>& table);

// Fixed point, multiply, divide, reductions and permutes
struct ArithState {
  unsigned recent = 8;
  bool permutes = true;
};
void random_arith(Builder& builder, unsigned sew, unsigned lmul_code, ArithState& state);
void add_arith_tests(std::map<std::string, TestBuilder>& table);

void random_access(Builder& builder, unsigned sew, unsigned lmul_code, bool translate);
void add_access_tests(std::map<std::string, TestBuilder>& table);
void random_coalesce_access(Builder& builder, bool translate, unsigned& sew, unsigned& lmul_code);
void add_coalesce_tests(std::map<std::string, TestBuilder>& table);

// Reductions, multiplies, divides, FMA alignment and masked merges
void add_datapath_tests(std::map<std::string, TestBuilder>& table);

// Bus backpressure, kills and page crossings under query traffic
void add_bus_tests(std::map<std::string, TestBuilder>& table);

// Binary16, bfloat16 and SEW 8 conversion cases
void add_half_tests(std::map<std::string, TestBuilder>& table);

// Widening and narrowing overlaps, and narrow divide and conversion results
void add_overlap_tests(std::map<std::string, TestBuilder>& table);

// Register-bank contention and the rates of every pipe
void add_bank_tests(std::map<std::string, TestBuilder>& table);

// Bit manipulation (Zvbb)
void add_zvbb_tests(std::map<std::string, TestBuilder>& table);
void add_block_tests(std::map<std::string, TestBuilder>& table);
void add_zvkned_tests(std::map<std::string, TestBuilder>& table);
void add_zvkned_flow_tests(std::map<std::string, TestBuilder>& table);

// Misaligned elements
void add_misal_tests(std::map<std::string, TestBuilder>& table);
void add_misal_flow_tests(std::map<std::string, TestBuilder>& table);

// Stride prefetcher
void add_prefetch_tests(std::map<std::string, TestBuilder>& table);

// Permute pipe slots behind a write that waits for load data
void add_slot_tests(std::map<std::string, TestBuilder>& table);

// Integer and FP pipe slots behind a write that waits for load data
void add_slot_pipe_tests(std::map<std::string, TestBuilder>& table);

// Steps of one strip of the a+b=c loop
struct LoopIteration {
  size_t vset = 0, load_a = 0, load_b = 0, add = 0, store = 0;
  uint64_t a = 0, b = 0, c = 0, bytes = 0;
};

// Strip-mine c = a + b over uint32 elements at e32 m8, as the core would issue it
std::vector<LoopIteration> abc_loop_body(Builder& builder, uint64_t elements, uint64_t a, uint64_t b, uint64_t c);

// vtype SEW code (0 to 3) of an element width in bits
unsigned sew_code_of(unsigned sew);

// S-mode context with translation and ASID 1
Context translated_context();

// Enter one mapping of a program into a page table
void apply_mapping(kdy::PageTable& table, const Mapping& mapping);

// Pick an aligned register group of the given size at random, clear of v0
// if asked
unsigned pick_group(Builder& builder, unsigned size, bool avoid_v0);

// Fill the first elements of a group of up to four registers by sliding
// each value in from the top, and return the group's register count
unsigned fill(Builder& builder, unsigned sew, unsigned reg, const std::vector<uint64_t>& values, unsigned scratch);

// Floating-point programs
void random_fp(Builder& builder, unsigned length, bool reductions, bool keep_two_eews = false);
void random_fp16(Builder& builder, unsigned length, bool reductions);
void test_fp16_sweep(Builder& builder);
void test_fp16_estimate(Builder& builder);
void test_fp_arith(Builder& builder);
void test_fp_reduction(Builder& builder);
void test_fp_eew(Builder& builder);
void test_fp_frm(Builder& builder);
void test_fp_nanbox(Builder& builder);
void test_fp_fflags(Builder& builder);
void test_fp_chain(Builder& builder);
void test_fp_age(Builder& builder);
void test_fp_estimate(Builder& builder);

bool is_vector_memory(uint32_t insn);
bool is_indexed(uint32_t insn);
bool is_element_access(uint32_t insn);
bool descending_stride(uint32_t insn, uint64_t stride);
unsigned element_bytes(uint32_t insn, uint64_t vtype);

// Lowest and highest virtual byte of each accessed field, in element and field order
struct FieldSpan {
  const kdy::MemAccess* low;
  const kdy::MemAccess* high;
};
std::vector<FieldSpan> field_spans(const std::vector<kdy::MemAccess>& accesses);

}  // namespace tb

#endif
