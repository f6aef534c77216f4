# Stops after failed accesses

import os

import bwd_model as bm
import bwd_scenario as bs
import sls_model as m
from scenario import CPL_TAIL, ERR_BAG, ERR_POS, ERR_STATUS, IRQ_STATUS, STATUS, random_bags, ring_reg

PAGE = 4096

# Cycles from the failing R beat at row port 0 to the last row or state read (AR) that a stopped
# backward job may still start, and to its last row or state write (AW) with AWREADY high
STOP_CYCLES = 16
BACKWARD_WRITE_STOP_CYCLES = 8

# Cycles from the last write response of a failed pooled row to the last AW of a later pooled row.
# With a cache they count from the end of that burst's snoop, which the ports do not show and
# which earlier bursts' snoops can delay, so builds with a cache are held to the looser figure.
WRITE_STOP_CYCLES = 4
WRITE_STOP_CYCLES_CACHE = 32

BUILDS = ["train", "train_smallest"]
COMBOS = [(opt, fmt) for opt in (bm.OPT_SGD, bm.OPT_ADAGRAD) for fmt in (bm.TABLE_FP32, bm.TABLE_BF16)]
NO_SPAN = ((1 << 64) - 1, 0)


# Watches of the testbench's stop checker

class StopWatches:
    def __init__(self):
        self.lines = []
        self.backward = 0

    def backward_job(self, label, job, fail, poisoned):
        """Row and state accesses of a backward job after the first error beat of the fail range."""
        first = job.table_base
        last = job.table_base + job.rows * job.stride - 1
        if job.optimizer == bm.OPT_ADAGRAD:
            state = (job.state_base, job.state_base + 4 * job.rows - 1)
        else:
            state = NO_SPAN
        self.lines.append(f"B {label} {STOP_CYCLES} {BACKWARD_WRITE_STOP_CYCLES} {fail[0]:x} {fail[1]:x} "
                          f"{first:x} {last:x} "
                          f"{state[0]:x} {state[1]:x} {job.table_base:x} {job.stride:x} {job.row_size():x}")
        for lo, hi in poisoned:
            self.lines.append(f"P {self.backward} {lo:x} {hi:x}")
        self.backward += 1

    def forward_job(self, label, job, fail_bag, cache):
        """Pooled rows of later bags after the last write response of the failed bag."""
        size = job.dim * m.out_elem_bytes(job.out_fmt)
        limit = WRITE_STOP_CYCLES_CACHE if cache else WRITE_STOP_CYCLES
        self.lines.append(f"F {label} {limit} {job.out_base:x} {job.out_stride:x} {size:x} "
                          f"{len(job.bags)} {fail_bag}")

    def failed_beat(self, label, fail, banned, row):
        """W beats that strobe a byte of banned, computed from the failed line fail of row."""
        self.lines.append(f"V {label} {fail[0]:x} {fail[1]:x} {banned[0]:x} {banned[1]:x} "
                          f"{row[0]:x} {row[1]:x}")

    def dump(self, workdir):
        with open(os.path.join(workdir, "stop.txt"), "w") as f:
            f.write("\n".join(self.lines) + "\n")


def watches(s):
    if not hasattr(s, "stop_watches"):
        s.stop_watches = StopWatches()
        finish = s.finish

        def finish_with_watches(workdir):
            finish(workdir)
            s.stop_watches.dump(workdir)
        s.finish = finish_with_watches
    return s.stop_watches


def quick_memory(s):
    """Row reads answered 20 to 80 cycles after their AR, write responses 20 to 80 after the last W."""
    s.memory_timing(20, 80, ar_gap=0, r_gap=0, w_gap=0)
    s.write_timing(aw_gap=0, w_gap=0, b_min=20, b_max=80)


def check_error_registers(s, ring, slot, result):
    s.read(ring_reg(ring, ERR_STATUS), (slot << 16) | result.status)
    s.read(ring_reg(ring, ERR_BAG), result.error_bag)
    s.read(ring_reg(ring, ERR_POS), result.error_pos)
    s.read(ring_reg(ring, IRQ_STATUS), 0x2, 0x2)
    s.read(ring_reg(ring, STATUS), 0x0, 0x1)
    s.write(ring_reg(ring, IRQ_STATUS), 0x7)


# Zeroed bit and write stop of forward jobs

def place_rows(s, job, stride, first_offset):
    """Pooled rows stride bytes apart, bag 0's row first_offset bytes into a 4 KB page."""
    size = job.dim * m.out_elem_bytes(job.out_fmt)
    job.out_stride = stride
    job.out_base = s.alloc.alloc(stride * len(job.bags) + size + 2 * PAGE, PAGE, first_offset)
    return job


def straddle(s, job, bag, first_page_lines):
    """Line-aligned pooled rows, with the given bag's row split across a page boundary."""
    size = job.dim * m.out_elem_bytes(job.out_fmt)
    stride = (size + 63) // 64 * 64
    offset = (PAGE - bag * stride - 64 * first_page_lines) % PAGE
    place_rows(s, job, stride, offset)
    start = m.pooled_row_addr(job, bag)
    assert start // PAGE != (start + size - 1) // PAGE
    return job, start, (start | (PAGE - 1)) + 1


def run_forward(s, job, expect_status=None, zeroed=None):
    """Submit one job, check its record and error registers and clear the error ranges."""
    slot = s.rings[0].tail
    result = s.submit(0, [job])[0]
    if expect_status is not None:
        assert result.status == expect_status, f"model gives status {result.status:#x}"
    if zeroed is not None:
        assert result.zeroed == zeroed, "model gives another zeroed bit"
    s.expect_records(0, 1)
    if result.status != m.ST_OK:
        check_error_registers(s, 0, slot, result)
    s.slverr_clear()
    return result


def zeroed_write_error(s):
    """Pooled-row write errors with zeroed bags before, in and after the failed bag."""
    quick_memory(s)
    s.check_ids()
    s.setup_ring(0, desc_size=16, cpl_size=4)
    write_error = m.ST_WRITE_ERROR

    # Bag 0 zeroed and failed, rows packed as the job places them
    job = s.job(bags=[[1, 70, 2], [1]], dim=4, rows=10)
    row = m.pooled_row_addr(job, 0)
    s.write_error(row, row + 15)
    result = run_forward(s, job, write_error, zeroed=False)
    assert len(result.bags) == 0 and result.error_bag == 0

    # The same job with a row read error in bag 0 instead
    job = s.job(bags=[[1, 70, 2], [1]], dim=4, rows=10)
    row = job.table_base + 2 * job.stride
    s.slverr(row, row + 15)
    run_forward(s, job, m.ST_READ_ERROR, zeroed=False)

    # One line per row, so that only bag 0's write fails
    job = place_rows(s, s.job(bags=[[1, 70, 2], [1]], dim=4, rows=10), 64, 0)
    row = m.pooled_row_addr(job, 0)
    s.write_error(row, row + 63, resp=3)
    run_forward(s, job, write_error, zeroed=False)

    # Zeroed bag before the failed one, under mean pooling with BF16 output
    job = place_rows(s, s.job(bags=[[1, 70, 2], [3], [4, 5], [6], [7, 8]], dim=24, rows=10,
                              pool=m.POOL_MEAN, out_fmt=m.OUT_BF16), 64, 0x40)
    row = m.pooled_row_addr(job, 2)
    s.write_error(row, row)
    result = run_forward(s, job, write_error, zeroed=True)
    assert len(result.bags) == 2

    # Zeroed bags only after the failed one
    job = place_rows(s, s.job(bags=[[1, 2], [3, 4], [70, 5], [71], [2]], dim=16, rows=10), 64, 0x80)
    row = m.pooled_row_addr(job, 1)
    s.write_error(row, row)
    run_forward(s, job, write_error, zeroed=False)

    # Zeroed rows in the failed bag and after, packed FP16 rows of 80 bytes. The failing line holds
    # the end of bag 1's row and the start of bag 2's
    job = s.job(bags=[[1], [2, 70], [3], [72, 4], [5]], dim=40, rows=10, out_fmt=m.OUT_FP16)
    row = m.pooled_row_addr(job, 1)
    s.write_error(row + 79, row + 79)
    run_forward(s, job, write_error)

    # Two-burst rows: zeroed bag before, the failed row's second page answers SLVERR
    job, start, page = straddle(s, s.job(bags=[[70, 1], [2], [3, 4], [5], [6]], dim=64, rows=10), 2, 2)
    s.write_error(page, page)
    result = run_forward(s, job, write_error, zeroed=True)
    assert result.error_bag == 2

    # Two-burst rows: zeroed in the failed bag and after, the first page fails
    job, start, page = straddle(s, s.job(bags=[[1], [2, 71], [72], [3]], dim=64, rows=10), 1, 1)
    s.write_error(start, start)
    run_forward(s, job, write_error, zeroed=False)

    # Two-burst rows: zeroed bag before, the first page fails
    job, start, page = straddle(s, s.job(bags=[[2], [70], [3], [4, 5], [6]], dim=40, rows=10), 3, 1)
    s.write_error(start, start)
    result = run_forward(s, job, write_error, zeroed=True)
    assert result.error_bag == 3

    # Two-burst rows: zeroed only in the failed bag, its second page fails with DECERR
    job, start, page = straddle(s, s.job(bags=[[1, 2], [70], [3], [4]], dim=64, rows=10), 1, 3)
    s.write_error(page, page, resp=3)
    run_forward(s, job, write_error, zeroed=False)

    # The ring goes on with an exact job that has a zeroed bag
    run_forward(s, s.job(bags=[[1, 70], [2]], dim=4, rows=10), m.ST_OK, zeroed=True)
    s.check_stream_done()
    s.max_cycles = 400000


def write_stop(s):
    """Later pooled rows started after the failed row's last write response, for one-burst rows
    and for rows whose two bursts straddle a page with the second response 1 to 60 cycles later."""
    quick_memory(s)
    s.check_ids()
    s.setup_ring(0, desc_size=20, cpl_size=4)
    w = watches(s)
    rows = 200
    for label in ("write_stop_one", "write_stop_two"):
        s.metrics[f"{label}_max"] = dict(label=f"{label}: latest later AW after the last response",
                                         op="report")
        s.metrics[f"{label}_gap_max"] = dict(label=f"{label}: second response after the first",
                                             op="report")

    # One-burst rows, one line each
    for k in range(6):
        fail = int(s.rng.integers(1, 9))
        job = s.job(bags=random_bags(s.rng, 40, 1, 6, rows), dim=16, rows=rows)
        place_rows(s, job, 64, 64 * int(s.rng.integers(0, 64)))
        row = m.pooled_row_addr(job, fail)
        s.write_error(row, row + 63, resp=2 + k % 2)
        s.cache_enable(k % 2 == 1)
        result = run_forward(s, job, m.ST_WRITE_ERROR)
        assert result.error_bag == fail
        w.forward_job("write_stop_one", job, fail, s.cfg["cache_lines"] > 0)

    # Two-burst rows, one line on each page, the failed row's second response delayed
    s.write_timing(aw_gap=0, w_gap=0, b_min=30, b_max=30)
    for k in range(8):
        fail = int(s.rng.integers(1, 9))
        job, start, page = straddle(s, s.job(bags=random_bags(s.rng, 40, 1, 6, rows), dim=32,
                                             rows=rows), fail, 1)
        s.write_error(start if k % 2 == 0 else page, start if k % 2 == 0 else page)
        s.write_slow(page, page, int(s.rng.integers(0, 60)))
        s.cache_enable(k % 4 >= 2)
        result = run_forward(s, job, m.ST_WRITE_ERROR)
        assert result.error_bag == fail
        w.forward_job("write_stop_two", job, fail, s.cfg["cache_lines"] > 0)
    s.write_slow(1, 0, 0)
    s.check_stream_done()
    s.max_cycles = 600000


# Backward stop

def stop_metrics(s, label):
    for kind, what in (("row_write", "row writes"), ("state_write", "state writes"), ("read", "row and state reads")):
        s.metrics[f"{label}_{kind}_max"] = dict(label=f"{label}: latest {what} after the error beat",
                                                op="report")


def run_stopped(s, job, fail, poisoned, label, cache=False, watch=True):
    """Submit a backward job that fails on the read of [fail], and check its record and table.

    Bags emitted is not specified after a read error, so the record's word at byte 4 is left free.
    Without watch the testbench's backward stop watch is not set, as for rows that do not start on
    lines."""
    r = s.rings[0]
    slot = r.tail
    s.slverr(*fail)
    s.cache_enable(cache)
    result = s.submit(0, [job])[0]
    assert result.status == m.ST_READ_ERROR, f"model gives status {result.status:#x}"
    assert not result.zeroed
    s.poll(ring_reg(0, CPL_TAIL), (r.cpl_tail + 1) % r.cpl_size)
    r.pending.pop(0)
    addr = r.cpl_base + m.CPL_BYTES * r.cpl_tail
    s.image.write(addr, result.record(slot))
    s.image.free(addr + 4, 4)
    r.cpl_tail = (r.cpl_tail + 1) % r.cpl_size
    r.done += 1
    s.free_records(0)
    s.check_image()
    check_error_registers(s, 0, slot, result)
    s.slverr_clear()
    if watch:
        watches(s).backward_job(label, job, fail, poisoned)
    return result


def row_span(job, index):
    return (job.row_addr(index), job.row_addr(index) + job.row_size() - 1)


def line_of(addr):
    return (addr & ~63, (addr & ~63) + 63)


def reported_case(s, opt, fmt, cache):
    """Two bags of 20 on row 3, with row 5 at position 12 and row 6 at positions 20, 22 to 38."""
    table = bs.Table(s, rows=8, dim=16, table_format=fmt, stride=128)
    flat = [3] * 40
    flat[12] = 5
    for q in range(20, 40, 2):
        flat[q] = 6
    job = bs.Job(s, [flat[:20], flat[20:]], 0, table=table, optimizer=opt)
    result = run_stopped(s, job, line_of(job.row_addr(5)), [row_span(job, 5)], "stop", cache)
    assert (result.error_bag, result.error_pos) == (0, 12)


def bwd_stop_row(s):
    """Row read error on row 5 of a batch on rows 3, 5 and 6, SGD and Adagrad, FP32 and BF16."""
    quick_memory(s)
    s.check_ids()
    s.setup_ring(0, desc_size=16, cpl_size=4)
    stop_metrics(s, "stop")
    for k, (opt, fmt) in enumerate(COMBOS):
        reported_case(s, opt, fmt, cache=False)
        reported_case(s, opt, fmt, cache=True)
    s.max_cycles = 600000


def bwd_stop_state(s):
    """Adagrad state read error: no write of the rows or state words whose state line failed."""
    quick_memory(s)
    s.check_ids()
    s.setup_ring(0, desc_size=16, cpl_size=4)
    stop_metrics(s, "stop")
    rows = 2048
    for k in range(6):
        fmt = (bm.TABLE_FP32, bm.TABLE_BF16)[k % 2]
        dim = (16, 40, 300)[k % 3]
        size = dim * (2 if fmt == bm.TABLE_BF16 else 4)
        table = bs.Table(s, rows=rows, dim=dim, table_format=fmt, stride=(size + 63) // 64 * 64 + 64 * (k % 2))
        bags = random_bags(s.rng, 6, 4, 20, rows)
        bags = [bag + [bags[0][0]] for bag in bags]
        job = bs.Job(s, bags, 0, table=table, optimizer=bm.OPT_ADAGRAD,
                     pool=(m.POOL_SUM, m.POOL_WEIGHTED, m.POOL_MEAN)[k % 3])
        target = bags[2][int(s.rng.integers(0, len(bags[2])))]
        fail = line_of(job.state_addr(target))
        sharing = [i for i in job.named_rows() if fail[0] <= job.state_addr(i) <= fail[1]]
        poisoned = [row_span(job, i) for i in sharing] + [(job.state_addr(i), job.state_addr(i) + 3) for i in sharing]
        run_stopped(s, job, fail, poisoned, "stop", cache=k % 2 == 1)
    s.max_cycles = 600000


def bwd_stop_grad(s):
    """Gradient read error: no write of the rows that only the failed bag and later bags name."""
    quick_memory(s)
    s.check_ids()
    s.setup_ring(0, desc_size=16, cpl_size=4)
    stop_metrics(s, "stop")
    rows = 256
    for k, (opt, fmt) in enumerate(COMBOS + COMBOS):
        dim = (16, 64, 300)[k % 3]
        size = dim * (2 if fmt == bm.TABLE_BF16 else 4)
        table = bs.Table(s, rows=rows, dim=dim, table_format=fmt, stride=(size + 63) // 64 * 64)
        bags = random_bags(s.rng, 8, 3, 16, rows)
        failed = int(s.rng.integers(1, 5))
        job = bs.Job(s, bags, 0, table=table, optimizer=opt, grad_stride=(4 * dim + 63) // 64 * 64 + 64,
                     grad_skew=0)
        grad = job.grad_addr(failed)
        earlier = {i for bag in bags[:failed] for i in bag}
        fresh = sorted(set(bags[failed]) - earlier)
        poisoned = [row_span(job, i) for i in fresh]
        if opt == bm.OPT_ADAGRAD:
            poisoned += [(job.state_addr(i), job.state_addr(i) + 3) for i in fresh]
        result = run_stopped(s, job, (grad, grad + 63), poisoned, "stop", cache=k >= 4)
        assert (result.error_bag, result.error_pos) == (failed, 0)
    s.max_cycles = 600000


def bwd_stop_random(s):
    """Random backward jobs with a read error on the first line of a random updated row."""
    quick_memory(s)
    s.check_ids()
    s.setup_ring(0, desc_size=16, cpl_size=4)
    stop_metrics(s, "stop")
    for k in range(10):
        opt, fmt = COMBOS[int(s.rng.integers(0, 4))]
        dim = int(s.rng.choice([8, 16, 33, 64, 130, 520]))
        rows = int(s.rng.integers(20, 400))
        size = dim * (2 if fmt == bm.TABLE_BF16 else 4)
        stride = (size + 63) // 64 * 64 + 64 * int(s.rng.integers(0, 2))
        table = bs.Table(s, rows=rows, dim=dim, table_format=fmt, stride=stride)
        bags = random_bags(s.rng, int(s.rng.integers(3, 10)), 1, 24, rows)
        for b in range(0, len(bags), 3):
            bags[b] = bags[b] + [bags[b][0]] * 3
        job = bs.Job(s, bags, 0, table=table, optimizer=opt,
                     pool=(m.POOL_SUM, m.POOL_WEIGHTED, m.POOL_MEAN)[k % 3])

        # Fail a row that the batch updates
        index = int(s.rng.choice(job.named_rows()))
        run_stopped(s, job, line_of(job.row_addr(index)), [row_span(job, index)], "stop",
                    cache=k % 2 == 1)
    s.max_cycles = 1500000


# Failed later line of a row of several beats

def late_beat_case(s, opt, fmt, dim, offset, stride, line, twice=False, cache=False,
                   pool=m.POOL_SUM):
    """Row 9 starts offset bytes into a page, and its read fails at line `line` of its lines.

    The failing line comes well after the row's first beats, by the beat gaps of its read when it
    sits on the row's first page, or behind the whole first read when it sits on the second."""
    rows, failed = 24, 9
    elem = 2 if fmt == bm.TABLE_BF16 else 4
    size = dim * elem
    table = bs.Table(s, rows=rows, dim=dim, table_format=fmt, stride=stride, align=PAGE,
                     skew=(offset - failed * stride) % PAGE)
    bags = [[3, 17, 5], [11, failed, 20], [7, 1]]
    if twice:
        bags[2].append(failed)
    job = bs.Job(s, bags, 0, table=table, optimizer=opt, pool=pool)
    start = job.row_addr(failed)
    assert start % PAGE == offset and size <= stride - 64

    # Failing line, and the elements of the row with a byte in it
    first = start & ~63
    fail = (first + 64 * line, first + 64 * line + 63)
    assert start < fail[0] and fail[1] < start + size - 1
    low = start + (fail[0] - start) // elem * elem
    high = start + (fail[1] - start) // elem * elem + elem - 1
    banned = (min(low, fail[0]), max(high, fail[1]))
    row = (start, start + size - 1)

    # Hold back the read that holds the failing line until the earlier updates are done, so that
    # the row's earlier lines reach the row path first
    second = (start | (PAGE - 1)) + 1
    assert second <= row[1], "the row must cross a page"
    held = second if fail[0] >= second else first
    s.slow(held, held, 1200)
    label = "late_beat"
    result = run_stopped(s, job, fail, [], label, cache, watch=False)
    assert (result.error_bag, result.error_pos) == (1, 1), "model gives another position"
    watches(s).failed_beat(label, fail, banned, row)
    s.slow(1, 0, 0)
    return result


def bwd_stop_late_beat(s):
    """Row read error on a later line of a row of several beats whose write may have started:
    no strobed byte of the failing line or of an element computed from it."""
    s.memory_timing(20, 80, ar_gap=0, r_gap=70, w_gap=0)
    s.write_timing(aw_gap=0, w_gap=0, b_min=20, b_max=80)
    s.check_ids()
    s.setup_ring(0, desc_size=16, cpl_size=4)
    s.metrics["late_beat_early_min"] = dict(label="fewest bytes of a failed row strobed before its error beat",
                                            op="report", unit="bytes")
    s.metrics["late_beat_banned"] = dict(label="strobed bytes computed from a failed beat", op="report",
                                         unit="bytes")
    sgd, adagrad = bm.OPT_SGD, bm.OPT_ADAGRAD
    fp32, bf16 = bm.TABLE_FP32, bm.TABLE_BF16

    # FP32 rows of 4 KB, 65 lines each, failing at line 40 on either page
    late_beat_case(s, sgd, fp32, 1024, 0x2C4, 4096 + 3 * 64 + 36, 40)
    late_beat_case(s, sgd, fp32, 1024, 0x9E7, 4096 + 5 * 64 + 13, 40, twice=True, cache=True)
    late_beat_case(s, adagrad, fp32, 1024, 0x1A2, 4096 + 2 * 64 + 6, 40, cache=True)
    late_beat_case(s, adagrad, fp32, 1024, 0xB3D, 4096 + 4 * 64 + 27, 40, pool=m.POOL_WEIGHTED)

    # BF16 rows of 1,200 bytes at odd addresses, failing on the second page and on the first
    late_beat_case(s, sgd, bf16, 600, 0xDB1, 1200 + 64 + 7, 14)
    late_beat_case(s, adagrad, bf16, 600, 0xBF3, 1200 + 128 + 9, 12, twice=True, cache=True)
    s.max_cycles = 600000


TESTS = [
    dict(name="train_zeroed_write_error", builds=BUILDS, seed=401, build=zeroed_write_error,
         doc="pooled-row write errors: bags emitted = f and zeroed only for a zeroed bag below f"),
    dict(name="train_write_stop", builds=BUILDS, seed=402, build=write_stop,
         doc="pooled-row write error: later rows start at most 4 cycles after the failed row's last response (32 with a cache)"),
    dict(name="bwd_stop_row", builds=BUILDS, seed=403, build=bwd_stop_row,
         doc="row read error: the failed row never written, no row or state access past STOP_CYCLES"),
    dict(name="bwd_stop_state", builds=BUILDS, seed=404, build=bwd_stop_state,
         doc="Adagrad state read error: rows and words of the failed line never written, stop within STOP_CYCLES"),
    dict(name="bwd_stop_grad", builds=BUILDS, seed=405, build=bwd_stop_grad,
         doc="gradient read error: rows first named by the failed bag never written, stop within STOP_CYCLES"),
    dict(name="bwd_stop_random", builds=BUILDS, seed=406, build=bwd_stop_random,
         doc="random backward jobs with a read error on a random updated row, stop within STOP_CYCLES"),
    dict(name="bwd_stop_late_beat", builds=BUILDS, seed=407, build=bwd_stop_late_beat,
         doc="row read error on a later line of a row of several beats: no byte computed from the failed beat is strobed"),
]
