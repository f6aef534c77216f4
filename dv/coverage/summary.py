#!/usr/bin/env python3
"""Line, branch and cover point summary of a merged Verilator coverage file."""

import argparse
import fnmatch
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def parse(path):
    """Coverage points as dicts of their fields, with the count."""
    points = []
    with open(path, encoding="utf-8", errors="replace") as f:
        for line in f:
            if not line.startswith("C '"):
                continue
            body, _, count = line.rstrip("\n").rpartition(" ")
            fields = {}
            for item in body[3:-1].split("\x01"):
                if "\x02" in item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            fields["count"] = int(count)
            points.append(fields)
    return points


def load_waivers(path):
    """Cover point waivers, one a line: the point's name, a bar and the reason."""
    waivers = {}
    with open(path) as f:
        for number, line in enumerate(f, 1):
            if not line.strip() or line.startswith("#"):
                continue
            name, _, reason = line.partition("|")
            if not reason.strip():
                raise SystemExit(f"{path}:{number}: waiver without a reason")
            waivers[name.strip()] = reason.strip()
    return waivers


def load_exclusions(path):
    """Rules of the form '<kind> <argument> | <reason>'; a rule without a reason is an error."""
    rules = []
    with open(path) as f:
        for number, line in enumerate(f, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            rule, _, reason = line.partition("|")
            kind, _, arg = rule.strip().partition(" ")
            if not reason.strip():
                raise SystemExit(f"{path}:{number}: exclusion without a reason")
            if kind not in ("region", "function", "line", "match"):
                raise SystemExit(f"{path}:{number}: unknown exclusion kind '{kind}'")
            rules.append(dict(kind=kind, arg=arg.strip(), reason=reason.strip(), hits=0, where=number))
    return rules


def region_lines(text, directive):
    """Line numbers inside every `directive ... `endif block, nesting aware."""
    inside = set()
    depth = 0
    for number, line in enumerate(text.splitlines(), 1):
        stripped = line.strip()
        if depth == 0:
            if stripped.startswith(directive):
                depth = 1
                inside.add(number)
            continue
        inside.add(number)
        if re.match(r"`if(n)?def\b", stripped):
            depth += 1
        elif stripped.startswith("`endif"):
            depth -= 1
    return inside


def function_lines(text, name):
    """Line numbers of the body of every function called name."""
    inside = set()
    active = False
    for number, line in enumerate(text.splitlines(), 1):
        if not active and re.search(r"\bfunction\b.*\b" + re.escape(name) + r"\s*\(", line):
            active = True
        if active:
            inside.add(number)
            if re.search(r"\bendfunction\b", line):
                active = False
    return inside


class Excluder:
    def __init__(self, rules):
        self.rules = rules
        self.sources = {}

    def source(self, path):
        if path not in self.sources:
            with open(os.path.join(ROOT, path)) as f:
                text = f.read()
            regions = {}
            for rule in self.rules:
                if rule["kind"] == "region":
                    regions[rule["arg"]] = region_lines(text, rule["arg"])
                if rule["kind"] == "function":
                    file_glob, _, name = rule["arg"].partition(" ")
                    regions[rule["arg"]] = (function_lines(text, name)
                                            if fnmatch.fnmatch(path, file_glob) else set())
            self.sources[path] = (text.splitlines(), regions)
        return self.sources[path]

    def match(self, path, line):
        lines, regions = self.source(path)
        for rule in self.rules:
            kind, arg = rule["kind"], rule["arg"]
            if kind in ("region", "function") and line in regions[arg]:
                return rule
            if kind == "line":
                file_glob, _, number = arg.rpartition(":")
                if fnmatch.fnmatch(path, file_glob) and str(line) == number:
                    return rule
            if kind == "match":
                file_glob, _, pattern = arg.partition(" ")
                text = lines[line - 1] if 0 < line <= len(lines) else ""
                if fnmatch.fnmatch(path, file_glob) and re.search(pattern, text):
                    return rule
        return None


def span_lines(span):
    """Line numbers of a span such as '12-14,20'."""
    numbers = []
    for part in filter(None, span.split(",")):
        first, _, last = part.partition("-")
        numbers.extend(range(int(first), int(last or first) + 1))
    return numbers


def cover_name(point):
    """Test plan cover point name without its instance path, so that every port's copy counts as one."""
    name = re.sub(r"^.*?u_cover\.", "", point.get("h", "?"))
    name = re.sub(r"^.*?u_cover_cache\.", "cache.", name)
    return re.sub(r"__BRA__(\w+?)__KET____DOT__", r"[\1].", name)


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("coverage", help="merged coverage data file")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-file", action="append",
                        help="file of test plan cover points (repeatable); both tops and the cache by default")
    parser.add_argument("--min-line", type=float, default=90.0)
    parser.add_argument("--min-branch", type=float, default=90.0)
    parser.add_argument("--missed", help="write uncovered RTL points to this file")
    parser.add_argument("--waivers", help="cover points that may stay unhit, each with a reason")
    parser.add_argument("--part", action="store_true",
                        help="the data holds one variant only, so a waiver of a point it lacks is no error")
    args = parser.parse_args()
    cover_files = {os.path.normpath(f) for f in
                   (args.cover_file or ["dv/coverage/cover.sv", "dv/coverage/cover_train.sv",
                                        "dv/coverage/cover_cache.sv",
                                        "dv/coverage/cover_cache_internal.sv"])}

    rules = load_exclusions(args.exclusions)
    excluder = Excluder(rules)
    points = parse(args.coverage)

    # Merge instances and builds: a point is hit if any instance hit it
    merged = {}
    covers = {}
    cover_counts = dict.fromkeys(cover_files, 0)
    for p in points:
        path = os.path.normpath(p.get("f", ""))
        kind = p.get("t", "")
        if kind in ("user", "covergroup") and path in cover_files:
            cover_counts[path] += 1
            name = cover_name(p)
            covers[name] = covers.get(name, 0) + p["count"]
            continue
        if not path.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        key = (path, int(p["l"]), p.get("n", ""), kind, p.get("o", ""), p.get("S", ""))
        merged[key] = merged.get(key, 0) + p["count"]

    # Lines: every source line that a block or a branch arm spans, hit when any of them ran
    lines = {}
    branches = {}
    excluded = 0
    for (path, line, column, kind, label, span), count in merged.items():
        rule = excluder.match(path, line)
        if rule:
            rule["hits"] += 1
            excluded += 1
            continue
        for number in span_lines(span) or [line]:
            if excluder.match(path, number) is None:
                lines[(path, number)] = lines.get((path, number), False) or count > 0
        if kind == "branch":
            branches[(path, line, column, label)] = count > 0

    units = {}
    for (path, _), hit in lines.items():
        u = units.setdefault(unit_of(path), [0, 0, 0, 0])
        u[0] += hit
        u[1] += 1
    for (path, *_), hit in branches.items():
        u = units.setdefault(unit_of(path), [0, 0, 0, 0])
        u[2] += hit
        u[3] += 1

    print(f"{'unit':10s} {'lines':>16s} {'branches':>16s}")
    total = [0, 0, 0, 0]
    for name in sorted(units):
        u = units[name]
        total = [a + b for a, b in zip(total, u)]
        print(f"{name:10s} {u[0]:6d}/{u[1]:<6d}{percent(u[0], u[1]):5.1f}% "
              f"{u[2]:6d}/{u[3]:<6d}{percent(u[2], u[3]):5.1f}%")
    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])
    print(f"{'total':10s} {total[0]:6d}/{total[1]:<6d}{line_pct:5.1f}% "
          f"{total[2]:6d}/{total[3]:<6d}{branch_pct:5.1f}%")

    # Files, with those below the line or branch floor marked
    files = {}
    for (path, _), hit in lines.items():
        f = files.setdefault(path, [0, 0, 0, 0])
        f[0] += hit
        f[1] += 1
    for (path, *_), hit in branches.items():
        f = files.setdefault(path, [0, 0, 0, 0])
        f[2] += hit
        f[3] += 1
    print()
    print(f"{'file':40s} {'lines':>16s} {'branches':>16s}")
    for path in sorted(files):
        f = files[path]
        low = (percent(f[0], f[1]) < args.min_line or percent(f[2], f[3]) < args.min_branch)
        print(f"{path:40s} {f[0]:6d}/{f[1]:<6d}{percent(f[0], f[1]):5.1f}% "
              f"{f[2]:6d}/{f[3]:<6d}{percent(f[2], f[3]):5.1f}%{'  below' if low else ''}")
    print()

    print(f"excluded points: {excluded}")
    for rule in rules:
        print(f"  {rule['hits']:5d}  {rule['kind']} {rule['arg']}: {rule['reason']}")

    if args.missed:
        with open(args.missed, "w") as f:
            for (path, line), hit in sorted(lines.items()):
                if not hit:
                    f.write(f"line   {path}:{line}\n")
            for (path, line, column, label), hit in sorted(branches.items()):
                if not hit:
                    f.write(f"branch {path}:{line} {label}\n")

    # Test plan cover points
    hit = sum(1 for c in covers.values() if c > 0)
    print(f"cover points: {hit}/{len(covers)} hit")
    for name in sorted(covers):
        if covers[name] == 0:
            print(f"  missed {name}")

    status = 0
    if not covers:
        print("FAIL: no cover points in the coverage data")
        status = 1
    for path, count in sorted(cover_counts.items()):
        if count == 0:
            print(f"FAIL: no cover points of {path} in the coverage data")
            status = 1
    waivers = load_waivers(args.waivers) if args.waivers else {}
    for name in sorted(waivers):
        if covers.get(name) == 0:
            print(f"  waived {name}: {waivers[name]}")

    # Refuse a stale waiver, so that the list holds only points that stay unhit
    for name in sorted(waivers):
        if name not in covers:
            if args.part:
                print(f"  waiver of {name} not checked, because this data holds no such point")
                continue
            print(f"FAIL: waiver of {name}, which is no cover point in the coverage data")
            status = 1
        elif covers[name] > 0:
            print(f"FAIL: waiver of {name}, which was hit {covers[name]} times and must be removed")
            status = 1
    missed = sum(1 for name, c in covers.items() if c == 0 and name not in waivers)
    if missed:
        print(f"FAIL: {missed} test plan cover points missed")
        status = 1
    if line_pct < args.min_line:
        print(f"FAIL: line coverage {line_pct:.1f}% below {args.min_line:.0f}%")
        status = 1
    if branch_pct < args.min_branch:
        print(f"FAIL: branch coverage {branch_pct:.1f}% below {args.min_branch:.0f}%")
        status = 1
    if total[1] == 0:
        print("FAIL: no RTL lines in the coverage data")
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
