#!/usr/bin/env python3
"""Write the AES unit test scenario and its expected values.

Expected keystream and hash keys come from the AES of Python's cryptography
package. Known-answer vectors of FIPS-197 (Appendix C) and of the GCM
specification's test cases (as used by SP 800-38D validation) are checked
against that library first, and the scenario then asks the unit for the same
values.

Usage: gen_vectors.py [--seed N] [--sessions N] [--out FILE]

The committed files are aes_vectors.txt (--seed 1) and aes_vectors_layout.txt
(--seed 2 --sessions 8) in dv/tests/cases.
"""

import argparse
import random
import sys

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

BLOCKS_PER_RECORD = 18
MODE_AES128 = 1
MODE_AES256 = 2


def aes(key, block):
    encryptor = Cipher(algorithms.AES(key), modes.ECB()).encryptor()
    return encryptor.update(block) + encryptor.finalize()


def counter_block(iv, rec, ctr):
    nonce = int.from_bytes(iv, "big") ^ rec
    return nonce.to_bytes(12, "big") + ctr.to_bytes(4, "big")


def record_blocks(key, iv, rec):
    """E_K(J0), then the keystream of counters 2 to 18."""
    return [aes(key, counter_block(iv, rec, ctr)) for ctr in range(1, BLOCKS_PER_RECORD + 1)]


def check_known_answers():
    # FIPS-197 Appendix C.1 and C.3
    plain = bytes.fromhex("00112233445566778899aabbccddeeff")
    fips = [
        (bytes(range(16)), "69c4e0d86a7b0430d8cdb78070b4c55a"),
        (bytes(range(32)), "8ea2b7ca516745bfeafc49904b496089"),
    ]
    for key, cipher in fips:
        assert aes(key, plain).hex() == cipher, "FIPS-197 vector"
    # GCM test cases 1, 2, 3, 13 and 14
    zero = bytes(16)
    assert aes(zero, zero).hex() == "66e94bd4ef8a2c3b884cfa59ca342b2e"
    assert aes(zero, counter_block(bytes(12), 0, 1)).hex() == "58e2fccefa7e3061367f1d57a4e7455a"
    assert aes(zero, counter_block(bytes(12), 0, 2)).hex() == "0388dace60b6a392f328c2b971b2fe78"
    key3 = bytes.fromhex("feffe9928665731c6d6a8f9467308308")
    iv3 = bytes.fromhex("cafebabefacedbaddecaf888")
    assert aes(key3, zero).hex() == "b83b533708bf535d0aa6e52980d53b78"
    plain3 = int("d9313225f88406e5a55909c5aff5269a", 16)
    cipher3 = int("42831ec2217774244b7221b784d0d49c", 16)
    assert aes(key3, counter_block(iv3, 0, 2)) == (plain3 ^ cipher3).to_bytes(16, "big")
    zero256 = bytes(32)
    assert aes(zero256, zero).hex() == "dc95c078a2408989ad48a21492842087"
    assert aes(zero256, counter_block(bytes(12), 0, 1)).hex() == "530f8afbc74536b9a963b4f1c4cb738b"
    assert aes(zero256, counter_block(bytes(12), 0, 2)).hex() == "cea7403d4d606b6e074ec5d3baf39d18"
    print("gen_vectors: known-answer vectors match the library")


class Scenario:
    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.sessions = {}
        self.generation = {}

    def emit(self, *fields):
        self.lines.append(" ".join(str(field) for field in fields))

    def install(self, sid, mode, key, iv, rec):
        self.generation[sid] = (self.generation.get(sid, 0) + 1) % 16
        self.sessions[sid] = (mode, key, iv)
        key_field = key.rjust(32, b"\0") if mode == MODE_AES256 else bytes(16) + key
        self.emit("install", sid, self.generation[sid], mode, key_field.hex(), iv.hex(),
                  f"{rec:016x}", aes(key, bytes(16)).hex())

    def record(self, sid, rec):
        _, key, iv = self.sessions[sid]
        self.emit("record", sid, f"{rec:016x}", *[block.hex() for block in record_blocks(key, iv, rec)])

    def job(self, sid, rec, ctr, count):
        _, key, iv = self.sessions[sid]
        self.emit("job", sid, f"{rec:016x}", f"{ctr:08x}", count)
        for index in range(count):
            self.emit("block", aes(key, counter_block(iv, rec, (ctr + index) & 0xFFFFFFFF)).hex())

    def random_session(self, sid, rec=None):
        mode = self.rng.choice([MODE_AES128, MODE_AES256])
        key = self.rng.randbytes(16 if mode == MODE_AES128 else 32)
        iv = self.rng.randbytes(12)
        if rec is None:
            rec = self.rng.choice([0, self.rng.getrandbits(64), (1 << 64) - 2, self.rng.getrandbits(16)])
        self.install(sid, mode, key, iv, rec)
        return rec


def build(seed, sessions):
    rng = random.Random(seed)
    scenario = Scenario(rng)
    emit = scenario.emit

    # Known answers: FIPS-197 plaintext through a one-block job
    plain_iv = bytes.fromhex("00112233445566778899aabb")
    emit("phase", "fips197")
    scenario.install(0, MODE_AES128, bytes(range(16)), plain_iv, 0)
    scenario.install(1, MODE_AES256, bytes(range(32)), plain_iv, 0)
    scenario.job(0, 0, 0xCCDDEEFF, 1)
    scenario.job(1, 0, 0xCCDDEEFF, 1)
    emit("sync")

    emit("phase", "gcm")
    scenario.install(2, MODE_AES128, bytes(16), bytes(12), 0)
    scenario.install(3, MODE_AES128, bytes.fromhex("feffe9928665731c6d6a8f9467308308"),
                     bytes.fromhex("cafebabefacedbaddecaf888"), 0)
    scenario.install(4, MODE_AES256, bytes(32), bytes(12), 0)
    for sid in (0, 1, 2, 3, 4):
        scenario.record(sid, 0)
        scenario.record(sid, 1)

    # Random sessions of both key sizes, after handing the fixed ones back
    emit("phase", "random")
    for sid in (0, 1, 2, 3, 4):
        emit("handback", sid)
    sids = rng.sample(range(sessions), min(16, sessions))
    quarter = len(sids) // 4
    recs = {}
    for sid in sids:
        recs[sid] = scenario.random_session(sid)
    for sid in sids:
        scenario.record(sid, recs[sid])
        scenario.record(sid, (recs[sid] + 1) % (1 << 64))

    # Record consumption with host-send jobs in flight
    emit("phase", "rebuild")
    for round_index in range(6):
        busy = rng.sample(sids, min(6, len(sids)))
        job_sid = rng.choice(sids)
        scenario.job(job_sid, rng.getrandbits(64), rng.choice([2, 1, rng.getrandbits(32)]),
                     rng.randint(20, 120))
        for sid in busy:
            emit("give", sid, f"{recs[sid]:016x}", 0)
        for sid in busy:
            recs[sid] = (recs[sid] + 1) % (1 << 64)
            scenario.record(sid, (recs[sid] + 1) % (1 << 64))
        emit("sync")

    # A whole 16,384-byte record as one job, rebuilds alongside
    emit("phase", "long_job")
    job_sid = rng.choice(sids)
    scenario.job(job_sid, rng.getrandbits(64), 2, 1025)
    for sid in sids[:2 * quarter]:
        emit("give", sid, f"{recs[sid]:016x}", 0)
    for sid in sids[:2 * quarter]:
        recs[sid] = (recs[sid] + 1) % (1 << 64)
        scenario.record(sid, (recs[sid] + 1) % (1 << 64))
    emit("sync")

    # Fires hold the rebuild until the frame builder has read the payload
    emit("phase", "hold")
    for sid in sids[2 * quarter:3 * quarter]:
        emit("give", sid, f"{recs[sid]:016x}", 1)
        emit("held", sid, f"{recs[sid]:016x}", 200)
        emit("release", sid)
        recs[sid] = (recs[sid] + 1) % (1 << 64)
        scenario.record(sid, (recs[sid] + 1) % (1 << 64))

    # Handback drops the session, a new install starts from its own record
    emit("phase", "reinstall")
    for sid in sids[3 * quarter:]:
        emit("give", sid, f"{recs[sid]:016x}", 0)
        emit("handback", sid)
        recs[sid] = scenario.random_session(sid)
        scenario.record(sid, recs[sid])
        scenario.record(sid, (recs[sid] + 1) % (1 << 64))
    emit("sync")

    # Reset in mid-traffic, then an install right after it
    emit("phase", "reset")
    scenario.job(sids[0], rng.getrandbits(64), 2, 300)
    for sid in sids[:quarter]:
        emit("give", sid, f"{recs[sid]:016x}", 0)
    emit("reset", 7)
    for sid in sids[:2]:
        recs[sid] = scenario.random_session(sid)
        scenario.record(sid, recs[sid])
        scenario.record(sid, (recs[sid] + 1) % (1 << 64))
    scenario.job(sids[1], rng.getrandbits(64), 1, 40)
    emit("sync")
    emit("end")
    return scenario.lines


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sessions", type=int, default=64, help="sessions of the build")
    parser.add_argument("--out", default="dv/tests/cases/aes_vectors.txt")
    args = parser.parse_args()

    check_known_answers()
    lines = build(args.seed, args.sessions)
    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write(f"# Generated by dv/unit/aes/gen_vectors.py --seed {args.seed} "
                     f"--sessions {args.sessions}\n")
        handle.write("\n".join(lines) + "\n")
    print(f"gen_vectors: {len(lines)} lines written to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
