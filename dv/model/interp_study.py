#!/usr/bin/env python3
"""Where the whole-chain error floor of dual-reader mode comes from: interpolator, tables or timing."""

import argparse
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
DESIGN_COLUMNS = 50000

# Catmull-Rom Farrow rows (powers of mu) over the taps z[m-1] .. z[m+2]
CATMULL_ROM = np.array([[0, 1, 0, 0], [-0.5, 0, 0.5, 0], [1, -2.5, 2, -0.5], [-0.5, 1.5, -1.5, 0.5]])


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
    c = [sum(rows[p][k] * samples[base + lo + k] for k in range(rows.shape[1])) for p in range(4)]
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


def sample_grid(islands):
    pitch = plant.BIT_PITCH / SAMPLES_PER_COLUMN
    return pitch, np.arange(int((islands["bits"].shape[1] - 8) * SAMPLES_PER_COLUMN)) * pitch


def least_squares_farrow(taps, seed=DESIGN_SEED):
    """Cubic Farrow rows over taps samples, fitted by least squares to the
    noiseless readback of random media at random fractions, both readers."""
    rng = np.random.default_rng(seed)
    islands = plant.media(DESIGN_COLUMNS, MODE, rng)
    pitch, grid = sample_grid(islands)
    lo = first_tap(taps)
    m = np.arange(16, len(grid) - 16)
    rows, target = [], []
    for head in HEADS:
        samples = plant.readback_at(islands, MODE, head, grid) * plant.ADC_GAIN
        mu = rng.random(len(m))
        target.append(plant.readback_at(islands, MODE, head, (m + mu) * pitch) * plant.ADC_GAIN)
        rows.append(np.stack([samples[m + lo + k] * mu**p for p in range(4) for k in range(taps)], axis=1))
    fit = np.linalg.lstsq(np.concatenate(rows), np.concatenate(target), rcond=None)[0]
    return fit.reshape(4, taps)


def alias_bound(mu, taps=12, seed=DESIGN_SEED):
    """Error power of the best fixed linear filter at one fraction, which no
    interpolator on the same samples can beat."""
    rng = np.random.default_rng(seed)
    islands = plant.media(DESIGN_COLUMNS, MODE, rng)
    pitch, grid = sample_grid(islands)
    samples = plant.readback_at(islands, MODE, 0.0, grid) * plant.ADC_GAIN
    m = np.arange(16, len(grid) - 16)
    target = plant.readback_at(islands, MODE, 0.0, (m + mu) * pitch) * plant.ADC_GAIN
    a = np.stack([samples[m + first_tap(taps) + k] for k in range(taps)], axis=1)
    fit = np.linalg.lstsq(a, target, rcond=None)[0]
    return float(np.mean((a @ fit - target) ** 2))


def band_limited_error(rows, cutoff, order=5, seed=DESIGN_SEED):
    """Interpolation error power when the readback first passes a Butterworth
    low-pass (cutoff in cycles per column), as an AFE filter ahead of the ADC
    would do. The readback is taken on a grid six times finer than the
    columns, so every ADC sample (every fifth point) and every column centre
    (every sixth) falls on it."""
    rng = np.random.default_rng(seed)
    islands = plant.media(DESIGN_COLUMNS // 2, MODE, rng)
    fine = plant.BIT_PITCH / 6 * np.arange((islands["bits"].shape[1] - 8) * 6)
    signal = plant.readback_at(islands, MODE, 0.0, fine) * plant.ADC_GAIN
    if cutoff is not None:
        b, a = scipy.signal.butter(order, cutoff / 3)
        signal = scipy.signal.lfilter(b, a, signal)
    columns = np.arange(64, len(fine) // 6 - 64)
    interpolated = farrow(rows, signal[::5], columns * 1.2)
    return float(np.mean((interpolated - signal[6 * columns]) ** 2))


def interpolated_training(rows):
    """design_tables.training_set on noisy ADC samples at 1.2 samples per
    column and 0.1% offset, interpolated to the column centres."""

    def training_set(mode, offset_nm, rng):
        islands = plant.media(design_tables.TRAIN_COLUMNS, mode, rng)
        columns = islands["bits"].shape[1]
        pitch = plant.BIT_PITCH / (SAMPLES_PER_COLUMN * (1 + FREQ_OFFSET))
        grid = pitch * (rng.random() + np.arange(int(columns * SAMPLES_PER_COLUMN) + 8))
        position = np.clip((np.arange(columns) * plant.BIT_PITCH - grid[0]) / pitch, 4, len(grid) - 6)
        sigma = 10 ** (-design_tables.SNR_DB / 20)
        lanes = []
        for head in (offset_nm, plant.TRACK_PITCH + offset_nm):
            adc = plant.readback_at(islands, mode, head, grid) + sigma * rng.standard_normal(len(grid))
            adc = np.clip(np.round(adc * plant.ADC_GAIN), -128, 127)
            lanes.append(np.clip(np.round(farrow(rows, adc, position)), -128, 127))
        return np.stack(lanes), 2 * plant.detected_bits(islands, mode) - 1

    return training_set


def dual_tables(rows):
    with swapped(design_tables, "training_set", interpolated_training(rows)):
        bins = design_tables.design_set(MODE, np.random.default_rng(design_tables.SEED))["bins"]
    return [b["float"] for b in bins]


def detect(x0, x1, erase, entries, columns):
    banks = [BANK] * model.num_segments(columns)
    start = model.init_state(plant.SYNC_PATTERN, False)
    hard, _ = plant.detect_sector(x0, x1, erase, columns, MODE, entries, banks, start)
    return hard[:, :2]


def noiseless(rows, entries, columns=16384, seed=11, shift_nm=0.0):
    """Errors and interpolation error power without noise, at the column
    centres (rows None) or interpolated from the 1.2 samples per column grid."""
    rng = np.random.default_rng(seed)
    data = rng.integers(0, 2, (2, columns))
    islands = plant.testbench_media(data, plant.PREAMBLE_LEN, plant.SYNC_PATTERN, 400, rng)
    centres = (plant.PREAMBLE_LEN + 16 + np.arange(columns)) * plant.BIT_PITCH
    pitch, grid = sample_grid(islands)
    lanes = []
    power = 0.0
    for head in HEADS:
        exact = plant.readback_at(islands, MODE, head, centres) * plant.ADC_GAIN
        if rows is None:
            lane = plant.readback_at(islands, MODE, head, centres + shift_nm) * plant.ADC_GAIN
        else:
            lane = farrow(rows, plant.readback_at(islands, MODE, head, grid) * plant.ADC_GAIN, centres / pitch)
        power += np.mean((lane - exact) ** 2) / 2
        lanes.append(np.concatenate([np.zeros(model.EQ_HIST), lane]))
    hard = detect(lanes[0], lanes[1], np.zeros(columns + model.EQ_HIST, dtype=bool), entries, columns)
    return int((hard != data.T).sum()), data.size, power


def synchronous(entries, snr, sectors=4, columns=16384):
    """Float BER on column-synchronous samples, as in the first comparison of
    make fxloss, leaving out the first 16 columns of each sector."""
    errors = bits = 0
    for sector in range(sectors):
        rng = np.random.default_rng(1000 * sector + int(10 * snr))
        data = rng.integers(0, 2, (2, columns))
        islands = plant.media(columns, MODE, rng, data)
        x0, x1 = (np.concatenate([np.zeros(model.EQ_HIST), lane]) for lane in plant.lanes(islands, MODE, 0.0, snr, rng))
        hard = detect(x0, x1, np.zeros(columns + model.EQ_HIST, dtype=bool), entries, columns)
        errors += int((hard[16:] != data.T[16:]).sum())
        bits += 2 * (columns - 16)
    return errors / bits


def chain_sector(snr, columns, seed):
    """plant.chain_sector that also returns the media."""
    rng = np.random.default_rng(seed)
    data = rng.integers(0, 2, (2, columns))
    islands = plant.testbench_media(data, plant.PREAMBLE_LEN, plant.SYNC_PATTERN, 400, rng)
    start = plant.START_LAG * plant.BIT_PITCH / (SAMPLES_PER_COLUMN * (1 + FREQ_OFFSET))
    afe = plant.afe_sector(islands, MODE, SAMPLES_PER_COLUMN, FREQ_OFFSET, 0.0, snr, rng, start_nm=start)
    return afe, data, islands, rng


def chain(rows, entries, snr, sectors, columns, ideal=False):
    """Float whole-chain BER with the given interpolator and tables. With
    ideal, the loop runs on the interpolator, but the equalizer gets the plant
    evaluated at the recovered instants plus ADC noise. Also returns the mean
    of the instants of each reader and their deviation from the column
    centres in nm."""
    errors = bits = 0
    offsets = []
    pitch = plant.BIT_PITCH / (SAMPLES_PER_COLUMN * (1 + FREQ_OFFSET))
    centres = (plant.PREAMBLE_LEN + 16 + np.arange(columns)) * plant.BIT_PITCH
    for sector in range(sectors):
        afe, data, islands, rng = chain_sector(snr, columns, 2000 + 1000 * sector + int(10 * snr))
        instants = []
        inner = farrow_scalar(rows)

        def recorded(z, flag, m, f):
            instants.append(m + f)
            return inner(z, flag, m, f)

        with swapped(plant, "cubic", recorded):
            fe = plant.float_frontend(afe, plant.testbench_config(MODE), MODE, columns)
        if not fe["sync_found"]:
            raise ValueError(f"sync mark missed at {snr} dB in sector {sector}")

        # Reader 0 and reader 1 alternate, one call each per instant
        position = plant.START_LAG * pitch + np.array(instants).reshape(-1, 2) * pitch
        k0 = fe["ks"] + 1
        offsets.append(position[k0 : k0 + columns] - centres[:, None])
        x0, x1 = fe["x0"], fe["x1"]
        if ideal:
            index = k0 + np.arange(-model.EQ_HIST, columns)
            sigma = 10 ** (-snr / 20)
            lanes = [plant.readback_at(islands, MODE, head, position[index, reader]) + sigma * rng.standard_normal(len(index))
                     for reader, head in enumerate(HEADS)]
            x0, x1 = (np.clip(np.round(lane * plant.ADC_GAIN), -128, 127) for lane in lanes)
        hard = detect(x0, x1, fe["erase"], entries, columns)
        erased = fe["erase"][model.EQ_HIST :]
        errors += int(np.where(erased, 0, (hard != data.T).sum(axis=1)).sum())
        bits += int(np.sum(~erased)) * 2
    offsets = np.concatenate(offsets)
    return errors / bits, offsets.mean(axis=0), float(offsets.std())


def main(argv=None):
    parser = argparse.ArgumentParser(description="sources of the dual-reader whole-chain error floor")
    parser.add_argument("--snr", type=float, nargs="+", default=[21, 23, 30])
    parser.add_argument("--sectors", type=int, default=2)
    parser.add_argument("--columns", type=int, default=16384)
    args = parser.parse_args(argv)

    # Interpolators and tables
    shipped = [b["float"] for b in design_tables.load()["sets"]["dual"]["bins"]]
    six = least_squares_farrow(6)
    print("least-squares cubic Farrow rows on z[m-2] .. z[m+3], mu^0 to mu^3:")
    for row in six:
        print("  " + " ".join(f"{v:+.4f}" for v in row))
    four = least_squares_farrow(4)
    print("designing dual-reader tables on interpolated samples", flush=True)
    retrained = {"catmull-rom": dual_tables(CATMULL_ROM), "ls6": dual_tables(six)}

    # Noiseless floor
    print("without noise, 32,768 bits: errors, interpolation error power (LSB^2)")
    print(f"  column centres: {noiseless(None, shipped)[0]}")
    for shift in (0.75, 1.5):
        print(f"  column centres moved {shift} nm: {noiseless(None, shipped, shift_nm=shift)[0]}")
    cases = [("catmull-rom", CATMULL_ROM, shipped), ("ls4", four, shipped), ("ls6", six, shipped),
             ("catmull-rom, retrained tables", CATMULL_ROM, retrained["catmull-rom"]),
             ("ls6, retrained tables", six, retrained["ls6"])]
    for name, rows, entries in cases:
        errors, _, power = noiseless(rows, entries)
        print(f"  {name}: {errors}, {power:.1f}", flush=True)
    for mu in (0.25, 0.5):
        print(f"  best 12-tap fixed filter at mu = {mu}: error power {alias_bound(mu):.1f}")

    print("column-synchronous samples at 23 dB, float BER")
    for name, entries in (("shipped tables", shipped), ("catmull-rom retrained", retrained["catmull-rom"]),
                          ("ls6 retrained", retrained["ls6"])):
        print(f"  {name}: {synchronous(entries, 23.0):.2e}", flush=True)

    print("interpolation error power (LSB^2) behind a fifth-order Butterworth low-pass")
    for cutoff in (None, 0.5, 0.45):
        label = "no filter" if cutoff is None else f"cutoff {cutoff} per column"
        print(f"  {label}: catmull-rom {band_limited_error(CATMULL_ROM, cutoff):.1f}, "
              f"ls6 {band_limited_error(six, cutoff):.1f}", flush=True)

    # Whole chain
    print(f"float whole chain, {args.sectors} sectors of {args.columns} columns, {FREQ_OFFSET:+.1%} offset")
    cases = [("catmull-rom", CATMULL_ROM, shipped, False),
             ("catmull-rom, retrained tables", CATMULL_ROM, retrained["catmull-rom"], False),
             ("ls6", six, shipped, False), ("ls6, retrained tables", six, retrained["ls6"], False),
             ("ideal samples at the recovered instants", CATMULL_ROM, shipped, True)]
    for name, rows, entries, ideal in cases:
        results = [chain(rows, entries, snr, args.sectors, args.columns, ideal) for snr in args.snr]
        rates = ", ".join(f"{snr:g} dB {ber:.2e}" for snr, (ber, _, _) in zip(args.snr, results))
        print(f"  {name}: {rates}", flush=True)
        if ideal:
            for snr, (_, mean, deviation) in zip(args.snr, results):
                print(f"  recovered instants at {snr:g} dB: mean {mean[0]:+.2f} nm (reader 0), {mean[1]:+.2f} nm (reader 1), "
                      f"deviation {deviation:.2f} nm from the column centres")
    return 0


if __name__ == "__main__":
    sys.exit(main())
