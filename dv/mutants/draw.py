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


def candidates(files):
    lines = []
    for path in files:
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            code = text.split("//")[0]
            if not code.strip() or SKIP.match(code):
                continue
            if any(re.search(pattern, code.replace("<=", "  ", 1) if "<=" in code else code)
                   for _, pattern, _ in OPERATORS):
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                lines.append((path, number, kind, text))
    return lines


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
    parser.add_argument("units", nargs="+", help="file stems of the units whose share is drawn now")
    parser.add_argument("--count", type=int, required=True, help="rows to draw for these units")
    parser.add_argument("--seed", default="sunangelo")
    parser.add_argument("--control", type=int, help="rows in control logic (default: half, rounded up)")
    args = parser.parse_args()

    rows = []
    if TABLE.exists():
        with TABLE.open() as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))
    taken = {(r["file"], r["line"]) for r in rows}
    files = [p for p in unit_files() if any(p.stem.startswith(u) for u in args.units)]
    pool = [c for c in candidates(files) if (str(c[0].relative_to(ROOT)), str(c[1])) not in taken]
    control = [c for c in pool if c[2] == "control"]
    data = [c for c in pool if c[2] == "data"]
    control_count = args.count - args.count // 2 if args.control is None else args.control
    drawn = shuf(control, control_count, args.seed) + shuf(data, args.count - control_count, args.seed)
    next_id = max((int(r["id"]) for r in rows), default=0) + 1
    for path, number, kind, text in drawn:
        operator, new = mutate(text)
        if operator is None:
            continue
        rows.append({
            "id": str(next_id), "unit": path.stem, "file": str(path.relative_to(ROOT)), "line": str(number),
            "class": kind, "operator": operator, "old": text.strip(), "new": new.strip(), "test": "",
        })
        print(f"mutant {next_id}: {path.name}:{number} {operator}")
        next_id += 1
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t")
        writer.writeheader()
        writer.writerows(rows)
    return 0


if __name__ == "__main__":
    sys.exit(main())
