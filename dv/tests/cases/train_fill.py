# Update queues filled to their depth and stopped there

import bwd_model as bm
import bwd_scenario as bs
import sls_model as m

DEPTH = 128
BAG = 64

# Queues that must reach 128 entries and meet a claim, a read response and a stop there. The
# row contexts hold four more in the queue's head.
FILLED = ["issue_credits", "row_items", "row_contexts", "pending", "state_reads", "sum_requests",
          "state_values", "state_writes"]

# The line requests enter with the row contexts and leave first, and the rate shadow holds only
# the rate chain, so neither can fill
SHALLOW = ["line_requests", "rate_shadow"]

# A failed state line holds the words of 16 rows, which are positions 16k to 16k + 15 of one bag
# here. Updates parked behind a busy row are dropped at a stop without reading, so the record may
# give any of those positions, and only the low four bits of the error position go unchecked.
STATE_LINE_MASK = ~(0xF << 96) & ((1 << 128) - 1)


def _case(s, count, dim, optimizer, pool, fail_state=False, slow_rows=0, slow_states=0):
    """A job of distinct rows whose row or state read halfway through answers SLVERR, so the stop
    lands while the queues behind it are full."""
    table = bs.Table(s, rows=count, dim=dim)
    table.watch(s)
    rows = list(range(count))
    bags = [rows[k:k + BAG] for k in range(0, count, BAG)]
    job = bs.Job(s, bags, 0, table=table, optimizer=optimizer, pool=pool, log2_chunk=4)
    if slow_rows:
        s.slow(table.base, table.base + count * table.stride - 1, slow_rows)
    if slow_states:
        s.slow(job.state_addr(0), job.state_addr(count - 1) + 3, slow_states)
    addr = job.state_addr(rows[count // 2]) if fail_state else table.row_addr(rows[count // 2])
    s.slverr(addr, addr)
    res = s.submit(0, [job])[0]
    assert res.status == m.ST_READ_ERROR
    s.expect_records(0, 1, mask=STATE_LINE_MASK if fail_state else None)
    s.slverr_clear()
    if slow_rows or slow_states:
        s.slow(0, 0, 0)


def bwd_queue_fill(s):
    s.check_ids()
    s.setup_ring(0, desc_size=16, cpl_size=16)
    s.write_timing(aw_gap=0, w_gap=0, b_min=50, b_max=50)

    # Reads of 1,500 cycles fill the row contexts
    s.memory_timing(1500, 1500, 0, 0, 0)
    _case(s, 1024, 16, bm.OPT_SGD, m.POOL_SUM)

    # AR accepted in about one cycle of fifty holds the row reads back, so the row items and the
    # issue credits fill while few contexts hold hazard entries
    s.memory_timing(200, 200, 98, 0, 0)
    _case(s, 512, 16, bm.OPT_SGD, m.POOL_SUM)

    # Slow state reads fill the pending updates and the issue credits
    s.memory_timing(200, 200, 0, 0, 0)
    _case(s, 512, 16, bm.OPT_ADAGRAD, m.POOL_SUM, fail_state=True, slow_states=2500)

    # A weighted-sum update of D = 1,024 takes 256 cycles in the ordered sum, far longer than a
    # state read, so every pending update has its state word in
    s.memory_timing(20, 20, 0, 0, 0)
    _case(s, 256, 1024, bm.OPT_ADAGRAD, m.POOL_WEIGHTED, fail_state=True)

    # With AR held back in Adagrad the state reads and sum requests wait
    s.memory_timing(200, 200, 99, 0, 0)
    _case(s, 384, 16, bm.OPT_ADAGRAD, m.POOL_WEIGHTED, fail_state=True)

    # AW accepted in about one cycle of fifty holds the state writes back
    s.memory_timing(200, 200, 0, 0, 0)
    s.write_timing(aw_gap=98, w_gap=0, b_min=50, b_max=50)
    _case(s, 512, 16, bm.OPT_ADAGRAD, m.POOL_SUM, fail_state=True)

    for name in FILLED:
        s.metrics[f"fill_{name}_peak"] = dict(label=f"{name} peak", op=">=", limit=DEPTH,
                                              unit="entries")
        for event in ("claim", "response", "stop"):
            s.metrics[f"fill_{name}_{event}"] = dict(label=f"{name} full at a {event}", op=">=",
                                                     limit=1, unit="cycles")
    for name in SHALLOW:
        s.metrics[f"fill_{name}_peak"] = dict(label=f"{name} peak", op="report", unit="entries")
    s.max_cycles = 1500000


TESTS = [
    dict(name="bwd_queue_fill", builds=["train"], seed=331, build=bwd_queue_fill,
         doc="issue credits, row contexts and Adagrad queues filled to 128 and met there by a "
             "claim, a read response and a stop"),
]
