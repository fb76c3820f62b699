Dorchester-PQC interface specification
======================================

Dorchester-PQC runs the ML-KEM key generation, encapsulation and decapsulation of FIPS 203 at the ML-KEM-512, ML-KEM-768 and ML-KEM-1024 parameter sets for software queues that share one engine. Software places 64-byte descriptors in a ring in memory and writes a doorbell. The engine fetches each descriptor, runs the operation with its inputs read from memory (or from an on-chip key slot) and its outputs written to memory, and writes a 16-byte completion record into the queue's completion ring. Two jobs run at once. Every encoding and every computation step follows FIPS 203.

This page states what is seen at the ports and in the registers. The names of registers, fields and codes are those of the package ``dpq_pkg`` and the C header ``include/dpq_regs.h``.

Parameters
----------

=================== ============= ======= ===================================================
Parameter           Range         Default Meaning
=================== ============= ======= ===================================================
``NUM_QUEUES``      4 to 32       16      queues, each with a register page and an ``irq`` line
``NUM_KEY_SLOTS``   16 to 128     64      on-chip key slots
``AXI_DATA_WIDTH``  64 or 128     128     data width of the AXI4 manager
=================== ============= ======= ===================================================

Ports
-----

One clock ``clk`` (533 MHz, rising edge) and one synchronous active-low reset ``rst_n`` drive the block.

===================== ====== ================ =====================================================
Port                  Dir    Width            Description
===================== ====== ================ =====================================================
``clk``               in     1                clock
``rst_n``             in     1                synchronous reset, active low
``s_axil_aw*``        in/out addr 18, prot 3  AXI4-Lite write address (``awaddr``, ``awprot``, ``awvalid``, ``awready``)
``s_axil_w*``         in/out data 32, strb 4  AXI4-Lite write data (``wdata``, ``wstrb``, ``wvalid``, ``wready``)
``s_axil_b*``         in/out resp 2           AXI4-Lite write response (``bresp``, ``bvalid``, ``bready``)
``s_axil_ar*``        in/out addr 18, prot 3  AXI4-Lite read address (``araddr``, ``arprot``, ``arvalid``, ``arready``)
``s_axil_r*``         in/out data 32, resp 2  AXI4-Lite read data (``rdata``, ``rresp``, ``rvalid``, ``rready``)
``m_axi_aw*``         out/in                  AXI4 write address: ``awid`` 4, ``awaddr`` 40, ``awlen`` 8, ``awsize`` 3, ``awburst`` 2, ``awcache`` 4, ``awprot`` 3, ``awuser`` 5, ``awvalid``, ``awready``
``m_axi_w*``          out/in                  AXI4 write data: ``wdata`` W, ``wstrb`` W/8, ``wlast``, ``wvalid``, ``wready``
``m_axi_b*``          in/out                  AXI4 write response: ``bid`` 4, ``bresp`` 2, ``bvalid``, ``bready``
``m_axi_ar*``         out/in                  AXI4 read address: ``arid`` 4, ``araddr`` 40, ``arlen`` 8, ``arsize`` 3, ``arburst`` 2, ``arcache`` 4, ``arprot`` 3, ``aruser`` 5, ``arvalid``, ``arready``
``m_axi_r*``          in/out                  AXI4 read data: ``rid`` 4, ``rdata`` W, ``rresp`` 2, ``rlast``, ``rvalid``, ``rready``
``drbg_valid``        in     1                DRBG word offered
``drbg_data``         in     64               DRBG word, byte 0 in bits 7:0
``drbg_ready``        out    1                DRBG word taken
``irq``               out    ``NUM_QUEUES``   level interrupt per queue
===================== ====== ================ =====================================================

W is ``AXI_DATA_WIDTH``.

Reset
-----

While ``rst_n`` is low every valid and ready output of the block is low, so no port accepts or offers a transfer. ``irq`` is low from the first clock edge of the reset. All registers return to their reset values, every key slot becomes unbound and empty, and both jobs in flight are lost without records.

In the first cycle after ``rst_n`` rises the register file accepts accesses. ``ENGINE_STATUS.INIT_DONE`` is low while the engine scrubs both scratchpad partitions and every key slot, and it rises within 1,000 cycles. No descriptor is fetched before ``INIT_DONE``, and a doorbell written earlier is kept and acted on after it. A slot command written earlier waits with ``P_SLOT_CMD.BUSY`` high until every key slot has been scrubbed, which can be before ``INIT_DONE`` rises.

``rst_n`` resets the attached AXI4 path too: the interconnect and memory behind ``m_axi_*`` must drop every transaction of the engine that is in progress when ``rst_n`` is asserted, so that no response or write data of a transaction from before the reset reaches the engine after it. The engine cannot tell such a stale response from a new one. The testbench resets its memory model with ``rst_n``. The AXI4-Lite path must be reset with ``rst_n`` too. An access that has been accepted and not answered when ``rst_n`` is asserted gets no response.

Registers
---------

The AXI4-Lite subordinate decodes 18 address bits. Queue ``q`` has the 4 KB page at ``q * 0x1000`` for ``q < NUM_QUEUES``. The privileged page is at ``0x20000`` in every build and takes only accesses with ``AxPROT[0]`` (privileged) set. Accesses are 32 bits wide, and a write with strobes other than ``0xF`` is refused. Address bits 1:0 are ignored. Bits that a register does not define, and the ``P_FORCE_DISABLE`` bits of absent queues, are ignored on write and read as zero. The value rules of ``Q_RING_LOG2``, ``P_QUANTUM`` and ``P_WEIGHT`` apply to the whole written value, so ``Q_RING_LOG2`` refuses 0x13.

An access gets ``SLVERR`` and has no effect when it falls in the page of a queue at or above ``NUM_QUEUES``, at an unmapped offset, on the privileged page without ``AxPROT[0]``, or when the register's rule below refuses the value. A read that gets ``SLVERR`` returns zero. A write to a read-only register gets ``SLVERR``.

The subordinate completes one read and one write per cycle at most. When a read and a write of one register complete in the same cycle, the read returns the value from before the write. A write's effect is visible to any read whose address is accepted after the write's response.

Queue page
~~~~~~~~~~

======== ====================== ====== ========= ==============================================================
Offset   Name                   Access Reset     Fields
======== ====================== ====== ========= ==============================================================
0x000    ``Q_DESC_BASE_LO``     RW     0         [31:6] descriptor ring base address bits 31:6, [5:0] zero
0x004    ``Q_DESC_BASE_HI``     RW     0         [7:0] base address bits 39:32
0x008    ``Q_CPL_BASE_LO``      RW     0         [31:4] completion ring base address bits 31:4, [3:0] zero
0x00C    ``Q_CPL_BASE_HI``      RW     0         [7:0] base address bits 39:32
0x010    ``Q_RING_LOG2``        RW     0         [3:0] n, both rings have 2^n entries, 1 to 12
0x014    ``Q_CTRL``             RW     0         [0] ``ENABLE``
0x018    ``Q_DOORBELL``         RW     0         [12:0] producer index
0x01C    ``Q_HEAD``             RO     0         [12:0] index of the next descriptor to dispatch or refuse
0x020    ``Q_CPL_INDEX``        RO     0         [12:0] index of the next record to be written
0x024    ``Q_STATUS``           RO     0         [0] ``ENABLED``, [1] ``BUSY``, [2] ``HALTED``, [3] ``FORCED``, [7:4] halt code, [28:16] halt index
0x028    ``Q_RESTART``          WO               [12:0] restart index, reads as zero
0x02C    ``Q_IRQ_STATUS``       W1C    0         [0] ``DONE``, [1] ``ERROR``
0x030    ``Q_IRQ_ENABLE``       RW     0         [0] ``DONE``, [1] ``ERROR``
0x034    ``Q_ENGINE_STATUS``    RO     0         [0] ``INIT_DONE``
======== ====================== ====== ========= ==============================================================

Writes of ``Q_DESC_BASE_*``, ``Q_CPL_BASE_*`` and ``Q_RING_LOG2`` are refused unless ``Q_CTRL.ENABLE`` is zero and ``Q_STATUS.BUSY`` is zero. ``Q_RING_LOG2`` refuses values outside 1 to 12, and any write while the ring holds a descriptor (producer, head and completion index not all equal). While ``Q_RING_LOG2`` is zero, its reset value, the queue has no ring: a doorbell write and a write that sets ``Q_CTRL.ENABLE`` are refused. Low address bits below the alignment are ignored on write and read as zero.

``Q_STATUS.ENABLED`` is ``Q_CTRL.ENABLE`` and not force-disabled. ``FORCED`` mirrors the queue's ``P_FORCE_DISABLE`` bit. ``HALTED``, the halt code and the halt index are described under Errors.

``BUSY`` is high while a descriptor fetch of the queue is outstanding, while its head descriptor is between its grant and its hand-off or refusal, while a job of the queue is in flight, while a record of the queue waits or is being written (up to its write response), and from a halting error until ``HALTED`` is shown. A head descriptor that has been fetched and waits for a grant or a free context does not hold ``BUSY`` high. Such a descriptor is dropped when the queue stops and fetched again from ``Q_HEAD`` when the queue next runs, so a configuration write, which needs the queue disabled, never meets it.

Privileged page
~~~~~~~~~~~~~~~

============== ========================== ====== ========= ==========================================================
Offset         Name                       Access Reset     Fields
============== ========================== ====== ========= ==========================================================
0x000          ``P_ENGINE_STATUS``        RO     0         [0] ``INIT_DONE``
0x004          ``P_QUANTUM``              RW     512       [15:0] deficit quantum, 1 to 65535
0x008          ``P_FORCE_DISABLE``        RW     0         bit q force-disables queue q
0x00C          ``P_SLOT_CMD``             RW     0         [6:0] slot, [12:8] queue, [16] 1 bind or 0 unbind, [31] ``BUSY`` (read only)
0x010          ``P_PARAMS``               RO               [5:0] ``NUM_QUEUES``, [15:8] ``NUM_KEY_SLOTS``, [16] 1 for a 128-bit bus
0x100 + 4q     ``P_WEIGHT[q]``            RW     1         [3:0] weight of queue q, 1 to 8
0x400 + 4s     ``P_SLOT_INFO[s]``         RO     0         [4:0] owner, [8] ``BOUND``, [9] ``FULL``, [31:16] bind generation
============== ========================== ====== ========= ==========================================================

``P_WEIGHT`` refuses values outside 1 to 8 and ``P_QUANTUM`` values outside 1 to 65535. A ``P_SLOT_CMD`` write is refused while ``BUSY`` is high or when the slot is ``NUM_KEY_SLOTS`` or more, and a bind is also refused when the queue is ``NUM_QUEUES`` or more. An unbind ignores the queue field. A read of ``P_SLOT_CMD`` returns the last command accepted, with ``BUSY``. ``P_WEIGHT`` and ``P_SLOT_INFO`` entries beyond the build's queues and slots are unmapped.

Interrupts
~~~~~~~~~~

``IRQ_STATUS.DONE`` is set when a record of the queue has been written and its write response was OKAY. ``IRQ_STATUS.ERROR`` is set when the queue halts. ``irq[q]`` is ``|(Q_IRQ_STATUS & Q_IRQ_ENABLE)`` of queue q, a level. Writing a one clears a status bit. A set and a clear in one cycle leave the bit set.

Rings and indices
-----------------

Each queue has a descriptor ring of 2^n entries of 64 bytes at ``Q_DESC_BASE`` and a completion ring of 2^n entries of 16 bytes at ``Q_CPL_BASE``. All four indices (producer, head, completion and restart) are n+1 bits wide. The low n bits select the entry and bit n counts laps. Index arithmetic is modulo 2^(n+1), and bits of a written index above bit n are ignored. An accepted ``Q_RING_LOG2`` write leaves each index at its value modulo 2^(n+1) of the new n, so a queue at index 5 on a ring of 8 entries is at index 1 after a change to 2 entries, and its next record carries index 1.

Software writes the producer index to ``Q_DOORBELL`` after writing descriptors. The queue is backlogged while the producer index differs from ``Q_HEAD``, the queue is enabled, not force-disabled and not halted. At most 2^n descriptors may be ahead of ``Q_CPL_INDEX``: a doorbell write for which ``(producer - Q_CPL_INDEX) mod 2^(n+1)`` exceeds 2^n is refused with ``SLVERR``. A doorbell write that would move the producer index backwards, that is with ``(producer - Q_CPL_INDEX)`` smaller than the same distance of the current producer index, modulo 2^(n+1), is refused too. A doorbell write and a head advance in the same cycle are independent, because the head never passes the producer index.

``Q_HEAD`` advances when its descriptor is handed to a job context or refused with a record. A descriptor that has been fetched and waits for a context has not advanced it. Because a doorbell write can never move the producer index backwards, a posted descriptor cannot be taken back: a doorbell write of the ``Q_HEAD`` value while the head descriptor is fetched or waits for a context is refused, and that descriptor runs.

Descriptor i is read from ``Q_DESC_BASE + (i mod 2^n) * 64`` and its record is written to ``Q_CPL_BASE + (i mod 2^n) * 16``. A record's ``PHASE`` bit is the inverse of bit n of its index, so records of the first lap carry phase 1 over a ring that software zeroed. Software polls the record at its own completion index for the phase it expects, or reads ``Q_CPL_INDEX``.

Descriptor
~~~~~~~~~~

The descriptor is 64 bytes, little endian.

====== ======= ============ =================================================================
Offset Bits    Field        Meaning
====== ======= ============ =================================================================
0x00   3:0     ``OPCODE``   1 KeyGen, 2 Encaps, 3 Decaps
0x00   5:4     ``PSET``     0 ML-KEM-512, 1 ML-KEM-768, 2 ML-KEM-1024
0x00   6       ``KEY_SLOT`` KeyGen: the seed goes to a key slot. Decaps: the key comes from a key slot
0x00   7       ``FENCE``    start only after every older job of the queue has ended
0x00   14:8    ``SLOT``     key slot number, used when ``KEY_SLOT`` is set and ignored otherwise
0x00   31:15   reserved     must be zero
0x04   31:0    reserved     ignored
0x08   63:0    ``TAG``      returned in the record
0x10   63:0    ``ADDR0``    buffer address, 16-byte aligned, bits 63:40 zero
0x18   63:0    ``ADDR1``    buffer address, 16-byte aligned, bits 63:40 zero
0x20   63:0    ``ADDR2``    buffer address, 16-byte aligned, bits 63:40 zero
0x28   -       reserved     ignored
====== ======= ============ =================================================================

Buffers of each operation (k is 2, 3 or 4 and du, dv are those of the parameter set):

============================ ==================================== ====================================== ===============================
Operation                    ADDR0                                ADDR1                                  ADDR2
============================ ==================================== ====================================== ===============================
KeyGen                       ek out, 384k + 32 bytes              dk out, 768k + 96 bytes                unused
KeyGen, ``KEY_SLOT``         ek out                               unused                                 unused
Encaps                       ek in                                c out, 32(du k + dv) bytes             K out, 32 bytes
Decaps                       dk in                                c in                                   K out
Decaps, ``KEY_SLOT``         unused                               c in                                   K out
============================ ==================================== ====================================== ===============================

Only the addresses an operation uses are checked. A buffer that runs past the top of the 40-bit address space wraps to address zero, and when a job's output buffers overlap, the overlapping bytes are undefined. ``KEY_SLOT`` set on an Encaps is invalid. A Decaps whose dk holds coefficients of 3329 or more passes, because FIPS 203, section 7.3, checks only the length and the hash of dk, and ByteDecode12 reduces them. The contents of ek, dk, c and K are those of ML-KEM.KeyGen_internal, ML-KEM.Encaps_internal and ML-KEM.Decaps_internal in FIPS 203, section 6, with d and z (KeyGen) or m (Encaps) taken from the DRBG port. A key slot holds the 64-byte seed d||z.

Completion record
~~~~~~~~~~~~~~~~~

====== ======= ============ ========================================================================
Offset Bits    Field        Meaning
====== ======= ============ ========================================================================
0x00   63:0    ``TAG``      the descriptor's tag
0x08   15:0    ``INDEX``    the descriptor's n+1-bit index
0x08   23:16   ``STATUS``   status code
0x08   24      ``PHASE``    inverse of bit n of the index
0x08   31:25   zero
0x0C   31:0    ``CYCLES``   engine cycles from dispatch to job end (zero for a refused descriptor)
====== ======= ============ ========================================================================

Status codes
~~~~~~~~~~~~

===== =================== ============================================================================
Code  Name                Meaning
===== =================== ============================================================================
0     ``OK``              the operation completed (a Decaps whose ciphertext fails the re-encryption check also returns OK, with the implicit-rejection key)
1     ``DESC_INVALID``    bad opcode, parameter set, reserved bit, ``KEY_SLOT`` use, slot number or address
2     ``SLOT_DENIED``     the slot is not bound to the queue, or was rebound during a KeyGen to it
3     ``SLOT_EMPTY``      Decaps from a slot that holds no seed
4     ``EK_INVALID``      Encaps with an ek that fails the modulus check of FIPS 203, section 7.2
5     ``DK_INVALID``      Decaps with a dk that fails the hash check of FIPS 203, section 7.3
6     ``BUS_ERROR``       a read or write of the job's own buffers got SLVERR or DECERR
7     ``ABORTED``         the queue was disabled while the job ran
===== =================== ============================================================================

Job flow and ordering
---------------------

The scheduler fetches the head descriptor of a queue with one 64-byte read and checks it. When the queue is granted (see Scheduling) the scheduler either refuses the descriptor (a record with ``DESC_INVALID``, ``SLOT_DENIED`` or ``SLOT_EMPTY``, no buffer touched, no context used) or hands it to a free job context. A grant needs a free context, also when the descriptor is then refused. When both contexts are free the job goes to context 0. The job reads its inputs once, writes its outputs, and ends when every write of its buffers has its write response. Its record is then written. A job's ``CYCLES`` counts from the cycle it was handed to a context to the cycle it ended.

Records of a queue are written in ring order, one at a time: the next record's write is issued only after the previous one's OKAY response. A job that ends while an older job of its queue is still running keeps its record until the older record is written. After every OKAY, ``Q_CPL_INDEX`` advances by one and ``IRQ_STATUS.DONE`` is set. Every descriptor that is dispatched or refused gets exactly one record unless its queue halts. Records of different queues are written in no fixed order.

A queue has at most two descriptors dispatched and not yet completed. A descriptor with ``KEY_SLOT`` is not dispatched while an older in-flight job of its queue names the same slot, so jobs on one slot run in ring order. A descriptor with ``FENCE`` is not dispatched while any older job of its queue is in flight. Without ``FENCE``, two jobs of one queue may run at once and their buffer reads and writes are unordered with respect to each other: a job that reads a buffer written by an older job of its queue needs ``FENCE``.

Key slots
---------

The privileged page binds a slot to a queue or unbinds it through ``P_SLOT_CMD``. A bind or unbind increments the slot's bind generation, writes zero over the seed and clears ``FULL``, and ``BUSY`` is high until it has. A KeyGen to a slot writes ek to memory and, as its last step, writes d||z into the slot and sets ``FULL`` (replacing any seed the slot held), only if the slot is still bound to the queue with the generation it had when the job was dispatched. Otherwise it writes nothing into the slot and completes with ``SLOT_DENIED``, and the ek it wrote must be discarded. A KeyGen to a slot that ends with ``ABORTED``, or that a halt drops, may have written its seed into the slot. One that ends with any other status but ``OK`` has not. The scheduler checks the slot of a descriptor before dispatch, so a KeyGen or Decaps naming a slot that is not bound to its queue, or a Decaps naming an empty slot, is refused with ``SLOT_DENIED`` or ``SLOT_EMPTY`` and ``CYCLES`` zero, and writes nothing. A Decaps from a slot then reads the seed once, when the job starts, after checking again in the same cycle that the slot is bound to its queue and full. When a bind has changed the slot in between, the job completes with ``SLOT_DENIED`` or ``SLOT_EMPTY`` and its measured ``CYCLES``, without reading or writing any buffer. The order of a bind against a job's slot access (the check at dispatch, the seed read or the commit) is the order in which they reach the key store, and either outcome is possible when they are issued together. No register or port returns a slot's seed. ``P_SLOT_INFO`` shows the slot as it is when the read is carried out, so while ``P_SLOT_CMD.BUSY`` is high it can show the slot before or after the command. After an unbind, ``P_SLOT_INFO`` shows the last owner with ``BOUND`` low.

The bind generation is 16 bits and wraps, so a KeyGen's commit also requires that no bind or unbind of the slot has been carried out since the slot was last checked for its owner. A job naming a slot is not dispatched while an older job of its queue naming the same slot is in flight, so the last such check before a KeyGen's commit is its own check at dispatch. A KeyGen whose slot is rebound while it runs therefore completes with ``SLOT_DENIED``, whatever the number of rebinds, even when the generation has come back to its value at dispatch.

Scheduling
----------

Queues share the engine by weighted deficit round-robin, charged in engine cycles. Each queue has a weight w (``P_WEIGHT``, 1 to 8) and a signed deficit. The deficit is kept per unit of weight, as a balance B equal to the deficit in cycles times 840/w (840 is the least common multiple of 1 to 8), so balances of queues with different weights compare directly and every charge is exact. B is zero after reset and after a restart, is 32 bits wide and saturates at -2^31.

- A queue is backlogged while it is enabled, not force-disabled, not halting or halted, and has a descriptor posted or its head on chip. A queue that is not backlogged is neither eligible, a waiting pass holder nor a contender (below), so it takes part in no decision, and the rotation never waits for its head. A disable or force-disable drops its head from the chip, and the queue keeps its pass (below). A halt clears it.
- A queue is eligible when it is backlogged, its head descriptor has been fetched, and its head is not held back. The head is held back while ``(Q_HEAD - Q_CPL_INDEX) mod 2^(n+1)`` is 2 or more (two descriptors dispatched or refused and without a record), while the head names a slot that an older in-flight job of the queue names, and while the head has ``FENCE`` and an older job of the queue is in flight.
- Each eligible queue has a key K = B - (E/2) * 840/w, where E is the estimate of its head job (below). E is the refusal charge R (below) for a head that the fetch found invalid, which will be refused with ``DESC_INVALID``. A head that the slot check at dispatch refuses has the estimate of its operation, because that check comes after the grant. K is the balance the queue will have half-way through its head job, and it is compared exactly, as a 33-bit value. When a job context is free, the grant goes to the eligible queue with the largest K. Equal keys go to the first such queue after the last queue whose head was dispatched or refused, in queue-number order, with queue 0 first after reset. The keys are compared in a pipeline, so a grant considers only the queues that have been eligible for the last 2 + log2(``NUM_QUEUES``) cycles (6 with 16 queues), and a queue that has just become eligible can be passed over by one grant.
- A job is charged at dispatch the constant estimate E of its operation, parameter set and key source, and the charge is corrected to its measured ``CYCLES`` when it ends, so B falls by E * 840/w at dispatch and by (``CYCLES`` - E) * 840/w at the end, with the w of the dispatch. ``CYCLES`` above 2^20 - 1 is charged as 2^20 - 1.
- A grant that starts no job is charged R = 1,024 cycles once, and the charge is never corrected. This holds for a refused descriptor, whose record keeps ``CYCLES`` zero, and for a grant that is cancelled before its hand-off to a context because its queue was disabled, force-disabled or halted in between. B falls by R * 840/w, with the w of the head's key, which is the weight taken at the head's fetch. A disable, force-disable or halt that reaches the scheduler in the cycle of the hand-off cancels it, so no job starts and the grant is charged R.
- When a context is free, at least one queue is eligible, and every eligible queue other than a waiting pass holder (below) is in debt (B below zero), every queue's balance gains 840 * ``P_QUANTUM`` (w times ``P_QUANTUM`` cycles). While no pass holder waits, the refill is made in place of a grant. While one waits, the refill is made together with the rotation grant, in the same decision, and neither is made while the rotation waits for a pass holder's head fetch. The refill follows the queues' state of two cycles before, as the rotation does. No refill or correction raises a balance above 840 * ``P_QUANTUM``, and a queue that is not backlogged is capped at zero by a refill. Becoming backlogged never raises a balance, so a queue cannot clear its debt by going idle. A refill adds the same amount to every eligible queue, so it never changes their order.
- A queue receives a first-job pass when a descriptor is posted to its empty ring while it has no job in flight. The pass is kept until the queue's head is dispatched or refused, its ring is empty again, or it halts. It outlives one cancelled grant, and a second cancelled grant before the head is dispatched or refused uses it. A pass holder is waiting while it is backlogged, its head is not held back, and no contender has a heavier key weight. The contenders are the queues that are eligible or backlogged with no head on chip. The key weight of a queue with its head on chip is the weight taken at that head's fetch, and that of a queue with no head on chip is its ``P_WEIGHT``. A pass holder that is not waiting keeps its pass and competes by its key. While any pass holder is waiting, the keys are set aside and grants go in rotation: the grant goes to the first queue after the last queue whose head was dispatched or refused, in queue-number order, that is eligible and not in debt or is a waiting pass holder, and while that queue's head is still being fetched no grant is made. The rotation follows the queues' state of two cycles before, so here too a queue that has just become eligible or received its pass can be passed over by one grant.
- Grants are made one at a time. After a grant no decision is made until the grant has been handed off, refused or cancelled, and then none until the change that this outcome makes to the pointer, the balances and the queue's head has reached the view that the decisions read. A granted queue therefore takes part in no decision until its outcome is in that view, even with both contexts free, and a head is never granted twice. A queue whose grant was cancelled because it stopped is not eligible in any decision while it stays stopped, so one disable, force-disable or halt cancels at most one grant.

The estimates E are:

========== ======= ======= ========
Operation  512     768     1024
========== ======= ======= ========
KeyGen     3,000   4,300   6,000
Encaps     3,700   5,300   7,400
Decaps     5,000   7,500   10,500
Decaps,    7,000   10,200  14,000
key slot
========== ======= ======= ========

Each queue's head descriptor is kept on chip from its fetch to its dispatch or refusal. A descriptor counts as posted while ``(producer - Q_HEAD) mod 2^(n+1)`` is between 1 and 2^n. A descriptor whose fetch has been issued is dispatched or refused exactly once, whatever the producer index does meanwhile, unless its queue stops first. A change of ``P_QUANTUM`` applies from the next refill, except that a balance above the new cap of 840 * ``P_QUANTUM`` is lowered to it at once. A change of a weight applies from the next charge and the next head fetch of the queue. With equal weights, a queue that becomes backlogged with no job in flight and an empty ring has its head job started after at most one job from each other queue, whatever its balance, and with unequal weights the same holds while no contender has a heavier key weight. The count starts when the queue becomes backlogged. A disable ends it, and when the queue is enabled again while it still holds its pass, the count starts again at the enable. The bound does not hold for a queue whose pass was used by a second cancelled grant, until it receives a new pass. A queue that posts one descriptor each time it is idle therefore gets a pass for every job. Beside heavier contenders its pass does not wait and its debt holds it back.

Grants that start no job are bounded by the keys. Take a queue q whose heads are jobs with estimate E_q and two consecutive dispatches of q, the first of them granted by key. Count the grants to another queue j between them that are made while q is eligible and considered and no pass holder waits, for a j that was considered at q's grant. Their number N_j is at most::

    N_j <= floor( ((E_q + D_q) * w_j / w_q + (X_j - R) / 2) / R ) + 2

where X_j is the estimate in j's key at q's grant (R for a head found invalid, the operation's estimate for a head that the slot check refuses, at most 14,000) and D_q = max(0, ``CYCLES`` - E_q) of a job of q that ends between the two dispatches, at most 2^20 - 1 - E_q. The weights are those of the two queues' keys. Grants made while q is not eligible are not counted, so a queue whose heads are held back (``FENCE``, a slot hold, or two descriptors without a record) is not protected by the bound. For a j that was not considered at q's grant, its key's lead over q's at that grant must be added. Grants made in rotation set the keys aside and follow the start bound instead.

Fairness is measured on the records. Take the completed jobs of all queues in record-write order and, for every window of 1,000 consecutive records, the sum S_q of ``CYCLES`` over queue q's records in the window and S the sum over all queues. A queue's share is S_q / S and its weighted share is w_q divided by the sum of the weights of the queues that are backlogged throughout the window. The error of a queue in a window is the absolute difference of the two shares divided by the weighted share, and the requirement is an error of at most 5% for every queue and window.

Jobs are whole, and this sets a floor under the window error that no scheduler can go below. The fairness test runs 16 backlogged queues with weights 1 to 8 twice (a weight sum of 72) and draws each job evenly from ten operations whose ``CYCLES`` run from 2,329 (KeyGen-512 to a slot) to 14,833 (Decaps-1024 from a slot), with a mean of 6,506. A window of 1,000 records then holds about 6.51 million cycles, and a queue of weight w is due w/72 of them, about 90,400 w cycles or 13.9 w jobs. As the window slides by one record, a queue's sum S_q drops by a whole job when its first record leaves the window and rises by a whole job when its own next record enters, while its weighted share barely moves. One job more or less in a window therefore moves the error by the following amounts.

====== =============== ============= ============ =============
Weight Jobs per window Shortest job  Mean job     Longest job
====== =============== ============= ============ =============
1      13.9            2.6%          7.2%         16.4%
2      27.8            1.3%          3.6%         8.2%
3      41.7            0.9%          2.4%         5.5%
4      55.6            0.6%          1.8%         4.1%
5      69.4            0.5%          1.4%         3.3%
6      83.3            0.4%          1.2%         2.7%
7      97.2            0.4%          1.0%         2.3%
8      111.1           0.3%          0.9%         2.1%
====== =============== ============= ============ =============

Over the 3,001 windows of a 4,000-record run, a queue's error swings through at least one of its own jobs, so its worst window error is at least half the longest job it runs in the run. A scheduler that serves a queue when it is furthest behind its share leaves it one whole job behind just before that job's record, so the worst window error is close to a whole longest job. With Decaps-1024 from a slot in the mix, the floor is between 8.2% and 16.4% for weight 1, between 4.1% and 8.2% for weight 2 and between 2.7% and 5.5% for weight 3. Keying the grant to the balance at the middle of the head job, rather than at its start, is meant to keep a queue's error between the two ends.

Memory access
-------------

The AXI4 manager issues INCR bursts of full-width beats with all strobes set, of at most eight beats, that never cross a 4 KB boundary. ``AxCACHE`` is ``0b0010`` and ``AxPROT`` is ``0b010`` on every request. ``AxUSER`` carries the number of the queue on whose behalf the request is made, so that the system can apply the tenant's address translation.

================ ===== ======================================================
Requester        ID    Use
================ ===== ======================================================
descriptor fetch AR 0  64-byte descriptor reads
job context 0    AR 1  input buffers of the job in context 0
job context 1    AR 2  input buffers of the job in context 1
job context 0    AW 1  output buffers of the job in context 0
job context 1    AW 2  output buffers of the job in context 1
records          AW 3  16-byte completion records
================ ===== ======================================================

At most eight reads are outstanding, and at most 31 write bursts of each ID. The engine always accepts read data and write responses (``rready`` and ``bready`` are high from the second cycle after reset). Any response other than OKAY counts as an error. Write data of each burst is ready before its write address is issued, and write data follows write-address order. Responses of one ID are expected in request order, as AXI4 requires. Requests of different IDs are unordered.

DRBG
----

The engine takes 64-bit words from the DRBG with a valid/ready handshake, byte 0 in bits 7:0. KeyGen takes 8 words (d then z, 32 bytes each) and Encaps takes 4 words (m). A job takes its words in one unbroken run, and one job's run never interleaves with the other job's. The order of two jobs' runs is the order in which the jobs reach their DRBG step, and when both reach it in the same cycle the job that started first goes first. An aborted job discards the words it has taken, and the next job starts a fresh run. A job that waits for a word never delays the other job's use of other units. ``drbg_ready`` is low in reset and whenever no job waits for a word. A job aborted while it waits for a word stops waiting at once, so an abort never depends on the DRBG.

Errors
------

======================================================== ========================================== ================
Event                                                    Result                                     Queue afterwards
======================================================== ========================================== ================
bad opcode, parameter set, reserved bit, slot or address record ``DESC_INVALID``, no buffer touched runs
slot not bound to the queue                              record ``SLOT_DENIED``, no buffer touched  runs
Decaps from an empty slot                                record ``SLOT_EMPTY``, no buffer touched   runs
ek coefficient 3329 or more                              record ``EK_INVALID``, no output written   runs
dk hash check fails                                      record ``DK_INVALID``, no output written   runs
SLVERR or DECERR on the job's buffer read or write       job aborts, record ``BUS_ERROR``           runs
SLVERR or DECERR on a descriptor fetch                   halt with code 1                           halted
SLVERR or DECERR on a record write                       halt with code 2                           halted
queue disabled with a job in flight                      job aborts, record ``ABORTED``             stops fetching
======================================================== ========================================== ================

A halt aborts every job of the queue, discards every record of the queue that the engine has not begun to write, and stops fetching. It takes effect at most 43 cycles (39 at a 64-bit data width) after the last data beat of the failing descriptor fetch is taken, or 3 cycles after the error response of the failing record write is taken. A record that the engine began to write before that cycle is still written, even when its write address is presented later, and with an OKAY response it counts for the halt index. The record of a job of the queue whose last AXI response is taken in that cycle or later is therefore always discarded. The halt code is that of the first error, and a descriptor fetch error and a record write error of one queue in the same cycle give code 2. A descriptor fetch that returns after its queue stopped is discarded, with or without an error, so it never halts the queue. ``Q_STATUS.HALTED``, the halt code and the halt index (the index of the first descriptor without a record) are shown, and ``IRQ_STATUS.ERROR`` is set, once the queue's jobs and record writes are all gone. The halt index equals ``Q_CPL_INDEX``. The halt code and halt index read zero while ``HALTED`` is low. Software clears the halt by writing ``Q_RESTART`` with the index to start from, which sets ``Q_HEAD`` and ``Q_CPL_INDEX`` to it and zeroes the deficit. The write is refused unless the queue is halted and not busy and the restart index is at most 2^n entries behind the producer index. Other queues are not affected by a halt.

Disabling a queue (``Q_CTRL.ENABLE`` cleared or its ``P_FORCE_DISABLE`` bit set) stops fetching at once. A descriptor fetch that the engine has started by the cycle in which the disabling write is carried out is in progress. It completes and the descriptor is not dispatched, so the head does not advance. Its read address can be presented after that write's response, once a read slot is free, and ``BUSY`` stays high until its data has returned. A job in flight is aborted and its record is written with ``ABORTED`` in ring order. A record already waiting is written. ``BUSY`` falls when the queue's jobs and records are gone. Enabling the queue again resumes from ``Q_HEAD``.

A job that has not ended by the cycle in which the write response of the disabling register write is first offered is aborted. Its record carries ``ABORTED``, unless an error had aborted the job in an earlier cycle (a bus error, a failed modulus or hash check, or a failed slot read) and it keeps that status. A job ends two or more cycles after the last write response of its buffers is accepted, so a job whose last write response is accepted in the cycle before that register write response, or later, is always aborted.

An aborted job stops issuing work, drops its streams at the next block or beat boundary, accepts and drops every outstanding AXI response of its own, and ends. Apart from the wait for its outstanding AXI responses, an abort completes within 2,000 cycles. It never affects the other job.

Timing and secrets
------------------

The cycle count of an operation depends on its operation, parameter set, key source, the number of SHAKE128 blocks that SampleNTT needs for the public matrix, and the addresses of its buffers, and the timing of the memory, the DRBG and the other job, and on nothing else. In particular a Decaps takes the same number of cycles for a valid and a tampered ciphertext. Matrix sampling depends on the public seed rho only.
