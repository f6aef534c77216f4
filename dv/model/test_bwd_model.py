#!/usr/bin/env python3
"""Checks of the backward model against a scalar SoftFloat loop."""

import struct
import sys

import ml_dtypes
import numpy as np
import softfloatpy as sf

import bwd_model as bm
import sls_model as m

failures = 0


def check(cond, msg):
    global failures
    if not cond:
        failures += 1
        print(f"FAIL: {msg}")


# Scalar arithmetic, every operation in SoftFloat

def soft(bits):
    return sf.Float32.from_bytes(int(bits).to_bytes(4, "big"))


def bits(value):
    raw = int.from_bytes(value.to_bytes(), "big")
    if (raw & 0x7F800000) == 0x7F800000 and (raw & 0x7FFFFF):
        return m.QNAN32
    return raw


def s_add(a, b):
    return bits(sf.f32_add(soft(a), soft(b)))


def s_sub(a, b):
    return bits(sf.f32_add(soft(a), sf.f32_neg(soft(b))))


def s_mul(a, b):
    return bits(sf.f32_mul(soft(a), soft(b)))


def s_div(a, b):
    return bits(sf.f32_div(soft(a), soft(b)))


def s_sqrt(a):
    return bits(sf.f32_sqrt(soft(a)))


def s_to_bf16(a):
    half = int.from_bytes(sf.f32_to_bf16(soft(a)).to_bytes(), "big")
    if (half & 0x7F80) == 0x7F80 and (half & 0x7F):
        return m.QNANBF16
    return half


def s_tree(nodes):
    """Pairs (0, 1), (2, 3) and so on level by level; an odd last node moves up."""
    while len(nodes) > 1:
        nxt = [s_add(nodes[k], nodes[k + 1]) for k in range(0, len(nodes) - 1, 2)]
        if len(nodes) % 2:
            nxt.append(nodes[-1])
        nodes = nxt
    return nodes[0]


def s_square_sum(g, chunk):
    partials = []
    for c in range(0, len(g), chunk):
        acc = None
        for x in g[c:c + chunk]:
            sq = s_mul(x, x)
            acc = sq if acc is None else s_add(acc, sq)
        partials.append(acc)
    return s_tree(partials)


def words(raw):
    return list(struct.unpack(f"<{len(raw) // 4}I", raw))


def halves(raw):
    return list(struct.unpack(f"<{len(raw) // 2}H", raw))


def scalar_backward(job, mem):
    """Batch order, one element at a time; returns (status, bag, pos, zeroed, updates, image)."""
    image = {}

    def read(addr, length):
        return bytes(image.get(addr + k, mem.read(addr + k, 1)[0]) for k in range(length))

    def write(addr, data):
        for k, byte in enumerate(data):
            image[addr + k] = byte

    dim = job.dim
    chunk = 1 << job.log2_chunk
    bf16 = job.table_format == bm.TABLE_BF16
    updates = []
    zeroed = False
    inv_dim = s_div(bm.ONE, bits(sf.ui32_to_f32(sf.UInt32.from_int(dim))))
    for b in range(len(job.bags)):
        bag = job.bags[b]
        n = len([i for i in bag if not (job.pad_en and i == job.pad_index)])
        grad = words(read(job.grad_base + b * job.grad_stride, 4 * dim))
        for p, index in enumerate(bag):
            if job.pad_en and index == job.pad_index:
                continue
            if index >= job.rows:
                if job.bounds_abort:
                    return (m.ST_OUT_OF_RANGE, b, p, zeroed, updates, image)
                zeroed = True
                continue
            if job.pool == m.POOL_WEIGHTED:
                w = int(np.float32(job.weights[job.offsets[b] - job.base_pos + p]).view(np.uint32))
                g = [s_mul(w, x) for x in grad]
            elif job.pool == m.POOL_MEAN:
                inv_n = s_div(bm.ONE, bits(sf.ui32_to_f32(sf.UInt32.from_int(n))))
                g = [s_mul(x, inv_n) for x in grad]
            else:
                g = [bits(soft(x)) for x in grad]
            row_addr = job.table_base + index * job.stride
            rate = job.lr
            state_addr = state_data = None
            if job.optimizer == bm.OPT_ADAGRAD:
                state_addr = job.state_base + 4 * index
                s = words(read(state_addr, 4))[0]
                s = s_add(s, s_mul(s_square_sum(g, chunk), inv_dim))
                rate = s_div(job.lr, s_add(s_sqrt(s), job.eps))
                state_data = struct.pack("<I", s)
                write(state_addr, state_data)
            if bf16:
                v = [h << 16 for h in halves(read(row_addr, 2 * dim))]
                new = [s_to_bf16(s_sub(x, s_mul(rate, y))) for x, y in zip(v, g)]
                row_data = struct.pack(f"<{dim}H", *new)
            else:
                v = words(read(row_addr, 4 * dim))
                row_data = struct.pack(f"<{dim}I", *[s_sub(x, s_mul(rate, y)) for x, y in zip(v, g)])
            write(row_addr, row_data)
            updates.append((b, p, index, row_data, state_data))
    return (m.ST_OK, len(job.bags), 0, zeroed, updates, image)


# Checks

def test_bf16(rng):
    pattern = rng.integers(0, 1 << 32, 20000, dtype=np.uint64).astype(np.uint32)
    pattern[:8] = [0x7F7FFFFF, 0x7F7F8000, 0x3F808000, 0x3F818000, 0x00008000, 0x80018000, 0xFF800001,
                   0x7FFFFFFF]
    values = pattern.view(np.float32)
    got = bm.round_bf16(values)
    ref = values.astype(ml_dtypes.bfloat16).view(np.uint16).copy()
    ref[np.isnan(values)] = m.QNANBF16
    bad = np.nonzero(got != ref)[0]
    check(len(bad) == 0, f"BF16 rounding differs from ml_dtypes at {[hex(int(pattern[k])) for k in bad[:4]]}")
    soft_ref = [s_to_bf16(int(x)) for x in pattern[:3000]]
    check(list(map(int, got[:3000])) == soft_ref, "BF16 rounding differs from SoftFloat")
    halfs = rng.integers(0, 1 << 16, 5000, dtype=np.uint32).astype(np.uint16)
    wide = bm.widen_bf16(halfs.tobytes(), len(halfs))
    same = halfs.view(ml_dtypes.bfloat16).astype(np.float32).view(np.uint32) == wide.view(np.uint32)
    check(bool(np.all(same | np.isnan(wide))), "BF16 widening")


def test_scalar_ops(rng):
    pattern = rng.integers(0, 1 << 32, (3000, 2), dtype=np.uint64)
    pattern[:6] = [[0x3F800000, 0x40400000], [0, 0], [0x80000000, 0x7F800000], [1, 0x3F000000],
                   [0xBF800000, 0x3F800000], [0x7F800000, 0x7F800000]]
    for a, b in pattern:
        check(bm.div_bits(int(a), int(b)) == s_div(int(a), int(b)), f"div {int(a):08x} {int(b):08x}")
        check(bm.sqrt_bits(int(a)) == s_sqrt(int(a)), f"sqrt {int(a):08x}")
    for n in [1, 2, 3, 7, 160, 65536, 1 << 24]:
        check(bm.reciprocal_bits(n) == s_div(bm.ONE, bits(sf.ui32_to_f32(sf.UInt32.from_int(n)))), f"1 / {n}")


def test_square_sum(rng):
    for trial in range(40):
        dim = int(rng.integers(1, 300))
        log2c = 4 if trial % 2 else int(rng.integers(4, 9))
        g = (rng.standard_normal(dim) * np.exp2(rng.integers(-70, 60, dim))).astype(np.float32)
        got = bm.square_sum(type("J", (), {"log2_chunk": log2c})(), g)
        want = s_square_sum([int(x) for x in g.view(np.uint32)], 1 << log2c)
        check(got == want, f"square sum D {dim} C {1 << log2c}: {got:08x} != {want:08x}")
        squares = [m.f32_mul(g[j:j + 1], g[j:j + 1]) for j in range(dim)]
        check(m.sum_error_ok(squares, m.as_f32(np.uint32([got]))), f"square sum D {dim}: error bound")


def random_job(rng, alloc, trial):
    rows = int(rng.integers(4, 40))
    dim = int(rng.choice([1, 3, 16, 17, 40, 64, 100]))
    pool = int(rng.choice([m.POOL_SUM, m.POOL_WEIGHTED, m.POOL_MEAN]))
    pad = int(rng.integers(0, rows)) if trial % 3 == 0 else None
    bags = []
    for _ in range(int(rng.integers(1, 8))):
        bag = [int(x) for x in rng.integers(0, rows + 2 if trial % 4 == 1 else rows, int(rng.integers(0, 12)))]
        if rng.random() < 0.3 and bag:
            bag = [bag[0]] * len(bag)
        bags.append(bag)
    return bm.BackwardJob(rng, alloc, bags=bags, dim=dim, rows=rows, pool=pool, pad_index=pad,
                          optimizer=trial % 2, table_format=(trial // 2) % 2,
                          log2_chunk=4 if trial % 5 else 5, stride=None if trial % 3 else 4 * dim + 5,
                          table_skew=trial % 7, grads="special" if trial % 6 == 5 else "normal",
                          states="special" if trial % 8 == 7 else "random")


def test_jobs(rng):
    alloc = m.Allocator()
    for trial in range(48):
        job = random_job(rng, alloc, trial)
        mem = m.Memory()
        job.place(mem)
        res = bm.evaluate_backward(job, mem)
        status, bag, pos, zeroed, updates, image = scalar_backward(job, mem)
        name = f"job {trial} (D {job.dim}, pool {job.pool}, opt {job.optimizer}, table {job.table_format})"
        check(res.status == status and res.zeroed == zeroed, f"{name}: status or zeroed")
        if status != m.ST_OK:
            check(res.error_bag == bag and res.error_pos == pos and res.bags_emitted == bag,
                  f"{name}: stop position")
        got = [(u.bag, u.pos, u.index, u.row_data, u.state_data) for u in res.updates]
        check(got == updates, f"{name}: {len(got)} updates differ from the scalar loop ({len(updates)})")
        for addr, byte in image.items():
            if res.memory.read(addr, 1)[0] != byte:
                check(False, f"{name}: image byte {addr:x}")
                break


def test_errors(rng):
    alloc = m.Allocator()
    mem = m.Memory()
    job = bm.BackwardJob(rng, alloc, bags=[[1, 1], [2, 30, 3], [4]], dim=8, rows=20, bounds_abort=True)
    job.place(mem)
    res = bm.evaluate_backward(job, mem)
    check(res.status == m.ST_OUT_OF_RANGE and (res.error_bag, res.error_pos, res.bags_emitted) == (1, 1, 1)
          and len(res.updates) == 3 and not res.unspecified, "bounds abort applies the updates before p")

    # A row read error stops at the first position that names the row, and leaves the batch unspecified
    row = job.row_addr(2)
    res = bm.evaluate_backward(job, mem, read_errors=[(row, row)])
    check(res.status == m.ST_READ_ERROR and (res.error_bag, res.error_pos) == (1, 0)
          and len(res.unspecified) == 4, "row read error")

    # A gradient read error belongs to the bag's first position that updates
    job = bm.BackwardJob(rng, alloc, bags=[[1], [7, 25, 2]], dim=40, rows=20, pad_index=7)
    job.place(mem)
    grad = job.grad_addr(1) + 4 * job.dim - 1
    res = bm.evaluate_backward(job, mem, read_errors=[(grad, grad)])
    check(res.status == m.ST_READ_ERROR and (res.error_bag, res.error_pos) == (1, 2) and res.zeroed,
          "gradient read error")
    res = bm.evaluate_backward(job, mem, write_errors=[(job.row_addr(2), job.row_addr(2))])
    check(res.status == bm.ST_WRITE_ERROR and (res.error_bag, res.error_pos) == (1, 2), "write error")

    # Offsets out of order stop at position 0 of the bag
    job = bm.BackwardJob(rng, alloc, bags=[[1], [2], [3]], dim=8, rows=20, offsets=[0, 1, 0, 3])
    job.place(mem)
    res = bm.evaluate_backward(job, mem)
    check(res.status == m.ST_OFFSET_ORDER and (res.error_bag, res.error_pos) == (1, 0) and len(res.updates) == 1,
          "offset order")

    # Descriptor rules of backward jobs
    for kw, bad in [(dict(pool=m.POOL_MAX), True), (dict(optimizer=bm.OPT_ADAGRAD, state_base=0x1002), True),
                    (dict(optimizer=bm.OPT_SGD, state_base=0x1002), False), (dict(desc_row_fmt=3), False),
                    (dict(desc_row_fmt=5), False), (dict(desc_row_fmt=6), False),
                    (dict(desc_row_fmt=7), True)]:
        job = bm.BackwardJob(rng, alloc, bags=[[1]], dim=8, rows=20, **kw)
        check(bm.descriptor_error(job) == bad, f"descriptor rule {kw}")
    check(bm.descriptor_error(bm.BackwardJob(rng, alloc, bags=[[1]], dim=8, rows=20), training=False),
          "backward job in the inference variant")


def main():
    rng = np.random.default_rng(11)
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    for name, fn in [("BF16 conversion", test_bf16), ("division and square root", test_scalar_ops),
                     ("ordered square sum", test_square_sum), ("backward jobs", test_jobs),
                     ("backward errors", test_errors)]:
        before = failures
        print(f"backward model {name}: running", flush=True)
        fn(rng)
        print(f"{'PASS' if failures == before else 'FAIL'} backward model {name}", flush=True)
    print(f"backward model checks: {failures} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
