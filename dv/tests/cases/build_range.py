# Inference builds at the corners of the parameter range, compared with the default build

from scenario import busy_memory, random_bags, run_jobs

CORNERS = ["default", "two_ports", "two_reducers", "three_reducers", "twelve_reducers",
           "sixteen_reducers", "reads64", "reads128"]


def build_range(s):
    # Mixed bag sizes and chunk counts, padding, unaligned rows and a dimension past one line
    busy_memory(s)
    rows = 600
    jobs = [s.job(bags=random_bags(s.rng, 24, 0, 70, rows, pad=9, pad_frac=0.1), dim=int(d),
                  rows=rows, pad_index=9, log2_chunk=4, stride=4 * int(d) + 5, table_skew=7)
            for d in (3, 100)]
    run_jobs(s, jobs)


TESTS = [
    dict(name="build_range", builds=CORNERS, seed=81, build=build_range, compare_builds=True,
         doc="two jobs compared bit for bit between the default build and the range corners"),
]
