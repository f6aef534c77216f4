# Performance targets

import sls_model as m
from scenario import random_bags


def long_bag(s):
    s.memory_timing(400, 400, 0, 0, 0)
    s.tready(100)
    rows = 8192
    bags = random_bags(s.rng, 2048, 1, 40, rows)
    bags.insert(1024, [int(i) for i in s.rng.integers(0, rows, 65536)])
    s.setup_ring(0, desc_size=2, cpl_size=2)
    job = s.job(bags=bags, dim=64, rows=rows, log2_chunk=8)
    beats = m.row_beats(job)
    limit = int(1.2 * beats / 4 + 2000)
    s.metrics["long_bag_cycles"] = dict(label=f"job of {beats} row beats", op="<=", limit=limit)
    s.cmd("MARK")
    s.submit(0, [job])
    s.expect_records(0, 1)
    s.cmd("ELAPSED", "long_bag_cycles")
    s.check_stream_done()
    s.max_cycles = 4 * limit + 20000


def idle_latency(s):
    s.memory_timing(100, 100, 0, 0, 0)
    s.tready(100)
    s.setup_ring(0, desc_size=2, cpl_size=2)
    s.delay(200)
    s.metrics["idle_latency"] = dict(label="last row beat to first output beat", op="<=", limit=40)
    s.cmd("LATARM")
    s.submit(0, [s.job(bags=[[3]], dim=64, rows=16)])
    s.expect_records(0, 1)
    s.check_stream_done()


def target1_job(s, row_fmt):
    """The target 1 workload on ring 0: fixed 400-cycle memory, bags of 1 to 160, D = 64, C = 16."""
    s.memory_timing(400, 400, 0, 0, 0)
    s.tready(100)
    rows = 16384
    s.setup_ring(0, desc_size=2, cpl_size=2)
    return s.job(bags=random_bags(s.rng, 400, 1, 160, rows), dim=64, rows=rows, row_fmt=row_fmt,
                 log2_chunk=4)


def beat_slots(s):
    job = target1_job(s, m.ROW_FP16)
    s.metrics["beat_slot_pct"] = dict(label="read-port beat slots carrying data", op=">=", limit=90,
                                      unit="%")
    s.submit(0, [job])
    s.expect_records(0, 1)
    s.check_stream_done()
    s.max_cycles = 400000


TESTS = [
    dict(name="target_long_bag", builds=["default"], seed=21, build=long_bag,
         doc="2,048 bags of 1 to 40 indices and one of 65,536 at C = 256 against 1.2 x beats / 4 + 2,000"),
    dict(name="target_idle_latency", builds=["default"], seed=22, build=idle_latency,
         doc="idle engine, one-row bag of D = 64: last row beat to first output beat against 40"),
    dict(name="target_beat_slots", builds=["default"], seed=23, build=beat_slots,
         doc="FP16 rows of D = 64, bags of 1 to 160, 400-cycle memory: beat slots in use against 90%"),
]
