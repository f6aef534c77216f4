# Backward jobs: update order per row, hazard entries, errors, reset and forward jobs between them

import os

import bwd_model as bm
import bwd_scenario as bs
import sls_model as m
from scenario import (CTRL, ERR_STATUS, IRQ_STATUS, POLL_LIMIT, REG_ID, STATUS, busy_memory, random_bags,
                      ring_reg)

TRAIN = ["train", "train_reduced"]

# Backward-only runs that leave the cache off take the same cycles on both training builds, because
# the specification fixes the update unit's sizes and backward reads use port 0 alone, so they run
# on the reduced build, at a quarter of the processor time
BACKWARD_ONLY = ["train_reduced"]

COMBOS = [(opt, fmt) for opt in (bm.OPT_SGD, bm.OPT_ADAGRAD) for fmt in (bm.TABLE_FP32, bm.TABLE_BF16)]


def run_backward(s, jobs, ring=0, ids=True, limit=POLL_LIMIT):
    """One ring, every job queued at once, records and the image checked after the last."""
    if ids:
        s.check_ids()
    s.setup_ring(ring, desc_size=len(jobs) + 1, cpl_size=len(jobs) + 1)
    results = s.submit(ring, jobs)
    s.expect_records(ring, len(jobs), limit=limit)
    return results


def same_row_bags(rng, row, count, lo, hi):
    return [[row] * int(rng.integers(lo, hi + 1)) for _ in range(count)]


# Update order on one row

def bwd_same_row(s):
    # Keep memory out of order but short, because every update of the row waits a full round
    # trip and the order, not the latency, is the point
    busy_memory(s)
    s.memory_timing(20, 150, ar_gap=20, r_gap=10, w_gap=20)
    s.write_timing(aw_gap=40, w_gap=40, b_min=20, b_max=150)
    jobs = []
    limit = 0
    for opt, fmt in COMBOS:
        table = bs.Table(s, rows=64, dim=40, table_format=fmt, skew=int(s.rng.integers(0, 64)))
        for count, most, pool, chunk in ((6, 30, m.POOL_SUM, 4), (2, 20, m.POOL_MEAN, 5)):
            bags = same_row_bags(s.rng, 17, count, 1, most)
            jobs.append(bs.Job(s, bags, 0, table=table, optimizer=opt, pool=pool, log2_chunk=chunk))

            # Budget the wait by update, because every update of the row waits for the write
            # response of the one before. An SGD update takes at most one 150-cycle read and one
            # 150-cycle write response, Adagrad adds the state read, and 200 cycles cover the gaps.
            updates = sum(len(bag) for bag in bags)
            limit += updates * (650 if opt == bm.OPT_ADAGRAD else 500)
    run_backward(s, jobs, limit=limit)
    s.max_cycles = limit + 100000


def bwd_same_row_late_response(s):
    # Write data reaches the memory at once and its response comes 300 to 600 cycles later, so
    # a read that overtook a response would find the row before the write lands
    s.memory_timing(100, 300, 0, 0, 0)
    s.write_timing(aw_gap=0, w_gap=0, b_min=300, b_max=600)
    jobs = []
    limit = 0
    for opt, fmt in COMBOS:
        table = bs.Table(s, rows=32, dim=24, table_format=fmt)
        bags = same_row_bags(s.rng, 5, 3, 1, 8)
        jobs.append(bs.Job(s, bags, 0, table=table, optimizer=opt, pool=m.POOL_SUM))
        updates = sum(len(bag) for bag in bags)
        limit += updates * (1400 if opt == bm.OPT_ADAGRAD else 1100)
    run_backward(s, jobs, limit=limit)
    s.max_cycles = limit + 100000


def bwd_hash_collide(s):
    # Keep memory out of order but short, because rows that share an entry wait a round trip each
    busy_memory(s)
    s.memory_timing(20, 150, ar_gap=20, r_gap=10, w_gap=20)
    s.write_timing(aw_gap=40, w_gap=40, b_min=20, b_max=150)

    # Rows 0x001, 0x11C, 0x23B and 0x1004D all map to hazard entry 1, since each differs from row 1
    # by a multiple of the entry polynomial 0x11D over GF(2)
    collide = [0x001, 0x11C, 0x23B, 0x1004D]
    others = [5, 6, 7, 0x302]
    jobs = []
    for opt, fmt in COMBOS:
        table = bs.Table(s, rows=0x10100, dim=24, table_format=fmt)
        bags = []
        for _ in range(8):
            picks = s.rng.choice(collide + others, int(s.rng.integers(4, 16)),
                                 p=[0.2] * 4 + [0.05] * 4)
            bags.append([int(x) for x in picks])
        jobs.append(bs.Job(s, bags, 0, table=table, optimizer=opt, pool=m.POOL_WEIGHTED))
    run_backward(s, jobs)
    s.max_cycles = 1500000


def bwd_parked_full(s):
    # Slow write responses keep row 9's entry busy while 100 of its updates queue behind it,
    # which is more than the 64 places of the parked store
    s.memory_timing(100, 300, 0, 0, 0)
    s.write_timing(aw_gap=0, w_gap=0, b_min=300, b_max=600)
    table = bs.Table(s, rows=4096, dim=16)
    table.watch(s)
    hot = [9] * 100
    tail = [int(x) for x in s.rng.choice(range(10, 4096), 300, replace=False)]
    mixed = []
    for k in range(50):
        mixed += [9, tail[k]]
    bags = [hot[:50], hot[50:], tail[100:], mixed]
    sgd = bs.Job(s, bags, 0, table=table, optimizer=bm.OPT_SGD)
    ada = bs.Job(s, [[9] * 80, tail[:150]], 0, table=table, optimizer=bm.OPT_ADAGRAD)
    run_backward(s, [sgd, ada])
    s.max_cycles = 2500000


# Random batches in every pooling mode

def bwd_random(s):
    busy_memory(s)
    jobs = []
    for k in range(8):
        opt, fmt = COMBOS[k % 4]
        dim = int(s.rng.choice([1, 7, 16, 33, 64, 130]))
        rows = int(s.rng.integers(20, 300))
        pool = [m.POOL_SUM, m.POOL_WEIGHTED, m.POOL_MEAN][k % 3]
        pad = int(s.rng.integers(0, rows))
        stride = None if k % 2 else (2 if fmt else 4) * dim + int(s.rng.integers(1, 40))
        table = bs.Table(s, rows=rows, dim=dim, table_format=fmt, stride=stride,
                         skew=int(s.rng.integers(0, 64)), state_skew=int(s.rng.integers(0, 16)))
        bags = random_bags(s.rng, int(s.rng.integers(5, 30)), 0, 25, rows, pad=pad, pad_frac=0.15)
        for b in range(0, len(bags), 4):
            if bags[b]:
                bags[b] = bags[b] + [bags[b][0]] * 3
        jobs.append(bs.Job(s, bags, 0, table=table, optimizer=opt, pool=pool, pad_index=pad,
                           log2_chunk=int(s.rng.choice([4, 5, 6])), index64=bool(k & 4),
                           desc_row_fmt=k % 5))

    # Rows that cross a 4 KB page, and grads with special values
    table = bs.Table(s, rows=8, dim=1000, stride=4100, skew=3000)
    jobs.append(bs.Job(s, [[1, 2, 1], [3], [2, 2]], 0, table=table, optimizer=bm.OPT_ADAGRAD,
                       log2_chunk=4, grads="special", states="special"))
    table = bs.Table(s, rows=8, dim=1023, table_format=bm.TABLE_BF16, stride=2047, skew=4000)
    jobs.append(bs.Job(s, [[0, 5], [5, 5, 0]], 0, table=table, optimizer=bm.OPT_SGD, grads="special"))
    run_backward(s, jobs)
    s.max_cycles = 3000000


def bwd_mean_count(s):
    busy_memory(s)
    rows = 500
    pad = 3
    jobs = []
    for opt, fmt in COMBOS[::3]:
        table = bs.Table(s, rows=rows, dim=16, table_format=fmt)
        long_bag = [int(x) for x in s.rng.integers(0, rows, 2500)]
        long_bag = [i if i != pad else pad + 1 for i in long_bag] + [pad] * 600
        long_bag[100] = rows + 4
        bags = [[7, pad, 8], long_bag, [pad, pad], [9] + [pad] * 40]
        jobs.append(bs.Job(s, bags, 0, table=table, optimizer=opt, pool=m.POOL_MEAN, pad_index=pad,
                           log2_chunk=8))
    run_backward(s, jobs)
    s.max_cycles = 3000000


# Forward and backward jobs on one table

def bwd_fwd_order(s):
    busy_memory(s)
    rows = 200
    jobs = []
    for opt, fmt in ((bm.OPT_SGD, bm.TABLE_FP32), (bm.OPT_ADAGRAD, bm.TABLE_BF16)):
        table = bs.Table(s, rows=rows, dim=32, table_format=fmt)
        bags = random_bags(s.rng, 30, 1, 20, rows)
        jobs.append(bs.forward_on(s, table, bags=bags, pool=m.POOL_SUM))
        jobs.append(bs.Job(s, random_bags(s.rng, 40, 1, 20, rows), 0, table=table, optimizer=opt))
        jobs.append(bs.forward_on(s, table, bags=bags, pool=m.POOL_SUM))
        jobs.append(bs.Job(s, bags, 0, table=table, optimizer=opt, pool=m.POOL_MEAN))
        jobs.append(bs.forward_on(s, table, bags=bags, pool=m.POOL_MEAN, out_fmt=m.OUT_BF16))
    run_backward(s, jobs)
    s.max_cycles = 3000000


# Errors

def bwd_bounds_abort(s):
    busy_memory(s)
    rows = 300
    jobs = []
    for k, (opt, fmt) in enumerate(COMBOS):
        table = bs.Table(s, rows=rows, dim=24, table_format=fmt)
        bags = random_bags(s.rng, 12, 1, 20, rows)
        bags[5][len(bags[5]) // 2] = rows + k
        pool = m.POOL_MEAN if k == 3 else m.POOL_SUM
        jobs.append(bs.Job(s, bags, 0, table=table, optimizer=opt, pool=pool, bounds_abort=True))

    # An index at position 0 of bag 0, then a clean job on the same table
    table = bs.Table(s, rows=rows, dim=24)
    jobs.append(bs.Job(s, [[rows], [1, 2]], 0, table=table, bounds_abort=True))
    jobs.append(bs.Job(s, random_bags(s.rng, 10, 1, 10, rows), 0, table=table, bounds_abort=True))
    results = run_backward(s, jobs)
    assert all(r.status == m.ST_OUT_OF_RANGE for r in results[:5])
    assert results[5].status == m.ST_OK
    s.max_cycles = 2000000


def bwd_high_word(s):
    """64-bit indices at or above 2^32 whose low word is a row of the table update no row."""
    busy_memory(s)
    rows = 100
    jobs = []
    for opt, fmt in COMBOS:
        table = bs.Table(s, rows=rows, dim=20, table_format=fmt)
        bags = random_bags(s.rng, 8, 1, 12, rows)
        bags[1].append((1 << 32) + 4)
        bags[4] = [(1 << 63) + 9, 9]
        bags[6].insert(0, (0xFFFFFFFF << 32) + rows - 1)
        jobs.append(bs.Job(s, bags, 0, table=table, optimizer=opt, index64=True))
    results = run_backward(s, jobs)
    assert all(r.zeroed for r in results)
    s.max_cycles = 2000000


def bwd_zero_policy(s):
    busy_memory(s)
    rows = 100
    jobs = []
    for opt, fmt in COMBOS:
        table = bs.Table(s, rows=rows, dim=20, table_format=fmt)
        bags = random_bags(s.rng, 10, 1, 12, rows)
        bags[2] = [rows, rows + 1, 4]
        bags[6] = [2 ** 32 - 1]
        bags[7].append(rows + 77)
        jobs.append(bs.Job(s, bags, 0, table=table, optimizer=opt, pool=m.POOL_MEAN))

    # A job without out-of-range indices leaves the zeroed bit clear
    table = bs.Table(s, rows=rows, dim=20)
    jobs.append(bs.Job(s, random_bags(s.rng, 5, 1, 10, rows), 0, table=table))
    results = run_backward(s, jobs)
    assert all(r.zeroed for r in results[:4]) and not results[4].zeroed
    s.max_cycles = 2000000


def bwd_desc_error(s):
    busy_memory(s)
    rows = 50
    table = bs.Table(s, rows=rows, dim=8)

    # Max pooling, and Adagrad with a state base that is not a multiple of 4
    bad = [bs.Job(s, [[1, 2]], 0, table=table, pool=m.POOL_MAX),
           bs.Job(s, [[1, 2]], 0, table=table, optimizer=bm.OPT_ADAGRAD,
                  desc_override={"state_base": table.state_base + 2})]

    # SGD ignores the state base
    good = bs.Job(s, [[1, 2], [2]], 0, table=table, optimizer=bm.OPT_SGD,
                  desc_override={"state_base": table.state_base + 2})
    results = run_backward(s, bad + [good])
    assert [r.status for r in results] == [m.ST_DESC, m.ST_DESC, m.ST_OK]


def _error_job(s, rows, table, **kw):
    bags = random_bags(s.rng, 10, 1, 12, rows)
    return bs.Job(s, bags, 0, table=table, **kw)


def bwd_read_error(s):
    busy_memory(s)
    rows = 120
    s.check_ids()
    s.setup_ring(0, desc_size=8, cpl_size=8)

    def run(job, lo, hi):
        s.slverr(lo, hi)
        res = s.submit(0, [job])[0]
        assert res.status == m.ST_READ_ERROR
        s.expect_records(0, 1)
        s.slverr_clear()

    # Row read: the first position that names the row fails
    table = bs.Table(s, rows=rows, dim=16, stride=64)
    job = _error_job(s, rows, table, optimizer=bm.OPT_SGD)
    row = table.row_addr(job.bags[4][-1])
    run(job, row, row)

    # Gradient row of bag 6
    table = bs.Table(s, rows=rows, dim=40, table_format=bm.TABLE_BF16)
    job = _error_job(s, rows, table, optimizer=bm.OPT_SGD)
    grad = job.grad_addr(6) + 4 * job.dim - 1
    run(job, grad, grad)

    # Adagrad state word
    table = bs.Table(s, rows=rows, dim=16, stride=64)
    job = _error_job(s, rows, table, optimizer=bm.OPT_ADAGRAD)
    state = job.state_addr(job.bags[3][0])
    run(job, state, state)

    # Index beat in the middle of bag 5
    table = bs.Table(s, rows=rows, dim=16)
    job = _error_job(s, rows, table, optimizer=bm.OPT_ADAGRAD)
    index = job.indices_addr + 4 * (job.offsets[5] + len(job.bags[5]) // 2)
    run(job, index, index)

    # A bag of padding and out-of-range indices reads no gradient, so its failing row is harmless
    table = bs.Table(s, rows=rows, dim=16)
    bags = random_bags(s.rng, 6, 1, 12, rows)
    bags[2] = [0, rows + 1, 0]
    job = bs.Job(s, bags, 0, table=table, pad_index=0, grad_stride=128, grad_skew=0)
    grad = job.grad_addr(2)
    s.slverr(grad, grad + 4 * job.dim - 1)
    assert s.submit(0, [job])[0].status == m.ST_OK
    s.expect_records(0, 1)
    s.slverr_clear()

    # The ring goes on with an exact job
    s.submit(0, [_error_job(s, rows, bs.Table(s, rows=rows, dim=16), optimizer=bm.OPT_ADAGRAD)])
    s.expect_records(0, 1)
    s.max_cycles = 3000000


def bwd_write_error(s):
    busy_memory(s)
    rows = 120
    s.check_ids()
    s.setup_ring(0, desc_size=8, cpl_size=8)

    # Row write of an index in bag 3, state write of an index in bag 7
    for opt, target in ((bm.OPT_SGD, "row"), (bm.OPT_ADAGRAD, "state"), (bm.OPT_ADAGRAD, "row")):
        table = bs.Table(s, rows=rows, dim=16, stride=64)
        job = _error_job(s, rows, table, optimizer=opt)
        index = job.bags[3][0] if target == "row" else job.bags[7][-1]
        addr = table.row_addr(index) if target == "row" else job.state_addr(index)
        s.write_error(addr, addr)
        res = s.submit(0, [job])[0]
        assert res.status == bm.ST_WRITE_ERROR
        s.expect_records(0, 1)
        s.slverr_clear()

    s.submit(0, [_error_job(s, rows, bs.Table(s, rows=rows, dim=16), optimizer=bm.OPT_SGD)])
    s.expect_records(0, 1)
    s.max_cycles = 3000000


def bwd_sw_abort(s):
    busy_memory(s)
    rows = 3000
    delays = [200, 3000, 12000]
    s.check_ids()
    s.setup_ring(0, desc_size=2 * len(delays) + 1, cpl_size=2 * len(delays) + 1)

    # Long jobs, aborted at several points while their indices are still being issued
    for k, delay in enumerate(delays):
        table = bs.Table(s, rows=rows, dim=16, stride=64)
        opt = bm.OPT_ADAGRAD if k % 2 == 0 else bm.OPT_SGD
        job = bs.Job(s, random_bags(s.rng, 400, 5, 30, rows), 0, table=table, optimizer=opt,
                     mode=bs.MODE_CUT)
        slot = s.rings[0].tail
        s.submit(0, [job])
        s.delay(delay)
        s.write(ring_reg(0, CTRL), 0x2)
        bs.expect_backward_aborted(s, 0)
        s.poll(ring_reg(0, STATUS), 0x1)
        s.read(ring_reg(0, ERR_STATUS), (slot << 16) | m.ST_ABORTED)

        # Re-enable, and the next job on the ring is exact
        s.write(ring_reg(0, IRQ_STATUS), 0x6)
        s.write(ring_reg(0, CTRL), 0x1)
        s.submit(0, [bs.Job(s, random_bags(s.rng, 20, 1, 20, rows), 0, table=bs.Table(s, rows=rows, dim=16),
                            optimizer=bm.OPT_SGD)])
        s.expect_records(0, 1)
    s.max_cycles = 3000000


def bwd_reset_mid(s):
    busy_memory(s)
    rows = 2000
    s.check_ids()
    s.setup_ring(0, desc_size=4, cpl_size=4)

    # Single-beat rows, so a reset never leaves a row half written
    table = bs.Table(s, rows=rows, dim=16, stride=64)
    job = bs.Job(s, random_bags(s.rng, 150, 5, 30, rows // 4), 0, table=table, optimizer=bm.OPT_SGD)
    s.submit(0, [job])
    s.delay(5000)
    bs.reset_backward(s, 8)

    # The setup phase of this read falls in the first cycle after reset
    s.read(REG_ID, 0x4355534C)
    s.check_ids()
    s.setup_ring(0, desc_size=4, cpl_size=4)
    s.submit(0, [bs.Job(s, random_bags(s.rng, 20, 1, 20, rows), 0, table=bs.Table(s, rows=rows, dim=16),
                        optimizer=bm.OPT_ADAGRAD)])
    s.expect_records(0, 1)
    s.max_cycles = 3000000


# Builds, hazard release timing and updates in flight

def bwd_compare_builds(s):
    # Keep memory out of order but short, because repeated rows wait a round trip per update
    busy_memory(s)
    s.memory_timing(20, 200, ar_gap=20, r_gap=10, w_gap=20)
    s.write_timing(aw_gap=40, w_gap=40, b_min=20, b_max=200)
    jobs = []
    for k, (opt, fmt) in enumerate(COMBOS):
        rows = 150
        table = bs.Table(s, rows=rows, dim=int(s.rng.choice([8, 40, 100])), table_format=fmt,
                         skew=int(s.rng.integers(0, 64)))
        pool = [m.POOL_SUM, m.POOL_WEIGHTED, m.POOL_MEAN, m.POOL_SUM][k]
        jobs.append(bs.Job(s, random_bags(s.rng, 15, 0, 30, rows), 0, table=table, optimizer=opt,
                           pool=pool, log2_chunk=4 + k))
    run_backward(s, jobs)
    s.max_cycles = 3000000


def release_probes(s, probes, least):
    """Have the testbench time each job given as (row, row read just before the row's second
    update), and require that in at least `least` jobs the second update was looked up in the
    cycle that the first one's write response released the row's entry."""
    s.metrics["release_in_lookup"] = dict(label="updates looked up in their entry's release cycle",
                                          op=">=", limit=least, unit="jobs")
    finish = s.finish

    def finish_with_probes(workdir):
        finish(workdir)
        with open(os.path.join(workdir, "release.txt"), "w") as f:
            for row, previous in probes:
                f.write(f"{row:x} {previous:x}\n")
    s.finish = finish_with_probes


def same_row_release(s):
    # Every index on one row: each update is released by the write response of the one before
    s.memory_timing(20, 20, 0, 0, 0)
    s.check_ids()
    latencies = list(range(1, 9)) + [40, 300]
    delays = list(range(0, 210, 7))
    counts = list(range(70, 81))
    s.setup_ring(0, desc_size=2 * len(latencies) + len(delays) + len(counts) + 3, cpl_size=4)

    def one_row_job(bags, opt):
        table = bs.Table(s, rows=16, dim=16, stride=64)
        table.watch(s, states=[5])
        s.submit(0, [bs.Job(s, bags, 0, table=table, optimizer=opt)])
        s.expect_records(0, 1)

    # Fixed write response latencies
    for latency in latencies:
        s.write_timing(aw_gap=0, w_gap=0, b_min=latency, b_max=latency + (latency > 8) * 100)
        for opt in (bm.OPT_SGD, bm.OPT_ADAGRAD):
            one_row_job([[5] * 24, [5] * 8], opt)

    # Bag 1's gradient row arrives a chosen time after bag 0's. Bag 0's row read returns behind
    # it on port 0, so bag 1's index parks at every delay and is woken by the release.
    s.write_timing(aw_gap=0, w_gap=0, b_min=4, b_max=4)
    for delay in delays:
        table = bs.Table(s, rows=16, dim=16, stride=64)
        table.watch(s, states=[5])
        job = bs.Job(s, [[5], [5]], 0, table=table, grad_stride=128, grad_skew=0)
        second = job.grad_addr(1)
        s.slow(second, second + 63, delay)
        s.submit(0, [job])
        s.expect_records(0, 1)

    # Bag 1 updates other rows, looked up one a cycle, before two more updates of row 5, so that
    # its first row 5 index meets bag 0's release at one of the counts. At these latencies the
    # lookup falls in the release cycle after 75 other rows, and the counts reach 5 cycles on
    # either side of it.
    s.slow(1, 0, 0)
    probes = []
    for count in counts:
        table = bs.Table(s, rows=16 + count, dim=16, stride=64)
        table.watch(s, states=[5])
        others = list(range(16, 16 + count))
        s.submit(0, [bs.Job(s, [[5], others + [5, 5]], 0, table=table)])
        s.expect_records(0, 1)
        probes.append((table.row_addr(5), table.row_addr(others[-1])))
    release_probes(s, probes, least=1)

    # Single-index bags at random read and response latencies
    s.memory_timing(20, 200, 0, 0, 0)
    s.write_timing(aw_gap=0, w_gap=0, b_min=1, b_max=40)
    for opt in (bm.OPT_SGD, bm.OPT_ADAGRAD):
        one_row_job([[5]] * 120, opt)
    s.max_cycles = 4000000


def bwd_inflight(s):
    s.memory_timing(400, 400, 0, 0, 0)
    s.write_timing(aw_gap=0, w_gap=0, b_min=400, b_max=400)
    rows = 8192
    table = bs.Table(s, rows=rows, dim=16, stride=64)
    table.watch(s)
    order = [int(x) for x in s.rng.permutation(rows)[:3000]]
    job = bs.Job(s, [order[:1500], order[1500:]], 0, table=table, optimizer=bm.OPT_SGD)
    s.metrics["rmw_peak"] = dict(label="read-modify-writes in flight", op=">=", limit=64,
                                 unit="updates")
    run_backward(s, [job])
    s.max_cycles = 1000000


TESTS = [
    dict(name="bwd_same_row", builds=BACKWARD_ONLY, seed=301, build=bwd_same_row,
         doc="every index names one row, SGD and Adagrad, FP32 and BF16"),
    dict(name="bwd_same_row_late_response", builds=BACKWARD_ONLY, seed=317,
         build=bwd_same_row_late_response,
         doc="one row per job with write data at once and late write responses"),
    dict(name="bwd_hash_collide", builds=BACKWARD_ONLY, seed=302, build=bwd_hash_collide,
         doc="distinct rows that share hazard entry 1"),
    dict(name="bwd_parked_full", builds=BACKWARD_ONLY, seed=303, build=bwd_parked_full,
         doc="more than 64 updates parked behind one busy entry"),
    dict(name="bwd_random", builds=TRAIN, seed=304, build=bwd_random,
         doc="random batches with repeats under sum, weighted sum and mean with padding"),
    dict(name="bwd_mean_count", builds=BACKWARD_ONLY, seed=305, build=bwd_mean_count,
         doc="mean with trailing padding and a zeroed index in a long bag"),
    dict(name="bwd_fwd_order", builds=TRAIN, seed=306, build=bwd_fwd_order,
         doc="forward jobs before and after backward jobs on one table"),
    dict(name="bwd_bounds_abort", builds=TRAIN, seed=307, build=bwd_bounds_abort,
         doc="out-of-range abort: every update before the index, none after"),
    dict(name="bwd_high_word", builds=BACKWARD_ONLY, seed=318, build=bwd_high_word,
         doc="64-bit indices of 2^32 and above with an in-range low word update no row"),
    dict(name="bwd_zero_policy", builds=BACKWARD_ONLY, seed=308, build=bwd_zero_policy,
         doc="out-of-range indices under the zero policy count towards n and set zeroed"),
    dict(name="bwd_desc_error", builds=["train"], seed=316, build=bwd_desc_error,
         doc="max pooling and a misaligned Adagrad state base are descriptor errors"),
    dict(name="bwd_read_error", builds=TRAIN, seed=309, build=bwd_read_error,
         doc="row, gradient, state and index read errors stop at the failing position"),
    dict(name="bwd_write_error", builds=TRAIN, seed=310, build=bwd_write_error,
         doc="row and state write errors stop at the failing position"),
    dict(name="bwd_sw_abort", builds=TRAIN, seed=311, build=bwd_sw_abort,
         doc="software abort: updates before the record's position applied, none after"),
    dict(name="bwd_reset_mid", builds=BACKWARD_ONLY, seed=312, build=bwd_reset_mid,
         doc="reset in mid-backward, an APB access in the first cycle after, then a clean job"),
    dict(name="bwd_compare_builds", builds=["train_smallest", "train_largest"], seed=313,
         build=bwd_compare_builds, compare_builds=True,
         doc="the same backward jobs give the model's images on the smallest and largest builds"),
    dict(name="same_row_release", builds=BACKWARD_ONLY, seed=314, build=same_row_release,
         doc="one row, write responses of 1 to 300 cycles, staggered bags, an update in its release cycle"),
    dict(name="bwd_inflight", builds=["train"], seed=315, build=bwd_inflight,
         doc="read-modify-writes in flight with a 400-cycle memory"),
]
