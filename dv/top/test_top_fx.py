# Top-level tests, multi-currency baskets with FX legs

import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from bench import TopTest
from env import cycle_now
from memories import list_layout
from fxsteps import EUR, GBP, JPY, RATE_ONE, FxSteps, balanced_cash, signed_groups
from model import BasketConfig
from model.state import buy_holds, converted_values, sell_holds
from scenario import Universe
from regs import counter_address
from steps import P, Steps

NEVER = 1 << 62
WEIGHT_MAX = (1 << 31) - 1
SPREAD = 10


class FxTest(FxSteps, TopTest, Steps):
    """Baskets with legs in several currencies, checked against the model at drained points."""

    cycle_budget = 600_000
    idle_budget = 100_000

    def lanes_of(self, name):
        venue = self.universe.instruments[name].venue
        return (2 * venue, 2 * venue + 1)

    async def tick(self, record, name, killed=False, settle=None):
        """One record of name on both copies of its venue, the A copy killed when asked."""
        faults = {self.lanes_of(name)[0]: self.killed()} if killed else None
        await self.frame([record], lanes=self.lanes_of(name), faults=faults, settle=settle)

    async def quote(self, name, bid, ask, **kwargs):
        await self.tick(self.universe.quote(name, bid, ask), name, **kwargs)

    async def rate(self, name, ask, spread=SPREAD):
        await self.quote(name, ask - spread, ask)

    def key(self, name):
        item = self.universe.instruments[name]
        return item.slice, item.leg

    def triggers_so_far(self):
        return len(self.model.triggers)


def currency_universe(seed):
    """Dollar legs A and the ETF E, euro legs S and R, the yen leg T, the sterling leg G, and the FX legs EUR, JPY
    and GBP, spread over both venues."""
    u = Universe(seed=seed, gap_hold=400)
    u.instrument("E", 0, 1)
    u.instrument("A", 0, 2)
    u.instrument("S", 1, 0)
    u.instrument("R", 1, 1)
    u.instrument("T", 1, 2)
    u.instrument("G", 0, 5)
    u.fx_leg("EUR", 0, 3, reference=EUR)
    u.fx_leg("JPY", 1, 3, reference=JPY)
    u.fx_leg("GBP", 0, 4, reference=GBP)
    return u


OPENING = {"E": P, "A": P, "S": P, "R": P, "T": P, "G": P, "EUR": EUR, "JPY": JPY, "GBP": GBP}


@pyuvm.test()
class CurrencyBasketsTest(FxTest):
    """Six baskets with long and short legs in up to three currencies, one FX leg bound to different groups in
    different baskets and held as an ordinary dollar leg in another, under drained ticks of legs and FX legs."""

    steps = 60
    check_every = 15

    def build(self):
        u = currency_universe(81)
        rates = [RATE_ONE] * 8
        plans = [
            (0, [("A", 3, True, 0), ("S", 4, True, 1), ("R", -2, False, 1), ("T", 50, True, 2)],
             {1: "EUR", 2: "JPY"}, 7, 150),
            (1, [("S", -5, True, 3), ("G", 6, True, 1)], {3: "EUR", 1: "GBP"}, 2, 120),
            (2, [("R", 9, True, 7)], {7: "EUR"}, 10, 200),
            (3, [("A", -4, False, 0), ("T", -30, True, 5), ("G", 2, True, 2)], {5: "JPY", 2: "GBP"}, 1, 90),
            (4, [("EUR", 2, True, 0), ("A", 1, False, 0)], {}, 200, 300),
            (5, [("S", WEIGHT_MAX, True, 1), ("T", -WEIGHT_MAX - 1, True, 6), ("A", WEIGHT_MAX, True, 0)],
             {1: "EUR", 6: "JPY"}, 1, None),
        ]
        for number, members, fx, cu, threshold in plans:
            group_rates = list(rates)
            for group, name in fx.items():
                group_rates[group] = OPENING[name]
            prices = {name: OPENING[name] for name in OPENING}
            cash = balanced_cash(members, cu, prices, group_rates)
            config = BasketConfig(True, NEVER, NEVER, 0) if threshold is None else \
                BasketConfig(True, threshold, threshold, 0)
            u.basket(number, members, "E", cu, cash, config, fx=fx)
        return u

    async def scenario(self):
        u = self.universe = self.build()
        rng = random.Random(81)
        await self.bring_up(u)
        await self.fx_point("before any price")
        for name in ("E", "A", "S", "R", "T", "G", "EUR", "JPY", "GBP"):
            price = OPENING[name]
            await self.quote(name, price, price + 20)
        await self.fx_point("opening prices")

        # Ticks of the legs and of the FX legs, some killed, each drained before the next
        moves = {"EUR": 20_000, "GBP": 20_000, "JPY": 200}
        for step in range(self.steps):
            name = rng.choice(["A", "S", "R", "T", "G", "E", "EUR", "EUR", "JPY", "GBP"])
            span = moves.get(name, 600)
            mid = OPENING[name] + rng.randint(-span, span)
            await self.quote(name, mid, mid + rng.randint(1, 40), killed=rng.random() < 0.15)
            if step % self.check_every == self.check_every - 1:
                await self.fx_point(f"step {step + 1}")
        fired = self.triggers_so_far()
        self.say(f"{self.steps} steps, {fired} triggers expected by the model")
        assert fired, "the steps made no trigger, so the triggers were not compared"

        # The largest basket's groups convert to values past 2**64
        (v_bid, v_ask), _, values, rates = self.values_of(5)
        largest = max(abs(value * rate) for pair, rate_pair in zip(values, rates) for value, rate in zip(pair, rate_pair))
        self.say(f"basket 5: groups {values}, Vbid {v_bid}, Vask {v_ask}, largest converted group {largest}")
        assert largest >= 1 << 64, "no group of basket 5 converted past 2**64"


class R27Plan:
    """FX quotes placed one unit either side of the rate at which one side of a basket starts to hold.

    The rate that decides is the bid rate for a positive value on the buy side and the ask rate for a negative
    one, and the other way round on the sell side. The plan places the other rate so that a resolver that took
    the wrong one would decide the other way wherever the quote allows it, and counts those quotes.
    """

    def __init__(self, test, number, fx, group, side):
        self.test = test
        self.number = number
        self.fx = fx
        self.group = group
        self.side = side
        self.discriminating = {"negative": 0, "positive": 0, "zero": 0}

    def value(self):
        values, _ = signed_groups(self.test.model, self.number)
        return values[self.group][self.side]

    def holds(self, rate_bid, rate_ask, swapped=False):
        """The side's condition on the model's groups with the FX leg's rates replaced."""
        basket = self.test.model.tables.baskets[self.number]
        values, rates = signed_groups(self.test.model, self.number)
        rates[self.group] = [rate_ask, rate_bid] if swapped else [rate_bid, rate_ask]
        v_bid, v_ask = converted_values((*value, *pair) for value, pair in zip(values, rates))
        if self.side == 0:
            return buy_holds(v_bid, basket.etf_scaled_ask, basket.config.buy_threshold)
        return sell_holds(v_ask, basket.etf_scaled_bid, basket.config.sell_threshold)

    def deciding(self):
        """Which rate decides: 0 for the bid rate, 1 for the ask rate."""
        value = self.value()
        return (0 if value >= 0 else 1) if self.side == 0 else (1 if value >= 0 else 0)

    def boundary(self):
        """The rate r at which the condition changes between r and r + 1, found by bisection."""
        deciding = self.deciding()

        def holds_at(rate):
            pair = [rate - SPREAD, rate] if deciding else [rate, rate + SPREAD]
            return self.holds(*pair)

        low, high = 1 + SPREAD, (1 << 31) - 1 - SPREAD
        rising = holds_at(high)
        if holds_at(low) == rising:
            return None
        while high - low > 1:
            middle = (low + high) // 2
            if holds_at(middle) == rising:
                high = middle
            else:
                low = middle
        return low

    def quote(self, want):
        """Bid and ask with the deciding rate at the boundary or one past it, so that the side holds as wanted."""
        deciding = self.deciding()
        edge = self.boundary()
        assert edge is not None, f"basket {self.number}: no FX rate moves the condition at value {self.value()}"
        rate = edge if self.holds(*([edge - SPREAD, edge] if deciding else [edge, edge + SPREAD])) == want \
            else edge + 1
        bid, ask = (rate - SPREAD, rate) if deciding else (rate, rate + SPREAD)
        assert self.holds(bid, ask) == want, "the plan missed the boundary"
        value = self.value()
        sign = "zero" if value == 0 else "positive" if value > 0 else "negative"
        if self.holds(bid, ask, swapped=True) != want:
            self.discriminating[sign] += 1
        return bid, ask


@pyuvm.test()
class ReviewR27Test(FxTest):
    """Design review R27: one group holds a long and a short leg of one currency, the group's value changes sign,
    and its FX leg ticks one unit either side of the rate at which the buy side (basket 10) or the sell side
    (basket 11) starts to hold. A trigger must leave exactly where the model's converted values meet the
    condition."""

    rounds = 4

    def build(self):
        u = Universe(seed=83, gap_hold=400)
        u.instrument("E", 0, 1)
        u.instrument("A", 0, 2)
        u.instrument("B", 0, 5)
        u.instrument("L", 1, 0)
        u.instrument("S", 1, 1)
        u.instrument("M", 1, 2)
        u.instrument("N", 1, 4)
        u.fx_leg("EUR", 0, 3, reference=EUR)
        u.fx_leg("CHF", 1, 3, reference=EUR)
        u.basket(10, [("A", 1, True, 0), ("L", 5, True, 1), ("S", -7, True, 1)], "E", 1, 0,
                 BasketConfig(True, 0, NEVER, 0), fx={1: "EUR"})
        u.basket(11, [("B", 1, True, 0), ("M", 6, True, 4), ("N", -4, True, 4)], "E", 1, 0,
                 BasketConfig(True, NEVER, 0, 0), fx={4: "CHF"})
        return u

    async def scenario(self):
        u = self.universe = self.build()
        await self.bring_up(u)
        for name, price in (("E", P), ("A", P), ("B", P), ("L", P), ("S", P), ("M", P), ("N", P), ("EUR", EUR),
                            ("CHF", EUR)):
            await self.quote(name, price, price + 20)
        await self.fx_point("opening prices")
        buy = R27Plan(self, 10, "EUR", 1, 0)
        sell = R27Plan(self, 11, "CHF", 4, 1)

        # Member prices that give each group a negative, a zero and a positive value
        shapes = {
            "negative": {"L": (P, P + 10), "S": (P + 1_990, P + 2_000), "M": (P, P + 10), "N": (2 * P, 2 * P + 10)},
            "zero": {"L": (1_400_000, 1_400_010), "S": (999_990, P), "M": (666_660, 666_670),
                     "N": (1_000_005, 1_000_015)},
            "positive": {"L": (3 * P // 2, 3 * P // 2 + 10), "S": (P - 2_000, P - 1_990), "M": (P, P + 10),
                         "N": (1_375_015, 1_375_025)},
        }
        for round_index in range(self.rounds):
            for shape in ("negative", "positive", "zero", "positive", "negative"):
                for name, (bid, ask) in shapes[shape].items():
                    await self.quote(name, bid, ask)
                await self.place(buy, "A", 0, shape, round_index)
                await self.place(sell, "B", 1, shape, round_index)
            await self.fx_point(f"round {round_index + 1}", [10, 11])
        self.say(f"quotes that a resolver taking the wrong rate would decide the other way: buy side "
                 f"{buy.discriminating}, sell side {sell.discriminating}")
        for plan in (buy, sell):
            assert plan.discriminating["negative"] and plan.discriminating["positive"], \
                f"basket {plan.number}: the plan did not tell the two rates apart for both signs"
        sides = {(t.basket, t.side) for t in self.model.expected_triggers()}
        assert {(10, 0), (11, 1)} <= sides, f"the model expected triggers only on {sides}"

    async def place(self, plan, dollar_leg, side, shape, round_index):
        """Moves the dollar leg so that the boundary rate lies near the opening EUR rate, then crosses it."""
        tables = self.model.tables
        basket = tables.baskets[plan.number]
        value = plan.value()
        target = EUR + 3_000 * round_index
        if side == 0:
            # Buy holds when A's bid + value * rate >= the ETF's ask, so A's bid goes where the rate is the target
            bid = basket.etf_scaled_ask + 1 if value == 0 else basket.etf_scaled_ask - value * target // RATE_ONE
            bid, ask = bid, bid + 10
        else:
            # Sell holds when the ETF's bid >= B's ask + value * rate
            ask = basket.etf_scaled_bid + 1 if value == 0 else basket.etf_scaled_bid - value * target // RATE_ONE
            bid, ask = ask - 10, ask
        assert bid > 0, f"basket {plan.number}: {dollar_leg} would need the price {bid}"
        await self.quote(dollar_leg, bid, ask)
        if value == 0:
            # A zero value converts to 0 at any rate, so the FX quotes must not move the condition
            before = basket.conditions()[side]
            for ask in (EUR - 50_000, EUR + 50_000):
                await self.rate(plan.fx, ask)
                assert basket.conditions()[side] == before, "a zero group value moved with its rate"
            return
        for want in (False, True, False, True, True, False):
            bid, ask = plan.quote(want)
            fired = self.triggers_so_far()
            await self.quote(plan.fx, bid, ask)
            self.say(f"basket {plan.number} {shape} value {value}: {plan.fx} {bid}/{ask}, side holds {want}, "
                     f"{self.triggers_so_far() - fired} trigger expected")


@pyuvm.test()
class FxKillWithWaitingTickTest(FxTest):
    """An FX quote in a frame held open and then killed, while the twin copy and a second quote of the same FX leg
    wait behind it; the undo restores the committed rates in every basket before the waiting quotes apply."""

    def build(self):
        u = Universe(seed=85, gap_hold=400)
        u.instrument("E", 0, 1)
        u.instrument("A", 0, 2)
        u.instrument("S", 1, 0)
        u.fx_leg("EUR", 0, 3, reference=EUR)
        u.basket(30, [("A", 2, True, 0), ("S", 3, True, 1)], "E", 5, 0, BasketConfig(True, 0, NEVER, 0), fx={1: "EUR"})
        u.basket(31, [("S", -4, True, 2)], "E", 1, 0, BasketConfig(True, NEVER, 0, 0), fx={2: "EUR"})
        u.basket(32, [("S", 1, False, 6), ("A", -1, False, 0)], "E", 1, 0, BasketConfig(True, NEVER, NEVER, 0),
                 fx={6: "EUR"})
        rates = [RATE_ONE] + [EUR] * 7
        for plan in u.baskets.values():
            plan.cash = balanced_cash(plan.members, plan.cu, {"E": P, "A": P, "S": P}, rates)
        return u

    async def scenario(self):
        u = self.universe = self.build()
        await self.bring_up(u)
        for name, price in (("E", P), ("A", P), ("S", P), ("EUR", EUR)):
            await self.quote(name, price, price + 20)
        await self.fx_point("opening prices")
        for round_index, (held, waiting) in enumerate(((EUR + 40_000, EUR - 30_000), (EUR - 40_000, EUR + 30_000),
                                                       (EUR + 50_000, EUR + 10))):
            await self.held_kill(held, waiting, round_index)
            await self.fx_point(f"kill {round_index + 1}")

    async def held_kill(self, held, waiting, round_index):
        u = self.universe
        first = u.quote("EUR", held - SPREAD, held)
        beats = [u.heartbeat(0, 9) for _ in range(4)]
        second = u.quote("EUR", waiting - SPREAD, waiting)
        committed = self.model.tables.legs[self.key("EUR")]
        before = (committed.bid, committed.ask)

        async def during():
            # The twin copy carries the held quote and the next quote of the same FX leg
            wire = u.frame(1, [first, second])
            await self.send([self.item(1, wire)])
            await ClockCycles(self.dut.clk, 150)
            leg = await self.env.host.read_leg_state(*self.key("EUR"))
            assert leg["speculative"] == 1, f"EUR not in the speculation buffer under the held frame: {leg}"

        await self.held_frame(0, [first] + beats, during, self.killed())
        u.rewind(beats)
        await self.quiesce()
        leg = self.model.tables.legs[self.key("EUR")]
        self.say(f"round {round_index + 1}: EUR {before} held at {held} and killed, then {leg.bid}/{leg.ask} "
                 f"from the twin copy")
        assert (leg.bid, leg.ask) == (waiting - SPREAD, waiting), "the model did not apply the waiting quote"


@pyuvm.test()
class FxLegNotFreshTest(FxTest):
    """The FX leg of baskets 40 and 41 halted, rejected, stale and suspect in turn: its FX entry counts bad-critical
    and no basket that holds it fires, and they fire again once the leg is fresh."""

    cycle_budget = 900_000
    idle_budget = 120_000
    prescale = 63
    limit = 3

    def build(self):
        u = Universe(seed=87, gap_hold=400)
        u.instrument("E", 0, 1)
        u.instrument("A", 0, 2)
        u.instrument("S", 1, 0)
        u.fx_leg("EUR", 1, 7, reference=EUR)
        u.instrument("K", 0, 4)
        u.basket(40, [("A", 2, True, 0), ("S", 3, False, 1)], "E", 5, 0, BasketConfig(True, 100, NEVER, 0),
                 fx={1: "EUR"})
        u.basket(41, [("S", 1, False, 3)], "E", 1, 0, BasketConfig(True, 100, NEVER, 0), fx={3: "EUR"})
        u.basket(42, [("K", 1, True, 0)], "E", 1, 0, BasketConfig(True, 100, NEVER, 0))
        prices = {"E": P, "A": P, "S": P, "K": P}
        rates = [RATE_ONE] + [EUR] * 7
        for plan in u.baskets.values():
            members = [member if len(member) > 3 else (*member, 0) for member in plan.members]
            plan.cash = balanced_cash(members, plan.cu, prices, rates)
        return u

    async def fire_round(self, label, expect):
        """Moves A, S and K up to meet every buy condition and back down, and checks who the model lets fire."""
        before = len(self.model.triggers)
        for name in ("A", "S", "K"):
            await self.quote(name, P + 20_000, P + 20_020)
        for name in ("A", "S", "K"):
            await self.quote(name, P - 20_000, P - 19_980)
        fired = {t.basket for t in self.model.expected_triggers()[before:]}
        self.say(f"{label}: the model lets baskets {sorted(fired)} fire")
        assert fired == set(expect), f"{label}: the model fires {sorted(fired)}, the test expects {sorted(expect)}"
        await self.fx_point(label)

    async def scenario(self):
        u = self.universe = self.build()
        host = self.env.host
        await self.bring_up(u)
        for name, price in (("E", P), ("A", P), ("S", P), ("K", P), ("EUR", EUR)):
            await self.quote(name, price, price + 20)
        await self.fx_point("opening prices")
        await self.fire_round("EUR fresh", {40, 41, 42})

        # Halted
        await self.tick(u.halt("EUR"), "EUR")
        await self.fire_round("EUR halted", {42})
        await self.tick(u.resume("EUR"), "EUR")
        await self.fire_round("EUR resumed", {40, 41, 42})

        # Rejected: a crossed quote
        await self.quote("EUR", EUR + 10, EUR - 10)
        assert self.model.tables.legs[self.key("EUR")].rejected, "the model took the crossed quote"
        await self.fire_round("EUR rejected", {42})
        await self.rate("EUR", EUR)
        await self.fire_round("EUR quoted after the rejection", {40, 41, 42})

        # Stale: the limit goes on only now, so the leg cannot go stale before it has a price
        item = u.instruments["EUR"]
        key = self.key("EUR")
        config = self.model.tables.legs[key].config
        config.stale_limit = self.limit
        await host.write("TIME_PRESCALE", self.prescale)
        await host.write_leg_config(item.slice, item.leg, config, self.pointers("EUR"))
        stale = counter_address("slice", item.slice, "STALE")
        before = await host.read(stale)
        start = cycle_now()
        seen = before
        while cycle_now() - start < 100_000 and seen == before:
            await ClockCycles(self.dut.clk, 500)
            seen = await host.read(stale)
            self.watchdog.progress()
        assert seen == before + 1, f"STALE went from {before} to {seen} within {cycle_now() - start} cycles"
        self.model.mark_stale(key)
        await self.fire_round("EUR stale", {42})

        # A quote makes it fresh, and its limit goes off again before the next sweep can find it stale
        config.stale_limit = 0
        await host.write_leg_config(item.slice, item.leg, config, self.pointers("EUR"))
        await self.rate("EUR", EUR + 5_000)
        await self.fire_round("EUR quoted after stale", {40, 41, 42})

        # Suspect: a sequence number lost on EUR's channel, the gap declared by the hold time
        u.quote("EUR", EUR - 10, EUR)
        await self.tick(u.quote("EUR", EUR + 10, EUR + 30), "EUR", settle=1_500)
        self.model.settle()
        leg = self.model.tables.legs[key]
        assert leg.suspect and not leg.fresh, "the model did not make EUR suspect"
        await self.wait_gap_inhibit()
        await self.fire_round("EUR suspect", {42})
        await self.tick(u.snapshot("EUR", EUR - 10, EUR + 10), "EUR")
        await self.fire_round("EUR after its snapshot", {40, 41, 42})

    def pointers(self, name):
        item, lists = self.universe.instruments[name], self.universe.lists
        rows = list_layout(self.universe)
        return tuple((rows[(item.slice, item.leg, weight_set)], len(lists[weight_set][name])) for weight_set in (0, 1))
