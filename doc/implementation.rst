Implementation
==============

``make pnr`` takes the engine through synthesis, placement and routing on ASAP7, one unit at a time. The whole design has some 186,000 cells (``make synth``), past the 40,000 cells that one layout run may take, so each unit goes through alone, as the top, with its interface ports as the layout's pins. The sequencer, at 47,736 cells, is past that limit too, and no parameter makes it smaller, so its four submodules go through in its place. Three of them are held once for each of the two job contexts: the context (``dpq_seq_ctx``), the seed store (``dpq_seed``, with the five write ports it has in the sequencer) and the stream router (``dpq_seq_route``). The two copies differ only in the constant context bit that the context stamps on its commands, so the first stands for both. The fourth, ``dpq_seq_issue``, holds the logic shared by the contexts: unit arbitration, the command ports and their end tags, the key-store port, the end of job and the shared streams. ``dpq_seq`` itself holds only instances and wiring. Every unit's logic is therefore laid out, and only the wiring between the units, in ``dpq_top`` and ``dpq_seq``, is synthesized (``make synth``) but not laid out. The units are ``PNR_UNITS`` in the Makefile. Each run leaves its layout, reports and logs in ``build/pnr/<unit>/``, and the tools behind each step are listed in ``tools/README.rst``.

Every unit is laid out from the same two files. ``syn/constraints.sdc`` sets a 1876 ps clock (533 MHz) with 50 ps of uncertainty, and on every port but the clock a delay of 375 ps (a fifth of the period) for setup and 20 ps for hold. ``syn/config.mk`` holds the layout settings: 40% core utilization, a halo around the macros of 8 um on the sides that carry their pins and 2 um above and below, pins on every track, hold repaired with 20 ps of margin, and the slow corner WC (0.63 V, 100 C) and fast corner BC (0.77 V, 25 C). Its hooks are ``syn/hold.tcl``, which repairs hold after the clock tree with no cap on buffers, and ``syn/report.tcl``, which writes the figures below after extraction.

A unit passes when every net is routed, the router ends with no violation, setup and hold have no negative slack at either corner, and the routed netlist is proved equal to the unit as written. The equivalence check runs in replace mode with registers free: every power-up state of the routed netlist acts as some state of the design. Where the RTL holds a constant x or an index that can pass an array's end, the check lets that x take any value, and the table says so. ``make pnr`` fails unless every unit passes.

Results
-------

Cells (synthesis) counts the synthesized standard cells, the figure that the limit above applies to. Cells (layout) counts the placed standard cells, fill and tap cells left out, with the clock tree and the repair and hold buffers. Slack is in picoseconds, as the worst slack and the total negative slack. All figures were measured by ``make pnr``. The key store's row was measured again by ``make pnr-dpq_keystore``, the same run for that unit alone, after its commit rule changed.

=============  =================  ==============  ======  ================  ====  =======================  ======================  =======================  ======================  ===========================
unit           cells (synthesis)  cells (layout)  macros  routed            DRC   WC setup WNS / TNS (ps)  WC hold WNS / TNS (ps)  BC setup WNS / TNS (ps)  BC hold WNS / TNS (ps)  equivalence
=============  =================  ==============  ======  ================  ====  =======================  ======================  =======================  ======================  ===========================
dpq_codec      8317               12113           0       yes               0     411 / 0                  91 / 0                  1012 / 0                 19 / 0                  equivalent
dpq_keystore   8117               19741           2       yes               0     55 / 0                   90 / 0                  717 / 0                  19 / 0                  equivalent
dpq_sampler    1853               2840            0       yes               0     701 / 0                  97 / 0                  1093 / 0                 19 / 0                  equivalent
dpq_regs       8076               14552           0       yes               0     79 / 0                   93 / 0                  813 / 0                  19 / 0                  equivalent (x as any value)
dpq_cpl        8564               15312           0       yes               0     64 / 0                   96 / 0                  868 / 0                  18 / 0                  equivalent (x as any value)
dpq_keccak     18409              27681           0       yes               0     33 / 0                   95 / 0                  795 / 0                  18 / 0                  equivalent
dpq_poly       9324               13221           0       yes               0     213 / 0                  90 / 0                  671 / 0                  16 / 0                  equivalent
dpq_dma_rd     12841              25326           2       yes               0     275 / 0                  72 / 0                  797 / 0                  11 / 0                  equivalent (x as any value)
dpq_dma_wr     19858              36906           0       yes               0     334 / 0                  94 / 0                  862 / 0                  20 / 0                  equivalent (x as any value)
dpq_sched      30775              53834           0       yes               0     53 / 0                   49 / 0                  801 / 0                  17 / 0                  equivalent (x as any value)
dpq_spad       25662              not measured    32      no (flow exit 2)  3150  not measured             not measured            not measured             not measured            not run
dpq_seq_ctx    5520               10408           0       yes               0     392 / 0                  64 / 0                  772 / 0                  18 / 0                  equivalent (x as any value)
dpq_seed       14544              25931           0       yes               0     279 / 0                  101 / 0                 694 / 0                  20 / 0                  equivalent
dpq_seq_route  4168               7346            0       yes               0     359 / 0                  48 / 0                  732 / 0                  19 / 0                  equivalent
dpq_seq_issue  3428               12349           0       yes               0     582 / 0                  56 / 0                  846 / 0                  20 / 0                  equivalent
=============  =================  ==============  ======  ================  ====  =======================  ======================  =======================  ======================  ===========================

The scratchpad (``dpq_spad``) misses: under ``make pnr`` the router ends with 3,150 violations, nine in ten of them spacing, end-of-line and short faults on metal 4 at the pins of its 32 register-file macros, where it finds the pins boxed in and more nets than tracks along the macros' edges; which of the macros' blockages, the power straps or the crowd of nets boxes them in was not found. Every net has wires, but the extraction refuses the shorted layout, so the unit has no slack after extraction and no equivalence check. By the estimate after global routing in the same run its worst slack over both corners is 149 ps for setup and 20 ps for hold. Trial runs at 30% utilization, and with wires allowed between the tracks, ended with as many violations. It is listed under missed targets in ``doc/known_issues.rst``.

The issue logic is small for its interface: 2,814 pins around 3,428 cells, on a die whose edge has 3,212 pin places at 40% utilization. Its ports therefore carry only the signals that its logic reads or drives, and the pass-through wiring between the contexts, the stream routers and the DMA engines stays in ``dpq_seq``. With the whole unit interfaces passed through it had 5,179 pins, and pin placement failed.

The port delays are taken from the clock's edge at the unit's clock pin, while the unit's own clock tree delays its registers by 80 to 400 ps, so hold repair pads every input path by about that much: a large share of the gap between the two cell counts is these hold buffers. In the whole design a unit's inputs come from registers on the same clock tree, so these buffers measure the unit-level constraints, not the design.

The fast corner's library has one timing group of the XOR and XNOR cells that the slow corner's lacks. The timer passes that group by and times those cells at the fast corner by their state-dependent groups.
