#!/usr/bin/env python3
"""Loop-slip counter on plant sectors: slips and peak excess phase of clean and jumped sectors."""

import argparse
import sys

import numpy as np

import lock_study as study
import srdc_float as plant
import srdc_model as model


def afe_sector(islands, mode, per_column, offset, snr_db, rng, start_nm, jump):
    """The plant's ADC samples with the media moved on by jump columns from
    the middle of the sector."""
    columns = islands["bits"].shape[1]
    pitch = plant.BIT_PITCH / (per_column * (1 + offset))
    count = int((columns * plant.BIT_PITCH - start_nm) / pitch) // 4 * 4 - 64
    positions = start_nm + pitch * np.arange(count)
    positions[count // 2:] += jump * plant.BIT_PITCH
    sigma = 10 ** (-snr_db / 20)
    heads = {model.MODE_DUAL: [0.0, plant.TRACK_PITCH], model.MODE_SRTR: [plant.TRACK_PITCH / 2, None],
             model.MODE_CONV: [0.0, None]}[mode]
    out = np.zeros((2, count))
    for reader, y in enumerate(heads):
        signal = plant.readback_at(islands, mode, y, positions) if y is not None else np.zeros(count)
        out[reader] = signal + sigma * rng.standard_normal(count)
    adc = np.clip(np.round(out * plant.ADC_GAIN), -128, 127).astype(np.int64)
    return adc.reshape(2, -1, 4)


def run_sector(mode, offset, seed, length, snr, carried, jump):
    """One sector as in lock_study. A carried sector starts from the exact
    offset in its integrator, as a later sector of a read does."""
    rng = np.random.default_rng(seed)
    per_column = study.ADC_RATE / study.RATE[mode]
    cfg = study.sector_cfg(mode)
    tracks = 1 if mode == model.MODE_CONV else 2
    data = rng.integers(0, 2, (tracks, length))
    written = plant.sector_bits(data, study.PREAMBLE, plant.SYNC_PATTERN, 200, rng)
    islands = plant.media(written.shape[1], mode, rng, written)
    islands["bits"][:, : study.PREAMBLE + 16] = written[0, : study.PREAMBLE + 16]
    start_nm = study.START_LAG * plant.BIT_PITCH / per_column / (1 + offset)
    start_nm += (seed * 0.618034) % 1.0 * plant.BIT_PITCH
    afe = afe_sector(islands, mode, per_column, offset, snr, rng, start_nm, jump)
    integ0 = int(cfg["nco_step"] * offset * 256) if carried else 0
    fe = model.frontend_sector(afe, cfg, mode, length, integ0=integ0, carried=carried, fresh=not carried)
    if not fe["sync_found"]:
        return None
    counted = [x for m, x in fe["excess"].items() if m - min(fe["excess"]) >= cfg["acq_len"] and m <= fe["qe"]]
    one = cfg["nco_step"] ** 2 / 2**24
    return fe["slips"], max(abs(x) for x in counted) / one, cfg["slip_thresh"] * 2**model.SLIP_UNIT / one


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--modes", type=int, nargs="+", default=[0, 1, 2])
    parser.add_argument("--seeds", type=int, nargs="+", default=[1, 2])
    parser.add_argument("--offsets", type=float, nargs="+", default=[0.001, -0.001])
    parser.add_argument("--snr", type=float, nargs="+", default=[30.0, 18.0])
    parser.add_argument("--length", type=int, default=8192)
    parser.add_argument("--fresh", action="store_true", help="start from a zero integrator")
    parser.add_argument("--jump", type=float, default=0.0, help="media move in columns in the middle")
    args = parser.parse_args(argv)
    print("mode  offset   snr  seed  slips  peak |X|  threshold (recovered samples)")
    for mode in args.modes:
        for snr in args.snr:
            for offset in args.offsets:
                for seed in args.seeds:
                    r = run_sector(mode, offset, seed, args.length, snr, not args.fresh, args.jump)
                    if r is None:
                        print(f"{mode:4d}  {offset:+.4f}  {snr:4.0f}  {seed:4d}  sync mark missed")
                        continue
                    print(f"{mode:4d}  {offset:+.4f}  {snr:4.0f}  {seed:4d}  {r[0]:5d}  {r[1]:8.2f}  {r[2]:9.2f}",
                          flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
