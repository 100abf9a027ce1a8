// Top-level testbench
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <string>

#include "Vkdy_vpu.h"
#ifndef KDY_TB_GATE
#include "Vkdy_vpu__Dpi.h"
#endif
#include "svdpi.h"
#include "tb_cover.h"
#include "tb_env.h"
#include "tb_golden.h"
#include "verilated.h"
#include "verilated_vcd_c.h"

namespace tb {

uint64_t cycle = 0;

namespace {

int errors = 0;
int max_errors = 10;

}  // namespace

void fail(const char* format, ...) {
  ++errors;
  if (errors > max_errors) return;
  char text[512];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  std::printf("[tb] ERROR cycle %llu: %s\n", static_cast<unsigned long long>(cycle), text);
  std::fflush(stdout);
}

int error_count() {
  return errors;
}

namespace {

struct Options {
  std::string test;
  uint64_t seed = 1;
  bool fixed = false;
  bool cold = false;
  bool warm = false;
  int prefetch = 0;
  bool trace = false;
  bool verbose = false;
  bool shape = false;
  bool no_shape = false;
  uint64_t watchdog = 400000;
  std::string golden;
  std::string golden_result;
  std::map<std::string, ReadyMode> ready;
};

struct PendingResponse {
  kdy::Response rsp;
  uint32_t insn = 0;
  bool prologue = false;
  size_t index = 0;
  bool memory = false;
  size_t flush_epoch = SIZE_MAX;
  std::string reason;
};

struct Query {
  bool active = false;
  uint64_t address = 0;
  unsigned size = 0;
  bool must_hit = false;
  bool must_miss = false;
  bool aimed = false;
};

uint64_t page_bytes(kdy::PageSize size) {
  return size == kdy::PAGE_4K ? 0x1000ull : size == kdy::PAGE_2M ? 0x200000ull : 0x40000000ull;
}

class Bench;
Bench* bench = nullptr;

class Bench {
 public:
  Bench(const Options& options, Program program)
      : options_(options),
        program_(std::move(program)),
        random_(options.seed * 0x9E3779B97F4A7C15ull + 17),
        axi_(top_, slave_memory_, expect_, random_, options.fixed),
        walker_(top_, table_, random_, options.fixed),
        prefetch_(table_) {
    slave_memory_.set_fill_seed(options.seed);
    model_memory_.set_fill_seed(options.seed);
    golden_fill(slave_memory_);
    golden_fill(model_memory_);
    for (const Mapping& mapping : program_.table) apply_mapping(table_, mapping);
    axi_.configure(program_.error_rate, program_.paired_errors, options.verbose);
    axi_.set_slow_windows(program_.slow_windows);
    axi_.set_backpressure(backpressure());
    axi_.set_cold(options.cold, options.warm);
    axi_.set_prefetch(&prefetch_);
    prefetch_.set_walks(&walker_.requests());
    shaped_ = (program_.bus_shape || options.shape) && !options.no_shape;
    if (shaped_) axi_.set_shape(&shape_);
    axi_.record_events(static_cast<bool>(program_.measure));
    model_.reset(new kdy::Model(model_memory_, table_));
    model_->reset();

    // Spread the resets over the program
    for (int index = 0; index < program_.resets; ++index)
      reset_points_.push_back(program_.steps.empty() ? 0 : random_() % program_.steps.size());
    std::sort(reset_points_.begin(), reset_points_.end());
  }

  int run();
  void register_scope() { vrf_scope_ = svGetScope(); }
  void register_write(int eg, const svBitVecVal* data, const svBitVecVal* enables);

 private:
  void tick();
  void check_design_errors();
  void drive();
  void sample();
  void reset_sequence(unsigned length);
  void clear_state();
  void drive_idle();
  Backpressure backpressure() const;
  void check_reset_outputs();
  const Step* next_step() const;
  bool dispatch_allowed();
  void accept_dispatch();
  void check_verdict(const Step& step, const kdy::Outcome& outcome) const;
  uint16_t active_mask_bytes(uint32_t insn, unsigned eg) const;
  static bool is_mask_result(uint32_t insn);
  void accept_response();
  void start_kill();
  void check_idle();
  void issue_query();
  void send_query(uint64_t address);
  uint64_t aimed_line();
  bool aes_writes_due() const;
  void check_query();
  bool quiet() const;
  bool finished() const;
  bool everything_done() const;
  void report_hang() const;
  void measure();
  void change_table(const Mapping& mapping);

  Options options_;
  Program program_;
  Random random_;
  Vkdy_vpu top_;
  std::unique_ptr<VerilatedVcdC> trace_;
  kdy::Memory slave_memory_, model_memory_;
  kdy::PageTable table_;
  std::unique_ptr<kdy::Model> model_;
  Expectations expect_;
  AxiSlave axi_;
  Walker walker_;
  PrefetchCheck prefetch_;
  Cover cover_;
  ShapeCheck shape_;
  bool shaped_ = false;
  svScope vrf_scope_ = nullptr;

  // Core state
  bool in_prologue_ = true;
  size_t pc_ = 0;
  bool offering_ = false;
  bool first_after_reset_ = false;
  unsigned gap_ = 0;
  bool applied_table_ = false;
  std::deque<PendingResponse> responses_;
  struct QueuedWrite {
    kdy::EgWrite write;
    uint32_t insn = 0;
    size_t index = 0;
    bool prologue = false;
    bool mask_result = false;
    uint16_t required = 0;
  };
  std::deque<QueuedWrite> eg_queues_[64];
  size_t memory_pending_ = 0;
  size_t memory_flushed_ = 0;
  bool memory_accepted_now_ = false;
  bool trapped_ = false;
  unsigned kill_wait_ = 0;
  bool kill_now_ = false;
  bool restart_prologue_ = false;
  size_t restart_pc_ = 0;
  bool last_rsp_valid_ = false;
  bool diverged_ = false;
  kdy::Response last_rsp_;
  unsigned rsp_kind_last_ = 0;
  Query query_;
  std::vector<size_t> reset_points_;
  int reset_delay_ = -1;
  unsigned reset_wait_ = 0;
  static constexpr unsigned PREFETCH_RESET_WAIT = 3000;
  size_t resume_pc_ = 0;
  uint64_t first_difference_ = 0;
  Query next_query_;
  std::unordered_map<uint64_t, size_t> step_of_serial_;
  Timeline timeline_;

  // Counters
  uint64_t serial_ = 0;
  size_t responses_checked_ = 0, writes_checked_ = 0, traps_ = 0, kills_ = 0;
  size_t empty_writes_ = 0;
  size_t restarts_ = 0;
  size_t busy_queries_ = 0, quiet_queries_ = 0, resets_done_ = 0, busy_kills_ = 0;
  size_t chunk_read_kills_ = 0, aes_kills_ = 0;
  std::map<uint64_t, size_t> aimed_queries_;
  int design_errors_ = 0;
};

// Register-file writes seen through DPI
void Bench::register_write(int eg, const svBitVecVal* data, const svBitVecVal* enables) {
  if (eg < 0 || eg >= 64) {
    fail("register-file write to EG %d", eg);
    return;
  }
  uint8_t seen[16];
  for (unsigned byte = 0; byte < 16; ++byte) seen[byte] = static_cast<uint8_t>(data[byte / 4] >> (8 * (byte % 4)));
  uint16_t be = static_cast<uint16_t>(enables[0] & 0xFFFF);
  auto& queue = eg_queues_[eg];

  if (be == 0) ++empty_writes_;
  if (queue.empty()) {
    fail("unexpected register-file write to EG %d (v%d) with enables 0x%04x", eg, eg / 2, be);
    return;
  }
  QueuedWrite queue_entry = queue.front();
  if (!queue_entry.prologue) golden_write(queue_entry.index, eg, be, seen);
  const kdy::EgWrite& expected = queue_entry.write;
  uint32_t insn = queue_entry.insn;
  size_t index = queue_entry.index;
  queue.pop_front();
  ++writes_checked_;
  if (!queue_entry.prologue) {
    timeline_.first_write.emplace(index, cycle);
    timeline_.last_write[index] = cycle;
    ++timeline_.write_count[index];
    if (program_.measure) timeline_.writes.push_back({index, cycle});
  }
  // A mask result may leave out bytes whose bits are all inactive
  bool enables_match = expected.be == be;
  if (queue_entry.mask_result) enables_match = (be & ~expected.be) == 0 && (queue_entry.required & ~be) == 0;
  if (!enables_match) {
    fail("EG %d write enables 0x%04x, expected 0x%04x (insn 0x%08x, step %zu)", eg, be, expected.be, insn, index);
    return;
  }
  for (unsigned byte = 0; byte < 16; ++byte) {
    if (!(be >> byte & 1)) continue;
    if ((seen[byte] ^ expected.data[byte]) & expected.known[byte]) {
      fail("EG %d byte %u is 0x%02x, expected 0x%02x (known 0x%02x, insn 0x%08x, step %zu)", eg, byte, seen[byte],
           expected.data[byte], expected.known[byte], insn, index);
      return;
    }
  }
}

void Bench::tick() {
  drive();
  top_.clk_i = 0;
  top_.eval();
  if (trace_) trace_->dump(cycle * 10);
  sample();
  top_.clk_i = 1;
  top_.eval();
  if (trace_) trace_->dump(cycle * 10 + 5);
  ++cycle;
  check_design_errors();
}

// An error limit above one lets a run go on past a failed assertion or
// $error, so every one of them is counted as a harness error here.
void Bench::check_design_errors() {
  int count = Verilated::threadContextp()->errorCount();
  if (count <= design_errors_) return;
  fail("%d assertion failures or $error calls in the design and its checkers", count - design_errors_);
  design_errors_ = count;
}

void Bench::drive_idle() {
  top_.dsp_valid_i = 0;
  top_.dsp_insn_i = 0;
  top_.dsp_rs1_i = 0;
  top_.dsp_rs2_i = 0;
  top_.kill_i = 0;
  top_.rsp_ready_i = 0;
  top_.qry_valid_i = 0;
  top_.ptw_req_ready_i = 0;
  top_.ptw_rsp_valid_i = 0;
  top_.m_axi_arready_i = 0;
  top_.m_axi_awready_i = 0;
  top_.m_axi_wready_i = 0;
  top_.m_axi_rvalid_i = 0;
  top_.m_axi_bvalid_i = 0;
}

void Bench::check_reset_outputs() {
  if (top_.dsp_ready_o || top_.rsp_valid_o || top_.ptw_req_valid_o || top_.m_axi_awvalid_o ||
      top_.m_axi_wvalid_o || top_.m_axi_bready_o || top_.m_axi_arvalid_o || top_.m_axi_rready_o ||
      top_.berr_valid_o)
    fail("a valid or ready output is high during reset");
}

void Bench::clear_state() {
  axi_.reset();
  walker_.reset();
  expect_.clear();
  shape_.clear();
  for (auto& queue : eg_queues_) queue.clear();
  responses_.clear();
  cover_.clear();
  memory_pending_ = 0;
  memory_flushed_ = 0;
  offering_ = false;
  trapped_ = false;
  kill_now_ = false;
  last_rsp_valid_ = false;
  query_ = Query();
  in_prologue_ = !program_.prologue.empty();
  gap_ = 0;

  // The model restarts from the memory that the bus left behind
  model_memory_ = slave_memory_;
  model_.reset(new kdy::Model(model_memory_, table_));
  model_->reset();
  prefetch_.reset(model_->kdypf());
}

// Let the prefetch check know every page table that the walker has answered from
void Bench::change_table(const Mapping& mapping) {
  apply_mapping(table_, mapping);
  prefetch_.table_changed();
}

void Bench::reset_sequence(unsigned length) {
  std::printf("[tb] reset for %u cycles at cycle %llu\n", length, static_cast<unsigned long long>(cycle));
  timeline_.resets.push_back(cycle);
  for (unsigned index = 0; index < length; ++index) {
    drive_idle();
    top_.rst_ni = 0;
    top_.clk_i = 0;
    top_.eval();
    check_reset_outputs();
    if (trace_) trace_->dump(cycle * 10);
    top_.clk_i = 1;
    top_.eval();
    check_reset_outputs();
    if (trace_) trace_->dump(cycle * 10 + 5);
    ++cycle;
    check_design_errors();
  }
  clear_state();
  top_.rst_ni = 1;
  first_after_reset_ = true;
}

const Step* Bench::next_step() const {
  const auto& list = in_prologue_ ? program_.prologue : program_.steps;
  return pc_ < list.size() ? &list[pc_] : nullptr;
}

bool Bench::dispatch_allowed() {
  const Step* step = next_step();
  if (!step || trapped_) return false;
  if (first_after_reset_) return program_.dispatch_after_reset;
  if (gap_ > 0) {
    --gap_;
    return false;
  }
  if (step->drain && !responses_.empty()) return false;
  if (step->settle && !(everything_done() && top_.idle_o)) return false;

  // Wait for the response of the named step and the cycles after it
  if (step->hold_step >= 0 && !in_prologue_) {
    auto response = timeline_.response.find(static_cast<size_t>(step->hold_step));
    if (response == timeline_.response.end() || cycle < response->second + 1 + step->hold_cycles) return false;
  }

  // Note the first cycle in which only a full queue holds the step back
  if (!in_prologue_) timeline_.wanted.emplace(pc_, cycle);
  if (!top_.dsp_ready_o) return false;

  // Change the page table only once older translations are complete
  if (step->drain && !applied_table_) {
    for (const Mapping& mapping : step->table) change_table(mapping);
    applied_table_ = true;
  }
  return true;
}

void Bench::drive() {
  top_.kill_i = 0;
  if (kill_now_) top_.kill_i = 1;

  // Offer the next instruction only while the queue has room
  if (!offering_ && !kill_now_ && dispatch_allowed()) offering_ = true;
  top_.dsp_valid_i = offering_;
  if (offering_) {
    const kdy::Dispatch& dispatch = next_step()->dispatch;
    top_.dsp_insn_i = dispatch.insn;
    top_.dsp_rs1_i = dispatch.rs1;
    top_.dsp_rs2_i = dispatch.rs2;
    top_.dsp_priv_i = dispatch.priv;
    top_.dsp_xlate_i = dispatch.xlate;
    top_.dsp_asid_i = dispatch.asid;
    top_.dsp_sum_i = dispatch.sum;
    top_.dsp_mxr_i = dispatch.mxr;
    top_.dsp_frm_i = dispatch.frm;
  }

  top_.rsp_ready_i = options_.fixed || random_() % 10 < 7;
  issue_query();
  axi_.drive();
  walker_.drive();
}

// Bytes of a mask result that hold an active element
uint16_t Bench::active_mask_bytes(uint32_t insn, unsigned eg) const {
  unsigned funct6 = insn >> 26;
  bool carry = funct6 == 0x11 || funct6 == 0x13;
  bool masked = !(insn >> 25 & 1) && !carry;
  unsigned half = eg & 1;
  uint16_t required = 0;
  for (unsigned byte = 0; byte < 16; ++byte) {
    for (unsigned bit = 0; bit < 8; ++bit) {
      uint64_t element = (half * 16 + byte) * 8 + bit;
      if (element < model_->vstart() || element >= model_->vl()) continue;
      unsigned mask_byte = static_cast<unsigned>(element / 8);
      bool known = model_->vreg_known(0)[mask_byte] >> bit & 1;
      bool enabled = model_->vreg(0)[mask_byte] >> bit & 1;
      if (!masked || (known && enabled)) required |= static_cast<uint16_t>(1u << byte);
    }
  }
  return required;
}

bool Bench::is_mask_result(uint32_t insn) {
  unsigned funct3 = insn >> 12 & 7;
  unsigned funct6 = insn >> 26;
  unsigned vs1 = insn >> 15 & 31;
  bool vector = (insn & 0x7F) == 0x57;
  bool integer = vector && (funct3 == 0 || funct3 == 3 || funct3 == 4);
  if (integer) return funct6 == 0x11 || funct6 == 0x13 || (funct6 >= 0x18 && funct6 <= 0x1F);

  // Mask-logical instructions and vmsbf, vmsif and vmsof
  bool mask_vv = vector && funct3 == 2;
  return mask_vv && ((funct6 >= 0x18 && funct6 <= 0x1F) || (funct6 == 0x14 && vs1 >= 1 && vs1 <= 3));
}

// Hold the model to the verdict that a directed test gives for a step
void Bench::check_verdict(const Step& step, const kdy::Outcome& outcome) const {
  if (step.verdict == Verdict::ANY) return;
  bool illegal = outcome.rsp.kind == kdy::RSP_TRAP && outcome.rsp.cause == 2;
  if (illegal == (step.verdict == Verdict::ILLEGAL)) return;
  fail("step %zu (0x%08x): the test expects %s, but the model finds it %s %s", pc_, step.dispatch.insn,
       step.verdict == Verdict::ILLEGAL ? "an illegal-instruction trap" : "execution",
       illegal ? "illegal:" : "legal", illegal ? model_->illegal_reason().c_str() : "");
}

void Bench::accept_dispatch() {
  const Step& step = *next_step();
  bool mask_result = is_mask_result(step.dispatch.insn);
  std::vector<uint16_t> required(64, 0);
  if (mask_result)
    for (unsigned eg = 0; eg < 64; ++eg) required[eg] = active_mask_bytes(step.dispatch.insn, eg);
  cover_.before(*model_);
  kdy::Outcome outcome = model_->dispatch(step.dispatch);
  cover_.dispatch(step.dispatch, *model_, outcome);
  if (program_.observe && !in_prologue_) program_.observe(pc_, step.dispatch, outcome);
  ++serial_;
  if (!outcome.flushed) check_verdict(step, outcome);
  bool memory = is_vector_memory(step.dispatch.insn);
  if (!outcome.flushed) {
    PendingResponse pending;
    pending.rsp = outcome.rsp;
    pending.insn = step.dispatch.insn;
    pending.prologue = in_prologue_;
    pending.index = pc_;
    pending.memory = memory;
    if (outcome.rsp.kind == kdy::RSP_TRAP && outcome.rsp.cause == 2) pending.reason = model_->illegal_reason();
    if (outcome.prefetch_flush)
      pending.flush_epoch = prefetch_.flush((step.dispatch.insn & 0x7F) == 0x73 && (step.dispatch.insn >> 12 & 7) == 0,
                                            model_->kdypf());
    if (outcome.trains) prefetch_.train(pc_, in_prologue_, outcome.training);
    responses_.push_back(pending);
    if (memory) ++memory_pending_;
#ifndef KDY_TB_GATE
    for (const kdy::EgWrite& write : outcome.writes)
      eg_queues_[write.eg & 63].push_back(
          {write, step.dispatch.insn, pc_, in_prologue_, mask_result, required[write.eg & 63]});
#endif
    unsigned field_bytes = element_bytes(step.dispatch.insn, model_->vtype());
    if (memory && is_element_access(step.dispatch.insn))
      expect_.keep_order(serial_, field_bytes, shaped_ || !descending_stride(step.dispatch.insn, step.dispatch.rs2));
    if (memory && shaped_) shape_.expect(serial_, pc_, in_prologue_, step.dispatch.insn, field_bytes, outcome.accesses);
    for (const kdy::MemAccess& access : outcome.accesses) expect_.add(access, serial_, step.dispatch.priv != 0);
    if (memory && !outcome.accesses.empty()) memory_accepted_now_ = true;
    if (!in_prologue_) step_of_serial_[serial_] = pc_;
    if (!in_prologue_) timeline_.dispatch.emplace(pc_, cycle);
  } else if (memory) {
    // A flushed access waits for translation in the queue until the kill
    ++memory_flushed_;
  }
  if (options_.verbose)
    std::printf("[tb] cycle %llu: dispatch step %zu%s insn 0x%08x rs1 0x%llx rs2 0x%llx%s\n",
                static_cast<unsigned long long>(cycle), pc_, in_prologue_ ? " of the prologue" : "", step.dispatch.insn,
                static_cast<unsigned long long>(step.dispatch.rs1), static_cast<unsigned long long>(step.dispatch.rs2),
                outcome.flushed ? " (flushed)" : "");
  offering_ = false;
  applied_table_ = false;
  gap_ = options_.fixed ? 0 : (random_() % 4 == 0 ? random_() % 12 : 0);
  ++pc_;
  if (in_prologue_ && pc_ >= program_.prologue.size()) {
    in_prologue_ = false;
    pc_ = resume_pc_;
  }

  // Replace the random gap when the next step asks for its own
  const Step* following = next_step();
  if (following && following->gap >= 0) gap_ = static_cast<unsigned>(following->gap);
  if (!in_prologue_ && pc_ > 0 && pc_ % 100 == 0)
    std::printf("[tb] dispatched step %zu of %zu at cycle %llu\n", pc_, program_.steps.size(),
                static_cast<unsigned long long>(cycle));
}

void Bench::accept_response() {
  kdy::Response seen;
  seen.kind = static_cast<kdy::RspKind>(top_.rsp_kind_o);
  seen.scalar = top_.rsp_scalar_o;
  seen.fflags = top_.rsp_fflags_o;
  seen.vxsat = top_.rsp_vxsat_o;
  seen.cause = top_.rsp_cause_o;
  seen.tval = top_.rsp_tval_o;
  seen.vstart = top_.rsp_vstart_o;
  if (responses_.empty()) {
    fail("response with no instruction outstanding (kind %u)", seen.kind);
    return;
  }
  PendingResponse pending = responses_.front();
  responses_.pop_front();
  if (pending.memory) --memory_pending_;
  if (pending.flush_epoch != SIZE_MAX) prefetch_.flush_done(pending.flush_epoch);
  ++responses_checked_;
  if (!pending.prologue) timeline_.response.emplace(pending.index, cycle);
  if (!pending.prologue) golden_response(pending.index, seen);
  const kdy::Response& want = pending.rsp;
  if (options_.verbose)
    std::printf("[tb] cycle %llu: response kind %u to insn 0x%08x\n", static_cast<unsigned long long>(cycle),
                seen.kind, pending.insn);

  bool match = seen.kind == want.kind && seen.fflags == want.fflags && seen.vxsat == want.vxsat;
  if (want.kind == kdy::RSP_SCALAR) match = match && seen.scalar == want.scalar;
  if (want.kind == kdy::RSP_TRAP)
    match = match && seen.cause == want.cause && seen.tval == want.tval && seen.vstart == want.vstart;
  cover_.response(match);
  // Stop at an unexpected trap, because the core model has no kill to send
  if (seen.kind == kdy::RSP_TRAP && want.kind != kdy::RSP_TRAP) diverged_ = true;
  if (!match)
    fail("response to 0x%08x (step %zu): kind %u scalar 0x%llx cause %u tval 0x%llx vstart %u vxsat %u, expected "
         "kind %u scalar 0x%llx cause %u tval 0x%llx vstart %u vxsat %u",
         pending.insn, pending.index, seen.kind, static_cast<unsigned long long>(seen.scalar), seen.cause,
         static_cast<unsigned long long>(seen.tval), seen.vstart, seen.vxsat, want.kind,
         static_cast<unsigned long long>(want.scalar), want.cause, static_cast<unsigned long long>(want.tval),
         want.vstart, want.vxsat);
  if (!match && !pending.reason.empty()) std::printf("[tb] the model finds it illegal: %s\n", pending.reason.c_str());
  if (want.kind != kdy::RSP_TRAP) return;

  // Plan the kill and where the program resumes
  ++traps_;
  trapped_ = true;
  kill_wait_ = 1 + random_() % 20;
  restart_prologue_ = pending.prologue;
  restart_pc_ = pending.index + 1;
  if (want.cause == 13 || want.cause == 15) {
    for (auto fix = program_.fixes.begin(); fix != program_.fixes.end(); ++fix) {
      if (want.tval < fix->va || want.tval >= fix->va + page_bytes(fix->size)) continue;
      change_table(*fix);
      program_.fixes.erase(fix);
      restart_pc_ = pending.index;
      ++restarts_;
      break;
    }
  }
}

// Take the program's ready patterns, with any channel the command line names
Backpressure Bench::backpressure() const {
  Backpressure result = program_.backpressure;
  for (const auto& [channel, mode] : options_.ready) {
    if (channel == "ar") result.ar = mode;
    if (channel == "aw") result.aw = mode;
    if (channel == "w") result.w = mode;
  }
  return result;
}

bool Bench::quiet() const {
  return memory_pending_ == 0 && memory_flushed_ == 0 && expect_.empty() && !axi_.demand_outstanding() && walker_.idle();
}

// Pick a listed line whose store still waits for B, in half of the cycles
// that have one, or return 0
uint64_t Bench::aimed_line() {
  if (program_.query_lines.empty()) return 0;
  std::vector<uint64_t> waiting;
  for (uint64_t line : program_.query_lines)
    if (expect_.store_line_busy(line)) waiting.push_back(line / LINE_BYTES * LINE_BYTES);
  if (waiting.empty() || random_() % 2) return 0;
  return waiting[random_() % waiting.size()];
}

void Bench::issue_query() {
  top_.qry_valid_i = 0;
  next_query_ = Query();
  if (uint64_t line = aimed_line()) {
    next_query_.aimed = true;
    send_query(line + random_() % LINE_BYTES);
    return;
  }
  if (std::uniform_real_distribution<double>(0, 1)(random_) >= program_.query_rate) return;

  // Aim at a busy line half of the time
  uint64_t address;
  const auto& lines = expect_.busy_lines();
  if (!lines.empty() && random_() % 2) {
    auto line = lines.begin();
    std::advance(line, random_() % lines.size());
    address = line->first * LINE_BYTES + random_() % LINE_BYTES;
  } else {
    address = random_() % 2 ? PLAIN_BASE + random_() % PLAIN_SIZE : 0x2000000000ull + random_() % 0x100000;
  }
  send_query(address);
}

void Bench::send_query(uint64_t address) {
  next_query_.size = static_cast<unsigned>(random_() % 4);
  next_query_.address = address & ~((1ull << next_query_.size) - 1);
  next_query_.active = true;
  top_.qry_valid_i = 1;
  top_.qry_addr_i = next_query_.address;
  top_.qry_size_i = next_query_.size;
  top_.qry_store_i = random_() % 2;
}

// Register-file writes of an AES instruction that have not been seen yet
bool Bench::aes_writes_due() const {
  constexpr uint32_t OPCODE_VECTOR_CRYPTO = 0x77;
  for (const auto& queue : eg_queues_)
    for (const QueuedWrite& entry : queue)
      if (!entry.prologue && (entry.insn & 0x7F) == OPCODE_VECTOR_CRYPTO) return true;
  return false;
}

void Bench::check_idle() {
  bool outstanding = !responses_.empty() || !expect_.empty() || axi_.bursts_outstanding() || !walker_.idle();
  for (const auto& queue : eg_queues_) outstanding = outstanding || !queue.empty();
  if (top_.idle_o && outstanding) fail("idle_o is high while work is outstanding");
  if (top_.idle_o) prefetch_.idle();
}

bool Bench::everything_done() const {
  if (!responses_.empty() || !expect_.empty() || axi_.bursts_outstanding() || !walker_.idle() || offering_ ||
      trapped_)
    return false;
  for (const auto& queue : eg_queues_)
    if (!queue.empty()) return false;
  return true;
}

void Bench::report_hang() const {
  if (!responses_.empty())
    std::printf("[tb] oldest response due: insn 0x%08x, step %zu%s\n", responses_.front().insn,
                responses_.front().index, responses_.front().prologue ? " of the prologue" : "");
  std::printf("[tb] %zu bus bytes expected, %zu busy lines, bursts %s, %zu prefetches outstanding, walker %s, "
              "dsp_ready_o %u, idle_o %u\n",
              expect_.pending(), expect_.busy_lines().size(), axi_.bursts_outstanding() ? "outstanding" : "none",
              prefetch_.outstanding(), walker_.idle() ? "idle" : "busy", top_.dsp_ready_o, top_.idle_o);
  for (unsigned eg = 0; eg < 64; ++eg)
    if (!eg_queues_[eg].empty())
      std::printf("[tb] EG %u waits for %zu writes, the first from insn 0x%08x, step %zu\n", eg,
                  eg_queues_[eg].size(), eg_queues_[eg].front().insn, eg_queues_[eg].front().index);
}

// Hand the cycles of each step to the test's measurement
void Bench::measure() {
  for (const auto& entry : axi_.last_read_beat()) {
    auto step = step_of_serial_.find(entry.first);
    if (step != step_of_serial_.end()) timeline_.last_read_beat[step->second] = entry.second;
  }
  for (const auto& entry : axi_.last_write_response()) {
    auto step = step_of_serial_.find(entry.first);
    if (step != step_of_serial_.end()) timeline_.last_write_response[step->second] = entry.second;
  }
  timeline_.bus = axi_.events();
  timeline_.walks = walker_.requests();
  timeline_.prefetch_reads = prefetch_.reads();
  timeline_.trainings = prefetch_.trainings();
  timeline_.prefetch = prefetch_.counts();
  timeline_.error_reports = prefetch_.error_reports();
  std::string problem = program_.measure(timeline_);
  if (!problem.empty()) fail("%s", problem.c_str());
}

bool Bench::finished() const {
  return !in_prologue_ && pc_ >= program_.steps.size() && reset_points_.empty() && everything_done();
}

void Bench::sample() {
  if (first_after_reset_ && !top_.dsp_ready_o) fail("dsp_ready_o is low in the first cycle after reset");
  check_idle();
  bool quiet_before = quiet();
  memory_accepted_now_ = false;

  // Check the answer to the previous query
  if (query_.active) {
    bool hit = top_.qry_hit_o;
    if (query_.must_hit && !hit)
      fail("query of 0x%llx size %u missed a busy line", static_cast<unsigned long long>(query_.address), query_.size);
    if (query_.must_miss && hit)
      fail("query of 0x%llx size %u hit with no vector memory instruction pending",
           static_cast<unsigned long long>(query_.address), query_.size);
  }

  // Check that a stalled response holds
  kdy::Response rsp;
  rsp.kind = static_cast<kdy::RspKind>(top_.rsp_kind_o);
  rsp.scalar = top_.rsp_scalar_o;
  rsp.cause = top_.rsp_cause_o;
  rsp.tval = top_.rsp_tval_o;
  rsp.vstart = top_.rsp_vstart_o;
  rsp.fflags = top_.rsp_fflags_o;
  rsp.vxsat = top_.rsp_vxsat_o;

  // Compare only the fields that the kind gives a meaning to
  bool changed = rsp.kind != last_rsp_.kind || rsp.fflags != last_rsp_.fflags || rsp.vxsat != last_rsp_.vxsat;
  if (rsp.kind == kdy::RSP_SCALAR) changed = changed || rsp.scalar != last_rsp_.scalar;
  if (rsp.kind == kdy::RSP_TRAP)
    changed = changed || rsp.cause != last_rsp_.cause || rsp.tval != last_rsp_.tval || rsp.vstart != last_rsp_.vstart;
  if (last_rsp_valid_ && (!top_.rsp_valid_o || changed))
    fail("response changed before it was accepted: valid %u kind %u->%u scalar 0x%llx->0x%llx cause %u->%u",
         top_.rsp_valid_o, last_rsp_.kind, rsp.kind, static_cast<unsigned long long>(last_rsp_.scalar),
         static_cast<unsigned long long>(rsp.scalar), last_rsp_.cause, rsp.cause);
  last_rsp_valid_ = top_.rsp_valid_o && !top_.rsp_ready_i;
  last_rsp_ = rsp;

  // Collect the register-file writes of this edge
#ifndef KDY_TB_GATE
  if (vrf_scope_) {
    svSetScope(vrf_scope_);
    kdy_tb_vrf_sample();
  }
#endif

  axi_.sample();
  walker_.sample();
  axi_.check_reports();

  if (first_after_reset_ && resets_done_ > 0 && top_.dsp_valid_i && top_.dsp_ready_o)
    cover_.hit(COVER_DISPATCH_AFTER_RESET);
  if (top_.dsp_valid_i && top_.dsp_ready_o) accept_dispatch();
  if (top_.rsp_valid_o && top_.rsp_ready_i) accept_response();

  if (top_.kill_i) {
    model_->kill();
    memory_flushed_ = 0;
    ++kills_;
    if (!expect_.empty() || axi_.demand_outstanding()) ++busy_kills_;
    size_t chunk_reads = axi_.chunk_reads_outstanding();
    bool aes_due = aes_writes_due();
    if (chunk_reads) ++chunk_read_kills_;
    if (aes_due) ++aes_kills_;
    if (options_.verbose)
      std::printf("[tb] cycle %llu: kill with %zu chunk reads and %zu writes outstanding%s\n",
                  static_cast<unsigned long long>(cycle), chunk_reads, axi_.writes_outstanding(),
                  aes_due ? ", AES writes due" : "");
    kill_now_ = false;
    trapped_ = false;
    in_prologue_ = restart_prologue_;
    pc_ = restart_pc_;
    if (in_prologue_ && pc_ >= program_.prologue.size()) {
      in_prologue_ = false;
      pc_ = resume_pc_;
    }
  } else if (trapped_ && !offering_ && kill_wait_ > 0 && --kill_wait_ == 0) {
    kill_now_ = true;
  }

  // Decide what the next query answer must be
  query_ = next_query_;
  if (query_.active) {
    query_.must_hit = memory_accepted_now_ || expect_.line_busy(query_.address);
    // A load line may hit until its data is in the register file, so a miss is
    // required only once no register write is still expected
    bool writes_due = false;
    for (const auto& queue : eg_queues_) writes_due = writes_due || !queue.empty();
#ifdef KDY_TB_GATE
    // A netlist shows no register-file write, so a load may still be writing
    // back until idle_o rises
    writes_due = writes_due || !top_.idle_o;
#endif
    query_.must_miss = quiet_before && quiet() && !writes_due && !memory_accepted_now_ && !top_.dsp_valid_i;
    if (query_.must_hit) ++busy_queries_;
    if (query_.must_hit && query_.aimed) ++aimed_queries_[query_.address / LINE_BYTES];
    if (query_.must_miss) ++quiet_queries_;
  }
  first_after_reset_ = false;
}

int Bench::run() {
  if (options_.trace) {
    Verilated::traceEverOn(true);
    trace_.reset(new VerilatedVcdC);
    top_.trace(trace_.get(), 99);
    std::string name = options_.test + "_" + std::to_string(options_.seed) + ".vcd";
    trace_->open(name.c_str());
  }

  std::printf("[tb] test %s seed %llu memory %s: %zu steps, %zu in the prologue\n", options_.test.c_str(),
              static_cast<unsigned long long>(options_.seed),
              options_.cold ? (options_.warm ? "cold, every line warm" : "cold") : options_.fixed ? "fixed" : "random",
              program_.steps.size(), program_.prologue.size());
  if (options_.prefetch > 0)
    std::printf("[tb] the prologue enables the prefetcher over all of memory at distance %d\n", options_.prefetch);
#ifdef KDY_TB_GATE
  std::printf("[tb] netlist run: register-file writes are not seen, only responses, bus traffic and memory\n");
#endif
  // Give the asynchronous reset a falling edge to act on
  top_.clk_i = 1;
  drive_idle();
  top_.rst_ni = 1;
  top_.eval();
  top_.rst_ni = 0;
  top_.eval();
  reset_sequence(4);

  unsigned idle_wait = 0;
  while (error_count() < max_errors) {
    tick();
    if (Verilated::gotFinish()) {
      fail("the design called $finish or $stop");
      break;
    }
    if (cycle > options_.watchdog) {
      fail("watchdog expired at step %zu with %zu responses outstanding", pc_, responses_.size());
      report_hang();
      break;
    }
    if (diverged_) {
      std::printf("[tb] the unit trapped where the model did not, so the rest of the program is not run\n");
      break;
    }

    // Reset at the planned steps
    if (!reset_points_.empty() && !in_prologue_ && pc_ >= reset_points_.front()) {
      if (reset_delay_ < 0) reset_delay_ = static_cast<int>(random_() % 40);
      bool ready = false;
      if (program_.reset_when_idle) {
        ready = everything_done() && top_.idle_o;
      } else if (program_.reset_on_prefetch) {
        // Wait for a prefetch read in flight, but not for ever
        ready = (reset_delay_ == 0 && prefetch_.outstanding() > 0) || ++reset_wait_ > PREFETCH_RESET_WAIT;
        if (reset_delay_ > 0) --reset_delay_;
      } else {
        ready = reset_delay_-- == 0;
      }
      if (ready && !offering_) {
        reset_points_.erase(reset_points_.begin());
        reset_delay_ = -1;
        reset_wait_ = 0;
        resume_pc_ = trapped_ && !restart_prologue_ ? restart_pc_ : pc_;
        ++resets_done_;
        if (!responses_.empty() || !expect_.empty() || axi_.bursts_outstanding()) cover_.hit(COVER_RESET_IN_TRAFFIC);
        reset_sequence(2 + random_() % 5);
        pc_ = in_prologue_ ? 0 : resume_pc_;
      }
    }

    if (finished()) {
      if (top_.idle_o) break;
      if (++idle_wait > 200) {
        fail("idle_o did not rise at the end");
        break;
      }
    }
  }

  // Hold idle_o high for the cycles that the program asks for once it rose at the end
  if (program_.idle_hold && finished() && top_.idle_o) {
    for (unsigned wait = 1; wait <= program_.idle_hold && error_count() < max_errors; ++wait) {
      tick();
      if (!top_.idle_o) {
        fail("idle_o fell %u cycles after it rose at the end", wait);
        break;
      }
    }
  }

  // Give late bus error reports time to arrive
  for (unsigned wait = 0; wait < 20 && error_count() < max_errors; ++wait) tick();

  // Check the end state
  if (!model_memory_.equal(slave_memory_, &first_difference_))
    fail("memory differs from the model at 0x%llx", static_cast<unsigned long long>(first_difference_));
  if (axi_.reports_pending()) fail("%zu bus error reports are missing", axi_.reports_pending());
  if (program_.paired_errors && axi_.paired_cycles() == 0) fail("no R and B error met in one cycle");
  if (quiet_queries_ < static_cast<size_t>(program_.min_quiet_queries))
    fail("only %zu queries were made while quiet", quiet_queries_);
  if (busy_queries_ < static_cast<size_t>(program_.min_busy_queries))
    fail("only %zu queries were made to busy lines", busy_queries_);
  if (restarts_ < static_cast<size_t>(program_.min_restarts))
    fail("only %zu faults were restarted from vstart", restarts_);
  if (walker_.walks() < static_cast<size_t>(program_.min_walks)) fail("only %zu walks were made", walker_.walks());
  if (busy_kills_ < static_cast<size_t>(program_.min_busy_kills))
    fail("only %zu kills came while bus traffic was outstanding", busy_kills_);
  if (chunk_read_kills_ < static_cast<size_t>(program_.min_chunk_read_kills))
    fail("only %zu kills came while chunk reads of a misaligned access were outstanding", chunk_read_kills_);
  if (aes_kills_ < static_cast<size_t>(program_.min_aes_kills))
    fail("only %zu kills came while AES register writes were still due", aes_kills_);
  size_t aimed_total = 0;
  for (uint64_t line : program_.query_lines) {
    auto found = aimed_queries_.find(line / LINE_BYTES);
    if (found == aimed_queries_.end())
      fail("no query met line 0x%llx while its store waited for B", static_cast<unsigned long long>(line));
    else
      aimed_total += found->second;
  }
#ifndef KDY_TB_GATE
  if (!vrf_scope_) fail("the register-file monitor is not bound");
#endif
  if (program_.measure) measure();
  if (shaped_) shape_.finish();
  check_design_errors();
  if (!golden_finish(slave_memory_)) fail("the golden results were not written");
  if (trace_) trace_->close();

  std::printf("[tb] %zu responses, %zu register writes (%zu more with no byte enabled), %zu traps, %zu kills, %zu walks, %zu bus errors, "
              "%zu resets, %zu busy and %zu quiet queries in %llu cycles\n",
              responses_checked_, writes_checked_, empty_writes_, traps_, kills_, walker_.walks(), axi_.errors_injected(),
              resets_done_, busy_queries_, quiet_queries_, static_cast<unsigned long long>(cycle));
  if (program_.min_busy_kills)
    std::printf("[tb] %zu of %zu kills came while bus traffic was outstanding\n", busy_kills_, kills_);
  if (program_.min_chunk_read_kills)
    std::printf("[tb] %zu of %zu kills came while chunk reads were outstanding\n", chunk_read_kills_, kills_);
  if (program_.min_aes_kills)
    std::printf("[tb] %zu of %zu kills came while AES register writes were due\n", aes_kills_, kills_);
  if (!program_.query_lines.empty())
    std::printf("[tb] %zu queries met %zu listed lines while their stores waited for B\n", aimed_total,
                program_.query_lines.size());
  const PrefetchCounts& counts = prefetch_.counts();
  std::printf("[tb] prefetch: %zu training loads, %zu candidate lines, %llu reads, %llu beats, %llu and %llu error "
              "reports with and without the flag, %llu of %llu demand lines prefetched first\n",
              prefetch_.trainings().size(), prefetch_.candidates(), static_cast<unsigned long long>(counts.reads),
              static_cast<unsigned long long>(counts.beats), static_cast<unsigned long long>(counts.error_reports),
              static_cast<unsigned long long>(counts.demand_error_reports),
              static_cast<unsigned long long>(counts.demand_lines_prefetched),
              static_cast<unsigned long long>(counts.demand_lines));
  cover_.report();
  int total = error_count();
  std::printf("[tb] %s %s seed %llu (%d errors)\n", total ? "FAIL" : "PASS", options_.test.c_str(),
              static_cast<unsigned long long>(options_.seed), total);
  return total ? 1 : 0;
}

Options parse(int argc, char** argv) {
  Options options;
  for (int index = 1; index < argc; ++index) {
    std::string argument = argv[index];
    auto value = [&]() -> std::string {
      if (index + 1 >= argc) {
        std::fprintf(stderr, "missing value after %s\n", argument.c_str());
        std::exit(2);
      }
      return argv[++index];
    };
    if (argument == "--test") {
      options.test = value();
    } else if (argument == "--seed") {
      options.seed = std::strtoull(value().c_str(), nullptr, 0);
    } else if (argument == "--mem") {
      std::string mode = value();
      if (mode != "fixed" && mode != "random" && mode != "cold") {
        std::fprintf(stderr, "--mem takes fixed, random or cold\n");
        std::exit(2);
      }
      options.fixed = mode != "random";
      options.cold = mode == "cold";
    } else if (argument == "--warm") {
      options.warm = true;
    } else if (argument == "--no-prefetch") {
      options.prefetch = -1;
    } else if (argument == "--prefetch") {
      options.prefetch = static_cast<int>(std::strtol(value().c_str(), nullptr, 0));
      if (options.prefetch < 1 || options.prefetch > 4) {
        std::fprintf(stderr, "--prefetch takes a distance from 1 to 4\n");
        std::exit(2);
      }
    } else if (argument == "--verbose") {
      options.verbose = true;
    } else if (argument == "--shape") {
      options.shape = true;
    } else if (argument == "--no-shape") {
      options.no_shape = true;
    } else if (argument == "--max-errors") {
      max_errors = static_cast<int>(std::strtol(value().c_str(), nullptr, 0));
    } else if (argument == "--trace") {
      options.trace = true;
    } else if (argument == "--cycles") {
      options.watchdog = std::strtoull(value().c_str(), nullptr, 0);
    } else if (argument == "--golden") {
      options.golden = value();
    } else if (argument == "--golden-result") {
      options.golden_result = value();
    } else if (argument == "--ready" || argument == "--ready-ar" || argument == "--ready-aw" ||
               argument == "--ready-w") {
      std::string mode = value();
      if (mode != "random" && mode != "toggle" && mode != "stall") {
        std::fprintf(stderr, "%s takes random, toggle or stall\n", argument.c_str());
        std::exit(2);
      }
      ReadyMode ready = mode == "toggle" ? ReadyMode::TOGGLE : mode == "stall" ? ReadyMode::STALL : ReadyMode::RANDOM;
      if (argument == "--ready") {
        for (const char* channel : {"ar", "aw", "w"}) options.ready[channel] = ready;
      } else {
        options.ready[argument.substr(8)] = ready;
      }
    } else if (argument == "--list") {
      for (const auto& entry : tests()) std::printf("%s\n", entry.first.c_str());
      std::exit(0);
    } else if (argument.rfind("+", 0) != 0) {
      std::fprintf(stderr, "unknown option %s\n", argument.c_str());
      std::exit(2);
    }
  }
  return options;
}

// Enable the prefetcher over all of memory as the first step of the
// prologue, so that it is enabled again after every reset. The random memory
// takes a distance from the seed, and --prefetch names one for any memory.
void enable_prefetch(Program& program, Options& options) {
  bool wanted = options.prefetch > 0 || (options.prefetch == 0 && !options.fixed);
  if (program.prefetch_off || !wanted) {
    options.prefetch = 0;
    return;
  }
  if (options.prefetch <= 0) {
    uint64_t mixed = (options.seed + 0x9E3779B97F4A7C15ull) * 0xBF58476D1CE4E5B9ull;
    options.prefetch = 1 + static_cast<int>((mixed ^ mixed >> 31) % 4);
  }
  Step step;
  step.dispatch.insn = enc::csr(csr_number::KDYPF, 1, 11, 0);
  step.dispatch.rs1 = kdy::kdypf_value(true, static_cast<unsigned>(options.prefetch), 40, 0);
  step.dispatch.priv = 3;
  program.prologue.insert(program.prologue.begin(), step);
}

}  // namespace
}  // namespace tb

// DPI entry points of the register-file monitor
extern "C" void kdy_tb_vrf_register() {
  if (tb::bench) tb::bench->register_scope();
}

extern "C" void kdy_tb_vrf_write(int eg, const svBitVecVal* data, const svBitVecVal* enables) {
  if (tb::bench) tb::bench->register_write(eg, data, enables);
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  tb::Options options = tb::parse(argc, argv);
  if (!options.golden.empty()) options.test = "golden";
  auto entry = tb::tests().find(options.test);
  if (options.golden.empty() && entry == tb::tests().end()) {
    std::fprintf(stderr, "unknown test '%s' (--list shows the tests)\n", options.test.c_str());
    return 2;
  }

  // Build the program from the seed
  tb::Random random(options.seed);
  tb::Builder builder(random);
  builder.stream_seed = options.seed;
  builder.init_registers();
  if (options.golden.empty())
    entry->second(builder);
  else
    tb::golden_load(builder, options.golden, options.golden_result.empty() ? "golden.result" : options.golden_result);

  // Measure targets only against the fixed-latency memory, or the cold one
  if (builder.program.fixed_memory || builder.program.cold_memory) {
    options.fixed = true;
    options.cold = builder.program.cold_memory;
  }
  if (builder.program.warm_lines) options.warm = true;
  tb::enable_prefetch(builder.program, options);

  tb::Bench bench_instance(options, builder.program);
  tb::bench = &bench_instance;
  int status = bench_instance.run();
  tb::bench = nullptr;

  // Write the coverage counters, to the file that +verilator+coverage+file+ names
#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write();
#endif
  return status;
}
