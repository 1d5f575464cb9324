#!/usr/bin/env python3
"""Bit-exact transaction-level reference model of Suevite-RDC."""

import argparse
import json
import sys

import numpy as np

# Widths and constants
SEG_BODY = 1024
SEG_WARMUP = 64
SEG_TAIL = 64
BLOCK_LEN = 64
SOVA_WINDOW = 16
NUM_STATES = 16
EQ_TAPS = 12
EQ_LEAD = 6
EQ_HIST = 8
COEF_FRAC = 8
NP_FRAC = 5
PM_MASK = 0xFFFF
PM_HALF = 0x8000
DM_MAX = 4095
INIT_PENALTY = 4096
LLR_MAX = 31
RES_W = 7
Y_W = 8
COEF_W = 10
LMS_FRAC = 6
LMS_DELAY = 16

MODE_CONV = 0
MODE_SRTR = 1
MODE_DUAL = 2

TARGET_KEYS = ("h0", "h1", "h2", "g1", "g2", "p1", "p2")


def sat(value, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return np.clip(value, low, high)


def better(a, b):
    """True where metric a is better than b under the 16-bit modulo compare."""
    diff = (np.asarray(a, dtype=np.int64) - b) & PM_MASK
    return diff >= PM_HALF


# Trellis labels
STATE = np.arange(NUM_STATES)
CHOICE = np.arange(4)
PRED = CHOICE[None, :] * 4 + (STATE[:, None] >> 2)
REAL_STATES = np.array([s for s in range(NUM_STATES) if not (s & 0b1010)])


def state_levels():
    """Levels of every branch (state S, choice x) as At[k], At[k-1], At[k-2]."""
    s = STATE[:, None]
    x = CHOICE[None, :]
    shape = (NUM_STATES, 4)
    levels = {}
    for track in range(2):
        now = np.broadcast_to(2 * ((s >> track) & 1) - 1, shape)
        one = np.broadcast_to(2 * ((s >> (2 + track)) & 1) - 1, shape)
        two = np.broadcast_to(2 * ((x >> track) & 1) - 1, shape)
        levels[track] = (now, one, two)
    return levels


LEVELS = state_levels()


def ideal_table(targets):
    """Ideal sample of every branch, [2][16, 4]."""
    table = []
    for track in range(2):
        tap = targets[track]
        own = LEVELS[track]
        other = LEVELS[1 - track]
        table.append(
            tap["h0"] * own[0]
            + tap["h1"] * own[1]
            + tap["h2"] * own[2]
            + tap["g1"] * other[1]
            + tap["g2"] * other[2]
        )
    return table


def init_state(sync_pattern, conv):
    last = sync_pattern & 1
    prev = (sync_pattern >> 1) & 1
    if conv:
        return (prev << 2) | last
    return (prev << 3) | (prev << 2) | (last << 1) | last


def scan_best(cand, allowed, skip=None):
    """Strictly best candidate along the last axis, scanning in order, ties to the lowest."""
    shape = cand.shape[:-1]
    best = np.full(shape, -1, dtype=np.int64)
    best_val = np.zeros(shape, dtype=np.int64)
    for x in allowed:
        col = cand[..., x]
        valid = np.ones(shape, dtype=bool) if skip is None else skip != x
        take = valid & ((best < 0) | better(col, best_val))
        best = np.where(take, x, best)
        best_val = np.where(take, col, best_val)
    return best, best_val


def best_state(pm, conv):
    """Best state of every row of pm [..., 16], ties to the lower index."""
    states = REAL_STATES if conv else STATE
    return scan_best(pm, states)[0]


# Add, compare, select


def acs(y0, y1, erase, first, conv, init_state, targets):
    """Run the ACS over one segment stream and return its survivor rows."""
    out = acs_batch([y0], [y1], [erase], [first], conv, [init_state], [targets])
    return {key: value[0] for key, value in out.items()}


def acs_batch(y0, y1, erase, first, conv, init_state, targets):
    """ACS of several segment streams of one sector in lockstep.

    Streams shorter than the longest are padded at the end, which leaves
    their own steps unchanged because the recursion only looks back.
    """
    count = len(y0)
    steps = max(len(v) for v in y0)
    y = np.zeros((count, 2, steps), dtype=np.int64)
    erased = np.zeros((count, steps), dtype=bool)
    for i in range(count):
        y[i, 0, : len(y0[i])] = y0[i]
        y[i, 1, : len(y1[i])] = y1[i]
        erased[i, : len(erase[i])] = erase[i]
    ideal = np.array([ideal_table(t) for t in targets])
    p1 = np.array([[t[track]["p1"] for track in range(2)] for t in targets])[:, :, None, None]
    p2 = np.array([[t[track]["p2"] for track in range(2)] for t in targets])[:, :, None, None]
    allowed = (0, 1) if conv else (0, 1, 2, 3)
    rows = np.arange(count)[:, None]

    pm = np.zeros((count, NUM_STATES), dtype=np.int64)
    for i in range(count):
        if first[i]:
            pm[i] = INIT_PENALTY
            pm[i, init_state[i]] = 0
    noise1 = np.zeros((count, 2, NUM_STATES), dtype=np.int64)
    noise2 = np.zeros((count, 2, NUM_STATES), dtype=np.int64)

    out = {
        "dec": np.zeros((count, steps, NUM_STATES), dtype=np.int64),
        "rdec": np.zeros((count, steps, NUM_STATES), dtype=np.int64),
        "dm": np.zeros((count, steps, NUM_STATES), dtype=np.int64),
        "best": np.zeros((count, steps), dtype=np.int64),
        "pm": np.zeros((count, steps, NUM_STATES), dtype=np.int64),
    }

    for k in range(steps):
        err = y[:, :, k, None, None] - ideal
        pred = ((p1 * noise1[:, :, PRED]) >> NP_FRAC) + ((p2 * noise2[:, :, PRED]) >> NP_FRAC)
        res = sat(err - pred, RES_W)
        bm = res[:, 0] ** 2 if conv else res[:, 0] ** 2 + res[:, 1] ** 2
        bm[erased[:, k]] = 0
        err[erased[:, k]] = 0

        cand = (pm[:, PRED] + bm) & PM_MASK
        dec, win = scan_best(cand, allowed)
        rdec, runner = scan_best(cand, allowed, skip=dec)
        dm = np.minimum(DM_MAX, (runner - win) & PM_MASK)

        pred_state = PRED[STATE[None, :], dec]
        for track in range(2):
            noise2[:, track] = noise1[:, track][rows, pred_state]
            noise1[:, track] = err[:, track][rows, STATE[None, :], dec]
        pm = win

        out["dec"][:, k] = dec
        out["rdec"][:, k] = rdec
        out["dm"][:, k] = dm
        out["pm"][:, k] = pm
        out["best"][:, k] = best_state(pm, conv)
    return out


# Traceback and soft output


def _trace(dec, state, start, stop):
    """Walk survivor decisions from step start down to step stop, returning states by step."""
    path = {}
    for m in range(start, stop - 1, -1):
        path[m] = state
        state = (int(dec[m, state]) << 2) | (state >> 2)
    return path


def body_range(n_steps, first):
    start = 0 if first else SEG_WARMUP
    return start, min(SEG_BODY, n_steps - start)


def reliabilities(acs_out, n_steps):
    """ML bits and SOVA reliabilities of every step, per track."""
    dec = acs_out["dec"]
    rdec = acs_out["rdec"]
    dm = acs_out["dm"]
    best = acs_out["best"]
    bits = np.zeros((n_steps, 2), dtype=np.int64)
    rel = np.full((n_steps, 2), DM_MAX, dtype=np.int64)

    for block in range(0, (n_steps + BLOCK_LEN - 1) // BLOCK_LEN):
        low = block * BLOCK_LEN
        high = min(low + BLOCK_LEN, n_steps) - 1
        end = min(low + 2 * BLOCK_LEN, n_steps) - 1
        ml = _trace(dec, int(best[end]), end, low)
        for c in range(low, high + 1):
            bits[c, 0] = ml[c] & 1
            bits[c, 1] = (ml[c] >> 1) & 1

        # Competitors that can reach a column of this block
        for m in range(low + 1, min(high + SOVA_WINDOW, end) + 1):
            s = ml[m]
            delta = int(dm[m, s])
            comp = (int(rdec[m, s]) << 2) | (s >> 2)
            bottom = max(low, m - SOVA_WINDOW)
            for c in range(m - 1, bottom - 1, -1):
                if c <= high:
                    diff = comp ^ ml[c]
                    for track in range(2):
                        if (diff >> track) & 1 and delta < rel[c, track]:
                            rel[c, track] = delta
                comp = (int(dec[c, comp]) << 2) | (comp >> 2)
    return bits, rel


def out_byte(hard, erased, llr):
    return (hard << 7) | (erased << 6) | (llr & 0x3F)


def traceback(acs_out, N, first, conv, llr_shift, erase):
    """Output bytes of the segment's body columns, [body, 2] ints."""
    erase = np.asarray(erase, dtype=bool)
    bits, rel = reliabilities(acs_out, N)
    start, count = body_range(N, first)
    out = np.zeros((count, 2), dtype=np.int64)
    for i in range(count):
        k = start + i
        for track in range(1 if conv else 2):
            hard = int(bits[k, track])
            if erase[k]:
                out[i, track] = out_byte(hard, 1, 0)
                continue
            q = min(LLR_MAX, int(rel[k, track]) >> llr_shift)
            out[i, track] = out_byte(hard, 0, q if hard else -q)
    return out


def detect_segment(y0, y1, erase, first, conv, init_state, targets, llr_shift):
    result = acs(y0, y1, erase, first, conv, init_state, targets)
    return traceback(result, len(y0), first, conv, llr_shift, erase)


# Equalizer


def equalize(x0, x1, columns, coef):
    """Equalizer outputs of the given columns with one bank's coefficients.

    x0 and x1 hold the lane samples of columns -8 .. L-1, so column m sits at
    index m + 8. Columns at or past L read zero.
    """
    lanes = [np.asarray(x0, dtype=np.int64), np.asarray(x1, dtype=np.int64)]
    length = len(lanes[0]) - EQ_HIST
    columns = np.asarray(columns, dtype=np.int64)
    coef = np.asarray(coef, dtype=np.int64)
    y = np.zeros((2, len(columns)), dtype=np.int64)
    for track in range(2):
        acc = np.zeros(len(columns), dtype=np.int64)
        for lane in range(2):
            for k in range(EQ_TAPS):
                m = columns + EQ_LEAD - k
                inside = m < length
                sample = np.where(inside, lanes[lane][np.minimum(m, length - 1) + EQ_HIST], 0)
                acc += coef[track][lane][k] * sample
        y[track] = sat((acc + 128) >> COEF_FRAC, Y_W)
    return y


# LMS


def slicer_isi(targets, conv):
    """Slicer ISI of every state {a1[n-2], a0[n-2], a1[n-1], a0[n-1]}, [2][16]."""
    isi = np.zeros((2, 16), dtype=np.int64)
    for state in range(16):
        bits = [[(state >> t) & 1, (state >> (2 + t)) & 1] for t in range(2)]
        if conv:
            bits[1] = [0, 0]
        for t in range(2):
            tap = targets[t]
            own = [2 * b - 1 for b in bits[t]]
            other = [2 * b - 1 for b in bits[1 - t]]
            isi[t][state] = tap["h1"] * own[0] + tap["h2"] * own[1] + tap["g1"] * other[0] + tap["g2"] * other[1]
    return isi


def lms_equalize(x0, x1, erase, length, conv, banks, seg_banks, sync_pattern, lms_en, trace=None):
    """Equalizer outputs of every segment stream with sign-sign LMS.

    Returns one [2, steps] array per segment. The working copy restarts from
    the table at segment 0 and at every bank change, and otherwise carries on
    with its pending updates. trace, when given, receives the coefficients of
    every beat.
    """
    pad = EQ_HIST + EQ_LEAD + 8
    lanes = np.zeros((2, length + EQ_HIST + pad), dtype=np.int64)
    lanes[0, : length + EQ_HIST] = np.asarray(x0, dtype=np.int64)[: length + EQ_HIST]
    lanes[1, : length + EQ_HIST] = np.asarray(x1, dtype=np.int64)[: length + EQ_HIST]
    flags = np.zeros(length + EQ_HIST + pad, dtype=bool)
    flags[: length + EQ_HIST] = np.asarray(erase, dtype=bool)[: length + EQ_HIST]
    taps = np.arange(EQ_TAPS)
    tracks = 1 if conv else 2
    outputs = []
    work = None
    pending = {}
    beat = 0
    for seg in range(num_segments(length)):
        warm_lo, body_lo, body_hi, tail_hi = segment_parts(length, seg)
        bank = seg_banks[seg]
        entry = banks[bank]
        if seg == 0 or bank != seg_banks[seg - 1]:
            work = (np.asarray(entry["coef"], dtype=np.int64) << LMS_FRAC) + (1 << (LMS_FRAC - 1))
            pending = {}
        isi = slicer_isi(entry["target"], conv)
        h0 = [entry["target"][t]["h0"] for t in range(2)]
        state = init_state(sync_pattern, conv) if seg == 0 else 0
        y = np.zeros((2, tail_hi - warm_lo), dtype=np.int64)
        for lo in range(warm_lo, tail_hi, 4):
            update = pending.pop(beat - LMS_DELAY, None)
            if update is not None:
                work = sat(work - update, COEF_W + LMS_FRAC)
            coef = work >> LMS_FRAC
            if trace is not None:
                trace.append(coef.reshape(-1).copy())
            ncol = min(4, tail_hi - lo)

            # Equalizer, x[l][k][i] = x_l[lo + i + 6 - k]
            index = lo + np.arange(4)[None, :] + EQ_LEAD - taps[:, None] + EQ_HIST
            x = lanes[:, index]
            acc = np.einsum("tlk,lki->ti", coef, x)
            out = sat((acc + 128) >> COEF_FRAC, Y_W)
            out[:, ncol:] = 0
            y[:, lo - warm_lo : lo - warm_lo + ncol] = out[:, :ncol]

            # Slicer and error
            sign_e = np.zeros((2, 4), dtype=np.int64)
            for i in range(4):
                bits = [0, 0]
                for t in range(tracks):
                    z = int(out[t, i]) - int(isi[t][state])
                    bits[t] = int(z >= 0)
                    sign_e[t, i] = np.sign(z - h0[t] * (2 * bits[t] - 1))
                state = ((state & 3) << 2) | (bits[1] << 1) | bits[0]

            # Update of this beat, due LMS_DELAY beats later
            body = body_lo <= lo < body_hi
            window = flags[lo : lo + 20]
            if lms_en and body and not window.any():
                live = np.arange(4) < ncol
                update = np.einsum("ti,lki->tlk", sign_e * live, np.sign(x))
                pending[beat] = update
            beat += 1
        outputs.append(y)
    return outputs


def segment_parts(length, seg):
    body_lo = SEG_BODY * seg
    body_hi = min(body_lo + SEG_BODY, length)
    warm_lo = body_lo - SEG_WARMUP if seg > 0 else body_lo
    tail_hi = min(body_lo + SEG_BODY + SEG_TAIL, length)
    return warm_lo, body_lo, body_hi, tail_hi


def num_segments(length):
    return (length + SEG_BODY - 1) // SEG_BODY


def segment_streams(x0, x1, erase, length, mode, banks, seg_banks, sync_pattern, lms_en=False, trace=None):
    """Cut a sector into equalized segment streams.

    banks is the bank table (a list of entries with "coef" [2][2][12] and
    "target" [2] dicts), seg_banks the bank index of every segment.
    """
    erase = np.asarray(erase, dtype=bool)
    conv = mode == MODE_CONV
    if conv:
        x1 = np.zeros_like(np.asarray(x0))
    adapted = None
    if lms_en or trace is not None:
        adapted = lms_equalize(x0, x1, erase, length, conv, banks, seg_banks, sync_pattern, lms_en, trace)
    streams = []
    for seg in range(num_segments(length)):
        warm_lo, _, _, tail_hi = segment_parts(length, seg)
        columns = np.arange(warm_lo, tail_hi)
        entry = banks[seg_banks[seg]]
        y = adapted[seg] if adapted is not None else equalize(x0, x1, columns, entry["coef"])
        first = seg == 0
        streams.append(
            {
                "seg": seg,
                "bank": seg_banks[seg],
                "columns": columns,
                "y0": y[0],
                "y1": y[1],
                "erase": erase[columns + EQ_HIST],
                "first": first,
                "conv": conv,
                "init_state": init_state(sync_pattern, conv) if first else 0,
                "targets": entry["target"],
            }
        )
    return streams


def detect_sector(x0, x1, erase, length, mode, banks, seg_banks, sync_pattern, llr_shift, lms_en=False):
    """Output bytes of a sector in column order, [length, 2]."""
    out = np.zeros((length, 2), dtype=np.int64)
    streams = segment_streams(x0, x1, erase, length, mode, banks, seg_banks, sync_pattern, lms_en)
    if not streams:
        return out
    result = acs_batch(
        [st["y0"] for st in streams],
        [st["y1"] for st in streams],
        [st["erase"] for st in streams],
        [st["first"] for st in streams],
        mode == MODE_CONV,
        [st["init_state"] for st in streams],
        [st["targets"] for st in streams],
    )
    for i, stream in enumerate(streams):
        steps = len(stream["y0"])
        rows = {key: value[i, :steps] for key, value in result.items()}
        body = traceback(rows, steps, stream["first"], stream["conv"], llr_shift, stream["erase"])
        lo = SEG_BODY * stream["seg"]
        out[lo : lo + len(body)] = body
    return out


# Front end

FE_RESET = {
    "bl_shift": 6,
    "gain_shift": 8,
    "gain_init": 64,
    "asym": 0,
    "ta_thresh": 96,
    "ta_shift": 4,
    "guard": 16,
    "nco_step": 0x400000,
    "acq_kp_shift": 7,
    "acq_ki_shift": 7,
    "trk_kp_shift": 6,
    "trk_ki_shift": 7,
    "acq_len": 96,
    "preamble_len": 256,
    "sync_pattern": 0xA3C5,
    "sync_mask": 0xFFFF,
    "sync_tol": 2,
    "sync_win_start": 156,
    "sync_win_len": 176,
    "r1_phase": 0,
    "slip_thresh": 50,
    "slip_len": 10,
}

SLICE_LEVEL = 48
STRONG_LEVEL = 16
# A run that starts a read tracks one gear wider up to this many times acq_len
WIDE_GEAR_END = 4
INGRESS_DELAY = 7
LOOP_DELAY = 12
# Farrow rows of mu, mu^2 and mu^3 over z[m-1] .. z[m+2], in 1/64 of a
# sample, fitted by least squares to the band behind the AFE filter
# (interp_study.py --design)
FARROW_ROWS = ((-43, -8, 61, -19), (66, -115, 62, -5), (-23, 59, -60, 24))
END_LATENCY = 20
# Clocks from a sector's extent end to the next sector's start
CHAIN_GAP = END_LATENCY + 1
RUN_TAIL = 20
CARRY_LAG = 19
PHASE_ONE = 1 << 22
PHASE_WRAP = 1 << 24
INTEG_MAX = (1 << 29) - 1
TREND_SHIFT = 10
# Average frequency of the loop that a frozen clock runs at, over about 256 clocks
FREQ_SHIFT = 8
SLIP_UNIT = 13
SLIP_LEAK_MAX = 15
ABORT_GAP = 16
OWED_MAX = 255
DIST_MAX = 511

ST_SYNC_MISS = 1 << 0
ST_DESC_LATE = 1 << 1
ST_TRUNCATED = 1 << 2
ST_OVERFLOW = 1 << 3
ST_OVERRUN = 1 << 4
ST_FLUSHED = 1 << 5
ST_NO_SLOT = 1 << 6
ST_ABANDONED = 1 << 7



# Head-offset estimator

EST_WINDOW = 256
EST_BOXCAR = 7
EST_MAX_EXCLUDED = 128
EST_BINS = 16
EST_FRAC = 12
THR_HYST = 32
THR_DEC = 33
THR_OWN = 37
THR_CROSS = 38
THR_WORDS = 39
THR_SRTR = 39
THR_SRTR_WORDS = 16
EST_ENERGY_SHIFT = 4
EST_ENERGY_MAX = 1023


def est_shift(v, k):
    """v[n + k], zero outside the sector."""
    out = np.zeros_like(v)
    if k > 0:
        out[:-k] = v[k:]
    elif k < 0:
        out[-k:] = v[:k]
    else:
        out[:] = v
    return out


def est_words(words, mode=MODE_DUAL):
    """Threshold-table copy as the estimator of a dual-reader or SRTR sector reads it."""
    if mode == MODE_SRTR:
        needed = range(THR_SRTR, THR_SRTR + THR_SRTR_WORDS)
    else:
        needed = range(THR_WORDS)
    missing = [i for i in needed if i not in words]
    if missing:
        raise ValueError(f"threshold-table words {missing} of the table copy were never written")
    if mode == MODE_SRTR:
        lower = [0] + [words[THR_SRTR + b] & 0xFFFF for b in range(1, EST_BINS)]
        return {"lower": lower, "upper": lower[1:] + [0xFFFF], "hyst": words[THR_SRTR] & 0xFFFF}
    lower = [words[2 * b] & 0xFFFF for b in range(EST_BINS)]
    upper = [words[2 * b + 1] & 0xFFFF for b in range(EST_BINS)]
    dec = np.zeros((2, 2, 3), dtype=np.int64)
    for t in range(2):
        for lane in range(2):
            word = words[THR_DEC + 2 * t + lane]
            for k in range(3):
                dec[t][lane][k] = signed((word >> (8 * k)) & 0x1F, 5)
    own, cross = words[THR_OWN], words[THR_CROSS]
    return {
        "lower": lower,
        "upper": upper,
        "hyst": words[THR_HYST] & 0xFFFF,
        "dec": dec,
        "own_c": signed(own & 0xFF, 8),
        "own_s": signed((own >> 8) & 0xFF, 8),
        "near_c": signed(cross & 0xFF, 8),
        "near_s": signed((cross >> 8) & 0xFF, 8),
        "far_c": signed((cross >> 16) & 0xFF, 8),
        "far_s": signed((cross >> 24) & 0xFF, 8),
    }


def est_energies(x):
    """SRTR products: the odd lane's energy rises with offset, the even lane's falls."""
    return [np.minimum((x[lane] * x[lane] + (1 << (EST_ENERGY_SHIFT - 1))) >> EST_ENERGY_SHIFT, EST_ENERGY_MAX)
            for lane in (1, 0)]


def est_products(x, w):
    """p_0[n] and p_1[n] of the columns 0 to L - 1."""
    d = []
    for t in range(2):
        z = sum(int(w["dec"][t][lane][k + 1]) * est_shift(x[lane], k) for lane in range(2) for k in (-1, 0, 1))
        d.append(np.where(z >= 0, 1, -1))
    products = []
    for lane, xc, xs, oc in ((0, w["near_c"], w["near_s"], w["far_c"]), (1, w["far_c"], w["far_s"], w["near_c"])):
        own, cross = d[lane], d[1 - lane]
        e = x[lane] - w["own_c"] * own - w["own_s"] * (est_shift(own, -1) + est_shift(own, 1))
        f = e - xs * (est_shift(cross, -1) + est_shift(cross, 1))
        outer = np.where(f - xc * cross >= 0, 1, -1)
        products.append((f - oc * outer) * cross)
    return products


def est_move(bn, bf, c, w):
    """Bin in force after a deciding window, and the bin the count alone gives."""
    scaled = bn << EST_FRAC
    low_ok = c == 0 or scaled >= max(w["lower"][c] - w["hyst"], 0) * bf
    high_ok = c == EST_BINS - 1 or scaled < (w["upper"][c] + w["hyst"]) * bf
    count = sum(int(scaled >= w["lower"][b] * bf) for b in range(1, EST_BINS))
    return (c if low_ok and high_ok else count), count


def offset_estimate(x0, x1, erase, length, mode, bank_auto, bank_init, words):
    """Per-sector estimator outcome: the bin in force after every window (None
    where a window makes no decision), the bank of every segment, and the
    status-record fields."""
    windows = length // EST_WINDOW
    in_force = [None] * windows
    counts = [None] * windows
    bin_now = bank_init
    if mode in (MODE_DUAL, MODE_SRTR) and windows > 0:
        try:
            w = est_words(words, mode)
        except ValueError:
            # Without bank_auto the packet does not depend on the words, only the report does
            if bank_auto:
                raise
            return {"seg_banks": [bank_init] * num_segments(length), "unknown": True}
        x = np.stack([x0[EQ_HIST:EQ_HIST + length], x1[EQ_HIST:EQ_HIST + length]]).astype(np.int64)
        erased = np.asarray(erase[EQ_HIST:EQ_HIST + length], dtype=bool)
        excluded = np.zeros(length, dtype=bool)
        for k in range(-2, 3):
            excluded |= est_shift(erased, k)
        raw = est_energies(x) if mode == MODE_SRTR else est_products(x, w)
        products = [np.where(excluded, 0, p) for p in raw]
        box = []
        for window in range(windows):
            first = window * EST_WINDOW
            hit = int(excluded[first : first + EST_WINDOW].sum()) > EST_MAX_EXCLUDED
            sums = [0, 0] if hit else [int(p[first : first + EST_WINDOW].sum()) for p in products]
            box = (box + [sums])[-EST_BOXCAR:]
            bn = sum(b[0] for b in box)
            bf = sum(b[1] for b in box)
            if hit or bn <= 0 or bf <= 0:
                continue
            bin_now, counts[window] = est_move(bn, bf, bin_now, w)
            in_force[window] = bin_now
    seg_banks = [bank_init]
    held = bank_init
    for seg in range(1, num_segments(length)):
        for window in range(4 * seg - 4, 4 * seg):
            if in_force[window] is not None:
                held = in_force[window]
        seg_banks.append(held if bank_auto else bank_init)
    decided = [b for b in in_force if b is not None]
    hist = [min(decided.count(b), 255) for b in range(EST_BINS)]
    return {
        "in_force": in_force,
        "counts": counts,
        "seg_banks": seg_banks,
        "bin_valid": int(bool(decided)),
        "final_bin": decided[-1] if decided else 0,
        "hist": hist,
    }


def norm_mode(mode):
    return MODE_DUAL if mode == 3 else mode


def used_readers(mode):
    return (0, 1) if norm_mode(mode) == MODE_DUAL else (0,)


def ingress(afe, cfg, mode, qv):
    """Ingress outputs and erasure flags of both readers.

    afe is [2, clocks, 4] in sector clocks. Returns z and flags as
    [2, 4 * clocks] and the frozen clocks. Samples before qv are zero.
    """
    afe = np.asarray(afe, dtype=np.int64)
    clocks = afe.shape[1]
    z = np.zeros((2, 4 * clocks), dtype=np.int64)
    flag = np.zeros((2, 4 * clocks), dtype=bool)
    frozen = np.zeros(clocks, dtype=bool)
    used = used_readers(mode)

    base = [0, 0]
    gain = [cfg["gain_init"] * 256] * 2
    low = [0, 0]
    dist = [DIST_MAX, DIST_MAX]
    pending_b = [[0] * INGRESS_DELAY for _ in range(2)]
    pending_g = [[0] * INGRESS_DELAY for _ in range(2)]
    asym = cfg["asym"]

    for q in range(qv, clocks):
        step_b = [0, 0]
        step_g = [0, 0]
        for reader in range(2):
            x = [int(v) for v in afe[reader, q]]
            shift = base[reader] >> 8
            mult = gain[reader] >> 6
            err_b = 0
            err_g = 0
            for i in range(4):
                v = min(127, max(-128, ((x[i] - shift) * mult + 128) >> 8))
                out = min(127, max(-128, v - ((asym * v * v) >> 14)))
                z[reader, 4 * q + i] = out
                d = 1 if out >= 0 else -1
                err_b += out - SLICE_LEVEL * d
                err_g += abs(out) - SLICE_LEVEL

            # Thermal asperity and saturation
            total = sum(x)
            low[reader] += (16 * total - low[reader]) >> cfg["ta_shift"]
            asperity = (abs(low[reader]) >> 6) > cfg["ta_thresh"]
            for i in range(4):
                clipped = x[i] == -128 or x[i] == 127
                dist[reader] = 0 if asperity else min(dist[reader] + 1, DIST_MAX)
                flag[reader, 4 * q + i] = clipped or dist[reader] <= cfg["guard"]

            step_b[reader] = (err_b << 8) >> cfg["bl_shift"] if cfg["bl_shift"] else 0
            step_g[reader] = (err_g << 8) >> cfg["gain_shift"] if cfg["gain_shift"] else 0

        frozen[q] = any(flag[r, 4 * q : 4 * q + 4].any() for r in used)
        for reader in range(2):
            pending_b[reader].append(0 if frozen[q] else step_b[reader])
            pending_g[reader].append(0 if frozen[q] else step_g[reader])
            base[reader] = min(32767, max(-32768, base[reader] + pending_b[reader].pop(0)))
            gain[reader] = min(65535, max(0, gain[reader] - pending_g[reader].pop(0)))
    return z, flag, frozen


def interpolate(z, flag, m, f):
    """Cubic Farrow sample at (m, f) and its erasure flag."""
    size = len(z)

    def tap(index):
        if 0 <= index < size:
            return int(z[index]), bool(flag[index])
        return 0, False

    taps = [tap(m - 1), tap(m), tap(m + 1), tap(m + 2)]
    values = [value for value, _ in taps]
    c1, c2, c3 = (sum(w * v for w, v in zip(row, values)) for row in FARROW_ROWS)
    s1 = (c3 * f) >> 8
    a2 = s1 + c2
    s2 = (a2 * f) >> 8
    a1 = s2 + c1
    s3 = (a1 * f) >> 8
    y = min(127, max(-128, (64 * values[1] + s3 + 32) >> 6))
    return y, any(erased for _, erased in taps)


def mm_error(y, k, dual, strong_only=False):
    """Mueller-Muller error of recovered sample k > 0.

    In dual-reader mode each reader's decision first takes a quarter of the
    other reader's sample away, which removes most of the cross-track pulse.
    With strong_only, a term with a sample below STRONG_LEVEL counts as zero.
    """
    if strong_only and min(abs(y[0][k]), abs(y[0][k - 1])) < STRONG_LEVEL:
        return 0
    if not dual:
        now = 1 if y[0][k] >= 0 else -1
        old = 1 if y[0][k - 1] >= 0 else -1
        return y[0][k] * old - y[0][k - 1] * now
    error = 0
    for reader in range(2):
        other = 1 - reader
        now = 1 if 4 * y[reader][k] - y[other][k] >= 0 else -1
        old = 1 if 4 * y[reader][k - 1] - y[other][k - 1] >= 0 else -1
        error += y[reader][k] * old - y[reader][k - 1] * now
    return error


def sync_word(bits, k, srtr):
    word = 0
    for i in range(16):
        index = k - (15 - i) * (2 if srtr else 1)
        word = (word << 1) | (bits[index] if index >= 0 else 0)
    return word


def carry_integ(fe, next_run):
    """Loop integrator that a run starting in sector clock next_run (of the
    sector fe) takes over and whether it was learned at the run's nco_step,
    or None if that sector's run ended early."""
    if not fe.get("complete") or fe["qe"] is None:
        return None
    last = min(fe["qe"] + RUN_TAIL, next_run - CARRY_LAG)
    known = [c for c in fe["learned"] if c <= last]
    # A run that has not reached the first narrow gear passes its own start value on
    if known and max(known) - fe["qv"] >= 8 * fe["acq_len"]:
        return fe["learned"][max(known)], True
    return fe["integ0"], fe["carried"]


def frontend_sector(afe, cfg, mode, length, qv=0, qa=None, integ0=0, carried=False, fresh=True):
    """Timing recovery, sync search and column assembly of one sector.

    afe holds the sector's samples of both readers from sector clock 0,
    [2, clocks, 4], with enough clocks to cover the sector's extent. qa is
    the sector clock of an abort, if any, and integ0 the loop integrator at
    the run start. Slips are counted only with carried set, for a run that
    took the integrator of a run with the same nco_step over. fresh marks a
    run that starts a read, which holds through acquisition and then tracks
    in the wide gear.
    Returns the lane columns -8 .. L-1 (L counts the complete columns),
    their erasure flags, the status, the extent end qe, every
    recovered instant as (n, mu), per sector clock the NCO step and the
    timing error, the slip excess X before each error clock, and the
    integrator after each error clock of the run's end (see carry_integ).
    """
    mode = norm_mode(mode)
    srtr = mode == MODE_SRTR
    spc = 2 if srtr else 1
    z, zflag, _ = ingress(afe, cfg, mode, qv)
    clocks = np.asarray(afe).shape[1]
    stop = clocks if qa is None else min(clocks, qa)

    y = [[], []]
    f = [[], []]
    instants = []
    bits = []
    clock_of = []
    slips = 0
    slip = {"x": 0, "dev": 0, "diff": 0, "trend": integ0, "armed": True}
    excess = {}
    phase = 0
    integ = integ0
    freq = integ0
    learned = {}
    errors = {}
    frozen_t = {}
    steps = {}
    ks = None
    closed = False
    win_lo = cfg["sync_win_start"]
    win_hi = win_lo + cfg["sync_win_len"]
    qe = None
    # A missed sector ends on its own NCO's count of preamble, mark and data samples
    nominal = (cfg["preamble_len"] + 16 + length) * spc
    counted = 0
    doubled_end = 2 * qv + CHAIN_GAP
    window_clock = -(-win_hi // 4) - 1

    def slip_update(late, prop):
        """Excess phase X of the loop against the slow trend of its own integrator."""
        nonlocal slips
        acquiring = late - qv < cfg["acq_len"]
        counting = carried and cfg["slip_len"] and not acquiring and (qe is None or late <= qe)
        x = slip["x"]
        thresh = cfg["slip_thresh"] << SLIP_UNIT
        if counting and slip["armed"] and abs(x) > thresh:
            slips += 1
            slip["armed"] = False
        elif abs(x) <= thresh >> 1:
            slip["armed"] = True
        excess[late] = x
        leak = min(cfg["slip_len"], SLIP_LEAK_MAX)
        slip["x"] = 0 if acquiring else x + slip["dev"] - (x >> leak)
        slip["dev"] = prop + (slip["diff"] >> 8)
        slip["trend"], slip["diff"] = slip["trend"] + (slip["diff"] >> TREND_SHIFT), integ - slip["trend"]

    def loop_filter(q):
        nonlocal integ, freq
        late = q - LOOP_DELAY
        frozen = late >= qv and frozen_t[late]
        err = errors[late] if late >= qv and not frozen else 0
        since = late - qv
        acq = since < cfg["acq_len"]
        # A run that starts a read holds its integrator through all of acquisition
        hold = since < (cfg["acq_len"] if fresh else cfg["acq_len"] // 2)
        gear = 0 if since < 8 * cfg["acq_len"] else 1 if since < 32 * cfg["acq_len"] else 2
        wide = int(fresh and since < WIDE_GEAR_END * cfg["acq_len"])
        # The conventional detector, on one reader, has about half the slope of the dual-reader one
        conv = int(mode == MODE_CONV)
        kp = max(0, cfg["acq_kp_shift"] - conv) if acq else max(0, min(15, cfg["trk_kp_shift"] + gear) - wide)
        ki = cfg["acq_ki_shift"] if acq else max(0, min(15, cfg["trk_ki_shift"] + 2 * gear) - 2 * wide)
        # The NCO runs at nco_step alone until the first error arrives, also with a carried integrator
        prop = (err << 14) >> kp
        step = cfg["nco_step"] + ((integ >> 8) if late >= qv else 0) + prop
        if late >= qv:
            # A frozen tracking clock runs the NCO at the average frequency of the loop
            if acq or since == 0:
                freq = integ
            elif frozen:
                step = cfg["nco_step"] + (freq >> 8)
            else:
                freq += (integ + (prop << 8) - freq) >> FREQ_SHIFT
            slip_update(late, prop)
        if not hold:
            integ = min(INTEG_MAX, max(-INTEG_MAX - 1, integ + ((err << 16) >> ki)))
        if late >= qv:
            learned[late] = integ
        return min(PHASE_WRAP - 1, max(PHASE_ONE, step))

    q = qv - 1
    for q in range(qv, stop):
        # The run goes on until sec_end_o, so the integrator also learns from those clocks
        tail = qe is not None and q > qe
        if tail and q > qe + RUN_TAIL:
            q -= 1
            break
        step = loop_filter(q)
        steps[q] = step

        # Instants of this clock
        gated = mode == MODE_CONV and q - qv >= cfg["acq_len"]
        total = 0
        frozen = False
        count = 0
        all_late = True
        for j in range(4):
            point = phase + j * step
            if point >= PHASE_WRAP:
                break
            count += 1
            n = 4 * q + (point >> 22)
            mu = (point >> 14) & 255
            y0, f0 = interpolate(z[0], zflag[0], n, mu)
            t1 = mu + cfg["r1_phase"]
            y1, f1 = interpolate(z[1], zflag[1], n + (t1 >> 8), t1 & 255)
            k = len(y[0])
            y[0].append(y0)
            y[1].append(y1)
            f[0].append(f0)
            f[1].append(f1)
            if not tail:
                instants.append((n, mu))
            clock_of.append(q)
            bits.append(1 if y0 >= 0 else 0)
            if k > 0:
                total += mm_error(y, k, mode == MODE_DUAL, gated)
            frozen |= f0 or (mode == MODE_DUAL and f1)
            all_late &= n >= win_hi

            # Sync-mark search
            if ks is None and not closed and not tail and win_lo <= n < win_hi:
                miss = (sync_word(bits, k, srtr) ^ cfg["sync_pattern"]) & cfg["sync_mask"]
                if bin(miss).count("1") <= cfg["sync_tol"]:
                    ks = k
                    last = ks + length if not srtr else ks + 2 * length + 1
        phase = phase + count * step - PHASE_WRAP
        # The first clocks count twice, for the part of the sector before the run
        counted += count * (2 if q < doubled_end else 1)
        if mode == MODE_DUAL:
            total >>= 1
        errors[q] = total
        frozen_t[q] = frozen

        if ks is None and not closed and all_late:
            closed = True

        # A missed mark ends on the count, not when the window is seen to close
        if ks is None and qe is None and counted >= nominal and q >= window_clock:
            qe = q
        if ks is not None and qe is None and len(y[0]) > last:
            qe = clock_of[last]

    if qa is None and qe is None:
        raise ValueError("the stimulus ends inside the sector's extent")
    status = 0
    aborted = qa is not None and (qe is None or qa <= qe)

    # Errors still in the loop pipeline at the end of the run
    complete = aborted or q == qe + RUN_TAIL
    if complete and not aborted:
        for late_q in range(q + 1, q + 1 + LOOP_DELAY):
            loop_filter(late_q)
    tail = {c: learned[c] for c in learned if qe is not None and c > qe - 2 * LOOP_DELAY}
    trace = {"slips": slips, "excess": excess, "qe": qe, "instants": instants, "steps": steps, "errors": errors,
             "frozen": frozen_t, "integ0": integ0, "learned": tail, "complete": complete, "qv": qv,
             "acq_len": cfg["acq_len"], "carried": carried}
    if ks is None:
        status |= ST_SYNC_MISS if closed or not aborted else 0
        status |= ST_TRUNCATED if aborted else 0
        return dict(trace, length=0, status=status, sync_found=False)

    k0 = ks + spc
    available = len(y[0])
    if aborted:
        complete = (available - k0) // spc if available > k0 else 0
        count = max(0, min(length, complete))
        status |= ST_TRUNCATED
    else:
        count = length
    if count == 0 and aborted:
        return dict(trace, length=0, status=status, sync_found=True, ks=ks)

    columns = np.arange(-EQ_HIST, count)
    lanes = np.zeros((2, len(columns)), dtype=np.int64)
    erase = np.zeros(len(columns), dtype=bool)

    def sample(reader, index):
        if 0 <= index < available:
            return y[reader][index], f[reader][index]
        return 0, False

    for i, c in enumerate(columns):
        if srtr:
            lanes[0, i], fa = sample(0, k0 + 2 * c)
            lanes[1, i], fb = sample(0, k0 + 2 * c + 1)
        elif mode == MODE_DUAL:
            lanes[0, i], fa = sample(0, k0 + c)
            lanes[1, i], fb = sample(1, k0 + c)
        else:
            lanes[0, i], fa = sample(0, k0 + c)
            fb = False
        erase[i] = fa or fb
    return dict(
        trace,
        length=count,
        status=status,
        sync_found=True,
        ks=ks,
        x0=lanes[0],
        x1=lanes[1],
        erase=erase,
        erase_cols=int(erase[EQ_HIST:].sum()),
    )


# Bank entries as register words

BANK_WORDS = 32
COEF_WORDS = 24


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def encode_entry(entry):
    """32 register words of a bank entry."""
    coef = np.asarray(entry["coef"], dtype=np.int64).reshape(-1)
    words = [0] * BANK_WORDS
    for w in range(COEF_WORDS):
        words[w] = (int(coef[2 * w]) & 0x3FF) | ((int(coef[2 * w + 1]) & 0x3FF) << 16)
    for track in range(2):
        tap = entry["target"][track]
        words[COEF_WORDS + 2 * track] = (tap["h0"] & 0x7F) | ((tap["h1"] & 0x7F) << 8) | ((tap["h2"] & 0x7F) << 16)
        words[COEF_WORDS + 2 * track + 1] = (tap["g1"] & 0x7F) | ((tap["g2"] & 0x7F) << 8) | ((tap["p1"] & 0x3F) << 16) | ((tap["p2"] & 0x3F) << 24)
    return words


def decode_entry(words):
    coef = []
    for w in range(COEF_WORDS):
        coef += [signed(words[w], 10), signed(words[w] >> 16, 10)]
    target = []
    for track in range(2):
        first = words[COEF_WORDS + 2 * track]
        second = words[COEF_WORDS + 2 * track + 1]
        target.append(
            {
                "h0": signed(first, 7),
                "h1": signed(first >> 8, 7),
                "h2": signed(first >> 16, 7),
                "g1": signed(second, 7),
                "g2": signed(second >> 8, 7),
                "p1": signed(second >> 16, 6),
                "p2": signed(second >> 24, 6),
            }
        )
    return {"coef": np.array(coef).reshape(2, 2, EQ_TAPS), "target": target}


# Output stream


def packetize(out_bytes, tag, status, conv, overflow_cut=None):
    """AXI4-Stream beats of one sector as (tdata, tkeep, tlast, tuser) tuples.

    overflow_cut, when given, is the number of columns that were emitted
    before the output FIFO overflowed.
    """
    out_bytes = np.asarray(out_bytes, dtype=np.int64).reshape(-1, 2)
    columns = len(out_bytes)
    if overflow_cut is not None:
        columns = min(columns, overflow_cut)
    beats = []
    for lo in range(0, columns, 4):
        data = 0
        keep = 0
        for i in range(min(4, columns - lo)):
            for track in range(1 if conv else 2):
                byte = 2 * i + track
                data |= int(out_bytes[lo + i, track]) << (8 * byte)
                keep |= 1 << byte
        beats.append([data, keep, 0, tag])
    if not beats or overflow_cut is not None:
        beats.append([0, 0, 0, tag])
    beats[-1][2] = 1
    beats[-1][3] = tag | (status << 16)
    return [tuple(beat) for beat in beats]


def format_beat(beat):
    data, keep, last, user = beat
    return f"{data:016x} {keep:02x} {last} {user:06x}"


# Registers

REG_CTRL = 0x0008
REG_FE = {
    0x0100: (("bl_shift", 0, 4), ("gain_shift", 4, 4), ("gain_init", 8, 8), ("asym", 16, -8)),
    0x0104: (("ta_thresh", 0, 8), ("ta_shift", 8, 4), ("guard", 16, 8)),
    0x0108: (("nco_step", 0, 24),),
    0x010C: (("acq_kp_shift", 0, 4), ("acq_ki_shift", 4, 4), ("trk_kp_shift", 8, 4), ("trk_ki_shift", 12, 4)),
    0x0110: (("acq_len", 0, 16), ("preamble_len", 16, 16)),
    0x0114: (("sync_pattern", 0, 16), ("sync_mask", 16, 16)),
    0x0118: (("sync_win_start", 0, 16), ("sync_win_len", 16, 16)),
    0x011C: (("sync_tol", 0, 4), ("r1_phase", 8, 8)),
    0x0120: (("slip_thresh", 0, 8), ("slip_len", 8, 8)),
    0x0140: (("llr_shift", 0, 3), ("lms_enable", 8, 1)),
}
BANK_BASE = 0x1000
BANK_END = 0x1800
THR_BASE = 0x3000
DET_RESET = {"llr_shift": 4, "lms_enable": 1}
# The flush waits for the output port, which the model does not see. Without the clock of the
# flush pulse from the stimulus it refuses a read that starts this soon after a datapath reset.
FLUSH_GUARD = 2000
# With that clock known it refuses only a read that starts while the FLUSHED records drain
DRAIN_GUARD = 100


class Registers:
    """Register state as the sequencer latches it, driven by the APB write log.

    A write logged in clock c took effect at the end of its setup phase, so it
    is seen by decisions made in clock c and later.
    """

    def __init__(self, writes):
        self.writes = sorted(writes)
        self.next = 0
        self.cfg = dict(FE_RESET, **DET_RESET)
        self.copies = [dict(), dict()]
        self.thr = [dict(), dict()]
        self.active = 0
        self.swap_pending = False
        self.flush_at = None

    def advance(self, clock):
        while self.next < len(self.writes) and self.writes[self.next][0] <= clock:
            written, addr, data = self.writes[self.next]
            self.next += 1
            self.write(addr & 0xFFFC, data, written)

    def write(self, addr, data, clock=0):
        if addr in REG_FE:
            for name, low, width in REG_FE[addr]:
                value = (data >> low) & ((1 << abs(width)) - 1)
                self.cfg[name] = signed(value, -width) if width < 0 else value
        elif BANK_BASE <= addr < BANK_END:
            entry, word = divmod((addr - BANK_BASE) >> 2, BANK_WORDS)
            self.copies[1 - self.active].setdefault(entry, [0] * BANK_WORDS)[word] = data
        elif THR_BASE <= addr < THR_BASE + 4 * (THR_SRTR + THR_SRTR_WORDS):
            self.thr[1 - self.active][(addr - THR_BASE) >> 2] = data
        elif addr == REG_CTRL:
            if data & 1:
                # The log holds the access phase, and flush_req rises in the clock after it
                if self.flush_at is not None and clock + 1 < self.flush_at + FLUSH_GUARD:
                    raise NotImplementedError(f"datapath reset at clock {clock} during another one")
                self.flush_at = clock + 1
            if data & 2:
                self.swap_pending = True

    def take_swap(self):
        if self.swap_pending:
            self.active = 1 - self.active
            self.swap_pending = False


# Sequencer


def read_stimulus(directory):
    raw = np.fromfile(f"{directory}/afe.bin", dtype=np.int8).astype(np.int64)
    raw = raw[: len(raw) // 9 * 9].reshape(-1, 9)
    afe = np.stack([raw[:, 0:4], raw[:, 4:8]])
    gate = (raw[:, 8] & 1).astype(bool)
    descs = []
    with open(f"{directory}/desc.txt") as handle:
        for line in handle:
            if line.strip():
                clock, tag, mode, length, auto, init, lms, last = (int(v) for v in line.split())
                descs.append(
                    {"clock": clock, "tag": tag, "mode": mode, "length": length, "bank_auto": auto, "bank_init": init, "lms_en": lms, "last": last}
                )
    writes = []
    with open(f"{directory}/apb.txt") as handle:
        for line in handle:
            if line.strip():
                clock, addr, data = line.split()
                writes.append((int(clock), int(addr, 16), int(data, 16)))
    return afe, gate, descs, writes


def read_flushes(directory):
    """Clocks of the flush pulses the testbench saw, or None if it logged none."""
    try:
        with open(f"{directory}/flush.txt") as handle:
            return [int(line) for line in handle if line.strip()]
    except FileNotFoundError:
        return None


def extent_estimate(desc, cfg):
    spc = 2 if norm_mode(desc["mode"]) == MODE_SRTR else 1
    samples = ((cfg["preamble_len"] + 16 + desc["length"]) * spc * cfg["nco_step"]) >> 22
    samples = max(samples, cfg["sync_win_start"] + cfg["sync_win_len"])
    return samples // 4 + samples // 32 + 64


def run_frontend(afe, sector, qa=None):
    """Front end of a paired sector, with more AFE clocks if its run goes
    past the first guess."""
    desc = sector["desc"]
    start = sector["start"]
    clocks = extent_estimate(desc, sector["cfg"]) + sector["qv"]
    while True:
        chunk = afe[:, start : start + clocks]
        try:
            fe = frontend_sector(chunk, sector["cfg"], desc["mode"], desc["length"], sector["qv"], qa, sector["integ0"],
                                 sector["carried"], sector["fresh_run"])
        except ValueError:
            if start + clocks >= afe.shape[1]:
                raise
            clocks *= 2
            continue
        if fe["complete"] or start + clocks >= afe.shape[1]:
            return fe
        clocks *= 2


def sequence(afe, gate, descs, writes, events=None, flushes=None):
    """Pairs sectors and descriptors clock by clock and returns the packet
    list in output order. Each item is a sector (with its front-end result)
    or a retired descriptor. The clocks where STATUS.PAIR_LOST rises and
    falls go to events, if given, as ("pair_lost", clock) and ("paired", clock).
    flushes holds the clocks of the flush pulses, which end each datapath
    reset, if the stimulus has them."""
    regs = Registers(writes)
    arrivals = sorted(descs, key=lambda d: d["clock"])
    arrival = 0
    queue = []
    claims = []
    packets = []
    current = None
    after_last = False
    gate_prev = True
    last_abort = None
    # The run whose loop integrator the next sector of the read takes over, None after an abort, a
    # reset or LAST
    carry = {"sector": None}
    # Clock in which pairing was given up, None while sectors pair
    lost = {"at": None}

    def retire(desc, status):
        packets.append({"desc": desc, "status": status, "retired": True})

    def owe_descriptor(clock):
        # Past the count, every descriptor from here on is retired as its read's late sector
        if claims.count("late") >= OWED_MAX:
            lost["at"] = clock
            if events is not None:
                events.append(("pair_lost", clock))
            return
        claims.append("late")

    def pair(sector, desc, valid):
        sector["desc"] = desc
        sector["cfg"] = dict(regs.cfg)
        if last_abort is not None:
            valid = max(valid, last_abort + ABORT_GAP)
        sector["qv"] = valid - sector["start"]
        # A run that starts from a gate rise starts fresh, since the next read can be on another track
        before = None if sector["fresh"] else carry["sector"]
        taken = carry_integ(before["fe"], valid - before["start"]) if before else None
        sector["integ0"] = taken[0] if taken else 0
        sector["fresh_run"] = taken is None
        sector["carried"] = bool(taken and taken[1]) and before["cfg"]["nco_step"] == sector["cfg"]["nco_step"]
        sector["fe"] = run_frontend(afe, sector)
        sector["end"] = sector["start"] + sector["fe"]["qe"] + END_LATENCY
        carry["sector"] = None if desc["last"] else sector
        packets.append(sector)

    for t in range(afe.shape[1]):
        regs.advance(t)
        level = bool(gate[t])
        fell = gate_prev and not level
        rose = level and not gate_prev

        # Datapath reset, from the first flush_req clock to the flush pulse. Every sector paired
        # so far keeps its packet here, and the comparison drops those the block reports FLUSHED
        # and takes the one open at the port as cut.
        pulse = None
        if regs.flush_at is not None and flushes is not None:
            pulse = next((f for f in flushes if f > regs.flush_at), None)
        if pulse is None:
            pending = False
            flushing = regs.flush_at is not None and regs.flush_at <= t < regs.flush_at + FLUSH_GUARD
        else:
            pending = regs.flush_at <= t < pulse
            flushing = pulse <= t < pulse + DRAIN_GUARD
            if t == pulse:
                last_abort = None
        if t == regs.flush_at:
            carry["sector"] = None
        # A reset written while pairing is given up clears what is owed as it is requested, and
        # an abandoned rest of a read stays abandoned. Without the flush pulse the model refuses
        # descriptors that come while it may still be flushing.
        if t == regs.flush_at and lost["at"] is not None and lost["at"] < t - 1:
            if pulse is None and any(regs.flush_at <= d["clock"] < regs.flush_at + FLUSH_GUARD
                                     for d in arrivals[arrival:]):
                raise NotImplementedError(f"descriptor taken while the datapath reset at clock {t} ends lost pairing")
            claims[:] = ["abandon"] if claims and claims[0] == "abandon" else []
            lost["at"] = None
            if events is not None:
                events.append(("paired", t))
        if t == regs.flush_at and current is not None:
            if current["desc"] is None:
                owe_descriptor(t)
            elif not current["desc"]["last"]:
                claims.append("abandon")
            current = None
        if flushing and rose:
            raise NotImplementedError(f"read gate rise at clock {t}, {t - regs.flush_at} clocks into a datapath reset")
        # A read that starts while the flush is pending gets no sector and owes its descriptor
        if pending and rose and lost["at"] is None:
            owe_descriptor(t + 1)
        while arrival < len(arrivals) and arrivals[arrival]["clock"] < t:
            queue.append(arrivals[arrival])
            arrival += 1

        # Gate fall, sector end and abort
        start_next = False
        if current is not None:
            ends = current.get("end") == t
            if fell and not ends:
                last_abort = t + 1
                carry["sector"] = None
                if current["desc"] is None:
                    owe_descriptor(t + 1)
                else:
                    qa = t + 1 - current["start"]
                    if qa <= current["fe"]["qe"]:
                        current["fe"] = run_frontend(afe, current, qa)
                    if not current["desc"]["last"]:
                        claims.append("abandon")
                current = None
            elif ends:
                last = current["desc"]["last"]
                if fell and not last:
                    claims.append("abandon")
                start_next = level and not last
                after_last = bool(last)
                current = None

        # No descriptor by the sync deadline: the sector is DESC_LATE and ends as if the gate had
        # fallen, and so does its read
        if current is not None and current["desc"] is None and t + 1 - current["start"] >= current["deadline"]:
            last_abort = t + 1
            carry["sector"] = None
            owe_descriptor(t + 1)
            current = None

        # Descriptors owed to retired reads go first. Once pairing is given up, each read's first
        # descriptor is retired as if its sector had been late.
        while queue and (claims or lost["at"] is not None):
            if not claims:
                claims.append("late")
            desc = queue.pop(0)
            kind = claims[0]
            if kind == "late":
                retire(desc, ST_DESC_LATE)
                claims.pop(0)
                if not desc["last"]:
                    claims.insert(0, "abandon")
            else:
                retire(desc, ST_ABANDONED)
                if desc["last"]:
                    claims.pop(0)

        # Late pairing
        if current is not None and current["desc"] is None and not claims and queue:
            pair(current, queue.pop(0), t + 1)

        # Sector start
        if fell:
            after_last = False
        if ((rose and not after_last) or start_next) and lost["at"] is None and not pending:
            regs.take_swap()
            tables = {entry: list(words) for entry, words in regs.copies[regs.active].items()}
            thr = dict(regs.thr[regs.active])
            window_end = regs.cfg["sync_win_start"] + regs.cfg["sync_win_len"]
            current = {"start": t + 1, "desc": None, "tables": tables, "thr": thr, "retired": False, "fresh": not start_next,
                       "deadline": -(-window_end // 4)}
            if not claims and queue:
                pair(current, queue.pop(0), t + 1)
        gate_prev = level
    return packets


def sector_estimate(sector):
    """Estimator outcome of a sector with data columns, or None."""
    if sector["retired"] or sector["fe"]["length"] == 0:
        return None
    desc = sector["desc"]
    fe = sector["fe"]
    return offset_estimate(fe["x0"], fe["x1"], fe["erase"], fe["length"], norm_mode(desc["mode"]),
                           desc["bank_auto"], desc["bank_init"], sector["thr"])


def sector_packet(sector, estimate=None):
    if sector["retired"]:
        return packetize(np.zeros((0, 2)), sector["desc"]["tag"], sector["status"], False)
    desc = sector["desc"]
    fe = sector["fe"]
    mode = norm_mode(desc["mode"])
    conv = mode == MODE_CONV
    length = fe["length"]
    if length == 0:
        return packetize(np.zeros((0, 2)), desc["tag"], fe["status"], conv)
    seg_banks = estimate["seg_banks"] if estimate else [desc["bank_init"]] * num_segments(length)
    banks = {}
    for entry in set(seg_banks):
        if entry not in sector["tables"]:
            raise ValueError(f"sector {desc['tag']}: bank entry {entry} of its table copy was never written")
        banks[entry] = decode_entry(sector["tables"][entry])
    cfg = sector["cfg"]
    out = detect_sector(fe["x0"], fe["x1"], fe["erase"], length, mode, banks, seg_banks, cfg["sync_pattern"], cfg["llr_shift"], bool(desc["lms_en"] and cfg["lms_enable"]))
    return packetize(out, desc["tag"], fe["status"], conv)


def run(directory):
    afe, gate, descs, writes = read_stimulus(directory)
    packets = sequence(afe, gate, descs, writes, flushes=read_flushes(directory))
    estimates = []
    with open(f"{directory}/expected.txt", "w") as handle:
        for sector in packets:
            estimate = sector_estimate(sector)
            for beat in sector_packet(sector, estimate):
                handle.write(format_beat(beat) + "\n")
            if estimate is not None:
                estimates.append(dict(estimate, tag=sector["desc"]["tag"], bank_init=sector["desc"]["bank_init"]))
    with open(f"{directory}/expected_bins.json", "w") as handle:
        json.dump(estimates, handle)
    with open(f"{directory}/expected_slips.txt", "w") as handle:
        for sector in packets:
            if not sector["retired"]:
                handle.write(f"{sector['desc']['tag']} {sector['fe']['slips']}\n")


# Command line


def main(argv=None):
    parser = argparse.ArgumentParser(description="Suevite-RDC reference model")
    sub = parser.add_subparsers(dest="command", required=True)
    run_cmd = sub.add_parser("run", help="model a stimulus directory and write expected.txt")
    run_cmd.add_argument("directory")
    args = parser.parse_args(argv)
    try:
        run(args.directory)
    except (NotImplementedError, ValueError, OSError) as error:
        print(f"srdc_model: {error}", file=sys.stderr)
        return 2
    return 0


if __name__ == "__main__":
    sys.exit(main())
