"""Build a small unit testbench with Verilator and run each of its +test= cases."""
import argparse
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]


def build(build_dir, top, files, coverage):
    cmd = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-O2",
           "--x-assign", "unique", "--x-initial", "unique", "-Irtl", "--top-module", top,
           "--Mdir", str(build_dir / "obj"), "-o", "Vtb", "-j", "2"] + files
    if coverage:
        cmd[1:1] = ["--coverage-line", "--coverage-user", "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0"]
    result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stdout[-3000:], result.stderr[-3000:])
    return result.returncode == 0


def run_test(build_dir, name, coverage, pass_note):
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
    return True, pass_note


def main(description, unit, top, files, tests, pass_note):
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("tests", nargs="*", help="test names, all by default")
    parser.add_argument("--build-dir", help=f"build and run folder (default build/{unit}, or "
                        f"build/coverage/{unit} with --coverage)")
    parser.add_argument("--coverage", action="store_true", help="build with line and cover-point coverage")
    args = parser.parse_args()
    default = ROOT / "build" / (f"coverage/{unit}" if args.coverage else unit)
    build_dir = Path(args.build_dir).resolve() if args.build_dir else default
    build_dir.mkdir(parents=True, exist_ok=True)
    if not build(build_dir, top, files, args.coverage):
        print("build failed")
        print(f"0 passed, {len(tests)} failed")
        return 1
    passed = failed = 0
    for name in tests:
        if args.tests and name not in args.tests:
            continue
        ok, note = run_test(build_dir, name, args.coverage, pass_note)
        print(f"{'PASS' if ok else 'FAIL'} {name}: {note}")
        passed += ok
        failed += not ok
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1
