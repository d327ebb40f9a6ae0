"""Scrubber and weight swap tests against an exact Python recompute."""

import copy
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Lock, RisingEdge

from bank_types import BG_INIT, BG_READ, BG_REQ, BG_RSP, UPD, UPD_STATUS, UPD_TICK
from scrub_model import (BASKETS, EV_CORRECT, EV_PASS, EV_RETRY, EV_SWAP, HOST_REQ, HOST_RSP, SCRUB_BASKET,
                         TBL_SCRUB_BASKET, TBL_SCRUB_LIST0, TBL_SCRUB_LIST1, Basket, Entry, Leg, World, bank_row)

HOST_READ, HOST_WRITE = 0, 1
POPULATED = 8
WATCHDOG = 5000
SWAP_LIMIT = 400_000
MAX_PRICE = (1 << 31) - 1
SUM_STEP = 6


def log(dut, text):
    dut._log.info(text)


def random_weight(rng):
    if rng.random() < 0.3:
        return rng.choice([(1 << 31) - 1, -(1 << 31), rng.randint(-(1 << 31), (1 << 31) - 1)])
    return rng.choice([-1, 1]) * rng.randint(1, 5000)


def random_price(rng):
    if rng.random() < 0.2:
        bid = rng.randint(MAX_PRICE - 1000, MAX_PRICE - 10)
    else:
        bid = rng.randint(1, 5_000_000)
    return bid, bid + rng.randint(0, 9)


def make_world(rng):
    """Eight baskets on weight set 0, each changed on set 1 in weights, members, critical flags, CU and cash."""
    world = World()
    keys = set()
    while len(keys) < 3 * POPULATED + 8:
        keys.add((rng.randrange(4), rng.randrange(2560)))
    keys = sorted(keys)
    rng.shuffle(keys)
    etf_keys, own_keys, pool = keys[:POPULATED], keys[POPULATED:2 * POPULATED], keys[2 * POPULATED:]
    for number in range(POPULATED):
        members = rng.sample(pool, rng.randint(2, 5)) + [own_keys[number]]
        entries = [Entry(key[0], key[1], random_weight(rng), critical=rng.random() < 0.3) for key in members]
        entries.append(Entry(etf_keys[number][0], etf_keys[number][1], rng.randint(1, 50_000), etf=True))
        rng.shuffle(entries)
        cash = rng.randint(-(1 << 62), 1 << 62)
        world.sets[0][number] = Basket(cash, entries)

        changed = [copy.copy(entry) for entry in entries]
        for entry in changed:
            if entry.etf:
                entry.weight += rng.randint(1, 1000)
            elif rng.random() < 0.5:
                entry.weight = random_weight(rng)
        dropped = [entry for entry in changed if not entry.etf and entry.key != own_keys[number]]
        changed.remove(rng.choice(dropped))
        extra = rng.choice([key for key in pool if key not in members])
        changed.append(Entry(extra[0], extra[1], random_weight(rng), critical=True))
        rng.shuffle(changed)
        world.sets[1][number] = Basket(cash + rng.randint(-(1 << 40), 1 << 40), changed)

    # Put a short leg near the range of the accumulator in basket 4
    world.sets[0][4].cash = -(1 << 63)
    world.sets[0][4].entries.append(Entry(pool[0][0], pool[0][1], -(1 << 31)))

    # Leg H of basket 1 is halted, plain on set 0 and critical on set 1
    halted = own_keys[1]
    for entry in world.sets[0][1].entries:
        if entry.key == halted:
            entry.critical = False
    for entry in world.sets[1][1].entries:
        if entry.key == halted:
            entry.critical = True

    targets = {}
    for key in keys:
        bid, ask = random_price(rng)
        targets[key] = (bid, ask, rng.random() < 0.8)
    targets[pool[0]] = (MAX_PRICE, MAX_PRICE, True)
    targets[halted] = (targets[halted][0], targets[halted][1], False)
    return world, targets, own_keys, etf_keys, pool


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.world, self.targets, self.own_keys, self.etf_keys, self.pool = make_world(self.rng)
        self.shadow = False
        self.epoch_holds = [0, 0, 0, 0]
        self.port = Lock()
        self.entry_words = {}
        self.traffic_on = False
        self.ticks = 0

    # Signals and reset
    def idle_inputs(self):
        dut = self.dut
        for name in ("scrub_enable", "scrub_interval", "swap_start", "ext_busy", "upd_valid", "upd_data",
                     "bg_req_valid", "bg_req_data", "bg_bank", "host_req_valid", "host_req_data", "leg_wr_valid",
                     "leg_wr_slice", "leg_wr_leg", "leg_wr_data", "leg_stall", "fix_hold", "fix_hold_basket"):
            getattr(dut, name).value = 0
        self.epoch_holds = [0, 0, 0, 0]

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self.idle_inputs()
        await self.reset()
        self.shadow = bool(int(self.dut.shadow_built.value))
        log(self.dut, f"weight set 1 built: {self.shadow}")

    async def reset(self, cycles=4):
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        self.dut.rst_n.value = 1

    async def wait_for(self, condition, limit, what):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if condition():
                return
        raise AssertionError(f"{what}: nothing after {limit} cycles")

    async def wait_init(self):
        await self.wait_for(lambda: int(self.dut.init_done.value), 3000, "init sweep")
        log(self.dut, "init sweep done")

    def counts(self):
        word = int(self.dut.event_count.value)
        return [(word >> (32 * index)) & 0xFFFFFFFF for index in range(4)]

    def outcomes(self):
        counts = self.counts()
        return counts[EV_PASS] + counts[EV_CORRECT] + counts[EV_RETRY]

    def read_set_sel(self):
        word = int(self.dut.set_sel.value)
        return [(word >> number) & 1 for number in range(BASKETS)]

    # Host table port
    async def host(self, op, table, addr, wdata=0):
        dut = self.dut
        dut.host_req_data.value = HOST_REQ.pack(op=op, table_sel=table, addr=addr, wdata=wdata)
        dut.host_req_valid.value = 1
        await self.wait_for(lambda: int(dut.host_req_ready.value), WATCHDOG, "host request")
        dut.host_req_valid.value = 0
        await self.wait_for(lambda: int(dut.host_rsp_valid.value), 8, "host response")
        return HOST_RSP.unpack(int(dut.host_rsp_data.value))

    async def load_lists(self):
        sets = 2 if self.shadow else 1
        for weight_set in range(sets):
            place = 1000 * weight_set + 37
            for number, basket in sorted(self.world.sets[weight_set].items()):
                table = TBL_SCRUB_LIST1 if weight_set else TBL_SCRUB_LIST0
                for offset, entry in enumerate(basket.entries):
                    rsp = await self.host(HOST_WRITE, table, place + offset, entry.word())
                    assert rsp["error"] == 0, "list write refused"
                    self.entry_words[(weight_set, place + offset)] = entry.word()
                basket.first = place
                place += len(basket.entries)
        log(self.dut, f"lists written ({len(self.entry_words)} entries)")

    async def load_baskets(self):
        sets = 2 if self.shadow else 1
        for weight_set in range(sets):
            for number, basket in sorted(self.world.sets[weight_set].items()):
                word = SCRUB_BASKET.pack(cash=basket.cash, first=basket.first, count=len(basket.entries))
                rsp = await self.host(HOST_WRITE, TBL_SCRUB_BASKET, (weight_set << 10) | number, word)
                assert rsp["error"] == 0, "basket write refused"
        log(self.dut, "basket tables written")

    # Background port
    async def background(self, number, op, cash=0, bad_critical=0, rebuilding=0):
        dut = self.dut
        dut.bg_bank.value = number % 8
        dut.bg_req_data.value = BG_REQ.pack(op=op, row=number // 8, cash=cash, bad_critical=bad_critical,
                                            rebuilding=rebuilding)
        dut.bg_req_valid.value = 1
        await self.wait_for(lambda: int(dut.bg_req_ready.value), WATCHDOG, "background request")
        dut.bg_req_valid.value = 0
        await self.wait_for(lambda: int(dut.bg_rsp_valid.value), WATCHDOG, "background answer")
        return BG_RSP.unpack(int(dut.bg_rsp_data.value))

    # Legs and walks
    def hold_epoch(self, epoch, delta):
        self.epoch_holds[epoch] += delta
        self.dut.ext_busy.value = sum(1 << index for index in range(4) if self.epoch_holds[index])

    async def write_leg(self, key, leg):
        dut = self.dut
        dut.leg_wr_slice.value = key[0]
        dut.leg_wr_leg.value = key[1]
        dut.leg_wr_data.value = leg.word()
        dut.leg_wr_valid.value = 1
        await RisingEdge(dut.clk)
        dut.leg_wr_valid.value = 0

    async def send(self, update, epoch):
        dut = self.dut
        update = dict(update, order={"spec": 0, "slot": 0, "epoch": epoch, "tag": 0})
        dut.upd_data.value = UPD.pack(update)
        dut.upd_valid.value = 1
        await self.wait_for(lambda: int(dut.upd_ready.value), WATCHDOG, "update")
        dut.upd_valid.value = 0

    async def tick(self, key, bid, ask, fresh, lag=0):
        """Commit a leg change and walk it, counted in its epoch from the leg write to the last update.

        A lag holds the walk back after the leg write, as a walk queued behind others would be.
        """
        async with self.port:
            epoch = int(self.dut.epoch.value)
            self.hold_epoch(epoch, 1)
            self.world.set_sel = self.read_set_sel() if self.shadow else [0] * BASKETS
            updates = self.world.tick(key, bid, ask, fresh)
            await self.write_leg(key, self.world.legs[key])
            if lag:
                await ClockCycles(self.dut.clk, lag)
            for update in updates:
                await self.send(update, epoch)
            self.hold_epoch(epoch, -1)
            self.ticks += 1

    async def corrupt(self, update):
        async with self.port:
            epoch = int(self.dut.epoch.value)
            self.hold_epoch(epoch, 1)
            await self.send(update, epoch)
            self.hold_epoch(epoch, -1)

    async def settle(self):
        await ClockCycles(self.dut.clk, 60)

    async def bring_up(self, lists=True):
        if lists:
            await self.load_lists()
        await self.load_baskets()
        for key in self.targets:
            self.world.legs[key] = Leg()
            await self.write_leg(key, Leg())
        for number, basket in sorted(self.world.sets[0].items()):
            await self.background(number, BG_INIT, cash=basket.cash, bad_critical=basket.critical_count())
        for key, (bid, ask, fresh) in self.targets.items():
            await self.tick(key, bid, ask, fresh)
        await self.settle()
        await self.check_rows(range(POPULATED), "after bring-up")

    async def check_rows(self, baskets, what):
        self.world.set_sel = self.read_set_sel() if self.shadow else [0] * BASKETS
        for number in baskets:
            rsp = await self.background(number, BG_READ)
            got = bank_row(rsp)
            want = self.world.expected(number)
            for name, value in want.items():
                assert got[name] == value, f"{what}: basket {number} {name} is {got[name]:#x}, model {value:#x}"
            assert rsp["rebuilding"] == 0, f"{what}: basket {number} still rebuilding"
        log(self.dut, f"{what}: {len(baskets)} rows exact")

    # Scrubbing
    async def scrub_until(self, outcomes, interval=0):
        dut = self.dut
        dut.scrub_interval.value = interval
        dut.scrub_enable.value = 1
        await self.wait_for(lambda: self.outcomes() >= outcomes, 200 * outcomes + WATCHDOG, "scrub outcomes")
        dut.scrub_enable.value = 0
        await self.wait_for(lambda: int(dut.scrub_idle.value), WATCHDOG, "scrubber at rest")
        await ClockCycles(dut.clk, 2)
        log(dut, f"scrubbed, pass/correct/retry/swap {self.counts()}")

    async def traffic(self, keys, gap_low, gap_high, lag=0):
        """Tick random legs until told to stop, sometimes halting or resuming them."""
        while self.traffic_on:
            key = self.rng.choice(keys)
            bid, ask = random_price(self.rng)
            fresh = self.world.legs[key].fresh
            if self.rng.random() < 0.2:
                fresh = not fresh
            await self.tick(key, bid, ask, fresh, self.rng.randint(0, lag))
            await ClockCycles(self.dut.clk, self.rng.randint(gap_low, gap_high))

    async def pulse_swap(self):
        self.dut.swap_start.value = 1
        await RisingEdge(self.dut.clk)
        self.dut.swap_start.value = 0


async def setup(dut, seed):
    bench = Bench(dut, seed)
    await bench.start()
    await bench.wait_init()
    return bench


@cocotb.test()
async def test_clean_pass(dut):
    """Clean baskets pass with slow leg reads, and nothing is corrected."""
    bench = await setup(dut, 11)
    await bench.bring_up()
    dut.leg_stall.value = 1
    await bench.scrub_until(12, interval=5)
    counts = bench.counts()
    assert counts[EV_CORRECT] == 0 and counts[EV_RETRY] == 0, f"clean baskets counted {counts}"
    assert counts[EV_PASS] >= 12
    await bench.check_rows(range(POPULATED), "after the scrub")


@cocotb.test()
async def test_corrupt_corrected(dut):
    """Rows corrupted in NAV, coverage, bad-critical and ETF fields are corrected exactly."""
    bench = await setup(dut, 12)
    await bench.bring_up()
    world = bench.world
    basket0 = world.sets[0][0]
    await bench.background(0, BG_INIT, cash=basket0.cash + 12345, bad_critical=basket0.critical_count())
    await bench.corrupt({"kind": UPD_STATUS, "basket": 1, "cov": 7, "crit": 1})
    await bench.corrupt({"kind": UPD_TICK, "basket": 2, "prod_bid": 1, "prod_ask": -1})
    await bench.corrupt({"kind": UPD_TICK, "basket": 3, "etf": 1, "prod_bid": 5, "prod_ask": 6, "raw_bid": 7,
                         "raw_ask": 8})
    await bench.corrupt({"kind": UPD_TICK, "basket": 4, "prod_bid": (1 << 64) - 1, "prod_ask": -(1 << 64)})
    log(dut, "baskets 0 to 4 corrupted")
    await bench.settle()
    await bench.scrub_until(POPULATED + 2)
    counts = bench.counts()
    assert counts[EV_CORRECT] == 5, f"expected five corrections, counted {counts}"
    assert counts[EV_RETRY] == 0, f"unexpected retries {counts}"
    await bench.check_rows(range(POPULATED), "after the corrections")


@cocotb.test()
async def test_touched_retry(dut):
    """A touched basket and one with a speculative leg retry, and a slow walk is waited for."""
    bench = await setup(dut, 13)
    await bench.bring_up()
    busy_key = bench.own_keys[2]
    spec_key = bench.own_keys[5]
    leg = copy.copy(bench.world.legs[spec_key])
    leg.speculative = True
    await bench.write_leg(spec_key, leg)

    bench.traffic_on = True
    traffic = cocotb.start_soon(bench.traffic([busy_key], 2, 6))
    dut.scrub_enable.value = 1
    await bench.wait_for(lambda: bench.outcomes() >= 3, 40 * WATCHDOG, "baskets 0 to 2")
    bench.traffic_on = False
    await traffic
    log(dut, f"traffic on basket 2 stopped after {bench.ticks} ticks")
    await bench.wait_for(lambda: bench.outcomes() >= 6, 40 * WATCHDOG, "baskets 3 to 5")
    leg.speculative = False
    await bench.write_leg(spec_key, leg)

    # A walk of basket 6 lags its leg write by 150 cycles, so the check must wait for it to drain
    slow_key = bench.own_keys[6]
    bid, ask = random_price(bench.rng)
    slow = cocotb.start_soon(bench.tick(slow_key, bid, ask, bench.world.legs[slow_key].fresh, lag=150))
    await bench.scrub_until(POPULATED + 2)
    await slow
    counts = bench.counts()
    assert counts[EV_RETRY] == 2, f"expected baskets 2 and 5 to retry, counted {counts}"
    assert counts[EV_CORRECT] == 0, f"a consistent basket was corrected {counts}"
    await bench.settle()
    await bench.check_rows(range(POPULATED), "after the retries")


@cocotb.test()
async def test_walk_during_recompute(dut):
    """A leg written while its basket is being summed, with its walk landing late, retries and is not corrected."""
    bench = await setup(dut, 17)
    await bench.bring_up()
    dut.leg_stall.value = 1
    dut.scrub_enable.value = 1
    scrub = dut.u_scrub
    await bench.wait_for(lambda: int(scrub.state_q.value) == SUM_STEP and int(scrub.basket_q.value) == 3,
                         40 * WATCHDOG, "recompute of basket 3")
    key = bench.own_keys[3]
    bid, ask = random_price(bench.rng)
    slow = cocotb.start_soon(bench.tick(key, bid, ask, bench.world.legs[key].fresh, lag=150))
    log(dut, "leg of basket 3 written during its recompute")
    await bench.scrub_until(POPULATED + 2)
    await slow
    counts = bench.counts()
    assert counts[EV_CORRECT] == 0, f"a consistent basket was corrected {counts}"
    assert counts[EV_RETRY] == 1, f"expected basket 3 to retry, counted {counts}"
    await bench.settle()
    await bench.check_rows(range(POPULATED), "after the late walk")


@cocotb.test()
async def test_swap_halted_critical(dut):
    """Swap onto set 1: a halted leg becomes critical, the CU changes, and a walk delays one ETF write."""
    bench = await setup(dut, 14)
    await bench.bring_up()
    if not bench.shadow:
        await bench.pulse_swap()
        await ClockCycles(dut.clk, 300)
        assert int(dut.swap_active.value) == 0 and int(dut.set_sel.value) == 0, "swap started without set 1"
        assert bench.counts()[EV_SWAP] == 0
        rsp = await bench.host(HOST_WRITE, TBL_SCRUB_LIST1, 5, 1)
        assert rsp["error"] == 1, "list 1 write accepted without set 1"
        rsp = await bench.host(HOST_READ, TBL_SCRUB_BASKET, (1 << 10) | 5)
        assert rsp["error"] == 1, "set 1 basket read accepted without set 1"
        await bench.check_rows(range(POPULATED), "after an ignored swap")
        return

    # Hold the first rebuild of basket 1 until a walk of one of its legs has reached it
    dut.fix_hold_basket.value = 1
    dut.fix_hold.value = 1
    await bench.pulse_swap()
    await RisingEdge(dut.clk)
    assert int(dut.swap_active.value) == 1, "swap did not start"
    await bench.wait_for(lambda: int(dut.fix_valid.value) and int(dut.fix_basket.value) == 1, 40 * WATCHDOG,
                         "rebuild of basket 1")
    await bench.pulse_swap()
    key = next(entry.key for entry in bench.world.sets[1][1].entries if not entry.etf)
    bid, ask = random_price(bench.rng)
    await bench.tick(key, bid, ask, bench.world.legs[key].fresh)
    await ClockCycles(dut.clk, 8)
    dut.fix_hold.value = 0
    log(dut, "walk reached basket 1 ahead of its rebuild")
    await bench.wait_for(lambda: not int(dut.fix_valid.value), WATCHDOG, "held rebuild taken")
    rsp = await bench.background(1, BG_READ)
    assert rsp["rebuilding"] == 1, "basket 1 left rebuilding with its ETF fields unwritten"

    # The bank refused the held ETF write, so basket 1 is checked again, has its ETF fields written, and is
    # checked once more before rebuilding clears
    offers = 0
    previous = None
    for _ in range(40 * WATCHDOG):
        await RisingEdge(dut.clk)
        current = int(dut.fix_basket.value) if int(dut.fix_valid.value) else None
        if current == 1 and previous != 1:
            offers += 1
        if current is not None and current > 1:
            break
        previous = current
    assert offers == 2, f"basket 1 was offered {offers} more rebuilds, expected two"

    await bench.wait_for(lambda: int(dut.swap_active.value) == 0, SWAP_LIMIT, "end of the swap")
    await ClockCycles(dut.clk, 2)
    counts = bench.counts()
    log(dut, f"swap done, pass/correct/retry/swap {counts}")
    assert counts[EV_SWAP] == 1
    assert counts[EV_CORRECT] == 0 and counts[EV_PASS] == 0
    assert all(bench.read_set_sel()), "a basket stayed on set 0"
    await ClockCycles(dut.clk, 50)
    assert int(dut.swap_active.value) == 0, "a swap start during the swap was not ignored"
    await bench.settle()
    await bench.check_rows(list(range(POPULATED)) + [100, 517, BASKETS - 1], "after the swap")
    halted = bench.own_keys[1]
    expected = bench.world.expected(1)
    assert expected["bad_critical"] >= 1, "the halted critical leg is not counted by the model"
    assert not bench.world.legs[halted].fresh


@cocotb.test()
async def test_traffic_and_swap(dut):
    """Scrub and swap while legs tick: no false correction, no lost update."""
    bench = await setup(dut, 15)
    await bench.bring_up()
    keys = list(bench.targets)
    bench.traffic_on = True
    traffic = cocotb.start_soon(bench.traffic(keys, 4, 20, lag=40))
    await bench.scrub_until(POPULATED + 4)
    counts = bench.counts()
    assert counts[EV_CORRECT] == 0, f"scrub under traffic corrected a consistent basket {counts}"
    log(dut, f"scrub under traffic: {bench.ticks} ticks so far")

    if bench.shadow:
        await bench.pulse_swap()
        await bench.wait_for(lambda: int(dut.swap_active.value) == 0, SWAP_LIMIT, "end of the swap")
        await ClockCycles(dut.clk, 2)
        log(dut, f"swap under traffic done after {bench.ticks} ticks, counts {bench.counts()}")
        assert bench.counts()[EV_SWAP] == 1
        assert all(bench.read_set_sel())
    else:
        await ClockCycles(dut.clk, 500)

    bench.traffic_on = False
    await traffic
    await bench.settle()
    await bench.check_rows(range(POPULATED), "after traffic")


@cocotb.test()
async def test_reset_mid_scrub(dut):
    """Reset in the middle of a check (and of a swap), then table accesses from the first cycle after it."""
    bench = await setup(dut, 16)
    await bench.bring_up()
    bench.traffic_on = True
    traffic = cocotb.start_soon(bench.traffic(list(bench.targets), 4, 12))
    dut.scrub_enable.value = 1
    await bench.wait_for(lambda: bench.outcomes() >= 2, 40 * WATCHDOG, "two checks")
    if bench.shadow:
        await bench.pulse_swap()
    await ClockCycles(dut.clk, bench.rng.randint(5, 40))
    assert int(dut.scrub_idle.value) == 0, "reset did not land inside a check"
    traffic.cancel()
    bench.traffic_on = False
    bench.port = Lock()
    bench.idle_inputs()
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
        assert int(dut.host_req_ready.value) == 0, "table port ready in reset"
        assert int(dut.fix_valid.value) == 0, "correction offered in reset"
    log(dut, "reset asserted in mid-check")

    # Offer a table read and a row read in the first cycle after reset
    dut.rst_n.value = 1
    dut.host_req_data.value = HOST_REQ.pack(op=HOST_READ, table_sel=TBL_SCRUB_BASKET, addr=3)
    dut.host_req_valid.value = 1
    waited = 0
    while True:
        await RisingEdge(dut.clk)
        waited += 1
        if int(dut.host_req_ready.value):
            break
        assert waited < 3000, "table read never taken"
    dut.host_req_valid.value = 0
    await RisingEdge(dut.clk)
    rsp = HOST_RSP.unpack(int(dut.host_rsp_data.value))
    assert int(dut.host_rsp_valid.value) and rsp["error"] == 0 and rsp["rdata"] == 0, "basket word survived reset"
    log(dut, f"first table read taken {waited} cycles after reset")
    assert waited > BASKETS, "table read taken before the init sweep ended"
    await bench.wait_init()
    assert int(dut.swap_active.value) == 0 and int(dut.set_sel.value) == 0, "swap state survived reset"
    assert bench.counts() == [0, 0, 0, 0]

    # Lists keep their contents, then the baskets come up again
    for (weight_set, address), word in sorted(bench.entry_words.items())[::7]:
        table = TBL_SCRUB_LIST1 if weight_set else TBL_SCRUB_LIST0
        rsp = await bench.host(HOST_READ, table, address)
        assert rsp["rdata"] == word, f"list {weight_set} entry {address} lost in reset"
    bench.world.set_sel = [0] * BASKETS
    await bench.bring_up(lists=False)
    await bench.scrub_until(POPULATED + 2)
    counts = bench.counts()
    assert counts[EV_CORRECT] == 0 and counts[EV_RETRY] == 0, f"after reset {counts}"
    await bench.check_rows(range(POPULATED), "after reset")
