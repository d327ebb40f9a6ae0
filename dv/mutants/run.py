#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the RTL and run the test that must catch it."""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"

sys.path.insert(0, str(ROOT / "dv"))
from jobserver import Jobserver  # noqa: E402

jobs = Jobserver()


def apply(row, work):
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # Follow a line that edits above it have moved: the nearest line with the same text
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            return False
        index = min(matches, key=lambda i: abs(i - index))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return True


def rtl_sources(folder):
    """The project's source list with every file taken from folder, less the memory wrappers, which the proofs
    read as black boxes."""
    files = []
    for line in (ROOT / "rtl" / "sng_rtl.f").read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith(("-", "+")) and not Path(line).name.startswith("sng_ram_"):
            files.append(f"{folder}/{Path(line).name}")
    return " ".join(files)


def prove(row, work):
    # Check the mutant against the original RTL with the row's equivalence script, run from the mutant's folder
    script = Path(row["test"].partition(":")[2])
    shutil.copytree(ROOT / "rtl", work / "original")
    shutil.copytree(ROOT / script.parent, work / script.parent)

    # Fill in the source lists of both sides
    text = (work / script).read_text()
    (work / script).write_text(re.sub(r"\{sources:(\w+)\}", lambda match: rtl_sources(match.group(1)), text))
    # Let the proof's own make take its jobs from make's jobserver where it can reach it by name
    parallel = [] if jobs.fifo else ["-j", str(os.cpu_count() or 2)]
    proc = subprocess.run(["eqy", "-f", *parallel, "-d", "eqy", str(script)], cwd=work, capture_output=True, text=True)
    out = proc.stdout + proc.stderr
    (work / "run.log").write_text(out)
    if proc.returncode == 0 and "DONE (PASS" in out:
        return row, "proved equivalent", "proved"
    return row, "not proved equivalent: " + (out.strip().splitlines() or ["no output"])[-1], "survived"


def run(row):
    with jobs.slot():
        return run_mutant(row)


def run_mutant(row):
    work = ROOT / "build" / "mutants" / row["id"]
    if not apply(row, work):
        return row, "not run, line is gone since the draw", "broken"
    if row["test"].startswith("eqy:"):
        return prove(row, work)
    bench, _, test = row["test"].partition("::")
    # Stop the bench at its first failed test, which already kills the mutant
    env = dict(os.environ, SNG_RTL_DIR=str(work / "rtl"), SNG_BUILD_DIR=str(work / "build"), COCOTB_MAX_FAILURES="1")
    if test:
        env["SNG_TEST_FILTER"] = test
    proc = subprocess.run([sys.executable, str(ROOT / "dv" / "run.py"), "--jobs", "1", bench], env=env,
                          capture_output=True, text=True, pass_fds=jobs.fds)
    out = proc.stdout + proc.stderr
    (work / "run.log").write_text(out)
    return (row, *verdict(out, bench, test))


def verdict(out, bench, test):
    """Judge a mutant by the runner's lines for its bench. Only a test case of the bench, and of the row's named test
    where it names one, kills it: a case that failed, or that ended with the simulator's exit code 1, which a failed
    assertion of a bound checker gives. A bench that yielded no results or that the runner could not run was not
    simulated, so it is not a kill."""
    lines = out.splitlines()
    if " passed, " not in out:
        return "not run, runner error: " + (out.strip().splitlines() or ["no output"])[-1], "broken"
    if any(line.startswith(f"FAIL {bench}: no results (wall-clock limit") for line in lines):
        return "timed out (no kill)", "survived"
    gone = [line for line in lines if line.startswith(f"FAIL {bench}: no results")]
    if gone:
        return "not run, " + gone[0].partition(": ")[2], "broken"
    ran = [line for line in lines if line.startswith((f"pass {bench}::", f"FAIL {bench}::", f"known {bench}::"))]
    if test:
        ran = [line for line in ran if re.search(rf"::(?:.*\.)?(?:{test}):", line + ":")]
    if not ran:
        return "not run, no test case of the row's test ran", "broken"
    outcomes = [line.partition("::")[2].partition(": ")[2] for line in ran if line.startswith("FAIL ")]
    if any(outcome == "fail" or outcome.startswith("simulator exit 1,") for outcome in outcomes):
        return "killed", "killed"
    other = [outcome for outcome in outcomes if outcome != "skip"]
    if other:
        return "not run to an end, " + other[0], "broken"
    return "SURVIVED", "survived"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--table", type=Path, default=TABLE)
    args = parser.parse_args()

    with args.table.open() as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    selected = [r for r in rows if r["test"] and (not args.ids or r["id"] in args.ids)]
    waived = [r for r in selected if r["test"].startswith("waived")]
    selected = [r for r in selected if not r["test"].startswith("waived")]
    for row in waived:
        print(f"mutant {row['id']} ({row['file']}:{row['line']} {row['operator']}): {row['test']}", flush=True)

    # Start the equivalence proofs first, then the whole benches, then the single tests, the longest runs first
    def length(row):
        if row["test"].startswith("eqy:"):
            return 0
        return 2 if "::" in row["test"] else 1

    selected.sort(key=length)
    jobs.serve(args.jobs)
    counts = {"killed": 0, "proved": 0, "survived": 0, "broken": 0}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, verdict, kind in pool.map(run, selected):
            counts[kind] += 1
            print(f"mutant {row['id']} ({row['file']}:{row['line']} {row['operator']}): {verdict}", flush=True)
    print(f"mutants: {counts['killed']} killed, {counts['proved']} proved equivalent, {len(waived)} waived, "
          f"{counts['survived']} survived, {counts['broken']} not run")
    print(f"{counts['killed'] + counts['proved']} passed, {counts['survived'] + counts['broken']} failed")
    return 1 if counts["survived"] or counts["broken"] else 0


if __name__ == "__main__":
    sys.exit(main())
