# Reference model checks, currency groups and FX legs

import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "lib"))

import formats  # noqa: E402
from model import BasketConfig, InavModel, ScrubEntry, recompute  # noqa: E402
from model.fx import (dollar_values, entry_refused, expected_nav, foreign_groups, group_value,  # noqa: E402
                      list_row_refused, scrub_entry_refused, values_of)
from model.scrub import groups_bound, list_fault, recompute_with_groups  # noqa: E402
from model.state import (ACC_BITS, ACC_MASK, RATE_ONE, buy_holds, convert, converted_values, sell_holds,  # noqa: E402
                         wrap_signed)
from scenario import Universe  # noqa: E402
from wire import FrameFaults  # noqa: E402

EUR_BID, EUR_ASK = 108_345_000, 108_355_000
JPY_BID, JPY_ASK = 670_000, 671_000
QUIET = 1 << 62


def fx_universe(seed=1, config=None):
    """Basket 1: A in dollars, S and T in group 1 (EUR), Y in group 3 (JPY), ETF E. Basket 2 holds EUR as a normal leg."""
    u = Universe(seed=seed)
    for index, name in enumerate(("A", "S", "T", "Y", "E", "EUR", "JPY")):
        u.instrument(name, 0, index)
    config = config or BasketConfig(True, QUIET, QUIET, 0)
    u.basket(1, [("A", 10, True), ("S", 5, False, 1), ("T", -3, True, 1), ("Y", 7, False, 3)], "E", 4, 1_000,
             config, fx={1: "EUR", 3: "JPY"})
    u.basket(2, [("A", 2, False), ("EUR", 1_000, False)], "E", 1, -5, config)
    return u


def start(u):
    return InavModel(u.build_tables(), u.filters)


def send(model, u, records, lane=0, killed=False):
    wire = u.frame(lane, records, FrameFaults(fcs=True) if killed else None)
    frame = model.frame(lane, wire.data, wire.mac_error)
    if killed:
        u.rewind(records)
    return frame


def price_all(model, u):
    for name, bid, ask in (("A", 500, 505), ("S", 1_000, 1_010), ("T", 2_000, 2_020), ("Y", 30_000, 30_100),
                           ("E", 20_000, 20_050), ("EUR", EUR_BID, EUR_ASK), ("JPY", JPY_BID, JPY_ASK)):
        send(model, u, [u.quote(name, bid, ask)])


def key_of(u, name):
    item = u.instruments[name]
    return item.slice, item.leg


# Carry-save reading and conversion
def test_carry_save_pair_of_two_half_ranges_reads_zero():
    half = 1 << (ACC_BITS - 1)
    assert group_value(half, half) == 0
    assert group_value(ACC_MASK, 1) == 0
    assert group_value(half, 0) == -half and group_value(half - 1, 0) == half - 1
    assert group_value(ACC_MASK, ACC_MASK) == -2
    pair = {"value_bid": group_value(half, half), "value_ask": group_value(half, half), "rate_bid": EUR_BID,
            "rate_ask": EUR_ASK}
    assert values_of([pair]) == (0, 0)
    view = formats.decode_group_views(half | half << 80, half | half << 80, EUR_BID << 128 | EUR_ASK << 160)
    assert view.converted() == (0, 0)


def test_conversion_takes_the_other_rate_for_negative_values():
    assert convert(100, 100, EUR_BID, EUR_ASK) == (100 * EUR_BID, 100 * EUR_ASK)
    assert convert(-100, -100, EUR_BID, EUR_ASK) == (-100 * EUR_ASK, -100 * EUR_BID)
    assert convert(0, 0, EUR_BID, EUR_ASK) == (0, 0)
    groups = [(7, 9, RATE_ONE, RATE_ONE), (-2, 3, EUR_BID, EUR_ASK), ((-1) & ACC_MASK, 0, 5, 6)]
    assert converted_values(groups) == (7 * RATE_ONE - 2 * EUR_ASK - 6, 9 * RATE_ONE + 3 * EUR_ASK)


def test_dollar_only_conditions_match_the_unscaled_rule():
    rng = random.Random(3)
    for _ in range(2_000):
        nav_bid, nav_ask = rng.getrandbits(80), rng.getrandbits(80)
        scaled_bid, scaled_ask = rng.randint(-(1 << 63), 1 << 63), rng.randint(-(1 << 63), 1 << 63)
        buy_threshold, sell_threshold = rng.randint(-(1 << 63), 1 << 63), rng.randint(-(1 << 63), 1 << 63)
        if rng.random() < 0.3:
            buy_threshold = wrap_signed(nav_bid, ACC_BITS) - scaled_ask + rng.randint(-1, 1)
            sell_threshold = scaled_bid - wrap_signed(nav_ask, ACC_BITS) + rng.randint(-1, 1)
        v_bid, v_ask = dollar_values(nav_bid, nav_ask)
        assert buy_holds(v_bid, scaled_ask, buy_threshold) == \
            (wrap_signed(nav_bid, ACC_BITS) - scaled_ask >= buy_threshold)
        assert sell_holds(v_ask, scaled_bid, sell_threshold) == \
            (scaled_bid - wrap_signed(nav_ask, ACC_BITS) >= sell_threshold)


def test_conditions_are_exact_at_the_boundary():
    v_bid = 123 * RATE_ONE + 1
    assert buy_holds(v_bid, 100, 23) and not buy_holds(v_bid - 2, 100, 23)
    assert buy_holds(23 * RATE_ONE + 100 * RATE_ONE, 100, 23)
    assert sell_holds(77 * RATE_ONE, 100, 23) and not sell_holds(77 * RATE_ONE + 1, 100, 23)


# FX entries in the walks
def test_fx_entry_sets_its_group_rates_and_nothing_else():
    u = fx_universe()
    model = start(u)
    basket = model.tables.baskets[1]
    assert basket.bad_critical == 5, "A, T, the ETF entry and both FX entries"
    send(model, u, [u.quote("EUR", EUR_BID, EUR_ASK)])
    assert (basket.rate_bid[1], basket.rate_ask[1]) == (EUR_BID, EUR_ASK)
    assert basket.value_bid[1] == basket.value_ask[1] == 0 and basket.coverage == 0
    assert basket.bad_critical == 4
    assert (basket.rate_bid[0], basket.rate_ask[0]) == (RATE_ONE, RATE_ONE)

    # EUR as a normal leg of basket 2 adds to its dollar group
    other = model.tables.baskets[2]
    assert other.nav_bid == -5 + 1_000 * EUR_BID and other.coverage == 1_000


def test_foreign_values_and_the_converted_sums():
    u = fx_universe()
    model = start(u)
    price_all(model, u)
    basket = model.tables.baskets[1]
    assert basket.value_bid[1] == 5 * 1_000 - 3 * 2_020 and basket.value_ask[1] == 5 * 1_010 - 3 * 2_000
    assert basket.value_bid[3] == 7 * 30_000 and basket.value_ask[3] == 7 * 30_100
    v_bid = (1_000 + 10 * 500) * RATE_ONE + (5 * 1_000 - 3 * 2_020) * EUR_ASK + 7 * 30_000 * JPY_BID
    v_ask = (1_000 + 10 * 505) * RATE_ONE + (5 * 1_010 - 3 * 2_000) * EUR_BID + 7 * 30_100 * JPY_ASK
    assert basket.values() == (v_bid, v_ask)
    assert expected_nav(basket)["v_bid"] == v_bid and model.tables.expected_values(1) == (v_bid, v_ask)
    assert basket.groups() == model.tables.expected_groups(1)
    assert basket.bad_critical == 0 and basket.coverage == 10 + 5 + 3 + 7


def test_status_walk_keeps_rates_and_counts_the_fx_entry_bad():
    u = fx_universe()
    model = start(u)
    price_all(model, u)
    basket = model.tables.baskets[1]
    send(model, u, [u.halt("EUR")])
    assert (basket.rate_bid[1], basket.rate_ask[1]) == (EUR_BID, EUR_ASK) and basket.bad_critical == 1
    send(model, u, [u.resume("EUR")])
    assert basket.bad_critical == 0


def test_killed_fx_tick_leaves_rates_and_basis_walk_moves_them():
    u = fx_universe()
    model = start(u)
    price_all(model, u)
    basket = model.tables.baskets[1]
    send(model, u, [u.quote("EUR", EUR_BID + 500, EUR_ASK + 500)], killed=True)
    assert (basket.rate_bid[1], basket.rate_ask[1]) == (EUR_BID, EUR_ASK)
    outcome = model.write_basis(key_of(u, "EUR"), 1_000)
    assert outcome.walked and (basket.rate_bid[1], basket.rate_ask[1]) == (EUR_BID - 1_000, EUR_ASK - 1_000)
    assert basket.groups() == model.tables.expected_groups(1)


def test_foreign_trigger_fires_on_the_converted_condition():
    u = fx_universe(config=BasketConfig(True, QUIET, QUIET, 0))
    model = start(u)
    price_all(model, u)
    basket = model.tables.baskets[1]

    # Put the buy threshold exactly at the converted value, then move the rate by one unit each way
    v_bid, _ = basket.values()
    basket.config.buy_threshold = v_bid // RATE_ONE - basket.etf_scaled_ask
    margin = v_bid - (basket.etf_scaled_ask + basket.config.buy_threshold) * RATE_ONE
    assert 0 <= margin < RATE_ONE
    send(model, u, [u.quote("JPY", JPY_BID - 1_000, JPY_ASK)])
    assert model.expected_triggers() == [], "JPY bid lower, the converted bid falls below the threshold"
    send(model, u, [u.quote("JPY", JPY_BID + 1_000, JPY_ASK)])
    triggers = model.expected_triggers()
    assert [(t.basket, t.side, t.price) for t in triggers] == [(1, 0, 20_050)]


def test_unpriced_fx_leg_blocks_the_basket():
    u = fx_universe(config=BasketConfig(True, -QUIET, QUIET, 0))
    model = start(u)
    for name, bid, ask in (("A", 500, 505), ("S", 1_000, 1_010), ("T", 2_000, 2_020), ("Y", 30_000, 30_100),
                           ("E", 20_000, 20_050), ("EUR", EUR_BID, EUR_ASK)):
        send(model, u, [u.quote(name, bid, ask)])
    basket = model.tables.baskets[1]
    fired = [(t.basket, t.side) for t in model.expected_triggers() if t.basket == 1]
    assert basket.conditions()[0] and basket.bad_critical == 1 and fired == []
    send(model, u, [u.quote("JPY", JPY_BID, JPY_ASK)])
    assert [(t.basket, t.side) for t in model.expected_triggers() if t.basket == 1] == [(1, 0)]


def test_host_row_write_clears_groups_and_rates():
    u = fx_universe()
    model = start(u)
    price_all(model, u)
    model.initialize(1, 77, 5)
    basket = model.tables.baskets[1]
    assert basket.value_bid == [77] + [0] * 7 and basket.value_ask == [77] + [0] * 7
    assert basket.rate_bid == [RATE_ONE] + [0] * 7 and basket.rate_ask == [RATE_ONE] + [0] * 7
    assert basket.values() == (77 * RATE_ONE, 77 * RATE_ONE)
    send(model, u, [u.quote("EUR", EUR_BID + 1, EUR_ASK + 1)])
    assert (basket.rate_bid[1], basket.rate_ask[1]) == (EUR_BID + 1, EUR_ASK + 1)
    model.resync(1)
    assert basket.groups() == model.tables.expected_groups(1)


def test_dollar_only_nav_is_nav_times_rate_one():
    u = fx_universe()
    model = start(u)
    price_all(model, u)
    basket = model.tables.baskets[2]
    assert expected_nav(basket)["v_bid"] == wrap_signed(basket.nav_bid, ACC_BITS) * RATE_ONE
    assert expected_nav(basket)["v_ask"] == wrap_signed(basket.nav_ask, ACC_BITS) * RATE_ONE
    assert model.tables.expected_values(2) == dollar_values(basket.nav_bid, basket.nav_ask)


def test_incremental_groups_match_the_dot_product():
    rng = random.Random(11)
    u = Universe(seed=11)
    names = [f"N{index}" for index in range(10)]
    fx_names = [f"X{index}" for index in range(4)]
    for name in names + fx_names + ["E"]:
        u.instrument(name, 0, rng.randrange(6), band=300_000)
    for number in rng.sample(range(1024), 8):
        fx = dict(zip(rng.sample(range(1, 8), 3), rng.sample(fx_names, 3)))
        members = [(name, rng.choice([-1, 1]) * rng.randint(1, 1 << 20), rng.random() < 0.5,
                    rng.choice([0] + list(fx))) for name in rng.sample(names, 5)]
        u.basket(number, members, "E", rng.randint(1, 100), rng.randint(-10 ** 12, 10 ** 12),
                 BasketConfig(True, 0, 0, 0), fx=fx)
    model = start(u)
    for step in range(600):
        name = rng.choice(names + fx_names + ["E"])
        kind = rng.random()
        mid = 1_000_000 + rng.randint(-250_000, 250_000)
        if kind < 0.7:
            record = u.quote(name, mid, mid + rng.randint(-50, 300))
        elif kind < 0.8:
            record = u.trade(name, mid)
        elif kind < 0.9:
            record = u.halt(name)
        else:
            record = u.resume(name)
        lane = rng.randrange(2)
        faults = FrameFaults(fcs=True) if rng.random() < 0.1 else None
        wire = u.frame(lane, [record], faults)
        model.frame(lane, wire.data, wire.mac_error)
        if faults:
            u.rewind([record])
        if step % 50 == 0:
            model.write_basis(key_of(u, rng.choice(fx_names)), rng.randint(-100, 100))
    foreign = 0
    for number in u.baskets:
        basket = model.tables.baskets[number]
        foreign += len(foreign_groups(basket))
        assert basket.groups() == model.tables.expected_groups(number), number
        assert basket.values() == model.tables.expected_values(number), number
        fields = basket.fields()
        expected = model.tables.expected_basket(number)
        assert {name: fields[name] for name in expected} == expected, number
    assert foreign >= 16, "too few foreign groups took values or rates"


# Scrubber
def test_scrubber_groups_agree_with_leg_major_lists():
    u = fx_universe()
    model = start(u)
    price_all(model, u)
    send(model, u, [u.halt("JPY")])
    scrub = u.scrub_tables()
    legs = model.tables.legs
    for number in (1, 2):
        entries = scrub.entries(0, number)
        assert list_fault(entries) is None
        expected = recompute_with_groups(entries, scrub.cash(0, number), legs)
        assert expected == model.tables.expected_state(number)
        assert recompute(entries, scrub.cash(0, number), legs) == model.tables.expected_basket(number)
        assert scrub.expected_groups(0, number, legs) == expected["groups"]
    fx_entries = [entry for entry in scrub.entries(0, 1) if entry.fx]
    assert sorted((entry.group, entry.weight, entry.always_critical) for entry in fx_entries) == \
        [(1, 0, True), (3, 0, True)]
    groups = model.tables.expected_groups(1)
    assert (groups[3]["rate_bid"], groups[3]["rate_ask"]) == (JPY_BID, JPY_ASK)
    assert model.tables.expected_basket(1)["bad_critical"] == 1


def test_scrubber_rates_are_zero_for_an_unpriced_fx_leg():
    u = fx_universe()
    model = start(u)
    scrub = u.scrub_tables()
    groups = recompute_with_groups(scrub.entries(0, 1), 1_000, model.tables.legs)["groups"]
    assert [(group["rate_bid"], group["rate_ask"]) for group in groups] == [(RATE_ONE, RATE_ONE)] + [(0, 0)] * 7


def test_fx_list_rule():
    def entry(leg, group=0, etf=False, fx=False):
        return ScrubEntry(0, leg, 0 if fx else 1, fx, etf, group, fx)

    assert groups_bound([entry(1), entry(2, 1), entry(3, 1, fx=True), entry(4, etf=True)])
    assert groups_bound([entry(3, 2, fx=True)]), "an FX entry without normal entries in its group"
    assert not groups_bound([entry(1), entry(2, 1)]), "normal entries in group 1 without its FX entry"
    assert not groups_bound([entry(2, 1, fx=True), entry(3, 1, fx=True)]), "two FX entries in group 1"
    assert not groups_bound([entry(2, 0, fx=True)]), "an FX entry in the dollar group"
    assert not groups_bound([entry(2, 4, etf=True)]), "the ETF entry outside the dollar group"
    assert list_fault([entry(1), entry(2, 1)]) == "FX_LIST"
    assert list_fault([entry(2), entry(1)]) == "ORDER"
    assert list_fault([entry(1), entry(2, 1, fx=True)]) is None


# Table window
def test_table_write_refusal_rule():
    assert not entry_refused(0, 0) and not entry_refused(0, 5)
    assert not entry_refused(1, 0) and entry_refused(1, 2)
    assert entry_refused(2, 0) and not entry_refused(2, 7)
    assert all(entry_refused(3, group) for group in range(8))
    normal = formats.list_entry_word({"basket": 3, "weight": 9})
    fx = formats.list_entry_word({"basket": 3, "kind": 2, "group": 1})
    bad_fx = formats.list_entry_word({"basket": 3, "kind": 2, "group": 0})
    assert not list_row_refused(formats.list_row_word(normal))
    assert not list_row_refused(formats.list_row_word(fx, normal))
    assert list_row_refused(formats.list_row_word(normal, bad_fx))
    assert list_row_refused(formats.list_row_word(bad_fx))
    assert scrub_entry_refused(formats.scrub_entry_word({"kind": 1, "group": 6}))
    assert not scrub_entry_refused(formats.scrub_entry_word({"kind": 2, "group": 6}))


def test_universe_lists_hold_fx_entries_sorted():
    u = fx_universe()
    lists = u.entries(0)
    assert [(entry.basket, entry.fx, entry.group, entry.weight) for entry in lists["EUR"]] == \
        [(1, True, 1, 0), (2, False, 0, 1_000)]
    words = [formats.list_entry_word(entry) for entry in lists["EUR"]]
    assert formats.decode_list_entry(words[0]) == {"group": 1, "basket": 1, "weight": 0, "critical": 1, "kind": 2}
    scrub = u.scrub_tables()
    keys = [entry.key for entry in scrub.entries(0, 1)]
    assert keys == sorted(keys) and len(keys) == 7


# Top-level helpers
class ModelHost:
    """Answers basket reads from a model basket's groups, as the block would at a drained point."""

    def __init__(self, model):
        self.model = model

    async def read_groups(self, number, groups):
        basket = self.model.tables.baskets[number]
        views = {}
        for group in groups:
            values = basket.group(group)
            bid_view = values["value_bid"] - 3 & ACC_MASK | 3 << 80
            ask_view = values["value_ask"] | 0 << 80
            slots = (values["rate_bid"] & 0xFFFFFFFF) << 128 | (values["rate_ask"] & 0xFFFFFFFF) << 160
            views[group] = formats.decode_group_views(bid_view, ask_view, slots)
        return views


def test_group_checks_against_the_model():
    import asyncio

    from groups import check_groups, check_nav_message, fx_baskets, rate

    assert rate("1.08345") == 108_345_000 and rate("0.0067") == 670_000
    u = fx_universe()
    model = start(u)
    price_all(model, u)
    assert fx_baskets(u) == [1]
    assert asyncio.run(check_groups(ModelHost(model), model, [1, 2])) == []
    basket = model.tables.baskets[1]
    v_bid, v_ask = basket.values()
    message = formats.decode_nav(formats.encode_nav(1, 1, basket.coverage, v_bid, v_ask))
    assert check_nav_message(message, model, 1) == []
    wrong = formats.decode_nav(formats.encode_nav(1, 1, basket.coverage, v_bid + 1, v_ask))
    assert len(check_nav_message(wrong, model, 1)) == 1
    unpriced = start(fx_universe())
    errors = asyncio.run(check_groups(ModelHost(model), unpriced, [1]))
    assert len(errors) == 2 + 2 * 4 + 1, "the dollar values, values and rates of groups 1 and 3, and V"
