"""Outcome of one job of the ML-DSA signing engine as seen at its ports, at
transaction level.

Written from the engine's interface specification: the job registers, the
configuration rules and their order, the buffers a job reads and the bus
words that hold them, the DRBG words of a hedged job, the outcome codes and
their detail, ITERATIONS, and the sigma written on OK. Cycle counts, the
order of reads and the split into bursts are timing and are not predicted.
Where the specification leaves the outcome to timing, the result lists every
outcome it allows.
"""

import enum
from dataclasses import dataclass, field

from . import mldsa

ADDR_BITS = 40
ADDR_LIMIT = 1 << ADDR_BITS
BUF_ALIGN = 16
MAX_CTX_LEN = 255
DRBG_WORDS = 4
DRBG_WORD_BYTES = 8
LOOP_LIMIT_FLOOR = 814
LOOP_LIMIT_CAP = 9362
BALL_BYTES = 2 * mldsa.SHAKE256_RATE
AXI_MAX_BURST_BYTES = 128


class Pset(enum.IntEnum):
    ML_DSA_44 = 0
    ML_DSA_65 = 1
    ML_DSA_87 = 2


PSET_PARAMS = {
    Pset.ML_DSA_44: mldsa.ML_DSA_44,
    Pset.ML_DSA_65: mldsa.ML_DSA_65,
    Pset.ML_DSA_87: mldsa.ML_DSA_87,
}


class Mode(enum.IntEnum):
    PURE = 0
    RAW = 1
    MU = 2


class Status(enum.IntEnum):
    OK = 0
    CONFIG_ERROR = 1
    SK_INVALID = 2
    LOOP_LIMIT = 3
    BUS_ERROR = 4
    ABORTED = 5


class Cfg(enum.IntEnum):
    OK = 0
    PSET = 1
    MODE = 2
    CTX_LEN = 3
    SK_ALIGN = 4
    MU_ALIGN = 5
    SIG_ALIGN = 6
    RANGE = 7


class Bus(enum.IntEnum):
    NONE = 0
    READ_SLVERR = 1
    READ_DECERR = 2
    WRITE_SLVERR = 3
    WRITE_DECERR = 4


class Resp(enum.IntEnum):
    OKAY = 0
    SLVERR = 2
    DECERR = 3


# register page


class Reg(enum.IntEnum):
    ID = 0x000
    CTRL = 0x004
    STATUS = 0x008
    JOB = 0x00C
    SK_ADDR_LO = 0x010
    SK_ADDR_HI = 0x014
    MSG_ADDR_LO = 0x018
    MSG_ADDR_HI = 0x01C
    MSG_LEN = 0x020
    CTX_ADDR_LO = 0x024
    CTX_ADDR_HI = 0x028
    CTX_LEN = 0x02C
    SIG_ADDR_LO = 0x030
    SIG_ADDR_HI = 0x034
    STREAM_ID = 0x038
    LOOP_LIMIT = 0x03C
    ITERATIONS = 0x040
    CYCLES = 0x044
    IRQ_STATUS = 0x048
    IRQ_ENABLE = 0x04C
    PARAMS = 0x050


ID_VALUE = 0x44530100
CTRL_START = 1 << 0
CTRL_ABORT = 1 << 1
STATUS_BUSY = 1 << 0
STATUS_INIT_DONE = 1 << 1
STATUS_START_IGNORED = 1 << 2
STATUS_ENDED = 1 << 3
STATUS_CODE_SHIFT = 8
STATUS_DETAIL_SHIFT = 16
JOB_PSET_SHIFT = 0
JOB_MODE_SHIFT = 4
JOB_HEDGED_BIT = 8
IRQ_DONE = 1 << 0
PARAMS_WIDE = 1 << 0
PARAMS_MIN_LOOP_SHIFT = 16


def loop_limit_accepted(value, min_loop_limit=LOOP_LIMIT_FLOOR):
    """A LOOP_LIMIT write is taken when min_loop_limit <= value <= 9362; others get SLVERR."""
    return min_loop_limit <= value <= LOOP_LIMIT_CAP


def status_word(code, detail=0, busy=False, init_done=True, start_ignored=False, ended=True):
    """STATUS value."""
    return (
        int(busy)
        | int(init_done) << 1
        | int(start_ignored) << 2
        | int(ended) << 3
        | (int(code) & 0xFF) << STATUS_CODE_SHIFT
        | (int(detail) & 0xF) << STATUS_DETAIL_SHIFT
    )


def params_word(data_width=128, min_loop_limit=LOOP_LIMIT_FLOOR):
    """PARAMS value of a build."""
    return int(data_width == 128) | min_loop_limit << PARAMS_MIN_LOOP_SHIFT


@dataclass
class Job:
    """The job registers as the engine takes them at START. Addresses are 40
    bits, MSG_LEN and CTX_LEN the whole 32-bit registers."""

    pset: int = Pset.ML_DSA_44
    mode: int = Mode.PURE
    hedged: bool = False
    sk_addr: int = 0
    msg_addr: int = 0
    msg_len: int = 0
    ctx_addr: int = 0
    ctx_len: int = 0
    sig_addr: int = 0
    stream_id: int = 0
    loop_limit: int = LOOP_LIMIT_FLOOR

    def __post_init__(self):
        for name in ("sk_addr", "msg_addr", "ctx_addr", "sig_addr"):
            if not 0 <= getattr(self, name) < ADDR_LIMIT:
                raise ValueError(f"{name} is a 40-bit address")
        for name, bits in (("pset", 2), ("mode", 2), ("msg_len", 32), ("ctx_len", 32), ("stream_id", 8),
                           ("loop_limit", 16)):
            if not 0 <= getattr(self, name) < 1 << bits:
                raise ValueError(f"{name} is {bits} bits")

    @property
    def params(self):
        return PSET_PARAMS[Pset(self.pset)]

    def job_word(self):
        return (
            (self.pset & 3) << JOB_PSET_SHIFT
            | (self.mode & 3) << JOB_MODE_SHIFT
            | int(self.hedged) << JOB_HEDGED_BIT
        )

    def register_writes(self):
        """(offset, value) pairs that program this job, JOB to LOOP_LIMIT."""
        writes = [(Reg.JOB, self.job_word())]
        for name, low in (("sk_addr", Reg.SK_ADDR_LO), ("msg_addr", Reg.MSG_ADDR_LO)):
            address = getattr(self, name)
            writes += [(low, address & 0xFFFFFFFF), (low + 4, address >> 32)]
        writes.append((Reg.MSG_LEN, self.msg_len))
        writes += [(Reg.CTX_ADDR_LO, self.ctx_addr & 0xFFFFFFFF), (Reg.CTX_ADDR_HI, self.ctx_addr >> 32)]
        writes.append((Reg.CTX_LEN, self.ctx_len))
        writes += [(Reg.SIG_ADDR_LO, self.sig_addr & 0xFFFFFFFF), (Reg.SIG_ADDR_HI, self.sig_addr >> 32)]
        writes += [(Reg.STREAM_ID, self.stream_id), (Reg.LOOP_LIMIT, self.loop_limit)]
        return [(int(offset), value) for offset, value in writes]

    @classmethod
    def from_registers(cls, registers):
        """Job from a dict of register offset to value, as read back."""
        def address(low):
            return registers.get(low, 0) & 0xFFFFFFFF | (registers.get(low + 4, 0) & 0xFF) << 32

        word = registers.get(Reg.JOB, 0)
        return cls(
            pset=(word >> JOB_PSET_SHIFT) & 3,
            mode=(word >> JOB_MODE_SHIFT) & 3,
            hedged=bool(word >> JOB_HEDGED_BIT & 1),
            sk_addr=address(Reg.SK_ADDR_LO),
            msg_addr=address(Reg.MSG_ADDR_LO),
            msg_len=registers.get(Reg.MSG_LEN, 0) & 0xFFFFFFFF,
            ctx_addr=address(Reg.CTX_ADDR_LO),
            ctx_len=registers.get(Reg.CTX_LEN, 0) & 0xFFFFFFFF,
            sig_addr=address(Reg.SIG_ADDR_LO),
            stream_id=registers.get(Reg.STREAM_ID, 0) & 0xFF,
            loop_limit=registers.get(Reg.LOOP_LIMIT, LOOP_LIMIT_FLOOR) & 0xFFFF,
        )


# buffers


@dataclass(frozen=True)
class Buffer:
    name: str
    address: int
    size: int
    output: bool = False

    @property
    def end(self):
        return self.address + self.size


def buffers(job):
    """Buffers of a job whose PSET and MODE are not reserved: sk, then ctx and
    message in PURE, the message in RAW, mu in MU, then sigma."""
    params = job.params
    used = [Buffer("sk", job.sk_addr, params.sk_bytes)]
    if job.mode == Mode.PURE:
        used.append(Buffer("ctx", job.ctx_addr, job.ctx_len))
    if job.mode == Mode.MU:
        used.append(Buffer("mu", job.msg_addr, mldsa.MU_BYTES))
    else:
        used.append(Buffer("message", job.msg_addr, job.msg_len))
    used.append(Buffer("sigma", job.sig_addr, params.sig_bytes, output=True))
    return used


def config_error(job):
    """The first configuration rule the job breaks, in the specification's order, or Cfg.OK."""
    if job.pset not in {int(p) for p in Pset}:
        return Cfg.PSET
    if job.mode not in {int(m) for m in Mode}:
        return Cfg.MODE
    if job.mode == Mode.PURE and job.ctx_len > MAX_CTX_LEN:
        return Cfg.CTX_LEN
    if job.sk_addr % BUF_ALIGN:
        return Cfg.SK_ALIGN
    if job.mode == Mode.MU and job.msg_addr % BUF_ALIGN:
        return Cfg.MU_ALIGN
    if job.sig_addr % BUF_ALIGN:
        return Cfg.SIG_ALIGN
    if any(buffer.end > ADDR_LIMIT for buffer in buffers(job)):
        return Cfg.RANGE
    return Cfg.OK


@dataclass(frozen=True)
class ReadSpan:
    """A buffer the job reads and the bus words that hold it. required is
    False for a read that the outcome allows but does not need."""

    name: str
    address: int
    size: int
    bus_start: int
    bus_end: int
    required: bool = True

    def covers(self, address):
        """The address lies in a bus word the engine reads for this buffer."""
        return self.size > 0 and self.bus_start <= address < self.bus_end


def read_span(buffer, data_width=128, required=True):
    """Reads start at the address rounded down to the bus width and end with the word holding the last byte."""
    word = data_width // 8
    if buffer.size == 0:
        return ReadSpan(buffer.name, buffer.address, 0, buffer.address, buffer.address, required)
    start = buffer.address - buffer.address % word
    end = -(-buffer.end // word) * word
    return ReadSpan(buffer.name, buffer.address, buffer.size, start, end, required)


# memory, randomness and faults


class Memory:
    """Sparse byte memory; bytes never written read as zero."""

    def __init__(self):
        self.bytes = {}

    def write(self, address, data):
        for offset, value in enumerate(data):
            self.bytes[address + offset] = value

    def read(self, address, length):
        return bytes(self.bytes.get(address + offset, 0) for offset in range(length))


def drbg_bytes(words):
    """Bytes of 64-bit DRBG words, byte 0 in bits 7:0 of each word."""
    return b"".join(int(word).to_bytes(DRBG_WORD_BYTES, "little") for word in words)


def drbg_words(data):
    return [int.from_bytes(data[i : i + DRBG_WORD_BYTES], "little") for i in range(0, len(data), DRBG_WORD_BYTES)]


@dataclass(frozen=True)
class ReadFault:
    """Every read beat whose bus word holds `address` gets `resp`."""

    address: int
    resp: Resp = Resp.SLVERR


@dataclass(frozen=True)
class WriteFault:
    """The write burst that carries the sigma byte at `address` gets `resp` on B."""

    address: int
    resp: Resp = Resp.SLVERR


def bus_detail(resp, write):
    if resp == Resp.SLVERR:
        return Bus.WRITE_SLVERR if write else Bus.READ_SLVERR
    if resp == Resp.DECERR:
        return Bus.WRITE_DECERR if write else Bus.READ_DECERR
    raise ValueError("a fault is SLVERR or DECERR")


# one job


@dataclass
class JobOutcome:
    """What a job shows at the ports.

    status and detail are the expected STATUS.CODE and DETAIL; allowed lists
    every (status, detail) the specification permits, the expected one
    first. sigma and sig_addr are set only for OK. signature is the accepted
    sigma whatever became of its write (None when no iteration passed). reads
    are the buffers read; a span with required False may or may not be read.
    drbg_words gives the least and most DRBG words the job may take.
    """

    status: Status
    detail: int = 0
    iterations: int = 0
    sigma: bytes = None
    sig_addr: int = None
    signature: bytes = None
    mu: bytes = None
    rnd: bytes = None
    reads: list = field(default_factory=list)
    drbg_words: tuple = (0, 0)
    trace: list = field(default_factory=list)
    allowed: list = field(default_factory=list)

    def __post_init__(self):
        if not self.allowed:
            self.allowed = [(self.status, int(self.detail))]

    def permits(self, status, detail):
        return (int(status), int(detail)) in {(int(s), int(d)) for s, d in self.allowed}

    @property
    def status_word(self):
        return status_word(self.status, self.detail)


def message_prime(job, memory):
    """M' as the engine forms it in PURE and RAW modes."""
    message = memory.read(job.msg_addr, job.msg_len)
    if job.mode == Mode.RAW:
        return message
    return mldsa.pure_message(message, memory.read(job.ctx_addr, job.ctx_len))


def run_job(job, memory, drbg=(), faults=(), data_width=128):
    """Run one job to its end.

    memory has read(address, length). drbg holds the 64-bit words the DRBG
    port offers (a hedged job needs four). faults are ReadFault and
    WriteFault entries. Returns a JobOutcome.
    """
    if data_width not in (64, 128):
        raise ValueError("the bus is 64 or 128 bits")
    cfg = config_error(job)
    if cfg != Cfg.OK:
        return JobOutcome(Status.CONFIG_ERROR, int(cfg))

    params = job.params
    inputs = [b for b in buffers(job) if not b.output]
    sigma_buffer = next(b for b in buffers(job) if b.output)
    sk = memory.read(job.sk_addr, params.sk_bytes)
    if job.mode == Mode.MU:
        mu = memory.read(job.msg_addr, mldsa.MU_BYTES)
    else:
        mu = mldsa.message_representative(sk[64:128], message_prime(job, memory))
    rnd = bytes(mldsa.RND_BYTES)
    if job.hedged:
        if len(drbg) < DRBG_WORDS:
            raise ValueError("a hedged job takes four DRBG words")
        rnd = drbg_bytes(list(drbg)[:DRBG_WORDS])
    drbg_taken = (DRBG_WORDS, DRBG_WORDS) if job.hedged else (0, 0)

    read_faults = [
        (bus_detail(f.resp, False), name)
        for f in faults
        if isinstance(f, ReadFault)
        for name in [b.name for b in inputs if read_span(b, data_width).covers(f.address)]
    ]
    write_faults = [
        bus_detail(f.resp, True)
        for f in faults
        if isinstance(f, WriteFault) and sigma_buffer.address <= f.address < sigma_buffer.end
    ]
    sk_in_range = mldsa.sk_decode(params, sk).in_range
    all_spans = [read_span(b, data_width) for b in inputs]

    # the sk is read whole before SK_INVALID; ctx and message reads race it
    if read_faults or not sk_in_range:
        optional = [read_span(b, data_width, required=b.name == "sk") for b in inputs]
        early_drbg = (0, DRBG_WORDS) if job.hedged else (0, 0)
        allowed = []
        if not sk_in_range:
            allowed.append((Status.SK_INVALID, 0))
        allowed += [(Status.BUS_ERROR, int(detail)) for detail, _ in read_faults]
        allowed = list(dict.fromkeys(allowed))
        status, detail = allowed[0]
        return JobOutcome(status, detail, 0, reads=optional, drbg_words=early_drbg, allowed=allowed)

    result = mldsa.sign_from_mu(params, sk, mu, rnd, max_iterations=job.loop_limit, ball_bytes=BALL_BYTES)
    common = dict(mu=mu, rnd=rnd, reads=all_spans, drbg_words=drbg_taken, trace=result.trace)
    if not result.accepted:
        return JobOutcome(Status.LOOP_LIMIT, 0, result.iterations, **common)
    if write_faults:
        allowed = list(dict.fromkeys((Status.BUS_ERROR, int(detail)) for detail in write_faults))
        status, detail = allowed[0]
        return JobOutcome(status, detail, result.iterations, signature=result.sigma, allowed=allowed, **common)
    return JobOutcome(Status.OK, 0, result.iterations, sigma=result.sigma, sig_addr=job.sig_addr,
                      signature=result.sigma, **common)
