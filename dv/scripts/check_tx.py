#!/usr/bin/env python3
"""Checks the TX pcaps of a top-level test, exit status nonzero on any failure."""
import argparse
import shutil
import struct
import subprocess
import sys
import zlib

TSHARK_FIELDS = [
    "frame.number",
    "eth.fcs.status",
    "ip.checksum.status",
    "tcp.checksum.status",
    "ip.id",
    "ip.src",
    "tcp.srcport",
    "ip.dst",
    "tcp.dstport",
    "tcp.seq_raw",
    "tcp.len",
    "tcp.flags.syn",
    "tcp.flags.fin",
]
GOOD = "1"


def read_pcap(path):
    with open(path, "rb") as handle:
        data = handle.read()
    if len(data) < 24:
        raise ValueError(f"{path}: not a pcap file")
    magic = struct.unpack("<I", data[:4])[0]
    order = {0xA1B2C3D4: "<", 0xA1B23C4D: "<", 0xD4C3B2A1: ">", 0x4D3CB2A1: ">"}.get(magic)
    if order is None:
        raise ValueError(f"{path}: bad pcap magic {magic:#x}")
    frames = []
    pos = 24
    while pos < len(data):
        if pos + 16 > len(data):
            raise ValueError(f"{path}: truncated record header")
        caplen = struct.unpack(order + "I", data[pos + 8:pos + 12])[0]
        frames.append(data[pos + 16:pos + 16 + caplen])
        pos += 16 + caplen
    return frames


def fcs_good(frame):
    if len(frame) < 5:
        return False
    return zlib.crc32(frame[:-4]) & 0xFFFFFFFF == struct.unpack("<I", frame[-4:])[0]


def tshark_rows(path):
    cmd = ["tshark", "-n", "-r", path,
           "-o", "eth.fcs:Always", "-o", "eth.check_fcs:TRUE", "--disable-protocol", "prp",
           "-o", "ip.check_checksum:TRUE", "-o", "tcp.check_checksum:TRUE",
           "-o", "tcp.analyze_sequence_numbers:FALSE",
           "-T", "fields", "-E", "separator=|", "-E", "occurrence=f"]
    for field in TSHARK_FIELDS:
        cmd += ["-e", field]
    result = subprocess.run(cmd, capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"tshark failed on {path}: {result.stderr.strip()}")
    return [dict(zip(TSHARK_FIELDS, line.split("|"))) for line in result.stdout.splitlines()]


def check_good(path, sessions, ids, errors):
    frames = read_pcap(path)
    rows = tshark_rows(path)
    if len(rows) != len(frames):
        errors.append(f"{path}: tshark read {len(rows)} frames, the file holds {len(frames)}")
    for number, frame in enumerate(frames, 1):
        if not fcs_good(frame):
            errors.append(f"{path} frame {number}: zlib crc32 does not match the FCS")
    for row in rows:
        number = row["frame.number"]
        if row["eth.fcs.status"] != GOOD:
            errors.append(f"{path} frame {number}: tshark FCS status {row['eth.fcs.status'] or 'missing'}")
        if row["ip.checksum.status"] and row["ip.checksum.status"] != GOOD:
            errors.append(f"{path} frame {number}: IPv4 checksum status {row['ip.checksum.status']}")
        if row["tcp.srcport"]:
            if row["tcp.checksum.status"] != GOOD:
                errors.append(f"{path} frame {number}: TCP checksum status {row['tcp.checksum.status']}")
            key = (row["ip.src"], row["tcp.srcport"], row["ip.dst"], row["tcp.dstport"])
            seq = int(row["tcp.seq_raw"])
            length = int(row["tcp.len"]) + int(row["tcp.flags.syn"] == "1") + int(row["tcp.flags.fin"] == "1")
            expected = sessions.get(key)
            if expected is not None and seq != expected:
                errors.append(f"{path} frame {number}: session {key} sequence {seq}, expected {expected}")
            sessions[key] = (seq + length) & 0xFFFFFFFF
            if ids is not None:
                ip_id = int(row["ip.id"], 16)
                if key in ids and ip_id != ids[key]:
                    errors.append(f"{path} frame {number}: session {key} IPv4 ID {ip_id}, expected {ids[key]}")
                ids[key] = (ip_id + 1) & 0xFFFF
    return len(frames)


def check_aborted(path, errors):
    frames = read_pcap(path)
    for number, frame in enumerate(frames, 1):
        if fcs_good(frame):
            errors.append(f"{path} frame {number}: aborted frame has a valid FCS")
    return len(frames)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("pcaps", nargs="+", help="pcaps of sent frames")
    parser.add_argument("--aborted", nargs="*", default=[], help="pcaps of aborted frames")
    parser.add_argument("--min-frames", type=int, default=0, help="fewest sent frames over all pcaps")
    parser.add_argument("--ipid", action="store_true", help="check IPv4 ID continuity per TCP session")
    args = parser.parse_args()

    if shutil.which("tshark") is None:
        print("check_tx: tshark not found")
        return 1
    errors = []
    sessions = {}
    ids = {} if args.ipid else None
    total = 0
    try:
        for path in args.pcaps:
            total += check_good(path, sessions, ids, errors)
        aborted = sum(check_aborted(path, errors) for path in args.aborted)
    except (OSError, ValueError, RuntimeError, KeyError) as error:
        print(f"check_tx: {error}")
        return 1
    if total < args.min_frames:
        errors.append(f"{total} frames sent, expected at least {args.min_frames}")
    for line in errors[:50]:
        print(f"check_tx: {line}")
    print(f"check_tx: {total} frames, {aborted} aborted, {len(sessions)} TCP sessions, {len(errors)} errors")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
