// Golden replay on the reference model
#include <cstdio>
#include <fstream>
#include <sstream>
#include <string>
#include <vector>

#include "kdy_model.h"

namespace {

struct Step {
  uint32_t insn = 0;
  uint64_t rs1 = 0, rs2 = 0;
  unsigned frm = 0;
};

struct Range {
  uint64_t begin = 0, end = 0;
};

}  // namespace

int main(int argc, char** argv) {
  if (argc != 3) {
    std::fprintf(stderr, "usage: model_replay REPLAY RESULT\n");
    return 2;
  }
  std::ifstream input(argv[1]);
  if (!input) {
    std::fprintf(stderr, "model_replay: cannot read %s\n", argv[1]);
    return 2;
  }

  // Read the memory image, the dump ranges and the steps
  kdy::Memory memory;
  kdy::PageTable pages;
  std::vector<Step> steps;
  std::vector<Range> ranges;
  std::string line;
  size_t number = 0;
  while (std::getline(input, line)) {
    ++number;
    std::istringstream fields(line);
    std::string kind;
    if (!(fields >> kind)) continue;
    if (kind == "mem") {
      uint64_t address = 0;
      std::string hex;
      fields >> std::hex >> address >> hex;
      for (size_t offset = 0; offset + 1 < hex.size(); offset += 2)
        memory.write(address + offset / 2, uint8_t(std::stoul(hex.substr(offset, 2), nullptr, 16)));
    } else if (kind == "dump") {
      Range range;
      fields >> std::hex >> range.begin >> range.end;
      ranges.push_back(range);
    } else if (kind == "step") {
      Step step;
      fields >> std::hex >> step.insn >> step.rs1 >> step.rs2 >> step.frm;
      steps.push_back(step);
    } else {
      std::fprintf(stderr, "model_replay: %s:%zu: unknown record '%s'\n", argv[1], number, kind.c_str());
      return 2;
    }
    if (fields.fail()) {
      std::fprintf(stderr, "model_replay: %s:%zu: malformed line\n", argv[1], number);
      return 2;
    }
  }

  // Dispatch every step, taking a kill after each trap as the core would
  kdy::Model model(memory, pages);
  std::ostringstream records;
  unsigned traps = 0;
  for (size_t index = 0; index < steps.size(); ++index) {
    kdy::Dispatch dispatch;
    dispatch.insn = steps[index].insn;
    dispatch.rs1 = steps[index].rs1;
    dispatch.rs2 = steps[index].rs2;
    dispatch.frm = uint8_t(steps[index].frm);
    kdy::Outcome out = model.dispatch(dispatch);
    char text[200];
    std::snprintf(text, sizeof(text), "rsp %zu %u %llx %x %u\n", index, unsigned(out.rsp.kind),
                  static_cast<unsigned long long>(out.rsp.scalar), out.rsp.fflags, out.rsp.vxsat ? 1u : 0u);
    records << text;
    for (const kdy::EgWrite& write : out.writes) {
      int length = std::snprintf(text, sizeof(text), "wr %zu %u %04x ", index, write.eg, write.be);
      for (unsigned byte = 0; byte < 16; ++byte)
        length += std::snprintf(text + length, sizeof(text) - length, "%02x", write.data[byte]);
      records << text << '\n';
    }
    if (out.rsp.kind == kdy::RSP_TRAP) {
      ++traps;
      std::printf("model_replay: step %zu (%08x) traps with cause %u: %s\n", index, steps[index].insn,
                  unsigned(out.rsp.cause), model.illegal_reason().c_str());
      model.kill();
    }
  }

  // Write the responses, the register writes and the memory ranges
  std::ofstream output(argv[2]);
  output << records.str();
  for (const Range& range : ranges) {
    for (uint64_t address = range.begin; address < range.end; address += 64) {
      output << "mem " << std::hex << address << ' ';
      char byte[3];
      for (uint64_t offset = 0; offset < 64 && address + offset < range.end; ++offset) {
        std::snprintf(byte, sizeof(byte), "%02x", memory.read(address + offset));
        output << byte;
      }
      output << '\n';
    }
  }
  if (!output) {
    std::fprintf(stderr, "model_replay: cannot write %s\n", argv[2]);
    return 2;
  }
  std::printf("model_replay: %zu steps, %u traps\n", steps.size(), traps);
  return traps ? 1 : 0;
}
