# Rings, errors, reset and build cases

import sls_model as m
from scenario import (CTRL, CPL_TAIL, DESC_HEAD, IRQ_STATUS, STATUS, DESC_LO, DESC_SIZE, ERR_BAG, ERR_POS, ERR_STATUS,
                      busy_memory, random_bags, ring_reg, run_jobs)

BOTH = ["default", "reduced"]


def registers(s):
    s.check_ids()
    s.read_error(0x018)
    s.read_error(0x0FC)
    s.read_error(0x200)
    # Ring registers read back, base aligned to 128 bytes
    s.write(ring_reg(2, DESC_LO), 0x12345FFF)
    s.read(ring_reg(2, DESC_LO), 0x12345F80)
    s.write(ring_reg(2, DESC_SIZE), 0x1234)
    s.read(ring_reg(2, DESC_SIZE), 0x1234, 0xFFFF)
    # Read-only registers ignore writes
    s.write(ring_reg(2, DESC_HEAD), 5)
    s.read(ring_reg(2, DESC_HEAD), 0)
    s.write(ring_reg(2, CPL_TAIL), 5)
    s.read(ring_reg(2, CPL_TAIL), 0)
    s.memory_timing(100, 200, 0, 0, 0)
    run_jobs(s, [s.job(bags=[[1, 2], [3]], dim=16, rows=8)], ring=3, ids=False)


def reset_mid_traffic(s):
    busy_memory(s)
    rows = 1024
    s.setup_ring(0, desc_size=4, cpl_size=4)
    s.submit(0, [s.job(bags=random_bags(s.rng, 200, 10, 60, rows), dim=64, rows=rows,
                       log2_chunk=4)])
    s.delay(3000)
    # Reset under traffic, then an APB access in the first cycle after it
    s.reset(6)
    s.read(0x000, 0x4355534C)
    s.read(ring_reg(0, DESC_HEAD), 0)
    s.setup_ring(0, desc_size=4, cpl_size=4)
    s.submit(0, [s.job(bags=random_bags(s.rng, 20, 0, 40, rows), dim=33, rows=rows, log2_chunk=4)])
    s.expect_records(0, 1)
    s.check_stream_done()
    # A second reset while idle, then another job on another ring
    s.reset(2)
    s.setup_ring(1, desc_size=4, cpl_size=4)
    s.submit(1, [s.job(bags=random_bags(s.rng, 5, 0, 20, rows), dim=16, rows=rows, log2_chunk=4)])
    s.expect_records(1, 1)
    s.check_stream_done()


def random_init(s):
    busy_memory(s)
    run_jobs(s, [s.job(bags=random_bags(s.rng, 10, 0, 40, 300), dim=24, rows=300, log2_chunk=4)])


def build_compare(s):
    busy_memory(s)
    jobs = [s.job(bags=random_bags(s.rng, 8, 0, 50, 700, pad=5, pad_frac=0.1), dim=int(d),
                  rows=700, pad_index=5, log2_chunk=4, stride=4 * int(d) + 3, table_skew=9)
            for d in (1, 70, 257)]
    run_jobs(s, jobs)


def oob_zero(s):
    busy_memory(s)
    rows = 100
    bags = [[1, 2], [3, rows + 5, 4], [rows], [], [rows * 3] * 20, [6]]
    job = s.job(bags=bags, dim=24, rows=rows, log2_chunk=4)
    run_jobs(s, [job, s.job(bags=[[0, 99]], dim=8, rows=rows)])


def oob_abort(s):
    busy_memory(s)
    rows = 500
    bags = random_bags(s.rng, 30, 1, 60, rows)
    bags[21].insert(13, rows + 1)       # abort at bag 21, position 13
    bags[25].insert(0, rows + 2)
    job = s.job(bags=bags, dim=48, rows=rows, log2_chunk=4, bounds_abort=True)
    nxt = s.job(bags=random_bags(s.rng, 8, 0, 30, rows), dim=48, rows=rows, log2_chunk=4)
    res = run_jobs_checked(s, [job, nxt])
    assert res[0].status == m.ST_OUT_OF_RANGE and len(res[0].bags) == 21
    s.read(ring_reg(0, ERR_STATUS), (0 << 16) | m.ST_OUT_OF_RANGE)
    s.read(ring_reg(0, ERR_BAG), 21)
    s.read(ring_reg(0, ERR_POS), 13)


def oob_high_word(s):
    """64-bit indices at or above 2^32 whose low word is a row of the table are out of range."""
    busy_memory(s)
    rows = 200
    high = [(1 << 32) + 3, (1 << 32) + rows - 1, (1 << 63) + 7, (0xFFFFFFFF << 32) + 1]

    # Zero policy: each high index in a bag of in-range rows, and a bag of high indices alone
    bags = random_bags(s.rng, 8, 1, 20, rows)
    for k, index in enumerate(high):
        bags[2 * k].insert(int(s.rng.integers(0, len(bags[2 * k]) + 1)), index)
    bags.append(list(high))
    zero = s.job(bags=bags, dim=24, rows=rows, log2_chunk=4, index64=True)

    # Abort policy: the first high index stops the job at its bag and position
    bags = random_bags(s.rng, 6, 1, 20, rows)
    pos = min(5, len(bags[3]))
    bags[3].insert(pos, (1 << 32) + 11)
    abort = s.job(bags=bags, dim=24, rows=rows, log2_chunk=4, index64=True, bounds_abort=True)
    res = run_jobs_checked(s, [zero, abort])
    assert res[0].status == m.ST_OK and res[0].zeroed
    assert res[1].status == m.ST_OUT_OF_RANGE and len(res[1].bags) == 3
    s.read(ring_reg(0, ERR_STATUS), (1 << 16) | m.ST_OUT_OF_RANGE)
    s.read(ring_reg(0, ERR_BAG), 3)
    s.read(ring_reg(0, ERR_POS), pos)


def run_jobs_checked(s, jobs):
    s.check_ids()
    s.setup_ring(0, desc_size=len(jobs) + 1, cpl_size=len(jobs) + 1)
    res = s.submit(0, jobs)
    s.expect_records(0, len(jobs))
    s.check_stream_done()
    return res


def slverr_row(s):
    busy_memory(s)
    rows = 300
    bags = random_bags(s.rng, 20, 1, 30, rows)
    job = s.job(bags=bags, dim=64, rows=rows, log2_chunk=4)
    bad = bags[12][3]
    addr = job.table_base + bad * job.stride
    s.slverr(addr & ~63, (addr & ~63) + 63)
    res = run_jobs_checked(s, [job, s.job(bags=random_bags(s.rng, 4, 1, 10, 50), dim=8, rows=50)])
    assert res[0].status == m.ST_READ_ERROR


def slverr_row_ports(s):
    """Every chunk of bag 0 reads the failing row, and its eight chunks spread over all ports."""
    busy_memory(s)
    rows = 300
    bad = 17
    bags = [[bad] * 128] + random_bags(s.rng, 10, 1, 30, rows)
    job = s.job(bags=bags, dim=64, rows=rows, log2_chunk=4)
    addr = job.table_base + bad * job.stride
    s.slverr(addr & ~63, (addr & ~63) + 63)
    res = run_jobs_checked(s, [job, s.job(bags=random_bags(s.rng, 4, 1, 10, 50), dim=8, rows=50)])
    assert res[0].status == m.ST_READ_ERROR and len(res[0].bags) == 0
    s.read(ring_reg(0, ERR_STATUS), (0 << 16) | m.ST_READ_ERROR)
    s.read(ring_reg(0, ERR_BAG), 0)
    s.read(ring_reg(0, ERR_POS), 0)


def oob_abort_ports(s):
    """Every chunk of bag 0 holds an out-of-range index, and its eight chunks spread over all ports."""
    busy_memory(s)
    rows = 300
    bags = [[rows + 1] * 128] + random_bags(s.rng, 10, 1, 30, rows)
    job = s.job(bags=bags, dim=64, rows=rows, log2_chunk=4, bounds_abort=True)
    res = run_jobs_checked(s, [job, s.job(bags=random_bags(s.rng, 4, 1, 10, 50), dim=8, rows=50)])
    assert res[0].status == m.ST_OUT_OF_RANGE and len(res[0].bags) == 0
    s.read(ring_reg(0, ERR_STATUS), (0 << 16) | m.ST_OUT_OF_RANGE)
    s.read(ring_reg(0, ERR_BAG), 0)
    s.read(ring_reg(0, ERR_POS), 0)


def reset_stream_valid(s):
    """Reset while the output holds a valid beat that the stream does not take."""
    s.memory_timing(100, 200, 0, 0, 0)
    s.tready(0)
    rows = 256
    s.setup_ring(0, desc_size=4, cpl_size=4)
    s.submit(0, [s.job(bags=random_bags(s.rng, 20, 1, 20, rows), dim=64, rows=rows, log2_chunk=4)])
    s.delay(3000)
    s.reset(6)
    s.tready(100)
    s.read(ring_reg(0, DESC_HEAD), 0)
    s.read(ring_reg(0, CPL_TAIL), 0)
    s.setup_ring(0, desc_size=4, cpl_size=4)
    s.submit(0, [s.job(bags=random_bags(s.rng, 12, 0, 30, rows), dim=40, rows=rows, log2_chunk=4)])
    s.expect_records(0, 1)
    s.check_stream_done()


def offset_error(s):
    s.memory_timing(400, 600, 30, 20, 20)
    s.tready(50)
    rows = 200
    bags = random_bags(s.rng, 1000, 0, 12, rows)
    offsets = [0]
    for b in bags:
        offsets.append(offsets[-1] + len(b))
    offsets[901] = offsets[900] - 1         # bag 900 has a negative length
    job = s.job(bags=bags, dim=16, rows=rows, log2_chunk=4, offsets=offsets)
    res = run_jobs_checked(s, [job, s.job(bags=[[1], [2, 3]], dim=16, rows=rows)])
    assert res[0].status == m.ST_OFFSET_ORDER and len(res[0].bags) == 900


def cpl_queue_full(s):
    s.memory_timing(100, 300, 10, 10, 10)
    s.check_ids()
    rows = 64
    s.setup_ring(0, desc_size=32, cpl_size=8)
    jobs = [s.job(bags=random_bags(s.rng, 3, 0, 8, rows), dim=16, rows=rows) for _ in range(16)]
    s.submit(0, jobs)
    # Seven unread records fill the queue, and the eighth job waits
    s.expect_records(0, 7, free=False)
    s.delay(4000)
    s.read(ring_reg(0, CPL_TAIL), 7)
    s.free_records(0)
    s.expect_records(0, 7, free=False)
    s.delay(2000)
    s.read(ring_reg(0, CPL_TAIL), 6)
    s.free_records(0)
    s.expect_records(0, 2)
    s.check_stream_done()


def descriptor_errors(s):
    busy_memory(s)
    rows = 64
    good = lambda: s.job(bags=random_bags(s.rng, 3, 1, 5, rows), dim=8, rows=rows)
    jobs = [
        s.job(bags=[[1]], dim=8, rows=rows, desc_override=dict(control=0x04000000)),      # D = 0
        good(),
        s.job(bags=[[1]], dim=8, rows=rows, log2_chunk=3),                               # C = 8
        s.job(bags=[[1]], dim=8, rows=rows, out_fmt=3),
        s.job(bags=[[1]], dim=8, rows=rows, desc_override=dict(indices_addr=0x10000002)),
        good(),
    ]
    run_jobs_checked(s, jobs)


def interrupts(s):
    busy_memory(s)
    rows = 64
    s.setup_ring(1, desc_size=4, cpl_size=4, irq=True)
    s.cmd("IRQ", 0)
    s.submit(1, [s.job(bags=[[1, 2]], dim=8, rows=rows, irq=True)])
    s.expect_records(1, 1)
    s.read(ring_reg(1, IRQ_STATUS), 0x1)
    s.read(0x010, 0x2)
    s.cmd("IRQ", 0x2)
    s.write(ring_reg(1, IRQ_STATUS), 0x1)
    s.read(ring_reg(1, IRQ_STATUS), 0x0)
    s.cmd("IRQ", 0)
    # An error without the interrupt bit sets the error status only
    s.submit(1, [s.job(bags=[[1], [rows]], dim=8, rows=rows, bounds_abort=True)])
    s.expect_records(1, 1)
    s.read(ring_reg(1, IRQ_STATUS), 0x2)
    s.read(ring_reg(1, ERR_STATUS), (1 << 16) | m.ST_OUT_OF_RANGE)
    s.cmd("IRQ", 0x2)
    s.write(ring_reg(1, CTRL), 0x1)
    s.cmd("IRQ", 0)
    s.read(0x010, 0x0)
    s.check_stream_done()


def desc_read_error(s):
    busy_memory(s)
    rows = 64
    r = s.setup_ring(0, desc_size=4, cpl_size=4)
    s.submit(0, [s.job(bags=[[1, 2]], dim=8, rows=rows)], doorbell=False)
    # Slot 1 answers with SLVERR, so the ring halts there
    bad = r.desc_base + m.DESC_BYTES
    s.slverr(bad, bad + m.DESC_BYTES - 1)
    r.tail = 2
    s.doorbell(0)
    s.expect_records(0, 1)
    s.poll(ring_reg(0, STATUS), 0x1, 0x1)
    s.read(ring_reg(0, ERR_STATUS), (1 << 16) | m.ST_READ_ERROR)
    s.read(ring_reg(0, IRQ_STATUS), 0x6)
    s.read(ring_reg(0, DESC_HEAD), 2)
    # Another ring goes on
    s.setup_ring(2, desc_size=4, cpl_size=4)
    s.submit(2, [s.job(bags=[[3], [4, 5]], dim=8, rows=rows)])
    s.expect_records(2, 1)
    s.check_stream_done()


def desc_error_resume(s):
    busy_memory(s)
    rows = 64
    r = s.setup_ring(0, desc_size=8, cpl_size=4)
    s.submit(0, [s.job(bags=[[1, 2]], dim=8, rows=rows)], doorbell=False)
    bad = r.desc_base + m.DESC_BYTES
    s.slverr(bad, bad + m.DESC_BYTES - 1)
    r.tail = 2
    s.doorbell(0)
    s.expect_records(0, 1)
    s.poll(ring_reg(0, STATUS), 0x1, 0x1)
    s.read(ring_reg(0, DESC_HEAD), 2)
    # Resume the ring: the failed fetch gave its completion entry back, so three jobs fit
    s.write(ring_reg(0, CTRL), 0x1)
    s.submit(0, [s.job(bags=random_bags(s.rng, 3, 1, 6, rows), dim=8, rows=rows) for _ in range(3)])
    s.expect_records(0, 3, free=False)
    s.read(ring_reg(0, CPL_TAIL), 0)
    s.free_records(0)
    s.check_stream_done()


TESTS = [
    dict(name="desc_read_error", builds=["default"], seed=18, build=desc_read_error,
         doc="SLVERR on a descriptor read halts its ring, other rings go on"),
    dict(name="desc_error_resume", builds=["default"], seed=19, build=desc_error_resume,
         doc="a failed descriptor fetch returns its completion entry, so the resumed ring fills its queue"),
    dict(name="ring_interrupts", builds=["default"], seed=17, build=interrupts,
         doc="done and error interrupt status, summary register and irq_o"),
    dict(name="regs_basic", builds=["default"], seed=1, build=registers,
         doc="identification, unmapped and read-only registers, a job on ring 3"),
    dict(name="reset_mid_traffic", builds=BOTH, seed=2, build=reset_mid_traffic,
         doc="reset under traffic, APB access in the first cycle after, new jobs"),
    dict(name="random_init", builds=["default", "train"], seed=3, build=random_init, random_init=True,
         doc="random initial state of every flop before reset"),
    dict(name="random_init_second", builds=["default", "train"], seed=4, build=random_init,
         random_init=True, doc="random initial state of every flop before reset, another start"),
    dict(name="random_init_third", builds=["default", "train"], seed=6, build=random_init,
         random_init=True, doc="random initial state of every flop before reset, a third start"),
    dict(name="build_compare", builds=["smallest", "largest"], seed=4, build=build_compare,
         compare_builds=True, doc="one job compared bit for bit between the smallest and largest builds"),
    dict(name="oob_zero", builds=BOTH, seed=5, build=oob_zero,
         doc="out-of-range index under the zero policy: zeroed rows and flags"),
    dict(name="oob_abort", builds=BOTH, seed=6, build=oob_abort,
         doc="out-of-range index under the abort policy, then the next job on the ring"),
    dict(name="oob_high_word", builds=BOTH, seed=76, build=oob_high_word,
         doc="64-bit indices of 2^32 and above with an in-range low word, under both policies"),
    dict(name="slverr_row", builds=BOTH, seed=7, build=slverr_row,
         doc="SLVERR on a row read aborts at its bag"),
    dict(name="slverr_row_ports", builds=["default"], seed=71, build=slverr_row_ports,
         doc="SLVERR on one row read by every chunk of bag 0, on all four row ports"),
    dict(name="oob_abort_ports", builds=["default"], seed=75, build=oob_abort_ports,
         doc="out-of-range index under the abort policy in every chunk of bag 0, on all four row ports"),
    dict(name="reset_stream_valid", builds=BOTH, seed=72, build=reset_stream_valid,
         doc="reset while the output stream holds a valid beat, then a new job"),
    dict(name="offset_error_far", builds=["default"], seed=8, build=offset_error,
         doc="offsets not monotonic at bag 900 of 1,000 under slow memory"),
    dict(name="cpl_queue_full", builds=["default"], seed=9, build=cpl_queue_full,
         doc="16 jobs on an 8-entry completion queue read late"),
    dict(name="desc_errors", builds=["default"], seed=10, build=descriptor_errors,
         doc="descriptor errors complete without output and the ring goes on"),
]
