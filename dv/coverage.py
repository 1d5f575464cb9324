#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the RTL over the unit and top-level testbenches."""

import argparse
import importlib.util
import os
import pathlib
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[1]
BUILD = ROOT / "build" / "coverage"
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
GOAL = 90.0

# Each bench: runner command, and how its runs and their data files are found. Every file that
# matches the run pattern marks one simulation, which must have left the named data file beside it.
PY = sys.executable
BENCHES = {
    "engine": ([PY, "dv/engine/run_engine.py", "--coverage"], {}, "*.log", "{stem}.dat"),
    "sova": ([PY, "dv/sova/run_sova.py", "--coverage"], {}, "*.out", "{stem}.dat"),
    "eq": (["sh", "dv/eq/run.sh"], {"COVERAGE": "1"}, "*.log", "{stem}.dat"),
    "detector": ([PY, "dv/detector/run.py", "--coverage"], {}, "*/*/sim.log", "coverage.dat"),
    "seqregs": (["sh", "dv/seqregs/run.sh"], {"COVERAGE": "1"}, "build.log", "coverage.dat"),
    "timing": ([PY, "dv/timing/run_timing.py", "--coverage"], {}, "run/*/sim.log", "coverage.dat"),
    "ingress": ([PY, "dv/ingress/run_ingress.py", "--coverage"], {}, "run/*/sim.log", "coverage.dat"),
    "counters": ([PY, "dv/counters/run_counters.py", "--coverage"], {}, "run/*/sim.log", "coverage.dat"),
    "offset": ([PY, "dv/offset/run_offset.py", "--coverage"], {}, "run/*/sim.log", "coverage.dat"),
    "top": ([PY, "dv/run_tests.py", "--coverage"], {}, "tests/*/sim.log", "coverage.dat"),
}
NOT_RUNS = {"build.log"}


def top_level_runner():
    spec = importlib.util.spec_from_file_location("run_tests", ROOT / "dv" / "run_tests.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def known_issue(runner, name, seed):
    return f"{name} {seed}" in runner.KNOWN_ISSUES


def top_tests(requested):
    """Names of the top-level tests of the default list, known issues included."""
    runner = top_level_runner()
    tests = runner.read_test_list(runner.CASES / "tests.txt", False)
    names = []
    for test in tests:
        if requested and test["name"] not in requested:
            continue
        if test["name"] not in names:
            names.append(test["name"])
    return names


def run_bench(name, jobs, requested):
    command, env, pattern, _ = BENCHES[name]
    folder = BUILD / name
    for stale in list(folder.rglob("*.dat")) + list(folder.glob(pattern)):
        stale.unlink()
    command = list(command)
    if name == "top":
        names = top_tests(requested)
        if not names:
            print("top: no test selected")
            return False
        command += ["-j", str(jobs)] + names
    log = BUILD / f"{name}.log"
    start = time.monotonic()
    with open(log, "w") as handle:
        result = subprocess.run(command, cwd=ROOT, env={**os.environ, **env}, stdout=handle,
                                stderr=subprocess.STDOUT)
    seconds = time.monotonic() - start
    state = "passed"
    if result.returncode != 0:
        state = f"FAILED (exit {result.returncode}, see {log.relative_to(ROOT)})"
    print(f"{name}: tests {state}, {seconds:.0f} s", flush=True)
    return result.returncode == 0


def data_files(name):
    """Data files of one bench, the runs that left none, and the known issues among those."""
    _, _, pattern, data = BENCHES[name]
    folder = BUILD / name
    found, missing, excused = [], [], []
    runner = top_level_runner()
    for marker in sorted(folder.glob(pattern)):
        if pattern != "build.log" and marker.name in NOT_RUNS:
            continue
        path = marker.parent / data.format(stem=marker.stem)
        if path.exists():
            found.append(path)
        elif name == "top" and known_issue(runner, *marker.parent.name.rsplit("_", 1)):
            excused.append(path)
        else:
            missing.append(path)

    # Every test of the default top-level list must have run with coverage
    if name == "top":
        for test in runner.read_test_list(runner.CASES / "tests.txt", False):
            path = folder / "tests" / f"{test['name']}_{test['seed']}" / data
            if path not in found + missing + excused:
                missing.append(path)
    return found, missing, excused


def stale_files(files):
    """Data files older than an RTL source, which the last runs did not cover."""
    newest = max(path.stat().st_mtime for path in (ROOT / "rtl").iterdir() if path.is_file())
    return [path for path in files if path.stat().st_mtime < newest]


# Coverage data

def parse_data(path):
    """Points of a Verilator coverage file as (fields, count)."""
    points = []
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        body, count = line[3:].rsplit("' ", 1)
        fields = {}
        for item in body.split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        points.append((fields, int(count)))
    return points


def relative(path):
    try:
        return str(pathlib.Path(path).resolve().relative_to(ROOT))
    except ValueError:
        return path


def module_points(points):
    """Fold every instance of a module onto one point: hit when any instance hit it."""
    merged = {}
    for fields, count in points:
        key = (relative(fields["f"]), int(fields["l"]), fields.get("n", ""), fields["t"],
               fields.get("o", ""))
        merged[key] = merged.get(key, 0) + count
    return merged


def read_exclusions():
    """Entries of the exclusion file as (file, text, reason); a malformed line is an error."""
    entries, errors = [], []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        parts = [part.strip() for part in line.split(" | ")]
        if len(parts) != 3 or not all(parts):
            errors.append(f"{EXCLUSIONS.name}:{number}: need file | line text | reason")
            continue
        entries.append(tuple(parts))
    return entries, errors


def apply_exclusions(points, entries):
    """Drop points on excluded lines. Returns the kept points, the dropped ones and unused entries."""
    sources = {}
    excluded_lines = {}
    used = set()
    for index, (name, text, _) in enumerate(entries):
        if name not in sources:
            path = ROOT / name
            sources[name] = path.read_text().splitlines() if path.exists() else []
        for number, source in enumerate(sources[name], 1):
            if text in source:
                excluded_lines.setdefault((name, number), index)
    kept, dropped = {}, {}
    for key, count in points.items():
        index = excluded_lines.get(key[:2])
        if index is None:
            kept[key] = count
        else:
            dropped[key] = count
            used.add(index)
    unused = [entries[i] for i in range(len(entries)) if i not in used]
    return kept, dropped, unused


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def rtl_modules():
    """RTL files with procedural code, which must show up in the data. A module of only
    instances and continuous assignments has no line points."""
    found = []
    for path in sorted((ROOT / "rtl").glob("*.sv")):
        if re.search(r"^\s*always(_ff|_comb|_latch)?\b", path.read_text(), re.MULTILINE):
            found.append(str(path.relative_to(ROOT)))
    return found


def report(points, dropped, out):
    rows = {}
    for (name, line, _, kind, _), count in points.items():
        if not name.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        row = rows.setdefault(name, {"line": [0, 0], "branch": [0, 0]})
        row[kind][1] += 1
        row[kind][0] += count > 0
    for name in rtl_modules():
        rows.setdefault(name, {"line": [0, 0], "branch": [0, 0], "no data": True})
    lines = [f"{'file':34} {'lines':>15} {'branches':>15}"]
    totals = {"line": [0, 0], "branch": [0, 0]}
    for name in sorted(rows):
        row = rows[name]
        cells = []
        for kind in ("line", "branch"):
            hit, total = row[kind]
            totals[kind][0] += hit
            totals[kind][1] += total
            cells.append(f"{hit:5}/{total:<5} {percent(hit, total):5.1f}%")
        note = "  no data" if row.get("no data") else ""
        lines.append(f"{name:34} {cells[0]:>15} {cells[1]:>15}{note}")
    cells = [f"{h:5}/{t:<5} {percent(h, t):5.1f}%" for h, t in totals.values()]
    lines.append(f"{'total':34} {cells[0]:>15} {cells[1]:>15}")
    lines.append(f"excluded points: {len(dropped)}")
    text = "\n".join(lines)
    print(text)
    out.write_text(text + "\n")
    missing = [name for name, row in rows.items() if row.get("no data")]
    return percent(*totals["line"]), percent(*totals["branch"]), missing


def write_missed(points, out):
    """Every RTL point not hit, with its source line."""
    sources = {}
    rows = []
    for (name, line, _, kind, comment), count in sorted(points.items()):
        if count or not name.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        if name not in sources:
            sources[name] = (ROOT / name).read_text().splitlines()
        text = sources[name][line - 1].strip() if line <= len(sources[name]) else ""
        rows.append(f"{name}:{line} {kind} {comment}: {text}")
    out.write_text("\n".join(rows) + "\n")


def cover_points(points):
    """Test-plan cover points (any testbench under dv/) and design cover points (RTL), with their
    hit counts."""
    plan, design = {}, {}
    for (name, line, _, kind, comment), count in points.items():
        if kind != "user" or not name.startswith(("dv/", "rtl/")):
            continue
        target = plan if name.startswith("dv/") else design
        label = f"{comment} ({name}:{line})"
        target[label] = target.get(label, 0) + count
    return plan, design


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--benches", nargs="*", default=list(BENCHES), choices=list(BENCHES),
                        help="benches to run (default all)")
    parser.add_argument("--top-tests", nargs="*", default=[], help="top-level tests (default the whole list)")
    parser.add_argument("--report-only", action="store_true", help="merge and check the data already there")
    parser.add_argument("-j", "--jobs", type=int, default=2)
    args = parser.parse_args()
    BUILD.mkdir(parents=True, exist_ok=True)
    failures = []

    # Simulations
    if not args.report_only:
        for name in args.benches:
            if not run_bench(name, args.jobs, args.top_tests):
                failures.append(f"{name} tests failed")

    # Data files
    files = []
    for name in BENCHES:
        found, missing, excused = data_files(name)
        files += found
        if not found:
            failures.append(f"{name}: no coverage data")
        for path in missing:
            failures.append(f"{name}: missing {relative(path)}")
        for path in excused:
            print(f"{name}: no data from the known issue {path.parent.name}")
    for path in stale_files(files):
        failures.append(f"older than the RTL: {relative(path)}")
    if not files:
        print("no coverage data")
        print("0 passed, 1 failed")
        return 1

    # Merge, annotate and read back
    merged = BUILD / "merged.dat"
    steps = [
        ["verilator_coverage", "--write", str(merged)] + [str(f) for f in files],
        ["verilator_coverage", "--write-info", str(BUILD / "merged.info"), str(merged)],
        ["verilator_coverage", "--annotate", str(BUILD / "annotated"), "--annotate-min", "1", str(merged)],
    ]
    for step in steps:
        result = subprocess.run(step, cwd=ROOT, capture_output=True, text=True)
        if result.returncode != 0:
            print(f"{' '.join(step[:2])} failed: {result.stderr.strip()[-500:]}")
            print("0 passed, 1 failed")
            return 1
    points = module_points(parse_data(merged))

    # Exclusions
    entries, errors = read_exclusions()
    failures += errors
    points, dropped, unused = apply_exclusions(points, entries)
    for name, text, _ in unused:
        failures.append(f"exclusion matches no point: {name} | {text}")

    # Figures
    lines, branches, no_data = report(points, dropped, BUILD / "summary.txt")
    write_missed(points, BUILD / "missed.txt")
    checks = {
        f"line points {lines:.1f}% (goal {GOAL:.0f}%)": lines >= GOAL,
        f"branch points {branches:.1f}% (goal {GOAL:.0f}%)": branches >= GOAL,
    }
    for name in no_data:
        failures.append(f"{name}: no coverage data, no bench instantiates it")

    # Cover points
    plan, design = cover_points(points)
    missed = sorted(label for label, count in plan.items() if count == 0)
    print(f"test-plan cover points: {len(plan) - len(missed)} of {len(plan)} hit")
    for label in missed:
        print(f"  not hit: {label}")
    design_missed = sorted(label for label, count in design.items() if count == 0)
    print(f"design cover points: {len(design) - len(design_missed)} of {len(design)} hit")
    for label in design_missed:
        print(f"  not hit: {label}")
    label = f"test-plan cover points: {len(plan) - len(missed)} of {len(plan)} hit"
    checks[label] = bool(plan) and not missed

    for failure in failures:
        print(f"FAIL {failure}")
    for label, ok in checks.items():
        print(f"{'PASS' if ok else 'FAIL'} {label}")
    passed = sum(checks.values()) + (not failures)
    failed = len(checks) - sum(checks.values()) + (len(failures) > 0)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
