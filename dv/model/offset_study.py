#!/usr/bin/env python3
"""Offset-tracking settle rate of the head-offset estimator candidates on the plant."""

import argparse
import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import srdc_float as plant  # noqa: E402
import srdc_model as model  # noqa: E402

SEED = 20261220
SNR_DB = 18.0
# SNRs whose calibration sums are pooled for the thresholds, empty for the tracking SNR alone
DESIGN_SNRS = []
WINDOW = 256
BOXCAR = model.EST_BOXCAR
NUM_BINS = 16
# Bank spans: the one the committed words serve, and both offset signs in steps of 1/3 nm
SPANS = {"current": (-0.2, 2.7), "both": (-2.5, 2.5)}
BIN_CENTERS = np.linspace(*SPANS["current"], NUM_BINS)
BOUNDARIES = (BIN_CENTERS[:-1] + BIN_CENTERS[1:]) / 2
# Degree of the log-ratio fit, which is odd in the offset over a span of both signs
FIT_DEGREE = 2

STEPS = 200
STEP_COLUMNS = 4096
# Every step after the first starts this many columns at random past a multiple of STEP_COLUMNS
STEP_JITTER = WINDOW
SETTLE_COLUMNS = 2048
OFFSET_MAX = 2.5
STEP_RANGES = [(0.0, OFFSET_MAX)]
TARGET_RATE = 0.95

DESIGN_OFFSET = 1.25
TRAIN_COLUMNS = 40000
CAL_OFFSETS = np.linspace(-0.3, 2.8, 32)
# Seven-window groups per bin centre for the ratio spread
RATIO_GROUPS = 16
CAL_COLUMNS = 16384
EDGE = 8

THR_FRAC = 12
THR_MAX = 0xFFFF
DEC_TAP_MAX = 15
WEIGHT_MAX = 127
HYST_FRACTION = 0.25
# Dual-reader hysteresis as a share of the median threshold step, SRTR keeps HYST_FRACTION
DUAL_HYST_FRACTION = HYST_FRACTION
# Hysteresis of each bin as a share of that bin's own width instead of one for all bins
RELATIVE_HYST = False

# Rows of plant.media for the written tracks -1, 0, 1 and 2
ROW_BELOW = 0
ROW_TRACK0 = 1
ROW_TRACK1 = 2
ROW_ABOVE = 3


def set_span(name):
    """Bin centres, calibration offsets and fit of one bank span."""
    global BIN_CENTERS, BOUNDARIES, CAL_OFFSETS, FIT_DEGREE, DESIGN_OFFSET
    low, high = SPANS[name]
    BIN_CENTERS = np.linspace(low, high, NUM_BINS)
    BOUNDARIES = (BIN_CENTERS[:-1] + BIN_CENTERS[1:]) / 2
    CAL_OFFSETS = np.linspace(low - 0.1, high + 0.1, 32)
    FIT_DEGREE = 3 if name == "both" else 2
    DESIGN_OFFSET = (low + high) / 2 if name == "both" else 1.25


def plant_lanes(mode, offset_nm, columns, rng):
    """ADC-scale lane samples [2, columns] and the levels of the four written tracks."""
    islands = plant.media(columns + 2 * EDGE, mode, rng)
    x = plant.lanes(islands, mode, offset_nm, SNR_DB, rng)[:, EDGE:-EDGE].astype(np.int64)
    levels = (2 * islands["bits"] - 1)[:, EDGE:-EDGE]
    return x, levels


# Front-end settings of the top-level testbench: gain held at 1, baseline loop off, 256-column preamble,
# 2.0 G columns/s from 2.4 G samples/s, and the sync window around the mark
FE_CFG = dict(model.FE_RESET, **model.DET_RESET)
FE_CFG.update(bl_shift=0, gain_shift=0, gain_init=64, nco_step=0x4CCCCD, acq_len=96, preamble_len=256)
FE_CFG.update(sync_pattern=0xA3C5, sync_win_start=195, sync_win_len=154)
ADC_PER_COLUMN = 1.2


def fe_config(mode):
    """Front-end settings and ADC samples per column of a mode. SRTR runs at
    the testbench's 1.15 G columns/s, with the sync window around its mark."""
    if mode != plant.MODE_SRTR:
        return FE_CFG, ADC_PER_COLUMN
    adc_per_column = plant.ADC_RATE / plant.column_rate(mode)
    centre = int((FE_CFG["preamble_len"] + 15) * adc_per_column)
    cfg = dict(FE_CFG)
    cfg.update(nco_step=int(adc_per_column / 2 * model.PHASE_ONE + 0.5), sync_win_start=centre - 130, sync_win_len=154)
    return cfg, adc_per_column


def fe_lanes(mode, offset_nm, columns, rng):
    """Lanes of a sector through the fixed-point front end of the model. A
    sector whose sync mark is missed is drawn again."""
    cfg, adc_per_column = fe_config(mode)
    while True:
        data = rng.integers(0, 2, (2, columns))
        written = plant.sector_bits(data, cfg["preamble_len"], cfg["sync_pattern"], 80, rng)
        islands = plant.media(written.shape[1], mode, rng, written)
        afe = plant.afe_sector(islands, mode, adc_per_column, 0.0, offset_nm, SNR_DB, rng, start_nm=1.0)
        fe = model.frontend_sector(afe, cfg, mode, columns)
        if fe["length"] == columns:
            break
    hist = model.EQ_HIST
    start = cfg["preamble_len"] + 16
    levels = 2 * islands["bits"][:, start : start + columns] - 1
    return np.stack([fe["x0"][hist : hist + columns], fe["x1"][hist : hist + columns]]).astype(np.int64), levels


def shift(v, k):
    """v[n + k], zero outside the stream."""
    out = np.zeros_like(v)
    if k > 0:
        out[:-k] = v[k:]
    elif k < 0:
        out[-k:] = v[:k]
    else:
        out[:] = v
    return out


def sides(v):
    return shift(v, -1) + shift(v, 1)


def slicer(v):
    return np.where(v >= 0, 1, -1)


def least_squares(columns, target):
    a = np.stack(columns, axis=1).astype(float)
    return np.linalg.lstsq(a, np.asarray(target, dtype=float), rcond=None)[0]


def to_weight(value):
    return int(np.clip(np.round(value), -WEIGHT_MAX - 1, WEIGHT_MAX))


# Offline design of the estimator words


def design_decision_taps(mode, rng, reach=1, lanes=plant_lanes):
    """2 * reach + 1 taps per lane and track, scaled so the largest is 15."""
    x, levels = lanes(mode, DESIGN_OFFSET, TRAIN_COLUMNS, rng)
    span = range(-reach, reach + 1)
    columns = [shift(x[lane], k) for lane in range(2) for k in span]
    taps = np.zeros((2, 2, len(span)), dtype=np.int64)
    for track, row in enumerate((ROW_TRACK0, ROW_TRACK1)):
        f = least_squares(columns, levels[row])
        taps[track] = np.round(f / np.abs(f).max() * DEC_TAP_MAX).reshape(2, len(span))
    return taps


def design_dual_weights(rng, lanes=plant_lanes):
    """Centre and side weights of the own, near and far tracks at the design offset.

    Lane 0 sees track 1 at Ty - offset (near) and track -1 at Ty + offset
    (far). Lane 1 sees track 0 far and track 2 near, so one set serves both.
    """
    x, levels = lanes(plant.MODE_DUAL, DESIGN_OFFSET, TRAIN_COLUMNS, rng)
    rows = (ROW_BELOW, ROW_TRACK0, ROW_TRACK1, ROW_ABOVE)
    fits = []
    for lane in range(2):
        columns = []
        for row in rows:
            columns += [levels[row], sides(levels[row])]
        fits.append(least_squares(columns, x[lane]))
    lane0, lane1 = fits
    own = (lane0[2:4] + lane1[4:6]) / 2
    near = (lane0[4:6] + lane1[6:8]) / 2
    far = (lane0[0:2] + lane1[2:4]) / 2
    return {
        "own_c": to_weight(own[0]),
        "own_s": to_weight(own[1]),
        "near_c": to_weight(near[0]),
        "near_s": to_weight(near[1]),
        "far_c": to_weight(far[0]),
        "far_s": to_weight(far[1]),
    }


def design_srtr_weight(rng):
    """Weight of each half-bit neighbour of the other track in an SRTR lane."""
    x, levels = plant_lanes(plant.MODE_SRTR, DESIGN_OFFSET, TRAIN_COLUMNS, rng)
    pair = shift(levels[ROW_TRACK1], -1) + levels[ROW_TRACK1]
    return to_weight(least_squares([levels[ROW_TRACK0], pair], x[0])[1])


def decisions(x, taps):
    reach = (len(taps[0][0]) - 1) // 2
    out = []
    for track in range(2):
        z = sum(taps[track][lane][k + reach] * shift(x[lane], k) for lane in range(2) for k in range(-reach, reach + 1))
        out.append(slicer(z))
    return out


# Per-column products of the candidates


def outer_cancelled(x, dec, w):
    """Recommended dual-reader estimator.

    Each lane removes its own track and the side terms of the cross track,
    decides the outer track from what is left, removes it too and correlates
    the rest with the cross-track decision.
    """
    d0, d1 = dec
    products = []
    for lane, own, cross, cross_c, cross_s, outer_c in (
        (0, d0, d1, w["near_c"], w["near_s"], w["far_c"]),
        (1, d1, d0, w["far_c"], w["far_s"], w["near_c"]),
    ):
        e = x[lane] - w["own_c"] * own - w["own_s"] * sides(own)
        f = e - cross_s * sides(cross)
        outer = slicer(f - cross_c * cross)
        products.append((f - outer_c * outer) * cross)
    return np.stack(products)


def own_removed(x, dec, w):
    d0, d1 = dec
    e0 = x[0] - w["own_c"] * d0 - w["own_s"] * sides(d0)
    e1 = x[1] - w["own_c"] * d1 - w["own_s"] * sides(d1)
    return np.stack([e0 * d1, e1 * d0])


def srtr_decision_aided(x, dec, w):
    """Own-track amplitude of each SRTR lane after removing the other track."""
    d0, d1 = dec
    odd = x[1] - w * (d0 + shift(d0, 1))
    even = x[0] - w * (shift(d1, -1) + d1)
    return np.stack([odd * d1, even * d0])


def energy(x, dec, w):
    return np.stack([x[0] * x[0], x[1] * x[1]])


def rounded_energy(x, dec, w):
    """Recommended SRTR estimator, the odd and even energies as the block rounds them."""
    return np.stack(model.est_energies(x))


def sum_difference(x, dec, w):
    return np.stack([(x[0] + x[1]) ** 2, (x[0] - x[1]) ** 2])


# Bin decision


def truth_bin(offset_nm):
    return int(np.argmin(np.abs(BIN_CENTERS - offset_nm)))


def threshold_table(cal_sums, hyst_fraction=HYST_FRACTION):
    """LOWER and UPPER words of every bin (Q4.12) and the hysteresis.

    The boundaries come from a quadratic fit of the log ratio of the
    calibration sums against offset, which smooths the calibration noise.
    With sums from several SNRs the fit runs through all of them, so every
    boundary lies at the mean of their log ratios.
    """
    offsets = np.tile(CAL_OFFSETS, len(cal_sums) // len(CAL_OFFSETS))
    fit = np.polyfit(offsets, np.log(cal_sums[:, 0] / cal_sums[:, 1]), FIT_DEGREE)
    boundary = np.exp(np.polyval(fit, BOUNDARIES)) * (1 << THR_FRAC)
    boundary = np.clip(np.round(boundary), 0, THR_MAX).astype(np.int64)
    lower = np.concatenate([[0], boundary])
    upper = np.concatenate([boundary, [THR_MAX]])
    steps = np.diff(boundary)
    if RELATIVE_HYST:
        # The end bins are open, so each takes the width of its neighbour
        widths = np.concatenate([[steps[0]], steps, [steps[-1]]])
        return lower, upper, np.round(hyst_fraction * widths).astype(np.int64)
    hyst = int(round(hyst_fraction * np.median(steps)))
    return lower, upper, hyst


class Tracker:
    """Boxcar over the last seven windows and the bin in force with hysteresis."""

    def __init__(self, table, bin_init):
        self.lower, self.upper, self.hyst = table
        self.bin = bin_init
        self.history = []

    def window(self, rising, falling):
        self.history = (self.history + [(rising, falling)])[-BOXCAR:]
        total_rising = sum(h[0] for h in self.history)
        total_falling = sum(h[1] for h in self.history)
        if total_rising <= 0 or total_falling <= 0:
            return self.bin
        scaled = total_rising << THR_FRAC
        c = self.bin
        hyst = int(self.hyst[c]) if np.ndim(self.hyst) else self.hyst
        low_ok = c == 0 or scaled >= max(int(self.lower[c]) - hyst, 0) * total_falling
        high_ok = c == NUM_BINS - 1 or scaled < (int(self.upper[c]) + hyst) * total_falling
        if not (low_ok and high_ok):
            self.bin = sum(int(scaled >= int(self.lower[b]) * total_falling) for b in range(1, NUM_BINS))
        return self.bin


# Measurement


class Estimator:
    def __init__(self, mode, products, rng, lanes=plant_lanes, reach=1, oracle=False, design=plant_lanes):
        """With oracle set, the written bits stand in for the slicer decisions. The decision
        filters and weights are designed on the design lanes."""
        self.mode = mode
        self.products = products
        self.lanes = lanes
        self.oracle = oracle
        self.taps = design_decision_taps(mode, rng, reach, design)
        self.weights = design_dual_weights(rng, design) if mode == plant.MODE_DUAL else design_srtr_weight(rng)
        self.table = self.calibrate(rng)

    def window_sums(self, x, levels):
        dec = [levels[ROW_TRACK0], levels[ROW_TRACK1]] if self.oracle else decisions(x, self.taps)
        columns = self.products(x, dec, self.weights)
        count = x.shape[1] // WINDOW
        sums = columns[:, : count * WINDOW].reshape(2, count, WINDOW).sum(axis=2)
        return sums[::-1] if self.swap else sums

    def calibrate(self, rng):
        global SNR_DB
        self.swap = False
        tracking_snr = SNR_DB
        runs = []
        for snr in DESIGN_SNRS or [SNR_DB]:
            SNR_DB = snr
            totals = []
            for offset in CAL_OFFSETS:
                x, levels = self.lanes(self.mode, offset, CAL_COLUMNS, rng)
                totals.append(self.window_sums(x, levels).sum(axis=1))
            runs.append(np.array(totals, dtype=float))
        SNR_DB = tracking_snr
        totals = np.concatenate(runs)

        # The ratio must rise with offset, so swap the sums of one that falls
        self.swap = bool(totals[-1, 0] / totals[-1, 1] < totals[0, 0] / totals[0, 1])
        fraction = DUAL_HYST_FRACTION if self.mode == plant.MODE_DUAL else HYST_FRACTION
        return threshold_table(totals[:, ::-1] if self.swap else totals, fraction)

    def track(self, offsets, firsts, rng, sectors=False, bin_init=None):
        """Bin in force after every window of a run of steps that start at the given columns.

        With sectors set, every step is a sector of its own that starts at a
        window boundary from the final bin of the one before, as software
        would set bank_init, or from bin_init when that is given.
        """
        tracker = Tracker(self.table, bin_init=0)
        in_force = []
        if sectors:
            for offset in offsets:
                tracker = Tracker(self.table, bin_init=tracker.bin if bin_init is None else bin_init)
                x, levels = self.lanes(self.mode, offset, STEP_COLUMNS, rng)
                for rising, falling in self.window_sums(x, levels).T:
                    in_force.append(tracker.window(int(rising), int(falling)))
            return np.array(in_force)
        ends = list(firsts[1:]) + [firsts[-1] + STEP_COLUMNS]
        parts = [self.lanes(self.mode, offset, end - first, rng) for offset, first, end in zip(offsets, firsts, ends)]
        x = np.concatenate([part[0] for part in parts], axis=1)
        levels = np.concatenate([part[1] for part in parts], axis=1)
        for rising, falling in self.window_sums(x, levels).T:
            in_force.append(tracker.window(int(rising), int(falling)))
        return np.array(in_force)


def step_columns(rng, count=STEPS, jitter=STEP_JITTER):
    """First column of every step, the first at column 0."""
    firsts = STEP_COLUMNS * np.arange(count) + rng.integers(0, jitter, count)
    firsts[0] = 0
    return firsts


def step_windows(first, length):
    """Windows that judge a step: from the last one that ends by column
    first + 2,047 to the last one that ends before the next step."""
    return (first + SETTLE_COLUMNS) // WINDOW - 1, (first + length) // WINDOW


def settle_rates(in_force, offsets, firsts, missed=None):
    """Share of steps within one bin of truth from column 2,048 to the next
    step, and share within one bin at column 2,048. The offsets of the
    steps that miss go into missed when it is given."""
    ends = list(firsts[1:]) + [firsts[-1] + STEP_COLUMNS]
    held = at_limit = 0
    for offset, first, end in zip(offsets, firsts, ends):
        start, stop = step_windows(first, end - first)
        error = np.abs(in_force[start:stop] - truth_bin(offset))
        held += bool(np.all(error <= 1))
        at_limit += bool(error[0] <= 1)
        if missed is not None and not np.all(error <= 1):
            missed.append(float(offset))
    return held / len(offsets), at_limit / len(offsets)


def sector_accuracy(in_force, offsets):
    """Share of whole sectors whose final bin is the bank nearest the truth, and within one bin."""
    final = in_force.reshape(len(offsets), -1)[:, -1]
    truth = np.array([truth_bin(o) for o in offsets])
    return (final == truth).mean(), (np.abs(final - truth) <= 1).mean()


CANDIDATES = {
    "dual": {
        "energy ratio": energy,
        "sum/difference": sum_difference,
        "cross-track, own removed": own_removed,
        "cross-track, outer cancelled": outer_cancelled,
    },
    "srtr": {
        "energy ratio": energy,
        "energy ratio, rounded": rounded_energy,
        "own-track, cross removed": srtr_decision_aided,
        "own-track, 7-tap slicer": (srtr_decision_aided, {"reach": 3}),
        "own-track, written bits": (srtr_decision_aided, {"oracle": True}),
    },
}
RECOMMENDED = {"dual": "cross-track, outer cancelled", "srtr": "energy ratio, rounded"}
MODES = {"dual": plant.MODE_DUAL, "srtr": plant.MODE_SRTR}


def study(key, seed, sectors, front_end=False, accuracy=False, design_front_end=False, overrides=None):
    """Settle rates of every candidate over each step range, or with accuracy
    set the share of whole sectors that end on the right bin, every sector
    from bin 0. Overrides replace options of the recommended candidate."""
    firsts = step_columns(np.random.default_rng([seed, 3]))
    # A sector of its own per step starts on a window boundary
    if sectors or accuracy:
        firsts = STEP_COLUMNS * np.arange(STEPS)
    results = {}
    estimators = {}
    for name, candidate in CANDIDATES[key].items():
        if (front_end or accuracy or overrides) and name != RECOMMENDED[key]:
            continue
        products, options = candidate if isinstance(candidate, tuple) else (candidate, {})
        options = dict(options, **(overrides or {}))
        lanes = fe_lanes if front_end else plant_lanes
        design = fe_lanes if design_front_end else plant_lanes
        estimator = Estimator(MODES[key], products, np.random.default_rng([seed, 1]), lanes, design=design, **options)
        estimator.missed = {}
        for index, (low, high) in enumerate(STEP_RANGES):
            # The first range keeps the draws the study has always used
            offsets = np.random.default_rng(seed if index == 0 else [seed, 4, index]).uniform(low, high, STEPS)
            if accuracy:
                in_force = estimator.track(offsets, firsts, np.random.default_rng([seed, 2]), True, bin_init=0)
                results[name, (low, high)] = sector_accuracy(in_force, offsets)
            else:
                in_force = estimator.track(offsets, firsts, np.random.default_rng([seed, 2]), sectors)
                estimator.missed[low, high] = []
                results[name, (low, high)] = settle_rates(in_force, offsets, firsts, estimator.missed[low, high])
        estimators[name] = estimator
    return results, estimators


def ratio_curve(estimator, rng, groups=RATIO_GROUPS):
    """Mean and spread of the seven-window ratio at every bin centre.

    The spread is the standard deviation of one group's ratio divided by
    the change of the mean ratio per bin, so 1.0 means that the ratio
    wanders by one bin.
    """
    columns = groups * BOXCAR * WINDOW
    ratios = []
    for offset in BIN_CENTERS:
        x, levels = estimator.lanes(estimator.mode, offset, columns, rng)
        sums = estimator.window_sums(x, levels).reshape(2, groups, BOXCAR).sum(axis=2)
        ratios.append(sums[0] / sums[1])
    ratios = np.array(ratios)
    mean = ratios.mean(axis=1)
    slope = np.gradient(mean)
    spread = ratios.std(axis=1, ddof=1) / np.abs(slope)
    worst = np.abs(ratios - mean[:, None]).max(axis=1) / np.abs(slope)
    monotonic = bool(np.all(np.diff(mean) > 0) or np.all(np.diff(mean) < 0))
    return mean, spread, worst, monotonic


def print_words(estimator):
    lower, upper, hyst = estimator.table
    print(f"  decision taps [track][lane][k = -1, 0, 1]: {estimator.taps.tolist()}")
    print(f"  weights: {estimator.weights}")
    print(f"  LOWER: {lower.tolist()}")
    print(f"  UPPER: {upper.tolist()}")
    print(f"  HYST: {hyst}")


def table_words(estimator, srtr):
    """The 55 threshold-table words of the dual-reader and SRTR estimators, by word index."""
    lower, upper, hyst = estimator.table
    words = []
    for b in range(NUM_BINS):
        words += [int(lower[b]), int(upper[b])]
    words.append(hyst)
    for track in range(2):
        for lane in range(2):
            taps = estimator.taps[track][lane]
            words.append(sum((int(taps[k]) & 0x1F) << (8 * k) for k in range(3)))
    w = estimator.weights
    words.append((w["own_c"] & 0xFF) | (w["own_s"] & 0xFF) << 8)
    words.append((w["near_c"] & 0xFF) | (w["near_s"] & 0xFF) << 8 | (w["far_c"] & 0xFF) << 16 | (w["far_s"] & 0xFF) << 24)
    lower, _, hyst = srtr.table
    words.append(hyst)
    words += [int(lower[b]) for b in range(1, NUM_BINS)]
    return words


def write_words(path, seed):
    """Decision filters and weights from ideal sampling, thresholds of both modes from the front end's lanes."""
    options = ""
    if DESIGN_SNRS:
        options += " --design-snr " + " ".join(f"{snr:g}" for snr in DESIGN_SNRS)
    if DUAL_HYST_FRACTION != HYST_FRACTION:
        options += f" --hyst-fraction {DUAL_HYST_FRACTION:g}"
    estimator = Estimator(plant.MODE_DUAL, outer_cancelled, np.random.default_rng([seed, 1]), fe_lanes)
    srtr = Estimator(plant.MODE_SRTR, rounded_energy, np.random.default_rng([seed, 1]), fe_lanes)
    table = {
        "generated": f"Generated by dv/model/offset_study.py --write{options}, do not edit by hand",
        "seed": seed,
        "snr_db": DESIGN_SNRS or SNR_DB,
        "dual_hyst_fraction": DUAL_HYST_FRACTION,
        "words": [f"{word:08x}" for word in table_words(estimator, srtr)],
    }
    pathlib.Path(path).write_text(json.dumps(table, indent=1) + "\n")


def main(argv=None):
    global SNR_DB, DESIGN_SNRS, DUAL_HYST_FRACTION
    parser = argparse.ArgumentParser(description="offset-tracking settle rate per mode")
    parser.add_argument("--mode", choices=sorted(MODES), nargs="+", default=["dual", "srtr"])
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--snr", type=float, default=SNR_DB, help="SNR in dB of calibration and tracking")
    parser.add_argument("--sectors", action="store_true", help="restart the estimator at every step")
    parser.add_argument("--accuracy", action="store_true",
                        help="share of whole sectors, each from bin 0, whose final bin is the nearest bank")
    parser.add_argument("--words", action="store_true", help="print the designed estimator words")
    parser.add_argument("--write", metavar="PATH", help="write the table words of both modes as JSON and stop")
    parser.add_argument("--front-end", action="store_true",
                        help="calibrate and track on lanes from the fixed-point front end")
    parser.add_argument("--design-front-end", action="store_true",
                        help="design the decision filters and weights on the front end's lanes too")
    parser.add_argument("--design-snr", type=float, nargs="+", default=[], metavar="DB",
                        help="pool the threshold calibration over these SNRs")
    parser.add_argument("--hyst-fraction", type=float, default=HYST_FRACTION,
                        help="dual-reader HYST as a share of the median threshold step")
    parser.add_argument("--span", choices=sorted(SPANS), default="current",
                        help="bank span: the committed -0.2 to 2.7 nm, or both signs from -2.5 to 2.5 nm")
    parser.add_argument("--steps", action="append", default=None, metavar="LOW:HIGH",
                        help=f"offset range in nm that the steps are drawn from, repeated for more "
                        f"(default 0:{OFFSET_MAX:g}, give a negative one as --steps=-2.5:0)")
    parser.add_argument("--reach", type=int, default=None,
                        help="decision filter taps either side of the centre for the recommended estimator")
    parser.add_argument("--oracle", action="store_true",
                        help="written bits in place of the slicer decisions, for the recommended estimator")
    parser.add_argument("--design-offset", type=float, default=None,
                        help="offset in nm that the decision filters and weights are designed at")
    parser.add_argument("--candidate", default=None,
                        help="estimator taken as the recommended one of each mode studied, by its name")
    parser.add_argument("--relative-hyst", action="store_true",
                        help="give every bin a hysteresis of its own, the share of its own width")
    parser.add_argument("--ratio", action="store_true",
                        help="print the seven-window ratio and its spread at every bin centre")
    args = parser.parse_args(argv)
    global STEP_RANGES, DESIGN_OFFSET, RELATIVE_HYST
    set_span(args.span)
    RELATIVE_HYST = args.relative_hyst
    if args.design_offset is not None:
        DESIGN_OFFSET = args.design_offset
    if args.steps:
        STEP_RANGES = [tuple(float(v) for v in text.split(":")) for text in args.steps]
    if args.candidate:
        for key in args.mode:
            if args.candidate not in CANDIDATES[key]:
                print(f"no estimator '{args.candidate}' in mode {key}")
                return 1
            RECOMMENDED[key] = args.candidate
    overrides = {}
    if args.reach is not None:
        overrides["reach"] = args.reach
    if args.oracle:
        overrides["oracle"] = True
    DUAL_HYST_FRACTION = args.hyst_fraction
    SNR_DB = args.snr
    DESIGN_SNRS = args.design_snr
    if args.write:
        if args.span != "current" or overrides or args.candidate or RELATIVE_HYST:
            print("the table words hold the committed span and three decision taps per lane")
            return 1
        write_words(args.write, args.seed)
        return 0

    met = True
    ranges = ", ".join(f"{low:g} to {high:g} nm" for low, high in STEP_RANGES)
    print(f"{STEPS} steps in {ranges} held {STEP_COLUMNS} columns, SNR {SNR_DB:g} dB, {NUM_BINS} bins "
          f"from {BIN_CENTERS[0]:g} to {BIN_CENTERS[-1]:g} nm")
    if args.accuracy:
        print("mode  estimator                      steps nm     final bin nearest  within one")
    else:
        print("mode  estimator                      steps nm     within one bin from 2048  at 2048")
    for key in args.mode:
        results, estimators = study(key, args.seed, args.sectors, args.front_end, args.accuracy,
                                    args.design_front_end, overrides)
        for (name, (low, high)), (held, at_limit) in results.items():
            mark = "  recommended" if name == RECOMMENDED[key] else ""
            steps = f"{low:g}:{high:g}"
            if args.accuracy:
                print(f"{key:5s} {name:30s} {steps:12s} {held:17.3f}  {at_limit:10.3f}{mark}")
            else:
                print(f"{key:5s} {name:30s} {steps:12s} {held:24.3f}  {at_limit:7.3f}{mark}")
            if name == RECOMMENDED[key]:
                met = met and held >= TARGET_RATE
        if args.words:
            print_words(estimators[RECOMMENDED[key]])
        for (low, high), missed in estimators[RECOMMENDED[key]].missed.items():
            edges = np.linspace(low, high, 6)
            counts = np.histogram(missed, edges)[0]
            print(f"  missed steps in {low:g}:{high:g} nm by fifths of the range: {counts.tolist()}")
        if args.ratio:
            mean, spread, worst, monotonic = ratio_curve(estimators[RECOMMENDED[key]],
                                                        np.random.default_rng([args.seed, 5]))
            print(f"{key} seven-window ratio at {SNR_DB:g} dB, {'monotonic' if monotonic else 'not monotonic'}")
            print("  offset nm  ratio    spread bins  worst bins")
            for offset, value, deviation, peak in zip(BIN_CENTERS, mean, spread, worst):
                print(f"  {offset:9.3f}  {value:7.4f}  {deviation:11.2f}  {peak:10.2f}")
    if not args.accuracy:
        print(f"target {TARGET_RATE:.2f} within one bin from column 2048: {'met' if met else 'missed'}")
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
