"""Futures legs with a basis: leg state and fan-out against the reference model."""

from dataclasses import replace

import cocotb
import ecc
from cocotb.triggers import FallingEdge, RisingEdge

from slice_env import BASIS_CODE_W, CONFIG_CODE_W, SliceEnv, Watchdog
from slice_model import (
    BASIS_BITS, ECC_MEM_LEG_BASIS, ECC_MEM_LEG_CONFIG, ECC_MEM_LEG_STATE, ENTRY_ETF, FRESH_LOSS, FRESH_SAME, HOST_READ,
    HOST_WRITE, HOST_WRITE_ALL, LEG_WORD, PRICE_MAX, PRICE_MIN, REC_HALT, REC_QUOTE, REC_RESUME, REC_SNAPSHOT,
    REC_TRADE, SLOT_COMMIT, SLOT_FREE, SLOT_KILL, SLOT_SPEC, TBL_LEG_BASIS, TBL_LEG_CONFIG, TBL_LEG_STATE, UPD_BASIS,
    WALK_BASIS, WALK_STATUS, LegConfig, Lists, Record)
from test_slice import (
    BAND, REF, check_baskets, check_legs, check_updates, configure, quote, random_setup, reports_of, state_word,
    walk_matches)

STATE_BITS, CONFIG_BITS = ecc.LEG_STATE, ecc.LEG_CONFIG


def snapshot(leg, bid, ask, **kwargs):
    return Record(leg=leg, rtype=REC_SNAPSHOT, px0=bid, px1=ask, **kwargs)


def basis_walk_ok(got, want):
    """A basis walk is committed and belongs to no frame."""
    return walk_matches(got, want) and got["spec"] == 0 and got["tag"] == 0 and got["slot_first"] == 0


async def send_all(env, records):
    """Send records one at a time through the model; return the walks it expects."""
    walks = []
    for record in records:
        _, walk = env.model.commit(record)
        if walk is not None:
            walks.append(walk)
        env.send(record)
    await env.settle()
    return walks


def check_walks(env, start, want):
    got = env.walks[start:]
    assert len(got) == len(want), f"walks {got}, want {want}"
    for walk, expected in zip(got, want):
        assert walk_matches(walk, expected), f"walk {walk} differs from {expected}"


async def start_basis_write(env, leg, value, settle=8):
    """Offer a basis write and return its task once the slice has taken it, or after settle cycles if it is held
    at the port while its leg is buffered."""
    env.host_taken = None
    task = cocotb.start_soon(env.write_basis(leg, value, model=False))
    for _ in range(settle):
        await RisingEdge(env.dut.clk)
        if env.host_taken is not None:
            return task
    env.dut._log.info("basis write of leg %d still offered after %d cycles", leg, settle)
    return task


def far_legs(env, count):
    """Legs that the scanner will not reach while a short test runs."""
    start = env.dut.u_leg.u_scanner.scan_leg.value.to_unsigned() + 1000
    return [(start + index) % 2560 for index in range(count)]


def stored_row(env, leg):
    return env.config_code(leg), env.state_code(leg)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_basis_effective_prices(dut):
    """Walks, the ETF fields, undo walks and scrub reads carry prices minus the basis, host reads quoted prices."""
    env = SliceEnv(dut)
    await env.start()
    future, etf, spare = 5, 6, 7
    lists = Lists()
    lists.add(future, 3, 7)
    lists.add(future, 4, -11, critical=1)
    lists.add(etf, 3, 50_000, kind=ENTRY_ETF)
    lists.add(etf, 4, 100, kind=ENTRY_ETF)
    await configure(env, [future, etf, spare], lists)

    dut._log.info("basis writes on legs without a price make no walk")
    for leg, value in ((future, 25_000), (etf, -300), (spare, 4_000)):
        rsp = await env.write_basis(leg, value)
        assert rsp["error"] == 0 and rsp["ecc_error"] == 0, f"basis write of leg {leg}: {rsp}"
    await env.settle()
    assert not env.walks, f"walks without a price {env.walks}"

    dut._log.info("first prices walk as price minus basis, later ones as quoted changes")
    records = [quote(future, 990_000, 1_010_000), quote(etf, 980_000, 1_020_000),
               quote(future, 995_000, 1_000_000), quote(etf, 981_000, 1_019_500)]
    walks = await send_all(env, records)
    check_walks(env, 0, walks)
    assert (env.walks[0]["d_bid"], env.walks[0]["d_ask"]) == (965_000, 985_000)
    assert (env.walks[1]["etf_bid"], env.walks[1]["etf_ask"]) == (980_300, 1_020_300)
    assert (env.walks[2]["d_bid"], env.walks[2]["d_ask"]) == (5_000, -10_000)
    check_updates(env, walks)
    check_baskets(env)
    row = env.bank.baskets[3]
    assert (row.etf_raw_bid, row.etf_scaled_ask) == (981_300, 50_000 * 1_019_800), "ETF fields not effective"

    dut._log.info("scrub reads are effective, host reads quoted")
    for leg in (future, etf, spare):
        view = await env.scrub_read(leg)
        assert view == env.model.view(leg), f"view of leg {leg}: {view}, want {env.model.view(leg)}"
    state = await env.read_state(future)
    assert (state["bid"], state["ask"]) == (995_000, 1_000_000), f"host read {state}"

    dut._log.info("a killed tick is undone to the committed effective prices")
    env.set_slot(1, SLOT_SPEC)
    record = quote(future, 1_050_000, 1_060_000, spec=1, slot=1, tag=0x21)
    buffered, _, tick = env.model.apply(record)
    env.send(record)
    await env.drain_records()
    await env.cycles(8)
    view = await env.scrub_read(future)
    assert view == env.model.view(future, buffered, slot=1), f"buffered view {view}"
    start = len(env.walks)
    env.set_slot(1, SLOT_KILL)
    await env.settle()
    undo = env.model.undo(future, buffered)
    check_walks(env, start - 1, [tick, undo])
    assert (undo.etf_bid, undo.etf_ask) == (970_000, 975_000)
    env.set_slot(1, SLOT_FREE)

    for leg, value in ((future, 25_000), (etf, -300), (spare, 4_000)):
        rsp = await env.read_basis(leg)
        assert rsp["basis"] == value and rsp["rdata"] >> 32 == 0, f"basis of leg {leg}: {rsp}"
    check_baskets(env)
    await check_legs(env, [future, etf, spare])


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_basis_range(dut):
    """Quotes and snapshots one past either end of the effective range are rejected, exactly at the ends taken."""
    env = SliceEnv(dut)
    await env.start()
    low, high = 20, 21
    lists = Lists()
    lists.add(low, 9, 3)
    lists.add(low, 10, -2, critical=1)
    lists.add(high, 9, 5)
    lists.add(high, 11, 1, kind=ENTRY_ETF)
    await configure(env, [low, high], lists, references={low: 0, high: 0}, band=2**32 - 1)
    for leg, value in ((low, 1_000), (high, -1_000)):
        assert (await env.write_basis(leg, value))["error"] == 0

    bottom = PRICE_MIN + 1_000
    top = PRICE_MAX - 1_000
    records = [
        (quote(low, bottom - 1, 5), "RANGE"),
        (snapshot(low, bottom - 1, 7), "RANGE"),
        (quote(low, bottom, 5), None),
        (snapshot(low, bottom, 9), None),
        (Record(leg=low, rtype=REC_TRADE, px0=PRICE_MIN + 3, px1=1), None),
        (quote(low, PRICE_MAX, PRICE_MAX), None),
        (quote(high, 5, top + 1), "RANGE"),
        (snapshot(high, 5, top + 1), "RANGE"),
        (quote(high, 5, top), None),
        (snapshot(high, 6, top), None),
        (Record(leg=high, rtype=REC_TRADE, px0=PRICE_MAX - 1, px1=1), None),
    ]
    walks = []
    for record, verdict in records:
        start = len(env.walks)
        got, walk = env.model.commit(record)
        assert got == verdict, f"model gives {got} for {record}"
        env.send(record)
        await env.settle()
        check_walks(env, start, [walk] if walk else [])
        if walk:
            walks.append(walk)
        state = await env.read_state(record.leg)
        assert state["rejected"] == int(verdict is not None), f"{record} left rejected {state['rejected']}"
    assert env.event_count("RANGE") == 4, f"RANGE counted {env.event_count('RANGE')}"
    assert env.event_count("BAND") == 0
    wide = [w for w in env.walks if w["leg"] == low and w["d_bid"] == PRICE_MAX - 1_000 - PRICE_MIN]
    assert wide, "the widest change of the low leg did not walk in full"
    check_updates(env, walks)
    check_baskets(env)
    await check_legs(env, [low, high])

    dut._log.info("basis writes that would leave the range are refused and store nothing")
    start = len(env.walks)
    for leg, value in ((low, -1), (high, -1_001), (low, PRICE_MIN)):
        before = stored_row(env, leg)
        rsp = await env.write_basis(leg, value, flips=(4,))
        assert rsp["error"] == 1 and rsp["ecc_error"] == 0, f"basis {value} on leg {leg}: {rsp}"
        assert stored_row(env, leg) == before, f"a refused basis write changed leg {leg}"
    await env.settle()
    assert len(env.walks) == start, "a refused basis write walked"
    assert (await env.read_basis(low))["basis"] == 1_000
    assert (await env.read_basis(high))["basis"] == -1_000

    dut._log.info("basis writes exactly at the ends are taken")
    for leg, value in ((low, 0), (high, PRICE_MAX)):
        refused, walk = env.model.write_basis(leg, value)
        assert not refused
        rsp = await env.write_basis(leg, value)
        assert rsp["error"] == 0, f"basis {value} on leg {leg}: {rsp}"
        await env.settle()
        assert basis_walk_ok(env.walks[-1], walk), f"basis walk {env.walks[-1]}, want {walk}"
        walks.append(walk)
    assert env.walks[-1]["d_bid"] == -(PRICE_MAX + 1_000)
    check_baskets(env)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_basis_write_walks(dut):
    """A basis write on a priced leg makes one committed basis walk, none on a leg without a price."""
    env = SliceEnv(dut)
    await env.start()
    priced, bare, etf = 30, 31, 32
    lists = Lists()
    lists.add(priced, 0, 13)
    lists.add(priced, 1, -4, critical=1)
    lists.add(priced, 2, 2**31 - 1)
    lists.add(bare, 1, 6)
    lists.add(etf, 0, 2_000, kind=ENTRY_ETF)
    lists.add(etf, 1, 50, kind=ENTRY_ETF)
    await configure(env, [priced, bare, etf], lists)
    walks = await send_all(env, [quote(priced, REF, REF + 40), quote(etf, REF - 10, REF + 10)])

    dut._log.info("leg without a price")
    start = len(env.walks)
    rsp = await env.write_basis(bare, 9_999)
    assert rsp["error"] == 0, f"basis write on a leg without a price ended {rsp}"
    await env.settle()
    assert len(env.walks) == start, "a basis write on a leg without a price walked"
    rsp = await env.read_state(bare)
    latency = env.cycle - env.host_taken
    dut._log.info("leg state read answered %d cycles after it was taken", latency)

    dut._log.info("priced legs, ETF entry included")
    for leg, value in ((priced, 1_234), (priced, -567), (etf, 40_000), (priced, 0)):
        refused, walk = env.model.write_basis(leg, value)
        assert not refused
        rsp = await env.write_basis(leg, value)
        answer = env.cycle - env.host_taken
        assert rsp["error"] == 0 and rsp["ecc_error"] == 0
        assert answer <= latency + 2, f"basis write answered after {answer} cycles, a read after {latency}"
        await env.settle()
        assert basis_walk_ok(env.walks[-1], walk), f"basis walk {env.walks[-1]}, want {walk}"
        assert env.walks[-1]["kind"] == WALK_BASIS and env.walks[-1]["fresh"] == FRESH_SAME
        walks.append(walk)
    check_updates(env, walks)
    kinds = {u["kind"] for u in env.updates[-5:]}
    assert kinds == {UPD_BASIS}, f"basis updates of kinds {kinds}"
    check_baskets(env)
    assert env.event_count("UNDO") == 0

    dut._log.info("a basis walk formed after the read of its leg is marked")
    await env.open_pass(3)
    await env.scrub_read(priced)
    marks = []
    for leg, value in ((priced, 77), (etf, 41_000)):
        _, walk = env.model.write_basis(leg, value)
        walks.append(walk)
        marks.append((leg,) + env.scrub.mark(leg))
        await env.write_basis(leg, value)
        await env.settle()
    await env.close_pass()
    got = [(w["leg"], w["mark"], w["mark_pass"]) for w in env.walks[-2:]]
    assert got == marks == [(priced, 1, 3), (etf, 0, 0)], f"marks {got}, want {marks}"
    check_updates(env, walks)
    check_baskets(env)
    await check_legs(env, [priced, bare, etf])
    for leg in (priced, bare, etf):
        assert await env.scrub_read(leg) == env.model.view(leg)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_basis_hot_leg(dut):
    """A basis write on a leg in all 1,024 baskets issues its updates as fast as a tick."""
    env = SliceEnv(dut)
    await env.start()
    lists = Lists()
    for basket in range(1024):
        lists.add(70, basket, basket - 500, critical=basket % 5 == 0)
    await configure(env, [70], lists)
    walks = await send_all(env, [quote(70, REF, REF + 5)])
    start = len(env.updates)
    _, walk = env.model.write_basis(70, 31_000)
    await env.write_basis(70, 31_000)
    taken = env.host_taken
    await env.settle()
    updates = env.updates[start:]
    last = max(u["cycle"] for u in updates)
    dut._log.info("1,024 basis updates, write taken to last update %d cycles", last - taken)
    assert len(updates) == 1024
    assert last - taken <= 512 + 16, f"basis walk took {last - taken} cycles"
    check_updates(env, walks + [walk])
    check_baskets(env)


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_basis_write_waits(dut):
    """A basis write waits for its buffered leg with the records behind it, then applies to the committed values."""
    env = SliceEnv(dut)
    await env.start()
    future, other, third, bare = 40, 41, 42, 43
    lists = Lists()
    lists.add(future, 0, 9)
    lists.add(future, 1, 1_000, kind=ENTRY_ETF)
    lists.add(other, 0, -3)
    lists.add(third, 1, 8, critical=1)
    lists.add(bare, 2, 5)
    await configure(env, [future, other, third, bare], lists)
    await env.write_basis(future, 100)
    await send_all(env, [quote(future, REF, REF + 20), quote(other, REF, REF + 1), quote(third, REF, REF + 2)])

    for verdict, value in ((SLOT_COMMIT, 600), (SLOT_KILL, -250)):
        slot = 1 if verdict == SLOT_COMMIT else 2
        dut._log.info("basis write behind slot %d, which is then %s", slot,
                      "committed" if verdict == SLOT_COMMIT else "killed")
        env.set_slot(slot, SLOT_SPEC)
        speculative = quote(future, REF + 500 * slot, REF + 500 * slot + 30, spec=1, slot=slot, tag=0x30 + slot)
        buffered, _, tick = env.model.apply(speculative)
        start = len(env.walks)
        env.send(speculative)
        await env.drain_records()
        await env.cycles(8)
        check_walks(env, start, [tick])

        task = await start_basis_write(env, future, value)
        behind = [quote(other, REF + slot, REF + 10), quote(third, REF + slot, REF + 11)]
        for record in behind:
            env.send(record)
        await env.cycles(60)
        assert not task.done(), "a basis write was answered while its leg was buffered"
        assert len(env.walks) == start + 1, f"walks passed a waiting basis write {env.walks[start + 1:]}"

        env.set_slot(slot, verdict)
        rsp = await task
        assert rsp["error"] == 0 and rsp["ecc_error"] == 0, f"waiting basis write ended {rsp}"
        await env.settle()
        want = [tick]
        if verdict == SLOT_COMMIT:
            env.model.commit(speculative)
        else:
            want.append(env.model.undo(future, buffered))
        refused, walk = env.model.write_basis(future, value)
        assert not refused
        want.append(walk)
        for record in behind:
            _, later = env.model.commit(record)
            want.append(later)
        check_walks(env, start, want)
        basis = env.walks[start + len(want) - 3]
        assert basis_walk_ok(basis, walk), f"basis walk {basis}"
        env.set_slot(slot, SLOT_FREE)
    assert env.event_count("UNDO") == 1
    check_baskets(env)

    dut._log.info("records right behind a basis write see the new basis")
    for leg, value, record in ((bare, 7_000, quote(bare, REF, REF + 3)),
                               (future, 1_500, quote(future, REF + 60, REF + 90))):
        start = len(env.walks)
        task = await start_basis_write(env, leg, value)
        env.send(record)
        rsp = await task
        assert rsp["error"] == 0
        await env.settle()
        _, walk = env.model.write_basis(leg, value)
        _, tick = env.model.commit(record)
        check_walks(env, start, [w for w in (walk, tick) if w is not None])
    assert env.walks[-1]["etf_bid"] == REF + 60 - 1_500

    dut._log.info("a record of the leg behind a waiting basis write")
    env.set_slot(3, SLOT_SPEC)
    speculative = quote(future, REF + 4_000, REF + 4_010, spec=1, slot=3)
    _, _, tick = env.model.apply(speculative)
    start = len(env.walks)
    env.send(speculative)
    await env.drain_records()
    await env.cycles(8)
    task = await start_basis_write(env, future, -2_000)
    record = quote(future, REF + 4_100, REF + 4_200)
    env.send(record)
    await env.cycles(40)
    assert not task.done() and len(env.walks) == start + 1
    env.set_slot(3, SLOT_COMMIT)
    assert (await task)["error"] == 0
    await env.settle()
    env.model.commit(speculative)
    _, walk = env.model.write_basis(future, -2_000)
    _, later = env.model.commit(record)
    check_walks(env, start, [tick, walk, later])
    env.set_slot(3, SLOT_FREE)
    check_baskets(env)
    await check_legs(env, [future, other, third, bare])


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_basis_table_words(dut):
    """Configuration and basis writes keep each other's word, a full leg state write clears the basis."""
    env = SliceEnv(dut)
    await env.start()
    leg = 50
    lists = Lists()
    lists.add(leg, 6, 4)
    await configure(env, [leg], lists)
    start = len(env.walks)

    cfg = LegConfig(venue=1, channel=17, band=BAND + 5, stale_limit=300, row0=0, count0=1, row1=44, count1=3)
    assert (await env.write_basis(leg, 777))["error"] == 0
    await env.write_config(leg, cfg)
    assert (await env.read_basis(leg))["basis"] == 777, "a configuration write changed the basis"
    assert (await env.write_basis(leg, -888))["error"] == 0
    rsp = await env.host("leg", HOST_READ, TBL_LEG_CONFIG, leg)
    assert rsp["rdata"] == cfg.word(), "a basis write changed the configuration"
    assert (await env.read_basis(leg))["basis"] == -888
    assert env.config_code(leg) & ((1 << CONFIG_CODE_W) - 1) == ecc.encode(cfg.word(), CONFIG_BITS)
    assert env.basis_code(leg) == ecc.encode(-888 & 0xFFFFFFFF, BASIS_BITS)

    dut._log.info("a full leg state write clears the basis and keeps the configuration")
    full = LEG_WORD.pack(ref=REF, ref_valid=1, last=REF + 8)
    rsp = await env.host("leg", HOST_WRITE, TBL_LEG_STATE, leg, full | HOST_WRITE_ALL, flips=(5,))
    assert rsp["error"] == 0
    assert env.basis_code(leg) == 0, "a full write left or flipped the basis"
    assert env.state_code(leg) == ecc.flip(ecc.encode(full, STATE_BITS), 5)
    assert (await env.read_basis(leg))["basis"] == 0
    rsp = await env.host("leg", HOST_READ, TBL_LEG_CONFIG, leg)
    assert rsp["rdata"] == cfg.word()
    env.model.basis[leg] = 0

    dut._log.info("flips land in the word that the command writes")
    assert (await env.write_basis(leg, 4_321, flips=(3,)))["error"] == 0
    assert env.basis_code(leg) == ecc.flip(ecc.encode(4_321, BASIS_BITS), 3)
    rsp = await env.host("leg", HOST_WRITE, TBL_LEG_CONFIG, leg, cfg.word(), flips=(CONFIG_CODE_W + 2,))
    assert rsp["error"] == 0
    assert env.config_code(leg) & ((1 << CONFIG_CODE_W) - 1) == ecc.encode(cfg.word(), CONFIG_BITS)
    assert env.basis_code(leg) == ecc.flip(ecc.encode(4_321, BASIS_BITS), 3), "a configuration write moved the basis"
    assert (await env.write_basis(leg, 4_322, flips=(BASIS_CODE_W,)))["error"] == 0
    assert env.basis_code(leg) == ecc.encode(4_322, BASIS_BITS), "a bit past the basis word flipped"
    assert (await env.write_basis(leg, 4_323, flips=(0, BASIS_CODE_W - 1)))["error"] == 0
    assert env.basis_code(leg) == ecc.flip(ecc.encode(4_323, BASIS_BITS), 0, BASIS_CODE_W - 1)
    env.set_basis_code(leg, 0)

    dut._log.info("addresses past the last leg")
    for op in (HOST_READ, HOST_WRITE):
        rsp = await env.host("leg", op, TBL_LEG_BASIS, 2560, 5)
        assert rsp["error"] == 1, f"basis command at leg 2560 ended {rsp}"
    await env.settle()
    assert len(env.walks) == start, f"table writes walked {env.walks[start:]}"


async def frame_traffic(env, records, legs, kill_rate=0.3):
    """Random frames on speculation slots, each frame in one drain epoch.

    A slot is freed only once its frame's epoch has drained from leg state, because a record can wait inside the
    slice behind a basis write after the port has taken it. The busy flags trail a record that has just been taken,
    so they are trusted only a few cycles after the frame's last record."""
    rng = env.rng
    dut = env.dut
    free = list(range(8))
    frames, open_frames = [], []
    kinds = [REC_QUOTE] * 6 + [REC_TRADE, REC_HALT, REC_RESUME, REC_SNAPSHOT]
    env.ready_probability = [0.6, 0.8]

    def make(leg, frame):
        kind = rng.choice(kinds)
        mid = REF + rng.randint(-BAND - 20_000, BAND + 20_000)
        spread = rng.choice([0, 1, 50, 300, -10])
        return Record(leg=leg, rtype=kind, px0=mid, px1=mid + spread if kind != REC_TRADE else 100,
                      flags=rng.random() < 0.2, spec=int(frame["spec"]), slot=frame["slot"], tag=rng.randrange(256),
                      epoch=frame["epoch"])

    def step():
        busy = dut.leg_busy.value.to_unsigned()
        for frame in list(open_frames):
            if not frame["resolved"] and env.cycle >= frame["verdict_at"]:
                env.set_slot(frame["slot"], SLOT_KILL if frame["kill"] else SLOT_COMMIT)
                frame["resolved"] = True
                frame["resolved_at"] = env.cycle
            elif (frame["resolved"] and env.cycle > frame["resolved_at"] + 2
                  and all(r.accepted_at is not None and env.cycle > r.accepted_at + 3 for r in frame["records"])
                  and not busy >> frame["epoch"] & 1):
                env.set_slot(frame["slot"], SLOT_FREE)
                free.append(frame["slot"])
                open_frames.remove(frame)

    sent = 0
    while sent < records:
        await RisingEdge(dut.clk)
        step()
        if len(env.records) > 6:
            continue
        if rng.random() < 0.05:
            env.stall_until = env.cycle + rng.randint(5, 60)
        spec = rng.random() < 0.7
        if spec and not free:
            continue
        frame = dict(spec=spec, slot=free.pop(rng.randrange(len(free))) if spec else 0, epoch=rng.randrange(4),
                     kill=spec and rng.random() < kill_rate, resolved=not spec, records=[],
                     verdict_at=env.cycle + rng.randint(2, 150))
        if spec:
            env.set_slot(frame["slot"], SLOT_SPEC)
            open_frames.append(frame)
        for _ in range(rng.randint(1, 4)):
            record = make(rng.choice(legs) if rng.random() < 0.7 else rng.choice(legs[:3]), frame)
            frame["records"].append(record)
            env.send(record)
            sent += 1
        frames.append(frame)
    while open_frames:
        await RisingEdge(dut.clk)
        step()
    env.ready_probability = [1.0, 1.0]
    await env.settle()
    for frame in frames:
        if not frame["kill"]:
            for record in frame["records"]:
                env.model.commit(record)
    return frames


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_basis_random(dut):
    """Basis writes at random times in random traffic with kills leave every basket at the effective invariant."""
    env = SliceEnv(dut, seed=5)
    await env.start()
    legs = await random_setup(env, 5)
    for leg in legs[::3]:
        assert (await env.write_basis(leg, env.rng.randint(-50_000, 50_000)))["error"] == 0
    traffic = cocotb.start_soon(frame_traffic(env, 500, legs))

    writes = 0
    while not traffic.done():
        await env.cycles(env.rng.randint(10, 60))
        leg = env.rng.choice(legs)
        try:
            rsp = await env.write_basis(leg, env.rng.randint(-50_000, 50_000), limit=4000)
        except Watchdog:
            buffer = dut.u_leg.u_buffer
            dut._log.error("basis write of leg %d stuck at cycle %d, taken at %s: slots %s, buffer valid %s, "
                           "slots held %s, %d records queued, record valid %s ready %s", leg, env.cycle,
                           env.host_taken, env.slots, buffer.valid_q.value, buffer.slot_q.value, len(env.records),
                           dut.rec_valid.value, dut.rec_ready.value)
            raise
        assert rsp["error"] == 0 and rsp["ecc_error"] == 0, f"basis write of leg {leg} ended {rsp}"
        writes += 1
    frames = await traffic
    await env.settle()

    basis_walks = sum(1 for w in env.walks if w["kind"] == WALK_BASIS)
    dut._log.info("%d basis writes, %d basis walks, %d walks, %d frames, %d killed", writes, basis_walks,
                  len(env.walks), len(frames), sum(1 for f in frames if f["kill"]))
    assert all(w["spec"] == 0 and w["fresh"] == FRESH_SAME for w in env.walks if w["kind"] == WALK_BASIS)
    expected = sum(len(env.lists.entries.get(w["leg"], [])) for w in env.walks)
    assert len(env.updates) == expected, f"{len(env.updates)} updates for walks over {expected} entries"
    check_baskets(env)
    await check_legs(env, legs)
    for leg in legs:
        assert (await env.read_basis(leg))["basis"] == env.model.basis.get(leg, 0)
        assert await env.scrub_read(leg) == env.model.view(leg), f"view of leg {leg}"


def basis_reports(env, start, uncorrectable):
    """Basis reports as (leg, count-only, weight set), the set always 0 for a leg memory."""
    return [(r["addr"], r["count_only"], r["set"]) for r in env.reports[start:]
            if r["mem"] == ECC_MEM_LEG_BASIS and r["uncorrectable"] == uncorrectable]


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_basis_ecc_corrected(dut):
    """Single flips in a stored basis are corrected for records, basis writes and host reads, and reported."""
    env = SliceEnv(dut)
    await env.start()
    legs = far_legs(env, 3)
    lists = Lists()
    for index, leg in enumerate(legs):
        lists.add(leg, 10 + index, 3 + index, critical=1)
    await configure(env, legs, lists)

    dut._log.info("injected flips in a data bit, a check bit and the parity bit")
    for leg, value, bit in zip(legs, (1_111, -2_222, 3_333), (10, BASIS_BITS + 1, BASIS_CODE_W - 1)):
        rsp = await env.write_basis(leg, value, flips=(bit,))
        assert rsp["error"] == 0 and rsp["ecc_error"] == 0
        assert env.basis_code(leg) == ecc.flip(ecc.encode(value & 0xFFFFFFFF, BASIS_BITS), bit)
    flipped = {leg: env.basis_code(leg) for leg in legs}

    start = len(env.reports)
    first = len(env.walks)
    walks = await send_all(env, [quote(leg, REF, REF + 4) for leg in legs])
    walks += await send_all(env, [quote(leg, REF + 9, REF + 12) for leg in legs])
    check_walks(env, first, walks)
    got = sorted(basis_reports(env, start, 0))
    assert got == sorted([(leg, 0, 0) for leg in legs] * 2), f"corrected basis reports {got}"
    assert not basis_reports(env, start, 1)
    assert {leg: env.basis_code(leg) for leg in legs} == flipped, "a record wrote the basis back"

    dut._log.info("host reads return the corrected basis and write nothing back")
    start = len(env.reports)
    for leg in legs:
        rsp = await env.read_basis(leg)
        assert rsp["basis"] == env.model.basis[leg] and rsp["ecc_error"] == 0, f"read of leg {leg}: {rsp}"
    await env.cycles(4)
    assert sorted(basis_reports(env, start, 0)) == [(leg, 0, 0) for leg in legs]
    assert {leg: env.basis_code(leg) for leg in legs} == flipped

    dut._log.info("a basis write over a corrected basis walks the exact change")
    start = len(env.reports)
    for leg in legs:
        _, walk = env.model.write_basis(leg, 500)
        rsp = await env.write_basis(leg, 500)
        assert rsp["error"] == 0 and rsp["ecc_error"] == 0
        await env.settle()
        assert basis_walk_ok(env.walks[-1], walk), f"basis walk {env.walks[-1]}, want {walk}"
        assert env.basis_code(leg) == ecc.encode(500, BASIS_BITS)
        walks.append(walk)
    assert sorted(basis_reports(env, start, 0)) == [(leg, 0, 0) for leg in legs]
    check_updates(env, walks, start=0)
    check_baskets(env)

    dut._log.info("scrub reads use the corrected basis")
    env.plant("basis", legs[1], 7)
    view = await env.scrub_read(legs[1])
    assert view == env.model.view(legs[1]), f"view over a corrected basis {view}"
    await check_legs(env, legs)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_basis_ecc_uncorrectable(dut):
    """Double flips in a stored basis drop records, fail host reads and make basis writes store without a walk."""
    env = SliceEnv(dut)
    await env.start()
    priced, bare, blocked = far_legs(env, 3)
    lists = Lists()
    lists.add(priced, 30, 6)
    lists.add(bare, 31, 7)
    lists.add(blocked, 32, 8)
    await configure(env, [priced, bare, blocked], lists, venue=1, channel=5)
    await env.write_basis(priced, 2_000)
    await send_all(env, [quote(leg, REF, REF + 2, venue=1, channel=5) for leg in (priced, blocked)])

    dut._log.info("a record over a bad basis is dropped with a gap request")
    env.plant("basis", priced, 3, 20)
    await env.cycles(1)
    stored = stored_row(env, priced)
    start, walks, drops = len(env.reports), len(env.walks), env.event_count("ECC_DROP")
    env.send(quote(priced, REF + 1, REF + 3, venue=1, channel=5, tag=(2 << 6) | 9))
    await env.settle()
    assert env.event_count("ECC_DROP") == drops + 1 and len(env.walks) == walks
    request = env.gap_requests[-1]
    assert (request["venue"], request["channel"], request["lane"]) == (1, 5, 2), f"gap request {request}"
    assert basis_reports(env, start, 1) == [(priced, 0, 0)]
    assert stored_row(env, priced) == stored, "the dropped record changed the leg"

    dut._log.info("a host read ends with ECC_ERROR and the stored data bits")
    rsp = await env.read_basis(priced)
    assert rsp["ecc_error"] == 1 and rsp["error"] == 0
    assert rsp["rdata"] == env.basis_code(priced) & 0xFFFFFFFF, f"read of a bad basis {rsp}"

    dut._log.info("a scrub read cannot form effective prices over a bad basis")
    start = len(env.reports)
    view = await env.scrub_read(priced)
    await env.cycles(4)
    assert view["ecc_bad"] == 1, f"view over a bad basis {view}"
    assert basis_reports(env, start, 1) == [(priced, 0, 0)], f"reports {env.reports[start:]}"

    # A count-only report keeps a bad basis on a leg without a price out of the ECC status
    dut._log.info("basis writes over a bad basis store it without a walk")
    env.plant("basis", bare, 0, 1)
    for leg, value, counted_only in ((priced, 3_000, 0), (bare, -3_000, 1)):
        start, walks = len(env.reports), len(env.walks)
        rsp = await env.write_basis(leg, value)
        assert rsp["error"] == 0 and rsp["ecc_error"] == 1, f"basis write of leg {leg}: {rsp}"
        await env.settle()
        assert len(env.walks) == walks, "a basis write over a bad basis walked"
        assert env.basis_code(leg) == ecc.encode(value & 0xFFFFFFFF, BASIS_BITS)
        got = basis_reports(env, start, 1)
        assert got == [(leg, counted_only, 0)], f"reports {got}, want count-only {counted_only}"
        assert (await env.read_basis(leg))["basis"] == value

    dut._log.info("a bad state word or configuration refuses the basis write")
    for memory, code in (("state", ECC_MEM_LEG_STATE), ("config", ECC_MEM_LEG_CONFIG)):
        env.plant(memory, blocked, 11, 12)
        await env.cycles(1)
        stored = stored_row(env, blocked)
        start, walks = len(env.reports), len(env.walks)
        rsp = await env.write_basis(blocked, 123, flips=(2,))
        assert rsp["error"] == 1 and rsp["ecc_error"] == 1, f"basis write over a bad {memory} word: {rsp}"
        await env.settle()
        assert stored_row(env, blocked) == stored and len(env.walks) == walks
        assert (blocked, 0, 0) in reports_of(env, start, code, 1)
        if memory == "state":
            env.set_state_code(blocked, ecc.encode(state_word(env.model.leg(blocked)), STATE_BITS))
        else:
            env.plant("config", blocked, 11, 12)
    assert (await env.read_basis(blocked))["basis"] == 0


async def wait_scanner_past(env, leg, limit=200_000):
    scanner = env.dut.u_leg.u_scanner
    for _ in range(limit):
        if scanner.scan_leg.value.to_unsigned() > leg:
            return
        await RisingEdge(env.dut.clk)
    raise Watchdog(f"scanner did not pass leg {leg}")


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_basis_ecc_scanner(dut):
    """The scanner writes a corrected basis back and skips a leg whose basis is uncorrectable."""
    env = SliceEnv(dut)
    await env.start(prescale=0)
    base = dut.u_leg.u_scanner.scan_leg.value.to_unsigned() + 40
    corrected, skipped, stale = base, base + 1, base + 2
    legs = [corrected, skipped, stale]
    lists = Lists()
    for leg in legs:
        lists.add(leg, leg - base, 4, critical=1)
    await configure(env, legs, lists, stale_limit=200)
    for leg in legs:
        await env.write_basis(leg, 600 + leg)
    await send_all(env, [quote(leg, REF, REF + 6) for leg in legs])
    assert dut.u_leg.u_scanner.scan_leg.value.to_unsigned() < base, "setup too slow for the scanner"

    env.plant("basis", corrected, 9)
    env.plant("basis", skipped, 9, 30)
    env.plant("state", skipped, 40)
    await env.cycles(1)
    bad = stored_row(env, skipped)
    start, walks, stale_count = len(env.reports), len(env.walks), env.event_count("STALE")
    await wait_scanner_past(env, stale)
    await env.settle()

    assert env.basis_code(corrected) == ecc.encode(600 + corrected, BASIS_BITS), "corrected basis not written back"
    assert stored_row(env, skipped) == bad, "the scanner wrote a leg with a bad basis"
    assert basis_reports(env, start, 0) == [(corrected, 0, 0)]
    assert basis_reports(env, start, 1) == [(skipped, 0, 0)]
    got = [(w["kind"], w["leg"], w["fresh"]) for w in env.walks[walks:]]
    dut._log.info("status walks of the sweep %s", got)
    assert skipped not in [leg for _, leg, _ in got], "the scanner acted on a skipped leg"
    for leg in (corrected, stale):
        assert (WALK_STATUS, leg, FRESH_LOSS) in got, f"leg {leg} did not go stale"
        env.model.leg(leg).stale = 1
        env.model.leg(leg).counted_fresh = 0
    assert env.event_count("STALE") == stale_count + 2
    state = await env.read_state(skipped)
    assert state["stale"] == 0 and state["counted_fresh"] == 1
    check_baskets(env)


async def legs_ahead_of_scanner(dut, basis_base):
    """Bring up three listed legs with a basis each, 40 legs ahead of the staleness scanner."""
    env = SliceEnv(dut)
    await env.start()
    base = dut.u_leg.u_scanner.scan_leg.value.to_unsigned() + 40
    legs = [base, base + 1, base + 2]
    lists = Lists()
    for leg in legs:
        lists.add(leg, leg - base, 5)
    await configure(env, legs, lists)
    for leg in legs:
        await env.write_basis(leg, basis_base + leg)
    assert dut.u_leg.u_scanner.scan_leg.value.to_unsigned() < base, "setup too slow for the scanner"
    return env, legs


async def write_ahead_of_scan(env, leg, write):
    """Start a host write of the leg in the last cycle before the scanner's ticket for that leg, and watch the
    scanner's visit. Return the write's answer and whether the visit was held over a row the write overtook."""
    dut = env.dut
    issue, pipe, scanner = dut.u_leg.u_issue, dut.u_leg.u_pipe, dut.u_leg.u_scanner

    # Wait for the cycle before the ticket
    for _ in range(60_000):
        await FallingEdge(dut.clk)
        if (scanner.scan_leg.value.to_unsigned() == leg and issue.scan_tickets_q.value.to_unsigned() == 0
                and issue.scan_timer_q.value.to_unsigned() == 15):
            break
    else:
        raise Watchdog(f"scanner did not reach leg {leg}")

    # Offer the write and watch the visit
    task = cocotb.start_soon(write)
    overtaken = False
    for _ in range(10):
        await FallingEdge(dut.clk)
        if pipe.hold_q.value == 1 and pipe.held_clash_q.value == 1:
            overtaken = True
    return await task, overtaken


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_scanner_fix_overtaken(dut):
    """A scanner write-back of a corrected configuration or basis is dropped when a configuration write of the
    leg reaches the row between the scanner's read and its write-back. A basis write is never overtaken this way,
    because the scanner's visit waits for it."""
    env, legs = await legs_ahead_of_scanner(dut, 800)
    config_flip, basis_flip, basis_first = legs

    # Plant one flip in each leg ahead of the scanner
    env.plant("config", config_flip, 21)
    env.plant("basis", basis_flip, 4)
    env.plant("config", basis_first, 60)
    await env.cycles(1)
    flipped_basis = env.basis_code(basis_flip)
    start = len(env.reports)

    dut._log.info("configuration write of leg %d one cycle ahead of the scanner", config_flip)
    replaced = replace(env.model.config(config_flip), band=BAND + 7)
    env.model.cfg[config_flip] = replaced
    rsp, overtaken = await write_ahead_of_scan(
        env, config_flip, env.host("leg", HOST_WRITE, TBL_LEG_CONFIG, config_flip, replaced.word()))
    assert rsp["error"] == 0 and rsp["ecc_error"] == 0, f"configuration write {rsp}"
    assert overtaken, "the scanner read of the row was not overtaken by the configuration write"

    dut._log.info("configuration write of leg %d one cycle ahead of the scanner, flip in the basis", basis_flip)
    replaced = replace(env.model.config(basis_flip), band=BAND + 9)
    env.model.cfg[basis_flip] = replaced
    rsp, overtaken = await write_ahead_of_scan(
        env, basis_flip, env.host("leg", HOST_WRITE, TBL_LEG_CONFIG, basis_flip, replaced.word()))
    assert rsp["error"] == 0 and rsp["ecc_error"] == 0, f"configuration write {rsp}"
    assert overtaken, "the scanner read of the row was not overtaken by the configuration write"

    dut._log.info("basis write of leg %d one cycle ahead of the scanner", basis_first)
    rsp, overtaken = await write_ahead_of_scan(env, basis_first, env.write_basis(basis_first, -4_321))
    assert rsp["error"] == 0 and rsp["ecc_error"] == 0, f"basis write {rsp}"
    assert not overtaken, "the scanner read a row that the basis write then overtook"
    await env.settle()

    dut._log.info("the overtaken write-backs were dropped and the later visit repaired its row")
    data, status = ecc.decode(env.config_code(config_flip), CONFIG_BITS)
    assert status == ecc.CLEAN and data == env.model.config(config_flip).word(), "new configuration overwritten"
    data, status = ecc.decode(env.config_code(basis_flip), CONFIG_BITS)
    assert status == ecc.CLEAN and data == env.model.config(basis_flip).word(), "new configuration overwritten"
    assert env.basis_code(basis_flip) == flipped_basis, "a dropped write-back changed the basis"
    data, status = ecc.decode(flipped_basis, BASIS_BITS)
    assert status == ecc.CORRECTED and data == env.model.basis[basis_flip] & 0xFFFFFFFF
    data, status = ecc.decode(env.config_code(basis_first), CONFIG_BITS)
    assert status == ecc.CLEAN and data == env.model.config(basis_first).word(), "configuration not repaired"
    assert env.basis_code(basis_first) == ecc.encode(-4_321 & 0xFFFFFFFF, BASIS_BITS), "basis write lost"

    # Every read that found a flip reports it, the basis write's read of the configuration included
    got = sorted(reports_of(env, start, ECC_MEM_LEG_CONFIG, 0))
    assert got == sorted([(config_flip, 0, 0), (basis_first, 0, 0), (basis_first, 0, 0)]), f"reports {got}"
    assert basis_reports(env, start, 0) == [(basis_flip, 0, 0)]
    assert not reports_of(env, start, ECC_MEM_LEG_CONFIG, 1) and not basis_reports(env, start, 1)
    assert (await env.read_basis(basis_flip))["basis"] == env.model.basis[basis_flip]


# Fields of the read stage as issue sees it (stage_op_t): valid, op, leg and touch above the order
OP_SCAN = 1
ORDER_BITS = 14


def read_stage_op(value):
    leg = value >> (ORDER_BITS + 1) & 0xFFF
    op = value >> (ORDER_BITS + 13) & 0x7
    return value >> (ORDER_BITS + 16) & 1, op, leg


async def write_behind_scan(env, leg, write):
    """Start a host write of the leg in the cycle after the scanner's visit of that leg has issued. Return the
    write's answer and whether the visit was still in the read stage when the write was offered."""
    dut = env.dut
    issue, scanner = dut.u_leg.u_issue, dut.u_leg.u_scanner

    # Wait for the cycle that issues the visit
    for _ in range(60_000):
        await FallingEdge(dut.clk)
        if scanner.scan_leg.value.to_unsigned() == leg and issue.grant_scan.value == 1:
            break
    else:
        raise Watchdog(f"scanner did not reach leg {leg}")

    # Offer the write as the visit enters the read stage, and check it there
    await RisingEdge(dut.clk)
    task = cocotb.start_soon(write)
    await FallingEdge(dut.clk)
    valid, op, stage_leg = read_stage_op(dut.u_leg.read_op.value.to_unsigned())
    behind = valid == 1 and op == OP_SCAN and stage_leg == leg
    return await task, behind


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_write_behind_scanner_fix(dut):
    """A basis write or a full leg state write that follows the scanner's visit of its leg in the pipeline keeps
    the configuration word that the visit wrote back corrected, and a configuration write keeps the corrected
    basis, so every word reads clean afterwards."""
    env, legs = await legs_ahead_of_scanner(dut, 900)
    basis_leg, state_leg, config_leg = legs

    # Plant one flip in each leg ahead of the scanner, in the word that its write does not store
    env.plant("config", basis_leg, 33)
    env.plant("config", state_leg, 71)
    env.plant("basis", config_leg, 12)
    await env.cycles(1)

    dut._log.info("basis write of leg %d right behind the scanner's visit", basis_leg)
    rsp, behind = await write_behind_scan(env, basis_leg, env.write_basis(basis_leg, -6_543))
    assert rsp["error"] == 0 and rsp["ecc_error"] == 0, f"basis write {rsp}"
    assert behind, "the basis write was not offered while the visit was in the read stage"

    dut._log.info("full leg state write of leg %d right behind the scanner's visit", state_leg)
    full = LEG_WORD.pack(ref=REF, ref_valid=1, last=REF + 3)
    rsp, behind = await write_behind_scan(
        env, state_leg, env.host("leg", HOST_WRITE, TBL_LEG_STATE, state_leg, full | HOST_WRITE_ALL))
    assert rsp["error"] == 0 and rsp["ecc_error"] == 0, f"full leg state write {rsp}"
    assert behind, "the full leg state write was not offered while the visit was in the read stage"
    env.model.basis[state_leg] = 0

    dut._log.info("configuration write of leg %d right behind the scanner's visit", config_leg)
    replaced = replace(env.model.config(config_leg), band=BAND + 3)
    env.model.cfg[config_leg] = replaced
    rsp, behind = await write_behind_scan(
        env, config_leg, env.host("leg", HOST_WRITE, TBL_LEG_CONFIG, config_leg, replaced.word()))
    assert rsp["error"] == 0 and rsp["ecc_error"] == 0, f"configuration write {rsp}"
    assert behind, "the configuration write was not offered while the visit was in the read stage"
    await env.settle()

    dut._log.info("every word stays repaired")
    for leg in legs:
        data, status = ecc.decode(env.config_code(leg) & ((1 << CONFIG_CODE_W) - 1), CONFIG_BITS)
        assert status == ecc.CLEAN, f"the configuration word of leg {leg} lost its repair"
        assert data == env.model.config(leg).word(), f"configuration of leg {leg} changed"
    assert env.basis_code(basis_leg) == ecc.encode(-6_543 & 0xFFFFFFFF, BASIS_BITS), "basis write lost"
    assert env.basis_code(state_leg) == 0, "the full write left the basis"
    assert env.state_code(state_leg) == ecc.encode(full, STATE_BITS), "full leg state write lost"
    assert env.basis_code(config_leg) == ecc.encode((900 + config_leg) & 0xFFFFFFFF, BASIS_BITS), \
        f"the basis word of leg {config_leg} lost its repair"

    # Only the scanner's reads found the flips
    start = len(env.reports)
    for leg in legs:
        rsp = await env.host("leg", HOST_READ, TBL_LEG_CONFIG, leg)
        assert rsp["rdata"] == env.model.config(leg).word() and rsp["ecc_error"] == 0
        rsp = await env.read_basis(leg)
        assert rsp["basis"] == env.model.basis[leg] and rsp["ecc_error"] == 0
    await env.cycles(4)
    assert not reports_of(env, start, ECC_MEM_LEG_CONFIG, 0), "a configuration word still holds its flip"
    assert not basis_reports(env, start, 0), "a basis word still holds its flip"
