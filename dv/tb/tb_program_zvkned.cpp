// AES programs
#include <cstdio>
#include <string>
#include <vector>

#include "kdy_model.h"
#include "tb_program.h"

namespace tb {

namespace {

using enc::OPIVI;
using enc::OPIVV;
using enc::OPMVV;
using enc::OPMVX;

// funct6 and bits 19 to 15 of the OP-VE encodings
constexpr unsigned AES_VV = 0x28, AES_VS = 0x29, AES_KF1 = 0x22, AES_KF2 = 0x2A;
constexpr unsigned AES_DM = 0, AES_DF = 1, AES_EM = 2, AES_EF = 3, AES_Z = 7;
constexpr uint32_t OPCODE_VECTOR_CRYPTO = 0x77;

constexpr unsigned VMV = 0x17, VSLIDE1DOWN = 0x0F;
constexpr unsigned MF8 = 5, MF4 = 6, MF2 = 7, M1 = 0, M2 = 1, M4 = 2, M8 = 3;
constexpr Verdict LEGAL = Verdict::LEGAL, ILLEGAL = Verdict::ILLEGAL;

constexpr uint64_t BLOCK_BASE = PLAIN_BASE + 0x50000ull;
constexpr uint64_t RESULT_BASE = PLAIN_BASE + 0x58000ull;
constexpr uint64_t STATE_BASE = PLAIN_BASE + 0x60000ull;
constexpr uint64_t STATE_SIZE = 0x8000ull;
constexpr unsigned SCRATCH = 31;

struct Form {
  const char* name;
  unsigned funct6;
  unsigned code;
};

const Form kForms[] = {
    {"vaesdm.vv", AES_VV, AES_DM}, {"vaesdf.vv", AES_VV, AES_DF}, {"vaesem.vv", AES_VV, AES_EM},
    {"vaesef.vv", AES_VV, AES_EF}, {"vaesdm.vs", AES_VS, AES_DM}, {"vaesdf.vs", AES_VS, AES_DF},
    {"vaesem.vs", AES_VS, AES_EM}, {"vaesef.vs", AES_VS, AES_EF}, {"vaesz.vs", AES_VS, AES_Z},
    {"vaeskf1.vi", AES_KF1, 0},    {"vaeskf2.vi", AES_KF2, 0},
};

bool scalar_key(const Form& form) { return form.funct6 == AES_VS; }
bool key_schedule(const Form& form) { return form.funct6 == AES_KF1 || form.funct6 == AES_KF2; }

uint32_t aes_insn(unsigned funct6, unsigned vs2, unsigned code, unsigned vd, bool masked = false,
                  unsigned funct3 = OPMVV) {
  return (enc::op(funct6, masked, vs2, code, funct3, vd) & ~0x7Fu) | OPCODE_VECTOR_CRYPTO;
}

Step& aes(Builder& b, unsigned funct6, unsigned vs2, unsigned code, unsigned vd) {
  return b.emit(aes_insn(funct6, vs2, code, vd));
}

unsigned regs_of(unsigned lmul_code) { return lmul_code < 4 ? 1u << lmul_code : 1u; }

uint64_t vlmax_of(unsigned lmul_code) { return lmul_code < 4 ? 8u << lmul_code : 8u >> (8 - lmul_code); }

void read_state(Builder& b) {
  b.csr_read(csr_number::VSTART);
  b.csr_read(csr_number::VL);
  b.csr_read(csr_number::VTYPE);
}

// A 128-bit value from FIPS 197, written as its 16 bytes in memory order
struct Block {
  const char* hex;

  uint8_t byte(unsigned index) const {
    unsigned value = 0;
    std::sscanf(hex + 2 * index, "%2x", &value);
    return static_cast<uint8_t>(value);
  }
  uint64_t half(unsigned which) const {
    uint64_t value = 0;
    for (unsigned k = 0; k < 8; ++k) value |= static_cast<uint64_t>(byte(8 * which + k)) << (8 * k);
    return value;
  }
};

// FIPS 197, Advanced Encryption Standard, appendix C.1 (AES-128) and C.3
// (AES-256): plaintext, cipher key and ciphertext
const Block kPlaintext{"00112233445566778899aabbccddeeff"};
const Block kKey128{"000102030405060708090a0b0c0d0e0f"};
const Block kCipher128{"69c4e0d86a7b0430d8cdb78070b4c55a"};
const Block kKey256Low{"000102030405060708090a0b0c0d0e0f"};
const Block kKey256High{"101112131415161718191a1b1c1d1e1f"};
const Block kCipher256{"8ea2b7ca516745bfeafc49904b496089"};

// FIPS 197, appendix A.1 and A.3: the cipher keys and the last round keys
// of their expansions (w[40] to w[43] and w[56] to w[59])
const Block kExpansion128Key{"2b7e151628aed2a6abf7158809cf4f3c"};
const Block kExpansion128Last{"d014f9a8c9ee2589e13f0cc8b6630ca6"};
const Block kExpansion256Low{"603deb1015ca71be2b73aef0857d7781"};
const Block kExpansion256High{"1f352c073b6108d72d9810a30914dff4"};
const Block kExpansion256Last{"fe4890d1e6188d0b046df344706c631e"};

// Write a block into group 0 of a register at e64
void put_block(Builder& b, unsigned reg, const Block& block) {
  b.set(64, M1, 2);
  b.emit(enc::op(VSLIDE1DOWN, false, reg, 11, OPMVX, SCRATCH), block.half(0));
  b.emit(enc::op(VSLIDE1DOWN, false, SCRATCH, 11, OPMVX, reg), block.half(1));
}

// Round key r sits in group 0 of its own register, clear of the state in
// v8 to v15 and of the replicated key in v16 to v23
unsigned key_reg(unsigned round) { return round < 8 ? round : 16 + round; }

void expand_128(Builder& b, const Block& key) {
  put_block(b, key_reg(0), key);
  b.set(32, M1, 4);
  for (unsigned round = 1; round <= 10; ++round) aes(b, AES_KF1, key_reg(round - 1), round, key_reg(round));
}

// vaeskf2.vi reads the round key two back from vd, so copy it there first
void expand_256(Builder& b, const Block& low, const Block& high) {
  put_block(b, key_reg(0), low);
  put_block(b, key_reg(1), high);
  b.set(32, M1, 4);
  for (unsigned round = 2; round <= 14; ++round) {
    b.emit(enc::op(VMV, false, 0, key_reg(round - 2), OPIVV, key_reg(round)));
    aes(b, AES_KF2, key_reg(round - 1), round, key_reg(round));
  }
}

// Copy round key r into every group of v16 to v23
void replicate_key(Builder& b, unsigned round) {
  b.emit(enc::op(VMV, false, 0, 0, OPIVI, 16));
  aes(b, AES_VS, key_reg(round), AES_Z, 16);
}

void encrypt_vs(Builder& b, unsigned rounds) {
  aes(b, AES_VS, key_reg(0), AES_Z, 8);
  for (unsigned round = 1; round < rounds; ++round) aes(b, AES_VS, key_reg(round), AES_EM, 8);
  aes(b, AES_VS, key_reg(rounds), AES_EF, 8);
}

// Zvkned's vaesdm adds the key before InvMixColumns, which is the order of
// the straight inverse cipher, so the encryption round keys serve unchanged
void decrypt_vs(Builder& b, unsigned rounds) {
  aes(b, AES_VS, key_reg(rounds), AES_Z, 8);
  for (unsigned round = rounds - 1; round >= 1; --round) aes(b, AES_VS, key_reg(round), AES_DM, 8);
  aes(b, AES_VS, key_reg(0), AES_DF, 8);
}

void decrypt_vv(Builder& b, unsigned rounds) {
  aes(b, AES_VS, key_reg(rounds), AES_Z, 8);
  for (unsigned round = rounds - 1; round >= 1; --round) {
    replicate_key(b, round);
    aes(b, AES_VV, 16, AES_DM, 8);
  }
  replicate_key(b, 0);
  aes(b, AES_VV, 16, AES_DF, 8);
}

// Encrypt with the .vv forms while the key schedule runs at m8 beside the
// state, in v16 to v23 and, for AES-256, v24 to v31
void encrypt_vv_128(Builder& b) {
  replicate_key(b, 0);
  aes(b, AES_VS, key_reg(0), AES_Z, 8);
  for (unsigned round = 1; round <= 10; ++round) {
    aes(b, AES_KF1, 16, round, 16);
    aes(b, AES_VV, 16, round < 10 ? AES_EM : AES_EF, 8);
  }
}

void encrypt_vv_256(Builder& b) {
  replicate_key(b, 0);
  b.emit(enc::op(VMV, false, 0, 0, OPIVI, 24));
  aes(b, AES_VS, key_reg(1), AES_Z, 24);
  aes(b, AES_VS, key_reg(0), AES_Z, 8);
  aes(b, AES_VV, 24, AES_EM, 8);
  for (unsigned round = 2; round <= 14; ++round) {
    unsigned older = round % 2 ? 24 : 16, newer = round % 2 ? 16 : 24;
    aes(b, AES_KF2, newer, round, older);
    aes(b, AES_VV, older, round < 14 ? AES_EM : AES_EF, 8);
  }
}

// 16 blocks at e32 m8: the FIPS plaintext in group 0 and blocks of the
// memory fill in the others
void load_blocks(Builder& b, uint64_t base) {
  b.set(32, M8, 64);
  b.unit_load(32, 8, base, false);
  put_block(b, 8, kPlaintext);
  b.set(32, M8, 64);
}

struct Expected {
  uint64_t address;
  Block block;
  std::string what;
};

// Replays the program on a model of its own and checks the typed-in blocks
// where the program stored them. The harness holds the design's memory to
// the model's, so this also checks the design's stores.
std::string check_stores(const Program& program, const std::vector<Expected>& expected) {
  kdy::Memory memory;
  kdy::PageTable table;
  kdy::Model model(memory, table);
  std::string problem;
  for (const std::vector<Step>* list : {&program.prologue, &program.steps})
    for (const Step& step : *list) {
      kdy::Outcome outcome = model.dispatch(step.dispatch);
      if (outcome.rsp.kind == kdy::RSP_TRAP && problem.empty()) {
        char text[80];
        std::snprintf(text, sizeof text, "the replay traps on 0x%08x", step.dispatch.insn);
        problem = text;
      }
    }
  for (const Expected& entry : expected) {
    unsigned wrong = 0;
    for (unsigned k = 0; k < 16; ++k) wrong += memory.read(entry.address + k) != entry.block.byte(k);
    std::printf("[tb] zvkned_fips: %s %s FIPS 197\n", entry.what.c_str(), wrong ? "DIFFERS FROM" : "matches");
    if (wrong) problem += (problem.empty() ? "" : "; ") + entry.what + " differs from FIPS 197";
  }
  return problem;
}

// Whole AES-128 and AES-256 runs over 16 blocks, with the example vectors
// and key expansions of FIPS 197, appendices A and C
void test_zvkned_fips(Builder& b) {
  std::vector<Expected> expected;
  uint64_t result = RESULT_BASE;
  auto store = [&](const Block& block, const std::string& what) {
    b.set(32, M8, 64);
    b.unit_store(32, 8, result, false);
    expected.push_back({result, block, what});
    result += 0x100;
  };
  auto store_key = [&](unsigned round, const Block& block, const std::string& what) {
    b.set(32, M1, 4);
    b.unit_store(32, key_reg(round), result, false);
    expected.push_back({result, block, what});
    result += 0x100;
  };

  // Check the key expansions of appendix A.1 and A.3
  expand_128(b, kExpansion128Key);
  store_key(10, kExpansion128Last, "AES-128 expansion, round key 10");
  expand_256(b, kExpansion256Low, kExpansion256High);
  store_key(14, kExpansion256Last, "AES-256 expansion, round key 14");

  // Encrypt with .vs, decrypt with .vv, encrypt with .vv, decrypt with .vs
  expand_128(b, kKey128);
  load_blocks(b, BLOCK_BASE);
  encrypt_vs(b, 10);
  store(kCipher128, "AES-128 .vs ciphertext");
  decrypt_vv(b, 10);
  store(kPlaintext, "AES-128 .vv plaintext");
  encrypt_vv_128(b);
  store(kCipher128, "AES-128 .vv ciphertext");
  decrypt_vs(b, 10);
  store(kPlaintext, "AES-128 .vs plaintext");

  // The .vv encryption of AES-256 takes v16 to v31, so expand the keys again after it
  expand_256(b, kKey256Low, kKey256High);
  load_blocks(b, BLOCK_BASE + 0x100);
  encrypt_vs(b, 14);
  store(kCipher256, "AES-256 .vs ciphertext");
  decrypt_vv(b, 14);
  store(kPlaintext, "AES-256 .vv plaintext");
  encrypt_vv_256(b);
  store(kCipher256, "AES-256 .vv ciphertext");
  expand_256(b, kKey256Low, kKey256High);
  b.set(32, M8, 64);
  decrypt_vs(b, 14);
  store(kPlaintext, "AES-256 .vs plaintext");

  for (Step& step : b.program.steps) step.verdict = LEGAL;
  Program snapshot = b.program;
  std::string problem = check_stores(snapshot, expected);
  b.program.measure = [problem](const Timeline&) { return problem; };
}

// Reload some registers from the fill, so that states and keys stay random
void refresh(Builder& b) {
  b.set(32, M8, 64);
  for (unsigned group = 0; group < 4; ++group)
    if (b.chance(0.5)) b.unit_load(32, 8 * group, STATE_BASE + (b.pick(STATE_SIZE - 0x100) & ~0xFull), false);
}

Step& issue(Builder& b, const Form& form, unsigned lmul_code, unsigned round) {
  unsigned size = regs_of(lmul_code);
  unsigned vd = static_cast<unsigned>(b.pick(32 / size)) * size;
  unsigned vs2 = static_cast<unsigned>(b.pick(32 / size)) * size;
  if (scalar_key(form)) {
    do vs2 = static_cast<unsigned>(b.pick(32));
    while (vs2 >= vd && vs2 < vd + size);
  } else if (b.chance(0.2)) {
    vs2 = vd;
  }
  unsigned code = key_schedule(form) ? round : form.code;
  return aes(b, form.funct6, vs2, code, vd);
}

// Every form at every legal LMUL, vl and vstart, and every round number
void test_zvkned_decode(Builder& b) {
  for (unsigned lmul_code : {MF2, M1, M2, M4, M8}) {
    uint64_t vlmax = vlmax_of(lmul_code);
    for (uint64_t vl = 0; vl <= vlmax; vl += 4) {
      refresh(b);
      for (const Form& form : kForms) {
        b.set(32, lmul_code, vl);
        uint64_t vstart = 4 * b.pick(vl / 4 + 1);
        if (vstart || b.chance(0.2)) b.write_vstart(vstart);
        issue(b, form, lmul_code, static_cast<unsigned>(b.pick(32))).verdict = LEGAL;
      }
    }
  }

  // Sweep the round numbers, bit 4 set and clear, at two sizes
  for (unsigned lmul_code : {M1, M4}) {
    refresh(b);
    b.set(32, lmul_code, vlmax_of(lmul_code));
    for (unsigned round = 0; round < 32; ++round) {
      issue(b, kForms[9], lmul_code, round).verdict = LEGAL;
      issue(b, kForms[10], lmul_code, round).verdict = LEGAL;
    }
  }

  // Chain forms on one group, with vd = vs2 and the key in the state group's neighbour
  b.set(32, M2, 16);
  for (const Form& form : kForms) {
    unsigned vs2 = scalar_key(form) ? 10 : 8;
    aes(b, form.funct6, vs2, key_schedule(form) ? 5 : form.code, 8).verdict = LEGAL;
  }
  read_state(b);

  // Start past vl and at vl 0, which only clears vstart
  for (const Form& form : kForms) {
    b.set(32, M2, b.chance(0.5) ? 8 : 0);
    b.write_vstart(12);
    aes(b, form.funct6, scalar_key(form) ? 10 : 8, key_schedule(form) ? 7 : form.code, 8).verdict = LEGAL;
    b.csr_read(csr_number::VSTART);
  }
  b.set(32, M8, 64);
  b.unit_store(32, 8, RESULT_BASE, false);
  b.unit_store(32, 16, RESULT_BASE + 0x100, false);
}

void expect(Builder& b, uint32_t insn) { b.emit(insn).verdict = ILLEGAL; }

// Each illegal setting and reserved encoding, with the state read back after it
void test_zvkned_illegal(Builder& b) {
  // Trap under vill, from reset and from a reserved vtype
  expect(b, aes_insn(AES_VS, 16, AES_EM, 8));
  b.vsetvl(5, 10, 8, 1ull << 8 | 0x10);
  expect(b, aes_insn(AES_KF1, 16, 1, 8));
  read_state(b);

  // Refuse SEW 8, 16 and 64
  for (unsigned sew : {8u, 16u, 64u}) {
    b.set(sew, M1, 4);
    b.write_vstart(4);
    expect(b, aes_insn(AES_VV, 16, AES_EM, 8));
    expect(b, aes_insn(AES_VS, 16, AES_Z, 8));
    expect(b, aes_insn(AES_KF2, 16, 3, 8));
    read_state(b);
  }

  // Refuse e32 at LMUL 1/4 and 1/8, where vset sets vill, and LMUL 1/4 and 1/8 at lower SEW
  for (unsigned lmul_code : {MF4, MF8}) {
    b.set(32, lmul_code, 4);
    expect(b, aes_insn(AES_VS, 16, AES_DF, 8));
    b.set(lmul_code == MF4 ? 16 : 8, lmul_code, 4);
    expect(b, aes_insn(AES_VV, 16, AES_DF, 8));
    expect(b, aes_insn(AES_KF1, 16, 2, 8));
    read_state(b);
  }

  // Refuse vl 6, vstart 2 and vm = 0
  b.set(32, M2, 6);
  expect(b, aes_insn(AES_VV, 16, AES_DM, 8));
  expect(b, aes_insn(AES_KF1, 16, 4, 8));
  read_state(b);
  b.set(32, M2, 16);
  b.write_vstart(2);
  expect(b, aes_insn(AES_VS, 16, AES_EF, 8));
  expect(b, aes_insn(AES_KF2, 16, 4, 8));
  read_state(b);
  b.write_vstart(8);
  for (const Form& form : kForms) expect(b, aes_insn(form.funct6, 16, key_schedule(form) ? 6 : form.code, 8, true));
  read_state(b);

  // Refuse misaligned groups and a .vs key inside the destination group
  b.set(32, M2, 16);
  b.write_vstart(4);
  expect(b, aes_insn(AES_VV, 16, AES_EM, 3));
  expect(b, aes_insn(AES_VS, 16, AES_EM, 3));
  expect(b, aes_insn(AES_KF1, 16, 1, 3));
  expect(b, aes_insn(AES_VV, 5, AES_EM, 8));
  expect(b, aes_insn(AES_KF1, 5, 1, 8));
  expect(b, aes_insn(AES_KF2, 5, 2, 8));
  expect(b, aes_insn(AES_VS, 9, AES_Z, 8));
  read_state(b);
  b.set(32, M4, 32);
  expect(b, aes_insn(AES_VV, 18, AES_DF, 8));
  expect(b, aes_insn(AES_KF2, 18, 2, 8));
  b.set(32, M1, 8);
  expect(b, aes_insn(AES_VS, 8, AES_EM, 8));
  expect(b, aes_insn(AES_VS, 8, AES_Z, 8));
  b.set(32, M8, 64);
  expect(b, aes_insn(AES_VS, 8, AES_DM, 8));
  expect(b, aes_insn(AES_VS, 11, AES_DM, 8));
  expect(b, aes_insn(AES_VS, 15, AES_Z, 8));
  expect(b, aes_insn(AES_VV, 16, AES_EM, 4));
  expect(b, aes_insn(AES_KF1, 20, 5, 8));
  b.set(32, MF2, 4);
  expect(b, aes_insn(AES_VS, 5, AES_EF, 5));
  read_state(b);

  // Leave the other funct3, funct6 and code values of OP-VE reserved
  b.set(32, M2, 16);
  for (unsigned funct3 = 0; funct3 < 8; ++funct3) {
    if (funct3 == OPMVV) continue;
    expect(b, aes_insn(AES_VV, 16, AES_EM, 8, false, funct3));
    expect(b, aes_insn(AES_VS, 16, AES_Z, 8, false, funct3));
    expect(b, aes_insn(AES_KF2, 16, 2, 8, false, funct3));
  }
  for (unsigned funct6 : {0x00u, 0x01u, 0x08u, 0x10u, 0x20u, 0x21u, 0x23u, 0x24u, 0x26u, 0x27u, 0x2Bu, 0x2Cu, 0x2Eu,
                          0x30u, 0x32u, 0x3Au, 0x3Fu})
    expect(b, aes_insn(funct6, 16, AES_EM, 8));
  for (unsigned code : {4u, 5u, 6u, 7u, 8u, 15u, 16u, 23u, 31u}) expect(b, aes_insn(AES_VV, 16, code, 8));
  for (unsigned code : {4u, 5u, 6u, 8u, 9u, 15u, 16u, 18u, 31u}) expect(b, aes_insn(AES_VS, 16, code, 8));
  read_state(b);

  // Run the legal twins, which clear vstart
  b.write_vstart(4);
  aes(b, AES_VS, 10, AES_EM, 8).verdict = LEGAL;
  aes(b, AES_VV, 8, AES_EF, 8).verdict = LEGAL;
  aes(b, AES_KF2, 8, 2, 8).verdict = LEGAL;
  b.set(32, MF2, 4);
  aes(b, AES_VS, 6, AES_DM, 5).verdict = LEGAL;
  read_state(b);
}

// Long AES instructions in flight when a younger instruction traps, with
// more AES work behind the trap that the kill flushes
void test_zvkned_kill(Builder& b) {
  constexpr unsigned TRIALS = 24;
  b.program.min_aes_kills = TRIALS;
  for (unsigned trial = 0; trial < TRIALS; ++trial) {
    b.set(32, M8, 64);
    for (unsigned count = 0; count < 3; ++count) {
      b.gap_next(0);
      issue(b, kForms[b.pick(11)], M8, static_cast<unsigned>(b.pick(32))).verdict = LEGAL;
    }

    // Trap at issue or at the address check, then queue work behind it
    b.gap_next(0);
    switch (trial % 3) {
      case 0:
        b.emit(aes_insn(AES_VS, 8, AES_EM, 8)).verdict = ILLEGAL;
        break;
      case 1:
        b.emit(aes_insn(AES_VV, 16, 9, 8)).verdict = ILLEGAL;
        break;
      default:
        b.unit_load(32, 8 * static_cast<unsigned>(b.pick(4)), 1ull << 40, false);
        break;
    }
    for (unsigned count = 0; count < 4; ++count) {
      b.gap_next(0);
      issue(b, kForms[b.pick(11)], M8, static_cast<unsigned>(b.pick(32)));
    }
    b.gap_next(0);
    b.int_op(VADD, VV, 8 * static_cast<unsigned>(b.pick(4)), 16, 24, 0, false);
  }
  b.set(32, M8, 64);
  for (unsigned group = 0; group < 4; ++group) b.unit_store(32, 8 * group, RESULT_BASE + 0x100 * group, false);
}

// Resets while AES instructions run, each vset placed so that the program
// finds e32 again soon after the reset and its prologue
void test_zvkned_reset(Builder& b) {
  b.program.resets = 4;
  b.program.dispatch_after_reset = true;
  const unsigned lmul_codes[] = {MF2, M1, M2, M4, M8, M8};
  for (unsigned index = 0; index < 150; ++index) {
    unsigned lmul_code = lmul_codes[b.pick(6)];
    b.set(32, lmul_code, vlmax_of(lmul_code));
    for (unsigned count = 0; count < 3; ++count) {
      b.gap_next(0);
      issue(b, kForms[b.pick(11)], lmul_code, static_cast<unsigned>(b.pick(32)));
    }
    if (b.chance(0.2)) b.unit_store(32, 8 * static_cast<unsigned>(b.pick(4)), RESULT_BASE + 0x100 * b.pick(16), false);
    if (b.chance(0.1)) refresh(b);
  }
}

}  // namespace

void add_zvkned_tests(std::map<std::string, TestBuilder>& table) {
  table["zvkned_fips"] = test_zvkned_fips;
  table["zvkned_decode"] = test_zvkned_decode;
  table["zvkned_illegal"] = test_zvkned_illegal;
  table["zvkned_kill"] = test_zvkned_kill;
  table["zvkned_reset"] = test_zvkned_reset;
}

}  // namespace tb
