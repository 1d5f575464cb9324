#!/usr/bin/env python3
"""Step files and expected output blocks for the srdc_sova testbench."""

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import srdc_model as model  # noqa: E402

BLOCK = model.BLOCK_LEN
WARMUP = model.SEG_WARMUP
BODY = model.SEG_BODY
STATES = model.NUM_STATES


class StepStream:
    """One clock per line, in the engine's slot schedule."""

    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.row = 0
        self.expected = []

    def _step(self, pad, first=0, last=0, erase=0, best=0, hdr=(0, 0, 0), row=0):
        flags = f"{pad} {first} {last} {erase} {best} {hdr[0]} {hdr[1]} {hdr[2]}"
        self.lines.append(f"S 1 {flags} {row:064x}")
        self.row = (self.row + 1) % BLOCK

    def idle(self, clocks):
        if clocks > 0:
            self.lines.append(f"I {clocks}")

    def pads(self, count):
        for _ in range(count):
            self._step(1)

    def pad_to_slot(self):
        self.pads((BLOCK - self.row) % BLOCK)

    def flush(self):
        self.lines.append("F")
        self.row = 0
        self.expected.append({"flush": True})

    def reset(self, clocks):
        self.lines.append(f"R {clocks}")
        self.row = 0
        self.expected.append({"flush": True})

    def segment(self, seg, gap_rate=0.0, stop_after=None):
        """Drive one segment stream and record the model's body blocks.

        With stop_after the stream is cut after that many steps, for a flush
        or reset to follow.
        """
        assert self.row == 0
        n = seg["n"]
        acs_out = seg["acs"]
        hdr = (int(seg["first"]), int(seg["conv"]), seg["llr_shift"])
        for k in range(n if stop_after is None else stop_after):
            if gap_rate and self.rng.random() < gap_rate:
                self.idle(int(self.rng.integers(1, 6)))
            word = 0
            for s in range(STATES):
                entry = int(acs_out["dec"][k, s]) << 14
                entry |= int(acs_out["rdec"][k, s]) << 12
                entry |= int(acs_out["dm"][k, s])
                word |= entry << (16 * s)
            self._step(
                0,
                first=int(k == 0),
                last=int(k == n - 1),
                erase=int(seg["erase"][k]),
                best=int(acs_out["best"][k]),
                hdr=hdr if k == 0 else (0, 0, 0),
                row=word,
            )
        if stop_after is None:
            self.pad_to_slot()

        out = model.traceback(acs_out, n, seg["first"], seg["conv"], seg["llr_shift"], seg["erase"])
        blocks = []
        for lo in range(0, len(out), BLOCK):
            chunk = out[lo : lo + BLOCK]
            blocks.append(
                {
                    "ncol": len(chunk),
                    "seg_last": int(lo + BLOCK >= len(out)),
                    "bytes": [[int(b[0]), int(b[1])] for b in chunk],
                }
            )
        self.expected.append({"name": seg["name"], "blocks": blocks})

    def end(self):
        self.lines.append("E")


def random_targets(rng, conv):
    targets = []
    for track in range(2):
        taps = {
            "h0": int(rng.integers(8, 28)),
            "h1": int(rng.integers(16, 40)),
            "h2": int(rng.integers(0, 16)),
            "g1": int(rng.integers(-8, 12)),
            "g2": int(rng.integers(-6, 8)),
            "p1": int(rng.integers(-16, 16)),
            "p2": int(rng.integers(-12, 12)),
        }
        if conv or track == 1 and rng.random() < 0.2:
            taps["g1"] = taps["g2"] = 0
        targets.append(taps)
    return targets


def erasure_flags(rng, n, bursts):
    erase = np.zeros(n, dtype=bool)
    for _ in range(bursts):
        start = int(rng.integers(0, n))
        erase[start : start + int(rng.integers(1, 40))] = True
    return erase


def acs_segment(rng, name, n, first, conv, llr_shift, sigma=4.0, bursts=0):
    """Survivor rows from the model's ACS on noisy samples of a random target."""
    targets = random_targets(rng, conv)
    bits = rng.integers(0, 2, size=(n + 2, 2))
    if conv:
        bits[:, 1] = 0
    levels = 2 * bits - 1
    y = []
    for track in range(2):
        tap = targets[track]
        own = levels[:, track]
        other = levels[:, 1 - track]
        ideal = tap["h0"] * own[2:] + tap["h1"] * own[1:-1] + tap["h2"] * own[:-2]
        ideal = ideal + tap["g1"] * other[1:-1] + tap["g2"] * other[:-2]
        noisy = np.rint(ideal / 4 + rng.normal(0.0, sigma, size=n)).astype(np.int64)
        y.append(np.clip(noisy, -128, 127))
    erase = erasure_flags(rng, n, bursts)
    sync = int(rng.integers(0, 4))
    init = model.init_state(sync, conv) if first else 0
    acs_out = model.acs(y[0], y[1], erase, first, conv, init, targets)
    return {"name": name, "n": n, "first": first, "conv": conv, "llr_shift": llr_shift,
            "erase": erase, "acs": acs_out}


def random_row_segment(rng, name, n, first, llr_shift, bursts=0):
    """Arbitrary survivor rows, which make competitors diverge far more often."""
    dec = rng.integers(0, 4, size=(n, STATES))
    rdec = (dec + rng.integers(1, 4, size=(n, STATES))) % 4
    dm = np.minimum(4095, rng.geometric(1.0 / 300.0, size=(n, STATES)) - 1)
    dm[rng.random(size=(n, STATES)) < 0.02] = 4095
    best = rng.integers(0, STATES, size=n)
    acs_out = {"dec": dec, "rdec": rdec, "dm": dm, "best": best}
    erase = erasure_flags(rng, n, bursts)
    return {"name": name, "n": n, "first": first, "conv": False, "llr_shift": llr_shift,
            "erase": erase, "acs": acs_out}


FULL_FIRST = BODY + WARMUP
FULL = WARMUP + BODY + WARMUP


def case_short(rng):
    """Short segments, partial last blocks and short tails."""
    stream = StepStream(rng)
    stream.pads(int(rng.integers(0, 3)) * BLOCK)
    shifts = iter(range(64))
    for n in (1, 63, 64, 65, 127, 128, 129, BODY - 1, BODY, BODY + 10):
        stream.segment(acs_segment(rng, f"first N={n}", n, True, False, next(shifts) % 8))
    for body in (1, 63, 64, 65, 132, BODY, BODY + 1, BODY + 10, BODY + 63, BODY + 64):
        n = WARMUP + body
        stream.segment(acs_segment(rng, f"warm-up N=64+{body}", n, False, False, next(shifts) % 8))
    stream.end()
    return stream


def case_full(rng):
    """Full segments back to back with every LLR shift."""
    stream = StepStream(rng)
    stream.segment(acs_segment(rng, "first full", FULL_FIRST, True, False, 0, bursts=2))
    for index in range(8):
        seg = acs_segment(rng, f"full shift {index}", FULL, False, False, index, sigma=6.0, bursts=index % 3)
        stream.segment(seg)
    stream.end()
    return stream


def case_conv(rng):
    """Conventional segments of every length class."""
    stream = StepStream(rng)
    stream.segment(acs_segment(rng, "conv first full", FULL_FIRST, True, True, 2, bursts=1))
    stream.segment(acs_segment(rng, "conv full", FULL, False, True, 5, sigma=7.0, bursts=2))
    stream.segment(acs_segment(rng, "conv N=64+132", WARMUP + 132, False, True, 1))
    stream.segment(acs_segment(rng, "conv first N=1", 1, True, True, 0))
    stream.segment(acs_segment(rng, "conv first N=65", 65, True, True, 7))
    stream.segment(acs_segment(rng, "dual after conv", WARMUP + BODY + 10, False, False, 3))
    stream.end()
    return stream


def case_random_rows(rng):
    """Random survivor rows, erasure bursts, and idle pad slots between segments."""
    stream = StepStream(rng)
    for index in range(10):
        first = bool(rng.random() < 0.3)
        if first:
            n = int(rng.integers(1, FULL_FIRST + 1))
        else:
            n = WARMUP + int(rng.integers(1, BODY + WARMUP + 1))
        if index < 3:
            n = FULL_FIRST if first else FULL
        bursts = int(rng.integers(0, 4))
        stream.segment(random_row_segment(rng, f"random rows {index} N={n}", n, first, index % 8, bursts=bursts))
        stream.pads(int(rng.integers(0, 3)) * BLOCK)
    stream.end()
    return stream


def case_gaps(rng):
    """Mid-segment waits, with the reader stalling for long stretches."""
    stream = StepStream(rng)
    stream.segment(acs_segment(rng, "gaps first", FULL_FIRST, True, False, 4), gap_rate=0.05)
    stream.segment(random_row_segment(rng, "gaps full", FULL, False, 6), gap_rate=0.1)
    tail = acs_segment(rng, "gaps tail", WARMUP + BODY + 10, False, False, 2)
    stream.segment(tail, gap_rate=0.02)
    stream.segment(random_row_segment(rng, "gaps short", WARMUP + 65, False, 1), gap_rate=0.3)
    stream.end()
    return stream


def case_flush(rng):
    """Flush and reset in mid-traffic, each followed at once by a new segment."""
    stream = StepStream(rng)
    stream.segment(random_row_segment(rng, "before flush", FULL, False, 3))
    stream.pads(100)
    stream.flush()
    stream.segment(random_row_segment(rng, "after flush", FULL_FIRST, True, 5))
    stream.segment(random_row_segment(rng, "before reset", WARMUP + 700, False, 2))
    stream.pads(1)
    stream.reset(3)
    stream.segment(acs_segment(rng, "after reset", WARMUP + 200, False, False, 0))
    stream.segment(random_row_segment(rng, "flush in segment", FULL, False, 7), stop_after=752)
    stream.flush()
    stream.segment(random_row_segment(rng, "after second flush", WARMUP + 129, False, 6))
    stream.end()
    return stream


def case_overrun(rng):
    """Body blocks that the reader never takes, 21 in all."""
    stream = StepStream(rng)
    stream.segment(random_row_segment(rng, "overrun full", FULL, False, 0))
    stream.segment(random_row_segment(rng, "overrun short", WARMUP + 5 * BLOCK - 3, False, 0))
    stream.end()
    return stream


def case_room(rng):
    """Three full segments while the reader is held, with the driver waiting for output room."""
    stream = StepStream(rng)
    stream.segment(random_row_segment(rng, "room first", FULL_FIRST, True, 1))
    stream.segment(random_row_segment(rng, "room second", FULL, False, 2))
    stream.segment(random_row_segment(rng, "room third", WARMUP + 9 * BLOCK + 17, False, 3))
    stream.end()
    return stream


CASES = {
    "short": (case_short, 0),
    "full": (case_full, 300),
    "conv": (case_conv, 100),
    "random_rows": (case_random_rows, 200),
    "gaps": (case_gaps, 600),
    "flush": (case_flush, 50),
    "overrun": (case_overrun, 0),
    "room": (case_room, 100),
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=2026)
    args = parser.parse_args()
    os.makedirs(args.outdir, exist_ok=True)
    for index, (name, (build, max_stall)) in enumerate(CASES.items()):
        rng = np.random.default_rng(args.seed + 101 * index)
        stream = build(rng)
        with open(os.path.join(args.outdir, f"{name}.steps"), "w") as f:
            f.write("\n".join(stream.lines) + "\n")
        with open(os.path.join(args.outdir, f"{name}.json"), "w") as f:
            case = {"max_stall": max_stall, "hold_reader": name == "overrun", "expected": stream.expected}
            if name == "room":
                case.update(hold_clocks=3000, honour_room=True)
            json.dump(case, f)
    return 0


if __name__ == "__main__":
    sys.exit(main())
