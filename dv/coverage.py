#!/usr/bin/env python3
"""Merge the Verilator coverage of every bench, check line and branch coverage of the RTL, and check that every
cover point of the bound cover modules and checkers was hit."""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
KNOWN_ISSUES = ROOT / "doc" / "known_issues.rst"


def exclusions():
    """Lines excluded from the figures, each written as FILE:LINE followed by its reason, and cover points that
    cannot be reached, each written as "cover POINT" followed by its reason."""
    excluded = set()
    points = set()
    if EXCLUSIONS.exists():
        for text in EXCLUSIONS.read_text().splitlines():
            match = re.match(r"^(rtl/\S+):(\d+)\s+\S", text)
            point = re.match(r"^cover\s+(\S+)\s+\S", text)
            if match:
                excluded.add((match.group(1), int(match.group(2))))
            elif point:
                points.add(point.group(1))
            elif text.strip() and not text.startswith("#"):
                raise SystemExit(f"coverage: exclusion without a file and line or a point, and a reason: {text}")
    return excluded, points


def known_misses():
    """Cover points that no test hits yet, listed in the known issues as ``cover::POINT``."""
    if not KNOWN_ISSUES.exists():
        return set()
    return set(re.findall(r"``cover::([\w.\[\]]+)``", KNOWN_ISSUES.read_text()))


def read_points(data):
    """Sum the hits of every cover property and covergroup bin declared under rtl/assert or dv."""
    points = {}
    for path in data:
        for number, text in enumerate(path.read_text(errors="replace").splitlines(), 1):
            if not text.startswith("C '"):
                continue
            match = re.match(r"^C '(.*)' (\d+)$", text)
            if not match:
                raise SystemExit(f"coverage: unparsed line {number} of {path}")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
            kind = fields.get("t")
            if kind not in ("user", "covergroup"):
                continue
            source = Path(fields.get("f", ""))
            source = source if source.is_absolute() else ROOT / source
            source = source.resolve()
            if not source.is_relative_to(ROOT):
                continue
            relative = source.relative_to(ROOT)
            if relative.parts[0] not in ("rtl", "dv"):
                continue
            if kind == "covergroup":
                name = fields["h"]
            elif fields.get("o", "cover") != "cover":
                name = f"{source.stem}.{fields['o']}"
            else:
                name = f"{source.stem}.line{fields['l']}"
            points[name] = points.get(name, 0) + int(match.group(2))
    return points


def check_points(data, excluded):
    """Report every cover point and fail on a miss that is neither excluded nor a listed known miss."""
    points = read_points(data)
    if not points:
        print("coverage: no cover points found in the coverage data")
        return False
    known = known_misses()
    hit = sorted(name for name, count in points.items() if count)
    missed = sorted(name for name, count in points.items() if not count)
    failed = False
    for name in missed:
        if name in excluded:
            print(f"cover excluded {name}")
        elif name in known:
            print(f"cover known miss {name}")
        else:
            print(f"cover MISS {name}")
            failed = True
    for name in sorted((excluded | known) - set(points)):
        print(f"cover listed point not in the data: {name}")
        failed = True
    for name in sorted((excluded | known) & set(hit)):
        print(f"cover listed point now hit: {name}")
    print(f"coverage: cover points {len(hit)} of {len(points)} hit, "
          f"{len(set(missed) & excluded)} excluded, {len(set(missed) & known - excluded)} known misses")
    return not failed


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

    excluded, excluded_points = exclusions()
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
    failed |= not check_points(data, excluded_points)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
