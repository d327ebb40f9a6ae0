# Reference model self-checks

import random
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))

from model import BasketConfig, FrameCheck, InavModel  # noqa: E402
from model import protection as words  # noqa: E402
from model.protection import LEG_CONFIG, LEG_STATE, LIST, SYMBOL, Protection, decode_log  # noqa: E402
from memories import list_layout, symbol_layout  # noqa: E402
from scenario import Universe  # noqa: E402
from steps import P, pair  # noqa: E402
from wire import VLAN_BYTES, FrameFaults  # noqa: E402

OPTION_BYTES = 40
INCREMENTAL = ("nav_bid", "nav_ask", "coverage", "bad_critical", "etf_scaled_bid", "etf_scaled_ask",
               "etf_raw_bid", "etf_raw_ask")


def start(universe):
    return InavModel(universe.build_tables(), universe.filters)


def test_twin_copies_apply_once():
    u = Universe(seed=1)
    pair(u, 0)
    model = start(u)
    records = [u.quote("L", P, P + 100)]
    model.frame(0, u.frame(0, records).data)
    model.frame(1, u.frame(1, records).data)
    assert model.counters.bounds(("track", 0, "APPLIED")) == (1, 1)
    assert model.counters.bounds(("track", 0, "DUPLICATE")) == (1, 1)


def test_killed_copy_leaves_twin_to_apply():
    u = Universe(seed=2)
    pair(u, 0)
    model = start(u)
    model.frame(0, u.frame(0, [u.quote("E", P - 200, P + 50)]).data)
    model.frame(0, u.frame(0, [u.quote("L", P, P + 100)]).data)
    records = [u.quote("L", P + 200, P + 300)]
    bad = u.frame(0, records, FrameFaults(fcs=True))
    killed = model.frame(0, bad.data, bad.mac_error)
    good = model.frame(1, u.frame(1, records).data)
    assert killed.verdict == "kill" and good.verdict == "commit"
    assert [t.tag for t in model.expected_triggers()] == [good.tag]
    leg = model.tables.legs[model.tables.symbols[u.instruments["L"].ident]]
    assert leg.bid == P + 200


def test_gap_makes_channel_suspect():
    u = Universe(seed=3)
    pair(u, 0, coverage=10)
    model = start(u)
    model.frame(0, u.frame(0, [u.quote("E", P, P + 100)]).data)
    model.frame(0, u.frame(0, [u.quote("L", P, P + 100)]).data)
    u.quote("L", P + 1, P + 101)
    model.frame(0, u.frame(0, [u.quote("L", P + 2, P + 102)]).data)
    model.settle()
    assert model.counters.bounds(("track", 0, "GAP")) == (1, 1)
    leg = model.tables.legs[model.tables.symbols[u.instruments["L"].ident]]
    assert leg.suspect and not leg.fresh and leg.bid == P
    assert model.tables.baskets[0].bad_critical == 1


def test_last_sequence_number_applies_once():
    u = Universe(seed=4)
    pair(u, 0, channel=9)
    model = start(u)
    model.write_channel(0, 9, 0xFFFFFFFE)
    for seq in (0xFFFFFFFE, 0xFFFFFFFF):
        record = u.quote("L", P, P + 100, seq=seq)
        model.frame(0, u.frame(0, [record]).data)
        model.frame(1, u.frame(1, [record]).data)
    model.frame(0, u.frame(0, [u.quote("L", P, P + 100, seq=0xFFFFFFFF)]).data)
    model.settle()
    assert model.counters.bounds(("track", 0, "APPLIED")) == (2, 2)
    assert model.counters.bounds(("track", 0, "DUPLICATE")) == (3, 3)
    assert model.counters.bounds(("track", 0, "GAP")) == (0, 0)
    assert model.channels[(0, 9)].next_seq == 1 << 32


def test_repeat_of_the_last_number_within_its_frame_is_a_duplicate():
    u = Universe(seed=5)
    pair(u, 0, channel=9)
    model = start(u)
    model.write_channel(0, 9, 0xFFFFFFFF)
    records = [u.quote("L", P, P + 100, seq=0xFFFFFFFF), u.quote("L", P + 5, P + 105, seq=0xFFFFFFFF)]
    model.frame(0, u.frame(0, records).data)
    model.settle()
    assert model.counters.bounds(("track", 0, "APPLIED")) == (1, 1)
    assert model.counters.bounds(("track", 0, "DUPLICATE")) == (1, 1)
    assert model.tables.legs[model.tables.symbols[u.instruments["L"].ident]].bid == P


def test_stale_counts_when_a_leg_becomes_stale():
    u = Universe(seed=6)
    pair(u, 0)
    model = start(u)
    key = model.tables.symbols[u.instruments["L"].ident]
    model.write_reference(key, P)
    model.mark_stale(key)
    model.mark_stale(key)
    assert model.counters.bounds(("slice", key[0], "STALE")) == (1, 1)
    model.frame(0, u.frame(0, [u.quote("L", P, P + 100)]).data)
    model.write_reference(key, P)
    assert model.counters.bounds(("slice", key[0], "STALE")) == (1, 1)
    assert not model.tables.legs[key].stale
    model.mark_stale(key)
    assert model.counters.bounds(("slice", key[0], "STALE")) == (2, 2)


def test_fire_disarm_rearm():
    u = Universe(seed=4)
    pair(u, 5, sell=1 << 40)
    model = start(u)
    for records in ([u.quote("E", P - 200, P + 50)], [u.quote("L", P, P + 100)], [u.quote("L", P + 100, P + 200)],
                    [u.quote("L", P + 150, P + 250)], [u.quote("L", P - 500, P - 400)],
                    [u.quote("L", P + 150, P + 250)]):
        model.frame(0, u.frame(0, records).data)
    assert len(model.expected_triggers()) == 2


def test_incremental_state_matches_dot_product():
    rng = random.Random(7)
    u = Universe(seed=7)
    names = [f"N{i}" for i in range(12)]
    for name in names:
        u.instrument(name, 0, rng.randrange(4), band=300_000)
    u.instrument("E", 0, 5, band=300_000)
    for number in rng.sample(range(1024), 10):
        members = [(n, rng.choice([-1, 1]) * rng.randint(1, 1 << 31 - 1), rng.random() < 0.5)
                   for n in rng.sample(names, 5)]
        u.basket(number, members, "E", rng.randint(1, 100), rng.randint(-10 ** 15, 10 ** 15),
                 BasketConfig(True, 0, 0, 0))
    model = start(u)
    for _ in range(400):
        name = rng.choice(names + ["E"])
        kind = rng.random()
        mid = P + rng.randint(-250_000, 250_000)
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
    for number in u.baskets:
        basket = model.tables.baskets[number]
        fields = basket.fields()
        expected = model.tables.expected_basket(number)
        assert {k: fields[k] for k in INCREMENTAL} == expected, number


def test_checker_accepts_killed_copy_and_twin():
    from model.checks import OutputChecker, TRIGGER, COMMIT, KILL
    u = Universe(seed=5)
    pair(u, 3)
    model = start(u)
    for records in ([u.quote("E", P - 200, P + 50)], [u.quote("L", P, P + 100)]):
        for lane in (0, 1):
            model.frame(lane, u.frame(lane, records).data)
    records = [u.quote("L", P + 200, P + 300)]
    bad = u.frame(0, records, FrameFaults(fcs=True))
    killed = model.frame(0, bad.data, bad.mac_error)
    good = model.frame(1, u.frame(1, records).data)
    checker = OutputChecker(model)
    checker.message(TRIGGER, killed.tag, 3, 0, P + 50)
    checker.message(KILL, killed.tag, 0, 0, 0)
    checker.message(TRIGGER, good.tag, 3, 0, P + 50)
    checker.message(COMMIT, good.tag, 0, 0, 0)
    assert checker.finish() == []


def test_checker_rejects_commit_for_killed_frame():
    from model.checks import OutputChecker, TRIGGER, COMMIT
    u = Universe(seed=6)
    pair(u, 3)
    model = start(u)
    model.frame(0, u.frame(0, [u.quote("E", P - 200, P + 50)]).data)
    model.frame(0, u.frame(0, [u.quote("L", P, P + 100)]).data)
    bad = u.frame(0, [u.quote("L", P + 200, P + 300)], FrameFaults(fcs=True))
    killed = model.frame(0, bad.data, bad.mac_error)
    checker = OutputChecker(model)
    checker.message(TRIGGER, killed.tag, 3, 0, P + 50)
    checker.message(COMMIT, killed.tag, 0, 0, 0)
    assert checker.finish()


def test_checker_allows_free_order_between_legs():
    from model.checks import OutputChecker, TRIGGER, COMMIT
    u = Universe(seed=8)
    u.instrument("A", 0, 0)
    u.instrument("B", 1, 0)
    u.instrument("E", 0, 1)
    u.basket(7, [("A", 1, False), ("B", 1, False)], "E", 2, config=BasketConfig(True, 150, 1 << 40, 0))
    model = start(u)
    for lane, records in ((0, [u.quote("E", P, P)]), (0, [u.quote("A", P, P)]), (2, [u.quote("B", P, P)])):
        model.frame(lane, u.frame(lane, records).data)
    model.frame(0, u.frame(0, [u.quote("A", P - 100, P - 100)]).data)
    rise = model.frame(2, u.frame(2, [u.quote("B", P + 200, P + 200)]).data)
    assert not model.expected_triggers()
    checker = OutputChecker(model, exact=False)
    checker.message(TRIGGER, rise.tag, 7, 0, P)
    checker.message(COMMIT, rise.tag, 0, 0, 0)
    assert checker.finish() == []
    wrong = OutputChecker(model, exact=False)
    wrong.message(TRIGGER, rise.tag, 7, 0, P + 1)
    wrong.message(COMMIT, rise.tag, 0, 0, 0)
    assert wrong.finish()


def test_timeout_kills_after_the_paused_beat():
    from model import LaneTiming
    u = Universe(seed=9)
    pair(u, 0)
    u.filters[0].frame_timeout = 64
    model = start(u)
    records = [u.quote("L", P, P + 100)] + [u.heartbeat(0, 0) for _ in range(3)]
    data = u.frame(0, records).data

    # Pause after beat 7, past the price fields of records 0 and 1 on beats 4 and 6
    killed = model.frame(0, data, timing=LaneTiming(pauses={7: 200}))
    assert (killed.verdict, killed.outcome.reason, killed.outcome.pushed) == ("kill", "KILL_TIMEOUT", 2)
    short = model.frame(0, data, timing=LaneTiming(pauses={7: 63}))
    assert short.verdict == "commit"
    early = model.frame(0, data, timing=LaneTiming(pauses={2: 500}))
    assert (early.verdict, early.number) == ("drop", None)
    assert model.counters.bounds(("parse", 0, "KILL_TIMEOUT")) == (2, 2)
    u.filters[0].frame_timeout = 0
    assert model.frame(0, data, timing=LaneTiming(pauses={7: 5000})).verdict == "commit"


def test_overflow_behind_a_blocked_head():
    from model import LaneTiming
    u = Universe(seed=10)
    pair(u, 0)
    u.filters[0].max_frame_bytes = 4096
    model = start(u)
    records = [u.quote("L", P, P + 100)] + [u.heartbeat(0, 9) for _ in range(70)]
    data = u.frame(0, records).data
    killed = model.frame(0, data, timing=LaneTiming(blocked_from=1))
    assert (killed.verdict, killed.outcome.reason, killed.outcome.pushed) == ("kill", "KILL_OVERFLOW", 65)
    assert model.counters.bounds(("parse", 0, "RECORD")) == (65, 65)
    room = model.frame(0, data, timing=LaneTiming(blocked_from=7))
    assert room.verdict == "commit" and room.outcome.pushed == 71


def test_maxlen_stops_queueing_on_its_beat():
    u = Universe(seed=11)
    pair(u, 0)
    u.filters[0].max_frame_bytes = 300
    model = start(u)
    records = [u.quote("L", P, P + 100)] + [u.heartbeat(0, 0) for _ in range(9)]
    killed = model.frame(0, u.frame(0, records).data)
    assert (killed.verdict, killed.outcome.reason, killed.outcome.pushed) == ("kill", "KILL_MAXLEN", 7)
    length = u.frame(0, records[:2], FrameFaults(udp_length=8 + 32 * 2 + 4))
    dropped = model.frame(0, length.data)
    assert (dropped.verdict, dropped.number, dropped.outcome.events.get("KILL_LENGTH")) == ("drop", None, 1)


def gap_on_member(u, model, clock):
    """A basket that fires when L rises, a gap declared on L's channel, and L rebuilt by a snapshot."""
    model.frame(0, u.frame(0, [u.quote("E", P - 200, P + 50)]).data)
    model.frame(0, u.frame(0, [u.quote("L", P, P + 100)]).data)
    u.quote("L", P, P + 100)
    clock[0] = 1000
    model.frame(0, u.frame(0, [u.quote("L", P, P + 100)]).data)
    clock[0] = 2000
    model.settle()
    clock[0] = 3000
    return model.frame(0, u.frame(0, [u.snapshot("L", P + 200, P + 300)]).data)


def test_gap_inhibit_holds_for_a_sweep():
    from model.inhibit import HELD, UNKNOWN, OPEN, SWEEP_CYCLES
    u = Universe(seed=12)
    pair(u, 0)
    model = start(u)
    clock = [0]
    model.clock = lambda: clock[0]
    model.gap_hold = 200
    held = gap_on_member(u, model, clock)
    gap = model.inhibit.gaps[0]
    assert (gap.declared_low, gap.declared_high) == (1200, 2000)
    assert gap.held_until == 1201 + 2559 * 16
    assert model.inhibit_state() == HELD and not model.expected_triggers()
    assert model.counters.bounds(("out", 0, "BLOCKED")) == (1, 1)

    # Between the two ends either outcome is allowed, so the frame cannot be compared exactly
    clock[0] = gap.held_until + 1
    assert model.inhibit_state() == UNKNOWN
    maybe = model.frame(0, u.frame(0, [u.quote("L", P + 250, P + 350)]).data)
    assert maybe.in_window and [t.tag for t in model.expected_triggers()] == [maybe.tag]

    assert model.inhibit.released_by() is None
    model.settle()
    end = model.inhibit.released_by()
    assert end >= 2000 + 2 * SWEEP_CYCLES + gap.held_until + 1 - 3000
    clock[0] = end
    assert model.inhibit_state() == OPEN
    model.frame(0, u.frame(0, [u.quote("L", P - 500, P - 400)]).data)
    fired = model.frame(0, u.frame(0, [u.quote("L", P + 300, P + 400)]).data)
    assert not fired.in_window and model.expected_triggers()[-1].tag == fired.tag


def test_busy_period_delays_the_latest_end():
    u = Universe(seed=13)
    pair(u, 0)
    model = start(u)
    clock = [0]
    model.clock = lambda: clock[0]
    gap_on_member(u, model, clock)
    assert model.inhibit.released_by() is None
    clock[0] = 3500
    model.settle()
    assert model.inhibit.gaps[0].stall == 500
    assert model.inhibit.released_by() == 2000 + 2 * 40_960 + 500 + model.inhibit.revisit + 1024


def test_checker_rejects_trigger_while_the_gap_inhibit_holds():
    from types import SimpleNamespace
    from model.checks import OutputChecker, TRIGGER, COMMIT
    u = Universe(seed=14)
    pair(u, 0)
    model = start(u)
    clock = [0]
    model.clock = lambda: clock[0]
    held = gap_on_member(u, model, clock)
    held.source = SimpleNamespace(start_cycle=3000)
    early = OutputChecker(model, exact=False)
    early.message(TRIGGER, held.tag, 0, 0, P + 50, cycle=3100)
    early.message(COMMIT, held.tag, 0, 0, 0, cycle=3110)
    assert any("inhibit" in error for error in early.finish())
    late = OutputChecker(model, exact=False)
    late.message(TRIGGER, held.tag, 0, 0, P + 50, cycle=model.inhibit.gaps[0].held_until + 1)
    late.message(COMMIT, held.tag, 0, 0, 0, cycle=model.inhibit.gaps[0].held_until + 2)
    assert late.finish() == []


# Frames that end inside the headers
def cut_reason(vlan, cut, **faults):
    """Reason of a one-record frame with a 60-byte IPv4 header cut after its first bytes, untagged offsets."""
    u = Universe(seed=12)
    u.instrument("L")
    shift = 0 if vlan is None else VLAN_BYTES
    shape = FrameFaults(ip_options=OPTION_BYTES, cut=cut + shift, **faults)
    wire = u.frame(0, [u.quote("L", P, P + 100)], shape, vlan=vlan)
    outcome = FrameCheck(u.filters[0]).classify(wire.data, wire.mac_error)
    assert (outcome.verdict, outcome.pushed) == ("drop", 0)
    assert outcome.events == {"FRAME": 1, outcome.reason: 1}
    return outcome.reason


UDP_AT = 14 + 60


@pytest.mark.parametrize("vlan", [None, 0])
def test_cut_frame_wrong_protocol(vlan):
    # IPv4 byte 9 arrives on beat 1, long before the cut
    assert cut_reason(vlan, 64, ip_protocol=6) == "DROP_TYPE"
    assert cut_reason(vlan, UDP_AT + 7, ip_protocol=6) == "DROP_TYPE"
    assert cut_reason(vlan, UDP_AT, ip_protocol=6, ip_checksum=True) == "DROP_TYPE"


@pytest.mark.parametrize("vlan", [None, 0])
def test_cut_frame_wrong_port(vlan):
    # UDP byte 3 is on the last beat, or on the beat before it
    assert cut_reason(vlan, UDP_AT + 4, udp_port=7) == "DROP_FILTER"
    assert cut_reason(vlan, UDP_AT + 7, udp_port=7) == "DROP_FILTER"
    assert cut_reason(vlan, UDP_AT + 3, udp_port=7) == "KILL_TRUNC"


@pytest.mark.parametrize("vlan", [None, 0])
def test_cut_frame_bad_length_on_last_beat(vlan):
    # UDP byte 5 is the last byte, on the beat that finds the truncation
    assert cut_reason(vlan, UDP_AT + 6, udp_length=8 + 32 + 4) == "KILL_LENGTH"
    assert cut_reason(vlan, UDP_AT + 6, ip_length=60 + 8 + 32 + 32) == "KILL_LENGTH"
    assert cut_reason(vlan, UDP_AT + 6, udp_length=8, ip_length=60 + 8) == "DROP_EMPTY"
    assert cut_reason(vlan, UDP_AT + 5, udp_length=8 + 32 + 4) == "KILL_TRUNC"


@pytest.mark.parametrize("vlan", [None, 0])
def test_cut_frame_bad_ip_checksum(vlan):
    # The checksum is checked only once the last byte of the IPv4 header has arrived
    assert cut_reason(vlan, UDP_AT, ip_checksum=True) == "DROP_IP_HEADER"
    assert cut_reason(vlan, UDP_AT + 7, ip_checksum=True) == "DROP_IP_HEADER"
    assert cut_reason(vlan, UDP_AT - 1, ip_checksum=True) == "KILL_TRUNC"


@pytest.mark.parametrize("vlan", [None, 0])
def test_cut_frame_at_udp_byte_8(vlan):
    # Cut after UDP byte 7 and after UDP byte 8
    for cut in (UDP_AT + 8, UDP_AT + 9):
        assert cut_reason(vlan, cut) == "KILL_TRUNC"
        assert cut_reason(vlan, cut, udp_port=7) == "DROP_FILTER"
        assert cut_reason(vlan, cut, udp_length=8 + 32 + 4) == "KILL_LENGTH"
        assert cut_reason(vlan, cut, ip_checksum=True) == "DROP_IP_HEADER"
    assert cut_reason(vlan, 64) == "KILL_TRUNC"


# Memory protection
def protected(seed, clock=None):
    """Basket 0 of L against E and basket 1 of K against F on other channels, with the lists and places known."""
    u = Universe(seed=seed)
    pair(u, 0, coverage=10)
    pair(u, 1, member="K", etf="F", channel=2, etf_channel=3, coverage=10)
    model = start(u)
    model.list_rows = list_layout(u)
    model.symbol_places = symbol_layout(u)
    if clock is not None:
        model.clock = clock
    return u, model


def key_of(u, name):
    item = u.instruments[name]
    return item.slice, item.leg


def ecc_counts(model, memory):
    return tuple(model.counters.bounds(("ecc", memory, kind)) for kind in ("CORRECTED", "UNCORRECTABLE"))


def test_injection_counts_bits_over_the_row():
    guard = Protection(InavModel(start_tables()).counters)
    row = (words.list_entry(1, 0, 7, 0), words.list_entry(1, 0, 7, 1))
    width = words.CODE_WIDTH[LIST]
    guard.arm(3, width - 1, width)
    flips = guard.write(3, row)
    assert flips == {row[0]: {width - 1}, row[1]: {0}}
    assert guard.state(row[0]) == guard.state(row[1]) == "corrected"
    guard.arm(3, width + 9, 2 * width - 1)
    guard.write(3, row)
    assert guard.state(row[0]) == "clean" and guard.state(row[1]) == "uncorrectable"
    guard.arm(3, 2 * width)
    assert guard.write(3, row) == {} and not guard.flips
    guard.arm(2, 3)
    assert guard.write(3, row) == {} and guard.armed, "a write to another table leaves the injection armed"
    guard.refused(2)
    assert guard.armed is None
    assert width == 55


def start_tables():
    u = Universe(seed=30)
    pair(u, 0)
    return u.build_tables()


def test_correctable_list_entry_changes_no_result():
    u, model = protected(31)
    clean_u, clean = protected(31)
    key = key_of(u, "L")
    entry = words.list_entry(key[0], 0, model.list_rows[(*key, 0)], 0)
    model.protection.arm(3, 9)
    model.protection.write(3, (entry, words.list_entry(key[0], 0, entry.address // 2, 1)))
    for universe, target in ((u, model), (clean_u, clean)):
        for records in ([universe.quote("E", P - 200, P + 50)], [universe.quote("L", P, P + 100)],
                        [universe.quote("L", P + 100, P + 200)]):
            target.frame(0, universe.frame(0, records).data)
    assert model.expected_triggers() == clean.expected_triggers() and model.expected_triggers()
    assert model.tables.baskets[0].fields() == clean.tables.baskets[0].fields()
    assert ecc_counts(model, LIST) == ((2, 2), (0, 0)), "each walk that reads the word counts it"
    assert model.protection.corrected_log == entry.log and model.protection.irq_corrected
    assert not model.protection.uncorrectable

    # The patrol writes the word back, and the next round finds nothing
    model.patrol()
    model.patrol()
    assert ecc_counts(model, LIST) == ((3, 3), (0, 0)) and not model.protection.flips


def test_uncorrectable_list_entry_inhibits_until_rebuilt():
    u, model = protected(32)
    key = key_of(u, "L")
    row = model.list_rows[(*key, 0)]
    pair_words = (words.list_entry(key[0], 0, row, 0), words.list_entry(key[0], 0, row, 1))
    model.frame(0, u.frame(0, [u.quote("E", P - 200, P + 50)]).data)
    model.frame(0, u.frame(0, [u.quote("L", P, P + 100)]).data)
    assert model.expected_triggers() == []
    before = model.tables.baskets[0].fields()
    model.protection.arm(3, 4, 9)
    model.protection.write(3, pair_words)
    model.protection.arm(3, 2, 7)
    model.protection.write(3, pair_words)

    # The entry makes no update, and the inhibit blocks what would fire
    model.frame(0, u.frame(0, [u.quote("L", P + 100, P + 200)]).data)
    assert model.tables.baskets[0].fields() == before
    assert model.protection.uncorrectable and model.protection.irq_uncorrectable
    assert model.protection.uncorrectable_log == pair_words[0].log
    model.frame(0, u.frame(0, [u.quote("E", P - 300, P - 10)]).data)
    assert model.expected_triggers() == []
    assert model.counters.bounds(("out", 0, "BLOCKED")) == (1, 1)
    assert ecc_counts(model, LIST) == ((0, 0), (1, 1))

    # Repair, clear, rebuild and recover
    model.protection.write(3, pair_words)
    assert model.clear_ecc_status()
    assert all(basket.rebuilding for basket in model.tables.baskets.values())
    assert not model.protection.uncorrectable_log >> 31
    model.frame(0, u.frame(0, [u.quote("L", P + 110, P + 210)]).data)
    assert model.expected_triggers() == [], "a rebuilding basket never fires"
    model.rebuilt(0)
    model.frame(0, u.frame(0, [u.quote("L", P + 120, P + 220)]).data)
    assert [(t.basket, t.side) for t in model.expected_triggers()] == [(0, 0)]
    assert model.tables.baskets[0].fields() == model.tables.expected_basket(0)
    assert not model.clear_ecc_status(), "a clear while the bit is clear does nothing"


def test_uncorrectable_leg_word_loses_the_record_with_a_gap():
    clock = [100]
    u, model = protected(33, clock=lambda: clock[0])
    key = key_of(u, "L")
    for records in ([u.quote("E", P - 200, P + 50)], [u.quote("L", P - 400, P - 300)]):
        model.frame(0, u.frame(0, records).data)
    fired = len(model.expected_triggers())
    fresh = model.tables.baskets[0].bad_critical
    model.protection.arm(2, 170, 3)
    model.protection.write(2, (words.leg_state(*key),))
    lost = u.halt("L")
    model.frame(0, u.frame(0, [lost]).data)
    leg = model.tables.legs[key]
    assert model.counters.bounds(("slice", key[0], "ECC_DROP")) == (1, 1)
    assert model.counters.bounds(("track", 0, "GAP")) == (1, 1)
    assert model.counters.bounds(("track", 0, "APPLIED")) == (3, 3)
    assert not leg.halted and leg.suspect and not leg.fresh
    assert model.tables.baskets[0].bad_critical == fresh + 1
    assert model.channels[(0, 0)].next_seq == lost.seq + 1 and model.channels[(0, 0)].gap_epoch == 1
    assert model.protection.uncorrectable and ecc_counts(model, LEG_STATE) == ((0, 0), (1, 1))
    clock[0] = 2000
    assert model.inhibit_state() == "held"

    # A quote on another channel meets the inhibit, the next quote of the leg is suspect
    model.frame(0, u.frame(0, [u.quote("F", P - 200, P - 10)]).data)
    model.frame(0, u.frame(0, [u.quote("K", P, P + 100)]).data)
    model.frame(0, u.frame(0, [u.quote("L", P, P + 100)]).data)
    assert model.counters.bounds(("slice", key[0], "ECC_DROP")) == (2, 2), "the word still loses records"
    model.protection.write(2, (words.leg_state(*key),))
    model.frame(0, u.frame(0, [u.quote("L", P, P + 100)]).data)
    assert model.counters.bounds(("slice", key[0], "SUSPECT")) == (1, 1)
    assert model.counters.bounds(("track", 0, "DUPLICATE")) == (0, 0)
    assert len(model.expected_triggers()) == fired
    assert model.counters.bounds(("out", 0, "BLOCKED")) == (1, 1)


def test_correctable_leg_state_is_repaired_by_the_record():
    u, model = protected(34)
    key = key_of(u, "L")
    model.protection.arm(2, 166)
    model.protection.write(2, (words.leg_state(*key),))
    model.protection.arm(1, 5)
    model.protection.write(1, (words.leg_config(*key),))
    model.frame(0, u.frame(0, [u.quote("L", P, P + 100)]).data)
    assert ecc_counts(model, LEG_STATE) == ((1, 1), (0, 0))
    assert ecc_counts(model, LEG_CONFIG) == ((1, 1), (0, 0))
    assert model.protection.corrected_log == words.leg_state(*key).log, "the lower memory code is logged"
    assert set(model.protection.flips) == {words.leg_config(*key)}
    model.scanner_sweep()
    model.scanner_sweep()
    assert ecc_counts(model, LEG_CONFIG) == ((2, 2), (0, 0)) and not model.protection.flips
    assert model.tables.legs[key].bid == P


def test_bad_symbol_place_misses_only_its_own_id():
    u, model = protected(35)
    slice_index, _ = key_of(u, "L")
    place = model.symbol_places[(slice_index, u.instruments["L"].ident)]
    model.protection.arm(0, 80, 84)
    model.protection.write(0, (words.symbol_place(slice_index, *place),))
    model.frame(0, u.frame(0, [u.quote("E", P - 200, P + 50)]).data)
    model.frame(0, u.frame(0, [u.quote("L", P, P + 100)]).data)
    assert model.counters.bounds(("slice", slice_index, "ECC_DROP")) == (1, 1)
    assert model.counters.bounds(("slice", slice_index, "LOOKUP_MISS")) == (0, 0)
    assert model.counters.bounds(("track", 0, "GAP")) == (1, 1)
    assert not model.protection.uncorrectable, "the symbol table never sets ECC_STATUS"
    assert ecc_counts(model, SYMBOL)[1] == (1, 1)
    assert decode_log(model.protection.uncorrectable_log)["address"] == words.symbol_place(slice_index,
                                                                                          *place).address


def test_logs_take_the_lowest_memory_then_slice():
    guard = Protection(InavModel(start_tables()).counters)
    found = [words.leg_config(0, 4), words.leg_state(2, 9), words.leg_state(1, 9)]
    for word in found:
        guard.flips[word] = frozenset({1})
    guard.read(*found)
    assert guard.corrected_log == words.leg_state(1, 9).log
    guard.flips = {word: frozenset({1, 2}) for word in found}
    guard.read(found[0])
    guard.read(found[1])
    assert guard.uncorrectable_log == found[0].log, "the first uncorrectable error is kept"
    assert guard.clear_status() and guard.uncorrectable_log == found[0].log & ~(1 << 31)
    guard.read(found[1])
    assert guard.uncorrectable_log == found[1].log
