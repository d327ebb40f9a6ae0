# Currency groups read back and compared with the model

from decimal import Decimal

from formats import DOLLAR_GROUP, FX_GROUPS, RATE_ONE
from model.fx import values_of


def rate(text):
    """A rate in units of 10^-8 dollar from its decimal quote, rate("1.08345") is 108,345,000."""
    return int(Decimal(text) * RATE_ONE)


def fx_baskets(universe):
    """Planned baskets with an FX entry or a member outside the dollar group, in ascending order."""
    numbers = []
    for number, plan in sorted(universe.baskets.items()):
        members = list(plan.members) + list(plan.members1 or [])
        if plan.fx or plan.fx1 or any(len(member) > 3 and member[3] != DOLLAR_GROUP for member in members):
            numbers.append(number)
    return numbers


def model_groups(model, number):
    """The model's running groups of a basket: values modulo 2^80 and rates, the dollar group's rates RATE_ONE."""
    return model.tables.baskets[number].groups()


def model_values(model, number):
    """The model's Vbid and Vask of a basket from its running groups."""
    return values_of(model_groups(model, number))


def compare_group(number, group, view, want):
    """Mismatches between a GroupView read from the block and one group of the model."""
    got = {"value_bid": view.nav_bid, "value_ask": view.nav_ask, "rate_bid": view.rate_bid,
           "rate_ask": view.rate_ask}
    return [f"basket {number} group {group} {name}: {got[name]:#x}, expected {want[name]:#x}"
            for name in got if got[name] != want[name]]


async def read_values(host, number, groups=range(FX_GROUPS)):
    """Vbid and Vask of a basket converted from its groups as the host reads them, with the GroupViews."""
    views = await host.read_groups(number, groups)
    v_bid = v_ask = 0
    for view in views.values():
        converted_bid, converted_ask = view.converted()
        v_bid += converted_bid
        v_ask += converted_ask
    return (v_bid, v_ask), views


async def check_groups(host, model, numbers, say=None):
    """Reads every group of each basket through BASKET_INIT and compares values, rates and the converted Vbid and
    Vask with the model's running state. Call it at a drained point (after quiesce). Returns the mismatches."""
    errors = []
    for number in numbers:
        (v_bid, v_ask), views = await read_values(host, number)
        want = model_groups(model, number)
        for group, view in views.items():
            errors += compare_group(number, group, view, want[group])
        want_bid, want_ask = model_values(model, number)
        if (v_bid, v_ask) != (want_bid, want_ask):
            errors.append(f"basket {number}: Vbid, Vask from the groups read {v_bid}, {v_ask}, "
                          f"expected {want_bid}, {want_ask}")
    if say:
        say(f"groups checked for {len(numbers)} baskets, {len(errors)} mismatches")
    return errors


def check_nav_message(message, model, number):
    """Mismatches between one NAV message and the model's running basket at a drained point."""
    basket = model.tables.baskets[number]
    want_bid, want_ask = model_values(model, number)
    errors = []
    if (message.v_bid, message.v_ask) != (want_bid, want_ask):
        errors.append(f"NAV message of basket {number}: Vbid, Vask {message.v_bid}, {message.v_ask}, expected "
                      f"{want_bid}, {want_ask}")
    if message.coverage != basket.coverage:
        errors.append(f"NAV message of basket {number}: coverage {message.coverage}, expected {basket.coverage}")
    if message.flags & 1 != int(basket.bad_critical == 0):
        errors.append(f"NAV message of basket {number}: flags {message.flags:#x} with bad-critical "
                      f"{basket.bad_critical}")
    return errors
