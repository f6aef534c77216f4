#!/usr/bin/env python3
"""Pick the coverage runs: a cheap set of runs that hits every point that all runs hit."""

import argparse
import glob
import itertools
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from summary import Excluder, cover_name, load_exclusions, parse, span_lines  # noqa: E402

COVER_FILES = {"dv/coverage/cover.sv", "dv/coverage/cover_train.sv",
               "dv/coverage/cover_cache.sv", "dv/coverage/cover_cache_internal.sv"}


def run_points(path, excluder):
    """The line, branch and cover points of one run, keyed as the summary counts them: all of
    them, and those that the run hit."""
    every = set()
    hit = set()
    for p in parse(path):
        file = os.path.normpath(p.get("f", ""))
        kind = p.get("t", "")
        keys = []
        if kind in ("user", "covergroup") and file in COVER_FILES:
            keys.append(("cover", cover_name(p)))
        elif file.startswith("rtl/") and kind in ("line", "branch"):
            line = int(p["l"])
            if excluder.match(file, line):
                continue
            for number in span_lines(p.get("S", "")) or [line]:
                if excluder.match(file, number) is None:
                    keys.append(("line", file, number))
            if kind == "branch":
                keys.append(("branch", file, line, p.get("n", ""), p.get("o", "")))
        every.update(keys)
        if p["count"] > 0:
            hit.update(keys)
    return every, hit


def run_seconds(run_dir):
    """Processor seconds of one simulation, from the simulator's closing report."""
    with open(os.path.join(run_dir, "verilator.log"), errors="replace") as f:
        found = re.findall(r"- Verilator: cpu ([0-9.]+) s", f.read())
    if not found:
        sys.exit(f"select: no processor time in {run_dir}/verilator.log")
    return float(found[-1])


def pick(candidates, runs, seconds, every):
    """Runs that hit every point, one or more on each build, by most new points per second."""
    chosen = []
    for build in sorted({build for _, build in candidates}):
        cheapest = min((run for run in candidates if run[1] == build), key=lambda run: seconds[run])
        chosen.append(cheapest)
    covered = set().union(*(runs[run] for run in chosen))
    while covered != every:
        best = max((run for run in candidates if run not in chosen),
                   key=lambda run: len(runs[run] - covered) / max(seconds[run], 0.1))
        chosen.append(best)
        covered |= runs[best]

    # Drop any run whose points the others hit, the longest first
    for run in sorted(chosen, key=lambda run: -seconds[run]):
        others = [other for other in chosen if other != run]
        same_build = any(other[1] == run[1] for other in others)
        if same_build and set().union(*(runs[other] for other in others)) == every:
            chosen = others
    return chosen


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cov_dir", help="folder of a full coverage run (make coverage COV_ALL=1)")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--out", default="dv/coverage/runs.txt")
    args = parser.parse_args()

    # Read the points and the run time of every run
    excluder = Excluder(load_exclusions(args.exclusions))
    seconds = {}
    points = {}
    runs = {}
    for data in sorted(glob.glob(os.path.join(args.cov_dir, "runs", "*", "coverage.dat"))):
        run_dir = os.path.dirname(data)
        test, _, build = os.path.basename(run_dir).partition(".")
        seconds[(test, build)] = run_seconds(run_dir)
        points[(test, build)], runs[(test, build)] = run_points(data, excluder)
        print(f"select: {test} on {build}, {len(runs[(test, build)])} points hit, "
              f"{seconds[(test, build)]:.1f} s", flush=True)
    if not runs:
        sys.exit("select: no coverage data")
    universe = set().union(*points.values())
    every = set().union(*runs.values())

    # Use as few builds as can hit every point without losing a point from the count, because
    # a build costs far more than the runs on it
    builds = sorted({build for _, build in runs})
    best = None
    for size in range(1, len(builds) + 1):
        for kept in itertools.combinations(builds, size):
            on_kept = [run for run in runs if run[1] in kept]
            if (set().union(*(points[run] for run in on_kept)) == universe
                    and set().union(*(runs[run] for run in on_kept)) == every):
                chosen = pick(on_kept, runs, seconds, every)
                cost = sum(seconds[run] for run in chosen)
                if best is None or cost < best[0]:
                    best = (cost, chosen)
        if best:
            break
    chosen = best[1]

    total = sum(seconds.values())
    kept = sum(seconds[run] for run in chosen)
    with open(args.out, "w") as f:
        f.write(f"# Coverage runs, generated by `python3 dv/coverage/select.py {os.path.relpath(args.cov_dir)}` "
                "after a full\n")
        f.write("# coverage run (make coverage COV_ALL=1). Do not edit by hand. These are the runs on the\n")
        f.write(f"# fewest builds that count all {len(universe)} points and hit the {len(every)} that all "
                f"{len(runs)} runs hit,\n# the cheapest found.\n")
        f.write("# test build simulation processor seconds\n")
        for test, build in sorted(chosen, key=lambda run: -seconds[run]):
            f.write(f"{test} {build} {seconds[(test, build)]:.0f}\n")
    print(f"select: {len(chosen)} of {len(runs)} runs, {kept:.0f} of {total:.0f} processor seconds, "
          f"all {len(every)} points")
    return 0


if __name__ == "__main__":
    sys.exit(main())
