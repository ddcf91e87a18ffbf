#!/usr/bin/env python3
"""Decrypt a capture with tshark through the key log and check its retransmissions.

The engine takes sessions over after the host's handshake, so the capture holds
no handshake. This check puts a short TLS 1.3 handshake of each session in front
of the capture (client and server hello and both Finished messages, under the
handshake secrets of the key log), so that tshark knows the suite and switches
to the traffic secrets. Every application record of the engine must then
decrypt, and tshark may flag as retransmitted only the segments the test
dropped on purpose. A plain TCP session (suite TCP in the key log) gets no
handshake and only the retransmission check.
"""

import argparse
import os
import shutil
import struct
import subprocess
import sys
import tempfile

import mz_capture


def record(content_type, body):
    return struct.pack(">BHH", content_type, 0x0303, len(body)) + body


def handshake(message_type, body):
    return struct.pack(">B", message_type) + len(body).to_bytes(3, "big") + body


def client_hello(random, suite_id):
    extensions = struct.pack(">HHB H", 43, 3, 2, 0x0304)
    body = (struct.pack(">H", 0x0303) + bytes.fromhex(random) + b"\x00"
            + struct.pack(">HH", 2, suite_id) + b"\x01\x00"
            + struct.pack(">H", len(extensions)) + extensions)
    return record(22, handshake(1, body))


def server_hello(random, suite_id):
    extensions = struct.pack(">HHH", 43, 2, 0x0304)
    body = (struct.pack(">H", 0x0303) + bytes(reversed(bytes.fromhex(random))) + b"\x00"
            + struct.pack(">HB", suite_id, 0) + struct.pack(">H", len(extensions)) + extensions)
    return record(22, handshake(2, body))


def protected(secret, suite, sequence, inner_type, content):
    from cryptography.hazmat.primitives.ciphers.aead import AESGCM

    key, iv = mz_capture.traffic_keys(secret, suite)
    plain = content + bytes([inner_type])
    header = struct.pack(">BHH", 23, 0x0303, len(plain) + 16)
    nonce = bytes(a ^ b for a, b in zip(iv, sequence.to_bytes(12, "big")))
    return header + AESGCM(key).encrypt(nonce, plain, header)


def tcp_frame(src, dst, seq, ack, payload):
    """Ethernet, IPv4 and TCP with correct checksums."""
    import ipaddress

    src_ip = ipaddress.IPv4Address(src[0]).packed
    dst_ip = ipaddress.IPv4Address(dst[0]).packed
    tcp = struct.pack(">HHIIBBHHH", src[1], dst[1], seq & 0xFFFFFFFF, ack & 0xFFFFFFFF, 0x50,
                      0x18, 0xFFFF, 0, 0) + payload
    pseudo = src_ip + dst_ip + struct.pack(">BBH", 0, 6, len(tcp))
    tcp = tcp[:16] + struct.pack(">H", checksum(pseudo + tcp)) + tcp[18:]
    ip = struct.pack(">BBHHHBBH4s4s", 0x45, 0, 20 + len(tcp), 0, 0x4000, 64, 6, 0, src_ip, dst_ip)
    ip = ip[:10] + struct.pack(">H", checksum(ip)) + ip[12:]
    return b"\x02\x00\x00\x00\x00\x01\x02\x00\x00\x00\x00\x02\x08\x00" + ip + tcp


def checksum(data):
    if len(data) % 2:
        data += b"\x00"
    total = sum(struct.unpack(f">{len(data) // 2}H", data))
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return ~total & 0xFFFF


def prologue(session):
    """Handshake frames that end where the engine's stream starts."""
    suite_id = mz_capture.SUITES[session.suite][0]
    for label in ("CLIENT_HANDSHAKE_TRAFFIC_SECRET", "SERVER_HANDSHAKE_TRAFFIC_SECRET",
                  "CLIENT_TRAFFIC_SECRET_0"):
        if label not in session.secrets:
            raise mz_capture.CheckError(f"session {session.sid}: key log has no {label}")
    finished_size = mz_capture.SUITES[session.suite][3]
    hello = client_hello(session.client_random, suite_id)
    client_finished = protected(session.secrets["CLIENT_HANDSHAKE_TRAFFIC_SECRET"], session.suite,
                                0, 22, handshake(20, bytes(finished_size)))
    fillers = [protected(session.secrets["CLIENT_TRAFFIC_SECRET_0"], session.suite, number, 23, b"\x00")
               for number in range(session.first_record)]
    client_bytes = hello + client_finished + b"".join(fillers)
    server = server_hello(session.client_random, suite_id)
    server_finished = protected(session.secrets["SERVER_HANDSHAKE_TRAFFIC_SECRET"], session.suite,
                                0, 22, handshake(20, bytes(finished_size)))
    client_seq = session.snd_nxt - len(client_bytes)
    server_seq = session.rcv_nxt - len(server) - len(server_finished)
    frames = [tcp_frame(session.src, session.dst, client_seq, server_seq, hello),
              tcp_frame(session.dst, session.src, server_seq, client_seq + len(hello), server + server_finished),
              tcp_frame(session.src, session.dst, client_seq + len(hello), session.rcv_nxt,
                        client_finished + b"".join(fillers))]
    return frames


def partly_acknowledged(seq, length, ack):
    return ack is not None and 0 < (ack - seq) % (1 << 32) < length


def write_pcap(path, frames):
    with open(path, "wb") as handle:
        handle.write(struct.pack("<IHHiIII", 0xA1B23C4D, 2, 4, 0, 0, 65535, 1))
        for stamp, data in frames:
            seconds = int(stamp)
            nanoseconds = int(round((stamp - seconds) * 1e9))
            handle.write(struct.pack("<IIII", seconds, nanoseconds, len(data), len(data)))
            handle.write(data)


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("pcap")
    parser.add_argument("keylog")
    parser.add_argument("--keep", help="keep the merged capture at this path")
    parser.add_argument("--late-acks", action="store_true",
                        help="the peer also held its ACKs, so resends beyond the induced losses are expected")
    args = parser.parse_args()

    tshark = shutil.which("tshark")
    if tshark is None:
        print("check_tshark: tshark is not installed, so the check cannot run")
        return 2
    try:
        sessions, induced = mz_capture.read_keylog(args.keylog)
        frames = mz_capture.read_pcap(args.pcap)
        if not sessions:
            raise mz_capture.CheckError("the key log names no TLS session")
        start = frames[0][0] if frames else 0.0
        merged = []
        for sid in sorted(sessions):
            if sessions[sid].suite == mz_capture.PLAIN:
                continue
            for index, data in enumerate(prologue(sessions[sid])):
                merged.append((max(start - 0.001 + 0.0000001 * (sid * 4 + index), 0.0), data))
        merged.sort(key=lambda item: item[0])
        merged.extend(frames)
    except (OSError, mz_capture.CheckError) as error:
        print(f"check_tshark: {error}")
        return 2

    work = tempfile.mkdtemp(prefix="mz_tshark_")
    path = args.keep or os.path.join(work, "merged.pcap")
    write_pcap(path, merged)
    ports = sorted({session.dst[1] for session in sessions.values() if session.suite != mz_capture.PLAIN})
    command = [tshark, "-n", "-r", path, "-o", f"tls.keylog_file:{os.path.abspath(args.keylog)}",
               "-o", "tcp.analyze_sequence_numbers:TRUE", "-o", "tcp.relative_sequence_numbers:FALSE"]
    for port in ports:
        command += ["-d", f"tcp.port=={port},tls"]
    command += ["-T", "fields", "-E", "separator=|", "-e", "frame.number", "-e", "ip.src",
                "-e", "tcp.srcport", "-e", "ip.dst", "-e", "tcp.dstport", "-e", "tcp.seq",
                "-e", "tcp.len", "-e", "tcp.analysis.retransmission",
                "-e", "tcp.analysis.fast_retransmission", "-e", "tls.record.content_type",
                "-e", "tls.record.opaque_type", "-e", "tcp.ack", "-e", "tcp.analysis.out_of_order",
                "-e", "_ws.expert.message"]
    print(f"check_tshark: reading {len(merged)} frames ({len(merged) - len(frames)} added for the handshakes)", flush=True)
    result = subprocess.run(command, capture_output=True, text=True, check=False)
    if result.returncode != 0:
        print(f"check_tshark: tshark exited {result.returncode}: {result.stderr.strip()[:500]}")
        return 2

    prologue_frames = len(merged) - len(frames)
    failures = []
    flagged = {}
    decrypted = {}
    opaque = {}
    data_frames = {}
    by_tuple = {(session.src, session.dst): session for session in sessions.values()}
    by_reply = {(session.dst, session.src): session for session in sessions.values()}
    peer_ack = {}
    for line in result.stdout.splitlines():
        fields = line.split("|")
        if len(fields) < 14:
            failures.append(f"unparsed tshark line: {line}")
            continue
        (number, src_ip, src_port, dst_ip, dst_port, seq, length, retrans, fast, inner, outer, ack,
         out_of_order) = fields[:13]
        if not src_port:
            continue
        tuple_key = ((src_ip, int(src_port)), (dst_ip, int(dst_port)))
        if tuple_key in by_reply and ack:
            peer_ack[by_reply[tuple_key].sid] = int(ack)
        session = by_tuple.get(tuple_key)
        if session is None or int(number) <= prologue_frames:
            continue

        # A whole resend of a partly acknowledged segment within tshark's 3 ms out-of-order
        # threshold is flagged as out of order, because tshark trims its copy of the segment to the
        # unacknowledged bytes. Count that flag as a retransmission, and any other out-of-order
        # flag as a failure, because the engine sends new data only in order.
        if out_of_order and not retrans and not fast:
            if partly_acknowledged(int(seq), int(length or 0), peer_ack.get(session.sid)):
                retrans = out_of_order
            else:
                failures.append(f"session {session.sid}: segment at seq {seq} sent out of order")
        if retrans or fast:
            flagged.setdefault(session.sid, []).append(int(seq))
        if length and int(length) > 0:
            data_frames[session.sid] = data_frames.get(session.sid, 0) + 1
        # A resent copy carries records tshark has already decrypted once, and it does not
        # decrypt them again. The testbench compares every resend with its first copy.
        if outer and not (retrans or fast):
            records = outer.split(",")
            opaque[session.sid] = opaque.get(session.sid, 0) + len(records)
            inner_types = [value for value in inner.split(",") if value]
            decrypted[session.sid] = decrypted.get(session.sid, 0) + sum(1 for value in inner_types if value == "23")

    for sid, session in sorted(sessions.items()):
        if session.suite == mz_capture.PLAIN:
            print(f"check_tshark: session {sid} (plain TCP): {data_frames.get(sid, 0)} data segments, "
                  f"{len(flagged.get(sid, []))} retransmissions flagged, {len(session.induced)} induced", flush=True)
            if data_frames.get(sid, 0) == 0:
                failures.append(f"session {sid}: no data segment in the capture")
        else:
            seen = opaque.get(sid, 0)
            clear = decrypted.get(sid, 0)
            print(f"check_tshark: session {sid}: {seen} application records, {clear} decrypted, "
                  f"{len(flagged.get(sid, []))} retransmissions flagged, {len(session.induced)} induced", flush=True)
            if clear != seen:
                failures.append(f"session {sid}: {seen - clear} records did not decrypt")
        for seq in flagged.get(sid, []):
            if seq not in session.induced and not args.late_acks:
                failures.append(f"session {sid}: retransmission of seq {seq} was not induced by the test")
        for seq in session.induced:
            if seq not in flagged.get(sid, []):
                failures.append(f"session {sid}: induced loss at seq {seq} was never resent")
    total = sum(opaque.values())
    for line in failures:
        print(f"check_tshark: {line}")
    tls_sessions = [session for session in sessions.values() if session.suite != mz_capture.PLAIN]
    if tls_sessions and total == 0:
        print("check_tshark: FAIL, no application record in the capture")
        return 1
    if failures:
        print("check_tshark: FAIL")
        return 1
    print(f"check_tshark: PASS, {total} records decrypted, {sum(data_frames.values())} segments of plain sessions read")
    return 0


if __name__ == "__main__":
    sys.exit(main())
