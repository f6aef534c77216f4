# 64-bit offsets across 2^32

import copy

import numpy as np

import bwd_model as bm
import bwd_scenario as bs
import sls_model as m
from scenario import ERR_BAG, ERR_POS, ERR_STATUS, random_bags, ring_reg

BOTH = ["default", "reduced"]
TRAIN = ["train_reduced"]

WRAP = 1 << 32
LOW = WRAP - 1
# Offset values must stay below 2^48, so 0xFFFF is the highest high half a test can use
TOP = (1 << 48) - 1
ROWS = 500


def indices(s, count, rows=ROWS):
    # Row 0 is left out, because a fetch from unwritten memory reads index 0
    return [int(i) for i in s.rng.integers(1, rows, count)]


def weights_of(s, bags):
    # Weights read under a pooling that does not use them
    return s.rng.standard_normal(sum(len(b) for b in bags)).astype(np.float32)


def straddle(s, cross, below, length, before=2, after=2, **kw):
    """A job whose bag of the given length holds the offsets cross - below to cross + length - below."""
    bags = [indices(s, int(s.rng.integers(0, 9))) for _ in range(before)]
    bags.append(indices(s, length))
    bags += [indices(s, int(s.rng.integers(0, 9))) for _ in range(after)]
    first = cross - below - sum(len(b) for b in bags[:before])
    kw.setdefault("dim", 8)
    if kw.pop("weights", False):
        kw["weights"] = weights_of(s, bags)
    return s.job(bags=bags, rows=ROWS, offset64=True, first_offset=first, **kw)


def broken(s, end, lengths, tail, **kw):
    """Valid bags of the given lengths that end at offset end, then the raw offsets of tail."""
    bags = [indices(s, n) for n in lengths] + [[] for _ in tail]
    offsets = [end - sum(lengths)]
    for n in lengths:
        offsets.append(offsets[-1] + n)
    kw.setdefault("dim", 8)
    return s.job(bags=bags, rows=ROWS, offset64=True, first_offset=offsets[0], offsets=offsets + tail,
                 **kw)


def follow(s, k):
    # Alternate a job across 2^32 with a plain job of 32-bit offsets
    if k % 2:
        return s.job(bags=random_bags(s.rng, 6, 0, 20, ROWS), dim=16, rows=ROWS)
    return straddle(s, WRAP, int(s.rng.integers(1, 20)), 24, dim=16)


def beats_before(job, bag):
    part = copy.copy(job)
    part.flat = [i for b in job.bags[:bag] for i in b]
    return m.row_beats(part)


def error_pairs(s, cases):
    """Each broken job with a clean job behind it, records, error registers and row beats checked.

    A case is (job, status, error bag). When the error bag is the job's last bag, no other bag may
    read rows, so the row beats of the pair are exact and show that the failing bag fetched nothing."""
    s.memory_timing(40, 200, 10, 10, 10)
    s.tready(80)
    s.check_ids()
    ring = 2
    r = s.setup_ring(ring, desc_size=2 * len(cases) + 1, cpl_size=4)
    for k, (job, status, bag) in enumerate(cases):
        after = follow(s, k)
        slot = r.tail

        # Check the model against the error rule, then run the pair
        s.cache_mark()
        res = s.submit(ring, [job, after])
        assert (res[0].status, res[0].error_bag, res[0].error_pos, len(res[0].bags)) == \
            (status, bag, 0, bag), f"case {k}: model gives {res[0].status:#x} at bag {res[0].error_bag}"
        assert res[1].status == m.ST_OK
        s.expect_records(ring, 2)

        # Read the error registers, which the clean job leaves alone
        s.read(ring_reg(ring, ERR_STATUS), (slot << 16) | status)
        s.read(ring_reg(ring, ERR_BAG), bag)
        s.read(ring_reg(ring, ERR_POS), 0)
        if bag == len(job.bags) - 1:
            s.cache_check(f"case_{k}", beats_before(job, bag) + m.row_beats(after))
    s.check_stream_done()
    s.max_cycles = 5000 * len(cases)


def offset64_straddle(s):
    s.memory_timing(40, 200, 10, 10, 10)
    s.tready(80)
    s.check_ids()
    jobs = []

    # Bags of 2^k - 1, 2^k and 2^k + 1 indices that hold 2^32 - 1 and 2^32
    for length in (1, 2, 3, 4, 7, 8, 15, 16, 17, 31, 32, 33, 63, 64, 65, 127, 128, 255, 256, 511, 1023):
        below = 1 if length == 1 else int(s.rng.integers(1, length))
        jobs.append(straddle(s, WRAP, below, length, log2_chunk=5 if length > 300 else 4))

    # Bags that end at 2^32 and start there, and empty bags at 2^32 - 1 and 2^32
    lengths = [2, 0, 1, 0, 0, 4, 3]
    jobs.append(s.job(bags=[indices(s, n) for n in lengths], dim=8, rows=ROWS, offset64=True,
                      first_offset=WRAP - 3))

    # Carries into high halves of several bits, and a borrow across bit 31 of the low half
    jobs.append(straddle(s, 0x8_0000_0000, 9, 40, index64=True, pool=m.POOL_WEIGHTED))
    jobs.append(straddle(s, 0x1_8000_0000, 20, 37, index64=True))
    jobs.append(straddle(s, 0x8000_0000_0000, 30, 50, pool=m.POOL_MEAN, weights=True))
    jobs.append(straddle(s, 0xFFFF_0000_0000, 17, 33, pool=m.POOL_MAX, index64=True))
    jobs.append(straddle(s, 0x0123_0000_0000, 1, 18, log2_chunk=4))

    # High half 0xFFFF up to the highest offset value
    bags = [indices(s, n) for n in (19, 0, 40, 5)]
    jobs.append(s.job(bags=bags, dim=8, rows=ROWS, offset64=True, index64=True,
                      weights=weights_of(s, bags), first_offset=TOP - sum(len(b) for b in bags)))
    s.setup_ring(1, desc_size=len(jobs) + 1, cpl_size=len(jobs) + 1)
    res = s.submit(1, jobs)
    assert all(r.status == m.ST_OK for r in res)
    s.expect_records(1, len(jobs))
    s.check_stream_done()
    s.max_cycles = 100000


def offset64_order(s):
    cases = [
        # One lower across 2^32, at bag 2 and at bag 0
        (broken(s, WRAP, [6, 5], [LOW]), m.ST_OFFSET_ORDER, 2),
        (broken(s, WRAP, [], [LOW]), m.ST_OFFSET_ORDER, 0),

        # Equal high halves and a lower low half, across bit 31 and after a bag across 2^32
        (broken(s, 0x1_8000_0000, [3, 16], [0x1_7FFF_FFFF]), m.ST_OFFSET_ORDER, 2),
        (broken(s, 0x3_0000_0010, [30], [0x3_0000_000F]), m.ST_OFFSET_ORDER, 1),

        # A higher low half under a lower high half
        (broken(s, 0x2_0000_0005, [4, 9], [0x1_0000_0009]), m.ST_OFFSET_ORDER, 2),
        (broken(s, 0x2_0000_0005, [12], [0x1_0000_0006]), m.ST_OFFSET_ORDER, 1),
        (broken(s, 0x1_0000_0000, [1], [0x7FFF_FFFF]), m.ST_OFFSET_ORDER, 1),

        # Bit 47 and the top of the offset range
        (broken(s, 0x8000_0000_0000, [7], [0x7FFF_FFFF_FFFF]), m.ST_OFFSET_ORDER, 1),
        (broken(s, 0xFFFF_0000_0000, [2, 8], [0xFFFE_FFFF_FFFF]), m.ST_OFFSET_ORDER, 2),
        (broken(s, TOP, [10], [0]), m.ST_OFFSET_ORDER, 1),

        # The first error decides: an order error before a long bag, and the reverse
        (broken(s, 0x1_0000_0003, [8], [0x0_FFFF_FFF0, 0x5_0000_0000]), m.ST_OFFSET_ORDER, 1),
        (broken(s, 0x1_0000_0003, [8], [0x2_0000_0003, 0x1_0000_0003]), m.ST_BAG_TOO_LONG, 1),
    ]
    error_pairs(s, cases)


def offset64_length(s):
    over = m.MAX_BAG + 1
    half = m.MAX_BAG // 2
    cases = [
        # High half one more without a wrap of the low half: 2^32 - 1, 2^32 and 2^32 + 1 indices
        (broken(s, 0x1_0000_0006, [5], [0x2_0000_0005]), m.ST_BAG_TOO_LONG, 1),
        (broken(s, 0x1_0000_0005, [5, 2], [0x2_0000_0005]), m.ST_BAG_TOO_LONG, 2),
        (broken(s, 0x1_0000_0005, [3], [0x2_0000_0006]), m.ST_BAG_TOO_LONG, 1),

        # High half two more with a borrow, 2^32 + 1 indices
        (broken(s, 0x0_FFFF_FFFF, [9], [0x2_0000_0000]), m.ST_BAG_TOO_LONG, 1),

        # The maximum plus one across 2^32, split in the middle, at each end and at bag 0
        (broken(s, WRAP - half, [6, 9], [WRAP - half + over]), m.ST_BAG_TOO_LONG, 2),
        (broken(s, WRAP - 1, [4], [WRAP - 1 + over]), m.ST_BAG_TOO_LONG, 1),
        (broken(s, WRAP - over, [11], [WRAP]), m.ST_BAG_TOO_LONG, 1),
        (broken(s, WRAP - over + 1, [], [WRAP + 1]), m.ST_BAG_TOO_LONG, 0),

        # The maximum plus one across bit 31 of the low half and up to the top of the offset range
        (broken(s, 0x7_8000_0000 - half, [7], [0x7_8000_0000 - half + over]), m.ST_BAG_TOO_LONG, 1),
        (broken(s, TOP - over, [3, 3], [TOP]), m.ST_BAG_TOO_LONG, 2),

        # Low halves one apart under far apart high halves, and the whole offset range
        (broken(s, 0x1_0000_0010, [16], [0xFFFF_0000_0011]), m.ST_BAG_TOO_LONG, 1),
        (broken(s, 0, [], [TOP]), m.ST_BAG_TOO_LONG, 0),
    ]
    error_pairs(s, cases)


def bwd_offset64(s):
    s.memory_timing(40, 200, 10, 10, 10)
    s.write_timing(aw_gap=20, w_gap=20, b_min=40, b_max=200)
    s.check_ids()
    rows = 120
    jobs = []
    expected = []

    def job(table, bags, first, offsets=None, **kw):
        return bs.Job(s, bags, 0, table=table, offset64=True, first_offset=first, offsets=offsets, **kw)

    def backward_straddle(table, cross, below, length, **kw):
        bags = [indices(s, n, rows) for n in (3, length, 5)]
        return job(table, bags, cross - below - 3, **kw)

    def backward_broken(table, end, lengths, tail, **kw):
        bags = [indices(s, n, rows) for n in lengths] + [[] for _ in tail]
        offsets = [end - sum(lengths)]
        for n in lengths:
            offsets.append(offsets[-1] + n)
        return job(table, bags, offsets[0], offsets + tail, **kw)

    # Clean jobs across 2^32 and across 0xFFFF_0000_0000, each optimizer and table format
    for opt, fmt, cross, pool in ((bm.OPT_SGD, bm.TABLE_FP32, WRAP, m.POOL_SUM),
                                  (bm.OPT_ADAGRAD, bm.TABLE_BF16, 0xFFFF_0000_0000, m.POOL_MEAN),
                                  (bm.OPT_SGD, bm.TABLE_BF16, 0x1_8000_0000, m.POOL_WEIGHTED)):
        table = bs.Table(s, rows=rows, dim=16, table_format=fmt)
        jobs.append(backward_straddle(table, cross, 7, 21, optimizer=opt, pool=pool))
        expected.append((m.ST_OK, 3))

    # Offset errors after a bag across 2^32, each with a clean job on the same table behind it
    over = m.MAX_BAG + 1
    for opt, end, lengths, tail, status in (
            (bm.OPT_SGD, WRAP, [6, 5], [LOW], m.ST_OFFSET_ORDER),
            (bm.OPT_ADAGRAD, 0x2_0000_0005, [4, 9], [0x1_0000_0009], m.ST_OFFSET_ORDER),
            (bm.OPT_SGD, 0x1_8000_0000, [3, 16], [0x1_7FFF_FFFF], m.ST_OFFSET_ORDER),
            (bm.OPT_SGD, 0x1_0000_0005, [3, 8], [0x2_0000_0005], m.ST_BAG_TOO_LONG),
            (bm.OPT_ADAGRAD, WRAP - over // 2, [2, 12], [WRAP - over // 2 + over], m.ST_BAG_TOO_LONG)):
        table = bs.Table(s, rows=rows, dim=16)
        jobs.append(backward_broken(table, end, lengths, tail, optimizer=opt))
        expected.append((status, len(lengths)))
        jobs.append(backward_straddle(table, WRAP, 2, 9, optimizer=opt))
        expected.append((m.ST_OK, 3))

    ring = 3
    s.setup_ring(ring, desc_size=len(jobs) + 1, cpl_size=len(jobs) + 1)
    res = s.submit(ring, jobs)
    got = [(r.status, r.error_bag if r.status else r.bags_emitted) for r in res]
    assert got == expected, f"model gives {got}"
    assert all(r.bags_emitted == r.error_bag and r.error_pos == 0 for r in res if r.status)
    s.expect_records(ring, len(jobs))
    slot = len(jobs) - 2
    s.read(ring_reg(ring, ERR_STATUS), (slot << 16) | m.ST_BAG_TOO_LONG)
    s.read(ring_reg(ring, ERR_BAG), 2)
    s.read(ring_reg(ring, ERR_POS), 0)
    s.max_cycles = 200000


TESTS = [
    dict(name="offset64_straddle", builds=BOTH, seed=85, build=offset64_straddle,
         doc="bags of 1 to 1,023 indices across 2^32, carries into high halves up to 2^48 - 1"),
    dict(name="offset64_order", builds=BOTH, seed=86, build=offset64_order,
         doc="offsets not monotonic across 2^32, bit 31 and bit 47, each followed by a clean job"),
    dict(name="offset64_length", builds=BOTH, seed=87, build=offset64_length,
         doc="bags of 2^24 + 1 and about 2^32 indices across 2^32, nothing of them read"),
    dict(name="bwd_offset64", builds=TRAIN, seed=88, build=bwd_offset64,
         doc="backward jobs across 2^32 and 0xFFFF_0000_0000, offset errors after them"),
]
