#!/usr/bin/env python3
"""Curassow-SLS test runner: unit tests and top-level tests against the reference model."""

import argparse
import glob
import importlib.util
import json
import os
import re
import shlex
import shutil
import signal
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
TIMES = os.path.join(ROOT, "dv", "tests", "run_times.txt")
TOP = "tb_top"

# Every simulation ends at its own cycle watchdog. The wall-clock limit only catches a
# simulator that stops making progress, and it always counts as a failure.
WALL_LIMIT = int(os.environ.get("CUR_WALL_LIMIT", "1800"))

# Seconds assumed for a run missing from the times table, so that it starts early
DEFAULT_SECONDS = 120

# Gate-level runs: the netlist and the cell models that replace the RTL
NETLIST = None
CELL_MODELS = []

# Results of the top-level runs, for --record
RECORDS = []

# Groups whose images were built again after the simulator marked them slow
SLOW_GROUPS = []


def simulator_command(files, defines, plusargs, seed, workdir, cache, extra=""):
    """The one place that names the simulator: the CUR_SIM template from the environment."""
    template = os.environ.get("CUR_SIM")
    if not template:
        raise RuntimeError("CUR_SIM is not set (simulator command template with "
                           "{files} {top} {defines} {plusargs} {seed} {workdir} {cache}, "
                           "where {files} is one file list)")
    plus = " ".join(plusargs)
    if extra:
        plus = plus + " " + extra
    return template.format(files=files, top=TOP, defines=defines, plusargs=plus,
                           seed=seed, workdir=workdir, cache=cache)


def cache_dir(group):
    """Folder where the simulator keeps the compiled images of one group of runs between runs."""
    path = os.path.relpath(os.path.join(BUILD_DIR, "cache", group), ROOT)
    os.makedirs(os.path.join(ROOT, path), exist_ok=True)
    return path


def image_group(build, random_init):
    """Name of the runs that share one compiled image."""
    return build + (".random_init" if random_init else "") + (".gls" if NETLIST else "")


def drop_images(group, log):
    """Delete a group's images once its runs are done, when CUR_DROP_IMAGES is set.

    CI sets it, because the images of a full test stage took 5.1 GB of disk and no run needs them
    after the stage. Elsewhere they are kept to save the compile of the next run.
    """
    if os.environ.get("CUR_DROP_IMAGES") != "1":
        return
    path = os.path.join(BUILD_DIR, "cache", group)
    size = sum(os.path.getsize(os.path.join(folder, name))
               for folder, _, names in os.walk(path) for name in names)
    shutil.rmtree(path, ignore_errors=True)
    log(f"  images of {group} deleted ({size / 1e6:.0f} MB)")


def drop_slow_images(group, log):
    """Delete a group's images if the simulator has marked them for its slower form; True if so.

    Every later run of a marked image takes about twice the processor time, so the whole image
    goes and the group's next run builds it again. CUR_SIM_SLOW_MARK is the marker's file pattern.
    """
    pattern = os.environ.get("CUR_SIM_SLOW_MARK")
    path = os.path.join(BUILD_DIR, "cache", group)
    if not pattern or not glob.glob(os.path.join(path, pattern)):
        return False
    shutil.rmtree(path, ignore_errors=True)
    os.makedirs(path, exist_ok=True)
    SLOW_GROUPS.append(group)
    log(f"  images of {group} were marked for the slower form; deleted, so the next run builds them again")
    return True


def load_times():
    """Processor seconds of each earlier run, by test and build, to start the longest runs first."""
    times = {}
    if os.path.exists(TIMES):
        with open(TIMES) as f:
            for line in f:
                fields = line.split()
                if len(fields) == 3 and not line.startswith("#"):
                    times[(fields[0], fields[1])] = float(fields[2])
    return times


def write_times(path, measured, command):
    with open(path, "w") as f:
        f.write("# Processor seconds (user and system) of each run of the test stage, by test and build.\n"
                f"# Written by {command}\n"
                "# The runner starts the longest runs first. Columns: test, build, seconds.\n")
        for name, build, seconds in sorted(measured):
            f.write(f"{name} {build} {seconds:.0f}\n")


def times_from_log(log_path, out_path, keep=False):
    """Write the times table from the result lines of a test log; return the number of bad lines."""
    measured = []
    bad = 0
    with open(log_path) as f:
        lines = f.read().splitlines()
    for line in lines:
        result = re.match(r"^(PASS|FAIL) (\S+): (.*)$", line)
        if not result:
            continue
        name, rest = result.group(2), result.group(3)

        # Take the unit scripts and the model check as one run each
        if name.endswith("run.sh") or name == "model_selfcheck":
            cpu = re.search(r"\((\d+) s, (\d+) s CPU", rest)
            if cpu:
                measured.append((name, "-", int(cpu.group(2))))
            else:
                print(f"no processor time: {line}")
                bad += 1
            continue

        # Take each build of a top-level test
        found = 0
        for part in rest.split("; "):
            run = re.match(r"^(\w+): .*?(\d+) s, (\d+) s CPU", part)
            if run and run.group(1) in scenario.BUILDS:
                measured.append((name, run.group(1), int(run.group(3))))
                found += 1
        if not found:
            print(f"no processor time: {line}")
            bad += 1
    if not measured:
        print(f"no result lines in {log_path}")
        return 1

    # Keep the earlier time of each run of the suite that the log lacks
    kept = []
    if keep:
        logged = {(name, build) for name, build, _ in measured}
        suite = {(t["name"], b) for t in load_cases() if not t.get("outside_ci") for b in t["builds"]}
        suite |= {(u, "-") for u in glob.glob(os.path.join("dv", "unit", "*", "run.sh"), root_dir=ROOT)}
        suite.add(("model_selfcheck", "-"))
        for (name, build), seconds in load_times().items():
            if (name, build) in suite and (name, build) not in logged:
                kept.append((name, build, seconds))
    source = os.path.relpath(os.path.abspath(log_path), ROOT)
    if kept:
        note = f"{source} --keep-times, keeping the earlier time of each run that the log lacks ({len(kept)} in all)."
    else:
        note = f"{source}, from the test log of a full CI run."
    write_times(out_path, measured + kept, "dv/run_tests.py --times-from-log " + note)
    print(f"{len(measured)} runs written to {os.path.relpath(out_path, ROOT)} and {len(kept)} kept, "
          f"{bad} result lines without a time")
    return bad


def resources():
    """Free disk of the build folder and available memory, for the lines after a failure."""
    free = shutil.disk_usage(BUILD_DIR).free // 2**20
    available = "unknown"
    with open("/proc/meminfo") as f:
        for line in f:
            if line.startswith("MemAvailable:"):
                available = int(line.split()[1]) // 1024
    return f"{free} MB free disk, {available} MB available memory"


def process_tree(root):
    """A process and all of its descendants, read from /proc."""
    children = {}
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat") as f:
                parent = int(f.read().rsplit(")", 1)[1].split()[1])
        except (OSError, IndexError, ValueError):
            continue
        children.setdefault(parent, []).append(int(entry))
    found, todo = [], [root]
    while todo:
        pid = todo.pop()
        found.append(pid)
        todo.extend(children.get(pid, []))
    return found


def stop_tree(root):
    """Kill a run with every process that it started.

    A wrapper script killed alone leaves its simulator running. Stop the whole tree first, so that
    no process can start another between the listing and the kill.
    """
    for sig in (signal.SIGSTOP, signal.SIGKILL):
        for pid in process_tree(root):
            try:
                os.kill(pid, sig)
            except ProcessLookupError:
                pass


def run_command(cmd, log_path, env=None, cwd=ROOT, limit=WALL_LIMIT):
    """Run one shell command with its output in a log; return (exit code, wall s, CPU s)."""
    start = time.time()
    with open(log_path, "a") as out:
        # Stay in the runner's process group, so that a stop of the runner stops every run
        proc = subprocess.Popen(f"exec {cmd}", shell=True, cwd=cwd, stdout=out,
                                stderr=subprocess.STDOUT, env=env)
        timer = threading.Timer(limit, stop_tree, args=(proc.pid,))
        timer.start()
        _, status, usage = os.wait4(proc.pid, 0)
        timer.cancel()
        proc.returncode = os.waitstatus_to_exitcode(status)
    wall = time.time() - start
    cpu = usage.ru_utime + usage.ru_stime
    if wall >= limit:
        return None, wall, cpu
    return proc.returncode, wall, cpu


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
        if re.match(r"^(ERROR|Error|%Error|FATAL|TB FAIL)", line) or \
                re.search(r":\d+: error:|Killed|No space left|internal compiler error|fatal error", line):
            return " | ".join(x.strip() for x in lines[n:n + 3] if "Time:" not in x)
    return ""


def build_files(build):
    """One file list a build, at a fixed path, so that every test of the build shares its image."""
    training = scenario.BUILDS[build].get("training", False)
    path = os.path.join(BUILD_DIR, "files", f"{build}{'.gls' if NETLIST else ''}.f")
    os.makedirs(os.path.dirname(path), exist_ok=True)
    if NETLIST:
        text = f"-f {GLS_TB_LIST}\n{NETLIST}\n" + "".join(f"{cell}\n" for cell in CELL_MODELS)
    else:
        text = f"-f {TRAIN_RTL_LIST if training else RTL_LIST}\n-f {TB_LIST}\n"
    if not os.path.exists(path) or open(path).read() != text:
        with open(path, "w") as f:
            f.write(text)
    return os.path.relpath(path, ROOT)


def run_sim(test, build, seed, log):
    """Generate the images, simulate, and return (ok, message, workdir, wall s, CPU s)."""
    workdir = os.path.join(BUILD_DIR, f"{test['name']}.{build}")
    os.makedirs(workdir, exist_ok=True)
    scn = scenario.Scenario(seed, build)
    test["build"](scn)
    scn.finish(workdir)
    rel = os.path.relpath(workdir, ROOT)
    plusargs = [f"+mem={rel}/mem.hex", f"+prog={rel}/program.txt", f"+expect={rel}/expect.txt",
                f"+out={rel}/out.txt", f"+max_cycles={scn.max_cycles}", f"+imgdir={rel}"]
    if scn.progress:
        plusargs.append(f"+progress={scn.progress}")
    training = scenario.BUILDS[build].get("training", False)
    extra = ""
    if test.get("random_init"):
        dut = "cur_sls_train" if training else "cur_sls_infer"
        extra = os.environ.get("CUR_SIM_RANDOM_INIT", "").format(seed=seed, dut=dut)
        if not extra:
            return False, "CUR_SIM_RANDOM_INIT is not set", workdir, 0, 0
    defines = f"+define+CUR_CFG={scenario.BUILDS[build]['define']}"
    if training:
        defines += " +define+CUR_TRAIN"
    if NETLIST:
        defines += f" +define+CUR_GLS_TOP=cur_build_{build}"
    try:
        cache = cache_dir(image_group(build, test.get("random_init")))
        cmd = simulator_command(build_files(build), defines, plusargs, seed, rel, cache, extra)
    except RuntimeError as exc:
        return False, str(exc), workdir, 0, 0
    log(f"  {test['name']} [{build}] seed {seed}: simulating")
    log_path = os.path.join(workdir, "sim.log")
    with open(log_path, "w") as out:
        out.write(cmd + "\n")
    limit = test.get("timeout", WALL_LIMIT)
    code, wall, cpu = run_command(cmd, log_path, limit=limit)
    with open(log_path) as f:
        text = f.read()
    times = f"{wall:.0f} s, {cpu:.0f} s CPU"
    if code is None:
        return False, f"stopped at the wall-clock limit of {limit} s before the cycle watchdog " \
                      f"(log {rel}/sim.log)", workdir, wall, cpu
    metrics = {k: int(v) for k, v in re.findall(r"^METRIC (\w+) (\d+)", text, re.M)}
    passed = re.search(r"^TB PASS", text, re.M) is not None
    end = re.search(r"^TB (?:PASS|FAIL).*?(\d+) cycles", text, re.M)
    RECORDS.append(dict(test=test["name"], build=build, passed=passed and code == 0,
                        cycles=int(end.group(1)) if end else None, seconds=int(round(wall)),
                        x_check_cycles=metrics.get("x_check_cycles")))

    # A gate-level run passes only if the X check saw the cycles after reset
    if NETLIST and passed and metrics.get("x_check_cycles", 0) == 0:
        RECORDS[-1]["passed"] = False
        return False, f"no cycle checked for X ({times}, log {rel}/sim.log)", workdir, wall, cpu
    if code != 0 or not passed:
        detail = first_failure(text) or f"exit code {code}, no pass line"
        return False, f"{detail} ({times}, log {rel}/sim.log)", workdir, wall, cpu
    with open(os.path.join(workdir, "meta.json")) as f:
        meta = json.load(f)
    message = times
    ok = True
    for name, spec in meta["metrics"].items():
        if name not in metrics:
            return False, f"metric {name} not reported", workdir, wall, cpu
        value = metrics[name]
        unit = spec.get("unit", "cycles")
        if spec["op"] == "report":
            message += f"; {spec['label']}: {value} {unit}"
            continue
        if spec["op"] == "==":
            if value != spec["limit"]:
                return False, message + f"; {spec['label']}: {value}, expected {spec['limit']}", \
                    workdir, wall, cpu
            continue
        message += f"; {spec['label']}: {value} {unit}, requirement {spec['op']} {spec['limit']}"
        # Report every metric of a test, including those after a miss
        if not (value >= spec["limit"] if spec["op"] == ">=" else value <= spec["limit"]):
            message += " (missed)"
            ok = False
    return ok, message, workdir, wall, cpu


def compare_builds(results):
    """Identical output on every build: (ok, message) over the (build, ok, message, workdir) list."""
    # The training variant compares the lines it changed in memory, the inference variant its stream
    outs = []
    image = os.path.exists(os.path.join(results[0][3], "image.txt"))
    for _, _, _, workdir in results:
        with open(os.path.join(workdir, "image.txt" if image else "out.txt")) as f:
            outs.append(f.read())
    what = "memory lines" if image else "beats"
    if any(o != outs[0] for o in outs[1:]):
        return False, f"{what} differ between builds"
    return True, f"{outs[0].count(chr(10))} {what} identical across builds"


def run_unit(script, log):
    """Run one unit test script; return (ok, message, wall s, CPU s)."""
    log(f"  {script}: running")
    log_path = os.path.join(BUILD_DIR, "unit", script.split(os.sep)[-2] + ".log")
    os.makedirs(os.path.dirname(log_path), exist_ok=True)
    open(log_path, "w").close()
    group = "unit." + script.split(os.sep)[-2]
    env = dict(os.environ, CUR_SIM_CACHE=cache_dir(group), CUR_WALL_LIMIT=str(WALL_LIMIT))
    code, wall, cpu = run_command(f"bash {script}", log_path, env)
    drop_images(group, log)
    with open(log_path) as f:
        text = f.read()
    tail = (text.strip().splitlines() or ["no output"])[-1]
    if code is None:
        return False, f"stopped at the wall-clock limit of {WALL_LIMIT} s", wall, cpu
    if code != 0:
        detail = first_failure(text)
        if detail and detail not in tail:
            tail = f"{detail} | {tail}"
    return code == 0, f"{tail} ({wall:.0f} s, {cpu:.0f} s CPU)", wall, cpu


class Scheduler:
    """Longest first on a fixed number of workers, each compiled image built once.

    The runs of one group (a build, with the same simulator options) wait until the shortest of
    them has run alone and left its image in the cache. That first run is ranked by the longest
    run of its group.
    """

    def __init__(self, jobs, group_done=None, group_slow=None):
        self.jobs = jobs
        self.group_done = group_done
        self.group_slow = group_slow
        self.cond = threading.Condition()
        self.pending = []
        self.running = 0
        self.warm = set()
        self.warming = set()
        self.left = {}
        self.crashed = []

    def add(self, name, cost, group, action):
        self.pending.append(dict(name=name, cost=cost, group=group, action=action))
        self.left[group] = self.left.get(group, 0) + 1

    def _next(self):
        best, best_key = None, None
        groups = {}
        for item in self.pending:
            if item["group"] is not None:
                groups.setdefault(item["group"], []).append(item)
        for item in self.pending:
            group = item["group"]
            if group is None or group in self.warm:
                key = item["cost"]
            elif group in self.warming:
                continue
            else:
                members = groups[group]
                if item is not min(members, key=lambda x: x["cost"]):
                    continue
                key = max(x["cost"] for x in members)
            if best is None or key > best_key:
                best, best_key = item, key
        return best

    def _work(self, item):
        try:
            item["action"]()
        except Exception as exc:  # a crash in the runner is a failure of the item
            self.crashed.append((item["name"], f"{type(exc).__name__}: {exc}"))
        finally:
            with self.cond:
                self.running -= 1
                self.left[item["group"]] -= 1
                finished = item["group"] is not None and not self.left[item["group"]]
                if item["group"] is not None:
                    self.warming.discard(item["group"])

                    # Let the next run of a group whose image was dropped build it alone
                    if self.group_slow and self.group_slow(item["group"]):
                        self.warm.discard(item["group"])
                    else:
                        self.warm.add(item["group"])
                self.cond.notify_all()
            if finished and self.group_done:
                self.group_done(item["group"])

    def allowed(self):
        """Jobs allowed now: more when CI hands this stage the cores of a stage that ended."""
        path = os.environ.get("CUR_JOBS_FILE")
        if path:
            try:
                with open(path) as f:
                    return max(self.jobs, int(f.read().strip()))
            except (OSError, ValueError):
                pass
        return self.jobs

    def run(self):
        threads = []
        with self.cond:
            while self.pending or self.running:
                item = self._next() if self.running < self.allowed() else None
                if item is None:
                    # Look again after a while, because CI may raise the job count meanwhile
                    self.cond.wait(timeout=10)
                    continue
                self.pending.remove(item)
                self.running += 1
                if item["group"] is not None and item["group"] not in self.warm:
                    self.warming.add(item["group"])
                thread = threading.Thread(target=self._work, args=(item,))
                thread.start()
                threads.append(thread)
        for thread in threads:
            thread.join()


def default_jobs():
    """One simulation per core that this process may run on."""
    if os.environ.get("CUR_JOBS"):
        return int(os.environ["CUR_JOBS"])
    try:
        return max(1, len(os.sched_getaffinity(0)))
    except AttributeError:
        return os.cpu_count() or 2


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", action="store_true", help="list the tests and exit")
    parser.add_argument("--only", action="append", help="run only this test (repeatable)")
    parser.add_argument("--build", action="append", choices=sorted(scenario.BUILDS),
                        help="run top-level tests on this build only")
    parser.add_argument("--no-unit", action="store_true", help="skip the unit tests")
    parser.add_argument("--outside-ci", action="store_true",
                        help="also list and run the long tests that CI leaves out")
    parser.add_argument("--seed", type=int, help="run the top-level tests with this seed instead of their own")
    parser.add_argument("--jobs", type=int, default=default_jobs(),
                        help="simulations at a time (default: the cores this process may use)")
    parser.add_argument("--write-times", metavar="FILE",
                        help="write the processor time of every run to FILE, in the form of the times table")
    parser.add_argument("--times-from-log", metavar="LOG",
                        help="write the times table (or --write-times FILE) from the result lines of a test log, "
                             "and exit")
    parser.add_argument("--keep-times", action="store_true",
                        help="with --times-from-log, keep the earlier time of each run that the log lacks")
    parser.add_argument("--netlist", help="run the gate-level tests on this netlist instead of the RTL")
    parser.add_argument("--cells", nargs="*", default=[], help="cell models of a gate-level run")
    parser.add_argument("--record", help="write each top-level result to this JSON file")
    args = parser.parse_args()

    if args.times_from_log:
        return 1 if times_from_log(args.times_from_log, args.write_times or TIMES, args.keep_times) else 0

    tests = [t for t in load_cases() if args.outside_ci or not t.get("outside_ci")]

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
    times = load_times()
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
    log(f"running {len(units)} unit tests and {len(jobs)} top-level tests, {args.jobs} at a time")
    os.makedirs(BUILD_DIR, exist_ok=True)

    results = []
    measured = []
    scheduler = Scheduler(args.jobs, group_done=lambda group: drop_images(group, log),
                          group_slow=lambda group: drop_slow_images(group, log))

    def report(name, ok, msg):
        with lock:
            results.append((name, ok, msg))
        log(f"{'PASS' if ok else 'FAIL'} {name}: {msg}")
        if not ok:
            log(f"  {resources()}")

    # Reference model against SoftFloat and a scalar float32 loop
    def model_selfcheck():
        log("  model_selfcheck: running")
        log_path = os.path.join(BUILD_DIR, "model_selfcheck.log")
        open(log_path, "w").close()
        code, wall, cpu = run_command(f"{shlex.quote(sys.executable)} test_model.py", log_path,
                                      cwd=os.path.join(ROOT, "dv", "model"))
        with open(log_path) as f:
            tail = (f.read().strip().splitlines() or ["no output"])[-1]
        measured.append(("model_selfcheck", "-", wall, cpu))
        report("model_selfcheck", code == 0, f"{tail} ({wall:.0f} s, {cpu:.0f} s CPU)")

    if not NETLIST and (not args.only or "model_selfcheck" in args.only):
        scheduler.add("model_selfcheck", times.get(("model_selfcheck", "-"), DEFAULT_SECONDS), None,
                      model_selfcheck)

    for u in units:
        def unit(u=u):
            ok, msg, wall, cpu = run_unit(u, log)
            measured.append((u, "-", wall, cpu))
            report(u, ok, msg)
        scheduler.add(u, times.get((u, "-"), DEFAULT_SECONDS), None, unit)

    # One item per test and build; the last build of a test to finish reports the test
    for t, builds in jobs:
        state = dict(left=len(builds), results={})

        def one(t=t, build=None, builds=builds, state=state):
            try:
                ok, msg, workdir, wall, cpu = run_sim(t, build, t["seed"], log)
                measured.append((t["name"], build, wall, cpu))
            except Exception as exc:  # a crash in generation is a failure
                ok, msg, workdir = False, f"{type(exc).__name__}: {exc}", None
            with lock:
                state["results"][build] = (build, ok, msg, workdir)
                state["left"] -= 1
                last = state["left"] == 0
            if not last:
                return
            ordered = [state["results"][b] for b in builds]
            ok = all(r[1] for r in ordered)
            msg = "; ".join(f"{b}: {m}" for b, _, m, _ in ordered)
            if ok and t.get("compare_builds") and len(ordered) > 1:
                same, note = compare_builds(ordered)
                ok = same
                msg += f"; {note}"
            report(t["name"], ok, msg)

        for build in builds:
            cost = times.get((t["name"], build), DEFAULT_SECONDS)
            scheduler.add(t["name"], cost, image_group(build, t.get("random_init")),
                          lambda build=build, one=one: one(build=build))

    start = time.time()
    scheduler.run()
    wall = time.time() - start

    # Count a run that crashed the runner, and a test that never reported, as failures
    for name, msg in scheduler.crashed:
        report(name, False, msg)
    reported = {n for n, _, _ in results}
    for name in [t["name"] for t, _ in jobs] + units:
        if name not in reported:
            report(name, False, "no result")

    # Times table, longest first
    measured.sort(key=lambda x: -x[2])
    cpu_total = sum(x[3] for x in measured)
    if args.write_times:
        write_times(args.write_times, [(name, build, cpu) for name, build, _, cpu in measured],
                    "dv/run_tests.py --write-times after a run of the test stage.")
    log(f"{len(measured)} runs in {wall:.0f} s, {cpu_total:.0f} s of CPU; longest:")
    for name, build, seconds, cpu in measured[:10]:
        log(f"  {seconds:6.0f} s {cpu:6.0f} s CPU  {name} {build}")

    if args.record:
        with open(args.record, "w") as f:
            json.dump(RECORDS, f, indent=1)

    log(f"groups whose images were built again after the simulator marked them slow: {len(SLOW_GROUPS)}"
        + (f" ({', '.join(SLOW_GROUPS)})" if SLOW_GROUPS else ""))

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
