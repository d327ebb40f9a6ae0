Physical design
===============

Sunangelo-INAV is synthesized at the slow corner of ASAP7 and laid out in the stock OpenROAD flow at 320 MHz
(3,125 ps). The whole design is far past 40,000 cells, so it is laid out unit by unit, every unit from one settings
file (``syn/config.mk``) and the same constraints (``syn/sng_top.sdc``). The A/B tracker and the resolver are laid out
whole, although each is past 100,000 cells. The layout takes the tracker under half an hour on three cores, and the
resolver 12 minutes on four. The crossbar is laid out at a reduced size (see Layout). A unit passes
when every net is routed, the router reports no DRC violation, setup and hold slack are not negative at the slow (WC)
and the fast (BC) corner, and the equivalence checker proves the routed netlist equal to the unit's RTL. The tools
behind each step are listed in ``tools/README.rst``.

Constraints
-----------

All times are in picoseconds. The SDC holds no timing exception. The reset is synchronous, so it is timed as
data like any other input.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
     - Reason
   * - Clock ``clk``
     - 3,125
     - 320 MHz
   * - Setup uncertainty
     - 100
     - Jitter, and the skew between this block's clock tree and its neighbours'
   * - Hold uncertainty
     - 20
     - Skew between the trees at the fast corner
   * - Maximum input delay
     - 1,000
     - A third of the period is left to the sending unit for its register and its handshake logic
   * - Minimum input delay
     - 40
     - A register straight behind the port, with no logic in front of it
   * - Maximum output delay
     - 1,000
     - A third of the period is left to the receiving unit for its input logic and setup
   * - Minimum output delay
     - -20
     - The receiving register needs 20 ps of hold after the edge

Every port delay refers to ``clk`` at the clock pin of one register of the unit (the first that the timer lists).
The neighbouring units sit on the same clock tree as the unit under layout, so their registers see the tree's
arrival at that pin, at each corner. Before clock tree synthesis the clock is ideal and the pin's arrival is zero.

A virtual clock that takes the latency of the built tree cannot do this, because its latency is one value for both
corners. Its early value came from the fast corner and its late value from the slow corner (55 ps and 181 ps in
the crossbar). Every input therefore arrived too early at the slow corner, every output was captured too late at
the fast corner, and a path from an input to an output lost the spread between the two values (112 ps in the A/B
tracker). Hold repair filled the crossbar and the fan-out engine with buffers until it stopped at its limit.
Synthesis times these ports against ``clk`` itself, with its own estimate of the tree.

Synthesis
---------

``make synth`` synthesizes the default build (``rtl/sng_default.f``, top ``sng_top``) with the slow-corner RVT
cells and the Liberty models of the four memory macros, the cell and macro LEF files and the SDC. It writes the
netlist, the synthesis log and a reference for the equivalence check to ``build/synth/sng_top/``, then prints the
worst setup slack, the worst path, the cell count and the area. It fails on negative setup slack or on a report
that is missing or cannot be read.

The slack that decides is the synthesis estimate of the layout. It counts the buffers and sizes that the layout
will add. The summary takes the lower of two figures: the worst path that the estimate lists for each module, and
the result line of the run. Where a module is built once for all its copies, as in the full design, the result
line also comes from a timing of the whole design with the longer wires of its larger die, and that timing can
miss where every module meets on its own. The slack of the netlist as written is printed beside it, but it is no
guide, because it times every high-fanout net unbuffered (a reset or an address net of 60 loads alone shows
several nanoseconds).

You can synthesize the full design from another file list with ``SYNTH_TOP_LIST`` (``rtl/sng_default.f`` by
default).

``make synth-unit UNIT=sng_ingress_parser`` synthesizes one unit as the top, so that you can time it on its own.
Its file list is ``rtl/sng_rtl.f`` unless you name another with ``SYNTH_UNIT_LIST``. A unit with stream or pulse
interface ports is built through its shell in ``syn/units/`` (for example ``sng_ingress_parser_flat``). The shell
instantiates those interfaces with their data types and brings their members out as flat ports. The data type of
an interface port at the top of a synthesis run would otherwise fall back to its default of one bit. Other
interface ports stay, as ports named ``port.member``.

Layout
------

``make pnr`` takes each unit of ``PNR_UNITS`` through synthesis, the stock flow to a routed and filled layout
(``build/pnr/UNIT/``), the summary script ``syn/pnr_summary.py`` and the equivalence check, and fails at the end if
one unit failed. Each unit is a make target of its own, so ``make -j2 pnr`` lays out two units at a time. The flow of
each unit runs as one make job, because under ``make -j`` it asks for a floorplan file before the step that writes
it. ``make pnr-unit UNIT=...`` lays out one unit and ``make eq-unit UNIT=...`` proves its routed netlist. The summary
script reads the flow's final metrics and the router's DRC count, and counts the nets of the final DEF that have two
or more connections and no routed wire. It also prints the pins over the slew and capacitance limits, which the pass
criteria above do not include. The layout takes three cores (``PNR_CORES``).

A path from an input port through logic to an output port has only the third of the period that the two port delays
leave, so the summary also prints the worst such path at each corner, with its setup slack, its start and its end, or
``none`` where the unit has no such path::

   pnr summary:   port to port at WC: slack 798.6 ps from rst_n to s_axis_tready
   pnr summary:   port to port at BC: slack 918.4 ps from rst_n to s_axis_tready

The flow finds these paths at the end of its final report, on the extracted parasitics, with ``syn/port_paths.tcl``
(``POST_FINAL_REPORT_TCL``). It writes one line per corner to ``reports/asap7/UNIT/base/port_paths.txt`` in the
unit's layout folder, and the summary fails if that report is missing, lacks a corner or cannot be read. The path has
no pass criterion of its own, because its slack already counts toward the worst setup slack. Hold is not listed,
because the minimum input delay of 40 ps already covers the hold that an output needs (20 ps of uncertainty and
20 ps at the receiver). The estimate of the layout in a unit's ``synth.log`` lists the latest of these paths too, as
paths whose start and end are both ports, so you can find them before a layout. Its slack there is far lower for a
path from ``rst_n`` (101.1 ps in the register block before its readies came from registers, 856.3 ps in its layout).

.. list-table::
   :header-rows: 1

   * - Unit (``UNIT``)
     - Contents
   * - ``sng_ingress_parser``
     - The parser of one lane, with its lane FIFO in a register-file macro
   * - ``sng_ab_tracker``
     - The A/B tracker with both venue pipes and the slice switch
   * - ``sng_frame_ctl``
     - The frame controller
   * - ``sng_symbol_lookup``
     - The symbol lookup of one slice, with its cuckoo ways in register-file macros
   * - ``sng_leg_state``
     - The leg state of one slice
   * - ``sng_fanout``
     - The fan-out engine of one slice, with the 32x33 multipliers and the membership lists
   * - ``sng_xbar``
     - The crossbar and iSLIP scheduler, at a quarter of its side-buffer pool
   * - ``sng_accum_bank``
     - One accumulator bank, with its rows and its group memory in register-file macros
   * - ``sng_resolver``
     - The resolver with its eight lanes, their product caches and the trigger merge
   * - ``sng_scrubber``
     - The scrubber and weight swap
   * - ``sng_nav_pub``
     - The NAV publisher
   * - ``sng_regs``
     - The register block with the table window and the counters

A unit that is laid out at a reduced size has a file list of its own in ``syn/units/`` (``UNIT.f``) that sets the
parameters of its shell. ``make pnr-unit`` and ``make pnr`` synthesize the unit from that list, and
``make synth-unit`` still builds it at full size. For the crossbar, ``syn/units/sng_xbar.f`` sets ``SHARED = 40`` and
``CAP = 16`` (160 and 64 in the design). Its eight ports, the iSLIP scheduler, the output queues and the 267-bit
updates stay at full size. Each input memory keeps 16 slots of 267 bits, which is over the 4,096-bit limit, so the
layout holds the same 40 ``fakeregfile_64x64`` macros as the full crossbar.

The settings are the same for every unit: both corners (``CORNERS = WC BC``, setup and hold timed at each), the four
macros as ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``, a core utilization of 25% and a placement density of 0.60, a
macro halo of 2 um (5 um in x and 1 um in y for the resolver, see below), port pins on every track, hold repaired to a
margin of 25 ps (``HOLD_SLACK_MARGIN``), and macros allowed without GDS cells (``GDS_ALLOW_EMPTY = fake.*``). Pins
on every second track, the flow's default, left no room for the 6,344 ports of the NAV publisher on the edge of its
core. The macros need 50 ps of hold on their data pins, and detailed routing can take more than 20 ps from a short
path after the last hold repair. Without the margin, the scrubber's list tiles missed hold by up to 6.5 ps in an
earlier layout.

The resolver alone is placed with a macro halo of 5 um in x and 1 um in y. Every macro has all its pins on its left
edge, on M4. With the halo of 2 um, the macro placer sets most of the resolver's 480 register-file tiles with their
pin edges 2 to 5 um from the back of another tile (3.0 um at the median), and in the first layout of the RTL with FX
legs global routing left an overflow of 21,726 tracks, mostly on M6 above the tiles. Detailed routing still had 376
violations after 90 minutes. With the wider halo, half the pin edges face a gap of 6.5 um or more (5.2 um to 10.7 um
between the quartiles), the macro placer's estimate of the wire falls from 8.9 m to 7.2 m, global routing leaves 258
tracks of overflow (220 of them on M6), and detailed routing ends with no violation within eight rounds (35,467
after the first). A halo of 8 um in x made the macro placer's estimate 11.2 m of wire.

A placement by hand was tried first. Each lane took a strip of the core's full height, with its 56 cache tiles in
two columns back to back, pin edges facing out. The lane's logic gathered in the middle of the die, so the cache bits
ran up to 400 um along the columns, and global routing still had an overflow of 176,392 tracks after 17 of its 30
rounds, when the run was stopped.

The one-read one-write RAM wrapper builds every array from ``fakeregfile_64x64`` tiles. The router left violations
at the pin edge of every ``fakeregfile_128x64`` in three layouts of the accumulator bank, whatever the placement, and
in the symbol lookup and the leg state. Its M4 pins sit at a 0.144 um pitch and its M4 power straps begin 0.048 um
from the pin edge, where those of ``fakeregfile_64x64`` begin 0.096 um from it. A bank row of 128 words takes two
tiles in depth (20 macros), the symbol lookup's table 96 tiles and the leg state's table 120, and all three route
clean. The product cache of a resolver lane keeps the 64-word tile for the same reason, although the 128-word tile
would halve its tiles to 28. The wrapper also widens a short address to the tile's own, so a memory shallower than its
tile drives no address pin from an unknown value.

Memory protection and the basis of futures legs widened the stored words, and each still fit the tiles that its
memory used before. A leg configuration row (the configuration's code word and the basis's, 150 bits) takes one column
of ``fakeram7_256x256``, and a leg state word (175 bits) and a symbol table bucket (two places, 170 bits) each take
three columns of ``fakeregfile_64x64``.

Currency groups add a group memory to every accumulator bank and a product cache to every resolver lane, and lengthen
the membership lists of the fan-out engines and the scrubber. The basket row of a bank lost its NAV values, so it
takes half the tiles it took before. The tile counts below are those of the netlist of ``make synth`` and of the
unit layouts.

.. list-table::
   :header-rows: 1

   * - Memory
     - Words
     - Tiles
   * - Group memory of a bank
     - 1,024 of 384 bits (128 baskets of 8 groups)
     - 96 ``fakeregfile_64x64``, 16 deep and 6 wide
   * - Basket rows of a bank
     - 128 of 304 bits
     - 10 ``fakeregfile_64x64``, 2 deep and 5 wide (20 before)
   * - Product cache of a resolver lane
     - 128 of 1,792 bits (the converted bid and ask of 8 groups)
     - 56 ``fakeregfile_64x64``, 2 deep and 28 wide
   * - Membership list of a fan-out engine, each set
     - 6,144 rows of 110 bits (two code words)
     - 24 ``fakeram7_256x256`` in one column (20 before)
   * - Membership list of the scrubber, each set
     - 40,960 entries of 64 bits (a 59-bit code word)
     - 160 ``fakeram_256x64`` (128 before)
   * - Basket words of the scrubber, each set
     - 1,024 of 102 bits
     - 4 ``fakeram7_256x256``

The netlist of ``make synth`` holds 248 ``fakeram7_256x256``, 320 ``fakeram_256x64`` and 2,248
``fakeregfile_64x64`` in all (216, 256 and 1,112 before currency groups). The layout of a bank holds 106 macros,
that of a fan-out engine 48, the resolver's 488 and the scrubber's 328.

Each membership list of the scrubber (40,960 entries of 64 bits) is a ``sng_ram_1rw_tree`` of 160
``fakeram_256x64`` tiles in 20 groups of 8, so the two lists take 320 tiles and the basket words 8. A request is
registered once, then copied into a register next to the group it addresses, and each group's read word is
registered before the 20 are merged into the output register, so a word arrives 5 cycles after its request. Each
group's copy loads only for its own requests, so synthesis keeps the 20 copies apart. The init sweep writes one
address of every group at once and takes 2,048 cycles. With the address and data driven to all 128 tiles of the
earlier 32,768-entry list in one cycle, the layout had missed setup by 11,169.8 ps.

Gate level
----------

``make gate-reset`` runs the synthesized netlist of the full design (``make synth``) in the simulator from unknown
values, with the cell models of the kit and the macro models in ``dv/models/``. It holds the reset for 16 cycles
with every input idle and every data input unknown, and fails if any control output is unknown at the end of the
reset, during the init sweep or in the 64 cycles after it. The control outputs are the four lane ready signals, the
AXI4-Lite ready and valid signals, the valid signals of the trigger and NAV streams, and ``irq``. The init sweep
ends when all four lanes are ready. After ``make synth-unit UNIT=sng_fanout``, the same check runs on the fan-out
engine's netlist with ``make gate-reset GATE_UNIT=sng_fanout``, where ``init_done``, drain and host handshakes are
among the control outputs.

``make gate-top`` runs one test of the quick top-level set on the same netlist, ``LatencyTest`` unless you name
another with ``GATE_TEST``. It is the shortest test that measures tick to trigger. The simulator runs the netlist
without the VPI, which slows a netlist of this size about a hundredfold, so the test's code, reference model and
checks run in ``dv/gate/pipe_bench.py`` and reach the bench ``sng_gate_pipe_tb`` over two pipes
(``dv/gate/README.rst``). ``make gate-top-rtl`` runs the same test through the same bench on the RTL in seconds.

Both gate-level targets pass on the netlist of ``make synth`` of the current RTL (commit f733cca, 1,435,959 cells),
as they did on that of the RTL with FX legs (commit 4da7650, 1,435,859 cells). On the current netlist ``make
gate-reset`` took 4 minutes and ``make gate-top`` 3 minutes, beside the CI run.

.. list-table::
   :header-rows: 1

   * - Make target
     - Result
     - Figures
   * - ``make gate-reset``
     - pass
     - Every control output known at the end of reset, and the lanes open 6,146 cycles after it, two cycles after the
       6,144-row sweep of the membership lists
   * - ``make gate-top``
     - pass
     - ``LatencyTest``: 27 cycles from tick to trigger on each of its four ticks (target 28), in 11,545 cycles
   * - ``make gate-top GATE_TEST=RegisterResetTest``
     - pass
     - Every register at its reset value, unmapped accesses refused, byte strobes and counter clears, in 6,422 cycles
       and 93 s, on the netlist of commit 4da7650 (not run on the current one)
   * - ``make gate-top GATE_TEST=EightInputsOneBasketTest``
     - pass
     - Eight legs, one on each crossbar input, updating one basket back to back, in 11,920 cycles and 173 s, on the
       netlist of commit 4da7650 (not run on the current one)

Every trigger, NAV beat, counter and basket was checked against the model. ``LatencyTest`` measures the same 27 cycles
on the RTL, both through the same bench (``make gate-top-rtl``, 12,374 cycles) and in ``make test`` (11,856
cycles). The simulator took about 2.3 GB in ``make gate-top``.

On the RTL before currency groups, both targets passed as well. The lanes opened 5,120 cycles after reset, because
memory protection had doubled the init sweep (2,560 cycles in release 1.0), and ``LatencyTest`` measured 26 cycles in
11,388 cycles. ``make gate-reset GATE_UNIT=sng_fanout`` passed on the fan-out engine's netlist after its change to
the list port, and was not run on the fan-out engine with FX legs.

Results
-------

The figures below come from ``make synth``, ``make -j2 pnr``, ``make gate-reset`` and ``make gate-top`` on the RTL
with memory protection and futures legs, unless a row names other RTL. Three units have changed since for timing:
the fan-out engine, which now decides its list port a cycle ahead, the leg state, whose read stage forms its buffer
lookup, leg compares and price checks from registers, and the resolver, whose lanes select the arming row before the
slot states reach it. Their rows below come from ``make pnr PNR_UNITS="sng_leg_state sng_resolver"`` (11.5 minutes
for both, side by side) and from ``make pnr-unit UNIT=sng_fanout`` and ``make eq-unit UNIT=sng_fanout`` on that RTL.
The scrubber and the register block were split into submodules with their ports and behaviour unchanged (see
Module splits), and their rows come from ``make pnr PNR_UNITS="sng_regs sng_scrubber" PNR_CORES=2`` on the split
RTL. ``make gate-reset`` and ``make gate-top`` ran on the netlist of ``make synth`` of that RTL, and again on the
netlist of the RTL with FX legs (see Gate level). The other units' rows are those of the earlier
closure.

Currency groups and FX legs changed six units: the fan-out engine, the accumulator bank, the resolver, the scrubber,
the NAV publisher and the register block. The crossbar's RTL is unchanged, but its updates now carry the entry kind
and group, so it was laid out again too. The rows of these seven units and the third-to-last row of ``make synth`` come
from the RTL with FX legs (commit 919d722), from ``make pnr PNR_UNITS=UNIT`` with one unit in each run and at most two runs
side by side, and their slack at each corner from ``make pnr-corners UNIT=UNIT`` after it. The parser, the tracker,
the frame controller and the symbol lookup did not change and were not laid out again. The resolver and the NAV
publisher were laid out once more on the RTL of commit 4da7650, each by ``make pnr-unit``, ``make pnr-corners`` and
``make eq-unit`` with its ``UNIT``, the resolver with the halo described under Layout and ``PNR_CORES=4``, and their
rows below come from these runs.

The leg state changed after that, so that its ready outputs no longer follow the slot states (see the leg state's
paragraph below). Its rows come from ``make pnr PNR_UNITS=sng_leg_state`` on that RTL (16 minutes on the shared
machine), and its slack at each corner from ``make pnr-corners UNIT=sng_leg_state``.

The register block's host port now drives its readies from registers (see Host port in the Sunangelo-INAV
specification). Its rows in the tables of each unit come from that RTL, from ``make synth-unit UNIT=sng_regs``,
``make pnr-unit UNIT=sng_regs``, ``make eq-unit UNIT=sng_regs`` and ``make pnr-corners UNIT=sng_regs``. The synthesis
step of ``make pnr-unit`` gave the same figures as ``make synth-unit``.

The fan-out engine was then split into submodules with its ports and behaviour unchanged (see Module splits). Its rows
come from ``make pnr-unit UNIT=sng_fanout`` on the split RTL, followed by ``make pnr-corners UNIT=sng_fanout`` and
``make eq-unit UNIT=sng_fanout``.

The accumulator bank was changed once more after those runs, to give its update stage more margin, and its rows come
from ``make pnr-unit UNIT=sng_accum_bank``, ``make eq-unit UNIT=sng_accum_bank`` and ``make pnr-corners
UNIT=sng_accum_bank`` on that RTL.

Six units changed after that. The register block, the resolver (its trigger merge) and the NAV publisher gate every
ready, response valid, ``tvalid`` and ``irq`` by ``rst_n`` at the port, so that each is low in the first cycle of a
reset. The A/B tracker keeps bit 32 of each channel's next sequence numbers, the register block's table window passes
symbol commands whatever address bits 14:12 hold, the symbol lookup keeps the ECC error of every place a command read,
and the leg state counts ``STALE`` only where it stores a word that a record or the scanner made stale. Their rows
come from ``make pnr PNR_UNITS=UNIT`` on that RTL, with at most three units side by side and the resolver at
``PNR_CORES=4``, and from ``make pnr-corners UNIT=UNIT`` after it. The register block, the NAV publisher and the
symbol lookup were laid out before the tracker's package constants were added, and ``make eq-unit`` proved their
routed netlists equal to the RTL of commit f733cca again. The last row of ``make synth`` comes from that commit too,
whose RTL is that of the final commit.

Synthesis of the full default build, by ``make synth`` at the slow corner (slack by the layout estimate):

.. list-table::
   :header-rows: 1

   * - Design
     - Worst setup slack (ps)
     - Cells
     - Registers
     - Area (um2)
     - Worst path
   * - ``sng_top``, release 1.0
     - 25.6
     - 923,457
     - 179,581
     - 1,158,130
     - A stage of the leg pipeline in slice 0 (``u_leg_state.u_pipe.s1_q[410]`` to ``s2_q[372]``)
   * - ``sng_top`` with memory protection
     - 4.6
     - 998,461
     - 191,760
     - 1,169,120
     - A stage of the update pipeline in bank 6 (``u_bank.p1_op[494]`` to ``p2[128]``)
   * - ``sng_top`` with memory protection and futures legs
     - 8.6
     - 1,048,396
     - 201,543
     - 1,176,091.7
     - A stage of the update pipeline in bank 3 (``u_bank.p1_op[500]`` to ``p2[127]``)
   * - ``sng_top`` with the retimed fan-out engine, leg state and resolver, and the split units
     - 8.5
     - 1,025,887
     - 203,111
     - 1,173,859.8
     - A stage of the update pipeline in bank 0 (``u_bank.p1_op[500]`` to ``p2[127]``)
   * - ``sng_top`` with FX legs
     - -19.8 (misses)
     - 1,414,935
     - 258,039
     - 1,623,167.2
     - The leg state's ``init_done`` output in every slice (``init_q`` to ``init_done``)
   * - ``sng_top`` with FX legs, before the bank's pass compares moved
     - 2.5
     - 1,435,859
     - 259,838
     - 1,625,370.4
     - Inside a 32 x 33 multiplier (``upper_q[16]`` to ``p[63]``)
   * - ``sng_top`` with FX legs, the bank's pass compares a stage ahead
     - 0.4
     - 1,437,931
     - 259,801
     - 1,625,268.6
     - The leg state's ``walk_out.data`` output in a slice (``u_walks.rd_q[1]`` to ``walk_out.data[185]``)
   * - ``sng_top`` with FX legs, before the reset gates, sequence bit 32 and the ``STALE`` count
     - 0.7
     - 1,436,740
     - 259,869
     - 1,625,410.6
     - A stage of the leg pipeline in a slice (``u_leg_state.u_pipe.s1_q[433]`` to ``s2_q[764]``)
   * - ``sng_top``, current RTL
     - 2.2
     - 1,435,959
     - 260,192
     - 1,625,548.1
     - The leg state's ``ecc.report`` output in a slice (``u_pipe.s1_q[425]`` to ``ecc.report[5]``)

The first row is the release 1.0 sign-off and the second an earlier run of ``make synth`` on the RTL with memory
protection alone. The third row is the closure of futures legs, where a run on nearly the same RTL met by 0.4 ps on a
path of the leg pipeline. The fourth row is the run on the RTL before currency groups (6 minutes with 4 threads). A
run on the same RTL before the scrubber and register block were split met by 33.0 ps, on the same bank stage in bank 1
(1,024,262 cells), and there the leg pipeline's worst path, from its read stage into its write stage, met by 36.3 ps.
The accumulator bank had not changed since the closure of futures legs, so the bank stage's slack moved between 8.5 ps
and 33.0 ps from run to run with the rest of the design. The third and fourth rows hold 216 ``fakeram7_256x256``, 256
``fakeram_256x64`` and 1,112 ``fakeregfile_64x64``, the same macros as the second, because the basis code word fits
the leg configuration's column.

The third-to-last row is the first run on the RTL with FX legs (12 minutes with 4 threads), and it misses by 19.8 ps. The worst
path that the estimate lists for a module is the leg state's ``init_done`` output, which leaves its register
``init_q`` at 289.9 ps and is needed at 270.1 ps. Its ``walk_out.data`` (from ``u_walks.rd_q``) and ``ecc.report``
outputs miss by 9.3 ps and 2.6 ps. The leg state's RTL did not change, so the time at which its outputs are needed
comes from the logic that reads them in the whole design. The conversion of a resolver lane misses by 14.5 ps from
``high_sum_q[0]`` to its ``product[111]`` output and by 1.0 ps from ``pair_carry[2]`` to ``low_q[55]``, and the
timing of the whole design misses by 10 ps on that path in lane 7 (``u_resolver.g_lane[7].u_lane.u_convert_ask``).
A run on the RTL before the resolver's last change, which resolves half of each product in the conversion's second
stage (commit c6e63e5, 1,429,131 cells), missed by the same 19.8 ps on the leg state's ``init_done``, and there the
whole design met by 40 ps. The macros of the last two rows are listed under Layout.

The second-to-last row was run with 3 threads. Three changes followed the first run with FX legs. The top registers each
unit's init-done flag and then the combined flag, because the flag crosses the whole block. A run with only the
combined flag registered missed by 17.1 ps on the same ``init_done`` output, with the leg pipeline's read stage at
-2.7 ps. The resolver's conversion resolves the
high half of each product for both carries of the low half in its second stage, so that its third stage only selects
it. The NAV publisher builds its adders and its compressor tree from the shared modules, which changes no output. The
worst module path of that run is in a 32 x 33 multiplier at 2.5 ps, then the resolver's conversion at 3.7 ps
(``low_carry_q`` to the product rows) and 7.0 ps (``value_sum`` to ``pair_sum``), and the leg state's
``walk_out.data`` output at 11.4 ps. The whole design meets by 33 ps, on the NAV publisher's value register. The
resolver and the NAV publisher were laid out again after these changes (see the layout tables).

A second run of ``make synth`` on the same RTL (commit 4da7650, 4 threads, 879 s of CPU time, 9.0 GB at its peak)
gave the same slack, worst path, cell and register counts and area, and the same 248 ``fakeram7_256x256``, 320
``fakeram_256x64`` and 2,248 ``fakeregfile_64x64``. Its netlist is the one that the gate-level runs below took. The
estimate lists the worst paths of each module that synthesis builds once for all its copies (such as the multipliers,
the leg state and the resolver's lanes), and of the top level, which holds the accumulator banks. The stages that these
notes discuss stand in that run as follows.

.. list-table::
   :header-rows: 1

   * - Stage
     - Slack by the layout estimate (ps)
     - Worst path as listed
   * - 32 x 33 multiplier, three-stage build (scrubber's dot product)
     - 2.5
     - ``upper_q[16]`` to ``p[63]``, then ``p[64]`` at 21.5 and ``p[62]`` at 25.9
   * - 32 x 33 multiplier, two-stage build (fan-out engines)
     - 128.3
     - The ``b[19]`` input to ``low_high_q[32]``
   * - Leg state, outputs
     - 11.4
     - ``u_walks.rd_q[0]`` to ``walk_out.data[182]``, then ``walk_out.data[180]`` at 16.2, ``drain.busy[3]`` at
       16.4 and ``init_done`` at 17.1
   * - Leg state, register to register
     - 11.5
     - ``u_pipe.s1_q[433]`` to ``u_pipe.s2_q[788]`` (read stage into write stage)
   * - Leg state, ready outputs (``ctl.slot_state`` to ``rec_in_ready`` and ``host.req_ready``)
     - not listed
     - The estimate lists no path from an input of the leg state to an output
   * - Accumulator bank, update stage (``u_bank.p1_op`` to ``p2``)
     - not listed
     - Not among the four worst register paths of the top level, the fourth of which meets by 47.3 ps
   * - Resolver conversion
     - 3.7
     - ``low_carry_q`` to ``product_rows[288]``, then ``value_sum[0]`` to ``pair_sum[102]`` at 7.0

The run therefore gives no figure for the ready outputs of the leg state or for the bank's update stage. Their
figures are those of the unit runs in the table below (23.9 ps and 287.9 ps).

The second-to-last row is the RTL in which the accumulator bank compares the pass numbers a stage ahead (6 minutes with
4 threads, 9.5 GB). The bank is the only change from the row before it. The worst module path is now the leg state's
``walk_out.data`` output at 0.4 ps, then the configuration row of a resolver lane into its buy and sell limits at
1.8 ps to 6.6 ps, and the whole design meets by 2 ps, in lane 1 (``u_cfg.g_macro.row_q`` to ``u_buy.limit_q[63]``).
The leg state and the resolver lane are built once, and the times at their ports come from the logic around them, so
these paths moved with the rest of the design.

The estimate lists only the four latest paths of each kind for a module, and the banks are built within ``sng_top``,
so ``make synth`` does not print the slack of the bank's update stage (``u_bank.p1_op`` to ``p2``). The stage is not
among those four paths between registers, so it meets by at least 11.2 ps in the last run, 6.6 ps in the run before
it and 47.3 ps in the run before the bank's change. The synthesis of the whole design builds each bank's coverage sum as a carry chain sized to the
clock, so the time that moving the compares freed went to area there, and the stage's margin in ``make synth`` does
not follow the depth of its logic as it does in ``make synth-unit`` and in the layout.

The second-to-last row has the leg state's ready outputs off the slot states, the split fan-out engine and the
register block's registered readies (``make synth`` with 4 threads on commit bc3f7fd). Its worst module path is a
stage of the leg pipeline at 0.7 ps, then the leg state's ``walk_out.data`` output at 3.2 ps and a 32 x 33 multiplier
at 2.5 ps, and the whole design meets by 10 ps, from the configuration row of resolver lane 3 to its buy limit.

The last row is the current RTL (``make synth`` with 4 threads on commit f733cca, 5.5 minutes beside a layout and
two benches). It holds the same 248 ``fakeram7_256x256``, 320 ``fakeram_256x64`` and 2,248 ``fakeregfile_64x64``. The
worst module path is the leg state's ``ecc.report`` output at 2.2 ps, from the leg pipeline's read stage, then a
32 x 33 multiplier at 2.5 ps, the resolver's conversion at 3.7 ps and the leg state's ``walk_out.data`` output at
7.1 ps. The whole design meets by 17 ps, from the configuration row of resolver lane 6 to its buy limit. The
estimate lists no path from an input to an output of the leg state.

Note that synthesis spends spare time on area, so a slack close to zero in these tables does not mean that a path
has no margin.

Synthesis of each unit as it is laid out, by the synthesis step of ``make pnr`` at the slow corner (slack by the
layout estimate):

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst setup slack (ps)
     - Cells
     - Area (um2)
     - Worst path
   * - ``sng_ingress_parser``
     - 10.0
     - 6,277
     - 1,842.5
     - ``u_parser.s1_start_q`` to ``u_parser.u_header.udp_words[2]``
   * - ``sng_ab_tracker``
     - 10.3
     - 117,356
     - 16,434.3
     - ``lane_in_data[897]`` to ``u_tracker.g_venue[1].u_pipe.note[11]``
   * - ``sng_frame_ctl``
     - 50.0
     - 18,269
     - 2,235.1
     - ``u_frame_ctl.tag_q[756]`` to ``u_frame_ctl.tag_q[291]``
   * - ``sng_symbol_lookup``
     - 58.8
     - 19,769
     - 24,745.9
     - ``u_lookup.u_update.use_fixed_q`` to ``u_lookup.g_way[0].u_ram.g_macro.g_row[2].g_col[0].u_tile/wen_in``
   * - ``sng_leg_state``
     - 9.1
     - 47,579
     - 61,774.1
     - ``rec_in_data[9]`` to ``drain.inhibit_valid``
   * - ``sng_fanout``
     - 18.7
     - 39,895
     - 138,512.9
     - ``u_fanout.u_row.row_data_q[34]`` to ``u_fanout.g_port[0].u_port.u_mul_ask.high_low_q[31]``
   * - ``sng_xbar`` at the layout size
     - 510.7
     - 40,455
     - 14,952.3
     - ``u_xbar.u_pool.count_q[47]`` to ``u_xbar.u_pool.g_input[5].next_q[33]``
   * - ``sng_accum_bank``
     - 113.4
     - 42,833
     - 30,413.7
     - ``eval_out_ready`` to ``fix_done_valid``
   * - ``sng_resolver``
     - -37.0 (misses)
     - 338,902
     - 180,219.5
     - ``pair_sum[2]`` to ``low_q[54]`` in the ask conversion of lane 3
   * - ``sng_scrubber``
     - 13.7
     - 87,969
     - 253,880.2
     - ``u_scrubber.u_dot.s0_term_q[5]`` to ``u_scrubber.u_dot.u_ask_mul.low_low_q[31]``
   * - ``sng_nav_pub``
     - 0.4
     - 32,675
     - 4,628.8
     - ``u_nav_pub.head_stage_q[195]`` to ``u_nav_pub.rate_ask_q[23]``
   * - ``sng_regs``
     - 27.9
     - 43,335
     - 5,577.2
     - ``rst_n`` to ``s_axil_rvalid``

The register block's worst path had been the mask of ``s_axil_wready`` by ``rst_n``. It met by 120.1 ps before the
split, by 0.7 ps after it and by 36.8 ps with the table words of FX legs (43,371 cells), and the equivalence proof of
the split shows that only the reset tree that synthesis builds had changed. Every ready and response valid of the host
port, and ``irq``, is now the output of its own register gated by ``rst_n`` at the port, so that it is low in the
first cycle of a reset, and no path runs from a valid input to a ready. The latest path is that gate, from ``rst_n``
through the reset's inverter tree to ``s_axil_rvalid``, at 27.9 ps. The scrubber's is now from its dot product's term
register into a multiplier. The resolver's conversion resolves the high
half of each product for both low carries in its second stage. Its row misses by 37.0 ps on a carry chain from
``pair_sum`` to ``low_q`` in the ask conversion of lane 3. The conversion is unchanged since a run that missed by
12.0 ps in lane 2, and the RTL before that change of the conversion met by 1.6 ps from ``value_sum`` to
``pair_sum``. The NAV publisher's row meets by 0.4 ps on the same path as before the gate of ``m_nav_tvalid``, where it
met by 3.3 ps.
The fan-out engine's row is that of its split RTL. The same synthesis of the RTL before the split (in ``make eq-rtl``)
met by 8.5 ps with 43,021 cells, on the path from ``u_fanout.row_data_q[5]`` into the same multiplier, with the same
9,065 registers.

The accumulator bank compares the pass number of an access, and the pass of its capture mark, with the open pass one
stage ahead, as it already did the pass basket. Before this change the compare started the update stage's worst path
(``u_bank.p1_op`` to ``p2``), through the select of a check's held values into the coverage sum, and the stage met by
287.9 ps in ``make synth-unit UNIT=sng_accum_bank``. The stage now meets by 617.9 ps there (``group_newer_hit`` to
``mismatch_q``). The unit's worst path is now the hold of its pipeline, from ``eval_out_ready`` to ``fix_done_valid``
at 113.4 ps, which synthesis took from the end of the hold's buffer tree (627.0 ps before).

Layout of each unit, by ``make pnr`` with the settings above:

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst setup slack (ps)
     - Worst hold slack (ps)
     - Standard cells and macros
     - Unrouted nets
     - Router DRC violations
     - Equivalence
   * - ``sng_ingress_parser``
     - 407.0
     - 22.0
     - 9,798 and 4
     - 0 of 9,392
     - 0
     - proved
   * - ``sng_ab_tracker``
     - 106.7
     - 20.6
     - 141,953 and 0
     - 0 of 137,173
     - 0
     - proved
   * - ``sng_frame_ctl``
     - 304.0
     - 24.7
     - 21,018 and 0
     - 0 of 20,215
     - 0
     - proved
   * - ``sng_symbol_lookup``
     - 1,011.1
     - 21.7
     - 47,047 and 96
     - 0 of 39,797
     - 0
     - proved
   * - ``sng_leg_state``
     - 145.5
     - 22.0
     - 97,287 and 130
     - 0 of 81,260
     - 0
     - proved
   * - ``sng_fanout``
     - 202.2
     - 20.5
     - 117,430 and 48
     - 0 of 85,637
     - 0
     - proved
   * - ``sng_xbar`` at the layout size
     - 861.5
     - 21.3
     - 74,117 and 40
     - 0 of 71,032
     - 0
     - proved
   * - ``sng_accum_bank``
     - 764.1
     - 20.5
     - 80,464 and 106
     - 0 of 72,967
     - 0
     - proved
   * - ``sng_resolver``
     - 227.4
     - 18.8
     - 592,856 and 488
     - 0 of 526,395
     - 0
     - proved
   * - ``sng_scrubber``
     - 150.8
     - 3.6
     - 235,770 and 328
     - 0 of 165,242
     - 0
     - proved
   * - ``sng_nav_pub``
     - 272.4
     - 18.3
     - 41,134 and 0
     - 0 of 50,433
     - 0
     - proved
   * - ``sng_regs``
     - 828.0
     - 21.3
     - 54,581 and 0
     - 0 of 57,987
     - 0
     - proved

The slacks are the worst over both corners. In every unit the worst setup path is at the slow corner and the worst
hold path at the fast corner. The cell counts include the tap cells, the port buffers and the hold buffers and leave
out the fill cells. Every unit passes. The resolver met setup by 626.0 ps and hold by 18.0 ps before currency groups,
with 206,992 cells and 40 macros. The scrubber has 12 pins over the slew limit and the fan-out engine 308, and no other
unit of the current layouts has any pin over the slew or capacitance limit. The scrubber meets hold by 3.6 ps, the
NAV publisher by 18.3 ps and the resolver by 18.8 ps, the thinnest margins. The accumulator bank's worst path between
registers is its update stage, from ``u_bank.row_newer_hit`` to ``p2[512]``, which meets by 1,009.8 ps at the slow
corner in ``make pnr-unit UNIT=sng_accum_bank``. Before the pass compares moved it met by 953.7 ps, from the group
memory's read register to ``p2[511]``.

Slack at each corner of the units laid out on the RTL with FX legs or later, by ``make pnr-corners UNIT=UNIT``, and the wall
time of ``make pnr`` for the unit (synthesis, layout and equivalence check) on the shared machine:

.. list-table::
   :header-rows: 1

   * - Unit
     - Setup at WC (ps)
     - Hold at WC (ps)
     - Setup at BC (ps)
     - Hold at BC (ps)
     - ``make pnr`` (minutes)
   * - ``sng_leg_state``
     - 145.5
     - 46.7
     - 579.2
     - 22.0
     - 5.0
   * - ``sng_ab_tracker``
     - 106.7
     - 41.4
     - 709.9
     - 20.6
     - 11.2
   * - ``sng_symbol_lookup``
     - 1,011.1
     - 40.9
     - 1,541.5
     - 21.7
     - 7.4
   * - ``sng_fanout``
     - 202.2
     - 25.3
     - 924.4
     - 20.5
     - 49.3
   * - ``sng_xbar`` at the layout size
     - 861.5
     - 60.1
     - 1,486.0
     - 21.3
     - 9.3
   * - ``sng_accum_bank``
     - 764.1
     - 25.8
     - 893.4
     - 20.5
     - 5.6
   * - ``sng_scrubber``
     - 150.8
     - 19.9
     - 598.5
     - 3.6
     - 22.9
   * - ``sng_nav_pub``
     - 272.4
     - 49.8
     - 921.8
     - 18.3
     - 6.5
   * - ``sng_regs``
     - 828.0
     - 30.5
     - 928.0
     - 21.3
     - 7.3
   * - ``sng_resolver``
     - 227.4
     - 29.1
     - 691.2
     - 18.8
     - 16.5

The rows of the tracker, the symbol lookup, the leg state, the resolver, the NAV publisher and the register block
are those of the last change, each from the start of its synthesis to the end of its equivalence check, the resolver
on four cores. The layout flow alone took 18.7 minutes of the scrubber's run and the equivalence check 3.6 minutes.
The fan-out engine's row is that of its split RTL, laid out while the machine ran other layouts and simulations (load
average 15 to 35). Its global routing alone took 33 minutes, and the equivalence check 0.4 minutes. The bank's time
is that of ``make pnr-unit`` and ``make eq-unit`` on the shared machine.

Paths from an input port to an output port, by the same run, worst setup path of each unit at each corner:

.. list-table::
   :header-rows: 1

   * - Unit
     - Slack at WC (ps)
     - Slack at BC (ps)
     - Worst path at WC
   * - ``sng_ingress_parser``
     - 849.1
     - 941.6
     - ``rst_n`` to ``s_axis_tready``
   * - ``sng_ab_tracker``
     - 381.3
     - 709.9
     - ``rst_n`` to ``lane_in_ready[2]``
   * - ``sng_frame_ctl``
     - 319.4
     - 686.6
     - ``frames.frames[21]`` to ``frames.slots[6]``
   * - ``sng_symbol_lookup``
     - none
     - none
     - no path from an input to an output
   * - ``sng_leg_state``
     - 145.5
     - 579.2
     - ``rec_in_data[0]`` to ``drain.inhibit_epoch[0]``
   * - ``sng_fanout``
     - 822.4
     - 924.4
     - ``ctl.sweep_token[0]`` to ``drain.sweep_token[0]``
   * - ``sng_xbar``
     - none
     - none
     - no path from an input to an output
   * - ``sng_accum_bank``
     - 764.1
     - 893.4
     - ``eval_out_ready`` to ``fix_req_ready``
   * - ``sng_resolver``
     - 342.7
     - 691.2
     - ``host.req[202]`` to ``eval_in_ready[0]``
   * - ``sng_scrubber``
     - 333.3
     - 598.5
     - ``rst_n`` to ``leg_req_valid[0]``
   * - ``sng_nav_pub``
     - 814.7
     - 921.8
     - ``rst_n`` to ``m_nav_tvalid``
   * - ``sng_regs``
     - 828.0
     - 928.0
     - ``rst_n`` to ``s_axil_awready``

Ten units keep such a path, and all of them meet timing with it. In the parser, the tracker, the scrubber, the
register block, the NAV publisher and the resolver's trigger stream it is the gate of a ready, valid or ``irq`` output
by ``rst_n``, which closes the port in the first cycle of a reset. The frame controller keeps a slot whose take report
is pending out of its offers within the cycle. The leg state's record ready follows the checks of the record at its
input, its scrub ready those of the record too, its host ready those of the host command, and its drain inhibit the
record at its input. The fan-out engine's sweep token passes from its input to its output, the accumulator bank's
pass command ready follows its evaluation ready, and the resolver's evaluation ready follows the host request. The
resolver's worst such path at the fast corner runs from ``host.req[202]`` to ``eval_in_ready[6]``.

The fan-out engine is laid out at the core utilization of every other unit (25%). Its list tiles (48 with currency
groups, 40 before) take over 90% of its cell area and set the size of its core, and the nets to the tiles cross the
core through chains of repeaters. In the layout before the change it missed setup by 345.1 ps, from ``host.req_valid``
through the list port's grant, which also chose between the host's word and the patrol's write-back, to the write data
of a tile, and by 236.8 ps from the list wrapper's row register through the read multiplexer and the error correction
to ``row_data_q``. It was then laid out at 45% as a stopgap. The engine now decides the list port's owner a cycle
ahead, so that the tile enables, address and write data come from registers, and the row select is settled before the
read returns. At 25% it met setup by 307.0 ps (inside a multiplier) and hold by 13.5 ps, every path into the tiles met
by 947.1 ps and the path into ``row_data_q`` by 628.7 ps. A check of each row on the read itself, tried first, missed
by 1,136 ps on the path from the tile select through the decoder, and was dropped. With the lists at 6,144 rows the
engine met setup by 396.8 ps, again inside a multiplier, and hold by 10.5 ps, on the path from its host response
register to ``host.rsp`` at the fast corner, and no pin was over the slew limit. The split RTL meets setup by 202.2 ps,
inside a multiplier (``low_high_q[1]`` to ``p[64]``), and hold by 20.5 ps, from ``row_data_q`` into a port's first
stage register at the fast corner, but 308 pins are over the slew limit. Synthesis builds the split RTL with 39,895
cells where it built 43,021 for the RTL before the split, so the layout starts from another netlist. Its global
routing still had an overflow of 1,573 tracks after 24 extra passes, mostly on M6. The RTL before the split, laid out
again by the same flow on the same day, met setup by 396.8 ps and hold by 10.5 ps with no pin over the slew limit, in
186 s of layout against 2,800 s for the split RTL (see the known issues).

The leg state's layout had met setup by only 9.4 ps (``make pnr PNR_UNITS=sng_leg_state``), on a path from
``ctl.slot_state`` through the speculation buffer's choice of an entry to resolve and the issue arbitration to
``host.req_ready``, and its synthesis by 23.9 ps on the same path into ``rec_in_ready`` (``make synth-unit
UNIT=sng_leg_state``). The leg state now keeps the slot states of the cycle before in a register (``last_slot_state``).
The buffer resolves its entries on them, and only a slot killed a cycle ago lets a record skip the stall checks of its
leg. A record whose slot is killed in the current cycle is still dropped as killed if it passes those checks. A verdict
therefore takes effect in the leg pipeline one cycle later, which is safe because a slot keeps its verdict until the
slice has drained it. Records also wait while a host command is offered, so the record ready does not follow the host's
leg lookups and the host ready does not follow the record's checks. No slot state input reaches an output of the unit
any more.

In its layout by ``make pnr PNR_UNITS=sng_leg_state`` the unit now meets setup by 145.5 ps and hold by 22.0 ps, and its
worst port path, from ``rec_in_data[0]`` to ``drain.inhibit_epoch[0]``, by 145.5 ps. In ``make synth-unit
UNIT=sng_leg_state`` its worst path is from ``rec_in_data[9]`` to ``drain.inhibit_valid`` at 9.1 ps, a path that the
last change (the speculation buffer's went-stale bit and the ``STALE`` count from the write stage) did not touch. It
met by 26.9 ps before that change, with its ready outputs at 27.7 ps and more. The scrub ready follows the record's checks,
because a scrub read takes only a slot that no record takes. ``top::LatencyTest`` and ``top_fx_perf::FxLatencyTest``
still measure 27 cycles from tick to trigger, and ``top_load::LineRateTest`` kills no frame for overflow (``make test
BENCHES="top top_fx_perf top_load"``).

The resolver meets setup by 227.4 ps at the slow corner and hold by 18.8 ps
at the fast corner, with 488 macros, where it met setup by 626.0 ps with 40 macros before currency groups. Its worst
setup path is the carry chain of the conversion that misses in synthesis (``pair_sum[2]`` to ``low_q[54]`` in the ask
conversion of lane 0), and its worst hold path runs from the conversion's ``low_q`` register into the data pins of a
cache tile.

The fan-out engine registers each membership list row next to its multipliers, which take two stages in place of
three, so a walk still takes 5 cycles to become an update. In the layout before currency groups, its clock tree
reached a tile clock pin at 289.0 ps and its latest register at 783.2 ps at the slow corner, so paths into the
tiles lost up to about 500 ps, which their slack covered.

The A/B tracker had missed setup by 1.5 ps in release 1.0 on a path from a lane input through the sequencer to the
frame controller link. The sequencer now reports its slot take to the frame controller from a register, a cycle
after the take, and the frame controller keeps the taken slot out of its offers while the report is pending. The lane
ready is a register too: a lane's head is decided in one cycle and popped in the next, so the tick-to-trigger latency
is unchanged. The tracker meets setup by 106.7 ps with bit 32 of each channel's next numbers, and its only path from an input to an
output is the reset mask of its ready signals.

The scrubber had missed setup by 11,169.8 ps with its list tiles driven across the die in one cycle. With the
registered tree of ``sng_ram_1rw_tree`` its list tiles meet timing. With 160 tiles in each list they meet hold by
3.6 ps at the fast corner (6.1 ps with 128), on the path from a group's write data register
(``u_tables.g_set[0].u_list.group_data_q``) into a tile, the thinnest margin of any unit. The hold repair inserted
6,620 buffers and reported that it could not bring every path to its margin of 25 ps, and the slack stayed above
zero after routing. The scrubber meets setup by 150.8 ps, inside the multiplier of its dot product, and 12 of its pins
are over the slew limit.

The equivalence checks of the parser, the frame controller, the symbol lookup, the crossbar, the accumulator bank,
the resolver, the scrubber and the register block let an x of the reference take any value, because the reference
findings name an x constant there (in the symbol lookup, its ``unique case`` statements). The references of the
tracker, the leg state, the fan-out engine and the NAV publisher hold no x.

``make gate-reset GATE_UNIT=sng_fanout`` passed on the netlist of the split fan-out engine, whose ``init_done`` rose
6,144 cycles after reset with every control output known.

Module splits
-------------

The scrubber, the register block and the fan-out engine were each split into a parent that keeps the unit's ports and
submodules of one file each. The equivalence checker proved each split without a change of behaviour, with every
memory macro compared at its pins and the registers free at power-up (mode ``replace``), and with no latitude for an x
of the reference (``EQ_GOLDEN_X=free``, or a reference whose findings name no x).

.. list-table::
   :header-rows: 1

   * - Unit
     - Make target
     - Proved
     - Not proved
   * - ``sng_scrubber``
     - ``make eq-runs`` with ``EQ_RENAME_SCOPE=u_scrubber``
     - The netlist of the old RTL against the new RTL, and the netlist of the new RTL against the old, in the default
       and the lean build
     - The same without renaming the netlist's instances after the other run, which was undecided after 1,800 s
   * - ``sng_regs``
     - ``make eq-rtl EQ_OLD=00ac52f EQ_RENAME=syn/units/sng_regs_split.names``
     - The netlist of the old RTL against the new RTL, in the default and the lean build
     - The other direction, undecided after 1,800 s, and both directions without the name pairs, undecided after
       2,700 s
   * - ``sng_fanout``
     - ``make eq-rtl EQ_OLD=4da7650 EQ_RENAME=syn/units/sng_fanout_split.names``, and ``make eq-runs`` with
       ``EQ_RENAME_SCOPE=u_fanout`` and ``EQ_REF_DIR`` set to the synthesis of the old RTL
     - The netlist of the old RTL against the new RTL, in the default and the lean build, and the netlist of the new
       RTL against the old, in the default build
     - The netlist of the new RTL against the old in the lean build, which was not run

The fan-out engine keeps its ports, and its walker, init sweep and patrol, list port and row stages are submodules. The
walker passes its row decision to the list port and the row stages through ``sng_fanout_step_if``, and the patrol
reaches the list port through ``sng_fanout_patrol_if``. The registers that moved are paired by
``syn/units/sng_fanout_split.names``. Each proof took 7 to 8 minutes on one slot. The lean build is checked through
``EQ_LIST=syn/units/sng_fanout_lean.f``, which sets ``SHADOW_EN = 0`` on the unit's shell. The shell at 4da7650 had no
such parameter, so the old side of that proof is the RTL of 4da7650 with the shell and the list of the split RTL.

In every unit the old or new RTL is seen through its synthesized netlist on one side, so that side rests on
synthesis. A name pair or a rename only guides the checker in pairing registers, and a wrong one cannot make a proof
pass.

What was not run
----------------

The layout of the whole design was not run, because it is far past 40,000 cells, so the margin of the whole design
in layout is not known. A path that crosses units is timed in layout only in parts, against the port delays of each
unit, and as a whole only in ``make synth``.

``make gate-top`` ran three tests of the quick set on the netlist. The FX tests are in benches of their own, which
the gate bench does not take, so no FX test has run on the netlist. The units whose RTL did not change since
the closure of futures legs were not laid out again, so ``make pnr`` was not run for every unit in one pass on the
current RTL.

``make synth`` on the RTL with FX legs missed by 19.8 ps in its first run, and no constraint or setting was changed
for it. ``make gate-reset`` and ``make gate-top`` were not run on the netlist of that first run, only on that of the
current RTL.
