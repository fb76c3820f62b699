#!/usr/bin/env python3
"""Write the script and data files of one top-level test: cases.py TEST OUTDIR [NAME=VALUE ...].

The NAME=VALUE words give the build of the testbench (NUM_QUEUES, NUM_KEY_SLOTS,
AXI_DATA_WIDTH), so that the expected values follow it."""

import hashlib
import json
import pathlib
import re
import sys
from dataclasses import dataclass, field

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))

from dv.model import engine, mlkem  # noqa: E402
from dv.model.engine import Descriptor, Opcode, Pset, Ring, Status  # noqa: E402

# the build under test, the default unless main() is given another
NUM_QUEUES = 16
NUM_KEY_SLOTS = 64
AXI_DATA_WIDTH = 128
BUILD_RANGES = {"NUM_QUEUES": range(4, 33), "NUM_KEY_SLOTS": range(16, 129), "AXI_DATA_WIDTH": (64, 128)}
OKAY, SLVERR, DECERR = 0, 2, 3
POST, FIRST_CYCLE, ONE_STROBE = 1, 2, 4
PRIV_PAGE = 0x20000
PAGE_BYTES = 0x1000
INIT_CYCLES = 1000
FILL = 0xA5

# descriptor and completion rings, and buffers, per queue
DESC_AREA = 0x3A_0000_0000
CPL_AREA = 0x3B_0000_0000
BUFFER_AREA = 0x5C_0000_0000
QUEUE_STRIDE = 0x10_0000
BUFFER_STRIDE = 0x100_0000
JOB_STRIDE = 0x4000

# memory timing: latency range of reads and writes, then ready odds of AR, R, AW, W, B in percent
FIXED_TIMING = (100, 100, 100, 100, 100, 100, 100, 100, 100)
RANDOM_TIMING = (20, 300, 20, 300, 70, 70, 70, 70, 70)

PSET_BY_SIZE = {512: Pset.ML_KEM_512, 768: Pset.ML_KEM_768, 1024: Pset.ML_KEM_1024}
WORST_SEEDS = json.loads((ROOT / "dv" / "tests" / "cases" / "sample_ntt_worst.json").read_text())


@dataclass
class Job:
    queue: int
    index: int
    desc: Descriptor
    number: int = 0


@dataclass
class Script:
    outdir: pathlib.Path
    lines: list = field(default_factory=list)
    files: int = 0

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

    # register access, page q (queue page), p (privileged page) or raw
    def wr(self, page, index, name, value, arg=0, prot="user", resp=OKAY, flags=0):
        self.cmd("wr", page, index, name, f"{arg:x}", f"{value & 0xFFFFFFFF:x}", prot, resp, flags)

    def rd(self, page, index, name, value, mask=0xFFFFFFFF, arg=0, prot="user", resp=OKAY, flags=0):
        self.cmd("rd", page, index, name, f"{arg:x}", f"{value:x}", f"{mask:x}", prot, resp, flags)

    def poll(self, page, index, name, value, mask, timeout, arg=0, prot="user"):
        self.cmd("poll", page, index, name, f"{arg:x}", f"{value:x}", f"{mask:x}", prot, timeout)

    def raw_wr(self, addr, value, prot="user", resp=OKAY):
        self.wr("raw", 0, "-", value, arg=addr, prot=prot, resp=resp)

    def raw_rd(self, addr, value, prot="user", resp=OKAY, mask=0xFFFFFFFF):
        self.rd("raw", 0, "-", value, mask=mask, arg=addr, prot=prot, resp=resp)

    def timing(self, profile, interleave):
        self.cmd("timing", *profile)
        self.cmd("interleave", int(interleave))

    def wait_init(self):
        self.cmd("wait_init", INIT_CYCLES)

    def write(self):
        self.cmd("end")
        (self.outdir / "script.txt").write_text("\n".join(self.lines) + "\n")


# memory layout


def ring_for(queue, log2, lap_base=0):
    return Ring(log2, DESC_AREA + queue * QUEUE_STRIDE + lap_base, CPL_AREA + queue * QUEUE_STRIDE + lap_base)


def buffer_base(queue, job):
    # buffers start 48 bytes short of a 4 KB boundary so that bursts are split there
    return BUFFER_AREA + queue * BUFFER_STRIDE + job * JOB_STRIDE + 0xFD0


def setup_queue(s, queue, ring, first_index=0, enable=True):
    s.cmd("ring", queue, f"{ring.desc_base:x}", f"{ring.cpl_base:x}", ring.log2, first_index)
    s.wr("q", queue, "Q_DESC_BASE_LO", ring.desc_base & 0xFFFFFFFF)
    s.wr("q", queue, "Q_DESC_BASE_HI", ring.desc_base >> 32)
    s.wr("q", queue, "Q_CPL_BASE_LO", ring.cpl_base & 0xFFFFFFFF)
    s.wr("q", queue, "Q_CPL_BASE_HI", ring.cpl_base >> 32)
    s.wr("q", queue, "Q_RING_LOG2", ring.log2)
    if enable:
        s.wr("q", queue, "Q_CTRL", 1)


def place_descriptor(s, ring, index, desc):
    s.cmd("load", f"{ring.desc_address(index):x}", "40", s.byte_file(f"desc{index}", desc.encode()))


def buffer_addresses(queue, job, params):
    base = buffer_base(queue, job)
    a0 = base
    a1 = a0 + ((max(params.ek_bytes, params.dk_bytes) + 0x3F) & ~0x3F) + 0x40
    a2 = a1 + ((max(params.dk_bytes, params.ct_bytes) + 0x3F) & ~0x3F) + 0x40
    return a0, a1, a2


def declare_buffers(s, job, regions=True):
    """Regions of the job's buffers, and outputs filled. A job that must touch no buffer gets no regions."""
    for buffer in engine.buffer_plan(job.desc):
        address = getattr(job.desc, buffer.field)
        if regions:
            s.cmd("region", job.queue, f"{address:x}", f"{buffer.length:x}", "out" if buffer.output else "in")
        if buffer.output:
            s.cmd("fill", f"{address:x}", f"{buffer.length:x}", f"{FILL:x}")


def fixed_seed(label, length=32):
    return hashlib.sha3_256(label.encode()).digest()[:length]


def keygen_pair(size, label):
    params = engine.PSET_PARAMS[PSET_BY_SIZE[size]]
    if label == "worst":
        d = bytes.fromhex(WORST_SEEDS["parameter_sets"][str(size)]["d"])
    else:
        d = fixed_seed(f"{label} d {size}")
    z = fixed_seed(f"{label} z {size}")
    return mlkem.keygen_internal(params, d, z)


def drbg_for(label, count):
    data = hashlib.shake_256(f"drbg {label}".encode()).digest(8 * count)
    return engine.drbg_words(data)


def expect_outputs(s, jobs, memory, keystore, words, optional=()):
    """Records and outputs of jobs whose DRBG runs come from `words` in an
    order the engine picks: each job with DRBG demand gets a candidate set of
    outputs for every run start it could have."""
    total = len(words)
    for job in jobs:
        demand = engine.drbg_demand(job.desc) // 8
        statuses = set()
        starts = range(0, total - demand + 1, 4) if demand else [None]
        for start in starts:
            scratch = engine.Memory()
            scratch.bytes = dict(memory.bytes)

            def drbg(length, start=start):
                return engine.drbg_bytes(words[start : start + length // 8])

            result = engine.run_job(job.desc, job.queue, scratch, keystore, drbg, NUM_KEY_SLOTS)
            statuses.add((result.status, result.refused))
            if result.status != Status.OK:
                continue
            for name, data in result.outputs.items():
                buffer = next(b for b in engine.buffer_plan(job.desc) if b.name == name)
                address = getattr(job.desc, buffer.field)
                stem = f"q{job.queue}_i{job.index}_{name}_w{start or 0}"
                if demand:
                    s.cmd("cand", job.number, start, f"{address:x}", f"{len(data):x}", s.byte_file(stem, data))
                else:
                    s.cmd("check_mem", f"{address:x}", f"{len(data):x}", s.byte_file(stem, data))
        assert len(statuses) == 1, "a job's status must not depend on its DRBG run"
        status, refused = statuses.pop()
        if demand and status == Status.OK:
            s.cmd("job", job.number, demand)
        elif demand and job.number in optional:
            s.cmd("job_optional", job.number, demand)
        if status != Status.OK:
            for buffer in engine.buffer_plan(job.desc):
                if buffer.output:
                    address = getattr(job.desc, buffer.field)
                    s.cmd("check_fill", f"{address:x}", f"{buffer.length:x}", f"{FILL:x}")


def record_lines(s, jobs, memory, keystore, rings):
    """One expected record per job, status from the model."""
    for job in jobs:
        scratch = engine.Memory()
        scratch.bytes = dict(memory.bytes)
        result = engine.run_job(job.desc, job.queue, scratch, keystore, lambda n: bytes(n), NUM_KEY_SLOTS)
        ring = rings[job.queue]
        record = result.record(job.desc, job.index, ring)
        s.cmd("record", job.queue, job.index, f"{record.tag:x}", record.status, record.phase,
              int(not result.refused))


def encaps_job(s, memory, queue, index, number, size, ek, ring, tag):
    params = engine.PSET_PARAMS[PSET_BY_SIZE[size]]
    a0, a1, a2 = buffer_addresses(queue, number, params)
    desc = Descriptor(Opcode.ENCAPS, PSET_BY_SIZE[size], tag=tag, addr0=a0, addr1=a1, addr2=a2)
    job = Job(queue, index, desc, number)
    memory.write(a0, ek)
    memory.write(ring.desc_address(index), desc.encode())
    place_descriptor(s, ring, index, desc)
    s.cmd("load", f"{a0:x}", f"{len(ek):x}", s.byte_file(f"q{queue}_i{index}_ek", ek))
    declare_buffers(s, job)
    return job


def start(s, test, timing=RANDOM_TIMING, interleave=True):
    s.cmd("seed", int.from_bytes(hashlib.sha256(test.encode()).digest()[:4], "little"))
    s.timing(timing, interleave)
    s.wait_init()


# tests


def test_encaps(s, test, size, key="fixed", stall=None, timing=RANDOM_TIMING, interleave=True,
                latency=None):
    start(s, test, timing, interleave)
    queue = {512: 4, 768: 5, 1024: 13}[size]
    ring = ring_for(queue, 2)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    ek, _ = keygen_pair(size, key)
    words = drbg_for(test, 4)
    if stall:
        s.cmd("drbg_stall", *stall)
    s.cmd("drbg_load", len(words), s.word_file("drbg", words))
    setup_queue(s, queue, ring)
    job = encaps_job(s, memory, queue, 0, 0, size, ek, ring, 0x1000 + size)
    record_lines(s, [job], memory, keystore, {queue: ring})
    s.wr("q", queue, "Q_DOORBELL", 1)
    s.cmd("wait_records", queue, 1, 200000)
    expect_outputs(s, [job], memory, keystore, words)
    s.cmd("check_jobs")
    s.cmd("drbg_taken", 4, 4)
    s.rd("q", queue, "Q_CPL_INDEX", 1)
    s.rd("q", queue, "Q_HEAD", 1)
    if latency:
        s.cmd("latency", f"encaps{size}", queue, 0, latency)


def test_encaps_two_queues(s, test):
    start(s, test)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    words = drbg_for(test, 8)
    s.cmd("drbg_load", len(words), s.word_file("drbg", words))
    plan = [(2, 768, "fixed"), (11, 1024, "worst")]
    rings = {}
    jobs = []
    for number, (queue, size, key) in enumerate(plan):
        rings[queue] = ring_for(queue, 3)
        setup_queue(s, queue, rings[queue])
        ek, _ = keygen_pair(size, key)
        jobs.append(encaps_job(s, memory, queue, 0, number, size, ek, rings[queue], 0xE000 + queue))
    record_lines(s, jobs, memory, keystore, rings)
    for queue in rings:
        s.wr("q", queue, "Q_DOORBELL", 1)
    for queue in rings:
        s.cmd("wait_records", queue, 1, 300000)
    expect_outputs(s, jobs, memory, keystore, words)
    s.cmd("check_jobs")
    s.cmd("drbg_taken", 8, 8)


def invalid_ek(size):
    ek, _ = keygen_pair(size, "fixed")
    k = engine.PSET_PARAMS[PSET_BY_SIZE[size]].k
    polys = [mlkem.byte_decode(12, ek[384 * i : 384 * (i + 1)]) for i in range(k)]
    # one coefficient of the second polynomial at 3329 and one of the last at 4095
    raw = [list(p) for p in polys]
    raw[1][77] = 3329
    raw[k - 1][255] = 4095
    data = b""
    for poly in raw:
        value = 0
        for i, c in enumerate(poly):
            value |= c << (12 * i)
        data += value.to_bytes(384, "little")
    bad = data + ek[384 * k :]
    assert not mlkem.ek_modulus_ok(engine.PSET_PARAMS[PSET_BY_SIZE[size]], bad)
    return bad, ek


def test_encaps_ek_invalid(s, test):
    start(s, test)
    queue = 7
    ring = ring_for(queue, 2)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    bad, good = invalid_ek(768)
    words = drbg_for(test, 8)
    s.cmd("drbg_load", len(words), s.word_file("drbg", words))
    setup_queue(s, queue, ring)
    first = encaps_job(s, memory, queue, 0, 0, 768, bad, ring, 0xBAD0)
    second = encaps_job(s, memory, queue, 1, 1, 768, good, ring, 0x600D)
    record_lines(s, [first, second], memory, keystore, {queue: ring})
    s.note("EK_INVALID job alone, then a valid job in the same queue")
    s.wr("q", queue, "Q_DOORBELL", 1)
    s.cmd("wait_records", queue, 1, 200000)
    expect_outputs(s, [first], memory, keystore, words, optional={0})
    s.wr("q", queue, "Q_DOORBELL", 2)
    s.cmd("wait_records", queue, 2, 200000)
    expect_outputs(s, [second], memory, keystore, words)
    s.cmd("check_jobs")


def test_drbg_stall(s, test):
    start(s, test)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    queue = 1
    ring = ring_for(queue, 2)
    setup_queue(s, queue, ring)
    words = drbg_for(test, 8)
    first = encaps_job(s, memory, queue, 0, 0, 768, keygen_pair(768, "fixed")[0], ring, 0x5701)
    second = encaps_job(s, memory, queue, 1, 1, 512, keygen_pair(512, "fixed")[0], ring, 0x5702)
    record_lines(s, [first, second], memory, keystore, {queue: ring})
    s.note("fixed stalls: 600 cycles before the first word and 300 between words")
    s.cmd("drbg_stall", 1, 600, 300)
    s.cmd("drbg_load", 4, s.word_file("drbg_a", words[:4]))
    s.wr("q", queue, "Q_DOORBELL", 1)
    s.cmd("wait_records", queue, 1, 200000)
    expect_outputs(s, [first], memory, keystore, words[:4])
    s.cmd("check_jobs")
    s.cmd("drbg_taken", 4, 4)
    s.cmd("clear_jobs")
    s.note("random stalls of 100 to 700 cycles before every word")
    s.cmd("drbg_stall", 2, 100, 700)
    s.cmd("drbg_load", 4, s.word_file("drbg_b", words[4:]))
    s.wr("q", queue, "Q_DOORBELL", 2)
    s.cmd("wait_records", queue, 2, 200000)
    expect_outputs(s, [second], memory, keystore, words[4:])
    s.cmd("check_jobs")
    s.cmd("drbg_taken", 4, 4)


def test_reset_mid_traffic(s, test):
    start(s, test)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    words = drbg_for(test, 16)
    s.cmd("drbg_load", len(words), s.word_file("drbg", words))
    rings = {3: ring_for(3, 2), 8: ring_for(8, 2)}
    jobs = []
    for queue, ring in rings.items():
        setup_queue(s, queue, ring)
        for index, size in enumerate((768, 1024)):
            jobs.append(encaps_job(s, memory, queue, index, len(jobs), size, keygen_pair(size, "fixed")[0],
                                   ring, 0x7700 + len(jobs)))
    record_lines(s, jobs, memory, keystore, rings)
    for queue in rings:
        s.wr("q", queue, "Q_DOORBELL", 2)
    s.cmd("wait", 3000)
    s.note("reset in mid-traffic")
    s.cmd("reset", 5)
    # the engine may still issue a request in the cycle the reset is asked for, so the rings and
    # regions are dropped one cycle later, when it is in reset
    s.cmd("wait", 1)
    s.cmd("clear")
    # a read and a doorbell offered in the first cycle after reset; the reset left the queue without
    # a ring, so the doorbell is refused
    s.rd("p", 0, "P_ENGINE_STATUS", 0, mask=1, prot="priv", flags=POST | FIRST_CYCLE)
    s.wr("q", 0, "Q_DOORBELL", 1, flags=POST | FIRST_CYCLE, resp=SLVERR)
    s.cmd("sync", 100)
    s.rd("q", 0, "Q_DOORBELL", 0, mask=0x1FFF)
    s.wr("q", 0, "Q_CTRL", 1, resp=SLVERR)
    s.rd("q", 3, "Q_CTRL", 0)
    s.rd("q", 3, "Q_DESC_BASE_LO", 0)
    s.rd("q", 3, "Q_HEAD", 0)
    s.rd("q", 8, "Q_CPL_INDEX", 0)
    # the job that then completes
    memory = engine.Memory()
    after = drbg_for(test + " after", 4)
    s.cmd("drbg_load", len(after), s.word_file("drbg_after", after))
    ring = ring_for(0, 1, lap_base=0x8000)
    setup_queue(s, 0, ring, enable=False)
    job = encaps_job(s, memory, 0, 0, 0, 768, keygen_pair(768, "after reset")[0], ring, 0xAF7E)
    record_lines(s, [job], memory, keystore, {0: ring})
    s.wr("q", 0, "Q_DOORBELL", 1)
    s.wr("q", 0, "Q_CTRL", 1)
    s.wait_init()
    s.cmd("wait_records", 0, 1, 200000)
    expect_outputs(s, [job], memory, keystore, after)
    s.cmd("check_jobs")
    s.cmd("drbg_taken", 4, 4)
    s.rd("q", 0, "Q_CPL_INDEX", 1)


def params_value():
    return NUM_QUEUES | NUM_KEY_SLOTS << 8 | int(AXI_DATA_WIDTH == 128) << 16


QUEUE_REGS_RW = ["Q_DESC_BASE_LO", "Q_DESC_BASE_HI", "Q_CPL_BASE_LO", "Q_CPL_BASE_HI", "Q_RING_LOG2",
                 "Q_CTRL", "Q_DOORBELL", "Q_IRQ_STATUS", "Q_IRQ_ENABLE"]
QUEUE_REGS_RO = ["Q_HEAD", "Q_CPL_INDEX", "Q_STATUS", "Q_ENGINE_STATUS"]


def invalid_descriptor(index, tag, queue):
    """A descriptor that the model refuses with DESC_INVALID, one kind per index."""
    params = engine.PSET_PARAMS[Pset.ML_KEM_768]
    a0, a1, a2 = buffer_addresses(queue, index, params)
    kinds = [
        dict(opcode=0, pset=1),
        dict(opcode=4, pset=1),
        dict(opcode=15, pset=0),
        dict(opcode=Opcode.ENCAPS, pset=3),
        dict(opcode=Opcode.KEYGEN, pset=1, ctrl_reserved=1 << 15),
        dict(opcode=Opcode.DECAPS, pset=2, ctrl_reserved=1 << 31),
        dict(opcode=Opcode.ENCAPS, pset=1, key_slot=True, slot=0),
        dict(opcode=Opcode.DECAPS, pset=1, key_slot=True, slot=NUM_KEY_SLOTS),
        dict(opcode=Opcode.ENCAPS, pset=1, addr1=a1 + 8),
        dict(opcode=Opcode.DECAPS, pset=0, addr0=a0 + 4),
        dict(opcode=Opcode.KEYGEN, pset=2, addr0=a0 | 1 << 40),
        dict(opcode=Opcode.ENCAPS, pset=1, addr2=a2 | 1 << 63),
    ]
    fields = dict(addr0=a0, addr1=a1, addr2=a2, tag=tag)
    fields.update(kinds[index % len(kinds)])
    desc = Descriptor(**fields)
    assert engine.descriptor_problems(desc, NUM_KEY_SLOTS), desc
    return desc


def post_refused(s, memory, queue, ring, indices, tag_base):
    jobs = []
    for index in indices:
        desc = invalid_descriptor(index, tag_base + index, queue)
        memory.write(ring.desc_address(index), desc.encode())
        place_descriptor(s, ring, index, desc)
        jobs.append(Job(queue, index, desc))
    return jobs


def reg_queues():
    """Queues of the register test: the usual ones, or distinct ones below a small build's count."""
    if NUM_QUEUES >= 8:
        return dict(priv=3, unmapped=5, readonly=6, field=4, weight=5, irq=2, doorbell=6)
    return dict(priv=3, unmapped=1, readonly=3, field=0, weight=1, irq=2, doorbell=1)


def test_reg_access(s, test):
    start(s, test)
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    use = reg_queues()
    s.note("reset values")
    for queue in (0, 7, NUM_QUEUES - 1) if NUM_QUEUES >= 8 else (0, NUM_QUEUES - 1):
        for name in QUEUE_REGS_RW + QUEUE_REGS_RO:
            s.rd("q", queue, name, 1 if name == "Q_ENGINE_STATUS" else 0, mask=0xFFFFFFFF)
    s.rd("q", 3, "Q_ENGINE_STATUS", 1, prot="priv")
    s.rd("p", 0, "P_ENGINE_STATUS", 1, prot="priv")
    s.rd("p", 0, "P_QUANTUM", 512, prot="priv")
    s.rd("p", 0, "P_FORCE_DISABLE", 0, prot="priv")
    s.rd("p", 0, "P_SLOT_CMD", 0, mask=1 << 31, prot="priv")
    s.rd("p", 0, "P_PARAMS", params_value(), mask=0x1FF3F, prot="priv")
    for queue in range(NUM_QUEUES):
        s.rd("p", 0, "P_WEIGHT", 1, arg=queue, prot="priv")
    for slot in range(NUM_KEY_SLOTS):
        s.rd("p", 0, "P_SLOT_INFO", keystore.info(slot), arg=slot, prot="priv")

    s.note("privileged page refuses unprivileged accesses, queue pages take both")
    s.rd("p", 0, "P_QUANTUM", 0, prot="user", resp=SLVERR)
    s.wr("p", 0, "P_QUANTUM", 100, prot="user", resp=SLVERR)
    s.wr("p", 0, "P_WEIGHT", 5, arg=2, prot="user", resp=SLVERR)
    s.rd("p", 0, "P_QUANTUM", 512, prot="priv")
    s.rd("p", 0, "P_WEIGHT", 1, arg=2, prot="priv")
    s.wr("q", use["priv"], "Q_IRQ_ENABLE", 2, prot="priv")
    s.rd("q", use["priv"], "Q_IRQ_ENABLE", 2, prot="user")
    s.wr("q", use["priv"], "Q_IRQ_ENABLE", 0, prot="user")
    s.rd("q", use["priv"], "Q_IRQ_ENABLE", 0, prot="priv")

    s.note("pages of queues the build does not have, and unmapped offsets")
    # pages from NUM_QUEUES up, except the privileged page, which is page 32 in every build
    for page in [p for p in (NUM_QUEUES, 31, 33, 63) if p >= NUM_QUEUES and p != PRIV_PAGE // PAGE_BYTES]:
        for offset in (0x000, 0x014, 0x034):
            s.raw_rd(page * PAGE_BYTES + offset, 0, resp=SLVERR, prot="priv")
        s.raw_wr(page * PAGE_BYTES + 0x030, 3, resp=SLVERR, prot="priv")
    for offset in (0x038, 0x03C, 0x100, 0x800, 0xFFC):
        s.raw_rd(use["unmapped"] * PAGE_BYTES + offset, 0, resp=SLVERR)
        s.raw_wr(use["unmapped"] * PAGE_BYTES + offset, 1, resp=SLVERR)
    for offset in (0x014, 0x0FC, 0x100 + 4 * NUM_QUEUES, 0x3FC, 0x400 + 4 * NUM_KEY_SLOTS, 0xFFC):
        s.raw_rd(PRIV_PAGE + offset, 0, prot="priv", resp=SLVERR)
        s.raw_wr(PRIV_PAGE + offset, 1, prot="priv", resp=SLVERR)

    s.note("writes to read-only registers")
    for name in QUEUE_REGS_RO:
        s.wr("q", use["readonly"], name, 0x15, resp=SLVERR)
        s.rd("q", use["readonly"], name, 1 if name == "Q_ENGINE_STATUS" else 0)
    for name in ("P_ENGINE_STATUS", "P_PARAMS"):
        s.wr("p", 0, name, 0x3, prot="priv", resp=SLVERR)
    s.rd("p", 0, "P_PARAMS", params_value(), mask=0x1FF3F, prot="priv")
    s.wr("p", 0, "P_SLOT_INFO", 0x107, arg=9, prot="priv", resp=SLVERR)
    s.rd("p", 0, "P_SLOT_INFO", 0, arg=9, prot="priv")

    s.note("field rules, alignment and strobes")
    s.wr("q", use["field"], "Q_DESC_BASE_LO", 0xFFFFFFFF)
    s.rd("q", use["field"], "Q_DESC_BASE_LO", 0xFFFFFFC0)
    s.wr("q", use["field"], "Q_CPL_BASE_LO", 0x12345679)
    s.rd("q", use["field"], "Q_CPL_BASE_LO", 0x12345670)
    s.wr("q", use["field"], "Q_DESC_BASE_HI", 0xA5)
    s.rd("q", use["field"], "Q_DESC_BASE_HI", 0xA5, mask=0xFF)
    s.wr("q", use["field"], "Q_CPL_BASE_HI", 0x3C)
    s.rd("q", use["field"], "Q_CPL_BASE_HI", 0x3C, mask=0xFF)
    for value in (0, 13, 15):
        s.wr("q", use["field"], "Q_RING_LOG2", value, resp=SLVERR)
    s.rd("q", use["field"], "Q_RING_LOG2", 0, mask=0xF)
    for value in (1, 12, 7):
        s.wr("q", use["field"], "Q_RING_LOG2", value)
        s.rd("q", use["field"], "Q_RING_LOG2", value, mask=0xF)
    # a write with strobes other than 0xF is refused and has no effect
    s.wr("q", use["field"], "Q_IRQ_ENABLE", 0x3, flags=ONE_STROBE, resp=SLVERR)
    s.rd("q", use["field"], "Q_IRQ_ENABLE", 0, mask=0x3)
    s.wr("q", use["field"], "Q_IRQ_ENABLE", 0x3)
    s.rd("q", use["field"], "Q_IRQ_ENABLE", 0x3, mask=0x3)
    s.wr("q", use["field"], "Q_IRQ_ENABLE", 0)
    s.note("ring registers are locked while the queue is enabled")
    s.wr("q", use["field"], "Q_CTRL", 1)
    s.rd("q", use["field"], "Q_STATUS", engine.queue_status(True, False, False, False), mask=0xF)
    s.wr("q", use["field"], "Q_DESC_BASE_LO", 0x1000, resp=SLVERR)
    s.wr("q", use["field"], "Q_DESC_BASE_HI", 0x1, resp=SLVERR)
    s.wr("q", use["field"], "Q_CPL_BASE_LO", 0x1000, resp=SLVERR)
    s.wr("q", use["field"], "Q_CPL_BASE_HI", 0x1, resp=SLVERR)
    s.wr("q", use["field"], "Q_RING_LOG2", 3, resp=SLVERR)
    s.rd("q", use["field"], "Q_DESC_BASE_LO", 0xFFFFFFC0)
    s.rd("q", use["field"], "Q_RING_LOG2", 7, mask=0xF)
    s.note("force-disable")
    s.wr("p", 0, "P_FORCE_DISABLE", 1 << use["field"], prot="priv")
    s.rd("p", 0, "P_FORCE_DISABLE", 1 << use["field"], prot="priv")
    s.rd("q", use["field"], "Q_STATUS", engine.queue_status(False, False, False, True), mask=0xF)
    s.wr("p", 0, "P_FORCE_DISABLE", 0, prot="priv")
    s.rd("q", use["field"], "Q_STATUS", engine.queue_status(True, False, False, False), mask=0xF)
    s.wr("q", use["field"], "Q_CTRL", 0)
    s.rd("q", use["field"], "Q_STATUS", engine.queue_status(False, False, False, False), mask=0xF)
    s.wr("q", use["field"], "Q_RESTART", 0, resp=SLVERR)

    s.note("weights, quantum and slot commands")
    for value in (0, 9, 15):
        s.wr("p", 0, "P_WEIGHT", value, arg=use["weight"], prot="priv", resp=SLVERR)
    s.rd("p", 0, "P_WEIGHT", 1, arg=use["weight"], prot="priv")
    s.wr("p", 0, "P_WEIGHT", 8, arg=use["weight"], prot="priv")
    s.rd("p", 0, "P_WEIGHT", 8, arg=use["weight"], prot="priv", mask=0xF)
    s.wr("p", 0, "P_WEIGHT", 1, arg=use["weight"], prot="priv")
    s.wr("p", 0, "P_QUANTUM", 0, prot="priv", resp=SLVERR)
    s.rd("p", 0, "P_QUANTUM", 512, prot="priv")
    s.wr("p", 0, "P_QUANTUM", 0xFFFF, prot="priv")
    s.rd("p", 0, "P_QUANTUM", 0xFFFF, mask=0xFFFF, prot="priv")
    s.wr("p", 0, "P_QUANTUM", 512, prot="priv")
    # the command's fields hold slots below 128 and queues below 32
    if NUM_KEY_SLOTS < 128:
        s.wr("p", 0, "P_SLOT_CMD", engine.slot_command(NUM_KEY_SLOTS, 1, True), prot="priv", resp=SLVERR)
    if NUM_QUEUES < 32:
        s.wr("p", 0, "P_SLOT_CMD", engine.slot_command(3, NUM_QUEUES, True), prot="priv", resp=SLVERR)
    s.wr("p", 0, "P_SLOT_CMD", engine.slot_command(5, 3, True), prot="priv")
    keystore.bind(5, 3)
    s.poll("p", 0, "P_SLOT_CMD", 0, 1 << 31, 1000, prot="priv")
    s.rd("p", 0, "P_SLOT_INFO", keystore.info(5), arg=5, prot="priv")
    s.wr("p", 0, "P_SLOT_CMD", engine.slot_command(5, 3, False), prot="priv")
    keystore.unbind(5)
    s.poll("p", 0, "P_SLOT_CMD", 0, 1 << 31, 1000, prot="priv")
    s.rd("p", 0, "P_SLOT_INFO", keystore.info(5), arg=5, prot="priv")
    s.rd("p", 0, "P_SLOT_INFO", 0, arg=4, prot="priv")

    s.note("interrupt status is write-one-to-clear")
    memory = engine.Memory()
    queue = use["irq"]
    ring = ring_for(queue, 2)
    setup_queue(s, queue, ring)
    jobs = post_refused(s, memory, queue, ring, [0], 0x1220)
    record_lines(s, jobs, memory, keystore, {queue: ring})
    s.wr("q", queue, "Q_DOORBELL", 1)
    s.cmd("wait_records", queue, 1, 20000)
    s.poll("q", queue, "Q_CPL_INDEX", 1, 0x1FFF, 1000)
    s.rd("q", queue, "Q_IRQ_STATUS", 1, mask=0x3)
    s.cmd("irq", f"{1 << queue:x}", 0)
    s.wr("q", queue, "Q_IRQ_ENABLE", 1)
    s.cmd("wait", 4)
    s.cmd("irq", f"{1 << queue:x}", f"{1 << queue:x}")
    s.wr("q", queue, "Q_IRQ_STATUS", 0)
    s.rd("q", queue, "Q_IRQ_STATUS", 1, mask=0x3)
    s.wr("q", queue, "Q_IRQ_STATUS", 1)
    s.rd("q", queue, "Q_IRQ_STATUS", 0, mask=0x3)
    s.cmd("wait", 4)
    s.cmd("irq", f"{1 << queue:x}", 0)
    s.wr("q", queue, "Q_IRQ_ENABLE", 0)

    s.note("doorbell limits, with record writes held back")
    queue = use["doorbell"]
    ring = ring_for(queue, 2)
    s.cmd("delay", f"{ring.cpl_base:x}", f"{ring.cpl_base + 0x40:x}", 3000)
    setup_queue(s, queue, ring)
    jobs = post_refused(s, memory, queue, ring, range(4), 0x6600)
    record_lines(s, jobs, memory, keystore, {queue: ring})
    s.wr("q", queue, "Q_DOORBELL", 5, resp=SLVERR)
    s.wr("q", queue, "Q_DOORBELL", 1)
    s.poll("q", queue, "Q_HEAD", 1, 0x1FFF, 2000)
    s.rd("q", queue, "Q_CPL_INDEX", 0)
    s.wr("q", queue, "Q_DOORBELL", 0, resp=SLVERR)
    s.rd("q", queue, "Q_DOORBELL", 1, mask=0x1FFF)
    s.wr("q", queue, "Q_DOORBELL", 5, resp=SLVERR)
    s.wr("q", queue, "Q_DOORBELL", 4)
    s.rd("q", queue, "Q_DOORBELL", 4, mask=0x1FFF)
    s.cmd("wait_records", queue, 4, 40000)
    s.poll("q", queue, "Q_CPL_INDEX", 4, 0x1FFF, 1000)
    # the second lap wraps the ring
    jobs = []
    for index in range(4, 8):
        desc = invalid_descriptor(index, 0x6600 + index, queue)
        place_descriptor(s, ring, index, desc)
        jobs.append(Job(queue, index, desc))
    record_lines(s, jobs, memory, keystore, {queue: ring})
    s.wr("q", queue, "Q_DOORBELL", ring.wrap(9), resp=SLVERR)
    s.wr("q", queue, "Q_DOORBELL", ring.wrap(8))
    s.cmd("wait_records", queue, 8, 40000)
    s.poll("q", queue, "Q_CPL_INDEX", ring.wrap(8), 0x1FFF, 1000)
    s.rd("q", queue, "Q_HEAD", ring.wrap(8))
    s.rd("q", queue, "Q_STATUS", engine.queue_status(True, False, False, False), mask=0xFFFF00FF)


def test_desc_invalid(s, test):
    start(s, test)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    queue = 9
    ring = ring_for(queue, 3)
    setup_queue(s, queue, ring)
    first = post_refused(s, memory, queue, ring, range(8), 0xD000)
    record_lines(s, first, memory, keystore, {queue: ring})
    s.wr("q", queue, "Q_DOORBELL", 8)
    s.cmd("wait_records", queue, 8, 40000)
    s.poll("q", queue, "Q_CPL_INDEX", 8, 0x1FFF, 1000)
    # the second lap carries phase 0
    second = post_refused(s, memory, queue, ring, range(8, 12), 0xD000)
    record_lines(s, second, memory, keystore, {queue: ring})
    s.wr("q", queue, "Q_DOORBELL", 12)
    s.cmd("wait_records", queue, 12, 40000)
    s.poll("q", queue, "Q_CPL_INDEX", 12, 0x1FFF, 1000)
    s.rd("q", queue, "Q_HEAD", 12)
    s.rd("q", queue, "Q_IRQ_STATUS", 1, mask=0x3)



def decaps_job(s, memory, queue, index, number, size, dk, c, ring, tag, key_slot=None, regions=True):
    params = engine.PSET_PARAMS[PSET_BY_SIZE[size]]
    a0, a1, a2 = buffer_addresses(queue, number, params)
    desc = Descriptor(Opcode.DECAPS, PSET_BY_SIZE[size], tag=tag, addr0=a0, addr1=a1, addr2=a2)
    if key_slot is not None:
        desc.key_slot, desc.slot, desc.addr0 = True, key_slot, 0
    job = Job(queue, index, desc, number)
    memory.write(ring.desc_address(index), desc.encode())
    place_descriptor(s, ring, index, desc)
    if key_slot is None:
        memory.write(a0, dk)
        s.cmd("load", f"{a0:x}", f"{len(dk):x}", s.byte_file(f"q{queue}_i{index}_dk", dk))
    memory.write(a1, c)
    s.cmd("load", f"{a1:x}", f"{len(c):x}", s.byte_file(f"q{queue}_i{index}_c", c))
    declare_buffers(s, job, regions)
    return job


def keygen_job(s, memory, queue, index, number, size, ring, tag, key_slot=None, regions=True):
    params = engine.PSET_PARAMS[PSET_BY_SIZE[size]]
    a0, a1, a2 = buffer_addresses(queue, number, params)
    desc = Descriptor(Opcode.KEYGEN, PSET_BY_SIZE[size], tag=tag, addr0=a0, addr1=a1, addr2=0)
    if key_slot is not None:
        desc.key_slot, desc.slot, desc.addr1 = True, key_slot, 0
    job = Job(queue, index, desc, number)
    memory.write(ring.desc_address(index), desc.encode())
    place_descriptor(s, ring, index, desc)
    declare_buffers(s, job, regions)
    return job


def ciphertext(size, ek, label):
    params = engine.PSET_PARAMS[PSET_BY_SIZE[size]]
    return mlkem.encaps_internal(params, ek, fixed_seed(f"m {label}"))[1]


def flip_bit(data, bit):
    changed = bytearray(data)
    changed[bit // 8] ^= 1 << (bit % 8)
    return bytes(changed)


def bind_slot(s, keystore, slot, queue):
    s.wr("p", 0, "P_SLOT_CMD", engine.slot_command(slot, queue, True), prot="priv")
    keystore.bind(slot, queue)
    s.poll("p", 0, "P_SLOT_CMD", 0, 1 << 31, 2000, prot="priv")
    s.rd("p", 0, "P_SLOT_INFO", keystore.info(slot), arg=slot, prot="priv")


def run_in_order(s, queue_model, jobs, words):
    """Expected records and outputs of jobs that the engine runs in ring order."""
    stream = engine.DrbgStream(words)
    for job in jobs:
        index, desc, result, record = queue_model.run_next(stream)
        assert index == job.index
        s.cmd("record", job.queue, index, f"{record.tag:x}", record.status, record.phase,
              int(not result.refused))
        yield job, result


def check_results(s, job, result):
    for name, data in result.outputs.items():
        buffer = next(b for b in engine.buffer_plan(job.desc) if b.name == name)
        address = getattr(job.desc, buffer.field)
        s.cmd("check_mem", f"{address:x}", f"{len(data):x}",
              s.byte_file(f"q{job.queue}_i{job.index}_{name}", data))
    if result.status != Status.OK:
        for buffer in engine.buffer_plan(job.desc):
            if buffer.output and buffer.name not in result.outputs:
                address = getattr(job.desc, buffer.field)
                s.cmd("check_fill", f"{address:x}", f"{buffer.length:x}", f"{FILL:x}")


def test_decaps(s, test):
    start(s, test)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    queue = 10
    ring = ring_for(queue, 3)
    setup_queue(s, queue, ring)
    jobs = []
    plan = [(768, False), (768, True), (1024, False), (512, True), (512, False), (1024, True)]
    for number, (size, tampered) in enumerate(plan):
        ek, dk = keygen_pair(size, "worst" if size == 1024 else "fixed")
        c = ciphertext(size, ek, f"decaps {number}")
        if tampered:
            c = flip_bit(c, (number * 977) % (8 * len(c)))
        jobs.append(decaps_job(s, memory, queue, number, number, size, dk, c, ring, 0xDEC0 + number))
    model = engine.QueueModel(queue, ring, memory, keystore, NUM_KEY_SLOTS)
    model.producer = len(jobs)
    results = list(run_in_order(s, model, jobs, []))
    s.wr("q", queue, "Q_DOORBELL", len(jobs))
    s.cmd("wait_records", queue, len(jobs), 400000)
    for job, result in results:
        check_results(s, job, result)
    s.cmd("drbg_taken", 0, 0)


def test_decaps_checks(s, test):
    start(s, test)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    queue = 14
    ring = ring_for(queue, 2)
    setup_queue(s, queue, ring)
    params = engine.PSET_PARAMS[Pset.ML_KEM_768]
    ek, dk = keygen_pair(768, "fixed")
    c = ciphertext(768, ek, "checks")
    k = params.k
    # a changed H(ek) fails the hash check
    bad_hash = dk[: 768 * k + 32] + bytes(b ^ 0x01 for b in dk[768 * k + 32 : 768 * k + 64]) + dk[768 * k + 64 :]
    # an unreduced s_hat coefficient passes, since ByteDecode12 reduces it
    s_hat0 = mlkem.byte_decode(12, dk[:384])
    value = int.from_bytes(dk[:384], "little")
    position = next(i for i, x in enumerate(s_hat0) if x + mlkem.Q < 4096)
    value += mlkem.Q << (12 * position)
    unreduced = value.to_bytes(384, "little") + dk[384:]
    assert mlkem.dk_hash_ok(params, unreduced)
    jobs = [
        decaps_job(s, memory, queue, 0, 0, 768, bad_hash, c, ring, 0xD1),
        decaps_job(s, memory, queue, 1, 1, 768, unreduced, c, ring, 0xD2),
    ]
    model = engine.QueueModel(queue, ring, memory, keystore, NUM_KEY_SLOTS)
    model.producer = len(jobs)
    results = list(run_in_order(s, model, jobs, []))
    assert results[0][1].status == Status.DK_INVALID and results[1][1].status == Status.OK
    s.wr("q", queue, "Q_DOORBELL", len(jobs))
    s.cmd("wait_records", queue, len(jobs), 200000)
    for job, result in results:
        check_results(s, job, result)


def test_keygen(s, test):
    start(s, test)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    queue = 12
    ring = ring_for(queue, 2)
    setup_queue(s, queue, ring)
    # d of each KeyGen is the searched seed whose matrix needs the most SHAKE128 blocks
    seeds = b""
    for size in (768, 512):
        seeds += bytes.fromhex(WORST_SEEDS["parameter_sets"][str(size)]["d"]) + fixed_seed(f"z {size}")
    words = engine.drbg_words(seeds)
    s.cmd("drbg_load", len(words), s.word_file("drbg", words))
    jobs = [keygen_job(s, memory, queue, 0, 0, 768, ring, 0x6E0),
            keygen_job(s, memory, queue, 1, 1, 512, ring, 0x6E1)]
    record_lines(s, jobs, memory, keystore, {queue: ring})
    s.wr("q", queue, "Q_DOORBELL", 2)
    s.cmd("wait_records", queue, 2, 300000)
    expect_outputs(s, jobs, memory, keystore, words)
    s.cmd("check_jobs")
    s.cmd("drbg_taken", 16, 16)


def test_keygen_slot(s, test):
    """KeyGen-1024 and KeyGen-512 to one slot, then Decaps-512 from it, in one ring."""
    start(s, test)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    queue, slot = 12, 10
    ring = ring_for(queue, 3)
    setup_queue(s, queue, ring)
    bind_slot(s, keystore, slot, queue)
    words = drbg_for(test, 16)
    s.cmd("drbg_load", len(words), s.word_file("drbg", words))
    seed512 = engine.drbg_bytes(words[8:16])
    ek512, _ = mlkem.keygen_internal(mlkem.ML_KEM_512, seed512[:32], seed512[32:])
    c = ciphertext(512, ek512, "slot")
    jobs = [
        keygen_job(s, memory, queue, 0, 0, 1024, ring, 0x5100, key_slot=slot),
        keygen_job(s, memory, queue, 1, 1, 512, ring, 0x5101, key_slot=slot),
        decaps_job(s, memory, queue, 2, 2, 512, None, c, ring, 0x5102, key_slot=slot),
        decaps_job(s, memory, queue, 3, 3, 512, None, flip_bit(c, 5), ring, 0x5103, key_slot=slot),
    ]
    model = engine.QueueModel(queue, ring, memory, keystore, NUM_KEY_SLOTS)
    model.producer = len(jobs)
    results = list(run_in_order(s, model, jobs, words))
    assert all(r.status == Status.OK for _, r in results)
    s.wr("q", queue, "Q_DOORBELL", len(jobs))
    s.cmd("wait_records", queue, len(jobs), 400000)
    for job, result in results:
        check_results(s, job, result)
    s.cmd("drbg_taken", 16, 16)
    s.rd("p", 0, "P_SLOT_INFO", keystore.info(slot), arg=slot, prot="priv")


def test_slot_refused(s, test):
    start(s, test)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    queue, other = 3, 4
    ring = ring_for(queue, 2)
    setup_queue(s, queue, ring)
    bind_slot(s, keystore, 20, other)
    bind_slot(s, keystore, 21, queue)
    c = ciphertext(768, keygen_pair(768, "fixed")[0], "refused")
    jobs = [
        keygen_job(s, memory, queue, 0, 0, 768, ring, 0x5D0, key_slot=22, regions=False),
        decaps_job(s, memory, queue, 1, 1, 768, None, c, ring, 0x5D1, key_slot=20, regions=False),
        decaps_job(s, memory, queue, 2, 2, 768, None, c, ring, 0x5D2, key_slot=21, regions=False),
        keygen_job(s, memory, queue, 3, 3, 512, ring, 0x5D3, key_slot=20, regions=False),
    ]
    # the unused ADDR1 of a KeyGen to a slot is not checked
    jobs[0].desc.addr1 = 0x7
    memory.write(ring.desc_address(0), jobs[0].desc.encode())
    place_descriptor(s, ring, 0, jobs[0].desc)
    model = engine.QueueModel(queue, ring, memory, keystore, NUM_KEY_SLOTS)
    model.producer = len(jobs)
    results = list(run_in_order(s, model, jobs, []))
    assert [r.status for _, r in results] == [Status.SLOT_DENIED, Status.SLOT_DENIED,
                                              Status.SLOT_EMPTY, Status.SLOT_DENIED]
    s.wr("q", queue, "Q_DOORBELL", len(jobs))
    s.cmd("wait_records", queue, len(jobs), 40000)
    for job, result in results:
        check_results(s, job, result)
    s.cmd("drbg_taken", 0, 0)
    for slot in (20, 21, 22):
        s.rd("p", 0, "P_SLOT_INFO", keystore.info(slot), arg=slot, prot="priv")


def test_slot_rebind(s, test):
    """A bind during a KeyGen to the slot denies its commit."""
    start(s, test)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    queue, slot = 6, 33
    ring = ring_for(queue, 2)
    setup_queue(s, queue, ring)
    bind_slot(s, keystore, slot, queue)
    words = drbg_for(test, 8)
    s.cmd("drbg_load", len(words), s.word_file("drbg", words))
    job = keygen_job(s, memory, queue, 0, 0, 768, ring, 0x4EB, key_slot=slot)
    stream = engine.DrbgStream(words)
    result = engine.run_job(job.desc, queue, memory, keystore, stream, NUM_KEY_SLOTS,
                            before_commit=lambda: keystore.bind(slot, queue))
    assert result.status == Status.SLOT_DENIED
    record = result.record(job.desc, 0, ring)
    s.cmd("record", queue, 0, f"{record.tag:x}", record.status, record.phase, 1)
    s.wr("q", queue, "Q_DOORBELL", 1)
    s.poll("q", queue, "Q_HEAD", 1, 0x1FFF, 5000)
    s.cmd("wait", 300)
    s.wr("p", 0, "P_SLOT_CMD", engine.slot_command(slot, queue, True), prot="priv")
    s.cmd("wait_records", queue, 1, 200000)
    check_results(s, job, result)
    s.rd("p", 0, "P_SLOT_INFO", keystore.info(slot), arg=slot, prot="priv")


def test_bus_error(s, test):
    """SLVERR on one job's input and DECERR on another's output, with a second queue running."""
    start(s, test)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    queue, other = 8, 9
    rings = {queue: ring_for(queue, 2), other: ring_for(other, 2)}
    for q, ring in rings.items():
        setup_queue(s, q, ring)
    words = drbg_for(test, 8)
    s.cmd("drbg_load", len(words), s.word_file("drbg", words))
    ek, dk = keygen_pair(768, "fixed")
    c = ciphertext(768, ek, "bus error")
    read_fail = encaps_job(s, memory, queue, 0, 0, 768, ek, rings[queue], 0xB0)
    write_fail = decaps_job(s, memory, queue, 1, 1, 768, dk, c, rings[queue], 0xB1)
    after = decaps_job(s, memory, queue, 2, 2, 768, dk, c, rings[queue], 0xB2)
    bystander = encaps_job(s, memory, other, 0, 3, 768, ek, rings[other], 0xB3)
    ek_at, k_at = read_fail.desc.addr0, write_fail.desc.addr2
    s.cmd("fault", f"{ek_at + 0x100:x}", f"{ek_at + 0x110:x}", SLVERR, 1)
    s.cmd("fault", f"{k_at:x}", f"{k_at + 0x10:x}", DECERR, 2)
    for job, status in ((read_fail, Status.BUS_ERROR), (write_fail, Status.BUS_ERROR)):
        s.cmd("record", job.queue, job.index, f"{job.desc.tag:x}", int(status), rings[queue].phase(job.index), 1)
    record_lines(s, [after], memory, keystore, rings)
    record_lines(s, [bystander], memory, keystore, rings)
    s.wr("q", queue, "Q_DOORBELL", 2)
    s.wr("q", other, "Q_DOORBELL", 1)
    s.cmd("wait_records", queue, 2, 300000)
    s.wr("q", queue, "Q_DOORBELL", 3)
    s.cmd("wait_records", queue, 3, 300000)
    s.cmd("wait_records", other, 1, 300000)
    expect_outputs(s, [after], memory, keystore, [])
    expect_outputs(s, [bystander], memory, keystore, words)
    s.cmd("job_optional", 0, 4)
    s.cmd("check_jobs")
    s.rd("q", queue, "Q_STATUS", engine.queue_status(True, False, False, False), mask=0xFFFF00FF)


def test_halt_record(s, test):
    """DECERR on a record write with two jobs of the queue in flight, then a restart."""
    start(s, test)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    queue, other = 5, 2
    rings = {queue: ring_for(queue, 2), other: ring_for(other, 2)}
    for q, ring in rings.items():
        setup_queue(s, q, ring)
    ek, dk = keygen_pair(512, "fixed")
    c = ciphertext(512, ek, "halt")
    jobs = [decaps_job(s, memory, queue, i, i, 512, dk, c, rings[queue], 0xA0 + i) for i in range(2)]
    bystander = decaps_job(s, memory, other, 0, 2, 512, dk, c, rings[other], 0xA2)
    cpl = rings[queue].cpl_base
    s.cmd("fault", f"{cpl:x}", f"{cpl + 0x10:x}", DECERR, 2)
    record_lines(s, [bystander], memory, keystore, rings)
    s.wr("q", queue, "Q_IRQ_ENABLE", 2)
    s.wr("q", queue, "Q_DOORBELL", 2)
    s.wr("q", other, "Q_DOORBELL", 1)
    s.poll("q", queue, "Q_STATUS", engine.queue_status(True, False, True, False, engine.Halt.CPL_BUS, 0),
           0xFFFFFFFF, 300000)
    s.rd("q", queue, "Q_IRQ_STATUS", 2, mask=0x3)
    s.cmd("irq", f"{1 << queue:x}", f"{1 << queue:x}")
    s.rd("q", queue, "Q_CPL_INDEX", 0)
    s.cmd("wait_records", other, 1, 300000)
    expect_outputs(s, [bystander], memory, keystore, [])
    s.note("restart from index 0 with the fault gone")
    s.cmd("fault_clear")
    s.wr("q", queue, "Q_RESTART", 0)
    s.wr("q", queue, "Q_IRQ_STATUS", 2)
    s.cmd("irq", f"{1 << queue:x}", 0)
    record_lines(s, jobs, memory, keystore, rings)
    s.cmd("wait_records", queue, 2, 300000)
    expect_outputs(s, jobs, memory, keystore, [])
    s.rd("q", queue, "Q_STATUS", engine.queue_status(True, False, False, False), mask=0xFFFFFFFF)
    s.rd("q", queue, "Q_CPL_INDEX", 2)


def test_halt_fetch(s, test):
    """SLVERR on a descriptor fetch halts the queue, and a restart resumes it."""
    start(s, test)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    queue = 11
    rings = {queue: ring_for(queue, 2)}
    ring = rings[queue]
    setup_queue(s, queue, ring)
    ek, dk = keygen_pair(512, "fixed")
    c = ciphertext(512, ek, "fetch")
    jobs = [decaps_job(s, memory, queue, i, i, 512, dk, c, ring, 0xF0 + i) for i in range(2)]
    record_lines(s, jobs[:1], memory, keystore, rings)
    fetch = ring.desc_address(1)
    s.cmd("fault", f"{fetch:x}", f"{fetch + 0x40:x}", SLVERR, 1)
    s.wr("q", queue, "Q_DOORBELL", 1)
    s.cmd("wait_records", queue, 1, 300000)
    s.wr("q", queue, "Q_DOORBELL", 2)
    s.poll("q", queue, "Q_STATUS", engine.queue_status(True, False, True, False, engine.Halt.DESC_BUS, 1),
           0xFFFFFFFF, 20000)
    s.rd("q", queue, "Q_IRQ_STATUS", 3, mask=0x3)
    s.rd("q", queue, "Q_CPL_INDEX", 1)
    s.cmd("fault_clear")
    s.wr("q", queue, "Q_RESTART", 1)
    record_lines(s, jobs[1:], memory, keystore, rings)
    s.cmd("wait_records", queue, 2, 300000)
    expect_outputs(s, jobs, memory, keystore, [])
    s.rd("q", queue, "Q_STATUS", engine.queue_status(True, False, False, False), mask=0xFFFFFFFF)


def test_disable(s, test):
    """A queue disabled mid-job aborts it, and one disabled while its job waits on a silent DRBG too."""
    start(s, test)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    queue = 15
    ring = ring_for(queue, 2)
    setup_queue(s, queue, ring)
    ek, dk = keygen_pair(1024, "fixed")
    c = ciphertext(1024, ek, "disable")
    long_job = decaps_job(s, memory, queue, 0, 0, 1024, dk, c, ring, 0xD15)
    waiting = encaps_job(s, memory, queue, 1, 1, 768, keygen_pair(768, "fixed")[0], ring, 0xD16)
    for job in (long_job, waiting):
        s.cmd("record", queue, job.index, f"{job.desc.tag:x}", int(Status.ABORTED), ring.phase(job.index), 1)
    s.wr("q", queue, "Q_DOORBELL", 1)
    s.poll("q", queue, "Q_HEAD", 1, 0x1FFF, 5000)
    s.cmd("wait", 1500)
    s.wr("q", queue, "Q_CTRL", 0)
    s.cmd("wait_records", queue, 1, 20000)
    s.poll("q", queue, "Q_STATUS", engine.queue_status(False, False, False, False), 0xF, 5000)
    s.note("a job waiting on a DRBG that does not answer")
    s.cmd("drbg_stall", 1, 10000000, 0)
    s.cmd("drbg_load", 4, s.word_file("drbg", drbg_for(test, 4)))
    s.wr("q", queue, "Q_CTRL", 1)
    s.wr("q", queue, "Q_DOORBELL", 2)
    s.poll("q", queue, "Q_HEAD", 2, 0x1FFF, 5000)
    s.cmd("wait", 6000)
    s.wr("q", queue, "Q_CTRL", 0)
    s.cmd("wait_records", queue, 2, 4000)
    s.cmd("drbg_taken", 0, 0)
    s.poll("q", queue, "Q_STATUS", engine.queue_status(False, False, False, False), 0xF, 5000)


def test_latency_decaps(s, test, slot):
    start(s, test, FIXED_TIMING, interleave=False)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    queue = 3
    ring = ring_for(queue, 2)
    setup_queue(s, queue, ring)
    ek, dk = keygen_pair(768, "fixed")
    jobs = []
    words = []
    if slot is not None:
        bind_slot(s, keystore, slot, queue)
        words = drbg_for(test, 8)
        seed = engine.drbg_bytes(words)
        ek, dk = mlkem.keygen_internal(mlkem.ML_KEM_768, seed[:32], seed[32:])
        s.cmd("drbg_load", len(words), s.word_file("drbg", words))
        jobs.append(keygen_job(s, memory, queue, 0, 0, 768, ring, 0x1A70, key_slot=slot))
    c = ciphertext(768, ek, "latency")
    jobs.append(decaps_job(s, memory, queue, len(jobs), len(jobs), 768, dk, c, ring, 0x1A71, key_slot=slot))
    model = engine.QueueModel(queue, ring, memory, keystore, NUM_KEY_SLOTS)
    model.producer = len(jobs)
    results = list(run_in_order(s, model, jobs, words))
    assert all(r.status == Status.OK for _, r in results)
    for job, result in results:
        s.wr("q", queue, "Q_DOORBELL", job.index + 1)
        s.cmd("wait_records", queue, job.index + 1, 200000)
        check_results(s, job, result)
    measured = jobs[-1].index
    label = "decaps768" + ("_slot" if slot is not None else "")
    s.cmd("latency", label, queue, measured, 11000)


def test_throughput(s, test):
    """Every queue backlogged with ML-KEM-768 Encaps on a 100-cycle memory. All jobs take
    the same m, so their outputs do not depend on the order of their DRBG runs."""
    start(s, test, FIXED_TIMING, interleave=False)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    per_queue = 3
    m_words = drbg_for(test, 4)
    words = m_words * (NUM_QUEUES * per_queue)
    s.cmd("drbg_load", len(words), s.word_file("drbg", words))
    ek, _ = keygen_pair(768, "fixed")
    rings = {}
    jobs = []
    for queue in range(NUM_QUEUES):
        rings[queue] = ring_for(queue, 2)
        setup_queue(s, queue, rings[queue])
        for index in range(per_queue):
            jobs.append(encaps_job(s, memory, queue, index, len(jobs), 768, ek, rings[queue],
                                   0x7000 + len(jobs)))
    record_lines(s, jobs, memory, keystore, rings)
    for queue in rings:
        s.wr("q", queue, "Q_DOORBELL", per_queue)
    for queue in rings:
        s.cmd("wait_records", queue, per_queue, 1000000)
    key, c = mlkem.encaps_internal(mlkem.ML_KEM_768, ek, engine.drbg_bytes(m_words))
    for job in jobs:
        s.cmd("check_mem", f"{job.desc.addr1:x}", f"{len(c):x}", s.byte_file(f"q{job.queue}_i{job.index}_c", c))
        s.cmd("check_mem", f"{job.desc.addr2:x}", "20", s.byte_file(f"q{job.queue}_i{job.index}_K", key))
    s.cmd("drbg_taken", len(words), len(words))
    s.cmd("throughput", "encaps768", 8, 5500)


def test_force_disable(s, test):
    """P_FORCE_DISABLE aborts a queue's running job and stops it, and clearing it resumes the queue."""
    start(s, test)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    queue = 9
    ring = ring_for(queue, 2)
    setup_queue(s, queue, ring)
    ek, dk = keygen_pair(768, "fixed")
    c = ciphertext(768, ek, "force")
    first = decaps_job(s, memory, queue, 0, 0, 768, dk, c, ring, 0xF00)
    second = decaps_job(s, memory, queue, 1, 1, 768, dk, c, ring, 0xF01)
    s.cmd("record", queue, 0, f"{first.desc.tag:x}", int(Status.ABORTED), ring.phase(0), 1)
    s.wr("q", queue, "Q_DOORBELL", 1)
    s.poll("q", queue, "Q_HEAD", 1, 0x1FFF, 5000)
    s.cmd("wait", 1000)
    s.wr("p", 0, "P_FORCE_DISABLE", 1 << queue, prot="priv")
    s.cmd("wait_records", queue, 1, 20000)
    s.poll("q", queue, "Q_STATUS", engine.queue_status(False, False, False, True), 0xF, 5000)
    s.note("a doorbell while force-disabled fetches nothing")
    s.wr("q", queue, "Q_DOORBELL", 2)
    s.cmd("wait", 2000)
    s.rd("q", queue, "Q_HEAD", 1)
    model = engine.QueueModel(queue, ring, memory, keystore, NUM_KEY_SLOTS)
    model.head = model.cpl_index = 1
    model.producer = 2
    results = list(run_in_order(s, model, [second], []))
    s.wr("p", 0, "P_FORCE_DISABLE", 0, prot="priv")
    s.cmd("wait_records", queue, 2, 200000)
    for job, result in results:
        check_results(s, job, result)
    s.rd("q", queue, "Q_STATUS", engine.queue_status(True, False, False, False), mask=0xF)


def test_fence(s, test):
    """A fenced Encaps reads the ek that the KeyGen ahead of it in its ring wrote."""
    start(s, test)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    queue = 1
    ring = ring_for(queue, 2)
    setup_queue(s, queue, ring)
    words = drbg_for(test, 12)
    s.cmd("drbg_load", len(words), s.word_file("drbg", words))
    keygen = keygen_job(s, memory, queue, 0, 0, 1024, ring, 0xFE0)
    params = engine.PSET_PARAMS[Pset.ML_KEM_1024]
    _, a1, a2 = buffer_addresses(queue, 1, params)
    desc = Descriptor(Opcode.ENCAPS, Pset.ML_KEM_1024, fence=True, tag=0xFE1, addr0=keygen.desc.addr0,
                      addr1=a1, addr2=a2)
    encaps = Job(queue, 1, desc, 1)
    memory.write(ring.desc_address(1), desc.encode())
    place_descriptor(s, ring, 1, desc)
    s.cmd("region", queue, f"{desc.addr0:x}", f"{params.ek_bytes:x}", "in")
    for address, length in ((a1, params.ct_bytes), (a2, 32)):
        s.cmd("region", queue, f"{address:x}", f"{length:x}", "out")
        s.cmd("fill", f"{address:x}", f"{length:x}", f"{FILL:x}")
    model = engine.QueueModel(queue, ring, memory, keystore, NUM_KEY_SLOTS)
    model.producer = 2
    results = list(run_in_order(s, model, [keygen, encaps], words))
    s.wr("q", queue, "Q_DOORBELL", 2)
    s.cmd("wait_records", queue, 2, 300000)
    for job, result in results:
        check_results(s, job, result)
    s.cmd("drbg_taken", 12, 12)


def test_keygen_drbg_stall(s, test):
    """KeyGen with DRBG stalls before and between words, then one with random stalls."""
    start(s, test)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    queue = 2
    ring = ring_for(queue, 2)
    setup_queue(s, queue, ring)
    words = drbg_for(test, 16)
    jobs = [keygen_job(s, memory, queue, 0, 0, 768, ring, 0x57A0),
            keygen_job(s, memory, queue, 1, 1, 1024, ring, 0x57A1)]
    model = engine.QueueModel(queue, ring, memory, keystore, NUM_KEY_SLOTS)
    model.producer = 2
    results = list(run_in_order(s, model, jobs, words))
    s.note("fixed stalls: 500 cycles before the first word and 400 between words")
    s.cmd("drbg_stall", 1, 500, 400)
    s.cmd("drbg_load", 8, s.word_file("drbg_a", words[:8]))
    s.wr("q", queue, "Q_DOORBELL", 1)
    s.cmd("wait_records", queue, 1, 200000)
    check_results(s, *results[0])
    s.cmd("drbg_taken", 8, 8)
    s.note("random stalls of 50 to 900 cycles before every word")
    s.cmd("drbg_stall", 2, 50, 900)
    s.cmd("drbg_load", 8, s.word_file("drbg_b", words[8:]))
    s.wr("q", queue, "Q_DOORBELL", 2)
    s.cmd("wait_records", queue, 2, 200000)
    check_results(s, *results[1])
    s.cmd("drbg_taken", 8, 8)


def test_ring_order(s, test):
    """A short KeyGen behind a long Decaps of its queue ends first and keeps its record until the Decaps record."""
    start(s, test)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    queue = 13
    ring = ring_for(queue, 2)
    setup_queue(s, queue, ring)
    ek, dk = keygen_pair(1024, "worst")
    c = ciphertext(1024, ek, "order")
    words = drbg_for(test, 8)
    s.cmd("drbg_load", len(words), s.word_file("drbg", words))
    jobs = [decaps_job(s, memory, queue, 0, 0, 1024, dk, c, ring, 0x0D0),
            keygen_job(s, memory, queue, 1, 1, 512, ring, 0x0D1),
            decaps_job(s, memory, queue, 2, 2, 1024, dk, flip_bit(c, 1000), ring, 0x0D2)]
    model = engine.QueueModel(queue, ring, memory, keystore, NUM_KEY_SLOTS)
    model.producer = 3
    results = list(run_in_order(s, model, jobs, words))
    s.wr("q", queue, "Q_DOORBELL", 3)
    s.cmd("wait_records", queue, 3, 300000)
    for job, result in results:
        check_results(s, job, result)


def test_queues_all(s, test):
    """One Encaps-512 on every queue of the build at once. Each queue has its own ek and every
    job takes the same m, so the outputs do not depend on the order of the DRBG runs."""
    start(s, test)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    s.rd("p", 0, "P_PARAMS", params_value(), mask=0x1FF3F, prot="priv")
    m_words = drbg_for(test, 4)
    words = m_words * NUM_QUEUES
    s.cmd("drbg_load", len(words), s.word_file("drbg", words))
    rings = {}
    jobs = []
    keys = {}
    for queue in range(NUM_QUEUES):
        rings[queue] = ring_for(queue, 1)
        setup_queue(s, queue, rings[queue])
        s.wr("q", queue, "Q_IRQ_ENABLE", 1)
        keys[queue], _ = keygen_pair(512, f"queue {queue}")
        jobs.append(encaps_job(s, memory, queue, 0, 0, 512, keys[queue], rings[queue], 0xA110 + queue))
    record_lines(s, jobs, memory, keystore, rings)
    for queue in rings:
        s.wr("q", queue, "Q_DOORBELL", 1)
    for queue in rings:
        s.cmd("wait_records", queue, 1, 1000000)
    m = engine.drbg_bytes(m_words)
    for job in jobs:
        key, c = mlkem.encaps_internal(mlkem.ML_KEM_512, keys[job.queue], m)
        s.cmd("check_mem", f"{job.desc.addr1:x}", f"{len(c):x}", s.byte_file(f"q{job.queue}_c", c))
        s.cmd("check_mem", f"{job.desc.addr2:x}", "20", s.byte_file(f"q{job.queue}_K", key))
    s.cmd("drbg_taken", len(words), len(words))
    for queue in rings:
        s.rd("q", queue, "Q_CPL_INDEX", 1)
        s.rd("q", queue, "Q_IRQ_STATUS", 1, mask=0x3)
    every = (1 << NUM_QUEUES) - 1
    s.cmd("irq", f"{every:x}", f"{every:x}")


def test_slot_last(s, test):
    """KeyGen-768 to the build's highest key slot, then Decaps-768 from it with a valid and a
    tampered ciphertext, and the slot number one past the build refused where a field holds it."""
    start(s, test)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    queue, slot = min(12, NUM_QUEUES - 1), NUM_KEY_SLOTS - 1
    ring = ring_for(queue, 3)
    setup_queue(s, queue, ring)
    s.rd("p", 0, "P_PARAMS", params_value(), mask=0x1FF3F, prot="priv")
    s.rd("p", 0, "P_SLOT_INFO", keystore.info(slot), arg=slot, prot="priv")
    s.raw_rd(PRIV_PAGE + 0x400 + 4 * NUM_KEY_SLOTS, 0, prot="priv", resp=SLVERR)
    if NUM_KEY_SLOTS < 128:
        s.wr("p", 0, "P_SLOT_CMD", engine.slot_command(NUM_KEY_SLOTS, queue, True), prot="priv", resp=SLVERR)
    bind_slot(s, keystore, slot, queue)
    words = drbg_for(test, 8)
    s.cmd("drbg_load", len(words), s.word_file("drbg", words))
    seed = engine.drbg_bytes(words)
    ek, _ = mlkem.keygen_internal(mlkem.ML_KEM_768, seed[:32], seed[32:])
    c = ciphertext(768, ek, "last slot")
    jobs = [
        keygen_job(s, memory, queue, 0, 0, 768, ring, 0x1A50, key_slot=slot),
        decaps_job(s, memory, queue, 1, 1, 768, None, c, ring, 0x1A51, key_slot=slot),
        decaps_job(s, memory, queue, 2, 2, 768, None, flip_bit(c, 77), ring, 0x1A52, key_slot=slot),
    ]
    if NUM_KEY_SLOTS < 128:
        jobs.append(decaps_job(s, memory, queue, 3, 3, 768, None, c, ring, 0x1A53, key_slot=NUM_KEY_SLOTS,
                               regions=False))
    model = engine.QueueModel(queue, ring, memory, keystore, NUM_KEY_SLOTS)
    model.producer = len(jobs)
    results = list(run_in_order(s, model, jobs, words))
    assert [r.status for _, r in results] == [Status.OK] * 3 + [Status.DESC_INVALID] * (len(jobs) - 3)
    s.wr("q", queue, "Q_DOORBELL", len(jobs))
    s.cmd("wait_records", queue, len(jobs), 400000)
    for job, result in results:
        check_results(s, job, result)
    s.cmd("drbg_taken", 8, 8)
    s.rd("p", 0, "P_SLOT_INFO", keystore.info(slot), arg=slot, prot="priv")


# queues kept backlogged with Encaps-512 jobs while another queue becomes active
START_OTHERS = (0, 2, 3, 5, 6, 8, 10)
START_JOBS = 8


def start_bound_backlog(s, test, memory, keystore, blocks):
    """Equal weights, the queues of START_OTHERS each with a full ring of Encaps-512 jobs. Every
    DRBG run takes the same four words m, so that outputs do not depend on the order of the runs,
    and a KeyGen takes m twice. Returns the rings, the jobs and m."""
    m_words = drbg_for(test, 4)
    words = m_words * (len(START_OTHERS) * START_JOBS + blocks)
    s.cmd("drbg_load", len(words), s.word_file("drbg", words))
    ek, _ = keygen_pair(512, "fixed")
    rings = {}
    jobs = []
    for queue in START_OTHERS:
        rings[queue] = ring_for(queue, 3)
        setup_queue(s, queue, rings[queue])
        for index in range(START_JOBS):
            jobs.append(encaps_job(s, memory, queue, index, index, 512, ek, rings[queue], 0x5B00 + len(jobs)))
    record_lines(s, jobs, memory, keystore, rings)
    return rings, jobs, m_words, ek


def start_bound_finish(s, rings, jobs, m_words, ek, taken):
    for queue in START_OTHERS:
        s.cmd("wait_records", queue, START_JOBS, 1000000)
    key, c = mlkem.encaps_internal(mlkem.ML_KEM_512, ek, engine.drbg_bytes(m_words))
    for job in jobs:
        s.cmd("check_mem", f"{job.desc.addr1:x}", f"{len(c):x}", s.byte_file(f"q{job.queue}_i{job.index}_c", c))
        s.cmd("check_mem", f"{job.desc.addr2:x}", "20", s.byte_file(f"q{job.queue}_i{job.index}_K", key))
    s.cmd("drbg_taken", taken, taken)


def start_bound_trial(s, queue, index, delay):
    s.cmd("wait", delay)
    s.cmd("mark")
    s.wr("q", queue, "Q_DOORBELL", index + 1)
    s.cmd("wait_records", queue, index + 1, 200000)
    s.cmd("start_bound", queue, 1, *START_OTHERS)


def test_start_bound(s, test):
    """Equal weights: queues in turn become active with one Encaps-512 while the others are
    backlogged, and each starts after at most one job of each other queue. The last two come with
    the largest quantum, which keeps the other queues out of debt, so that only the grant order
    holds the bound."""
    start(s, test, FIXED_TIMING, interleave=False)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    newcomers = (1, 7, 11, 4, 12)
    rings, jobs, m_words, ek = start_bound_backlog(s, test, memory, keystore, len(newcomers))
    newcomer_jobs = []
    for queue in newcomers:
        rings[queue] = ring_for(queue, 1)
        setup_queue(s, queue, rings[queue])
        newcomer_jobs.append(encaps_job(s, memory, queue, 0, 0, 512, ek, rings[queue], 0x5BA0 + queue))
    record_lines(s, newcomer_jobs, memory, keystore, rings)
    for queue in START_OTHERS:
        s.wr("q", queue, "Q_DOORBELL", START_JOBS)
    # the doorbells land at different points of the other queues' jobs
    for queue, delay in zip(newcomers, (4000, 1100, 2300, 700, 1900)):
        if queue == newcomers[3]:
            s.wr("p", 0, "P_QUANTUM", 0xFFFF, prot="priv")
        s.cmd("in_debt", queue, 0)
        start_bound_trial(s, queue, 0, delay)
    start_bound_finish(s, rings, jobs + newcomer_jobs, m_words, ek, 4 * (len(jobs) + len(newcomers)))


def test_start_bound_debt(s, test):
    """A queue whose KeyGen-1024 to a slot and Decaps-1024 from it left it in debt becomes active
    again, three times, and its first-job pass starts it after at most one job of each other queue."""
    start(s, test, FIXED_TIMING, interleave=False)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    queue, slot = 7, 40
    rings, jobs, m_words, ek = start_bound_backlog(s, test, memory, keystore, 4)
    ring = rings[queue] = ring_for(queue, 3)
    setup_queue(s, queue, ring)
    bind_slot(s, keystore, slot, queue)
    seed = engine.drbg_bytes(m_words) * 2
    slot_ek, _ = mlkem.keygen_internal(mlkem.ML_KEM_1024, seed[:32], seed[32:])
    c = ciphertext(1024, slot_ek, "debt")
    own = [
        keygen_job(s, memory, queue, 0, 0, 1024, ring, 0xDEB0, key_slot=slot),
        decaps_job(s, memory, queue, 1, 1, 1024, None, c, ring, 0xDEB1, key_slot=slot),
        encaps_job(s, memory, queue, 2, 2, 512, ek, ring, 0xDEB2),
        decaps_job(s, memory, queue, 3, 3, 1024, None, flip_bit(c, 9), ring, 0xDEB3, key_slot=slot),
        encaps_job(s, memory, queue, 4, 4, 512, ek, ring, 0xDEB4),
    ]
    model = engine.QueueModel(queue, ring, memory, keystore, NUM_KEY_SLOTS)
    model.producer = len(own)
    results = list(run_in_order(s, model, own, m_words * 4))
    assert all(r.status == Status.OK for _, r in results)
    for other in START_OTHERS:
        s.wr("q", other, "Q_DOORBELL", START_JOBS)
    s.wr("q", queue, "Q_DOORBELL", 2)
    s.cmd("wait_records", queue, 2, 300000)
    for index, delay in ((2, 0), (3, 1100), (4, 2300)):
        s.cmd("in_debt", queue, 1)
        start_bound_trial(s, queue, index, delay)
    for job, result in results:
        check_results(s, job, result)
    start_bound_finish(s, rings, jobs, m_words, ek, 4 * (len(jobs) + 4))


TESTS = {
    "encaps768": lambda s, t: test_encaps(s, t, 768),
    "encaps512": lambda s, t: test_encaps(s, t, 512),
    "encaps1024": lambda s, t: test_encaps(s, t, 1024, key="worst"),
    "encaps_two_queues": test_encaps_two_queues,
    "encaps_ek_invalid": test_encaps_ek_invalid,
    "encaps_drbg_stall": test_drbg_stall,
    "reset_mid_traffic": test_reset_mid_traffic,
    "latency_encaps768": lambda s, t: test_encaps(s, t, 768, timing=FIXED_TIMING, interleave=False,
                                                  latency=8000),
    "reg_access": test_reg_access,
    "desc_invalid": test_desc_invalid,
    "keygen": test_keygen,
    "keygen_slot": test_keygen_slot,
    "decaps": test_decaps,
    "decaps_checks": test_decaps_checks,
    "slot_refused": test_slot_refused,
    "slot_rebind": test_slot_rebind,
    "bus_error": test_bus_error,
    "halt_record": test_halt_record,
    "halt_fetch": test_halt_fetch,
    "disable": test_disable,
    "force_disable": test_force_disable,
    "fence": test_fence,
    "keygen_drbg_stall": test_keygen_drbg_stall,
    "ring_order": test_ring_order,
    "latency_decaps768": lambda s, t: test_latency_decaps(s, t, None),
    "latency_decaps768_slot": lambda s, t: test_latency_decaps(s, t, 40),
    "throughput_encaps768": test_throughput,
    "queues_all": test_queues_all,
    "slot_last": test_slot_last,
    "start_bound": test_start_bound,
    "start_bound_debt": test_start_bound_debt,
}


# long runs of make perf


def drbg_load_chunks(s, words, stem):
    """Load DRBG words in chunks that the testbench buffer takes. Returns the size of the last
    chunk, from which the testbench counts the words taken."""
    chunk = 1024
    last = 0
    for first in range(0, len(words), chunk):
        part = words[first : first + chunk]
        s.cmd("drbg_load", len(part), s.word_file(f"{stem}{first // chunk}", part))
        last = len(part)
    return last


def test_throughput_sustained(s, test, per_queue=20):
    """Every queue backlogged with ML-KEM-768 Encaps on a 100-cycle memory, long enough to give
    the spacing of records after the first one. All jobs take the same m."""
    start(s, test, FIXED_TIMING, interleave=False)
    s.cmd("watchdog", 20000000)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    m_words = drbg_for(test, 4)
    words = m_words * (NUM_QUEUES * per_queue)
    last_chunk = drbg_load_chunks(s, words, "drbg")
    ek, _ = keygen_pair(768, "fixed")
    key, c = mlkem.encaps_internal(mlkem.ML_KEM_768, ek, engine.drbg_bytes(m_words))
    s.cmd("blob", "c", f"{len(c):x}", s.byte_file("c", c))
    s.cmd("blob", "K", "20", s.byte_file("K", key))
    log2 = max(1, (per_queue - 1).bit_length())
    rings = {}
    jobs = []
    for queue in range(NUM_QUEUES):
        rings[queue] = ring_for(queue, log2)
        setup_queue(s, queue, rings[queue])
        for index in range(per_queue):
            job = encaps_job(s, memory, queue, index, len(jobs), 768, ek, rings[queue], 0x7000 + len(jobs))
            s.cmd("out", queue, index, f"{job.desc.addr1:x}", "c", f"{FILL:x}")
            s.cmd("out", queue, index, f"{job.desc.addr2:x}", "K", f"{FILL:x}")
            jobs.append(job)
    record_lines(s, jobs, memory, keystore, rings)
    for queue in rings:
        s.wr("q", queue, "Q_DOORBELL", per_queue)
    for queue in rings:
        s.cmd("wait_records", queue, per_queue, 20000000)
    s.cmd("drbg_taken", last_chunk, last_chunk)
    s.cmd("throughput", "encaps768", 0, 5500)


# queue weights of the fairness run: 1 to 8 twice
def fairness_weight(queue):
    return queue % 8 + 1


# operation, parameter set and key source of the fairness run's jobs, taken in turn by each queue
FAIRNESS_KINDS = [
    (Opcode.KEYGEN, 512, False), (Opcode.ENCAPS, 768, False), (Opcode.DECAPS, 1024, True),
    (Opcode.KEYGEN, 768, True), (Opcode.ENCAPS, 1024, False), (Opcode.DECAPS, 512, False),
    (Opcode.KEYGEN, 1024, False), (Opcode.ENCAPS, 512, False), (Opcode.DECAPS, 768, True),
    (Opcode.KEYGEN, 512, True), (Opcode.DECAPS, 1024, False), (Opcode.KEYGEN, 768, False),
    (Opcode.DECAPS, 512, True), (Opcode.KEYGEN, 1024, True), (Opcode.DECAPS, 768, False),
]
FAIRNESS_POOL = 4
FAIRNESS_INPUTS = 0x80_0000


def fairness_inputs(queue, size):
    """Addresses of a queue's read-only inputs of one parameter set: ek, dk, valid and tampered c."""
    base = BUFFER_AREA + queue * BUFFER_STRIDE + FAIRNESS_INPUTS + {512: 0, 768: 1, 1024: 2}[size] * 0x4000
    return {"ek": base, "dk": base + 0x800, "c0": base + 0x1800, "c1": base + 0x2000}


def fairness_outputs(queue, pool):
    """Output buffers of one of a queue's pool entries. A pool entry is used again only after the
    record of its last job, when the testbench has checked and refilled it."""
    base = BUFFER_AREA + queue * BUFFER_STRIDE + pool * 0x4000 + 0xFD0
    return base, base + 0x800


def fairness_descriptor(queue, index, kind, variant):
    opcode, size, in_slot = kind
    pset = PSET_BY_SIZE[size]
    inputs = fairness_inputs(queue, size)
    out0, out1 = fairness_outputs(queue, index % FAIRNESS_POOL)
    tag = 0xFA00_0000 | queue << 16 | index
    if opcode == Opcode.KEYGEN:
        desc = Descriptor(opcode, pset, tag=tag, addr0=out0, addr1=0 if in_slot else out1)
    elif opcode == Opcode.ENCAPS:
        desc = Descriptor(opcode, pset, tag=tag, addr0=inputs["ek"], addr1=out0, addr2=out1)
    else:
        desc = Descriptor(opcode, pset, tag=tag, addr0=0 if in_slot else inputs["dk"],
                          addr1=inputs[f"c{variant}"], addr2=out0)
    if in_slot:
        desc.key_slot, desc.slot = True, queue
    return desc


def test_fairness(s, test, records=3200, window=1000, margin=1.5):
    """16 backlogged queues with weights 1 to 8 twice and every operation, parameter set and key
    source, measured on the records as the specification's Scheduling section defines it. Every
    DRBG run takes the same words, so that d = z for every KeyGen, and every slot holds the same
    seed, which makes each job's outputs independent of the order of the runs."""
    start(s, test, FIXED_TIMING, interleave=False)
    s.cmd("watchdog", 200000000)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    queues = range(NUM_QUEUES)
    weight_sum = sum(fairness_weight(q) for q in queues)
    counts = {q: int(fairness_weight(q) * records * margin / weight_sum) + 8 for q in queues}
    base_words = drbg_for(test, 4)
    seed = engine.drbg_bytes(base_words)

    # expected outputs of each kind, from the model
    model_keys = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    model_keys.bind(0, 0)
    model_keys.check(0, 0, need_full=False)
    assert model_keys.commit(0, 0, model_keys.slots[0].generation, seed + seed) == Status.OK
    model_memory = engine.Memory()
    for size in (512, 768, 1024):
        params = engine.PSET_PARAMS[PSET_BY_SIZE[size]]
        ek, dk = mlkem.keygen_internal(params, seed, seed)
        c = ciphertext(size, ek, "fairness")
        for queue in list(queues) + [None]:
            inputs = fairness_inputs(0 if queue is None else queue, size)
            data = {"ek": ek, "dk": dk, "c0": c, "c1": flip_bit(c, 8 * len(c) // 2 + 3)}
            for name, address in inputs.items():
                if queue is None:
                    model_memory.write(address, data[name])
                    continue
                memory.write(address, data[name])
                s.cmd("load", f"{address:x}", f"{len(data[name]):x}",
                      s.byte_file(f"q{queue}_{size}_{name}", data[name]))
                s.cmd("region", queue, f"{address:x}", f"{len(data[name]):x}", "in")
    blobs = {}
    for kind in FAIRNESS_KINDS:
        for variant in (0, 1) if kind[0] == Opcode.DECAPS else (0,):
            desc = fairness_descriptor(0, 0, kind, variant)
            words = iter([seed, seed])
            result = engine.run_job(desc, 0, model_memory, model_keys, lambda n: b"".join(
                next(words) for _ in range(n // 32)), NUM_KEY_SLOTS)
            assert result.status == Status.OK and not result.refused, (kind, result.status)
            names = {}
            for name, data in result.outputs.items():
                label = f"{kind[0].name.lower()}{kind[1]}{'s' if kind[2] else 'm'}{variant}_{name}"
                s.cmd("blob", label, f"{len(data):x}", s.byte_file(label, data))
                names[name] = label
            blobs[kind, variant] = names

    # queues, slots, weights and rings
    for queue in queues:
        ring = ring_for(queue, max(1, (counts[queue] - 1).bit_length()))
        setup_queue(s, queue, ring)
        bind_slot(s, keystore, queue, queue)
        s.wr("p", 0, "P_WEIGHT", fairness_weight(queue), arg=queue, prot="priv")
        for pool in range(FAIRNESS_POOL):
            for address, length in zip(fairness_outputs(queue, pool), (0x800, 0xC70)):
                s.cmd("region", queue, f"{address:x}", f"{length:x}", "out")
                s.cmd("fill", f"{address:x}", f"{length:x}", f"{FILL:x}")
        image = b""
        demand = 0
        for index in range(counts[queue]):
            # the first job fills the queue's slot
            kind = (Opcode.KEYGEN, (512, 768, 1024)[queue % 3], True) if index == 0 else \
                FAIRNESS_KINDS[(queue + index) % len(FAIRNESS_KINDS)]
            variant = index % 2 if kind[0] == Opcode.DECAPS else 0
            desc = fairness_descriptor(queue, index, kind, variant)
            image += desc.encode()
            demand += engine.drbg_demand(desc) // 8
            s.cmd("record", queue, index, f"{desc.tag:x}", int(Status.OK), ring.phase(index), 1)
            for buffer in engine.buffer_plan(desc):
                if buffer.output:
                    s.cmd("out", queue, index, f"{getattr(desc, buffer.field):x}",
                          blobs[kind, variant][buffer.name], f"{FILL:x}")
        for first in range(0, len(image), 16384):
            part = image[first : first + 16384]
            s.cmd("load", f"{ring.desc_address(first // 64):x}", f"{len(part):x}",
                  s.byte_file(f"q{queue}_ring{first // 16384}", part))
        counts[queue] = (counts[queue], demand)
    total_demand = sum(demand for _, demand in counts.values())
    drbg_load_chunks(s, base_words * (total_demand // 4), "drbg")
    for queue in queues:
        s.wr("q", queue, "Q_DOORBELL", counts[queue][0])
    s.cmd("wait_total", records, 200000000)
    s.cmd("fairness", records, window, 50000,
          *(f"{q}:{fairness_weight(q)}:{counts[q][0] - 1}" for q in queues))


# constant time at the ports: jobs one at a time on an idle engine with fixed memory and DRBG timing


CT_QUEUE = 6
CT_IDLE = 1500


def matrix_blocks(size, d):
    """SHAKE128 blocks that SampleNTT takes for each entry of the matrix of KeyGen seed d."""
    params = engine.PSET_PARAMS[PSET_BY_SIZE[size]]
    rho, _ = mlkem.hash_g(d + bytes([params.k]))
    return [mlkem.sample_ntt(mlkem.matrix_seed(rho, i, j)).blocks
            for i in range(params.k) for j in range(params.k)]


def matrix_triples(size, d):
    params = engine.PSET_PARAMS[PSET_BY_SIZE[size]]
    rho, _ = mlkem.hash_g(d + bytes([params.k]))
    return sum(mlkem.sample_ntt(mlkem.matrix_seed(rho, i, j)).triples
               for i in range(params.k) for j in range(params.k))


def seeds_with_blocks(size, label, count):
    """count KeyGen seeds d whose matrices take the same SHAKE128 blocks entry by entry, that of the
    first seed tried, found with the model."""
    found = []
    profile = None
    number = 0
    while len(found) < count:
        d = fixed_seed(f"{label} d {size} {number}")
        number += 1
        blocks = matrix_blocks(size, d)
        if profile is None:
            profile = blocks
        if blocks == profile:
            found.append(d)
    return found, profile


def ct_run(s, memory, keystore, ring, jobs, groups, words):
    """Ring each job's doorbell alone and count it once its record is in, then compare the
    counts of each group."""
    if words:
        s.cmd("drbg_load", len(words), s.word_file("drbg", words))
    model = engine.QueueModel(CT_QUEUE, ring, memory, keystore, NUM_KEY_SLOTS)
    model.producer = len(jobs)
    results = list(run_in_order(s, model, jobs, words))
    assert all(r.status == Status.OK for _, r in results)
    for (job, result), (group, label) in zip(results, groups):
        s.wr("q", job.queue, "Q_DOORBELL", job.index + 1)
        s.cmd("wait_records", job.queue, job.index + 1, 400000)
        check_results(s, job, result)
        s.cmd("ct_count", group, label, job.queue, job.index)
        s.cmd("wait", CT_IDLE)
    if words:
        s.cmd("drbg_taken", len(words), len(words))
    s.cmd("ct_check")


def ct_setup(s, test):
    start(s, test, FIXED_TIMING, interleave=False)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    ring = ring_for(CT_QUEUE, 6)
    setup_queue(s, CT_QUEUE, ring)
    return memory, keystore, ring


def ct_tampered(c):
    """The ciphertext with one bit flipped in its first, a middle and its last byte."""
    middle = len(c) // 2
    return [("first", flip_bit(c, 3)), ("middle", flip_bit(c, 8 * middle + 6)),
            ("last", flip_bit(c, 8 * len(c) - 1))]


def test_ct_decaps(s, test):
    """Decaps with a key in memory: valid and tampered ciphertexts, another valid ciphertext, and
    dk with another z, or another secret s and z, under the same ek, so the same rho."""
    memory, keystore, ring = ct_setup(s, test)
    jobs, groups = [], []
    for size in (512, 768, 1024):
        params = engine.PSET_PARAMS[PSET_BY_SIZE[size]]
        group = f"decaps{size}_memory"
        ek, dk = keygen_pair(size, "fixed")
        c = ciphertext(size, ek, "constant time a")
        other_z = dk[:-32] + fixed_seed(f"ct other z {size}")
        secret = hashlib.shake_256(f"ct other s {size}".encode()).digest(384 * params.k)
        other_s = secret + dk[384 * params.k : -32] + fixed_seed(f"ct other z {size}")
        cases = [("valid", dk, c)] + [(f"flip_{where}", dk, bad) for where, bad in ct_tampered(c)]
        cases += [("other_c", dk, ciphertext(size, ek, "constant time b")),
                  ("other_z", other_z, c), ("other_s_z", other_s, c)]
        for label, key, text in cases:
            number = len(jobs)
            jobs.append(decaps_job(s, memory, CT_QUEUE, number, number, size, key, text, ring, 0xC700 + number))
            groups.append((group, label))
    ct_run(s, memory, keystore, ring, jobs, groups, [])


def test_ct_decaps_slot(s, test):
    """Decaps from a slot: valid and tampered ciphertexts and another valid one, then the same
    after a KeyGen that keeps d, so rho, and changes z. The KeyGens to the slot are compared too."""
    memory, keystore, ring = ct_setup(s, test)
    slot = 27
    bind_slot(s, keystore, slot, CT_QUEUE)
    jobs, groups, words = [], [], []
    for size in (512, 768, 1024):
        params = engine.PSET_PARAMS[PSET_BY_SIZE[size]]
        d = fixed_seed(f"ct slot d {size}")
        for turn in range(2):
            z = fixed_seed(f"ct slot z {size} {turn}")
            words += engine.drbg_words(d + z)
            ek, _ = mlkem.keygen_internal(params, d, z)
            number = len(jobs)
            jobs.append(keygen_job(s, memory, CT_QUEUE, number, number, size, ring, 0xC800 + number,
                                   key_slot=slot))
            groups.append((f"keygen{size}_slot", f"z{turn}"))
            c = ciphertext(size, ek, "constant time slot a")
            cases = [("valid", c)] + [(f"flip_{where}", bad) for where, bad in ct_tampered(c)]
            if turn == 0:
                cases.append(("other_c", ciphertext(size, ek, "constant time slot b")))
            for label, text in cases:
                number = len(jobs)
                jobs.append(decaps_job(s, memory, CT_QUEUE, number, number, size, None, text, ring,
                                       0xC800 + number, key_slot=slot))
                groups.append((f"decaps{size}_slot", f"z{turn}_{label}"))
    ct_run(s, memory, keystore, ring, jobs, groups, words)


def test_ct_keygen(s, test):
    """KeyGen to memory with one d and three z, and with two more d whose matrices take the same
    SHAKE128 blocks entry by entry."""
    memory, keystore, ring = ct_setup(s, test)
    jobs, groups, words = [], [], []
    for size in (512, 768, 1024):
        seeds, profile = seeds_with_blocks(size, "ct keygen", 3)
        s.note(f"keygen{size}: every d takes SHAKE128 blocks {''.join(map(str, profile))} by matrix entry")
        for number, d in enumerate(seeds):
            s.note(f"keygen{size}: d{number} takes {matrix_triples(size, d)} 3-byte groups in all")
        plan = [(0, 0), (0, 1), (0, 2), (1, 0), (2, 3)]
        for d_number, z_number in plan:
            z = fixed_seed(f"ct keygen z {size} {z_number}")
            words += engine.drbg_words(seeds[d_number] + z)
            number = len(jobs)
            jobs.append(keygen_job(s, memory, CT_QUEUE, number, number, size, ring, 0xC900 + number))
            groups.append((f"keygen{size}_memory", f"d{d_number}_z{z_number}"))
    ct_run(s, memory, keystore, ring, jobs, groups, words)


def test_ct_encaps(s, test):
    """Encaps with one ek and four m."""
    memory, keystore, ring = ct_setup(s, test)
    jobs, groups, words = [], [], []
    for size in (512, 768, 1024):
        ek, _ = keygen_pair(size, "fixed")
        for turn in range(4):
            words += engine.drbg_words(fixed_seed(f"ct encaps m {size} {turn}"))
            number = len(jobs)
            jobs.append(encaps_job(s, memory, CT_QUEUE, number, number, size, ek, ring, 0xCA00 + number))
            groups.append((f"encaps{size}", f"m{turn}"))
    ct_run(s, memory, keystore, ring, jobs, groups, words)


def test_ct_encaps_ek(s, test):
    """Encaps with one m and three ek whose matrices take the same SHAKE128 blocks entry by entry.
    The ek is public, so only those blocks may change the count."""
    memory, keystore, ring = ct_setup(s, test)
    jobs, groups, words = [], [], []
    for size in (512, 768, 1024):
        params = engine.PSET_PARAMS[PSET_BY_SIZE[size]]
        seeds, profile = seeds_with_blocks(size, "ct keygen", 3)
        s.note(f"encaps{size}: every ek takes SHAKE128 blocks {''.join(map(str, profile))} by matrix entry")
        for turn, d in enumerate(seeds):
            ek, _ = mlkem.keygen_internal(params, d, fixed_seed(f"ct keygen z {size} 0"))
            words += engine.drbg_words(fixed_seed(f"ct encaps m {size} 0"))
            number = len(jobs)
            jobs.append(encaps_job(s, memory, CT_QUEUE, number, number, size, ek, ring, 0xCB00 + number))
            groups.append((f"encaps{size}_ek", f"d{turn}"))
    ct_run(s, memory, keystore, ring, jobs, groups, words)


# Q_HEAD and the doorbell while the head descriptor is fetched or waits for a job context


def head_busy_contexts(s, memory, keystore, rings, hold):
    """Queues 1 and 2 each start a Decaps-1024 whose ciphertext reads are held back by `hold`
    cycles, so both job contexts stay busy. Returns the jobs and their model results."""
    ek, dk = keygen_pair(1024, "worst")
    c = ciphertext(1024, ek, "head")
    results = []
    for queue in (1, 2):
        rings[queue] = ring_for(queue, 2)
        setup_queue(s, queue, rings[queue])
        job = decaps_job(s, memory, queue, 0, 0, 1024, dk, c, rings[queue], 0x4EA0 + queue)
        s.cmd("delay", f"{job.desc.addr1:x}", f"{job.desc.addr1 + len(c):x}", hold)
        model = engine.QueueModel(queue, rings[queue], memory, keystore, NUM_KEY_SLOTS)
        model.producer = 1
        results += list(run_in_order(s, model, [job], []))
    for queue in (1, 2):
        s.wr("q", queue, "Q_DOORBELL", 1)
    for queue in (1, 2):
        s.poll("q", queue, "Q_HEAD", 1, 0x1FFF, 5000)
    return results


def head_waiting_job(s, memory, keystore, rings, queue, tag):
    ring = rings[queue] = ring_for(queue, 2)
    setup_queue(s, queue, ring)
    ek, dk = keygen_pair(512, "fixed")
    job = decaps_job(s, memory, queue, 0, 0, 512, dk, ciphertext(512, ek, "waiting"), ring, tag)
    model = engine.QueueModel(queue, ring, memory, keystore, NUM_KEY_SLOTS)
    return job, model


def test_head_waiting(s, test):
    """Q_HEAD of a queue whose head descriptor waits for a context, both contexts busy with other
    queues' jobs: the head has not advanced until the descriptor is handed to a context."""
    start(s, test, FIXED_TIMING, interleave=False)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    rings = {}
    busy = head_busy_contexts(s, memory, keystore, rings, 12000)
    job, model = head_waiting_job(s, memory, keystore, rings, 5, 0x4EA5)
    model.producer = 1
    results = list(run_in_order(s, model, [job], []))
    s.cmd("mark")
    s.wr("q", 5, "Q_DOORBELL", 1)
    s.cmd("wait_fetch", 5, 0, 3000, 0)
    s.rd("q", 5, "Q_HEAD", 0)
    s.rd("q", 5, "Q_DOORBELL", 1)
    s.cmd("wait", 2000)
    s.rd("q", 5, "Q_HEAD", 0)
    # both contexts were still busy when Q_HEAD was read
    for queue in (1, 2):
        s.rd("q", queue, "Q_CPL_INDEX", 0)
    s.cmd("wait_records", 5, 1, 200000)
    s.rd("q", 5, "Q_HEAD", 1)
    for queue in (1, 2):
        s.cmd("wait_records", queue, 1, 200000)
    for checked, result in busy + results:
        check_results(s, checked, result)


def test_doorbell_head(s, test):
    """A doorbell write of the Q_HEAD value while the head descriptor waits for a context, and
    while it is being fetched with a free context, is refused, and the descriptor runs."""
    start(s, test, FIXED_TIMING, interleave=False)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    rings = {}
    busy = head_busy_contexts(s, memory, keystore, rings, 12000)
    job, model = head_waiting_job(s, memory, keystore, rings, 5, 0x4EB5)
    assert model.doorbell(1)
    back = OKAY if model.doorbell(0) else SLVERR
    assert back == SLVERR
    results = list(run_in_order(s, model, [job], []))
    s.note("both contexts busy")
    s.cmd("mark")
    s.wr("q", 5, "Q_DOORBELL", 1)
    s.cmd("wait_fetch", 5, 0, 3000, 0)
    s.rd("q", 5, "Q_HEAD", 0)
    s.wr("q", 5, "Q_DOORBELL", 0, resp=back)
    s.rd("q", 5, "Q_DOORBELL", 1, mask=0x1FFF)
    for queue in (1, 2):
        s.rd("q", queue, "Q_CPL_INDEX", 0)
    s.cmd("wait_records", 5, 1, 200000)
    s.rd("q", 5, "Q_HEAD", 1)
    for queue in (1, 2):
        s.cmd("wait_records", queue, 1, 200000)
    for checked, result in busy + results:
        check_results(s, checked, result)

    s.note("descriptor fetch held back, a context free")
    other, other_model = head_waiting_job(s, memory, keystore, rings, 9, 0x4EB9)
    fetch = rings[9].desc_address(0)
    s.cmd("delay", f"{fetch:x}", f"{fetch + 0x40:x}", 3000)
    assert other_model.doorbell(1)
    back = OKAY if other_model.doorbell(0) else SLVERR
    results = list(run_in_order(s, other_model, [other], []))
    s.cmd("mark")
    s.wr("q", 9, "Q_DOORBELL", 1)
    s.cmd("wait_fetch", 9, 0, 1000, 1)
    s.rd("q", 9, "Q_HEAD", 0)
    s.wr("q", 9, "Q_DOORBELL", 0, resp=back)
    s.rd("q", 9, "Q_DOORBELL", 1, mask=0x1FFF)
    s.cmd("wait_records", 9, 1, 200000)
    s.rd("q", 9, "Q_HEAD", 1)
    for checked, result in results:
        check_results(s, checked, result)


TESTS.update({
    "ct_decaps": test_ct_decaps,
    "ct_decaps_slot": test_ct_decaps_slot,
    "ct_keygen": test_ct_keygen,
    "ct_encaps": test_ct_encaps,
    "ct_encaps_ek": test_ct_encaps_ek,
    "head_waiting": test_head_waiting,
    "doorbell_head": test_doorbell_head,
    "throughput_sustained": test_throughput_sustained,
    "fairness": test_fairness,
})


# a ring size changed while the ring is empty


RESIZE_QUEUE = 3


def resize_ring(s, model, log2):
    """Disable the queue, change its ring size and read back every index, wrapped to the new size."""
    queue = model.number
    s.wr("q", queue, "Q_CTRL", 0)
    model.enabled = False
    s.poll("q", queue, "Q_STATUS", 0, 0x3, 2000)
    assert model.resize(log2)
    s.wr("q", queue, "Q_RING_LOG2", log2)
    ring = model.ring
    s.cmd("ring", queue, f"{ring.desc_base:x}", f"{ring.cpl_base:x}", log2, model.head)
    s.rd("q", queue, "Q_RING_LOG2", log2)
    s.rd("q", queue, "Q_HEAD", model.head)
    s.rd("q", queue, "Q_CPL_INDEX", model.cpl_index)
    s.rd("q", queue, "Q_DOORBELL", model.producer)


def resize_refused(s, model, first, count, tag_base, total):
    """Post count refused descriptors from index first and wait for their records."""
    ring = model.ring
    indices = [ring.advance(first, n) for n in range(count)]
    jobs = post_refused(s, model.memory, model.number, ring, indices, tag_base)
    producer = ring.advance(first, count)
    assert model.doorbell(producer)
    list(run_in_order(s, model, jobs, []))
    s.wr("q", model.number, "Q_DOORBELL", producer)
    s.cmd("wait_records", model.number, total, 40000)
    s.poll("q", model.number, "Q_CPL_INDEX", producer, 0x1FFF, 1000)


def test_ring_resize(s, test):
    """Q_RING_LOG2 written on an empty ring: the producer, head and completion indices keep their
    values modulo 2^(n+1) of the new size, in the registers, in the records and in the jobs after
    the change. A shrink from 8 entries to 2, a grow to 16, and a shrink to 4 with index bits
    above the new bit n set."""
    start(s, test)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    queue = RESIZE_QUEUE
    ring = ring_for(queue, 3)
    setup_queue(s, queue, ring)
    model = engine.QueueModel(queue, ring, memory, keystore, NUM_KEY_SLOTS)

    s.note("five refused descriptors on a ring of 8, then a shrink to 2 entries")
    resize_refused(s, model, 0, 5, 0x5E00, 5)
    resize_ring(s, model, 1)
    assert model.head == 1
    s.wr("q", queue, "Q_CTRL", 1)
    model.enabled = True
    words = drbg_for(test + " encaps", 4)
    s.cmd("drbg_load", len(words), s.word_file("drbg_encaps", words))
    ek, _ = keygen_pair(768, "fixed")
    job = encaps_job(s, memory, queue, model.head, 0, 768, ek, model.ring, 0x5E10)
    assert model.doorbell(model.ring.advance(model.head))
    results = list(run_in_order(s, model, [job], words))
    s.wr("q", queue, "Q_DOORBELL", model.producer)
    s.cmd("wait_records", queue, 6, 200000)
    for checked, result in results:
        check_results(s, checked, result)
    s.cmd("drbg_taken", 4, 4)
    s.rd("q", queue, "Q_HEAD", 2)
    s.rd("q", queue, "Q_CPL_INDEX", 2)

    s.note("a grow to 16 entries: index 2 now has phase 1, and the indices run past bit 4")
    resize_ring(s, model, 4)
    assert model.head == 2
    s.wr("q", queue, "Q_CTRL", 1)
    model.enabled = True
    assert not model.doorbell(19)
    s.wr("q", queue, "Q_DOORBELL", 19, resp=SLVERR)
    resize_refused(s, model, 2, 16, 0x5E20, 22)
    resize_refused(s, model, 18, 9, 0x5E40, 31)
    s.rd("q", queue, "Q_HEAD", 27)

    s.note("a shrink to 4 entries from index 27: bits 4 and 3 go")
    resize_ring(s, model, 2)
    assert model.head == 3
    words = drbg_for(test + " keygen", 8)
    s.cmd("drbg_load", len(words), s.word_file("drbg_keygen", words))
    job = keygen_job(s, memory, queue, model.head, 1, 512, model.ring, 0x5E60)
    assert model.doorbell(4)
    s.wr("q", queue, "Q_DOORBELL", 4)
    s.note("the size is locked while the ring holds a descriptor")
    assert not model.resize(3)
    s.wr("q", queue, "Q_RING_LOG2", 3, resp=SLVERR)
    s.rd("q", queue, "Q_RING_LOG2", 2)
    s.wr("q", queue, "Q_CTRL", 1)
    model.enabled = True
    results = list(run_in_order(s, model, [job], words))
    s.cmd("wait_records", queue, 32, 200000)
    for checked, result in results:
        check_results(s, checked, result)
    s.cmd("drbg_taken", 8, 8)
    s.note("the next lap wraps the producer index to 0")
    resize_refused(s, model, 4, 4, 0x5E70, 36)
    assert model.producer == model.head == model.cpl_index == 0
    s.rd("q", queue, "Q_HEAD", 0)
    s.rd("q", queue, "Q_DOORBELL", 0)
    s.rd("q", queue, "Q_STATUS", engine.queue_status(True, False, False, False))


TESTS.update({
    "ring_resize": test_ring_resize,
})


# the same tests run from a random initial state
VARIANT_SUFFIX = "_rinit"


def set_build(words):
    """Set the build constants from NAME=VALUE words; False if one cannot be read."""
    for word in words:
        name, _, value = word.partition("=")
        if name not in BUILD_RANGES or not value.isdigit() or int(value) not in BUILD_RANGES[name]:
            print(f"cases.py: cannot take the build parameter {word}", file=sys.stderr)
            return False
        globals()[name] = int(value)
    return True


def main():
    if len(sys.argv) < 3:
        print("usage: cases.py TEST OUTDIR [NAME=VALUE ...]", file=sys.stderr)
        return 2
    test, outdir = sys.argv[1], pathlib.Path(sys.argv[2])
    if not set_build(sys.argv[3:]):
        return 2
    base = test[: -len(VARIANT_SUFFIX)] if test.endswith(VARIANT_SUFFIX) else test
    # random_N is the constrained-random test with seed N, random_wide_N the same with irq checks,
    # halts of slot owners, a disable and a halt of one queue in a phase, and an engine reset
    match = re.fullmatch(r"random_(wide_)?(\d+)", base)
    if match:
        import randtest
        build = dict(NUM_QUEUES=NUM_QUEUES, NUM_KEY_SLOTS=NUM_KEY_SLOTS, AXI_DATA_WIDTH=AXI_DATA_WIDTH)
        TESTS[base] = lambda s, t: randtest.write(s, int(match.group(2)), build, bool(match.group(1)))
    if base not in TESTS:
        print(f"cases.py: no test named {test}", file=sys.stderr)
        return 2
    outdir.mkdir(parents=True, exist_ok=True)
    for old in outdir.glob("*.hex"):
        old.unlink()
    script = Script(outdir)
    TESTS[base](script, test)
    script.write()
    build = f"{NUM_QUEUES} queues, {NUM_KEY_SLOTS} key slots, {AXI_DATA_WIDTH}-bit bus"
    print(f"cases.py: {test} ({build}): {len(script.lines)} script lines, {script.files} files in {outdir}")
    return 0


# directed probes: a weight change under a running job, halts and disables meeting jobs of key
# slots, a disable during a head fetch, key slots across a reset, and a bind generation that wraps
# under a KeyGen


def irq_mask():
    return (1 << NUM_QUEUES) - 1


def probe_encaps(s, memory, queue, index, number, size, ring, tag, delay=0, fence=False):
    """An Encaps whose write response of K is held back by `delay` cycles, so that the job runs
    long. A held read would stall the other context too, once its bursts fill the eight reads that
    may be outstanding."""
    job = encaps_job(s, memory, queue, index, number, size, keygen_pair(size, "fixed")[0], ring, tag)
    if fence:
        job.desc.fence = True
        memory.write(ring.desc_address(index), job.desc.encode())
        place_descriptor(s, ring, index, job.desc)
    if delay:
        s.cmd("delay", f"{job.desc.addr2:x}", f"{job.desc.addr2 + 0x10:x}", delay)
    return job


def test_weight_running(s, test):
    """A queue's weight drops from 8 to 1 while its long job runs. The end of that job is charged
    with the weight of its dispatch, so the queue's next job starts ahead of a weight-1 queue with a
    larger debt. Charged with the new weight, the same job would leave it far behind that queue.

    Queue 9 (weight 1) runs an Encaps held up about 22,000 cycles and queue 2 (weight 8) one held
    up about 55,000 cycles. Their next jobs are posted while these run, so neither has a first-job
    pass, and queue 2's is fenced. Queues 5 and 6 post one job each with a pass and take the two
    contexts as they free up, which skips both queues in debt. When queue 6's short job ends, queues
    2 and 9 are the only ones eligible: queue 2's balance is about -C * 105 (C its CYCLES, -6 million)
    against about -25,000 * 840 (-21 million) for queue 9."""
    start(s, test, FIXED_TIMING, interleave=False)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    heavy, light, first_filler, second_filler = 2, 9, 5, 6
    queues = (heavy, light, first_filler, second_filler)
    rings = {}
    for queue in queues:
        rings[queue] = ring_for(queue, 2)
        setup_queue(s, queue, rings[queue])
        s.wr("q", queue, "Q_IRQ_ENABLE", 1)
    words = drbg_for(test, 24)
    s.cmd("drbg_load", len(words), s.word_file("drbg", words))
    s.wr("p", 0, "P_WEIGHT", 8, arg=heavy, prot="priv")
    s.rd("p", 0, "P_WEIGHT", 8, arg=heavy, prot="priv", mask=0xF)
    jobs = [
        probe_encaps(s, memory, light, 0, 0, 512, rings[light], 0x3E00, delay=22000),
        probe_encaps(s, memory, light, 1, 1, 512, rings[light], 0x3E01),
        probe_encaps(s, memory, heavy, 0, 2, 768, rings[heavy], 0x3E02, delay=55000),
        probe_encaps(s, memory, heavy, 1, 3, 512, rings[heavy], 0x3E03, fence=True),
        probe_encaps(s, memory, first_filler, 0, 4, 512, rings[first_filler], 0x3E04, delay=60000),
        probe_encaps(s, memory, second_filler, 0, 5, 512, rings[second_filler], 0x3E05),
    ]
    record_lines(s, jobs, memory, keystore, rings)

    s.note("long jobs of queues 9 and 2, then queue 2 drops to weight 1")
    s.wr("q", light, "Q_DOORBELL", 1)
    s.poll("q", light, "Q_HEAD", 1, 0x1FFF, 5000)
    s.wr("q", heavy, "Q_DOORBELL", 1)
    s.poll("q", heavy, "Q_HEAD", 1, 0x1FFF, 5000)
    s.wr("p", 0, "P_WEIGHT", 1, arg=heavy, prot="priv")
    s.rd("p", 0, "P_WEIGHT", 1, arg=heavy, prot="priv", mask=0xF)
    for queue in (first_filler, second_filler):
        s.wr("q", queue, "Q_DOORBELL", 1)
    for queue in (heavy, light):
        s.wr("q", queue, "Q_DOORBELL", 2)
    s.cmd("wait", 2000)
    for queue in queues:
        s.rd("q", queue, "Q_HEAD", 1 if queue in (heavy, light) else 0)
        s.rd("q", queue, "Q_CPL_INDEX", 0)
    s.cmd("irq", f"{irq_mask():x}", 0)

    s.note("queue 2's next job must start before queue 9's")
    s.cmd("wait_records", heavy, 1, 200000)
    s.cmd("wait_active", second_filler, 20000)
    s.cmd("wait", 50)
    s.cmd("mark")
    s.cmd("wait_records", heavy, 2, 300000)
    s.cmd("start_bound", heavy, 0, light)
    for queue in queues:
        s.cmd("wait_records", queue, 2 if queue in (heavy, light) else 1, 300000)
    expect_outputs(s, jobs, memory, keystore, words)
    s.cmd("check_jobs")
    s.cmd("drbg_taken", len(words), len(words))
    for queue in queues:
        count = 2 if queue in (heavy, light) else 1
        s.rd("q", queue, "Q_HEAD", count)
        s.rd("q", queue, "Q_CPL_INDEX", count)
        s.rd("q", queue, "Q_STATUS", engine.queue_status(True, False, False, False), mask=0xFFFFFFFF)
        s.rd("q", queue, "Q_IRQ_STATUS", 1, mask=0x3)
    s.cmd("wait", 4)
    s.cmd("irq", f"{irq_mask():x}", f"{sum(1 << q for q in queues):x}")


def halt_status(code, index):
    return engine.queue_status(True, False, True, False, code, index)


def test_halt_slot_jobs(s, test):
    """A queue that owns two key slots halts on a failed record write, first while its KeyGen to
    an empty slot waits for DRBG words, then while its Decaps from the filled slot waits for its
    ciphertext. The halt aborts each, so the KeyGen commits nothing and takes no word, the slots
    keep their owner, contents and generation, and after each restart the jobs run again. The
    second halt comes from the record of a refused descriptor, whose write response is held back
    so that the Decaps is dispatched behind it and is still reading when the halt comes."""
    start(s, test)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    queue, first_slot, second_slot = 10, 12, 13
    slots = (first_slot, second_slot)
    ring = ring_for(queue, 3)
    setup_queue(s, queue, ring)
    s.wr("q", queue, "Q_IRQ_ENABLE", 3)
    for slot in slots:
        bind_slot(s, keystore, slot, queue)
    words = drbg_for(test, 16)
    first_seed, second_seed = engine.drbg_bytes(words[:8]), engine.drbg_bytes(words[8:])
    first_ek, _ = mlkem.keygen_internal(mlkem.ML_KEM_512, first_seed[:32], first_seed[32:])
    second_ek, _ = mlkem.keygen_internal(mlkem.ML_KEM_768, second_seed[:32], second_seed[32:])
    # a Decaps with a misaligned ADDR0, refused
    a0, a1, a2 = buffer_addresses(queue, 3, engine.PSET_PARAMS[Pset.ML_KEM_512])
    refused = Job(queue, 3, Descriptor(Opcode.DECAPS, Pset.ML_KEM_512, tag=0x4A03, addr0=a0 + 4, addr1=a1,
                                       addr2=a2), 3)
    memory.write(ring.desc_address(3), refused.desc.encode())
    place_descriptor(s, ring, 3, refused.desc)
    declare_buffers(s, refused, regions=False)
    jobs = [
        keygen_job(s, memory, queue, 0, 0, 512, ring, 0x4A00, key_slot=first_slot),
        decaps_job(s, memory, queue, 1, 1, 512, None, ciphertext(512, first_ek, "halt slot"), ring, 0x4A01,
                   key_slot=first_slot),
        keygen_job(s, memory, queue, 2, 2, 768, ring, 0x4A02, key_slot=second_slot),
        refused,
        decaps_job(s, memory, queue, 4, 4, 768, None, ciphertext(768, second_ek, "halt slot"), ring, 0x4A04,
                   key_slot=second_slot),
    ]
    model = engine.QueueModel(queue, ring, memory, keystore, NUM_KEY_SLOTS)
    model.producer = len(jobs)
    results = []
    infos = []
    for job, result in run_in_order(s, model, jobs, words):
        assert result.status == (Status.DESC_INVALID if job is refused else Status.OK)
        results.append((job, result))
        infos.append({slot: keystore.info(slot) for slot in slots})
    cpl = ring.cpl_base

    s.note("KeyGen to the first slot")
    s.cmd("drbg_load", 8, s.word_file("drbg_first", words[:8]))
    s.wr("q", queue, "Q_DOORBELL", 1)
    s.cmd("wait_records", queue, 1, 200000)
    check_results(s, *results[0])
    s.cmd("drbg_taken", 8, 8)
    for slot in slots:
        s.rd("p", 0, "P_SLOT_INFO", infos[0][slot], arg=slot, prot="priv")
    s.rd("q", queue, "Q_IRQ_STATUS", 1, mask=0x3)
    s.wr("q", queue, "Q_IRQ_STATUS", 1)
    s.cmd("wait", 4)
    s.cmd("irq", f"{irq_mask():x}", 0)

    s.note("halt while a KeyGen to the second slot waits for DRBG words that never come")
    s.cmd("fault", f"{cpl + 0x10:x}", f"{cpl + 0x20:x}", DECERR, 2)
    s.wr("q", queue, "Q_DOORBELL", 3)
    s.poll("q", queue, "Q_STATUS", halt_status(engine.Halt.CPL_BUS, 1), 0xFFFFFFFF, 300000)
    s.rd("q", queue, "Q_HEAD", 3)
    s.rd("q", queue, "Q_CPL_INDEX", 1)
    s.rd("q", queue, "Q_IRQ_STATUS", 2, mask=0x3)
    s.cmd("irq", f"{irq_mask():x}", f"{1 << queue:x}")
    for slot in slots:
        s.rd("p", 0, "P_SLOT_INFO", infos[1][slot], arg=slot, prot="priv")
    # words offered now must stay untaken, since the aborted KeyGen no longer waits
    s.cmd("drbg_load", 8, s.word_file("drbg_second", words[8:]))
    s.cmd("wait", 3000)
    s.cmd("drbg_taken", 0, 0)
    s.rd("p", 0, "P_SLOT_INFO", infos[1][second_slot], arg=second_slot, prot="priv")
    s.cmd("fault_clear")
    s.wr("q", queue, "Q_RESTART", 1)
    s.wr("q", queue, "Q_IRQ_STATUS", 2)
    s.rd("q", queue, "Q_STATUS", engine.queue_status(True, False, False, False), mask=0x5)
    s.cmd("wait_records", queue, 3, 300000)
    for checked in results[1:3]:
        check_results(s, *checked)
    s.cmd("drbg_taken", 8, 8)
    for slot in slots:
        s.rd("p", 0, "P_SLOT_INFO", infos[2][slot], arg=slot, prot="priv")
    s.rd("q", queue, "Q_IRQ_STATUS", 1, mask=0x3)
    s.wr("q", queue, "Q_IRQ_STATUS", 1)

    s.note("halt while a Decaps from the second slot waits for its ciphertext")
    held = jobs[4].desc.addr1
    s.cmd("delay", f"{held:x}", f"{held + 0x10:x}", 40000)
    s.cmd("fault", f"{cpl + 0x30:x}", f"{cpl + 0x40:x}", DECERR, 2)
    s.cmd("delay", f"{cpl + 0x30:x}", f"{cpl + 0x40:x}", 10000)
    s.wr("q", queue, "Q_DOORBELL", 5)
    s.poll("q", queue, "Q_HEAD", 5, 0x1FFF, 5000)
    s.rd("q", queue, "Q_STATUS", engine.queue_status(True, True, False, False), mask=0xF)
    s.poll("q", queue, "Q_STATUS", halt_status(engine.Halt.CPL_BUS, 3), 0xFFFFFFFF, 300000)
    s.rd("q", queue, "Q_HEAD", 5)
    s.rd("q", queue, "Q_CPL_INDEX", 3)
    s.rd("q", queue, "Q_IRQ_STATUS", 2, mask=0x3)
    s.cmd("irq", f"{irq_mask():x}", f"{1 << queue:x}")
    for slot in slots:
        s.rd("p", 0, "P_SLOT_INFO", infos[2][slot], arg=slot, prot="priv")
    s.cmd("fault_clear")
    s.wr("q", queue, "Q_RESTART", 3)
    s.wr("q", queue, "Q_IRQ_STATUS", 2)
    s.cmd("wait_records", queue, 5, 300000)
    for checked in results[3:]:
        check_results(s, *checked)
    s.cmd("drbg_taken", 8, 8)
    for slot in slots:
        s.rd("p", 0, "P_SLOT_INFO", infos[4][slot], arg=slot, prot="priv")
    s.rd("q", queue, "Q_STATUS", engine.queue_status(True, False, False, False), mask=0xF)
    s.rd("q", queue, "Q_CPL_INDEX", 5)
    s.rd("q", queue, "Q_IRQ_STATUS", 1, mask=0x3)
    s.cmd("wait", 4)
    s.cmd("irq", f"{irq_mask():x}", f"{1 << queue:x}")


def test_disable_halt(s, test):
    """A queue is disabled while the write of its first record waits for a DECERR response and
    its second job, an Encaps, waits for DRBG words. The disable aborts the Encaps, whose ABORTED
    record queues behind the first, and the DECERR then halts the queue, which drops that record.
    While halted, disabled and idle, the ring size and a restart index too far behind the producer
    are refused. A restart leaves the queue disabled and fetching nothing, and enabling it runs both
    jobs."""
    start(s, test, FIXED_TIMING, interleave=False)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    queue = 11
    ring = ring_for(queue, 1)
    setup_queue(s, queue, ring)
    s.wr("q", queue, "Q_IRQ_ENABLE", 3)
    ek, dk = keygen_pair(512, "fixed")
    jobs = [decaps_job(s, memory, queue, 0, 0, 512, dk, ciphertext(512, ek, "disable halt"), ring, 0x4D00),
            encaps_job(s, memory, queue, 1, 1, 768, keygen_pair(768, "fixed")[0], ring, 0x4D01)]
    cpl = ring.cpl_base
    s.cmd("fault", f"{cpl:x}", f"{cpl + 0x10:x}", DECERR, 2)
    s.cmd("delay", f"{cpl:x}", f"{cpl + 0x10:x}", 30000)
    s.wr("q", queue, "Q_DOORBELL", 2)
    s.poll("q", queue, "Q_HEAD", 2, 0x1FFF, 5000)
    s.cmd("wait", 12000)
    s.rd("q", queue, "Q_STATUS", engine.queue_status(True, True, False, False), mask=0xF)
    s.rd("q", queue, "Q_CPL_INDEX", 0)

    s.note("disable while the first record waits for its response")
    s.wr("q", queue, "Q_CTRL", 0)
    s.rd("q", queue, "Q_STATUS", engine.queue_status(False, True, False, False), mask=0xF)
    s.poll("q", queue, "Q_STATUS", engine.queue_status(False, False, True, False, engine.Halt.CPL_BUS, 0),
           0xFFFFFFFF, 100000)
    s.rd("q", queue, "Q_CPL_INDEX", 0)
    s.rd("q", queue, "Q_HEAD", 2)
    s.rd("q", queue, "Q_DOORBELL", 2, mask=0x1FFF)
    s.rd("q", queue, "Q_IRQ_STATUS", 2, mask=0x3)
    s.cmd("irq", f"{irq_mask():x}", f"{1 << queue:x}")

    s.note("ring size and restart rules while halted, disabled and idle")
    s.wr("q", queue, "Q_RING_LOG2", 1, resp=SLVERR)
    s.rd("q", queue, "Q_RING_LOG2", 1, mask=0xF)
    s.wr("q", queue, "Q_DESC_BASE_LO", ring.desc_base & 0xFFFFFFFF)
    s.rd("q", queue, "Q_DESC_BASE_LO", ring.desc_base & 0xFFFFFFFF)
    # index 3 is three entries behind the producer index 2 of a two-entry ring
    s.wr("q", queue, "Q_RESTART", 3, resp=SLVERR)
    s.rd("q", queue, "Q_STATUS", engine.queue_status(False, False, True, False, engine.Halt.CPL_BUS, 0),
         mask=0xFFFFFFFF)
    s.wr("q", queue, "Q_RESTART", 0)
    s.rd("q", queue, "Q_STATUS", engine.queue_status(False, False, False, False), mask=0xF)
    s.rd("q", queue, "Q_HEAD", 0)
    s.rd("q", queue, "Q_CPL_INDEX", 0)
    words = drbg_for(test, 4)
    s.cmd("drbg_load", len(words), s.word_file("drbg", words))
    s.cmd("wait", 3000)
    s.cmd("drbg_taken", 0, 0)
    s.rd("q", queue, "Q_HEAD", 0)
    s.rd("q", queue, "Q_IRQ_STATUS", 2, mask=0x3)
    s.wr("q", queue, "Q_IRQ_STATUS", 2)
    s.cmd("wait", 4)
    s.cmd("irq", f"{irq_mask():x}", 0)

    s.note("enabled again, both jobs run")
    s.cmd("fault_clear")
    model = engine.QueueModel(queue, ring, memory, keystore, NUM_KEY_SLOTS)
    model.producer = len(jobs)
    results = list(run_in_order(s, model, jobs, words))
    s.wr("q", queue, "Q_CTRL", 1)
    s.cmd("wait_records", queue, 2, 300000)
    for checked in results:
        check_results(s, *checked)
    s.cmd("drbg_taken", 4, 4)
    s.rd("q", queue, "Q_STATUS", engine.queue_status(True, False, False, False), mask=0xF)
    s.rd("q", queue, "Q_CPL_INDEX", 2)
    s.rd("q", queue, "Q_IRQ_STATUS", 1, mask=0x3)
    s.cmd("wait", 4)
    s.cmd("irq", f"{irq_mask():x}", f"{1 << queue:x}")


# a ring below 4 GB, so that only the low base registers need writing before INIT_DONE
LOW_DESC_BASE = 0x0080_0000
LOW_CPL_BASE = 0x0090_0000


def test_reset_slots(s, test):
    """Filled key slots, changed registers and a Decaps from a slot in flight meet a reset. In the
    first cycle after it a bind is written, and a ring and its doorbell before INIT_DONE. The bind
    and the descriptors wait for INIT_DONE. The reset left every slot unbound and empty and every
    register at its reset value, so a Decaps from the rebound slot finds it empty, one from the other
    slot is denied, and a KeyGen fills the rebound slot for the Decaps that follows."""
    start(s, test)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    queue, slot, other_slot, forced = 13, 50, 51, 4
    ring = ring_for(queue, 2)
    setup_queue(s, queue, ring)
    s.wr("q", queue, "Q_IRQ_ENABLE", 1)
    for number in (slot, other_slot):
        bind_slot(s, keystore, number, queue)
    s.wr("p", 0, "P_QUANTUM", 100, prot="priv")
    s.wr("p", 0, "P_WEIGHT", 5, arg=queue, prot="priv")
    s.wr("p", 0, "P_FORCE_DISABLE", 1 << forced, prot="priv")
    words = drbg_for(test, 16)
    s.cmd("drbg_load", len(words), s.word_file("drbg", words))
    seed = engine.drbg_bytes(words[:8])
    old_ek, _ = mlkem.keygen_internal(mlkem.ML_KEM_512, seed[:32], seed[32:])
    jobs = [keygen_job(s, memory, queue, 0, 0, 512, ring, 0x5E00, key_slot=slot),
            keygen_job(s, memory, queue, 1, 1, 512, ring, 0x5E01, key_slot=other_slot)]
    in_flight = decaps_job(s, memory, queue, 2, 2, 512, None, ciphertext(512, old_ek, "reset"), ring, 0x5E02,
                           key_slot=slot)
    model = engine.QueueModel(queue, ring, memory, keystore, NUM_KEY_SLOTS)
    model.producer = len(jobs)
    results = list(run_in_order(s, model, jobs, words))
    s.wr("q", queue, "Q_DOORBELL", 2)
    s.cmd("wait_records", queue, 2, 300000)
    for checked in results:
        check_results(s, *checked)
    s.cmd("drbg_taken", 16, 16)
    for number in (slot, other_slot):
        s.rd("p", 0, "P_SLOT_INFO", keystore.info(number), arg=number, prot="priv")
    held = in_flight.desc.addr1
    s.cmd("delay", f"{held:x}", f"{held + 0x10:x}", 30000)
    s.wr("q", queue, "Q_DOORBELL", 3)
    s.poll("q", queue, "Q_HEAD", 3, 0x1FFF, 5000)
    s.cmd("wait", 2000)
    s.cmd("irq", f"{irq_mask():x}", f"{1 << queue:x}")

    s.note("reset with a Decaps from a slot in flight")
    s.cmd("reset", 5)
    s.cmd("clear")
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    ring = engine.Ring(2, LOW_DESC_BASE + queue * PAGE_BYTES, LOW_CPL_BASE + queue * PAGE_BYTES)
    s.cmd("ring", queue, f"{ring.desc_base:x}", f"{ring.cpl_base:x}", ring.log2, 0)
    words = drbg_for(test + " after", 8)
    seed = engine.drbg_bytes(words)
    new_ek, _ = mlkem.keygen_internal(mlkem.ML_KEM_768, seed[:32], seed[32:])
    c = ciphertext(768, new_ek, "after reset")
    jobs = [
        decaps_job(s, memory, queue, 0, 4, 768, None, c, ring, 0x5E10, key_slot=slot, regions=False),
        decaps_job(s, memory, queue, 1, 5, 768, None, c, ring, 0x5E11, key_slot=other_slot, regions=False),
        keygen_job(s, memory, queue, 2, 6, 768, ring, 0x5E12, key_slot=slot),
        decaps_job(s, memory, queue, 3, 7, 768, None, c, ring, 0x5E13, key_slot=slot),
    ]
    keystore.bind(slot, queue)
    bound_info = keystore.info(slot)
    model = engine.QueueModel(queue, ring, memory, keystore, NUM_KEY_SLOTS)
    model.producer = len(jobs)
    results = list(run_in_order(s, model, jobs, words))
    assert [r.status for _, r in results] == [Status.SLOT_EMPTY, Status.SLOT_DENIED, Status.OK, Status.OK]
    s.wr("p", 0, "P_SLOT_CMD", engine.slot_command(slot, queue, True), prot="priv", flags=FIRST_CYCLE)
    s.rd("p", 0, "P_SLOT_CMD", 1 << 31, mask=1 << 31, prot="priv", flags=POST)
    for number in (slot, other_slot):
        s.rd("p", 0, "P_SLOT_INFO", 0, arg=number, prot="priv", flags=POST)
    s.wr("q", queue, "Q_DESC_BASE_LO", ring.desc_base)
    s.wr("q", queue, "Q_CPL_BASE_LO", ring.cpl_base)
    s.wr("q", queue, "Q_RING_LOG2", ring.log2)
    s.wr("q", queue, "Q_CTRL", 1)
    s.wr("q", queue, "Q_DOORBELL", len(jobs))
    # every access above completed while INIT_DONE was low
    s.rd("p", 0, "P_ENGINE_STATUS", 0, mask=1, prot="priv")
    s.wait_init()
    s.cmd("drbg_load", len(words), s.word_file("drbg_after", words))
    s.poll("p", 0, "P_SLOT_CMD", 0, 1 << 31, 2000, prot="priv")
    s.cmd("wait_records", queue, len(jobs), 300000)
    for checked in results:
        check_results(s, *checked)
    s.cmd("drbg_taken", 8, 8)
    s.rd("p", 0, "P_SLOT_INFO", keystore.info(slot), arg=slot, prot="priv")
    assert keystore.info(slot) == bound_info | 1 << 9
    s.rd("p", 0, "P_SLOT_INFO", 0, arg=other_slot, prot="priv")
    s.rd("p", 0, "P_QUANTUM", 512, prot="priv")
    s.rd("p", 0, "P_WEIGHT", 1, arg=queue, prot="priv")
    s.rd("p", 0, "P_FORCE_DISABLE", 0, prot="priv")
    s.rd("q", queue, "Q_IRQ_ENABLE", 0)
    s.rd("q", queue, "Q_IRQ_STATUS", 1, mask=0x3)
    s.rd("q", queue, "Q_CPL_INDEX", len(jobs))
    s.cmd("irq", f"{irq_mask():x}", 0)
    s.wr("q", queue, "Q_IRQ_ENABLE", 1)
    s.cmd("wait", 4)
    s.cmd("irq", f"{irq_mask():x}", f"{1 << queue:x}")


GENERATION_WRAP = 1 << engine.GEN_BITS


def test_slot_generation_wrap(s, test):
    """A KeyGen to a slot waits for DRBG words while the slot is bound to its queue again 65,536
    times, which brings the 16-bit bind generation back to its value at dispatch. The commit must
    still be denied. A Decaps from the slot then finds it empty, and a second KeyGen fills it."""
    start(s, test)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    queue, slot = 6, 33
    ring = ring_for(queue, 2)
    setup_queue(s, queue, ring)
    s.wr("q", queue, "Q_IRQ_ENABLE", 1)
    bind_slot(s, keystore, slot, queue)
    dispatch_info = keystore.info(slot)
    words = drbg_for(test, 16)
    seed = engine.drbg_bytes(words[8:])
    ek, _ = mlkem.keygen_internal(mlkem.ML_KEM_768, seed[:32], seed[32:])
    c = ciphertext(768, ek, "wrap")
    jobs = [
        keygen_job(s, memory, queue, 0, 0, 768, ring, 0x6A00, key_slot=slot),
        decaps_job(s, memory, queue, 1, 1, 768, None, c, ring, 0x6A01, key_slot=slot, regions=False),
        keygen_job(s, memory, queue, 2, 2, 768, ring, 0x6A02, key_slot=slot),
        decaps_job(s, memory, queue, 3, 3, 768, None, c, ring, 0x6A03, key_slot=slot),
    ]
    model = engine.QueueModel(queue, ring, memory, keystore, NUM_KEY_SLOTS)
    model.producer = len(jobs)
    stream = engine.DrbgStream(words)
    results = []
    for job in jobs:
        rebind = None
        if job.index == 0:
            def rebind():
                for _ in range(GENERATION_WRAP):
                    keystore.bind(slot, queue)
                assert keystore.info(slot) == dispatch_info
        index, _, result, record = model.run_next(stream, before_commit=rebind)
        s.cmd("record", queue, index, f"{record.tag:x}", record.status, record.phase, int(not result.refused))
        results.append((job, result))
        if job.index == 0:
            denied_info = keystore.info(slot)
    assert [r.status for _, r in results] == [Status.SLOT_DENIED, Status.SLOT_EMPTY, Status.OK, Status.OK]

    s.wr("q", queue, "Q_DOORBELL", 1)
    s.poll("q", queue, "Q_HEAD", 1, 0x1FFF, 5000)
    s.cmd("wait", 500)
    s.note(f"the slot is bound again {GENERATION_WRAP} times while the KeyGen waits for DRBG words")
    s.cmd("watchdog", 40 * GENERATION_WRAP)
    for _ in range(GENERATION_WRAP):
        s.wr("p", 0, "P_SLOT_CMD", engine.slot_command(slot, queue, True), prot="priv")
        s.poll("p", 0, "P_SLOT_CMD", 0, 1 << 31, 2000, prot="priv")
    s.rd("p", 0, "P_SLOT_INFO", dispatch_info, arg=slot, prot="priv")
    s.rd("q", queue, "Q_CPL_INDEX", 0)
    s.rd("q", queue, "Q_STATUS", engine.queue_status(True, True, False, False), mask=0xF)
    s.cmd("drbg_load", len(words), s.word_file("drbg", words))
    s.cmd("wait_records", queue, 1, 200000)
    s.rd("p", 0, "P_SLOT_INFO", denied_info, arg=slot, prot="priv")
    s.wr("q", queue, "Q_DOORBELL", len(jobs))
    s.cmd("wait_records", queue, len(jobs), 300000)
    for checked in results:
        check_results(s, *checked)
    s.cmd("drbg_taken", 16, 16)
    s.rd("p", 0, "P_SLOT_INFO", keystore.info(slot), arg=slot, prot="priv")
    s.rd("q", queue, "Q_IRQ_STATUS", 1, mask=0x3)
    s.cmd("wait", 4)
    s.cmd("irq", f"{irq_mask():x}", f"{1 << queue:x}")


def test_disable_fetch(s, test):
    """Equal weights, seven queues backlogged. A newly active queue is disabled while the fetch of
    its head descriptor, held back 3,000 cycles by the memory, is in progress. The fetch completes,
    the descriptor is not dispatched and the head stays, and no DRBG word is taken for it. The
    cancelled grant does not use the queue's first-job pass, so once enabled again its job starts
    after at most one job of each other queue."""
    start(s, test, FIXED_TIMING, interleave=False)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    rings, jobs, m_words, ek = start_bound_backlog(s, test, memory, keystore, 1)
    queue = 1
    ring = rings[queue] = ring_for(queue, 1)
    setup_queue(s, queue, ring)
    s.wr("q", queue, "Q_IRQ_ENABLE", 1)
    job = encaps_job(s, memory, queue, 0, 0, 512, ek, ring, 0x7D00)
    record_lines(s, [job], memory, keystore, rings)
    fetch = ring.desc_address(0)
    s.cmd("delay", f"{fetch:x}", f"{fetch + 0x40:x}", 3000)
    for other in START_OTHERS:
        s.wr("q", other, "Q_DOORBELL", START_JOBS)
    s.cmd("wait", 4000)

    s.note("disable while the head descriptor is fetched")
    s.cmd("mark")
    s.wr("q", queue, "Q_DOORBELL", 1)
    s.cmd("wait_fetch", queue, 0, 2000, 1)
    s.wr("q", queue, "Q_CTRL", 0)
    s.rd("q", queue, "Q_HEAD", 0)
    s.cmd("wait", 6000)
    s.rd("q", queue, "Q_STATUS", engine.queue_status(False, False, False, False), mask=0xF)
    s.rd("q", queue, "Q_HEAD", 0)
    s.rd("q", queue, "Q_CPL_INDEX", 0)
    s.rd("q", queue, "Q_DOORBELL", 1, mask=0x1FFF)
    s.cmd("irq", f"{irq_mask():x}", 0)

    s.note("enabled again, its first-job pass still holds")
    s.cmd("mark")
    s.wr("q", queue, "Q_CTRL", 1)
    s.cmd("wait_records", queue, 1, 200000)
    s.cmd("start_bound", queue, 1, *START_OTHERS)
    s.rd("q", queue, "Q_HEAD", 1)
    s.rd("q", queue, "Q_CPL_INDEX", 1)
    s.rd("q", queue, "Q_IRQ_STATUS", 1, mask=0x3)
    s.cmd("wait", 4)
    s.cmd("irq", f"{1 << queue:x}", f"{1 << queue:x}")
    start_bound_finish(s, rings, jobs + [job], m_words, ek, 4 * (len(jobs) + 1))


TESTS.update({
    "disable_fetch": test_disable_fetch,
    "weight_running": test_weight_running,
    "halt_slot_jobs": test_halt_slot_jobs,
    "disable_halt": test_disable_halt,
    "reset_slots": test_reset_slots,
    "slot_generation_wrap": test_slot_generation_wrap,
})


# accesses that land in a chosen cycle, and buffers across the top of the address space

AT_TARGET = 8
TARGET_LEAD = 8
ADDRESS_TOP = 1 << engine.ADDR_BITS


def same_cycle(s, page, index, name, before, value, after=None, mask=0xFFFFFFFF, arg=0, prot="user"):
    """A read and a write of one register taken in the same cycle. The read returns the value
    from before the write, and a later read returns `after` (the written value unless given)."""
    s.cmd("sync", 2000)
    s.cmd("target", TARGET_LEAD)
    s.rd(page, index, name, before, mask=mask, arg=arg, prot=prot, flags=POST | AT_TARGET)
    s.wr(page, index, name, value, arg=arg, prot=prot, flags=POST | AT_TARGET)
    s.cmd("sync", 2000)
    s.rd(page, index, name, value if after is None else after, mask=mask, arg=arg, prot=prot)


def test_reg_same_cycle(s, test):
    """A read and a write of one register taken in the same cycle, on RW registers of a queue page
    and of the privileged page, and on Q_IRQ_STATUS, whose write clears the bit that the read
    returns."""
    start(s, test)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    queue = 7 if NUM_QUEUES > 7 else 2
    ring = ring_for(queue, 3)

    s.note("Q_IRQ_ENABLE")
    s.wr("q", queue, "Q_IRQ_ENABLE", 1)
    same_cycle(s, "q", queue, "Q_IRQ_ENABLE", 1, 2)
    same_cycle(s, "q", queue, "Q_IRQ_ENABLE", 2, 3)

    s.note("Q_DOORBELL of a queue that is not enabled, then its refused descriptors run")
    setup_queue(s, queue, ring, enable=False)
    jobs = post_refused(s, memory, queue, ring, range(3), 0x5C00)
    record_lines(s, jobs, memory, keystore, {queue: ring})
    same_cycle(s, "q", queue, "Q_DOORBELL", 0, 3, mask=0x1FFF)
    s.wr("q", queue, "Q_CTRL", 1)
    s.cmd("wait_records", queue, 3, 100000)
    s.rd("q", queue, "Q_HEAD", 3)
    s.rd("q", queue, "Q_CPL_INDEX", 3)

    s.note("Q_IRQ_STATUS read while its DONE bit is cleared")
    s.poll("q", queue, "Q_IRQ_STATUS", 1, 0x3, 1000)
    same_cycle(s, "q", queue, "Q_IRQ_STATUS", 1, 1, after=0, mask=0x3)
    s.cmd("wait", 8)
    s.cmd("irq", f"{1 << queue:x}", 0)

    s.note("P_QUANTUM and P_WEIGHT")
    same_cycle(s, "p", 0, "P_QUANTUM", 512, 1000, prot="priv")
    same_cycle(s, "p", 0, "P_QUANTUM", 1000, 512, prot="priv")
    same_cycle(s, "p", 0, "P_WEIGHT", 1, 6, arg=queue, prot="priv")
    same_cycle(s, "p", 0, "P_WEIGHT", 6, 1, arg=queue, prot="priv")


def test_irq_w1c_meet(s, test):
    """A clear of Q_IRQ_STATUS.DONE timed to the cycle in which a record's OKAY sets the bit.

    The testbench measures, from the ports, the delay from a record's write address to its
    response, from the response to the rise of irq, and from a clear to the fall of irq. A clear
    aimed OFFSET cycles after the set then reaches irq OFFSET cycles after the set does, because
    the line follows the bit through the same path either way. Clears one cycle before and after
    the set show the aim on the line (a one-cycle dip or pulse), so at offset zero the two meet,
    and there the bit must stay set and irq high. The last record is that of an Encaps."""
    start(s, test, FIXED_TIMING, interleave=False)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    queue = 9 if NUM_QUEUES > 9 else 3
    ring = ring_for(queue, 4)
    setup_queue(s, queue, ring)
    s.wr("q", queue, "Q_IRQ_ENABLE", 1)
    refused = post_refused(s, memory, queue, ring, range(6), 0x3E00)
    words = drbg_for(test, 4)
    s.cmd("drbg_load", len(words), s.word_file("drbg", words))
    job = encaps_job(s, memory, queue, 6, 0, 512, keygen_pair(512, "fixed")[0], ring, 0x3E06)
    record_lines(s, refused + [job], memory, keystore, {queue: ring})

    s.note("record response and irq rise")
    s.wr("q", queue, "Q_DOORBELL", 1)
    s.cmd("record_calibrate", queue, 20000)
    s.rd("q", queue, "Q_IRQ_STATUS", 1, mask=0x3)

    s.note("clear and irq fall")
    s.cmd("sync", 1000)
    s.cmd("target", TARGET_LEAD)
    s.wr("q", queue, "Q_IRQ_STATUS", 1, flags=POST | AT_TARGET)
    s.cmd("clear_calibrate", queue, 64)
    s.rd("q", queue, "Q_IRQ_STATUS", 0, mask=0x3)

    # record index, clear offset from the set, irq levels from a cycle relative to the set, and
    # DONE afterwards
    trials = [
        (1, 1, -2, "00100000", 0, "one cycle after the set, bit clear before"),
        (2, 0, -2, "0011111111", 1, "in the cycle of the set, bit clear before"),
        (3, -1, -3, "11011111", 1, "one cycle before the set, bit set before"),
        (4, 0, -8, "1111111111111111", 1, "in the cycle of the set, bit set before"),
        (5, 1, -3, "11110000", 0, "one cycle after the set, bit set before"),
        (6, 0, -2, "0011111111", 1, "in the cycle of the Encaps record's set, bit clear before"),
    ]
    for index, offset, first, pattern, done, label in trials:
        s.note(f"clear {label}")
        s.wr("q", queue, "Q_DOORBELL", index + 1)
        s.cmd("target_record", queue, offset, 200000)
        s.wr("q", queue, "Q_IRQ_STATUS", 1, flags=POST | AT_TARGET)
        s.cmd("irq_pattern", queue, first, pattern)
        s.cmd("wait_records", queue, index + 1, 20000)
        s.rd("q", queue, "Q_IRQ_STATUS", done, mask=0x3)
    expect_outputs(s, [job], memory, keystore, words)
    s.cmd("check_jobs")
    s.cmd("drbg_taken", 4, 4)


def test_buffer_wrap(s, test):
    """Encaps-768 jobs with a buffer across the top of the 40-bit address space, one at a time:
    c out from 48 bytes below 2^40, then ek in from 80 bytes below. The testbench memory wraps
    addresses at 2^40 as the buffer does, and the model sees the buffer unwrapped. The bursts of
    each buffer must cover it, the input exactly once, with one burst ending at 2^40 - 1 and the
    next starting at zero."""
    start(s, test)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    queue = 12 if NUM_QUEUES > 12 else 3
    ring = ring_for(queue, 2)
    setup_queue(s, queue, ring)
    params = engine.PSET_PARAMS[Pset.ML_KEM_768]
    ek, _ = keygen_pair(768, "fixed")
    plan = [("addr1", ADDRESS_TOP - 0x30), ("addr0", ADDRESS_TOP - 0x50)]
    for index, (name, address) in enumerate(plan):
        s.note(f"{name} at {address:x}")
        words = drbg_for(f"{test} {index}", 4)
        s.cmd("drbg_load", len(words), s.word_file(f"drbg{index}", words))
        a0, a1, a2 = buffer_addresses(queue, index, params)
        fields = dict(addr0=a0, addr1=a1, addr2=a2)
        fields[name] = address
        desc = Descriptor(Opcode.ENCAPS, Pset.ML_KEM_768, tag=0x7A00 + index, **fields)
        job = Job(queue, index, desc, index)
        memory.write(desc.addr0, ek)
        memory.write(ring.desc_address(index), desc.encode())
        place_descriptor(s, ring, index, desc)
        s.cmd("load", f"{desc.addr0:x}", f"{len(ek):x}", s.byte_file(f"q{queue}_i{index}_ek", ek))
        declare_buffers(s, job)
        record_lines(s, [job], memory, keystore, {queue: ring})
        s.cmd("bursts_watch", 1)
        s.wr("q", queue, "Q_DOORBELL", index + 1)
        s.cmd("wait_records", queue, index + 1, 200000)
        expect_outputs(s, [job], memory, keystore, words)
        s.cmd("check_jobs")
        s.cmd("drbg_taken", 4, 4)
        s.cmd("clear_jobs")
        for buffer in engine.buffer_plan(desc):
            s.cmd("bursts_check", queue, f"{getattr(desc, buffer.field):x}", f"{buffer.length:x}",
                  "out" if buffer.output else "in", int(not buffer.output))
        s.cmd("bursts_watch", 0)


TESTS.update({
    "reg_same_cycle": test_reg_same_cycle,
    "irq_w1c_meet": test_irq_w1c_meet,
    "buffer_wrap": test_buffer_wrap,
})


# many queues post only refused descriptors beside one backlogged Encaps queue
FLOOD_QUEUE = 0
FLOOD_JOBS = 24
FLOOD_LAPS = 2
# a fast memory, so that some refusing queue is eligible at nearly every grant
FLOOD_TIMING = (8, 12, 100, 100, 100, 100, 100, 100, 100)


def flood_refused(queue, kind):
    """The one descriptor that fills queue's ring: invalid at the fetch (keyed with the refusal
    charge), or a Decaps-768 from a slot or KeyGen-512 to a slot that the queue does not own."""
    params = engine.PSET_PARAMS[Pset.ML_KEM_768]
    a0, a1, a2 = buffer_addresses(queue, 0, params)
    tag = 0xF100 + queue
    if kind == 0:
        return Descriptor(Opcode.ENCAPS, Pset.ML_KEM_768, tag=tag, addr0=a0 + 8, addr1=a1, addr2=a2)
    if kind == 1:
        return Descriptor(Opcode.DECAPS, Pset.ML_KEM_768, key_slot=True, slot=NUM_KEY_SLOTS - 1, tag=tag,
                          addr0=a0, addr1=a1, addr2=a2)
    return Descriptor(Opcode.KEYGEN, Pset.ML_KEM_512, key_slot=True, slot=NUM_KEY_SLOTS - 2, tag=tag,
                      addr0=a0, addr1=a1, addr2=a2)


def test_refused_flood(s, test):
    """Up to twelve queues of weight 1 post only refused descriptors and refill their rings before
    they run dry, beside one queue of weight 2 backlogged with Encaps-768 jobs. Every refused grant
    is charged the refusal charge, so the Encaps queue's jobs keep starting: the trace checker
    counts each other queue's refusals between two starts of an Encaps job and holds them to the
    grant bound of the Scheduling section, and checks every record. No ring runs empty, so no
    first-job pass puts the grants in rotation."""
    start(s, test, FLOOD_TIMING, interleave=False)
    memory = engine.Memory()
    keystore = engine.KeyStore(NUM_KEY_SLOTS, NUM_QUEUES)
    ek, _ = keygen_pair(768, "fixed")
    m_words = drbg_for(test, 4)
    s.cmd("drbg_load", 4 * FLOOD_JOBS, s.word_file("drbg", m_words * FLOOD_JOBS))
    refusers = [queue for queue in range(NUM_QUEUES) if queue != FLOOD_QUEUE][:12]
    plan = dict(queue=FLOOD_QUEUE, estimate=engine.ESTIMATES[(Opcode.ENCAPS, False)][Pset.ML_KEM_768],
                weights={}, rings={}, jobs=[], refusers={})
    weights = {FLOOD_QUEUE: 2}
    for queue in refusers:
        weights[queue] = 1
    for queue, weight in weights.items():
        s.wr("p", 0, "P_WEIGHT", weight, arg=queue, prot="priv")
    plan["weights"] = weights

    ring = ring_for(FLOOD_QUEUE, 5)
    setup_queue(s, FLOOD_QUEUE, ring)
    plan["rings"][FLOOD_QUEUE] = (ring.log2, ring.cpl_base)
    params = engine.PSET_PARAMS[Pset.ML_KEM_768]
    for index in range(FLOOD_JOBS):
        a0, a1, a2 = buffer_addresses(FLOOD_QUEUE, index, params)
        desc = Descriptor(Opcode.ENCAPS, Pset.ML_KEM_768, tag=0xF000 + index, addr0=a0, addr1=a1, addr2=a2)
        place_descriptor(s, ring, index, desc)
        s.cmd("load", f"{a0:x}", f"{len(ek):x}", s.byte_file(f"ek{index}", ek))
        declare_buffers(s, Job(FLOOD_QUEUE, index, desc, index))
        plan["jobs"].append(dict(index=index, tag=desc.tag, addr0=a0))

    refuser_log2 = 8
    for number, queue in enumerate(refusers):
        kind = number % 3
        desc = flood_refused(queue, kind)
        status = engine.refusal(desc, queue, keystore, NUM_KEY_SLOTS)
        assert status is not None
        ring_j = ring_for(queue, refuser_log2)
        setup_queue(s, queue, ring_j)
        image = s.byte_file(f"q{queue}_refused", desc.encode())
        for entry in range(1 << refuser_log2):
            s.cmd("load", f"{ring_j.desc_address(entry):x}", "40", image)
        plan["rings"][queue] = (ring_j.log2, ring_j.cpl_base)
        plan["refusers"][queue] = dict(tag=desc.tag, status=int(status),
                                       key_estimate=engine.key_estimate(desc, NUM_KEY_SLOTS))

    (s.outdir / "flood.json").write_text(json.dumps(plan, indent=1))
    s.cmd("trace", "trace.txt")
    for queue in refusers:
        s.wr("q", queue, "Q_DOORBELL", 1 << refuser_log2)
    s.wr("q", FLOOD_QUEUE, "Q_DOORBELL", FLOOD_JOBS)
    # each ring is refilled half a ring at a time, so that it never runs dry while the flood lasts
    half = 1 << (refuser_log2 - 1)
    for lap in range(1, FLOOD_LAPS + 1):
        for queue in refusers:
            s.cmd("wait_ok", queue, lap * half, 400000)
            s.wr("q", queue, "Q_DOORBELL", ((lap + 2) * half) & ((2 << refuser_log2) - 1))
    s.cmd("wait_ok", FLOOD_QUEUE, FLOOD_JOBS, 2000000)
    for queue in refusers:
        s.cmd("wait_ok", queue, (FLOOD_LAPS + 2) * half, 400000)
    s.cmd("check_trace", "python3", "dv/tb/grantcheck.py")
    key, c = mlkem.encaps_internal(params, ek, engine.drbg_bytes(m_words))
    c_file = s.byte_file("c", c)
    key_file = s.byte_file("K", key)
    for job in plan["jobs"]:
        a0, a1, a2 = buffer_addresses(FLOOD_QUEUE, job["index"], params)
        s.cmd("check_mem", f"{a1:x}", f"{len(c):x}", c_file)
        s.cmd("check_mem", f"{a2:x}", "20", key_file)


TESTS.update({
    "refused_flood": test_refused_flood,
})


if __name__ == "__main__":
    sys.exit(main())
