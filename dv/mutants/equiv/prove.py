#!/usr/bin/env python3
"""Prove that the reset value of the engine's lag-two registers is never read (mutant M13)."""

import argparse
import os
import pathlib
import shutil
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[2]
WORK = ROOT / "build" / "mutants" / "equiv"
ENGINE = ROOT / "rtl" / "srdc_engine.sv"

# Task name and the status sby must report for it
TASKS = {"proof": "PASS", "cur_control": "FAIL", "prev_control": "FAIL"}


def patch_engine(dest):
    """Copy the engine with the harness included in front of its endmodule."""
    lines = ENGINE.read_text().split("\n")
    ends = [i for i, text in enumerate(lines) if text.strip() == "endmodule"]
    if len(ends) != 1:
        sys.exit(f"expected one endmodule in {ENGINE.name}, found {len(ends)}")
    lines.insert(ends[0], '`include "l2_reset.svh"')
    dest.write_text("\n".join(lines))


def run_task(task):
    # abc can hang under a long TMPDIR, so point it at /tmp
    env = dict(os.environ, TMPDIR="/tmp")
    result = subprocess.run(["sby", "-f", "l2_reset.sby", task], cwd=WORK, env=env, capture_output=True, text=True)
    (WORK / f"{task}.log").write_text(result.stdout + result.stderr)
    status_file = WORK / f"l2_reset_{task}" / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    return status


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--controls", action="store_true",
                        help="also run the weakened assertions, which must fail")
    args = parser.parse_args()

    if shutil.which("sby") is None:
        print("sby is not on PATH")
        return 1
    WORK.mkdir(parents=True, exist_ok=True)
    patch_engine(WORK / "srdc_engine.sv")
    for name in ("l2_reset.svh", "l2_reset.sby"):
        shutil.copy(HERE / name, WORK / name)

    tasks = list(TASKS) if args.controls else ["proof"]
    failed = 0
    for task in tasks:
        status = run_task(task)
        ok = status == TASKS[task]
        print(f"{task}: {status} ({'as expected' if ok else 'expected ' + TASKS[task]})")
        failed += not ok
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
