# Counterexamples of the ordering models, repeated at the top level

import sls_model as m
from scenario import random_bags

BOTH = ["default", "reduced"]


def run_checked(s, jobs):
    s.check_ids()
    s.setup_ring(0, desc_size=len(jobs) + 1, cpl_size=len(jobs) + 1)
    res = s.submit(0, jobs)
    s.expect_records(0, len(jobs))
    s.check_stream_done()
    return res


def drain_before_admission(s):
    # Short memory latency so that a chunk drains as early as it can after its admission
    s.memory_timing(100, 110, 0, 0, 0)
    rows = 64
    jobs = [s.job(bags=[random_bags(s.rng, 1, 33, 48, rows)[0]] * 3, dim=8, rows=rows, log2_chunk=4)
            for _ in range(3)]
    run_checked(s, jobs)


def skip_before_fetch(s):
    # Bag 0 of two chunks aborts in its first chunk while bag 1 is still being admitted
    s.memory_timing(100, 600, 10, 10, 10)
    rows = 100
    bag0 = random_bags(s.rng, 1, 20, 30, rows)[0]
    bag0[2] = rows + 7
    bag1 = random_bags(s.rng, 1, 5, 15, rows)[0]
    job = s.job(bags=[bag0, bag1], dim=16, rows=rows, log2_chunk=4, bounds_abort=True)
    nxt = s.job(bags=random_bags(s.rng, 6, 1, 40, rows), dim=16, rows=rows, log2_chunk=4)
    res = run_checked(s, [job, nxt])
    assert res[0].status == m.ST_OUT_OF_RANGE and len(res[0].bags) == 0


def stop_after_completion(s):
    # A one-chunk job aborts, completes, and its job slot is taken again at once
    s.memory_timing(100, 150, 0, 0, 0)
    rows = 50
    jobs = []
    for _ in range(6):
        jobs.append(s.job(bags=[[1, rows + 1, 2]], dim=8, rows=rows, log2_chunk=4, bounds_abort=True))
        jobs.append(s.job(bags=random_bags(s.rng, 3, 1, 20, rows), dim=8, rows=rows, log2_chunk=4))
    res = run_checked(s, jobs)
    for r in res[0::2]:
        assert r.status == m.ST_OUT_OF_RANGE and len(r.bags) == 0


def skip_release_deadlock(s):
    # Skipped chunks hold first blocks while the next job's chunks wait for the cap
    s.memory_timing(300, 600, 10, 10, 10)
    rows = 200
    bag0 = random_bags(s.rng, 1, 4, 12, rows)[0]
    bag0[1] = rows + 3
    later = random_bags(s.rng, 40, 17, 32, rows)
    job = s.job(bags=[bag0] + later, dim=16, rows=rows, log2_chunk=4, bounds_abort=True)
    nxt = s.job(bags=random_bags(s.rng, 60, 17, 48, rows), dim=16, rows=rows, log2_chunk=4)
    res = run_checked(s, [job, nxt])
    assert res[0].status == m.ST_OUT_OF_RANGE and len(res[0].bags) == 0


TESTS = [
    dict(name="drain_before_admission", builds=BOTH, seed=61, build=drain_before_admission,
         doc="a chunk drains as early as it can after admission (ordering model case)"),
    dict(name="skip_before_fetch", builds=BOTH, seed=62, build=skip_before_fetch,
         doc="an abort in bag 0 skips bag 1 while it is being fetched (ordering model case)"),
    dict(name="stop_after_completion", builds=BOTH, seed=63, build=stop_after_completion,
         doc="aborting one-chunk jobs whose slots are reused at once (ordering model case)"),
    dict(name="skip_release_deadlock", builds=BOTH, seed=64, build=skip_release_deadlock,
         doc="skipped chunks hold index blocks while the next job waits (ordering model case)"),
]
