#!/usr/bin/env python3
"""Write the encapsulation and parser test cases, with frames built by scapy."""

import argparse
import ipaddress
import os
import random
import struct

from scapy.compat import raw
from scapy.contrib.roce import AETH, BTH, CNPPadding
from scapy.layers.inet import IP, TCP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import ARP, Dot1Q, Ether
from scapy.packet import Raw

REQUESTS = [0x00, 0x01, 0x02, 0x03, 0x04, 0x05, 0x06, 0x07, 0x08, 0x09, 0x0A, 0x0B, 0x0C,
            0x13, 0x14, 0x16, 0x17]
RESPONSES = [0x0D, 0x0E, 0x0F, 0x10, 0x11, 0x12]
CNP = 0x81
RETH = {0x06, 0x0A, 0x0B, 0x0C}
ATOMICETH = {0x13, 0x14}
AETH_OPS = {0x0D, 0x0F, 0x10, 0x11, 0x12}
IMMDT = {0x03, 0x05, 0x09, 0x0B}
IETH = {0x16, 0x17}
NO_PAYLOAD = {0x0C, 0x11, 0x12, 0x13, 0x14, CNP}
SRC_REQ, SRC_RSP, SRC_CNP, SRC_FW = 0, 1, 2, 3
MIN_FRAME = 60
BUF_BYTES = 65536


def field_list(rng, op, paylen):
    """Header bundle values for one packet, zero where the opcode has no field."""
    f = dict(opcode=op, psn=rng.getrandbits(24), ackreq=rng.getrandbits(1),
             se=rng.getrandbits(1), becn=0, imm=0, syn=0, msn=0, va=0, rkey=0,
             dmalen=0, swap=0, cmp=0, paylen=paylen)
    if op == CNP:
        f.update(psn=0, ackreq=0, se=0, becn=1)
    if op in RETH or op in ATOMICETH:
        f["va"] = rng.getrandbits(64)
        f["rkey"] = rng.getrandbits(32)
    if op in RETH:
        f["dmalen"] = rng.getrandbits(32)
    if op in ATOMICETH:
        f["swap"] = rng.getrandbits(64)
        f["cmp"] = rng.getrandbits(64)
    if op in AETH_OPS:
        f["syn"] = rng.getrandbits(8)
        f["msn"] = rng.getrandbits(24)
    if op == 0x12:
        f["swap"] = rng.getrandbits(64)
    if op in IMMDT:
        f["imm"] = rng.getrandbits(32)
    if op in IETH:
        f["rkey"] = rng.getrandbits(32)
    return f


def upper_layers(f, dqpn, payload, fecn=0, tver=0, pkey=0xFFFF, migreq=0):
    """BTH, extension headers, payload and pad as scapy layers."""
    op = f["opcode"]
    pad = (4 - len(payload) % 4) % 4
    if op == CNP:
        return BTH(opcode=op, becn=1, dqpn=dqpn, psn=f["psn"]) / CNPPadding()
    bth = BTH(opcode=op, solicited=f["se"], migreq=migreq, padcount=pad, version=tver,
              pkey=pkey, fecn=fecn, becn=f["becn"], dqpn=dqpn, ackreq=f["ackreq"],
              psn=f["psn"])
    ext = b""
    if op in RETH:
        ext += struct.pack("!QII", f["va"], f["rkey"], f["dmalen"])
    if op in ATOMICETH:
        ext += struct.pack("!QIQQ", f["va"], f["rkey"], f["swap"], f["cmp"])
    if op == 0x12:
        ext += struct.pack("!Q", f["swap"])
    if op in IMMDT:
        ext += struct.pack("!I", f["imm"])
    if op in IETH:
        ext += struct.pack("!I", f["rkey"])
    tail = ext + payload + bytes(pad)
    if op in AETH_OPS:
        upper = bth / AETH(syndrome=f["syn"], msn=f["msn"])
        return upper / Raw(tail) if tail else upper
    return bth / Raw(tail) if tail else bth


def l2(ctx):
    eth = Ether(dst=ctx["dmac"].hex(":"), src=ctx["smac"].hex(":"))
    if ctx["vlan"]:
        tci = ctx["tci"]
        eth = eth / Dot1Q(prio=tci >> 13, id=(tci >> 12) & 1, vlan=tci & 0xFFF)
    return eth


def l3(ctx, tos=None, ttl=None, ipid=0, flags="DF"):
    tclass = ((ctx["tclass"] >> 2) << 2) | 0x2 if tos is None else tos
    if ctx["ipv6"]:
        return IPv6(tc=tclass, fl=ctx["flow"], hlim=ctx["hop"],
                    src=str(ipaddress.IPv6Address(ctx["sip"])),
                    dst=str(ipaddress.IPv6Address(ctx["dip"])))
    return IP(tos=tclass, id=ipid, flags=flags, ttl=ctx["hop"] if ttl is None else ttl,
              src=str(ipaddress.IPv4Address(ctx["sip"][12:])),
              dst=str(ipaddress.IPv4Address(ctx["dip"][12:])))


def pad_frame(data):
    return data + bytes(max(0, MIN_FRAME - len(data)))


def random_ctx(rng, vlan, ipv6):
    ctx = dict(vlan=vlan, ipv6=ipv6, dmac=bytes([0x02] + [rng.getrandbits(8) for _ in range(5)]),
               smac=bytes([0x02] + [rng.getrandbits(8) for _ in range(5)]),
               tci=rng.getrandbits(16), tclass=rng.getrandbits(8), hop=rng.randrange(1, 256),
               flow=rng.getrandbits(20), sport=rng.randrange(49152, 65536),
               rqpn=rng.randrange(2, 1 << 24))
    if ipv6:
        ctx["sip"] = bytes([0xFD] + [rng.getrandbits(8) for _ in range(15)])
        ctx["dip"] = bytes([0xFD] + [rng.getrandbits(8) for _ in range(15)])
    else:
        ctx["sip"] = bytes(10) + b"\xff\xff" + bytes([10, 0, rng.getrandbits(8), 1])
        ctx["dip"] = bytes(10) + b"\xff\xff" + bytes([10, 0, rng.getrandbits(8), 2])
    return ctx


def hexs(b):
    return b.hex() if b else "-"


def encap_cases(rng):
    """Descriptor, context and the frame scapy builds from them."""
    lines = []
    offsets = {SRC_REQ: 0, SRC_RSP: 0, SRC_CNP: 0}
    slot = 0
    for op in REQUESTS + RESPONSES + [CNP]:
        src = SRC_REQ if op in REQUESTS else SRC_RSP if op in RESPONSES else SRC_CNP
        for ipv6 in (0, 1):
            for vlan in (0, 1):
                if op in NO_PAYLOAD:
                    sizes = [0]
                else:
                    sizes = [0, rng.randrange(1, 4), rng.randrange(4, 300), rng.randrange(300, 4097)]
                for paylen in sizes:
                    ctx = random_ctx(rng, vlan, ipv6)
                    f = field_list(rng, op, paylen)
                    payload = bytes(rng.getrandbits(8) for _ in range(paylen))
                    payoff = (offsets[src] + rng.randrange(0, 200)) % BUF_BYTES
                    offsets[src] = (payoff + paylen) % BUF_BYTES
                    frame = pad_frame(raw(l2(ctx) / l3(ctx) / UDP(sport=ctx["sport"], dport=4791,
                                                                    chksum=0) /
                                          upper_layers(f, ctx["rqpn"], payload)))
                    slot = (slot + 37) % 1024
                    name = "op%02x_%s%s_%d" % (op, "ip6" if ipv6 else "ip4", "_vlan" if vlan else "",
                                               paylen)
                    lines.append(" ".join([
                        name, "%d" % src, "%d" % slot, "%d" % vlan, "%d" % ipv6,
                        ctx["dmac"].hex(), ctx["smac"].hex(), "%04x" % ctx["tci"],
                        "%02x" % ctx["tclass"], "%02x" % ctx["hop"], "%05x" % ctx["flow"],
                        "%04x" % ctx["sport"], ctx["sip"].hex(), ctx["dip"].hex(),
                        "%06x" % ctx["rqpn"], "%02x" % op, "%06x" % f["psn"], "%d" % f["ackreq"],
                        "%d" % f["se"], "%d" % f["becn"], "%08x" % f["imm"], "%02x" % f["syn"],
                        "%06x" % f["msn"], "%016x" % f["va"], "%08x" % f["rkey"],
                        "%08x" % f["dmalen"], "%016x" % f["swap"], "%016x" % f["cmp"],
                        "%05x" % payoff, "%d" % paylen, hexs(payload), frame.hex()]))
    # Firmware frames are sent as they are, padded to the minimum
    for k, length in enumerate([42, 60, 61, 1500, 2048, 777]):
        body = raw(Ether(dst="ff:ff:ff:ff:ff:ff", src="02:00:00:00:00:01") / ARP()) \
            if length == 42 else bytes(rng.getrandbits(8) for _ in range(length))
        host = 0x10000 * (k + 1) + rng.choice([64 * k, 4096 - 100 - k * 3, rng.randrange(0, 4096)])
        lines.append("fw%d %d 0 0 0 %s %d %s %s" % (k, SRC_FW, "%x" % host, len(body), body.hex(),
                                                 pad_frame(body).hex()))
    return lines


def burst_cases(rng):
    """Back-to-back single-beat ACKs and 4 KB Writes for the rate measurements."""
    lines = []
    ctx = random_ctx(rng, 0, 0)
    for name, op, count, paylen, src in (("burst_ack", 0x11, 256, 0, SRC_RSP),
                                         ("burst_write", 0x0A, 24, 4096, SRC_REQ)):
        offset = 0
        for k in range(count):
            f = field_list(rng, op, paylen)
            payload = bytes(rng.getrandbits(8) for _ in range(paylen))
            frame = pad_frame(raw(l2(ctx) / l3(ctx) / UDP(sport=ctx["sport"], dport=4791, chksum=0) /
                                  upper_layers(f, ctx["rqpn"], payload)))
            payoff = offset
            offset = (offset + 4096) % BUF_BYTES
            lines.append(" ".join([
                "%s%d" % (name, k), "%d" % src, "1000", "0", "0", ctx["dmac"].hex(),
                ctx["smac"].hex(), "%04x" % ctx["tci"], "%02x" % ctx["tclass"], "%02x" % ctx["hop"],
                "%05x" % ctx["flow"], "%04x" % ctx["sport"], ctx["sip"].hex(), ctx["dip"].hex(),
                "%06x" % ctx["rqpn"], "%02x" % op, "%06x" % f["psn"], "%d" % f["ackreq"],
                "%d" % f["se"], "%d" % f["becn"], "%08x" % f["imm"], "%02x" % f["syn"],
                "%06x" % f["msn"], "%016x" % f["va"], "%08x" % f["rkey"], "%08x" % f["dmalen"],
                "%016x" % f["swap"], "%016x" % f["cmp"], "%05x" % payoff, "%d" % paylen,
                hexs(payload), frame.hex()]))
    return lines


def parse_case(name, frame, kind, f=None, dqpn=0, hl=0, ce=0, ipv6=0):
    """Expected verdict and descriptor fields for one received frame."""
    if f is None:
        f = dict(opcode=0, psn=0, ackreq=0, se=0, becn=0, imm=0, syn=0, msn=0, va=0, rkey=0,
                 dmalen=0, swap=0, cmp=0, paylen=0)
    pad = (4 - f["paylen"] % 4) % 4 if f["opcode"] != CNP else 0
    return " ".join([name, kind, "%02x" % f["opcode"], "%06x" % f["psn"], "%d" % f["ackreq"],
                     "%d" % f["se"], "%d" % pad, "%d" % f["becn"], "%06x" % dqpn,
                     "%08x" % f["imm"], "%02x" % f["syn"], "%06x" % f["msn"], "%016x" % f["va"],
                     "%08x" % f["rkey"], "%08x" % f["dmalen"], "%016x" % f["swap"],
                     "%016x" % f["cmp"], "%d" % f["paylen"], "%d" % hl, "%d" % ce,
                     "%d" % ipv6, frame.hex()])


def ext_len(op):
    n = 0
    n += 16 if op in RETH else 0
    n += 28 if op in ATOMICETH else 0
    n += 4 if op in AETH_OPS else 0
    n += 8 if op == 0x12 else 0
    n += 4 if op in IMMDT or op in IETH else 0
    n += 16 if op == CNP else 0
    return n


def parse_cases(rng):
    lines = []
    for op in REQUESTS + RESPONSES + [CNP]:
        for ipv6 in (0, 1):
            for vlan in (0, 1):
                sizes = [0] if op in NO_PAYLOAD else [0, rng.randrange(1, 4), rng.randrange(4, 2000)]
                for paylen in sizes:
                    ctx = random_ctx(rng, vlan, ipv6)
                    f = field_list(rng, op, paylen)
                    if op == CNP:
                        f["paylen"] = 0
                    ce = rng.getrandbits(1)
                    tos = (rng.getrandbits(6) << 2) | (3 if ce else rng.choice([0, 1, 2]))
                    payload = bytes(rng.getrandbits(8) for _ in range(paylen))
                    frame = pad_frame(raw(l2(ctx) / l3(ctx, tos=tos, ipid=rng.getrandbits(16)) /
                                          UDP(sport=ctx["sport"], dport=4791, chksum=0) /
                                          upper_layers(f, ctx["rqpn"], payload)))
                    hl = (18 if vlan else 14) + (40 if ipv6 else 20) + 8 + 12 + ext_len(op)
                    name = "op%02x_%s%s_%d" % (op, "ip6" if ipv6 else "ip4", "_vlan" if vlan else "",
                                               paylen)
                    lines.append(parse_case(name, frame, "roce", f, ctx["rqpn"], hl, ce, ipv6))

    # Frames for firmware
    ctx = random_ctx(rng, 0, 0)
    arp = pad_frame(raw(Ether(dst="ff:ff:ff:ff:ff:ff", src="02:00:00:00:00:01") / ARP()))
    lines.append(parse_case("fw_arp", arp, "fw"))
    tcp = raw(l2(ctx) / l3(ctx) / TCP(sport=1000, dport=80) / Raw(bytes(range(40))))
    lines.append(parse_case("fw_tcp", tcp, "fw"))
    udp = raw(l2(ctx) / l3(ctx) / UDP(sport=1000, dport=4790) / Raw(bytes(range(100))))
    lines.append(parse_case("fw_udp_port", udp, "fw"))
    for qpn in (0, 1):
        f = field_list(rng, 0x04, 64)
        payload = bytes(rng.getrandbits(8) for _ in range(64))
        fr = raw(l2(ctx) / l3(ctx) / UDP(sport=ctx["sport"], dport=4791, chksum=0) /
                 upper_layers(f, qpn, payload))
        lines.append(parse_case("fw_qp%d" % qpn, fr, "fw"))
    ud = raw(l2(ctx) / l3(ctx) / UDP(sport=ctx["sport"], dport=4791, chksum=0) /
             BTH(opcode=0x64, dqpn=1, psn=5) / Raw(struct.pack("!II", 0x80010000, 1) + bytes(256)))
    lines.append(parse_case("fw_ud_qp1", ud, "fw"))
    uc = raw(l2(ctx) / l3(ctx) / UDP(sport=ctx["sport"], dport=4791, chksum=0) /
             BTH(opcode=0x24, dqpn=77, psn=5) / Raw(bytes(32)))
    lines.append(parse_case("fw_uc_send", uc, "fw"))
    opts = raw(l2(ctx) / IP(src="10.0.0.1", dst="10.0.0.2", options=b"\x01\x01\x01\x01") /
               UDP(sport=5, dport=4791) / Raw(bytes(40)))
    lines.append(parse_case("fw_ip_options", opts, "fw"))
    big = raw(l2(ctx) / l3(ctx) / UDP(sport=1, dport=53) / Raw(bytes(1960)))
    lines.append(parse_case("drop_fw_too_big", big, "noroom"))

    # Frames that must be dropped
    for k in range(4):
        ctx = random_ctx(rng, k & 1, k >> 1)
        f = field_list(rng, 0x0A, 100)
        payload = bytes(rng.getrandbits(8) for _ in range(100))
        good = bytearray(raw(l2(ctx) / l3(ctx) / UDP(sport=ctx["sport"], dport=4791, chksum=0) /
                             upper_layers(f, ctx["rqpn"], payload)))
        good[-1 - rng.randrange(4)] ^= 1 << rng.randrange(8)
        lines.append(parse_case("drop_icrc%d" % k, bytes(good), "icrc"))
    ctx = random_ctx(rng, 0, 0)
    f = field_list(rng, 0x04, 8)
    good = bytearray(raw(l2(ctx) / l3(ctx) / UDP(sport=ctx["sport"], dport=4791, chksum=0) /
                         upper_layers(f, ctx["rqpn"], bytes(8))))
    good[24] ^= 0x40
    lines.append(parse_case("drop_ip_checksum", bytes(good), "malformed"))
    ver = bytearray(good)
    ver[24] ^= 0x40
    ver[14] = 0x55
    lines.append(parse_case("drop_ip_version", bytes(ver), "malformed"))
    tver = raw(l2(ctx) / l3(ctx) / UDP(sport=ctx["sport"], dport=4791, chksum=0) /
               upper_layers(f, ctx["rqpn"], bytes(8), tver=1))
    lines.append(parse_case("drop_tver", tver, "malformed"))
    short = bytearray(raw(l2(ctx) / l3(ctx) / UDP(sport=ctx["sport"], dport=4791, chksum=0) /
                          upper_layers(f, ctx["rqpn"], bytes(80))))
    lines.append(parse_case("drop_truncated", bytes(short[:-30]), "malformed"))
    lines.append(parse_case("drop_runt", bytes(short[:59]), "runt"))
    lines.append(parse_case("drop_runt_small", bytes(short[:20]), "runt"))
    return lines


def main():
    here = os.path.dirname(os.path.abspath(__file__))
    ap = argparse.ArgumentParser(description=__doc__)
    ap.add_argument("--encap", default=os.path.join(here, "encap_cases.hex"))
    ap.add_argument("--parse", default=os.path.join(here, "..", "parse", "parse_cases.hex"))
    args = ap.parse_args()
    rng = random.Random(4791)

    lines = encap_cases(rng) + burst_cases(rng)
    with open(args.encap, "w") as out:
        out.write("# Generated by dv/tests/cases/encap/gen_frames.py with scapy; do not edit.\n")
        out.write("# name src slot vlan ipv6 dmac smac tci tclass hop flow sport sip dip rqpn "
                  "opcode psn ackreq se becn imm syn msn va rkey dmalen swap cmp payoff paylen "
                  "payload frame\n")
        out.write("# fw lines: name src slot vlan ipv6 host_address length body frame\n")
        out.write("\n".join(lines) + "\n")
    print("wrote %d encapsulation cases to %s" % (len(lines), args.encap))

    lines = parse_cases(rng)
    with open(args.parse, "w") as out:
        out.write("# Generated by dv/tests/cases/encap/gen_frames.py with scapy; do not edit.\n")
        out.write("# name verdict opcode psn ackreq se padcnt becn qpn imm syn msn va rkey dmalen "
                  "swap cmp paylen payload_offset ce ipv6 frame\n")
        out.write("\n".join(lines) + "\n")
    print("wrote %d parser cases to %s" % (len(lines), args.parse))


if __name__ == "__main__":
    main()
