#!/usr/bin/env python3
"""Build the detector testbenches, run their tests and check them against the model."""

import argparse
import os
import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
BUILD = ROOT / "build" / "detector"
OUTPUT_SIDE = [
    "rtl/srdc_pkg.sv",
    "rtl/srdc_fifo.sv",
    "rtl/srdc_ram_1p.sv",
    "rtl/srdc_ram_1r1w.sv",
    "rtl/srdc_reassembly.sv",
    "rtl/srdc_out_fifo.sv",
]
DETECTOR = [
    "rtl/srdc_engine_ctl.sv",
    "rtl/srdc_engine_bm.sv",
    "rtl/srdc_engine_cand.sv",
    "rtl/srdc_engine_acs.sv",
    "rtl/srdc_engine_runner.sv",
    "rtl/srdc_engine_l2.sv",
    "rtl/srdc_engine_best.sv",
    "rtl/srdc_engine.sv",
    "rtl/srdc_traceback.sv",
    "rtl/srdc_sova_rel.sv",
    "rtl/srdc_sova_obuf.sv",
    "rtl/srdc_sova.sv",
    "rtl/srdc_engine_inbuf.sv",
    "rtl/srdc_dispatch.sv",
    "rtl/srdc_detector.sv",
]
BENCHES = {
    "reasm": ("srdc_reasm_tb", OUTPUT_SIDE + ["dv/detector/srdc_reasm_tb.sv"]),
    "det": ("srdc_det_tb", OUTPUT_SIDE + DETECTOR + ["dv/detector/srdc_det_tb.sv"]),
    "inbuf": ("srdc_inbuf_tb", OUTPUT_SIDE + ["rtl/srdc_engine_inbuf.sv", "dv/detector/srdc_inbuf_tb.sv"]),
}

# Engine input buffer alone: name, plusargs
INBUF_TESTS = [
    ("inbuf_steady", "+seed=21 +segments=100 +gap_pct=80 +ready_pct=100"),
    ("inbuf_short", "+seed=22 +segments=2000 +max_cols=20 +gap_pct=0 +ready_pct=50"),
    ("inbuf_overrun", "+seed=23 +segments=150 +gap_pct=20 +stall_pct=5 +stall_max=800 +expect_overrun=1"),
    ("inbuf_overrun_slow", "+seed=24 +segments=300 +gap_pct=0 +ready_pct=30 +expect_overrun=1"),
]

# Reassembly and output FIFO: name, plusargs, checker options
REASM_TESTS = [
    ("steady", "+seed=1 +sectors=60 +ready_pct=90 +block_min=64 +block_max=90", ["--no-overflow"]),
    ("short", "+seed=2 +sectors=300 +max_len=140 +empty_pct=40 +rec_gap_max=40", ["--no-overflow"]),
    ("edges", "+seed=3 +sectors=200 +max_len=70 +conv_pct=50 +block_min=1 +block_max=8", []),
    ("fast_engines", "+seed=4 +sectors=60 +block_min=1 +block_max=20 +rec_gap_max=10 +ready_pct=70", []),
    ("stalls", "+seed=5 +sectors=80 +stall_pct=4 +stall_max=900 +rec_gap_max=60", ["--expect-overflow"]),
    ("stall_short", "+seed=6 +sectors=400 +max_len=300 +empty_pct=30 +stall_pct=3 +stall_max=1500", ["--expect-overflow"]),
    ("reserve", "+seed=19 +sectors=400 +max_len=2000 +empty_pct=60 +stall_pct=10 +stall_max=3000 +rec_gap_max=5", ["--expect-overflow"]),
    ("flush_idle", "+seed=7 +sectors=40 +flush_after=15", ["--expect-truncated"]),
    ("flush_busy", "+seed=8 +sectors=40 +flush_after=12 +ready_pct=40 +stall_pct=5 +stall_max=400", ["--expect-truncated"]),
    ("flush_stalled", "+seed=9 +sectors=60 +flush_after=30 +stall_pct=8 +stall_max=2000", ["--expect-truncated"]),
    ("flush_first_beat", "+seed=18 +sectors=40 +flush_after=20 +flush_on_first=1 +ready_pct=50", ["--expect-truncated"]),
    ("flush_mid_packet", "+seed=25 +sectors=40 +flush_after=20 +flush_mid_packet=1 +ready_pct=60", ["--expect-truncated"]),
    ("flush_mid_stall", "+seed=26 +sectors=60 +flush_after=30 +flush_mid_packet=1 +stall_pct=8 +stall_max=600", ["--expect-truncated"]),
    ("flush_overflowed", "+seed=27 +sectors=60 +flush_after=30 +flush_on_overflow=1 +stall_pct=8 +stall_max=2000", ["--expect-truncated", "--expect-kept"]),
    ("reset_busy", "+seed=10 +sectors=40 +reset_after=15 +ready_pct=60", []),
    ("reset_stalled", "+seed=17 +sectors=50 +reset_after=25 +stall_pct=8 +stall_max=1500", []),
]

# Whole detector: name, generator options, plusargs, checker options
DET_TESTS = [
    ("det_mixed", "--seed 11 --sectors 10", "+seed=11", []),
    ("det_edges", "--seed 12 --lengths 1024,1025,1034,1087,1088,1089,2048,1,63,64,65,0,4", "+seed=12", []),
    ("det_short", "--seed 13 --sectors 40 --max-len 300 --empty-pct 25", "+seed=13 +gap_pct=5", []),
    ("det_conv", "--seed 14 --sectors 6 --conv-pct 100 --max-len 5000", "+seed=14", []),
    ("det_dr9", "--seed 15 --lengths " + ",".join(["1100"] * 12), "+seed=15 +gap_pct=17", []),
    ("det_flush", "--seed 17 --sectors 14 --max-len 2500 --flush-after 7", "+seed=17 +flush_delay=1500", []),
    ("det_flush_early", "--seed 18 --sectors 12 --max-len 4000 --flush-after 6", "+seed=18 +flush_delay=20", ["--expect-cut"]),
    ("det_full_rate", "--seed 16 --lengths 9000,9000,4096", "+seed=16 +gap_pct=0 +ready_pct=100", []),
    # Reset of zero to three clocks from random flop contents, then a quiet spell before the first beat
    ("det_short_reset_0", "--seed 20 --sectors 12 --max-len 1500 --empty-pct 20", "+seed=20 +reset_clocks=0 +quiet_clocks=400", []),
    ("det_short_reset_1", "--seed 21 --sectors 12 --max-len 1500 --empty-pct 20", "+seed=21 +reset_clocks=1 +quiet_clocks=400", []),
    ("det_short_reset_2", "--seed 22 --sectors 12 --max-len 1500 --empty-pct 20", "+seed=22 +reset_clocks=2 +quiet_clocks=300", []),
    ("det_short_reset_3", "--seed 23 --sectors 12 --max-len 1500 --empty-pct 20", "+seed=23 +reset_clocks=3 +quiet_clocks=500", []),
    # Output held while slotless empty sectors fill the output FIFO and its closing-beat reserve, so
    # the reassembly stops, the engines wait for output room and the dispatch for record places
    ("det_hold", "--seed 19 --no-slot-empties --lengths " + ",".join(["0"] * 300 + ["4096"] * 3 + ["2000"] + ["0"] * 60),
     "+seed=19 +gap_pct=5 +ready_pct=100 +hold_from=0 +hold_clocks=12000",
     ["--expect-overrun", "--expect-overflow", "--expect-waits"]),
]


COVERAGE = False


def build(bench):
    top, sources = BENCHES[bench]
    out = BUILD / bench
    out.mkdir(parents=True, exist_ok=True)
    cmd = [
        "verilator",
        *(["--coverage-line", "--coverage-user", "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0"] if COVERAGE else []),
        "--binary",
        "--timing",
        "--assert",
        "-Wno-fatal",
        "-Wno-lint",
        "-Wno-style",
        "--x-assign",
        "unique",
        "--x-initial",
        "unique",
        "-Irtl",
        "--top-module",
        top,
        "-Mdir",
        str(out / "obj"),
        "-o",
        "Vtb",
        *sources,
    ]
    result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    (out / "build.log").write_text(result.stdout + result.stderr)
    if result.returncode != 0:
        print(result.stderr[-3000:])
    return result.returncode == 0


def simulate(bench, run_dir, plusargs):
    # Every run starts from random flop and memory contents
    seed = next((p.split("=")[1] for p in plusargs if p.startswith("+seed=")), "1")
    if COVERAGE:
        plusargs = [*plusargs, f"+verilator+coverage+file+{run_dir / 'coverage.dat'}"]
    sim = subprocess.run(
        [str(BUILD / bench / "obj" / "Vtb"), "+verilator+rand+reset+2", f"+verilator+seed+{seed}", *plusargs],
        cwd=ROOT,
        capture_output=True,
        text=True,
    )
    log = sim.stdout + sim.stderr
    (run_dir / "sim.log").write_text(log)
    if sim.returncode != 0 or "%Error" in log or "assertion" in log:
        print(f"{run_dir.name}: simulation failed, see {run_dir / 'sim.log'}")
        print("\n".join(log.splitlines()[-8:]))
        return False
    return True


def run_reasm(name, plusargs, options):
    run_dir = BUILD / "reasm" / name
    run_dir.mkdir(parents=True, exist_ok=True)
    if not simulate("reasm", run_dir, [*plusargs.split(), f"+out={run_dir}"]):
        return False
    check = subprocess.run([sys.executable, str(ROOT / "dv/detector/check_reasm.py"), str(run_dir), *options])
    return check.returncode == 0


def run_det(name, generate, plusargs, options):
    run_dir = BUILD / "det" / name
    run_dir.mkdir(parents=True, exist_ok=True)
    gen = subprocess.run([sys.executable, str(ROOT / "dv/detector/gen_det.py"), str(run_dir), *generate.split()])
    if gen.returncode != 0:
        print(f"{name}: stimulus generation failed")
        return False
    if not simulate("det", run_dir, [*plusargs.split(), f"+dir={run_dir}"]):
        return False
    check = subprocess.run([sys.executable, str(ROOT / "dv/detector/check_det.py"), str(run_dir), *options])
    return check.returncode == 0


def run_inbuf(name, plusargs):
    run_dir = BUILD / "inbuf" / name
    run_dir.mkdir(parents=True, exist_ok=True)
    if not simulate("inbuf", run_dir, plusargs.split()):
        return False
    return "PASS" in (run_dir / "sim.log").read_text()


def main():
    global BUILD, COVERAGE
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("tests", nargs="*", help="test names, all by default")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and cover-point coverage in build/coverage/detector")
    args = parser.parse_args()
    if args.coverage:
        COVERAGE = True
        BUILD = ROOT / "build" / "coverage" / "detector"
    os.chdir(ROOT)
    only = args.tests
    runners = [(REASM_TESTS, "reasm", run_reasm), (INBUF_TESTS, "inbuf", run_inbuf), (DET_TESTS, "det", run_det)]
    chosen = [(t, bench, runner) for tests, bench, runner in runners for t in tests if not only or t[0] in only]
    benches = {bench for _, bench, _ in chosen}
    for bench in sorted(benches):
        if not build(bench):
            print(f"build of {bench} failed")
            return 1
    passed = failed = 0
    for test, _, runner in chosen:
        ok = runner(*test)
        print(f"{test[0]}: {'PASS' if ok else 'FAIL'}")
        passed += ok
        failed += not ok
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
