"""Floating-point plant, front end, equalizer and detector of Suevite-RDC."""

import argparse
import concurrent.futures
import pathlib
import sys

import numpy as np
import scipy.signal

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
ADC_GAIN = 38
ADC_RANGE = (-128, 127)
PULSE_REACH = 3

# Anti-aliasing filter ahead of the ADC: Bessel low-pass in time, one
# setting for every mode. The filtered pulse is tabulated along the track on a
# grid of PULSE_STEP nm, and the filter's delay at DC is left out.
AAF_ORDER = 5
AAF_CUTOFF_GHZ = 1.6
# Bessel poles with the -3 dB point at 1 rad/s
BESSEL_POLES = {
    4: (-0.99520876 + 1.25710574j, -0.99520876 - 1.25710574j, -1.37006783 + 0.41024972j, -1.37006783 - 0.41024972j),
    5: (-0.95767655 + 1.47112432j, -0.95767655 - 1.47112432j, -1.38087733 + 0.71790959j, -1.38087733 - 0.71790959j,
        -1.50231627),
}
PULSE_STEP = 0.05
PULSE_FLOOR = 1e-4

# Where the plant's white noise enters: at the converter behind the filter,
# or at the reader and preamplifier ahead of it. Reader noise is drawn on a
# grid NOISE_OVERSAMPLE times finer than the samples it ends up in and has
# the power of 10^(-SNR/10) in the band up to half the column rate.
NOISE_AT = "converter"
NOISE_OVERSAMPLE = 8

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


def aaf_poles():
    """Poles of the filter in rad/ns."""
    return 2 * np.pi * AAF_CUTOFF_GHZ * np.array(BESSEL_POLES[AAF_ORDER])


def aaf_response(rate, step=PULSE_STEP):
    """Impulse response of the filter in nm of track at rate G columns/s,
    sampled every step nm and scaled so that its sum is one at DC, and its
    delay at DC in nm."""
    speed = BIT_PITCH * rate
    poles = aaf_poles()
    residues = np.array([1 / np.prod(np.delete(p - poles, k)) for k, p in enumerate(poles)])
    slowest = -poles.real.max()
    length = int(np.log(1 / PULSE_FLOOR) / slowest * speed / step) + 1
    t = (np.arange(length) + 0.5) * step / speed
    h = np.real(np.exp(np.outer(t, poles)) @ residues)
    return h / h.sum(), float(np.sum(-1 / poles).real) * speed


_PULSES = {}


def filtered_pulse(rate):
    """Along-track pulse behind the filter as (first position nm, table).
    Entry i is the response at first + i * PULSE_STEP nm from the island."""
    if rate not in _PULSES:
        h, delay = aaf_response(rate)
        half = int(np.ceil(5 * SIGMA_X / PULSE_STEP))
        x = np.arange(-half, half + 1) * PULSE_STEP
        table = np.convolve(np.exp(-(x**2) / (2 * SIGMA_X**2)), h)
        first = x[0] - np.round(delay / PULSE_STEP) * PULSE_STEP
        keep = np.nonzero(np.abs(table) > PULSE_FLOOR)[0]
        table = table[keep[0] : keep[-1] + 1]
        first += keep[0] * PULSE_STEP
        _PULSES[rate] = (first, table)
    return _PULSES[rate]


def along_track(dist, rate):
    """Filtered pulse at distances dist nm, by linear interpolation of the table."""
    first, table = filtered_pulse(rate)
    position = (dist - first) / PULSE_STEP
    index = np.floor(position).astype(np.int64)
    frac = position - index
    inside = (index >= 0) & (index < len(table) - 1)
    index = np.clip(index, 0, len(table) - 2)
    return np.where(inside, table[index] * (1 - frac) + table[index + 1] * frac, 0.0)


def pulse_lags(rate):
    """Column lags from the island that the filtered pulse reaches, as a range."""
    first, table = filtered_pulse(rate)
    last = first + (len(table) - 1) * PULSE_STEP
    return range(int(np.floor(first / BIT_PITCH)) - 1, int(np.ceil(last / BIT_PITCH)) + 2)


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


def set_noise(place):
    global NOISE_AT
    NOISE_AT = place


def plant_noise(count, pitch, rate, sigma, rng):
    """Noise of count samples pitch nm apart at rate G columns/s."""
    if NOISE_AT == "converter":
        return sigma * rng.standard_normal(count)
    step = pitch / NOISE_OVERSAMPLE
    h, _ = aaf_response(rate, step)
    white = sigma * np.sqrt(BIT_PITCH / step) * rng.standard_normal(count * NOISE_OVERSAMPLE + len(h) - 1)
    return scipy.signal.fftconvolve(white, h, mode="valid")[::NOISE_OVERSAMPLE][:count]


def readback(islands, mode, reader_y, phase):
    """Noise-free filtered reader output at x = i * Tx + phase for every column i."""
    columns = islands["bits"].shape[1]
    return readback_at(islands, mode, reader_y, np.arange(columns) * BIT_PITCH + phase)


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
        out = np.clip(np.round(out * ADC_GAIN), *ADC_RANGE)
    else:
        out = out * ADC_GAIN
    return out


def detected_bits(islands, mode):
    first = islands["first"]
    tracks = 1 if mode == MODE_CONV else 2
    return islands["bits"][-first : -first + tracks]


def readback_at(islands, mode, reader_y, positions):
    """Noise-free filtered reader output at arbitrary along-track positions (nm)."""
    bits = islands["bits"]
    count, columns = bits.shape
    level = (2 * bits - 1) * islands["amp"]
    rate = column_rate(mode)
    positions = np.asarray(positions, dtype=float)
    nearest = np.floor(positions / BIT_PITCH).astype(np.int64)
    out = np.zeros(len(positions))
    for row in range(count):
        track = islands["first"] + row
        stagger = BIT_PITCH / 2 if mode == MODE_SRTR and track % 2 else 0.0
        across = np.exp(-((reader_y - track * TRACK_PITCH - islands["dy"][row]) ** 2) / (2 * SIGMA_Y**2))
        weight = level[row] * across
        for lag in pulse_lags(rate):
            source = nearest - lag
            valid = (source >= 0) & (source < columns)
            src = np.clip(source, 0, columns - 1)
            dist = positions - (src * BIT_PITCH + stagger + islands["dx"][row][src])
            out += np.where(valid, weight[src] * along_track(dist, rate), 0.0)
    return out


def sector_bits(data, preamble_len, sync_pattern, trailing, rng):
    """Written bits of the detected tracks: preamble, sync mark, data and a
    random run after the sector."""
    tracks = len(data)
    preamble = np.array([[1, 1, 0, 0][i % 4] for i in range(preamble_len)])
    mark = np.array([(sync_pattern >> (15 - i)) & 1 for i in range(16)])
    head = np.tile(np.concatenate([preamble, mark]), (tracks, 1))
    return np.concatenate([head, np.asarray(data), rng.integers(0, 2, (tracks, trailing))], axis=1)


def testbench_media(data, preamble_len, sync_pattern, trailing, rng):
    """Media as the top-level testbench writes it: tracks -1 to 2, preamble
    and mark on every track, data on the detected tracks and random bits on
    the others."""
    columns = np.asarray(data).shape[1]
    head = sector_bits(np.zeros((4, 0), dtype=np.int64), preamble_len, sync_pattern, 0, rng)
    body = rng.integers(0, 2, (4, columns))
    body[1 : 1 + len(data)] = data
    bits = np.concatenate([head, body, rng.integers(0, 2, (4, trailing))], axis=1)
    return {
        "first": -1,
        "bits": bits,
        "amp": 1 + FLUCTUATION * rng.standard_normal(bits.shape),
        "dx": FLUCTUATION * BIT_PITCH * rng.standard_normal(bits.shape),
        "dy": FLUCTUATION * TRACK_PITCH * rng.standard_normal(bits.shape),
    }


def converter_input(islands, mode, heads, adc_per_column, freq_offset, snr_db, rng, start_nm=0.0):
    """Noisy readback of both readers at the converter, [2, samples], in units
    of one island's peak, and the sample pitch in nm. heads holds each
    reader's cross-track position, or None for a reader with noise alone."""
    columns = islands["bits"].shape[1]
    pitch = BIT_PITCH / (adc_per_column * (1 + freq_offset))
    count = int((columns * BIT_PITCH - start_nm) / pitch) // 4 * 4
    positions = start_nm + pitch * np.arange(count)
    sigma = 10 ** (-snr_db / 20)
    out = np.zeros((2, count))
    for reader, y in enumerate(heads):
        signal = readback_at(islands, mode, y, positions) if y is not None else np.zeros(count)
        out[reader] = signal + plant_noise(count, pitch, column_rate(mode), sigma, rng)
    return out, pitch


def afe_sector(islands, mode, adc_per_column, freq_offset, offset_nm, snr_db, rng, start_nm=0.0):
    """ADC samples of both readers, [2, clocks, 4], from a free-running
    converter that takes adc_per_column * (1 + freq_offset) samples per
    column, starting at start_nm along the track."""
    if mode == MODE_DUAL:
        heads = [offset_nm, TRACK_PITCH + offset_nm]
    elif mode == MODE_SRTR:
        heads = [TRACK_PITCH / 2 + offset_nm, None]
    else:
        heads = [offset_nm, None]
    out, _ = converter_input(islands, mode, heads, adc_per_column, freq_offset, snr_db, rng, start_nm)
    adc = np.clip(np.round(out * ADC_GAIN), *ADC_RANGE).astype(np.int64)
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


# Front end

# Stages of the front end that can run bit-exact inside the float one
FE_STAGES = ("ingress", "interp", "loop")


def float_ingress(afe, cfg, mode):
    """Baseline and gain loops and MR asymmetry in floating point, with the
    same slicer, loop delay and freeze as the fixed-point ingress. Returns z
    and the erasure flags of both readers, [2, 4 * clocks]."""
    afe = np.asarray(afe, dtype=float)
    clocks = afe.shape[1]
    _, flag, frozen = model.ingress(afe.astype(np.int64), cfg, mode, 0)
    z = np.zeros((2, 4 * clocks))
    base = [0.0, 0.0]
    gain = [cfg["gain_init"] / 64.0] * 2
    pending_b = [[0.0] * model.INGRESS_DELAY for _ in range(2)]
    pending_g = [[0.0] * model.INGRESS_DELAY for _ in range(2)]
    asym = cfg["asym"] / 2.0**14
    for q in range(clocks):
        for reader in range(2):
            v = (afe[reader, q] - base[reader]) * gain[reader]
            out = v - asym * v * v
            z[reader, 4 * q : 4 * q + 4] = out
            d = np.where(out >= 0, 1.0, -1.0)
            err_b = float(np.sum(out - model.SLICE_LEVEL * d))
            err_g = float(np.sum(np.abs(out) - model.SLICE_LEVEL))
            step_b = err_b / 2.0 ** cfg["bl_shift"] if cfg["bl_shift"] else 0.0
            step_g = err_g / 2.0 ** (cfg["gain_shift"] + 6) if cfg["gain_shift"] else 0.0
            pending_b[reader].append(0.0 if frozen[q] else step_b)
            pending_g[reader].append(0.0 if frozen[q] else step_g)
            base[reader] += pending_b[reader].pop(0)
            gain[reader] = max(0.0, gain[reader] - pending_g[reader].pop(0))
    return z, flag


def cubic(z, flag, m, f):
    """Cubic Farrow sample at integer m plus fraction f (0 <= f < 1), with
    the rows of the fixed-point interpolator and no rounding."""
    size = len(z)
    taps = [m - 1, m, m + 1, m + 2]
    values = np.array([float(z[i]) if 0 <= i < size else 0.0 for i in taps])
    erased = any(bool(flag[i]) for i in taps if 0 <= i < size)
    c1, c2, c3 = np.asarray(model.FARROW_ROWS, dtype=float) @ values / 64
    return values[1] + f * (c1 + f * (c2 + f * c3)), erased


def float_frontend(afe, cfg, mode, length, fixed=()):
    """Timing recovery, sync search and columns of one sector in floating
    point, from sector clock 0 with the context valid at once.

    fixed names stages of FE_STAGES that run bit-exact instead. With all
    three the result matches model.frontend_sector. Returns the lane columns
    -8 .. L-1, their erasure flags and whether the mark was found.
    """
    mode = model.norm_mode(mode)
    srtr = mode == MODE_SRTR
    dual = mode == MODE_DUAL
    spc = 2 if srtr else 1
    if "ingress" in fixed:
        z, zflag, _ = model.ingress(afe, cfg, mode, 0)
    else:
        z, zflag = float_ingress(afe, cfg, mode)
    clocks = np.asarray(afe).shape[1]
    exact_interp = "interp" in fixed
    exact_loop = "loop" in fixed
    if exact_interp:
        z = np.clip(np.round(z), -128, 127).astype(np.int64)

    y = [[], []]
    f = [[], []]
    bits = []
    clock_of = []
    errors = {}
    frozen_at = {}
    phase = 0 if exact_loop else 0.0
    integ = 0 if exact_loop else 0.0
    freq = integ
    ks = None
    last = None
    win_lo = cfg["sync_win_start"]
    win_hi = win_lo + cfg["sync_win_len"]

    for q in range(clocks):
        if last is not None and len(y[0]) > last:
            break

        # Loop filter
        late = q - model.LOOP_DELAY
        frozen = late >= 0 and frozen_at[late]
        err = errors[late] if late >= 0 and not frozen else 0
        acq = late < cfg["acq_len"]
        hold = late < cfg["acq_len"]
        gear = 0 if late < 8 * cfg["acq_len"] else 1 if late < 32 * cfg["acq_len"] else 2
        wide = int(late < model.WIDE_GEAR_END * cfg["acq_len"])
        conv = int(mode == MODE_CONV)
        kp = max(0, cfg["acq_kp_shift"] - conv) if acq else max(0, min(15, cfg["trk_kp_shift"] + gear) - wide)
        ki = cfg["acq_ki_shift"] if acq else max(0, min(15, cfg["trk_ki_shift"] + 2 * gear) - 2 * wide)
        follow = late >= 0 and (acq or late == 0)
        coast = late >= 0 and frozen and not follow
        if exact_loop:
            prop = (err << 14) >> kp
            step = cfg["nco_step"] + (integ >> 8) + prop
            if follow:
                freq = integ
            elif coast:
                step = cfg["nco_step"] + (freq >> 8)
            elif late >= 0:
                freq += (integ + (prop << 8) - freq) >> model.FREQ_SHIFT
            step = min(model.PHASE_WRAP - 1, max(model.PHASE_ONE, step))
            if not hold:
                integ = min(model.INTEG_MAX, max(-model.INTEG_MAX - 1, integ + ((err << 16) >> ki)))
            step_samples = step / model.PHASE_ONE
        else:
            prop = err * 2.0 ** (-8 - kp)
            step_samples = cfg["nco_step"] / model.PHASE_ONE + integ + prop
            if follow:
                freq = integ
            elif coast:
                step_samples = cfg["nco_step"] / model.PHASE_ONE + freq
            elif late >= 0:
                freq += (integ + prop - freq) * 2.0**-model.FREQ_SHIFT
            step_samples = min(4.0, max(1.0, step_samples))
            if not hold:
                integ += err * 2.0 ** (-14 - ki)

        # Instants of this clock
        gated = mode == MODE_CONV and q >= cfg["acq_len"]
        total = 0.0
        frozen = False
        count = 0
        for j in range(4):
            if exact_loop:
                point = phase + j * step
                if point >= model.PHASE_WRAP:
                    break
                n = 4 * q + (point >> 22)
                frac = (point >> 14) & 255
            else:
                point = phase + j * step_samples
                if point >= 4.0:
                    break
                n = 4 * q + int(np.floor(point))
                frac = point - np.floor(point)
            count += 1
            if exact_interp:
                mu = frac if exact_loop else min(255, int(frac * 256))
                y0, f0 = model.interpolate(z[0], zflag[0], n, mu)
                t1 = mu + cfg["r1_phase"]
                y1, f1 = model.interpolate(z[1], zflag[1], n + (t1 >> 8), t1 & 255)
            else:
                position = frac / 256 if exact_loop else frac
                y0, f0 = cubic(z[0], zflag[0], n, position)
                t1 = position + cfg["r1_phase"] / 256
                y1, f1 = cubic(z[1], zflag[1], n + int(np.floor(t1)), t1 - np.floor(t1))
            k = len(y[0])
            y[0].append(y0)
            y[1].append(y1)
            f[0].append(f0)
            f[1].append(f1)
            bits.append(1 if y0 >= 0 else 0)
            clock_of.append(q)
            if k > 0:
                total += model.mm_error(y, k, dual, gated)
            frozen |= f0 or (dual and f1)

            # Sync-mark search
            if ks is None and win_lo <= n < win_hi:
                miss = (model.sync_word(bits, k, srtr) ^ cfg["sync_pattern"]) & cfg["sync_mask"]
                if bin(miss).count("1") <= cfg["sync_tol"]:
                    ks = k
                    last = ks + length if not srtr else ks + 2 * length + 1
        if exact_loop:
            phase = phase + count * step - model.PHASE_WRAP
            errors[q] = int(np.floor(total / 2)) if dual else int(np.floor(total))
        else:
            phase = phase + count * step_samples - 4.0
            errors[q] = total / 2 if dual else total
        frozen_at[q] = frozen

    if ks is None:
        return {"sync_found": False, "length": 0}
    if last is None or len(y[0]) <= last:
        raise ValueError("the stimulus ends inside the sector's extent")
    k0 = ks + spc
    columns = np.arange(-model.EQ_HIST, length)
    lanes = np.zeros((2, len(columns)))
    erase = np.zeros(len(columns), dtype=bool)
    for i, c in enumerate(columns):
        if srtr:
            index = [(0, k0 + 2 * c), (0, k0 + 2 * c + 1)]
        elif dual:
            index = [(0, k0 + c), (1, k0 + c)]
        else:
            index = [(0, k0 + c)]
        for lane, (reader, k) in enumerate(index):
            if k >= 0:
                lanes[lane, i] = y[reader][k]
                erase[i] |= f[reader][k]
    return {"sync_found": True, "ks": ks, "length": length, "x0": lanes[0], "x1": lanes[1], "erase": erase}


# Fixed-point loss


def ber_point(mode, snr_db, columns, seed, tables, bank):
    """Bit error rates of the bit-exact and floating-point detectors on the
    same plant samples, one sector of the given length, with the tables
    designed on centred samples."""
    rng = np.random.default_rng(seed)
    name = {MODE_CONV: "conv", MODE_SRTR: "srtr", MODE_DUAL: "dual"}[mode]
    bins = tables["centred_sets"][name]["bins"]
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


# Whole chain from ADC samples

CHAIN_STAGES = FE_STAGES + ("detector",)
CHAIN_SNR = [24, 28, 32, 36, 40]
ADC_RATE = 2.4
PREAMBLE_LEN = 256
START_LAG = 82
ACQ_LEN = 96
WINDOW_EARLY = 130
WINDOW_LATE = 24


def column_rate(mode):
    return 1.15 if mode == MODE_SRTR else 2.0


def testbench_config(mode):
    """Front-end settings of the top-level testbench for one mode."""
    samples_per_column = ADC_RATE / column_rate(mode)
    spc = 2 if mode == MODE_SRTR else 1
    centre = int((PREAMBLE_LEN + 15) * samples_per_column - START_LAG)
    start = max(64, centre - WINDOW_EARLY)
    cfg = dict(model.FE_RESET, **model.DET_RESET)
    cfg.update(bl_shift=0, gain_shift=0, acq_len=ACQ_LEN, preamble_len=PREAMBLE_LEN)
    cfg.update(nco_step=int(samples_per_column / spc * model.PHASE_ONE + 0.5))
    cfg.update(sync_win_start=start, sync_win_len=centre + WINDOW_LATE - start)
    return cfg


def chain_sector(mode, snr_db, columns, freq_offset, rng, offset_nm=0.0):
    """ADC samples of one sector on the testbench plant, starting START_LAG
    samples into the preamble, with the written data of the detected tracks."""
    tracks = 1 if mode == MODE_CONV else 2
    data = rng.integers(0, 2, (tracks, columns))
    islands = testbench_media(data, PREAMBLE_LEN, SYNC_PATTERN, 400, rng)
    samples_per_column = ADC_RATE / column_rate(mode)
    start = START_LAG * BIT_PITCH / (samples_per_column * (1 + freq_offset))
    afe = afe_sector(islands, mode, samples_per_column, freq_offset, offset_nm, snr_db, rng, start_nm=start)
    return afe, data


def chain_errors(afe, data, mode, bins, bank, fixed):
    """Bit errors per column of one sector through the front end, equalizer
    and detector, with the stages named in fixed run bit-exact, and the
    erased columns, whose errors are not counted (as at the top level).
    Returns None when the sync mark is missed."""
    cfg = testbench_config(mode)
    columns = data.shape[1]
    tracks = len(data)
    banks = [bank] * ((columns + SEG_BODY - 1) // SEG_BODY)
    if set(FE_STAGES) <= set(fixed):
        fe = model.frontend_sector(afe, cfg, mode, columns)
    else:
        fe = float_frontend(afe, cfg, mode, columns, fixed=[s for s in fixed if s in FE_STAGES])
    if not fe["sync_found"] or fe["length"] != columns:
        return None
    if "detector" in fixed:
        x0 = np.clip(np.round(fe["x0"]), -128, 127).astype(np.int64)
        x1 = np.clip(np.round(fe["x1"]), -128, 127).astype(np.int64)
        out = model.detect_sector(x0, x1, fe["erase"], columns, mode, bins, banks, SYNC_PATTERN, 0)
        hard = out[:, :tracks] >> 7
    else:
        start = model.init_state(SYNC_PATTERN, mode == MODE_CONV)
        hard, _ = detect_sector(fe["x0"], fe["x1"], fe["erase"], columns, mode, [b["float"] for b in bins], banks, start)
        hard = hard[:, :tracks]
    erased = np.asarray(fe["erase"][model.EQ_HIST :], dtype=bool)
    return np.where(erased, 0, (hard != data.T).sum(axis=1)), erased


def interpolation_floor(tables, bank, columns=8192, seed=11):
    """Dual-reader bit errors without noise: the readback taken exactly at
    the column centres, and the Farrow interpolator on a 1.2 samples per
    column grid at the same points, both through the float equalizer and
    detector."""
    rng = np.random.default_rng(seed)
    data = rng.integers(0, 2, (2, columns))
    islands = testbench_media(data, PREAMBLE_LEN, SYNC_PATTERN, 400, rng)
    entries = [b["float"] for b in tables["sets"]["dual"]["bins"]]
    centres = (PREAMBLE_LEN + 16 + np.arange(columns)) * BIT_PITCH
    pitch = BIT_PITCH / 1.2
    grid = np.arange(int(islands["bits"].shape[1] * 1.2)) * pitch
    heads = (0.0, TRACK_PITCH)
    rows = np.vstack([[0, 64, 0, 0], model.FARROW_ROWS]) / 64
    exact = [readback_at(islands, MODE_DUAL, y, centres) * ADC_GAIN for y in heads]
    interpolated = []
    for y in heads:
        samples = readback_at(islands, MODE_DUAL, y, grid) * ADC_GAIN
        position = centres / pitch
        base = np.floor(position).astype(np.int64)
        frac = position - base
        c = rows @ np.stack([samples[base + i] for i in (-1, 0, 1, 2)])
        interpolated.append(c[0] + frac * (c[1] + frac * (c[2] + frac * c[3])))
    start = model.init_state(SYNC_PATTERN, False)
    banks = [bank] * ((columns + SEG_BODY - 1) // SEG_BODY)
    errors = []
    for lanes_in in (exact, interpolated):
        x0, x1 = (np.concatenate([np.zeros(model.EQ_HIST), lane]) for lane in lanes_in)
        hard, _ = detect_sector(x0, x1, np.zeros(columns + model.EQ_HIST, dtype=bool), columns, MODE_DUAL, entries, banks, start)
        errors.append(int((hard[:, :2] != data.T).sum()))
    return errors[0], errors[1], data.size


def snr_at(snrs, bers, level):
    """SNR where the BER curve crosses level, by log-linear interpolation."""
    logs = np.log10(np.maximum(bers, 1e-9))
    for i in range(len(snrs) - 1):
        if logs[i] >= np.log10(level) > logs[i + 1]:
            t = (logs[i] - np.log10(level)) / (logs[i] - logs[i + 1])
            return snrs[i] + t * (snrs[i + 1] - snrs[i])
    return None


def loss_curve(name, snrs, point, targets):
    """BER table of the two sides and their SNRs at each target BER as
    (fixed, float), None where a curve does not cross it."""
    print(f"{name}")
    print("  snr_db  fixed_ber  float_ber  bits")
    fixed_ber = []
    real_ber = []
    for snr in snrs:
        fixed, real, bits = point(snr)
        fixed_ber.append(fixed / bits)
        real_ber.append(real / bits)
        print(f"  {snr:6.2f}  {fixed_ber[-1]:.3e}  {real_ber[-1]:.3e}  {bits}", flush=True)
    crossings = []
    for target in targets:
        fixed_snr = snr_at(snrs, fixed_ber, target)
        real_snr = snr_at(snrs, real_ber, target)
        if fixed_snr is None or real_snr is None:
            print(f"  BER {target:g} is not crossed inside the SNR range")
            crossings.append(None)
            continue
        crossings.append((fixed_snr, real_snr))
        print(f"  SNR at BER {target:g}: fixed {fixed_snr:.2f} dB, float {real_snr:.2f} dB, loss {fixed_snr - real_snr:.2f} dB")
    return crossings


def chain_sector_errors(job):
    """Errors of the two sides and the bits counted in one whole-chain sector."""
    mode, snr, columns, sector, tables, bank, freq_offset, fixed_side, float_side = job
    name = {MODE_CONV: "conv", MODE_SRTR: "srtr", MODE_DUAL: "dual"}[mode]
    bins = tables["sets"][name]["bins"]
    rng = np.random.default_rng(2000 + 1000 * sector + int(10 * snr))
    afe, data = chain_sector(mode, snr, columns, freq_offset, rng)
    results = [chain_errors(afe, data, mode, bins, bank, stages) for stages in (fixed_side, float_side)]
    if any(result is None for result in results):
        raise ValueError(f"sync mark missed at {snr} dB in sector {sector}")

    # Both sides see the same erasure flags, so both count the bits of the same columns
    counts = [int(errors.sum()) for errors, _ in results]
    return counts[0], counts[1], int(np.sum(~results[0][1])) * len(data)


def chain_point(mode, snr, columns, sectors, tables, bank, freq_offset, fixed_side, float_side, jobs=1, first=0):
    """Errors of two stage mixes on the same ADC samples, summed over
    sectors first .. first + sectors - 1."""
    work = [(mode, snr, columns, sector, tables, bank, freq_offset, tuple(fixed_side), tuple(float_side))
            for sector in range(first, first + sectors)]
    if jobs > 1:
        with concurrent.futures.ProcessPoolExecutor(max_workers=jobs, initializer=set_noise, initargs=(NOISE_AT,)) as pool:
            results = list(pool.map(chain_sector_errors, work))
    else:
        results = [chain_sector_errors(job) for job in work]
    return tuple(int(v) for v in np.sum(results, axis=0))


# A 1024-column block with this share of its bits in error has lost lock
LOCK_LOST = 0.25
# Bounds in standard deviations above the mean: 99.9% one-sided for a sector, and five for a
# 1024-column block. The first block of a sector holds the end of the loop's pull-in and has a
# longer tail, so a block may also reach the float model's own worst block with a margin.
SECTOR_QUANTILE = 3.09
BLOCK_QUANTILE = 5.0
WORST_MARGIN = 1.25
# Relock block bound in standard deviations above the mean, high enough that dozens of clean
# 64-column blocks after an asperity seldom trip it
RELOCK_QUANTILE = 6.0

# Clean media may set saturation or asperity erasures on fewer columns than this
ERASURE_LIMIT = 1e-4


def clean_rates(args, tables):
    """Float whole-chain error statistics per mode on the testbench plant,
    for the bounds of the top-level lock and relock checks. Sectors in which
    the float loop itself loses lock are listed and left out."""
    print(f"float chain at {args.snr[0]:.1f} dB, {args.columns} columns, frequency offsets {args.freq}")
    for mode in args.modes:
        name = {MODE_CONV: "conv", MODE_SRTR: "srtr", MODE_DUAL: "dual"}[mode]
        bins = tables["sets"][name]["bins"]
        bank = min(range(len(bins)), key=lambda b: abs(bins[b]["offset_nm"]))
        tracks = 1 if mode == MODE_CONV else 2
        kept = []
        for freq in args.freq:
            for sector in range(args.sectors):
                rng = np.random.default_rng(5000 + 100 * sector + mode + (50 if freq < 0 else 0))
                afe, data = chain_sector(mode, args.snr[0], args.columns, freq, rng)
                result = chain_errors(afe, data, mode, bins, bank, ())
                if result is None:
                    print(f"{name} {freq:+.4f} sector {sector}: sync mark missed")
                    continue
                errors, erased = result
                worst = errors[: len(errors) // 1024 * 1024].reshape(-1, 1024).sum(axis=1).max()
                lost = worst > LOCK_LOST * 1024 * tracks
                print(f"{name} {freq:+.4f} sector {sector}: {errors.sum()} errors in {errors.size * tracks} bits, "
                      f"{erased.sum()} columns erased, "
                      f"worst 1024-column block {worst}{', lock lost' if lost else ''}", flush=True)
                if not lost:
                    kept.append(errors)
        if not kept:
            print(f"{name}: no sector in lock")
            return 1
        blocks = np.concatenate([e[: len(e) // 64 * 64].reshape(-1, 64).sum(axis=1) for e in kept])
        long_blocks = np.concatenate([e[: len(e) // 1024 * 1024].reshape(-1, 1024).sum(axis=1) for e in kept])
        bits = sum(e.size for e in kept) * tracks
        print(f"{name}: {len(kept)} sectors in lock, {bits} bits, rate {blocks.sum() / bits:.4f} (erased columns counted as bits without errors)")
        block_bound = int(blocks.mean() + RELOCK_QUANTILE * blocks.std())
        print(f"{name}: per 64-column block mean {blocks.mean():.3f} variance {blocks.var():.3f}, "
              f"bound {block_bound} ({np.sum(blocks > block_bound)} of {len(blocks)} float blocks above it)")

        # Error events cluster beyond one block, so the sector bound scales the variance of the
        # 1024-column blocks and not that of the 64-column ones
        per_sector = args.columns // 1024
        sector_limit = per_sector * long_blocks.mean() + SECTOR_QUANTILE * np.sqrt(per_sector * long_blocks.var())
        block_limit = max(long_blocks.mean() + BLOCK_QUANTILE * long_blocks.std(), WORST_MARGIN * long_blocks.max())
        worst_sector = max(int(e.sum()) for e in kept)
        print(f"{name}: per 1024-column block mean {long_blocks.mean():.1f} variance {long_blocks.var():.1f}, "
              f"bound {block_limit:.0f} (float worst {long_blocks.max()}); per {args.columns}-column sector "
              f"bound {sector_limit:.0f} (float worst {worst_sector})", flush=True)

        # The testbench's per-sector limit: a 1024-column stretch at five standard deviations
        limit = (long_blocks.mean() + BLOCK_QUANTILE * long_blocks.std()) / (1024 * tracks)
        print(f"{name}: bit-error limit {int(np.ceil(limit * 1e6))} ppm "
              f"(float rate {long_blocks.mean() / (1024 * tracks) * 1e6:.0f} ppm)", flush=True)
    return 0


def erasure_sector(job):
    """Erased data columns of one clean sector through the bit-exact front
    end, with how many have a clipped ADC sample under the interpolator's
    taps and how many a thermal-asperity flag there. A column can have both."""
    mode, snr, columns, sector, freq_offset = job
    rng = np.random.default_rng(7000 + 1000 * sector + int(10 * snr) + mode)
    afe, _ = chain_sector(mode, snr, columns, freq_offset, rng)
    cfg = testbench_config(mode)
    fe = model.frontend_sector(afe, cfg, mode, columns)
    if not fe["sync_found"] or fe["length"] != columns:
        raise ValueError(f"sync mark missed at {snr} dB in sector {sector}")

    # Per ADC sample, the same flags the ingress raises
    _, flag, _ = model.ingress(afe, cfg, mode, 0)
    clipped = (afe == ADC_RANGE[0]) | (afe == ADC_RANGE[1])
    clipped = clipped.reshape(2, -1)
    asperity = flag & ~clipped

    def under_taps(marks, reader, k):
        n, mu = fe["instants"][k]
        if reader:
            n += (mu + cfg["r1_phase"]) >> 8
        return bool(marks[reader, max(0, n - 1) : n + 3].any())

    spc = 2 if mode == MODE_SRTR else 1
    k0 = fe["ks"] + spc
    erased = np.flatnonzero(fe["erase"][model.EQ_HIST :])
    saturation = 0
    thermal = 0
    for column in erased:
        if mode == MODE_SRTR:
            taps = [(0, k0 + 2 * column), (0, k0 + 2 * column + 1)]
        elif mode == MODE_DUAL:
            taps = [(0, k0 + column), (1, k0 + column)]
        else:
            taps = [(0, k0 + column)]
        saturation += any(under_taps(clipped, r, k) for r, k in taps)
        thermal += any(under_taps(asperity, r, k) for r, k in taps)
    used = 2 if mode == MODE_DUAL else 1
    return len(erased), saturation, thermal, columns, int(clipped[:used].sum()), int(np.abs(afe[:used]).max())


def erasure_rates(args):
    """Share of clean data columns erased per mode, SNR and frequency offset."""
    names = {MODE_CONV: "conv", MODE_SRTR: "srtr", MODE_DUAL: "dual"}
    print(f"clean sectors, {args.sectors} of {args.columns} columns per point, ADC gain {ADC_GAIN}")
    print("mode  SNR dB  offset   columns  erased  saturation  asperity  clipped samples  peak code  erased share")
    worst = 0.0
    for mode in args.modes:
        for freq in args.freq:
            for snr in args.snr:
                work = [(mode, snr, args.columns, sector, freq) for sector in range(args.sectors)]
                results = np.array(pooled(erasure_sector, work, args.jobs))
                erased, saturation, thermal, columns, clips = results[:, :5].sum(axis=0)
                peak = results[:, 5].max()
                share = erased / columns
                worst = max(worst, share)
                print(f"{names[mode]:<5} {snr:6.1f}  {freq:+.2%}  {columns:8d}  {erased:6d}  {saturation:10d}  "
                      f"{thermal:8d}  {clips:15d}  {peak:9d}  {share:12.2e}", flush=True)
    return 0 if worst < ERASURE_LIMIT else 1


def synchronous_sector(job):
    mode, snr, columns, sector, tables, bank = job
    return ber_point(mode, snr, columns, 1000 * sector + int(10 * snr), tables, bank)


def pooled(function, work, jobs):
    if jobs > 1:
        with concurrent.futures.ProcessPoolExecutor(max_workers=jobs, initializer=set_noise, initargs=(NOISE_AT,)) as pool:
            return list(pool.map(function, work))
    return [function(job) for job in work]


def main(argv=None):
    global NOISE_AT

    # design_tables imports this module, so it is loaded here
    import design_tables

    parser = argparse.ArgumentParser(description="fixed-point loss and float error rates")
    parser.add_argument("--mode", type=int, default=MODE_DUAL)
    parser.add_argument("--snr", type=float, nargs="+", default=[20, 21, 22, 23, 24, 25])
    parser.add_argument("--chain-snr", type=float, nargs="+", default=CHAIN_SNR)
    parser.add_argument("--columns", type=int, default=16384)
    parser.add_argument("--sectors", type=int, default=8)
    parser.add_argument("--chain-sectors", type=int, default=16, help="sectors per point in each draw")
    parser.add_argument("--draws", type=int, default=2, help="disjoint draws of sectors for the judged mode")
    parser.add_argument("--spread", type=float, default=0.1,
                        help="largest spread in dB of the draws' fixed-point SNRs at the target BER")
    parser.add_argument("--noise", choices=["converter", "reader"], default=NOISE_AT,
                        help="where the plant's noise enters, behind or ahead of the filter")
    parser.add_argument("--curve-modes", type=int, nargs="*", default=[MODE_CONV, MODE_SRTR],
                        help="further modes whose whole-chain curves are printed but not judged")
    parser.add_argument("--curve-sectors", type=int, default=2)
    parser.add_argument("--bank", type=int, default=1)
    parser.add_argument("--target", type=float, default=1e-3)
    parser.add_argument("--freq", type=float, nargs="+", default=[0.001])
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--float-stages", default="",
                        help="comma-separated stages (ingress, interp, loop, detector) run in float on the fixed side")
    parser.add_argument("--clean", action="store_true", help="float error statistics per mode instead of the loss")
    parser.add_argument("--erasures", action="store_true",
                        help="share of clean data columns erased per mode, SNR and offset, split by flag")
    parser.add_argument("--chain-only", action="store_true", help="leave out the column-synchronous row")
    parser.add_argument("--modes", type=int, nargs="+", default=[MODE_CONV, MODE_SRTR, MODE_DUAL])
    args = parser.parse_args(argv)
    NOISE_AT = args.noise
    if NOISE_AT != "converter" and not args.chain_only and not args.clean and not args.erasures:
        parser.error("the column-synchronous row keeps its noise at the converter, so use --chain-only")
    tables = design_tables.load()
    if args.clean:
        return clean_rates(args, tables)
    if args.erasures:
        return erasure_rates(args)

    # Column-synchronous samples into the equalizer and detector
    def synchronous(snr):
        work = [(args.mode, snr, args.columns, sector, tables, args.bank) for sector in range(args.sectors)]
        return tuple(int(v) for v in np.sum(pooled(synchronous_sector, work, args.jobs), axis=0))

    # ADC samples through the whole chain
    swapped = [s for s in args.float_stages.split(",") if s]
    if any(s not in CHAIN_STAGES for s in swapped):
        parser.error(f"stages are {', '.join(CHAIN_STAGES)}")
    fixed_side = [s for s in CHAIN_STAGES if s not in swapped]

    def chain(mode, sectors, first=0):
        def point(snr):
            return chain_point(mode, snr, args.columns, sectors, tables, args.bank, args.freq[0], fixed_side, (), args.jobs,
                               first)
        return point

    if not swapped and not args.chain_only:
        exact, interpolated, bits = interpolation_floor(tables, args.bank)
        print(f"dual-reader without noise: {exact} errors in {bits} bits at the column centres, "
              f"{interpolated} after the Farrow interpolator from 1.2 samples per column")

    crossings = []
    if not swapped and not args.chain_only:
        crossings += loss_curve("column-synchronous samples, equalizer and detector", args.snr, synchronous, [args.target])
    label = "whole chain from ADC samples" + (f", float {', '.join(swapped)} on the fixed side" if swapped else "")
    if args.noise != "converter":
        label += f", noise at the {args.noise}"
    names = {MODE_CONV: "conventional", MODE_SRTR: "SRTR", MODE_DUAL: "dual-reader"}

    # Each draw has its own sectors, so a figure that moves between draws is sampling noise
    draws = []
    for draw in range(args.draws):
        first = draw * args.chain_sectors
        title = (f"{names[args.mode]} {label}, {args.freq[0]:+.1%} frequency offset, "
                 f"draw {draw + 1} (sectors {first} to {first + args.chain_sectors - 1})")
        draws += loss_curve(title, args.chain_snr, chain(args.mode, args.chain_sectors, first), [args.target])
    crossings += draws
    spread = None
    if all(draws):
        spread = max(d[0] for d in draws) - min(d[0] for d in draws)
        print(f"fixed-point SNR at BER {args.target:g} over {len(draws)} draws: "
              f"{', '.join(f'{d[0]:.2f}' for d in draws)} dB, spread {spread:.2f} dB (limit {args.spread:g} dB)")

    # The other modes' curves are for the design notes and do not decide the exit code
    for mode in args.curve_modes if not swapped else []:
        if mode != args.mode:
            loss_curve(f"{names[mode]} {label}, {args.freq[0]:+.1%} frequency offset, not judged",
                       args.chain_snr, chain(mode, args.curve_sectors), [args.target])
    if any(c is None for c in crossings):
        print("FAIL: a curve does not cross the target BER")
        return 1
    losses = [fixed - real for fixed, real in crossings]
    failed = []
    if max(losses) > 0.3:
        failed.append(f"loss {max(losses):.2f} dB over 0.3 dB")
    if len(draws) > 1 and spread > args.spread:
        failed.append(f"draws {spread:.2f} dB apart")
    print(f"FAIL: {', '.join(failed)}" if failed else "PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    raise SystemExit(main())
