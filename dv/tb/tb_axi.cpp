// AXI slave memory and walker
#include <algorithm>
#include <cstdio>

#include "tb_cover.h"
#include "tb_env.h"

namespace tb {

namespace {

constexpr uint8_t RESP_OKAY = 0;
constexpr uint8_t RESP_SLVERR = 2;
constexpr uint8_t RESP_DECERR = 3;
constexpr unsigned FIXED_LATENCY = 24;
constexpr unsigned COLD_LATENCY = 80;
constexpr unsigned PREFETCH_ID = 15;
constexpr unsigned ID_COUNT = 16;
constexpr uint64_t PAGE_BYTES = 4096;

uint64_t beat_address(uint64_t start, unsigned size, unsigned beat) {
  uint64_t bytes = 1ull << size;
  return beat == 0 ? start : (start & ~(bytes - 1)) + beat * bytes;
}

uint64_t beat_end(uint64_t start, unsigned size, unsigned beat) {
  uint64_t bytes = 1ull << size;
  return (beat_address(start, size, beat) & ~(bytes - 1)) + bytes;
}

}  // namespace

// Expected bus bytes

void Expectations::add(const kdy::MemAccess& access, uint64_t serial, bool privileged) {
  ByteExpect expect;
  expect.serial = serial;
  expect.privileged = privileged;
  expect.value = access.value;
  expect.element = access.element;
  expect.field = access.field;
  expect.pa = access.pa;
  expect.request = access.request;
  (access.write ? writes_ : reads_)[access.pa].push_back(expect);

  // Note whether the access has a misaligned field
  Shape& shape = shapes_[serial];
  shape.field_bytes = access.field_bytes;
  if (access.offset == 0 && access.va % access.field_bytes != 0) shape.aligned = false;
  ++busy_lines_[access.pa / LINE_BYTES];
  if (access.write) ++store_lines_[access.pa / LINE_BYTES];
  ++pending_;
}

bool Expectations::take(uint64_t pa, bool write, ByteExpect& expect) {
  auto& table = write ? writes_ : reads_;
  auto found = table.find(pa);
  if (found == table.end() || found->second.empty()) return false;
  expect = found->second.front();
  found->second.pop_front();
  if (found->second.empty()) table.erase(found);
  --pending_;

  // Hold a store line busy until its B response
  if (!write) release_line(pa);
  return true;
}

bool Expectations::peek(uint64_t pa, bool write, size_t depth, ByteExpect& expect) const {
  const auto& table = write ? writes_ : reads_;
  auto found = table.find(pa);
  if (found == table.end() || found->second.size() <= depth) return false;
  expect = found->second[depth];
  return true;
}

// Fail when a burst goes back to an earlier line request of its instruction, or below an address that an
// earlier burst carried within one request. A stride of -EEW outside the shape check is held to request order
// only, so that a unit that still reads each element alone passes.
void Expectations::check_order(const std::vector<ByteExpect>& burst, const char* channel, uint64_t address) {
  constexpr unsigned ADDRESS_BITS = 40;
  constexpr uint64_t ADDRESS_MASK = (1ull << ADDRESS_BITS) - 1;
  std::unordered_map<uint64_t, std::pair<uint64_t, uint64_t>> span;
  std::unordered_map<uint64_t, const ByteExpect*> lowest;
  for (const ByteExpect& expect : burst) {
    auto order = element_order_.find(expect.serial);
    if (order == element_order_.end()) continue;
    uint64_t key = static_cast<uint64_t>(expect.request) << ADDRESS_BITS;
    if (order->second.by_address) key |= expect.pa & ADDRESS_MASK;
    auto inserted = span.emplace(expect.serial, std::make_pair(key, key));
    auto& range = inserted.first->second;
    if (inserted.second || key < range.first) lowest[expect.serial] = &expect;
    range.first = std::min(range.first, key);
    range.second = std::max(range.second, key);
  }
  for (const auto& [serial, range] : span) {
    uint64_t& highest = element_order_[serial].highest;
    if (range.first < highest) {
      const ByteExpect& first = *lowest[serial];
      fail("%s at 0x%llx carries element %llu field %u (request %u, byte 0x%llx) after request %llu byte 0x%llx of "
           "the same access",
           channel, static_cast<unsigned long long>(address), static_cast<unsigned long long>(first.element),
           first.field, first.request, static_cast<unsigned long long>(first.pa),
           static_cast<unsigned long long>(highest >> ADDRESS_BITS),
           static_cast<unsigned long long>(highest & ADDRESS_MASK));
    }
    highest = std::max(highest, range.second);
  }
}

// Fail when a read transfer carries anything but active bytes of one access, sixteen of them or at most the
// data EEW, at a multiple of its size. A narrow transfer of an aligned access carries exactly one field.
void Expectations::check_read(const std::vector<ByteExpect>& transfer, uint64_t begin, unsigned bytes,
                              unsigned size_bytes, uint64_t address) {
  if (transfer.empty()) return;
  const ByteExpect& front = transfer.front();
  auto shape = shapes_.find(front.serial);
  unsigned field_bytes = shape == shapes_.end() ? 1 : shape->second.field_bytes;
  bool aligned = shape == shapes_.end() || shape->second.aligned;
  bool one_access = std::all_of(transfer.begin(), transfer.end(),
                                [&](const ByteExpect& expect) { return expect.serial == front.serial; });
  bool one_field = std::all_of(transfer.begin(), transfer.end(), [&](const ByteExpect& expect) {
    return expect.serial == front.serial && expect.element == front.element && expect.field == front.field;
  });

  if (!one_access || transfer.size() != bytes) {
    fail("AR at 0x%llx: transfer at 0x%llx carries %u bytes that are not all active bytes of one access",
         static_cast<unsigned long long>(address), static_cast<unsigned long long>(begin), bytes);
  } else if (begin % size_bytes != 0) {
    fail("AR at 0x%llx: transfer of size %u at 0x%llx is not at a multiple of its size",
         static_cast<unsigned long long>(address), size_bytes, static_cast<unsigned long long>(begin));
  } else if (bytes == 16) {
    return;
  } else if (bytes > field_bytes) {
    fail("AR at 0x%llx: narrow transfer at 0x%llx carries %u bytes, more than the data EEW of %u bytes",
         static_cast<unsigned long long>(address), static_cast<unsigned long long>(begin), bytes, field_bytes);
  } else if (aligned && (!one_field || bytes != field_bytes)) {
    fail("AR at 0x%llx: narrow transfer at 0x%llx of an aligned access carries %u bytes that are not one field "
         "(data EEW %u bytes)",
         static_cast<unsigned long long>(address), static_cast<unsigned long long>(begin), bytes, field_bytes);
  }
}

// Fail when a write beat of a strided, indexed or segment access strobes bytes of another access, or, when
// every field of the access is aligned, a part of a field
void Expectations::check_write(const std::vector<ByteExpect>& taken, uint64_t container) {
  if (taken.empty()) return;
  uint64_t serial = taken.front().serial;
  if (element_order_.find(serial) == element_order_.end()) return;
  auto shape = shapes_.find(serial);
  unsigned field_bytes = shape == shapes_.end() ? 1 : shape->second.field_bytes;
  bool aligned = shape == shapes_.end() || shape->second.aligned;

  // Count the bytes of each field the beat strobes
  std::unordered_map<uint64_t, unsigned> field_count;
  bool one_access = true;
  for (const ByteExpect& expect : taken) {
    one_access = one_access && expect.serial == serial;
    ++field_count[expect.element * 8 + expect.field];
  }
  bool whole = true;
  for (const auto& [key, count] : field_count) whole = whole && count == field_bytes;

  if (!one_access)
    fail("W beat at 0x%llx strobes bytes of more than one access", static_cast<unsigned long long>(container));
  else if (aligned && !whole)
    fail("W beat at 0x%llx strobes part of a field of an aligned access (data EEW %u bytes)",
         static_cast<unsigned long long>(container), field_bytes);
}

void Expectations::release_line(uint64_t pa) {
  auto found = busy_lines_.find(pa / LINE_BYTES);
  if (found == busy_lines_.end()) {
    fail("line of byte 0x%llx released twice", static_cast<unsigned long long>(pa));
    return;
  }
  if (--found->second == 0) busy_lines_.erase(found);
}

void Expectations::release_store_line(uint64_t pa) {
  auto found = store_lines_.find(pa / LINE_BYTES);
  if (found != store_lines_.end() && --found->second == 0) store_lines_.erase(found);
  release_line(pa);
}

bool Expectations::line_busy(uint64_t pa) const {
  return busy_lines_.count(pa / LINE_BYTES) != 0;
}

void Expectations::clear() {
  reads_.clear();
  writes_.clear();
  busy_lines_.clear();
  store_lines_.clear();
  element_order_.clear();
  shapes_.clear();
  pending_ = 0;
}

// Prefetch check

void PrefetchCheck::reset(uint64_t csr) {
  candidates_.clear();
  next_ = 0;
  for (uint64_t& end : epoch_end_) end = std::min(end, cycle);
  epoch_csr_.push_back(csr);
  epoch_sfence_.push_back(false);
  epoch_busy_.push_back(false);
  epoch_end_.push_back(UINT64_MAX);
  pending_flushes_.clear();
  translation_from_ = cycle;
  outstanding_.clear();
  std::fill(std::begin(demand_ids_), std::end(demand_ids_), 0u);
  after_demand15_ = false;
  versions_.clear();
  table_changed();
}

// Keep every page table that a micro-TLB entry of a live candidate can come from
void PrefetchCheck::table_changed() {
  if (!versions_.empty()) versions_.back().to = cycle;
  uint64_t oldest = translation_from_;
  for (size_t index = next_; index < candidates_.size(); ++index)
    oldest = std::min(oldest, candidates_[index].translation_from);
  versions_.erase(std::remove_if(versions_.begin(), versions_.end(),
                                 [oldest](const Version& version) { return version.to < oldest; }),
                  versions_.end());
  versions_.push_back({cycle, UINT64_MAX, table_});
}

size_t PrefetchCheck::flush(bool sfence, uint64_t csr) {
  epoch_csr_.push_back(csr);
  epoch_sfence_.push_back(sfence);
  epoch_busy_.push_back(!outstanding_.empty());
  epoch_end_.push_back(UINT64_MAX);
  if (sfence) translation_from_ = cycle;
  size_t epoch = epoch_csr_.size() - 1;
  pending_flushes_.push_back(epoch);
  return epoch;
}

// End every epoch before the flush once the flush has answered. A prefetch
// that AR showed before then may still complete, because a valid AR is
// never withdrawn.
void PrefetchCheck::flush_done(size_t epoch) {
  pending_flushes_.erase(std::remove(pending_flushes_.begin(), pending_flushes_.end(), epoch),
                         pending_flushes_.end());
  if (!outstanding_.empty()) epoch_busy_[epoch] = true;
  if (Cover* cover = Cover::current(); cover && epoch_busy_[epoch])
    cover->hit(epoch_sfence_[epoch] ? COVER_PREFETCH_FLUSH_SFENCE : COVER_PREFETCH_FLUSH_CSR);
  for (size_t older = 0; older < epoch; ++older) epoch_end_[older] = std::min(epoch_end_[older], cycle);
}

void PrefetchCheck::train(size_t step, bool prologue, const kdy::PrefetchEvent& event) {
  PrefetchTraining training;
  training.step = step;
  training.prologue = prologue;
  training.cycle = cycle;
  training.event = event;
  for (const kdy::PrefetchLine& line : event.lines) {
    uint64_t pa = 0;
    uint8_t cause = 0;
    bool passes = kdy::translate(table_, event.context, line.va, false, &pa, &cause);
    training.pa.push_back(passes ? pa : ~0ull);
    training.in_region.push_back(passes && kdy::kdypf_in_region(epoch_csr_.back(), pa));
    candidates_.push_back({trainings_.size(), static_cast<unsigned>(training.pa.size() - 1), epoch_csr_.size() - 1,
                           translation_from_});
  }
  candidate_count_ += event.lines.size();
  trainings_.push_back(std::move(training));
}

// How far a candidate gets towards a prefetch read of line with prot
PrefetchCheck::Match PrefetchCheck::match(const Candidate& candidate, uint64_t line, unsigned prot,
                                          uint64_t shown) const {
  const PrefetchTraining& training = trainings_[candidate.training];
  const kdy::Dispatch& context = training.event.context;
  uint64_t va = training.event.lines[candidate.index].va;
  bool translated = false;
  for (const Version& version : versions_) {
    if (version.to < candidate.translation_from) continue;
    uint64_t pa = 0;
    uint8_t cause = 0;
    if (kdy::translate(version.table, context, va, false, &pa, &cause) && (pa & ~(LINE_BYTES - 1)) == line) {
      translated = true;
      break;
    }
  }
  if (!translated) return Match::NONE;
  if ((prot & 1) != (context.priv != 0 ? 1u : 0u)) return Match::PROT;
  uint64_t csr = epoch_csr_[candidate.epoch];
  if (!kdy::kdypf_enabled(csr) || !kdy::kdypf_in_region(csr, line)) return Match::REGION;
  if (epoch_end_[candidate.epoch] < shown) return Match::DEAD;

  // Every stage was empty while idle_o was high, so only a later load can have generated the line
  if (training.cycle < idle_cycle_) return Match::IDLE;
  return Match::YES;
}

// The check that drops a candidate, judged when a later one is read. A page
// counts as missing from the micro-TLB when no walk of it was taken since the
// last sfence.vma or reset before the training load, or when its walk faults.
PrefetchCheck::Drop PrefetchCheck::drop_reason(const Candidate& candidate) const {
  const PrefetchTraining& training = trainings_[candidate.training];
  const kdy::Dispatch& context = training.event.context;
  uint64_t va = training.event.lines[candidate.index].va;
  uint64_t pa = va;
  if (!context.xlate) {
    if (va >> 40) return Drop::CANONICAL;
  } else {
    uint64_t upper = va >> 38;
    if (upper != 0 && upper != (~0ull >> 38)) return Drop::CANONICAL;
    constexpr uint64_t VPN_MASK = (1ull << 27) - 1;
    uint64_t vpn = (va >> 12) & VPN_MASK;
    bool walked = false;
    if (walks_)
      for (const auto& [at, requested] : *walks_)
        walked = walked || (at >= candidate.translation_from && (requested & VPN_MASK) == vpn);
    kdy::WalkResult leaf = table_.walk(vpn);
    if (!walked || leaf.page_fault || leaf.access_fault) return Drop::MISS;
    uint8_t cause = 0;
    if (!kdy::translate(table_, context, va, false, &pa, &cause)) return Drop::PERMISSION;
  }
  return kdy::kdypf_in_region(epoch_csr_[candidate.epoch], pa) ? Drop::NONE : Drop::REGION;
}

// Cover the candidates that a read passes over. One left out before a later
// one of the same load on the same page cannot have been dropped by a check,
// only by a full queue.
void PrefetchCheck::note_holes(size_t matched) {
  Cover* cover = Cover::current();
  if (!cover) return;
  const Candidate& used = candidates_[matched];
  uint64_t page = trainings_[used.training].event.lines[used.index].va / PAGE_BYTES;
  for (size_t index = next_; index < matched; ++index) {
    const Candidate& skipped = candidates_[index];
    switch (drop_reason(skipped)) {
      case Drop::MISS: cover->hit(COVER_PREFETCH_DROP_MISS); break;
      case Drop::PERMISSION: cover->hit(COVER_PREFETCH_DROP_PERMISSION); break;
      case Drop::REGION: cover->hit(COVER_PREFETCH_DROP_REGION); break;
      case Drop::CANONICAL: cover->hit(COVER_PREFETCH_DROP_CANONICAL); break;
      case Drop::NONE: break;
    }
    if (skipped.training != used.training) continue;
    if (trainings_[skipped.training].event.lines[skipped.index].va / PAGE_BYTES != page) continue;
    cover->hit(COVER_PREFETCH_QUEUE_FULL);
  }
}

void PrefetchCheck::read(unsigned id, uint64_t address, unsigned length, unsigned size, unsigned prot,
                         uint64_t shown) {
  ++counts_.reads;
  if (id != PREFETCH_ID) fail("prefetch AR at 0x%llx on ID %u, not 15", static_cast<unsigned long long>(address), id);
  if (length != 0 || size != 4)
    fail("prefetch AR at 0x%llx is %u beats of %u bytes, not one of 16", static_cast<unsigned long long>(address),
         length + 1, 1u << size);
  if (address % LINE_BYTES)
    fail("prefetch AR at 0x%llx is not at a line start", static_cast<unsigned long long>(address));
  if (demand_ids_[PREFETCH_ID])
    fail("prefetch AR at 0x%llx while a demand read holds ID 15", static_cast<unsigned long long>(address));
  for (size_t epoch : pending_flushes_) epoch_busy_[epoch] = true;

  // Match the earliest live candidate after the last one used
  uint64_t line = address & ~(LINE_BYTES - 1);
  size_t found = SIZE_MAX;
  Match best = Match::NONE;
  for (size_t index = next_; index < candidates_.size(); ++index) {
    Match result = match(candidates_[index], line, prot, shown);
    if (result == Match::YES) {
      found = index;
      break;
    }
    best = std::max(best, result);
  }

  PrefetchRead entry;
  entry.cycle = cycle;
  entry.line = address;
  entry.prot = prot;
  if (found == SIZE_MAX) {
    bool earlier = false;
    for (size_t index = next_; index-- > 0 && !earlier;)
      earlier = match(candidates_[index], line, prot, shown) == Match::YES;
    const char* reason = earlier                    ? "it repeats or reorders an earlier candidate line"
                         : best == Match::DEAD      ? "its candidate lines were flushed before"
                         : best == Match::IDLE      ? "its candidate lines are of loads dispatched before idle_o was high"
                         : best == Match::REGION    ? "it lies outside the prefetch region or the prefetcher is disabled"
                         : best == Match::PROT      ? "ARPROT does not carry the training privilege"
                                                    : "no live candidate translates to it under a readable leaf";
    fail("prefetch AR at 0x%llx (ARPROT %u) matches no candidate line of the predictor: %s",
         static_cast<unsigned long long>(address), prot, reason);
  } else {
    note_holes(found);
    next_ = found + 1;
    const Candidate& candidate = candidates_[found];
    const PrefetchTraining& training = trainings_[candidate.training];
    entry.training = candidate.training;
    entry.candidate = candidate.index;

    // Cover what the bus shows of the candidate
    if (Cover* cover = Cover::current()) {
      cover->hit(static_cast<CoverPoint>(COVER_PREFETCH_DISTANCE_1 + training.event.distance - 1));
      if (training.event.stride < 0) cover->hit(COVER_PREFETCH_NEGATIVE_STRIDE);
      if (training.event.skipped) cover->hit(COVER_PREFETCH_FILTERED);
      if (training.event.lines[candidate.index].footprint < training.event.distance)
        cover->hit(COVER_PREFETCH_CATCH_UP);
      if (after_demand15_ && training.cycle < demand15_since_) cover->hit(COVER_PREFETCH_WAITS_SLOT15);
    }
  }
  after_demand15_ = false;
  prefetched_.emplace(line, cycle);
  log_.push_back(entry);
  outstanding_.push_back(log_.size() - 1);
}

void PrefetchCheck::demand_read(unsigned id, uint64_t address, const std::vector<ByteExpect>& wanted) {
  if (id == PREFETCH_ID && !outstanding_.empty())
    fail("demand AR at 0x%llx on ID 15 while %zu prefetches are outstanding",
         static_cast<unsigned long long>(address), outstanding_.size());
  if (id == PREFETCH_ID && demand_ids_[id] == 0) demand15_since_ = cycle;
  ++demand_ids_[id % ID_COUNT];
  bool all_but_15 = std::all_of(std::begin(demand_ids_), std::begin(demand_ids_) + PREFETCH_ID,
                                [](unsigned count) { return count > 0; });
  if (Cover* cover = Cover::current(); cover && all_but_15 && !outstanding_.empty())
    cover->hit(COVER_PREFETCH_DEMAND_NOT_SLOT15);

  // Count each line of each load once, at its first AR
  if (wanted.empty()) return;
  uint64_t line = address & ~(LINE_BYTES - 1);
  uint64_t key = wanted.front().serial << 34 ^ line / LINE_BYTES;
  if (!demand_seen_.emplace(key, cycle).second) return;
  ++counts_.demand_lines;
  auto prefetched = prefetched_.find(line);
  if (prefetched != prefetched_.end() && prefetched->second < cycle) ++counts_.demand_lines_prefetched;
}

void PrefetchCheck::demand_done(unsigned id) {
  if (--demand_ids_[id % ID_COUNT] == 0 && id == PREFETCH_ID) after_demand15_ = true;
}

void PrefetchCheck::beat(uint8_t resp) {
  if (outstanding_.empty()) {
    fail("prefetch beat with no prefetch outstanding");
    return;
  }
  PrefetchRead& entry = log_[outstanding_.front()];
  outstanding_.pop_front();
  entry.return_cycle = cycle;
  entry.resp = resp;
  ++counts_.beats;
}

void PrefetchCheck::error_report(uint64_t address, bool write, bool prefetch) {
  reports_.push_back({cycle, address, write, prefetch});
  ++(prefetch ? counts_.error_reports : counts_.demand_error_reports);
  if (Cover* cover = Cover::current(); cover && prefetch) cover->hit(COVER_PREFETCH_ERROR);
}

// AXI slave

AxiSlave::AxiSlave(Vkdy_vpu& top, kdy::Memory& memory, Expectations& expect, Random& random, bool fixed)
    : top_(top), memory_(memory), expect_(expect), random_(random), fixed_(fixed) {}

void AxiSlave::reset() {
  reads_.clear();
  writes_.clear();
  reports_.clear();
  reading_.clear();
  writing_.clear();
  presenting_ = -1;
  b_presenting_ = false;
  last_ar_ = AddressPayload();
  last_aw_ = AddressPayload();
  last_w_valid_ = false;
}

bool AxiSlave::ready_chance() {
  return fixed_ || std::uniform_int_distribution<int>(0, 9)(random_) < 6;
}

// Long stalls hold ready low for 8 to 40 cycles and then high for 1 to 3
bool AxiSlave::pattern_ready(ReadyPattern& pattern) {
  constexpr unsigned STALL_MIN = 8, STALL_SPREAD = 33, OPEN_SPREAD = 3;
  switch (pattern.mode) {
    case ReadyMode::TOGGLE:
      pattern.level = !pattern.level;
      return pattern.level;
    case ReadyMode::STALL:
      if (pattern.remaining == 0) {
        pattern.level = !pattern.level;
        pattern.remaining = pattern.level ? 1 + static_cast<unsigned>(random_() % OPEN_SPREAD)
                                          : STALL_MIN + static_cast<unsigned>(random_() % STALL_SPREAD);
      }
      --pattern.remaining;
      return pattern.level;
    default:
      return ready_chance();
  }
}

const SlowWindow* AxiSlave::window_of(uint64_t address) const {
  for (const SlowWindow& window : windows_)
    if (address >= window.begin && address < window.end) return &window;
  return nullptr;
}

// Take a window's own latency with either memory mode
unsigned AxiSlave::latency(uint64_t address) {
  if (const SlowWindow* window = window_of(address))
    return window->min_latency + static_cast<unsigned>(random_() % (window->max_latency - window->min_latency + 1));
  return fixed_ ? FIXED_LATENCY : 1 + static_cast<unsigned>(random_() % 40);
}

// A cold line answers its first read late and is warm once that read returns
unsigned AxiSlave::read_latency(uint64_t address) {
  if (!cold_ || warm_ || window_of(address)) return latency(address);
  auto line = warm_at_.emplace(address / LINE_BYTES, cycle + COLD_LATENCY);
  if (line.second) return COLD_LATENCY;
  return line.first->second > cycle + FIXED_LATENCY ? static_cast<unsigned>(line.first->second - cycle)
                                                   : FIXED_LATENCY;
}

unsigned AxiSlave::data_gap(unsigned limit) {
  return limit ? static_cast<unsigned>(random_() % (limit + 1)) : 0;
}

uint8_t AxiSlave::pick_error() {
  return (random_() & 1) ? RESP_SLVERR : RESP_DECERR;
}

void AxiSlave::drive() {
  top_.m_axi_arready_i = pattern_ready(ar_ready_);
  top_.m_axi_awready_i = pattern_ready(aw_ready_);
  auto open = std::find_if(writes_.begin(), writes_.end(),
                           [](const WriteBurst& burst) { return burst.beats <= burst.length; });
  bool data_wanted = open != writes_.end() && open->data_at <= cycle;

  // Advance the W pattern every cycle, so that a toggle keeps its phase
  bool w_level = w_ready_.mode == ReadyMode::RANDOM ? false : pattern_ready(w_ready_);
  top_.m_axi_wready_i = data_wanted && (w_ready_.mode == ReadyMode::RANDOM ? ready_chance() : w_level);

  // Choose the next read beat, oldest burst of each ID only
  if (presenting_ < 0 && !reads_.empty()) {
    std::vector<int> candidates;
    std::vector<unsigned> seen;
    for (size_t index = 0; index < reads_.size(); ++index) {
      const ReadBurst& burst = reads_[index];
      if (std::find(seen.begin(), seen.end(), burst.id) != seen.end()) continue;
      seen.push_back(burst.id);
      if (burst.ready_at <= cycle) candidates.push_back(static_cast<int>(index));
      if (fixed_ && !cold_) break;
    }

    // Let cold memory answer a warm line of another ID first, oldest burst first
    if (cold_ && !candidates.empty())
      presenting_ = candidates.front();
    else if (!candidates.empty() && (fixed_ || ready_chance()))
      presenting_ = candidates[random_() % candidates.size()];
  }
  top_.m_axi_rvalid_i = presenting_ >= 0;
  if (presenting_ >= 0) {
    const ReadBurst& burst = reads_[presenting_];
    uint64_t container = beat_address(burst.address, burst.size, burst.beat) & ~15ull;
    // Give a prefetch beat data that no load may use
    for (unsigned word = 0; word < 4; ++word) {
      uint32_t value = 0;
      for (unsigned byte = 0; byte < 4; ++byte)
        value |= static_cast<uint32_t>(memory_.read(container + word * 4 + byte)) << (8 * byte);
      top_.m_axi_rdata_i[word] = burst.prefetch ? static_cast<uint32_t>(burst.junk >> (16 * word)) ^ value : value;
    }
    top_.m_axi_rid_i = burst.id;
    top_.m_axi_rresp_i = static_cast<int>(burst.beat) == burst.error_beat ? burst.error_resp : RESP_OKAY;
    top_.m_axi_rlast_i = burst.beat == burst.length;
  } else {
    top_.m_axi_rid_i = 0;
    top_.m_axi_rresp_i = 0;
    top_.m_axi_rlast_i = 0;
  }

  // Offer the oldest completed write response
  if (!b_presenting_ && !writes_.empty()) {
    const WriteBurst& burst = writes_.front();
    bool complete = burst.beats > burst.length && burst.ready_at <= cycle;
    if (complete && b_waiting_since_ == 0) b_waiting_since_ = cycle;

    // Hold a paired B until an R beat is offered, so that both errors can meet
    bool allowed = !paired_ || presenting_ >= 0 || cycle - b_waiting_since_ > 300;
    if (complete && allowed && (fixed_ || ready_chance())) b_presenting_ = true;
  }
  top_.m_axi_bvalid_i = b_presenting_;
  top_.m_axi_bid_i = 0;
  top_.m_axi_bresp_i = b_presenting_ ? writes_.front().resp : 0;
}

void AxiSlave::check_address(const AddressPayload& payload, bool write) {
  const char* channel = write ? "AW" : "AR";
  uint64_t bytes = 1ull << payload.size;
  uint64_t last = (payload.address & ~(bytes - 1)) + (payload.length + 1) * bytes - 1;
  if (payload.burst != 1) fail("%s burst type %u is not INCR", channel, payload.burst);
  if (payload.length > 3) fail("%s burst of %u transfers", channel, payload.length + 1);
  if (payload.size > 4) fail("%s size %u is wider than the bus", channel, payload.size);
  if (write && payload.size != 4) fail("AW size %u is not 16 bytes", payload.size);
  if (write && payload.id != 0) fail("AW ID %u is not 0", payload.id);
  if (payload.address / LINE_BYTES != last / LINE_BYTES)
    fail("%s burst at 0x%llx leaves its 64-byte line", channel, static_cast<unsigned long long>(payload.address));
  if (payload.cache != 3) fail("%s cache %u is not 0011", channel, payload.cache);
  if ((payload.prot & 6) != 2) fail("%s prot %u is not a non-secure data access", channel, payload.prot);
}

void AxiSlave::read_beat() {
  ReadBurst& burst = reads_[presenting_];
  uint64_t begin = beat_address(burst.address, burst.size, burst.beat);
  uint64_t end = beat_end(burst.address, burst.size, burst.beat);
  bool error = static_cast<int>(burst.beat) == burst.error_beat;
  if (burst.prefetch) {
    if (verbose_)
      std::printf("[tb] cycle %llu: R id %u prefetch beat of 0x%llx%s\n", static_cast<unsigned long long>(cycle),
                  burst.id, static_cast<unsigned long long>(burst.address), error ? " with an error" : "");
    if (burst.beat == 0) prefetch_->beat(error ? burst.error_resp : RESP_OKAY);
  } else {
    read_demand_beat(burst, begin, end);
  }
  if (error) {
    reports_.push_back({burst.address, false, burst.prefetch});
    ++errors_injected_;
    reported_read_ = true;
  }
  if (++burst.beat > burst.length) {
    if (!burst.prefetch) prefetch_->demand_done(burst.id);
    reads_.erase(reads_.begin() + presenting_);
    presenting_ = -1;
  } else if (!fixed_) {
    presenting_ = -1;
  }
}

void AxiSlave::read_demand_beat(const ReadBurst& burst, uint64_t begin, uint64_t end) {
  record(Channel::R, begin, burst.id, burst.beat == burst.length);
  if (verbose_)
    std::printf("[tb] cycle %llu: R id %u beat %u of 0x%llx\n", static_cast<unsigned long long>(cycle), burst.id,
                burst.beat, static_cast<unsigned long long>(burst.address));
  for (uint64_t pa = begin; pa < end; ++pa) {
    ByteExpect expect;
    if (!expect_.take(pa, false, expect))
      fail("read of byte 0x%llx that no active element needs", static_cast<unsigned long long>(pa));
    else if (expect.privileged != burst.privileged)
      fail("AR prot of byte 0x%llx does not match its privilege", static_cast<unsigned long long>(pa));
    else
      last_read_beat_[expect.serial] = cycle;
    if (--reading_[pa] == 0) reading_.erase(pa);
  }
}

void AxiSlave::write_beat() {
  auto burst = std::find_if(writes_.begin(), writes_.end(),
                            [](const WriteBurst& entry) { return entry.beats <= entry.length; });
  uint64_t container = (burst->address & ~15ull) + 16ull * burst->beats;
  unsigned strobe = top_.m_axi_wstrb_o;
  record(Channel::W, container);
  if (verbose_)
    std::printf("[tb] cycle %llu: W beat %u at 0x%llx strobe 0x%04x\n", static_cast<unsigned long long>(cycle),
                burst->beats, static_cast<unsigned long long>(container), strobe);
  if (burst->beats == 0 && (strobe & ((1u << (burst->address & 15)) - 1)))
    fail("W strobe 0x%04x is set below the burst address 0x%llx", strobe,
         static_cast<unsigned long long>(burst->address));
  if (top_.m_axi_wlast_o != (burst->beats == burst->length))
    fail("WLAST is %u on beat %u of a %u-beat burst", top_.m_axi_wlast_o, burst->beats, burst->length + 1);

  std::vector<ByteExpect> taken;
  for (unsigned lane = 0; lane < 16; ++lane) {
    if (!(strobe >> lane & 1)) continue;
    uint64_t pa = container + lane;
    uint8_t value = static_cast<uint8_t>(top_.m_axi_wdata_o[lane / 4] >> (8 * (lane % 4)));
    ByteExpect expect;
    if (!expect_.take(pa, true, expect)) {
      fail("write of byte 0x%llx that no active element stores", static_cast<unsigned long long>(pa));
      continue;
    }
    taken.push_back(expect);
    if (expect.value != value)
      fail("write of byte 0x%llx is 0x%02x, expected 0x%02x", static_cast<unsigned long long>(pa), value,
           expect.value);
    if (expect.privileged != burst->privileged)
      fail("AW prot of byte 0x%llx does not match its privilege", static_cast<unsigned long long>(pa));
    if (reading_.count(pa))
      fail("write of byte 0x%llx while a read of it is outstanding", static_cast<unsigned long long>(pa));
    memory_.write(pa, value);
    ++writing_[pa];
    burst->bytes.push_back(pa);
    burst->serials.push_back(expect.serial);
  }

  expect_.check_order(taken, "W beat", container);
  expect_.check_write(taken, container);
  if (shape_) shape_->write_beat(taken, container);

  burst->data_at = cycle + 1 + data_gap(burst->data_gap);
  if (++burst->beats > burst->length) {
    burst->ready_at = cycle + latency(burst->address);
    if (cold_) {
      auto line = warm_at_.emplace(burst->address / LINE_BYTES, burst->ready_at);
      line.first->second = std::min(line.first->second, burst->ready_at);
    }
    bool error = paired_ || std::uniform_real_distribution<double>(0, 1)(random_) < error_rate_;
    burst->resp = error ? pick_error() : RESP_OKAY;
  }
}

void AxiSlave::write_response() {
  WriteBurst& burst = writes_.front();
  record(Channel::B, burst.address);
  for (uint64_t pa : burst.bytes) {
    if (--writing_[pa] == 0) writing_.erase(pa);
    expect_.release_store_line(pa);
  }
  for (uint64_t serial : burst.serials) last_write_response_[serial] = cycle;
  if (burst.resp != RESP_OKAY) {
    reports_.push_back({burst.address, true});
    ++errors_injected_;
    reported_write_ = true;
  }
  writes_.pop_front();
  b_presenting_ = false;
  b_waiting_since_ = 0;
}

void AxiSlave::sample() {
  reported_read_ = reported_write_ = false;

  // Accept a read burst
  AddressPayload ar;
  ar.valid = top_.m_axi_arvalid_o;
  ar.id = top_.m_axi_arid_o;
  ar.address = top_.m_axi_araddr_o;
  ar.length = top_.m_axi_arlen_o;
  ar.size = top_.m_axi_arsize_o;
  ar.burst = top_.m_axi_arburst_o;
  ar.cache = top_.m_axi_arcache_o;
  ar.prot = top_.m_axi_arprot_o;
  ar.user = top_.m_axi_aruser_o;
  if (last_ar_.valid && (!ar.valid || ar != last_ar_)) fail("AR changed before it was accepted");
  if (ar.valid && !last_ar_.valid) ar_shown_ = cycle;
  if (ar.valid && top_.m_axi_arready_i && ar.user) {
    accept_prefetch(ar);
  } else if (ar.valid && top_.m_axi_arready_i) {
    if (verbose_)
      std::printf("[tb] cycle %llu: AR id %u at 0x%llx, %u beats of %u bytes\n", static_cast<unsigned long long>(cycle),
                  ar.id, static_cast<unsigned long long>(ar.address), ar.length + 1, 1u << ar.size);
    check_address(ar, false);
    record(Channel::AR, ar.address, ar.id);
    ReadBurst burst = open_burst(ar);
    // A second read of a byte in flight could return on another ID ahead of the older one, and the
    // specification keeps it back within one load too (a zero stride or a repeated index)
    bool overlap = false;
    std::vector<ByteExpect> wanted;
    for (unsigned beat = 0; beat <= burst.length; ++beat) {
      std::vector<ByteExpect> transfer;
      uint64_t begin = beat_address(burst.address, burst.size, beat);
      uint64_t end = beat_end(burst.address, burst.size, beat);
      for (uint64_t pa = begin; pa < end; ++pa) {
        if (writing_.count(pa))
          fail("read of byte 0x%llx before the write of it has its B response", static_cast<unsigned long long>(pa));
        auto in_flight = reading_.find(pa);
        size_t depth = in_flight == reading_.end() ? 0 : static_cast<size_t>(in_flight->second);
        ByteExpect mine;
        if (expect_.peek(pa, false, depth, mine)) transfer.push_back(mine);
        if (depth > 0 && !overlap) {
          fail("AR id %u at 0x%llx reads byte 0x%llx while an older read of it has not returned", ar.id,
               static_cast<unsigned long long>(ar.address), static_cast<unsigned long long>(pa));
          overlap = true;
        }
        ++reading_[pa];
      }
      expect_.check_read(transfer, begin, static_cast<unsigned>(end - begin), 1u << burst.size, ar.address);
      if (Cover* cover = Cover::current(); cover && !transfer.empty())
        cover->read_transfer(transfer, static_cast<unsigned>(end - begin), expect_.field_bytes(transfer.front().serial));
      if (shape_) shape_->read_transfer(transfer, begin, static_cast<unsigned>(end - begin));
      wanted.insert(wanted.end(), transfer.begin(), transfer.end());
    }
    expect_.check_order(wanted, "AR", ar.address);
    burst.chunk = burst.size < 4 && !wanted.empty() && expect_.misaligned(wanted.front().serial);
    prefetch_->demand_read(ar.id, ar.address, wanted);
    reads_.push_back(burst);
  }
  last_ar_ = ar;
  last_ar_.valid = ar.valid && !top_.m_axi_arready_i;

  // Check the write address
  AddressPayload aw;
  aw.valid = top_.m_axi_awvalid_o;
  aw.id = top_.m_axi_awid_o;
  aw.address = top_.m_axi_awaddr_o;
  aw.length = top_.m_axi_awlen_o;
  aw.size = top_.m_axi_awsize_o;
  aw.burst = top_.m_axi_awburst_o;
  aw.cache = top_.m_axi_awcache_o;
  aw.prot = top_.m_axi_awprot_o;
  if (last_aw_.valid && (!aw.valid || aw != last_aw_)) fail("AW changed before it was accepted");
  bool aw_handshake = aw.valid && top_.m_axi_awready_i;
  last_aw_ = aw;
  last_aw_.valid = aw.valid && !top_.m_axi_awready_i;

  // Accept write data
  bool w_valid = top_.m_axi_wvalid_o;
  if (last_w_valid_) {
    bool same = w_valid && last_wstrb_ == top_.m_axi_wstrb_o && last_wlast_ == top_.m_axi_wlast_o;
    for (unsigned word = 0; word < 4; ++word) same = same && last_wdata_[word] == top_.m_axi_wdata_o[word];
    if (!same) fail("W changed before it was accepted");
  }
  if (w_valid && top_.m_axi_wready_i) write_beat();
  last_w_valid_ = w_valid && !top_.m_axi_wready_i;
  for (unsigned word = 0; word < 4; ++word) last_wdata_[word] = top_.m_axi_wdata_o[word];
  last_wstrb_ = top_.m_axi_wstrb_o;
  last_wlast_ = top_.m_axi_wlast_o;

  // Register the burst after its data so that W cannot match a later AW
  if (aw_handshake) {
    if (verbose_)
      std::printf("[tb] cycle %llu: AW at 0x%llx, %u beats\n", static_cast<unsigned long long>(cycle),
                  static_cast<unsigned long long>(aw.address), aw.length + 1);
    check_address(aw, true);
    record(Channel::AW, aw.address);
    WriteBurst burst;
    burst.address = aw.address;
    burst.length = aw.length;
    burst.privileged = aw.prot & 1;

    // Hold W ready low for a while before each beat of a slow burst
    if (const SlowWindow* window = window_of(aw.address)) {
      burst.data_gap = window->max_data_gap;
      burst.data_at = cycle + 1 + data_gap(burst.data_gap);
    }
    writes_.push_back(burst);
  }

  // Complete read beats and write responses
  if (top_.m_axi_rvalid_i && top_.m_axi_rready_o) read_beat();
  if (top_.m_axi_bvalid_i && top_.m_axi_bready_o) write_response();
  if (reported_read_ && reported_write_) ++paired_cycles_;
}

// Narrow reads of a misaligned access that have not returned their last beat
size_t AxiSlave::chunk_reads_outstanding() const {
  return static_cast<size_t>(
      std::count_if(reads_.begin(), reads_.end(), [](const ReadBurst& burst) { return burst.chunk; }));
}

// Take a prefetch read out of every byte, order and shape check
void AxiSlave::accept_prefetch(const AddressPayload& ar) {
  if (verbose_)
    std::printf("[tb] cycle %llu: AR id %u prefetch at 0x%llx prot %u\n", static_cast<unsigned long long>(cycle), ar.id,
                static_cast<unsigned long long>(ar.address), ar.prot);
  check_address(ar, false);
  prefetch_->read(ar.id, ar.address, ar.length, ar.size, ar.prot, ar_shown_);
  ReadBurst burst = open_burst(ar);
  burst.prefetch = true;
  burst.junk = random_() | 1;
  reads_.push_back(burst);
}

// Time a read burst and pick its error beat, if any
AxiSlave::ReadBurst AxiSlave::open_burst(const AddressPayload& ar) {
  ReadBurst burst;
  burst.id = ar.id;
  burst.address = ar.address;
  burst.length = ar.length;
  burst.size = std::min(ar.size, 4u);
  burst.privileged = ar.prot & 1;
  burst.ready_at = cycle + read_latency(ar.address);
  bool error = paired_ || std::uniform_real_distribution<double>(0, 1)(random_) < error_rate_;
  if (error) {
    burst.error_beat = paired_ ? 0 : static_cast<int>(random_() % (burst.length + 1));
    burst.error_resp = pick_error();
  }
  return burst;
}

void AxiSlave::check_reports() {
  if (top_.berr_valid_o) {
    uint64_t address = top_.berr_addr_o;
    bool write = top_.berr_write_o;
    bool prefetch = top_.berr_pf_o;
    auto found = std::find_if(reports_.begin(), reports_.end(), [&](const ErrorReport& report) {
      return report.address == address && report.write == write && report.prefetch == prefetch;
    });
    if (found == reports_.end()) {
      fail("bus error report for %s at 0x%llx with berr_pf_o %u was not injected", write ? "B" : "R",
           static_cast<unsigned long long>(address), prefetch);
    } else {
      reports_.erase(found);
      prefetch_->error_report(address, write, prefetch);
    }
  }

  // Reports left from earlier cycles must stall their channel
  size_t fresh = (reported_read_ ? 1 : 0) + (reported_write_ ? 1 : 0);
  for (size_t index = 0; index + fresh < reports_.size(); ++index) {
    const ErrorReport& report = reports_[index];
    if (report.write ? top_.m_axi_bready_o : top_.m_axi_rready_o)
      fail("%s ready is high while its bus error report waits", report.write ? "B" : "R");
  }
}

// Walker

void Walker::drive() {
  top_.ptw_req_ready_i = !busy_ && (fixed_ || random_() % 10 < 6);
  top_.ptw_rsp_valid_i = 0;
  responding_ = busy_ && cycle >= ready_at_;
  if (!responding_) return;

  kdy::WalkResult walk = table_.walk(vpn_);
  top_.ptw_rsp_valid_i = 1;
  top_.ptw_rsp_ppn_i = static_cast<uint32_t>(walk.ppn);
  top_.ptw_rsp_size_i = walk.size;
  top_.ptw_rsp_r_i = walk.r;
  top_.ptw_rsp_w_i = walk.w;
  top_.ptw_rsp_x_i = walk.x;
  top_.ptw_rsp_u_i = walk.u;
  top_.ptw_rsp_a_i = walk.a;
  top_.ptw_rsp_d_i = walk.d;
  top_.ptw_rsp_pf_i = walk.page_fault;
  top_.ptw_rsp_af_i = walk.access_fault;
}

void Walker::sample() {
  bool valid = top_.ptw_req_valid_o;
  uint64_t vpn = top_.ptw_req_vpn_o;
  if (last_valid_ && (!valid || vpn != last_vpn_)) fail("walk request changed before it was accepted");
  if (responding_) busy_ = false;
  if (valid && top_.ptw_req_ready_i) {
    busy_ = true;
    vpn_ = vpn;
    ready_at_ = cycle + (fixed_ ? 6 : 1 + random_() % 30);
    ++walks_;
    requests_.emplace_back(cycle, vpn);
  }
  last_valid_ = valid && !top_.ptw_req_ready_i;
  last_vpn_ = vpn;
}

}  // namespace tb
