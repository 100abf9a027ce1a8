// Keady-VPU model internals
#ifndef KDY_MODEL_UTIL_H
#define KDY_MODEL_UTIL_H

#include <cstdint>

namespace kdy {

constexpr unsigned kVlenBits = 256;
constexpr unsigned kVlenBytes = kVlenBits / 8;
constexpr unsigned kRegCount = 32;
constexpr unsigned kEgBytes = 16;
constexpr uint64_t kVill = 1ull << 63;

constexpr uint32_t kOpVector = 0x57;
constexpr uint32_t kOpLoadFp = 0x07;
constexpr uint32_t kOpStoreFp = 0x27;
constexpr uint32_t kOpSystem = 0x73;

// Names the unbuilt class of an encoding, or "reserved"
const char* pending_class(uint32_t insn);

// Encodings of the arithmetic, reduction and permute classes
bool arith_class(uint32_t insn);

// Encodings of the Zvbb instructions
bool bitmanip_class(uint32_t insn);

// Instruction fields
inline uint32_t field(uint32_t insn, unsigned low, unsigned width) {
  return (insn >> low) & ((1u << width) - 1);
}
inline unsigned opcode(uint32_t insn) { return field(insn, 0, 7); }
inline unsigned rd_field(uint32_t insn) { return field(insn, 7, 5); }
inline unsigned funct3(uint32_t insn) { return field(insn, 12, 3); }
inline unsigned rs1_field(uint32_t insn) { return field(insn, 15, 5); }
inline unsigned rs2_field(uint32_t insn) { return field(insn, 20, 5); }
inline unsigned vm_bit(uint32_t insn) { return field(insn, 25, 1); }
inline unsigned funct6(uint32_t insn) { return field(insn, 26, 6); }
inline unsigned nf_field(uint32_t insn) { return field(insn, 29, 3); }
inline unsigned mew_bit(uint32_t insn) { return field(insn, 28, 1); }
inline unsigned mop_field(uint32_t insn) { return field(insn, 26, 2); }

// Decoded vtype
struct VType {
  bool vill = true;
  unsigned sew = 8;       // bits
  int lmul_log2 = 0;      // -3 .. 3
  uint64_t vlmax = 0;
};

inline VType decode_vtype(uint64_t vtype) {
  VType t;
  if (vtype & kVill) return t;
  unsigned vsew = (vtype >> 3) & 7;
  unsigned vlmul = vtype & 7;
  t.vill = false;
  t.sew = 8u << vsew;
  t.lmul_log2 = vlmul < 4 ? int(vlmul) : int(vlmul) - 8;
  t.vlmax = t.lmul_log2 >= 0 ? (kVlenBits / t.sew) << t.lmul_log2
                             : (kVlenBits / t.sew) >> -t.lmul_log2;
  return t;
}

// Checks a requested vtype value
inline bool vtype_illegal(uint64_t vtype) {
  unsigned vsew = (vtype >> 3) & 7;
  unsigned vlmul = vtype & 7;
  if (vtype >> 8) return true;
  if (vsew > 3 || vlmul == 4) return true;
  if (vlmul > 4) {
    unsigned max_sew = 64u >> (8 - vlmul);
    if ((8u << vsew) > max_sew) return true;
  }
  return false;
}

inline unsigned group_regs(int emul_log2) {
  return emul_log2 > 0 ? 1u << emul_log2 : 1u;
}

inline bool aligned(unsigned reg, int emul_log2) {
  return reg % group_regs(emul_log2) == 0;
}

inline bool overlap(unsigned a, unsigned a_regs, unsigned b, unsigned b_regs) {
  return a < b + b_regs && b < a + a_regs;
}

inline uint64_t width_mask(unsigned bits) {
  return bits >= 64 ? ~0ull : (1ull << bits) - 1;
}

inline uint64_t sign_extend(uint64_t value, unsigned bits) {
  if (bits >= 64) return value;
  uint64_t sign = 1ull << (bits - 1);
  value &= width_mask(bits);
  return (value ^ sign) - sign;
}

// Element access on a 32 x 32-byte register array
inline uint64_t get_elem(const uint8_t* file, unsigned reg, uint64_t index,
                         unsigned bytes) {
  const uint8_t* p = file + reg * kVlenBytes + index * bytes;
  uint64_t value = 0;
  for (unsigned k = 0; k < bytes; ++k) value |= uint64_t(p[k]) << (8 * k);
  return value;
}

inline void put_elem(uint8_t* file, unsigned reg, uint64_t index,
                     unsigned bytes, uint64_t value) {
  uint8_t* p = file + reg * kVlenBytes + index * bytes;
  for (unsigned k = 0; k < bytes; ++k) p[k] = uint8_t(value >> (8 * k));
}

inline bool get_bit(const uint8_t* file, unsigned reg, uint64_t index) {
  return (file[reg * kVlenBytes + index / 8] >> (index % 8)) & 1;
}

inline void put_bit(uint8_t* file, unsigned reg, uint64_t index, bool value) {
  uint8_t& byte = file[reg * kVlenBytes + index / 8];
  uint8_t bit = uint8_t(1u << (index % 8));
  byte = value ? (byte | bit) : (byte & ~bit);
}

}  // namespace kdy

#endif
