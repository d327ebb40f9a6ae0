"""Leg state with fan-out: directed and random tests against the reference model."""

import cocotb
import ecc
from cocotb.triggers import RisingEdge

from slice_env import SliceEnv, Watchdog
from slice_model import (
    ECC_MEM_LEG_CONFIG, ECC_MEM_LEG_STATE, ENTRY_ETF, ENTRY_FX, HOST_WRITE_ALL, LIST_ROWS, UPD_STATUS, UPD_UNDO,
    FRESH_GAIN, FRESH_LOSS, FRESH_SAME, HOST_READ, HOST_REQ, HOST_RSP, HOST_WRITE, LEG_CFG, LEG_WORD, REC_HALT, REC_QUOTE,
    REC_RESUME, REC_SNAPSHOT, REC_TRADE, SLOT_COMMIT, SLOT_FREE, SLOT_KILL, SLOT_SPEC, TBL_LEG_CONFIG,
    TBL_LEG_STATE, TBL_LIST0, TBL_LIST1, WALK_STATUS, WALK_TICK, WALK_UNDO, LegConfig, Lists, Record, Walk,
    expected_baskets, fresh_change, row_word, view_of, walk_updates)

BAND = 200_000
REF = 1_000_000


async def configure(env, legs, lists, references=None, band=BAND, stale_limit=0, venue=0, channel=0):
    """Write the lists, then every leg's configuration and reference."""
    env.lists = lists
    pointers = await env.load_lists()
    for leg in legs:
        row, count = pointers.get(leg, (0, 0))
        cfg = LegConfig(venue=venue, channel=channel, band=band, stale_limit=stale_limit, row0=row,
                        count0=count)
        await env.write_config(leg, cfg)
        reference = REF if references is None else references.get(leg)
        if reference is not None:
            rsp = await env.write_reference(leg, reference)
            assert rsp["error"] == 0
    env.new_bank()
    env.dut._log.info("configured %d legs, %d list rows", len(legs), sum((c + 1) // 2 for _, c in pointers.values()))


def check_baskets(env):
    expected = expected_baskets(env.lists, env.model)
    for basket, want in expected.items():
        got = env.bank.baskets[basket]
        assert got == want, f"basket {basket}: got {got}, want {want}"
    env.dut._log.info("%d baskets match the model", len(expected))


async def check_legs(env, legs):
    for leg in legs:
        got = await env.read_state(leg)
        want = env.model.leg(leg)
        for name in ("bid", "ask", "last", "has_price", "halted", "rejected", "counted_fresh", "gap_epoch"):
            assert got[name] == getattr(want, name), f"leg {leg} {name}: got {got[name]}, want {getattr(want, name)}"
        assert got["ref"] == want.ref and got["ref_valid"] == want.ref_valid, f"leg {leg} reference"
        assert got["in_buffer"] == 0
    env.dut._log.info("%d legs match the model", len(legs))


def walk_matches(got, want):
    return (got["kind"] == want.kind and got["leg"] == want.leg and got["d_bid"] == want.d_bid
            and got["d_ask"] == want.d_ask and got["etf_bid"] == want.etf_bid and got["etf_ask"] == want.etf_ask
            and got["fresh"] == want.fresh)


def check_updates(env, walks, start=0):
    """Every walk's updates leave in list order, entry 2k on port 0 and 2k+1 on port 1."""
    per_port = [[u for u in env.updates[start:] if u["port"] == p] for p in (0, 1)]
    cursor = [0, 0]
    for walk in walks:
        for port, want in walk_updates(walk, env.lists.entries.get(walk.leg, [])):
            got = per_port[port][cursor[port]]
            cursor[port] += 1
            for name, value in want.items():
                assert got[name] == value, f"update of basket {want['basket']} {name}: got {got[name]}, want {value}"
    assert cursor == [len(per_port[0]), len(per_port[1])], "unexpected extra updates"


def quote(leg, bid, ask, **kwargs):
    return Record(leg=leg, rtype=REC_QUOTE, px0=bid, px1=ask, **kwargs)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_tick_latency_and_products(dut):
    """One quote on an idle slice: latency of both units and exact products, short legs included."""
    env = SliceEnv(dut)
    await env.start()
    lists = Lists()
    lists.add(5, 3, 7)
    lists.add(5, 9, -11, critical=1)
    lists.add(5, 12, 2**31 - 1)
    lists.add(5, 14, -2**31)
    lists.add(6, 3, 50_000, kind=ENTRY_ETF)
    lists.add(6, 9, 100, kind=ENTRY_ETF)
    await configure(env, [5, 6], lists)

    record = quote(5, 990_000, 1_010_000)
    _, walk = env.model.commit(record)
    env.first_walk_valid = env.first_upd_valid = None
    env.send(record)
    await env.settle()
    accepted = record.accepted_at
    walk_latency = env.first_walk_valid - accepted
    upd_latency = env.first_upd_valid - env.walks[0]["cycle"]
    dut._log.info("record to walk %d cycles, walk to update %d cycles", walk_latency, upd_latency)
    assert walk_latency <= 3, f"leg state took {walk_latency} cycles"
    assert upd_latency <= 5, f"fan-out took {upd_latency} cycles"
    assert walk_matches(env.walks[0], walk) and walk.fresh == FRESH_GAIN

    walks = [walk]
    for record in (quote(6, 980_000, 1_020_000), quote(5, 995_000, 995_000), quote(5, 1_100_000, 1_100_001)):
        _, walk = env.model.commit(record)
        walks.append(walk)
        env.send(record)
    await env.settle()
    assert len(env.walks) == len(walks)
    for got, want in zip(env.walks, walks):
        assert walk_matches(got, want), f"walk {got} differs from {want}"
    check_updates(env, walks)
    check_baskets(env)
    await check_legs(env, [5, 6])


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_kill_while_next_tick_waits(dut):
    """A killed speculative tick of the ETF leg is undone before the leg's waiting tick walks."""
    env = SliceEnv(dut)
    await env.start()
    lists = Lists()
    for basket in range(6):
        lists.add(8, basket, 1000 + basket, kind=ENTRY_ETF)
        lists.add(9, basket, 3 + basket, critical=1)
    await configure(env, [8, 9], lists)

    base = quote(8, 1_000_000, 1_000_100)
    env.model.commit(base)
    env.send(base)
    await env.settle()

    env.set_slot(1, SLOT_SPEC)
    speculative = quote(8, 1_050_000, 1_050_050, spec=1, slot=1, tag=0x41)
    waiting = quote(8, 990_000, 990_500)
    env.send(speculative)
    env.send(waiting)
    await env.cycles(40)
    assert waiting.accepted_at is None, "a tick of another slot passed a speculative entry"
    state = await env.read_state(8)
    assert state["in_buffer"] == 1 and state["bid"] == 1_000_000, "committed state changed under speculation"

    env.set_slot(1, SLOT_KILL)
    await env.settle()
    kinds = [(w["kind"], w["leg"]) for w in env.walks[1:]]
    assert kinds == [(WALK_TICK, 8), (WALK_UNDO, 8), (WALK_TICK, 8)], f"walk order {kinds}"
    undo = env.walks[2]
    assert undo["d_bid"] == -50_000 and undo["d_ask"] == -49_950
    assert undo["etf_bid"] == 1_000_000 and undo["etf_ask"] == 1_000_100
    assert undo["spec"] == 1 and undo["slot"] == 1 and undo["tag"] == 0x41
    assert waiting.accepted_at >= undo["cycle"] - 1, "the waiting tick was taken before the undo was queued"
    assert env.event_count("UNDO") == 1
    env.set_slot(1, SLOT_FREE)
    env.model.commit(waiting)
    check_baskets(env)
    await check_legs(env, [8, 9])


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_chain_within_frame(dut):
    """Ticks of one frame chain on the speculative value; a killed chain restores prices and reference."""
    env = SliceEnv(dut)
    await env.start()
    lists = Lists()
    lists.add(20, 1, 5)
    lists.add(20, 2, -3, critical=1)
    await configure(env, [20], lists)

    env.set_slot(2, SLOT_SPEC)
    chain = [quote(20, 1_000_000 + 10 * k, 1_000_100 + 10 * k, spec=1, slot=2) for k in range(3)]
    for record in chain:
        env.send(record)
    await env.drain_records()
    await env.cycles(12)
    base = env.model.leg(20)
    for record in chain:
        base, _, walk = env.model.apply(record, base=base)
    ticks = env.walks
    assert [w["d_bid"] for w in ticks] == [1_000_000, 10, 10], f"chained deltas {[w['d_bid'] for w in ticks]}"
    # Only the first walk of a leg under a slot counts toward the bank's per-slot count
    assert [w["slot_first"] for w in ticks] == [1, 0, 0], f"slot counting flags {[w['slot_first'] for w in ticks]}"
    assert len(env.updates) == 6, f"{len(env.updates)} updates for three walks over two entries"
    assert all(u["slot_first"] == (u["basket"] in (1, 2) and k < 2) for k, u in enumerate(env.updates)), \
        "updates must carry the walk's slot counting flag"
    assert (await env.read_state(20))["in_buffer"] == 1
    gaps = [b.accepted_at - a.accepted_at for a, b in zip(chain, chain[1:])]
    dut._log.info("chained records taken %s cycles apart", gaps)
    assert max(gaps) <= 2, "chained records slower than one every two cycles"
    env.set_slot(2, SLOT_COMMIT)
    await env.settle()
    for record in chain:
        env.model.commit(record)
    await check_legs(env, [20])
    env.set_slot(2, SLOT_FREE)

    env.set_slot(3, SLOT_SPEC)
    killed = [quote(20, 1_100_000, 1_100_050, spec=1, slot=3),
              Record(leg=20, rtype=REC_TRADE, px0=1_150_000, px1=100, spec=1, slot=3),
              quote(20, 1_300_000, 1_300_010, spec=1, slot=3)]
    for record in killed:
        env.send(record)
    await env.drain_records()
    await env.cycles(10)
    env.set_slot(3, SLOT_KILL)
    await env.settle()
    undo = env.walks[-1]
    assert undo["kind"] == WALK_UNDO and undo["d_bid"] == 1_000_020 - 1_300_000
    assert undo["slot_first"] == 1, "an undo must remove the leg's count from the slot"
    await check_legs(env, [20])
    env.set_slot(3, SLOT_FREE)
    record = quote(20, 1_150_000, 1_150_000)
    verdict, _ = env.model.commit(record)
    assert verdict is None
    env.send(record)
    await env.settle()
    await check_legs(env, [20])
    check_baskets(env)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_short_legs_across_zero(dut):
    """Short and long legs at the weight limits drive NAV values through zero, exactly."""
    env = SliceEnv(dut)
    await env.start()
    lists = Lists()
    lists.add(30, 40, -2**31, critical=1)
    lists.add(30, 41, 2**31 - 1)
    lists.add(31, 40, 2**31 - 1)
    lists.add(31, 41, -2**31 + 1)
    await configure(env, [30, 31], lists, references={30: 0, 31: 0}, band=2**32 - 1)
    prices = [(-2**31 + 1, -2**31 + 2), (-5, -3), (3, 5), (2**31 - 2, 2**31 - 1), (-1, 1), (7, 7)]
    walks = []
    for k, (bid, ask) in enumerate(prices):
        for leg in (30, 31):
            record = quote(leg, bid if leg == 30 else -ask, ask if leg == 30 else -bid)
            verdict, walk = env.model.commit(record)
            assert verdict is None
            walks.append(walk)
            env.send(record)
        await env.settle()
        nav = [env.bank.baskets[b].nav_bid for b in (40, 41)]
        dut._log.info("step %d NAV bid %s", k, nav)
        check_baskets(env)
    check_updates(env, walks)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_outlier_first_tick(dut):
    """The first tick after the open is an outlier against the host-loaded reference, then the filter cases."""
    env = SliceEnv(dut)
    await env.start()
    lists = Lists()
    lists.add(50, 7, 10, critical=1)
    lists.add(51, 7, 20)
    await configure(env, [50, 51], lists, references={50: REF}, band=50_000)

    cases = [
        (quote(50, 5_000_000, 5_000_100), "BAND", None),
        (quote(50, 1_000_100, 1_000_200), None, FRESH_GAIN),
        (Record(leg=50, rtype=REC_TRADE, px0=3_000_000, px1=5), "BAND", FRESH_LOSS),
        (quote(50, 1_000_000, 999_999), "CROSSED", None),
        (quote(50, 0, 1_000_000), "ZERO", None),
        (quote(50, 1_000_000, 1_000_000), None, FRESH_GAIN),
        (Record(leg=50, rtype=REC_TRADE, px0=1_040_000, px1=5), None, None),
        (quote(50, 1_085_000, 1_085_000), None, None),
        (quote(50, 1_000_000, 1_000_000, channel=3), "CHANNEL", None),
        (Record(leg=50, rtype=REC_HALT), None, FRESH_LOSS),
        (Record(leg=50, rtype=REC_RESUME), None, FRESH_GAIN),
        (quote(51, 1_000_000, 1_000_000), "NO_REFERENCE", None),
    ]
    counts = {}
    for record, verdict, fresh in cases:
        before = len(env.walks)
        got_verdict, walk = env.model.commit(record)
        assert got_verdict == verdict
        if verdict:
            counts[verdict] = counts.get(verdict, 0) + 1
        env.send(record)
        await env.settle()
        if fresh is None and (walk is None or walk.fresh == FRESH_SAME):
            assert len(env.walks) == before + (walk is not None)
        else:
            assert env.walks[-1]["fresh"] == fresh, f"{record} gave {env.walks[-1]}"
        if walk is not None:
            assert walk_matches(env.walks[-1], walk)
        if fresh == FRESH_LOSS:
            assert env.inhibits and env.inhibits[-1][0] >= env.walks[-1]["cycle"] - 3
    for name, count in counts.items():
        assert env.event_count(name) == count, f"{name} counted {env.event_count(name)}"

    env.set_slot(5, SLOT_KILL)
    env.send(quote(50, 1_000_000, 1_000_000, spec=1, slot=5))
    await env.settle()
    assert env.event_count("KILLED") == 1
    check_baskets(env)
    await check_legs(env, [50, 51])


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_suspect_and_snapshots(dut):
    """A gap makes legs suspect; an older snapshot leaves them suspect, a halted one keeps them unfresh."""
    env = SliceEnv(dut)
    await env.start()
    lists = Lists()
    # Place the legs ahead of the scanner, which moves on while the lists are swept
    base = dut.u_leg.u_scanner.scan_leg.value.to_unsigned()
    legs = [base + 60, base + 61, base + 62]
    first, second, third = legs
    for leg in legs:
        lists.add(leg, 30 + leg - first, 9, critical=1)
    await configure(env, legs, lists, venue=1, channel=5)
    for leg in legs:
        record = quote(leg, REF, REF + 10, venue=1, channel=5)
        env.model.commit(record)
        env.send(record)
    await env.settle()

    # Hold the third leg in the speculation buffer across the sweep
    env.set_slot(6, SLOT_SPEC)
    env.send(quote(third, REF + 20, REF + 30, venue=1, channel=5, spec=1, slot=6))
    await env.drain_records()
    env.model.channel_epoch[(1, 5)] = 1
    await env.pulse_gap(1, 5, 1)
    dut.sweep_token.value = 1
    dut.gap_sweep.value = 1
    start = env.cycle
    limit = 2560 * 16 + 2000
    while dut.u_leg.u_scanner.scan_leg.value.to_unsigned() <= third:
        await RisingEdge(dut.clk)
    await env.cycles(64)
    assert dut.sweep_done.value == 0 or dut.sweep_done_token.value != 1
    losses = [w for w in env.walks if w["kind"] == WALK_STATUS and w["fresh"] == FRESH_LOSS]
    assert sorted(w["leg"] for w in losses) == [first, second], f"status walks {losses}"
    assert env.inhibits, "loss of freshness raised no inhibit"
    dut._log.info("scanner passed the legs %d cycles into the sweep", env.cycle - start)

    while dut.u_leg.u_scanner.remaining_q.value.to_unsigned() != 0:
        await env.cycles(100)
        assert env.cycle - start < limit, "sweep did not reach its last leg"
    await env.cycles(40)
    assert not (dut.sweep_done.value == 1 and dut.sweep_done_token.value == 1), \
        "sweep finished with a skipped leg still in the buffer"
    env.set_slot(6, SLOT_COMMIT)
    for _ in range(200):
        await RisingEdge(dut.clk)
        if dut.sweep_done.value == 1 and dut.sweep_done_token.value == 1:
            break
    else:
        raise Watchdog("sweep did not finish")
    dut._log.info("sweep done %d cycles after the gap", env.cycle - start)
    dut.gap_sweep.value = 0
    await env.settle()
    env.model.commit(quote(third, REF + 20, REF + 30, venue=1, channel=5, spec=1, slot=6))
    env.set_slot(6, SLOT_FREE)

    cases = [
        (quote(first, REF, REF, venue=1, channel=5, stamp=1), "SUSPECT"),
        (Record(leg=first, rtype=REC_SNAPSHOT, px0=REF, px1=REF + 5, venue=1, channel=5, stamp=0), None),
        (Record(leg=second, rtype=REC_SNAPSHOT, px0=REF, px1=REF + 5, flags=1, venue=1, channel=5, stamp=1), None),
        (Record(leg=second, rtype=REC_RESUME, venue=1, channel=5, stamp=1), None),
        (quote(second, REF + 1, REF + 6, venue=1, channel=5, stamp=1), None),
    ]
    for record, verdict in cases:
        got, _ = env.model.commit(record)
        assert got == verdict
        env.send(record)
    await env.settle()
    assert env.event_count("SUSPECT") == 1
    state = await env.read_state(first)
    assert state["gap_epoch"] == 0 and state["counted_fresh"] == 0, "an older snapshot cleared the suspect state"
    state = await env.read_state(second)
    assert state["gap_epoch"] == 1 and state["counted_fresh"] == 1 and state["halted"] == 0
    check_baskets(env)
    await check_legs(env, legs)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_scanner_stale(dut):
    """The scanner marks a leg stale past its limit and a later quote makes it fresh again."""
    env = SliceEnv(dut)
    await env.start(prescale=0)
    # Place the legs ahead of the scanner, which moves on while the lists are swept
    base = dut.u_leg.u_scanner.scan_leg.value.to_unsigned()
    stale, fresh = base + 40, base + 41
    lists = Lists()
    lists.add(stale, 100, 4, critical=1)
    lists.add(fresh, 100, 6)
    await configure(env, [stale, fresh], lists)
    await env.host("leg", HOST_WRITE, TBL_LEG_CONFIG, stale,
                   LegConfig(band=BAND, stale_limit=200, row0=0, count0=1).word())
    env.model.cfg[stale].stale_limit = 200
    for leg in (stale, fresh):
        env.send(quote(leg, REF, REF))
    await env.settle()
    assert dut.u_leg.u_scanner.scan_leg.value.to_unsigned() < stale, "setup too slow for the scanner"
    while dut.u_leg.u_scanner.scan_leg.value.to_unsigned() <= fresh:
        await RisingEdge(dut.clk)
    await env.settle()
    status = [w for w in env.walks if w["kind"] == WALK_STATUS]
    assert [(w["leg"], w["fresh"]) for w in status] == [(stale, FRESH_LOSS)], f"status walks {status}"
    assert env.event_count("STALE") == 1
    assert (await env.read_state(stale))["stale"] == 1
    assert (await env.read_state(fresh))["stale"] == 0
    env.send(quote(stale, REF + 1, REF + 1))
    await env.settle()
    assert env.walks[-1]["fresh"] == FRESH_GAIN
    assert env.bank.baskets[100].bad_critical == 0 and env.bank.baskets[100].coverage == 10


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_kill_after_scanner_skip(dut):
    """The scanner steps over a leg held in the speculation buffer, then the frame is killed and undone."""
    env = SliceEnv(dut)
    await env.start()
    lists = Lists()
    # Place the legs ahead of the scanner, which moves on while the lists are swept
    base = dut.u_leg.u_scanner.scan_leg.value.to_unsigned()
    leg, etf_leg = base + 120, base + 121
    lists.add(leg, 3, 17, critical=1)
    lists.add(leg, 4, -9)
    lists.add(etf_leg, 3, 5)
    lists.add(etf_leg, 4, 1000, kind=ENTRY_ETF)
    await configure(env, [leg, etf_leg], lists)

    # Commit a base price on both legs
    for index in (leg, etf_leg):
        record = quote(index, REF, REF + 100)
        env.model.commit(record)
        env.send(record)
    await env.settle()
    scanner = dut.u_leg.u_scanner
    position = scanner.scan_leg.value.to_unsigned()
    dut._log.info("scanner at leg %d after setup", position)
    assert position < leg - 8, "setup too slow for the scanner"

    # Hold a quote and a halt of the leg under slot 2
    env.set_slot(2, SLOT_SPEC)
    chain = [quote(leg, REF + 4_000, REF + 4_300, spec=1, slot=2, tag=0x52),
             Record(leg=leg, rtype=REC_HALT, spec=1, slot=2, tag=0x52)]
    committed = env.model.leg(leg).copy()
    buffered = committed
    ticks = []
    start = len(env.updates)
    for record in chain:
        buffered, verdict, walk = env.model.apply(record, base=buffered)
        assert verdict is None and walk is not None
        ticks.append(walk)
        env.send(record)
    await env.drain_records()
    await env.cycles(8)
    assert len(env.walks) == 4 and all(walk_matches(got, want) for got, want in zip(env.walks[2:], ticks)), \
        f"speculative walks {env.walks[2:]}, want {ticks}"

    # Wait for the scanner to step over the buffered leg
    skipped = None
    for _ in range((leg - base) * 16 + 400):
        await RisingEdge(dut.clk)
        if scanner.scan_leg.value.to_unsigned() == leg and dut.u_leg.scan_advance.value == 1:
            skipped = dut.u_leg.scan_hit.value == 1
            break
    else:
        raise Watchdog("scanner did not reach the leg")
    assert skipped, "the scanner visited a leg held in the speculation buffer"
    await env.cycles(32)
    assert scanner.scan_leg.value.to_unsigned() > leg
    state = await env.read_state(leg)
    assert state["in_buffer"] == 1 and state["bid"] == committed.bid, "committed state changed under speculation"
    dut._log.info("scanner stepped over leg %d, now at leg %d", leg, scanner.scan_leg.value.to_unsigned())

    # Kill the frame and check the undo against the model
    before = len(env.walks)
    env.set_slot(2, SLOT_KILL)
    await env.settle()
    undo = Walk(WALK_UNDO, leg, committed.bid - buffered.bid, committed.ask - buffered.ask, committed.bid,
                committed.ask, fresh_change(buffered.counted_fresh, committed.counted_fresh))
    got = env.walks[before:]
    assert len(got) == 1 and walk_matches(got[0], undo), f"undo walks {got}, want {undo}"
    assert (got[0]["spec"], got[0]["slot"], got[0]["tag"]) == (1, 2, 0x52)
    dut._log.info("undo d_bid %d d_ask %d fresh %d", got[0]["d_bid"], got[0]["d_ask"], got[0]["fresh"])
    assert env.event_count("UNDO") == 1
    env.set_slot(2, SLOT_FREE)
    check_updates(env, ticks + [undo], start=start)
    check_baskets(env)
    await check_legs(env, [leg, etf_leg])


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_hot_leg_rate(dut):
    """A leg in all 1,024 baskets issues its updates two a cycle."""
    env = SliceEnv(dut)
    await env.start()
    lists = Lists()
    for basket in range(1024):
        lists.add(70, basket, basket - 300, critical=basket % 3 == 0)
    await configure(env, [70], lists)
    record = quote(70, REF, REF + 5)
    _, walk = env.model.commit(record)
    env.send(record)
    await env.settle()
    first = min(u["cycle"] for u in env.updates)
    last = max(u["cycle"] for u in env.updates)
    total = last - record.accepted_at
    dut._log.info("1,024 updates: first to last %d cycles, record to last %d cycles", last - first, total)
    assert len(env.updates) == 1024
    assert last - first <= 511, f"walk took {last - first} cycles after its first update"
    assert total <= 512 + 8
    check_updates(env, [walk])
    check_baskets(env)


async def random_traffic(env, seed, records, legs, kill_rate=0.3, slow_ready=True):
    """Random records in frames on speculation slots, resolved at random times."""
    rng = env.rng
    frames = []
    free = list(range(8))
    open_frames = {}
    resolutions = []
    kinds = [REC_QUOTE] * 6 + [REC_TRADE, REC_HALT, REC_RESUME, REC_SNAPSHOT]
    if slow_ready:
        env.ready_probability = [0.6, 0.8]

    def make(leg, spec, slot):
        kind = rng.choice(kinds)
        mid = REF + rng.randint(-BAND - 20_000, BAND + 20_000)
        spread = rng.choice([0, 1, 50, 300, -10])
        if rng.random() < 0.03:
            mid = 0
        return Record(leg=leg, rtype=kind, px0=mid, px1=mid + spread if kind != REC_TRADE else 100,
                      flags=rng.random() < 0.2, spec=spec, slot=slot, tag=rng.randrange(256),
                      epoch=rng.randrange(4))

    def releasable(slot):
        # A record taken in the last few cycles may not show in the stages read here yet
        frame = open_frames[slot]
        if not all(r.accepted_at is not None and env.cycle > r.accepted_at + 3 for r in frame["records"]):
            return False
        leg = env.dut.u_leg
        valid = leg.u_buffer.valid_q.value.to_unsigned()
        text = str(leg.u_buffer.slot_q.value)
        slots = int("".join(c if c in "01" else "0" for c in text), 2)
        for i in range(16):
            if valid >> i & 1 and (slots >> (3 * i)) & 7 == slot:
                return False
        for stage in ("read", "write"):
            if getattr(leg.u_pipe, f"{stage}_valid").value == 1:
                order = getattr(leg, f"{stage}_op").value.to_unsigned() & 0x3FFF
                if order >> 13 & 1 and (order >> 10) & 7 == slot:
                    return False
        return True

    sent = 0
    while sent < records:
        await RisingEdge(env.dut.clk)
        for item in list(resolutions):
            frame, when = item
            if env.cycle >= when:
                env.set_slot(frame["slot"], SLOT_KILL if frame["kill"] else SLOT_COMMIT)
                frame["resolved"] = True
                resolutions.remove(item)
        for slot, frame in list(open_frames.items()):
            if frame["resolved"] and releasable(slot):
                env.set_slot(slot, SLOT_FREE)
                free.append(slot)
                del open_frames[slot]
        if len(env.records) > 6:
            continue
        if rng.random() < 0.05:
            env.stall_until = env.cycle + rng.randint(5, 60)
        spec = rng.random() < 0.7
        if spec and not free:
            continue
        slot = free.pop(rng.randrange(len(free))) if spec else 0
        frame = dict(slot=slot, spec=spec, kill=spec and rng.random() < kill_rate, resolved=not spec,
                     records=[])
        for _ in range(rng.randint(1, 4)):
            leg = rng.choice(legs) if rng.random() < 0.7 else rng.choice(legs[:3])
            record = make(leg, int(spec), slot)
            frame["records"].append(record)
            env.send(record)
            sent += 1
        frames.append(frame)
        if spec:
            env.set_slot(slot, SLOT_SPEC)
            open_frames[slot] = frame
            resolutions.append((frame, env.cycle + rng.randint(2, 150)))
    while resolutions or open_frames:
        await RisingEdge(env.dut.clk)
        for item in list(resolutions):
            frame, when = item
            if env.cycle >= when:
                env.set_slot(frame["slot"], SLOT_KILL if frame["kill"] else SLOT_COMMIT)
                frame["resolved"] = True
                resolutions.remove(item)
        for slot, frame in list(open_frames.items()):
            if frame["resolved"] and releasable(slot):
                env.set_slot(slot, SLOT_FREE)
                del open_frames[slot]
    env.ready_probability = [1.0, 1.0]
    await env.settle()
    for frame in frames:
        if not frame["kill"]:
            for record in frame["records"]:
                env.model.commit(record)
    return frames


async def random_setup(env, seed):
    rng = env.rng
    lists = Lists()
    legs = sorted(rng.sample(range(2560), 24))
    for etf, leg in enumerate(legs[:2]):
        for basket in range(etf * 32, etf * 32 + 32):
            lists.add(leg, basket, rng.randint(1, 50_000), kind=ENTRY_ETF)
    for leg in legs[2:]:
        for basket in rng.sample(range(64), rng.randint(1, 12)):
            weight = rng.choice([rng.randint(-5000, 5000), rng.randint(-2**31, 2**31 - 1)])
            lists.add(leg, basket, weight, critical=rng.random() < 0.2)
    references = {leg: REF for leg in legs if leg != legs[-1]}
    await configure(env, legs, lists, references=references)
    return legs


async def run_random(dut, seed, records):
    env = SliceEnv(dut, seed=seed)
    await env.start()
    legs = await random_setup(env, seed)
    frames = await random_traffic(env, seed, records, legs)
    killed = sum(1 for f in frames if f["kill"])
    dut._log.info("seed %d: %d records (checksum %d) in %d frames, %d killed, %d walks, %d updates, %d undo walks",
                  seed, records, sum(r.px0 for f in frames for r in f["records"]) % 100003, len(frames), killed, len(env.walks), len(env.updates),
                  env.event_count("UNDO"))
    expected = sum(len(env.lists.entries.get(w["leg"], [])) for w in env.walks)
    assert len(env.updates) == expected, f"{len(env.updates)} updates for walks over {expected} entries"
    check_baskets(env)
    await check_legs(env, legs)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_random_kills_seed1(dut):
    """Random records with kills and backpressure, checked against the model (seed 1)."""
    await run_random(dut, 1, 600)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_random_kills_seed3(dut):
    """Random records with kills and backpressure, checked against the model (seed 3)."""
    await run_random(dut, 3, 600)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_reset_mid_traffic(dut):
    """Reset under traffic, then a host command and a record offered in the first cycle after reset."""
    env = SliceEnv(dut, seed=7)
    await env.start()
    legs = await random_setup(env, 7)
    task = cocotb.start_soon(random_traffic(env, 7, 200, legs))
    await env.cycles(300)
    task.cancel()
    env.records.clear()
    dut.rst_n.value = 0
    await env.cycles(3)
    for slot in range(8):
        env.set_slot(slot, SLOT_FREE)
    dut.rst_n.value = 1
    dut.rec_data.value = quote(legs[3], REF, REF).word()
    dut.rec_valid.value = 1
    dut.leg_req.value = HOST_REQ.pack(op=HOST_READ, table=TBL_LEG_CONFIG, addr=legs[3])
    dut.leg_req_valid.value = 1
    waited = 0
    while True:
        await RisingEdge(dut.clk)
        if dut.leg_req_ready.value == 1:
            break
        assert dut.rec_ready.value == 0, "record taken during the init sweep"
        waited += 1
        assert waited < 4000
    assert dut.leg_init_done.value == 1
    dut.leg_req_valid.value = 0
    dut.rec_valid.value = 0
    dut._log.info("first host command taken %d cycles after reset", waited)
    while dut.leg_rsp_valid.value == 0:
        await RisingEdge(dut.clk)
    rsp = HOST_RSP.unpack(dut.leg_rsp.value.to_unsigned())
    assert rsp["error"] == 0 and rsp["rdata"] == 0, "configuration survived the init sweep"
    await env.cycles(10)
    await env.wait_init()

    env.walks.clear()
    env.updates.clear()
    env.model = type(env.model)()
    env.lists = Lists()
    env.rng.seed(8)
    legs = await random_setup(env, 8)
    await random_traffic(env, 8, 150, legs)
    check_baskets(env)
    await check_legs(env, legs)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_host_windows(dut):
    """Table reads and writes, refused commands, the scrubber view and a weight swap filter."""
    env = SliceEnv(dut)
    await env.start()
    cfg = LegConfig(venue=1, channel=9, band=1234, stale_limit=77, row0=5, count0=3, row1=9, count1=2)
    await env.write_config(2559, cfg)
    rsp = await env.host("leg", HOST_READ, TBL_LEG_CONFIG, 2559)
    assert LEG_CFG.unpack(rsp["rdata"]) == LEG_CFG.unpack(cfg.word())
    word = LEG_WORD.pack(bid=5, ask=6, last=7, ref=8, ref_valid=1, has_price=1, gap_epoch=3)
    rsp = await env.host("leg", HOST_WRITE, TBL_LEG_STATE, 2559, word | (1 << 191))
    assert rsp["error"] == 0
    state = await env.read_state(2559)
    assert (state["bid"], state["ask"], state["last"], state["ref"], state["gap_epoch"]) == (5, 6, 7, 8, 3)
    for table, addr in ((TBL_LEG_CONFIG, 2560), (TBL_LIST0, 0), (TBL_LEG_STATE, 4000)):
        rsp = await env.host("leg", HOST_READ, table, addr)
        assert rsp["error"] == 1
    shadow = dut.shadow_built.value == 1
    rsp = await env.host("fan", HOST_WRITE, TBL_LIST1, LIST_ROWS - 1, 0x123456789)
    assert rsp["error"] == int(not shadow)
    rsp = await env.host("fan", HOST_READ, TBL_LIST1, LIST_ROWS - 1)
    assert rsp["error"] == int(not shadow) and rsp["rdata"] == (0x123456789 if shadow else 0)
    rsp = await env.host("fan", HOST_READ, TBL_LIST0, LIST_ROWS)
    assert rsp["error"] == 1

    # Write to a leg in the speculation buffer is refused
    lists = Lists()
    lists.add(10, 4, 3)
    lists.add(10, 5, 4)
    await configure(env, [10], lists)
    env.set_slot(4, SLOT_SPEC)
    record = quote(10, REF, REF + 1, spec=1, slot=4)
    buffered, _, _ = env.model.apply(record)
    env.send(record)
    await env.drain_records()
    await env.cycles(6)
    rsp = await env.write_reference(10, REF + 5)
    assert rsp["error"] == 1
    view = await env.scrub_read(10)
    assert view == dict(ecc_bad=0, bid=buffered.bid, ask=buffered.ask, counted_fresh=buffered.counted_fresh,
                        speculative=1, slot=4), f"view of a buffered leg {view}"
    env.set_slot(4, SLOT_COMMIT)
    await env.settle()
    view = await env.scrub_read(10)
    assert view == dict(ecc_bad=0, bid=REF, ask=REF + 1, counted_fresh=1, speculative=0, slot=0)
    env.set_slot(4, SLOT_FREE)
    env.model.leg(10).ref = REF

    if not shadow:
        dut._log.info("build without shadow lists: weight set 1 refused, no swap to check")
        return

    # During a swap keep list 0 entries of baskets on set 0 and list 1 entries of baskets on set 1
    await env.host("fan", HOST_WRITE, TBL_LIST1, 100, row_word(dict(basket=4, weight=30), dict(basket=5, weight=40)))
    await env.host("leg", HOST_WRITE, TBL_LEG_CONFIG, 10,
                   LegConfig(band=BAND, row0=0, count0=2, row1=100, count1=2).word())
    dut.set_sel.value = 1 << 5
    dut.swap_active.value = 1
    env.updates.clear()
    env.send(quote(10, REF + 10, REF + 11))
    await env.settle()
    got = sorted((u["basket"], u["prod_bid"]) for u in env.updates)
    assert got == [(4, 3 * 10), (5, 40 * 10)], f"swap walk gave {got}"
    assert [u["port"] for u in sorted(env.updates, key=lambda u: u["basket"])] == [0, 1]


def walk_marks(walks):
    return [(w["kind"], w["leg"], w["mark"], w["mark_pass"]) for w in walks]


class MarkedTraffic:
    """Sends records one at a time and notes each expected walk with the mark the model gives it."""

    def __init__(self, env):
        self.env = env
        self.expected = []
        self.price = REF

    def formed(self, kind, leg):
        self.expected.append((kind, leg) + self.env.scrub.mark(leg))

    def quote(self, leg, **kwargs):
        self.price += 100
        return quote(leg, self.price, self.price + 10, **kwargs)

    async def tick(self, leg, settle=True):
        record = self.quote(leg)
        _, walk = self.env.model.commit(record)
        assert walk is not None
        self.formed(WALK_TICK, leg)
        self.env.send(record)
        if settle:
            await self.env.settle()
        return record

    async def spec_tick(self, leg, slot):
        record = self.quote(leg, spec=1, slot=slot)
        state, _, walk = self.env.model.apply(record)
        assert walk is not None
        self.formed(WALK_TICK, leg)
        self.env.send(record)
        await self.env.drain_records()
        await self.env.cycles(8)
        return state

    async def fill_queue(self, leg, count):
        """Hold the updates and queue ticks until the walk queue holds count requests."""
        env = self.env
        env.stall_until = env.cycle + 100_000
        for _ in range(40):
            if env.dut.u_leg.u_walks.count_q.value.to_unsigned() >= count:
                return
            record = await self.tick(leg, settle=False)
            while record.accepted_at is None:
                await RisingEdge(env.dut.clk)
            await env.cycles(4)
        raise Watchdog("walk queue did not fill")

    def check(self):
        got = walk_marks(self.env.walks)
        assert got == self.expected, f"walks and marks {got}, want {self.expected}"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_scrub_read_newest(dut):
    """Scrub reads return committed values, the buffered values with their slot, and bypassed results."""
    env = SliceEnv(dut)
    await env.start()
    lists = Lists()
    lists.add(12, 1, 5)
    lists.add(12, 2, -7, critical=1)
    lists.add(13, 1, 9)
    await configure(env, [12, 13], lists)
    record = quote(12, REF, REF + 10)
    env.model.commit(record)
    env.send(record)
    await env.settle()
    view = await env.scrub_read(12)
    assert view == view_of(env.model.leg(12)), f"committed view {view}"

    # Chain two records under slot 3 and read the buffered values
    env.set_slot(3, SLOT_SPEC)
    chain = [quote(12, REF + 100 * k, REF + 100 * k + 5, spec=1, slot=3) for k in (1, 2)]
    buffered = env.model.leg(12)
    for record in chain:
        buffered, _, _ = env.model.apply(record, base=buffered)
        env.send(record)
    await env.drain_records()
    await env.cycles(8)
    view = await env.scrub_read(12)
    assert view == view_of(buffered, slot=3), f"buffered view {view}"
    view = await env.scrub_read(13)
    assert view == view_of(env.model.leg(13)), f"view of an untouched leg {view}"

    # Offer a chained record and the read together: the record goes first and the read takes its result
    record = quote(12, REF + 300, REF + 305, spec=1, slot=3)
    chain.append(record)
    buffered, _, _ = env.model.apply(record, base=buffered)
    env.send(record)
    view = await env.scrub_read(12, align=True)
    assert view == view_of(buffered, slot=3), f"view behind a chained record {view}"
    await env.cycles(8)

    # Commit with the read offered in the same cycle: the commit goes first
    env.set_slot(3, SLOT_COMMIT)
    for record in chain:
        env.model.commit(record)
    view = await env.scrub_read(12, align=True)
    assert view == view_of(env.model.leg(12)), f"view behind a commit {view}"
    await env.settle()
    env.set_slot(3, SLOT_FREE)

    # A speculative record of a fresh leg, read as it allocates its entry
    env.set_slot(5, SLOT_SPEC)
    record = quote(13, REF + 50, REF + 60, spec=1, slot=5)
    buffered, _, _ = env.model.apply(record)
    env.send(record)
    view = await env.scrub_read(13, align=True)
    assert view == view_of(buffered, slot=5), f"view of an allocating record {view}"
    env.set_slot(5, SLOT_KILL)
    await env.settle()
    env.set_slot(5, SLOT_FREE)
    view = await env.scrub_read(13)
    assert view == view_of(env.model.leg(13)), f"view after the undo {view}"
    view = await env.scrub_read(2560)
    assert view == dict(ecc_bad=0, bid=0, ask=0, counted_fresh=0, speculative=0, slot=0), f"view of a leg out of range {view}"
    check_baskets(env)
    await check_legs(env, [12, 13])


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_scrub_read_not_held(dut):
    """A read passes a record stalled behind another slot's entry, and a record stream lets it through."""
    env = SliceEnv(dut)
    await env.start()
    lists = Lists()
    lists.add(8, 0, 1000, kind=ENTRY_ETF)
    lists.add(9, 0, 3)
    await configure(env, [8, 9], lists)
    for leg in (8, 9):
        record = quote(leg, REF, REF + 100)
        env.model.commit(record)
        env.send(record)
    await env.settle()

    env.set_slot(1, SLOT_SPEC)
    speculative = quote(8, REF + 500, REF + 550, spec=1, slot=1)
    buffered, _, _ = env.model.apply(speculative)
    waiting = quote(8, REF - 10, REF + 20)
    env.send(speculative)
    env.send(waiting)
    await env.cycles(30)
    assert waiting.accepted_at is None, "a tick of another slot passed a speculative entry"
    view = await env.scrub_read(8)
    dut._log.info("read of the buffered leg waited %d cycles beside a stalled record", env.read_waited)
    assert view == view_of(buffered, slot=1), f"buffered view {view}"
    view = await env.scrub_read(9)
    assert view == view_of(env.model.leg(9)), f"view of another leg {view}"
    assert waiting.accepted_at is None, "the stalled record moved before the slot had a verdict"

    env.set_slot(1, SLOT_KILL)
    await env.settle()
    env.set_slot(1, SLOT_FREE)
    env.model.commit(waiting)

    # Keep a record in every issue slot; the read is forced after waiting 15 cycles
    stream = [quote(9, REF + 7, REF + 107) for _ in range(80)]
    env.model.commit(stream[0])
    for record in stream:
        env.send(record)
    await env.cycles(10)
    view = await env.scrub_read(8)
    behind = len(env.records)
    dut._log.info("read waited %d cycles in a record stream, %d records still queued", env.read_waited, behind)
    assert behind > 0, "the record stream ended before the read was taken"
    assert env.read_waited <= 17, f"read waited {env.read_waited} cycles"
    assert view == view_of(env.model.leg(8)), f"view in a record stream {view}"
    await env.settle()
    check_baskets(env)
    await check_legs(env, [8, 9])


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_scrub_marks_ticks(dut):
    """Ticks are marked when formed after a read at or above their leg, and the cursor clears per pass."""
    env = SliceEnv(dut)
    await env.start()
    lists = Lists()
    legs = [100, 101, 102, 103]
    for leg in legs:
        lists.add(leg, leg - 100, 3 + leg)
    await configure(env, legs, lists)
    traffic = MarkedTraffic(env)
    for leg in legs:
        await traffic.tick(leg)

    await env.open_pass(5)
    await traffic.tick(101)
    view = await env.scrub_read(101)
    assert view == view_of(env.model.leg(101))
    for leg in (100, 101, 102):
        await traffic.tick(leg)
    await env.scrub_read(102)
    await traffic.tick(102)

    # A tick offered with the read of its leg issues first and stays unmarked
    record = traffic.quote(103)
    env.model.commit(record)
    traffic.formed(WALK_TICK, 103)
    env.send(record)
    view = await env.scrub_read(103, align=True)
    assert view == view_of(env.model.leg(103)), f"view beside a tick {view}"
    await env.settle()
    await traffic.tick(103)

    # A new pass number clears the cursor
    await env.open_pass(6)
    await traffic.tick(101)
    await env.scrub_read(100)
    await traffic.tick(101)
    await traffic.tick(100)
    await env.close_pass()
    await traffic.tick(100)
    await env.open_pass(6)
    await traffic.tick(100)
    await env.close_pass()
    traffic.check()
    check_baskets(env)
    await check_legs(env, legs)


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_scrub_marks_undo(dut):
    """A kill's undo walk is marked when formed after the read, whether the read comes before the kill,
    between the kill and the undo, or after the undo is queued."""
    env = SliceEnv(dut)
    await env.start()
    lists = Lists()
    legs = [100, 101, 102, 103]
    for leg in legs[:3]:
        lists.add(leg, leg - 100, 3 + leg, critical=1)
    for basket in range(8, 48):
        lists.add(103, basket, 11)
    await configure(env, legs, lists)
    traffic = MarkedTraffic(env)
    for leg in legs:
        await traffic.tick(leg)

    # Read before the kill: the read sees the buffered price and the undo is marked
    await env.open_pass(7)
    env.set_slot(1, SLOT_SPEC)
    buffered = await traffic.spec_tick(100, 1)
    view = await env.scrub_read(100)
    assert view == view_of(buffered, slot=1), f"view before the kill {view}"
    env.set_slot(1, SLOT_KILL)
    traffic.formed(WALK_UNDO, 100)
    await env.settle()
    env.set_slot(1, SLOT_FREE)

    # Read between the kill and the undo: a full walk queue holds the undo, not the read
    await env.open_pass(8)
    env.set_slot(2, SLOT_SPEC)
    buffered = await traffic.spec_tick(101, 2)
    await traffic.fill_queue(103, 4)
    env.set_slot(2, SLOT_KILL)
    await env.cycles(12)
    assert dut.u_leg.u_buffer.resolving_q.value.to_unsigned() == 0, "the undo issued without walk queue room"
    view = await env.scrub_read(101)
    dut._log.info("read between kill and undo waited %d cycles", env.read_waited)
    assert view == view_of(buffered, slot=2), f"view between kill and undo {view}"
    traffic.formed(WALK_UNDO, 101)
    env.stall_until = 0
    await env.settle()
    env.set_slot(2, SLOT_FREE)

    # Read while the queued undo waits to be taken: the read sees the committed price, the undo is unmarked
    await env.open_pass(9)
    env.set_slot(3, SLOT_SPEC)
    await traffic.spec_tick(102, 3)
    await traffic.fill_queue(103, 3)
    env.set_slot(3, SLOT_KILL)
    traffic.formed(WALK_UNDO, 102)
    for _ in range(40):
        await RisingEdge(dut.clk)
        if dut.u_leg.u_buffer.pending_q.value.to_unsigned() != 0:
            break
    else:
        raise Watchdog("undo not queued")
    view = await env.scrub_read(102)
    assert dut.u_leg.u_buffer.pending_q.value.to_unsigned() != 0, "the undo left before the read"
    assert view == view_of(env.model.leg(102)), f"view with the undo queued {view}"
    env.stall_until = 0
    await env.settle()
    env.set_slot(3, SLOT_FREE)

    # Kill offered with the read: the undo goes first and stays unmarked
    await env.open_pass(10)
    env.set_slot(4, SLOT_SPEC)
    await traffic.spec_tick(100, 4)
    env.set_slot(4, SLOT_KILL)
    traffic.formed(WALK_UNDO, 100)
    view = await env.scrub_read(100, align=True)
    assert view == view_of(env.model.leg(100)), f"view behind the undo {view}"
    await env.settle()
    env.set_slot(4, SLOT_FREE)
    await traffic.tick(100)
    await env.close_pass()
    traffic.check()
    assert env.event_count("UNDO") == 4
    check_baskets(env)
    await check_legs(env, legs)


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_scrub_marks_scanner(dut):
    """The scanner's status walks are marked when their leg is at or below the cursor."""
    env = SliceEnv(dut)
    await env.start(prescale=0)
    # Begin the setup as the scanner returns to leg 0, so that it reaches leg 200 only after the scrub read. The
    # scanner steps one leg in 16 cycles.
    last = dut.u_leg.u_scanner.scan_leg.value.to_unsigned()
    for _ in range(2 * 16 * 2560):
        await RisingEdge(dut.clk)
        leg = dut.u_leg.u_scanner.scan_leg.value.to_unsigned()
        if leg < last:
            break
        last = leg
    else:
        raise Watchdog("the scanner did not return to leg 0")
    lists = Lists()
    legs = [200, 201, 240]
    for leg in legs:
        lists.add(leg, leg - 200, 4, critical=1)
    await configure(env, legs, lists, stale_limit=200)
    traffic = MarkedTraffic(env)
    for leg in legs:
        await traffic.tick(leg)
    await env.open_pass(11)
    await env.scrub_read(201)
    assert dut.u_leg.u_scanner.scan_leg.value.to_unsigned() < 200, "setup too slow for the scanner"
    for leg in (200, 240):
        env.model.leg(leg).stale = 1
        env.model.leg(leg).counted_fresh = 0
    traffic.formed(WALK_STATUS, 200)
    traffic.formed(WALK_STATUS, 201)
    traffic.formed(WALK_STATUS, 240)
    env.model.leg(201).stale = 1
    env.model.leg(201).counted_fresh = 0
    while dut.u_leg.u_scanner.scan_leg.value.to_unsigned() <= 240:
        await RisingEdge(dut.clk)
    await env.settle()
    await env.close_pass()
    traffic.check()
    assert [w["fresh"] for w in env.walks if w["kind"] == WALK_STATUS] == [FRESH_LOSS] * 3
    check_baskets(env)


# Memory protection of leg state

STATE_BITS, CONFIG_BITS = ecc.LEG_STATE, ecc.LEG_CONFIG


def state_word(state):
    return LEG_WORD.pack(**state.__dict__)


def check_clean_state(env, leg, want=None):
    data, status = ecc.decode(env.state_code(leg), STATE_BITS)
    assert status == ecc.CLEAN, f"leg {leg} state word is {status}"
    want = state_word(env.model.leg(leg)) if want is None else want
    assert data == want, f"leg {leg} stored state differs from the model"


def check_clean_config(env, leg):
    data, status = ecc.decode(env.config_code(leg), CONFIG_BITS)
    assert status == ecc.CLEAN, f"leg {leg} configuration is {status}"
    assert data == env.model.config(leg).word(), f"leg {leg} stored configuration differs from the model"


def reports_of(env, start, mem, uncorrectable):
    return [(r["addr"], r["set"], r["slice"]) for r in env.reports[start:]
            if r["mem"] == mem and r["uncorrectable"] == uncorrectable]


async def wait_scanner_past(env, leg, limit=200_000):
    scanner = env.dut.u_leg.u_scanner
    for _ in range(limit):
        if scanner.scan_leg.value.to_unsigned() > leg:
            return
        await RisingEdge(env.dut.clk)
    raise Watchdog(f"scanner did not pass leg {leg}")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_ecc_corrected_records(dut):
    """Single-bit errors in data and check bits of both words give exact walks, are reported and repaired."""
    env = SliceEnv(dut)
    await env.start()
    lists = Lists()
    lists.add(50, 7, 3)
    lists.add(51, 7, -5, critical=1)
    lists.add(52, 8, 9)
    await configure(env, [50, 51, 52], lists)
    for leg in (50, 51, 52):
        env.model.commit(quote(leg, REF, REF + 10))
        env.send(quote(leg, REF, REF + 10))
    await env.settle()
    for leg in (50, 51, 52):
        check_clean_state(env, leg)
        check_clean_config(env, leg)

    dut._log.info("plant one flipped bit in a data bit, a check bit and a configuration bit")
    env.plant("state", 50, 40)
    env.plant("state", 51, STATE_BITS + 3)
    env.plant("config", 51, 70)
    env.plant("config", 52, CONFIG_BITS + 7)
    start, first = len(env.reports), len(env.walks)
    walks = []
    for record in (quote(50, REF + 3, REF + 12), quote(51, REF - 4, REF + 8), quote(52, REF + 1, REF + 2)):
        _, walk = env.model.commit(record)
        walks.append(walk)
        env.send(record)
    await env.settle()
    got = env.walks[first:]
    assert len(got) == len(walks), f"walks {got}"
    for walk_got, want in zip(got, walks):
        assert walk_matches(walk_got, want), f"walk {walk_got} differs from {want}"
    check_updates(env, walks, start=len(env.updates) - sum(len(lists.entries[w.leg]) for w in walks))
    check_baskets(env)
    assert reports_of(env, start, ECC_MEM_LEG_STATE, 0) == [(50, 0, 0), (51, 0, 0)]
    assert reports_of(env, start, ECC_MEM_LEG_CONFIG, 0) == [(51, 0, 0), (52, 0, 0)]
    assert not reports_of(env, start, ECC_MEM_LEG_STATE, 1) and not reports_of(env, start, ECC_MEM_LEG_CONFIG, 1)
    assert env.event_count("ECC_DROP") == 0
    dut._log.info("the records repaired the state words they wrote")
    for leg in (50, 51, 52):
        check_clean_state(env, leg)
    await check_legs(env, [50, 51, 52])


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_ecc_scanner(dut):
    """The scanner writes corrected words back, skips a leg with an uncorrectable word, and a configuration write
    that follows its visit keeps the new configuration."""
    env = SliceEnv(dut)
    await env.start(prescale=0)
    base = env.dut.u_leg.u_scanner.scan_leg.value.to_unsigned() + 40
    legs = [base, base + 1, base + 2, base + 3, base + 4]
    lists = Lists()
    for leg in legs:
        lists.add(leg, 20, 4, critical=1)
    await configure(env, legs, lists)
    for leg in legs:
        env.send(quote(leg, REF, REF))
        env.model.commit(quote(leg, REF, REF))
    await env.settle()
    assert env.dut.u_leg.u_scanner.scan_leg.value.to_unsigned() < base, "setup too slow for the scanner"

    clean = {leg: ecc.decode(env.state_code(leg), STATE_BITS)[0] for leg in legs}
    dut._log.info("plant errors ahead of the scanner at legs %d to %d", base, base + 4)
    env.plant("state", base, 17)
    env.plant("config", base, CONFIG_BITS + 1)
    env.plant("config", base + 1, 33)
    bad_word = ecc.flip(env.state_code(base + 2), 5, 6)
    env.plant("state", base + 2, 5, 6)
    env.plant("config", base + 3, 90)
    bad_config = ecc.flip(env.config_code(base + 4), 50, 60)
    env.plant("config", base + 4, 50, 60)
    replaced = LegConfig(band=BAND + 1, row0=env.model.config(base + 3).row0, count0=1)
    start = len(env.reports)

    scanner = env.dut.u_leg.u_scanner
    followed = False
    for _ in range(4000):
        await RisingEdge(dut.clk)
        if (scanner.scan_leg.value.to_unsigned() == base + 3 and dut.u_leg.u_issue.grant_scan.value == 1
                and not followed):
            followed = True
            env.model.cfg[base + 3] = replaced
            rsp = await env.host("leg", HOST_WRITE, TBL_LEG_CONFIG, base + 3, replaced.word())
            assert rsp["error"] == 0 and rsp["ecc_error"] == 0
        if scanner.scan_leg.value.to_unsigned() > base + 5:
            break
    assert followed, "the scanner visit of the last leg was not seen"
    await env.settle()

    dut._log.info("corrected words are written back, and the later configuration write is kept")
    check_clean_state(env, base, clean[base])
    check_clean_config(env, base)
    check_clean_config(env, base + 1)
    check_clean_config(env, base + 3)
    assert env.state_code(base + 2) == bad_word, "the scanner wrote a leg with an uncorrectable word"
    assert env.config_code(base + 4) == bad_config, "the scanner wrote an uncorrectable configuration"
    check_clean_state(env, base + 4, clean[base + 4])
    assert reports_of(env, start, ECC_MEM_LEG_STATE, 0) == [(base, 0, 0)]
    assert reports_of(env, start, ECC_MEM_LEG_STATE, 1) == [(base + 2, 0, 0)]
    assert sorted(reports_of(env, start, ECC_MEM_LEG_CONFIG, 0)) == [(base, 0, 0), (base + 1, 0, 0), (base + 3, 0, 0)]
    assert reports_of(env, start, ECC_MEM_LEG_CONFIG, 1) == [(base + 4, 0, 0)]
    assert env.event_count("STALE") == 0


async def expect_gap_inhibit(env, start_cycle, epoch):
    """The inhibit is held with the current epoch from the loss until 4 cycles after the request was taken."""
    request = env.gap_requests[-1]
    held = {cycle for cycle, value in env.inhibits if cycle >= start_cycle and value == epoch}
    first = min(held)
    missing = [cycle for cycle in range(first, request["cycle"] + 5) if cycle not in held]
    assert not missing, f"inhibit not held in cycles {missing}"
    later = [cycle for cycle, _ in env.inhibits if cycle > request["cycle"] + 5]
    assert not later, f"inhibit held on in cycles {later[:4]}"
    return first


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_ecc_uncorrectable_records(dut):
    """Uncorrectable words and lost records drop the record with a gap request and hold the inhibit until it
    has been taken."""
    env = SliceEnv(dut)
    await env.start()
    dut.epoch.value = 2
    lists = Lists()
    lists.add(70, 30, 6)
    lists.add(71, 31, 7)
    await configure(env, [70, 71], lists, venue=1, channel=5)
    for leg in (70, 71):
        record = quote(leg, REF, REF + 2, venue=1, channel=5)
        env.model.commit(record)
        env.send(record)
    await env.settle()

    cases = [("state", 70, (9, 130)), ("config", 71, (2, CONFIG_BITS + 4)), ("lost", 71, ())]
    for lane, (memory, leg, bits) in enumerate(cases, start=1):
        dut._log.info("record lost to %s of leg %d, tracker busy", memory, leg)
        if memory == "state":
            env.plant("state", leg, *bits)
        elif memory == "config":
            env.plant("config", leg, *bits)
        await env.cycles(1)
        stored = (env.state_code(leg), env.config_code(leg))
        drops = env.event_count("ECC_DROP")
        walks = len(env.walks)
        requests = len(env.gap_requests)
        start = env.cycle
        dut.ecc_gap_ready.value = 0
        env.send(quote(leg, REF + 1, REF + 3, venue=1, channel=5, tag=(lane << 6) | 9, lost=int(memory == "lost")))
        await env.drain_records()
        await env.cycles(20)
        assert dut.ecc_gap_valid.value == 1, "no gap request waits"
        assert env.inhibits and env.inhibits[-1][0] >= env.cycle - 1, "inhibit not held while the request waits"
        dut.ecc_gap_ready.value = 1
        await env.settle()
        assert env.event_count("ECC_DROP") == drops + 1
        assert len(env.walks) == walks, "a dropped record walked"
        assert len(env.gap_requests) == requests + 1
        request = env.gap_requests[-1]
        assert (request["venue"], request["channel"], request["lane"]) == (1, 5, lane), f"gap request {request}"
        await expect_gap_inhibit(env, start, 2)
        assert (env.state_code(leg), env.config_code(leg)) == stored, "the leg changed"
        bad = reports_of(env, 0, ECC_MEM_LEG_STATE if memory == "state" else ECC_MEM_LEG_CONFIG, 1)
        assert memory == "lost" or bad[-1] == (leg, 0, 0)
        assert env.dut.leg_busy.value.to_unsigned() == 0
        if memory != "lost":
            env.set_state_code(leg, ecc.encode(state_word(env.model.leg(leg)), STATE_BITS))
            env.set_config_code(leg, ecc.encode(env.model.config(leg).word(), CONFIG_BITS))

    dut._log.info("the legs are as the model has them")
    await check_legs(env, [70, 71])
    check_baskets(env)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_ecc_reads_and_writes(dut):
    """Scrub reads and host reads of corrected and uncorrectable words, refused reference writes and injection."""
    env = SliceEnv(dut)
    await env.start()
    lists = Lists()
    lists.add(80, 40, 2)
    lists.add(81, 41, 3)
    await configure(env, [80, 81, 82], lists)
    for leg in (80, 81):
        record = quote(leg, REF + leg, REF + leg + 1)
        env.model.commit(record)
        env.send(record)
    await env.settle()

    dut._log.info("scrub reads")
    env.plant("state", 80, 7)
    view = await env.scrub_read(80)
    assert view == view_of(env.model.leg(80)), f"view of a corrected word {view}"
    env.plant("state", 81, 3, STATE_BITS + 2)
    view = await env.scrub_read(81)
    assert view["ecc_bad"] == 1, f"view of an uncorrectable word {view}"
    env.set_state_code(81, ecc.encode(state_word(env.model.leg(81)), STATE_BITS))
    env.set_slot(2, SLOT_SPEC)
    buffered = quote(81, REF + 90, REF + 91, spec=1, slot=2)
    env.send(buffered)
    await env.drain_records()
    await env.cycles(6)
    env.plant("state", 81, 3, STATE_BITS + 2)
    view = await env.scrub_read(81)
    assert view["ecc_bad"] == 0 and view["speculative"] == 1 and (view["bid"], view["ask"]) == (REF + 90, REF + 91)
    env.set_slot(2, SLOT_COMMIT)
    await env.settle()
    env.model.commit(buffered)
    check_clean_state(env, 81)
    env.set_slot(2, SLOT_FREE)

    dut._log.info("host reads and a refused reference write")
    env.plant("state", 80, 7, STATE_BITS + 8)
    got = await env.read_state(80)
    assert got["bid"] == env.model.leg(80).bid and got["ask"] == env.model.leg(80).ask
    env.plant("config", 80, 12)
    rsp = await env.host("leg", HOST_READ, TBL_LEG_CONFIG, 80)
    assert rsp["ecc_error"] == 0 and rsp["rdata"] == env.model.config(80).word()
    bad_word = ecc.flip(env.state_code(82), 100, 101)
    env.plant("state", 82, 100, 101)
    rsp = await env.host("leg", HOST_READ, TBL_LEG_STATE, 82)
    assert rsp["ecc_error"] == 1 and rsp["rdata"] & ((1 << STATE_BITS) - 1) == bad_word & ((1 << STATE_BITS) - 1)
    bad_config = ecc.flip(env.config_code(82), 0, 1)
    env.plant("config", 82, 0, 1)
    rsp = await env.host("leg", HOST_READ, TBL_LEG_CONFIG, 82)
    assert rsp["ecc_error"] == 1 and rsp["rdata"] == bad_config & ((1 << CONFIG_BITS) - 1)
    rsp = await env.host("leg", HOST_WRITE, TBL_LEG_STATE, 82, LEG_WORD.pack(ref=REF + 7, ref_valid=1))
    assert rsp["error"] == 1 and rsp["ecc_error"] == 1
    assert env.state_code(82) == bad_word, "a refused write changed the word"

    dut._log.info("full writes repair, armed writes flip their bits")
    full = LEG_WORD.pack(ref=REF, ref_valid=1, bid=5, ask=6)
    rsp = await env.host("leg", HOST_WRITE, TBL_LEG_STATE, 82, full | HOST_WRITE_ALL)
    assert rsp["error"] == 0 and rsp["ecc_error"] == 0
    assert env.state_code(82) == ecc.encode(full, STATE_BITS)
    rsp = await env.host("leg", HOST_WRITE, TBL_LEG_STATE, 82, LEG_WORD.pack(ref=REF + 1, ref_valid=1), flips=(40,))
    assert rsp["error"] == 0
    updated = full & ~(((1 << 32) - 1) << 96) | ((REF + 1) << 96)
    assert env.state_code(82) == ecc.flip(ecc.encode(updated, STATE_BITS), 40)
    rsp = await env.host("leg", HOST_WRITE, TBL_LEG_STATE, 82, full | HOST_WRITE_ALL, flips=(3, STATE_BITS + 8))
    assert rsp["error"] == 0
    assert env.state_code(82) == ecc.flip(ecc.encode(full, STATE_BITS), 3, STATE_BITS + 8)
    cfg = LegConfig(band=BAND, stale_limit=9)
    rsp = await env.host("leg", HOST_WRITE, TBL_LEG_CONFIG, 82, cfg.word(), flips=(CONFIG_BITS + 7,))
    assert env.config_code(82) == ecc.flip(ecc.encode(cfg.word(), CONFIG_BITS), CONFIG_BITS + 7)
    rsp = await env.host("leg", HOST_WRITE, TBL_LEG_CONFIG, 82, cfg.word(), flips=(200, 5))
    assert env.config_code(82) == ecc.flip(ecc.encode(cfg.word(), CONFIG_BITS), 5), "a bit past the end flipped"
    rsp = await env.host("leg", HOST_WRITE, TBL_LEG_CONFIG, 82, cfg.word(), flips=(240,))
    assert env.config_code(82) == ecc.encode(cfg.word(), CONFIG_BITS)


def scanner_at(env):
    return env.dut.u_leg.u_scanner.scan_leg.value.to_unsigned()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_stale_counted_by_scanner(dut):
    """A reference write to a leg past its staleness limit counts no STALE, at bring-up or after a quote, and the
    scanner's visit counts it once."""
    env = SliceEnv(dut)
    await env.start(prescale=0)
    # Place the legs ahead of the scanner by the setup and the 1,600-cycle wait, at one leg every 16 cycles
    base = scanner_at(env)
    quoted, idle = base + 140, base + 141
    lists = Lists()
    lists.add(quoted, 100, 4, critical=1)
    lists.add(idle, 100, 6)
    await configure(env, [quoted, idle], lists, stale_limit=2)
    await env.cycles(4)
    dut._log.info("bring-up reference writes: STALE %d, model %d", env.event_count("STALE"), env.model.stale_count)
    assert env.event_count("STALE") == env.model.stale_count, "the reference writes of bring-up counted STALE"

    # At prescale 0 the time base moves every cycle, so the bench's cycle count stands in for it
    record = quote(quoted, REF, REF)
    env.model.commit(record, now=env.cycle)
    env.send(record)
    await env.settle()
    await env.cycles(1600)
    assert scanner_at(env) < quoted, "setup too slow for the scanner"
    rsp = await env.write_reference(quoted, REF)
    assert rsp["error"] == 0
    await env.cycles(4)
    dut._log.info("reference write after 1,600 cycles: STALE %d, model %d", env.event_count("STALE"),
                  env.model.stale_count)
    assert env.event_count("STALE") == env.model.stale_count, "the reference write counted STALE"
    assert (await env.read_state(quoted))["stale"] == env.model.leg(quoted).stale
    assert scanner_at(env) < quoted, "the scanner reached the leg before the write was checked"

    start = len(env.walks)
    await wait_scanner_past(env, idle)
    await env.settle()
    walks = [walk for walk in (env.model.scan(leg, env.cycle) for leg in (quoted, idle)) if walk is not None]
    status = [w for w in env.walks[start:] if w["kind"] == WALK_STATUS]
    assert [(w["leg"], w["fresh"]) for w in status] == [(w.leg, w.fresh) for w in walks], f"status walks {status}"
    dut._log.info("scanner visit: STALE %d, model %d", env.event_count("STALE"), env.model.stale_count)
    assert env.event_count("STALE") == env.model.stale_count
    for leg in (quoted, idle):
        assert (await env.read_state(leg))["stale"] == env.model.leg(leg).stale, f"leg {leg} stale flag"
    check_baskets(env)
    await check_legs(env, [quoted, idle])


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_stale_limit_corrected(dut):
    """State writes count no STALE on a leg whose limit is 0 but reads otherwise through a single-bit error."""
    env = SliceEnv(dut)
    await env.start(prescale=0)
    base = scanner_at(env) + 60
    legs = [base, base + 1, base + 2]
    lists = Lists()
    for leg in legs:
        lists.add(leg, 30, 2)
    await configure(env, legs, lists)
    for leg in legs:
        record = quote(leg, REF, REF + 10)
        env.model.commit(record, now=env.cycle)
        env.send(record)
    await env.settle()

    dut._log.info("rewrite each configuration with one bit of its limit flipped")
    for leg, bit in zip(legs, (49, 50, 51)):
        rsp = await env.host("leg", HOST_WRITE, TBL_LEG_CONFIG, leg, env.model.config(leg).word(), flips=(bit,))
        assert rsp["error"] == 0
    await env.cycles(10)

    dut._log.info("reference writes and a full write ten ticks later")
    for leg in legs[:2]:
        rsp = await env.write_reference(leg, REF)
        assert rsp["error"] == 0 and rsp["ecc_error"] == 0
    rsp = await env.host("leg", HOST_WRITE, TBL_LEG_STATE, legs[2], state_word(env.model.leg(legs[2])) | HOST_WRITE_ALL)
    assert rsp["error"] == 0 and rsp["ecc_error"] == 0
    await env.cycles(4)
    assert scanner_at(env) < base, "setup too slow for the scanner"
    dut._log.info("state writes: STALE %d, model %d", env.event_count("STALE"), env.model.stale_count)
    assert env.event_count("STALE") == env.model.stale_count, "a state write counted STALE"

    await wait_scanner_past(env, legs[-1])
    await env.settle()
    for leg in legs:
        assert env.model.scan(leg, env.cycle) is None
    assert env.event_count("STALE") == env.model.stale_count
    for leg in legs:
        check_clean_config(env, leg)
        assert (await env.read_state(leg))["stale"] == env.model.leg(leg).stale, f"leg {leg} stale flag"
    await check_legs(env, legs)
    check_baskets(env)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_stale_under_speculation(dut):
    """Records held under a slot make a leg past its limit stale in the speculation buffer. The commit counts STALE
    once and stores the stale flag, and after a kill the leg is counted once, by its undo."""
    env = SliceEnv(dut)
    await env.start(prescale=0)
    base = scanner_at(env)
    committed, killed = base + 140, base + 141
    lists = Lists()
    lists.add(committed, 100, 4, critical=1)
    lists.add(killed, 100, 6)
    await configure(env, [committed, killed], lists, stale_limit=2)

    # Quote both legs, then let their limit pass. At prescale 0 the bench's cycle count is the time base.
    for leg in (committed, killed):
        record = quote(leg, REF, REF)
        env.model.commit(record, now=env.cycle)
        env.send(record)
    await env.settle()
    await env.cycles(200)
    assert env.event_count("STALE") == env.model.stale_count == 0

    # A halt makes the leg stale, and a trade outside the band keeps it stale under the same slot
    cases = ((1, SLOT_COMMIT, committed, [Record(leg=committed, rtype=REC_HALT, spec=1, slot=1, tag=0x31),
                                          Record(leg=committed, rtype=REC_TRADE, px0=REF + BAND + 1, spec=1, slot=1,
                                                 tag=0x31)]),
             (2, SLOT_KILL, killed, [Record(leg=killed, rtype=REC_HALT, spec=1, slot=2, tag=0x32)]))
    for slot, verdict, leg, chain in cases:
        dut._log.info("%d records of leg %d under slot %d, then %s", len(chain), leg, slot,
                      "commit" if verdict == SLOT_COMMIT else "kill")
        env.set_slot(slot, SLOT_SPEC)
        sent = env.cycle
        for record in chain:
            env.send(record)
        await env.drain_records()
        await env.cycles(40)
        buffered = env.model.leg(leg)
        for record in chain:
            buffered, _, _ = env.model.apply(record, base=buffered, now=sent)
        assert buffered.stale == 1, "the model left the buffered leg fresh"
        state = await env.read_state(leg)
        assert state["in_buffer"] == 1 and state["stale"] == 0, "committed state changed under speculation"
        assert env.event_count("STALE") == env.model.stale_count, "a buffered record counted STALE"

        env.set_slot(slot, verdict)
        await env.settle()
        if verdict == SLOT_COMMIT:
            for record in chain:
                env.model.commit(record, now=sent)
        else:
            # The undo stores the committed word back with the limit checked, as a scanner visit does
            env.model.scan(leg, env.cycle)
        dut._log.info("after the verdict: STALE %d, model %d", env.event_count("STALE"), env.model.stale_count)
        assert env.event_count("STALE") == env.model.stale_count, "STALE at the verdict"
        state = await env.read_state(leg)
        assert state["in_buffer"] == 0 and state["stale"] == env.model.leg(leg).stale, f"leg {leg} stale flag"
        env.set_slot(slot, SLOT_FREE)
    assert scanner_at(env) < committed, "setup too slow for the scanner"

    await wait_scanner_past(env, killed)
    await env.settle()
    for leg in (committed, killed):
        env.model.scan(leg, env.cycle)
    dut._log.info("scanner visit: STALE %d, model %d", env.event_count("STALE"), env.model.stale_count)
    assert env.event_count("STALE") == env.model.stale_count == 2
    for leg in (committed, killed):
        assert (await env.read_state(leg))["stale"] == env.model.leg(leg).stale == 1, f"leg {leg} stale flag"
    check_baskets(env)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_fx_leg(dut):
    """An FX leg's ticks, its undo and its status walks set its groups' rates in every basket as its committed
    effective prices, beside normal entries of foreign groups and the ETF entry."""
    env = SliceEnv(dut, seed=21)
    await env.start()
    fx_leg, foreign, dollar, etf_leg = 20, 21, 22, 23
    lists = Lists()
    for basket, group in ((0, 1), (1, 2), (2, 1), (3, 7)):
        lists.add(fx_leg, basket, 0, critical=0, kind=ENTRY_FX, group=group)
        lists.add(foreign, basket, 300 - 200 * (basket % 2), critical=basket % 2, group=group)
        lists.add(dollar, basket, 5 + basket)
        lists.add(etf_leg, basket, 1_000, kind=ENTRY_ETF)
    rate = 108_345_000
    await configure(env, [fx_leg, foreign, dollar, etf_leg], lists,
                    references={fx_leg: rate, foreign: REF, dollar: REF, etf_leg: REF})

    # Price every leg
    walks = []
    for record in (quote(fx_leg, rate, rate + 2_000), quote(foreign, REF - 50, REF + 50),
                   quote(dollar, REF, REF + 10), quote(etf_leg, REF - 5, REF + 5),
                   quote(fx_leg, rate + 1_000, rate + 2_500)):
        _, walk = env.model.commit(record)
        walks.append(walk)
        env.send(record)
    await env.settle()
    check_updates(env, walks)
    check_baskets(env)
    assert env.bank.baskets[1].rates[2] == (rate + 1_000, rate + 2_500)

    # Kill a speculative FX tick, whose undo restores the committed rates
    start = len(env.updates)
    env.set_slot(1, SLOT_SPEC)
    env.send(quote(fx_leg, rate + 90_000, rate + 95_000, spec=1, slot=1, tag=0x22))
    await env.cycles(60)
    assert env.bank.baskets[3].rates[7] == (rate + 90_000, rate + 95_000), "speculative rates not applied"
    env.set_slot(1, SLOT_KILL)
    await env.settle()
    env.set_slot(1, SLOT_FREE)
    undo = [u for u in env.updates[start:] if u["kind"] == UPD_UNDO]
    assert len(undo) == 4 and all(u["entry"] == ENTRY_FX for u in undo), f"undo updates {undo}"
    assert all((u["raw_bid"], u["raw_ask"]) == (rate + 1_000, rate + 2_500) for u in undo)
    check_baskets(env)

    # Halt and resume the FX leg: its rates stay, and its FX entries count bad-critical while it is halted
    for record, fresh, bad in ((Record(leg=fx_leg, rtype=REC_HALT), FRESH_LOSS, 1),
                               (Record(leg=fx_leg, rtype=REC_RESUME), FRESH_GAIN, 0)):
        start = len(env.updates)
        _, walk = env.model.commit(record)
        env.send(record)
        await env.settle()
        assert walk.fresh == fresh
        check_updates(env, [walk], start)
        check_baskets(env)
        for basket, group in ((0, 1), (1, 2), (2, 1), (3, 7)):
            row = env.bank.baskets[basket]
            assert row.rates[group] == (rate + 1_000, rate + 2_500) and row.bad_critical == bad, \
                f"basket {basket}: rates {row.rates[group]}, {row.bad_critical} bad critical entries"
    await check_legs(env, [fx_leg, foreign, dollar, etf_leg])
