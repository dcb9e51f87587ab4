#!/usr/bin/env python3
"""Write the pcap cases for the pcap_cases test into dv/tests/cases/.

Frames are written without FCS, as captured; the testbench appends the FCS.
Stations follow the testbench pool: 02:00:00:00:PP:KK is station KK of port PP.
cases.txt lists every file with its ingress port and frame count.
"""

import argparse
import os
import sys

from scapy.all import Dot1AD, Dot1Q, Ether, IP, IPv6, Raw, TCP, UDP, wrpcap
from scapy.packet import Packet, Padding
from scapy.fields import ShortField, XShortField


class RTag(Packet):
    name = "R-TAG"
    fields_desc = [XShortField("reserved", 0), ShortField("seq", 0), XShortField("type", 0x88B5)]


def station(port, index=0):
    return "02:00:00:00:%02x:%02x" % (port, index)


def ptp_header(msg_type, seq, domain=0, length=44):
    body = bytearray(length)
    body[0] = msg_type & 0x0F
    body[1] = 0x02
    body[2] = length >> 8
    body[3] = length & 0xFF
    body[4] = domain
    body[30] = seq >> 8
    body[31] = seq & 0xFF
    return bytes(body)


def payload(n, seed):
    return bytes((seed * 31 + i * 7) & 0xFF for i in range(n))


def cases():
    out = []
    # learning sequence: stations on ports 0, 1 and 8 announce themselves, then unicast
    learn = [Ether(dst="ff:ff:ff:ff:ff:ff", src=station(p)) / Raw(payload(46, p)) for p in (0, 1, 8)]
    out.append(("c00_p00_learn", 0, learn[:1]))
    out.append(("c01_p01_learn", 1, learn[1:2]))
    out.append(("c02_p08_learn", 8, learn[2:]))
    out.append(("c03_p00_unicast", 0, [
        Ether(dst=station(1), src=station(0)) / Raw(payload(100 + 50 * i, i)) for i in range(4)]))
    out.append(("c04_p01_unicast_to_gig", 1, [
        Ether(dst=station(8), src=station(1)) / Raw(payload(200, 9))]))
    out.append(("c05_p02_broadcast", 2, [
        Ether(dst="ff:ff:ff:ff:ff:ff", src=station(2)) / Raw(payload(80, 3))]))
    out.append(("c06_p03_multicast", 3, [
        Ether(dst="01:00:5e:00:00:07", src=station(3)) / Raw(payload(120, 4))]))
    out.append(("c07_p04_vlan", 4, [
        Ether(dst=station(0), src=station(4)) / Dot1Q(prio=5, vlan=100) / Raw(payload(60, 5)),
        Ether(dst=station(0), src=station(4)) / Dot1Q(prio=0, vlan=0) / Raw(payload(60, 6))]))
    out.append(("c08_p05_double_tag", 5, [
        Ether(dst=station(0), src=station(5)) / Dot1AD(prio=3, vlan=200) / Dot1Q(prio=1, vlan=300)
        / Raw(payload(70, 7))]))
    out.append(("c09_p06_rtag", 6, [
        Ether(dst=station(0), src=station(6), type=0xF1C1) / RTag(seq=s) / Raw(payload(90, s))
        for s in (0, 1, 65535)]))
    out.append(("c10_p07_ip", 7, [
        Ether(dst=station(0), src=station(7)) / IP(src="10.0.0.7", dst="10.0.0.1")
        / UDP(sport=4000, dport=5000) / Raw(payload(64, 1)),
        Ether(dst=station(0), src=station(7)) / IP(src="10.0.0.7", dst="10.0.0.1")
        / TCP(sport=4001, dport=80, flags="S"),
        Ether(dst=station(0), src=station(7)) / IPv6(src="fd00::7", dst="fd00::1")
        / UDP(sport=4002, dport=5001) / Raw(payload(32, 2)),
        Ether(dst=station(0), src=station(7)) / IPv6(src="fd00::7", dst="fd00::1")
        / TCP(sport=4003, dport=443, flags="PA") / Raw(payload(500, 3))]))
    out.append(("c11_p09_ptp", 9, [
        Ether(dst="01:1b:19:00:00:00", src=station(9), type=0x88F7) / Raw(ptp_header(0, 17)),
        Ether(dst="01:1b:19:00:00:00", src=station(9), type=0x88F7) / Raw(ptp_header(8, 17)),
        Ether(dst=station(0), src=station(9)) / IP(src="10.0.0.9", dst="224.0.1.129")
        / UDP(sport=319, dport=319) / Raw(ptp_header(1, 42, domain=4)),
        Ether(dst=station(0), src=station(9)) / IPv6(src="fd00::9", dst="ff0e::181")
        / UDP(sport=320, dport=320) / Raw(ptp_header(11, 43))]))
    out.append(("c12_p10_sizes", 10, [
        Ether(dst=station(0), src=station(10)) / Raw(payload(46, 1)),
        Ether(dst=station(0), src=station(10)) / Raw(payload(1500, 2)),
        Ether(dst=station(0), src=station(10)) / Dot1Q(vlan=1) / Raw(payload(1500, 3))]))
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    here = os.path.dirname(os.path.abspath(__file__))
    parser.add_argument("--out", default=os.path.join(here, "..", "tests", "cases"))
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    total = 0
    index = []
    for name, port, frames in cases():
        # pad to the 60-byte minimum as a sending host does
        frames = [f / Padding(b"\x00" * (60 - len(bytes(f)))) if len(bytes(f)) < 60 else f
                  for f in frames]
        for i, f in enumerate(frames):
            f.time = i  # fixed timestamps keep the files reproducible
            n = len(bytes(f))
            if n > 1518:
                sys.exit("case %s has a frame of %d bytes without FCS" % (name, n))
        wrpcap(os.path.join(args.out, name + ".pcap"), frames)
        index.append("%s.pcap %d %d" % (name, port, len(frames)))
        total += len(frames)
    # the testbench reads this list: file, ingress port, frame count
    with open(os.path.join(args.out, "cases.txt"), "w") as f:
        f.write("\n".join(index) + "\n")
    print("wrote %d frames in %d files to %s" % (total, len(cases()), os.path.normpath(args.out)))


if __name__ == "__main__":
    main()
