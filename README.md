# Dorchester-PQC

Dorchester-PQC 1.0 is an ML-KEM engine for a data-processing unit. It runs FIPS 203 KeyGen, Encaps and Decaps at ML-KEM-512, -768 and -1024 for up to 32 software queues (16 in the default build) that share one engine, two jobs at a time. Each queue has its own descriptor ring in memory, its own register page and interrupt line, and its own share of the engine by weighted deficit round-robin. Keys can stay on chip in key slots bound to a queue.

```
             AXI4-Lite                                       AXI4 manager (128-bit, 40-bit address)
                 |                                                 ^              ^
          +------+------+      +-----------+   descriptors  +------+------+ +-----+------+
          |  registers  |----->| scheduler |<---------------|  DMA read   | |  DMA write |<-- records
          +------+------+      +-----+-----+                +------+------+ +-----^------+      |
                 |                   | jobs                        |              |        +---+---+
          +------+------+      +-----v-----------------------------v--------------+----+   |  cpl  |
          |  key store  |<---->|  protocol sequencer: two contexts, seed registers,    |-->+-------+
          +-------------+      |  microcode, scoreboard, stream routing                |<-- DRBG
                               +---+-----------+-------------+-------------+-----------+
                                   |           |             |             |
                              +----v---+  +----v----+  +-----v-----+  +----v----+
                              | Keccak |->| sampler |  | poly unit |  |  codec  |
                              +--------+  +----+----+  +-----+-----+  +----+----+
                                               |             |             |
                                          +----v-------------v-------------v----+
                                          | scratchpad: 2 partitions x 8 banks  |
                                          +-------------------------------------+
```

## Features

- ML-KEM KeyGen, Encaps and Decaps at all three parameter sets, with the input checks of FIPS 203, section 7, implicit rejection and a constant-time ciphertext compare.
- Two jobs in flight on two job contexts. One job's matrix sampling runs while the other's NTTs do.
- Keccak-f[1600] at one round a cycle with streaming absorb and squeeze, SampleNTT at four candidates a cycle, CBD, four pipelined butterflies with modular reduction coded in logic, and a codec for every d of FIPS 203.
- 64 key slots (16 to 128) holding d||z, bound to a queue by a privileged register page, with bind generations.
- Descriptor rings with ring-ordered completion records, per-queue error containment, halt and restart, fence, and a level interrupt per queue.
- Weighted deficit round-robin charged in engine cycles.

The interface is specified in [doc/interface.rst](doc/interface.rst), the unit boundaries in [doc/units.rst](doc/units.rst), the review of the plan in [doc/design_review.rst](doc/design_review.rst), and what is open in [doc/known_issues.rst](doc/known_issues.rst). The register header for software is [include/dpq_regs.h](include/dpq_regs.h).

## Build and test

The test command is

```
make ci
```

which `.ci/run` calls after installing what the tests import. It runs these targets in turn, and each can be run alone:

| target | what it runs |
| --- | --- |
| `make lint` | Verilator and slang on the shipped build and on the ends of each parameter range, and a check that every SystemVerilog file is as Verible's formatter writes it |
| `make elab` | synthesis lint of the whole design: no latch, combinational loop, undriven or multiply driven net |
| `make test` | the model's own tests, every unit testbench and every top-level test, ending with a line `N passed, N failed` |
| `make coverage` | the same testbenches in Verilator, with line and branch coverage of the RTL against 90% |
| `make formal` | the SymbiYosys proofs at four queues |
| `make mutants` | the 30 planted faults of `dv/mutants/table.csv`, each run against its test on a copy |

[doc/verification.rst](doc/verification.rst) describes the coverage, the proofs, the mutants and the constrained-random test. `make regress`, outside CI, runs more seeds of the random test, and `make perf`, also outside CI, runs the long measurements of the whole engine (fairness and sustained throughput), which that page describes too.

`make synth` synthesizes the default build at the slow corner, and `make gate` runs its netlist from unknown values through the top-level test `encaps768` and a reset check. `make pnr`, which runs outside the per-landing CI, lays the design out unit by unit. The whole design is past the 40,000 cells that one layout run may take, so each unit goes through synthesis, placement and routing alone, as the top with its interface ports as pins, at 533 MHz at the slow and fast corners, from one configuration and one constraints file, and each routed netlist is checked for equivalence with its RTL. The units are the codec (`dpq_codec`), key store (`dpq_keystore`), sampler (`dpq_sampler`), register file (`dpq_regs`), completion unit (`dpq_cpl`), Keccak unit (`dpq_keccak`), polynomial unit (`dpq_poly`), DMA read and write engines (`dpq_dma_rd`, `dpq_dma_wr`), scheduler (`dpq_sched`) and scratchpad (`dpq_spad`). The sequencer is past the limit too, so its context (`dpq_seq_ctx`), seed store (`dpq_seed`), stream router (`dpq_seq_route`) and issue logic (`dpq_seq_issue`) go through in its place. The wiring between the units, in `dpq_top` and `dpq_seq`, is synthesized by `make synth` but not laid out. [doc/implementation.rst](doc/implementation.rst) gives the settings and the results. The tools behind each target and their versions are listed in [tools/README.rst](tools/README.rst).

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | the design, its bound checkers (`*_chk.sv`), the macro models and the file lists `dpq_top.f` and `dpq_chk.f` |
| `dv/model/` | the Python reference model written from FIPS 203 and the specification |
| `dv/unit/` | unit testbenches |
| `dv/tb/` | the top-level testbench, with the tests listed in `dv/tests/top_tests.txt` |
| `dv/tests/cases/` | test inputs the project generates, with their generators |
| `syn/` | the timing constraints and layout settings of every unit, with the hand macro placements of the scratchpad and the DMA read engine |
| `tools/` | the scripts that call the simulator and synthesis |

## Measured results

Every figure below was measured on the released tree by the target it names: `make ci` (lint, elab, test, coverage, formal and mutants, 37 minutes on a clean clone), `make perf`, `make synth`, `make gate`, `make pnr` and `make regress`, all of which passed, apart from the tests of known misses that the known-issues list names. Latency and constant-time counts are on an idle engine with a 100-cycle memory model, from the descriptor fetch to the completion record.

| figure | measured | target | measured by |
| --- | --- | --- | --- |
| ML-KEM-768 Encaps latency | 5,132 cycles | 8,000 | `make test` (`top.latency_encaps768`) |
| ML-KEM-768 Decaps latency, key in memory | 7,743 cycles | 11,000 | `make test` (`top.latency_decaps768`) |
| ML-KEM-768 Decaps latency, key in a slot | 10,647 cycles | 11,000 | `make test` (`top.latency_decaps768_slot`) |
| sustained ML-KEM-768 Encaps, all queues backlogged | 4,121 cycles a job | 5,500 | `make test` (`top.throughput_encaps768`) |
| sustained ML-KEM-768 Encaps, all queues backlogged, 320 jobs, spacing of records after the first | 4,119 cycles a job | 5,500 | `make perf` (`perf.throughput_sustained`) |
| synthesis of the default build at 533 MHz, slow corner | 193,585 cells, 36 macros, 44 ps of slack by the synthesis estimate of the layout | met | `make synth` |
| synthesized netlist of the default build, started from unknown values | passes `encaps768` (5,668 cycles) and leaves reset with every control output and register read known | passes | `make gate` |
| layout of the units at 533 MHz, slow and fast corners ([doc/implementation.rst](doc/implementation.rst)) | 15 of 15 units with every net routed, no router violation, no negative setup or hold slack at either corner and the routed netlist proved equal to the RTL | every unit routed, clean, met and proved equal | `make pnr` |
| fairness, 16 backlogged queues, weights 1 to 8, worst error over every window of 1,000 records | 14.9% (weight 1), 7.7% (2), 4.7% (3), 3.9% to 2.2% (4 to 8), measured at the scheduler with modelled job lengths | 5% | `make test` (`unit.fairness`) |
| fairness of the whole engine, 16 backlogged queues, weights 1 to 8, every operation, parameter set and key source, worst error over every window of 1,000 records, 3,200 records | 13.28% (weight 1), 6.37% (2), 4.25% (3), 3.22% to 1.85% (4 to 8) | 5% | `make perf` (`perf.fairness`) |
| start bound, equal weights: jobs of one other queue before a newly active queue's head | at most 1, also for a newcomer in debt | at most 1 | `make test` (`top.start_bound`, `top.start_bound_debt`, `unit.sched`), `make formal` (`sched_start`) |
| Decaps cycle count, valid against tampered ciphertext | equal at ML-KEM-768 (key in memory and in a slot) and ML-KEM-1024 (key in a slot), measured at the sequencer | equal | `make test` (`unit.seq`) |
| Decaps cycle count at the ports, valid against tampered ciphertexts and other secret inputs | equal at all three parameter sets, key in memory and in a slot (table below) | equal | `make test` (`top.ct_decaps`, `top.ct_decaps_slot`) |
| line and branch coverage of the RTL | 99.2% of lines, 98.5% of branches | 90% | `make coverage` |
| mutants | 24 killed, 4 proved equivalent, 2 waived, none surviving | no survivor beyond two waivers | `make mutants` |

Cycle counts at the ports, from the descriptor fetch to the completion record, with jobs run one at a time. The secret inputs are changed with the matrix seed rho fixed, and in the KeyGen and Encaps rows rho is also changed to seeds whose matrices take the same SHAKE128 blocks entry by entry. Every count of a row and parameter set was equal.

| job | secret inputs compared | ML-KEM-512 | ML-KEM-768 | ML-KEM-1024 | measured by |
| --- | --- | --- | --- | --- | --- |
| KeyGen, key to memory | three z with one d, and two more d of other rho | 2,910 | 4,587 | 6,483 | `make test` (`top.ct_keygen`) |
| KeyGen, key to a slot | two z with one d | 2,595 | 4,115 | 5,855 | `make test` (`top.ct_decaps_slot`) |
| Encaps | four m with one ek | 3,471 | 5,132 | 7,048 | `make test` (`top.ct_encaps`) |
| Encaps | one m with the ek of the three d of the KeyGen row | 3,471 | 5,132 | 7,048 | `make test` (`top.ct_encaps_ek`) |
| Decaps, key in memory | valid c, one bit flipped in the first, a middle and the last byte, another valid c, dk with another z, dk with another s and z | 5,411 | 7,743 | 10,339 | `make test` (`top.ct_decaps`) |
| Decaps, key in a slot | valid c, the three flipped c and another valid c, then the valid and the three flipped c after a KeyGen with another z | 7,029 | 10,647 | 15,159 | `make test` (`top.ct_decaps_slot`) |

The fairness target is missed for weights 1 and 2. This, and everything else still open, are listed in [doc/known_issues.rst](doc/known_issues.rst).
