#!/usr/bin/env python3
"""Routing and timing summary of one unit's layout in the stock flow."""

import json
import re
import sys
from pathlib import Path

CONNECTION = re.compile(r"\(\s*(\S+)\s+(\S+)\s*\)")
CORNERS = ("WC", "BC")


def fail(message):
    print(f"pnr summary: FAIL: {message}")
    sys.exit(1)


def load_json(path):
    if not path.is_file():
        fail(f"missing report {path}")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        fail(f"cannot read {path}: {error}")


def field(metrics, name, path):
    if name not in metrics:
        fail(f"{path} has no {name}")
    return float(metrics[name])


def unrouted_nets(def_path):
    """Count nets with two or more connections and no routed wire."""
    if not def_path.is_file():
        fail(f"missing layout {def_path}")
    text = def_path.read_text()
    start = text.find("\nNETS ")
    end = text.find("\nEND NETS", start)
    if start < 0 or end < 0:
        fail(f"{def_path} has no NETS section")
    total = 0
    unrouted = []
    for entry in text[start:end].split(";")[1:]:
        entry = entry.strip()
        if not entry.startswith("- "):
            continue
        total += 1
        head = entry.split("+", 1)[0]
        if len(CONNECTION.findall(head)) >= 2 and "ROUTED" not in entry:
            unrouted.append(entry.split()[1])
    return total, unrouted


def port_paths(path):
    """Read the worst path from an input port to an output port at each corner, or None where there is none."""
    if not path.is_file():
        fail(f"missing report {path}")
    paths = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 2 and words[1] == "none":
            paths[words[0]] = None
            continue
        try:
            if len(words) != 4:
                raise ValueError
            paths[words[0]] = (float(words[1]), words[2], words[3])
        except ValueError:
            fail(f"cannot read {path}: {line!r}")
    missing = [corner for corner in CORNERS if corner not in paths]
    if missing:
        fail(f"{path} has no line for {', '.join(missing)}")
    return paths


def main():
    if len(sys.argv) != 2:
        fail("usage: pnr_summary.py WORK_FOLDER")
    work = Path(sys.argv[1])
    logs = list(work.glob("logs/asap7/*/base"))
    results = list(work.glob("results/asap7/*/base"))
    reports = list(work.glob("reports/asap7/*/base"))
    if len(logs) != 1 or len(results) != 1 or len(reports) != 1:
        fail(f"no single flow run under {work}")

    # Read the final timing and the router's own count
    final_path = logs[0] / "6_report.json"
    final = load_json(final_path)
    route_path = logs[0] / "5_2_route.json"
    route = load_json(route_path)
    setup = field(final, "finish__timing__setup__ws", final_path)
    hold = field(final, "finish__timing__hold__ws", final_path)
    cells = int(field(final, "finish__design__instance__count__stdcell", final_path))
    macros = int(field(final, "finish__design__instance__count__macros", final_path))
    area = field(final, "finish__design__instance__area", final_path)
    core = field(final, "finish__design__core__area", final_path)
    drc = int(field(route, "detailedroute__route__drc_errors", route_path))
    slew = int(field(final, "finish__timing__drv__max_slew", final_path))
    cap = int(field(final, "finish__timing__drv__max_cap", final_path))
    nets, unrouted = unrouted_nets(results[0] / "6_final.def")
    ports = port_paths(reports[0] / "port_paths.txt")

    print(f"pnr summary: {work.name}")
    print(f"pnr summary:   worst setup slack {setup:.1f} ps, worst hold slack {hold:.1f} ps (WC and BC)")
    print(f"pnr summary:   {cells} standard cells, {macros} macros, {area:.0f} um2 in a core of {core:.0f} um2")
    print(f"pnr summary:   {nets} nets, {len(unrouted)} unrouted, {drc} router DRC violations")
    for corner in CORNERS:
        if ports[corner] is None:
            print(f"pnr summary:   port to port at {corner}: none")
        else:
            slack, start, end = ports[corner]
            print(f"pnr summary:   port to port at {corner}: slack {slack:.1f} ps from {start} to {end}")
    print(f"pnr summary:   {slew} pins over the slew limit, {cap} over the capacitance limit (reported, not judged)")

    problems = []
    if setup < 0:
        problems.append(f"setup slack {setup:.1f} ps")
    if hold < 0:
        problems.append(f"hold slack {hold:.1f} ps")
    if unrouted:
        problems.append(f"unrouted nets such as {unrouted[0]}")
    if drc:
        problems.append(f"{drc} DRC violations")
    if problems:
        fail(", ".join(problems))
    print("pnr summary: PASS")


if __name__ == "__main__":
    main()
