# Multi-currency baskets and their checks

from dataclasses import dataclass

from cocotb.triggers import ClockCycles

from formats import ACC_BITS, FX_GROUPS, KIND_ETF, KIND_FX, KIND_NORMAL, RATE_ONE, convert as convert_group
from model import Entry, ScrubEntry, ScrubTables
from model.state import wrap_signed
from regs import CTRL_PUBLISH_ENABLE
from scenario import Universe

# Rates in units of 10^-8 dollar per unit of currency
EUR = 108_345_000
JPY = 670_000
GBP = 126_510_000


@dataclass(frozen=True)
class GroupEntry(Entry):
    """A list entry with its currency group; fx marks the entry that binds the group to its FX leg."""

    group: int = 0
    fx: bool = False

    @property
    def kind(self):
        return KIND_FX if self.fx else KIND_ETF if self.etf else KIND_NORMAL


@dataclass(frozen=True)
class GroupScrubEntry(ScrubEntry):
    """A scrubber list entry with its currency group."""

    group: int = 0
    fx: bool = False

    @property
    def kind(self):
        return KIND_FX if self.fx else KIND_ETF if self.etf else KIND_NORMAL


def scrub_order(pairs):
    """Scrubber entries of one basket sorted by slice and local leg index, from (slice, leg, list entry)."""
    chosen = [GroupScrubEntry(slice_index, leg, entry.weight, entry.critical, entry.etf, entry.group, entry.fx)
              for slice_index, leg, entry in pairs]
    return sorted(chosen, key=lambda entry: entry.key)


class FxUniverse(Universe):
    """Baskets whose members sit in currency groups, each foreign group bound to one FX leg."""

    def fx_basket(self, number, members, etf, cu=1, cash=0, config=None, fx=None, members1=None, **kwargs):
        """members are (name, weight, critical, group); fx maps a foreign group to its FX leg."""
        plan = self.basket(number, [(name, weight, critical) for name, weight, critical, _ in members], etf, cu,
                           cash, config, **kwargs)
        plan.groups = {name: group for name, _, _, group in members}
        plan.fx = dict(fx or {})
        plan.scrub_fx = dict(plan.fx)
        if members1 is not None:
            plan.members1 = [(name, weight, critical) for name, weight, critical, _ in members1]
            plan.groups1 = {name: group for name, _, _, group in members1}
        return plan

    def plan_entries(self, plan, weight_set, scrub=False):
        """(leg name, entry) of one basket and weight set, the FX and ETF entries included."""
        members = plan.members if weight_set == 0 else plan.members1
        if members is None:
            return []
        groups = getattr(plan, "groups" if weight_set == 0 else "groups1", None) or getattr(plan, "groups", {})
        pairs = [(name, GroupEntry(plan.number, weight, critical, False, groups.get(name, 0)))
                 for name, weight, critical in members]
        fx = getattr(plan, "scrub_fx" if scrub else "fx", {})
        for group, name in sorted(fx.items()):
            pairs.append((name, GroupEntry(plan.number, 0, True, False, group, True)))
        if scrub:
            pairs += getattr(plan, "scrub_extra", [])
        if plan.etf is not None:
            cu = plan.cu if weight_set == 0 or plan.cu1 is None else plan.cu1
            pairs.append((plan.etf, GroupEntry(plan.number, cu, True, True, 0)))
        return pairs

    def entries(self, weight_set=0):
        lists = {name: [] for name in self.instruments}
        for number in sorted(self.baskets):
            for name, entry in self.plan_entries(self.baskets[number], weight_set):
                lists[name].append(entry)
        for name in lists:
            lists[name].sort(key=lambda entry: entry.basket)
        return lists

    def scrub_tables(self):
        scrub = ScrubTables()
        for weight_set in (0, 1):
            index = 0
            for number, plan in sorted(self.baskets.items()):
                if weight_set == 1 and plan.members1 is None:
                    continue
                cash = plan.cash if weight_set == 0 else plan.cash1
                pairs = [(self.instruments[name], entry) for name, entry in self.plan_entries(plan, weight_set, True)]
                entries = scrub_order((item.slice, item.leg, entry) for item, entry in pairs)
                index = scrub.load(weight_set, number, cash, entries, index)
        return scrub


def balanced_cash(universe, members, cu, prices, rates):
    """Cash that puts the converted value near cu times the ETF's price when every leg is at its price."""
    foreign = sum(weight * prices[name] * rates[group] for name, weight, _, group in members)
    return cu * prices["E"] - foreign // RATE_ONE


# Expected values of the banks and the resolver, from the committed legs
def expected_groups(tables, number):
    """Values (bid, ask) and rates (bid, ask) of the 8 groups of a basket, as the bank must hold them."""
    basket = tables.baskets[number]
    values = [[0, 0] for _ in range(FX_GROUPS)]
    rates = [[0, 0] for _ in range(FX_GROUPS)]
    values[0] = [basket.cash, basket.cash]
    rates[0] = [RATE_ONE, RATE_ONE]
    for key, entry in tables.members(number):
        leg = tables.legs[key]
        group = getattr(entry, "group", 0)
        if getattr(entry, "fx", False):
            rates[group] = [leg.effective_bid, leg.effective_ask]
        elif not entry.etf:
            bid, ask = leg.effective_bid, leg.effective_ask
            if entry.weight < 0:
                bid, ask = ask, bid
            values[group][0] += entry.weight * bid
            values[group][1] += entry.weight * ask
    values = [[wrap_signed(value, ACC_BITS) for value in pair] for pair in values]
    return values, rates


def convert(values, rates):
    """Vbid and Vask: each group's value times its bid or ask rate by the value's sign."""
    converted = [convert_group(*pair, *rate_pair) for pair, rate_pair in zip(values, rates)]
    return sum(bid for bid, _ in converted), sum(ask for _, ask in converted)


def fx_conditions(tables, number):
    """Buy and sell conditions on the converted values, exact."""
    basket = tables.baskets[number]
    v_bid, v_ask = convert(*expected_groups(tables, number))
    buy = v_bid - (basket.etf_scaled_ask + basket.config.buy_threshold) * RATE_ONE >= 0
    sell = (basket.etf_scaled_bid - basket.config.sell_threshold) * RATE_ONE - v_ask >= 0
    return buy, sell


def convert_conditions(model):
    """Makes the model's resolver compare converted values.

    The record-level model keeps one NAV sum per side, which is exact for dollar baskets only. Each basket
    is given the conversion rule instead, computed from the committed legs, which equals the bank's state
    at every evaluation because no leg has two entries in one basket and the tests re-initialize no basket
    whose FX leg holds a price.
    """
    if getattr(model, "converts", False):
        return
    tables = model.tables
    for number, basket in tables.baskets.items():
        def conditions(state=None, number=number):
            assert state is None, "the converted conditions are exact only at the present state"
            return fx_conditions(tables, number)
        basket.conditions = conditions


class FxSteps:
    """Reads of the group views, and checks of groups, rates, converted values and the NAV stream."""

    nav_check = False
    fx_nav = True

    def start_fx(self):
        convert_conditions(self.model)

    async def read_group(self, number, group):
        """Values and rates of one group as BASKET_INIT views 0, 1 and 3 give them."""
        view = await self.env.host.read_group(number, group)
        return [view.value_bid, view.value_ask], [view.rate_bid, view.rate_ask]

    async def check_groups(self, numbers=None, groups=range(FX_GROUPS)):
        """Every group's values and rates of the baskets against the model."""
        numbers = sorted(self.universe.baskets) if numbers is None else numbers
        errors = []
        for number in numbers:
            values, rates = expected_groups(self.model.tables, number)
            for group in groups:
                got_values, got_rates = await self.read_group(number, group)
                if got_values != values[group]:
                    errors.append(f"basket {number} group {group} values {got_values}, expected {values[group]}")
                if got_rates != rates[group]:
                    errors.append(f"basket {number} group {group} rates {got_rates}, expected {rates[group]}")
            self.watchdog.progress()
        return errors

    async def check_baskets(self, numbers=None):
        """Row fields outside the groups, then every group, against the model."""
        host = self.env.host
        numbers = sorted(self.universe.baskets) if numbers is None else numbers
        errors = []
        for number in numbers:
            expected = self.model.tables.expected_basket(number)
            got, extra = await host.read_basket(number)
            for name in ("coverage", "bad_critical", "etf_scaled_bid", "etf_scaled_ask", "etf_raw_bid",
                         "etf_raw_ask"):
                if got[name] != expected[name]:
                    errors.append(f"basket {number} {name}: {got[name]:#x}, expected {expected[name]:#x}")
            if extra["slot_mask"]:
                errors.append(f"basket {number}: slot mask {extra['slot_mask']:#04x} at quiescence")
        errors += await self.check_groups(numbers)
        for error in errors[:40]:
            self.logger.error(error)
        self.say(f"baskets and groups checked: {len(numbers)}, {len(errors)} mismatches")
        return errors

    async def check_fx_nav(self, numbers=None):
        """Publishes the baskets once and compares Vbid, Vask, coverage and flags with the model."""
        host, board = self.env.host, self.env.board
        numbers = sorted(self.universe.baskets) if numbers is None else numbers
        start = len(board.nav_messages)
        ctrl = await host.read("CTRL")
        await host.write("CTRL", ctrl | CTRL_PUBLISH_ENABLE)
        for _ in range(64):
            if {m.basket for m in board.nav_messages[start:]} >= set(numbers):
                break
            await ClockCycles(self.dut.clk, 256)
        await host.write("CTRL", ctrl)
        await ClockCycles(self.dut.clk, 64)
        latest = {m.basket: m for m in board.nav_messages[start:]}
        errors = []
        for number in numbers:
            message = latest.get(number)
            if message is None:
                errors.append(f"no NAV message for basket {number}")
                continue
            expected = self.model.tables.expected_basket(number)
            v_bid, v_ask = convert(*expected_groups(self.model.tables, number))
            want = (v_bid, v_ask, expected["coverage"], 1 if expected["bad_critical"] == 0 else 0)
            got = (message.v_bid, message.v_ask, message.coverage, message.flags)
            if got != want:
                errors.append(f"NAV message of basket {number} (Vbid, Vask, coverage, flags): {got}, "
                              f"expected {want}")
        self.say(f"NAV stream checked for {len(numbers)} baskets, {len(errors)} wrong")
        return errors

    async def fx_point(self, label, numbers=None, nav=None):
        """Groups, rates and row fields of the baskets, and their NAV messages, at a drained point."""
        await self.quiesce()
        errors = await self.check_baskets(numbers)
        if self.fx_nav if nav is None else nav:
            errors += await self.check_fx_nav(numbers)
        assert not errors, f"{label}: {len(errors)} errors, first: {errors[0]}"
        self.say(f"{label}: groups, rates and converted values agree with the model")

    async def final_checks(self):
        errors = await super().final_checks()
        if self.fx_nav:
            errors += await self.check_fx_nav(self.baskets_to_check)
        return errors

    def values_of(self, number):
        """The model's converted values and conditions of one basket, for the test's log."""
        values, rates = expected_groups(self.model.tables, number)
        return convert(values, rates), fx_conditions(self.model.tables, number), values, rates
