# FP32 sum datapath cases

from scenario import busy_memory, random_bags, run_jobs

BOTH = ["default", "reduced"]


def bag_sizes(s):
    busy_memory(s)
    rows = 512
    sizes = [0, 1, 16, 17, 1, 0, 33, 15]
    jobs = [s.job(bags=[[int(i) for i in s.rng.integers(0, rows, n)] for n in sizes], dim=64,
                  rows=rows, log2_chunk=4)]
    # C = 64: bags of C and C + 1 again at a larger chunk
    sizes = [64, 65, 0, 1, 128, 129]
    jobs.append(s.job(bags=[[int(i) for i in s.rng.integers(0, rows, n)] for n in sizes], dim=48,
                      rows=rows, log2_chunk=6))
    run_jobs(s, jobs)


def many_chunks(s):
    busy_memory(s)
    rows = 2048
    # 37 and 21 chunks at C = 16 carry odd nodes up several levels
    sizes = [16 * 37 - 5, 16 * 21, 3, 16 * 5 + 1]
    jobs = [s.job(bags=[[int(i) for i in s.rng.integers(0, rows, n)] for n in sizes], dim=32,
                  rows=rows, log2_chunk=4)]
    # C = 4,096 with one bag of two chunks
    jobs.append(s.job(bags=[[int(i) for i in s.rng.integers(0, rows, 4100)]], dim=16, rows=rows,
                      log2_chunk=12))
    run_jobs(s, jobs)


def all_reducers(s):
    busy_memory(s, tready=90)
    rows = 1024
    reducers = s.cfg["reducers"]
    big = [int(i) for i in s.rng.integers(0, rows, 16 * reducers * 2 + 7)]
    bags = [[1, 2, 3], big, [5], big[:40]]
    run_jobs(s, [s.job(bags=bags, dim=64, rows=rows, log2_chunk=4)])


def dim_edges(s):
    busy_memory(s)
    # D = 1: four-byte rows at odd addresses
    j1 = s.job(bags=random_bags(s.rng, 12, 0, 40, 3000), dim=1, rows=3000, stride=7,
               table_skew=3, log2_chunk=4)
    # D = 1,023: rows of 4,092 bytes at an odd stride, so most straddle 4 KB pages
    j2 = s.job(bags=random_bags(s.rng, 4, 1, 20, 64), dim=1023, rows=64, stride=4093,
               table_skew=1, log2_chunk=4)
    # D = 1,024 and D = 129 (one lane past a slot group boundary)
    j3 = s.job(bags=random_bags(s.rng, 3, 1, 18, 32), dim=1024, rows=32, stride=4096 + 5,
               table_skew=5, log2_chunk=4)
    j4 = s.job(bags=random_bags(s.rng, 6, 0, 35, 200), dim=129, rows=200, stride=129 * 4 + 9,
               table_skew=61, log2_chunk=5)
    run_jobs(s, [j1, j2, j3, j4])


def padding(s):
    busy_memory(s)
    rows = 256
    pad = 0xFFFFFFFF

    def live(n):
        return [int(i) for i in s.rng.integers(0, rows, n)]

    bags = [
        [],                                  # empty
        [pad] * 5,                           # all padding
        [pad] * 16 + live(4),                # left-padded: empty first chunk
        live(16) + [pad] * 32 + live(16),    # chunk, empty, empty, chunk
        live(16) + [pad] * 32 + live(16) + live(3),
        [pad] * 40,                          # three empty chunks
        live(5) + [pad] * 11,                # trailing padding
        [pad] * 48 + live(1),
        live(1),
    ]
    jobs = [s.job(bags=bags, dim=40, rows=rows, pad_index=pad, log2_chunk=4)]
    # Padding index inside the table is still skipped
    bags2 = [[7, 7, 3, 7], [7], [3, 7, 3] * 10]
    jobs.append(s.job(bags=bags2, dim=20, rows=rows, pad_index=7, log2_chunk=4))
    # No bags at all
    jobs.append(s.job(bags=[], dim=8, rows=rows, log2_chunk=4))
    run_jobs(s, jobs)


def two_rings(s):
    busy_memory(s)
    s.check_ids()
    rows = 512
    s.setup_ring(0, desc_size=8, cpl_size=8)
    s.setup_ring(1, desc_size=8, cpl_size=8)
    jobs0 = [s.job(bags=random_bags(s.rng, 10, 0, 50, rows), dim=int(d), rows=rows,
                   log2_chunk=4) for d in (64, 17, 100)]
    jobs1 = [s.job(bags=random_bags(s.rng, 8, 0, 70, rows), dim=int(d), rows=rows,
                   log2_chunk=5) for d in (33, 64, 8)]
    s.submit(0, jobs0, doorbell=False)
    s.submit(1, jobs1, doorbell=False)
    s.doorbell(0)
    s.doorbell(1)
    s.expect_records(0, 3)
    s.expect_records(1, 3)
    s.check_stream_done()


def random_sum(s):
    busy_memory(s, tready=40)
    jobs = []
    for _ in range(4):
        rows = int(s.rng.integers(16, 3000))
        dim = int(s.rng.choice([1, 3, 16, 31, 64, 65, 128, 200, 256, 500]))
        stride = dim * 4 + int(s.rng.integers(0, 70))
        jobs.append(s.job(bags=random_bags(s.rng, int(s.rng.integers(1, 24)), 0, 90, rows),
                          dim=dim, rows=rows, stride=stride, table_skew=int(s.rng.integers(0, 64)),
                          log2_chunk=int(s.rng.integers(4, 8)),
                          index64=bool(s.rng.integers(0, 2)), offset64=bool(s.rng.integers(0, 2)),
                          first_offset=int(s.rng.integers(0, 20))))
    run_jobs(s, jobs)


def same_parity(s):
    # One-beat rows returned in batches, even reads first, so one bank of the reorder buffer takes every write
    s.memory_timing(300, 300, 0, 0, 0)
    s.cmd("ORDER", 1)
    s.tready(70)
    rows = 4096
    jobs = [s.job(bags=random_bags(s.rng, 40, 20, 120, rows), dim=16, rows=rows, stride=64,
                  log2_chunk=5)]
    run_jobs(s, jobs)


TESTS = [
    dict(name="rob_same_parity", builds=BOTH, seed=19, build=same_parity,
         doc="out-of-order returns in same-parity bursts into the reorder buffer"),
    dict(name="sum_bag_sizes", builds=BOTH, seed=11, build=bag_sizes,
         doc="bags of 0, 1, C and C + 1 indices at C = 16 and 64"),
    dict(name="sum_many_chunks", builds=BOTH, seed=12, build=many_chunks,
         doc="bags of 5 to 37 chunks, and C = 4,096"),
    dict(name="sum_all_reducers", builds=BOTH, seed=13, build=all_reducers,
         doc="one bag with more chunks than slots on every reducer"),
    dict(name="sum_dim_edges", builds=BOTH, seed=14, build=dim_edges,
         doc="D = 1, 129, 1,023 and 1,024 at odd addresses and strides across 4 KB"),
    dict(name="sum_padding", builds=BOTH, seed=15, build=padding,
         doc="empty, all-padding, left-padded and [chunk, empty, empty, chunk] bags"),
    dict(name="sum_two_rings", builds=BOTH, seed=16, build=two_rings,
         doc="jobs of two rings in flight"),
    dict(name="sum_random_a", builds=BOTH, seed=101, build=random_sum,
         doc="random FP32 sum jobs, random table layout and chunk size"),
    dict(name="sum_random_b", builds=BOTH, seed=102, build=random_sum,
         doc="random FP32 sum jobs, random table layout and chunk size"),
]
