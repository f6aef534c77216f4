#!/usr/bin/env python3
"""Write FP32 add, maximum and multiply vectors for the reducer testbench, and the FP8 widening
and weighting table for the unpack testbench."""

import argparse
import random
import sys
from pathlib import Path

import softfloatpy as sf

CANON_NAN = 0x7FC00000
OP_ADD = 0
OP_MAX = 1
OP_MUL = 2

SPECIALS = [
    0x00000000, 0x80000000,  # zeros
    0x7F800000, 0xFF800000,  # infinities
    0x7FC00000, 0xFFC00000, 0x7F800001, 0xFFBFFFFF, 0x7FA00000,  # NaNs
    0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF, 0x00400000,  # subnormals
    0x00800000, 0x80800000, 0x00800001,  # smallest normals
    0x7F7FFFFF, 0xFF7FFFFF, 0x7F7FFFFE,  # largest normals
    0x3F800000, 0xBF800000, 0x3F800001, 0x33800000, 0x34000000,
]


def is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


def canon(bits):
    return CANON_NAN if is_nan(bits) else bits


def f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def bits_of(value):
    return int.from_bytes(value.to_bytes(), "big")


def ref_add(a, b):
    return canon(bits_of(sf.f32_add(f32(a), f32(b))))


def ref_mul(a, b):
    return canon(bits_of(sf.f32_mul(f32(a), f32(b))))


def ref_max(a, b):
    # IEEE 754-2019 maximum: NaN wins, +0 above -0
    if is_nan(a) or is_nan(b):
        return CANON_NAN
    fa = f32(a)
    fb = f32(b)
    if sf.f32_eq(fa, fb):
        return a if not (a >> 31) else b
    return b if sf.f32_lt_quiet(fa, fb) else a


def random_bits(rng):
    return rng.getrandbits(32)


def with_exponent(rng, exponent, sign=None):
    if sign is None:
        sign = rng.getrandbits(1)
    return (sign << 31) | ((exponent & 0xFF) << 23) | rng.getrandbits(23)


def pairs(rng, count):
    """Yield operand pairs from every class the adder must get right."""
    for a in SPECIALS:
        for b in SPECIALS:
            yield a, b
    kinds = ["random", "near", "cancel", "tie", "subnormal", "edge", "same_mag"]
    for _ in range(count):
        kind = rng.choice(kinds)
        if kind == "random":
            a, b = random_bits(rng), random_bits(rng)
        elif kind == "near":
            exponent = rng.randrange(1, 255)
            delta = rng.randrange(0, 30)
            a = with_exponent(rng, exponent)
            b = with_exponent(rng, max(0, exponent - delta))
        elif kind == "cancel":
            a = with_exponent(rng, rng.randrange(0, 255))
            b = (a ^ 0x80000000) + rng.randrange(-4, 5)
            b &= 0xFFFFFFFF
        elif kind == "tie":
            # Exact halfway cases: a power of two a little below the last place of a
            exponent = rng.randrange(30, 250)
            a = with_exponent(rng, exponent)
            shift = rng.choice([24, 25, 23])
            b = (rng.getrandbits(1) << 31) | ((exponent - shift) << 23) | rng.choice([0, 0x400000, 1])
        elif kind == "subnormal":
            a = (rng.getrandbits(1) << 31) | rng.getrandbits(23)
            b = (rng.getrandbits(1) << 31) | rng.choice([rng.getrandbits(23), 0x800000 | rng.getrandbits(23)])
        elif kind == "edge":
            a = rng.choice(SPECIALS) ^ (rng.getrandbits(1) << 31)
            b = random_bits(rng)
            if rng.getrandbits(1):
                a, b = b, a
        else:
            a = random_bits(rng)
            b = a ^ (rng.getrandbits(1) << 31)
        yield a, b


# FP8 row formats by row format code, with the largest finite and smallest subnormal codes and
# values, the infinity code and the NaN codes of the interface specification's class table
FP8_FORMATS = {
    5: dict(name="float8_e4m3fn", largest=(0x7E, 448.0), smallest=(0x01, 2.0 ** -9), inf=None,
            nans={0x7F, 0xFF}),
    6: dict(name="float8_e5m2", largest=(0x7B, 57344.0), smallest=(0x01, 2.0 ** -16), inf=0x7C,
            nans={0x7D, 0x7E, 0x7F, 0xFD, 0xFE, 0xFF}),
}

# Weights of the sweep rows, among them signed ones, zeros and infinities, NaNs, subnormals, and
# weights that round, underflow or overflow the product
FP8_WEIGHTS = [
    0x3F800000, 0xBF800000, 0x00000000, 0x80000000, 0x7F800000, 0xFF800000,
    0x7FC00000, 0xFF800001, 0x00000001, 0x807FFFFF, 0x03800000, 0x83A5A5A5, 0x3FC00001,
    0xBEAAAAAB, 0x7B000000, 0x40490FDB,
]


def fp8_table(fmt):
    """Binary32 values of the 256 codes of one FP8 format, from ml-dtypes, NaNs canonical."""
    import ml_dtypes
    import numpy as np

    spec = FP8_FORMATS[fmt]
    codes = np.arange(256, dtype=np.uint8)
    values = codes.view(getattr(ml_dtypes, spec["name"])).astype(np.float32)
    bits = [int(b) for b in values.view(np.uint32)]
    # Check the library against the class table
    nans = {c for c in range(256) if is_nan(bits[c])}
    infs = {c for c in range(256) if bits[c] & 0x7FFFFFFF == 0x7F800000}
    problems = []
    if nans != spec["nans"]:
        problems.append(f"NaN codes {sorted(nans)}")
    if infs != ({spec["inf"], spec["inf"] | 0x80} if spec["inf"] is not None else set()):
        problems.append(f"infinity codes {sorted(infs)}")
    for code, value in (spec["largest"], spec["smallest"]):
        for sign in (0, 0x80):
            if float(values[code | sign]) != (-value if sign else value):
                problems.append(f"code {code | sign:#04x} is {values[code | sign]}")
    finite = [abs(float(values[c])) for c in range(256) if c not in nans and c not in infs]
    if max(finite) != spec["largest"][1] or bits[0] != 0 or bits[0x80] != 0x80000000:
        problems.append("largest finite value or zeros")
    if problems:
        raise SystemExit(f"gen_vectors: {spec['name']} disagrees with the specification: {problems}")
    return [canon(b) for b in bits]


def write_fp8(path):
    """Widened values of every code, and their products with each weight, one a line."""
    lines = 0
    with open(Path(path), "w", encoding="ascii") as out:
        for index, weight in enumerate(FP8_WEIGHTS):
            out.write(f"w {index:x} {weight:08x}\n")
        for fmt in FP8_FORMATS:
            table = fp8_table(fmt)
            for code, value in enumerate(table):
                out.write(f"t {fmt:x} {code:02x} {value:08x}\n")
                lines += 1
                for index, weight in enumerate(FP8_WEIGHTS):
                    out.write(f"p {fmt:x} {index:x} {code:02x} {ref_mul(value, weight):08x}\n")
                    lines += 1
    print(f"gen_vectors: wrote {lines} FP8 values to {path}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="vector file to write")
    parser.add_argument("--seeds", default="1,2,3", help="comma-separated seeds")
    parser.add_argument("--count", type=int, default=8000, help="random pairs per seed and operation")
    parser.add_argument("--fp8-out", help="FP8 widening and weighting table to write")
    args = parser.parse_args()

    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    if args.fp8_out:
        write_fp8(args.fp8_out)
    lines = 0
    with open(Path(args.out), "w", encoding="ascii") as out:
        for seed in (int(s) for s in args.seeds.split(",")):
            for op, ref in ((OP_ADD, ref_add), (OP_MAX, ref_max), (OP_MUL, ref_mul)):
                rng = random.Random(seed * 16 + op)
                for a, b in pairs(rng, args.count):
                    # Multiply pairs use the exponent range where products stay interesting
                    if op == OP_MUL and rng.getrandbits(2) == 0:
                        b = with_exponent(rng, rng.randrange(90, 165))
                    out.write(f"{op:x} {a:08x} {b:08x} {ref(a, b):08x}\n")
                    lines += 1
    print(f"gen_vectors: wrote {lines} vectors to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
