#!/usr/bin/env python3
"""Prove surviving mutants equivalent with SymbiYosys."""

import argparse
import os
import pathlib
import re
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
    """Copy the engine's control unit with the harness included in front of its endmodule."""
    lines = (ROOT / "rtl" / "srdc_engine_ctl.sv").read_text().split("\n")
    lines.insert(only_line(lines, "endmodule"), '`include "l2_reset.svh"')
    (WORK / "srdc_engine_ctl.sv").write_text("\n".join(lines))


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


def renamed_prepare(module):
    """A prepare step that writes the mutant copy of module under its own module name."""

    def prepare(row):
        lines = (ROOT / row["file"]).read_text().split("\n")
        replace_line(lines, mutant_line(row, lines), row["new"])
        lines[only_line(lines, f"module {module}")] = f"module {module}_mutant"
        (WORK / f"{module}_{row['id'].lower()}.sv").write_text("\n".join(lines))

    return prepare


def check_reads(row, path, reads):
    """Stop unless every line of path that names a signal is one the proof's argument covers."""
    lines = (ROOT / path).read_text().split("\n")
    for name, listed in reads.items():
        # Spacing is ignored, so that a realigned block still matches
        pattern = re.compile(rf"\b{re.escape(name)}\b")
        found = [" ".join(line.split()) for line in lines if pattern.search(line.split("//")[0])]
        expected = [" ".join(line.split()) for line in listed]
        if found != expected:
            extra = [line for line in found if line not in expected] or [line for line in expected if line not in found]
            sys.exit(f"{row['id']}: the lines of {path} that name {name} are no longer those the proof "
                     f"covers, first difference: '{extra[0] if extra else 'order'}'")


def est_prepare(row):
    """Copy the mutated estimator unit with the mutant, or the control fault, and the read checks in front of its
    endmodule."""
    check_reads(row, row["file"], EST_READS[row["id"]])
    lines = (ROOT / row["file"]).read_text().split("\n")
    stem = pathlib.Path(row["file"]).stem
    name = row["id"].lower()
    copies = {name: (mutant_line(row, lines), row["new"])}
    if row["id"] == "M62":
        # The same fault on the first step's column 4j-1 reaches a product, so the check must fail
        control = "e_dec[1] = e_first_q ? '0 : e_prev_q[1];"
        copies[name + "_control"] = (only_line(lines, control), control.replace("'0", "'1", 1))
    for copy, (index, new) in copies.items():
        text = list(lines)
        replace_line(text, index, new)
        text.insert(only_line(text, "endmodule"), '`include "est_reads.svh"')
        (WORK / f"{stem}_{copy}.sv").write_text("\n".join(text))


def instance_ports(lines, header):
    """The port connections of one instance, as port name to connected text."""
    start = only_line(lines, header)
    ports = {}
    for line in lines[start + 1:]:
        match = re.match(r"\s*\.(\w+)\s*\((.*)\),?\s*$", line)
        if not match:
            break
        ports[match.group(1)] = match.group(2).strip()
    return ports


def slip_prepare(row):
    """Copy the column assembly with the stray-slip check, after checking how the slip gets there."""
    for path, reads in SLIP_READS.items():
        check_reads(row, path, reads)
    loop = (ROOT / row["file"]).read_text().split("\n")
    timing = (ROOT / "rtl" / "srdc_timing.sv").read_text().split("\n")
    assembly = (ROOT / "rtl" / "srdc_col_assembly.sv").read_text().split("\n")

    # Both units share the reset and the flush
    for header in ("srdc_timing_loop u_loop (", "srdc_col_assembly u_asm ("):
        ports = instance_ports(timing, header)
        if ports.get("rst_ni") != "rst_ni" or ports.get("flush_i") != "flush_i":
            sys.exit(f"{row['id']}: {header.split()[1]} no longer takes rst_ni and flush_i of srdc_timing")

    # Which of the two clears of slip_o the mutant replaces
    index = mutant_line(row, loop)
    branch = next(line.strip() for line in reversed(loop[:index]) if "if (" in line)
    if branch not in ("if (!rst_ni) begin", "end else if (flush_i) begin"):
        sys.exit(f"{row['id']}: the mutated line sits under '{branch}', which the proof does not cover")

    lines = list(assembly)
    lines.insert(only_line(lines, "endmodule"), '`include "slip_reads.svh"')
    if branch == "if (!rst_ni) begin":
        lines.insert(0, "`define STRAY_AFTER_RESET")
    (WORK / f"srdc_col_assembly_{row['id'].lower()}.sv").write_text("\n".join(lines))


# The lines that carry the timing loop's slip_o into the column assembly: the loop never reads
# slip_o, srdc_timing only connects it, and the column assembly reads it only under open_q.
SLIP_READS = {
    "rtl/srdc_timing_loop.sv": {
        "slip_o": [
            "output logic                                  slip_o",
            "slip_o  <= 1'b0;",
            "slip_o  <= 1'b0;",
            "slip_o <= slip_d;",
        ],
    },
    "rtl/srdc_timing.sv": {
        "slip": ["logic slip;", ".slip_o     (slip)", ".slip_i          (slip),"],
    },
    "rtl/srdc_col_assembly.sv": {
        "slip_i": [
            "input  logic                         slip_i,",
            "slip_o <= slip_i && open_q && !ended_q && has_slot_q;",
        ],
    },
}


# The lines of the mutated estimator unit that the read checks rest on. M60 reads ld_copy_q only
# through thr_copy_o, which nothing inside srdc_offset_est reads. In M62, e_dec[0] of
# srdc_offset_products reaches only the residual of column 4j-2 (i = 0), which is registered into
# f_resid_q and read only in f_prod against cross_dec.
EST_READS = {
    "M60": {
        "ld_copy_q": [
            "logic ld_copy_q;",
            "ld_copy_q     <= 1'b0;",
            "ld_copy_q <= open_ctx.table_copy;",
            "assign thr_copy_o = ld_req ? (ld_busy_q ? ld_copy_q : open_ctx.table_copy) : eng_copy;",
        ],
        "thr_copy_o": [
            "output logic                     thr_copy_o,",
            "assign thr_copy_o = ld_req ? (ld_busy_q ? ld_copy_q : open_ctx.table_copy) : eng_copy;",
        ],
    },
    "M62": {
        "e_dec": [
            "est_dec_t [5:0][NumTracks-1:0] e_dec;",
            "e_dec[0] = e_first_q ? '0 : e_prev_q[0];",
            "e_dec[1] = e_first_q ? '0 : e_prev_q[1];",
            "e_dec[2+i] = e_dec_q[i];",
            "own_mid = ResidW'($signed(e_set.own_c)) * ResidW'($signed(e_dec[i+1][l]));",
            "(ResidW'($signed(e_dec[i][l])) + ResidW'($signed(e_dec[i+2][l])));",
            "(ResidW'($signed(e_dec[i][1-l])) + ResidW'($signed(e_dec[i+2][1-l])));",
            "f_dec_q       <= e_dec[4:1];",
        ],
        "e_resid": [
            "logic signed [1:0][3:0][ResidW-1:0] e_resid;",
            "e_resid[l][i] = x - own_mid - own_side - cross_side;",
            "f_resid_q     <= e_resid;",
        ],
        "f_resid_q": [
            "logic signed [1:0][3:0][ResidW-1:0] f_resid_q;",
            "f_resid_q     <= e_resid;",
            "rest = $signed(f_resid_q[l][i]) - cross_c * ResidW'(cross_dec);",
            "clean = rest[ResidW-1] ? $signed(f_resid_q[l][i]) + outer_c :",
            "$signed(f_resid_q[l][i]) - outer_c;",
        ],
        "clean": [
            "logic signed [ResidW-1:0] clean;",
            "clean = rest[ResidW-1] ? $signed(f_resid_q[l][i]) + outer_c :",
            "f_prod[l][i] = ProductW'(-clean);",
            "f_prod[l][i] = ProductW'(clean);",
        ],
        "cross_dec": [
            "est_dec_t cross_dec;",
            "cross_dec = f_dec_q[i][1-l];",
            "rest = $signed(f_resid_q[l][i]) - cross_c * ResidW'(cross_dec);",
            "end else if (cross_dec == 2'sd0 || f_excl_q[i]) begin",
            "end else if (cross_dec[1]) begin",
        ],
    },
}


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
        "prepare": renamed_prepare("srdc_eq_lms"),
        "tasks": {"m33": "PASS", "m33_control": "FAIL"},
    },
    "M34": {
        "sby": "lms_valid_reset.sby",
        "files": ["lms_miter.sv"],
        "prepare": renamed_prepare("srdc_eq_lms"),
        "tasks": {"m34": "PASS", "m34_control": "FAIL"},
    },
    "M54": {
        "sby": "loop_reset.sby",
        "files": ["loop_miter.sv"],
        "prepare": renamed_prepare("srdc_timing_loop"),
        "tasks": {"proof": "PASS", "control": "FAIL"},
    },
    "M56": {
        "sby": "slip_reads.sby",
        "files": ["slip_reads.svh"],
        "prepare": slip_prepare,
        "tasks": {"proof": "PASS", "control": "FAIL"},
    },
    "M60": {
        "sby": "est_reads.sby",
        "files": ["est_reads.svh"],
        "prepare": est_prepare,
        "tasks": {"m60": "PASS", "m60_control": "FAIL"},
    },
    "M62": {
        "sby": "est_reads.sby",
        "files": ["est_reads.svh"],
        "prepare": est_prepare,
        "tasks": {"m62": "PASS", "m62_control": "FAIL"},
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
