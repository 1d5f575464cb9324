#!/usr/bin/env python3
"""Run the formal proofs, the waiver proofs of the mutant table and a Verilator lint of the wrappers."""

import argparse
import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
WORK = ROOT / "build" / "formal"
JOBS = 2

sys.path.insert(0, str(ROOT / "dv" / "mutants"))
sys.path.insert(0, str(ROOT / "dv"))
from draw import read_table  # noqa: E402
from jobserver import SLOTS  # noqa: E402

# Each sby file with the status every task must end in. A control task weakens the check or
# drops an assumption, so it must fail, or the proof next to it says nothing.
PROOFS = {
    "srdc_fifo.sby": {"depth4": "PASS", "depth3": "PASS", "control": "FAIL"},
    "srdc_out_fifo.sby": {"proof": "PASS", "order": "PASS", "flush": "PASS", "control_close": "FAIL",
                          "control_order": "FAIL", "control_flush": "FAIL"},
    "srdc_sova.sby": {"proof": "PASS", "control": "FAIL"},
    "srdc_sequencer.sby": {"proof": "PASS", "control": "FAIL", "control_track": "FAIL"},
    "srdc_reassembly.sby": {"proof": "PASS", "order": "PASS", "control": "FAIL", "control_order": "FAIL"},
    "srdc_detector.sby": {"proof": "PASS", "control": "FAIL", "control_room": "FAIL"},
}

# Rows of the mutant table proved equivalent by prove.py. Every waived or proved row must be here.
WAIVERS = ["M13", "M28", "M33", "M34", "M41", "M54", "M56", "M60", "M62"]

# Wrappers linted by Verilator with their concurrent assertions, and the RTL each one needs
WRAPPERS = {
    "srdc_fifo_formal": ["srdc_fifo.sv"],
    "srdc_out_fifo_formal": ["srdc_pkg.sv", "srdc_ram_1r1w.sv", "srdc_out_fifo.sv"],
    "srdc_sova_formal": ["srdc_pkg.sv", "srdc_ram_1p.sv", "srdc_ram_1r1w.sv", "srdc_traceback.sv",
                         "srdc_sova_rel.sv", "srdc_sova_obuf.sv", "srdc_sova.sv"],
    "srdc_sequencer_formal": ["srdc_pkg.sv", "srdc_regs_pkg.sv", "srdc_fifo.sv", "srdc_ram_1p.sv",
                              "srdc_sector_counters.sv", "srdc_sequencer.sv"],
    "srdc_reassembly_formal": ["srdc_pkg.sv", "srdc_fifo.sv", "srdc_reassembly.sv"],
    "srdc_detector_formal": ["srdc_pkg.sv", "srdc_fifo.sv", "srdc_dispatch.sv", "srdc_detector.sv"],
}

# Port-only stand-ins that a wrapper reads in place of the units it leaves open
STUBS = {"srdc_detector_formal": ["srdc_detector_stubs.sv"]}


def run(command, cwd, log, timeout):
    """Run a command into a log file; a time-out counts as a failure."""
    # abc can hang under a long TMPDIR, so point it at /tmp
    env = dict(os.environ, TMPDIR="/tmp")
    with SLOTS.slot(), open(log, "w") as out:
        start = time.time()
        try:
            code = subprocess.run(command, cwd=cwd, env=env, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            code = None
    return code, time.time() - start


def run_sby(name, task, expected, timeout):
    stem = name.removesuffix(".sby")
    shutil.rmtree(WORK / f"{stem}_{task}", ignore_errors=True)
    code, seconds = run(["sby", "-f", name, task], WORK, WORK / f"{stem}_{task}.log", timeout)
    status_file = WORK / f"{stem}_{task}" / "status"
    if code is None:
        status = "TIMEOUT"
    elif status_file.exists():
        status = status_file.read_text().split()[0]
    else:
        status = "MISSING"
    return [(f"{stem} {task}", status, expected, seconds)]


def run_waiver(mutant, timeout):
    code, seconds = run([sys.executable, str(ROOT / "dv" / "mutants" / "equiv" / "prove.py"), mutant], ROOT,
                        WORK / f"waiver_{mutant}.log", timeout)
    status = {0: "PASS", None: "TIMEOUT"}.get(code, "FAIL")
    return [(f"{mutant} equivalence (dv/mutants/equiv/prove.py)", status, "PASS", seconds)]


def build_wrappers(timeout):
    results = []
    for top, sources in WRAPPERS.items():
        command = ["verilator", "--lint-only", "-Wall", "--assert", f"-I{ROOT / 'rtl'}", f"-I{HERE}",
                   "-DORDER", "-DFLUSH", str(ROOT / "rtl" / "lint.vlt"), str(HERE / "lint.vlt"), "--top-module", top]
        command += [str(ROOT / "rtl" / source) for source in sources]
        command += [str(HERE / stub) for stub in STUBS.get(top, [])] + [str(HERE / f"{top}.sv")]
        code, seconds = run(command, ROOT, WORK / f"{top}_verilator.log", timeout)
        status = {0: "PASS", None: "TIMEOUT"}.get(code, "FAIL")
        results.append((f"{top} Verilator lint", status, "PASS", seconds))
    return results


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-j", "--jobs", type=int, default=JOBS,
                        help=f"parallel jobs (default {JOBS}); under make -jN they also share make's N")
    parser.add_argument("--timeout", type=float, default=600, help="wall-clock limit of one run in seconds")
    parser.add_argument("--no-waivers", action="store_true", help="skip the equivalence proofs of mutants")
    args = parser.parse_args()

    missing = [tool for tool in ("sby", "yosys", "verilator") if shutil.which(tool) is None]
    missing += [name for name in PROOFS if not (HERE / name).exists()]
    if missing:
        print(f"missing: {', '.join(missing)}")
        return 1
    WORK.mkdir(parents=True, exist_ok=True)

    # A waived or proved row of the mutant table needs its proof here
    unproved = [row["id"] for row in read_table()
                if row["status"] in ("waived", "proved") and row["id"] not in WAIVERS]
    if unproved and not args.no_waivers:
        print(f"waived without an equivalence proof: {', '.join(unproved)}")
        return 1

    # The waiver proofs take longest, so they start first
    for name in PROOFS:
        shutil.copy(HERE / name, WORK / name)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [] if args.no_waivers else [pool.submit(run_waiver, mutant, args.timeout) for mutant in WAIVERS]
        futures += [pool.submit(run_sby, name, task, expected, args.timeout)
                    for name, tasks in PROOFS.items() for task, expected in tasks.items()]
        futures.append(pool.submit(build_wrappers, args.timeout))
        results = [row for future in futures for row in future.result()]

    failed = 0
    for name, status, expected, seconds in results:
        ok = status == expected
        failed += not ok
        print(f"{name:48s} {status:8s} {seconds:6.0f} s  {'as expected' if ok else 'expected ' + expected}")
    print(f"{len(results) - failed} of {len(results)} runs as expected")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
