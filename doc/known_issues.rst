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

- The full design meets 3,125 ps in synthesis with 1.3 ps to spare by the layout estimate (``make synth``), on
  the RTL before the scrub pass formats, whose current version does not build. The margin of the whole design in
  layout is not known, because the design is laid out unit by unit.
- The accumulator bank and the register block were laid out on the RTL before the scrub pass formats, and the
  leg state and the symbol lookup on RTL that is still being changed (``make pnr-unit``). The scrubber was only
  synthesized. Their figures in ``doc/physical.rst`` must be measured again on the final RTL.
- The fan-out engine misses setup in layout by 535.3 ps inside the unit, from a membership list's row select to a
  multiplier, with 449 ps of skew in its clock tree (``make pnr-unit``). Its best run met setup by 196.9 ps and
  hold by 5.5 ps, with only the minimum input delays on the register's pin and port pins on every second track.
  A run with the current constraints and pins on every second track missed by 339.7 ps, so the cause is not the
  pin spacing and was not found.
- ``make gate-top`` did not finish. On the full netlist the bench had not seen the end of the init sweep after
  40 minutes of simulation, so the top-level test on the netlist has no result.
- Every port delay refers to the clock pin of one register of the unit, which stands for the neighbour's leaf of
  the same tree. The skew between that leaf and the neighbour's real one is covered only by the clock
  uncertainty (100 ps for setup, 20 ps for hold).
- The symbol lookup does not route (one run, ``make pnr-unit``): the router left 9,917 violations, corner
  spacing on M4 at the pin edges of its 96 ``fakeregfile_128x64`` tiles, and the final report stopped on shorts.
  Built from 64-word tiles, the lookup would take 192 macros. The leg state, with 60 of the same tiles, still had
  4,356 violations at the router's eleventh iteration when its layout was stopped for time.
- The cover points of the test plan are not written yet, so ``make coverage`` checks lines and branches only.
- The top-level hot-leg case with every basket firing is measured only in the long bench, outside CI, and only by
  reading a basket row back (575 cycles including the read interval), because no port shows the end of a walk.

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
