#!/usr/bin/env python3
# FMA test vectors
import argparse
import random
import sys

import softfloatpy as sf

ROUNDING = [
    sf.RoundingMode.NEAR_EVEN,
    sf.RoundingMode.MIN_MAG,
    sf.RoundingMode.MIN,
    sf.RoundingMode.MAX,
    sf.RoundingMode.NEAR_MAX_MAG,
]

MODE_FMA, MODE_MUL, MODE_ADD = 0, 1, 2


class Format:
    def __init__(self, width, exponent_bits, cls, mul_add, mul, add, canonical):
        self.width = width
        self.exponent_bits = exponent_bits
        self.fraction_bits = width - 1 - exponent_bits
        self.bias = (1 << (exponent_bits - 1)) - 1
        self.cls = cls
        self.mul_add = mul_add
        self.mul = mul
        self.add = add
        self.canonical = canonical

    def pack(self, sign, exponent, fraction):
        return (sign << (self.width - 1)) | (exponent << self.fraction_bits) | fraction

    def to_float(self, bits):
        return self.cls.from_bytes(bits.to_bytes(self.width // 8, "big"))

    def to_bits(self, value):
        return int.from_bytes(value.to_bytes(), "big")

    def is_nan(self, bits):
        exponent = (bits >> self.fraction_bits) & ((1 << self.exponent_bits) - 1)
        fraction = bits & ((1 << self.fraction_bits) - 1)
        return exponent == (1 << self.exponent_bits) - 1 and fraction != 0


F32 = Format(32, 8, sf.Float32, sf.f32_mul_add, sf.f32_mul, sf.f32_add, 0x7FC00000)
F64 = Format(64, 11, sf.Float64, sf.f64_mul_add, sf.f64_mul, sf.f64_add, 0x7FF8000000000000)


def special(rng, fmt):
    top = (1 << fmt.exponent_bits) - 1
    frac_max = (1 << fmt.fraction_bits) - 1
    sign = rng.getrandbits(1)
    pick = rng.randrange(12)
    if pick == 0:
        return fmt.pack(sign, 0, 0)
    if pick == 1:
        return fmt.pack(sign, 0, 1)
    if pick == 2:
        return fmt.pack(sign, 0, frac_max)
    if pick == 3:
        return fmt.pack(sign, 0, rng.randrange(1, frac_max + 1))
    if pick == 4:
        return fmt.pack(sign, 1, 0)
    if pick == 5:
        return fmt.pack(sign, fmt.bias, 0)
    if pick == 6:
        return fmt.pack(sign, top - 1, frac_max)
    if pick == 7:
        return fmt.pack(sign, top, 0)
    if pick == 8:
        # Quiet NaN with a payload
        return fmt.pack(sign, top, (1 << (fmt.fraction_bits - 1)) | rng.getrandbits(fmt.fraction_bits - 1))
    if pick == 9:
        # Signaling NaN with a payload
        return fmt.pack(sign, top, rng.randrange(1, 1 << (fmt.fraction_bits - 1)))
    if pick == 10:
        return fmt.canonical
    return fmt.pack(sign, rng.choice([1, 2, top - 2, top - 1]), rng.getrandbits(fmt.fraction_bits))


def normal(rng, fmt, low=1, high=None):
    top = (1 << fmt.exponent_bits) - 1
    high = top - 1 if high is None else high
    exponent = rng.randint(max(low, 0), min(high, top - 1))
    return fmt.pack(rng.getrandbits(1), exponent, rng.getrandbits(fmt.fraction_bits))


def near(rng, fmt, center):
    exponent = min(max(center + rng.randint(-3, 3), 0), (1 << fmt.exponent_bits) - 2)
    return fmt.pack(rng.getrandbits(1), exponent, rng.getrandbits(fmt.fraction_bits))


def operands(rng, fmt, rm):
    kind = rng.randrange(10)
    bias = fmt.bias
    if kind < 4:
        return [normal(rng, fmt, bias - 30, bias + 30) for _ in range(3)]
    if kind == 4:
        return [special(rng, fmt) if rng.random() < 0.6 else normal(rng, fmt) for _ in range(3)]

    # Products near the bottom of the range give subnormal and tiny results
    if kind == 5:
        half = bias // 2
        a = near(rng, fmt, half + 1)
        b = near(rng, fmt, half - fmt.fraction_bits // 2)
        c = near(rng, fmt, rng.choice([0, 1, 2]))
        return [a, b, c]

    # Products near the top of the range overflow
    if kind == 6:
        a = near(rng, fmt, bias + bias // 2 + 1)
        b = near(rng, fmt, bias + bias // 2 - 1)
        c = near(rng, fmt, 2 * bias)
        return [a, b, c]

    # Addend equal or close to minus the product cancels most bits
    a = normal(rng, fmt, bias - 20, bias + 20)
    b = normal(rng, fmt, bias - 20, bias + 20)
    sf.set_rounding_mode(ROUNDING[rm])
    product = fmt.to_bits(fmt.mul(fmt.to_float(a), fmt.to_float(b)))
    c = product ^ (1 << (fmt.width - 1))
    if kind >= 8:
        c ^= rng.getrandbits(3)
    return [a, b, c]


def evaluate(fmt, rm, mode, a, b, c):
    sf.set_rounding_mode(ROUNDING[rm])
    sf.set_exception_flags(0)
    x, y, z = fmt.to_float(a), fmt.to_float(b), fmt.to_float(c)
    if mode == MODE_FMA:
        result = fmt.mul_add(x, y, z)
    elif mode == MODE_MUL:
        result = fmt.mul(x, y)
    else:
        result = fmt.add(x, z)
    bits = fmt.to_bits(result)
    if fmt.is_nan(bits):
        bits = fmt.canonical
    return bits, int(sf.get_exception_flags())


def directed(rng):
    vectors = []

    # Every pair of special operands, under every mode and rounding mode
    for fmt in (F64, F32):
        top = (1 << fmt.exponent_bits) - 1
        values = [
            fmt.pack(0, 0, 0), fmt.pack(1, 0, 0),
            fmt.pack(0, 0, 1), fmt.pack(1, 0, (1 << fmt.fraction_bits) - 1),
            fmt.pack(0, fmt.bias, 0), fmt.pack(1, 1, 0),
            fmt.pack(0, top - 1, (1 << fmt.fraction_bits) - 1),
            fmt.pack(0, top, 0), fmt.pack(1, top, 0),
            fmt.pack(0, top, 1 << (fmt.fraction_bits - 1) | 5),
            fmt.pack(1, top, 3),
        ]
        for rm in range(5):
            for mode in range(3):
                for a in values:
                    for b in values:
                        c = rng.choice(values)
                        vectors.append((fmt, rm, mode, [a, b, c]))

    # Results just below the smallest normal, where tininess after rounding
    # differs from tininess before it
    for fmt in (F64, F32):
        precision = fmt.fraction_bits + 1
        for rm in range(5):
            for sign in (0, 1):
                for fraction in (0, 1, 1 << (fmt.fraction_bits - 1), (1 << fmt.fraction_bits) - 1):
                    a = fmt.pack(0, 1, 0)
                    b = fmt.pack(sign ^ 1, fmt.bias - precision - 1, fraction)
                    c = fmt.pack(sign, 1, rng.choice([0, 0, 1]))
                    vectors.append((fmt, rm, MODE_FMA, [a, b, c]))
    return vectors


def pack_vector(rm, mode, lanes):
    if len(lanes) == 1:
        fmt, (a, b, c) = lanes[0]
        result, flags = evaluate(fmt, rm, mode, a, b, c)
        return (1, rm, mode, a, b, c, result, flags)
    words = [0, 0, 0]
    result = flags = 0
    for lane, (fmt, ops) in enumerate(lanes):
        for k in range(3):
            words[k] |= ops[k] << (32 * lane)
        lane_result, lane_flags = evaluate(fmt, rm, mode, *ops)
        result |= lane_result << (32 * lane)
        flags |= lane_flags << (5 * lane)
    return (0, rm, mode, words[0], words[1], words[2], result, flags)


def main():
    parser = argparse.ArgumentParser(description="Write FMA vectors (dbl rm mode a b c result flags, in hex)")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=40000)
    parser.add_argument("output")
    args = parser.parse_args()

    rng = random.Random(args.seed)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    lines = []

    # Directed cases, binary32 ones placed in a random lane
    for fmt, rm, mode, ops in directed(rng):
        if fmt is F64:
            lines.append(pack_vector(rm, mode, [(F64, ops)]))
        else:
            other = (F32, operands(rng, F32, rm))
            pair = [(F32, ops), other] if rng.getrandbits(1) else [other, (F32, ops)]
            lines.append(pack_vector(rm, mode, pair))
    print(f"gen_vectors: {len(lines)} directed vectors", file=sys.stderr)

    # Random cases, both formats, every mode and rounding mode
    for _ in range(args.count):
        rm = rng.randrange(5)
        mode = rng.choice([MODE_FMA, MODE_FMA, MODE_MUL, MODE_ADD])
        if rng.getrandbits(1):
            lines.append(pack_vector(rm, mode, [(F64, operands(rng, F64, rm))]))
        else:
            lines.append(pack_vector(rm, mode, [(F32, operands(rng, F32, rm)), (F32, operands(rng, F32, rm))]))
    rng.shuffle(lines)

    with open(args.output, "w") as out:
        for dbl, rm, mode, a, b, c, result, flags in lines:
            out.write(f"{dbl:x} {rm:x} {mode:x} {a:016x} {b:016x} {c:016x} {result:016x} {flags:03x}\n")
    print(f"gen_vectors: wrote {len(lines)} vectors to {args.output}", file=sys.stderr)


if __name__ == "__main__":
    main()
