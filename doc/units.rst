Unit boundaries
===============

This page fixes the module ports between the units of the engine and the rules each side keeps. Types, widths and encodings are in the package ``dpq_pkg``. Every unit has ``clk`` and a synchronous active-low ``rst_n`` first. No port between units completes a transfer while ``rst_n`` is low. Every command, request and record port (the DMA engines' command ports and ``rec``, the completion unit's ``cpl`` and the key store's ports among them) holds ``ready`` low in reset, and the sequencer holds the ``valid`` of its unit commands, streams and requests low. The command ``ready`` of the sampler and the codec and the scheduler's ``fetch_data.ready`` are registers, low from the first clock edge of the reset.

Common interfaces
-----------------

``dpq_cmd_if``
  The sequencer drives ``valid`` and ``cmd`` (a ``cmd_t``), and the unit takes the command in a cycle with ``valid`` and ``ready`` both high. The unit pulses ``done`` once for every command it took, in the order it took them, with ``done_ctx`` set to the command's context and ``done_flag`` carrying the unit's result bit (codec modulus check or compare difference, zero elsewhere). ``abort[c]`` is a level from the sequencer. While it is high, a running command of context ``c`` is cut off at its next block or beat boundary and still gets its ``done``. A unit never waits on another unit for longer than its own stream handshakes, and it asserts that every coefficient it writes is below 3329.

``dpq_stream_if``
  A byte stream of 64-bit beats. Bytes are packed from bit 0. Every beat carries eight bytes except the last beat of a message, which has ``last`` high and carries ``nbytes`` (1 to 8) bytes. Every buffer the engine moves is a multiple of 16 bytes, so only hash inputs built from seed registers end in a short beat. ``valid`` never falls without a handshake, and ``data``, ``nbytes`` and ``last`` hold while ``valid`` waits. The one exception is an abort: when a context's ``dma_abort`` rises, the read engine's stream of that context drops ``valid`` at once, and the sequencer does the same on its streams to the write engine. ``ctx_abort`` stays high until the engine reports the context idle, so no late read data reaches the next job.

``dpq_dmacmd_if``
  A request to move ``len`` bytes (a multiple of 16, at most 4,096 per request) at ``addr`` (16-byte aligned) on behalf of queue ``queue``. The engine splits it into AXI bursts. A context's command port is not ready while its ``ctx_abort`` is high, and the abort drops the commands it holds.

Scratchpad ports
----------------

The polynomial unit's ``dpq_bank_if`` names a bank and a row directly for each of the eight banks. Bank and row come from ``spad_bank`` and ``spad_row`` in the package. Read data is valid ``SPAD_RD_LATENCY`` (2) cycles after ``rd_en``. The polynomial unit is never stalled. ``lock[p]`` is high while an NTT, inverse NTT, add or subtract runs in partition ``p``, and stream units get no port of that partition then. During base-case multiplies the stream units take the ports the polynomial unit leaves free. A write and a read of one row in one cycle return the old value.

The sampler and the codec each have a ``dpq_spad_if``. A request carries a partition, a slot and up to four lanes, each with its own storage address, and the four lanes of one request always fall in distinct banks (the scratchpad asserts this). Storage addresses are the NTT-domain order ``ntt_addr`` for NTT-domain polynomials and the FIPS 203 order otherwise, and the client applies the permutation. Read responses come back in request order with no backpressure, and a client keeps at most eight read requests outstanding. Writes and reads of one port are performed in request order. A write taken by the scratchpad may wait in its bank queue, and ``stream_wr_idle`` (sampler bit 0, codec bit 1) is high while a port has no write waiting. The sampler and the codec take it as ``spad_wr_idle`` and give ``done`` only once every write of the command is in its bank, so the polynomial unit can read the slot as soon as ``done`` is seen. A request on the sampler's port takes an entry in all eight bank queues, and a bank that no lane names gets an empty entry. An empty entry waits for its bank port as a write would and then writes nothing, so the sampler's ``ready`` and ``stream_wr_idle`` follow the times of its requests and not the banks of its coefficients.

Units
-----

``dpq_keccak``
  Ports: ``cmd`` (``dpq_cmd_if.unit``), ``absorb`` (``dpq_stream_if.snk``), ``squeeze`` (``dpq_stream_if.src``), ``squeeze_stop`` (input). ``cmd.op`` is a ``kec_op_e``. The message arrives on ``absorb`` and ends with ``last``. ``cmd.len`` is the output length in bytes, and the last output beat carries ``last``. With ``len`` zero the unit squeezes until ``squeeze_stop`` is high, withdraws any beat it was offering and ends the command. ``done`` follows the last output beat or the stop. An empty message is one beat with ``last`` high and ``nbytes`` zero, the only beat that may carry no bytes. ``squeeze_stop`` counts only while an unbounded command squeezes: a beat offered in a cycle with the stop high is not transferred, and ``done`` follows one cycle later. The stop must be low again before the next unbounded command squeezes. ``abort`` is registered, so an absorb beat can still be taken in the cycle it rises. The unit takes one command at a time, and the next command's first absorb beat can be taken two cycles after the previous command's last output beat.

``dpq_sampler``
  Ports: ``cmd``, ``bytes`` (``dpq_stream_if.snk``, the XOF or PRF output), ``spad`` (``dpq_spad_if.client``, writes only), ``squeeze_stop`` (output), ``spad_wr_idle`` (input). ``SMP_NTT`` runs SampleNTT into ``cmd.slot_a`` of partition ``cmd.ctx`` in NTT-domain order. It makes one write request for every six bytes, with a lane for each accepted candidate up to the 256th and none after it, and it always consumes whole SHAKE128 blocks of 168 bytes (28 requests): it ends with the block in which it finds the 256th coefficient and drops any bytes it has taken of the next block. ``SMP_CBD`` runs SamplePolyCBD with ``cmd.eta`` on exactly ``64 * eta`` bytes and writes FIPS order in 64 requests of four lanes. ``done`` follows the last write. ``squeeze_stop`` rises the cycle after the last request of that block is formed, or after an abort cuts a SampleNTT off, and stays high, with the byte ``ready`` low, until the cycle after the sampler takes its next command.

``dpq_poly``
  Ports: ``cmd``, ``bank`` (``dpq_bank_if.poly``). ``POLY_NTT`` transforms ``slot_a`` (FIPS order) into ``slot_b`` (NTT-domain order) and leaves ``slot_a`` undefined. ``POLY_INTT`` takes ``slot_a`` (NTT-domain order) into ``slot_b`` (FIPS order), scale included, and leaves ``slot_a`` undefined. ``POLY_BASEMUL`` writes ``slot_a * slot_b`` into ``slot_c``, and ``POLY_BASEMUL_ACC`` adds it to ``slot_c``. The slots of a base-case multiply differ modulo 4 pairwise. ``POLY_ADD`` and ``POLY_SUB`` write ``slot_a + slot_b`` or ``slot_a - slot_b`` into ``slot_c``, and ``slot_a`` and ``slot_b`` differ in bit 2. ``slot_c`` may equal ``slot_a`` or ``slot_b`` for base-case multiply, add and subtract. ``done`` follows the last write.

``dpq_spad``
  Ports: ``poly`` (``dpq_bank_if.spad``), ``sampler`` and ``codec`` (``dpq_spad_if.spad``), ``scrub_req[1:0]`` (input pulse), ``scrub_busy[1:0]`` (output), ``stream_wr_idle[1:0]`` (output). A scrub zeroes a whole partition. After reset both partitions are scrubbed and ``scrub_busy`` is high until they are. Stream requests of a partition that are queued when its scrub starts are dropped wherever they wait in their bank queues: their writes are not performed and their reads return zero.

``dpq_codec``
  Ports: ``cmd``, ``in_bytes`` (``dpq_stream_if.snk``), ``out_bytes`` (``dpq_stream_if.src``), ``spad`` (``dpq_spad_if.client``), ``spad_wr_idle`` (input). ``COD_DECODE`` takes ``32 * d`` bytes, applies ByteDecode with ``d`` and, with ``compress`` set, Decompress, and writes ``slot_a``. With ``check`` set and ``d`` 12 it sets ``done_flag`` when any raw value is 3329 or more. ``COD_ENCODE`` reads ``slot_a``, applies Compress when ``compress`` is set and ByteEncode, and sends ``32 * d`` bytes. ``COD_COMPARE`` compresses ``slot_a`` with ``d`` and sets ``done_flag`` when any value differs from ``slot_b``, which holds compressed values. ``COD_DECOMPRESS`` writes ``Decompress(slot_a)`` into ``slot_b``. ``ntt`` selects NTT-domain order for ``slot_a`` in decode and encode. All of it is timed independently of the data. ``compress`` is ignored for d = 12, and ``ntt`` applies to ``slot_a`` in decode and encode only. Every input beat carries eight bytes and input ``last`` is ignored. Encode marks the final beat of each polynomial with ``last``, so a stream that continues after a polynomial (t-hat followed by rho) must not pass that ``last`` on. A command cut off by an abort reports ``done_flag`` high when it was a compare or a checked decode, so an aborted check never passes, and it drains its outstanding reads before ``done``.

``dpq_keystore``
  Ports: ``binding`` (``dpq_bind_if.store``), ``check`` and ``job`` (``dpq_key_if.store``). ``KEY_CHECK`` returns the slot's status for the requesting queue and its bind generation. ``KEY_READ`` returns the 512-bit ``d||z`` after the same check, made in the cycle the RAM is read. ``KEY_COMMIT`` writes ``req_data`` only when the slot's owner is still ``req_queue``, its generation is still ``req_gen`` and no bind or unbind has been carried out since the last ``KEY_CHECK`` of the slot by its owner, and returns ``KEY_DENIED`` otherwise. ``req_need_full`` adds the ``full`` check that gives ``KEY_EMPTY``. The store carries out one access a cycle, taken in rotation from binds, the scheduler's checks (``check``) and the sequencer's reads and commits (``job``). ``req_ready`` and ``binding.ready`` mark the cycle of the access, and the response follows in the next cycle. No access is carried out until the reset scrub of the seed RAM has finished (``binding.init_done``).

``dpq_regs``
  Ports: the flat AXI4-Lite subordinate ``s_axil_*``, ``qcfg`` (``dpq_qcfg_if.regs``), ``binding`` (``dpq_bind_if.regs``), ``irq``.

``dpq_sched``
  Ports: ``qcfg`` (``dpq_qcfg_if.sched``), ``fetch_cmd`` (``dpq_dmacmd_if.req``), ``fetch_data`` (``dpq_stream_if.snk``), ``fetch_err``, ``key`` (``dpq_key_if.client``), ``job`` (``dpq_job_if.sched``), ``cpl`` (``dpq_cpl_if.sched``). The scheduler holds the descriptor fetch and its checks (``dpq_sched_fetch``, up to four queues' fetches outstanding, one per queue), the grant order (``dpq_sched_order``, a registered tree of the keys and the rotation of the first-job passes), the balances (``dpq_sched_deficit``, a pipeline for charges, corrections and refills) and a RAM of the held head descriptors, one per queue. ``dpq_sched`` itself keeps the queue state, the dispatch sequence, the key check and the record sources. A decision waits for the key tree to settle only after the scheduler's own dispatch, refusal, refill or balance update, including the clamp after a lower ``P_QUANTUM``, and the tree, registered at every level, names the largest key over the queues of 1 + log2(``NUM_QUEUES``) cycles before. An enable, doorbell or head fetch never delays a decision, because the grant is made only when its queue is still eligible. A freshly fetched head enters the tree once its key holds the head's own estimate, which is the refusal charge of 1,024 cycles for a head found invalid at its fetch.

``dpq_dma_rd``
  Ports: ``fetch_cmd``, ``ctx0_cmd``, ``ctx1_cmd`` (``dpq_dmacmd_if.eng``), ``fetch_data``, ``ctx0_data``, ``ctx1_data`` (``dpq_stream_if.src``), ``fetch_err``, ``ctx_err[1:0]`` (high with a beat whose response was not OKAY), ``ctx_abort[1:0]`` (input), ``ctx_idle[1:0]`` (no request or response of the context left), and the AXI4 AR and R channels. Data of each requester comes out in request order.

``dpq_dma_wr``
  Ports: ``ctx0_cmd``, ``ctx1_cmd`` (``dpq_dmacmd_if.eng``), ``ctx0_data``, ``ctx1_data`` (``dpq_stream_if.snk``), ``ctx_abort[1:0]``, ``ctx_idle[1:0]`` (nothing of the context stored or waiting for B), ``ctx_err[1:0]`` (pulse on a B error of the context), ``rec`` (``dpq_rec_if.eng``), and the AXI4 AW, W and B channels. Each record taken on ``rec`` is written as one 16-byte burst with ID 3, and ``rec.rsp_valid`` pulses once for each record's write response, in the order the records were taken, with ``rsp_err`` high for a response other than OKAY.

``dpq_cpl``
  Ports: ``qcfg`` (``dpq_qcfg_if.cpl``), ``cpl`` (``dpq_cpl_if.cpl``), ``rec`` (``dpq_rec_if.cpl``). It returns each queue's completion index (``cpl_index``), a ``done_pulse`` for each OKAY, and ``pending[q]``, high while a record of queue q is held or written and not yet answered, and while a halt request for queue q is on ``halt_valid``, so that the queue stays busy until the scheduler has taken the halt.

``dpq_seq``
  Ports: ``job`` (``dpq_job_if.seq``), ``kec_cmd``, ``smp_cmd``, ``poly_cmd``, ``cod_cmd`` (``dpq_cmd_if.seq``), ``kec_absorb`` (src), ``kec_squeeze`` (snk), ``kec_stop`` (output), ``smp_bytes`` (src), ``smp_stop`` (input), ``cod_in`` (src), ``cod_out`` (snk), ``rd0_cmd``, ``rd1_cmd``, ``wr0_cmd``, ``wr1_cmd`` (``dpq_dmacmd_if.req``), ``rd0_data``, ``rd1_data`` (snk), ``rd_err[1:0]``, ``wr0_data``, ``wr1_data`` (src), ``dma_abort[1:0]``, ``rd_idle[1:0]``, ``wr_idle[1:0]``, ``wr_err[1:0]``, ``key`` (``dpq_key_if.client``), ``scrub_req[1:0]``, ``scrub_busy[1:0]``, and the DRBG sink ``drbg_valid``, ``drbg_data``, ``drbg_ready``. The sequencer holds a context (``dpq_seq_ctx``), seed registers (``dpq_seed``) and a stream router (``dpq_seq_route``) for each of the two job contexts, and the issue logic that they share (``dpq_seq_issue``): unit arbitration, the unit command ports, the key-store port, the end of job and the multiplexers of the shared streams. ``kec_stop`` follows ``smp_stop`` from the cycle the sampler takes a command until the keccak ends its command on the stop or the sampler gives ``done``, whichever comes first. A sampler can give ``done`` many cycles after its stop, once its last writes have left the bank queues, and by then the keccak may already squeeze the next matrix entry, which must not see that stop. The context decodes its current microcode instruction (from ``dpq_ucode_pkg``) with ``dpq_seq_decode``. ``dpq_seq`` itself holds only these instances and the wiring between them and its ports.

Submodules
----------

The units above are built from these modules, besides those of the scheduler and the sequencer named with them.

====================================== ======================================================= ==========================================================
Module                                 Used in                                                 Holds
====================================== ======================================================= ==========================================================
``dpq_keccak_round``                   ``dpq_keccak``                                          one round of Keccak-f[1600]
``dpq_butterfly``, ``dpq_modmul``      ``dpq_poly``                                            one butterfly and its multiplier modulo 3329
``dpq_codec_lane``                     ``dpq_codec``                                           Compress, Decompress and the modulus check of one lane
``dpq_codec_rspq``                     ``dpq_codec``                                           the queue of scratchpad read responses
``dpq_spad_client``, ``dpq_spad_fifo`` ``dpq_spad``                                            a stream port and its bank queues
``dpq_spad_bank``                      ``dpq_spad``                                            one bank of one partition, with its scrub
``dpq_dma_rd_fifo``                    DMA engines, ``dpq_cpl``                                a small FIFO with flush
``dpq_ram_1r1w``, ``dpq_ram_1rw``      DMA read engine, key store, scheduler, scratchpad banks the RAM wrappers, a macro above 4,096 bits and flops below
====================================== ======================================================= ==========================================================

Job hand-off
------------

The scheduler offers a job to a context whose ``ctx_free`` bit is high by a one-cycle ``valid`` with ``ctx`` and ``job``, and it takes context 0 when both are free. The context's ``ctx_free`` falls in the next cycle. When every data write of the job has its B response, the sequencer pulses ``end_valid`` with the context and the status. Ends are reported one a cycle, and two contexts that end together take turns. The context then scrubs its partition and seed registers and raises ``ctx_free`` again. ``abort[c]`` (a pulse) makes context ``c`` abort its job, which still ends with ``end_valid`` and ``ST_ABORTED``. A job that an error (a bus error, a failed check or a failed key read) aborted in an earlier cycle keeps that error's status, and the scheduler sends no abort in the cycle of a job's end. ``init_done`` rises once the reset scrub of both partitions has finished.

The completion unit takes records from the scheduler in any order and writes each queue's records in ring order. It writes a queue's next record only after the previous one's OKAY response. ``drop[q]`` discards the queue's records that the unit has not yet selected for writing, and a record that it has selected is still written. ``halt_valid`` reports a completion write that failed, with the index of the record that has none.

Every index on ``qcfg`` and in the scheduler and completion unit is kept modulo 2^(n+1), where n is the queue's ``ring_log2``. The register file changes ``ring_log2`` only for a queue that is disabled, not busy and has an empty ring, and it wraps the queue's ``doorbell`` to the new size in the same cycle. The scheduler's head and the completion unit's ``cpl_index`` wrap in the cycle after, while the queue is still disabled and before any register read that is ordered after the write.

ML-DSA signing engine
---------------------

The ML-DSA signing engine (``dpq_dsa_top``) is built from its own units, named ``dpq_dsa_*``, and from the Keccak unit and RAM wrappers of the ML-KEM engine. Types, widths and encodings are in the package ``dpq_dsa_pkg``. Every unit has ``clk`` and a synchronous active-low ``rst_n`` first, holds its command ``ready`` low in reset, and completes no transfer while ``rst_n`` is low.

Storage
~~~~~~~

Coefficients are 23 bits wide and always fully reduced to [0, q) with q = 8380417, so a negative value v is held as v + q. Every unit asserts that every coefficient it writes is below q. A polynomial fills one of 48 slots and is accessed in quads. Quad i holds coefficients 4i to 4i+3, coefficient 4i+k in bits 23k+22 to 23k of a ``dsa_quad_t``, and is two bank words of two coefficients each. Normal-domain polynomials are held in natural order. NTT-domain polynomials are held in the order in which FIPS 204, Algorithm 41, outputs them, which is also the order in which RejNTTPoly produces a matrix entry.

Quad i of slot s lies in bank pair p = ``dsa_pair(s, i)`` = {i[1] ^ s[1], i[0] ^ i[5] ^ s[0]}, in banks 2p and 2p+1, at row ``dsa_row(s, i)`` = {s, i[5:2]}. For a fixed slot the map from quad to pair and row is one to one, because the row gives i[5:2] and the pair then gives i[1] and i[0]. Each bank pair has one read and one write port a cycle. The polynomial unit's access groups fall in distinct pairs:

================================= ============================================ ===========================================================
Access group                      Quads in one cycle                           Why the pairs differ
================================= ============================================ ===========================================================
NTT layer, reads                  c and c+32 of one slot                       i[5] differs, so bit 0 of the pair differs
NTT layer, writes                 2c and 2c+1 of one slot                      i[0] differs, so bit 0 of the pair differs
inverse NTT layer, reads          2c and 2c+1 of one slot                      as NTT writes
inverse NTT layer, writes         c and c+32 of one slot                       as NTT reads
MUL, ADD, SUB reads               quad i of slots a and b                      a and b differ in bits 1:0, so the pairs differ
MAC reads                         quad i of slots a, b and c                   a, b and c differ pairwise in bits 1:0
pointwise writes                  one quad                                     a single write
================================= ============================================ ===========================================================

The slot rules of the last three rows are kept by the sequencer's slot allocation and asserted by the scratchpad's checker for the polynomial unit. The polynomial unit thus uses at most two or three read ports and two write ports a cycle, and the sampler and codec take the rest.

Common interfaces
~~~~~~~~~~~~~~~~~

``dpq_dsa_cmd_if``
  The sequencer drives ``valid`` and ``cmd`` (a ``dsa_cmd_t``), and the unit takes the command in a cycle with ``valid`` and ``ready`` high. The unit pulses ``done`` once for every command, in order, with ``flag`` carrying its result bit (a failed check or an out-of-range coefficient in the codec, a SampleInBall shortfall in the sampler, zero elsewhere). ``done`` comes once every scratchpad write of the command has been taken and every output beat has been taken. ``abort`` is a level from the sequencer. While it is high a unit stops its command within a few cycles, writes nothing more, gives ``done`` for the command and holds ``ready`` low.

``dpq_dsa_rd_if``
  One read lane of the scratchpad. A request (``req_slot``, ``req_quad``) is taken in a cycle with ``req_valid`` and ``req_ready`` high, and ``rsp_valid`` with ``rsp_data`` follows exactly ``DSA_SPAD_RD_LATENCY`` (2) cycles later, with no backpressure.

``dpq_dsa_wr_if``
  One write lane of the scratchpad. A write (``slot``, ``quad``, ``data``) is taken in a cycle with ``valid`` and ``ready`` high and is performed in that cycle, so a read taken in any later cycle sees it. A read and a write of one quad taken in the same cycle return the old value.

``dpq_dsa_dma_if``
  The sequencer's requests to the DMA. A read segment (``rd_addr``, ``rd_len``, ``rd_prefix`` with ``rd_prefix_data``, ``rd_last``) is taken with ``rd_valid`` and ``rd_ready`` high. Its bytes follow on the DMA's read stream, after the two prefix bytes (``rd_prefix_data[7:0]`` first) when ``rd_prefix`` is set. Consecutive segments are packed into one stream up to a segment with ``rd_last``. Every beat of the stream carries eight bytes except its last one, which carries 1 to 8, or none when the whole stream is empty. The sigma write (``wr_addr``, ``wr_len``) takes its bytes from the sequencer's stream and pulses ``wr_done`` after its last OKAY response. ``err`` pulses once on the first error response, with ``err_code``. ``abort`` is a level that stops new AXI requests and drops read data. ``idle`` is high when no AXI transaction is outstanding and nothing is queued. ``stream_id`` is the job's ``AxUSER``.

``dpq_dsa_job_if``
  The register file pulses ``start`` with the job registers and the result of the configuration check in ``job`` (a ``dsa_job_t``), and pulses ``abort``. The sequencer answers with ``init_done``, ``busy``, and a one-cycle ``done`` with ``status``, ``detail`` and ``iterations``.

The Keccak unit keeps the ML-KEM engine's ``dpq_cmd_if`` and ``dpq_stream_if``, with context 0 and ``abort[0]``.

Units
~~~~~

``dpq_dsa_regs``
  Ports: the flat AXI4-Lite subordinate ``s_axil_*``, ``job`` (``dpq_dsa_job_if.regs``), ``irq``. Parameters ``MIN_LOOP_LIMIT`` and ``AXI_DATA_WIDTH``. It holds every register of the specification, runs the configuration check when it takes ``START``, and counts ``CYCLES``.

``dpq_dsa_dma``
  Ports: ``dma`` (``dpq_dsa_dma_if.dma``), ``rd`` (``dpq_stream_if.src``), ``wr`` (``dpq_stream_if.snk``) and the flat AXI4 manager ``m_axi_*``. Parameter ``AXI_DATA_WIDTH``. The read engine packs bytes from any address and length into stream beats and keeps up to eight bursts outstanding. The write engine issues a write address only when it holds the burst's data.

``dpq_dsa_seq``
  Ports: ``job`` (``dpq_dsa_job_if.seq``), ``dma`` (``dpq_dsa_dma_if.seq``), ``dma_rd`` (snk), ``dma_wr`` (src), ``kec_cmd`` (``dpq_cmd_if.seq``), ``kec_absorb`` (src), ``kec_squeeze`` (snk), ``kec_stop`` (output), ``poly_cmd``, ``smp_cmd``, ``cod_cmd`` (``dpq_dsa_cmd_if.seq``), ``smp_bytes`` (src), ``smp_stop`` (input), ``cod_in`` (src), ``cod_out`` (snk), ``scrub_req`` (output), ``scrub_busy`` (input), and the DRBG port. The sequencer issues one microcoded program (``dpq_dsa_ucode_pkg``) in order for every parameter set and mode. A scoreboard with an entry per slot and per seed field holds a command back while a running command of another unit uses one of its slots or seed fields. It holds the seed registers and routes the byte streams between the DMA, the seed registers, the Keccak unit, the sampler and the codec. It counts kappa and the iterations, makes the one accept-or-reject decision at the end of each iteration, and scrubs before every status.

  The program has 58 instructions, issued in order at most one every two cycles. Each unit has its own command queue, and so do the DMA read routing and the DRBG words. A command that conflicts with a command queued or running in another unit waits at issue, and one that conflicts only with a command of its own unit enters that unit's queue and is sent once the earlier command has ended. The matrix sampling runs two entries ahead of the multiply-adds in four matrix buffers, and cs2 and ct0 are double-buffered, so ML-DSA-87 uses 45 of the 48 slots. The setup ends with every unit idle and the sk check decided before the first iteration starts, so the setup's length does not depend on rho. DMA read beats pass through a register in the sequencer, so a beat that the DMA withdraws at a read error never reaches the Keccak unit or the codec ahead of their abort.

``dpq_keccak``
  The ML-KEM engine's Keccak unit, used unchanged. SHAKE128 squeezes one block of 168 bytes about every 25 cycles, because the next permutation runs while a block drains.

``dpq_dsa_sampler``
  Ports: ``cmd`` (``dpq_dsa_cmd_if.unit``), ``bytes`` (``dpq_stream_if.snk``), ``squeeze_stop`` (output), ``wr`` (``dpq_dsa_wr_if.client``). ``DSA_SMP_REJ_NTT`` runs RejNTTPoly on an unbounded SHAKE128 squeeze at a full beat a cycle. It raises ``squeeze_stop`` for exactly one cycle, the one after it forms its 64th quad (or after an abort), and holds ``bytes.ready`` low from then until it takes its next command. A stop held as a level would end the next matrix entry's squeeze early, so the pulse is asserted in the sampler's checker. ``DSA_SMP_MASK`` unpacks 576 or 640 bytes for ExpandMask. ``DSA_SMP_BALL`` runs SampleInBall on exactly 272 bytes and sets ``flag`` when they hold fewer than tau positions. Each writes ``slot_c``.

``dpq_dsa_poly``
  Ports: ``cmd`` (``dpq_dsa_cmd_if.unit``), ``rd_a``, ``rd_b``, ``rd_c`` (``dpq_dsa_rd_if.client``), ``wr_a``, ``wr_b`` (``dpq_dsa_wr_if.client``). Four butterflies modulo q.

  ==================== ================================================================== ==============================================
  Operation            Effect                                                             Slot rule
  ==================== ================================================================== ==============================================
  ``DSA_POLY_NTT``     ``slot_a`` = NTT(``slot_a``), ``slot_b`` is scratch                ``slot_a`` and ``slot_b`` differ
  ``DSA_POLY_INTT``    ``slot_a`` = NTT^-1(``slot_a``) with the scale 256^-1              ``slot_a`` and ``slot_b`` differ
  ``DSA_POLY_MUL``     ``slot_c`` = ``slot_a`` o ``slot_b``                               ``slot_a``, ``slot_b`` differ in bits 1:0
  ``DSA_POLY_MAC``     ``slot_c`` = ``slot_a`` o ``slot_b`` + ``slot_c``                  all three differ pairwise in bits 1:0
  ``DSA_POLY_ADD``     ``slot_c`` = ``slot_a`` + ``slot_b``                               as ``DSA_POLY_MUL``
  ``DSA_POLY_SUB``     ``slot_c`` = ``slot_a`` - ``slot_b``                               as ``DSA_POLY_MUL``
  ==================== ================================================================== ==============================================

``dpq_dsa_codec``
  Ports: ``cmd`` (``dpq_dsa_cmd_if.unit``), ``in`` (``dpq_stream_if.snk``), ``out`` (``dpq_stream_if.src``), ``rd_a``, ``rd_b``, ``rd_c`` (``dpq_dsa_rd_if.client``), ``wr`` (``dpq_dsa_wr_if.client``). Every operation handles every coefficient whatever the data.

  ======================== ================================================================================= ==============================================================
  Operation                Effect                                                                            ``flag``
  ======================== ================================================================================= ==============================================================
  ``DSA_COD_UNPACK_ETA``   96 or 128 bytes from ``in`` to ``slot_c``, coefficient eta - value                a value above 2 eta
  ``DSA_COD_UNPACK_T0``    416 bytes from ``in`` to ``slot_c``, coefficient 2^12 - value                     zero
  ``DSA_COD_W1_ENCODE``    w1Encode(HighBits(``slot_a``)) on ``out``, ``last`` only with ``cmd.last``        zero
  ``DSA_COD_CHECK_Z``      reads ``slot_a``                                                                  norm of z at or above gamma1 - beta
  ``DSA_COD_HINT``         reads w (``slot_a``), cs2 (``slot_b``), ct0 (``slot_c``) of row ``cmd.row``,      norm of LowBits(w - cs2) at or above gamma2 - beta, norm of ct0
                           keeps MakeHint(-ct0, w - cs2 + ct0), ``first`` clears the hint state              at or above gamma2, or with ``last`` a hint count above omega
  ``DSA_COD_PACK_Z``       BitPack(z, gamma1 - 1, gamma1) of ``slot_a`` on ``out``                           zero
  ``DSA_COD_PACK_HINT``    HintBitPack on ``out``, the last beat with ``last``                               zero
  ======================== ================================================================================= ==============================================================

``dpq_dsa_spad``
  Ports: ``poly_rd_a``, ``poly_rd_b``, ``poly_rd_c``, ``cod_rd_a``, ``cod_rd_b``, ``cod_rd_c`` (``dpq_dsa_rd_if.spad``), ``poly_wr_a``, ``poly_wr_b``, ``cod_wr``, ``smp_wr`` (``dpq_dsa_wr_if.spad``), ``scrub_req`` (input pulse), ``scrub_busy`` (output). The polynomial unit's lanes always win and are never refused outside a scrub. The codec's and sampler's lanes take the ports left free, each on its own handshake, the codec's read lanes in the order a, b, c and the codec's write ahead of the sampler's. A scrub, after reset or on ``scrub_req``, writes zero to every row while ``scrub_busy`` is high, and every lane is refused meanwhile.
