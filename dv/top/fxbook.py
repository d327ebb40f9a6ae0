# Currency groups and FX legs for the top-level benches

from model import BasketConfig, Entry

RATE_ONE = 10 ** 8

# Rates in units of 10^-8 dollar per unit of currency
EURUSD = 108_345_000
USDJPY_AS_JPY = 670_123
GBPUSD = 127_891_000


def foreign(plan, name, weight, group, critical=False):
    """Adds a normal entry of a foreign group to a basket plan."""
    plan.members.append((name, weight, critical, group))


def bind(plan, group, name):
    """Binds a foreign group of a basket to its FX leg through one FX entry."""
    plan.fx[group] = name


def normal_entry(basket, weight, critical, group):
    return Entry(basket, weight, critical, False, group)


def etf_entry(basket, cu):
    return Entry(basket, cu, True, True)


def fx_entry(basket, group):
    """FX entries are critical and carry weight 0, which the block ignores."""
    return Entry(basket, 0, True, False, group, fx=True)


def group_values(tables, universe, plan):
    """Bid and ask value of every group of a basket from the committed effective prices, as a check of its own."""
    values = {0: [plan.cash, plan.cash]}
    for member in plan.members:
        name, weight, _ = member[:3]
        group = member[3] if len(member) > 3 else 0
        item = universe.instruments[name]
        leg = tables.legs[(item.slice, item.leg)]
        bid, ask = leg.effective_bid, leg.effective_ask
        pair = values.setdefault(group, [0, 0])
        if weight >= 0:
            pair[0] += weight * bid
            pair[1] += weight * ask
        else:
            pair[0] += weight * ask
            pair[1] += weight * bid
    return values


def fx_pair(universe, number, member, fx, group=1, etf="E", weight=10, cu=10, buy=1, sell=1 << 40, venue=0,
            channel=0, fx_channel=2, etf_channel=1, **placement):
    """A foreign leg in a foreign group bound to its FX leg, against a dollar ETF."""
    if member not in universe.instruments:
        universe.instrument(member, venue, channel, **placement)
    if fx not in universe.instruments:
        universe.instrument(fx, venue, fx_channel, reference=RATE_ONE)
    if etf not in universe.instruments:
        universe.instrument(etf, venue, etf_channel)
    plan = universe.basket(number, [], etf, cu, 0, BasketConfig(True, buy, sell, 0))
    foreign(plan, member, weight, group, critical=True)
    bind(plan, group, fx)
    return plan


def firing_rate(weight, price, cu, etf_ask, buy_threshold):
    """The lowest bid rate at which weight x price converted meets the buy condition against the ETF."""
    need = (cu * etf_ask + buy_threshold) * RATE_ONE
    value = weight * price
    return -(-need // value)


def hot_fx_universe(universe, firing=range(1024), group=1):
    """FX leg X on all 1,024 baskets, each with the foreign leg H in the group that X sets and the ETF E."""
    universe.instrument("H", 0, 3)
    universe.instrument("E", 0, 4)
    universe.instrument("X", 0, 5, reference=RATE_ONE)
    for number in range(1024):
        config = BasketConfig(True, 1, 1 << 40, 0) if number in firing else BasketConfig(False)
        plan = universe.basket(number, [], "E", 10, config=config)
        foreign(plan, "H", 10, group, critical=True)
        bind(plan, group, "X")
    return universe




async def check_groups(test, numbers, groups=None):
    """Reads every group of each basket through views 0, 1 and 3 and compares values and rates with the model.

    groups(number) may name the groups to read for a basket, every group by default.
    """
    errors = []
    for number in numbers:
        expected = test.model.tables.expected_groups(number)
        chosen = range(len(expected)) if groups is None else groups(number)
        for group, view in (await test.env.host.read_groups(number, chosen)).items():
            want = expected[group]
            got = {"value_bid": view.nav_bid, "value_ask": view.nav_ask, "rate_bid": view.rate_bid,
                   "rate_ask": view.rate_ask}
            for name, value in want.items():
                if got[name] != value:
                    errors.append(f"basket {number} group {group} {name}: {got[name]:#x}, expected {value:#x}")
        test.watchdog.progress()
    for error in errors[:40]:
        test.logger.error(error)
    test.say(f"groups checked for {len(numbers)} baskets, {len(errors)} mismatches")
    return errors


def used_groups(plan):
    """The dollar group and every group that the basket's members or FX entries name."""
    return sorted({0} | {member[3] for member in plan.members if len(member) > 3} | set(plan.fx))
