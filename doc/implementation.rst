Implementation
==============

``make pnr`` takes the engine through synthesis, placement and routing on ASAP7, one unit at a time. The whole design has some 194,000 cells (``make synth``), past the 40,000 cells that one layout run may take, so each unit goes through alone, as the top, with its interface ports as the layout's pins. The sequencer, whose parts come to some 52,000 synthesized cells (the rows below, with the three parts held once per job context counted twice), is past that limit too, and no parameter makes it smaller, so its four submodules go through in its place. Three of them are held once for each of the two job contexts: the context (``dpq_seq_ctx``), the seed store (``dpq_seed``, with the five write ports it has in the sequencer) and the stream router (``dpq_seq_route``). The two copies differ only in the constant context bit that the context stamps on its commands, so the first stands for both. The fourth, ``dpq_seq_issue``, holds the logic shared by the contexts: unit arbitration, the command ports and their end tags, the key-store port, the end of job and the shared streams. ``dpq_seq`` itself holds only instances and wiring. Every unit's logic is therefore laid out, and only the wiring between the units, in ``dpq_top`` and ``dpq_seq``, is synthesized (``make synth``) but not laid out. The units are ``PNR_UNITS`` in the Makefile. Each run leaves its layout, reports and logs in ``build/pnr/<unit>/``, and the tools behind each step are listed in ``tools/README.rst``.

Every unit is laid out from the same two files. ``syn/constraints.sdc`` sets a 1876 ps clock (533 MHz) with 50 ps of uncertainty, and on every port but the clock a delay of 375 ps (a fifth of the period) for setup and 20 ps for hold. ``syn/config.mk`` holds the layout settings: 40% core utilization (every unit but the scratchpad, below), a halo around the macros of 8 um on the sides that carry their pins and 2 um above and below, pins on every track, hold repaired with 20 ps of margin, and the slow corner WC (0.63 V, 100 C) and fast corner BC (0.77 V, 25 C). Its hooks are ``syn/hold.tcl``, which repairs hold after the clock tree with no cap on buffers, and ``syn/report.tcl``, which writes the figures below after extraction.

A unit passes when every net is routed, the router ends with no violation, setup and hold have no negative slack at either corner, and the routed netlist is proved equal to the unit as written. The equivalence check runs in replace mode with registers free: every power-up state of the routed netlist acts as some state of the design. Where the RTL holds a constant x or an index that can pass an array's end, the check lets that x take any value, and the table says so. ``make pnr`` fails unless every unit passes.

Results
-------

Cells (synthesis) counts the synthesized standard cells, the figure that the limit above applies to. Cells (layout) counts the placed standard cells, fill and tap cells left out, with the clock tree and the repair and hold buffers. Slack is in picoseconds, as the worst slack and the total negative slack. Every row but those of the scheduler and the completion unit is from one run of ``make pnr`` (two units at a time, two cores each) on the released RTL and settings, which took 56 minutes beside other jobs and passed. The scheduler's row is from ``make pnr-dpq_sched`` after its last change (the charge for grants that start no job, the waiting rule of the first-job pass and the count of cancelled grants), and the completion unit's from ``make pnr-dpq_cpl`` after its last change (a queue kept pending in the cycle of its halt request). Both passed. The other units' RTL has not changed since the full run. In that run the router ended with no violation in both units that carry the repair hook, so the hook found nothing to repair.

=============  =================  ==============  ======  ======  ===  =======================  ======================  =======================  ======================  ===========================
unit           cells (synthesis)  cells (layout)  macros  routed  DRC  WC setup WNS / TNS (ps)  WC hold WNS / TNS (ps)  BC setup WNS / TNS (ps)  BC hold WNS / TNS (ps)  equivalence
=============  =================  ==============  ======  ======  ===  =======================  ======================  =======================  ======================  ===========================
dpq_codec      8317               12113           0       yes     0    411 / 0                  91 / 0                  1012 / 0                 19 / 0                  equivalent
dpq_keystore   8117               19741           2       yes     0    55 / 0                   90 / 0                  717 / 0                  19 / 0                  equivalent
dpq_sampler    1874               2862            0       yes     0    745 / 0                  92 / 0                  1111 / 0                 19 / 0                  equivalent
dpq_regs       8074               14435           0       yes     0    77 / 0                   98 / 0                  806 / 0                  18 / 0                  equivalent (x as any value)
dpq_cpl        8709               15166           0       yes     0    137 / 0                  76 / 0                  869 / 0                  19 / 0                  equivalent (x as any value)
dpq_keccak     18409              27681           0       yes     0    33 / 0                   95 / 0                  795 / 0                  18 / 0                  equivalent
dpq_poly       9324               13221           0       yes     0    213 / 0                  90 / 0                  671 / 0                  16 / 0                  equivalent
dpq_dma_rd     12810              23515           2       yes     0    296 / 0                  40 / 0                  824 / 0                  14 / 0                  equivalent (x as any value)
dpq_dma_wr     19871              36612           0       yes     0    273 / 0                  87 / 0                  707 / 0                  18 / 0                  equivalent (x as any value)
dpq_sched      38259              65019           0       yes     0    73 / 0                   49 / 0                  800 / 0                  17 / 0                  equivalent (x as any value)
dpq_spad       25537              62378           32      yes     0    55 / 0                   40 / 0                  633 / 0                  19 / 0                  equivalent
dpq_seq_ctx    5520               10408           0       yes     0    392 / 0                  64 / 0                  772 / 0                  18 / 0                  equivalent (x as any value)
dpq_seed       14544              25931           0       yes     0    279 / 0                  101 / 0                 694 / 0                  20 / 0                  equivalent
dpq_seq_route  4168               7346            0       yes     0    359 / 0                  48 / 0                  732 / 0                  19 / 0                  equivalent
dpq_seq_issue  3434               12518           0       yes     0    605 / 0                  57 / 0                  855 / 0                  19 / 0                  equivalent
=============  =================  ==============  ======  ======  ===  =======================  ======================  =======================  ======================  ===========================

The scheduler's first layout after its grant order changed missed setup at the slow corner by 17 ps, on a path from the ``quantum`` port through the refill credit's multiply and compare. The quantum is now registered before the multiply, and the row above is the run after that change.

Two units have settings of their own, kept in the same ``syn/config.mk`` under their names: the scratchpad (``dpq_spad``) and the DMA read engine (``dpq_dma_rd``). Both hold register files (``fakeregfile_128x64``, 8.36 by 33.6 um), which have every signal pin on metal 4 along one long edge, three tracks apart. The pins end 24 nm short of the macro's own metal 4 power straps, and 52 of the 210 lie level with the end of one. In both units a script places every register file with its pin edge facing the cells and its pins on metal 4 tracks, halfway between two metal 5 tracks. With a metal 5 track over the pins the router drops its vias onto them, within spacing of the strap ends.

Placed by the macro placer, the scratchpad's 32 register files ended with 3,150 router violations. The unit is therefore laid out on a fixed die of 197 by 166 um, with its ports on the top and bottom edges only, and ``syn/spad_macros.tcl`` places the macros in four channels of cells, one for each half of a partition's banks. Each channel has a column of four macros turned MY on its left and a column of four in R0 on its right, so that every pin edge faces the cells, and the two macros of a bank face each other across the channel. In a trial of the first two router iterations, pins under metal 5 tracks left some 4,200 spacing violations on metal 4 against some 2,000 with the pins between them.

The DMA read engine keeps the floorplan of the other units. The macro placer had put the two register files of its read buffer face to face across a channel, and it left one of them with a metal 5 track 2 nm from the middle of its pins. The unit had routed clean with the macro placer, but after one reset term was added (12,841 to 12,810 synthesized cells) ``make pnr`` ended with 333 router violations, every one at the pins of that macro, on which the router had put 120 vias. ``syn/dma_rd_macros.tcl`` places the first column of the buffer turned MY at the left side of the core and the second in R0 at the right side, about 1 um in from the core's edge and halfway up, so that both pin edges face the cells between them. The macro placer makes no halo for macros that are placed this way, so the script adds the halo of ``MACRO_PLACE_HALO`` (8 um on the pin side, 2 um above and below) as a soft blockage.

The router then clears all but a few violations by itself. ``syn/route_repair.tcl``, run after routing in both units, rips up the signal nets that its markers still name and routes them again, up to three times. In the run of the table the router ended clean in both units, and in an earlier run of the scratchpad it left violations on four nets at register-file pins, which one round of repair removed. In an earlier ``make pnr-dpq_dma_rd`` the router's count was still 195 to 266 from its third to its sixth iteration and fell to zero in its last rounds, with no repair. A rerun of that routing step with a report after each iteration put nearly all of those violations on metal 4, between the pins of both macros and the strap ends. In a trial of the same unit at 38% utilization the router left three violations, and one round of repair removed them. The repair is meant for a few nets and does not mend a bad placement. Run by hand on the routed layout of ``make pnr`` with 333 violations, its three rounds left 359.

The key store (``dpq_keystore``) keeps the macro placer for its two ``fakeram7_64x256`` macros, whose pins lie otherwise. Each pin is 36 nm long and ends 60 nm short of the macro's metal 4 straps, and the macro's metal 4 obstruction covers the whole macro, where the register file's leaves open the gap between the pins and the straps. In a run of ``make pnr`` before the one of the table, one of the two had a metal 5 track over its pins, and the router put no via on any of them. A rerun of that run's routing step with a report after each iteration found the early violations near the macros between signal wires in front of the pins, and none at a strap.

The issue logic is small for its interface: 2,814 pins around 3,434 cells, on a die whose edge has 3,212 pin places at 40% utilization. Its ports therefore carry only the signals that its logic reads or drives, and the pass-through wiring between the contexts, the stream routers and the DMA engines stays in ``dpq_seq``. With the whole unit interfaces passed through it had 5,179 pins, and pin placement failed.

The port delays are taken from the clock's edge at the unit's clock pin, while the unit's own clock tree delays its registers by 80 to 400 ps, so hold repair pads every input path by about that much: a large share of the gap between the two cell counts is these hold buffers. In the whole design a unit's inputs come from registers on the same clock tree, so these buffers measure the unit-level constraints, not the design.

Synthesis of the whole design
-----------------------------

``make synth`` synthesizes the default build as one netlist at the slow corner, under the same ``syn/constraints.sdc``, and times it by the synthesis estimate of the layout (wires, clock tree and port buffers). The run fails unless the estimate meets the clock. The last run, on the RTL of the completion unit's last change, gave 193,729 cells, 39,172 of them registers, with 36 macros (34 ``fakeregfile_128x64`` and 2 ``fakeram7_64x256``), and met the 1876 ps clock with 11 ps to spare (44 ps in the release run). The latest path runs in the scheduler's balance arithmetic, from the product register to the sum register of the deficit unit. Synthesis spends any time to spare on area, so its slack stays small by design. By its own estimate without loads a build for speed would have about 697 ps to spare (``tools/README.rst`` keeps the log lines). The netlist is not laid out as a whole and not proved equal to the RTL.

Gate-level simulation
---------------------

``make gate`` runs the netlist of ``make synth`` (the default build) in the simulator with the ASAP7 cell models and the project's own macro models. Timing checks are off, so every flop and every macro output starts unknown. The bound checkers reach into RTL internals that the netlist does not keep, so the file lists in ``dv/gate/`` leave ``rtl/dpq_chk.f`` out. Synthesis runs first only when the RTL has changed since the last netlist.

===========  ==========================================================================================  ==========================  ========
test         check                                                                                       result                      run time
===========  ==========================================================================================  ==========================  ========
encaps768    the top-level test of ML-KEM-768 Encaps, with the script and expected values of the model    pass, 5,664 cycles          23 s
reset_x      after a 16-cycle reset from unknown values, the AXI valid and ready outputs, ``irq`` and     pass, 1,584 cycles, 309     13 s
             ``drbg_ready`` known in every cycle, and once ``INIT_DONE`` is set, every register of        reads
             the 16 queue pages and of the privileged page read back with known data and response
===========  ==========================================================================================  ==========================  ========

The table's figures are from the last run of ``make gate``, on the netlist of the design after the scheduler's last change, in which ``encaps768`` took 5,664 cycles. An earlier run of the whole target took 20 s with the netlist already in place, and a first run beside a layout job took 57 s. The netlist takes no parameters, so ``dv/gate/dpq_top_gate.sv`` stands in for ``dpq_top`` around it, takes the testbench's parameters and refuses any build but the default. With ``GATE_LEVEL`` defined, the script command ``in_debt`` of the top-level testbench, which reads the scheduler's internals, fails. ``tb_gate_reset`` fails a netlist whose control outputs are known before the first clock edge, because such a run did not start from unknown values. A copy of the netlist with one ``irq`` output left undriven was run through it and failed, as a check of the testbench.

The fast corner's library has one timing group of the XOR and XNOR cells that the slow corner's lacks. The timer passes that group by and times those cells at the fast corner by their state-dependent groups.

ML-DSA signing engine
---------------------

``make synth-dsa`` synthesizes the ML-DSA signing engine's default build (``dpq_dsa_top``, 128-bit bus) as one netlist at the slow corner, under the same ``syn/constraints.sdc``. The last run, on the RTL that stops the DMA's address channels in the cycle of an error response, gave 121,340 cells, 21,972 of them registers, with 50 ``fakeregfile_128x64`` macros (48 in the scratchpad's eight banks and 2 in the DMA read buffer), and met the 1876 ps clock with 41 ps to spare by the synthesis estimate of the layout (49 ps before that change). The latest path runs in a butterfly of the polynomial unit, from the scale register into the first partial-product register of the modular multiplier. By its own estimate without loads a build for speed would have about 735 ps to spare. The timing-critical units were also synthesized alone before they were wired in, each meeting the clock by the same estimate: the polynomial unit with 6 ps to spare (latest path in the first multiplier stage), the codec with 30 ps (the Decompose quotient stage, the multiply by 11,275), the sampler, the scratchpad, the DMA and the register file. The DMA alone met it with 11 ps to spare after the change to its error stop (13 ps before). These unit runs are not make targets.

The ML-DSA engine has not been laid out, and its netlist has not been run at gate level or proved equal to its RTL. ``make pnr`` and ``make gate`` take the ML-KEM engine only.
