#!/usr/bin/env python3
"""Write operand and expected-result vectors for the FP32 primitive testbench."""

import argparse
import random
import struct

import softfloatpy as sf

QNAN = 0x7FC00000
RM_NAMES = {0: "RNE", 1: "RDN", 2: "RUP", 3: "RM3"}
SOFTFLOAT_MODE = {
    0: sf.RoundingMode.NEAR_EVEN,
    1: sf.RoundingMode.MIN,
    2: sf.RoundingMode.MAX,
    3: sf.RoundingMode.NEAR_EVEN,
}

# Special classes crossed pairwise in every rounding mode
SPECIALS = [
    0x00000000, 0x80000000,  # zeros
    0x00000001, 0x80000001,  # smallest subnormal
    0x00000002, 0x00000003,
    0x007FFFFF, 0x807FFFFF,  # largest subnormal
    0x00400000, 0x80400001,
    0x00800000, 0x80800000,  # smallest normal
    0x00800001, 0x00FFFFFF,
    0x7F7FFFFF, 0xFF7FFFFF,  # largest normal
    0x7F7FFFFE, 0x7F000000, 0xFF000001, 0x7EFFFFFF,  # near overflow
    0x1F800000, 0x1F800001, 0x20000000, 0xA0000001,  # squares near underflow
    0x7F800000, 0xFF800000,  # infinities
    0x7FC00000, 0xFFC00000, 0x7FC12345,  # quiet NaNs
    0x7F800001, 0xFF800001, 0x7FBFFFFF,  # signalling NaNs
    0x3F800000, 0xBF800000, 0x3F800001, 0xBF7FFFFF,  # one and neighbours
    0x33800000, 0xB3800000, 0x33800001, 0x34000000, 0x33000000,  # half ulp of one
    0x3FC00000, 0x40400000, 0x3EAAAAAB, 0x4B000001, 0xCB000000,
]


def to_float(value):
    return sf.Float32.from_bytes(value.to_bytes(4, "big"))


def to_bits(result):
    value = int.from_bytes(result.to_bytes(), "big")
    if (value & 0x7F800000) == 0x7F800000 and (value & 0x007FFFFF):
        return QNAN
    return value


def is_nan(value):
    return (value & 0x7F800000) == 0x7F800000 and (value & 0x007FFFFF) != 0


def min_max(a, b, fa, fb):
    """Minimum and maximum with NaN as the neutral value and -0 below +0."""
    if is_nan(a) and is_nan(b):
        return QNAN, QNAN
    if is_nan(a):
        return b, b
    if is_nan(b):
        return a, a
    if (a & 0x7FFFFFFF) == 0 and (b & 0x7FFFFFFF) == 0:
        negative = a if a >> 31 else b
        positive = b if a >> 31 else a
        return negative, positive
    if sf.f32_lt_quiet(fa, fb):
        return a, b
    if sf.f32_lt_quiet(fb, fa):
        return b, a
    return a, a


def pack(sign, exponent, fraction):
    return (sign << 31) | (exponent << 23) | fraction


def draw_uniform(rng):
    return rng.getrandbits(32), rng.getrandbits(32)


def draw_close(rng):
    exponent = rng.randrange(255)
    other = min(254, max(0, exponent + rng.randint(-3, 3)))
    return (pack(rng.getrandbits(1), exponent, rng.getrandbits(23)),
            pack(rng.getrandbits(1), other, rng.getrandbits(23)))


def draw_subnormal(rng):
    def operand():
        pick = rng.random()
        if pick < 0.6:
            exponent = 0
        elif pick < 0.85:
            exponent = rng.randint(1, 3)
        else:
            exponent = rng.randrange(255)
        return pack(rng.getrandbits(1), exponent, rng.getrandbits(23))
    return operand(), operand()


def draw_cancel(rng):
    a = pack(rng.getrandbits(1), rng.randrange(255), rng.getrandbits(23))
    magnitude = (a & 0x7FFFFFFF) + rng.randint(-2, 2)
    magnitude = min(0x7F7FFFFF, max(0, magnitude))
    return a, (rng.getrandbits(1) << 31) | magnitude


def short_fraction(rng):
    width = rng.randint(0, 12)
    return rng.getrandbits(width) << (23 - width) if width else 0


def draw_short(rng):
    exponent = rng.randrange(1, 255)
    other = min(254, max(0, exponent + rng.randint(-26, 26)))
    if rng.random() < 0.5:
        other = rng.randrange(255)
    return (pack(rng.getrandbits(1), exponent, short_fraction(rng)),
            pack(rng.getrandbits(1), other, short_fraction(rng)))


def draw_edge(rng):
    """Products and sums close to the overflow and underflow thresholds."""
    if rng.random() < 0.5:
        total = rng.randint(127 - 30, 127 + 2)
    else:
        total = rng.randint(127 + 250, 127 + 254)
    exponent = rng.randint(max(0, total - 254), min(254, total))
    other = min(254, max(0, total - exponent))
    fraction = short_fraction if rng.random() < 0.5 else (lambda r: r.getrandbits(23))
    return (pack(rng.getrandbits(1), exponent, fraction(rng)),
            pack(rng.getrandbits(1), other, fraction(rng)))


def bound_of(a):
    """The box multiplier's bound: the low byte of a, doubled when bit 8 is set."""
    return (a & 0xFF) << ((a >> 8) & 1)


def with_bound(rng, bound, double):
    return (rng.getrandbits(23) << 9) | (double << 8) | bound


def draw_bound_uniform(rng):
    return rng.getrandbits(32), rng.getrandbits(32)


def draw_bound_tie(rng):
    """An odd bound and a step whose product drops exactly 0, half an ulp or one either side."""
    bound = rng.randrange(1, 256, 2)
    exponent = rng.choice([rng.randrange(1, 255), rng.randint(1, 8), rng.randint(240, 254)])
    while True:
        significand = (1 << 23) | rng.getrandbits(23)
        dropped = max(0, (bound * significand).bit_length() - 24)
        if dropped == 0:
            break
        target = rng.choice([0, 1 << (dropped - 1), (1 << (dropped - 1)) - 1,
                             (1 << (dropped - 1)) + 1]) % (1 << dropped)
        mask = (1 << dropped) - 1
        high = significand & ~mask
        low = ((target - bound * high) * pow(bound, -1, 1 << dropped)) & mask
        significand = high | low
        product = bound * significand
        if product.bit_length() - 24 == dropped and (product & mask) == target:
            break
    step = pack(rng.getrandbits(1), exponent, significand & 0x7FFFFF)
    return with_bound(rng, bound, rng.getrandbits(1)), step


def draw_bound_subnormal(rng):
    exponent = 0 if rng.random() < 0.7 else rng.randint(1, 3)
    fraction = rng.getrandbits(rng.randint(1, 23))
    step = pack(rng.getrandbits(1), exponent, fraction)
    return with_bound(rng, rng.randrange(256), rng.getrandbits(1)), step


def draw_bound_overflow(rng):
    """Steps within a few ulps of the largest finite product for their bound."""
    bound = rng.randrange(1, 256)
    double = rng.getrandbits(1)
    limit = min(0x7F7FFFFF, float_bits(3.4028234663852886e38 / (bound << double)))
    magnitude = min(0x7F7FFFFF, max(0, limit + rng.randint(-3, 3)))
    return with_bound(rng, bound, double), (rng.getrandbits(1) << 31) | magnitude


def draw_bound_special(rng):
    bound = rng.choice([0, 0, 1, rng.randrange(256)])
    return with_bound(rng, bound, rng.getrandbits(1)), rng.choice(SPECIALS)


def float_bits(value):
    return struct.unpack(">I", struct.pack(">f", value))[0]


MIXES = [
    ("uniform", draw_uniform, 0.20),
    ("close", draw_close, 0.20),
    ("subnormal", draw_subnormal, 0.15),
    ("cancel", draw_cancel, 0.10),
    ("short", draw_short, 0.15),
    ("edge", draw_edge, 0.20),
]


BOUND_MIXES = [
    ("bound-uniform", draw_bound_uniform, 0.20),
    ("bound-tie", draw_bound_tie, 0.35),
    ("bound-subnormal", draw_bound_subnormal, 0.15),
    ("bound-overflow", draw_bound_overflow, 0.20),
    ("bound-special", draw_bound_special, 0.10),
]

# Bounds crossed with the special values as steps
BOUNDS = [0, 1, 2, 3, 5, 127, 128, 129, 170, 254, 255]


def record(seed, mix, rm, a, b, sub):
    fa = to_float(a)
    fb = to_float(b)
    total = to_bits(sf.f32_add(fa, fb))
    difference = to_bits(sf.f32_sub(fa, fb))
    product = to_bits(sf.f32_mul(fa, fb))
    bound_product = to_bits(sf.f32_mul(to_float(float_bits(bound_of(a))), fb))
    flags = (int(sf.f32_lt_quiet(fa, fb)) | int(sf.f32_eq(fa, fb)) << 1 |
             int(sf.f32_le_quiet(fa, fb)) << 2 | int(is_nan(a) or is_nan(b)) << 3)
    low, high = min_max(a, b, fa, fb)
    first, second = (difference, total) if sub else (total, difference)
    return (f"{seed} {mix} {a:08x} {b:08x} {sub} {rm} {first:08x} {second:08x} "
            f"{product:08x} {flags:x} {low:08x} {high:08x} {bound_product:08x}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int, default=100000,
                        help="random operand pairs per rounding mode")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    streams = {}
    for rm in (0, 1, 2, 3):
        sf.set_rounding_mode(SOFTFLOAT_MODE[rm])
        lines = []
        for a in SPECIALS:
            for b in SPECIALS:
                lines.append(record(args.seed, "special", rm, a, b, rng.getrandbits(1)))
        count = args.count if rm != 3 else args.count // 10
        names = [mix[0] for mix in MIXES]
        draws = {mix[0]: mix[1] for mix in MIXES}
        weights = [mix[2] for mix in MIXES]
        for name in rng.choices(names, weights, k=count):
            a, b = draws[name](rng)
            if rng.random() < 0.5:
                a, b = b, a
            lines.append(record(args.seed, name, rm, a, b, rng.getrandbits(1)))

        # Bound multiplier cases from a stream of their own, so the draws above
        # stay as they were
        bound_rng = random.Random(f"bound-{args.seed}-{rm}")
        for bound in BOUNDS:
            for double in (0, 1):
                for b in SPECIALS:
                    a = with_bound(bound_rng, bound, double)
                    lines.append(record(args.seed, "bound-special", rm, a, b,
                                        bound_rng.getrandbits(1)))
        names = [mix[0] for mix in BOUND_MIXES]
        draws = {mix[0]: mix[1] for mix in BOUND_MIXES}
        weights = [mix[2] for mix in BOUND_MIXES]
        for name in bound_rng.choices(names, weights, k=count // 5):
            a, b = draws[name](bound_rng)
            lines.append(record(args.seed, name, rm, a, b, bound_rng.getrandbits(1)))
        streams[rm] = lines

    # Interleave the modes so that s_rm changes from cycle to cycle
    with open(args.out, "w") as out:
        longest = max(len(lines) for lines in streams.values())
        for index in range(longest):
            for rm in (0, 1, 2, 3):
                if index < len(streams[rm]):
                    out.write(streams[rm][index])


if __name__ == "__main__":
    main()
