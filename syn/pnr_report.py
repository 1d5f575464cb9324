#!/usr/bin/env python3
"""Layout results per block from the flow's reports.

Exits 2 when a report or one of its sections is missing, 1 when a block
misses a figure (negative slack, router DRC violations, unrouted nets, or
layout stopped before routing) and 0 when every block is clean.
"""

import argparse
import re
import sys
from pathlib import Path


class MissingReport(Exception):
    pass


def find(pattern, text, name):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        raise MissingReport(f"{name}: no line matching {pattern!r}")
    return match


def read_block(reports, stage):
    signoff = reports / "srdc_signoff.rpt"
    if not signoff.is_file():
        raise MissingReport(f"{signoff} is missing")
    text = signoff.read_text()
    name = str(signoff)

    result = {"stage": find(r"^Design \S+ stage (\w+)$", text, name).group(1)}
    if result["stage"] != stage:
        raise MissingReport(f"{name}: stage {result['stage']}, expected {stage}")
    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            line = find(rf"^Corner {corner} {check} worst (\S+) ps total (\S+) ps$", text, name)
            result[f"{check} {corner}"] = (float(line.group(1)), float(line.group(2)))
    for check in ("recovery", "removal"):
        result[check] = float(find(rf"^Reset {check} worst (\S+) ps$", text, name).group(1))
    cells = find(r"^Cells (\d+) macros (\d+)$", text, name)
    result["cells"], result["macros"] = int(cells.group(1)), int(cells.group(2))
    area = find(r"^Area (\S+) um2 core (\S+) um2 utilization (\S+) %$", text, name)
    result["area"], result["utilization"] = float(area.group(1)), float(area.group(3))
    for corner in ("WC", "BC"):
        section = find(rf"^Power corner {corner}\n(?:.*\n)*?^Total +(?:\S+ +){{3}}(\S+)", text, name)
        result[f"power {corner}"] = float(section.group(1))

    if stage == "route":
        result["unrouted"] = int(find(r"^Unrouted nets (\d+)$", text, name).group(1))
        drc = reports / "5_route_drc.rpt"
        if not drc.is_file():
            raise MissingReport(f"{drc} is missing")
        result["drc"] = len(re.findall(r"violation type", drc.read_text()))
    return result


def misses(result):
    found = []
    if result["stage"] != "route":
        found.append("not routed")
    for key in ("setup WC", "hold WC", "setup BC", "hold BC"):
        if result[key][0] < 0:
            found.append(f"{key} {result[key][0]:.1f} ps")
    for key in ("recovery", "removal"):
        if result[key] < 0:
            found.append(f"{key} {result[key]:.1f} ps")
    if result.get("drc", 0) > 0:
        found.append(f"{result['drc']} DRC violations")
    if result.get("unrouted", 0) > 0:
        found.append(f"{result['unrouted']} unrouted nets")
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("reports", help="the flow's reports folder, with one folder per block")
    parser.add_argument("blocks", nargs="+", help="top:stage, stage cts or route")
    args = parser.parse_args()

    header = ("Block", "Stage", "Setup WC", "Hold WC", "Setup BC", "Hold BC", "Recovery",
              "Removal", "Cells", "Macros", "Area um2", "Util %", "DRC", "Power WC W",
              "Power BC W")
    print("| " + " | ".join(header) + " |")
    print("|" + " --- |" * len(header))
    status = 0
    notes = []
    for block in args.blocks:
        top, stage = block.split(":")
        try:
            result = read_block(Path(args.reports) / top / "base", stage)
        except MissingReport as error:
            print(f"| {top} | {stage} | missing report: {error} |")
            status = 2
            continue
        slack = [f"{result[k][0]:.1f} / {result[k][1]:.1f}"
                 for k in ("setup WC", "hold WC", "setup BC", "hold BC")]
        row = [top, result["stage"], *slack, f"{result['recovery']:.1f}",
               f"{result['removal']:.1f}", str(result["cells"]), str(result["macros"]),
               f"{result['area']:.0f}", f"{result['utilization']:.1f}",
               str(result.get("drc", "-")), f"{result['power WC']:.3g}",
               f"{result['power BC']:.3g}"]
        print("| " + " | ".join(row) + " |")
        found = misses(result)
        if found:
            notes.append(f"{top}: " + ", ".join(found))
            status = max(status, 1)
    print("\nSlack is worst / total in ps, reset recovery and removal the worst of both corners.")
    for note in notes:
        print("Miss " + note)
    return status


if __name__ == "__main__":
    sys.exit(main())
