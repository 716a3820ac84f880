#!/usr/bin/env python3
"""Measure the correction accuracy of the event messages that the top-level testbench captured."""

import argparse
import fractions
import os
import sys

from scapy.contrib.ptp_v2 import PTP
from scapy.layers.l2 import Dot1AD, Dot1Q, Ether

import check_tx

MESSAGE_NAMES = {0: "Sync", 1: "Delay_Req", 2: "Pdelay_Req", 3: "Pdelay_Resp"}
LSB = fractions.Fraction(1, 1 << 16)
TARGET_LSB = 1


def tag_count(packet):
    """Number of VLAN tags ahead of the PTP message."""
    count = 0
    layer = packet.payload
    while isinstance(layer, (Dot1Q, Dot1AD)):
        count += 1
        layer = layer.payload
    return count


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("records", help="tx_frames.txt written by the testbench, or its folder")
    arguments = parser.parse_args()

    path = arguments.records
    if os.path.isdir(path):
        path = os.path.join(path, "tx_frames.txt")
    print("check_correction: reading %s" % path, flush=True)
    if not os.path.exists(path):
        print("check_correction: %s does not exist" % path)
        return 1

    # LT of every change of the increment, when the test wrote them
    changes_path = os.path.join(os.path.dirname(path), "time_changes.txt")
    changes = None
    if os.path.exists(changes_path):
        changes = []
        with open(changes_path) as handle:
            for line in handle:
                if not line.startswith("change "):
                    continue
                fields = {key: int(value) for key, value in (
                    item.split("=", 1) for item in line.split()[1:])}
                changes.append(fractions.Fraction(fields["lt_ns"]) +
                               fractions.Fraction(fields["lt_frac"], 1 << 32))
        print("check_correction: %d changes of the increment" % len(changes), flush=True)
    spanning = 0

    frames = 0
    faulty = 0
    worst = fractions.Fraction(0)
    seen = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.startswith("frame "):
                continue
            record = check_tx.parse_record(line)
            frames += 1

            # Bytes, FCS and correctionField as the TX checker sees them
            faults = check_tx.check(record)
            if faults:
                faulty += 1
                print("check_correction: line %d, tag %s: %s" % (number, record["tag"],
                                                                   "; ".join(faults)))

            # Event messages parsed afresh from the captured bytes
            packet = Ether(record["out"][:-4])
            if PTP not in packet or packet[PTP].messageType > 3:
                continue
            before = Ether(record["in"][:-4])[PTP].correctionField
            after = packet[PTP].correctionField
            key = (packet[PTP].messageType, tag_count(packet))
            seen[key] = seen.get(key, 0) + 1
            error = abs((after - before) * LSB - check_tx.exact_residence(record)) / LSB
            worst = max(worst, error)

            # Residence times that span a change, from the SFD to the launch
            if changes:
                launch = fractions.Fraction(record["launch_ns"]) + fractions.Fraction(
                    record["launch_frac"], 1 << 32)
                sfd = launch - check_tx.exact_residence(record) + fractions.Fraction(
                    record["egress_latency"] + record["ingress_latency"], 1 << 16)
                if any(sfd < change <= launch for change in changes):
                    spanning += 1
            if frames % 1000 == 0:
                print("check_correction: %d frames read" % frames, flush=True)

    # Every message type with every tag count
    messages = sum(seen.values())
    missing = []
    for message_type, name in MESSAGE_NAMES.items():
        counts = [seen.get((message_type, tags), 0) for tags in range(3)]
        print("check_correction: %-11s with 0, 1, 2 tags: %d, %d, %d" % (name, *counts))
        missing += ["%s with %d tags" % (name, tags) for tags in range(3) if counts[tags] == 0]

    print("FIGURE correction_accuracy_lsb=%.6f target=%d error=%s messages=%d" % (
        float(worst), TARGET_LSB, worst, messages))
    failed = False
    if messages == 0:
        print("check_correction: no event message was checked")
        failed = True
    if changes is not None:
        print("check_correction: %d event messages span a change of the increment" % spanning)
        if spanning == 0:
            print("check_correction: no residence time spans a change")
            failed = True
    if faulty:
        print("check_correction: %d of %d frames with faults" % (faulty, frames))
        failed = True
    if missing:
        print("check_correction: no %s" % ", ".join(missing))
        failed = True
    if worst > TARGET_LSB:
        print("check_correction: correction error %.4f LSB of 2^-16 ns, the target is %d LSB" % (
            float(worst), TARGET_LSB))
        failed = True
    print("check_correction: %s" % ("failed" if failed else "passed"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
