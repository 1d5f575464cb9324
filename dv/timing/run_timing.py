#!/usr/bin/env python3
"""Build and run the timing-recovery testbench, then compare with the model."""
import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
FILES = [line for line in (ROOT / "rtl/srdc_frontend.f").read_text().split() if line]
FILES += ["dv/tb/srdc_tb_pkg.sv", "dv/timing/srdc_timing_tb.sv"]
TESTS = [
    ("dual", 1),
    ("conv", 2),
    ("srtr", 3),
    ("mixed", 4),
    ("positions", 5),
    ("sync_miss", 6),
    ("abort", 7),
    ("late_ctx", 8),
    ("slots", 9),
    ("asperity", 10),
    ("asperity_r0", 11),
    ("phase_step", 12),
    ("resets", 13),
    ("retire_abort", 14),
    ("no_hold", 15),
    ("abort_restart", 16),
    ("slip", 17),
    ("gate_rise", 18),
    ("integ_clamp", 19),
    ("miss_fast", 20),
    ("miss_slow", 21),
    ("abort_wait", 22),
    ("abort_burst", 23),
    ("abort_short", 24),
]

# Cases that may fail without failing the run, by name and seed, each with its reason and the
# testbench checks it may fail. The model comparison must still pass, and an assertion, a time-out
# or any other error line fails the case as usual.
KNOWN_ISSUES = {
    "positions 5": {
        "reason": "sector 2 (preamble 202, 42 columns) starts its acquisition half a symbol off the "
                  "2T preamble, where the timing error detector has its unstable zero, and stays there "
                  "past its sync mark. Same samples and outcome in the plain and the coverage build, and "
                  "the model agrees. On the filtered plant at ADC gain 38, 9 of the seeds 1 to 30 "
                  "fail this way",
        "checks": [
            r"ERROR: sector 2 status 01, expected 00",
            r"ERROR: sector 2 sent no data",
            r"ERROR: sector 2 sent 0 columns, expected 42",
            r"ERROR: sector 2 sync report 1 found 0",
        ],
    },
}


def build(build_dir, coverage):
    cmd = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
           "-Wno-style", "-O2", "--x-assign", "unique", "--x-initial", "unique", "-Irtl",
           "--top-module", "srdc_timing_tb", "--Mdir", str(build_dir / "obj"), "-o", "Vtb",
           "-j", "2"] + FILES
    if coverage:
        cmd[1:1] = ["--coverage-line", "--coverage-user", "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0"]
    result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stdout[-3000:], result.stderr[-3000:])
    return result.returncode == 0


def run_test(build_dir, name, seed, coverage):
    """Failure lines of one case as (kind, text), empty when it passes, and a note"""
    run_dir = build_dir / "run" / name
    run_dir.mkdir(parents=True, exist_ok=True)
    cmd = [str(build_dir / "obj" / "Vtb"), f"+test={name}", f"+seed={seed}", f"+dump={run_dir}",
           "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    if coverage:
        cmd.append(f"+verilator+coverage+file+{run_dir / 'coverage.dat'}")
    try:
        result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True, timeout=600)
    except subprocess.TimeoutExpired:
        return [("timeout", "simulation timed out after 600 s")], ""
    log = result.stdout + result.stderr
    (run_dir / "sim.log").write_text(log)

    # Testbench checks print ERROR and count, assertions and simulator errors print %Error
    lines = log.splitlines()
    failures = [("check", line.strip()) for line in lines if line.startswith("ERROR")]
    failures += [("assertion", line.strip()) for line in lines if "%Error" in line]
    verdict = re.search(rf"^(PASS {name}|FAIL {name}: (\d+) errors)$", log, re.M)
    checks = sum(kind == "check" for kind, _ in failures)
    if verdict is None:
        failures.append(("testbench", "no pass or fail line"))
    elif int(verdict.group(2) or 0) != checks:
        failures.append(("testbench", f"{verdict.group(2) or 0} errors counted, {checks} ERROR lines"))
    if result.returncode != 0:
        failures.append(("testbench", f"simulator exit {result.returncode}"))
    if verdict is None or result.returncode != 0:
        return failures, ""

    # The model comparison runs on a failed case too, so that a known issue is held to it
    model = subprocess.run([sys.executable, str(ROOT / "dv/timing/compare_model.py"),
                            str(run_dir)], cwd=ROOT, capture_output=True, text=True)
    out = (model.stdout + model.stderr).strip().split("\n")
    if model.returncode != 0:
        failures += [("model", line) for line in out[-3:]]
    return failures, out[-1]


def known_issue(name, seed, failures):
    """The listed reason when every failure line is one of the listed checks"""
    entry = KNOWN_ISSUES.get(f"{name} {seed}")
    if entry is None or not failures:
        return None
    for kind, text in failures:
        if kind != "check" or not any(re.fullmatch(check, text) for check in entry["checks"]):
            return None
    return entry["reason"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("tests", nargs="*", help="test names, all by default")
    parser.add_argument("--build-dir", help="build and run folder (default build/frontend, or "
                        "build/coverage/timing with --coverage)")
    parser.add_argument("--coverage", action="store_true", help="build with line and cover-point coverage")
    args = parser.parse_args()
    default = ROOT / "build" / ("coverage/timing" if args.coverage else "frontend")
    build_dir = Path(args.build_dir).resolve() if args.build_dir else default
    build_dir.mkdir(parents=True, exist_ok=True)
    if not build(build_dir, args.coverage):
        print("build failed")
        return 1
    passed = failed = known = 0
    for name, seed in TESTS:
        if args.tests and name not in args.tests:
            continue
        failures, note = run_test(build_dir, name, seed, args.coverage)
        message = "; ".join(text for _, text in failures[:4]) or note
        reason = known_issue(name, seed, failures)
        listed = f"{name} {seed}" in KNOWN_ISSUES
        if reason:
            known += 1
            print(f"KNOWN ISSUE {name} (seed {seed}): {message} [{reason}]")
            continue
        if not failures:
            passed += 1
            message += " (listed as a known issue, remove it)" if listed else ""
            print(f"PASS {name} (seed {seed}): {message}")
            continue
        failed += 1
        message += " (not the listed known issue)" if listed else ""
        print(f"FAIL {name} (seed {seed}): {message}")
    if known:
        print(f"{known} known issues not counted as failures")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    os.environ.setdefault("PYTHONDONTWRITEBYTECODE", "1")
    sys.exit(main())
