# One bag of 2^24 indices through the whole engine

import sls_model as m

LATENCY = 100


def deep_bag(log2_length):
    def build(s):
        rows = 256
        length = 1 << log2_length
        s.memory_timing(LATENCY, LATENCY, 0, 0, 0)
        s.tready(100)
        s.setup_ring(0, desc_size=2, cpl_size=2)
        bag = s.rng.integers(0, rows, length).tolist()
        job = s.job(bags=[bag], dim=8, rows=rows, log2_chunk=12)

        # Every row is one beat, and each port keeps at most its reads in flight for the latency
        beats = m.row_beats(job)
        reads = s.cfg["reads"] * s.cfg["ports"]
        expected = int(beats / min(s.cfg["ports"], reads / LATENCY))
        s.metrics["deep_bag_cycles"] = dict(label=f"bag of {length} indices", op="report")
        s.notes.append(f"{beats} row beats, at least {expected} cycles")
        s.cmd("MARK")
        s.submit(0, [job])
        s.expect_records(0, 1, limit=4 * expected + 100000)
        s.cmd("ELAPSED", "deep_bag_cycles")
        s.check_stream_done()
        s.max_cycles = 4 * expected + 200000
        s.progress = max(expected // 100, 10000)
    return build


TESTS = [
    dict(name="deep_bag_top", builds=["smallest"], seed=61, build=deep_bag(24), outside_ci=True,
         timeout=6 * 3600, doc="one bag of 2^24 indices at C = 4,096 on the smallest build"),
    dict(name="deep_bag_top_trial", builds=["smallest"], seed=62, build=deep_bag(16),
         outside_ci=True, doc="one bag of 2^16 indices at C = 4,096 on the smallest build"),
]
