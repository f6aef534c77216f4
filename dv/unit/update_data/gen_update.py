#!/usr/bin/env python3
"""Scenario and expected rows for the gradient buffer and row path testbench."""

import argparse
import os
import sys

import ml_dtypes
import numpy as np

MEM_BASE = 0x0000_0123_4560_0000
MEM_BYTES = 1 << 20
LINE_BYTES = 64
PAGE_BYTES = 4096
JOBS = 8
POOL_MEAN = 2
GRAD_LINES = 256
CANON_FP32 = 0x7FC00000
CANON_BF16 = 0x7FC0


def random_fp32(rng, count, special=0.2):
    """FP32 bit patterns: mostly moderate values, some zeros, subnormals, infinities and NaNs."""
    sign = rng.integers(0, 2, count, dtype=np.uint32) << 31
    exp = rng.integers(112, 143, count, dtype=np.uint32) << 23
    man = rng.integers(0, 1 << 23, count, dtype=np.uint32)
    bits = sign | exp | man
    kind = rng.random(count)
    pick = rng.integers(0, 1 << 32, count, dtype=np.uint64).astype(np.uint32)
    cut = np.cumsum([0.3, 0.15, 0.1, 0.15, 0.3]) * special
    bits = np.where(kind < cut[0], sign | (man & 0x7FFFFF), bits)  # subnormal or zero
    bits = np.where((kind >= cut[0]) & (kind < cut[1]), sign, bits)  # signed zero
    bits = np.where((kind >= cut[1]) & (kind < cut[2]), sign | 0x7F800000, bits)  # infinity
    bits = np.where((kind >= cut[2]) & (kind < cut[3]), sign | 0x7F800000 | (man | 1), bits)
    bits = np.where((kind >= cut[3]) & (kind < cut[4]), pick, bits)  # any pattern
    return bits.astype(np.uint32)


def round_bf16(bits):
    """Round FP32 bit patterns to BF16, to nearest even, with the canonical NaN."""
    bits = bits.astype(np.uint64)
    nan = ((bits & 0x7F800000) == 0x7F800000) & ((bits & 0x007FFFFF) != 0)
    upper = bits >> 16
    round_up = ((bits >> 15) & 1) & (((bits & 0x7FFF) != 0) | ((bits >> 16) & 1)).astype(np.uint64)
    rounded = (upper + round_up) & 0xFFFF
    return np.where(nan, CANON_BF16, rounded).astype(np.uint16)


def error_beat(rng, beats, chance):
    """A beat to answer with a read error, often the first or last one, or -1."""
    if rng.random() >= chance:
        return -1
    return int(rng.choice([0, beats - 1, int(rng.integers(0, beats))]))


def canonical(values):
    bits = values.view(np.uint32).copy()
    bits[np.isnan(values)] = CANON_FP32
    return bits


def update(rows_v, g, scale, rate):
    """v' = sub(v, mul(rate, mul(scale, G))) in binary32, round to nearest even."""
    with np.errstate(all="ignore"):
        step = np.float32(rate) * (np.float32(scale) * g)
        return rows_v - step


class Layout:
    """Places regions in the byte memory without overlap, some of them across a 4 KB page."""

    def __init__(self, rng):
        self.rng = rng
        self.cursor = 64

    def place(self, size, cross=False):
        start = self.cursor + int(self.rng.integers(0, 200))
        if cross and size > 1:
            page_end = (start // PAGE_BYTES + 1) * PAGE_BYTES
            crossing = page_end - int(self.rng.integers(1, size))
            start = crossing if crossing >= start else crossing + PAGE_BYTES
        self.cursor = start + size
        if self.cursor + 4096 > MEM_BYTES:
            sys.exit("gen_update: memory too small for the scenario")
        return start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--mode", choices=["random", "rate"], default="random")
    parser.add_argument("--loads", type=int, default=40)
    parser.add_argument("--rows", type=int, default=140)
    parser.add_argument("--dims", default="", help="comma-separated dimensions of the jobs")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    mem = rng.integers(0, 256, MEM_BYTES, dtype=np.uint8)
    layout = Layout(rng)

    # Jobs: dimension and pooling
    if args.dims:
        dims = [int(d) for d in args.dims.split(",")]
    elif args.mode == "rate":
        dims = [1024, 16, 1024, 16]
    else:
        dims = [1, 1023, 1024]
        dims += [int(d) for d in rng.integers(1, 1025, JOBS - len(dims))]
    dims = (dims * JOBS)[:JOBS]
    pools = [int(p) for p in rng.integers(0, 4, JOBS)]
    pools[0] = POOL_MEAN
    pools[1] = POOL_MEAN
    if args.mode == "rate":
        pools = [POOL_MEAN] * JOBS

    # Gradient loads
    loads = []
    beats_total = 0
    for index in range(args.loads):
        if args.mode == "rate":
            job = index % 2 if args.dims == "" else index % len(dims)
        else:
            job = int(rng.integers(0, JOBS))
        dim = dims[job]
        size = 4 * dim
        addr = layout.place(size, cross=(rng.random() < 0.3))
        # Some gradients are +-2^-8, so that a BF16 row near 1.0 with unit scale and rate rounds
        # from an exact tie
        tie = args.mode == "random" and index % 13 == 5
        if tie:
            grad = (rng.integers(0, 2, dim, dtype=np.uint32) << 31) | 0x3B800000
        else:
            grad = random_fp32(rng, dim, special=0.0 if args.mode == "rate" else 0.1)
        mem[addr:addr + size] = np.frombuffer(grad.tobytes(), dtype=np.uint8)
        count = int(rng.choice([1, 2, 3, 7, 1 << 24, int(rng.integers(1, 1 << 24))]))
        beats = ((addr % LINE_BYTES) + size + LINE_BYTES - 1) // LINE_BYTES
        err_beat = error_beat(rng, beats, 0.2 if args.mode == "random" else 0.0)
        if pools[job] == POOL_MEAN:
            scale = np.float32(1.0) / np.float32(count)
        else:
            scale = np.float32(1.0)
        loads.append(dict(job=job, bag=int(rng.integers(0, 1 << 32)), addr=addr, count=count,
                          err_beat=err_beat, scale=scale, grad=grad.view(np.float32),
                          dim=dim, tie=tie))
        beats_total += beats

    # Rows: each updates with one loaded gradient; rows of neighbouring loads may interleave
    per_load = [[] for _ in loads]
    for _ in range(args.rows):
        per_load[int(rng.integers(0, len(loads)))].append(None)
    order = []
    for index in range(len(loads)):
        if not per_load[index]:
            per_load[index].append(None)
        order.extend([index] * len(per_load[index]))
    if args.mode == "random":
        for position in range(len(order) - 1):
            if order[position + 1] == order[position] + 1 and rng.random() < 0.3:
                order[position], order[position + 1] = order[position + 1], order[position]

    rows = []
    expected = []
    exp_line = 0
    for entry_seq, load_index in enumerate(order):
        load = loads[load_index]
        dim = load["dim"]
        bf16 = bool(rng.random() < 0.4) if args.mode == "random" else False
        tie = load["tie"] and rng.random() < 0.7
        bf16 = bf16 or tie
        size = (2 if bf16 else 4) * dim
        addr = layout.place(size, cross=(rng.random() < 0.3))
        special = 0.0 if args.mode == "rate" else 0.1
        if tie:
            sign = rng.integers(0, 2, dim, dtype=np.uint16) << 15
            near_one = 0x3F80 + rng.integers(1, 128, dim, dtype=np.uint16)
            values = (sign | near_one).astype(np.uint16)
            mem[addr:addr + size] = np.frombuffer(values.tobytes(), dtype=np.uint8)
            v = (values.astype(np.uint32) << 16).view(np.float32)
        elif bf16:
            values = round_bf16(random_fp32(rng, dim, special))
            mem[addr:addr + size] = np.frombuffer(values.tobytes(), dtype=np.uint8)
            v = (values.astype(np.uint32) << 16).view(np.float32)
        else:
            values = random_fp32(rng, dim, special)
            v = values.view(np.float32).copy()
            mem[addr:addr + size] = np.frombuffer(values.tobytes(), dtype=np.uint8)
        if rng.random() < 0.5:
            scale = load["scale"]
        else:
            scale = random_fp32(rng, 1, special)[0:1].view(np.float32)[0]
        rate = random_fp32(rng, 1, special)[0:1].view(np.float32)[0]
        if tie:
            scale = np.float32(1.0)
            rate = np.float32(1.0)

        # Make some elements cancel exactly to +0
        if not bf16 and args.mode == "random":
            with np.errstate(all="ignore"):
                step = np.float32(rate) * (np.float32(scale) * load["grad"])
            for lane in rng.integers(0, dim, max(1, dim // 50)):
                if np.isfinite(step[lane]):
                    v[lane] = step[lane]
            mem[addr:addr + size] = np.frombuffer(v.view(np.uint32).tobytes(), dtype=np.uint8)

        result = canonical(update(v, load["grad"], scale, rate))
        if bf16:
            out = round_bf16(result)
            # The explicit rounding must agree with ml_dtypes away from NaN
            finite = ~np.isnan(result.view(np.float32))
            check = result.view(np.float32).astype(ml_dtypes.bfloat16).view(np.uint16)
            if not np.array_equal(out[finite], check[finite]):
                sys.exit("gen_update: BF16 rounding disagrees with ml_dtypes")
            row_bytes = out.tobytes()
        else:
            row_bytes = result.astype(np.uint32).tobytes()
        beats = ((addr % LINE_BYTES) + size + LINE_BYTES - 1) // LINE_BYTES
        err_beat = error_beat(rng, beats, 0.15 if args.mode == "random" else 0.0)
        lines = (len(row_bytes) + LINE_BYTES - 1) // LINE_BYTES
        expected.append(row_bytes + bytes(lines * LINE_BYTES - len(row_bytes)))
        rows.append(dict(load=load_index, entry=entry_seq & 0xFF, addr=addr, bf16=int(bf16),
                         scale=int(np.float32(scale).view(np.uint32)),
                         rate=int(np.float32(rate).view(np.uint32)), err_beat=err_beat,
                         exp_line=exp_line))
        exp_line += lines
        beats_total += beats

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "mem.hex"), "w") as f:
        for line in range(MEM_BYTES // LINE_BYTES):
            f.write(mem[line * LINE_BYTES:(line + 1) * LINE_BYTES][::-1].tobytes().hex() + "\n")
    with open(os.path.join(args.out, "exp.hex"), "w") as f:
        data = b"".join(expected)
        for line in range(len(data) // LINE_BYTES):
            f.write(data[line * LINE_BYTES:(line + 1) * LINE_BYTES][::-1].hex() + "\n")
    with open(os.path.join(args.out, "scenario.txt"), "w") as f:
        f.write(f"{MEM_BASE:x} {JOBS} {len(loads)} {len(rows)} {exp_line}\n")
        for job in range(JOBS):
            f.write(f"{dims[job]} {pools[job]}\n")
        for load in loads:
            f.write(f"{load['job']} {load['bag']:x} {load['addr'] + MEM_BASE:x} {load['count']} "
                    f"{load['err_beat']} {int(load['scale'].view(np.uint32)):x} "
                    f"{int(load['err_beat'] >= 0)}\n")
        for row in rows:
            f.write(f"{row['load']} {row['entry']} {row['addr'] + MEM_BASE:x} {row['bf16']} "
                    f"{row['scale']:x} {row['rate']:x} {row['err_beat']} "
                    f"{int(row['err_beat'] >= 0)} {row['exp_line']}\n")
    print(f"gen_update: seed {args.seed}, {args.mode}, dims {dims}, {len(loads)} loads, "
          f"{len(rows)} rows, {beats_total} beats")


if __name__ == "__main__":
    main()
