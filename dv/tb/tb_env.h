// Testbench bus and walker models
#ifndef TB_ENV_H
#define TB_ENV_H

#include <algorithm>
#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <unordered_map>
#include <vector>

#include "Vkdy_vpu.h"
#include "kdy_model.h"
#include "tb_program.h"

namespace tb {

extern uint64_t cycle;
void fail(const char* format, ...);
int error_count();

constexpr uint64_t LINE_BYTES = 64;

// Bytes that the model expects on the bus
struct ByteExpect {
  uint64_t serial = 0;
  bool privileged = false;
  uint8_t value = 0;
  uint64_t element = 0;
  unsigned field = 0;
  uint64_t pa = 0;
  uint32_t request = 0;
};

// Size-16 reads, element reads and write beats of one access
struct ShapeFigures {
  std::vector<uint64_t> full_reads;
  uint64_t element_reads = 0;
  std::vector<std::pair<uint64_t, uint16_t>> write_beats;
  bool operator==(const ShapeFigures& other) const {
    return full_reads == other.full_reads && element_reads == other.element_reads &&
           write_beats == other.write_beats;
  }
};

// Compares the bus transfers of each access with those of its line requests
class ShapeCheck {
 public:
  void expect(uint64_t serial, size_t step, bool prologue, uint32_t insn, unsigned field_bytes,
              const std::vector<kdy::MemAccess>& accesses);
  void read_transfer(const std::vector<ByteExpect>& transfer, uint64_t begin, unsigned bytes);
  void write_beat(const std::vector<ByteExpect>& taken, uint64_t container);
  void clear();
  void finish();

 private:
  struct Entry {
    size_t step = 0;
    bool prologue = false;
    uint32_t insn = 0;
    unsigned field_bytes = 1;
    ShapeFigures split, alone, seen;
    uint64_t other_reads = 0;
  };
  std::map<uint64_t, Entry> entries_;
  size_t checked_ = 0, split_only_ = 0, alone_only_ = 0, discarded_ = 0, empty_beats_ = 0;
  uint64_t full_reads_ = 0, element_reads_ = 0, write_beats_ = 0;
};

class Expectations {
 public:
  void add(const kdy::MemAccess& access, uint64_t serial, bool privileged);
  bool take(uint64_t pa, bool write, ByteExpect& expect);
  bool peek(uint64_t pa, bool write, size_t depth, ByteExpect& expect) const;
  void keep_order(uint64_t serial, unsigned field_bytes, bool by_address) {
    element_order_[serial] = {0, field_bytes, by_address};
  }
  void check_order(const std::vector<ByteExpect>& burst, const char* channel, uint64_t address);
  void check_read(const std::vector<ByteExpect>& transfer, uint64_t begin, unsigned bytes, unsigned size_bytes,
                  uint64_t address);
  void check_write(const std::vector<ByteExpect>& taken, uint64_t container);
  unsigned field_bytes(uint64_t serial) const {
    auto shape = shapes_.find(serial);
    return shape == shapes_.end() ? 1 : shape->second.field_bytes;
  }
  void release_line(uint64_t pa);
  void release_store_line(uint64_t pa);
  bool line_busy(uint64_t pa) const;
  bool store_line_busy(uint64_t pa) const { return store_lines_.count(pa / LINE_BYTES) != 0; }
  bool misaligned(uint64_t serial) const {
    auto shape = shapes_.find(serial);
    return shape != shapes_.end() && !shape->second.aligned;
  }
  bool empty() const { return pending_ == 0 && busy_lines_.empty(); }
  size_t pending() const { return pending_; }
  const std::unordered_map<uint64_t, int>& busy_lines() const { return busy_lines_; }
  void clear();

 private:
  std::unordered_map<uint64_t, std::deque<ByteExpect>> reads_, writes_;
  std::unordered_map<uint64_t, int> busy_lines_, store_lines_;
  struct Order {
    uint64_t highest = 0;
    unsigned field_bytes = 0;
    bool by_address = true;
  };
  std::unordered_map<uint64_t, Order> element_order_;

  // Data EEW of each access, and whether every active segment sits at a multiple of it
  struct Shape {
    unsigned field_bytes = 1;
    bool aligned = true;
  };
  std::unordered_map<uint64_t, Shape> shapes_;
  size_t pending_ = 0;
};

struct ErrorReport {
  uint64_t address = 0;
  bool write = false;
  bool prefetch = false;
};

// Holds every prefetch read to a live candidate line of the predictor
class PrefetchCheck {
 public:
  explicit PrefetchCheck(const kdy::PageTable& table) : table_(table) {}

  // Program order: resets, page-table changes, flushes and training loads
  void reset(uint64_t csr);
  void table_changed();
  size_t flush(bool sfence, uint64_t csr);
  void flush_done(size_t epoch);
  void train(size_t step, bool prologue, const kdy::PrefetchEvent& event);

  // Bus: a prefetch AR, a demand AR and its last beat, a prefetch beat
  void read(unsigned id, uint64_t address, unsigned length, unsigned size, unsigned prot, uint64_t shown);
  void demand_read(unsigned id, uint64_t address, const std::vector<ByteExpect>& wanted);
  void demand_done(unsigned id);
  void beat(uint8_t resp);
  void error_report(uint64_t address, bool write, bool prefetch);

  // Walks taken, and the last cycle in which idle_o was high
  void set_walks(const std::vector<std::pair<uint64_t, uint64_t>>* walks) { walks_ = walks; }
  void idle() { idle_cycle_ = cycle; }

  size_t outstanding() const { return outstanding_.size(); }
  const std::vector<PrefetchRead>& reads() const { return log_; }
  const std::vector<PrefetchTraining>& trainings() const { return trainings_; }
  const PrefetchCounts& counts() const { return counts_; }
  const std::vector<BusErrorReport>& error_reports() const { return reports_; }
  size_t candidates() const { return candidate_count_; }

 private:
  struct Candidate {
    size_t training = 0;
    unsigned index = 0;
    size_t epoch = 0;
    uint64_t translation_from = 0;
  };
  struct Version {
    uint64_t from = 0, to = UINT64_MAX;
    kdy::PageTable table;
  };
  enum class Match { NONE, LINE, PROT, REGION, IDLE, DEAD, YES };
  enum class Drop { NONE, MISS, PERMISSION, REGION, CANONICAL };

  Match match(const Candidate& candidate, uint64_t line, unsigned prot, uint64_t shown) const;
  Drop drop_reason(const Candidate& candidate) const;
  void note_holes(size_t matched);

  const kdy::PageTable& table_;
  std::vector<Version> versions_;
  std::vector<Candidate> candidates_;
  size_t next_ = 0;
  size_t candidate_count_ = 0;
  std::vector<uint64_t> epoch_csr_{kdy::kKdypfReset};
  std::vector<bool> epoch_sfence_{false};
  std::vector<bool> epoch_busy_{false};
  std::vector<uint64_t> epoch_end_{UINT64_MAX};
  uint64_t translation_from_ = 0;

  std::vector<PrefetchTraining> trainings_;
  std::vector<PrefetchRead> log_;
  std::deque<size_t> outstanding_;
  unsigned demand_ids_[16] = {};
  std::vector<size_t> pending_flushes_;
  uint64_t demand15_since_ = 0;
  bool after_demand15_ = false;
  std::unordered_map<uint64_t, uint64_t> prefetched_;
  std::unordered_map<uint64_t, uint64_t> demand_seen_;
  PrefetchCounts counts_;
  std::vector<BusErrorReport> reports_;
  const std::vector<std::pair<uint64_t, uint64_t>>* walks_ = nullptr;
  uint64_t idle_cycle_ = 0;
};

class AxiSlave {
 public:
  AxiSlave(Vkdy_vpu& top, kdy::Memory& memory, Expectations& expect, Random& random, bool fixed);
  void set_cold(bool cold, bool warm) {
    cold_ = cold;
    warm_ = warm;
  }
  void set_prefetch(PrefetchCheck* prefetch) { prefetch_ = prefetch; }
  void configure(double error_rate, bool paired, bool verbose) {
    error_rate_ = error_rate;
    paired_ = paired;
    verbose_ = verbose;
  }
  void set_slow_windows(const std::vector<SlowWindow>& windows) { windows_ = windows; }
  void set_backpressure(const Backpressure& backpressure) {
    ar_ready_.mode = backpressure.ar;
    aw_ready_.mode = backpressure.aw;
    w_ready_.mode = backpressure.w;
  }
  void set_shape(ShapeCheck* shape) { shape_ = shape; }
  void record_events(bool enable) { recording_ = enable; }
  const std::vector<BusEvent>& events() const { return events_; }
  void reset();
  void drive();
  void sample();
  void check_reports();
  bool idle() const { return reads_.empty() && writes_.empty() && reports_.empty(); }
  bool bursts_outstanding() const { return !reads_.empty() || !writes_.empty(); }
  size_t chunk_reads_outstanding() const;
  size_t writes_outstanding() const { return writes_.size(); }
  bool demand_outstanding() const {
    return !writes_.empty() ||
           std::any_of(reads_.begin(), reads_.end(), [](const ReadBurst& burst) { return !burst.prefetch; });
  }
  size_t errors_injected() const { return errors_injected_; }
  size_t paired_cycles() const { return paired_cycles_; }
  size_t reports_pending() const { return reports_.size(); }

  // Cycle of the last R beat and the last B response that carried a byte of each instruction
  const std::unordered_map<uint64_t, uint64_t>& last_read_beat() const { return last_read_beat_; }
  const std::unordered_map<uint64_t, uint64_t>& last_write_response() const { return last_write_response_; }

 private:
  struct ReadBurst {
    unsigned id = 0;
    uint64_t address = 0;
    unsigned length = 0;
    unsigned size = 0;
    bool privileged = false;
    uint64_t ready_at = 0;
    unsigned beat = 0;
    int error_beat = -1;
    uint8_t error_resp = 0;
    bool chunk = false;
    bool prefetch = false;
    uint64_t junk = 0;
  };
  struct WriteBurst {
    uint64_t address = 0;
    unsigned length = 0;
    bool privileged = false;
    unsigned beats = 0;
    uint64_t ready_at = 0;
    uint64_t data_at = 0;
    unsigned data_gap = 0;
    uint8_t resp = 0;
    std::vector<uint64_t> bytes;
    std::vector<uint64_t> serials;
  };
  struct ReadyPattern {
    ReadyMode mode = ReadyMode::RANDOM;
    bool level = false;
    unsigned remaining = 0;
  };
  struct AddressPayload {
    bool valid = false;
    unsigned id = 0;
    uint64_t address = 0;
    unsigned length = 0, size = 0, burst = 0, cache = 0, prot = 0, user = 0;
    bool operator!=(const AddressPayload& other) const {
      return id != other.id || address != other.address || length != other.length || size != other.size ||
             burst != other.burst || cache != other.cache || prot != other.prot || user != other.user;
    }
  };

  void check_address(const AddressPayload& payload, bool write);
  void record(Channel channel, uint64_t address, unsigned id = 0, bool last = false) {
    if (recording_) events_.push_back({channel, cycle, address, id, last});
  }
  void read_beat();
  void read_demand_beat(const ReadBurst& burst, uint64_t begin, uint64_t end);
  void write_beat();
  void write_response();
  uint8_t pick_error();
  bool ready_chance();
  bool pattern_ready(ReadyPattern& pattern);
  const SlowWindow* window_of(uint64_t address) const;
  unsigned latency(uint64_t address);
  unsigned read_latency(uint64_t address);
  ReadBurst open_burst(const AddressPayload& ar);
  void accept_prefetch(const AddressPayload& ar);
  unsigned data_gap(unsigned limit);

  Vkdy_vpu& top_;
  kdy::Memory& memory_;
  Expectations& expect_;
  Random& random_;
  bool fixed_;
  double error_rate_ = 0.0;
  bool paired_ = false;
  bool verbose_ = false;
  std::vector<SlowWindow> windows_;
  ReadyPattern ar_ready_, aw_ready_, w_ready_;
  ShapeCheck* shape_ = nullptr;
  PrefetchCheck* prefetch_ = nullptr;
  bool cold_ = false, warm_ = false;
  std::unordered_map<uint64_t, uint64_t> warm_at_;

  std::deque<ReadBurst> reads_;
  std::deque<WriteBurst> writes_;
  std::deque<ErrorReport> reports_;
  std::unordered_map<uint64_t, int> reading_, writing_;
  int presenting_ = -1;
  bool b_presenting_ = false;
  uint64_t b_waiting_since_ = 0;
  bool reported_read_ = false, reported_write_ = false;

  AddressPayload last_ar_, last_aw_;
  uint64_t ar_shown_ = 0;
  bool last_w_valid_ = false;
  uint32_t last_wdata_[4] = {};
  unsigned last_wstrb_ = 0;
  bool last_wlast_ = false;

  size_t errors_injected_ = 0;
  size_t paired_cycles_ = 0;
  std::unordered_map<uint64_t, uint64_t> last_read_beat_, last_write_response_;
  bool recording_ = false;
  std::vector<BusEvent> events_;
};

class Walker {
 public:
  Walker(Vkdy_vpu& top, const kdy::PageTable& table, Random& random, bool fixed)
      : top_(top), table_(table), random_(random), fixed_(fixed) {}
  void reset() {
    busy_ = false;
    responding_ = false;
    last_valid_ = false;
  }
  void drive();
  void sample();
  bool idle() const { return !busy_; }
  size_t walks() const { return walks_; }
  const std::vector<std::pair<uint64_t, uint64_t>>& requests() const { return requests_; }

 private:
  Vkdy_vpu& top_;
  const kdy::PageTable& table_;
  Random& random_;
  bool fixed_;
  bool busy_ = false;
  bool responding_ = false;
  uint64_t vpn_ = 0;
  uint64_t ready_at_ = 0;
  bool last_valid_ = false;
  uint64_t last_vpn_ = 0;
  size_t walks_ = 0;
  std::vector<std::pair<uint64_t, uint64_t>> requests_;
};

}  // namespace tb

#endif
