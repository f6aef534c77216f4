#!/usr/bin/env python3
"""Write vectors for the update unit's divider, square root, rate chain and ordered sum."""

import argparse
import random
from pathlib import Path

import softfloatpy as sf

CANON_NAN = 0x7FC00000
NEG_ZERO = 0x80000000
MIN_LOG2_CHUNK = 4
MAX_LOG2_CHUNK = 12
MAX_DIM = 1024
JOBS = 4
MEASURED = [(64, 4), (1024, 4)]
SLOTS = 64

SPECIALS = [
    0x00000000, 0x80000000,  # zeros
    0x7F800000, 0xFF800000,  # infinities
    0x7FC00000, 0xFFC00000, 0x7F800001, 0xFFBFFFFF, 0x7FA12345, 0xFF812345,  # NaNs
    0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF, 0x00400000, 0x00000003,  # subnormals
    0x00800000, 0x80800000, 0x00800001,  # smallest normals
    0x7F7FFFFF, 0xFF7FFFFF, 0x7F7FFFFE,  # largest normals
    0x3F800000, 0xBF800000, 0x3F800001, 0x3FFFFFFF, 0x40000000, 0x3F7FFFFF,
    0x33800000, 0x4B800000, 0x40400000, 0x40E00000,
]


# Bit patterns and softfloat values
def is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


def canon(bits):
    return CANON_NAN if is_nan(bits) else bits


def f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def bits_of(value):
    return int.from_bytes(value.to_bytes(), "big")


def ref_div(a, b):
    return canon(bits_of(sf.f32_div(f32(a), f32(b))))


def ref_sqrt(a):
    return canon(bits_of(sf.f32_sqrt(f32(a))))


def ref_mul(a, b):
    return canon(bits_of(sf.f32_mul(f32(a), f32(b))))


def ref_add(a, b):
    return canon(bits_of(sf.f32_add(f32(a), f32(b))))


def ref_from_uint(n):
    return bits_of(sf.ui32_to_f32(sf.UInt32.from_int(n)))


def make(sign, exponent, fraction):
    return (sign << 31) | ((exponent & 0xFF) << 23) | (fraction & 0x7FFFFF)


def with_exponent(rng, low, high, sign=None):
    if sign is None:
        sign = rng.getrandbits(1)
    return make(sign, rng.randint(low, high), rng.getrandbits(23))


def nan_with_payload(rng):
    return make(rng.getrandbits(1), 0xFF, rng.randint(1, 0x7FFFFF))


def subnormal(rng):
    return make(rng.getrandbits(1), 0, rng.randint(1, 0x7FFFFF))


def from_mantissa(sign, mantissa, exponent):
    """A float of 24-bit mantissa (leading one set) and biased exponent."""
    return make(sign, exponent, mantissa & 0x7FFFFF)


def short_mantissa(rng, bits):
    """A 24-bit mantissa whose low bits are zero, so that products stay exact."""
    return (1 << 23) | (rng.getrandbits(bits - 1) << (24 - bits))


# Divider operands
def div_pairs(rng, count):
    for a in SPECIALS:
        for b in SPECIALS:
            yield a, b
    kinds = ["random", "normal", "exact", "near_half", "sub_in", "sub_out", "sub_half",
             "overflow", "underflow", "special"]
    for _ in range(count):
        kind = rng.choice(kinds)
        if kind == "random":
            yield rng.getrandbits(32), rng.getrandbits(32)
        elif kind == "normal":
            yield with_exponent(rng, 90, 164), with_exponent(rng, 90, 164)
        elif kind == "exact":
            # a = b x q with short mantissas, so the quotient is exact
            b_man = short_mantissa(rng, 12)
            q_man = short_mantissa(rng, 12)
            product = b_man * q_man
            shift = product.bit_length() - 24
            a_man = product >> shift
            a = from_mantissa(rng.getrandbits(1), a_man, rng.randint(100, 154) + (shift - 23))
            yield a, from_mantissa(rng.getrandbits(1), b_man, rng.randint(100, 154))
        elif kind == "near_half":
            # a is the float nearest b x (q + ulp / 2), so a / b lies close to a midpoint
            b_man = (1 << 23) | rng.getrandbits(23)
            midpoint = (((1 << 23) | rng.getrandbits(23)) << 1) | 1
            exact = b_man * midpoint
            shift = exact.bit_length() - 24
            a_man = (exact + (1 << (shift - 1))) >> shift
            a_man += rng.choice([-1, 0, 0, 1])
            if a_man >> 24:
                a_man >>= 1
                shift += 1
            if not a_man >> 23:
                a_man = (a_man << 1) | 1
                shift -= 1
            b_exp = rng.randint(60, 190)
            a_exp = b_exp + shift - 24 + rng.randint(-20, 20)
            a_exp = min(max(a_exp, 1), 254)
            yield (from_mantissa(rng.getrandbits(1), a_man, a_exp),
                   from_mantissa(rng.getrandbits(1), b_man, b_exp))
        elif kind == "sub_in":
            a = subnormal(rng) if rng.getrandbits(1) else with_exponent(rng, 1, 254)
            b = subnormal(rng) if rng.getrandbits(1) else with_exponent(rng, 1, 254)
            yield a, b
        elif kind == "sub_out":
            yield with_exponent(rng, 1, 60), with_exponent(rng, 100, 150)
        elif kind == "sub_half":
            # An odd multiple of 2^-150 over a power of two: exactly halfway between subnormals
            width = rng.randint(1, 24)
            odd = (1 << (width - 1)) | rng.getrandbits(width - 1) | 1
            power = rng.randint(25 - width, 127)
            a = from_mantissa(rng.getrandbits(1), odd << (24 - width), width + power - 24)
            yield a, from_mantissa(rng.getrandbits(1), 1 << 23, power + 127)
        elif kind == "overflow":
            yield with_exponent(rng, 200, 254), with_exponent(rng, 1, 60)
        elif kind == "underflow":
            yield with_exponent(rng, 1, 30), with_exponent(rng, 200, 254)
        else:
            pool = [nan_with_payload(rng), subnormal(rng), with_exponent(rng, 1, 254)]
            yield rng.choice(SPECIALS + pool), rng.choice(SPECIALS + pool)


# Square root operands
def sqrt_inputs(rng, count):
    for a in SPECIALS:
        yield a
    kinds = ["random", "positive", "exact", "near_half", "subnormal", "negative", "special"]
    for _ in range(count):
        kind = rng.choice(kinds)
        if kind == "random":
            yield rng.getrandbits(32)
        elif kind == "positive":
            yield with_exponent(rng, 1, 254, 0)
        elif kind == "exact":
            root = short_mantissa(rng, 12)
            square = root * root
            shift = square.bit_length() - 24
            exponent = rng.randint(40, 100)
            yield from_mantissa(0, square >> shift, 2 * exponent - 127 + shift - 23)
        elif kind == "near_half":
            # a is the float nearest (r + ulp / 2)^2 for a 24-bit root r
            midpoint = (((1 << 23) | rng.getrandbits(23)) << 1) | 1
            square = midpoint * midpoint
            shift = square.bit_length() - 24
            a_man = ((square + (1 << (shift - 1))) >> shift) + rng.choice([-1, 0, 0, 1])
            a_man = min(max(a_man, 1 << 23), (1 << 24) - 1)
            yield from_mantissa(0, a_man, rng.randint(1, 254))
        elif kind == "subnormal":
            yield make(0, 0, rng.randint(1, 0x7FFFFF))
        elif kind == "negative":
            yield rng.choice([subnormal(rng) | 1 << 31, with_exponent(rng, 1, 254, 1)])
        else:
            yield rng.choice(SPECIALS + [nan_with_payload(rng), subnormal(rng)])


# Adagrad rate chain in the specified order
def ref_rate(total, state, lr, eps, dim):
    reciprocal = ref_div(0x3F800000, ref_from_uint(dim))
    mean = ref_mul(total, reciprocal)
    new_state = ref_add(state, mean)
    rate = ref_div(lr, ref_add(ref_sqrt(new_state), eps))
    return new_state, rate


def rate_inputs(rng, count):
    for _ in range(count):
        kind = rng.randint(0, 9)
        dim = rng.choice([1, 2, 3, 16, 64, 100, 1000, 1024, rng.randint(1, MAX_DIM)])
        total = with_exponent(rng, 80, 180, 0)
        state = with_exponent(rng, 80, 180, 0)
        lr = with_exponent(rng, 110, 130, 0)
        eps = with_exponent(rng, 90, 120, 0)
        if kind == 0:
            total = rng.choice(SPECIALS)
        elif kind == 1:
            state = rng.choice(SPECIALS)
        elif kind == 2:
            lr = rng.choice(SPECIALS)
            eps = rng.choice(SPECIALS)
        elif kind == 3:
            total = subnormal(rng) & 0x7FFFFFFF
            state = rng.choice([0, subnormal(rng) & 0x7FFFFFFF])
        elif kind == 4:
            total = rng.getrandbits(32)
            state = rng.getrandbits(32)
            lr = rng.getrandbits(32)
            eps = rng.getrandbits(32)
        yield total, state, lr, eps, dim


# Ordered sum: chunk chains, then the merge tree's stack
def merge_tree(partials):
    stack = []
    for partial in partials:
        stack.append((0, partial))
        while len(stack) > 1 and stack[-1][0] == stack[-2][0]:
            (level, right), (_, left) = stack.pop(), stack.pop()
            stack.append((level + 1, ref_add(left, right)))
    while len(stack) > 1:
        (_, right), (level, left) = stack.pop(), stack.pop()
        stack.append((level, ref_add(left, right)))
    return stack[0][1]


def ref_sum(scale, grad, log2_chunk):
    chunk = 1 << log2_chunk
    squares = []
    for value in grad:
        g = ref_mul(scale, value)
        squares.append(ref_mul(g, g))
    partials = []
    for start in range(0, len(squares), chunk):
        partial = squares[start]
        for square in squares[start + 1:start + chunk]:
            partial = ref_add(partial, square)
        partials.append(partial)
    return merge_tree(partials)


def grad_value(rng, style, exponent):
    pick = rng.random()
    if style == "special" and pick < 0.02:
        return rng.choice(SPECIALS + [nan_with_payload(rng)])
    if style == "zero":
        return rng.choice([0, NEG_ZERO])
    if pick < 0.03:
        return rng.choice([0, NEG_ZERO])
    if style == "tiny" and pick < 0.5:
        return subnormal(rng)
    return with_exponent(rng, exponent - 12, exponent + 12)


def sum_batches(rng, batches, requests):
    for batch in range(batches):
        jobs = []
        for job in range(JOBS):
            dim = rng.choice([rng.randint(1, MAX_DIM), rng.randint(1, 80), 64, 1024,
                              16 * rng.randint(1, 64), rng.randint(1, 20)])
            jobs.append((dim, rng.randint(MIN_LOG2_CHUNK, MAX_LOG2_CHUNK)))
        # The first two batches measure the rate at D = 64 and D = 1,024 with C = 16
        if batch < len(MEASURED):
            jobs = [MEASURED[batch]] * JOBS
        entries = []
        for slot in rng.sample(range(SLOTS), requests):
            job = rng.randrange(JOBS)
            dim, log2_chunk = jobs[job]
            style = rng.choice(["normal", "normal", "normal", "tiny", "special", "zero"])
            if batch < len(MEASURED):
                style = "normal"
            exponent = rng.randint(20, 200)
            grad = [grad_value(rng, style, exponent) for _ in range(dim)]
            scale = rng.choice([0x3F800000, ref_div(0x3F800000, ref_from_uint(rng.randint(1, 500))),
                                with_exponent(rng, 100, 150)])
            entries.append((rng.getrandbits(8), job, slot, scale, grad,
                            ref_sum(scale, grad, log2_chunk)))
        yield jobs, entries


def write_lines(path, lines):
    with open(path, "w") as f:
        f.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="output directory")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=20000, help="random operations per unit")
    parser.add_argument("--batches", type=int, default=24, help="ordered sum batches")
    parser.add_argument("--requests", type=int, default=40, help="ordered sum requests per batch")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    # Divider and square root
    lines = [f"{a:08x} {b:08x} {ref_div(a, b):08x}" for a, b in div_pairs(rng, args.count)]
    write_lines(out / "div.txt", lines)
    print(f"gen: {len(lines)} divider vectors")
    lines = [f"{a:08x} {ref_sqrt(a):08x}" for a in sqrt_inputs(rng, args.count)]
    write_lines(out / "sqrt.txt", lines)
    print(f"gen: {len(lines)} square root vectors")

    # Rate chain
    lines = []
    for total, state, lr, eps, dim in rate_inputs(rng, args.count // 2):
        new_state, rate = ref_rate(total, state, lr, eps, dim)
        lines.append(f"{total:08x} {state:08x} {lr:08x} {eps:08x} {dim:x} {new_state:08x} {rate:08x}")
    write_lines(out / "rate.txt", lines)
    print(f"gen: {len(lines)} rate chain vectors")

    # Ordered sum: a job table line, then requests with their gradient rows
    lines = []
    count = 0
    for jobs, entries in sum_batches(rng, args.batches, args.requests):
        lines.append("B " + " ".join(f"{dim:x} {log2_chunk:x}" for dim, log2_chunk in jobs))
        for entry, job, slot, scale, grad, total in entries:
            lines.append(f"Q {entry:x} {job:x} {slot:x} {scale:08x} {total:08x}")
            lines.append("G " + " ".join(f"{value:08x}" for value in grad))
            count += 1
    lines.append("E")
    write_lines(out / "sum.txt", lines)
    print(f"gen: {count} ordered sum requests")


if __name__ == "__main__":
    main()
