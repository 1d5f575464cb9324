#!/usr/bin/env python3
"""Segment streams for the detector testbench, with the model's expected output."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import srdc_model as model  # noqa: E402

ST_SYNC_MISS = 1 << 0
ST_TRUNCATED = 1 << 2
ST_NO_SLOT = 1 << 6
KEYS = model.TARGET_KEYS


def random_targets(rng):
    targets = []
    for _ in range(2):
        targets.append(
            dict(
                h0=int(rng.integers(22, 33)),
                h1=int(rng.integers(12, 25)),
                h2=int(rng.integers(2, 9)),
                g1=int(rng.integers(-6, 7)),
                g2=int(rng.integers(-3, 4)),
                p1=int(rng.integers(-10, 11)),
                p2=int(rng.integers(-6, 7)),
            )
        )
    return targets


def sector_samples(rng, length, conv, targets, sync_pattern, sigma, erase_pct):
    """Equalizer output of columns 0..length-1 for random written bits."""
    bits = rng.integers(0, 2, size=(2, length + 2))
    bits[:, 0] = (sync_pattern >> 1) & 1
    bits[:, 1] = sync_pattern & 1
    if conv:
        bits[1, :] = 0
    level = 2 * bits - 1
    y = np.zeros((2, length), dtype=np.int64)
    for track in range(2):
        tap = targets[track]
        own, other = level[track], level[1 - track]
        ideal = (
            tap["h0"] * own[2:]
            + tap["h1"] * own[1:-1]
            + tap["h2"] * own[:-2]
            + tap["g1"] * other[1:-1]
            + tap["g2"] * other[:-2]
        )
        y[track] = np.clip(np.round(ideal + rng.normal(0, sigma, length)), -128, 127)
    if conv:
        y[1] = rng.integers(-128, 128, size=length)
    erase = rng.random(length) < erase_pct / 100
    if erase_pct and length > 40 and rng.random() < 0.5:
        start = int(rng.integers(0, length - 20))
        erase[start : start + int(rng.integers(4, 20))] = True
    return y, erase


def header_line(empty, has_slot, slot, tag, status, seg, first, conv, init, shift, targets):
    taps = " ".join(str(t[key]) for t in targets for key in KEYS)
    return f"H {int(empty)} {int(has_slot)} {slot} {tag} {status} {seg} {int(first)} {int(conv)} {init} {shift} 0 {taps}"


def beat_line(sos, eos, last, status, cols):
    fields = [f"B {int(sos)} {int(eos)} {int(last)} {len(cols)} {status}"]
    for index in range(4):
        y0, y1, erased = cols[index] if index < len(cols) else (0, 0, 0)
        fields.append(f"{y0} {y1} {erased}")
    return " ".join(fields)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("directory")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sectors", type=int, default=8)
    parser.add_argument("--lengths", default="", help="comma-separated sector lengths, 0 for empty")
    parser.add_argument("--max-len", type=int, default=3000)
    parser.add_argument("--conv-pct", type=int, default=30)
    parser.add_argument("--empty-pct", type=int, default=10)
    parser.add_argument("--erase-pct", type=float, default=0.5)
    parser.add_argument("--sigma", type=float, default=3.0)
    parser.add_argument("--flush-after", type=int, default=0, help="datapath reset before this sector")
    parser.add_argument("--no-slot-empties", action="store_true", help="every empty sector is NO_SLOT")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    out = pathlib.Path(args.directory)
    out.mkdir(parents=True, exist_ok=True)
    if args.lengths:
        lengths = [int(v) for v in args.lengths.split(",")]
    else:
        lengths = [
            0 if rng.random() < args.empty_pct / 100 else int(rng.integers(1, args.max_len + 1))
            for _ in range(args.sectors)
        ]

    stim, expected = [], []
    for index, length in enumerate(lengths):
        if args.flush_after and index == args.flush_after:
            stim.append("F")
            expected.append("flush")
        tag = (index * 40503 + args.seed) & 0xFFFF
        slot = index % 8
        conv = bool(rng.random() < args.conv_pct / 100)
        shift = int(rng.integers(0, 4))
        targets = random_targets(rng)
        if length == 0:
            status = ST_SYNC_MISS if rng.random() < 0.5 and not args.no_slot_empties else ST_NO_SLOT
            has_slot = status != ST_NO_SLOT
            stim.append(header_line(1, has_slot, slot, tag, status, 0, 1, conv, 0, shift, targets))
            stim.append(beat_line(1, 1, 1, status, []))
            expected.extend(model.packetize([], tag, status, conv))
            continue

        status = ST_TRUNCATED if rng.random() < 0.1 else 0
        sync_pattern = int(rng.integers(0, 1 << 16))
        init = model.init_state(sync_pattern, conv)
        y, erase = sector_samples(rng, length, conv, targets, sync_pattern, args.sigma, args.erase_pct)
        body = np.zeros((length, 2), dtype=np.int64)
        segments = model.num_segments(length)
        for seg in range(segments):
            warm_lo, body_lo, body_hi, tail_hi = model.segment_parts(length, seg)
            cols = range(warm_lo, tail_hi)
            first = seg == 0
            last = seg == segments - 1
            seg_status = status if last else 0
            stim.append(header_line(0, 1, slot, tag, 0, seg, first, conv, init, shift, targets))
            stream = [(int(y[0, c]), int(y[1, c]), int(erase[c])) for c in cols]
            beats = [stream[i : i + 4] for i in range(0, len(stream), 4)]
            # Sometimes the stream closes with a beat that carries no columns
            split_eos = len(stream) % 4 == 0 and rng.random() < 0.5
            for number, cols_of_beat in enumerate(beats):
                final = number == len(beats) - 1 and not split_eos
                stim.append(beat_line(number == 0, final, final and last, seg_status if final else 0, cols_of_beat))
            if split_eos:
                stim.append(beat_line(0, 1, last, seg_status, []))
            bytes_out = model.detect_segment(
                y[0, warm_lo:tail_hi],
                y[1, warm_lo:tail_hi],
                erase[warm_lo:tail_hi],
                first,
                conv,
                init if first else 0,
                targets,
                shift,
            )
            body[body_lo:body_hi] = bytes_out
        expected.extend(model.packetize(body, tag, status, conv))

    (out / "stim.txt").write_text("\n".join(stim) + "\n")
    lines = [b if isinstance(b, str) else model.format_beat(b) for b in expected]
    (out / "expected.txt").write_text("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
