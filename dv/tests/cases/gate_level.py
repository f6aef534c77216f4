# Gate-level top-level tests

import os
import sys

import bwd_model as bm
import bwd_scenario as bs
import sls_model as m
from scenario import busy_memory, counter_reg, random_bags, run_jobs

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from cache import SharedTable, run_measured, start_cache  # noqa: E402

# Row format, output format, pooling mode and dimension of each forward job
FORWARD_PLAN = [
    (m.ROW_FP32, m.OUT_FP32, m.POOL_SUM, 9),
    (m.ROW_FP16, m.OUT_BF16, m.POOL_WEIGHTED, 17),
    (m.ROW_BF16, m.OUT_FP16, m.POOL_MEAN, 8),
    (m.ROW_INT8, m.OUT_FP32, m.POOL_MAX, 21),
    (m.ROW_INT4, m.OUT_BF16, m.POOL_SUM, 12),
]


def forward_formats(s):
    busy_memory(s)
    rows = 64
    jobs = []
    for k, (row_fmt, out_fmt, pool, dim) in enumerate(FORWARD_PLAN):
        bags = random_bags(s.rng, 3, 0, 6, rows)

        # Give the first job a bag of 20 indices, which spans two chunks of 16
        if k == 0:
            bags.append([int(x) for x in s.rng.integers(0, rows, 20)])
        jobs.append(s.job(bags=bags, dim=dim, rows=rows, row_fmt=row_fmt, out_fmt=out_fmt,
                          pool=pool, log2_chunk=4, stride=m.row_bytes(row_fmt, dim) + 1))
    run_jobs(s, jobs)
    s.max_cycles = 100000


def forward_and_adagrad(s):
    busy_memory(s)
    rows = 32
    table = bs.Table(s, rows=rows, dim=12)
    forward = bs.forward_on(s, table, bags=random_bags(s.rng, 3, 1, 5, rows), pool=m.POOL_SUM)

    # Name row 3 twice in one bag, so the second update waits for the first
    backward = bs.Job(s, [[3, 5, 3], [7], [5, 9]], 0, table=table, optimizer=bm.OPT_ADAGRAD)
    s.check_ids()
    s.setup_ring(0, desc_size=3, cpl_size=3)
    s.submit(0, [forward, backward])
    s.expect_records(0, 2)
    s.max_cycles = 100000


def cache_hits(s):
    """One-line rows inside a pin window: the first job fills every line and the second reads
    256 rows that all hit on the one port of the reduced build."""
    s.memory_timing(20, 80, 5, 5, 0)
    s.tready(80)
    s.check_ids()
    s.setup_ring(0, desc_size=4, cpl_size=4)
    table = SharedTable(s, rows=48, dim=32, row_fmt=m.ROW_FP16)
    start_cache(s)
    s.pin_window(0, table.base, table.rows)
    run_measured(s, "fill", [table.job(s, [[i] for i in range(table.rows)])])
    picks = [int(i) for i in s.rng.integers(0, table.rows, 256)]
    job = table.job(s, [picks[k:k + 16] for k in range(0, len(picks), 16)], log2_chunk=4)
    beats = run_measured(s, "hits", [job])
    s.cmd("CHITS", "hits", beats, beats)
    s.read(counter_reg(0, 0x8), 0)
    s.check_stream_done()
    s.max_cycles = 100000


TESTS = [
    dict(name="gls_forward", builds=["reduced"], seed=401, build=forward_formats, gate_level=True,
         doc="forward jobs in every row format and the three output formats"),
    dict(name="gls_train", builds=["train_reduced"], seed=402, build=forward_and_adagrad,
         gate_level=True, doc="one forward job and one Adagrad backward job on one table"),
    dict(name="gls_cache", builds=["reduced"], seed=403, build=cache_hits, gate_level=True,
         doc="cache enabled with a pin window, 256 rows that hit"),
]
