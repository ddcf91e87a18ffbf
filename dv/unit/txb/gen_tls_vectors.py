#!/usr/bin/env python3
"""Write the TLS host-segment records of the frame builder unit test.

Each record is sealed by AESGCM of Python's cryptography package as TLS 1.3
sends it: header 17 03 03 len16(n + 17), ciphertext of the message and the
content type 0x17, and the 16-byte tag, under the nonce iv xor rec_seq. The
keystream blocks E_K(nonce || ctr) for ctr 1 upwards come from the package's
AES and feed the testbench's model of the cipher unit. Every record is checked
against a GCM encryption done here from those blocks before it is written.

Lines of the output file, hex strings with byte 0 first:
  phase NAME                          start of a test phase
  R SID KEYBITS REC LEN OFFSET SEQ    record: session, 128 or 256, record number
                                      (hex), message length, host-buffer offset
                                      of the message and TCP sequence (hex)
  P HEX                               message
  K HEX                               keystream from counter 1
  E HEX                               record bytes as sent
  C N LEN...                          segment lengths of the record
  O RECORD SEGMENT                    next segment to issue
  end                                 end of the file

Usage: gen_tls_vectors.py [--seed N] [--out FILE]
"""

import argparse
import random
import sys

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes
from cryptography.hazmat.primitives.ciphers.aead import AESGCM

HBUF_BYTES = 65536
SESSIONS = 64


def aes(key, block):
    encryptor = Cipher(algorithms.AES(key), modes.ECB()).encryptor()
    return encryptor.update(block) + encryptor.finalize()


def nonce(iv, rec):
    return (int.from_bytes(iv, "big") ^ rec).to_bytes(12, "big")


def header(length):
    record_len = length + 17
    return bytes([0x17, 0x03, 0x03, record_len >> 8, record_len & 0xFF])


class Record:
    def __init__(self, rng, sid, key_bits, length, offset, seq, rec):
        self.sid = sid
        self.key_bits = key_bits
        self.key = rng.randbytes(key_bits // 8)
        self.iv = rng.randbytes(12)
        self.rec = rec
        self.message = rng.randbytes(length)
        self.offset = offset
        self.seq = seq
        self.cuts = []
        aad = header(length)
        sealed = AESGCM(self.key).encrypt(nonce(self.iv, rec), self.message + b"\x17", aad)
        self.record = aad + sealed
        blocks = (length + 1 + 15) // 16 + 1
        n = nonce(self.iv, rec)
        self.stream = b"".join(aes(self.key, n + (k + 1).to_bytes(4, "big")) for k in range(blocks))
        self.check()

    def check(self):
        """Encrypt with the keystream alone and compare the ciphertext."""
        body = self.message + b"\x17"
        cipher = bytes(p ^ k for p, k in zip(body, self.stream[16:]))
        if cipher != self.record[5:5 + len(body)]:
            raise SystemExit("gen_tls_vectors: keystream does not match AESGCM")

    def wire_len(self):
        return len(self.record)

    def split(self, mss):
        total = self.wire_len()
        self.cuts = [min(mss, total - k) for k in range(0, total, mss)]

    def lines(self):
        yield (f"R {self.sid} {self.key_bits} {self.rec:016x} {len(self.message)} "
               f"{self.offset} {self.seq:08x}")
        yield "P " + self.message.hex()
        yield "K " + self.stream.hex()
        yield "E " + self.record.hex()
        yield f"C {len(self.cuts)} " + " ".join(str(c) for c in self.cuts)


class Scenario:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.records = []
        self.out = []
        self.offset = 0
        self.seq = {}
        self.rec = {}

    def record(self, sid, length, key_bits=None):
        rng = self.rng
        if key_bits is None:
            key_bits = rng.choice([128, 256])
        if sid not in self.seq:
            self.seq[sid] = rng.getrandbits(32)
            self.rec[sid] = rng.getrandbits(64) if rng.random() < 0.5 else rng.getrandbits(8)
        record = Record(rng, sid, key_bits, length, self.offset, self.seq[sid], self.rec[sid])
        self.offset = (self.offset + length + rng.randrange(0, 40)) % HBUF_BYTES
        self.seq[sid] = (self.seq[sid] + record.wire_len()) & 0xFFFFFFFF
        self.rec[sid] = (self.rec[sid] + 1) & 0xFFFFFFFFFFFFFFFF
        self.records.append(record)
        return len(self.records) - 1

    def emit_record(self, index):
        self.out.extend(self.records[index].lines())

    def issue(self, index, segment):
        self.out.append(f"O {index} {segment}")

    def phase(self, name):
        self.out.append(f"phase {name}")

    def sequential(self, index, cuts=None, mss=1460):
        record = self.records[index]
        if cuts is None:
            record.split(mss)
        else:
            if sum(cuts) != record.wire_len():
                raise SystemExit(f"gen_tls_vectors: cuts {cuts} do not cover {record.wire_len()}")
            record.cuts = list(cuts)
        self.emit_record(index)
        for segment in range(len(record.cuts)):
            self.issue(index, segment)


def build(seed):
    scenario = Scenario(seed)
    rng = scenario.rng

    # Single-segment records of every tail shape, both key sizes
    scenario.phase("single")
    for length in [1, 14, 15, 16, 17, 31, 32, 100, 255, 1024, 1400]:
        for key_bits in [128, 256]:
            index = scenario.record(rng.randrange(SESSIONS), length, key_bits)
            scenario.sequential(index)

    # Records in several segments: blocks across segment starts, the header
    # or the tag split over two or more segments, segments of tag bytes alone
    scenario.phase("multi")
    cases = [
        (2881, [1448, 1448, 7]),
        (2890, [1448, 1448, 16]),
        (2900, [1448, 1448, 26]),
        (3000, [1000, 1000, 1022]),
        (200, [3, 100, 119]),
        (40, [30, 20, 12]),
        (33, [38, 17]),
        (33, [39, 16]),
        (1024, [536, 510]),
        (600, [311, 311]),
        (16, [21, 17]),
        (16, [21, 8, 8, 1]),
        (20, [30, 5, 5, 2]),
        (1, [3, 2, 18]),
        (1, [1, 1, 1, 1, 1, 18]),
    ]
    for length, cuts in cases:
        for key_bits in [128, 256]:
            index = scenario.record(rng.randrange(SESSIONS), length, key_bits)
            scenario.sequential(index, cuts)

    # Records of eight sessions with their segments interleaved
    scenario.phase("interleave")
    sids = rng.sample(range(SESSIONS), 8)
    queues = {}
    for sid in sids:
        queues[sid] = []
        for _ in range(3):
            index = scenario.record(sid, rng.randrange(1, 3000))
            scenario.records[index].split(rng.randrange(100, 1461))
            scenario.emit_record(index)
            queues[sid].extend((index, s) for s in range(len(scenario.records[index].cuts)))
    while any(queues.values()):
        sid = rng.choice([s for s in sids if queues[s]])
        index, segment = queues[sid].pop(0)
        scenario.issue(index, segment)

    # 1,024-byte messages across 64 sessions, one segment each
    scenario.phase("rate")
    for sid in range(SESSIONS):
        index = scenario.record(sid, 1024)
        scenario.sequential(index)

    scenario.out.append("end")
    return scenario


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default="dv/tests/cases/txb_tls_vectors.txt")
    args = parser.parse_args()

    scenario = build(args.seed)
    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write(f"# Generated by dv/unit/txb/gen_tls_vectors.py --seed {args.seed}\n")
        handle.write("\n".join(scenario.out) + "\n")
    print(f"gen_tls_vectors: {len(scenario.records)} records written to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
