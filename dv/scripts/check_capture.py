#!/usr/bin/env python3
"""Dissect every egress capture with tshark and check it against the model's expectation.

For each egress_pNN.pcap in the folder the testbench has written egress_pNN.expect, one line
per frame in capture order: "len=L vlan=VID/PCP[,VID/PCP] rtag=[SEQ] ptp=[TYPE/SEQ/DOMAIN]".
The fields printed by tshark must equal those lines, and every frame's FCS must match its
bytes (zlib.crc32). Anything that cannot be checked fails the run.
"""

import argparse
import glob
import os
import shutil
import struct
import subprocess
import sys
import zlib

FIELDS = ["frame.len", "frame.protocols", "vlan.id", "vlan.priority", "ieee8021ad.id",
          "ieee8021ad.priority", "rtag.seqno", "ptp.v2.messagetype", "ptp.v2.sequenceid",
          "ptp.v2.domainnumber"]


def read_pcap(path):
    with open(path, "rb") as f:
        data = f.read()
    if len(data) < 24:
        raise ValueError("%s: no pcap header" % path)
    magic = struct.unpack("<I", data[:4])[0]
    if magic in (0xA1B2C3D4, 0xA1B23C4D):
        endian = "<"
    elif magic in (0xD4C3B2A1, 0x4D3CB2A1):
        endian = ">"
    else:
        raise ValueError("%s: not a pcap file" % path)
    frames = []
    off = 24
    while off < len(data):
        if off + 16 > len(data):
            raise ValueError("%s: truncated record header" % path)
        incl = struct.unpack(endian + "I", data[off + 8:off + 12])[0]
        off += 16
        if off + incl > len(data):
            raise ValueError("%s: truncated record" % path)
        frames.append(data[off:off + incl])
        off += incl
    return frames


def tshark_lines(tshark, path):
    cmd = [tshark, "-n", "-r", path, "-o", "eth.fcs:TRUE", "-T", "fields",
           "-E", "separator=\t", "-E", "occurrence=a", "-E", "aggregator=,"]
    for f in FIELDS:
        cmd += ["-e", f]
    run = subprocess.run(cmd, capture_output=True, text=True)
    if run.returncode != 0:
        raise RuntimeError("tshark failed on %s: %s" % (path, run.stderr.strip()))
    return [line for line in run.stdout.splitlines() if line.strip()]


def describe(line):
    cols = line.split("\t")
    if len(cols) != len(FIELDS) or not cols[0].isdigit():
        raise ValueError("unparsed tshark line: %r" % line)
    length, protocols, vids, pcps, svids, spcps, rseq, ptype, pseq, pdom = cols

    def pairs(ids, prios):
        a = ids.split(",") if ids else []
        b = prios.split(",") if prios else []
        if len(a) != len(b):
            raise ValueError("unparsed tag fields: %r" % line)
        return ["%d/%d" % (int(x, 0), int(y, 0)) for x, y in zip(a, b)]

    # tags in frame order, from the protocol stack
    ctags = pairs(vids, pcps)
    stags = pairs(svids, spcps)
    tags = []
    for proto in protocols.split(":"):
        if proto == "vlan" and ctags:
            tags.append(ctags.pop(0))
        elif proto == "ieee8021ad" and stags:
            tags.append(stags.pop(0))
    vlan = ",".join(tags[:2])
    rtag = str(int(rseq.split(",")[0], 0)) if rseq else ""
    ptp = ""
    if ptype:
        ptp = "%d/%d/%d" % (int(ptype.split(",")[0], 0), int(pseq.split(",")[0], 0),
                            int(pdom.split(",")[0], 0))
    return "len=%d vlan=%s rtag=%s ptp=%s" % (int(length), vlan, rtag, ptp)


def fcs_ok(frame):
    if len(frame) < 5:
        return False
    return struct.pack("<I", zlib.crc32(frame[:-4]) & 0xFFFFFFFF) == frame[-4:]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", help="folder with egress_pNN.pcap and egress_pNN.expect")
    parser.add_argument("--min-frames", type=int, default=1,
                        help="fail unless at least this many frames were checked")
    args = parser.parse_args()

    tshark = shutil.which("tshark")
    if not tshark:
        print("FAIL check_capture: tshark not found")
        return 1
    captures = sorted(glob.glob(os.path.join(args.folder, "egress_p*.pcap")))
    if not captures:
        print("FAIL check_capture: no egress captures in %s" % args.folder)
        return 1

    errors = 0
    checked = 0
    for cap in captures:
        expect_path = cap[:-len(".pcap")] + ".expect"
        name = os.path.basename(cap)
        try:
            frames = read_pcap(cap)
            with open(expect_path) as f:
                expected = [line.strip() for line in f if line.strip()]
            lines = tshark_lines(tshark, cap)
            seen = [describe(line) for line in lines]
        except (OSError, ValueError, RuntimeError) as err:
            print("FAIL %s: %s" % (name, err))
            errors += 1
            continue
        if not (len(frames) == len(lines) == len(expected)):
            print("FAIL %s: %d frames, %d dissected, %d expected" %
                  (name, len(frames), len(lines), len(expected)))
            errors += 1
        for i, (frame, got, want) in enumerate(zip(frames, seen, expected)):
            print("%s %3d %s" % (name, i, got))
            if got != want:
                print("FAIL %s frame %d: tshark %s, model %s" % (name, i, got, want))
                errors += 1
            if not fcs_ok(frame):
                print("FAIL %s frame %d: FCS does not match" % (name, i))
                errors += 1
            checked += 1
    if checked < args.min_frames:
        print("FAIL check_capture: %d frames checked, at least %d needed" %
              (checked, args.min_frames))
        errors += 1
    if errors:
        print("FAIL check_capture: %d errors in %d frames" % (errors, checked))
        return 1
    print("PASS check_capture: %d frames in %d captures" % (checked, len(captures)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
