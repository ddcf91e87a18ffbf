#!/usr/bin/env python3
"""Check every IPv4 and TCP checksum of a capture."""

import argparse
import sys


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("pcap", help="capture written by the testbench")
    parser.add_argument("--min-frames", type=int, default=1,
                        help="fail when the capture holds fewer frames (default 1)")
    args = parser.parse_args()

    try:
        from scapy.all import IP, TCP, Ether, rdpcap  # noqa: F401
        from scapy.layers.l2 import Dot1Q  # noqa: F401
    except ImportError as error:
        print(f"check_pcap: scapy is not installed ({error}), so the check cannot run")
        return 2

    try:
        packets = rdpcap(args.pcap)
    except (OSError, ValueError) as error:
        print(f"check_pcap: cannot read {args.pcap}: {error}")
        return 2

    frames = ip_checked = tcp_checked = 0
    failures = []
    for number, packet in enumerate(packets, start=1):
        frames += 1
        if IP not in packet:
            continue
        ip_layer = packet[IP]
        if ip_layer.ihl * 4 < 20 or len(bytes(ip_layer)) < ip_layer.len:
            failures.append(f"frame {number}: IPv4 header or length broken")
            continue

        # Recompute the header checksum from a copy with the field cleared
        seen = ip_layer.chksum
        clone = ip_layer.copy()
        del clone.chksum
        wanted = IP(bytes(clone)).chksum
        ip_checked += 1
        if seen != wanted:
            failures.append(f"frame {number}: IPv4 checksum 0x{seen:04x}, expected 0x{wanted:04x}")

        if TCP not in packet:
            continue
        tcp_layer = packet[TCP]
        seen = tcp_layer.chksum
        clone = ip_layer.copy()
        del clone[TCP].chksum
        wanted = IP(bytes(clone))[TCP].chksum
        tcp_checked += 1
        if seen != wanted:
            failures.append(
                f"frame {number}: TCP checksum 0x{seen:04x}, expected 0x{wanted:04x} "
                f"({ip_layer.src}:{tcp_layer.sport} > {ip_layer.dst}:{tcp_layer.dport} seq {tcp_layer.seq})")
        if number % 1000 == 0:
            print(f"check_pcap: {number} frames read", flush=True)

    for line in failures[:50]:
        print(f"check_pcap: {line}")
    print(f"check_pcap: {frames} frames, {ip_checked} IPv4 and {tcp_checked} TCP checksums checked, "
          f"{len(failures)} wrong")
    if frames < args.min_frames:
        print(f"check_pcap: FAIL, fewer than {args.min_frames} frames in {args.pcap}")
        return 1
    if failures:
        print("check_pcap: FAIL")
        return 1
    print("check_pcap: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
