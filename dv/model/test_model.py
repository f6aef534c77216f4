#!/usr/bin/env python3
"""Checks of the reference model against SoftFloat and a scalar float32 loop."""

import struct
import sys

import numpy as np
import softfloatpy as sf

import sls_model as m

failures = 0


def check(cond, msg):
    global failures
    if not cond:
        failures += 1
        print(f"FAIL: {msg}")


def sf32(bits):
    return sf.Float32.from_bytes(int(bits).to_bytes(4, "big"))


def bits_of(value):
    raw = int.from_bytes(value.to_bytes(), "big")
    # Canonical NaN, as every unit of the engine produces
    if (raw & 0x7F800000) == 0x7F800000 and (raw & 0x7FFFFF):
        return m.QNAN32
    return raw


def soft_add(a, b):
    return bits_of(sf.f32_add(sf32(a), sf32(b)))


def soft_tree(nodes):
    """Recursive definition: each level pairs neighbours, an odd last node moves up."""
    if len(nodes) == 1:
        return nodes[0]
    nxt = []
    for i in range(0, len(nodes) - 1, 2):
        left, right = nodes[i], nodes[i + 1]
        if left is None or right is None:
            nxt.append(right if left is None else left)
        else:
            nxt.append([soft_add(x, y) for x, y in zip(left, right)])
    if len(nodes) % 2:
        nxt.append(nodes[-1])
    return soft_tree(nxt)


def random_bits(rng, n):
    kind = rng.integers(0, 10, n)
    out = (rng.standard_normal(n) * np.exp2(rng.integers(-30, 30, n))).astype(np.float32).view(np.uint32)
    out = out.copy()
    out[kind == 0] = rng.integers(0, 0x800000, int((kind == 0).sum()))            # subnormal
    out[kind == 1] |= 0x80000000
    sel = kind == 2
    out[sel] = (out[sel] & 0x807FFFFF) | (0x7E << 23)                             # near overflow
    return out.astype(np.uint32)


def test_order(rng):
    for trial in range(60):
        dim = int(rng.integers(1, 6))
        chunk = int(rng.choice([1, 2, 4, 16]))
        nrows = int(rng.integers(1, 80))
        rows = [random_bits(rng, dim) for _ in range(nrows)]
        if trial % 5 == 0:
            rows[int(rng.integers(0, nrows))][0] = 0x7F800000
        empty = [rng.random() < 0.2 for _ in range(nrows)]

        # Scalar reference with SoftFloat
        soft_parts = []
        for c in range(0, nrows, chunk):
            acc = None
            for r in range(c, min(c + chunk, nrows)):
                if empty[r]:
                    continue
                vals = [bits_of(sf32(x)) for x in rows[r]]
                acc = vals if acc is None else [soft_add(a, b) for a, b in zip(acc, vals)]
            soft_parts.append(acc)
        expect = soft_tree(soft_parts)

        # Model
        parts = []
        for c in range(0, nrows, chunk):
            sel = [m.canon(m.as_f32(rows[r])) for r in range(c, min(c + chunk, nrows)) if not empty[r]]
            parts.append(m.chunk_partial(sel, m.f32_add))
        got = m.tree_combine(parts, m.f32_add)
        stacked = m.stack_combine(parts, m.f32_add)
        if expect is None:
            check(got is None and stacked is None, f"trial {trial}: empty bag")
            continue
        got_bits = [int(x) for x in m.as_bits(got)]
        check(got_bits == expect, f"trial {trial}: tree sum {got_bits} != SoftFloat {expect}")
        check([int(x) for x in m.as_bits(stacked)] == expect, f"trial {trial}: stack scheme differs")


def test_bound(rng):
    for _ in range(20):
        n = int(rng.integers(2, 3000))
        terms = [m.as_f32(random_bits(rng, 8) & 0xBFFFFFFF) for _ in range(n)]
        parts = [m.chunk_partial(terms[c:c + 16], m.f32_add) for c in range(0, n, 16)]
        check(m.sum_error_ok(terms, m.tree_combine(parts, m.f32_add)), "error bound")
    # A sum that ignores a term must fail the bound
    terms = [np.full(1, 1.0, np.float32), np.full(1, 2.0 ** -10, np.float32)]
    check(not m.sum_error_ok(terms, np.full(1, 1.0, np.float32)), "bound check cannot fail")


def test_max():
    a = m.as_f32(np.array([0x80000000, 0x00000000, 0x7FC00001, 0x3F800000, 0xFF800000], np.uint32))
    b = m.as_f32(np.array([0x00000000, 0x80000000, 0x3F800000, 0xFF800001, 0xFF800000], np.uint32))
    got = [int(x) for x in m.as_bits(m.f32_max(a, b))]
    check(got == [0, 0, m.QNAN32, m.QNAN32, 0xFF800000], f"max semantics {list(map(hex, got))}")


def test_output(rng):
    bits = random_bits(rng, 4000)
    bits[:4] = [0x7F800001, 0xFFC00000, 0x477FF000, 0x477FEFFF]
    vals = m.as_f32(bits)
    half = np.frombuffer(m.encode_output(m.OUT_FP16, vals), np.uint16)
    brain = np.frombuffer(m.encode_output(m.OUT_BF16, vals), np.uint16)
    for i, b in enumerate(bits):
        x = sf32(b)
        h = int.from_bytes(sf.f32_to_f16(x).to_bytes(), "big")
        g = int.from_bytes(sf.f32_to_bf16(x).to_bytes(), "big")
        if (h & 0x7C00) == 0x7C00 and (h & 0x3FF):
            h = m.QNAN16
        if (g & 0x7F80) == 0x7F80 and (g & 0x7F):
            g = m.QNANBF16
        check(int(half[i]) == h, f"FP16 of {b:08x}: {int(half[i]):04x} != {h:04x}")
        check(int(brain[i]) == g, f"BF16 of {b:08x}: {int(brain[i]):04x} != {g:04x}")


def test_dequant(rng):
    for fmt in (m.ROW_INT8, m.ROW_INT4):
        raw = m.encode_row(fmt, np.zeros(7, np.float32), rng)
        got = m.decode_row(fmt, raw, 7)
        scale, bias = np.frombuffer(raw[-4:], np.float16)
        for k in range(7):
            q = raw[k] if fmt == m.ROW_INT8 else (raw[k // 2] >> (4 * (k % 2))) & 0xF
            s = bits_of(sf.f32_mul(sf.Float32.from_f16(sf.Float16.from_bytes(scale.tobytes()[::-1])),
                                   sf.Float32.from_float(float(q))))
            x = soft_add(s, bits_of(sf.Float32.from_f16(sf.Float16.from_bytes(bias.tobytes()[::-1]))))
            check(int(m.as_bits(got[k:k + 1])[0]) == x, f"dequant format {fmt} element {k}")


def test_layout(rng):
    alloc = m.Allocator()
    job = m.Job(rng, alloc, bags=[[1, 2], [], [3]], dim=1023, rows=9, stride=4093, table_skew=1,
                pad_index=7, log2_chunk=5, index64=True, out_fmt=m.OUT_FP16)
    desc = job.descriptor()
    check(struct.unpack_from("<Q", desc, 0)[0] == job.table_base, "descriptor table base")
    ctl = struct.unpack_from("<I", desc, 0x10)[0]
    check(ctl & 0x7FF == 1023 and (ctl >> 24) & 0xF == 5 and (ctl >> 17) & 1 and (ctl >> 19) & 1
          and (ctl >> 22) & 3 == m.OUT_FP16, "descriptor control word")
    check(struct.unpack_from("<I", desc, 0x14)[0] == 3, "descriptor bag count")
    mem = m.Memory()
    job.place(mem)
    res = m.evaluate(job, mem)
    beats = m.stream_beats(job, res, 2)
    check(len(beats) == 3 * 32, "beats per bag of 1,023 FP16 values")
    check(beats[31][1] == (1 << 62) - 1 and beats[31][2] == 1, "last beat keep and TLAST")
    check(beats[32][3] == (2 << 33) | 1, "TUSER ring and bag")
    rec = m.completion_record(res, 5)
    check(rec == struct.pack("<IIII", 5 << 16, 3, 0, 0), "completion record")


def test_errors(rng):
    alloc = m.Allocator()
    mem = m.Memory()
    job = m.Job(rng, alloc, bags=[[1], [2, 3], [1, 50, 60], [70]], dim=4, rows=40, bounds_abort=True)
    job.place(mem)
    res = m.evaluate(job, mem)
    check(res.status == m.ST_OUT_OF_RANGE and len(res.bags) == 2 and res.error_bag == 2
          and res.error_pos == 1, "abort at the first out-of-range index")
    job = m.Job(rng, alloc, bags=[[1], [50], [2]], dim=4, rows=40)
    job.place(mem)
    res = m.evaluate(job, mem)
    check(res.status == m.ST_OK and res.bags[1][1] and not res.bags[0][1]
          and not res.bags[1][0].any() and res.zeroed, "zero policy")


def test_long_bag(rng):
    """The array form of a long bag against the scalar loop, bit for bit."""
    cases = [dict(), dict(pool=m.POOL_WEIGHTED), dict(pool=m.POOL_MAX), dict(pool=m.POOL_MEAN),
             dict(pad_index=5), dict(oob=True), dict(oob=True, pool=m.POOL_WEIGHTED),
             dict(oob=True, abort=True), dict(error=True), dict(all_pad=True)]
    for case in cases:
        alloc = m.Allocator()
        mem = m.Memory()
        rows = 40
        length = int(rng.integers(300, 700))
        bag = [int(i) for i in rng.integers(0, rows, length)]
        if case.get("oob"):
            for p in rng.integers(0, length, 3):
                bag[int(p)] = rows + int(p)
        if case.get("all_pad"):
            bag = [5] * length
            case = dict(case, pad_index=5)
        pool = case.get("pool", m.POOL_SUM)
        job = m.Job(rng, alloc, bags=[[1, 2], bag, [3]], dim=5, rows=rows, pool=pool,
                    log2_chunk=int(rng.choice([4, 6])), pad_index=case.get("pad_index"),
                    bounds_abort=case.get("abort", False))
        job.place(mem)
        ranges = []
        if case.get("error"):
            addr = job.table_base + bag[length // 2] * job.stride
            ranges = [(addr, addr)]
        saved = m.LONG_BAG
        try:
            m.LONG_BAG = 1 << 30
            scalar = m.evaluate(job, mem, ranges)
            m.LONG_BAG = 64
            arrays = m.evaluate(job, mem, ranges)
        finally:
            m.LONG_BAG = saved
        same = (scalar.status, scalar.error_bag, scalar.error_pos, len(scalar.bags)) == \
            (arrays.status, arrays.error_bag, arrays.error_pos, len(arrays.bags))
        for (a, za), (b, zb) in zip(scalar.bags, arrays.bags):
            same = same and za == zb and m.as_bits(a).tobytes() == m.as_bits(b).tobytes()
        check(same, f"long bag {case}: status {scalar.status:x} and {arrays.status:x}")


def fp8_value(fmt, code):
    """Value of an FP8 code from its fields, as float32 bits, NaN canonical."""
    bias, man_bits = (7, 3) if fmt == m.ROW_E4M3 else (15, 2)
    sign = -1.0 if code & 0x80 else 1.0
    exp = (code >> man_bits) & ((1 << (7 - man_bits)) - 1)
    man = code & ((1 << man_bits) - 1)
    if fmt == m.ROW_E4M3 and exp == 15 and man == 7:
        return m.QNAN32
    if fmt == m.ROW_E5M2 and exp == 31:
        return m.QNAN32 if man else int(m.as_bits(np.float32(sign * np.inf)))
    if exp == 0:
        value = sign * man * 2.0 ** (1 - bias - man_bits)
    else:
        value = sign * (1 + man / 2 ** man_bits) * 2.0 ** (exp - bias)
    return int(m.as_bits(np.float32(value)))


def test_fp8(rng):
    # Every code against its fields
    for fmt in (m.ROW_E4M3, m.ROW_E5M2):
        got = m.as_bits(m.decode_row(fmt, bytes(range(256)), 256))
        for code in range(256):
            check(int(got[code]) == fp8_value(fmt, code),
                  f"format {fmt} code {code:02x}: {int(got[code]):08x} != {fp8_value(fmt, code):08x}")
        check(m.row_bytes(fmt, 1023) == 1023, f"format {fmt} row size")

    # Code table classes by value
    table = [
        (m.ROW_E4M3, 0x00, 0x00000000), (m.ROW_E4M3, 0x80, 0x80000000),
        (m.ROW_E4M3, 0x01, 0x3B000000), (m.ROW_E4M3, 0x87, 0xBC600000),
        (m.ROW_E4M3, 0x08, 0x3C800000), (m.ROW_E4M3, 0x78, 0x43800000),
        (m.ROW_E4M3, 0x7E, 0x43E00000), (m.ROW_E4M3, 0xFE, 0xC3E00000),
        (m.ROW_E4M3, 0x7F, m.QNAN32), (m.ROW_E4M3, 0xFF, m.QNAN32),
        (m.ROW_E5M2, 0x00, 0x00000000), (m.ROW_E5M2, 0x80, 0x80000000),
        (m.ROW_E5M2, 0x01, 0x37800000), (m.ROW_E5M2, 0x83, 0xB8400000),
        (m.ROW_E5M2, 0x04, 0x38800000), (m.ROW_E5M2, 0x3C, 0x3F800000),
        (m.ROW_E5M2, 0x7B, 0x47600000), (m.ROW_E5M2, 0xFB, 0xC7600000),
        (m.ROW_E5M2, 0x7C, 0x7F800000), (m.ROW_E5M2, 0xFC, 0xFF800000),
        (m.ROW_E5M2, 0x7D, m.QNAN32), (m.ROW_E5M2, 0x7E, m.QNAN32), (m.ROW_E5M2, 0xFF, m.QNAN32),
    ]
    for fmt, code, bits in table:
        got = int(m.as_bits(m.decode_row(fmt, bytes([code]), 1))[0])
        check(got == bits, f"format {fmt} code {code:02x}: {got:08x} != {bits:08x}")
    check(float(m.decode_row(m.ROW_E4M3, b"\x7e", 1)[0]) == 448.0, "E4M3 largest finite 448")
    check(float(m.decode_row(m.ROW_E5M2, b"\x7b", 1)[0]) == 57344.0, "E5M2 largest finite 57,344")
    check(float(m.decode_row(m.ROW_E4M3, b"\x01", 1)[0]) == 2.0 ** -9, "E4M3 smallest subnormal")
    check(float(m.decode_row(m.ROW_E5M2, b"\x01", 1)[0]) == 2.0 ** -16, "E5M2 smallest subnormal")

    # Random rows stay finite unless every code is asked for
    for fmt in (m.ROW_E4M3, m.ROW_E5M2):
        raw = m.encode_row(fmt, np.zeros(4096, np.float32), rng)
        check(len(raw) == 4096 and np.all(np.isfinite(m.decode_row(fmt, raw, 4096))),
              f"format {fmt} finite codes")
        raw = m.encode_row(fmt, np.zeros(4096, np.float32), rng, every_code=True)
        check(len(set(raw)) == 256, f"format {fmt} every code drawn")

    # Pooling of FP8 rows: max with NaN and infinities, sum to infinity, mean
    alloc = m.Allocator()
    mem = m.Memory()
    job = m.Job(rng, alloc, bags=[[0, 1], [1, 2], [2, 3], [0, 3]], dim=1, rows=4,
                row_fmt=m.ROW_E5M2, pool=m.POOL_MAX, table_skew=3)
    for i, code in enumerate([0x7C, 0xFC, 0x7D, 0x7B]):
        mem.write(job.table_base + i, bytes([code]))
    got = [int(m.as_bits(v)[0]) for v, _ in m.evaluate(job, mem).bags]
    check(got == [0x7F800000, m.QNAN32, m.QNAN32, 0x7F800000], f"E5M2 max {list(map(hex, got))}")
    job = m.Job(rng, alloc, bags=[[0, 1], [0, 0], [1, 1, 1]], dim=1, rows=2, row_fmt=m.ROW_E4M3,
                pool=m.POOL_MEAN)
    mem.write(job.table_base, bytes([0x7E, 0xFE]))
    got = [float(v[0]) for v, _ in m.evaluate(job, mem).bags]
    check(got == [0.0, 448.0, -448.0], f"E4M3 mean {got}")
    job = m.Job(rng, alloc, bags=[[0, 1]], dim=1, rows=2, row_fmt=m.ROW_E5M2)
    mem.write(job.table_base, bytes([0x7C, 0xFC]))
    check(int(m.as_bits(m.evaluate(job, mem).bags[0][0])[0]) == m.QNAN32, "E5M2 inf + -inf")

    # Rows of D bytes at odd addresses across 4 KB pages, with the bytes between them untouched
    for fmt in (m.ROW_E4M3, m.ROW_E5M2):
        mem = m.Memory()
        alloc = m.Allocator(0x2000_0000)
        job = m.Job(rng, alloc, bags=[list(range(8))], dim=1023, rows=8, row_fmt=fmt, stride=1025,
                    table_skew=4095 - 64)
        mem.write(job.table_base - 1, bytes([0xA5]) * (8 * 1025 + 2))
        job.place(mem)
        crossed = 0
        for i in range(8):
            addr = job.table_base + i * 1025
            crossed += addr // 4096 != (addr + 1022) // 4096
            check(mem.read(addr + 1023, 2) == b"\xa5\xa5", f"format {fmt} row {i} gap bytes")
        check(crossed >= 2, f"format {fmt}: {crossed} rows across a page")
        check(mem.read(job.table_base - 1, 1) == b"\xa5", f"format {fmt} byte before the table")
        rows = [mem.read(job.table_base + i * 1025, 1023) for i in range(8)]
        pooled = m.evaluate(job, mem).bags[0][0]
        check(m.as_bits(pooled).tobytes() == m.as_bits(m.tree_combine(
            [m.chunk_partial([m.decode_row(fmt, r, 1023) for r in rows], m.f32_add)], m.f32_add)).tobytes(),
            f"format {fmt} pooled row from the placed bytes")

    # Code 7 is a descriptor error, 5 and 6 are not
    for fmt, bad in [(m.ROW_E4M3, False), (m.ROW_E5M2, False), (7, True)]:
        job = m.Job(rng, alloc, bags=[[0]], dim=4, rows=2, row_fmt=fmt)
        check(job.descriptor_error() == bad, f"row format {fmt} descriptor rule")
        check((job.control_word() >> 12) & 7 == fmt, f"row format {fmt} control word")


def main():
    rng = np.random.default_rng(7)
    for name, fn in [("summation order", lambda: test_order(rng)), ("error bound", lambda: test_bound(rng)),
                     ("max", test_max), ("output rounding", lambda: test_output(rng)),
                     ("dequantization", lambda: test_dequant(rng)), ("layout", lambda: test_layout(rng)),
                     ("errors", lambda: test_errors(rng)), ("long bag", lambda: test_long_bag(rng)),
                     ("FP8 rows", lambda: test_fp8(rng))]:
        before = failures
        fn()
        print(f"{'PASS' if failures == before else 'FAIL'} model {name}")
    print(f"model checks: {failures} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
