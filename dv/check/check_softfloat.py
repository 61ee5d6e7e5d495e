#!/usr/bin/env python3
"""Check the model's FP32 results against softfloatpy and exact fractions."""

import argparse
import struct
import sys
from fractions import Fraction

import softfloatpy as sf

MODES = {0: sf.RoundingMode.NEAR_EVEN, 1: sf.RoundingMode.MIN, 2: sf.RoundingMode.MAX}
MODE_NAMES = {0: "rne", 1: "rd", 2: "ru"}
OPS = {0: ("add", sf.f32_add), 1: ("sub", sf.f32_sub), 2: ("mul", sf.f32_mul), 3: ("div", sf.f32_div)}
QUIET_NAN = 0x7FC00000


def to_float32(bits):
    return sf.Float32.from_bytes(struct.pack(">I", bits))


def to_bits(value):
    return struct.unpack(">I", value.to_bytes())[0]


def is_nan(bits):
    return (bits & 0x7FFFFFFF) > 0x7F800000


def expected(op, mode, a, b):
    sf.set_rounding_mode(MODES[mode])
    result = to_bits(OPS[op][1](to_float32(a), to_float32(b)))
    return QUIET_NAN if is_nan(result) else result


def exact_value(bits):
    sign = -1 if bits >> 31 else 1
    field = (bits >> 23) & 0xFF
    mant = bits & 0x7FFFFF
    if field == 0xFF:
        return None
    if field == 0:
        return sign * Fraction(mant, 1 << 149)
    return sign * Fraction(mant | 0x800000) * Fraction(2) ** (field - 150)


def check_ops(path, limit):
    """Records of op, mode, a, b and the model's result."""
    passed = failed = 0
    counts = {}
    data = open(path, "rb").read()
    for offset in range(0, len(data), 20):
        op, mode, a, b, got = struct.unpack_from("<5I", data, offset)
        want = expected(op, mode, a, b)
        key = (op, mode)
        counts[key] = counts.get(key, 0) + 1
        if want == got:
            passed += 1
            continue
        failed += 1
        if failed <= limit:
            print(f"  {OPS[op][0]}_{MODE_NAMES[mode]}(0x{a:08x}, 0x{b:08x}): "
                  f"expected 0x{want:08x}, got 0x{got:08x}")
    return passed, failed, counts


def check_ratios(path, limit):
    """Records of T1, det1, T2, det2 and compare_ratio's answer."""
    passed = failed = 0
    data = open(path, "rb").read()
    for offset in range(0, len(data), 20):
        t1, d1, t2, d2, got = struct.unpack_from("<4Ii", data, offset)
        left = exact_value(t1) / exact_value(d1)
        if (t2 & 0x7FFFFFFF) == 0x7F800000:
            positive = (t2 >> 31) == (d2 >> 31)
            want = -1 if positive else 1
        else:
            right = exact_value(t2) / exact_value(d2)
            want = (left > right) - (left < right)
        if want == got:
            passed += 1
            continue
        failed += 1
        if failed <= limit:
            print(f"  compare_ratio(0x{t1:08x}/0x{d1:08x}, 0x{t2:08x}/0x{d2:08x}): "
                  f"expected {want}, got {got}")
    return passed, failed


def bound_of(t, d):
    """Culling bound rebuilt from the rule with integers: the bit pattern of B."""
    if is_nan(t) or is_nan(d) or (d & 0x7FFFFFFF) == 0 or (t & 0x7FFFFFFF) == 0x7F800000:
        return 0x7F800000
    if (d & 0x7FFFFFFF) == 0x7F800000 or (t & 0x7FFFFFFF) == 0 or (t >> 31) != (d >> 31):
        return 0
    mt, et = normalized(t)
    md, ed = normalized(d)
    table = -(-(1 << 20) // (md >> 15))
    product = -(-mt // 4096) * table
    return round_up(Fraction(product) * Fraction(2) ** (et - ed - 23))


def normalized(bits):
    field = (bits >> 23) & 0xFF
    mant = bits & 0x7FFFFF
    if field:
        return mant | 0x800000, field - 127
    exp = -126
    while mant < 0x800000:
        mant <<= 1
        exp -= 1
    return mant, exp


def round_up(value):
    """Smallest FP32 pattern at or above a positive value, +inf above the largest finite."""
    if value >= Fraction(2) ** 128 - Fraction(2) ** 104:
        return 0x7F800000 if value > Fraction(2) ** 128 - Fraction(2) ** 104 else 0x7F7FFFFF
    if value < Fraction(2) ** -126:
        units = value * Fraction(2) ** 149
        return -(-units.numerator // units.denominator)
    exp = value.numerator.bit_length() - value.denominator.bit_length()
    if Fraction(2) ** exp > value:
        exp -= 1
    units = value * Fraction(2) ** (23 - exp)
    mant = -(-units.numerator // units.denominator)
    if mant == 1 << 24:
        mant >>= 1
        exp += 1
    if exp > 127:
        return 0x7F800000
    return ((exp + 127) << 23) | (mant & 0x7FFFFF)


def check_culls(path, limit):
    """Records of T, det and cull_bound's answer, against the rule and the error bound."""
    passed = failed = positive = 0
    data = open(path, "rb").read()
    for offset in range(0, len(data), 12):
        t, d, got = struct.unpack_from("<3I", data, offset)
        want = bound_of(t, d)
        problem = None
        if want != got:
            problem = f"expected 0x{want:08x}"
        elif (exact_value(t) is not None and exact_value(d) is not None and exact_value(d) != 0
              and exact_value(t) != 0 and (t >> 31) == (d >> 31)):
            positive += 1
            quotient = exact_value(t) / exact_value(d)
            infinite = got == 0x7F800000
            bound = Fraction(2) ** 128 if infinite else exact_value(got)
            if not infinite and bound < quotient:
                problem = "below the quotient"
            elif bound > quotient * (1 + Fraction(3, 512)) + Fraction(2) ** -149:
                problem = "above q * (1 + 3 * 2^-9) + 2^-149"
        if problem is None:
            passed += 1
            continue
        failed += 1
        if failed <= limit:
            print(f"  cull_bound(0x{t:08x}, 0x{d:08x}) = 0x{got:08x}: {problem}")
    return passed, failed, positive


def check_divides(path, limit):
    """Records of a, b, the model's quotient and the rounding mode, one per distinct divide."""
    passed = failed = 0
    data = open(path, "rb").read()
    for offset in range(0, len(data), 16):
        a, b, got, mode = struct.unpack_from("<4I", data, offset)
        want = expected(3, mode, a, b)
        if want == got:
            passed += 1
            continue
        failed += 1
        if failed <= limit:
            print(f"  model divide div_{MODE_NAMES[mode]}(0x{a:08x}, 0x{b:08x}): "
                  f"expected 0x{want:08x}, got 0x{got:08x}")
    return passed, failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--ops")
    parser.add_argument("--ratios")
    parser.add_argument("--culls")
    parser.add_argument("--divides", help="divides logged by a model run")
    parser.add_argument("--min-divides", type=int, default=1000)
    parser.add_argument("--min-per-op", type=int, default=100000)
    parser.add_argument("--seed", default="?")
    args = parser.parse_args()

    passed = failed = 0
    name = "softfloat"
    if args.ops:
        passed, failed, counts = check_ops(args.ops, 20)
        short = [k for k in [(o, m) for o in OPS for m in MODES] if counts.get(k, 0) < args.min_per_op]
        for op, mode in short:
            print(f"  {OPS[op][0]}_{MODE_NAMES[mode]}: only {counts.get((op, mode), 0)} operands")
            failed += 1
    if args.ratios:
        ratio_passed, ratio_failed = check_ratios(args.ratios, 20)
        passed += ratio_passed
        failed += ratio_failed
    if args.culls:
        cull_passed, cull_failed, positive = check_culls(args.culls, 20)
        if positive < (cull_passed + cull_failed) // 4:
            print(f"  only {positive} positive quotients among the culling bounds")
            failed += 1
        passed += cull_passed
        failed += cull_failed
    if args.divides:
        name = "divides"
        divide_passed, divide_failed = check_divides(args.divides, 20)
        if divide_passed + divide_failed < args.min_divides:
            print(f"  only {divide_passed + divide_failed} divides logged")
            failed += 1
        passed += divide_passed
        failed += divide_failed
    if passed + failed == 0:
        print("  nothing to check")
        failed = 1
    if failed:
        print(f"{name}: seed {args.seed}")
    print(f"{name}: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
