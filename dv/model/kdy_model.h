// Keady-VPU transaction-level reference model
#ifndef KDY_MODEL_H
#define KDY_MODEL_H

#include <cstdint>
#include <map>
#include <string>
#include <vector>

namespace kdy {

// Physical memory, byte addressed, sparse; unwritten bytes read as fill(pa)
class Memory {
 public:
  uint8_t read(uint64_t pa) const;
  void write(uint64_t pa, uint8_t value);
  void set_fill_seed(uint64_t seed);
  bool equal(const Memory& other, uint64_t* first_diff) const;

 private:
  std::map<uint64_t, uint8_t> bytes_;
  uint64_t seed_ = 0;
};

enum PageSize { PAGE_4K = 0, PAGE_2M = 1, PAGE_1G = 2 };

struct WalkResult {
  bool page_fault = false;
  bool access_fault = false;
  uint64_t ppn = 0;  // PA bits 39..12 of the page base
  PageSize size = PAGE_4K;
  bool r = false, w = false, x = false, u = false, a = false, d = false;
};

// Sv39 translations as the core's walker returns them
class PageTable {
 public:
  void map(uint64_t va, uint64_t pa, PageSize size, bool r, bool w, bool x,
           bool u, bool a, bool d);
  void map_fault(uint64_t va, PageSize size, bool access_fault);
  void unmap(uint64_t va);
  void clear();
  WalkResult walk(uint64_t vpn) const;

 private:
  struct Leaf {
    PageSize size;
    WalkResult result;
  };
  std::map<uint64_t, Leaf> leaves_;  // keyed by VA of the page base
};

struct Dispatch {
  uint32_t insn = 0;
  uint64_t rs1 = 0, rs2 = 0;
  uint8_t priv = 3;  // 0 U, 1 S, 3 M
  bool xlate = false;
  uint16_t asid = 0;
  bool sum = false, mxr = false;
  uint8_t frm = 0;
};

enum RspKind { RSP_DONE = 0, RSP_SCALAR = 1, RSP_TRAP = 2 };

struct Response {
  RspKind kind = RSP_DONE;
  uint64_t scalar = 0;
  uint8_t fflags = 0;
  bool vxsat = false;
  uint8_t cause = 0;
  uint64_t tval = 0;
  uint8_t vstart = 0;
};

// One expected register-file write of one EG (128 bits)
struct EgWrite {
  unsigned eg = 0;          // 0..63, EG g is register g/2, half g%2
  uint8_t data[16] = {};    // value of each byte after the write
  uint16_t be = 0;          // bytes that change
  uint8_t known[16] = {};   // per byte, bits whose value the model knows
};

// One byte of memory touched by an active element, in element order
struct MemAccess {
  uint64_t pa = 0;
  bool write = false;
  uint8_t value = 0;     // value written, or value the load returns
  uint64_t element = 0;  // element index, or segment index for segments
  unsigned field = 0;    // field within the segment
  unsigned field_bytes = 1;
  unsigned offset = 0;   // byte within the field
  uint64_t va = 0;
  // Line request of the byte under the coalescing rules, numbered in issue
  // order. A segment that crosses a line either has its fields join the
  // requests of their lines (request) or stands alone (request_alone).
  uint32_t request = 0;
  uint32_t request_alone = 0;
};

// Prefetch CSR kdypf
constexpr unsigned kCsrKdypf = 0x7c0;
constexpr unsigned kKdypfSizeMin = 12;
constexpr unsigned kKdypfSizeMax = 40;
constexpr uint64_t kKdypfReset = uint64_t(kKdypfSizeMin) << 3;

// Raw field packing, and the value that a write of raw leaves
uint64_t kdypf_value(bool enable, unsigned distance, unsigned size_log2, uint64_t base);
uint64_t kdypf_legalize(uint64_t raw);
inline bool kdypf_enabled(uint64_t csr) { return csr & 1; }
inline unsigned kdypf_distance(uint64_t csr) { return unsigned((csr >> 1) & 3) + 1; }
inline unsigned kdypf_size(uint64_t csr) { return unsigned((csr >> 3) & 63); }

// True when a physical line lies in the region of a legalized kdypf value
bool kdypf_in_region(uint64_t csr, uint64_t pa);

// One line that a training load asks for, at target distance footprint
struct PrefetchLine {
  uint64_t va = 0;
  unsigned footprint = 0;
};

// What one training load did to the table and which lines it generated,
// in queue order, with the context that they are checked under
struct PrefetchEvent {
  uint32_t insn = 0;
  uint64_t base = 0;
  int64_t stride = 0;
  uint64_t length = 0;
  unsigned distance = 0;
  bool hit = false;
  unsigned confidence = 0;
  bool first_confident = false;
  std::vector<PrefetchLine> lines;
  unsigned skipped = 0;
  Dispatch context;
};

// Stride training table of the prefetcher
class Prefetcher {
 public:
  static constexpr unsigned kEntries = 4;
  static constexpr int64_t kStrideLimit = 32768;

  struct Entry {
    bool valid = false;
    uint32_t insn = 0;
    uint64_t last_base = 0;
    int64_t stride = 0;
    unsigned confidence = 0;
    bool target_valid = false;
    uint64_t target_first = 0, target_last = 0;
  };

  void flush();
  PrefetchEvent train(const Dispatch& d, uint64_t length, unsigned distance);
  const Entry& entry(unsigned index) const { return entries_[index]; }

 private:
  Entry entries_[kEntries];
  unsigned next_ = 0;
};

struct Outcome {
  bool flushed = false;  // dropped by a pending trap: no response, no effect
  Response rsp;
  std::vector<EgWrite> writes;     // every body EG of the destination, in order
  std::vector<MemAccess> accesses; // every active byte, each once
  bool prefetch_flush = false;     // a kdypf write or sfence.vma
  bool trains = false;             // a load that trained the prefetcher
  PrefetchEvent training;
};

// A vector register group that an instruction reads, with its EEW (1 for
// a mask); Vd is the destination of a multiply-add or the data of a store
enum class SourceField { Vd, Vs1, Vs2, V0 };

struct SourceGroup {
  SourceField field;
  unsigned reg;
  unsigned regs;
  unsigned eew;
};

constexpr unsigned kMaxSourceGroups = 4;

// Sv39 check of one access under the context of d. On success pa is the
// physical address, otherwise cause is the exception code.
bool translate(const PageTable& table, const Dispatch& d, uint64_t va, bool store, uint64_t* pa,
               uint8_t* cause);

// Lists the source groups of an instruction under vtype (none under vill)
unsigned source_groups(uint32_t insn, uint64_t vtype, SourceGroup* groups);

// AES S-box and inverse S-box
uint8_t aes_sbox(uint8_t value, bool inverse);

// True when the instruction reads one register at two EEWs, which RVV 1.0
// section 5.2 reserves
bool reads_two_eews(uint32_t insn, uint64_t vtype);

struct AccessShape;

class Model {
 public:
  Model(Memory& mem, const PageTable& pt);

  // Reset values of the interface specification
  void reset();

  // Executes one accepted instruction in dispatch order
  Outcome dispatch(const Dispatch& d);

  // Kill: clears the pending trap
  void kill();

  bool trap_pending() const { return trap_pending_; }
  uint64_t vl() const { return vl_; }
  uint64_t vtype() const { return vtype_; }
  uint64_t vstart() const { return vstart_; }
  uint64_t vxrm() const { return vxrm_; }
  uint64_t vxsat() const { return vxsat_; }
  uint64_t kdypf() const { return kdypf_; }
  const Prefetcher& prefetcher() const { return prefetcher_; }

  // Register file bytes and known-bit masks (unknown after reset)
  const uint8_t* vreg(unsigned r) const { return &vrf_[r * 32]; }
  const uint8_t* vreg_known(unsigned r) const { return &vrf_known_[r * 32]; }

  // Loads a whole register with known contents, for test setup
  void set_vreg(unsigned r, const uint8_t* data);

  // Why the last illegal-instruction trap was raised
  const std::string& illegal_reason() const { return illegal_reason_; }

 private:
  Outcome execute(const Dispatch& d);
  Outcome execute_vset(const Dispatch& d);
  Outcome execute_system(const Dispatch& d);
  Outcome execute_integer(const Dispatch& d);
  Outcome execute_extend(const Dispatch& d);
  Outcome execute_bitmanip(const Dispatch& d);
  Outcome execute_aes(const Dispatch& d);
  Outcome execute_memory(const Dispatch& d, bool store);
  bool decode_access(uint32_t insn, bool store, AccessShape& shape,
                     Outcome& trap);
  Outcome execute_fp(const Dispatch& d);
  Outcome illegal(uint32_t insn, const char* reason);

  // Arithmetic, reduction and permute classes
  Outcome execute_arith(const Dispatch& d);
  Outcome execute_elementwise(const Dispatch& d);
  Outcome execute_reduction(const Dispatch& d);
  Outcome execute_gather(const Dispatch& d);
  Outcome execute_slide(const Dispatch& d);
  Outcome execute_compress(const Dispatch& d);
  Outcome execute_whole_move(const Dispatch& d);
  Outcome execute_mask_logical(const Dispatch& d);
  Outcome execute_mask_unary(const Dispatch& d);
  Outcome execute_scalar_move(const Dispatch& d);
  void write_element(unsigned vd, uint64_t index, unsigned bytes, uint64_t value,
                     uint64_t known, bool masked, const uint8_t* v0_data,
                     const uint8_t* v0_known, bool* enabled);
  Outcome finish_empty();
  bool translate(const Dispatch& d, uint64_t va, bool store, uint64_t* pa,
                 uint8_t* cause) const;
  void collect_writes(Outcome& out, unsigned vd, unsigned elem_bits,
                      uint64_t first, uint64_t end,
                      const bool* enabled) const;

  Memory& mem_;
  const PageTable& pt_;
  bool trap_pending_ = false;
  uint64_t vl_ = 0, vtype_ = 0, vstart_ = 0, vxrm_ = 0, vxsat_ = 0;
  uint64_t kdypf_ = kKdypfReset;
  Prefetcher prefetcher_;
  uint8_t vrf_[32 * 32] = {};
  uint8_t vrf_known_[32 * 32] = {};
  std::string illegal_reason_;
};

}  // namespace kdy

#endif
