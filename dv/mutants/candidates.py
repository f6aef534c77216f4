#!/usr/bin/env python3
"""List the RTL lines a mutant may be drawn from, each with the fault the fixed operator list gives it."""
import re
import sys
from pathlib import Path

# Files of each unit, matched in this order; a file belongs to the first unit that lists it
UNITS = {
    "regs": ["rtl/regs/*.sv"],
    "idx": ["rtl/idx/*.sv"],
    "split": ["rtl/split/*.sv"],
    "gather": ["rtl/gather/*.sv"],
    "rob": ["rtl/rob/*.sv"],
    "reduce": ["rtl/reduce/*.sv"],
    "update": ["rtl/update/*.sv", "rtl/arith/cur_fp_div.sv", "rtl/arith/cur_fp_sqrt.sv"],
    "arith": ["rtl/arith/*.sv"],
    "merge": ["rtl/merge/*.sv"],
    "post": ["rtl/post/*.sv"],
    "out": ["rtl/out/*.sv"],
    "cache": ["rtl/cache/*.sv"],
}

# Fixed operator list, tried in this order; the first that applies to a line is its fault
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<=\s)<(?=\s)", "<="),
    ("gt-to-ge", r"(?<=\s)>(?=\s)", ">="),
    ("plus-to-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-to-plus", r"(?<=\s)-(?=\s)", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[\w(])", ""),
    ("drop-invert", r"~(?=[\w(])", ""),
    ("bitand-to-bitor", r"(?<=\s)&(?=\s)", "|"),
    ("bitor-to-bitand", r"(?<=\s)\|(?=\s)", "&"),
    ("xor-to-or", r"(?<=\s)\^(?=\s)", "|"),
]

# A line is datapath when it computes values, addresses or formats; everything else is control
DATA = re.compile(
    r"data|sum|mant|man\b|exp|frac|significand|round|sticky|norm|quotient|addr|offset|lane|byte|"
    r"shift|weight|inf\b|nan|\bsign|bits|\bdim\b|prod|half|row_bytes|stride|index\b"
)
# The asynchronous reset template of every register block
RESET = re.compile(r"if \(!rst_ni\)")
SKIP = re.compile(
    r"^\s*(//|`|module\b|endmodule|import\b|localparam\b|parameter\b|typedef\b|input\b|output\b|"
    r"logic\b|assert\b|assume\b|cover\b|a_\w+\s*:|\)|\.\w+\s*\()"
)


def lines_of(path):
    in_checks = 0
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        stripped = text.strip()
        if stripped.startswith("`ifndef SYNTHESIS"):
            in_checks += 1
        if in_checks:
            if stripped.startswith("`endif"):
                in_checks -= 1
            continue
        if not stripped or SKIP.match(text) or RESET.search(text):
            continue
        code = text.split("//")[0]
        for name, pattern, replacement in OPERATORS:
            match = re.search(pattern, code)
            if match:
                new = code[: match.start()] + replacement + code[match.end():]
                kind = "data" if DATA.search(code) else "control"
                yield number, kind, name, code.rstrip(), new.rstrip()
                break


def main():
    root = Path(sys.argv[1] if len(sys.argv) > 1 else ".")
    seen = set()
    for unit, patterns in UNITS.items():
        paths = sorted({path for pattern in patterns for path in root.glob(pattern)} - seen)
        seen.update(paths)
        for path in paths:
            for number, kind, name, old, new in lines_of(path):
                rel = path.relative_to(root)
                print(f"{unit}\t{rel}\t{number}\t{kind}\t{name}\t{old.strip()}\t{new.strip()}")


if __name__ == "__main__":
    main()
