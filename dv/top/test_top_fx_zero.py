# Top-level tests, foreign groups through zero

import random

import pyuvm

from bench import TopTest
from fxbook import EURUSD, GBPUSD, USDJPY_AS_JPY, bind, check_groups, foreign, group_values
from model import BasketConfig
from scenario import Universe
from steps import P, Steps

CURRENCIES = {"X1": EURUSD, "X2": USDJPY_AS_JPY, "X3": GBPUSD}


def sign(value):
    return (value > 0) - (value < 0)


@pyuvm.test()
class FxThroughZeroTest(TopTest, Steps):
    """Foreign groups of long and short legs whose values cross zero at most steps, one frame at a time, with the
    baskets compared exactly at drained points and every trigger compared with the model."""

    seed = 711
    steps = 240
    compare_every = 40
    cycle_budget = 1_200_000
    idle_budget = 60_000

    def build(self):
        u = Universe(seed=self.seed)
        rng = self.rng
        u.instrument("E", 0, 4)
        for name in CURRENCIES:
            u.instrument(name, 0, 5, reference=CURRENCIES[name], band=1 << 30)
        self.pairs = {}
        for index, name in enumerate(CURRENCIES):
            long_leg, short_leg = f"A{index + 1}", f"B{index + 1}"
            u.instrument(long_leg, index % 2, index)
            u.instrument(short_leg, (index + 1) % 2, index)
            self.pairs[name] = (long_leg, short_leg)
        u.instrument("D0", 1, 3)
        u.instrument("D1", 0, 3)

        # Each basket binds its currencies to groups of its own choice
        self.plans = {}
        for number in rng.sample(range(1024), 12):
            plan = u.basket(number, [("D0", rng.randint(1, 500), False), ("D1", -rng.randint(1, 500), False)],
                            "E", rng.randint(1, 40), 10 ** 9 + rng.randint(0, 10 ** 6), BasketConfig(True, 0, 0, 0))
            currencies = rng.sample(sorted(CURRENCIES), rng.randint(1, 3))
            for name, group in zip(currencies, rng.sample(range(1, 8), len(currencies))):
                long_leg, short_leg = self.pairs[name]
                weight = rng.randint(100, 5_000)
                foreign(plan, long_leg, weight, group, critical=rng.random() < 0.5)
                foreign(plan, short_leg, -weight - rng.randint(0, 3), group)
                bind(plan, group, name)
            self.plans[number] = plan
        return u

    def thresholds(self):
        """Thresholds that put each condition near its edge when every foreign group stands at zero."""
        configs = {}
        for number, plan in self.plans.items():
            cash = plan.cash + sum(weight * P for name, weight, *_ in plan.members if name.startswith("D"))
            buy = cash - plan.cu * (P + 50) + self.rng.randint(-2_000, 2_000)
            sell = plan.cu * (P - 50) - cash + self.rng.randint(-2_000, 2_000)
            configs[number] = BasketConfig(True, buy, sell, 0)
        return configs

    async def scenario(self):
        self.rng = random.Random(self.seed)
        u = self.universe = self.build()
        for number, config in self.thresholds().items():
            u.baskets[number].config = config
        u.build_tables()
        await self.bring_up(u)

        # Open every leg at its middle price
        await self.frame([u.quote("E", P - 50, P + 50)])
        for name, rate in CURRENCIES.items():
            await self.send_record(name, u.quote(name, rate, rate + 2_000))
        for name in ("A1", "B1", "A2", "B2", "A3", "B3", "D0", "D1"):
            await self.send_record(name, u.quote(name, P, P + 100))

        signs = {}
        crossings = 0
        names = [n for pair in self.pairs.values() for n in pair] + list(CURRENCIES) + ["D0", "D1"]
        halted = None
        for step in range(self.steps):
            name = self.rng.choice(names)
            roll = self.rng.random()
            if halted is not None:
                name, record, halted = halted, u.resume(halted), None
            elif roll < 0.04:
                record, halted = u.halt(name), name
            elif name in CURRENCIES:
                rate = CURRENCIES[name] + self.rng.randint(-300_000, 300_000)
                record = u.quote(name, rate, rate + self.rng.randint(0, 40_000))
            else:
                mid = P + self.rng.randint(-400, 400)
                record = u.quote(name, mid, mid + self.rng.randint(0, 200))
            await self.send_record(name, record)

            # Count sign changes of every foreign group's values, from the committed prices
            for number, plan in self.plans.items():
                for group, (bid, ask) in group_values(self.model.tables, u, plan).items():
                    if group == 0:
                        continue
                    now = (sign(bid), sign(ask))
                    before = signs.get((number, group))
                    if before is not None:
                        crossings += (now[0] != before[0]) + (now[1] != before[1])
                    signs[(number, group)] = now
            if (step + 1) % self.compare_every == 0:
                await self.quiesce(600)
                errors = await self.check_baskets()
                errors += await check_groups(self, sorted(self.plans))
                assert not errors, f"step {step + 1}: {len(errors)} errors, first: {errors[0]}"
        fired = len(self.triggers())
        self.say(f"{crossings} sign changes of foreign group values over {self.steps} steps, {fired} triggers")
        assert crossings >= self.steps // 2, f"only {crossings} sign changes"
        assert fired >= 10, f"only {fired} triggers"

    async def send_record(self, name, record):
        venue = self.universe.instruments[name].venue
        await self.frame([record], lanes=(2 * venue,))


def carry_walk(first, second, zeros):
    """The carry-save pair that a 3:2 merge of first, second and then zeros zero addends leaves from (0, 0)."""
    mask = (1 << 80) - 1
    total_sum, carry = 0, 0
    for addend in [first, second] + [0] * zeros:
        addend &= mask
        total_sum, carry = (total_sum ^ carry ^ addend, ((total_sum & carry | total_sum & addend | carry & addend)
                                                         << 1) & mask)
    return total_sum, carry


@pyuvm.test()
class FxCarryWalkTest(TopTest, Steps):
    """The review's carry walk through the ports: a foreign group's ask value takes -1 and +1 from the first quotes
    of a short and a long leg, then updates that add 0 to it until its pair would be s = c = 0x8000..0; the sell
    side must not fire. The same on the bid value of another basket, whose buy side holds at 0 and must fire once."""

    zeros = 78
    cycle_budget = 600_000

    def build(self):
        u = Universe(seed=721)
        u.instrument("E", 0, 4)
        u.instrument("X", 0, 5, reference=EURUSD, band=1 << 30)
        for name, channel in (("M", 0), ("N", 1), ("M2", 2), ("N2", 3)):
            u.instrument(name, 1, channel, band=1 << 30)
        cash = 10 ** 6
        sell_quiet = BasketConfig(True, 1 << 62, P - cash + 1000, 0)
        buy_holds = BasketConfig(True, cash - (P + 50) - 1000, 1 << 62, 0)
        u.basket(0, [("M", -1, False, 1), ("N", 1, False, 1)], "E", 1, cash, sell_quiet, fx={1: "X"})
        u.basket(1, [("N2", -1, False, 6), ("M2", 1, False, 6)], "E", 1, cash, buy_holds, fx={6: "X"})
        return u

    async def scenario(self):
        u = self.universe = self.build()
        await self.bring_up(u)
        self.settle_cycles = 200
        await self.frame([u.quote("E", P, P + 50)])
        await self.frame([u.quote("X", EURUSD, EURUSD + 9_000)])

        # First quotes: -1 then +1 on basket 0's ask value and on basket 1's bid value
        await self.frame([u.quote("M", 1, P)], lanes=(2,))
        await self.frame([u.quote("N", 1, 1)], lanes=(2,))
        await self.frame([u.quote("N2", 1, 1)], lanes=(2,))
        await self.frame([u.quote("M2", 1, P)], lanes=(2,))

        # Ask moves of M add 0 to basket 0's ask value, and ask moves of M2 add 0 to basket 1's bid value
        for step in range(self.zeros):
            await self.frame([u.quote("M", 1, P + (step + 1) % 2)], lanes=(2,))
            await self.frame([u.quote("M2", 1, P + (step + 1) % 2)], lanes=(2,))
        want = carry_walk(-1, 1, self.zeros)
        ask_view = await self.env.host.read_group(0, 1)
        bid_view = await self.env.host.read_group(1, 6)
        self.say(f"basket 0 group 1 ask pair ({ask_view.ask_sum:#x}, {ask_view.ask_carry:#x}), basket 1 group 6 bid "
                 f"pair ({bid_view.bid_sum:#x}, {bid_view.bid_carry:#x}); a 3:2 merge of each update gives "
                 f"({want[0]:#x}, {want[1]:#x})")

        # The publisher reads the same pairs
        chosen, self.baskets_to_check = self.baskets_to_check, [0, 1]
        errors = await self.check_nav_stream()
        errors += await self.check_fx_groups([0, 1])
        self.baskets_to_check = chosen
        assert not errors, f"{len(errors)} errors, first: {errors[0]}"

        # A few more updates, then the sides fired must be the model's
        for step in range(4):
            await self.frame([u.quote("M", 1, P + step)], lanes=(2,))
            await self.frame([u.quote("M2", 1, P + step)], lanes=(2,))
        await self.quiesce()
        fired = [(m.basket, m.side) for m in self.triggers()]
        self.say(f"triggers {fired}")
        assert (0, 1) not in fired, "basket 0 sold on an ask value of 0"
        assert fired.count((1, 0)) == 1, f"basket 1 bought {fired.count((1, 0))} times"
