#!/usr/bin/env python3
"""Sources of the dual-reader whole-chain error floor, and the design of the Farrow rows."""

import argparse
import concurrent.futures
import contextlib
import pathlib
import sys

import numpy as np
import scipy.signal

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import design_tables  # noqa: E402
import srdc_float as plant  # noqa: E402
import srdc_model as model  # noqa: E402

MODE = plant.MODE_DUAL
HEADS = (0.0, plant.TRACK_PITCH)
SAMPLES_PER_COLUMN = plant.ADC_RATE / plant.column_rate(MODE)
FREQ_OFFSET = 0.001
BANK = 1
DESIGN_SEED = 5
# Data columns at the start of a sector left out of the error count
SKIP = 0
DESIGN_COLUMNS = 60000
STUDY_TRAIN_COLUMNS = 24000
OLD_BL_SHIFT = 6

# Farrow rows (powers of mu) over the taps z[m-1] .. z[m+2]
CATMULL_ROM = np.array([[0, 1, 0, 0], [-0.5, 0, 0.5, 0], [1, -2.5, 2, -0.5], [-0.5, 1.5, -1.5, 0.5]])
SHIPPED = np.vstack([[0, 64, 0, 0], model.FARROW_ROWS]) / 64


@contextlib.contextmanager
def swapped(module, name, value):
    saved = getattr(module, name)
    setattr(module, name, value)
    try:
        yield
    finally:
        setattr(module, name, saved)


def first_tap(taps):
    return -(taps // 2 - 1)


def farrow(rows, samples, position):
    """Cubic Farrow output at fractional sample positions, vectorized."""
    base = np.floor(position).astype(np.int64)
    frac = position - base
    lo = first_tap(rows.shape[1])
    index = np.clip(base[None, :] + lo + np.arange(rows.shape[1])[:, None], 0, len(samples) - 1)
    c = rows @ samples[index]
    return c[0] + frac * (c[1] + frac * (c[2] + frac * c[3]))


def farrow_scalar(rows):
    """The same interpolator in the call form of srdc_float.cubic."""
    lo = first_tap(rows.shape[1])

    def interpolate(z, flag, m, f):
        index = [m + lo + k for k in range(rows.shape[1])]
        taps = np.array([float(z[i]) if 0 <= i < len(z) else 0.0 for i in index])
        erased = any(bool(flag[i]) for i in index if 0 <= i < len(z))
        c = rows @ taps
        return c[0] + f * (c[1] + f * (c[2] + f * c[3])), erased

    return interpolate


def least_squares_farrow(taps, seed=DESIGN_SEED):
    """Cubic Farrow rows over taps samples, fitted by least squares to the
    noiseless readback of random dual-reader media at random fractions, with
    the mu^0 row held at the sample itself."""
    rng = np.random.default_rng(seed)
    islands = plant.media(DESIGN_COLUMNS, MODE, rng)
    pitch = plant.BIT_PITCH / SAMPLES_PER_COLUMN
    grid = np.arange(int((DESIGN_COLUMNS - 8) * SAMPLES_PER_COLUMN)) * pitch
    lo = first_tap(taps)
    m = np.arange(16, len(grid) - 16)
    rows, target = [], []
    for head in HEADS:
        samples = plant.readback_at(islands, MODE, head, grid)
        mu = rng.random(len(m))
        target.append(plant.readback_at(islands, MODE, head, (m + mu) * pitch) - samples[m])
        rows.append(np.stack([samples[m + lo + k] * mu**p for p in (1, 2, 3) for k in range(taps)], axis=1))
    fit = np.linalg.lstsq(np.concatenate(rows), np.concatenate(target), rcond=None)[0]
    unit = np.zeros(taps)
    unit[-lo] = 1.0
    return np.vstack([unit, fit.reshape(3, taps)])


def interpolation_error(rows, columns=20000, seed=9):
    """Mean square interpolation error in LSB at random fractions."""
    rng = np.random.default_rng(seed)
    islands = plant.media(columns, MODE, rng)
    pitch = plant.BIT_PITCH / SAMPLES_PER_COLUMN
    grid = np.arange(int((columns - 8) * SAMPLES_PER_COLUMN)) * pitch
    samples = plant.readback_at(islands, MODE, 0.0, grid) * plant.ADC_GAIN
    m = np.arange(16, len(grid) - 16)
    mu = rng.random(len(m))
    exact = plant.readback_at(islands, MODE, 0.0, (m + mu) * pitch) * plant.ADC_GAIN
    return float(np.mean((farrow(rows, samples, m + mu) - exact) ** 2))


# Plant variants


def gaussian_pulse(rate):
    """The unfiltered pulse in the table form of srdc_float.filtered_pulse."""
    half = int(np.ceil(5 * plant.SIGMA_X / plant.PULSE_STEP))
    x = np.arange(-half, half + 1) * plant.PULSE_STEP
    return x[0], np.exp(-(x**2) / (2 * plant.SIGMA_X**2))


def band_limited_pulse(rate):
    """The pulse behind an ideal zero-phase low-pass at the ADC's Nyquist
    frequency for dual-reader mode (0.6 cycles per column)."""
    half = 8192
    x = np.arange(-half, half) * plant.PULSE_STEP
    spectrum = np.fft.fft(np.fft.ifftshift(np.exp(-(x**2) / (2 * plant.SIGMA_X**2))))
    freq = np.fft.fftfreq(len(x), plant.PULSE_STEP) * plant.BIT_PITCH
    table = np.fft.fftshift(np.real(np.fft.ifft(np.where(np.abs(freq) < SAMPLES_PER_COLUMN / 2, spectrum, 0))))
    keep = np.nonzero(np.abs(table) > plant.PULSE_FLOOR)[0]
    return x[keep[0]], table[keep[0] : keep[-1] + 1]


PULSES = {"none": gaussian_pulse, "filter": plant.filtered_pulse, "brick": band_limited_pulse}


@contextlib.contextmanager
def plant_variant(case):
    """The plant of one study case: pulse, ADC gain and ADC range."""
    pulse = PULSES[case["pulse"]]
    table = pulse(plant.column_rate(MODE))
    saved = dict(plant._PULSES)
    plant._PULSES.clear()
    plant._PULSES[plant.column_rate(MODE)] = table
    limits = (-np.inf, np.inf) if not case["clip"] else plant.ADC_RANGE
    try:
        with swapped(plant, "ADC_GAIN", case["gain"]), swapped(plant, "ADC_RANGE", limits):
            yield
    finally:
        plant._PULSES.clear()
        plant._PULSES.update(saved)


# Lanes of one case


def lanes(case, snr, columns, rng, offset_nm=0.0):
    """Float front-end lanes (columns -8 .. L-1), erasure flags and written
    bits of one dual-reader sector on the case's plant.

    case["lanes"] is "recovered" (the loop's instants), "centred" (the same
    interpolator at the column centres, no loop jitter) or "plant" (the
    plant itself at the column centres plus ADC noise, no aliasing and no
    interpolation error either).
    """
    data = rng.integers(0, 2, (2, columns))
    islands = plant.testbench_media(data, plant.PREAMBLE_LEN, plant.SYNC_PATTERN, 400, rng)
    pitch = plant.BIT_PITCH / (SAMPLES_PER_COLUMN * (1 + FREQ_OFFSET))
    start = plant.START_LAG * pitch
    heads = [head + offset_nm for head in HEADS]
    centres = (plant.PREAMBLE_LEN + 16 + np.arange(-model.EQ_HIST, columns)) * plant.BIT_PITCH
    if case["lanes"] == "plant":
        sigma = 10 ** (-snr / 20)
        noise = [plant.plant_noise(len(centres), plant.BIT_PITCH, plant.column_rate(MODE), sigma, rng) for _ in heads]
        x = [plant.readback_at(islands, MODE, head, centres) + n for head, n in zip(heads, noise)]
        x = np.clip(np.round(np.array(x) * plant.ADC_GAIN), *plant.ADC_RANGE)
        erase = (x[0] <= -128) | (x[0] >= 127) | (x[1] <= -128) | (x[1] >= 127)
        return x[0], x[1], erase, data
    afe = plant.afe_sector(islands, MODE, SAMPLES_PER_COLUMN, FREQ_OFFSET, offset_nm, snr, rng, start_nm=start)
    cfg = dict(plant.testbench_config(MODE), bl_shift=case["baseline"])
    with swapped(plant, "cubic", farrow_scalar(case["rows"])):
        fe = plant.float_frontend(afe, cfg, MODE, columns)
    if not fe["sync_found"]:
        raise ValueError(f"sync mark missed at {snr} dB")
    if case["lanes"] == "recovered":
        return fe["x0"], fe["x1"], fe["erase"], data
    z, flag = plant.float_ingress(afe, cfg, MODE)
    position = (centres - start) / pitch
    lo = first_tap(case["rows"].shape[1])
    index = np.clip(np.floor(position).astype(np.int64)[None, :] + lo + np.arange(case["rows"].shape[1])[:, None], 0, z.shape[1] - 1)
    x0, x1 = (farrow(case["rows"], z[reader], position) for reader in range(2))
    erase = flag[0][index].any(axis=0) | flag[1][index].any(axis=0)
    return x0, x1, erase, data


def case_tables(case):
    """Float entry of bank BANK for the case, designed on centred plant
    samples or on the case's own lanes at the design SNR."""

    def training_set(mode, offset_nm, rng):
        x0, x1, erase, data = lanes(dict(case, lanes="plant" if case["tables"] == "centred" else case["lanes"]),
                                    design_tables.SNR_DB, STUDY_TRAIN_COLUMNS, rng, offset_nm)
        x = np.stack([x0, x1])[:, model.EQ_HIST :]
        usable = np.convolve(erase[model.EQ_HIST :], np.ones(2 * design_tables.EDGE + 1), mode="same") == 0
        return x, 2 * data - 1, usable

    rng = np.random.default_rng(design_tables.SEED)
    offset = design_tables.bin_offsets()[BANK]
    with swapped(design_tables, "training_set", training_set):
        design = design_tables.design_float(MODE, offset, rng)
    entry = design_tables.quantize_bin(design, design_tables.bin_scale(design), offset)["float"]
    return [entry] * (BANK + 1)


def chain_ber(case, entries, snr, sectors, columns):
    """BER and erased share of columns over the sectors that hold lock, and
    how many sectors lost it."""
    errors = bits = erased_columns = lost = 0
    for sector in range(sectors):
        rng = np.random.default_rng(2000 + 1000 * sector + int(10 * snr))
        x0, x1, erase, data = lanes(case, snr, columns, rng)
        banks = [BANK] * model.num_segments(columns)
        start = model.init_state(plant.SYNC_PATTERN, False)
        hard, _ = plant.detect_sector(x0, x1, erase, columns, MODE, entries, banks, start)
        erased = erase[model.EQ_HIST :]
        counts = np.where(erased, 0, (hard[:, :2] != data.T).sum(axis=1))
        counts[:SKIP] = 0
        erased = erased[SKIP:]
        if counts[: columns // 1024 * 1024].reshape(-1, 1024).sum(axis=1).max() > plant.LOCK_LOST * 2048:
            lost += 1
            continue
        errors += int(counts.sum())
        bits += int(np.sum(~erased)) * 2
        erased_columns += int(np.sum(erased))
    if not bits:
        return float("nan"), float("nan"), lost
    return errors / bits, erased_columns / ((columns - SKIP) * (sectors - lost)), lost


def rate_text(snr, result, erasures=False):
    ber, erased, lost = result
    text = f"{snr:g} dB {ber:.2e}"
    notes = [f"{erased:.2%} erased"] if erasures else []
    notes += [f"{lost} lost lock"] if lost else []
    return text + (f" ({', '.join(notes)})" if notes else "")


def cases(ls12):
    """The floor's sources removed one after another, then the shipped chain
    with one choice at a time undone."""
    old = {"pulse": "none", "gain": 48, "clip": True, "baseline": OLD_BL_SHIFT, "rows": CATMULL_ROM,
           "lanes": "recovered", "tables": "centred"}
    steps = [("before: no filter, gain 48, Catmull-Rom, tables on centred samples, bl_shift 6", old)]
    steps.append(("ADC clipping removed (no range limit)", dict(steps[-1][1], clip=False)))
    steps.append(("baseline wander removed (bl_shift 0)", dict(steps[-1][1], baseline=0)))
    steps.append(("tables designed on the recovered lanes", dict(steps[-1][1], tables="recovered")))
    steps.append(("interpolator error removed (12-tap least-squares Farrow)", dict(steps[-1][1], rows=ls12)))
    steps.append(("loop jitter removed (interpolated at the column centres)", dict(steps[-1][1], lanes="centred")))
    steps.append(("aliasing removed (plant at the column centres)", dict(steps[-1][1], lanes="plant")))
    shipped = {"pulse": "filter", "gain": plant.ADC_GAIN, "clip": True, "baseline": 0, "rows": SHIPPED,
               "lanes": "recovered", "tables": "recovered"}
    steps.append(("shipped: filter, gain 38, least-squares rows, tables on recovered lanes, bl_shift 0", shipped))
    steps.append(("shipped with Catmull-Rom rows", dict(shipped, rows=CATMULL_ROM)))
    steps.append(("shipped with tables designed on centred samples", dict(shipped, tables="centred")))
    steps.append(("shipped with bl_shift 6", dict(shipped, baseline=OLD_BL_SHIFT)))
    return steps


FILTERS = ["none", "butterworth:5:1.2", "butterworth:5:1.4", "bessel:5:0.9", "bessel:5:1.2", "bessel:5:1.6",
           "bessel:5:2.0"]


def analog_poles(kind, order):
    """Low-pass poles with the -3 dB point at 1 rad/s."""
    if kind == "bessel":
        return scipy.signal.bessel(order, 1, analog=True, norm="mag", output="zpk")[1]
    if kind == "butterworth":
        return scipy.signal.butter(order, 1, analog=True, output="zpk")[1]
    raise ValueError(f"unknown filter {kind}")


def use_plant(spec, noise, skip):
    """Filter (kind:order:cutoff GHz, or none), noise place and skipped
    columns for the rest of the process."""
    global SKIP
    SKIP = skip
    plant.NOISE_AT = noise
    plant._PULSES.clear()
    if spec != "none":
        kind, order, cutoff = spec.split(":")
        poles = 2 * np.pi * float(cutoff) * analog_poles(kind, int(order))
        plant.aaf_poles = lambda: poles


def noise_gain():
    """Noise at the converter per unit of noise in the column-rate band."""
    if plant.NOISE_AT == "converter":
        return 1.0
    step = plant.BIT_PITCH / SAMPLES_PER_COLUMN / plant.NOISE_OVERSAMPLE
    h, _ = plant.aaf_response(plant.column_rate(MODE), step)
    return float(np.sqrt(plant.BIT_PITCH / step * np.sum(h**2)))


def pooled(function, work, jobs):
    if jobs > 1:
        with concurrent.futures.ProcessPoolExecutor(max_workers=jobs) as pool:
            return list(pool.map(function, work))
    return [function(job) for job in work]


def sweep_filter(job):
    """Float whole-chain BER behind one filter, with its own least-squares
    rows and tables designed on its own recovered lanes."""
    spec, noise, skip, snrs, sectors, columns = job
    use_plant(spec, noise, skip)
    case = {"pulse": "none" if spec == "none" else "filter", "gain": plant.ADC_GAIN, "clip": True, "baseline": 0,
            "lanes": "recovered", "tables": "recovered"}
    with plant_variant(case):
        case["rows"] = least_squares_farrow(4)
        entries = case_tables(case)
        rates = [chain_ber(case, entries, snr, sectors, columns) for snr in snrs]
        power = interpolation_error(case["rows"])
    return rates, power, case["rows"], noise_gain()


def filter_sweep(args):
    print(f"float whole chain per filter, noise at the {args.noise}, {args.sectors} sectors of {args.columns} columns, "
          f"gain {plant.ADC_GAIN}, bl_shift 0: BER, interpolation error power of the fitted rows, noise at the "
          "converter per unit of noise in the column-rate band, and the rows of mu, mu^2 and mu^3 in 1/64")
    work = [(spec, args.noise, args.skip, args.snr, args.sectors, args.columns) for spec in args.filter_list]
    for spec, (rates, power, rows, gain) in zip(args.filter_list, pooled(sweep_filter, work, args.jobs)):
        text = ", ".join(rate_text(snr, result) for snr, result in zip(args.snr, rates))
        table = " / ".join(" ".join(f"{int(v)}" for v in np.round(row * 64)) for row in rows[1:])
        print(f"  {spec}: {text}, interpolation error {power:.1f} LSB^2, noise gain {gain:.2f}, rows {table}",
              flush=True)


def split_case(job):
    spec, noise, skip, case, snrs, sectors, columns = job
    use_plant(spec, noise, skip)
    entries = case_tables(case)
    return [chain_ber(case, entries, snr, sectors, columns) for snr in snrs]


def floor_split(args):
    """The floor's sources removed one after another behind one filter, on
    the shipped timing loop."""
    use_plant(args.split, args.noise, args.skip)
    chain = {"pulse": "filter", "gain": plant.ADC_GAIN, "clip": True, "baseline": 0, "rows": least_squares_farrow(4),
             "lanes": "recovered", "tables": "recovered"}
    steps = [("whole chain, four-tap least-squares rows, tables on the recovered lanes", chain)]
    steps.append(("interpolator error removed (12-tap least-squares Farrow)", dict(chain, rows=least_squares_farrow(12))))
    steps.append(("loop jitter removed (interpolated at the column centres)", dict(steps[-1][1], lanes="centred")))
    steps.append(("aliasing removed (plant at the column centres)", dict(steps[-1][1], lanes="plant")))
    print(f"float whole chain behind {args.split}, noise at the {args.noise}, {args.sectors} sectors of "
          f"{args.columns} columns, {FREQ_OFFSET:+.1%} offset, BER and erased share of columns")
    work = [(args.split, args.noise, args.skip, case, args.snr, args.sectors, args.columns) for _, case in steps]
    for (name, _), results in zip(steps, pooled(split_case, work, args.jobs)):
        rates = ", ".join(rate_text(snr, result, True) for snr, result in zip(args.snr, results))
        print(f"  {name}: {rates}", flush=True)


def main(argv=None):
    global SKIP

    parser = argparse.ArgumentParser(description="sources of the dual-reader whole-chain error floor")
    parser.add_argument("--design", action="store_true", help="print the four-tap Farrow rows in 1/64 and stop")
    parser.add_argument("--filters", action="store_true", help="compare filters ahead of the ADC and stop")
    parser.add_argument("--filter-list", nargs="+", default=FILTERS, help="filters as kind:order:cutoff GHz, or none")
    parser.add_argument("--split", metavar="FILTER", help="split the floor behind one filter and stop")
    parser.add_argument("--noise", choices=["converter", "reader"], default="converter",
                        help="where the plant's noise enters, behind or ahead of the filter")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--skip", type=int, default=SKIP, help="data columns at the sector start left out of the count")
    parser.add_argument("--snr", type=float, nargs="+", default=[22, 30])
    parser.add_argument("--sectors", type=int, default=2)
    parser.add_argument("--columns", type=int, default=16384)
    args = parser.parse_args(argv)
    if args.noise == "reader" and (args.split == "none" or args.filters and "none" in args.filter_list):
        parser.error("noise ahead of the filter needs a filter")
    plant.NOISE_AT = args.noise
    SKIP = args.skip
    if args.split:
        floor_split(args)
        return 0
    if args.filters:
        filter_sweep(args)
        return 0

    four = least_squares_farrow(4)
    if args.design:
        print("four-tap Farrow rows of mu, mu^2 and mu^3 over z[m-1] .. z[m+2], in 1/64:")
        for row in four[1:]:
            print("  " + " ".join(f"{int(v):4d}" for v in np.round(row * 64)))
        return 0

    print("interpolation error power in LSB^2 at random fractions, dual-reader, gain "
          f"{plant.ADC_GAIN}, without and with the AAF")
    ls12 = {}
    for pulse in ("none", "filter"):
        with plant_variant({"pulse": pulse, "gain": plant.ADC_GAIN, "clip": True}):
            ls12[pulse] = least_squares_farrow(12)
            print(f"  {pulse}: catmull-rom {interpolation_error(CATMULL_ROM):.2f}, shipped rows "
                  f"{interpolation_error(SHIPPED):.2f}, 12-tap least squares {interpolation_error(ls12[pulse]):.2f}",
                  flush=True)

    print(f"float whole chain, {args.sectors} sectors of {args.columns} columns, {FREQ_OFFSET:+.1%} offset, "
          "BER and erased share of columns")
    for name, case in cases(ls12["none"]):
        with plant_variant(case):
            entries = case_tables(case)
            results = [chain_ber(case, entries, snr, args.sectors, args.columns) for snr in args.snr]
        rates = ", ".join(rate_text(snr, result, True) for snr, result in zip(args.snr, results))
        print(f"  {name}: {rates}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
