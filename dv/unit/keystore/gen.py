#!/usr/bin/env python3
"""Write key store operations and their expected responses.

Expected values come from the key store of the engine-level reference model.
Each line of ops.txt is one operation:

    group kind port slot queue gen need_full data status rsp_gen rsp_data
    info_owner info_bound info_full info_gen

kind is 0 bind, 1 unbind, 2 check, 3 read, 4 commit, 5 reset. port is 0 for
the check port and 1 for the job port. Operations with the same nonzero group
are issued in the same cycle on different ports and different slots, so their
order does not change the result. info_* is the slot information of the
operation's slot after it.
"""

import pathlib
import random
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2]))

from model.engine import KeyStore, Status  # noqa: E402

BIND, UNBIND, CHECK, READ, COMMIT, RESET = range(6)
CHECK_PORT, JOB_PORT = 0, 1
KEY_STATUS = {Status.OK: 0, Status.SLOT_DENIED: 1, Status.SLOT_EMPTY: 2}


class Writer:
    def __init__(self, num_queues, num_slots):
        self.num_queues = num_queues
        self.num_slots = num_slots
        self.store = KeyStore(num_slots, num_queues)
        self.lines = []

    def emit(self, kind, slot, queue=0, port=0, gen=0, need_full=0, data=0, status=0,
             rsp_gen=0, rsp_data=0, group=0):
        entry = self.store.slots[slot]
        self.lines.append(
            f"{group} {kind} {port} {slot} {queue} {gen} {need_full} {data:0128x} {status} "
            f"{rsp_gen} {rsp_data:0128x} {entry.owner} {int(entry.bound)} {int(entry.full)} "
            f"{entry.generation}")

    def gen_for(self, slot, queue):
        entry = self.store.slots[slot]
        return entry.generation if self.store.owned_by(slot, queue) else 0

    def bind(self, slot, queue, group=0):
        assert self.store.bind(slot, queue)
        self.emit(BIND, slot, queue, group=group)

    def unbind(self, slot, group=0):
        assert self.store.unbind(slot)
        self.emit(UNBIND, slot, group=group)

    def check(self, slot, queue, need_full, port=CHECK_PORT, group=0):
        status = self.store.check(slot, queue, need_full)
        self.emit(CHECK, slot, queue, port, need_full=need_full, status=KEY_STATUS[status],
                  rsp_gen=self.gen_for(slot, queue), group=group)
        return self.gen_for(slot, queue)

    def read(self, slot, queue, need_full=1, port=JOB_PORT, group=0):
        status = self.store.status(slot, queue, need_full)
        entry = self.store.slots[slot]
        data = 0
        if status == Status.OK and entry.full:
            data = int.from_bytes(entry.seed, "little")
        self.emit(READ, slot, queue, port, need_full=need_full, status=KEY_STATUS[status],
                  rsp_gen=self.gen_for(slot, queue), rsp_data=data, group=group)
        return status, data

    def commit(self, slot, queue, gen, seed, port=JOB_PORT, group=0):
        status = self.store.commit(slot, queue, gen, seed)
        self.emit(COMMIT, slot, queue, port, gen=gen, data=int.from_bytes(seed, "little"),
                  status=KEY_STATUS[status], rsp_gen=self.gen_for(slot, queue), group=group)
        return status

    def reset(self):
        self.store = KeyStore(self.num_slots, self.num_queues)
        self.emit(RESET, 0)


def seed(rng):
    return bytes(rng.getrandbits(8) for _ in range(64))


def main():
    outdir = pathlib.Path(sys.argv[1])
    num_queues = int(sys.argv[2]) if len(sys.argv) > 2 else 16
    num_slots = int(sys.argv[3]) if len(sys.argv) > 3 else 64
    outdir.mkdir(parents=True, exist_ok=True)
    rng = random.Random(20261220)
    w = Writer(num_queues, num_slots)
    last = num_slots - 1
    top_queue = num_queues - 1

    # empty after the reset scrub
    for slot in range(num_slots):
        w.read(slot, slot % num_queues)
    w.bind(0, 3)
    w.read(0, 3)
    w.check(0, 3, need_full=1)
    w.check(0, 3, need_full=0)

    # bind, commit, read back
    gen = w.check(0, 3, need_full=0)
    w.commit(0, 3, gen, seed(rng))
    w.read(0, 3)
    w.bind(last, top_queue)
    gen = w.check(last, top_queue, need_full=0, port=JOB_PORT)
    w.commit(last, top_queue, gen, seed(rng), port=CHECK_PORT)
    w.read(last, top_queue, port=CHECK_PORT)

    # denied
    w.read(0, 4)
    w.read(0, 4, need_full=0)
    w.check(0, 2, need_full=1)
    w.commit(0, 4, w.store.slots[0].generation, seed(rng))
    w.commit(0, 3, w.store.slots[0].generation + 1, seed(rng))
    w.read(0, 3)

    # rebind during a commit
    gen = w.check(0, 3, need_full=0)
    w.bind(0, 3)
    w.commit(0, 3, gen, seed(rng))
    w.read(0, 3)
    w.read(0, 3, need_full=0)
    gen = w.check(last, top_queue, need_full=0)
    other_queue = (top_queue + 1) % num_queues
    w.bind(last, other_queue)
    w.commit(last, top_queue, gen, seed(rng))
    w.read(last, top_queue)
    w.read(last, other_queue)

    # unbind, then read
    gen = w.check(0, 3, need_full=0)
    w.commit(0, 3, gen, seed(rng))
    w.unbind(0)
    w.read(0, 3)
    w.check(0, 3, need_full=1)
    w.commit(0, 3, gen + 1, seed(rng))
    w.bind(0, 3)
    w.read(0, 3)

    # random traffic on a few slots and queues, some issued together
    slots = sorted({0, 1, 2, 3, last - 1, last})
    queues = sorted({0, 1, 2, top_queue})
    group = 0
    for step in range(3000):
        if rng.random() < 0.25:
            group += 1
            chosen = rng.sample(slots, 3)
            w.bind(chosen[0], rng.choice(queues), group=group)
            w.check(chosen[1], rng.choice(queues), rng.getrandbits(1), CHECK_PORT, group=group)
            owner_slot = chosen[2]
            queue = w.store.slots[owner_slot].owner
            w.commit(owner_slot, queue, w.store.slots[owner_slot].generation, seed(rng),
                     JOB_PORT, group=group)
            continue
        slot = rng.choice(slots)
        entry = w.store.slots[slot]
        queue = entry.owner if rng.random() < 0.7 else rng.choice(queues)
        port = rng.choice((CHECK_PORT, JOB_PORT))
        choice = rng.random()
        if choice < 0.1:
            w.bind(slot, rng.choice(queues))
        elif choice < 0.13:
            w.unbind(slot)
        elif choice < 0.35:
            w.check(slot, queue, rng.getrandbits(1), port)
        elif choice < 0.65:
            w.read(slot, queue, rng.getrandbits(1), port)
        else:
            gen = entry.generation if rng.random() < 0.8 else (entry.generation - 1) % 65536
            w.commit(slot, queue, gen, seed(rng), port)

    # reset mid-traffic, then every slot is unbound and empty
    w.reset()
    for slot in range(num_slots):
        w.check(slot, 0, need_full=1)
    w.bind(last, top_queue)
    w.read(last, top_queue)
    w.read(last, top_queue, need_full=0)

    (outdir / "ops.txt").write_text("\n".join(w.lines) + "\n")
    print(f"gen: {len(w.lines)} key store operations")


if __name__ == "__main__":
    main()
