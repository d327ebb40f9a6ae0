Physical design
===============

Sunangelo-INAV is synthesized at the slow corner of ASAP7 and laid out in the stock OpenROAD flow at 320 MHz
(3,125 ps). The whole design is far past 40,000 cells, so it is laid out unit by unit, every unit from the same
settings (``syn/config.mk``) and the same constraints (``syn/sng_top.sdc``). The A/B tracker and the resolver are
laid out whole, although each is past 100,000 cells, because the layout takes either in under half an hour on
three cores. The crossbar is laid out at a reduced size (see Layout). A unit passes when every net is routed, the
router reports no DRC violation, setup and hold slack are not negative at the slow (WC) and the fast (BC) corner,
and the equivalence checker proves the routed netlist equal to the unit's RTL. The tools behind each step are
listed in ``tools/README.rst``.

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
ends when all four lanes are ready. After ``make synth-unit UNIT=sng_fanout``, the same check runs on the fan-out
engine's netlist with ``make gate-reset GATE_UNIT=sng_fanout``, where ``init_done``, drain and host handshakes are
among the control outputs.

``make gate-top`` runs one test of the quick top-level set on the same netlist, ``LatencyTest`` unless you name
another with ``GATE_TEST``. It is the shortest test that measures tick to trigger. The bench (``top_gate`` in
``dv/gate/bench.toml``) is not part of ``make test``, because it needs the netlist.

Results
-------

Synthesis of the full default build, by ``make synth`` at the slow corner (slack by the layout estimate), on the
final RTL of this release:

.. list-table::
   :header-rows: 1

   * - Design
     - Worst setup slack (ps)
     - Cells
     - Registers
     - Area (um2)
     - Worst path
   * - ``sng_top``
     - 14.0
     - 904,233
     - 176,733
     - 1,075,869
     - A stage of the leg pipeline in slice 0 (``u_leg_state.u_pipe.s1_q[412]`` to ``s2_q[411]``)

The earlier RTL, before the scrub pass formats, gave 1.3 ps, 874,498 cells and 169,850 registers.

Note that synthesis spends spare time on area, so a slack close to zero in these tables does not mean that a path
has no margin.

Synthesis of each unit as it is laid out, by the synthesis step of ``make pnr-unit`` at the slow corner (slack
by the layout estimate). The RTL column says whether the unit was built from the final RTL of this release, from
earlier RTL that has changed since, or from earlier RTL whose source is unchanged in the final release.

.. list-table::
   :header-rows: 1

   * - Unit
     - RTL
     - Worst setup slack (ps)
     - Cells
     - Area (um2)
     - Worst path
   * - ``sng_ingress_parser``
     - earlier
     - 1.0
     - 6,264
     - 1,843
     - ``u_parser.s1_start_q`` to ``u_parser.u_header.udp_words[2]``
   * - ``sng_ab_tracker``
     - earlier
     - 3.6
     - 113,350
     - 15,905
     - ``lane_in_data[203]`` to ``u_tracker.g_venue[0].u_pipe.fwd[14]``
   * - ``sng_frame_ctl``
     - earlier
     - 22.4
     - 18,140
     - 2,224
     - ``u_frame_ctl.tag_q[750]`` to ``u_frame_ctl.tag_q[696]``
   * - ``sng_symbol_lookup``
     - final
     - 567.7
     - 11,508
     - 14,829
     - ``u_lookup.u_update.cur_way_q`` to ``u_lookup.u_update.cur_bucket_q[9]``
   * - ``sng_leg_state``
     - final
     - 4.2
     - 34,403
     - 49,036
     - ``ctl.slot_state[1]`` to ``scrub.req_ready``
   * - ``sng_fanout``
     - final
     - 3.5
     - 38,505
     - 115,666
     - ``u_fanout.g_set[1].u_list.g_macro.row_q[3]`` to ``u_fanout.g_port[1].u_port.u_mul_bid.low_high_q[32]``
   * - ``sng_xbar`` at the layout size
     - earlier, unchanged
     - 627.5
     - 39,868
     - 14,867
     - ``u_xbar.u_pool.count_q[2]`` to ``u_xbar.u_pool.g_input[5].next_q[39]``
   * - ``sng_accum_bank``
     - final
     - 28.1
     - 20,426
     - 7,503
     - ``u_bank.p1_op[497]`` to ``u_bank.p2[127]``
   * - ``sng_resolver``
     - earlier
     - 3.9
     - 133,902
     - 47,628
     - ``ctl.slot_state[13]`` to ``u_resolver.blocked_backlog[15]``
   * - ``sng_scrubber``
     - final
     - 23.7
     - 39,874
     - 203,513
     - ``u_scrubber.u_dot.u_bid_mul.upper_q[16]`` to ``u_scrubber.u_dot.u_bid_mul.p[64]``
   * - ``sng_nav_pub``
     - earlier, unchanged
     - 18.1
     - 12,783
     - 1,861
     - ``u_nav_pub.emit_q[0]`` to ``u_nav_pub.low_bid_q[39]``
   * - ``sng_regs``
     - final
     - 42.4
     - 28,627
     - 3,815
     - ``rst_n`` to ``u_regs.u_parse_counters.count[799]``


Layout of each unit, by ``make pnr-unit`` and ``make eq-unit``:

.. list-table::
   :header-rows: 1

   * - Unit
     - RTL
     - Worst setup slack (ps)
     - Worst hold slack (ps)
     - Standard cells and macros
     - Unrouted nets
     - Router DRC violations
     - Equivalence
   * - ``sng_ingress_parser``
     - earlier
     - 424.8
     - 9.7
     - 9,176 and 4
     - 0 of 8,831
     - 0
     - proved
   * - ``sng_ab_tracker``
     - earlier
     - 23.1
     - 12.3
     - 135,656 and 0
     - 0 of 130,914
     - 0
     - proved
   * - ``sng_frame_ctl``
     - earlier
     - 674.7
     - 22.9
     - 20,598 and 0
     - 0 of 19,783
     - 0
     - proved
   * - ``sng_symbol_lookup``
     - final
     - not reported
     - not reported
     - not reported and 48
     - not reported
     - 7,040
     - not run
   * - ``sng_fanout``
     - final
     - 273.3
     - 6.9
     - 96,239 and 40
     - 0 of 78,575
     - 0
     - proved
   * - ``sng_xbar`` at the layout size
     - earlier, unchanged
     - 957.5
     - 3.3
     - 65,008 and 40
     - 0 of 61,783
     - 0
     - proved
   * - ``sng_accum_bank``
     - final
     - 412.0
     - 7.0
     - 29,540 and 20
     - 0 of 28,309
     - 0
     - proved
   * - ``sng_resolver``
     - earlier
     - 268.9
     - 8.0
     - 180,969 and 40
     - 0 of 174,136
     - 0
     - proved
   * - ``sng_scrubber``
     - final
     - -11,169.8
     - 7.5
     - 130,156 and 264
     - 0 of 92,166
     - 0
     - proved
   * - ``sng_nav_pub``
     - earlier, unchanged
     - 378.2
     - 16.2
     - 18,331 and 0
     - 0 of 22,727
     - 0
     - proved
   * - ``sng_regs``
     - final
     - 856.5
     - 15.2
     - 36,198 and 0
     - 0 of 38,158
     - 0
     - proved

The slacks are the worst over both corners. The cell counts include the tap cells, the port buffers and the hold
buffers and leave out the fill cells. Every unit was laid out with the port delays on the unit's own tree.

The parser, the A/B tracker, the frame controller and the resolver were laid out on earlier RTL. Since then the
parser and the resolver queue their records and triggers in the shared FIFO, and the venue pipe and the frame
controller take parameters for the proofs, so their figures must be measured again on the final RTL. The crossbar
and the NAV publisher were laid out on earlier RTL, but their source files and the packages they read are the same
in the final release.

Hold is met in the crossbar and the fan-out engine now that the ports follow the unit's own tree at each corner.
On the earlier RTL the crossbar had 65,008 standard cells where it had 83,545 with the virtual clock, and the
fan-out engine 97,968 where it had 124,184. The A/B tracker missed setup by 80.0 ps with the virtual clock, on a
path from a lane input through the venue pipe to the frame controller link (``lane_in_data`` to ``frames.frames``),
because such a path lost the spread of 112 ps between the early and the late latency. It met by 23.1 ps with the
port delays on its own tree.

The scrubber routes clean but misses setup by 11,169.8 ps at the slow corner. Its two membership lists of 32,768
entries take 256 ``fakeram_256x64`` tiles (128 for each weight set), and the address and write data of a list reach
all 128 tiles of the list in the cycle they leave their register or port. The tiles spread over a core of 829,639
um2, so each such net spans most of the die. The worst path runs from the host port ``host.req[9]`` to the write
data of tile 67 of set 0, and the layout ends with slews of up to 25 ns. Synthesis did not see the wire length (23.7
ps by its estimate). A registered fan-out tree for the list's address and write data, and a registered merge of its
read data, are needed in the RTL. No layout setting can make up 11 ns, so the unit was laid out once.

The fan-out engine meets setup by 273.3 ps and hold by 6.9 ps on the final RTL, with 96,239 standard cells. Its
worst path is the final add of a 32x33 multiplier (``u_mul_bid.lower_q`` to ``p``). On the earlier RTL it missed
setup by 535.3 ps in one run, from the row select of a membership list (``u_list.g_macro.row_q``) to a multiplier,
with 449 ps of skew in its clock tree and the launching register at the late end. Two other runs of that RTL, with
other port settings, met setup by 196.9 ps or missed by 339.7 ps, and the cause of the spread was not found.

The symbol lookup does not route on the final RTL, although its single table copy needs only 48
``fakeregfile_128x64`` tiles. The router finished with 7,040 violations, 5,534 of them on M4 at the pin edges of
the tiles, and the final report stopped on 718 places where wires of different nets touch, so no timing was
reported and no equivalence check was run. On earlier RTL, with 96 tiles, it left 9,917 violations. Built from
64-word tiles, the table would take 96 macros.

The leg state has no finished layout on the final RTL. Like the symbol lookup, it uses ``fakeregfile_128x64`` tiles
(60 of them). The router still had 3,927 violations after its eleventh iteration, most of them spacing to fixed
shapes on M4, when the layout was stopped for time, so it has no timing or equivalence result. On earlier RTL it had
4,356 violations at the same point.

The accumulator bank routes clean with its rows in 20 ``fakeregfile_64x64`` tiles. With 10 ``fakeregfile_128x64``
tiles it did not route in three runs on earlier RTL (best: 820 router violations, nearly all on M4 at the macros'
pin edges).

The equivalence checks of the parser, the crossbar, the frame controller, the accumulator bank, the scrubber, the
NAV publisher and the register block let an x of the reference take any value, because the reference findings name
an x constant there (and in the crossbar an x index). The references of the other units hold no x.

``make gate-reset`` passes on the full netlist of the final RTL: every control output is known at the end of reset,
and the lanes open 2,560 cycles after it. ``make gate-reset GATE_UNIT=sng_fanout`` passes on the fan-out engine's
netlist of the final RTL, where ``init_done`` rises 1 cycle after reset. ``make gate-top`` was not run on this
netlist. On the netlist of the earlier RTL it ran for 51 minutes and was then stopped. The simulator took 11 minutes
to bind the bench's drivers to the ports, and in the 40 minutes after the test began (cycle 10) the bench printed
nothing more, so it had not seen the end of the init sweep. Its result is not known.

What was not run
----------------

``make pnr`` was not run as one target. Its units were laid out one at a time with ``make pnr-unit`` and proved with
``make eq-unit``. The parser, the A/B tracker, the frame controller and the resolver were not laid out again on the
final RTL, the symbol lookup has no timing or equivalence result because it does not route, and the leg state's
layout was stopped in the router. ``make gate-top`` was not run on the final netlist.
