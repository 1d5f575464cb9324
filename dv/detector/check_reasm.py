#!/usr/bin/env python3
"""Check the reassembly testbench's output against the reference model's packetize()."""

import argparse
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import srdc_model  # noqa: E402

OVERFLOW = 1 << 3
TRUNCATED = 1 << 2


def read_sectors(path):
    pre, post = [], []
    target = pre
    for line in path.read_text().split("\n"):
        fields = line.split()
        if not fields:
            continue
        if fields[0] in ("flush", "reset"):
            target = post
            continue
        tag, length, conv, has_slot, slot = (int(f) for f in fields[1:6])
        status = int(fields[6], 16)
        raw = bytes.fromhex(fields[7]) if len(fields) > 7 else b""
        target.append(
            dict(tag=tag, length=length, conv=bool(conv), has_slot=has_slot, slot=slot, status=status, data=list(raw))
        )
    return pre, post, target is post


def read_packets(path):
    """Packets in port order. A packet cut by a hardware reset has no TLAST and is kept as it is."""
    packets, beats = [], []
    for line in path.read_text().split("\n"):
        if not line.strip():
            continue
        if line.strip() == "reset":
            if beats:
                packets.append(beats)
            beats = []
            continue
        data, keep, last, user = line.split()
        beats.append((int(data, 16), int(keep, 16), int(last), int(user, 16)))
        if int(last):
            packets.append(beats)
            beats = []
    return packets, beats


def read_done(path):
    done, overflow_cols = [], None
    for line in path.read_text().split("\n"):
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "overflow_cols":
            overflow_cols = int(fields[1])
            continue
        _, has_slot, slot, tag, status, columns = fields
        done.append((int(has_slot), int(slot), int(tag, 16), int(status, 16), int(columns)))
    return done, overflow_cols


def data_columns(packet):
    return sum(bin(keep & 0x55).count("1") for _, keep, _, _ in packet)


def expected_packet(sector, packet):
    status = packet[-1][3] >> 16
    cut = None
    if status & OVERFLOW:
        cut = data_columns(packet)
        if cut >= sector["length"] or cut % 4:
            return None, f"OVERFLOW with {cut} of {sector['length']} columns emitted"
    expect_status = sector["status"] | (OVERFLOW if cut is not None else 0)
    return srdc_model.packetize(sector["data"], sector["tag"], expect_status, sector["conv"], cut), None


def truncated_ok(sector, packet):
    """A packet closed by a datapath reset, or cut short by a hardware reset."""
    full = srdc_model.packetize(sector["data"], sector["tag"], sector["status"], sector["conv"])
    if not packet[-1][2]:
        cut = [(d, k, 0, sector["tag"]) for d, k, _, _ in full[: len(packet)]]
        return len(packet) < len(full) and packet == cut
    body = packet[:-1]
    if len(body) >= len(full) or not body:
        return False
    prefix = [(d, k, 0, sector["tag"]) for d, k, _, _ in full[: len(body)]]
    data, keep, last, user = packet[-1]
    status = user >> 16

    # The closing beat keeps what the sector's records and any overflow raised before the reset
    return (body == prefix and (data, keep, last, user & 0xFFFF) == (0, 0, 1, sector["tag"])
            and status & TRUNCATED and status & ~(TRUNCATED | OVERFLOW | sector["status"]) == 0)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("directory")
    parser.add_argument("--no-overflow", action="store_true")
    parser.add_argument("--expect-overflow", action="store_true")
    parser.add_argument("--expect-truncated", action="store_true")
    parser.add_argument("--expect-kept", action="store_true", help="a cut packet must keep OVERFLOW")
    args = parser.parse_args()
    run = pathlib.Path(args.directory)

    pre, post, flushed = read_sectors(run / "sectors.txt")
    packets, dangling = read_packets(run / "out.txt")
    done, overflow_cols = read_done(run / "done.txt")
    errors = []
    if dangling:
        errors.append(f"{len(dangling)} beats after the last TLAST")
    if overflow_cols is None:
        errors.append("the testbench did not finish")

    matched = []
    dropped_expected = 0
    index = 0
    closed = False
    truncated = 0
    for number, sector in enumerate(pre + post):
        in_pre = number < len(pre)
        if closed and in_pre:
            continue
        if index >= len(packets):
            if in_pre and flushed:
                closed = True
                continue
            errors.append(f"sector {number} (tag {sector['tag']:04x}) has no packet")
            break
        packet = packets[index]
        if packet[0][3] & 0xFFFF != sector["tag"]:
            if in_pre and flushed:
                closed = True
                continue
            errors.append(f"sector {number}: packet tag {packet[-1][3] & 0xFFFF:04x}, expected {sector['tag']:04x}")
            break
        expect, problem = expected_packet(sector, packet) if packet[-1][2] else (None, "no TLAST")
        if expect is not None and packet == expect:
            if packet[-1][3] >> 16 & OVERFLOW:
                dropped_expected += sector["length"] - data_columns(packet)
        elif in_pre and flushed and truncated_ok(sector, packet):
            closed = True
            truncated += 1
        else:
            errors.append(f"sector {number} (tag {sector['tag']:04x}): {problem or 'beats differ from the model'}")
            for got, want in zip(packet, expect or []):
                if got != want:
                    errors.append(f"  first difference: got {got}, expected {want}")
                    break
            break
        matched.append((sector, packet))
        index += 1
    if index < len(packets) and not errors:
        errors.append(f"{len(packets) - index} packets more than sectors")

    # Completion reports, one per TLAST handshake and in the same order
    closed_packets = [(sector, packet) for sector, packet in matched if packet[-1][2]]
    if len(done) != len(closed_packets):
        errors.append(f"{len(done)} completion reports for {len(closed_packets)} packets")
    for (sector, packet), report in zip(closed_packets, done):
        want = (sector["has_slot"], sector["slot"], sector["tag"], packet[-1][3] >> 16, data_columns(packet))
        if report != want:
            errors.append(f"completion report {report}, expected {want}")
            break

    overflowed = sum(1 for _, packet in matched if packet[-1][3] >> 16 & OVERFLOW)
    if not flushed and overflow_cols is not None and overflow_cols != dropped_expected:
        errors.append(f"overflow counter {overflow_cols}, expected {dropped_expected}")
    if args.no_overflow and overflowed:
        errors.append(f"{overflowed} sectors overflowed")
    if args.expect_overflow and not overflowed:
        errors.append("no sector overflowed, the test missed its point")

    if args.expect_truncated and not truncated:
        errors.append("no packet was closed by the datapath reset, the test missed its point")
    kept = [packet for _, packet in matched if packet[-1][3] >> 16 & TRUNCATED and packet[-1][3] >> 16 & OVERFLOW]
    if args.expect_kept and not kept:
        errors.append("no packet closed by the datapath reset kept OVERFLOW")

    for line in errors:
        print(f"check_reasm: {line}")
    verdict = "FAIL" if errors else "PASS"
    print(f"check_reasm: {len(matched)} packets checked, {overflowed} overflowed, {truncated} truncated, {verdict}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
