#!/usr/bin/env python3
"""Worst slack, cells and area of a synthesis run, read from its log."""

import re
import sys
from pathlib import Path

ESTIMATE_PATH = re.compile(r"^Path from (\S+) to (\S+): starts at \S+, arrives at \S+, is needed at \S+, slack (\S+)$")
RESULT_LINE = re.compile(r"^(cells|registers|area|worst slack) (\S+)$")
RESULT_NOTE = re.compile(r"\[FLOW-040\] .* the clock of \S+ ps is (?:met with (\S+) ps to spare|missed by (\S+) ps)")
LATEST_NOTE = re.compile(r"\[FLOW-046\] the latest path runs from (\S+) to (\S+?)[,;]")


def fail(message):
    print(f"synth summary: FAIL: {message}")
    sys.exit(1)


def main():
    if len(sys.argv) != 2:
        fail("usage: synth_summary.py FOLDER")
    log = Path(sys.argv[1]) / "synth.log"
    if not log.is_file():
        fail(f"missing log {log}")

    # Collect the estimate paths and the result lines
    paths = []
    results = {}
    top = None
    note_slack = None
    latest = None
    for line in log.read_text().splitlines():
        if line.startswith("synth: building "):
            top = line.split()[-1]
        match = ESTIMATE_PATH.match(line)
        if match:
            paths.append((float(match.group(3)), match.group(1), match.group(2)))
        match = RESULT_LINE.match(line)
        if match:
            results[match.group(1)] = float(match.group(2))
        match = RESULT_NOTE.search(line)
        if match:
            note_slack = float(match.group(1)) if match.group(1) is not None else -float(match.group(2))
        match = LATEST_NOTE.search(line)
        if match:
            latest = (match.group(1), match.group(2))

    missing = [name for name in ("cells", "area", "worst slack") if name not in results]
    if top is None or not paths or missing or note_slack is None or latest is None:
        fail(f"{log} holds no complete report (top {top}, {len(paths)} estimate paths, missing {missing}, "
             f"result note {note_slack}, latest path {latest})")

    # The estimate of the layout decides, because the ideal figure comes before any repair
    slack, start, end = min(paths)

    # Take the result note where it is lower. Where modules are built once, it also times the whole design with
    # the estimate's longer wires, and the per-module paths miss that. The note is rounded to whole picoseconds.
    if note_slack < slack - 1.0:
        slack = note_slack
        start, end = latest

    print(f"synth summary: {top}")
    print(f"synth summary:   worst setup slack {slack:.1f} ps by the layout estimate")
    print(f"synth summary:   worst path {start} -> {end}")
    print(f"synth summary:   worst setup slack {results['worst slack']:.1f} ps with ideal clocks and no repair")
    print(f"synth summary:   {int(results['cells'])} cells ({int(results.get('registers', 0))} registers), "
          f"{results['area']:.1f} um2")
    if slack < 0:
        fail(f"{top} misses the clock by {-slack:.1f} ps")
    print("synth summary: PASS")


if __name__ == "__main__":
    main()
