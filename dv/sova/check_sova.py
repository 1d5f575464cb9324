#!/usr/bin/env python3
"""Compare the blocks read from srdc_sova with the model's expected blocks."""

import json
import sys


def read_output(path):
    """Blocks between flush markers, and the testbench's error count."""
    chunks = [[]]
    columns = []
    errors = None
    overruns = None
    with open(path) as f:
        for line in f:
            field = line.split()
            if not field:
                continue
            if field[0] == "C":
                columns.append([int(field[1], 16), int(field[2], 16)])
            elif field[0] == "B":
                block = {"ncol": int(field[1]), "seg_last": int(field[2]), "bytes": columns}
                chunks[-1].append(block)
                columns = []
            elif field[0] == "F":
                chunks.append([])
                columns = []
            elif field[0] == "O":
                overruns = (int(field[1]), int(field[2]))
            elif field[0] == "END":
                errors = int(field[1])
    return chunks, errors, overruns


def expected_chunks(expected):
    chunks = [[]]
    for item in expected:
        if item.get("flush"):
            chunks.append([])
        else:
            chunks[-1].extend((item["name"], block) for block in item["blocks"])
    return chunks


def compare(name, got, want, exact):
    failures = 0
    if exact and len(got) != len(want):
        print(f"{name}: {len(got)} blocks read, {len(want)} expected")
        failures += 1
    if len(got) > len(want):
        print(f"{name}: {len(got) - len(want)} blocks more than expected")
        failures += 1
    for index, (block, (segment, ref)) in enumerate(zip(got, want)):
        if block["ncol"] != ref["ncol"] or block["seg_last"] != ref["seg_last"]:
            print(f"{name}: block {index} ({segment}) has ncol {block['ncol']} "
                  f"seg_last {block['seg_last']}, expected {ref['ncol']} {ref['seg_last']}")
            failures += 1
            continue
        for column, (a, b) in enumerate(zip(block["bytes"], ref["bytes"])):
            if a != b:
                print(f"{name}: block {index} ({segment}) column {column}: "
                      f"got {a[0]:02x} {a[1]:02x}, expected {b[0]:02x} {b[1]:02x}")
                failures += 1
                break
    return failures


def main():
    if len(sys.argv) != 3:
        print("usage: check_sova.py EXPECTED.json OUTPUT.txt", file=sys.stderr)
        return 2
    with open(sys.argv[1]) as f:
        case = json.load(f)
    expected = case["expected"]
    got, errors, overruns = read_output(sys.argv[2])
    if errors is None or overruns is None:
        print(f"{sys.argv[2]}: simulation did not finish")
        return 1
    want = expected_chunks(expected)

    # With the reader held, every block past the sixteenth finds no free area and is not written.
    # The first sixteen must read back intact once the reader runs.
    if case.get("hold_reader"):
        blocks = sum(len(part) for part in want)
        kept = min(blocks, 16)
        failures = errors + compare("kept blocks", got[0][:kept], want[0][:kept], exact=True)
        if sum(len(part) for part in got) != blocks:
            print(f"{sum(len(part) for part in got)} blocks read, {blocks} expected")
            failures += 1
        ok = failures == 0 and overruns == (max(0, blocks - 16), blocks)
        print(f"{sys.argv[2]}: {overruns[0]} overruns in {overruns[1]} blocks, "
              f"{max(0, blocks - 16)} in {blocks} expected, first {kept} intact, "
              f"{'PASS' if ok else 'FAIL'}")
        return 0 if ok else 1

    if len(got) != len(want):
        print(f"{len(got)} flush-separated parts read, {len(want)} expected")
        return 1
    failures = errors
    for index, (part, ref) in enumerate(zip(got, want)):
        failures += compare(f"part {index}", part, ref, exact=index == len(want) - 1)
    blocks = sum(len(part) for part in got)
    print(f"{sys.argv[2]}: {blocks} blocks, {'PASS' if failures == 0 else 'FAIL'}")
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
