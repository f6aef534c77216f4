# Backward update rate against Little's law

import math

import bwd_model as bm
import bwd_scenario as bs
import sls_model as m
from scenario import BUILDS

LATENCY = 400
HAZARD_ENTRIES = 256
WRITE_IDS = 256
WRITE_COMMANDS = 128
BAG = 64
SHARE = 0.8


def hazard_entry(row):
    """The row's hazard entry: its index modulo x^8 + x^4 + x^3 + x^2 + 1 over GF(2)."""
    for bit in range(row.bit_length() - 1, 7, -1):
        if (row >> bit) & 1:
            row ^= 0x11D << (bit - 8)
    return row


def distinct_rows(count):
    """Distinct rows whose hazard entries run through 0 to 255 in turn, so no two updates in a
    window of 256 share an entry. The entry is linear, so the low byte sets it."""
    rows = []
    for n in range(count):
        high = n // 256
        rows.append(high * 256 + ((n % 256) ^ hazard_entry(high * 256)))
    return rows


def bound(build, optimizer, table_format, dim):
    """Upper bounds on updates per 10^6 cycles, each from a port or a table of the specification."""
    adagrad = optimizer == bm.OPT_ADAGRAD
    row_bytes = (2 if table_format == bm.TABLE_BF16 else 4) * dim
    row_beats = math.ceil(row_bytes / m.LINE)
    grad_beats = math.ceil(4 * dim / m.LINE) + 1
    read_beats = row_beats + adagrad + grad_beats / BAG
    write_beats = row_beats + adagrad
    reads = 1 + adagrad + 1 / BAG
    writes = 1 + adagrad

    # Row port 0 and the write port move one beat a cycle, and each access stays in flight for at
    # least the memory latency. A hazard entry is held from the claim to the last write response,
    # which is the row read and the write under SGD, and the state read before them under Adagrad.
    round_trips = 2 + adagrad
    limits = {
        "row port beats": 1 / read_beats,
        "write port beats": 1 / write_beats,
        "reads in flight": BUILDS[build]["reads"] / (LATENCY * reads),
        "write IDs": WRITE_IDS / (LATENCY * writes),
        "hazard entries": HAZARD_ENTRIES / (round_trips * LATENCY),
        "write commands": WRITE_COMMANDS / (LATENCY * writes),
    }
    name = min(limits, key=limits.get)
    return name, int(limits[name] * 1e6)


def rate_case(optimizer, table_format, dim, pool):
    opt = "sgd" if optimizer == bm.OPT_SGD else "adagrad"
    fmt = "fp32" if table_format == bm.TABLE_FP32 else "bf16"
    kind = "sum" if pool == m.POOL_SUM else "wsum"
    return f"rate_{opt}_{fmt}_{dim}_{kind}", optimizer, table_format, dim, pool


def rate_test(cases):
    def build(s):
        s.memory_timing(LATENCY, LATENCY, 0, 0, 0)
        s.write_timing(aw_gap=0, w_gap=0, b_min=LATENCY, b_max=LATENCY)
        s.tready(100)
        s.check_ids()
        s.setup_ring(0, desc_size=len(cases) + 1, cpl_size=len(cases) + 1)
        limit = 0
        for n, (name, optimizer, table_format, dim, pool) in enumerate(cases):
            # Enough updates for the middle 80% to cover steady state
            count = 768 if dim <= 64 else 128
            rows = distinct_rows(count)
            table = bs.Table(s, rows=max(rows) + 1, dim=dim, table_format=table_format, align=4096)
            table.watch(s)
            bags = [rows[k:k + BAG] for k in range(0, count, BAG)]
            job = bs.Job(s, bags, 0, table=table, optimizer=optimizer, pool=pool, log2_chunk=4)
            binding, most = bound(s.build, optimizer, table_format, dim)
            s.metrics[name] = dict(label=f"{name} bound {most} by {binding}",
                                   op=">=", limit=int(SHARE * most), unit="updates per 10^6 cycles")
            s.cmd("RATE", name, table.base, table.base + table.rows * table.stride - 1)

            # Run the jobs one at a time, so each table's writes measure its job alone. The wait
            # only catches a hang, so it allows every update a full round trip of its own.
            row_beats = math.ceil(table.size / m.LINE)
            wait = count * (3 * LATENCY + 2 * row_beats + 200) + 20 * LATENCY
            limit += wait
            s.submit(0, [job])
            s.expect_records(0, 1, limit=wait, image=n == len(cases) - 1)
        s.max_cycles = limit + 50000
    return build


SGD = [rate_case(bm.OPT_SGD, fmt, dim, pool) for fmt in (bm.TABLE_FP32, bm.TABLE_BF16)
       for dim in (64, 1024) for pool in (m.POOL_SUM, m.POOL_WEIGHTED)]
ADAGRAD = [rate_case(bm.OPT_ADAGRAD, fmt, dim, pool) for fmt in (bm.TABLE_FP32, bm.TABLE_BF16)
           for dim in (64, 1024) for pool in (m.POOL_SUM, m.POOL_WEIGHTED)]

TESTS = [
    dict(name="bwd_rate_sgd", builds=["train"], seed=321, build=rate_test(SGD),
         doc="SGD updates per 10^6 cycles on distinct rows with 400-cycle memory against 80% of "
             "the Little's law bound"),
    dict(name="bwd_rate_adagrad", builds=["train"], seed=322, build=rate_test(ADAGRAD),
         doc="Adagrad updates per 10^6 cycles on distinct rows with 400-cycle memory against 80% "
             "of the Little's law bound"),
]
