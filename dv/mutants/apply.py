#!/usr/bin/env python3
"""Write SOURCE to DEST with one mutant applied at its line, or where its old text moved to."""
import sys


def squeeze(text):
    return " ".join(text.split())


def main():
    source, dest, old, new, line = sys.argv[1:6]
    lines = open(source).read().split("\n")
    spots = [i for i, text in enumerate(lines) if squeeze(text) == squeeze(old)]
    if not spots:
        sys.exit(f"the old text is gone from {source}")
    spot = min(spots, key=lambda i: abs(i + 1 - int(line)))
    indent = lines[spot][: len(lines[spot]) - len(lines[spot].lstrip())]
    lines[spot] = indent + new
    open(dest, "w").write("\n".join(lines))


if __name__ == "__main__":
    main()
