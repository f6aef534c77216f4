#!/usr/bin/env python3
# Layout report of one or more builds

import re
import sys
from pathlib import Path

CORNERS = ("wc", "bc")
CHECKS = ("setup", "hold")
EQUIVALENCE_KEYS = ("netlist", "equivalence", "equivalence_exit", "equivalence_seconds")
SUMMARY_KEYS = ["cells", "macros", "core_area", "unrouted_nets"] + [
    f"{corner}_{check}_{kind}" for corner in CORNERS for check in CHECKS for kind in ("ws", "tns")
]


class ReportError(Exception):
    pass


def number(value):
    if not re.fullmatch(r"-?\d+(?:\.\d+)?", value):
        raise ValueError(value)
    return float(value)


def read_pairs(path, keys, required, convert):
    """Lines of a key and a value, each key known and each required key present."""
    if not path.is_file():
        raise ReportError(f"missing {path}")
    values = {}
    for line_number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        key, _, value = line.strip().partition(" ")
        try:
            if key not in keys or not value:
                raise ValueError(line)
            values[key] = convert(value)
        except ValueError:
            raise ReportError(f"{path}:{line_number}: unparsed line: {line!r}") from None
    missing = [key for key in required if key not in values]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return values


def count_drc(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("violation type:"):
            count += 1
        elif line and not line.startswith((" ", "\t")):
            raise ReportError(f"{path}:{number}: unparsed line: {line!r}")
    return count


def report(out_dir, signoff_dir):
    out_dir = Path(out_dir)
    found = sorted(out_dir.glob("reports/asap7/*/base"))
    if len(found) != 1:
        raise ReportError(f"{out_dir}: expected one report folder, found {len(found)}")
    reports = found[0]
    top = reports.parent.name
    print(f"report: {top} from {reports}")
    summary = read_pairs(reports / "6_summary.rpt", SUMMARY_KEYS, SUMMARY_KEYS, number)
    drc = count_drc(reports / "5_route_drc.rpt")
    equivalence = read_pairs(Path(signoff_dir) / "equivalence.txt", EQUIVALENCE_KEYS,
                             ("equivalence",), str)["equivalence"]

    rows = [
        ("cells", f"{summary['cells']:,.0f}"),
        ("core area (um2)", f"{summary['core_area']:,.0f}"),
        ("macros", f"{summary['macros']:.0f}"),
    ]
    for corner in CORNERS:
        for check in CHECKS:
            worst = summary[f"{corner}_{check}_ws"]
            total = summary[f"{corner}_{check}_tns"]
            rows.append((f"{corner.upper()} {check} WNS / TNS (ps)", f"{worst:.1f} / {total:.1f}"))
    rows += [
        ("unrouted nets", f"{summary['unrouted_nets']:.0f}"),
        ("router DRC violations", str(drc)),
        ("equivalence", equivalence),
    ]
    width = max(len(name) for name, _ in rows)
    for name, value in rows:
        print(f"  {name:<{width}}  {value}")

    failures = []
    for corner in CORNERS:
        for check in CHECKS:
            if summary[f"{corner}_{check}_ws"] < 0:
                failures.append(f"negative {check} slack at {corner.upper()}")
    if summary["unrouted_nets"] > 0:
        failures.append("unrouted nets")
    if drc > 0:
        failures.append("router DRC violations")
    if equivalence != "pass":
        failures.append("equivalence failed")
    for failure in failures:
        print(f"report: {top}: FAIL: {failure}")
    return not failures


def main(args):
    if not args or len(args) % 2:
        print("usage: report.py LAYOUT_DIR SIGNOFF_DIR [LAYOUT_DIR SIGNOFF_DIR ...]", file=sys.stderr)
        return 2
    passed = True
    for out_dir, signoff_dir in zip(args[::2], args[1::2]):
        try:
            passed &= report(out_dir, signoff_dir)
        except ReportError as error:
            print(f"report: FAIL: {error}")
            passed = False
    print("report: pass" if passed else "report: fail")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
