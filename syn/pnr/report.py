#!/usr/bin/env python3
# Layout report of the units of one build

import argparse
import filecmp
import json
import math
import re
import sys
from pathlib import Path

CORNERS = ("wc", "bc")
CHECKS = ("setup", "hold")
RESET_CHECKS = ("recovery", "removal")
EQUIVALENCE_KEYS = ("netlist", "equivalence", "equivalence_exit", "equivalence_seconds")
SUMMARY_KEYS = ["cells", "flops", "macros", "core_area", "utilization", "unrouted_nets",
                "clock_period", "constraints_complete"] + [
    f"{corner}_{check}_{kind}" for corner in CORNERS for check in CHECKS for kind in ("ws", "tns")
] + ["reset_pins", "sync_clears"] + [
    f"{corner}_{check}_{kind}" for corner in CORNERS for check in RESET_CHECKS
    for kind in ("pins", "ws")
]
SYNTH_KEYS = ("cells", "registers", "slack", "passed")
CONSTRAINTS = Path(__file__).resolve().parents[1] / "constraints.sdc"

# A slack this large in ps means that no path was timed
UNTIMED_SLACK = 1e6


class ReportError(Exception):
    pass


def number(value):
    if not re.fullmatch(r"-?\d+(?:\.\d+)?", value):
        raise ValueError(value)
    return float(value)


def negative(value):
    """Below zero, or a negative value rounded to -0.00."""
    return math.copysign(1.0, value) < 0


def stated_period():
    """Clock period of the constraints, in ps."""
    found = re.findall(r"^set clock_period (\d+)$", CONSTRAINTS.read_text(), re.MULTILINE)
    if len(found) != 1:
        raise SystemExit(f"report: no single clock period in {CONSTRAINTS}")
    return float(found[0])


def number_or_none(value):
    """A slack, or none where no pin has the check."""
    return None if value == "none" else number(value)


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
            if key not in keys or not value or key in values:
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
    for line_number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("violation type:"):
            count += 1
        elif line and not line.startswith((" ", "\t")):
            raise ReportError(f"{path}:{line_number}: unparsed line: {line!r}")
    return count


def router_drc(path):
    """Violations that the router counted after its last pass, from the flow's metrics."""
    if not path.is_file():
        raise ReportError(f"missing {path}")
    try:
        return float(json.loads(path.read_text())["detailedroute__route__drc_errors"])
    except (ValueError, KeyError, TypeError):
        raise ReportError(f"{path}: no violation count of the router") from None


def read_unit(name, out_dir, signoff_dir):
    out_dir = Path(out_dir)
    top = f"cur_unit_{name}"
    found = sorted(out_dir.glob("reports/asap7/*/base"))
    if len(found) != 1 or found[0].parent.name != top:
        raise ReportError(f"{out_dir}: expected the one report folder of {top}, found "
                          f"{', '.join(path.parent.name for path in found) or 'none'}")
    reports = found[0]
    unit = read_pairs(reports / "6_summary.rpt", SUMMARY_KEYS, SUMMARY_KEYS, number_or_none)
    for key, value in unit.items():
        if value is None and not key.endswith(tuple(f"_{check}_ws" for check in RESET_CHECKS)):
            raise ReportError(f"{reports / '6_summary.rpt'}: no value for {key}")
    unit["drc"] = count_drc(reports / "5_route_drc.rpt")
    unit["router_drc"] = router_drc(out_dir / "logs/asap7" / top / "base/5_2_route.json")

    # Take the proof only of this unit's routed netlist, copied from the flow's final netlist
    routed = out_dir.resolve() / f"{top}_routed.v"
    final = out_dir / "results/asap7" / top / "base/6_final.v"
    record = read_pairs(Path(signoff_dir) / "equivalence.txt", EQUIVALENCE_KEYS,
                        EQUIVALENCE_KEYS, str)
    if Path(record["netlist"]).resolve() != routed:
        raise ReportError(f"{signoff_dir}: proof of {record['netlist']}, not of {routed}")
    if not routed.is_file() or not final.is_file() or not filecmp.cmp(routed, final, shallow=False):
        raise ReportError(f"{routed} is missing or differs from {final}")
    unit["equivalence"] = record["equivalence"]
    if record["equivalence"] == "pass" and record["equivalence_exit"] != "0":
        unit["equivalence"] = f"pass with exit {record['equivalence_exit']}"
    return unit


def slack_failures(worst, check, corner):
    if negative(worst):
        return [f"negative {check} slack at {corner.upper()}"]
    if worst >= UNTIMED_SLACK:
        return [f"no {check} path timed at {corner.upper()}"]
    return []


def failures_of(unit, period):
    failures = []
    if unit["clock_period"] != period:
        failures.append(f"clock period {unit['clock_period']:g} ps, not {period:g} ps")
    if unit["constraints_complete"] != 1:
        failures.append("a port without its delays, a register without a clock or an untimed "
                        "endpoint (6_check_setup.rpt)")
    for corner in CORNERS:
        for check in CHECKS:
            failures += slack_failures(unit[f"{corner}_{check}_ws"], check, corner)
    # Every driven set and clear pin is checked, but the synchronizer's own clears
    expected = unit["reset_pins"] - unit["sync_clears"]
    for corner in CORNERS:
        for check in RESET_CHECKS:
            pins = unit[f"{corner}_{check}_pins"]
            worst = unit[f"{corner}_{check}_ws"]
            if pins != expected:
                failures.append(f"{check} checked on {pins:.0f} of {expected:.0f} reset pins "
                                f"at {corner.upper()}")
            elif worst is None and expected > 0:
                failures.append(f"no {check} slack at {corner.upper()}")
            elif worst is not None:
                failures += slack_failures(worst, check, corner)
    if unit["unrouted_nets"] > 0:
        failures.append("unrouted nets")
    if unit["drc"] > 0 or unit["router_drc"] > 0:
        failures.append("router DRC violations")
    if unit["drc"] != unit["router_drc"]:
        failures.append(f"{unit['drc']} violations in the DRC report against the router's "
                        f"{unit['router_drc']:.0f}")
    if unit["equivalence"] != "pass":
        failures.append(f"equivalence {unit['equivalence']}")
    return failures


def slack(unit, corner, check):
    return f"{unit[f'{corner}_{check}_ws']:.1f} / {unit[f'{corner}_{check}_tns']:.1f}"


def reset_slack(unit, corner):
    figures = []
    for check in RESET_CHECKS:
        worst = unit[f"{corner}_{check}_ws"]
        figures.append("none" if worst is None else f"{worst:.1f}")
    return " / ".join(figures)


def main(argv):
    parser = argparse.ArgumentParser(description="Layout report of the units of one build")
    parser.add_argument("--build", required=True)
    parser.add_argument("--synth", required=True, help="summary of the build's synthesis")
    parser.add_argument("units", nargs="+", help="UNIT LAYOUT_DIR SIGNOFF_DIR, repeated")
    args = parser.parse_args(argv)
    if len(args.units) % 3:
        parser.error("units come as UNIT LAYOUT_DIR SIGNOFF_DIR")

    header = ["unit", "cells", "flops", "macros", "util %", "WC setup WNS / TNS",
              "WC hold WNS / TNS", "BC setup WNS / TNS", "BC hold WNS / TNS", "WC recovery / removal",
              "BC recovery / removal", "reset pins", "unrouted",
              "DRC", "equivalence"]
    rows = []
    problems = []
    total_cells = 0
    period = stated_period()
    for name, out_dir, signoff_dir in zip(args.units[::3], args.units[1::3], args.units[2::3]):
        print(f"report: reading {name} from {out_dir}")
        try:
            unit = read_unit(name, out_dir, signoff_dir)
        except ReportError as error:
            problems.append(f"{name}: {error}")
            rows.append([name] + ["missing"] * (len(header) - 1))
            continue
        total_cells += unit["cells"]
        rows.append([
            name, f"{unit['cells']:,.0f}", f"{unit['flops']:,.0f}", f"{unit['macros']:.0f}",
            f"{unit['utilization']:.1f}", slack(unit, "wc", "setup"), slack(unit, "wc", "hold"),
            slack(unit, "bc", "setup"), slack(unit, "bc", "hold"),
            reset_slack(unit, "wc"), reset_slack(unit, "bc"),
            f"{unit['reset_pins']:.0f} ({unit['sync_clears']:.0f} cut)",
            f"{unit['unrouted_nets']:.0f}", str(unit["drc"]), unit["equivalence"]])
        problems += [f"{name}: {failure}" for failure in failures_of(unit, period)]

    # Print the table with every column as wide as its longest entry
    widths = [max(len(row[column]) for row in rows + [header]) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(entry.ljust(width) for entry, width in zip(row, widths)).rstrip())

    # Set the units' cells beside the synthesis of the whole build
    try:
        synth = read_pairs(Path(args.synth), SYNTH_KEYS, SYNTH_KEYS, number)
        print(f"report: {args.build}: units {total_cells:,.0f} cells after layout, "
              f"whole build {synth['cells']:,.0f} cells and {synth['slack']:+.0f} ps of slack "
              f"after synthesis")
        if synth["passed"] != 1:
            problems.append(f"{args.build}: synthesis of the whole build did not pass")
        elif negative(synth["slack"]):
            problems.append(f"{args.build}: synthesis of the whole build misses the clock")
    except ReportError as error:
        problems.append(f"{args.build}: synthesis of the whole build: {error}")

    for problem in problems:
        print(f"report: FAIL: {problem}")
    print("report: pass" if not problems else "report: fail")
    return 0 if not problems else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
