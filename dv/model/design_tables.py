#!/usr/bin/env python3
"""Offline MMSE design of the bank tables, written to dv/tests/cases/bank_tables.json."""

import argparse
import concurrent.futures
import json
import pathlib
import re
import sys

import numpy as np
import scipy.linalg

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import srdc_float as plant  # noqa: E402
import srdc_model as model  # noqa: E402

SEED = 20261220
SNR_DB = 24.0
TRAIN_COLUMNS = 40000
FREQ_OFFSET = 0.0
SLIP_BLOCK = 1024
SLIP_RATIO = 3.0
SYNC_ATTEMPTS = 4
EDGE = 16
NUM_BINS = 16
# Bank spans: the one the committed tables serve, and both offset signs in steps of 1/3 nm
SPANS = {"current": (-0.2, 2.7), "both": (-2.5, 2.5)}

# Cost of running off the nearest entry: SNRs, entries and offsets off the entry in steps
COST_SNRS = (18.0, 30.0)
COST_ENTRIES = (1, 4, 7, 8, 11, 14)
COST_STEPS = (0.0, 0.5, 1.0)
COST_COLUMNS = 16384
# A cost sector over this error rate has lost lock, which says nothing about the entry. SRTR
# sectors at 18 dB reach 0.11 without a slip, and a slipped sector is near 0.45.
COST_SLIPPED = 0.2

# Target scale in equalizer output LSB. We put h0 at 48, not at the 63 the
# tap field allows, because residuals saturate at 7 bits and a larger scale
# clips wrong-branch metrics (h0 = 63 cost about 0.8 dB at BER 1e-3).
H0_LEVEL = 48
PEAK_IDEAL = 88
TAP_MAX = 63
COEF_MAX = 511
NP_MAX = 31
NP_MIN = -32

GEOMETRIES = {"dual": plant.MODE_DUAL, "srtr": plant.MODE_SRTR, "conv": plant.MODE_CONV}


def bin_offsets(span="current"):
    return np.linspace(*SPANS[span], NUM_BINS)


def training_set(mode, offset_nm, rng):
    """Lanes of the fixed-point front end on one plant sector, the written
    levels of the detected tracks, and the columns that may be used."""
    tracks = 1 if mode == plant.MODE_CONV else 2

    # At 18 dB and a large offset the mark is sometimes missed, and a new sector is drawn
    for attempt in range(SYNC_ATTEMPTS):
        afe, data = plant.chain_sector(mode, SNR_DB, TRAIN_COLUMNS, FREQ_OFFSET, rng, offset_nm)
        fe = model.frontend_sector(afe, plant.testbench_config(mode), mode, TRAIN_COLUMNS)
        if fe["sync_found"]:
            break
        print(f"mode {mode} at {offset_nm:.2f} nm: sync mark missed, new sector", flush=True)
    else:
        raise ValueError(f"sync mark missed in every training sector of mode {mode} at {offset_nm} nm")
    x = np.stack([fe["x0"], fe["x1"]])[:, model.EQ_HIST :].astype(float)
    levels = np.zeros((2, TRAIN_COLUMNS), dtype=np.int64)
    levels[:tracks] = 2 * data - 1

    # Columns near an erasure are left out
    erased = np.convolve(fe["erase"][model.EQ_HIST :], np.ones(2 * EDGE + 1), mode="same") > 0
    return x, levels, ~erased


def centred_training_set(mode, offset_nm, rng):
    """Lanes of the plant at the column centres, for the column-synchronous
    comparisons, with the written levels and every column usable."""
    islands = plant.media(TRAIN_COLUMNS, mode, rng)
    x = plant.lanes(islands, mode, offset_nm, SNR_DB, rng)
    bits = 2 * plant.detected_bits(islands, mode) - 1
    levels = np.zeros((2, x.shape[1]), dtype=np.int64)
    levels[: len(bits)] = bits
    return x, levels, np.ones(x.shape[1], dtype=bool)


def regressors(x, levels, track, conv, usable):
    """Equalizer inputs r[n] and target inputs a[n] over the training columns."""
    n = np.arange(EDGE, x.shape[1] - EDGE)
    n = n[usable[n]]
    lanes = [0] if conv else [0, 1]
    r = np.stack([x[lane][n + model.EQ_LEAD - k] for lane in lanes for k in range(model.EQ_TAPS)], axis=1)
    own = levels[track]
    cols = [own[n], own[n - 1], own[n - 2]]
    if not conv:
        other = levels[1 - track]
        cols += [other[n - 1], other[n - 2]]
    return r, np.stack(cols, axis=1), n


def mmse_pair(r, a):
    """Monic MMSE target and its equalizer.

    This is the constrained co-design of the multi-track final report
    ("Design of Advanced Joint Signal Processing Scheme for Multi-head
    Multi-track Recording Channels in BPMR", section 3.2.2, equations 24 to
    26) with a single constraint row, g[0] = 1. The cross tap on the newest
    column is simply left out of the target vector, which is the same as
    constraining it to zero.
    """
    count = len(r)
    rr = r.T @ r / count
    ra = r.T @ a / count
    aa = a.T @ a / count
    m = aa - ra.T @ scipy.linalg.solve(rr, ra, assume_a="pos")
    unit = np.zeros(a.shape[1])
    unit[0] = 1.0
    minv_e = scipy.linalg.solve(m, unit, assume_a="pos")
    g = minv_e / (unit @ minv_e)
    return g, rr, ra


def predictor(noise):
    """Two-tap linear noise predictor from the normal equations (multi-track
    final report, section 3.3.2)."""
    noise = noise - noise.mean()
    acf = np.array([noise[lag:] @ noise[: len(noise) - lag] for lag in range(3)]) / len(noise)
    return scipy.linalg.solve_toeplitz(acf[:2], acf[1:3])


def target_dict(g, p, conv):
    keys = ("h0", "h1", "h2") if conv else ("h0", "h1", "h2", "g1", "g2")
    out = {key: 0 for key in model.TARGET_KEYS}
    for key, value in zip(keys, g):
        out[key] = value
    out["p1"], out["p2"] = p
    return out


def design_float(mode, offset_nm, rng, training=None):
    """Unscaled monic design of one bin, with its training data.

    Blocks in which the loop has slipped would drag the design, so the pair
    is fitted once, blocks whose residual is far above the median are left
    out, and the pair is fitted again.
    """
    conv = mode == plant.MODE_CONV
    x, levels, usable = (training or training_set)(mode, offset_nm, rng)
    for attempt in range(2):
        tracks = []
        for track in range(1 if conv else 2):
            r, a, n = regressors(x, levels, track, conv, usable)
            g, rr, ra = mmse_pair(r, a)
            tracks.append({"g": g, "rr": rr, "ra": ra, "r": r, "a": a, "n": n})
        if attempt:
            break
        residual = np.zeros(x.shape[1])
        for track in tracks:
            w = scipy.linalg.solve(track["rr"], track["ra"] @ track["g"], assume_a="pos")
            residual[track["n"]] += (track["r"] @ w - track["a"] @ track["g"]) ** 2
        blocks = residual[: len(residual) // SLIP_BLOCK * SLIP_BLOCK].reshape(-1, SLIP_BLOCK).sum(axis=1)
        bad = blocks > SLIP_RATIO * np.median(blocks)
        if not bad.any():
            break
        print(f"mode {mode} at {offset_nm:.2f} nm: {bad.sum()} of {len(blocks)} blocks left out", flush=True)
        usable = usable & ~np.repeat(np.append(bad, True), SLIP_BLOCK)[: x.shape[1]]
    return {"x": x, "levels": levels, "tracks": tracks, "conv": conv, "usable": usable}


def bin_scale(design):
    """Largest scale that keeps taps, coefficients and the ideal peak in range."""
    limit = np.inf
    for track in design["tracks"]:
        g = track["g"]
        w = scipy.linalg.solve(track["rr"], track["ra"] @ g, assume_a="pos")
        limit = min(limit, H0_LEVEL / abs(g[0]), PEAK_IDEAL / np.abs(g).sum(), TAP_MAX / np.abs(g).max())
        limit = min(limit, COEF_MAX / 256 / np.abs(w).max())
    return limit


def coef_array(w, conv):
    coef = np.zeros((2, model.EQ_TAPS))
    coef[0] = w[: model.EQ_TAPS]
    if not conv:
        coef[1] = w[model.EQ_TAPS :]
    return coef


def quantize_bin(design, scale, offset_nm):
    """Integer target, re-fitted equalizer and predictor of one bin, plus the
    float entry of the same bin for the floating-point model."""
    conv = design["conv"]
    fixed_coef = np.zeros((2, 2, model.EQ_TAPS), dtype=np.int64)
    float_coef = np.zeros((2, 2, model.EQ_TAPS))
    fixed_taps = []
    float_taps = []
    for index, track in enumerate(design["tracks"]):
        g_float = track["g"] * scale
        w_float = scipy.linalg.solve(track["rr"], track["ra"] @ g_float, assume_a="pos")
        float_coef[index] = coef_array(w_float, conv)
        e_float = track["r"] @ w_float - track["a"] @ g_float
        float_taps.append(target_dict(g_float, predictor(e_float), conv))

        # Round the target first, then fit the equalizer to the rounded target
        g_int = np.clip(np.round(g_float), -TAP_MAX - 1, TAP_MAX)
        w_int = scipy.linalg.solve(track["rr"], track["ra"] @ g_int, assume_a="pos")
        fixed_coef[index] = np.clip(np.round(coef_array(w_int, conv) * 256), -COEF_MAX - 1, COEF_MAX)
        fixed_taps.append(g_int)

    # Predictor from the bit-exact equalizer output
    x = design["x"]
    hist = np.zeros((2, model.EQ_HIST))
    lanes = np.concatenate([hist, x], axis=1)
    columns = design["tracks"][0]["n"]
    y = model.equalize(lanes[0], lanes[1], columns, fixed_coef)
    targets = []
    for index, track in enumerate(design["tracks"]):
        noise = y[index] - track["a"] @ fixed_taps[index]
        p = np.clip(np.round(predictor(noise) * 32), NP_MIN, NP_MAX)
        targets.append(target_dict([int(v) for v in fixed_taps[index]], [int(v) for v in p], conv))
    while len(targets) < 2:
        targets.append({key: 0 for key in model.TARGET_KEYS})
        float_taps.append({key: 0.0 for key in model.TARGET_KEYS})

    entry = {"coef": fixed_coef.tolist(), "target": targets}
    return {
        "offset_nm": round(float(offset_nm), 4),
        "coef": fixed_coef.tolist(),
        "target": targets,
        "words": model.encode_entry(entry),
        "float": {
            "coef": float_coef.round(6).tolist(),
            "target": [{key: round(float(value), 6) for key, value in taps.items()} for taps in float_taps],
        },
        "lane_energy": [round(float(np.mean(lane**2)), 2) for lane in x],
        "sum_energy": round(float(np.mean((x[0] + x[1]) ** 2)), 2),
        "difference_energy": round(float(np.mean((x[0] - x[1]) ** 2)), 2),
    }


def design_set(mode, rng, training=None, span="current"):
    offsets = bin_offsets(span)
    designs = [design_float(mode, offset, rng, training) for offset in offsets]
    scale = min(bin_scale(design) for design in designs)
    entries = [quantize_bin(design, scale, offset) for design, offset in zip(designs, offsets)]
    return {"scale": round(float(scale), 4), "bins": entries}


def design_mode(job):
    name, seed, centred, span = job
    rng = np.random.default_rng([seed, list(GEOMETRIES).index(name), int(centred)])
    return design_set(GEOMETRIES[name], rng, centred_training_set if centred else None, span)


def cost_sector(job):
    """Bit errors and bits of one whole-chain sector, bit-exact from the ADC
    samples, with the plant at an offset and the equalizer on one entry."""
    name, snr, offset_nm, bank, sector, tables = job
    mode = GEOMETRIES[name]
    rng = np.random.default_rng([2000 + sector, int(10 * snr), int(round(1000 * (offset_nm + 10)))])
    for attempt in range(SYNC_ATTEMPTS):
        afe, data = plant.chain_sector(mode, snr, COST_COLUMNS, FREQ_OFFSET, rng, offset_nm)
        result = plant.chain_errors(afe, data, mode, tables["sets"][name]["bins"], bank,
                                    plant.FE_STAGES + ("detector",))
        if result is not None:
            errors, erased = result
            return int(errors.sum()), int(np.sum(~erased)) * len(data)
    raise ValueError(f"sync mark missed in every sector of mode {name} at {offset_nm} nm and {snr} dB")


def offset_cost(tables, names, sectors, jobs, snrs=COST_SNRS):
    """Bit error rate with the plant on an entry's offset and half a step and
    a whole step to either side of it, the equalizer held on that entry."""
    centres = [entry["offset_nm"] for entry in tables["sets"][names[0]]["bins"]]
    step = (centres[-1] - centres[0]) / (NUM_BINS - 1)
    offsets = {}
    work = []
    for name in names:
        for snr in snrs:
            for bank in COST_ENTRIES:
                centre = tables["sets"][name]["bins"][bank]["offset_nm"]
                for off in sorted({sign * s for s in COST_STEPS for sign in (-1, 1)}):
                    key = (name, snr, bank, off)
                    offsets[key] = centre + off * step
                    work += [key + (sector,) for sector in range(sectors)]
    jobs_in = [(name, snr, offsets[name, snr, bank, off], bank, sector, tables)
               for name, snr, bank, off, sector in work]
    with concurrent.futures.ProcessPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(cost_sector, jobs_in))
    counts = {}
    slipped = []
    for (name, snr, bank, off, sector), (errors, bits) in zip(work, results):
        total = counts.setdefault((name, snr, bank, off), [0, 0])
        if errors > COST_SLIPPED * bits:
            slipped.append(f"{name} {snr:g} dB entry {bank} {off:+g} step sector {sector}: {errors / bits:.2e}")
            continue
        total[0] += errors
        total[1] += bits
    print("mode  SNR dB  entry  entry nm  " + "  ".join(f"{off:+5.1f} step" for off in
                                                      sorted({s * c for c in COST_STEPS for s in (-1, 1)})))
    for name in names:
        for snr in snrs:
            for bank in COST_ENTRIES:
                centre = tables["sets"][name]["bins"][bank]["offset_nm"]
                rates = [counts[name, snr, bank, off][0] / max(counts[name, snr, bank, off][1], 1)
                         for off in sorted({s * c for c in COST_STEPS for s in (-1, 1)})]
                print(f"{name:5s} {snr:6.0f}  {bank:5d}  {centre:8.3f}  " + "  ".join(f"{r:10.2e}" for r in rates),
                      flush=True)
    for line in slipped:
        print(f"left out, lost lock: {line}")
    return counts


def design_all(seed=SEED, jobs=2, names=tuple(GEOMETRIES), span="current"):
    options = "" if span == "current" else f" --span {span}"
    if names != tuple(GEOMETRIES):
        options += " --modes " + " ".join(names)
    out = {
        "generated": f"Generated by dv/model/design_tables.py{options}, do not edit by hand",
        "seed": seed,
        "snr_db": SNR_DB,
        "train_columns": TRAIN_COLUMNS,
        "plant": {
            "bit_pitch_nm": plant.BIT_PITCH,
            "track_pitch_nm": plant.TRACK_PITCH,
            "pw50_along_nm": plant.PW50_ALONG,
            "pw50_across_nm": plant.PW50_ACROSS,
            "fluctuation": plant.FLUCTUATION,
            "adc_gain": plant.ADC_GAIN,
            "aaf_order": plant.AAF_ORDER,
            "aaf_cutoff_ghz": plant.AAF_CUTOFF_GHZ,
            "freq_offset": FREQ_OFFSET,
        },
        "sets": {},
    }
    with concurrent.futures.ProcessPoolExecutor(max_workers=jobs) as pool:
        sets = list(pool.map(design_mode, [(name, seed, centred, span) for centred in (False, True) for name in names]))
    out["sets"] = dict(zip(names, sets[: len(names)]))
    out["centred_sets"] = dict(zip(names, sets[len(names) :]))
    return out


def load(path=None):
    path = pathlib.Path(path) if path else default_path()
    with open(path) as handle:
        return json.load(handle)


def default_path():
    return pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases" / "bank_tables.json"


def main(argv=None):
    parser = argparse.ArgumentParser(description="design the bank tables")
    parser.add_argument("--out", default=str(default_path()))
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--span", choices=sorted(SPANS), default="current",
                        help="bank span: the committed -0.2 to 2.7 nm, or both signs from -2.5 to 2.5 nm")
    parser.add_argument("--modes", nargs="+", choices=list(GEOMETRIES), default=list(GEOMETRIES),
                        help="modes to design, all of them for a table the testbench reads")
    parser.add_argument("--cost", metavar="TABLES",
                        help="print the bit error rate off the nearest entry of these tables and stop")
    parser.add_argument("--cost-sectors", type=int, default=4, help="sectors per point of --cost")
    parser.add_argument("--cost-snrs", type=float, nargs="+", default=list(COST_SNRS), help="SNRs of --cost in dB")
    args = parser.parse_args(argv)
    if args.cost:
        offset_cost(load(args.cost), [m for m in args.modes if m != "conv"], args.cost_sectors, args.jobs,
                    args.cost_snrs)
        return 0
    tables = design_all(args.seed, args.jobs, tuple(args.modes), args.span)
    text = json.dumps(tables, indent=1)

    # One line per list of numbers keeps the file short and readable in diffs
    text = re.sub(r"\[\s+([-\d.,\s]+?)\s+\]", lambda m: "[" + " ".join(m.group(1).split()) + "]", text)
    with open(args.out, "w") as handle:
        handle.write(text + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
