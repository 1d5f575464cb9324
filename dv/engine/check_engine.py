#!/usr/bin/env python3
"""Check an engine testbench dump against the reference model's ACS and the slot schedule."""

import argparse
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))

import srdc_model  # noqa: E402

BLOCK_LEN = 64
NUM_STATES = 16


class Dump:
    def __init__(self, path):
        self.takes = []
        self.steps = []
        self.marks = []
        with open(path) as f:
            for line in f:
                fields = line.split()
                if not fields:
                    continue
                kind, cycle = fields[0], int(fields[1])
                values = [int(v) for v in fields[2:]]
                if kind == "I":
                    self.takes.append({"cycle": cycle, "sos": values[0], "eos": values[1],
                                       "y0": values[2], "y1": values[3], "erase": values[4]})
                elif kind == "P":
                    self.steps.append({"cycle": cycle, "pad": True})
                elif kind == "S":
                    self.steps.append({
                        "cycle": cycle, "pad": False, "first": values[0], "last": values[1],
                        "erase": values[2], "best": values[3], "tag": values[4], "conv": values[5],
                        "init_state": values[6], "dec": values[7:23], "rdec": values[23:39],
                        "dm": values[39:55],
                    })
                elif kind in ("F", "R"):
                    self.marks.append(cycle)
                else:
                    raise ValueError(f"unknown dump line: {line.strip()}")


class Checker:
    def __init__(self, name):
        self.name = name
        self.errors = 0

    def fail(self, message):
        self.errors += 1
        if self.errors <= 20:
            print(f"{self.name}: {message}")


def epoch_of(cycle, marks):
    return sum(1 for m in marks if cycle > m)


def check_schedule(chk, dump):
    """Slot rules: first steps on slot boundaries, no pads inside a segment, no holes outside one."""
    by_epoch = {}
    for step in dump.steps:
        by_epoch.setdefault(epoch_of(step["cycle"], dump.marks), []).append(step)
    for epoch, steps in by_epoch.items():
        in_seg = False
        for index, step in enumerate(steps):
            if index > 0:
                gap = step["cycle"] - steps[index - 1]["cycle"]
                inside = not step["pad"] and not step["first"]
                if gap < 1 or (not inside and gap != 1):
                    chk.fail(f"epoch {epoch} step {index} at cycle {step['cycle']}: {gap} clocks after the previous step")
            if step["pad"]:
                if in_seg:
                    chk.fail(f"pad step inside a segment at cycle {step['cycle']}")
                continue
            if step["first"]:
                if in_seg:
                    chk.fail(f"segment opened inside a segment at cycle {step['cycle']}")
                if index % BLOCK_LEN != 0:
                    chk.fail(f"segment starts at slot position {index % BLOCK_LEN}, cycle {step['cycle']}")
                in_seg = True
            elif not in_seg:
                chk.fail(f"real step outside a segment at cycle {step['cycle']}")
            if step["last"]:
                in_seg = False


def compare_rows(chk, tag, steps, model, count):
    for k in range(count):
        step = steps[k]
        for field in ("dec", "rdec", "dm"):
            got = np.asarray(step[field])
            want = model[field][k]
            if not np.array_equal(got, want):
                bad = int(np.nonzero(got != want)[0][0])
                chk.fail(f"segment {tag} step {k} {field}[{bad}]: got {got[bad]}, model {want[bad]}")
                return
        if step["best"] != model["best"][k]:
            chk.fail(f"segment {tag} step {k} best: got {step['best']}, model {model['best'][k]}")
            return


def count_wraps(pm):
    lead = pm[:, 0].astype(np.int64)
    steps = np.diff(lead)
    return int(np.sum(steps < -(1 << 15)))


def check(case_json, dump_path):
    name = os.path.splitext(os.path.basename(case_json))[0]
    chk = Checker(name)
    with open(case_json) as f:
        case = json.load(f)
    segs = case["segments"]
    options = case["options"]
    dump = Dump(dump_path)

    check_schedule(chk, dump)

    real = [s for s in dump.steps if not s["pad"]]
    take_at = 0
    step_at = 0
    latencies = set()
    wraps = 0
    total_steps = 0
    prev_last_cycle = None
    prev_clean_end = False
    mark_index = 0

    for tag, seg in enumerate(segs):
        n = len(seg["y0"])
        taken = min(seg["abort_at"], n) if seg["abort"] else n
        takes = dump.takes[take_at:take_at + taken]
        take_at += taken
        if len(takes) != taken:
            chk.fail(f"segment {tag}: {len(takes)} columns taken, {taken} driven")
            break
        for k, take in enumerate(takes):
            want = (int(k == 0), int(k == n - 1), seg["y0"][k], seg["y1"][k], seg["erase"][k])
            got = (take["sos"], take["eos"], take["y0"], take["y1"], take["erase"])
            if got != want:
                chk.fail(f"segment {tag} column {k}: took {got}, drove {want}")
                break

        if seg["abort"]:
            limit = dump.marks[mark_index]
            mark_index += 1
            steps = []
            while step_at < len(real) and real[step_at]["cycle"] <= limit:
                steps.append(real[step_at])
                step_at += 1
        else:
            steps = real[step_at:step_at + n]
            step_at += n
            if len(steps) != n or not steps[-1]["last"] or any(s["last"] for s in steps[:-1]):
                chk.fail(f"segment {tag}: steps do not end with exactly one last step")
                break
        if steps and not steps[0]["first"]:
            chk.fail(f"segment {tag}: first step not marked")
            break
        if steps:
            head = steps[0]
            want = (tag & 0xFFFF, seg["conv"], seg["init_state"])
            if (head["tag"], head["conv"], head["init_state"]) != want:
                chk.fail(f"segment {tag}: header {head['tag'], head['conv'], head['init_state']} != {want}")
        for k, step in enumerate(steps):
            if step["erase"] != seg["erase"][k]:
                chk.fail(f"segment {tag} step {k}: erase flag {step['erase']}")
                break
            latencies.add(step["cycle"] - takes[k]["cycle"])

        model = srdc_model.acs(seg["y0"], seg["y1"], seg["erase"], bool(seg["first"]), bool(seg["conv"]),
                               seg["init_state"], seg["targets"])
        compare_rows(chk, tag, steps, model, len(steps))
        wraps += count_wraps(model["pm"])
        total_steps += len(steps)

        if options.get("back_to_back") and steps and prev_clean_end and seg["idle"] == 0:
            if steps[0]["cycle"] != prev_last_cycle + 1:
                chk.fail(f"segment {tag} starts {steps[0]['cycle'] - prev_last_cycle} clocks after the previous one")
        prev_clean_end = (not seg["abort"]) and n % BLOCK_LEN == 0 and not any(seg["gap"])
        prev_last_cycle = steps[-1]["cycle"] if steps else None

    if step_at != len(real):
        chk.fail(f"{len(real) - step_at} real steps left over")
    if take_at != len(dump.takes):
        chk.fail(f"{len(dump.takes) - take_at} columns taken that were not driven")
    if len(latencies) > 1:
        chk.fail(f"step latency varies: {sorted(latencies)}")

    latency = sorted(latencies)[0] if latencies else None
    status = "PASS" if chk.errors == 0 else f"FAIL ({chk.errors} errors)"
    print(f"{name}: {len(segs)} segments, {total_steps} steps checked, latency {latency}, "
          f"metric wraps {wraps}: {status}")
    return chk.errors == 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case_json")
    parser.add_argument("dump")
    args = parser.parse_args()
    return 0 if check(args.case_json, args.dump) else 1


if __name__ == "__main__":
    sys.exit(main())
