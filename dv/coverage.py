#!/usr/bin/env python3
"""Merge the Verilator coverage of every bench and check line and branch coverage of the RTL."""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"


def exclusions():
    """Lines excluded from the figures, each written as FILE:LINE followed by its reason."""
    excluded = set()
    if EXCLUSIONS.exists():
        for text in EXCLUSIONS.read_text().splitlines():
            match = re.match(r"^(rtl/\S+):(\d+)\s+\S", text)
            if match:
                excluded.add((match.group(1), int(match.group(2))))
            elif text.strip() and not text.startswith("#"):
                raise SystemExit(f"coverage: exclusion without a file, line and reason: {text}")
    return excluded


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=str(ROOT / "build" / "verilator"))
    parser.add_argument("--threshold", type=float, default=90.0)
    args = parser.parse_args()

    data = sorted(Path(args.build).glob("*/coverage.dat"))
    if not data:
        print("coverage: no coverage data found")
        return 1
    merged = ROOT / "build" / "coverage" / "merged.info"
    merged.parent.mkdir(parents=True, exist_ok=True)
    subprocess.run(["verilator_coverage", "--write-info", str(merged)] + [str(d) for d in data], check=True)

    excluded = exclusions()
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    source = None
    for text in merged.read_text().splitlines():
        if text.startswith("SF:"):
            path = Path(text[3:]).resolve()
            source = str(path.relative_to(ROOT)) if path.is_relative_to(ROOT) else None
        elif source is None or not source.startswith("rtl/") or source.startswith("rtl/assert/"):
            continue
        elif text.startswith("DA:"):
            number, hits = (int(v) for v in text[3:].split(",")[:2])
            if (source, number) not in excluded:
                lines[source][number] = max(lines[source].get(number, 0), hits)
        elif text.startswith("BRDA:"):
            number, block, branch, hits = text[5:].split(",")
            if (source, int(number)) not in excluded:
                key = (int(number), block, branch)
                count = 0 if hits == "-" else int(hits)
                branches[source][key] = max(branches[source].get(key, 0), count)

    total = {"line": [0, 0], "branch": [0, 0]}
    print(f"{'file':40s} {'lines':>12s} {'branches':>12s}")
    for source in sorted(set(lines) | set(branches)):
        line_hit = sum(1 for h in lines[source].values() if h)
        branch_hit = sum(1 for h in branches[source].values() if h)
        total["line"][0] += line_hit
        total["line"][1] += len(lines[source])
        total["branch"][0] += branch_hit
        total["branch"][1] += len(branches[source])
        print(f"{source:40s} {line_hit:5d}/{len(lines[source]):<6d} {branch_hit:5d}/{len(branches[source]):<6d}")
    failed = False
    for kind, (hit, count) in total.items():
        share = 100.0 * hit / count if count else 0.0
        print(f"coverage: {kind} {share:.1f}% ({hit} of {count}), target {args.threshold:.0f}%")
        failed |= share < args.threshold
    print(f"coverage: {len(excluded)} excluded lines, listed with reasons in {EXCLUSIONS.relative_to(ROOT)}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
