"""Engine-level behaviour of Dorchester-PQC as seen at its ports, at transaction level.

Written from the interface specification: descriptors and completion records,
status codes, the buffers each operation reads and writes, key slots with
their ownership and bind generation, ring indices and the phase bit, and the
error cases. Cycle counts and the scheduler's choice of queue are timing and
are not predicted here; a caller gives the dispatch order. The scheduler's
charges, keys, first-job pass, refill condition and grant bound are given as
functions, so that a test can judge a grant order it has observed.
"""

import enum
from dataclasses import dataclass, field

from . import mlkem

DESC_BYTES = 64
REC_BYTES = 16
ADDR_BITS = 40
BUF_ALIGN = 16
INDEX_MASK_BITS = 13
GEN_BITS = 16
DRBG_WORD_BYTES = 8


class Opcode(enum.IntEnum):
    KEYGEN = 1
    ENCAPS = 2
    DECAPS = 3


class Pset(enum.IntEnum):
    ML_KEM_512 = 0
    ML_KEM_768 = 1
    ML_KEM_1024 = 2


PSET_PARAMS = {
    Pset.ML_KEM_512: mlkem.ML_KEM_512,
    Pset.ML_KEM_768: mlkem.ML_KEM_768,
    Pset.ML_KEM_1024: mlkem.ML_KEM_1024,
}


class Status(enum.IntEnum):
    OK = 0
    DESC_INVALID = 1
    SLOT_DENIED = 2
    SLOT_EMPTY = 3
    EK_INVALID = 4
    DK_INVALID = 5
    BUS_ERROR = 6
    ABORTED = 7


class Halt(enum.IntEnum):
    NONE = 0
    DESC_BUS = 1
    CPL_BUS = 2


# descriptor control word
OPCODE_SHIFT, OPCODE_MASK = 0, 0xF
PSET_SHIFT, PSET_MASK = 4, 0x3
KEY_SLOT_BIT = 6
FENCE_BIT = 7
SLOT_SHIFT, SLOT_MASK = 8, 0x7F
CTRL_RESERVED_MASK = 0xFFFF8000

# record info word
REC_INDEX_MASK = 0xFFFF
REC_STATUS_SHIFT, REC_STATUS_MASK = 16, 0xFF
REC_PHASE_BIT = 24
REC_INFO_RESERVED_MASK = 0xFE000000


@dataclass
class Descriptor:
    opcode: int
    pset: int
    key_slot: bool = False
    fence: bool = False
    slot: int = 0
    tag: int = 0
    addr0: int = 0
    addr1: int = 0
    addr2: int = 0
    ctrl_reserved: int = 0
    word1: int = 0
    tail: bytes = bytes(24)

    def encode(self):
        ctrl = (
            (self.opcode & OPCODE_MASK) << OPCODE_SHIFT
            | (self.pset & PSET_MASK) << PSET_SHIFT
            | int(self.key_slot) << KEY_SLOT_BIT
            | int(self.fence) << FENCE_BIT
            | (self.slot & SLOT_MASK) << SLOT_SHIFT
            | (self.ctrl_reserved & CTRL_RESERVED_MASK)
        )
        words = [ctrl, self.word1]
        image = b"".join(w.to_bytes(4, "little") for w in words)
        for value in (self.tag, self.addr0, self.addr1, self.addr2):
            image += value.to_bytes(8, "little")
        image += self.tail
        assert len(image) == DESC_BYTES
        return image

    @classmethod
    def decode(cls, image):
        if len(image) != DESC_BYTES:
            raise ValueError("a descriptor is 64 bytes")
        ctrl = int.from_bytes(image[0:4], "little")
        return cls(
            opcode=(ctrl >> OPCODE_SHIFT) & OPCODE_MASK,
            pset=(ctrl >> PSET_SHIFT) & PSET_MASK,
            key_slot=bool(ctrl >> KEY_SLOT_BIT & 1),
            fence=bool(ctrl >> FENCE_BIT & 1),
            slot=(ctrl >> SLOT_SHIFT) & SLOT_MASK,
            ctrl_reserved=ctrl & CTRL_RESERVED_MASK,
            word1=int.from_bytes(image[4:8], "little"),
            tag=int.from_bytes(image[8:16], "little"),
            addr0=int.from_bytes(image[16:24], "little"),
            addr1=int.from_bytes(image[24:32], "little"),
            addr2=int.from_bytes(image[32:40], "little"),
            tail=bytes(image[40:64]),
        )


@dataclass
class Record:
    tag: int
    index: int
    status: int
    phase: int
    cycles: int = 0

    def encode(self):
        info = (
            (self.index & REC_INDEX_MASK)
            | (self.status & REC_STATUS_MASK) << REC_STATUS_SHIFT
            | (self.phase & 1) << REC_PHASE_BIT
        )
        return (
            self.tag.to_bytes(8, "little")
            + info.to_bytes(4, "little")
            + self.cycles.to_bytes(4, "little")
        )

    @classmethod
    def decode(cls, image):
        """Decode 16 bytes; bits 31:25 of the info word must be zero."""
        if len(image) != REC_BYTES:
            raise ValueError("a record is 16 bytes")
        info = int.from_bytes(image[8:12], "little")
        if info & REC_INFO_RESERVED_MASK:
            raise ValueError(f"record info word {info:#010x} has reserved bits set")
        return cls(
            tag=int.from_bytes(image[0:8], "little"),
            index=info & REC_INDEX_MASK,
            status=(info >> REC_STATUS_SHIFT) & REC_STATUS_MASK,
            phase=(info >> REC_PHASE_BIT) & 1,
            cycles=int.from_bytes(image[12:16], "little"),
        )


# rings and indices


@dataclass
class Ring:
    """Both rings of a queue: 2^log2 entries, indices of log2 + 1 bits."""

    log2: int
    desc_base: int = 0
    cpl_base: int = 0

    def __post_init__(self):
        if not 1 <= self.log2 <= 12:
            raise ValueError("ring size 2^n needs n in 1..12")

    @property
    def entries(self):
        return 1 << self.log2

    @property
    def index_mask(self):
        return (1 << (self.log2 + 1)) - 1

    def wrap(self, index):
        return index & self.index_mask

    def advance(self, index, count=1):
        return self.wrap(index + count)

    def distance(self, later, earlier):
        return (later - earlier) & self.index_mask

    def desc_address(self, index):
        return self.desc_base + (index & (self.entries - 1)) * DESC_BYTES

    def record_address(self, index):
        return self.cpl_base + (index & (self.entries - 1)) * REC_BYTES

    def phase(self, index):
        """Inverse of bit n of the index, so the first lap carries phase 1."""
        return 1 ^ ((index >> self.log2) & 1)

    def doorbell_accepted(self, producer, cpl_index, current=None):
        """At most 2^n descriptors ahead of the completion index, and, given the current producer
        index, never moving it backwards."""
        ahead = self.distance(self.wrap(producer), cpl_index)
        if current is not None and ahead < self.distance(current, cpl_index):
            return False
        return ahead <= self.entries


# operations and their buffers


@dataclass(frozen=True)
class Buffer:
    field: str
    name: str
    length: int
    output: bool


def buffer_plan(desc):
    """Buffers the descriptor's operation uses, as the interface table gives them.
    Only meaningful for a descriptor that passes check_descriptor."""
    params = PSET_PARAMS[Pset(desc.pset)]
    ek = params.ek_bytes
    if desc.opcode == Opcode.KEYGEN:
        plan = [Buffer("addr0", "ek", ek, True)]
        if not desc.key_slot:
            plan.append(Buffer("addr1", "dk", params.dk_bytes, True))
        return plan
    if desc.opcode == Opcode.ENCAPS:
        return [
            Buffer("addr0", "ek", ek, False),
            Buffer("addr1", "c", params.ct_bytes, True),
            Buffer("addr2", "K", 32, True),
        ]
    plan = [] if desc.key_slot else [Buffer("addr0", "dk", params.dk_bytes, False)]
    return plan + [Buffer("addr1", "c", params.ct_bytes, False), Buffer("addr2", "K", 32, True)]


def descriptor_problems(desc, num_key_slots=64):
    """Reasons the descriptor gets DESC_INVALID; empty when it is valid."""
    problems = []
    if desc.opcode not in {int(o) for o in Opcode}:
        problems.append(f"opcode {desc.opcode}")
    if desc.pset not in {int(p) for p in Pset}:
        problems.append(f"parameter set {desc.pset}")
    if desc.ctrl_reserved:
        problems.append(f"reserved control bits {desc.ctrl_reserved:#x}")
    if desc.key_slot and desc.opcode == Opcode.ENCAPS:
        problems.append("KEY_SLOT on Encaps")
    if desc.key_slot and desc.slot >= num_key_slots:
        problems.append(f"slot {desc.slot} of {num_key_slots}")
    if problems:
        return problems
    for buffer in buffer_plan(desc):
        address = getattr(desc, buffer.field)
        if address % BUF_ALIGN:
            problems.append(f"{buffer.field} {address:#x} not 16-byte aligned")
        if address >> ADDR_BITS:
            problems.append(f"{buffer.field} {address:#x} above 40 bits")
    return problems


# key store


@dataclass
class KeySlot:
    owner: int = 0
    bound: bool = False
    full: bool = False
    generation: int = 0
    seed: bytes = bytes(64)
    rebound: bool = True


class KeyStore:
    """Slots of d || z, each bound to one queue, with a bind generation."""

    def __init__(self, num_slots=64, num_queues=16):
        self.num_queues = num_queues
        self.slots = [KeySlot() for _ in range(num_slots)]

    def _rebind(self, slot, owner, bound):
        entry = self.slots[slot]
        entry.owner = owner
        entry.bound = bound
        entry.full = False
        entry.seed = bytes(64)
        entry.generation = (entry.generation + 1) % (1 << GEN_BITS)
        entry.rebound = True

    def bind(self, slot, queue):
        if not (0 <= slot < len(self.slots) and 0 <= queue < self.num_queues):
            return False
        self._rebind(slot, queue, True)
        return True

    def unbind(self, slot):
        if not 0 <= slot < len(self.slots):
            return False
        self._rebind(slot, self.slots[slot].owner, False)
        return True

    def info(self, slot):
        """P_SLOT_INFO value. The owner field after an unbind is the last owner
        in this model, since the specification does not say."""
        entry = self.slots[slot]
        return (
            (entry.owner & 0x1F)
            | int(entry.bound) << 8
            | int(entry.full) << 9
            | entry.generation << 16
        )

    def owned_by(self, slot, queue):
        entry = self.slots[slot]
        return entry.bound and entry.owner == queue

    def status(self, slot, queue, need_full):
        if not self.owned_by(slot, queue):
            return Status.SLOT_DENIED
        if need_full and not self.slots[slot].full:
            return Status.SLOT_EMPTY
        return Status.OK

    def check(self, slot, queue, need_full):
        """The check at dispatch. A check by the owner arms the slot for a commit
        until the next bind or unbind, because the generation alone wraps."""
        if self.owned_by(slot, queue):
            self.slots[slot].rebound = False
        return self.status(slot, queue, need_full)

    def read(self, slot, queue):
        status = self.status(slot, queue, need_full=True)
        return status, (self.slots[slot].seed if status == Status.OK else None)

    def commit(self, slot, queue, generation, seed):
        entry = self.slots[slot]
        if not self.owned_by(slot, queue) or entry.generation != generation or entry.rebound:
            return Status.SLOT_DENIED
        entry.seed = bytes(seed)
        entry.full = True
        return Status.OK


# memory and randomness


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
    return b"".join(word.to_bytes(DRBG_WORD_BYTES, "little") for word in words)


def drbg_words(data):
    return [
        int.from_bytes(data[i : i + DRBG_WORD_BYTES], "little")
        for i in range(0, len(data), DRBG_WORD_BYTES)
    ]


def drbg_demand(desc):
    """DRBG bytes that a job of this descriptor takes when it runs to the end."""
    if desc.opcode == Opcode.KEYGEN:
        return 64
    if desc.opcode == Opcode.ENCAPS:
        return 32
    return 0


# register fields


def queue_status(enabled, busy, halted, forced, code=Halt.NONE, index=0):
    """Q_STATUS value."""
    return (
        int(enabled)
        | int(busy) << 1
        | int(halted) << 2
        | int(forced) << 3
        | (int(code) & 0xF) << 4
        | (index & ((1 << INDEX_MASK_BITS) - 1)) << 16
    )


def slot_command(slot, queue, bind):
    """P_SLOT_CMD write value."""
    return (slot & 0x7F) | (queue & 0x1F) << 8 | int(bind) << 16


# one job


@dataclass
class JobResult:
    status: Status
    refused: bool
    reads: list = field(default_factory=list)
    writes: list = field(default_factory=list)
    outputs: dict = field(default_factory=dict)
    drbg_used: bytes = b""
    slot_committed: bool = False

    def record(self, desc, index, ring, cycles=0):
        return Record(desc.tag, index, int(self.status), ring.phase(index), cycles)


def refusal(desc, queue, keystore, num_key_slots):
    """The scheduler's check at dispatch: a status for a refused descriptor,
    or None when the descriptor goes to a context."""
    if descriptor_problems(desc, num_key_slots):
        return Status.DESC_INVALID
    if desc.key_slot:
        status = keystore.check(desc.slot, queue, need_full=desc.opcode == Opcode.DECAPS)
        if status != Status.OK:
            return status
    return None


def run_job(desc, queue, memory, keystore, drbg, num_key_slots=None, before_commit=None):
    """Dispatch and run one descriptor of queue `queue` to its end.

    drbg(n) returns the next n DRBG bytes for this job. before_commit, when
    given, is called between dispatch and a KeyGen's slot commit so that a
    test can rebind the slot while the job runs. Memory and key store are
    updated as the engine would leave them.
    """
    if num_key_slots is None:
        num_key_slots = len(keystore.slots)
    refused = refusal(desc, queue, keystore, num_key_slots)
    if refused is not None:
        return JobResult(refused, refused=True)

    params = PSET_PARAMS[Pset(desc.pset)]
    plan = {buffer.name: buffer for buffer in buffer_plan(desc)}
    result = JobResult(Status.OK, refused=False)

    def read(name):
        buffer = plan[name]
        address = getattr(desc, buffer.field)
        result.reads.append((address, buffer.length))
        return memory.read(address, buffer.length)

    def write(name, data):
        buffer = plan[name]
        assert len(data) == buffer.length
        address = getattr(desc, buffer.field)
        result.writes.append((address, data))
        result.outputs[name] = data
        memory.write(address, data)

    if desc.opcode == Opcode.KEYGEN:
        generation = keystore.slots[desc.slot].generation if desc.key_slot else None
        result.drbg_used = drbg(64)
        d, z = result.drbg_used[:32], result.drbg_used[32:]
        ek, dk = mlkem.keygen_internal(params, d, z)
        write("ek", ek)
        if not desc.key_slot:
            write("dk", dk)
            return result
        if before_commit is not None:
            before_commit()
        result.status = keystore.commit(desc.slot, queue, generation, d + z)
        result.slot_committed = result.status == Status.OK
        return result

    if desc.opcode == Opcode.ENCAPS:
        ek = read("ek")
        result.drbg_used = drbg(32)
        outcome = mlkem.encaps(params, ek, result.drbg_used)
        if outcome.status == mlkem.EK_INVALID:
            result.status = Status.EK_INVALID
            return result
        write("c", outcome.ciphertext)
        write("K", outcome.key)
        return result

    if desc.key_slot:
        status, seed = keystore.read(desc.slot, queue)
        if status != Status.OK:
            result.status = status
            return result
        _, dk = mlkem.keygen_internal(params, seed[:32], seed[32:])
        c = read("c")
        write("K", mlkem.decaps_internal(params, dk, c))
        return result
    dk = read("dk")
    c = read("c")
    outcome = mlkem.decaps(params, dk, c)
    if outcome.status == mlkem.DK_INVALID:
        result.status = Status.DK_INVALID
        return result
    write("K", outcome.key)
    return result


# error cases

ERROR_TABLE = (
    # event, status, buffers touched, queue afterwards
    ("bad opcode, parameter set, reserved bit, slot or address", Status.DESC_INVALID, "none", "runs"),
    ("slot not bound to the queue", Status.SLOT_DENIED, "none", "runs"),
    ("slot rebound during a KeyGen to it", Status.SLOT_DENIED, "ek written, slot unchanged", "runs"),
    ("Decaps from an empty slot", Status.SLOT_EMPTY, "none", "runs"),
    ("ek coefficient 3329 or more", Status.EK_INVALID, "ek read, no output written", "runs"),
    ("dk hash check fails", Status.DK_INVALID, "dk and c read, no output written", "runs"),
    ("SLVERR or DECERR on the job's buffer read or write", Status.BUS_ERROR, "any", "runs"),
    ("queue disabled with a job in flight", Status.ABORTED, "any", "stops fetching"),
)


# scheduling rules (Scheduling section): charges, keys, passes, refills, bounds

WEIGHT_LCM = 840
REFUSE_CHARGE = 1024
CYCLES_CHARGE_MAX = (1 << 20) - 1

# idle-engine estimates E by operation, then parameter set; Decaps from a slot has its own row
ESTIMATES = {
    (Opcode.KEYGEN, False): (3000, 4300, 6000),
    (Opcode.ENCAPS, False): (3700, 5300, 7400),
    (Opcode.DECAPS, False): (5000, 7500, 10500),
    (Opcode.DECAPS, True): (7000, 10200, 14000),
}


def estimate(desc):
    """Estimate E charged when the descriptor is dispatched."""
    from_slot = desc.key_slot and desc.opcode == Opcode.DECAPS
    return ESTIMATES[(Opcode(desc.opcode), from_slot)][desc.pset]


def key_estimate(desc, num_key_slots=64):
    """Estimate in the key of a head on chip. A head that the fetch finds invalid is keyed with
    the refusal charge; one that the slot check refuses later keeps its operation's estimate."""
    if descriptor_problems(desc, num_key_slots):
        return REFUSE_CHARGE
    return estimate(desc)


def grant_charge(desc, outcome, num_key_slots=64):
    """Cycles charged for a grant: 'dispatch' charges E, 'refuse' and 'cancel' charge R."""
    if outcome == "dispatch":
        return estimate(desc)
    if outcome in ("refuse", "cancel"):
        return REFUSE_CHARGE
    raise ValueError(outcome)


def charge_units(cycles, weight):
    """Balance units for a charge of `cycles` at weight `weight`."""
    return cycles * (WEIGHT_LCM // weight)


def correction_units(charged, cycles, weight):
    """Balance change at a job's end: the estimate back, the measured count (capped) off."""
    return (charged - min(cycles, CYCLES_CHARGE_MAX)) * (WEIGHT_LCM // weight)


def key(balance, head_estimate, weight):
    """Key of an eligible queue: its balance half-way through its head job."""
    return balance - (head_estimate // 2) * (WEIGHT_LCM // weight)


def pass_waiting(holder, contenders, key_weights):
    """A pass holder counts as waiting unless a contender (eligible, or backlogged with no head on
    chip) has a heavier key weight. key_weights maps a queue to the weight of its current key, or
    for a queue with no head on chip to its register weight."""
    return all(key_weights[other] <= key_weights[holder] for other in contenders if other != holder)


def refill_due(eligible, in_debt, waiting):
    """A refill is due when a queue is eligible and every eligible queue other than a waiting pass
    holder is in debt."""
    return bool(eligible) and all(queue in in_debt for queue in eligible if queue not in waiting)


def grant_bound(estimate_q, overrun_q, key_estimate_j, weight_q, weight_j):
    """Most grants of queue j between two dispatches of a backlogged queue q, the first granted by
    key, counting grants made while q is eligible and considered and no pass holder waits, for a j
    considered at q's grant. The weights are those of the two queues' keys."""
    numerator = 2 * (estimate_q + overrun_q) * weight_j + weight_q * (key_estimate_j - REFUSE_CHARGE)
    return numerator // (2 * weight_q * REFUSE_CHARGE) + 2


# one queue, jobs in dispatch order


class QueueModel:
    """A queue's rings, indices and records with its jobs run one at a time.

    Running jobs one at a time in ring order gives the engine's results when
    no job reads a buffer that an unfenced older job of its queue writes and
    DRBG bytes are handed to jobs in dispatch order.
    """

    def __init__(self, number, ring, memory, keystore, num_key_slots=None):
        self.number = number
        self.ring = ring
        self.memory = memory
        self.keystore = keystore
        self.num_key_slots = num_key_slots
        self.producer = 0
        self.head = 0
        self.cpl_index = 0
        self.halted = False
        self.halt_code = Halt.NONE
        self.halt_index = 0
        self.enabled = True

    def post(self, descriptors):
        """Write descriptors at the producer index and ring the doorbell."""
        index = self.producer
        for desc in descriptors:
            self.memory.write(self.ring.desc_address(index), desc.encode())
            index = self.ring.advance(index)
        return self.doorbell(index)

    def doorbell(self, producer):
        if not self.ring.doorbell_accepted(producer, self.cpl_index, self.producer):
            return False
        self.producer = self.ring.wrap(producer)
        return True

    @property
    def backlogged(self):
        return self.producer != self.head and self.enabled and not self.halted

    def run_next(self, drbg, before_commit=None):
        """Fetch the head descriptor, run it, write its record. Returns
        (index, descriptor, JobResult, Record)."""
        if not self.backlogged:
            raise RuntimeError(f"queue {self.number} has nothing to run")
        index = self.head
        desc = Descriptor.decode(self.memory.read(self.ring.desc_address(index), DESC_BYTES))
        self.head = self.ring.advance(index)
        result = run_job(
            desc, self.number, self.memory, self.keystore, drbg, self.num_key_slots, before_commit
        )
        record = result.record(desc, index, self.ring)
        self.memory.write(self.ring.record_address(index), record.encode())
        self.cpl_index = self.ring.advance(index)
        return index, desc, result, record

    def run_all(self, drbg):
        results = []
        while self.backlogged:
            results.append(self.run_next(drbg))
        return results

    def halt(self, code, failed_index):
        """A bus error on the fetch or the record write of failed_index. Jobs
        without a record are dropped, and the halt index is the first
        descriptor without a record, which is Q_CPL_INDEX."""
        self.halted = True
        self.halt_code = Halt(code)
        self.halt_index = self.cpl_index
        return self.halt_index

    def resize(self, log2):
        """A Q_RING_LOG2 write, refused while the queue is enabled, for a size outside 1 to 12, and
        while its ring holds a descriptor. Every index keeps its value modulo 2^(n+1) of the new
        size."""
        if self.enabled or not 1 <= log2 <= 12:
            return False
        if not self.producer == self.head == self.cpl_index:
            return False
        self.ring = Ring(log2, self.ring.desc_base, self.ring.cpl_base)
        self.producer = self.ring.wrap(self.producer)
        self.head = self.ring.wrap(self.head)
        self.cpl_index = self.ring.wrap(self.cpl_index)
        return True

    def restart(self, index):
        if not self.halted:
            return False
        self.head = self.cpl_index = self.ring.wrap(index)
        self.halted = False
        self.halt_code = Halt.NONE
        return True


class DrbgStream:
    """Bytes from a list of 64-bit words, handed out in request order."""

    def __init__(self, words):
        self.data = drbg_bytes(words)
        self.position = 0

    def __call__(self, length):
        if self.position + length > len(self.data):
            raise RuntimeError("the DRBG stream ran out")
        chunk = self.data[self.position : self.position + length]
        self.position += length
        return chunk


class DrbgLedger:
    """Attributes DRBG bytes to jobs from their outputs.

    The specification has each job take its words as one uninterrupted run,
    but does not order the runs of two jobs in flight. claim() tries the
    word-aligned runs near the first unclaimed byte and takes the first one
    that reproduces the job's outputs.
    """

    def __init__(self, words, window=24):
        self.data = drbg_bytes(words)
        self.claimed = [False] * len(self.data)
        self.window = window

    def claim(self, length, reproduces):
        try:
            first = self.claimed.index(False)
        except ValueError:
            return None
        last = min(first + self.window * DRBG_WORD_BYTES, len(self.data) - length)
        for start in range(first, last + 1, DRBG_WORD_BYTES):
            if any(self.claimed[start : start + length]):
                continue
            run = self.data[start : start + length]
            if reproduces(run):
                self.claimed[start : start + length] = [True] * length
                return run
        return None

    def claim_keygen(self, params, ek):
        return self.claim(64, lambda run: mlkem.keygen_internal(params, run[:32], run[32:])[0] == ek)

    def claim_encaps(self, params, ek, c):
        return self.claim(32, lambda run: mlkem.encaps_internal(params, ek, run)[1] == c)


class RecordChecker:
    """Checks record writes as they are seen on the bus: each queue's records
    in ring order at their ring addresses, with the phase of their index."""

    def __init__(self, rings, start_indices=None):
        self.rings = dict(rings)
        self.expected = {q: 0 for q in self.rings}
        if start_indices:
            self.expected.update(start_indices)

    def observe(self, queue, address, image):
        ring = self.rings[queue]
        index = self.expected[queue]
        record = Record.decode(image)
        problems = []
        if address != ring.record_address(index):
            problems.append(f"address {address:#x}, expected {ring.record_address(index):#x}")
        if record.index != index:
            problems.append(f"index {record.index}, expected {index}")
        if record.phase != ring.phase(index):
            problems.append(f"phase {record.phase}, expected {ring.phase(index)}")
        if record.status not in {int(s) for s in Status}:
            problems.append(f"status {record.status}")
        if problems:
            raise AssertionError(f"queue {queue} record: " + "; ".join(problems))
        self.expected[queue] = ring.advance(index)
        return record
