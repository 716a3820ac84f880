"""Frame building and parsing shared by the frame generator and the TX checker."""

import struct
import zlib

from scapy.contrib.ptp_v2 import PTP
from scapy.layers.l2 import Dot1AD, Dot1Q, Ether
from scapy.packet import Raw, bind_layers

PTP_ETHERTYPE = 0x88F7
STREAM_ETHERTYPE = 0xAEFE
SOURCE = "02:48:46:47:01:00"

# Message types and the PTP message length of each
PTP_LENGTHS = {0: 44, 1: 44, 2: 54, 3: 54, 8: 44}

for layer in (Ether, Dot1Q, Dot1AD):
    bind_layers(layer, PTP, type=PTP_ETHERTYPE)


def fcs(data):
    """Ethernet FCS bytes of data, as sent on the wire."""
    return struct.pack("<I", zlib.crc32(data) & 0xFFFFFFFF)


def destination(da_index):
    return "02:48:46:47:00:%02x" % da_index


def l2_header(da_index, tags, outer_ad, ethertype):
    """Ethernet header with zero, one or two VLAN tags."""
    if tags == 0:
        return Ether(dst=destination(da_index), src=SOURCE, type=ethertype)
    if tags == 1:
        outer = Dot1AD if outer_ad else Dot1Q
        return (Ether(dst=destination(da_index), src=SOURCE, type=0x88A8 if outer_ad else 0x8100)
                / outer(vlan=100 + da_index, type=ethertype))
    return (Ether(dst=destination(da_index), src=SOURCE, type=0x88A8)
            / Dot1AD(vlan=100 + da_index, type=0x8100)
            / Dot1Q(vlan=200 + da_index, type=ethertype))


def header_length(tags):
    return 14 + 4 * tags


def ptp_message(message_type, correction, sequence):
    """PTP message with a body of the length IEEE 1588 gives it."""
    length = PTP_LENGTHS[message_type]
    message = PTP(messageType=message_type, messageLength=length, correctionField=correction,
                  clockIdentity=0x024846FFFE470100, portNumber=1, sequenceId=sequence,
                  controlField={0: 0, 1: 1, 8: 2}.get(message_type, 5))
    built = bytes(message)
    return message / Raw(bytes(length - len(built)))


def build(length, da_index=0, tags=0, outer_ad=False, ptp_type=None, correction=0, bad_fcs=False):
    """Frame of the given length including its FCS, and the offset of its tag field."""
    if ptp_type is None:
        packet = l2_header(da_index, tags, outer_ad, STREAM_ETHERTYPE)
        tag_offset = header_length(tags)
    else:
        packet = l2_header(da_index, tags, outer_ad, PTP_ETHERTYPE) / ptp_message(
            ptp_type, correction, 0x100 + da_index)
        tag_offset = header_length(tags) + 36
    data = bytes(packet)
    if len(data) > length - 4:
        raise ValueError("frame of %d bytes does not fit %d" % (len(data) + 4, length))
    payload = bytes((index * 7 + da_index) & 0xFF for index in range(length - 4 - len(data)))
    data += payload
    check = fcs(data)
    if bad_fcs:
        check = bytes(b ^ 0xFF for b in check)
    return data + check, tag_offset


def correction_field(data):
    """correctionField of a PTP event message in a frame, or None."""
    packet = Ether(data[:-4])
    if PTP not in packet:
        return None
    message = packet[PTP]
    if message.messageType > 3:
        return None
    return message.correctionField


def correction_offset(data):
    """Byte offset of the correctionField after zero to two VLAN tags."""
    offset = 12
    ethertype = int.from_bytes(data[offset:offset + 2], "big")
    if ethertype in (0x8100, 0x88A8):
        offset += 4
        if int.from_bytes(data[offset:offset + 2], "big") == 0x8100:
            offset += 4
    return offset + 2 + 8
