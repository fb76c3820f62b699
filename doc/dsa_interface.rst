ML-DSA signing engine interface specification
=============================================

The ML-DSA signing engine (``dpq_dsa_top``) computes ML-DSA signatures of FIPS 204 at the ML-DSA-44, ML-DSA-65 and ML-DSA-87 parameter sets. It runs one job at a time. Software writes the job registers on the engine's register page and sets ``CTRL.START``. The engine reads the secret key, the context string and the message (or the message representative mu) from memory over its AXI4 manager, runs the rejection loop of ML-DSA.Sign_internal (FIPS 204, Algorithm 7) and writes the signature sigma to memory. It then posts an outcome in ``STATUS`` and raises its interrupt. The engine is a block of its own. It shares no port or register with the ML-KEM engine of this repository.

Names of registers, fields and codes are those of the package ``dpq_dsa_pkg`` and the C header ``include/dpq_dsa_regs.h``.

Parameters
----------

==================== ================ ======= ==============================================================
Parameter            Range            Default Meaning
==================== ================ ======= ==============================================================
``AXI_DATA_WIDTH``   64 or 128        128     data width of the AXI4 manager
``MIN_LOOP_LIMIT``   1 to 9362        814     reset value and floor of ``LOOP_LIMIT``
==================== ================ ======= ==============================================================

The default of ``MIN_LOOP_LIMIT`` is 814, the least bound on the iterations of ML-DSA.Sign_internal that FIPS 204, Appendix C, allows. A build with a lower value is for testing only.

Ports
-----

One clock ``clk`` (533 MHz, rising edge) and one synchronous active-low reset ``rst_n`` drive the block.

===================== ====== ================ ====================================================================================================
Port                  Dir    Width            Description
===================== ====== ================ ====================================================================================================
``clk``               in     1                clock
``rst_n``             in     1                synchronous reset, active low
``s_axil_aw*``        in/out addr 12, prot 3  AXI4-Lite write address (``awaddr``, ``awprot``, ``awvalid``, ``awready``)
``s_axil_w*``         in/out data 32, strb 4  AXI4-Lite write data (``wdata``, ``wstrb``, ``wvalid``, ``wready``)
``s_axil_b*``         in/out resp 2           AXI4-Lite write response (``bresp``, ``bvalid``, ``bready``)
``s_axil_ar*``        in/out addr 12, prot 3  AXI4-Lite read address (``araddr``, ``arprot``, ``arvalid``, ``arready``)
``s_axil_r*``         in/out data 32, resp 2  AXI4-Lite read data (``rdata``, ``rresp``, ``rvalid``, ``rready``)
``m_axi_aw*``         out/in                  AXI4 write address: ``awid`` 4, ``awaddr`` 40, ``awlen`` 8, ``awsize`` 3, ``awburst`` 2, ``awcache`` 4, ``awprot`` 3, ``awuser`` 8, ``awvalid``, ``awready``
``m_axi_w*``          out/in                  AXI4 write data: ``wdata`` W, ``wstrb`` W/8, ``wlast``, ``wvalid``, ``wready``
``m_axi_b*``          in/out                  AXI4 write response: ``bid`` 4, ``bresp`` 2, ``bvalid``, ``bready``
``m_axi_ar*``         out/in                  AXI4 read address: ``arid`` 4, ``araddr`` 40, ``arlen`` 8, ``arsize`` 3, ``arburst`` 2, ``arcache`` 4, ``arprot`` 3, ``aruser`` 8, ``arvalid``, ``arready``
``m_axi_r*``          in/out                  AXI4 read data: ``rid`` 4, ``rdata`` W, ``rresp`` 2, ``rlast``, ``rvalid``, ``rready``
``drbg_valid``        in     1                DRBG word offered
``drbg_data``         in     64               DRBG word, byte 0 in bits 7:0
``drbg_ready``        out    1                DRBG word taken
``irq``               out    1                level interrupt
===================== ====== ================ ====================================================================================================

W is ``AXI_DATA_WIDTH``.

Reset
-----

While ``rst_n`` is low every valid and ready output of the block is low and ``irq`` is low, so no port accepts or offers a transfer. All registers return to their reset values and a job in progress is lost without a status. The engine drops its AXI transactions without waiting for them, so the AXI path attached to the manager port must be reset together with the engine. A response to a transaction issued before the reset must never reach the engine after it. The AXI4-Lite path must be reset with ``rst_n`` too. An access that has been accepted and not answered when ``rst_n`` is asserted gets no response.

In the first cycle after ``rst_n`` rises the register file accepts accesses. ``STATUS.INIT_DONE`` is low while the engine clears its coefficient scratchpad and seed registers, and it rises within 1,000 cycles. ``START`` is ignored until then (see ``STATUS.START_IGNORED``). The block has one clock domain, so there is no partial reset.

Registers
---------

The AXI4-Lite subordinate decodes address bits 11:2 of one 4 KB page. Address bits 1:0 and ``AxPROT`` are ignored. Accesses are 32 bits wide. A write with strobes other than ``0xF``, an access at an unmapped offset, a write to a read-only register and a write whose value the register's rule refuses get ``SLVERR`` and have no effect. A read that gets ``SLVERR`` returns zero.

The subordinate completes at most one read and one write per cycle. When a read and a write of one register complete in the same cycle, the read returns the value from before the write. A write's effect is visible to any read whose address is accepted after the write's response.

======== ===================== ====== ================== ====================================================================================
Offset   Name                  Access Reset              Fields
======== ===================== ====== ================== ====================================================================================
0x000    ``ID``                RO     0x44530100         block identifier and version
0x004    ``CTRL``              WO                        [0] ``START``, [1] ``ABORT``; reads as zero
0x008    ``STATUS``            RO     0                  [0] ``BUSY``, [1] ``INIT_DONE``, [2] ``START_IGNORED`` (W1C), [3] ``ENDED``, [15:8] ``CODE``, [19:16] ``DETAIL``
0x00C    ``JOB``               RW     0                  [1:0] ``PSET``, [5:4] ``MODE``, [8] ``HEDGED``
0x010    ``SK_ADDR_LO``        RW     0                  sk address bits 31:0
0x014    ``SK_ADDR_HI``        RW     0                  [7:0] sk address bits 39:32
0x018    ``MSG_ADDR_LO``       RW     0                  message (or mu) address bits 31:0
0x01C    ``MSG_ADDR_HI``       RW     0                  [7:0] address bits 39:32
0x020    ``MSG_LEN``           RW     0                  message length in bytes
0x024    ``CTX_ADDR_LO``       RW     0                  context string address bits 31:0
0x028    ``CTX_ADDR_HI``       RW     0                  [7:0] address bits 39:32
0x02C    ``CTX_LEN``           RW     0                  context string length in bytes
0x030    ``SIG_ADDR_LO``       RW     0                  sigma address bits 31:0
0x034    ``SIG_ADDR_HI``       RW     0                  [7:0] address bits 39:32
0x038    ``STREAM_ID``         RW     0                  [7:0] ``AxUSER`` of every AXI4 transfer of the job
0x03C    ``LOOP_LIMIT``        RW     ``MIN_LOOP_LIMIT`` [15:0] most rejection-loop iterations of a job
0x040    ``ITERATIONS``        RO     0                  [15:0] iterations run by the last job
0x044    ``CYCLES``            RO     0                  cycles of the last job
0x048    ``IRQ_STATUS``        W1C    0                  [0] ``DONE``
0x04C    ``IRQ_ENABLE``        RW     0                  [0] ``DONE``
0x050    ``PARAMS``            RO                        [0] 1 for a 128-bit AXI4 bus, [31:16] ``MIN_LOOP_LIMIT``
======== ===================== ====== ================== ====================================================================================

The ``_HI`` registers keep bits 7:0. Higher bits are ignored on write and read as zero. The job registers are ``JOB`` to ``LOOP_LIMIT``. While ``STATUS.BUSY`` is high every write of a job register is refused, so a running job's registers never change, and a read returns the value the job runs with. ``LOOP_LIMIT`` refuses values below ``MIN_LOOP_LIMIT`` and above 9362, the cap that keeps the ExpandMask nonce kappa + r below 2^16 at l = 7.

``STATUS.BUSY`` is high from the cycle after an accepted ``START`` until the status of the job is posted. ``ENDED`` is set when a status is posted and cleared by an accepted ``START``. ``CODE`` and ``DETAIL`` hold the outcome of the last job and are zero after reset. ``START_IGNORED`` is set whenever a ``START`` is ignored and stays set until software writes a one to it. A write of ``STATUS`` with any other bit set is not refused, and those bits are ignored.

``ITERATIONS`` and ``CYCLES`` are loaded when a job's status is posted. ``ITERATIONS`` is the number of rejection-loop iterations the job started: the index of the accepting iteration counted from one for ``OK``, ``LOOP_LIMIT`` for the ``LOOP_LIMIT`` outcome, zero for ``CONFIG_ERROR`` and ``SK_INVALID``, and the iterations started before the end for ``BUS_ERROR`` and ``ABORTED``. ``CYCLES`` counts the cycles from the one in which the ``START`` write is carried out to the one in which the status is posted, so it includes the final scrub.

No register ever reads back the secret key, rnd, rho'', y, the c-tilde of a rejected iteration or any scratchpad content.

Control
~~~~~~~

A ``CTRL`` write with ``START`` set and ``ABORT`` clear starts a job when ``BUSY`` is low and ``INIT_DONE`` is high. The engine takes the job registers as they are in that cycle. Otherwise the ``START`` is ignored and sets ``START_IGNORED``. A ``CTRL`` write with ``ABORT`` set while ``BUSY`` is high aborts the job. With ``BUSY`` low it has no effect. A write with both bits set acts as an ``ABORT`` alone, and its ``START`` is ignored and sets ``START_IGNORED``. Every ``CTRL`` write gets ``OKAY``.

Interrupt
~~~~~~~~~

``IRQ_STATUS.DONE`` is set in the cycle a job's status is posted, whatever the outcome. Writing a one clears it. A set and a clear in one cycle leave the bit set. ``irq`` is ``|(IRQ_STATUS & IRQ_ENABLE)``, a level.

Job
---

================ ======================================================================================================================
Field            Meaning
================ ======================================================================================================================
``PSET``         0 ML-DSA-44, 1 ML-DSA-65, 2 ML-DSA-87, 3 reserved
``MODE``         0 ``PURE``, 1 ``RAW``, 2 ``MU``, 3 reserved
``HEDGED``       1: rnd is 32 bytes from the DRBG port. 0: rnd is 32 zero bytes (the deterministic variant)
================ ======================================================================================================================

The message representative is formed as follows, with tr taken from the secret key:

- ``PURE``: mu = SHAKE256(tr || M', 64) with M' = 0x00 || ``CTX_LEN`` || ctx || M, where ctx is ``CTX_LEN`` bytes at ``CTX_ADDR`` (0 to 255 bytes) and M is ``MSG_LEN`` bytes at ``MSG_ADDR``. This is ML-DSA.Sign of FIPS 204, Algorithm 2.
- ``RAW``: mu = SHAKE256(tr || M', 64) with M' the ``MSG_LEN`` bytes at ``MSG_ADDR`` as given. Software formats M' itself, for example for HashML-DSA (FIPS 204, Algorithm 4). ``CTX_*`` are ignored.
- ``MU``: mu is the 64 bytes at ``MSG_ADDR``, which must be 16-byte aligned. ``MSG_LEN`` and ``CTX_*`` are ignored.

The engine then runs ML-DSA.Sign_internal (FIPS 204, Algorithm 7) from mu on: rho'' = SHAKE256(K || rnd || mu, 64), and the rejection loop with kappa starting at zero. In a hedged job, rnd is the first four words taken from the DRBG port, byte j of rnd being bits 8(j mod 8)+7 to 8(j mod 8) of word j/8 (rounded down). Every sigma the engine writes is the one FIPS 204 gives for the same sk, M' (or mu) and rnd, with one exception given under Timing.

Buffers
~~~~~~~

=========== ======================== ================================ =================================================================
Buffer      Address                  Size in bytes                    Content
=========== ======================== ================================ =================================================================
sk          ``SK_ADDR``, 16-aligned  2,560 / 4,032 / 4,896            skEncode (FIPS 204, Algorithm 24): rho, K, tr, s1, s2, t0
ctx         ``CTX_ADDR``, any        ``CTX_LEN`` (``PURE`` only)      context string
message     ``MSG_ADDR``, any        ``MSG_LEN`` (``PURE``, ``RAW``)  M or M'
mu          ``MSG_ADDR``, 16-aligned 64 (``MU`` only)                 message representative
sigma       ``SIG_ADDR``, 16-aligned 2,420 / 3,309 / 4,627            sigEncode (FIPS 204, Algorithm 26): c-tilde, z, hint
=========== ======================== ================================ =================================================================

Sizes are given for ML-DSA-44 / -65 / -87. The engine reads each input byte once per job and writes sigma once, and only after an iteration that passes every check. Nothing of a rejected iteration (y, w, z, the hint or its c-tilde) ever leaves the engine.

Outcomes
--------

===== =================== =========================================================================================================================
Code  Name                Meaning
===== =================== =========================================================================================================================
0     ``OK``              sigma has been written and every write response was ``OKAY``
1     ``CONFIG_ERROR``    the job registers break a rule below. Nothing is read or written
2     ``SK_INVALID``      an s1 or s2 coefficient of sk lies outside [-eta, eta]. Nothing is written
3     ``LOOP_LIMIT``      ``LOOP_LIMIT`` iterations were rejected. Nothing is written
4     ``BUS_ERROR``       a read or write response was ``SLVERR`` or ``DECERR``. After a read error nothing is written; after a write error sigma in memory is undefined
5     ``ABORTED``         ``CTRL.ABORT`` ended the job. Sigma in memory is undefined if the abort came after its write began
===== =================== =========================================================================================================================

``DETAIL`` for ``CONFIG_ERROR`` names the first rule that is broken, checked in this order:

======= =============== ====================================================================================================
Detail  Name            Rule
======= =============== ====================================================================================================
1       ``PSET``        ``PSET`` is 3
2       ``MODE``        ``MODE`` is 3
3       ``CTX_LEN``     ``MODE`` is ``PURE`` and ``CTX_LEN`` is above 255
4       ``SK_ALIGN``    ``SK_ADDR`` is not a multiple of 16
5       ``MU_ALIGN``    ``MODE`` is ``MU`` and ``MSG_ADDR`` is not a multiple of 16
6       ``SIG_ALIGN``   ``SIG_ADDR`` is not a multiple of 16
7       ``RANGE``       address + size of sk, sigma, the message or mu, or (``PURE``) ctx is above 2^40
======= =============== ====================================================================================================

A buffer that ends exactly at 2^40 (address + size = 2^40) is accepted. A buffer of size zero is never out of range. ``DETAIL`` for ``BUS_ERROR`` is 1 for a read ``SLVERR``, 2 for a read ``DECERR``, 3 for a write ``SLVERR`` and 4 for a write ``DECERR``, from the first error response of the job. ``DETAIL`` is zero for the other outcomes.

``SK_INVALID`` is decided after every coefficient of s1 and s2 has been checked, before the first iteration, and the time of the check does not depend on where an out-of-range coefficient is.

The order in which the engine reads sk, ctx and the message (or mu) is free, and so is the overlap of these reads with the setup's computation. Some outcomes therefore depend on timing, and each of the following is allowed:

- A job with an out-of-range s1 or s2 coefficient that also gets an error response on a read ends with ``SK_INVALID`` or ``BUS_ERROR``.
- A job that ends with ``SK_INVALID`` may or may not have read ctx and the message.
- A hedged job that ends before its first iteration (``SK_INVALID``, ``BUS_ERROR`` or ``ABORTED``) may have taken from zero to four DRBG words.
- With error responses on more than one read, ``DETAIL`` is that of the first error response the engine receives.

A job that gets a read error ends before its first iteration, because every input byte is needed before rho'' and the first iteration, so its ``ITERATIONS`` is zero.

AXI4 manager
------------

Every transfer carries ``AxUSER`` = ``STREAM_ID``, ``AxCACHE`` = 0b0010, ``AxPROT`` = 0b010, ``AxBURST`` = INCR and ``AxSIZE`` = the full bus width. ``ARID`` and ``AWID`` are zero, and responses are expected in order.

Reads start at the buffer's address rounded down to a multiple of W/8 bytes and end at the bus word that holds the buffer's last byte. Bytes outside the buffer are read and discarded. A burst is at most 128 bytes long (eight beats at 128 bits, sixteen at 64) and never crosses a 4 KB boundary. At most eight read bursts are outstanding. A buffer of size zero is not read.

Sigma is written in bursts of at most 128 bytes that never cross a 4 KB boundary, starting at ``SIG_ADDR``. ``WSTRB`` is set exactly for the bytes of sigma, so no byte outside it is written. The engine issues a write address only when it holds all the burst's data. ``WVALID`` of a burst rises in the cycle after its ``AWVALID`` first rises, or in the cycle after the previous burst's last beat if that is later, and stays high until the burst's last beat is taken. Sigma's last write response ends the job.

A ``SLVERR`` or ``DECERR`` on any read beat or write response ends the job with ``BUS_ERROR``. After the cycle in which that beat or response is taken, whichever channel it came on, no new read or write address is offered: ``ARVALID`` and ``AWVALID`` do not rise, and do not stay high past a handshake for another address. An address already presented stays until it is taken, as AXI4 requires. The engine still sends the write data of every write address already issued, and waits for every outstanding response (discarding read data) before its final scrub and the status.

DRBG port
---------

A hedged job takes exactly four words from the DRBG port during its setup, each in a cycle with ``drbg_valid`` and ``drbg_ready`` high. ``drbg_ready`` is low at all other times, in every deterministic job and in reset. A DRBG that holds ``drbg_valid`` low only delays the job.

Abort
-----

An ``ABORT`` that is carried out while ``BUSY`` is high ends the job with ``ABORTED``. No AXI4 read or write address is issued later than 8 cycles after the ``CTRL`` write is carried out, and ``drbg_ready`` is low from then on. Write data of the addresses already issued is still sent, every outstanding response is waited for, and the engine then clears its scratchpad and seed registers and posts the status within 1,000 cycles of the last response. An ``ABORT`` carried out in the cycle in which the job's status is posted, or later, has no effect.

Scrub
-----

Before every status, whatever the outcome, the engine writes zero over every slot of its coefficient scratchpad and over every seed register (rho, K, tr, mu, rnd, rho'' and c-tilde). The scrub takes about 800 cycles and is counted in ``CYCLES``. A new job therefore never finds data of an earlier one.

Timing
------

The engine's cycle count does not depend on secret data. Every iteration of a job takes the same number of cycles, whatever the secret parts of sk, the message, rnd and whichever check rejects it, and that number depends only on the parameter set and rho, because every check of an iteration runs to the end and the iteration is accepted or rejected once, at its end. Only the matrix expansion depends on data, and it depends on rho, which is public. A job that ends with ``OK`` therefore takes

   ``CYCLES`` = setup + ``ITERATIONS`` x iteration + sigma write + scrub,

where the cycles of one iteration depend only on the parameter set and rho, the setup only on the parameter set, the mode, the message and ctx lengths and addresses, the DRBG's timing and the memory's timing, and the sigma write and scrub only on the parameter set and the memory's timing.

SampleInBall (FIPS 204, Algorithm 29) consumes exactly two SHAKE256 blocks (272 bytes) in every iteration. In the rare case that the 264 position bytes of these blocks hold fewer than tau accepted positions, the iteration is rejected as if a check had failed and the loop goes on with the next kappa, where FIPS 204 would squeeze further. A signature that results is valid, but differs from the one FIPS 204 gives. The probability of this case is below 2^-250 per iteration at every parameter set.

Meetings of requests
--------------------

==================================================================== =====================================================================================
Requests                                                             Outcome
==================================================================== =====================================================================================
``START`` and ``ABORT`` in one ``CTRL`` write                        ``ABORT`` alone, and ``START_IGNORED`` is set
``START`` while ``BUSY`` or before ``INIT_DONE``                     ignored, ``START_IGNORED`` set, the running job goes on unchanged
``ABORT`` while idle                                                 no effect
``ABORT`` in the cycle the status is posted                          no effect, the status stands
``START`` in the cycle the status is posted                          ignored, because ``BUSY`` is still high, and ``START_IGNORED`` set
job register write while ``BUSY``                                    ``SLVERR``, no effect
read and write of one register completing in one cycle               the read returns the value from before the write
``IRQ_STATUS.DONE`` clear in the cycle a status sets it              the bit stays set
``START_IGNORED`` clear in the cycle an ignored ``START`` sets it     the bit stays set
access in the first cycle after reset                                carried out; a ``START`` is ignored because ``INIT_DONE`` is low
==================================================================== =====================================================================================
