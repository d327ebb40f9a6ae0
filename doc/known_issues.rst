Known issues
============

Each entry is a test that fails, a target that is missed, or a feature that is not built yet, with its reason.
The bench runner reads the test names written as ``bench::test`` below and reports those tests as known failures
instead of failing the run.

Features not built
------------------

- The scrubber and the end-of-day weight swap (``sng_scrubber``) are not built. The weight-set bits are held at set 0
  and no correction reaches the banks.

Failing tests
-------------

None listed.

Missed targets
--------------

None listed.
