# Hot-row cache at the top level

import numpy as np

import bwd_model as bm
import bwd_scenario as bs
import sls_model as m
from scenario import (BUILDS, CMD_CLEAR, CMD_INVALIDATE, CMD_UNPIN, CACHE_CMD, CACHE_CTRL, PIN_BASE_HI,
                      PIN_BASE_LO, PIN_CTRL, PIN_LINES, busy_memory, counter_reg, pin_reg, random_bags)

TRAIN = ["train", "train_reduced"]
BIG_ROWS = 1_000_000


class SharedTable:
    """A table that several forward jobs read: each row is placed once, by the first job naming it."""

    def __init__(self, s, rows, dim, row_fmt=m.ROW_FP32, stride=None, skew=0, base=None):
        self.rows = rows
        self.dim = dim
        self.row_fmt = row_fmt
        self.size = m.row_bytes(row_fmt, dim)
        self.stride = self.size if stride is None else stride
        self.base = s.alloc.alloc(rows * self.stride + 64, 64, skew) if base is None else base
        self.placed = set()

    def addr(self, index):
        return self.base + index * self.stride

    def line_span(self, first, count):
        """First and last byte of rows [first, first + count)."""
        return self.addr(first), self.addr(first + count - 1) + self.size - 1

    def job(self, s, bags, **kw):
        job = s.job(bags=bags, dim=self.dim, row_fmt=self.row_fmt,
                    table=(self.rows, self.stride, self.base), **kw)
        original = job.place

        def place(mem, table_rows=None):
            used = {i for i in job.flat if not (job.pad_en and i == job.pad_index) and 0 <= i < job.rows}
            saved = {i: mem.read(self.addr(i), self.size) for i in used & self.placed}
            original(mem, table_rows)
            for i, raw in saved.items():
                mem.write(self.addr(i), raw)
            self.placed |= used
        job.place = place
        return job


def cache_lines(s):
    return BUILDS[s.build]["cache_lines"]


def ports(s):
    return BUILDS[s.build]["ports"]


def start_cache(s):
    """Enable the cache with every line invalid and the counters at 0.

    Hits leave the memory's row beats below the model's count, so the counter identity takes the
    place of the scenario's own check of row beats."""
    s.row_beats_exact = False
    s.cache_enable(True)
    s.cache_command(CMD_INVALIDATE | CMD_CLEAR)


def hot_bags(rng, count, lo, hi, rows, hot, hot_frac):
    """Bags drawn from the first hot rows with probability hot_frac, else from all rows."""
    bags = []
    for _ in range(count):
        n = int(rng.integers(lo, hi + 1))
        pick = rng.random(n) < hot_frac
        bag = np.where(pick, rng.integers(0, hot, n), rng.integers(0, rows, n))
        bags.append([int(i) for i in bag])
    return bags


def run_measured(s, name, jobs, ring=0, lookups=True, enabled=True):
    """Run jobs alone, wait for their records and check the counter identity over them."""
    beats = sum(m.row_beats(j) for j in jobs)
    s.cache_mark()
    s.submit(ring, jobs)
    s.expect_records(ring, len(jobs))
    looked = beats if enabled and cache_lines(s) else 0
    s.cache_check(name, beats, looked if lookups else None)
    return beats


def report(s, *names):
    for name in names:
        s.metrics[name] = dict(label=name.replace("_", " "), op="report", unit="")


# Output images with the cache absent, disabled, cold, warm and pinned

def images(s):
    """The same jobs in every cache state under random memory timing; the jobs do not depend on
    the build, so the three builds share one expected stream."""
    busy_memory(s)
    s.check_ids()
    s.setup_ring(0, desc_size=24, cpl_size=8)
    fp16 = SharedTable(s, rows=3000, dim=40, row_fmt=m.ROW_FP16, stride=96, skew=0)
    int8 = SharedTable(s, rows=500, dim=100, row_fmt=m.ROW_INT8, stride=4093, skew=17)
    fp32 = SharedTable(s, rows=4096, dim=1, stride=4, skew=8)
    bags16 = hot_bags(s.rng, 30, 0, 40, fp16.rows, 64, 0.6)
    bags8 = hot_bags(s.rng, 8, 1, 20, int8.rows, 6, 0.5)
    bags32 = hot_bags(s.rng, 20, 0, 60, fp32.rows, 200, 0.7)

    def jobs():
        return [fp16.job(s, bags16, log2_chunk=4, pool=m.POOL_MEAN, out_fmt=m.OUT_FP16),
                int8.job(s, bags8, log2_chunk=5, pool=m.POOL_WEIGHTED),
                fp32.job(s, bags32, log2_chunk=4, out_fmt=m.OUT_BF16)]

    # Disabled after reset, then cold, warm and warm again
    run_measured(s, "disabled", jobs(), enabled=False)
    start_cache(s)
    run_measured(s, "cold", jobs())
    run_measured(s, "warm", jobs())

    # Pinned: windows over the hot rows of each table, from an invalid cache, twice
    s.pin_window(0, fp16.base & ~63, 64 * 96 // 64 + 1)
    s.pin_window(1, int8.base & ~63, 6 * 4093 // 64 + 2)
    s.pin_window(2, fp32.base & ~63, 200 * 4 // 64 + 1)
    s.cache_command(CMD_INVALIDATE)
    run_measured(s, "pinned_cold", jobs())
    run_measured(s, "pinned_warm", jobs())

    # Disabled again, which also invalidates
    s.cache_enable(False)
    run_measured(s, "disabled_again", jobs(), enabled=False)
    s.check_stream_done()
    s.max_cycles = 400000


# Counter identity

def counter_identity(s):
    busy_memory(s)
    s.check_ids()
    s.setup_ring(0, desc_size=12, cpl_size=12)
    start_cache(s)
    jobs = []

    # Rows of one line, a hot set, every pooling mode
    t = SharedTable(s, rows=2000, dim=16)
    jobs.append(("one_line_hot", t.job(s, hot_bags(s.rng, 40, 0, 50, t.rows, 100, 0.8), log2_chunk=4)))
    jobs.append(("one_line_mean", t.job(s, hot_bags(s.rng, 20, 1, 30, t.rows, 30, 0.5), log2_chunk=5,
                                        pool=m.POOL_MEAN)))

    # Rows of two lines over a table too large to stay cached
    t = SharedTable(s, rows=50000, dim=64, row_fmt=m.ROW_FP16)
    jobs.append(("two_line_cold", t.job(s, random_bags(s.rng, 40, 1, 60, t.rows), log2_chunk=4)))

    # Rows that share lines, and rows that cross 4 KB pages (partial hits go whole to memory)
    t = SharedTable(s, rows=3000, dim=33, row_fmt=m.ROW_INT4, stride=21, skew=5)
    jobs.append(("shared_lines", t.job(s, random_bags(s.rng, 30, 0, 40, 400), log2_chunk=4)))
    t = SharedTable(s, rows=64, dim=1023, stride=4093, skew=1)
    jobs.append(("page_rows", t.job(s, random_bags(s.rng, 6, 1, 12, t.rows), log2_chunk=4)))
    jobs.append(("page_rows_again", t.job(s, random_bags(s.rng, 6, 1, 12, t.rows), log2_chunk=4,
                                          pool=m.POOL_MAX)))

    # Padding and out-of-range indices are never read
    t = SharedTable(s, rows=300, dim=24, row_fmt=m.ROW_BF16, stride=64)
    bags = random_bags(s.rng, 20, 0, 30, t.rows, pad=7, pad_frac=0.2)
    bags[3] += [t.rows + 5, 7, t.rows]
    jobs.append(("padding", t.job(s, bags, pad_index=7, log2_chunk=4, pool=m.POOL_WEIGHTED)))

    # A job that allocates nothing
    jobs.append(("no_alloc", t.job(s, random_bags(s.rng, 20, 0, 30, t.rows), log2_chunk=4,
                                   cache_no_alloc=True)))
    for name, job in jobs:
        run_measured(s, name, [job])

    # Disabled: nothing is looked up or counted
    s.cache_enable(False)
    run_measured(s, "disabled", [t.job(s, random_bags(s.rng, 10, 0, 30, t.rows), log2_chunk=4)],
                 enabled=False)

    # A line that fails is not kept, so a second job fails on it as well
    s.cache_enable(True)
    t = SharedTable(s, rows=500, dim=16)
    bad = 77
    s.slverr(t.addr(bad), t.addr(bad) + 63)
    for k in range(2):
        bags = random_bags(s.rng, 12, 1, 10, t.rows)
        bags[6 + k].insert(2, bad)
        result = s.submit(0, [t.job(s, bags, log2_chunk=4)])[0]
        assert result.status == m.ST_READ_ERROR
        s.expect_records(0, 1)
    s.check_stream_done()
    s.max_cycles = 600000


# Pin window over the hottest rows under a uniform stream

def pin_window(s):
    """A window of three quarters of the cache covers the first rows of a large table.

    Phase 1 reads only window rows, at most three lines of any set, so on every port each line's
    first read allocates and pins it. Phase 2 mixes window rows with a uniform stream over the
    table, and a (line, port) that phase 1 read must not be read from memory again. Phase 3 reads
    one more line of every set from a second window once: on a one-port build every set already
    holds three pinned lines, so each of them is a pin overflow."""
    s.memory_timing(100, 600, 5, 5, 0)
    s.tready(100)
    s.check_ids()
    s.setup_ring(0, desc_size=8, cpl_size=8)
    lines = cache_lines(s)
    window = 3 * lines // 4
    sets = lines // 4
    table = SharedTable(s, rows=BIG_ROWS, dim=32, row_fmt=m.ROW_FP16)
    start_cache(s)
    s.pin_window(0, table.base, window)

    # Phase 1: each window row four times, shuffled
    order = [int(i) for i in s.rng.permutation(np.tile(np.arange(window), 4))]
    bags = [order[k:k + 32] for k in range(0, len(order), 32)]
    run_measured(s, "warm", [table.job(s, bags, log2_chunk=4)])
    for p in range(4):
        s.read(counter_reg(p, 0x8), 0)

    # Phase 2: half the reads from the window, half uniform over a million rows
    bags = hot_bags(s.rng, 300, 1, 60, BIG_ROWS, window, 0.5)
    first, last = table.line_span(0, window)
    jobs = [table.job(s, bags[:150], log2_chunk=4), table.job(s, bags[150:], log2_chunk=5)]
    run_measured(s, "stream", jobs)
    s.cmd("CPINNED", "stream", first, last)

    # Phase 3: one line of every set in a second window, read once
    extra = table.addr(window + 4096)
    s.pin_window(1, extra, sets)
    run_measured(s, "overflow", [table.job(s, [[window + 4096 + k for k in range(sets)]], log2_chunk=4)])
    if ports(s) == 1:
        s.read(counter_reg(0, 0x8), sets)
    s.check_stream_done()
    s.max_cycles = 600000


# Commands and window writes in mid-traffic

def commands_traffic(s):
    busy_memory(s)
    s.check_ids()

    # Cache registers read back
    s.write(pin_reg(3, PIN_BASE_LO), 0x12345FFF)
    s.read(pin_reg(3, PIN_BASE_LO), 0x12345FC0)
    s.write(pin_reg(3, PIN_BASE_HI), 0xA5)
    s.read(pin_reg(3, PIN_BASE_HI), 0xA5)
    s.write(pin_reg(3, PIN_LINES), 0x80000001)
    s.read(pin_reg(3, PIN_LINES), 0x80000001)
    s.write(pin_reg(3, PIN_CTRL), 0x1)
    s.read(pin_reg(3, PIN_CTRL), 0x1, 0x1)
    s.write(pin_reg(3, PIN_CTRL), 0x0)
    s.read(CACHE_CTRL, 0x0, 0x1)
    s.row_beats_exact = False
    s.cache_enable(True)
    s.read(CACHE_CTRL, 0x1, 0x1)
    s.read(CACHE_CMD, 0)
    for p in range(ports(s), 4):
        for k in (0x0, 0x4, 0x8):
            s.read(counter_reg(p, k), 0)

    # Jobs over hot tables, queued at once
    s.setup_ring(0, desc_size=12, cpl_size=12)
    s.setup_ring(1, desc_size=4, cpl_size=4)
    a = SharedTable(s, rows=4000, dim=32, row_fmt=m.ROW_FP16)
    b = SharedTable(s, rows=800, dim=70, stride=300, skew=12)
    jobs0 = [a.job(s, hot_bags(s.rng, 40, 0, 60, a.rows, 150, 0.7), log2_chunk=4) for _ in range(6)]
    jobs1 = [b.job(s, hot_bags(s.rng, 20, 0, 30, b.rows, 40, 0.6), log2_chunk=4) for _ in range(3)]
    beats = sum(m.row_beats(j) for j in jobs0 + jobs1)
    s.cache_command(CMD_INVALIDATE)
    s.cache_mark()
    s.submit(0, jobs0)
    s.submit(1, jobs1)

    # Commands and windows while the jobs run
    steps = [
        lambda: s.pin_window(0, a.base, 150 * 64 // 64),
        lambda: s.cache_command(CMD_INVALIDATE),
        lambda: s.pin_window(1, b.base, 40 * 300 // 64 + 1),
        lambda: s.cache_enable(False),
        lambda: s.cache_enable(True),
        lambda: s.cache_command(CMD_UNPIN),
        lambda: s.write(pin_reg(0, PIN_BASE_LO), (a.base + 64 * 50) & 0xFFFFFFFF),
        lambda: s.cache_command(CMD_INVALIDATE | CMD_UNPIN),
        lambda: s.write(pin_reg(1, PIN_CTRL), 0),
        lambda: s.cache_command(CMD_UNPIN),
    ]
    for step in steps:
        s.delay(int(s.rng.integers(200, 900)))
        step()
    s.expect_records(0, len(jobs0))
    s.expect_records(1, len(jobs1))

    # The identity holds over the whole run, whatever the commands did
    s.cache_check("traffic", beats)
    s.check_stream_done()
    s.max_cycles = 600000


# No-allocate

def no_alloc(s):
    """Job A fills the lines of rows X; job B (no-allocate) reads X and Y; job C reads each row of
    Y once. On a one-port build B hits exactly its X reads and C hits nothing. With several ports
    a row may be read through a port that does not hold it, so B's hits are only bounded."""
    busy_memory(s)
    s.check_ids()
    s.setup_ring(0, desc_size=8, cpl_size=8)
    t = SharedTable(s, rows=4096, dim=16)
    x_rows = list(range(0, 128))
    y_rows = list(range(2048, 2048 + 128))
    start_cache(s)

    # A: every row of X, four times
    order = [int(i) for i in s.rng.permutation(x_rows * 4)]
    run_measured(s, "fill", [t.job(s, [order[k:k + 16] for k in range(0, len(order), 16)])])

    # B: X and Y mixed, without allocation
    mixed = [int(i) for i in s.rng.permutation(x_rows * 2 + y_rows * 3)]
    b = t.job(s, [mixed[k:k + 20] for k in range(0, len(mixed), 20)], cache_no_alloc=True)
    x_reads = 2 * len(x_rows)
    run_measured(s, "no_alloc", [b])
    s.cmd("CHITS", "no_alloc", x_reads if ports(s) == 1 else 0, x_reads)

    # C: each row of Y once, so any hit is a line that B allocated
    c = t.job(s, [[i] for i in y_rows])
    run_measured(s, "after", [c])
    s.cmd("CHITS", "after", 0, 0)
    s.check_stream_done()
    s.max_cycles = 300000


# Invalidate before start

def _expect_stale(s, ring, job, stale, either):
    """The job's expected beats carry the stale result, or with either each beat may carry the
    stale or the new data."""
    seg = s.segments[-1]
    beats = m.stream_beats(job, stale, ring)
    start = len(seg) - len(beats)
    for k, beat in enumerate(beats):
        item = seg[start + k]
        assert item[0] == "B" and item[5] == beat[3]
        seg[start + k] = item + (beat[0],) if either else ("B", ring) + beat


def invalidate_start(s):
    """Single-row bags over a table that fits the cache. The testbench rewrites every row between
    jobs. Without an invalidation a one-port build hits every line and returns the old rows
    exactly, and with several ports each row is the old or the new one. The descriptor bit, the
    CACHE_CMD invalidate and clearing the enable each make the next job read the new rows."""
    busy_memory(s)
    s.check_ids()
    s.setup_ring(0, desc_size=8, cpl_size=8)
    t = SharedTable(s, rows=128, dim=16)
    bags = [[i] for i in range(t.rows)] + [[int(i)] for i in s.rng.permutation(t.rows)]
    start_cache(s)
    run_measured(s, "fill", [t.job(s, bags)])

    def rewrite():
        rows = [m.encode_row(m.ROW_FP32, (s.rng.standard_normal(t.dim) * 4).astype(np.float32), s.rng)
                for _ in range(t.rows)]
        s.rewrite(t.base, b"".join(rows))

    # No invalidation: every line is valid, so each row is the old one (one port) or either
    old = s.memory_now()
    rewrite()
    job = t.job(s, [[i] for i in range(t.rows)])
    beats = m.row_beats(job)
    s.cache_mark()
    s.submit(0, [job])
    _expect_stale(s, 0, job, m.evaluate(job, old), either=ports(s) > 1)
    s.expect_records(0, 1)
    s.cache_check("stale", beats, beats)
    if ports(s) == 1:
        s.cmd("CHITS", "stale", beats, beats)

    # Invalidate before start
    rewrite()
    job = t.job(s, bags, cache_invalidate=True)
    run_measured(s, "bit", [job])
    s.cmd("CHITS", "bit", 0, m.row_beats(job) - t.rows)

    # CACHE_CMD invalidate, then clearing the enable
    rewrite()
    s.cache_command(CMD_INVALIDATE)
    run_measured(s, "command", [t.job(s, bags)])
    rewrite()
    s.cache_enable(False)
    s.cache_enable(True)
    run_measured(s, "enable", [t.job(s, bags)])
    s.check_stream_done()
    s.max_cycles = 300000


# Training

def _bwd_measured(s, name, job, ring=0):
    """Run one backward job alone and check the identity with its reads from the model."""
    s.cache_mark()
    result = s.submit(ring, [job])[0]
    s.expect_records(ring, 1)
    beats, grad = bm.row_port_beats(job, result)
    s.cache_check(name, beats, beats - grad)


def train_fwd_bwd_fwd(s):
    busy_memory(s)
    s.check_ids()
    s.setup_ring(0, desc_size=24, cpl_size=24)
    start_cache(s)
    rows = 200
    n = 0
    for opt, fmt in ((bm.OPT_SGD, bm.TABLE_FP32), (bm.OPT_ADAGRAD, bm.TABLE_BF16)):
        table = bs.Table(s, rows=rows, dim=32, table_format=fmt)
        bags = hot_bags(s.rng, 16, 1, 20, rows, 40, 0.6)

        # Queued at once
        jobs = [bs.forward_on(s, table, bags=bags),
                bs.Job(s, hot_bags(s.rng, 20, 1, 20, rows, 40, 0.6), 0, table=table, optimizer=opt),
                bs.forward_on(s, table, bags=bags),
                bs.Job(s, bags, 0, table=table, optimizer=opt, pool=m.POOL_MEAN),
                bs.forward_on(s, table, bags=bags, pool=m.POOL_MEAN, out_fmt=m.OUT_BF16)]
        s.submit(0, jobs)
        s.expect_records(0, len(jobs))

        # One at a time, with the identity per job
        for kind in ("fwd", "bwd", "fwd"):
            name = f"{kind}{n}"
            n += 1
            if kind == "fwd":
                run_measured(s, name, [bs.forward_on(s, table, bags=bags)])
            else:
                _bwd_measured(s, name, bs.Job(s, hot_bags(s.rng, 12, 1, 20, rows, 40, 0.6), 0,
                                              table=table, optimizer=opt, pool=m.POOL_WEIGHTED))
    s.max_cycles = 3000000


def train_shared_state(s):
    """Adagrad on rows 0, 1, 0 whose state words share a line, and D = 1 FP32 rows at a 4-byte
    stride, with short reads and late write responses so that fills meet writes in flight."""
    s.memory_timing(20, 150, 10, 5, 0)
    s.write_timing(aw_gap=10, w_gap=10, b_min=100, b_max=400)
    s.check_ids()
    s.setup_ring(0, desc_size=24, cpl_size=24)
    start_cache(s)
    jobs = []
    for fmt in (bm.TABLE_FP32, bm.TABLE_BF16):
        table = bs.Table(s, rows=64, dim=16, table_format=fmt)
        bags = [[0], [1], [0]] * 4 + [[0, 1, 0], [2, 0, 1, 3, 0]] * 3
        jobs.append(bs.Job(s, bags, 0, table=table, optimizer=bm.OPT_ADAGRAD))
        jobs.append(bs.forward_on(s, table, bags=[[0], [1], [2], [3], [0, 1, 2, 3]]))
    for opt in (bm.OPT_SGD, bm.OPT_ADAGRAD):
        table = bs.Table(s, rows=256, dim=1, stride=4)
        bags = [[0], [1], [0]] * 3 + random_bags(s.rng, 20, 1, 12, 48)
        jobs.append(bs.Job(s, bags, 0, table=table, optimizer=opt, log2_chunk=4))
        jobs.append(bs.forward_on(s, table, bags=random_bags(s.rng, 10, 1, 20, 48)))
    s.submit(0, jobs)
    s.expect_records(0, len(jobs))
    s.max_cycles = 2000000


def output_as_table(s):
    """Job Z reads region O as its table and leaves its lines cached, job A writes its pooled rows
    into O, and job B reads O as its table and must see A's rows. Once with whole lines (FP32,
    D = 16) and once with FP16 rows of 40 bytes that share lines."""
    busy_memory(s)
    s.check_ids()
    s.setup_ring(0, desc_size=12, cpl_size=12)
    start_cache(s)
    for dim, out_fmt, row_fmt, stride in ((16, m.OUT_FP32, m.ROW_FP32, 64),
                                          (20, m.OUT_FP16, m.ROW_FP16, 40)):
        count = 96
        region = SharedTable(s, rows=count, dim=dim, row_fmt=row_fmt, stride=stride)
        source = SharedTable(s, rows=1000, dim=dim)
        every = [[i] for i in range(count)] + random_bags(s.rng, 20, 1, 10, count)
        run_measured(s, f"z{dim}", [region.job(s, every)])
        writer = source.job(s, random_bags(s.rng, count, 1, 8, source.rows), out_fmt=out_fmt,
                            out_base=region.base, out_stride=stride)
        s.submit(0, [writer])
        s.expect_records(0, 1)
        run_measured(s, f"b{dim}", [region.job(s, every)])
    s.max_cycles = 600000


# Hot workload

def zipf_rows(rng, count, rows, exponent):
    rank = np.arange(1, rows + 1, dtype=np.float64)
    weight = rank ** -exponent
    weight /= weight.sum()
    mapping = rng.permutation(rows)
    return mapping[rng.choice(rows, size=count, p=weight)]


def hot_zipf(s):
    """FP16 rows of D = 64 drawn from a Zipf distribution of exponent 1.05 over a million rows, at
    400-cycle memory: the job with the cache (cold) takes no more cycles than without it."""
    s.memory_timing(400, 400, 0, 0, 0)
    s.tready(100)
    s.check_ids()
    s.setup_ring(0, desc_size=4, cpl_size=4)
    table = SharedTable(s, rows=BIG_ROWS, dim=64, row_fmt=m.ROW_FP16)
    sizes = s.rng.integers(1, 161, 300)
    flat = zipf_rows(s.rng, int(sizes.sum()), BIG_ROWS, 1.05)
    bags = []
    pos = 0
    for n in sizes:
        bags.append([int(i) for i in flat[pos:pos + n]])
        pos += n
    for name, on in (("without", False), ("with", True)):
        if on:
            start_cache(s)
        job = table.job(s, bags, log2_chunk=4)

        # Start both jobs from the same memory draws, so that the order in which due reads
        # return does not differ between them by where each falls in one random stream
        s.keyed_timing()
        s.cmd("MARK")
        run_measured(s, name, [job], enabled=on)
        s.cmd("ELAPSED", f"{name}_cache_cycles")
    s.cmd("NOMORE", "with_cache_cycles", "without_cache_cycles")
    report(s, "without_cache_cycles", "with_cache_cycles", "with_hits", "with_memory_beats",
           "with_hit_permille")
    s.check_stream_done()
    s.max_cycles = 400000


# The three targets with the cache enabled and a hit rate below 1%

def _low_hit_rate(s, name):
    s.metrics[f"{name}_hit_permille"] = dict(label="hit rate", op="<=", limit=9, unit="per mille")


def target1(s):
    s.memory_timing(400, 400, 0, 0, 0)
    s.tready(100)
    s.setup_ring(0, desc_size=2, cpl_size=2)
    start_cache(s)
    job = s.job(bags=random_bags(s.rng, 400, 1, 160, BIG_ROWS), dim=64, rows=BIG_ROWS,
                row_fmt=m.ROW_FP16, log2_chunk=4)
    s.metrics["beat_slot_pct"] = dict(label="read-port beat slots carrying data", op=">=", limit=90,
                                      unit="%")
    _low_hit_rate(s, "target1")
    run_measured(s, "target1", [job])
    s.check_stream_done()
    s.max_cycles = 400000


def target2(s):
    s.memory_timing(400, 400, 0, 0, 0)
    s.tready(100)
    bags = random_bags(s.rng, 2048, 1, 40, BIG_ROWS)
    bags.insert(1024, [int(i) for i in s.rng.integers(0, BIG_ROWS, 65536)])
    s.setup_ring(0, desc_size=2, cpl_size=2)
    start_cache(s)
    job = s.job(bags=bags, dim=64, rows=BIG_ROWS, log2_chunk=8)
    beats = m.row_beats(job)
    limit = int(1.2 * beats / 4 + 2000)
    s.metrics["long_bag_cycles"] = dict(label=f"job of {beats} row beats", op="<=", limit=limit)
    _low_hit_rate(s, "target2")
    s.cmd("MARK")
    run_measured(s, "target2", [job])
    s.cmd("ELAPSED", "long_bag_cycles")
    s.check_stream_done()
    s.max_cycles = 4 * limit + 20000


def target3(s):
    s.memory_timing(100, 100, 0, 0, 0)
    s.tready(100)
    s.setup_ring(0, desc_size=2, cpl_size=2)
    start_cache(s)
    s.delay(200)
    s.metrics["idle_latency"] = dict(label="last row beat to first output beat", op="<=", limit=40)
    _low_hit_rate(s, "target3")
    s.cmd("LATARM")
    run_measured(s, "target3", [s.job(bags=[[3]], dim=64, rows=16)])
    s.check_stream_done()


TESTS = [
    dict(name="cache_images_smallest", builds=["smallest"], seed=301, build=images,
         doc="the same jobs with the cache absent, under random memory timing, against the model"),
    dict(name="cache_images_default", builds=["default"], seed=301, build=images,
         doc="the same jobs with the cache disabled, cold, warm and pinned, against the model"),
    dict(name="cache_images_largest", builds=["largest"], seed=301, build=images,
         doc="as cache_images_default on the largest build"),
    dict(name="cache_pin_window", builds=["default", "reduced"], seed=302, build=pin_window,
         doc="window of three quarters of the cache under a uniform stream: no memory read of a filled line"),
    dict(name="cache_counter_identity", builds=["default", "reduced"], seed=303, build=counter_identity,
         doc="memory beats = row-read beats - hits and lookups = row-read beats, per job"),
    dict(name="cache_commands_traffic", builds=["default", "reduced"], seed=304, build=commands_traffic,
         doc="invalidate, disable, unpin and window writes in mid-traffic; outputs and identity"),
    dict(name="cache_no_alloc", builds=["default", "reduced"], seed=305, build=no_alloc,
         doc="a no-allocate job hits lines filled before and allocates none"),
    dict(name="cache_invalidate_start", builds=["default", "reduced"], seed=306, build=invalidate_start,
         doc="rows rewritten between jobs: stale without invalidation, new with the descriptor bit or a command"),
    dict(name="cache_train_fwd_bwd_fwd", builds=TRAIN, seed=307, build=train_fwd_bwd_fwd,
         doc="forward, backward and forward on one table with the cache on; identity per job"),
    dict(name="cache_train_shared_state", builds=TRAIN, seed=308, build=train_shared_state,
         doc="Adagrad rows 0, 1, 0 sharing a state line, and D = 1 FP32 rows at a 4-byte stride"),
    dict(name="cache_output_as_table", builds=TRAIN, seed=309, build=output_as_table,
         doc="pooled rows written over cached lines, then read as a table"),
    dict(name="cache_hot_zipf", builds=["default"], seed=310, build=hot_zipf,
         doc="Zipf 1.05 over a million FP16 rows of D = 64: cycles with the cache no more than without"),
    dict(name="target1_cache", builds=["default"], seed=311, build=target1,
         doc="target 1 with the cache enabled, hit rate below 1%"),
    dict(name="target2_cache", builds=["default"], seed=312, build=target2,
         doc="target 2 with the cache enabled, hit rate below 1%"),
    dict(name="target3_cache", builds=["default"], seed=313, build=target3,
         doc="target 3 with the cache enabled, hit rate below 1%"),
]
