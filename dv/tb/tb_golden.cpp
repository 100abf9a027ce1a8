// Golden program replay
#include "tb_golden.h"

#include <cstdio>
#include <fstream>
#include <sstream>
#include <vector>

namespace tb {

namespace {

struct Chunk {
  uint64_t address = 0;
  std::vector<uint8_t> bytes;
};

struct Range {
  uint64_t begin = 0;
  uint64_t end = 0;
};

struct State {
  bool active = false;
  std::string result;
  std::vector<Chunk> image;
  std::vector<Range> ranges;
  std::ostringstream records;
};

State& state() {
  static State instance;
  return instance;
}

std::vector<uint8_t> parse_hex(const std::string& text) {
  std::vector<uint8_t> bytes;
  for (size_t offset = 0; offset + 1 < text.size(); offset += 2)
    bytes.push_back(static_cast<uint8_t>(std::stoul(text.substr(offset, 2), nullptr, 16)));
  return bytes;
}

}  // namespace

bool golden_active() {
  return state().active;
}

// Read the memory image, the dump ranges and the instructions to dispatch
void golden_load(Builder& builder, const std::string& replay, const std::string& result) {
  State& golden = state();
  std::ifstream input(replay);
  if (!input) {
    std::fprintf(stderr, "cannot read the replay file %s\n", replay.c_str());
    std::exit(2);
  }
  golden.active = true;
  golden.result = result;
  std::string line;
  size_t number = 0;
  while (std::getline(input, line)) {
    ++number;
    std::istringstream fields(line);
    std::string kind;
    if (!(fields >> kind) || kind[0] == '#') continue;
    if (kind == "mem") {
      Chunk chunk;
      std::string hex;
      fields >> std::hex >> chunk.address >> hex;
      chunk.bytes = parse_hex(hex);
      golden.image.push_back(chunk);
    } else if (kind == "dump") {
      Range range;
      fields >> std::hex >> range.begin >> range.end;
      golden.ranges.push_back(range);
    } else if (kind == "step") {
      uint32_t insn = 0;
      uint64_t rs1 = 0, rs2 = 0;
      unsigned frm = 0;
      fields >> std::hex >> insn >> rs1 >> rs2 >> frm;
      builder.context.frm = static_cast<uint8_t>(frm);
      builder.emit(insn, rs1, rs2);
    } else {
      std::fprintf(stderr, "%s:%zu: unknown record '%s'\n", replay.c_str(), number, kind.c_str());
      std::exit(2);
    }
    if (fields.fail()) {
      std::fprintf(stderr, "%s:%zu: malformed line\n", replay.c_str(), number);
      std::exit(2);
    }
  }
  std::printf("[tb] golden replay %s: %zu steps, %zu image chunks\n", replay.c_str(), builder.program.steps.size(),
              golden.image.size());
}

void golden_fill(kdy::Memory& memory) {
  for (const Chunk& chunk : state().image)
    for (size_t offset = 0; offset < chunk.bytes.size(); ++offset)
      memory.write(chunk.address + offset, chunk.bytes[offset]);
}

void golden_response(size_t step, const kdy::Response& response) {
  if (!state().active) return;
  char line[128];
  std::snprintf(line, sizeof(line), "rsp %zu %u %llx %x %u\n", step, response.kind,
                static_cast<unsigned long long>(response.scalar), response.fflags, response.vxsat ? 1u : 0u);
  state().records << line;
}

void golden_write(size_t step, int eg, uint16_t enables, const uint8_t* data) {
  if (!state().active) return;
  char line[128];
  int length = std::snprintf(line, sizeof(line), "wr %zu %d %04x ", step, eg, enables);
  for (unsigned byte = 0; byte < 16; ++byte)
    length += std::snprintf(line + length, sizeof(line) - length, "%02x", data[byte]);
  state().records << line << '\n';
}

// Write the responses, the register-file writes and the memory ranges
bool golden_finish(const kdy::Memory& memory) {
  State& golden = state();
  if (!golden.active) return true;
  std::ofstream output(golden.result);
  if (!output) {
    std::printf("[tb] ERROR cannot write %s\n", golden.result.c_str());
    return false;
  }
  output << golden.records.str();
  for (const Range& range : golden.ranges) {
    for (uint64_t address = range.begin; address < range.end; address += 64) {
      char line[200];
      int length = std::snprintf(line, sizeof(line), "mem %llx ", static_cast<unsigned long long>(address));
      for (uint64_t offset = 0; offset < 64 && address + offset < range.end; ++offset)
        length += std::snprintf(line + length, sizeof(line) - length, "%02x", memory.read(address + offset));
      output << line << '\n';
    }
  }
  std::printf("[tb] golden results written to %s\n", golden.result.c_str());
  return static_cast<bool>(output);
}

}  // namespace tb
