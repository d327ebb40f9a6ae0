#!/usr/bin/env python3
"""Rewrite the source lists of the top-level benches from the RTL file list and the checker files."""

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
BENCH = ROOT / "dv" / "top" / "bench.toml"


def wanted():
    files = [line.strip() for line in (ROOT / "rtl" / "sng_rtl.f").read_text().splitlines()
             if line.strip() and not line.strip().startswith(("//", "#", "-"))]
    files += sorted(str(path.relative_to(ROOT)) for path in (ROOT / "rtl" / "assert").glob("*.sv"))
    return files


def main():
    files = wanted()

    # Keep a bench's own testbench files after the RTL
    def listing(match):
        own = [path for path in re.findall(r'"([^"]+)"', match.group(0)) if not path.startswith("rtl/")]
        return "sources = [\n" + "".join(f'  "{path}",\n' for path in files + own) + "]"

    text = BENCH.read_text()
    text, count = re.subn(r"sources = \[[^\]]*\]", listing, text)
    BENCH.write_text(text)
    print(f"{BENCH.relative_to(ROOT)}: {count} source lists set to {len(files)} files")
    return 0 if count else 1


if __name__ == "__main__":
    sys.exit(main())
