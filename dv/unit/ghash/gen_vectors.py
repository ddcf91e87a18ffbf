#!/usr/bin/env python3
"""Write the GHASH unit test scenario and its expected values.

Tags come from AESGCM of Python's cryptography package, and keystream and
hash keys from its AES. The GF(2^128) products come from a bitwise
multiplier in this script, which is first checked against AESGCM: the GHASH
it gives, plus E_K(J0), must equal the library's tag.

Every 128-bit value is written as a hex number with byte 0 of the block in
its lowest byte, except the hash key of an S line, which has byte 0 on top as
the key interface carries it.

The --load scenario measures the rebuild of 16 armed 256-byte templates on
one session, then 64 sessions of 8 templates under fires at the rate of
back-to-back 256-byte frames. R lines start a rebuild as the keystream buffer
would, Y waits until every armed template is built, and Q reports the slowest
rebuild since the last Q as a FIGURE line (a limit of 0 reports it only).

Usage: gen_vectors.py [--seed N] [--load] [--out FILE]
"""

import argparse
import random
import sys

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes
from cryptography.hazmat.primitives.ciphers.aead import AESGCM

BLOCKS_PER_RECORD = 18
BODY_BLOCKS = 16
MAX_PATCHED_BLOCKS = 4


def aes(key, block):
    encryptor = Cipher(algorithms.AES(key), modes.ECB()).encryptor()
    return encryptor.update(block) + encryptor.finalize()


def gf_mult(x, y):
    """Multiply two blocks given as GCM bit strings (bytes)."""
    r = 0xE1 << 120
    xi = int.from_bytes(x, "big")
    yi = int.from_bytes(y, "big")
    z = 0
    v = yi
    for i in range(127, -1, -1):
        if (xi >> i) & 1:
            z ^= v
        v = (v >> 1) ^ r if v & 1 else v >> 1
    return z.to_bytes(16, "big")


def xor(a, b):
    return bytes(p ^ q for p, q in zip(a, b))


def pad16(data):
    return data + bytes(-len(data) % 16)


def ghash(h, aad, ct):
    blocks = pad16(aad) + pad16(ct)
    blocks += (8 * len(aad)).to_bytes(8, "big") + (8 * len(ct)).to_bytes(8, "big")
    y = bytes(16)
    for k in range(0, len(blocks), 16):
        y = gf_mult(xor(y, blocks[k:k + 16]), h)
    return y


def nonce(iv, rec):
    return (int.from_bytes(iv, "big") ^ rec).to_bytes(12, "big")


def keystream(key, iv, rec):
    n = nonce(iv, rec)
    return [aes(key, n + (k + 1).to_bytes(4, "big")) for k in range(BLOCKS_PER_RECORD)]


def header(length):
    record_len = length + 17
    return bytes([0x17, 0x03, 0x03, record_len >> 8, record_len & 0xFF])


def seal(key, iv, rec, body):
    aad = header(len(body))
    sealed = AESGCM(key).encrypt(nonce(iv, rec), body + b"\x17", aad)
    return aad, sealed[:-16], sealed[-16:]


def ones_sum(data):
    data = pad16(data) if len(data) % 2 else data
    total = 0
    for k in range(0, len(data) - 1, 2):
        total += (data[k] << 8) | data[k + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def le(block):
    return "%032x" % int.from_bytes(block, "little")


def row_hex(body, row):
    chunk = body[64 * row:64 * row + 64]
    chunk = chunk + bytes(64 - len(chunk))
    return "%0128x" % int.from_bytes(chunk, "little")


def self_check(rng):
    for _ in range(20):
        key = rng.randbytes(16)
        iv = rng.randbytes(12)
        aad = rng.randbytes(rng.randint(0, 40))
        pt = rng.randbytes(rng.randint(0, 100))
        sealed = AESGCM(key).encrypt(iv, pt, aad)
        h = aes(key, bytes(16))
        ej0 = aes(key, iv + b"\x00\x00\x00\x01")
        if xor(ghash(h, aad, sealed[:-16]), ej0) != sealed[-16:]:
            sys.exit("gen_vectors: bitwise GF multiplier disagrees with AESGCM")


class Session:
    def __init__(self, rng, sid, key_len):
        self.sid = sid
        self.key = rng.randbytes(key_len)
        self.iv = rng.randbytes(12)
        self.rec = rng.randrange(1 << 40)
        self.h = aes(self.key, bytes(16))


class Template:
    def __init__(self, rng, tmpl, sess, length):
        self.tmpl = tmpl
        self.sess = sess
        self.body = bytearray(rng.randbytes(length))
        nblocks = rng.randint(0, MAX_PATCHED_BLOCKS)
        self.blocks = sorted(rng.sample(range((length + 15) // 16), min(nblocks, (length + 15) // 16)))

    def mask(self):
        return sum(1 << b for b in self.blocks)

    def variant(self, rng):
        body = bytearray(self.body)
        for b in self.blocks:
            for q in rng.sample(range(16), rng.randint(1, 8)):
                if 16 * b + q < len(body):
                    body[16 * b + q] = rng.randrange(256)
        return bytes(body)


def fire_line(rng, tmpl, rec, alt):
    body = tmpl.variant(rng)
    sess = tmpl.sess
    aad, ct, tag = seal(sess.key, sess.iv, rec, body)
    blocks = []
    for b in tmpl.blocks:
        block = body[16 * b:16 * b + 16]
        blocks.append(block + rng.randbytes(16 - len(block)))
    blocks += [rng.randbytes(16) for _ in range(MAX_PATCHED_BLOCKS - len(blocks))]
    total = ones_sum(aad + ct + tag)
    return "F %d %d %d %s %s %04x" % (tmpl.tmpl, rec, alt, " ".join(le(b) for b in blocks),
                                    le(tag), total)


def load_scenario(rng, seed):
    """Rebuild timing: 16 templates on one session, then 64 sessions under fires."""
    lines = ["# Generated by dv/unit/ghash/gen_vectors.py --load --seed %d" % seed]

    def template_line(tmpl):
        rows = " ".join(row_hex(tmpl.body, r) for r in range(4))
        return "T %d %d %d %04x %s" % (tmpl.tmpl, tmpl.sess.sid, len(tmpl.body), tmpl.mask(), rows)

    def stream_words(sess, rec):
        return " ".join(le(s) for s in keystream(sess.key, sess.iv, rec))

    # Re-arm: 16 armed 256-byte templates, then one record consumed
    sess = Session(rng, 0, 16)
    lines.append("S %d %032x" % (sess.sid, int.from_bytes(sess.h, "big")))
    templates = [Template(rng, t, sess, 256) for t in range(16)]
    lines.extend(template_line(t) for t in templates)
    for rec in (sess.rec, sess.rec + 1):
        lines.append("K %d %d %d %s" % (sess.sid, rec & 1, rec, stream_words(sess, rec)))
    lines.extend("B %d 1" % t.tmpl for t in templates)
    lines.append("Y")
    lines.append("R %d %d %d %s" % (sess.sid, sess.rec & 1, sess.rec + 2,
                                    stream_words(sess, sess.rec + 2)))
    lines.append("Q rearm_16_templates_cycles 160")
    for t in templates:
        lines.append(fire_line(rng, t, sess.rec + 2, 0))

    # A template loaded and armed on an idle session, part included
    lines.append("B 0 0")
    templates[0] = Template(rng, 0, sess, 256)
    lines.append(template_line(templates[0]))
    lines.append("A 0 arm_to_fireable_cycles 160")
    lines.append(fire_line(rng, templates[0], sess.rec + 1, 0))
    lines.append(fire_line(rng, templates[0], sess.rec + 2, 0))
    lines.extend("B %d 0" % t.tmpl for t in templates)

    # Load: 64 sessions of 8 templates, one record consumed every 45 cycles
    sessions = [Session(rng, sid, 16 if sid % 2 else 32) for sid in range(64)]
    for sess in sessions:
        lines.append("S %d %032x" % (sess.sid, int.from_bytes(sess.h, "big")))
    templates = [Template(rng, 8 * s.sid + k, s, 256) for s in sessions for k in range(8)]
    lines.extend(template_line(t) for t in templates)
    for sess in sessions:
        for rec in (sess.rec, sess.rec + 1):
            lines.append("K %d %d %d %s" % (sess.sid, rec & 1, rec, stream_words(sess, rec)))
    lines.extend("B %d 1" % t.tmpl for t in templates)
    lines.append("Y")
    for _ in range(3):
        for sess in sessions:
            tmpl = templates[8 * sess.sid + rng.randrange(8)]
            lines.append(fire_line(rng, tmpl, sess.rec, 0))
            lines.append("R %d %d %d %s" % (sess.sid, sess.rec & 1, sess.rec + 2,
                                            stream_words(sess, sess.rec + 2)))
            sess.rec += 1
            lines.append("W 45")
    lines.append("Q load_64_sessions_slowest_rebuild_cycles 160")

    # The same with 16-byte templates, one record consumed every 15 cycles
    lines.extend("B %d 0" % t.tmpl for t in templates)
    templates = [Template(rng, 8 * s.sid + k, s, 16) for s in sessions for k in range(8)]
    lines.extend(template_line(t) for t in templates)
    lines.extend("B %d 1" % t.tmpl for t in templates)
    lines.append("Y")
    for _ in range(3):
        for sess in sessions:
            tmpl = templates[8 * sess.sid + rng.randrange(8)]
            lines.append(fire_line(rng, tmpl, sess.rec, 0))
            lines.append("R %d %d %d %s" % (sess.sid, sess.rec & 1, sess.rec + 2,
                                            stream_words(sess, sess.rec + 2)))
            sess.rec += 1
            lines.append("W 15")
    lines.append("Q load_64_sessions_16_byte_slowest_rebuild_cycles 0")
    lines.append("E")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--load", action="store_true")
    parser.add_argument("--out", default=None)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    print("gen_vectors: checking the GF multiplier against AESGCM")
    self_check(rng)
    if args.load:
        out = args.out or "dv/tests/cases/ghash_load_vectors.txt"
        lines = load_scenario(rng, args.seed)
        with open(out, "w") as handle:
            handle.write("\n".join(lines) + "\n")
        print("gen_vectors: wrote %d lines to %s" % (len(lines), out))
        return
    args.out = args.out or "dv/tests/cases/ghash_vectors.txt"

    lines = ["# Generated by dv/unit/ghash/gen_vectors.py --seed %d" % args.seed]

    # Bare products
    for k in range(64):
        a = rng.randbytes(16) if k > 1 else bytes(16)
        b = rng.randbytes(16)
        lines.append("P %s %s %s" % (le(a), le(b), le(gf_mult(a, b))))

    sessions = [Session(rng, 1, 16), Session(rng, 5, 32)]
    for sess in sessions:
        lines.append("S %d %032x" % (sess.sid, int.from_bytes(sess.h, "big")))

    lengths = [256, 1, 15, 16, 47, 64, 100, 128, 200, 255, 31, 191]
    templates = []
    for k, length in enumerate(lengths):
        tmpl = Template(rng, 3 + 7 * k, sessions[k % 2], length)
        templates.append(tmpl)
        rows = " ".join(row_hex(tmpl.body, r) for r in range(4))
        lines.append("T %d %d %d %04x %s" % (tmpl.tmpl, tmpl.sess.sid, length, tmpl.mask(), rows))

    def build(sess, rec):
        stream = keystream(sess.key, sess.iv, rec)
        lines.append("K %d %d %d %s" % (sess.sid, rec & 1, rec, " ".join(le(s) for s in stream)))

    def fire(tmpl, rec, alt):
        body = tmpl.variant(rng)
        sess = tmpl.sess
        aad, ct, tag = seal(sess.key, sess.iv, rec, body)
        blocks = []
        for b in tmpl.blocks:
            block = body[16 * b:16 * b + 16]
            blocks.append(block + rng.randbytes(16 - len(block)))
        blocks += [rng.randbytes(16) for _ in range(MAX_PATCHED_BLOCKS - len(blocks))]
        total = ones_sum(aad + ct + tag)
        lines.append("F %d %d %d %s %s %04x" % (tmpl.tmpl, rec, alt,
                                              " ".join(le(b) for b in blocks), le(tag), total))

    # Both current records of each session, then arm every template
    for sess in sessions:
        build(sess, sess.rec)
        build(sess, sess.rec + 1)
    for tmpl in templates:
        lines.append("B %d 1" % tmpl.tmpl)

    # Two rounds: fire both variants, then consume a record and rebuild
    for _ in range(3):
        for tmpl in templates:
            rec = tmpl.sess.rec
            fire(tmpl, rec, 0)
            fire(tmpl, rec + 1, 1)
        for sess in sessions:
            lines.append("C %d %d" % (sess.sid, sess.rec & 1))
            lines.append("X %d %d" % (templates[sessions.index(sess)].tmpl, sess.rec))
            build(sess, sess.rec + 2)
            sess.rec += 1

    # Reload one template with a new body while disarmed, then arm it again
    tmpl = templates[0]
    lines.append("B %d 0" % tmpl.tmpl)
    tmpl.body = bytearray(rng.randbytes(len(tmpl.body)))
    tmpl.blocks = sorted(rng.sample(range(BODY_BLOCKS), MAX_PATCHED_BLOCKS))
    rows = " ".join(row_hex(tmpl.body, r) for r in range(4))
    lines.append("T %d %d %d %04x %s" % (tmpl.tmpl, tmpl.sess.sid, len(tmpl.body), tmpl.mask(), rows))
    lines.append("B %d 1" % tmpl.tmpl)
    fire(tmpl, tmpl.sess.rec, 0)
    fire(tmpl, tmpl.sess.rec + 1, 1)

    # Host sends of several lengths on both sessions, interleaved by the testbench
    for length in [0, 1, 15, 16, 100, 1024, 1500, 16384, 333, 4000]:
        sess = sessions[rng.randrange(2)]
        rec = sess.rec + 100 + rng.randrange(1000)
        body = rng.randbytes(length)
        aad, ct, tag = seal(sess.key, sess.iv, rec, body)
        ej0 = keystream(sess.key, sess.iv, rec)[0]
        blocks = [pad16(aad)]
        ctp = pad16(ct)
        blocks += [ctp[k:k + 16] for k in range(0, len(ctp), 16)]
        blocks.append((40).to_bytes(8, "big") + (8 * len(ct)).to_bytes(8, "big"))
        lines.append("H %d %d %s %s" % (sess.sid, len(blocks), le(ej0), le(tag)))
        lines.extend("D %s" % le(b) for b in blocks)

    lines.append("E")
    with open(args.out, "w") as out:
        out.write("\n".join(lines) + "\n")
    print("gen_vectors: wrote %d lines to %s" % (len(lines), args.out))


if __name__ == "__main__":
    main()
