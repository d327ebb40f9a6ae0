Physical design
===============

Sunangelo-INAV is synthesized at the slow corner of ASAP7 and laid out in the stock OpenROAD flow at 320 MHz
(3,125 ps). The whole design is far past 40,000 cells, so it is laid out unit by unit, every unit from the same
settings (``syn/config.mk``) and the same constraints (``syn/sng_top.sdc``). A unit passes when every net is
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
   * - Maximum output delay
     - 1,000
     - A third of the period is left to the receiving unit for its input logic and setup
   * - Minimum output delay
     - -20
     - The receiving register needs 20 ps of hold after the edge

Port delays refer to the virtual clock ``clk_neighbour`` of the same period. The neighbouring units sit on the
same clock tree as the unit under layout, so the flow gives the virtual clock the latency of the built tree at
every step after clock tree synthesis. Without that, every input would seem to arrive a full tree latency early,
and hold repair would fill a large unit with buffers.

Synthesis
---------

``make synth`` synthesizes the default build (``rtl/sng_default.f``, top ``sng_top``) with the slow-corner RVT
cells and the Liberty models of the four memory macros, the cell and macro LEF files and the SDC. It writes the
netlist, the synthesis log and a reference for the equivalence check to ``build/synth/sng_top/``, then prints the
worst setup slack, the worst path, the cell count and the area. It fails on negative setup slack or on a report
that is missing or cannot be read.

The slack that decides is the synthesis estimate of the layout. It counts the buffers and sizes that the layout
will add. The slack of the netlist as written is printed beside it, but it is no guide, because it times every
high-fanout net unbuffered (a reset or an address net of 60 loads alone shows several nanoseconds).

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
final DEF that have two or more connections and no routed wire.

.. list-table::
   :header-rows: 1

   * - Unit
     - Why it is laid out
   * - ``sng_ingress_parser``
     - The first unit of every lane, with its lane FIFO in a register-file macro
   * - ``sng_fanout``
     - The pricing slice unit with the 32x33 multipliers and the membership lists, the largest that fits
   * - ``sng_xbar``
     - The crossbar and iSLIP scheduler
   * - ``sng_accum_bank``
     - One accumulator bank, with its rows in register-file macros

The settings are the same for every unit: both corners (``CORNERS = WC BC``, setup and hold timed at each), the
four macros as ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``, a core utilization of 25% and a placement density of
0.60, a macro halo of 2 um, and macros allowed without GDS cells (``GDS_ALLOW_EMPTY = fake.*``).

``make gate-reset`` runs the synthesized netlist of ``sng_fanout``, the largest unit laid out, in the simulator
from unknown values, with the cell models of the kit and the macro models in ``dv/models/``. It holds the reset
for 16 cycles with every input idle and every data input unknown, and fails if any control output (ready, valid,
``init_done``, drain and host handshakes) is unknown at the end of the reset, during the init sweep or in the 64
cycles after ``init_done``.

Results
-------

Synthesis of each unit, by ``make synth-unit`` at the slow corner (slack by the layout estimate):

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst setup slack (ps)
     - Cells
     - Area (um2)
     - Worst path
   * - ``sng_ingress_parser``
     - 16.7
     - 6,416
     - 1,851
     - ``s1_pos_q`` to the UDP checksum accumulator ``u_udp_csum.acc_q``
   * - ``sng_symbol_lookup``
     - 496.1
     - 12,994
     - 28,213
     - ``u_update.cur_way_q`` to ``u_update.cur_bucket_q``
   * - ``sng_leg_state``
     - 4.1
     - 34,211
     - 48,985
     - ``s1_leg_q`` to ``s2_mem_write_q``
   * - ``sng_fanout``
     - 38.1
     - 34,525
     - 115,579
     - List macro row select ``u_list.g_macro.row_q`` to the partial product ``u_mul_ask.low_high_q``
   * - ``sng_accum_bank``
     - 127.5
     - 15,647
     - 4,952
     - ``p1_op`` to ``p2``
   * - ``sng_resolver``
     - 3.5
     - 133,500
     - 44,622
     - Input ``ctl.slot_state`` to ``u_queue.ram_count`` of a trigger queue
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
     - not built
     - 
     - 
     - ``out_q`` and the pool payload ``data_q`` are register arrays over the 4,096-bit memory limit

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
     - 377.8
     - 10.6
     - 10,580 and 4
     - 0 of 10,475
     - 0
     - proved
   * - ``sng_fanout``
     - 56.0
     - 6.0
     - 123,040 and 40
     - 0 of 83,910
     - 0
     - proved
   * - ``sng_accum_bank``
     - 491.4 after global route
     - -9.0 after global route
     - 10 macros
     - not counted
     - 820
     - not run
   * - ``sng_xbar``
     - not laid out
     - 
     - 
     - 
     - 
     - 

The slacks are the worst over both corners (setup at WC, hold at BC). The cell counts include the tap cells and
leave out the fill cells. The equivalence check of the parser and the fan-out engine lets an x of the reference
take any value, because the reference holds one. The RAM wrappers read their macro rows at a registered row
index that can pass the last row (one row in the parser's ``sng_ram_1r1w``, 20 rows in the fan-out engine's
``sng_ram_1rw``), and the parser also assigns an x constant.

The accumulator bank did not route. In both runs (core utilization 40% and 25%) the router left 820 and 905
violations, nearly all on M4 in the 2 to 3 um channels between neighbouring register-file macros, whose signal
pins sit on M4 next to their M4 power pins. The figures above are from the first run, which predates the
alignment of the port clock with the tree, so its hold slack is not comparable with the others. A wider macro
halo or a fixed macro placement with the pin edges facing the logic is needed before the bank can pass.

What was not run
----------------

``make synth`` of the whole design has not been run, because the top level still lacks the A/B tracker, the
frame controller and the crossbar in its file list.

The crossbar is neither synthesized nor laid out. Its output queues ``out_q`` (6,144 bits) and the payload of its
shared pool ``data_q`` (43,008 bits) are register arrays written at run-time indexes, which synthesis takes as
memories over the 4,096-bit limit. With the limit raised only to measure it, the crossbar came to 603,939 cells
(53,707 registers), far past what a layout unit can hold, so the pool payload has to move behind
``sng_ram_1r1w`` before the crossbar can be laid out.

The resolver (133,500 cells) is past 40,000 cells and is not laid out.
