"""Self-checks of the reference model."""

import itertools
import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import design_tables  # noqa: E402
import srdc_float as flt  # noqa: E402
import srdc_model as model  # noqa: E402

SYNC = model.FE_RESET["sync_pattern"]

TARGETS = [
    {"h0": 40, "h1": 22, "h2": 6, "g1": 12, "g2": 4, "p1": 6, "p2": -3},
    {"h0": 36, "h1": 18, "h2": 5, "g1": 10, "g2": -3, "p1": -4, "p2": 2},
]


def plain(targets):
    return [dict(t, p1=0, p2=0) for t in targets]


def ideal_samples(bits, targets):
    """Noise-free equalizer output of bits [N + 2, 2], the first two rows
    being the columns before step 0."""
    level = 2 * np.asarray(bits) - 1
    y = []
    for track in range(2):
        tap = targets[track]
        own = level[:, track]
        other = level[:, 1 - track]
        y.append(tap["h0"] * own[2:] + tap["h1"] * own[1:-1] + tap["h2"] * own[:-2] + tap["g1"] * other[1:-1] + tap["g2"] * other[:-2])
    return y


def start_state(bits):
    return (bits[0][1] << 3) | (bits[0][0] << 2) | (bits[1][1] << 1) | bits[1][0]


# Arithmetic helpers


def test_modulo_compare():
    assert model.better(0xFFFF, 0x0001)
    assert not model.better(0x0001, 0xFFFF)
    assert model.better(0x7FF0, 0x8010)
    assert not model.better(5, 5)


def test_init_state_from_sync_mark():
    assert model.init_state(0b10, False) == 0b1100
    assert model.init_state(0b01, False) == 0b0011
    assert model.init_state(0b10, True) == 0b0100
    assert model.init_state(0b11, True) == 0b0101


# ACS, worked by hand


def test_acs_first_step_by_hand():
    targets = [{"h0": 10, "h1": 0, "h2": 0, "g1": 0, "g2": 0, "p1": 0, "p2": 0}] * 2
    out = model.acs([10], [-10], [False], True, False, 0, targets)

    # State 1 (track 0 at +1, track 1 at -1) fits exactly and comes from state 0
    assert out["pm"][0, 1] == 0
    assert out["dec"][0, 1] == 0
    assert out["rdec"][0, 1] == 1
    assert out["dm"][0, 1] == 4095

    # Every other state misses by 20 on one or both tracks
    assert out["pm"][0, 0] == 400
    assert out["pm"][0, 3] == 400
    assert out["pm"][0, 2] == 800
    assert out["pm"][0, 5] == 4096
    assert out["best"][0] == 1


def test_acs_ties_go_to_lower_choice():
    targets = [{key: 0 for key in model.TARGET_KEYS}] * 2
    out = model.acs([0, 0], [0, 0], [False, False], False, False, 0, targets)
    assert np.all(out["dec"] == 0)
    assert np.all(out["rdec"] == 1)
    assert np.all(out["dm"] == 0)
    assert np.all(out["best"] == 0)


def test_acs_noise_prediction_by_hand():
    # One track only matters here. With h0 = 8 and y = 8 + 4 then 8 + 4,
    # the surviving all-ones path stores noise 4, and at step 1 the
    # predictor p1 = 16 (one half) takes 2 off the residual.
    targets = [
        {"h0": 8, "h1": 0, "h2": 0, "g1": 0, "g2": 0, "p1": 16, "p2": 0},
        {key: 0 for key in model.TARGET_KEYS},
    ]
    out = model.acs([12, 12], [0, 0], [False, False], True, True, 0b0101, targets)
    assert out["pm"][0, 0b0101] == 16
    assert out["pm"][1, 0b0101] == 16 + 4


def test_erased_step_costs_nothing():
    rng = np.random.default_rng(3)
    y0 = rng.integers(-60, 60, 6)
    y1 = rng.integers(-60, 60, 6)
    erase = np.array([False, False, True, False, False, False])
    out = model.acs(y0, y1, erase, False, False, 0, TARGETS)
    before = out["pm"][1]
    for state in range(16):
        preds = [x * 4 + (state >> 2) for x in range(4)]
        assert out["pm"][2, state] == min(before[p] for p in preds)


# Noise-free decoding


@pytest.mark.parametrize("first, steps", [(True, 1152), (False, 1152), (True, 300), (False, 300), (False, 65), (True, 5)])
def test_noise_free_two_track(first, steps):
    rng = np.random.default_rng(steps + first)
    bits = rng.integers(0, 2, (steps + 2, 2))
    y = ideal_samples(bits, TARGETS)
    erase = np.zeros(steps, dtype=bool)
    out = model.detect_segment(y[0], y[1], erase, first, False, start_state(bits), TARGETS, 3)
    start, count = model.body_range(steps, first)
    assert out.shape == (count, 2)
    assert np.array_equal(out >> 7, bits[2 + start : 2 + start + count])
    assert np.all(((out >> 6) & 1) == 0)


def test_noise_free_conventional():
    rng = np.random.default_rng(11)
    steps = 1100
    bits = rng.integers(0, 2, (steps + 2, 2))
    bits[:, 1] = 0
    targets = [dict(TARGETS[0], g1=0, g2=0), {key: 0 for key in model.TARGET_KEYS}]
    y = ideal_samples(bits, targets)
    out = model.detect_segment(y[0], np.zeros(steps), np.zeros(steps, bool), True, True, start_state(bits), targets, 0)
    assert np.array_equal(out[:, 0] >> 7, bits[2:1026, 0])
    assert np.all(out[:, 1] == 0)


def test_erased_columns_flagged_with_zero_llr():
    rng = np.random.default_rng(12)
    steps = 400
    bits = rng.integers(0, 2, (steps + 2, 2))
    y = ideal_samples(bits, TARGETS)
    erase = np.zeros(steps, dtype=bool)
    erase[100:140] = True
    out = model.detect_segment(y[0], y[1], erase, True, False, start_state(bits), TARGETS, 0)
    assert np.all(out[100:140] & 0x7F == 0x40)
    assert np.all(out[:100] & 0x40 == 0)
    assert np.array_equal(out[140:] >> 7, bits[142:])


# Independent checks on short noisy segments


def brute_force_ml(y, init, targets):
    """Exhaustive minimum-metric bit sequence (no noise prediction)."""
    steps = len(y[0])
    best = None
    best_metric = None
    prev = [(init >> 2) & 3, init & 3]
    for seq in itertools.product(range(4), repeat=steps):
        cols = prev + list(seq)
        metric = 0
        for k in range(steps):
            for track in range(2):
                tap = targets[track]
                lvl = [2 * ((cols[k + 2 - d] >> track) & 1) - 1 for d in range(3)]
                oth = [2 * ((cols[k + 2 - d] >> (1 - track)) & 1) - 1 for d in range(3)]
                ideal = tap["h0"] * lvl[0] + tap["h1"] * lvl[1] + tap["h2"] * lvl[2] + tap["g1"] * oth[1] + tap["g2"] * oth[2]
                r = int(np.clip(y[track][k] - ideal, -64, 63))
                metric += r * r
        if best_metric is None or metric < best_metric:
            best, best_metric = seq, metric
    return np.array([[(c >> t) & 1 for t in range(2)] for c in best])


@pytest.mark.parametrize("seed", range(4))
def test_viterbi_matches_exhaustive_search(seed):
    rng = np.random.default_rng(100 + seed)
    steps = 7
    targets = plain(TARGETS)
    bits = rng.integers(0, 2, (steps + 2, 2))
    y = [v + rng.integers(-30, 31, steps) for v in ideal_samples(bits, targets)]
    init = start_state(bits)
    out = model.detect_segment(y[0], y[1], np.zeros(steps, bool), True, False, init, targets, 0)
    assert np.array_equal(out >> 7, brute_force_ml(y, init, targets))


@pytest.mark.parametrize("conv", [False, True])
def test_modulo_metrics_match_unbounded_metrics(conv):
    # Small taps keep every residual inside 7 bits, so with no prediction the
    # 16-bit modulo ACS must decide exactly as the floating-point ACS, over a
    # segment long enough to wrap the metrics.
    rng = np.random.default_rng(7 + conv)
    steps = 1152
    small = {"h0": 12, "h1": 5, "h2": 2, "g1": 3, "g2": 1, "p1": 0, "p2": 0}
    targets = [small, dict(small, h1=4, g2=-2)]
    if conv:
        targets = [dict(small, g1=0, g2=0), {key: 0 for key in model.TARGET_KEYS}]
    bits = rng.integers(0, 2, (steps + 2, 2))
    y = [v + rng.integers(-12, 13, steps) for v in ideal_samples(bits, targets)]
    erase = rng.random(steps) < 0.02
    fixed = model.acs(y[0], y[1], erase, False, conv, 0, targets)
    real = flt.acs(y[0], y[1], erase, False, conv, 0, targets)
    assert fixed["pm"].max() > 0 and np.any(np.diff(fixed["pm"][:, 0]) < 0)
    states = model.REAL_STATES if conv else np.arange(16)
    assert np.array_equal(fixed["dec"][:, states], real["dec"][:, states])
    assert np.array_equal(fixed["best"], real["best"])
    assert np.array_equal(fixed["dm"][:, states], np.minimum(4095, real["dm"][:, states]).astype(np.int64))


def test_batched_streams_match_single_streams():
    rng = np.random.default_rng(31)
    lengths = [200, 137, 65]
    targets = [TARGETS, list(reversed(TARGETS)), [dict(t, p1=-7) for t in TARGETS]]
    ys = [[rng.integers(-90, 90, n) for n in lengths] for _ in range(2)]
    erase = [rng.random(n) < 0.05 for n in lengths]
    first = [True, False, False]
    batch = model.acs_batch(ys[0], ys[1], erase, first, False, [5, 0, 0], targets)
    for i, n in enumerate(lengths):
        single = model.acs(ys[0][i], ys[1][i], erase[i], first[i], False, 5 if first[i] else 0, targets[i])
        for key in single:
            assert np.array_equal(batch[key][i, :n], single[key])


def reference_reliability(acs_out, steps):
    """Direct reading of the traceback rules, one competitor at a time."""
    dec = acs_out["dec"]
    bits = np.zeros((steps, 2), dtype=np.int64)
    rel = np.full((steps, 2), 4095)
    for block in range((steps + 63) // 64):
        e = min(64 * block + 128, steps) - 1
        path = [0] * steps
        s = int(acs_out["best"][e])
        for m in range(e, -1, -1):
            path[m] = s
            s = int(dec[m, s]) * 4 + (s >> 2)
        for c in range(64 * block, min(64 * block + 64, steps)):
            bits[c] = [path[c] & 1, path[c] >> 1 & 1]
            for m in range(c + 1, min(c + 16, e) + 1):
                s = path[m]
                comp = int(acs_out["rdec"][m, s]) * 4 + (s >> 2)
                for step in range(m - 1, c, -1):
                    comp = int(dec[step, comp]) * 4 + (comp >> 2)
                for track in range(2):
                    if (comp >> track & 1) != bits[c, track]:
                        rel[c, track] = min(rel[c, track], int(acs_out["dm"][m, s]))
    return bits, rel


@pytest.mark.parametrize("first", [True, False])
def test_reliability_matches_direct_reading(first):
    rng = np.random.default_rng(21 + first)
    steps = 300
    bits = rng.integers(0, 2, (steps + 2, 2))
    y = [v + rng.integers(-40, 41, steps) for v in ideal_samples(bits, TARGETS)]
    erase = np.zeros(steps, bool)
    out = model.acs(y[0], y[1], erase, first, False, start_state(bits), TARGETS)
    want_bits, want_rel = reference_reliability(out, steps)
    got_bits, got_rel = model.reliabilities(out, steps)
    assert np.array_equal(got_bits, want_bits)
    assert np.array_equal(got_rel, want_rel)
    assert want_rel.min() < 4095

    shift = 4
    body = model.traceback(out, steps, first, False, shift, erase)
    start, count = model.body_range(steps, first)
    q = np.minimum(31, want_rel[start : start + count] >> shift)
    llr = np.where(want_bits[start : start + count] == 1, q, -q)
    assert np.array_equal(body, (want_bits[start : start + count] << 7) | (llr & 0x3F))


# Equalizer


def test_equalizer_taps_and_rounding():
    length = 20
    x0 = np.zeros(length + 8, dtype=np.int64)
    x1 = np.zeros(length + 8, dtype=np.int64)
    x0[8 + 10] = 3
    x1[8 + 4] = -1
    coef = np.zeros((2, 2, 12), dtype=np.int64)
    coef[0][0][6] = 256
    coef[0][1][6] = 128
    coef[1][0][2] = 128
    y = model.equalize(x0, x1, np.arange(length), coef)
    assert y[0][10] == 3
    assert y[0][4] == 0
    assert y[1][6] == 2
    assert np.count_nonzero(y[0]) == 1
    assert np.count_nonzero(y[1]) == 1


def test_equalizer_history_tail_and_saturation():
    length = 10
    x0 = np.full(length + 8, 100, dtype=np.int64)
    x1 = np.zeros(length + 8, dtype=np.int64)
    x0[:8] = np.arange(-8, 0)
    coef = np.zeros((2, 2, 12), dtype=np.int64)
    coef[0][0][11] = 256
    coef[1][0][0] = 511
    y = model.equalize(x0, x1, np.arange(length), coef)
    assert list(y[0][:6]) == [-5, -4, -3, -2, -1, 100]
    assert list(y[1][:4]) == [127] * 4
    assert list(y[1][4:]) == [0] * 6


# LMS


def lms_inputs(length, seed=5):
    rng = np.random.default_rng(seed)
    x0 = rng.integers(-60, 60, length + 8)
    x1 = rng.integers(-60, 60, length + 8)
    entry = []
    for _ in range(2):
        coef = rng.integers(-40, 40, (2, 2, 12))
        coef[:, :, 6] = 200
        taps = [{"h0": 40, "h1": 8, "h2": -3, "g1": 4, "g2": 1, "p1": 0, "p2": 0} for _ in range(2)]
        entry.append({"coef": coef, "target": taps})
    return x0, x1, entry


def plain_streams(x0, x1, length, banks, seg_banks):
    return [model.equalize(x0, x1, np.arange(lo, hi), banks[seg_banks[s]]["coef"])
            for s, (lo, _, _, hi) in enumerate(model.segment_parts(length, s) for s in range(model.num_segments(length)))]


def test_lms_off_or_erased_keeps_the_table():
    length = 3000
    x0, x1, banks = lms_inputs(length)
    erase = np.zeros(length + 8, dtype=bool)
    want = plain_streams(x0, x1, length, banks, [0, 0, 0])
    off = model.lms_equalize(x0, x1, erase, length, False, banks, [0, 0, 0], SYNC, False)
    erase[::20] = True
    frozen = model.lms_equalize(x0, x1, erase, length, False, banks, [0, 0, 0], SYNC, True)
    for a, b, c in zip(want, off, frozen):
        assert np.array_equal(a, b)
        assert np.array_equal(a, c)


def test_lms_delay_and_erased_run():
    length = 2048
    x0, x1, banks = lms_inputs(length)
    erase = np.zeros(length + 8, dtype=bool)
    trace = []
    model.lms_equalize(x0, x1, erase, length, False, banks, [0, 0], SYNC, True, trace)
    table = np.asarray(banks[0]["coef"]).reshape(-1)
    # Nothing applies before beat 16, and the copy moves after it
    assert all(np.array_equal(c, table) for c in trace[: model.LMS_DELAY])
    assert not np.array_equal(trace[-1], table)

    # An erased run at columns 400 to 499 stops beats 98 to 126, so beats 113 to 142 share one copy
    erase[400 + 8 : 500 + 8] = True
    trace = []
    model.lms_equalize(x0, x1, erase, length, False, banks, [0, 0], SYNC, True, trace)
    held = trace[97 + model.LMS_DELAY : 126 + model.LMS_DELAY + 1]
    assert all(np.array_equal(c, held[0]) for c in held)


def test_lms_restarts_on_a_bank_change_and_carries_otherwise():
    length = 3000
    x0, x1, banks = lms_inputs(length)
    erase = np.zeros(length + 8, dtype=bool)
    plain = plain_streams(x0, x1, length, banks, [0, 1, 1])
    changed = model.lms_equalize(x0, x1, erase, length, False, banks, [0, 1, 1], SYNC, True)
    kept = model.lms_equalize(x0, x1, erase, length, False, banks, [0, 0, 0], SYNC, True)
    # Segment 1 warm-up gives no updates, so its first 32 beats use bank 1 as in the table
    assert np.array_equal(changed[1][:, :128], plain[1][:, :128])
    # On one bank the overlap is equalized with the adapted copy
    assert not np.array_equal(kept[1][:, :64], plain_streams(x0, x1, length, banks, [0, 0, 0])[1][:, :64])
    # Segment 2 stays on bank 1, so it carries on
    assert not np.array_equal(changed[2][:, :64], plain[2][:, :64])


def test_segment_parts():
    length = 2 * 1024 + 10
    assert model.num_segments(length) == 3
    assert model.segment_parts(length, 0) == (0, 0, 1024, 1088)
    assert model.segment_parts(length, 1) == (960, 1024, 2048, 2058)
    assert model.segment_parts(length, 2) == (1984, 2048, 2058, 2058)
    assert model.segment_parts(1024, 0) == (0, 0, 1024, 1024)


# Output stream


def test_packetize_two_track_partial_beat():
    out = np.arange(10).reshape(5, 2) + 0x80
    beats = model.packetize(out, 0x1234, 0x04, False)
    assert len(beats) == 2
    assert beats[0] == (0x8786858483828180, 0xFF, 0, 0x1234)
    assert beats[1] == (0x8988, 0x03, 1, 0x041234)
    assert model.format_beat(beats[1]) == "0000000000008988 03 1 041234"


def test_packetize_conventional_empty_and_overflow():
    out = np.array([[0xA1, 0], [0x21, 0], [0xBF, 0], [0x1F, 0]])
    beats = model.packetize(out, 7, 0, True)
    assert beats == [(0x001F00BF002100A1, 0x55, 1, 7)]
    assert model.packetize(np.zeros((0, 2)), 9, 0x01, False) == [(0, 0, 1, 0x010009)]
    cut = model.packetize(np.full((12, 2), 0x80), 3, 0x08, False, overflow_cut=5)
    assert [b[1] for b in cut] == [0xFF, 0x03, 0x00]
    assert [b[2] for b in cut] == [0, 0, 1]
    assert cut[-1][3] == 0x080003


# Against the plant


@pytest.fixture(scope="module")
def tables():
    path = design_tables.default_path()
    if not path.exists():
        pytest.fail(f"{path.name} is missing, run design_tables.py")
    return design_tables.load(path)


def plant_sector(mode, length, offset, snr, seed):
    rng = np.random.default_rng(seed)
    tracks = 1 if mode == flt.MODE_CONV else 2
    data = rng.integers(0, 2, (tracks, length + 8))
    data[:, :8] = [(SYNC >> (7 - i)) & 1 for i in range(8)]
    islands = flt.media(length + 8, mode, rng, data)
    x = flt.lanes(islands, mode, offset, snr, rng)
    return x, data[:, 8:].T


def test_tables_fit_their_fields(tables):
    assert tables["generated"].startswith("Generated by dv/model/design_tables.py")
    for name, kind in itertools.product(("dual", "srtr", "conv"), ("sets", "centred_sets")):
        bins = tables[kind][name]["bins"]
        assert len(bins) == 16
        for entry in bins:
            coef = np.array(entry["coef"])
            assert coef.shape == (2, 2, 12)
            assert coef.min() >= -512 and coef.max() <= 511
            for tap in entry["target"]:
                assert all(-64 <= tap[key] <= 63 for key in ("h0", "h1", "h2", "g1", "g2"))
                assert -32 <= tap["p1"] <= 31 and -32 <= tap["p2"] <= 31


# Column-synchronous samples take the tables designed on centred samples
def test_dual_reader_fixed_and_float_agree_at_high_snr(tables):
    bins = tables["centred_sets"]["dual"]["bins"]
    length = 2100
    x, truth = plant_sector(flt.MODE_DUAL, length, 0.0, 30.0, 5)
    erase = np.zeros(length + 8, bool)
    banks = [1, 1, 1]
    fixed = model.detect_sector(x[0], x[1], erase, length, 2, bins, banks, SYNC, 4)
    bits, _ = flt.detect_sector(x[0], x[1], erase, length, 2, [b["float"] for b in bins], banks, model.init_state(SYNC, False))
    hard = fixed >> 7
    assert np.mean(hard != truth) < 1e-3
    assert np.mean(bits != truth) < 1e-3
    assert np.mean(hard != bits) < 1e-3


def test_conventional_sector_decodes_at_high_snr(tables):
    bins = tables["centred_sets"]["conv"]["bins"]
    length = 1500
    x, truth = plant_sector(flt.MODE_CONV, length, 0.0, 40.0, 6)
    erase = np.zeros(length + 8, bool)
    out = model.detect_sector(x[0], x[1], erase, length, 0, bins, [1, 1], SYNC, 4)
    assert np.mean((out[:, 0] >> 7) != truth[:, 0]) < 1e-2
    assert np.all(out[:, 1] == 0)


# Front end


def quiet_cfg(**fields):
    cfg = dict(model.FE_RESET, bl_shift=0, gain_shift=0, guard=0)
    cfg.update(fields)
    return cfg


def afe_from_samples(r0, r1=None):
    r0 = np.asarray(r0, dtype=np.int64)
    r1 = np.zeros_like(r0) if r1 is None else np.asarray(r1, dtype=np.int64)
    return np.stack([r0.reshape(-1, 4), r1.reshape(-1, 4)])


def test_ingress_unity_gain_and_asymmetry():
    x = np.array([100, -100, 5, -128] * 4)
    z, flag, frozen = model.ingress(afe_from_samples(x), quiet_cfg(), 2, 0)
    assert list(z[0][:4]) == [100, -100, 5, -128]
    z, _, _ = model.ingress(afe_from_samples(x), quiet_cfg(asym=16), 2, 0)
    assert list(z[0][:3]) == [100 - 9, -100 - 9, 5]
    assert flag[0][3] and not flag[0][2]
    assert frozen[0]


def test_ingress_zero_before_run_start():
    x = np.full(24, 20)
    z, _, _ = model.ingress(afe_from_samples(x), quiet_cfg(), 2, 2)
    assert np.all(z[0][:8] == 0) and np.all(z[0][8:] == 20)


def test_baseline_update_lands_eight_clocks_later():
    # Every clock of 10s gives Eb = 4 * (10 - 48) = -152, which moves B by
    # -152 at bl_shift 8, so floor(B / 256) turns -1 after the first update.
    x = np.full(4 * 12, 10)
    z, _, _ = model.ingress(afe_from_samples(x), quiet_cfg(bl_shift=8), 2, 0)
    per_clock = z[0].reshape(-1, 4)[:, 0]
    assert list(per_clock[:8]) == [10] * 8
    assert per_clock[8] == 11


def test_gain_loop_and_freeze():
    x = np.full(4 * 12, 60)
    z, _, _ = model.ingress(afe_from_samples(x), quiet_cfg(gain_shift=6), 2, 0)
    per_clock = z[0].reshape(-1, 4)[:, 0]
    assert per_clock[7] == 60 and per_clock[8] < 60

    # A saturated sample on reader 1 freezes both loops in dual-reader mode only
    r1 = np.zeros(4 * 12, dtype=np.int64)
    r1[::4] = 127
    for mode, moved in ((2, False), (0, True)):
        z, _, frozen = model.ingress(afe_from_samples(x, r1), quiet_cfg(gain_shift=6), mode, 0)
        assert np.all(frozen) != moved
        assert (z[0].reshape(-1, 4)[8, 0] < 60) == moved


def test_erasure_guard_and_asperity():
    x = np.zeros(32, dtype=np.int64)
    x[5] = -128
    x[20] = 127
    _, flag, _ = model.ingress(afe_from_samples(x), quiet_cfg(guard=3), 2, 0)
    assert list(np.nonzero(flag[0])[0]) == [5, 20]

    # The guard extends only the asperity flag, here of clock 2
    x = np.zeros(32, dtype=np.int64)
    x[8:12] = 100
    x[13] = 127
    _, flag, _ = model.ingress(afe_from_samples(x), quiet_cfg(guard=3, ta_shift=0, ta_thresh=99), 2, 0)
    assert list(np.nonzero(flag[0])[0]) == [8, 9, 10, 11, 12, 13, 14]
    _, flag, _ = model.ingress(afe_from_samples(x), quiet_cfg(guard=0, ta_shift=0, ta_thresh=99), 2, 0)
    assert list(np.nonzero(flag[0])[0]) == [8, 9, 10, 11, 13]

    x = np.full(32, 100)
    _, flag, _ = model.ingress(afe_from_samples(x), quiet_cfg(ta_shift=0, ta_thresh=99), 2, 0)
    assert np.all(flag[0])
    _, flag, _ = model.ingress(afe_from_samples(x), quiet_cfg(ta_shift=0, ta_thresh=100), 2, 0)
    assert not np.any(flag[0])


def test_interpolator_reproduces_samples_and_cubics():
    z = np.array([3, -7, 20, 11, -4, 9])
    flags = np.zeros(6, dtype=bool)
    assert model.interpolate(z, flags, 2, 0) == (20, False)

    # The rows follow a smooth quadratic to the nearest step
    q = np.array([(n - 2) ** 2 for n in range(8)])
    y, _ = model.interpolate(q, np.zeros(8, bool), 3, 128)
    assert y == round(1.5**2)
    flags[4] = True
    assert model.interpolate(z, flags, 2, 0)[1]
    assert not model.interpolate(z, flags, 1, 0)[1]


def unit_stream(bits, pad=0):
    """Samples of +1 and -1 that leave the timing loop idle, since the
    Mueller-Muller error of such a stream is zero."""
    return np.concatenate([2 * np.asarray(bits) - 1, -np.ones(pad, dtype=np.int64)])


def marked_stream(mark, position, total, rng, spacing=1):
    bits = rng.integers(0, 2, total)
    bits[position - 40 : position + 1] = 0
    for i in range(16):
        bits[position - (15 - i) * spacing] = (mark >> (15 - i)) & 1
    return bits


def test_nco_example_instants():
    afe = afe_from_samples(np.zeros(4 * 50, dtype=np.int64))
    cfg = quiet_cfg(nco_step=0x4CCCCD, preamble_len=0, sync_win_start=64, sync_win_len=16)
    out = model.frontend_sector(afe, cfg, 2, 10)
    first = out["instants"][:7]
    assert first[:4] == [(0, 0), (1, 51), (2, 102), (3, 153)]
    assert [n for n, _ in first[4:7]] == [4, 6, 7]


def loop_step(cfg, out, q, integ, kp):
    """NCO step of clock q by the loop equation, for a run that starts at clock 0."""
    late = q - model.LOOP_DELAY
    err = out["errors"][late] if late >= 0 and not out["frozen"][late] else 0
    step = cfg["nco_step"] + (integ >> 8) + ((err << 14) >> kp)
    return min((1 << 24) - 1, max(1 << 22, step))


@pytest.mark.parametrize("acq_len,fresh", [(40, False), (41, False), (20, True)])
def test_integrator_holds_for_half_the_acquisition(acq_len, fresh):
    # A run that starts a read holds through all of acquisition
    rng = np.random.default_rng(11)
    x0 = rng.integers(-60, 61, 4 * 70)
    cfg = quiet_cfg(acq_len=acq_len, acq_kp_shift=8, acq_ki_shift=6, trk_kp_shift=10, trk_ki_shift=9, nco_step=0x4CCCCD, preamble_len=0, sync_win_start=64, sync_win_len=16)
    out = model.frontend_sector(afe_from_samples(x0), cfg, 0, 200, fresh=fresh)
    hold = acq_len if fresh else acq_len // 2
    assert hold == 20

    # Conventional mode acquires with the proportional shift one smaller, and the wide run tracks
    # with the shifts one gear wider from error clock 20 on
    def shifts(since):
        return (7, 6) if since < acq_len else (9, 7) if fresh else (10, 9)

    # Only the proportional path moves the step while the integrator holds
    for q in range(model.LOOP_DELAY + hold + 1):
        assert out["steps"][q] == loop_step(cfg, out, q, 0, shifts(q - model.LOOP_DELAY)[0])
    assert sum(out["errors"][q] != 0 for q in range(hold)) > hold // 2

    # The error of clock 20 is the first one integrated
    first = out["errors"][hold]
    assert first != 0 and not out["frozen"][hold]
    integ = (first << 16) >> shifts(hold)[1]
    q = model.LOOP_DELAY + hold + 1
    assert out["steps"][q] == loop_step(cfg, out, q, integ, shifts(hold + 1)[0])


def test_integrator_runs_from_the_start_when_acquisition_is_one_clock():
    rng = np.random.default_rng(14)
    x0 = rng.integers(-60, 61, 4 * 70)
    cfg = quiet_cfg(acq_len=1, acq_kp_shift=8, acq_ki_shift=6, trk_kp_shift=10, trk_ki_shift=9, nco_step=0x4CCCCD, preamble_len=0, sync_win_start=64, sync_win_len=16)
    out = model.frontend_sector(afe_from_samples(x0), cfg, 0, 200, fresh=False)
    q = model.LOOP_DELAY
    assert out["steps"][q] == loop_step(cfg, out, q, 0, 7)
    integ = (out["errors"][0] << 16) >> 6
    assert integ != 0
    assert out["steps"][q + 1] == loop_step(cfg, out, q + 1, integ, 10)


@pytest.mark.parametrize("mode,kp", [(0, 7), (2, 8)])
def test_conventional_mode_acquires_one_shift_wider(mode, kp):
    rng = np.random.default_rng(14)
    x0 = rng.integers(-60, 61, 4 * 70)
    x1 = rng.integers(-60, 61, 4 * 70)
    cfg = quiet_cfg(acq_len=40, acq_kp_shift=8, acq_ki_shift=6, trk_kp_shift=10, trk_ki_shift=9, nco_step=0x4CCCCD, preamble_len=0, sync_win_start=64, sync_win_len=16)
    out = model.frontend_sector(afe_from_samples(x0, x1), cfg, mode, 200, fresh=False)
    for q in range(model.LOOP_DELAY, model.LOOP_DELAY + 10):
        assert out["steps"][q] == loop_step(cfg, out, q, 0, kp)
    assert any(out["errors"][q] for q in range(10))


@pytest.mark.parametrize("fresh,mode", [(False, 0), (True, 0), (True, 2)])
def test_tracking_gears_narrow_the_loop(fresh, mode):
    # With acq_len 2 the gears change at error clocks 16 and 64, and a run that starts a read
    # tracks one gear wider up to clock 8 and holds its integrator for both clocks. Only
    # acquisition differs in dual-reader mode.
    rng = np.random.default_rng(15)
    x0 = rng.integers(-60, 61, 4 * 130)
    x1 = rng.integers(-60, 61, 4 * 130)
    cfg = quiet_cfg(acq_len=2, acq_kp_shift=8, acq_ki_shift=6, trk_kp_shift=9, trk_ki_shift=8, nco_step=0x4CCCCD, preamble_len=0, sync_win_start=64, sync_win_len=16)
    out = model.frontend_sector(afe_from_samples(x0, x1), cfg, mode, 400, fresh=fresh)
    assert out["qe"] > model.LOOP_DELAY + 70
    integ = 0
    for q in sorted(out["steps"]):
        since = q - model.LOOP_DELAY
        acq_kp = 7 if mode == 0 else 8
        kp, ki = (acq_kp, 6) if since < 2 else (9, 8) if since < 16 else (10, 10) if since < 64 else (11, 12)
        if fresh and 2 <= since < 8:
            kp, ki = 8, 6
        assert out["steps"][q] == loop_step(cfg, out, q, integ, kp)
        if since >= (2 if fresh else 1) and not out["frozen"][since]:
            integ += (out["errors"][since] << 16) >> ki


def test_frozen_clock_runs_at_the_average_frequency():
    # Clipped samples from clock 40 to 59 freeze the loop. Those clocks run the NCO at the average
    # of the integrator plus the proportional term, which follows the integrator through
    # acquisition.
    rng = np.random.default_rng(16)
    x0 = rng.integers(-60, 61, 4 * 130)
    x0[4 * 40 : 4 * 60 : 3] = 127
    cfg = quiet_cfg(acq_len=2, acq_kp_shift=8, acq_ki_shift=6, trk_kp_shift=9, trk_ki_shift=8, nco_step=0x4CCCCD, preamble_len=0, sync_win_start=64, sync_win_len=16)
    out = model.frontend_sector(afe_from_samples(x0), cfg, 2, 400, fresh=False)
    assert sum(out["frozen"][since] for since in range(38, 62)) >= 20
    integ = 0
    freq = 0
    coasted = 0
    for q in sorted(out["steps"]):
        since = q - model.LOOP_DELAY
        if since < 0:
            continue
        kp, ki = (8, 6) if since < 2 else (9, 8) if since < 16 else (10, 10) if since < 64 else (11, 12)
        frozen = out["frozen"][since]
        err = 0 if frozen else out["errors"][since]
        prop = (err << 14) >> kp
        if since < 2:
            freq = integ
            assert out["steps"][q] == loop_step(cfg, out, q, integ, kp)
        elif frozen:
            coasted += 1
            assert out["steps"][q] == cfg["nco_step"] + (freq >> 8)
        else:
            assert out["steps"][q] == loop_step(cfg, out, q, integ, kp)
            freq += (integ + (prop << 8) - freq) >> 8
        if since >= 1:
            integ += (err << 16) >> ki
    assert coasted >= 20 and freq != integ


def test_dual_detector_takes_a_quarter_of_the_other_reader():
    # Reader 0 alone would slice 10 as +1, but 4 * 10 - 60 < 0 makes it -1
    y = [[10, -30], [60, 50]]
    assert model.mm_error(y, 1, True) == 30 + 10 + 50 - 60
    assert model.mm_error(y, 1, False) == -30 + 10

    # The first 12 clocks run at the nominal step, so y0 and y1 are the samples
    rng = np.random.default_rng(21)
    x0 = rng.integers(-60, 61, 4 * 80)
    x1 = rng.integers(-60, 61, 4 * 80)
    cfg = quiet_cfg(preamble_len=0, sync_win_start=64, sync_win_len=16)
    dual = model.frontend_sector(afe_from_samples(x0, x1), cfg, 2, 200)
    conv = model.frontend_sector(afe_from_samples(x0, x1), cfg, 0, 200)

    def decide(own, other):
        return np.where(4 * own - other >= 0, 1, -1)

    d0 = decide(x0, x1)
    d1 = decide(x1, x0)
    e_dual = x0[1:] * d0[:-1] - x0[:-1] * d0[1:] + x1[1:] * d1[:-1] - x1[:-1] * d1[1:]
    d = np.where(x0 >= 0, 1, -1)
    e_conv = x0[1:] * d[:-1] - x0[:-1] * d[1:]
    for q in range(model.LOOP_DELAY):
        low = max(4 * q - 1, 0)
        assert dual["errors"][q] == int(e_dual[low : 4 * q + 3].sum()) >> 1
        assert conv["errors"][q] == int(e_conv[low : 4 * q + 3].sum())


def test_conventional_detector_drops_weak_terms_after_acquisition():
    y = [[30, -12, -40], [0, 0, 0]]
    assert model.mm_error(y, 1, False, True) == 0
    assert model.mm_error(y, 2, False, True) == 0
    y[0][1] = -16
    assert model.mm_error(y, 1, False, True) == -16 - 30 * -1

    # With acq_len 3 the clocks from 3 on are gated, and the first 12 run at the nominal step
    rng = np.random.default_rng(22)
    x0 = rng.integers(-60, 61, 4 * 80)
    cfg = quiet_cfg(acq_len=3, preamble_len=0, sync_win_start=64, sync_win_len=16)
    out = model.frontend_sector(afe_from_samples(x0), cfg, 0, 200)
    d = np.where(x0 >= 0, 1, -1)
    e = x0[1:] * d[:-1] - x0[:-1] * d[1:]
    strong = (np.abs(x0[1:]) >= 16) & (np.abs(x0[:-1]) >= 16)
    for q in range(model.LOOP_DELAY):
        low = max(4 * q - 1, 0)
        terms = e[low : 4 * q + 3] * (strong[low : 4 * q + 3] if q >= 3 else 1)
        assert out["errors"][q] == int(terms.sum())
    assert any(out["errors"][q] != int(e[4 * q - 1 : 4 * q + 3].sum()) for q in range(3, model.LOOP_DELAY))


def test_missed_mark_ends_on_the_count_not_the_window_close():
    # All -1 samples never match and leave the loop idle, so clock q holds
    # samples 4q to 4q + 3. The 24 samples of the sector are counted by
    # clock 2, but the window ends at sample 121, so clock 30 still has
    # sample 120 inside it and the window is seen to close in clock 31,
    # while the rule gives qe = ceil(121 / 4) - 1 = 30.
    x0 = -np.ones(4 * 40, dtype=np.int64)
    cfg = quiet_cfg(preamble_len=0, sync_tol=0, sync_win_start=64, sync_win_len=57)
    afe = afe_from_samples(x0)
    out = model.frontend_sector(afe[:, :31], cfg, 2, 8)
    assert out["qe"] == 30 and out["status"] == model.ST_SYNC_MISS
    assert max(out["steps"]) == 30

    # An abort after qe is a normal end, one in qe truncates before the close
    after = model.frontend_sector(afe, cfg, 2, 8, qa=31)
    assert after["qe"] == 30 and after["status"] == model.ST_SYNC_MISS
    inside = model.frontend_sector(afe, cfg, 2, 8, qa=30)
    assert inside["status"] == model.ST_TRUNCATED

    # A run that starts after the window ends on its count, eight a clock
    late = model.frontend_sector(afe[:, :38], cfg, 2, 8, qv=35)
    assert late["qe"] == 37 and late["status"] == model.ST_SYNC_MISS


@pytest.mark.parametrize("qv,qe", [(0, 78), (1, 78), (10, 78), (28, 78), (40, 89)])
def test_missed_mark_counts_the_clocks_before_the_run_twice(qv, qe):
    # 400 samples, one instant a sample: the first 2 qv + 21 clocks count 8
    # each, the rest 4, so a run from any qv ends 84 samples before sample
    # 400. A run that starts at 40 is still counting twice there and ends later.
    x0 = -np.ones(4 * 200, dtype=np.int64)
    cfg = quiet_cfg(preamble_len=0, sync_tol=0, sync_win_start=64, sync_win_len=57)
    out = model.frontend_sector(afe_from_samples(x0), cfg, 2, 384, qv=qv)
    assert out["qe"] == qe and out["status"] == model.ST_SYNC_MISS


@pytest.mark.parametrize("offset", [-0.001, 0.0, 0.001])
def test_missed_mark_ends_on_its_own_instants(offset):
    # A sector whose run is idle at a step off nominal ends where its own
    # instants reach the count
    x0 = -np.ones(4 * 4000, dtype=np.int64)
    step = int(0x4CCCCD * (1 + offset))
    cfg = quiet_cfg(nco_step=step, preamble_len=256, sync_tol=0, sync_win_start=156, sync_win_len=176)
    out = model.frontend_sector(afe_from_samples(x0), cfg, 2, 12000)
    clocks = [n // 4 for n, _ in out["instants"]]
    weights = [2 if q < model.CHAIN_GAP else 1 for q in clocks]
    total = 256 + 16 + 12000
    before = sum(w for q, w in zip(clocks, weights) if q < out["qe"])
    assert before < total <= sum(weights)
    assert out["qe"] == clocks[-1]
    assert 0 <= total * step / model.PHASE_ONE - 84 - 4 * out["qe"] < 8


@pytest.mark.parametrize("position", [101, 102, 103, 104])
def test_sync_mark_found_at_every_position_of_a_clock(position):
    rng = np.random.default_rng(position)
    mark = 0xA3C5
    bits = marked_stream(mark, position, 400, rng)
    x0 = unit_stream(bits)
    x1 = -x0
    cfg = quiet_cfg(sync_pattern=mark, sync_tol=0, sync_win_start=64, sync_win_len=96)
    out = model.frontend_sector(afe_from_samples(x0, x1), cfg, 2, 100)
    assert out["sync_found"] and out["ks"] == position
    assert list(out["x0"]) == list(x0[position - 7 : position + 101])
    assert list(out["x1"]) == list(x1[position - 7 : position + 101])
    assert out["qe"] == (position + 100) // 4
    assert out["status"] == 0


def test_sync_tolerance_and_window():
    rng = np.random.default_rng(1)
    mark = 0xA3C5
    bits = marked_stream(mark, 150, 400, rng)
    bits[140] ^= 1
    bits[145] ^= 1
    x0 = unit_stream(bits)
    found = model.frontend_sector(afe_from_samples(x0), quiet_cfg(sync_pattern=mark, sync_tol=2, sync_win_start=64, sync_win_len=96), 2, 50)
    assert found["ks"] == 150
    strict = model.frontend_sector(afe_from_samples(x0), quiet_cfg(sync_pattern=mark, sync_tol=1, sync_win_start=64, sync_win_len=96), 2, 50)
    assert not strict["sync_found"]
    assert strict["status"] == model.ST_SYNC_MISS

    # The count of its own instants decides the end of a missed sector
    clocks = [n // 4 for n, _ in strict["instants"]]
    counted = sum(2 if q < model.CHAIN_GAP else 1 for q in clocks)
    assert counted >= 256 + 16 + 50 > counted - (2 if strict["qe"] < model.CHAIN_GAP else 1) * clocks.count(strict["qe"])
    assert strict["qe"] == clocks[-1] > 40
    outside = model.frontend_sector(afe_from_samples(x0), quiet_cfg(sync_pattern=mark, sync_tol=2, sync_win_start=64, sync_win_len=86), 2, 50)
    assert not outside["sync_found"]


def test_srtr_mark_on_every_second_sample():
    rng = np.random.default_rng(2)
    mark = 0x5A3C
    bits = marked_stream(mark, 180, 600, rng, spacing=2)
    x0 = unit_stream(bits)
    cfg = quiet_cfg(sync_pattern=mark, sync_tol=0, sync_win_start=64, sync_win_len=200)
    out = model.frontend_sector(afe_from_samples(x0), cfg, 1, 40)
    assert out["ks"] == 180
    assert list(out["x0"]) == list(x0[182 - 16 : 182 + 80 : 2])
    assert list(out["x1"]) == list(x0[183 - 16 : 183 + 80 : 2])
    assert out["qe"] == (180 + 2 * 40 + 1) // 4


def test_conventional_lane_one_zero_and_abort():
    rng = np.random.default_rng(3)
    mark = 0xA3C5
    bits = marked_stream(mark, 120, 400, rng)
    x0 = unit_stream(bits)
    cfg = quiet_cfg(sync_pattern=mark, sync_tol=0, sync_win_start=64, sync_win_len=96)
    out = model.frontend_sector(afe_from_samples(x0, x0), cfg, 0, 100)
    assert np.all(out["x1"] == 0)

    # An abort in clock 40 keeps the columns whose sample came before sample 160
    cut = model.frontend_sector(afe_from_samples(x0, x0), cfg, 0, 100, qa=40)
    assert cut["length"] == 160 - 121
    assert cut["status"] == model.ST_TRUNCATED
    early = model.frontend_sector(afe_from_samples(x0, x0), cfg, 0, 100, qa=25)
    assert early["length"] == 0 and early["status"] == model.ST_TRUNCATED
    late = model.frontend_sector(afe_from_samples(x0, x0), cfg, 0, 100, qa=80)
    assert late["length"] == 100 and late["status"] == 0


def test_bank_entry_words_round_trip(tables):
    entry = tables["sets"]["srtr"]["bins"][7]
    words = model.encode_entry(entry)
    assert words == entry["words"]
    back = model.decode_entry(words)
    assert np.array_equal(back["coef"], np.array(entry["coef"]))
    assert back["target"] == entry["target"]
    assert words[28:] == [0, 0, 0, 0]

    # Coefficient 1 of the entry sits in bits 25:16 of word 0
    assert (words[0] >> 16) & 0x3FF == entry["coef"][0][0][1] & 0x3FF


# Sequencer and the run entry


def write_stimulus(directory, afe, gate, descs, writes):
    records = np.zeros((afe.shape[1], 9), dtype=np.int64)
    records[:, 0:4] = afe[0]
    records[:, 4:8] = afe[1]
    records[:, 8] = gate
    records.astype(np.int8).tofile(directory / "afe.bin")
    with open(directory / "desc.txt", "w") as handle:
        for d in descs:
            handle.write(f"{d['clock']} {d['tag']} {d['mode']} {d['length']} {d['bank_auto']} {d['bank_init']} {d['lms_en']} {d['last']}\n")
    with open(directory / "apb.txt", "w") as handle:
        for clock, addr, data in writes:
            handle.write(f"{clock} {addr:04x} {data:08x}\n")


def descriptor(clock, tag, length=300, last=1, mode=2, bank=0):
    return {"clock": clock, "tag": tag, "mode": mode, "length": length, "bank_auto": 0, "bank_init": bank, "lms_en": 0, "last": last}


def gate_window(clocks, rise, fall):
    gate = np.zeros(clocks, dtype=bool)
    gate[rise:fall] = True
    return gate


def test_back_to_back_sectors_follow_the_extent():
    afe = np.zeros((2, 700, 4), dtype=np.int64)
    gate = gate_window(700, 100, 650)
    packets = model.sequence(afe, gate, [descriptor(3, 7, last=0), descriptor(4, 8, last=1)], [])
    assert [p["desc"]["tag"] for p in packets] == [7, 8]
    assert packets[0]["start"] == 101
    # One instant a sample, and the first 21 clocks count twice
    nominal = 256 + 16 + 300
    qe = -(-nominal // 4) - 1 - model.CHAIN_GAP
    assert packets[0]["fe"]["qe"] == qe
    assert packets[1]["start"] == 101 + qe + 21
    assert all(p["fe"]["status"] == model.ST_SYNC_MISS for p in packets)

    # The gate held high past a last sector starts nothing more
    assert len(model.sequence(afe, gate, [descriptor(3, 7, last=1), descriptor(4, 8, last=1)], [])) == 1


def test_gate_fall_truncates_and_abandons_the_read():
    afe = np.zeros((2, 900, 4), dtype=np.int64)
    gate = gate_window(900, 100, 300)
    descs = [descriptor(3, 20, last=0), descriptor(4, 21, last=0), descriptor(5, 22, last=1)]
    packets = model.sequence(afe, gate, descs, [])
    assert [p["desc"]["tag"] for p in packets] == [20, 21, 22]
    # The fall comes at sector sample 276, inside the reset window (64 to 320)
    assert packets[1]["fe"]["status"] == model.ST_TRUNCATED
    assert packets[2]["retired"] and packets[2]["status"] == model.ST_ABANDONED


def test_late_descriptor_pairs_or_is_retired():
    afe = np.zeros((2, 900, 4), dtype=np.int64)
    gate = gate_window(900, 100, 800)
    packets = model.sequence(afe, gate, [descriptor(140, 5)], [])
    assert packets[0]["qv"] == 140 + 2 - 101

    # A descriptor taken in the clock of the rise is late by one clock
    packets = model.sequence(afe, gate, [descriptor(100, 5)], [])
    assert packets[0]["qv"] == 1

    # Gate up and down with an empty queue, then a read's descriptors arrive
    gate = gate_window(900, 100, 120)
    packets = model.sequence(afe, gate, [descriptor(300, 30, last=0), descriptor(301, 31, last=1)], [])
    assert [(p["desc"]["tag"], p["status"]) for p in packets] == [(30, model.ST_DESC_LATE), (31, model.ST_ABANDONED)]

    # Taken in the clock before the fall is too late as well
    gate = gate_window(900, 100, 150)
    packets = model.sequence(afe, gate, [descriptor(149, 40)], [])
    assert packets[0]["retired"] and packets[0]["status"] == model.ST_DESC_LATE


def test_late_descriptor_must_come_by_the_sync_deadline():
    # The window ends at sample 1,264, so the deadline is sector clock 316
    afe = np.zeros((2, 3000, 4), dtype=np.int64)
    gate = gate_window(3000, 999, 2990)
    writes = [(0, 0x0118, (1200 << 16) | 64)]
    descs = [descriptor(1313, 5, last=0), descriptor(1320, 6, last=1)]
    packets = model.sequence(afe, gate, descs, writes)
    assert packets[0]["start"] == 1000 and packets[0]["qv"] == 315
    assert packets[0]["fe"]["status"] == model.ST_SYNC_MISS
    assert packets[1]["start"] == 1000 + packets[0]["fe"]["qe"] + 21

    # One clock later the sector is DESC_LATE, the read ends with it and the gate, still high,
    # starts nothing more, so descriptor 7 stays queued
    descs = [descriptor(1314, 5, last=0), descriptor(1320, 6, last=1), descriptor(1400, 7, last=1)]
    packets = model.sequence(afe, gate, descs, writes)
    assert [(p["desc"]["tag"], p["status"]) for p in packets] == [(5, model.ST_DESC_LATE), (6, model.ST_ABANDONED)]

    # Descriptor 7 starts the next read, which waits for no deadline of an earlier sector
    gate[1500:1600] = False
    packets = model.sequence(afe, gate, descs, writes)
    assert [p["desc"]["tag"] for p in packets] == [5, 6, 7]
    assert packets[2]["start"] == 1601 and not packets[2]["retired"] and packets[2]["qv"] == 0
    assert packets[2]["integ0"] == 0


def test_gate_fall_before_the_sync_deadline_gives_one_late_sector():
    afe = np.zeros((2, 3000, 4), dtype=np.int64)
    writes = [(0, 0x0118, (1200 << 16) | 64)]
    descs = [descriptor(2000, 5, last=1), descriptor(2001, 6, last=1)]
    # The fall in sector clock 315 aborts in clock 316, the deadline
    gate = gate_window(3000, 999, 1315)
    packets = model.sequence(afe, gate, descs, writes)
    assert [(p["desc"]["tag"], p["status"]) for p in packets] == [(5, model.ST_DESC_LATE)]


def test_run_starts_sixteen_clocks_after_an_abort():
    # The gate falls in clock 150 (abort in 151) and rises in clock 153, so the next sector
    # starts in clock 154 and runs from sector clock 13
    afe = np.zeros((2, 1200, 4), dtype=np.int64)
    gate = gate_window(1200, 100, 1100)
    gate[150:153] = False
    packets = model.sequence(afe, gate, [descriptor(3, 1), descriptor(4, 2)], [])
    assert [p["start"] for p in packets] == [101, 154]
    assert packets[0]["fe"]["status"] == model.ST_TRUNCATED
    assert packets[1]["qv"] == 13

    # A context that becomes valid after the gap is not delayed
    packets = model.sequence(afe, gate, [descriptor(3, 1), descriptor(180, 2)], [])
    assert packets[1]["qv"] == 182 - 154


def register_writes(entry_words, bank, cfg, clock=0):
    writes = []
    for word, value in enumerate(entry_words):
        writes.append((clock + word, 0x1000 + bank * 0x80 + 4 * word, value))
    clock += len(entry_words)
    writes.append((clock, 0x0008, 0x2))
    fields = {addr: 0 for addr in model.REG_FE}
    for addr, layout in model.REG_FE.items():
        for name, low, width in layout:
            fields[addr] |= (cfg[name] & ((1 << abs(width)) - 1)) << low
    for i, (addr, value) in enumerate(fields.items()):
        writes.append((clock + 1 + i, addr, value))
    return writes


def test_run_decodes_a_plant_sector(tmp_path, tables):
    rng = np.random.default_rng(8)
    length = 1500
    mode = flt.MODE_DUAL
    cfg = dict(model.FE_RESET, **model.DET_RESET)
    # A long preamble gives the loop time to learn the 0.1% offset after the
    # integrator hold, before the detector gain drops on random data.
    cfg.update(gain_shift=0, nco_step=0x4CCCCD, acq_len=128, preamble_len=600)
    cfg.update(sync_pattern=0xA3C5, sync_win_start=620, sync_win_len=240)
    data = rng.integers(0, 2, (2, length))
    written = flt.sector_bits(data, cfg["preamble_len"], cfg["sync_pattern"], 80, rng)
    islands = flt.media(written.shape[1], mode, rng, written)
    sector = flt.afe_sector(islands, mode, 1.2, 0.001, 0.0, 30.0, rng, start_nm=1.0)

    rise = 60
    afe = np.concatenate([np.zeros((2, rise + 1, 4), dtype=np.int64), sector], axis=1)
    gate = gate_window(afe.shape[1], rise, afe.shape[1])
    entry = tables["sets"]["dual"]["bins"][1]
    writes = register_writes(entry["words"], 3, cfg)
    write_stimulus(tmp_path, afe, gate, [descriptor(5, 0x1234, length=length, bank=3)], writes)
    assert model.main(["run", str(tmp_path)]) == 0

    lines = (tmp_path / "expected.txt").read_text().split()
    beats = [tuple(int(v, 16) for v in lines[i : i + 4]) for i in range(0, len(lines), 4)]
    assert len(beats) == length // 4
    assert beats[-1][2] == 1 and beats[-1][3] == 0x1234
    hard = np.array([[(b[0] >> (16 * i + 8 * t + 7)) & 1 for t in range(2)] for b in beats for i in range(4)])
    assert np.mean(hard != data.T) < 0.05

    # The same sector straight through the functions
    fe = model.frontend_sector(sector, cfg, mode, length)
    out = model.detect_sector(fe["x0"], fe["x1"], fe["erase"], length, mode, [model.decode_entry(entry["words"])], [0, 0], cfg["sync_pattern"], 4)
    assert model.packetize(out, 0x1234, 0, False) == beats


def test_run_fails_on_what_it_cannot_model(tmp_path):
    afe = np.zeros((2, 400, 4), dtype=np.int64)

    # A read that starts while a datapath reset may still be flushing
    gate = gate_window(400, 50, 400)
    gate[60:100] = False
    write_stimulus(tmp_path, afe, gate, [descriptor(3, 1)], [(40, 0x0008, 1)])
    assert model.main(["run", str(tmp_path)]) != 0


def test_datapath_reset_abandons_the_rest_of_the_read():
    afe = np.zeros((2, 900, 4), dtype=np.int64)
    gate = gate_window(900, 100, 850)
    descs = [descriptor(3, 256, last=0), descriptor(4, 257, last=0), descriptor(5, 258, last=1)]

    # flush_req rises in clock 301, inside sector 257 (clocks 243 to 384)
    packets = model.sequence(afe, gate, descs, [(300, 0x0008, 1)])
    assert [p["desc"]["tag"] for p in packets] == [256, 257, 258]
    assert packets[1]["start"] == 243 and not packets[1]["retired"]
    assert packets[2]["retired"] and packets[2]["status"] == model.ST_ABANDONED

    # The gate stays high after the reset, so nothing starts until it falls and rises
    gate = gate_window(4000, 100, 3000)
    gate[3100:3900] = True
    descs += [descriptor(6, 300, last=1)]
    packets = model.sequence(np.zeros((2, 4000, 4), dtype=np.int64), gate, descs, [(300, 0x0008, 1)])
    assert [p["desc"]["tag"] for p in packets] == [256, 257, 258, 300]
    assert packets[3]["start"] == 3101 and not packets[3]["retired"]


def test_datapath_reset_while_a_sector_waits_for_its_descriptor():
    afe = np.zeros((2, 3000, 4), dtype=np.int64)
    gate = gate_window(3000, 100, 2900)
    descs = [descriptor(400, 30, last=0), descriptor(401, 31, last=1)]
    packets = model.sequence(afe, gate, descs, [(200, 0x0008, 1)])
    assert [(p["desc"]["tag"], p["status"]) for p in packets] == [(30, model.ST_DESC_LATE), (31, model.ST_ABANDONED)]


def empty_reads(count, start, high=20, period=40):
    """Gate windows of reads that find the queue empty, and the clock after the last."""
    rises = [start + period * read for read in range(count)]
    return [(rise, rise + high) for rise in rises], rises[-1] + period


def test_pair_lost_after_255_owed_descriptors():
    reads, after = empty_reads(256, 100)
    clocks = after + 5000
    gate = np.zeros(clocks, dtype=bool)
    for rise, fall in reads:
        gate[rise:fall] = True

    # 255 owed descriptors are counted, the 256th late sector gives up pairing in its abort clock
    events = []
    model.sequence(np.zeros((2, clocks, 4), dtype=np.int64), gate, [], [], events)
    assert events == [("pair_lost", reads[-1][1] + 1)]
    events = []
    gate_255 = gate.copy()
    gate_255[reads[-1][0]:reads[-1][1]] = False
    model.sequence(np.zeros((2, clocks, 4), dtype=np.int64), gate_255, [], [], events)
    assert events == []

    # Later reads start nothing. Every descriptor is retired in the order taken, each read's first
    # one DESC_LATE and the rest ABANDONED.
    gate[after:after + 600] = True
    descs = [descriptor(after + 700 + tag, tag, last=1) for tag in range(255)]
    descs += [descriptor(after + 1000, 300, last=0), descriptor(after + 1001, 301, last=1)]
    descs += [descriptor(after + 100, 302, last=1)]
    events = []
    packets = model.sequence(np.zeros((2, clocks, 4), dtype=np.int64), gate, descs, [], events)
    assert all(p["retired"] for p in packets)
    assert [p["desc"]["tag"] for p in packets] == [302] + list(range(255)) + [300, 301]
    statuses = [p["status"] for p in packets]
    assert statuses == [model.ST_DESC_LATE] * 257 + [model.ST_ABANDONED]
    assert [kind for kind, _ in events] == ["pair_lost"]


def test_datapath_reset_ends_pair_lost():
    reads, after = empty_reads(256, 100)
    flush = after + 200
    rise = flush + model.FLUSH_GUARD + 100
    clocks = rise + 1000
    gate = np.zeros(clocks, dtype=bool)
    for start, fall in reads:
        gate[start:fall] = True
    gate[rise:rise + 800] = True

    # Descriptors taken before the reset are retired, the one taken after it pairs
    descs = [descriptor(after + 10, 400, last=1), descriptor(rise - 50, 401, last=1)]
    events = []
    packets = model.sequence(np.zeros((2, clocks, 4), dtype=np.int64), gate, descs, [(flush, 0x0008, 1)],
                             events)
    assert events == [("pair_lost", reads[-1][1] + 1), ("paired", flush + 1)]
    assert [(p["desc"]["tag"], p["retired"]) for p in packets] == [(400, True), (401, False)]
    assert packets[0]["status"] == model.ST_DESC_LATE
    assert packets[1]["start"] == rise + 1 and packets[1]["qv"] == 0

    # A reset written before pairing was given up does not end it
    events = []
    model.sequence(np.zeros((2, clocks, 4), dtype=np.int64), gate, descs, [(reads[-1][0], 0x0008, 1)],
                   events)
    assert [kind for kind, _ in events] == ["pair_lost"]


def test_read_during_the_flush_that_ends_pair_lost_is_owed(tmp_path):
    reads, after = empty_reads(256, 100)
    flush = after + 200
    pulse = flush + 5000
    during = flush + 1000
    rise = pulse + 500
    clocks = rise + 1000
    gate = np.zeros(clocks, dtype=bool)
    for start, fall in reads:
        gate[start:fall] = True
    gate[during:during + 40] = True
    gate[rise:rise + 800] = True

    # The read during the flush owes its descriptor, and the next read pairs with the one after it
    descs = [descriptor(pulse + 10, 500, last=1), descriptor(pulse + 11, 501, last=1)]
    events = []
    packets = model.sequence(np.zeros((2, clocks, 4), dtype=np.int64), gate, descs, [(flush, 0x0008, 1)],
                             events, flushes=[pulse])
    assert events == [("pair_lost", reads[-1][1] + 1), ("paired", flush + 1)]
    assert [(p["desc"]["tag"], p["retired"]) for p in packets] == [(500, True), (501, False)]
    assert packets[0]["status"] == model.ST_DESC_LATE
    assert packets[1]["start"] == rise + 1

    # The flush pulse comes from the stimulus, and without it such a read is refused
    write_stimulus(tmp_path, np.zeros((2, clocks, 4), dtype=np.int64), gate, descs, [(flush, 0x0008, 1)])
    assert model.main(["run", str(tmp_path)]) != 0
    (tmp_path / "flush.txt").write_text(f"{pulse}\n")
    assert model.main(["run", str(tmp_path)]) == 0


def test_reset_that_ends_pair_lost_inside_a_read_keeps_its_rest_abandoned():
    reads, after = empty_reads(256, 100)
    flush = after + 300
    pulse = flush + 50
    rise = pulse + 400
    clocks = rise + 1000
    gate = np.zeros(clocks, dtype=bool)
    for start, fall in reads:
        gate[start:fall] = True
    gate[rise:rise + 800] = True

    # The read of 600 to 602 is being retired when the reset comes, and its rest stays abandoned
    descs = [descriptor(after + 10, 600, last=0), descriptor(after + 11, 601, last=0)]
    descs += [descriptor(pulse + 100, 602, last=1), descriptor(pulse + 101, 603, last=1)]
    packets = model.sequence(np.zeros((2, clocks, 4), dtype=np.int64), gate, descs, [(flush, 0x0008, 1)],
                             flushes=[pulse])
    outcome = [(p["desc"]["tag"], p["retired"], p.get("status")) for p in packets]
    assert outcome == [(600, True, model.ST_DESC_LATE), (601, True, model.ST_ABANDONED),
                       (602, True, model.ST_ABANDONED), (603, False, None)]


def test_loop_integrator_is_carried_within_a_read():
    rng = np.random.default_rng(5)
    afe = rng.integers(-60, 60, (2, 2400, 4))
    gate = gate_window(2400, 100, 2350)
    descs = [descriptor(3, 1, last=0), descriptor(4, 2, last=1), descriptor(5, 3, last=1)]
    gate[1600:1700] = False
    # A short acquisition lets the first run reach the narrow gear and pass its own integrator on
    packets = model.sequence(afe, gate, descs, [(0, 0x0110, (128 << 16) | 10)])
    first, second, third = packets
    assert first["integ0"] == 0
    assert first["fe"]["learned"]

    # Back to back, so the second run takes I after the error of clock qe + 2
    qn = second["start"] + second["qv"] - first["start"]
    assert qn == first["fe"]["qe"] + 21
    expected, learned = model.carry_integ(first["fe"], qn)
    assert learned
    assert expected == first["fe"]["learned"][first["fe"]["qe"] + 2] != 0
    assert second["integ0"] == expected
    assert second["carried"]

    # The second descriptor had LAST, so the next read starts from zero
    assert third["integ0"] == 0


def test_gate_fall_in_the_end_clock_gives_a_fresh_run_at_the_next_rise():
    rng = np.random.default_rng(5)
    afe = rng.integers(-60, 60, (2, 3000, 4))
    gate = gate_window(3000, 100, 2950)
    descs = [descriptor(3, 1, last=0), descriptor(4, 2, last=1), descriptor(5, 3, last=1)]
    writes = [(0, 0x0110, (128 << 16) | 10)]
    first = model.sequence(afe, gate, descs, writes)[0]
    assert model.carry_integ(first["fe"], first["fe"]["qe"] + 21)[0] != 0

    # The gate falls in the sec_end clock of the first sector and rises again 100 clocks later
    gate[first["end"] : first["end"] + 100] = False
    packets = model.sequence(afe, gate, descs, writes)
    assert [(p["desc"]["tag"], p["retired"]) for p in packets] == [(1, False), (2, True), (3, False)]
    assert packets[0]["fe"]["status"] == model.ST_SYNC_MISS
    assert packets[1]["status"] == model.ST_ABANDONED
    assert packets[2]["start"] == first["end"] + 101
    assert packets[2]["integ0"] == 0 and not packets[2]["carried"]

    # One clock earlier the fall is an abort, which clears the integrator as before
    gate = gate_window(3000, 100, 2950)
    gate[first["end"] - 1 : first["end"] + 100] = False
    packets = model.sequence(afe, gate, descs, writes)
    assert packets[2]["start"] == first["end"] + 101 and packets[2]["integ0"] == 0


def test_short_run_passes_its_start_integrator_on():
    learned = {c: 1000 + c for c in range(740, 800)}
    fe = {"complete": True, "qe": 770, "learned": learned, "qv": 0, "acq_len": 96, "integ0": 77, "carried": False}

    # The taken clock 768 is the first of the narrow gear
    assert model.carry_integ(fe, 768 + model.CARRY_LAG) == (1768, True)
    assert model.carry_integ(fe, 767 + model.CARRY_LAG) == (77, False)
    assert model.carry_integ(dict(fe, carried=True), 767 + model.CARRY_LAG) == (77, True)


def test_carried_integrator_sets_the_step_after_the_first_error():
    rng = np.random.default_rng(6)
    afe = rng.integers(-60, 60, (2, 400, 4))
    cfg = dict(model.FE_RESET, gain_shift=0)
    out = model.frontend_sector(afe, cfg, 2, 100, integ0=256 * 1000)
    steps = out["steps"]
    assert all(steps[q] == cfg["nco_step"] for q in range(model.LOOP_DELAY))
    # The integrator holds in the first half of acquisition
    assert steps[model.LOOP_DELAY] == cfg["nco_step"] + 1000 + ((out["errors"][0] << 14) >> cfg["acq_kp_shift"])
# Head-offset estimator

import json  # noqa: E402

import offset_study  # noqa: E402

OFFSET_WORDS = pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases" / "offset_words.json"


def offset_words():
    words = json.loads(OFFSET_WORDS.read_text())["words"]
    return {index: int(word, 16) for index, word in enumerate(words)}


def test_offset_words_match_the_specification():
    w = model.est_words(offset_words())
    assert w["lower"][1:] == [4876, 5032, 5191, 5353, 5518, 5686, 5857, 6032, 6209, 6389, 6572, 6758, 6947, 7138, 7332]
    assert w["upper"][:15] == w["lower"][1:]
    assert w["hyst"] == 132
    assert w["dec"].tolist() == [[[-3, 15, -3], [1, -5, 1]], [[1, -3, 1], [-3, 15, -3]]]
    assert (w["own_c"], w["own_s"], w["near_c"], w["near_s"], w["far_c"], w["far_s"]) == (36, 9, 17, 4, 12, 3)


def test_bin_decision_example():
    w = model.est_words(offset_words())
    assert model.est_move(187500, 150000, 4, w) == (2, 2)
    assert model.est_move(195000, 150000, 4, w) == (4, 3)
    assert model.est_move(10**6, 1, 15, w) == (15, 15)
    assert model.est_move(1, 10**6, 0, w) == (0, 0)


def offset_sector(offset_nm, length, seed):
    rng = np.random.default_rng(seed)
    x, _ = offset_study.fe_lanes(flt.MODE_DUAL, offset_nm, length, rng)
    hist = np.zeros((2, model.EQ_HIST), dtype=np.int64)
    lanes = np.concatenate([hist, x], axis=1)
    return lanes[0], lanes[1], np.zeros(lanes.shape[1], dtype=bool)


@pytest.mark.parametrize("offset_nm", [0.1, 1.3, 2.4])
def test_estimator_matches_the_study(offset_nm):
    length = 4096
    x0, x1, erase, = offset_sector(offset_nm, length, int(offset_nm * 10))
    words = offset_words()
    est = model.offset_estimate(x0, x1, erase, length, model.MODE_DUAL, 1, 0, words)

    w = model.est_words(words)
    weights = {key: w[key] for key in ("own_c", "own_s", "near_c", "near_s", "far_c", "far_s")}
    x = np.stack([x0[model.EQ_HIST :], x1[model.EQ_HIST :]])
    products = offset_study.outer_cancelled(x, offset_study.decisions(x, w["dec"]), weights)
    tracker = offset_study.Tracker((w["lower"], w["upper"], w["hyst"]), 0)
    sums = products.reshape(2, -1, model.EST_WINDOW).sum(axis=2)
    assert est["in_force"] == [tracker.window(int(n), int(f)) for n, f in sums.T]
    assert est["seg_banks"] == [0] + [est["in_force"][4 * s + 3] for s in range(3)]
    assert est["bin_valid"] == 1 and sum(est["hist"]) == 16


def test_estimator_erasure_short_sector_and_modes():
    length = 2048
    x0, x1, erase = offset_sector(1.0, length, 3)
    words = offset_words()
    clean = model.offset_estimate(x0, x1, erase, length, model.MODE_DUAL, 1, 6, words)

    # A clipped sample drops five columns from both sums, and the window still decides
    erase[model.EQ_HIST + 700] = True
    est = model.offset_estimate(x0, x1, erase, length, model.MODE_DUAL, 1, 6, words)
    assert None not in est["in_force"]

    # Five columns either side of 513 reach windows 1 and 2, and only 2 has more than 128 of them
    erase[model.EQ_HIST + 513 : model.EQ_HIST + 640] = True
    est = model.offset_estimate(x0, x1, erase, length, model.MODE_DUAL, 1, 6, words)
    assert [w for w, b in enumerate(est["in_force"]) if b is None] == [2]
    erase[:] = False
    assert model.offset_estimate(x0, x1, erase, length, model.MODE_DUAL, 1, 6, words) == clean

    short = model.offset_estimate(x0, x1, erase, 255, model.MODE_DUAL, 1, 6, words)
    assert short["bin_valid"] == 0 and short["hist"] == [0] * 16 and short["seg_banks"] == [6]
    conv = model.offset_estimate(x0, x1, erase, length, model.MODE_CONV, 1, 6, {})
    assert conv["bin_valid"] == 0 and conv["seg_banks"] == [6, 6]
    srtr = model.offset_estimate(x0, x1, erase, length, model.MODE_SRTR, 1, 6, words)
    assert srtr["bin_valid"] == 1 and None not in srtr["in_force"]
    with pytest.raises(ValueError):
        model.offset_estimate(x0, x1, erase, length, model.MODE_SRTR, 1, 6, {})
    manual = model.offset_estimate(x0, x1, erase, length, model.MODE_DUAL, 0, 6, words)
    assert manual["seg_banks"] == [6, 6] and manual["bin_valid"] == 1


# Loop slips

def test_slip_counts_a_jump_in_a_carried_run():
    import slip_study

    slips, _, _ = slip_study.run_sector(model.MODE_DUAL, 0.001, 1, 2048, 30.0, True, 0.55)
    assert slips >= 1
    slips, peak, thresh = slip_study.run_sector(model.MODE_DUAL, 0.001, 1, 2048, 30.0, True, 0.0)
    assert slips == 0 and peak < thresh / 1.5


def test_slip_not_counted_in_a_fresh_run():
    import slip_study

    slips, _, _ = slip_study.run_sector(model.MODE_DUAL, 0.001, 1, 2048, 30.0, False, 0.55)
    assert slips == 0


def test_srtr_energies_round_and_cap():
    x = np.array([[0, 3, 4, -128, 127], [1, -4, 5, 2, -128]])
    odd, even = model.est_energies(x)
    assert odd.tolist() == [0, 1, 2, 0, 1023]
    assert even.tolist() == [0, 1, 1, 1023, 1008]


def test_srtr_bin_from_energy_ratio():
    # Odd energy 100 and even 95 a column give a ratio of 4311 in Q4.12, between LOWER_S_10 and LOWER_S_11
    length = 2048
    x0 = np.full(model.EQ_HIST + length, 39)
    x1 = np.full(model.EQ_HIST + length, 40)
    words = {model.THR_SRTR: 2}
    words.update({model.THR_SRTR + b: 4100 + 20 * b for b in range(1, 16)})
    est = model.offset_estimate(x0, x1, np.zeros(len(x0), dtype=bool), length, model.MODE_SRTR, 1, 0, words)
    assert est["in_force"] == [10] * 8
    assert est["seg_banks"] == [0, 10]
    assert est["final_bin"] == 10 and est["bin_valid"] == 1
