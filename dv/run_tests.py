#!/usr/bin/env python3
"""Curassow-SLS test runner: unit tests and top-level tests against the reference model."""

import argparse
import concurrent.futures
import glob
import importlib.util
import json
import os
import re
import shlex
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

import scenario  # noqa: E402

BUILD_DIR = os.environ.get("CUR_BUILD_DIR", os.path.join(ROOT, "build", "dv"))
CASES_DIR = os.path.join(ROOT, "dv", "tests", "cases")
KNOWN_ISSUES = os.path.join(ROOT, "dv", "tests", "known_issues.txt")
RTL_LIST = os.environ.get("CUR_RTL_LIST", os.path.join("rtl", "cur_sls_infer.f"))
TRAIN_RTL_LIST = os.environ.get("CUR_TRAIN_RTL_LIST", os.path.join("rtl", "cur_sls_train.f"))
TB_LIST = os.path.join("dv", "tb", "tb.f")
GLS_TB_LIST = os.path.join("dv", "gls", "tb_gls.f")
TOP = "tb_top"
SIM_TIMEOUT = int(os.environ.get("CUR_SIM_TIMEOUT", "1800"))

# Gate-level runs: the netlist and the cell models that replace the RTL
NETLIST = None
CELL_MODELS = []


def simulator_command(files, defines, plusargs, seed, workdir, extra=""):
    """The one place that names the simulator: the CUR_SIM template from the environment."""
    template = os.environ.get("CUR_SIM")
    if not template:
        raise RuntimeError("CUR_SIM is not set (simulator command template with "
                           "{files} {top} {defines} {plusargs} {seed} {workdir}, "
                           "where {files} is one file list)")
    plus = " ".join(plusargs)
    if extra:
        plus = plus + " " + extra
    return template.format(files=files, top=TOP, defines=defines, plusargs=plus,
                           seed=seed, workdir=workdir)


def load_cases():
    tests = []
    for path in sorted(glob.glob(os.path.join(CASES_DIR, "*.py"))):
        name = os.path.splitext(os.path.basename(path))[0]
        spec = importlib.util.spec_from_file_location(f"cases_{name}", path)
        module = importlib.util.module_from_spec(spec)
        spec.loader.exec_module(module)
        tests.extend(getattr(module, "TESTS", []))
    return tests


def load_known_issues():
    known = {}
    if os.path.exists(KNOWN_ISSUES):
        with open(KNOWN_ISSUES) as f:
            for line in f:
                line = line.strip()
                if line and not line.startswith("#"):
                    name, _, reason = line.partition(" ")
                    known[name] = reason.strip()
    return known


def first_failure(text):
    """The first error of a log with the two lines after it."""
    lines = text.splitlines()
    for n, line in enumerate(lines):
        if re.match(r"^(ERROR|Error|%Error|FATAL|TB FAIL)", line) or re.search(r":\d+: error:", line):
            return " | ".join(x.strip() for x in lines[n:n + 3] if "Time:" not in x)
    return ""


def run_sim(test, build, seed, log):
    """Generate the images, simulate, and return (ok, message, metrics, workdir)."""
    workdir = os.path.join(BUILD_DIR, f"{test['name']}.{build}")
    os.makedirs(workdir, exist_ok=True)
    scn = scenario.Scenario(seed, build)
    test["build"](scn)
    scn.finish(workdir)
    rel = os.path.relpath(workdir, ROOT)
    plusargs = [f"+mem={rel}/mem.hex", f"+prog={rel}/program.txt", f"+expect={rel}/expect.txt",
                f"+out={rel}/out.txt", f"+max_cycles={scn.max_cycles}", f"+imgdir={rel}"]
    training = scenario.BUILDS[build].get("training", False)
    extra = ""
    if test.get("random_init"):
        dut = "cur_sls_train" if training else "cur_sls_infer"
        extra = os.environ.get("CUR_SIM_RANDOM_INIT", "").format(seed=seed, dut=dut)
        if not extra:
            return False, "CUR_SIM_RANDOM_INIT is not set", {}, workdir
    # One file list for the design and the testbench
    files = f"{rel}/files.f"
    with open(os.path.join(workdir, "files.f"), "w") as f:
        if NETLIST:
            f.write(f"-f {GLS_TB_LIST}\n{NETLIST}\n")
            f.write("".join(f"{path}\n" for path in CELL_MODELS))
        else:
            f.write(f"-f {TRAIN_RTL_LIST if training else RTL_LIST}\n-f {TB_LIST}\n")
    defines = f"+define+CUR_CFG={scenario.BUILDS[build]['define']}"
    if training:
        defines += " +define+CUR_TRAIN"
    if NETLIST:
        defines += f" +define+CUR_GLS_TOP=cur_build_{build}"
    try:
        cmd = simulator_command(files, defines, plusargs, seed, rel, extra)
    except RuntimeError as exc:
        return False, str(exc), {}, workdir
    log(f"  {test['name']} [{build}] seed {seed}: simulating")
    start = time.time()
    with open(os.path.join(workdir, "sim.log"), "w") as out:
        out.write(cmd + "\n")
        out.flush()
        try:
            proc = subprocess.run(cmd, shell=True, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=SIM_TIMEOUT)
            code = proc.returncode
        except subprocess.TimeoutExpired:
            return False, f"simulator timed out after {SIM_TIMEOUT} s", {}, workdir
    with open(os.path.join(workdir, "sim.log")) as f:
        text = f.read()
    metrics = {k: int(v) for k, v in re.findall(r"^METRIC (\w+) (\d+)", text, re.M)}
    passed = re.search(r"^TB PASS", text, re.M) is not None
    elapsed = time.time() - start
    metrics["wall_seconds"] = int(round(elapsed))
    end = re.search(r"^TB (?:PASS|FAIL).*?(\d+) cycles", text, re.M)
    if end:
        metrics["cycles"] = int(end.group(1))

    # A gate-level run passes only if the X check saw the cycles after reset
    if NETLIST and passed and metrics.get("x_check_cycles", 0) == 0:
        return False, f"no cycle checked for X ({elapsed:.0f} s, log {rel}/sim.log)", metrics, workdir
    if code != 0 or not passed:
        detail = first_failure(text) or f"exit code {code}, no pass line"
        return False, f"{detail} ({elapsed:.0f} s, log {rel}/sim.log)", metrics, workdir
    with open(os.path.join(workdir, "meta.json")) as f:
        meta = json.load(f)
    message = f"{elapsed:.0f} s"
    for name, spec in meta["metrics"].items():
        if name not in metrics:
            return False, f"metric {name} not reported", metrics, workdir
        value = metrics[name]
        unit = spec.get("unit", "cycles")
        if spec["op"] == "report":
            message += f"; {spec['label']}: {value} {unit}"
            continue
        if spec["op"] == "==":
            if value != spec["limit"]:
                return False, message + f"; {spec['label']}: {value}, expected {spec['limit']}", metrics, workdir
            continue
        message += f"; {spec['label']}: {value} {unit}, requirement {spec['op']} {spec['limit']}"
        if not (value >= spec["limit"] if spec["op"] == ">=" else value <= spec["limit"]):
            return False, message + " (missed)", metrics, workdir
    return True, message, metrics, workdir


def run_test(test, builds, log, records=None):
    results = []
    for build in builds:
        ok, msg, metrics, workdir = run_sim(test, build, test["seed"], log)
        results.append((build, ok, msg, workdir))
        if records is not None:
            records.append(dict(test=test["name"], build=build, passed=ok, message=msg,
                                cycles=metrics.get("cycles"), seconds=metrics.get("wall_seconds"),
                                x_check_cycles=metrics.get("x_check_cycles")))
    ok = all(r[1] for r in results)
    msg = "; ".join(f"{b}: {m}" for b, _, m, _ in results)

    # Identical output on every build
    if ok and test.get("compare_builds") and len(results) > 1:
        # The training variant compares the lines it changed in memory, the inference variant its stream
        outs = []
        image = os.path.exists(os.path.join(results[0][3], "image.txt"))
        for _, _, _, workdir in results:
            with open(os.path.join(workdir, "image.txt" if image else "out.txt")) as f:
                outs.append(f.read())
        what = "memory lines" if image else "beats"
        if any(o != outs[0] for o in outs[1:]):
            ok = False
            msg += f"; {what} differ between builds"
        else:
            msg += f"; {outs[0].count(chr(10))} {what} identical across builds"
    return ok, msg


def run_unit(script, log):
    log(f"  {script}: running")
    proc = subprocess.run(["bash", script], cwd=ROOT, stdout=subprocess.PIPE,
                          stderr=subprocess.STDOUT, text=True)
    tail = proc.stdout.strip().splitlines()[-1:] or ["no output"]
    return proc.returncode == 0, tail[0]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", action="store_true", help="list the tests and exit")
    parser.add_argument("--only", action="append", help="run only this test (repeatable)")
    parser.add_argument("--build", action="append", choices=sorted(scenario.BUILDS),
                        help="run top-level tests on this build only")
    parser.add_argument("--no-unit", action="store_true", help="skip the unit tests")
    parser.add_argument("--seed", type=int, help="run the top-level tests with this seed instead of their own")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("CUR_JOBS", "0")) or
                        os.cpu_count() or 2)
    parser.add_argument("--netlist", help="run the gate-level tests on this netlist instead of the RTL")
    parser.add_argument("--cells", nargs="*", default=[], help="cell models of a gate-level run")
    parser.add_argument("--record", help="write each top-level result to this JSON file")
    args = parser.parse_args()

    tests = load_cases()

    # Run a netlist from X with the cell models, on the gate-level tests only
    global NETLIST, CELL_MODELS
    if args.netlist:
        missing = [p for p in [args.netlist] + args.cells if not os.path.isfile(p)]
        if missing or not args.cells:
            print(f"gate-level run: missing {', '.join(missing) or 'cell models'}")
            return 1
        NETLIST = os.path.abspath(args.netlist)
        CELL_MODELS = [os.path.abspath(p) for p in args.cells]
        tests = [t for t in tests if t.get("gate_level")]
        args.no_unit = True
    units = sorted(glob.glob(os.path.join("dv", "unit", "*", "run.sh"), root_dir=ROOT))
    if args.list:
        for t in tests:
            print(f"{t['name']:32s} {','.join(t['builds']):28s} {t['doc']}")
        for u in units:
            print(f"{u}")
        return 0

    selected = [t for t in tests if not args.only or t["name"] in args.only]
    if args.only:
        missing = set(args.only) - {t["name"] for t in tests} - set(units) - {"model_selfcheck"}
        if missing:
            print(f"unknown test: {', '.join(sorted(missing))}")
            return 2
        units = [u for u in units if u in args.only]
    if args.no_unit:
        units = []
    known = load_known_issues()
    lock = threading.Lock()

    def log(msg):
        with lock:
            print(msg, flush=True)

    jobs = []
    for t in selected:
        builds = [b for b in t["builds"] if not args.build or b in args.build]
        if args.seed is not None:
            t = dict(t, seed=args.seed)
        if builds:
            jobs.append((t, builds))
    if NETLIST and not jobs:
        log("gate-level run: no gate-level test for this build")
        return 1
    log(f"running {len(units)} unit tests and {len(jobs)} top-level tests, {args.jobs} at a time")
    os.makedirs(BUILD_DIR, exist_ok=True)

    results = []

    # Reference model against SoftFloat and a scalar float32 loop
    if not NETLIST and (not args.only or "model_selfcheck" in args.only):
        log("  model_selfcheck: running")
        proc = subprocess.run([sys.executable, os.path.join(ROOT, "dv", "model", "test_model.py")],
                              cwd=os.path.join(ROOT, "dv", "model"), stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, text=True)
        tail = (proc.stdout.strip().splitlines() or ["no output"])[-1]
        results.append(("model_selfcheck", proc.returncode == 0, tail))
        log(f"{'PASS' if proc.returncode == 0 else 'FAIL'} model_selfcheck: {tail}")

    for u in units:
        ok, msg = run_unit(u, log)
        results.append((u, ok, msg))
        log(f"{'PASS' if ok else 'FAIL'} {u}: {msg}")

    records = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_test, t, b, log, records): t for t, b in jobs}
        for fut in concurrent.futures.as_completed(futures):
            t = futures[fut]
            try:
                ok, msg = fut.result()
            except Exception as exc:  # a crash in generation is a failure
                ok, msg = False, f"{type(exc).__name__}: {exc}"
            results.append((t["name"], ok, msg))
            log(f"{'PASS' if ok else 'FAIL'} {t['name']}: {msg}")

    if args.record:
        with open(args.record, "w") as f:
            json.dump(records, f, indent=1)

    passed = sum(1 for _, ok, _ in results if ok)
    failed = [(n, m) for n, ok, m in results if not ok and n not in known]
    waived = [(n, m) for n, ok, m in results if not ok and n in known]
    for name, _ in waived:
        log(f"known issue {name}: {known[name]}")
    log(f"{len(waived)} known issues failed")
    log(f"{passed} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
