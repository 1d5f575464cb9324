"""Floating-point plant, equalizer and detector of Suevite-RDC."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import srdc_model as model  # noqa: E402

# Plant geometry in nm
BIT_PITCH = 14.5
TRACK_PITCH = 14.5
PW50_ALONG = 19.8
PW50_ACROSS = 24.8
FWHM = 2.3548
SIGMA_X = PW50_ALONG / FWHM
SIGMA_Y = PW50_ACROSS / FWHM
FLUCTUATION = 0.05
ADC_GAIN = 48
PULSE_REACH = 3

MODE_CONV = 0
MODE_SRTR = 1
MODE_DUAL = 2

SEG_BODY = 1024
SEG_WARMUP = 64
BLOCK_LEN = 64
SOVA_WINDOW = 16
NUM_STATES = 16
SYNC_PATTERN = 0xA3C5
UNREACHABLE = 1e9
EXCLUDED = 1e15


def track_set(mode):
    """Tracks written around the detected ones, as (first, count)."""
    if mode == MODE_CONV:
        return -1, 3
    return -1, 4


def media(columns, mode, rng, data=None):
    """Random bits and island fluctuations of every written track.

    Rows run over tracks from track_set(mode)[0] upward. data, when given,
    holds the bits of the detected tracks (one row per track).
    """
    first, count = track_set(mode)
    bits = rng.integers(0, 2, (count, columns))
    if data is not None:
        data = np.atleast_2d(data)
        bits[-first : -first + len(data)] = data
    return {
        "first": first,
        "bits": bits,
        "amp": 1 + FLUCTUATION * rng.standard_normal((count, columns)),
        "dx": FLUCTUATION * BIT_PITCH * rng.standard_normal((count, columns)),
        "dy": FLUCTUATION * TRACK_PITCH * rng.standard_normal((count, columns)),
    }


def readback(islands, mode, reader_y, phase):
    """Noise-free reader output at x = i * Tx + phase for every column i."""
    bits = islands["bits"]
    count, columns = bits.shape
    level = (2 * bits - 1) * islands["amp"]
    out = np.zeros(columns)
    index = np.arange(columns)
    for row in range(count):
        track = islands["first"] + row
        stagger = BIT_PITCH / 2 if mode == MODE_SRTR and track % 2 else 0.0
        across = np.exp(-((reader_y - track * TRACK_PITCH - islands["dy"][row]) ** 2) / (2 * SIGMA_Y**2))
        weight = level[row] * across
        for lag in range(-PULSE_REACH, PULSE_REACH + 1):
            source = index - lag
            valid = (source >= 0) & (source < columns)
            src = np.clip(source, 0, columns - 1)
            dist = phase - (-lag * BIT_PITCH + stagger + islands["dx"][row][src])
            along = np.exp(-(dist**2) / (2 * SIGMA_X**2))
            out += np.where(valid, weight[src] * along, 0.0)
    return out


def lanes(islands, mode, offset_nm, snr_db, rng, quantize=True):
    """Column-synchronous lane samples of one sector, [2, columns].

    The samples are taken at the ideal instants, which is what the timing
    loop delivers once locked. Quantized lanes are ADC codes.
    """
    sigma = 10 ** (-snr_db / 20)
    if mode == MODE_DUAL:
        lane0 = readback(islands, mode, offset_nm, 0.0)
        lane1 = readback(islands, mode, TRACK_PITCH + offset_nm, 0.0)
    elif mode == MODE_SRTR:
        lane0 = readback(islands, mode, TRACK_PITCH / 2 + offset_nm, 0.0)
        lane1 = readback(islands, mode, TRACK_PITCH / 2 + offset_nm, BIT_PITCH / 2)
    else:
        lane0 = readback(islands, mode, offset_nm, 0.0)
        lane1 = np.zeros_like(lane0)
    out = np.stack([lane0, lane1])
    out = out + sigma * rng.standard_normal(out.shape)
    if mode == MODE_CONV:
        out[1] = 0
    if quantize:
        out = np.clip(np.round(out * ADC_GAIN), -128, 127)
    else:
        out = out * ADC_GAIN
    return out


def detected_bits(islands, mode):
    first = islands["first"]
    tracks = 1 if mode == MODE_CONV else 2
    return islands["bits"][-first : -first + tracks]


def readback_at(islands, mode, reader_y, positions):
    """Noise-free reader output at arbitrary along-track positions (nm)."""
    bits = islands["bits"]
    count, columns = bits.shape
    level = (2 * bits - 1) * islands["amp"]
    positions = np.asarray(positions, dtype=float)
    nearest = np.round(positions / BIT_PITCH).astype(np.int64)
    out = np.zeros(len(positions))
    for row in range(count):
        track = islands["first"] + row
        stagger = BIT_PITCH / 2 if mode == MODE_SRTR and track % 2 else 0.0
        across = np.exp(-((reader_y - track * TRACK_PITCH - islands["dy"][row]) ** 2) / (2 * SIGMA_Y**2))
        weight = level[row] * across
        for lag in range(-PULSE_REACH - 1, PULSE_REACH + 1):
            source = nearest + lag
            valid = (source >= 0) & (source < columns)
            src = np.clip(source, 0, columns - 1)
            dist = positions - (src * BIT_PITCH + stagger + islands["dx"][row][src])
            along = np.exp(-(dist**2) / (2 * SIGMA_X**2))
            out += np.where(valid, weight[src] * along, 0.0)
    return out


def sector_bits(data, preamble_len, sync_pattern, trailing, rng):
    """Written bits of the detected tracks: preamble, sync mark, data and a
    random run after the sector."""
    tracks = len(data)
    preamble = np.array([[1, 1, 0, 0][i % 4] for i in range(preamble_len)])
    mark = np.array([(sync_pattern >> (15 - i)) & 1 for i in range(16)])
    head = np.tile(np.concatenate([preamble, mark]), (tracks, 1))
    return np.concatenate([head, np.asarray(data), rng.integers(0, 2, (tracks, trailing))], axis=1)


def afe_sector(islands, mode, adc_per_column, freq_offset, offset_nm, snr_db, rng, start_nm=0.0):
    """ADC samples of both readers, [2, clocks, 4], from a free-running
    converter that takes adc_per_column * (1 + freq_offset) samples per
    column, starting at start_nm along the track."""
    columns = islands["bits"].shape[1]
    pitch = BIT_PITCH / (adc_per_column * (1 + freq_offset))
    count = int((columns * BIT_PITCH - start_nm) / pitch) // 4 * 4
    positions = start_nm + pitch * np.arange(count)
    sigma = 10 ** (-snr_db / 20)
    if mode == MODE_DUAL:
        heads = [offset_nm, TRACK_PITCH + offset_nm]
    elif mode == MODE_SRTR:
        heads = [TRACK_PITCH / 2 + offset_nm, None]
    else:
        heads = [offset_nm, None]
    out = np.zeros((2, count))
    for reader, y in enumerate(heads):
        signal = readback_at(islands, mode, y, positions) if y is not None else np.zeros(count)
        out[reader] = signal + sigma * rng.standard_normal(count)
    adc = np.clip(np.round(out * ADC_GAIN), -128, 127).astype(np.int64)
    return adc.reshape(2, -1, 4)


# Equalizer


def equalize(x0, x1, coef):
    """Floating-point equalizer, same tap order and history as the fixed-point one.

    x0 and x1 hold columns -8 .. L-1 and the result holds columns 0 .. L-1.
    coef is [2][2][12] in output units per lane unit.
    """
    coef = np.asarray(coef, dtype=float)
    length = len(x0) - 8
    lanes_in = [np.asarray(x0, dtype=float), np.asarray(x1, dtype=float)]
    y = np.zeros((2, length))
    for track in range(2):
        for lane in range(2):
            padded = np.concatenate([lanes_in[lane], np.zeros(6)])
            for k in range(12):
                y[track] += coef[track][lane][k] * padded[14 - k : 14 - k + length]
    return y


def lms_equalize(x0, x1, erase, length, conv, entries, seg_banks, init_state, step):
    """Floating-point equalizer with sign-sign LMS, one [2, steps] array per
    segment stream. Same slicer, update columns, delay and restarts as the
    fixed-point model, with step in output units per lane unit and column."""
    pad = 8 + 6 + 8
    lanes_in = np.zeros((2, length + 8 + pad))
    lanes_in[0, : length + 8] = np.asarray(x0, dtype=float)[: length + 8]
    lanes_in[1, : length + 8] = np.asarray(x1, dtype=float)[: length + 8]
    flags = np.zeros(length + 8 + pad, dtype=bool)
    flags[: length + 8] = np.asarray(erase, dtype=bool)[: length + 8]
    taps = np.arange(12)
    tracks = 1 if conv else 2
    outputs = []
    coef = None
    pending = {}
    beat = 0
    for seg in range((length + SEG_BODY - 1) // SEG_BODY):
        body_lo = SEG_BODY * seg
        body_hi = min(body_lo + SEG_BODY, length)
        warm_lo = body_lo - SEG_WARMUP if seg else body_lo
        tail_hi = min(body_lo + SEG_BODY + SEG_WARMUP, length)
        entry = entries[seg_banks[seg]]
        if seg == 0 or seg_banks[seg] != seg_banks[seg - 1]:
            coef = np.array(entry["coef"], dtype=float)
            pending = {}
        isi = model.slicer_isi(entry["target"], conv)
        h0 = [entry["target"][t]["h0"] for t in range(2)]
        state = init_state if seg == 0 else 0
        y = np.zeros((2, tail_hi - warm_lo))
        for lo in range(warm_lo, tail_hi, 4):
            update = pending.pop(beat - model.LMS_DELAY, None)
            if update is not None:
                coef = coef - step * update
            ncol = min(4, tail_hi - lo)
            index = lo + np.arange(4)[None, :] + 6 - taps[:, None] + 8
            x = lanes_in[:, index]
            out = np.einsum("tlk,lki->ti", coef, x)
            y[:, lo - warm_lo : lo - warm_lo + ncol] = out[:, :ncol]
            sign_e = np.zeros((2, 4))
            for i in range(4):
                bits = [0, 0]
                for t in range(tracks):
                    z = out[t, i] - isi[t][state]
                    bits[t] = int(z >= 0)
                    sign_e[t, i] = np.sign(z - h0[t] * (2 * bits[t] - 1))
                state = ((state & 3) << 2) | (bits[1] << 1) | bits[0]
            if body_lo <= lo < body_hi and not flags[lo : lo + 20].any():
                live = np.arange(4) < ncol
                pending[beat] = np.einsum("ti,lki->tlk", sign_e * live, np.sign(x))
            beat += 1
        outputs.append(y)
    return outputs


# Detector


def ideal_table(targets):
    table = []
    for track in range(2):
        tap = targets[track]
        own = model.LEVELS[track]
        other = model.LEVELS[1 - track]
        table.append(tap["h0"] * own[0] + tap["h1"] * own[1] + tap["h2"] * own[2] + tap["g1"] * other[1] + tap["g2"] * other[2])
    return table


def acs(y0, y1, erase, first, conv, init_state, targets):
    """Same trellis and survivor-path noise prediction as the fixed-point ACS,
    with real metrics and no quantization."""
    y = [np.asarray(y0, dtype=float), np.asarray(y1, dtype=float)]
    erase = np.asarray(erase, dtype=bool)
    steps = len(y[0])
    ideal = ideal_table(targets)
    allowed = [0, 1] if conv else [0, 1, 2, 3]
    states = np.arange(NUM_STATES)
    pred = np.arange(4)[None, :] * 4 + (states[:, None] >> 2)
    real = np.array([s for s in states if not (s & 0b1010)]) if conv else states

    pm = np.zeros(NUM_STATES)
    if first:
        pm[:] = UNREACHABLE
        pm[init_state] = 0.0
    noise1 = np.zeros((2, NUM_STATES))
    noise2 = np.zeros((2, NUM_STATES))
    dec = np.zeros((steps, NUM_STATES), dtype=np.int64)
    rdec = np.zeros((steps, NUM_STATES), dtype=np.int64)
    dm = np.zeros((steps, NUM_STATES))
    best = np.zeros(steps, dtype=np.int64)

    for k in range(steps):
        bm = np.zeros((NUM_STATES, 4))
        err = []
        for track in range(2):
            tap = targets[track]
            e = y[track][k] - ideal[track]
            res = e - tap["p1"] * noise1[track][pred] - tap["p2"] * noise2[track][pred]
            if track == 0 or not conv:
                bm += res * res
            err.append(e)
        if erase[k]:
            bm[:] = 0
            err = [np.zeros_like(e) for e in err]
        cand = pm[pred] + bm
        cand[:, [x for x in range(4) if x not in allowed]] = EXCLUDED
        order = np.argsort(cand, axis=1, kind="stable")
        dec[k] = order[:, 0]
        rdec[k] = order[:, 1]
        win = cand[states, dec[k]]
        dm[k] = cand[states, rdec[k]] - win
        pred_state = pred[states, dec[k]]
        for track in range(2):
            noise2[track] = noise1[track][pred_state]
            noise1[track] = err[track][states, dec[k]]
        pm = win - win.min()
        best[k] = real[np.argmin(pm[real])]
    return {"dec": dec, "rdec": rdec, "dm": dm, "best": best}


def soft_output(acs_out, steps, first):
    """ML bits and reliabilities of the body steps, by the same block traceback
    and 16-column SOVA window as the fixed-point model."""
    dec = acs_out["dec"]
    rdec = acs_out["rdec"]
    dm = acs_out["dm"]
    bits = np.zeros((steps, 2), dtype=np.int64)
    rel = np.full((steps, 2), np.inf)
    for low in range(0, steps, BLOCK_LEN):
        high = min(low + BLOCK_LEN, steps) - 1
        end = min(low + 2 * BLOCK_LEN, steps) - 1
        ml = {}
        state = int(acs_out["best"][end])
        for m in range(end, low - 1, -1):
            ml[m] = state
            state = (int(dec[m, state]) << 2) | (state >> 2)
        for c in range(low, high + 1):
            bits[c] = [ml[c] & 1, (ml[c] >> 1) & 1]
        for m in range(low + 1, min(high + SOVA_WINDOW, end) + 1):
            s = ml[m]
            delta = dm[m, s]
            comp = (int(rdec[m, s]) << 2) | (s >> 2)
            for c in range(m - 1, max(low, m - SOVA_WINDOW) - 1, -1):
                if c <= high:
                    diff = comp ^ ml[c]
                    for track in range(2):
                        if (diff >> track) & 1:
                            rel[c, track] = min(rel[c, track], delta)
                comp = (int(dec[c, comp]) << 2) | (comp >> 2)
    start = 0 if first else SEG_WARMUP
    count = min(SEG_BODY, steps - start)
    return bits[start : start + count], rel[start : start + count]


def detect_sector(x0, x1, erase, length, mode, entries, seg_banks, init_state, lms_step=None):
    """Hard decisions and reliabilities of a sector, [length, 2] each.

    Inputs are laid out as for the fixed-point model (columns -8 .. L-1).
    entries hold float coefficients and targets, with the predictor taps as
    plain fractions. lms_step turns on sign-sign LMS with that step.
    """
    conv = mode == MODE_CONV
    x0 = np.asarray(x0, dtype=float)[: length + 8]
    x1 = np.zeros_like(x0) if conv else np.asarray(x1, dtype=float)[: length + 8]
    adapted = None
    if lms_step is not None:
        adapted = lms_equalize(x0, x1, erase, length, conv, entries, seg_banks, init_state, lms_step)
    erase = np.asarray(erase, dtype=bool)[8 : length + 8]
    bits = np.zeros((length, 2), dtype=np.int64)
    rel = np.zeros((length, 2))
    equalized = {}
    for seg in range((length + SEG_BODY - 1) // SEG_BODY):
        entry = entries[seg_banks[seg]]
        if seg_banks[seg] not in equalized:
            equalized[seg_banks[seg]] = equalize(x0, x1, entry["coef"])
        y = equalized[seg_banks[seg]]
        body_lo = SEG_BODY * seg
        lo = body_lo - SEG_WARMUP if seg else 0
        hi = min(body_lo + SEG_BODY + SEG_WARMUP, length)
        first = seg == 0
        if adapted is not None:
            y = np.zeros((2, length))
            y[:, lo:hi] = adapted[seg]
        result = acs(y[0][lo:hi], y[1][lo:hi], erase[lo:hi], first, conv, init_state if first else 0, entry["target"])
        seg_bits, seg_rel = soft_output(result, hi - lo, first)
        bits[body_lo : body_lo + len(seg_bits)] = seg_bits
        rel[body_lo : body_lo + len(seg_bits)] = seg_rel
    if conv:
        bits[:, 1] = 0
    return bits, rel


# Fixed-point loss


def ber_point(mode, snr_db, columns, seed, tables, bank):
    """Bit error rates of the bit-exact and floating-point detectors on the
    same plant samples, one sector of the given length."""
    rng = np.random.default_rng(seed)
    name = {MODE_CONV: "conv", MODE_SRTR: "srtr", MODE_DUAL: "dual"}[mode]
    bins = tables["sets"][name]["bins"]
    sync = SYNC_PATTERN
    tracks = 1 if mode == MODE_CONV else 2
    data = rng.integers(0, 2, (tracks, columns + 8))
    data[:, :8] = [(sync >> (7 - i)) & 1 for i in range(8)]
    islands = media(columns + 8, mode, rng, data)
    x = lanes(islands, mode, 0.0, snr_db, rng)
    erase = np.zeros(columns + 8, dtype=bool)
    banks = [bank] * ((columns + SEG_BODY - 1) // SEG_BODY)
    truth = data[:, 8:].T
    fixed = model.detect_sector(x[0], x[1], erase, columns, mode, bins, banks, sync, 0)
    real, _ = detect_sector(x[0], x[1], erase, columns, mode, [b["float"] for b in bins], banks, model.init_state(sync, mode == MODE_CONV))
    fixed_errors = int(np.sum((fixed[:, :tracks] >> 7) != truth))
    real_errors = int(np.sum(real[:, :tracks] != truth))
    return fixed_errors, real_errors, columns * tracks


def snr_at(snrs, bers, level):
    """SNR where the BER curve crosses level, by log-linear interpolation."""
    logs = np.log10(np.maximum(bers, 1e-9))
    for i in range(len(snrs) - 1):
        if logs[i] >= np.log10(level) > logs[i + 1]:
            t = (logs[i] - np.log10(level)) / (logs[i] - logs[i + 1])
            return snrs[i] + t * (snrs[i + 1] - snrs[i])
    return None


def main(argv=None):
    # design_tables imports this module, so it is loaded here
    import design_tables

    parser = argparse.ArgumentParser(description="fixed-point loss of the detector")
    parser.add_argument("--mode", type=int, default=MODE_DUAL)
    parser.add_argument("--snr", type=float, nargs="+", default=[20, 21, 22, 23, 24, 25])
    parser.add_argument("--columns", type=int, default=16384)
    parser.add_argument("--sectors", type=int, default=8)
    parser.add_argument("--bank", type=int, default=1)
    parser.add_argument("--target", type=float, default=1e-3)
    args = parser.parse_args(argv)

    tables = design_tables.load()
    fixed_ber = []
    real_ber = []
    print("snr_db  fixed_ber  float_ber  bits")
    for snr in args.snr:
        counts = np.zeros(3, dtype=np.int64)
        for sector in range(args.sectors):
            counts += ber_point(args.mode, snr, args.columns, 1000 * sector + int(10 * snr), tables, args.bank)
        fixed_ber.append(counts[0] / counts[2])
        real_ber.append(counts[1] / counts[2])
        print(f"{snr:6.2f}  {fixed_ber[-1]:.3e}  {real_ber[-1]:.3e}  {counts[2]}")

    fixed_snr = snr_at(args.snr, fixed_ber, args.target)
    real_snr = snr_at(args.snr, real_ber, args.target)
    if fixed_snr is None or real_snr is None:
        print(f"BER {args.target:g} is not crossed inside the SNR range")
        return 1
    loss = fixed_snr - real_snr
    print(f"SNR at BER {args.target:g}: fixed {fixed_snr:.2f} dB, float {real_snr:.2f} dB, loss {loss:.2f} dB")
    return 0 if loss <= 0.3 else 1


if __name__ == "__main__":
    raise SystemExit(main())
