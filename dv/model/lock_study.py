#!/usr/bin/env python3
"""Timing-loop lock on long plant sectors: phase slips and bit errors per mode, offset and seed."""

import argparse
import json
import multiprocessing
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import srdc_float as plant  # noqa: E402
import srdc_model as model  # noqa: E402

TABLES = pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases" / "bank_tables.json"
ADC_RATE = 2.4
RATE = {model.MODE_CONV: 2.0, model.MODE_SRTR: 1.15, model.MODE_DUAL: 2.0}
SET_NAME = {model.MODE_CONV: "conv", model.MODE_SRTR: "srtr", model.MODE_DUAL: "dual"}
PREAMBLE = 256
START_LAG = 82
SNR_DB = 30.0


def sector_cfg(mode, gains=None):
    spc = 2 if mode == model.MODE_SRTR else 1
    cfg = dict(model.FE_RESET)
    # Ingress loops held, as the top-level testbench programs them
    cfg.update(bl_shift=0, gain_shift=0, preamble_len=PREAMBLE, sync_pattern=plant.SYNC_PATTERN)
    cfg.update(gains or {})
    cfg["nco_step"] = int(ADC_RATE / (RATE[mode] * spc) * 2**22 + 0.5)
    centre = int((PREAMBLE + 15) * ADC_RATE / RATE[mode] - START_LAG)
    first = max(64, centre - 130)
    cfg.update(sync_win_start=first, sync_win_len=centre + 24 - first)
    return cfg


def run_sector(mode, offset, seed, length, carried, tables, gains=None, snr_db=SNR_DB):
    """One sector that starts START_LAG samples into its preamble, at a start
    phase set by the seed. With carried, the loop starts from the integrator
    that a previous sector of the read would hand over (0.85 of the offset)."""
    rng = np.random.default_rng(seed)
    spc = 2 if mode == model.MODE_SRTR else 1
    per_column = ADC_RATE / RATE[mode]
    cfg = sector_cfg(mode, gains)
    tracks = 1 if mode == model.MODE_CONV else 2
    data = rng.integers(0, 2, (tracks, length))
    written = plant.sector_bits(data, PREAMBLE, plant.SYNC_PATTERN, 200, rng)
    islands = plant.media(written.shape[1], mode, rng, written)

    # Preamble and mark are written on every track
    islands["bits"][:, : PREAMBLE + 16] = written[0, : PREAMBLE + 16]
    start_nm = START_LAG * plant.BIT_PITCH / per_column / (1 + offset)
    start_nm += (seed * 0.618034) % 1.0 * plant.BIT_PITCH
    afe = plant.afe_sector(islands, mode, per_column, offset, 0.0, snr_db, rng, start_nm=start_nm)
    integ0 = int(cfg["nco_step"] * offset * 256 * 0.85) if carried else 0
    fe = model.frontend_sector(afe, cfg, mode, length, integ0=integ0, fresh=not carried)
    if not fe["sync_found"]:
        return {"sync": False}

    # Recovered sample k against the written grid
    pitch = plant.BIT_PITCH / (per_column * (1 + offset))
    instants = np.array(fe["instants"], dtype=float)
    grid = (start_nm + pitch * (instants[:, 0] + instants[:, 1] / 256)) / (plant.BIT_PITCH / spc)
    k0 = fe["ks"] + spc
    phase = grid[k0:] - (np.arange(k0, len(grid)) + (PREAMBLE + 16) * spc - k0)
    slipped = int(np.count_nonzero(np.diff(np.round(phase))))

    bins = tables["sets"][SET_NAME[mode]]["bins"]
    entry = model.decode_entry(bins[min(range(len(bins)), key=lambda b: abs(bins[b]["offset_nm"]))]["words"])
    segments = [0] * model.num_segments(length)
    out = model.detect_sector(fe["x0"], fe["x1"], fe["erase"], length, mode, [entry], segments,
                              cfg["sync_pattern"], model.DET_RESET["llr_shift"])
    errors = ((out[:, :tracks] >> 7) & 1) != data.T
    return {"sync": True, "slips": slipped, "phase_max": float(np.abs(phase).max()), "ber": float(errors.mean())}


def sector_job(job):
    return job, run_sector(*job)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--modes", type=int, nargs="+", default=[0, 1, 2])
    parser.add_argument("--seeds", type=int, nargs="+", default=[1, 2, 3, 4])
    parser.add_argument("--offsets", type=float, nargs="+", default=[0.001, -0.001])
    parser.add_argument("--length", type=int, default=32768)
    parser.add_argument("--carried", action="store_true", help="start from the frequency of a previous sector")
    parser.add_argument("--snr", type=float, default=SNR_DB)
    parser.add_argument("--gains", default="", help="comma-separated field=value loop settings, e.g. trk_kp_shift=5")
    parser.add_argument("--jobs", type=int, default=1)
    args = parser.parse_args(argv)
    tables = json.loads(TABLES.read_text())
    gains = {k: int(v) for k, v in (item.split("=") for item in args.gains.split(",") if item)}
    work = [(mode, offset, seed, args.length, args.carried, tables, gains, args.snr)
            for mode in args.modes for offset in args.offsets for seed in args.seeds]
    print("mode  offset   seed  slips  max |phase|  bit error rate")
    held = 0
    with multiprocessing.Pool(args.jobs) as pool:
        for job, r in pool.imap(sector_job, work):
            mode, offset, seed = job[:3]
            if not r["sync"]:
                print(f"{mode:4d}  {offset:+.4f}  {seed:4d}  sync mark missed")
                continue
            held += r["slips"] == 0
            print(f"{mode:4d}  {offset:+.4f}  {seed:4d}  {r['slips']:5d}  {r['phase_max']:11.2f}  "
                  f"{r['ber']:.4f}", flush=True)
    print(f"{held} of {len(work)} sectors held lock")
    return 0 if held == len(work) else 1


if __name__ == "__main__":
    sys.exit(main())
