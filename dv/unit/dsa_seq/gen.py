#!/usr/bin/env python3
"""Write the ML-DSA sequencer cases and their expected results into OUTDIR.

The testbench surrounds the sequencer with the Keccak unit and behavioural models of the other
units. Hashes come from hashlib over the bytes those models give: memory bytes, DRBG words, w1
bytes and packed signature bytes follow the patterns below, which the testbench models share.
"""

import hashlib
import os
import sys

CFG_WORDS = 25
PSET = {44: 0, 65: 1, 87: 2}
MODE_PURE, MODE_RAW, MODE_MU = 0, 1, 2
ST_OK, ST_CONFIG_ERROR, ST_SK_INVALID, ST_LOOP_LIMIT, ST_BUS_ERROR, ST_ABORTED = range(6)
ST_RESET = 0xFF
BUS_READ_SLVERR, BUS_WRITE_SLVERR = 1, 3
CFG_SIG_ALIGN = 6

PARAMS = {
    # k, l, ctilde bytes, sk bytes, sig bytes, w1 bytes, z bytes, omega
    44: (4, 4, 32, 2560, 2420, 192, 576, 80),
    65: (6, 5, 48, 4032, 3309, 128, 640, 55),
    87: (8, 7, 64, 4896, 4627, 128, 640, 75),
}


def mem(addr):
    return ((addr * 0x3B) ^ (addr >> 7) ^ 0x5A) & 0xFF


def mem_bytes(addr, length):
    return bytes(mem(addr + i) for i in range(length))


def drbg_word(index):
    return (0x0123456789ABCDEF + index * 0x9E3779B97F4A7C15) % (1 << 64)


def w1_bytes(row, count, iteration):
    return bytes((row * 37 + index + iteration * 11) & 0xFF for index in range(count))


def pack_z_bytes(column, count):
    return bytes((column * 29 + index * 3 + 1) & 0xFF for index in range(count))


def pack_hint_bytes(count):
    return bytes((index * 5 + 7) & 0xFF for index in range(count))


def shake128(data, length):
    return hashlib.shake_128(data).digest(length)


def shake256(data, length):
    return hashlib.shake_256(data).digest(length)


class Case:
    def __init__(self, size, mode=MODE_PURE, hedged=False, ctx_len=0, msg_len=0, loop_limit=814,
                 rejects=0, ball_fail=0, z_fail=0, sk_bad=0, abort_at=0, rd_err_at=0, wr_err_at=0,
                 cfg_error=0, reset_at=0, timing=False, sk_addr=0x10000, msg_addr=0x20003,
                 ctx_addr=0x30101, sig_addr=0x40000):
        self.size = size
        self.mode = mode
        self.hedged = hedged
        self.ctx_len = ctx_len
        self.msg_len = msg_len
        self.loop_limit = loop_limit
        self.rejects = rejects
        self.ball_fail = ball_fail
        self.z_fail = z_fail
        self.sk_bad = sk_bad
        self.abort_at = abort_at
        self.rd_err_at = rd_err_at
        self.wr_err_at = wr_err_at
        self.cfg_error = cfg_error
        self.reset_at = reset_at
        self.timing = timing
        self.sk_addr = sk_addr
        self.msg_addr = msg_addr
        self.ctx_addr = ctx_addr
        self.sig_addr = sig_addr

    def expected(self):
        """Status, detail, iterations, sigma and the first beat of every sampler command."""
        k, l, ctilde_len, sk_len, sig_len, w1_len, z_len, omega = PARAMS[self.size]
        if self.reset_at:
            return ST_RESET, 0, 0, b"", []
        if self.cfg_error:
            return ST_CONFIG_ERROR, self.cfg_error, 0, b"", []
        if self.sk_bad:
            return ST_SK_INVALID, 0, 0, b"", []
        if self.abort_at:
            return ST_ABORTED, 0, None, b"", []
        if self.rd_err_at:
            return ST_BUS_ERROR, BUS_READ_SLVERR, None, b"", []
        sk = mem_bytes(self.sk_addr, sk_len)
        rho, key, tr = sk[0:32], sk[32:64], sk[64:128]
        if self.mode == MODE_PURE:
            message = (bytes([0, self.ctx_len]) + mem_bytes(self.ctx_addr, self.ctx_len) +
                       mem_bytes(self.msg_addr, self.msg_len))
            mu = shake256(tr + message, 64)
        elif self.mode == MODE_RAW:
            mu = shake256(tr + mem_bytes(self.msg_addr, self.msg_len), 64)
        else:
            mu = mem_bytes(self.msg_addr, 64)
        rnd = bytes(32)
        if self.hedged:
            rnd = b"".join(drbg_word(n).to_bytes(8, "little") for n in range(4))
        rhopp = shake256(key + rnd + mu, 64)
        firsts = []
        iteration = 0
        while True:
            iteration += 1
            kappa = (iteration - 1) * l
            for j in range(l):
                firsts.append(shake256(rhopp + (kappa + j).to_bytes(2, "little"), 8))
                firsts.append(shake128(rho + bytes([j, 0]), 8))
            for i in range(1, k):
                for j in range(l):
                    firsts.append(shake128(rho + bytes([j, i]), 8))
            w1 = b"".join(w1_bytes(row, w1_len, iteration) for row in range(k))
            ctilde = shake256(mu + w1, ctilde_len)
            firsts.append(shake256(ctilde, 8))
            rejected = iteration <= self.rejects or iteration in (self.ball_fail, self.z_fail)
            if not rejected:
                break
            if iteration >= self.loop_limit:
                return ST_LOOP_LIMIT, 0, iteration, b"", firsts
        sigma = (ctilde + b"".join(pack_z_bytes(j, z_len) for j in range(l)) +
                 pack_hint_bytes(omega + k))
        assert len(sigma) == sig_len
        if self.wr_err_at:
            return ST_BUS_ERROR, BUS_WRITE_SLVERR, iteration, None, firsts
        return ST_OK, 0, iteration, sigma, firsts


CASES = [
    Case(65, MODE_PURE, ctx_len=3, msg_len=20, timing=True),
    Case(44, MODE_RAW, hedged=True, msg_len=0, rejects=2, z_fail=3, ball_fail=4, timing=True),
    Case(87, MODE_MU, ball_fail=1, timing=True),
    Case(65, MODE_PURE, ctx_len=255, msg_len=700, sk_bad=7),
    Case(44, MODE_PURE, ctx_len=1, msg_len=1, loop_limit=3, rejects=10),
    Case(87, MODE_PURE, ctx_len=0, msg_len=64, abort_at=12000),
    Case(65, MODE_RAW, msg_len=200, rd_err_at=100),
    Case(44, MODE_PURE, cfg_error=CFG_SIG_ALIGN),
    Case(44, MODE_PURE, ctx_len=2, msg_len=5, wr_err_at=10),
    Case(87, MODE_PURE, ctx_len=4, msg_len=60, rejects=2, ball_fail=3, hedged=True, timing=True),
    Case(65, MODE_RAW, msg_len=135 - 64, rejects=1, z_fail=2, ball_fail=3, timing=True),
    Case(44, MODE_PURE, ctx_len=5, msg_len=9, rejects=3, timing=True),
    Case(65, MODE_PURE, msg_len=30, reset_at=9000),
    Case(44, MODE_MU, hedged=True),
]


def words(data, width=8):
    data = bytes(data) + bytes(-len(data) % width)
    return [int.from_bytes(data[i:i + width], "little") for i in range(0, len(data), width)]


def main():
    outdir = sys.argv[1] if len(sys.argv) > 1 else "build/dsa_seq/cases"
    os.makedirs(outdir, exist_ok=True)
    with open(os.path.join(outdir, "count.hex"), "w") as f:
        f.write(f"{len(CASES):08x}\n")
    for index, case in enumerate(CASES):
        status, detail, iterations, sigma, firsts = case.expected()
        k, l, ctilde_len, sk_len, sig_len, w1_len, z_len, omega = PARAMS[case.size]
        cfg = [0] * CFG_WORDS
        cfg[0] = PSET[case.size]
        cfg[1] = case.mode
        cfg[2] = int(case.hedged)
        cfg[3] = case.ctx_len
        cfg[4] = case.msg_len
        cfg[5] = case.loop_limit
        cfg[6] = case.rejects
        cfg[7] = case.ball_fail
        cfg[8] = case.sk_bad
        cfg[9] = case.abort_at
        cfg[10] = case.rd_err_at
        cfg[11] = case.wr_err_at
        cfg[12] = case.cfg_error
        cfg[13] = status
        cfg[14] = detail
        cfg[15] = 0xFFFFFFFF if iterations is None else iterations
        cfg[16] = len(sigma) if sigma else 0
        cfg[17] = len(firsts)
        cfg[18] = case.sk_addr
        cfg[19] = case.msg_addr
        cfg[20] = case.ctx_addr
        cfg[21] = case.sig_addr
        cfg[22] = int(case.timing)
        cfg[23] = case.reset_at
        cfg[24] = case.z_fail
        with open(os.path.join(outdir, f"cfg_{index}.hex"), "w") as f:
            f.writelines(f"{word:08x}\n" for word in cfg)
        with open(os.path.join(outdir, f"sig_{index}.hex"), "w") as f:
            f.writelines(f"{byte:02x}\n" for byte in (sigma or b"\0"))
        with open(os.path.join(outdir, f"smp_{index}.hex"), "w") as f:
            f.writelines(f"{word:016x}\n" for word in (words(b"".join(firsts)) or [0]))


if __name__ == "__main__":
    main()
