#!/usr/bin/env python3
"""Prove surviving mutants equivalent with SymbiYosys (M13, M28, M33, M34 and M41)."""

import argparse
import os
import pathlib
import shutil
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[2]
WORK = ROOT / "build" / "mutants" / "equiv"

sys.path.insert(0, str(HERE.parent))
from draw import read_table  # noqa: E402


def only_line(lines, text, after=None):
    """Index of the one line that reads text, or of the first one after the line that reads after."""
    if after is not None:
        start = only_line(lines, after) + 1
        hits = [i for i in range(start, len(lines)) if lines[i].strip() == text][:1]
    else:
        hits = [i for i, line in enumerate(lines) if line.strip() == text]
    if len(hits) != 1:
        sys.exit(f"expected one line '{text}', found {len(hits)}")
    return hits[0]


def replace_line(lines, index, new):
    text = lines[index]
    lines[index] = text[:len(text) - len(text.lstrip())] + new


def m13_prepare(row):
    """Copy the engine with the harness included in front of its endmodule."""
    lines = (ROOT / "rtl" / "srdc_engine.sv").read_text().split("\n")
    lines.insert(only_line(lines, "endmodule"), '`include "l2_reset.svh"')
    (WORK / "srdc_engine.sv").write_text("\n".join(lines))


def mutant_line(row, lines):
    """The line run.py mutates: the nearest one to the recorded line that carries the old text."""
    recorded = int(row["line"])
    matches = sorted((abs(i + 1 - recorded), i) for i, text in enumerate(lines) if text.strip() == row["old"])
    if not matches or (len(matches) > 1 and matches[0][0] == matches[1][0]):
        sys.exit(f"{row['id']}: no single line of {row['file']} reads '{row['old']}'")
    return matches[0][1]


def m28_prepare(row):
    """Write the mutant and a control copy of the column assembly under their own module name."""
    lines = (ROOT / row["file"]).read_text().split("\n")

    # The mutant as run.py applies it
    mutant = list(lines)
    replace_line(mutant, mutant_line(row, lines), row["new"])

    # The same fault on the clear at the run start must be caught, or the miter proves nothing
    control = list(lines)
    replace_line(control, only_line(lines, row["old"], after="if (run_start_i) begin"), row["new"])

    for name, text in (("m28", mutant), ("control", control)):
        module = only_line(text, "module srdc_col_assembly")
        text[module] = "module srdc_col_assembly_mutant"
        (WORK / f"srdc_col_assembly_{name}.sv").write_text("\n".join(text))


def m41_prepare(row):
    """Write the mutant and a control copy of the output FIFO under their own module name."""
    lines = (ROOT / row["file"]).read_text().split("\n")

    # The mutant as run.py applies it
    mutant = list(lines)
    replace_line(mutant, mutant_line(row, lines), row["new"])

    # The same fault on the set of next_valid_q by a read landing behind a held beat must be caught
    control = list(lines)
    replace_line(control, only_line(lines, "next_valid_q <= 1'b1;"), row["new"])

    for name, text in (("m41", mutant), ("control", control)):
        module = only_line(text, "module srdc_out_fifo")
        text[module] = "module srdc_out_fifo_mutant"
        (WORK / f"srdc_out_fifo_{name}.sv").write_text("\n".join(text))


def lms_prepare(row):
    """Write the mutant copy of the LMS unit under its own module name."""
    lines = (ROOT / row["file"]).read_text().split("\n")
    replace_line(lines, mutant_line(row, lines), row["new"])
    lines[only_line(lines, "module srdc_eq_lms")] = "module srdc_eq_lms_mutant"
    (WORK / f"srdc_eq_lms_{row['id'].lower()}.sv").write_text("\n".join(lines))


# Per mutant: the proof files, how to prepare the copies, and the status sby must report per task,
# the proof first
PROOFS = {
    "M13": {
        "sby": "l2_reset.sby",
        "files": ["l2_reset.svh"],
        "prepare": m13_prepare,
        "tasks": {"proof": "PASS", "cur_control": "FAIL", "prev_control": "FAIL"},
    },
    "M28": {
        "sby": "m28_found.sby",
        "files": ["m28_miter.sv"],
        "prepare": m28_prepare,
        "tasks": {"proof": "PASS", "control": "FAIL"},
    },
    "M41": {
        "sby": "m41_prefetch.sby",
        "files": ["m41_miter.sv"],
        "prepare": m41_prepare,
        "tasks": {"proof": "PASS", "control": "FAIL"},
    },
    "M33": {
        "sby": "lms_valid_reset.sby",
        "files": ["lms_miter.sv"],
        "prepare": lms_prepare,
        "tasks": {"m33": "PASS", "m33_control": "FAIL"},
    },
    "M34": {
        "sby": "lms_valid_reset.sby",
        "files": ["lms_miter.sv"],
        "prepare": lms_prepare,
        "tasks": {"m34": "PASS", "m34_control": "FAIL"},
    },
}


def run_task(sby, task):
    # abc can hang under a long TMPDIR, so point it at /tmp
    env = dict(os.environ, TMPDIR="/tmp")
    result = subprocess.run(["sby", "-f", sby, task], cwd=WORK, env=env, capture_output=True, text=True)
    stem = sby.removesuffix(".sby")
    (WORK / f"{stem}_{task}.log").write_text(result.stdout + result.stderr)
    status_file = WORK / f"{stem}_{task}" / "status"
    return status_file.read_text().split()[0] if status_file.exists() else "ERROR"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help=f"mutants to prove, default all of {', '.join(PROOFS)}")
    parser.add_argument("--controls", action="store_true",
                        help="also run the control tasks, which must fail")
    args = parser.parse_args()
    ids = args.ids or list(PROOFS)
    unknown = [i for i in ids if i not in PROOFS]
    if unknown:
        print(f"no proof for {', '.join(unknown)}")
        return 1

    if shutil.which("sby") is None:
        print("sby is not on PATH")
        return 1
    WORK.mkdir(parents=True, exist_ok=True)
    rows = {row["id"]: row for row in read_table()}

    failed = 0
    for mutant in ids:
        proof = PROOFS[mutant]
        proof["prepare"](rows[mutant])
        for name in [proof["sby"]] + proof["files"]:
            # make formal may run two proofs that share a file, so swap it in whole
            temporary = WORK / f".{name}.{os.getpid()}"
            shutil.copy(HERE / name, temporary)
            os.replace(temporary, WORK / name)
        tasks = list(proof["tasks"]) if args.controls else list(proof["tasks"])[:1]
        for task in tasks:
            status = run_task(proof["sby"], task)
            expected = proof["tasks"][task]
            ok = status == expected
            print(f"{mutant} {task}: {status} ({'as expected' if ok else 'expected ' + expected})", flush=True)
            failed += not ok
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
