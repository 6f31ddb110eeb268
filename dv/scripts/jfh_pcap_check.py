#!/usr/bin/env python3
"""Check the IPv4 header checksum of every captured request frame with tshark."""

import os
import shutil
import subprocess
import sys


def main():
    path = sys.argv[1]
    if shutil.which("tshark") is None:
        print("CAPTURE FAILED: tshark is not installed")
        return 1
    if not os.path.exists(path):
        print("CAPTURE FAILED: no capture file %s" % path)
        return 1
    command = ["tshark", "-r", path, "-o", "ip.check_checksum:TRUE", "-T", "fields",
               "-e", "frame.number", "-e", "ip.checksum.status", "-e", "udp.srcport",
               "-e", "udp.dstport"]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        print("CAPTURE FAILED: tshark exited with %d: %s" % (result.returncode,
                                                            result.stderr.strip()))
        return 1
    frames = [line.split("\t") for line in result.stdout.splitlines() if line.strip()]
    bad = [f for f in frames if len(f) < 2 or f[1] != "1"]
    # tshark reports a verified checksum as status 1 and a wrong one as 0
    for fields in bad:
        print("CAPTURE FAILED: request frame %s has checksum status %s" % (
            fields[0], fields[1] if len(fields) > 1 else "missing"))
    print("capture: %d request frames checked by tshark, %d with a bad IPv4 checksum" % (
        len(frames), len(bad)))
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
