#!/usr/bin/env python3
"""Write the engine testbench stimulus, one file per case, from fixed seeds."""

import argparse
import json
import os

import numpy as np

TAP_KEYS = ("h0", "h1", "h2", "g1", "g2", "p1", "p2")
SEG_MAX = 1152
SEG_FIRST_MAX = 1088


def random_targets(rng, full_range=False):
    targets = []
    for _ in range(2):
        if full_range:
            taps = [int(v) for v in rng.integers(-64, 64, size=5)] + [int(v) for v in rng.integers(-32, 32, size=2)]
        else:
            taps = [
                int(rng.integers(10, 31)),
                int(rng.integers(20, 46)),
                int(rng.integers(5, 26)),
                int(rng.integers(-12, 13)),
                int(rng.integers(-12, 13)),
                int(rng.integers(-24, 25)),
                int(rng.integers(-16, 17)),
            ]
        targets.append(dict(zip(TAP_KEYS, taps)))
    return targets


def segment(rng, n, first=False, conv=False, sigma=6.0, targets=None, idle=0, erase_rate=0.0,
            gap_rate=0.0, max_gap=4, uniform=False, abort=0, abort_at=0):
    """One segment stream: bits through the target plus coloured noise, then quantized."""
    targets = targets or random_targets(rng)
    sync = int(rng.integers(0, 4))
    bits = rng.integers(0, 2, size=(2, n + 2))
    if first:
        bits[:, 0] = (sync >> 1) & 1
        bits[:, 1] = sync & 1
    if conv:
        bits[1, :] = 0
    if conv:
        init_state = (((sync >> 1) & 1) << 2) | (sync & 1)
    else:
        init_state = (((sync >> 1) & 1) * 0b1100) | ((sync & 1) * 0b0011)
    level = 2 * bits - 1

    y = np.zeros((2, n), dtype=np.int64)
    for t in range(2):
        u = 1 - t
        tap = targets[t]
        ideal = (tap["h0"] * level[t, 2:] + tap["h1"] * level[t, 1:-1] + tap["h2"] * level[t, :-2]
                 + tap["g1"] * level[u, 1:-1] + tap["g2"] * level[u, :-2])
        white = rng.normal(0.0, sigma, size=n + 1)
        noise = white[1:] + 0.5 * white[:-1]
        if uniform:
            y[t] = rng.integers(-128, 128, size=n)
        else:
            y[t] = np.clip(np.rint(ideal + noise), -128, 127)
    if conv:
        y[1] = rng.integers(-128, 128, size=n)

    erase = np.zeros(n, dtype=np.int64)
    k = 0
    while erase_rate > 0 and k < n:
        if rng.random() < erase_rate:
            length = int(rng.integers(1, 41))
            erase[k:k + length] = 1
            k += length
        k += 1

    gaps = np.zeros(n, dtype=np.int64)
    if gap_rate > 0:
        hit = rng.random(n) < gap_rate
        gaps[hit] = rng.integers(1, max_gap + 1, size=int(hit.sum()))
    gaps[0] = 0

    return {
        "idle": int(idle), "first": int(first), "conv": int(conv), "init_state": int(init_state),
        "targets": targets, "y0": y[0].tolist(), "y1": y[1].tolist(), "erase": erase.tolist(),
        "gap": gaps.tolist(), "abort": int(abort), "abort_at": int(abort_at),
    }


def case_random(rng):
    segs = [segment(rng, SEG_MAX, sigma=float(rng.uniform(3, 12)), idle=int(rng.integers(0, 100)))
            for _ in range(3)]
    segs += [segment(rng, SEG_FIRST_MAX, first=True, sigma=float(rng.uniform(3, 12))) for _ in range(2)]
    segs += [segment(rng, int(rng.integers(100, 1152)), sigma=8.0, idle=int(rng.integers(0, 200)))
             for _ in range(3)]
    return segs, {}


def case_erasure(rng):
    segs = [segment(rng, SEG_MAX, sigma=6.0, erase_rate=0.02) for _ in range(2)]
    start = segment(rng, 400, first=True, sigma=6.0)
    start["erase"][:3] = [1, 1, 1]
    segs.append(start)
    ends = segment(rng, 300, sigma=6.0, erase_rate=0.05)
    ends["erase"][-2:] = [1, 1]
    segs.append(ends)
    segs.append(segment(rng, 500, conv=True, sigma=6.0, erase_rate=0.03))
    whole = segment(rng, 70, sigma=6.0)
    whole["erase"] = [1] * 70
    segs.append(whole)
    return segs, {}


def case_first(rng):
    segs = []
    for sync in range(4):
        for conv in (False, True):
            s = segment(rng, int(rng.integers(150, SEG_FIRST_MAX + 1)), first=True, conv=conv,
                        sigma=5.0, idle=int(rng.integers(0, 70)))
            segs.append(s)
    segs.append(segment(rng, 300, first=False, sigma=5.0))
    return segs, {}


def case_conv_wrap(rng):
    segs = [
        segment(rng, 6000, conv=True, first=True, sigma=10.0),
        segment(rng, 6000, conv=True, sigma=30.0),
        segment(rng, SEG_MAX, conv=True, sigma=4.0),
    ]
    return segs, {}


def case_short(rng):
    segs = []
    for n in (1, 10, 63, 64, 65):
        for first in (False, True):
            segs.append(segment(rng, n, first=first, sigma=6.0))
        segs.append(segment(rng, n, conv=True, first=True, sigma=6.0))
    segs.append(segment(rng, 2, sigma=6.0))
    return segs, {}


def case_back_to_back(rng):
    lengths = [SEG_MAX, SEG_MAX, 128, 64, SEG_MAX, 64, 192]
    segs = [segment(rng, n, sigma=7.0, first=(i == 2)) for i, n in enumerate(lengths)]
    segs[3]["conv"] = 1
    return segs, {"back_to_back": True}


def case_gaps(rng):
    segs = [
        segment(rng, SEG_MAX, sigma=7.0, gap_rate=0.3, max_gap=5),
        segment(rng, 600, sigma=7.0, first=True, gap_rate=0.05, max_gap=90),
        segment(rng, 400, conv=True, sigma=7.0, gap_rate=0.2, max_gap=3, erase_rate=0.02),
        segment(rng, 3, sigma=7.0, gap_rate=1.0, max_gap=70),
    ]
    return segs, {}


def case_stress(rng):
    segs = []
    for conv in (False, True, False):
        segs.append(segment(rng, SEG_MAX, conv=conv, targets=random_targets(rng, full_range=True),
                            uniform=True))
    segs.append(segment(rng, SEG_MAX, targets=random_targets(rng, full_range=True), sigma=40.0))
    return segs, {}


def case_abort(rng):
    segs = [
        segment(rng, 500, sigma=6.0, abort=1, abort_at=200),
        segment(rng, 300, sigma=6.0, first=True),
        segment(rng, 500, sigma=6.0, abort=2, abort_at=333),
        segment(rng, 200, sigma=6.0),
        segment(rng, 64, sigma=6.0, abort=1, abort_at=3),
        segment(rng, 100, sigma=6.0, conv=True),
    ]
    return segs, {}


# Flush or reset after the last column, while its steps are still in the
# pipeline (abort_at past the end counts idle clocks after it)
def case_tail_abort(rng):
    segs = [
        segment(rng, 100, sigma=6.0, abort=1, abort_at=100),
        segment(rng, 64, sigma=6.0, first=True, abort=2, abort_at=64 + 7),
        segment(rng, 200, sigma=6.0, abort=1, abort_at=200 + 9),
        segment(rng, 128, sigma=6.0, conv=True, abort=2, abort_at=128 + 40),
        segment(rng, 1, sigma=6.0, first=True, abort=1, abort_at=1),
        segment(rng, 300, sigma=6.0),
    ]
    return segs, {}


# The soft-output unit has no output area for long spells, so blocks wait at their first column
def case_room(rng):
    segs = [
        segment(rng, SEG_MAX, sigma=6.0, first=True),
        segment(rng, SEG_MAX, sigma=6.0),
        segment(rng, 130, sigma=6.0, gap_rate=0.1, max_gap=20),
        segment(rng, 64, sigma=6.0, first=True),
        segment(rng, 700, sigma=6.0, conv=True),
    ]
    return segs, {"room_low_pct": 60, "room_span": 50}


CASES = {
    "random": case_random,
    "erasure": case_erasure,
    "first": case_first,
    "conv_wrap": case_conv_wrap,
    "short": case_short,
    "back_to_back": case_back_to_back,
    "gaps": case_gaps,
    "stress": case_stress,
    "abort": case_abort,
    "tail_abort": case_tail_abort,
    "room": case_room,
}


def write_stimulus(path, segs):
    with open(path, "w") as f:
        f.write(f"{len(segs)}\n")
        for tag, s in enumerate(segs):
            n = len(s["y0"])
            f.write(f"{s['idle']} {s['first']} {s['conv']} {s['init_state']} {tag} {n} {s['abort']} {s['abort_at']}\n")
            for t in range(2):
                f.write(" ".join(str(s["targets"][t][key]) for key in TAP_KEYS) + "\n")
            for k in range(n):
                f.write(f"{s['gap'][k]} {s['y0'][k]} {s['y1'][k]} {s['erase'][k]}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--cases", nargs="*", default=sorted(CASES))
    args = parser.parse_args()
    os.makedirs(args.outdir, exist_ok=True)
    for index, name in enumerate(sorted(CASES)):
        if name not in args.cases:
            continue
        rng = np.random.default_rng(args.seed * 1000 + index)
        segs, options = CASES[name](rng)
        write_stimulus(os.path.join(args.outdir, name + ".stim"), segs)
        with open(os.path.join(args.outdir, name + ".json"), "w") as f:
            json.dump({"segments": segs, "options": options}, f)
    return 0


if __name__ == "__main__":
    raise SystemExit(main())
