#!/usr/bin/env python3
"""Planted faults in the cache model"""

import pathlib
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
SOURCE = ROOT / "model" / "cache.m"
BUILD = ROOT / "build" / "model" / "planted"
LIMIT = 600

# Each fault is a name, the rule it breaks, whether it can lead to wrong data and the exact text
# it replaces
FAULTS = [
    ("fill_owner", "a beat fills any pending line of its address", True, [
        ("& lines[w].tag = reads[r].addr & lines[w].owner = r;",
         "& lines[w].tag = reads[r].addr;"),
    ]),
    ("snoop_at_response", "the snoop runs when the write is issued", True, [
        ("    write.snooped := snooped;\n    writes := writes + 1;\n",
         "    write.snooped := snooped;\n    writes := writes + 1;\n"
         "    if snooped then\n      snoop(a);\n    end;\n"),
        ("begin\n  snoop(write.addr);\n  write.phase := SNOOPED;",
         "begin\n  write.phase := SNOOPED;"),
    ]),
    ("queued_hit_victim", "victims ignore the queued-hit count", True, [
        ("  return l.state = INVALID & l.queued = 0;", "  return l.state = INVALID;"),
        ("!view[w].pinned & view[w].queued = 0;", "!view[w].pinned;"),
    ]),
    ("queued_hit_invalidated", "an invalid way is reused while hits are queued on it", True, [
        ("  return l.state = INVALID & l.queued = 0;", "  return l.state = INVALID;"),
    ]),
    ("pinned_victim", "a pinned way can be a victim", False, [
        ("view[w].state = VALID & !view[w].pinned &", "view[w].state = VALID &"),
    ]),
    ("pending_victim", "a pending way can be a victim", False, [
        ("view[w].state = VALID & !view[w].pinned &",
         "view[w].state != INVALID & !view[w].pinned &"),
    ]),
    ("forwarding", "lookups see only written line state", True, [
        ("  view := lines;\n  forward(view);\n", "  view := lines;\n"),
    ]),
    ("snoop_in_pipeline", "snoops and invalidates skip allocations in the pipeline", True, [
        ("        if every | x.addr = a then\n          x.drop := true;",
         "        if false then\n          x.drop := true;"),
    ]),
    ("memory_before_lookup", "memory reads a line before its lookup in a burst whose AR has not left",
     True, [
         ("    ((reads[r].phase = ACCEPTED & reads[r].partial) |",
          "    (reads[r].phase = ACCEPTED |"),
     ]),
    ("snoop_before_lookup", "snoops and invalidates skip lines that memory read before their lookup",
     True, [
         ("    if reads[r].phase = ACCEPTED & reads[r].partial & reads[r].sampled &\n"
          "       (every | reads[r].addr = a) then",
          "    if false then"),
     ]),
    ("drop", "the owner's beat fills a line marked drop", True, [
        ("if slverr | lines[w].drop then", "if slverr then"),
    ]),
    ("pin_limit", "every way of a set can be pinned", False, [
        ("pin & pinned_ways(view) < WAYS - 1;", "pin;"),
    ]),
]


# With --data, the checks of victims, owners and line structure are taken out as well, so that
# a fault shows up as the wrong data it leads to
STRUCTURE = [
    ('        assert l.state != PENDING & !l.pinned & l.queued = 0\n'
     '          "victim is pending, pinned or has queued hits";\n', ''),
    ('          assert lines[w].owner = r "a beat of another read changes a pending line";\n', ''),
    ('      assert found = x.owner "the owner\'s pending line is gone when its beat arrives";\n', ''),
    ('        assert l.tag = x.addr & l.state != PENDING '
     '"hit on a line that was replaced in the pipeline";\n', ''),
    ('      assert l.queued > 0 "hit read without a queued-hit count";\n', ''),
]
INVARIANTS = ["a line is held by one way at most", "a pending line waits for its owner's beat",
              "queued-hit counts match the hits that wait",
              "all but one way at most are pinned, and only valid or pending lines"]


def run(name, broken, edits, data):
    """Build a copy with the fault and return the first error the verifier reports"""
    text = SOURCE.read_text()
    if data:
        edits = edits + STRUCTURE
        name = name + "_data"
    for old, new in edits:
        if text.count(old) != 1:
            return f"FAIL: {name}: the text to replace is not found once in the model"
        text = text.replace(old, new)
    if data:
        for invariant in INVARIANTS:
            text, count = re.subn(r'invariant "' + re.escape(invariant) + r'"\n.*?;\n\n', "",
                                  text, flags=re.S)
            if count != 1:
                return f"FAIL: {name}: invariant {invariant} is not found once in the model"
    model = BUILD / f"{name}.m"
    model.write_text(text)
    log = BUILD / f"{name}.log"

    # Generate and compile the verifier
    steps = [
        ["rumur", "--deadlock-detection", "stuck", "--colour", "off", "--threads", "2",
         "--output", str(BUILD / f"{name}.c"), str(model)],
        ["cc", "-O2", "-mcx16", "-o", str(BUILD / name), str(BUILD / f"{name}.c"),
         "-lpthread"],
    ]
    for step in steps:
        if subprocess.run(step, capture_output=True).returncode != 0:
            return f"FAIL: {name}: the faulty model does not build"

    # Run it and find the first error
    start = time.time()
    try:
        with open(log, "w") as out:
            subprocess.run([str(BUILD / name)], stdout=out,
                           stderr=subprocess.STDOUT, timeout=LIMIT)
    except subprocess.TimeoutExpired:
        return f"FAIL: {name}: no error within {LIMIT} s"
    output = log.read_text()
    match = re.search(r"error trace for the error:\s*\n\s*(.*)", output)
    if not match:
        return f"FAIL: {name}: {broken}, but the model reports no error"
    error = re.sub(r"^\S+:\d+\.\d+-\d+: ", "", match.group(1).strip())
    rules = output.count(" fired.") - 1
    return f"caught: {name}: {broken}: {error} ({rules} rules in the trace, {time.time() - start:.0f} s)"


def main():
    BUILD.mkdir(parents=True, exist_ok=True)
    data = "--data" in sys.argv[1:]
    wanted = set(sys.argv[1:]) - {"--data"}
    failed = 0
    for name, broken, wrong_data, edits in FAULTS:
        if wanted and name not in wanted:
            continue
        if data and not wrong_data:
            print(f"planted {name}: skipped, it costs hit rate but never gives wrong data")
            continue
        print(f"planted {name}: running", flush=True)
        result = run(name, broken, edits, data)
        print(result, flush=True)
        failed += result.startswith("FAIL")
    print(f"planted: {failed} not caught")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
