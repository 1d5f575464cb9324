#!/usr/bin/env python3
"""Build and run the head-offset estimator testbench on vectors from the bit-exact model."""
import argparse
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(Path(__file__).resolve().parent))

import gen_vectors  # noqa: E402

FILES = ["rtl/srdc_pkg.sv", "rtl/srdc_eq_pkg.sv", "rtl/srdc_est_pkg.sv", "rtl/srdc_fifo.sv",
         "rtl/srdc_offset_products.sv", "rtl/srdc_offset_windows.sv", "rtl/srdc_offset_dec.sv",
         "rtl/srdc_offset_est.sv", "dv/offset/srdc_offset_tb.sv"]

# Name, seed, number of random sectors after the directed ones, and the directed set
RUNS = [("directed", 1, 0, "directed"), ("random_a", 2, 24, "directed"), ("random_b", 3, 24, "directed"),
        ("mode_three", 4, 0, "mode_three")]


def build(build_dir, coverage):
    cmd = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
           "-O2", "--x-assign", "unique", "--x-initial", "unique", "-Irtl", "--top-module", "srdc_offset_tb",
           "--Mdir", str(build_dir / "obj"), "-o", "Vtb", "-j", "2"] + FILES
    if coverage:
        cmd[1:1] = ["--coverage-line", "--coverage-user", "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0"]
    result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stdout[-3000:], result.stderr[-3000:])
    return result.returncode == 0


def run(build_dir, name, seed, random_count, case_set, coverage):
    run_dir = build_dir / "run" / name
    sectors, reports, entries = gen_vectors.generate(run_dir, seed, random_count, case_set)
    cmd = [str(build_dir / "obj" / "Vtb"), f"+dir={run_dir}", f"+verilator+seed+{seed}", "+verilator+rand+reset+2"]
    if coverage:
        cmd.append(f"+verilator+coverage+file+{run_dir / 'coverage.dat'}")
    try:
        result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True, timeout=600)
    except subprocess.TimeoutExpired:
        return False, "timeout"
    log = result.stdout + result.stderr
    (run_dir / "sim.log").write_text(log)
    lines = log.splitlines()
    if result.returncode != 0 or "TEST PASSED" not in log:
        bad = [line for line in lines if "ERROR" in line or "Assertion" in line or "%Error" in line]
        return False, "; ".join(bad[:4]) or f"simulator exit {result.returncode}"
    latency = "; ".join(line for line in lines if line.startswith("decision latency"))
    if reports == 0 or entries == 0:
        return False, f"vectors hold {reports} reports and {entries} bank entries"
    return True, f"{sectors} sectors, {reports} reports, {entries} bank entries; {latency}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("runs", nargs="*", help="run names, all by default")
    parser.add_argument("--build-dir", help="build and run folder (default build/offset, or "
                        "build/coverage/offset with --coverage)")
    parser.add_argument("--coverage", action="store_true", help="build with line and cover-point coverage")
    args = parser.parse_args()
    default = ROOT / "build" / ("coverage/offset" if args.coverage else "offset")
    build_dir = Path(args.build_dir).resolve() if args.build_dir else default
    build_dir.mkdir(parents=True, exist_ok=True)
    runs = [r for r in RUNS if not args.runs or r[0] in args.runs]
    if not runs or not build(build_dir, args.coverage):
        print(f"0 passed, {max(len(runs), 1)} failed")
        return 1
    passed = failed = 0
    for name, seed, random_count, case_set in runs:
        ok, message = run(build_dir, name, seed, random_count, case_set, args.coverage)
        if ok:
            passed += 1
            print(f"PASS {name}: {message}")
        else:
            failed += 1
            print(f"FAIL {name}: {message}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
