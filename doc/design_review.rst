Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan, and reviewed again later with the same brief. Each row is a failing case that they showed, its severity, the fix that the design and the specification now carry, and the test or run that covers it. A row whose test does not exist yet says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Seed registers were outside the scoreboard, so a hash could start on a seed field that the DRBG or the Keccak unit had not finished writing, and a Decaps could write K before the ciphertext compare had set its flag.
     - high
     - The scoreboard has an entry per seed field and for the compare flag. A seed writer holds its entry until its last byte lands.
     - ``top.encaps_drbg_stall``, ``top.keygen_drbg_stall``, ``top.decaps`` and ``top.keygen_slot`` (flipped ciphertext bits return K-bar), ``unit.seq``
   * - 2
     - A round-robin pointer that moved every cycle let one queue start two jobs before a newly active queue.
     - high
     - The grant pointer moves only while a context is free, starts one job and moves past it.
     - ``unit.sched`` (start bound with equal weights), ``make formal`` (``sched_start``)
   * - 3
     - A slot rebound during a KeyGen to it received the old owner's seed, and a Decaps could read a slot rebound after its ownership check.
     - high
     - Bind generation per slot, one arbiter for binds, reads and commits, ownership checked in the cycle of the RAM access, and a commit whose owner or generation changed writes nothing and returns ``SLOT_DENIED``.
     - ``unit.keystore`` (rebind during a commit), ``top.slot_rebind``, ``make formal`` (``keystore_iso``)
   * - 4
     - Two KeyGen jobs to one slot could commit out of ring order, and a Decaps behind a KeyGen to its slot could read the old seed.
     - medium
     - A job naming a slot is not dispatched while an older in-flight job of its queue names the same slot.
     - ``unit.sched`` (same-slot hold), ``top.keygen_slot`` (KeyGen-1024 and KeyGen-512 to one slot, then Decaps-512 from it, in one ring)
   * - 5
     - A completion-write error halted a queue while its younger job waited forever to write its record.
     - high
     - A halt aborts the queue's jobs and drops its records, and a job that ends early parks its record and frees its context.
     - ``unit.cpl`` (halt and drop), ``unit.sched`` (completion halt), ``top.halt_record``
   * - 6
     - A queue that went idle and came back was given fresh credit each time and took far more than its share.
     - medium
     - Becoming backlogged never raises a deficit, and refills cap idle queues at zero. The first-job pass of row 15 later reopened the case for a queue that posts one job each time it is idle, because every such job is a first job. The start bound of the requirement takes precedence, and the paced queue's share is listed as a known issue.
     - ``unit.fairness`` (paced weight-1 queue: 15.4% of the cycles against 0.83%, a known issue)
   * - 7
     - A job waiting on a stalled DRBG could not be aborted.
     - medium
     - An abort cuts a DRBG wait at once and depends on nothing outside the engine except outstanding AXI responses.
     - ``top.disable`` (a job waiting on a DRBG that never answers is aborted and its record written), ``unit.seq``
   * - 8
     - The charge ran to context release, so no record carried it, and shares computed from records were off by up to 15%.
     - medium
     - One count, dispatch to job end, is charged and written in the record, taken from a constant table at dispatch and corrected at the end.
     - ``top.ring_order`` (Decaps-1024 followed by KeyGen-512 in one queue); the top-level scoreboard checks every record's count only against the fetch-to-record time, not exactly
   * - 9
     - Read buffers held less than one burst per context, so streams starved and the key-in-slot Decaps missed its latency target.
     - high
     - Read buffers in two register-file macros (56 beats per context, 16 for descriptors), and input reads start with the job.
     - ``unit.dma``, ``top.latency_encaps768``, ``top.latency_decaps768``, ``top.latency_decaps768_slot``
   * - 10
     - Uncharged jobs ahead of credit broke weighted fairness, and a weight-1 queue has only about 14 jobs in a window.
     - high
     - Charge at dispatch with correction at the end and an exact measurement in the specification. A weight that misses is listed as a known miss.
     - ``unit.fairness`` (weights 1 to 3 miss 5%, a known issue)
   * - 11
     - Budget and timing slips: five additions for Encaps, a one-stage Compress, a 13-bit Karatsuba product, a multiplier fed straight from RAM.
     - medium
     - Budgets corrected, Compress in two stages, middle-product sums reduced first, RAM outputs registered before the multiplier.
     - ``make synth`` (met by the synthesis estimate of the layout), ``make pnr`` (13 of 14 units routed clean, met at both corners and proved equal to their RTL; the scratchpad's layout has router violations, a known issue)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 12
     - When the only backlogged queues were held back (two jobs in flight, or a slot hold), every cycle counted as a refill, so a held queue built up a huge credit, overflowed its deficit, and then took a job on every pass.
     - high
     - A refill happens only while a context is free, no queue is eligible and some backlogged queue that is not held back is in debt, and no refill raises a deficit above weight times QUANTUM.
     - ``unit.sched`` with the deficit checker's assertion that no deficit exceeds weight times QUANTUM (``two_limit`` holds the only busy queue back for thousands of cycles)
   * - 13
     - Two records of one queue could be in flight at once. When the older write failed and the younger succeeded, a restart at the older index ran the younger descriptor twice, and a repeated KeyGen to a slot replaced a published key.
     - high
     - A queue's next record is issued only after the previous record's OKAY response, and the halt is reported only when the queue's jobs and record writes are gone.
     - ``unit.cpl`` and the top-level protocol checker (one record write in flight per queue), ``top.halt_record``, ``make formal`` (``cpl_order``)
   * - 14
     - Two jobs of one queue overlap, so an Encaps could read an ek before the KeyGen ahead of it had written it, with status OK.
     - medium
     - A descriptor ``FENCE`` bit holds a job until every older job of its queue has ended, and the specification states that buffer accesses of unfenced jobs are unordered.
     - ``unit.sched`` (fence), ``top.fence``
   * - 15
     - The start bound was promised only for a queue with no debt, while the requirement has no such condition: a queue that ended a long job in debt waited for several jobs of each other queue.
     - medium
     - A queue that becomes backlogged from idle gets a first-job pass that makes its head eligible once whatever its deficit, and the job is charged as usual.
     - ``unit.sched`` (start bound), ``top.start_bound`` and ``top.start_bound_debt`` (a newcomer in debt from a KeyGen-1024 and a Decaps-1024), ``make formal`` (``sched_start``)
   * - 16
     - Ring indices without a lap bit made a full ring look empty and left the phase of a restarted record ambiguous.
     - medium
     - Producer, head, completion and restart indices are n+1 bits, the phase is the inverse of bit n, and at most 2^n descriptors may be ahead of the completion index.
     - ``unit.cpl`` (phase across a wrap), ``unit.regs`` and ``top.reg_access`` (doorbell limits)
   * - 17
     - After a reset in mid-traffic, a response to a request from before the reset would be taken as the answer to a new request with the same ID.
     - medium
     - The specification requires ``rst_n`` to reset the attached AXI path and drop the engine's transactions in progress. The engine cannot tell stale responses apart, so no logic is added.
     - ``top.reset_mid_traffic`` (memory model reset with the engine, then a job that completes)
