// Prefetch CSR and stride table
#include "kdy_model.h"

namespace kdy {

namespace {

constexpr uint64_t kLineMask = ~uint64_t(63);
constexpr uint64_t kPhysicalBits = 40;

struct LineRange {
  uint64_t first = 0, last = 0;
};

// Line range of bytes [start, start + length), which may wrap at 2^64
LineRange footprint(uint64_t start, uint64_t length) {
  return {start & kLineMask, (start + length - 1) & kLineMask};
}

bool contains(const LineRange& range, uint64_t line) {
  return line - range.first <= range.last - range.first;
}

}  // namespace

uint64_t kdypf_value(bool enable, unsigned distance, unsigned size_log2, uint64_t base) {
  uint64_t value = enable ? 1 : 0;
  value |= uint64_t((distance - 1) & 3) << 1;
  value |= uint64_t(size_log2 & 63) << 3;
  value |= base & (((uint64_t(1) << kPhysicalBits) - 1) & ~uint64_t(0xfff));
  return value;
}

uint64_t kdypf_legalize(uint64_t raw) {
  unsigned size = kdypf_size(raw);
  if (size < kKdypfSizeMin) size = kKdypfSizeMin;
  if (size > kKdypfSizeMax) size = kKdypfSizeMax;
  uint64_t base_mask = ((uint64_t(1) << kPhysicalBits) - 1) & ~((uint64_t(1) << size) - 1);
  return (raw & 7) | (uint64_t(size) << 3) | (raw & base_mask);
}

bool kdypf_in_region(uint64_t csr, uint64_t pa) {
  unsigned size = kdypf_size(csr);
  if (pa >> kPhysicalBits) return false;
  return (pa >> size) == ((csr & ((uint64_t(1) << kPhysicalBits) - 1)) >> size);
}

void Prefetcher::flush() {
  for (Entry& entry : entries_) entry = Entry();
}

PrefetchEvent Prefetcher::train(const Dispatch& d, uint64_t length, unsigned distance) {
  PrefetchEvent event;
  event.insn = d.insn;
  event.base = d.rs1;
  event.length = length;
  event.distance = distance;
  event.context = d;

  // Look the word up, or take the next entry round-robin
  Entry* entry = nullptr;
  for (Entry& candidate : entries_)
    if (candidate.valid && candidate.insn == d.insn) entry = &candidate;
  if (!entry) {
    Entry& victim = entries_[next_];
    next_ = (next_ + 1) % kEntries;
    victim = Entry();
    victim.valid = true;
    victim.insn = d.insn;
    victim.last_base = d.rs1;
    return event;
  }
  event.hit = true;

  // Compare the stride with the stored one
  int64_t stride = int64_t(d.rs1 - entry->last_base);
  entry->last_base = d.rs1;
  event.stride = stride;
  if (stride == 0 || stride <= -kStrideLimit || stride >= kStrideLimit) {
    entry->confidence = 0;
    entry->target_valid = false;
    return event;
  }
  if (entry->confidence == 0 || stride != entry->stride) {
    entry->stride = stride;
    entry->confidence = 1;
    entry->target_valid = false;
    event.confidence = 1;
    return event;
  }

  // A confident load covers the distances that the previous load did not
  event.first_confident = entry->confidence == 1;
  unsigned first_distance = event.first_confident ? 1 : distance;
  entry->confidence = 2;
  event.confidence = 2;
  LineRange own = footprint(d.rs1, length);
  for (unsigned k = first_distance; k <= distance; ++k) {
    LineRange target = footprint(d.rs1 + uint64_t(k) * uint64_t(stride), length);
    LineRange before = footprint(d.rs1 + uint64_t(k - 1) * uint64_t(stride), length);
    uint64_t count = ((target.last - target.first) >> 6) + 1;
    for (uint64_t index = 0; index < count; ++index) {
      uint64_t line = target.first + index * 64;
      bool repeated = contains(own, line) || contains(before, line) ||
                      (entry->target_valid && contains({entry->target_first, entry->target_last}, line));
      if (repeated)
        ++event.skipped;
      else
        event.lines.push_back({line, k});
    }
  }
  LineRange last = footprint(d.rs1 + uint64_t(distance) * uint64_t(stride), length);
  entry->target_valid = true;
  entry->target_first = last.first;
  entry->target_last = last.last;
  return event;
}

}  // namespace kdy
