#!/usr/bin/env python3
"""Check the trace of a constrained-random top-level test against the model: randcheck.py CASEDIR."""

import bisect
import itertools
import json
import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))

from dv.model import engine, mlkem  # noqa: E402
from dv.model.engine import Descriptor, Opcode, Status  # noqa: E402
from randtest import FILL, PRIV_PAGE  # noqa: E402

# a disable meets a job's end when the job's last write response comes between MEET_CYCLES before
# the disable is offered and MEET_CYCLES after its response, and then either status is accepted
MEET_CYCLES = 32
# a fetch in progress at a disable may wait for one of the eight read slots, and the ports do not
# show when it started, so a fetch of a disabled queue is reported only once a read slot has been
# free for this many cycles after the disable's response
FETCH_CYCLES = 32
READ_SLOTS = 8
# the specification's bound on an abort, apart from the wait for outstanding AXI responses
ABORT_CYCLES = 2000
# the specification gives no delay from a record's OKAY, a halt or a register write to its
# IRQ_STATUS bit and irq line, so the checker allows this many cycles
IRQ_CYCLES = 8
# a window with more interrupt events than this is checked without their order
IRQ_ORDERED_EVENTS = 12
SITES = ("read", "write", "fetch", "record")
RESP_NAMES = {2: "SLVERR", 3: "DECERR"}
OPS = {Opcode.KEYGEN: "keygen", Opcode.ENCAPS: "encaps", Opcode.DECAPS: "decaps"}
SIZE_OF = {0: 512, 1: 768, 2: 1024}
PAGE = 0x1000
Q_CTRL, Q_STATUS, Q_CPL_INDEX, Q_RESTART = 0x014, 0x024, 0x020, 0x028
Q_HEAD, Q_IRQ_STATUS, Q_DOORBELL, Q_IRQ_ENABLE = 0x01C, 0x02C, 0x018, 0x030
P_FORCE_DISABLE, P_SLOT_CMD, P_SLOT_INFO = 0x008, 0x00C, 0x400
P_QUANTUM, P_WEIGHT = 0x004, 0x100
# queue registers that read zero after a reset
QUEUE_RESET = (0x000, 0x008, 0x010, Q_CTRL, Q_DOORBELL, Q_HEAD, Q_CPL_INDEX, Q_STATUS, Q_IRQ_STATUS,
               Q_IRQ_ENABLE)


def cover_points():
    points = []
    for op, sources in (("keygen", ("mem", "slot")), ("encaps", ("mem",)), ("decaps", ("mem", "slot"))):
        for size in (512, 768, 1024):
            for source in sources:
                for context in (0, 1):
                    points.append(f"job {op} {size} {source} ctx{context}")
    points += [f"status {s.name}" for s in Status]
    points += [f"fault {site} {name}" for site in SITES for name in ("SLVERR", "DECERR")]
    ops = ("keygen", "encaps", "decaps")
    points += [f"pair {a} {b}" for a in ops for b in ops]
    return points


class Checker:
    def __init__(self, plan, lines):
        self.plan = plan
        self.build = self.plan["build"]
        self.slots = self.build["NUM_KEY_SLOTS"]
        self.errors = []
        self.checks = 0
        self.cover = {p: 0 for p in cover_points()}
        self.rings = {int(q): engine.Ring(v[0], v[1], v[2]) for q, v in self.plan["rings"].items()}
        self.jobs = {}
        for queue, posted in self.plan["jobs"].items():
            for entry in posted:
                job = dict(entry, queue=int(queue), desc=Descriptor.decode(bytes.fromhex(entry["desc"])))
                job["params"] = engine.PSET_PARAMS.get(job["desc"].pset) if job["desc"].pset < 3 else None
                self.jobs[(int(queue), entry["seq"])] = job
        self.faults = self.plan["faults"]
        self.dropped = []
        self.read_trace(lines)

    def fail(self, text):
        self.errors.append(text)
        print(f"FAIL {text}")

    def check(self, condition, text):
        self.checks += 1
        if not condition:
            self.fail(text)
        return condition

    # trace

    def read_trace(self, lines):
        self.reads, self.writes, self.drbg, self.lite, self.responses = [], [], [], [], []
        self.irq, self.end = [], 0
        for line in lines:
            words = line.split()
            cycle, kind = int(words[0]), words[1]
            if kind == "AR":
                self.reads.append(dict(cycle=cycle, id=int(words[2]), queue=int(words[3]),
                                       addr=int(words[4], 16), length=int(words[5]), resp=int(words[6])))
            elif kind == "B":
                data = bytes.fromhex(words[7]) if len(words) > 7 else b""
                self.writes.append(dict(cycle=cycle, aw=int(words[2]), id=int(words[3]),
                                        queue=int(words[4]), addr=int(words[5], 16),
                                        resp=int(words[6]), data=data))
            elif kind == "R":
                self.responses.append((cycle, int(words[2])))
            elif kind == "DRBG":
                self.drbg.append((cycle, int(words[2], 16)))
            elif kind == "IRQ":
                self.irq.append((cycle, int(words[2], 16)))
            elif kind == "RESET":
                # the edges split the trace before a checker is made
                pass
            elif kind == "LITE":
                self.lite.append(dict(cycle=cycle, start=int(words[2]), write=words[3] == "W",
                                      addr=int(words[4], 16), prot=int(words[5]),
                                      value=int(words[6], 16), resp=int(words[7]),
                                      data=int(words[8], 16)))
            else:
                self.fail(f"trace line not read: {line}")
            self.end = max(self.end, cycle)
        self.drbg_bytes = b"".join(w.to_bytes(8, "little") for _, w in self.drbg)

        # responses of one ID come in request order, so the n-th last beat of ID 0 ends the n-th fetch
        returns = iter([c for c, i in self.responses if i == 0])
        for read in self.reads:
            if read["id"] == 0:
                read["back"] = next(returns, None)
        changes = {}
        for read in self.reads:
            changes[read["cycle"]] = changes.get(read["cycle"], 0) + 1
        for cycle, _ in self.responses:
            changes[cycle] = changes.get(cycle, 0) - 1
        self.read_levels, level = [], 0
        for cycle in sorted(changes):
            level += changes[cycle]
            self.read_levels.append((cycle, level))
        self.claimed = [None] * len(self.drbg)

        self.initial = {}
        for entry in self.plan["memory"]:
            if "fill" in entry:
                for i in range(entry["fill"]):
                    self.initial[entry["at"] + i] = FILL
            else:
                for i, value in enumerate(bytes.fromhex(entry["hex"])):
                    self.initial[entry["at"] + i] = value

    def memory_at(self, address, length, cycle=None):
        """Bytes at an address after the writes whose response came before the cycle."""
        image = bytearray(self.initial.get(address + i, 0) for i in range(length))
        for write in self.writes:
            if write["resp"] or write["id"] == 3 or (cycle is not None and write["cycle"] >= cycle):
                continue
            lo = max(address, write["addr"])
            hi = min(address + length, write["addr"] + len(write["data"]))
            if lo < hi:
                image[lo - address:hi - address] = write["data"][lo - write["addr"]:hi - write["addr"]]
        return bytes(image)

    # jobs and their bus traffic

    def attribute(self):
        """Reads and writes of job contexts go to the job whose input or output buffer they hit."""
        spans = []
        for key, job in self.jobs.items():
            job.update(reads=[], writes=[], runs=[])
            if engine.descriptor_problems(job["desc"], self.slots):
                job["buffers"] = []
                continue
            job["buffers"] = engine.buffer_plan(job["desc"])
            for buffer in job["buffers"]:
                address = getattr(job["desc"], buffer.field)
                spans.append((address, address + buffer.length, buffer.output, key))
        for read in self.reads:
            if read["id"] in (1, 2):
                owners = [k for lo, hi, out, k in spans
                          if not out and read["addr"] < hi and read["addr"] + read["length"] > lo]
                self.check(len(owners) == 1, f"read at {read['addr']:#x} of {len(owners)} jobs")
                for key in owners:
                    self.jobs[key]["reads"].append(read)
                    self.check(read["queue"] == key[0], f"read at {read['addr']:#x} carries "
                               f"AxUSER {read['queue']}, the job is queue {key[0]}'s")
        for write in self.writes:
            if write["id"] in (1, 2):
                owners = [k for lo, hi, out, k in spans
                          if out and write["addr"] < hi and write["addr"] + len(write["data"]) > lo]
                self.check(len(owners) == 1, f"write at {write['addr']:#x} of {len(owners)} jobs")
                for key in owners:
                    self.jobs[key]["writes"].append(write)
                    self.check(write["queue"] == key[0], f"write at {write['addr']:#x} carries "
                               f"AxUSER {write['queue']}, the job is queue {key[0]}'s")

    def records(self):
        """Records of each queue in order, fetches matched to descriptors, halts found."""
        self.order = []
        done = {q: 0 for q in self.rings}
        fetches = {q: [] for q in self.rings}
        events = sorted([(r["cycle"], 0, r) for r in self.reads if r["id"] == 0]
                        + [(w["cycle"], 1, w) for w in self.writes if w["id"] == 3],
                        key=lambda e: (e[0], e[1]))
        self.error_hits = []
        self.fetch_list = fetches
        for cycle, kind, entry in events:
            queue = entry["queue"]
            ring = self.rings.get(queue)
            if ring is None:
                self.fail(f"{'fetch' if kind == 0 else 'record'} for queue {queue}, which has no ring")
                continue
            if kind == 0:
                slot = (entry["addr"] - ring.desc_base) // 64
                seq = next((s for s in range(done[queue], done[queue] + ring.entries)
                            if s % ring.entries == slot), None)
                if seq is None or (queue, seq) not in self.jobs:
                    self.fail(f"queue {queue} fetched ring entry {slot} at cycle {cycle}, which "
                              f"holds no posted descriptor")
                    continue
                fetches[queue].append((cycle, seq, entry))
                self.jobs[(queue, seq)].setdefault("fetches", []).append(cycle)
                if entry["resp"]:
                    self.error_hits.append(("fetch", queue, seq, entry))
                continue
            seq = done[queue]
            if entry["resp"]:
                self.error_hits.append(("record", queue, seq, entry))
                continue
            done[queue] += 1
            job = self.jobs.get((queue, seq))
            if job is None:
                self.fail(f"queue {queue} wrote a record for descriptor {seq}, which was never posted")
                continue
            record = engine.Record.decode(entry["data"][:16]) if len(entry["data"]) == 16 else None
            if not self.check(record is not None, f"queue {queue} record of {len(entry['data'])} bytes"):
                continue
            info = int.from_bytes(entry["data"][8:12], "little")
            index = ring.wrap(seq)
            self.check(info >> 25 == 0, f"queue {queue} record {index}: info bits 31:25 set")
            self.check(entry["addr"] == ring.record_address(index),
                       f"queue {queue} record {index} at {entry['addr']:#x}, expected "
                       f"{ring.record_address(index):#x}")
            self.check((record.index, record.tag, record.phase) == (index, job["desc"].tag, ring.phase(index)),
                       f"queue {queue} record: index {record.index} tag {record.tag:#x} phase "
                       f"{record.phase}, expected index {index} tag {job['desc'].tag:#x} phase "
                       f"{ring.phase(index)}")
            job["record"] = record
            job["record_cycle"] = entry["aw"]
            job["record_b"] = entry["cycle"]
            earlier = [c for c in job.get("fetches", []) if c < entry["aw"]]
            job["fetch"] = earlier[-1] if earlier else None
            if self.check(job["fetch"] is not None, f"queue {queue} record {index} without a fetch"):
                self.check(record.cycles <= entry["aw"] - job["fetch"],
                           f"queue {queue} record {index}: CYCLES {record.cycles} exceed the "
                           f"{entry['aw'] - job['fetch']} cycles from its fetch to its record")
            if record.status in {int(s) for s in Status}:
                self.cover[f"status {Status(record.status).name}"] += 1
            self.order.append(job)
        for key, job in self.jobs.items():
            # jobs posted just before an engine reset may be lost with it
            if not job.get("cut"):
                self.check("record" in job, f"queue {key[0]} descriptor {key[1]} has no record")

    # the job's own windows

    def final_run(self, job):
        """A job's traffic from its last fetch on is its final run; traffic before it belongs to
        runs that a halt dropped, after which the restart fetched the descriptor again."""
        start = job["fetch"] or 0
        job["all_reads"], job["all_writes"] = job["reads"], job["writes"]
        job["reads"] = [r for r in job["all_reads"] if r["cycle"] > start]
        job["writes"] = [w for w in job["all_writes"] if w["aw"] > start]

    def dropped_runs(self, job):
        """Runs of a job cut off by a halt, each from an earlier fetch of its descriptor to the
        next one."""
        fetches = sorted(job.get("fetches", []))
        runs = []
        for fetch, refetch in zip(fetches, fetches[1:]):
            if refetch > (job["fetch"] or 0):
                break
            reads = [r for r in job["all_reads"] if fetch < r["cycle"] <= refetch]
            writes = [w for w in job["all_writes"] if fetch < w["aw"] <= refetch]
            if reads or writes:
                runs.append(dict(job, fetch=fetch, record_cycle=refetch, reads=reads, writes=writes,
                                 runs=[], dropped=True))
        return runs

    def activity(self, job):
        cycles = [r["cycle"] for r in job["reads"]] + [w["aw"] for w in job["writes"]]
        cycles += [self.drbg[i][0] for i in job["runs"]]
        return min(cycles) if cycles else None

    def written(self, job):
        """True when every output byte of the job was written with OKAY."""
        for buffer in job["buffers"]:
            if not buffer.output:
                continue
            address = getattr(job["desc"], buffer.field)
            covered = set()
            for write in job["writes"]:
                if not write["resp"]:
                    covered.update(range(write["addr"], write["addr"] + len(write["data"])))
            if any(a not in covered for a in range(address, address + buffer.length)):
                return False
        return True

    def end_of(self, job):
        cycles = [w["cycle"] for w in job["writes"] if w["cycle"] <= job["record_cycle"]]
        return max(cycles) if cycles else None

    # randomness

    def claim(self, job, words, test):
        """The first unclaimed run of words whose bytes pass test; it is marked as the job's."""
        for start in range(0, len(self.drbg) - words + 1):
            if any(self.claimed[start:start + words]):
                continue
            data = self.drbg_bytes[8 * start:8 * (start + words)]
            if test(data):
                self.claimed[start:start + words] = [job["key"]] * words
                job["runs"] = list(range(start, start + words))
                return data
        return None

    # operations

    def output(self, job, name):
        buffer = next(b for b in job["buffers"] if b.name == name)
        return self.memory_at(getattr(job["desc"], buffer.field), buffer.length)

    def input(self, job, name):
        buffer = next(b for b in job["buffers"] if b.name == name)
        address = getattr(job["desc"], buffer.field)
        reads = [r["cycle"] for r in job["reads"] if r["cycle"] >= (job["fetch"] or 0)
                 and address <= r["addr"] < address + buffer.length]
        return self.memory_at(address, buffer.length, min(reads) if reads else job["record_cycle"])

    def compare(self, job, name, want):
        seen = self.output(job, name)
        if seen != want:
            first = next(i for i in range(len(want)) if seen[i] != want[i])
            self.fail(f"queue {job['queue']} descriptor {job['seq']} {name}: byte {first} is "
                      f"{seen[first]:02x}, expected {want[first]:02x}")
        self.checks += 1

    def keygen_seed(self, job):
        """d || z of a KeyGen from the DRBG run that its ek was written from."""
        params = job["params"]
        ek = self.output(job, "ek")
        seed = self.claim(job, 8, lambda data: mlkem.hash_g(data[:32] + bytes([params.k]))[0] == ek[-32:])
        if seed is None:
            self.fail(f"queue {job['queue']} descriptor {job['seq']}: KeyGen ek matches no DRBG run")
        return seed

    def run_keygen(self, job):
        seed = self.keygen_seed(job)
        if seed is None:
            return None
        ek, dk = mlkem.keygen_internal(job["params"], seed[:32], seed[32:])
        self.compare(job, "ek", ek)
        if not job["desc"].key_slot:
            self.compare(job, "dk", dk)
        return seed

    def run_encaps(self, job):
        params = job["params"]
        ek = self.input(job, "ek")
        key = self.output(job, "K")
        h = mlkem.hash_h(ek)
        m = self.claim(job, 4, lambda data: mlkem.hash_g(data + h)[0] == key)
        if m is None:
            self.fail(f"queue {job['queue']} descriptor {job['seq']}: Encaps K matches no DRBG run")
            return
        want_key, c = mlkem.encaps_internal(params, ek, m)
        self.compare(job, "c", c)

    def run_decaps(self, job, seeds=None):
        """K of a Decaps from memory, or the seeds of a slot that give the K seen."""
        params = job["params"]
        c = self.input(job, "c")
        if seeds is None:
            outcome = mlkem.decaps(params, self.input(job, "dk"), c)
            if not self.check(outcome.status == mlkem.OK, f"queue {job['queue']} descriptor "
                              f"{job['seq']}: OK, but the model finds {outcome.status}"):
                return
            self.compare(job, "K", outcome.key)
            return
        key = self.output(job, "K")
        matching = []
        for seed in seeds:
            _, dk = mlkem.keygen_internal(params, seed[:32], seed[32:])
            if mlkem.decaps_internal(params, dk, c) == key:
                matching.append(seed)
        return matching

    def expected_status(self, job):
        """Status that the model gives the job when nothing races with it."""
        desc, params = job["desc"], job["params"]
        if engine.descriptor_problems(desc, self.slots):
            return Status.DESC_INVALID
        if desc.opcode == Opcode.ENCAPS and not mlkem.ek_modulus_ok(params, self.input(job, "ek")):
            return Status.EK_INVALID
        if desc.opcode == Opcode.DECAPS and not desc.key_slot and \
                not mlkem.dk_hash_ok(params, self.input(job, "dk")):
            return Status.DK_INVALID
        return Status.OK

    # disables

    def disables(self):
        """Windows of each queue's disables, as the disabling and enabling writes' offers and
        responses."""
        stopped = {q: [] for q in self.rings}
        open_at = {}
        forced = 0
        for access in self.lite:
            if not access["write"] or access["resp"]:
                continue
            page, offset = access["addr"] // PAGE, access["addr"] % PAGE
            if page < len(self.rings) and offset == Q_CTRL:
                key = (page, "ctrl")
                if access["value"] & 1 == 0 and key not in open_at:
                    open_at[key] = (access["start"], access["cycle"])
                elif access["value"] & 1 and key in open_at:
                    stopped[page].append(open_at.pop(key) + (access["start"], access["cycle"]))
            elif access["addr"] == PRIV_PAGE + P_FORCE_DISABLE:
                for queue in self.rings:
                    bit = 1 << queue
                    if access["value"] & bit and not forced & bit:
                        open_at[(queue, "force")] = (access["start"], access["cycle"])
                    elif not access["value"] & bit and forced & bit:
                        reopen = (access["start"], access["cycle"])
                        stopped[queue].append(open_at.pop((queue, "force")) + reopen)
                forced = access["value"]
        for (queue, _), start in open_at.items():
            stopped[queue].append(start + (1 << 62, 1 << 62))
        self.stopped = stopped
        self.disabled = {q: [(s[0], s[1], s[3]) for s in spans] for q, spans in stopped.items()}
        for queue, spans in self.disabled.items():
            for _, start, end in spans:
                for _, _, read in self.fetch_list[queue]:
                    if not start < read["cycle"] < end:
                        continue
                    free = self.free_read_cycles(start, read["cycle"])
                    self.check(free <= FETCH_CYCLES, f"queue {queue} fetched a descriptor at cycle "
                               f"{read['cycle']} while disabled from {start} to {end}, with a read "
                               f"slot free for {free} cycles since the disable")

    def free_read_cycles(self, lo, hi):
        """Cycles after lo and before hi that began with fewer than eight reads outstanding."""
        steps = self.read_levels
        at = bisect.bisect_right(steps, (lo, 1 << 30))
        level = steps[at - 1][1] if at else 0
        free, first = 0, lo + 1
        for cycle, after in steps[at:]:
            if cycle >= hi:
                break
            if level < READ_SLOTS:
                free += cycle + 1 - first
            level, first = after, cycle + 1
        if level < READ_SLOTS:
            free += max(0, hi - first)
        return free

    # fetches that meet a stop

    def fetch_fate(self, queue, read):
        """halt, discard or either for a fetch of the queue, from the span of its data beats
        against the queue's disables. A fetch returning after its queue stopped is discarded,
        with or without an error, and the trace shows only its last beat."""
        lo, hi = read["cycle"] + 1, read["back"]
        if any(taken < lo and hi < reopen for _, taken, reopen, _ in self.stopped[queue]):
            return "discard"
        if any(hi >= offered and lo <= enabled for offered, _, _, enabled in self.stopped[queue]):
            return "either"
        return "halt"

    def next_fetch(self, queue, cycle):
        return next(((c, s, r) for c, s, r in self.fetch_list[queue] if c > cycle), None)

    def halted_read(self, queue, cycle):
        """The first read of Q_STATUS after the cycle that shows the queue halted."""
        return next((a for a in self.lite if not a["write"] and a["addr"] == queue * PAGE + Q_STATUS
                     and a["start"] > cycle and a["data"] & 4), None)

    def fetch_outcomes(self):
        """Bus errors split into halts and discarded fetches. A record error halts the queue, and
        so does a fetch error that returns while the queue runs. An error that comes while the
        queue is already halted belongs to that halt."""
        self.halt_hits, self.discarded = [], []
        ongoing = {q: [] for q in self.rings}

        def at(hit):
            return (hit[3]["cycle"], 0) if hit[0] == "record" else (hit[3]["back"], 1)

        # a fetch whose data never came back before the trace ends carries no error
        hits = [h for h in self.error_hits if h[0] == "record" or h[3]["back"] is not None]
        for hit in sorted(hits, key=at):
            site, queue, seq, entry = hit
            cycle = at(hit)[0]
            if any(start <= cycle < end for start, end in ongoing[queue]):
                continue
            if site == "fetch":
                fate = self.fetch_fate(queue, entry)
                status = self.halted_read(queue, cycle)
                after = self.next_fetch(queue, entry["cycle"])
                halted = status is not None and (after is None or status["cycle"] < after[0])
                if fate == "discard":
                    others = [h for h in self.error_hits if h is not hit and h[1] == queue
                              and cycle <= at(h)[0] <= (status["cycle"] if status else cycle)]
                    self.check(not halted or others, f"queue {queue} halted on the error of its fetch "
                               f"of descriptor {seq} at cycle {entry['cycle']}, which returned at "
                               f"cycle {cycle} after the queue was disabled")
                if fate == "discard" or (fate == "either" and not halted):
                    self.discarded.append(hit)
                    continue
            self.halt_hits.append(hit)
            restart = next((a["start"] for a in self.lite if a["write"]
                            and a["addr"] == queue * PAGE + Q_RESTART and a["start"] > cycle), 1 << 62)
            ongoing[queue].append((cycle, restart))

    def refetches(self):
        """A descriptor whose fetch returned after a disable is not dispatched, so the queue's
        next fetch, once it is enabled again, is of the same descriptor."""
        errors = {id(h[3]) for h in self.discarded}
        for queue, fetches in self.fetch_list.items():
            for cycle, seq, read in fetches:
                if read["back"] is None:
                    continue
                fate = self.fetch_fate(queue, read)
                if fate == "halt" or (fate == "either" and id(read) not in errors):
                    continue
                job = self.jobs[(queue, seq)]
                name = f"queue {queue} descriptor {seq}, fetched at cycle {cycle} and back at {read['back']}"
                after = self.next_fetch(queue, cycle)
                if after is None:
                    self.check(job.get("cut"), f"{name} after a disable, was never fetched again")
                    continue
                # a halt in between restarts the queue from its halt index instead
                if any(h[1] == queue and cycle < h[3]["cycle"] < after[0] for h in self.halt_hits):
                    continue
                reopen = max(s[2] for s in self.stopped[queue] if s[0] <= read["back"])
                self.check(after[1] == seq and after[0] > reopen,
                           f"{name} after a disable: the next fetch is of descriptor {after[1]} at "
                           f"cycle {after[0]}, expected descriptor {seq} after the enable at {reopen}")
                used = [t for t in job["reads"] if cycle < t["cycle"] < after[0]]
                used += [t for t in job["writes"] if cycle < t["aw"] < after[0]]
                self.check(not used, f"{name} after a disable, was dispatched: it has {len(used)} "
                           f"transfers before its next fetch at cycle {after[0]}")

    def abort_allowed(self, job):
        """ABORTED: a disable reached the job before it ended."""
        for start, _, end in self.disabled[job["queue"]]:
            if start > job["record_cycle"] or end < (job["fetch"] or 0):
                continue
            finish = self.end_of(job)
            if finish is not None and self.written(job) and finish + MEET_CYCLES < start:
                continue
            return True
        return False

    def must_abort(self, job):
        """OK is wrong when the job ran before a disable and ended well after it."""
        first = self.activity(job)
        finish = self.end_of(job)
        for start, taken, end in self.disabled[job["queue"]]:
            if first is not None and finish is not None and first < start and finish > taken + MEET_CYCLES:
                return (taken, finish)
            # nor may a job be dispatched while its queue is disabled
            if first is not None and taken + MEET_CYCLES < first < end:
                return (taken, first)
        return None

    # key slots

    def slot_commands(self):
        commands = {s: [] for s in range(self.slots)}
        pending = None
        for access in self.lite:
            if access["addr"] != PRIV_PAGE + P_SLOT_CMD:
                continue
            if access["write"] and not access["resp"]:
                value = access["value"]
                pending = dict(slot=value & 0x7F, queue=(value >> 8) & 0x1F, bind=bool(value >> 16 & 1),
                               start=access["start"], end=None)
                commands[pending["slot"]].append(pending)
            elif not access["write"] and pending is not None and not access["data"] >> 31:
                pending["end"] = access["cycle"]
                pending = None
        return commands

    def slot_jobs(self):
        """Jobs that name a slot, checked in the order of their fetches, with every order of the
        slot's binds that their windows allow."""
        commands = self.slot_commands()
        zero = (False, bytes(64))
        for slot in range(self.slots):
            binds = commands[slot]
            owners = [(0, False)]
            for command in binds:
                owners.append((command["queue"] if command["bind"] else owners[-1][0], command["bind"]))
            states = {i: {zero} for i in range(len(binds) + 1)}
            jobs = [j for j in self.order if j["desc"].key_slot and j["desc"].slot == slot
                    and not engine.descriptor_problems(j["desc"], self.slots)]
            jobs += [run for j in jobs for run in self.dropped_runs(j)]
            for job in sorted(jobs, key=lambda j: j["fetch"] or 0):
                first = sum(1 for b in binds if b["end"] is not None and b["end"] < (job["fetch"] or 0))
                last = sum(1 for b in binds if b["start"] < job["record_cycle"])
                # the slot check comes before the job's first transfer
                active = self.activity(job)
                checked = last if active is None else sum(1 for b in binds if b["start"] < active)
                if job.get("dropped"):
                    self.dropped_slot_run(job, owners, states, first, max(first, min(last, checked)))
                else:
                    self.slot_job(job, owners, states, first, max(first, last), max(first, min(last, checked)))
            self.slot_state(slot, binds, owners, states)

    def dropped_slot_run(self, run, owners, states, first, checked):
        """A halt aborts a KeyGen to a slot at any point, so a run that wrote all of its ek may
        have committed its seed as its last step, or not. A dropped Decaps leaves the slot as it
        was."""
        self.dropped.append(run)
        if run["desc"].opcode != Opcode.KEYGEN or not self.written(run):
            return
        buffer = next(b for b in run["buffers"] if b.name == "ek")
        ek = self.memory_at(getattr(run["desc"], buffer.field), buffer.length, run["record_cycle"])
        k = bytes([run["params"].k])
        seed = self.claim(run, 8, lambda data: mlkem.hash_g(data[:32] + k)[0] == ek[-32:])
        name = f"queue {run['queue']} descriptor {run['seq']} run from cycle {run['fetch']}"
        if not self.check(seed is not None, f"{name}, dropped by a halt: its ek matches no DRBG run"):
            return
        want, _ = mlkem.keygen_internal(run["params"], seed[:32], seed[32:])
        self.check(ek == want, f"{name}, dropped by a halt: ek differs from the model's")
        for check_at in range(first, checked + 1):
            if owners[check_at][1] and owners[check_at][0] == run["queue"]:
                states[check_at].add((True, seed))

    def slot_job(self, job, owners, states, first, last, checked):
        queue, status = job["queue"], Status(job["record"].status)
        refused = job["record"].cycles == 0
        keygen = job["desc"].opcode == Opcode.KEYGEN
        if refused:
            self.check(not job["reads"] and not job["writes"], f"queue {queue} descriptor "
                       f"{job['seq']}: refused, but it read or wrote its buffers")
        seed = None
        if keygen and not refused and self.written(job):
            seed = self.keygen_seed(job)
            if seed is not None:
                ek, _ = mlkem.keygen_internal(job["params"], seed[:32], seed[32:])
                self.compare(job, "ek", ek)
        allowed = []
        new_states = {i: set() for i in states}
        matched = False
        for check_at, use_at in itertools.combinations_with_replacement(range(first, last + 1), 2):
            if check_at > checked:
                continue
            owned = owners[check_at][1] and owners[check_at][0] == queue
            for held in states[check_at]:
                if keygen:
                    if not owned:
                        outcome = [(Status.SLOT_DENIED, True, None)]
                    elif use_at == check_at:
                        outcome = [(Status.OK, False, "commit")]
                    else:
                        outcome = [(Status.SLOT_DENIED, False, None)]
                    if owned:
                        outcome += [(Status.BUS_ERROR, False, None), (Status.ABORTED, False, None)]
                        if use_at == check_at and seed is not None:
                            outcome.append((Status.ABORTED, False, "commit"))
                else:
                    if not owned:
                        outcome = [(Status.SLOT_DENIED, True, None)]
                    elif not held[0]:
                        outcome = [(Status.SLOT_EMPTY, True, None)]
                    else:
                        outcome = [(Status.BUS_ERROR, False, None), (Status.ABORTED, False, None)]
                        owned_then = owners[use_at][1] and owners[use_at][0] == queue
                        later = [held] if use_at == check_at else states[use_at]
                        for state in later:
                            if not owned_then:
                                outcome.append((Status.SLOT_DENIED, False, None))
                            elif not state[0]:
                                outcome.append((Status.SLOT_EMPTY, False, None))
                            else:
                                outcome.append((Status.OK, False, state[1]))
                for want, want_refused, effect in outcome:
                    allowed.append((want.name, want_refused))
                    if want != status or want_refused != refused:
                        continue
                    if want == Status.OK and not keygen:
                        if not self.run_decaps(job, [effect]):
                            continue
                    if want == Status.ABORTED and not self.abort_allowed(job):
                        continue
                    if want == Status.BUS_ERROR and not self.bus_error_seen(job):
                        continue
                    if effect == "commit" and seed is None:
                        continue
                    # each outcome leaves every position as it was, but for its commit
                    for i in states:
                        if effect == "commit" and i == use_at:
                            new_states[i].add((True, seed))
                        else:
                            new_states[i].update(states[i])
                    matched = True
        if matched:
            states.update(new_states)
        if not matched:
            if status == Status.OK and not keygen:
                self.fail(f"queue {queue} descriptor {job['seq']} Decaps from slot "
                          f"{job['desc'].slot}: K matches no seed the slot can hold")
            else:
                self.fail(f"queue {queue} descriptor {job['seq']} on slot {job['desc'].slot}: "
                          f"{status.name} {'refused' if refused else 'dispatched'}, allowed "
                          f"{sorted(set(allowed))}")
        self.checks += 1

    def slot_state(self, slot, binds, owners, states):
        reads = [a for a in self.lite if not a["write"] and a["addr"] == PRIV_PAGE + P_SLOT_INFO + 4 * slot]
        for access in reads[-1:]:
            owner, bound = owners[-1]
            value = access["data"]
            fulls = {s[0] for s in states[len(binds)]}
            want = owner | int(bound) << 8 | (len(binds) & 0xFFFF) << 16
            self.check(value & ~(1 << 9) == want and bool(value >> 9 & 1) in fulls,
                       f"P_SLOT_INFO[{slot}] {value:08x}, expected {want:08x} with FULL in {sorted(fulls)}")

    # errors on the bus

    def bus_error_seen(self, job):
        for fault in self.faults:
            if fault["site"] in ("read", "write") and (fault["queue"], fault["seq"]) == (job["queue"], job["seq"]):
                traffic = job["reads"] if fault["site"] == "read" else job["writes"]
                hits = [t for t in traffic if t["resp"]]
                if hits:
                    self.cover[f"fault {fault['site']} {RESP_NAMES[hits[0]['resp']]}"] += 1
                    return True
        return False

    def halts(self):
        self.halt_seen = {q: [] for q in self.rings}
        for site, queue, seq, entry in self.error_hits:
            self.cover[f"fault {site} {RESP_NAMES.get(entry['resp'], 'other')}"] += 1
            planned = [f for f in self.faults if f["site"] == site and f["queue"] == queue]
            self.check(planned, f"queue {queue}: {site} error at {entry['addr']:#x} that no fault set")
        for site, queue, seq, entry in self.halt_hits:
            ring = self.rings[queue]
            page = queue * PAGE
            status = [a for a in self.lite if not a["write"] and a["addr"] == page + Q_STATUS
                      and a["start"] > entry["cycle"] and a["data"] & 4]
            restart = [a for a in self.lite if a["write"] and a["addr"] == page + Q_RESTART
                       and a["start"] > entry["cycle"]]
            self.halt_seen[queue].append((entry["cycle"], status[0]["cycle"] if status else self.end))
            if not self.check(status and restart, f"queue {queue}: no halt seen after the {site} error"):
                continue
            value = status[0]["data"]
            done = sum(1 for w in self.writes if w["id"] == 3 and w["queue"] == queue
                       and not w["resp"] and w["cycle"] < status[0]["start"])
            code = 1 if site == "fetch" else 2
            self.check(value >> 4 & 0xF == code and value >> 16 & 0x1FFF == ring.wrap(done),
                       f"queue {queue} Q_STATUS {value:08x} after a {site} error, expected halt code "
                       f"{code} and index {ring.wrap(done)}")
            self.check(restart[0]["value"] == ring.wrap(done),
                       f"queue {queue} Q_CPL_INDEX {restart[0]['value']} at the halt, expected "
                       f"{ring.wrap(done)}")
        for fault in self.faults:
            if fault["site"] in ("fetch", "record"):
                self.check(any(h[0] == fault["site"] and h[1] == fault["queue"] for h in self.error_hits),
                           f"queue {fault['queue']}: the {fault['site']} fault at {fault['lo']:#x} was never hit")

    # interrupts

    def irq_events(self, queue):
        """(lo, hi, kind, bits) of every change of the queue's IRQ_STATUS or IRQ_ENABLE: the
        change lands in the window and its irq level follows within IRQ_CYCLES."""
        events = []
        for write in self.writes:
            if write["id"] == 3 and write["queue"] == queue and not write["resp"]:
                events.append((write["cycle"], write["cycle"] + IRQ_CYCLES, "set", 1))
        for hit, seen in self.halt_seen[queue]:
            events.append((hit, seen + IRQ_CYCLES, "set", 2))
        page = queue * PAGE
        for access in self.lite:
            if access["write"] and not access["resp"] and access["addr"] == page + Q_IRQ_STATUS:
                events.append((access["start"], access["cycle"] + IRQ_CYCLES, "clear", access["value"] & 3))
            elif access["write"] and not access["resp"] and access["addr"] == page + Q_IRQ_ENABLE:
                events.append((access["start"], access["cycle"] + IRQ_CYCLES, "enable", access["value"] & 3))
        return sorted(events)

    @staticmethod
    def irq_apply(state, event):
        status, enable = state
        if event[2] == "set":
            return status | event[3], enable
        if event[2] == "clear":
            return status & ~event[3], enable
        return status, event[3]

    @staticmethod
    def irq_level(state):
        return int(bool(state[0] & state[1]))

    def irq_cluster(self, events, states):
        """States after events whose windows overlap, in every order the windows allow, with
        every state passed on the way and the level changes that some order makes. A set and a
        clear of one bit in the same cycle leave it set, which the order clear-then-set gives."""
        passed, changes, final = set(states), set(), set()
        if len(events) > IRQ_ORDERED_EVENTS:
            frontier = list(states)
            while frontier:
                state = frontier.pop()
                for event in events:
                    new = self.irq_apply(state, event)
                    if self.irq_level(new) != self.irq_level(state):
                        changes.add(self.irq_level(new))
                    if new not in passed:
                        passed.add(new)
                        frontier.append(new)
            return set(passed), passed, changes
        full = (1 << len(events)) - 1
        before = [sum(1 << i for i, e in enumerate(events) if e[1] < event[0]) for event in events]
        seen = set()
        stack = [(0, s) for s in states]
        while stack:
            mask, state = stack.pop()
            if (mask, state) in seen:
                continue
            seen.add((mask, state))
            if mask == full:
                final.add(state)
                continue
            for j, event in enumerate(events):
                if mask >> j & 1 or before[j] & ~mask:
                    continue
                new = self.irq_apply(state, event)
                passed.add(new)
                if self.irq_level(new) != self.irq_level(state):
                    changes.add(self.irq_level(new))
                stack.append((mask | 1 << j, new))
        return final, passed, changes

    def interrupts(self):
        """irq[q] is IRQ_STATUS & IRQ_ENABLE of queue q, ORed, throughout the run. The status
        and enable are followed as sets of possible values through windows of events that may
        land in either order, and each stretch of the trace without an event prunes them to the
        level seen."""
        if not self.check(self.irq, "the trace holds no irq lines"):
            return
        start = self.irq[0][0]
        for queue in self.rings:
            levels = []
            for cycle, value in self.irq:
                level = value >> queue & 1
                if not levels or levels[-1][1] != level:
                    levels.append((cycle, level))
            self.irq_queue(queue, start, levels)

    def irq_queue(self, queue, start, levels):
        def level_at(cycle):
            return next((v for c, v in reversed(levels) if c <= cycle), levels[0][1])

        def changes_in(lo, hi):
            return [(c, v) for c, v in levels if lo < c <= hi]

        states = {(0, 0)}
        segments = []
        clusters = []
        for event in self.irq_events(queue):
            if clusters and event[0] <= max(e[1] for e in clusters[-1]):
                clusters[-1].append(event)
            else:
                clusters.append([event])
        at = start
        for cluster in clusters + [None]:
            lo = self.end + 1 if cluster is None else min(e[0] for e in cluster)
            # a stretch without events: one level, which must be a possible one
            if at < lo:
                allowed = {self.irq_level(s) for s in states}
                # a change in the cycle after a window counts as outside it
                edge = at - 1 if at > start else start
                seen = level_at(edge)
                moved = changes_in(edge, lo - 1)
                if not self.check(not moved and seen in allowed,
                                  f"irq[{queue}] is {seen} at cycle {at}"
                                  + (f" and changes at cycle {moved[0][0]}" if moved else "")
                                  + f" with no interrupt event from cycle {at} to {lo - 1}, "
                                  f"expected {sorted(allowed)}"):
                    return
                states = {s for s in states if self.irq_level(s) == seen}
                segments.append((at, lo - 1, set(states)))
            if cluster is None:
                break
            hi = max(e[1] for e in cluster)
            final, passed, possible = self.irq_cluster(cluster, states)
            moved = changes_in(lo - 1, hi)
            wrong = [(c, v) for c, v in moved if v not in possible]
            allowed = {self.irq_level(s) for s in passed}
            names = ", ".join(f"{e[2]} {e[3]} at {e[0]}" for e in cluster)
            if not self.check(not wrong and level_at(hi) in allowed,
                              f"irq[{queue}] {'rises' if wrong and wrong[0][1] else 'falls'} at cycle "
                              f"{wrong[0][0] if wrong else hi} in the window of {names}"):
                return
            segments.append((lo, hi, passed))
            states = final
            at = hi + 1
        self.irq_reads(queue, segments)

    def irq_reads(self, queue, segments):
        """Reads of IRQ_STATUS and IRQ_ENABLE return a value that the model held in the read's
        window."""
        page = queue * PAGE
        for access in self.lite:
            if access["write"] or access["resp"] or access["addr"] not in (page + Q_IRQ_STATUS,
                                                                          page + Q_IRQ_ENABLE):
                continue
            held = set()
            for lo, hi, states in segments:
                if lo <= access["cycle"] and hi >= access["start"]:
                    held |= states
            field = 0 if access["addr"] == page + Q_IRQ_STATUS else 1
            name = ("Q_IRQ_STATUS", "Q_IRQ_ENABLE")[field]
            values = sorted({s[field] for s in held})
            self.check(access["data"] in values, f"queue {queue} {name} {access['data']:#x} at cycle "
                       f"{access['cycle']}, expected one of {values}")

    # the whole run

    def run(self):
        self.attribute()
        self.records()
        self.disables()
        self.fetch_outcomes()
        self.refetches()
        halted = {(h[1]) for h in self.halt_hits}
        for job in self.order:
            job["key"] = (job["queue"], job["seq"])
            self.final_run(job)
        for job in self.order:
            if job["desc"].key_slot and not engine.descriptor_problems(job["desc"], self.slots):
                continue
            self.plain_job(job, job["queue"] in halted)
        self.slot_jobs()
        self.halts()
        self.interrupts()
        self.drbg_runs(halted)
        self.cycle_counts(halted)
        self.abort_times(halted)
        self.contexts()
        self.register_reads()
        self.final_registers()
        self.reset_values()
        self.report()

    def plain_job(self, job, halted):
        record, desc = job["record"], job["desc"]
        status = Status(record.status) if record.status < 8 else None
        name = f"queue {job['queue']} descriptor {job['seq']}"
        want = self.expected_status(job)
        refused = want == Status.DESC_INVALID
        self.check((record.cycles == 0) == refused,
                   f"{name}: CYCLES {record.cycles} for a {'refused' if refused else 'dispatched'} job")
        allowed = {want}
        if not refused and self.bus_error_seen(job):
            allowed = {Status.BUS_ERROR}
        if not refused and self.abort_allowed(job):
            allowed.add(Status.ABORTED)
        if not self.check(status in allowed, f"{name}: status {record.status}, allowed "
                          f"{sorted(s.name for s in allowed)}"):
            return
        if status == Status.OK:
            meeting = self.must_abort(job)
            self.check(meeting is None, f"{name}: OK, but it ran across the disable at cycle "
                       f"{meeting[0] if meeting else 0} (seen at cycle {meeting[1] if meeting else 0})")
            if desc.opcode == Opcode.KEYGEN:
                self.run_keygen(job)
            elif desc.opcode == Opcode.ENCAPS:
                self.run_encaps(job)
            else:
                self.run_decaps(job)
        elif status in (Status.DESC_INVALID, Status.EK_INVALID, Status.DK_INVALID) and not halted:
            self.check(not job["writes"], f"{name}: {status.name}, but {len(job['writes'])} output writes")
            if refused:
                self.check(not job["reads"], f"{name}: refused, but {len(job['reads'])} reads")

    def abort_times(self, halted):
        """An aborted job's record is issued within ABORT_CYCLES of the latest of its disable, its
        own last AXI response and the previous record of its queue."""
        previous = {}
        for job in self.order:
            queue = job["queue"]
            if job["record"].status == Status.ABORTED and queue not in halted:
                ids = {t["id"] for t in job["reads"] + job["writes"] if t["cycle"] >= (job["fetch"] or 0)}
                last = [w["cycle"] for w in job["writes"] if w["cycle"] <= job["record_cycle"]]
                last += [c for c, i in self.responses if i in ids and (job["fetch"] or 0) < c <= job["record_cycle"]]
                taken = [t for _, t, _ in self.disabled[queue] if t <= job["record_cycle"] + MEET_CYCLES]
                if taken:
                    start = max([max(taken)] + last + [previous.get(queue, 0)])
                    self.check(job["record_cycle"] <= start + ABORT_CYCLES,
                               f"queue {queue} descriptor {job['seq']}: ABORTED record issued at cycle "
                               f"{job['record_cycle']}, {job['record_cycle'] - start} cycles after the "
                               f"disable, its last response or the previous record")
            previous[queue] = job["record_b"]

    def cycle_counts(self, halted):
        """CYCLES runs from dispatch to job end, so it spans the job's first and last bus
        transfers of its final run."""
        for job in self.order:
            if job["record"].cycles == 0 or job["queue"] in halted:
                continue
            traffic = [t["cycle"] for t in job["reads"] + job["writes"] if t["cycle"] > (job["fetch"] or 0)]
            traffic += [self.drbg[i][0] for i in job["runs"]]
            if traffic:
                span = max(traffic) - min(traffic)
                self.check(job["record"].cycles >= span, f"queue {job['queue']} descriptor "
                           f"{job['seq']}: CYCLES {job['record'].cycles}, but its transfers span "
                           f"{span} cycles")

    def drbg_runs(self, halted):
        optional = 0
        for job in self.order:
            demand = engine.drbg_demand(job["desc"]) // 8 if job["buffers"] else 0
            status = job["record"].status
            if demand and (status in (Status.EK_INVALID, Status.BUS_ERROR, Status.ABORTED)
                           or job["queue"] in halted):
                optional += demand * (1 + len(job.get("fetches", [])))
            for index in job["runs"]:
                cycle = self.drbg[index][0]
                self.check((job["fetch"] or 0) < cycle < job["record_cycle"],
                           f"queue {job['queue']} descriptor {job['seq']} took DRBG word {index} at "
                           f"cycle {cycle}, outside its fetch at {job['fetch']} and record at "
                           f"{job['record_cycle']}")
        for job in self.jobs.values():
            if job.get("cut") and "record" not in job and not engine.descriptor_problems(job["desc"], self.slots):
                optional += engine.drbg_demand(job["desc"]) // 8 * len(job.get("fetches", []))
        for run in self.dropped:
            for index in run["runs"]:
                cycle = self.drbg[index][0]
                self.check(run["fetch"] < cycle < run["record_cycle"],
                           f"queue {run['queue']} descriptor {run['seq']} took DRBG word {index} at "
                           f"cycle {cycle} in a run dropped by a halt, outside its fetch at "
                           f"{run['fetch']} and the next fetch at {run['record_cycle']}")
        unclaimed = sum(1 for c in self.claimed if c is None)
        self.check(unclaimed <= optional, f"{unclaimed} DRBG words taken by no job that completed, "
                   f"at most {optional} may be runs of failed jobs")

    def contexts(self):
        spans = []
        for job in self.order:
            ids = {t["id"] for t in job["reads"] + job["writes"] if t["cycle"] >= (job["fetch"] or 0)}
            if len(ids) > 1:
                self.fail(f"queue {job['queue']} descriptor {job['seq']} used both contexts")
                continue
            if not ids or job["record"].status != Status.OK:
                continue
            context = ids.pop() - 1
            desc = job["desc"]
            source = "slot" if desc.key_slot else "mem"
            op = OPS[desc.opcode]
            self.cover[f"job {op} {SIZE_OF[desc.pset]} {source} ctx{context}"] += 1
            traffic = [t["cycle"] for t in job["reads"] + job["writes"] if t["cycle"] >= (job["fetch"] or 0)]
            traffic += [self.drbg[i][0] for i in job["runs"]]
            spans.append((context, min(traffic), max(traffic), op))
        for a, b in itertools.combinations(spans, 2):
            if a[0] != b[0] and a[1] < b[2] and b[1] < a[2]:
                zero, one = (a, b) if a[0] == 0 else (b, a)
                self.cover[f"pair {zero[3]} {one[3]}"] += 1

    def register_reads(self):
        """Reads taken during traffic: each value must be one the register held between the
        access being offered and its response."""
        commands = self.slot_commands()
        weights = {}
        for access in self.lite:
            page, offset = access["addr"] // PAGE, access["addr"] % PAGE
            if access["write"]:
                if access["addr"] - PRIV_PAGE - 0x100 in range(0, 4 * len(self.rings), 4) and not access["resp"]:
                    weights[(access["addr"] - PRIV_PAGE - 0x100) // 4] = access["value"]
                continue
            if access["resp"]:
                self.fail(f"read of {access['addr']:05x} got response {access['resp']}")
                continue
            value = access["data"]
            if page < len(self.rings) and offset == Q_CPL_INDEX:
                ring = self.rings[page]
                ok = [w["cycle"] for w in self.writes if w["id"] == 3 and w["queue"] == page and not w["resp"]]
                low = sum(1 for c in ok if c < access["start"] - 4)
                high = sum(1 for c in ok if c <= access["cycle"])
                self.check(value in {ring.wrap(n) for n in range(low, high + 1)},
                           f"queue {page} Q_CPL_INDEX {value} at cycle {access['cycle']}, expected "
                           f"{low} to {high} records")
            elif access["addr"] - PRIV_PAGE - P_SLOT_INFO in range(0, 4 * self.slots, 4):
                slot = (access["addr"] - PRIV_PAGE - P_SLOT_INFO) // 4
                done = [c for c in commands[slot] if c["end"] is not None and c["end"] < access["start"]]
                if any(c["start"] < access["cycle"] and (c["end"] is None or c["end"] >= access["start"])
                       for c in commands[slot]):
                    continue
                owner, bound = 0, False
                for command in done:
                    owner = command["queue"] if command["bind"] else owner
                    bound = command["bind"]
                want = owner | int(bound) << 8 | (len(done) & 0xFFFF) << 16
                self.check(value & ~(1 << 9) == want, f"P_SLOT_INFO[{slot}] {value:08x} at cycle "
                           f"{access['cycle']}, expected {want:08x} apart from FULL")
            elif access["addr"] - PRIV_PAGE - 0x100 in range(0, 4 * len(self.rings), 4):
                queue = (access["addr"] - PRIV_PAGE - 0x100) // 4
                self.check(value == weights.get(queue, 1), f"P_WEIGHT[{queue}] {value}, expected "
                           f"{weights.get(queue, 1)}")

    def final_registers(self):
        tail = {}
        for access in self.lite:
            if not access["write"]:
                tail[access["addr"]] = access
        for queue, ring in self.rings.items():
            posted = sum(1 for k, j in self.jobs.items() if k[0] == queue and not j.get("cut"))
            page = queue * PAGE
            for offset, want, label in ((Q_HEAD, ring.wrap(posted), "Q_HEAD"),
                                        (Q_CPL_INDEX, ring.wrap(posted), "Q_CPL_INDEX"),
                                        (Q_DOORBELL, ring.wrap(posted), "Q_DOORBELL"),
                                        (Q_STATUS, engine.queue_status(True, False, False, False), "Q_STATUS"),
                                        (Q_IRQ_STATUS, 1, "Q_IRQ_STATUS")):
                # interrupt clears of the wide runs leave IRQ_STATUS to the interrupt model
                if offset == Q_IRQ_STATUS and self.plan.get("wide"):
                    continue
                access = tail.get(page + offset)
                if self.check(access is not None, f"queue {queue} {label} was not read at the end"):
                    self.check(access["data"] == want and access["resp"] == 0,
                               f"queue {queue} {label} {access['data']:#x}, expected {want:#x}")

    def reset_values(self):
        """After an engine reset every register read before the run's first write holds its
        reset value, and every key slot is unbound and empty."""
        if not self.plan.get("after_reset"):
            return
        first_write = min((a["start"] for a in self.lite if a["write"]), default=self.end + 1)
        values = {PRIV_PAGE + P_QUANTUM: 512}
        for queue in self.rings:
            values[PRIV_PAGE + P_WEIGHT + 4 * queue] = 1
        reads = [a for a in self.lite if not a["write"] and a["cycle"] < first_write]
        seen = set()
        for access in reads:
            page, offset = access["addr"] // PAGE, access["addr"] % PAGE
            known = access["addr"] in values or (page < len(self.rings) and offset in QUEUE_RESET) or \
                access["addr"] == PRIV_PAGE + P_FORCE_DISABLE or \
                access["addr"] - PRIV_PAGE - P_SLOT_INFO in range(0, 4 * self.slots, 4)
            if not known:
                continue
            seen.add(access["addr"])
            want = values.get(access["addr"], 0)
            self.check(access["data"] == want and access["resp"] == 0, f"register {access['addr']:05x} "
                       f"read {access['data']:#x} after the reset, expected its reset value {want:#x}")
        self.check(len(seen) >= len(self.rings) * len(QUEUE_RESET) + self.slots,
                   f"{len(seen)} registers read back after the reset, expected every queue's and slot's")

    def report(self):
        reached = sum(1 for c in self.cover.values() if c)
        statuses = {}
        for job in self.order:
            name = Status(job["record"].status).name if job["record"].status < 8 else "bad"
            statuses[name] = statuses.get(name, 0) + 1
        print(f"randcheck: {len(self.order)} records {statuses}, {len(self.drbg)} DRBG words, "
              f"{self.checks} checks, {reached} of {len(self.cover)} cover points")
        rises = sum(1 for (_, a), (_, b) in zip(self.irq, self.irq[1:]) for q in self.rings
                    if b >> q & 1 and not a >> q & 1)
        slot_halts = sorted({(h[1], h[0]) for h in self.halt_hits if any(
            j["queue"] == h[1] and j["desc"].key_slot for j in self.order)})
        kinds = [OPS.get(r["desc"].opcode, "?") + (" full" if self.written(r) else "") for r in self.dropped]
        both = sorted({h[1] for h in self.halt_hits if self.disabled[h[1]]})
        discarded = sorted((h[1], h[2]) for h in self.discarded)
        print(f"randcheck: {rises} irq rises, halts of queues with slot jobs {slot_halts}, slot runs "
              f"dropped by halts {kinds}, halted queues also disabled in the run {both}, fetch errors "
              f"discarded after a disable {discarded}")
        if self.errors:
            print(f"FAIL randcheck: {len(self.errors)} errors")


def split(plan, lines):
    """The trace of each run: a run with an engine reset is checked as the run before the reset
    and a fresh run from its release, and irq is carried over as it left the reset."""
    epochs = plan.get("epochs", [plan])
    if len(epochs) == 1:
        return [(plan, lines)]
    edges = [(int(line.split()[0]), line.split()[2]) for line in lines if line.split()[1] == "RESET"]
    asserted = [c for c, level in edges if level == "1"]
    released = [c for c, level in edges if level == "0" and asserted and c > asserted[0]]
    if len(asserted) != 1 or not released:
        return None
    cut, back = asserted[0], released[0]
    before = [line for line in lines if int(line.split()[0]) < cut]
    after = [line for line in lines if int(line.split()[0]) >= back]
    irq = [line.split()[2] for line in lines if line.split()[1] == "IRQ" and int(line.split()[0]) < back]
    return [(epochs[0], before), (epochs[1], [f"{back} IRQ {irq[-1]}"] + after if irq else after)]


def main():
    if len(sys.argv) != 2:
        print("usage: randcheck.py CASEDIR", file=sys.stderr)
        return 2
    casedir = pathlib.Path(sys.argv[1])
    plan = json.loads((casedir / "plan.json").read_text())
    runs = split(plan, (casedir / "trace.txt").read_text().splitlines())
    if runs is None:
        print("FAIL randcheck: the trace does not hold exactly one engine reset with its release")
        return 1
    cover = {p: 0 for p in cover_points()}
    failed = False
    for number, (part, lines) in enumerate(runs):
        if len(runs) > 1:
            print(f"randcheck: run {number + 1} of {len(runs)}, {'after the reset' if number else 'up to the reset'}")
        checker = Checker(part, lines)
        try:
            checker.run()
        except Exception as error:  # a crash is a failure, never a pass
            print(f"FAIL randcheck crashed: {error!r}")
            raise
        for point, count in checker.cover.items():
            cover[point] += count
        failed = failed or bool(checker.errors) or not checker.checks
    (casedir / "funcover.txt").write_text("".join(f"cover {p} {c}\n" for p, c in cover.items()))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
