# Run-time fields at the far ends of their ranges

from scenario import random_bags, run_jobs

BOTH = ["default", "reduced"]


def wide_address(s):
    # Row indices and strides past 16 bits, so that every partial product of the address counts
    s.memory_timing(100, 600, 10, 10, 10)
    rows = 300
    wide_stride = s.job(bags=random_bags(s.rng, 12, 1, 40, rows), dim=4, rows=rows,
                        stride=70001, log2_chunk=4)
    rows = 100000
    many_rows = s.job(bags=random_bags(s.rng, 12, 1, 40, rows), dim=1, rows=rows,
                      stride=4, log2_chunk=5)
    both = s.job(bags=random_bags(s.rng, 8, 1, 30, 70000), dim=2, rows=70000,
                 stride=65541, log2_chunk=4)
    run_jobs(s, [wide_stride, many_rows, both])


def weights_late(s):
    # Weight reads answer long after index reads, so a chunk must wait for its weights
    s.memory_timing(100, 150, 0, 0, 0)
    rows = 200
    job = s.job(bags=random_bags(s.rng, 30, 1, 40, rows), dim=16, rows=rows, log2_chunk=4, pool=1)
    s.slow(job.weights_addr, job.weights_addr + 4 * 4096, 700)
    run_jobs(s, [job])


TESTS = [
    dict(name="wide_address", builds=BOTH, seed=71, build=wide_address,
         doc="row indices and byte strides past 16 bits in the address multiply"),
    dict(name="weights_late", builds=BOTH, seed=72, build=weights_late,
         doc="weighted sum with weight reads answering 700 cycles after index reads"),
]


def halt_sticky(s):
    # A halted ring stays halted through control writes that do not set enable
    from scenario import CTRL, STATUS, ring_reg
    s.memory_timing(100, 200, 0, 0, 0)
    s.setup_ring(2, desc_size=4, cpl_size=4)
    s.write(ring_reg(2, CTRL), 0x3)
    s.read(ring_reg(2, STATUS), 0x1, 0x1)
    s.write(ring_reg(2, CTRL), 0x4)
    s.read(ring_reg(2, STATUS), 0x1, 0x1)
    s.write(ring_reg(2, CTRL), 0x0)
    s.read(ring_reg(2, STATUS), 0x1, 0x1)
    s.write(ring_reg(2, CTRL), 0x1)
    s.read(ring_reg(2, STATUS), 0x0, 0x1)
    run_jobs(s, [s.job(bags=random_bags(s.rng, 4, 1, 10, 50), dim=8, rows=50)], ring=1)


TESTS.append(dict(name="halt_sticky", builds=["default"], seed=73, build=halt_sticky,
                  doc="a halted ring stays halted until software writes enable"))


def chunk_sizes(s):
    # Every chunk size the other tests leave out, with bags of C - 1, C and C + 1 indices
    s.memory_timing(100, 300, 10, 10, 10)
    rows = 400
    jobs = []
    for log2_chunk in (5, 7, 9, 10, 11):
        c = 1 << log2_chunk
        bags = [[int(i) for i in s.rng.integers(0, rows, n)] for n in (c - 1, c, c + 1, 3)]
        jobs.append(s.job(bags=bags, dim=3, rows=rows, log2_chunk=log2_chunk))
    run_jobs(s, jobs)


TESTS.append(dict(name="chunk_sizes", builds=BOTH, seed=74, build=chunk_sizes,
                  doc="C = 32, 128, 512, 1,024 and 2,048 with bags of C - 1, C and C + 1"))
