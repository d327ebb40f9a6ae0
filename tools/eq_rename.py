#!/usr/bin/env python3
"""Rename moved registers in a netlist and its synthesis stages, so that the equivalence checker can pair them."""

import re
import sys
from pathlib import Path


def main():
    pairs = dict(line.split() for line in Path(sys.argv[1]).read_text().splitlines()
                 if line.strip() and not line.startswith("#"))
    pattern = re.compile(r"(?<![A-Za-z0-9_.$])(\\?)(" + "|".join(map(re.escape, pairs)) + r")(?![A-Za-z0-9_])")

    # Rename each file in place
    for path in map(Path, sys.argv[2:]):
        text, count = pattern.subn(lambda match: match.group(1) + pairs[match.group(2)], path.read_text())
        path.write_text(text)
        print(f"eq-rename: {path.name}, {count} names")
    return 0


if __name__ == "__main__":
    sys.exit(main())
