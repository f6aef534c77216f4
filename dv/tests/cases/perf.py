# Throughput of the stated targets at other chunk sizes, index widths and reducer loads

import sls_model as m
from scenario import BUILDS, random_bags

SLOT_LABEL = "read-port beat slots carrying data"


def _target1_job(s, **kw):
    rows = 16384
    return s.job(bags=random_bags(s.rng, 400, 1, 160, rows), dim=64, rows=rows, row_fmt=m.ROW_FP16,
                 **kw)


def _run_measured(s, job, metric, limit, op=">=", max_cycles=400000, label=SLOT_LABEL):
    s.memory_timing(400, 400, 0, 0, 0)
    s.tready(100)
    s.setup_ring(0, desc_size=2, cpl_size=2)
    s.metrics[metric] = dict(label=label, op=op, limit=limit, unit="%")
    s.submit(0, [job])
    s.expect_records(0, 1)
    s.check_stream_done()
    s.max_cycles = max_cycles


def _target1_at(log2_chunk):
    def build(s):
        _run_measured(s, _target1_job(s, log2_chunk=log2_chunk), "beat_slot_pct", 90)
    return build


target1_c256 = _target1_at(8)


def _index_port_job(s, log2_chunk):
    """64-bit indices and FP32 weights take 0.75 index-port beats per row, so the index port
    bounds the row ports to two thirds of their beat slots and must itself stream."""
    job = _target1_job(s, log2_chunk=log2_chunk, index64=True, pool=m.POOL_WEIGHTED)
    _run_measured(s, job, "index_slot_pct", 90, label="index-port beat slots carrying data")


def target1_index64(s):
    _index_port_job(s, 4)


def target1_index64_c256(s):
    _index_port_job(s, 8)


def target2_c16(s):
    s.memory_timing(400, 400, 0, 0, 0)
    s.tready(100)
    rows = 8192
    bags = random_bags(s.rng, 2048, 1, 40, rows)
    bags.insert(1024, [int(i) for i in s.rng.integers(0, rows, 65536)])
    s.setup_ring(0, desc_size=2, cpl_size=2)
    job = s.job(bags=bags, dim=64, rows=rows, log2_chunk=4)
    beats = m.row_beats(job)
    limit = int(1.2 * beats / 4 + 2000)
    s.metrics["long_bag_cycles"] = dict(label=f"job of {beats} row beats at C = 16", op="<=", limit=limit)
    s.cmd("MARK")
    s.submit(0, [job])
    s.expect_records(0, 1)
    s.cmd("ELAPSED", "long_bag_cycles")
    s.check_stream_done()
    s.max_cycles = 4 * limit + 20000


def round_robin_ports(s):
    """Each port's second reducer holds two chunks and its first reducer one chunk of the same work.

    Single-chunk bags of C rows go to the first reducer of every port, then bags of C / 2 rows go
    twice to each idle second reducer, which holds the least work each time. A row is sized at
    half of its port's beat rate for one reducer and spans more accumulator lines than the adder
    latency, so one chunk keeps its reducer busy."""
    cfg = BUILDS[s.build]
    rows = 16384
    if cfg["lanes"] == 16:
        fmt, dim = m.ROW_FP16, 256
    else:
        fmt, dim = m.ROW_FP32, 64
    chunk = 1024
    bags = []
    for _ in range(cfg["reducers"] // 2):
        bags.append([int(i) for i in s.rng.integers(0, rows, chunk)])
    for _ in range(cfg["reducers"]):
        bags.append([int(i) for i in s.rng.integers(0, rows, chunk // 2)])
    job = s.job(bags=bags, dim=dim, rows=rows, row_fmt=fmt, log2_chunk=10)
    _run_measured(s, job, "beat_slot_pct", 90)


def three_reducer_ports(s):
    """Reducer 0 of three reads through ports 0 and 3, and each other reducer through its own port.

    Rows of one beat at 800-cycle memory let a port carry at most its reads in flight over the
    latency, about 0.32 rows a cycle, while a reducer takes a row a cycle. Reducer 0 therefore
    runs at twice the rate of the others only if both of its ports carry reads. Chunks of 256
    rows keep a reducer's slots busy over the latency, since a slot fed by two ports is freed
    only at drain."""
    cfg = BUILDS[s.build]
    ports, reducers, lanes = cfg["ports"], cfg["reducers"], cfg["lanes"]
    latency = 800
    dim = lanes
    rows = 16384
    bags = random_bags(s.rng, 64, 256, 1536, rows)
    job = s.job(bags=bags, dim=dim, rows=rows, row_fmt=m.ROW_FP32, log2_chunk=8)
    reads = sum(len(b) for b in bags)

    # Each reducer runs at the lower of a row a cycle and its ports' reads over the latency
    port_rate = cfg["reads"] / latency
    feeds = [len([p for p in range(ports) if p % reducers == r]) for r in range(reducers)]
    rate = sum(min(1.0, f * port_rate) for f in feeds)
    bound = 100 * rate / ports
    s.memory_timing(latency, latency, 0, 0, 0)
    s.tready(100)
    s.setup_ring(0, desc_size=2, cpl_size=2)
    s.metrics["beat_slot_pct"] = dict(label=f"{SLOT_LABEL}, bound {bound:.1f}%", op=">=",
                                      limit=int(0.8 * bound), unit="%")
    for p in range(ports):
        s.metrics[f"port{p}_reads"] = dict(label=f"port {p} reads of {reads}", op=">=",
                                           limit=reads // (2 * ports), unit="reads")
        s.metrics[f"port{p}_beats"] = dict(label=f"port {p} beats", op="report", unit="beats")
    s.submit(0, [job])
    s.expect_records(0, 1)
    s.check_stream_done()
    s.max_cycles = 4 * reads // ports + 50000


TESTS = [
    dict(name="target1_c256", builds=["default"], seed=51, build=target1_c256,
         doc="target 1 workload at C = 256 against 90% of beat slots"),
    dict(name="target1_c64", builds=["default"], seed=56, build=_target1_at(6),
         doc="target 1 workload at C = 64 against 90% of beat slots"),
    dict(name="target1_c1024", builds=["default"], seed=57, build=_target1_at(10),
         doc="target 1 workload at C = 1,024 against 90% of beat slots"),
    dict(name="target1_c4096", builds=["default"], seed=58, build=_target1_at(12),
         doc="target 1 workload at C = 4,096 against 90% of beat slots"),
    dict(name="target1_index64", builds=["default"], seed=52, build=target1_index64,
         doc="target 1 workload with 64-bit indices and FP32 weights: index-port beat slots against 90%"),
    dict(name="target1_index64_c256", builds=["default"], seed=55, build=target1_index64_c256,
         doc="as target1_index64 at C = 256"),
    dict(name="target2_c16", builds=["default"], seed=53, build=target2_c16,
         doc="target 2 workload at C = 16 against 1.2 x beats / 4 + 2,000"),
    dict(name="round_robin_ports", builds=["default", "reduced"], seed=54, build=round_robin_ports,
         doc="two of each port's three chunks on one reducer: beat slots and per-port beats"),
    dict(name="three_reducer_ports", builds=["three_reducers"], seed=59, build=three_reducer_ports,
         doc="one-beat rows at 800-cycle memory: every port carries at least half its share of "
             "reads, and beat slots reach 80% of the bound of each reducer's ports"),
]
