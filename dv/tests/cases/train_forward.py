# Forward jobs of the training variant: pooled rows written to memory

import importlib.util
import itertools
import os

import sls_model as m
from scenario import (CTRL, CPL_TAIL, ERR_BAG, ERR_POS, ERR_STATUS, IRQ_STATUS, STATUS, busy_memory,
                      random_bags, ring_reg, run_jobs)

TRAIN = ["train", "train_reduced"]
PAGE = 4096
WAIT_LIMIT = 200000


def _output_at(s, job, page_offset, gap):
    """Pooled rows at a chosen offset in a 4 KB page, gap bytes apart."""
    size = job.dim * m.out_elem_bytes(job.out_fmt)
    job.out_stride = size + gap
    span = job.out_stride * max(len(job.bags) - 1, 0) + size
    job.out_base = s.alloc.alloc(span + PAGE + 64, PAGE, page_offset)
    return job


def formats(s):
    """Every row format, pooling mode and output format, with rows that straddle 4 KB pages."""
    busy_memory(s)
    rows = 200
    jobs = []
    combos = itertools.product(range(m.ROW_INT4 + 1), (m.POOL_SUM, m.POOL_WEIGHTED, m.POOL_MEAN, m.POOL_MAX))
    for k, (row_fmt, pool) in enumerate(combos):
        out_fmt = k % 3
        dim = 1023 if k % 2 else 1
        pad = 7 if k % 4 == 3 else None
        bags = random_bags(s.rng, 4 if dim > 1 else 8, 0, 12, rows, pad=pad, pad_frac=0.2) + [[]]
        job = s.job(bags=bags, dim=dim, rows=rows, row_fmt=row_fmt, pool=pool, out_fmt=out_fmt,
                    pad_index=pad, log2_chunk=4, stride=m.row_bytes(row_fmt, dim) + 3)
        if dim == 1:
            # Rows 4,097 bytes apart walk one byte a bag across the end of a page
            _output_at(s, job, PAGE - 3, PAGE + 1 - m.out_elem_bytes(out_fmt))
        else:
            _output_at(s, job, 1 + 2 * int(s.rng.integers(0, 2000)), int(s.rng.integers(0, 40)) * 2 + 1)
        jobs.append(job)
    run_jobs(s, jobs)
    s.max_cycles = 600000


def backpressure(s):
    """Slow write responses and ready gaps, so the write port runs out of outstanding bursts."""
    s.memory_timing(100, 600, ar_gap=10, r_gap=5, w_gap=10)
    s.write_timing(aw_gap=60, w_gap=60, b_min=1500, b_max=3000)
    s.metrics["write_peak"] = dict(label="write bursts outstanding at most", op="report", unit="bursts")
    rows = 500
    jobs = []
    for dim, out_fmt in ((16, m.OUT_FP32), (300, m.OUT_BF16), (1023, m.OUT_FP32)):
        job = s.job(bags=random_bags(s.rng, 120 if dim < 64 else 40, 0, 6, rows), dim=dim, rows=rows,
                    out_fmt=out_fmt, log2_chunk=4)
        jobs.append(_output_at(s, job, int(s.rng.integers(0, 64)) * 4 + 1, 5))
    run_jobs(s, jobs)
    s.max_cycles = 2000000


def write_error(s):
    """A failed pooled-row write stops the job at that bag, and the next job on the ring is exact."""
    busy_memory(s)
    s.check_ids()
    rows = 300
    s.setup_ring(0, desc_size=8, cpl_size=8)

    # SLVERR on one line of bag 9's row
    first = _output_at(s, s.job(bags=random_bags(s.rng, 24, 1, 10, rows), dim=100, rows=rows,
                                log2_chunk=4), 0x35, 3)
    line = (m.pooled_row_addr(first, 9) + 64) & ~63
    s.write_error(line, line + 63, resp=2)
    nxt = _output_at(s, s.job(bags=random_bags(s.rng, 10, 0, 20, rows), dim=40, rows=rows), 0x11, 9)
    results = s.submit(0, [first, nxt])
    assert results[0].status == m.ST_WRITE_ERROR and results[0].error_bag == 9, "model did not cut"
    s.expect_records(0, 2)
    s.read(ring_reg(0, ERR_STATUS), m.ST_WRITE_ERROR)
    s.read(ring_reg(0, ERR_BAG), 9)
    s.read(ring_reg(0, ERR_POS), 0)
    s.read(ring_reg(0, IRQ_STATUS), 0x2, 0x2)
    s.read(ring_reg(0, STATUS), 0x0, 0x1)
    s.write(ring_reg(0, IRQ_STATUS), 0x7)

    # DECERR on the first row of a job, then both ranges cleared
    third = _output_at(s, s.job(bags=random_bags(s.rng, 12, 1, 10, rows), dim=17, rows=rows,
                                out_fmt=m.OUT_FP16), 0x7, 1)
    s.write_error(third.out_base, third.out_base, resp=3)
    s.submit(0, [third])
    s.expect_records(0, 1)
    s.read(ring_reg(0, ERR_BAG), 0)
    s.write(ring_reg(0, IRQ_STATUS), 0x7)

    # SLVERR on the second page of a row that straddles 4 KB, while ring 1 runs a clean job
    s.setup_ring(1, desc_size=4, cpl_size=4)
    wide = _output_at(s, s.job(bags=random_bags(s.rng, 8, 1, 6, rows), dim=1023, rows=rows), 0x9, 200)
    start = m.pooled_row_addr(wide, 3)
    page = (start | (PAGE - 1)) + 1
    s.write_error(page + 128, page + 128, resp=2)
    s.submit(1, [s.job(bags=random_bags(s.rng, 60, 0, 20, rows), dim=96, rows=rows)])
    slot = s.rings[0].tail
    results = s.submit(0, [wide])
    assert start + 4092 > page + 192 and results[0].error_bag == 3, "error not on the second page"
    s.expect_records(0, 1)
    s.expect_records(1, 1)
    s.read(ring_reg(0, ERR_STATUS), (slot << 16) | m.ST_WRITE_ERROR)
    s.read(ring_reg(0, ERR_BAG), 3)
    s.read(ring_reg(1, IRQ_STATUS), 0x0, 0x2)
    s.slverr_clear()
    s.submit(0, [_output_at(s, s.job(bags=random_bags(s.rng, 16, 0, 20, rows), dim=64, rows=rows),
                            0x40, 0)])
    s.expect_records(0, 1)
    s.check_stream_done()


def high_output(s):
    """Pooled rows near the top of the 64-bit address space, so every AWADDR bit counts."""
    busy_memory(s)
    rows = 200
    jobs = []
    for k, (dim, out_fmt) in enumerate(((8, m.OUT_FP32), (700, m.OUT_FP16), (1023, m.OUT_FP32))):
        job = s.job(bags=random_bags(s.rng, 10, 0, 15, rows), dim=dim, rows=rows, out_fmt=out_fmt)
        size = dim * m.out_elem_bytes(out_fmt)
        job.out_stride = size + 2 * k + 1
        job.out_base = (0xFFFF_FFF0_0000_0000 | (0x5A5A_5 << 12 * k)) + 0x3 + PAGE * k
        jobs.append(job)
    run_jobs(s, jobs)


def reset_mid_write(s):
    """Reset between a burst's AW and its last W beat, then an APB read in the first cycle after."""
    s.memory_timing(100, 300, ar_gap=10, r_gap=5, w_gap=10)
    s.write_timing(aw_gap=10, w_gap=85, b_min=100, b_max=600)
    rows = 300
    s.setup_ring(0, desc_size=4, cpl_size=4)
    s.setup_ring(1, desc_size=4, cpl_size=4)
    s.submit(0, [_output_at(s, s.job(bags=random_bags(s.rng, 30, 1, 8, rows), dim=1023, rows=rows),
                            0x21, 7)])
    s.submit(1, [s.job(bags=random_bags(s.rng, 200, 1, 30, rows), dim=32, rows=rows)])
    s.cmd("WAITEV", 2, WAIT_LIMIT)
    s.reset(4)
    s.read(0x000, 0x4355534C)
    for ring in (0, 1):
        s.read(ring_reg(ring, CTRL), 0)
        s.read(ring_reg(ring, STATUS), 0)
        s.read(ring_reg(ring, CPL_TAIL), 0)
    s.read(0x010, 0)

    # A new job after the reset is exact, and nothing else changed
    s.write_timing(aw_gap=20, w_gap=20)
    s.setup_ring(0, desc_size=4, cpl_size=4)
    s.submit(0, [_output_at(s, s.job(bags=random_bags(s.rng, 20, 0, 20, rows), dim=200, rows=rows,
                                     out_fmt=m.OUT_BF16), 0x3F, 11)])
    s.expect_records(0, 1)
    s.check_stream_done()


def abort_points(s):
    """Aborts at a dozen points of a long job, each record checked against the bags delivered."""
    busy_memory(s)
    rows = 1000
    s.setup_ring(0, desc_size=16, cpl_size=4)
    for k in range(12):
        job = s.job(bags=random_bags(s.rng, 400, 1, 30, rows), dim=16, rows=rows, log2_chunk=4)
        s.submit_abortable(0, [job])
        s.delay(300 + 370 * k)
        s.write(ring_reg(0, CTRL), 0x2)
        s.expect_aborted(0, 1, require=False)
        s.free_records(0)
        s.write(ring_reg(0, IRQ_STATUS), 0x7)
        s.write(ring_reg(0, CTRL), 0x1)
    if s.training:
        s.check_image()
    s.check_stream_done()
    s.max_cycles = 600000


def compare_builds(s):
    """One job set whose written image must be identical on every build."""
    busy_memory(s)
    rows = 1000
    jobs = []
    for dim, pool, out_fmt in ((64, m.POOL_SUM, m.OUT_FP32), (129, m.POOL_MEAN, m.OUT_BF16),
                               (1000, m.POOL_MAX, m.OUT_FP16), (33, m.POOL_WEIGHTED, m.OUT_FP32)):
        job = s.job(bags=random_bags(s.rng, 40 if dim < 200 else 10, 0, 70, rows), dim=dim, rows=rows,
                    pool=pool, out_fmt=out_fmt, log2_chunk=4, row_fmt=int(s.rng.integers(0, 5)))
        jobs.append(_output_at(s, job, int(s.rng.integers(0, PAGE)), int(s.rng.integers(0, 100))))
    run_jobs(s, jobs)
    s.max_cycles = 1000000


def idle_latency(s):
    """Idle engine, one-row bag of D = 64: last row beat to the first AW of its pooled row."""
    s.memory_timing(100, 100, 0, 0, 0)
    s.write_timing(0, 0, 100, 100)
    s.setup_ring(0, desc_size=2, cpl_size=2)
    s.delay(200)
    s.metrics["idle_latency"] = dict(label="last row beat to first AW", op="report")
    s.cmd("LATARM")
    s.submit(0, [s.job(bags=[[3]], dim=64, rows=16)])
    s.expect_records(0, 1)
    s.check_stream_done()


def _inference_case(module, function):
    """A test program of the inference suite, run on the training variant against the image."""
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), f"{module}.py")
    spec = importlib.util.spec_from_file_location(f"train_reuse_{module}", path)
    loaded = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(loaded)
    return getattr(loaded, function)


TESTS = [
    dict(name="train_formats", builds=TRAIN, seed=101, build=formats,
         doc="every row format, pooling mode and output format, D = 1 and 1,023, rows across 4 KB"),
    dict(name="train_write_backpressure", builds=TRAIN, seed=102, build=backpressure,
         doc="write responses after 1,500 to 3,000 cycles with AWREADY and WREADY gaps"),
    dict(name="train_write_error", builds=TRAIN, seed=103, build=write_error,
         doc="SLVERR and DECERR on pooled-row writes: status 0x07 at the failed bag, next job exact"),
    dict(name="train_high_output", builds=TRAIN, seed=107, build=high_output,
         doc="pooled rows at 64-bit addresses near the top, odd base and stride"),
    dict(name="train_reset_mid_write", builds=TRAIN, seed=104, build=reset_mid_write,
         doc="reset between AW and the last W beat, APB read in the first cycle after"),
    dict(name="train_abort_points", builds=TRAIN, seed=108, build=abort_points,
         doc="aborts at a dozen points of a long job: record fields agree and rows match the bag count"),
    dict(name="abort_points", builds=["default", "reduced"], seed=108, build=abort_points,
         doc="aborts at a dozen points of a long job: record fields agree and the stream matches"),
    dict(name="train_compare_builds", builds=["train_smallest", "train_largest"], seed=105,
         build=compare_builds, compare_builds=True,
         doc="the same jobs write identical images on the smallest and largest builds"),
    dict(name="train_idle_latency", builds=["train"], seed=106, build=idle_latency,
         doc="idle engine, one-row bag of D = 64: last row beat to the first AW (reported)"),
    dict(name="train_oob_zero", builds=TRAIN, seed=111, build=_inference_case("control", "oob_zero"),
         doc="out-of-range rows zeroed: rows written with the zeroed record bit"),
    dict(name="train_oob_abort", builds=TRAIN, seed=112, build=_inference_case("control", "oob_abort"),
         doc="out-of-range abort: rows before the bag written, none after"),
    dict(name="train_slverr_row", builds=TRAIN, seed=113, build=_inference_case("control", "slverr_row"),
         doc="row read error: rows before the bag written, none after, next job exact"),
    dict(name="train_two_rings", builds=TRAIN, seed=114, build=_inference_case("datapath", "two_rings"),
         doc="jobs of two rings interleaved, every pooled row and record in the image"),
    dict(name="train_random_sum", builds=TRAIN, seed=115, build=_inference_case("datapath", "random_sum"),
         doc="random dimensions, strides, chunk sizes and index widths"),
    dict(name="train_sw_abort", builds=["train"], seed=116, build=_inference_case("errors", "sw_abort"),
         doc="software abort of a long job while another ring runs: records and untouched memory"),
]
