# Scrubber and swap model self-checks

import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))

from model import BasketConfig, InavModel, ScrubEntry, in_order, pass_bound, recompute  # noqa: E402
from scenario import Universe  # noqa: E402
from steps import P  # noqa: E402
from wire import FrameFaults  # noqa: E402

FIELDS = ("nav_bid", "nav_ask", "coverage", "bad_critical", "etf_scaled_bid", "etf_scaled_ask",
          "etf_raw_bid", "etf_raw_ask")


def shadow_universe(seed, baskets=12, legs=14):
    rng = random.Random(seed)
    u = Universe(seed=seed)
    names = [f"N{i}" for i in range(legs)]
    for name in names:
        u.instrument(name, 0, rng.randrange(4), band=300_000)
    u.instrument("E", 0, 5, band=300_000)
    for number in rng.sample(range(1024), baskets):
        members = [(n, rng.choice([-1, 1]) * rng.randint(1, (1 << 31) - 1), rng.random() < 0.5)
                   for n in rng.sample(names, 5)]
        plan = u.basket(number, members, "E", rng.randint(1, 100), rng.randint(-10 ** 15, 10 ** 15),
                        BasketConfig(True, 1 << 62, 1 << 62, 0))
        plan.members1 = [(n, rng.choice([-1, 1]) * rng.randint(1, 1 << 20), rng.random() < 0.5)
                         for n in rng.sample(names, rng.randint(0, 8))]
        plan.cash1 = rng.randint(-10 ** 15, 10 ** 15)
        plan.cu1 = rng.randint(1, 100)
    return u, names, rng


def run_ticks(u, model, names, rng, count):
    for _ in range(count):
        name = rng.choice(names + ["E"])
        roll = rng.random()
        mid = P + rng.randint(-250_000, 250_000)
        if roll < 0.75:
            record = u.quote(name, mid, mid + rng.randint(0, 300))
        elif roll < 0.85:
            record = u.halt(name)
        else:
            record = u.resume(name)
        lane = rng.randrange(2)
        faults = FrameFaults(fcs=True) if rng.random() < 0.1 else None
        wire = u.frame(lane, [record], faults)
        model.frame(lane, wire.data, wire.mac_error)
        if faults:
            u.rewind([record])


def running_fields(model, number):
    fields = model.tables.baskets[number].fields()
    return {name: fields[name] for name in FIELDS}


def test_pass_bound_of_largest_list():
    assert pass_bound(10_240) == 22_528
    assert pass_bound(0) == 2_048


def test_order_rule():
    assert in_order([ScrubEntry(0, 5, 1), ScrubEntry(0, 6, 1), ScrubEntry(1, 0, 1), ScrubEntry(3, 2559, 1)])
    assert in_order([])
    assert not in_order([ScrubEntry(0, 6, 1), ScrubEntry(0, 5, 1)])
    assert not in_order([ScrubEntry(1, 0, 1), ScrubEntry(0, 9, 1)])
    assert not in_order([ScrubEntry(2, 7, 1), ScrubEntry(2, 7, 1)])
    assert not in_order([ScrubEntry(0, 2560, 1)])


def test_scrubber_lists_are_sorted():
    u, _, _ = shadow_universe(21)
    u.build_tables()
    scrub = u.scrub_tables()
    for weight_set in (0, 1):
        for number in u.baskets:
            assert scrub.ordered(weight_set, number), (weight_set, number)


def test_recompute_agrees_with_leg_major_lists():
    u, names, rng = shadow_universe(22)
    model = InavModel(u.build_tables(), u.filters)
    scrub = u.scrub_tables()
    run_ticks(u, model, names, rng, 300)
    for number in u.baskets:
        got = scrub.expected(0, number, model.tables.legs)
        assert got == model.tables.expected_basket(number), number
        assert got == running_fields(model, number), number


def test_rebuild_moves_basket_to_new_set():
    u, names, rng = shadow_universe(23)
    model = InavModel(u.build_tables(), u.filters)
    scrub = u.scrub_tables()
    run_ticks(u, model, names, rng, 150)
    for number, plan in u.baskets.items():
        model.rebuild(number, 1, plan.cash1)
        assert running_fields(model, number) == scrub.expected(1, number, model.tables.legs), number

    # Walks after the swap follow the new lists only
    run_ticks(u, model, names, rng, 150)
    for number in u.baskets:
        assert running_fields(model, number) == scrub.expected(1, number, model.tables.legs), number
        assert running_fields(model, number) == model.tables.expected_basket(number), number


def test_stale_leg_loses_coverage():
    u = Universe(seed=24)
    u.instrument("L", 0, 0)
    u.instrument("E", 0, 1)
    u.basket(3, [("L", 7, True)], "E", 2, config=BasketConfig(True, 1 << 62, 1 << 62, 0))
    model = InavModel(u.build_tables(), u.filters)
    for name in ("E", "L"):
        model.frame(0, u.frame(0, [u.quote(name, P, P + 100)]).data)
    basket = model.tables.baskets[3]
    assert (basket.coverage, basket.bad_critical) == (7, 0)
    key = model.tables.symbols[u.instruments["L"].ident]
    model.mark_stale(key)
    assert (basket.coverage, basket.bad_critical) == (0, 1)
    assert running_fields(model, 3) == model.tables.expected_basket(3)
    model.frame(0, u.frame(0, [u.quote("L", P + 1, P + 101)]).data)
    assert (basket.coverage, basket.bad_critical) == (7, 0)


def test_recompute_without_etf_entry():
    legs = {}
    assert recompute([], -5, legs) == {"nav_bid": (-5) & ((1 << 80) - 1), "nav_ask": (-5) & ((1 << 80) - 1),
                                       "coverage": 0, "bad_critical": 0, "etf_scaled_bid": 0,
                                       "etf_scaled_ask": 0, "etf_raw_bid": 0, "etf_raw_ask": 0}



def test_initialized_row_takes_later_walks():
    u, names, _ = shadow_universe(29)
    model = InavModel(u.build_tables(), u.filters)
    number = sorted(u.baskets)[0]
    name, weight, _ = u.baskets[number].members[0]
    wire = u.frame(0, [u.quote(name, P, P + 100)])
    model.frame(0, wire.data, wire.mac_error)
    armed = list(model.tables.baskets[number].armed)
    model.initialize(number, 77, 3)
    zeros = dict.fromkeys(FIELDS, 0)
    assert running_fields(model, number) == {**zeros, "nav_bid": 77, "nav_ask": 77, "bad_critical": 3}
    assert model.tables.baskets[number].armed == armed

    # Move the leg's quote by 10 and expect the change on top of the initialized row
    wire = u.frame(0, [u.quote(name, P + 10, P + 110)])
    model.frame(0, wire.data, wire.mac_error)
    fields = running_fields(model, number)
    assert (fields["nav_bid"], fields["nav_ask"]) == ((77 + 10 * weight) % (1 << 80), (77 + 10 * weight) % (1 << 80))


def test_preload_rows_are_code_words():
    import ecc
    from scrubbing import row_width, stored_row, table_word

    first, second = 0xDCBA98765432, 0x123456789AB
    entry_bits, code_bits = ecc.LIST_ENTRY, ecc.code_width(ecc.LIST_ENTRY)
    assert (entry_bits, code_bits) == (48, 55)
    row = stored_row("list1_3", second << entry_bits | first)
    assert row & ((1 << code_bits) - 1) == ecc.encode(first, entry_bits)
    assert row >> code_bits == ecc.encode(second, entry_bits)
    assert table_word("list1_3", row ^ 1 << 60) == (second << entry_bits | first, "corrected")
    assert table_word("list1_3", row ^ 1 << 60 ^ 1 << 61)[1] == "uncorrectable"
    assert stored_row("leg_state2", 5) == ecc.encode(5, 166)
    assert stored_row("basket_config4", 5) == 5
    widths = [row_width(name) for name in ("list0_0", "leg_state0", "leg_config1", "scrub_list0", "scrub_basket1")]
    assert widths == [110, 175, 150, 59, 102]
