Known issues
============

Every failing test, missed target and feature not yet built, with its reason. The test runner reads the failing tests from the first list, so a test named there is run and reported but does not fail ``make test``.

Failing tests
-------------

- ``test:unit.fairness``: the weighted-fairness measurement at the scheduler misses the 5% target for weights 1 to 3, with worst window errors of 15.9%, 7.6% and 6.0%. A weight-1 queue has about 13 jobs in a window of 1,000 records, so one job more or less moves its share by several percent.
- ``test:perf.fairness``: the window error at the top level misses 5% for weights 1 to 3, with worst errors of 14.45%, 8.40% and 5.25% (``make perf``).

Failing proofs
--------------

None.

Missed targets
--------------

- Fairness, every queue within 5% of its weighted share over every window of 1,000 jobs: the worst window error is 15.9% for weight 1, 7.6% for weight 2 and 6.0% for weight 3 (16 backlogged queues, weights 1 to 8 twice, mixed operations, 4,000 records, measured at the scheduler by ``make test``, test ``unit.fairness``). Weights 4 to 8 stay within it.
- A weight-1 queue that posts one descriptor each time it is idle, among 15 backlogged weight-8 queues, takes 15.4% of the engine cycles against a weighted share of 0.83% (``make test``, test ``unit.fairness``). Its first-job pass starts each of its jobs whatever its deficit, so the debt of its earlier jobs never holds it back. The window measurement of the requirement does not cover this queue, which is not backlogged throughout, but the design review's case of the paced weight-1 queue is not met.
- Layout of the scratchpad (``dpq_spad``): the router ends with 3,150 violations, most of them spacing and shorts on metal 4 at the pins of its 32 register-file macros, so the unit has no clean layout, no slack after extraction and no equivalence check (``make pnr``). The pins lie three tracks apart along the macros' long edges, where the router finds them boxed in and more nets than tracks; an 8 um halo on those edges did not clear them, and what boxes them in was not found. Macros turned with their pin edges toward the cells, power straps kept off those edges, or a layout per partition are the next things to try.
- Fairness of the whole engine, every queue within 5% of its weighted share over every window of 1,000 records: the worst window error is 14.45% for weight 1, 8.40% for weight 2 and 5.25% for weight 3 (16 backlogged queues, weights 1 to 8 twice, every operation, parameter set and key source, 3,200 records, measured by ``make perf``, test ``perf.fairness``). Weights 4 to 8 stay within it, at 4.19% or less.

Not yet built
-------------

- Layout of the sequencer's own logic and of the top level's wiring. The sequencer, at 47,736 cells, is past the 40,000 cells that one layout run may take, and no parameter makes it smaller, so ``make pnr`` lays out the context, seed store and stream router that it holds for each job context on their own.
- The synthesized netlist of the whole design has not been run through a top-level test, nor started from unknown values to check that every control output is known after reset. Only the routed units of ``make pnr`` are proved equal to their RTL.

Weaknesses
----------

- ``make test`` measures fairness only at the scheduler's unit testbench, with modelled job lengths taken from the top-level latency tests. The whole engine is measured by ``make perf``, which runs outside CI, with one weight arrangement, one memory timing and one seed. The top-level scoreboard checks each record's ``CYCLES`` only against the time from its descriptor fetch to its record, not exactly.
- The constant-time tests run one job at a time with one memory timing (100 cycles, no DRBG stalls). The KeyGen and Encaps comparisons over different seeds at the ports use seeds whose every matrix entry takes three SHAKE128 blocks. Seeds of four blocks are compared only in the sampler's unit testbench.
- A queue that posts one job each time it is idle gets a first-job pass for every job, as the equal-weight start bound requires, so its debt never holds it back (see the missed targets).
- The 16-bit bind generation wraps, so a KeyGen to a slot that is rebound a multiple of 65,536 times while it runs would commit.
- The scratchpad drops a scrubbed partition's queued stream requests only at the head of each bank queue. Requests queued behind another partition's requests that stay locked for more than 128 cycles could land after the scrub. In the engine the sampler and the codec give ``done`` only once their port has no write queued, and a job is scrubbed only after the ``done`` of its last command, so no request of a scrubbed partition is left queued. This rests on reasoning, not on a test.
- The RAM wrappers have no unit testbench of their own. They are exercised through the scratchpad, DMA and key store tests, and their masked write is not covered.
- In the sequencer, writers of the check and compare flags only OR into them, so the scoreboard does not order two such writers against each other.
- The checkers of the completion unit, DMA engines, key store, multiplier, polynomial unit, deficit counters, sequencer and scratchpad carry no cover properties.
- The equivalence checks of the routed registers, completion unit, DMA engines, scheduler and sequencer context treat the RTL's unknown values (an array index that can run past the end) as any value.
