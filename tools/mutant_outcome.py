#!/usr/bin/env python3
"""Mutant test simulation outcome"""

import os
import re
import sys

ASSERTION = re.compile(r"^ERROR: (\S+):(\d+): \[ProcAssertFail\] (immediate|concurrent) assertion failed")
TAGGED = re.compile(r"^(?:ERROR|FATAL): (\S+):(\d+): \[([A-Za-z]\w*)\] (.*)$")
USER = re.compile(r"^(ERROR|FATAL): (\S+):(\d+): (.*)$")
TOOL_ERROR = re.compile(r"^(\S+):(\d+): error: (.*)$|^poppy: error: (.*)$")
SCOPE = re.compile(r"^\s+Time: (\d+)\s+Scope: (\S+)")


def read(path):
    try:
        with open(path, errors="replace") as f:
            return f.read()
    except OSError:
        return None


def first_tool_error(lines):
    for line in lines:
        if TOOL_ERROR.match(line):
            return line.strip()
    return "no error line"


def first_failure(lines):
    """Kind, place and message of the first failure line, or None."""
    for n, line in enumerate(lines):
        scope = SCOPE.match(lines[n + 1]) if n + 1 < len(lines) else None
        where = f" (time {scope.group(1)}, scope {scope.group(2)})" if scope else ""
        found = ASSERTION.match(line)
        if found:
            name = f" {scope.group(2)}" if scope else ""
            when = f" at time {scope.group(1)}" if scope else ""
            return "assertion", f"{found.group(1)}:{found.group(2)}", f"{found.group(3)} assertion{name} failed{when}"
        found = TAGGED.match(line)
        if found:
            return "unparsed", f"{found.group(1)}:{found.group(2)}", line.strip()
        found = USER.match(line)
        if found:
            kind = "error" if found.group(1) == "ERROR" else "fatal"
            return kind, f"{found.group(2)}:{found.group(3)}", found.group(4).strip() + where
        if TOOL_ERROR.match(line):
            return "unparsed", "-", line.strip()
    return None


def outcome(run):
    """Kind, place and message of one run."""
    log = read(os.path.join(run, "log"))
    status = read(os.path.join(run, "status"))
    code = read(os.path.join(run, "exit"))
    lines = (log or "").splitlines()

    # Leave out the last two lines of a run still going, which may be cut mid-line or lack the
    # scope line of an error
    if code is None:
        lines = lines[:-2]
    ends = (status or "").split("\n")
    first = ends[0].split()
    ended = ends[1].split() if len(ends) > 1 and ends[1].strip() else []
    if first[:1] == ["refused"]:
        return "refused", "-", first_tool_error(lines)
    failure = first_failure(lines)

    # Say how the run ended where it did not reach its own end
    if code is None:
        end = "cut", "-", "no exit code, so the run is still going or was stopped from outside"
    elif status is None:
        end = "unparsed", "-", f"exit code {code.strip()} and no end status: {first_tool_error(lines)}"
    elif not ended or int(code) >= 124:
        end = "cut", "-", f"exit code {code.strip()}, end status {' '.join(ended) or 'missing'}"
    elif ended[0] == "fault":
        end = "fault", "-", first_tool_error(lines)
    elif ended[0] not in ("finish", "fatal"):
        end = "unparsed", "-", f"end status {' '.join(ended)}"
    else:
        end = None

    # A check that failed before such an end still names the run, with a fault or an unread
    # end beside it
    if failure and failure[0] != "unparsed":
        if end and end[0] != "cut":
            return failure[0], failure[1], f"{failure[2]}; the run then ended as {end[0]}: {end[2]}"
        if code is not None and int(code) == 0:
            return "unparsed", "-", "exit code 0 after a failure line"
        return failure
    if end:
        return end
    if int(code) == 0:
        if first[:2] != ["ran", "0"]:
            return "unparsed", "-", f"exit code 0 with status {' '.join(first)}"
        return "pass", "-", "-"
    return failure or ("unparsed", "-", f"exit code {code.strip()} with no failure line")


def main():
    for run in sys.argv[1:]:
        print("\t".join((run,) + outcome(run)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
