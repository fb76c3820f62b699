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
     - ``unit.sched`` (``start_bound``, equal weights), ``make formal`` (``sched_start``)
   * - 3
     - A slot rebound during a KeyGen to it received the old owner's seed, and a Decaps could read a slot rebound after its ownership check.
     - high
     - Bind generation per slot, one arbiter for binds, reads and commits, ownership checked in the cycle of the RAM access, and a commit whose owner or generation changed writes nothing and returns ``SLOT_DENIED``. Because the generation wraps, a commit also needs a check of the slot by its owner since its last bind or unbind.
     - ``unit.keystore`` (rebind during a commit, a commit after 65,536 rebinds), ``top.slot_rebind``, ``top.slot_generation_wrap`` (65,536 binds while a KeyGen to the slot waits), ``make formal`` (``keystore_iso``)
   * - 4
     - Two KeyGen jobs to one slot could commit out of ring order, and a Decaps behind a KeyGen to its slot could read the old seed.
     - medium
     - A job naming a slot is not dispatched while an older in-flight job of its queue names the same slot.
     - ``unit.sched`` (``slot_hold``), ``top.keygen_slot`` (KeyGen-1024 and KeyGen-512 to one slot, then Decaps-512 from it, in one ring)
   * - 5
     - A completion-write error halted a queue while its younger job waited forever to write its record.
     - high
     - A halt aborts the queue's jobs and drops its records, and a job that ends early parks its record and frees its context.
     - ``unit.cpl`` (halt and drop), ``unit.sched`` (``cpl_halt``), ``top.halt_record``, ``top.halt_slot_jobs`` (halts with jobs of key slots in flight), ``top.disable_halt`` (a disable while the failing record write waits)
   * - 6
     - A queue that went idle and came back was given fresh credit each time and took far more than its share.
     - medium
     - Becoming backlogged never raises a deficit, and refills cap idle queues at zero. The first-job pass of row 15 later reopened the case for a queue that posts one job each time it is idle, because every such job is a first job. The start bound of the requirement takes precedence, and the paced queue's share is listed as a known issue.
     - ``unit.fairness`` (paced weight-1 queue: 17.3% of the cycles against 0.83%, a known issue)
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
     - ``unit.fairness`` (weights 1 and 2 miss 5%, a known issue)
   * - 11
     - Budget and timing slips: five additions for Encaps, a one-stage Compress, a 13-bit Karatsuba product, a multiplier fed straight from RAM.
     - medium
     - Budgets corrected, Compress in two stages, middle-product sums reduced first, RAM outputs registered before the multiplier.
     - ``make synth`` (met by the synthesis estimate of the layout), ``make pnr`` (every unit routed with no router violation, met at both corners and proved equal to its RTL, as listed in Implementation, section "Results")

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
     - ``unit.sched`` with the deficit checker's ``a_below_cap``, which bounds every balance by weight times QUANTUM (``two_limit`` holds the only busy queue back for thousands of cycles)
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
     - ``top.reset_mid_traffic`` (memory model reset with the engine, then a job that completes), ``top.reset_slots`` (a reset while a Decaps from a slot waits for a read)

Review of the grant order
-------------------------

The scheduling rules were reviewed again when the grant order by balance per unit weight replaced the round robin over queues with credit. The reviewer had the requirements and the changed section of the specification, in which pass holders then came before every other queue.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 18
     - Pass holders came before all other queues, so three weight-1 tenants that each post one job after every record took every free context and a backlogged weight-8 queue was never granted. One such tenant among 15 backlogged queues held a context about 70% of the time.
     - high
     - While a pass holder waits, grants go in rotation over the waiting pass holders and the eligible queues out of debt, so each other queue gets at most one turn before it, and refills go on, so a backlogged queue in debt regains its turn. A pass only for queues without debt, as proposed, was not taken, because the start bound holds whatever the queue's debt. A tenant that posts one job each time it is idle still gets far more than its share (a known issue).
     - ``unit.fairness`` (paced weight-1 queue: 17.3% of the cycles against 0.83%, a known issue), ``unit.sched`` (start bound, ``cancel_pass``), ``make formal`` (``sched_start``)
   * - 19
     - Refused descriptors seemed not to count toward the hold of two descriptors in flight, so records could pile up behind one long job beyond the two entries of the completion unit.
     - high
     - The design already held the head while ``Q_HEAD`` was two or more ahead of ``Q_CPL_INDEX``, which counts refused descriptors. The specification now states the hold that way, and a descriptor that will be refused has an estimate of zero in its key.
     - ``unit.sched`` (``two_limit`` with refused descriptors among slow record writes, and the checker's ``a_two_in_flight``)
   * - 20
     - A pass that was never used, because its queue halted or was disabled with the head unfetched, stopped every refill, so balances fell until they saturated and the weights stopped acting.
     - medium
     - Pass holders no longer stop refills. A pass holder counts as waiting only while it is backlogged and its head is not held back, and a halt clears the pass.
     - ``unit.sched`` (``fetch_halt``, ``disable``, with the checker's ``a_refill_in_debt``)
   * - 21
     - A pass holder whose head fetch is slow froze every grant for the whole fetch.
     - medium
     - Rotation waits only when its next pick is a pass holder still being fetched, and a queue without a pass whose head is being fetched is skipped. Waiting for the pass holder in turn is what the start bound asks for, so a context can still idle for the rest of its fetch.
     - ``unit.sched`` (``cancel_pass``, second round, with fetches of 1,500 to 2,500 cycles)
   * - 22
     - A key of 32 bits wraps at the lowest balance and then wins every grant.
     - medium
     - Keys are 33 bits and compared exactly.
     - No test reaches the lowest balance. Lint of 4 and 32 queues (``make lint``) checks the widths.
   * - 23
     - A ``P_QUANTUM`` of zero makes every refill add nothing, so the scheduler refills forever.
     - medium
     - None needed: the register map already limits ``P_QUANTUM`` to 1 to 65,535 and the register file refuses zero.
     - ``unit.regs`` (``quantum zero``)
   * - 24
     - Head descriptors of every queue must be on chip for the key order, and a shared head buffer would deadlock with a pass holder waiting for space.
     - medium
     - Each queue's head is kept from its fetch to its dispatch, its key fields in flops and the rest in a RAM of one entry per queue, and the fetch never waits for a grant. The specification now says so.
     - ``unit.sched`` (``random_mix`` and ``start_bound`` with every queue backlogged)
   * - 25
     - "Every eligible queue is in debt" held for no eligible queue at all, so refills ran while nothing could be granted and wiped out the debt of an overrun.
     - low
     - A refill needs at least one eligible queue.
     - ``unit.sched`` (checker assertion ``a_refill_in_debt``)
   * - 26
     - A correction was scaled by the weight at the job's end, so a weight change while the job ran charged the wrong amount, and a restart before an aborted job's end would have refunded it into the zeroed balance.
     - low
     - The scheduler keeps the scale of each job's charge and corrects with it. A restart zeroes the balance and drops the queue's corrections still waiting. The register file accepts a restart only when the queue is halted and not busy, so a job of the queue cannot still be running.
     - ``unit.sched`` (``fetch_halt`` and ``cpl_halt`` restarts, with the deficit checker's ``a_restart_zeroes``), ``top.weight_running`` (weight 8 to 1 while a long job runs)

Release review
--------------

Before the release the most recently changed control logic (the scheduler, the scratchpad's bank queues and scrub, the sequencer's issue logic and the key store) was reviewed again for hangs and data corruption, case by case, and a hang seen only with a change to the sampler was traced to its cause. The widened random test and a review of the specification against the RTL found the rest.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 27
     - A queue whose own ``Q_CTRL.ENABLE`` was flipped every 5 cycles or faster kept restarting the settle count of the key tree, so no grant or refill was made for any queue while it went on. Any tenant could stop the engine from its own page.
     - high
     - The settle count restarts only after the scheduler's own dispatch, refusal, refill or balance update. Enable, doorbell and head changes never delay a decision, and the grant is made only when its queue is still eligible.
     - ``unit.sched_spec`` (``enable_toggle``, periods of 1 to 5 cycles), ``make formal`` (``sched_start``)
   * - 28
     - The Keccak unit's stop stayed armed until the sampler's ``done``, which comes after the sampler's last writes leave the bank queues. When that took longer than the Keccak unit needed to reach the next matrix entry's squeeze, the old stop ended that squeeze with no output. Every later SampleNTT then read the next entry's stream, building the matrix from the wrong seeds, and the last one waited forever. The sampler's writes of the time rarely drained that slowly, and a sampler change that made them slower hung the whole-engine fairness run.
     - high
     - The stop is taken back as soon as the Keccak unit ends its command on it. The Keccak checker asserts that an unbounded squeeze starts with the stop low.
     - ``unit.seq`` (slow-drain cases), ``perf.fairness`` (3,200 records with the sampler change in place)
   * - 29
     - A ``Q_RING_LOG2`` write left the stored producer, head and completion indices at their old width, so after a shrink the registers and the records carried indices above bit n.
     - medium
     - A size change wraps the stored indices to the new 2^(n+1) in the register file, the scheduler and the completion unit, and the checkers assert that no stored index keeps higher bits.
     - ``top.ring_resize``
   * - 30
     - A head that the fetch found invalid entered the key tree with the estimate of its opcode, so it could be ordered behind a queue with a smaller key.
     - low
     - Such a head is keyed with an estimate of zero, and the scheduler checker computes each key from the specification's formula.
     - ``unit.sched_spec`` (``refused_key``)
   * - 31
     - After a lower ``P_QUANTUM`` the balances were marked as updated a cycle before the clamp to the new cap, so a grant could follow keys from before the clamp, and the checker allowed one cycle too few for the clamp.
     - low
     - The clamp cycle is marked from a register of its own, and the checker allows the clamp's real three cycles.
     - ``unit.deficit``
   * - 32
     - The bound checkers judged a reset edge by ``rst_n`` after the edge, so a reset of one clock edge in mid-traffic was taken for traffic and several assertions fired, while the design behaved as specified.
     - low
     - Every checker disables on the sampled reset and every check of a change from the previous edge also needs the reset high at that edge.
     - ``top.random_wide_1`` and the other wide seeds with a one-edge reset, ``unit.keccak`` (one-edge reset while an output beat waits)

Review of the charge for grants that start no job
-------------------------------------------------

A refused descriptor was charged nothing and a grant cancelled by a disable cost its queue nothing, so queues that posted only refused descriptors, or disabled themselves at their grants, could hold back a backlogged queue. A paced weight-1 queue among weight-8 queues also took about 21 times its weighted share through its first-job pass. The proposed rule charged such grants 1,024 cycles, keyed a head found invalid with that charge, let a pass count as waiting only while no heavier queue contended, and stated a bound on the grants of other queues. One reviewer, who had only the requirements, the Scheduling section and the proposed rule, worked cases through it by hand. The rows are the reviewer's findings with the fixes that the design and the specification now carry.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 33
     - Four queues of weight 1 each post one Encaps-768 whenever they are idle, beside one backlogged queue in debt, with two contexts. At every job end a paced queue is a waiting pass holder, so no refill was made, and the rotation skipped the backlogged queue because it was in debt. It was never granted while the paced tenants kept posting. The fault predates the proposal.
     - high
     - The refill no longer waits for pass holders. When every eligible queue other than a waiting pass holder is in debt, every balance gains one quantum, together with the rotation grant while a pass holder waits, so the backlogged queue leaves its debt and takes its turn.
     - ``unit.sched_spec`` (``paced_refill``: four paced queues beside a backlogged one, at most ceil(E / ``P_QUANTUM``) + 2 jobs of one paced queue between two of its dispatches), ``unit.sched`` (start bound), ``top.start_bound``, ``top.start_bound_debt``, ``make formal`` (``sched_start``)
   * - 34
     - A paced weight-1 queue whose pass does not wait, because weight-8 queues contend, still stopped every refill while it was eligible. A weight-8 queue that went idle over that time was not capped by refills and came back several jobs ahead of the others, so idle time was paid for, and one long correction could take the other balances toward their lowest value.
     - medium
     - Covered by the fix of row 33. A holder that does not wait is treated like any queue for refills.
     - ``unit.fairness`` (paced weight-1 queue among 15 backlogged weight-8 queues: 0.78% of the cycles against a weighted share of 0.83%, checked against the weighted share plus one job), ``unit.sched_spec`` (``pass_weights``), the scheduler checker's ``a_refill_in_debt``
   * - 35
     - The proposed bound, ceil(E_q / R) + 2 grants of another queue between two dispatches of q, does not hold. Heads refused by the slot check keep their operation's estimate in the key and gave 21 grants (22 with the pass-over) against 16 for E_q = 14,000. A correction of q's job between the dispatches widened the gap. A q held back by ``FENCE`` or a slot hold let a refusing queue take about 123 grants, and a queue not considered at q's grant keeps its key's lead.
     - medium
     - The specification states the corrected bound, floor(((E_q + D_q) * w_j / w_q + (X_j - R) / 2) / R) + 2, for grants made while q is eligible and considered, to a queue considered at q's grant, and says that a queue whose heads are held back is not protected by it.
     - ``unit.sched_spec`` (``refused_flood``: twelve refusing queues with all three key estimates, equal and unequal weights, every window between two dispatches of q against the bound; ``disable_at_grant``), ``top.refused_flood``
   * - 36
     - Three readings were open. The waiting rule did not say which weight it compares, so a weight change while a contender's head is on chip could switch a holder between rotation and key order. "Whose head is being fetched" was not defined and could differ between model and design in the cycles before a read is issued. The cancel charge named no weight, and a disable in the cycle of the hand-off had no stated outcome.
     - low
     - The waiting rule compares key weights, the weight taken at each head's fetch or ``P_WEIGHT`` for a queue with no head on chip, and its contenders are the queues that are eligible or backlogged with no head on chip, on the rotation's view of two cycles before. Refusal and cancel charges use the weight of the head's key. A disable that reaches the scheduler in the hand-off cycle cancels the grant, which is charged R.
     - The scheduler checker's ``a_rotation_mode`` and ``a_refuse_charge``, which compute the key weights from the fetches, ``unit.sched_spec`` (``disable_at_handoff``: a weight change after the fetch, then a disable in the hand-off cycle). No test changes a weight while a pass holder waits.

Two further cases were found by the unit tests of this change, not by the review. A pass holder that disabled itself at each of its grants was picked again at once, because a cancelled grant leaves the pointer in place and kept the pass, so the rotation served nobody else (``unit.sched_spec``, ``disable_at_grant``). A pass now outlives one cancelled grant and is used by a second. The bound of row 35 does not cover grants made in rotation, which ignore the keys. Queues whose rings ran dry and were refilled received passes, and in an early version of ``top.refused_flood`` one took 32 grants between two dispatches of q against a bound of 26. The specification now limits the bound to a window opened by a grant of q by key and to grants made while no pass holder waits, and the test keeps its rings from running dry. Neither change was reviewed.

The two rules of that paragraph, the pass that outlives one cancelled grant and the grant bound limited to windows opened by a grant by key, were then reviewed by a second reviewer, who had only the requirements and the Scheduling section and worked cases through them by hand. The rows are the findings with what the design and the specification now do.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 37
     - Equal weights, queues 1 to 3 backlogged and in debt, queues 6 to 15 backlogged, the pointer before queue 4. Queues 4 and 5 hold passes and disable themselves at each grant, and after each cancel empty their ring and post the same head again. The re-post gave a new pass with both lives, and while one of the two re-armed the other waited, so the rotation granted them in turn with the pointer in place. No job started and no stated bound was broken, because the start bound counts jobs and the grant bound leaves out rotation grants.
     - high
     - Fixed. The scheduler counts cancelled grants per queue, with or without a pass, clears the count only when the head is dispatched or refused or the queue halts, and gives no pass from a re-post once the count has reached two. Advancing the pointer past a queue at its second cancel was not taken, because a count kept per pass never reaches two when the queue re-posts after every cancel. The start-bound proof needed one more invariant in its harness, proved with the rest, that a queue with cancelled grants counted still has its head posted.
     - ``unit.sched_spec`` (``collusion``, two such queues beside fourteen backlogged ones, three in debt, every backlogged queue dispatched), ``make formal`` (``sched_start``)
   * - 38
     - A force-disable reaches the scheduler between a pass holder's grant and its hand-off. A decision that read the queue's state from before the cancel would grant it again, so one disable would give two cancels, spend the pass and leave the queue behind by its key for 45 jobs where the start bound allows 15.
     - medium
     - None needed in the design. No decision is made while a grant is outstanding, and after a cancel the next decision waits until the cancel's charge has reached the view that it reads, so a stopped queue is not eligible in it. The Scheduling section now states this.
     - ``unit.sched_spec`` (``force_disable_once``): a force-disable at the grant of a pass holder on an idle engine gives one cancel and one charge of R, and the job runs once after the enable
   * - 39
     - On an idle engine both contexts are free. A decision for the second context one cycle after a grant would read a state in which the granted head is still eligible and grant it again, either dispatching it twice or cancelling a grant for a cause outside the three listed.
     - medium
     - None needed in the design, which makes one grant at a time and holds the next decision until the outcome is in view. The Scheduling section now states that a granted queue takes part in no decision until its hand-off, refusal or cancel is in view.
     - ``unit.sched`` and ``unit.sched_spec`` scoreboards (every head dispatched or refused once), and the simulation of row 38, which had both contexts free
   * - 40
     - "Backlogged", "eligible", "waiting" and "contender" did not mention the enable. Read literally, a disabled pass holder whose head was dropped still waited and stopped every grant while the rotation waited for its fetch, and a long disable broke the start bound.
     - medium
     - The section defines backlogged with the enable, force-disable and halt, so a stopped queue is none of these. A disabled queue keeps its pass, and a halt clears it. The start bound is counted from the moment the queue becomes backlogged, and again from a re-enable while the pass is held.
     - ``unit.sched`` (``test_disable``, ``test_cancel_pass``), ``unit.sched_spec`` (``enable_toggle``), ``top.disable``, ``top.force_disable``. The start-bound proof judges only waits that begin on an empty ring, not those that begin at a re-enable.
   * - 41
     - The rotation has no bound in grants for a queue that is backlogged and not a newcomer. The start bound counts jobs, so a livelock of cancels like that of row 37 meets it without any job, and the start-bound proof would still pass.
     - low
     - None. No bound in grants is stated or proved. The case is listed in the known issues.
     - Not covered

ML-DSA signing engine
---------------------

The plan of the ML-DSA signing engine was reviewed once before any design work by a reviewer who had only the requirements and that plan, and who worked cases through ordinary operation, limits, errors and the budgets. The rows are its findings with the fixes that the plan and the specification now carry.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - With one coefficient a bank word, an NTT layer took all eight read and write ports, so the sampler could not write during an NTT or inverse NTT, and a multiply-add needed twelve reads for four products and ran at about two products a cycle. Recounted, an ML-DSA-87 iteration took 22,200 to 23,100 cycles against its 20,000, and ML-DSA-44 and -65 missed by 2 to 8%.
     - high
     - Two coefficients a bank word, accessed as quads of four coefficients in four bank pairs. An NTT layer cycle takes two quad reads and two quad writes, a multiply-add three reads and one write, so the sampler and the codec keep ports of their own. The bank map and its conflict-free access groups are in the units document. The sampler takes a full Keccak beat a cycle.
     - ``unit.dsa_spad`` (polynomial unit access groups at full rate while the sampler writes and the codec reads, never stalled), ``dsa.ct44``, ``dsa.ct65`` and ``dsa.ct87`` (per-iteration cycle counts at the ports against the budgets)
   * - D2
     - ``SIG_ADDR`` = 0xFF_FFFF_F800 at ML-DSA-44 is aligned, so 372 bytes of sigma wrapped to address 0 with status ``OK``, and a two-byte message at 0xFF_FFFF_FFFF hashed the byte at address 0 into mu.
     - medium
     - ``CONFIG_ERROR`` (detail ``RANGE``), before any read, for any buffer whose end passes 2^40.
     - ``unit.dsa_regs`` (every buffer at 2^40 exactly and one byte past it), ``dsa.top_of_memory`` and ``dsa.config_errors``
   * - D3
     - ``LOOP_LIMIT`` accepted any value, so a write of 4 made about 42% of ML-DSA-65 jobs end with ``LOOP_LIMIT``, below the floor of 814 of FIPS 204, Appendix C.
     - medium
     - The parameter ``MIN_LOOP_LIMIT`` (default 814) is the register's reset value and floor. Writes below it or above 9362 are refused. Test builds lower the parameter.
     - ``unit.dsa_regs`` and ``dsa.reg_access`` (refused writes), ``dsa.loop_limit_min2`` (the ``LOOP_LIMIT`` outcome with ``MIN_LOOP_LIMIT`` of 2)
   * - D4
     - The planned message and ctx lengths put the total absorbed into mu at 33 to 68 modulo 136, never at 135 (padding byte 0x9F) or 0 (a block of padding alone), so a packer that mishandled either would pass every test and sign a wrong mu for 2 of every 136 lengths.
     - medium
     - Test lengths are chosen by the absorbed total, 0, 1, 134 and 135 modulo 136 in ``PURE`` and ``RAW`` modes.
     - ``dsa.absorb_pure`` and ``dsa.absorb_raw``, checked against the model
   * - D5
     - At ``AXI_DATA_WIDTH`` = 64, eight reads of eight 8-byte beats kept 512 bytes in flight per 108-cycle round trip, 4.7 bytes a cycle against the Keccak unit's 5.4, so long messages ran at the DMA's rate.
     - medium
     - Bursts are capped at 128 bytes rather than eight beats, so sixteen beats at 64 bits.
     - ``unit.dsa_dma`` (read rate of a 65,536-byte segment at both widths, 7.89 and 7.48 bytes a cycle), ``dsa.msg_64k`` and ``dsa.msg_64k_w64`` (5.75 and 5.64 bytes a cycle absorbed)

The reviewer checked the following and found them sound: the order of the steps of ML-DSA.Sign_internal and every hash input (mu, rho'', the two-byte nonce kappa + r, SHAKE128(rho || j || i), c-tilde of lambda/4 bytes, SampleInBall over all of c-tilde, the ``PURE`` header), the hint as MakeHint(-ct0, w - cs2 + ct0), the four rejection bounds, the sk and sigma sizes, the slot counts (26, 34 and 44 of 48), the seed register and scratchpad sizes, the nonce range under the loop floor, the NTT length and layer overlap, the ExpandA block counts, the setup budgets, the pipeline stages of the multiply, fold and Decompose at 533 MHz, the constant-time rules, freedom from deadlock of in-order issue, and the error, abort, scrub and register rules.
