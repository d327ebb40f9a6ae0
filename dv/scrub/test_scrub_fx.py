"""Scrubber tests of baskets with legs in foreign currency groups and the FX entries that set their rates."""

import copy

import cocotb
from cocotb.triggers import ClockCycles

from scrub_model import (BASKETS, ETF, EV_CORRECT, EV_FX_LIST, EV_ORDER, EV_PASS, EV_RETRY, EV_SWAP, FIX_ABORT,
                         FIX_CHECK, FIX_OPEN, GROUPS, HOST_READ, HOST_WRITE, LEGS_PER_SLICE, RATE_ONE, SCRUB_ENTRIES,
                         SLICES, TBL_SCRUB_BASKET, TBL_SCRUB_LIST0, Basket, Entry, Leg, group_field, list_fault)
from test_scrub import (MAX_PRICE, POPULATED, ROUND_LIMIT, WATCHDOG, basket_word, in_list_order, log, random_price,
                        random_weight, setup)

# Rates of a few currencies in units of 10^-8 dollar
RATES = [108_345_000, 126_910_000, 645_000, 73_120_000, 112_800_000, 65_470_000, 5_880_000]
NO_PRICE = Leg(0, 0, False)


def fresh_keys(bench, count):
    """Leg keys that no list of the world holds yet."""
    used = set(bench.world.legs)
    keys = []
    while len(keys) < count:
        key = (bench.rng.randrange(SLICES), bench.rng.randrange(LEGS_PER_SLICE))
        if key not in used:
            used.add(key)
            keys.append(key)
    return keys


def fx_leg(bench, group):
    rate = RATES[(group - 1) % len(RATES)]
    return Leg(rate, rate + bench.rng.randint(0, 20_000), True)


def fx_basket(bench, groups, long_only=False, short_only=False):
    """A basket with dollar legs, an ETF entry, and in each foreign group an FX entry and legs long and short."""
    rng = bench.rng
    entries = []
    for group in [0] + list(groups):
        for key in fresh_keys(bench, rng.randint(1, 3)):
            weight = min(abs(random_weight(rng)), (1 << 31) - 1)
            if short_only or (not long_only and rng.random() < 0.5):
                weight = -weight
            bid, ask = random_price(rng)
            bench.world.legs[key] = Leg(bid, ask, rng.random() < 0.85)
            entries.append(Entry(key[0], key[1], weight, critical=rng.random() < 0.3, group=group))
        if group:
            key = fresh_keys(bench, 1)[0]
            bench.world.legs[key] = fx_leg(bench, group)
            entries.append(Entry(key[0], key[1], 0, critical=rng.random() < 0.5, group=group, fx=True))
    key = fresh_keys(bench, 1)[0]
    bid, ask = random_price(rng)
    bench.world.legs[key] = Leg(bid, ask, True)
    entries.append(Entry(key[0], key[1], rng.randint(1, 50_000), etf=True))
    return Basket(rng.randint(-(1 << 62), 1 << 62), in_list_order(entries))


def fx_of(basket, group):
    return [entry for entry in basket.entries if entry.fx and entry.group == group][0]


def make_fx_world(bench):
    """Eight baskets on both sets with foreign groups, among them an FX leg without a price, a group with no legs
    of its own, a group of short legs only and a group of long legs at the extremes of weight and price."""
    world = bench.world
    world.sets = [{}, {}]
    world.legs = {}
    plans = {0: ([1, 2], {}), 1: ([3], {}), 2: ([1, 5, 7], {}), 3: ([4, 6], {}), 4: ([7], {"long_only": True}),
             5: ([2, 3], {"short_only": True}), 6: ([1, 2, 3, 4, 5, 6, 7], {}), 7: ([6], {})}
    for number, (groups, options) in plans.items():
        world.sets[0][number] = fx_basket(bench, groups, **options)

    # Leave the FX leg of basket 2's group 5 without a price, its entry's critical flag clear
    world.legs[fx_of(world.sets[0][2], 5).key] = copy.copy(NO_PRICE)
    fx_of(world.sets[0][2], 5).critical = False

    # Give basket 3's group 6 an FX entry and nothing else
    world.sets[0][3].entries = [entry for entry in world.sets[0][3].entries
                                if entry.group != 6 or entry.fx]

    # Put basket 4's group 7 at the extremes of weight and price, long and short
    extremes = fresh_keys(bench, 2)
    world.legs[extremes[0]] = Leg(MAX_PRICE, MAX_PRICE, True)
    world.legs[extremes[1]] = Leg(MAX_PRICE - 5, MAX_PRICE, True)
    world.sets[0][4].entries = in_list_order(world.sets[0][4].entries + [
        Entry(extremes[0][0], extremes[0][1], (1 << 31) - 1, group=7),
        Entry(extremes[1][0], extremes[1][1], -(1 << 31), group=7)])

    # Change each basket on set 1 in weights and cash, and move one dollar leg into a foreign group
    for number, basket in world.sets[0].items():
        changed = [copy.copy(entry) for entry in basket.entries]
        for entry in changed:
            if entry.kind == 0 and bench.rng.random() < 0.5:
                entry.weight = random_weight(bench.rng)
        foreign = sorted({entry.group for entry in changed if entry.fx})
        dollar = [entry for entry in changed if entry.kind == 0 and entry.group == 0]
        if len(dollar) > 1:
            dollar[0].group = foreign[0]
        world.sets[1][number] = Basket(basket.cash + bench.rng.randint(-(1 << 40), 1 << 40), changed)
    for number in range(POPULATED):
        for weight_set in (0, 1):
            assert list_fault(world.sets[weight_set][number].entries) is None, f"basket {number} set {weight_set}"


def own_value(basket, legs, group, name):
    """A group's value summed by hand: bid products take the ask of a short leg, and ask products its bid."""
    total = basket.cash if group == 0 else 0
    for entry in basket.entries:
        if entry.kind != 0 or entry.group != group:
            continue
        leg = legs[entry.key]
        short = entry.weight < 0
        price = (leg.ask if short else leg.bid) if name == "nav_bid" else (leg.bid if short else leg.ask)
        total += entry.weight * price
    return total % (1 << 80)


def checks_of(bench, number):
    return [fix for fix in bench.env.fix_log if fix["op"] == FIX_CHECK and fix["basket"] == number]


@cocotb.test()
async def test_fx_group_values(dut):
    """Each group's values and each foreign group's rates are recomputed, with long and short legs in foreign
    groups, rates from priced FX legs and 0 from an FX leg without a price, and corrupted ones are corrected."""
    bench = await setup(dut, 41)
    make_fx_world(bench)
    world = bench.world

    # Place the lists above the first 32,768 entries, and read a basket word back
    for weight_set in (0, 1):
        place = 33_000 + 6_000 * weight_set
        for number, basket in sorted(world.sets[weight_set].items()):
            await bench.load_list(weight_set, number, basket, place)
            place += len(basket.entries)
    rsp = await bench.host(HOST_READ, TBL_SCRUB_BASKET, (1 << 10) | 7)
    assert (rsp["error"], rsp["ecc_error"], rsp["rdata"]) == (0, 0, basket_word(world.sets[1][7])), f"word {rsp}"
    log(dut, f"lists written from entries 33,000 and 39,000, set 1 ends at entry {place - 1}")
    await bench.bring_up(lists=False)
    rows = bench.env.rows
    rows[1].fields["nav_bid3"] += 77
    rows[2].fields["rate_ask5"] ^= 4
    rows[4].fields["nav_ask7"] = (rows[4].fields["nav_ask7"] + (1 << 70)) % (1 << 80)
    rows[6].fields["rate_bid1"] += 1
    rows[5].fields["nav_bid0"] += 1
    log(dut, "group values or rates of baskets 1, 2, 4, 5 and 6 corrupted")
    await bench.scrub_until(POPULATED + 2)
    counts = bench.counts()
    assert counts[EV_CORRECT] == 5, f"expected five corrections, counted {counts}"
    assert counts[EV_RETRY] == 0 and counts[EV_ORDER] == 0 and counts[EV_FX_LIST] == 0, f"{counts}"
    bench.check_rows(range(POPULATED), "after the corrections")

    # Compare the checks with sums and rates formed by hand
    for number in range(POPULATED):
        basket = world.sets[0][number]
        for fix in checks_of(bench, number):
            assert (fix["rate_bid0"], fix["rate_ask0"]) == (RATE_ONE, RATE_ONE), f"basket {number} dollar rates"
            for group in range(GROUPS):
                for name in ("nav_bid", "nav_ask"):
                    want = own_value(basket, world.legs, group, name)
                    assert fix[group_field(name, group)] == want, f"basket {number} group {group} {name}"
                fx = [entry for entry in basket.entries if entry.fx and entry.group == group]
                if group and fx:
                    leg = world.legs[fx[0].key]
                    assert (fix[group_field("rate_bid", group)], fix[group_field("rate_ask", group)]) == \
                        (leg.bid, leg.ask), f"basket {number} group {group} rates"
                elif group:
                    assert (fix[group_field("rate_bid", group)], fix[group_field("rate_ask", group)]) == (0, 0), \
                        f"basket {number} group {group} without an FX entry has rates"
    check = checks_of(bench, 2)[0]
    assert (check["rate_bid5"], check["rate_ask5"]) == (0, 0), "the FX leg without a price gave rates"
    assert check["bad_critical"] >= 1, "the FX leg without a price is not counted bad-critical"
    short = [entry.weight for entry in world.sets[0][5].entries if entry.group == 2 and entry.kind == 0]
    assert short and all(weight < 0 for weight in short), "basket 5 group 2 is not all short"
    log(dut, f"{sum(len(checks_of(bench, number)) for number in range(POPULATED))} checks match the sums by hand")


@cocotb.test()
async def test_fx_ticks_during_pass(dut):
    """FX legs and foreign legs that tick, lose their price or go stale during their basket's pass are captured:
    no retry, no false correction, and the rows end exact."""
    bench = await setup(dut, 42)
    make_fx_world(bench)
    await bench.bring_up()
    bench.env.read_latency = (2, 6)
    bench.env.read_ready_chance = 0.5
    world = bench.world
    fx_keys = sorted({entry.key for basket in world.sets[0].values() for entry in basket.entries if entry.fx})
    keys = sorted({entry.key for basket in world.sets[0].values() for entry in basket.entries})
    bench.traffic_on = True
    traffic = cocotb.start_soon(bench.traffic(keys + fx_keys * 3, 1, 4, lag=40))
    await bench.scrub_until(POPULATED + 2)

    # Take the price of two FX legs away and give it back during the passes
    for key in fx_keys[:2]:
        await bench.tick(key, 0, 0, False, lag=20)
    await bench.scrub_until(bench.outcomes() + POPULATED + 2)
    for key in fx_keys[:2]:
        await bench.tick(key, RATES[0], RATES[0] + 7, True, lag=20)
    await bench.scrub_until(BASKETS + POPULATED + 2)
    bench.traffic_on = False
    await traffic
    counts = bench.counts()
    log(dut, f"{bench.ticks} ticks during the scrub, {len(fx_keys)} FX legs")
    assert counts[EV_RETRY] == 0 and counts[EV_CORRECT] == 0, f"{counts}"
    assert counts[EV_FX_LIST] == 0 and counts[EV_ORDER] == 0, f"{counts}"
    await bench.settle()
    bench.check_rows(range(POPULATED), "after the ticks")


def break_lists(bench):
    """One basket for each way a list breaks the FX rule, one for an order fault ahead of a missing FX entry, and a
    legal list whose foreign group holds its FX entry alone."""
    world = bench.world
    sets = world.sets[0]
    faults = {}

    # A foreign group with normal entries and no FX entry
    sets[1].entries.remove(fx_of(sets[1], 3))
    faults[1] = "foreign group without an FX entry"

    # Two FX entries in one group
    key = fresh_keys(bench, 1)[0]
    world.legs[key] = fx_leg(bench, 2)
    sets[0].entries = in_list_order(sets[0].entries + [Entry(key[0], key[1], 0, group=2, fx=True)])
    faults[0] = "two FX entries in group 2"

    # An FX entry in the dollar group
    key = fresh_keys(bench, 1)[0]
    world.legs[key] = fx_leg(bench, 1)
    sets[2].entries = in_list_order(sets[2].entries + [Entry(key[0], key[1], 0, group=0, fx=True)])
    faults[2] = "FX entry in group 0"

    # An ETF entry outside the dollar group
    [etf] = [entry for entry in sets[3].entries if entry.kind == ETF]
    etf.group = 4
    faults[3] = "ETF entry in group 4"

    # An entry of kind 3
    sets[4].entries[1].kind_code = 3
    faults[4] = "entry of kind 3"

    # A list out of order ahead of a foreign group without its FX entry counts ORDER
    sets[5].entries.remove(fx_of(sets[5], 2))
    sets[5].entries[0], sets[5].entries[1] = sets[5].entries[1], sets[5].entries[0]
    faults[5] = "out of order, then without an FX entry"

    # A foreign group with its FX entry and nothing else is legal
    sets[7].entries = [entry for entry in sets[7].entries if entry.group != 6 or entry.fx]
    return faults


@cocotb.test()
async def test_fx_list_rule(dut):
    """Lists that break the FX rule count FX_LIST, each case once, and are skipped as a list out of order is: no
    check, the row as it was, and the next basket after a drain barrier."""
    bench = await setup(dut, 43)
    make_fx_world(bench)
    faults = break_lists(bench)
    world = bench.world
    expected = {number: list_fault(world.sets[0][number].entries) for number in range(POPULATED)}
    log(dut, f"list faults by the model: {expected}")
    assert [number for number, fault in expected.items() if fault == "fx"] == [0, 1, 2, 3, 4]
    assert expected[5] == "order" and expected[6] is None and expected[7] is None
    await bench.bring_up()
    before = {number: dict(bench.env.rows[number].fields) for number in faults}
    bench.env.rows[7].fields["nav_ask6"] += 3
    await bench.scrub_until(POPULATED + 2)
    counts = bench.counts()
    assert counts[EV_FX_LIST] == 5 and counts[EV_ORDER] == 1, f"expected five FX list faults and one ORDER {counts}"
    assert counts[EV_RETRY] == 0 and counts[EV_CORRECT] == 1, f"{counts}"
    for number, what in faults.items():
        ops = [fix["op"] for fix in bench.env.fix_log if fix["basket"] == number]
        assert ops[:2] == [FIX_OPEN, FIX_ABORT], f"basket {number} ({what}) saw {ops}"
        assert FIX_CHECK not in ops, f"basket {number} ({what}) was checked"
        assert bench.env.rows[number].fields == before[number], f"basket {number} ({what}) row changed"
        log(dut, f"basket {number}: {what}, skipped")
    bench.check_rows([6, 7], "legal lists beside the faults")

    # The scrubber waits for a drain barrier after a fault, as after ORDER
    dut.scrub_enable.value = 1
    await bench.hold_pass(1)
    fx_before = bench.counts()[EV_FX_LIST]
    await bench.wait_for(lambda: bench.counts()[EV_FX_LIST] > fx_before, WATCHDOG, "FX_LIST")
    opens = len(bench.opens_of(2))
    await ClockCycles(dut.clk, 200)
    assert len(bench.opens_of(2)) == opens, "the next basket opened before the drain barrier"
    bench.hold_barrier(False)
    await bench.wait_for(lambda: len(bench.opens_of(2)) > opens, WATCHDOG, "next basket after the barrier")
    dut.scrub_enable.value = 0
    await bench.wait_for(lambda: int(dut.scrub_idle.value), WATCHDOG, "scrubber at rest")
    log(dut, "the next basket opened after the drain barrier")


@cocotb.test()
async def test_fx_list_rule_swap(dut):
    """A new list that breaks the FX rule leaves its basket on the new set and rebuilding; the others swap."""
    bench = await setup(dut, 44)
    make_fx_world(bench)
    world = bench.world
    world.sets[1][2].entries.remove(fx_of(world.sets[1][2], 7))
    assert list_fault(world.sets[1][2].entries) == "fx"
    await bench.bring_up()
    await bench.pulse_swap()
    await bench.wait_for(lambda: int(dut.swap_active.value) == 0, 4 * ROUND_LIMIT, "end of the swap")
    await ClockCycles(dut.clk, 2)
    counts = bench.counts()
    log(dut, f"swap done, pass/correct/retry/swap/order/fx-list {counts}")
    assert counts[EV_SWAP] == 1 and counts[EV_FX_LIST] == 1 and counts[EV_RETRY] == 0, f"{counts}"
    assert counts[EV_ORDER] == 0 and counts[EV_PASS] == 0 and counts[EV_CORRECT] == 0, f"{counts}"
    assert all(bench.read_set_sel()), "a basket stayed on set 0"
    assert bench.env.rows[2].rebuilding == 1, "the basket with the broken list left rebuilding"
    bench.check_rows([number for number in range(POPULATED) if number != 2], "after the swap")


@cocotb.test()
async def test_fx_full_list(dut):
    """A basket holding every leg, 10,240 entries in all eight groups, ends at the last of the 40,960 entries and
    is read one entry a cycle, its check exact. Host access reaches the top entry and refuses the one past it."""
    bench = await setup(dut, 45)
    rng = bench.rng
    world = bench.world
    world.sets = [{}, {}]
    world.legs = {}
    keys = [(slice_index, leg) for slice_index in range(SLICES) for leg in range(LEGS_PER_SLICE)]
    special = rng.sample(keys, GROUPS)
    fx_groups = {key: group for group, key in enumerate(special[1:], start=1)}
    entries = []
    for key in keys:
        if key == special[0]:
            bid, ask = random_price(rng)
            world.legs[key] = Leg(bid, ask, True)
            entries.append(Entry(key[0], key[1], rng.randint(1, 50_000), etf=True))
        elif key in fx_groups:
            group = fx_groups[key]
            world.legs[key] = fx_leg(bench, group) if group != 4 else copy.copy(NO_PRICE)
            entries.append(Entry(key[0], key[1], 0, group=group, fx=True))
        else:
            bid, ask = random_price(rng)
            world.legs[key] = Leg(bid, ask, rng.random() < 0.9)
            entries.append(Entry(key[0], key[1], random_weight(rng), critical=rng.random() < 0.1,
                                 group=rng.randrange(GROUPS)))
    basket = Basket(rng.randint(-(1 << 62), 1 << 62), entries)
    world.sets[0][0] = basket
    assert list_fault(entries) is None
    place = SCRUB_ENTRIES - len(entries)
    log(dut, f"basket 0 holds {len(entries)} entries from entry {place}")
    await bench.load_list(0, 0, basket, place)
    bench.world.set_sel = [0] * BASKETS
    bench.init_rows()
    bench.env.rows[0].fields["nav_bid4"] += 1
    bench.env.rows[0].fields["rate_ask3"] ^= 1 << 9

    # Check the first pass and its read rate
    dut.scrub_enable.value = 1
    await bench.wait_for(lambda: bench.outcomes() >= 1, 4 * len(entries) + WATCHDOG, "pass over the full list")
    dut.scrub_enable.value = 0
    await bench.wait_for(lambda: int(dut.scrub_idle.value), WATCHDOG, "scrubber at rest")
    await ClockCycles(dut.clk, 2)
    bench.env.check_clean()
    counts = bench.counts()
    assert counts[EV_CORRECT] == 1 and counts[EV_RETRY] == 0 and counts[EV_FX_LIST] == 0, f"{counts}"
    [check] = checks_of(bench, 0)
    assert check["read_span"] == len(entries), f"{len(entries)} reads took {check['read_span']} cycles"
    bench.check_rows([0], "after the pass over the full list")
    log(dut, f"{len(entries)} entries read in {check['read_span']} cycles and checked")

    # Reach the top entry from the host, and be refused past it
    rsp = await bench.host(HOST_READ, TBL_SCRUB_LIST0, SCRUB_ENTRIES - 1)
    assert (rsp["error"], rsp["ecc_error"], rsp["rdata"]) == (0, 0, entries[-1].word()), f"top entry {rsp}"
    rsp = await bench.host(HOST_WRITE, TBL_SCRUB_LIST0, SCRUB_ENTRIES, entries[-1].word())
    assert rsp["error"] == 1, "a write past the last entry was taken"
    rsp = await bench.host(HOST_READ, TBL_SCRUB_LIST0, SCRUB_ENTRIES)
    assert rsp["error"] == 1, "a read past the last entry was taken"
    log(dut, "host reached the top entry and was refused past it")
