Known issues
============

Every failing test, missed target and feature not yet built, with its reason. The test runner reads the failing tests from the first list, so a test named there is run and reported but does not fail ``make test``.

Failing tests
-------------

- ``test:unit.fairness``: the weighted-fairness measurement at the scheduler misses the 5% target for weights 1 and 2, with worst window errors of 14.9% and 7.7%. A weight-1 queue has about 13 jobs in a window of 1,000 records, so one job more or less moves its share by several percent (the floor is worked out in the specification's Scheduling section).
- ``test:perf.fairness``: the window error at the top level misses 5% for weights 1 and 2, with worst errors of 15.32% and 6.12% (``make perf``).

Failing proofs
--------------

None.

Missed targets
--------------

- Fairness, every queue within 5% of its weighted share over every window of 1,000 jobs: the worst window error is 14.9% for weight 1 and 7.7% for weight 2 (16 backlogged queues, weights 1 to 8 twice, mixed operations, 4,000 records, measured at the scheduler by ``make test``, test ``unit.fairness``). Weights 3 to 8 stay within it, at 4.7%, 3.9%, 2.8%, 3.0%, 2.5% and 2.2%. Job granularity alone puts the floor for weight 1 between 8.2% and 16.4% and for weight 2 between 4.1% and 8.2%, so weight 1 cannot meet the target and weight 2 can only with a scheduler that knows the job lengths ahead.
- Fairness of the whole engine, every queue within 5% of its weighted share over every window of 1,000 records: the worst window error is 15.32% for weight 1 and 6.12% for weight 2 (16 backlogged queues, weights 1 to 8 twice, every operation, parameter set and key source, 3,200 records, measured by ``make perf``, test ``perf.fairness``). Weights 3 to 8 stay within it, at 4.63% or less. Before the refusal charge and the new pass and refill rules the same run gave 13.28% and 6.37%. The run has no refused or cancelled grant and every queue is backlogged from the start, so by reasoning the rules differ only in its first grants and in the cycle of each refill decision, and weight 1 stays between the floors of 8.2% and 16.4% that job granularity sets.

Not yet built
-------------

- The first-order masked ML-KEM decapsulation datapath, the second companion block of the requirements, is not built.
- The ML-DSA signing engine has not been laid out, run at gate level or proved equal to a netlist. ``make pnr``, ``make gate`` and the equivalence checks take the ML-KEM engine only. Its default build is synthesized and timed as a whole by ``make synth-dsa`` (Implementation, section "ML-DSA signing engine").

Weaknesses
----------

- The wiring between the units, in ``dpq_top`` and ``dpq_seq``, is synthesized (``make synth``) but not laid out. The whole design is past the 40,000 cells that one layout run may take, so ``make pnr`` lays out each unit on its own, the sequencer as its context, seed store, stream router and issue logic.
- ``make test`` measures fairness only at the scheduler's unit testbench, with modelled job lengths taken from the top-level latency tests. The whole engine is measured by ``make perf``, which runs outside CI, with one weight arrangement, one memory timing and one seed. The top-level scoreboard checks each record's ``CYCLES`` only against the time from its descriptor fetch to its record, not exactly.
- The constant-time tests run one job at a time with one memory timing (100 cycles, no DRBG stalls). The KeyGen and Encaps comparisons over different seeds use seeds whose every matrix entry takes three SHAKE128 blocks, and no two seeds with a four-block entry were compared.
- At equal weights a queue that posts one job each time it is idle gets a first-job pass for every job, as the start bound requires, so its debt never holds it back. Several such queues keep the scheduler in rotation most of the time. A backlogged queue beside them gains one quantum with each rotation grant and takes its turn once out of debt, so it gets about one job for every ceil(E / ``P_QUANTUM``) of theirs, far below an equal share. In ``unit.sched_spec`` (``paced_refill``, four paced Encaps-768 queues and one backlogged, ``make test``) the backlogged queue was dispatched 12 times in 400,000 cycles, with at most 3 jobs of one paced queue between two of its dispatches.
- While a first-job pass holder waits, the scheduler waits for its head fetch when its turn comes, so a context can stay idle for the rest of a slow descriptor fetch.
- One test changes a queue's weight while one of its jobs runs (``top.weight_running``, 8 to 1 during one long job), and it sees the correction with the weight of the dispatch only through the grant order that follows. A scheduler that left the correction out altogether would pass it, because the dispatch charge alone gives the same order there. No test drives a balance to its lowest value.
- The model's rule for a ring-size change (``QueueModel.resize``) and the test ``top.ring_resize`` were written with the RTL fix for that change, from the specification's rule but not independently of the RTL, unlike the rest of the model and the tests.
- No proof changes a ring size. The completion-order and start-bound proofs hold ring sizes fixed, so the wrap of the producer, head and completion indices after a ``Q_RING_LOG2`` write rests on ``top.ring_resize`` (one queue, no other traffic) and on the checkers' ``a_doorbell_in_ring``, ``a_head_in_ring``, ``a_job_index_in_ring``, ``index_in_ring`` and ``in_index``. The random test never changes a ring size.
- The grant bound of the Scheduling section covers only grants made by key. While a pass holder waits, the rotation sets the keys aside, so queues that let their rings run dry and refill them get a pass each time and can take more grants between two dispatches of a backlogged queue than the bound gives. ``top.refused_flood`` keeps its rings from running dry for this reason.
- The refused-descriptor tests reach the grant bound exactly: ``unit.sched_spec`` (``refused_flood``) saw 7 grants against a bound of 7 at equal weights and 10 against 10 at unequal weights, and ``top.refused_flood`` 5 against 5. ``top.refused_flood`` counts a grant by the write address of its record and a dispatch by the job's first read of ek, and cannot see whether the Encaps queue was eligible, so it counts every refusal between two starts. A few cycles more between a grant and its record could move one refusal into the next window.
- A first-job pass outlives one cancelled grant and is used by a second, so that a queue that disables itself at each of its grants cannot hold the rotation. A queue disabled twice in the window between a grant and its hand-off loses its pass and waits by its key, without the start bound.
- The rotation has no stated or proved bound in grants for a backlogged queue that is not a newcomer. The start bound counts jobs, so the start-bound proof (``make formal``, ``sched_start``) passes on a livelock of cancelled grants in which no job starts. The proof also assumes that software never moves a producer index back, so it covers neither re-posts nor a wait that begins at a re-enable.
- In simulation the start-bound checker (``dpq_sched_start_chk``) judges only waits during which every weight is equal. The start bound at unequal weights for a queue that no contender outweighs rests on ``unit.sched_spec`` (``pass_weights``, one newcomer of weight 8 among queues of weights 1 to 4), and no test changes a weight while a pass holder waits.
- The netlist of the whole design (``make synth``) is not proved equal to its RTL, only the routed units of ``make pnr`` are. ``make gate`` runs it through one top-level test and the reset check.
- The scratchpad's layout can need ``syn/route_repair.tcl``, which reroutes the nets that the router leaves with violations. The register-file abstract ends its signal pins 24 nm short of its own metal 4 power straps, and puts 52 of its 210 level with the end of one, under the 40 nm end-to-end spacing of metal 4, so each run depends on the router finding a clean way into those pins. In the run shown in Implementation, Results, the router ended clean and the repair found nothing to do, while an earlier run left violations on four nets, which one repair round cleared.
- The DMA read engine's layout rests on the router's last rounds in the same way. With its register files placed by hand, seven runs closed: ``make pnr-dpq_dma_rd``, the same with another router seed, the RTL from before its last reset term with two router seeds, and trials at 38%, 41% and 43% utilization (the last with 0.62 placement density). In every one the router still had 99 to 312 violations from its third to its fifth iteration, nearly all at the register-file pins in the one run that was examined, before the count fell to zero. The trial at 38% needed one round of ``syn/route_repair.tcl`` for three violations, and the others needed none. The repair does not mend a run that ends with hundreds of violations, and how near a run comes to that is not known.
- A sampler whose ``done`` comes more than about six cycles after its stop, while the keccak already runs the next matrix entry, is reached in ``make test`` by the sequencer testbench's slow-drain cases, where the testbench holds the sampler's writes in the scratchpad for 24 cycles. No top-level test of ``make test`` was built to reach it. Before the keccak's stop was taken back at the end of its command, ``perf.fairness`` reached it and hung.
- In the sequencer, writers of the check and compare flags only OR into them, so the scoreboard does not order two such writers against each other.
- The random top-level test accepts any bytes in the output buffers of a job that ends with ``BUS_ERROR`` or ``ABORTED``, and of a run that a halt drops, within the job's own buffers, except the ek of a dropped KeyGen to a slot that wrote all of it. It reads ``Q_STATUS`` and ``Q_HEAD`` only at halts, after an engine reset and at the end. Only the ``random_wide`` seeds watch the ``irq`` lines and reset the engine, and they reset it once, with jobs of a few queues in flight but no halt, disable or slot command under way.
- The testbenches' own AXI checkers (``dv/tb/tb_axi_chk.sv`` and ``dv/tb_dsa/tb_dsa_axi_chk.sv``) disable their hold properties on the current value of ``rst_n``, so they do not judge the edge at which a reset begins, unlike the bound checkers.
- The ``irq`` check allows 8 cycles from a record's write response, a halt or a register write's response to the line, because the specification gives no such delay. The error bit of a halt may be set anywhere from the error response to the first ``Q_STATUS`` read that shows the halt, and a window of more than 12 interrupt events, which only such a halt makes, is checked without the order of its events.
- The random test's checker takes a disable to meet a job's end when the job's last write response comes within 32 cycles of the disable's register write. The specification says only "in the same cycles", so a design that aborts or completes a job a few cycles outside that window is reported.
- The seeds ``random_N`` halt only queues that own no key slot and never disable and halt one queue in the same phase. The ``random_wide`` seeds do both, and the checker takes a KeyGen to a slot that a halt drops after it wrote its whole ek as committed or not, because the trace does not show whether its last step was reached.
- A buffer across the top of the 40-bit address space is tested only as the c output and the ek input of an Encaps-768, one job at a time (``top.buffer_wrap`` and ``top.buffer_wrap_w64``). No KeyGen or Decaps buffer and no K output is placed there.
- A read and a write taken in one cycle are tested on ``Q_IRQ_ENABLE``, ``Q_DOORBELL``, ``Q_IRQ_STATUS``, ``P_QUANTUM`` and ``P_WEIGHT`` only (``top.reg_same_cycle``). ``top.irq_w1c_meet`` times clears of ``IRQ_STATUS.DONE`` to a record's write response, and finds the cycle in which a clear meets the set from the ``irq`` line, taking the line to follow the bit with the same delay when it is set and when it is cleared. The clears one cycle either side of the set bear this out, but no clear of ``IRQ_STATUS.ERROR`` is timed to a halt.
- No test checks the cycle by which a halt takes effect (Errors section of the interface specification). The random test's checker counts the records written before the ``Q_STATUS`` read that shows the halt, whatever their timing, and no test looks for a record that the halt must discard. The bound of 43 cycles after a failing descriptor fetch was worked out from the read engine's and the completion unit's RTL, with the buffer's read port taken by both contexts whenever the rules let them, and was not measured.
- The specification does not say what a job aborted by a halt or a disable leaves in its output buffers, so ``top.halt_slot_jobs`` and ``top.disable_halt`` check only that such a job writes nowhere outside its own buffers, and the outputs of its run after the restart. No test checks that the halt code and halt index read zero after a restart, as the specification gives.
- The random test's checker takes a descriptor fetch of a disabled queue as one in progress at the disable, which the specification allows, while a read slot has been free for no more than 32 cycles in all since the disable's register write response. Cycles in which all eight reads are outstanding are not counted, because a fetch in progress may wait for a slot. The specification counts a fetch as in progress when the engine has started it by the cycle in which the disabling write is carried out, which the ports do not show, and does not say how soon its address reaches the bus once a slot is free, so a fetch that starts just after a disable passes, and a design that holds a fetch in progress for longer is reported.
- The checker decides whether a descriptor fetch returned after its queue stopped from the cycle its address was accepted and the cycle of its last data beat, the only beat in the trace. A fetch error must halt the queue only when the last beat came before the disabling register write was offered, and must be discarded only when the address was accepted in or after the cycle of the write's response. Between the two either outcome is accepted, because the specification names neither the beat at which a fetch returns nor the cycle at which a disable takes effect. In ``top.random_wide_7_w64`` the fetch address went out 5 cycles before the force-disable was offered and its last beat came 103 cycles after the write's response, so that seed does not tell the two outcomes apart.
- The random test bounds the DRBG words taken by jobs that failed by the demand of those jobs, and does not attribute each such partial run to its job.
- Verilator merges the instances of a cover property written inside a generate loop into one coverage point, so ``make coverage`` would count such a cover as reached when any one instance is. No checker has one now. The sequencer's checker writes out each unit and context for this reason.
- The equivalence checks of the routed registers, completion unit, DMA engines, scheduler and sequencer context treat the RTL's unknown values (an array index that can run past the end) as any value.
- The sequencer's isolation proof (``seq_iso``) is bounded at 10 cycles from reset, which reaches only the first instructions of each job, and at depth 11 the solver did not finish in 6 minutes. An inductive proof would need invariants on the sequencer's own arbitration and key port registers, while the proof is kept to the ports of the sequencer and of its context, seed store and router instances, so none was attempted. Beyond that depth the isolation rests on the simulation checker, which runs the routing properties but not the secret-word ones.
- The write engine's isolation proof (``dma_wr_iso``) is bounded at 8 cycles from reset, which does not reach a full burst. With its invariants the induction step stayed undecided, after 15 minutes at depth 3 and 10 minutes at depth 2, so longer traces rest on the simulation checker.
- The isolation proofs of the key store, scratchpad, sequencer, write engine and register file are joined only by matching one proof's assumptions with another's properties. The read engine, the data kept inside the datapath units between commands, the scheduler's hand-off and the top-level connections are not proved (Verification, section "Not proved", lists each path).
- In simulation the write engine checker compares a context's ``AWUSER`` with its job's queue only while the context's commands keep one queue between idle periods. The DMA unit test gives one context commands of several queues without idling, and those bursts are not checked.

ML-DSA signing engine
~~~~~~~~~~~~~~~~~~~~~

- The ct0 check cannot reject on its own at ML-DSA-65 and ML-DSA-87, because the norm of ct0 is at most tau times 2^12 (200,704 and 245,760), below gamma2 (261,888). The test plan's case of an iteration rejected by the ct0 check alone therefore exists only at ML-DSA-44. The search of ``dv/model/dsa_search.py`` found no key from KeyGen for that case at ML-DSA-44, nor for the hint-count case alone at ML-DSA-65, so both use a key from KeyGen with t0 replaced, which verifies under no public key. Their signatures are checked against the model only.
- The case that needs the most iterations is the largest of the messages searched (31, 44 and 28 iterations at ML-DSA-44, -65 and -87 over 2,000 signatures each), not a bound.
- A SampleInBall that runs short of positions in its two SHAKE256 blocks rejects its iteration, as the specification gives, with a probability below 2^-250. Only ``unit.dsa_sampler`` reaches this path, with a crafted byte stream. No top-level test does.
- One ExpandA entry takes 143 cycles from the sampler's command to its ``done`` (``unit.dsa_sampler``), against about 125 in the plan, because each sponge absorbs its seed and runs its first permutation after the previous squeeze has ended. The iteration budgets are still met (README, "Measured results").
- The scratchpad's ``ready`` of a codec or sampler lane depends on the same cycle's requests of the polynomial unit and of the lanes above it, and ``scrub_busy`` follows ``scrub_req`` in the same cycle. A client whose ``valid`` depended on its own ``ready`` would close a loop. No client does, and ``make elab`` finds no loop.
- The register file decodes a write and raises ``job.abort`` in the cycle the address and data are taken, straight from the AXI4-Lite inputs. Synthesized alone it met the clock with 3 ps to spare by the synthesis estimate. The whole engine meets it with 49 ps (``make synth-dsa``).
- After a bus error the DMA takes no new request until the sequencer's abort and the end of every outstanding transaction, so it relies on the sequencer always raising the abort.
- The codec's ``flag`` for an aborted command is 1 for ``UNPACK_ETA``, ``CHECK_Z`` and ``HINT`` and 0 for the others, which the units document does not give. An unknown operation code ends at once in the codec and the polynomial unit, and no test drives one.
- The top-level testbench accepts a ``CYCLES`` that counts the span between the ``START`` write and the status with or without one of its ends, fixed by the first job of a test, because the specification counts cycles from the one in which the write is carried out, which the ports do not show.
- The top-level memory model answers every beat of a burst that holds a faulted word with the error, so an error beat after good beats of the same burst is driven only by ``unit.dsa_dma``. At a 64-bit bus, ``dsa.bus_error_read_sk65_w64`` caught the one-cycle-late read address of the previous DMA in 1 of its 40 jobs.
- No checker times the rise of ``WVALID`` against the ``AWVALID`` of its burst, as the AXI4 manager section gives it.
- ``unit.dsa_dma`` requires that some read-error case leaves a beat on offer when the error comes, which depends on the random draws. At seed 1, which ``make test`` uses, it holds, and at seeds 13, 14 and 15 no case reaches it and the test fails.
- Hedged jobs that may end before their first iteration (``SK_INVALID``, read errors) are run deterministic in the top-level tests, because a DRBG word on offer cannot be withdrawn, so the DRBG words of such jobs are not checked.
- The resets in the loop and in the sigma write of ``dsa.reset_loop`` and ``dsa.reset_sigma`` are timed from an earlier run of the same job. Nothing at the ports confirms that a reset landed in the loop rather than next to it.
- The proofs ``dsa_sig_gate`` and ``dsa_one_status`` cut the sequencer's issue condition, so they do not show that the accepting decision waits for every check of its iteration, nor that a started job ends at all. The sequencer's checker asserts the first in simulation (``a_write_accepted``).
- Two runs of the same test at once share ``build/test/<test>``, so their files overwrite each other. CI runs each test once.

