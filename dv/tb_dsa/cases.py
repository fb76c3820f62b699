#!/usr/bin/env python3
"""Write the script, memory image and expected results of one ML-DSA top-level test.

    cases.py CASE OUTDIR [AXI_DATA_WIDTH=W] [MIN_LOOP_LIMIT=N]
    cases.py --verify STEM

The NAME=VALUE words give the build of the testbench, so that the expected
values follow it. Every expected status, DETAIL, ITERATIONS value and sigma
comes from the model (dv/model/dsa_engine.py on dv/model/mldsa.py). With
--verify, the sigma that the testbench wrote to STEM.sig is checked with the
model's Verify against the public key and M' in STEM.json.
"""

import hashlib
import json
import pathlib
import random
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))

from dv.model import dsa_engine, mldsa  # noqa: E402
from dv.model.dsa_engine import Bus, Cfg, Job, Mode, Pset, ReadFault, Reg, Resp, Status, WriteFault  # noqa: E402

CASES_FILE = ROOT / "dv" / "tests" / "cases" / "mldsa_cases.json"
BUILD_RANGES = {"AXI_DATA_WIDTH": (64, 128), "MIN_LOOP_LIMIT": range(1, 9363)}
OKAY, SLVERR, DECERR = 0, 2, 3
TOP = 1 << 40
PAGE = 0x1000
FILL = 0x5A
MAX_BURST = 128
EARLY_SK_BYTES = 1536
SIZES = {Pset.ML_DSA_44: 44, Pset.ML_DSA_65: 65, Pset.ML_DSA_87: 87}
PSET_OF = {44: Pset.ML_DSA_44, 65: Pset.ML_DSA_65, 87: Pset.ML_DSA_87}
INIT_LIMIT = 1000

# memory timing: latency range of reads and writes, then ready odds of AR, R, AW, W, B in percent
FIXED_TIMING = (100, 100, 100, 100, 100, 100, 100, 100, 100)
STALL_TIMING = (100, 100, 100, 100, 60, 60, 60, 60, 60)
RANDOM_TIMING = (20, 300, 20, 300, 70, 70, 70, 70, 70)

# the plan's budgets at a 100-cycle memory and messages of at most 64 bytes
ITERATION_BUDGET = {44: 10000, 65: 14500, 87: 20000}
SETUP_BUDGET = {44: 5000, 65: 7000, 87: 9000}

# cycles allowed for a job: setup, each iteration, and each message byte, far above the budgets
JOB_CYCLES = 60000
ITERATION_CYCLES = 60000
BYTE_CYCLES = 4


def seed_bytes(text):
    return hashlib.sha256(text.encode()).digest()


_keys = {}


def key_pair(size, xi):
    if (size, xi) not in _keys:
        _keys[(size, xi)] = mldsa.keygen_internal(mldsa.PARAMETER_SETS[size], xi)
    return _keys[(size, xi)]


def search_cases():
    """The searched cases, by parameter set size and name."""
    if not CASES_FILE.exists():
        raise SystemExit(f"{CASES_FILE.relative_to(ROOT)} is missing: run python3 -m dv.model.dsa_search")
    data = json.loads(CASES_FILE.read_text())
    return {int(size): {case["name"]: case for case in found["cases"]}
            for size, found in data["parameter_sets"].items()}


def case_key(case):
    """sk of a searched case, and its key pair when the sk is KeyGen's own."""
    from dv.model import dsa_search
    sk = dsa_search.case_secret_key(case)
    pair = key_pair(case["size"], bytes.fromhex(case["xi"]))
    return sk, (pair if pair.sk == sk else None)


def invalid_sk(size, sk, poly, coefficient, value):
    """sk with one packed s1 (poly < l) or s2 coefficient replaced by value, which is above 2 eta."""
    params = mldsa.PARAMETER_SETS[size]
    if value <= 2 * params.eta or value >= 1 << params.eta_bits:
        raise ValueError("the value must lie outside [0, 2 eta] and fit the packing")
    start = 128 + poly * params.eta_poly_bytes
    packed = mldsa.simple_bit_unpack(sk[start:start + params.eta_poly_bytes], params.eta_bits)
    packed[coefficient] = value
    data = mldsa.simple_bit_pack(packed, params.eta_bits)
    return sk[:start] + bytes(data) + sk[start + params.eta_poly_bytes:]


class Script:
    def __init__(self, outdir):
        self.outdir = outdir
        self.lines = []
        self.files = 0

    def cmd(self, *words):
        self.lines.append(" ".join(str(w) for w in words))

    def note(self, text):
        self.cmd("note", text)

    def byte_file(self, stem, data):
        self.files += 1
        name = f"{self.files:03d}_{stem}.hex"
        (self.outdir / name).write_text("".join(f"{b:02x}\n" for b in data))
        return name

    def word_file(self, stem, words):
        self.files += 1
        name = f"{self.files:03d}_{stem}.hex"
        (self.outdir / name).write_text("".join(f"{w:016x}\n" for w in words))
        return name

    def wr(self, offset, value, resp=OKAY, strb=0xF):
        self.cmd("wr", f"{int(offset):03x}", f"{value & 0xFFFFFFFF:x}", int(resp), f"{strb:x}")

    def rd(self, offset, value, mask=0xFFFFFFFF, resp=OKAY):
        self.cmd("rd", f"{int(offset):03x}", f"{value & 0xFFFFFFFF:x}", f"{mask:x}", int(resp))

    def write(self):
        self.cmd("end")
        (self.outdir / "script.txt").write_text("\n".join(self.lines) + "\n")


class Bench:
    """One test: the script, the memory image that the model and the testbench share, and the build."""

    def __init__(self, name, outdir, build):
        self.name = name
        self.outdir = outdir
        self.s = Script(outdir)
        self.memory = dsa_engine.Memory()
        self.width = build["AXI_DATA_WIDTH"]
        self.min_loop = build["MIN_LOOP_LIMIT"]
        self.rng = random.Random(name)
        self.next_area = 0x3A_0000_0000
        self.jobs = 0
        self.verifies = 0

    # memory

    def area(self, pages):
        """Fresh pages, with a page left free after them."""
        base = self.next_area
        self.next_area += (pages + 1) * PAGE
        return base

    def place(self, size, offset=0):
        """An address `offset` bytes into fresh pages that hold size bytes."""
        return self.area((offset + size) // PAGE + 1) + offset

    def put(self, addr, data):
        data = bytes(data[:max(TOP - addr, 0)])
        self.memory.write(addr, data)
        if data:
            self.s.cmd("load", f"{addr:x}", f"{len(data):x}", self.s.byte_file("mem", data))

    def fill(self, addr, size, value=FILL):
        self.memory.write(addr, bytes([value]) * size)
        self.s.cmd("fill", f"{addr:x}", f"{size:x}", f"{value:x}")

    # setup

    def init(self, timing=FIXED_TIMING, seed=1):
        self.s.cmd("seed", seed)
        self.s.cmd("timing", *timing)
        self.s.cmd("wait_init", INIT_LIMIT)
        self.s.rd(Reg.ID, dsa_engine.ID_VALUE)
        self.s.rd(Reg.PARAMS, dsa_engine.params_word(self.width, self.min_loop))
        self.s.wr(Reg.IRQ_ENABLE, dsa_engine.IRQ_DONE)

    def program(self, job):
        for offset, value in job.register_writes():
            self.s.wr(offset, value)

    def timeout(self, job, outcome):
        length = job.msg_len + job.ctx_len if outcome.reads else 0
        return JOB_CYCLES + ITERATION_CYCLES * outcome.iterations + BYTE_CYCLES * length

    # one job

    def run(self, job, drbg=None, faults=(), label=None, during=None, pair=None, m_prime=None, reads=None,
            writes=None, leftover=False):
        """Program, start and check one job against the model.

        during(bench, job, outcome) adds commands while the job runs and may return
        the expected (status, detail, iterations range, reads, writes[, DRBG words range]); pair and
        m_prime let the testbench verify the sigma it finds in memory. A hedged
        job gets four DRBG words, and must take all of them unless leftover is
        set, because a word on offer cannot be withdrawn for the next job.
        """
        self.jobs += 1
        number = self.jobs
        if drbg is None:
            drbg = [self.rng.getrandbits(64) for _ in range(dsa_engine.DRBG_WORDS)] if job.hedged else []
        configured = dsa_engine.config_error(job) == Cfg.OK
        if configured:
            used = dsa_engine.buffers(job)
            sigma = next(buffer for buffer in used if buffer.output)
            for buffer in used:
                if not buffer.output and buffer.size and buffer.address < sigma.end and sigma.address < buffer.end:
                    raise ValueError(f"job {number}: {buffer.name} overlaps sigma")
            self.fill(sigma.address, sigma.size)
        outcome = dsa_engine.run_job(job, self.memory, drbg, faults, self.width)
        if outcome.drbg_words == (0, 0):
            drbg = []
        if len(outcome.allowed) != 1:
            raise ValueError(f"job {number}: the model allows {outcome.allowed}; pick an input with one outcome")
        self.s.note(f"job {number}: pset {job.pset} mode {job.mode} hedged {int(job.hedged)} "
                    f"msg {job.msg_len} ctx {job.ctx_len}, model {outcome.status.name} {outcome.detail} "
                    f"after {outcome.iterations} iterations")

        # buffers the checker allows, then memory and faults
        self.s.cmd("buffers_clear")
        if configured:
            for span in outcome.reads:
                if span.size:
                    self.s.cmd("buffer", span.name, "r", f"{span.address:x}", f"{span.size:x}",
                               int(span.required))
            self.s.cmd("buffer", "sigma", "w", f"{sigma.address:x}", f"{sigma.size:x}", 1)
        self.s.cmd("stream", f"{job.stream_id:x}")
        self.s.cmd("drbg_clear")
        if drbg:
            self.s.cmd("drbg_load", len(drbg), self.s.word_file("drbg", drbg))
        self.s.cmd("fault_clear")
        for fault in faults:
            span = self.fault_span(job, fault)
            self.s.cmd("fault", f"{span[0]:x}", f"{span[1]:x}", int(fault.resp),
                       2 if isinstance(fault, WriteFault) else 1, 0)
        self.program(job)
        self.s.cmd("watchdog", self.timeout(job, outcome) + 100000)
        self.s.cmd("start", int(job.hedged))

        status, detail, iterations = outcome.status, int(outcome.detail), (outcome.iterations,) * 2
        if reads is None:
            reads = {Status.OK: "exact", Status.LOOP_LIMIT: "exact", Status.SK_INVALID: "exact",
                     Status.CONFIG_ERROR: "none"}.get(status, "subset")
            if status == Status.BUS_ERROR and outcome.detail in (Bus.WRITE_SLVERR, Bus.WRITE_DECERR):
                reads = "exact"
        if writes is None:
            writes = {Status.OK: "exact", Status.BUS_ERROR: "subset"}.get(status, "none")
            if status == Status.BUS_ERROR and outcome.detail in (Bus.READ_SLVERR, Bus.READ_DECERR):
                writes = "none"
        drbg_range = outcome.drbg_words
        if during is not None:
            changed = during(self, job, outcome)
            if changed:
                status, detail, iterations, reads, writes = changed[:5]
                drbg_range = (0, dsa_engine.DRBG_WORDS) if job.hedged else (0, 0)
                if len(changed) > 5:
                    drbg_range = changed[5]
        if drbg and drbg_range[0] != len(drbg) and not leftover:
            raise ValueError(f"job {number} may leave DRBG words on offer; make it deterministic")
        self.s.cmd("wait_done", self.timeout(job, outcome))
        self.s.cmd("check_job", int(status), detail, iterations[0], iterations[1], reads, writes,
                   drbg_range[0], drbg_range[1])
        if label:
            self.s.cmd("keep", label)
        if status == Status.OK:
            self.s.cmd("check_mem", f"{job.sig_addr:x}", f"{len(outcome.sigma):x}",
                       self.s.byte_file("sigma", outcome.sigma))
            if pair is not None:
                self.verify(job, pair, m_prime, outcome.sigma)
        if status == Status.SK_INVALID or (status == Status.BUS_ERROR and writes == "none") or \
                status == Status.LOOP_LIMIT or status == Status.CONFIG_ERROR:
            if configured:
                self.s.cmd("check_fill", f"{sigma.address:x}", f"{sigma.size:x}", f"{FILL:x}")
        return outcome

    def verify(self, job, pair, m_prime, sigma):
        """Have the testbench verify the sigma it finds in memory, and check the model's own first."""
        params = job.params
        if not mldsa.verify_internal(params, pair.pk, m_prime, sigma):
            raise SystemExit(f"{self.name}: the model's sigma does not verify")
        self.verifies += 1
        stem = f"verify_{self.verifies:03d}"
        (self.outdir / f"{stem}.json").write_text(json.dumps(
            {"size": SIZES[Pset(job.pset)], "pk": pair.pk.hex(), "m_prime": bytes(m_prime).hex()}))
        self.s.cmd("verify", stem, f"{job.sig_addr:x}", f"{params.sig_bytes:x}")

    def fault_span(self, job, fault):
        """The address range whose bursts get the fault: one bus word, or one sigma byte."""
        if isinstance(fault, WriteFault):
            return fault.address, fault.address + 1
        word = self.width // 8
        low = fault.address - fault.address % word
        return low, low + word

    # inputs

    def pure_job(self, size, pair_or_sk, message, ctx=b"", hedged=False, msg_offset=0, ctx_offset=0,
                 sk_addr=None, msg_addr=None, ctx_addr=None, sig_addr=None, stream=None, mode=Mode.PURE,
                 loop_limit=None):
        """Place sk, ctx and the message in memory and return the job and M'."""
        pset = PSET_OF[size]
        params = mldsa.PARAMETER_SETS[size]
        sk = pair_or_sk if isinstance(pair_or_sk, (bytes, bytearray)) else pair_or_sk.sk
        sk_addr = self.place(len(sk)) if sk_addr is None else sk_addr
        self.put(sk_addr, sk)
        msg_addr = self.place(len(message), msg_offset) if msg_addr is None else msg_addr
        self.put(msg_addr, message)
        if mode == Mode.PURE:
            ctx_addr = self.place(len(ctx), ctx_offset) if ctx_addr is None else ctx_addr
            self.put(ctx_addr, ctx)
            m_prime = mldsa.pure_message(message, ctx)
        else:
            ctx_addr = 0 if ctx_addr is None else ctx_addr
            m_prime = bytes(message)
        sig_addr = self.place(params.sig_bytes) if sig_addr is None else sig_addr
        job = Job(pset=pset, mode=mode, hedged=hedged, sk_addr=sk_addr, msg_addr=msg_addr,
                  msg_len=len(message), ctx_addr=ctx_addr, ctx_len=len(ctx) if mode == Mode.PURE else 0,
                  sig_addr=sig_addr, stream_id=self.rng.randrange(256) if stream is None else stream,
                  loop_limit=self.min_loop if loop_limit is None else loop_limit)
        return job, m_prime

    def mu_job(self, size, pair, m_prime, hedged=False, mu_addr=None, stream=None):
        """Place sk and mu = H(tr || M') and return the job."""
        params = mldsa.PARAMETER_SETS[size]
        sk_addr = self.place(len(pair.sk))
        self.put(sk_addr, pair.sk)
        mu = mldsa.message_representative(pair.tr, m_prime)
        mu_addr = self.place(len(mu)) if mu_addr is None else mu_addr
        self.put(mu_addr, mu)
        sig_addr = self.place(params.sig_bytes)
        return Job(pset=PSET_OF[size], mode=Mode.MU, hedged=hedged, sk_addr=sk_addr, msg_addr=mu_addr,
                   msg_len=self.rng.randrange(1 << 32), ctx_addr=self.rng.randrange(TOP),
                   ctx_len=self.rng.randrange(1 << 32), sig_addr=sig_addr,
                   stream_id=self.rng.randrange(256) if stream is None else stream, loop_limit=self.min_loop)

    def sign_pure(self, size, key_name, message, ctx=b"", hedged=False, **placement):
        pair = key_pair(size, seed_bytes(key_name))
        job, m_prime = self.pure_job(size, pair, message, ctx, hedged, **placement)
        return self.run(job, pair=pair, m_prime=m_prime)

    def sign_raw(self, size, key_name, m_prime, hedged=False, **placement):
        pair = key_pair(size, seed_bytes(key_name))
        job, m_prime = self.pure_job(size, pair, m_prime, hedged=hedged, mode=Mode.RAW, **placement)
        return self.run(job, pair=pair, m_prime=m_prime)

    def sign_mu(self, size, key_name, m_prime, hedged=False):
        pair = key_pair(size, seed_bytes(key_name))
        job = self.mu_job(size, pair, m_prime, hedged)
        return self.run(job, pair=pair, m_prime=m_prime)

    def bytes(self, count):
        return bytes(self.rng.getrandbits(8) for _ in range(count))


TESTS = {}


def test(function):
    TESTS[function.__name__] = function
    return function


# signing


@test
def sign65_pure(b):
    b.init()
    b.sign_pure(65, "sign65_pure", b.bytes(33))


def modes(b, size):
    b.init()
    key = f"modes{size}"
    b.sign_pure(size, key, b.bytes(40), ctx=b.bytes(1))
    b.sign_pure(size, key, b.bytes(41), ctx=b.bytes(255), hedged=True)
    b.sign_raw(size, key, b.bytes(50))
    b.sign_raw(size, key, mldsa.prehash_message(b.bytes(100), b"hash", "SHA-512"), hedged=True)
    b.sign_mu(size, key, mldsa.pure_message(b.bytes(20), b"mu"))
    b.sign_mu(size, key, mldsa.pure_message(b.bytes(21)), hedged=True)


@test
def sign44_modes(b):
    modes(b, 44)


@test
def sign65_modes(b):
    modes(b, 65)


@test
def sign87_modes(b):
    modes(b, 87)


@test
def ctx_lengths(b):
    b.init()
    for size, length in ((44, 0), (65, 1), (87, 255), (44, 255)):
        b.sign_pure(size, "ctx", b.bytes(30), ctx=b.bytes(length))
    # CTX_LEN above 255 is ignored outside PURE mode
    pair = key_pair(65, seed_bytes("ctx"))
    job, m_prime = b.pure_job(65, pair, b.bytes(30), mode=Mode.RAW)
    job.ctx_len = 0xFFFFFFFF
    job.ctx_addr = TOP - 1
    b.run(job, pair=pair, m_prime=m_prime)


@test
def msg_empty(b):
    b.init()
    b.sign_pure(44, "empty", b"")
    b.sign_pure(87, "empty", b"", ctx=b.bytes(9))
    b.sign_raw(65, "empty", b"")


def long_message(b):
    b.init()
    pair = key_pair(65, seed_bytes("long"))
    job, m_prime = b.pure_job(65, pair, b.bytes(65536), ctx=b.bytes(3), msg_offset=5)
    b.run(job, pair=pair, m_prime=m_prime)
    b.s.cmd("rate", "message")
    b.sign_raw(44, "long", b.bytes(65536), msg_offset=0x800)
    b.s.cmd("rate", "message")


@test
def msg_64k(b):
    long_message(b)


def absorb_lengths(size, mode, header, residues, spans=(1, 2)):
    """Message lengths whose absorbed total tr || header || ctx || M is each residue mod 136."""
    lengths = []
    for residue in residues:
        for blocks in spans:
            length = blocks * mldsa.SHAKE256_RATE + residue - mldsa.TR_BYTES - header
            if length >= 0:
                lengths.append((residue, length))
                break
    return lengths


@test
def absorb_pure(b):
    b.init()
    for ctx_len, blocks in ((0, (1,)), (7, (2,)), (200, (3,))):
        for residue, length in absorb_lengths(65, Mode.PURE, 2 + ctx_len, (0, 1, 134, 135), blocks):
            total = mldsa.TR_BYTES + 2 + ctx_len + length
            b.s.note(f"PURE absorbed total {total}, {total % 136} mod 136")
            assert total % mldsa.SHAKE256_RATE == residue
            b.sign_pure(44 if ctx_len != 7 else 87, "absorb", b.bytes(length), ctx=b.bytes(ctx_len),
                        msg_offset=b.rng.randrange(16))


@test
def absorb_raw(b):
    b.init()
    for blocks in ((1,), (3,)):
        for residue, length in absorb_lengths(65, Mode.RAW, 0, (0, 1, 134, 135), blocks):
            total = mldsa.TR_BYTES + length
            b.s.note(f"RAW absorbed total {total}, {total % 136} mod 136")
            assert total % mldsa.SHAKE256_RATE == residue
            b.sign_raw(65, "absorb", b.bytes(length), msg_offset=b.rng.randrange(16))


@test
def msg_unaligned(b):
    b.init()
    for offset in (1, 3, 15):
        b.sign_pure(44, "unaligned", b.bytes(77), ctx=b.bytes(5), msg_offset=offset, ctx_offset=offset + 6)
    # message and ctx across 4 KB pages, and a message spanning three pages
    b.sign_pure(65, "unaligned", b.bytes(300), ctx=b.bytes(40), msg_offset=PAGE - 37, ctx_offset=PAGE - 3)
    b.sign_raw(87, "unaligned", b.bytes(2 * PAGE + 11), msg_offset=PAGE - 1)


@test
def top_of_memory(b):
    b.init()
    size = 44
    params = mldsa.PARAMETER_SETS[size]
    pair = key_pair(size, seed_bytes("top"))
    message = b.bytes(45)
    ctx = b.bytes(21)

    # each input ending exactly at 2^40, and sigma as close below it as its alignment allows
    job, m_prime = b.pure_job(size, pair, message, ctx, sk_addr=TOP - params.sk_bytes)
    b.run(job, pair=pair, m_prime=m_prime)
    job, m_prime = b.pure_job(size, pair, message, ctx, msg_addr=TOP - len(message))
    b.run(job, pair=pair, m_prime=m_prime)
    job, m_prime = b.pure_job(size, pair, message, ctx, ctx_addr=TOP - len(ctx))
    b.run(job, pair=pair, m_prime=m_prime)
    job, m_prime = b.pure_job(size, pair, message, ctx, sig_addr=TOP - (params.sig_bytes + 15) // 16 * 16)
    b.run(job, pair=pair, m_prime=m_prime)
    mu_job = b.mu_job(size, pair, m_prime, mu_addr=TOP - mldsa.MU_BYTES)
    b.run(mu_job, pair=pair, m_prime=m_prime)
    # an empty message at the last address is never out of range
    job, m_prime = b.pure_job(size, pair, b"", ctx, msg_addr=TOP - 1)
    b.run(job, pair=pair, m_prime=m_prime)

    # one byte past it, or the least an aligned buffer can pass it by: nothing read or written
    past = [
        b.pure_job(size, pair, message, ctx, msg_addr=TOP - len(message) + 1)[0],
        b.pure_job(size, pair, message, ctx, ctx_addr=TOP - len(ctx) + 1)[0],
        b.pure_job(size, pair, message, ctx, sk_addr=TOP - params.sk_bytes + 16)[0],
        b.pure_job(size, pair, message, ctx, sig_addr=TOP - params.sig_bytes // 16 * 16)[0],
        b.pure_job(size, pair, message, mode=Mode.RAW, msg_addr=TOP - len(message) + 1)[0],
        b.mu_job(size, pair, m_prime, mu_addr=TOP - mldsa.MU_BYTES + 16),
    ]
    for job in past:
        outcome = b.run(job)
        assert outcome.status == Status.CONFIG_ERROR and outcome.detail == Cfg.RANGE


@test
def config_errors(b):
    b.init()
    pair = key_pair(65, seed_bytes("config"))
    base, _ = b.pure_job(65, pair, b.bytes(10), b.bytes(4))

    def variant(**changes):
        job = Job(**{**base.__dict__, **changes})
        outcome = b.run(job)
        assert outcome.status == Status.CONFIG_ERROR, changes
        return outcome

    # each rule alone
    variant(pset=3)
    variant(mode=3)
    variant(ctx_len=256)
    variant(ctx_len=0xFFFFFFFF)
    variant(sk_addr=base.sk_addr + 8)
    variant(mode=Mode.MU, msg_addr=base.msg_addr + 4)
    variant(sig_addr=base.sig_addr + 1)
    variant(msg_len=0xFFFFFFFF, msg_addr=TOP - 0x1000)
    variant(ctx_addr=TOP - 2)
    # the first rule broken is the one reported
    variant(pset=3, mode=3, ctx_len=300)
    variant(mode=3, sk_addr=base.sk_addr + 1)
    variant(ctx_len=256, sk_addr=base.sk_addr + 4, sig_addr=base.sig_addr + 4)
    variant(sk_addr=base.sk_addr + 4, sig_addr=base.sig_addr + 4)
    variant(mode=Mode.MU, msg_addr=base.msg_addr + 1, sig_addr=base.sig_addr + 2)
    variant(sig_addr=TOP - 8, sk_addr=TOP - 16)
    # a good job after them
    b.sign_pure(65, "config", b.bytes(10), b.bytes(4))


@test
def sk_invalid(b):
    b.init()
    for size in (44, 65, 87):
        params = mldsa.PARAMETER_SETS[size]
        pair = key_pair(size, seed_bytes("invalid"))
        other = key_pair(size, seed_bytes("invalid other"))
        high = (1 << params.eta_bits) - 1
        places = [(pair, 0, 0, 2 * params.eta + 1), (pair, params.l - 1, 255, high),
                  (pair, params.l, 0, high), (pair, params.l + params.k - 1, 255, 2 * params.eta + 1),
                  (other, params.l + 1, 100, high)]
        message = b.bytes(16)
        ctx = b.bytes(3)
        layout = None
        labels = []
        for number, (key, poly, coefficient, value) in enumerate(places):
            sk = invalid_sk(size, key.sk, poly, coefficient, value)
            if layout is None:
                job, _ = b.pure_job(size, sk, message, ctx)
                layout = dict(sk_addr=job.sk_addr, msg_addr=job.msg_addr, ctx_addr=job.ctx_addr,
                              sig_addr=job.sig_addr, stream=job.stream_id)
            else:
                job, _ = b.pure_job(size, sk, message, ctx, **layout)
            outcome = b.run(job, label=f"invalid{size}_{number}")
            assert outcome.status == Status.SK_INVALID
            labels.append(f"invalid{size}_{number}")
        # the check's time does not depend on where the coefficient is, nor on the key
        b.s.cmd("ct_equal", *labels)
        job, m_prime = b.pure_job(size, pair, message, ctx, **layout)
        b.run(job, pair=pair, m_prime=m_prime)


@test
def reg_access(b):
    b.init()
    s = b.s
    s.rd(Reg.STATUS, dsa_engine.status_word(0, init_done=True, ended=False))
    s.rd(Reg.LOOP_LIMIT, b.min_loop)
    for reg in (Reg.JOB, Reg.SK_ADDR_LO, Reg.SK_ADDR_HI, Reg.MSG_ADDR_LO, Reg.MSG_ADDR_HI, Reg.MSG_LEN,
                Reg.CTX_ADDR_LO, Reg.CTX_ADDR_HI, Reg.CTX_LEN, Reg.SIG_ADDR_LO, Reg.SIG_ADDR_HI,
                Reg.STREAM_ID, Reg.ITERATIONS, Reg.CYCLES, Reg.IRQ_STATUS, Reg.CTRL):
        s.rd(reg, 0)
    s.rd(Reg.IRQ_ENABLE, 1)
    # read-write registers and the bits they keep
    for reg, mask in ((Reg.SK_ADDR_LO, 0xFFFFFFFF), (Reg.SK_ADDR_HI, 0xFF), (Reg.MSG_ADDR_LO, 0xFFFFFFFF),
                      (Reg.MSG_ADDR_HI, 0xFF), (Reg.MSG_LEN, 0xFFFFFFFF), (Reg.CTX_ADDR_LO, 0xFFFFFFFF),
                      (Reg.CTX_ADDR_HI, 0xFF), (Reg.CTX_LEN, 0xFFFFFFFF), (Reg.SIG_ADDR_LO, 0xFFFFFFFF),
                      (Reg.SIG_ADDR_HI, 0xFF), (Reg.STREAM_ID, 0xFF)):
        for value in (0xFFFFFFFF, 0xA5C3_0F96, 0):
            s.wr(reg, value)
            s.rd(reg, value & mask)
    s.wr(Reg.JOB, 0x0000_0112)
    s.rd(Reg.JOB, 0x112, 0x133)
    s.wr(Reg.JOB, 0)
    s.rd(Reg.JOB, 0, 0x133)
    # read-only registers, unmapped offsets and partial strobes: SLVERR and no effect
    for reg in (Reg.ID, Reg.ITERATIONS, Reg.CYCLES, Reg.PARAMS):
        s.wr(reg, 0x1234, resp=SLVERR)
    s.rd(Reg.ID, dsa_engine.ID_VALUE)
    s.rd(Reg.PARAMS, dsa_engine.params_word(b.width, b.min_loop))
    s.rd(Reg.ITERATIONS, 0)
    for offset in (0x054, 0x100, 0xFFC):
        s.wr(offset, 0xFFFFFFFF, resp=SLVERR)
        s.rd(offset, 0, resp=SLVERR)
    s.wr(Reg.STREAM_ID, 0x11)
    for strb in (0x1, 0x7, 0xE, 0x0):
        s.wr(Reg.STREAM_ID, 0x22, resp=SLVERR, strb=strb)
    s.rd(Reg.STREAM_ID, 0x11)
    # address bits 1:0 are ignored
    s.rd(Reg.ID + 3, dsa_engine.ID_VALUE)
    s.wr(Reg.STREAM_ID + 2, 0x33)
    s.rd(Reg.STREAM_ID + 1, 0x33)
    # LOOP_LIMIT refuses values below the build's floor and above 9362
    for value in (0, b.min_loop - 1, dsa_engine.LOOP_LIMIT_CAP + 1, 0xFFFF):
        if value < b.min_loop or value > dsa_engine.LOOP_LIMIT_CAP:
            s.wr(Reg.LOOP_LIMIT, value, resp=SLVERR)
            s.rd(Reg.LOOP_LIMIT, b.min_loop)
    for value in (dsa_engine.LOOP_LIMIT_CAP, b.min_loop + 1, b.min_loop):
        s.wr(Reg.LOOP_LIMIT, value)
        s.rd(Reg.LOOP_LIMIT, value)
    # STATUS writes other than a one to START_IGNORED are ignored
    s.wr(Reg.STATUS, 0xFFFFFFFB)
    s.rd(Reg.STATUS, dsa_engine.status_word(0, init_done=True, ended=False))
    # ABORT while idle does nothing; START with ABORT is ignored and sets START_IGNORED
    s.wr(Reg.CTRL, dsa_engine.CTRL_ABORT)
    s.rd(Reg.STATUS, dsa_engine.status_word(0, init_done=True, ended=False))
    s.wr(Reg.CTRL, dsa_engine.CTRL_START | dsa_engine.CTRL_ABORT)
    s.cmd("wait", 50)
    s.rd(Reg.STATUS, dsa_engine.status_word(0, init_done=True, ended=False, start_ignored=True))
    s.wr(Reg.STATUS, dsa_engine.STATUS_START_IGNORED)
    s.rd(Reg.STATUS, dsa_engine.status_word(0, init_done=True, ended=False))
    s.rd(Reg.IRQ_STATUS, 0)
    # a read and a write of one register completing in one cycle: the read sees the old value
    s.cmd("same_cycle", f"{Reg.STREAM_ID:03x}", "5a", OKAY, f"{Reg.STREAM_ID:03x}", "33", "ffffffff", OKAY)
    s.rd(Reg.STREAM_ID, 0x5A)
    s.cmd("same_cycle", f"{Reg.IRQ_ENABLE:03x}", "0", OKAY, f"{Reg.IRQ_ENABLE:03x}", "1", "ffffffff", OKAY)
    s.rd(Reg.IRQ_ENABLE, 0)
    s.cmd("same_cycle", f"{Reg.LOOP_LIMIT:03x}", f"{b.min_loop - 1 if b.min_loop > 1 else 0:x}", SLVERR,
          f"{Reg.LOOP_LIMIT:03x}", f"{b.min_loop:x}", "ffffffff", OKAY)
    s.cmd("same_cycle", f"{Reg.SK_ADDR_LO:03x}", "12340", OKAY, f"{Reg.SK_ADDR_LO:03x}", "0", "ffffffff", OKAY)
    s.rd(Reg.SK_ADDR_LO, 0x12340)
    s.wr(Reg.IRQ_ENABLE, 1)


@test
def irq_meet(b):
    """IRQ_STATUS.DONE cleared and START written one cycle before, in and after the cycle a status is
    posted, on a job that ends with CONFIG_ERROR, and irq following IRQ_STATUS and IRQ_ENABLE."""
    b.init()
    pair = key_pair(44, seed_bytes("irq"))
    job, _ = b.pure_job(44, pair, b.bytes(10))
    job.pset = 3
    b.run(job, label="config")
    b.run(job, label="config_again")
    b.s.cmd("ct_equal", "config", "config_again")
    for offset in (-1, 0, 1):
        b.s.cmd("w1c_meet", "config", offset)
    # a START in the cycle a status is posted is ignored, one in the next starts a job
    for offset in (-1, 0, 1):
        b.s.cmd("start_meet", "config", offset)
    # the level follows IRQ_STATUS and IRQ_ENABLE from the cycle after each write
    b.run(job)
    b.s.rd(Reg.IRQ_STATUS, 1)
    b.s.cmd("irq_follow", f"{Reg.IRQ_ENABLE:03x}", 0, 1, 0)
    b.s.rd(Reg.IRQ_STATUS, 1)
    b.s.cmd("irq_follow", f"{Reg.IRQ_ENABLE:03x}", 1, 0, 1)
    b.s.cmd("irq_follow", f"{Reg.IRQ_STATUS:03x}", 1, 1, 0)
    b.s.rd(Reg.IRQ_STATUS, 0)
    b.sign_pure(44, "irq", b.bytes(10))


@test
def abort_config(b):
    """ABORT during a job that ends with CONFIG_ERROR: early, one cycle before its status, in the
    status cycle and after it."""
    b.init()
    pair = key_pair(44, seed_bytes("abort config"))
    job, _ = b.pure_job(44, pair, b.bytes(10))
    job.pset = 3
    b.run(job, label="config")

    def during(bench, job, outcome):
        bench.s.cmd("wait_event", "cycle", 10, 100)
        bench.s.rd(Reg.STATUS, dsa_engine.STATUS_BUSY | dsa_engine.STATUS_INIT_DONE, 0xB)
        bench.s.cmd("abort")
        return Status.ABORTED, 0, (0, 0), "none", "none"

    b.run(job, during=during)
    for offset in (-1, 0, 1):
        b.s.cmd("abort_meet", "config", offset)
    b.sign_pure(44, "abort config", b.bytes(10))


@test
def loop_limit(b):
    """Needs a build with MIN_LOOP_LIMIT lowered to 2."""
    if b.min_loop != 2:
        raise SystemExit("loop_limit runs in a build with MIN_LOOP_LIMIT=2")
    b.init()
    cases = search_cases()
    b.s.wr(Reg.LOOP_LIMIT, 1, resp=SLVERR)
    b.s.rd(Reg.LOOP_LIMIT, 2)
    for size, name, limit in ((65, "iterations_3", 2), (65, "iterations_3", 3), (44, "most_iterations", 2),
                              (87, "iterations_2", 2)):
        case = cases[size][name]
        sk, pair = case_key(case)
        job, m_prime = b.pure_job(size, sk, bytes.fromhex(case["message"]), loop_limit=limit)
        outcome = b.run(job, pair=pair, m_prime=m_prime)
        expected = Status.OK if case["iterations"] <= limit else Status.LOOP_LIMIT
        assert outcome.status == expected and outcome.iterations == min(limit, case["iterations"])


@test
def start_busy(b):
    """START and job register writes while a job runs."""
    b.init()
    pair = key_pair(87, seed_bytes("busy"))
    job, m_prime = b.pure_job(87, pair, b.bytes(60), b.bytes(2), hedged=True)

    def during(bench, job, outcome):
        s = bench.s
        s.cmd("wait_event", "ar", 1, 5000)
        s.rd(Reg.STATUS, dsa_engine.STATUS_BUSY | dsa_engine.STATUS_INIT_DONE, 0xF)
        s.wr(Reg.CTRL, dsa_engine.CTRL_START)
        s.rd(Reg.STATUS, dsa_engine.STATUS_BUSY | dsa_engine.STATUS_INIT_DONE | dsa_engine.STATUS_START_IGNORED,
             0xF)
        for offset, value in job.register_writes():
            s.wr(offset, value ^ 0x11, resp=SLVERR)
            s.rd(offset, value)
        s.wr(Reg.CTRL, dsa_engine.CTRL_START)
        s.wr(Reg.STATUS, dsa_engine.STATUS_START_IGNORED)
        s.rd(Reg.STATUS, dsa_engine.STATUS_BUSY | dsa_engine.STATUS_INIT_DONE, 0xF)
        s.wr(Reg.CTRL, dsa_engine.CTRL_START)
        return None

    b.run(job, pair=pair, m_prime=m_prime, during=during)
    b.s.rd(Reg.STATUS, dsa_engine.STATUS_START_IGNORED, dsa_engine.STATUS_START_IGNORED)
    b.s.wr(Reg.STATUS, dsa_engine.STATUS_START_IGNORED)
    b.s.rd(Reg.STATUS, dsa_engine.status_word(0))
    # the registers keep the job's values afterwards
    for offset, value in job.register_writes():
        b.s.rd(offset, value)


@test
def drbg_stall(b):
    b.init()
    for size, mode, first, following in ((44, 1, 300, 40), (65, 2, 0, 200), (87, 1, 2000, 0)):
        b.s.cmd("drbg_stall", mode, first, following)
        b.sign_pure(size, "drbg", b.bytes(20), hedged=True)
    b.s.cmd("drbg_stall", 0, 0, 0)
    b.sign_pure(44, "drbg", b.bytes(20), hedged=True)


@test
def axi_stall(b):
    b.init(timing=RANDOM_TIMING, seed=7)
    b.sign_pure(65, "stall", b.bytes(700), ctx=b.bytes(33), msg_offset=9, hedged=True)
    b.s.cmd("timing", *STALL_TIMING)
    b.sign_raw(87, "stall", b.bytes(300), msg_offset=PAGE - 20)
    b.sign_mu(44, "stall", b.bytes(50))


# bus errors


@test
def bus_error_read(b):
    b.init()
    for size, site, resp in ((44, "sk", Resp.SLVERR), (65, "sk", Resp.DECERR), (87, "ctx", Resp.SLVERR),
                             (44, "ctx", Resp.DECERR), (65, "message", Resp.SLVERR),
                             (87, "message", Resp.DECERR), (44, "mu", Resp.SLVERR), (65, "mu", Resp.DECERR)):
        pair = key_pair(size, seed_bytes("bus"))
        if site == "mu":
            job = b.mu_job(size, pair, b.bytes(30))
            address = job.msg_addr + 17
        else:
            job, _ = b.pure_job(size, pair, b.bytes(700), b.bytes(100), msg_offset=3, ctx_offset=5)
            address = {"sk": job.sk_addr + len(pair.sk) - 1, "ctx": job.ctx_addr + 50,
                       "message": job.msg_addr + 400}[site]
        outcome = b.run(job, faults=[ReadFault(address, resp)])
        assert outcome.status == Status.BUS_ERROR
    b.sign_pure(65, "bus", b.bytes(100), b.bytes(10))


@test
def bus_error_write(b):
    b.init()
    for size, offset, resp in ((44, 0, Resp.SLVERR), (65, 1700, Resp.DECERR), (87, 4626, Resp.SLVERR)):
        pair = key_pair(size, seed_bytes("bus write"))
        job, _ = b.pure_job(size, pair, b.bytes(30))
        outcome = b.run(job, faults=[WriteFault(job.sig_addr + offset, resp)])
        assert outcome.status == Status.BUS_ERROR and outcome.detail in (Bus.WRITE_SLVERR, Bus.WRITE_DECERR)
    b.sign_pure(65, "bus write", b.bytes(30))


# error responses under random memory timing


def read_errors(b, sizes, resp, jobs, seed):
    """Deterministic RAW jobs, each with one bus word of sk answering resp, while reads come back 1
    to 300 cycles after their address, ARREADY is high in about half of the cycles and R beats are
    offered in about half. The faulty word moves through the first 1,536 bytes of sk, past its
    first burst, so that sk and message reads are still to be issued when the error arrives, and
    every fourth job takes a word anywhere in sk."""
    b.init(timing=(1, 300, 1, 300, 50, 50, 100, 100, 100), seed=seed)
    word = b.width // 8
    for number in range(jobs):
        size = sizes[number % len(sizes)]
        params = mldsa.PARAMETER_SETS[size]
        pair = key_pair(size, seed_bytes(f"read error {size}"))
        job, _ = b.pure_job(size, pair, b.bytes(b.rng.randrange(100, 2000)), mode=Mode.RAW,
                            msg_offset=b.rng.randrange(PAGE))
        if number % 4 == 3:
            offset = b.rng.randrange(params.sk_bytes)
        else:
            span = EARLY_SK_BYTES - MAX_BURST
            offset = MAX_BURST + (number * span + b.rng.randrange(span)) // jobs
        b.s.note(f"error on the bus word of sk byte {offset}")
        outcome = b.run(job, faults=[ReadFault(job.sk_addr + offset, resp)])
        assert outcome.status == Status.BUS_ERROR and outcome.detail == dsa_engine.bus_detail(resp, False)
    b.sign_raw(sizes[0], "read error", b.bytes(100))


@test
def bus_error_read_sk44(b):
    read_errors(b, (44,), Resp.SLVERR, 40, 11)


@test
def bus_error_read_sk65(b):
    read_errors(b, (65,), Resp.SLVERR, 40, 12)


@test
def bus_error_read_sk87(b):
    read_errors(b, (87,), Resp.SLVERR, 40, 13)


@test
def bus_error_read_decerr(b):
    read_errors(b, (44, 65, 87), Resp.DECERR, 30, 14)


def write_errors(b, jobs, seed):
    """ML-DSA-44 jobs in MU mode with one sigma byte in the first four bursts answering SLVERR.
    Each job answers its write bursts a fixed 1 to 12 cycles after their last beat, the value
    stepping from job to job, and raises AWREADY in 50% to 100% of the cycles."""
    b.init(seed=seed)
    size = 44
    for number in range(jobs):
        pair = key_pair(size, seed_bytes(f"write error {number % 3}"))
        job = b.mu_job(size, pair, mldsa.pure_message(b.bytes(b.rng.randrange(1, 40))))
        latency = 1 + number % 12
        b.s.cmd("timing", 100, 100, latency, latency, 100, 100, b.rng.choice((50, 70, 90, 100)), 100, 100)
        offset = b.rng.randrange(4 * MAX_BURST)
        b.s.note(f"error on sigma byte {offset}, write latency {latency}")
        outcome = b.run(job, faults=[WriteFault(job.sig_addr + offset, Resp.SLVERR)])
        assert outcome.status == Status.BUS_ERROR and outcome.detail == Bus.WRITE_SLVERR
    b.sign_mu(size, "write error", mldsa.pure_message(b.bytes(20)))


@test
def bus_error_write_mu44_a(b):
    write_errors(b, 24, 21)


@test
def bus_error_write_mu44_b(b):
    write_errors(b, 24, 22)


@test
def sigma_w_early(b):
    """Sigma written with AWREADY high in 2% of the cycles and WREADY always high, so that write
    data can be taken before its address."""
    b.init(timing=(100, 100, 1, 12, 100, 100, 2, 100, 100), seed=31)
    for size in (44, 65, 87):
        b.sign_mu(size, "early data", mldsa.pure_message(b.bytes(30)))
    b.sign_pure(44, "early data", b.bytes(200), ctx=b.bytes(7))


# abort and reset


def aborted(iterations, reads, writes):
    def during(bench, job, outcome):
        return Status.ABORTED, 0, iterations, reads, writes
    return during


def abort_and_again(b, size, case_name, where):
    """Run a searched case once, then again with an abort, then again to the end."""
    cases = search_cases()
    case = cases[size][case_name]
    sk, pair = case_key(case)
    message = bytes.fromhex(case["message"])
    job, m_prime = b.pure_job(size, sk, message)
    b.run(job, pair=pair, m_prime=m_prime, label="whole")
    n = case["iterations"]

    def during(bench, job, outcome):
        s = bench.s
        if where == "setup":
            s.cmd("wait_event", "ar", 1, 5000)
            s.cmd("wait", 40)
            s.cmd("abort")
            return Status.ABORTED, 0, (0, 0), "subset", "none"
        if where == "loop":
            s.cmd("wait_kept", "whole", n - 1, n)
            s.cmd("abort")
            return Status.ABORTED, 0, (1, n), "exact", "none"
        s.cmd("wait_event", "aw", 2, 10 ** 6)
        s.cmd("abort")
        return Status.ABORTED, 0, (n, n), "exact", "subset"

    b.run(job, during=during)
    b.run(job, pair=pair, m_prime=m_prime)


def reset_and_again(b, size, case_name, where, hedged):
    """Run a searched case once, then again with a reset, then the first access in the cycle after
    it, then the job again to the end."""
    cases = search_cases()
    case = cases[size][case_name]
    sk, pair = case_key(case)
    message = bytes.fromhex(case["message"])
    job, m_prime = b.pure_job(size, sk, message, hedged=hedged)
    n = b.run(job, pair=pair, m_prime=m_prime, label="whole").iterations
    s = b.s
    s.cmd("buffers_clear")
    for span in dsa_engine.buffers(job):
        s.cmd("buffer", span.name, "w" if span.output else "r", f"{span.address:x}", f"{span.size:x}", 0)
    s.cmd("drbg_clear")
    if hedged:
        s.cmd("drbg_load", 4, s.word_file("drbg", [b.rng.getrandbits(64) for _ in range(4)]))
    s.cmd("start", int(hedged))
    if where == "setup":
        s.cmd("wait_event", "drbg" if hedged else "ar", 1, 10 ** 5)
    elif where == "loop":
        assert n >= 3
        s.cmd("wait_kept", "whole", n - 1, n)
    else:
        s.cmd("wait_event", "aw", 3, 10 ** 6)
    after_reset(b)
    b.run(job, pair=pair, m_prime=m_prime)


def after_reset(b, length=6):
    """A reset, the accesses in its first cycle, and the registers at their reset values."""
    s = b.s
    s.cmd("reset", length)
    s.cmd("reset_access")
    s.cmd("wait_init", INIT_LIMIT)
    s.rd(Reg.STATUS, dsa_engine.status_word(0, init_done=True, ended=False, start_ignored=True))
    for reg in (Reg.JOB, Reg.SK_ADDR_LO, Reg.SK_ADDR_HI, Reg.MSG_ADDR_LO, Reg.MSG_LEN, Reg.CTX_LEN,
                Reg.SIG_ADDR_LO, Reg.STREAM_ID, Reg.ITERATIONS, Reg.CYCLES, Reg.IRQ_STATUS, Reg.IRQ_ENABLE):
        s.rd(reg, 0)
    s.rd(Reg.LOOP_LIMIT, b.min_loop)
    s.wr(Reg.STATUS, dsa_engine.STATUS_START_IGNORED)
    s.rd(Reg.STATUS, dsa_engine.status_word(0, init_done=True, ended=False))
    s.wr(Reg.IRQ_ENABLE, dsa_engine.IRQ_DONE)


@test
def abort_setup(b):
    b.init()
    abort_and_again(b, 65, "most_iterations", "setup")


@test
def abort_loop(b):
    b.init()
    abort_and_again(b, 44, "most_iterations", "loop")


@test
def abort_sigma(b):
    b.init()
    abort_and_again(b, 87, "first_iteration_accept", "sigma")


@test
def abort_scrub(b):
    """An abort after the last sigma write response, while the engine clears its state."""
    b.init()
    pair = key_pair(65, seed_bytes("abort scrub"))
    job, m_prime = b.pure_job(65, pair, b.bytes(20))

    def during(bench, job, outcome):
        bench.s.cmd("wait_event", "sigma", 1, 10 ** 6)
        bench.s.cmd("abort")
        return Status.ABORTED, 0, (outcome.iterations,) * 2, "exact", "exact"

    b.run(job, during=during)
    b.run(job, pair=pair, m_prime=m_prime)


@test
def abort_drbg_wait(b):
    """An abort while a hedged job waits for the DRBG cuts the wait off."""
    b.init()
    pair = key_pair(65, seed_bytes("abort drbg"))
    job, m_prime = b.pure_job(65, pair, b.bytes(20), hedged=True)
    b.s.cmd("drbg_stall", 1, 200000, 0)

    def during(bench, job, outcome):
        bench.s.cmd("wait_event", "cycle", 30000, 40000)
        bench.s.cmd("abort")
        return Status.ABORTED, 0, (0, 0), "exact", "none"

    b.run(job, during=during, leftover=True)
    b.s.cmd("drbg_clear")
    b.s.cmd("drbg_stall", 0, 0, 0)
    b.run(job, pair=pair, m_prime=m_prime)


@test
def reset_setup(b):
    b.init()
    reset_and_again(b, 65, "first_iteration_accept", "setup", hedged=True)


@test
def reset_loop(b):
    b.init()
    reset_and_again(b, 87, "most_iterations", "loop", hedged=False)


@test
def reset_sigma(b):
    b.init()
    reset_and_again(b, 44, "first_iteration_accept", "sigma", hedged=True)


# constant time and budgets


def two_counts(params, sk, limit=300):
    """The first two 4-byte messages whose deterministic signatures take different iteration counts."""
    counts = {}
    for index in range(limit):
        message = index.to_bytes(4, "little")
        result = mldsa.sign_internal(params, sk, mldsa.pure_message(message), bytes(mldsa.RND_BYTES),
                                     ball_bytes=dsa_engine.BALL_BYTES)
        counts.setdefault(result.iterations, message)
        if len(counts) == 2:
            break
    return sorted(counts.items())


def constant_time(b, size):
    """Every searched case of one parameter set on one layout, with jobs of equal public inputs
    otherwise. Jobs of keys that share rho lie on one line of CYCLES over ITERATIONS, whichever check
    rejected their iterations; lines of different rho share their fixed part (setup, sigma write
    and scrub). One key keeps the rho, K and tr of the searched KeyGen key with s1, s2 and t0 of
    another, so that only secrets differ."""
    b.init()
    cases = search_cases()[size]
    params = mldsa.PARAMETER_SETS[size]
    layout = dict(sk_addr=b.place(params.sk_bytes), msg_addr=b.place(4), ctx_addr=b.place(0),
                  sig_addr=b.place(params.sig_bytes), stream=0x3C)
    by_rho = {}
    for name, case in cases.items():
        sk, pair = case_key(case)
        job, m_prime = b.pure_job(size, sk, bytes.fromhex(case["message"]), **layout)
        outcome = b.run(job, pair=pair, m_prime=m_prime, label=name)
        assert outcome.iterations == case["iterations"]
        by_rho.setdefault(sk[:32], []).append((name, case["iterations"]))

    # the same rho with other secrets, and another key altogether
    searched = key_pair(size, bytes.fromhex(cases["first_iteration_accept"]["xi"]))
    other = key_pair(size, seed_bytes(f"ct{size}"))
    for name, sk, pair in (("secrets", searched.sk[:128] + other.sk[128:], None), ("other", other.sk, other)):
        for n, message in two_counts(params, sk):
            job, m_prime = b.pure_job(size, sk, message, **layout)
            b.run(job, pair=pair, m_prime=m_prime, label=f"{name}_{n}")
            by_rho.setdefault(sk[:32], []).append((f"{name}_{n}", n))

    lines = []
    for number, jobs in enumerate(by_rho.values()):
        if len({n for _, n in jobs}) < 2:
            b.s.cmd("ct_equal", *[label for label, _ in jobs])
            continue
        b.s.cmd("ct_line", f"rho{number}", *[label for label, _ in jobs])
        lines.append(f"rho{number}")
    b.s.cmd("ct_same_fixed", *lines)
    b.s.cmd("budget", ITERATION_BUDGET[size], SETUP_BUDGET[size], lines[0], by_rho[searched.sk[:32]][0][0])


@test
def ct44(b):
    constant_time(b, 44)


@test
def ct65(b):
    constant_time(b, 65)


@test
def ct87(b):
    constant_time(b, 87)


# constrained random


def random_test(b, seed):
    rng = random.Random(seed)
    b.rng = rng
    timing = (rng.randrange(20, 120), rng.randrange(120, 300), rng.randrange(20, 120), rng.randrange(120, 300),
              *[rng.choice((100, 90, 70, 50)) for _ in range(5)])
    b.init(timing=timing, seed=seed)
    for _ in range(rng.randrange(5, 8)):
        size = rng.choice((44, 65, 87))
        params = mldsa.PARAMETER_SETS[size]
        key = key_pair(size, seed_bytes(f"random {seed} {rng.randrange(3)}"))
        mode = rng.choice((Mode.PURE, Mode.PURE, Mode.RAW, Mode.MU))
        kind = rng.choices(("sign", "config", "read_error", "write_error", "abort", "reset", "sk_invalid"),
                           (6, 1, 1, 1, 1, 1, 1))[0]
        # a job that may end before it takes its DRBG words runs deterministic, so that no word is
        # left on offer for the next
        hedged = rng.random() < 0.5 and kind not in ("read_error", "sk_invalid")
        b.s.cmd("drbg_stall", rng.choice((0, 1, 2)), rng.randrange(0, 400), rng.randrange(0, 100))
        if mode == Mode.MU:
            m_prime = mldsa.pure_message(b.bytes(rng.randrange(0, 50)))
            job = b.mu_job(size, key, m_prime, hedged)
        else:
            length = rng.choice((0, rng.randrange(1, 200), rng.randrange(200, 3000)))
            ctx = b.bytes(rng.choice((0, 1, rng.randrange(2, 256), 255)))
            job, m_prime = b.pure_job(size, key, b.bytes(length), ctx, hedged,
                                      msg_offset=rng.randrange(PAGE), ctx_offset=rng.randrange(PAGE), mode=mode)
        b.s.note(f"random job kind {kind}")
        if kind == "config":
            rule = rng.choice(("pset", "mode", "sk", "sig", "range"))
            if rule == "pset":
                job.pset = 3
            elif rule == "mode":
                job.mode = 3
            elif rule == "sk":
                job.sk_addr += rng.randrange(1, 16)
            elif rule == "sig":
                job.sig_addr += rng.randrange(1, 16)
            else:
                job.sig_addr = TOP - 16
            b.run(job)
        elif kind == "read_error":
            spans = [span for span in dsa_engine.buffers(job) if not span.output and span.size]
            span = rng.choice(spans)
            address = span.address + rng.randrange(span.size)
            b.run(job, faults=[ReadFault(address, rng.choice((Resp.SLVERR, Resp.DECERR)))])
        elif kind == "write_error":
            address = job.sig_addr + rng.randrange(params.sig_bytes)
            b.run(job, faults=[WriteFault(address, rng.choice((Resp.SLVERR, Resp.DECERR)))])
        elif kind == "sk_invalid":
            poly = rng.randrange(params.l + params.k)
            sk = invalid_sk(size, key.sk, poly, rng.randrange(256),
                            rng.randrange(2 * params.eta + 1, 1 << params.eta_bits))
            b.put(job.sk_addr, sk)
            b.run(job)
            b.put(job.sk_addr, key.sk)
        elif kind == "abort":
            in_sigma = hedged or rng.random() < 0.5
            delay = rng.randrange(0, 100) if not in_sigma else rng.randrange(0, 20)

            def during(bench, job, outcome, delay=delay, in_sigma=in_sigma):
                if in_sigma:
                    bench.s.cmd("wait_event", "aw", 1, 10 ** 6)
                    bench.s.cmd("wait", delay)
                    bench.s.cmd("abort")
                    return Status.ABORTED, 0, (outcome.iterations,) * 2, "exact", "subset", outcome.drbg_words
                bench.s.cmd("wait_event", "ar", 1, 10 ** 5)
                bench.s.cmd("wait", delay)
                bench.s.cmd("abort")
                return Status.ABORTED, 0, (0, 0), "subset", "none"

            b.run(job, during=during)
            b.run(job, pair=key, m_prime=m_prime)
        elif kind == "reset":
            s = b.s
            b.program(job)
            s.cmd("stream", f"{job.stream_id:x}")
            s.cmd("buffers_clear")
            for span in dsa_engine.buffers(job):
                if span.size:
                    s.cmd("buffer", span.name, "w" if span.output else "r", f"{span.address:x}",
                          f"{span.size:x}", 0)
            s.cmd("drbg_clear")
            if hedged:
                s.cmd("drbg_load", 4, s.word_file("drbg", [rng.getrandbits(64) for _ in range(4)]))
            s.cmd("start", int(job.hedged))
            s.cmd("wait_event", "ar", 1, 10 ** 5)
            s.cmd("wait", rng.randrange(0, 3000))
            after_reset(b, rng.randrange(4, 20))
            b.run(job, pair=key, m_prime=m_prime)
        else:
            b.run(job, pair=key, m_prime=m_prime)


def random_seed(seed):
    def run(b):
        random_test(b, seed)
    run.__name__ = f"random_{seed}"
    return run


for _seed in range(1, 21):
    TESTS[f"random_{_seed}"] = random_seed(_seed)


# the testbench's check of a sigma it found in memory


def verify(stem):
    stem = pathlib.Path(stem)
    data = json.loads(stem.with_suffix(".json").read_text())
    sigma = bytes.fromhex(stem.with_suffix(".sig").read_text().strip())
    params = mldsa.PARAMETER_SETS[data["size"]]
    ok = mldsa.verify_internal(params, bytes.fromhex(data["pk"]), bytes.fromhex(data["m_prime"]), sigma)
    print(f"{stem.name}: sigma {'verifies' if ok else 'does not verify'}")
    return 0 if ok else 1


def main(argv):
    if len(argv) == 3 and argv[1] == "--verify":
        return verify(argv[2])
    if len(argv) < 3:
        print(__doc__)
        return 2
    name, outdir = argv[1], pathlib.Path(argv[2])
    build = {"AXI_DATA_WIDTH": 128, "MIN_LOOP_LIMIT": dsa_engine.LOOP_LIMIT_FLOOR}
    for word in argv[3:]:
        key, _, value = word.partition("=")
        if key not in build or int(value) not in BUILD_RANGES[key]:
            print(f"cannot use build parameter {word}")
            return 2
        build[key] = int(value)
    if name not in TESTS:
        print(f"unknown test {name}")
        return 2
    outdir.mkdir(parents=True, exist_ok=True)
    for old in list(outdir.glob("*.hex")) + list(outdir.glob("verify_*")):
        old.unlink()
    bench = Bench(name, outdir, build)
    TESTS[name](bench)
    bench.s.write()
    print(f"{name}: {bench.jobs} jobs written to {outdir}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
