# Steps and checks of the multi-currency benches

from cocotb.triggers import ClockCycles

from env import cycle_now
from formats import RATE_ONE
from groups import check_nav_message, fx_baskets, model_groups, model_values, rate
from model import ScrubTables, sorted_entries
from model.state import ACC_BITS, wrap_signed
from regs import CTRL_PUBLISH_ENABLE
from scenario import Universe

EUR = rate("1.08345")
JPY = rate("0.0067")
GBP = rate("1.2651")

# Two rounds of the publisher at 8 background reads a basket, with room for a busy background port
PUBLISH_WAIT = 2 * 1024 * 64


def balanced_cash(members, cu, prices, rates):
    """Cash that puts the converted value near cu times the ETF's price when every leg is at its price.

    members are (name, weight, critical, group) and rates gives each group's rate.
    """
    foreign = sum(weight * prices[name] * rates[group] for name, weight, _, group in members)
    return cu * prices["E"] - foreign // RATE_ONE


def signed_groups(model, number):
    """The model's running groups of a basket as [bid, ask] values (signed) and [bid, ask] rates."""
    groups = model_groups(model, number)
    values = [[wrap_signed(g["value_bid"], ACC_BITS), wrap_signed(g["value_ask"], ACC_BITS)] for g in groups]
    rates = [[g["rate_bid"], g["rate_ask"]] for g in groups]
    return values, rates


class ListRuleUniverse(Universe):
    """Basket-major lists that may leave out FX entries (plan.scrub_drop, groups) or hold extra ones
    (plan.scrub_extra, (name, entry) pairs), while the leg-major lists stay as planned."""

    def scrub_tables(self):
        scrub = ScrubTables()
        for weight_set in (0, 1):
            index = 0
            for number, plan in sorted(self.baskets.items()):
                if plan.set_members(weight_set) is None:
                    continue
                cash = plan.cash if weight_set == 0 else plan.cash1
                drop = getattr(plan, "scrub_drop", set())
                pairs = [(name, entry) for name, entry in plan.entries(weight_set)
                         if not (entry.fx and entry.group in drop)]
                pairs += getattr(plan, "scrub_extra", [])
                entries = sorted_entries((self.instruments[name].slice, self.instruments[name].leg, entry)
                                         for name, entry in pairs)
                index = scrub.load(weight_set, number, cash, entries, index)
        return scrub


class FxSteps:
    """Groups, rates, converted values and NAV messages of the baskets against the model at drained points."""

    cleared = ()          # baskets whose groups a host row write cleared, so the invariant does not hold

    async def check_nav_of(self, numbers):
        """Publishes the baskets once and compares each NAV message with the model's running basket."""
        host, board = self.env.host, self.env.board
        start = len(board.nav_messages)
        ctrl = await host.read("CTRL")
        await host.write("CTRL", ctrl | CTRL_PUBLISH_ENABLE)

        # Wait for up to two rounds of the 1,024 baskets, because the publisher goes on from where it stopped
        began = cycle_now()
        while cycle_now() - began < PUBLISH_WAIT:
            if {m.basket for m in board.nav_messages[start:]} >= set(numbers):
                break
            await ClockCycles(self.dut.clk, 256)
            self.watchdog.progress()
        await host.write("CTRL", ctrl)
        await ClockCycles(self.dut.clk, 64)
        latest = {m.basket: m for m in board.nav_messages[start:]}
        errors = []
        for number in numbers:
            if number not in latest:
                errors.append(f"no NAV message for basket {number}")
            else:
                errors += check_nav_message(latest[number], self.model, number)
        self.say(f"NAV messages checked for {len(numbers)} baskets after {cycle_now() - began} cycles, "
                 f"{len(errors)} wrong")
        return errors

    def invariant_errors(self, numbers):
        """The model's running groups must equal the dot product of the committed legs at a drained point."""
        errors = []
        for number in numbers:
            if number in self.cleared:
                continue
            running = model_groups(self.model, number)
            expected = self.model.tables.expected_groups(number)
            if running != expected:
                errors.append(f"model basket {number}: running groups {running} differ from the legs' {expected}")
        return errors

    async def fx_point(self, label, numbers=None, nav=True):
        """Row fields, every group, and the NAV messages of the baskets at a drained point."""
        await self.quiesce()
        numbers = sorted(self.universe.baskets) if numbers is None else list(numbers)
        errors = self.invariant_errors(numbers)
        errors += await self.check_baskets([number for number in numbers if number not in self.cleared])
        errors += await self.check_fx_groups(numbers)
        if nav and self.nav_check:
            errors += await self.check_nav_of(numbers)
        for error in errors[:20]:
            self.logger.error(error)
        assert not errors, f"{label}: {len(errors)} errors, first: {errors[0]}"
        self.say(f"{label}: rows, groups, rates and converted values agree with the model")

    def values_of(self, number):
        """The model's Vbid and Vask, conditions and groups of one basket."""
        basket = self.model.tables.baskets[number]
        values, rates = signed_groups(self.model, number)
        return model_values(self.model, number), basket.conditions(), values, rates

    def foreign_baskets(self):
        return fx_baskets(self.universe)
