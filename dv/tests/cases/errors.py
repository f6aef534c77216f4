# Software abort, bus errors, offset errors and resets at chosen points

import numpy as np

import sls_model as m
from scenario import (CTRL, CPL_TAIL, DESC_HEAD, DESC_LO, ERR_BAG, ERR_POS, ERR_STATUS, IRQ_STATUS, STATUS,
                      busy_memory, random_bags, ring_reg)

BOTH = ["default", "reduced"]
ST_WRITE_ERROR = 0x07
WAIT_LIMIT = 200000


def sw_abort(s, control=0x2):
    busy_memory(s)
    s.check_ids()
    rows = 2000
    s.setup_ring(0, desc_size=4, cpl_size=4)
    s.setup_ring(1, desc_size=8, cpl_size=8)

    # Abort a long job on ring 0 in mid-flight, while ring 1 has three jobs queued behind it
    long_job = s.job(bags=random_bags(s.rng, 3000, 1, 40, rows), dim=16, rows=rows, log2_chunk=4)
    s.submit_abortable(0, [long_job])
    s.delay(40)
    other = [s.job(bags=random_bags(s.rng, 60, 0, 40, rows), dim=24, rows=rows, log2_chunk=4)
             for _ in range(3)]
    s.submit(1, other)
    s.delay(4000)
    s.write(ring_reg(0, CTRL), control)
    s.expect_aborted(0, 1, require=True)
    s.free_records(0)
    s.poll(ring_reg(0, STATUS), 0x1)
    s.read(ring_reg(0, CTRL), 0x0)
    s.read(ring_reg(0, IRQ_STATUS), 0x6)
    s.read(ring_reg(0, ERR_STATUS), (0 << 16) | m.ST_ABORTED)
    s.cmd("RF", ring_reg(0, ERR_BAG))
    s.read(ring_reg(0, ERR_POS), 0)
    s.read(ring_reg(0, DESC_HEAD), 1)

    # Abort of a halted ring changes nothing
    s.write(ring_reg(0, CTRL), 0x2)
    s.read(ring_reg(0, STATUS), 0x1)

    # Re-enable, and the next job on the ring is exact
    s.write(ring_reg(0, IRQ_STATUS), 0x6)
    s.write(ring_reg(0, CTRL), 0x1)
    s.read(ring_reg(0, STATUS), 0x0, 0x1)
    s.read(ring_reg(0, IRQ_STATUS), 0x0)
    s.submit(0, [s.job(bags=random_bags(s.rng, 40, 0, 50, rows), dim=40, rows=rows, log2_chunk=5)])
    s.expect_records(0, 1)
    s.read(ring_reg(0, IRQ_STATUS), 0x0)
    s.expect_records(1, 3)
    s.read(ring_reg(1, IRQ_STATUS), 0x0)
    s.read(ring_reg(1, STATUS), 0x0)
    s.check_stream_done()
    s.max_cycles = 400000


def cpl_write_error(s):
    busy_memory(s)
    rows = 800
    r0 = s.setup_ring(0, desc_size=8, cpl_size=8)
    s.setup_ring(2, desc_size=8, cpl_size=8)
    s.submit(0, [s.job(bags=random_bags(s.rng, 5, 0, 20, rows), dim=16, rows=rows)])
    s.expect_records(0, 1, free=False)

    # Ring 2 runs meanwhile
    s.submit(2, [s.job(bags=random_bags(s.rng, 80, 0, 40, rows), dim=32, rows=rows, log2_chunk=4)
                 for _ in range(2)])

    # The record of the job in slot 1 answers SLVERR, the job in slot 2 is still running
    bad = r0.cpl_base + m.CPL_BYTES * 1
    s.slverr(bad, bad + m.CPL_BYTES - 1)
    s.submit(0, [s.job(bags=[[1, 2], [3]], dim=16, rows=rows),
                 s.job(bags=random_bags(s.rng, 500, 1, 40, rows), dim=64, rows=rows, log2_chunk=4)])
    s.poll(ring_reg(0, STATUS), 0x1, 0x1)
    s.slverr_clear()
    s.drop_record(0)
    s.read(ring_reg(0, ERR_STATUS), (1 << 16) | ST_WRITE_ERROR)
    s.read(ring_reg(0, CPL_TAIL), 1)
    s.read(ring_reg(0, IRQ_STATUS), 0x6)

    # The job still in flight completes normally, from CPL_TAIL on
    s.expect_records(0, 1)
    s.read(ring_reg(0, STATUS), 0x1)
    s.read(ring_reg(0, ERR_STATUS), (1 << 16) | ST_WRITE_ERROR)

    # Re-enable, and the next job runs
    s.write(ring_reg(0, IRQ_STATUS), 0x6)
    s.write(ring_reg(0, CTRL), 0x1)
    s.submit(0, [s.job(bags=random_bags(s.rng, 10, 0, 30, rows), dim=16, rows=rows)])
    s.expect_records(0, 1)
    s.expect_records(2, 2)
    s.read(ring_reg(2, STATUS), 0x0)
    s.read(ring_reg(2, IRQ_STATUS), 0x0)
    s.check_stream_done()


def _beat_of(addr):
    lo = addr & ~15
    return lo, lo + 15


def idx_read_error(s):
    busy_memory(s)
    rows = 600
    s.check_ids()
    s.setup_ring(0, desc_size=8, cpl_size=8)

    # Index beat at the start of bag 17, and one in the middle of a chunk of bag 5
    bags = random_bags(s.rng, 40, 1, 30, rows)
    bags[5] = [int(x) for x in s.rng.integers(0, rows, 40)]
    index_job = s.job(bags=bags, dim=32, rows=rows, log2_chunk=4)
    s.slverr(*_beat_of(index_job.indices_addr + 4 * index_job.offsets[17]))
    mid_job = s.job(bags=bags, dim=24, rows=rows, log2_chunk=4, index64=True)
    s.slverr(*_beat_of(mid_job.indices_addr + 8 * (mid_job.offsets[5] + 21)))

    # Index beat of position 0
    first_job = s.job(bags=random_bags(s.rng, 10, 1, 10, rows), dim=8, rows=rows, index64=True)
    s.slverr(*_beat_of(first_job.indices_addr))
    follow = lambda: s.job(bags=random_bags(s.rng, 6, 0, 20, rows), dim=32, rows=rows)
    jobs = [index_job, follow(), mid_job, follow(), first_job, follow()]
    res = s.submit(0, jobs)
    s.notes.append([(r.status, r.error_bag, r.error_pos, len(r.bags)) for r in res])
    assert res[0].status == m.ST_READ_ERROR and 14 <= res[0].error_bag <= 17
    assert (res[2].status, res[2].error_bag) == (m.ST_READ_ERROR, 5) and res[2].error_pos in (20, 21)
    assert res[4].status == m.ST_READ_ERROR and res[4].error_bag == 0 and res[4].error_pos == 0
    assert all(res[k].status == m.ST_OK for k in (1, 3, 5))
    s.expect_records(0, len(jobs))
    s.read(ring_reg(0, ERR_STATUS), (4 << 16) | m.ST_READ_ERROR)
    s.read(ring_reg(0, ERR_BAG), 0)
    s.read(ring_reg(0, ERR_POS), 0)
    s.check_stream_done()


def weight_read_error(s):
    busy_memory(s)
    rows = 600
    s.setup_ring(2, desc_size=8, cpl_size=8)

    # Weight beat at the start of bag 9, read under weighted sum and under sum
    weight_job = s.job(bags=random_bags(s.rng, 30, 1, 30, rows), dim=20, rows=rows, log2_chunk=4,
                       pool=m.POOL_WEIGHTED, index64=True)
    s.slverr(*_beat_of(weight_job.weights_addr + 4 * weight_job.offsets[9]))
    bags = random_bags(s.rng, 30, 1, 30, rows)
    weights = s.rng.standard_normal(sum(len(b) for b in bags)).astype(np.float32)
    sum_job = s.job(bags=bags, dim=20, rows=rows, log2_chunk=4, weights=weights, pool=m.POOL_SUM)
    s.slverr(*_beat_of(sum_job.weights_addr + 4 * (sum_job.offsets[12] + 2)))
    follow = lambda: s.job(bags=random_bags(s.rng, 6, 0, 20, rows), dim=16, rows=rows)
    jobs = [weight_job, follow(), sum_job, follow()]
    res = s.submit(2, jobs)
    s.notes.append([(r.status, r.error_bag, r.error_pos, len(r.bags)) for r in res])
    assert res[0].status == m.ST_READ_ERROR and 8 <= res[0].error_bag <= 9
    assert res[2].status == m.ST_READ_ERROR and 11 <= res[2].error_bag <= 12
    s.expect_records(2, len(jobs))
    s.read(ring_reg(2, ERR_STATUS), (2 << 16) | m.ST_READ_ERROR)
    s.check_stream_done()


def offset_too_long(s):
    s.memory_timing(300, 600, 20, 20, 20)
    s.tready(70)
    rows = 300
    s.setup_ring(1, desc_size=8, cpl_size=8)

    # A jump of 2^24 + 1 between offsets[600] and offsets[601], far ahead of issue
    bags = random_bags(s.rng, 800, 0, 12, rows)
    offsets = [0]
    for b in bags:
        offsets.append(offsets[-1] + len(b))
    jump = m.MAX_BAG + 1 - len(bags[600])
    offsets = offsets[:601] + [o + jump for o in offsets[601:]]
    long_job = s.job(bags=bags, dim=16, rows=rows, log2_chunk=4, offsets=offsets)

    # The same with 64-bit offsets above 2^32
    bags = random_bags(s.rng, 40, 0, 12, rows)
    offsets = [1 << 33]
    for b in bags:
        offsets.append(offsets[-1] + len(b))
    offsets = offsets[:26] + [o + m.MAX_BAG + 1 - len(bags[25]) for o in offsets[26:]]
    wide_job = s.job(bags=bags, dim=16, rows=rows, log2_chunk=4, offsets=offsets, offset64=True,
                     first_offset=1 << 33)

    follow = lambda: s.job(bags=random_bags(s.rng, 8, 0, 20, rows), dim=16, rows=rows)
    jobs = [long_job, follow(), wide_job, follow()]
    res = s.submit(1, jobs)
    assert (res[0].status, res[0].error_bag) == (m.ST_BAG_TOO_LONG, 600)
    assert (res[2].status, res[2].error_bag) == (m.ST_BAG_TOO_LONG, 25)
    s.expect_records(1, len(jobs))
    s.read(ring_reg(1, ERR_STATUS), (2 << 16) | m.ST_BAG_TOO_LONG)
    s.read(ring_reg(1, ERR_BAG), 25)
    s.read(ring_reg(1, ERR_POS), 0)
    s.check_stream_done()
    s.max_cycles = 400000


def offset_read_error(s):
    s.memory_timing(300, 600, 20, 20, 20)
    s.tready(70)
    rows = 300
    s.setup_ring(1, desc_size=8, cpl_size=8)

    # A failed offsets beat in the middle, and one on the job's first beat
    read_job = s.job(bags=random_bags(s.rng, 500, 0, 12, rows), dim=16, rows=rows, log2_chunk=4)
    s.slverr(*_beat_of(read_job.offsets_addr + 4 * 250))
    first_job = s.job(bags=random_bags(s.rng, 20, 0, 12, rows), dim=16, rows=rows, log2_chunk=4)
    s.slverr(*_beat_of(first_job.offsets_addr))

    follow = lambda: s.job(bags=random_bags(s.rng, 8, 0, 20, rows), dim=16, rows=rows)
    jobs = [read_job, follow(), first_job, follow()]
    res = s.submit(1, jobs)
    s.notes.append([(r.status, r.error_bag, len(r.bags)) for r in res])
    assert res[0].status == m.ST_READ_ERROR and 246 <= res[0].error_bag <= 249
    assert res[2].status == m.ST_READ_ERROR and res[2].error_bag == 0
    s.expect_records(1, len(jobs))
    s.check_stream_done()


def reset_cpl_write(s):
    busy_memory(s)
    rows = 1000
    s.setup_ring(0, desc_size=4, cpl_size=4)
    s.setup_ring(1, desc_size=4, cpl_size=4)
    s.cmd("EVMARK")
    s.submit(0, [s.job(bags=random_bags(s.rng, 6, 1, 20, rows), dim=16, rows=rows)])
    s.delay(40)
    s.submit(1, [s.job(bags=random_bags(s.rng, 300, 10, 60, rows), dim=64, rows=rows,
                       log2_chunk=4)])

    # Reset while ring 0's record write is in flight and ring 1 streams rows
    s.cmd("WAITEV", 1, WAIT_LIMIT)
    s.reset(4)
    s.read(0x000, 0x4355534C)
    for ring in (0, 1):
        s.read(ring_reg(ring, CTRL), 0)
        s.read(ring_reg(ring, STATUS), 0)
        s.read(ring_reg(ring, CPL_TAIL), 0)
        s.read(ring_reg(ring, IRQ_STATUS), 0)
    s.read(0x010, 0)

    # A new job after the reset is exact
    s.setup_ring(0, desc_size=4, cpl_size=4)
    s.submit(0, [s.job(bags=random_bags(s.rng, 30, 0, 40, rows), dim=48, rows=rows, log2_chunk=4)])
    s.expect_records(0, 1)
    s.check_stream_done()


def reset_desc_fetch(s):
    busy_memory(s)
    rows = 1000
    s.setup_ring(1, desc_size=4, cpl_size=4)
    s.submit(1, [s.job(bags=random_bags(s.rng, 300, 10, 60, rows), dim=64, rows=rows,
                       log2_chunk=4)])
    s.delay(1500)

    # Reset while ring 2's descriptor read is outstanding and ring 1 streams rows
    s.cmd("EVMARK")
    s.setup_ring(2, desc_size=4, cpl_size=4)
    s.submit(2, [s.job(bags=random_bags(s.rng, 10, 0, 20, rows), dim=16, rows=rows)])
    s.cmd("WAITEV", 0, WAIT_LIMIT)
    s.reset(3)

    # A write in the first cycle after reset takes effect
    s.write(ring_reg(2, DESC_LO), 0x2000_0080)
    s.read(ring_reg(2, DESC_LO), 0x2000_0080)
    s.read(ring_reg(2, DESC_HEAD), 0)
    s.read(ring_reg(1, STATUS), 0)

    # A new job after the reset is exact
    s.setup_ring(2, desc_size=4, cpl_size=4)
    s.submit(2, [s.job(bags=random_bags(s.rng, 30, 0, 40, rows), dim=33, rows=rows, log2_chunk=4)])
    s.expect_records(2, 1)
    s.check_stream_done()


def max_nan_inf_chunks(s):
    """Max pooling with NaN and infinity in different chunks of a bag, in both orders."""
    busy_memory(s)
    dim = 8
    rows = 64
    values = np.array([0x7F800000, 0xFF800000, 0x7FC00001, 0xFF812345, 0x3F800000, 0xBF800000,
                       0x80000000, 0x00000000], np.uint32)
    job = s.job(bags=[], dim=dim, rows=rows, pool=m.POOL_MAX, log2_chunk=4)
    table = s.rng.standard_normal((rows, dim)).astype(np.float32).view(np.uint32)
    table[3] = values
    table[5] = np.roll(values, 2)
    table[7] = np.roll(values, 5)
    ordinary = [i for i in range(rows) if i not in (3, 5, 7)]

    def filler(n):
        return [int(x) for x in s.rng.choice(ordinary, n)]

    bags = [filler(5) + [3] + filler(20) + [5],
            filler(17) + [5] + filler(2) + [3],
            filler(16) + [7] + filler(16) + [3] + filler(16) + [5],
            [3, 5, 7] + filler(30),
            filler(40) + [7]]
    for fmt in (m.OUT_FP32, m.OUT_FP16, m.OUT_BF16):
        pooled = s.job(bags=bags, dim=dim, rows=rows, pool=m.POOL_MAX, out_fmt=fmt, log2_chunk=4,
                       table=(rows, 4 * dim, job.table_base))
        pooled.place = _keep_table(pooled)
        if fmt == m.OUT_FP32:
            for i in range(rows):
                s.mem.write(job.table_base + 4 * dim * i, table[i].tobytes())
        _run_one(s, pooled)
    s.check_stream_done()


def _keep_table(job):
    original = job.place

    def place(mem, table_rows=None):
        saved = {i: mem.read(job.table_base + i * job.stride, job.row_len) for i in range(job.rows)}
        original(mem, table_rows)
        for i, raw in saved.items():
            mem.write(job.table_base + i * job.stride, raw)
    return place


def _run_one(s, job):
    if 0 not in s.rings:
        s.setup_ring(0, desc_size=8, cpl_size=8)
    s.submit(0, [job])
    s.expect_records(0, 1)


TESTS = [
    dict(name="sw_abort", builds=BOTH, seed=41, build=sw_abort,
         doc="software abort of a long job, bags 0 to f - 1 exact, re-enable, other ring unaffected"),
    dict(name="sw_abort_enable", builds=["default"], seed=50, build=lambda s: sw_abort(s, 0x3),
         doc="abort and enable written together: the abort wins and the ring halts"),
    dict(name="cpl_write_error", builds=["default"], seed=42, build=cpl_write_error,
         doc="SLVERR on a completion write halts the ring, jobs in flight and other rings complete"),
    dict(name="idx_read_error", builds=BOTH, seed=43, build=idx_read_error,
         doc="SLVERR on index and weight beats aborts at the first position in the beat"),
    dict(name="weight_read_error", builds=BOTH, seed=48, build=weight_read_error,
         doc="SLVERR on a weight beat under weighted sum and under sum aborts at its first position"),
    dict(name="offset_too_long", builds=["default"], seed=44, build=offset_too_long,
         doc="bag over 2^24 indices found far ahead of issue, 32- and 64-bit offsets"),
    dict(name="offset_read_error", builds=["default"], seed=49, build=offset_read_error,
         doc="failed offsets beat whose first entry is k stops at bag k - 1"),
    dict(name="reset_cpl_write", builds=BOTH, seed=45, build=reset_cpl_write,
         doc="reset during a completion write under traffic, APB read in the first cycle after"),
    dict(name="reset_desc_fetch", builds=BOTH, seed=46, build=reset_desc_fetch,
         doc="reset during a descriptor read under traffic, APB write in the first cycle after"),
    dict(name="max_nan_inf_chunks", builds=["default"], seed=47, build=max_nan_inf_chunks,
         doc="max pooling with NaN and infinity in different chunks, every output format"),
]
