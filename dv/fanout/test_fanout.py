"""Fan-out engine testbench: list ECC on walks, host commands and the patrol."""

import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

import ecc
from fanout_model import (
    CODE_BITS, ECC_MEM_LIST, ENTRY, ENTRY_BITS, ENTRY_ETF, ENTRY_FX, ENTRY_NORMAL, FRESH_GAIN, FRESH_LOSS, FRESH_SAME,
    GROUPS, HOST_INSERT, HOST_READ, HOST_REQ, HOST_RSP, HOST_WRITE, LIST_ROWS, PATROL_WAIT, REPORT, REPORTS, ROW_BITS,
    TBL_LIST0, TBL_LIST1, UPD, UPD_BASIS, UPD_STATUS, UPD_TICK, UPD_UNDO, WALK, WALK_BASIS, WALK_LATENCY, WALK_STATUS,
    WALK_TICK, WALK_UNDO, ListMemory, Lists, host_row, make_walk, split_row, walk_result, walk_row_cycles)

SWEEP_CYCLES = LIST_ROWS


class Watchdog(Exception):
    pass


class FanoutEnv:
    """Clock, reset, walk driver, host port and monitors of one fan-out engine."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.walks = deque()
        self.accepted = []
        self.updates = ([], [])
        self.reports = []
        self.inhibits = []
        self.patrol = []
        self.forced = 0
        self.ready_probability = 1.0
        self.sets = 1
        self.memory = None

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        for name in ("walk_valid", "walk_data", "host_req_valid", "host_req", "set_sel", "swap_active", "epoch",
                     "patrol_interval"):
            getattr(dut, name).value = 0
        dut.upd0_ready.value = 1
        dut.upd1_ready.value = 1
        dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        self.sets = 2 if dut.shadow_built.value == 1 else 1
        assert len(dut.upd0_data) == UPD.width and len(dut.walk_data) == WALK.width, "port widths differ from the model"
        self.memory = ListMemory(self.sets)
        cocotb.start_soon(self._monitor())
        cocotb.start_soon(self._drive_walks())
        waited = 0
        while dut.init_done.value == 0:
            await RisingEdge(dut.clk)
            waited += 1
            if waited > SWEEP_CYCLES + 100:
                raise Watchdog("init sweep did not finish")
        self.init_cycles = waited
        dut._log.info("init sweep done %d cycles after reset, %d list sets", waited, self.sets)

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    # Monitors

    async def _monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            for port, (valid, ready, data) in enumerate(
                    ((dut.upd0_valid, dut.upd0_ready, dut.upd0_data), (dut.upd1_valid, dut.upd1_ready, dut.upd1_data))):
                if valid.value == 1 and ready.value == 1:
                    update = UPD.unpack(data.value.to_unsigned())
                    update["cycle"] = self.cycle
                    self.updates[port].append(update)
            reports = dut.report.value.to_unsigned()
            for index in range(REPORTS):
                report = REPORT.unpack(reports >> (index * REPORT.width))
                if report["valid"]:
                    report["cycle"] = self.cycle
                    report["place"] = index
                    self.reports.append(report)
            if dut.inhibit_valid.value == 1:
                self.inhibits.append((self.cycle, dut.inhibit_epoch.value.to_unsigned()))
            if dut.patrol_grant.value == 1:
                self.patrol.append(dict(cycle=self.cycle, write=int(dut.patrol_write.value),
                                        forced=int(dut.patrol_force.value), set=int(dut.patrol_set.value),
                                        row=dut.patrol_row.value.to_unsigned()))
            ready = self.rng.random() < self.ready_probability
            dut.upd0_ready.value = int(ready or self.rng.random() < 0.5)
            dut.upd1_ready.value = int(ready or self.rng.random() < 0.5)

    def clear(self):
        self.accepted.clear()
        self.updates[0].clear()
        self.updates[1].clear()
        self.reports.clear()
        self.inhibits.clear()
        self.patrol.clear()

    # Walks

    def send(self, walk):
        self.walks.append(walk)

    async def _drive_walks(self):
        dut = self.dut
        current = None
        while True:
            await RisingEdge(dut.clk)
            if current is not None and dut.walk_valid.value == 1 and dut.walk_ready.value == 1:
                current["accepted_at"] = self.cycle
                self.accepted.append(current)
                current = None
            if current is None and self.walks:
                current = self.walks.popleft()
                dut.walk_data.value = WALK.pack(**current)
            dut.walk_valid.value = int(current is not None)

    async def settle(self, limit=20000):
        """Wait until every walk has been taken and the engine holds no work."""
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if (not self.walks and self.dut.walk_valid.value == 0 and self.dut.busy.value.to_unsigned() == 0
                    and self.dut.upd0_valid.value == 0 and self.dut.upd1_valid.value == 0):
                await self.cycles(4)
                return
        raise Watchdog("engine did not settle")

    async def walk_all(self, walks):
        for walk in walks:
            self.send(walk)
        await self.settle()

    async def start_swap(self, set_sel):
        """Select each basket's list set, raise swap_active and start from clean records."""
        self.dut.set_sel.value = sum(bit << index for index, bit in enumerate(set_sel))
        self.dut.swap_active.value = 1
        await self.cycles(2)
        self.clear()

    # Host port

    async def host(self, op, table, addr, wdata=0, flips=(), limit=400):
        dut = self.dut
        request = dict(op=op, table=table, addr=addr, wdata=wdata)
        if flips:
            request.update(flip_valid=1, bit0=flips[0], flip_two=int(len(flips) > 1),
                           bit1=flips[1] if len(flips) > 1 else 0)
        dut.host_req.value = HOST_REQ.pack(**request)
        dut.host_req_valid.value = 1
        for _ in range(limit):
            await RisingEdge(dut.clk)
            if dut.host_req_ready.value == 1:
                break
        else:
            raise Watchdog("host command not taken")
        taken = self.cycle
        dut.host_req_valid.value = 0
        for _ in range(limit):
            if dut.host_rsp_valid.value == 1:
                rsp = HOST_RSP.unpack(dut.host_rsp.value.to_unsigned())
                rsp["taken"] = taken
                rsp["latency"] = self.cycle - taken
                return rsp
            await RisingEdge(dut.clk)
        raise Watchdog("host command not answered")

    async def write_row(self, set_index, row, word, flips=()):
        rsp = await self.host(HOST_WRITE, TBL_LIST0 + set_index, row, word, flips)
        assert rsp["error"] == 0 and rsp["ecc_error"] == 0
        self.memory.write(set_index, row, word, flips)

    async def load(self, lists, set_index=0, first_row=0, flips=None):
        """Write a set of lists, each row with the bits that flips gives for it (a dict by row)."""
        pointers, rows = lists.layout(first_row)
        for row, word in rows.items():
            await self.write_row(set_index, row, word, (flips or {}).get(row, ()))
        return pointers

    async def patrol_round(self, interval=1, limit=400_000):
        """Run the patrol over every row of both sets once, from where it stands."""
        total = self.sets * LIST_ROWS
        self.dut.patrol_interval.value = interval
        reads = 0
        seen = len(self.patrol)
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            while seen < len(self.patrol):
                reads += 1 - self.patrol[seen]["write"]
                seen += 1
            if reads == total:
                break
        else:
            raise Watchdog(f"patrol read {reads} of {total} rows")
        self.dut.patrol_interval.value = 0
        await self.cycles(8)
        self.dut._log.info("patrol round of %d rows done", total)


async def two_set_env(dut, seed):
    """A started bench with both list sets, or None on the lean build."""
    env = FanoutEnv(dut, seed=seed)
    await env.start()
    if env.sets == 1:
        dut._log.info("lean build: no second list set")
        return None
    return env


def random_entry(rng, basket):
    """A normal entry of any group, the ETF entry of the dollar group, or an FX entry of a foreign group."""
    pick = rng.random()
    if pick < 0.1:
        kind, group = ENTRY_ETF, 0
    elif pick < 0.2:
        kind, group = ENTRY_FX, rng.randrange(1, GROUPS)
    else:
        kind, group = ENTRY_NORMAL, rng.randrange(GROUPS)
    return dict(basket=basket, weight=rng.randint(-2**31, 2**31 - 1), critical=int(rng.random() < 0.3),
                kind=kind, group=group)


def random_lists(rng, legs, low=1, high=40):
    lists = Lists()
    for leg in legs:
        for basket in sorted(rng.sample(range(1024), rng.randint(low, high))):
            entry = random_entry(rng, basket)
            lists.add(leg, **entry)
    return lists


def random_walk(rng, leg, pointers, epoch=0, pointers1=None):
    kind = rng.choice([WALK_TICK, WALK_TICK, WALK_UNDO, WALK_STATUS])
    return make_walk(leg, pointers[leg], kind=kind, d_bid=rng.randint(-2**32, 2**32 - 1),
                     d_ask=rng.randint(-2**32, 2**32 - 1), etf_bid=rng.randint(-2**31, 2**31 - 1),
                     etf_ask=rng.randint(-2**31, 2**31 - 1), fresh=rng.choice([FRESH_SAME, FRESH_GAIN, FRESH_LOSS]),
                     epoch=epoch, tag=rng.getrandbits(8), spec=rng.getrandbits(1), slot=rng.getrandbits(3),
                     slot_first=rng.getrandbits(1), mark=rng.getrandbits(1), mark_pass=rng.getrandbits(4),
                     pointers1=pointers1[leg] if pointers1 else None)


def strip(update):
    return {key: value for key, value in update.items() if key != "cycle"}


def check_walks(env, walks, **options):
    """Compare every update and every walk report with the model, walk by walk in order."""
    want_ports = ([], [])
    want_reports = []
    for walk in walks:
        ports, reports = walk_result(walk, env.memory, **options)
        want_ports[0].extend(ports[0])
        want_ports[1].extend(ports[1])
        want_reports.extend(reports)
    for port in range(2):
        got = [strip(u) for u in env.updates[port]]
        assert len(got) == len(want_ports[port]), \
            f"port {port}: {len(got)} updates, want {len(want_ports[port])}"
        for index, (g, w) in enumerate(zip(got, want_ports[port])):
            assert g == w, f"port {port} update {index}: got {g}, want {w}"
    got_reports = [(r["uncorrectable"], r["set"], r["addr"]) for r in env.reports if r["place"] < 2]
    want = [(r["uncorrectable"], r["set"], r["addr"]) for r in want_reports]
    assert Counter(got_reports) == Counter(want), f"walk reports {sorted(got_reports)}, want {sorted(want)}"
    for report in env.reports:
        assert report["mem"] == ECC_MEM_LIST and report["slice"] == 0
    env.dut._log.info("%d walks, %d and %d updates, %d walk reports match the model", len(walks),
                      len(want_ports[0]), len(want_ports[1]), len(want))


def single_flip(rng, count):
    """A flip of one bit in a data, check or parity position of either entry."""
    entry = rng.randrange(2) if count == 2 else 0
    return (entry * CODE_BITS + rng.randrange(CODE_BITS),)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_init_sweep(dut):
    """The sweep leaves the all-zero code word in every row of both sets, and the patrol finds nothing."""
    env = FanoutEnv(dut)
    await env.start()
    assert SWEEP_CYCLES <= env.init_cycles <= SWEEP_CYCLES + 2, f"init sweep took {env.init_cycles} cycles"
    for set_index in range(env.sets):
        for row in (0, 1, 2559, 2560, 5119, 5120, LIST_ROWS - 1):
            rsp = await env.host(HOST_READ, TBL_LIST0 + set_index, row)
            assert (rsp["error"], rsp["ecc_error"], rsp["rdata"]) == (0, 0, 0), f"set {set_index} row {row}: {rsp}"
    await env.patrol_round()
    assert not env.reports, f"reports after the sweep: {env.reports[:4]}"
    assert all(not p["write"] for p in env.patrol), "patrol wrote a clean row back"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_correctable_walks(dut):
    """Single-bit errors in data, check and parity bits walk like clean rows, and the patrol repairs them."""
    env = FanoutEnv(dut, seed=2)
    await env.start()
    env.ready_probability = 0.6
    rng = env.rng
    legs = list(range(12))
    lists = random_lists(rng, legs)
    _, rows = lists.layout()
    flips = {row: single_flip(rng, 2 if (word >> ENTRY_BITS) else 1) for row, word in rows.items()
             if rng.random() < 0.6}
    pointers = await env.load(lists, flips=flips)
    bad = env.memory.bad_rows()
    dut._log.info("%d of %d rows hold a single-bit error", len(bad), len(rows))
    assert len(bad) == len(flips)

    env.clear()
    walks = [random_walk(rng, rng.choice(legs), pointers) for _ in range(60)]
    await env.walk_all(walks)
    check_walks(env, walks)
    assert not env.inhibits, "a corrected entry raised the inhibit"

    # Repair by the patrol, then a round that finds nothing
    env.clear()
    await env.patrol_round(interval=2)
    found = sorted((r["set"], r["addr"] >> 1) for r in env.reports)
    want = sorted((s, row) for s, row in bad for _, status in env.memory.entries(s, row) if status != ecc.CLEAN)
    assert found == want, f"patrol found {found}, want {want}"
    assert all(r["place"] >= 2 and not r["uncorrectable"] for r in env.reports)
    written = sorted((p["set"], p["row"]) for p in env.patrol if p["write"])
    assert written == sorted(bad), f"patrol wrote back {written}, want {sorted(bad)}"
    for set_index, row in bad:
        assert env.memory.repair(set_index, row)
    env.clear()
    await env.patrol_round(interval=2)
    assert not env.reports, f"second round found {env.reports[:4]}"
    assert not any(p["write"] for p in env.patrol)

    env.clear()
    await env.walk_all(walks)
    check_walks(env, walks)
    assert not env.reports


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_uncorrectable_entry(dut):
    """A two-bit error skips exactly its entry, reports it and raises the inhibit before any later update."""
    env = FanoutEnv(dut, seed=3)
    await env.start()
    rng = env.rng
    lists = Lists()
    for basket in range(0, 90, 10):
        lists.add(1, **random_entry(rng, basket))
    for basket in (3, 4, 5, 6):
        lists.add(2, **random_entry(rng, basket))
    for basket in (7, 8, 9):
        lists.add(3, **random_entry(rng, basket))
    for basket in (100, 200, 300):
        lists.add(4, **random_entry(rng, basket))
    pointers, _ = lists.layout()
    row3, count3 = pointers[3]
    # Leg 1 loses entry 3, leg 2 has both entries of its first row corrected, leg 3 has a two-bit error in the
    # unused half of its last row, which its walks never read, and leg 4 loses entry 0
    flips = {pointers[1][0] + 1: (CODE_BITS + 2, CODE_BITS + 40), pointers[2][0]: (7, CODE_BITS + 44),
             row3 + count3 // 2: (CODE_BITS + 1, CODE_BITS + 9), pointers[4][0]: (7, 8)}
    await env.load(lists, flips=flips)
    dut._log.info("planted rows %s", {row: [s for _, s in env.memory.entries(0, row)] for row in flips})

    for leg, lost in ((1, 3), (2, None), (3, None), (4, 0)):
        env.clear()
        dut.epoch.value = leg % 4
        walk = random_walk(rng, leg, pointers, epoch=0)
        walk["kind"] = WALK_TICK
        env.send(walk)
        await env.settle()
        check_walks(env, [walk])
        if lost is None:
            assert not env.inhibits, "the inhibit rose without a lost entry"
            continue
        assert env.inhibits, "no inhibit for a lost entry"
        first = env.inhibits[0]
        assert first[1] == leg % 4, f"inhibit epoch {first[1]}, want the current epoch {leg % 4}"
        later = [u["cycle"] for port in range(2) for u in env.updates[port]
                 if [e["basket"] for e in lists.entries[leg]].index(u["basket"]) > lost]
        if later:
            assert first[0] <= min(later), f"inhibit at {first[0]}, a later update left at {min(later)}"
        report = [r for r in env.reports if r["uncorrectable"]]
        assert report and report[0]["cycle"] <= first[0] + 1
        dut._log.info("leg %d: entry %d lost, inhibit at cycle %d, first later update at %s", leg, lost,
                      first[0], min(later) if later else None)

    # The patrol reports every planted row and writes back only the row without an uncorrectable entry
    env.clear()
    last = max(flips)
    dut.patrol_interval.value = 1
    for _ in range(4 * (last + 2) + 100):
        await RisingEdge(dut.clk)
        if any(not p["write"] and p["row"] > last for p in env.patrol):
            break
    dut.patrol_interval.value = 0
    await env.cycles(8)
    got = sorted((r["addr"], r["uncorrectable"]) for r in env.reports)
    want = sorted((2 * row + k, int(s == ecc.UNCORRECTABLE)) for row in flips
                  for k, (_, s) in enumerate(env.memory.entries(0, row)) if s != ecc.CLEAN)
    assert got == want, f"patrol reports {got}, want {want}"
    written = sorted(p["row"] for p in env.patrol if p["write"])
    assert written == [row for row in sorted(flips) if env.memory.repair(0, row)], f"patrol wrote back {written}"
    assert not env.inhibits, "a patrol read raised the inhibit"
    dut._log.info("patrol reported %d entries and wrote back rows %s", len(got), written)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_host_reads(dut):
    """Host reads return corrected entries, or the stored bits with ECC_ERROR, and injection counts row bits."""
    env = FanoutEnv(dut, seed=4)
    await env.start()
    rng = env.rng
    cases = [
        ("data bit of entry 0", (5,)),
        ("check bit of entry 1", (CODE_BITS + ENTRY_BITS + 1,)),
        ("parity bit of entry 0", (CODE_BITS - 1,)),
        ("parity bit of entry 1", (ROW_BITS - 1,)),
        ("one bit in each entry", (3, CODE_BITS + 20)),
        ("two bits of entry 1", (CODE_BITS + 10, CODE_BITS + 30)),
        ("two bits of entry 0", (0, ENTRY_BITS - 1)),
        ("bit past the row", (ROW_BITS,)),
        ("second bit past the row", (17, 255)),
        ("same bit twice", (9, 9)),
    ]
    for index, (name, bits) in enumerate(cases):
        set_index = index % env.sets
        row = rng.randrange(LIST_ROWS)
        word = host_row(random_entry(rng, rng.randrange(1024)), random_entry(rng, rng.randrange(1024)))
        rsp = await env.host(HOST_WRITE, TBL_LIST0 + set_index, row, word, bits)
        assert rsp["error"] == 0 and rsp["latency"] == 3
        env.memory.write(set_index, row, word, bits)
        entries = env.memory.entries(set_index, row)
        env.clear()
        rsp = await env.host(HOST_READ, TBL_LIST0 + set_index, row)
        await env.cycles(3)
        want_data = entries[0][0] | (entries[1][0] << ENTRY_BITS)
        want_bad = any(s == ecc.UNCORRECTABLE for _, s in entries)
        assert rsp["error"] == 0 and rsp["latency"] == 3
        assert rsp["rdata"] == want_data, f"{name}: read {rsp['rdata']:x}, want {want_data:x}"
        assert rsp["ecc_error"] == int(want_bad), f"{name}: ECC_ERROR {rsp['ecc_error']}"
        if not want_bad:
            assert split_row(rsp["rdata"]) == split_row(word)
        got = sorted((r["addr"], r["uncorrectable"], r["set"]) for r in env.reports)
        want = sorted((row * 2 + k, int(s == ecc.UNCORRECTABLE), set_index) for k, (_, s) in enumerate(entries)
                      if s != ecc.CLEAN)
        assert got == want, f"{name}: reports {got}, want {want}"
        assert all(r["place"] >= 2 for r in env.reports)
        assert not env.inhibits, "a host read raised the inhibit"
        dut._log.info("%s: %s, ECC_ERROR %d", name, [s for _, s in entries], rsp["ecc_error"])

    # Refused commands touch nothing
    for op, table, addr in ((HOST_READ, TBL_LIST0, LIST_ROWS), (HOST_INSERT, TBL_LIST0, 0), (HOST_READ, 5, 0)) + \
            (((HOST_WRITE, TBL_LIST1, 0),) if env.sets == 1 else ()):
        rsp = await env.host(op, table, addr, 1, (3,))
        assert rsp["error"] == 1 and rsp["ecc_error"] == 0 and rsp["rdata"] == 0
    rsp = await env.host(HOST_READ, TBL_LIST0, 0)
    assert rsp["rdata"] == 0 and rsp["ecc_error"] == 0


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_hot_leg_rate(dut):
    """A leg on all 1,024 baskets sends two updates a cycle, and a corrected row costs one cycle."""
    env = FanoutEnv(dut, seed=5)
    await env.start()
    rng = env.rng
    lists = Lists()
    for basket in range(1024):
        lists.add(7, **random_entry(rng, basket))
    pointers = await env.load(lists)
    spans = []
    for errors in (0, 4):
        for row in rng.sample(range(1, 512), errors):
            await env.write_row(0, row, host_row(*[ENTRY.unpack(d) for d, _ in env.memory.entries(0, row)]),
                                single_flip(rng, 2))
        env.clear()
        walk = random_walk(rng, 7, pointers)
        env.send(walk)
        await env.settle()
        check_walks(env, [walk])
        first = min(env.updates[0][0]["cycle"], env.updates[1][0]["cycle"])
        last = max(env.updates[0][-1]["cycle"], env.updates[1][-1]["cycle"])
        latency = first - env.accepted[0]["accepted_at"]
        spans.append(last - first + 1)
        dut._log.info("%d corrected rows: first update %d cycles after the walk, updates span %d cycles", errors,
                      latency, last - first + 1)
        assert latency <= WALK_LATENCY
        assert last - first + 1 <= 512 + errors
    assert spans[0] == 512


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_patrol_under_load(dut):
    """Under a continuous walk load the patrol takes forced slots, at most one in 65 cycles."""
    env = FanoutEnv(dut, seed=6)
    await env.start()
    rng = env.rng
    lists = random_lists(rng, range(4), low=60, high=80)
    _, rows = lists.layout()
    flips = {row: single_flip(rng, 2) for row in rng.sample(sorted(rows), 6)}
    pointers = await env.load(lists, flips=flips)
    env.clear()
    walks = [random_walk(rng, rng.randrange(4), pointers) for _ in range(120)]
    for walk in walks:
        env.send(walk)
    dut.patrol_interval.value = 1
    for _ in range(200):
        await env.cycles(20)
        if not env.walks:
            break
    dut.patrol_interval.value = 0
    await env.settle()
    forced = [p for p in env.patrol if p["forced"]]
    dut._log.info("%d patrol slots under load, %d of them forced", len(env.patrol), len(forced))
    assert len(forced) >= 10, "the patrol took no forced slots under load"
    for before, after in zip(env.patrol, env.patrol[1:]):
        if after["forced"]:
            assert after["cycle"] - before["cycle"] >= PATROL_WAIT + 1
    # The walks read the rows before or after the patrol repaired them, and see the same entries either way
    want_ports = ([], [])
    for walk in walks:
        ports, _ = walk_result(walk, env.memory)
        want_ports[0].extend(ports[0])
        want_ports[1].extend(ports[1])
    for port in range(2):
        assert [strip(u) for u in env.updates[port]] == want_ports[port], f"port {port} updates differ"
    repaired = [(p["set"], p["row"]) for p in env.patrol if p["write"]]
    assert set(repaired) <= {(0, row) for row in flips}, f"wrote back {repaired}"
    assert not env.inhibits


async def keep_walking(env, rng, pointers, legs=3):
    """Keep the walk queue full, so that every patrol slot is a forced one."""
    while True:
        while len(env.walks) < 4:
            env.send(random_walk(rng, rng.randrange(legs), pointers))
        await RisingEdge(env.dut.clk)


async def patrol_read_of(env, dut, set_index, target):
    """Run the patrol at full pace until it reads the given row, then stop it, and return the cycle of the read."""
    dut.patrol_interval.value = 1
    for _ in range(200_000):
        await RisingEdge(dut.clk)
        if (dut.patrol_grant.value == 1 and dut.patrol_write.value == 0 and dut.patrol_set.value == set_index
                and dut.patrol_row.value.to_unsigned() == target):
            break
    else:
        raise Watchdog("patrol never read the row")
    read_at = env.cycle
    dut.patrol_interval.value = 0
    return read_at


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_writeback_after_host_write(dut):
    """A host write to the other half of a row between the patrol's read and its write-back keeps the host's data."""
    env = FanoutEnv(dut, seed=7)
    await env.start()
    rng = env.rng
    lists = random_lists(rng, range(3), low=40, high=60)
    pointers = await env.load(lists)
    set_index = env.sets - 1
    for attempt, (target, loaded) in enumerate(((3, False), (40, True))):
        old = [ENTRY.unpack(d) for d, _ in env.memory.entries(set_index, target)]
        await env.write_row(set_index, target, host_row(*old), (11,))
        new = [old[0], random_entry(rng, 1000 + attempt)]
        env.clear()
        load = cocotb.start_soon(keep_walking(env, rng, pointers)) if loaded else None
        read_at = await patrol_read_of(env, dut, set_index, target)
        rsp = await env.host(HOST_WRITE, TBL_LIST0 + set_index, target, host_row(*new))
        env.memory.write(set_index, target, host_row(*new))
        dut._log.info("patrol read row %d at cycle %d, host write taken at %d%s", target, read_at, rsp["taken"],
                      " under a walk load" if loaded else "")
        if loaded:
            # The write-back waits for a forced slot, so the host write lands while it is pending
            assert rsp["taken"] - read_at > 3, "the host write did not meet a pending write-back"
            await env.cycles(2 * PATROL_WAIT)
            load.cancel()
        await env.settle()
        await env.cycles(2 * PATROL_WAIT)
        assert not any(p["write"] and p["row"] == target for p in env.patrol), "write-back after the host write"
        assert [(r["addr"], r["uncorrectable"]) for r in env.reports if r["place"] >= 2] == [(2 * target, 0)]
        rsp = await env.host(HOST_READ, TBL_LIST0 + set_index, target)
        assert rsp["ecc_error"] == 0 and split_row(rsp["rdata"]) == tuple(
            ENTRY.pack(**e) for e in new), "host data lost"
        env.clear()
        await env.host(HOST_READ, TBL_LIST0 + set_index, target)
        await env.cycles(4)
        assert not env.reports, "the row is not clean after the host write"


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_swap_walks(dut):
    """During a swap both lists are walked, each keeping its own set's baskets, errors corrected or skipped."""
    env = await two_set_env(dut, 8)
    if env is None:
        return
    rng = env.rng
    lists0 = random_lists(rng, range(5), low=10, high=30)
    lists1 = random_lists(rng, range(5), low=10, high=30)
    _, rows0 = lists0.layout()
    _, rows1 = lists1.layout(2000)
    flips0 = {row: single_flip(rng, 2) for row in rng.sample(sorted(rows0), 5)}
    flips1 = {row: single_flip(rng, 2) for row in rng.sample(sorted(rows1), 5)}
    bad_row = rng.choice(sorted(set(rows1) - set(flips1)))
    flips1[bad_row] = (1, 2)
    pointers0 = await env.load(lists0, 0, flips=flips0)
    pointers1 = await env.load(lists1, 1, 2000, flips=flips1)
    set_sel = [rng.getrandbits(1) for _ in range(1024)]
    await env.start_swap(set_sel)
    walks = [random_walk(rng, rng.randrange(5), pointers0, pointers1=pointers1) for _ in range(30)]
    await env.walk_all(walks)
    check_walks(env, walks, set_sel=set_sel, swap=True)
    lost = any(walk["row1"] <= bad_row < walk["row1"] + (walk["count1"] + 1) // 2 for walk in walks)
    assert bool(env.inhibits) == lost
    dut.swap_active.value = 0


def basis_lists(rng, first_leg):
    """Three legs: one with long, short and ETF entries, one with a long and a short, one long only."""
    lists = Lists()
    leg = first_leg
    for basket in sorted(rng.sample(range(1024), 24)):
        weight = rng.choice((1, -1)) * rng.randint(1, 2**31 - 1)
        lists.add(leg, basket, weight, critical=int(rng.random() < 0.3))
    etf_basket = rng.choice([b for b in range(1024) if b not in {e["basket"] for e in lists.entries[leg]}])
    lists.add(leg, etf_basket, rng.randint(1, 2**20), critical=0, kind=ENTRY_ETF)
    lists.add(first_leg + 1, 5, 2**31 - 1)
    lists.add(first_leg + 1, 6, -2**31)
    for basket in range(100, 133):
        lists.add(first_leg + 2, basket, rng.randint(1, 2**31 - 1))
    return lists


def basis_walk(rng, leg, pointers, pointers1=None, old=None, new=None, bid=None, ask=None):
    """The walk of a basis write: the change -(new - old) on both sides, the new effective prices for the ETF
    entry, no freshness change, committed and without a tag."""
    old = rng.randint(-2**30, 2**30) if old is None else old
    new = rng.randint(-2**30, 2**30) if new is None else new
    ask = rng.randint(1, 2**30) if ask is None else ask
    bid = rng.randint(1, ask) if bid is None else bid
    return make_walk(leg, pointers[leg], kind=WALK_BASIS, d_bid=old - new, d_ask=old - new, etf_bid=bid - new,
                     etf_ask=ask - new, fresh=FRESH_SAME, epoch=rng.randrange(4), mark=rng.getrandbits(1),
                     mark_pass=rng.getrandbits(4), pointers1=pointers1[leg] if pointers1 else None)


def check_basis_updates(env):
    basis = [u for port in range(2) for u in env.updates[port] if u["kind"] == UPD_BASIS]
    assert basis, "no basis update left the engine"
    for update in basis:
        assert update["cov"] == 0 and update["crit"] == 0, f"basis update changes freshness: {update}"
        assert update["spec"] == 0 and update["slot_first"] == 0 and update["tag"] == 0, f"basis order {update}"
    etfs = sum(1 for u in basis if u["entry"] == ENTRY_ETF)
    env.dut._log.info("%d basis updates, %d of them on an ETF entry", len(basis), etfs)
    return etfs


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_basis_walks(dut):
    """Basis walks give products like a tick, short legs on the opposite side, the new effective prices on the
    ETF entry and no freshness change, between ticks and under backpressure."""
    env = FanoutEnv(dut, seed=9)
    await env.start()
    rng = env.rng
    lists = basis_lists(rng, 30)
    pointers = await env.load(lists)
    env.ready_probability = 0.7
    env.clear()
    walks = []
    for index in range(24):
        leg = 30 + index % 3
        walks.append(basis_walk(rng, leg, pointers))
        if index % 4 == 3:
            walks.append(random_walk(rng, leg, pointers))
    # The largest changes a basis write can make, on a leg quoted at 1
    walks.append(basis_walk(rng, 30, pointers, old=2**31 - 1, new=-2**31 + 2, bid=1, ask=1))
    walks.append(basis_walk(rng, 31, pointers, old=-2**31 + 2, new=2**31 - 1, bid=1, ask=1))
    await env.walk_all(walks)
    check_walks(env, walks)
    etfs = check_basis_updates(env)
    assert etfs == sum(1 for walk in walks if walk["kind"] == WALK_BASIS and walk["leg"] == 30)
    assert not env.inhibits, "a basis walk raised the inhibit"


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_basis_walks_swap(dut):
    """During a swap a basis walk walks both lists, each keeping its own set's baskets."""
    env = await two_set_env(dut, 10)
    if env is None:
        return
    rng = env.rng
    lists0 = basis_lists(rng, 40)
    lists1 = basis_lists(rng, 40)
    pointers0 = await env.load(lists0, 0)
    pointers1 = await env.load(lists1, 1, 3000)
    set_sel = [rng.getrandbits(1) for _ in range(1024)]
    for leg in (40, 41):
        for entries, set_index in ((lists0.entries[leg], 0), (lists1.entries[leg], 1)):
            etf = [e["basket"] for e in entries if e["kind"] == ENTRY_ETF]
            for basket in etf or [entries[0]["basket"]]:
                set_sel[basket] = set_index
    await env.start_swap(set_sel)
    walks = [basis_walk(rng, 40 + index % 3, pointers0, pointers1=pointers1) for index in range(12)]
    await env.walk_all(walks)
    check_walks(env, walks, set_sel=set_sel, swap=True)
    check_basis_updates(env)
    sets_seen = {set_sel[u["basket"]] for port in range(2) for u in env.updates[port]}
    assert sets_seen == {0, 1}, f"updates reached baskets of sets {sets_seen} only"
    assert not env.inhibits, "a basis walk raised the inhibit"
    dut.swap_active.value = 0


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_row_timing(dut):
    """Clean rows leave in fixed cycles after their walk, and a row with an error leaves one cycle later, corrected,
    with every later row of the walk and of the walk behind it in list order."""
    env = FanoutEnv(dut, seed=11)
    await env.start()
    rng = env.rng
    lists = Lists()
    for basket in range(63):
        lists.add(5, **random_entry(rng, basket * 16))
    for basket in range(9):
        lists.add(6, **random_entry(rng, 3 * basket + 1))
    pointers, _ = lists.layout()
    row5, row6 = pointers[5][0], pointers[6][0]
    last5 = row5 + pointers[5][1] // 2
    # A data bit, a check bit, both entries and a parity bit, and entry 1 of the odd last row, which the walk
    # neither reads nor checks
    flips = {row5 + 4: (5,), row5 + 5: (CODE_BITS + ENTRY_BITS + 2,), row5 + 6: (12, CODE_BITS + 30),
             row5 + 20: (CODE_BITS - 1,), last5: (CODE_BITS + 3,)}
    await env.load(lists, flips=flips)

    async def run(walks, label):
        env.clear()
        for walk in walks:
            env.send(walk)
        await env.settle()
        check_walks(env, walks)
        start = env.accepted[0]["accepted_at"]
        want = walk_row_cycles(walks, env.memory)
        for port in range(2):
            got = [update["cycle"] - start for update in env.updates[port]]
            assert got == want[port], f"{label}: port {port} left at {got}, want {want[port]}"
        dut._log.info("%s: %d updates left at the cycles of the model, the last %d cycles after the walk", label,
                      len(want[0]) + len(want[1]), want[0][-1])

    clean = random_walk(rng, 6, pointers)
    clean["kind"] = WALK_TICK
    await run([clean], "clean walk")

    # A corrected entry in the walk behind as well
    await env.write_row(0, row6 + 2, host_row(*lists.entries[6][4:6]), (CODE_BITS + 8,))
    walks = [random_walk(rng, 5, pointers), random_walk(rng, 6, pointers)]
    for walk in walks:
        walk["kind"] = WALK_TICK
    await run(walks, "walk with corrected rows and a walk behind it")
    assert not env.inhibits, "a corrected entry raised the inhibit"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_port_contention(dut):
    """A host write, a patrol write-back and a stream of walks want the list port in the same cycles. The walks
    go on in order, the host is taken, and the write-back lands unless the host wrote its row."""
    env = FanoutEnv(dut, seed=12)
    await env.start()
    rng = env.rng
    lists = random_lists(rng, range(3), low=40, high=60)
    pointers = await env.load(lists, first_row=40)
    # Use rows of set 0, which the patrol reaches within a few forced slots under the walk load
    set_index = 0
    contention = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            if dut.host_req_valid.value == 1 and dut.walk_wants.value == 1 and dut.patrol_back_pending.value == 1:
                contention.append(env.cycle)

    watcher = cocotb.start_soon(watch())
    for attempt, (target, other) in enumerate(((3, 7), (5, 5))):
        old = [random_entry(rng, 900 + attempt), random_entry(rng, 950 + attempt)]
        await env.write_row(set_index, target, host_row(*old), (CODE_BITS + 17,))
        new = [random_entry(rng, 1000 + attempt), random_entry(rng, 1010 + attempt)]
        env.clear()
        contention.clear()
        load = cocotb.start_soon(keep_walking(env, rng, pointers))
        read_at = await patrol_read_of(env, dut, set_index, target)
        rsp = await env.host(HOST_WRITE, TBL_LIST0 + set_index, other, host_row(*new))
        env.memory.write(set_index, other, host_row(*new))
        await env.cycles(2 * PATROL_WAIT)
        load.cancel()
        await env.settle()
        walks = list(env.accepted)
        written = [p for p in env.patrol if p["write"]]
        dut._log.info("patrol read row %d at cycle %d, host write of row %d taken at %d, %d cycles of three-way "
                      "contention, write-backs %s", target, read_at, other, rsp["taken"], len(contention),
                      [(p["row"], p["cycle"], p["forced"]) for p in written])
        assert contention, "the host, the write-back and the walks never wanted the port in the same cycle"
        assert rsp["error"] == 0 and rsp["latency"] == 3
        if other == target:
            assert not written, "write-back after the host write"
        else:
            assert [(p["set"], p["row"]) for p in written] == [(set_index, target)], f"write-backs {written}"
            assert written[0]["cycle"] > rsp["taken"], "the write-back passed the waiting host"
            assert env.memory.repair(set_index, target)
        for row, entries in ((other, new), (target, old if other != target else new)):
            rsp = await env.host(HOST_READ, TBL_LIST0 + set_index, row)
            assert rsp["ecc_error"] == 0 and split_row(rsp["rdata"]) == tuple(ENTRY.pack(**e) for e in entries), \
                f"row {row} reads {rsp['rdata']:x}"
        want_ports = ([], [])
        for walk in walks:
            ports, _ = walk_result(walk, env.memory)
            want_ports[0].extend(ports[0])
            want_ports[1].extend(ports[1])
        for port in range(2):
            assert [strip(u) for u in env.updates[port]] == want_ports[port], f"port {port} updates differ"
        env.clear()
        await env.host(HOST_READ, TBL_LIST0 + set_index, target)
        await env.cycles(4)
        assert not env.reports, "the row is not clean after the write-back or the host write"
    watcher.cancel()


def fx_lists(rng):
    """An FX leg bound to a foreign group of 40 baskets, a leg with normal entries of every group, long and short,
    and a leg whose rows pair FX, ETF and normal entries."""
    lists = Lists()
    for basket in range(40):
        lists.add(50, basket, rng.choice((0, rng.randint(-2**31, 2**31 - 1))), critical=rng.getrandbits(1),
                  kind=ENTRY_FX, group=1 + basket % (GROUPS - 1))
    for index, basket in enumerate(sorted(rng.sample(range(1024), 32))):
        weight = rng.choice((1, -1)) * rng.randint(1, 2**31 - 1)
        lists.add(51, basket, weight, critical=rng.getrandbits(1), group=index % GROUPS)
    for basket in range(100, 124):
        if basket % 3 == 0:
            lists.add(52, basket, 0, critical=0, kind=ENTRY_FX, group=rng.randrange(1, GROUPS))
        elif basket % 3 == 1:
            lists.add(52, basket, rng.randint(-2**31, 2**31 - 1), group=rng.randrange(GROUPS))
        else:
            lists.add(52, basket, rng.randint(1, 2**20), kind=ENTRY_ETF)
    return lists


def check_fx_updates(env, walks, lists):
    """Check each FX update against its walk and entry: the walk's effective prices as rates, products and coverage
    0, critical on every freshness change, and the entry's group."""
    entries = {(leg, e["basket"]): e for leg, members in lists.entries.items() for e in members}
    kinds = {WALK_TICK: UPD_TICK, WALK_UNDO: UPD_UNDO, WALK_STATUS: UPD_STATUS, WALK_BASIS: UPD_BASIS}
    updates = [u for port in range(2) for u in env.updates[port]]
    counts = Counter()
    cursor = {0: 0, 1: 0}
    for walk in walks:
        members = lists.entries[walk["leg"]][:walk["count0"]]
        for position, entry in enumerate(members):
            port = position % 2
            update = env.updates[port][cursor[port]]
            cursor[port] += 1
            assert update["basket"] == entry["basket"] and update["kind"] == kinds[walk["kind"]]
            assert (update["entry"], update["group"]) == (entry["kind"], entry["group"]), \
                f"basket {entry['basket']}: entry {update['entry']} group {update['group']}, want {entry}"
            if entry["kind"] != ENTRY_FX:
                continue
            sign = {FRESH_GAIN: 1, FRESH_LOSS: -1, FRESH_SAME: 0}[walk["fresh"]]
            assert (update["raw_bid"], update["raw_ask"]) == (walk["etf_bid"], walk["etf_ask"]), f"rates {update}"
            assert update["prod_bid"] == 0 and update["prod_ask"] == 0, f"FX products {update}"
            assert update["cov"] == 0 and update["crit"] == -sign, f"FX freshness {update}"
            counts[walk["kind"], walk["fresh"]] += 1
    assert cursor[0] + cursor[1] == len(updates), "updates beyond the walks' entries"
    return counts


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_fx_entries(dut):
    """FX entries carry their group and the walk's effective prices as rates on every kind of walk, with products
    and coverage 0 and critical whatever their flag. Normal entries carry their group and keep their products."""
    env = FanoutEnv(dut, seed=13)
    await env.start()
    rng = env.rng
    lists = fx_lists(rng)
    pointers = await env.load(lists)
    env.ready_probability = 0.7
    env.clear()
    walks = []
    for kind in (WALK_TICK, WALK_UNDO, WALK_STATUS):
        for fresh in (FRESH_SAME, FRESH_GAIN, FRESH_LOSS):
            for leg in (50, 51, 52):
                walk = random_walk(rng, leg, pointers, epoch=rng.randrange(4))
                walk["kind"] = kind
                walk["fresh"] = fresh
                walks.append(walk)
    walks.extend(basis_walk(rng, leg, pointers) for leg in (50, 51, 52, 50))
    # Rates at the ends of the price range
    for bid, ask in ((-2**31, 2**31 - 1), (2**31 - 1, -2**31), (108_345_000, 108_347_000)):
        walks.append(make_walk(50, pointers[50], d_bid=rng.randint(-2**32, 2**32 - 1), d_ask=0, etf_bid=bid,
                               etf_ask=ask, fresh=FRESH_GAIN))
    await env.walk_all(walks)
    check_walks(env, walks)
    counts = check_fx_updates(env, walks, lists)
    dut._log.info("FX updates by walk kind and freshness change: %s", dict(sorted(counts.items())))
    for kind in (WALK_TICK, WALK_UNDO, WALK_STATUS):
        for fresh in (FRESH_SAME, FRESH_GAIN, FRESH_LOSS):
            assert counts[kind, fresh] > 0, f"no FX update of walk kind {kind} with freshness change {fresh}"
    assert counts[WALK_BASIS, FRESH_SAME] > 0
    groups = {(u["entry"], u["group"]) for port in range(2) for u in env.updates[port]}
    assert {(ENTRY_NORMAL, g) for g in range(GROUPS)} <= groups and {(ENTRY_FX, g) for g in range(1, GROUPS)} <= groups
    assert not env.inhibits


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_list_capacity(dut):
    """Lists fill the rows up to 6,143 in every set, walks and the patrol reach them, and row 6,144 is refused."""
    env = FanoutEnv(dut, seed=14)
    await env.start()
    rng = env.rng
    top = Lists()
    for basket in range(1024):
        top.add(60, **random_entry(rng, basket))
    across = Lists()
    for basket in sorted(rng.sample(range(1024), 41)):
        across.add(61, **random_entry(rng, basket))
    pointers = {}
    flips = {}
    for set_index in range(env.sets):
        flips[set_index] = {LIST_ROWS - 1: single_flip(rng, 2), 5120: single_flip(rng, 2)}
        pointers[set_index] = await env.load(top, set_index, LIST_ROWS - 512, flips=flips[set_index])
        pointers[set_index].update(await env.load(across, set_index, 5100, flips=flips[set_index]))
    assert pointers[0][60] == (LIST_ROWS - 512, 1024) and pointers[0][61][0] + 20 == 5120

    # Walk the lists of each set, set 1 chosen through basket 0's set select
    for set_index in range(env.sets):
        dut.set_sel.value = set_index
        await env.cycles(2)
        env.clear()
        walks = [random_walk(rng, leg, pointers[0], pointers1=pointers.get(1)) for leg in (60, 61, 60, 61)]
        await env.walk_all(walks)
        check_walks(env, walks, active_set=set_index)
        assert not env.inhibits
        dut._log.info("set %d: walks of rows 5100 to %d match the model", set_index, LIST_ROWS - 1)
    dut.set_sel.value = 0
    await env.cycles(2)

    # Refuse rows past the last, leaving the last row as it was
    for set_index in range(env.sets):
        for row in (LIST_ROWS, 8191):
            rsp = await env.host(HOST_WRITE, TBL_LIST0 + set_index, row, host_row(random_entry(rng, 1)))
            assert rsp["error"] == 1, f"set {set_index} row {row} written"
        rsp = await env.host(HOST_READ, TBL_LIST0 + set_index, LIST_ROWS - 1)
        want = sum(data << (k * ENTRY_BITS) for k, (data, _) in enumerate(env.memory.entries(set_index, LIST_ROWS - 1)))
        assert rsp["error"] == 0 and rsp["ecc_error"] == 0 and rsp["rdata"] == want, f"set {set_index} last row {rsp}"

    # Patrol: every row read once, the planted rows repaired
    env.clear()
    await env.patrol_round()
    visited = {(p["set"], p["row"]) for p in env.patrol if not p["write"]}
    assert len(visited) == env.sets * LIST_ROWS and (env.sets - 1, LIST_ROWS - 1) in visited
    written = sorted((p["set"], p["row"]) for p in env.patrol if p["write"])
    want = sorted((s, row) for s in range(env.sets) for row in flips[s])
    assert written == want, f"patrol wrote back {written}, want {want}"
    dut._log.info("patrol read %d rows and wrote back %s", len(visited), written)
