#!/usr/bin/env python3
# =============================================================================
# gen_frames.py : builds directed stimulus frames with scapy
# =============================================================================
"""Writes one stimulus file per directed test into dv/tests/cases.

Each line holds one frame:
  port time_ns gap lane error error_offset directed dport dclass ts_req tag length bytes...
Bytes are hex and exclude the FCS, which the XGMII driver appends.
"""

import argparse
import pathlib

from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw

# Stimulus error codes, as in arn_ref_frame_pkg
GOOD, BAD_FCS, RUNT, OVERSIZE, ERROR_CHAR = range(5)
CPU = "cpu"

STATION = {name: f"02:00:00:00:00:{index:02x}" for index, name in enumerate("ABCDEFGH", 1)}
FLOOD_DA = "02:00:00:00:00:ee"


class Case:
    def __init__(self, name):
        self.name = name
        self.lines = []
        self.count = 0

    def add(self, frame, port, time_ns, wire_len=None, gap=12, lane=None, error=GOOD,
            error_offset=0, directed=None, ts_tag=None):
        """Pads the frame to wire_len bytes (FCS included) and records it."""
        self.count += 1
        data = bytes(frame)
        if wire_len is not None:
            pad = wire_len - 4 - len(data)
            # the first payload bytes carry a sequence number so frames differ
            marker = (self.count & 0xFFFF).to_bytes(2, "big")
            filler = bytes((self.count * 7 + i) & 0xFF for i in range(max(pad - 2, 0)))
            data = data + (marker + filler)[:max(pad, 0)]
        dport, dclass = directed if directed else (0, 0)
        if lane is None:
            lane = 4 * (self.count % 2)
        self.lines.append(" ".join(str(v) for v in (
            port if port != CPU else -1, time_ns, gap, lane, error, error_offset,
            int(directed is not None), dport, dclass, int(ts_tag is not None),
            ts_tag or 0, len(data))) + " " + data.hex(" "))

    def write(self, folder):
        path = folder / f"{self.name}.txt"
        path.write_text("\n".join(self.lines) + "\n")


def eth(src, dst, ether_type=0x88B5, vid=None, pcp=0):
    frame = Ether(src=src, dst=dst)
    if vid is not None:
        frame /= Dot1Q(vlan=vid, prio=pcp, type=ether_type)
    else:
        frame.type = ether_type
    return frame


def smoke():
    case = Case("smoke")
    a, b = STATION["A"], STATION["B"]
    case.add(eth(a, b), 0, 0, 64)
    case.add(eth(b, a), 1, 4000, 64)
    time_ns = 8000
    for size in (64, 1518, 9216, 64):
        case.add(eth(a, b), 0, time_ns, size)
        case.add(eth(b, a), 1, time_ns, size)
        time_ns += 2000
    return case


def traps():
    case = Case("traps")
    a, b = STATION["A"], STATION["B"]
    for low in (0x0, 0x1, 0x2, 0xE, 0xF):
        case.add(eth(a, f"01:80:c2:00:00:{low:02x}"), 2, 0, 64)
    case.add(eth(a, "01:80:c2:00:00:10"), 2, 0, 64)
    c, d = STATION["C"], STATION["D"]
    case.add(eth(c, "01:1b:19:00:00:00", ether_type=0x88F7), 3, 0, 90)
    case.add(eth(c, b, ether_type=0x88F7, vid=1, pcp=5), 3, 0, 90)
    case.add(eth(b, d, ether_type=0x0800), 4, 0, 1518)
    return case


def rx_errors():
    case = Case("rx_errors")
    a, b, c = STATION["A"], STATION["B"], STATION["C"]
    # bad frames come from C, which must never be learned
    case.add(eth(c, b), 0, 0, 128, error=BAD_FCS)
    case.add(eth(c, b), 0, 0, 60, error=RUNT)
    case.add(eth(c, b), 0, 0, 9220, error=OVERSIZE)
    case.add(eth(c, b), 0, 0, 512, error=ERROR_CHAR, error_offset=100)
    case.add(eth(c, b), 0, 0, 64, error=BAD_FCS)
    case.add(eth(a, b), 0, 0, 9216)
    case.add(eth(c, b), 0, 0, 63, error=RUNT)
    case.add(eth(c, b), 1, 0, 9217, error=OVERSIZE)
    case.add(eth(c, b), 1, 0, 64, error=ERROR_CHAR, error_offset=63)
    case.add(eth(c, b), 1, 0, 64, error=ERROR_CHAR, error_offset=0)
    case.add(eth(a, b), 1, 0, 64)
    case.add(eth(b, c), 2, 15000, 64)
    case.add(eth(b, a), 2, 15000, 64)
    return case


def vlan_edit():
    case = Case("vlan_edit")
    a, b, c, d = STATION["A"], STATION["B"], STATION["C"], STATION["D"]
    frames = [
        (eth(a, FLOOD_DA), 0, 128),                            # tag added on 1 and 2
        (eth(b, FLOOD_DA, vid=10, pcp=5), 1, 200),             # stripped on 0, rewritten on 2
        (eth(b, FLOOD_DA, vid=10, pcp=1), 1, 64),              # stripped to 56, padded
        (eth(a, FLOOD_DA, vid=20), 0, 128),                    # port 0 not a member
        (eth(c, FLOOD_DA, vid=20, pcp=2), 2, 1518),            # stripped on 3, CPU unedited
        (eth(b, FLOOD_DA, vid=0, pcp=6), 1, 300),              # priority tag takes PVID 1
        (eth(d, FLOOD_DA), 3, 64),                             # PVID 20, default priority 6
        (eth(c, FLOOD_DA, vid=30), 2, 128),                    # VLAN without members
        (eth(c, a, vid=10, pcp=4), 2, 9216),                   # learned, unicast to 0
        (eth(a, c), 0, 64),                                    # learned, unicast to 2
        (eth(c, b, vid=10, pcp=2) , 2, 64),                    # learned, unicast to 1
    ]
    for index, (frame, port, size) in enumerate(frames):
        case.add(frame, port, 3000 * index, size)
    # DEI kept on rewrite
    frame = eth(c, FLOOD_DA, vid=10, pcp=2)
    frame[Dot1Q].id = 1
    case.add(frame, 2, 3000 * len(frames), 100)
    return case


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="dv/tests/cases", type=pathlib.Path)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    for build in (smoke, traps, rx_errors, vlan_edit):
        build().write(args.out)


if __name__ == "__main__":
    main()
