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
- Rule-based random tests do not check for a missing trigger during their bursts, because the order of updates
  from different legs is free. In ``top_traffic`` a missing trigger is caught only by the exact probes at drained
  quiet points, where every enabled basket is re-armed and then fired once from its ETF.
- The reference model lifts the trigger inhibit of a gap 45,000 cycles after the gap, but a scanner sweep begun after
  the gap can end up to two sweeps (about 82,000 cycles) after it. A probe of ``RandomProbeTest`` (bench
  ``top_traffic``, seed 601) fired 51,000 cycles or more after the last gap made no trigger, so the probes now wait
  two sweeps. The rule-based random tests of ``top`` and ``top_long`` still use 45,000 cycles and would not notice a
  longer inhibit.

Open design points
------------------

- A large basket under steady traffic may never finish a scrub or a weight swap, because any update to the basket
  during its recompute forces a retry (design review S6). During a swap the basket stays marked rebuilding and
  cannot trigger.
- The symbol lookup keeps two copies of each cuckoo way so that host updates never delay a lookup. This doubles the
  lookup memory.
- Inputs of the crossbar held back by one blocked bank can fill the shared pool up to their caps, after which the
  other inputs run on their reserved entries alone (0.505 of the full rate in the crossbar bench's half-on-one-bank
  pattern).
- The saturated crossbar figure clears the 92% target by 0.26 points on its worst seed.
- Staleness is computed modulo 2^16 time-base ticks, so a staleness limit must stay one sweep below 65,536 ticks.
- The formal proofs of the crossbar are at small sizes (4 by 4 for the matching and the wait bound, 2 by 2 for the
  pool); the 8 by 8 wait bound of the checker is argued by hand and checked in simulation only.
