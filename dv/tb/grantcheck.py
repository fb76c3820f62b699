#!/usr/bin/env python3
"""Check the trace of top.refused_flood: grantcheck.py CASEDIR.

Every record of the run is checked against the plan that cases.py wrote (flood.json). A job of
the Encaps queue starts at its first read of ek. Between two such starts, each queue that posts
only refused descriptors may have at most as many refusals as the grant bound of the Scheduling
section allows, with its grants counted by the write addresses of their records. The bound is
taken from the model."""

import json
import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))

from dv.model import engine  # noqa: E402
from dv.model.engine import Status  # noqa: E402

RECORD_ID = 3
JOB_IDS = (1, 2)


def read_trace(path):
    reads, writes = [], []
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) < 2:
            continue
        cycle, kind = int(words[0]), words[1]
        if kind == "AR":
            reads.append(dict(cycle=cycle, id=int(words[2]), queue=int(words[3]), addr=int(words[4], 16)))
        elif kind == "B":
            data = bytes.fromhex(words[7]) if len(words) > 7 else b""
            writes.append(dict(aw=int(words[2]), id=int(words[3]), queue=int(words[4]),
                               addr=int(words[5], 16), resp=int(words[6]), data=data))
    return reads, writes


def main():
    casedir = pathlib.Path(sys.argv[1])
    plan = json.loads((casedir / "flood.json").read_text())
    reads, writes = read_trace(casedir / "trace.txt")
    target = plan["queue"]
    weights = {int(q): w for q, w in plan["weights"].items()}
    rings = {int(q): engine.Ring(log2, 0, cpl_base) for q, (log2, cpl_base) in plan["rings"].items()}
    refusers = {int(q): entry for q, entry in plan["refusers"].items()}
    errors = []

    # records, in ring order per queue
    records = {queue: [] for queue in rings}
    for write in sorted((w for w in writes if w["id"] == RECORD_ID), key=lambda w: w["aw"]):
        queue = write["queue"]
        if queue not in rings or write["resp"] != 0 or len(write["data"]) != engine.REC_BYTES:
            errors.append(f"record write {write}")
            continue
        ring = rings[queue]
        count = len(records[queue])
        index = ring.wrap(count)
        record = engine.Record.decode(write["data"])
        if write["addr"] != ring.record_address(index):
            errors.append(f"queue {queue} record {count} at {write['addr']:x}, expected {ring.record_address(index):x}")
        if record.index != index or record.phase != ring.phase(index):
            errors.append(f"queue {queue} record {count}: index {record.index} phase {record.phase}")
        if queue == target:
            job = plan["jobs"][count] if count < len(plan["jobs"]) else None
            if job is None or record.tag != job["tag"] or record.status != Status.OK or record.cycles == 0:
                errors.append(f"queue {queue} record {count}: {record}")
        else:
            expect = refusers[queue]
            if record.tag != expect["tag"] or record.status != expect["status"] or record.cycles != 0:
                errors.append(f"queue {queue} record {count}: {record}, expected tag {expect['tag']:x} "
                              f"status {expect['status']} and CYCLES 0")
        records[queue].append(dict(aw=write["aw"], cycles=record.cycles))
    if len(records[target]) != len(plan["jobs"]):
        errors.append(f"queue {target} wrote {len(records[target])} records of {len(plan['jobs'])}")

    # starts of the Encaps jobs, at the first read of their ek
    starts = []
    for job in plan["jobs"]:
        first = [r["cycle"] for r in reads
                 if r["id"] in JOB_IDS and r["queue"] == target and r["addr"] == job["addr0"]]
        if not first:
            errors.append(f"job {job['index']} of queue {target} never read its ek")
            continue
        starts.append(min(first))
    starts.sort()

    # refusals of each queue between two starts, against the bound
    worst = (0, 1, None)
    counted = 0
    for begin, end in zip(starts, starts[1:]):
        overrun = max([0] + [r["cycles"] - plan["estimate"] for r in records[target] if begin < r["aw"] <= end])
        for queue, entry in refusers.items():
            refusals = sum(1 for r in records[queue] if begin < r["aw"] <= end)
            limit = engine.grant_bound(plan["estimate"], overrun, entry["key_estimate"], weights[target],
                                       weights[queue])
            counted += refusals
            if refusals * worst[1] > worst[0] * limit:
                worst = (refusals, limit, queue)
            if refusals > limit:
                errors.append(f"queue {queue}: {refusals} refusals between starts at {begin} and {end} of "
                              f"queue {target}, limit {limit}")
    print(f"grantcheck: {len(starts)} starts of queue {target}, {counted} refusals between them, most "
          f"{worst[0]} of queue {worst[2]} against a limit of {worst[1]}")
    # the flood lasts: every refuser is refused in at least half the gaps' worth while the jobs run
    for queue in refusers:
        during = sum(1 for r in records[queue] if starts and starts[0] < r["aw"] <= starts[-1])
        if during < (len(starts) - 1) // 2:
            errors.append(f"queue {queue} had only {during} refusals while queue {target} ran")
    for text in errors[:50]:
        print(f"FAIL grantcheck: {text}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
