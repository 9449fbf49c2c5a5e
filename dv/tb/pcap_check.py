#!/usr/bin/env python3
"""Check a capture of link traffic with tshark and dump the decoded BTH fields."""

import argparse
import csv
import os
import shutil
import struct
import subprocess
import sys
import zlib

FIELDS = [
    ("number", "frame.number"),
    ("length", "frame.len"),
    ("opcode", "infiniband.bth.opcode"),
    ("dqpn", "infiniband.bth.destqp"),
    ("psn", "infiniband.bth.psn"),
    ("ackreq", "infiniband.bth.a"),
    ("se", "infiniband.bth.se"),
    ("padcnt", "infiniband.bth.padcnt"),
    ("pkey", "infiniband.bth.p_key"),
    ("syndrome", "infiniband.aeth.syndrome"),
    ("msn", "infiniband.aeth.msn"),
    ("reth_va", "infiniband.reth.va"),
    ("reth_rkey", "infiniband.reth.r_key"),
    ("reth_dmalen", "infiniband.reth.dmalen"),
    ("ipv6", "ipv6.version"),
    ("udp_checksum", "udp.checksum"),
    ("udp_sport", "udp.srcport"),
    ("malformed", "_ws.malformed"),
    ("severity", "_ws.expert.severity"),
    ("expert", "_ws.expert.message"),
]

SEVERITY_ERROR = 0x800000

# The engine sends RoCEv2 with a zero UDP checksum over IPv6 as well as IPv4,
# which tshark reports as an expert error for IPv6. Only that message is
# forgiven, and only on a RoCEv2 frame over IPv6 whose checksum really is zero.
ZERO_CHECKSUM = "Illegal checksum value (0)"


def fail(message):
    print("pcap_check: FAILED: %s" % message)
    sys.exit(1)


def read_pcap(path):
    """Return (time_ns, bytes) for every record of a libpcap file."""
    with open(path, "rb") as f:
        data = f.read()
    if len(data) < 24:
        fail("%s is shorter than a pcap header" % path)
    magic = struct.unpack("<I", data[:4])[0]
    if magic == 0xA1B23C4D:
        scale = 1
    elif magic == 0xA1B2C3D4:
        scale = 1000
    else:
        fail("%s has magic %08x" % (path, magic))
    frames = []
    offset = 24
    while offset < len(data):
        if offset + 16 > len(data):
            fail("truncated record header at byte %d" % offset)
        sec, frac, caplen, _ = struct.unpack("<IIII", data[offset:offset + 16])
        offset += 16
        if offset + caplen > len(data):
            fail("truncated record at byte %d" % offset)
        frames.append((sec * 1000000000 + frac * scale, data[offset:offset + caplen]))
        offset += caplen
    return frames


def roce_icrc(frame):
    """Return (computed, carried) ICRC of a RoCEv2 frame, or None for other frames."""
    l3 = 14
    ethertype = struct.unpack("!H", frame[12:14])[0]
    if ethertype == 0x8100:
        ethertype = struct.unpack("!H", frame[16:18])[0]
        l3 = 18
    if ethertype == 0x0800:
        if frame[l3 + 9] != 17:
            return None
        udp = l3 + 20
        end = l3 + struct.unpack("!H", frame[l3 + 2:l3 + 4])[0]
        masks = [l3 + 1, l3 + 8, l3 + 10, l3 + 11]
    elif ethertype == 0x86DD:
        if frame[l3 + 6] != 17:
            return None
        udp = l3 + 40
        end = udp + struct.unpack("!H", frame[l3 + 4:l3 + 6])[0]
        masks = [l3 + 1, l3 + 2, l3 + 3, l3 + 7]
    else:
        return None
    if struct.unpack("!H", frame[udp + 2:udp + 4])[0] != 4791:
        return None

    # Masked copy: traffic class, flow label, TTL and checksums become ones
    body = bytearray(frame[l3:end - 4])
    for m in masks + [udp + 6, udp + 7, udp + 8 + 4]:
        body[m - l3] = 0xFF
    if ethertype == 0x86DD:
        body[0] |= 0x0F
    computed = zlib.crc32(b"\xff" * 8 + bytes(body)) & 0xFFFFFFFF
    carried = struct.unpack("<I", frame[end - 4:end])[0]
    return computed, carried


def heuristic_options(tshark):
    """Turn off payload heuristics, which misread RDMA payloads as upper protocols."""
    out = subprocess.run([tshark, "-G", "heuristic-decodes"], capture_output=True, text=True)
    options = []
    for line in out.stdout.splitlines():
        cols = line.split("\t")
        if len(cols) >= 5 and cols[0] == "infiniband.payload":
            options += ["--disable-heuristic", cols[4]]
    return options


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("pcap")
    parser.add_argument("--csv", help="write decoded fields to this file")
    parser.add_argument("--log", help="frame log from the testbench (default PCAP.txt)")
    parser.add_argument("--expect-frames", type=int, help="fail unless exactly this many frames")
    parser.add_argument("--check-icrc", action="store_true",
                        help="fail on an ICRC mismatch, except frames the log marks corrupt")
    parser.add_argument("--sport", action="append", default=[], metavar="QPN:PORT",
                        help="fail unless every RoCEv2 frame to this destination QP has this UDP source port")
    args = parser.parse_args()
    sports = {}
    for item in args.sport:
        qpn, port = item.split(":")
        sports[int(qpn, 0)] = int(port, 0)
    sport_frames = dict((qpn, 0) for qpn in sports)

    tshark = shutil.which("tshark")
    if tshark is None:
        fail("tshark not found")
    if not os.path.exists(args.pcap):
        fail("%s not found" % args.pcap)

    # Frames and testbench log
    frames = read_pcap(args.pcap)
    print("pcap_check: %s holds %d frames" % (args.pcap, len(frames)))
    log_path = args.log or args.pcap + ".txt"
    log = []
    if os.path.exists(log_path):
        for line in open(log_path):
            if line.startswith("#") or not line.strip():
                continue
            cols = line.split()
            log.append((cols[2], cols[4]))
        if len(log) != len(frames):
            fail("%s has %d lines for %d frames" % (log_path, len(log), len(frames)))

    # Decode
    cmd = [tshark, "-r", args.pcap, "-T", "fields", "-E", "separator=\t", "-E", "occurrence=a",
           "-E", "aggregator=|"] + heuristic_options(tshark)
    for _, field in FIELDS:
        cmd += ["-e", field]
    out = subprocess.run(cmd, capture_output=True, text=True)
    if out.returncode != 0:
        fail("tshark exited %d: %s" % (out.returncode, out.stderr.strip()))
    rows = [line.split("\t") for line in out.stdout.splitlines()]
    if len(rows) != len(frames):
        fail("tshark decoded %d frames of %d" % (len(rows), len(frames)))

    # Judge every frame
    errors = []
    records = []
    icrc_bad = 0
    zero_v6_count = 0
    for i, cols in enumerate(rows):
        if len(cols) != len(FIELDS):
            fail("unparsed tshark line %d: %r" % (i + 1, cols))
        rec = dict(zip([name for name, _ in FIELDS], cols))
        direction, fate = log[i] if log else ("", "")
        severities = [int(s, 0) for s in rec["severity"].split("|") if s]
        messages = rec["expert"].split("|") if rec["expert"] else []
        zero_v6 = (rec["ipv6"] != "" and rec["opcode"] != "" and
                   int(rec["udp_checksum"] or "1", 0) == 0)
        if len(severities) != len(messages):
            fail("frame %d: %d expert severities for %d messages" % (i + 1, len(severities), len(messages)))
        serious = [m for s, m in zip(severities, messages) if s >= SEVERITY_ERROR and
                   not (zero_v6 and m == ZERO_CHECKSUM)]
        if zero_v6:
            zero_v6_count += 1
        if rec["malformed"]:
            errors.append("frame %d malformed: %s" % (i + 1, rec["expert"]))
        elif serious:
            errors.append("frame %d expert error: %s" % (i + 1, "|".join(serious)))
        if rec["opcode"] != "" and rec["dqpn"] != "" and int(rec["dqpn"], 0) in sports:
            qpn = int(rec["dqpn"], 0)
            sport_frames[qpn] += 1
            if int(rec["udp_sport"], 0) != sports[qpn]:
                errors.append("frame %d to QP %#x from UDP port %s, expected %d" % (
                    i + 1, qpn, rec["udp_sport"], sports[qpn]))
        icrc = roce_icrc(frames[i][1])
        icrc_ok = ""
        if icrc is not None:
            icrc_ok = "1" if icrc[0] == icrc[1] else "0"
            if rec["opcode"] == "":
                errors.append("frame %d on port 4791 not decoded as RoCEv2" % (i + 1))
        if icrc_ok == "0":
            icrc_bad += 1
            if args.check_icrc and "corrupt" not in fate:
                errors.append("frame %d ICRC %08x, computed %08x" % (i + 1, icrc[1], icrc[0]))
        records.append([rec["number"], frames[i][0], direction, fate, rec["length"], rec["opcode"],
                        rec["dqpn"], rec["psn"], rec["ackreq"], rec["se"], rec["padcnt"],
                        rec["pkey"], rec["syndrome"], rec["msn"], rec["reth_va"], rec["reth_rkey"],
                        rec["reth_dmalen"], icrc_ok])

    if args.csv:
        with open(args.csv, "w", newline="") as f:
            w = csv.writer(f)
            w.writerow(["number", "time_ns", "direction", "fate", "length", "opcode", "dqpn", "psn",
                        "ackreq", "se", "padcnt", "pkey", "syndrome", "msn", "reth_va", "reth_rkey",
                        "reth_dmalen", "icrc_ok"])
            w.writerows(records)
        print("pcap_check: wrote %s" % args.csv)

    print("pcap_check: %d RoCEv2 frames with a bad ICRC, %d over IPv6 with a zero UDP checksum" % (
        icrc_bad, zero_v6_count))
    for qpn, count in sorted(sport_frames.items()):
        print("pcap_check: %d frames to QP %#x, each from UDP port %d" % (count, qpn, sports[qpn]))
        if count == 0:
            errors.append("no frame to QP %#x to check its UDP source port" % qpn)
    if args.expect_frames is not None and args.expect_frames != len(frames):
        errors.append("%d frames, %d expected" % (len(frames), args.expect_frames))
    for e in errors[:20]:
        print("pcap_check: %s" % e)
    if errors:
        fail("%d problems" % len(errors))
    print("pcap_check: PASSED")


if __name__ == "__main__":
    main()
