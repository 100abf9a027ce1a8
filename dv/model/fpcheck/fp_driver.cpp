// Model FP operations over stdin
#include <cstdint>
#include <cstdio>
#include <cstring>

#include "kdy_softfp.h"

using namespace kdy;

int main() {
  char name[32];
  unsigned width;
  int rm;
  unsigned long long a, b, c;

  // Read "op width rm a b c" lines and print "result flags", where narrow and
  // widen give the width of the narrow format
  while (std::scanf("%31s %u %d %llx %llx %llx", name, &width, &rm, &a, &b, &c) == 6) {
    const fp::Format& f = fp::format_of(width);
    uint8_t flags = 0;
    uint64_t result = 0;
    if (!std::strcmp(name, "add")) result = fp::add(f, a, b, rm, flags);
    else if (!std::strcmp(name, "sub")) result = fp::sub(f, a, b, rm, flags);
    else if (!std::strcmp(name, "mul")) result = fp::mul(f, a, b, rm, flags);
    else if (!std::strcmp(name, "fma")) result = fp::fma(f, a, b, c, rm, flags);
    else if (!std::strcmp(name, "div")) result = fp::div(f, a, b, rm, flags);
    else if (!std::strcmp(name, "sqrt")) result = fp::sqrt(f, a, rm, flags);
    else if (!std::strcmp(name, "eq")) result = fp::equal(f, a, b, flags);
    else if (!std::strcmp(name, "lt")) result = fp::less(f, a, b, flags);
    else if (!std::strcmp(name, "le")) result = fp::less_equal(f, a, b, flags);
    else if (!std::strncmp(name, "toi", 3)) result = fp::to_int(f, a, unsigned(b), true, rm, flags);
    else if (!std::strncmp(name, "tou", 3)) result = fp::to_int(f, a, unsigned(b), false, rm, flags);
    else if (!std::strncmp(name, "fromi", 5)) result = fp::from_int(f, a, unsigned(b), true, rm, flags);
    else if (!std::strncmp(name, "fromu", 5)) result = fp::from_int(f, a, unsigned(b), false, rm, flags);
    else if (!std::strcmp(name, "narrow")) result = fp::convert(fp::format_of(2 * width), f, a, rm, flags);
    else if (!std::strcmp(name, "narrow_odd")) result = fp::convert(fp::format_of(2 * width), f, a, fp::ROD, flags);
    else if (!std::strcmp(name, "widen")) result = fp::convert(f, fp::format_of(2 * width), a, rm, flags);
    else if (!std::strcmp(name, "bfwiden")) result = fp::convert(fp::kBF16, fp::kF32, a, rm, flags);
    else if (!std::strcmp(name, "bfnarrow")) result = fp::convert(fp::kF32, fp::kBF16, a, rm, flags);
    else if (!std::strcmp(name, "rec7")) result = fp::rec7(f, a, rm, flags);
    else if (!std::strcmp(name, "rsqrt7")) result = fp::rsqrt7(f, a, flags);
    else {
      std::fprintf(stderr, "fp_driver: unknown operation %s\n", name);
      return 1;
    }
    std::printf("%llx %x\n", static_cast<unsigned long long>(result), flags);
  }
  return 0;
}
