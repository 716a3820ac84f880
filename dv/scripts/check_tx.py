#!/usr/bin/env python3
"""Check the frames that the top-level testbench captured on TX: FCS, bytes and correctionField."""

import argparse
import fractions
import os
import struct
import sys
import zlib

from scapy.contrib.ptp_v2 import PTP
from scapy.layers.l2 import Ether

import hfg_frames

TS_WRAP = 1 << 32


def parse_record(line):
    fields = dict(item.split("=", 1) for item in line.split()[1:])
    record = {key: int(value) for key, value in fields.items() if key not in ("in", "out", "tag")}
    record["tag"] = fields["tag"]
    record["in"] = bytes.fromhex(fields["in"])
    record["out"] = bytes.fromhex(fields["out"])
    return record


def residence(record):
    """Residence time in units of 2^-16 ns: the launch stamp plus the latencies less the SFD."""
    stamp = ((record["launch_ns"] % TS_WRAP) << 16) | (record["launch_frac"] >> 16)
    sfd = (record["sfd_ns"] << 16) | record["sfd_frac"]
    return (stamp + record["egress_latency"] + record["ingress_latency"] - sfd) % (1 << 48)


def exact_residence(record):
    """Residence time in ns without the truncation of the launch stamp."""
    launch = fractions.Fraction(record["launch_ns"] % TS_WRAP) + fractions.Fraction(
        record["launch_frac"], 1 << 32)
    sfd = fractions.Fraction(record["sfd_ns"]) + fractions.Fraction(record["sfd_frac"], 1 << 16)
    latencies = fractions.Fraction(record["egress_latency"] + record["ingress_latency"], 1 << 16)
    return (launch + latencies - sfd) % TS_WRAP


def ptp_fields(data):
    """PTP header and body fields of a frame as Scapy decodes them, without the FCS."""
    packet = Ether(data[:-4])
    if PTP not in packet:
        return None
    message = packet[PTP]
    return {name: message.getfieldval(name) for name in (field.name for field in message.fields_desc)}


def check_ptp(sent, seen):
    """Faults of the PTP fields other than the correctionField."""
    before = ptp_fields(sent)
    after = ptp_fields(seen)
    if before is None:
        return []
    if after is None:
        return ["the PTP message did not decode on TX"]
    faults = []
    for name, value in before.items():
        if name != "correctionField" and after.get(name) != value:
            faults.append("PTP %s is %r, expected %r" % (name, after.get(name), value))
    return faults


def check(record):
    """List of faults of one captured frame."""
    faults = []
    sent = record["in"]
    seen = record["out"]
    stomped = record["cut_through"] and (record["fcs_error"] or len(sent) > record["max_len"])
    expected_length = record["max_len"] if record["cut_through"] and len(sent) > record["max_len"] \
        else len(sent)
    if len(seen) != expected_length:
        return ["length %d, expected %d" % (len(seen), expected_length)]

    # FCS over the outgoing bytes, inverted on a stomp
    crc = zlib.crc32(seen[:-4]) & 0xFFFFFFFF
    if stomped:
        crc ^= 0xFFFFFFFF
    if seen[-4:] != struct.pack("<I", crc):
        faults.append("FCS %s, expected %s%s" % (seen[-4:].hex(), struct.pack("<I", crc).hex(),
                                                 " (stomped)" if stomped else ""))

    # correctionField of event messages, everything else unchanged
    changed = range(0)
    before = hfg_frames.correction_field(sent)
    if before is not None:
        after = hfg_frames.correction_field(seen)
        offset = hfg_frames.correction_offset(seen)
        if after is None:
            return ["the PTP event message did not parse on TX"]
        wanted = (before + residence(record)) % (1 << 64)
        if wanted >= 1 << 63:
            wanted -= 1 << 64
        if after != wanted:
            faults.append("correctionField %d, expected %d" % (after, wanted))
        if abs(fractions.Fraction(after - before, 1 << 16) - exact_residence(record)) \
                > fractions.Fraction(1, 1 << 16):
            faults.append("correction more than 2^-16 ns from the exact residence")
        changed = range(offset, offset + 8)
        faults.extend(check_ptp(sent, seen))
    for index in range(expected_length - 4):
        if index in changed:
            continue
        if seen[index] != sent[index]:
            faults.append("byte %d is %02x, expected %02x" % (index, seen[index], sent[index]))
            break
    return faults


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("records", help="tx_frames.txt written by the testbench, or its folder")
    parser.add_argument("--allow-empty", action="store_true")
    arguments = parser.parse_args()

    path = arguments.records
    if os.path.isdir(path):
        path = os.path.join(path, "tx_frames.txt")
    total = 0
    failed = 0
    events = 0
    print("check_tx: reading %s" % path, flush=True)
    if not os.path.exists(path):
        print("check_tx: %s does not exist" % path)
        return 1
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.startswith("frame "):
                continue
            record = parse_record(line)
            total += 1
            if hfg_frames.correction_field(record["in"]) is not None:
                events += 1
            faults = check(record)
            if faults:
                failed += 1
                print("check_tx: line %d, tag %s, egress %d: %s" % (
                    number, record["tag"], record["egress"], "; ".join(faults)))
            if total % 500 == 0:
                print("check_tx: %d frames checked" % total, flush=True)
    print("check_tx: %d frames, %d PTP event messages, %d with faults" % (total, events, failed))
    if total == 0 and not arguments.allow_empty:
        print("check_tx: no frames in %s" % path)
        return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
