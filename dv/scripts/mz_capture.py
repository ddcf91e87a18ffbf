"""Capture, key log and TCP stream helpers shared by the checkers."""

import ipaddress
import re
import struct
from dataclasses import dataclass, field

SUITES = {
    "TLS_AES_128_GCM_SHA256": (0x1301, 16, "sha256", 32),
    "TLS_AES_256_GCM_SHA384": (0x1302, 32, "sha384", 48),
}

# Suite name of a plain TCP session, which has no records and no secrets
PLAIN = "TCP"

SESSION_RE = re.compile(
    r"^#\s*SESSION\s+sid=(\d+)\s+random=([0-9a-fA-F]{64})\s+suite=(\S+)\s+"
    r"src=([\d.]+):(\d+)\s+dst=([\d.]+):(\d+)\s+rec=(\d+)\s+snd_nxt=(\d+)\s+rcv_nxt=(\d+)\s*$")
INDUCED_RE = re.compile(r"^#\s*INDUCED\s+sid=(\d+)\s+seq=(\d+)\s*$")
SECRET_RE = re.compile(r"^([A-Z_0-9]+)\s+([0-9a-fA-F]{64})\s+([0-9a-fA-F]+)\s*$")


@dataclass
class TlsSession:
    sid: int
    client_random: str
    suite: str
    src: tuple
    dst: tuple
    first_record: int
    snd_nxt: int
    rcv_nxt: int
    secrets: dict = field(default_factory=dict)
    induced: list = field(default_factory=list)


class CheckError(Exception):
    """A checker cannot run on its inputs."""


def read_keylog(path):
    """Sessions, secrets and induced retransmissions from the testbench key log."""
    sessions = {}
    by_random = {}
    induced = []
    with open(path) as handle:
        for number, raw in enumerate(handle, start=1):
            line = raw.strip()
            if not line:
                continue
            match = SESSION_RE.match(line)
            if match:
                sid, random, suite, sip, sport, dip, dport, rec, snd, rcv = match.groups()
                if suite not in SUITES and suite != PLAIN:
                    raise CheckError(f"{path}:{number}: unknown suite {suite}")
                session = TlsSession(int(sid), random.lower(), suite, (sip, int(sport)),
                                     (dip, int(dport)), int(rec), int(snd), int(rcv))
                sessions[session.sid] = session
                by_random.setdefault(session.client_random, []).append(session)
                continue
            match = INDUCED_RE.match(line)
            if match:
                induced.append((int(match.group(1)), int(match.group(2))))
                continue
            if line.startswith("#"):
                continue
            match = SECRET_RE.match(line)
            if not match:
                raise CheckError(f"{path}:{number}: unparsed key log line: {line}")
            label, random, secret = match.groups()
            # Installs that reuse a generated session share its client random
            owners = by_random.get(random.lower())
            if not owners:
                raise CheckError(f"{path}:{number}: secret for unknown client random")
            for session in owners:
                session.secrets[label] = bytes.fromhex(secret)
    for sid, seq in induced:
        if sid in sessions:
            sessions[sid].induced.append(seq)
    return sessions, induced


def hkdf_expand_label(secret, label, length, hash_name):
    """HKDF-Expand-Label of TLS 1.3 with an empty context."""
    from cryptography.hazmat.primitives import hashes
    from cryptography.hazmat.primitives.kdf.hkdf import HKDFExpand

    full = b"tls13 " + label.encode()
    info = struct.pack(">HB", length, len(full)) + full + b"\x00"
    algorithm = hashes.SHA256() if hash_name == "sha256" else hashes.SHA384()
    return HKDFExpand(algorithm=algorithm, length=length, info=info).derive(secret)


def traffic_keys(secret, suite):
    _, key_len, hash_name, _ = SUITES[suite]
    return (hkdf_expand_label(secret, "key", key_len, hash_name),
            hkdf_expand_label(secret, "iv", 12, hash_name))


def read_pcap(path):
    """Frames of a classic pcap file as (seconds, bytes)."""
    with open(path, "rb") as handle:
        data = handle.read()
    if len(data) < 24:
        raise CheckError(f"{path}: no pcap header")
    magic = struct.unpack("<I", data[:4])[0]
    if magic in (0xA1B2C3D4, 0xA1B23C4D):
        endian = "<"
    elif magic in (0xD4C3B2A1, 0x4D3CB2A1):
        endian = ">"
    else:
        raise CheckError(f"{path}: not a pcap file")
    nanoseconds = magic in (0xA1B23C4D, 0x4D3CB2A1)
    link = struct.unpack(endian + "I", data[20:24])[0]
    if link != 1:
        raise CheckError(f"{path}: link type {link} is not Ethernet")
    frames = []
    position = 24
    while position + 16 <= len(data):
        sec, frac, incl, _ = struct.unpack(endian + "IIII", data[position:position + 16])
        position += 16
        if position + incl > len(data):
            raise CheckError(f"{path}: frame {len(frames) + 1} cut short")
        stamp = sec + frac / (1e9 if nanoseconds else 1e6)
        frames.append((stamp, data[position:position + incl]))
        position += incl
    if position != len(data):
        raise CheckError(f"{path}: {len(data) - position} trailing bytes")
    return frames


@dataclass
class Segment:
    number: int
    src: tuple
    dst: tuple
    seq: int
    ack: int
    flags: int
    payload: bytes


def parse_tcp(number, frame):
    """The TCP segment of an Ethernet frame, or None."""
    offset = 12
    ethertype = struct.unpack(">H", frame[offset:offset + 2])[0]
    offset += 2
    if ethertype == 0x8100:
        ethertype = struct.unpack(">H", frame[offset + 2:offset + 4])[0]
        offset += 4
    if ethertype != 0x0800 or len(frame) < offset + 20:
        return None
    ihl = (frame[offset] & 0x0F) * 4
    total = struct.unpack(">H", frame[offset + 2:offset + 4])[0]
    if frame[offset + 9] != 6:
        return None
    src_ip = str(ipaddress.IPv4Address(frame[offset + 12:offset + 16]))
    dst_ip = str(ipaddress.IPv4Address(frame[offset + 16:offset + 20]))
    tcp = offset + ihl
    sport, dport, seq, ack, doff_flags = struct.unpack(">HHIIH", frame[tcp:tcp + 14])
    header = (doff_flags >> 12) * 4
    payload = frame[tcp + header:offset + total]
    return Segment(number, (src_ip, sport), (dst_ip, dport), seq, ack, doff_flags & 0x1FF,
                   bytes(payload))


def reassemble(segments, start):
    """Byte stream from start; resent bytes must equal the first copy."""
    stream = bytearray()
    filled = []
    conflicts = []
    pieces = {}
    for segment in segments:
        if not segment.payload:
            continue
        relative = (segment.seq - start) & 0xFFFFFFFF
        if relative >= 0x80000000:
            conflicts.append(f"frame {segment.number}: data before the session start")
            continue
        end = relative + len(segment.payload)
        if end > len(stream):
            stream.extend(b"\x00" * (end - len(stream)))
            filled.extend([False] * (end - len(filled)))
        for index, value in enumerate(segment.payload):
            where = relative + index
            if filled[where] and stream[where] != value:
                conflicts.append(f"frame {segment.number}: resent byte {where} differs")
                break
            stream[where] = value
            filled[where] = True
        pieces[relative] = segment.number
    length = 0
    while length < len(filled) and filled[length]:
        length += 1
    return bytes(stream[:length]), len(stream) - length, conflicts
