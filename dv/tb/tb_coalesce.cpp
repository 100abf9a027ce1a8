// Coalesced segment, strided and indexed access tests
#include <algorithm>
#include <cstdio>
#include <string>

#include "tb_program.h"

namespace tb {

namespace {

constexpr uint64_t LOAD_REGION = PLAIN_BASE + 0x20000ull;
constexpr uint64_t STORE_REGION = PLAIN_BASE + 0x30000ull;
constexpr uint64_t REGION_LINES = 0x100;
constexpr uint64_t REGION_MARGIN_LINES = 40;
constexpr uint64_t FAULT_VA = 0x00300000ull;
constexpr uint64_t FAULT_PA = 0x80C00000ull;
constexpr unsigned STRIDE_REG = 13;
constexpr unsigned INDEX_REG = 24;
constexpr unsigned VMUL_FUNCT6 = 0x25;
constexpr unsigned VID_FUNCT6 = 0x14;
constexpr unsigned VID_VS1 = 0x11;
constexpr uint64_t SPARSE_MASKS[] = {0x5555555555555555ull, 0x1111111111111111ull, 0x8421084210842108ull,
                                     0xF0F0F0F0F0F0F0F0ull, 0x0101010101010101ull, 0x7FFFFFFFFFFFFFFEull};

unsigned log2_of(unsigned value) {
  return static_cast<unsigned>(__builtin_ctz(value));
}

unsigned regs_of(int emul_log) {
  return emul_log > 0 ? 1u << std::min(emul_log, 3) : 1u;
}

uint64_t vlmax_of(unsigned sew, int lmul_log) {
  return lmul_log >= 0 ? (256u << lmul_log) / sew : (256u >> -lmul_log) / sew;
}

unsigned lmul_code_of(int lmul_log) {
  return static_cast<unsigned>(lmul_log & 7);
}

// A vtype with SEW equal to the data EEW and room for nf field groups
struct Shape {
  unsigned eew = 8;
  unsigned bytes = 1;
  unsigned fields = 1;
  int lmul_log = 0;
  unsigned regs = 1;
  uint64_t vlmax = 0;
  uint64_t vl = 0;
};

Shape pick_shape(Builder& b, unsigned eew, unsigned fields, bool full = false) {
  Shape shape;
  shape.eew = eew;
  shape.bytes = eew / 8;
  shape.fields = fields;
  int lowest = std::max(-3, static_cast<int>(log2_of(eew)) - 6);
  int highest = static_cast<int>(log2_of(8 / fields));
  shape.lmul_log = lowest + static_cast<int>(b.pick(static_cast<uint64_t>(highest - lowest + 1)));
  shape.regs = regs_of(shape.lmul_log);
  shape.vlmax = vlmax_of(eew, shape.lmul_log);
  shape.vl = full || b.chance(0.4) ? shape.vlmax : 1 + b.pick(shape.vlmax);
  if (!full && b.chance(0.03)) shape.vl = 0;
  b.set(eew, lmul_code_of(shape.lmul_log), shape.vl);
  return shape;
}

// A register group of every field, clear of v0
unsigned pick_group(Builder& b, const Shape& shape) {
  unsigned span = shape.fields * shape.regs;
  return shape.regs * (1 + static_cast<unsigned>(b.pick((32 - span) / shape.regs)));
}

// Line-aligned, beat-aligned, EEW-aligned, or with the first segments across a line
uint64_t pick_base(Builder& b, uint64_t region, const Shape& shape) {
  uint64_t line = region + (REGION_MARGIN_LINES + b.pick(REGION_LINES - 2 * REGION_MARGIN_LINES)) * 64;
  uint64_t segment = shape.fields * shape.bytes;
  switch (b.pick(4)) {
    case 0: return line;
    case 1: return line + b.pick(4) * 16;
    case 2: return line + b.pick(64 / shape.bytes) * shape.bytes;
    default: return line + 64 - shape.bytes * (1 + b.pick(std::max<uint64_t>(1, segment / shape.bytes)));
  }
}

void set_mask(Builder& b, uint64_t pattern) {
  b.set(64, 0, 4);
  b.int_op(VMV, VX, 0, 0, 0, pattern, false);
}

// Set v0 to a sparse pattern or leave the random one, then restore the shape's vtype
bool pick_mask(Builder& b, const Shape& shape, double chance) {
  if (!b.chance(chance)) return false;
  if (b.chance(0.5)) {
    set_mask(b, SPARSE_MASKS[b.pick(sizeof(SPARSE_MASKS) / sizeof(SPARSE_MASKS[0]))]);
    b.set(shape.eew, lmul_code_of(shape.lmul_log), shape.vl);
  }
  return true;
}

// A vstart inside a row, past its first segment
void pick_vstart(Builder& b, const Shape& shape) {
  uint64_t row = 16 / shape.bytes;
  if (shape.vl < 2) return;
  uint64_t start = b.pick(shape.vl);
  if (row > 1 && start % row == 0) start += 1 + b.pick(row - 1);
  b.write_vstart(std::min<uint64_t>(start, shape.vl - 1));
}

// Map a page whose neighbour faults, above or below it, with a fix for its first trap
uint64_t fault_page(Builder& b, unsigned pair, bool below, bool fixable) {
  uint64_t va = FAULT_VA + pair * 0x2000ull;
  Mapping page;
  page.va = below ? va + 0x1000 : va;
  page.pa = FAULT_PA + pair * 0x2000ull + (below ? 0x1000 : 0);
  b.program.table.push_back(page);
  Mapping fault;
  fault.kind = fixable ? Mapping::PAGE_FAULT : Mapping::ACCESS_FAULT;
  fault.va = below ? va : va + 0x1000;
  b.program.table.push_back(fault);
  if (fixable) {
    Mapping fix;
    fix.va = fault.va;
    fix.pa = FAULT_PA + pair * 0x2000ull + (below ? 0 : 0x1000);
    b.program.fixes.push_back(fix);
  }
  return va + 0x1000;
}

// Fill an index group with i x pitch, and move a sparse set of indices off the pattern when asked
void pitch_indices(Builder& b, unsigned index_eew, int index_lmul_log, uint64_t vl, uint64_t pitch, bool broken,
                   unsigned data_bytes) {
  if (broken) set_mask(b, SPARSE_MASKS[b.pick(sizeof(SPARSE_MASKS) / sizeof(SPARSE_MASKS[0]))]);
  b.set(index_eew, lmul_code_of(index_lmul_log), vl);
  b.emit(enc::op(VID_FUNCT6, false, 0, VID_VS1, enc::OPMVV, INDEX_REG));
  b.emit(enc::op(VMUL_FUNCT6, false, INDEX_REG, 11, enc::OPMVX, INDEX_REG), pitch);
  if (broken) b.int_op(VADD, VX, INDEX_REG, INDEX_REG, 0, data_bytes * (1 + b.pick(12)), true);
}

// One indexed access of nf fields whose indices step by nf x SEW, or nearly so, leaving its data vtype
Shape index_pitch_access(Builder& b, uint64_t load_base, uint64_t store_base, bool broken) {
  unsigned sew = 8u << b.pick(4);
  unsigned fields = 1 + static_cast<unsigned>(b.pick(8));
  int lowest = std::max(-3, static_cast<int>(log2_of(sew)) - 6);
  int highest = static_cast<int>(log2_of(8 / fields));
  int lmul_log = lowest + static_cast<int>(b.pick(static_cast<uint64_t>(highest - lowest + 1)));

  // Find an index EEW whose group fits
  std::vector<unsigned> widths;
  for (unsigned index_eew : {8u, 16u, 32u, 64u}) {
    int index_log = lmul_log + static_cast<int>(log2_of(index_eew)) - static_cast<int>(log2_of(sew));
    if (index_log >= -3 && index_log <= 3 && (index_log >= 0 || index_eew <= (64u >> -index_log)))
      widths.push_back(index_eew);
  }
  Shape shape;
  if (widths.empty()) return shape;
  unsigned index_eew = widths[b.pick(widths.size())];
  int index_log = lmul_log + static_cast<int>(log2_of(index_eew)) - static_cast<int>(log2_of(sew));
  uint64_t vlmax = vlmax_of(sew, lmul_log);
  uint64_t vl = b.chance(0.4) ? vlmax : 1 + b.pick(vlmax);
  unsigned bytes = sew / 8;
  pitch_indices(b, index_eew, index_log, vl, fields * bytes, broken, bytes);

  // Load into v8 to v15, store from v16 to v23, both clear of the index group at v24
  b.set(sew, lmul_code_of(lmul_log), vl);
  unsigned regs = regs_of(lmul_log);
  bool masked = b.chance(0.3);
  uint64_t offset = (REGION_MARGIN_LINES + b.pick(REGION_LINES / 2)) * 64 + b.pick(64 / bytes) * bytes;
  b.indexed(false, b.chance(0.5), index_eew, 8, INDEX_REG, load_base + offset, masked, fields);
  b.indexed(true, b.chance(0.5), index_eew, 16, INDEX_REG, store_base + offset, b.chance(0.3), fields);
  shape.eew = sew;
  shape.lmul_log = lmul_log;
  shape.vl = vl;
  shape.regs = regs;
  return shape;
}

// One strided access with a pitch of q x EEW
void pitch_access(Builder& b, bool store, unsigned eew, unsigned pitch, unsigned fields, double mask_chance) {
  Shape shape = pick_shape(b, eew, fields);
  bool masked = pick_mask(b, shape, mask_chance);
  unsigned reg = pick_group(b, shape);
  int64_t stride = static_cast<int64_t>(pitch) * shape.bytes;
  b.strided(store, eew, reg, pick_base(b, store ? STORE_REGION : LOAD_REGION, shape), STRIDE_REG, stride, masked,
            fields);
}

// Unit-stride segment loads and stores, nf 2 to 8 at EEW 8 to 64
void test_segment_coalesce(Builder& b) {
  b.program.bus_shape = true;
  for (unsigned round = 0; round < 2; ++round) {
    for (unsigned eew : {8u, 16u, 32u, 64u}) {
      for (unsigned fields = 2; fields <= 8; ++fields) {
        Shape shape = pick_shape(b, eew, fields);
        bool masked = pick_mask(b, shape, 0.3);
        unsigned reg = pick_group(b, shape);
        b.segment(false, fields, eew, reg, pick_base(b, LOAD_REGION, shape), masked);
        b.segment(true, fields, eew, reg, pick_base(b, STORE_REGION, shape), b.chance(0.3));
      }
    }
  }

  // Put row and line boundaries at known places: 48-byte rows from 4 bytes below a line
  pick_shape(b, 8, 3, true);
  b.segment(false, 3, 8, 8, LOAD_REGION + 0x1000 - 4, false);
  b.segment(true, 3, 8, 8, STORE_REGION + 0x1000 - 4, false);
  pick_shape(b, 16, 5, true);
  b.segment(false, 5, 16, 8, LOAD_REGION + 0x1400 - 6, false);
  b.segment(true, 5, 16, 8, STORE_REGION + 0x1400 - 6, false);
}

// Segment loads and stores restarted from a vstart inside a row
void test_segment_vstart(Builder& b) {
  b.program.bus_shape = true;
  for (unsigned trial = 0; trial < 48; ++trial) {
    unsigned eew = 8u << b.pick(4);
    unsigned fields = 2 + static_cast<unsigned>(b.pick(7));
    Shape shape = pick_shape(b, eew, fields);
    bool masked = pick_mask(b, shape, 0.3);
    unsigned reg = pick_group(b, shape);
    bool store = b.chance(0.5);
    pick_vstart(b, shape);
    b.segment(store, fields, eew, reg, pick_base(b, store ? STORE_REGION : LOAD_REGION, shape), masked);
  }
}

// Eight-field segments across a 4 KB page, faulting and resumed, or between two mapped frames
void test_segment_page(Builder& b) {
  b.program.bus_shape = true;
  b.map_plain_table();
  b.context = translated_context();
  unsigned pair = 0;
  for (unsigned eew : {8u, 16u, 32u, 64u}) {
    for (bool store : {false, true}) {
      for (bool masked : {false, true}) {
        set_mask(b, SPARSE_MASKS[0]);
        Shape shape = pick_shape(b, eew, 8, true);
        uint64_t boundary = fault_page(b, pair++, false, true);
        uint64_t segment = 2 * (1 + b.pick(shape.vl / 2 - 1));
        uint64_t split = 1 + b.pick(7);
        uint64_t base = boundary - segment * 8 * shape.bytes - split * shape.bytes;
        b.segment(store, 8, eew, 8, base, masked);

        // Cross between two mapped frames of the plain table
        uint64_t page = PAGE4K_VA + (1 + b.pick(PAGE4K_COUNT - 2)) * 0x1000ull;
        b.segment(store, 8, eew, 8, page - segment * 8 * shape.bytes - split * shape.bytes, masked);
      }
    }
  }
  b.program.min_restarts = static_cast<int>(pair);
}

// Strided accesses with a stride of q x EEW for q = 1 to 8 and nf up to q, and a few past 8
void test_stride_pitch(Builder& b) {
  b.program.bus_shape = true;
  for (unsigned eew : {8u, 16u, 32u, 64u}) {
    for (unsigned pitch = 1; pitch <= 8; ++pitch) {
      unsigned fields = 1 + static_cast<unsigned>(b.pick(pitch));
      pitch_access(b, false, eew, pitch, fields, 0.3);
      pitch_access(b, true, eew, pitch, fields, 0.3);
    }
    pitch_access(b, false, eew, 9 + static_cast<unsigned>(b.pick(8)), 1, 0.3);
    pitch_access(b, true, eew, 2, 3, 0.3);
  }
}

// Strided segments whose masks leave gaps in every row
void test_stride_gaps(Builder& b) {
  b.program.bus_shape = true;
  for (unsigned trial = 0; trial < 40; ++trial) {
    unsigned eew = 8u << b.pick(4);
    unsigned fields = 2 + static_cast<unsigned>(b.pick(3));
    unsigned pitch = fields + static_cast<unsigned>(b.pick(9 - fields));
    pitch_access(b, trial % 2 == 1, eew, pitch, fields, 1.0);
  }
}

// Stride -EEW at every offset within a beat, which merges only inside one aligned beat
void test_stride_descending(Builder& b) {
  b.program.bus_shape = true;
  for (unsigned eew : {8u, 16u, 32u, 64u}) {
    unsigned bytes = eew / 8;
    for (unsigned offset = 0; offset < 16; offset += bytes) {
      Shape shape = pick_shape(b, eew, 1);
      bool masked = pick_mask(b, shape, 0.3);
      unsigned reg = pick_group(b, shape);
      bool store = b.chance(0.5);
      if (b.chance(0.2)) pick_vstart(b, shape);
      uint64_t line = (store ? STORE_REGION : LOAD_REGION) + (REGION_LINES - 4 - b.pick(REGION_LINES / 2)) * 64;
      b.strided(store, eew, reg, line + b.pick(4) * 16 + offset, STRIDE_REG, -static_cast<int64_t>(bytes), masked);
    }

    // Run long loads at m8 whose rows start inside a beat, with a last row of one element
    b.set(eew, 3, vlmax_of(eew, 3) / 2 + 1);
    for (unsigned offset = 0; offset < 16; offset += bytes)
      b.strided(false, eew, 16, LOAD_REGION + (REGION_LINES - 8) * 64 + offset, STRIDE_REG,
                -static_cast<int64_t>(bytes), false);

    // Give the same stride to two fields, and twice the stride to one, which never merge
    Shape shape = pick_shape(b, eew, 2);
    uint64_t top = LOAD_REGION + (REGION_LINES - 8) * 64;
    b.strided(false, eew, pick_group(b, shape), top, STRIDE_REG, -static_cast<int64_t>(bytes), false, 2);
    shape = pick_shape(b, eew, 1);
    b.strided(true, eew, pick_group(b, shape), top + 0x10000, STRIDE_REG, -2 * static_cast<int64_t>(bytes),
              false);
  }
}

// Zero stride in a register and rs2 = x0, one request per active segment
void test_stride_zero_shape(Builder& b) {
  b.program.bus_shape = true;
  for (unsigned trial = 0; trial < 32; ++trial) {
    unsigned eew = 8u << b.pick(4);
    unsigned fields = 1 + static_cast<unsigned>(b.pick(4));
    Shape shape = pick_shape(b, eew, fields);
    bool masked = pick_mask(b, shape, 0.3);
    unsigned reg = pick_group(b, shape);
    bool store = trial % 2 == 1;
    unsigned stride_reg = b.chance(0.5) ? 0 : STRIDE_REG;
    b.strided(store, eew, reg, pick_base(b, store ? STORE_REGION : LOAD_REGION, shape), stride_reg, 0, masked,
              fields);
  }
}

// Indexed segments whose indices step by nf x SEW, and ones with a few indices off the step
void test_index_pitch(Builder& b) {
  b.program.bus_shape = true;
  for (unsigned trial = 0; trial < 48; ++trial) index_pitch_access(b, LOAD_REGION, STORE_REGION, trial % 3 == 2);
}

// Faults inside a coalesced run of each pattern, fixed and resumed, or left trapped
void test_coalesce_fault(Builder& b) {
  b.program.bus_shape = true;
  b.map_plain_table();
  b.context = translated_context();
  unsigned pair = 0;
  int restarts = 0;
  for (unsigned round = 0; round < 4; ++round) {
    bool fixable = round != 3;
    for (unsigned eew : {8u, 16u, 32u, 64u}) {
      unsigned bytes = eew / 8;
      uint64_t row = 16 / bytes;

      // Unit-stride segments, faulting in the middle of a row
      unsigned fields = 2 + static_cast<unsigned>(b.pick(3));
      Shape shape = pick_shape(b, eew, fields, true);
      uint64_t boundary = fault_page(b, pair++, false, fixable);
      uint64_t segment = std::min<uint64_t>(shape.vl - 1, row / 2 + b.pick(shape.vl));
      bool store = b.chance(0.5);
      b.segment(store, fields, eew, pick_group(b, shape), boundary - segment * fields * bytes, false);
      restarts += fixable && segment > 0;

      // A pitch of q x EEW
      unsigned pitch = fields + static_cast<unsigned>(b.pick(9 - fields));
      shape = pick_shape(b, eew, fields, true);
      boundary = fault_page(b, pair++, false, fixable);
      segment = std::min<uint64_t>(shape.vl - 1, 1 + b.pick(shape.vl));
      b.strided(b.chance(0.5), eew, pick_group(b, shape), boundary - segment * pitch * bytes, STRIDE_REG,
                static_cast<int64_t>(pitch) * bytes, false, fields);
      restarts += fixable;

      // Stride -EEW running down into a faulting page
      shape = pick_shape(b, eew, 1, true);
      boundary = fault_page(b, pair++, true, fixable);
      segment = std::min<uint64_t>(shape.vl - 1, 1 + b.pick(shape.vl));
      b.strided(b.chance(0.5), eew, pick_group(b, shape), boundary + (segment - 1) * bytes, STRIDE_REG,
                -static_cast<int64_t>(bytes), false);
      restarts += fixable;
    }

    // Indices stepping by nf x SEW over a page boundary
    b.set(32, 0, 8);
    uint64_t boundary = fault_page(b, pair++, false, fixable);
    pitch_indices(b, 32, 0, 8, 2 * 4, false, 4);
    b.set(32, 0, 8);
    b.indexed(b.chance(0.5), b.chance(0.5), 32, 8, INDEX_REG, boundary - 8 * (1 + b.pick(6)), false, 2);
    restarts += fixable;
  }
  b.program.min_restarts = restarts;
}

// The coalesced patterns under bus errors, slow windows and W gaps
void test_coalesce_errors(Builder& b) {
  b.program.bus_shape = true;
  b.program.error_rate = 0.15;
  b.program.slow_windows.push_back({LOAD_REGION + 0x2000, LOAD_REGION + 0x3000, 30, 200, 0});
  b.program.slow_windows.push_back({STORE_REGION + 0x2000, STORE_REGION + 0x3000, 20, 150, 12});
  for (unsigned trial = 0; trial < 64; ++trial) {
    unsigned eew = 8u << b.pick(4);
    switch (b.pick(4)) {
      case 0: {
        unsigned fields = 2 + static_cast<unsigned>(b.pick(7));
        Shape shape = pick_shape(b, eew, fields);
        bool masked = pick_mask(b, shape, 0.3);
        bool store = b.chance(0.5);
        b.segment(store, fields, eew, pick_group(b, shape), pick_base(b, store ? STORE_REGION : LOAD_REGION, shape),
                  masked);
        break;
      }
      case 1: {
        unsigned pitch = 1 + static_cast<unsigned>(b.pick(8));
        pitch_access(b, b.chance(0.5), eew, pitch, 1 + static_cast<unsigned>(b.pick(pitch)), 0.3);
        break;
      }
      case 2: {
        Shape shape = pick_shape(b, eew, 1);
        bool store = b.chance(0.5);
        uint64_t top = (store ? STORE_REGION : LOAD_REGION) + (REGION_LINES - 4 - b.pick(REGION_LINES / 2)) * 64;
        b.strided(store, eew, pick_group(b, shape), top + b.pick(64 / shape.bytes) * shape.bytes, STRIDE_REG,
                  -static_cast<int64_t>(shape.bytes), pick_mask(b, shape, 0.3));
        break;
      }
      default: index_pitch_access(b, LOAD_REGION, STORE_REGION, b.chance(0.3)); break;
    }
  }
}

// Segments per cycle of unit-stride segment loads with every element active, against the fixed memory
void test_segment_rate(Builder& b) {
  b.program.fixed_memory = true;
  b.program.query_rate = 0.0;
  b.program.bus_shape = true;
  struct Case {
    unsigned fields, eew;
    int lmul_log;
  };
  const Case cases[] = {{4, 8, 1}, {2, 32, 2}, {2, 8, 2}, {8, 8, 0}, {3, 16, 1}, {8, 64, 0}, {1, 8, 3}};
  struct Entry {
    size_t step;
    Case shape;
    uint64_t vl;
  };
  std::vector<Entry> loads;
  for (unsigned index = 0; index < sizeof(cases) / sizeof(cases[0]); ++index) {
    const Case& shape = cases[index];
    uint64_t vl = vlmax_of(shape.eew, shape.lmul_log);
    b.set(shape.eew, lmul_code_of(shape.lmul_log), vl);
    b.settle_next();
    loads.push_back({b.next_step(), shape, vl});
    if (shape.fields == 1)
      b.unit_load(shape.eew, 8, LOAD_REGION + index * 0x800, false);
    else
      b.segment(false, shape.fields, shape.eew, 8, LOAD_REGION + index * 0x800, false);
  }

  b.program.measure = [loads](const Timeline& timeline) -> std::string {
    for (const Entry& load : loads) {
      auto dispatched = timeline.dispatch.find(load.step);
      auto last = timeline.last_write.find(load.step);
      auto response = timeline.response.find(load.step);
      if (dispatched == timeline.dispatch.end() || last == timeline.last_write.end() ||
          response == timeline.response.end())
        return "segment load at step " + std::to_string(load.step) + " has no dispatch, write or response";
      uint64_t done = std::max(last->second, response->second) - dispatched->second;
      uint64_t bytes = load.vl * load.shape.fields * load.shape.eew / 8;
      std::string name = load.shape.fields == 1 ? "vle" : "vlseg" + std::to_string(load.shape.fields) + "e";
      std::printf("[tb] segment_rate: %s%u.v at m%u, vl %llu: %llu cycles from dispatch to done, "
                  "%.3f segments and %.2f bytes per cycle\n",
                  name.c_str(), load.shape.eew, 1u << load.shape.lmul_log, static_cast<unsigned long long>(load.vl),
                  static_cast<unsigned long long>(done), static_cast<double>(load.vl) / static_cast<double>(done),
                  static_cast<double>(bytes) / static_cast<double>(done));
    }
    return "";
  };
}

}  // namespace

// Coalesced strided, indexed and unit-stride segment accesses in generated programs. The vtype that the
// access leaves is handed back to the generator.
void random_coalesce_access(Builder& b, bool translate, unsigned& sew, unsigned& lmul_code) {
  unsigned eew = 8u << b.pick(4);
  uint64_t region = translate ? PAGE4K_VA + b.pick(4) * 0x1000ull - REGION_MARGIN_LINES * 64 : LOAD_REGION;
  if (!translate && b.chance(0.5)) region = STORE_REGION;
  bool store = b.chance(0.5);
  Shape shape;
  switch (b.pick(5)) {
    case 0:
    case 1: {
      unsigned fields = 2 + static_cast<unsigned>(b.pick(7));
      shape = pick_shape(b, eew, fields);
      bool masked = pick_mask(b, shape, 0.4);
      if (b.chance(0.1)) pick_vstart(b, shape);
      b.segment(store, fields, eew, pick_group(b, shape), pick_base(b, region, shape), masked,
                !store && b.chance(0.15));
      break;
    }
    case 2: {
      unsigned pitch = 1 + static_cast<unsigned>(b.pick(8));
      unsigned fields = 1 + static_cast<unsigned>(b.pick(pitch));
      shape = pick_shape(b, eew, fields);
      bool masked = pick_mask(b, shape, 0.4);
      b.strided(store, eew, pick_group(b, shape), pick_base(b, region, shape), STRIDE_REG,
                static_cast<int64_t>(pitch) * shape.bytes, masked, fields);
      break;
    }
    case 3: {
      shape = pick_shape(b, eew, 1);
      bool masked = pick_mask(b, shape, 0.4);
      uint64_t top = region + (REGION_MARGIN_LINES + b.pick(REGION_LINES / 2)) * 64 +
                     b.pick(64 / shape.bytes) * shape.bytes;
      b.strided(store, eew, pick_group(b, shape), top, STRIDE_REG, -static_cast<int64_t>(shape.bytes), masked);
      break;
    }
    default:
      shape = index_pitch_access(b, region, region, b.chance(0.3));
      break;
  }
  sew = shape.eew;
  lmul_code = lmul_code_of(shape.lmul_log);
}

namespace {

void test_random_coalesce(Builder& b) {
  b.program.bus_shape = true;
  random_program(b, 600, false, ArithMix::NONE, true, true);
}

void test_random_coalesce_xlate(Builder& b) {
  b.program.bus_shape = true;
  b.map_plain_table();
  b.context = translated_context();
  random_program(b, 600, true, ArithMix::NONE, true, true);
}

void test_random_coalesce_errors(Builder& b) {
  b.program.bus_shape = true;
  b.program.error_rate = 0.1;
  b.map_plain_table();
  b.context = translated_context();
  random_program(b, 500, true, ArithMix::NONE, true, true);
}

}  // namespace

void add_coalesce_tests(std::map<std::string, TestBuilder>& table) {
  table["segment_coalesce"] = test_segment_coalesce;
  table["segment_vstart"] = test_segment_vstart;
  table["segment_page"] = test_segment_page;
  table["stride_pitch"] = test_stride_pitch;
  table["stride_gaps"] = test_stride_gaps;
  table["stride_descending"] = test_stride_descending;
  table["stride_zero_shape"] = test_stride_zero_shape;
  table["index_pitch"] = test_index_pitch;
  table["coalesce_fault"] = test_coalesce_fault;
  table["coalesce_errors"] = test_coalesce_errors;
  table["segment_rate"] = test_segment_rate;
  table["random_coalesce"] = test_random_coalesce;
  table["random_coalesce_xlate"] = test_random_coalesce_xlate;
  table["random_coalesce_errors"] = test_random_coalesce_errors;
}

}  // namespace tb
