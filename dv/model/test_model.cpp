// Reference model self-test
#include <cstdio>
#include <cstring>
#include <initializer_list>
#include <random>
#include <string>
#include <vector>

#include "kdy_model.h"

using namespace kdy;

// Count the expected writes that enable a byte
static size_t changing_writes(const kdy::Outcome& out) {
  size_t count = 0;
  for (const auto& write : out.writes) count += write.be != 0;
  return count;
}

namespace {

int checks = 0;
int failures = 0;

void check(bool ok, const std::string& what) {
  ++checks;
  if (!ok) {
    ++failures;
    std::printf("  FAIL %s\n", what.c_str());
  }
}

void check_eq(uint64_t got, uint64_t want, const std::string& what) {
  ++checks;
  if (got != want) {
    ++failures;
    std::printf("  FAIL %s: got 0x%llx, want 0x%llx\n", what.c_str(),
                (unsigned long long)got, (unsigned long long)want);
  }
}

int section_checks = 0;
int section_failures = 0;
bool section_open = false;

// Closes the running section with its tally and opens the next one
void section(const char* name) {
  if (section_open)
    std::printf("  %d checks, %d failures\n", checks - section_checks,
                failures - section_failures);
  section_checks = checks;
  section_failures = failures;
  section_open = name != nullptr;
  if (name) std::printf("%s\n", name);
}

// Encoders
constexpr uint32_t kOpi = 0, kOpm = 2, kOpiImm = 3, kOpiX = 4;

uint32_t vtype_code(unsigned sew, int lmul_log2, bool ta = false, bool ma = false) {
  unsigned vsew = sew == 8 ? 0 : sew == 16 ? 1 : sew == 32 ? 2 : 3;
  unsigned vlmul = unsigned(lmul_log2) & 7;
  return (ma << 7) | (ta << 6) | (vsew << 3) | vlmul;
}

uint32_t vsetvli(unsigned rd, unsigned rs1, uint32_t zimm) {
  return (zimm << 20) | (rs1 << 15) | (7u << 12) | (rd << 7) | 0x57;
}

uint32_t vsetivli(unsigned rd, unsigned uimm, uint32_t zimm) {
  return (3u << 30) | (zimm << 20) | (uimm << 15) | (7u << 12) | (rd << 7) | 0x57;
}

uint32_t vsetvl(unsigned rd, unsigned rs1, unsigned rs2) {
  return (0x40u << 25) | (rs2 << 20) | (rs1 << 15) | (7u << 12) | (rd << 7) | 0x57;
}

uint32_t opv(unsigned funct6, unsigned vm, unsigned vs2, unsigned src, unsigned funct3,
             unsigned vd) {
  return (funct6 << 26) | (vm << 25) | (vs2 << 20) | ((src & 31) << 15) |
         (funct3 << 12) | (vd << 7) | 0x57;
}

uint32_t vmem(bool store, unsigned nf, unsigned mew, unsigned mop, unsigned vm,
              unsigned mode, unsigned rs1, unsigned width, unsigned vd) {
  return (nf << 29) | (mew << 28) | (mop << 26) | (vm << 25) | (mode << 20) |
         (rs1 << 15) | (width << 12) | (vd << 7) | (store ? 0x27u : 0x07u);
}

unsigned width_code(unsigned eew) {
  return eew == 8 ? 0 : eew == 16 ? 5 : eew == 32 ? 6 : 7;
}

uint32_t vle(unsigned eew, unsigned vd, unsigned vm = 1) {
  return vmem(false, 0, 0, 0, vm, 0x00, 10, width_code(eew), vd);
}
uint32_t vleff(unsigned eew, unsigned vd, unsigned vm = 1) {
  return vmem(false, 0, 0, 0, vm, 0x10, 10, width_code(eew), vd);
}
uint32_t vse(unsigned eew, unsigned vs3, unsigned vm = 1) {
  return vmem(true, 0, 0, 0, vm, 0x00, 10, width_code(eew), vs3);
}
uint32_t vlre(unsigned regs, unsigned eew, unsigned vd) {
  return vmem(false, regs - 1, 0, 0, 1, 0x08, 10, width_code(eew), vd);
}
uint32_t vsr(unsigned regs, unsigned vs3) {
  return vmem(true, regs - 1, 0, 0, 1, 0x08, 10, 0, vs3);
}
uint32_t vlm(unsigned vd) { return vmem(false, 0, 0, 0, 1, 0x0b, 10, 0, vd); }
uint32_t vsm(unsigned vs3) { return vmem(true, 0, 0, 0, 1, 0x0b, 10, 0, vs3); }

uint32_t csr_insn(unsigned funct3, unsigned csr, unsigned rs1, unsigned rd) {
  return (csr << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | 0x73;
}

constexpr unsigned kCsrrw = 1, kCsrrs = 2, kCsrrc = 3, kCsrrwi = 5,
                   kCsrrsi = 6, kCsrrci = 7;
constexpr unsigned kKdypf = 0x7c0;
constexpr unsigned kVstart = 0x008, kVxsat = 0x009, kVxrm = 0x00a,
                   kVcsr = 0x00f, kVl = 0xc20, kVtype = 0xc21, kVlenb = 0xc22;

// Operation codes
constexpr unsigned kAdd = 0x00, kSub = 0x02, kRsub = 0x03, kMinu = 0x04,
                   kMin = 0x05, kMaxu = 0x06, kMax = 0x07, kAnd = 0x09,
                   kOr = 0x0a, kXor = 0x0b, kAdc = 0x10, kMadc = 0x11,
                   kSbc = 0x12, kMsbc = 0x13, kMerge = 0x17, kSeq = 0x18,
                   kSne = 0x19, kSltu = 0x1a, kSlt = 0x1b, kSleu = 0x1c,
                   kSle = 0x1d, kSgtu = 0x1e, kSgt = 0x1f, kSll = 0x25,
                   kSrl = 0x28, kSra = 0x29;

struct Bench {
  Memory mem;
  PageTable pt;
  Model model{mem, pt};
  Dispatch ctx;

  Outcome run(uint32_t insn, uint64_t rs1 = 0, uint64_t rs2 = 0) {
    Dispatch d = ctx;
    d.insn = insn;
    d.rs1 = rs1;
    d.rs2 = rs2;
    return model.dispatch(d);
  }

  void set_vtype(unsigned sew, int lmul_log2, uint64_t vl) {
    run(vsetvli(1, 2, vtype_code(sew, lmul_log2)), vl);
  }

  void set_vstart(uint64_t value) { run(csr_insn(kCsrrw, kVstart, 3, 0), value); }

  void fill_reg(unsigned reg, uint8_t value) {
    uint8_t data[32];
    std::memset(data, value, sizeof(data));
    model.set_vreg(reg, data);
  }

  void set_elems(unsigned reg, unsigned sew, std::initializer_list<uint64_t> values,
                 uint8_t background = 0) {
    uint8_t data[32];
    std::memset(data, background, sizeof(data));
    unsigned bytes = sew / 8, i = 0;
    for (uint64_t v : values) {
      for (unsigned k = 0; k < bytes; ++k) data[i * bytes + k] = uint8_t(v >> (8 * k));
      ++i;
    }
    model.set_vreg(reg, data);
  }

  uint64_t elem(unsigned reg, unsigned sew, unsigned index) const {
    unsigned bytes = sew / 8;
    const uint8_t* p = model.vreg(0) + reg * 32 + index * bytes;
    uint64_t v = 0;
    for (unsigned k = 0; k < bytes; ++k) v |= uint64_t(p[k]) << (8 * k);
    return v;
  }

  uint8_t byte(unsigned reg, unsigned index) const { return model.vreg(reg)[index]; }
  uint8_t known(unsigned reg, unsigned index) const {
    return model.vreg_known(reg)[index];
  }
};

bool is_illegal(const Outcome& out, uint32_t insn) {
  return out.rsp.kind == RSP_TRAP && out.rsp.cause == 2 && out.rsp.tval == insn &&
         out.writes.empty() && out.accesses.empty();
}

// Configuration
void test_vset() {
  section("vset");
  Bench b;

  check_eq(b.model.vtype(), 1ull << 63, "reset vtype is vill");
  check_eq(b.model.vl(), 0, "reset vl");

  Outcome out = b.run(vsetvli(1, 2, vtype_code(8, 0)), 100);
  check(out.rsp.kind == RSP_SCALAR, "vsetvli answers a scalar");
  check_eq(out.rsp.scalar, 32, "e8 m1 AVL 100 gives VLMAX 32");
  check_eq(b.model.vtype(), 0, "e8 m1 vtype");

  out = b.run(vsetvli(1, 2, vtype_code(32, 3)), 50);
  check_eq(out.rsp.scalar, 50, "e32 m8 AVL 50 below VLMAX 64");
  out = b.run(vsetvli(1, 2, vtype_code(32, 3)), 65);
  check_eq(out.rsp.scalar, 64, "e32 m8 AVL 65 clipped to 64");
  out = b.run(vsetvli(1, 2, vtype_code(32, -1)), 10);
  check_eq(out.rsp.scalar, 4, "e32 mf2 VLMAX 4");
  out = b.run(vsetvli(1, 2, vtype_code(8, -3)), 10);
  check_eq(out.rsp.scalar, 4, "e8 mf8 VLMAX 4");
  out = b.run(vsetvli(1, 2, vtype_code(16, -2)), 10);
  check_eq(out.rsp.scalar, 4, "e16 mf4 VLMAX 4");
  out = b.run(vsetvli(1, 2, vtype_code(64, 0, true, true)), 3);
  check_eq(out.rsp.scalar, 3, "e64 m1 AVL 3");
  check_eq(b.model.vtype(), 0xd8, "vta and vma kept in vtype");

  // Check every vill case
  struct VillCase {
    const char* name;
    uint32_t insn;
    uint64_t rs2;
  };
  const VillCase vill_cases[] = {
      {"vsew 4", vsetvli(1, 2, 4u << 3), 0},
      {"vsew 7", vsetvli(1, 2, 7u << 3), 0},
      {"vlmul 100", vsetvli(1, 2, 4), 0},
      {"e16 mf8", vsetvli(1, 2, vtype_code(16, -3)), 0},
      {"e32 mf4", vsetvli(1, 2, vtype_code(32, -2)), 0},
      {"e64 mf2", vsetvli(1, 2, vtype_code(64, -1)), 0},
      {"zimm11 bit 8", vsetvli(1, 2, 0x100), 0},
      {"zimm11 bit 10", vsetvli(1, 2, 0x400), 0},
      {"zimm10 bit 9", vsetivli(1, 5, 0x200), 0},
      {"vsetvl bit 8", vsetvl(1, 2, 3), 0x100},
      {"vsetvl bit 62", vsetvl(1, 2, 3), 1ull << 62},
      {"vsetvl bit 63", vsetvl(1, 2, 3), 1ull << 63},
      {"vsetvl e16 mf8", vsetvl(1, 2, 3), 0x0d},
  };
  for (const VillCase& c : vill_cases) {
    b.run(vsetvli(1, 2, vtype_code(8, 0)), 7);
    out = b.run(c.insn, 20, c.rs2);
    check(out.rsp.kind == RSP_SCALAR, std::string("vill answers a scalar: ") + c.name);
    check_eq(out.rsp.scalar, 0, std::string("vill gives vl 0: ") + c.name);
    check_eq(b.model.vtype(), 1ull << 63, std::string("vill alone in vtype: ") + c.name);
    check_eq(b.model.vl(), 0, std::string("vill vl: ") + c.name);
  }

  // Use the rs1 = x0 forms
  out = b.run(vsetvli(1, 0, vtype_code(16, 1)), 3);
  check_eq(out.rsp.scalar, 32, "rs1 x0 rd x1 gives VLMAX");
  b.run(vsetvli(1, 2, vtype_code(8, 0)), 20);
  out = b.run(vsetvli(0, 0, vtype_code(16, 0)), 99);
  check_eq(out.rsp.scalar, 16, "rs1 x0 rd x0 clips old vl 20 to 16");
  out = b.run(vsetvli(0, 0, vtype_code(16, 1)), 99);
  check_eq(out.rsp.scalar, 16, "rs1 x0 rd x0 keeps vl 16");
  out = b.run(vsetvl(0, 0, 3), 99, vtype_code(64, 0));
  check_eq(out.rsp.scalar, 4, "vsetvl rs1 x0 rd x0 clips to 4");
  out = b.run(vsetvl(5, 2, 3), 9, vtype_code(32, 1));
  check_eq(out.rsp.scalar, 9, "vsetvl AVL 9");
  check_eq(b.model.vtype(), vtype_code(32, 1), "vsetvl vtype from rs2");

  // Take AVL from the immediate
  out = b.run(vsetivli(1, 31, vtype_code(8, 0)), 0);
  check_eq(out.rsp.scalar, 31, "vsetivli AVL 31");
  out = b.run(vsetivli(0, 0, vtype_code(8, 0)), 12);
  check_eq(out.rsp.scalar, 0, "vsetivli uimm 0 gives vl 0");
  out = b.run(vsetivli(1, 17, vtype_code(64, 0)), 0);
  check_eq(out.rsp.scalar, 4, "vsetivli AVL 17 at e64 m1");

  b.set_vstart(5);
  check_eq(b.model.vstart(), 5, "vstart written");
  b.run(vsetvli(1, 2, vtype_code(8, 0)), 4);
  check_eq(b.model.vstart(), 0, "vset clears vstart");

  uint32_t reserved = vsetvl(1, 2, 3) | (1u << 27);
  out = b.run(reserved, 4, 0);
  check(is_illegal(out, reserved), "vset with bits 31:30 = 10 is reserved");
}

// Vector CSRs
void test_csr() {
  section("CSR");
  Bench b;

  Outcome out = b.run(csr_insn(kCsrrs, kVlenb, 0, 1));
  check(out.rsp.kind == RSP_SCALAR, "vlenb read answers a scalar");
  check_eq(out.rsp.scalar, 32, "vlenb");
  out = b.run(csr_insn(kCsrrs, kVtype, 0, 1));
  check_eq(out.rsp.scalar, 1ull << 63, "vtype after reset");

  out = b.run(csr_insn(kCsrrw, kVstart, 3, 1), 0x1234);
  check_eq(out.rsp.scalar, 0, "vstart old value");
  check_eq(b.model.vstart(), 0x34, "vstart keeps bits 7:0");
  out = b.run(csr_insn(kCsrrc, kVstart, 0, 1), ~0ull);
  check_eq(out.rsp.scalar, 0x34, "csrrc x0 reads vstart");
  check_eq(b.model.vstart(), 0x34, "csrrc x0 does not write");
  out = b.run(csr_insn(kCsrrci, kVstart, 0, 1));
  check_eq(b.model.vstart(), 0x34, "csrrci 0 does not write");
  out = b.run(csr_insn(kCsrrs, kVstart, 4, 1), 0x103);
  check_eq(out.rsp.scalar, 0x34, "csrrs old vstart");
  check_eq(b.model.vstart(), 0x37, "csrrs sets bits");
  out = b.run(csr_insn(kCsrrci, kVstart, 0x5, 1));
  check_eq(b.model.vstart(), 0x32, "csrrci clears bits");

  out = b.run(csr_insn(kCsrrwi, kVxrm, 0x7, 1));
  check_eq(out.rsp.scalar, 0, "vxrm old value");
  check_eq(b.model.vxrm(), 3, "vxrm keeps bits 1:0");
  out = b.run(csr_insn(kCsrrsi, kVxsat, 1, 1));
  check_eq(out.rsp.scalar, 0, "vxsat old value");
  check_eq(b.model.vxsat(), 1, "vxsat set");
  out = b.run(csr_insn(kCsrrs, kVcsr, 0, 1));
  check_eq(out.rsp.scalar, 7, "vcsr holds vxrm and vxsat");
  out = b.run(csr_insn(kCsrrci, kVcsr, 2, 1));
  check_eq(out.rsp.scalar, 7, "vcsr old value");
  check_eq(b.model.vxrm(), 2, "vcsr write reaches vxrm");
  check_eq(b.model.vxsat(), 1, "vcsr write keeps vxsat");
  out = b.run(csr_insn(kCsrrw, kVcsr, 5, 0), 0xfc);
  check_eq(b.model.vxrm(), 2, "vcsr ignores bits above 2");
  check_eq(b.model.vxsat(), 0, "vcsr clears vxsat");
  check_eq(b.model.vstart(), 0x32, "other CSRs leave vstart alone");

  // Read the read-only CSRs and refuse writes
  b.run(vsetvli(1, 2, vtype_code(16, 1)), 9);
  out = b.run(csr_insn(kCsrrs, kVl, 0, 1));
  check_eq(out.rsp.scalar, 9, "vl read");
  out = b.run(csr_insn(kCsrrs, kVtype, 0, 1));
  check_eq(out.rsp.scalar, vtype_code(16, 1), "vtype read");
  out = b.run(csr_insn(kCsrrsi, kVlenb, 0, 1));
  check_eq(out.rsp.scalar, 32, "csrrsi 0 reads vlenb");
  const uint32_t writes[] = {
      csr_insn(kCsrrw, kVl, 0, 1),    csr_insn(kCsrrs, kVtype, 5, 1),
      csr_insn(kCsrrc, kVlenb, 5, 0), csr_insn(kCsrrwi, kVlenb, 0, 1),
      csr_insn(kCsrrsi, kVl, 1, 1),
  };
  for (uint32_t insn : writes) {
    b.model.kill();
    out = b.run(insn, 1);
    check(is_illegal(out, insn), "write to a read-only CSR is illegal");
    check_eq(b.model.vl(), 9, "read-only write keeps vl");
  }
  b.model.kill();
  uint32_t other = csr_insn(kCsrrs, 0x300, 0, 1);
  out = b.run(other);
  check(is_illegal(out, other), "a non-vector CSR is illegal");
  b.model.kill();

  b.set_vstart(6);
  out = b.run(0x12000073);
  check(out.rsp.kind == RSP_DONE && !out.flushed, "sfence.vma answers done");
  check_eq(b.model.vstart(), 6, "sfence.vma leaves vstart alone");
}

// Illegal instructions
void test_illegal() {
  section("illegal");
  Bench b;
  b.fill_reg(2, 0x11);
  b.fill_reg(4, 0x22);
  b.fill_reg(8, 0x33);

  auto expect_illegal = [&](uint32_t insn, const std::string& reason, const char* what,
                            uint64_t rs1 = 0x1000) {
    uint64_t vl = b.model.vl(), vtype = b.model.vtype(), vstart = b.model.vstart();
    Outcome out = b.run(insn, rs1);
    check(is_illegal(out, insn), std::string("illegal: ") + what);
    check(b.model.illegal_reason() == reason,
          std::string("reason of ") + what + " is " + b.model.illegal_reason());
    check_eq(out.rsp.vstart, vstart, std::string("trap vstart unchanged: ") + what);
    check(b.model.vl() == vl && b.model.vtype() == vtype && b.model.vstart() == vstart,
          std::string("state kept: ") + what);
    check(b.model.trap_pending(), std::string("trap pending: ") + what);
    Outcome flushed = b.run(vsetvli(1, 2, vtype_code(8, 0)), 5);
    check(flushed.flushed && b.model.vl() == vl, std::string("flushed while pending: ") + what);
    b.model.kill();
  };

  // Depend on vtype while vill is set
  expect_illegal(opv(kAdd, 1, 2, 4, kOpi, 8), "vill", "vadd after reset");
  expect_illegal(vle(8, 8), "vill", "vle8 after reset");
  expect_illegal(vlm(8), "vill", "vlm after reset");
  expect_illegal(vsm(8), "vill", "vsm after reset");
  expect_illegal(opv(0x12, 1, 2, 6, kOpm, 8), "vill", "vzext after reset");
  check_eq(b.byte(8, 0), 0x33, "vill trap leaves registers");

  b.set_vtype(8, 1, 40);
  b.set_vstart(3);
  expect_illegal(opv(0x01, 1, 2, 4, kOpiImm, 8), "reserved", "OPIVI funct6 000001");
  expect_illegal(opv(kSub, 1, 2, 4, kOpiImm, 8), "reserved", "vsub.vi");
  expect_illegal(opv(kRsub, 1, 2, 4, kOpi, 8), "reserved", "vrsub.vv");
  expect_illegal(opv(kAdc, 1, 2, 4, kOpi, 8), "reserved", "vadc with vm 1");
  expect_illegal(opv(kMerge, 1, 2, 4, kOpi, 8), "reserved", "vmv.v.v with vs2 not v0");
  expect_illegal(0x0000000b, "reserved", "custom opcode");
  expect_illegal(vmem(false, 0, 0, 0, 1, 0x01, 10, 0, 8), "reserved", "lumop 00001");
  expect_illegal(vmem(false, 0, 0, 0, 1, 0x00, 10, 2, 8), "reserved", "scalar width");
  expect_illegal(vmem(true, 0, 0, 0, 1, 0x10, 10, 0, 8), "reserved", "store sumop 10000");
  expect_illegal(vmem(false, 0, 0, 0, 0, 0x0b, 10, 0, 8), "reserved", "masked vlm");
  expect_illegal(vmem(false, 0, 0, 0, 1, 0x0b, 10, 5, 8), "reserved", "vlm with EEW 16");
  expect_illegal(vmem(true, 1, 0, 0, 1, 0x08, 10, 5, 8), "reserved", "vs2r with EEW 16");

  // Name the reserved and out-of-range encodings
  expect_illegal(opv(0x00, 1, 2, 4, 1, 8), "FP operand EEW", "vfadd.vv at e8");
  expect_illegal(opv(0x0e, 1, 2, 4, 5, 8), "FP width", "vfslide1up.vf at e8");
  expect_illegal(opv(0x12, 1, 2, 1, kOpm, 8), "reserved", "vxunary0 vs1 1");
  expect_illegal(vmem(false, 1, 0, 0, 1, 0x0b, 10, 0, 8), "reserved", "vlm with nf 1");
  expect_illegal(vmem(false, 0, 1, 2, 1, 5, 10, 0, 8), "reserved", "vlse8 with mew");

  // Check register groups
  expect_illegal(opv(kAdd, 1, 2, 4, kOpi, 9), "alignment", "vd v9 at m2");
  expect_illegal(opv(kAdd, 1, 3, 4, kOpi, 8), "alignment", "vs2 v3 at m2");
  expect_illegal(opv(kAdd, 1, 2, 5, kOpi, 8), "alignment", "vs1 v5 at m2");
  expect_illegal(vle(8, 7), "alignment", "vle8 v7 at e8 m2");
  expect_illegal(vle(64, 10), "EMUL out of range", "vle64 at e8 m2 is EMUL 16");
  expect_illegal(vse(8, 9), "alignment", "vse8 v9 at e8 m2");
  expect_illegal(vlre(2, 8, 5), "alignment", "vl2re8 v5");
  expect_illegal(vmem(false, 2, 0, 0, 1, 0x08, 10, 0, 8), "reserved", "whole load of 3");
  expect_illegal(vmem(true, 4, 0, 0, 1, 0x08, 10, 0, 8), "reserved", "whole store of 5");
  expect_illegal(vmem(false, 0, 0, 0, 0, 0x08, 10, 0, 8), "reserved", "masked vl1re8");
  expect_illegal(vmem(false, 0, 1, 0, 1, 0x00, 10, 0, 8), "reserved", "vle with mew");
  expect_illegal(vmem(true, 0, 1, 0, 1, 0x00, 10, 0, 8), "reserved", "vse with mew");

  // Check overlap and v0 rules
  expect_illegal(opv(kSeq, 1, 2, 4, kOpi, 3), "overlap", "mask vd v3 inside vs2 v2-v3");
  expect_illegal(opv(kSeq, 1, 2, 4, kOpi, 5), "overlap", "mask vd v5 inside vs1 v4-v5");
  expect_illegal(opv(kAdd, 0, 2, 4, kOpi, 0), "v0 destination", "masked vadd to v0");
  expect_illegal(opv(kAdc, 0, 2, 4, kOpi, 0), "v0 destination", "vadc to v0");
  expect_illegal(opv(kSbc, 0, 2, 4, kOpiX, 0), "v0 destination", "vsbc to v0");
  expect_illegal(opv(kMerge, 0, 2, 4, kOpiImm, 0), "v0 destination", "vmerge to v0");
  expect_illegal(vle(8, 0, 0), "v0 destination", "masked vle8 to v0");
  expect_illegal(vleff(8, 0, 0), "v0 destination", "masked vle8ff to v0");

  // Check the extension widths
  expect_illegal(opv(0x12, 1, 4, 6, kOpm, 8), "EMUL out of range", "vzext.vf2 at e8");
  b.set_vtype(16, -2, 4);
  expect_illegal(opv(0x12, 1, 4, 4, kOpm, 8), "EMUL out of range", "vzext.vf4 at e16");
  b.set_vtype(32, 0, 4);
  expect_illegal(opv(0x12, 1, 4, 2, kOpm, 8), "EMUL out of range", "vzext.vf8 at e32");
  b.set_vtype(16, 1, 16);
  expect_illegal(opv(0x12, 1, 2, 6, kOpm, 2), "overlap", "vzext.vf2 v2, v2 at m2");
  expect_illegal(opv(0x12, 1, 4, 6, kOpm, 9), "alignment", "vzext.vf2 vd v9 at m2");
  expect_illegal(opv(0x12, 1, 3, 4, kOpm, 8), "EMUL out of range", "vzext.vf4 at e16 m2");
}

// Registers read at two EEWs, and neighbours that read one EEW
void test_two_eews() {
  section("registers read at two EEWs");
  Bench b;
  for (unsigned reg = 0; reg < 32; ++reg) b.fill_reg(reg, 0);
  const char* reason = "register read at two EEWs";

  auto illegal_at = [&](uint32_t insn, const char* what) {
    uint64_t vl = b.model.vl(), vtype = b.model.vtype(), vstart = b.model.vstart();
    Outcome out = b.run(insn, 0x4000);
    check(is_illegal(out, insn), std::string("illegal: ") + what);
    check(b.model.illegal_reason() == reason,
          std::string("reason of ") + what + " is " + b.model.illegal_reason());
    check(b.model.vl() == vl && b.model.vtype() == vtype && b.model.vstart() == vstart,
          std::string("state kept: ") + what);
    b.model.kill();
  };
  auto legal_at = [&](uint32_t insn, const char* what) {
    Outcome out = b.run(insn, 0x4000);
    check(out.rsp.kind != RSP_TRAP, std::string("legal: ") + what + " (" + b.model.illegal_reason() + ")");
    b.model.kill();
  };

  // Check single-width integer forms
  b.set_vtype(32, 0, 8);
  illegal_at(opv(kAdd, 0, 0, 2, kOpi, 1), "vadd.vv v1, v0, v2, v0.t");
  illegal_at(opv(kAdd, 0, 2, 0, kOpi, 1), "vadd.vv v1, v2, v0, v0.t");
  illegal_at(opv(kSll, 0, 0, 3, kOpiImm, 1), "vsll.vi v1, v0, 3, v0.t");
  legal_at(opv(kAdd, 1, 0, 2, kOpi, 1), "vadd.vv v1, v0, v2");
  legal_at(opv(kAdd, 0, 2, 2, kOpi, 1), "vadd.vv v1, v2, v2, v0.t");
  illegal_at(opv(kAdc, 0, 0, 2, kOpi, 1), "vadc.vvm v1, v0, v2, v0");
  legal_at(opv(kAdc, 0, 2, 5, kOpiImm, 1), "vadc.vim v1, v2, 5, v0");
  illegal_at(opv(kMadc, 0, 2, 0, kOpi, 1), "vmadc.vvm v1, v2, v0, v0");
  legal_at(opv(kMadc, 1, 0, 2, kOpi, 1), "vmadc.vv v1, v0, v2");
  illegal_at(opv(kMerge, 0, 0, 2, kOpi, 1), "vmerge.vvm v1, v0, v2, v0");
  legal_at(opv(kMerge, 1, 0, 0, kOpi, 1), "vmv.v.v v1, v0");
  illegal_at(opv(kSeq, 0, 0, 2, kOpi, 1), "vmseq.vv v1, v0, v2, v0.t");
  legal_at(opv(kSeq, 0, 2, 3, kOpi, 0), "vmseq.vv v0, v2, v3, v0.t");
  illegal_at(opv(0x12, 0, 0, 6, kOpm, 2), "vzext.vf2 v2, v0, v0.t");
  b.set_vtype(32, 1, 16);
  illegal_at(opv(kAdd, 0, 0, 4, kOpi, 2), "vadd.vv v2, v0, v4, v0.t at m2");
  legal_at(opv(kSeq, 1, 2, 4, kOpi, 2), "vmseq.vv v2, v2, v4 at m2");

  // Check widening, narrowing and multiply-add forms
  b.set_vtype(16, 0, 16);
  illegal_at(opv(0x35, 1, 4, 5, kOpm, 4), "vwadd.wv v4, v4, v5");
  legal_at(opv(0x35, 1, 4, 6, kOpm, 4), "vwadd.wv v4, v4, v6");
  legal_at(opv(0x31, 1, 5, 6, kOpm, 4), "vwadd.vv v4, v5, v6");
  illegal_at(opv(0x3d, 1, 6, 5, kOpm, 4), "vwmacc.vv v4, v5, v6");
  illegal_at(opv(0x3d, 1, 5, 6, kOpm, 4), "vwmacc.vv v4, v6, v5");
  legal_at(opv(0x3d, 1, 6, 7, kOpm, 4), "vwmacc.vv v4, v7, v6");
  illegal_at(opv(0x3e, 1, 5, 11, 6, 4), "vwmaccus.vx v4, x11, v5");
  illegal_at(opv(0x2c, 1, 4, 5, kOpi, 4), "vnsrl.wv v4, v4, v5");
  legal_at(opv(0x2c, 1, 4, 6, kOpi, 4), "vnsrl.wv v4, v4, v6");
  illegal_at(opv(0x2c, 0, 0, 1, kOpiImm, 2), "vnsrl.wi v2, v0, 1, v0.t");
  b.set_vtype(32, 0, 8);
  legal_at(opv(0x2d, 1, 3, 2, kOpm, 2), "vmacc.vv v2, v2, v3");
  illegal_at(opv(0x2d, 0, 3, 0, kOpm, 2), "vmacc.vv v2, v0, v3, v0.t");
  illegal_at(opv(0x27, 0, 0, 2, kOpi, 1), "vsmul.vv v1, v0, v2, v0.t");
  legal_at(opv(0x09, 0, 2, 2, kOpm, 1), "vaadd.vv v1, v2, v2, v0.t");

  // Check floating point and conversions
  illegal_at(opv(0x00, 0, 0, 2, 1, 1), "vfadd.vv v1, v0, v2, v0.t");
  illegal_at(opv(0x34, 1, 4, 5, 1, 4), "vfwadd.wv v4, v4, v5");
  illegal_at(opv(0x3c, 1, 6, 5, 1, 4), "vfwmacc.vv v4, v5, v6");
  illegal_at(opv(0x3c, 1, 5, 1, 5, 4), "vfwmacc.vf v4, f1, v5");
  legal_at(opv(0x3c, 1, 6, 7, 1, 4), "vfwmacc.vv v4, v7, v6");
  illegal_at(opv(0x17, 0, 0, 1, 5, 1), "vfmerge.vfm v1, v0, f1, v0");
  illegal_at(opv(0x12, 0, 0, 0x0c, 1, 4), "vfwcvt.f.f.v v4, v0, v0.t");
  illegal_at(opv(0x12, 0, 0, 0x11, 1, 2), "vfncvt.x.f.w v2, v0, v0.t");
  legal_at(opv(0x12, 0, 2, 0x14, 1, 4), "vfncvt.f.f.w v4, v2, v0.t");

  // Check reductions, one EEW and two
  b.set_vtype(32, 2, 32);
  legal_at(opv(0x00, 1, 4, 5, kOpm, 1), "vredsum.vs v1, v4, v5 at m4");
  illegal_at(opv(0x00, 0, 4, 0, kOpm, 1), "vredsum.vs v1, v4, v0, v0.t");
  illegal_at(opv(0x31, 1, 4, 5, kOpi, 1), "vwredsum.vs v1, v4, v5 at m4");
  legal_at(opv(0x31, 1, 4, 8, kOpi, 1), "vwredsum.vs v1, v4, v8 at m4");
  illegal_at(opv(0x31, 1, 4, 6, 1, 1), "vfwredusum.vs v1, v4, v6 at m4");
  legal_at(opv(0x03, 1, 4, 7, 1, 1), "vfredosum.vs v1, v4, v7 at m4");

  // Check permutes
  b.set_vtype(8, 0, 32);
  illegal_at(opv(0x0e, 1, 4, 4, kOpi, 8), "vrgatherei16.vv v8, v4, v4 at e8");
  b.set_vtype(16, 0, 16);
  legal_at(opv(0x0e, 1, 4, 4, kOpi, 8), "vrgatherei16.vv v8, v4, v4 at e16");
  b.set_vtype(32, 1, 16);
  illegal_at(opv(0x0e, 1, 4, 5, kOpi, 8), "vrgatherei16.vv v8, v4, v5 at e32 m2");
  illegal_at(opv(0x17, 1, 4, 5, kOpm, 8), "vcompress.vm v8, v4, v5 at m2");
  legal_at(opv(0x17, 1, 4, 6, kOpm, 8), "vcompress.vm v8, v4, v6 at m2");
  illegal_at(opv(0x0e, 0, 0, 11, kOpiX, 8), "vslideup.vx v8, v0, x11, v0.t");

  // Check mask instructions, which read EEW 1 only
  legal_at(opv(0x19, 1, 2, 2, kOpm, 1), "vmand.mm v1, v2, v2");
  legal_at(opv(0x10, 0, 0, 0x10, kOpm, 5), "vcpop.m x5, v0, v0.t");
  legal_at(opv(0x14, 0, 0, 0x10, kOpm, 8), "viota.m v8, v0, v0.t");
  legal_at(opv(0x14, 0, 0, 0x01, kOpm, 8), "vmsbf.m v8, v0, v0.t");

  // Check loads and stores
  b.set_vtype(32, 0, 8);
  illegal_at(vse(32, 0, 0), "vse32.v v0, v0.t");
  illegal_at(vse(8, 0, 0), "vse8.v v0, v0.t");
  legal_at(vse(32, 0), "vse32.v v0");
  legal_at(vle(32, 8, 0), "vle32.v v8, v0.t");
  illegal_at(vmem(false, 0, 0, 1, 0, 0, 10, 6, 8), "vluxei32.v v8, v0, v0.t");
  illegal_at(vmem(true, 0, 0, 1, 1, 8, 10, 0, 8), "vsuxei8.v v8, v8 at e32");
  legal_at(vmem(true, 0, 0, 1, 1, 8, 10, 6, 8), "vsuxei32.v v8, v8 at e32");
  illegal_at(vmem(true, 1, 0, 1, 1, 9, 10, 0, 8), "vsuxseg2ei8.v v8, v9 at e32");
  illegal_at(vmem(true, 1, 0, 0, 0, 0, 10, 6, 0), "vsseg2e32.v v0, v0.t");
  legal_at(vmem(true, 1, 0, 0, 0, 0, 10, 6, 2), "vsseg2e32.v v2, v0.t");
  b.set_vtype(32, 1, 16);
  illegal_at(vmem(true, 0, 0, 3, 1, 8, 10, 7, 8), "vsoxei64.v v8, v8 at e32 m2");
  illegal_at(vmem(true, 0, 0, 1, 1, 9, 10, 5, 8), "vsuxei16.v v8, v9 at e32 m2");

  // Keep vstart on a trap
  b.set_vstart(3);
  illegal_at(opv(kAdd, 0, 0, 2, kOpi, 2), "vadd.vv v2, v0, v2, v0.t with vstart 3");
  check_eq(b.model.vstart(), 3, "vstart kept by the trap");
}

// Runs one .vv/.vx/.vi operation on four elements and checks them
void binary_case(const char* name, unsigned sew, unsigned funct6, unsigned funct3,
                 std::initializer_list<uint64_t> a, std::initializer_list<uint64_t> b,
                 uint64_t scalar, std::initializer_list<uint64_t> want) {
  Bench bench;
  bench.set_vtype(sew, 0, 4);
  bench.set_elems(2, sew, a);
  bench.set_elems(4, sew, b);
  bench.fill_reg(8, 0x5a);
  uint32_t insn = opv(funct6, 1, 2, funct3 == kOpi ? 4 : unsigned(scalar), funct3, 8);
  Outcome out = bench.run(insn, scalar);
  check(out.rsp.kind == RSP_DONE, std::string(name) + " answers done");
  unsigned i = 0;
  for (uint64_t w : want) {
    check_eq(bench.elem(8, sew, i), w, std::string(name) + " element " + std::to_string(i));
    ++i;
  }
  unsigned body_bytes = 4 * sew / 8;
  if (body_bytes < 32)
    check_eq(bench.byte(8, body_bytes), 0x5a, std::string(name) + " tail kept");
  check_eq(out.writes.size(), (body_bytes + 15) / 16, std::string(name) + " EG count");
  if (!out.writes.empty())
    check_eq(out.writes.back().be, body_bytes >= 16 ? 0xffff : (1u << body_bytes) - 1,
             std::string(name) + " be");
}

void test_arithmetic() {
  section("integer arithmetic e8");
  const std::initializer_list<uint64_t> a8 = {0x7f, 0x80, 0xff, 0x10};
  const std::initializer_list<uint64_t> b8 = {0x01, 0x80, 0x01, 0x20};
  binary_case("vadd.vv e8", 8, kAdd, kOpi, a8, b8, 0, {0x80, 0x00, 0x00, 0x30});
  binary_case("vsub.vv e8", 8, kSub, kOpi, a8, b8, 0, {0x7e, 0x00, 0xfe, 0xf0});
  binary_case("vrsub.vx e8", 8, kRsub, kOpiX, a8, b8, 5, {0x86, 0x85, 0x06, 0xf5});
  binary_case("vminu.vv e8", 8, kMinu, kOpi, a8, b8, 0, {0x01, 0x80, 0x01, 0x10});
  binary_case("vmin.vv e8", 8, kMin, kOpi, a8, b8, 0, {0x01, 0x80, 0xff, 0x10});
  binary_case("vmaxu.vv e8", 8, kMaxu, kOpi, a8, b8, 0, {0x7f, 0x80, 0xff, 0x20});
  binary_case("vmax.vv e8", 8, kMax, kOpi, a8, b8, 0, {0x7f, 0x80, 0x01, 0x20});
  binary_case("vand.vi e8", 8, kAnd, kOpiImm, a8, b8, 0x10, {0x70, 0x80, 0xf0, 0x10});
  binary_case("vor.vx e8", 8, kOr, kOpiX, a8, b8, 0x0f, {0x7f, 0x8f, 0xff, 0x1f});
  binary_case("vxor.vv e8", 8, kXor, kOpi, a8, b8, 0, {0x7e, 0x00, 0xfe, 0x30});
  binary_case("vsll.vi e8", 8, kSll, kOpiImm, a8, b8, 1, {0xfe, 0x00, 0xfe, 0x20});
  binary_case("vsrl.vx e8", 8, kSrl, kOpiX, a8, b8, 9, {0x3f, 0x40, 0x7f, 0x08});
  binary_case("vsra.vi e8", 8, kSra, kOpiImm, a8, b8, 1, {0x3f, 0xc0, 0xff, 0x08});
  binary_case("vsra.vv e8", 8, kSra, kOpi, a8, {1, 0x80, 1, 0x20}, 0,
              {0x3f, 0x80, 0xff, 0x10});
  binary_case("vadd.vi e8", 8, kAdd, kOpiImm, a8, b8, 0x10, {0x6f, 0x70, 0xef, 0x00});
  binary_case("vrsub.vi e8", 8, kRsub, kOpiImm, a8, b8, 0x0f, {0x90, 0x8f, 0x10, 0xff});

  section("integer arithmetic e16");
  const std::initializer_list<uint64_t> a16 = {0xffff, 0x8000, 0x1234, 0x7fff};
  const std::initializer_list<uint64_t> b16 = {0x0001, 0x8000, 0x4321, 0x0001};
  binary_case("vadd.vv e16", 16, kAdd, kOpi, a16, b16, 0, {0x0000, 0x0000, 0x5555, 0x8000});
  binary_case("vsub.vv e16", 16, kSub, kOpi, a16, b16, 0, {0xfffe, 0x0000, 0xcf13, 0x7ffe});
  binary_case("vmin.vv e16", 16, kMin, kOpi, a16, b16, 0, {0xffff, 0x8000, 0x1234, 0x0001});
  binary_case("vmaxu.vv e16", 16, kMaxu, kOpi, a16, b16, 0, {0xffff, 0x8000, 0x4321, 0x7fff});
  binary_case("vsll.vx e16", 16, kSll, kOpiX, a16, b16, 4, {0xfff0, 0x0000, 0x2340, 0xfff0});
  binary_case("vsra.vx e16", 16, kSra, kOpiX, a16, b16, 20, {0xffff, 0xf800, 0x0123, 0x07ff});
  binary_case("vadd.vi e16", 16, kAdd, kOpiImm, a16, b16, 0x1f, {0xfffe, 0x7fff, 0x1233, 0x7ffe});
  binary_case("vand.vx e16", 16, kAnd, kOpiX, a16, b16, 0xffffffffffff0ff0ull,
              {0x0ff0, 0x0000, 0x0230, 0x0ff0});
  binary_case("vmaxu.vx e16", 16, kMaxu, kOpiX, a16, b16, 0x1000000007000ull,
              {0xffff, 0x8000, 0x7000, 0x7fff});

  section("integer arithmetic e32");
  const std::initializer_list<uint64_t> a32 = {0xffffffff, 0x80000000, 0x12345678, 1};
  const std::initializer_list<uint64_t> b32 = {1, 0xffffffff, 0x11111111, 2};
  binary_case("vadd.vv e32", 32, kAdd, kOpi, a32, b32, 0, {0, 0x7fffffff, 0x23456789, 3});
  binary_case("vrsub.vi e32", 32, kRsub, kOpiImm, a32, b32, 0,
              {1, 0x80000000, 0xedcba988, 0xffffffff});
  binary_case("vmax.vv e32", 32, kMax, kOpi, a32, b32, 0, {1, 0xffffffff, 0x12345678, 2});
  binary_case("vminu.vv e32", 32, kMinu, kOpi, a32, b32, 0, {1, 0x80000000, 0x11111111, 1});
  binary_case("vsrl.vi e32", 32, kSrl, kOpiImm, a32, b32, 31, {1, 1, 0, 0});
  binary_case("vxor.vx e32", 32, kXor, kOpiX, a32, b32, 0xabcdef01ffff0000ull,
              {0x0000ffff, 0x7fff0000, 0xedcb5678, 0xffff0001});
  binary_case("vor.vi e32", 32, kOr, kOpiImm, a32, b32, 0x10,
              {0xffffffff, 0xfffffff0, 0xfffffff8, 0xfffffff1});
  binary_case("vmin.vx e32", 32, kMin, kOpiX, a32, b32, 0xfffffffe,
              {0xfffffffe, 0x80000000, 0xfffffffe, 0xfffffffe});

  section("integer arithmetic e64");
  const std::initializer_list<uint64_t> a64 = {~0ull, 0x8000000000000000ull,
                                               0x0123456789abcdefull, 5};
  const std::initializer_list<uint64_t> b64 = {1, 1, 0x1111111111111111ull,
                                               0xfffffffffffffffbull};
  binary_case("vadd.vv e64", 64, kAdd, kOpi, a64, b64, 0,
              {0, 0x8000000000000001ull, 0x123456789abcdf00ull, 0});
  binary_case("vsub.vv e64", 64, kSub, kOpi, a64, b64, 0,
              {0xfffffffffffffffeull, 0x7fffffffffffffffull, 0xf0123456789abcdeull, 10});
  binary_case("vmin.vv e64", 64, kMin, kOpi, a64, b64, 0,
              {~0ull, 0x8000000000000000ull, 0x0123456789abcdefull, 0xfffffffffffffffbull});
  binary_case("vmaxu.vv e64", 64, kMaxu, kOpi, a64, b64, 0,
              {~0ull, 0x8000000000000000ull, 0x1111111111111111ull, 0xfffffffffffffffbull});
  binary_case("vsll.vx e64", 64, kSll, kOpiX, a64, b64, 68,
              {0xfffffffffffffff0ull, 0, 0x123456789abcdef0ull, 0x50});
  binary_case("vsra.vi e64", 64, kSra, kOpiImm, a64, b64, 31,
              {~0ull, 0xffffffff00000000ull, 0x02468acfull, 0});
  binary_case("vsrl.vv e64", 64, kSrl, kOpi, a64, {4, 63, 64, 1}, 0,
              {0x0fffffffffffffffull, 1, 0x0123456789abcdefull, 2});
  binary_case("vand.vi e64", 64, kAnd, kOpiImm, a64, b64, 0x13,
              {0xfffffffffffffff3ull, 0x8000000000000000ull, 0x0123456789abcde3ull, 1});
  binary_case("vadd.vx e64", 64, kAdd, kOpiX, a64, b64, 0x8000000000000000ull,
              {0x7fffffffffffffffull, 0, 0x8123456789abcdefull, 0x8000000000000005ull});

  // vmv.v.v and vmv.v.i take no vs2
  section("moves");
  Bench b;
  b.set_vtype(64, 0, 4);
  b.set_elems(4, 64, {1, 2, 3, 4});
  b.run(opv(kMerge, 1, 0, 4, kOpi, 8));
  check_eq(b.elem(8, 64, 3), 4, "vmv.v.v");
  b.run(opv(kMerge, 1, 0, 0x1d, kOpiImm, 8));
  check_eq(b.elem(8, 64, 0), 0xfffffffffffffffdull, "vmv.v.i sign-extends");
  b.set_vtype(64, 1, 8);
  b.run(opv(kMerge, 1, 0, 7, kOpiX, 8), 0x1122334455667788ull);
  check_eq(b.elem(8, 64, 0), 0x1122334455667788ull, "vmv.v.x e64 m2 element 0");
  check_eq(b.elem(9, 64, 3), 0x1122334455667788ull, "vmv.v.x e64 m2 element 7");
}

// Carry, borrow and select through v0
void test_carry() {
  section("carry and merge");
  Bench b;
  b.set_vtype(8, 0, 4);
  b.set_elems(2, 8, {0xff, 0x80, 0x01, 0xfe});
  b.set_elems(4, 8, {0x01, 0x7f, 0x01, 0x01});

  b.fill_reg(8, 0xaa);
  b.run(opv(kMadc, 1, 2, 4, kOpi, 8));
  check_eq(b.byte(8, 0), 0xa1, "vmadc.vv carries out of element 0 only");
  b.set_elems(0, 8, {0x08});
  b.run(opv(kMadc, 0, 2, 4, kOpi, 8));
  check_eq(b.byte(8, 0), 0xa9, "vmadc.vvm carry in at element 3");
  b.run(opv(kMsbc, 1, 2, 4, kOpi, 8));
  check_eq(b.byte(8, 0), 0xa0, "vmsbc.vv borrows nowhere");
  b.set_elems(0, 8, {0x04});
  b.run(opv(kMsbc, 0, 2, 4, kOpi, 8));
  check_eq(b.byte(8, 0), 0xa4, "vmsbc.vvm borrow at element 2");
  b.run(opv(kMadc, 1, 2, 0x1f, kOpiImm, 8));
  check_eq(b.byte(8, 0), 0xaf, "vmadc.vi with -1 carries from every element");
  b.run(opv(kMsbc, 1, 2, 0, kOpiX, 8), 0x80);
  check_eq(b.byte(8, 0), 0xa4, "vmsbc.vx 0x80 borrows at element 2");

  b.set_elems(0, 8, {0x0a});
  b.run(opv(kAdc, 0, 2, 4, kOpi, 8));
  check_eq(b.elem(8, 32, 0), 0x00020000, "vadc.vvm");
  b.set_elems(0, 8, {0x01});
  b.run(opv(kSbc, 0, 2, 4, kOpi, 8));
  check_eq(b.elem(8, 32, 0), 0xfd0001fd, "vsbc.vvm");
  b.run(opv(kAdc, 0, 2, 0, kOpiX, 8), 0x10);
  check_eq(b.elem(8, 32, 0), 0x0e119010, "vadc.vxm");
  b.set_elems(0, 8, {0x05});
  b.run(opv(kMerge, 0, 2, 4, kOpi, 8));
  check_eq(b.elem(8, 32, 0), 0xfe018001, "vmerge.vvm");
  Outcome out = b.run(opv(kMerge, 0, 2, 7, kOpiImm, 8));
  check_eq(b.elem(8, 32, 0), 0xfe078007, "vmerge.vim");
  check_eq(out.writes.size() == 1 ? out.writes[0].be : 0, 0x000f, "vmerge writes every body byte");
}

// Masks, tails, vstart and EG bookkeeping
void test_masking() {
  section("masked, tail and vstart");
  Bench b;
  b.set_vtype(8, 0, 4);
  b.set_elems(2, 8, {1, 2, 3, 4});
  b.set_elems(4, 8, {0x10, 0x20, 0x30, 0x40});

  b.fill_reg(8, 0xee);
  b.set_elems(0, 8, {0x06});
  Outcome out = b.run(opv(kAdd, 0, 2, 4, kOpi, 8));
  check_eq(b.elem(8, 32, 0), 0xee3322ee, "masked vadd writes elements 1 and 2");
  check_eq(out.writes.size(), 1, "masked vadd one EG");
  check(!out.writes.empty() && out.writes[0].eg == 16 && out.writes[0].be == 0x0006,
        "masked vadd EG 16 be 0x0006");

  b.set_elems(0, 8, {0x00});
  out = b.run(opv(kAdd, 0, 2, 4, kOpi, 9));
  check(out.writes.size() == 1 && out.writes[0].eg == 18 && out.writes[0].be == 0,
        "all masked off still writes its EG with be 0");

  b.fill_reg(8, 0xee);
  b.run(vsetvli(1, 2, vtype_code(8, 0)), 3);
  out = b.run(opv(kAdd, 1, 2, 4, kOpi, 8));
  check_eq(b.elem(8, 32, 0), 0xee332211, "tail element 3 kept");
  check(out.writes.size() == 1 && out.writes[0].be == 0x0007, "vl 3 be 0x0007");

  b.fill_reg(8, 0xee);
  b.run(vsetvli(1, 2, vtype_code(8, 0)), 4);
  b.set_vstart(2);
  out = b.run(opv(kAdd, 1, 2, 4, kOpi, 8));
  check_eq(b.elem(8, 32, 0), 0x4433eeee, "vstart 2 skips elements 0 and 1");
  check(out.writes.size() == 1 && out.writes[0].be == 0x000c, "vstart 2 be 0x000c");
  check_eq(b.model.vstart(), 0, "vstart cleared");

  // Leave everything alone when the body is empty
  b.set_vstart(4);
  out = b.run(opv(kAdd, 1, 2, 4, kOpi, 8));
  check(out.writes.empty() && out.rsp.kind == RSP_DONE, "vstart = vl writes nothing");
  check_eq(b.model.vstart(), 0, "vstart = vl clears vstart");
  b.run(vsetvli(1, 2, vtype_code(8, 0)), 0);
  b.set_vstart(3);
  out = b.run(opv(kAdd, 1, 2, 4, kOpi, 8));
  check(out.writes.empty() && out.rsp.kind == RSP_DONE, "vl 0 writes nothing");
  check_eq(b.model.vstart(), 0, "vl 0 clears vstart");

  // Split a group into EGs
  b.run(vsetvli(1, 2, vtype_code(32, 1)), 10);
  b.set_vstart(5);
  out = b.run(opv(kAdd, 1, 2, 0, kOpiX, 8), 1);
  check_eq(out.writes.size(), 2, "e32 m2 vstart 5 vl 10 writes two EGs");
  if (out.writes.size() == 2) {
    check_eq(out.writes[0].eg, 17, "first EG 17");
    check_eq(out.writes[0].be, 0xfff0, "EG 17 be");
    check_eq(out.writes[1].eg, 18, "second EG 18");
    check_eq(out.writes[1].be, 0x00ff, "EG 18 be");
    check_eq(out.writes[1].data[0], b.byte(9, 0), "EG data is the register after the write");
  }
  b.run(vsetvli(1, 2, vtype_code(32, 1)), 10);
  out = b.run(opv(kAdd, 1, 2, 0, kOpiX, 8), 1);
  check_eq(out.writes.size(), 3, "e32 m2 vl 10 writes three EGs");

  b.run(vsetvli(1, 2, vtype_code(16, 3)), 128);
  for (unsigned r = 16; r < 24; ++r) b.fill_reg(r, 0x01);
  out = b.run(opv(kAdd, 1, 16, 1, kOpiImm, 24));
  check_eq(out.writes.size(), 16, "e16 m8 vl 128 writes 16 EGs");
  check_eq(b.elem(31, 16, 15), 0x0102, "e16 m8 last element");
  check(out.writes.size() == 16 && out.writes[15].eg == 63, "e16 m8 last EG 63");

  b.run(vsetvli(1, 2, vtype_code(8, 2)), 100);
  out = b.run(opv(kSub, 1, 16, 0, kOpiX, 24), 2);
  check_eq(out.writes.size(), 7, "e8 m4 vl 100 writes 7 EGs");
  check(out.writes.size() == 7 && out.writes[6].eg == 54 && out.writes[6].be == 0x000f,
        "e8 m4 vl 100 last EG be");
  check_eq(b.byte(27, 3), 0xff, "e8 m4 element 99");
  check_eq(b.byte(27, 4), 0x02, "e8 m4 element 100 is tail");

  b.run(vsetvli(1, 0, vtype_code(8, -1)), 0);
  check_eq(b.model.vl(), 16, "e8 mf2 VLMAX 16");
  out = b.run(opv(kAdd, 1, 2, 0, kOpiX, 8), 1);
  check(out.writes.size() == 1 && out.writes[0].be == 0xffff, "e8 mf2 writes EG 16 only");

  // Merge mask results into the old destination
  section("mask results");
  b.run(vsetvli(1, 2, vtype_code(8, 0)), 8);
  b.set_elems(2, 8, {1, 2, 3, 4, 0xff, 0x80, 0x7f, 0});
  struct MaskCase {
    const char* name;
    unsigned funct6, funct3;
    uint64_t scalar;
    uint8_t want;
  };
  const MaskCase mask_cases[] = {
      {"vmseq.vx", kSeq, kOpiX, 3, 0x04},   {"vmsne.vi", kSne, kOpiImm, 3, 0xfb},
      {"vmsltu.vx", kSltu, kOpiX, 3, 0x83}, {"vmslt.vx", kSlt, kOpiX, 3, 0xb3},
      {"vmsleu.vi", kSleu, kOpiImm, 3, 0x87}, {"vmsle.vi", kSle, kOpiImm, 3, 0xb7},
      {"vmsgtu.vi", kSgtu, kOpiImm, 3, 0x78}, {"vmsgt.vx", kSgt, kOpiX, 3, 0x48},
      {"vmsleu.vi -1", kSleu, kOpiImm, 0x1f, 0xff}, {"vmsgt.vi -1", kSgt, kOpiImm, 0x1f, 0xcf},
  };
  for (const MaskCase& c : mask_cases) {
    b.fill_reg(8, 0xaa);
    out = b.run(opv(c.funct6, 1, 2, unsigned(c.scalar), c.funct3, 8), c.scalar);
    check_eq(b.byte(8, 0), c.want, c.name);
    check_eq(b.byte(8, 1), 0xaa, std::string(c.name) + " keeps byte 1");
    check(out.writes.size() == 1 && out.writes[0].be == 0x0001,
          std::string(c.name) + " be covers byte 0");
  }

  b.fill_reg(8, 0xaa);
  b.run(vsetvli(1, 2, vtype_code(8, 0)), 5);
  b.run(opv(kSeq, 1, 2, 3, kOpiX, 8), 3);
  check_eq(b.byte(8, 0), 0xa4, "vl 5 keeps tail bits 5 to 7");

  b.fill_reg(8, 0xaa);
  b.run(vsetvli(1, 2, vtype_code(8, 0)), 8);
  b.set_elems(0, 8, {0x55});
  out = b.run(opv(kSltu, 0, 2, 3, kOpiX, 8), 3);
  check_eq(b.byte(8, 0), 0xab, "masked vmsltu keeps masked-off bits");
  check(out.writes.size() == 1 && out.writes[0].be == 0x0001, "masked compare be");
  b.fill_reg(8, 0xaa);
  b.set_vstart(3);
  out = b.run(opv(kSeq, 1, 2, 3, kOpiX, 8), 3);
  check_eq(b.byte(8, 0), 0x02, "vstart 3 keeps bits 0 to 2");

  b.set_elems(4, 16, {0xffff, 1});
  b.set_elems(6, 16, {1, 0xffff});
  b.run(vsetvli(1, 2, vtype_code(16, 0)), 2);
  b.fill_reg(8, 0x00);
  b.run(opv(kSlt, 1, 4, 6, kOpi, 8));
  check_eq(b.byte(8, 0), 0x01, "vmslt.vv e16 signed");
  b.run(opv(kSltu, 1, 4, 6, kOpi, 8));
  check_eq(b.byte(8, 0), 0x02, "vmsltu.vv e16 unsigned");

  // Cover two EGs of mask bits and a legal overlap
  b.run(vsetvli(1, 2, vtype_code(8, 3)), 200);
  b.fill_reg(1, 0x00);
  out = b.run(opv(kSeq, 1, 8, 0, kOpiX, 1), 0x5a);
  check_eq(out.writes.size(), 2, "vl 200 mask result spans two EGs");
  if (out.writes.size() == 2) {
    check_eq(out.writes[0].eg, 2, "mask EG 2");
    check_eq(out.writes[1].eg, 3, "mask EG 3");
    check_eq(out.writes[1].be, 0x01ff, "mask EG 3 be up to bit 199");
  }
  b.fill_reg(8, 0x5a);
  out = b.run(opv(kSeq, 1, 8, 0, kOpiX, 8), 0x5a);
  check(out.rsp.kind == RSP_DONE, "mask vd on the lowest source register is legal");
  check_eq(b.elem(8, 16, 0), 0xffff, "overlapping compare reads the old source");
  check_eq(b.byte(8, 25), 0x5a, "overlapping compare keeps tail");
}

void test_extend() {
  section("vzext and vsext");
  Bench b;
  b.set_elems(4, 8, {0x80, 0x7f, 0xff, 0x01});
  b.set_elems(5, 32, {0x80000000, 0x7fffffff});

  b.set_vtype(32, 0, 4);
  b.run(opv(0x12, 1, 4, 4, kOpm, 8));
  check_eq(b.elem(8, 32, 0), 0x80, "vzext.vf4 element 0");
  check_eq(b.elem(8, 32, 2), 0xff, "vzext.vf4 element 2");
  b.run(opv(0x12, 1, 4, 5, kOpm, 8));
  check_eq(b.elem(8, 32, 0), 0xffffff80, "vsext.vf4 element 0");
  check_eq(b.elem(8, 32, 1), 0x7f, "vsext.vf4 element 1");

  b.set_vtype(16, 0, 4);
  b.run(opv(0x12, 1, 4, 7, kOpm, 8));
  check_eq(b.elem(8, 16, 2), 0xffff, "vsext.vf2 e16 element 2");
  b.run(opv(0x12, 1, 4, 6, kOpm, 8));
  check_eq(b.elem(8, 16, 0), 0x0080, "vzext.vf2 e16 element 0");

  b.set_vtype(64, 0, 4);
  b.run(opv(0x12, 1, 4, 3, kOpm, 8));
  check_eq(b.elem(8, 64, 0), 0xffffffffffffff80ull, "vsext.vf8 element 0");
  b.run(opv(0x12, 1, 4, 2, kOpm, 8));
  check_eq(b.elem(8, 64, 0), 0x80, "vzext.vf8 element 0");
  b.run(opv(0x12, 1, 5, 7, kOpm, 8));
  check_eq(b.elem(8, 64, 0), 0xffffffff80000000ull, "vsext.vf2 e64 element 0");
  check_eq(b.elem(8, 64, 1), 0x7fffffff, "vsext.vf2 e64 element 1");

  // Overlap only in the high half of the destination
  b.set_vtype(16, 1, 16);
  b.set_elems(3, 8, {0x81, 0x02});
  Outcome out = b.run(opv(0x12, 1, 3, 7, kOpm, 2));
  check(out.rsp.kind == RSP_DONE, "vsext.vf2 v2, v3 at m2 is legal");
  check_eq(b.elem(2, 16, 0), 0xff81, "overlapping extend reads the old source");
  check_eq(b.elem(2, 16, 1), 0x0002, "overlapping extend element 1");
  check_eq(out.writes.size(), 2, "extend at m2 writes two EGs");

  b.set_elems(0, 8, {0x02});
  b.fill_reg(8, 0xee);
  b.set_vtype(32, 0, 4);
  b.run(opv(0x12, 0, 4, 4, kOpm, 8));
  check_eq(b.elem(8, 32, 0), 0xeeeeeeee, "masked vzext keeps element 0");
  check_eq(b.elem(8, 32, 1), 0x7f, "masked vzext writes element 1");
}

void test_known_bits() {
  section("unknown register contents");
  Bench b;
  b.set_vtype(8, 0, 4);
  Outcome out = b.run(opv(kAdd, 1, 10, 12, kOpi, 8));
  check(out.writes.size() == 1 && out.writes[0].known[0] == 0, "sum of unknown is unknown");
  b.run(opv(kAnd, 1, 10, 0, kOpiImm, 8));
  check_eq(b.byte(8, 0), 0, "and with 0 is 0");
  check_eq(b.known(8, 0), 0xff, "and with 0 is known");
  check_eq(b.known(8, 4), 0, "tail stays unknown");
  b.run(opv(kSll, 1, 10, 4, kOpiImm, 8));
  check_eq(b.known(8, 0), 0x0f, "shifted-in bits are known");
  b.run(opv(kOr, 1, 10, 0x1f, kOpiImm, 8));
  check_eq(b.known(8, 0), 0xff, "or with all ones is known");
  b.set_elems(11, 8, {0xf0});
  b.run(opv(kAdd, 1, 11, 12, kOpi, 8));
  check_eq(b.known(8, 0), 0, "unknown operand poisons the sum");
  b.fill_reg(12, 0x00);
  b.run(opv(kSeq, 1, 10, 12, kOpi, 8));
  check_eq(b.known(8, 0) & 0x0f, 0, "compare of unknown is unknown");
  check_eq(b.known(8, 0) & 0xf0, 0, "tail bits of unknown register stay unknown");

  // Follow unknown v0 bits through carries and masks
  b.fill_reg(2, 0x02);
  b.fill_reg(4, 0x10);
  b.run(opv(kAdc, 0, 2, 4, kOpi, 8));
  check_eq(b.known(8, 0), 0, "unknown carry makes the sum unknown");
  b.fill_reg(8, 0x11);
  b.run(opv(kAdd, 0, 2, 4, kOpi, 8));
  check_eq(b.known(8, 0), 0xfc, "unknown mask keeps only bits equal either way");
  b.fill_reg(2, 0x01);
  b.fill_reg(8, 0x11);
  b.run(opv(kAdd, 0, 2, 4, kOpi, 8));
  check_eq(b.known(8, 1), 0xff, "unknown mask with an unchanged value stays known");

  b.set_vtype(16, 0, 4);
  b.run(opv(0x12, 1, 10, 6, kOpm, 8));
  check(b.known(8, 0) == 0 && b.known(8, 1) == 0xff, "vzext of unknown has a known zero top");
  b.run(opv(0x12, 1, 10, 7, kOpm, 8));
  check(b.known(8, 0) == 0 && b.known(8, 1) == 0, "vsext of unknown is unknown");
  b.run(opv(0x12, 1, 4, 7, kOpm, 8));
  check_eq(b.known(8, 1), 0xff, "vsext of a known source is known");

  b.model.reset();
  check_eq(b.model.vreg_known(12)[0], 0, "reset makes registers unknown");
}

// Memory, page table and translation
struct MemoryBench : Bench {
  MemoryBench() {
    ctx.xlate = true;
    ctx.priv = 1;
    pt.map(0x10000000, 0x80000000, PAGE_4K, true, true, false, false, true, true);
    pt.map(0x10001000, 0x90005000, PAGE_4K, true, true, false, false, true, true);
    for (unsigned k = 0; k < 64; ++k) {
      mem.write(0x80000fe0 + k, uint8_t(0x40 + k));
      mem.write(0x90005000 + k, uint8_t(0xa0 + k));
    }
  }
};

void test_memory_and_pages() {
  section("memory and page table");
  Memory one, two;
  one.set_fill_seed(7);
  two.set_fill_seed(7);
  bool same = true;
  for (uint64_t pa = 0; pa < 4096; ++pa) same = same && one.read(pa) == two.read(pa);
  check(same, "same seed fills alike");
  two.set_fill_seed(8);
  bool differ = false;
  for (uint64_t pa = 0; pa < 64; ++pa) differ = differ || one.read(pa) != two.read(pa);
  check(differ, "another seed fills differently");
  two.set_fill_seed(7);
  uint64_t diff = 0;
  check(one.equal(two, &diff), "untouched memories are equal");
  one.write(0x300, one.read(0x300));
  check(one.equal(two, &diff), "rewriting the fill value keeps them equal");
  two.write(0x208, uint8_t(one.read(0x208) + 1));
  one.write(0x210, uint8_t(one.read(0x210) + 1));
  check(!one.equal(two, &diff), "a changed byte is found");
  check_eq(diff, 0x208, "first difference");
  check(!two.equal(one, &diff) && diff == 0x208, "difference seen from either side");

  PageTable pt;
  pt.map(0x40200000, 0x100400000ull, PAGE_2M, true, false, false, true, true, false);
  pt.map(0x80000000, 0xc0000000, PAGE_1G, true, true, true, false, true, true);
  pt.map_fault(0x5000, PAGE_4K, true);
  WalkResult w = pt.walk(0x40212);
  check(!w.page_fault && w.size == PAGE_2M && w.ppn == 0x100400 && w.r && !w.w && w.u,
        "2 MB leaf");
  w = pt.walk(0x80123);
  check(!w.page_fault && w.size == PAGE_1G && w.ppn == 0xc0000 && w.x && w.d, "1 GB leaf");
  check(pt.walk(0x5).access_fault && !pt.walk(0x5).page_fault, "access fault leaf");
  check(pt.walk(0x6).page_fault, "unmapped VPN is a page fault");
  pt.unmap(0x40300000);
  check(pt.walk(0x40200).page_fault, "unmap removes the 2 MB leaf");
}

void check_bytes(const Outcome& out, size_t index, uint64_t pa, bool write, uint8_t value,
                 const std::string& what) {
  check(index < out.accesses.size() && out.accesses[index].pa == pa &&
            out.accesses[index].write == write && out.accesses[index].value == value,
        what);
}

void test_unit_stride() {
  section("unit-stride load and store");
  MemoryBench b;
  b.set_vtype(32, 0, 8);
  b.fill_reg(4, 0xee);
  Outcome out = b.run(vle(32, 4), 0x10000ff0);
  check(out.rsp.kind == RSP_DONE, "page-crossing vle32 done");
  check_eq(out.accesses.size(), 32, "32 bytes read");
  check_bytes(out, 0, 0x80000ff0, false, 0x50, "first byte from page 0");
  check_bytes(out, 15, 0x80000fff, false, 0x5f, "last byte of page 0");
  check_bytes(out, 16, 0x90005000, false, 0xa0, "first byte of page 1");
  check_eq(b.elem(4, 32, 0), 0x53525150, "element 0");
  check_eq(b.elem(4, 32, 4), 0xa3a2a1a0, "element 4 from the second page");
  check(out.writes.size() == 2 && out.writes[0].eg == 8 && out.writes[1].eg == 9 &&
            out.writes[0].be == 0xffff && out.writes[1].be == 0xffff,
        "two full EGs");
  check(!out.writes.empty() && out.writes[0].known[3] == 0xff, "loaded bytes are known");

  b.set_vtype(16, 0, 16);
  b.set_elems(6, 16, {0x0100, 0x0302, 0x0504, 0x0706, 0x0908, 0x0b0a, 0x0d0c, 0x0f0e,
                      0x1110, 0x1312, 0x1514, 0x1716, 0x1918, 0x1b1a, 0x1d1c, 0x1f1e});
  out = b.run(vse(16, 6), 0x10000ff8);
  check(out.rsp.kind == RSP_DONE, "page-crossing vse16 done");
  check_eq(out.accesses.size(), 32, "32 bytes written");
  check_bytes(out, 0, 0x80000ff8, true, 0x00, "store byte 0");
  check_bytes(out, 8, 0x90005000, true, 0x08, "store byte 8 on the second page");
  check_eq(b.mem.read(0x80000fff), 0x07, "memory at end of page 0");
  check_eq(b.mem.read(0x90005017), 0x1f, "memory at last stored byte");
  check_eq(b.mem.read(0x90005018), 0xb8, "memory after the store untouched");
  check(out.writes.empty(), "a store writes no register");

  b.set_elems(0, 8, {0x05});
  b.set_vtype(16, 0, 4);
  uint8_t before = b.mem.read(0x80000002);
  out = b.run(vse(16, 6, 0), 0x10000000);
  check_eq(out.accesses.size(), 4, "masked store writes two elements");
  check_bytes(out, 2, 0x80000004, true, 0x04, "masked store element 2");
  check_eq(b.mem.read(0x80000002), before, "masked-off element 1 untouched");

  b.fill_reg(8, 0xee);
  out = b.run(vle(16, 8, 0), 0x10000ff0);
  check_eq(out.accesses.size(), 4, "masked load reads two elements");
  check(out.writes.size() == 1 && out.writes[0].be == 0x0033, "masked load be");
  check_eq(b.elem(8, 16, 1), 0xeeee, "masked-off load element kept");
  check_eq(b.elem(8, 16, 2), 0x5554, "masked load element 2");

  // Skip memory when the body is empty
  b.run(vsetvli(1, 2, vtype_code(8, 0)), 0);
  out = b.run(vle(8, 8), 0x10000000);
  check(out.accesses.empty() && out.writes.empty(), "vl 0 load touches nothing");
  b.run(vsetvli(1, 2, vtype_code(8, 0)), 4);
  b.set_vstart(6);
  out = b.run(vse(8, 8), 0x10000000);
  check(out.accesses.empty() && b.model.vstart() == 0, "vstart above vl store touches nothing");

  b.set_vstart(2);
  out = b.run(vle(8, 8), 0x10000ff0);
  check_eq(out.accesses.size(), 2, "vstart 2 load reads two bytes");
  check_bytes(out, 0, 0x80000ff2, false, 0x52, "vstart 2 starts at element 2");

  // Reach memory directly without translation
  b.ctx.xlate = false;
  b.mem.write(0x2000, 0x99);
  out = b.run(vle(8, 8), 0x2000);
  check_bytes(out, 0, 0x2000, false, 0x99, "untranslated PA is the VA");
  b.ctx.xlate = true;

  // Translate through large pages and a sign-extended VA
  b.pt.map(0x80000000, 0xc0000000, PAGE_1G, true, true, false, false, true, true);
  b.mem.write(0xc0123450, 0x31);
  out = b.run(vle(8, 8), 0x80123450);
  check_bytes(out, 0, 0xc0123450, false, 0x31, "1 GB page translation");
  b.pt.map(0xffffffffc0200000ull, 0x200000, PAGE_2M, true, true, false, false, true, true);
  b.mem.write(0x2abcde, 0x32);
  out = b.run(vle(8, 8), 0xffffffffc02abcdeull);
  check(out.rsp.kind == RSP_DONE, "negative VA translates");
  check_bytes(out, 0, 0x2abcde, false, 0x32, "2 MB page at a negative VA");
}

struct FaultCase {
  const char* name;
  bool store;
  uint64_t va;
  uint8_t cause;
};

void test_faults() {
  section("faults");

  // Build one page per permission case
  auto setup = [](MemoryBench& b) {
    b.pt.map(0x20000000, 0x81000000, PAGE_4K, true, true, false, true, true, true);
    b.pt.map(0x20001000, 0x81001000, PAGE_4K, false, false, true, false, true, true);
    b.pt.map(0x20002000, 0x81002000, PAGE_4K, true, false, false, false, true, true);
    b.pt.map(0x20003000, 0x81003000, PAGE_4K, true, true, false, false, false, true);
    b.pt.map(0x20004000, 0x81004000, PAGE_4K, true, true, false, false, true, false);
    b.pt.map_fault(0x20005000, PAGE_4K, true);
    b.pt.map_fault(0x20006000, PAGE_4K, false);
  };

  const FaultCase cases[] = {
      {"non-canonical load", false, 0x0000008000000000ull, 13},
      {"non-canonical store", true, 0xffffff0000000000ull, 15},
      {"bit 38 set alone", false, 0x0000004000000000ull, 13},
      {"misaligned non-canonical load", false, 0x0000008000000001ull, 13},
      {"unmapped load", false, 0x30000000, 13},
      {"unmapped store", true, 0x30000000, 15},
      {"walker page fault load", false, 0x20006000, 13},
      {"walker access fault load", false, 0x20005000, 5},
      {"walker access fault store", true, 0x20005000, 7},
      {"U page from S without SUM", false, 0x20000000, 13},
      {"U page store from S without SUM", true, 0x20000000, 15},
      {"load without R", false, 0x20001000, 13},
      {"store without W", true, 0x20002000, 15},
      {"load with A clear", false, 0x20003000, 13},
      {"store with A clear", true, 0x20003000, 15},
      {"store with D clear", true, 0x20004000, 15},
  };
  for (const FaultCase& c : cases) {
    MemoryBench b;
    setup(b);
    b.set_vtype(32, 0, 4);
    Outcome out = b.run(c.store ? vse(32, 8) : vle(32, 8), c.va);
    check(out.rsp.kind == RSP_TRAP, std::string(c.name) + " traps");
    check_eq(out.rsp.cause, c.cause, std::string(c.name) + " cause");
    check_eq(out.rsp.tval, c.va, std::string(c.name) + " tval");
    check_eq(out.rsp.vstart, 0, std::string(c.name) + " vstart");
    check(out.accesses.empty() && changing_writes(out) == 0, std::string(c.name) + " no effect");
  }

  // Access misaligned words with no trap
  {
    MemoryBench b;
    setup(b);
    b.set_vtype(32, 0, 4);
    b.fill_reg(8, 0xee);
    Outcome out = b.run(vle(32, 8), 0x10000002);
    check(out.rsp.kind == RSP_DONE && b.model.vstart() == 0, "misaligned load done");
    check_eq(out.accesses.size(), 16, "misaligned load reads 16 bytes");
    check_bytes(out, 0, 0x80000002, false, b.mem.read(0x80000002), "misaligned load first byte");
    check_bytes(out, 15, 0x80000011, false, b.mem.read(0x80000011), "misaligned load last byte");
    uint64_t word = 0;
    for (unsigned k = 0; k < 4; ++k) word |= uint64_t(b.mem.read(0x80000006 + k)) << (8 * k);
    check_eq(b.elem(8, 32, 1), word, "misaligned load element 1");

    b.set_elems(8, 32, {0x11223344, 0x55667788, 0x99aabbcc, 0xddeeff00});
    out = b.run(vse(32, 8), 0x10000006);
    check(out.rsp.kind == RSP_DONE && b.model.vstart() == 0, "misaligned store done");
    check_eq(out.accesses.size(), 16, "misaligned store writes 16 bytes");
    check_eq(b.mem.read(0x80000006), 0x44, "misaligned store first byte");
    check_eq(b.mem.read(0x8000000a), 0x88, "misaligned store element 1");
    check_eq(b.mem.read(0x80000015), 0xdd, "misaligned store last byte");
  }

  // Allow what SUM, MXR, D and privilege permit
  struct PassCase {
    const char* name;
    bool store, sum, mxr;
    uint8_t priv;
    uint64_t va;
    bool traps;
  };
  const PassCase passes[] = {
      {"U page from S with SUM", false, true, false, 1, 0x20000000, false},
      {"U page from U", true, false, false, 0, 0x20000000, false},
      {"S page from U", false, false, false, 0, 0x20002000, true},
      {"X page with MXR", false, false, true, 1, 0x20001000, false},
      {"load with D clear", false, false, false, 1, 0x20004000, false},
      {"store to a read-only page with MXR", true, false, true, 1, 0x20002000, true},
      {"S page from M", false, false, false, 3, 0x20002000, false},
      {"U page from M without SUM", false, false, false, 3, 0x20000000, true},
  };
  for (const PassCase& c : passes) {
    MemoryBench b;
    setup(b);
    b.ctx.sum = c.sum;
    b.ctx.mxr = c.mxr;
    b.ctx.priv = c.priv;
    b.set_vtype(32, 0, 4);
    Outcome out = b.run(c.store ? vse(32, 8) : vle(32, 8), c.va);
    check(c.traps ? out.rsp.kind == RSP_TRAP && out.rsp.cause == (c.store ? 15 : 13)
                  : out.rsp.kind == RSP_DONE && out.accesses.size() == 16,
          c.name);
  }

  {
    MemoryBench b;
    b.ctx.xlate = false;
    b.set_vtype(64, 0, 4);
    Outcome out = b.run(vle(64, 8), 0xfffffffff8ull);
    check(out.rsp.kind == RSP_TRAP && out.rsp.cause == 5 && out.rsp.vstart == 1 &&
              out.rsp.tval == 0x10000000000ull,
          "untranslated load crossing 2^40 faults at element 1");
    check_eq(out.accesses.size(), 8, "element 0 below 2^40 is read");
    b.model.kill();
    out = b.run(vse(64, 8), 0x10000000000ull);
    check(out.rsp.kind == RSP_TRAP && out.rsp.cause == 7, "untranslated store at 2^40");
  }

  // Stop a load at the page fault and resume it
  section("trap and resume");
  MemoryBench b;
  b.set_vtype(8, 0, 32);
  b.fill_reg(8, 0xee);
  Outcome out = b.run(vle(8, 8), 0x10001ff0);
  check(out.rsp.kind == RSP_TRAP && out.rsp.cause == 13 && out.rsp.vstart == 16 &&
            out.rsp.tval == 0x10002000,
        "load traps at element 16");
  check_eq(b.model.vstart(), 16, "vstart at the faulting element");
  check_eq(out.accesses.size(), 16, "elements 0 to 15 were read");
  check(changing_writes(out) == 1 && out.writes[0].eg == 16 && out.writes[0].be == 0xffff,
        "only the EG of elements 0 to 15 is written");
  check_eq(b.byte(8, 16), 0xee, "element 16 not written");
  check(b.run(vsetvli(1, 2, vtype_code(8, 0)), 3).flushed, "younger vset flushed");
  check_eq(b.model.vl(), 32, "flushed vset has no effect");
  b.model.kill();
  b.pt.map(0x10002000, 0x90007000, PAGE_4K, true, true, false, false, true, true);
  b.mem.write(0x90007000, 0x77);
  out = b.run(vle(8, 8), 0x10001ff0);
  check(out.rsp.kind == RSP_DONE && b.model.vstart() == 0, "resumed load done");
  check(out.writes.size() == 1 && out.writes[0].eg == 17, "resume writes EG 17 only");
  check_bytes(out, 0, 0x90007000, false, 0x77, "resume starts at element 16");
  check_eq(b.byte(8, 16), 0x77, "element 16 loaded");

  b.pt.unmap(0x10002000);
  b.fill_reg(8, 0x3c);
  out = b.run(vse(8, 8), 0x10001ff8);
  check(out.rsp.kind == RSP_TRAP && out.rsp.vstart == 8 && out.rsp.cause == 15,
        "store traps at element 8");
  check_eq(b.mem.read(0x90005fff), 0x3c, "elements before the fault reach memory");
  check_eq(out.accesses.size(), 8, "eight store bytes performed");
  b.model.kill();

  // Trim fault-only-first loads
  section("fault-only-first");
  b.model.kill();
  b.set_vtype(8, 0, 32);
  b.fill_reg(10, 0xee);
  out = b.run(vleff(8, 10), 0x10001ff0);
  check(out.rsp.kind == RSP_DONE, "ff fault at element 16 does not trap");
  check_eq(b.model.vl(), 16, "vl trimmed to 16");
  check_eq(out.accesses.size(), 16, "ff reads 16 bytes");
  check(changing_writes(out) == 1 && out.writes[0].eg == 20, "ff writes only EG 20");
  check_eq(b.byte(10, 16), 0xee, "element 16 untouched");
  out = b.run(csr_insn(kCsrrs, kVl, 0, 1));
  check_eq(out.rsp.scalar, 16, "younger instruction sees the trimmed vl");

  out = b.run(vleff(8, 10), 0x10002000);
  check(out.rsp.kind == RSP_TRAP && out.rsp.cause == 13 && out.rsp.vstart == 0,
        "ff fault at element 0 traps");
  check_eq(b.model.vl(), 16, "trap keeps vl");
  b.model.kill();

  b.set_vtype(8, 0, 8);
  b.set_elems(0, 8, {0xfe});
  out = b.run(vleff(8, 10, 0), 0x10001fff);
  check(out.rsp.kind == RSP_DONE && b.model.vl() == 1,
        "masked-off element 0 lets a fault at element 1 trim vl to 1");
  check(out.accesses.empty() && out.writes.size() == 1 && out.writes[0].be == 0,
        "trimmed body holds only masked-off element 0");

  b.set_vtype(32, 0, 8);
  b.set_vstart(2);
  out = b.run(vleff(32, 10), 0x10001ff8);
  check(out.rsp.kind == RSP_DONE && b.model.vl() == 2 && b.model.vstart() == 0,
        "ff fault at vstart 2 trims vl to 2");
  check(out.accesses.empty() && changing_writes(out) == 0, "trim at vstart leaves an empty body");
  b.set_vtype(32, 0, 8);
  b.fill_reg(10, 0xee);
  out = b.run(vleff(32, 10), 0x10001ffa);
  check(out.rsp.kind == RSP_DONE && b.model.vl() == 1, "ff misaligned element 1 straddles and trims vl to 1");
  check_eq(out.accesses.size(), 4, "ff reads misaligned element 0");
  uint64_t word = 0;
  for (unsigned k = 0; k < 4; ++k) word |= uint64_t(b.mem.read(0x90005ffa + k)) << (8 * k);
  check_eq(b.elem(10, 32, 0), word, "ff misaligned element 0 value");
  check_eq(b.elem(10, 32, 1), 0xeeeeeeee, "ff straddling element 1 not written");
}

void test_whole_and_mask() {
  section("whole-register and mask access");
  MemoryBench b;
  b.model.reset();
  b.fill_reg(4, 0xee);
  Outcome out = b.run(vlre(2, 32, 4), 0x10000fe0);
  check(out.rsp.kind == RSP_DONE, "vl2re32 runs while vill is set");
  check_eq(out.accesses.size(), 64, "vl2re32 reads 64 bytes");
  check_eq(out.writes.size(), 4, "vl2re32 writes EGs 8 to 11");
  check(out.writes.size() == 4 && out.writes[0].eg == 8 && out.writes[3].eg == 11 &&
            out.writes[3].be == 0xffff,
        "vl2re32 EG numbers");
  check_eq(b.elem(4, 32, 0), 0x43424140, "vl2re32 first word");
  check_eq(b.elem(5, 32, 7), 0xbfbebdbc, "vl2re32 last word");

  b.set_vstart(12);
  out = b.run(vlre(1, 64, 6), 0x10000fe0);
  check_eq(out.accesses.size(), 0, "vl1re64 vstart 12 is past evl 4");
  b.set_vstart(3);
  out = b.run(vlre(1, 64, 6), 0x10000fe0);
  check(out.accesses.size() == 8 && out.writes.size() == 1 && out.writes[0].eg == 13 &&
            out.writes[0].be == 0xff00,
        "vl1re64 vstart 3 loads element 3 only");

  out = b.run(vsr(2, 4), 0x10001000);
  check_eq(out.accesses.size(), 64, "vs2r writes 64 bytes");
  check_eq(b.mem.read(0x90005020), 0xa0, "vs2r second register lands 32 bytes up");

  // Use ceil(vl / 8) bytes for mask access
  b.set_vtype(8, 0, 20);
  b.fill_reg(12, 0xee);
  out = b.run(vlm(12), 0x10000ff0);
  check_eq(out.accesses.size(), 3, "vlm with vl 20 reads 3 bytes");
  check(out.writes.size() == 1 && out.writes[0].be == 0x0007, "vlm be");
  check_eq(b.byte(12, 3), 0xee, "vlm keeps byte 3");
  check_eq(b.byte(12, 2), 0x52, "vlm byte 2");
  b.set_vtype(64, 3, 9);
  out = b.run(vsm(12), 0x10001100);
  check_eq(out.accesses.size(), 2, "vsm with vl 9 writes 2 bytes");
  check_eq(b.mem.read(0x90005101), 0x51, "vsm byte 1");
}

// Random instructions on a fixed seed, held to rules every outcome obeys
// Strided, indexed and segment encoders
constexpr unsigned kMopUnordered = 1, kMopStrided = 2, kMopOrdered = 3;
constexpr unsigned kStrideReg = 11;

uint32_t vlse(unsigned eew, unsigned vd, unsigned rs2, unsigned vm = 1, unsigned nf = 0) {
  return vmem(false, nf, 0, kMopStrided, vm, rs2, 10, width_code(eew), vd);
}
uint32_t vsse(unsigned eew, unsigned vs3, unsigned rs2, unsigned vm = 1, unsigned nf = 0) {
  return vmem(true, nf, 0, kMopStrided, vm, rs2, 10, width_code(eew), vs3);
}
uint32_t vlxei(bool ordered, unsigned index_eew, unsigned vd, unsigned vs2, unsigned vm = 1,
               unsigned nf = 0) {
  return vmem(false, nf, 0, ordered ? kMopOrdered : kMopUnordered, vm, vs2, 10,
              width_code(index_eew), vd);
}
uint32_t vsxei(bool ordered, unsigned index_eew, unsigned vs3, unsigned vs2, unsigned vm = 1,
               unsigned nf = 0) {
  return vmem(true, nf, 0, ordered ? kMopOrdered : kMopUnordered, vm, vs2, 10,
              width_code(index_eew), vs3);
}
uint32_t vlseg(unsigned fields, unsigned eew, unsigned vd, unsigned vm = 1) {
  return vmem(false, fields - 1, 0, 0, vm, 0x00, 10, width_code(eew), vd);
}
uint32_t vlsegff(unsigned fields, unsigned eew, unsigned vd) {
  return vmem(false, fields - 1, 0, 0, 1, 0x10, 10, width_code(eew), vd);
}
uint32_t vsseg(unsigned fields, unsigned eew, unsigned vs3) {
  return vmem(true, fields - 1, 0, 0, 1, 0x00, 10, width_code(eew), vs3);
}

// Untranslated memory holding its own low address byte from 0x4000 on
struct PlainBench : Bench {
  PlainBench() {
    for (unsigned k = 0; k < 256; ++k) mem.write(0x4000 + k, uint8_t(k));
  }
};

void check_element(const Outcome& out, size_t index, uint64_t pa, uint64_t element,
                   const std::string& what) {
  check(index < out.accesses.size() && out.accesses[index].pa == pa &&
            out.accesses[index].element == element,
        what);
}

// Check that the outcome is a plain illegal-instruction trap for the reason
void expect_reason(Bench& b, uint32_t insn, const char* reason, const char* what,
                   uint64_t rs1 = 0x4000) {
  Outcome out = b.run(insn, rs1);
  check(is_illegal(out, insn), std::string("illegal: ") + what);
  check(b.model.illegal_reason() == reason,
        std::string("reason of ") + what + " is " + b.model.illegal_reason());
  b.model.kill();
}

void expect_legal(Bench& b, uint32_t insn, const char* what, uint64_t rs1 = 0x4000) {
  Outcome out = b.run(insn, rs1);
  check(out.rsp.kind == RSP_DONE, std::string("legal: ") + what);
  b.model.kill();
}

void test_strided() {
  section("strided load and store");
  PlainBench b;

  // Load four words 12 bytes apart
  b.set_vtype(32, 0, 4);
  Outcome out = b.run(vlse(32, 8, kStrideReg), 0x4000, 12);
  check(out.rsp.kind == RSP_DONE, "vlse32 done");
  check_eq(out.accesses.size(), 16, "vlse32 reads 16 bytes");
  check_element(out, 4, 0x400c, 1, "element 1 at base + 12");
  check_element(out, 15, 0x4027, 3, "last byte of element 3");
  check_eq(b.elem(8, 32, 0), 0x03020100, "element 0");
  check_eq(b.elem(8, 32, 2), 0x1b1a1918, "element 2 at base + 24");
  check_eq(b.elem(8, 32, 3), 0x27262524, "element 3 at base + 36");
  check(out.writes.size() == 1 && out.writes[0].eg == 16 && out.writes[0].be == 0xffff,
        "one full EG");

  // Walk down with a negative stride
  b.set_vtype(16, 0, 3);
  b.fill_reg(9, 0xee);
  out = b.run(vlse(16, 9, kStrideReg), 0x4030, uint64_t(-6));
  check_eq(out.accesses.size(), 6, "negative stride reads 6 bytes");
  check_element(out, 2, 0x402a, 1, "element 1 at base - 6");
  check_eq(b.elem(9, 16, 0), 0x3130, "negative stride element 0");
  check_eq(b.elem(9, 16, 2), 0x2524, "negative stride element 2 at base - 12");
  check(out.writes.size() == 1 && out.writes[0].be == 0x003f, "negative stride be");
  check_eq(b.elem(9, 16, 3), 0xeeee, "tail element kept");

  // Access one byte per element with a zero stride, from x0 or from a register
  b.set_vtype(8, 0, 5);
  out = b.run(vlse(8, 10, 0), 0x4007, 0);
  check_eq(out.accesses.size(), 5, "rs2 = x0 makes one access per element");
  bool same = true;
  for (size_t k = 0; k < out.accesses.size(); ++k)
    same = same && out.accesses[k].pa == 0x4007 && out.accesses[k].element == k;
  check(same, "rs2 = x0 reads the base once per element in element order");
  check_eq(b.elem(10, 8, 4), 0x07, "zero stride element 4");
  out = b.run(vlse(8, 10, kStrideReg), 0x4009, 0);
  check_eq(out.accesses.size(), 5, "zero in a register makes one access per element");
  b.set_elems(11, 8, {0x61, 0x62, 0x63});
  b.set_vtype(8, 0, 3);
  out = b.run(vsse(8, 11, kStrideReg), 0x4100, 0);
  check_eq(out.accesses.size(), 3, "zero-stride store writes each element");
  check(out.accesses.size() == 3 && out.accesses[2].value == 0x63, "last element written last");
  check_eq(b.mem.read(0x4100), 0x63, "zero-stride store leaves the last element");

  // Store masked doublewords 16 bytes apart
  b.set_elems(0, 8, {0x05});
  b.set_elems(12, 64, {0x1111111111111111ull, 0x2222222222222222ull, 0x3333333333333333ull,
                       0x4444444444444444ull});
  b.set_vtype(64, 0, 4);
  uint8_t before = b.mem.read(0x4210);
  out = b.run(vsse(64, 12, kStrideReg, 0), 0x4200, 16);
  check_eq(out.accesses.size(), 16, "masked vsse64 writes two elements");
  check_element(out, 8, 0x4220, 2, "element 2 at base + 32");
  check_eq(b.mem.read(0x4220), 0x33, "element 2 in memory");
  check_eq(b.mem.read(0x4210), before, "masked-off element 1 untouched");

  // Restart from vstart
  b.set_vtype(32, 0, 4);
  b.set_vstart(2);
  out = b.run(vlse(32, 8, kStrideReg), 0x4000, 12);
  check_eq(out.accesses.size(), 8, "vstart 2 reads two elements");
  check_element(out, 0, 0x4018, 2, "restart at element 2");
  check(out.writes.size() == 1 && out.writes[0].be == 0xff00, "restart writes elements 2 and 3");
  check_eq(b.model.vstart(), 0, "vstart cleared");

  // Read a stride of 6 at e32, misaligned from element 1 on
  b.set_vtype(32, 0, 4);
  out = b.run(vlse(32, 8, kStrideReg), 0x4000, 6);
  check(out.rsp.kind == RSP_DONE && b.model.vstart() == 0, "stride 6 at e32 does not trap");
  check_eq(out.accesses.size(), 16, "stride 6 reads every element");
  check_element(out, 4, 0x4006, 1, "element 1 at base + 6");
  check_eq(b.elem(8, 32, 1), 0x09080706, "misaligned element 1");
  check_eq(b.elem(8, 32, 3), 0x15141312, "misaligned element 3");
}

void test_indexed() {
  section("indexed load and store");
  PlainBench b;

  // Read words through byte indices, one index repeated
  b.set_vtype(32, 0, 4);
  b.set_elems(4, 8, {8, 0, 4, 8});
  for (bool ordered : {false, true}) {
    Outcome out = b.run(vlxei(ordered, 8, 8, 4), 0x4000);
    std::string name = ordered ? "vloxei8" : "vluxei8";
    check(out.rsp.kind == RSP_DONE, name + " done");
    check_eq(out.accesses.size(), 16, name + " reads every element, repeats included");
    check_element(out, 4, 0x4000, 1, name + " element 1 at index 0");
    check_element(out, 12, 0x4008, 3, name + " element 3 reads index 8 again");
    check_eq(b.elem(8, 32, 0), 0x0b0a0908, name + " element 0");
    check_eq(b.elem(8, 32, 2), 0x07060504, name + " element 2");
    check_eq(b.elem(8, 32, 3), 0x0b0a0908, name + " element 3");
  }

  // Read 32 bytes through 64-bit indices at SEW 8 (index EMUL 8)
  b.set_vtype(8, 0, 32);
  for (unsigned reg = 0; reg < 8; ++reg) {
    uint64_t first = reg * 4;
    b.set_elems(16 + reg, 64, {3 * first, 3 * (first + 1), 3 * (first + 2), 3 * (first + 3)});
  }
  uint8_t data[32];
  std::memcpy(data, b.model.vreg(17), 32);
  uint64_t wide = 0x100000000ull + 15;
  std::memcpy(data + 8, &wide, 8);
  b.model.set_vreg(17, data);
  Outcome out = b.run(vlxei(true, 64, 1, 16), 0x4000);
  check(out.rsp.kind == RSP_DONE, "vloxei64 at e8 m1 done");
  check_eq(out.accesses.size(), 32, "one byte per element");
  check_element(out, 5, 0x10000400full, 5, "index 5 uses all 64 bits");
  check_eq(b.elem(1, 8, 4), 12, "element 4 from index 12");
  check_eq(b.elem(1, 8, 31), 93, "element 31 from the last index register");
  expect_reason(b, vlxei(true, 64, 1, 20), "alignment", "index group v20 at index EMUL 8");
  b.set_vtype(8, 1, 32);
  expect_reason(b, vlxei(false, 64, 2, 16), "EMUL out of range", "vluxei64 at e8 m2");
  b.set_vtype(16, 2, 1);
  expect_reason(b, vlxei(false, 64, 2, 16), "EMUL out of range", "vluxei64 at e16 m4");

  // Store three words to one address: the highest element stays
  b.set_vtype(32, 0, 3);
  b.set_elems(4, 16, {4, 4, 4});
  b.set_elems(8, 32, {0xaaaaaaaa, 0xbbbbbbbb, 0xcccccccc});
  out = b.run(vsxei(false, 16, 8, 4), 0x4300);
  check_eq(out.accesses.size(), 12, "every duplicate element is stored");
  check_element(out, 8, 0x4304, 2, "element 2 comes last");
  check_eq(b.mem.read(0x4307), 0xcc, "memory keeps the highest element");

  // Read an index of 2 at e32, overlapping element 0
  b.set_vtype(32, 0, 2);
  b.set_elems(4, 8, {0, 2});
  out = b.run(vlxei(false, 8, 8, 4), 0x4000);
  check(out.rsp.kind == RSP_DONE && b.model.vstart() == 0, "index 2 at e32 does not trap");
  check_eq(out.accesses.size(), 8, "both elements are read");
  check_element(out, 4, 0x4002, 1, "element 1 at base + 2");
  check_eq(b.elem(8, 32, 0), 0x03020100, "element 0");
  check_eq(b.elem(8, 32, 1), 0x05040302, "misaligned element 1");

  // Apply the overlap rules of RVV 1.0 section 5.2 between data and index
  for (unsigned reg = 0; reg < 32; ++reg) b.fill_reg(reg, 0);
  b.set_vtype(8, 0, 8);
  expect_legal(b, vlxei(false, 16, 8, 8), "e8 data on the low half of e16 indices");
  expect_reason(b, vlxei(false, 16, 9, 8), "overlap", "e8 data on the high half of e16 indices");
  b.set_vtype(16, 1, 8);
  expect_legal(b, vlxei(false, 8, 10, 11), "e8 indices in the high half of e16 data");
  expect_reason(b, vlxei(false, 8, 10, 10), "overlap", "e8 indices in the low half of e16 data");
  b.set_vtype(32, 0, 4);
  expect_reason(b, vlxei(false, 8, 8, 8), "overlap", "e8 indices at EMUL 1/4 under e32 data");
  expect_legal(b, vlxei(false, 32, 8, 8), "data and indices of one EEW");
  expect_reason(b, vlxei(false, 32, 0, 8, 0), "v0 destination", "masked vluxei32 to v0");
  expect_reason(b, vsxei(false, 32, 0, 8, 0), "register read at two EEWs", "masked vsuxei32 from v0");
}

void test_segment() {
  section("segment load and store");
  PlainBench b;

  // Split three halfword fields into three registers
  b.set_vtype(16, 0, 2);
  Outcome out = b.run(vlseg(3, 16, 4), 0x4000);
  check(out.rsp.kind == RSP_DONE, "vlseg3e16 done");
  check_eq(out.accesses.size(), 12, "two segments of six bytes");
  check_element(out, 11, 0x400b, 1, "bytes in address order, segment 1 last");
  check_eq(b.elem(4, 16, 0), 0x0100, "field 0 segment 0");
  check_eq(b.elem(5, 16, 0), 0x0302, "field 1 segment 0");
  check_eq(b.elem(6, 16, 0), 0x0504, "field 2 segment 0");
  check_eq(b.elem(4, 16, 1), 0x0706, "field 0 segment 1");
  check_eq(b.elem(6, 16, 1), 0x0b0a, "field 2 segment 1");
  check(out.writes.size() == 3 && out.writes[0].eg == 8 && out.writes[1].eg == 10 &&
            out.writes[2].eg == 12 && out.writes[2].be == 0x000f,
        "one EG per field");

  // Interleave two byte fields with a stride of five
  b.set_vtype(8, 0, 3);
  b.set_elems(20, 8, {0x10, 0x11, 0x12});
  b.set_elems(21, 8, {0x20, 0x21, 0x22});
  uint8_t between = b.mem.read(0x4402);
  out = b.run(vsse(8, 20, kStrideReg, 1, 1), 0x4400, 5);
  check_eq(out.accesses.size(), 6, "vssseg2e8 writes six bytes");
  check_eq(b.mem.read(0x4401), 0x20, "field 1 of segment 0");
  check_eq(b.mem.read(0x4405), 0x11, "field 0 of segment 1 at base + 5");
  check_eq(b.mem.read(0x440b), 0x22, "field 1 of segment 2");
  check_eq(b.mem.read(0x4402), between, "byte between segments untouched");

  // Gather two-field segments through byte indices
  b.set_vtype(16, 0, 2);
  b.set_elems(4, 8, {0x10, 0x00});
  out = b.run(vlxei(false, 8, 10, 4, 1, 1), 0x4000);
  check_eq(out.accesses.size(), 8, "vluxseg2ei8 reads two segments");
  check_eq(b.elem(10, 16, 0), 0x1110, "field 0 of segment 0 at index 16");
  check_eq(b.elem(11, 16, 0), 0x1312, "field 1 follows field 0");
  check_eq(b.elem(10, 16, 1), 0x0100, "field 0 of segment 1 at index 0");
  check_eq(b.elem(11, 16, 1), 0x0302, "field 1 of segment 1");

  // Segment interleave at LMUL 2 and 8 fields at a fraction
  b.set_vtype(8, 1, 40);
  out = b.run(vlseg(4, 8, 8), 0x4000);
  check(out.rsp.kind == RSP_DONE && out.accesses.size() == 160, "vlseg4e8 at m2 reads 160 bytes");
  check_eq(b.elem(14, 8, 33), (33 * 4 + 3) & 0xff, "field 3 segment 33 sits in v15");
  check_eq(out.writes.size(), 12, "three EGs per field at vl 40");
  b.set_vtype(8, -1, 16);
  out = b.run(vlseg(8, 8, 24), 0x4000);
  check(out.rsp.kind == RSP_DONE && out.writes.size() == 8, "vlseg8e8 at mf2 writes one EG per field");
  check_eq(b.elem(31, 8, 15), 127, "field 7 segment 15");

  // Reject groups that do not fit
  b.set_vtype(8, 1, 8);
  expect_reason(b, vlseg(5, 8, 8), "EMUL out of range", "vlseg5e8 at m2");
  expect_reason(b, vlseg(4, 8, 3), "alignment", "vlseg4e8 v3 at m2");
  b.set_vtype(8, 0, 8);
  expect_reason(b, vlseg(4, 8, 30), "register range", "vlseg4e8 v30 past v31");
  expect_reason(b, vlxei(false, 8, 4, 5, 1, 1), "overlap", "vluxseg2ei8 v4 over index v5");
  expect_reason(b, vlseg(2, 8, 0, 0), "v0 destination", "masked vlseg2e8 to v0");
  expect_reason(b, vmem(true, 1, 0, 0, 1, 0x10, 10, 0, 8), "reserved", "store with sumop 10000");
}

void test_segment_faults() {
  section("segment faults and restart");
  MemoryBench b;

  // Fault on field 1 of segment 2, at the next page
  b.set_vtype(32, 0, 6);
  b.fill_reg(8, 0xee);
  b.fill_reg(9, 0xee);
  Outcome out = b.run(vlseg(2, 32, 8), 0x10001fec);
  check(out.rsp.kind == RSP_TRAP && out.rsp.cause == 13 && out.rsp.tval == 0x10002000 &&
            out.rsp.vstart == 2,
        "field 1 of segment 2 faults with vstart 2");
  check_eq(out.accesses.size(), 16, "segments 0 and 1 are performed");
  check(out.accesses.size() == 16 && out.accesses[15].pa == 0x90005ffb,
        "no byte of the faulting segment is read");
  check_eq(b.elem(8, 32, 2), 0xeeeeeeee, "field 0 of the faulting segment not written");
  check(out.writes.size() == 4 && out.writes[0].eg == 16 && out.writes[0].be == 0x00ff &&
            out.writes[1].eg == 17 && out.writes[1].be == 0 && out.writes[2].eg == 18 &&
            out.writes[2].be == 0x00ff && out.writes[3].be == 0,
        "each field writes its body, enabled below the fault");
  check_eq(b.model.vstart(), 2, "vstart holds the segment index");

  // Resume from vstart once the page is mapped
  b.model.kill();
  b.pt.map(0x10002000, 0x90007000, PAGE_4K, true, true, false, false, true, true);
  out = b.run(vlseg(2, 32, 8), 0x10001fec);
  check(out.rsp.kind == RSP_DONE && b.model.vstart() == 0, "restart completes");
  check_eq(out.accesses.size(), 32, "restart reads segments 2 to 5");
  check_element(out, 0, 0x90005ffc, 2, "restart begins with field 0 of segment 2");
  check_element(out, 4, 0x90007000, 2, "field 1 of segment 2 on the new page");
  check(out.writes.size() == 4 && out.writes[0].be == 0xff00 && out.writes[1].be == 0x00ff,
        "restart enables elements 2 to 5");

  // Trim a fault-only-first segment load, or trap at segment 0
  MemoryBench ff;
  ff.set_vtype(32, 0, 6);
  out = ff.run(vlsegff(2, 32, 8), 0x10001fec);
  check(out.rsp.kind == RSP_DONE && ff.model.vl() == 2, "vlseg2e32ff trims vl to segment 2");
  check_eq(out.accesses.size(), 16, "trimmed segments 0 and 1 only");
  ff.set_vtype(32, 0, 6);
  out = ff.run(vlsegff(2, 32, 8), 0x10001ffc);
  check(out.rsp.kind == RSP_TRAP && out.rsp.cause == 13 && out.rsp.vstart == 0 &&
            out.rsp.tval == 0x10002000,
        "a fault in segment 0 traps");
  check(out.accesses.empty(), "field 0 of segment 0 is not read");
  ff.model.kill();

  // A store stops before the segment whose later field faults
  ff.set_vtype(32, 0, 4);
  uint8_t kept = ff.mem.read(0x90005ffc);
  out = ff.run(vsseg(2, 32, 8), 0x10001ff4);
  check(out.rsp.kind == RSP_TRAP && out.rsp.cause == 15 && out.rsp.vstart == 1,
        "vsseg2e32 faults at segment 1");
  check_eq(out.accesses.size(), 8, "segment 0 is stored");
  check_eq(ff.mem.read(0x90005ffc), kept, "field 0 of segment 1 not stored");
  ff.model.kill();

  // Fault at element 37 of a strided load and at an index
  ff.set_vtype(8, 3, 64);
  out = ff.run(vlse(8, 16, kStrideReg), 0x10001fdb, 1);
  check(out.rsp.kind == RSP_TRAP && out.rsp.vstart == 37 && out.rsp.tval == 0x10002000,
        "unit step stride faults at element 37");
  ff.model.kill();
  ff.set_vtype(8, 0, 4);
  ff.set_elems(4, 8, {0, 0x30, 0x20, 0x10});
  out = ff.run(vlxei(true, 8, 12, 4), 0x10001fe0);
  check(out.rsp.kind == RSP_TRAP && out.rsp.vstart == 1 && out.rsp.tval == 0x10002010,
        "index 0x30 faults at element 1");
  check_eq(out.accesses.size(), 1, "only element 0 is read");
  ff.model.kill();
}

// Address of segment i by the formulas of RVV 1.0 section 7, with the index
// register group's bytes as they were before the access
uint64_t segment_address(unsigned mop, bool indexed, uint64_t base, int64_t stride, const uint8_t* index_group,
                         unsigned index_bytes, uint64_t segment_bytes, uint64_t i) {
  if (mop == 2) return base + uint64_t(int64_t(i) * stride);
  if (!indexed) return base + i * segment_bytes;
  uint64_t offset = 0;
  for (unsigned k = 0; k < index_bytes; ++k) offset |= uint64_t(index_group[i * index_bytes + k]) << (8 * k);
  return base + offset;
}

void test_misaligned() {
  section("misaligned elements");

  // Fault on the second page of a straddling word, then resume
  MemoryBench b;
  b.set_vtype(32, 0, 8);
  b.fill_reg(8, 0xee);
  Outcome out = b.run(vle(32, 8), 0x10001ff2);
  check(out.rsp.kind == RSP_TRAP && out.rsp.cause == 13 && out.rsp.vstart == 3,
        "vle32 faults at straddling element 3");
  check_eq(out.rsp.tval, 0x10002000, "second-page fault reports the page's first byte");
  check_eq(out.accesses.size(), 12, "elements 0 to 2 are read");
  check_eq(b.elem(8, 32, 3), 0xeeeeeeee, "straddling element not written");
  b.model.kill();
  b.pt.map(0x10002000, 0x90007000, PAGE_4K, true, true, false, false, true, true);
  b.mem.write(0x90007000, 0x77);
  b.mem.write(0x90007001, 0x78);
  out = b.run(vle(32, 8), 0x10001ff2);
  check(out.rsp.kind == RSP_DONE && b.model.vstart() == 0, "resumed vle32 done");
  check_eq(out.accesses.size(), 20, "resume reads elements 3 to 7");
  check_bytes(out, 1, 0x90005fff, false, b.mem.read(0x90005fff), "last byte of the first page");
  check_bytes(out, 2, 0x90007000, false, 0x77, "first byte of the second page");
  uint64_t low = b.mem.read(0x90005ffe) | uint64_t(b.mem.read(0x90005fff)) << 8;
  check_eq(b.elem(8, 32, 3), 0x78770000 | low, "straddling element joins both pages");

  // Fault on the first page of a straddling word, after one that straddles two good pages
  MemoryBench first;
  first.pt.map(0x10003000, 0x90009000, PAGE_4K, true, true, false, false, true, true);
  first.set_vtype(32, 0, 2);
  out = first.run(vlse(32, 8, kStrideReg), 0x10000ffe, 0x2000);
  check(out.rsp.kind == RSP_TRAP && out.rsp.cause == 13 && out.rsp.vstart == 1,
        "vlse32 faults at element 1");
  check_eq(out.rsp.tval, 0x10002ffe, "first-page fault reports the element address");
  check_eq(out.accesses.size(), 4, "element 0 is read across the page boundary");
  check_bytes(out, 1, 0x80000fff, false, 0x5f, "element 0 byte 1 on page 0");
  check_bytes(out, 2, 0x90005000, false, 0xa0, "element 0 byte 2 on page 1");
  check_eq(first.elem(8, 32, 0), 0xa1a05f5e, "element 0 value");
  first.model.kill();

  // Stop a store at a read-only second page with nothing of the element stored
  MemoryBench store;
  store.pt.map(0x10002000, 0x90007000, PAGE_4K, true, false, false, false, true, true);
  store.set_vtype(32, 0, 4);
  store.fill_reg(8, 0x5a);
  uint8_t kept = store.mem.read(0x90005ffe);
  out = store.run(vse(32, 8), 0x10001ff6);
  check(out.rsp.kind == RSP_TRAP && out.rsp.cause == 15 && out.rsp.vstart == 2 &&
            out.rsp.tval == 0x10002000,
        "vse32 faults on the second page of element 2");
  check_eq(out.accesses.size(), 8, "elements 0 and 1 are stored");
  check_eq(store.mem.read(0x90005ffd), 0x5a, "element 1 reaches memory");
  check_eq(store.mem.read(0x90005ffe), kept, "first-page bytes of element 2 not stored");
  store.model.kill();

  // Trim fault-only-first at straddling element 37, trap at element 0
  MemoryBench ff;
  ff.set_vtype(16, 2, 64);
  for (unsigned r = 8; r < 12; ++r) ff.fill_reg(r, 0xee);
  out = ff.run(vleff(16, 8), 0x10001fb5);
  check(out.rsp.kind == RSP_DONE && ff.model.vl() == 37, "vle16ff trims vl at straddling element 37");
  check_eq(out.accesses.size(), 74, "elements 0 to 36 are read");
  uint64_t half = ff.mem.read(0x90005ffd) | uint64_t(ff.mem.read(0x90005ffe)) << 8;
  check_eq(ff.elem(8, 16, 36), half, "element 36 value");
  check_eq(ff.elem(8, 16, 37), 0xeeee, "element 37 not written");
  ff.set_vtype(16, 2, 8);
  out = ff.run(vleff(16, 8), 0x10001fff);
  check(out.rsp.kind == RSP_TRAP && out.rsp.cause == 13 && out.rsp.vstart == 0 &&
            out.rsp.tval == 0x10002000,
        "vle16ff traps at straddling element 0");
  check(out.accesses.empty() && ff.model.vl() == 8, "element 0 trap reads nothing and keeps vl");
  ff.model.kill();

  // Fault an eight-field segment at an odd address across a page, then resume
  MemoryBench seg;
  seg.set_vtype(32, 0, 4);
  for (unsigned r = 8; r < 16; ++r) seg.fill_reg(r, 0xee);
  out = seg.run(vlseg(8, 32, 8), 0x10001fc3);
  check(out.rsp.kind == RSP_TRAP && out.rsp.cause == 13 && out.rsp.vstart == 1 &&
            out.rsp.tval == 0x10002000,
        "vlseg8e32 faults at segment 1 on its second page");
  check_eq(out.accesses.size(), 32, "segment 0 is read");
  uint64_t field7 = 0;
  for (unsigned k = 0; k < 4; ++k) field7 |= uint64_t(seg.mem.read(0x90005fdf + k)) << (8 * k);
  check_eq(seg.elem(15, 32, 0), field7, "field 7 of segment 0");
  check_eq(seg.elem(8, 32, 1), 0xeeeeeeee, "field 0 of segment 1 not written");
  seg.model.kill();
  seg.pt.map(0x10002000, 0x90007000, PAGE_4K, true, true, false, false, true, true);
  for (unsigned k = 0; k < 4; ++k) seg.mem.write(0x90007000 + k, uint8_t(0x70 + k));
  out = seg.run(vlseg(8, 32, 8), 0x10001fc3);
  check(out.rsp.kind == RSP_DONE && seg.model.vstart() == 0, "resumed vlseg8e32 done");
  check_eq(out.accesses.size(), 96, "resume reads segments 1 to 3");
  check_bytes(out, 28, 0x90005fff, false, seg.mem.read(0x90005fff), "field 7 starts on the first page");
  check_bytes(out, 29, 0x90007000, false, 0x70, "field 7 ends on the second page");
  check_eq(seg.elem(15, 32, 1), 0x72717000 | seg.mem.read(0x90005fff), "field 7 of segment 1");
  check_bytes(out, 32, 0x90007003, false, 0x73, "segment 2 follows on the second page");

  // Check a straddle of 2^40 without translation
  Bench plain;
  plain.set_vtype(64, 0, 2);
  out = plain.run(vle(64, 8), 0xfffffffffbull);
  check(out.rsp.kind == RSP_TRAP && out.rsp.cause == 5 && out.rsp.vstart == 0 &&
            out.rsp.tval == 0x10000000000ull && out.accesses.empty(),
        "untranslated element across 2^40 faults on its upper part");
  plain.model.kill();
  out = plain.run(vse(64, 8), 0xfffffffffbull);
  check(out.rsp.kind == RSP_TRAP && out.rsp.cause == 7 && out.rsp.tval == 0x10000000000ull,
        "untranslated store across 2^40");
  plain.model.kill();

  // Cross a 4 KB boundary inside a 2 MB page
  MemoryBench large;
  large.pt.map(0x40200000, 0x100400000ull, PAGE_2M, true, true, false, false, true, true);
  large.set_vtype(32, 0, 2);
  out = large.run(vle(32, 8), 0x40200ffe);
  check(out.rsp.kind == RSP_DONE && out.accesses.size() == 8, "2 MB page straddle done");
  check_bytes(out, 2, 0x100401000ull, false, large.mem.read(0x100401000ull), "contiguous in the large page");

  // Read every byte of misaligned whole-register and indexed elements
  PlainBench p;
  out = p.run(vlre(1, 64, 8), 0x4003);
  check(out.rsp.kind == RSP_DONE && out.accesses.size() == 32, "vl1re64 at an odd base");
  check_eq(p.elem(8, 64, 3), 0x2221201f1e1d1c1bull, "vl1re64 element 3");
  p.set_vtype(64, 0, 2);
  p.set_elems(4, 8, {0x3d, 0x07});
  out = p.run(vlxei(true, 8, 8, 4), 0x4000);
  check(out.rsp.kind == RSP_DONE && out.accesses.size() == 16, "vloxei8 at e64 with odd indices");
  check_element(out, 2, 0x403f, 0, "element 0 in line 0x4000");
  check_element(out, 3, 0x4040, 0, "element 0 in line 0x4040");
  check_eq(p.elem(8, 64, 1), 0x0e0d0c0b0a090807ull, "vloxei8 element 1");
}

// Random misaligned accesses over translated pages with holes, against an
// independent walk of the page and tval rules
void test_misaligned_sweep() {
  section("misaligned sweep over pages");
  constexpr uint64_t kFirstPage = 0x20, kPages = 16;
  std::mt19937_64 rng(5);
  Bench b;
  b.ctx.xlate = true;
  b.ctx.priv = 1;
  bool hole[kPages] = {};
  auto ppn_of = [](uint64_t vpn) { return 0x80040 - vpn; };
  auto mapped = [&](uint64_t vpn) {
    return vpn >= kFirstPage && vpn < kFirstPage + kPages && !hole[vpn - kFirstPage];
  };
  unsigned done = 0, traps = 0, trims = 0, straddles = 0, second_page = 0, illegal = 0;
  unsigned bad_outcome = 0, bad_tval = 0, bad_bytes = 0, bad_values = 0;

  for (unsigned n = 0; n < 10000; ++n) {
    // Remap the pages and refill the registers now and then
    if (n % 64 == 0) {
      b.pt.clear();
      for (uint64_t page = 0; page < kPages; ++page) {
        hole[page] = rng() % 5 == 0;
        if (!hole[page])
          b.pt.map((kFirstPage + page) << 12, ppn_of(kFirstPage + page) << 12, PAGE_4K, true, true, false, false,
                   true, true);
      }
      for (unsigned r = 0; r < 32; ++r) {
        uint8_t data[32];
        for (uint8_t& byte : data) byte = uint8_t(rng());
        b.model.set_vreg(r, data);
      }
    }
    unsigned sew = 16u << (rng() % 3);
    int lmul = int(rng() % 4) - 1;
    b.run(vsetvli(1, 2, vtype_code(sew, lmul)), rng() % 80);
    b.set_vstart(rng() % 4 == 0 ? rng() % 16 : 0);

    // Draw the access
    unsigned mop = rng() % 4;
    bool store = rng() % 2;
    bool fault_first = mop == 0 && !store && rng() % 2 == 0;
    unsigned nf = rng() % 3 == 0 ? unsigned(rng() % 8) : 0;
    unsigned vm = rng() % 3 != 0;
    unsigned width = width_code(16u << (rng() % 3));
    unsigned reg = 8 * (1 + rng() % 3), vs2 = 4 * (rng() % 2);
    unsigned mode = mop == 2 ? kStrideReg : mop == 0 ? (fault_first ? 0x10 : 0x00) : vs2;
    uint32_t insn = vmem(store, nf, 0, mop, vm, mode, 10, width, reg);
    uint64_t page_start = (kFirstPage + rng() % kPages) << 12;
    uint64_t base = rng() % 2 ? page_start + rng() % 4096 : page_start + 4096 - 1 - rng() % 160;
    int64_t stride = int64_t(rng() % 1024) - 512;
    bool indexed = mop == 1 || mop == 3;
    unsigned index_bytes = width == 0 ? 1 : 1u << (width - 4);
    if (indexed) {
      for (unsigned r = vs2; r < vs2 + 4; ++r) {
        uint8_t data[32] = {};
        for (unsigned i = 0; i < 32 / index_bytes; ++i) {
          uint64_t offset = rng() % 0x1800;
          for (unsigned k = 0; k < index_bytes; ++k) data[i * index_bytes + k] = uint8_t(offset >> (8 * k));
        }
        b.model.set_vreg(r, data);
      }
    }

    uint64_t vstart = b.model.vstart(), vl = b.model.vl();
    unsigned data_bytes = indexed ? sew / 8 : index_bytes;
    unsigned fields = nf + 1;
    uint64_t segment_bytes = uint64_t(fields) * data_bytes;
    uint8_t before[32 * 32];
    for (unsigned r = 0; r < 32; ++r) std::memcpy(before + 32 * r, b.model.vreg(r), 32);
    Outcome out = b.run(insn, base, uint64_t(stride));
    if (out.rsp.kind == RSP_TRAP && out.rsp.cause == 2) {
      ++illegal;
      b.model.kill();
      continue;
    }

    // Walk the active segments page by page
    int emul = indexed ? lmul : lmul + int(__builtin_ctz(data_bytes * 8)) - int(__builtin_ctz(sew));
    unsigned field_regs = emul > 0 ? 1u << emul : 1;
    struct Byte {
      uint64_t pa;
      unsigned field;
      unsigned reg_byte;
    };
    std::vector<Byte> want;
    bool fault = false;
    uint64_t fault_index = 0, fault_va = 0;
    for (uint64_t i = vstart; i < vl && !fault; ++i) {
      if (!vm && !((before[i / 8] >> (i % 8)) & 1)) continue;
      uint64_t segment = segment_address(mop, indexed, base, stride, before + vs2 * 32, index_bytes, segment_bytes, i);
      uint64_t last = segment + segment_bytes - 1;
      if (last >> 12 != segment >> 12) ++straddles;
      if (!mapped(segment >> 12)) {
        fault_va = segment;
      } else if (!mapped(last >> 12)) {
        fault_va = last & ~0xfffull;
        ++second_page;
      } else {
        for (uint64_t offset = 0; offset < segment_bytes; ++offset) {
          uint64_t va = segment + offset;
          unsigned field = unsigned(offset / data_bytes);
          unsigned reg_byte = unsigned((reg + field * field_regs) * 32 + i * data_bytes + offset % data_bytes);
          want.push_back({ppn_of(va >> 12) << 12 | (va & 0xfff), field, reg_byte});
        }
        continue;
      }
      fault = true;
      fault_index = i;
    }

    // Compare the outcome, tval and bytes
    bool trimmed = fault && fault_first && fault_index > 0;
    bool trapped = fault && !trimmed;
    traps += trapped;
    trims += trimmed;
    done += !fault;
    if (trapped) {
      bool same = out.rsp.kind == RSP_TRAP && out.rsp.cause == (store ? 15 : 13) &&
                  out.rsp.vstart == fault_index && b.model.vstart() == fault_index;
      bad_outcome += !same;
      bad_tval += same && out.rsp.tval != fault_va;
      b.model.kill();
    } else {
      bool same = out.rsp.kind == RSP_DONE && b.model.vstart() == 0 &&
                  b.model.vl() == (trimmed ? fault_index : vl);
      bad_outcome += !same;
    }
    if (vstart >= vl) want.clear();
    if (out.accesses.size() != want.size()) {
      ++bad_bytes;
      continue;
    }
    for (size_t k = 0; k < want.size(); ++k) {
      const MemAccess& access = out.accesses[k];
      if (access.pa != want[k].pa || access.write != store || access.field != want[k].field) ++bad_bytes;
      uint8_t source = store ? before[want[k].reg_byte] : b.mem.read(access.pa);
      uint8_t result = store ? access.value : b.model.vreg(0)[want[k].reg_byte];
      if (access.value != source || result != source) ++bad_values;
    }
  }

  std::printf("  %u done, %u traps, %u trims, %u illegal, %u segments straddle a page, %u fault on its second page\n",
              done, traps, trims, illegal, straddles, second_page);
  check(done > 1000 && traps > 300 && trims > 15 && straddles > 200 && second_page > 20,
        "sweep reaches every outcome");
  check_eq(bad_outcome, 0, "traps, trims and completions match the page walk");
  check_eq(bad_tval, 0, "tval is the lowest faulting byte of the segment in its page");
  check_eq(bad_bytes, 0, "every active byte is accessed once at its translated address");
  check_eq(bad_values, 0, "loads return memory and stores send their register bytes");
}

// Random strided, indexed and segment accesses against their address formulas
void test_access_sweep() {
  section("strided, indexed and segment sweep");
  std::mt19937_64 rng(2);
  Bench b;
  unsigned counts[4] = {};
  unsigned bad_illegal = 0, bad_causes = 0, bad_vstart = 0, bad_count = 0, bad_address = 0;
  unsigned bad_order = 0, stale_egs = 0, bad_bodies = 0, bad_enables = 0;

  for (unsigned n = 0; n < 20000; ++n) {
    if (n % 64 == 0) {
      for (unsigned r = 0; r < 32; ++r) {
        uint8_t data[32];
        for (uint8_t& byte : data) byte = uint8_t(rng());
        b.model.set_vreg(r, data);
      }
    }
    if (rng() % 3 == 0) {
      unsigned sew = 8u << (rng() % 4);
      int lmul = int(rng() % 7) - 3;
      b.run(vsetvli(1, 2, vtype_code(sew, lmul)), rng() % 300);
    }
    if (rng() % 4 == 0) b.set_vstart(rng() % 40);

    // Draw one access of a new kind
    unsigned mop = 1 + rng() % 3;
    bool segment_only = rng() % 4 == 0;
    if (segment_only) mop = 0;
    bool store = rng() % 2;
    bool fault_first = segment_only && !store && rng() % 3 == 0;
    unsigned nf = rng() % 2 ? unsigned(rng() % 8) : 0;
    if (segment_only && nf == 0) nf = 1;
    unsigned vm = rng() % 3 != 0;
    unsigned width = width_code(8u << (rng() % 4));
    unsigned reg = rng() % 32, vs2 = rng() % 32;
    unsigned mode = mop == 2 ? kStrideReg : mop == 0 ? (fault_first ? 0x10 : 0x00) : vs2;
    uint32_t insn = vmem(store, nf, 0, mop, vm, mode, 10, width, reg);

    // Fold the index registers onto small offsets now and then so that accesses complete
    uint64_t base = 0x20000 + (rng() % 0x1000) * 8;
    int64_t stride = int64_t(rng() % 64) * 8 - 256;
    if (rng() % 2) {
      for (unsigned r = 0; r < 32; ++r) {
        uint8_t data[32];
        std::memcpy(data, b.model.vreg(r), 32);
        for (unsigned k = 0; k < 32; ++k) data[k] &= (k % 2 == 0) ? 0xf8 : 0x00;
        b.model.set_vreg(r, data);
      }
    }

    uint64_t vstart = b.model.vstart(), vl = b.model.vl();
    unsigned sew = 8u << ((b.model.vtype() >> 3) & 7);
    bool indexed = mop == 1 || mop == 3;
    unsigned data_bytes = indexed ? sew / 8 : (width == 0 ? 1 : 1u << (width - 4));
    unsigned index_bytes = width == 0 ? 1 : 1u << (width - 4);
    unsigned fields = nf + 1;
    uint8_t before[32 * 32];
    for (unsigned r = 0; r < 32; ++r) std::memcpy(before + 32 * r, b.model.vreg(r), 32);
    Outcome out = b.run(insn, base, uint64_t(stride));
    ++counts[out.rsp.kind == RSP_TRAP ? (out.rsp.cause == 2 ? 2 : 3) : store];

    if (out.rsp.kind == RSP_TRAP) {
      b.model.kill();
      if (out.rsp.cause == 2) {
        if (!out.writes.empty() || !out.accesses.empty() || b.model.vl() != vl || b.model.vstart() != vstart)
          ++bad_illegal;
        continue;
      }
      bool listed = out.rsp.cause == 5 || out.rsp.cause == 7;
      if (!listed || out.rsp.vstart < vstart || out.rsp.vstart >= vl || b.model.vstart() != out.rsp.vstart)
        ++bad_causes;
    } else if (b.model.vstart() != 0) {
      ++bad_vstart;
    }
    uint64_t end = out.rsp.kind == RSP_TRAP ? out.rsp.vstart : b.model.vl();

    // Recompute every address from the formulas of RVV 1.0 section 7
    std::vector<uint64_t> want;
    for (uint64_t i = vstart; i < end && i < vl; ++i) {
      if (!vm && !((before[i / 8] >> (i % 8)) & 1)) continue;
      uint64_t segment =
          segment_address(mop, indexed, base, stride, before + vs2 * 32, index_bytes, uint64_t(fields) * data_bytes, i);
      for (unsigned f = 0; f < fields; ++f)
        for (unsigned k = 0; k < data_bytes; ++k) want.push_back(segment + f * data_bytes + k);
    }
    if (out.rsp.kind != RSP_DONE && out.rsp.kind != RSP_TRAP) continue;
    if (vstart < vl && out.accesses.size() != want.size()) ++bad_count;
    for (size_t k = 0; k < out.accesses.size() && k < want.size(); ++k) {
      if (out.accesses[k].pa != want[k] || out.accesses[k].write != store) ++bad_address;
      if (k && out.accesses[k].element < out.accesses[k - 1].element) ++bad_order;
    }

    // Check each field's body and that loads enable exactly the bytes read
    unsigned enabled = 0;
    for (const EgWrite& write : out.writes) {
      const uint8_t* now = b.model.vreg(write.eg / 2) + 16 * (write.eg % 2);
      if (std::memcmp(now, write.data, 16) != 0) ++stale_egs;
      enabled += __builtin_popcount(write.be);
    }
    if (!store && vstart < vl && enabled != out.accesses.size()) ++bad_enables;
    if (store && !out.writes.empty()) ++bad_bodies;
    if (!store && vstart < vl) {
      uint64_t first_byte = vstart * data_bytes, last_byte = vl * data_bytes - 1;
      size_t body = size_t(last_byte / 16 - first_byte / 16 + 1) * fields;
      if (out.writes.size() != body) ++bad_bodies;
    }
  }

  std::printf("  %u loads and %u stores done, %u illegal, %u faults\n", counts[0], counts[1], counts[2],
              counts[3]);
  check(counts[0] > 500 && counts[1] > 500 && counts[2] > 500 && counts[3] > 100,
        "sweep reaches every outcome");
  check_eq(bad_illegal, 0, "illegal outcomes change nothing");
  check_eq(bad_causes, 0, "traps use a listed cause and a vstart in the body");
  check_eq(bad_vstart, 0, "completed accesses leave vstart 0");
  check_eq(bad_count, 0, "every active element of every field is accessed once");
  check_eq(bad_address, 0, "addresses follow the strided, indexed and segment formulas");
  check_eq(bad_order, 0, "accesses come in element order");
  check_eq(stale_egs, 0, "EG data is the register after the write");
  check_eq(bad_enables, 0, "loads enable exactly the bytes they read");
  check_eq(bad_bodies, 0, "loads write every field's body once and stores write none");
}

void test_random_sweep() {
  section("random sweep");
  const unsigned int_ops[] = {kAdd, kSub, kRsub, kMinu, kMin, kMaxu, kMax, kAnd, kOr,
                              kXor, kAdc, kMadc, kSbc, kMsbc, kMerge, kSeq, kSne, kSltu,
                              kSlt, kSleu, kSle, kSgtu, kSgt, kSll, kSrl, kSra};
  const unsigned forms[] = {kOpi, kOpiImm, kOpiX};
  const unsigned unit_modes[] = {0x00, 0x00, 0x10, 0x08, 0x0b};
  const unsigned widths[] = {0, 5, 6, 7};

  std::mt19937_64 rng(1);
  Bench b;
  unsigned counts[8] = {};
  unsigned unordered_egs = 0, stale_egs = 0, bad_vstart = 0, bad_causes = 0;
  unsigned bad_be = 0, bad_access_count = 0, bad_order = 0, bad_illegal = 0;
  unsigned misaligned_done = 0;

  for (unsigned n = 0; n < 40000; ++n) {
    // Refresh registers and configuration now and then
    if (n % 64 == 0) {
      for (unsigned r = 0; r < 32; ++r) {
        uint8_t data[32];
        for (uint8_t& byte : data) byte = uint8_t(rng());
        b.model.set_vreg(r, data);
      }
    }
    if (rng() % 4 == 0) {
      unsigned sew = 8u << (rng() % 4);
      int lmul = int(rng() % 7) - 3;
      b.run(vsetvli(1, 2, vtype_code(sew, lmul)), rng() % 300);
    }
    if (rng() % 4 == 0) b.set_vstart(rng() % 40);

    // Draw one instruction
    unsigned kind = rng() % 4;
    unsigned vm = rng() % 3 != 0;
    unsigned vd = rng() % 32, vs1 = rng() % 32, vs2 = rng() % 32;
    uint32_t insn;
    bool mask_dest = false;
    if (kind == 0) {
      unsigned funct6 = int_ops[rng() % (sizeof(int_ops) / sizeof(int_ops[0]))];
      insn = opv(funct6, vm, vs2, vs1, forms[rng() % 3], vd);
      mask_dest = funct6 == kMadc || funct6 == kMsbc || (funct6 >= kSeq && funct6 <= kSgt);
      if (funct6 == kAdc || funct6 == kSbc || funct6 == kMerge || funct6 == kMadc || funct6 == kMsbc) vm = 1;
    } else if (kind == 1) {
      insn = opv(0x12, vm, vs2, 2 + rng() % 6, kOpm, vd);
    } else {
      unsigned mode = unit_modes[rng() % 5];
      unsigned nf = mode == 0x08 ? (1u << (rng() % 4)) - 1 : 0;
      unsigned width = mode == 0x0b || (kind == 3 && mode == 0x08) ? 0 : widths[rng() % 4];
      if (kind == 3 && mode == 0x10) mode = 0x00;
      if (mode == 0x08 || mode == 0x0b) vm = 1;
      insn = vmem(kind == 3, nf, 0, 0, vm, mode, 10, width, vd);
    }

    uint64_t vstart = b.model.vstart(), vl = b.model.vl();
    unsigned sew = 8u << ((b.model.vtype() >> 3) & 7);
    uint64_t address = (rng() % 0x10000) & ~uint64_t(rng() % 8 ? 7 : 0);
    uint64_t scalar = rng();
    Outcome out = b.run(insn, kind >= 2 ? address : scalar);
    ++counts[out.rsp.kind == RSP_TRAP ? (out.rsp.cause == 2 ? 4 : 5) : kind];

    if (out.rsp.kind == RSP_TRAP) {
      b.model.kill();
      if (out.rsp.cause == 2) {
        if (!out.writes.empty() || !out.accesses.empty() || b.model.vl() != vl ||
            b.model.vstart() != vstart)
          ++bad_illegal;
        continue;
      }
      bool known_cause = out.rsp.cause == 5 || out.rsp.cause == 7;
      if (!known_cause || out.rsp.vstart < vstart || b.model.vstart() != out.rsp.vstart)
        ++bad_causes;
    } else if (b.model.vstart() != 0) {
      ++bad_vstart;
    }

    // Count misaligned accesses that completed
    unsigned width_bits = (insn >> 12) & 7;
    unsigned element_size = width_bits == 0 ? 1 : 1u << (width_bits - 4);
    if (kind >= 2 && out.rsp.kind == RSP_DONE && !out.accesses.empty() && address % element_size)
      ++misaligned_done;

    // Check EG order and that each write shows the register afterwards
    for (size_t w = 0; w < out.writes.size(); ++w) {
      const EgWrite& write = out.writes[w];
      if (w && write.eg != out.writes[w - 1].eg + 1) ++unordered_egs;
      const uint8_t* reg = b.model.vreg(write.eg / 2) + 16 * (write.eg % 2);
      if (std::memcmp(reg, write.data, 16) != 0) ++stale_egs;
    }

    // Count enabled bytes of unmasked element results
    if (kind == 0 && vm && !mask_dest && out.rsp.kind == RSP_DONE && vstart < vl) {
      unsigned enabled = 0;
      for (const EgWrite& write : out.writes) enabled += __builtin_popcount(write.be);
      if (enabled != (vl - vstart) * sew / 8) ++bad_be;
    }

    // Count and order the bytes of unmasked unit-stride accesses
    if (kind >= 2 && vm && out.rsp.kind == RSP_DONE && b.model.vl() == vl) {
      unsigned width = (insn >> 12) & 7;
      unsigned mode = (insn >> 20) & 31;
      uint64_t bytes = width == 0 ? 1 : 1u << (width - 4);
      uint64_t evl = mode == 0x08   ? (((insn >> 29) & 7) + 1) * 32 / bytes
                     : mode == 0x0b ? (vl + 7) / 8
                                    : vl;
      uint64_t expected = vstart < evl ? (evl - vstart) * bytes : 0;
      if (out.accesses.size() != expected) ++bad_access_count;
      for (size_t k = 1; k < out.accesses.size(); ++k)
        if (out.accesses[k].pa != out.accesses[k - 1].pa + 1) ++bad_order;
    }
  }

  std::printf("  %u integer, %u extend, %u load, %u store done (%u misaligned), %u illegal, %u faults\n",
              counts[0], counts[1], counts[2], counts[3], misaligned_done, counts[4], counts[5]);
  check(counts[0] > 1000 && counts[2] > 1000 && counts[3] > 1000 && misaligned_done > 100,
        "sweep reaches every class");
  check_eq(counts[5], 0, "untranslated accesses below 2^40 never trap");
  check_eq(bad_illegal, 0, "illegal outcomes change nothing");
  check_eq(bad_causes, 0, "memory traps use a listed cause and a vstart in the body");
  check_eq(bad_vstart, 0, "completed instructions leave vstart 0");
  check_eq(unordered_egs, 0, "EG writes are contiguous and in order");
  check_eq(stale_egs, 0, "EG data is the register after the write");
  check_eq(bad_be, 0, "unmasked results enable every body byte");
  check_eq(bad_access_count, 0, "unmasked accesses touch every body byte once");
  check_eq(bad_order, 0, "unit-stride bytes come in address order");
}


// Fixed point, multiply, divide, widening and narrowing

constexpr unsigned kOpmX = 6, kOpfV = 1, kOpfF = 5;

// Runs one operation on four elements of vs2 (v2), vs1 (v4) and vd (v8)
void element_case(const char* name, unsigned sew, unsigned funct6, unsigned funct3,
                  std::initializer_list<uint64_t> a, std::initializer_list<uint64_t> b,
                  std::initializer_list<uint64_t> c, uint64_t scalar,
                  std::initializer_list<uint64_t> want, unsigned vxrm = 0,
                  int want_saturated = -1, unsigned dest_sew = 0, unsigned source_sew = 0) {
  Bench bench;
  bench.run(csr_insn(kCsrrwi, kVxrm, vxrm, 0));
  bench.set_vtype(sew, 0, want.size());
  bench.set_elems(2, source_sew ? source_sew : sew, a);
  bench.set_elems(4, sew, b);
  bench.set_elems(8, dest_sew ? dest_sew : sew, c, 0x5a);
  bool vector_form = funct3 == kOpi || funct3 == kOpm;
  uint32_t insn = opv(funct6, 1, 2, vector_form ? 4 : unsigned(scalar), funct3, 8);
  Outcome out = bench.run(insn, scalar);
  check(out.rsp.kind == RSP_DONE, std::string(name) + " answers done");
  unsigned i = 0;
  for (uint64_t w : want) {
    check_eq(bench.elem(8, dest_sew ? dest_sew : sew, i), w,
             std::string(name) + " element " + std::to_string(i));
    ++i;
  }
  if (want_saturated >= 0) {
    check_eq(out.rsp.vxsat, unsigned(want_saturated), std::string(name) + " response vxsat");
    check_eq(bench.model.vxsat(), unsigned(want_saturated), std::string(name) + " vxsat CSR");
  }
}

void test_fixed_point() {
  section("fixed point");

  // Tell the four rounding modes apart with 2.5 and 3.5
  const unsigned rounded[4][2] = {{3, 4}, {2, 4}, {2, 3}, {3, 3}};
  const char* modes[4] = {"rnu", "rne", "rdn", "rod"};
  for (unsigned mode = 0; mode < 4; ++mode) {
    std::string name = std::string("vaaddu.vv ") + modes[mode];
    element_case(name.c_str(), 8, 0x08, kOpm, {4, 5, 0xff, 0}, {1, 2, 0xff, 1}, {}, 0,
                 {rounded[mode][0], rounded[mode][1], 0xff, mode == 0 || mode == 3 ? 1u : 0u},
                 mode, 0);
  }
  element_case("vaadd.vv rnu", 8, 0x09, kOpm, {0x80, 0x7f, 0xfd, 3}, {0x80, 0x7f, 0, 0}, {}, 0,
               {0x80, 0x7f, 0xff, 2}, 0);
  element_case("vaadd.vv rdn", 8, 0x09, kOpm, {0x80, 0x7f, 0xfd, 3}, {0x80, 0x7f, 0, 0}, {}, 0,
               {0x80, 0x7f, 0xfe, 1}, 2);
  element_case("vasubu.vv rnu", 8, 0x0a, kOpm, {0, 5, 0xff, 0x10}, {1, 2, 0, 0x10}, {}, 0,
               {0x00, 2, 0x80, 0}, 0);
  element_case("vasubu.vv rdn", 8, 0x0a, kOpm, {0, 5, 0xff, 0x10}, {1, 2, 0, 0x10}, {}, 0,
               {0xff, 1, 0x7f, 0}, 2);
  element_case("vasub.vx rne", 16, 0x0b, kOpmX, {0x8000, 5, 0x7fff, 0}, {}, {}, 0x7fff,
               {0x8000, 0xc003, 0, 0xc000}, 1);
  element_case("vssrl.vi rnu", 8, 0x2a, kOpiImm, {0x0b, 0x0a, 0x09, 0x0e}, {}, {}, 2,
               {3, 3, 2, 4}, 0);
  element_case("vssrl.vi rne", 8, 0x2a, kOpiImm, {0x0b, 0x0a, 0x09, 0x0e}, {}, {}, 2,
               {3, 2, 2, 4}, 1);
  element_case("vssrl.vi rdn", 8, 0x2a, kOpiImm, {0x0b, 0x0a, 0x09, 0x0e}, {}, {}, 2,
               {2, 2, 2, 3}, 2);
  element_case("vssrl.vi rod", 8, 0x2a, kOpiImm, {0x0b, 0x0a, 0x09, 0x0c}, {}, {}, 2,
               {3, 3, 3, 3}, 3);
  element_case("vssra.vv rnu e64", 64, 0x2b, kOpi, {0x8000000000000000ull, 0xffffffffffffffffull,
               6, 0x7fffffffffffffffull}, {63, 1, 2, 0x40}, {}, 0,
               {0xffffffffffffffffull, 0, 2, 0x7fffffffffffffffull}, 0, 0);

  // Saturate at both ends and report vxsat
  element_case("vsadd.vv", 8, 0x21, kOpi, {100, 0x9c, 50, 0x7f}, {100, 0x9c, 20, 0}, {}, 0,
               {0x7f, 0x80, 70, 0x7f}, 0, 1);
  element_case("vsadd.vv no saturation", 8, 0x21, kOpi, {1, 2, 3, 4}, {1, 2, 3, 4}, {}, 0,
               {2, 4, 6, 8}, 0, 0);
  element_case("vsaddu.vi", 8, 0x20, kOpiImm, {200, 0, 0xfe, 1}, {}, {}, 0x1f,
               {0xff, 0xff, 0xff, 0xff}, 0, 1);
  element_case("vsaddu.vx e64", 64, 0x20, kOpiX, {0xfffffffffffffff0ull, 1, 0, 2}, {}, {}, 0x10,
               {0xffffffffffffffffull, 0x11, 0x10, 0x12}, 0, 1);
  element_case("vssubu.vv", 16, 0x22, kOpi, {5, 10, 0xffff, 0}, {10, 5, 1, 0}, {}, 0,
               {0, 5, 0xfffe, 0}, 0, 1);
  element_case("vssub.vx e32", 32, 0x23, kOpiX, {0x80000000, 0x7fffffff, 0, 5}, {}, {}, 1,
               {0x80000000, 0x7ffffffe, 0xffffffff, 4}, 0, 1);
  element_case("vssub.vv e16", 16, 0x23, kOpi, {0x7fff, 0x8000, 0, 5}, {0xffff, 1, 0x8000, 5},
               {}, 0, {0x7fff, 0x8000, 0x7fff, 0}, 0, 1);

  // Take vsmul of the most negative values to the largest value
  element_case("vsmul.vv e8", 8, 0x27, kOpi, {0x80, 0x40, 0x80, 0xc0}, {0x80, 0x40, 0x7f, 0x40},
               {}, 0, {0x7f, 0x20, 0x81, 0xe0}, 0, 1);
  element_case("vsmul.vv e64", 64, 0x27, kOpi, {0x8000000000000000ull, 0x4000000000000000ull, 3, 0},
               {0x8000000000000000ull, 0x8000000000000000ull, 0x4000000000000000ull, 0}, {}, 0,
               {0x7fffffffffffffffull, 0xc000000000000000ull, 2, 0}, 0, 1);
  element_case("vsmul.vv rdn", 16, 0x27, kOpi, {3, 0xfffd, 0x4000, 1}, {0x4000, 0x4000, 0x4000, 1},
               {}, 0, {1, 0xfffe, 0x2000, 0}, 2, 0);
  element_case("vsmul.vv rnu", 16, 0x27, kOpi, {3, 0xfffd, 0x4000, 1}, {0x4000, 0x4000, 0x4000, 1},
               {}, 0, {2, 0xffff, 0x2000, 0}, 0, 0);

  // Narrow with rounding and clipping
  element_case("vnclipu.wi", 8, 0x2e, kOpiImm, {0x1234, 0x00ff, 0x0008, 0x0017}, {}, {}, 4,
               {0xff, 0x10, 0x01, 0x01}, 0, 1, 8, 16);
  element_case("vnclipu.wv rdn", 8, 0x2e, kOpi, {0x00ff, 0x01ff, 0xffff, 0x0100}, {4, 0x11, 8, 0},
               {}, 0, {0x0f, 0xff, 0xff, 0xff}, 2, 1, 8, 16);
  element_case("vnclip.wx", 8, 0x2f, kOpiX, {0xff00, 0x0100, 0xfff8, 0x07f0}, {}, {}, 0,
               {0x80, 0x7f, 0xf8, 0x7f}, 0, 1, 8, 16);
  element_case("vnclip.wi rne", 16, 0x2f, kOpiImm, {0xfffffff8, 0x00000018, 0x7fffffff,
               0x00030000}, {}, {}, 4, {0x0000, 0x0002, 0x7fff, 0x3000}, 1, 1, 16, 32);
  element_case("vnsrl.wx", 8, 0x2c, kOpiX, {0x1234, 0xff80, 0x8001, 0x00ff}, {}, {}, 0x13,
               {0x46, 0xf0, 0x00, 0x1f}, 0, 0, 8, 16);
  element_case("vnsra.wi e32", 32, 0x2d, kOpiImm, {0x8000000000000000ull, 0x123456789ull, 1, 2},
               {}, {}, 31, {0x00000000, 0x2, 0, 0}, 0, 0, 32, 64);

  // Keep vxsat set until it is written
  Bench b;
  b.set_vtype(8, 0, 2);
  b.set_elems(2, 8, {0x7f, 0});
  b.set_elems(4, 8, {1, 0});
  Outcome out = b.run(opv(0x21, 1, 2, 4, kOpi, 8));
  check(out.rsp.vxsat && b.model.vxsat() == 1, "vsadd sets vxsat");
  out = b.run(opv(0x21, 1, 4, 4, kOpi, 9));
  check(!out.rsp.vxsat && b.model.vxsat() == 1, "a later vsadd keeps vxsat and reports none");
  out = b.run(csr_insn(kCsrrs, kVcsr, 0, 1));
  check_eq(out.rsp.scalar, 1, "vcsr shows the sticky vxsat");
  b.run(csr_insn(kCsrrwi, kVxsat, 0, 0));
  check_eq(b.model.vxsat(), 0, "vxsat cleared by a CSR write");

  // Saturate only active elements
  b.set_elems(0, 8, {0x02});
  out = b.run(opv(0x21, 0, 2, 4, kOpi, 8));
  check(!out.rsp.vxsat, "masked-off saturation is not reported");
}

void test_multiply_divide() {
  section("multiply and divide");
  element_case("vmul.vv e8", 8, 0x25, kOpm, {0x10, 0xff, 7, 0x80}, {0x11, 0xff, 6, 2}, {}, 0,
               {0x10, 0x01, 42, 0x00});
  element_case("vmulh.vv e8", 8, 0x27, kOpm, {0x80, 0xff, 0x7f, 0x80}, {0x80, 0xff, 0x7f, 0x7f},
               {}, 0, {0x40, 0x00, 0x3f, 0xc0});
  element_case("vmulhu.vx e8", 8, 0x24, kOpmX, {0xff, 0x80, 2, 0}, {}, {}, 0xff,
               {0xfe, 0x7f, 0x01, 0x00});
  element_case("vmulhsu.vv e8", 8, 0x26, kOpm, {0xff, 0x80, 0x7f, 2}, {0xff, 0xff, 0xff, 0x80},
               {}, 0, {0xff, 0x80, 0x7e, 0x01});
  element_case("vmulh.vv e64", 64, 0x27, kOpm, {0x8000000000000000ull, 0xffffffffffffffffull,
               0x100000000ull, 3}, {0x8000000000000000ull, 0xffffffffffffffffull,
               0x100000000ull, 0xffffffffffffffffull}, {}, 0,
               {0x4000000000000000ull, 0, 1, 0xffffffffffffffffull});
  element_case("vmulhu.vv e64", 64, 0x24, kOpm, {0xffffffffffffffffull, 0, 0, 0},
               {0xffffffffffffffffull, 0, 0, 0}, {}, 0, {0xfffffffffffffffeull, 0, 0, 0});
  element_case("vmulhsu.vv e64", 64, 0x26, kOpm, {0xffffffffffffffffull, 0, 0, 0},
               {0xffffffffffffffffull, 0, 0, 0}, {}, 0, {0xffffffffffffffffull, 0, 0, 0});

  // Multiply-add forms read vd
  element_case("vmacc.vv e16", 16, 0x2d, kOpm, {4, 0xffff, 0, 0}, {3, 2, 0, 0}, {10, 10, 7, 0}, 0,
               {22, 8, 7, 0});
  element_case("vnmsac.vv e16", 16, 0x2f, kOpm, {4, 0xffff, 0, 0}, {3, 2, 0, 0}, {10, 10, 7, 0}, 0,
               {0xfffe, 12, 7, 0});
  element_case("vmadd.vv e16", 16, 0x29, kOpm, {4, 0, 1, 0}, {3, 2, 0, 0}, {10, 10, 7, 0}, 0,
               {34, 20, 1, 0});
  element_case("vnmsub.vx e32", 32, 0x2b, kOpmX, {4, 0, 1, 0}, {}, {10, 10, 7, 0}, 3,
               {0xffffffe6, 0xffffffe2, 0xffffffec, 0});

  // Give the RISC-V results for division by zero and overflow at every SEW
  for (unsigned sew : {8u, 16u, 32u, 64u}) {
    uint64_t ones = sew == 64 ? ~0ull : (1ull << sew) - 1;
    uint64_t most_negative = 1ull << (sew - 1);
    uint64_t minus7 = (0 - 7ull) & ones, minus3 = (0 - 3ull) & ones, minus1 = ones;
    std::string tag = " e" + std::to_string(sew);
    element_case(("vdivu.vv" + tag).c_str(), sew, 0x20, kOpm, {7, 0, ones, 9}, {0, 0, 1, 2}, {}, 0,
                 {ones, ones, ones, 4});
    element_case(("vremu.vv" + tag).c_str(), sew, 0x22, kOpm, {7, 0, ones, 9}, {0, 0, 1, 2}, {}, 0,
                 {7, 0, 0, 1});
    element_case(("vdiv.vv" + tag).c_str(), sew, 0x21, kOpm, {most_negative, minus7, minus7, 7},
                 {minus1, 0, 2, minus3}, {}, 0, {most_negative, ones, minus3, (0 - 2ull) & ones});
    element_case(("vrem.vv" + tag).c_str(), sew, 0x23, kOpm, {most_negative, minus7, minus7, 7},
                 {minus1, 0, 2, minus3}, {}, 0, {0, minus7, minus1, 1});
  }
  element_case("vdiv.vx e8", 8, 0x21, kOpmX, {0x80, 100, 0x9c, 0}, {}, {}, 0x1ff,
               {0x80, 0x9c, 100, 0});
}

void test_widening() {
  section("widening and narrowing");
  element_case("vwaddu.vv", 8, 0x30, kOpm, {200, 0xff, 0, 1}, {100, 0xff, 0, 2}, {}, 0,
               {300, 0x1fe, 0, 3}, 0, -1, 16);
  element_case("vwadd.vx", 8, 0x31, kOpmX, {200, 0x7f, 0x80, 1}, {}, {}, 0xff64,
               {44, 0xe3, 0xffe4, 0x65}, 0, -1, 16);
  element_case("vwsubu.vv", 16, 0x32, kOpm, {1, 0xffff, 5, 0}, {2, 0, 5, 0}, {}, 0,
               {0xffffffff, 0xffff, 0, 0}, 0, -1, 32);
  element_case("vwsub.wv", 8, 0x37, kOpm, {0x1000, 0x8000, 0, 5}, {0xff, 1, 0x80, 5}, {}, 0,
               {0x1001, 0x7fff, 0x80, 0}, 0, -1, 16, 16);
  element_case("vwaddu.wx e32", 32, 0x34, kOpmX, {0xffffffffffffffffull, 1, 2, 3}, {}, {}, 0xffffffff,
               {0xfffffffeull, 0x100000000ull, 0x100000001ull, 0x100000002ull}, 0, -1, 64, 64);
  element_case("vwmul.vv", 8, 0x3b, kOpm, {0xfe, 0x80, 0x7f, 0}, {3, 0x80, 0x80, 0}, {}, 0,
               {0xfffa, 0x4000, 0xc080, 0}, 0, -1, 16);
  element_case("vwmulu.vv", 8, 0x38, kOpm, {0xff, 2, 0, 0}, {0xff, 3, 0, 0}, {}, 0,
               {0xfe01, 6, 0, 0}, 0, -1, 16);
  element_case("vwmulsu.vv", 8, 0x3a, kOpm, {0xff, 0x80, 1, 0}, {0xff, 0xff, 0xff, 0}, {}, 0,
               {0xff01, 0x8080, 0xff, 0}, 0, -1, 16);
  element_case("vwmul.vv e32", 32, 0x3b, kOpm, {0x80000000, 0xffffffff, 0, 0},
               {0x80000000, 0x7fffffff, 0, 0}, {}, 0,
               {0x4000000000000000ull, 0xffffffff80000001ull, 0, 0}, 0, -1, 64);
  element_case("vwmacc.vv", 8, 0x3d, kOpm, {0xfe, 0x80, 0, 0}, {3, 0x80, 0, 0}, {1000, 0, 5, 0}, 0,
               {994, 0x4000, 5, 0}, 0, -1, 16);
  element_case("vwmaccu.vv", 8, 0x3c, kOpm, {0xff, 0, 0, 0}, {0xff, 0, 0, 0}, {1, 0, 0, 0}, 0,
               {0xfe02, 0, 0, 0}, 0, -1, 16);
  element_case("vwmaccsu.vv", 8, 0x3f, kOpm, {0xff, 0, 0, 0}, {0xff, 0, 0, 0}, {0, 0, 0, 0}, 0,
               {0xff01, 0, 0, 0}, 0, -1, 16);
  element_case("vwmaccus.vx", 8, 0x3e, kOpmX, {0xff, 2, 0, 0}, {}, {0x1000, 0, 0, 0}, 200,
               {0x1000 - 200, 400, 0, 0}, 0, -1, 16);

  // Check the groups and overlaps of widening and narrowing
  Bench b;
  b.set_vtype(16, 2, 64);
  Outcome out = b.run(opv(0x31, 1, 4, 12, kOpm, 16));
  check(out.rsp.kind == RSP_DONE && out.writes.size() == 16 && out.writes.front().eg == 32 &&
            out.writes.back().eg == 47,
        "vwadd.vv at m4 writes an m8 destination, 16 EGs");
  out = b.run(opv(0x31, 1, 4, 12, kOpm, 20));
  check(is_illegal(out, opv(0x31, 1, 4, 12, kOpm, 20)), "widening vd v20 at m4 is misaligned");
  b.model.kill();
  b.set_vtype(16, 3, 64);
  out = b.run(opv(0x31, 1, 8, 16, kOpm, 0));
  check(is_illegal(out, opv(0x31, 1, 8, 16, kOpm, 0)) && b.model.illegal_reason() == "EMUL out of range",
        "widening at m8 is illegal");
  b.model.kill();
  b.set_vtype(64, 0, 4);
  out = b.run(opv(0x30, 1, 8, 16, kOpm, 2));
  check(is_illegal(out, opv(0x30, 1, 8, 16, kOpm, 2)), "widening at e64 is illegal");
  b.model.kill();
  b.set_vtype(8, 0, 32);
  out = b.run(opv(0x30, 1, 5, 6, kOpm, 4));
  check(out.rsp.kind == RSP_DONE, "widening source in the upper half of vd is legal");
  out = b.run(opv(0x30, 1, 4, 6, kOpm, 4));
  check(is_illegal(out, opv(0x30, 1, 4, 6, kOpm, 4)) && b.model.illegal_reason() == "overlap",
        "widening source in the lower half of vd is illegal");
  b.model.kill();
  b.set_vtype(8, -1, 16);
  out = b.run(opv(0x30, 1, 4, 6, kOpm, 4));
  check(is_illegal(out, opv(0x30, 1, 4, 6, kOpm, 4)), "widening overlap at mf2 is illegal");
  b.model.kill();

  // Narrow into the low register of the source
  b.set_vtype(8, 0, 32);
  b.set_elems(6, 16, {0x1234, 0x5678, 0x9abc, 0xdef0});
  b.set_elems(7, 16, {0x0011, 0x0022, 0x0033, 0x0044});
  out = b.run(opv(0x2c, 1, 6, 4, kOpiImm, 6));
  check(out.rsp.kind == RSP_DONE, "vnsrl.wi v6, v6 is legal");
  check_eq(b.elem(6, 8, 0), 0x23, "vnsrl into its source, element 0");
  check_eq(b.elem(6, 8, 3), 0xef, "vnsrl into its source, element 3");
  check_eq(b.elem(6, 8, 16), 0x01, "vnsrl into its source, element 16 from v7");
  check_eq(b.elem(6, 8, 19), 0x04, "vnsrl into its source, element 19 from v7");
  out = b.run(opv(0x2c, 1, 6, 4, kOpiImm, 7));
  check(is_illegal(out, opv(0x2c, 1, 6, 4, kOpiImm, 7)), "vnsrl into the high source register");
  b.model.kill();
  out = b.run(opv(0x2c, 1, 7, 4, kOpiImm, 2));
  check(is_illegal(out, opv(0x2c, 1, 7, 4, kOpiImm, 2)), "narrowing source v7 is misaligned");
  b.model.kill();
  out = b.run(opv(0x2c, 0, 6, 4, kOpiImm, 0));
  check(is_illegal(out, opv(0x2c, 0, 6, 4, kOpiImm, 0)), "masked narrowing into v0");
  b.model.kill();
}

// Reductions, permutes, mask operations and scalar moves

void test_reductions() {
  section("reductions");
  Bench b;
  b.set_vtype(8, 0, 4);
  b.set_elems(2, 8, {1, 2, 3, 4});
  b.set_elems(4, 8, {10, 0x77});
  b.fill_reg(8, 0x5a);
  Outcome out = b.run(opv(0x00, 1, 2, 4, kOpm, 8));
  check_eq(b.elem(8, 8, 0), 20, "vredsum.vs");
  check_eq(b.elem(8, 8, 1), 0x5a, "vredsum leaves element 1");
  check(out.writes.size() == 1 && out.writes[0].eg == 16 && out.writes[0].be == 0x0001,
        "vredsum writes element 0 only");

  // Skip masked-off elements, even into v0
  b.set_elems(0, 8, {0x05});
  b.run(opv(0x00, 0, 2, 4, kOpm, 8));
  check_eq(b.elem(8, 8, 0), 14, "masked vredsum.vs");
  out = b.run(opv(0x00, 0, 2, 4, kOpm, 0));
  check(out.rsp.kind == RSP_DONE && b.elem(0, 8, 0) == 14, "masked vredsum into v0 is legal");

  b.set_elems(2, 8, {0xff, 5, 0x80, 3});
  b.set_elems(4, 8, {0x9c});
  b.run(opv(0x07, 1, 2, 4, kOpm, 8));
  check_eq(b.elem(8, 8, 0), 5, "vredmax.vs");
  b.run(opv(0x06, 1, 2, 4, kOpm, 8));
  check_eq(b.elem(8, 8, 0), 0xff, "vredmaxu.vs");
  b.run(opv(0x04, 1, 2, 4, kOpm, 8));
  check_eq(b.elem(8, 8, 0), 3, "vredminu.vs");
  b.run(opv(0x05, 1, 2, 4, kOpm, 8));
  check_eq(b.elem(8, 8, 0), 0x80, "vredmin.vs");
  b.run(opv(0x01, 1, 2, 4, kOpm, 8));
  check_eq(b.elem(8, 8, 0), 0x00, "vredand.vs");
  b.run(opv(0x02, 1, 2, 4, kOpm, 8));
  check_eq(b.elem(8, 8, 0), 0xff, "vredor.vs");
  b.run(opv(0x03, 1, 2, 4, kOpm, 8));
  check_eq(b.elem(8, 8, 0), 0x9c ^ 0xff ^ 5 ^ 0x80 ^ 3, "vredxor.vs");

  // Widen into a 2 x SEW accumulator
  b.set_elems(2, 8, {0xff, 0xff, 0, 0});
  b.set_elems(4, 16, {1000});
  out = b.run(opv(0x30, 1, 2, 4, kOpi, 8));
  check_eq(b.elem(8, 16, 0), 1510, "vwredsumu.vs");
  check(out.writes.size() == 1 && out.writes[0].be == 0x0003, "vwredsumu writes 16 bits");
  b.run(opv(0x31, 1, 2, 4, kOpi, 8));
  check_eq(b.elem(8, 16, 0), 998, "vwredsum.vs");
  b.set_vtype(64, 0, 4);
  out = b.run(opv(0x30, 1, 2, 4, kOpi, 8));
  check(is_illegal(out, opv(0x30, 1, 2, 4, kOpi, 8)), "vwredsumu at e64 is illegal");
  b.model.kill();

  // Write nothing at vl 0 and trap on vstart
  b.set_vtype(8, 0, 0);
  out = b.run(opv(0x00, 1, 2, 4, kOpm, 8));
  check(out.rsp.kind == RSP_DONE && out.writes.empty(), "vredsum at vl 0 writes nothing");
  b.set_vtype(8, 1, 40);
  out = b.run(opv(0x00, 1, 3, 4, kOpm, 8));
  check(is_illegal(out, opv(0x00, 1, 3, 4, kOpm, 8)), "vredsum with vs2 v3 at m2 is misaligned");
  b.model.kill();
  b.set_vstart(1);
  out = b.run(opv(0x00, 1, 2, 4, kOpm, 8));
  check(is_illegal(out, opv(0x00, 1, 2, 4, kOpm, 8)) && b.model.illegal_reason() == "vstart",
        "vredsum with vstart 1 is illegal");
  b.model.kill();
}

void test_permutes() {
  section("gather, slide and compress");
  Bench b;
  b.set_vtype(8, 0, 4);
  b.set_elems(2, 8, {10, 11, 12, 13, 14, 15, 16, 17});
  b.set_elems(4, 8, {3, 0, 40, 1});
  b.fill_reg(8, 0x5a);
  Outcome out = b.run(opv(0x0c, 1, 2, 4, kOpi, 8));
  check_eq(b.elem(8, 32, 0), 0x0b000a0d, "vrgather.vv with an index past VLMAX");
  b.run(opv(0x0c, 1, 2, 0, kOpiX, 8), 1000);
  check_eq(b.elem(8, 32, 0), 0, "vrgather.vx past VLMAX gives zero");
  b.run(opv(0x0c, 1, 2, 5, kOpiImm, 8));
  check_eq(b.elem(8, 32, 0), 0x0f0f0f0f, "vrgather.vi 5");
  b.set_elems(6, 16, {2, 0x100, 31, 32});
  b.run(opv(0x0e, 1, 2, 6, kOpi, 8));
  check_eq(b.elem(8, 32, 0), 0x0000000c, "vrgatherei16.vv");
  out = b.run(opv(0x0c, 1, 2, 4, kOpi, 2));
  check(is_illegal(out, opv(0x0c, 1, 2, 4, kOpi, 2)), "vrgather vd = vs2 is illegal");
  b.model.kill();
  out = b.run(opv(0x0c, 1, 2, 4, kOpi, 4));
  check(is_illegal(out, opv(0x0c, 1, 2, 4, kOpi, 4)), "vrgather vd = vs1 is illegal");
  b.model.kill();
  out = b.run(opv(0x0e, 1, 2, 5, kOpi, 8));
  check(is_illegal(out, opv(0x0e, 1, 2, 5, kOpi, 8)), "vrgatherei16 index group v5 at e8 is misaligned");
  b.model.kill();

  // Slide up, leaving the elements below the offset
  b.set_vtype(8, 0, 5);
  b.fill_reg(8, 0x5a);
  out = b.run(opv(0x0e, 1, 2, 0, kOpiX, 8), 2);
  check_eq(b.elem(8, 64, 0), 0x5a5a5a0c0b0a5a5aull, "vslideup.vx 2");
  check(out.writes.size() == 1 && out.writes[0].be == 0x001c, "vslideup enables elements 2 to 4");
  out = b.run(opv(0x0e, 1, 2, 9, kOpiImm, 8));
  check(out.writes.size() == 1 && out.writes[0].be == 0, "vslideup past vl writes its EG with be 0");
  out = b.run(opv(0x0e, 1, 2, 0, kOpiX, 2), 1);
  check(is_illegal(out, opv(0x0e, 1, 2, 0, kOpiX, 2)), "vslideup vd = vs2 is illegal");
  b.model.kill();

  // Slide down with zeros from VLMAX
  b.set_vtype(8, 0, 32);
  b.set_elems(2, 8, {10, 11, 12, 13, 14, 15, 16, 17});
  b.run(opv(0x0f, 1, 2, 3, kOpiImm, 2));
  check_eq(b.elem(2, 32, 0), 0x100f0e0d, "vslidedown.vi 3 into its source");
  check_eq(b.elem(2, 8, 29), 0, "vslidedown fills zero past VLMAX");
  b.set_elems(2, 8, {10, 11, 12, 13});
  b.run(opv(0x0f, 1, 2, 0, kOpiX, 8), ~0ull);
  check_eq(b.elem(8, 32, 0), 0, "vslidedown by 2^64 - 1 gives zeros");

  // Slide by one with the scalar at the end
  b.set_vtype(16, 0, 4);
  b.set_elems(2, 16, {1, 2, 3, 4, 5});
  b.run(opv(0x0e, 1, 2, 0, kOpmX, 8), 0x12345);
  check_eq(b.elem(8, 64, 0), 0x0003000200012345ull, "vslide1up.vx");
  b.run(opv(0x0f, 1, 2, 0, kOpmX, 8), 0xabcd);
  check_eq(b.elem(8, 64, 0), 0xabcd000400030002ull, "vslide1down.vx");
  b.set_vtype(32, 0, 2);
  b.run(opv(0x0f, 1, 2, 0, kOpfF, 8), 0x3f800000);
  check_eq(b.elem(8, 32, 1), 0x7fc00000, "vfslide1down.vf takes a bad NaN box as the canonical NaN");
  b.run(opv(0x0e, 1, 2, 0, kOpfF, 8), 0xffffffff3f800000ull);
  check_eq(b.elem(8, 32, 0), 0x3f800000, "vfslide1up.vf");
  b.set_vtype(16, 0, 2);
  out = b.run(opv(0x0e, 1, 2, 0, kOpfF, 8), 0);
  check(out.rsp.kind == RSP_DONE && b.elem(8, 16, 0) == 0x7e00,
        "vfslide1up.vf at e16 takes a bad NaN box as 0x7e00");
  b.set_vtype(8, 0, 2);
  out = b.run(opv(0x0e, 1, 2, 0, kOpfF, 8), 0);
  check(is_illegal(out, opv(0x0e, 1, 2, 0, kOpfF, 8)), "vfslide1up at e8 is illegal");
  b.model.kill();

  // Compress the selected elements to the bottom
  b.set_vtype(8, 0, 8);
  b.set_elems(2, 8, {10, 11, 12, 13, 14, 15, 16, 17});
  b.set_elems(4, 8, {0x8a});
  b.fill_reg(8, 0x5a);
  out = b.run(opv(0x17, 1, 2, 4, kOpm, 8));
  check_eq(b.elem(8, 32, 0), 0x5a110d0b, "vcompress.vm");
  check(out.writes.size() == 1 && out.writes[0].be == 0x0007, "vcompress enables the packed elements");
  b.set_elems(4, 8, {0});
  out = b.run(opv(0x17, 1, 2, 4, kOpm, 8));
  check(out.writes.size() == 1 && out.writes[0].be == 0, "vcompress with no selected element");
  out = b.run(opv(0x17, 0, 2, 4, kOpm, 8));
  check(is_illegal(out, opv(0x17, 0, 2, 4, kOpm, 8)), "masked vcompress is reserved");
  b.model.kill();
  out = b.run(opv(0x17, 1, 2, 8, kOpm, 8));
  check(is_illegal(out, opv(0x17, 1, 2, 8, kOpm, 8)), "vcompress vd = vs1 is illegal");
  b.model.kill();

  // Move whole registers whatever vl is
  b.set_vtype(32, 0, 1);
  b.fill_reg(4, 0x11);
  b.fill_reg(5, 0x22);
  out = b.run(opv(0x27, 1, 4, 1, kOpiImm, 8));
  check(b.byte(8, 31) == 0x11 && b.byte(9, 0) == 0x22 && out.writes.size() == 4,
        "vmv2r.v copies two registers");
  out = b.run(opv(0x27, 1, 4, 2, kOpiImm, 8));
  check(is_illegal(out, opv(0x27, 1, 4, 2, kOpiImm, 8)), "vmv3r.v is reserved");
  b.model.kill();
  out = b.run(opv(0x27, 1, 4, 3, kOpiImm, 6));
  check(is_illegal(out, opv(0x27, 1, 4, 3, kOpiImm, 6)), "vmv4r.v v6 is misaligned");
  b.model.kill();
  b.set_vstart(6);
  out = b.run(opv(0x27, 1, 4, 0, kOpiImm, 8));
  check(out.writes.size() == 1 && out.writes[0].eg == 17 && out.writes[0].be == 0xff00,
        "vmv1r.v starts at vstart");
}

void test_mask_unit() {
  section("mask instructions");
  Bench b;
  b.set_vtype(8, 0, 12);
  b.set_elems(2, 8, {0x14, 0x0c, 0xff});
  b.set_elems(4, 8, {0x0f, 0x05});
  b.fill_reg(8, 0xff);
  Outcome out = b.run(opv(0x19, 1, 2, 4, kOpm, 8));
  check(b.byte(8, 0) == 0x04 && b.byte(8, 1) == 0xf4 && b.byte(8, 2) == 0xff, "vmand.mm keeps tail bits");
  check(out.writes.size() == 1 && out.writes[0].be == 0x0003, "vmand.mm enables the body bytes");
  const unsigned logical[8][2] = {{0x18, 0x10}, {0x19, 0x04}, {0x1a, 0x1f}, {0x1b, 0x1b},
                                  {0x1c, 0xf4}, {0x1d, 0xfb}, {0x1e, 0xe0}, {0x1f, 0xe4}};
  for (const auto& row : logical) {
    b.run(opv(row[0], 1, 2, 4, kOpm, 8));
    check_eq(b.byte(8, 0), row[1], "mask logical funct6 " + std::to_string(row[0]));
  }

  // Find the first set bit
  b.set_vtype(8, 0, 8);
  b.set_elems(2, 8, {0x14});
  b.fill_reg(8, 0xa5);
  out = b.run(opv(0x10, 1, 2, 0x10, kOpm, 5));
  check(out.rsp.kind == RSP_SCALAR && out.rsp.scalar == 2 && out.writes.empty(), "vcpop.m");
  out = b.run(opv(0x10, 1, 2, 0x11, kOpm, 5));
  check(out.rsp.kind == RSP_SCALAR && out.rsp.scalar == 2, "vfirst.m");
  b.set_elems(0, 8, {0xf0});
  out = b.run(opv(0x10, 0, 2, 0x11, kOpm, 5));
  check_eq(out.rsp.scalar, 4, "masked vfirst.m");
  out = b.run(opv(0x10, 0, 2, 0x10, kOpm, 5));
  check_eq(out.rsp.scalar, 1, "masked vcpop.m");
  b.run(opv(0x14, 1, 2, 1, kOpm, 8));
  check_eq(b.byte(8, 0), 0x03, "vmsbf.m");
  b.run(opv(0x14, 1, 2, 3, kOpm, 8));
  check_eq(b.byte(8, 0), 0x07, "vmsif.m");
  b.run(opv(0x14, 1, 2, 2, kOpm, 8));
  check_eq(b.byte(8, 0), 0x04, "vmsof.m");
  b.fill_reg(8, 0xa5);
  b.run(opv(0x14, 0, 2, 1, kOpm, 8));
  check_eq(b.byte(8, 0), 0x05, "masked vmsbf.m keeps masked-off bits");
  b.set_elems(2, 8, {0});
  b.run(opv(0x14, 1, 2, 3, kOpm, 8));
  check_eq(b.byte(8, 0), 0xff, "vmsif.m with no set bit");
  b.run(opv(0x14, 1, 2, 2, kOpm, 8));
  check_eq(b.byte(8, 0), 0x00, "vmsof.m with no set bit");
  out = b.run(opv(0x10, 1, 2, 0x11, kOpm, 5));
  check_eq(out.rsp.scalar, ~0ull, "vfirst.m with no set bit");
  out = b.run(opv(0x14, 1, 2, 1, kOpm, 2));
  check(is_illegal(out, opv(0x14, 1, 2, 1, kOpm, 2)), "vmsbf.m vd = vs2 is illegal");
  b.model.kill();
  out = b.run(opv(0x14, 0, 2, 1, kOpm, 0));
  check(is_illegal(out, opv(0x14, 0, 2, 1, kOpm, 0)), "masked vmsbf.m into v0 is illegal");
  b.model.kill();

  // Number the elements
  b.set_elems(2, 8, {0x13});
  b.run(opv(0x14, 1, 2, 0x10, kOpm, 8));
  check_eq(b.elem(8, 64, 0), 0x0303030202020100ull, "viota.m");
  b.set_elems(0, 8, {0xfd});
  b.fill_reg(8, 0x5a);
  b.run(opv(0x14, 0, 2, 0x10, kOpm, 8));
  check_eq(b.elem(8, 64, 0), 0x0202020101015a00ull, "masked viota.m counts active bits only");
  b.run(opv(0x14, 1, 0, 0x11, kOpm, 8));
  check_eq(b.elem(8, 64, 0), 0x0706050403020100ull, "vid.v");
  out = b.run(opv(0x14, 1, 2, 0x11, kOpm, 8));
  check(is_illegal(out, opv(0x14, 1, 2, 0x11, kOpm, 8)), "vid.v with vs2 not v0 is reserved");
  b.model.kill();
  out = b.run(opv(0x14, 1, 8, 0x10, kOpm, 8));
  check(is_illegal(out, opv(0x14, 1, 8, 0x10, kOpm, 8)), "viota.m vd = vs2 is illegal");
  b.model.kill();
  b.set_vstart(1);
  for (unsigned kind : {0x10u, 0x11u}) {
    out = b.run(opv(0x10, 1, 2, kind, kOpm, 5));
    check(is_illegal(out, opv(0x10, 1, 2, kind, kOpm, 5)), "vcpop or vfirst with vstart 1 is illegal");
    b.model.kill();
  }
  out = b.run(opv(0x14, 1, 2, 0x10, kOpm, 8));
  check(is_illegal(out, opv(0x14, 1, 2, 0x10, kOpm, 8)), "viota.m with vstart 1 is illegal");
  b.model.kill();
  out = b.run(opv(0x14, 1, 0, 0x11, kOpm, 8));
  check(out.rsp.kind == RSP_DONE && b.elem(8, 8, 0) == 0x00, "vid.v with vstart 1 is legal");
}

void test_scalar_moves() {
  section("scalar moves");
  Bench b;
  b.set_vtype(8, 0, 0);
  b.set_elems(2, 8, {0x80});
  b.fill_reg(8, 0x5a);
  Outcome out = b.run(opv(0x10, 1, 2, 0, kOpm, 5));
  check(out.rsp.kind == RSP_SCALAR && out.rsp.scalar == 0xffffffffffffff80ull && out.writes.empty(),
        "vmv.x.s at vl 0 returns element 0 sign-extended");
  out = b.run(opv(0x10, 1, 2, 0x10, kOpm, 5));
  check(out.rsp.kind == RSP_SCALAR && out.rsp.scalar == 0, "vcpop.m at vl 0 returns 0");
  out = b.run(opv(0x10, 1, 2, 0x11, kOpm, 5));
  check(out.rsp.kind == RSP_SCALAR && out.rsp.scalar == ~0ull, "vfirst.m at vl 0 returns -1");
  out = b.run(opv(0x10, 1, 0, 0, kOpmX, 8), 0x77);
  check(out.writes.empty() && b.byte(8, 0) == 0x5a, "vmv.s.x at vl 0 writes nothing");

  b.set_vtype(16, 2, 3);
  b.set_vstart(2);
  out = b.run(opv(0x10, 1, 0, 0, kOpmX, 8), 0x12345);
  check_eq(b.elem(8, 16, 0), 0x2345, "vmv.s.x writes element 0 while vstart < vl");
  check(out.writes.size() == 1 && out.writes[0].eg == 16 && out.writes[0].be == 0x0003,
        "vmv.s.x writes one element");
  check_eq(b.model.vstart(), 0, "vmv.s.x clears vstart");
  out = b.run(opv(0x10, 0, 0, 0, kOpmX, 8), 1);
  check(is_illegal(out, opv(0x10, 0, 0, 0, kOpmX, 8)), "masked vmv.s.x is reserved");
  b.model.kill();

  b.set_vtype(32, 0, 4);
  b.set_elems(2, 32, {0x3f800000});
  b.set_vstart(3);
  out = b.run(opv(0x10, 1, 2, 0, kOpfV, 5));
  check(out.rsp.kind == RSP_SCALAR && out.rsp.scalar == 0xffffffff3f800000ull, "vfmv.f.s NaN-boxes");
  check_eq(b.model.vstart(), 0, "vfmv.f.s clears vstart");
  b.run(opv(0x10, 1, 0, 0, kOpfF, 8), 0x00000000bf800000ull);
  check_eq(b.elem(8, 32, 0), 0x7fc00000, "vfmv.s.f of a bad NaN box");
  b.set_vtype(64, 0, 4);
  b.run(opv(0x10, 1, 0, 0, kOpfF, 8), 0x4000000000000000ull);
  check_eq(b.elem(8, 64, 0), 0x4000000000000000ull, "vfmv.s.f e64");
  b.set_vtype(8, 0, 4);
  out = b.run(opv(0x10, 1, 2, 0, kOpfV, 5));
  check(is_illegal(out, opv(0x10, 1, 2, 0, kOpfV, 5)), "vfmv.f.s at e8 is illegal");
  b.model.kill();
}


// Exhaustive e8 sweeps against an exact formulation of each operation

// Rounds num / 2^shift under vxrm from the floor quotient and remainder
int64_t exact_round(int64_t num, unsigned shift, unsigned vxrm) {
  int64_t unit = int64_t(1) << shift;
  int64_t quotient = num >= 0 ? num / unit : -((-num + unit - 1) / unit);
  int64_t remainder = num - quotient * unit;
  switch (vxrm) {
    case 0: return quotient + (2 * remainder >= unit);
    case 1: return quotient + (2 * remainder > unit || (2 * remainder == unit && (quotient & 1)));
    case 2: return quotient;
    default: return remainder != 0 ? (quotient | 1) : quotient;
  }
}

int64_t clamp(int64_t value, int64_t low, int64_t high, bool* clipped) {
  if (value < low || value > high) *clipped = true;
  return value < low ? low : value > high ? high : value;
}

// Runs one e8 .vv operation on 32 element pairs and compares each element
void sweep_pairs(const char* name, unsigned funct6, unsigned funct3, unsigned vxrm,
                 int64_t (*expect)(int64_t a, int64_t b, unsigned vxrm, bool* sat)) {
  unsigned bad = 0, bad_sat = 0;
  Bench bench;
  bench.run(csr_insn(kCsrrwi, kVxrm, vxrm, 0));
  bench.set_vtype(8, 0, 32);
  for (unsigned base = 0; base < 65536; base += 32) {
    uint8_t a[32], b[32];
    for (unsigned k = 0; k < 32; ++k) {
      a[k] = uint8_t((base + k) >> 8);
      b[k] = uint8_t(base + k);
    }
    bench.model.set_vreg(2, a);
    bench.model.set_vreg(4, b);
    bench.run(csr_insn(kCsrrwi, kVxsat, 0, 0));
    Outcome out = bench.run(opv(funct6, 1, 2, 4, funct3, 8));
    bool any_sat = false;
    for (unsigned k = 0; k < 32; ++k) {
      bool sat = false;
      int64_t want = expect(a[k], b[k], vxrm, &sat);
      any_sat = any_sat || sat;
      if (bench.byte(8, k) != uint8_t(want)) ++bad;
    }
    if (out.rsp.vxsat != any_sat) ++bad_sat;
  }
  check_eq(bad, 0, std::string(name) + " vxrm " + std::to_string(vxrm) + " elements");
  check_eq(bad_sat, 0, std::string(name) + " vxrm " + std::to_string(vxrm) + " vxsat");
}

int64_t s8(int64_t v) { return int8_t(uint8_t(v)); }

// Runs vnclipu or vnclip at e8 over every 16-bit source and shift
void sweep_clip(bool is_signed, unsigned vxrm) {
  unsigned bad = 0, bad_sat = 0;
  Bench bench;
  bench.run(csr_insn(kCsrrwi, kVxrm, vxrm, 0));
  bench.set_vtype(8, 0, 32);
  for (unsigned shift = 0; shift < 16; ++shift) {
    for (unsigned base = 0; base < 65536; base += 32) {
      uint8_t wide[64], amount[32];
      for (unsigned k = 0; k < 32; ++k) {
        wide[2 * k] = uint8_t(base + k);
        wide[2 * k + 1] = uint8_t((base + k) >> 8);
        amount[k] = uint8_t(shift | (k & 1 ? 0xf0 : 0));
      }
      bench.model.set_vreg(2, wide);
      bench.model.set_vreg(3, wide + 32);
      bench.model.set_vreg(4, amount);
      bench.run(csr_insn(kCsrrwi, kVxsat, 0, 0));
      Outcome out = bench.run(opv(is_signed ? 0x2f : 0x2e, 1, 2, 4, kOpi, 8));
      bool any_sat = false;
      for (unsigned k = 0; k < 32; ++k) {
        int64_t source = is_signed ? int16_t(base + k) : int64_t(base + k);
        int64_t rounded = exact_round(source, shift, vxrm);
        int64_t want = is_signed ? clamp(rounded, -128, 127, &any_sat) : clamp(rounded, 0, 255, &any_sat);
        if (bench.byte(8, k) != uint8_t(want)) ++bad;
      }
      if (out.rsp.vxsat != any_sat) ++bad_sat;
    }
  }
  std::string name = std::string(is_signed ? "vnclip" : "vnclipu") + " vxrm " + std::to_string(vxrm);
  check_eq(bad, 0, name + " elements");
  check_eq(bad_sat, 0, name + " vxsat");
}

void test_exhaustive_e8() {
  section("exhaustive e8");
  for (unsigned vxrm = 0; vxrm < 4; ++vxrm) {
    sweep_clip(false, vxrm);
    sweep_clip(true, vxrm);
  }
  for (unsigned vxrm = 0; vxrm < 4; ++vxrm) {
    sweep_pairs("vaaddu", 0x08, kOpm, vxrm, [](int64_t a, int64_t b, unsigned m, bool*) {
      return exact_round(a + b, 1, m);
    });
    sweep_pairs("vaadd", 0x09, kOpm, vxrm, [](int64_t a, int64_t b, unsigned m, bool*) {
      return exact_round(s8(a) + s8(b), 1, m);
    });
    sweep_pairs("vasubu", 0x0a, kOpm, vxrm, [](int64_t a, int64_t b, unsigned m, bool*) {
      return exact_round(a - b, 1, m);
    });
    sweep_pairs("vasub", 0x0b, kOpm, vxrm, [](int64_t a, int64_t b, unsigned m, bool*) {
      return exact_round(s8(a) - s8(b), 1, m);
    });
    sweep_pairs("vsmul", 0x27, kOpi, vxrm, [](int64_t a, int64_t b, unsigned m, bool* sat) {
      return clamp(exact_round(s8(a) * s8(b), 7, m), -128, 127, sat);
    });
    sweep_pairs("vssrl", 0x2a, kOpi, vxrm, [](int64_t a, int64_t b, unsigned m, bool*) {
      return exact_round(a, unsigned(b & 7), m);
    });
    sweep_pairs("vssra", 0x2b, kOpi, vxrm, [](int64_t a, int64_t b, unsigned m, bool*) {
      return exact_round(s8(a), unsigned(b & 7), m);
    });
  }
  sweep_pairs("vsaddu", 0x20, kOpi, 0, [](int64_t a, int64_t b, unsigned, bool* sat) {
    return clamp(a + b, 0, 255, sat);
  });
  sweep_pairs("vsadd", 0x21, kOpi, 0, [](int64_t a, int64_t b, unsigned, bool* sat) {
    return clamp(s8(a) + s8(b), -128, 127, sat);
  });
  sweep_pairs("vssubu", 0x22, kOpi, 0, [](int64_t a, int64_t b, unsigned, bool* sat) {
    return clamp(a - b, 0, 255, sat);
  });
  sweep_pairs("vssub", 0x23, kOpi, 0, [](int64_t a, int64_t b, unsigned, bool* sat) {
    return clamp(s8(a) - s8(b), -128, 127, sat);
  });
  sweep_pairs("vmul", 0x25, kOpm, 0, [](int64_t a, int64_t b, unsigned, bool*) { return a * b; });
  sweep_pairs("vmulh", 0x27, kOpm, 0, [](int64_t a, int64_t b, unsigned, bool*) {
    return (s8(a) * s8(b)) >> 8;
  });
  sweep_pairs("vmulhu", 0x24, kOpm, 0, [](int64_t a, int64_t b, unsigned, bool*) {
    return (a * b) >> 8;
  });
  sweep_pairs("vmulhsu", 0x26, kOpm, 0, [](int64_t a, int64_t b, unsigned, bool*) {
    return (s8(a) * b) >> 8;
  });
  sweep_pairs("vdivu", 0x20, kOpm, 0, [](int64_t a, int64_t b, unsigned, bool*) {
    return b == 0 ? int64_t(255) : a / b;
  });
  sweep_pairs("vremu", 0x22, kOpm, 0, [](int64_t a, int64_t b, unsigned, bool*) {
    return b == 0 ? a : a % b;
  });
  sweep_pairs("vdiv", 0x21, kOpm, 0, [](int64_t a, int64_t b, unsigned, bool*) {
    return s8(b) == 0 ? int64_t(-1) : s8(a) / s8(b);
  });
  sweep_pairs("vrem", 0x23, kOpm, 0, [](int64_t a, int64_t b, unsigned, bool*) {
    return s8(b) == 0 ? s8(a) : s8(a) % s8(b);
  });
}

// Vector bit manipulation, with results worked out by hand

constexpr unsigned kAndn = 0x01, kRor = 0x14, kRol = 0x15, kWsll = 0x35, kUnary0 = 0x12;
constexpr unsigned kBrev8 = 0x08, kRev8 = 0x09, kBrev = 0x0a, kClz = 0x0c, kCtz = 0x0d,
                   kCpop = 0x0e;

uint32_t unary0(unsigned code, unsigned vm, unsigned vs2, unsigned vd) {
  return opv(kUnary0, vm, vs2, code, kOpm, vd);
}

// vror.vi with its six-bit amount, bit 5 in funct6 bit 0
uint32_t vror_vi(unsigned vm, unsigned vs2, unsigned amount, unsigned vd) {
  return opv(kRor | (amount >> 5), vm, vs2, amount & 31, kOpiImm, vd);
}

// Runs one instruction on vs2 = v2, vs1 = v4 and vd = v8 at m1 and checks
// every result element and the tail after it
void bit_case(const std::string& name, unsigned sew, uint32_t insn,
              std::initializer_list<uint64_t> a, std::initializer_list<uint64_t> b,
              uint64_t scalar, std::initializer_list<uint64_t> want, unsigned dest_sew = 0) {
  Bench bench;
  unsigned dest = dest_sew ? dest_sew : sew;
  bench.set_vtype(sew, 0, want.size());
  bench.set_elems(2, sew, a);
  bench.set_elems(4, sew, b);
  bench.fill_reg(8, 0x5a);
  bench.fill_reg(9, 0x5a);
  Outcome out = bench.run(insn, scalar);
  check(out.rsp.kind == RSP_DONE, name + " answers done (" + bench.model.illegal_reason() + ")");
  unsigned i = 0;
  for (uint64_t w : want) {
    check_eq(bench.elem(8, dest, i), w, name + " element " + std::to_string(i));
    ++i;
  }
  unsigned body_bytes = unsigned(want.size()) * dest / 8;
  check_eq(bench.model.vreg(8)[body_bytes], 0x5a, name + " tail kept");
  check_eq(out.writes.size(), (body_bytes + 15) / 16, name + " EG count");
}

// Counts of zero, all-ones and every single-bit element at one SEW
void count_sweep(unsigned sew) {
  std::string at = " e" + std::to_string(sew);
  uint64_t ones = sew == 64 ? ~0ull : (1ull << sew) - 1;
  bit_case("vclz.v zero" + at, sew, unary0(kClz, 1, 2, 8), {0, ones}, {}, 0, {sew, 0});
  bit_case("vctz.v zero" + at, sew, unary0(kCtz, 1, 2, 8), {0, ones}, {}, 0, {sew, 0});
  bit_case("vcpop.v zero" + at, sew, unary0(kCpop, 1, 2, 8), {0, ones}, {}, 0, {0, sew});
  bit_case("vbrev.v ones" + at, sew, unary0(kBrev, 1, 2, 8), {0, ones}, {}, 0, {0, ones});
  bit_case("vbrev8.v ones" + at, sew, unary0(kBrev8, 1, 2, 8), {0, ones}, {}, 0, {0, ones});
  bit_case("vrev8.v ones" + at, sew, unary0(kRev8, 1, 2, 8), {0, ones}, {}, 0, {0, ones});

  // Check each bit position on its own, four at a time
  unsigned bad = 0;
  for (unsigned k = 0; k < sew; ++k) {
    Bench bench;
    bench.set_vtype(sew, 0, 1);
    bench.set_elems(2, sew, {1ull << k});
    bench.run(unary0(kClz, 1, 2, 8));
    bench.run(unary0(kCtz, 1, 2, 10));
    bench.run(unary0(kCpop, 1, 2, 12));
    bench.run(unary0(kBrev, 1, 2, 14));
    bench.run(unary0(kBrev8, 1, 2, 16));
    bench.run(unary0(kRev8, 1, 2, 18));
    unsigned byte = k / 8, within = k % 8;
    bad += bench.elem(8, sew, 0) != sew - 1 - k;
    bad += bench.elem(10, sew, 0) != k;
    bad += bench.elem(12, sew, 0) != 1;
    bad += bench.elem(14, sew, 0) != 1ull << (sew - 1 - k);
    bad += bench.elem(16, sew, 0) != 1ull << (8 * byte + 7 - within);
    bad += bench.elem(18, sew, 0) != 1ull << (8 * (sew / 8 - 1 - byte) + within);
  }
  check_eq(bad, 0, "single-bit elements" + at);
}

void test_zvbb() {
  section("bit manipulation");

  // Count zero, all-ones and single-bit elements
  for (unsigned sew : {8u, 16u, 32u, 64u}) count_sweep(sew);
  bit_case("vclz.v e8", 8, unary0(kClz, 1, 2, 8), {0x5a, 0x01, 0x80, 0x3c}, {}, 0, {1, 7, 0, 2});
  bit_case("vctz.v e16", 16, unary0(kCtz, 1, 2, 8), {0x0f00, 0x8000, 0x0001, 0x1230}, {}, 0,
           {8, 15, 0, 4});
  bit_case("vcpop.v e32", 32, unary0(kCpop, 1, 2, 8), {0x00010000, 0x80000001, 0x12345678, 0xfffffffe},
           {}, 0, {1, 2, 13, 31});
  bit_case("vclz.v e64", 64, unary0(kClz, 1, 2, 8), {0x8000000000000001ull, 0x00000000ffffffffull}, {}, 0,
           {0, 32});
  bit_case("vcpop.v e64", 64, unary0(kCpop, 1, 2, 8), {0x0123456789abcdefull, 0x8000000000000001ull}, {},
           0, {32, 2});

  // Reverse bits and bytes
  bit_case("vbrev.v e8", 8, unary0(kBrev, 1, 2, 8), {0x01, 0x5a, 0xc4, 0x12}, {}, 0, {0x80, 0x5a, 0x23, 0x48});
  bit_case("vbrev.v e16", 16, unary0(kBrev, 1, 2, 8), {0x0001, 0x1234}, {}, 0, {0x8000, 0x2c48});
  bit_case("vbrev.v e32", 32, unary0(kBrev, 1, 2, 8), {0x12345678, 0x00000003}, {}, 0, {0x1e6a2c48, 0xc0000000});
  bit_case("vbrev.v e64", 64, unary0(kBrev, 1, 2, 8), {0x0123456789abcdefull, 1}, {}, 0,
           {0xf7b3d591e6a2c480ull, 0x8000000000000000ull});
  bit_case("vbrev8.v e8", 8, unary0(kBrev8, 1, 2, 8), {0x12, 0x01}, {}, 0, {0x48, 0x80});
  bit_case("vbrev8.v e16", 16, unary0(kBrev8, 1, 2, 8), {0x1234}, {}, 0, {0x482c});
  bit_case("vbrev8.v e32", 32, unary0(kBrev8, 1, 2, 8), {0x12345678}, {}, 0, {0x482c6a1e});
  bit_case("vbrev8.v e64", 64, unary0(kBrev8, 1, 2, 8), {0x0123456789abcdefull}, {}, 0, {0x80c4a2e691d5b3f7ull});
  bit_case("vrev8.v e8", 8, unary0(kRev8, 1, 2, 8), {0x12, 0x80}, {}, 0, {0x12, 0x80});
  bit_case("vrev8.v e16", 16, unary0(kRev8, 1, 2, 8), {0x1234, 0x00ff}, {}, 0, {0x3412, 0xff00});
  bit_case("vrev8.v e32", 32, unary0(kRev8, 1, 2, 8), {0x12345678}, {}, 0, {0x78563412});
  bit_case("vrev8.v e64", 64, unary0(kRev8, 1, 2, 8), {0x0123456789abcdefull}, {}, 0, {0xefcdab8967452301ull});

  // And-not in both forms
  bit_case("vandn.vv e8", 8, opv(kAndn, 1, 2, 4, kOpi, 8), {0xff, 0x0f, 0xaa, 0x00}, {0x0f, 0xff, 0x55, 0xff}, 0,
           {0xf0, 0x00, 0xaa, 0x00});
  bit_case("vandn.vx e32", 32, opv(kAndn, 1, 2, 11, kOpiX, 8), {0x12345678, 0xffffffff}, {},
           0xffffffff0000ffffull, {0x12340000, 0xffff0000});
  bit_case("vandn.vx e64", 64, opv(kAndn, 1, 2, 11, kOpiX, 8), {~0ull, 0x00000001ffffffffull}, {},
           0x00000000ffffffffull, {0xffffffff00000000ull, 0x0000000100000000ull});

  // Rotate by 0, SEW - 1, SEW and above
  bit_case("vrol.vv e8", 8, opv(kRol, 1, 2, 4, kOpi, 8), {0x81, 0x81, 0x81, 0x81}, {0, 7, 8, 9}, 0,
           {0x81, 0xc0, 0x81, 0x03});
  bit_case("vror.vv e8", 8, opv(kRor, 1, 2, 4, kOpi, 8), {0x81, 0x81, 0x81, 0x81}, {1, 7, 8, 0xff}, 0,
           {0xc0, 0x03, 0x81, 0x03});
  bit_case("vrol.vv e16", 16, opv(kRol, 1, 2, 4, kOpi, 8), {0x8001, 0x8001, 0x8001, 0x1234}, {15, 16, 17, 4},
           0, {0xc000, 0x8001, 0x0003, 0x2341});
  bit_case("vror.vv e16", 16, opv(kRor, 1, 2, 4, kOpi, 8), {0x8001, 0x8001, 0x1234, 0x1234}, {0, 15, 4, 0xfff4},
           0, {0x8001, 0x0003, 0x4123, 0x4123});
  bit_case("vrol.vx e32 by 31", 32, opv(kRol, 1, 2, 11, kOpiX, 8), {0x80000001}, {}, 31, {0xc0000000});
  bit_case("vrol.vx e32 by 32", 32, opv(kRol, 1, 2, 11, kOpiX, 8), {0x80000001}, {}, 32, {0x80000001});
  bit_case("vrol.vx e32 by 33", 32, opv(kRol, 1, 2, 11, kOpiX, 8), {0x80000001}, {}, 33, {0x00000003});
  bit_case("vror.vx e32 by 31", 32, opv(kRor, 1, 2, 11, kOpiX, 8), {0x80000001}, {}, 31, {0x00000003});
  bit_case("vror.vx e64 by 63", 64, opv(kRor, 1, 2, 11, kOpiX, 8), {0x8000000000000001ull}, {}, 63, {3});
  bit_case("vrol.vx e64 by 64", 64, opv(kRol, 1, 2, 11, kOpiX, 8), {0x8000000000000001ull}, {}, 64,
           {0x8000000000000001ull});
  bit_case("vrol.vx e64 by -191", 64, opv(kRol, 1, 2, 11, kOpiX, 8), {0x8000000000000001ull}, {},
           0xffffffffffffff41ull, {3});
  bit_case("vror.vi e8 by 0", 8, vror_vi(1, 2, 0, 8), {0x81}, {}, 0, {0x81});
  bit_case("vror.vi e8 by 7", 8, vror_vi(1, 2, 7, 8), {0x81}, {}, 0, {0x03});
  bit_case("vror.vi e8 by 8", 8, vror_vi(1, 2, 8, 8), {0x81}, {}, 0, {0x81});
  bit_case("vror.vi e16 by 17", 16, vror_vi(1, 2, 17, 8), {0x8001}, {}, 0, {0xc000});
  bit_case("vror.vi e32 by 40", 32, vror_vi(1, 2, 40, 8), {0x80000001}, {}, 0, {0x01800000});
  bit_case("vror.vi e64 by 32", 64, vror_vi(1, 2, 32, 8), {0x8000000000000001ull}, {}, 0,
           {0x0000000180000000ull});
  bit_case("vror.vi e64 by 40", 64, vror_vi(1, 2, 40, 8), {0x8000000000000001ull}, {}, 0,
           {0x0000000001800000ull});
  bit_case("vror.vi e64 by 63", 64, vror_vi(1, 2, 63, 8), {0x8000000000000001ull}, {}, 0, {3});

  // Shift wide by 0, 2 SEW - 1, 2 SEW and above
  bit_case("vwsll.vv e8", 8, opv(kWsll, 1, 2, 4, kOpi, 8), {0x81, 0x81, 0x81, 0x81}, {0, 15, 16, 9}, 0,
           {0x0081, 0x8000, 0x0081, 0x0200}, 16);
  bit_case("vwsll.vi e8 by 31", 8, opv(kWsll, 1, 2, 31, kOpiImm, 8), {0x81, 0xff}, {}, 0, {0x8000, 0x8000}, 16);
  bit_case("vwsll.vi e8 by 8", 8, opv(kWsll, 1, 2, 8, kOpiImm, 8), {0x81, 0xff}, {}, 0, {0x8100, 0xff00}, 16);
  bit_case("vwsll.vv e16", 16, opv(kWsll, 1, 2, 4, kOpi, 8), {0xffff, 0xffff, 0xffff, 0x8001},
           {31, 16, 32, 1}, 0, {0x80000000, 0xffff0000, 0x0000ffff, 0x00010002}, 32);
  bit_case("vwsll.vi e16 by 31", 16, opv(kWsll, 1, 2, 31, kOpiImm, 8), {0x0003}, {}, 0, {0x80000000}, 32);
  bit_case("vwsll.vx e32 by 63", 32, opv(kWsll, 1, 2, 11, kOpiX, 8), {0xffffffff, 1}, {}, 63,
           {0x8000000000000000ull, 0x8000000000000000ull}, 64);
  bit_case("vwsll.vx e32 by 64", 32, opv(kWsll, 1, 2, 11, kOpiX, 8), {0xffffffff}, {}, 64, {0xffffffff}, 64);
  bit_case("vwsll.vx e32 by 71", 32, opv(kWsll, 1, 2, 11, kOpiX, 8), {0xffffffff}, {}, 71,
           {0x7fffffff80ull}, 64);
  bit_case("vwsll.vv e32", 32, opv(kWsll, 1, 2, 4, kOpi, 8), {0xffffffff, 0x80000000}, {32, 0xffffffc1}, 0,
           {0xffffffff00000000ull, 0x0000000100000000ull}, 64);

  // Keep masked-off, pre-vstart and tail elements
  Bench b;
  b.set_vtype(8, 0, 6);
  b.set_elems(0, 8, {0x36});
  b.set_elems(2, 8, {0xff, 0xff, 0xff, 0xff, 0xff, 0xff, 0xff, 0xff});
  b.fill_reg(8, 0x5a);
  b.set_vstart(1);
  Outcome out = b.run(unary0(kCpop, 0, 2, 8));
  check(out.rsp.kind == RSP_DONE, "masked vcpop.v answers done");
  check_eq(b.elem(8, 8, 0), 0x5a, "masked vcpop.v keeps the element below vstart");
  check_eq(b.elem(8, 8, 1), 8, "masked vcpop.v writes active element 1");
  check_eq(b.elem(8, 8, 2), 8, "masked vcpop.v writes active element 2");
  check_eq(b.elem(8, 8, 3), 0x5a, "masked vcpop.v keeps masked-off element 3");
  check_eq(b.elem(8, 8, 4), 8, "masked vcpop.v writes active element 4");
  check_eq(b.elem(8, 8, 5), 8, "masked vcpop.v writes active element 5");
  check_eq(b.elem(8, 8, 6), 0x5a, "masked vcpop.v keeps tail element 6");
  check(out.writes.size() == 1 && out.writes[0].eg == 16 && out.writes[0].be == 0x36,
        "masked vcpop.v writes EG 16 with the active bytes enabled");
  check_eq(b.model.vstart(), 0, "vcpop.v clears vstart");

  b.set_vtype(8, 0, 8);
  b.set_elems(2, 8, {0x81, 0x81, 0x81, 0x81, 0x81, 0x81, 0x81, 0x81});
  b.fill_reg(8, 0x5a);
  b.fill_reg(9, 0x5a);
  b.set_vstart(3);
  out = b.run(opv(kWsll, 0, 2, 9, kOpiImm, 8));
  check_eq(b.elem(8, 16, 2), 0x5a5a, "masked vwsll.vi keeps the element below vstart");
  check_eq(b.elem(8, 16, 3), 0x5a5a, "masked vwsll.vi keeps masked-off element 3");
  check_eq(b.elem(8, 16, 4), 0x0200, "masked vwsll.vi writes active element 4");
  check_eq(b.elem(8, 16, 5), 0x0200, "masked vwsll.vi writes active element 5");
  check_eq(b.elem(8, 16, 7), 0x5a5a, "masked vwsll.vi keeps masked-off element 7");
  check_eq(b.elem(8, 16, 8), 0x5a5a, "masked vwsll.vi keeps tail element 8");
  check(out.writes.size() == 1 && out.writes[0].be == 0x0f00,
        "masked vwsll.vi enables exactly the bytes of elements 4 and 5");

  b.set_vtype(16, 0, 0);
  b.fill_reg(8, 0x5a);
  b.set_vstart(2);
  out = b.run(opv(kRor, 1, 2, 4, kOpi, 8));
  check(out.rsp.kind == RSP_DONE && out.writes.empty() && b.model.vstart() == 0,
        "vror.vv at vl 0 writes nothing and clears vstart");

  // Write a whole group, widening to m8
  b.set_vtype(32, 2, 32);
  out = b.run(opv(kWsll, 1, 4, 12, kOpi, 16));
  check(out.rsp.kind == RSP_DONE && out.writes.size() == 16 && out.writes.front().eg == 32 &&
            out.writes.back().eg == 47,
        "vwsll.vv at e32 m4 writes an m8 destination, 16 EGs");
  b.set_vtype(64, 3, 32);
  out = b.run(unary0(kClz, 1, 8, 16));
  check(out.rsp.kind == RSP_DONE && out.writes.size() == 16, "vclz.v at e64 m8 writes 16 EGs");
  b.set_vtype(8, -3, 4);
  out = b.run(opv(kRol, 1, 3, 11, kOpiX, 5), 3);
  check(out.rsp.kind == RSP_DONE && out.writes.size() == 1, "vrol.vx at e8 mf8 is legal");
  b.set_vtype(32, -1, 4);
  out = b.run(opv(kWsll, 1, 3, 11, kOpiX, 5), 3);
  check(out.rsp.kind == RSP_DONE && out.writes.size() == 2, "vwsll.vx at e32 mf2 writes one register");
}

void test_zvbb_illegal() {
  section("bit manipulation, illegal cases");
  Bench b;
  for (unsigned reg = 0; reg < 32; ++reg) b.fill_reg(reg, 0x11);

  auto illegal_as = [&](uint32_t insn, const char* reason, const char* what) {
    uint64_t vl = b.model.vl(), vtype = b.model.vtype(), vstart = b.model.vstart();
    uint8_t before[32 * 32];
    for (unsigned r = 0; r < 32; ++r) std::memcpy(before + 32 * r, b.model.vreg(r), 32);
    Outcome out = b.run(insn, 5);
    check(is_illegal(out, insn), std::string("illegal: ") + what);
    check(b.model.illegal_reason() == reason,
          std::string("reason of ") + what + " is " + b.model.illegal_reason());
    check(b.model.vl() == vl && b.model.vtype() == vtype && b.model.vstart() == vstart,
          std::string("state kept: ") + what);
    check(std::memcmp(before, b.model.vreg(0), sizeof(before)) == 0, std::string("registers kept: ") + what);
    b.model.kill();
  };
  auto legal = [&](uint32_t insn, const char* what) {
    Outcome out = b.run(insn, 5);
    check(out.rsp.kind == RSP_DONE, std::string("legal: ") + what + " (" + b.model.illegal_reason() + ")");
    b.model.kill();
  };

  illegal_as(unary0(kClz, 1, 2, 8), "vill", "vclz.v after reset");
  illegal_as(opv(kWsll, 1, 2, 4, kOpi, 8), "vill", "vwsll.vv after reset");

  // Leave the unused cells reserved
  b.set_vtype(8, 1, 40);
  b.set_vstart(3);
  illegal_as(opv(kAndn, 1, 2, 4, kOpiImm, 8), "reserved", "OPIVI funct6 000001");
  for (unsigned code : {0x00u, 0x01u, 0x0bu, 0x0fu, 0x10u, 0x11u, 0x1fu}) {
    std::string what = "VXUNARY0 vs1 " + std::to_string(code);
    illegal_as(unary0(code, 1, 2, 8), "reserved", what.c_str());
  }
  legal(opv(kAndn, 1, 2, 4, kOpi, 8), "vandn.vv at e8 m2 with vstart 3");

  // Check the single-width groups
  b.set_vtype(8, 1, 40);
  illegal_as(unary0(kClz, 1, 8, 3), "alignment", "vclz.v v3, v8 at m2");
  illegal_as(unary0(kCtz, 1, 9, 4), "alignment", "vctz.v v4, v9 at m2");
  illegal_as(opv(kRol, 1, 2, 5, kOpi, 8), "alignment", "vrol.vv vs1 v5 at m2");
  illegal_as(vror_vi(1, 2, 40, 7), "alignment", "vror.vi vd v7 at m2");
  illegal_as(opv(kAndn, 0, 2, 4, kOpi, 0), "v0 destination", "masked vandn.vv into v0");
  illegal_as(unary0(kClz, 0, 8, 0), "v0 destination", "masked vclz.v into v0");
  b.set_vtype(8, 0, 32);
  illegal_as(unary0(kClz, 0, 0, 8), "register read at two EEWs", "vclz.v v8, v0, v0.t");
  illegal_as(opv(kRor, 0, 2, 0, kOpi, 8), "register read at two EEWs", "vror.vv v8, v2, v0, v0.t");
  legal(unary0(kClz, 1, 0, 8), "vclz.v v8, v0");
  legal(unary0(kClz, 0, 8, 8), "vclz.v v8, v8, v0.t");
  legal(opv(kAndn, 1, 2, 11, kOpiX, 0), "vandn.vx v0, v2, x11");

  // Check the widening range, groups and overlap
  b.set_vtype(64, 0, 4);
  illegal_as(opv(kWsll, 1, 2, 4, kOpi, 8), "EMUL out of range", "vwsll.vv at e64");
  illegal_as(opv(kWsll, 1, 2, 3, kOpiImm, 8), "EMUL out of range", "vwsll.vi at e64");
  b.set_vtype(8, 3, 64);
  illegal_as(opv(kWsll, 1, 8, 11, kOpiX, 16), "EMUL out of range", "vwsll.vx at e8 m8");
  b.set_vtype(16, 1, 16);
  illegal_as(opv(kWsll, 1, 8, 10, kOpi, 6), "alignment", "vwsll.vv vd v6 at m2");
  illegal_as(opv(kWsll, 1, 9, 10, kOpi, 4), "alignment", "vwsll.vv vs2 v9 at m2");
  illegal_as(opv(kWsll, 1, 4, 8, kOpi, 4), "overlap", "vwsll.vv v4, v4, v8 at m2");
  illegal_as(opv(kWsll, 1, 8, 4, kOpi, 4), "overlap", "vwsll.vv v4, v8, v4 at m2");
  illegal_as(opv(kWsll, 1, 5, 8, kOpi, 4), "alignment", "vwsll.vv v4, v5, v8 at m2");
  illegal_as(opv(kWsll, 0, 8, 10, kOpi, 0), "v0 destination", "masked vwsll.vv into v0");
  legal(opv(kWsll, 1, 6, 8, kOpi, 4), "vwsll.vv v4, v6, v8 at m2");
  legal(opv(kWsll, 1, 8, 6, kOpi, 4), "vwsll.vv v4, v8, v6 at m2");
  legal(opv(kWsll, 1, 6, 6, kOpi, 4), "vwsll.vv v4, v6, v6 at m2");
  b.set_vtype(8, -1, 16);
  illegal_as(opv(kWsll, 1, 2, 11, kOpiX, 2), "overlap", "vwsll.vx v2, v2 at mf2");
  legal(opv(kWsll, 1, 3, 11, kOpiX, 2), "vwsll.vx v2, v3 at mf2");

  // Keep the RVV 1.0 instructions that share these funct6 values
  b.set_vtype(8, 0, 32);
  b.set_elems(2, 8, {1, 2, 3, 4});
  b.set_elems(4, 8, {0xf0, 0xff, 0xff, 0xff}, 0xff);
  b.set_elems(6, 8, {0x3c});
  Outcome out = b.run(opv(0x01, 1, 4, 6, kOpm, 8));
  check(out.rsp.kind == RSP_DONE, "vredand.vs shares funct6 000001");
  check_eq(b.elem(8, 8, 0), 0x30, "vredand.vs result");
  b.set_elems(0, 8, {0xff, 0xff, 0xff, 0xff});
  out = b.run(opv(0x14, 1, 0, 0x11, kOpm, 10));
  check_eq(b.elem(10, 8, 3), 3, "vid.v shares funct6 010100");
  out = b.run(opv(0x14, 1, 0, 0x10, kOpm, 12));
  check_eq(b.elem(12, 8, 3), 3, "viota.m shares funct6 010100");
  b.set_vtype(16, 0, 4);
  out = b.run(opv(0x12, 1, 4, 0x07, kOpm, 14));
  check(out.rsp.kind == RSP_DONE, "vsext.vf2 shares VXUNARY0");
  check_eq(b.elem(14, 16, 0), 0xfff0, "vsext.vf2 result");
  b.set_vtype(8, 0, 4);
  b.set_elems(16, 16, {0x100, 0x200, 0x300, 0x400});
  out = b.run(opv(0x35, 1, 16, 2, kOpm, 16));
  check(out.rsp.kind == RSP_DONE, "vwadd.wv shares funct6 110101");
  check_eq(b.elem(16, 16, 3), 0x404, "vwadd.wv result");
}

// AES rounds and key schedule, against FIPS 197, Advanced Encryption Standard

constexpr unsigned kAesVv = 0x28, kAesVs = 0x29, kAesKf1 = 0x22, kAesKf2 = 0x2a;
constexpr unsigned kAesDm = 0, kAesDf = 1, kAesEm = 2, kAesEf = 3, kAesZ = 7;
constexpr uint32_t kOpVectorCrypto = 0x77;

uint32_t aes(unsigned funct6, unsigned vs2, unsigned code, unsigned vd, unsigned vm = 1, unsigned funct3 = kOpm) {
  return (opv(funct6, vm, vs2, code, funct3, vd) & ~0x7fu) | kOpVectorCrypto;
}

// Round keys of the key expansions in FIPS 197, appendices A.1 and A.3,
// each as 16 bytes in memory order
const char* const kAes128Keys[11] = {
    "2b7e151628aed2a6abf7158809cf4f3c", "a0fafe1788542cb123a339392a6c7605",
    "f2c295f27a96b9435935807a7359f67f", "3d80477d4716fe3e1e237e446d7a883b",
    "ef44a541a8525b7fb671253bdb0bad00", "d4d1c6f87c839d87caf2b8bc11f915bc",
    "6d88a37a110b3efddbf98641ca0093fd", "4e54f70e5f5fc9f384a64fb24ea6dc4f",
    "ead27321b58dbad2312bf5607f8d292f", "ac7766f319fadc2128d12941575c006e",
    "d014f9a8c9ee2589e13f0cc8b6630ca6",
};

const char* const kAes256Keys[15] = {
    "603deb1015ca71be2b73aef0857d7781", "1f352c073b6108d72d9810a30914dff4",
    "9ba354118e6925afa51a8b5f2067fcde", "a8b09c1a93d194cdbe49846eb75d5b9a",
    "d59aecb85bf3c917fee94248de8ebe96", "b5a9328a2678a647983122292f6c79b3",
    "812c81addadf48ba24360af2fab8b464", "98c5bfc9bebd198e268c3ba709e04214",
    "68007bacb2df331696e939e46c518d80", "c814e20476a9fb8a5025c02d59c58239",
    "de1369676ccc5a71fa2563959674ee15", "5886ca5d2e2f31d77e0af1fa27cf73c3",
    "749c47ab18501ddae2757e4f7401905a", "cafaaae3e4d59b349adf6acebd10190d",
    "fe4890d1e6188d0b046df344706c631e",
};

// Example vectors of FIPS 197, appendices C.1 and C.3
const char* const kFipsPlain = "00112233445566778899aabbccddeeff";
const char* const kFips128Key = "000102030405060708090a0b0c0d0e0f";
const char* const kFips128Cipher = "69c4e0d86a7b0430d8cdb78070b4c55a";
const char* const kFips256Key = "000102030405060708090a0b0c0d0e0f101112131415161718191a1b1c1d1e1f";
const char* const kFips256Cipher = "8ea2b7ca516745bfeafc49904b496089";

void set_group(Bench& b, unsigned reg, unsigned group, const char* hex) {
  uint8_t data[32];
  std::memcpy(data, b.model.vreg(reg), sizeof(data));
  for (unsigned k = 0; k < 16; ++k) {
    unsigned value = 0;
    std::sscanf(hex + 2 * k, "%2x", &value);
    data[16 * group + k] = uint8_t(value);
  }
  b.model.set_vreg(reg, data);
}

std::string group_hex(const Bench& b, unsigned reg, unsigned group) {
  std::string text;
  char digits[3];
  for (unsigned k = 0; k < 16; ++k) {
    std::snprintf(digits, sizeof(digits), "%02x", b.model.vreg(reg)[16 * group + k]);
    text += digits;
  }
  return text;
}

void check_group(const Bench& b, unsigned reg, unsigned group, const std::string& want, const std::string& what) {
  std::string got = group_hex(b, reg, group);
  check(got == want, what + ": got " + got + ", want " + want);
}

void aes_done(Bench& b, uint32_t insn, const std::string& what) {
  Outcome out = b.run(insn);
  check(out.rsp.kind == RSP_DONE, what + " answers done (" + b.model.illegal_reason() + ")");
}

// Expand a key into round keys in group 0 of v10 onwards
void expand_128(Bench& b, const char* key) {
  b.set_vtype(32, 0, 4);
  set_group(b, 10, 0, key);
  for (unsigned round = 1; round <= 10; ++round) aes_done(b, aes(kAesKf1, 9 + round, round, 10 + round), "vaeskf1.vi");
}

void expand_256(Bench& b, const char* low, const char* high) {
  b.set_vtype(32, 0, 4);
  set_group(b, 10, 0, low);
  set_group(b, 11, 0, high);
  for (unsigned round = 2; round <= 14; ++round) {
    unsigned vd = 10 + round;
    b.run(opv(kMerge, 1, 0, vd - 2, kOpi, vd));
    aes_done(b, aes(kAesKf2, vd - 1, round, vd), "vaeskf2.vi");
  }
}

// One block through the cipher and back with .vs round keys
void cipher_round_trip(Bench& b, unsigned rounds, const std::string& cipher, const std::string& name) {
  set_group(b, 4, 0, kFipsPlain);
  aes_done(b, aes(kAesVs, 10, kAesZ, 4), name + " vaesz.vs");
  for (unsigned round = 1; round < rounds; ++round) aes_done(b, aes(kAesVs, 10 + round, kAesEm, 4), name + " vaesem.vs");
  aes_done(b, aes(kAesVs, 10 + rounds, kAesEf, 4), name + " vaesef.vs");
  check_group(b, 4, 0, cipher, name + " cipher");

  aes_done(b, aes(kAesVs, 10 + rounds, kAesZ, 4), name + " vaesz.vs");
  for (unsigned round = rounds - 1; round >= 1; --round)
    aes_done(b, aes(kAesVs, 10 + round, kAesDm, 4), name + " vaesdm.vs");
  aes_done(b, aes(kAesVs, 10, kAesDf, 4), name + " vaesdf.vs");
  check_group(b, 4, 0, kFipsPlain, name + " inverse cipher");
}

void test_zvkned() {
  section("AES rounds and key schedule");

  // Check the S-boxes against the examples of FIPS 197, section 5.1.1, and each other
  check_eq(aes_sbox(0x53, false), 0xed, "S-box of 0x53");
  check_eq(aes_sbox(0x00, false), 0x63, "S-box of 0x00");
  check_eq(aes_sbox(0xff, false), 0x16, "S-box of 0xff");
  check_eq(aes_sbox(0xed, true), 0x53, "inverse S-box of 0xed");
  unsigned mismatches = 0, fixed_points = 0;
  for (unsigned x = 0; x < 256; ++x) {
    mismatches += aes_sbox(aes_sbox(uint8_t(x), false), true) != x;
    fixed_points += aes_sbox(uint8_t(x), false) == x;
  }
  check_eq(mismatches, 0, "inverse S-box undoes the S-box");
  check_eq(fixed_points, 0, "S-box has no fixed point");

  // Run the two examples of the interface specification
  Bench b;
  b.set_vtype(32, 0, 4);
  set_group(b, 2, 0, kAes128Keys[0]);
  set_group(b, 8, 1, "5a5a5a5a5a5a5a5a5a5a5a5a5a5a5a5a");
  Outcome out = b.run(aes(kAesKf1, 2, 1, 8));
  check_group(b, 8, 0, kAes128Keys[1], "vaeskf1.vi round 1");
  check_eq(b.elem(8, 32, 0), 0x17fefaa0, "vaeskf1.vi round 1 element 0");
  check_group(b, 8, 1, "5a5a5a5a5a5a5a5a5a5a5a5a5a5a5a5a", "vaeskf1.vi at vl 4 keeps group 1");
  check(out.writes.size() == 1 && out.writes[0].eg == 16 && out.writes[0].be == 0xffff,
        "vaeskf1.vi at vl 4 writes EG 16 whole");
  set_group(b, 6, 0, "193de3bea0f4e22b9ac68d2ae9f84808");
  aes_done(b, aes(kAesVv, 8, kAesEm, 6), "vaesem.vv");
  check_group(b, 6, 0, "a49c7ff2689f352b6b5bea43026a5049", "vaesem.vv of FIPS 197 appendix B round 1");

  // Expand the keys of FIPS 197, appendices A.1 and A.3
  Bench k128;
  expand_128(k128, kAes128Keys[0]);
  for (unsigned round = 1; round <= 10; ++round)
    check_group(k128, 10 + round, 0, kAes128Keys[round], "AES-128 round key " + std::to_string(round));
  Bench k256;
  expand_256(k256, kAes256Keys[0], kAes256Keys[1]);
  for (unsigned round = 2; round <= 14; ++round)
    check_group(k256, 10 + round, 0, kAes256Keys[round], "AES-256 round key " + std::to_string(round));

  // Expand in place, vd = vs2, at e32 m2 over four groups, then from vstart 8
  Bench inplace;
  inplace.set_vtype(32, 1, 16);
  for (unsigned group = 0; group < 4; ++group) set_group(inplace, 8 + group / 2, group % 2, kAes128Keys[0]);
  for (unsigned round = 1; round <= 5; ++round) aes_done(inplace, aes(kAesKf1, 8, round, 8), "vaeskf1.vi in place");
  for (unsigned group = 0; group < 4; ++group)
    check_group(inplace, 8 + group / 2, group % 2, kAes128Keys[5], "vaeskf1.vi in place group " + std::to_string(group));
  inplace.set_vstart(8);
  aes_done(inplace, aes(kAesKf1, 8, 6, 8), "vaeskf1.vi from vstart 8");
  check_group(inplace, 8, 1, kAes128Keys[5], "vaeskf1.vi keeps group 1 below vstart");
  check_group(inplace, 9, 0, kAes128Keys[6], "vaeskf1.vi from vstart 8 group 2");
  check_group(inplace, 9, 1, kAes128Keys[6], "vaeskf1.vi from vstart 8 group 3");

  // Encrypt and decrypt the blocks of FIPS 197, appendices C.1 and C.3
  Bench c128;
  expand_128(c128, kFips128Key);
  cipher_round_trip(c128, 10, kFips128Cipher, "AES-128");
  Bench c256;
  expand_256(c256, kFips256Key, kFips256Key + 32);
  cipher_round_trip(c256, 14, kFips256Cipher, "AES-256");

  // Run the .vv forms over two groups, with another block in group 1
  c128.set_vtype(32, 0, 8);
  for (unsigned round = 0; round <= 10; ++round) {
    std::string key = group_hex(c128, 10 + round, 0);
    set_group(c128, 10 + round, 1, key.c_str());
  }
  set_group(c128, 4, 0, kFipsPlain);
  set_group(c128, 4, 1, kFips128Cipher);
  aes_done(c128, aes(kAesVs, 10, kAesZ, 4), "vaesz.vs two groups");
  for (unsigned round = 1; round < 10; ++round) aes_done(c128, aes(kAesVv, 10 + round, kAesEm, 4), "vaesem.vv");
  aes_done(c128, aes(kAesVv, 20, kAesEf, 4), "vaesef.vv");
  check_group(c128, 4, 0, kFips128Cipher, "vaesem.vv and vaesef.vv group 0");
  std::string second = group_hex(c128, 4, 1);
  aes_done(c128, aes(kAesVs, 20, kAesZ, 4), "vaesz.vs");
  for (unsigned round = 9; round >= 1; --round) aes_done(c128, aes(kAesVv, 10 + round, kAesDm, 4), "vaesdm.vv");
  aes_done(c128, aes(kAesVv, 10, kAesDf, 4), "vaesdf.vv");
  check_group(c128, 4, 0, kFipsPlain, "vaesdm.vv and vaesdf.vv group 0");
  check_group(c128, 4, 1, kFips128Cipher, "vaesdm.vv and vaesdf.vv group 1");
  check(second != kFips128Cipher, "group 1 was encrypted");

  // Take the key of a .vs form from group 0 of vs2 alone, for all 16 groups at m8
  Bench wide;
  wide.set_vtype(32, 3, 64);
  set_group(wide, 24, 0, kFips128Key);
  set_group(wide, 24, 1, "ffffffffffffffffffffffffffffffff");
  for (unsigned reg = 8; reg < 16; ++reg)
    for (unsigned group = 0; group < 2; ++group) set_group(wide, reg, group, kFipsPlain);
  out = wide.run(aes(kAesVs, 24, kAesZ, 8));
  check(out.writes.size() == 16 && out.writes.front().eg == 16 && out.writes.back().eg == 31,
        "vaesz.vs at m8 writes 16 EGs");
  unsigned wrong = 0;
  for (unsigned reg = 8; reg < 16; ++reg)
    for (unsigned group = 0; group < 2; ++group) wrong += group_hex(wide, reg, group) != "00102030405060708090a0b0c0d0e0f0";
  check_eq(wrong, 0, "vaesz.vs at m8 adds group 0 of vs2 to every group");

  // Start at vstart, stop at vl, keep the other groups
  wide.set_vtype(32, 3, 24);
  wide.set_vstart(8);
  out = wide.run(aes(kAesVs, 24, kAesZ, 8));
  check(out.writes.size() == 4 && out.writes.front().eg == 18 && out.writes.back().eg == 21,
        "vaesz.vs from vstart 8 to vl 24 writes EGs 18 to 21");
  check_group(wide, 8, 1, "00102030405060708090a0b0c0d0e0f0", "group below vstart kept");
  check_group(wide, 9, 0, kFipsPlain, "group 2 from vstart written");
  check_group(wide, 11, 0, "00102030405060708090a0b0c0d0e0f0", "group at vl kept");
  check_eq(wide.model.vstart(), 0, "vaesz.vs clears vstart");
  wide.set_vstart(24);
  out = wide.run(aes(kAesVs, 24, kAesEf, 8));
  check(out.rsp.kind == RSP_DONE && out.writes.empty() && wide.model.vstart() == 0,
        "vaesef.vs at vstart = vl writes nothing and clears vstart");
  wide.set_vtype(32, 3, 0);
  out = wide.run(aes(kAesKf2, 16, 3, 8));
  check(out.rsp.kind == RSP_DONE && out.writes.empty(), "vaeskf2.vi at vl 0 writes nothing");

  // Run a whole group at LMUL 1/2
  Bench half;
  half.set_vtype(32, -1, 4);
  set_group(half, 3, 0, kAes128Keys[1]);
  set_group(half, 5, 0, "193de3bea0f4e22b9ac68d2ae9f84808");
  out = half.run(aes(kAesVs, 3, kAesEm, 5));
  check_group(half, 5, 0, "a49c7ff2689f352b6b5bea43026a5049", "vaesem.vs at mf2");
  check(out.writes.size() == 1 && out.writes[0].eg == 10, "vaesem.vs at mf2 writes EG 10");

  // Fold round numbers outside each schedule's range, and ignore bit 19
  Bench fold;
  fold.set_vtype(32, 0, 4);
  set_group(fold, 2, 0, kAes128Keys[3]);
  set_group(fold, 3, 0, kAes128Keys[4]);
  const unsigned kf1_pairs[][2] = {{0, 8}, {11, 3}, {12, 4}, {13, 5}, {14, 6}, {15, 7}, {17, 1}, {26, 10}, {16, 8}};
  for (const auto& pair : kf1_pairs) {
    fold.run(aes(kAesKf1, 2, pair[0], 8));
    fold.run(aes(kAesKf1, 2, pair[1], 9));
    check(group_hex(fold, 8, 0) == group_hex(fold, 9, 0),
          "vaeskf1.vi round " + std::to_string(pair[0]) + " acts as " + std::to_string(pair[1]));
  }
  const unsigned kf2_pairs[][2] = {{0, 8}, {1, 9}, {15, 7}, {16, 8}, {17, 9}, {18, 2}, {31, 7}, {30, 14}};
  for (const auto& pair : kf2_pairs) {
    set_group(fold, 8, 0, kAes128Keys[7]);
    set_group(fold, 9, 0, kAes128Keys[7]);
    fold.run(aes(kAesKf2, 2, pair[0], 8));
    fold.run(aes(kAesKf2, 2, pair[1], 9));
    check(group_hex(fold, 8, 0) == group_hex(fold, 9, 0),
          "vaeskf2.vi round " + std::to_string(pair[0]) + " acts as " + std::to_string(pair[1]));
  }
  set_group(fold, 8, 0, kAes128Keys[7]);
  set_group(fold, 9, 0, kAes128Keys[7]);
  fold.run(aes(kAesKf2, 2, 2, 8));
  fold.run(aes(kAesKf2, 2, 3, 9));
  check(group_hex(fold, 8, 0) != group_hex(fold, 9, 0), "vaeskf2.vi rounds 2 and 3 differ");

  // Track unknown bytes: a round is unknown where the key is unknown
  Bench unknown;
  unknown.set_vtype(32, 0, 4);
  set_group(unknown, 4, 0, kFipsPlain);
  out = unknown.run(aes(kAesVs, 10, kAesEf, 4));
  check(out.writes.size() == 1 && out.writes[0].known[0] == 0 && out.writes[0].known[15] == 0,
        "vaesef.vs with an unknown key is unknown");
  set_group(unknown, 4, 0, kFipsPlain);
  set_group(unknown, 10, 0, kFips128Key);
  out = unknown.run(aes(kAesVs, 10, kAesEm, 4));
  check(out.writes.size() == 1 && out.writes[0].known[0] == 0xff && out.writes[0].known[15] == 0xff,
        "vaesem.vs with a known key is known");
  out = unknown.run(aes(kAesKf2, 12, 4, 4));
  check(out.writes.size() == 1 && out.writes[0].known[0] == 0, "vaeskf2.vi with an unknown vs2 is unknown");
}

void test_zvkned_illegal() {
  section("AES rounds, illegal cases");
  Bench b;
  for (unsigned reg = 0; reg < 32; ++reg) b.fill_reg(reg, uint8_t(0x21 + reg));

  auto illegal_as = [&](uint32_t insn, const char* reason, const std::string& what) {
    uint64_t vl = b.model.vl(), vtype = b.model.vtype(), vstart = b.model.vstart();
    uint8_t before[32 * 32];
    for (unsigned r = 0; r < 32; ++r) std::memcpy(before + 32 * r, b.model.vreg(r), 32);
    Outcome out = b.run(insn);
    check(is_illegal(out, insn), "illegal: " + what);
    check(b.model.illegal_reason() == reason, "reason of " + what + " is " + b.model.illegal_reason());
    check(b.model.vl() == vl && b.model.vtype() == vtype && b.model.vstart() == vstart, "state kept: " + what);
    check(std::memcmp(before, b.model.vreg(0), sizeof(before)) == 0, "registers kept: " + what);
    b.model.kill();
  };
  auto legal = [&](uint32_t insn, const std::string& what) {
    Outcome out = b.run(insn);
    check(out.rsp.kind == RSP_DONE, "legal: " + what + " (" + b.model.illegal_reason() + ")");
    b.model.kill();
  };

  illegal_as(aes(kAesVs, 16, kAesEm, 8), "vill", "vaesem.vs after reset");
  illegal_as(aes(kAesKf1, 16, 1, 8), "vill", "vaeskf1.vi after reset");

  // Refuse every SEW but 32 and every LMUL below 1/2
  for (unsigned sew : {8u, 16u, 64u}) {
    b.set_vtype(sew, 0, 8);
    illegal_as(aes(kAesVv, 16, kAesEf, 8), "AES SEW not 32", "vaesef.vv at e" + std::to_string(sew));
    illegal_as(aes(kAesKf2, 16, 2, 8), "AES SEW not 32", "vaeskf2.vi at e" + std::to_string(sew));
  }
  // SEW 32 at LMUL 1/4 or 1/8 exceeds ELEN, so vsetvli sets vill
  for (int lmul : {-2, -3}) {
    b.set_vtype(32, lmul, 4);
    check(b.model.vtype() >> 63, "e32 at LMUL 2^" + std::to_string(lmul) + " sets vill");
    illegal_as(aes(kAesVs, 16, kAesZ, 8), "vill", "vaesz.vs at e32 LMUL 2^" + std::to_string(lmul));
    unsigned sew = lmul == -2 ? 16 : 8;
    b.set_vtype(sew, lmul, 4);
    illegal_as(aes(kAesVv, 16, kAesDm, 8), "AES SEW not 32",
               "vaesdm.vv at e" + std::to_string(sew) + " LMUL 2^" + std::to_string(lmul));
  }

  // Refuse vm = 0, and vl or vstart off a group boundary
  b.set_vtype(32, 1, 16);
  illegal_as(aes(kAesVv, 16, kAesEm, 8, 0), "masked AES instruction", "masked vaesem.vv");
  illegal_as(aes(kAesKf1, 16, 3, 8, 0), "masked AES instruction", "masked vaeskf1.vi");
  b.set_vtype(32, 1, 6);
  illegal_as(aes(kAesVs, 16, kAesDf, 8), "vl or vstart not a multiple of 4", "vaesdf.vs at vl 6");
  b.set_vtype(32, 1, 16);
  b.set_vstart(2);
  illegal_as(aes(kAesVs, 16, kAesDf, 8), "vl or vstart not a multiple of 4", "vaesdf.vs at vstart 2");
  illegal_as(aes(kAesKf2, 16, 5, 8), "vl or vstart not a multiple of 4", "vaeskf2.vi at vstart 2");
  b.set_vstart(0);

  // Check the groups of every form
  illegal_as(aes(kAesVv, 16, kAesEm, 3), "alignment", "vaesem.vv vd v3 at m2");
  illegal_as(aes(kAesVs, 16, kAesEm, 3), "alignment", "vaesem.vs vd v3 at m2");
  illegal_as(aes(kAesVv, 17, kAesEf, 8), "alignment", "vaesef.vv vs2 v17 at m2");
  illegal_as(aes(kAesKf1, 17, 1, 8), "alignment", "vaeskf1.vi vs2 v17 at m2");
  illegal_as(aes(kAesKf2, 9, 2, 8), "alignment", "vaeskf2.vi vs2 v9 at m2");
  illegal_as(aes(kAesVs, 9, kAesZ, 8), "overlap", "vaesz.vs vs2 v9 in vd v8 at m2");
  legal(aes(kAesVs, 17, kAesZ, 8), "vaesz.vs vs2 v17 at m2, unaligned and clear of vd");
  legal(aes(kAesVs, 10, kAesEm, 8), "vaesem.vs vs2 v10 next to vd v8 at m2");
  legal(aes(kAesVv, 8, kAesEm, 8), "vaesem.vv vd = vs2");
  legal(aes(kAesKf1, 8, 4, 8), "vaeskf1.vi vd = vs2");
  legal(aes(kAesKf2, 8, 4, 8), "vaeskf2.vi vd = vs2");
  b.set_vtype(32, 0, 8);
  illegal_as(aes(kAesVs, 8, kAesEf, 8), "overlap", "vaesef.vs vs2 = vd at m1");
  legal(aes(kAesVs, 9, kAesEf, 8), "vaesef.vs vs2 v9, vd v8 at m1");
  b.set_vtype(32, 3, 64);
  illegal_as(aes(kAesVs, 13, kAesDm, 8), "overlap", "vaesdm.vs vs2 v13 in vd v8 at m8");
  illegal_as(aes(kAesVs, 15, kAesEm, 8), "overlap", "vaesem.vs vs2 v15 in vd v8 at m8");
  illegal_as(aes(kAesVv, 16, kAesEm, 12), "alignment", "vaesem.vv vd v12 at m8");
  illegal_as(aes(kAesKf2, 20, 6, 8), "alignment", "vaeskf2.vi vs2 v20 at m8");
  legal(aes(kAesVs, 16, kAesDm, 8), "vaesdm.vs vs2 v16 after vd v8 at m8");
  legal(aes(kAesVs, 7, kAesDm, 8), "vaesdm.vs vs2 v7 before vd v8 at m8");
  b.set_vtype(32, -1, 4);
  illegal_as(aes(kAesVs, 5, kAesZ, 5), "overlap", "vaesz.vs vs2 = vd at mf2");
  legal(aes(kAesVs, 6, kAesZ, 5), "vaesz.vs vs2 v6, vd v5 at mf2");
  legal(aes(kAesVv, 7, kAesDf, 5), "vaesdf.vv at mf2 with any registers");

  // Leave every other OP-VE encoding reserved
  b.set_vtype(32, 1, 16);
  for (unsigned funct3 = 0; funct3 < 8; ++funct3) {
    if (funct3 == kOpm) continue;
    illegal_as(aes(kAesVv, 16, kAesEm, 8, 1, funct3), "reserved", "vaesem.vv with funct3 " + std::to_string(funct3));
    illegal_as(aes(kAesKf1, 16, 1, 8, 1, funct3), "reserved", "vaeskf1.vi with funct3 " + std::to_string(funct3));
  }
  for (unsigned funct6 = 0; funct6 < 64; ++funct6) {
    if (funct6 == kAesVv || funct6 == kAesVs || funct6 == kAesKf1 || funct6 == kAesKf2) continue;
    illegal_as(aes(funct6, 16, kAesEm, 8), "reserved", "OP-VE funct6 " + std::to_string(funct6));
  }
  for (unsigned code = 0; code < 32; ++code) {
    if (code > kAesEf) illegal_as(aes(kAesVv, 16, code, 8), "reserved", "vaes .vv code " + std::to_string(code));
    if (code > kAesEf && code != kAesZ)
      illegal_as(aes(kAesVs, 16, code, 8), "reserved", "vaes .vs code " + std::to_string(code));
  }
  for (unsigned code = 0; code < 32; ++code) {
    legal(aes(kAesKf1, 16, code, 8), "vaeskf1.vi round " + std::to_string(code));
    legal(aes(kAesKf2, 16, code, 8), "vaeskf2.vi round " + std::to_string(code));
  }
  check_eq(b.model.vstart(), 0, "vstart stays 0 through the reserved encodings");
}

}  // namespace

// Floating point, with values worked out by hand
void fp_case(const char* name, unsigned sew, uint32_t insn, std::initializer_list<uint64_t> a,
             std::initializer_list<uint64_t> b, uint64_t scalar, unsigned dest_sew,
             std::initializer_list<uint64_t> want, uint8_t flags) {
  Bench bench;
  bench.set_vtype(sew, 0, 4);
  bench.set_elems(2, sew, a);
  bench.set_elems(4, sew, b);
  bench.fill_reg(8, 0x5a);
  bench.fill_reg(9, 0x5a);
  Outcome out = bench.run(insn, scalar);
  check(out.rsp.kind == RSP_DONE, std::string(name) + " answers done");
  check_eq(out.rsp.fflags, flags, std::string(name) + " flags");
  unsigned i = 0;
  for (uint64_t w : want) {
    check_eq(bench.elem(8, dest_sew, i), w, std::string(name) + " element " + std::to_string(i));
    ++i;
  }
}

void test_fp() {
  section("floating point");
  const uint64_t box = 0xffffffff00000000ull;

  // Arithmetic, NaN results and flags
  fp_case("vfadd.vv", 32, opv(0x00, 1, 2, 4, 1, 8), {0x3f800000, 0x40000000, 0x7f800001, 0x7f800000},
          {0x3f800000, 0x3f000000, 0x3f800000, 0xff800000}, 0, 32,
          {0x40000000, 0x40200000, 0x7fc00000, 0x7fc00000}, 0x10);
  fp_case("vfadd.vf unboxed", 32, opv(0x00, 1, 2, 10, 5, 8), {0x3f800000, 0, 0, 0}, {}, 0x3f800000, 32,
          {0x7fc00000, 0x7fc00000}, 0);
  fp_case("vfadd.vf boxed", 32, opv(0x00, 1, 2, 10, 5, 8), {0x3f800000, 0x80000000}, {}, box | 0x3f800000,
          32, {0x40000000, 0x3f800000}, 0);
  fp_case("vfdiv.vv", 64, opv(0x20, 1, 2, 4, 1, 8), {0x3ff0000000000000ull, 0x3ff0000000000000ull, 0, 0},
          {0x4008000000000000ull, 0, 0x3ff0000000000000ull, 0x3ff0000000000000ull}, 0, 64, {0x3fd5555555555555ull, 0x7ff0000000000000ull}, 0x09);
  fp_case("vfwadd.vv", 32, opv(0x30, 1, 2, 4, 1, 8), {0x3f800000, 0x00000001}, {0x3f800000, 0}, 0, 64,
          {0x4000000000000000ull, 0x36a0000000000000ull}, 0);
  fp_case("vfcvt.x.f.v", 32, opv(0x12, 1, 2, 0x01, 1, 8), {0x3fc00000, 0xbfc00000, 0x40200000, 0x4f32d05e},
          {}, 0, 32, {2, 0xfffffffe, 2, 0x7fffffff}, 0x11);
  fp_case("vfclass.v", 32, opv(0x13, 1, 2, 0x10, 1, 8), {0xff800000, 0x80000000, 0x7fc00000, 0x00000001},
          {}, 0, 32, {0x001, 0x008, 0x200, 0x020}, 0);
  fp_case("vfrec7.v", 32, opv(0x13, 1, 2, 0x05, 1, 8), {0x3f800000, 0x00000001, 0x3f800000, 0x3f800000}, {}, 0,
          32, {0x3f7f0000, 0x7f800000}, 0x05);
  fp_case("vfrsqrt7.v", 32, opv(0x13, 1, 2, 0x04, 1, 8), {0x40800000, 0xbf800000, 0x40800000, 0x40800000}, {}, 0, 32,
          {0x3eff0000, 0x7fc00000}, 0x10);
  fp_case("vfrsqrt7.v table", 32, opv(0x13, 1, 2, 0x04, 1, 8), {0x40000000, 0x3f800000, 0x407e0000, 0x3ffe0000},
          {}, 0, 32, {0x3f340000, 0x3f7f0000, 0x3f000000, 0x3f350000}, 0);
  fp_case("vfrec7.v table", 32, opv(0x13, 1, 2, 0x05, 1, 8), {0x3f800000, 0x3f810000, 0x3fc00000, 0x3fff0000},
          {}, 0, 32, {0x3f7f0000, 0x3f7d0000, 0x3f2a0000, 0x3f000000}, 0);
  fp_case("vmflt.vv", 32, opv(0x1b, 1, 2, 4, 1, 8), {0x3f800000, 0x7fc00000, 0xbf800000, 0x80000000},
          {0x40000000, 0x3f800000, 0x80000000, 0x00000000}, 0, 8, {0x55}, 0x10);

  // Reductions add in element order from vs1[0]
  Bench bench;
  bench.set_vtype(32, 0, 4);
  bench.set_elems(2, 32, {0x3f800000, 0x40000000, 0x3f000000, 0x3e800000});
  bench.set_elems(4, 32, {0x3f800000});
  bench.fill_reg(8, 0x5a);
  Outcome out = bench.run(opv(0x03, 1, 2, 4, 1, 8));
  check_eq(bench.elem(8, 32, 0), 0x40980000, "vfredosum.vs sum");
  check_eq(bench.elem(8, 32, 1), 0x5a5a5a5a, "vfredosum.vs keeps element 1");
  check_eq(out.writes.size(), 1, "vfredosum.vs writes one EG");

  // Legality: FP operand EEW, reserved frm, reduction vstart
  bench.set_vtype(16, 0, 4);
  out = bench.run(opv(0x12, 1, 2, 0x0a, 1, 8));
  check(out.rsp.kind == RSP_DONE, "vfwcvt.f.xu.v at e16 is legal");
  out = bench.run(opv(0x12, 1, 8, 0x11, 1, 2));
  check(out.rsp.kind == RSP_DONE, "vfncvt.x.f.w at e16 is legal");
  out = bench.run(opv(0x12, 1, 2, 0x03, 1, 8));
  check(out.rsp.kind == RSP_DONE, "vfcvt.f.x.v at e16 is legal");
  bench.set_vtype(8, 0, 4);
  out = bench.run(opv(0x12, 1, 2, 0x03, 1, 8));
  check(out.rsp.kind == RSP_TRAP, "vfcvt.f.x.v at e8 is illegal");
  bench.model.kill();
  bench.set_vtype(32, 0, 4);
  bench.ctx.frm = 5;
  out = bench.run(opv(0x08, 1, 2, 4, 1, 8));
  check(out.rsp.kind == RSP_TRAP && bench.model.illegal_reason() == "reserved rounding mode",
        "vfsgnj.vv with frm 5 is illegal");
  bench.model.kill();
  bench.ctx.frm = 0;
  bench.set_vstart(1);
  out = bench.run(opv(0x01, 1, 2, 4, 1, 8));
  check(out.rsp.kind == RSP_TRAP, "vfredusum.vs with vstart 1 is illegal");
}

// Runs one FP instruction on four elements of vs2 (v2, source_sew wide), vs1
// (v4) and the old destination (v8, dest_sew wide), with v0 = 0x05 and the
// rest of v8 and v9 at 0x5a
void fp_width_case(const char* name, unsigned sew, uint32_t insn, unsigned source_sew,
                   std::initializer_list<uint64_t> a, std::initializer_list<uint64_t> b,
                   std::initializer_list<uint64_t> c, uint64_t scalar, unsigned dest_sew,
                   std::initializer_list<uint64_t> want, uint8_t flags, uint8_t frm = 0) {
  Bench bench;
  bench.set_vtype(sew, 0, 4);
  bench.set_elems(2, source_sew, a);
  bench.set_elems(4, sew, b);
  bench.set_elems(8, dest_sew, c, 0x5a);
  bench.fill_reg(9, 0x5a);
  bench.set_elems(0, 8, {0x05});
  bench.ctx.frm = frm;
  Outcome out = bench.run(insn, scalar);
  check(out.rsp.kind == RSP_DONE, std::string(name) + " answers done");
  check_eq(out.rsp.fflags, flags, std::string(name) + " flags");
  unsigned i = 0;
  for (uint64_t w : want) {
    check_eq(bench.elem(8, dest_sew, i), w, std::string(name) + " element " + std::to_string(i));
    ++i;
  }
  uint64_t background = dest_sew == 64 ? 0x5a5a5a5a5a5a5a5aull : 0x5a5a5a5a5a5a5a5aull & ((1ull << dest_sew) - 1);
  check_eq(bench.elem(8, dest_sew, 4), background,
           std::string(name) + " keeps the first tail element");
}

// Checks that one encoding under a type executes, or traps as illegal
void fp_legal_case(unsigned sew, int lmul_log2, uint32_t insn, bool legal, const std::string& what) {
  Bench bench;
  bench.set_vtype(sew, lmul_log2, 4);
  Outcome out = bench.run(insn, ~0ull);
  if (legal)
    check(out.rsp.kind == RSP_DONE, what + " is legal");
  else
    check(is_illegal(out, insn), what + " is illegal");
}

void test_fp16() {
  section("binary16 and bfloat16");
  const uint64_t box16 = 0xffffffffffff0000ull;

  // Arithmetic, rounding at the binary16 range, tininess after rounding
  fp_width_case("vfadd.vv e16", 16, opv(0x00, 1, 2, 4, kOpfV, 8), 16, {0x3c00, 0x4000, 0x7c01, 0x7c00},
                {0x3c00, 0x3800, 0x3c00, 0xfc00}, {}, 0, 16, {0x4000, 0x4100, 0x7e00, 0x7e00}, 0x10);
  fp_width_case("vfmul.vv e16 overflow", 16, opv(0x24, 1, 2, 4, kOpfV, 8), 16, {0x7bff, 0x0400, 0x0001, 0x0001},
                {0x4000, 0x3800, 0x3800, 0x3e00}, {}, 0, 16, {0x7c00, 0x0200, 0x0000, 0x0002}, 0x07);
  fp_width_case("vfmul.vv e16 rtz", 16, opv(0x24, 1, 2, 4, kOpfV, 8), 16, {0x7bff, 0xfbff}, {0x4000, 0x4000},
                {}, 0, 16, {0x7bff, 0xfbff}, 0x05, 1);
  fp_width_case("vfmul.vv e16 tiny", 16, opv(0x24, 1, 2, 4, kOpfV, 8), 16, {0x3bff, 0x0400}, {0x0400, 0x3800},
                {}, 0, 16, {0x0400, 0x0200}, 0x03);
  fp_width_case("vfdiv.vv e16", 16, opv(0x20, 1, 2, 4, kOpfV, 8), 16, {0x3c00, 0x3c00, 0, 0x8000},
                {0x4200, 0, 0, 0x3c00}, {}, 0, 16, {0x3555, 0x7c00, 0x7e00, 0x8000}, 0x19);
  fp_width_case("vfsqrt.v e16", 16, opv(0x13, 1, 2, 0x00, kOpfV, 8), 16, {0x4000, 0x8000, 0xbc00, 0x7c00},
                {}, {}, 0, 16, {0x3da8, 0x8000, 0x7e00, 0x7c00}, 0x11);
  fp_width_case("vfmacc.vv e16", 16, opv(0x2c, 1, 2, 4, kOpfV, 8), 16, {0x4200, 0x3c01}, {0x4000, 0x3c01},
                {0x3c00, 0xbc00}, 0, 16, {0x4700, 0x1800}, 0x01);
  fp_width_case("vfmin.vv e16", 16, opv(0x04, 1, 2, 4, kOpfV, 8), 16, {0x7c01, 0x8000, 0x7e00, 0xbc00},
                {0x3c00, 0x0000, 0x7e00, 0x3c00}, {}, 0, 16, {0x3c00, 0x8000, 0x7e00, 0xbc00}, 0x10);
  fp_width_case("vfsgnjn.vv e16", 16, opv(0x09, 1, 2, 4, kOpfV, 8), 16, {0x3c00, 0x7c01}, {0x3c00, 0x8000},
                {}, 0, 16, {0xbc00, 0x7c01}, 0x00);
  fp_width_case("vfclass.v e16", 16, opv(0x13, 1, 2, 0x10, kOpfV, 8), 16, {0xfc00, 0x8000, 0x7e00, 0x0001},
                {}, {}, 0, 16, {0x001, 0x008, 0x200, 0x020}, 0);
  fp_width_case("vmflt.vv e16", 16, opv(0x1b, 1, 2, 4, kOpfV, 8), 16, {0x3c00, 0x7e00, 0xbc00, 0x8000},
                {0x4000, 0x3c00, 0x8000, 0x0000}, {}, 0, 8, {0x55}, 0x10);

  // Scalar operands are NaN-box checked over bits 63 to 16
  fp_width_case("vfadd.vf e16 boxed", 16, opv(0x00, 1, 2, 10, kOpfF, 8), 16, {0x3c00, 0x8000}, {}, {},
                box16 | 0x3c00, 16, {0x4000, 0x3c00}, 0);
  fp_width_case("vfadd.vf e16 unboxed", 16, opv(0x00, 1, 2, 10, kOpfF, 8), 16, {0x3c00, 0x8000}, {}, {},
                0xffffffff00003c00ull, 16, {0x7e00, 0x7e00}, 0);
  fp_width_case("vfmerge.vfm e16 unboxed", 16, opv(0x17, 0, 2, 10, kOpfF, 8), 16, {0x1111, 0x2222, 0x3333, 0x4444},
                {}, {}, 0x3c00, 16, {0x7e00, 0x2222, 0x7e00, 0x4444}, 0);
  fp_width_case("vfmv.v.f e16", 16, opv(0x17, 1, 0, 10, kOpfF, 8), 16, {}, {}, {}, box16 | 0xbc00, 16,
                {0xbc00, 0xbc00, 0xbc00, 0xbc00}, 0);
  fp_width_case("vfwadd.wf e16 unboxed", 16, opv(0x34, 1, 2, 10, kOpfF, 8), 32, {0x3f800000, 0x40000000}, {},
                {}, 0x3c00, 32, {0x7fc00000, 0x7fc00000}, 0);
  fp_width_case("vfwadd.wf e16 boxed", 16, opv(0x34, 1, 2, 10, kOpfF, 8), 32, {0x3f800000, 0x40000000}, {},
                {}, box16 | 0x3c00, 32, {0x40000000, 0x40400000}, 0);

  // Widening arithmetic rounds once, at binary32
  fp_width_case("vfwadd.vv e16", 16, opv(0x30, 1, 2, 4, kOpfV, 8), 16, {0x3c00, 0x0001, 0x7c01, 0x6800},
                {0x3c00, 0x0000, 0x3c00, 0x3c00}, {}, 0, 32, {0x40000000, 0x33800000, 0x7fc00000, 0x45001000}, 0x10);
  fp_width_case("vfwmacc.vv e16", 16, opv(0x3c, 1, 2, 4, kOpfV, 8), 16, {0x3c01, 0x7bff}, {0x3c01, 0x7bff},
                {0xbf800000, 0}, 0, 32, {0x3b001000, 0x4f7fc004}, 0);

  // Conversions at SEW 16
  fp_width_case("vfcvt.x.f.v e16", 16, opv(0x12, 1, 2, 0x01, kOpfV, 8), 16, {0x3e00, 0xbe00, 0x4100, 0x7c00},
                {}, {}, 0, 16, {2, 0xfffe, 2, 0x7fff}, 0x11);
  fp_width_case("vfcvt.f.x.v e16", 16, opv(0x12, 1, 2, 0x03, kOpfV, 8), 16, {1, 0xffff, 0x7fff, 0x0801}, {},
                {}, 0, 16, {0x3c00, 0xbc00, 0x7800, 0x6800}, 0x01);
  fp_width_case("vfcvt.f.xu.v e16", 16, opv(0x12, 1, 2, 0x02, kOpfV, 8), 16, {0xffff, 0xffe0}, {}, {}, 0, 16,
                {0x7c00, 0x7bff}, 0x05);
  fp_width_case("vfwcvt.f.f.v e16", 16, opv(0x12, 1, 2, 0x0c, kOpfV, 8), 16, {0x3c00, 0x0001, 0x7c01, 0xfc00},
                {}, {}, 0, 32, {0x3f800000, 0x33800000, 0x7fc00000, 0xff800000}, 0x10);
  fp_width_case("vfwcvt.x.f.v e16", 16, opv(0x12, 1, 2, 0x09, kOpfV, 8), 16, {0x7bff, 0xc500, 0xfc00, 0x3800},
                {}, {}, 0, 32, {0xffe0, 0xfffffffb, 0x80000000, 0}, 0x11);
  fp_width_case("vfncvt.f.f.w e16", 16, opv(0x12, 1, 2, 0x14, kOpfV, 8), 32,
                {0x3f801000, 0x477ff000, 0x33000000, 0x7f800001}, {}, {}, 0, 16, {0x3c00, 0x7c00, 0x0000, 0x7e00},
                0x17);
  fp_width_case("vfncvt.rod.f.f.w e16", 16, opv(0x12, 1, 2, 0x15, kOpfV, 8), 32,
                {0x3f801000, 0x477ff000, 0x33000000, 0x3f800000}, {}, {}, 0, 16, {0x3c01, 0x7bff, 0x0001, 0x3c00},
                0x03);
  fp_width_case("vfncvt.f.x.w e16", 16, opv(0x12, 1, 2, 0x13, kOpfV, 8), 32, {70000, 0xfffffffd, 2049, 0}, {},
                {}, 0, 16, {0x7c00, 0xc200, 0x6800, 0}, 0x05);

  // The six conversions of SEW 8
  fp_width_case("vfwcvt.f.x.v e8", 8, opv(0x12, 1, 2, 0x0b, kOpfV, 8), 8, {0x80, 0x7f, 0xff, 0}, {}, {}, 0, 16,
                {0xd800, 0x57f0, 0xbc00, 0}, 0);
  fp_width_case("vfwcvt.f.xu.v e8", 8, opv(0x12, 1, 2, 0x0a, kOpfV, 8), 8, {0x80, 0xff, 1, 0}, {}, {}, 0, 16,
                {0x5800, 0x5bf8, 0x3c00, 0}, 0);
  fp_width_case("vfncvt.x.f.w e8", 8, opv(0x12, 1, 2, 0x11, kOpfV, 8), 16, {0xc580, 0x5800, 0xd800, 0x7e00},
                {}, {}, 0, 8, {0xfa, 0x7f, 0x80, 0x7f}, 0x11);
  fp_width_case("vfncvt.xu.f.w e8", 8, opv(0x12, 1, 2, 0x10, kOpfV, 8), 16, {0x5c00, 0xbc00, 0x5bf8, 0x3e00},
                {}, {}, 0, 8, {0xff, 0x00, 0xff, 0x02}, 0x11);
  fp_width_case("vfncvt.rtz.x.f.w e8", 8, opv(0x12, 1, 2, 0x17, kOpfV, 8), 16, {0xc580, 0x57f0, 0xbc00, 0x3bff},
                {}, {}, 0, 8, {0xfb, 0x7f, 0xff, 0x00}, 0x01);
  fp_width_case("vfncvt.rtz.xu.f.w e8", 8, opv(0x12, 1, 2, 0x16, kOpfV, 8), 16, {0x5bf8, 0x3e00, 0xbe00, 0xfc00},
                {}, {}, 0, 8, {0xff, 0x01, 0x00, 0x00}, 0x11);

  // Zvfbfmin conversions
  fp_width_case("vfwcvtbf16.f.f.v", 16, opv(0x12, 1, 2, 0x0d, kOpfV, 8), 16, {0x3f80, 0x7f81, 0x0001, 0xff80},
                {}, {}, 0, 32, {0x3f800000, 0x7fc00000, 0x00010000, 0xff800000}, 0x10);
  fp_width_case("vfncvtbf16.f.f.w rne", 16, opv(0x12, 1, 2, 0x1d, kOpfV, 8), 32,
                {0x3f808000, 0x3f818000, 0x7f800001, 0x7f7fffff}, {}, {}, 0, 16, {0x3f80, 0x3f82, 0x7fc0, 0x7f80},
                0x15);
  fp_width_case("vfncvtbf16.f.f.w rtz", 16, opv(0x12, 1, 2, 0x1d, kOpfV, 8), 32,
                {0x3f808000, 0x3f818000, 0x00000001, 0x7f7fffff}, {}, {}, 0, 16, {0x3f80, 0x3f81, 0x0000, 0x7f7f},
                0x03, 1);

  // Estimates with the binary16 exponent range
  fp_width_case("vfrec7.v e16", 16, opv(0x13, 1, 2, 0x05, kOpfV, 8), 16, {0x3c00, 0x0200, 0x0001, 0x7800}, {},
                {}, 0, 16, {0x3bf8, 0x77f8, 0x7c00, 0x01fe}, 0x05);
  fp_width_case("vfrec7.v e16 rtz", 16, opv(0x13, 1, 2, 0x05, kOpfV, 8), 16, {0x8001, 0x7400, 0x7bff, 0x3800}, {},
                {}, 0, 16, {0xfbff, 0x03fc, 0x0100, 0x3ff8}, 0x05, 1);
  fp_width_case("vfrsqrt7.v e16", 16, opv(0x13, 1, 2, 0x04, kOpfV, 8), 16, {0x3c00, 0x4400, 0x0001, 0xbc00}, {},
                {}, 0, 16, {0x3bf8, 0x37f8, 0x6bf8, 0x7e00}, 0x10);

  // Reductions: binary16 sums round at each step, widening ones at binary32
  Bench bench;
  bench.set_vtype(16, 0, 4);
  bench.set_elems(2, 16, {0x3c00, 0x4000, 0x3800, 0x3400});
  bench.set_elems(4, 16, {0x3c00});
  bench.fill_reg(8, 0x5a);
  Outcome out = bench.run(opv(0x03, 1, 2, 4, kOpfV, 8));
  check_eq(bench.elem(8, 16, 0), 0x44c0, "vfredosum.vs e16 sum");
  check_eq(bench.elem(8, 16, 1), 0x5a5a, "vfredosum.vs e16 keeps element 1");
  bench.set_elems(2, 16, {0x6800, 0x3c00, 0x3c00, 0xe800});
  bench.set_elems(4, 16, {0x0000});
  out = bench.run(opv(0x01, 1, 2, 4, kOpfV, 8));
  check(out.rsp.fflags == 0x01 && bench.elem(8, 16, 0) == 0x0000, "vfredusum.vs e16 rounds each step");
  bench.set_elems(4, 32, {0x00000000});
  out = bench.run(opv(0x33, 1, 2, 4, kOpfV, 8));
  check(out.rsp.fflags == 0 && bench.elem(8, 32, 0) == 0x40000000, "vfwredosum.vs e16 adds in binary32");
  bench.set_elems(2, 16, {0x7c01, 0x3c00, 0x4000, 0x3800});
  bench.set_elems(4, 16, {0x3c00});
  out = bench.run(opv(0x05, 1, 2, 4, kOpfV, 8));
  check(out.rsp.fflags == 0x10 && bench.elem(8, 16, 0) == 0x3800, "vfredmin.vs e16 skips a signaling NaN");

  // Scalar moves and slides at SEW 16
  bench.set_elems(2, 16, {0x3c00, 0x4000});
  out = bench.run(opv(0x10, 1, 2, 0, kOpfV, 5));
  check(out.rsp.kind == RSP_SCALAR && out.rsp.scalar == 0xffffffffffff3c00ull, "vfmv.f.s e16 sets bits 63 to 16");
  bench.run(opv(0x10, 1, 0, 0, kOpfF, 8), 0xffffffff0000bc00ull);
  check_eq(bench.elem(8, 16, 0), 0x7e00, "vfmv.s.f e16 of a bad NaN box");
  bench.run(opv(0x10, 1, 0, 0, kOpfF, 8), box16 | 0xbc00);
  check_eq(bench.elem(8, 16, 0), 0xbc00, "vfmv.s.f e16");
  bench.run(opv(0x0f, 1, 2, 0, kOpfF, 8), box16 | 0x4200);
  check(bench.elem(8, 16, 0) == 0x4000 && bench.elem(8, 16, 3) == 0x4200, "vfslide1down.vf e16");

  // Legality at SEW 8, 16 and 64
  fp_legal_case(8, 0, opv(0x00, 1, 2, 4, kOpfV, 8), false, "vfadd.vv at e8");
  fp_legal_case(8, 0, opv(0x12, 1, 2, 0x0c, kOpfV, 8), false, "vfwcvt.f.f.v at e8");
  fp_legal_case(8, 0, opv(0x12, 1, 2, 0x09, kOpfV, 8), false, "vfwcvt.x.f.v at e8");
  fp_legal_case(8, 0, opv(0x12, 1, 2, 0x13, kOpfV, 8), false, "vfncvt.f.x.w at e8");
  fp_legal_case(8, 0, opv(0x12, 1, 2, 0x14, kOpfV, 8), false, "vfncvt.f.f.w at e8");
  fp_legal_case(8, 0, opv(0x12, 1, 2, 0x0d, kOpfV, 8), false, "vfwcvtbf16.f.f.v at e8");
  fp_legal_case(8, 0, opv(0x10, 1, 2, 0, kOpfV, 5), false, "vfmv.f.s at e8");
  fp_legal_case(8, -3, opv(0x12, 1, 2, 0x0b, kOpfV, 8), true, "vfwcvt.f.x.v at e8 mf8");
  fp_legal_case(8, 2, opv(0x12, 1, 8, 0x16, kOpfV, 4), true, "vfncvt.rtz.xu.f.w at e8 m4");
  fp_legal_case(8, 3, opv(0x12, 1, 8, 0x11, kOpfV, 0), false, "vfncvt.x.f.w at e8 m8");
  fp_legal_case(16, -2, opv(0x30, 1, 2, 4, kOpfV, 8), true, "vfwadd.vv at e16 mf4");
  fp_legal_case(16, 0, opv(0x12, 1, 2, 0x15, kOpfV, 8), true, "vfncvt.rod.f.f.w at e16");
  fp_legal_case(32, 0, opv(0x12, 1, 2, 0x0d, kOpfV, 8), false, "vfwcvtbf16.f.f.v at e32");
  fp_legal_case(32, 0, opv(0x12, 1, 2, 0x1d, kOpfV, 8), false, "vfncvtbf16.f.f.w at e32");
  fp_legal_case(64, 0, opv(0x12, 1, 2, 0x1d, kOpfV, 8), false, "vfncvtbf16.f.f.w at e64");
  fp_legal_case(64, 0, opv(0x30, 1, 2, 4, kOpfV, 8), false, "vfwadd.vv at e64");
  fp_legal_case(64, 0, opv(0x12, 1, 2, 0x0c, kOpfV, 8), false, "vfwcvt.f.f.v at e64");
  fp_legal_case(64, 0, opv(0x33, 1, 2, 4, kOpfV, 8), false, "vfwredosum.vs at e64");
  fp_legal_case(16, 0, opv(0x12, 1, 2, 0x1d, kOpfV, 3), false, "vfncvtbf16.f.f.w with vd inside the low half");
  fp_legal_case(16, 0, opv(0x12, 1, 2, 0x1d, kOpfV, 2), true, "vfncvtbf16.f.f.w with vd = vs2");
}

// Request numbers of the listed accesses under both readings of a crossing segment
void check_requests(const Outcome& out, std::initializer_list<size_t> indices,
                    std::initializer_list<uint32_t> split, std::initializer_list<uint32_t> alone,
                    const std::string& what) {
  bool ok = true;
  auto split_want = split.begin();
  auto alone_want = alone.begin();
  for (size_t index : indices) {
    ok = ok && index < out.accesses.size() && out.accesses[index].request == *split_want++ &&
         out.accesses[index].request_alone == *alone_want++;
  }
  check(ok, what);
}

void test_coalescing() {
  section("line requests of coalesced accesses");
  PlainBench b;

  // Rows of 48 bytes from 0x403c, with segments 1 and 22 crossing a line
  b.set_vtype(8, 0, 32);
  Outcome out = b.run(vlseg(3, 8, 8), 0x403c);
  check_eq(out.accesses.size(), 96, "vlseg3e8 reads 32 segments");
  check_requests(out, {0, 3, 4, 47, 48, 68, 69, 95}, {0, 0, 1, 1, 2, 3, 3, 3},
                 {0, 1, 2, 3, 4, 6, 7, 7}, "vlseg3e8 splits rows and lines");

  // Stride -4 merges within an aligned beat and a row
  b.set_vtype(32, 0, 8);
  out = b.run(vlse(32, 8, kStrideReg), 0x4104, uint64_t(-4));
  check_requests(out, {0, 4, 8, 12, 16, 20, 24, 28}, {0, 0, 1, 1, 2, 2, 3, 3},
                 {0, 0, 1, 1, 2, 2, 3, 3}, "vlse32 stride -4 pairs by beat");

  // Pitches of three and four elements merge, one element and nine never
  b.set_vtype(16, 0, 8);
  out = b.run(vlse(16, 8, kStrideReg, 1, 1), 0x4000, 8);
  check_requests(out, {0, 31}, {0, 0}, {0, 0}, "vlsseg2e16 stride 8 is one request");
  out = b.run(vlse(16, 8, kStrideReg, 1, 1), 0x4000, 6);
  check_requests(out, {0, 31}, {0, 0}, {0, 0}, "vlsseg2e16 stride 6 is one request");
  out = b.run(vlse(16, 8, kStrideReg, 1, 1), 0x4000, 2);
  check_requests(out, {0, 3, 4, 31}, {0, 0, 1, 7}, {0, 0, 1, 7}, "vlsseg2e16 stride 2 never merges");
  out = b.run(vlse(16, 8, kStrideReg), 0x4000, 18);
  check_requests(out, {0, 2, 14}, {0, 1, 7}, {0, 1, 7}, "vlse16 stride 18 never merges");
  out = b.run(vlse(16, 8, 0), 0x4000, 0);
  check_requests(out, {0, 2, 14}, {0, 1, 7}, {0, 1, 7}, "vlse16 with x0 never merges");

  // Indices that step by nf x EEW merge until one does not
  b.set_vtype(16, 0, 5);
  b.set_elems(4, 8, {0, 4, 8, 20, 24});
  out = b.run(vlxei(false, 8, 10, 4, 1, 1), 0x4000);
  check_requests(out, {0, 4, 8, 12, 16}, {0, 0, 0, 1, 1}, {0, 0, 0, 1, 1},
                 "vluxseg2ei8 breaks the run at index 20");

  // Masked-off segments leave gaps in one request
  b.set_vtype(8, 0, 8);
  b.set_elems(0, 8, {0x25});
  out = b.run(vlseg(2, 8, 8, 0), 0x4000);
  check_eq(out.accesses.size(), 6, "three active segments");
  check_requests(out, {0, 2, 4}, {0, 0, 0}, {0, 0, 0}, "gaps stay in one request");

  // A plain unit-stride load takes one request per line
  b.set_vtype(8, 0, 32);
  out = b.run(vle(8, 8), 0x4030);
  check_requests(out, {0, 15, 16, 31}, {0, 0, 1, 1}, {0, 0, 1, 1}, "vle8 by line");

  // Split a misaligned word at the line it crosses
  b.set_vtype(32, 0, 4);
  out = b.run(vle(32, 8), 0x403e);
  check_requests(out, {0, 1, 2, 15}, {0, 0, 1, 1}, {0, 0, 1, 1}, "vle32 from 0x403e splits element 0");

  // Keep stride -4 from a misaligned base out of the reversed merge
  b.set_vtype(32, 0, 8);
  out = b.run(vlse(32, 8, kStrideReg), 0x4106, uint64_t(-4));
  check_requests(out, {0, 4, 8, 10, 12}, {0, 1, 2, 3, 4}, {0, 1, 2, 3, 4},
                 "vlse32 stride -4 from 0x4106 takes a request per element and line");

  // Merge a pitch from a misaligned base, with field 1 of segment 0 crossing a line
  b.set_vtype(16, 0, 8);
  out = b.run(vlse(16, 8, kStrideReg, 1, 1), 0x403d, 8);
  check_requests(out, {0, 2, 3, 4, 31}, {0, 0, 1, 1, 1}, {0, 0, 1, 2, 2},
                 "vlsseg2e16 stride 8 from 0x403d");

  // Give an indexed element a request in each line it touches
  b.set_vtype(64, 0, 2);
  b.set_elems(4, 8, {0x3d, 0x07});
  out = b.run(vlxei(true, 8, 8, 4), 0x4000);
  check_requests(out, {0, 2, 3, 7, 8}, {0, 0, 1, 1, 2}, {0, 0, 1, 1, 2}, "vloxei8 at e64 across a line");
}

// Prefetch CSR and training table
struct PrefetchBench : Bench {
  Outcome csr(unsigned funct3, unsigned rs1, uint64_t value = 0) {
    return run(csr_insn(funct3, kKdypf, rs1, 1), value);
  }

  // Train with one load and check its lines
  void load(uint32_t insn, uint64_t base, std::initializer_list<uint64_t> lines, const std::string& what,
            unsigned skipped = 0) {
    Outcome out = run(insn, base, 0);
    check(out.trains, what + " trains");
    std::vector<uint64_t> seen;
    for (const PrefetchLine& line : out.training.lines) seen.push_back(line.va);
    check(seen == std::vector<uint64_t>(lines), what + " lines");
    check_eq(out.training.skipped, skipped, what + " skipped lines");
  }
};

void test_prefetch_csr() {
  section("prefetch CSR");
  PrefetchBench b;

  Outcome out = b.csr(kCsrrs, 0);
  check(out.rsp.kind == RSP_SCALAR, "kdypf read answers a scalar");
  check_eq(out.rsp.scalar, 0x60, "kdypf reset value");
  check(!out.prefetch_flush, "a read does not flush");

  // Write every field, out of range and with reserved bits set
  b.set_vstart(6);
  out = b.csr(kCsrrw, 11, ~0ull);
  check_eq(out.rsp.scalar, 0x60, "csrrw old value");
  check(out.prefetch_flush, "a write flushes");
  check_eq(b.model.kdypf(), 0x147, "all ones: SIZE 40 and no base");
  check_eq(b.model.vstart(), 6, "kdypf access leaves vstart alone");
  b.csr(kCsrrw, 11, 0xABCDEF10A1ull);
  check_eq(b.model.kdypf(), 0xABCDE000A1ull, "SIZE 20 clears base bits 19:12");
  b.csr(kCsrrw, 11, 0x5E29);
  check_eq(b.model.kdypf(), 0x5061, "SIZE 5 reads 12, bits 11:9 ignored");
  b.csr(kCsrrw, 11, 0xFFFFFF0000000001ull);
  check_eq(b.model.kdypf(), 0x61, "bits 63:40 ignored");

  // Set and clear bits from the legal old value
  b.csr(kCsrrw, 11, 0x5061);
  out = b.csr(kCsrrs, 11, 0x6);
  check_eq(out.rsp.scalar, 0x5061, "csrrs old value");
  check_eq(b.model.kdypf(), 0x5067, "csrrs sets DIST");
  out = b.csr(kCsrrc, 11, 0x1);
  check_eq(b.model.kdypf(), 0x5066, "csrrc clears EN");
  out = b.csr(kCsrrs, 0, ~0ull);
  check(!out.prefetch_flush, "csrrs x0 does not write");
  check_eq(b.model.kdypf(), 0x5066, "csrrs x0 keeps the value");
  out = b.csr(kCsrrs, 11, 0);
  check(out.prefetch_flush, "csrrs of zero from a register still writes");

  // Immediate forms take uimm5
  out = b.csr(kCsrrwi, 0x1F);
  check_eq(out.rsp.scalar, 0x5066, "csrrwi old value");
  check_eq(b.model.kdypf(), 0x67, "csrrwi 31: SIZE 3 reads 12");
  b.csr(kCsrrsi, 0x10);
  check_eq(b.model.kdypf(), 0x77, "csrrsi reaches SIZE 14");
  b.csr(kCsrrci, 0x04);
  check_eq(b.model.kdypf(), 0x73, "csrrci clears a DIST bit");
  out = b.csr(kCsrrci, 0);
  check(!out.prefetch_flush && out.rsp.scalar == 0x73, "csrrci 0 reads only");

  // Accept the access under any data privilege
  b.ctx.priv = 0;
  out = b.csr(kCsrrw, 11, 0x141);
  check(out.rsp.kind == RSP_SCALAR && b.model.kdypf() == 0x141, "U data privilege still writes");
  b.ctx.priv = 3;

  // Region test
  check(kdypf_in_region(0x147, 0xFFFFFFFFC0ull), "SIZE 40 holds all of memory");
  check(!kdypf_in_region(0x147, 1ull << 40), "nothing at or above 2^40");
  check(kdypf_in_region(0xABCDE000A1ull, 0xABCDEFFFC0ull), "top line of a 1 MB region");
  check(!kdypf_in_region(0xABCDE000A1ull, 0xABCDF00000ull), "line past a 1 MB region");
  check(!kdypf_in_region(0xABCDE000A1ull, 0xABCDDFFFC0ull), "line below a 1 MB region");
  b.model.reset();
  check_eq(b.model.kdypf(), 0x60, "reset value again");
}

void test_prefetch_training() {
  section("prefetch training");
  PrefetchBench b;

  // Stay untrained while disabled
  b.set_vtype(32, 0, 8);
  Outcome out = b.run(vle(32, 1), 0x10000);
  check(!out.trains, "no training while EN is clear");

  // Learn a stride of 256 at D = 2
  b.csr(kCsrrw, 11, 0x143);
  out = b.run(vle(32, 1), 0x10000);
  check(out.trains && !out.training.hit && out.training.lines.empty(), "first execution allocates");
  check_eq(out.training.length, 32, "footprint of vle32 at vl 8");
  out = b.run(vle(32, 1), 0x10100);
  check(out.training.hit && out.training.confidence == 1 && out.training.lines.empty(), "second records the stride");
  b.load(vle(32, 1), 0x10200, {0x10300, 0x10400}, "first confident load");
  b.load(vle(32, 1), 0x10300, {0x10500}, "steady load");
  b.load(vle(32, 1), 0x10400, {0x10600}, "next steady load");

  // Change the stride, then confirm the new one
  out = b.run(vle(32, 1), 0x10480);
  check(out.training.lines.empty() && out.training.confidence == 1, "new stride clears confidence");
  b.load(vle(32, 1), 0x10500, {0x10580, 0x10600}, "confident again at 128");

  // Skip lines of the own footprint, of the target below and of the last target
  b.csr(kCsrrw, 11, 0x143);
  b.set_vtype(8, 2, 100);
  b.run(vle(8, 4), 0x20010);
  b.run(vle(8, 4), 0x20038);
  b.load(vle(8, 4), 0x20060, {0x20100}, "overlapping footprints", 4);
  b.load(vle(8, 4), 0x20088, {}, "steady target already covered", 2);
  b.load(vle(8, 4), 0x200B0, {0x20140}, "steady target past the last", 1);

  // A negative stride at D = 1
  b.csr(kCsrrw, 11, 0x141);
  b.set_vtype(32, 0, 8);
  b.run(vle(32, 1), 0x30400);
  b.run(vle(32, 1), 0x30300);
  b.load(vle(32, 1), 0x30200, {0x30100}, "negative stride");
  b.load(vle(32, 1), 0x30100, {0x30000}, "negative stride steady");

  // A zero stride and a stride of 32 KB clear the confidence
  out = b.run(vle(32, 1), 0x30100);
  check(out.training.lines.empty() && out.training.confidence == 0, "zero stride");
  b.run(vle(32, 1), 0x30100 + 0x8000);
  out = b.run(vle(32, 1), 0x30100 + 0x10000);
  check(out.training.confidence == 0 && out.training.lines.empty(), "stride of 32 KB");
  b.run(vle(32, 1), 0x30100 + 0x10000 - 0x7FFF);
  out = b.run(vle(32, 1), 0x30100 + 0x10000 - 2 * 0x7FFF);
  check(out.training.lines.size() == 1 && out.training.first_confident, "stride of -32767 is learned");

  // Round-robin replacement
  b.csr(kCsrrw, 11, 0x141);
  for (unsigned reg = 1; reg <= 5; ++reg) b.run(vle(32, reg), 0x40000);
  out = b.run(vle(32, 1), 0x40100);
  check(!out.training.hit, "fifth word evicts the first");
  out = b.run(vle(32, 5), 0x40100);
  check(out.training.hit, "fifth word still held");

  // Every flush empties the table
  b.run(vle(32, 5), 0x40200);
  b.csr(kCsrrs, 0);
  out = b.run(vle(32, 5), 0x40300);
  check(out.training.hit, "a read does not flush");
  b.run(0x12000073);
  out = b.run(vle(32, 5), 0x40400);
  check(!out.training.hit, "sfence.vma flushes");
  b.csr(kCsrrs, 11, 0);
  out = b.run(vle(32, 5), 0x40500);
  check(!out.training.hit, "a write of the same value flushes");

  // Footprints of the other unit-stride forms
  b.set_vtype(16, 0, 5);
  out = b.run(vlseg(3, 16, 4), 0x50000);
  check(out.trains && out.training.length == 30, "vlseg3e16 at vl 5 covers 30 bytes");
  out = b.run(vlre(2, 8, 4), 0x50000);
  check(out.trains && out.training.length == 64, "vl2re8 covers 64 bytes");
  b.set_vtype(8, 0, 20);
  out = b.run(vlm(4), 0x50000);
  check(out.trains && out.training.length == 3, "vlm.v at vl 20 covers 3 bytes");

  // Strided, indexed, stores and empty loads never train
  out = b.run(vlse(8, 4, kStrideReg), 0x50000, 64);
  check(!out.trains, "strided load");
  out = b.run(vlxei(false, 8, 4, 8), 0x50000);
  check(!out.trains, "indexed load");
  out = b.run(vse(8, 4), 0x50000);
  check(!out.trains, "store");
  b.set_vtype(8, 0, 0);
  out = b.run(vle(8, 4), 0x50000);
  check(!out.trains, "vl = 0");
  b.set_vtype(8, 0, 4);
  b.set_vstart(4);
  out = b.run(vle(8, 4), 0x50000);
  check(!out.trains, "vstart = vl");

  // Train with the trimmed vl and the load's context, never after a trap
  b.ctx.xlate = true;
  b.ctx.priv = 1;
  b.ctx.asid = 7;
  b.ctx.sum = true;
  b.pt.map(0x1000, 0x80001000, PAGE_4K, true, true, false, false, true, true);
  b.set_vtype(32, 0, 8);
  out = b.run(vleff(32, 4), 0x1FF0);
  check(out.trains && out.training.length == 16, "trimmed fault-only-first covers 4 elements");
  check(out.training.context.priv == 1 && out.training.context.asid == 7 && out.training.context.sum &&
            out.training.context.xlate,
        "training context");
  b.set_vtype(32, 0, 8);
  out = b.run(vle(32, 4), 0x1FF0);
  check(out.rsp.kind == RSP_TRAP && !out.trains, "a load that traps does not train");
}

int main() {
  test_vset();
  test_csr();
  test_illegal();
  test_two_eews();
  test_arithmetic();
  test_carry();
  test_masking();
  test_extend();
  test_known_bits();
  test_memory_and_pages();
  test_unit_stride();
  test_faults();
  test_whole_and_mask();
  test_strided();
  test_indexed();
  test_segment();
  test_segment_faults();
  test_coalescing();
  test_prefetch_csr();
  test_prefetch_training();
  test_misaligned();
  test_access_sweep();
  test_misaligned_sweep();
  test_fp();
  test_fp16();
  test_random_sweep();
  test_fixed_point();
  test_multiply_divide();
  test_widening();
  test_reductions();
  test_permutes();
  test_mask_unit();
  test_scalar_moves();
  test_exhaustive_e8();
  test_zvbb();
  test_zvbb_illegal();
  test_zvkned();
  test_zvkned_illegal();
  section(nullptr);

  std::printf("%d checks, %d failures\n", checks, failures);
  return failures ? 1 : 0;
}
