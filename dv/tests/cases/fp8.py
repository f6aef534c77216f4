# FP8 E4M3 and E5M2 rows

import itertools

import numpy as np

import bwd_model as bm
import bwd_scenario as bs
import sls_model as m
from scenario import busy_memory, random_bags, run_jobs

BOTH = ["default", "reduced"]
FORMATS = (m.ROW_E4M3, m.ROW_E5M2)
POOLS = (m.POOL_SUM, m.POOL_WEIGHTED, m.POOL_MEAN, m.POOL_MAX)
OUTPUTS = (m.OUT_FP32, m.OUT_BF16, m.OUT_FP16)
PAGE = 4096

# Codes of each class with the sign bit clear
CLASSES = {
    m.ROW_E4M3: dict(zero=[0x00], subnormal=list(range(0x01, 0x08)), normal=list(range(0x08, 0x7E)),
                     largest=[0x7E], nan=[0x7F]),
    m.ROW_E5M2: dict(zero=[0x00], subnormal=list(range(0x01, 0x04)), normal=list(range(0x04, 0x7B)),
                     largest=[0x7B], infinity=[0x7C], nan=[0x7D, 0x7E, 0x7F]),
}


def class_row(rng, fmt, kinds, dim):
    """Codes of one row, each element drawn from one of the given classes with a random sign."""
    table = CLASSES[fmt]
    codes = np.empty(dim, np.uint8)
    for e in range(dim):
        choice = table[kinds[int(rng.integers(0, len(kinds)))]]
        codes[e] = choice[int(rng.integers(0, len(choice)))] | (0x80 if rng.random() < 0.5 else 0)
    return codes.tobytes()


def place_rows(s, job, rows):
    """Load the given row bytes over the table and keep them when the job places its data."""
    for i, raw in rows.items():
        s.mem.write(job.table_base + i * job.stride, raw)
    original = job.place

    def place(mem, table_rows=None):
        original(mem, table_rows)
        for i, raw in rows.items():
            mem.write(job.table_base + i * job.stride, raw)
    job.place = place
    return job


def modes(fmt):
    def build(s):
        """Every pooling mode and output format, with padding and zeroed rows."""
        busy_memory(s)
        rows = 300
        pad = 11
        jobs = []
        for k, (pool, out_fmt) in enumerate(itertools.product(POOLS, OUTPUTS)):
            dim = [64, 37, 130, 16][k % 4]
            bags = random_bags(s.rng, 5, 0, 24, rows, pad=pad, pad_frac=0.1)
            bags += [[pad, pad], [rows + 3, 5], []]
            stride = m.row_bytes(fmt, dim) + int(s.rng.integers(0, 9))
            jobs.append(s.job(bags=bags, dim=dim, rows=rows, row_fmt=fmt, pool=pool, out_fmt=out_fmt,
                              pad_index=pad, stride=stride, table_skew=int(s.rng.integers(0, 64)),
                              log2_chunk=4))
        run_jobs(s, jobs)
    return build


def max_specials(s):
    """Max over NaN, both E5M2 infinities, E4M3 448 and -448, signed zeros and subnormals."""
    busy_memory(s)
    specials = {
        m.ROW_E4M3: [0x7E, 0xFE, 0x7F, 0xFF, 0x00, 0x80, 0x01, 0x87, 0x7D, 0xF8, 0x38, 0xB8],
        m.ROW_E5M2: [0x7C, 0xFC, 0x7D, 0xFF, 0x7B, 0xFB, 0x00, 0x80, 0x01, 0x83, 0x3C, 0xBC],
    }
    jobs = []
    for fmt in FORMATS:
        codes = np.array(specials[fmt], np.uint8)
        dim = len(codes)
        rows = {i: np.roll(codes, i).tobytes() for i in range(dim)}
        # Pit rows of one code each against one another
        for k, code in enumerate(codes):
            rows[dim + k] = bytes([code]) * dim
        count = 2 * dim
        bags = [[i] for i in range(count)]
        bags += [[dim, dim + 1], [dim + 1, dim], [dim + 1, dim + 5], [dim + 4, dim + 5],
                 [dim + 6, dim + 7], [dim + 7, dim + 6], [dim + 8, dim + 9], [dim + 9, dim + 8]]
        bags += [list(range(count)), list(range(count))[::-1], [0, 1, 2], [5, 4, 3, 2]]
        for out_fmt in OUTPUTS:
            job = s.job(bags=bags, dim=dim, rows=count, row_fmt=fmt, pool=m.POOL_MAX, out_fmt=out_fmt,
                        stride=dim + 3, table_skew=int(s.rng.integers(0, 64)), log2_chunk=4)
            jobs.append(place_rows(s, job, rows))

    # Sum the same rows: infinity plus infinity, infinity minus infinity and NaN
    for fmt in FORMATS:
        codes = np.array(specials[fmt], np.uint8)
        dim = len(codes)
        rows = {i: np.roll(codes, i).tobytes() for i in range(dim)}
        job = s.job(bags=[[0], [0, 1], [0, 0], [2, 3, 4], list(range(dim))], dim=dim, rows=dim,
                    row_fmt=fmt, stride=dim + 1, log2_chunk=4)
        jobs.append(place_rows(s, job, rows))
    run_jobs(s, jobs)


def code_classes(s):
    """Sums over rows of every code class: subnormal sums, overflow to FP16 infinity, NaN."""
    busy_memory(s)
    jobs = []
    for k, fmt in enumerate(FORMATS):
        kinds = list(CLASSES[fmt])
        finite = [c for c in kinds if c not in ("infinity", "nan")]
        dim = 48
        count = 96
        rows = {}
        for i in range(count):
            if i < 16:
                chosen = ["zero", "subnormal"]
            elif i < 32:
                chosen = ["largest"]
            elif i < 80:
                chosen = finite
            else:
                chosen = kinds
            rows[i] = class_row(s.rng, fmt, chosen, dim)

        def pick(lo, hi, n):
            return [int(x) for x in s.rng.integers(lo, hi, n)]

        bags = [pick(0, 16, 20), pick(0, 16, 3), pick(16, 32, 17), pick(16, 32, 2), pick(0, 80, 33),
                pick(32, 80, 16), pick(0, 96, 5), pick(80, 96, 2), pick(0, 96, 40), [0], [16], [80]]
        for pool, out_fmt in ((m.POOL_SUM, m.OUT_FP32), (m.POOL_SUM, m.OUT_FP16),
                              (m.POOL_WEIGHTED, m.OUT_BF16), (m.POOL_MEAN, OUTPUTS[k + 1])):
            job = s.job(bags=bags, dim=dim, rows=count, row_fmt=fmt, pool=pool, out_fmt=out_fmt,
                        stride=dim + 5, table_skew=int(s.rng.integers(0, 64)), log2_chunk=4)
            jobs.append(place_rows(s, job, rows))

        # Scale the classes by weights that give subnormal and infinite products
        scales = np.array([2.0 ** -120, -2.0 ** -140, 2.0 ** 120, -2.0 ** 120, 2.0 ** -100, 1.0], np.float32)
        positions = sum(len(bag) for bag in bags)
        weights = scales[s.rng.integers(0, len(scales), positions)]
        job = s.job(bags=bags, dim=dim, rows=count, row_fmt=fmt, pool=m.POOL_WEIGHTED, weights=weights,
                    out_fmt=m.OUT_FP32, stride=dim + 2, table_skew=int(s.rng.integers(0, 64)), log2_chunk=4)
        jobs.append(place_rows(s, job, rows))

        # Put every code on its own element, alone and against shifted copies of itself
        every = np.arange(256, dtype=np.uint8)
        table = {i: np.roll(every, 37 * i).tobytes() for i in range(4)}
        job = s.job(bags=[[0], [0, 1], [2, 3, 0], [3, 3]], dim=256, rows=4, row_fmt=fmt, stride=256 + 1,
                    table_skew=int(s.rng.integers(0, 64)), log2_chunk=4)
        jobs.append(place_rows(s, job, table))

        # Draw every code of the format at random
        jobs.append(s.job(bags=random_bags(s.rng, 8, 1, 6, 200), dim=100, rows=200, row_fmt=fmt,
                          values="every_code", log2_chunk=4))
    run_jobs(s, jobs)


def page_table(s, skew, **kw):
    """A job whose table starts skew bytes into a fresh 4 KB page."""
    s.alloc.next = (s.alloc.next + PAGE - 1) // PAGE * PAGE
    base = s.alloc.next + skew
    job = s.job(table_skew=skew, **kw)
    assert job.table_base == base, "table not placed at its page offset"
    return job


def crossing_rows(base, stride, size, rows):
    return [i for i in range(rows) if (base + i * stride) // PAGE != (base + i * stride + size - 1) // PAGE]


def dims(s):
    """D = 1 and 1,023 at odd byte addresses across 4 KB pages, and D = 1,024."""
    busy_memory(s)
    jobs = []
    for fmt in FORMATS:
        # Walk rows 4,097 bytes apart one byte a row over the end of a page
        jobs.append(page_table(s, PAGE - 4, bags=random_bags(s.rng, 16, 0, 12, 8), dim=1, rows=8,
                               row_fmt=fmt, stride=PAGE + 1, log2_chunk=4))

        # Lead bags with rows of 1,023 and 1,024 bytes that cross a page end at odd strides
        for dim, skew, pool, out_fmt in ((1023, 3001, m.POOL_SUM, m.OUT_FP32),
                                         (1024, 2047, m.POOL_MEAN, m.OUT_BF16)):
            rows = 40
            stride = dim + 3
            base = (s.alloc.next + PAGE - 1) // PAGE * PAGE + skew
            crossing = crossing_rows(base, stride, dim, rows)
            assert len(crossing) >= 4, f"too few D = {dim} rows over a page end"
            bags = [crossing[:3], [int(x) for x in s.rng.integers(0, rows, 9)], crossing[-2:] + [0],
                    [crossing[1]], [int(x) for x in s.rng.integers(0, rows, 17)]]
            jobs.append(page_table(s, skew, bags=bags, dim=dim, rows=rows, row_fmt=fmt, stride=stride,
                                   pool=pool, out_fmt=out_fmt, log2_chunk=4))
    run_jobs(s, jobs)


def chunks(s):
    """Bags of C and C + 1 indices at two chunk sizes, and a bag that spreads over every reducer."""
    busy_memory(s, tready=90)
    rows = 1024
    reducers = s.cfg["reducers"]
    jobs = []
    for k, fmt in enumerate(FORMATS):
        sizes = [16, 17, 1, 16, 0, 17]
        bags = [[int(i) for i in s.rng.integers(0, rows, n)] for n in sizes]
        jobs.append(s.job(bags=bags, dim=64, rows=rows, row_fmt=fmt, log2_chunk=4,
                          pool=[m.POOL_SUM, m.POOL_MAX][k]))
        sizes = [64, 65, 0, 64]
        bags = [[int(i) for i in s.rng.integers(0, rows, n)] for n in sizes]
        jobs.append(s.job(bags=bags, dim=33, rows=rows, row_fmt=fmt, log2_chunk=6,
                          pool=[m.POOL_WEIGHTED, m.POOL_MEAN][k]))

        # Spread two chunks a reducer and seven indices more
        big = [int(i) for i in s.rng.integers(0, rows, 16 * reducers * 2 + 7)]
        jobs.append(s.job(bags=[[1, 2, 3], big, [5], big[:40]], dim=64, rows=rows, row_fmt=fmt,
                          log2_chunk=4, out_fmt=OUTPUTS[k]))
    run_jobs(s, jobs)


def format_seven(s):
    """Row format 7 completes with a descriptor error between FP8 jobs on one ring."""
    busy_memory(s)
    rows = 64
    jobs = []
    for fmt in (m.ROW_E4M3, 7, m.ROW_E5M2, 7, 7, m.ROW_E4M3):
        jobs.append(s.job(bags=random_bags(s.rng, 4, 1, 6, rows), dim=24, rows=rows, row_fmt=fmt,
                          log2_chunk=4))
    run_jobs(s, jobs)
    expect = [m.ST_DESC if j.row_fmt == 7 else m.ST_OK for j in jobs]
    got = [m.evaluate(j, s.mem).status for j in jobs]
    assert got == expect, f"model statuses {got}, expected {expect}"


def train(s):
    """Forward FP8 jobs that write pooled rows across pages, backward jobs that carry the FP8 codes
    in their ignored row format field, and row format 7 on both kinds of job."""
    busy_memory(s)
    rows = 200
    jobs = []
    for k, fmt in enumerate(FORMATS):
        for dim in (1, 1023):
            bags = random_bags(s.rng, 6 if dim == 1 else 2, 0, 8, rows) + [[]]
            job = s.job(bags=bags, dim=dim, rows=rows, row_fmt=fmt, pool=POOLS[2 * k + (dim > 1)],
                        out_fmt=OUTPUTS[(k + dim) % 3], stride=dim + 3, table_skew=1, log2_chunk=4)
            size = dim * m.out_elem_bytes(job.out_fmt)
            job.out_stride = size + 1 if dim > 1 else PAGE + 1
            span = job.out_stride * (len(bags) - 1) + size
            job.out_base = s.alloc.alloc(span + 2 * PAGE, PAGE, PAGE - 3)
            jobs.append(job)
    table = bs.Table(s, rows=40, dim=33, stride=33 * 4 + 1, skew=5)
    for k, row_fmt in enumerate((m.ROW_E4M3, m.ROW_E5M2, 7)):
        jobs.append(bs.Job(s, random_bags(s.rng, 4, 1, 6, 40), 0, table=table,
                           optimizer=[bm.OPT_SGD, bm.OPT_ADAGRAD][k % 2], pool=m.POOL_SUM, log2_chunk=4,
                           desc_row_fmt=row_fmt))

    # Fail a forward and a backward job alike on row format 7
    jobs.append(s.job(bags=random_bags(s.rng, 3, 1, 5, rows), dim=8, rows=rows, row_fmt=7, log2_chunk=4))
    jobs.append(s.job(bags=random_bags(s.rng, 3, 1, 5, rows), dim=8, rows=rows, row_fmt=m.ROW_E5M2,
                      log2_chunk=4))
    s.check_ids()
    s.setup_ring(0, desc_size=len(jobs) + 1, cpl_size=len(jobs) + 1)
    results = s.submit(0, jobs)
    statuses = [r.status for r in results]
    expect = [m.ST_OK] * 6 + [m.ST_DESC, m.ST_DESC, m.ST_OK]
    assert statuses == expect, f"model statuses {statuses}, expected {expect}"
    s.expect_records(0, len(jobs))
    s.max_cycles = 1000000


TESTS = [
    dict(name="fp8_e4m3_modes", builds=BOTH, seed=801, build=modes(m.ROW_E4M3),
         doc="E4M3 rows under every pooling mode and output format"),
    dict(name="fp8_e5m2_modes", builds=BOTH, seed=802, build=modes(m.ROW_E5M2),
         doc="E5M2 rows under every pooling mode and output format"),
    dict(name="fp8_max_specials", builds=BOTH, seed=803, build=max_specials,
         doc="FP8 max and sum over NaN, infinities, 448 and -448"),
    dict(name="fp8_code_classes", builds=BOTH, seed=804, build=code_classes,
         doc="FP8 pooled sums over every code class, with weights that give subnormal and infinite products"),
    dict(name="fp8_dims", builds=BOTH, seed=805, build=dims,
         doc="FP8 rows of D = 1 and 1,023 across 4 KB pages, and D = 1,024"),
    dict(name="fp8_chunks", builds=BOTH, seed=806, build=chunks,
         doc="FP8 bags of C and C + 1 indices and a bag over every reducer"),
    dict(name="fp8_format_seven", builds=["default"], seed=807, build=format_seven,
         doc="row format 7 as a descriptor error between FP8 jobs"),
    dict(name="fp8_train", builds=["train"], seed=808, build=train,
         doc="FP8 forward jobs writing pooled rows, backward jobs with FP8 row format codes, code 7"),
]
