// Sparse memory and Sv39 leaf table
#include "kdy_model.h"

namespace kdy {

namespace {

uint64_t mix(uint64_t x) {
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

uint8_t fill(uint64_t seed, uint64_t pa) {
  return uint8_t(mix(mix(seed) ^ (pa >> 3)) >> (8 * (pa & 7)));
}

constexpr uint64_t kVaMask = (1ull << 39) - 1;
constexpr uint64_t kPpnMask = (1ull << 28) - 1;

uint64_t page_bytes(PageSize size) {
  return size == PAGE_1G ? 1ull << 30 : size == PAGE_2M ? 1ull << 21 : 1ull << 12;
}

uint64_t page_base(uint64_t va, PageSize size) {
  return va & kVaMask & ~(page_bytes(size) - 1);
}

}  // namespace

uint8_t Memory::read(uint64_t pa) const {
  auto it = bytes_.find(pa);
  return it != bytes_.end() ? it->second : fill(seed_, pa);
}

void Memory::write(uint64_t pa, uint8_t value) { bytes_[pa] = value; }

void Memory::set_fill_seed(uint64_t seed) { seed_ = seed; }

bool Memory::equal(const Memory& other, uint64_t* first_diff) const {
  bool same = true;
  uint64_t first = ~0ull;

  // Compare the union of written bytes
  for (const auto& [pa, value] : bytes_) {
    if (value != other.read(pa)) {
      same = false;
      if (pa < first) first = pa;
      break;
    }
  }
  for (const auto& [pa, value] : other.bytes_) {
    if (pa >= first) break;
    if (value != read(pa)) {
      same = false;
      first = pa;
      break;
    }
  }

  if (!same && first_diff) *first_diff = first;
  return same;
}

void PageTable::map(uint64_t va, uint64_t pa, PageSize size, bool r, bool w,
                    bool x, bool u, bool a, bool d) {
  Leaf leaf;
  leaf.size = size;
  leaf.result.ppn = (pa >> 12) & kPpnMask & ~((page_bytes(size) >> 12) - 1);
  leaf.result.size = size;
  leaf.result.r = r;
  leaf.result.w = w;
  leaf.result.x = x;
  leaf.result.u = u;
  leaf.result.a = a;
  leaf.result.d = d;
  leaves_[page_base(va, size)] = leaf;
}

void PageTable::map_fault(uint64_t va, PageSize size, bool access_fault) {
  Leaf leaf;
  leaf.size = size;
  leaf.result.size = size;
  leaf.result.page_fault = !access_fault;
  leaf.result.access_fault = access_fault;
  leaves_[page_base(va, size)] = leaf;
}

void PageTable::unmap(uint64_t va) {
  for (PageSize size : {PAGE_1G, PAGE_2M, PAGE_4K}) {
    auto it = leaves_.find(page_base(va, size));
    if (it != leaves_.end() && it->second.size == size) {
      leaves_.erase(it);
      return;
    }
  }
}

void PageTable::clear() { leaves_.clear(); }

WalkResult PageTable::walk(uint64_t vpn) const {
  uint64_t va = (vpn << 12) & kVaMask;

  // Find the leaf a top-down walk reaches first
  for (PageSize size : {PAGE_1G, PAGE_2M, PAGE_4K}) {
    auto it = leaves_.find(page_base(va, size));
    if (it != leaves_.end() && it->second.size == size) return it->second.result;
  }

  WalkResult miss;
  miss.page_fault = true;
  return miss;
}

}  // namespace kdy
