// Bus shape of coalesced accesses
#include <algorithm>
#include <cstdio>

#include "tb_env.h"

namespace tb {

namespace {

constexpr uint64_t BEAT_BYTES = 16;

// Count the naturally aligned chunks, none wider than a field, that cover a partly active beat,
// the widest that fits at each lowest remaining byte
unsigned chunks_of(uint16_t strobe, unsigned field_bytes) {
  unsigned count = 0;
  unsigned position = 0;
  while (position < BEAT_BYTES) {
    if (!(strobe >> position & 1u)) {
      ++position;
      continue;
    }
    unsigned size = field_bytes;
    while (size > 1) {
      uint32_t want = ((1u << size) - 1u) << position;
      if (position % size == 0 && position + size <= BEAT_BYTES && (strobe & want) == want) break;
      size /= 2;
    }
    ++count;
    position += size;
  }
  return count;
}

// Read each request like a unit-stride line: a fully active beat with size 16, other bytes in chunks
ShapeFigures figures_of(const std::vector<kdy::MemAccess>& accesses, bool alone, unsigned field_bytes) {
  std::map<std::pair<uint32_t, uint64_t>, uint16_t> beats;
  for (const kdy::MemAccess& access : accesses) {
    uint32_t request = alone ? access.request_alone : access.request;
    beats[{request, access.pa / BEAT_BYTES}] |= static_cast<uint16_t>(1u << (access.pa % BEAT_BYTES));
  }
  ShapeFigures figures;
  bool store = !accesses.empty() && accesses.front().write;
  for (const auto& [key, strobe] : beats) {
    uint64_t beat = key.second * BEAT_BYTES;
    unsigned bytes = static_cast<unsigned>(__builtin_popcount(strobe));
    if (store)
      figures.write_beats.push_back({beat, strobe});
    else if (bytes == BEAT_BYTES)
      figures.full_reads.push_back(beat);
    else
      figures.element_reads += chunks_of(strobe, field_bytes);
  }
  std::sort(figures.full_reads.begin(), figures.full_reads.end());
  std::sort(figures.write_beats.begin(), figures.write_beats.end());
  return figures;
}

std::string describe(const ShapeFigures& figures, bool store) {
  char text[160];
  if (store)
    std::snprintf(text, sizeof(text), "%zu write beats", figures.write_beats.size());
  else
    std::snprintf(text, sizeof(text), "%zu size-16 reads and %llu element reads", figures.full_reads.size(),
                  static_cast<unsigned long long>(figures.element_reads));
  return text;
}

// First beat that one list holds and the other does not
template <typename T>
bool first_difference(const std::vector<T>& want, const std::vector<T>& seen, T& only_want, bool& in_want) {
  std::vector<T> missing, extra;
  std::set_difference(want.begin(), want.end(), seen.begin(), seen.end(), std::back_inserter(missing));
  std::set_difference(seen.begin(), seen.end(), want.begin(), want.end(), std::back_inserter(extra));
  if (!missing.empty()) {
    only_want = missing.front();
    in_want = true;
    return true;
  }
  if (!extra.empty()) {
    only_want = extra.front();
    in_want = false;
    return true;
  }
  return false;
}

}  // namespace

void ShapeCheck::expect(uint64_t serial, size_t step, bool prologue, uint32_t insn, unsigned field_bytes,
                        const std::vector<kdy::MemAccess>& accesses) {
  if (accesses.empty()) return;
  Entry entry;
  entry.step = step;
  entry.prologue = prologue;
  entry.insn = insn;
  entry.field_bytes = field_bytes;
  entry.split = figures_of(accesses, false, field_bytes);
  entry.alone = figures_of(accesses, true, field_bytes);
  entries_[serial] = entry;
}

// Sort one read transfer by the bytes that the model expects in it
void ShapeCheck::read_transfer(const std::vector<ByteExpect>& transfer, uint64_t begin, unsigned bytes) {
  if (transfer.empty()) return;
  bool one_access = std::all_of(transfer.begin(), transfer.end(),
                                [&](const ByteExpect& expect) { return expect.serial == transfer.front().serial; });
  for (const ByteExpect& expect : transfer) {
    auto entry = entries_.find(expect.serial);
    if (entry == entries_.end()) continue;
    Entry& access = entry->second;
    if (!one_access || transfer.size() != bytes)
      ++access.other_reads;
    else if (bytes == BEAT_BYTES)
      access.seen.full_reads.push_back(begin);
    else if (bytes <= access.field_bytes && begin % bytes == 0)
      ++access.seen.element_reads;
    else
      ++access.other_reads;
    if (!one_access) continue;
    break;
  }
}

void ShapeCheck::write_beat(const std::vector<ByteExpect>& taken, uint64_t container) {
  if (taken.empty()) ++empty_beats_;
  std::map<uint64_t, uint16_t> strobes;
  for (const ByteExpect& expect : taken) strobes[expect.serial] |= static_cast<uint16_t>(1u << (expect.pa - container));
  for (const auto& [serial, strobe] : strobes) {
    auto entry = entries_.find(serial);
    if (entry != entries_.end()) entry->second.seen.write_beats.push_back({container, strobe});
  }
}

// Drop the accesses that a reset cut short
void ShapeCheck::clear() {
  discarded_ += entries_.size();
  entries_.clear();
}

void ShapeCheck::finish() {
  for (auto& [serial, entry] : entries_) {
    ShapeFigures& seen = entry.seen;
    std::sort(seen.full_reads.begin(), seen.full_reads.end());
    std::sort(seen.write_beats.begin(), seen.write_beats.end());
    bool store = !entry.split.write_beats.empty();
    bool split = entry.other_reads == 0 && seen == entry.split;
    bool alone = entry.other_reads == 0 && seen == entry.alone;
    ++checked_;
    full_reads_ += seen.full_reads.size();
    element_reads_ += seen.element_reads;
    write_beats_ += seen.write_beats.size();
    if (split && !alone) ++split_only_;
    if (alone && !split) ++alone_only_;
    if (split || alone) continue;

    // Name the first beat that differs from the reading where a crossing segment joins its lines
    std::string detail;
    char text[200];
    if (store) {
      std::pair<uint64_t, uint16_t> beat;
      bool in_want = false;
      if (first_difference(entry.split.write_beats, seen.write_beats, beat, in_want)) {
        std::snprintf(text, sizeof(text), "; write beat 0x%llx strobe 0x%04x %s",
                      static_cast<unsigned long long>(beat.first), beat.second,
                      in_want ? "expected and not seen" : "seen and not expected");
        detail = text;
      }
    } else {
      uint64_t beat = 0;
      bool in_want = false;
      if (first_difference(entry.split.full_reads, seen.full_reads, beat, in_want)) {
        std::snprintf(text, sizeof(text), "; size-16 read of 0x%llx %s", static_cast<unsigned long long>(beat),
                      in_want ? "expected and not seen" : "seen and not expected");
        detail = text;
      }
      if (entry.other_reads) {
        std::snprintf(text, sizeof(text), "; %llu reads that are neither",
                      static_cast<unsigned long long>(entry.other_reads));
        detail += text;
      }
    }
    fail("insn 0x%08x (step %zu%s, EEW %u bytes) made %s, expected %s%s%s", entry.insn, entry.step,
         entry.prologue ? " of the prologue" : "", entry.field_bytes, describe(seen, store).c_str(),
         describe(entry.split, store).c_str(),
         entry.split == entry.alone ? "" : (" or " + describe(entry.alone, store)).c_str(), detail.c_str());
  }
  std::printf("[tb] bus shape: %zu accesses checked (%zu cut short by reset), %llu size-16 reads, %llu element "
              "reads, %llu write beats (%zu more with no strobe); %zu fit only crossing segments joining their "
              "lines' requests, %zu only crossing segments standing alone\n",
              checked_, discarded_, static_cast<unsigned long long>(full_reads_),
              static_cast<unsigned long long>(element_reads_), static_cast<unsigned long long>(write_beats_),
              empty_beats_, split_only_, alone_only_);
  if (checked_ == 0) fail("the bus shape check saw no access");
  entries_.clear();
}

}  // namespace tb
