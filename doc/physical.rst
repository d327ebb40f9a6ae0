Physical design
===============

Sunangelo-INAV is synthesized at the slow corner of ASAP7 and laid out in the stock OpenROAD flow at 320 MHz
(3,125 ps). The whole design is far past 40,000 cells, so it is laid out unit by unit, every unit from the same
settings (``syn/config.mk``) and the same constraints (``syn/sng_top.sdc``). The crossbar is still past 40,000
cells on its own, so it is laid out at a reduced size (see Layout). A unit passes when every net is
routed, the router reports no DRC violation, setup and hold slack are not negative at the slow (WC) and the fast
(BC) corner, and the equivalence checker proves the routed netlist equal to the unit's RTL. The tools behind each
step are listed in ``tools/README.rst``.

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
Synthesis reads the reference pin as the clock itself, so its estimate times the ports as before.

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
(``build/pnr/UNIT/``), the summary script ``syn/pnr_summary.py`` and the equivalence check, and fails at the end
if one unit failed. ``make pnr-unit UNIT=...`` lays out one unit and ``make eq-unit UNIT=...`` proves its routed
netlist. The summary script reads the flow's final metrics and the router's DRC count, and counts the nets of the
final DEF that have two or more connections and no routed wire. The layout takes three cores (``PNR_CORES``).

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
     - One accumulator bank, with its rows in register-file macros
   * - ``sng_resolver``
     - The resolver with its eight lanes and the trigger merge
   * - ``sng_scrubber``
     - The scrubber and weight swap
   * - ``sng_nav_pub``
     - The NAV publisher
   * - ``sng_regs``
     - The register block with the table window and the counters

A unit that is laid out at a reduced size has a file list of its own in ``syn/units/`` (``UNIT.f``) that sets the
parameters of its shell. ``make pnr-unit`` and ``make pnr`` synthesize the unit from that list, and
``make synth-unit`` still builds it at full size. For the crossbar, ``syn/units/sng_xbar.f`` sets ``SHARED = 40`` and
``CAP = 16`` (160 and 64 in the design). Its eight ports, the iSLIP scheduler, the output queues and the 257-bit
updates stay at full size. Each input memory keeps 16 slots of 257 bits, which is over the 4,096-bit limit, so the
layout holds the same 40 ``fakeregfile_64x64`` macros as the full crossbar.

The settings are the same for every unit: both corners (``CORNERS = WC BC``, setup and hold timed at each), the
four macros as ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``, a core utilization of 25% and a placement density of
0.60, a macro halo of 2 um, port pins on every track, and macros allowed without GDS cells
(``GDS_ALLOW_EMPTY = fake.*``). Pins on every second track, the flow's default, left no room for the 6,344 ports
of the NAV publisher on the edge of its core.

The one-read one-write RAM wrapper builds every array of up to 128 words from ``fakeregfile_64x64`` tiles and
only deeper arrays from ``fakeregfile_128x64``. The router left violations at the pin edge of every
``fakeregfile_128x64`` in three layouts of the accumulator bank, whatever the placement. Its M4 pins sit at a
0.144 um pitch and its M4 power straps begin 0.048 um from the pin edge, where those of ``fakeregfile_64x64``
begin 0.096 um from it. A bank row of 128 words now takes two tiles in depth, 20 macros in all, and routes clean.
Note that the leg state (2,560 words) and the symbol lookup (1,024 words) still use the 128-word tile. Both
wrappers also widen a short address to the tile's own, so a memory shallower than its tile drives no address pin
from an unknown value.

Gate level
----------

``make gate-reset`` runs the synthesized netlist of the full design (``make synth``) in the simulator from unknown
values, with the cell models of the kit and the macro models in ``dv/models/``. It holds the reset for 16 cycles
with every input idle and every data input unknown, and fails if any control output is unknown at the end of the
reset, during the init sweep or in the 64 cycles after it. The control outputs are the four lane ready signals, the
AXI4-Lite ready and valid signals, the valid signals of the trigger and NAV streams, and ``irq``. The init sweep
ends when all four lanes are ready. ``make gate-reset GATE_UNIT=sng_fanout`` runs the same check on the
fan-out engine's netlist, with ``init_done``, drain and host handshakes among its control outputs.

``make gate-top`` runs one test of the quick top-level set on the same netlist, ``LatencyTest`` unless you name
another with ``GATE_TEST``. It is the shortest test that measures tick to trigger. The bench (``top_gate`` in
``dv/gate/bench.toml``) is not part of ``make test``, because it needs the netlist.

Results
-------

Every figure below was measured on the current RTL, except where a row says otherwise. Synthesis of the full
default build, by ``make synth`` at the slow corner (slack by the layout estimate):

.. list-table::
   :header-rows: 1

   * - Design
     - Worst setup slack (ps)
     - Cells
     - Registers
     - Area (um2)
     - Worst path
   * - ``sng_top``
     - 1.0
     - 867,752
     - not reported
     - 1,106,348
     - In the fan-out engine's multiplier

The full design meets 320 MHz. A first run missed by 149 ps from the parser's frame position register into its UDP
checksum accumulator. The checksum word enables are now computed a beat early and registered beside the beat's
data, so the accumulator adders start from flops. Note that synthesis spends spare time on area, so a slack
close to zero in these tables does not mean that a path has no margin.

Synthesis of each unit, by ``make synth-unit`` at the slow corner (slack by the layout estimate):

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst setup slack (ps)
     - Cells
     - Area (um2)
     - Worst path
   * - ``sng_ingress_parser``
     - 5.8
     - 6,250
     - 1,842
     - ``s1_start_q`` to the UDP word enables ``u_header.udp_words``
   * - ``sng_symbol_lookup``
     - 496.1
     - 12,994
     - 28,213
     - ``u_update.cur_way_q`` to ``u_update.cur_bucket_q``
   * - ``sng_leg_state``
     - 3.5
     - 34,097
     - 48,979
     - ``s1_leg_q`` to ``s2_d_ask_q``
   * - ``sng_fanout``
     - 8.5
     - 33,943
     - 115,526
     - List macro row select ``u_list.g_macro.row_q`` to the partial product ``u_mul_bid.low_high_q``
   * - ``sng_accum_bank``
     - 18.2
     - 15,603
     - 4,945
     - ``p1_op`` to ``p2``
   * - ``sng_resolver``
     - 2.8
     - 133,688
     - 44,648
     - Input ``ctl.slot_state`` to ``held`` of a resolver lane
   * - ``sng_regs``
     - 20.9
     - 28,119
     - 3,758
     - Input ``rst_n`` to the slice event counters
   * - ``sng_nav_pub``
     - 0.5
     - 12,798
     - 1,861
     - ``emit_q`` to ``low_bid_q``
   * - ``sng_xbar``
     - 167.6
     - 56,056
     - 16,993
     - Output queue read pointer ``out_rd_q`` to output ``upd_out_data``
   * - ``sng_xbar`` at the layout size
     - 493.8
     - 39,333
     - 14,779
     - ``u_pool.count_q`` to the link pointers ``next_q`` of an input

Layout of each unit, by ``make pnr-unit`` and ``make eq-unit``:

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
     - 328.7
     - 8.3
     - 11,226 and 4
     - 0 of 10,538
     - 0
     - proved
   * - ``sng_fanout``
     - 55.7
     - -108.2
     - 124,184 and 40
     - 0 of 88,418
     - 0
     - proved
   * - ``sng_xbar`` at the layout size
     - 711.3
     - -150.8
     - 83,545 and 40
     - 0 of 81,054
     - 0
     - proved
   * - ``sng_accum_bank``, best of three runs
     - 491.4 after global route
     - -9.0 after global route
     - 10 macros
     - not counted
     - 820
     - not run

The slacks are the worst over both corners. The cell counts include the tap cells and the hold buffers and leave
out the fill cells. ``make gate-reset`` passes on the current fan-out netlist, with every control output known.

The RAM wrappers now read zero from a row index past the last tile, so every row index selects a defined word.
The reference of the fan-out engine holds no x since then, and its check was run again with no x of the reference
free to take any value. The parser's reference still holds an x constant, so its check lets an x of the reference
take any value, as does the crossbar's at the layout size. There each input memory is 16 deep on a 64-deep tile,
and the one-read one-write wrapper passes address bits beyond the 4-bit address to the tile, which read as x.

Hold is missed in two units, both on paths from input ports. In the crossbar the 2,056 data inputs drive the write
data pins of the pool memories directly (``upd_in_data`` to ``u_pool.g_input[0].u_payload``). In the fan-out
engine the worst path runs from ``host.req_valid`` to ``host_wait_q``. The port delays are timed against the
earliest arrival of the clock at any register, and one latency serves both corners. Each such path therefore needs
up to 200 ps of delay at the slow corner, and hold repair stopped at its limit on added buffers (11,609 in the
crossbar, 19,772 in the fan-out engine). The fan-out engine met hold by 6.0 ps in its previous layout, on the RTL
before the RAM wrapper change. A register between the crossbar inputs and the pool memories, or a port clock
latency of its own for each corner, is needed before these two units can pass.

The accumulator bank did not route in three runs. In the first two (core utilization 40% and 25%, macros placed
by the macro placer) the router left 820 and 905 violations, nearly all on M4 at the pin edges of register-file
macros that faced a neighbour 2 to 3 um away. The third run placed the ten macros in two rows of five on a
180 um die, every one with its pin edge toward 26 um of open rows, and left 3,270 violations (2,982 on M4 and 216
on M5) with 539.9 ps of setup and 1.2 ps of hold slack after global route. All but seven of them lie within
0.07 um of the pin edge of a macro, on its M4 pins or on the M5 track above them, so the channel width is not the
cause. The pins of ``fakeregfile_128x64``
sit at a 0.144 um pitch on M4, and its M4 power straps begin 0.048 um from the pin edge. The ``fakeregfile_64x64``
straps begin 0.096 um from that edge, and its pins routed without a violation in the parser and the crossbar.
The third placement was not kept in ``syn/config.mk`` because it routed worse than the macro placer. The table
keeps the first run, which predates the alignment of the port clock with the tree, so its hold slack is not
comparable with the others.

What was not run
----------------

``make pnr`` was not run as one target. Its units were laid out one at a time with ``make pnr-unit`` and proved
with ``make eq-unit``.

The resolver (133,688 cells) is past 40,000 cells and is not laid out. The scrubber, the symbol lookup, the
leg state, the register block and the NAV publisher are not laid out either.
