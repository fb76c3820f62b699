Verification
============

Each block is checked against one transaction-level model in ``dv/model``, written in Python from its FIPS standard and its specification: ``mlkem.py`` and ``engine.py`` for the ML-KEM engine, ``mldsa.py`` and ``dsa_engine.py`` for the ML-DSA signing engine. Most of this page covers the ML-KEM engine, and the last section covers the ML-DSA engine. The top-level tests take their expected values from the model. The unit testbenches take them from the model, from an independent implementation (hashlib for SHA-3 and SHAKE in ``unit.keccak`` and ``unit.sampler``, a NumPy schoolbook negacyclic convolution for ring products in ``unit.poly``), or from a reference written in the testbench from the specification. The model's own ML-KEM results are checked against the ``openssl`` command. ``make ci`` runs ``make lint`` and ``make elab``, and then ``make test``, ``make coverage`` and ``make mutants`` in that order beside ``make formal``.

Every figure in this document names the make target that measured it. Unless a section says otherwise, the figures come from runs made before the last change to the RTL. That change holds the ready outputs of the DMA engines' command ports, of the write engine's record port and of the completion unit's input low during reset, and writes the lookup of the scheduler's charge table as a ``case`` with the same mapping. The formatting of every SystemVerilog file that followed it changed only white space.

Tests
-----

``make test`` runs the tests below with seed 1 through ``dv/run_tests.py`` and ends with a line ``N passed, N failed``. A simulation passes when it exits 0 within 1,200 s, prints PASS and prints no line that begins with FAIL. A test listed under "Failing tests" in the known-issues list is run and reported without failing the target, and such a test that passes fails it, so that the list is kept current.

.. list-table::
   :header-rows: 1

   * - Tests
     - Testbench
     - Number
   * - ``model.pytest``, the models' own tests
     - ``dv/model/test_*.py``, run by pytest
     - 1 (253 cases, 113 of them of the ML-DSA model)
   * - ``unit.<unit>``, with cases written by the unit's ``gen.py`` where it has one
     - ``dv/unit/<unit>/``, file list ``sim.f``
     - 22 (codec, cpl, deficit, dma, fairness, keccak, keystore, poly, ram, regs, sampler, sched, sched_spec, seq, spad, and the ML-DSA units dsa_codec, dsa_dma, dsa_poly, dsa_regs, dsa_sampler, dsa_seq, dsa_spad)
   * - ``top.<name>``, listed in ``dv/tests/top_tests.txt`` with their build parameters, each running a script and expected values that ``dv/tb/cases.py`` writes from the model
     - ``dv/tb/tb_top.sv``, file list ``dv/tb/sim.f``
     - 87, of which 17 are seeds of the constrained-random test (10 ``random_N`` and 7 ``random_wide_N``) and 15 others run builds at the ends of the parameter ranges
   * - ``dsa.<name>``, the ML-DSA engine's tests, listed in ``dv/tests/dsa_top_tests.txt``, with scripts and expected values that ``dv/tb_dsa/cases.py`` writes from its model
     - ``dv/tb_dsa/tb_dsa_top.sv``, file list ``dv/tb_dsa/sim.f``
     - 60, described in the section "ML-DSA signing engine"

The register driver of the top-level testbench can hold an access until the cycle before a chosen one, so that its handshakes land in that cycle, and the test fails when they do not. These tests use it, or place buffers at the top of the address space:

- ``top.reg_same_cycle`` (and ``reg_same_cycle_q4``) takes a read and a write of one register in the same cycle, on ``Q_IRQ_ENABLE``, ``Q_DOORBELL``, ``Q_IRQ_STATUS``, ``P_QUANTUM`` and ``P_WEIGHT``, and the read must return the value from before the write.
- ``top.irq_w1c_meet`` measures at the ports the delays from a record's write address to its response, from the response to the rise of ``irq`` and from a clear of ``Q_IRQ_STATUS`` to its fall, then clears ``DONE`` one cycle before, in and one cycle after the cycle in which a record's OKAY sets it, with the bit set or clear beforehand, and checks the bit and the level of ``irq`` in each cycle.
- ``top.buffer_wrap`` (and ``buffer_wrap_w64``) runs an Encaps-768 whose c output starts 48 bytes below 2^40 and one whose ek input starts 80 bytes below it, and checks the outputs against the model and that the bursts cover each buffer, the input exactly once, with one burst ending at 2^40 - 1 and the next starting at zero.

The file list of each unit testbench holds the bound checkers of the units it compiles. The top-level list holds every checker of ``rtl/dpq_chk.f`` and the isolation checkers of the sequencer, the write engine and the register file, so their assertions run in every top-level test. ``make regress`` and ``make perf`` run outside CI and are described below. The gate-level runs of ``make gate`` are described in Implementation, section "Gate-level simulation".

The checkers judge each clock edge by the reset that the registers sample at it. A disable clause is evaluated on the current value of its expression, and after the edge at which the testbench raises ``rst_n`` that value is already high, so a reset of one edge would not disable the assertions of its own edge. Every assertion and cover property of ``rtl/*_chk.sv`` and ``dv/formal/*_chk.sv`` is therefore disabled on ``!$sampled(rst_n)``. One that detects a change from the previous edge (``$rose``, ``$fell``, or a value against its ``$past``) also requires ``$past(rst_n)``, because the reset itself moves the state. A reset of one edge is thus checked as a longer one is, and the first edge after it is checked. The tests ``top.*_reset1_*``, ``top.*_reset2_*``, ``dsa.*_reset1_*`` and ``dsa.*_reset2_*`` start from the simulator's random initial state with a power-up reset of one or two edges (``+power_up_reset``), at 16 and 32 queues for the ML-KEM engine. ``unit.keccak`` resets the Keccak unit for one edge while an output beat waits for ready, followed by a command in the first cycle after it.

Scheduling rules
~~~~~~~~~~~~~~~~

``unit.sched_spec`` checks the rules of the Scheduling section for grants that start no job, for the first-job pass and for refills, each case against the section's own numbers:

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Check
   * - ``refused_flood``
     - twelve queues post only refused descriptors (invalid ones and Decaps-768 and KeyGen-512 slot refusals) and keep their rings full beside a queue backlogged with Encaps-768 jobs of 4,800 to 6,200 cycles, with a memory of 4 to 8 cycles, at equal weights and then at weights 1 to 3
     - in every window between two dispatches of the Encaps queue, each other queue's grants made while the Encaps queue is eligible and considered, for a queue considered at its grant, against the grant bound, and at least 40 dispatches of the Encaps queue in 150,000 cycles
   * - ``disable_at_grant``
     - six queues each with one Encaps-512 descriptor, disabled for one cycle at each of their grants, then at each hand-off, beside a backlogged Encaps-768 queue
     - the grant bound with the attackers' estimate in their keys, at least 15 dispatches of the Encaps queue and 50 cancelled grants, and no attacker job started
   * - ``disable_at_handoff``
     - one queue of weight 3 whose weight changes to 5 after its head is fetched, disabled in the hand-off cycle
     - no job, ``Q_HEAD`` unchanged, the balance lower by exactly 1,024 * 840/3, the pass kept, and the job run once enabled again
   * - ``pass_weights``
     - a newcomer in debt, of weight 8 among six backlogged queues of weights 1 to 4, then of weight 1 among three of weight 8
     - the heaviest newcomer starts after at most one job of each other queue, and the light one only after some queue has started two or more
   * - ``paced_refill``
     - four weight-1 queues post one Encaps-768 after each record and 1,000 cycles, beside one backlogged queue of weight 1, with a 100-cycle memory
     - the backlogged queue is dispatched at least five times in 400,000 cycles, with at most ceil(E / ``P_QUANTUM``) + 2 jobs of one paced queue between two of its dispatches

The scheduler checker (``dpq_sched_chk``) computes each key weight from the head fetches and asserts the waiting rule of the pass (``a_rotation_mode``), the refill condition and its pairing with the rotation grant (``a_refill_in_debt``, ``a_refill_with_rotation``), one charge for every outcome of a grant (``a_charge_each_outcome``), and the refusal charge at the weight of the head's key (``a_refuse_charge``). The keys it checks use the refusal charge for a head found invalid. ``unit.fairness`` also runs a weight-1 queue that posts one descriptor each time it is idle among 15 backlogged weight-8 queues, and fails when its cycles exceed its weighted share of the cycles by more than the longest job of the mix.

``top.refused_flood`` runs the flood at the top level: twelve queues of weight 1 with rings of 256 refused descriptors that the script refills before they run dry, beside 24 Encaps-768 jobs of weight 2, with an 8 to 12-cycle memory. The run is traced and ``dv/tb/grantcheck.py`` checks every record (address, index, phase, tag, status, and ``CYCLES`` zero for a refusal) and counts each queue's refusals, by the write addresses of their records, between two starts of an Encaps job, taken at its first read of ek. Each count is held to the grant bound from the model, with the overrun of any Encaps record in the window. The outputs of every Encaps job are checked against the model.

The same cases fail with the scheduler RTL from before the refusal charge. There ``refused_flood`` and ``disable_at_grant`` dispatched the Encaps queue once and ``paced_refill`` never, ``disable_at_handoff`` saw no charge, ``pass_weights`` started the light newcomer in debt within one job of each other queue, and ``top.refused_flood`` counted 295 refusals of one queue between two Encaps starts. These runs were made on a copy of the tree and are not part of any target.

Lint
----

``make lint`` runs three checks. Verilator (``--lint-only -Wall``) and slang each elaborate ``dpq_top`` at six builds: the default and each end of the parameter ranges (``NUM_QUEUES`` 4 and 32, ``NUM_KEY_SLOTS`` 16 and 128, ``AXI_DATA_WIDTH`` 64), and ``dpq_dsa_top`` at its default and with ``AXI_DATA_WIDTH`` 64. Every Verilator waiver is in ``rtl/lint_waivers.vlt`` with its reason. Every SystemVerilog file under ``rtl/`` and ``dv/`` (``*.sv`` and ``*.svh``) is formatted with Verible, and the third check names and fails every such file that ``verible-verilog-format --verify`` would change.

``make elab`` reads each block's whole design into synthesis and fails on a latch, a combinational loop, or an undriven or multiply driven net.

Coverage
--------

``make coverage`` measures the line and branch coverage of the RTL of both engines. It builds every unit testbench (``dv/unit/*/``), the ML-KEM top-level testbench (``dv/tb/``) and the ML-DSA top-level testbench (``dv/tb_dsa/``) in Verilator, once for each build that their tests name, with line coverage and the checkers' cover properties. It runs each test on the cases that ``make test`` generates (seed 1), every ML-DSA top-level test (``dsa.*``) included, and merges the counts of the tests that pass. The result is printed and written to ``build/coverage/summary.txt``, per RTL file, per unit and per block, with annotated sources in ``build/coverage/annotated/``. The script is ``dv/coverage.py``.

Only the RTL under ``rtl/`` is counted. The bound checkers (``*_chk.sv``), the macro models and the testbenches are not. The counts are those of Verilator's coverage points, merged over every testbench and instance, so a point is reached when any test reaches it in any instance.

.. list-table::
   :header-rows: 1

   * - Measure
     - What is counted
   * - Branch
     - Each arm of a decision: both arms of an ``if`` (an ``else`` that is not written included), each ``case`` item and ``default``, and both arms of a ``?:``.
   * - Line
     - Each source line that holds a statement of a procedural block or function. A line is covered when every coverage point on it was reached. A continuous assignment has no line of its own, and only its ``?:`` arms are counted, as branches.

Toggle and expression coverage are not counted. Verilator 5.052 places no coverage point in most package functions (those of ``dpq_pkg``, ``dpq_keccak_pkg``, ``dpq_poly_pkg``, ``dpq_codec_pkg``, ``dpq_sched_pkg``, ``dpq_dsa_pkg`` and ``dpq_dsa_ucode_pkg``), so their lines are absent from the figures, and the report lists every compiled file that has no point. It also never counts an arm that ends in ``return`` as reached, even when the arm runs. Such arms are counted as missed. They are the index selection in ``dpq_seq_decode``, the operand selection in ``dpq_dsa_seq_decode``, the halving of the inverse butterfly in ``dpq_dsa_butterfly`` and the first levels of the twiddle row in ``dpq_dsa_poly``.

The target requires 90% of the lines and 90% of the branches of each block. A block is counted over the files of its file list, ``rtl/dpq_top.f`` for the ML-KEM engine and ``rtl/dpq_dsa_top.f`` for the ML-DSA engine. The Keccak unit (``dpq_keccak``, ``dpq_keccak_round``) and the RAM wrapper ``dpq_ram_1r1w`` are in both lists and are counted in both, with the counts of every testbench. The total over all files is printed too but is not judged. The target also fails when a testbench does not build or a test fails in Verilator, when a file of either file list is compiled by no testbench, when a cover property of a checker is never reached, and when an exclusion no longer matches its line or is reached. A build or a test that runs past 1,200 s fails. A failing test that is named in the known-issues list is reported and its counts are left out, without failing the target.

Measured results
~~~~~~~~~~~~~~~~

The figures below were measured by ``make coverage`` in a ``make ci`` run on a clean clone of the final tree, with the ML-DSA top-level tests, the error-timing tests and the short-reset tests included, and count every test that passed in Verilator in that run. A test of the known-issues list that fails there, such as ``unit.fairness``, is left out.

.. list-table::
   :header-rows: 1

   * - Block
     - Lines
     - Branches
   * - ML-KEM engine (``rtl/dpq_top.f``)
     - 2,917 of 2,937 (99.3%)
     - 1,272 of 1,289 (98.7%)
   * - ML-DSA engine (``rtl/dpq_dsa_top.f``)
     - 2,040 of 2,068 (98.6%)
     - 924 of 951 (97.2%)

Both blocks meet the 90% requirement and the target passes. The figures per unit follow, the shared Keccak unit and RAM wrapper in both tables.

.. list-table::
   :header-rows: 1

   * - ML-KEM unit
     - Lines
     - Branches
   * - codec
     - 266 of 266 (100.0%)
     - 126 of 126 (100.0%)
   * - cpl
     - 114 of 114 (100.0%)
     - 53 of 53 (100.0%)
   * - dma
     - 275 of 275 (100.0%)
     - 159 of 159 (100.0%)
   * - keccak
     - 132 of 132 (100.0%)
     - 57 of 57 (100.0%)
   * - keystore
     - 108 of 108 (100.0%)
     - 61 of 61 (100.0%)
   * - poly
     - 237 of 237 (100.0%)
     - 60 of 60 (100.0%)
   * - regs
     - 231 of 231 (100.0%)
     - 103 of 103 (100.0%)
   * - sampler
     - 149 of 149 (100.0%)
     - 66 of 66 (100.0%)
   * - sched
     - 461 of 462 (99.8%)
     - 202 of 204 (99.0%)
   * - seq
     - 752 of 771 (97.5%)
     - 286 of 301 (95.0%)
   * - spad
     - 172 of 172 (100.0%)
     - 85 of 85 (100.0%)
   * - RAM wrappers (ram)
     - 20 of 20 (100.0%)
     - 14 of 14 (100.0%)
   * - Total
     - 2,917 of 2,937 (99.3%)
     - 1,272 of 1,289 (98.7%)

.. list-table::
   :header-rows: 1

   * - ML-DSA unit
     - Lines
     - Branches
   * - register file (``dpq_dsa_regs``)
     - 220 of 223 (98.7%)
     - 115 of 116 (99.1%)
   * - DMA (``dpq_dsa_dma*``)
     - 268 of 268 (100.0%)
     - 151 of 151 (100.0%)
   * - sequencer (``dpq_dsa_seq*``, ``dpq_dsa_seed``)
     - 582 of 603 (96.5%)
     - 239 of 261 (91.6%)
   * - Keccak unit (``dpq_keccak*``), shared
     - 132 of 132 (100.0%)
     - 57 of 57 (100.0%)
   * - sampler (``dpq_dsa_sampler*``)
     - 221 of 221 (100.0%)
     - 106 of 106 (100.0%)
   * - polynomial unit (``dpq_dsa_poly``, ``dpq_dsa_butterfly``, ``dpq_dsa_modmul``)
     - 194 of 197 (98.5%)
     - 60 of 63 (95.2%)
   * - scratchpad (``dpq_dsa_spad``)
     - 75 of 75 (100.0%)
     - 26 of 26 (100.0%)
   * - codec (``dpq_dsa_codec*``)
     - 337 of 338 (99.7%)
     - 162 of 163 (99.4%)
   * - RAM wrapper (``dpq_ram_1r1w``), shared
     - 11 of 11 (100.0%)
     - 8 of 8 (100.0%)
   * - Total
     - 2,040 of 2,068 (98.6%)
     - 924 of 951 (97.2%)

Every file of the ML-DSA engine is above 90% except ``dpq_dsa_seq_decode``, at 89.2% of lines and 69.6% of branches. Its missed points are all arms of the operand selection, which end in ``return``. Every operand reference is used by the microcode, so each arm runs, and none is excluded. No exclusion is listed for the ML-DSA engine. The other ML-DSA points that no test reaches are these:

.. list-table::
   :header-rows: 1

   * - Point
     - What would reach it
   * - ``dpq_dsa_regs``, a read address taken into the holding register while the previous read response is held off
     - A manager that issues a read before it takes the response of the one before. The register drivers of both the unit and the top-level testbench wait for each response.
   * - ``dpq_dsa_codec_hints``, a row end limited to 255
     - More than 255 hints counted before the last row of an iteration closes. Random keys and messages give far fewer, and the codec testbench has no such case.
   * - ``dpq_dsa_seq_ctl``, the finish phase waiting for the units and the DMA to go idle
     - A job that reaches its end while a unit or the DMA is still busy. The microcode ends a job only after it has waited for the sigma writes or, at the loop limit, for every unit, so the wait is never taken. It is kept as a guard and not excluded.

The ML-DSA top-level testbench adds three builds (the default, ``AXI_DATA_WIDTH=64`` and ``MIN_LOOP_LIMIT=2``) and every test of ``dv/tests/dsa_top_tests.txt``. Run alone on a nearly idle machine of 8 cores, by the script of ``make coverage`` with ``--only '^dsa'``, the 47 tests listed before the error-timing and short-reset tests took 7.1 minutes and 36 processor-minutes, and the longest test (``dsa.reset_loop``) took 132 s. The whole target took 36 minutes and 156 processor-minutes on the same machine, shared with other jobs for part of the run, so the ML-DSA part is about a quarter of its work. Half as many builds as jobs run at once, because each build runs compiler jobs of its own.

Every cover property of the checkers was reached. Every checker carries cover properties. Those of the completion unit, DMA engines and read FIFO, key store, multiplier, polynomial unit and scratchpad are these:

.. list-table::
   :header-rows: 1

   * - Checker
     - Cover properties
   * - ``dpq_cpl_chk``
     - a record write with a failed response, a parked record dropped by a halt or a drop, a record parked behind an older one of its queue, the parking store full, a record write held off
   * - ``dpq_dma_rd_chk``
     - eight reads outstanding, an address held off, a read beat with an error response, an abort with reads outstanding, a request waiting on a fully reserved buffer, an output stream held off
   * - ``dpq_dma_rd_fifo_chk``
     - the FIFO full, a pop while full, a flush with entries held
   * - ``dpq_dma_wr_chk``
     - a record write with a failed response, a data write error, an abort with writes outstanding, a full write buffer, an address, a data beat and a record held off
   * - ``dpq_keystore_chk``
     - a commit, a commit denied, a commit denied only because the slot was rebound since its owner's check, a ``KEY_EMPTY`` answer, a read that passes, a bind waiting behind a request
   * - ``dpq_modmul_chk``
     - a quotient estimate that is exact and one that is one short, an operand of 3328
   * - ``dpq_poly_chk``
     - a command held off, a command taken behind an open one, one taken for the other context, an abort of a running command
   * - ``dpq_spad_chk``
     - a scrub that meets queued requests of its partition, a scrub that ends with dropped requests still queued behind the other partition's, a full write queue, a full read queue, a full response buffer, a stream write and a stream read held off

The scratchpad checker also asserts that no request of a partition being scrubbed is left to be carried out in any entry of any bank queue when the scrub ends.

The cover properties of the ML-DSA checkers are these. Those marked (unit) were reached by other testbenches but by no ML-DSA top-level test.

.. list-table::
   :header-rows: 1

   * - Checker
     - Cover properties
   * - ``dpq_dsa_regs_chk``
     - a write response and a read response in one cycle, a write answered with SLVERR, a start, an abort
   * - ``dpq_dsa_dma_chk``
     - eight reads outstanding, an error response, a write beat with a partial strobe, a packed read beat still on offer after the engine stopped (unit), a sigma beat held off
   * - ``dpq_dsa_dma_fifo_chk``
     - the FIFO full
   * - ``dpq_dsa_seq_chk``
     - an iteration started after a rejection, a sigma beat offered, an abort under way
   * - ``dpq_dsa_seq_queue_chk``
     - a command queue full, an entry waiting behind an open command of its unit
   * - ``dpq_dsa_sampler_chk``
     - a write held off, the candidate FIFO full, a squeeze stopped without an abort, an abort of RejNTTPoly, of ExpandMask and of SampleInBall (unit), a SampleInBall that ends with its flag set (unit)
   * - ``dpq_dsa_poly_chk``
     - a command taken behind an open one, a command held off, an abort of a running command, a multiply-add taken, two writes in one cycle, three reads in one cycle
   * - ``dpq_dsa_modmul_chk``
     - the product (q - 1) * (q - 1) (unit), a zero operand, a product with one of its top three bits set
   * - ``dpq_dsa_spad_chk``
     - a stream read held off behind the polynomial unit, three stream reads on one bank pair, a sampler write behind a codec write to the same pair (unit), every read port in use, every write port in use outside a scrub (unit), a read and a write of the same row (unit), a scrub requested during a scrub (unit)
   * - ``dpq_dsa_codec_chk``
     - an output beat held off, a scratchpad write held off, a read queue full, a command that ends with its flag set, a command ended by an abort
   * - ``dpq_keccak_chk``, shared
     - a squeeze stopped while its block waits, an abort while absorbing, an abort while squeezing (unit), an absorb and a squeeze while the permutation runs

Exclusions
~~~~~~~~~~

Points that no test can reach are listed in ``dv/coverage_exclusions.txt``, each with its reason. An entry names the file, the line (or range) and the text of its first line. The run fails when that text has moved, so a stale entry is seen at once. Every entry belongs to the ML-KEM engine.

.. list-table::
   :header-rows: 1

   * - Lines
     - Reason
   * - ``dpq_ucode_pkg``, the operand helpers and instruction builders
     - They build the microcode tables while the design is elaborated and never run during simulation.
   * - ``dpq_seq_ctx``, the ``default`` arm of the phase register
     - The register is reset and only loaded with its seven named states, so its eighth encoding cannot occur.

Formal proofs
-------------

``make formal`` runs the proofs in ``dv/formal/`` with SymbiYosys, one ``.sby`` file per proof, at ``NUM_QUEUES`` = 4 and ``NUM_KEY_SLOTS`` = 16. The script ``dv/formal/run.sh`` fails the target unless every proof ends with PASS within ``FORMAL_TIMEOUT`` (1,800 s unless given), so a proof that errs, runs out of time or stays undecided fails too. A proof that is listed under "Failing proofs" in the known-issues list is run and reported without failing the target.

Each proof has a harness (``fv_<unit>.sv``) that drives the unit and holds the assumptions about its surroundings, and most have a checker module bound into the unit (``dpq_<unit>_*_chk.sv``) that states the property over helper registers. Under ``FORMAL`` a checker states each property as one expression. Otherwise it states the same property as a concurrent assertion, so that the checker can be bound into the unit testbenches. Every such checker is in the file list of its unit test: ``dpq_keystore_iso_chk`` in ``unit.keystore``, ``dpq_cpl_order_chk`` in ``unit.cpl``, ``dpq_sched_start_chk`` in ``unit.sched``, ``dpq_spad_iso_chk`` in ``unit.spad``, ``dpq_seq_iso_chk`` in ``unit.seq``, ``dpq_dma_wr_iso_chk`` in ``unit.dma`` and ``unit.cpl``, and ``dpq_regs_iso_chk`` in ``unit.regs``. The last three are in the top-level testbench's list as well, so ``make test`` and ``make coverage`` run every proof's properties in simulation. The checkers of the ML-DSA proofs follow the same rule: ``dpq_dsa_sig_gate_chk`` and ``dpq_dsa_one_status_chk`` are in ``unit.dsa_seq``, ``dpq_dsa_regs_secret_chk`` is in ``unit.dsa_regs``, and all three are in the list of the ML-DSA top-level testbench. A proof by induction ("prove") holds for every trace from reset, and its depth is the length of the base case. A bounded proof ("bmc") holds for traces up to its depth from reset. A cover run ("cover") passes when every cover statement of its harness is reached within its depth. RAM macros are replaced by cut points where a proof says so, which lets them return any value in any cycle, limited only by the assumptions stated below.

.. list-table::
   :header-rows: 1

   * - Property
     - Unit
     - Method
     - Depth
     - Result
     - Target
   * - ``keystore_iso``: a read response carries seed data only for a read whose slot was bound to its queue and full, a commit writes the seed RAM only when the slot's owner and generation match and the owner has checked the slot since its last bind or unbind, a read passes only on a slot whose seed was last written by the reading queue, and a seed committed by one queue never reaches a response to another queue
     - ``dpq_keystore``
     - prove
     - 24
     - PASS
     - ``make formal``
   * - ``cpl_order``: every record written for a queue carries the queue's completion index, one record write per queue is outstanding, the completion index moves by one for each OKAY response, no record of a queue is written after a failed record write until a restart, and every record is written once with the contents it was handed over with
     - ``dpq_cpl``
     - prove
     - 4
     - PASS
     - ``make formal``
   * - ``sched_start``: with equal weights, a queue that becomes backlogged with no job in flight and no descriptor posted has its head descriptor taken after at most one job, and at most one head move of any kind, from each other queue
     - ``dpq_sched``
     - prove
     - 8
     - PASS
     - ``make formal``
   * - ``spad_iso_sampler``, ``spad_iso_codec``: a stream read of one partition returns no data of the other partition, a polynomial unit read likewise, and no bank of a partition is written with the other partition's data (each proof follows the read bookkeeping of one stream client)
     - ``dpq_spad``
     - prove
     - 3
     - PASS
     - ``make formal``
   * - ``seq_iso``: every command a unit takes carries the number of the context that issued it, a context's DMA commands and key requests carry the queue of its own job, the key store's answer reaches only the context that asked, a beat taken by the Keccak unit, the sampler or the codec comes from the stream router of the context whose commands the unit runs, unit output reaches only that context's router, and a secret word of one job reaches no seed register, write stream or key commit of the other context or of a later job, and no unit while the unit runs a command of another job
     - ``dpq_seq``
     - bmc
     - 10
     - PASS
     - ``make formal``
   * - ``seq_reach``: the sequencer proof's harness reaches, within its depth, a key answer to the secret job written into its seed registers, a secret word on its write stream and a secret word taken by the Keccak unit
     - ``dpq_seq``
     - cover
     - 10
     - PASS
     - ``make formal``
   * - ``dma_wr_iso``: every write burst of a context carries ``AWUSER`` equal to the queue of that context's job, every record burst carries its record's queue and address and writes exactly the record handed over, no write data comes before its address, and a word of one context's write stream is written only in that context's bursts (a record's word only in record bursts)
     - ``dpq_dma_wr``
     - bmc
     - 8
     - PASS
     - ``make formal``
   * - ``regs_iso``: every read response of a queue page is the value that the register map gives from that queue's own registers and status inputs, every privileged read comes from the privileged registers and the key store's slot information, every other read is zero with ``SLVERR``, a queue's registers change only by a write to its own page (and its interrupt status by its own pulses), and the privileged registers only by a privileged write. A structural check with the real key store behind the slot information shows that the seed RAM's read data, the commit data and the key store's seed register are outside the input cone of ``s_axil_rdata``
     - ``dpq_regs``
     - prove
     - 3
     - PASS
     - ``make formal``
   * - ``dsa_sig_gate``: ``dma.wr_valid`` and ``dma_wr.valid`` are high only after the job's accepting decision and before its status, and never after a reject until the next accept. The decision is the sequencer's own, observed at its decision instruction
     - ``dpq_dsa_seq``
     - prove (k-induction)
     - 4
     - PASS
     - ``make formal``
   * - ``dsa_one_status``: ``job.done`` comes only in a job begun by ``job.start`` and at most once for it, ``job.busy`` is high exactly from the cycle after the start to the cycle of the done, and the done comes only after a ``scrub_req`` of the job whose ``scrub_busy`` was then seen high and low again
     - ``dpq_dsa_seq``
     - prove (PDR)
     - unbounded
     - PASS
     - ``make formal``
   * - ``dsa_regs_secret``: in every cycle ``s_axil_rdata`` and ``s_axil_rresp`` are the response that the register map gives for the last read carried out (zero before the first), computed from the checker's own copy of the register page, which it keeps from bus writes and from the public fields of ``job`` (``init_done``, ``done``, ``status``, ``detail``, ``iterations``), and every register of the file equals that copy. A structural check of ``dpq_dsa_top`` shows that once those fields and ``busy`` are cut, ``m_axi_rdata``, ``drbg_data``, the RAM macros and the seed registers are outside the input cone of ``s_axil_rdata``
     - ``dpq_dsa_regs``, ``dpq_dsa_top``
     - prove (k-induction)
     - 2
     - PASS
     - ``make formal``

The results in the table are those of ``make formal`` in the ``make ci`` run on the released tree (``FORMAL_JOBS`` at its default of half the cores, beside no other CI step), in which every proof passed: ``cpl_order`` in 16 s, ``dma_wr_iso`` in 417 s, ``keystore_iso`` in 83 s, ``regs_iso`` in 4 s, ``sched_start`` in 21 s, ``seq_iso`` in 68 s, ``seq_reach`` in 56 s, ``spad_iso_codec`` in 459 s and ``spad_iso_sampler`` in 477 s, most of the last two in their induction steps.

The key store proof makes the seed RAM macros cut points. A harness register per slot records whether the slot may hold one queue's secret seed, and the RAM output may carry that seed only after a read of such a slot. Reset, binds, checks, reads and commits on both ports are otherwise unconstrained, except that no other queue commits the same seed. The checker keeps its own record of the slots that their owner has checked since the last bind or unbind and asserts that it equals the key store's, which makes the commit rule inductive.

The completion unit proof assumes what the scheduler and the write engine guarantee. Records are held stable until taken, name a queue of the build and an index within its ring, and never repeat the queue and index of a record that the unit still holds. Write responses come in order, one for each write. A restart comes only while the queue has no record pending. Ring sizes and bases stay fixed, because the register file changes them only while the queue is idle, so the wrap of the completion index to a new ring size is not proved. The harness also asserts that every completion index lies within its ring. At four queues the unit never has more than four records selected, so its full in-flight FIFO is never reached in the proof.

The scheduler proof counts, for every queue from the doorbell that makes it backlogged, the jobs handed to a context and the head moves of each other queue until the queue's own head moves. The descriptor fetch, the deficit counters, the output of the key tree and the held-descriptor RAM are cut points, so the bound holds for any balances and so for any weights, and for any fetch that completes only for a queue with a descriptor posted and without an error. The key tree's output is left free, so it may name any queue when the scheduler decides, including one that is no longer eligible. The register file takes one write a cycle, contexts are handed back only after a job ends, every key check is answered once, and each queue's completion index moves by one for each record handed over. Software never takes back a posted descriptor, as the register file refuses a doorbell write that would. Descriptor fetch errors and record write errors, and so halts and restarts, are left out, and ring sizes and bases stay fixed. With equal weights every key weight is equal, and the harness asserts it, so no pass holder is outweighed. In simulation the start checker judges only waits during which every weight is equal.

The scratchpad proofs make the RAM macros cut points. One partition is given a secret value, a nonzero constant that no writer puts into the other partition, and a macro of the other partition may return any value but that one. The proofs show that no write into the other partition's banks carries the secret, so the assumption holds for the real macros from reset, given that their power-up contents do not hold the secret either. Between a request and its response, every lane is held in one place at most (its bank's read queue, a return register or the response buffer) and carries its request's partition, and the proof keeps this as an invariant. The clients keep the rules of the stream port (the lanes of one request in distinct banks, slots below 24), and the polynomial unit uses rows within the banks. Reset, scrubs and locks are unconstrained. The checker ``dpq_spad_iso_chk`` states the same isolation for simulation by the route of each lane, where every granted stream read or write serves a request that names the bank's partition and every returned lane was read from its request's partition or is zero. It is not part of the proof.

The sequencer proof states its properties at the ports of ``dpq_seq`` and of its context, seed store and stream router instances, never on the sequencer's own internal nets. The datapath units, the DMA engines, the key store, the scheduler and the DRBG are cut at the sequencer's ports, and the microcode of each context is cut at the decoder's instruction input, so each context may run any sequence of instructions, which covers every program of the microcode table. The units answer in order, once for each command they took, and take or offer stream beats only while they hold a command. The key store answers only a request that it took. Jobs arrive only at a free context and name a queue, an operation and a parameter set of the build. One word is made secret for the job of one context on one queue: the key store's answer to a request of that job, the job's own read stream and the output of a unit that runs a command of that job may carry it, no other input does, and it does not look like a hash suffix beat. The proof is bounded at 10 cycles from reset. The cover run ``seq_reach`` of the same harness shows what that depth reaches: both contexts running with a key request at cycle 6, the secret job's key answer written into its seed registers and a secret word on its write stream at cycle 7, and a secret word taken by the Keccak unit at cycle 9. At depth 11 the solver did not finish in 6 minutes. In simulation the checker runs the routing properties (commands, DMA and key requests, key answers and unit streams). The secret word exists only in the proof.

The write engine proof keeps one secret word for one source (context 0, context 1 or the completion records), which no other source sends. The sequencer gives each context's commands the queue of its job, and a context's commands change queue only while the engine reports the context idle. Commands name 16-byte aligned buffers of 16 to 4,096 bytes and queues of the build, and write responses come only for bursts whose address was taken. The harness also asserts invariants that relate the engine's order, command, burst and record queues and its buffer pointers to the checker's view of the bus. They were written for a proof by induction, but the induction step stayed undecided, after 15 minutes at depth 3 and 10 minutes at depth 2, so the proof is bounded at 8 cycles from reset, and at depth 10 the solver had not finished after 4 minutes. Read from the engine's pipeline, that depth leaves room for a record handed over in the first cycle after reset to reach the bus as a write address and its data beat, and for a context's 16-byte command about as far, but not for a full 8-beat burst. The proof runs at the default 128-bit data width. In simulation the checker matches every word of a context's burst against the words that the context has sent.

The register file proof leaves every bus and status input free, with one reset at the start. The same checker runs in simulation.

The ML-DSA proofs run at the engine's defaults (``MIN_LOOP_LIMIT`` = 814, ``AXI_DATA_WIDTH`` = 128). Each was run alone with ``sby`` on the committed tree: ``dsa_sig_gate`` in 33 s, ``dsa_one_status`` in 36 s and ``dsa_regs_secret`` in 123 s, about 100 s of which is the structural check. Their process times (28 s, 29 s and 119 s) are close to these, so each ran on about one core.

The two sequencer proofs drive ``dpq_dsa_seq`` alone. The units, the DMA, the scratchpad and the register file are cut at its ports, so every input is free in every cycle, except that ``job.start`` comes only while ``job.busy`` is low and ``job.init_done`` is high, as the register file guarantees. The read port of the seed store, the command queues and the issue condition of the control module are cut points too, so any instruction may issue in any cycle and a unit may end any command at any time. The microcode table is kept, with its ROM mapped to logic, so the proofs follow the program's own loops, its decision and the jump back to the next iteration. The decision instruction executed with no failed check recorded (``flag_q`` low) is the accepting decision, and executed with one recorded it is a reject. Because the issue condition is cut, the proof does not show that the decision waits for every check of its iteration. The sequencer's own checker asserts that in simulation (``a_write_accepted`` in ``dpq_dsa_seq_chk``).

The write gate proof needs invariants, which its checker asserts and the induction proves with the gate: the instruction register holds the kind, target and run bit of the instruction at ``pc``, a running program is past the decision exactly when its job has accepted, a job refused for its configuration ends before its first fetch, and the write command and the sigma stream are idle from the scrub on. Phase and stream state names are local to the control module and the stream router, so two small probe modules bound into them decode those names for the checker. The status proof needs no invariant of its own, as PDR finds one. Its checker follows the scrub as the sequencer does: ``scrub_busy`` must be seen high in the cycle of ``scrub_req`` or later, and then low.

The register file proof checks the file against a register page that the checker keeps from the bus writes it sees, by the rules of the interface specification (refused writes, the busy rule of the job registers, the ``LOOP_LIMIT`` range, the sticky and W1C bits, ``CYCLES``), and from the public fields of ``job``, all left free. Only the cycle in which a write or read is carried out is taken from the file. Its structural check reads the whole ``dpq_dsa_top`` and first shows that ``m_axi_rdata``, ``drbg_data`` and the seed registers lie in the input cone of ``s_axil_rdata``, and then that none of them, nor any RAM macro, is left in it once the six public fields are cut. Those fields depend on secret data by the specification (which check rejects, how many iterations), and the check does not judge that.

Not proved
~~~~~~~~~~

- That a waiting queue is ever served. The scheduler proof bounds the jobs of other queues, not the time.
- Isolation of the whole engine. Each proof covers its own unit, and the units are joined only by matching one proof's assumptions with another's properties, not by a proof of ``dpq_top``. These paths remain open:

  - The sequencer beyond 10 cycles from reset, where only the simulation checker runs.
  - Data kept inside the Keccak unit, the sampler, the codec and the polynomial unit from one command to the next. The sequencer proof cuts these units, so a unit that passed one context's state into the other context's command is not caught.
  - The DMA read engine (``dpq_dma_rd``). Its ``ARUSER`` and the delivery of read data only to the context that asked are not proved.
  - The scheduler's hand-off. It is not proved that a job names the queue whose ring it came from, nor that the sequencer keeps the write engine's assumption that a context changes queue only while the engine reports it idle.
  - The write engine beyond 8 cycles from reset and at a 64-bit data width.
  - The status of queue q in the register file (``Q_HEAD``, ``Q_CPL_INDEX``, ``Q_STATUS.BUSY``). It is queue q's own, but it moves when q's jobs end and so with their run time, which the constant-time requirement covers and no proof does.
  - The top-level connections between the units.
- That a scrub leaves nothing of a previous job in a partition, and the scratchpad checker's route assertions, which run in simulation only.
- That every fetched descriptor gets a record. The completion unit proof shows that no record is written twice or out of order, not that a held record is written.
- The completion unit and the scheduler together, and queue counts, slot counts and bus widths other than those above.
- In the ML-DSA sequencer, that the decision waits for the end of every check of its iteration, that a started job ends at all (``dsa_one_status`` proves at most one status per start, not one), and that a scrub leaves the scratchpad and seed registers at zero. The proofs show only the order of the handshakes.
- The ML-DSA register file at other values of ``MIN_LOOP_LIMIT`` and ``AXI_DATA_WIDTH``.

Mutants
-------

A mutant is a deliberate one-line fault in the RTL, applied only to a copy of the tree and never a switch of the product. The table of mutants is ``dv/mutants/table.csv``. It holds 30 rows, 15 on control lines and 15 on datapath lines, each with the line before and after the change and the test that must catch it. ``dv/mutants/draw.py`` drew the lines with ``shuf`` and a committed random source and picked each fault from a fixed list of operators, and ``dv/mutants/README.rst`` gives the command, the operators and the rule by which rows leave the table. The table was committed before any mutant was run.

``make mutants`` copies the tracked tree into ``build/mutants/<id>/`` for each row, applies the change after checking that the old text is on the line, checks that the copy builds (slang on the test's file list) and runs the row's test there. A test that fails, by a check, an assertion or the watchdog, kills the mutant. A build error, a time-out, a line that is gone or a test that fails on the unmutated tree counts as a mutant that could not run. A mutant that survives its test is accepted only with a passing eqy proof named in the table, which compares the original unit with the mutated one, or with a waiver and its reason (two at most among each block's 30 rows). Anything else fails the target. ``make mutants UNITS="keccak poly"`` runs the rows of some units. The results are written to ``build/mutants/results.txt``.

The results below were measured by ``make mutants`` on all 30 rows in the ``make ci`` run on the released tree, which took 301 s. Each row's test first passed on the unmutated tree.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Rows
   * - Killed by the unit test
     - 24
   * - Proved equivalent by eqy
     - 4 (m03, m12, m14, m21)
   * - Waived
     - 2 (m15, m23)
   * - Survived or could not run
     - 0

The four proved rows each run a loop one step past the end of an array (``dpq_seq_ctx``, twice in ``dpq_seq_route``, ``dpq_poly``), where the extra step only reads and writes out of range, and such writes are dropped. Their eqy configurations are in ``dv/mutants/eqy/``. The sequencer proofs take the whole unit as one partition and prove it by induction of depth 1 with bitwuzla. The ``dpq_poly`` proof matches the ports and the registers whose names end in ``_q`` and proves the logic between them.

The two waivers are given in the table. Row m15 changes the reset value of ``s_axil_rdata``, which the AXI4-Lite protocol and the specification leave undefined until the first read response. Row m23 lets ``dpq_codec`` capture its compare hold register on more responses. The register is read only at the second response of a compare pair, and the extra captures are overwritten at the pair's first response, so no run from reset can tell the two apart. eqy checks equivalence from any state of the matched registers, and in such a state the two designs differ, so it does not prove the row.

Three survivors of the first run got new test cases. The polynomial unit test now checks that a partition's lock stays high from the cycle after a locking command is taken until its ``done``, runs an NTT and an add cut off in the cycle after acceptance (m16), and runs NTTs, adds and subtracts back to back against the sum of their cycle budgets plus one pipeline fill (m20). The sampler test offers a second command from the cycle after the first is taken and checks both results (m22). One row (m28) left the table because its fault, a constant index past the end of an array, does not build, and a later draw added m31.

No row fell on the completion unit or the key store. ``make ci`` runs every row.

Constrained-random test
-----------------------

The random top-level test (``random_N`` in ``dv/tests/top_tests.txt``, seed N) runs in the top-level testbench. ``dv/tb/randtest.py`` draws the whole run from the seed and the build and writes the testbench script, and ``dv/tb/randcheck.py`` checks the trace that the testbench writes of its ports. The script calls the checker once every queue has its records, and the test fails when the checker fails. A watchdog in cycles, set from the number of jobs, ends a hung run as a failure.

Stimulus
~~~~~~~~

Every queue of the build gets a ring of 2, 4, 8, 32 or 4096 entries and a random weight, ``P_QUANTUM`` is drawn once, and the queues share 56 jobs over three phases, rounded down to a whole number per queue with at least two each (three each at the default build). About half of the queues own a key slot. Each job is a KeyGen, Encaps or Decaps at a random parameter set, with the key in memory or in the queue's own key slot, and one in five carries ``FENCE``. Small rings get more jobs than they hold, so they wrap, and a descriptor is written into a ring entry only after the entry's previous record. Doorbells come at random times, weights are changed during the run, and a phase ends when every queue has its records. Some jobs form a chain in one queue (a KeyGen to the slot, a fenced Encaps of the ek it wrote and a fenced Decaps from the slot of that ciphertext), so that a valid decapsulation from a slot is checked. A chain counts as one of its queue's jobs. Memory timing (read and write latency from 1 to about 700 cycles and the ready and valid odds of every AXI channel), response interleaving and DRBG stalls are drawn again for each phase.

Faults are drawn per job and per phase:

- SLVERR or DECERR on a 16-byte range of a job's input or output buffer,
- a one-shot SLVERR or DECERR on a descriptor fetch or a record write, which halts the queue, after which the script waits for ``Q_STATUS.HALTED`` and restarts the queue from ``Q_CPL_INDEX``. A fault on a fetch that returns after a disable of its queue is discarded and halts nothing, so when no halt comes within the wait (300,000 cycles in the wide seeds, 3,000,000 in the others) the testbench goes on and leaves the missing halt to the checker,
- invalid descriptors, KeyGen and Decaps naming a slot of another queue or of no queue, Decaps from an empty slot, an ek with a coefficient of 3329 or more, a dk whose stored H(ek) is changed, and a ciphertext with one flipped bit,
- a queue disabled through ``Q_CTRL`` or ``P_FORCE_DISABLE`` while one of its jobs runs, sometimes with the DRBG silent, until its ``BUSY`` falls, and then enabled again,
- a slot bound again to its queue, unbound, or bound to another queue and back, while a KeyGen to it or a Decaps from it runs.

The wide seeds (``random_wide_N``) are drawn from a stream of their own, so the seeds ``random_N`` keep their runs, and they add the following:

- a random ``Q_IRQ_ENABLE`` on every queue, changed during the run, with ``Q_IRQ_STATUS`` cleared and read at random times,
- halts of queues that own a key slot. Such a queue posts a KeyGen to its slot and a Decaps from it in the phase, and the fault most often falls on the record of one of them or on the fetch of the descriptor after it, so that the halt drops a KeyGen that has committed or meets a slot job in flight. The restart runs the dropped jobs again,
- in most phases, one halting queue that is also disabled,
- a Decaps from every owned slot after the last phase, which checks the slot's last contents,
- an engine reset of 1, 5 or 16 cycles while new jobs of two to six queues run, after which the base, ring, control, index, status and interrupt registers of every queue, every weight, ``P_QUANTUM``, ``P_FORCE_DISABLE`` and every ``P_SLOT_INFO`` are read from the first cycle after the reset, and a second run of two phases starts, with its rings and buffers elsewhere in memory.

Checks
~~~~~~

The checker runs the model on the plan and the trace. It checks:

- every record of every queue (address, index, tag, phase, status, ring order and reserved bits), with ``CYCLES`` zero exactly for a refused descriptor and otherwise no shorter than the span of the job's own transfers and no longer than the time from its fetch to its record,
- every output byte of a job that ends with ``OK`` against the model, that a job whose status forbids output writes none, and that a refused job neither reads nor writes its buffers,
- that every read and write of a job context falls in one job's buffers and carries that job's queue in ``AxUSER``, and that a job uses one context's ID,
- the DRBG words of every KeyGen and Encaps, which must form one unbroken run taken between the job's fetch and its record, with no word used twice, and with no more words left over than the jobs that failed may have taken,
- that a disabled queue starts no job and fetches no descriptor, apart from a fetch in progress at the disable, that a descriptor whose fetch returned after a disable is not dispatched and is the next one fetched once the queue is enabled again, and that an aborted job's record is issued within the specification's 2,000 cycles of the latest of the disable, the job's last AXI response and the previous record of its queue,
- that an error on a descriptor fetch halts the queue when the fetch returned while the queue ran, and not when it returned after a disable, and the halt code and index of each halt against the records written,
- the register reads, which are ``Q_CPL_INDEX``, ``P_SLOT_INFO`` and ``P_WEIGHT`` during the run, and every queue's ``Q_HEAD``, ``Q_CPL_INDEX``, ``Q_DOORBELL``, ``Q_STATUS`` and ``Q_IRQ_STATUS`` and every slot's ``P_SLOT_INFO`` at the end.

A slot's contents are followed through every bind and commit, and each Decaps from the slot checks them by its K. A run of a KeyGen to a slot that a halt drops after it wrote its whole ek has that ek checked against the model from its own DRBG run, and its seed may have been committed.

The ``irq`` line of every queue is checked in every cycle against the OR of ``IRQ_STATUS`` and ``IRQ_ENABLE``, which the checker builds from the records written with OKAY, the halts and the writes of the two registers. Every read of them is checked against the same model. An event may reach the line up to 8 cycles after its write response, or after the first ``Q_STATUS`` read that shows a halt, and events that fall within 8 cycles of each other are taken in every order. Between such windows the line must hold one level that the model allows.

A run with an engine reset is checked as two runs. Records written before the reset are checked as in any run, and jobs without one are taken as lost with the reset. After it, every register read before the first write must hold its reset value, and every slot must read unbound and empty.

Where the specification leaves the outcome free, the checker accepts each allowed outcome and checks the data against the one seen.

.. list-table::
   :header-rows: 1

   * - Case
     - Accepted
   * - Order of the two jobs' DRBG runs
     - any order, with each job's run found from its outputs
   * - Disable meeting a job's end
     - ``OK`` or ``ABORTED`` when the job's last write response comes between 32 cycles before the disable is offered and 32 cycles after its response, otherwise only the status that the order gives
   * - Descriptor fetch of a disabled queue
     - a fetch in progress at the disable, while a read slot has been free for no more than 32 cycles in all since the disable's response (cycles with all eight reads outstanding are not counted)
   * - Error on a descriptor fetch meeting a disable
     - a halt or a discarded fetch when the fetch address was accepted before the disable's response and its last data beat came after the disable was offered, otherwise a halt when the last beat came first and a discarded fetch when the address came after the response
   * - Bind or unbind against a job's slot check, its Decaps slot read or its KeyGen commit
     - every order of the bind and the job's steps that their times allow, with the job refused (``CYCLES`` zero) or dispatched, and the slot's contents after it as that order leaves them
   * - Jobs of a queue that halts
     - any of the jobs in flight may complete before the halt, whatever the cycle of its last AXI response, and the halt index must equal the records written
   * - Outputs of a job that ends with ``BUS_ERROR`` or ``ABORTED``
     - any bytes within its own output buffers
   * - KeyGen to a slot dropped by a halt after it wrote its whole ek
     - its seed in the slot or not
   * - ``IRQ_STATUS`` events within 8 cycles of each other
     - every order, with a set and a clear of one bit in the same cycle leaving it set

Functional cover
~~~~~~~~~~~~~~~~

The checker counts the cover points below and writes them to ``funcover.txt`` in the test's folder. ``make coverage`` merges the points of the random tests that pass in it and fails when one is never reached.

.. list-table::
   :header-rows: 1

   * - Points
     - Reached when
   * - operation, parameter set, key source and context (30)
     - a job completes with ``OK`` in that context, taken from its AXI ID
   * - status code (8)
     - a record carries it
   * - SLVERR and DECERR at the input read, output write, descriptor fetch and record write (8)
     - the response is seen at that site
   * - pair of operations in context 0 and context 1 (9)
     - the two contexts' jobs overlap, from their first transfer or DRBG word to their last transfer

Seeds and run time
~~~~~~~~~~~~~~~~~~

``make test`` runs ten seeds of ``random_N``: four seeds and seed 23 at the default build, and one seed at each end of the parameter ranges (``NUM_QUEUES`` 4 and 32, ``NUM_KEY_SLOTS`` 16 and 128, ``AXI_DATA_WIDTH`` 64), and ``dpq_dsa_top`` at its default and with ``AXI_DATA_WIDTH`` 64. Together they reach every functional cover point. It also runs seven wide seeds, two at the default build and one at each end of the parameter ranges. ``make regress``, which CI does not run, runs the seeds of ``dv/tests/regress_tests.txt``: 42 of ``random_N``, 32 at the default build and two at each end of the parameter ranges, and 30 wide seeds, 20 at the default build and two at each end of the ranges. Its ``REGRESS_JOBS`` sets how many run at once (8 unless given).

On the released tree ``make regress REGRESS_JOBS=2`` ran all 72 seeds, and every seed passed (17 min 44 s, beside other jobs). The ten seeds of ``random_N`` and the seven wide seeds of ``make test`` passed in the same tree's ``make ci`` run. The wide seeds first found failures in the verification code only. Assertions of the design's checkers failed at a reset of one cycle, because the checkers judged the edge by ``rst_n`` after it, and they now use the sampled reset. The testbench and the trace checker expected a halt from a fetch error that returned after a force-disable (``top.random_wide_7_w64``), which the Errors section of the specification discards, and the checker allowed a fetch in progress at a disable 32 cycles in all, where all eight reads had been outstanding for most of them (``top.random_wide_27``).

Performance runs
----------------

``make perf`` runs the long measurements of the whole engine, outside ``make ci``. The tests are listed in ``dv/tests/perf_tests.txt`` and are ordinary top-level tests of ``dv/tb/tb_top.sv``. Every record is checked against the model, and so is every output, at the moment its job's record is written. The target runs two tests at a time with one simulator thread each, and a failing test that is named in the known-issues list does not fail it.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Result
     - Run time
   * - ``perf.fairness``
     - 16 queues with weights 1 to 8 twice, each posted 1.5 times its weighted share of 3,200 jobs plus 8, in turn KeyGen, Encaps and Decaps at all three parameter sets with the key in memory and in a slot, 100-cycle memory
     - worst window error 15.32% (weight 1), 6.12% (2), 4.63% (3), 3.34% (4), 2.99% (5), 2.58% (6), 2.25% (7) and 1.76% (8), over 3,200 records and 2,201 windows, against 5%
     - 174 s, for 16.5 million cycles
   * - ``perf.throughput_sustained``
     - 320 ML-KEM-768 Encaps, 20 in each of the 16 queues, all posted at once, 100-cycle memory
     - 4,119 cycles a job, the mean spacing of the records after the first, against one per 5,500
     - 39 s, for 1.3 million cycles

The run times were measured on this machine's shared cores, whose load varied between the runs, with each test run alone and with one simulator thread as ``make perf`` runs it. They include generating the cases and building the testbench. The fairness result was measured again after the refusal charge, by ``make perf`` on a loaded machine, where the test took 1,007 s, and the run times are those of the earlier runs. With both job contexts busy, the simulator ran the engine at about 95,000 cycles a second in ``perf.fairness``, so its 3,200 records took about three minutes.

The fairness test computes the error of the Scheduling section of the specification. The records are taken in the order their write responses reach the engine, and for every window of 1,000 consecutive records among the first 3,200 the share of each queue's ``CYCLES`` is compared with its weight over the sum of all 16 weights. The test prints each weight's worst error over its two queues and all windows, and fails when one is above 5%. All 16 queues count as backlogged throughout every window, because every doorbell is written before the first record and the test fails when any queue's last descriptor has been fetched before the last record measured.

Every DRBG run of the fairness and throughput tests takes the same words, so every KeyGen has d equal to z, every slot holds the same seed, and every job's outputs are known whatever the order of the runs. Each queue of the fairness test writes its outputs into four sets of buffers in turn. The testbench checks a job's outputs when its record is written and then fills them with the fill pattern again, so that a later job of the same buffers cannot pass on old contents. A queue has at most two jobs dispatched and not completed, so no later job writes those buffers before the check.

ML-DSA signing engine
---------------------

Model
~~~~~

``dv/model/mldsa.py`` holds FIPS 204 KeyGen_internal (for test keys), skEncode and skDecode, Sign_internal with a trace of the checks that reject each iteration, Verify_internal, and the message formatting of the ``PURE`` mode. ``dv/model/dsa_engine.py`` holds the engine of the specification: the configuration rules in their order, the buffers and bus words read, the outcomes with their detail, ``ITERATIONS`` and sigma. A test of the model parses ``rtl/dpq_dsa_pkg.sv``, so the model's codes, offsets and limits cannot drift from the package. The model's own tests (``dv/model/test_mldsa.py``) check SHAKE against hashlib, ring products through the model's NTT against a NumPy schoolbook negacyclic convolution modulo 8380417, encoding round trips, and that Verify accepts the model's signatures and refuses altered ones. ``dv/model/test_mldsa_crosscheck.py`` checks the model against the ``openssl`` command (OpenSSL 3.5) at all three parameter sets: keys from a seed, deterministic and hedged signatures byte for byte with and without a context string, the ``RAW`` and mu inputs, and verification in both directions. They run in ``make test`` as part of ``model.pytest``.

``dv/model/dsa_search.py`` wrote ``dv/tests/cases/mldsa_cases.json``: for each parameter set a key and message accepted at the first iteration, the case with the most iterations among the messages searched, a first iteration rejected by each check alone where that exists, and cases beyond a loop limit of 2 and 3. The search bounds are in the file. The known-issues list says which cases could not be found.

Unit tests
~~~~~~~~~~

==================== =========================================================================================================
Test                 What it checks
==================== =========================================================================================================
``unit.dsa_poly``    NTT, inverse NTT, multiply, multiply-add, add and subtract against a NumPy schoolbook convolution and a direct evaluation of the NTT, with extreme coefficients, back-to-back commands, abort and a reset in mid-transform, on a scratchpad model that flags a bank-pair conflict
``unit.dsa_spad``    the polynomial unit's access groups at full rate while the sampler writes and the codec reads, against a reference memory, with the polynomial unit never stalled, the scrub, resets in traffic and random traffic
``unit.dsa_sampler`` RejNTTPoly, ExpandMask and SampleInBall behind the real Keccak unit against an implementation of FIPS 204 in the generator and hashlib, back-to-back matrix entries with a late drain, a crafted stream for the SampleInBall shortfall, abort and reset
``unit.dsa_codec``   every codec operation at the three parameter sets against an implementation of FIPS 204 in the generator, an out-of-range eta value at every position, the norm bounds on both sides, hint counts of omega and omega + 1, constant cycle counts, abort and reset
``unit.dsa_regs``    every register, rule and configuration boundary, refused writes while busy, the meetings of the specification, reset in traffic and an access in the first cycle after it
``unit.dsa_dma``     read segments at every offset and many lengths, prefixes, 4 KB crossings, the top of the address space, sigma writes of the three sizes, errors in every phase and under random read and write latencies with no address after the cycle of an error response, write data ahead of its address, abort and reset, at both bus widths, with the read rate of a 65,536-byte segment
``unit.dsa_seq``     the sequencer with the real Keccak unit and behavioural models of the other units: the three parameter sets and modes, a reject by each check, ``SK_INVALID``, ``LOOP_LIMIT``, abort, read and write errors, ``CONFIG_ERROR`` and a reset in mid-job
==================== =========================================================================================================

Top-level tests
~~~~~~~~~~~~~~~

``dv/tests/dsa_top_tests.txt`` lists 60 tests, run as ``dsa.NAME`` in ``tb_dsa_top`` (``dv/tb_dsa/``) with the cases that ``dv/tb_dsa/cases.py`` writes from the model. The testbench has an AXI4 memory with a 100-cycle latency, random ready stalls and error injection at a chosen read site or on sigma writes, a checker of the AXI rules (bursts, 4 KB, eight reads outstanding, ``AxUSER``, every input word read once, every sigma byte written once with exactly its strobes, nothing outside sigma written), a register driver that lands an access in a chosen cycle, a DRBG model with stalls and a cycle watchdog. Every bound checker of ``rtl/dpq_dsa_chk.f`` and the proofs' checkers run in every test. Each sigma is compared byte for byte with the model, and with ``--verify`` the model's Verify checks the sigma found in memory.

The tests sign at the three parameter sets in the three modes, hedged and deterministic, with ctx of 0, 1 and 255 bytes, messages of 0 and 65,536 bytes, absorbed totals of 0, 1, 134 and 135 modulo 136 in ``PURE`` and ``RAW`` modes, messages at odd addresses and across 4 KB pages, and buffers ending at 2^40 and one byte past it. They inject ``SLVERR`` and ``DECERR`` at every read site and on sigma writes, and again under read latencies of 1 to 300 cycles with ARREADY about half the time and write latencies of 1 to 12 with AWREADY at 50% to 100% (``dsa.bus_error_read_*``, ``dsa.bus_error_write_*``), where no address may follow the cycle of the error response. They write sigma with AWREADY at 2% and WREADY always high, so that a burst's data goes ahead of its address (``dsa.sigma_w_early``), and test each configuration rule, an out-of-range s1 or s2 coefficient, refused ``LOOP_LIMIT`` writes, the ``LOOP_LIMIT`` outcome in a build with ``MIN_LOOP_LIMIT`` of 2, ``START`` during a job and in the cycles around a status, job register writes during a job, a read and a write of one register in one cycle and an ``IRQ_STATUS`` clear meeting its set, ``ABORT`` and reset in the setup, the loop, the sigma write and the final scrub, each followed by a job that must sign, an access in the first cycle after each reset, a run from the simulator's random initial state, both bus widths and seven seeds of a constrained-random test (parameter sets, modes, lengths, alignments, AXI and DRBG timing, errors, aborts and resets, every outcome checked against the model).

``dsa.ct44``, ``dsa.ct65`` and ``dsa.ct87`` check constant time at the ports. Each signs with keys that share rho (one from KeyGen and one with its other secrets changed), with the cases whose first iteration each check rejects alone, and with keys of other rho, and requires ``CYCLES`` to be a fixed setup part plus ``ITERATIONS`` times one per-iteration count for every job of one rho, with the fixed part equal across rho. They print the setup and per-iteration counts against the plan's budgets, which the README gives.

Mutants
~~~~~~~

The ML-DSA engine's own 30 mutants are rows m32 to m61 of ``dv/mutants/table.csv``, drawn at one commit by ``draw.py --block dsa`` across its units, 15 on control lines and 15 on datapath lines, and committed before any was run. ``make mutants`` runs them with the ML-KEM rows, each against its test, which is the unit test of its unit or, for rows that only the whole engine reaches, an ML-DSA top-level test.

Row m51 left the table because its fault, a constant index past the end of an array, does not build, and a later draw from the ML-DSA units added m62. Of the 30 rows, 21 are killed by their tests, 7 are proved equivalent by eqy and 2 are waived, measured by ``make mutants`` runs of the ML-DSA rows on the final tree (``make mutants UNITS="dsa_regs dsa_dma dsa_seq dsa_sampler dsa_poly dsa_codec"`` and the rows changed after it by their ids).

- Killed: m33, m35 to m40, m42 to m49, m52, m55 to m58 by the unit test of their unit, and m32 by ``dsa.sign65_pure``. The sequencer's unit test does not catch m32, a wrong walk of the matrix samples, because its behavioural units ignore slot numbers.
- Proved equivalent: m50 and m61 (a loop one step past the end of an array, whose extra step writes nothing), m60 (the same in the polynomial unit's inverse-NTT writes), m53 and m54 (reset values of the sampler's pop count and REJ_NTT bit, overwritten before any use), m34 (the seed reader's suffix bit) and m62 (an all-ones term that Decompose adds only to values whose quotient it cannot change, for every 23-bit input). Each configuration in ``dv/mutants/eqy/`` gives its method in its first line. The proofs of m53 and m54 match the registers around the mutated one and leave it free, and that of m53 compares the write port's quad only while its ``valid`` is high.
- Waived, with the reasons in the table: m41 (the seed reader's active bit after reset or a clear, equivalent by reasoning at the sequencer's ports, where an eqy proof of the whole sequencer crashed Yosys) and m59 (the codec's hint row ends after reset, which only a ``PACK_HINT`` before any ``HINT`` would show, and the sequencer never issues one).

