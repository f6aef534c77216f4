# Late index-port reads of a job that ends early

import sls_model as m
from scenario import (CTRL, ERR_BAG, ERR_POS, ERR_STATUS, STATUS, job_arrays, random_bags,
                      record_of, ring_reg)

BUILDS = ["default", "reduced", "train_reduced"]
ROWS = 64
LATE = 599
WAIT_LIMIT = 20000


def _quick_memory(s):
    s.memory_timing(1, 1, ar_gap=0, r_gap=0, w_gap=0)
    if s.training:
        s.write_timing(aw_gap=0, w_gap=0, b_min=1, b_max=1)


def _beat(addr):
    return addr & ~15


def _followers(s, empty):
    """Jobs of B = 0 and then jobs of B = 5, on FP32 rows of D = 8."""
    jobs = [s.job(bags=[], dim=8, rows=ROWS) for _ in range(empty)]
    jobs += [s.job(bags=random_bags(s.rng, 5, 1, 4, ROWS), dim=8, rows=ROWS) for _ in range(6)]
    return jobs


def _rings(s, followers):
    s.setup_ring(0, desc_size=4, cpl_size=4)
    s.setup_ring(1, desc_size=followers + 2, cpl_size=followers + 2)


def _exact_abort(s, ring, slot, record_addr):
    """The aborted job started no bag, so its record is 0x06 at bag 0."""
    rec = record_of(m.Result(m.ST_ABORTED, [], 0, 0), slot)
    s.cmd("M", record_addr, int.from_bytes(rec, "little"))
    s.read(ring_reg(ring, ERR_STATUS), (slot << 16) | m.ST_ABORTED)
    s.read(ring_reg(ring, ERR_BAG), 0)
    s.read(ring_reg(ring, ERR_POS), 0)


def _finish(s, followers):
    s.expect_records(1, followers)
    s.check_job_reads()
    s.check_stream_done()


def abort_late_offsets(s, empty, held=False):
    _quick_memory(s)
    followers = empty + 6
    _rings(s, followers)

    # Answer job A's offsets read 600 cycles after its AR
    job = s.job(bags=random_bags(s.rng, 6, 1, 4, ROWS), dim=8, rows=ROWS)
    offsets_lo, offsets_hi = job_arrays(job)[0]
    s.slow_range(offsets_lo, offsets_hi, LATE)
    r0 = s.rings[0]
    record_addr = r0.cpl_base + m.CPL_BYTES * r0.cpl_tail
    s.watch_job_reads(0, job)
    s.submit_abortable(0, [job])

    if held:
        # Hold the index port's ARREADY low from A's descriptor read on, abort while A's offsets
        # AR waits, and release ARREADY 60 cycles after the abort
        desc = r0.desc_base
        s.wait_index_read(desc, desc + m.DESC_BYTES - 1, WAIT_LIMIT)
        s.index_ar_gap(100)
        s.wait_index_request(offsets_lo, offsets_hi, WAIT_LIMIT)
        s.delay(8)
        s.write(ring_reg(0, CTRL), 0x6)
        s.submit(1, _followers(s, empty))
        s.delay(60)
        s.index_ar_gap(0)
    else:
        # Abort 10 cycles after the offsets AR, then start ring 1
        s.wait_index_read(offsets_lo, offsets_hi, WAIT_LIMIT)
        s.delay(8)
        s.write(ring_reg(0, CTRL), 0x6)
        s.submit(1, _followers(s, empty))
    s.expect_aborted(0, 1, require=True)
    _exact_abort(s, 0, 0, record_addr)
    s.poll(ring_reg(0, STATUS), 0x1)
    _finish(s, followers)
    s.max_cycles = 30000


def error_late_offsets(s, empty, kind="slverr"):
    _quick_memory(s)
    followers = empty + 6
    _rings(s, followers)

    # Fail job A's first offsets beat (or put offsets[1] below offsets[0]) after 40 cycles, and
    # answer every later offsets burst 600 cycles late. Its 2,000 bags of 32-bit offsets span three
    # 4 KB pages, so the offsets take several bursts.
    bags = random_bags(s.rng, 2000, 1, 4, ROWS)
    offsets = None
    if kind == "order":
        offsets = [4]
        for bag in bags:
            offsets.append(offsets[-1] + len(bag))
        offsets[1] = 3
    job = s.job(bags=bags, dim=8, rows=ROWS, first_offset=4 if offsets else 0, offsets=offsets)
    offsets_lo, offsets_hi = job_arrays(job)[0]
    if kind == "slverr":
        s.slverr(offsets_lo, offsets_lo + 15)
    s.slow_range(offsets_lo, offsets_lo + 15, 40)
    s.slow_range(offsets_lo + 16, offsets_hi, LATE)
    s.watch_job_reads(0, job)
    res = s.submit(0, [job])
    status = m.ST_OFFSET_ORDER if kind == "order" else m.ST_READ_ERROR
    assert (res[0].status, res[0].error_bag, res[0].error_pos) == (status, 0, 0)

    # Start ring 1 at A's first offsets read
    s.wait_index_read(offsets_lo, offsets_hi, WAIT_LIMIT)
    s.submit(1, _followers(s, empty))
    s.expect_records(0, 1)
    _finish(s, followers)
    s.max_cycles = 30000


def _long_job(s, **kw):
    """Job A: 400 bags of 8 to 24 indices, so its index and weight arrays span several pages."""
    return s.job(bags=random_bags(s.rng, 400, 8, 24, ROWS), dim=8, rows=ROWS, **kw)


def abort_late_array(s, array, empty):
    """Abort A while every read of one of its arrays (1 indices, 2 weights) but the first beat's
    burst is 600 cycles late."""
    _quick_memory(s)
    followers = empty + 6
    _rings(s, followers)
    job = _long_job(s, pool=m.POOL_WEIGHTED)

    # Slow down the array, its later bursts most
    lo, hi = job_arrays(job)[array]
    s.slow_range(lo, lo + 15, 40)
    s.slow_range(lo + 16, hi, LATE)
    s.watch_job_reads(0, job)
    s.submit_abortable(0, [job])

    # Abort once a late burst has been accepted, then start ring 1
    s.wait_index_read(lo + 16, hi, WAIT_LIMIT)
    s.delay(8)
    s.write(ring_reg(0, CTRL), 0x6)
    s.submit(1, _followers(s, empty))
    s.expect_aborted(0, 1, require=True)
    s.poll(ring_reg(0, STATUS), 0x1)
    _finish(s, followers)
    s.max_cycles = 40000


def error_late_array(s, array, empty, kind):
    """A ends at bag 0 on its first index or weight beat (kind "slverr", or "range" for an
    out-of-range first index under the abort policy) while the later bursts of that array are
    600 cycles late."""
    _quick_memory(s)
    followers = empty + 6
    _rings(s, followers)
    # End job A at bag 0, position 0
    bags = random_bags(s.rng, 400, 8, 24, ROWS)
    if kind == "range":
        bags[0][0] = ROWS + 5
    job = s.job(bags=bags, dim=8, rows=ROWS, pool=m.POOL_WEIGHTED, bounds_abort=kind == "range")
    lo, hi = job_arrays(job)[array]
    if kind == "slverr":
        first = job.indices_addr if array == 1 else job.weights_addr
        s.slverr(_beat(first), _beat(first) + 15)

    # Slow down the array, its later bursts most
    s.slow_range(lo, lo + 15, 40)
    s.slow_range(lo + 16, hi, LATE)
    s.watch_job_reads(0, job)
    res = s.submit(0, [job])
    status = m.ST_OUT_OF_RANGE if kind == "range" else m.ST_READ_ERROR
    assert (res[0].status, res[0].error_bag, res[0].error_pos) == (status, 0, 0)

    # Start ring 1 at A's first read of the array
    s.wait_index_read(lo, hi, WAIT_LIMIT)
    s.submit(1, _followers(s, empty))
    s.expect_records(0, 1)
    _finish(s, followers)
    s.max_cycles = 40000


TESTS = [
    dict(name="late_offsets_abort_15", builds=BUILDS, seed=601,
         build=lambda s: abort_late_offsets(s, 15),
         doc="abort while the offsets read is 600 cycles late, 15 jobs of B = 0 then B = 5 on ring 1: "
             "record 0x06 at bag 0 after the late beat, later jobs exact"),
    dict(name="late_offsets_abort_16", builds=BUILDS, seed=602,
         build=lambda s: abort_late_offsets(s, 16),
         doc="abort while the offsets read is 600 cycles late, 16 jobs of B = 0 then B = 5 on ring 1: "
             "no hang, record after the late beat, later jobs exact"),
    dict(name="late_offsets_abort_ar_held", builds=BUILDS, seed=603,
         build=lambda s: abort_late_offsets(s, 16, held=True),
         doc="abort while the offsets AR waits on a low ARREADY of the index port, released 60 cycles "
             "later: no read of the job after its record, later jobs exact"),
    dict(name="late_offsets_error_14", builds=BUILDS, seed=604,
         build=lambda s: error_late_offsets(s, 14),
         doc="SLVERR on the first offsets beat while later offsets bursts are 600 cycles late, 14 jobs "
             "of B = 0 then B = 5: record 0x05 at bag 0 after the late beats, later jobs exact"),
    dict(name="late_offsets_error_17", builds=BUILDS, seed=610,
         build=lambda s: error_late_offsets(s, 17),
         doc="SLVERR on the first offsets beat while later offsets bursts are 600 cycles late, 17 jobs "
             "of B = 0 then B = 5: record 0x05 at bag 0 after the late beats, later jobs exact"),
    dict(name="late_offsets_order", builds=BUILDS, seed=611,
         build=lambda s: error_late_offsets(s, 16, "order"),
         doc="offsets[1] below offsets[0] while later offsets bursts are 600 cycles late: record 0x02 "
             "at bag 0 after the late beats, later jobs exact"),
    dict(name="late_indices_abort", builds=BUILDS, seed=605,
         build=lambda s: abort_late_array(s, 1, 16),
         doc="abort while index bursts are 600 cycles late: record after the late beats, later jobs "
             "on ring 1 exact"),
    dict(name="late_indices_range", builds=BUILDS, seed=606,
         build=lambda s: error_late_array(s, 1, 16, "range"),
         doc="out-of-range first index under the abort policy while later index bursts are late: "
             "record 0x04 at bag 0 after the late beats, later jobs exact"),
    dict(name="late_indices_error", builds=BUILDS, seed=607,
         build=lambda s: error_late_array(s, 1, 16, "slverr"),
         doc="SLVERR on the first index beat while later index bursts are late: record 0x05 at "
             "bag 0 after the late beats, later jobs exact"),
    dict(name="late_weights_abort", builds=BUILDS, seed=608,
         build=lambda s: abort_late_array(s, 2, 16),
         doc="abort while weight bursts are 600 cycles late: record after the late beats, later "
             "jobs exact"),
    dict(name="late_weights_error", builds=BUILDS, seed=609,
         build=lambda s: error_late_array(s, 2, 16, "slverr"),
         doc="SLVERR on the first weight beat while later weight bursts are late: record 0x05 at "
             "bag 0 after the late beats, later jobs exact"),
]
