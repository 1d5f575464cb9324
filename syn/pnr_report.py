#!/usr/bin/env python3
"""Layout results per block from the flow's results, logs and reports.

Exits 2 when a report or one of its sections is missing, 1 when a block
misses a figure (stopped short of its last stage, not routed, negative
slack, router DRC violations or unrouted nets) and 0 when every block is
clean.
"""

import argparse
import re
import sys
from pathlib import Path

# Stage names in flow order, each with the result the flow writes at its end
STAGES = (
    ("synth", "1_synth.odb"),
    ("floorplan", "2_floorplan.odb"),
    ("place", "3_place.odb"),
    ("cts", "4_cts.odb"),
    ("grt", "5_1_grt.odb"),
    ("route", "5_route.odb"),
    ("final", "6_final.odb"),
)

# Stage a block must reach for each last stage of PNR_BLOCKS
NEEDED = {"cts": "cts", "grt": "grt", "route": "final"}


class MissingReport(Exception):
    pass


def find(pattern, text, name):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        raise MissingReport(f"{name}: no line matching {pattern!r}")
    return match


def stage_reached(results):
    # A result older than the one before it is left over from an earlier run
    reached = None
    previous = 0.0
    for stage, result in STAGES:
        path = results / result
        if not path.is_file() or path.stat().st_mtime < previous:
            break
        reached = stage
        previous = path.stat().st_mtime
    return reached


def stop_reason(logs, results):
    # The newest step log after the last result tells where and why the flow stopped
    newest = max((p.stat().st_mtime for p in results.glob("*.odb")), default=0.0)
    later = sorted((p for p in logs.glob("*.log") if p.stat().st_mtime >= newest),
                   key=lambda p: p.stat().st_mtime)
    if not later:
        return "no step log after the last result"
    log = later[-1]
    text = log.read_text(errors="replace")
    if re.search(r"signal 9|Killed", text):
        return f"{log.stem} killed (signal 9)"
    error = re.search(r"^.*\[ERROR [^\]]+\].*$|^Error: .*$", text, re.MULTILINE)
    if error:
        return f"{log.stem}: {error.group(0).strip()}"
    return f"{log.stem} did not finish"


def run_cost(logs):
    seconds = 0.0
    peak_kb = 0
    for log in logs.glob("*.log"):
        text = log.read_text(errors="replace")
        for elapsed in re.findall(r"Elapsed time: ([\d:.]+)\[h:\]min:sec", text):
            parts = [float(x) for x in elapsed.split(":")]
            value = 0.0
            for part in parts:
                value = value * 60 + part
            seconds += value
        for peak in re.findall(r"Peak memory: (\d+)KB", text):
            peak_kb = max(peak_kb, int(peak))
    return seconds, peak_kb


def read_signoff(reports, stage):
    signoff = reports / "srdc_signoff.rpt"
    if not signoff.is_file():
        raise MissingReport(f"{signoff} is missing")
    text = signoff.read_text()
    name = str(signoff)

    failed = re.search(r"^Timing report failed: (.*)$", text, re.MULTILINE)
    if failed:
        raise MissingReport(f"{name}: {failed.group(1)}")
    result = {"timed": find(r"^Design \S+ stage (\w+)$", text, name).group(1)}
    if result["timed"] != stage:
        raise MissingReport(f"{name}: timed at {result['timed']}, expected {stage}")
    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            line = find(rf"^Corner {corner} {check} worst (\S+) ps total (\S+) ps$", text, name)
            result[f"{check} {corner}"] = (float(line.group(1)), float(line.group(2)))
    for check in ("recovery", "removal"):
        line = find(rf"^Reset {check} (?:worst (\S+) ps|none)$", text, name)
        result[check] = None if line.group(1) is None else float(line.group(1))
    cells = find(r"^Cells (\d+) macros (\d+)$", text, name)
    result["cells"], result["macros"] = int(cells.group(1)), int(cells.group(2))
    area = find(r"^Area (\S+) um2 core (\S+) um2 utilization (\S+) %$", text, name)
    result["area"], result["utilization"] = float(area.group(1)), float(area.group(3))
    for corner in ("WC", "BC"):
        section = find(rf"^Power corner {corner}\n(?:.*\n)*?^Total +(?:\S+ +){{3}}(\S+)", text, name)
        result[f"power {corner}"] = float(section.group(1))

    result["groups"] = re.findall(
        r"^Group (\S+) corner (\S+) setup worst (\S+) ps endpoints (\d+)$", text, re.MULTILINE)

    if stage == "route":
        result["unrouted"] = int(find(r"^Unrouted nets (\d+)$", text, name).group(1))
        drc = reports / "5_route_drc.rpt"
        if not drc.is_file():
            raise MissingReport(f"{drc} is missing")
        result["drc"] = len(re.findall(r"violation type", drc.read_text()))
    return result


def misses(result):
    found = []
    if result["timed"] != "route":
        found.append("not routed")
    for key in ("setup WC", "hold WC", "setup BC", "hold BC"):
        if result[key][0] < 0:
            found.append(f"{key} {result[key][0]:.1f} ps")
    for key in ("recovery", "removal"):
        if result[key] is not None and result[key] < 0:
            found.append(f"{key} {result[key]:.1f} ps")
    if result.get("drc", 0) > 0:
        found.append(f"{result['drc']} DRC violations")
    if result.get("unrouted", 0) > 0:
        found.append(f"{result['unrouted']} unrouted nets")
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("work", help="the flow's work folder, with results, logs and reports")
    parser.add_argument("blocks", nargs="+", help="top:stage, stage cts, grt or route")
    args = parser.parse_args()

    header = ("Block", "Last stage", "Reached", "Setup WC", "Hold WC", "Setup BC", "Hold BC",
              "Recovery", "Removal", "Cells", "Macros", "Area um2", "Util %", "DRC",
              "Power WC W", "Power BC W", "Time min", "Peak GB")
    print("| " + " | ".join(header) + " |")
    print("|" + " --- |" * len(header))
    status = 0
    notes = []
    groups = []
    for block in args.blocks:
        top, stage = block.split(":")
        if stage not in NEEDED:
            print(f"| {top} | {stage} | unknown last stage |")
            status = 2
            continue
        folder = Path(args.work)
        results = folder / "results" / "asap7" / top / "base"
        logs = folder / "logs" / "asap7" / top / "base"
        reports = folder / "reports" / "asap7" / top / "base"
        reached = stage_reached(results) or "none"
        seconds, peak_kb = run_cost(logs)
        cost = [f"{seconds / 60:.0f}", f"{peak_kb * 1024 / 1e9:.1f}"]
        if reached != NEEDED[stage]:
            row = [top, stage, reached, *["-"] * 13, *cost]
            print("| " + " | ".join(row) + " |")
            notes.append(f"{top}: stopped after {reached}, {stop_reason(logs, results)}")
            status = max(status, 1)
            continue
        try:
            result = read_signoff(reports, stage)
        except MissingReport as error:
            print(f"| {top} | {stage} | {reached} | missing report: {error} |")
            status = 2
            continue
        slack = [f"{result[k][0]:.1f} / {result[k][1]:.1f}"
                 for k in ("setup WC", "hold WC", "setup BC", "hold BC")]
        reset = ["-" if result[k] is None else f"{result[k]:.1f}" for k in ("recovery", "removal")]
        row = [top, stage, reached, *slack, *reset, str(result["cells"]), str(result["macros"]),
               f"{result['area']:.0f}", f"{result['utilization']:.1f}",
               str(result.get("drc", "-")), f"{result['power WC']:.3g}",
               f"{result['power BC']:.3g}", *cost]
        print("| " + " | ".join(row) + " |")
        for group, corner, slack, count in result["groups"]:
            groups.append(f"{top} {group} ({count} endpoints) setup {corner} {float(slack):.1f} ps")
        found = misses(result)
        if found:
            notes.append(f"{top}: " + ", ".join(found))
            status = max(status, 1)
    print("\nSlack is worst / total in ps, reset recovery and removal the worst of both corners "
          "(- for a unit without a reset on its flops).")
    print("Time is the sum of the flow's steps and peak memory that of its largest step.")
    for group in groups:
        print("Group " + group)
    for note in notes:
        print("Miss " + note)
    return status


if __name__ == "__main__":
    sys.exit(main())
