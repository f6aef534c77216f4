# Hot-row cache commands, errors and reset under traffic

import os
import sys

import numpy as np

import bwd_model as bm
import bwd_scenario as bs
import sls_model as m
from scenario import (CACHE_CMD, CACHE_CTRL, CMD_CLEAR, CMD_INVALIDATE, CMD_UNPIN, CPL_TAIL, CTRL,
                      PIN_BASE_HI, PIN_BASE_LO, PIN_CTRL, PIN_LINES, PIN_WINDOWS, STATUS, counter_reg,
                      pin_reg, ring_reg)

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from cache import SharedTable, cache_lines, hot_bags, ports, report, run_measured, start_cache  # noqa: E402

BUILDS = ["default", "reduced", "train", "train_reduced"]
POOLS = [m.POOL_SUM, m.POOL_WEIGHTED, m.POOL_MEAN, m.POOL_MAX]
OUTS = [m.OUT_FP32, m.OUT_BF16, m.OUT_FP16]


def pick(s, items):
    return items[int(s.rng.integers(0, len(items)))]


def fast_timing(s):
    s.memory_timing(1, int(s.rng.integers(8, 40)), int(s.rng.integers(0, 20)), int(s.rng.integers(0, 20)),
                    int(s.rng.integers(0, 20)))
    s.tready(int(s.rng.integers(40, 101)))
    if s.training:
        s.write_timing(aw_gap=int(s.rng.integers(0, 30)), w_gap=int(s.rng.integers(0, 30)), b_min=1,
                       b_max=int(s.rng.integers(10, 60)))


def busy_timing(s):
    low = int(s.rng.integers(20, 150))
    s.memory_timing(low, int(s.rng.integers(low + 50, 600)), int(s.rng.integers(10, 40)),
                    int(s.rng.integers(10, 40)), int(s.rng.integers(10, 40)))
    s.tready(int(s.rng.integers(30, 80)))
    if s.training:
        b_min = int(s.rng.integers(20, 300))
        s.write_timing(aw_gap=int(s.rng.integers(10, 60)), w_gap=int(s.rng.integers(10, 60)), b_min=b_min,
                       b_max=b_min + int(s.rng.integers(50, 800)))


def storm(s, count, windows):
    """Random commands and window moves with random gaps. A disable is followed by an enable
    within 300 cycles, so that most of the traffic is looked up."""
    for _ in range(count):
        s.delay(int(s.rng.integers(30, 600)))
        step = pick(s, ["invalidate", "unpin", "both", "toggle", "window", "close"])
        if step == "invalidate":
            s.cache_command(CMD_INVALIDATE)
        elif step == "unpin":
            s.cache_command(CMD_UNPIN)
        elif step == "both":
            s.cache_command(CMD_INVALIDATE | CMD_UNPIN)
        elif step == "toggle":
            s.cache_enable(False)
            s.delay(int(s.rng.integers(0, 300)))
            s.cache_enable(True)
        elif step == "window":
            window, table, hot = pick(s, windows)
            first = int(s.rng.integers(0, max(hot // 2, 1)))
            s.pin_window(window, table.addr(first) & ~(m.LINE - 1), int(s.rng.integers(1, hot + 1)))
        else:
            s.write(pin_reg(pick(s, windows)[0], PIN_CTRL), int(s.rng.integers(0, 2)))


def forward_jobs(s, table, count, bags, hot):
    """Hot jobs, one in eight of them no-allocate and one in eight invalidating before start."""
    jobs = []
    for _ in range(count):
        jobs.append(table.job(s, hot_bags(s.rng, bags, 0, 40, table.rows, hot, 0.7),
                              log2_chunk=int(s.rng.integers(4, 7)), pool=pick(s, POOLS),
                              out_fmt=pick(s, OUTS), cache_no_alloc=bool(s.rng.random() < 0.125),
                              cache_invalidate=bool(s.rng.random() < 0.125)))
    return jobs


def row_port_beats(jobs, results):
    beats = 0
    for job, result in zip(jobs, results):
        if isinstance(job, bs.Job):
            beats += bm.row_port_beats(job, result)[0]
        else:
            beats += m.row_beats(job)
    return beats


def check_cleared(s):
    """Cache registers and every port's counters at their reset values."""
    s.read(CACHE_CTRL, 0)
    s.read(CACHE_CMD, 0)
    for window in range(PIN_WINDOWS):
        for offset in (PIN_BASE_LO, PIN_BASE_HI, PIN_LINES, PIN_CTRL):
            s.read(pin_reg(window, offset), 0)
    for p in range(4):
        for offset in (0x0, 0x4, 0x8):
            s.read(counter_reg(p, offset), 0)


def no_overflow(s):
    for p in range(4):
        s.read(counter_reg(p, 0x8), 0)


def fill_and_hit(s, name, table, first, last, ring=0):
    """Read every row of a table of one-line rows twice. The first pass must hit nothing, and on
    a one-port build the second must hit every beat. On any build no line that a port read in
    the first pass may be read from memory by that port in the second, because the window pins
    every line."""
    def once():
        return table.job(s, [[int(i)] for i in s.rng.permutation(table.rows)])

    beats = run_measured(s, f"{name}_fill", [once()], ring=ring)
    s.cmd("CHITS", f"{name}_fill", 0, 0)
    no_overflow(s)
    run_measured(s, f"{name}_again", [once()], ring=ring)
    if ports(s) == 1:
        s.cmd("CHITS", f"{name}_again", beats, beats)
    s.cmd("CPINNED", f"{name}_again", first, last)


def pinned_under_stream(s, name, table, stream):
    """Fill a window's table of one-line rows, then push every line of a stream table through the
    sets and read the table again. No line that a port filled may come from memory again, because
    the window pins each of them."""
    first, last = table.line_span(0, table.rows)
    run_measured(s, f"{name}_fill", [table.job(s, [[int(i)] for i in s.rng.permutation(table.rows)])])
    s.cmd("CHITS", f"{name}_fill", 0, 0)
    no_overflow(s)
    order = [int(i) for i in s.rng.permutation(stream.rows)]
    again = [int(i) for i in s.rng.permutation(table.rows)]
    run_measured(s, f"{name}_stream", [stream.job(s, [order[k:k + 16] for k in range(0, len(order), 16)]),
                                       table.job(s, [again[k:k + 8] for k in range(0, len(again), 8)])])
    s.cmd("CPINNED", f"{name}_stream", first, last)


def overlap(s):
    """Forward jobs on two rings, and backward jobs whose writes are snooped on training builds,
    run under random memory timing and backpressure on every port while invalidate, unpin,
    disable and window writes land at random. Outputs and images are compared with the model
    throughout, and the counter identity is checked over each phase without errors. The second
    phase adds SLVERR on a line of a pinned hot row. Once the traffic has drained, an
    invalidation must leave no line valid, pinned or blocked, so a window of three lines a set
    fills, pins and hits without a pin overflow. A reset then lands in mid-traffic, and the cache
    registers and counters must read their reset values from the first cycle after it. Rows
    rewritten after the reset must be read new and miss, and the window must fill again."""
    lines = cache_lines(s)
    sets = lines // 4
    s.check_ids()
    s.setup_ring(0, desc_size=32, cpl_size=32)
    s.setup_ring(1, desc_size=16, cpl_size=16)
    fast_timing(s)
    if s.training and s.rng.random() < 0.5:
        s.read_at_ar()
    start_cache(s)

    # Tables: one-line FP16 rows, FP32 rows sharing lines, one-line rows for the checks
    hot_a = lines // 2
    a = SharedTable(s, rows=8 * lines, dim=32, row_fmt=m.ROW_FP16)
    b = SharedTable(s, rows=800, dim=70, stride=300, skew=12)
    c = SharedTable(s, rows=3 * sets, dim=16)
    wide = SharedTable(s, rows=12, dim=1024, stride=4096 + 2048, skew=int(s.rng.integers(0, 4)) * 16)
    c_first, c_last = c.line_span(0, c.rows)
    windows = [(0, a, hot_a), (1, b, 40)]
    s.pin_window(0, a.base, hot_a // 2)
    s.pin_window(1, b.base & ~(m.LINE - 1), 40 * 300 // m.LINE + 1)
    if s.training:
        sgd = bs.Table(s, rows=128, dim=16, stride=64)
        adagrad = bs.Table(s, rows=64, dim=32, table_format=bm.TABLE_BF16, stride=64)
        windows.append((2, SharedTable(s, rows=128, dim=16, base=sgd.base), 64))
        s.pin_window(2, sgd.base, 64)

    # Rows of 64 lines and more, so that commands land in the middle of their lookups
    def wide_job(count):
        return wide.job(s, [[int(i) for i in s.rng.integers(0, wide.rows, int(s.rng.integers(1, 4)))]
                            for _ in range(count)], log2_chunk=4, pool=pick(s, POOLS))

    def backward(table, optimizer, count):
        return bs.Job(s, hot_bags(s.rng, count, 1, 12, table.rows, 16, 0.6), 0, table=table,
                      optimizer=optimizer, pool=pick(s, POOLS[:3]), log2_chunk=int(s.rng.integers(4, 6)))

    def reader(table, count):
        return bs.forward_on(s, table, bags=hot_bags(s.rng, count, 1, 16, table.rows, 16, 0.6),
                             pool=pick(s, POOLS))

    # Commands over traffic on both rings
    jobs0 = forward_jobs(s, a, 3, 40, hot_a)
    if s.training:
        jobs0[1:1] = [backward(sgd, bm.OPT_SGD, 16), reader(sgd, 12), backward(adagrad, bm.OPT_ADAGRAD, 12)]
        jobs0.append(reader(adagrad, 8))
    jobs1 = forward_jobs(s, b, 2, 20, 40)
    jobs1.insert(1, wide_job(10))
    s.cache_mark()
    results = s.submit(0, jobs0) + s.submit(1, jobs1)
    storm(s, int(s.rng.integers(8, 15)), windows)
    s.expect_records(0, len(jobs0), image=False)
    s.expect_records(1, len(jobs1))
    s.cache_check("storm", row_port_beats(jobs0 + jobs1, results))

    # The same with a failing line in a pinned hot row, which must never be kept
    busy_timing(s)
    s.cache_command(CMD_INVALIDATE)
    bad_row = int(s.rng.integers(0, 40))
    bad = (b.addr(bad_row) + int(s.rng.integers(0, 280))) & ~(m.LINE - 1)
    s.slverr(bad, bad + m.LINE - 1)
    jobs0 = forward_jobs(s, a, 2, 30, hot_a)
    if s.training:
        jobs0.insert(1, backward(sgd, bm.OPT_SGD, 10))
    jobs1 = forward_jobs(s, b, 2, 16, 40)
    for job in jobs1:
        job.bags[int(s.rng.integers(0, len(job.bags)))].append(bad_row)
    jobs1.append(wide_job(8))
    results = s.submit(0, jobs0) + s.submit(1, jobs1)
    assert all(r.status == m.ST_READ_ERROR for r in results[len(jobs0):-1])
    storm(s, int(s.rng.integers(5, 10)), windows)
    s.expect_records(0, len(jobs0), image=False)
    s.expect_records(1, len(jobs1))
    s.slverr_clear()

    # Invalidate and unpin with no traffic
    fast_timing(s)
    s.cache_command(CMD_INVALIDATE | CMD_UNPIN)
    for window in range(PIN_WINDOWS):
        s.write(pin_reg(window, PIN_CTRL), 0)
    s.pin_window(3, c.base, 3 * sets)
    fill_and_hit(s, "clean", c, c_first, c_last)

    # A kept line whose memory now fails still hits with OKAY. Only a one-port build knows
    # which cache holds the line, so the model is not told of the error.
    if ports(s) == 1:
        kept = c.addr(int(s.rng.integers(0, c.rows)))
        s.cmd("ERR", kept, kept + m.LINE - 1)
        row = (kept - c.base) // c.stride
        others = [int(i) for i in s.rng.integers(0, c.rows, 8)]
        run_measured(s, "kept", [c.job(s, [[row], others + [row]])])
        s.cmd("CHITS", "kept", 10, 10)
        s.slverr_clear()

    # Windows above 4 GB and across the top of the address space
    s.cache_command(CMD_INVALIDATE | CMD_UNPIN)
    s.write(pin_reg(3, PIN_CTRL), 0)
    high_base = (0x5A5A << 32) + m.LINE * int(s.rng.integers(0, 1 << 20))
    high = SharedTable(s, rows=3 * sets, dim=16, base=high_base)
    wrapped = SharedTable(s, rows=3 * sets, dim=16)
    stream = SharedTable(s, rows=4 * lines, dim=16)
    s.pin_window(2, high.base, 3 * sets)
    pinned_under_stream(s, "high", high, stream)
    s.cache_command(CMD_INVALIDATE | CMD_UNPIN)
    below = int(s.rng.integers(1, 64))
    s.pin_window(2, (1 << 64) - m.LINE * below, below + wrapped.line_span(0, wrapped.rows)[1] // m.LINE + 1)
    pinned_under_stream(s, "wrapped", wrapped, stream)
    s.write(pin_reg(2, PIN_CTRL), 0)

    # Reset in mid-traffic, with a command close before it
    busy_timing(s)
    s.pin_window(0, a.base, hot_a // 2)
    jobs0 = forward_jobs(s, a, 2, 60 * ports(s), hot_a)
    if s.training:
        jobs0.insert(0, backward(sgd, bm.OPT_SGD, 60))
    jobs1 = [c.job(s, [[int(i) for i in s.rng.integers(0, c.rows, 20)] for _ in range(30)])]
    jobs1 += forward_jobs(s, b, 1, 20, 40)
    s.cache_command(CMD_CLEAR)
    s.submit(0, jobs0)
    s.submit(1, jobs1)

    # Wait for 512 lookups on port 0 (256 in a backward job), so that the reset meets lines in
    # every state
    threshold = 0x100 if s.training else 0x200
    s.poll(counter_reg(0, 0x0), threshold, threshold)
    s.delay(int(s.rng.integers(0, 2000)))
    command = pick(s, [0, CMD_INVALIDATE, CMD_UNPIN, CMD_INVALIDATE | CMD_UNPIN])
    if command:
        s.cache_command(command)

    # Report how far the traffic got, so that a reset after the last job shows
    start = s.rings[0].cpl_tail
    s.cmd("CREG", "tail_before_reset", ring_reg(0, CPL_TAIL))
    label = f"ring 0 CPL_TAIL at the reset (phase from {start} to {start + len(jobs0)})"
    s.metrics["tail_before_reset"] = dict(label=label, op="report", unit="")
    s.cmd("CREG", "lookups_before_reset", counter_reg(0, 0x0))
    if s.training:
        bs.reset_backward(s, int(s.rng.integers(2, 9)))
    else:
        s.reset(int(s.rng.integers(2, 9)))

    # The setup phase of this read falls in the first cycle after the reset
    check_cleared(s)
    for ring in (0, 1):
        s.read(ring_reg(ring, CTRL), 0)
        s.read(ring_reg(ring, STATUS), 0)
        s.read(ring_reg(ring, CPL_TAIL), 0)
    s.check_ids()

    # Rows rewritten while idle must be read new, so no line may survive the reset
    fast_timing(s)
    new_rows = [m.encode_row(m.ROW_FP32, (s.rng.standard_normal(c.dim) * 4).astype(np.float32), s.rng)
                for _ in range(c.rows)]
    s.rewrite(c.base, b"".join(new_rows))
    s.setup_ring(0, desc_size=16, cpl_size=16)
    s.setup_ring(1, desc_size=8, cpl_size=8)
    s.cache_enable(True)
    s.pin_window(3, c.base, 3 * sets)
    fill_and_hit(s, "after_reset", c, c_first, c_last)

    # Traffic again on both rings, and backward jobs on a fresh table
    jobs0 = forward_jobs(s, a, 2, 30, hot_a)
    if s.training:
        fresh = bs.Table(s, rows=128, dim=16, stride=64)
        jobs0 += [backward(fresh, bm.OPT_SGD, 12), reader(fresh, 10)]
    jobs1 = forward_jobs(s, b, 1, 20, 40)
    jobs1.append(c.job(s, [[int(i) for i in s.rng.integers(0, c.rows, 12)] for _ in range(20)]))
    s.cache_mark()
    results = s.submit(0, jobs0) + s.submit(1, jobs1)
    storm(s, int(s.rng.integers(3, 7)), windows[:2])
    s.expect_records(0, len(jobs0), image=False)
    s.expect_records(1, len(jobs1))
    s.cache_check("final", row_port_beats(jobs0 + jobs1, results))
    report(s, "lookups_before_reset", "storm_hit_permille", "clean_again_hits", "after_reset_again_hits",
           "final_hit_permille")
    s.check_stream_done()
    s.max_cycles = 4000000


def cold_start(s):
    """From a random state of every flop, the power-up reset must leave the cache registers at
    their reset values and no line valid, pinned or blocked, with no invalidation before the
    first reads. The overlap test follows."""
    s.row_beats_exact = False
    check_cleared(s)
    fast_timing(s)
    s.setup_ring(2, desc_size=4, cpl_size=4)
    cold = SharedTable(s, rows=3 * cache_lines(s) // 4, dim=16)
    s.cache_enable(True)
    s.pin_window(3, cold.base, cold.rows)
    first, last = cold.line_span(0, cold.rows)
    fill_and_hit(s, "cold", cold, first, last, ring=2)
    s.write(pin_reg(3, PIN_CTRL), 0)
    overlap(s)


TESTS = [
    dict(name="cache_overlap_reset", builds=BUILDS, seed=341, build=overlap,
         doc="commands, window writes, row errors and backpressure on every port overlap, then reset "
             "under cache traffic: outputs, identity, no line left valid or pinned"),
    dict(name="cache_overlap_reset_range", builds=["largest", "two_ports", "reads64", "train_largest"],
         seed=342, build=overlap, outside_ci=True, doc="as cache_overlap_reset on other builds with a cache"),
    dict(name="cache_overlap_random_init", builds=["reduced", "train_reduced"], seed=343, build=cold_start,
         random_init=True,
         doc="from a random state of every flop: no line valid before the first invalidation, then "
             "cache_overlap_reset"),
]
