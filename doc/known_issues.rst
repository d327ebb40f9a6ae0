Known issues
============

Each entry is a test that fails, a target that is missed, a check that is not run, or a weakness, with its reason.
The bench runner reads the test names written as ``bench::test`` below and reports those tests as known failures
instead of failing the run.

Failing tests
-------------

None listed.

Missed targets and checks not run
---------------------------------

- The full design meets 3,125 ps in synthesis with 1.0 ps to spare by the layout estimate (``make synth``). The
  margin of the whole design in layout is not known, because the design is laid out unit by unit.
- In layout the crossbar (at reduced pool size) and the fan-out engine fail hold on paths from their input ports
  (-150.8 ps and -108.2 ps, ``make pnr-unit``), where hold repair stopped at its buffer limit.
- The accumulator bank did not route in three layout attempts (best run: 820 router violations on M4 at the
  register-file macros' pin edges, ``make pnr-unit``).
- The resolver, scrubber, symbol lookup, leg state, register block and NAV publisher have not been laid out.
- The cover points of the test plan are not written yet, so ``make coverage`` checks lines and branches only.
- The top-level hot-leg case with every basket firing is measured only in the long bench, outside CI, and only by
  reading a basket row back (575 cycles including the read interval), because no port shows the end of a walk.

Open design points
------------------

- A table command accepted after a scrub pass has sent its check, and before the bank has answered it, does not abort
  the pass. The check carries values read before the command, so a spoiling command in that window is corrected only
  by the basket's next pass.
- The scrub bench checks the scrubber against Python models of the slices' read ports and the banks' capture rows.
  The scrubber with the real leg pipelines and banks is covered only by the top-level benches.
- A scrub pass's drain barrier also waits for a frame that is still arriving on a lane. In the top_scrub bench
  (SlowFrameDuringPassesTest), a committed frame of 41 records on a leg in no basket, sent at one beat every 16
  cycles, held the pass of an empty basket open for 1,288 cycles, where such a pass otherwise takes 40 to 120. In the
  R14 case (SwapSpeculativeLegTest) the rebuild's check therefore lands after the long frame's kill. Under line-rate
  traffic the frames are short, and every pass of the largest swap met its bound (LargestListSwapTest).
- The crossbar pool has no per-bank cap, so updates waiting for one blocked bank can take all shared entries (0.505 of
  the full rate for the other inputs in the crossbar bench's half-on-one-bank pattern). The specification, section
  Crossbar, states why this does not matter at the block level. The top-level test of a blocked bank is not written
  yet.
- The saturated crossbar figure clears the 92% target by 0.26 points on its worst seed.
- Staleness is computed modulo 2^16 time-base ticks, so a staleness limit must stay one sweep below 65,536 ticks.
- The crossbar matching is proved at 8 by 8, the wait bound at 4 by 4 and the pool at 2 by 2 inputs and banks in
  ``make formal``. Run by hand, the checker's wait bound took 7.4 minutes of PDR at 5 by 5 (64 cycles), too long for
  ``make formal``, and gave no answer in 40 minutes at 8 by 8 (259 cycles). The 8 by 8 bound is therefore argued by
  hand and checked in simulation only.
- The sequencer proof is bounded at 18 cycles. It runs one venue pipe with two channels, sequence numbers below 8,
  a gap hold of 2 cycles and no host writes.
- The frame controller proof is unbounded, but with one lane, two tags, epochs of 4 cycles, two work items in flight
  and at most one closed frame waiting for its verdict behind the open one.
- The leg state proof (``make -C formal leg_state``) is bounded at 16 cycles from reset and is not part of
  ``make formal``, because its bounded check and its cover run take about 2.5 and 8 minutes. It runs one
  slice at 4 legs (a 4-cycle init sweep) with the full 16 speculation entries, two slots that the frame controller
  frees only when the slice holds no work, and scrub reads of the slice's own legs. Only the checker's
  single-expression invariants are proved. Its sequence and implication properties (``a_walk_stable``,
  ``a_host_answer``, ``a_scrub_answer``, ``a_leave_after_undo``, ``a_record_waits`` and the handshake checks) are
  checked in simulation only, because the proof front end reads neither.
- The leg pipeline model has one slice, one basket and one pass per run, so the pass number that a capture mark
  carries is not checked. Its run takes 281 s with four threads on a shared host, close to the five-minute limit.
- A slot released during a swap pass restarts in the pass by timing. The scrubber drops the reads of the slot's
  earlier use 4 cycles after the release, and a bank drops the slot's read count from a check that it is offered, or
  applies, within 8 cycles of the release, holding that drop however long it stalls the check. This relies on a read
  being answered within 3 cycles of its issue and on a new use of a slot reaching a leg's speculation buffer no sooner
  than about 9 cycles after the release, which the pipeline depths give but no assertion checks. The leg pipeline
  model checks the rule without these timings.
- The bank bench releases slots while nothing is in flight, while a check waits for a stalled bank, and between a
  check's take and its apply. A release in the cycle a check is applied, and a release during a burst of updates, are
  not tested at the bank.
