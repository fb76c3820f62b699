# Dorchester-PQC

Dorchester-PQC is post-quantum crypto IP for a data-processing unit, in two blocks that can each be used alone:

- the ML-KEM engine 1.0, which runs FIPS 203 KeyGen, Encaps and Decaps at ML-KEM-512, -768 and -1024 for up to 32 software queues (16 in the default build) that share one engine, two jobs at a time. Each queue has its own descriptor ring in memory, its own register page and interrupt line, and its own share of the engine by weighted deficit round-robin. Keys can stay on chip in key slots bound to a queue.
- the ML-DSA signing engine, which runs FIPS 204 ML-DSA.Sign at ML-DSA-44, -65 and -87, one job at a time, with its rejection loop in hardware. It has its own register page, AXI4 manager and DRBG port, and shares only leaf modules (the Keccak unit and the RAM wrappers) with the ML-KEM engine.

## ML-KEM engine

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

- ML-KEM KeyGen, Encaps and Decaps at all three parameter sets, with the input checks of FIPS 203, section 7, implicit rejection and a constant-time ciphertext compare.
- Two jobs in flight on two job contexts. One job's matrix sampling runs while the other's NTTs do.
- Keccak-f[1600] at one round a cycle with streaming absorb and squeeze, SampleNTT at four candidates a cycle, CBD, four pipelined butterflies with modular reduction coded in logic, and a codec for every d of FIPS 203.
- 64 key slots (16 to 128) holding d||z, bound to a queue by a privileged register page, with bind generations.
- Descriptor rings with ring-ordered completion records, per-queue error containment, halt and restart, fence, and a level interrupt per queue.
- Weighted deficit round-robin charged in engine cycles, with a fixed charge for grants that start no job and a first-job pass that never outweighs a heavier queue.

Its interface is specified in [doc/interface.rst](doc/interface.rst), and its register header is [include/dpq_regs.h](include/dpq_regs.h).

## ML-DSA signing engine

```
        AXI4-Lite                                  AXI4 manager (128 or 64-bit, 40-bit address)
            |                                                   ^
     +------+------+                                 +----------+-----------+
     |  registers  |                                 |  DMA: reads with a   |
     +------+------+                                 |  byte packer, sigma  |
            | job, status                            |  write               |
     +------v----------------------------------------+----------+-----------+
     |  sequencer: microcode, scoreboard, seed registers, stream routing,   |<-- DRBG
     |  kappa, one accept-or-reject decision per iteration, scrub           |
     +---+---------------+------------------+------------------+-----------+
         |               |                  |                  |
     +---v----+     +----v----+       +-----v-----+       +----v----+
     | Keccak |---->| sampler |       | poly unit |       |  codec  |
     +--------+     +----+----+       +-----+-----+       +----+----+
                         |                  |                  |
                    +----v------------------v------------------v----+
                    | scratchpad: 48 slots, 4 bank pairs, quad words |
                    +------------------------------------------------+
```

- ML-DSA.Sign_internal at all three parameter sets, hedged (rnd from the DRBG port) or deterministic, with the message in `PURE` mode (the engine forms 0 || len(ctx) || ctx || M), in `RAW` mode (M' as given, for example for HashML-DSA) or as a given mu.
- A rejection loop whose iterations take the same cycle count whatever the secret data and whichever check rejects, with one decision at the end of each iteration. Sigma is written only after an accepting iteration, and the scratchpad and seed registers are scrubbed before every status.
- Four pipelined butterflies modulo 8380417 with the reduction coded in logic, a constant-geometry NTT whose layers follow each other without a drain, RejNTTPoly at a Keccak beat a cycle, ExpandMask, SampleInBall on a fixed two SHAKE256 blocks, and a codec with the eta check, w1Encode, Decompose by constant multiplications, the norm checks, MakeHint and the sigma packing.
- A DMA that reads buffers at any byte address and length with up to eight 128-byte reads in flight, `STREAM_ID` on every transfer, and bus error, abort and reset handling specified down to the cycle where requests meet.

Its interface is specified in [doc/dsa_interface.rst](doc/dsa_interface.rst), and its register header is [include/dpq_dsa_regs.h](include/dpq_dsa_regs.h).

The unit boundaries of both blocks are in [doc/units.rst](doc/units.rst), the reviews of their plans and changes in [doc/design_review.rst](doc/design_review.rst), and what is open in [doc/known_issues.rst](doc/known_issues.rst).

## Build and test

The test command is

```
make ci
```

which `.ci/run` calls after installing what the tests import. It runs `make lint` and `make elab`, then `make test`, `make coverage` and `make mutants` in turn beside `make formal`. Each target can be run alone:

| target | what it runs |
| --- | --- |
| `make lint` | Verilator and slang on each block's shipped build and on the ends of its parameter ranges, and a check that every SystemVerilog file is as Verible's formatter writes it |
| `make elab` | synthesis lint of each block: no latch, combinational loop, undriven or multiply driven net |
| `make test` | the models' own tests, every unit testbench and every top-level test of both blocks, ending with a line `N passed, N failed` |
| `make coverage` | the same testbenches in Verilator, with line and branch coverage of the RTL against 90% |
| `make formal` | the SymbiYosys proofs |
| `make mutants` | the planted faults of `dv/mutants/table.csv` (30 for each block), each run against its test on a copy |

[doc/verification.rst](doc/verification.rst) describes the coverage, the proofs, the mutants and the constrained-random tests. `make regress`, outside CI, runs more seeds of the ML-KEM random test, and `make perf`, also outside CI, runs the long measurements of the ML-KEM engine (fairness and sustained throughput).

`make synth` synthesizes the ML-KEM engine's default build at the slow corner, and `make synth-dsa` the ML-DSA engine's. Each fails when the synthesis estimate of the layout misses the 533 MHz clock. `make gate` runs the ML-KEM netlist from unknown values through the top-level test `encaps768` and a reset check. `make pnr`, which runs outside the per-landing CI, lays the ML-KEM engine out unit by unit. Its whole design is past the 40,000 cells that one layout run may take, so each unit goes through synthesis, placement and routing alone, as the top with its interface ports as pins, at 533 MHz at the slow and fast corners, from one configuration and one constraints file, and each routed netlist is checked for equivalence with its RTL. The units are the codec (`dpq_codec`), key store (`dpq_keystore`), sampler (`dpq_sampler`), register file (`dpq_regs`), completion unit (`dpq_cpl`), Keccak unit (`dpq_keccak`), polynomial unit (`dpq_poly`), DMA read and write engines (`dpq_dma_rd`, `dpq_dma_wr`), scheduler (`dpq_sched`) and scratchpad (`dpq_spad`). The sequencer is past the limit too, so its context (`dpq_seq_ctx`), seed store (`dpq_seed`), stream router (`dpq_seq_route`) and issue logic (`dpq_seq_issue`) go through in its place. The ML-DSA engine is not laid out yet. [doc/implementation.rst](doc/implementation.rst) gives the settings and the results. The tools behind each target and their versions are listed in [tools/README.rst](tools/README.rst).

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | both designs (`dpq_*` and `dpq_dsa_*`), their bound checkers (`*_chk.sv`), the macro models and the file lists `dpq_top.f`, `dpq_chk.f`, `dpq_dsa_top.f` and `dpq_dsa_chk.f` |
| `dv/model/` | the Python reference models, written from FIPS 203 and FIPS 204 and the specifications |
| `dv/unit/` | unit testbenches (`dsa_*` for the ML-DSA units) |
| `dv/tb/`, `dv/tb_dsa/` | the top-level testbenches, with the tests listed in `dv/tests/top_tests.txt` and `dv/tests/dsa_top_tests.txt` |
| `dv/tests/cases/` | test inputs the project generates, with their generators |
| `dv/formal/`, `dv/mutants/` | the proofs and the mutant table |
| `syn/` | the timing constraints and layout settings of every unit, with the hand macro placements of the scratchpad and the DMA read engine |
| `tools/` | the scripts that call the simulator and synthesis |

## Measured results

Every figure below names the target that measured it. The `make test`, `make coverage`, `make formal` and `make mutants` figures are from one run of `.ci/run` (`make ci`) on a clean clone of the final tree with an empty home folder, which passed in 25 minutes: lint, elab, `make test` (170 tests, with `unit.fairness` failing as listed), `make coverage`, `make formal` (12 of 12 proofs) and `make mutants` (all 60 rows). `make synth`, `make synth-dsa` and `make gate` were run on the final RTL, the synthesis targets with the script that fails when the estimate misses the clock. `make pnr-dpq_cpl` was run after the completion unit's last change (a queue kept pending in the cycle of its halt request), `make pnr-dpq_sched` after the scheduler's last change, and the other rows of `make pnr` are from the release run on RTL that has not changed since. `make perf` was run after the scheduler's last change and not again after the completion unit's, which acts only in the cycle after a failed record write. These targets passed, apart from the tests of known misses that the known-issues list names. Counts are with a 100-cycle memory model. For the ML-KEM engine they are on an idle engine, from the cycle in which the read address of the descriptor fetch is taken to the cycle in which the write response of its completion record is taken, and for the ML-DSA engine from the `START` write to the status.

### ML-KEM engine

| figure | measured | target | measured by |
| --- | --- | --- | --- |
| ML-KEM-768 Encaps latency | 5,132 cycles | 8,000 | `make test` (`top.latency_encaps768`) |
| ML-KEM-768 Decaps latency, key in memory | 7,743 cycles | 11,000 | `make test` (`top.latency_decaps768`) |
| ML-KEM-768 Decaps latency, key in a slot | 10,647 cycles | 11,000 | `make test` (`top.latency_decaps768_slot`) |
| sustained ML-KEM-768 Encaps, all queues backlogged | 4,121 cycles a job | 5,500 | `make test` (`top.throughput_encaps768`) |
| sustained ML-KEM-768 Encaps, all queues backlogged, 320 jobs, spacing of records after the first | 4,119 cycles a job | 5,500 | `make perf` (`perf.throughput_sustained`) |
| synthesis of the default build at 533 MHz, slow corner | 193,729 cells, 36 macros, 11 ps of slack by the synthesis estimate of the layout | met | `make synth` |
| synthesized netlist of the default build, started from unknown values | passes `encaps768` (5,664 cycles) and leaves reset with every control output and register read known | passes | `make gate` |
| layout of the units at 533 MHz, slow and fast corners ([doc/implementation.rst](doc/implementation.rst)) | 15 of 15 units with every net routed, no router violation, no negative setup or hold slack at either corner and the routed netlist proved equal to the RTL | every unit routed, clean, met and proved equal | `make pnr` (the scheduler by `make pnr-dpq_sched`, the completion unit by `make pnr-dpq_cpl`) |
| fairness, 16 backlogged queues, weights 1 to 8, worst error over every window of 1,000 records | 14.9% (weight 1), 7.7% (2), 4.7% (3), 3.9% to 2.2% (4 to 8), measured at the scheduler with modelled job lengths | 5% | `make test` (`unit.fairness`) |
| fairness of the whole engine, 16 backlogged queues, weights 1 to 8, every operation, parameter set and key source, worst error over every window of 1,000 records, 3,200 records | 15.32% (weight 1), 6.12% (2), 4.63% (3), 3.34% and less (4 to 8) | 5% | `make perf` (`perf.fairness`) |
| share of engine cycles of a weight-1 queue that posts one descriptor each time it is idle, among 15 backlogged weight-8 queues | 0.78%, against a weighted share of 0.83% | no more than its weighted share | `make test` (`unit.fairness`) |
| start bound, equal weights: jobs of one other queue before a newly active queue's head | at most 1, also for a newcomer in debt | at most 1 | `make test` (`top.start_bound`, `top.start_bound_debt`, `unit.sched`), `make formal` (`sched_start`) |
| grants of queues that post only refused descriptors, between two job starts of a backlogged Encaps queue | within the Scheduling section's bound (5 of 5 at the top level, 7 of 7 and 10 of 10 at the scheduler) | the bound | `make test` (`top.refused_flood`, `unit.sched_spec`) |
| Decaps cycle count at the ports, valid against tampered ciphertexts and other secret inputs | equal at all three parameter sets, key in memory and in a slot (table below) | equal | `make test` (`top.ct_decaps`, `top.ct_decaps_slot`) |

Cycle counts at the ports, from the read address of the descriptor fetch to the write response of its record, with jobs run one at a time. The secret inputs are changed with the matrix seed rho fixed, and in the KeyGen and Encaps rows rho is also changed to seeds whose matrices take the same SHAKE128 blocks entry by entry. Every count of a row and parameter set was equal.

| job | secret inputs compared | ML-KEM-512 | ML-KEM-768 | ML-KEM-1024 | measured by |
| --- | --- | --- | --- | --- | --- |
| KeyGen, key to memory | three z with one d, and two more d of other rho | 2,910 | 4,587 | 6,483 | `make test` (`top.ct_keygen`) |
| KeyGen, key to a slot | two z with one d | 2,595 | 4,115 | 5,855 | `make test` (`top.ct_decaps_slot`) |
| Encaps | four m with one ek | 3,471 | 5,132 | 7,048 | `make test` (`top.ct_encaps`) |
| Encaps | one m with the ek of the three d of the KeyGen row | 3,471 | 5,132 | 7,048 | `make test` (`top.ct_encaps_ek`) |
| Decaps, key in memory | valid c, one bit flipped in the first, a middle and the last byte, another valid c, dk with another z, dk with another s and z | 5,411 | 7,743 | 10,339 | `make test` (`top.ct_decaps`) |
| Decaps, key in a slot | valid c, the three flipped c and another valid c, then the valid and the three flipped c after a KeyGen with another z | 7,029 | 10,647 | 15,159 | `make test` (`top.ct_decaps_slot`) |

### ML-DSA signing engine

The budgets are those of the engine's plan. A job that signs takes a fixed part (setup, sigma write and scrub) plus `ITERATIONS` times the per-iteration count, and the counts below were equal for every job of one rho, whichever check rejected its iterations.

| figure | ML-DSA-44 | ML-DSA-65 | ML-DSA-87 | measured by |
| --- | --- | --- | --- | --- |
| one iteration of the rejection loop | 8,244 cycles (budget 10,000) | 12,061 (14,500) | 18,224 (20,000) | `make test` (`dsa.ct44`, `dsa.ct65`, `dsa.ct87`) |
| setup, `START` to the first iteration, message of 4 bytes | 3,329 cycles (budget 5,000) | 4,607 (7,000) | 6,141 (9,000) | `make test` (`dsa.ct44`, `dsa.ct65`, `dsa.ct87`) |
| `CYCLES` of a signing job with n iterations | 4,548 + 8,244 n | 5,950 + 12,061 n | 7,677 + 18,224 n | `make test` (`dsa.ct44`, `dsa.ct65`, `dsa.ct87`) |

| figure | measured | target | measured by |
| --- | --- | --- | --- |
| signatures against the model and OpenSSL | every sigma of the 60 top-level tests equal to the model's byte for byte, and the model equal to OpenSSL 3.5 for keys, deterministic and hedged signatures at all three parameter sets | equal | `make test` (`dsa.*`, `model.pytest`) |
| message absorbed into mu, 65,536-byte message | 5.75 bytes a cycle (128-bit bus), 5.64 (64-bit bus) | the Keccak unit's 5.4 | `make test` (`dsa.msg_64k`, `dsa.msg_64k_w64`) |
| DMA read rate, 65,536-byte segment, 100-cycle memory | 7.89 bytes a cycle (128-bit bus), 7.48 (64-bit bus) | above 5.4 | `make test` (`unit.dsa_dma`) |
| NTT or inverse NTT, pointwise operation | 266 and 74 cycles | about 300 and 74 | `make test` (`unit.dsa_poly`) |
| synthesis of the default build at 533 MHz, slow corner | 121,340 cells, 50 macros, 41 ps of slack by the synthesis estimate of the layout | met | `make synth-dsa` |
| mutants of the ML-DSA units | 21 killed, 7 proved equivalent, 2 waived, none surviving | no survivor beyond two waivers | `make mutants` |

### Both blocks

| figure | measured | target | measured by |
| --- | --- | --- | --- |
| line and branch coverage of the RTL | ML-KEM engine 99.3% of lines and 98.7% of branches, ML-DSA engine 98.6% and 97.2%, every cover property of the checkers reached | 90% for each block | `make coverage` |
| proofs | 12 of 12 pass: the nine of the ML-KEM engine and three of the ML-DSA engine (the write gate, one status per job, register reads) | every proof passes | `make formal` |
| ML-KEM mutants | 24 killed, 4 proved equivalent, 2 waived, none surviving | no survivor beyond two waivers | `make mutants` |

The ML-KEM fairness target is missed for weights 1 and 2, the ML-DSA engine has not been laid out, and the masked ML-KEM decapsulation datapath is not built. These, and everything else still open, are listed in [doc/known_issues.rst](doc/known_issues.rst).
