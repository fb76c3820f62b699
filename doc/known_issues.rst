Known issues
============

Every failing test, missed target and feature not yet built, with its reason. The test runner reads the failing tests from the first list, so a test named there is run and reported but does not fail ``make test``.

Failing tests
-------------

- ``test:unit.fairness``: the weighted-fairness measurement at the scheduler misses the 5% target for weights 1 to 3, with worst window errors of 15.9%, 7.6% and 6.0%. A weight-1 queue has about 13 jobs in a window of 1,000 records, so one job more or less moves its share by several percent.

Failing proofs
--------------

None.

Missed targets
--------------

- Fairness, every queue within 5% of its weighted share over every window of 1,000 jobs: the worst window error is 15.9% for weight 1, 7.6% for weight 2 and 6.0% for weight 3 (16 backlogged queues, weights 1 to 8 twice, mixed operations, 4,000 records, measured at the scheduler by ``make test``, test ``unit.fairness``). Weights 4 to 8 stay within it.
- A weight-1 queue that posts one descriptor each time it is idle, among 15 backlogged weight-8 queues, takes 15.4% of the engine cycles against a weighted share of 0.83% (``make test``, test ``unit.fairness``). Its first-job pass starts each of its jobs whatever its deficit, so the debt of its earlier jobs never holds it back. The window measurement of the requirement does not cover this queue, which is not backlogged throughout, but the design review's case of the paced weight-1 queue is not met.
- Layout of the scratchpad (``dpq_spad``): the router ends with 3,150 violations, most of them spacing and shorts on metal 4 at the pins of its 32 register-file macros, so the unit has no clean layout, no slack after extraction and no equivalence check (``make pnr``). The pins lie three tracks apart along the macros' long edges, where the router finds them boxed in and more nets than tracks; an 8 um halo on those edges did not clear them, and what boxes them in was not found. Macros turned with their pin edges toward the cells, power straps kept off those edges, or a layout per partition are the next things to try.

Not yet built
-------------

- Layout of the sequencer's own logic and of the top level's wiring. The sequencer, at 47,736 cells, is past the 40,000 cells that one layout run may take, and no parameter makes it smaller, so ``make pnr`` lays out the context, seed store and stream router that it holds for each job context on their own.
- The synthesized netlist of the whole design has not been run through a top-level test, nor started from unknown values to check that every control output is known after reset. Only the routed units of ``make pnr`` are proved equal to their RTL.

Weaknesses
----------

- Fairness is measured at the scheduler's unit testbench with modelled job lengths taken from the top-level latency tests, because the whole engine is too slow to simulate for thousands of jobs. The top-level scoreboard checks each record's ``CYCLES`` only against the time from its descriptor fetch to its record, not exactly.
- A queue that posts one job each time it is idle gets a first-job pass for every job, as the equal-weight start bound requires, so its debt never holds it back (see the missed targets).
- The 16-bit bind generation wraps, so a KeyGen to a slot that is rebound a multiple of 65,536 times while it runs would commit.
- The scratchpad drops a scrubbed partition's queued stream requests only at the head of each bank queue. Requests queued behind another partition's requests that stay locked for more than 128 cycles could land after the scrub. In the engine the sampler and the codec give ``done`` only once their port has no write queued, and a job is scrubbed only after the ``done`` of its last command, so no request of a scrubbed partition is left queued. This rests on reasoning, not on a test.
- The RAM wrappers have no unit testbench of their own. They are exercised through the scratchpad, DMA and key store tests, and their masked write is not covered.
- In the sequencer, writers of the check and compare flags only OR into them, so the scoreboard does not order two such writers against each other.
- The checkers of the completion unit, DMA engines, key store, multiplier, polynomial unit, deficit counters, sequencer and scratchpad carry no cover properties.
- The equivalence checks of the routed registers, completion unit, DMA engines, scheduler and sequencer context treat the RTL's unknown values (an array index that can run past the end) as any value.
- The sequencer's isolation proof (``seq_iso``) is bounded at 10 cycles from reset, which reaches only the first instructions of each job, and at depth 11 the solver did not finish in 6 minutes. An inductive proof would need invariants on the sequencer's own arbitration and key port registers, while the proof is kept to the ports of the sequencer and of its context, seed store and router instances, so none was attempted. Beyond that depth the isolation rests on the simulation checker, which runs the routing properties but not the secret-word ones.
- The write engine's isolation proof (``dma_wr_iso``) is bounded at 8 cycles from reset, which does not reach a full burst. With its invariants the induction step stayed undecided, after 15 minutes at depth 3 and 10 minutes at depth 2, so longer traces rest on the simulation checker.
- The isolation proofs of the key store, scratchpad, sequencer, write engine and register file are joined only by matching one proof's assumptions with another's properties. The read engine, the data kept inside the datapath units between commands, the scheduler's hand-off and the top-level connections are not proved (Verification, section "Not proved", lists each path).
- In simulation the write engine checker compares a context's ``AWUSER`` with its job's queue only while the context's commands keep one queue between idle periods. The DMA unit test gives one context commands of several queues without idling, and those bursts are not checked.
