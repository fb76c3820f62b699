import pathlib
import random
import re

import pytest

from . import engine, mlkem
from .engine import Descriptor, Opcode, Pset, Record, Ring, Status

ROOT = pathlib.Path(__file__).resolve().parents[2]
SIZES = {Pset.ML_KEM_512: 512, Pset.ML_KEM_768: 768, Pset.ML_KEM_1024: 1024}


def header_defines():
    """Object-like #defines of the register header, evaluated."""
    values = {}
    for line in (ROOT / "include" / "dpq_regs.h").read_text().splitlines():
        match = re.match(r"#define\s+(DPQ_\w+)\s+(.+?)\s*$", line)
        if not match or "(" in match.group(1):
            continue
        expression = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", match.group(2))
        if re.fullmatch(r"[0-9A-Fa-fx()<<\s|]+", expression):
            values[match.group(1)] = eval(expression)
    return values


def package_localparams():
    text = (ROOT / "rtl" / "dpq_pkg.sv").read_text()
    values = {}
    for name, value in re.findall(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*(\d+);", text):
        values[name] = int(value)
    for name, value in re.findall(r"\b(ST_\w+|OP_\w+|PSET_\w+|HALT_\w+)\s*=\s*\d+'d(\d+)", text):
        values[name] = int(value)
    return values


# shared definitions


def test_constants_match_register_header():
    h = header_defines()
    assert h["DPQ_DESC_BYTES"] == engine.DESC_BYTES
    assert h["DPQ_REC_BYTES"] == engine.REC_BYTES
    assert h["DPQ_DESC_OPCODE_SHIFT"] == engine.OPCODE_SHIFT
    assert h["DPQ_DESC_OPCODE_MASK"] == engine.OPCODE_MASK
    assert h["DPQ_DESC_PSET_SHIFT"] == engine.PSET_SHIFT
    assert h["DPQ_DESC_PSET_MASK"] == engine.PSET_MASK
    assert h["DPQ_DESC_KEY_SLOT"] == 1 << engine.KEY_SLOT_BIT
    assert h["DPQ_DESC_FENCE"] == 1 << engine.FENCE_BIT
    assert h["DPQ_DESC_SLOT_SHIFT"] == engine.SLOT_SHIFT
    assert h["DPQ_DESC_SLOT_MASK"] == engine.SLOT_MASK
    assert h["DPQ_DESC_CTRL_RSVD_MASK"] == engine.CTRL_RESERVED_MASK
    assert (h["DPQ_DESC_TAG"], h["DPQ_DESC_ADDR0"], h["DPQ_DESC_ADDR1"], h["DPQ_DESC_ADDR2"]) == (
        8,
        16,
        24,
        32,
    )
    assert (h["DPQ_REC_TAG"], h["DPQ_REC_INFO"], h["DPQ_REC_CYCLES"]) == (0, 8, 12)
    assert h["DPQ_REC_INDEX_MASK"] == engine.REC_INDEX_MASK
    assert h["DPQ_REC_STATUS_SHIFT"] == engine.REC_STATUS_SHIFT
    assert h["DPQ_REC_STATUS_MASK"] == engine.REC_STATUS_MASK
    assert h["DPQ_REC_PHASE"] == 1 << engine.REC_PHASE_BIT
    for status in Status:
        assert h[f"DPQ_ST_{status.name}"] == status
    for opcode in Opcode:
        assert h[f"DPQ_OP_{opcode.name}"] == opcode
    for pset, size in SIZES.items():
        assert h[f"DPQ_PSET_{size}"] == pset
    assert (h["DPQ_HALT_NONE"], h["DPQ_HALT_DESC_BUS"], h["DPQ_HALT_CPL_BUS"]) == (0, 1, 2)
    assert h["DPQ_INDEX_MASK"] == (1 << engine.INDEX_MASK_BITS) - 1


def test_constants_match_package():
    p = package_localparams()
    assert p["DESC_BYTES"] == engine.DESC_BYTES and p["REC_BYTES"] == engine.REC_BYTES
    assert p["DESC_OPCODE_LSB"] == engine.OPCODE_SHIFT
    assert p["DESC_PSET_LSB"] == engine.PSET_SHIFT
    assert p["DESC_KEY_SLOT_BIT"] == engine.KEY_SLOT_BIT
    assert p["DESC_FENCE_BIT"] == engine.FENCE_BIT
    assert p["DESC_SLOT_LSB"] == engine.SLOT_SHIFT
    assert p["DESC_CTRL_RSVD_LSB"] + p["DESC_CTRL_RSVD_W"] == 32
    assert engine.CTRL_RESERVED_MASK == ((1 << p["DESC_CTRL_RSVD_W"]) - 1) << p["DESC_CTRL_RSVD_LSB"]
    assert (p["DESC_TAG_LSB"], p["DESC_ADDR0_LSB"], p["DESC_ADDR1_LSB"], p["DESC_ADDR2_LSB"]) == (
        64,
        128,
        192,
        256,
    )
    assert p["REC_INDEX_LSB"] == 64
    assert p["REC_STATUS_LSB"] == 64 + engine.REC_STATUS_SHIFT
    assert p["REC_PHASE_BIT"] == 64 + engine.REC_PHASE_BIT
    assert p["REC_CYCLES_LSB"] == 96
    assert p["GEN_W"] == engine.GEN_BITS and p["ADDR_W"] == engine.ADDR_BITS
    assert p["IDX_W"] == engine.INDEX_MASK_BITS
    assert 1 << p["BUF_ALIGN_BITS"] == engine.BUF_ALIGN
    for status in Status:
        assert p[f"ST_{status.name}"] == status
    for opcode in Opcode:
        assert p[f"OP_{opcode.name}"] == opcode
    for pset, size in SIZES.items():
        assert p[f"PSET_{size}"] == pset


# descriptor and record encodings


def test_descriptor_layout():
    desc = Descriptor(
        Opcode.DECAPS,
        Pset.ML_KEM_1024,
        key_slot=True,
        fence=True,
        slot=0x55,
        tag=0x0123456789ABCDEF,
        addr0=0x10,
        addr1=0xFF_FFFF_FFF0,
        addr2=0x20,
    )
    image = desc.encode()
    assert len(image) == 64
    assert int.from_bytes(image[0:4], "little") == 3 | 2 << 4 | 1 << 6 | 1 << 7 | 0x55 << 8
    assert image[8:16] == bytes.fromhex("efcdab8967452301")
    assert image[24:32] == bytes.fromhex("f0ffffffff000000")
    assert image[40:] == bytes(24)
    assert Descriptor.decode(image) == desc


def test_descriptor_round_trip_random():
    rng = random.Random(1)
    for _ in range(200):
        image = rng.randbytes(64)
        assert Descriptor.decode(image).encode() == image


def test_record_layout():
    record = Record(tag=0xFEDCBA9876543210, index=0x1ABC, status=Status.DK_INVALID, phase=1, cycles=0x12345)
    image = record.encode()
    assert image[:8] == (0xFEDCBA9876543210).to_bytes(8, "little")
    assert int.from_bytes(image[8:12], "little") == 0x1ABC | 5 << 16 | 1 << 24
    assert int.from_bytes(image[12:16], "little") == 0x12345
    assert Record.decode(image) == record
    spoiled = bytearray(image)
    spoiled[11] |= 0x02
    with pytest.raises(ValueError):
        Record.decode(bytes(spoiled))


# rings


def test_ring_indices_and_phase():
    ring = Ring(3, desc_base=0x1000, cpl_base=0x2000)
    assert ring.entries == 8 and ring.index_mask == 15
    assert ring.desc_address(0) == 0x1000 and ring.desc_address(9) == 0x1040
    assert ring.record_address(15) == 0x2000 + 7 * 16
    assert [ring.phase(i) for i in (0, 7, 8, 15)] == [1, 1, 0, 0]
    assert ring.advance(15) == 0 and ring.wrap(0x1FFF) == 15


def test_doorbell_limit():
    ring = Ring(2)
    assert ring.doorbell_accepted(4, 0)
    assert not ring.doorbell_accepted(5, 0)
    assert ring.doorbell_accepted(1, 5)
    assert not ring.doorbell_accepted(2, 5)
    assert ring.doorbell_accepted(0x1000 | 4, 0)
    with pytest.raises(ValueError):
        Ring(13)
    with pytest.raises(ValueError):
        Ring(0)


def test_doorbell_never_backwards():
    ring = Ring(2)
    assert ring.doorbell_accepted(3, 1, current=2)
    assert ring.doorbell_accepted(2, 1, current=2)
    assert not ring.doorbell_accepted(1, 1, current=2)
    # across the wrap of the index
    assert not ring.doorbell_accepted(7, 6, current=0)
    assert ring.doorbell_accepted(1, 6, current=0)
    queue = engine.QueueModel(0, ring, engine.Memory(), engine.KeyStore())
    assert queue.doorbell(1)
    assert not queue.doorbell(0)
    assert queue.producer == 1


# descriptor checks


def valid(opcode=Opcode.ENCAPS, pset=Pset.ML_KEM_768, **fields):
    base = dict(addr0=0x1000, addr1=0x2000, addr2=0x3000)
    base.update(fields)
    return Descriptor(opcode, pset, **base)


@pytest.mark.parametrize(
    "desc",
    [
        valid(opcode=0),
        valid(opcode=4),
        valid(opcode=15),
        valid(pset=3),
        valid(ctrl_reserved=1 << 15),
        valid(ctrl_reserved=1 << 31),
        valid(key_slot=True, slot=0),
        valid(Opcode.DECAPS, key_slot=True, slot=64),
        valid(Opcode.KEYGEN, key_slot=True, slot=127),
        valid(addr0=0x1008),
        valid(addr1=0x2004),
        valid(addr2=0x3001),
        valid(addr2=1 << 40),
        valid(addr0=1 << 63),
        valid(Opcode.KEYGEN, addr1=0x2008),
        valid(Opcode.DECAPS, addr0=0x1001),
    ],
)
def test_desc_invalid(desc):
    assert engine.descriptor_problems(desc, num_key_slots=64)
    memory, keystore = engine.Memory(), engine.KeyStore(64)
    for slot in range(64):
        keystore.bind(slot, 0)
    result = engine.run_job(desc, 0, memory, keystore, drbg=None)
    assert result.status == Status.DESC_INVALID and result.refused
    assert result.reads == [] and result.writes == [] and memory.bytes == {}


@pytest.mark.parametrize(
    "desc",
    [
        valid(),
        valid(word1=0xFFFFFFFF, tail=b"\xff" * 24, fence=True),
        valid(slot=0x7F),
        valid(Opcode.KEYGEN, addr1=0x2000, addr2=0x3003, key_slot=False),
        valid(Opcode.KEYGEN, key_slot=True, slot=63, addr1=0x7, addr2=1 << 41),
        valid(Opcode.DECAPS, key_slot=True, slot=5, addr0=0x3),
        valid(addr1=0xFF_FFFF_FFF0),
    ],
)
def test_desc_valid(desc):
    assert engine.descriptor_problems(desc, num_key_slots=64) == []


def test_slot_range_follows_build():
    desc = valid(Opcode.DECAPS, key_slot=True, slot=100)
    assert engine.descriptor_problems(desc, num_key_slots=64)
    assert engine.descriptor_problems(desc, num_key_slots=128) == []
    assert engine.descriptor_problems(valid(Opcode.DECAPS, key_slot=True, slot=16), 16)


@pytest.mark.parametrize("pset", list(Pset))
def test_buffer_plan(pset):
    params = engine.PSET_PARAMS[pset]
    plan = lambda **f: [(b.field, b.name, b.length, b.output) for b in engine.buffer_plan(valid(pset=pset, **f))]
    ek, dk, ct = params.ek_bytes, params.dk_bytes, params.ct_bytes
    assert plan(opcode=Opcode.KEYGEN) == [("addr0", "ek", ek, True), ("addr1", "dk", dk, True)]
    assert plan(opcode=Opcode.KEYGEN, key_slot=True) == [("addr0", "ek", ek, True)]
    assert plan(opcode=Opcode.ENCAPS) == [
        ("addr0", "ek", ek, False),
        ("addr1", "c", ct, True),
        ("addr2", "K", 32, True),
    ]
    assert plan(opcode=Opcode.DECAPS) == [
        ("addr0", "dk", dk, False),
        ("addr1", "c", ct, False),
        ("addr2", "K", 32, True),
    ]
    assert plan(opcode=Opcode.DECAPS, key_slot=True) == [("addr1", "c", ct, False), ("addr2", "K", 32, True)]
    assert all(b.length % 16 == 0 for b in engine.buffer_plan(valid(pset=pset)))


# key store


def test_key_store_binding_and_generation():
    store = engine.KeyStore(num_slots=16, num_queues=4)
    assert store.info(3) == 0
    assert store.bind(3, 2)
    assert store.info(3) == 2 | 1 << 8 | 1 << 16
    assert store.check(3, 2, need_full=False) == Status.OK
    assert store.check(3, 2, need_full=True) == Status.SLOT_EMPTY
    assert store.check(3, 1, need_full=True) == Status.SLOT_DENIED
    assert store.commit(3, 2, 1, bytes(range(64))) == Status.OK
    assert store.info(3) == 2 | 1 << 8 | 1 << 9 | 1 << 16
    assert store.read(3, 2) == (Status.OK, bytes(range(64)))
    assert store.read(3, 1) == (Status.SLOT_DENIED, None)
    assert store.bind(3, 2)
    assert store.info(3) >> 16 == 2 and store.slots[3].seed == bytes(64)
    assert store.read(3, 2)[0] == Status.SLOT_EMPTY
    assert store.commit(3, 2, 1, bytes(64)) == Status.SLOT_DENIED
    assert store.unbind(3)
    assert store.info(3) & (3 << 8) == 0 and store.info(3) >> 16 == 3
    assert store.check(3, 2, need_full=False) == Status.SLOT_DENIED
    assert not store.bind(16, 0) and not store.bind(0, 4)


def test_generation_wraps_at_sixteen_bits():
    store = engine.KeyStore(num_slots=16)
    store.slots[0].generation = 0xFFFF
    store.bind(0, 1)
    assert store.slots[0].generation == 0


def test_wrapped_generation_does_not_commit():
    store = engine.KeyStore(num_slots=16, num_queues=4)
    store.bind(5, 2)
    assert store.check(5, 2, need_full=False) == Status.OK
    generation = store.slots[5].generation
    for count in range(1 << 16):
        assert store.bind(5, 2) if count % 2 else store.unbind(5)
    assert store.slots[5].generation == generation and store.slots[5].bound
    assert store.commit(5, 2, generation, bytes(range(64))) == Status.SLOT_DENIED
    assert store.check(5, 1, need_full=False) == Status.SLOT_DENIED
    assert store.commit(5, 2, generation, bytes(range(64))) == Status.SLOT_DENIED
    assert store.check(5, 2, need_full=False) == Status.OK
    assert store.commit(5, 2, generation, bytes(range(64))) == Status.OK


def test_register_field_helpers():
    assert engine.queue_status(True, True, True, True, engine.Halt.CPL_BUS, 0x1ABC) == (
        0xF | 2 << 4 | 0x1ABC << 16
    )
    assert engine.slot_command(5, 17, True) == 5 | 17 << 8 | 1 << 16


# jobs


def drbg_for(*chunks):
    return engine.DrbgStream(engine.drbg_words(b"".join(chunks)))


def seeds(label):
    rng = random.Random(label)
    return rng.randbytes(32), rng.randbytes(32), rng.randbytes(32)


def test_drbg_byte_order():
    assert engine.drbg_bytes([0x0807060504030201]) == bytes(range(1, 9))
    stream = engine.DrbgStream([0x0807060504030201, 0x100F0E0D0C0B0A09])
    assert stream(3) == b"\x01\x02\x03" and stream(13) == bytes(range(4, 17))
    with pytest.raises(RuntimeError):
        stream(1)


@pytest.mark.parametrize("pset", list(Pset))
def test_jobs_in_memory_match_fips_203(pset):
    params = engine.PSET_PARAMS[pset]
    d, z, m = seeds(f"memory {pset}")
    memory, store = engine.Memory(), engine.KeyStore()
    ek_address, dk_address, c_address, k_address = 0x10000, 0x20000, 0x30000, 0x40000

    keygen = Descriptor(Opcode.KEYGEN, pset, addr0=ek_address, addr1=dk_address)
    result = engine.run_job(keygen, 0, memory, store, drbg_for(d, z))
    ek, dk = mlkem.keygen_internal(params, d, z)
    assert result.status == Status.OK and result.drbg_used == d + z
    assert result.writes == [(ek_address, ek), (dk_address, dk)]

    encaps = Descriptor(Opcode.ENCAPS, pset, addr0=ek_address, addr1=c_address, addr2=k_address)
    result = engine.run_job(encaps, 0, memory, store, drbg_for(m))
    key, c = mlkem.encaps_internal(params, ek, m)
    assert result.status == Status.OK
    assert result.reads == [(ek_address, params.ek_bytes)]
    assert result.writes == [(c_address, c), (k_address, key)]

    decaps = Descriptor(Opcode.DECAPS, pset, addr0=dk_address, addr1=c_address, addr2=0x50000)
    result = engine.run_job(decaps, 0, memory, store, drbg=None)
    assert result.status == Status.OK
    assert result.reads == [(dk_address, params.dk_bytes), (c_address, params.ct_bytes)]
    assert result.writes == [(0x50000, key)]

    tampered = bytearray(c)
    tampered[len(c) // 2] ^= 0x10
    memory.write(c_address, bytes(tampered))
    result = engine.run_job(decaps, 0, memory, store, drbg=None)
    assert result.status == Status.OK
    assert result.outputs["K"] == mlkem.hash_j(z + bytes(tampered)) != key


@pytest.mark.parametrize("pset", list(Pset))
def test_key_slot_jobs(pset):
    params = engine.PSET_PARAMS[pset]
    d, z, m = seeds(f"slot {pset}")
    memory, store = engine.Memory(), engine.KeyStore()
    store.bind(9, 3)

    keygen = Descriptor(Opcode.KEYGEN, pset, key_slot=True, slot=9, addr0=0x1000, addr1=0x7)
    result = engine.run_job(keygen, 3, memory, store, drbg_for(d, z))
    ek, dk = mlkem.keygen_internal(params, d, z)
    assert result.status == Status.OK and result.slot_committed
    assert result.writes == [(0x1000, ek)]
    assert store.slots[9].seed == d + z and store.slots[9].full

    key, c = mlkem.encaps_internal(params, ek, m)
    memory.write(0x8000, c)
    decaps = Descriptor(Opcode.DECAPS, pset, key_slot=True, slot=9, addr0=0x3, addr1=0x8000, addr2=0x9000)
    result = engine.run_job(decaps, 3, memory, store, drbg=None)
    assert result.status == Status.OK
    assert result.reads == [(0x8000, params.ct_bytes)]
    assert result.writes == [(0x9000, key)]

    denied = engine.run_job(decaps, 4, memory, store, drbg=None)
    assert denied.status == Status.SLOT_DENIED and denied.refused and denied.writes == []


def test_keygen_to_unowned_slot_is_refused():
    memory, store = engine.Memory(), engine.KeyStore()
    store.bind(1, 2)
    for queue, slot in ((0, 1), (2, 0)):
        desc = Descriptor(Opcode.KEYGEN, Pset.ML_KEM_512, key_slot=True, slot=slot, addr0=0x100)
        result = engine.run_job(desc, queue, memory, store, drbg=None)
        assert result.status == Status.SLOT_DENIED and result.refused
        assert memory.bytes == {} and result.drbg_used == b""


def test_rebind_during_keygen_denies_commit():
    d, z, _ = seeds("rebind")
    for rebind in (lambda s: s.bind(4, 1), lambda s: s.bind(4, 0), lambda s: s.unbind(4)):
        memory, store = engine.Memory(), engine.KeyStore()
        store.bind(4, 0)
        desc = Descriptor(Opcode.KEYGEN, Pset.ML_KEM_768, key_slot=True, slot=4, addr0=0x100)
        result = engine.run_job(desc, 0, memory, store, drbg_for(d, z), before_commit=lambda: rebind(store))
        assert result.status == Status.SLOT_DENIED and not result.refused
        assert result.writes == [(0x100, mlkem.keygen_internal(mlkem.ML_KEM_768, d, z)[0])]
        assert store.slots[4].seed == bytes(64) and not store.slots[4].full


def test_decaps_from_empty_slot():
    memory, store = engine.Memory(), engine.KeyStore()
    store.bind(0, 5)
    desc = Descriptor(Opcode.DECAPS, Pset.ML_KEM_768, key_slot=True, slot=0, addr1=0x100, addr2=0x200)
    result = engine.run_job(desc, 5, memory, store, drbg=None)
    assert result.status == Status.SLOT_EMPTY and result.refused and result.reads == []
    assert engine.run_job(desc, 6, memory, store, drbg=None).status == Status.SLOT_DENIED


@pytest.mark.parametrize("pset", list(Pset))
def test_ek_invalid_writes_nothing(pset):
    params = engine.PSET_PARAMS[pset]
    d, z, m = seeds(f"ek {pset}")
    ek, _ = mlkem.keygen_internal(params, d, z)
    bad = bytearray(ek)
    bad[384 * params.k - 1] = 0xFF
    bad[384 * params.k - 2] |= 0xF0
    memory, store = engine.Memory(), engine.KeyStore()
    memory.write(0x100, bytes(bad))
    desc = Descriptor(Opcode.ENCAPS, pset, addr0=0x100, addr1=0x1000, addr2=0x2000)
    result = engine.run_job(desc, 0, memory, store, drbg_for(m))
    assert result.status == Status.EK_INVALID and not result.refused
    assert result.writes == [] and memory.read(0x1000, 16) == bytes(16)


@pytest.mark.parametrize("pset", list(Pset))
def test_dk_invalid_writes_nothing(pset):
    params = engine.PSET_PARAMS[pset]
    d, z, m = seeds(f"dk {pset}")
    ek, dk = mlkem.keygen_internal(params, d, z)
    _, c = mlkem.encaps_internal(params, ek, m)
    bad = bytearray(dk)
    bad[768 * params.k + 40] ^= 1
    memory, store = engine.Memory(), engine.KeyStore()
    memory.write(0x100, bytes(bad))
    memory.write(0x4000, c)
    desc = Descriptor(Opcode.DECAPS, pset, addr0=0x100, addr1=0x4000, addr2=0x8000)
    result = engine.run_job(desc, 0, memory, store, drbg=None)
    assert result.status == Status.DK_INVALID and result.writes == []


def test_error_table_is_complete():
    statuses = {row[1] for row in engine.ERROR_TABLE}
    assert statuses == set(Status) - {Status.OK}


# queues


def test_queue_runs_ring_in_order_across_a_wrap():
    memory, store = engine.Memory(), engine.KeyStore()
    store.bind(2, 1)
    ring = Ring(1, desc_base=0x100000, cpl_base=0x200000)
    queue = engine.QueueModel(1, ring, memory, store)
    d, z, m = seeds("queue")
    batches = [
        [
            Descriptor(Opcode.KEYGEN, Pset.ML_KEM_512, key_slot=True, slot=2, tag=10, addr0=0x1000),
            Descriptor(Opcode.ENCAPS, Pset.ML_KEM_512, tag=11, addr0=0x1000, addr1=0x2000, addr2=0x3000),
        ],
        [
            Descriptor(Opcode.DECAPS, Pset.ML_KEM_512, key_slot=True, slot=2, tag=12, addr1=0x2000, addr2=0x4000),
            Descriptor(0, Pset.ML_KEM_512, tag=13),
        ],
        [Descriptor(Opcode.DECAPS, Pset.ML_KEM_512, key_slot=True, slot=3, tag=14, addr1=0x2000, addr2=0x4000)],
    ]
    drbg = drbg_for(d, z, m)
    records = []
    for batch in batches:
        assert queue.post(batch)
        for _ in batch:
            index, desc, result, record = queue.run_next(drbg)
            records.append(record)
            raw = Record.decode(memory.read(ring.record_address(index), 16))
            assert raw == record
    assert [r.index for r in records] == [0, 1, 2, 3, 0]
    assert [r.phase for r in records] == [1, 1, 0, 0, 1]
    assert [r.tag for r in records] == [10, 11, 12, 13, 14]
    assert [Status(r.status) for r in records] == [
        Status.OK,
        Status.OK,
        Status.OK,
        Status.DESC_INVALID,
        Status.SLOT_DENIED,
    ]
    assert all(r.cycles == 0 for r in records)
    key = mlkem.encaps_internal(mlkem.ML_KEM_512, mlkem.keygen_internal(mlkem.ML_KEM_512, d, z)[0], m)[0]
    assert memory.read(0x3000, 32) == key == memory.read(0x4000, 32)
    assert queue.cpl_index == queue.head == queue.producer == 1
    assert not queue.post([Descriptor(0, 0)] * 3)


def test_queue_halt_and_restart():
    memory, store = engine.Memory(), engine.KeyStore()
    ring = Ring(2)
    queue = engine.QueueModel(0, ring, memory, store)
    assert queue.post([Descriptor(0, 0, tag=t) for t in range(3)])
    queue.run_next(drbg=None)
    assert queue.halt(engine.Halt.DESC_BUS, failed_index=1) == 1
    assert not queue.backlogged
    assert engine.queue_status(True, False, True, False, queue.halt_code, queue.halt_index) == (
        1 | 1 << 2 | 1 << 4 | 1 << 16
    )
    assert queue.restart(2)
    assert queue.head == queue.cpl_index == 2
    _, _, _, record = queue.run_next(drbg=None)
    assert record.index == 2 and record.tag == 2
    assert not queue.backlogged
    assert not queue.restart(0)


def test_queue_resize_wraps_indices():
    memory, store = engine.Memory(), engine.KeyStore()
    queue = engine.QueueModel(0, Ring(3, 0x1000, 0x2000), memory, store)
    assert queue.post([Descriptor(0, 0, tag=t) for t in range(5)])
    queue.run_all(drbg=None)
    assert not queue.resize(1)
    queue.enabled = False
    assert not queue.resize(0) and not queue.resize(13)
    assert queue.resize(1)
    assert queue.producer == queue.head == queue.cpl_index == 1
    assert (queue.ring.desc_base, queue.ring.cpl_base) == (0x1000, 0x2000)
    queue.enabled = True
    assert queue.post([Descriptor(0, 0, tag=9)])
    index, _, _, record = queue.run_next(drbg=None)
    assert index == record.index == 1 and record.phase == 1
    assert queue.doorbell(3)
    queue.enabled = False
    assert not queue.resize(4)
    queue.enabled = True
    queue.run_all(drbg=None)
    queue.enabled = False
    assert queue.resize(4)
    assert queue.producer == queue.head == queue.cpl_index == 3 and queue.ring.phase(3) == 1

def test_drbg_ledger_attributes_interleaved_jobs():
    params = mlkem.ML_KEM_512
    d, z, m = seeds("ledger")
    ek, _ = mlkem.keygen_internal(params, d, z)
    other_ek, _ = mlkem.keygen_internal(params, m, d)
    _, c = mlkem.encaps_internal(params, other_ek, m)
    words = engine.drbg_words(m + d + z)
    ledger = engine.DrbgLedger(words)
    assert ledger.claim_keygen(params, ek) == d + z
    assert ledger.claim_encaps(params, other_ek, c) == m
    assert ledger.claim_encaps(params, other_ek, c) is None
    fresh = engine.DrbgLedger(words)
    assert fresh.claim_encaps(params, ek, c) is None


def test_record_checker():
    rings = {0: Ring(1, cpl_base=0x1000), 5: Ring(2, cpl_base=0x2000)}
    checker = engine.RecordChecker(rings, start_indices={5: 7})
    good = lambda q, i: Record(1, i, 0, rings[q].phase(i)).encode()
    checker.observe(5, 0x2000 + 3 * 16, good(5, 7))
    checker.observe(0, 0x1000, good(0, 0))
    checker.observe(5, 0x2000, good(5, 0))
    with pytest.raises(AssertionError):
        checker.observe(0, 0x1010, Record(1, 1, 0, 0).encode())
    with pytest.raises(AssertionError):
        checker.observe(0, 0x1000, good(0, 2))
    with pytest.raises(AssertionError):
        checker.observe(0, 0x1010, Record(1, 1, 9, 1).encode())
    checker.observe(0, 0x1010, good(0, 1))
    checker.observe(0, 0x1000, Record(1, 2, 0, 0).encode())
