#!/usr/bin/env python3
"""Divider test vectors with expected quotients from softfloatpy."""

import argparse
import random
from fractions import Fraction

import softfloatpy as sf

DIRECTED = 0
UNIFORM = 1
CLOSE_EXPONENT = 2
SUBNORMAL = 3
NEAR_OVERFLOW = 4
NEAR_UNDERFLOW = 5

MAN_MASK = (1 << 23) - 1
SIGN = 1 << 31

SPECIALS = [
    0x00000000, 0x80000000,  # zeros
    0x00000001, 0x80000001,  # smallest subnormal
    0x007FFFFF, 0x807FFFFF,  # largest subnormal
    0x00400000, 0x00000003,  # other subnormals
    0x00800000, 0x80800000,  # smallest normal
    0x7F7FFFFF, 0xFF7FFFFF,  # largest normal
    0x7F800000, 0xFF800000,  # infinities
    0x7FC00000, 0xFFC00000, 0x7FC12345,  # quiet NaNs
    0x7F800001, 0xFF800001, 0x7FA00000,  # signalling NaNs
    0x3F800000, 0xBF800000, 0x40000000, 0x3F000000,
    0x40400000, 0x3FC00000, 0x3F7FFFFF, 0x3FFFFFFF,
    0x00FFFFFF, 0x7F000000, 0x01000000, 0x3E800001,
]


def to_float(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def to_bits(value):
    return int.from_bytes(value.to_bytes(), "big")


def divide(a, b):
    return to_bits(sf.f32_div(to_float(a), to_float(b)))


def exact(bits):
    """Exact value of a finite float as a fraction."""
    exponent = (bits >> 23) & 0xFF
    mantissa = bits & MAN_MASK
    if exponent == 0:
        value = Fraction(mantissa, 1 << 149)
    else:
        value = Fraction(mantissa | (1 << 23), 1) * Fraction(2) ** (exponent - 150)
    return -value if bits & SIGN else value


def make(sign, exponent, mantissa):
    return (sign << 31) | (exponent << 23) | (mantissa & MAN_MASK)


def random_finite(rng, exponent_low=1, exponent_high=254):
    return make(rng.getrandbits(1), rng.randint(exponent_low, exponent_high), rng.getrandbits(23))


def random_subnormal(rng):
    mantissa = rng.getrandbits(23) >> rng.randrange(23)
    return make(rng.getrandbits(1), 0, max(mantissa, 1))


def directed(rng):
    pairs = []
    for a in SPECIALS:
        for b in SPECIALS:
            pairs.append((a, b))

    # Reciprocals of powers of two and of every special class
    for exponent in range(-149, 128):
        if exponent < -126:
            bits = 1 << (exponent + 149)
        else:
            bits = (exponent + 127) << 23
        pairs.append((0x3F800000, bits))
        pairs.append((0x3F800000, bits | SIGN))
        pairs.append((0xBF800000, bits))
    for b in SPECIALS:
        pairs.append((0x3F800000, b))
        pairs.append((0xBF800000, b))

    # Exact quotients with short significands
    while len(pairs) < 3500:
        b = make(rng.getrandbits(1), rng.randint(60, 190), rng.getrandbits(11) << 12)
        c = make(rng.getrandbits(1), rng.randint(60, 190), rng.getrandbits(11) << 12)
        a = to_bits(sf.f32_mul(to_float(b), to_float(c)))
        if exact(a) == exact(b) * exact(c):
            pairs.append((a, b))

    # Overflow and the largest finite results
    for _ in range(300):
        a = make(rng.getrandbits(1), rng.randint(250, 254), rng.getrandbits(23))
        b = make(rng.getrandbits(1), rng.randint(100, 127), rng.getrandbits(23))
        pairs.append((a, b))
    pairs.append((0x7F7FFFFF, 0x3F7FFFFF))
    pairs.append((0x7F7FFFFF, 0x3F800000))
    pairs.append((0x7F7FFFFF, 0x3F000000))
    pairs.append((0x7F7FFFFE, 0x3F7FFFFF))

    # Underflow to subnormal, and the smallest results around zero
    for _ in range(300):
        a = make(rng.getrandbits(1), rng.randint(1, 20), rng.getrandbits(23))
        b = make(rng.getrandbits(1), rng.randint(127, 150), rng.getrandbits(23))
        pairs.append((a, b))
    pairs.append((0x00000001, 0x40000000))  # half the smallest subnormal, ties to zero
    pairs.append((0x00000003, 0x40000000))  # 1.5 ulp, ties to even
    pairs.append((0x00000001, 0x3FFFFFFF))
    pairs.append((0x00000001, 0x3FC00000))
    pairs.append((0x00800000, 0x3F800001))

    # Quotients just below the smallest normal. With 24-bit significands the
    # only one that rounds up to it is the tie (1 - 2^-24) * 2^-126.
    for exponent in range(1, 128):
        divisor = (exponent + 127) << 23
        pairs.append(((exponent << 23) | MAN_MASK, divisor))
        pairs.append(((exponent << 23) | MAN_MASK | SIGN, divisor))
        pairs.append(((exponent << 23) | (MAN_MASK - 1), divisor))
    return [(a, b, DIRECTED) for a, b in pairs]


def random_pair(rng, kind):
    if kind == UNIFORM:
        return rng.getrandbits(32), rng.getrandbits(32)
    if kind == CLOSE_EXPONENT:
        a = random_finite(rng, 3, 252)
        exponent = ((a >> 23) & 0xFF) + rng.randint(-2, 2)
        return a, make(rng.getrandbits(1), exponent, rng.getrandbits(23))
    if kind == SUBNORMAL:
        choice = rng.randrange(3)
        if choice == 0:
            return random_subnormal(rng), random_finite(rng, 1, 140)
        if choice == 1:
            return random_finite(rng, 1, 140), random_subnormal(rng)
        return random_subnormal(rng), random_subnormal(rng)
    if kind == NEAR_OVERFLOW:
        b = random_finite(rng, 1, 126)
        exponent = ((b >> 23) & 0xFF) + rng.randint(125, 129)
        if rng.random() < 0.2:
            b = random_subnormal(rng)
            exponent = rng.randint(100, 127)
        return make(rng.getrandbits(1), min(exponent, 254), rng.getrandbits(23)), b
    a = random_finite(rng, 1, 127)
    exponent = ((a >> 23) & 0xFF) + rng.randint(120, 153)
    if rng.random() < 0.2:
        a = random_subnormal(rng)
        exponent = rng.randint(90, 130)
    return a, make(rng.getrandbits(1), min(exponent, 254), rng.getrandbits(23))


MIX = [(UNIFORM, 50000), (CLOSE_EXPONENT, 50000), (SUBNORMAL, 40000),
       (NEAR_OVERFLOW, 30000), (NEAR_UNDERFLOW, 30000)]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--scale", type=float, default=1.0, help="fraction of the random mix")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)

    cases = directed(rng)
    randoms = []
    for kind, count in MIX:
        for _ in range(int(count * args.scale)):
            a, b = random_pair(rng, kind)
            randoms.append((a, b, kind))
    rng.shuffle(randoms)
    cases += randoms

    with open(args.out, "w") as out:
        out.write(f"{len(cases)}\n")
        for a, b, kind in cases:
            out.write(f"{a:08x} {b:08x} {divide(a, b):08x} {kind}\n")


if __name__ == "__main__":
    main()
