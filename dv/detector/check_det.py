#!/usr/bin/env python3
"""Compare the detector testbench's output with the model's expected beats."""

import argparse
import pathlib
import sys

OVERRUN = 1 << 4
OVERFLOW = 1 << 3
TRUNCATED = 1 << 2


def packets_of(path):
    """Packets before and after a datapath reset."""
    packets, beats = [], []
    before = None
    for line in path.read_text().split("\n"):
        if not line.strip():
            continue
        if line.strip() == "flush":
            before, packets = packets, []
            continue
        data, keep, last, user = line.split()
        beats.append((int(data, 16), int(keep, 16), int(last), int(user, 16)))
        if int(last):
            packets.append(beats)
            beats = []
    return (before or [], packets, before is not None), beats


def settle_flush(got_before, want_before):
    """Packets out before a datapath reset: whole ones, then at most one closed with TRUNCATED."""
    errors = []
    for number, mine in enumerate(got_before):
        if number >= len(want_before):
            errors.append(f"{len(got_before)} packets before the reset, only {len(want_before)} sectors")
            break
        theirs = want_before[number]
        if mine == theirs:
            continue
        closing = (0, 0, 1, (theirs[0][3] & 0xFFFF) | (TRUNCATED << 16))
        prefix = [(d, k, 0, u & 0xFFFF) for d, k, _, u in theirs[: len(mine) - 1]]
        if number == len(got_before) - 1 and mine[-1] == closing and mine[:-1] == prefix and len(mine) - 1 < len(theirs):
            continue
        errors.append(f"packet {number} before the reset is neither whole nor a closed prefix")
        break
    return errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("directory")
    parser.add_argument("--expect-overrun", action="store_true")
    parser.add_argument("--expect-cut", action="store_true", help="the reset must catch sectors in flight")
    parser.add_argument("--expect-overflow", action="store_true", help="packets may be cut by a full output FIFO")
    parser.add_argument("--expect-waits", action="store_true",
                        help="the dispatch must have waited for a record place and an engine for output room")
    args = parser.parse_args()
    run = pathlib.Path(args.directory)

    (got_before, got, flushed), dangling = packets_of(run / "out.txt")
    (want_before, want, _), _ = packets_of(run / "expected.txt")
    counters = {}
    done = []
    for line in (run / "done.txt").read_text().split("\n"):
        fields = line.split()
        if len(fields) == 2:
            counters[fields[0]] = int(fields[1])
        elif fields:
            done.append(fields)

    errors = settle_flush(got_before, want_before) if flushed else []
    if dangling:
        errors.append(f"{len(dangling)} beats after the last TLAST")
    whole_before = sum(1 for mine, theirs in zip(got_before, want_before) if mine == theirs)
    if args.expect_cut and whole_before == len(want_before):
        errors.append("every sector before the reset came out whole, the test missed its point")
    if len(got) != len(want):
        errors.append(f"{len(got)} packets, expected {len(want)}")
    overrun_packets = 0
    overflow_packets = 0
    for number, (mine, theirs) in enumerate(zip(got, want)):
        status = mine[-1][3] >> 16
        if status & OVERFLOW and args.expect_overflow:
            # A cut packet is a prefix of the sector and one closing beat with the sector's status
            overflow_packets += 1
            overrun_packets += bool(status & OVERRUN)
            tag = theirs[0][3] & 0xFFFF
            prefix = [(d, k, 0, u & 0xFFFF) for d, k, _, u in theirs[: len(mine) - 1]]
            kept = mine[:-1]
            if status & OVERRUN:
                prefix = [beat[1:] for beat in prefix]
                kept = [beat[1:] for beat in kept]
            wrong_status = (status & ~(OVERFLOW | OVERRUN)) != theirs[-1][3] >> 16
            if mine[-1][:3] != (0, 0, 1) or mine[-1][3] & 0xFFFF != tag or wrong_status:
                errors.append(f"packet {number}: cut packet does not close with one empty TLAST beat")
            elif len(mine) - 1 >= len(theirs) or kept != prefix:
                errors.append(f"packet {number}: cut packet is not a prefix of the sector")
            continue
        if status & OVERRUN:
            # Columns lost to an overrun come out erased, so only the shape is checked
            overrun_packets += 1
            shape = [(k, l, u & 0xFFFF) for _, k, l, u in mine]
            expect = [(k, l, u & 0xFFFF) for _, k, l, u in theirs]
            if shape != expect or (status & ~OVERRUN) != theirs[-1][3] >> 16:
                errors.append(f"packet {number}: overrun packet has the wrong shape")
            continue
        if mine != theirs:
            for beat, (a, b) in enumerate(zip(mine, theirs)):
                if a != b:
                    errors.append(f"packet {number} beat {beat}: got {a[0]:016x} {a[1]:02x} {a[2]} {a[3]:06x}, "
                                  f"expected {b[0]:016x} {b[1]:02x} {b[2]} {b[3]:06x}")
                    break
            else:
                errors.append(f"packet {number}: {len(mine)} beats, expected {len(theirs)}")
        if len(errors) > 10:
            break

    if len(done) != len(got_before) + len(got):
        errors.append(f"{len(done)} completion reports for {len(got_before) + len(got)} packets")
    if args.expect_overflow:
        if not overflow_packets or counters.get("overflow_cols", 0) == 0:
            errors.append("no packet was cut by the output FIFO, the test missed its point")
    elif counters.get("overflow_cols", -1) != 0:
        errors.append(f"output FIFO dropped {counters.get('overflow_cols')} columns")
    if counters.get("obuf_overrun", -1) != 0:
        errors.append("an engine output buffer overran")
    if counters.get("overrun", 0) != overrun_packets and not args.expect_overrun:
        errors.append(f"{counters.get('overrun')} overrun segments, {overrun_packets} overrun packets")
    if args.expect_overrun and not overrun_packets:
        errors.append("no overrun happened, the test missed its point")
    if not args.expect_overrun and overrun_packets:
        errors.append(f"{overrun_packets} packets overran")

    if args.expect_waits:
        for counter, what in (("claim_waits", "dispatch record place"), ("engine_waits", "engine output area")):
            if counters.get(counter, 0) == 0:
                errors.append(f"nothing waited for a {what}, the test missed its point")

    for line in errors:
        print(f"check_det: {line}")
    verdict = "FAIL" if errors else "PASS"
    print(f"check_det: {len(got_before)} packets before a reset, {len(got)} after, {overrun_packets} overrun, {overflow_packets} cut, "
          f"{counters.get('claim_waits', 0)} clocks waiting for a record place, "
          f"{counters.get('engine_waits', 0)} with an engine output buffer promised full, {verdict}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
