"""Scrubber tests against models of the slices' read ports and the banks' capture rows."""

import copy
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

import ecc
from bank_types import Layout

from scrub_model import (BANKS, BASKETS, EPOCHS, EV_CORRECT, EV_FX_LIST, EV_ORDER, EV_PASS, EV_RETRY, EV_SWAP,
                         FIX_ABORT, FIX_CHECK, FIX_OPEN, HOST_DELETE, HOST_INSERT, HOST_READ, HOST_REQ, HOST_RSP,
                         HOST_WRITE, LIST_ROW, ROW_FIELDS, SCRUB_BASKET, SCRUB_BASKET_BITS, SCRUB_ENTRIES,
                         SCRUB_ENTRY_BITS, SLOTS, STATUS, TBL_BASKET, TBL_BASKET_INIT, TBL_CHANNEL, TBL_INDIRECT,
                         TBL_LEG_BASIS, TBL_LEG_CONFIG, TBL_LEG_STATE, TBL_LIST0, TBL_LIST1, TBL_SCRUB_BASKET,
                         TBL_SCRUB_LIST0, TBL_SCRUB_LIST1, TBL_SYMBOL, RELEASE_DELAY, Basket, Entry, Environment, Leg,
                         World, sorted_ok, unpack_counts)

POPULATED = 8
WATCHDOG = 5000
SWEEP_LIMIT = 2100
MEM_LIST, MEM_BASKET = 4, 5
REPORT = Layout(("valid", 1), ("count_only", 1), ("uncorrectable", 1), ("mem", 3), ("set", 1), ("slice", 2), ("addr", 16))
REPORT_LANES = 4
LIST_CODE = ecc.code_width(SCRUB_ENTRY_BITS)
BASKET_CODE = ecc.code_width(SCRUB_BASKET_BITS)
ROUND_LIMIT = 200_000
MAX_PRICE = (1 << 31) - 1
EVENTS = 6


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


def in_list_order(entries):
    return sorted(entries, key=lambda entry: entry.key)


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
        cash = rng.randint(-(1 << 62), 1 << 62)
        world.sets[0][number] = Basket(cash, in_list_order(entries))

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
        world.sets[1][number] = Basket(cash + rng.randint(-(1 << 40), 1 << 40), in_list_order(changed))

    # Put a short leg near the range of the accumulator in basket 4
    world.sets[0][4].cash = -(1 << 63)
    if pool[0] not in [entry.key for entry in world.sets[0][4].entries]:
        world.sets[0][4].entries = in_list_order(world.sets[0][4].entries + [Entry(pool[0][0], pool[0][1],
                                                                                   -(1 << 31))])

    # Leg H of basket 1 is halted, plain on set 0 and critical on set 1
    halted = own_keys[1]
    for entry in world.sets[0][1].entries:
        if entry.key == halted:
            entry.critical = False
    for entry in world.sets[1][1].entries:
        if entry.key == halted:
            entry.critical = True

    for key in keys:
        bid, ask = random_price(rng)
        world.legs[key] = Leg(bid, ask, rng.random() < 0.8)
    world.legs[pool[0]] = Leg(MAX_PRICE, MAX_PRICE, True)
    world.legs[halted].fresh = False
    return world, own_keys, pool


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.world, self.own_keys, self.pool = make_world(self.rng)
        self.shadow = False
        self.entry_words = {}
        self.env = Environment(dut, self.world, self.rng, lambda text: log(dut, text))
        self.env.on_check = self.check_sent_values
        self.traffic_on = False
        self.ticks = 0
        self.checked = 0
        self.reports = []

    # Signals and reset
    def idle_inputs(self):
        dut = self.dut
        for name in ("scrub_enable", "scrub_interval", "swap_start", "host_req_valid", "host_req_data",
                     "note_cmd_valid", "note_cmd_data", "note_busy", "fix_req_ready", "fix_done_valid",
                     "fix_done_data", "leg_req_ready", "leg_rsp_valid", "leg_rsp_data", "epoch", "drained",
                     "slot_release", "patrol_interval"):
            getattr(dut, name).value = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self.idle_inputs()
        await self.reset()
        cocotb.start_soon(self.env.run(lambda: FallingEdge(self.dut.clk)))
        cocotb.start_soon(self.watch_reports())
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
        return [(word >> (32 * index)) & 0xFFFFFFFF for index in range(EVENTS)]

    def outcomes(self):
        counts = self.counts()
        return counts[EV_PASS] + counts[EV_CORRECT] + counts[EV_RETRY] + counts[EV_ORDER] + counts[EV_FX_LIST]

    def status(self):
        return STATUS.unpack(int(self.dut.status.value))

    def read_set_sel(self):
        word = int(self.dut.set_sel.value)
        return [(word >> number) & 1 for number in range(BASKETS)]

    # ECC: stored code words, planted errors and the reports of the readers
    def ram(self, memory, weight_set):
        block = self.dut.u_scrub.u_tables.g_set[weight_set]
        return block.u_list.mem if memory == MEM_LIST else block.u_basket.mem

    def peek(self, memory, weight_set, address):
        return int(self.ram(memory, weight_set)[address].value)

    def poke(self, memory, weight_set, address, word):
        self.ram(memory, weight_set)[address].value = word

    def plant(self, memory, weight_set, address, *bits):
        """Flip stored bits of one code word through the RAM model."""
        self.poke(memory, weight_set, address, ecc.flip(self.peek(memory, weight_set, address), *bits))

    async def watch_reports(self):
        mask = (1 << REPORT.width) - 1
        while True:
            await FallingEdge(self.dut.clk)
            if not int(self.dut.rst_n.value):
                continue
            word = int(self.dut.ecc_report.value)
            for lane in range(REPORT_LANES):
                report = REPORT.unpack((word >> (REPORT.width * lane)) & mask)
                if report["valid"]:
                    self.reports.append(report)

    def reports_of(self, memory, weight_set, address, uncorrectable=None):
        return [report for report in self.reports if report["mem"] == memory and report["set"] == weight_set
                and report["addr"] == address and report["slice"] == 0
                and (uncorrectable is None or report["uncorrectable"] == uncorrectable)]

    def place_of(self, weight_set, number, offset=0):
        return self.world.sets[weight_set][number].first + offset

    # What a check should carry, computed from the reads the slices answered
    def check_sent_values(self, fix):
        number = fix["basket"]
        weight_set = int(self.dut.set_sel.value) >> number & 1 if self.shadow else 0
        basket = self.world.basket(number, weight_set)
        self.env.check_values(fix, basket, weight_set)
        self.checked += 1

    # Host table port
    async def host(self, op, table, addr, wdata=0, flip=None):
        dut = self.dut
        dut.host_req_data.value = HOST_REQ.pack(op=op, table_sel=table, addr=addr, wdata=wdata, flip=flip or {})
        dut.host_req_valid.value = 1
        await self.wait_for(lambda: int(dut.host_req_ready.value), WATCHDOG, "host request")
        dut.host_req_valid.value = 0
        await self.wait_for(lambda: int(dut.host_rsp_valid.value), 8, "host response")
        return HOST_RSP.unpack(int(dut.host_rsp_data.value))

    async def load_list(self, weight_set, number, basket, place):
        table = TBL_SCRUB_LIST1 if weight_set else TBL_SCRUB_LIST0
        for offset, entry in enumerate(basket.entries):
            rsp = await self.host(HOST_WRITE, table, place + offset, entry.word())
            assert rsp["error"] == 0, "list write refused"
            self.entry_words[(weight_set, place + offset)] = entry.word()
        basket.first = place
        word = SCRUB_BASKET.pack(cash=basket.cash, first=basket.first, count=len(basket.entries))
        rsp = await self.host(HOST_WRITE, TBL_SCRUB_BASKET, (weight_set << 10) | number, word)
        assert rsp["error"] == 0, "basket write refused"

    async def load_tables(self):
        for weight_set in range(2 if self.shadow else 1):
            place = 1000 * weight_set + 37
            for number, basket in sorted(self.world.sets[weight_set].items()):
                await self.load_list(weight_set, number, basket, place)
                place += len(basket.entries)
        log(self.dut, f"tables written ({len(self.entry_words)} entries)")

    def init_rows(self):
        """Bring every row to the invariant of the current legs, as the walks of a bring-up would."""
        for number in range(BASKETS):
            row = self.env.rows[number]
            row.fields = self.world.expected(number)

    async def bring_up(self, lists=True):
        if lists:
            await self.load_tables()
        self.world.set_sel = [0] * BASKETS
        self.init_rows()

    def check_rows(self, baskets, what):
        self.env.check_clean()
        self.world.set_sel = self.read_set_sel() if self.shadow else [0] * BASKETS
        for number in baskets:
            row = self.env.rows[number]
            want = self.world.expected(number)
            for name in ROW_FIELDS:
                assert row.fields[name] == want[name], \
                    f"{what}: basket {number} {name} is {row.fields[name]:#x}, model {want[name]:#x}"
            assert row.rebuilding == 0, f"{what}: basket {number} still rebuilding"
        log(self.dut, f"{what}: {len(baskets)} rows exact, {self.checked} checks compared")

    # Scrubbing
    async def scrub_until(self, outcomes, interval=0):
        dut = self.dut
        dut.scrub_interval.value = interval
        dut.scrub_enable.value = 1
        await self.wait_for(lambda: self.outcomes() >= outcomes, 400 * outcomes + WATCHDOG, "scrub outcomes")
        dut.scrub_enable.value = 0
        await self.wait_for(lambda: int(dut.scrub_idle.value), WATCHDOG, "scrubber at rest")
        await ClockCycles(dut.clk, 2)
        self.env.check_clean()
        log(dut, f"scrubbed, pass/correct/retry/swap/order/fx-list {self.counts()}")

    async def settle(self):
        await self.wait_for(lambda: not self.env.walks, WATCHDOG, "walks to land")
        await ClockCycles(self.dut.clk, 4)

    async def tick(self, key, bid, ask, fresh, lag=0, slot=None):
        """Change a leg in its slice and walk the change to its baskets after the lag."""
        leg = Leg(bid, ask, fresh, slot is not None, slot or 0)
        self.env.changes.append((key, leg, lag))
        await FallingEdge(self.dut.clk)
        await RisingEdge(self.dut.clk)
        self.ticks += 1

    async def traffic(self, keys, gap_low, gap_high, lag=0):
        """Tick random legs until told to stop, sometimes halting or resuming them."""
        while self.traffic_on:
            key = self.rng.choice(keys)
            bid, ask = random_price(self.rng)
            fresh = self.world.leg(key).fresh
            if self.rng.random() < 0.2:
                fresh = not fresh
            await self.tick(key, bid, ask, fresh, self.rng.randint(0, lag))
            await ClockCycles(self.dut.clk, self.rng.randint(gap_low, gap_high))

    async def pulse_swap(self):
        self.dut.swap_start.value = 1
        await RisingEdge(self.dut.clk)
        self.dut.swap_start.value = 0

    def hold_barrier(self, held):
        self.env.epoch_hold = [1 if held else 0] * EPOCHS

    async def hold_pass(self, number):
        """Slow the reads until the basket's pass opens, then keep it at its drain barrier."""
        await self.wait_for(lambda: self.status()["basket"] == number - 1, ROUND_LIMIT, f"pass before {number}")
        chance = self.env.read_ready_chance
        self.env.read_ready_chance = 0.05
        await self.wait_for(lambda: self.status()["basket"] == number and int(self.dut.pass_open.value),
                            WATCHDOG, f"pass of basket {number}")
        self.hold_barrier(True)
        self.env.read_ready_chance = chance
        log(self.dut, f"pass of basket {number} held at its drain barrier")

    async def note(self, op, table, addr, wdata=0, busy_cycles=3):
        dut = self.dut
        await self.begin_note(op, table, addr, wdata)
        await ClockCycles(dut.clk, busy_cycles)
        await FallingEdge(dut.clk)
        dut.note_busy.value = 0

    async def begin_note(self, op, table, addr, wdata=0):
        """Offer a table command and leave it in progress until the test drops busy."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.note_cmd_data.value = HOST_REQ.pack(op=op, table_sel=table, addr=addr, wdata=wdata)
        dut.note_cmd_valid.value = 1
        dut.note_busy.value = 1
        await FallingEdge(dut.clk)
        dut.note_cmd_valid.value = 0

    async def retry_after_barrier(self, name, number, opens):
        """Hold the barrier after an abort, check that the basket waits for it, then let the retry open."""
        dut = self.dut
        early = f"{name}: the basket was opened again before the drain barrier"
        assert len(self.opens_of(number)) == opens, early
        assert not int(dut.pass_open.value), f"{name}: the aborted pass stayed open"
        await ClockCycles(dut.clk, 200)
        assert len(self.opens_of(number)) == opens, early
        released = self.env.cycle
        self.hold_barrier(False)
        await self.wait_for(lambda: len(self.opens_of(number)) > opens, WATCHDOG, f"{name}: retry")
        self.hold_barrier(True)
        again = self.opens_of(number)
        assert len(again) == opens + 1, f"{name}: the basket was opened {len(again) - opens} times"
        assert again[-1]["cycle"] > released, f"{name}: the retry opened before the barrier was released"
        assert again[-1]["pass_number"] == (again[-2]["pass_number"] + 1) % 16
        await self.wait_for(lambda: int(dut.pass_open.value), WATCHDOG, f"{name}: retry open")

    async def check_swap_ignored(self):
        """Without set 1 a swap start does nothing and set 1 tables refuse commands."""
        dut = self.dut
        await self.pulse_swap()
        await ClockCycles(dut.clk, 300)
        assert int(dut.swap_active.value) == 0 and int(dut.set_sel.value) == 0, "swap started without set 1"
        assert self.counts()[EV_SWAP] == 0 and not self.env.fix_log, "swap ran without set 1"
        rsp = await self.host(HOST_WRITE, TBL_SCRUB_LIST1, 5, 1)
        assert rsp["error"] == 1, "list 1 write accepted without set 1"
        rsp = await self.host(HOST_READ, TBL_SCRUB_BASKET, (1 << 10) | 5)
        assert rsp["error"] == 1, "set 1 basket read accepted without set 1"
        self.check_rows(range(POPULATED), "after an ignored swap")

    def opens_of(self, number):
        return [fix for fix in self.env.fix_log if fix["op"] == FIX_OPEN and fix["basket"] == number]


def table_cases(basket, target):
    """Table commands that spoil a pass of the target basket, and commands that leave it alone."""
    first, count = basket.first, len(basket.entries)
    other = 0 if target != 0 else 1
    row_with = LIST_ROW.pack(entry0={"basket": other}, entry1={"basket": target, "weight": 5})
    row_without = LIST_ROW.pack(entry0={"basket": other}, entry1={"basket": target + 1})
    spoiling = [
        ("scrub list entry", HOST_WRITE, TBL_SCRUB_LIST0, first + count - 1, 0),
        ("scrub basket word", HOST_WRITE, TBL_SCRUB_BASKET, target, 0),
        ("membership row", HOST_WRITE, TBL_LIST1, 77, row_with),
        ("row initialization", HOST_WRITE, TBL_BASKET_INIT, target, 0),
        ("leg configuration", HOST_WRITE, TBL_LEG_CONFIG, 5, 0),
        ("symbol insert", HOST_INSERT, TBL_SYMBOL, 0, 0),
        ("symbol delete", HOST_DELETE, TBL_SYMBOL, 0, 0),
        ("symbol write", HOST_WRITE, TBL_SYMBOL, 6, 0),
        ("indirection", HOST_WRITE, TBL_INDIRECT, 9, 0),
    ]
    harmless = [
        ("scrub list past the end", HOST_WRITE, TBL_SCRUB_LIST0, first + count, 0),
        ("scrub list before the start", HOST_WRITE, TBL_SCRUB_LIST0, first - 1, 0),
        ("scrub list of the other set", HOST_WRITE, TBL_SCRUB_LIST1, first, 0),
        ("other set's basket word", HOST_WRITE, TBL_SCRUB_BASKET, (1 << 10) | target, 0),
        ("next basket word", HOST_WRITE, TBL_SCRUB_BASKET, target + 1, 0),
        ("membership row without it", HOST_WRITE, TBL_LIST0, 78, row_without),
        ("membership row read", HOST_READ, TBL_LIST0, 77, row_with),
        ("row read", HOST_READ, TBL_BASKET_INIT, target, 0),
        ("other row initialization", HOST_WRITE, TBL_BASKET_INIT, target + 8, 0),
        ("leg configuration read", HOST_READ, TBL_LEG_CONFIG, 5, 0),
        ("leg state write", HOST_WRITE, TBL_LEG_STATE, 5, 0),
        ("symbol read", HOST_READ, TBL_SYMBOL, 0, 0),
        ("channel write", HOST_WRITE, TBL_CHANNEL, 3, 0),
        ("basket configuration", HOST_WRITE, TBL_BASKET, target, 0),
        ("basis write", HOST_WRITE, TBL_LEG_BASIS, 5, 0x80000000),
        ("basis read", HOST_READ, TBL_LEG_BASIS, 5, 0),
    ]
    return spoiling, harmless


async def setup(dut, seed):
    bench = Bench(dut, seed)
    await bench.start()
    await bench.wait_init()
    return bench


@cocotb.test()
async def test_clean_pass(dut):
    """Clean baskets pass with slow leg reads, every check carries the recomputed row, and nothing is corrected."""
    bench = await setup(dut, 11)
    await bench.bring_up()
    bench.env.read_latency = (3, 9)
    bench.env.read_ready_chance = 0.4
    bench.env.fix_ready_chance = 0.5
    await bench.scrub_until(12, interval=5)
    counts = bench.counts()
    assert counts[EV_CORRECT] == 0 and counts[EV_RETRY] == 0 and counts[EV_ORDER] == 0, f"clean baskets {counts}"
    assert counts[EV_PASS] >= 12
    assert bench.checked >= 12, "checks were not compared with the model"
    bench.check_rows(range(POPULATED), "after the scrub")


@cocotb.test()
async def test_corrupt_corrected(dut):
    """Rows corrupted in NAV, coverage, bad-critical and ETF fields are corrected exactly."""
    bench = await setup(dut, 12)
    await bench.bring_up()
    rows = bench.env.rows
    rows[0].fields["nav_bid0"] += 12345
    rows[1].fields["coverage"] += 7
    rows[1].fields["bad_critical"] += 1
    rows[2].fields["nav_ask0"] ^= 1 << 79
    rows[3].fields["etf_raw_ask"] ^= 8
    rows[4].fields["nav_bid0"] = (rows[4].fields["nav_bid0"] + (1 << 64)) % (1 << 80)
    log(dut, "baskets 0 to 4 corrupted")
    await bench.scrub_until(POPULATED + 2)
    counts = bench.counts()
    assert counts[EV_CORRECT] == 5, f"expected five corrections, counted {counts}"
    assert counts[EV_RETRY] == 0, f"unexpected retries {counts}"
    assert bench.env.mismatches == 5
    bench.check_rows(range(POPULATED), "after the corrections")

    # With every read taken at once, the reads of a pass leave one a cycle
    for fix in bench.env.fix_log:
        if fix["op"] == FIX_CHECK and fix["basket"] < POPULATED:
            entries = len(bench.world.sets[0][fix["basket"]].entries)
            assert fix["read_span"] == entries, f"basket {fix['basket']}: {entries} reads took {fix['read_span']} cycles"
    log(dut, "reads issued one a cycle")


@cocotb.test()
async def test_long_list_rate(dut):
    """A list of 64 entries is read one entry a cycle, as the fetch queue covers the list memory's latency."""
    bench = await setup(dut, 19)
    basket = bench.world.sets[0][5]
    keys = {entry.key for entry in basket.entries}
    while len(keys) < 64:
        key = (bench.rng.randrange(4), bench.rng.randrange(2560))
        if key in keys:
            continue
        keys.add(key)
        bid, ask = random_price(bench.rng)
        bench.world.legs.setdefault(key, Leg(bid, ask, True))
        basket.entries.append(Entry(key[0], key[1], random_weight(bench.rng)))
    basket.entries = in_list_order(basket.entries)
    log(dut, f"basket 5 holds {len(basket.entries)} entries")

    # Check the read rate of every pass over the long list
    await bench.bring_up()
    await bench.scrub_until(POPULATED + 2)
    checks = [fix for fix in bench.env.fix_log if fix["op"] == FIX_CHECK and fix["basket"] == 5]
    assert checks, "basket 5 was never checked"
    for fix in checks:
        assert fix["read_span"] == len(basket.entries), \
            f"{len(basket.entries)} reads took {fix['read_span']} cycles"
    log(dut, f"basket 5 read one entry a cycle in each of its {len(checks)} checked passes")
    counts = bench.counts()
    assert counts[EV_CORRECT] == 0 and counts[EV_RETRY] == 0, f"long list {counts}"
    bench.check_rows(range(POPULATED), "after the long list")


@cocotb.test()
async def test_ticks_during_pass(dut):
    """Legs that tick during their basket's pass, with late walks, are captured: no retry, no false correction."""
    bench = await setup(dut, 13)
    await bench.bring_up()
    bench.env.read_latency = (2, 6)
    bench.env.read_ready_chance = 0.5
    keys = [entry.key for number in range(POPULATED) for entry in bench.world.sets[0][number].entries]
    bench.traffic_on = True
    traffic = cocotb.start_soon(bench.traffic(keys, 1, 4, lag=40))
    await bench.scrub_until(POPULATED + 2)
    await bench.scrub_until(BASKETS + POPULATED + 2)
    bench.traffic_on = False
    await traffic
    counts = bench.counts()
    log(dut, f"{bench.ticks} ticks during the scrub")
    assert counts[EV_RETRY] == 0, f"a touched basket retried {counts}"
    assert counts[EV_CORRECT] == 0, f"a consistent basket was corrected {counts}"
    await bench.settle()
    bench.check_rows(range(POPULATED), "after the ticks")


@cocotb.test()
async def test_walk_during_recompute(dut):
    """A leg written while its basket is being read, with its walk landing late, is waited for and not corrected."""
    bench = await setup(dut, 17)
    await bench.bring_up()
    bench.env.read_latency = (6, 12)
    bench.env.read_ready_chance = 0.3
    dut.scrub_enable.value = 1
    await bench.wait_for(lambda: int(dut.pass_open.value) and bench.status()["basket"] == 3, 40 * WATCHDOG,
                         "pass of basket 3")
    entries = bench.world.sets[0][3].entries
    for key in (entries[-1].key, entries[0].key):
        bid, ask = random_price(bench.rng)
        await bench.tick(key, bid, ask, bench.world.leg(key).fresh, lag=150)
    log(dut, "two legs of basket 3 written during its pass, walks 150 cycles late")
    await bench.scrub_until(POPULATED + 2)
    checks = [fix for fix in bench.env.fix_log if fix["op"] == FIX_CHECK and fix["basket"] == 3]
    assert checks and checks[0]["cycle"] > 150, "basket 3 was checked before its late walks could land"
    counts = bench.counts()
    assert counts[EV_CORRECT] == 0, f"a consistent basket was corrected {counts}"
    assert counts[EV_RETRY] == 0, f"basket 3 retried {counts}"
    await bench.settle()
    bench.check_rows(range(POPULATED), "after the late walks")


@cocotb.test()
async def test_table_note_abort(dut):
    """Table commands that can move the basket abort its pass, retried after a drain barrier; others do not."""
    bench = await setup(dut, 18)
    await bench.bring_up()
    target = 3
    spoiling, harmless = table_cases(bench.world.sets[0][target], target)

    # Keep the pass of the target open at its drain barrier
    dut.scrub_enable.value = 1
    await bench.hold_pass(target)
    dut.scrub_enable.value = 0
    for name, op, table, addr, wdata in harmless + spoiling:
        retries = bench.counts()[EV_RETRY]
        opens = len(bench.opens_of(target))
        await bench.wait_for(lambda: int(dut.pass_open.value) and not bench.env.fix_waiting, WATCHDOG,
                             "open pass")
        await ClockCycles(dut.clk, 10)
        await bench.note(op, table, addr, wdata)
        await ClockCycles(dut.clk, 40)
        spoils = (name, op, table, addr, wdata) in spoiling
        got = bench.counts()[EV_RETRY] - retries
        assert got == int(spoils), f"{name}: {got} retries"
        if spoils:
            await bench.retry_after_barrier(name, target, opens)
        log(dut, f"{name}: {'aborted and reopened after the barrier' if spoils else 'left the pass open'}")
        assert bench.counts()[EV_RETRY] - retries == int(spoils), f"{name}: retries went on"
        assert bench.status()["basket"] == target and int(dut.pass_open.value), f"{name}: pass not open"

    # A command that cannot spoil the next pass lets it open while still in progress
    bench.hold_barrier(False)
    await bench.wait_for(lambda: int(dut.scrub_idle.value), WATCHDOG, "scrubber at rest")
    following = (bench.status()["basket"] + 1) % BASKETS
    await bench.begin_note(HOST_WRITE, TBL_BASKET_INIT, following + BANKS)
    before = len(bench.opens_of(following))
    dut.scrub_enable.value = 1
    await bench.wait_for(lambda: len(bench.opens_of(following)) > before, WATCHDOG,
                         "open beside a harmless command")
    dut.scrub_enable.value = 0
    await bench.wait_for(lambda: int(dut.scrub_idle.value), WATCHDOG, "scrubber at rest")
    await FallingEdge(dut.clk)
    dut.note_busy.value = 0
    log(dut, f"basket {following} opened beside a command in progress on basket {following + BANKS}")

    # A spoiling command in progress holds the open back and counts no RETRY
    following = (following + 1) % BASKETS
    await bench.begin_note(HOST_WRITE, TBL_BASKET_INIT, following)
    retries = bench.counts()[EV_RETRY]
    logged = len(bench.env.fix_log)
    before = len(bench.opens_of(following))
    dut.scrub_enable.value = 1
    await ClockCycles(dut.clk, 300)
    assert len(bench.opens_of(following)) == before, "a pass opened while a spoiling command was in progress"
    assert not int(dut.pass_open.value), "a pass is open while a spoiling command is in progress"
    assert bench.counts()[EV_RETRY] == retries, "a command in progress at the open counted RETRY"
    await FallingEdge(dut.clk)
    dut.note_busy.value = 0
    dropped = bench.env.cycle
    await bench.wait_for(lambda: len(bench.opens_of(following)) > before, WATCHDOG, "open after the command")
    opened = bench.opens_of(following)[-1]["cycle"]
    log(dut, f"basket {following} opened {opened - dropped} cycles after the command ended")
    passes = bench.counts()[EV_PASS]
    await bench.wait_for(lambda: bench.counts()[EV_PASS] > passes, WATCHDOG, "pass after the command")
    dut.scrub_enable.value = 0
    await bench.wait_for(lambda: int(dut.scrub_idle.value), WATCHDOG, "scrubber at rest")
    fixes = bench.env.fix_log[logged:]
    assert all(fix["cycle"] > dropped for fix in fixes if fix["basket"] == following), \
        f"basket {following} saw a pass command before the command ended"
    checks = [fix for fix in fixes if fix["op"] == FIX_CHECK]
    assert checks[0]["basket"] == following, "the held basket was not the one checked next"
    counts = bench.counts()
    assert counts[EV_RETRY] == retries, f"the held open counted RETRY {counts}"
    assert counts[EV_CORRECT] == 0 and counts[EV_ORDER] == 0, f"after the aborts {counts}"
    bench.check_rows(range(POPULATED), "after the aborts")


@cocotb.test()
async def test_read_held_through_abort(dut):
    """A read that its slice has not taken when a spoiling command aborts the pass stays offered until taken."""
    bench = await setup(dut, 21)
    await bench.bring_up()
    target = 3

    # Stop the slices taking reads before the target's pass opens
    dut.scrub_enable.value = 1
    await bench.wait_for(lambda: bench.status()["basket"] == target, 40 * WATCHDOG, f"scrub of basket {target}")
    bench.env.read_ready_chance = 0.0
    dut.scrub_enable.value = 0
    await bench.wait_for(lambda: int(dut.leg_req_valid.value), WATCHDOG, "first read offered")
    await ClockCycles(dut.clk, 10)
    offered = int(dut.leg_req_valid.value)
    offered_leg = int(dut.leg_req_leg.value)
    slice_index = offered.bit_length() - 1
    assert offered == 1 << slice_index, f"read offered to slices {offered:#x}"
    assert not bench.env.reads, "a read was taken while every slice was busy"
    log(dut, f"read of slice {slice_index} leg {offered_leg} waiting for its slice")

    # Abort the pass and keep the read waiting
    retries = bench.counts()[EV_RETRY]
    await bench.note(HOST_WRITE, TBL_LEG_CONFIG, 5)
    for _ in range(100):
        await RisingEdge(dut.clk)
        assert int(dut.leg_req_valid.value) == offered and int(dut.leg_req_leg.value) == offered_leg, \
            "the waiting read was withdrawn or changed after the abort"
    assert int(dut.pass_open.value), "the pass closed with a read still offered"
    assert bench.counts()[EV_RETRY] == retries, "RETRY counted with a read still offered"
    bench.env.check_clean()
    log(dut, "read held for 100 cycles after the abort")

    # Let the slice take it, then the pass ends with one RETRY
    bench.env.read_ready_chance = 1.0
    await bench.wait_for(lambda: bench.env.reads, WATCHDOG, "the waiting read taken")
    taken = bench.env.reads[0][1]
    assert taken == (slice_index, offered_leg), f"slice took leg {taken}, not the one offered"
    await bench.wait_for(lambda: bench.counts()[EV_RETRY] > retries, WATCHDOG, "RETRY after the read")
    passes = bench.counts()[EV_PASS]
    await bench.wait_for(lambda: bench.counts()[EV_PASS] > passes, WATCHDOG, "pass of the retry")
    await bench.wait_for(lambda: int(dut.scrub_idle.value), WATCHDOG, "scrubber at rest")
    counts = bench.counts()
    assert counts[EV_RETRY] == retries + 1, f"the abort counted {counts[EV_RETRY] - retries} retries"
    assert counts[EV_CORRECT] == 0 and counts[EV_ORDER] == 0, f"after the abort {counts}"
    opens = bench.opens_of(target)
    assert len(opens) == 2, f"basket {target} opened {len(opens)} times"
    checks = [fix for fix in bench.env.fix_log if fix["op"] == FIX_CHECK and fix["basket"] == target]
    assert len(checks) == 1 and checks[0]["pass_number"] == opens[-1]["pass_number"], "the retry was not checked"
    bench.check_rows(range(POPULATED), "after the held read")


async def watch_hold(bench, trace):
    """Record the hold output and the note and answer inputs once a cycle, after the model has driven them."""
    dut = bench.dut
    while True:
        await FallingEdge(dut.clk)
        await ReadOnly()
        trace.append({"cycle": bench.env.cycle, "hold": int(dut.note_hold.value),
                      "valid": int(dut.note_cmd_valid.value), "busy": int(dut.note_busy.value),
                      "done": int(dut.fix_done_valid.value), "open": int(dut.pass_open.value),
                      "basket": bench.status()["basket"]})


def holds_since(trace, cycle):
    return [sample["hold"] for sample in trace if sample["cycle"] >= cycle]


async def held_check(bench, target, weight_set, name):
    """Offer spoiling and harmless commands while the target's check waits at its bank, then let it apply."""
    dut = bench.dut
    trace = []
    watcher = cocotb.start_soon(watch_hold(bench, trace))
    spoiling, harmless = table_cases(bench.world.sets[weight_set][target], target)
    if weight_set:
        spoiling = [case if case[2] != TBL_SCRUB_LIST0 else case[:2] + (TBL_SCRUB_LIST1,) + case[3:]
                    for case in spoiling]
        spoiling = [case if case[2] != TBL_SCRUB_BASKET else case[:3] + ((1 << 10) | target, 0)
                    for case in spoiling]
        harmless = [case for case in harmless if case[2] not in (TBL_SCRUB_LIST0, TBL_SCRUB_LIST1,
                                                                 TBL_SCRUB_BASKET)]
    bench.env.check_holds[target] = (0, 100_000)
    await bench.wait_for(lambda: bench.env.held is not None, 4 * ROUND_LIMIT, f"{name}: check of {target} offered")
    dut.scrub_enable.value = 0
    counts = bench.counts()
    await ClockCycles(dut.clk, 5)

    # Commands that leave the pass alone run at once
    for case, op, table, addr, wdata in harmless:
        start = bench.env.cycle + 1
        await bench.begin_note(op, table, addr, wdata)
        await ClockCycles(dut.clk, 4)
        await FallingEdge(dut.clk)
        dut.note_busy.value = 0
        assert not any(holds_since(trace, start)), f"{name}: {case} was held"
    log(dut, f"{name}: {len(harmless)} harmless commands ran beside the check")

    # Spoiling commands are held from the cycle after their announcement, and are not counted as RETRY
    for case, op, table, addr, wdata in spoiling[:-1]:
        start = bench.env.cycle + 1
        await bench.begin_note(op, table, addr, wdata)
        await ClockCycles(dut.clk, 20)
        samples = [sample for sample in trace if sample["cycle"] >= start]
        assert samples[0]["valid"] == 1, f"{name}: {case} announced late"
        assert not samples[0]["hold"], f"{name}: hold raised before {case} was registered"
        assert all(sample["hold"] for sample in samples[1:]), f"{name}: {case} not held in every cycle"
        await FallingEdge(dut.clk)
        dut.note_busy.value = 0
        await ClockCycles(dut.clk, 2)
        assert not trace[-1]["hold"], f"{name}: hold stayed after {case} ended"
    log(dut, f"{name}: {len(spoiling) - 1} spoiling commands held while the check was offered")

    # The last one is held through the bank's answer and let go in the cycle after it
    case, op, table, addr, wdata = spoiling[-1]
    await bench.begin_note(op, table, addr, wdata)
    await ClockCycles(dut.clk, 3)
    bench.env.fix_latency = (25, 25)
    bench.env.held["until"] = bench.env.cycle + 2
    await bench.wait_for(lambda: int(dut.fix_done_valid.value), WATCHDOG, f"{name}: answer of the check")
    await ClockCycles(dut.clk, 3)
    answer = [index for index, sample in enumerate(trace) if sample["done"]][-1]
    assert trace[answer]["hold"] == 1, f"{name}: {case} let go before the check was applied"
    assert trace[answer + 1]["hold"] == 0, f"{name}: {case} still held after the check was applied"
    taken = [fix for fix in bench.env.fix_log if fix["op"] == FIX_CHECK and fix["basket"] == target][-1]
    assert all(sample["hold"] for sample in trace if taken["cycle"] <= sample["cycle"] <= trace[answer]["cycle"]), \
        f"{name}: {case} let go while the bank held the check"
    log(dut, f"{name}: {case} held {trace[answer]['cycle'] - taken['cycle']} cycles after the bank took the "
             f"check, let go the cycle after its answer")
    await FallingEdge(dut.clk)
    dut.note_busy.value = 0
    bench.env.fix_latency = (2, 5)
    watcher.cancel()
    after = bench.counts()
    assert after[EV_RETRY] == counts[EV_RETRY], f"{name}: a held command counted RETRY"
    return after


@cocotb.test()
async def test_table_note_hold(dut):
    """A spoiling command announced after the check is sent is held until the check is applied; others run."""
    bench = await setup(dut, 24)
    await bench.bring_up()
    target = 4
    dut.scrub_enable.value = 1
    counts = bench.counts()
    after = await held_check(bench, target, 0, "scrub pass")
    await bench.wait_for(lambda: int(dut.scrub_idle.value), WATCHDOG, "scrubber at rest")
    outcomes = after[EV_PASS] + after[EV_CORRECT] - counts[EV_PASS] - counts[EV_CORRECT]
    assert outcomes == target + 1, f"{outcomes} passes counted for baskets 0 to {target}"
    assert after[EV_CORRECT] == 0, f"after the held commands {after}"
    bench.check_rows(range(POPULATED), "after the held commands")

    # A rebuild's check holds them in the same way
    if bench.shadow:
        await bench.pulse_swap()
        await held_check(bench, 2, 1, "rebuild")
        await bench.wait_for(lambda: int(dut.swap_active.value) == 0, 4 * ROUND_LIMIT, "end of the swap")
        await ClockCycles(dut.clk, 2)
        counts = bench.counts()
        assert counts[EV_SWAP] == 1 and counts[EV_RETRY] == 0, f"after the swap {counts}"
        assert all(bench.read_set_sel()), "a basket stayed on set 0"
        bench.check_rows(range(POPULATED), "after the held rebuild")


@cocotb.test()
async def test_table_note_at_check(dut):
    """A spoiling command announced around the cycle the check is sent either aborts the pass or is held."""
    bench = await setup(dut, 25)
    await bench.bring_up()
    trace = []
    cocotb.start_soon(watch_hold(bench, trace))
    dut.scrub_enable.value = 1
    await bench.hold_pass(2)
    results = {"aborted": 0, "held": 0}
    for offset in range(40):
        await bench.wait_for(lambda: int(dut.pass_open.value) and not bench.env.fix_waiting, WATCHDOG,
                             "open pass")
        await ClockCycles(dut.clk, 10)
        target = bench.status()["basket"]
        counts = bench.counts()
        outcomes = bench.outcomes()
        checks = len([fix for fix in bench.env.fix_log if fix["op"] == FIX_CHECK])

        # Let the barrier clear, then announce a row initialization of the basket a few cycles later
        await FallingEdge(dut.clk)
        bench.hold_barrier(False)
        await ClockCycles(dut.clk, offset)
        start = bench.env.cycle + 1
        await bench.begin_note(HOST_WRITE, TBL_BASKET_INIT, target)
        await bench.wait_for(lambda: bench.outcomes() > outcomes, WATCHDOG, "end of the pass")
        await ClockCycles(dut.clk, 2)
        after = bench.counts()
        aborted = after[EV_RETRY] > counts[EV_RETRY]
        checked = len([fix for fix in bench.env.fix_log if fix["op"] == FIX_CHECK]) > checks
        held = any(holds_since(trace, start))
        first = [sample for sample in trace if sample["cycle"] >= start][0]
        late = not first["open"] or first["basket"] != target or first["done"]
        if late:
            assert checked and not held, f"offset {offset}: a command after the check was applied was held"
            log(dut, f"offset {offset}: check of basket {target} applied by the command, sweep done")
            await FallingEdge(dut.clk)
            dut.note_busy.value = 0
            break
        assert aborted != checked, f"offset {offset}: aborted {aborted}, checked {checked}"
        assert held == checked, f"offset {offset}: checked {checked} but held {held}"
        if checked:
            samples = [sample for sample in trace if sample["cycle"] >= start]
            answer = [index for index, sample in enumerate(samples) if sample["done"]][0]
            assert all(sample["hold"] for sample in samples[1:answer + 1]), \
                f"offset {offset}: the command was not held from its announcement to the check's answer"
            assert not samples[answer + 1]["hold"], f"offset {offset}: the hold stayed after the check's answer"
        results["held" if held else "aborted"] += 1
        log(dut, f"offset {offset}: basket {target} {'held the command' if held else 'aborted'}")

        # Hold the next pass at its barrier, letting an aborted one settle and open again first
        await FallingEdge(dut.clk)
        dut.note_busy.value = 0
        if aborted:
            await bench.wait_for(lambda: int(dut.pass_open.value), WATCHDOG, "retry open")
        bench.hold_barrier(True)
    dut.scrub_enable.value = 0
    assert results["aborted"] and results["held"], f"the offsets did not reach both sides {results}"
    bench.hold_barrier(False)
    await bench.wait_for(lambda: int(dut.scrub_idle.value), WATCHDOG, "scrubber at rest")
    bench.env.check_clean()


@cocotb.test()
async def test_order(dut):
    """Lists out of order, with a duplicate or with a leg past the slice end, count ORDER and are never checked."""
    bench = await setup(dut, 19)
    world = bench.world
    broken = {5: "swapped", 6: "leg past the end", 7: "duplicate"}
    entries5 = world.sets[0][5].entries
    entries5[0], entries5[1] = entries5[1], entries5[0]
    world.sets[0][6].entries[-1] = Entry(world.sets[0][6].entries[-1].slice, 2600, 3)
    world.sets[0][7].entries.insert(1, copy.copy(world.sets[0][7].entries[1]))
    for number in broken:
        assert not sorted_ok(world.sets[0][number].entries)
    await bench.bring_up()
    before = {number: dict(bench.env.rows[number].fields) for number in broken}
    bench.env.on_check = None
    await bench.scrub_until(POPULATED + 2)
    counts = bench.counts()
    assert counts[EV_ORDER] == 3, f"expected three lists out of order, counted {counts}"
    assert counts[EV_RETRY] == 0 and counts[EV_CORRECT] == 0, f"{counts}"
    for number, what in broken.items():
        ops = [fix["op"] for fix in bench.env.fix_log if fix["basket"] == number]
        assert ops[:2] == [FIX_OPEN, FIX_ABORT], f"basket {number} ({what}) saw {ops}"
        assert bench.env.rows[number].fields == before[number], f"basket {number} row changed"
    log(dut, "baskets 5 to 7 aborted for order, the scrubber moved on")


@cocotb.test()
async def test_order_waits_for_barrier(dut):
    """A pass that ends for ORDER holds the next basket back until a drain barrier has passed."""
    bench = await setup(dut, 22)
    broken = 5
    entries = bench.world.sets[0][broken].entries
    entries[0], entries[1] = entries[1], entries[0]
    await bench.bring_up()

    # Hold the barrier from the open of the broken basket's pass
    dut.scrub_enable.value = 1
    await bench.hold_pass(broken)
    await bench.wait_for(lambda: bench.counts()[EV_ORDER] == 1, WATCHDOG, "ORDER")
    await ClockCycles(dut.clk, 200)
    assert not bench.opens_of(broken + 1), "the next basket opened before the drain barrier"
    assert not int(dut.pass_open.value), "a pass is open after ORDER"

    # Release it, and the next basket opens
    released = bench.env.cycle
    bench.hold_barrier(False)
    await bench.wait_for(lambda: bench.opens_of(broken + 1), WATCHDOG, "next basket after the barrier")
    dut.scrub_enable.value = 0
    await bench.wait_for(lambda: int(dut.scrub_idle.value), WATCHDOG, "scrubber at rest")
    opened = bench.opens_of(broken + 1)[0]["cycle"]
    assert opened > released, "the next basket opened before the barrier was released"
    log(dut, f"basket {broken + 1} opened {opened - released} cycles after the barrier was released")
    counts = bench.counts()
    assert counts[EV_ORDER] == 1 and counts[EV_RETRY] == 0 and counts[EV_CORRECT] == 0, f"{counts}"
    assert len(bench.opens_of(broken)) == 1, f"basket {broken} was opened again"
    bench.check_rows(range(POPULATED), "after ORDER")


def mark_speculative(bench, keys, slot):
    for key in keys:
        leg = bench.world.leg(key)
        leg.speculative, leg.slot = True, slot


def slot_answers(answers, slot):
    return [cycle for cycle, view in answers if view.speculative and view.slot == slot]


async def swap_with_releases(bench, holds, release=None):
    """Run a swap with slow reads, holding the listed checks, and return each check with its pass's answers.
    A slot is released in the pass of the given basket after its first answer, timed so that the restart falls
    in the cycle of the next answer due."""
    dut = bench.dut
    env = bench.env
    env.check_holds = dict(holds)
    answered = {}

    def record(fix):
        bench.check_sent_values(fix)
        answered[fix["basket"]] = (fix, list(env.answers))

    env.on_check = record
    env.read_latency = (3, 8)
    env.read_ready_chance = 0.25
    await bench.pulse_swap()
    if release is not None:
        number, slot = release
        await bench.wait_for(lambda: env.pass_state and env.open_basket == number and
                             slot_answers(env.answers, slot), 4 * ROUND_LIMIT,
                             f"first answer in the pass of basket {number}")
        due = [cycle for queue in env.slice_queue for cycle, view in queue if view.speculative and view.slot == slot]
        release_cycle = max(env.cycle + 1, min(due, default=0) - RELEASE_DELAY)
        env.release_plan[release_cycle] |= 1 << slot
        log(dut, f"slot {slot} release planned for cycle {release_cycle}, answers due in cycles {sorted(due)}")
    await bench.wait_for(lambda: int(dut.swap_active.value) == 0, 4 * ROUND_LIMIT, "end of the swap")
    await ClockCycles(dut.clk, 2)
    counts = bench.counts()
    log(dut, f"swap done, pass/correct/retry/swap/order/fx-list {counts}")
    assert counts[EV_SWAP] == 1 and counts[EV_RETRY] == 0 and counts[EV_ORDER] == 0, f"{counts}"
    assert not env.check_holds, f"checks of baskets {sorted(env.check_holds)} were never held"
    return answered


@cocotb.test()
async def test_swap_release_between_reads(dut):
    """A slot released between the reads of a swap pass counts only the reads answered after its restart."""
    bench = await setup(dut, 24)
    await bench.bring_up()
    if not bench.shadow:
        await bench.check_swap_ignored()
        return

    # Read every leg of the longest new list under one slot
    number = max(range(POPULATED), key=lambda basket: len(bench.world.sets[1][basket].entries))
    slot = 3
    mark_speculative(bench, [entry.key for entry in bench.world.sets[1][number].entries], slot)
    log(dut, f"every leg of basket {number} speculative under slot {slot}")
    answered = await swap_with_releases(bench, {}, release=(number, slot))

    # Count only the answers after the release plus the delay
    fix, answers = answered[number]
    released = bench.env.releases[slot][0]
    assert released < fix["cycle"], f"basket {number}: released in cycle {released}, after the check"
    times = slot_answers(answers, slot)
    kept = [cycle for cycle in times if cycle > released + RELEASE_DELAY]
    sent = unpack_counts(fix["slot_count"])[slot]
    log(dut, f"basket {number}: slot {slot} released in cycle {released}, answers in cycles {times}, "
             f"check carries {sent}")
    assert kept and len(kept) < len(times), f"basket {number}: answers {times} do not straddle the restart"
    assert any(cycle > released for cycle in times if cycle not in kept), \
        f"basket {number}: no answer between the release and the restart"
    assert sent == len(kept), f"basket {number}: slot {slot} count {sent}, expected {len(kept)}"
    bench.check_rows(range(POPULATED), "after the swap with a release")


@cocotb.test()
async def test_swap_halted_critical(dut):
    """Swap onto set 1: a halted leg becomes critical, the CU changes, speculative reads set the slot counts."""
    bench = await setup(dut, 14)
    await bench.bring_up()
    if not bench.shadow:
        await bench.check_swap_ignored()
        return

    # Buffer some legs of the new lists at speculative prices in two slots
    speculative = {}
    for number, slot in ((1, 2), (2, 5), (6, 5)):
        entry = bench.world.sets[1][number].entries[0]
        leg = bench.world.leg(entry.key)
        leg.speculative, leg.slot = True, slot
        speculative[number] = slot
    bench.env.read_ready_chance = 0.6
    await bench.pulse_swap()
    await RisingEdge(dut.clk)
    assert int(dut.swap_active.value) == 1 and bench.status()["swapping"] == 1, "swap did not start"
    await ClockCycles(dut.clk, 40)
    await bench.pulse_swap()
    await bench.wait_for(lambda: int(dut.swap_active.value) == 0, 4 * ROUND_LIMIT, "end of the swap")
    await ClockCycles(dut.clk, 2)
    counts = bench.counts()
    log(dut, f"swap done, pass/correct/retry/swap/order/fx-list {counts}")
    assert counts[EV_SWAP] == 1
    assert counts[EV_CORRECT] == 0 and counts[EV_PASS] == 0 and counts[EV_RETRY] == 0
    assert all(bench.read_set_sel()), "a basket stayed on set 0"
    swaps = [fix for fix in bench.env.fix_log if fix["op"] != FIX_ABORT]
    assert all(fix["swap"] for fix in swaps), "a command of the swap was not marked as one"
    assert len([fix for fix in swaps if fix["op"] == FIX_CHECK]) == BASKETS, "not every basket was rebuilt once"
    for number, slot in speculative.items():
        row = bench.env.rows[number]
        assert row.slot_mask >> slot & 1 and row.slot_counts[slot] >= 1, f"basket {number} slot {slot} not set"
    assert bench.env.rows[0].slot_mask == 0
    await ClockCycles(dut.clk, 50)
    assert int(dut.swap_active.value) == 0, "a swap start during the swap was not ignored"
    bench.check_rows(list(range(POPULATED)) + [100, 517, BASKETS - 1], "after the swap")
    halted = bench.own_keys[1]
    assert bench.world.expected(1)["bad_critical"] >= 1, "the halted critical leg is not counted by the model"
    assert not bench.world.leg(halted).fresh


@cocotb.test()
async def test_swap_order_and_retry(dut):
    """A new list out of order leaves its basket rebuilding on the new set; an aborted rebuild runs again."""
    bench = await setup(dut, 20)
    if not bench.shadow:
        await bench.bring_up()
        await bench.check_swap_ignored()
        return
    entries = bench.world.sets[1][2].entries
    entries[0], entries[1] = entries[1], entries[0]
    await bench.bring_up()
    await bench.pulse_swap()
    await bench.hold_pass(4)
    await bench.wait_for(lambda: not bench.env.fix_waiting, WATCHDOG, "open answered")
    await ClockCycles(dut.clk, 10)
    await bench.note(HOST_WRITE, TBL_LEG_CONFIG, 1)
    bench.hold_barrier(False)
    await bench.wait_for(lambda: int(dut.swap_active.value) == 0, 4 * ROUND_LIMIT, "end of the swap")
    await ClockCycles(dut.clk, 2)
    counts = bench.counts()
    log(dut, f"swap done, pass/correct/retry/swap/order/fx-list {counts}")
    assert counts[EV_ORDER] == 1 and counts[EV_RETRY] == 1 and counts[EV_SWAP] == 1, f"{counts}"
    assert all(bench.read_set_sel()), "a basket stayed on set 0"
    assert bench.env.rows[2].rebuilding == 1, "the basket with a list out of order left rebuilding"
    opens = bench.opens_of(4)
    assert len(opens) == 2 and all(fix["swap"] for fix in opens), "basket 4 was not rebuilt again"
    bench.check_rows([number for number in range(POPULATED) if number != 2], "after the swap")


@cocotb.test()
async def test_traffic_and_swap(dut):
    """Scrub and swap while legs tick: no false correction, no lost update."""
    bench = await setup(dut, 15)
    await bench.bring_up()
    keys = sorted(bench.world.legs)
    bench.traffic_on = True
    traffic = cocotb.start_soon(bench.traffic(keys, 4, 20, lag=40))
    await bench.scrub_until(POPULATED + 4)
    counts = bench.counts()
    assert counts[EV_CORRECT] == 0, f"scrub under traffic corrected a consistent basket {counts}"
    log(dut, f"scrub under traffic: {bench.ticks} ticks so far")

    if bench.shadow:
        await bench.pulse_swap()
        await bench.wait_for(lambda: int(dut.swap_active.value) == 0, 4 * ROUND_LIMIT, "end of the swap")
        await ClockCycles(dut.clk, 2)
        log(dut, f"swap under traffic done after {bench.ticks} ticks, counts {bench.counts()}")
        assert bench.counts()[EV_SWAP] == 1
        assert all(bench.read_set_sel())
    else:
        await ClockCycles(dut.clk, 500)

    bench.traffic_on = False
    await traffic
    await bench.settle()
    bench.check_rows(range(POPULATED), "after traffic")


@cocotb.test()
async def test_reset_mid_scrub(dut):
    """Reset in the middle of a pass (and of a swap), then table accesses from the first cycle after it. The init
    sweep leaves every list entry and basket word of both sets at the all-zero code word."""
    bench = await setup(dut, 16)
    await bench.bring_up()
    bench.env.read_latency = (4, 8)
    dut.scrub_enable.value = 1
    await bench.wait_for(lambda: bench.outcomes() >= 2, 40 * WATCHDOG, "two checks")
    if bench.shadow:
        await bench.pulse_swap()
    await bench.wait_for(lambda: int(dut.pass_open.value), WATCHDOG, "an open pass")
    assert int(dut.scrub_idle.value) == 0, "reset did not land inside a pass"
    bench.idle_inputs()
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
        assert int(dut.host_req_ready.value) == 0, "table port ready in reset"
        assert int(dut.fix_req_valid.value) == 0, "pass command offered in reset"
        assert int(dut.leg_req_valid.value) == 0, "leg read offered in reset"
    log(dut, "reset asserted in mid-pass")

    # Offer a table read in the first cycle after reset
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
    await bench.wait_for(lambda: int(dut.host_rsp_valid.value), 8, "host response")
    rsp = HOST_RSP.unpack(int(dut.host_rsp_data.value))
    assert rsp["error"] == 0 and rsp["rdata"] == 0, "basket word survived reset"
    log(dut, f"first table read taken {waited} cycles after reset")
    assert waited > BASKETS, "table read taken before the init sweep ended"
    await bench.wait_init()
    assert int(dut.swap_active.value) == 0 and int(dut.set_sel.value) == 0, "swap state survived reset"
    assert int(dut.pass_open.value) == 0 and bench.status()["swapping"] == 0, "pass state survived reset"
    assert bench.counts() == [0] * EVENTS

    # The sweep clears the lists, then the tables are loaded and the baskets come up again
    for (weight_set, address), word in sorted(bench.entry_words.items())[::7]:
        table = TBL_SCRUB_LIST1 if weight_set else TBL_SCRUB_LIST0
        rsp = await bench.host(HOST_READ, table, address)
        assert rsp["rdata"] == 0 and rsp["ecc_error"] == 0, f"list {weight_set} entry {address} kept after reset"
    await bench.bring_up()
    await bench.scrub_until(POPULATED + 2)
    counts = bench.counts()
    assert counts[EV_CORRECT] == 0 and counts[EV_RETRY] == 0, f"after reset {counts}"
    bench.check_rows(range(POPULATED), "after reset")


async def patrol_from(bench, basket_words, weight_set, address):
    """Stop the patrol and move it to a row, to keep a run over the rows under test short."""
    dut = bench.dut
    patrol = dut.u_scrub.u_patrol
    dut.patrol_interval.value = 0
    await bench.wait_for(lambda: int(patrol.patrol_q.value) == 0, WATCHDOG, "patrol at rest")
    await FallingEdge(dut.clk)
    patrol.patrol_basket_q.value = int(basket_words)
    patrol.patrol_set_q.value = weight_set
    patrol.patrol_addr_q.value = address
    await RisingEdge(dut.clk)


def basket_word(basket):
    return SCRUB_BASKET.pack(cash=basket.cash, first=basket.first, count=len(basket.entries))


@cocotb.test()
async def test_init_sweep(dut):
    """Words of both sets left with errors before a reset are swept to the all-zero code word within 2,100 cycles,
    and neither the host, the passes nor the patrol find an error in them afterwards."""
    bench = await setup(dut, 31)
    bench.env.on_check = None
    rng = bench.rng
    sets = range(2 if bench.shadow else 1)
    lists = sorted({0, 2047, 2048, 30000, 32767, 32768, 38911, 38912, SCRUB_ENTRIES - 1} |
                   {rng.randrange(SCRUB_ENTRIES) for _ in range(40)})
    words = sorted({0, 1023} | {rng.randrange(BASKETS) for _ in range(20)})
    for weight_set in sets:
        for address in lists:
            bench.poke(MEM_LIST, weight_set, address, rng.getrandbits(LIST_CODE) | 1)
        for address in words:
            bench.poke(MEM_BASKET, weight_set, address, rng.getrandbits(BASKET_CODE) | 1)
    log(dut, f"{len(lists)} list entries and {len(words)} basket words of each set filled with noise")

    await bench.reset()
    cycles = 0
    while not int(dut.init_done.value):
        await RisingEdge(dut.clk)
        cycles += 1
        assert cycles < SWEEP_LIMIT, f"init sweep still running after {cycles} cycles"
    log(dut, f"init sweep done {cycles} cycles after reset")
    await ClockCycles(dut.clk, 8)
    for weight_set in sets:
        for address in lists:
            assert bench.peek(MEM_LIST, weight_set, address) == 0, f"list {weight_set} entry {address} not swept"
        for address in words:
            assert bench.peek(MEM_BASKET, weight_set, address) == 0, f"set {weight_set} word {address} not swept"

    for weight_set in sets:
        table = TBL_SCRUB_LIST1 if weight_set else TBL_SCRUB_LIST0
        for address in lists[:6]:
            rsp = await bench.host(HOST_READ, table, address)
            assert (rsp["error"], rsp["ecc_error"], rsp["rdata"]) == (0, 0, 0), f"list {weight_set} {address}: {rsp}"
        for address in words[:6]:
            rsp = await bench.host(HOST_READ, TBL_SCRUB_BASKET, (weight_set << 10) | address)
            assert (rsp["error"], rsp["ecc_error"], rsp["rdata"]) == (0, 0, 0), f"word {weight_set} {address}: {rsp}"

    dut.patrol_interval.value = 1
    await bench.scrub_until(2 * POPULATED)
    await ClockCycles(dut.clk, 1000)
    dut.patrol_interval.value = 0
    assert not bench.reports, f"errors reported after the sweep: {bench.reports[:4]}"
    log(dut, "host reads, passes and the patrol found no error after the sweep")


@cocotb.test()
async def test_correctable_words(dut):
    """A single flipped bit in a list entry or a basket word, planted in the RAM or written with an armed flip, is
    corrected on every read. The passes stay exact, the host reads the corrected word, and each read reports it."""
    bench = await setup(dut, 32)
    world = bench.world
    await bench.bring_up()

    # Plant a data bit, a parity bit and a check bit, and write one entry with an armed flip
    planted_entry = bench.place_of(0, 0, 1)
    flipped_entry = bench.place_of(0, 2)
    bench.plant(MEM_LIST, 0, planted_entry, 7)
    bench.plant(MEM_BASKET, 0, 1, BASKET_CODE - 1)
    bench.plant(MEM_BASKET, 0, 3, SCRUB_BASKET_BITS + 2)
    word = bench.entry_words[(0, flipped_entry)]
    rsp = await bench.host(HOST_WRITE, TBL_SCRUB_LIST0, flipped_entry, word, flip={"valid": 1, "bit0": 20})
    assert rsp["error"] == 0
    assert bench.peek(MEM_LIST, 0, flipped_entry) == ecc.flip(ecc.encode(word, SCRUB_ENTRY_BITS), 20)
    log(dut, "one bit flipped in two list entries and two basket words")

    # The host reads the corrected words
    for address in (planted_entry, flipped_entry):
        rsp = await bench.host(HOST_READ, TBL_SCRUB_LIST0, address)
        assert (rsp["ecc_error"], rsp["rdata"]) == (0, bench.entry_words[(0, address)]), f"entry {address}: {rsp}"
    for number in (1, 3):
        rsp = await bench.host(HOST_READ, TBL_SCRUB_BASKET, number)
        assert (rsp["ecc_error"], rsp["rdata"]) == (0, basket_word(world.sets[0][number])), f"word {number}: {rsp}"
    await ClockCycles(dut.clk, 2)
    assert len(bench.reports) == 4 and not any(report["uncorrectable"] for report in bench.reports), \
        f"host reads reported {bench.reports}"

    # The passes use the corrected words and report every read
    await bench.scrub_until(POPULATED + 2)
    counts = bench.counts()
    assert counts[EV_CORRECT] == 0 and counts[EV_RETRY] == 0 and counts[EV_ORDER] == 0, f"{counts}"
    bench.check_rows(range(POPULATED), "passes over corrected words")
    for memory, address in ((MEM_LIST, planted_entry), (MEM_LIST, flipped_entry), (MEM_BASKET, 1),
                            (MEM_BASKET, 3)):
        found = bench.reports_of(memory, 0, address, uncorrectable=0)
        assert len(found) >= 2, f"memory {memory} address {address} reported {len(found)} times"
    assert bench.peek(MEM_LIST, 0, planted_entry) != ecc.encode(bench.entry_words[(0, planted_entry)],
                                                                 SCRUB_ENTRY_BITS), "a pass wrote an entry back"
    log(dut, f"{len(bench.reports)} corrected reads reported, passes exact")

    # The patrol writes the corrected words back
    clean = {(MEM_LIST, address): ecc.encode(bench.entry_words[(0, address)], SCRUB_ENTRY_BITS)
             for address in (planted_entry, flipped_entry)}
    clean.update({(MEM_BASKET, number): ecc.encode(basket_word(world.sets[0][number]), SCRUB_BASKET_BITS)
                  for number in (1, 3)})
    for start in ((0, 0, min(planted_entry, flipped_entry) - 1), (1, 0, 0)):
        await patrol_from(bench, *start)
        dut.patrol_interval.value = 1
        rows = [key for key in clean if key[0] == (MEM_BASKET if start[0] else MEM_LIST)]
        await bench.wait_for(lambda: all(bench.peek(memory, 0, address) == clean[(memory, address)]
                                         for memory, address in rows), 40 * WATCHDOG, "patrol write-backs")
    dut.patrol_interval.value = 0
    log(dut, "the patrol wrote the four words back")


@cocotb.test()
async def test_patrol_order_and_writeback(dut):
    """The patrol visits the lists of each set and then their basket words, wraps around, reports what it reads
    and writes a corrected word back, while an uncorrectable word is left as it is."""
    bench = await setup(dut, 33)
    await bench.bring_up()
    shadow = bench.shadow
    single, double = [], []
    plan = [(MEM_LIST, 0, SCRUB_ENTRIES - 1, single), (MEM_BASKET, 0, 1021, double), (MEM_BASKET, 0, 1023, single),
            (MEM_LIST, 0, 1, double)]
    if shadow:
        plan += [(MEM_LIST, 1, 0, single), (MEM_BASKET, 1, 0, single), (MEM_BASKET, 1, 1023, single)]
    else:
        plan += [(MEM_BASKET, 0, 0, single)]
    original, planted = {}, {}
    for memory, weight_set, address, kind in plan:
        key = (memory, weight_set, address)
        original[key] = bench.peek(*key)
        width = LIST_CODE if memory == MEM_LIST else BASKET_CODE
        bits = [bench.rng.randrange(width)] if kind is single else bench.rng.sample(range(width), 2)
        planted[key] = ecc.flip(original[key], *bits)
        bench.poke(*key, planted[key])
        kind.append(key)

    async def visit(start, rows):
        await patrol_from(bench, *start)
        dut.patrol_interval.value = 1
        for memory, weight_set, address in rows:
            await bench.wait_for(lambda: bench.reports_of(memory, weight_set, address), 40 * WATCHDOG,
                                 f"patrol report of memory {memory} set {weight_set} row {address}")
        await ClockCycles(dut.clk, 20)

    if shadow:
        await visit((0, 0, SCRUB_ENTRIES - 4), [(MEM_LIST, 0, SCRUB_ENTRIES - 1), (MEM_LIST, 1, 0)])
        await visit((1, 0, 1019), [(MEM_BASKET, 0, 1021), (MEM_BASKET, 0, 1023), (MEM_BASKET, 1, 0)])
        await visit((1, 1, 1020), [(MEM_BASKET, 1, 1023), (MEM_LIST, 0, 1)])
    else:
        await visit((0, 0, SCRUB_ENTRIES - 4), [(MEM_LIST, 0, SCRUB_ENTRIES - 1), (MEM_BASKET, 0, 0)])
        await visit((1, 0, 1019), [(MEM_BASKET, 0, 1021), (MEM_BASKET, 0, 1023), (MEM_LIST, 0, 1)])
    dut.patrol_interval.value = 0

    # Each planted row is reported once, in the order of the walk, with its class
    keys = [(report["mem"], report["set"], report["addr"]) for report in bench.reports]
    if shadow:
        sequence = [(MEM_LIST, 0, SCRUB_ENTRIES - 1), (MEM_LIST, 1, 0), (MEM_BASKET, 0, 1021), (MEM_BASKET, 0, 1023),
                    (MEM_BASKET, 1, 0), (MEM_BASKET, 1, 1023), (MEM_LIST, 0, 1)]
    else:
        sequence = [(MEM_LIST, 0, SCRUB_ENTRIES - 1), (MEM_BASKET, 0, 0), (MEM_BASKET, 0, 1021),
                    (MEM_BASKET, 0, 1023), (MEM_LIST, 0, 1)]
    assert keys == sequence, f"patrol reported {keys}, walk order {sequence}"
    for key in single:
        assert bench.reports_of(*key, uncorrectable=0), f"{key} not reported corrected"
        assert bench.peek(*key) == original[key], f"{key} not written back"
    for key in double:
        assert bench.reports_of(*key, uncorrectable=1), f"{key} not reported uncorrectable"
        assert bench.peek(*key) == planted[key], f"{key} was written"
    log(dut, f"patrol reported {len(keys)} rows in the order of its walk and wrote {len(single)} back")


@cocotb.test()
async def test_patrol_writeback_dropped(dut):
    """A host write that reaches the row between the patrol's read and its write-back drops the write-back, so the
    host's word is kept. The write-back of the next row, which the host did not write, goes ahead."""
    bench = await setup(dut, 34)
    await bench.bring_up()
    patrol = dut.u_scrub.u_patrol
    target, following = bench.place_of(0, 0), bench.place_of(0, 0, 1)
    kept = bench.peek(MEM_LIST, 0, following)
    bench.plant(MEM_LIST, 0, target, 3)
    bench.plant(MEM_LIST, 0, following, 40)

    await patrol_from(bench, 0, 0, target - 2)
    dut.patrol_interval.value = 1
    await bench.wait_for(lambda: int(patrol.patrol_q.value) == 2 and int(patrol.patrol_addr_q.value) == target,
                         WATCHDOG, "patrol read of the target row")
    new_word = Entry(3, 2559, -77, critical=True).word()
    rsp = await bench.host(HOST_WRITE, TBL_SCRUB_LIST0, target, new_word)
    assert rsp["error"] == 0
    log(dut, "host write between the patrol's read and its write-back")
    await bench.wait_for(lambda: bench.reports_of(MEM_LIST, 0, following), WATCHDOG, "patrol of the next row")
    await ClockCycles(dut.clk, 20)
    dut.patrol_interval.value = 0
    assert bench.reports_of(MEM_LIST, 0, target, uncorrectable=0), "target row not reported"
    assert bench.peek(MEM_LIST, 0, target) == ecc.encode(new_word, SCRUB_ENTRY_BITS), "the write-back was not dropped"
    assert bench.peek(MEM_LIST, 0, following) == kept, "the next row was not written back"
    rsp = await bench.host(HOST_READ, TBL_SCRUB_LIST0, target)
    assert (rsp["ecc_error"], rsp["rdata"]) == (0, new_word)


@cocotb.test()
async def test_uncorrectable_entry_and_word(dut):
    """Two flipped bits in a list entry or a basket word end the pass without a check, count no outcome, wait for a
    drain barrier and go on with the next basket. The host reads the stored data bits with ECC_ERROR, and after
    the host rewrites the words the baskets are checked again."""
    bench = await setup(dut, 35)
    world = bench.world
    await bench.bring_up()
    bad_entry = bench.place_of(0, 3, 1)
    bench.plant(MEM_LIST, 0, bad_entry, 2, 30)
    word5 = basket_word(world.sets[0][5])
    rsp = await bench.host(HOST_WRITE, TBL_SCRUB_BASKET, 5, word5, flip={"valid": 1, "two": 1, "bit0": 0, "bit1": 99})
    assert bench.peek(MEM_BASKET, 0, 5) == ecc.flip(ecc.encode(word5, SCRUB_BASKET_BITS), 0, 99)
    bench.env.rows[3].fields["nav_bid0"] += 5
    bench.env.rows[5].fields["coverage"] += 1
    before = {number: dict(bench.env.rows[number].fields) for number in (3, 5)}

    # Hold the barrier from the open of basket 3, whose pass ends on the bad entry
    dut.scrub_enable.value = 1
    await bench.hold_pass(3)
    await bench.wait_for(lambda: [fix for fix in bench.env.fix_log if fix["basket"] == 3 and fix["op"] == FIX_ABORT],
                         WATCHDOG, "abort of basket 3")
    await ClockCycles(dut.clk, 200)
    assert not bench.opens_of(4), "the next basket opened before the drain barrier"
    bench.hold_barrier(False)
    await bench.wait_for(lambda: bench.opens_of(4), WATCHDOG, "next basket after the barrier")
    dut.scrub_enable.value = 0
    await bench.wait_for(lambda: int(dut.scrub_idle.value), WATCHDOG, "scrubber at rest")
    await bench.scrub_until(bench.outcomes() + POPULATED + 2)
    counts = bench.counts()
    assert counts[EV_ORDER] == 0 and counts[EV_RETRY] == 0 and counts[EV_CORRECT] == 0, f"{counts}"
    for number in (3, 5):
        ops = [fix["op"] for fix in bench.env.fix_log if fix["basket"] == number]
        assert FIX_CHECK not in ops and ops[:2] == [FIX_OPEN, FIX_ABORT], f"basket {number} saw {ops}"
        assert bench.env.rows[number].fields == before[number], f"basket {number} row changed"
    assert bench.reports_of(MEM_LIST, 0, bad_entry, uncorrectable=1), "bad entry not reported"
    assert bench.reports_of(MEM_BASKET, 0, 5, uncorrectable=1), "bad word not reported"
    log(dut, "baskets 3 and 5 ended without a check and the scrubber moved on")

    # The host reads the stored data bits
    rsp = await bench.host(HOST_READ, TBL_SCRUB_LIST0, bad_entry)
    stored = bench.peek(MEM_LIST, 0, bad_entry) & ((1 << SCRUB_ENTRY_BITS) - 1)
    assert (rsp["error"], rsp["ecc_error"], rsp["rdata"]) == (0, 1, stored), f"entry read {rsp}"
    rsp = await bench.host(HOST_READ, TBL_SCRUB_BASKET, 5)
    stored = bench.peek(MEM_BASKET, 0, 5) & ((1 << SCRUB_BASKET_BITS) - 1)
    assert (rsp["error"], rsp["ecc_error"], rsp["rdata"]) == (0, 1, stored), f"word read {rsp}"

    # Rewrite the words, and both baskets are corrected in the next round
    await bench.host(HOST_WRITE, TBL_SCRUB_LIST0, bad_entry, bench.entry_words[(0, bad_entry)])
    await bench.host(HOST_WRITE, TBL_SCRUB_BASKET, 5, word5)
    await bench.scrub_until(bench.outcomes() + BASKETS)
    assert bench.counts()[EV_CORRECT] == 2, f"{bench.counts()}"
    bench.check_rows(range(POPULATED), "after the repair")


@cocotb.test()
async def test_leg_ecc_bad_retry(dut):
    """A scrub read answered with an uncorrectable leg word ends the pass without a check and counts RETRY. The
    scrubber goes on with the next basket and checks the basket again in the next round."""
    bench = await setup(dut, 36)
    await bench.bring_up()
    bad = bench.own_keys[2]
    holders = [number for number, _ in bench.world.members(bad)]
    assert holders == [2], f"leg {bad} is in baskets {holders}"
    bench.env.bad_legs = {bad}
    bench.env.rows[2].fields["nav_ask0"] += 9
    before = dict(bench.env.rows[2].fields)
    await bench.scrub_until(POPULATED + 2)
    counts = bench.counts()
    assert counts[EV_RETRY] == 1 and counts[EV_CORRECT] == 0 and counts[EV_ORDER] == 0, f"{counts}"
    ops = [(fix["basket"], fix["op"]) for fix in bench.env.fix_log if fix["basket"] in (2, 3)]
    assert ops[:4] == [(2, FIX_OPEN), (2, FIX_ABORT), (3, FIX_OPEN), (3, FIX_CHECK)], f"passes {ops}"
    assert bench.env.rows[2].fields == before, "basket 2 changed"

    # The next round checks it
    bench.env.bad_legs = set()
    await bench.scrub_until(bench.outcomes() + BASKETS)
    assert bench.counts()[EV_CORRECT] == 1 and bench.counts()[EV_RETRY] == 1, f"{bench.counts()}"
    bench.check_rows(range(POPULATED), "after the next round")


@cocotb.test()
async def test_rebuild_passes(dut):
    """A pass over a rebuilding basket is a rebuild. Its check always writes, sets the slot mask and counts and
    clears rebuilding, and counts neither PASS nor CORRECT. One that ends without a check leaves the basket
    rebuilding for the next round."""
    bench = await setup(dut, 37)
    await bench.bring_up()
    rows = bench.env.rows
    rebuilding = [0, 1, 2, 4, 6]
    for number in rebuilding:
        rows[number].rebuilding = 1
    rows[1].fields["nav_bid0"] += 3
    rows[3].fields["coverage"] += 2
    speculative = [entry.key for entry in bench.world.sets[0][6].entries if not entry.etf][:2]
    mark_speculative(bench, speculative, 5)
    bench.env.rows[6].fields = bench.world.expected(6)
    bad_entry = bench.place_of(0, 4)
    bench.plant(MEM_LIST, 0, bad_entry, 5, 6)

    await bench.scrub_until(POPULATED + 2)
    counts = bench.counts()
    checks = {fix["basket"]: fix for fix in bench.env.fix_log if fix["op"] == FIX_CHECK and fix["basket"] < POPULATED}
    assert counts[EV_CORRECT] == 1, f"only basket 3 is corrected, counted {counts}"
    assert bench.env.rebuilds == 4, f"{bench.env.rebuilds} rebuilds"
    for number in (0, 1, 2, 6):
        assert checks[number]["rebuild"] == 1 and rows[number].rebuilding == 0, f"basket {number} not rebuilt"
    assert 4 not in checks and rows[4].rebuilding == 1, "basket 4 left its rebuild"
    assert unpack_counts(checks[6]["slot_count"])[5] == len(speculative), "slot counts of the rebuild"
    assert rows[6].slot_counts[5] == len(speculative) and rows[6].slot_mask >> 5 & 1, "mask of the rebuild"
    assert counts[EV_PASS] >= POPULATED - 5, f"{counts}"
    log(dut, f"four baskets rebuilt, basket 4 still rebuilding, outcomes {counts}")

    # Repair the entry, and the next round rebuilds basket 4
    await bench.host(HOST_WRITE, TBL_SCRUB_LIST0, bad_entry, bench.entry_words[(0, bad_entry)])
    rebuilds = bench.env.rebuilds
    await bench.scrub_until(bench.outcomes() + BASKETS)
    assert bench.env.rebuilds == rebuilds + 1 and rows[4].rebuilding == 0
    for key in speculative:
        bench.world.leg(key).speculative = False
    rows[6].slot_mask = 0
    bench.check_rows(range(POPULATED), "after the rebuilds")


@cocotb.test()
async def test_swap_bad_words(dut):
    """A swap pass that meets an uncorrectable entry or basket word of the new set leaves its basket on the new set
    and rebuilding. Once the host rewrites the words, the next ordinary pass over the basket is a rebuild."""
    bench = await setup(dut, 38)
    if not bench.shadow:
        await bench.bring_up()
        await bench.check_swap_ignored()
        return
    world = bench.world
    await bench.bring_up()
    bad_entry = bench.place_of(1, 2, 1)
    bench.plant(MEM_LIST, 1, bad_entry, 11, 47)
    bench.plant(MEM_BASKET, 1, 6, 3, 64)
    await bench.pulse_swap()
    await bench.wait_for(lambda: int(dut.swap_active.value) == 0, 4 * ROUND_LIMIT, "end of the swap")
    await ClockCycles(dut.clk, 2)
    counts = bench.counts()
    assert counts[EV_SWAP] == 1 and counts[EV_ORDER] == 0 and counts[EV_RETRY] == 0, f"{counts}"
    assert all(bench.read_set_sel()), "a basket stayed on set 0"
    for number in (2, 6):
        ops = [fix["op"] for fix in bench.env.fix_log if fix["basket"] == number]
        assert ops == [FIX_OPEN, FIX_ABORT], f"basket {number} saw {ops}"
        assert bench.env.rows[number].rebuilding == 1, f"basket {number} left rebuilding"
    assert bench.reports_of(MEM_LIST, 1, bad_entry, uncorrectable=1), "bad entry of set 1 not reported"
    assert bench.reports_of(MEM_BASKET, 1, 6, uncorrectable=1), "bad word of set 1 not reported"
    bench.check_rows([number for number in range(POPULATED) if number not in (2, 6)], "after the swap")

    # Repair both words, and the next round rebuilds the two baskets
    await bench.host(HOST_WRITE, TBL_SCRUB_LIST1, bad_entry, bench.entry_words[(1, bad_entry)])
    await bench.host(HOST_WRITE, TBL_SCRUB_BASKET, (1 << 10) | 6, basket_word(world.sets[1][6]))
    rebuilds = bench.env.rebuilds
    await bench.scrub_until(BASKETS)
    assert bench.env.rebuilds == rebuilds + 2, f"{bench.env.rebuilds - rebuilds} rebuilds in the round"
    assert bench.counts()[EV_CORRECT] == 0, f"{bench.counts()}"
    bench.check_rows(range(POPULATED), "after the rebuilds")


@cocotb.test()
async def test_patrol_forced_during_pass(dut):
    """The patrol takes a forced list cycle when a long pass keeps the list port busy, delaying the pass by at most
    one read in 65. The pass stays exact and within its bound."""
    bench = await setup(dut, 39)
    basket = bench.world.sets[0][5]
    keys = {entry.key for entry in basket.entries}
    while len(keys) < 300:
        key = (bench.rng.randrange(4), bench.rng.randrange(2560))
        if key in keys:
            continue
        keys.add(key)
        bid, ask = random_price(bench.rng)
        bench.world.legs.setdefault(key, Leg(bid, ask, True))
        basket.entries.append(Entry(key[0], key[1], random_weight(bench.rng)))
    basket.entries = in_list_order(basket.entries)
    await bench.bring_up()

    forced = []

    async def count_forced():
        while True:
            await RisingEdge(dut.clk)
            if int(dut.u_scrub.u_patrol.patrol_force.value):
                forced.append(bench.env.cycle)

    watcher = cocotb.start_soon(count_forced())
    dut.patrol_interval.value = 1
    await bench.scrub_until(POPULATED + 2)
    dut.patrol_interval.value = 0
    watcher.cancel()
    checks = [fix for fix in bench.env.fix_log if fix["op"] == FIX_CHECK and fix["basket"] == 5]
    opens = bench.opens_of(5)
    entries = len(basket.entries)
    assert checks and forced, f"{len(checks)} checks of basket 5, {len(forced)} forced patrol cycles"
    for fix in checks:
        assert fix["read_span"] <= entries + entries // 65 + 2, f"{entries} reads took {fix['read_span']} cycles"
    span = checks[0]["cycle"] - opens[0]["cycle"]
    assert span <= 2 * entries + 2048, f"pass of {entries} entries took {span} cycles"
    assert not bench.reports, f"clean tables reported {bench.reports[:4]}"
    counts = bench.counts()
    assert counts[EV_CORRECT] == 0 and counts[EV_RETRY] == 0, f"{counts}"
    bench.check_rows(range(POPULATED), "passes beside the patrol")
    log(dut, f"{len(forced)} forced patrol cycles, basket 5 read in {checks[0]['read_span']} cycles")
