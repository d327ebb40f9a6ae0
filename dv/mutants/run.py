#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the RTL and run the test that must catch it."""

import argparse
import csv
import os
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()

    with TABLE.open() as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    selected = [r for r in rows if r["test"] and r["test"] != "waived" and (not args.ids or r["id"] in args.ids)]
    killed = survived = broken = 0
    for row in selected:
        work = ROOT / "build" / "mutants" / row["id"]
        shutil.rmtree(work, ignore_errors=True)
        shutil.copytree(ROOT / "rtl", work / "rtl")
        target = work / row["file"]
        lines = target.read_text().splitlines(keepends=True)
        index = int(row["line"]) - 1
        if index >= len(lines) or lines[index].strip() != row["old"]:
            # Follow a line that edits above it have moved, as long as its text is unique
            matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
            if len(matches) != 1:
                print(f"mutant {row['id']}: line is gone since the draw, row must leave the table")
                broken += 1
                continue
            index = matches[0]
        indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"] + "\n"
        target.write_text("".join(lines))
        bench, _, test = row["test"].partition("::")
        env = dict(os.environ, SNG_RTL_DIR=str(work / "rtl"), SNG_BUILD_DIR=str(work / "build"))
        if test:
            env["SNG_TEST_FILTER"] = test
        proc = subprocess.run([sys.executable, str(ROOT / "dv" / "run.py"), bench], env=env,
                              capture_output=True, text=True)
        out = proc.stdout + proc.stderr
        if " passed, " not in out:
            verdict = "runner error: " + (out.strip().splitlines() or ["no output"])[-1]
            broken += 1
        elif "no results" in out and "simulator exit" in out:
            verdict = "no build"
            broken += 1
        elif "wall-clock limit" in out:
            verdict = "timed out (no kill)"
            survived += 1
        elif f"FAIL {bench}::{test}" in out or f"FAIL {bench}:" in out:
            verdict = "killed"
            killed += 1
        else:
            verdict = "SURVIVED"
            survived += 1
        print(f"mutant {row['id']} ({row['file']}:{row['line']} {row['operator']}): {verdict}", flush=True)
    print(f"mutants: {killed} killed, {survived} survived, {broken} not built")
    print(f"{killed} passed, {survived + broken} failed")
    return 1 if survived or broken else 0


if __name__ == "__main__":
    sys.exit(main())
