Sunangelo-INAV interface specification
======================================

Sunangelo-INAV prices up to 1,024 exchange-traded fund baskets from four 25GbE market-data lanes and issues trade
triggers before the frame that caused them has ended. Lanes 0 and 1 carry the A and B copies of venue 0, lanes 2 and 3
those of venue 1. Each record on a lane is checked, sequenced against its twin lane, routed to one of four pricing
slices by a hash of its instrument ID, and filtered against the leg's price band. An accepted price change walks the
leg's membership list and updates every basket that holds the leg. Each updated basket is compared with the ETF's own
quote, and a trigger leaves on the trigger stream when the spread meets the basket's threshold. A basket can hold
legs quoted in other currencies, which it converts to dollars at the rates of FX legs (see Currency groups).

Records are forwarded before their frame has been checked to the end. Until its frame's verdict arrives, every change
a record makes is speculative and is undone if the frame is killed. A trigger made from such a record carries the
frame's tag, and exactly one commit or kill message follows for that tag.

The block has 1,024 baskets with eight currency groups each, 2,560 legs in each of four slices, 12,288 membership
list entries per slice and weight set, 40,960 scrubber list entries per weight set, 8 accumulator banks of 128 baskets, 64
channels per venue and 8 speculation slots. Prices are signed 32-bit integers in units of 1/10,000 of the leg's
currency, FX rates are signed 32-bit integers in units of 10\ :sup:`-8` dollar, weights are signed 32-bit share counts
per creation unit, and the values of each currency group are held in 80-bit accumulators.

Performance
-----------

The targets below hold at 320 MHz.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Measure
     - Target
   * - Tick to trigger, idle block
     - ``m_trig_tvalid`` at most 27 cycles after the beat holding byte 23 of the record is accepted, for the first
       basket on the leg's list, whatever the leg's basis, for a dollar leg, a leg of a foreign group and an FX leg
   * - Crossbar throughput
     - at least 92 percent of eight updates a cycle, all inputs backlogged, banks uniform at random
   * - Hot leg
     - a leg on all 1,024 baskets, an FX leg included, finishes its updates within 560 cycles on an otherwise idle
       block, for a tick and for a basis write, which counts from the cycle the write reaches its table
   * - Line rate
     - one-record frames back to back on all four lanes, average fan-out eight, with no frame killed for overflow,
       with no memory errors. Each read that finds one costs one or two cycles (see Correctable errors)

Tick to trigger counts rising edges of ``clk``, from the edge that accepts the beat holding byte 23 of the record to
the first edge at which ``m_trig_tvalid`` is sampled high, so a trigger sampled at the next edge counts 1. The target
holds for a record whose channel is synchronized, with ``m_trig_tready`` high.

No port shows when a walk has finished. The trigger stream carries one message a cycle, so a walk that fires ``N``
sides needs at least ``N`` cycles on the stream, and when many baskets fire, the last trigger leaves well after the
walk's last update. Each bank queues up to 128 triggering evaluations, which is every basket it holds, so one walk on
an idle block is never slowed by its own triggers. To see the end of a hot-leg walk, read view 0 (or view 3 for an FX
leg) of the leg's group in the row of the last basket on the list until it changes. The read adds the wait at the bank's background port (see Basket rows).

Clock and reset
---------------

The block has one clock, ``clk``, and one synchronous active-low reset, ``rst_n``. Every input is sampled and every
output changes on the rising edge of ``clk``. There are no clock domain crossings.

Hold ``rst_n`` low for at least one rising edge. No port accepts or offers a transfer while ``rst_n`` is low. Every
``tready``, every AXI4-Lite ready, ``bvalid``, ``rvalid``, every ``tvalid`` and ``irq`` is low in every cycle in which
``rst_n`` is low, the first cycle of the reset included. Reset returns every register to its reset value, clears every
counter and interrupt status bit, frees every speculation slot, returns every channel to unsynchronized with gap epoch
0, arms both sides of every basket, clears every rebuilding flag, selects weight set 0 for every basket and aborts any
scrub, swap or table command. Work in flight is lost, including triggers not yet sent. No verdict message is sent for
a tag that was in flight, so the order-entry side must treat a reset as a kill of every provisional trigger.

After ``rst_n`` rises, every unit with memory runs an init sweep. The sweep clears the tables listed below, and
``STATUS.INIT_DONE`` rises when every sweep has finished, about 6,144 cycles later (see Memory protection). The
register block itself has no sweep, so registers can be read and written from the second cycle after reset (see Host
port). Until ``INIT_DONE`` is set, the lanes hold ``tready`` low, the table window reports busy and ignores commands,
and the trigger and NAV streams stay idle.

.. list-table:: Table contents after reset
   :header-rows: 1
   :widths: 30 70

   * - Table
     - After the init sweep
   * - Symbol table
     - empty (every place all zero)
   * - Leg configuration
     - all zero, so every list pointer has count 0
   * - Leg basis
     - 0
   * - Leg state
     - all zero (no price, no reference, gap epoch 0)
   * - Accumulator rows
     - all zero, every group's values and rates included
   * - Basket configuration
     - all zero, so every basket is disabled
   * - Indirection table
     - entry ``i`` selects slice ``i mod 4`` (reset value, not swept)
   * - Membership lists, scrubber lists and basket words, both sets
     - all zero

Top-level ports
---------------

.. list-table::
   :header-rows: 1
   :widths: 28 8 10 54

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock, 320 MHz
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``s<n>_axis_tdata``
     - in
     - 128
     - lane ``n`` (0 to 3) frame data, first byte in bits 7:0
   * - ``s<n>_axis_tkeep``
     - in
     - 16
     - byte enables, bit ``i`` for bits ``8i+7:8i``
   * - ``s<n>_axis_tlast``
     - in
     - 1
     - last beat of the frame
   * - ``s<n>_axis_tuser``
     - in
     - 1
     - on the last beat, the MAC found the FCS bad
   * - ``s<n>_axis_tvalid``
     - in
     - 1
     - beat valid
   * - ``s<n>_axis_tready``
     - out
     - 1
     - beat accepted when high with ``tvalid``
   * - ``s_axil_*``
     - 
     - 
     - AXI4-Lite slave, 16-bit address, 32-bit data (``awaddr``, ``awprot``, ``awvalid``, ``awready``, ``wdata``,
       ``wstrb``, ``wvalid``, ``wready``, ``bresp``, ``bvalid``, ``bready``, ``araddr``, ``arprot``, ``arvalid``,
       ``arready``, ``rdata``, ``rresp``, ``rvalid``, ``rready``)
   * - ``m_trig_tdata``
     - out
     - 64
     - trigger or verdict message (``trig_msg_t``)
   * - ``m_trig_tvalid``
     - out
     - 1
     - message valid
   * - ``m_trig_tready``
     - in
     - 1
     - message taken when high with ``tvalid``
   * - ``m_nav_tdata``
     - out
     - 384
     - NAV message (``nav_msg_t``)
   * - ``m_nav_tvalid``
     - out
     - 1
     - message valid
   * - ``m_nav_tready``
     - in
     - 1
     - message taken when high with ``tvalid``
   * - ``irq``
     - out
     - 1
     - interrupt, active high level

Market-data lanes
~~~~~~~~~~~~~~~~~

Each lane is an AXI4-Stream slave that carries one Ethernet frame per packet, FCS bytes included. ``tkeep`` must be
all ones on every beat but the last, and contiguous from bit 0 on the last. A beat transfers when ``tvalid`` and
``tready`` are both high. Once ``INIT_DONE`` is set, ``tready`` is high in every cycle, so a lane never applies
backpressure. Frames that the block cannot take are dropped or killed instead. ``tuser`` is read on the last beat
only. The block does not compute the CRC and relies on the MAC's verdict in ``tuser``.

The output streams
~~~~~~~~~~~~~~~~~~

The trigger and NAV streams are AXI4-Stream masters without ``tkeep`` or ``tlast``. Once ``tvalid`` is high, it stays
high and ``tdata`` stays stable until the message is taken. You should keep ``m_trig_tready`` high. The block is
lossless from the lane record queues onwards, so backpressure on the trigger stream fills the trigger queues, stalls
the banks and finally kills frames on the lanes for overflow. Backpressure on the NAV stream only slows publishing.

Host port
~~~~~~~~~

The AXI4-Lite slave takes one write and one read at a time. Its ready outputs are driven from registers, gated by
``rst_n``. They never depend on a valid in the same cycle, but follow ``rst_n`` in the same cycle. A ready is high
while its channel is free and ``rst_n`` is high, before any valid arrives, and falls in the cycle after its handshake.
The table gives the cycles in which each ready is low.

.. list-table:: Ready outputs of the host port
   :header-rows: 1
   :widths: 16 42 42

   * - Ready
     - Low from
     - High again from
   * - ``awready``
     - the cycle after the address handshake of a write
     - the cycle after that write's response handshake (``bvalid`` and ``bready`` high)
   * - ``wready``
     - the cycle after the data handshake of a write
     - the cycle after that write's response handshake
   * - ``arready``
     - the cycle after the address handshake of a read
     - the cycle after that read's data handshake (``rvalid`` and ``rready`` high)
   * - every ready
     - the cycle in which ``rst_n`` falls (a ready follows ``rst_n`` in the same cycle)
     - the second cycle after reset

A write needs both its address and its data, which may come in the same cycle or in either order in different cycles.
The slave holds whichever comes first, with its ready low, until the other arrives. The register is written in the
cycle after the later of the two handshakes, and ``bvalid`` rises two cycles after that handshake. A read's data is
in ``rdata`` with ``rvalid`` high two cycles after its address handshake. ``bvalid`` and ``rvalid`` stay high, and
``bresp``, ``rdata`` and ``rresp`` stay stable, until the response is taken. With the valids and ``bready`` and
``rready`` held high, the slave takes a write every third cycle and a read every third cycle, and the two channels do
not wait for each other.

Every ready, ``bvalid`` and ``rvalid`` is low in every cycle in which ``rst_n`` is low, from the first cycle of the
reset on, so no handshake takes place in reset. The readies stay low in the first cycle after reset (the first cycle
with ``rst_n`` high) and rise in the second, which is the first cycle in which a handshake can take place. A master
that is not reset with the block can keep its valids high through the reset, and its requests are then taken in the
second cycle after it. A response that is outstanding when reset starts is lost.

Address bits 1:0 and the ``prot`` signals are ignored. Byte strobes are honored on every register. An address that is
not in the register map returns ``SLVERR`` (a read then returns 0), and every other access returns ``OKAY``. If the
address handshake of a read falls in the same cycle as the later handshake of a write to the same register, the read
may return the value before or after the write.

Frames
------

A lane takes Ethernet II frames with at most one 802.1Q tag, IPv4 with a header of 20 to 60 bytes (options are
skipped) and UDP. The UDP payload is a whole
number of 32-byte records. A one-record frame is 78 bytes untagged or 82 bytes tagged, FCS included, and is the
minimum-size frame for line-rate traffic.

The lane filter of each lane passes a frame when all of these hold:

- ``LANE_CTRL.LANE_ENABLE`` is set for the lane.
- The frame carries no VLAN tag and ``LANE_CTRL.VLAN_REQUIRED`` is clear for the lane, or it carries a tag whose VID
  equals ``LANE_FILTER.VLAN_ID``.
- The IPv4 header has no fragment offset and no more-fragments flag (``DF`` may be set).
- The UDP destination port equals ``LANE_FILTER.UDP_PORT``.

The lane settings (``LANE_ENABLE``, ``VLAN_REQUIRED``, ``LANE_FILTER`` and ``MAX_FRAME``) are sampled in the cycle
after the frame's first beat is accepted and held until the frame ends. A change therefore applies from the next frame
on and never affects a frame already in progress.

Frame checks
~~~~~~~~~~~~

A frame can be dropped or killed. A dropped frame is discarded before any of its records leaves the lane. A killed
frame may already have sent records onwards, and every change they made is undone. A frame is killed at most once and
as early as the lane knows. The rest of a dropped or killed frame is accepted and discarded up to ``tlast``.

Each frame counts ``FRAME`` once at its end and at most one of the reasons below. Each check is made on the beat that
holds the byte given in the table, and the first reason found as the beats arrive counts. Where several are found on the
same beat, the one listed first counts. The order of the rows is therefore not the order in which the checks are made.
For example, a frame with a wrong IPv4 protocol and a wrong header checksum counts ``DROP_TYPE``, because byte 9 of the
IPv4 header arrives on an earlier beat than the end of the header. Offsets below are from the start of the frame (0
first) or from the start of the named header, which moves by 4 bytes when the frame carries a VLAN tag. Counter names
are the parser counters in the register map.

.. list-table::
   :header-rows: 1
   :widths: 16 36 22 26

   * - Counter
     - Condition
     - Found on the beat holding
     - Action
   * - ``DROP_RUNT``
     - frame under 64 bytes (no other reason is counted for it)
     - the last byte
     - dropped
   * - ``DROP_FILTER``
     - lane disabled
     - the first byte
     - dropped
   * - ``DROP_FILTER``
     - VLAN tag missing while required, or with another VID
     - byte 13, or byte 15 for a tagged frame
     - dropped
   * - ``DROP_TYPE``
     - EtherType after the optional tag is not IPv4 (0x0800)
     - byte 13, or byte 17 for a tagged frame
     - dropped
   * - ``DROP_IP_HEADER``
     - IPv4 version not 4 or IHL under 5
     - IPv4 byte 0
     - dropped
   * - ``DROP_IP_HEADER``
     - IPv4 header checksum wrong
     - the last byte of the IPv4 header
     - dropped
   * - ``DROP_TYPE``
     - IPv4 protocol not UDP (17)
     - IPv4 byte 9
     - dropped
   * - ``DROP_FILTER``
     - fragment offset or more-fragments flag set
     - IPv4 byte 7
     - dropped
   * - ``DROP_FILTER``
     - UDP destination port not the lane's
     - UDP byte 3
     - dropped
   * - ``KILL_LENGTH``
     - UDP length not 8 + 32N, or IPv4 total length not 4 x IHL + UDP length
     - UDP byte 5
     - killed (no record has left yet, so only counted)
   * - ``DROP_EMPTY``
     - UDP length 8, no records
     - UDP byte 5
     - dropped
   * - ``KILL_MAXLEN``
     - the frame grows past ``MAX_FRAME`` bytes
     - byte ``MAX_FRAME``
     - killed, and no record is queued from that beat on
   * - ``KILL_OVERFLOW``
     - a record finds the lane record queue full (64 records held at the start of the cycle)
     - byte 23 of the record
     - killed, the record is not queued
   * - ``KILL_TIMEOUT``
     - no beat for ``FRAME_TIMEOUT`` cycles inside a frame
     - none, found when the timer expires
     - killed
   * - ``KILL_TRUNC``
     - the frame ends before the IPv4 datagram and 4 FCS bytes
     - the last byte
     - killed
   * - ``KILL_FCS``
     - ``tuser`` high on the last beat
     - the last byte
     - killed
   * - ``KILL_UDP_CSUM``
     - UDP checksum non-zero and wrong
     - the last byte
     - killed

A kill takes effect on the beat where it is found. If the frame has queued no record by the end of that beat, the kill
is only counted, because such a frame takes no number and sends no verdict. The reason is counted at the frame's end,
together with ``FRAME``, even when it was found earlier, so a frame killed by the timer is counted only when its
``tlast`` arrives.

A record is queued on the beat that holds its byte 23 as long as no reason has been found on an earlier beat. On the
beat that crosses ``MAX_FRAME`` no record is queued, even one whose byte 23 lies before the limit. The checks of the
last beat come after the record, so a record whose byte 23 is on the last beat of a truncated frame is queued and
then killed with its frame. Every byte that the last beat carries counts for this, the FCS bytes included.

Bytes between the end of the IPv4 datagram and the FCS are Ethernet padding and are ignored. A frame that passes
every check commits at ``tlast``. ``RECORD`` counts every record placed in the lane record queue.
``FRAME_TIMEOUT`` 0 turns the timer off.

Record format
~~~~~~~~~~~~~

A record is 32 bytes. Multi-byte fields are big-endian and prices are two's complement.

.. list-table::
   :header-rows: 1
   :widths: 12 12 22 54

   * - Offset
     - Size
     - Field
     - Meaning
   * - 0
     - 1
     - type
     - 1 quote, 2 trade, 3 halt, 4 resume, 5 snapshot, 6 heartbeat
   * - 1
     - 1
     - flags
     - bit 0 ``HALTED`` (snapshots only), other bits ignored
   * - 2
     - 2
     - channel
     - channel within the venue, 0 to 63
   * - 4
     - 4
     - sequence
     - channel sequence number
   * - 8
     - 8
     - instrument
     - 64-bit instrument ID
   * - 16
     - 4
     - px0
     - bid (quote, snapshot) or trade price (trade)
   * - 20
     - 4
     - px1
     - ask (quote, snapshot) or trade size (trade, ignored)
   * - 24
     - 8
     - source time
     - ignored

The price fields end at byte 23. A record enters the lane record queue as soon as the beat holding its byte 23 is
accepted, without waiting for bytes 24 to 31. Halt, resume and heartbeat records ignore px0 and px1.

.. list-table:: Record types
   :header-rows: 1
   :widths: 18 82

   * - Type
     - Meaning
   * - quote
     - new best bid and ask of the instrument
   * - trade
     - a print at px0, which also moves the leg's reference price
   * - halt
     - trading in the instrument stopped at the venue
   * - resume
     - trading resumed
   * - snapshot
     - full state after a gap: bid, ask and the ``HALTED`` flag
   * - heartbeat
     - takes a sequence number and carries nothing else

Frame numbers, tags and verdicts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each lane numbers the frames from which it queues at least one record. A frame takes the next 8-bit number (wrapping,
0 first after reset) when its first record enters the lane record queue. Frames that queue no record take no number
and send no verdict. A frame's tag is ``{lane, frame number bits 5:0}``, 8 bits, with the lane in the upper two bits.

Each numbered frame sends one verdict, commit or kill with its reason, on a side path that bypasses the lane record
queue. The verdict is sent at the frame's end, or as soon as a kill is known, whichever comes first. The sequencer
therefore learns the verdict even while the frame's records still wait in the queue. Records of a killed frame that
have not yet left the sequencer are discarded there and count ``KILLED``, whatever their channel or type. Records of a
frame that has committed before they reach the sequencer are forwarded as committed.

The sequencer does not forward any record of frame ``n + 64`` of a lane until the tag of frame ``n`` is free again.
The tag frees once every piece of work of frame ``n`` has drained and, if the tag appeared on a trigger, its verdict
message has been queued for the trigger stream. A tag is therefore never in flight twice.

Channels and sequencing
-----------------------

Each venue has 64 channels. A record whose channel field is 64 or more is dropped (``BAD_CHANNEL``). The channel is
checked in the sequencer, after the record has entered the lane record queue, so the record counts ``RECORD``, gives
its frame a number if it is the frame's first queued record, and the frame sends its verdict like any other. The
sequencer drops the record as soon as it reaches the lane head, without waiting for the verdict, unless a kill of its
frame has already arrived (``KILLED``). A record of an unknown type consumes its sequence number like a heartbeat, is
counted (``BAD_TYPE``) and goes no further. Heartbeats consume their sequence number and are counted (``HEARTBEAT``).
Every other record that the rules below accept is forwarded to a slice (``APPLIED``).

Each channel has a committed next sequence number ``C``, a speculative next number ``S``, an owner (the one
unverdicted frame that advanced ``S``, if any), a synchronized flag and a 16-bit gap epoch. The record at the head of
each lane is checked against its channel in every cycle. For a record with sequence number ``s``:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Action
   * - ``s < C``
     - duplicate of a committed twin, discarded (``DUPLICATE``)
   * - owned by another frame and ``s >= C``
     - waits at the lane head until the owner's verdict
   * - ``C <= s < S``, owned by its own frame
     - repeated within its own frame, discarded (``DUPLICATE``)
   * - ``s == S``, own frame not yet verdicted
     - applied speculatively, ``S = s + 1``, owner = this frame
   * - ``s == S``, own frame committed
     - applied as committed, ``C = S = s + 1``
   * - ``s > S``
     - held up to ``GAP_HOLD`` cycles for the twin lane to fill the gap, then, once its own frame has committed,
       declared a gap

Sequence numbers compare as unsigned 32-bit integers and do not wrap. ``C`` and ``S`` are 33-bit, so a record with
sequence number 0xFFFFFFFF sets them to 2\ :sup:`32`, above every sequence number. Every later record of the channel
is then a duplicate until you write the channel through the channel table.

When a frame commits, every channel it owns sets ``C = S``. When it is killed, every channel it owns sets ``S = C``, so
the twin copy of the same records then applies. Both take effect in one cycle for all channels. A record that waits
on its twin's owner is released by that owner's verdict, which arrives on the side path whatever the lanes are doing,
so the two lanes of a venue cannot deadlock on each other.

A gap is declared only for a record whose own frame has committed. While the frame is unverdicted the record waits at
the lane head, and a kill discards it without a gap. The ``GAP_HOLD`` time counts from the cycle the record reaches the
head of its lane. A declared gap accepts the record with ``C = S = s + 1``, increments the channel's gap epoch (16-bit,
wrapping), counts ``GAP`` and sets the gap interrupt. The record also counts as it would without the gap
(``APPLIED``, ``HEARTBEAT`` or ``BAD_TYPE``).

A channel starts unsynchronized after reset. The first record of an unsynchronized channel, from either lane, waits at
its lane head for its frame's verdict. If the frame commits, the channel becomes synchronized with ``C = S = s + 1``
and the record is applied as committed. Records with lower sequence numbers, from either lane, are then duplicates.
If the frame is killed, the record is discarded and the channel stays unsynchronized. You can also set a channel's
state through the channel table.

Speculation slots
~~~~~~~~~~~~~~~~~

A record forwarded before its frame's verdict needs one of 8 speculation slots, which the sequencer takes for the
frame at its first such record. If no slot is free, the record waits until a slot frees or its frame's verdict
arrives. Records forwarded after their frame committed need no slot.

A slot is freed after two drains that follow its frame's verdict. The first is the drain of the epoch that was current
at the verdict, which covers every record of the frame. The second is the drain of the epoch that is current when the
first ends, which covers the undo and status-only walks that the kill queued.

Gap epochs and stamps
~~~~~~~~~~~~~~~~~~~~~

The sequencer stamps every forwarded record with its channel's gap epoch, taken after any gap that the record itself
declared. Each leg stores the stamp of the last snapshot that rebuilt it. A leg whose stored stamp differs from its
channel's current gap epoch is suspect and not fresh. A quote or trade whose stamp differs from the leg's stored stamp
is dropped (``SUSPECT``). A snapshot stores its own stamp, so a snapshot that was sent before a gap leaves the leg
suspect. In particular, the record that declares a gap is dropped at its leg unless it is a snapshot.

Slice routing
~~~~~~~~~~~~~

A forwarded record goes to slice ``INDIRECT[slice_hash(id, HASH_SEED)]``. Records of one leg therefore always reach
the same slice, in the order the sequencer forwarded them. Records of different venues for different slices keep no
order between them. You place an instrument by computing its slice this way and choosing a free local leg index
(0 to 2,559) in that slice. Change ``HASH_SEED`` or the indirection table only while no traffic flows, and move the
affected legs to their new slices before traffic resumes.

Legs
----

Symbol lookup
~~~~~~~~~~~~~

Each slice maps a 64-bit instrument ID to its local leg index through a two-way cuckoo hash table. Way ``w`` (0 or 1)
looks in bucket ``bucket_hash(id, w)``, and each bucket has two slots, so an ID can sit in one of four places. A record
whose ID is in neither bucket is dropped (``LOOKUP_MISS``). Symbol table commands never make the lookup of another
ID miss, and an inserted ID hits from the cycle its command completes.

The table holds one copy of each way, and a lookup reads both ways in the same cycle. Symbol table commands read the
table in cycles in which the slice takes no record. A command read that has waited 64 cycles takes the next cycle
anyway, and the slice then refuses a record for that cycle, so a table command can delay a lookup by one cycle in
every 65. Writes have a port of their own and never delay a lookup.

An insert takes the first free place of its two buckets in the order way 0 slot 0, way 0 slot 1, way 1 slot 0, way 1
slot 1. If all four are held, it searches a path of resident IDs to move, starting in its way 0 bucket. At step ``k``
(0 first) the victim is the ID in the slot given by bit 1 of ``k``, or in the other slot if that place is already on
the path, and the search goes on in the victim's bucket of the other way. The path ends at the first bucket
with a free slot (slot 0 first). Each victim then moves one step along the path, starting at the free end, and the new
ID takes the place of the first victim.

The search fails when both slots of a bucket are already on the path, or when the bucket reached after the 32nd victim
has no free slot. A failed insert changes nothing, ends with ``ERROR``, counts ``INSERT_FAIL`` and sets the
insert-failure interrupt. A place with an uncorrectable error is never taken as a victim, because its ID is unknown,
and the search passes over it as over a place already on the path. Five IDs that share both buckets can never all be held, so the fifth insert fails.

.. list-table:: Answer time of a table command, in cycles after the slice takes it
   :header-rows: 1
   :widths: 40 14 16 30

   * - Command
     - Table reads
     - No lookups
     - A lookup every cycle
   * - read, search, delete, insert without moves
     - 1
     - 3
     - 67
   * - insert that moves ``n`` IDs (1 to 32)
     - ``2n + 1``
     - ``4n + 4``
     - ``132n + 68``
   * - failed insert
     - at most 33
     - at most 67
     - at most 2,179

Each table read can wait up to 64 cycles, so the answer time lies between the two columns.

Leg state
~~~~~~~~~

Each leg holds its committed bid, ask, last trade price, reference price, last update time, stored gap stamp and the
flags has-price, reference-valid, halted, rejected, stale and counted-fresh. Its configuration holds its venue and
channel, its price band, its staleness limit and one list pointer per weight set. Each leg also holds a basis, a
signed 32-bit value in price units that is 0 until the host writes it (see Basis writes). A futures leg uses it for the
future's premium over the price that its baskets should see, and an equity leg keeps it at 0, so there is no leg type.

A leg's effective bid and ask are its bid and ask minus its basis. Walks, the ETF fields, undo walks and scrub reads
carry effective prices. The filter's checks and host reads of the leg state word use the quoted prices.

A leg is fresh when it has a price, its reference is valid, and it is not halted, rejected, suspect or stale. The
counted-fresh flag records the fresh state that the baskets were last told about. A leg without a price contributes 0
to its baskets.

A record goes through the checks of its type in the order listed. The first failing check decides. The venue and
channel, killed-slot and stamp checks drop the record, and a drop leaves the leg unchanged. Every later check,
``NO_REFERENCE`` included, rejects it. A rejection sets rejected and leaves the prices, the stored stamp, halted and the
update time as they were, so a rejected snapshot stores neither its stamp nor its ``HALTED`` flag.

.. list-table::
   :header-rows: 1
   :widths: 12 40 48

   * - Record
     - Checks (counter)
     - Effect when accepted
   * - quote
     - venue and channel (``CHANNEL``, drop), killed slot (``KILLED``, drop), stamp (``SUSPECT``, drop), reference
       (``NO_REFERENCE``), zero bid or ask (``ZERO``), bid above ask (``CROSSED``), bid or ask band (``BAND``),
       effective bid or ask out of range (``RANGE``)
     - bid, ask set, has-price set, rejected and stale cleared, update time set
   * - trade
     - venue and channel, killed slot, stamp, reference, zero price, band
     - last and reference set to px0, stale cleared, update time set
   * - snapshot
     - venue and channel, killed slot, reference, zero, crossed, band, range
     - bid, ask and halted (from ``HALTED``) set, stored stamp set, has-price set, rejected and stale cleared, update
       time set
   * - halt
     - venue and channel, killed slot
     - halted set
   * - resume
     - venue and channel, killed slot
     - halted cleared

The venue and channel check compares the record's venue and channel with the leg's configuration. A price ``p`` fails
the band when ``|p - reference| > band``, computed exactly. The range check rejects a quote or snapshot whose bid
minus basis or ask minus basis lies outside -2\ :sup:`31` to 2\ :sup:`31` - 1, so that every change a walk carries
fits 33 bits. A trade moves neither bid nor ask and has no range check. A locked quote (bid equal to ask) is accepted. Only an
accepted trade moves the reference, and it does so under the same speculation as a price (committed with its frame,
restored on a kill). Quotes and snapshots never move the reference. The host loads the first reference through the leg
state table, and a leg without one rejects every price.

Staleness
~~~~~~~~~

A 16-bit time base counts up by one every ``TIME_PRESCALE + 1`` cycles. A leg becomes stale when the time base is
more than its staleness limit ahead of its update time, computed modulo 2\ :sup:`16`. A limit of 0 turns the check
off. The staleness scanner of each slice visits the legs in turn, 0 to 2,559, one leg every 16 cycles, so a sweep
takes 40,960 cycles on an idle slice. The scanner waits while the slice's walk queue is full, so a sweep can take
longer under load. It sets stale (``STALE``) where the limit has passed, and it requests a status-only walk wherever a
leg's fresh state differs from its counted-fresh flag (because it went stale or suspect, or because the host changed
its reference). A record or an undo that stores a leg's word checks the limit too, so a leg can become stale
before the scanner reaches it. ``STALE`` counts each time a leg becomes stale in leg memory: at the scanner's visit,
at a record of a frame that already has its verdict, at the commit of a frame whose records made the leg stale, or at
an undo whose restored word is past its limit. A write of the leg state word counts no ``STALE``, even on a leg past
its limit, and such a leg is counted when the scanner sets its stale flag. Stale stays set until the next accepted
quote, trade or snapshot.

Because the age wraps at 65,536 ticks, a leg that the scanner does not visit between its limit and that age looks
fresh again. Keep every staleness limit below 65,536 ticks by at least one sweep, which is 128 ticks at the default
prescale (a limit under 65,408), and by more on a slice that is often busy.

Speculation in leg state
~~~~~~~~~~~~~~~~~~~~~~~~

Leg memory holds committed state only. Each slice has a 16-entry speculation buffer holding every leg with an
uncommitted change, with its slot and its speculative values and status. A record for a leg that is in the buffer
under another slot stalls the slice until that slot has a verdict. A record under the same slot chains on the
speculative values. When the slot commits, the entry is written to leg memory. While all 16 entries are taken, a
record of a frame without a verdict waits, and holds up the slice's later records, until an entry leaves at its slot's
verdict.

When the slot is killed, the entry is dropped and leg memory keeps the committed values. If any record of the leg
walked under the slot, one undo walk of the leg is queued with the committed values (``UNDO``), and the undo restores
the committed counted-fresh flag. If none walked but the leg's fresh state no longer matches its counted-fresh flag, a
status-only walk is queued instead. Only then does the entry leave the buffer and a stalled record of that leg
proceed, so every bank sees a leg's undo before the leg's next walk. Records of a killed slot that reach leg state
later are dropped (``KILLED``).

Scrub reads share the slice's leg pipeline with records, verdicts, host commands and the scanner, so a read sees
every change that entered the pipeline before it and none that entered after. A read of a buffered leg returns the
buffered values and their slot, also while a record of another slot is stalled behind the entry. Once the undo walk
of a killed entry is queued, a read returns the committed values.

Basis writes
~~~~~~~~~~~~

A write to the ``LEG_BASIS`` table sets one leg's basis. The slice takes it at once, and it enters the slice's leg
pipeline as a host command, in order with the leg's records, scrub reads and scanner visits. While the leg is in the
speculation buffer, the write waits and holds up the slice's records behind it, as a record of another slot does,
until the entry has left the buffer (at its commit, or once its undo walk is queued). It is never refused for that.
Then:

- On a leg with a price, the write stores the new basis and forms one basis walk of the leg's list, with the change
  ``-(new basis - old basis)`` on both sides, the new effective bid and ask for the ETF entry, and no freshness change.
- On a leg without a price, the write stores the new basis and makes no walk. It is never refused for range.
- If the new basis would put the leg's committed effective bid or ask outside the signed 32-bit range, the write is
  refused with ``ERROR`` and changes nothing. The check needs only the committed prices and the new basis, so it
  refuses the write also when the old basis is uncorrectable.

A record of the leg that follows the write in the pipeline sees the new basis, so a first price right behind the
write is walked as its price minus the new basis. The write is answered once its row has been written, 3 to 5 cycles
after it leaves the wait. The wait counts toward the table command timeout. A write that times out is still carried
out when its leg leaves the buffer, and the slice takes no other leg state, configuration or basis command until it
has been.

A basis walk is applied like a tick, ETF fields included, and evaluated in every basket, but it belongs to no frame
and has no tag, so it never fires. It re-arms as a status-only walk does (see Resolver), changes no slot mask or slot
count, and raises no trigger inhibit. The next record walk of a basket fires if its condition holds. A scrub pass
captures a basis walk as any other walk, so a basis write spoils no pass. Because the basis cannot change while its
leg is in the buffer, an undo always restores values formed under the basis in force when it runs.

Currency groups
---------------

Each basket has eight currency groups, 0 to 7. Group 0 is the dollar group. It holds the dollar legs, the cash and
the ETF entry, and its rate is exactly 1. Each of groups 1 to 7, the foreign groups, holds the legs of one currency,
whose prices are in units of 1/10,000 of that currency. You bind a foreign group to the FX leg that prices its
currency by exactly one FX entry in the basket's list. A group that holds no entry stays at 0 and adds nothing.

An FX leg is an ordinary leg in every unit up to the fan-out engine. It has an ID, a channel, a price band, a
staleness limit and a basis, and its records are checked, sequenced, speculated, killed and undone like those of any
other leg. Its bid and ask are rates, in units of 10\ :sup:`-8` dollar per unit of the currency, so EUR quoted at
1.08345 dollar is 108,345,000. Its effective bid and ask (price minus basis) are the bid rate and ask rate of every
group that its FX entries name. The dollar group's rates are not stored. Wherever they are read, by the resolver, the
NAV publisher or a basket row read, they read as 100,000,000 (10\ :sup:`8`).

Like the ETF entry, an FX entry is always critical whatever its flag and adds no coverage. A foreign group
whose FX leg has no price, or is stale, halted, rejected or suspect, therefore counts its FX entry in bad-critical, and
its basket cannot fire. Basket values converted to dollars are in units of 10\ :sup:`-12` dollar (a price unit times a
rate unit). The conversion is given under Resolver.

Walks
-----

Every record that changes a leg's bid, ask or fresh state becomes one walk of the leg's membership list for the
active weight set. A walk carries the changes of the effective bid and ask (new minus old, 33-bit), the new effective bid and ask,
and a freshness change: gain, loss or none, relative to counted-fresh, which the walk then updates. For a leg that
already had a price the changes equal those of the quoted prices, and a leg's first price is walked as its price minus
its basis. Basis writes make walks of their own (see Basis writes). A trade, halt or resume walks only
if it changes the fresh state. A quote or snapshot that changes neither effective price nor the fresh state makes no
walk and evaluates no basket.

A walk made by a record is evaluated in every basket like a price change, whatever the record's type and even when it
moves no price, so it can fire. A resume or trade that makes a leg fresh again can therefore fire a basket that was
waiting only for that leg, and the trigger carries the record's tag. A loss of freshness raises the trigger inhibit
(see Trigger inhibit), so a halt never fires.

Membership lists are leg-major and in ascending basket order, two 48-bit entries to a row. An entry holds a kind
(normal, ETF or FX), a critical flag, a signed weight, a basket and a currency group. A list pointer gives the first row and the entry count. The walk reads
entries first row first, entry 0 before entry 1, and ignores entry 1 of the last row when the count is odd. A leg may
appear at most once per basket in one list. Each basket has exactly one ETF entry, on the ETF's own leg, in group 0,
whose weight is the creation-unit size (CU, positive). A normal entry adds to the values of its own group. An FX entry
names the foreign group whose rates its leg sets, and its weight is ignored (write 0).

.. list-table:: What one list entry adds to its basket
   :header-rows: 1
   :widths: 22 78

   * - Entry
     - Effect of a walk with changes ``db``, ``da`` and new effective prices ``bid``, ``ask``
   * - normal, weight ``w >= 0``
     - group bid value += ``w * db``, group ask value += ``w * da``
   * - normal, weight ``w < 0``
     - group bid value += ``w * da``, group ask value += ``w * db`` (a short leg takes the opposite side)
   * - freshness gain
     - coverage += ``|w|``, and bad-critical -= 1 if the entry is critical
   * - freshness loss
     - coverage -= ``|w|``, and bad-critical += 1 if the entry is critical
   * - ETF entry
     - scaled ETF bid = ``CU * bid``, scaled ETF ask = ``CU * ask``, raw ETF bid and ask = ``bid``, ``ask``
       (overwritten, 64-bit and 32-bit), bad-critical -= 1 on a gain and += 1 on a loss, no coverage
   * - FX entry
     - group bid rate = ``bid``, group ask rate = ``ask`` (overwritten), bad-critical -= 1 on a gain and += 1 on a
       loss, no coverage

The ETF and FX entries are always critical whatever their flag. The ETF fields and the rates hold effective prices,
so a basis on the ETF's own leg also moves the price that a trigger carries, and a basis on an FX leg moves its
groups' rates. An undo walk uses the same list, order and crossbar inputs as the walk it reverses, with the changes
negated and the committed effective prices for the ETF and FX entries, provided the leg's list pointer has not changed
in between (see Leg configuration). A status-only walk carries no price change and leaves the ETF fields and the rates
as they are. A walk that carries a scrub pass's capture mark (see Scrubber and weight swap) passes the mark on
to every update it makes, ETF and FX entries included.

Bank ``basket mod 8`` holds a basket, at row ``basket / 8``, so an ascending list rotates across the banks. Updates to
one basket from different legs meet in its bank in an order that is free. Sums do not depend on it, so the final values
do not either, but the evaluations in between do.

Crossbar
~~~~~~~~

Each fan-out engine feeds two crossbar inputs, entry ``2k`` of a walk to the first and entry ``2k+1`` to the second,
and the crossbar delivers every update to its bank unchanged. Updates from one input to one bank keep their order.
Updates that wait for a bank are held in a pool of side-buffer entries that the eight inputs share. Each input keeps
one entry of its own, so an undo walk can always move, and none takes more than its cap. An input that cannot store
an update stalls its fan-out engine.

A bank that stops taking updates, for example behind a full trigger queue, soon stalls every fan-out engine whose
walks reach it. An engine sends a walk's updates in list order and cannot pass one that finds no room, so once the
updates waiting for the blocked bank have filled the shared entries, each engine stops within a few entries, at its
next update for that bank. Inputs whose walks have no update for that bank go on using their own entry only. How
the pool is shared under one blocked bank therefore makes no difference to the block as a whole. No update is lost
or reordered while the bank is blocked, and the block recovers as soon as the bank takes updates again.

Accumulators
~~~~~~~~~~~~

Each basket holds the scaled and raw ETF bid and ask, coverage (48-bit, the sum of ``|w|`` over fresh normal entries)
and bad-critical (16-bit signed, the number of critical entries whose leg is not fresh). For each of its eight groups
it also holds a bid value and an ask value (80-bit, wrapping modulo 2\ :sup:`80`, in carry-save form) and, for groups
1 to 7, a bid rate and an ask rate (signed 32-bit). When nothing is in flight, every basket satisfies, for the normal
entries of each group ``g`` of its active weight set,

- bid value\ :sub:`g` = cash\ :sub:`g` + Σ\ :sub:`w≥0` ``w * bid`` + Σ\ :sub:`w<0` ``w * ask``
- ask value\ :sub:`g` = cash\ :sub:`g` + Σ\ :sub:`w≥0` ``w * ask`` + Σ\ :sub:`w<0` ``w * bid``

with the committed effective leg prices (price minus basis), modulo 2\ :sup:`80`, where cash\ :sub:`0` is the cash and
cash\ :sub:`g` is 0 for a foreign group. The rates of a foreign group are the committed effective bid and ask of the
leg of its FX entry (0 for a leg without a price). The values are read as signed 80-bit numbers (see Resolver) and are
exact whenever the true value fits that range. A frame killed for any reason leaves every leg and every one of these
fields bit-identical to its state before the frame.

An update adds to its own group's values, or overwrites its group's rates for an FX entry, and changes the basket's
other fields as before. The bank takes one update a cycle whatever the sequence of baskets and groups. Each applied
update sends one evaluation of the basket to the resolver, which carries the update's group with its new values and
rates.

While a scrub pass of one of its baskets is open, the bank keeps a capture row for that basket. It holds each group's
values in the row's carry-save form and its rates with a flag that shows whether a walk of the pass has written them,
coverage, bad-critical, the four ETF fields with their own written flag, and a change for each slot count. An update of the pass basket that carries the pass's
mark is added to the capture row in the same access that adds it to the basket's row, with the same 3:2 merge, so
the two move together even when updates of the basket follow each other on consecutive cycles. Updates without the
mark, with another pass number or of another basket reach the row only. Only ticks, undos and basis walks set the
written flags, of the ETF fields for the ETF entry and of the group's rates for an FX entry, because a status-only walk
never writes the ETF fields or the rates. A bank keeps one capture row, so the scrubber opens at most
one pass per bank at a time.

A pass command is applied in the bank's update pipeline in the order the bank takes it, between two updates.

.. list-table:: Pass commands
   :header-rows: 1
   :widths: 14 86

   * - Command
     - Effect in the bank
   * - open
     - names the pass basket and pass number, clears the capture row and starts capturing, and sets rebuilding for a
       swap
   * - check
     - compares the row with the command's values plus the capture row, writes that sum on a mismatch or for a swap,
       and stops capturing (see below)
   * - abort
     - stops capturing and changes nothing in the row, so an aborted swap leaves the basket rebuilding

A check compares every group's values modulo 2\ :sup:`80`, coverage and bad-critical with the command's values plus
the capture row, and the ETF fields and each foreign group's rates with the capture row's where their written flag is
set, and with the command's otherwise. The capture row counts only when the check's basket and pass number are those of the open pass. For a swap,
the check also sets each slot count to the command's count plus the capture row's change, sets the slot's mask bit
where that count is not 0, keeps mask bits that were already set, and clears rebuilding. A check sends eight
evaluations of the basket to the resolver (kind ``FIX``), one for each group in the order 0 to 7, and such an
evaluation never fires. The first seven are refresh evaluations (see Resolver). The check can hold the bank's updates
for up to one cycle per group. The bank
answers every command once, after it has been applied, with the command and, for a check, whether it found a
mismatch.

The ports cannot bring a group near the ends of that range. A basket holds at most 10,240 legs (2,560 in each slice),
a weight times a price is at most 2\ :sup:`62` in magnitude, and cash is 64-bit. The true bid and ask values of a group
therefore stay below 2\ :sup:`63` + 10,240 x 2\ :sup:`62` in magnitude, which is less than 2\ :sup:`76`, and are always
exact. Values on the way, with some walks of a basket applied and others not, keep to the same bound. This assumes the use that the
tables call for: each leg at most once in a basket's list, baskets initialized only while their legs hold no price, and
leg state written in full only before that. A full leg state write to a leg whose baskets are live moves its price
without a walk, so the basket's values are off by the difference from then on until the scrubber corrects the
basket.

Resolver
--------

The resolver evaluates a basket after every update that reaches it. It first converts each group to dollars. A
group's bid value ``vb`` and ask value ``va`` are each read from their carry-save pair as ``(sum + carry) mod
2``\ :sup:`80` taken as a signed 80-bit number. Note that this is not the plain sum of the two words read as signed
numbers: a sum and a carry of 0x8000_0000_0000_0000_0000 each, for example, stand for 0. With the group's bid rate
``rb`` and ask rate ``ra``, and all arithmetic exact, the converted values are

.. list-table:: Conversion of group ``g``
   :header-rows: 1
   :widths: 30 35 35

   * - Value
     - Value at or above 0
     - Value below 0
   * - converted bid ``cb``\ :sub:`g`
     - ``vb * rb``
     - ``vb * ra``
   * - converted ask ``ca``\ :sub:`g`
     - ``va * ra``
     - ``va * rb``

so a long holding is worth the bid rate on the bid side and a short one the ask rate. The basket's values are
``Vbid`` = Σ\ :sub:`g` ``cb``\ :sub:`g` and ``Vask`` = Σ\ :sub:`g` ``ca``\ :sub:`g`, in units of 10\ :sup:`-12` dollar.
Because a group's value stays below 2\ :sup:`76` in magnitude and a rate below 2\ :sup:`31`, a converted value stays
below 2\ :sup:`107` and ``Vbid`` and ``Vask`` below 2\ :sup:`110`, so the sums are exact. The conditions scale the
ETF terms and the thresholds by 10\ :sup:`8` to the same unit:

- buy ETF holds when ``Vbid - (CU * etf_ask + buy_threshold) * 10^8 >= 0``
- sell ETF holds when ``(CU * etf_bid - sell_threshold) * 10^8 - Vask >= 0``

Here ``CU * etf_ask`` and ``CU * etf_bid`` are the scaled ETF fields. A basket that holds only dollar legs has
``Vbid`` = 10\ :sup:`8` x ``vb`` and ``Vask`` = 10\ :sup:`8` x ``va`` of group 0, so for it the conditions are
``vb - CU * etf_ask >= buy_threshold`` and ``CU * etf_bid - va >= sell_threshold``.

The resolver keeps each basket's converted groups between evaluations and converts, in each evaluation, only the
group that the evaluation carries. Every change of a group's values or rates reaches the resolver as an evaluation of
that group, so this has no effect that the ports show. Each evaluation decides as if every group had been converted
from the bank's values at the time of its update.

A pass check can change every group at once, so it sends eight evaluations, one for each group. All but the last of
them are refresh evaluations, which update the resolver's copy of their group and then neither fire, change arming nor
count ``BLOCKED``. A host row write sends a single refresh evaluation of group 0, which also sets every other group's
copy to 0.

A side fires when its condition holds, ``CTRL.TRIGGER_ENABLE`` is set, the basket is enabled and not rebuilding, its
coverage is at least its coverage threshold, its bad-critical count is 0, the trigger inhibit is off, the purity rule
allows it and the side is armed. If both sides fire in one evaluation, the buy trigger comes first. A buy trigger
carries the raw ETF ask as its price and a sell trigger the raw ETF bid. The trigger carries the tag of the update's
frame.

Arming is kept per basket and side. Both sides are armed after reset. Firing disarms the side. An evaluation that
finds the condition false re-arms it, also while other slots in the basket's mask are speculative, because the purity
rule keeps a side from firing but not from being re-armed. An evaluation that is inhibited changes nothing, and
neither does one whose condition holds but that may not fire, or one that meets a killed slot with a non-zero count
in the mask. Undo, status-only, basis and scrubber updates never fire, but they do re-arm, refresh evaluations
excepted. No trigger is made for an
update whose slot has been killed by the time it is evaluated, and such an update changes no arming. Undo updates
are the exception. Their own killed slot blocks them only while the basket's count for that slot is non-zero, so of a
slot's undos only the one that brings the count to zero can re-arm.

An arm change is provisional on the slots of the basket's mask that are speculative when it is made, the
evaluation's own slot included. It is kept when they all commit and reversed when any of them is killed. While a
side's change is provisional, an evaluation whose speculative slots are not the same set leaves that side as it is.
For example, a trigger fired from a killed A copy is followed by a kill message, and its side is armed again for the
good B copy. A basis walk that re-arms a side while a frame's slot is in the mask is reversed if the frame is killed,
so the killed frame cannot make the side fire twice, and kept if the frame commits.

Trigger purity
~~~~~~~~~~~~~~

Each basket keeps an 8-bit mask of the slots that have contributed to it. Speculative and undo updates set their slot's
bit, and a slot's bit is cleared in every basket when the slot is freed. The bank also counts, per basket and slot,
the legs whose speculative walk has reached the basket and whose undo has not. A leg counts once per slot however
often it ticked under the slot: its first walk under the slot adds one and its single undo takes one off. A killed
slot therefore stops blocking a basket once the undo of each of its legs has reached it.

An update may fire only if no other slot in the mask is still speculative, and no killed slot in the mask has a
non-zero count. The rule is judged with the mask and the slot states of the same moment, so a slot that is freed and
taken by another frame while an update of the basket is on its way does not block that update. Committed slots never
block. A blocked evaluation is not retried, and the next update of the basket
evaluates again. ``BLOCKED`` counts every side that would have fired but for the purity rule, a killed slot of its own
or the trigger inhibit.

Trigger inhibit
~~~~~~~~~~~~~~~

A leg's loss of freshness reaches a basket only when its walk does, so a global trigger inhibit is held while such a
change is on its way. It is raised by every walk request that removes a leg's freshness, until everything requested
up to then has drained. It is also raised by a declared gap, until every slice's scanner has finished a sweep begun
after the gap. During that sweep a scanner does not skip a leg that is in the speculation buffer. It revisits the leg
after the entry leaves and finishes the sweep only then. Expect no trigger for one full sweep after a gap.

Drain epochs
~~~~~~~~~~~~

Work is grouped into four drain epochs. The current epoch advances every 32 cycles when the next one is empty. Every
record, walk and update carries the epoch that was current when it was made, and undo and status-only walks take the
epoch current when they are requested. An update retires when the resolver has evaluated it and any trigger it made
has left the trigger stream. An epoch has drained when it is not current and no record, walk, update or trigger of it
remains anywhere in the block, and it counts as drained only once every older epoch has drained as well. Verdict
messages, slot release, tag reuse, the scrubber and the inhibit wait on drained epochs.

Trigger stream
~~~~~~~~~~~~~~

Each message is one 64-bit ``trig_msg_t``.

.. list-table::
   :header-rows: 1
   :widths: 14 18 68

   * - Bits
     - Field
     - Meaning
   * - 63:62
     - kind
     - 0 trigger, 1 commit, 2 kill
   * - 61:54
     - tag
     - bits 61:60 lane, bits 59:54 frame number bits 5:0
   * - 53:44
     - basket
     - basket number (0 in a verdict message)
   * - 43
     - side
     - 0 buy ETF, 1 sell ETF (0 in a verdict message)
   * - 42:32
     - reserved
     - 0
   * - 31:0
     - price
     - ETF limit price, signed (0 in a verdict message)

Every trigger is provisional until its tag's verdict message. Exactly one verdict message, commit or kill, is sent for
each tag that appeared on at least one trigger, and it follows the last trigger with that tag. It is sent once the
frame has its verdict and all work of the frame has drained. No verdict message is sent for a tag without a trigger. A
tag's verdict message precedes every trigger of the tag's next use. Triggers of different baskets keep no order
between them. Triggers of one basket leave in the order of the evaluations that made them. ``TRIGGER``, ``COMMIT`` and
``KILL`` count the messages of each kind as they leave.

Scrubber and weight swap
------------------------

When ``CTRL.SCRUB_ENABLE`` is set, the scrubber checks the baskets in ascending order, 0 to 1,023, in repeated rounds,
leaving ``SCRUB_INTERVAL`` idle cycles between two checks. Each check is one pass over the basket's list in the
scrubber's basket-major table of the basket's active weight set. A pass never waits for the basket to be quiet, so it
finishes under any traffic.

A pass over basket ``B`` runs as follows.

1. The pass opens in ``B``'s bank. From then on the bank keeps a capture row for ``B`` beside the basket's own row,
   cleared at the open.
2. The scrubber reads every leg of the list, in list order, from the slices. A read is an operation of the slice's leg
   pipeline, ordered with the leg's records, and it returns the leg's newest effective bid and ask (0 for a leg
   without a price) and counted-fresh flag, the speculative values when the leg has an uncommitted change. It never waits for a speculation slot to resolve.
3. Every change to ``B`` that a slice forms after it has read the changed leg in this pass is added to the capture row
   as well as to the basket's row, in the same bank access. This covers ticks, undo walks, basis walks and status-only walks alike.
   The slice marks a walk when its leg has already been read in the pass.
4. From the reads, the weights and the set's cash the scrubber recomputes each group's bid and ask values by the
   invariant under Accumulators (group 0 adds the cash), each foreign group's rates as the read effective bid and ask
   of its FX entry's leg (0 for a leg without a price, and both rates 0 for a group without an FX entry), coverage and
   bad-critical from the counted-fresh flags, with FX entries always critical and adding no coverage, and the ETF fields
   from the list's ETF entry (all four 0 when the list has none).
5. After the last read the scrubber waits until every drain epoch that was not drained at that point has drained, so
   that every change formed before its leg's read has reached the row.
6. One check access then passes through the bank's update pipeline. It compares the row with the recomputed values
   plus the capture row, every group included. The ETF fields and each group's rates are compared with the capture
   row's where a walk in the pass has written them, and with the recomputed ones otherwise. A match counts ``PASS``. A mismatch writes the recomputed values plus
   the capture row into the row, counts ``CORRECT`` and sets the scrub-correction interrupt.
7. The pass closes once the check has been applied. Later changes reach the corrected row as usual.

A correction therefore never erases a change that arrived during the pass, and a basket that ticks during its pass is
still checked. Slot masks, slot counts and arming are not changed by a scrub check.

The scrubber needs each basket's list sorted by slice and then by local leg index, strictly ascending, so that each
leg appears at most once. An entry out of that order, or with a local leg index of 2,560 or more, ends the pass
without a check. It counts ``ORDER``, and the scrubber goes on with the next basket.

A list must also bind its groups as the membership lists do. A list in which a foreign group has normal entries but no
FX entry, a group has two or more FX entries, an FX entry is in group 0 or the ETF entry is outside group 0 ends the
pass in the same way, without a check, and counts ``FX_LIST`` instead. A foreign group with neither normal entries nor
an FX entry is unused and allowed, and so is an FX entry in a group without normal entries.

The following table commands spoil a pass of basket ``B``: a write to ``B``'s entries or ``B``'s word in the scrubber
tables of the set being read, a write to a membership list row with an entry for ``B``, an initialization of ``B``'s
row, and every leg configuration write, symbol insert, delete or write and indirection table write, because these can move a
leg. A basis write spoils no pass. A pass does not open while such a command is in progress. One accepted while the pass is open, up to the moment
its check is sent, aborts it. An aborted pass counts ``RETRY`` and changes nothing in the row. The scrubber then waits
for one drain barrier and starts a new pass of the same basket. A pass that ends for ``ORDER`` waits for a drain barrier
in the same way before the next basket.

A spoiling command written after the check has been sent is held, with ``BUSY`` set, until the bank has applied the
check, and only then runs. The check carries values read before the command, so it would otherwise write them over the
command's effect. The held command then completes as usual, and the pass counts ``PASS`` or ``CORRECT`` as if the
command had come after it. The scrubber decides on each command in the cycle it is announced (see Table window) and
gives its verdict in the next cycle. A command announced up to and including the cycle in which the check is sent aborts
the pass, and one announced later, before the bank answers the check, is held. The held command reaches its table two
cycles after the bank answers the check. The hold is under 10 cycles unless the resolver stalls the bank, and it counts
toward the table command timeout. Commands that spoil no pass in progress, reads among them, are never held.

A read takes a free slot of its slice's leg pipeline, or a forced one after waiting 15 cycles, and needs no room in the
walk queue. Reads of a pass go to one slice at a time, in list order. With traffic at the line rate of the performance
targets a pass over an ``N``-entry list ends within ``2N + 2,048`` cycles of its open, drain barrier included.
``SCRUB_STATUS`` shows the basket of the current or last pass, whether a pass is open and whether a swap is running.

Writing 1 to ``CTRL.SWAP_START`` starts the end-of-day weight swap. A scrub pass that is open finishes first, and scrub
passes then wait until the swap ends. The swap takes the baskets in ascending order. For each it sets rebuilding when
the pass opens, then switches the basket to the other weight set, and runs one pass over the new set's list with that
set's cash. Its check always writes the recomputed values plus the capture row and clears rebuilding. It also sets the
basket's slot mask and slot counts. Slot ``s`` counts the legs of the new list whose read returned a speculative value
of slot ``s``, plus the count changes that walks of the pass brought to the capture row, and its mask bit is set where
that count is not 0 or the mask bit was already set. A later undo of that slot then brings the count back to 0, and the
purity rule holds the basket's triggers while the slot is open. While a swap runs the fan-out engines walk both lists
of each leg and keep the entries whose basket is on that list's set.

A slot that is released while the pass is open starts over in the pass. Reads that returned its earlier use no
longer count, and neither do the changes that walks of that use brought, so a freed slot is left with neither a count
nor a mask bit, and a later use of the slot within the pass counts as usual. An undo walk after the switch can reach the basket for a tick that walked in the old
set, and the basket's count for that slot then goes below 0 (wrapping) until the check sets it. The basket is
rebuilding until then and cannot fire.

A rebuild counts neither ``PASS`` nor ``CORRECT`` and sets no scrub-correction interrupt. A rebuild that is aborted
counts ``RETRY`` and runs again on the new set. A new list out of order counts ``ORDER`` (or ``FX_LIST``), and the
basket is left on the new set and rebuilding, so it never fires until you initialize its row. When every basket is done, ``SWAP``
counts, the swap-done interrupt is set and ``STATUS.SWAP_ACTIVE`` clears. A ``SWAP_START`` written during a swap is
ignored. A swap of every basket takes about one read per entry of the new set, up to 40,960 in all, plus one drain
barrier per basket, whatever the traffic.

In a build without shadow lists the swap, weight set 1 and its tables are not built. ``BUILD.SHADOW`` then reads 0,
``SWAP_START`` has no effect, and commands to ``LIST1`` and ``SCRUB_LIST1`` end with ``ERROR``.

Memory protection
-----------------

Every memory that holds a table the host loads, and that the block cannot rebuild by itself, stores each of its words
as a SECDED code word. A single flipped bit in a word is corrected and two are detected. Queues and the accumulator
rows are not protected, because they are transient or recomputed by the scrubber.

.. list-table:: Protected memories
   :header-rows: 1
   :widths: 8 22 26 10 10 24

   * - Code
     - Memory
     - Code word
     - Data bits
     - Code bits
     - Readers
   * - 0
     - membership lists, both sets
     - one list entry (``list_entry_t``)
     - 48
     - 55
     - walks, host, patrol
   * - 1
     - leg state
     - one leg state word, bits 165:0
     - 166
     - 175
     - records, undo walks, scrub reads, basis writes, scanner, host
   * - 2
     - leg configuration
     - one ``leg_cfg_t``
     - 103
     - 111
     - records, commits, undo walks, basis writes, scanner, host
   * - 3
     - symbol table
     - one place: bits 76:0 of the response word (ID, leg index, valid)
     - 77
     - 85
     - lookups, host commands, patrol
   * - 4
     - scrubber lists, both sets
     - one ``scrub_entry_t``
     - 52
     - 59
     - passes, host, patrol
   * - 5
     - scrubber basket words, both sets
     - one ``scrub_basket_t``
     - 94
     - 102
     - passes, host, patrol
   * - 6
     - leg basis
     - one basis, bits 31:0 of the ``LEG_BASIS`` word
     - 32
     - 39
     - records, undo walks, scrub reads, basis writes, scanner, host

The code is an extended Hamming code. For ``k`` data bits it has ``r`` check bits, the smallest ``r`` with
2\ :sup:`r` ≥ ``k + r + 1``, and one overall parity bit. Number the code positions from 1. Check bit ``j`` sits at
position 2\ :sup:`j`, and data bits 0, 1, 2 and so on fill the other positions in ascending order (data bit 0 at
position 3, bit 1 at 5, bit 2 at 6, bit 3 at 7, bit 4 at 9). Check bit ``j`` is the XOR of every data bit whose position
has bit ``j`` set. The parity bit is the XOR of all data and check bits. A stored code word holds the data in its low
``k`` bits, check bit ``j`` in bit ``k + j`` and the parity bit in bit ``k + r``. The all-zero word is therefore a code
word.

A reader computes the syndrome, check bit ``j`` of the stored word XOR the check bit recomputed from the stored data,
and the parity of the whole stored word. With even parity and a zero syndrome the word is clean. With odd parity the
word has a correctable error: a zero syndrome names the parity bit, and any other syndrome names the position of the
flipped bit. With even parity and a non-zero syndrome, or odd parity and a syndrome past the last position, the error
is uncorrectable.

A RAM row holds several code words in ascending order of their addresses from bit 0. A membership list row holds entry
0's code word in bits 54:0 and entry 1's in bits 109:55. A symbol table bucket holds slot 0 in bits 84:0 and slot 1 in
bits 169:85. A leg configuration row holds the configuration's code word in bits 110:0 and the basis's in bits
149:111. Every other protected row holds one code word.

The RAMs have no write mask. A command that writes one word of a leg configuration row, a configuration write, a
basis write or a full leg state write, stores the row's other word bit for bit as it read it, errors included, and
does not check it. Host commands reach a slice one at a time and are answered only after their row is written, so
two of them never overwrite each other's word.

After reset every protected word of both weight sets holds the all-zero code word. The init sweeps take the cycles
below, and ``STATUS.INIT_DONE`` rises two cycles after the longest has ended. No write ever changes only part of a code word. A
symbol delete, for example, rewrites the whole place.

.. list-table:: Init sweeps
   :header-rows: 1
   :widths: 50 50

   * - Memory
     - Sweep, cycles after reset
   * - membership lists, both sets at once
     - 6,144
   * - leg state, leg configuration and basis
     - 2,560
   * - symbol table
     - 1,024
   * - scrubber lists and basket words, both sets
     - at most 6,144

Correctable errors
~~~~~~~~~~~~~~~~~~

A reader uses the corrected word, so the block behaves exactly as it would without the error. The operation may take
a few cycles longer. Each read that finds an error counts it in the ``CORRECTED`` counter of the memory, writes the
memory, slice, weight set and address to ``ECC_CORR_LOG`` and sets the ``ECC_CORRECTED`` interrupt. A word read
several times before it is repaired counts each time. An operation counts and acts on the words it uses and no
others: a record that chains on its leg's buffered values does not read the leg's stored state word, for example, and
a walk does not check entry 1 of the last row of an odd-length list. During a swap a walk checks every entry it reads
from either list before it keeps those of the right set.

A read that finds an error, correctable or not, takes one or two cycles longer than a clean read. A lookup held in
this way makes its slice refuse a record for a cycle. A symbol table command's answer grows by a cycle for each of its
table reads that finds an error, and a leg state host command or scrub read is answered in 3 to 5 cycles instead of 3.
A membership list command is answered 3 cycles after it is taken.

The owner of a memory repairs it by writing the corrected word back.

- Leg state, leg configuration and basis are written back by the staleness scanner, whose visit reads all three
  words of the leg.
  A record that writes its leg's state word also repairs that word.
- The fan-out engines, the symbol lookups and the scrubber each run a patrol. While ``PATROL_INTERVAL`` is not 0, the
  patrol reads one row of its memories every ``PATROL_INTERVAL`` cycles, visits every row in turn and wraps around.
  A fan-out patrol covers both list sets of its slice (12,288 rows), a lookup patrol both ways of its slice's symbol
  table (2,048 bucket rows), and the scrubber's patrol both sets of its lists and basket words (83,968 rows). A patrol
  read takes a cycle in which the memory's port is free, or a forced cycle after 64 cycles of waiting. A forced cycle
  delays one walk cycle, or makes the slice refuse a record for one cycle, so a patrol delays its unit by at most one
  cycle in 65. When the row it read has a correctable error, the patrol writes the corrected row back.

A write-back is dropped if any other write reached the same RAM row between the read and the write-back, so it never
overwrites newer data in either half of a row. A write-back leaves an uncorrectable word in its row as it was, and
the fan-out patrol writes back no row that holds one. A host command that rewrites one place of a symbol table bucket
(an insert, a delete, a move or a symbol write) writes the other place back corrected in the same way.

Each patrol starts at row 0 after reset and goes on where it stopped when ``PATROL_INTERVAL`` changes. The fan-out patrol
reads list set 0 and then set 1, the lookup patrol way 0 and then way 1, and the scrubber's patrol the lists of set 0
and set 1 and then the basket words of set 0 and set 1. In a build without shadow lists set 1 is left out, so the
scrubber's round is 41,984 rows. A patrol has one row in flight, so a read that falls due while the last one is still
pending is not queued. The forced cycles of a symbol table command and of the lookup patrol are separate, so both
together can make a slice refuse two records in 65 cycles.

A host read returns the corrected word and is not written back.

Uncorrectable errors
~~~~~~~~~~~~~~~~~~~~

A word with an uncorrectable error is never used. Each read that finds one counts it in the ``UNCORRECTABLE`` counter of
the memory and sets the ``ECC_UNCORRECTABLE`` interrupt. ``ECC_UNCORR_LOG`` holds the first such error since
``ECC_STATUS.UNCORRECTABLE`` was last cleared. What the reader does instead is given below.

.. list-table::
   :header-rows: 1
   :widths: 24 18 58

   * - Memory
     - Reader
     - Action
   * - membership list
     - walk
     - the entry makes no update, and the walk goes on with the next entry. For an FX entry the group's rates stay
       as they were until the baskets are rebuilt
   * - leg state, configuration or basis
     - record
     - the record is dropped (``ECC_DROP``), the leg is left as it is, and a gap is declared on the record's channel
   * - leg state, configuration or basis
     - scanner
     - the leg is skipped in this sweep
   * - leg state or configuration
     - basis write
     - the write is refused with ``ERROR`` and changes nothing
   * - basis
     - basis write
     - the new basis is stored and no walk is made, because the change is unknown. On a leg with a price
       ``ECC_STATUS.UNCORRECTABLE`` is set. On a leg without a price no basket holds the leg's price, so the error is
       only counted, logged and raised as the ``ECC_UNCORRECTABLE`` interrupt
   * - leg state or basis
     - scrub read
     - the pass ends without a check and counts ``RETRY``, and the basket is checked again in the next round
   * - symbol table
     - lookup
     - the place never matches, and a record that finds no match while one of its two buckets holds a bad place is
       dropped (``ECC_DROP``) and declares a gap on its channel
   * - symbol table
     - host command
     - an insert counts the place as held, and a search or delete never matches it, until a symbol write at the place
       rewrites it. A search, delete or insert reads all four places of its ID's buckets, and an insert that searches a
       path also reads both places of every bucket the search reaches, so a bad place among them ends the command with
       ``ECC_ERROR``
   * - scrubber list or basket word
     - pass
     - the pass ends without a check, waits for a drain barrier and the scrubber goes on with the next basket, and a
       swap leaves the basket rebuilding
   * - any
     - patrol
     - nothing is written back
   * - any
     - host read
     - the command ends with ``ECC_ERROR`` and returns the stored data bits as they are

A record whose leg state word, configuration or basis is uncorrectable is dropped before any other check of its type,
killed slot included. The leg state keeps up to four gap requests. When that queue is full, lost records wait at the slice's
input, so a sequencer that stops taking requests stops the slice. A commit whose leg configuration is uncorrectable
writes its buffered values to leg memory and makes no status walk. An undo whose committed state word, configuration
or basis is uncorrectable cannot be formed, so the buffered entry leaves without a walk and the banks keep the killed frame's changes of that
leg until the baskets are rebuilt (see below). A scrub read of an uncorrectable state word returns no values. A host
read of an uncorrectable word sets ``ECC_ERROR`` but not ``ERROR``, and bit 166 of a leg state word still shows the
speculation buffer. A reference write to a leg whose word has a correctable error repairs it.

A gap declared for a lost record is handled as a gap that the sequencer declares itself. The channel's gap epoch
advances, the slices learn of it, ``GAP`` counts on the lane that the record came from, the gap interrupt is set, and
the trigger inhibit holds until every scanner has finished a sweep begun after the gap. The channel's sequence state
does not change. The legs of the channel are then suspect until a snapshot rebuilds them, so a lost halt cannot leave
its leg looking fresh. The slice holds the trigger inhibit from the cycle in which it loses the record until the gap's
own inhibit has taken over. A request names a lane of the record's venue, and ``GAP`` counts there.

An uncorrectable scrubber list entry or basket word counts only in the ECC counters. The pass has already opened in
its bank, and it is aborted there. A bad leg read counts ``RETRY`` and the scrubber goes on with the next basket, so
the basket is checked again in the next round.

An uncorrectable error found in a membership list of either set, a leg state word, a leg configuration or a basis, by
any reader, sets ``ECC_STATUS.UNCORRECTABLE``, except a bad basis that a basis write finds on a leg without a price.
Every command that reads a word with an uncorrectable error ends with ``ECC_ERROR``. While it is set, the trigger inhibit holds. It is in force at the resolver
before any update that a lost list entry's update would have preceded is evaluated. The scrubber tables and the symbol
table do not set it.

Once you have rewritten the bad word, write 1 to ``ECC_STATUS.UNCORRECTABLE``. The bit clears, the inhibit ends and
every basket is marked rebuilding. A rebuilding basket never fires. Any scrub pass over a rebuilding basket is a
rebuild, whose check always writes the recomputed values plus the capture row, sets the slot mask and slot counts as a
swap's check does, and clears rebuilding. A rebuild counts neither ``PASS`` nor ``CORRECT``. So each basket fires
again once its own rebuild has been applied, and a pass that ends without a check leaves its basket rebuilding for the
next round. While ``SCRUB_ENABLE`` is clear the baskets stay rebuilding, and you can end it for one basket by
initializing its row with rebuilding clear. Writing 1 to the bit while it is clear changes nothing but ``VALID`` of
``ECC_UNCORR_LOG``. A bank decides that a check is a rebuild when it applies the check, so a check applied in the
cycle in which the baskets are marked rebuilding leaves its basket rebuilding.

Error injection
~~~~~~~~~~~~~~~

``ECC_INJECT`` lets software test its handlers. Write it with ``ARMED`` set, a table code in ``TABLE`` and one or two
bit numbers. The next command that writes to that table, in any slice, stores its code word with bit ``BIT0`` flipped
and, when ``TWO`` is set, bit ``BIT1`` as well. ``ARMED`` then clears. A refused command also clears it and writes
nothing. The bit numbers count from bit 0 of the stored code word, check and parity bits included. For a list row they
count over the whole row, bits 0 to 109, and for a symbol command they count over the place that the command writes
for its own ID (an insert's new place, a delete's cleared place, or a symbol write's place). A bit number past the end
of the word flips nothing, and with ``TWO`` set and ``BIT1`` equal to ``BIT0`` nothing is flipped. The commands that
write are a write, an insert and a delete. A leg state write flips bits of the word it stores, also when it sets only
the reference, and a full leg state write flips none of the basis that it clears. A ``LEG_BASIS`` write flips bits of
the basis's code word, bits 0 to 38, also when it waits for its leg or makes no walk.

The injection is used when the table window sends the command, before any hold by the scrubber, whether or not the table
then refuses it. A command that the window itself refuses (an unknown table or operation, an address past the end, or a
list or scrubber list entry that the entry rules forbid) leaves ``ARMED`` set. A write to ``ECC_INJECT`` with ``ARMED``
clear disarms it. ``TABLE`` may name a table without ECC, whose next write then uses the injection and flips nothing.

The code corrects one flipped bit and detects two. Three or more flipped bits in one word can be taken for one and
miscorrected, or for none.

NAV publisher
-------------

When ``CTRL.PUBLISH_ENABLE`` is set, the publisher reads the baskets in ascending order, 0 to 1,023 and round again,
and sends one 384-bit ``nav_msg_t`` per basket on the NAV stream, starting at most one message every
``PUBLISH_INTERVAL`` cycles. With 0 the banks set the rate. Each basket takes eight reads through its bank's
background port (see Basket rows), one for each group in the order 0 to 7, and the read of group 0 also gives the row's
coverage and flags. The publisher converts each group by the rule under Resolver, with a bid and an ask multiplier
of its own that serve the groups in turn, and sends ``Vbid`` and ``Vask``. It keeps at most four reads in flight, so a message takes at least two round trips
through the background port. Values include speculative contributions. The eight reads of a basket are not made in
one cycle, so an update that reaches the basket between them can show in some groups of the message and not in
others.

.. list-table::
   :header-rows: 1
   :widths: 14 18 68

   * - Bits
     - Field
     - Meaning
   * - 383:378
     - reserved
     - 0
   * - 377:368
     - basket
     - basket number
   * - 367:352
     - flags
     - bit 352 critical legs all fresh (bad-critical is 0), bit 353 rebuilding, bit 354 speculative (slot mask
       non-zero), other bits 0
   * - 351:304
     - coverage
     - fresh-weight coverage
   * - 303:256
     - reserved
     - 0
   * - 255:128
     - v_bid
     - ``Vbid`` in units of 10\ :sup:`-12` dollar, 128-bit two's complement
   * - 127:0
     - v_ask
     - ``Vask`` in units of 10\ :sup:`-12` dollar, 128-bit two's complement

``Vbid`` and ``Vask`` are exact and sign-extended to 128 bits. For a basket that holds only dollar legs they are
10\ :sup:`8` times the bid and ask values of group 0.

In a build without the publisher ``BUILD.NAV_PUB`` reads 0, ``m_nav_tvalid`` stays low and ``PUBLISH_ENABLE`` has no
effect.

Registers
---------

Registers are 32 bits wide, at 4-byte offsets. Unlisted bits read 0 and ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 14 48

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x534E4704
     - 31:8 block identifier 0x534E47 (``SNG``), 7:0 register map version (4)
   * - 0x0004
     - ``BUILD``
     - RO
     - build
     - 0 ``NAV_PUB``, 1 ``SHADOW``
   * - 0x0008
     - ``STATUS``
     - RO
     - 0
     - 0 ``INIT_DONE``, 1 ``SWAP_ACTIVE``
   * - 0x000C
     - ``CTRL``
     - RW
     - 0
     - 0 ``TRIGGER_ENABLE``, 1 ``SCRUB_ENABLE``, 2 ``PUBLISH_ENABLE``, 8 ``SWAP_START`` (write 1 to start, reads 0)
   * - 0x0010
     - ``LANE_CTRL``
     - RW
     - 0
     - 3:0 ``LANE_ENABLE``, 11:8 ``VLAN_REQUIRED``, bit ``n`` for lane ``n``
   * - 0x0014
     - ``MAX_FRAME``
     - RW
     - 1522
     - 15:0 largest frame in bytes, FCS included
   * - 0x0018
     - ``FRAME_TIMEOUT``
     - RW
     - 1024
     - 15:0 cycles without a beat inside a frame before a kill, 0 off
   * - 0x001C
     - ``GAP_HOLD``
     - RW
     - 64
     - 15:0 cycles a gap waits for the twin lane
   * - 0x0020 + 4n
     - ``LANE_FILTER<n>``
     - RW
     - 0
     - 15:0 ``UDP_PORT``, 27:16 ``VLAN_ID`` of lane ``n``
   * - 0x0030
     - ``HASH_SEED_LO``
     - RW
     - 0
     - slice hash seed bits 31:0
   * - 0x0034
     - ``HASH_SEED_HI``
     - RW
     - 0
     - slice hash seed bits 63:32
   * - 0x0038
     - ``TIME_PRESCALE``
     - RW
     - 319
     - 15:0 cycles per time-base tick, minus one (1 us at 320 MHz)
   * - 0x003C
     - ``SCRUB_INTERVAL``
     - RW
     - 0
     - 15:0 idle cycles between two basket checks
   * - 0x0040
     - ``PUBLISH_INTERVAL``
     - RW
     - 0
     - 15:0 cycles between two NAV messages
   * - 0x0044
     - ``SCRUB_STATUS``
     - RO
     - 0
     - 9:0 ``BASKET`` of the current or last pass, 16 ``PASS_OPEN``, 17 ``SWAPPING``
   * - 0x0050
     - ``IRQ_STATUS``
     - W1C
     - 0
     - interrupt sources, set by events
   * - 0x0054
     - ``IRQ_ENABLE``
     - RW
     - 0
     - one enable per source
   * - 0x0058
     - ``IRQ_PENDING``
     - RO
     - 0
     - ``IRQ_STATUS`` and ``IRQ_ENABLE``
   * - 0x0060
     - ``COUNTER_CLEAR``
     - WO
     - 0
     - 0 ``ALL``, write 1 to clear every counter
   * - 0x0080
     - ``TBL_CMD``
     - RW
     - 0
     - 15:0 ``ADDR``, 19:16 ``TABLE``, 21:20 ``OP``, 25:24 ``SLICE``, a write starts the command
   * - 0x0084
     - ``TBL_STATUS``
     - RO
     - 0x1
     - 0 ``BUSY``, 1 ``ERROR``, 2 ``IGNORED``, 3 ``TIMEOUT``, 4 ``ECC_ERROR``
   * - 0x0090 + 4k
     - ``TBL_DATA<k>``
     - RW
     - 0
     - table word bits ``32k+31:32k``, ``k`` 0 to 5
   * - 0x0100
     - ``ECC_STATUS``
     - W1C
     - 0
     - 0 ``UNCORRECTABLE`` (see Memory protection)
   * - 0x0104
     - ``PATROL_INTERVAL``
     - RW
     - 0
     - 15:0 cycles between two patrol reads of a unit, 0 off
   * - 0x0108
     - ``ECC_INJECT``
     - RW
     - 0
     - 7:0 ``BIT0``, 15:8 ``BIT1``, 16 ``TWO``, 23:20 ``TABLE``, 31 ``ARMED`` (cleared when used)
   * - 0x010C
     - ``ECC_CORR_LOG``
     - RO
     - 0
     - last corrected error, in the log layout below
   * - 0x0110
     - ``ECC_UNCORR_LOG``
     - RO
     - 0
     - first uncorrectable error since ``ECC_STATUS.UNCORRECTABLE`` was cleared, in the log layout below
   * - 0x1000
     - counters
     - RW
     - 0
     - event counters, see below

An ECC log holds 15:0 ``ADDR``, 17:16 ``SLICE`` (0 for the scrubber), 18 ``SET`` (the weight set, 0 for the leg and
symbol memories), 22:20 ``MEMORY`` (the code of the memory) and 31 ``VALID``. ``ADDR`` is the table address of the word:
the row times two plus the entry for a list entry, the leg for leg state, configuration and basis, the place (bit 11 way, bits
10:1 bucket, bit 0 slot) for the symbol table, the entry for a scrubber list and the basket for a basket word. Every write of
1 to ``ECC_STATUS.UNCORRECTABLE`` clears ``VALID`` of ``ECC_UNCORR_LOG``. When several errors are found
in one cycle, a log takes the one with the lowest memory code, then the lowest slice.

Interrupts
~~~~~~~~~~

An event sets its ``IRQ_STATUS`` bit whatever ``IRQ_ENABLE`` holds. Writing 1 to a status bit clears it. If an event
and the clear meet in one cycle, the bit stays set. ``irq`` is high while any bit of ``IRQ_PENDING`` is set, one cycle
after the bit.

.. list-table::
   :header-rows: 1
   :widths: 10 24 66

   * - Bit
     - Name
     - Set by
   * - 0
     - ``GAP``
     - a gap declared on any channel
   * - 1
     - ``SCRUB_CORRECT``
     - a scrubber correction
   * - 2
     - ``SWAP_DONE``
     - the end of a weight swap
   * - 3
     - ``INSERT_FAIL``
     - a failed symbol insert in any slice
   * - 4
     - ``FRAME_KILL``
     - a frame on any lane that counts one of the ``KILL_`` parser counters, at the frame's end, whether or not it
       queued a record
   * - 5
     - ``TABLE_DONE``
     - the end of a table command
   * - 6
     - ``ECC_CORRECTED``
     - a correctable error found by any reader
   * - 7
     - ``ECC_UNCORRECTABLE``
     - an uncorrectable error found by any reader

Counters
~~~~~~~~

Every counter is 32 bits and wraps. Writing any value to a counter clears it, and ``COUNTER_CLEAR.ALL`` clears them
all. An event that meets a clear in the same cycle is counted after the clear, so the counter reads 1. The counter of
event ``e`` of group instance ``i`` is at ``base + i * stride + 4 * e``.

.. list-table::
   :header-rows: 1
   :widths: 14 10 12 64

   * - Group
     - Base
     - Stride
     - Events, ``e`` from 0
   * - parser, per lane
     - 0x1000
     - 0x40
     - ``FRAME``, ``RECORD``, ``DROP_TYPE``, ``DROP_FILTER``, ``DROP_IP_HEADER``, ``DROP_RUNT``, ``DROP_EMPTY``,
       ``KILL_LENGTH``, ``KILL_TRUNC``, ``KILL_MAXLEN``, ``KILL_UDP_CSUM``, ``KILL_FCS``, ``KILL_TIMEOUT``,
       ``KILL_OVERFLOW``
   * - sequencer, per lane
     - 0x1100
     - 0x20
     - ``APPLIED``, ``DUPLICATE``, ``KILLED``, ``BAD_CHANNEL``, ``BAD_TYPE``, ``HEARTBEAT``, ``GAP``
   * - slice, per slice
     - 0x1200
     - 0x40
     - ``LOOKUP_MISS``, ``INSERT_FAIL``, ``CHANNEL``, ``SUSPECT``, ``ZERO``, ``CROSSED``, ``BAND``,
       ``NO_REFERENCE``, ``KILLED``, ``STALE``, ``UNDO``, ``ECC_DROP``, ``RANGE``
   * - output
     - 0x1300
     - 
     - ``TRIGGER``, ``COMMIT``, ``KILL``, ``BLOCKED``
   * - scrubber
     - 0x1380
     - 
     - ``PASS``, ``CORRECT``, ``RETRY``, ``SWAP``, ``ORDER``, ``FX_LIST``
   * - ECC, per memory code
     - 0x1400
     - 0x08
     - ``CORRECTED``, ``UNCORRECTABLE``

A sequencer event counts on the lane that the record came from. Addresses between the counters of a group return
``SLVERR``.

Up to 16 sides can be blocked in one cycle, two for each bank, and ``BLOCKED`` takes them from a 16-bit backlog at
one count a cycle. The counter can therefore trail the events, and a clear does not empty the backlog. Read it while
the block is idle for an exact figure. A backlog above 65,535 wraps and loses counts.

Table window
~~~~~~~~~~~~

Tables are reached through one command window. To write an entry, write the word into ``TBL_DATA0`` to ``TBL_DATA5``
and then write ``TBL_CMD``. To read one, write ``TBL_CMD`` and read ``TBL_DATA`` once ``BUSY`` has cleared. A read,
insert or delete loads ``TBL_DATA`` with the response word, and a write leaves it unchanged. Word bits that a table
does not define must be written as 0 and read as 0.

A command that is accepted reaches its table three cycles after the ``TBL_CMD`` write, unless the scrubber holds it
(see Scrubber and weight swap). The command is announced to the scrubber in the cycle after the write, and the window
waits one more cycle for the scrubber's verdict before it sends the command.

``BUSY`` is set from the ``TBL_CMD`` write until the command completes, and also while ``INIT_DONE`` is clear. A
``TBL_CMD`` write while busy is ignored and sets ``IGNORED``, and ``TBL_DATA`` writes while busy are ignored too. Each
accepted command clears ``ERROR``, ``IGNORED``, ``TIMEOUT`` and ``ECC_ERROR``. ``ECC_ERROR`` is set when the command
read a word with an uncorrectable error (see Memory protection). ``ERROR`` is set when the table refuses the command,
when the table code or the operation is not listed below, when the address is past the end of the table, or when a list
or scrubber list write holds a forbidden entry, and in the last four cases no table is touched. A command that gets no
answer within 8,192 cycles ends with ``TIMEOUT`` and ``ERROR``. These cycles are counted from the first cycle that the
command is offered to its table, plus any cycles in which the scrubber holds it. A table that took a command which then
timed out still answers it later. A command to the same table port waits until that late answer has come and been
dropped, and the wait counts toward its own timeout. The slowest answer of any table, a symbol table insert of 32 moves
under a lookup in every cycle (4,292 cycles, see Symbol lookup), stays well inside this limit even with the longest wait
at a bank's background port (about 130 cycles, see Basket rows) added. ``SLICE`` selects the slice for the per-slice
tables and is ignored by the others.

.. list-table::
   :header-rows: 1
   :widths: 18 8 16 30 28

   * - Table
     - Code
     - Unit
     - Address
     - Operations
   * - ``SYMBOL``
     - 0
     - symbol lookup
     - see the symbol table
     - read (0), write (1), insert (2), delete (3)
   * - ``LEG_CONFIG``
     - 1
     - leg state
     - leg, below 2,560
     - read (0), write (1)
   * - ``LEG_STATE``
     - 2
     - leg state
     - leg, below 2,560
     - read, write
   * - ``LIST0``
     - 3
     - fan-out
     - row, below 6,144
     - read, write
   * - ``LIST1``
     - 4
     - fan-out
     - row, below 6,144
     - read, write
   * - ``BASKET``
     - 5
     - resolver
     - basket
     - read, write
   * - ``BASKET_INIT``
     - 6
     - bank
     - 9:0 basket, 11:10 view and 14:12 group (read only)
     - read, write (init)
   * - ``SCRUB_LIST0``
     - 7
     - scrubber
     - entry, below 40,960
     - read, write
   * - ``SCRUB_LIST1``
     - 8
     - scrubber
     - entry, below 40,960
     - read, write
   * - ``SCRUB_BASKET``
     - 9
     - scrubber
     - 9:0 basket, 10 weight set
     - read, write
   * - ``INDIRECT``
     - 10
     - sequencer
     - slice hash, below 256
     - read, write
   * - ``CHANNEL``
     - 11
     - sequencer
     - 6 venue, 5:0 channel
     - read, write
   * - ``LEG_BASIS``
     - 12
     - leg state
     - leg, below 2,560
     - read, write

Symbol table
^^^^^^^^^^^^

For an insert or delete, ``TBL_DATA`` holds the ID in bits 63:0 and, for an insert, the leg index in bits 75:64. A
read takes an address with bit 15 clear to read one place of the table (bit 11 way, bits 10:1 bucket, bit 0 slot), or
with bit 15 set to search for the ID in ``TBL_DATA`` bits 63:0. Bits 14:12 are ignored. An insert of an ID that is
already present moves it to the new leg index. A search or delete of an absent ID ends with ``ERROR``.

A write takes an address with bit 15 clear and stores bits 76:0 of ``TBL_DATA`` (ID, leg index, valid) as the whole
place, whatever the place held. It is meant for repairing a place with an uncorrectable error, and writing it with
valid clear empties the place. A write with bit 15 set ends with ``ERROR``, and a write leaves ``TBL_DATA`` unchanged.
It takes as long as a read of one place.

.. list-table:: Response word
   :header-rows: 1
   :widths: 16 84

   * - Bits
     - Field
   * - 63:0
     - ID
   * - 75:64
     - leg index
   * - 76
     - valid
   * - 88:77
     - place of the entry (bit 88 way, 87:78 bucket, 77 slot)
   * - 94:89
     - moves that an insert made
   * - 95
     - the ID was present before the command

.. list-table:: What each command returns
   :header-rows: 1
   :widths: 22 78

   * - Command
     - Response word
   * - read of a place
     - the entry at the place (valid clear if it is empty) and the place, bit 95 clear
   * - search
     - the entry found, its place and bit 95 set
   * - insert
     - the new entry with valid set, its place, the moves made and bit 95
   * - delete
     - the removed entry with valid set, its place and bit 95 set
   * - failed insert
     - in bits 94:89 the number of victims on the search path when the search failed (0 to 32), every other bit 0

Leg configuration
^^^^^^^^^^^^^^^^^

A configuration write never changes the leg's basis.

.. list-table:: ``leg_cfg_t``
   :header-rows: 1
   :widths: 16 84

   * - Bits
     - Field
   * - 10:0
     - weight set 0 list, entry count
   * - 23:11
     - weight set 0 list, first row
   * - 34:24
     - weight set 1 list, entry count
   * - 47:35
     - weight set 1 list, first row
   * - 63:48
     - staleness limit, in time-base ticks
   * - 95:64
     - price band, unsigned
   * - 101:96
     - channel
   * - 102
     - venue

Write a leg's configuration only while none of its records is in flight. A record sees either the old or the new
configuration. For the list pointers this includes the time the leg spends in the speculation buffer (bit 166 of its
state word), because an undo walk reads the pointer when it runs and would otherwise reverse the change on the wrong
baskets.

Leg state word
^^^^^^^^^^^^^^

A read returns the committed state, with quoted prices. A write with bit 191 clear sets the reference price from bits
127:96 and reference-valid from bit 161, and ignores every other bit, so writing bit 161 as 0 clears reference-valid.
A write with bit 191 set writes every field in bits 165:0 as given and sets the leg's basis to 0, and is meant for
bringing a leg up before its baskets are initialized. An instrument installed at an index that held a future
therefore never inherits its basis, and a future brought up in this way takes its basis by a basis write.

A write to a leg that is in the speculation buffer is refused with ``ERROR`` and changes nothing. Read the word again
(bit 166 shows the leg in the buffer) and retry once the frame's verdict has cleared the leg. A write with bit 191
clear to a leg whose stored word has an uncorrectable error is refused with ``ERROR`` and ``ECC_ERROR`` and changes
nothing, so repair such a word with bit 191 set.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Bits
     - Field
   * - 31:0
     - bid
   * - 63:32
     - ask
   * - 95:64
     - last trade price
   * - 127:96
     - reference price
   * - 143:128
     - update time
   * - 159:144
     - stored gap stamp
   * - 160
     - has price
   * - 161
     - reference valid
   * - 162
     - halted
   * - 163
     - rejected
   * - 164
     - stale
   * - 165
     - counted fresh
   * - 166
     - in the speculation buffer (read only)
   * - 191
     - write every field (write only)

Leg basis
^^^^^^^^^

A write stores bits 31:0 of ``TBL_DATA``, read as a signed number, as the leg's basis (see Basis writes). A read returns
the basis in bits 31:0, and every other bit reads 0. Both reach the leg in its slice's leg pipeline, so a read of a leg
that a record holds in the speculation buffer returns at once, and a write waits for the leg.

Membership lists
^^^^^^^^^^^^^^^^

A row holds entry 0 in bits 47:0 and entry 1 in bits 95:48.

.. list-table:: ``list_entry_t``
   :header-rows: 1
   :widths: 16 84

   * - Bits
     - Field
   * - 1:0
     - kind: 0 normal, 1 ETF, 2 FX (3 is never stored)
   * - 2
     - critical
   * - 34:3
     - weight, signed (creation-unit size for the ETF entry, ignored for an FX entry, where you write 0)
   * - 44:35
     - basket
   * - 47:45
     - currency group

A write whose word holds an entry of kind 3, an FX entry in group 0 or an ETF entry outside group 0 is refused with
``ERROR`` and writes nothing. Both entries of the row are checked, and an unused entry 1 of all zeros is a normal entry
of group 0, which passes.

Write only rows that no walk uses, or accept that a walk in progress sees the old or the new row. Rows of the inactive
weight set are never walked outside a swap.

Basket configuration
^^^^^^^^^^^^^^^^^^^^

.. list-table:: ``basket_cfg_t``
   :header-rows: 1
   :widths: 16 84

   * - Bits
     - Field
   * - 47:0
     - coverage threshold, unsigned
   * - 111:48
     - sell threshold, signed
   * - 175:112
     - buy threshold, signed
   * - 176
     - enable

An evaluation sees either the old or the new configuration.

Basket rows
^^^^^^^^^^^

A write initializes the basket in address bits 9:0 in its bank: group 0's bid and ask values are set to the cash
(sum the cash sign-extended to 80 bits, carry 0), every other group's values and every rate to 0, coverage and the ETF
fields to 0, bad-critical to the given count and rebuilding to the given flag. The slot mask and slot counts are
cleared. The write sends the resolver one refresh evaluation of the basket (see Resolver), which neither fires nor
changes arming, so each side stays armed or disarmed as it was. The rates of the foreign groups return with the next
price of each FX leg or the basket's next scrub pass. Do
it while the basket's legs hold no price, and give bad-critical as the number of critical entries of the basket, the ETF
and FX entries included.

The request goes to bank ``basket mod 8`` through the bank's background port, which serves it in an idle cycle or
after at most 64 cycles of waiting. The register block and the NAV publisher take turns at that port, so a request can
also wait behind one request of the other, up to about twice as long. This stays well
inside the table command timeout.

.. list-table:: Write word
   :header-rows: 1
   :widths: 16 84

   * - Bits
     - Field
   * - 63:0
     - cash, signed
   * - 79:64
     - bad-critical count, signed
   * - 80
     - rebuilding

A read returns one of four views of the row and of the group in address bits 14:12, chosen by address bits 11:10.
The group's values are held in carry-save form, and each value is ``sum + carry`` modulo 2\ :sup:`80`, read as signed
(see Resolver). Views 2 and 3 show the same row fields whatever the group.

.. list-table:: Read views
   :header-rows: 1
   :widths: 10 90

   * - View
     - Fields
   * - 0
     - 79:0 group bid sum, 159:80 group bid carry
   * - 1
     - 79:0 group ask sum, 159:80 group ask carry
   * - 2
     - 63:0 scaled ETF bid, 127:64 scaled ETF ask, 175:128 coverage, 191:176 bad-critical
   * - 3
     - 31:0 raw ETF bid, 63:32 raw ETF ask, 111:64 slot counts (slot ``s`` in bits ``64+6s+5:64+6s``), 119:112 slot
       mask, 121 rebuilding, 159:128 group bid rate, 191:160 group ask rate (100,000,000 for group 0)

A slot's count is meaningful only while its mask bit is set. A freed slot can leave a stale count behind, and the
count restarts from 0 when the bit is next set.

Scrubber tables
^^^^^^^^^^^^^^^

Each weight set has a basket-major list of 40,960 entries and, per basket, its cash and the place of its entries.

.. list-table:: ``scrub_entry_t``
   :header-rows: 1
   :widths: 16 84

   * - Bits
     - Field
   * - 1:0
     - kind: 0 normal, 1 ETF, 2 FX (3 is never stored)
   * - 2
     - critical
   * - 34:3
     - weight, signed (ignored for an FX entry, where you write 0)
   * - 46:35
     - local leg index
   * - 48:47
     - slice
   * - 51:49
     - currency group

.. list-table:: ``scrub_basket_t``
   :header-rows: 1
   :widths: 16 84

   * - Bits
     - Field
   * - 13:0
     - entry count
   * - 29:14
     - first entry
   * - 93:30
     - cash, signed

A list entry write is refused with ``ERROR`` and writes nothing under the same rule as a membership list row (kind 3,
an FX entry in group 0 or an ETF entry outside group 0).

Load both before you set ``SCRUB_ENABLE``. The scrubber corrects a basket to what these tables say. Place a
basket's entries together, sorted by slice and then by local leg index, with each leg at most once. A list out of
that order is never checked and counts ``ORDER``, and one whose groups are not bound as the membership lists bind
them counts ``FX_LIST`` (see Scrubber and weight swap). Writing a basket's entries or its
word while its pass is open aborts the pass, which then runs again.

The scrubber answers a command to any of its tables 5 cycles after it takes the command, because its lists are read
through registered stages next to their memory tiles. Commands are answered in the order they were taken.

Indirection and channels
^^^^^^^^^^^^^^^^^^^^^^^^

An indirection entry holds the slice in bits 1:0.

.. list-table:: Channel word
   :header-rows: 1
   :widths: 16 84

   * - Bits
     - Field
   * - 31:0
     - committed next sequence ``C``
   * - 63:32
     - speculative next sequence ``S`` (read only)
   * - 79:64
     - gap epoch (read only)
   * - 80
     - synchronized
   * - 81
     - owned by an unverdicted frame (read only)
   * - 82
     - bit 32 of ``C`` (read only)
   * - 83
     - bit 32 of ``S`` (read only)

Once sequence number 0xFFFFFFFF has been applied, ``C`` reads 0 in bits 31:0 with bit 82 set, and ``S`` reads the
same with bit 83 set. A write sets ``C`` and ``S`` to bits 31:0, clears their bit 32 and sets the synchronized flag to
bit 80. A write to an owned channel ends with ``ERROR`` and changes nothing. Clearing synchronized makes the channel
take its next record as described under channels.

Bringing the block up
---------------------

1. Release reset and wait for ``STATUS.INIT_DONE``.
2. Write the configuration registers, with the lanes still disabled.
3. Write the indirection table if you do not use the reset mapping.
4. For each instrument, insert its ID in its slice's symbol table and write its leg configuration and leg state
   (reference price, reference valid), and for a futures leg its basis. At an index that held another instrument,
   write the leg state word in full (bit 191), which also sets the basis to 0, before the basis.
5. Write the membership lists, with one FX entry for each foreign group in use, the basket configuration and, for
   every basket, its row (cash and bad-critical).
6. Write the scrubber tables.
7. Set ``LANE_ENABLE``, then ``TRIGGER_ENABLE``, ``SCRUB_ENABLE`` and ``PUBLISH_ENABLE`` as needed.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Meeting
     - Outcome
   * - A and B copies of one sequence number at the two lane heads in one cycle
     - exactly one is applied, the other is a duplicate or waits on it, and which one goes first is free
   * - a frame's verdict and a record checked at a lane head in one cycle
     - the record is decided on the channel state before the verdict, and the verdict applies after it
   * - two records of one leg
     - applied in the order the sequencer forwarded them
   * - records of different venues in one slice
     - order free
   * - a record and the undo of the same leg
     - the undo reaches every bank before the record's walk
   * - updates of one basket from two walks of one leg
     - applied in walk order
   * - updates of one basket from different legs
     - order free, final values exact
   * - two speculative frames that need the last free slot
     - order free, the other waits
   * - host write and a record on one leg, list row or basket configuration
     - the record sees the old or the new entry
   * - leg state write and a speculative change of that leg
     - the write ends with ``ERROR`` and changes nothing
   * - basis write and a speculative change of that leg
     - the write waits until the leg has left the speculation buffer and then applies to the committed values
   * - basis write and a record of the same leg
     - a record that entered the leg pipeline before the write sees the old basis, and one after it the new basis
   * - basis write and a configuration write of the same leg
     - the two run one after the other, and each keeps the other's word
   * - basis write and a scanner visit of the same leg
     - ordered in the leg pipeline, so the scanner's write-back keeps the new basis or the write follows it
   * - leg state or configuration write and a scanner visit of the same leg
     - the write waits until the visit has written its words back, so a repair that the visit made to the row's other
       code word is kept
   * - basis write and a scrub pass over a basket holding the leg
     - the pass is not aborted. If the pass has already read the leg, its capture row takes the basis walk, and
       otherwise its read returns the effective prices under the new basis, so the check finds no mismatch
   * - basis write during a swap
     - the basis walk walks both lists, as every walk does
   * - channel write and an unverdicted owner
     - the write ends with ``ERROR``
   * - channel write and a record of that channel at a lane head in one cycle
     - the write goes first, and the record waits one cycle and is checked against the written state
   * - symbol insert or delete and a lookup
     - the lookup of every other ID hits, the looked-up ID as before or after the command
   * - basket row read and an update of that basket
     - the value before or after the update
   * - basket init and an update of that basket
     - order free, so initialize baskets only while their legs hold no price
   * - scrub pass and an update of that basket
     - the update is applied, and the check keeps it (see Scrubber and weight swap)
   * - scrub pass and a table command that spoils it
     - before the check is sent, the pass is aborted and retried; after it, the command is held with ``BUSY`` set
       until the check has been applied
   * - kill of a frame that holds an FX tick
     - the undo restores the committed rates in every basket before the leg's next walk, as for any leg, and a tick of
       the same FX leg waiting behind it applies afterwards
   * - FX leg halted, stale, rejected, suspect or without a price
     - its FX entries count as bad-critical, so no basket that holds it fires
   * - FX tick during a scrub pass
     - the walk is marked when the pass has already read the leg, so the capture row takes the new rates and the check
       finds no mismatch. During a swap the fan-out engines walk both lists, as for any leg
   * - host row write and the rates of a basket
     - the write clears every group's values and rates, and the rates return with the FX leg's next price or the
       basket's next scrub pass, so initialize baskets only while their legs hold no price
   * - uncorrectable list entry that is an FX entry
     - the entry makes no update, ``ECC_STATUS.UNCORRECTABLE`` and the trigger inhibit follow, and every basket is
       rebuilt once you clear it
   * - patrol write-back and a host write to the same RAM row
     - the write-back is dropped, so the host's data is kept in both halves of the row
   * - patrol read and a lookup or walk
     - the patrol waits for a free cycle, or takes a forced one after 64 cycles
   * - uncorrectable error and a write of 1 to ``ECC_STATUS.UNCORRECTABLE`` in one cycle
     - the bit stays set, every basket is still marked rebuilding, and the error is logged as the first after the
       clear
   * - counter event and clear in one cycle
     - counter reads 1
   * - interrupt event and its write-one-to-clear in one cycle
     - bit stays set
   * - ``TBL_CMD`` write while busy
     - ignored, ``IGNORED`` set
   * - register read and write in one cycle on one address
     - the read returns the old or the new value

Hash functions
--------------

Each hash output bit is the parity (XOR of all bits) of the 64-bit input ANDed with one mask:

- ``bucket_hash(id, w)`` bit ``i`` (0 to 9) is ``parity(id & M[10w + i])``.
- ``slice_hash(id, seed)`` bit ``i`` (0 to 7) is ``parity((id ^ seed) & M[20 + i])``.

The bucket hashes do not use the seed.

.. list-table:: Masks ``M[k]``
   :header-rows: 1
   :widths: 10 40 10 40

   * - k
     - Mask
     - k
     - Mask
   * - 0
     - 0x16fb68039b8b425a
     - 14
     - 0x8c15160f794d6908
   * - 1
     - 0xf450609e890f6f48
     - 15
     - 0x41301459cac816ea
   * - 2
     - 0x4a3d391c1852180f
     - 16
     - 0x2b5bf36d3aa28a1e
   * - 3
     - 0x630c5b09ffdde052
     - 17
     - 0x12bd1df17c540fdf
   * - 4
     - 0x4b38a5a68e7a84d2
     - 18
     - 0x1fc2f20f3f66b062
   * - 5
     - 0x9048a33f39f5dc3a
     - 19
     - 0xf790e520b92a8dae
   * - 6
     - 0x9b0046545a8c9e96
     - 20
     - 0xe483703f8c41f01f
   * - 7
     - 0x03fa615be475825f
     - 21
     - 0x3a3c12ea3bcb15dc
   * - 8
     - 0x29c96baf9a5fae06
     - 22
     - 0xcbb359f7edafa618
   * - 9
     - 0x0630377b8acfaeec
     - 23
     - 0x06c0293921643149
   * - 10
     - 0x4ef87c1dba566121
     - 24
     - 0x40651d7c0aa8b9b9
   * - 11
     - 0x3c2df864ff2e055e
     - 25
     - 0x11d827977f8e6667
   * - 12
     - 0xf78b9d1d2dfe7221
     - 26
     - 0x0debcba7329a6925
   * - 13
     - 0xbda356c3f932e395
     - 27
     - 0xee5112e0a98b4abe
