#!/usr/bin/env python3
"""Decrypt and authenticate every TLS record the engine sent in a capture."""

import argparse
import sys

import mz_capture


def check_session(session, segments, allow_partial):
    """Return the records checked and a list of failures."""
    from cryptography.exceptions import InvalidTag
    from cryptography.hazmat.primitives.ciphers.aead import AESGCM

    secret = session.secrets.get("CLIENT_TRAFFIC_SECRET_0")
    if secret is None:
        return 0, [f"session {session.sid}: no CLIENT_TRAFFIC_SECRET_0"]
    key, iv = mz_capture.traffic_keys(secret, session.suite)
    cipher = AESGCM(key)
    mine = [segment for segment in segments if segment.src == session.src and segment.dst == session.dst]
    stream, missing, conflicts = mz_capture.reassemble(mine, session.snd_nxt)
    failures = [f"session {session.sid}: {text}" for text in conflicts]
    if missing:
        failures.append(f"session {session.sid}: {missing} bytes after a hole in the stream")

    records = 0
    position = 0
    number = session.first_record
    while position + 5 <= len(stream):
        header = stream[position:position + 5]
        length = int.from_bytes(header[3:5], "big")
        if header[0] != 23 or header[1:3] != b"\x03\x03" or length < 17 or length > 16384 + 256:
            failures.append(f"session {session.sid}: bad record header {header.hex()} at byte {position}")
            return records, failures
        if position + 5 + length > len(stream):
            break
        body = stream[position + 5:position + 5 + length]
        nonce = bytes(a ^ b for a, b in zip(iv, number.to_bytes(12, "big")))
        try:
            plain = cipher.decrypt(nonce, body, header)
        except InvalidTag:
            failures.append(f"session {session.sid}: record {number} at byte {position} fails authentication")
            return records, failures
        inner = plain.rstrip(b"\x00")
        if not inner or inner[-1] != 23:
            failures.append(f"session {session.sid}: record {number} inner type is not application data")
        records += 1
        position += 5 + length
        number += 1
    if position != len(stream) and not allow_partial:
        failures.append(f"session {session.sid}: {len(stream) - position} bytes of an unfinished record at the end")
    print(f"check_tls: session {session.sid} ({session.suite}): {records} records from "
          f"{session.first_record}, {len(stream)} bytes", flush=True)
    return records, failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("pcap")
    parser.add_argument("keylog")
    parser.add_argument("--min-records", type=int, default=1,
                        help="fail when fewer records are checked in all (default 1)")
    parser.add_argument("--allow-partial", action="store_true",
                        help="accept an unfinished record at the end of a stream (handback on RST)")
    args = parser.parse_args()

    try:
        import cryptography  # noqa: F401
    except ImportError as error:
        print(f"check_tls: cryptography is not installed ({error}), so the check cannot run")
        return 2
    try:
        sessions, _ = mz_capture.read_keylog(args.keylog)
        sessions = {sid: session for sid, session in sessions.items() if session.suite != mz_capture.PLAIN}
        frames = mz_capture.read_pcap(args.pcap)
    except (OSError, mz_capture.CheckError) as error:
        print(f"check_tls: {error}")
        return 2
    if not sessions:
        print("check_tls: FAIL, the key log names no TLS session")
        return 1

    segments = []
    for number, (_, frame) in enumerate(frames, start=1):
        segment = mz_capture.parse_tcp(number, frame)
        if segment is not None:
            segments.append(segment)

    total = 0
    failures = []
    for sid in sorted(sessions):
        records, problems = check_session(sessions[sid], segments, args.allow_partial)
        total += records
        failures.extend(problems)
    for line in failures:
        print(f"check_tls: {line}")
    print(f"check_tls: {len(sessions)} sessions, {total} records authenticated, {len(failures)} failures")
    if total < args.min_records:
        print(f"check_tls: FAIL, fewer than {args.min_records} records")
        return 1
    if failures:
        print("check_tls: FAIL")
        return 1
    print("check_tls: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
