#!/usr/bin/env python3
"""Rename the hierarchy of a synthesized netlist and its stages after another netlist of the same unit."""

import argparse
import re
import shutil
import sys
from collections import defaultdict
from pathlib import Path

NAME = r"[A-Za-z_][A-Za-z0-9_]*"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("source", type=Path, help="synthesis folder whose netlist and stages are renamed")
    parser.add_argument("model", type=Path, help="synthesis folder whose netlist gives the new names")
    parser.add_argument("out", type=Path, help="folder for the renamed netlist and stages")
    parser.add_argument("--top", required=True, help="top module, the stem of the netlist file")
    parser.add_argument("--scope", required=True, help="instance whose children were split off, such as u_scrubber")
    args = parser.parse_args()

    # Move each name below the scope into the child that holds it in the model, or out of a child that the model
    # lacks
    source_netlist = (args.source / f"{args.top}.v").read_text()
    model = (args.model / f"{args.top}.v").read_text()
    scope = re.escape(args.scope)
    source_children = set(re.findall(rf"\\{scope}\.(u_{NAME})\.", source_netlist))
    model_children = set(re.findall(rf"\\{scope}\.(u_{NAME})\.", model))
    homes = defaultdict(set)
    for child, name in re.findall(rf"\\{scope}\.(u_{NAME})\.({NAME})", model):
        if child not in source_children:
            homes[name].add(child)
    clashes = sorted(name for name, children in homes.items() if len(children) > 1)
    if clashes:
        print(f"eq rename: names in more than one child: {' '.join(clashes)}")
        return 1
    gone = sorted(source_children - model_children)
    print(f"eq rename: {len(homes)} names move into children of {args.scope}, children {' '.join(gone) or 'none'} "
          "are dissolved")

    dissolve = "|".join(gone) or "(?!)"
    pattern = re.compile(rf"\\{scope}\.(?:(?:{dissolve})\.)?({NAME})(?=[\[.$ ])")

    def rename(match):
        name = match.group(1)
        child = next(iter(homes[name])) if name in homes else None
        return f"\\{args.scope}.{child}.{name}" if child else f"\\{args.scope}.{name}"

    # Refuse a rename that would join two nets or cells of the netlist
    targets = defaultdict(set)
    for match in pattern.finditer(source_netlist):
        targets[rename(match)].add(match.group(0))
    joined = sorted(target for target, names in targets.items() if len(names) > 1)
    if joined:
        print(f"eq rename: names that would be joined: {' '.join(joined[:10])}")
        return 1

    # Rename the netlist and every stage netlist the same way
    shutil.rmtree(args.out, ignore_errors=True)
    (args.out / "stages").mkdir(parents=True)
    files = [(args.source / f"{args.top}.v", args.out / f"{args.top}.v")]
    for stage in sorted((args.source / "stages").iterdir()):
        target = args.out / "stages" / stage.name
        if stage.suffix == ".v":
            files.append((stage, target))
        else:
            shutil.copy(stage, target)
    for source, target in files:
        text, count = pattern.subn(rename, source.read_text())
        target.write_text(text)
        print(f"eq rename: {target.relative_to(args.out)}, {count} names")
    return 0


if __name__ == "__main__":
    sys.exit(main())
