# Top-level tests, traffic with foreign legs and FX legs

import random

import pyuvm

from fxbook import EURUSD, GBPUSD, RATE_ONE, USDJPY_AS_JPY, bind, check_groups, used_groups
from test_top_traffic import RandomProbeTest
from traffic import RandomTraffic


class FxTraffic(RandomTraffic):
    """Random traffic with FX legs on both venues, each basket's members spread over foreign groups."""

    def __init__(self, test, seed, fx_share=0.6, **kwargs):
        self.fx_share = fx_share
        self.fx_rng = random.Random(seed * 7919 + 3)
        super().__init__(test, seed, **kwargs)

    def _build(self, legs_per_channel, baskets, shadow):
        super()._build(legs_per_channel, baskets, shadow)
        u, rng = self.universe, self.fx_rng
        self.fx_legs = []
        for index, rate in enumerate((EURUSD, USDJPY_AS_JPY, GBPUSD, 91_234_567, 15_432_100, 6_789_012)):
            venue = index % 2
            name = f"FX{index}"
            mid = rate + rng.randint(-50_000, 50_000)
            u.instrument(name, venue, 5, reference=mid, band=200_000)
            self.price[name] = mid
            self.legs[venue].append(name)
            self.fx_legs.append(name)

        # Move members into foreign groups, each bound to one FX leg of the basket's own choice
        for plan in u.baskets.values():
            if rng.random() > self.fx_share:
                continue
            count = rng.randint(1, 4)
            bound = dict(zip(rng.sample(range(1, 8), count), rng.sample(self.fx_legs, count)))
            members = []
            for name, weight, critical in plan.members:
                if rng.random() < 0.6:
                    group = rng.choice(sorted(bound))
                    members.append((name, weight, critical, group))
                else:
                    members.append((name, weight, critical))
            plan.members = members
            for group, name in bound.items():
                bind(plan, group, name)
            dollars = sum(member[1] * self.effective(member[0])
                          * (self.price[bound[member[3]]] if len(member) > 3 else RATE_ONE) for member in members)
            plan.cash = plan.cu * self.effective(plan.etf) - dollars // RATE_ONE


@pyuvm.test()
class FxRandomProbeTest(RandomProbeTest):
    """Random traffic with foreign legs and FX legs among the legs; at each drained point every enabled basket is
    re-armed and fired once, and every basket is compared with the model."""

    seed = 641
    rounds = 2
    events = 120

    async def scenario(self):
        traffic = self.traffic = FxTraffic(self, self.seed, gaps=self.gaps, baskets=self.baskets)
        u = self.universe = traffic.universe
        foreign_members = sum(1 for plan in u.baskets.values() for member in plan.members if len(member) > 3)
        self.say(f"{len(traffic.fx_legs)} FX legs, {foreign_members} foreign entries in {len(u.baskets)} baskets")
        await self.bring_up(u)
        await traffic.open()
        for round_index in range(self.rounds):
            await traffic.run(self.events)
            await self.quiesce()
            await self.probe(round_index)
            errors = await self.check_baskets()
            errors += await check_groups(self, sorted(u.baskets), lambda number: used_groups(u.baskets[number]))
            assert not errors, f"round {round_index}: {len(errors)} errors, first: {errors[0]}"


@pyuvm.test()
class FxRandomProbeSlowStreamTest(FxRandomProbeTest):
    """The same without gaps under a trigger stream that is ready one cycle in four."""

    seed = 642
    gaps = False
    trigger_ready = 25
    events = 100


@pyuvm.test()
class FxRandomProbeGapsTest(FxRandomProbeTest):
    """Random traffic with gaps on another seed and universe size."""

    seed = 643
    trigger_ready = 50
    rounds = 1
    events = 100
    baskets = 64
