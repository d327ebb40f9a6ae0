Design review
=============

Before any RTL was written, the architecture was checked against the requirements by working concrete cases through
it: operations that meet on the same state, full queues, errors and resets in mid-operation, and the latency,
throughput and buffering budgets. Each fault below is shown by its failing case. The fixes are part of the design and
of the Sunangelo-INAV specification. The second table holds the faults that a second pass over the revised plan
found, and one that the leg-pipeline model found later. The plan's later work was reviewed before it was built, and
its findings have tables of their own.

The last column names the tests that cover each case, as ``bench::test`` for a testbench (``make test
BENCHES=<bench>``), by task for the crossbar proof (``make formal``) and by file for the protocol models (``make
model``). Every test named here passes, except where the known-issues list says otherwise.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Channel at C = S = 5. Frame A applies 5 speculatively and commits while its record 6 still waits. Record 6
       then advances S to 7 but leaves C at 6. Frame A2 applies 7 and is killed, so S returns to 6 and the B copy of
       6 applies a second time.
     - high
     - A record applied after its frame committed sets C = S = s + 1.
     - tracker::test_committed_frame_sequence, tracker::test_sequence_table, model ``ab_protocol.m``
   * - R2
     - An epoch counted as drained once the bank applied its updates, while a trigger still sat in the resolver or a
       backpressured trigger queue. The verdict message could overtake it, and with slot reuse a trigger of a killed
       frame could even leave.
     - high
     - An update retires only when the resolver has evaluated it and its trigger has left the stream. A verdict
       message waits for its epoch and every older one.
     - tracker::test_drain_order_stalled, resolver::test_verdict_merge, top_load::RandomTrafficTest,
       top::LaneBehindBackpressureTest
   * - R3
     - A corrupt sequence number in a frame with a bad FCS looked like a gap. The hold expired, the gap epoch moved,
       and after the kill every leg of the channel stayed suspect.
     - high
     - A gap is declared only for a record whose frame has committed, and a kill discards it.
     - tracker::test_killed_gap, top::CorruptSequenceNoGapTest
   * - R4
     - A snapshot (sequence 200) waited behind a long walk while 201 to 204 were lost and 205 declared a gap. The old
       snapshot then took the new epoch and made the leg fresh.
     - high
     - Every record carries its channel's gap epoch as a stamp. A snapshot stores its own stamp, and quotes and trades
       compare theirs.
     - slice::test_suspect_and_snapshots, top_long::SnapshotBeforeGapTest
   * - R5
     - The weight swap rebuilt only the NAV. A halted leg that became critical in the new set left bad-critical at 0,
       the basket fired, and a later resume drove the count to -1. Coverage and the ETF scale stayed stale as well.
     - high
     - Swap and scrub recompute the NAV, coverage, bad-critical count and ETF fields together.
     - scrub::test_swap_halted_critical
   * - R6
     - The scrubber read a value, its write waited 64 cycles on the background port, a committed tick landed, and the
       write erased it.
     - high
     - A correction is the check access of a scrub pass. It enters the update pipeline and compares the row with
       the recomputed values plus the capture row, which holds every change formed after its leg's read, so a
       change that arrived meanwhile stays in the row.
     - scrub::test_traffic_and_swap, scrub::test_walk_during_recompute, bank::test_corrections_race_updates,
       bank::test_capture_merge_window, top_load::WeightSwapMidBurstTest, top_scrub::ScrubCorrectionTest
   * - R7
     - Frame F was killed while the twin's tick on the same ETF leg waited. The twin's walk was queued before F's
       undo, and the undo overwrote the newer ETF price.
     - medium
     - A killed speculation entry leaves the buffer, and a stalled record of its leg proceeds, only once the undo walk
       is queued.
     - slice::test_kill_while_next_tick_waits, top::KillWhileNextTickWaitsTest
   * - R8
     - The A copy on slot X fired and was killed, and its undo re-armed the basket. The good B copy's committed
       update still found X in the slot mask and was blocked, with no retry.
     - medium
     - Committed slots never block. A killed slot blocks only while the basket holds a contribution of it that has
       not been undone, counted per slot in the bank row.
     - tracker::test_corrupt_a_good_b, resolver::test_purity, top::CorruptAGoodBTest
   * - R9
     - A halt of critical leg L queued behind a 200-cycle walk. A quote on leg M in another slice reached the basket
       first and fired.
     - medium
     - A global trigger inhibit is held while any walk that removes freshness is in flight, until its epoch drains.
     - tracker::test_gap_inhibit, top::HaltBehindLongWalkTest
   * - R10
     - Under saturated uniform traffic one input took the whole shared side-buffer pool (occupancy 33, 1, 1, 1, 1, 1,
       1, 1). A cycle model gave 72 percent with 32 shared entries and 79 percent even with 256.
     - high
     - A per-input cap and a pool sized for saturation: 160 shared entries, cap 64, one reserved entry per input.
     - xbar::test_saturated_uniform, xbar::test_pool_sizing, xbar::test_model_agreement,
       xbar_small_pool::test_model_agreement
   * - R11
     - Two iSLIP iterations need four priority encoders in series plus masking, about 3.2 to 3.8 ns at the slow
       corner, against a 3.125 ns cycle.
     - high
     - The second iteration runs in the same cycle as the first, because the scheduler met the 3,125 ps cycle with
       margin in synthesis. Built alone with ``make synth-unit UNIT=sng_islip_sched``, it met the cycle with 54 ps
       of slack (2 ps by the layout estimate) although 1 ns on each side of its ports was reserved for neighbouring
       logic, so its request-to-grant path takes about 1 ns. The pipelined form reached only about 82 percent in the
       sizing model. The idle latency stays at 2 cycles.
     - xbar::test_idle_latency, xbar::test_saturated_uniform, formal ``xbar_matching`` tasks matching and wait
   * - R12
     - With every basket firing, 8-deep trigger queues filled and the banks stalled behind a stream of one message a
       cycle. The hot-leg walk took about 985 cycles.
     - medium
     - Trigger queues of 128 entries per resolver lane.
     - resolver::test_hot_leg_burst, slice::test_hot_leg_rate, top_load::HotLegTest, top_long::HotLegAllFireTest
   * - R13
     - A one-port leg memory had to serve one read and one write per record plus the scanner, 0.5 + 0.5 + 1/16
       accesses a cycle.
     - medium
     - Leg state words sit in a one-read one-write memory. The slice rate was restated as 0.25 records a cycle per
       engine at fan-out eight.
     - parser::test_minimum_frames_latency, top_load::LineRateTest, top_long::LineRateLongTest

The line-rate figures were corrected at the same time. An untagged one-record frame arrives every 10.0 cycles per
lane.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A killed frame re-armed a basket. The basket had fired and was disarmed, a speculative tick made its
       condition false and re-armed it, and the frame was killed. The next update fired a second time although the
       committed state never left the condition.
     - medium
     - An arm change made while the basket's slot mask holds speculative slots, or killed slots with a non-zero
       count, is provisional. It is kept when they all commit and reversed when any is killed.
     - resolver::test_provisional_arming, top::KilledFrameNoRearmTest
   * - S2
     - Verdicts aliased when a lane ran 64 frames behind. The 6-bit tag of frame n + 64 matched frame n, so a verdict
       on the side path could be taken for the other frame.
     - high
     - Frames carry an 8-bit internal number taken when their first record enters the lane record queue. The
       sequencer does not forward frame n + 64 until frame n has drained.
     - tracker::test_frame_reuse_hold, tracker::test_verdict_alias, top::LaneBehindBackpressureTest, model
       ``ab_protocol.m``
   * - S3
     - A halt lost in a gap was forgotten at the snapshot. The snapshot rebuilt bid and ask and left the leg marked
       as trading, so a halted leg counted as fresh.
     - high
     - Snapshots carry a halted flag, which sets or clears the leg's halted state.
     - slice::test_suspect_and_snapshots, top_gap::HaltLostInGapTest
   * - S4
     - The price band needs a reference price, and nothing supplied one. The first tick after the open could not be
       checked.
     - high
     - The host loads each leg's reference. Only accepted trades move it, under the same speculation as a price.
     - slice::test_outlier_first_tick, slice::test_chain_within_frame, top::OutlierAfterOpenTest
   * - S5
     - The gap inhibit ended with a suspect leg still counted fresh. The scanner skipped a leg that was in the
       speculation buffer during its sweep, and the sweep finished without it.
     - high
     - During a sweep begun after a gap, a scanner revisits every leg it skipped for the speculation buffer once the
       entry leaves, and finishes the sweep only then.
     - slice::test_suspect_and_snapshots, tracker::test_gap_inhibit. No test yet checks at the top level that no
       trigger leaves before the status walk.
   * - S6
     - A large, active basket never finished its scrub or swap, because any update during the recompute forced a
       retry.
     - medium
     - A scrub or swap is one pass per basket. Reads go through the leg pipelines in list order, changes formed
       after a leg's read are captured beside the row, and one check access after a drain barrier compares and
       corrects. A pass is retried only for a table command that can spoil it.
     - top_scrub_swap::LargestListSwapTest, top_scrub_swap::SwapEveryBasketBurstTest, top_scrub::KillUndoAcrossReadTest,
       scrub::test_ticks_during_pass, model ``leg_pipeline.m``
   * - S7
     - A leg ticked twice under one slot, and the slot was killed. The basket counted every tick, the leg's
       single undo took one off, and the killed slot kept blocking the basket until its release. Found by the
       leg-pipeline model.
     - medium
     - A basket counts a leg once per slot. The first walk of a speculation entry and its undo carry a flag, and only
       flagged updates change the per-slot count.
     - slice::test_chain_within_frame, bank::test_slot_counts, model ``leg_pipeline.m``

Third review
------------

A third pass covered the scrub pass, the single-copy symbol table and the crossbar pool cap.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R14
     - Leg L is only in basket B's new weight set. Frame F1 holds L at a speculative price under slot s, and the
       swap of B reads that price and writes it into the row while B's slot mask does not show slot s. A committed
       tick of another leg then fires B on the speculative price, F1 is killed, and the trigger commits. In a
       variant, the undo of L reaches B with no count for slot s and drives the count to -1.
     - high
     - A scrub read returns the slot of a buffered value. The swap's check sets the slot mask and the per-slot
       counts from those reads plus the count changes that walks brought to the capture row during the pass.
     - top_scrub_swap::SwapSpeculativeLegTest, top_scrub_stress::SwapReleaseSeed1Test to SwapReleaseSeed3Test, and the
       slot-release timing assertions of the bound checker ``sng_top_chk``
   * - R15
     - A per-bank cap in the crossbar pool cut saturated throughput and protected nothing. With a cap of 20 the
       saturated uniform figure fell to 88.6 percent, and a blocked bank stalls every engine within a few entries
       anyway, because walks leave in list order.
     - medium
     - The per-bank cap was dropped, and the specification states that a blocked bank stalls every engine.
     - xbar::test_saturated_uniform, top_traffic_stress::BlockedBankTest
   * - R16
     - A host insert in the first cycles after reset could be wiped by the init sweep. An insert at cycle 2 writes
       row 700, the sweep clears that row at cycle 700, and every record of the key then misses.
     - medium
     - Table commands report busy, and are ignored, until every init sweep has ended.
     - top_scrub_swap::TableCommandAtResetTest

Review of memory protection
---------------------------

The plan for ECC on the weight and leg memories was reviewed in the same way before its RTL was written, and the
held spoiling command was worked through again with it. No fault was found in the held command.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R17
     - Rows that the host never loads, and the whole shadow set, hold random bits after power-up. The patrol reads
       one, finds it uncorrectable and holds the trigger inhibit for good. A symbol delete that clears only the valid
       bit leaves a word one bit away from its old code word, which the decoder then corrects back to valid.
     - high
     - The init sweep writes the all-zero code word to every protected word of both sets, no writer changes part of
       a code word, and table commands report busy until the sweeps have ended.
     - top_ecc_recovery::RandomStartStateTest, lookup::test_ecc_sweep, fanout::test_init_sweep,
       scrub::test_init_sweep
   * - R18
     - A two-bit upset hits the symbol place of critical leg L, and the venue then halts L. The lookup misses the halt,
       L stays fresh and the basket fires on a halted leg. A halt lost to a bad leg state word does the same.
     - high
     - A record lost to an uncorrectable symbol place, leg state word or leg configuration declares a gap on its own
       channel through a request to the sequencer, and the slice holds the trigger inhibit until the gap's own
       inhibit takes over. The channel's legs stay suspect until a snapshot.
     - top_ecc_recovery::HaltLostToSymbolPlaceTest, top_ecc_recovery::HaltLostToLegStateTest,
       slice::test_ecc_uncorrectable_records, tracker::test_ecc_gap_request, tracker::test_ecc_gap_meets,
       ``gap_request`` proof
   * - R19
     - A walk loses basket B's list entry. The host rewrites the entry and clears the status. B's pass in the next
       round ends without a check (a bad scrubber entry, an abort or an out-of-order list), the round ends, and B fires
       short by the lost update. Disabling scrubbing in the middle of the round left the rule undefined.
     - high
     - The inhibit holds from the error to the host's clear, the clear marks every basket rebuilding, and any pass
       over a rebuilding basket is a rebuild that always writes, sets the slot mask and counts, and clears
       rebuilding. With scrubbing off, baskets stay rebuilding until a pass or a row initialization.
     - top_ecc_recovery::LostListEntryRecoveryTest, top_ecc_recovery::ScrubOffDuringRecoveryTest,
       scrub::test_rebuild_passes, bank::test_rebuild_all, regs::test_ecc_status
   * - R20
     - A swap of basket B reads an uncorrectable leg state word, and the pass ends without a check. The next ordinary
       pass neither writes the row nor clears rebuilding, so B never fires again.
     - medium
     - The rule of R19: a pass over a rebuilding basket is a rebuild.
     - top_ecc_recovery::SwapWithLegStateErrorTest, scrub::test_swap_bad_words, scrub::test_leg_ecc_bad_retry
   * - R21
     - The lookup patrol reads bucket row b (slot 0 correctable, slot 1 empty). A host insert then moves entry Y into
       slot 1, and the write-back restores slot 1 as read, so Y is lost. A list row whose other entry the host
       rewrites meanwhile loses the host's entry in the same way.
     - high
     - A write-back is dropped if any other write reached the same RAM row between the patrol's read and its write.
     - lookup::test_ecc_patrol_race, fanout::test_writeback_after_host_write, scrub::test_patrol_writeback_dropped

The budgets were recomputed as well. The widened words fit the tiles that each memory used before, forced patrol
cycles add at most about 16 cycles to a lone hot leg, and tick to trigger had 2 cycles of room.

Review of futures legs
----------------------

The plan for futures legs with a basis term was reviewed in the same way before its RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R22
     - Leg 17 is future F with a basis of 250. At a roll the host installs equity E at leg 17 (configuration, lists,
       state cleared) and writes no basis. E's first quote walks its price minus 250 into every basket, and scrub
       reads agree with it, so nothing detects the error.
     - high
     - The full write of the leg state word, the step that brings a leg up, also sets the basis to 0. A future
       brought up in this way takes its basis by a basis write.
     - top_futures_review::EquityAtFutureIndexTest, top_futures_review::FutureReinstalledTest,
       slice::test_basis_table_words
   * - R23
     - A basis write reads configuration C0 and basis b0. A configuration write then reads and writes C1 with b0, and
       the basis write stores b1 with C0, so the new band is lost. In the other order b1 is lost after its walk has
       gone out.
     - high
     - Host commands reach a slice one at a time and a write answers only after its row is written. Every write of
       the row stores the other word as read, a scanner write-back of the row is dropped if another write reached it
       after the read, and a record behind a basis write sees the new basis.
     - top_futures_race::BasisMeetsConfigurationTest, top_futures_race::ScannerWriteBackRaceTest,
       top_futures_race::FirstPriceBehindBasisTest, top_futures_race::FirstPriceEveryCycleTest,
       slice::test_basis_table_words, slice::test_basis_write_waits
   * - R24
     - Basket B fired on committed frame F0. Speculative F1 moves B down, and a basis walk finds the condition false
       and re-arms. F1 is killed, the undo makes the condition true, and committed F2 fires B a second time.
     - high as stated
     - The arming rule makes the re-arm provisional on the speculative slots in the basket's mask, so F1's kill
       reverses it, and F1's commit keeps it. The basis walk follows the rule like every evaluation that cannot fire.
     - top_futures_review::BasisWalkUnderKilledSlotTest, top_futures_review::BasisWalkUnderCommittedSlotTest,
       resolver::test_basis_under_speculation, resolver::test_rearm_under_open_slots
   * - R25
     - Leg 17 has no price, so no basket holds its contribution. A basis write finds the old basis uncorrectable and
       sets the sticky status, which holds the inhibit and rebuilds all 1,024 baskets for nothing.
     - medium
     - On a leg without a price the write stores the new basis, and the error is only counted and logged. The report
       to the register block is marked count-only.
     - top_futures_review::BadBasisWithoutPriceTest, top_futures_review::BadBasisWithPriceTest,
       top_futures_lean_ecc::LeanBadBasisWithoutPriceTest, top_futures_lean_ecc::LeanBadBasisWithPriceTest,
       slice::test_basis_ecc_uncorrectable, regs::test_basis_ecc_status

Review of FX legs
-----------------

The plan for multi-currency baskets with FX legs was reviewed in the same way before its RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R26
     - A group's ask value starts at (0, 0). Updates of -1 and +1 leave sum 0xFF..FE and carry 2, and bid-only
       updates then move the pending carry up until sum and carry are both 0x8000..0, a legal pair for 0. Read as
       two signed words they add up to -2\ :sup:`80`, so a multiplier fed the pair makes Vask wrong by about
       2\ :sup:`106.7` and a sell fires.
     - high
     - The conversion takes the value that the pair stands for, its sum modulo 2\ :sup:`80` read as signed, and the
       sign that picks the rate comes from the same resolved value.
     - resolver_fx::test_fx_carry_patterns, resolver_fx::test_fx_zero_pair_no_sell,
       resolver::test_pair_patterns, navpub::test_conversion_edges, top_fx_zero::FxThroughZeroTest,
       top_fx_zero::FxCarryWalkTest
   * - R27
     - Basket X holds EUR legs in group 1 (FX entry on EURUSD) and a short EUR hedge in group 2 (a second FX entry
       on EURUSD). A EURUSD tick sends two updates of X, and the evaluation between them sees the new rate in one
       group and the old one in the other, so Vbid jumps by about $10,000 instead of $500 and the armed side fires.
     - high
     - One FX entry per basket and currency. A group converts its net value at the bid or the ask rate by the sign
       of that value, so long and short legs of one currency share a group and an FX tick changes each basket in
       one update.
     - top_fx::ReviewR27Test
   * - R28
     - EURUSD is in all 1,024 baskets, each with a long and a short EUR group. The FX leg then has 2,048 entries,
       which take 1,024 cycles at two a cycle, against the 560 of the hot-leg target.
     - high
     - The fix of R27: one FX entry per basket and currency, so an FX leg has at most 1,024 entries.
     - top_fx_perf::HotFxLegTest
   * - R29
     - The latency allowances were not stated against each other. Memory protection was allowed two cycles and FX
       legs one more, which would add up to 29 against the target of 28.
     - medium as stated
     - No design change. Memory protection measured 26 cycles. FX legs may add one cycle (27), and the last cycle
       is kept for depth-weighted pricing.
     - top_fx_perf::FxLatencyTest, top::LatencyTest
   * - R30
     - ETF and FX entries take list places that the 32,768 weights need. 1,024 baskets with 32,768 weights and one
       foreign currency each need 34,816 basket-major entries against 32,768, and with seven, 40,960.
     - medium
     - Basket-major lists of 40,960 entries per weight set, and leg-major lists of 12,288 entries per slice and set.
     - top_fx_book::FullBookTest, scrub_fx::test_fx_full_list, fanout::test_list_capacity

Faults found by tests
---------------------

These faults were found after the reviews, in the built design, by tests that reached a case the reviews had not
worked through. Each fix was made in the RTL and, where the specification had left the point open, in the
specification as well.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - A scrub pass of basket B has sent its check, and the bank is stalled by a full trigger queue. A row
       initialization of B, written after the check was sent, reaches the row through the background port before the
       check. The check then writes values read before the initialization over it, and the row stays wrong until
       B's next pass. A leg moved between slices in the same window leaves the same stale check.
     - high
     - A spoiling table command written after the check has been sent is held, with ``BUSY`` set, until the bank has
       applied the check, and runs two cycles after the answer.
     - top_scrub_window::WindowBasketInitTest and the seven other tests of the bench, one per kind of spoiling
       command, scrub::test_table_note_hold, scrub::test_table_note_at_check, regs::test_table_hold
   * - T2
     - Slots s and t of two earlier frames of leg L are in basket B's mask and have committed. A committed update of
       B leaves the bank with the mask, both slots are freed and slot t is taken by an unrelated frame of another
       lane, all before the resolver judges the update. The resolver sees slot t speculative in the update's mask,
       blocks the update and counts ``BLOCKED``, and B's trigger is lost.
     - medium
     - An evaluation held in the bank or in the resolver's stages drops the bits of every slot freed since its mask
       was read, so purity is judged on the mask and the slot states of one moment.
     - top_slots::ShortFramesOfOneLegTest, top_slots::SlotPressureSeed1Test to SlotPressureSeed3Test,
       resolver::test_release_in_flight, and the assertion ``a_mask_current`` of ``sng_resolver_lane_chk``
