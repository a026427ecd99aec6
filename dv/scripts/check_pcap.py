#!/usr/bin/env python3
# =============================================================================
# check_pcap.py : compares tshark's decode of egress pcaps with the scoreboard
# =============================================================================
"""Decodes every egress pcap of one test run with tshark and compares frame
count, length, VLAN ID and FCS status with expected.txt from the scoreboard.

expected.txt holds, per port, a line "port P N" followed by N lines
"length vid status", with vid -1 for an untagged frame and status good or bad.
"""

import argparse
import pathlib
import shutil
import subprocess
import sys

FCS_STATUS = {"good": "1", "bad": "0"}
MIN_CHECKED = 18
PCAP_HEADER = 24
RECORD_HEADER = 16
PCAP_MAGIC = (b"\x4d\x3c\xb2\xa1", b"\xd4\xc3\xb2\xa1")


def read_expected(path):
    ports = {}
    lines = path.read_text().split("\n")
    index = 0
    while index < len(lines):
        line = lines[index].strip()
        index += 1
        if not line:
            continue
        words = line.split()
        if len(words) != 3 or words[0] != "port":
            raise ValueError(f"{path}: cannot parse '{line}'")
        port, count = int(words[1]), int(words[2])
        frames = []
        for _ in range(count):
            fields = lines[index].split()
            index += 1
            if len(fields) != 3 or fields[2] not in FCS_STATUS:
                raise ValueError(f"{path}: cannot parse frame line '{lines[index - 1]}'")
            frames.append((int(fields[0]), int(fields[1]), fields[2]))
        ports[port] = frames
    return ports


def record_count(pcap):
    data = pcap.read_bytes()
    if len(data) < PCAP_HEADER or data[:4] not in PCAP_MAGIC:
        raise RuntimeError(f"{pcap}: not a little-endian pcap file")
    count = 0
    offset = PCAP_HEADER
    while offset < len(data):
        if offset + RECORD_HEADER > len(data):
            raise RuntimeError(f"{pcap}: record header cut at byte {offset}")
        length = int.from_bytes(data[offset + 8:offset + 12], "little")
        offset += RECORD_HEADER + length
        count += 1
    if offset != len(data):
        raise RuntimeError(f"{pcap}: last record cut")
    return count


# One tshark run decodes the pcaps joined end to end, because its start-up
# costs more than the decode. The record counts split its lines by port.
def decode(tshark, pcaps, workdir):
    joined = workdir / "egress_joined.pcap"
    if len(pcaps) == 1:
        source = pcaps[0]
    else:
        merge = [shutil.which("mergecap") or "mergecap", "-a", "-F", "pcap", "-w", str(joined)]
        result = subprocess.run(merge + [str(pcap) for pcap in pcaps],
                                capture_output=True, text=True, check=False)
        if result.returncode != 0:
            raise RuntimeError(f"mergecap failed: {result.stderr.strip()}")
        source = joined
    command = [tshark, "-r", str(source), "-T", "fields", "-E", "separator=;",
               "-e", "frame.len", "-e", "vlan.id", "-e", "eth.fcs.status",
               "-o", "eth.check_fcs:TRUE", "-o", "eth.fcs:Always"]
    result = subprocess.run(command, capture_output=True, text=True, check=False)
    if result.returncode != 0:
        raise RuntimeError(f"tshark failed on {source}: {result.stderr.strip()}")
    joined.unlink(missing_ok=True)
    frames = []
    for line in result.stdout.splitlines():
        fields = line.split(";")
        if len(fields) != 3:
            raise RuntimeError(f"{source}: cannot parse tshark line '{line}'")
        length, vid, status = fields
        # an inner tag would list two IDs, the outer one is compared
        vid = int(vid.split(",")[0]) if vid else -1
        frames.append((int(length), vid, status))
    counts = [record_count(pcap) for pcap in pcaps]
    if len(frames) != sum(counts):
        raise RuntimeError(f"tshark decoded {len(frames)} frames of {sum(counts)} records")
    decoded = []
    for count in counts:
        decoded.append(frames[:count])
        frames = frames[count:]
    return decoded


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("run_dir", type=pathlib.Path)
    args = parser.parse_args()

    tshark = shutil.which("tshark")
    if tshark is None:
        print("check_pcap: FAIL, tshark is not installed")
        return 1
    expected_path = args.run_dir / "expected.txt"
    if not expected_path.exists():
        print(f"check_pcap: FAIL, {expected_path} is missing")
        return 1

    failures = 0
    total = 0
    expected = sorted(read_expected(expected_path).items())
    present = []
    for port, frames in expected:
        pcap = args.run_dir / f"port{port}.pcap"
        if not pcap.exists():
            print(f"check_pcap: FAIL, {pcap} is missing")
            failures += 1
            continue
        present.append((port, frames, pcap))
    decodes = decode(tshark, [pcap for _, _, pcap in present], args.run_dir) if present else []
    for (port, frames, _), decoded in zip(present, decodes):
        if len(decoded) != len(frames):
            print(f"port {port}: tshark decoded {len(decoded)} frames, expected {len(frames)}")
            failures += 1
        for number, (seen, wanted) in enumerate(zip(decoded, frames)):
            length, vid, status = wanted
            # tshark gives no FCS status for a cut frame too short to hold
            # a header and an FCS, which counts as bad
            if status == "bad" and seen[2] == "" and length < MIN_CHECKED:
                seen = (seen[0], seen[1], FCS_STATUS["bad"])
            if seen != (length, vid, FCS_STATUS[status]):
                print(f"port {port} frame {number}: tshark length {seen[0]} vid {seen[1]} "
                      f"fcs {seen[2]}, expected length {length} vid {vid} fcs {status}")
                failures += 1
        total += len(decoded)
    verdict = "PASS" if failures == 0 else "FAIL"
    print(f"check_pcap {args.run_dir}: {verdict}, {total} frames decoded, {failures} mismatches")
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
