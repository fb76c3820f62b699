"""Script and plan of the constrained-random top-level test, drawn from a seed and the build."""

import hashlib
import json
import random

from dv.model import engine, mlkem
from dv.model.engine import Descriptor, Opcode, Pset

OKAY, SLVERR, DECERR = 0, 2, 3
PRIV_PAGE = 0x20000
FILL = 0xA5
INIT_CYCLES = 1000

DESC_AREA = 0x3A_0000_0000
CPL_AREA = 0x3B_0000_0000
BUFFER_AREA = 0x5C_0000_0000
QUEUE_STRIDE = 0x10_0000
BUFFER_STRIDE = 0x100_0000
JOB_STRIDE = 0x4000
# rings and buffers of the run after an engine reset lie apart from those of the first run
RESET_AREA = 0x8000_0000

SIZES = (512, 768, 1024)
PSET_BY_SIZE = {512: Pset.ML_KEM_512, 768: Pset.ML_KEM_768, 1024: Pset.ML_KEM_1024}
DRBG_LOAD = 1000

# job kinds and their odds
KINDS = {
    "keygen": 12, "keygen_slot": 8, "encaps": 12, "decaps": 10, "decaps_flip": 4,
    "decaps_slot": 4, "chain": 10, "invalid": 3, "denied": 3, "ek_invalid": 3, "dk_invalid": 3,
    "read_fault": 3, "write_fault": 3,
}


def buffers(queue, seq, params, area=0):
    """Three buffers of one job, the first 48 bytes short of a 4 KB boundary."""
    base = area + BUFFER_AREA + queue * BUFFER_STRIDE + seq * JOB_STRIDE + 0xFD0
    a0 = base
    a1 = a0 + ((max(params.ek_bytes, params.dk_bytes) + 0x3F) & ~0x3F) + 0x40
    a2 = a1 + ((max(params.dk_bytes, params.ct_bytes) + 0x3F) & ~0x3F) + 0x40
    return a0, a1, a2


class Generator:
    def __init__(self, script, seed, build, wide=False):
        self.s = script
        self.seed = seed
        self.wide = wide
        self.queues = build["NUM_QUEUES"]
        self.slots = build["NUM_KEY_SLOTS"]
        self.width = build["AXI_DATA_WIDTH"]
        label = f"random {seed} {self.queues} {self.slots} {self.width}"
        if wide:
            label = "wide " + label
        self.rng = random.Random(hashlib.sha256(label.encode()).digest())
        self.keys = {}
        self.fresh_state(0)

    def fresh_state(self, area):
        self.area = area
        self.plan = {"seed": self.seed, "build": dict(NUM_QUEUES=self.queues, NUM_KEY_SLOTS=self.slots,
                                                      AXI_DATA_WIDTH=self.width),
                     "rings": {}, "jobs": {}, "memory": [], "faults": [], "fill": FILL, "wide": self.wide}
        self.rings = {}
        self.posted = {}
        self.rung = {}
        self.slot_used = set()
        self.own_slot = {}
        self.drbg_demand = 0

    # helpers

    def load(self, address, data, stem):
        self.s.cmd("load", f"{address:x}", f"{len(data):x}", self.s.byte_file(stem, data))
        self.plan["memory"].append({"at": address, "hex": data.hex()})

    def fill(self, address, length):
        self.s.cmd("fill", f"{address:x}", f"{length:x}", f"{FILL:x}")
        self.plan["memory"].append({"at": address, "fill": length})

    def key_pair(self, size, number):
        if (size, number) not in self.keys:
            label = f"random key {size} {number}"
            d = hashlib.sha3_256((label + " d").encode()).digest()
            z = hashlib.sha3_256((label + " z").encode()).digest()
            self.keys[(size, number)] = mlkem.keygen_internal(mlkem.PARAMETER_SETS[size], d, z)
        return self.keys[(size, number)]

    def ciphertext(self, size, ek, label):
        m = hashlib.sha3_256(f"random m {self.seed} {label}".encode()).digest()
        return mlkem.encaps_internal(mlkem.PARAMETER_SETS[size], ek, m)[1]

    def timing(self):
        rng = self.rng
        rd_low = rng.choice((1, 1, 10, 50, 100, 300))
        wr_low = rng.choice((1, 1, 10, 50, 100, 300))
        profile = [rd_low, rd_low + rng.choice((0, 20, 150, 400)),
                   wr_low, wr_low + rng.choice((0, 20, 150, 400))]
        profile += [rng.choice((30, 60, 90, 100)) for _ in range(5)]
        self.s.cmd("timing", *profile)
        self.s.cmd("interleave", rng.randint(0, 1))
        mode = rng.choice((0, 2, 2))
        self.s.cmd("drbg_stall", mode, rng.choice((0, 5, 50)), rng.choice((10, 100, 400, 800)))

    # descriptors

    def descriptor(self, queue, seq, kind, size, fence, chain):
        """Descriptor, data to load and faults of one job; returns the plan entry."""
        rng = self.rng
        params = mlkem.PARAMETER_SETS[size]
        a0, a1, a2 = buffers(queue, seq, params, self.area)
        pset = PSET_BY_SIZE[size]
        tag = rng.getrandbits(64)
        desc = Descriptor(Opcode.ENCAPS, pset, fence=fence, tag=tag, addr0=a0, addr1=a1, addr2=a2)
        loads = []
        faults = []
        regions = True
        slot = self.own_slot.get(queue)
        if kind == "keygen":
            desc.opcode, desc.addr2 = Opcode.KEYGEN, 0
        elif kind == "keygen_slot":
            desc.opcode, desc.key_slot, desc.slot, desc.addr1, desc.addr2 = Opcode.KEYGEN, True, slot, 0, 0
            chain["ek"] = a0
        elif kind in ("encaps", "ek_invalid"):
            ek = chain.pop("ek", None) if kind == "encaps" else None
            if ek is not None:
                desc.addr0 = ek
                desc.fence = True
                chain["c"] = a1
            else:
                ek, _ = self.key_pair(size, rng.randint(0, 1))
                if kind == "ek_invalid":
                    ek = invalid_ek(params, ek, rng)
                loads.append((a0, ek))
            if kind == "ek_invalid":
                regions = "inputs"
        elif kind in ("decaps", "decaps_flip", "dk_invalid"):
            desc.opcode = Opcode.DECAPS
            ek, dk = self.key_pair(size, rng.randint(0, 1))
            c = self.ciphertext(size, ek, f"{queue} {seq}")
            if kind == "decaps_flip":
                c = flip(c, rng.randrange(8 * len(c)))
            if kind == "dk_invalid":
                dk = bad_hash(params, dk, rng)
                regions = "inputs"
            loads += [(a0, dk), (a1, c)]
        elif kind == "decaps_slot":
            desc.opcode, desc.key_slot, desc.slot, desc.addr0 = Opcode.DECAPS, True, slot, 0
            c_at = chain.pop("c", None)
            if c_at is not None:
                desc.addr1 = c_at
                desc.fence = True
            else:
                ek, _ = self.key_pair(size, 0)
                loads.append((a1, self.ciphertext(size, ek, f"slot {queue} {seq}")))
        elif kind == "denied":
            desc.opcode = rng.choice((Opcode.KEYGEN, Opcode.DECAPS))
            desc.key_slot, desc.slot, desc.addr0 = True, self.foreign_slot(queue), 0
            if desc.opcode == Opcode.KEYGEN:
                desc.addr0, desc.addr1, desc.addr2 = a0, 0, 0
            else:
                ek, _ = self.key_pair(size, 0)
                loads.append((a1, self.ciphertext(size, ek, f"denied {queue} {seq}")))
        elif kind == "invalid":
            invalid_fields(desc, rng, self.slots)
            regions = False
        elif kind in ("read_fault", "write_fault"):
            desc.opcode = rng.choice((Opcode.ENCAPS, Opcode.DECAPS) if kind == "read_fault"
                                     else (Opcode.KEYGEN, Opcode.ENCAPS, Opcode.DECAPS))
            if desc.opcode == Opcode.KEYGEN:
                desc.addr2 = 0
            ek, dk = self.key_pair(size, rng.randint(0, 1))
            if desc.opcode == Opcode.ENCAPS:
                loads.append((a0, ek))
            elif desc.opcode == Opcode.DECAPS:
                loads += [(a0, dk), (a1, self.ciphertext(size, ek, f"fault {queue} {seq}"))]
            plan = engine.buffer_plan(desc)
            candidates = [b for b in plan if b.output == (kind == "write_fault")]
            target = rng.choice(candidates)
            address = getattr(desc, target.field)
            offset = rng.randrange(0, target.length, 16)
            resp = rng.choice((SLVERR, DECERR))
            faults.append({"site": "read" if kind == "read_fault" else "write", "lo": address + offset,
                           "hi": address + offset + 16, "resp": resp})
        assert not engine.descriptor_problems(desc, self.slots) or kind == "invalid", (kind, desc)
        return desc, loads, faults, regions

    def foreign_slot(self, queue):
        owned = set(self.own_slot.values())
        choices = [s for s in range(self.slots) if s not in owned]
        if (self.rng.random() < 0.5 or not choices) and len(self.own_slot) > 1:
            choices = [s for q, s in self.own_slot.items() if q != queue]
        if self.rng.random() < 0.1 and self.own_slot.get(queue) != self.slots - 1:
            return self.slots - 1
        return self.rng.choice(choices)

    def post(self, queue, kind, size, fence, chain, cut=False):
        rng = self.rng
        ring = self.rings[queue]
        seq = len(self.posted[queue])
        if seq >= ring.entries:
            # the ring entry is free once its previous descriptor has a record
            self.doorbell(queue)
            self.s.cmd("wait_ok", queue, seq - ring.entries + 1, 2000000)
            self.s.cmd("wait", 8)
        desc, loads, faults, regions = self.descriptor(queue, seq, kind, size, fence, chain)
        index = ring.wrap(seq)
        self.load(ring.desc_address(index), desc.encode(), f"q{queue}_d{seq}")
        for address, data in loads:
            self.load(address, data, f"q{queue}_s{seq}_{address & 0xFFFF:x}")
        if not engine.descriptor_problems(desc, self.slots):
            for buffer in engine.buffer_plan(desc):
                address = getattr(desc, buffer.field)
                if regions is True or (regions == "inputs" and not buffer.output):
                    self.s.cmd("region", queue, f"{address:x}", f"{buffer.length:x}",
                               "out" if buffer.output else "in")
                if buffer.output:
                    self.fill(address, buffer.length)
        for fault in faults:
            self.s.cmd("fault", f"{fault['lo']:x}", f"{fault['hi']:x}", fault["resp"],
                       1 if fault["site"] == "read" else 2)
            self.plan["faults"].append(dict(fault, queue=queue, seq=seq))
        self.drbg_demand += engine.drbg_demand(desc) // 8
        self.posted[queue].append({"seq": seq, "index": index, "kind": kind,
                                   "desc": desc.encode().hex(), "cut": cut})
        return seq

    # the run

    def run(self):
        s = self.s
        s.cmd("seed", self.seed)
        s.cmd("trace", "trace.txt")
        self.epoch(3)
        plan = self.plan
        if self.wide:
            self.reset_in_traffic()
            self.fresh_state(RESET_AREA)
            self.plan["after_reset"] = True
            s.cmd("note", "run after the reset")
            s.cmd("fault_clear")
            s.cmd("clear")
            self.reset_values()
            self.epoch(2)
            plan = {"epochs": [plan, self.plan]}
        (s.outdir / "plan.json").write_text(json.dumps(plan))
        s.cmd("check_trace", "python3", "dv/tb/randcheck.py")

    def reset_in_traffic(self):
        """Jobs posted to a few queues, and an engine reset while they run; they may end without
        records."""
        s, rng = self.s, self.rng
        s.cmd("note", "reset in traffic")
        chunk = [rng.getrandbits(64) for _ in range(64)]
        s.cmd("drbg_load", len(chunk), s.word_file("drbg", chunk))
        for queue in rng.sample(range(self.queues), min(self.queues, rng.randint(2, 6))):
            for _ in range(rng.randint(1, 2)):
                kind = rng.choice(("keygen", "encaps", "decaps", "decaps_flip"))
                self.post(queue, kind, rng.choice(SIZES), False, {}, cut=True)
            self.doorbell(queue)
        s.cmd("wait", rng.choice((100, 1000, 3000, 8000)))
        s.cmd("reset", rng.choice((1, 5, 16)))
        # the engine may still issue a request in the cycle the reset is asked for, so the rings
        # and regions are dropped one cycle later, when it is in reset
        s.cmd("wait", 1)

    def reset_values(self):
        """Registers and slots read back for their reset values, from the first cycle after the reset."""
        for queue in range(self.queues):
            for name in ("Q_DESC_BASE_LO", "Q_CPL_BASE_LO", "Q_RING_LOG2", "Q_CTRL", "Q_DOORBELL",
                         "Q_HEAD", "Q_CPL_INDEX", "Q_STATUS", "Q_IRQ_STATUS", "Q_IRQ_ENABLE"):
                self.s.cmd("peek", "q", queue, name, 0, "user")
            self.s.cmd("peek", "p", 0, "P_WEIGHT", f"{queue:x}", "priv")
        for name in ("P_QUANTUM", "P_FORCE_DISABLE"):
            self.s.cmd("peek", "p", 0, name, 0, "priv")
        for slot in range(self.slots):
            self.s.cmd("peek", "p", 0, "P_SLOT_INFO", f"{slot:x}", "priv")

    def epoch(self, phases):
        s, rng = self.s, self.rng
        jobs_per_queue = max(2, 56 // self.queues)
        self.timing()
        s.cmd("wait_init", INIT_CYCLES)
        s.cmd("watchdog", 400000 + 30000 * jobs_per_queue * self.queues)

        # queues, weights and slots
        s.cmd("wr", "p", 0, "P_QUANTUM", 0, f"{rng.choice((64, 512, 512, 4096)):x}", "priv", OKAY, 0)
        slot_choices = rng.sample(range(self.slots), min(self.slots, max(2, self.queues // 2)))
        for queue in range(self.queues):
            log2 = rng.choice((1, 1, 2, 2, 3, 5, 12))
            ring = engine.Ring(log2, self.area + DESC_AREA + queue * QUEUE_STRIDE,
                               self.area + CPL_AREA + queue * QUEUE_STRIDE)
            self.rings[queue] = ring
            self.posted[queue] = []
            self.plan["rings"][queue] = [log2, ring.desc_base, ring.cpl_base]
            s.cmd("ring", queue, f"{ring.desc_base:x}", f"{ring.cpl_base:x}", log2, 0)
            for name, value in (("Q_DESC_BASE_LO", ring.desc_base & 0xFFFFFFFF),
                                ("Q_DESC_BASE_HI", ring.desc_base >> 32),
                                ("Q_CPL_BASE_LO", ring.cpl_base & 0xFFFFFFFF),
                                ("Q_CPL_BASE_HI", ring.cpl_base >> 32), ("Q_RING_LOG2", log2),
                                ("Q_CTRL", 1)):
                s.cmd("wr", "q", queue, name, 0, f"{value:x}", "user", OKAY, 0)
            s.cmd("wr", "p", 0, "P_WEIGHT", f"{queue:x}", f"{rng.randint(1, 8):x}", "priv", OKAY, 0)
            if self.wide:
                s.cmd("wr", "q", queue, "Q_IRQ_ENABLE", 0, f"{rng.choice((0, 1, 2, 3, 3)):x}", "user", OKAY, 0)
        for queue, slot in zip(rng.sample(range(self.queues), len(slot_choices)), slot_choices):
            self.own_slot[queue] = slot
            self.slot_command(slot, queue, True)

        per_phase = [[] for _ in range(phases)]
        for queue in range(self.queues):
            for _ in range(jobs_per_queue):
                per_phase[rng.randrange(phases)].append(queue)
        drbg_at = 0
        for phase in range(phases):
            s.cmd("note", f"phase {phase}")
            self.timing()
            words = 16 * len(per_phase[phase]) + 64
            while drbg_at < words * (phase + 1):
                chunk = [rng.getrandbits(64) for _ in range(DRBG_LOAD)]
                s.cmd("drbg_load", len(chunk), s.word_file("drbg", chunk))
                drbg_at += DRBG_LOAD
            if self.wide:
                self.wide_phase(per_phase[phase])
            else:
                self.phase(phase, per_phase[phase])
            for queue in range(self.queues):
                s.cmd("wait_ok", queue, len(self.posted[queue]), 3000000)

        # a Decaps from every owned slot, so that its last contents are checked against the model
        if self.wide:
            s.cmd("note", "slot probes")
            for queue in sorted(self.own_slot):
                self.post(queue, "decaps_slot", rng.choice(SIZES), False, {})
                self.doorbell(queue)
            for queue in sorted(self.own_slot):
                s.cmd("wait_ok", queue, len(self.posted[queue]), 3000000)

        # final state of every queue and slot
        s.cmd("wait", 200)
        for queue in range(self.queues):
            for name in ("Q_HEAD", "Q_CPL_INDEX", "Q_STATUS", "Q_IRQ_STATUS", "Q_DOORBELL"):
                s.cmd("peek", "q", queue, name, 0, "user")
        for slot in range(self.slots):
            s.cmd("peek", "p", 0, "P_SLOT_INFO", f"{slot:x}", "priv")
        self.plan["jobs"] = self.posted
        self.plan["own_slot"] = self.own_slot

    def doorbell(self, queue):
        if self.rung.get(queue) != len(self.posted[queue]):
            self.rung[queue] = len(self.posted[queue])
            producer = self.rings[queue].wrap(len(self.posted[queue]))
            self.s.cmd("wr", "q", queue, "Q_DOORBELL", 0, f"{producer:x}", "user", OKAY, 0)

    def slot_command(self, slot, queue, bind):
        value = engine.slot_command(slot, queue, bind)
        self.s.cmd("poll", "p", 0, "P_SLOT_CMD", 0, 0, f"{1 << 31:x}", "priv", 5000)
        self.s.cmd("wr", "p", 0, "P_SLOT_CMD", 0, f"{value:x}", "priv", OKAY, 0)
        self.s.cmd("poll", "p", 0, "P_SLOT_CMD", 0, 0, f"{1 << 31:x}", "priv", 5000)

    def phase(self, phase, queues):
        rng = self.rng
        batches = {}
        for queue in queues:
            batches.setdefault(queue, 0)
            batches[queue] += 1
        order = list(batches)
        rng.shuffle(order)
        # one queue halts on a fetch or record fault, one is disabled, one slot is rebound
        # up to two queues halt on a fetch or record fault and up to two are disabled
        halting = [q for q in order if q not in self.own_slot and batches[q] <= self.rings[q].entries]
        halting = rng.sample(halting, min(len(halting), rng.choice((0, 1, 1, 2))))
        disabling = [q for q in order if q not in halting]
        disabling = rng.sample(disabling, min(len(disabling), rng.choice((0, 1, 2, 2))))
        events = []
        for queue in order:
            chain = {}
            first = len(self.posted[queue])
            if queue in halting:
                self.halt_fault(queue, rng.randrange(first, first + batches[queue]))
            for number in range(batches[queue]):
                kind = self.pick_kind(queue, chain)
                if queue in halting and kind in ("keygen_slot", "decaps_slot", "chain"):
                    kind = "encaps"
                if kind == "chain":
                    kinds = ["keygen_slot", "encaps", "decaps_slot"]
                else:
                    kinds = [kind]
                size = rng.choice(SIZES)
                for part in kinds:
                    self.post(queue, part, size if part != "keygen" else rng.choice(SIZES),
                              rng.random() < 0.2, chain)
            self.ring_and_step(queue, first, queue in disabling, events, 0.7)
        self.end_phase(events, halting, 3000000)

    def peek(self):
        rng = self.rng
        if self.wide:
            for _ in range(rng.choice((0, 1, 1, 2))):
                queue = rng.randrange(self.queues)
                what = rng.randrange(4)
                if what == 0:
                    self.s.cmd("wr", "q", queue, "Q_IRQ_STATUS", 0, f"{rng.randint(1, 3):x}", "user", OKAY, 0)
                elif what == 1:
                    self.s.cmd("wr", "q", queue, "Q_IRQ_ENABLE", 0, f"{rng.randint(0, 3):x}", "user", OKAY, 0)
                else:
                    self.s.cmd("peek", "q", queue, "Q_IRQ_STATUS", 0, "user")
        for _ in range(rng.choice((0, 1, 2))):
            what = rng.randrange(3)
            if what == 0:
                self.s.cmd("peek", "q", rng.randrange(self.queues), "Q_CPL_INDEX", 0, "user")
            elif what == 1:
                self.s.cmd("peek", "p", 0, "P_SLOT_INFO", f"{rng.choice(list(self.own_slot.values()) or [0]):x}", "priv")
            else:
                queue = rng.randrange(self.queues)
                if rng.random() < 0.5:
                    self.s.cmd("wr", "p", 0, "P_WEIGHT", f"{queue:x}", f"{rng.randint(1, 8):x}", "priv", OKAY, 0)
                self.s.cmd("peek", "p", 0, "P_WEIGHT", f"{queue:x}", "priv")

    def wide_phase(self, queues):
        """A phase in which halts also hit queues that own a key slot, with jobs on the slot in
        flight, and a queue may be disabled and halt in the same phase."""
        rng = self.rng
        batches = {}
        for queue in queues:
            batches.setdefault(queue, 0)
            batches[queue] += 1
        order = list(batches)
        rng.shuffle(order)
        fits = [q for q in order if batches[q] <= self.rings[q].entries]
        owners = [q for q in fits if q in self.own_slot]
        halting = rng.sample(owners, min(len(owners), rng.choice((1, 1, 2))))
        others = [q for q in fits if q not in halting]
        halting += rng.sample(others, min(len(others), rng.choice((0, 0, 1))))
        disabling = rng.sample(order, min(len(order), rng.choice((0, 1, 2))))
        if halting and rng.random() < 0.6:
            both = rng.choice(halting)
            if both not in disabling:
                disabling.append(both)
        events = []
        for queue in order:
            chain = {}
            first = len(self.posted[queue])
            # a halting queue posts no more than its ring holds, so the script never waits on it
            room = self.rings[queue].entries - batches[queue]
            plan = []
            for _ in range(batches[queue]):
                kind = self.pick_kind(queue, chain)
                if queue in halting and kind == "chain":
                    if room >= 2:
                        room -= 2
                    else:
                        kind = rng.choice(("keygen_slot", "decaps_slot"))
                kinds = ["keygen_slot", "encaps", "decaps_slot"] if kind == "chain" else [kind]
                plan.append((kinds, rng.choice(SIZES)))
            if queue in halting and queue in self.own_slot:
                # a KeyGen to the slot and a Decaps from it, for the halt to meet
                drop = 1 if room >= 1 or len(plan) < 2 else 2
                at = rng.randrange(len(plan) - drop + 1)
                plan[at:at + drop] = [(["keygen_slot", "decaps_slot"], rng.choice(SIZES))]
            if queue in halting:
                seqs = []
                for kinds, _ in plan:
                    for part in kinds:
                        seqs.append(part)
                end = first + len(seqs)
                targets = []
                for number, part in enumerate(seqs):
                    if part in ("keygen_slot", "decaps_slot"):
                        targets += [("record", first + number), ("fetch", first + number + 1)]
                targets = [(site, seq) for site, seq in targets if seq < end]
                if targets and rng.random() < 0.8:
                    site, seq = rng.choice(targets)
                    self.halt_fault(queue, seq, site)
                else:
                    self.halt_fault(queue, rng.randrange(first, end))
            assert queue not in halting or sum(len(k) for k, _ in plan) <= self.rings[queue].entries
            for kinds, size in plan:
                for part in kinds:
                    self.post(queue, part, size if part != "keygen" else rng.choice(SIZES),
                              rng.random() < 0.2, chain)
            self.ring_and_step(queue, first, queue in disabling, events, 0.5)
        self.end_phase(events, halting, 300000)

    def ring_and_step(self, queue, first, disable, events, rebind_odds):
        """Ring the doorbell of a queue whose jobs from `first` on are posted, queue its disable
        and perhaps a rebind of its slot, wait, and let some of the phase's events happen."""
        s, rng = self.s, self.rng
        self.doorbell(queue)
        if disable:
            events.append(("disable", queue))
        slot = self.own_slot.get(queue)
        if slot is not None and any(p["kind"] in ("keygen_slot", "decaps_slot")
                                    for p in self.posted[queue][first:]) and rng.random() < rebind_odds:
            events.append(("rebind", queue))
        s.cmd("wait", rng.choice((0, 0, 50, 300, 1500)))
        self.peek()
        while events and rng.random() < 0.5:
            self.event(*events.pop(0))

    def end_phase(self, events, halting, halt_wait):
        """Let the phase's remaining events happen, then restart each halting queue once its
        halt is seen, waiting at most `halt_wait` cycles for it."""
        while events:
            self.event(*events.pop(0))
        for queue in halting:
            self.s.cmd("restart", queue, halt_wait)

    def halt_fault(self, queue, seq, site=None):
        rng = self.rng
        ring = self.rings[queue]
        index = ring.wrap(seq)
        if site == "fetch" or (site is None and rng.random() < 0.5):
            lo, site, rw, length = ring.desc_address(index), "fetch", 1, 64
        else:
            lo, site, rw, length = ring.record_address(index), "record", 2, 16
        resp = rng.choice((SLVERR, DECERR))
        self.s.cmd("fault_once", f"{lo:x}", f"{lo + length:x}", resp, rw)
        self.plan["faults"].append({"site": site, "queue": queue, "seq": seq, "lo": lo,
                                    "hi": lo + length, "resp": resp})

    def pick_kind(self, queue, chain):
        if queue in self.own_slot and queue not in self.slot_used:
            self.slot_used.add(queue)
            if self.rng.random() < 0.5:
                return "decaps_slot"
        kinds = dict(KINDS)
        if queue not in self.own_slot:
            for name in ("keygen_slot", "decaps_slot", "chain"):
                kinds.pop(name)
        names = list(kinds)
        return self.rng.choices(names, weights=[kinds[n] for n in names])[0]

    def event(self, what, queue):
        s, rng = self.s, self.rng
        if rng.random() < 0.7:
            s.cmd("wait_active", queue, 40000)
            s.cmd("wait", rng.choice((0, 0, 20, 200, 1000, 2000)))
        else:
            s.cmd("wait", rng.choice((0, 200, 1000, 3000, 6000)))
        if what == "disable":
            force = rng.random() < 0.5
            # now and then the DRBG goes silent, so that the disable may find a job waiting on it
            silent = rng.random() < 0.3
            if silent:
                s.cmd("drbg_stall", 1, 30000, 30000)
            if force:
                s.cmd("wr", "p", 0, "P_FORCE_DISABLE", 0, f"{1 << queue:x}", "priv", OKAY, 0)
            else:
                s.cmd("wr", "q", queue, "Q_CTRL", 0, "0", "user", OKAY, 0)
            s.cmd("poll", "q", queue, "Q_STATUS", 0, 0, "2", "user", 200000)
            if silent:
                s.cmd("drbg_stall", 2, 0, 100)
            s.cmd("wait", rng.choice((0, 100, 2000)))
            if force:
                s.cmd("wr", "p", 0, "P_FORCE_DISABLE", 0, "0", "priv", OKAY, 0)
            else:
                s.cmd("wr", "q", queue, "Q_CTRL", 0, "1", "user", OKAY, 0)
        else:
            slot = self.own_slot[queue]
            choice = rng.choice(("same", "unbind", "move"))
            if choice == "same" or self.queues < 2:
                self.slot_command(slot, queue, True)
            elif choice == "unbind":
                self.slot_command(slot, queue, False)
                s.cmd("wait", rng.choice((0, 500)))
                self.slot_command(slot, queue, True)
            else:
                other = (queue + rng.randint(1, self.queues - 1)) % self.queues
                self.slot_command(slot, other, True)
                s.cmd("wait", rng.choice((0, 500)))
                self.slot_command(slot, queue, True)


def invalid_ek(params, ek, rng):
    k = params.k
    raw = [list(mlkem.byte_decode(12, ek[384 * i: 384 * (i + 1)])) for i in range(k)]
    raw[rng.randrange(k)][rng.randrange(256)] = rng.randint(3329, 4095)
    data = b""
    for poly in raw:
        value = 0
        for i, c in enumerate(poly):
            value |= c << (12 * i)
        data += value.to_bytes(384, "little")
    bad = data + ek[384 * k:]
    assert not mlkem.ek_modulus_ok(params, bad)
    return bad


def bad_hash(params, dk, rng):
    k = params.k
    at = 768 * k + 32 + rng.randrange(32)
    changed = bytearray(dk)
    changed[at] ^= 1 << rng.randrange(8)
    assert not mlkem.dk_hash_ok(params, bytes(changed))
    return bytes(changed)


def flip(data, bit):
    changed = bytearray(data)
    changed[bit // 8] ^= 1 << (bit % 8)
    return bytes(changed)


def invalid_fields(desc, rng, slots):
    choice = rng.randrange(8)
    if choice == 0:
        desc.opcode = rng.choice((0, 4, 15))
    elif choice == 1:
        desc.pset = 3
    elif choice == 2:
        desc.ctrl_reserved = 1 << rng.randint(15, 31)
    elif choice == 3:
        desc.key_slot, desc.slot = True, 0
    elif choice == 4 and slots < 128:
        desc.opcode, desc.key_slot, desc.slot, desc.addr0 = Opcode.DECAPS, True, slots, 0
    elif choice == 5:
        desc.addr1 += 8
    elif choice == 6:
        desc.addr0 |= 1 << 40
    else:
        desc.addr2 |= 1 << 63
    assert engine.descriptor_problems(desc, slots)


def write(script, seed, build, wide=False):
    Generator(script, seed, build, wide).run()
