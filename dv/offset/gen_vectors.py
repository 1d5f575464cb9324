#!/usr/bin/env python3
"""Beats, table words and expected decisions of the head-offset estimator testbench."""

import json
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import srdc_float as plant  # noqa: E402
import srdc_model as model  # noqa: E402

OFFSET_WORDS = ROOT / "dv" / "tests" / "cases" / "offset_words.json"
NUM_SLOTS = 8
SEQ_MODULO = 32
SECTOR_GAP = 48
HIST_COLUMNS = model.EQ_HIST
COLS_PER_BEAT = 4
MODES = {"conv": model.MODE_CONV, "srtr": model.MODE_SRTR, "dual": model.MODE_DUAL}
EDGE = 8


def table_copies():
    """Copy 0 holds the designed words, copy 1 the same with every threshold moved up and
    another hysteresis, so a sector that reads the wrong copy decides differently."""
    base = [int(word, 16) for word in json.loads(OFFSET_WORDS.read_text())["words"]]
    other = list(base)
    for index in range(1, 32):
        other[index] = base[index] + 60
    other[model.THR_HYST] = 90
    other[model.THR_SRTR] = 4
    for index in range(model.THR_SRTR + 1, model.THR_SRTR + model.THR_SRTR_WORDS):
        other[index] = base[index] + 6
    return [base, other]


def lanes(mode, offsets, length, snr_db, rng):
    """Lane samples of history and data columns, offset by runs of columns [(first, nm), ...]."""
    plant_mode = model.MODE_DUAL if mode == model.MODE_CONV else mode
    columns = HIST_COLUMNS + length
    x = np.zeros((2, columns), dtype=np.int64)
    bounds = [first + HIST_COLUMNS for first, _ in offsets[1:]] + [columns]
    start = 0
    for (_, offset), stop in zip(offsets, bounds):
        count = stop - start
        if count <= 0:
            continue
        islands = plant.media(count + 2 * EDGE, plant_mode, rng)
        part = plant.lanes(islands, plant_mode, offset, snr_db, rng)[:, EDGE:-EDGE]
        x[:, start:stop] = part
        start = stop
    if mode == model.MODE_CONV:
        x[1] = 0
    return x


def erasures(length, bursts, scattered, rng):
    flags = np.zeros(HIST_COLUMNS + length, dtype=bool)
    for first, count in bursts:
        flags[HIST_COLUMNS + first : HIST_COLUMNS + first + count] = True
    if scattered:
        flags[HIST_COLUMNS + rng.choice(length, scattered, replace=False)] = True
    flags[rng.choice(HIST_COLUMNS, 2)] = True
    return flags


def directed_cases(rng):
    cases = []
    steps = [(1024 * s, 0.5 * s) for s in range(6)]
    cases.append(dict(mode="dual", length=6144, offsets=steps, bank_auto=1, bank_init=15, copy=0))
    cases.append(dict(mode="srtr", length=6144, offsets=steps, bank_auto=1, bank_init=0, copy=0))
    cases.append(dict(mode="dual", length=3072, offsets=[(0, 0.6)], bank_auto=1, bank_init=5, copy=0,
                      bursts=[(1300, 256)], scattered=40))
    cases.append(dict(mode="srtr", length=3072, offsets=[(0, 0.6)], bank_auto=1, bank_init=5, copy=0,
                      bursts=[(1300, 256), (2900, 20)], scattered=40))
    cases.append(dict(mode="empty"))
    cases.append(dict(mode="dual", length=4101, offsets=[(0, 2.0), (2000, 0.3)], bank_auto=0, bank_init=3, copy=1))
    cases.append(dict(mode="conv", length=2000, offsets=[(0, 0.0)], bank_auto=1, bank_init=2, copy=0))
    cases.append(dict(mode="srtr", length=200, offsets=[(0, 1.0)], bank_auto=1, bank_init=4, copy=0))
    cases.append(dict(mode="srtr", length=5123, offsets=[(0, 2.5), (1700, 0.1)], bank_auto=1, bank_init=9, copy=1))
    cases.append(dict(mode="dual", length=2048, offsets=[(0, 0.0), (768, 2.7)], bank_auto=1, bank_init=0, copy=0,
                      tail_beat=True))
    cases.append(dict(mode="empty"))
    cases.append(dict(mode="srtr", length=4096, offsets=[(0, 1.2)], bank_auto=1, bank_init=6, copy=0,
                      bursts=[(0, 700)]))
    return cases


def mode_three_cases(rng):
    """One dual-reader sector sent twice with the same samples, under descriptor mode 2 and then 3."""
    sector = dict(mode="dual", length=4096, offsets=[(0, 0.0), (1500, 2.2)], bank_auto=1, bank_init=0, copy=0)
    return [sector, dict(sector, desc_mode=3, same_samples=True)]


CASE_SETS = {"directed": directed_cases, "mode_three": mode_three_cases}


def random_cases(rng, count):
    cases = []
    for _ in range(count):
        mode = str(rng.choice(["dual", "srtr", "srtr", "dual", "conv", "empty"]))
        if mode == "empty":
            cases.append(dict(mode=mode))
            continue
        length = int(rng.integers(100, 7000))
        firsts = sorted(set([0] + [int(v) for v in rng.integers(1, length, int(rng.integers(0, 4)))]))
        offsets = [(first, float(rng.uniform(-0.2, 2.7))) for first in firsts]
        bursts = [(int(rng.integers(0, length)), int(rng.integers(1, 300))) for _ in range(int(rng.integers(0, 3)))]
        cases.append(dict(mode=mode, length=length, offsets=offsets, bank_auto=int(rng.integers(0, 2)),
                          bank_init=int(rng.integers(0, 16)), copy=int(rng.integers(0, 2)), bursts=bursts,
                          scattered=int(rng.integers(0, 30)), tail_beat=bool(length % 4 == 0 and rng.integers(0, 4) == 0),
                          snr=float(rng.choice([14.0, 18.0, 30.0]))))
    return cases


def beat_line(sector, first_col, flags, ncol, slot, x, erase, offset):
    """B sector first_col flags ncol slot, then lane 0, lane 1 and erase of four columns."""
    fields = ["B", sector, first_col, flags, ncol, slot]
    for i in range(COLS_PER_BEAT):
        if i < ncol:
            fields += [int(x[0][offset + i]), int(x[1][offset + i]), int(erase[offset + i])]
        else:
            fields += [0, 0, 0]
    return " ".join(str(v) for v in fields)


def generate(folder, seed, random_count, case_set="directed"):
    rng = np.random.default_rng(seed)
    copies = table_copies()
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "thr.txt").write_text("".join(f"{c} {i} {w:08x}\n" for c, words in enumerate(copies)
                                            for i, w in enumerate(words)))
    cases = CASE_SETS[case_set](rng) + random_cases(rng, random_count)
    stimulus, expected = [], []
    seq = 0
    for index, case in enumerate(cases):
        slot = index % NUM_SLOTS
        hist_flag, eos_flag, empty_flag, sos_flag = 1, 2, 4, 8
        if case["mode"] == "empty":
            stimulus.append(f"B {index} 0 {empty_flag | sos_flag | eos_flag} 0 {slot}" + " 0" * 12)
            stimulus.append(f"I {SECTOR_GAP}")
            seq += 1
            continue
        desc_mode = case.get("desc_mode", MODES[case["mode"]])
        mode = model.norm_mode(desc_mode)
        length = case["length"]
        if not case.get("same_samples"):
            x = lanes(mode, case["offsets"], length, case.get("snr", 18.0), rng)
            erase = erasures(length, case.get("bursts", []), case.get("scattered", 0), rng)
        stimulus.append(f"S {slot} {desc_mode} {case['bank_auto']} {case['bank_init']} {case['copy']}")
        stimulus.append(beat_line(index, -8, hist_flag, 4, slot, x, erase, 0))
        stimulus.append(beat_line(index, -4, hist_flag, 4, slot, x, erase, 4))
        beats = (length + COLS_PER_BEAT - 1) // COLS_PER_BEAT
        for j in range(beats):
            ncol = min(COLS_PER_BEAT, length - COLS_PER_BEAT * j)
            last = j == beats - 1 and not case.get("tail_beat")
            flags = (sos_flag if j == 0 else 0) | (eos_flag if last else 0)
            stimulus.append(beat_line(index, 4 * j, flags, ncol, slot, x, erase, HIST_COLUMNS + 4 * j))
            if rng.integers(0, 8) == 0:
                stimulus.append(f"I {int(rng.integers(1, 4))}")
        if case.get("tail_beat"):
            stimulus.append(f"B {index} {length} {eos_flag} 0 {slot}" + " 0" * 12)
        stimulus.append(f"I {SECTOR_GAP}")

        words = dict(enumerate(copies[case["copy"]]))
        est = model.offset_estimate(x[0], x[1], erase, length, mode, case["bank_auto"], case["bank_init"], words)
        in_force = est.get("in_force", [])
        for window, value in enumerate(in_force):
            if value is not None:
                # Deciding column and whether the window ends with the sector
                column = model.EST_WINDOW * window + model.EST_WINDOW + 1
                expected.append(f"R {slot} {value} {index} {column} {int(column >= length)}")
        if case["bank_auto"]:
            for seg, bank in enumerate(est["seg_banks"][1:], start=1):
                expected.append(f"K {seq % SEQ_MODULO} {seg} {bank} {index}")
        seq += 1
    (folder / "beats.txt").write_text("\n".join(stimulus) + "\n")
    (folder / "expected.txt").write_text("\n".join(expected) + "\n")
    reports = sum(line.startswith("R") for line in expected)
    entries = sum(line.startswith("K") for line in expected)
    return len(cases), reports, entries


if __name__ == "__main__":
    out = pathlib.Path(sys.argv[1])
    print(generate(out, int(sys.argv[2]), int(sys.argv[3]), *sys.argv[4:5]))
