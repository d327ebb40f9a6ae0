# Top-level tests, traffic set

from collections import Counter

import pyuvm

from bankmon import BankMonitor
from bench import TopTest
from scenario import Universe
from steps import P, Steps
from traffic import hot_leg_universe

HOT_LEG_TARGET = 560


@pyuvm.test()
class HotLegEveryBasketTest(TopTest, Steps):
    """A leg on all 1,024 baskets, every basket firing, timed at the banks' update inputs."""

    cycle_budget = 1_500_000
    idle_budget = 100_000

    async def scenario(self):
        u = self.universe = hot_leg_universe(Universe(seed=31), firing=range(1024))
        await self.bring_up(u)
        self.settle_cycles = 3000
        await self.frame([u.quote("E", P - 200, P + 50)])
        await self.frame([u.quote("H", P, P + 100)])

        # Time the tick that fires every basket
        monitor = BankMonitor(self.dut)
        monitor.start()
        items = await self.frame([u.quote("H", P + 200, P + 300)])
        monitor.stop()
        accept = items[0].accept_cycle(items[0].wire.last_price_offsets()[0])
        ticks = monitor.of_kind("tick")
        per_basket = Counter(basket for _, _, _, basket in ticks)
        fired = [m for m in self.triggers() if m.tag == items[0].frame.tag]
        first = min(edge for edge, _, _, _ in ticks) - accept if ticks else None
        last = max(edge for edge, _, _, _ in ticks) - accept if ticks else None
        last_trigger = max(m.cycle for m in fired) - accept if fired else None
        self.say(f"MEASURED hot leg, every basket firing: first update applied {first} cycles after the tick, "
                 f"last {last}, {len(ticks)} updates, {len(fired)} triggers, last trigger {last_trigger} "
                 f"(target {HOT_LEG_TARGET} for the last update)")
        assert sorted(per_basket) == list(range(1024)) and set(per_basket.values()) == {1}, \
            f"{len(ticks)} updates reached {len(per_basket)} baskets"
        assert len(fired) == 1024, f"{len(fired)} triggers, expected 1024"
        assert last <= HOT_LEG_TARGET, f"last hot-leg update applied {last} cycles after the tick"
        self.baskets_to_check = list(range(0, 1024, 37)) + [1023]
