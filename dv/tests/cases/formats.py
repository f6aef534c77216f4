# Row formats, pooling modes and output formats

import numpy as np

import sls_model as m
from scenario import busy_memory, random_bags, run_jobs

BOTH = ["default", "reduced"]


def row_formats(s):
    busy_memory(s)
    jobs = []
    for fmt in (m.ROW_FP16, m.ROW_BF16, m.ROW_INT8, m.ROW_INT4):
        for dim in (1, 63, 130):
            rows = 300
            stride = m.row_bytes(fmt, dim) + int(s.rng.integers(0, 9))
            jobs.append(s.job(bags=random_bags(s.rng, 6, 0, 40, rows), dim=dim, rows=rows,
                              row_fmt=fmt, stride=stride, table_skew=int(s.rng.integers(0, 64)),
                              log2_chunk=4))
    run_jobs(s, jobs)


def pool_modes(s):
    busy_memory(s)
    rows = 400
    pad = 9
    jobs = []
    for pool in (m.POOL_WEIGHTED, m.POOL_MEAN, m.POOL_MAX):
        bags = random_bags(s.rng, 10, 0, 50, rows, pad=pad, pad_frac=0.2)
        bags += [[pad, pad], [rows + 1, 3], [rows + 2]]
        jobs.append(s.job(bags=bags, dim=37, rows=rows, pool=pool, pad_index=pad, log2_chunk=4,
                          row_fmt=int(s.rng.choice([m.ROW_FP32, m.ROW_FP16]))))
    run_jobs(s, jobs)


def out_formats(s):
    busy_memory(s)
    rows = 200
    jobs = []
    for fmt in (m.OUT_BF16, m.OUT_FP16):
        for dim in (1, 32, 33, 700):
            jobs.append(s.job(bags=random_bags(s.rng, 4, 0, 20, rows), dim=dim, rows=rows,
                              out_fmt=fmt, log2_chunk=5))
    run_jobs(s, jobs)


def special_values(s):
    """NaN payloads, infinities, signed zeros and subnormals in every mode."""
    busy_memory(s)
    rows = 16
    specials = np.array([0x7F800001, 0xFFBFFFFF, 0x7F800000, 0xFF800000, 0x80000000, 0x00000000,
                         0x00000001, 0x807FFFFF, 0x7F7FFFFF, 0x477FF000], np.uint32)
    jobs = []
    for pool in (m.POOL_SUM, m.POOL_MAX, m.POOL_MEAN):
        for out in (m.OUT_FP32, m.OUT_FP16, m.OUT_BF16):
            job = s.job(bags=[[0], [1], [0, 1], [2, 3, 4], [5, 4], [4], list(range(rows))],
                        dim=len(specials), rows=rows, pool=pool, out_fmt=out, log2_chunk=4)
            table = [np.roll(specials, k) for k in range(rows)]
            for i, row in enumerate(table):
                s.mem.write(job.table_base + i * job.stride, row.astype(np.uint32).tobytes())
            job.place = _place_without_table(job)
            jobs.append(job)
    run_jobs(s, jobs)


def _place_without_table(job):
    original = job.place

    def place(mem, table_rows=None):
        saved = {}
        for i in set(job.flat):
            addr = job.table_base + i * job.stride
            saved[addr] = mem.read(addr, job.row_len)
        original(mem, table_rows)
        for addr, raw in saved.items():
            mem.write(addr, raw)
    return place


TESTS = [
    dict(name="fmt_rows", builds=BOTH, seed=31, build=row_formats,
         doc="FP16, BF16, INT8 and INT4 rows at odd strides"),
    dict(name="fmt_pool_modes", builds=BOTH, seed=32, build=pool_modes,
         doc="weighted sum, mean and max with padding and zeroed rows"),
    dict(name="fmt_outputs", builds=BOTH, seed=33, build=out_formats,
         doc="BF16 and FP16 output with TKEEP on the last beat"),
    dict(name="fmt_special_values", builds=["default"], seed=34, build=special_values,
         doc="NaN payloads, infinities, signed zeros and subnormals in sum, max and mean"),
]
