#!/usr/bin/env python3
"""Bit-error rate with and without sign-sign LMS on the plant, for picking the step."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import design_tables  # noqa: E402
import srdc_float as plant  # noqa: E402
import srdc_model as model  # noqa: E402

SNR_DB = 18.0
SYNC = plant.SYNC_PATTERN


def sector(mode, offset_nm, columns, seed):
    rng = np.random.default_rng(seed)
    tracks = 1 if mode == plant.MODE_CONV else 2
    data = rng.integers(0, 2, (tracks, columns + 8))
    data[:, :8] = [(SYNC >> (7 - i)) & 1 for i in range(8)]
    islands = plant.media(columns + 8, mode, rng, data)
    x = plant.lanes(islands, mode, offset_nm, SNR_DB, rng)
    return x, data[:, 8:].T


def errors(mode, bins, bank, x, truth, columns, frac, use_float):
    """Bit errors of one sector, frac None for no LMS."""
    tracks = truth.shape[1]
    erase = np.zeros(columns + 8, dtype=bool)
    banks = [bank] * model.num_segments(columns)
    if use_float:
        step = None if frac is None else 2.0 ** -(frac + model.COEF_FRAC)
        init = model.init_state(SYNC, mode == plant.MODE_CONV)
        bits, _ = plant.detect_sector(x[0], x[1], erase, columns, mode, [b["float"] for b in bins], banks, init, step)
        return int(np.sum(bits[:, :tracks] != truth))
    saved = model.LMS_FRAC
    model.LMS_FRAC = saved if frac is None else frac
    try:
        out = model.detect_sector(x[0], x[1], erase, columns, mode, bins, banks, SYNC, 0, frac is not None)
    finally:
        model.LMS_FRAC = saved
    return int(np.sum((out[:, :tracks] >> 7) != truth))


def main(argv=None):
    parser = argparse.ArgumentParser(description="LMS step study")
    parser.add_argument("--mode", type=int, default=plant.MODE_DUAL)
    parser.add_argument("--columns", type=int, default=4096)
    parser.add_argument("--sectors", type=int, default=16)
    parser.add_argument("--between", type=int, default=6, help="head offset halfway between this bin and the next")
    parser.add_argument("--off", type=int, nargs="+", default=[0, 1, 6])
    parser.add_argument("--frac", type=int, nargs="+", default=[6, 7, 8])
    parser.add_argument("--model", choices=["fixed", "float", "both"], default="fixed")
    args = parser.parse_args(argv)

    name = {plant.MODE_CONV: "conv", plant.MODE_SRTR: "srtr", plant.MODE_DUAL: "dual"}[args.mode]
    bins = design_tables.load()["sets"][name]["bins"]
    offset = 0.5 * (bins[args.between]["offset_nm"] + bins[args.between + 1]["offset_nm"])
    sectors = [sector(args.mode, offset, args.columns, 500 + s) for s in range(args.sectors)]
    bits = args.sectors * args.columns * sectors[0][1].shape[1]
    print(f"mode {name}, head offset {offset:.3f} nm, {SNR_DB} dB, {bits} bits per point")
    print("bank  model  " + "  ".join(["no LMS"] + [f"F={f}" for f in args.frac]))
    models = {"fixed": [False], "float": [True], "both": [False, True]}[args.model]
    for off in args.off:
        bank = args.between + 1 + off
        for use_float in models:
            row = []
            for frac in [None] + args.frac:
                count = sum(errors(args.mode, bins, bank, x, truth, args.columns, frac, use_float) for x, truth in sectors)
                row.append(f"{count / bits:.2e}")
            print(f"{bank:4d}  {'float' if use_float else 'fixed':5s}  " + "  ".join(row), flush=True)
    return 0


if __name__ == "__main__":
    raise SystemExit(main())
