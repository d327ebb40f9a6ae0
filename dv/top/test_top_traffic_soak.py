# Top-level tests, traffic soak

import pyuvm

from test_top_traffic import RandomProbeTest


@pyuvm.test()
class RandomProbeSoakTest(RandomProbeTest):
    """Six rounds of random traffic with gaps, each followed by the quiet-point probe."""

    seed = 611
    rounds = 6
    events = 120
    cycle_budget = 3_000_000
    idle_budget = 120_000


@pyuvm.test()
class RandomProbeSoakSlowStreamTest(RandomProbeTest):
    """Six rounds without gaps under a trigger stream that is ready one cycle in five."""

    seed = 612
    gaps = False
    rounds = 6
    events = 200
    trigger_ready = 20
    baskets = 96
    cycle_budget = 3_000_000
