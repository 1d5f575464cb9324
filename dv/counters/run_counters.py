#!/usr/bin/env python3
"""Build and run the counter testbench."""
import argparse
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
FILES = ["rtl/srdc_pkg.sv", "rtl/srdc_regs_pkg.sv", "rtl/srdc_fe_pkg.sv", "rtl/srdc_sector_counters.sv",
         "rtl/srdc_nco.sv", "dv/counters/srdc_counters_tb.sv"]
TESTS = ["counters"]


def build(build_dir, coverage):
    cmd = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-O2",
           "--x-assign", "unique", "--x-initial", "unique", "-Irtl", "--top-module", "srdc_counters_tb",
           "--Mdir", str(build_dir / "obj"), "-o", "Vtb", "-j", "2"] + FILES
    if coverage:
        cmd[1:1] = ["--coverage-line", "--coverage-user", "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0"]
    result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stdout[-3000:], result.stderr[-3000:])
    return result.returncode == 0


def run_test(build_dir, name, coverage):
    run_dir = build_dir / "run" / name
    run_dir.mkdir(parents=True, exist_ok=True)
    cmd = [str(build_dir / "obj" / "Vtb"), f"+test={name}", "+verilator+rand+reset+2"]
    if coverage:
        cmd.append(f"+verilator+coverage+file+{run_dir / 'coverage.dat'}")
    try:
        result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True, timeout=300)
    except subprocess.TimeoutExpired:
        return False, "timeout"
    log = result.stdout + result.stderr
    (run_dir / "sim.log").write_text(log)
    if result.returncode != 0 or f"PASS {name}" not in log or "%Error" in log:
        lines = [line for line in log.split("\n") if "ERROR" in line or "%Error" in line]
        return False, "; ".join(lines[:4]) or f"simulator exit {result.returncode}"
    return True, "counts held at their limits"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("tests", nargs="*", help="test names, all by default")
    parser.add_argument("--build-dir", help="build and run folder (default build/counters, or "
                        "build/coverage/counters with --coverage)")
    parser.add_argument("--coverage", action="store_true", help="build with line and cover-point coverage")
    args = parser.parse_args()
    default = ROOT / "build" / ("coverage/counters" if args.coverage else "counters")
    build_dir = Path(args.build_dir).resolve() if args.build_dir else default
    build_dir.mkdir(parents=True, exist_ok=True)
    if not build(build_dir, args.coverage):
        print("build failed")
        print(f"0 passed, {len(TESTS)} failed")
        return 1
    passed = failed = 0
    for name in TESTS:
        if args.tests and name not in args.tests:
            continue
        ok, note = run_test(build_dir, name, args.coverage)
        print(f"{'PASS' if ok else 'FAIL'} {name}: {note}")
        passed += ok
        failed += not ok
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
