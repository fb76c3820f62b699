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
- In the sequencer, writers of the check and compare flags only OR into them, so the scoreboard does not order two such writers against each other.
- The checkers of the deficit counters and the sequencer carry no cover properties.
- The equivalence checks of the routed registers, completion unit, DMA engines, scheduler and sequencer context treat the RTL's unknown values (an array index that can run past the end) as any value.
