# FP8 rows at the top level

import importlib.util
import os

import sls_model as m
from scenario import (BUILDS, ERR_BAG, ERR_POS, ERR_STATUS, IRQ_STATUS, busy_memory, random_bags,
                      ring_reg)

BOTH = ["default", "reduced"]
FMT_SHIFT = 12
FMT_BAD = 7


def _case_module(name):
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), f"{name}.py")
    spec = importlib.util.spec_from_file_location(f"fp8_{name}", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


cache = _case_module("cache")
targets = _case_module("targets")


def _bad_format(job):
    """Give the job's descriptor row format 7, the one code left without a format."""
    control = job.control_word() & ~(0x7 << FMT_SHIFT) | FMT_BAD << FMT_SHIFT
    job.desc_override["control"] = control
    assert job.descriptor_error()
    return job


def _beats_since(s, start):
    """Expected beats after place start of the stream, without their ring."""
    return [item[2:] for item in s.segments[-1][start:] if item[0] == "B"]


# Ring of mixed formats

def ring_mixed(s):
    """FP8 jobs of both formats among FP32, FP16, BF16, INT8 and INT4 jobs on one ring, with a
    row format 7 descriptor in the middle that completes with status 0x01 and no output."""
    busy_memory(s)
    s.check_ids()

    def job(fmt, dim, rows, **kw):
        stride = kw.pop("stride", m.row_bytes(fmt, dim))
        return s.job(bags=kw.pop("bags", None) or random_bags(s.rng, 8, 0, 30, rows), dim=dim,
                     rows=rows, row_fmt=fmt, stride=stride, table_skew=kw.pop("skew", 0),
                     log2_chunk=kw.pop("log2_chunk", 4), **kw)

    # Edge bags of the last E5M2 job: padding, out-of-range rows and an empty bag
    edge = random_bags(s.rng, 6, 1, 20, 200, pad=11, pad_frac=0.2) + [[11, 11], [200, 3], []]
    jobs = [
        job(m.ROW_E4M3, 64, 4000),
        job(m.ROW_FP32, 33, 300, pool=m.POOL_MEAN),
        job(m.ROW_E5M2, 130, 500, stride=131, skew=5, pool=m.POOL_MEAN, out_fmt=m.OUT_BF16),
        job(m.ROW_FP16, 63, 300, out_fmt=m.OUT_FP16),
        _bad_format(job(m.ROW_E4M3, 64, 4000)),
        job(m.ROW_BF16, 40, 300, pool=m.POOL_MAX),
        job(m.ROW_E4M3, 1, 300, stride=1, skew=37),
        job(m.ROW_INT8, 100, 300, stride=107, skew=3),
        job(m.ROW_E5M2, 257, 400, stride=300, skew=9, bags=random_bags(s.rng, 10, 1, 3, 400),
            pool=m.POOL_WEIGHTED, out_fmt=m.OUT_FP16, values="every_code", log2_chunk=5),
        job(m.ROW_INT4, 65, 300),
        job(m.ROW_E4M3, 1024, 64, bags=random_bags(s.rng, 6, 1, 3, 64), pool=m.POOL_MAX,
            values="every_code", log2_chunk=5),
        job(m.ROW_E5M2, 64, 200, bags=edge, pad_index=11, pool=m.POOL_WEIGHTED),
    ]
    bad = 4

    # Submit every job at once and check the records in order
    s.setup_ring(0, desc_size=len(jobs) + 1, cpl_size=len(jobs) + 1)
    results = s.submit(0, jobs)
    for k, result in enumerate(results):
        if k == bad:
            assert result.status == m.ST_DESC and not result.bags
        else:
            assert result.status == m.ST_OK and len(result.bags) == len(jobs[k].bags)
    s.expect_records(0, len(jobs))
    s.check_stream_done()

    # The format error is the ring's only error
    s.read(ring_reg(0, ERR_STATUS), (bad << 16) | m.ST_DESC)
    s.read(ring_reg(0, ERR_BAG), 0)
    s.read(ring_reg(0, ERR_POS), 0)
    s.read(ring_reg(0, IRQ_STATUS), 0x2)
    s.max_cycles = 600000


# Hot-row cache with FP8 rows

def cache_hits(s):
    """A job fills the hot rows of two tables and a second job reads only them, with the cache
    enabled. One table has rows of exactly one line, and the other has rows of 100 bytes at an
    odd offset, so that neighbouring rows share lines. On a one-port build every beat of the
    second job hits. With several ports a row may be read through a port that has not filled it,
    and a row whose shared line its port filled but whose other line it did not is a miss that
    reads both. The check there is that no read whose every line its port read in the first job
    reaches memory. The same jobs with the cache disabled, before and after, give the same
    stream, and all three match the model."""
    busy_memory(s)
    s.check_ids()
    s.setup_ring(0, desc_size=8, cpl_size=8)
    line = cache.SharedTable(s, rows=4096, dim=64, row_fmt=m.ROW_E4M3)
    wide = cache.SharedTable(s, rows=2048, dim=100, row_fmt=m.ROW_E5M2, stride=100, skew=20)
    hot_line, hot_wide = 96, 40
    bags_line = cache.hot_bags(s.rng, 24, 1, 40, hot_line, hot_line, 1.0)
    bags_wide = cache.hot_bags(s.rng, 16, 1, 30, hot_wide, hot_wide, 1.0)
    first, last_line = line.line_span(0, hot_line)
    _, last = wide.line_span(0, hot_wide)

    def jobs():
        return [line.job(s, bags_line, log2_chunk=4),
                wide.job(s, bags_wide, log2_chunk=5, pool=m.POOL_MEAN, out_fmt=m.OUT_BF16)]

    # Disabled after reset
    start = len(s.segments[-1])
    cache.run_measured(s, "disabled", jobs(), enabled=False)
    disabled = _beats_since(s, start)

    # Fill: every hot row four times, shuffled
    cache.start_cache(s)
    order_line = [int(i) for i in s.rng.permutation(list(range(hot_line)) * 4)]
    order_wide = [int(i) for i in s.rng.permutation(list(range(hot_wide)) * 4)]
    fill = [line.job(s, [order_line[k:k + 24] for k in range(0, len(order_line), 24)], log2_chunk=4),
            wide.job(s, [order_wide[k:k + 20] for k in range(0, len(order_wide), 20)], log2_chunk=4)]
    cache.run_measured(s, "fill", fill)

    # Hit: the disabled run's jobs again
    start = len(s.segments[-1])
    beats = cache.run_measured(s, "hit", jobs())
    warm = _beats_since(s, start)
    s.cmd("CPINNED", "hit", first, last_line)
    s.cmd("CHELD", "hit", first, last)
    if cache.ports(s) == 1:
        s.cmd("CHITS", "hit", beats, beats)
        s.cache_window_reads("hit", first, last, 0)

    # Disabled again
    s.cache_enable(False)
    start = len(s.segments[-1])
    cache.run_measured(s, "disabled_again", jobs(), enabled=False)
    assert disabled and disabled == warm == _beats_since(s, start)
    cache.report(s, "fill_hits", "hit_hits", "hit_memory_beats", "hit_pinned_pairs", "hit_memory_reads")
    s.check_stream_done()
    s.max_cycles = 600000


# Builds and memory timing

def compare(s):
    """FP8 jobs under fixed 300-cycle memory, then the same jobs under random latency of 100 to
    600 cycles with returns out of order and ready gaps on every channel. The training variant
    writes each job's pooled rows to its own place, and the two runs' rows are compared."""
    s.check_ids()
    s.setup_ring(0, desc_size=12, cpl_size=12)
    e4m3 = cache.SharedTable(s, rows=1000, dim=64, row_fmt=m.ROW_E4M3)
    e5m2 = cache.SharedTable(s, rows=700, dim=257, row_fmt=m.ROW_E5M2, stride=260, skew=3)
    wide = cache.SharedTable(s, rows=40, dim=1000, row_fmt=m.ROW_E4M3, stride=1003, skew=1)
    small = cache.SharedTable(s, rows=300, dim=33, row_fmt=m.ROW_E5M2, stride=33, skew=50)
    bags64 = random_bags(s.rng, 30, 0, 60, e4m3.rows)
    bags257 = random_bags(s.rng, 12, 0, 40, e5m2.rows)
    weights257 = s.rng.standard_normal(sum(len(b) for b in bags257)).astype("float32")
    bags1000 = random_bags(s.rng, 5, 1, 3, wide.rows)
    bags33 = random_bags(s.rng, 20, 0, 40, small.rows, pad=7, pad_frac=0.1) + [[small.rows + 2, 7]]

    def jobs():
        return [e4m3.job(s, bags64, log2_chunk=4),
                e5m2.job(s, bags257, log2_chunk=5, pool=m.POOL_WEIGHTED, out_fmt=m.OUT_FP16,
                         weights=weights257),
                wide.job(s, bags1000, log2_chunk=4, pool=m.POOL_MAX, values="every_code"),
                small.job(s, bags33, log2_chunk=4, pool=m.POOL_MEAN, out_fmt=m.OUT_BF16,
                          pad_index=7)]

    def fixed(s):
        s.memory_timing(300, 300, 0, 0, 0)
        s.tready(100)

    # Run the same jobs under each timing
    streams = []
    for timing in (fixed, busy_memory):
        timing(s)
        start = len(s.segments[-1])
        batch = jobs()
        s.submit(0, batch)
        s.expect_records(0, len(batch))
        if s.training:
            streams.append([data for j in batch for _, data in s.job_writes[id(j)]])
        else:
            streams.append(_beats_since(s, start))
    assert streams[0] and streams[0] == streams[1]
    s.check_stream_done()
    s.max_cycles = 800000


# Rate

def rate_e4m3(s):
    """The target 1 workload with E4M3 rows of one beat: rows a cycle against the reducers' bound
    of eight reducers of 16 lanes taking a row of D = 64 every 4 cycles each."""
    cfg = BUILDS[s.build]
    job = targets.target1_job(s, m.ROW_E4M3)
    bound = 1000 * cfg["reducers"] * cfg["lanes"] // job.dim
    assert m.row_beats(job) == len(job.flat)
    s.metrics["beat_rate_milli"] = dict(label=f"rows per 1,000 cycles (one beat a row), bound {bound}",
                                        op=">=", limit=9 * bound // 10, unit="rows")
    s.metrics["beat_slot_pct"] = dict(label="read-port beat slots carrying data", op="report",
                                      unit="%")
    s.submit(0, [job])
    s.expect_records(0, 1)
    s.check_stream_done()
    s.max_cycles = 400000


TESTS = [
    dict(name="fp8_ring_mixed", builds=BOTH, seed=401, build=ring_mixed,
         doc="E4M3 and E5M2 jobs among the older formats on one ring, a format 7 descriptor among them"),
    dict(name="fp8_cache_hits", builds=BOTH, seed=402, build=cache_hits,
         doc="FP8 rows filled and hit in the cache, the same stream with the cache disabled"),
    dict(name="fp8_compare_builds", builds=["smallest", "largest"], seed=403, build=compare,
         compare_builds=True,
         doc="FP8 jobs under fixed and random memory timing, compared between the smallest and largest builds"),
    dict(name="fp8_train_compare_builds", builds=["train_smallest", "train_largest"], seed=405,
         build=compare, compare_builds=True,
         doc="as fp8_compare_builds on the training variant: identical images"),
    dict(name="target1_e4m3", builds=["default"], seed=404, build=rate_e4m3,
         doc="target 1 workload with E4M3 rows: rows a cycle against 90% of the reducers' bound of 2"),
]
