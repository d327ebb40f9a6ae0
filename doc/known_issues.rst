Known issues
============

Each entry is a test that fails, a target that is missed, a check that is not run, or a weakness, with its reason.
The bench runner reads the test names written as ``bench::test`` under Failing tests and reports those tests as known
failures instead of failing the run. A test named elsewhere in this list must pass.

Failing tests
-------------

None listed.

Missed targets and checks not run
---------------------------------

- ``make synth`` on the current RTL meets 3,125 ps by only 2.2 ps by the layout estimate, on the leg state's
  ``ecc.report`` output from a stage of the leg pipeline (``u_pipe.s1_q[425]``), with a 32 x 33 multiplier at 2.5 ps
  and the resolver's conversion at 3.7 ps. The whole design meets by 17 ps, from the configuration row of resolver
  lane 6 to its buy limit. The run before the reset gates, the sequence numbers' bit 32 and the ``STALE`` count met
  by 0.7 ps on a stage of the leg pipeline (``s1_q`` to ``s2_q``). The run before the leg state, the fan-out engine and the register block changed met by
  0.4 ps on the leg state's ``walk_out.data`` output, and the run before the accumulator bank's last change met by
  2.5 ps inside the multiplier, with the whole design at 33 ps on the NAV publisher's value register. The first run
  with FX legs missed by 19.8 ps, on the leg state's ``init_done`` output, whose combined flag crosses the whole block,
  which has grown by the group memories and product caches to over 1,435,000 cells and 2,248 register-file tiles. A
  register for the combined flag at the top left a miss of 17.1 ps on the same output, and a second register for each
  unit's flag ahead of the combination took it off the list. The leg pipeline's stage from ``s1_q`` to ``s2_q`` had
  missed by 2.7 ps in the run at 17.1 ps without any change of its RTL. The margins of the design are therefore within
  the 25 ps that a run moves by.
- ``make synth-unit UNIT=sng_regs`` meets 3,125 ps by 27.9 ps by the layout estimate, on the path from ``rst_n`` to
  ``s_axil_rvalid``. Every ready and response valid of the host port, and ``irq``, is its register gated by ``rst_n``
  at the port, so that it is low in every cycle of a reset, and synthesis takes ``rst_n`` for that gate from the end
  of the reset's inverter tree. The layout (``make pnr-unit UNIT=sng_regs``) meets setup by 828.0 ps on the path from
  ``rst_n`` to ``s_axil_awready`` and hold by 21.3 ps, and is proved equal to the RTL (``make eq-unit UNIT=sng_regs``).
- ``make synth-unit UNIT=sng_ab_tracker`` meets by 10.3 ps (27.9 ps before the channels kept bit 32 of their next
  sequence numbers), on the path from ``lane_in_data`` into a venue pipe's gap note. Its layout meets setup by
  106.7 ps and hold by 20.6 ps (``make pnr PNR_UNITS=sng_ab_tracker``).
- The fan-out engine now decides its list port (walk, host or patrol write-back) a cycle ahead, so the tile enables,
  address and write data come from registers, and it is laid out at the core utilization of every other unit (25%),
  where it had missed setup by 345.1 ps (``make pnr-unit UNIT=sng_fanout``, 202.2 ps of setup slack now with FX legs
  and the split into submodules). The correction of a list row was not given a cycle of its own. A walk row is still
  checked in the registered row, and a row with a correctable error still holds the walk for one cycle while the
  corrected row is loaded, so a clean row reaches the multipliers in the cycle it did before. A correction stage
  behind the registered row made every corrected row cost two cycles, which ``fanout::test_hot_leg_rate`` refuses (a
  span of at most 512 cycles plus one per corrected row), and a check on the read itself missed setup by 1,136 ps in
  layout, from the list's tile select through the read select and the decoder. Both were reverted. The path into
  ``row_data_q`` that had missed by 236.8 ps at 25% met by 628.7 ps in the layout that followed. By the synthesis estimate of
  the unit alone (``make synth-unit UNIT=sng_fanout``) the split unit meets by only 18.7 ps, from ``row_data_q`` into
  a multiplier's first stage, where the RTL before the split met by 8.5 ps.
- The layout of the split fan-out engine (``make pnr-unit UNIT=sng_fanout``) meets setup by 202.2 ps and hold by
  20.5 ps, with no router DRC violation, and its routed netlist is proved equal to the RTL. Before the split it met
  setup by 396.8 ps with no pin over the slew limit, and now 308 pins are over it, by up to 373 ps. The RTL before
  the split, laid out again by the same flow on the same day, gave its old figures again, so the split costs the
  margin. Synthesis builds the split RTL with 39,895 cells in place of 43,021, with the same 9,065 registers, and
  the layout of that netlist needs 2,105,991 um of wire in place of 1,494,116. Its first global routes overflow by
  408,715 tracks in place of 119,794, and global routing took 33 minutes in place of 43 s and still ended 1,573
  tracks over, mostly on M6. A trial that kept the list memories in the parent, with the same netlist otherwise,
  overflowed its first routes by 400,167 tracks, so the place of the memories in the hierarchy is not the cause.
  What synthesis builds differently for the split RTL has not been found.
- The split of the fan-out engine was proved by the equivalence checker in three runs: the netlist of the old RTL
  against the new RTL in the default and the lean build (``make eq-rtl``), and the netlist of the new RTL against the
  old in the default build (``make eq-runs``). The memory macros are compared at their pins only. The netlist of the
  new lean RTL against the old was not checked, and the lean proof's old side takes the unit's shell and lean file
  list from the split RTL, because the shell before the split had no build parameter.
- A host list command that the table window withdraws at its 8,192-cycle limit in the very cycle in which the
  fan-out engine grants it the list port is still written. The engine serves a waiting host command within 16
  cycles, so the limit is not reached in normal operation, and the specification allows a table to carry out a
  command that timed out.
- Since the list port is decided a cycle ahead, the fan-out engine keeps one row fewer in flight under crossbar
  backpressure, and a host command may wait one cycle longer for its turn.
- The accumulator bank's update stage (``u_bank.p1_op`` to ``p2``) must meet by at least 50 ps in ``make synth`` and
  in the bank's layout. It meets by 617.9 ps in ``make synth-unit UNIT=sng_accum_bank`` and by 1,009.8 ps at the
  slow corner in ``make pnr-unit UNIT=sng_accum_bank``, since the bank compares the pass numbers a stage ahead
  (287.9 ps and 953.7 ps before). Its margin within ``make synth`` is not shown. The synthesis report lists only the
  four latest paths between registers of ``sng_top``, where the banks are built, and the stage is not among them, so
  on the current RTL it meets by at least 11.2 ps, the fourth of them. The synthesis of the whole design builds each
  bank's coverage sum as a carry chain sized to the clock. A second attempt registered each match of a check as one
  flop and formed the coverage sums straight from registers, ahead of the select of the row source. It passed the
  bank's tests and the top-level benches, but the unit then met by only 376.9 ps in ``make synth-unit`` and 892.8 ps
  in its layout, and its margin in ``make synth`` was not shown either, so it was not taken. These are the best
  figures after two attempts. The unit's worst path is from ``eval_out_ready`` to ``fix_done_valid`` at 113.4 ps in
  ``make synth-unit``, where it was 627.0 ps.
- The leg state's ready outputs no longer follow the slot states, and its layout meets setup by 145.5 ps
  (``make pnr PNR_UNITS=sng_leg_state``). ``make synth-unit UNIT=sng_leg_state`` meets by only 9.1 ps, from
  ``rec_in_data[9]`` to ``drain.inhibit_valid``, a path that the last change of the unit (the went-stale bit of the
  speculation buffer and the ``STALE`` count from the write stage) did not touch. It met by 26.9 ps before that change,
  and by 15.4 ps after the first half of it. ``make synth`` lists no path from an input to an output of the leg state.
- The resolver's product caches keep the ``fakeregfile_64x64`` tile (56 a lane, 448 in all), because the pin edge of
  ``fakeregfile_128x64`` did not route in the bank, the symbol lookup or the leg state. The unit holds 488 macros and
  is laid out with a macro halo of 5 um in x and 1 um in y, where every other unit has 2 um. With 2 um its first
  layout on the RTL with FX legs did not finish (21,726 tracks of global routing overflow, 376 router violations after
  90 minutes). With the wider halo it passes ``make pnr-unit UNIT=sng_resolver`` and ``make eq-unit
  UNIT=sng_resolver`` on the current RTL.
- ``make synth-unit UNIT=sng_resolver`` misses 3,125 ps by 37.0 ps by the layout estimate on the current RTL, on a
  carry chain from ``pair_sum[2]`` to ``low_q[54]`` in the ask conversion of lane 3. The conversion has not changed
  since the run that missed by 12.0 ps in lane 2, and the only change of the unit since is the gate of
  ``m_trig_tvalid`` by ``rst_n``. It met by 1.6 ps before the last change of the conversion. The layout of the same
  netlist meets setup by 227.4 ps (``make pnr PNR_UNITS=sng_resolver``), so the miss is one of the synthesis estimate
  only. ``make synth-unit UNIT=sng_nav_pub`` meets by only 0.4 ps (3.3 ps before the gate of ``m_nav_tvalid``), on
  the same path inside the publisher, and its layout meets setup by 272.4 ps. In both, the synthesis rebuilds the hand-written parallel-prefix adders of the conversion as carry chains
  sized to the clock, so a small change of the RTL can move the figure by tens of picoseconds.
- The NAV publisher converts the bid and the ask of a group in the same cycle, with a multiplier for each, shared over
  the groups. With one multiplier shared by both sides a round of all 1,024 baskets took more than the 16,384 cycles
  that the top-level benches wait for it. A basket takes eight background reads, so a round now takes about 10,500
  cycles where it took about 2,000.
- The fan-out engine decodes the ETF and FX kinds from one bit each. The table window refuses kind 3, so it is never
  stored, but an entry whose kind reads 3 after a miscorrected triple error would act as an ETF and an FX entry at once.
- A basket-major list that runs past entry 40,959 reads all-zero entries until the address wraps at 65,536, and the
  pass then ends as ``ORDER``. The specification does not cover such a list and no test makes one.
- When a basket-major list is both out of order and breaks the currency rule, the first faulty entry in list order
  decides whether ``ORDER`` or ``FX_LIST`` counts. The reference model reports ``ORDER`` in that case, so the tests do
  not combine the two faults.
- After a host row write of a basket whose FX or ETF leg already has a price, a killed frame of that leg can bring the
  committed rates back in the design through its undo, which the reference model does not follow. The tests quote
  such a leg again before they compare.
- The FX benches run in the default build only, with seed 1. The lean build runs FX legs only through the benches that
  it shares with the default build.
- The FX tick-to-trigger figure meets its budget of 27 cycles with no cycle to spare, for a dollar, a foreign and an FX
  leg alike (``top_fx_perf::FxLatencyTest``).
- Under Verilator, ``top_fx_traffic::FxRandomProbeGapsTest`` once ran past the bench's 1,500 s limit on a loaded
  machine before the through-zero and carry-walk tests were moved to a bench of their own (``top_fx_zero``).
- No FX test has run on the synthesized netlist, because ``make gate-top`` takes only tests of the quick set and the
  FX tests are in benches of their own. On the netlist of the current RTL, ``make gate-reset`` passes (lanes open
  6,146 cycles after reset) and ``make gate-top`` passes (``LatencyTest`` measures 27 cycles from tick to trigger, as
  on the RTL). ``make gate-reset GATE_UNIT=sng_fanout`` was last run on the fan-out engine before currency groups.
- A basis write that waits for its leg in the speculation buffer holds every later record of its slice, not only
  those of its own leg, so that no record can pass it. While it waits, a tick of another leg of that slice waits too,
  and the tick-to-trigger figure holds only for a slice without a waiting basis write. The wait ends with the verdict
  of the frame that holds the leg.
- The specification does not give a patrol's time per row. At ``PATROL_INTERVAL`` 1 the ECC benches measured about 4
  cycles a row in the fan-out engine, 2 in the symbol lookup and 7 in the scrubber, because each patrol has one row in
  flight. The tests of ``top_ecc`` wait for a second patrol round at the pace they measured, up to 8 cycles a row.
  ``top_ecc::ScrubListTest`` reads its repaired entry back through the table window instead of waiting for a second
  scrubber round.
- ``top_ecc_soak`` holds the basket-word patrol test and two of the three ECC stress seeds, and runs outside CI
  (``make test BENCHES=top_ecc_soak``), because the scrubber's patrol reaches the basket words only after about
  460,000 cycles and the seeds check the same cases with other words. CI runs ``top_ecc`` without the basket-word
  test and ``top_ecc_stress`` with seed 1.
- The top-level benches that ran close to their wall-clock limits on a loaded machine got longer ones: ``top_lean``,
  ``top_scrub_lean``, ``top_kill`` and ``top_slots`` 900 s (from 600 s), ``top_gap`` and ``top_scrub_stress`` 1,200 s
  (from 900 s). Memory protection doubled the init sweep that every test waits for (5,120 cycles), and its decoders
  slow the simulation. ``top_slots`` ran past its 600 s limit beside the other benches. No test or check changed.
- The ``scrub`` bench has once run past its 600 s limit on a heavily loaded machine. It needs about 137 s of CPU
  time, and took 138 s on a core of its own, 271 s and 293 s beside other jobs at a load of 15 to 23 on 8 cores,
  and 154 s under Verilator with coverage. It therefore overruns only when it gets less than about a quarter of a
  core. Its longest test is ``test_ticks_during_pass`` (58 s of the 271 s run).
- The sequencer proof (``make formal``, ``tracker``) took 230 s of its 300 s limit on a lightly loaded machine, and
  has run past the limit on a heavily loaded one. The slices' gap requests are held off in it and proved in a proof of
  their own (``gap_request``, 14 cycles) to keep it from growing.
- The frame controller keeps a slot whose take report is pending out of its offers, so its offers depend on the take
  report within the cycle. The path runs from a tracker register through the frame controller to the sequencer
  registers, and the unit by unit layout times it only as two parts against the port delays.
- The full design meets 3,125 ps in synthesis by the layout estimate (``make synth``). Its margin in layout is not
  known, because the design is laid out unit by unit, so a path that crosses units (such as
  the take report above) is timed only in parts against the port delays.
- A layout's slack moves by up to 25 ps when only the hold margin changes (the tracker from 23.1 ps to -1.5 ps, the
  scrubber's hold from 12.9 ps to -6.5 ps, in earlier layouts), so a unit whose slack is under that can miss in a
  later layout. In the layouts of the current RTL the scrubber meets hold by 3.6 ps, where hold repair could not reach
  its 25 ps margin, the NAV publisher by 18.3 ps and the resolver by 18.8 ps.
- The fan-out engine's clock reaches its 40 list tile pins 300 to 500 ps before its registers at the slow corner
  (289.0 ps against 783.2 ps at a register in an earlier layout at 25%), so paths into the tiles lose that time. With
  the tile inputs driven from registers, every path into the tiles meets by at least 947.1 ps at 25%.
- ``make gate-top`` runs quick-set tests through a bench that serves the ports over pipes (``dv/gate``). It cannot
  run a test that sends without waiting, pauses a lane or a sink, or reaches into the hierarchy. ``LatencyTest``,
  ``RegisterResetTest`` and ``EightInputsOneBasketTest`` pass on the netlist of the RTL with FX legs. The other
  quick-set tests that the bench can run have passed through it on the RTL only.
- A whole pass of ``.ci/run`` took 70 minutes 23 seconds on the 8-core machine with no other work, and 62 minutes
  34 seconds (455 minutes of CPU time) on the final RTL beside other runs, far past the aim of half an hour
  (22 minutes 4 seconds before currency groups). The idle pass was 530 minutes of CPU time, so the stages run
  side by side leave no idle core, and the order of the benches and the splits of the long ones cannot bring it
  within the aim. The FX benches and the longer list sweep (6,144 cycles, which every top-level test waits for) added
  the work, and three quarters of it is the coverage stage, whose top-level benches spend most of their time in the
  Verilator model (see the next entry).
- Under Verilator with coverage a top-level bench takes about twice the CPU time that it takes on the project's
  simulator (``top_kill``: 219 s against 109 s), and three quarters of it is spent in the model. About 40% goes to the
  model's input-combinational functions, which it evaluates again at every step because ``--public-flat-rw`` lets VPI
  write every signal. A top-level model that let VPI read every signal but write only the top-level inputs and the RAM
  arrays ran ``top_kill`` with coverage in 70 s where the current model took 196 s at about the same load, and every
  test passed at the same simulated time. On that model the scrub benches found no RAM model, because VPI no longer
  showed the RAM parameters (``DEPTH`` and ``WIDTH``), and ``--public-params`` did not bring them back. It has not
  been run on the other benches. A second model, built without ``--public-flat-rw`` and with a configuration file that
  made every signal readable and only the top-level inputs, the RAM arrays and the signals that tests force
  writable, ran ``top_kill`` with coverage in 56 s, and ``fanout`` and ``slice`` passed on it. Its rule also made the
  index of every generate loop public, so the simulator's interface showed each generate loop as a scope of its own
  and no longer as an array (``g_bank[i]``, ``g_set[i]``), and the RAM walk of ``top_scrub`` and seven tests of
  ``scrub`` failed. The benches therefore still use ``--public-flat-rw``. Two of the 5,116 coverage
  points of ``top_kill`` (branches in the tracker and the symbol lookup) were hit on the current model and not on the
  other, probably because the random initial values differ between the two models. A third model of the RTL with FX
  legs was built with the same rule, the parameters made readable by ``--public-params`` and write access for the
  top-level module, the RAM arrays, the patrol position of the scrubber and the stall of ``top_scrub_window``. The
  RAM parameters were readable again, but the index of each generate loop still made the loop a scope of its own,
  and ``top_scrub_stress`` failed in its RAM walk. That model ran ``top_fx::CurrencyBasketsTest`` with coverage in
  121 s of CPU time where the current model took 316 s, side by side on the shared machine, and its build took
  about four times the CPU time to verilate (336 s against about 75 s) and 250 MB of C++ in place of 140 MB. The
  benches can take such a model once they reach generate blocks by name (``g_set[0]``) rather than by index, in the
  RAM walk and in the four benches that index ``g_bank``, ``g_set`` or ``g_lane``.
- Every top-level test still resets the block and waits for its own init sweep (6,146 cycles with the lists of FX legs), about a third of the
  time of the quick benches on the project's simulator and under Verilator. Tests cannot share one sweep, because
  the tables cannot be loaded and the lanes stay closed until the sweep ends, and a test that began from the state of
  the previous one would see other counters, interrupt status, channel states, arming, slot masks and symbol
  placement than its expected values assume, and other scanner, patrol and time-base phases than the gap-window and
  scanner-race tests measure from reset. Sharing would therefore change what the tests check.
- The quick top-level bench (``top``) ran past 600 s under Verilator with coverage beside the other benches, and its
  limit became 900 s, the same as the other top-level benches of its size. When the gap tests came to wait out the
  trigger inhibit of a scanner sweep or two, it ran past 900 s as well, so ``HaltLostInGapTest`` and
  ``GapInhibitWindowTest`` moved to a bench of their own (``top_gap``). No test or check changed in the move.
- ``make -j3 coverage`` on the RTL with futures legs took 122 minutes on 8 cores shared with other work (load average 15
  to 20). Five top-level benches ran past their wall-clock limits under coverage and left no coverage data: ``top`` and
  ``top_slots`` (900 s), ``top_traffic`` and ``top_futures_traffic`` (1,500 s) and ``top_ecc`` (1,800 s). Run in groups
  of tests on the same model, the tests of ``top_futures_traffic`` passed in 2,626 s together, so that bench needs about
  twice its limit under coverage at that load. It was then split into three benches with the same 1,500 s limit
  (``top_futures_traffic``, ``top_futures_gaps`` and ``top_futures_perf``), which took 355 s, 266 s and 363 s on the
  project's simulator. In a run of ``.ci/run`` on the same loaded machine, ``top_ecc`` and ``top_traffic`` also ran past
  their limits under coverage, and their native runs took 929 s and 1,225 s (``top_scrub`` 597 s of its 900 s). Each of
  the three was then split in two with the same limit: ``top_traffic_stress`` (the hot leg, symbol churn and blocked
  bank tests), ``top_ecc_legs`` (the leg state and configuration tests) and ``top_scrub_swap`` (the swap and table
  command tests). ``top_futures_review`` (702 s natively in that run) and ``top`` also ran past their limits under
  coverage there, and the first was split as well (``top_futures_race``, the cases where a basis write races another
  request). ``top`` (602 s natively) was split too, into ``top`` and ``top_load`` (the hot-leg, line-rate, random, reset
  and swap tests). No limit was raised and no test or check changed.
- ``make coverage`` has not been run complete on the RTL with FX legs. At one job, every unit bench of CI ran under
  Verilator with coverage, and 8 of the 30 top-level benches (``top_ecc``, ``top_ecc_legs``, ``top_ecc_recovery``,
  ``top_ecc_stress``, ``top_futures_review``, ``top_traffic``, ``top_traffic_stress`` and ``top_fx_tables``). Each
  top-level model with coverage took 13 to 18 minutes to build on one slot. Over that data the RTL reached 99.2% of
  lines and 99.4% of branches, and 416 of 426 cover points were hit with one excluded. The nine points missed are the
  maximum length, overflow and timeout bins of the frame controller's verdict reasons (``cg_verdict_reason``), which
  only the top-level benches that did not run can reach, and which the last complete run on the RTL with futures
  legs hit. Every FX cover point of the fan-out engine, the accumulator bank, the resolver lane and the scrubber was
  hit by a unit bench.
- Every port delay refers to the clock pin of one register of the unit, which stands for the neighbour's leaf of
  the same tree. The skew between that leaf and the neighbour's real one is covered only by the clock
  uncertainty (100 ps for setup, 20 ps for hold).
- The random tests of ``top_futures_traffic`` write bases during a burst only to legs that get no record in that
  round, because the model cannot tell from the ports where a host command falls among the records of its leg. A
  basis write that waits behind speculative records of its own leg is covered only by the directed tests of
  ``top_futures``, ``top_futures_review`` and ``top_futures_lean``.
- The futures tests of the lean build run in two benches, ``top_futures_lean`` and ``top_futures_lean_ecc``, with
  limits of 1,200 s. Under Verilator with coverage on a loaded machine they took 516 s and 467 s, and as one bench
  they ran past 600 s. The lean build has no NAV stream and no swap, so neither is checked there, and
  ``top_futures_lean::LeanBasisWriteDuringScrubTest`` covers basis writes during scrub passes only.
- Rule-based random tests do not check for a missing trigger during their bursts, because the order of updates
  from different legs is free. In ``top_traffic`` and ``top_long::RandomGapsTest`` a missing trigger is caught only
  by the exact probes at drained quiet points, where every enabled basket is re-armed and then fired once from its
  ETF.
- The end of a gap's trigger inhibit is checked only against a window, because the ports do not show where each
  scanner is in its sweep. The model takes the inhibit as held until 40,945 cycles after the earliest cycle at which
  the gap can have been declared, and as ended two sweeps (81,920 cycles) after the quiet point where the test
  declares it, plus every cycle of traffic after that point, 16 cycles for each leg of the fullest slice and 1,024
  cycles (see Model limits in the top-level testbench notes). An inhibit that ends inside the window passes.
  Within a burst the model learns of a gap only at the next quiet point, so only triggers of frames begun after
  that point are judged against the held part. ``top_gap::GapInhibitWindowTest`` ticks a leg 2,000 cycles before the
  window opens and once after it closes. The random tests with gaps (``top_long::RandomGapsTest``,
  ``top_traffic::RandomProbeTest`` and ``top_traffic::RandomProbeGapsTest``) fire every basket 9,000 cycles before
  the window opens and probe again after it closes. An inhibit that ends more than about 2,000 cycles early, or
  that lasts past the window, therefore fails. The random tests of ``top`` declare no gaps.
- A declared gap holds both lanes of its venue for ``GAP_HOLD`` cycles. Random traffic whose gaps follow each other
  closely fills the lane record queue, and frames are killed for overflow, which the model does not predict (seed 603
  with 160 events in one burst: nine gaps on venue 1 within 1,600 cycles, two frames killed on lane 2). The random
  tests therefore keep a burst to 100 or 120 events, and each probe first checks that no frame was killed for
  overflow.
- The tests of ``top_scrub_window`` hold the target's check at its bank for 100 cycles by forcing the ready of the
  bank's check port low through the hierarchy. The force stands for a bank stalled by a full trigger queue, which
  the ports cannot bring about while a check is sent, because the pass's drain barrier waits for every trigger to
  leave. Each spoiling command is written at the first cycle at which it no longer aborts the pass (nine cycles after
  the release of the held trigger), while the check waits. Each test reaches that one offset only. Before spoiling
  commands were held, all eight tests failed, and in ``WindowBasketInitTest`` the stale check wrote over the
  initialized row. The bench needs the hierarchy names of the banks' check ports and cannot run on the netlist.
- The tests of ``top_slots`` check that a sample of one basket's slot mask shows all eight slots in use at least
  once. The twin tests meet it by a thin margin (on the RTL with futures legs, ``TwinRaceSeed1Test`` in 6 of 276
  samples, seeds 2 and 3 in 10 of 310 and 7 of 269), so a change of timing in the sequencer can make them fail that
  precondition without a fault.

Cover points not hit
--------------------

None listed. In the last run of every CI bench under Verilator (``make coverage``, default seed, on the RTL with
futures legs, on a loaded machine) 395 of 398 points were hit, with the benches that ran past their limits rerun in
groups of tests. The other three (``bank2_x_two_rows``, ``halt_x_copy_a_x_kill`` and ``halt_x_copy_b_x_kill``) had
been hit in earlier runs, and lie in benches that gave no data in that run, so ``make coverage`` still requires them.

Open design points
------------------

- The scrub bench checks the scrubber against Python models of the slices' read ports and the banks' capture rows.
  The scrubber with the real leg pipelines and banks is covered only by the top-level benches.
- A scrub pass's drain barrier also waits for a frame that is still arriving on a lane. In the top_scrub bench
  (SlowFrameDuringPassesTest), a committed frame of 41 records on a leg in no basket, sent at one beat every 16
  cycles, held the pass of an empty basket open for 1,304 cycles, where such a pass otherwise takes 40 to 120. In the
  R14 case (``top_scrub_swap::SwapSpeculativeLegTest``) the rebuild's check therefore lands after the long frame's kill. Under line-rate
  traffic the frames are short, and every pass of the largest swap met its bound (``top_scrub_swap::LargestListSwapTest``).
- The saturated crossbar figure clears the 92% target by 0.26 points on its worst seed.
- Staleness is computed modulo 2^16 time-base ticks, so a staleness limit must stay one sweep below 65,536 ticks.
- The crossbar matching is proved at 8 by 8, the wait bound at 4 by 4 and the pool at 2 by 2 inputs and banks in
  ``make formal``. Run by hand, the checker's wait bound took 7.4 minutes of PDR at 5 by 5 (64 cycles), too long for
  ``make formal``, and gave no answer in 40 minutes at 8 by 8 (259 cycles). The 8 by 8 bound is therefore argued by
  hand and checked in simulation only.
- The sequencer proof is bounded at 18 cycles. It runs one venue pipe with two channels, sequence numbers below 8,
  a gap hold of 2 cycles and no host writes. A second proof of the same pipe takes its sequence numbers from the top
  eight (0xFFFFFFF8 and up) and is bounded at 12 cycles, because at 18 it ran past the proof file's 300 s limit.
- The frame controller proof is unbounded, but with one lane, two tags, epochs of 4 cycles, two work items in flight
  and at most one closed frame waiting for its verdict behind the open one.
- The leg state proof (``make -C formal leg_state``) is bounded at 16 cycles from reset and is not part of
  ``make formal``. With the SECDED decoders its bounded check took 7 minutes on a loaded machine, and with the leg
  matches that the speculation buffer and the forwarding make a cycle ahead it took 629 s of its 900 s limit (253 s
  of CPU time) at a load of about 34 on 8 cores. Its cover run does not finish within the 900 s limit of the proof
  file. Run with a 40-minute limit, it reached every cover point
  but ``c_undo_taken`` and ``c_marked_undo``, which are both hit in the slice bench. It runs one slice at 4 legs (a 4-cycle init sweep) with the full 16 speculation entries, two
  slots that the frame controller frees only when the slice holds no work, and scrub reads of the slice's own legs.
  Host writes may flip any bits of the words they store, so held reads and dropped records are part of the search.
  Only the checker's single-expression invariants are proved. Its sequence and implication properties
  (``a_walk_stable``, ``a_host_answer``, ``a_scrub_answer``, ``a_leave_after_undo``, ``a_record_waits`` and the
  handshake checks) are checked in simulation only, because the proof front end reads neither.
- An undo whose leg's committed state word has an uncorrectable error cannot be formed. The speculation entry then
  leaves without a walk, and the banks keep the killed frame's changes of that leg, and its slot count, until the
  host repairs the word, clears the status and the baskets are rebuilt. Triggers are inhibited all that time.
- The SECDED checker (``sng_secded_chk``) is bound in the ``secded`` bench only. The simulator cannot bind below
  a bound checker, and the fan-out and scrubber checkers decode words with the decoder themselves. The decoder is
  proved at every width in ``make formal``.
- The leg pipeline model has one slice, one basket and one pass per run, so the pass number that a capture mark
  carries is not checked. Its run takes 281 s with four threads on a shared host, close to the five-minute limit.
- A slot released during a swap pass restarts in the pass by timing. The scrubber drops the reads of the slot's
  earlier use 6 cycles after the release, and a bank drops the slot's read count from a check that it is offered, or
  applies, within 8 cycles of the release, holding that drop however long it stalls the check. The top-level checker
  ``sng_top_chk`` asserts the two timings this needs: a scrub read is answered within 5 cycles (3 when the leg's
  words are clean, and up to 5 when the read waits for a corrected word), and a released slot's
  next use reaches a speculation buffer no sooner than 5 cycles after the release. The benches reuse a slot rarely,
  and the closest reuse seen was 36 cycles after its release, so the second assertion is seldom near its bound.
- A slot released after the record drain alone, one drain too early, passes the checks of
  ``top::KillWhileNextTickWaitsTest`` unnoticed. In ``top_scrub::KillUndoAcrossReadTest`` only the bank's bound
  checker catches it.
- The swap tests of ``top_scrub_stress`` see a slot only through the basket's slot mask, read while a frame is held
  and at a drained point, because the ports do not show which slot a frame took or whether a pass read a speculative
  value. The drain barrier usually waits for the held frame, so a release after the rebuild's check happens in only 4
  to 8 of the 32 events of each seed. ``ScrubTableAccessTest`` expects exactly six retries, which takes the interface
  description's list of spoiling commands as complete, and it assumes that a pass over its 1,604-entry list is still
  reading 1,400 cycles after the open.
- A leg that one frame's records make stale, then fresh, then stale again counts ``STALE`` once at the frame's commit,
  where records of frames with verdicts would count it twice. The limit must pass twice within one frame for this.
- The specification does not say what a delete leaves in a symbol place, whether a symbol write over a word with an
  uncorrectable error counts it or sets ``ECC_ERROR``, or how often an insert's moves count ``UNCORRECTABLE`` when they
  read a bad row again. ``top_symbol_window`` checks the valid bit, place and bit 95 of an emptied place, and accepts
  either answer for the other two.
- ``top_counts::StaleCorrectedLimitTest`` puts its three legs in slice 0, so its expected correction log rests on the
  scanner's order within a slice. The specification does not say whether the slices' scanners run in step.
- ``top_short_reset`` times its resets by the drain epochs, which advance every 32 cycles. If bring-up ever delayed an
  epoch, the test would still check the block after each reset but could miss a reset that meets a non-zero epoch.
- The host port checker of the unit benches (``dv/lib/host_port.py``) samples the port after each rising edge, so a
  reset that starts in the middle of a cycle is checked from the next cycle. The top-level reset check samples every
  cycle with ``rst_n`` low, the first included.
- ``sng_leg_state_chk``'s ``a_stale_counted`` forms the store that must count ``STALE`` from the same terms as the
  leg state does, so it checks the count's timing and the terms' sources but not the rule itself. The rule is checked
  against the reference model by the slice and top-level tests.
- The bound checkers hold off their look-back properties for the first cycle after a reset in two ways: the register
  block's checker through ``disable iff`` on a sampled flag, the others through a flop at the front of the
  antecedent. Both hold after a reset of one edge.
