# Hot-row cache line state, early misses and snoops

import os
import sys

import numpy as np

import bwd_model as bm
import bwd_scenario as bs
import sls_model as m
from scenario import CMD_INVALIDATE, CMD_UNPIN, PIN_CTRL, counter_reg, pin_reg

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from cache import (BIG_ROWS, TRAIN, SharedTable, _bwd_measured, cache_lines, hot_bags,  # noqa: E402
                   ports, run_measured, start_cache)

PAGE = 4096


def sets(s):
    return cache_lines(s) // 4


def observe(s, looked=0):
    """Report the cycles in which a row beat waited for RREADY, the row beats that the memory
    took before a write changed their line and handed over after it, and the row reads with a
    line written while they were looked up, of which the test needs at least looked."""
    s.metrics["row_held_cycles"] = dict(label="cycles of a row beat held", op="report", unit="")
    s.metrics["row_stale_beats"] = dict(label="row beats older than a write to their line",
                                        op="report", unit="")
    label = "row reads with a line written during their lookup"
    if looked:
        s.metrics["row_written_in_lookup"] = dict(label=label, op=">=", limit=looked, unit="")
    else:
        s.metrics["row_written_in_lookup"] = dict(label=label, op="report", unit="")


def page_table(s, rows, dim, stride, row_fmt=m.ROW_FP32):
    """A table on a page boundary, with room for rows that reach past the last stride."""
    size = m.row_bytes(row_fmt, dim)
    base = s.alloc.alloc(rows * stride + size + PAGE, PAGE)
    return SharedTable(s, rows=rows, dim=dim, row_fmt=row_fmt, stride=stride, base=base)


# Memory far faster than the lookup of a long read

def fast_memory(s):
    """FP32 rows of D = 1,024 (64 lines) at a stride of half a row, so that a row's first half
    can be valid while its second half is absent, beside hot one-line rows. The memory answers
    in 1 to 4 cycles, far below the 70 cycles that a 64-line lookup takes, so the beats of a
    miss that leaves at its first line not valid are ready long before its lookup ends. The
    runs are checked against the model, with the identity on every port, then a second pass of
    half-valid reads must hit every beat on a one-port build, and a failing line behind valid
    ones must fail every job that reads it."""
    observe(s)
    s.memory_timing(1, 4, 0, 0, 0)
    s.tready(100)
    s.check_ids()
    s.setup_ring(0, desc_size=16, cpl_size=16)
    start_cache(s)
    wide = page_table(s, rows=12, dim=1024, stride=2048)
    narrow = SharedTable(s, rows=400, dim=32, row_fmt=m.ROW_FP16)

    def wide_bags(count):
        return [[int(i) for i in s.rng.integers(0, wide.rows, int(s.rng.integers(1, 5)))]
                for _ in range(count)]

    # Halves in order: each row after the first finds its first half valid
    climb = [[i] for i in range(wide.rows)] + [[i] for i in reversed(range(wide.rows))]
    run_measured(s, "climb", [wide.job(s, climb, log2_chunk=4)])

    # Long and one-line reads mixed, cold then warm
    mixed = wide_bags(20)
    hot = hot_bags(s.rng, 40, 1, 24, narrow.rows, 16, 0.8)
    for name in ("cold", "warm"):
        run_measured(s, name, [wide.job(s, mixed, log2_chunk=4), narrow.job(s, hot, log2_chunk=4),
                               wide.job(s, wide_bags(10), log2_chunk=5, pool=m.POOL_MAX)])

    # Half-valid reads from an invalid cache fill every line they name, so a second pass hits
    # every beat on a one-port build
    s.cache_command(CMD_INVALIDATE)
    steps = [[i] for i in range(5)]
    run_measured(s, "refill", [wide.job(s, steps)])
    beats = run_measured(s, "refilled", [wide.job(s, steps)])
    if ports(s) == 1:
        s.cmd("CHITS", "refilled", beats, beats)

    # The same under backpressure on every channel
    s.memory_timing(1, 3, 20, 30, 0)
    s.tready(50)
    run_measured(s, "backpressure", [wide.job(s, wide_bags(16), log2_chunk=4),
                                     narrow.job(s, hot, log2_chunk=4, pool=m.POOL_MEAN)])

    # A failing line behind valid ones is never kept: row 4's first half is valid from row 3's
    # second read, and its line 42 answers SLVERR, so each job that reads row 4 fails
    s.memory_timing(1, 4, 0, 0, 0)
    s.tready(100)
    s.cache_command(CMD_INVALIDATE)
    run_measured(s, "error_prefix", [wide.job(s, [[3]])])
    bad = wide.addr(4) + 42 * m.LINE
    s.slverr(bad, bad + m.LINE - 1)
    for _ in range(2):
        result = s.submit(0, [wide.job(s, [[0], [4], [1]])])[0]
        assert result.status == m.ST_READ_ERROR
        s.expect_records(0, 1)
    s.slverr_clear()
    s.check_stream_done()
    s.max_cycles = 600000


# Replacement beside hits that wait for their data

def hit_queue(s):
    """Rows on one set (one-line rows) or on the same 64 sets (64-line rows). A pin window holds
    rows 1 to 3 in three ways, so row 0 lives in the fourth way, the only one that a miss can
    take. Row 0 is read many times in a row, so hits on its way wait in the queue while misses
    of rows 4 and up look for a victim, and their fills land within a few cycles."""
    observe(s)
    s.memory_timing(1, 8, 0, 0, 0)
    s.tready(100)
    s.check_ids()
    s.setup_ring(0, desc_size=16, cpl_size=16)
    start_cache(s)
    stride = 64 * sets(s)

    def runs(count, rows, lo, hi):
        bags = []
        for _ in range(count):
            bag = [0] * int(s.rng.integers(lo, hi + 1))
            bag += [int(i) for i in s.rng.integers(4, rows, int(s.rng.integers(1, 4)))]
            bags.append(bag)
        return bags

    # One-line rows on a single set
    single = SharedTable(s, rows=16, dim=16, stride=stride)
    s.pin_window(0, single.addr(1), 2 * sets(s) + 1)
    run_measured(s, "single_pins", [single.job(s, [[1, 2, 3]])])
    run_measured(s, "single", [single.job(s, runs(40, single.rows, 8, 32), log2_chunk=4),
                               single.job(s, runs(20, single.rows, 16, 48), log2_chunk=5,
                                          pool=m.POOL_MAX)])

    # Rows of 64 lines on the same sets, the hot row hit a few times in a row
    s.cache_command(CMD_INVALIDATE)
    wide = page_table(s, rows=8, dim=1024, stride=stride)
    s.pin_window(0, wide.addr(1), 2 * sets(s) + 64)
    run_measured(s, "wide_pins", [wide.job(s, [[1, 2, 3]])])
    run_measured(s, "wide", [wide.job(s, runs(16, wide.rows, 4, 12), log2_chunk=4)])

    # The same with slow output and gaps in the memory's beats
    s.memory_timing(1, 6, 10, 30, 0)
    s.tready(40)
    run_measured(s, "wide_backpressure", [wide.job(s, runs(12, wide.rows, 2, 8), log2_chunk=4,
                                                   pool=m.POOL_MEAN)])
    for p in range(4):
        s.read(counter_reg(p, 0x8), 0)
    s.check_stream_done()
    s.max_cycles = 800000


# Flash clears while other lines fill

def flash_clear(s):
    """Table B has two one-line rows on every set, inside a pin window, and is read once, so
    every B line is valid and pinned. A hot job on table A then fills lines of every set at a
    1- to 6-cycle memory, and a command lands in its middle. After an invalidation or a
    disable, a job that reads each B row once must hit nothing. After an unpin of B's pinned
    lines, B's window is closed and a window over table C (two lines a set) opens, and reading
    each C row once must pin every C line without a pin overflow, which a pin of B left behind
    would cause."""
    observe(s)
    s.memory_timing(1, 6, 0, 0, 0)
    s.tready(100)
    s.check_ids()
    s.setup_ring(0, desc_size=32, cpl_size=32)
    start_cache(s)
    count = 2 * sets(s)
    b_rows = SharedTable(s, rows=count, dim=16)
    c_rows = SharedTable(s, rows=count, dim=16)
    a_rows = SharedTable(s, rows=8 * cache_lines(s), dim=32, row_fmt=m.ROW_FP16)
    once = [[i] for i in range(count)]

    # Pin B, so that A's misses cannot replace its lines before the command
    s.pin_window(0, b_rows.base, count)

    def traffic(name, action):
        bags = hot_bags(s.rng, 60, 8, 40, a_rows.rows, cache_lines(s), 0.6)
        job = a_rows.job(s, bags, log2_chunk=4)
        beats = m.row_beats(job)
        s.cache_mark()
        s.submit(0, [job])
        s.delay(int(s.rng.integers(100, 700)))
        action()
        s.expect_records(0, 1)
        s.cache_check(name, beats)

    def disable():
        s.cache_enable(False)
        s.delay(int(s.rng.integers(20, 200)))
        s.cache_enable(True)

    for name, action in (("invalidate", lambda: s.cache_command(CMD_INVALIDATE)), ("disable", disable),
                         ("both", lambda: s.cache_command(CMD_INVALIDATE | CMD_UNPIN))):
        run_measured(s, f"{name}_fill", [b_rows.job(s, once)])
        traffic(name, action)
        run_measured(s, f"{name}_after", [b_rows.job(s, once)])
        s.cmd("CHITS", f"{name}_after", 0, 0)

    # Unpin: B pinned, the unpin lands in A's traffic, then C pinned without overflow
    run_measured(s, "unpin_fill", [b_rows.job(s, once)])
    traffic("unpin", lambda: s.cache_command(CMD_UNPIN))
    s.write(pin_reg(0, PIN_CTRL), 0)
    s.pin_window(1, c_rows.base, count)
    run_measured(s, "unpin_after", [c_rows.job(s, once)])
    for p in range(4):
        s.read(counter_reg(p, 0x8), 0)
    s.check_stream_done()
    s.max_cycles = 800000


# Commands in mid-traffic, and window lines pinned again after an invalidation

def commands_pin(s):
    """A window over half the cache. Phase A reads the window's rows while invalidate, unpin and
    enable commands land. After an invalidation with no traffic, phase B reads every window row,
    which allocates and pins each line again. Phase C mixes window rows with a uniform stream,
    and no line that a port read from memory in phase B may be read from memory by that port
    again. Phase D runs hot jobs under a command every few hundred cycles."""
    observe(s)
    s.memory_timing(1, 20, 5, 5, 0)
    s.tready(70)
    s.check_ids()
    s.setup_ring(0, desc_size=16, cpl_size=16)
    lines = cache_lines(s)
    window = lines // 2
    table = SharedTable(s, rows=BIG_ROWS, dim=64, row_fmt=m.ROW_FP16)
    rows = window // 2
    start_cache(s)
    s.pin_window(0, table.base, window)

    # Phase A: window rows four times, with commands during the job
    order = [int(i) for i in s.rng.permutation(np.tile(np.arange(rows), 4))]
    job = table.job(s, [order[k:k + 24] for k in range(0, len(order), 24)], log2_chunk=4)
    beats = m.row_beats(job)
    s.cache_mark()
    s.submit(0, [job])
    for step in (CMD_INVALIDATE, CMD_UNPIN, "off", "on", CMD_INVALIDATE | CMD_UNPIN):
        s.delay(int(s.rng.integers(20, 200)))
        if step == "off":
            s.cache_enable(False)
        elif step == "on":
            s.cache_enable(True)
        else:
            s.cache_command(step)
    s.expect_records(0, 1)
    s.cache_check("phase_a", beats)

    # Phase B: every window line invalid, then each row read once more
    s.cache_command(CMD_INVALIDATE)
    again = [int(i) for i in s.rng.permutation(rows)]
    run_measured(s, "phase_b", [table.job(s, [again[k:k + 16] for k in range(0, rows, 16)])])

    # Phase C: no line pinned in phase B is read again
    bags = hot_bags(s.rng, 120, 1, 40, BIG_ROWS, rows, 0.5)
    first, last = table.line_span(0, rows)
    run_measured(s, "phase_c", [table.job(s, bags, log2_chunk=4)])
    s.cmd("CPINNED", "phase_c", first, last)

    # Phase D: commands every few hundred cycles over hot jobs
    other = SharedTable(s, rows=3000, dim=24, row_fmt=m.ROW_BF16, stride=80, skew=16)
    jobs = [table.job(s, hot_bags(s.rng, 40, 1, 30, 4 * rows, rows, 0.7), log2_chunk=4),
            other.job(s, hot_bags(s.rng, 40, 1, 30, other.rows, 100, 0.7), log2_chunk=4,
                      pool=m.POOL_WEIGHTED),
            table.job(s, hot_bags(s.rng, 40, 1, 30, 4 * rows, rows, 0.7), log2_chunk=5,
                      pool=m.POOL_MAX)]
    beats = sum(m.row_beats(j) for j in jobs)
    s.cache_mark()
    s.submit(0, jobs)
    steps = [CMD_UNPIN, CMD_INVALIDATE, "off", "on", CMD_INVALIDATE, CMD_UNPIN, CMD_INVALIDATE | CMD_UNPIN,
             "off", "on", CMD_INVALIDATE]
    for step in steps:
        s.delay(int(s.rng.integers(30, 400)))
        if step == "off":
            s.cache_enable(False)
        elif step == "on":
            s.cache_enable(True)
        else:
            s.cache_command(step)
    s.expect_records(0, len(jobs))
    s.cache_check("phase_d", beats)
    s.check_stream_done()
    s.max_cycles = 800000


# Replacement order of one set

def plru_order(s):
    """Five one-line rows of one set on a one-port build, A, B, C and D filling the four ways in
    that order. In set 5, A hits again before E misses, which leaves the tree pointing at C, so a
    job that reads A, B and D then hits all three. In set 6, C hits instead, E replaces A, and
    B, C and D all hit. The first set checks the tree's top bit and the second its lower bits."""
    s.memory_timing(1, 20, 0, 0, 0)
    s.tready(100)
    s.check_ids()
    s.setup_ring(0, desc_size=16, cpl_size=16)
    table = SharedTable(s, rows=5 * sets(s), dim=16)
    start_cache(s)
    for set_index, touched, kept in ((5, 0, (0, 1, 3)), (6, 2, (1, 2, 3))):
        rows = [k * sets(s) + set_index for k in range(5)]
        name = f"set{set_index}"

        # Fill the set in way order, then hit one line
        run_measured(s, f"{name}_fill", [table.job(s, [rows[:4]], log2_chunk=4)])
        s.cmd("CHITS", f"{name}_fill", 0, 0)
        run_measured(s, f"{name}_touch", [table.job(s, [[rows[touched]]], log2_chunk=4)])
        s.cmd("CHITS", f"{name}_touch", 1, 1)

        # Replace one way, then read the three lines that must still be held
        run_measured(s, f"{name}_replace", [table.job(s, [[rows[4]]], log2_chunk=4)])
        s.cmd("CHITS", f"{name}_replace", 0, 0)
        run_measured(s, f"{name}_kept", [table.job(s, [[rows[k] for k in kept]], log2_chunk=4)])
        s.cmd("CHITS", f"{name}_kept", 3, 3)
    s.check_stream_done()


# Training: snoops that meet misses issued before their lookup ended

def fast_writes(s):
    s.memory_timing(1, 12, 0, 0, 0)
    s.read_at_ar()
    s.write_timing(aw_gap=0, w_gap=0, b_min=1, b_max=30)


def train_snoop_backward(s):
    """Backward jobs on rows that share lines with their neighbours: FP32 rows of D = 1,000 at a
    4,000-byte stride (63 or 64 lines, one line shared with each neighbour), BF16 rows of
    D = 1,000 at 2,000 bytes under Adagrad, whose state words share one line, and FP32 rows of
    D = 24 at 96 bytes. The memory answers within a few cycles and write responses within 30,
    so a row's write is snooped while a neighbour's read still looks up the shared line."""
    observe(s, looked=1)
    fast_writes(s)
    s.tready(100)
    s.check_ids()
    s.setup_ring(0, desc_size=24, cpl_size=24)
    start_cache(s)
    cases = [(bm.TABLE_FP32, 1000, 4000, 6, bm.OPT_SGD),
             (bm.TABLE_BF16, 1000, 2000, 6, bm.OPT_ADAGRAD),
             (bm.TABLE_FP32, 24, 96, 40, bm.OPT_SGD)]
    n = 0
    for fmt, dim, stride, rows, opt in cases:
        table = bs.Table(s, rows=rows, dim=dim, table_format=fmt, stride=stride)

        def bags(count, hi):
            return [[int(i) for i in s.rng.integers(0, rows, int(s.rng.integers(1, hi + 1)))]
                    for _ in range(count)]

        # Forward, backward, forward, backward, queued at once
        jobs = [bs.forward_on(s, table, bags=bags(6, 4)),
                bs.Job(s, bags(10, 6), 0, table=table, optimizer=opt),
                bs.forward_on(s, table, bags=bags(6, 4), pool=m.POOL_MEAN),
                bs.Job(s, bags(8, 6), 0, table=table, optimizer=opt, pool=m.POOL_WEIGHTED)]
        s.submit(0, jobs)
        s.expect_records(0, len(jobs))

        # One backward job alone, with the identity
        _bwd_measured(s, f"bwd{n}", bs.Job(s, bags(8, 6), 0, table=table, optimizer=opt))
        run_measured(s, f"fwd{n}", [bs.forward_on(s, table, bags=bags(6, 4))])
        n += 1
    s.max_cycles = 3000000


def train_snoop_forward(s):
    """FP32 rows of D = 992 (3,968 bytes) at a stride of 7,936 bytes, each 32 bytes past a line,
    so that 3,968 free bytes lie between two rows and share a line with the end of one and the
    start of the next. The job that reads the rows writes its pooled row of bag k (also 3,968
    bytes) into the free bytes behind row k. Bag k reads rows k, k - 2, k - 4 and so on, so a
    row's first line is often invalid from the write behind the row before it while the write
    behind the row itself is snooped during its lookup. Two rounds of 16 bags read down to
    k - 6 and two rounds of 48 bags down to k - 14, because a four-port build reads several
    bags ahead of its writes and a one-port build does not. A last round of 48 bags reads one
    such row four times a bag, which keeps it in every port's cache, and writes every pooled row
    into the same bytes behind it, so that each write lands on the row's last line while a read
    that hits the lines before it is still looked up. Reads take their data at the AR. After each
    round a second job reads the pooled rows as its table and must see them, which a fill kept
    from before a write would hide."""
    observe(s, looked=10)
    fast_writes(s)
    s.tready(100)
    s.check_ids()
    s.setup_ring(0, desc_size=16, cpl_size=16)
    start_cache(s)
    dim = 992
    size = 4 * dim
    stride = 2 * size

    # Each round on its own pages, since the testbench allows no write into a finished job's rows
    for k, (rows, back) in enumerate([(16, 4), (48, 8), (48, 8), (16, 4)]):
        base = s.alloc.alloc((rows + 1) * stride + PAGE, PAGE) + 32
        table = SharedTable(s, rows=rows, dim=dim, stride=stride, base=base)
        pooled = SharedTable(s, rows=rows, dim=dim, stride=stride, base=base + size)
        bags = []
        for b in range(rows):
            bag = [b - 2 * d for d in range(back) if b - 2 * d >= 0]
            bags.append([int(i) for i in s.rng.permutation(bag)])
        writer = table.job(s, bags, log2_chunk=4, out_base=pooled.base, out_stride=stride)
        s.submit(0, [writer])
        s.expect_records(0, 1)

        # The pooled rows as a table, and the rows again
        run_measured(s, f"pooled{k}", [pooled.job(s, [[i] for i in range(rows)] * 2),
                                       table.job(s, [[i] for i in range(rows)])])

    # Write every pooled row to the same bytes, which is allowed since all of them are equal. Delay
    # the responses by 20 to 80 cycles, because on a one-port build the reads of the next bags
    # start about when a pooled row is written and, with faster responses, look the line up after
    # the snoop.
    s.write_timing(aw_gap=0, w_gap=0, b_min=20, b_max=80)
    base = s.alloc.alloc(stride + 2 * PAGE, PAGE) + 32
    table = SharedTable(s, rows=1, dim=dim, stride=stride, base=base)
    pooled = SharedTable(s, rows=1, dim=dim, stride=stride, base=base + size)
    s.submit(0, [table.job(s, [[0] * 4] * 48, log2_chunk=4, out_base=pooled.base, out_stride=0)])
    s.expect_records(0, 1)
    run_measured(s, "hot", [pooled.job(s, [[0]] * 2), table.job(s, [[0]])])
    s.max_cycles = 2000000


TESTS = [
    dict(name="cache_fast_memory", builds=["default", "reduced"], seed=321, build=fast_memory,
         doc="64-line rows half valid under a 1- to 4-cycle memory: outputs and identity per port"),
    dict(name="cache_hit_queue", builds=["default", "reduced"], seed=322, build=hit_queue,
         doc="misses beside a hot row's queued hits with three ways pinned, one-line and 64-line rows"),
    dict(name="cache_flash_clear", builds=["default", "reduced"], seed=326, build=flash_clear,
         doc="invalidate, disable and unpin while other lines fill: no hit and no pin left behind"),
    dict(name="cache_commands_pin", builds=["default", "reduced"], seed=323, build=commands_pin,
         doc="commands in mid-traffic, and window lines pinned again after an invalidation"),
    dict(name="cache_plru_order", builds=["reduced"], seed=327, build=plru_order,
         doc="replacement order of one set: the way that the tree points at is the one replaced"),
    dict(name="cache_train_snoop_backward", builds=TRAIN, seed=324, build=train_snoop_backward,
         doc="backward writes of rows that share lines snooped during neighbours' long lookups"),
    dict(name="cache_train_snoop_forward", builds=TRAIN, seed=325, build=train_snoop_forward,
         doc="pooled rows written between rows that reads in flight still look up, then read back"),
]
