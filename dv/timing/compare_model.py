#!/usr/bin/env python3
"""Compare the front-end beats of one testbench run with the reference model."""
import os
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, os.environ.get("SRDC_MODEL_DIR",
                                  str(Path(__file__).resolve().parents[1] / "model")))
import srdc_model as model  # noqa: E402

FE_FIELDS = [
    "bl_shift", "gain_shift", "gain_init", "asym", "ta_thresh", "ta_shift", "guard",
    "nco_step", "acq_kp_shift", "acq_ki_shift", "trk_kp_shift", "trk_ki_shift", "acq_len",
    "preamble_len", "sync_pattern", "sync_mask", "sync_tol", "sync_win_start",
    "sync_win_len", "r1_phase", "slip_thresh", "slip_len",
]
END_LATENCY = 20
ABORT_GAP = 16
# The loop's step for sector clock q leaves the loop in clock start + q + STEP_LAG
STEP_LAG = 8
ST_SYNC_MISS = 1
ST_TRUNCATED = 4
ST_NO_SLOT = 64


def read_sectors(run_dir):
    sectors = []
    for line in (run_dir / "sectors.txt").read_text().split("\n"):
        words = line.split()
        if not words:
            continue
        info = {words[i]: int(words[i + 1]) for i in range(0, len(words), 2)}
        info["cfg"] = {name: info[name] for name in FE_FIELDS}
        info["cfg"]["asym"] = (info["cfg"]["asym"] + 128) % 256 - 128
        sectors.append(info)
    return sectors


def read_beats(run_dir):
    beats = {}
    for line in (run_dir / "rtl.txt").read_text().split("\n"):
        words = line.split()
        if not words or words[0] != "beat":
            continue
        values = [int(w) for w in words[1:]]
        sector, hist, sos, eos, empty, ncol, status = values[:7]
        cols = [values[7 + 3 * i : 10 + 3 * i] for i in range(4)]
        beats.setdefault(sector, []).append(
            {"hist": hist, "sos": sos, "eos": eos, "empty": empty, "ncol": ncol,
             "status": status, "cols": cols})
    return beats


def run_clocks(sectors):
    """Sector clock qv of every run: the context is valid, and the most recent abort is at least
    ABORT_GAP clocks back. A reset forgets the abort."""
    last_abort = None
    for s in sectors:
        qv = s["ctx"]
        if last_abort is not None:
            qv = max(qv, last_abort + ABORT_GAP - s["start"])
        s["qv"] = qv
        if s["cut"]:
            last_abort = None
        elif s["abort"] >= 0:
            last_abort = s["start"] + s["abort"]


def read_steps(run_dir):
    path = run_dir / "steps.txt"
    if not path.exists():
        return None
    return dict(tuple(int(w) for w in line.split()) for line in path.read_text().split("\n") if line)


def compare(run_dir):
    run_dir = Path(run_dir)
    steps = read_steps(run_dir)
    afe = np.loadtxt(run_dir / "afe.txt", dtype=np.int64).reshape(-1, 2, 4)
    afe = np.transpose(afe, (1, 0, 2))
    sectors = read_sectors(run_dir)
    beats = read_beats(run_dir)
    run_clocks(sectors)
    failures = []
    # The testbench never sets LAST, so the loop integrator runs on from sector to sector until
    # an abort, a reset or a sector that starts at a gate rise
    integ = None
    learned = False
    same_step = False
    for n, s in enumerate(sectors):
        idx = s["sector"]
        start = s["start"]
        qa = s["abort"] if s["abort"] >= 0 else None
        if s["cut"] or (qa is not None and qa <= s["ctx"]):
            integ = None
            continue
        stop = start + (qa + 64 if qa is not None else s["end"] - start + 64)
        exp = model.frontend_sector(afe[:, start:stop, :], s["cfg"], s["mode"], s["length"],
                                    qv=s["qv"], qa=qa, integ0=integ or 0,
                                    carried=integ is not None and learned and same_step,
                                    fresh=integ is None)
        integ = None
        if qa is None and n + 1 < len(sectors):
            nxt = sectors[n + 1]
            integ, learned = model.carry_integ(exp, nxt["start"] + nxt["qv"] - start) or (None, False)
            same_step = nxt["cfg"]["nco_step"] == s["cfg"]["nco_step"]
            if nxt["first"]:
                integ = None
        got = beats.get(idx, [])
        status = (0 if s["slot"] else ST_NO_SLOT) | exp["status"]
        problems = []
        if qa is None and exp["qe"] + END_LATENCY != s["end"] - start:
            problems.append(f"sec_end at sector clock {s['end'] - start}, "
                            f"model {exp['qe'] + END_LATENCY}")
        if exp["slips"] != s["slips"] and s["slot"]:
            problems.append(f"slips {s['slips']}, model {exp['slips']}")
        # The first LOOP_DELAY clocks of a run take the nominal step, not the loop's
        if steps is not None:
            bad = [q for q, step in exp["steps"].items()
                   if q >= model.LOOP_DELAY and steps.get(start + q + STEP_LAG) != step]
            if bad:
                problems.append(f"loop step differs in {len(bad)} clocks, first at sector clock "
                                f"{bad[0]}: {steps.get(start + bad[0] + STEP_LAG)} vs "
                                f"{exp['steps'][bad[0]]}")
        data = s["slot"] and exp["length"] > 0
        if not data:
            if len(got) != 1 or not got[0]["empty"] or got[0]["status"] != status:
                problems.append(f"expected one empty beat with status {status:#x}, got "
                                f"{[(b['empty'], b['status']) for b in got]}")
        else:
            cols = [c for b in got for c in b["cols"][: b["ncol"]]]
            lanes = np.array(cols).T if cols else np.zeros((3, 0), dtype=np.int64)
            n = exp["length"] + model.EQ_HIST
            if lanes.shape[1] != n:
                problems.append(f"{lanes.shape[1]} columns, model {n}")
            else:
                for name, row in (("lane0", 0), ("lane1", 1), ("erase", 2)):
                    want = {"lane0": exp["x0"], "lane1": exp["x1"],
                            "erase": exp["erase"].astype(np.int64)}[name]
                    bad = np.nonzero(lanes[row] != want)[0]
                    if len(bad):
                        c = bad[0]
                        problems.append(f"{name} differs in {len(bad)} columns, first at column "
                                        f"{c - model.EQ_HIST}: {lanes[row][c]} vs {want[c]}")
            if got and got[-1]["status"] != status:
                problems.append(f"eos status {got[-1]['status']:#x}, model {status:#x}")
            if s["slot"] and s["erased"] != exp["erase_cols"]:
                problems.append(f"erased columns {s['erased']}, model {exp['erase_cols']}")
        if problems:
            failures.append(f"sector {idx}: " + "; ".join(problems))
    return failures


def main():
    failures = compare(sys.argv[1])
    for line in failures:
        print("MISMATCH", line)
    print("model comparison:", "pass" if not failures else f"{len(failures)} sectors differ")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
