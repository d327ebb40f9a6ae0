#!/usr/bin/env python3
"""Draw RTL lines for mutants with shuf and append their rows to the mutant table."""

import argparse
import csv
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("ge-to-gt", r"(?<![<>=!])>=", ">"),
    ("lt-to-le", r"(?<![<>=!])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![<>=!-])>(?![>=])", ">="),
    ("plus-to-minus", r"(?<![+\[:])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-\[:])-(?![-:>])", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)\s*(?=[A-Za-z_(])", ""),
    ("drop-invert", r"~(?=[A-Za-z_(])", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case)\b|valid|ready|state|stall|busy|full|empty|grant|kill|commit|armed|enable|_en\b|req|ack|done"
)

SKIP = re.compile(r"^\s*(//|import|module|endmodule|input|output|logic|localparam|parameter|typedef|`|\)|\(|end\b|begin\b)")


def unit_files():
    skip = {"sng_pkg.sv", "sng_top.sv", "sng_ram_1rw.sv", "sng_ram_1r1w.sv"}
    return sorted(p for p in (ROOT / "rtl").glob("sng_*.sv") if p.name not in skip and not p.name.endswith("_if.sv"))


def candidates(files, ranges=None):
    lines = []
    for path in files:
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if ranges is not None and not any(first <= number <= last for first, last in ranges.get(path, [])):
                continue
            code = text.split("//")[0]
            # Leave out a tab inside a line, which the table has no way to hold
            if not code.strip() or SKIP.match(code) or "\t" in text.strip():
                continue
            if any(re.search(pattern, code.replace("<=", "  ", 1) if "<=" in code else code)
                   for _, pattern, _ in OPERATORS):
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                lines.append((path, number, kind, text))
    return lines


def current_line(row):
    """File and line that a row's mutant is applied to now, found as the mutant runner finds it, so that a line
    moved by later edits is not drawn twice."""
    path = ROOT / row["file"]
    if not path.exists():
        return row["file"], row["line"]
    lines = [text.strip() for text in path.read_text().splitlines()]
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index] != row["old"]:
        matches = [i for i, text in enumerate(lines) if text == row["old"]]
        if matches:
            index = min(matches, key=lambda i: abs(i - index))
    return row["file"], str(index + 1)


def parse_ranges(items):
    """Files and inclusive line ranges, each given as FILE:FIRST-LAST or FILE:LINE."""
    ranges = {}
    for item in items:
        match = re.fullmatch(r"(.+):(\d+)(?:-(\d+))?", item)
        if not match:
            raise SystemExit(f"draw: range {item} is not FILE:FIRST-LAST")
        first = int(match.group(2))
        last = int(match.group(3) or first)
        if last < first:
            raise SystemExit(f"draw: range {item} ends before it starts")
        ranges.setdefault((ROOT / match.group(1)).resolve(), []).append((first, last))
    return ranges


def changed_ranges(revision):
    """Lines of the RTL added or changed since a revision, from the zero-context diff of the work tree."""
    diff = subprocess.run(["git", "diff", "--no-color", "--no-ext-diff", "-U0", revision, "--", "rtl"], cwd=ROOT,
                          text=True, capture_output=True, check=True).stdout
    ranges = {}
    path = None
    for text in diff.splitlines():
        if text.startswith("+++ "):
            path = None if text == "+++ /dev/null" else (ROOT / text[len("+++ b/"):]).resolve()
        hunk = re.match(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
        if hunk and path is not None:
            first = int(hunk.group(1))
            count = 1 if hunk.group(2) is None else int(hunk.group(2))
            if count:
                ranges.setdefault(path, []).append((first, first + count - 1))
    return ranges


def mutate(text):
    code, _, comment = text.partition("//")
    # Keep the non-blocking assignment itself out of reach
    head, assign, tail = code.partition("<=") if re.search(r"^\s*[\w\[\]\.:]+\s*<=", code) else ("", "", code)
    for name, pattern, replacement in OPERATORS:
        if re.search(pattern, tail):
            new_tail = re.sub(pattern, replacement, tail, count=1)
            new = head + assign + new_tail + (("//" + comment) if comment else "")
            if new != text:
                return name, new
    return None, None


def shuf(items, count, seed):
    if not items:
        return []
    source = "\n".join(str(i) for i in range(len(items))) + "\n"
    proc = subprocess.run(
        ["bash", "-c", f"shuf -n {count} --random-source=<(yes {seed})"],
        input=source, text=True, capture_output=True, check=True,
    )
    return [items[int(i)] for i in proc.stdout.split()]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="*", help="file stems of the units whose share is drawn now")
    parser.add_argument("--count", type=int, required=True, help="rows to draw for these units")
    parser.add_argument("--seed", default="sunangelo")
    parser.add_argument("--control", type=int, help="rows in control logic (default: half, rounded up)")
    parser.add_argument("--lines", nargs="+", default=[], metavar="FILE:FIRST-LAST",
                        help="draw only from these line ranges of the RTL")
    parser.add_argument("--changed-since", metavar="REVISION",
                        help="draw only from the RTL lines added or changed since this revision")
    parser.add_argument("--dry-run", action="store_true", help="print the drawn rows and leave the table as it is")
    args = parser.parse_args()
    if not args.units and not args.lines and not args.changed_since:
        parser.error("name the units, or give --lines or --changed-since")

    rows = []
    if TABLE.exists():
        with TABLE.open() as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))
    taken = {(r["file"], r["line"]) for r in rows} | {current_line(r) for r in rows}

    # Narrow the pool to the named units and to the given line ranges
    files = [p for p in unit_files() if not args.units or any(p.stem.startswith(u) for u in args.units)]
    ranges = None
    if args.lines or args.changed_since:
        ranges = parse_ranges(args.lines) if args.lines else {}
        if args.changed_since:
            for path, spans in changed_ranges(args.changed_since).items():
                ranges.setdefault(path, []).extend(spans)
        outside = [p for p in ranges if p not in files]
        for path in outside:
            print(f"draw: {path.relative_to(ROOT) if path.is_relative_to(ROOT) else path} is not a unit file "
                  f"that mutants are drawn from, skipped")
        files = [p for p in files if p in ranges]
        for path in files:
            spans = ", ".join(f"{first}-{last}" for first, last in sorted(ranges[path]))
            print(f"draw: {path.relative_to(ROOT)} lines {spans}")
    pool = [c for c in candidates(files, ranges) if (str(c[0].relative_to(ROOT)), str(c[1])) not in taken]
    print(f"draw: {len(pool)} candidate lines, {sum(c[2] == 'control' for c in pool)} in control logic")
    control = [c for c in pool if c[2] == "control"]
    data = [c for c in pool if c[2] == "data"]
    control_count = args.count - args.count // 2 if args.control is None else args.control
    drawn = shuf(control, control_count, args.seed) + shuf(data, args.count - control_count, args.seed)
    next_id = max((int(r["id"]) for r in rows), default=0) + 1
    added = []
    for path, number, kind, text in drawn:
        operator, new = mutate(text)
        if operator is None:
            continue
        added.append({
            "id": str(next_id), "unit": path.stem, "file": str(path.relative_to(ROOT)), "line": str(number),
            "class": kind, "operator": operator, "old": text.strip(), "new": new.strip(), "test": "",
        })
        print(f"mutant {next_id}: {path.name}:{number} {kind} {operator}")
        next_id += 1
    if args.dry_run:
        print(f"draw: {len(added)} rows drawn, table left as it is")
        return 0

    # Append the new rows and leave the bytes of the existing rows untouched
    new_table = not TABLE.exists() or not TABLE.read_text().strip()
    if not new_table and not TABLE.read_text().endswith("\n"):
        with TABLE.open("a") as handle:
            handle.write("\n")
    with TABLE.open("a", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n",
                                quoting=csv.QUOTE_NONE, quotechar=None)
        if new_table:
            writer.writeheader()
        writer.writerows(added)
    print(f"draw: {len(added)} rows appended to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
