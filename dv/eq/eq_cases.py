#!/usr/bin/env python3
"""Stimulus and expected segment streams of the equalizer unit test."""

import argparse
import copy as copying
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import design_tables  # noqa: E402
import srdc_model as model  # noqa: E402

ST_SYNC_MISS = 1
ST_DESC_LATE = 2
ST_TRUNCATED = 4
ST_OVERRUN = 16
ST_NO_SLOT = 64
ST_ABANDONED = 128

NUM_SLOTS = 8
NUM_BANKS = 16
ENTRY_WORDS = 32
FULL_RATE = 3.34
# Clocks of the default preamble and the mark (144 columns) at the highest rate
SECTOR_GAP = 43
TAP_KEYS = ("h0", "h1", "h2", "g1", "g2")
NP_KEYS = ("p1", "p2")


# Bank tables


def random_entry(rng):
    scale = int(rng.choice([8, 64, 512]))
    coef = np.clip(rng.integers(-scale, scale, size=(2, 2, 12)), -512, 511)
    target = []
    for _ in range(2):
        taps = {key: int(rng.integers(-64, 64)) for key in TAP_KEYS}
        taps.update({key: int(rng.integers(-32, 32)) for key in NP_KEYS})
        target.append(taps)
    return {"coef": coef.tolist(), "target": target}


def designed_tables():
    tables = design_tables.load()
    dual = tables["sets"]["dual"]["bins"]
    srtr = tables["sets"]["srtr"]["bins"] if "srtr" in tables["sets"] else dual
    return [[{"coef": e["coef"], "target": e["target"]} for e in dual],
            [{"coef": e["coef"], "target": e["target"]} for e in srtr]]


def field(value, width, shift):
    return (int(value) & ((1 << width) - 1)) << shift


def entry_words(entry, rng):
    """Words of one entry, with random bits wherever the layout leaves a gap."""
    words = [int(w) for w in rng.integers(0, 1 << 32, size=ENTRY_WORDS)]
    flat = np.asarray(entry["coef"]).reshape(-1)
    for w in range(24):
        keep = words[w] & ~(0x3FF | (0x3FF << 16))
        words[w] = keep | field(flat[2 * w], 10, 0) | field(flat[2 * w + 1], 10, 16)
    for t, taps in enumerate(entry["target"]):
        w = 24 + 2 * t
        keep = words[w] & ~(0x7F | 0x7F << 8 | 0x7F << 16)
        words[w] = keep | field(taps["h0"], 7, 0) | field(taps["h1"], 7, 8) | field(taps["h2"], 7, 16)
        keep = words[w + 1] & ~(0x7F | 0x7F << 8 | 0x3F << 16 | 0x3F << 24)
        words[w + 1] = (keep | field(taps["g1"], 7, 0) | field(taps["g2"], 7, 8)
                        | field(taps["p1"], 6, 16) | field(taps["p2"], 6, 24))
    return words


# Sectors


class Builder:
    """Builds the event list of a case: sectors with their beats, flushes and resets."""

    def __init__(self, seed, rate=FULL_RATE, jitter=0.1, gnt=100, tables=None):
        self.rng = np.random.default_rng(seed)
        self.rate = rate
        self.jitter = jitter
        self.gnt = gnt
        self.tables = tables or [[random_entry(self.rng) for _ in range(NUM_BANKS)] for _ in range(2)]
        self.initial_tables = copying.deepcopy(self.tables)
        self.word_rng = np.random.default_rng(1)
        self.events = []
        self.count = 0
        self.credit = 4.0
        self.tag_base = int(self.rng.integers(0, 1 << 16))

    def _tag(self, idx):
        # Distinct tags, so the testbench can match output beats to input beats by tag
        return (idx * 40503 + self.tag_base) & 0xFFFF

    def _gap(self):
        gap = 0
        while self.credit < 4.0:
            self.credit += min(4.0, self.rate * self.rng.uniform(1.0 - self.jitter, 1.0 + self.jitter))
            gap += 1
        self.credit -= 4.0
        self.credit += self.rate
        return gap

    def sector(self, length, mode=None, bank=None, copy=None, status=0, zero_eos=None,
               sample_max=None, erase_rate=None, lane1_junk=False, pause=SECTOR_GAP, lms=0, flip=0,
               erase_runs=(), bank_auto=0):
        rng = self.rng
        idx = self.count
        self.count += 1
        mode = int(rng.integers(0, 4)) if mode is None else mode
        bank = int(rng.integers(0, NUM_BANKS)) if bank is None else bank
        copy = int(rng.integers(0, 2)) if copy is None else copy
        sample_max = int(rng.choice([16, 48, 128])) if sample_max is None else sample_max
        erase_rate = float(rng.choice([0.0, 0.01, 0.1])) if erase_rate is None else erase_rate
        if zero_eos is None:
            zero_eos = length % 4 == 0 and rng.random() < 0.5
        x0 = rng.integers(-sample_max, sample_max, size=length + 8)
        x1 = rng.integers(-sample_max, sample_max, size=length + 8)
        if mode == model.MODE_CONV and not lane1_junk:
            x1[:] = 0
        erase = rng.random(length + 8) < erase_rate
        for lo, hi in erase_runs:
            erase[lo + 8 : hi + 8] = True
        sec = {
            "idx": idx, "empty": False, "slot": idx % NUM_SLOTS, "tag": self._tag(idx),
            "has_slot": 1, "length": length, "mode": mode, "bank": bank, "copy": copy,
            "llr_shift": int(rng.integers(0, 8)), "sync": int(rng.integers(0, 1 << 16)),
            "status": status, "x0": x0, "x1": x1, "erase": erase,
            "banks": list(self.tables[copy]), "lms": lms, "flip": flip, "bank_auto": bank_auto,
        }
        beats = []
        for h in range(2):
            beats.append(self._beat(sec, 8 * 0 + 4 * h, 4, hist=1))
        nfull = length // 4
        rest = length % 4
        for j in range(nfull):
            eos = j == nfull - 1 and rest == 0 and not zero_eos
            beats.append(self._beat(sec, 8 + 4 * j, 4, sos=j == 0, eos=eos))
        if rest or zero_eos or length == 0:
            beats.append(self._beat(sec, 8 + 4 * nfull, rest, sos=nfull == 0, eos=True))
        beats[0]["gap"] += pause
        if self.events and self.events[-1]["kind"] in ("flush", "reset"):
            # First beat in the first clock after the flush or reset
            beats[0]["gap"] = 0
        self.events.append({"kind": "sector", "sector": sec, "beats": beats})
        return sec

    def _beat(self, sec, start, ncol, hist=0, sos=False, eos=False):
        cols = []
        for c in range(4):
            m = start + c
            if c < ncol:
                cols.append((int(sec["x0"][m]), int(sec["x1"][m]), int(sec["erase"][m])))
            else:
                # Columns past ncol carry junk the equalizer must not use
                cols.append((int(self.rng.integers(-128, 128)), int(self.rng.integers(-128, 128)), 1))
        return {"gap": self._gap(), "hist": hist, "sos": int(sos), "eos": int(eos), "empty": 0,
                "ncol": ncol, "has_slot": sec["has_slot"], "slot": sec["slot"], "tag": sec["tag"],
                "status": sec["status"] if eos else 0, "cols": cols}

    def empty(self, status=None, has_slot=None, pause=0):
        rng = self.rng
        idx = self.count
        self.count += 1
        status = int(rng.choice([ST_SYNC_MISS, ST_DESC_LATE, ST_NO_SLOT, ST_ABANDONED,
                                 ST_TRUNCATED])) if status is None else status
        has_slot = int(status != ST_NO_SLOT) if has_slot is None else has_slot
        sec = {"idx": idx, "empty": True, "slot": idx % NUM_SLOTS, "tag": self._tag(idx),
               "has_slot": has_slot, "status": status, "length": 0}
        beat = {"gap": pause, "hist": 0, "sos": 1, "eos": 1, "empty": 1, "ncol": 0,
                "has_slot": has_slot, "slot": sec["slot"], "tag": sec["tag"], "status": status,
                "cols": [(0, 0, 0)] * 4}
        self.events.append({"kind": "sector", "sector": sec, "beats": [beat]})

    def entry(self, seq, seg, bank):
        """Queue a bank entry for sector sequence number seq, as the offset estimator would."""
        self.events.append({"kind": "entry", "seq": seq, "seg": seg, "bank": bank})

    def rewrite(self, copy, bank):
        """Write a new entry once every sector so far has left, as software may after a swap."""
        entry = random_entry(self.rng)
        self.tables[copy] = list(self.tables[copy])
        self.tables[copy][bank] = entry
        self.events.append({"kind": "write", "copy": copy, "bank": bank, "done": self.count,
                            "words": entry_words(entry, self.word_rng)})

    def cut_last(self, keep_beats, kind):
        """Stop the last sector after keep_beats beats and apply a flush or a reset."""
        event = self.events[-1]
        event["beats"] = event["beats"][:keep_beats]
        event["cut"] = True
        self.events.append({"kind": kind, "gap": int(self.rng.integers(0, 40)), "done": self.count})

    def stall_last(self, at_beat, clocks):
        """Hold the equalizer for a number of clocks from beat at_beat of the last sector on."""
        self.events[-1]["stall"] = (at_beat, clocks)

    # Output files

    def write_stimulus(self, path):
        lines = [f"N {self.count} {self.gnt}"]
        word_rng = np.random.default_rng(2)
        for copy in range(2):
            words = []
            for entry in self.initial_tables[copy]:
                words += entry_words(entry, word_rng)
            lines.append(" ".join(f"{w:08x}" for w in words))
        for event in self.events:
            if event["kind"] in ("flush", "reset"):
                lines.append(f"{'F' if event['kind'] == 'flush' else 'R'} {event['gap']} {event['done']}")
                continue
            if event["kind"] == "entry":
                lines.append(f"A {event['seq']} {event['seg']} {event['bank']}")
                continue
            if event["kind"] == "write":
                words = " ".join(f"{w:08x}" for w in event["words"])
                lines.append(f"W {event['done']} {event['copy']} {event['bank']} {words}")
                continue
            sec = event["sector"]
            if not sec["empty"]:
                lines.append(f"C {sec['idx']} {sec['slot']} {sec['mode']} {sec['bank']} {sec['copy']} "
                             f"{sec['llr_shift']} {sec['sync']:04x} {sec['lms']} {sec['flip']} "
                             f"{sec['bank_auto']}")
            stall = event.get("stall")
            for index, b in enumerate(event["beats"]):
                if stall and index == stall[0]:
                    lines.append(f"G {stall[1]}")
                cols = " ".join(f"{a} {c} {e}" for a, c, e in b["cols"])
                lines.append(f"B {b['gap']} {b['hist']} {b['sos']} {b['eos']} {b['empty']} {b['ncol']} "
                             f"{b['has_slot']} {b['slot']} {b['tag']} {b['status']} {cols}")
        lines.append("E")
        pathlib.Path(path).write_text("\n".join(lines) + "\n")

    def expected(self, trace=None):
        """Expected output items per epoch (the parts between flushes and resets)."""
        epochs = [[]]
        for event in self.events:
            if event["kind"] in ("flush", "reset"):
                epochs.append([])
                continue
            if event["kind"] in ("write", "entry"):
                continue
            epochs[-1] += sector_items(event["sector"], trace)
        return epochs


def target_fields(target):
    return [int(target[key]) for key in model.TARGET_KEYS]


def empty_items(has_slot, slot, tag, status):
    hdr = ["H", 1, has_slot, slot, tag, status] + [0] * 6 + [0] * 14
    beat = ["O", 1, 1, 1, 0, status] + [0] * 12
    return [hdr, beat]


def segment_banks(sec):
    """Bank of every segment, alternating with the next entry when the sector flips banks."""
    nseg = model.num_segments(sec["length"])
    return [sec["bank"] ^ (seg & 1 if sec["flip"] else 0) for seg in range(nseg)]


def sector_items(sec, trace=None):
    if sec["empty"] or sec["length"] == 0:
        return empty_items(sec["has_slot"], sec["slot"], sec["tag"], sec["status"])
    length = sec["length"]
    nseg = model.num_segments(length)
    banks = sec["banks"]
    seg_banks = segment_banks(sec)
    streams = model.segment_streams(sec["x0"], sec["x1"], sec["erase"], length, sec["mode"], banks,
                                    seg_banks, sec["sync"], bool(sec["lms"]), trace)
    items = []
    for st in streams:
        targets = []
        for t in range(2):
            targets += target_fields(st["targets"][t])
        items.append(["H", 0, sec["has_slot"], sec["slot"], sec["tag"], 0, st["seg"], int(st["first"]),
                      int(st["conv"]), int(st["init_state"]), sec["llr_shift"], st["bank"]] + targets)
        ncols = len(st["columns"])
        for b in range(0, ncols, 4):
            ncol = min(4, ncols - b)
            eos = b + 4 >= ncols
            last = eos and st["seg"] == nseg - 1
            beat = ["O", int(b == 0), int(eos), int(last), ncol, sec["status"] if last else 0]
            for c in range(4):
                if c < ncol:
                    beat += [int(st["y0"][b + c]), int(st["y1"][b + c]), int(st["erase"][b + c])]
                else:
                    beat += [0, 0, 0]
            items.append(beat)
    return items


# Cases


def case_basic(b):
    # Tiny sectors with no gap at all, each loading its own bank
    for length in [1, 2, 3, 4, 5, 8, 100, 1023, 1024, 1025, 2100, 3000]:
        b.sector(length, pause=0)
    b.empty()
    b.sector(700, mode=model.MODE_CONV, lane1_junk=True)
    b.empty()
    b.empty()
    b.sector(1500)


def case_edges(b):
    for k in (1, 2):
        for extra in (0, 1, 10, 63, 64, 65):
            b.sector(1024 * k + extra, status=ST_TRUNCATED if extra == 10 else 0)
    b.sector(0, status=ST_TRUNCATED)
    b.sector(4, zero_eos=True)
    b.sector(1024, zero_eos=True)
    b.sector(1088, zero_eos=True)
    for _ in range(6):
        b.empty()
    b.sector(60, mode=3)
    b.sector(1024 * 3 + 970, status=ST_TRUNCATED)


def case_banks(b):
    # Every sector changes bank or table copy
    for i in range(24):
        b.sector(int(b.rng.choice([4, 16, 40, 300, 1100])), bank=i % 16, copy=(i // 3) % 2)
    for i in range(8):
        b.sector(8, bank=15 - i, copy=i % 2)
        b.empty()
    # Runs on one bank keep the loaded set, except across an empty sector or one without columns
    for i in range(12):
        b.sector(int(b.rng.choice([4, 40, 1030])), bank=9, copy=1, pause=12)
        if i in (3, 7):
            b.empty() if i == 3 else b.sector(0, bank=9, copy=1, status=ST_TRUNCATED)
    b.sector(100, bank=9, copy=0)
    b.sector(100, bank=9, copy=1)


def case_random(b):
    for _ in range(40):
        if b.rng.random() < 0.15:
            b.empty(pause=int(b.rng.integers(0, 30)))
        else:
            length = int(b.rng.choice([int(b.rng.integers(0, 200)), int(b.rng.integers(900, 3300))]))
            b.sector(length, status=ST_TRUNCATED if b.rng.random() < 0.2 else 0,
                     pause=int(b.rng.integers(0, 60)))


def case_rate(b):
    # Back-to-back 4 KiB sectors at the highest column rate with the shortest gap
    for i in range(16):
        b.sector(16384, mode=[model.MODE_DUAL, model.MODE_SRTR, model.MODE_CONV][i % 3],
                 bank=(5 * i) % 16, copy=i % 2, pause=12, erase_rate=0.01)


def case_long(b):
    # The longest sectors, up to segment 63, one ending in an empty end-of-sector beat
    b.sector(65535, mode=model.MODE_DUAL, pause=40)
    b.sector(65532, mode=model.MODE_SRTR, zero_eos=True, pause=40)


def case_rewrite(b):
    # A set may carry over only between sectors that overlap, never across a table rewrite
    for i in range(3):
        b.sector(200, bank=3, copy=0, pause=40)
        b.sector(200, bank=3, copy=0, pause=40)
        b.rewrite(0, 3)
        b.sector(1100, bank=3, copy=0, pause=40)
        b.rewrite(0, 3)
    b.sector(300, bank=3, copy=0, pause=40)
    # The set may not pass over a sector without columns either
    b.sector(200, bank=5, copy=1, pause=0)
    b.sector(0, bank=5, copy=1, pause=0, status=ST_TRUNCATED)
    b.rewrite(1, 5)
    b.sector(200, bank=5, copy=1, pause=0)


def case_flush(b):
    b.sector(3000)
    b.sector(1200)
    b.cut_last(100, "flush")
    b.sector(2100)
    b.empty()
    b.sector(500)
    b.cut_last(60, "reset")
    b.sector(1100)
    b.sector(40)
    b.cut_last(3, "flush")
    b.sector(1030)
    b.cut_last(300, "reset")
    b.sector(2500)


def case_stale_entries(b):
    # A bank_auto sector leaves two entries it never takes, as a cut sector could. The next
    # sector's entries queue behind them and are reached only if the closed sector's are dropped.
    b.entry(0, 1, 5)
    b.entry(0, 2, 5)
    b.entry(0, 3, 5)
    b.entry(0, 4, 5)
    b.entry(1, 1, 7)
    b.entry(1, 2, 7)
    b.sector(2100, mode=model.MODE_DUAL, bank=5, bank_auto=1)
    b.sector(2500, mode=model.MODE_DUAL, bank=7, bank_auto=1)
    b.entry(3, 1, 9)
    b.entry(3, 2, 9)
    b.sector(300, mode=model.MODE_DUAL, bank=2)
    b.sector(1500, mode=model.MODE_DUAL, bank=9, bank_auto=1)


def case_overrun(b):
    # The equalizer held in segment 1 of the middle sector, so the elastic buffer overruns there
    for length in (4096, 4096, 4096):
        b.sector(length, mode=model.MODE_DUAL)
    b.stall_last(400, 400)
    b.sector(4096, mode=model.MODE_DUAL)
    b.sector(1100, mode=model.MODE_SRTR)


def case_tables(b):
    for i in range(6):
        b.sector(2048 + 37 * i, mode=[model.MODE_DUAL, model.MODE_SRTR][i % 2], bank=(3 * i) % 16,
                 copy=i % 2, sample_max=64)


def case_lms(b):
    # Adaptation in every mode and segment length class, next to sectors without it
    modes = [model.MODE_DUAL, model.MODE_SRTR, model.MODE_CONV]
    for i, extra in enumerate((0, 1, 10, 63, 64, 65)):
        b.sector(1024 * (1 + i % 2) + extra, mode=modes[i % 3], bank=i, copy=i % 2, lms=1,
                 sample_max=64, erase_rate=0.01 if i % 2 else 0.0)
        b.sector(300, mode=modes[i % 3], bank=i, copy=i % 2, lms=i % 2, sample_max=64)
    # The same bank back to back restarts from the table at each sector start
    for i in range(3):
        b.sector(2100, mode=model.MODE_DUAL, bank=7, copy=0, lms=1, sample_max=64, pause=0)
    for length in (1, 5, 100, 4096):
        b.sector(length, mode=model.MODE_SRTR, bank=2, copy=1, lms=1, sample_max=64, pause=4)
    b.empty()
    b.sector(3000, mode=model.MODE_DUAL, bank=4, copy=0, lms=1, sample_max=64)
    b.cut_last(400, "flush")
    b.sector(2500, mode=model.MODE_DUAL, bank=4, copy=0, lms=1, sample_max=64)


def case_lms_flip(b):
    # A bank change at every segment restarts the working copy, a run on one bank carries it
    for i in range(4):
        b.sector(4096 + 37 * i, mode=[model.MODE_DUAL, model.MODE_SRTR][i % 2], bank=2 * i,
                 copy=i % 2, lms=1, flip=1, sample_max=64, erase_rate=0.002)
        b.sector(2100, mode=model.MODE_DUAL, bank=2 * i, copy=i % 2, lms=1, flip=0, sample_max=64)
    b.sector(3100, bank=5, copy=0, lms=0, flip=1, sample_max=64)


def case_lms_freeze(b):
    # Coefficients are dumped per beat: frozen across an erased run, equal to the table without LMS
    b.sector(4096, mode=model.MODE_DUAL, bank=6, copy=0, lms=1, sample_max=64, erase_rate=0.0,
             erase_runs=[(1500, 1701)])
    b.sector(1100, mode=model.MODE_DUAL, bank=6, copy=0, lms=0, sample_max=64, erase_rate=0.0)
    b.sector(2200, mode=model.MODE_DUAL, bank=6, copy=0, lms=1, flip=1, sample_max=64,
             erase_rate=0.0)


CASES = {
    "basic": (case_basic, dict(seed=11, rate=2.0, gnt=100)),
    "edges": (case_edges, dict(seed=12, rate=FULL_RATE, gnt=70)),
    "banks": (case_banks, dict(seed=13, rate=FULL_RATE, gnt=90)),
    "random": (case_random, dict(seed=14, rate=FULL_RATE, gnt=85)),
    "burst": (case_random, dict(seed=15, rate=FULL_RATE, jitter=0.2, gnt=85)),
    "rate": (case_rate, dict(seed=16, rate=FULL_RATE, gnt=90)),
    "rewrite": (case_rewrite, dict(seed=20, rate=FULL_RATE, gnt=95)),
    "long": (case_long, dict(seed=19, rate=FULL_RATE, gnt=95)),
    "flush": (case_flush, dict(seed=17, rate=FULL_RATE, gnt=80)),
    "stale_entries": (case_stale_entries, dict(seed=24, rate=FULL_RATE, gnt=90)),
    "overrun": (case_overrun, dict(seed=25, rate=FULL_RATE, gnt=100)),
    "tables": (case_tables, dict(seed=18, rate=FULL_RATE, gnt=100, tables="designed")),
    "lms": (case_lms, dict(seed=21, rate=FULL_RATE, gnt=90, tables="designed")),
    "lms_flip": (case_lms_flip, dict(seed=22, rate=FULL_RATE, gnt=95, tables="designed")),
    "lms_freeze": (case_lms_freeze, dict(seed=23, rate=2.0, gnt=100, tables="designed")),
}

# Cases that dump the coefficients of every beat
COEF_CASES = ("lms_freeze",)


def build(name):
    func, params = CASES[name]
    params = dict(params)
    if params.get("tables") == "designed":
        params["tables"] = designed_tables()
    b = Builder(**params)
    func(b)
    return b


# Check


def parse_output(path):
    epochs = [[]]
    stats = None
    coefs = []
    for line in pathlib.Path(path).read_text().splitlines():
        parts = line.split()
        if not parts:
            continue
        if parts[0] == "K":
            coefs.append([int(v) for v in parts[1:]])
        elif parts[0] in ("F", "R"):
            epochs.append([])
        elif parts[0] == "S":
            stats = dict(zip(parts[1::2], (int(v) for v in parts[2::2])))
        elif parts[0] == "TIMEOUT":
            raise SystemExit("simulation timed out")
        else:
            epochs[-1].append([parts[0]] + [int(v) for v in parts[1:]])
    return epochs, stats, coefs


def check_freeze(b, trace):
    """Directed checks of the working copy on the model trace of lms_freeze."""
    errors = []
    sectors = [e["sector"] for e in b.events if e["kind"] == "sector"]
    first, plain, flipped = sectors
    beats = [len(range(0, hi - lo, 4)) for lo, _, _, hi in
             (model.segment_parts(first["length"], s) for s in range(model.num_segments(first["length"])))]
    table = [np.asarray(sec["banks"][bank]["coef"]).reshape(-1) for sec, bank in
             ((first, 6), (first, 7))]

    # Sector 0 is one run on bank 6, so stream beat r of segment s is at index r in the trace.
    # Columns 1500 to 1700 are erased, which stops the beats of columns 1492 to 1711, stream beats
    # 405 to 459 (segment 0 has 272 beats and segment 1 starts at column 960).
    frozen = [(1492 - 960) // 4 + 272, (1708 - 960) // 4 + 272]
    held = trace[frozen[0] + model.LMS_DELAY : frozen[1] + model.LMS_DELAY + 1]
    if any(not np.array_equal(c, held[0]) for c in held):
        errors.append("coefficients moved inside the erased run")
    if np.array_equal(trace[0], trace[sum(beats) - 1]):
        errors.append("sector 0 did not adapt")
    if not np.array_equal(trace[0], table[0]):
        errors.append("sector 0 does not start from the table")

    # Sector 1 has LMS off and keeps the table, sector 2 restarts from it at its start
    start = sum(beats)
    count = sum(len(range(0, hi - lo, 4)) for lo, _, _, hi in
                (model.segment_parts(plain["length"], s) for s in range(model.num_segments(plain["length"]))))
    if any(not np.array_equal(c, table[0]) for c in trace[start : start + count]):
        errors.append("a sector without LMS moved the coefficients")
    start += count
    if not np.array_equal(trace[start], table[0]):
        errors.append("sector 2 does not restart from the table")

    # Sector 2 changes to bank 7 at segment 1 (272 beats in) and restarts from that entry
    if not np.array_equal(trace[start + 272], table[1]):
        errors.append("the bank change does not restart from the table")
    if np.array_equal(trace[start + 271], table[0]):
        errors.append("sector 2 did not adapt before its bank change")
    return errors


def split_sectors(items):
    """Items by sector tag, in order; a header's tag names the items that follow it."""
    sectors = []
    for item in items:
        if item[0] == "H" and (not sectors or sectors[-1][0] != item[4]):
            sectors.append((item[4], []))
        sectors[-1][1].append(item)
    return sectors


def check_stalled(name, b, got, want):
    """Every sector but the stalled one exactly, and the stalled one as a prefix closed with OVERRUN."""
    stalled = [e["sector"]["tag"] for e in b.events if e.get("stall")]
    got_sectors = split_sectors(got[0])
    want_sectors = split_sectors(want[0])
    if len(got) != 1 or [t for t, _ in got_sectors] != [t for t, _ in want_sectors]:
        print(f"{name}: sectors out {[t for t, _ in got_sectors]}, expected {[t for t, _ in want_sectors]}")
        return 1
    errors = 0
    for (tag, g), (_, w) in zip(got_sectors, want_sectors):
        if tag not in stalled:
            if g != w:
                print(f"{name}: sector {tag} differs")
                errors += 1
            continue
        beats = [item for item in g if item[0] == "O"]
        if len(beats) >= sum(1 for item in w if item[0] == "O"):
            print(f"{name}: stalled sector {tag} was not cut")
            errors += 1
        elif not beats or beats[-1][3] != 1 or not beats[-1][5] & ST_OVERRUN:
            print(f"{name}: stalled sector {tag} does not end with OVERRUN")
            errors += 1
    return errors


def check(name, out_path):
    b = build(name)
    trace = [] if name in COEF_CASES else None
    want = b.expected(trace)
    got, stats, coefs = parse_output(out_path)
    if stats is None:
        print(f"{name}: no end-of-run line, the simulation did not finish")
        return 1
    if trace is not None:
        problems = check_freeze(b, trace)
        for problem in problems:
            print(f"{name}: model trace: {problem}")
        if len(coefs) != len(trace):
            problems.append("count")
            print(f"{name}: {len(coefs)} coefficient sets dumped, {len(trace)} expected")
        for r, (g, w) in enumerate(zip(coefs, trace)):
            if list(g) != [int(v) for v in w]:
                problems.append("coef")
                print(f"{name}: coefficients of beat {r} differ\n  got  {g}\n  want {[int(v) for v in w]}")
                break
        if problems:
            return 1
    if any(e.get("stall") for e in b.events):
        errors = check_stalled(name, b, got, want)
        print(f"{name}: {stats}, {'FAIL' if errors else 'pass'}")
        return 1 if errors else 0
    if len(got) != len(want):
        print(f"{name}: {len(got)} epochs in the output, {len(want)} expected")
        return 1
    errors = 0
    for e, (g, w) in enumerate(zip(got, want)):
        final = e == len(want) - 1
        if final and len(g) != len(w):
            print(f"{name}: epoch {e} has {len(g)} items, {len(w)} expected")
            errors += 1
        if not final and len(g) > len(w):
            print(f"{name}: epoch {e} has {len(g)} items before the cut, only {len(w)} possible")
            errors += 1
        for i, (gi, wi) in enumerate(zip(g, w)):
            if gi != wi:
                print(f"{name}: epoch {e} item {i} differs\n  got  {gi}\n  want {wi}")
                errors += 1
                break
    beats = sum(1 for epoch in want for item in epoch if item[0] == "O")
    print(f"{name}: {beats} expected beats, {stats}, {'FAIL' if errors else 'pass'}")
    return 1 if errors else 0


def main(argv=None):
    parser = argparse.ArgumentParser(description="equalizer unit test cases")
    sub = parser.add_subparsers(dest="cmd", required=True)
    sub.add_parser("list")
    extra = sub.add_parser("args")
    extra.add_argument("case")
    gen = sub.add_parser("gen")
    gen.add_argument("case")
    gen.add_argument("stim")
    chk = sub.add_parser("check")
    chk.add_argument("case")
    chk.add_argument("out")
    args = parser.parse_args(argv)
    if args.cmd == "list":
        print(" ".join(CASES))
        return 0
    if args.cmd == "args":
        print("+coefs" if args.case in COEF_CASES else "")
        return 0
    if args.cmd == "gen":
        build(args.case).write_stimulus(args.stim)
        return 0
    return check(args.case, args.out)


if __name__ == "__main__":
    sys.exit(main())
