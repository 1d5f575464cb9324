#!/usr/bin/env python3
"""Asperity relock of the bit-exact front end and detector on the testbench plant."""

import argparse
import json
import math
import multiprocessing
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import srdc_float as plant  # noqa: E402
import srdc_model as model  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLES = ROOT / "dv" / "tests" / "cases" / "bank_tables.json"
LEVELS = ROOT / "dv" / "tb" / "srdc_tb_relock_levels.svh"
ADC_RATE = 2.4
RATE = {model.MODE_CONV: 2.0, model.MODE_SRTR: 1.15, model.MODE_DUAL: 2.0}
SET_NAME = {model.MODE_CONV: "conv", model.MODE_SRTR: "srtr", model.MODE_DUAL: "dual"}
PREAMBLE = 256
HEAD = PREAMBLE + 16
LENGTH = 6144
ASPERITY = 256
SNRS = (28, 29, 30, 31, 32)
OFFSETS = (0.0, 0.001, -0.001)
# A read's modes in every draw, as in the top-level sweep
READ_MODES = (model.MODE_DUAL, model.MODE_DUAL, model.MODE_SRTR, model.MODE_CONV)
BLOCK = 64
REACH = 512
BRIDGE = 16
RUN_QUANTILE = 3.09
BLOCK_QUANTILE = 6.0


def sector_cfg(mode, lag, fields):
    """Registers at their reset values but for the NCO step, the sync window and FE_ACQ."""
    spc = 2 if mode == model.MODE_SRTR else 1
    cfg = dict(model.FE_RESET)
    cfg.update(preamble_len=PREAMBLE, acq_len=96, sync_pattern=plant.SYNC_PATTERN)
    cfg["nco_step"] = int(ADC_RATE / (RATE[mode] * spc) * 2**22 + 0.5)
    centre = int((PREAMBLE + 15) * ADC_RATE / RATE[mode] - lag)
    first = max(64, centre - 130)
    cfg.update(sync_win_start=first, sync_win_len=centre + 24 - first)
    cfg.update(fields)
    return cfg


def read_media(data, rng):
    """Tracks -1 to 2 of two back-to-back sectors, preamble and mark on every track."""
    pattern = [[1, 1, 0, 0][i % 4] for i in range(PREAMBLE)]
    mark = [(plant.SYNC_PATTERN >> (15 - i)) & 1 for i in range(16)]
    parts = []
    for bits in data:
        parts.append(np.tile(np.array(pattern + mark), (4, 1)))
        body = rng.integers(0, 2, (4, bits.shape[1]))
        body[1 : 1 + len(bits)] = bits
        parts.append(body)
    parts.append(rng.integers(0, 2, (4, 400)))
    bits = np.concatenate(parts, axis=1)
    return {
        "first": -1,
        "bits": bits,
        "amp": 1 + plant.FLUCTUATION * rng.standard_normal(bits.shape),
        "dx": plant.FLUCTUATION * plant.BIT_PITCH * rng.standard_normal(bits.shape),
        "dy": plant.FLUCTUATION * plant.TRACK_PITCH * rng.standard_normal(bits.shape),
    }


def readback(islands, mode, offset, snr_db, rng, start_nm):
    """Converter input of both readers before quantization, with reader 1 one track pitch above
    the centre line in every mode, as in the testbench."""
    heads = {
        model.MODE_DUAL: (0.0, plant.TRACK_PITCH),
        model.MODE_SRTR: (plant.TRACK_PITCH / 2, plant.TRACK_PITCH),
        model.MODE_CONV: (0.0, plant.TRACK_PITCH),
    }[mode]
    return plant.converter_input(islands, mode, heads, ADC_RATE / RATE[mode], offset, snr_db, rng, start_nm)


def converter(analog, asperities):
    """ADC codes, with each asperity held at full scale and its decaying baseline added."""
    value = analog.copy()
    sample = np.arange(value.shape[1])
    held = np.zeros(value.shape[1], dtype=bool)
    for start in asperities:
        held |= (sample >= start) & (sample < start + ASPERITY)
        since = sample - start - ASPERITY
        value += np.where(since >= 0, 1.5 * np.exp(-np.maximum(since, 0) / 150.0), 0.0)
    codes = np.clip(np.round(value * plant.ADC_GAIN), -128, 127).astype(np.int64)
    codes[:, held] = 127
    return codes.reshape(2, -1, 4)


def decode_read(afe, mode, cfgs, data, tables):
    """Both sectors of a read: errors and erasure flags per data column, or None without a mark."""
    tracks = 1 if mode == model.MODE_CONV else 2
    bins = tables["sets"][SET_NAME[mode]]["bins"]
    centre = min(range(len(bins)), key=lambda b: abs(bins[b]["offset_nm"]))
    entry = model.decode_entry(bins[centre]["words"])
    runs = [model.frontend_sector(afe, cfgs[0], mode, LENGTH, fresh=True)]
    if runs[0]["sync_found"]:
        start = runs[0]["qe"] + model.CHAIN_GAP
        carried = model.carry_integ(runs[0], start)
        integ0, learned = carried if carried else (0, False)
        runs.append(model.frontend_sector(afe[:, start:], cfgs[1], mode, LENGTH, integ0=integ0,
                                          carried=learned, fresh=False))
    result = []
    for index, fe in enumerate(runs):
        if not fe["sync_found"]:
            result.append(None)
            continue
        out = model.detect_sector(fe["x0"], fe["x1"], fe["erase"], LENGTH, mode, [entry],
                                  [0] * model.num_segments(LENGTH), cfgs[index]["sync_pattern"],
                                  model.DET_RESET["llr_shift"])
        erased = fe["erase"][model.EQ_HIST :]
        errors = (((out[:, :tracks] >> 7) & 1) != data[index].T).sum(axis=1)
        errors[erased] = 0
        result.append((errors, erased))
    return result + [None] * (2 - len(result))


def draw_read(job):
    """One read of two sectors, decoded with and without an asperity in each sector."""
    mode, snr_db, offset, seed, fields, with_asperity = job
    tables = json.loads(TABLES.read_text())
    rng = np.random.default_rng(seed)
    tracks = 1 if mode == model.MODE_CONV else 2
    lag = int(rng.integers(80, 88))
    data = [rng.integers(0, 2, (tracks, LENGTH)) for _ in range(2)]
    islands = read_media(data, rng)
    pitch = plant.BIT_PITCH / (ADC_RATE / RATE[mode] * (1 + offset))
    start_nm = (lag + rng.random()) * pitch
    analog, pitch = readback(islands, mode, offset, snr_db, rng, start_nm)
    columns = [int(rng.integers(1200, 2701)), int(rng.integers(960, 1021))]
    media_columns = [HEAD + columns[0], 2 * HEAD + LENGTH + columns[1]]
    starts = [math.ceil((c * plant.BIT_PITCH - start_nm) / pitch) for c in media_columns]
    cfgs = [sector_cfg(mode, lag, fields), sector_cfg(mode, lag, fields)]
    clean = decode_read(converter(analog, []), mode, cfgs, data, tables)
    hit = decode_read(converter(analog, starts), mode, cfgs, data, tables) if with_asperity else None
    return {"mode": mode, "snr": snr_db, "offset": offset, "seed": seed, "columns": columns,
            "clean": clean, "hit": hit}


def blocks(errors, first):
    return [int(errors[b : b + BLOCK].sum()) for b in range(first, LENGTH - BLOCK + 1, BLOCK)]


def lost_lock(errors, mode):
    tracks = 1 if mode == model.MODE_CONV else 2
    stretches = errors[: LENGTH // 1024 * 1024].reshape(-1, 1024).sum(axis=1)
    return stretches.max() > plant.LOCK_LOST * 1024 * tracks


def erased_run(erased, column):
    """First and last column of the erased run around an asperity, short gaps bridged."""
    marked = np.nonzero(erased[max(0, column - BRIDGE) :])[0] + max(0, column - BRIDGE)
    if len(marked) == 0 or marked[0] > column + ASPERITY:
        return None
    first = last = int(marked[0])
    for c in marked[1:]:
        if c > last + BRIDGE:
            break
        last = int(c)
    return first, last


def relock(hit, clean, last, level):
    """Relock column after the erased run that ends at last, or None if the rule never holds.
    The run bound takes the mean of the decode without the asperity over the same blocks where
    that is above the clean level."""
    mean, variance, bound = level
    hit_blocks = blocks(hit[0], last + 1)
    clean_blocks = blocks(clean[0], last + 1)
    found = None
    hit_total = 0
    clean_total = 0
    inside = True
    for i in range(len(hit_blocks) - 1, -1, -1):
        n = len(hit_blocks) - i
        hit_total += hit_blocks[i]
        clean_total += clean_blocks[i]
        inside &= hit_blocks[i] <= bound or clean_blocks[i] >= bound
        level_mean = max(mean, clean_total / n)
        if inside and hit_total <= n * level_mean + RUN_QUANTILE * math.sqrt(n * variance):
            found = last + 1 + i * BLOCK
    return found


def measure_levels(args):
    """Block statistics of clean sectors per mode, SNR and frequency offset, on the sweep's grid
    with the registers at reset, and at the points of the directed relock tests with the ingress
    loops held as the testbench programs them."""
    held = dict(args.fields, bl_shift=0, gain_shift=0)
    points = [(mode, snr, offset, args.fields, "") for mode in (model.MODE_CONV, model.MODE_SRTR, model.MODE_DUAL)
              for snr in SNRS for offset in OFFSETS]
    points += [(mode, 18, 0.001, held, "held") for mode in (model.MODE_CONV, model.MODE_SRTR, model.MODE_DUAL)]
    points += [(model.MODE_DUAL, 30, 0.0, held, "held")]
    jobs = [(mode, snr, offset, 500000 + 1000 * i + 10 * p, fields, False)
            for p, (mode, snr, offset, fields, _) in enumerate(points) for i in range(args.reads)]
    with multiprocessing.Pool(args.jobs) as pool:
        reads = pool.map(draw_read, jobs, chunksize=1)
    levels = {}
    for job, r in zip(jobs, reads):
        point = points[(job[3] % 1000) // 10]
        key = (r["mode"], r["snr"], r["offset"]) + ((point[4],) if point[4] else ())
        kept = levels.setdefault(key, {"blocks": [], "lost": 0})
        for sector in r["clean"]:
            if sector is None or lost_lock(sector[0], r["mode"]):
                kept["lost"] += 1
            else:
                kept["blocks"] += blocks(sector[0], 0)
    return levels


def add_stats(levels):
    for kept in levels.values():
        b = np.array(kept["blocks"], dtype=float)
        kept.update(mean=b.mean(), variance=b.var(), bound=int(math.floor(b.mean() + BLOCK_QUANTILE * b.std())))


def write_levels(levels, path):
    def table(kind, fmt):
        rows = []
        for mode in (model.MODE_CONV, model.MODE_SRTR, model.MODE_DUAL):
            per_snr = ["'{" + ", ".join(fmt.format(levels[(mode, snr, o)][kind]) for o in OFFSETS) + "}"
                       for snr in SNRS]
            rows.append("    '{" + ", ".join(per_snr) + "}")
        return ",\n".join(rows)

    size = f"[3][{len(SNRS)}][{len(OFFSETS)}]"
    text = [
        "// Generated by dv/model/relock_study.py --levels, do not edit",
        "// Errors per 64-column block of clean sectors of the bit-exact chain, by mode, SNR 28 to 32 dB",
        "// and frequency offset 0, +0.1% and -0.1%",
        f"localparam real RelockLevelMean{size} = '{{", table("mean", "{:.3f}"), "};",
        f"localparam real RelockLevelVariance{size} = '{{", table("variance", "{:.3f}"), "};",
        f"localparam int RelockLevelBound{size} = '{{", table("bound", "{}"), "};",
        "// Points of the directed tests, with the ingress loops held: every mode at 18 dB and +0.1%,",
        "// and dual-reader at 30 dB without offset",
    ]
    held = [levels[(mode, 18, 0.001, "held")] for mode in (model.MODE_CONV, model.MODE_SRTR, model.MODE_DUAL)]
    dual = levels[(model.MODE_DUAL, 30, 0.0, "held")]
    text += [
        "localparam real RelockHeldMean18[3] = '{" + ", ".join(f"{h['mean']:.3f}" for h in held) + "};",
        "localparam real RelockHeldVariance18[3] = '{" + ", ".join(f"{h['variance']:.3f}" for h in held) + "};",
        "localparam int RelockHeldBound18[3] = '{" + ", ".join(f"{h['bound']}" for h in held) + "};",
        f"localparam real RelockHeldMean30 = {dual['mean']:.3f};",
        f"localparam real RelockHeldVariance30 = {dual['variance']:.3f};",
        f"localparam int RelockHeldBound30 = {dual['bound']};",
    ]
    path.write_text("\n".join(text) + "\n")


def sweep(args, levels):
    jobs = [(mode, SNRS[d % len(SNRS)], OFFSETS[(d // len(SNRS)) % len(OFFSETS)], 1000 * d + i,
             args.fields, True)
            for d in range(args.first, args.first + args.draws) for i, mode in enumerate(READ_MODES)]
    misses = 0
    lost = 0
    count = 0
    with multiprocessing.Pool(args.jobs) as pool:
        for r in pool.imap(draw_read, jobs, chunksize=1):
            level = levels[(r["mode"], r["snr"], r["offset"])]
            for s in range(2):
                count += 1
                clean, hit = r["clean"][s], r["hit"][s]
                name = (f"mode {r['mode']} seed {r['seed']} sector {s} {r['snr']} dB offset {r['offset']:+.3f}, "
                        f"asperity at column {r['columns'][s]}")
                if clean is None or lost_lock(clean[0], r["mode"]):
                    lost += 1
                    print(f"{name}: lost lock without the asperity", flush=True)
                run = erased_run(hit[1], r["columns"][s]) if hit is not None else None
                found = None
                if run is not None and clean is not None:
                    found = relock(hit, clean, run[1], (level["mean"], level["variance"], level["bound"]))
                if found is None or found > run[1] + 1 + REACH:
                    misses += 1
                    print(f"{name}: erased to {run[1] if run else None}, relock {found}", flush=True)
    print(f"{misses} of {count} asperities miss the relock rule, {lost} sectors lost lock without the asperity")
    return misses


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--levels", action="store_true", help="measure the clean levels and write the testbench table")
    parser.add_argument("--reads", type=int, default=12, help="clean reads per mode, SNR and offset for --levels")
    parser.add_argument("--draws", type=int, default=128, help="draws of four reads with two asperities each")
    parser.add_argument("--first", type=int, default=1)
    parser.add_argument("--set", default="", help="comma-separated field=value register settings")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args(argv)
    args.fields = {k: int(v) for k, v in (item.split("=") for item in args.set.split(",") if item)}
    levels = measure_levels(args)
    add_stats(levels)
    for key in sorted(levels, key=str):
        kept = levels[key]
        point = f"mode {key[0]} {key[1]} dB offset {key[2]:+.3f}" + (f" {key[3]}" if len(key) > 3 else "")
        print(f"{point}: mean {kept['mean']:.3f} variance {kept['variance']:.3f} bound {kept['bound']}, "
              f"{kept['lost']} sectors out of lock left out")
    if args.levels:
        write_levels(levels, LEVELS)
        return 0
    return 1 if sweep(args, levels) else 0


if __name__ == "__main__":
    sys.exit(main())
