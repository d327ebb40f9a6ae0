"""Symbol lookup testbench: lookups, hitless host updates, full table, displacement chains and resets."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from symbol_model import BAD, BUCKETS, LOST, MAX_MOVES, SLOTS, HashSolver, SymbolTable, bucket_hash, pack_entry

HOST_READ, HOST_WRITE, HOST_INSERT, HOST_DELETE = 0, 1, 2, 3
TBL_SYMBOL = 0
ECC_MEM_SYMBOL = 3
EV_SLICE_LOOKUP_MISS, EV_SLICE_INSERT_FAIL = 0, 1
WATCHDOG_CYCLES = 5000
FORCE_WAIT = 64
SEARCH = 1 << 15
ID_MASK = (1 << 64) - 1


def pack_body(ident, seq=0, px0=0, px1=0, rtype=1, flags=0, channel=0):
    return (rtype << 184) | (flags << 176) | (channel << 160) | (seq << 128) | (ident << 64) | (px0 << 32) | px1


def body_id(body):
    return (body >> 64) & ID_MASK


def make_record(rng, ident):
    """slice_rec_t: body 192, venue 2, bucket0 10, bucket1 10, gap epoch 16, order 14."""
    body = pack_body(ident, seq=rng.getrandbits(32), px0=rng.getrandbits(32), px1=rng.getrandbits(32),
                     rtype=rng.randint(1, 5), channel=rng.randrange(64))
    venue = rng.choice([1, 2])
    gap = rng.getrandbits(16)
    order = rng.getrandbits(14)
    value = body
    value = (value << 2) | venue
    value = (value << 10) | bucket_hash(ident, 0)
    value = (value << 10) | bucket_hash(ident, 1)
    value = (value << 16) | gap
    value = (value << 14) | order
    return {"value": value, "body": body, "venue": venue, "gap": gap, "order": order, "id": ident}


def unpack_leg_rec(value):
    """leg_rec_t: lost 1, body 192, venue 2, gap epoch 16, order 14, leg 12."""
    return {
        "leg": value & 0xFFF,
        "order": (value >> 12) & 0x3FFF,
        "gap": (value >> 26) & 0xFFFF,
        "venue": (value >> 42) & 0x3,
        "body": (value >> 44) & ((1 << 192) - 1),
        "lost": (value >> 236) & 1,
    }


def pack_loc(loc):
    way, bucket, slot = loc
    return (way << 11) | (bucket << 1) | slot


def unpack_loc(value):
    return ((value >> 11) & 1, (value >> 1) & 0x3FF, value & 1)


def host_word(op, addr=0, wdata=0, table=TBL_SYMBOL, flips=()):
    """host_req_t: flip (valid, two, bit0, bit1) 18, op 2, table 4, address 16, data 192."""
    flip = 0
    if flips:
        flip = (1 << 17) | (int(len(flips) == 2) << 16) | (flips[0] << 8) | (flips[-1] if len(flips) == 2 else 0)
    return (flip << 214) | (op << 212) | (table << 208) | (addr << 192) | wdata


def unpack_report(value):
    """ecc_report_t: valid, count-only, uncorrectable, memory 3, set, slice 2, address 16."""
    return {
        "valid": (value >> 24) & 1,
        "count_only": (value >> 23) & 1,
        "uncorrectable": (value >> 22) & 1,
        "mem": (value >> 19) & 7,
        "set": (value >> 18) & 1,
        "slice": (value >> 16) & 3,
        "loc": unpack_loc(value & 0xFFFF),
    }


def unpack_rsp(value):
    rdata = value & ((1 << 192) - 1)
    entry = rdata & ((1 << 77) - 1)
    return {
        "error": (value >> 192) & 1,
        "ecc_error": (value >> 193) & 1,
        "entry": entry,
        "existed": (rdata >> 95) & 1,
        "moves": (rdata >> 89) & 0x3F,
        "loc": unpack_loc((rdata >> 77) & 0xFFF),
        "valid": (entry >> 76) & 1,
        "leg": (entry >> 64) & 0xFFF,
        "id": entry & ID_MASK,
    }


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = SymbolTable()
        self.solver = HashSolver(random.Random(seed + 1))
        self.cycle = 0
        self.queue = []          # records waiting to be offered
        self.expected = []       # accepted records with their expected outcome, in order
        self.inflight = []       # accepted hits not yet delivered
        self.in_gap = 0.0        # chance of an idle input cycle
        self.out_stall = 0.0     # chance of a stalled output cycle
        self.accepted = 0
        self.delivered = 0
        self.misses_seen = 0
        self.misses_expected = 0
        self.fails_seen = 0
        self.offered_cycles = 0
        self.refused = []        # cycles in which an offered record was not taken
        self.latencies = []
        self.progress = 0
        self.stable_legs = {}
        self.pending = {}        # IDs with a host operation in progress and the legs a lookup may see
        self.errors = []
        self.reports = []        # (cycle, place, uncorrectable) of every ECC report
        self.lost_seen = 0
        self.running = True

    async def start(self):
        self.dut.in_valid.value = 0
        self.dut.in_data.value = 0
        self.dut.out_ready.value = 1
        self.dut.host_req_valid.value = 0
        self.dut.host_req.value = 0
        self.dut.patrol_interval.value = 0
        self.dut.rst_n.value = 0
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        cocotb.start_soon(self.cycle_loop())

    async def reset(self, cycles=4, during=None):
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            assert int(self.dut.in_ready.value) == 0, "record input open during reset"
            assert int(self.dut.host_req_ready.value) == 0, "host port open during reset"
        await RisingEdge(self.dut.clk)
        self.model.clear()
        self.expected.clear()
        self.inflight.clear()
        self.pending.clear()
        if during:
            during()
        self.dut.rst_n.value = 1

    async def wait_init(self):
        cycles = 0
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if int(self.dut.init_done.value):
                break
            assert int(self.dut.in_ready.value) == 0, "record accepted before init_done"
            assert int(self.dut.host_req_ready.value) == 0, "host request accepted before init_done"
            cycles += 1
            assert cycles < 2 * BUCKETS, "init sweep did not end"
        await RisingEdge(self.dut.clk)
        return cycles

    def expect_for(self, record):
        ident = record["id"]
        if ident in self.pending:
            return ("either", self.pending[ident])
        if ident in self.stable_legs:
            return ("hit", self.stable_legs[ident])
        leg = self.model.lookup(ident)
        if leg is LOST:
            return ("lost", None)
        return ("miss", None) if leg is None else ("hit", leg)

    async def cycle_loop(self):
        """Drives the record source and the output sink, and checks outputs, drain bits and events."""
        dut = self.dut
        offered = None
        take = False
        give = None
        while self.running:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if take:
                record = offered
                record["accepted_at"] = self.cycle
                offered = None
                outcome = self.expect_for(record)
                self.expected.append((record, outcome))
                if outcome[0] in ("hit", "lost"):
                    self.inflight.append(record)
                self.accepted += 1
                self.progress = self.cycle
            if give is not None:
                self.check_output(give)
                self.progress = self.cycle
            take = False
            give = None
            if offered is None and self.queue and self.rng.random() >= self.in_gap:
                offered = self.queue.pop(0)
            dut.in_valid.value = int(offered is not None)
            dut.in_data.value = offered["value"] if offered else 0
            dut.out_ready.value = int(self.rng.random() >= self.out_stall)
            await ReadOnly()
            if int(dut.rst_n.value) == 0:
                assert not int(dut.in_ready.value), "record input open during reset"
                continue
            if offered is not None:
                self.offered_cycles += 1
                take = bool(int(dut.in_ready.value))
                if not take:
                    self.refused.append(self.cycle)
            if int(dut.out_valid.value) and int(dut.out_ready.value):
                give = int(dut.out_data.value)
            value = dut.ecc_report.value
            reports = int(value) if value.is_resolvable else 0
            for lane in range(4):
                report = unpack_report(reports >> (25 * lane))
                if report["valid"]:
                    if (report["mem"], report["set"], report["slice"]) != (ECC_MEM_SYMBOL, 0, 0):
                        self.errors.append(f"cycle {self.cycle}: report {report} names another memory")
                    self.reports.append((self.cycle, report["loc"], report["uncorrectable"]))
            events = int(dut.events.value)
            self.misses_seen += (events >> EV_SLICE_LOOKUP_MISS) & 1
            self.fails_seen += (events >> EV_SLICE_INSERT_FAIL) & 1
            busy = int(dut.busy.value)
            for record in self.inflight:
                epoch = (record["order"] >> 8) & 3
                if not (busy >> epoch) & 1:
                    self.errors.append(f"cycle {self.cycle}: epoch {epoch} held but not busy")

    def check_output(self, value):
        got = unpack_leg_rec(value)
        while self.expected:
            record, outcome = self.expected[0]
            if outcome[0] in ("hit", "lost") or (outcome[0] == "either" and got["body"] == record["body"]):
                break
            self.expected.pop(0)
            self.misses_expected += 1
        if not self.expected:
            self.errors.append(f"cycle {self.cycle}: unexpected output id {body_id(got['body']):#x}")
            return
        record, outcome = self.expected.pop(0)
        if outcome[0] in ("hit", "lost"):
            self.inflight.remove(record)
        self.latencies.append(self.cycle - record["accepted_at"])
        lost = int(outcome[0] == "lost")
        self.lost_seen += lost
        leg = outcome[1] if outcome[0] == "hit" else 0 if lost else got["leg"]
        if outcome[0] == "either" and leg not in outcome[1]:
            self.errors.append(f"cycle {self.cycle}: id {record['id']:#x} leg {leg} not in {outcome[1]}")
        want = {"body": record["body"], "venue": record["venue"], "gap": record["gap"],
                "order": record["order"], "leg": leg, "lost": lost}
        if got != want:
            self.errors.append(f"cycle {self.cycle}: id {record['id']:#x} got {got} want {want}")
        self.delivered += 1

    async def host(self, op, addr=0, wdata=0, table=TBL_SYMBOL, flips=()):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.host_req_valid.value = 1
        dut.host_req.value = host_word(op, addr, wdata, table, flips)
        waited = 0
        while True:
            await ReadOnly()
            if int(dut.host_req_ready.value):
                break
            await RisingEdge(dut.clk)
            waited += 1
            assert waited < WATCHDOG_CYCLES, "host request never accepted"
        await RisingEdge(dut.clk)
        dut.host_req_valid.value = 0
        waited = 0
        while True:
            await ReadOnly()
            if int(dut.host_rsp_valid.value):
                rsp = unpack_rsp(int(dut.host_rsp.value))
                rsp["cycles"] = waited + 1
                break
            await RisingEdge(dut.clk)
            waited += 1
            assert waited < WATCHDOG_CYCLES, "host response never came"
        return rsp

    async def insert(self, ident, leg, flips=()):
        old = self.model.lookup(ident)
        self.pending[ident] = {old, leg}
        error, existed, loc, moves, ecc_error = self.model.insert(ident, leg, flips)
        rsp = await self.host(HOST_INSERT, wdata=(leg << 64) | ident, flips=flips)
        del self.pending[ident]
        assert rsp["error"] == int(error), f"insert {ident:#x}: error {rsp['error']} want {error}"
        assert rsp["ecc_error"] == int(ecc_error), f"insert {ident:#x}: ECC error {rsp['ecc_error']} want {ecc_error}"
        if error:
            return rsp
        assert rsp["existed"] == int(existed), f"insert {ident:#x}: existed {rsp['existed']}"
        assert rsp["loc"] == loc, f"insert {ident:#x}: placed at {rsp['loc']} want {loc}"
        assert rsp["moves"] == moves, f"insert {ident:#x}: {rsp['moves']} moves want {moves}"
        return rsp

    async def delete(self, ident, flips=()):
        self.pending[ident] = {self.model.lookup(ident), None}
        error, loc, old, ecc_error = self.model.delete(ident, flips)
        rsp = await self.host(HOST_DELETE, wdata=ident, flips=flips)
        del self.pending[ident]
        assert rsp["error"] == int(error), f"delete {ident:#x}: error {rsp['error']} want {error}"
        assert rsp["ecc_error"] == int(ecc_error), f"delete {ident:#x}: ECC error {rsp['ecc_error']} want {ecc_error}"
        if not error:
            assert rsp["loc"] == loc and rsp["leg"] == old[1], f"delete {ident:#x}: {rsp}"
        return rsp

    async def search(self, ident):
        error, loc, ecc_error = self.model.search(ident)
        rsp = await self.host(HOST_READ, addr=SEARCH, wdata=ident)
        assert rsp["error"] == int(error), f"search {ident:#x}: error {rsp['error']} want {error}"
        assert rsp["ecc_error"] == int(ecc_error), f"search {ident:#x}: ECC error {rsp['ecc_error']} want {ecc_error}"
        if not error:
            assert rsp["loc"] == loc and rsp["existed"] == 1 and rsp["id"] == ident, f"search {ident:#x}: {rsp}"
        return rsp

    async def read_loc(self, loc):
        rsp = await self.host(HOST_READ, addr=pack_loc(loc))
        assert rsp["error"] == 0
        return rsp

    async def write(self, loc, data, flips=()):
        """Symbol write of a whole place with a data word (valid, leg, ID)."""
        self.model.write(loc, data, flips)
        rsp = await self.host(HOST_WRITE, addr=pack_loc(loc), wdata=data, flips=flips)
        assert rsp["error"] == 0 and rsp["ecc_error"] == 0, f"write {loc}: {rsp}"
        assert rsp["loc"] == loc and rsp["entry"] == data and rsp["existed"] == 0 and rsp["moves"] == 0, \
            f"write {loc}: {rsp}"
        return rsp

    def take_reports(self):
        reports, self.reports = self.reports, []
        return reports

    async def check_table(self):
        """Reads every place of the table through the host port and compares with the model."""
        for way in range(2):
            for bucket in range(BUCKETS):
                for slot in range(SLOTS):
                    rsp = await self.read_loc((way, bucket, slot))
                    entry = self.model.read((way, bucket, slot))
                    if entry is BAD:
                        assert rsp["ecc_error"] == 1 and rsp["entry"] == self.model.stored_data((way, bucket, slot)), \
                            f"place {(way, bucket, slot)} should read as bad: {rsp}"
                        continue
                    assert rsp["ecc_error"] == 0, f"place {(way, bucket, slot)}: {rsp}"
                    if entry is None:
                        assert rsp["valid"] == 0, f"place {(way, bucket, slot)} should be free: {rsp}"
                    else:
                        assert rsp["valid"] == 1 and (rsp["id"], rsp["leg"]) == entry, \
                            f"place {(way, bucket, slot)}: {rsp} want {entry}"

    async def drain(self, limit=WATCHDOG_CYCLES):
        """Waits until every accepted record has left; records that may have missed are counted as misses."""
        start = self.cycle
        self.progress = max(self.progress, self.cycle)
        while self.queue or self.inflight:
            await RisingEdge(self.dut.clk)
            assert self.cycle - self.progress < limit, "lookup pipeline made no progress"
            assert self.cycle - start < 50 * limit, "drain took too long"
        stall, self.out_stall = self.out_stall, 0.0
        for _ in range(8):
            await RisingEdge(self.dut.clk)
        self.out_stall = stall
        for _, outcome in self.expected:
            assert outcome[0] not in ("hit", "lost"), "a hit or a lost record was never delivered"
            self.misses_expected += 1
        self.expected.clear()
        await ReadOnly()
        assert int(self.dut.busy.value) == 0, "busy with nothing held"
        await RisingEdge(self.dut.clk)

    def check_forced_slots(self, since):
        """With the output never stalled, a record can wait only for a table read's forced slot."""
        refused = [cycle for cycle in self.refused if cycle > since]
        for earlier, later in zip(refused, refused[1:]):
            assert later - earlier > FORCE_WAIT, \
                f"records refused at cycles {earlier} and {later}, closer than one forced slot per {FORCE_WAIT + 1}"
        return len(refused)

    def finish(self):
        assert not self.errors, "\n".join(self.errors[:10])
        assert self.misses_seen == self.misses_expected, \
            f"{self.misses_seen} miss events, {self.misses_expected} expected"

    def new_id(self):
        while True:
            ident = self.rng.getrandbits(64)
            if ident and self.model.find(ident) is None:
                return ident


async def setup(dut, seed):
    bench = Bench(dut, seed)
    await bench.start()
    await bench.reset()
    cycles = await bench.wait_init()
    dut._log.info("init sweep took %d cycles", cycles)
    return bench


@cocotb.test()
async def test_first_cycle_after_reset(dut):
    """A record and an insert offered from the first cycle after reset wait for the init sweep."""
    bench = Bench(dut, 11)
    await bench.start()
    ident = bench.new_id()
    tasks = []

    def offer():
        bench.queue.append(make_record(bench.rng, ident))
        tasks.append(cocotb.start_soon(bench.insert(ident, 77)))

    await bench.reset(during=offer)
    cycles = await bench.wait_init()
    dut._log.info("init sweep took %d cycles with both ports offered from the first cycle", cycles)
    await tasks[0]
    await bench.drain()
    assert bench.delivered == 0, "lookup accepted with the insert should see the table before it"
    bench.queue.append(make_record(bench.rng, ident))
    await bench.drain()
    assert bench.delivered == 1, f"{bench.delivered} records delivered"
    bench.finish()
    dut._log.info("first lookup missed (table empty when read), second hit leg 77")


@cocotb.test()
async def test_basic_lookup(dut):
    """Inserts, reads by place and by ID, lookups that hit and miss, deletes."""
    bench = await setup(dut, 21)
    idents = [bench.new_id() for _ in range(300)]
    for number, ident in enumerate(idents):
        await bench.insert(ident, number)
    dut._log.info("inserted %d IDs", len(idents))
    for ident in idents[:20]:
        rsp = await bench.host(HOST_READ, addr=1 << 15, wdata=ident)
        assert rsp["error"] == 0 and rsp["loc"] == bench.model.find(ident) and rsp["id"] == ident
    absent = [bench.new_id() for _ in range(50)]
    for ident in bench.rng.sample(idents + absent, len(idents) + len(absent)):
        bench.queue.append(make_record(bench.rng, ident))
    await bench.drain()
    dut._log.info("lookups done: %d delivered, %d misses, latency %d to %d cycles from acceptance to delivery",
                  bench.delivered, bench.misses_seen, min(bench.latencies), max(bench.latencies))
    for ident in idents[:100]:
        await bench.delete(ident)
    for ident in idents:
        bench.queue.append(make_record(bench.rng, ident))
    await bench.drain()
    dut._log.info("after deletes: %d delivered, %d misses", bench.delivered, bench.misses_seen)
    bench.finish()


@cocotb.test()
async def test_hitless_updates(dut):
    """Inserts with displacement, updates and deletes under a lookup every cycle, with no miss."""
    bench = await setup(dut, 31)
    stable = [bench.new_id() for _ in range(2400)]
    for number, ident in enumerate(stable):
        await bench.insert(ident, number % 2560)
        bench.stable_legs[ident] = number % 2560
    dut._log.info("preloaded %d stable IDs", len(stable))
    absent = [bench.new_id() for _ in range(200)]
    lookups = 8000
    for _ in range(lookups):
        ident = bench.rng.choice(stable) if bench.rng.random() < 0.9 else bench.rng.choice(absent)
        bench.queue.append(make_record(bench.rng, ident))

    start_cycle = bench.cycle
    start_offered = bench.offered_cycles
    start_accepted = bench.accepted
    churn = []
    moves_seen = []
    operations = 0
    failures = 0
    while bench.queue:
        choice = bench.rng.random()
        if choice < 0.7 or not churn:
            ident = bench.new_id()
            rsp = await bench.insert(ident, bench.rng.randrange(2560))
            if not rsp["error"]:
                churn.append(ident)
                moves_seen.append(rsp["moves"])
            else:
                failures += 1
        elif choice < 0.8:
            await bench.insert(bench.rng.choice(churn), bench.rng.randrange(2560))
        elif choice < 0.95:
            ident = churn.pop(bench.rng.randrange(len(churn)))
            await bench.delete(ident)
        else:
            await bench.delete(bench.rng.choice(absent))
        operations += 1
    offered = bench.offered_cycles - start_offered
    accepted = bench.accepted - start_accepted
    dut._log.info("%d host operations over %d cycles, table holds %d, longest displacement %d, "
                  "%d inserts displaced entries, %d failed", operations, bench.cycle - start_cycle,
                  bench.model.count(), max(moves_seen), sum(m > 0 for m in moves_seen), failures)
    forced = bench.check_forced_slots(start_cycle)
    dut._log.info("lookups: %d offered cycles, %d accepted, %d delayed by a forced table read",
                  offered, accepted, forced)
    assert accepted + forced == offered, "a lookup cycle was lost during host updates"
    await bench.drain()
    bench.finish()


def chain_records(bench, length, base0, base1):
    """IDs whose insertion walks a chain of the given length through fresh buckets.

    Returns the new ID, the IDs to load in order, and a temporary ID whose delete opens the chain's end.
    """
    solver = bench.solver
    buckets = [base0 + step // 2 if step % 2 == 0 else base1 + step // 2 for step in range(length + 1)]
    spare = base1 + length // 2 + 1
    ident = solver.solve(buckets[0], spare)
    end = buckets[length]
    way0_load = []
    way1_load = []
    # Fill the end bucket for now so that no chain member lands there while loading
    if length % 2 == 0:
        way0_load += [solver.solve(end, bench.rng.randrange(600, 1000)) for _ in range(2)]
        temporary = way0_load[0]
    else:
        way1_load += [solver.solve(buckets[0], end) for _ in range(2)]
        temporary = way1_load[0]
    for step in range(length):
        way = step % 2
        slot = (step >> 1) & 1
        here, there = buckets[step], buckets[step + 1]
        if way == 0:
            victim = solver.solve(here, there)
            filler = solver.solve(here, bench.rng.randrange(600, 1000))
        else:
            victim = solver.solve(there, here)
            filler = solver.solve(buckets[0], here)
        pair = [victim, filler] if slot == 0 else [filler, victim]
        (way0_load if way == 0 else way1_load).extend(pair)
    way1_load += [solver.solve(buckets[0], spare) for _ in range(2)]
    return ident, way0_load + way1_load, temporary


@cocotb.test()
async def test_displacement_chains(dut):
    """Chains of 1, 9, 31 and 32 moves succeed, one of 33 fails, all under continuous lookups."""
    bench = await setup(dut, 41)
    base0, base1 = 0, 0
    for length in (1, 2, 9, 31, 32, 33):
        ident, load, temporary = chain_records(bench, length, base0, base1)
        base0 += length // 2 + 3
        base1 += length // 2 + 3
        for number, member in enumerate(load):
            await bench.insert(member, number)
            bench.stable_legs[member] = number
        del bench.stable_legs[temporary]
        await bench.delete(temporary)
        for member in bench.rng.choices(load, k=400):
            if member != temporary:
                bench.queue.append(make_record(bench.rng, member))
        before = [list(map(list, way)) for way in bench.model.ways]
        rsp = await bench.insert(ident, 999)
        if length <= MAX_MOVES:
            assert rsp["error"] == 0 and rsp["moves"] == length, f"chain {length}: {rsp}"
            bench.stable_legs[ident] = 999
        else:
            assert rsp["error"] == 1, f"chain {length} should fail: {rsp}"
            assert bench.model.ways == before
        dut._log.info("chain of %d: error %d, moves %d, %d cycles from acceptance to response",
                      length, rsp["error"], rsp["moves"], rsp["cycles"])
        await bench.drain()
    assert bench.fails_seen == 1, f"{bench.fails_seen} insert-fail events"
    await bench.check_table()
    dut._log.info("table matches the model after the failed insert")
    bench.finish()


@cocotb.test()
async def test_full_table(dut):
    """Fill every place, look all up, fail an insert with the table unchanged, then free a place."""
    bench = await setup(dut, 51)
    solver = bench.solver
    fill = []
    for bucket in range(BUCKETS):
        for _ in range(SLOTS):
            fill.append(solver.solve(bucket, bench.rng.randrange(BUCKETS)))
    for bucket in range(BUCKETS):
        for _ in range(SLOTS):
            fill.append(solver.solve(bench.rng.randrange(BUCKETS), bucket))
    for number, ident in enumerate(fill):
        rsp = await bench.insert(ident, number % 4096)
        assert rsp["error"] == 0 and rsp["moves"] == 0
        bench.stable_legs[ident] = number % 4096
    assert bench.model.count() == 2 * BUCKETS * SLOTS
    dut._log.info("table full with %d entries", bench.model.count())
    for ident in fill:
        bench.queue.append(make_record(bench.rng, ident))
    extra = bench.new_id()
    rsp = await bench.insert(extra, 5)
    assert rsp["error"] == 1
    dut._log.info("insert into the full table failed after %d moves", rsp["moves"])
    await bench.drain()
    await bench.check_table()
    dut._log.info("table unchanged")
    victim = fill[bench.rng.randrange(len(fill))]
    del bench.stable_legs[victim]
    await bench.delete(victim)
    rsp = await bench.insert(extra, 5)
    failures = 1 + rsp["error"]
    dut._log.info("insert after a random delete: error %d, moves %d", rsp["error"], rsp["moves"])
    home = bench.model.read((0, bucket_hash(extra, 0), 1))
    if rsp["error"]:
        del bench.stable_legs[home[0]]
        await bench.delete(home[0])
        rsp = await bench.insert(extra, 5)
        assert rsp["error"] == 0 and rsp["moves"] == 0
        dut._log.info("insert after freeing its home bucket placed it at %s", rsp["loc"])
    for _ in range(4):
        await RisingEdge(dut.clk)
    assert bench.fails_seen == failures, f"{bench.fails_seen} insert-fail events, {failures} expected"
    bench.finish()


@cocotb.test()
async def test_host_errors(dut):
    """Duplicate insert, absent delete and search, unsupported operation and table."""
    bench = await setup(dut, 61)
    ident = bench.new_id()
    await bench.insert(ident, 10)
    rsp = await bench.insert(ident, 20)
    assert rsp["existed"] == 1 and rsp["leg"] == 20
    bench.queue.append(make_record(bench.rng, ident))
    await bench.drain()
    absent = bench.new_id()
    rsp = await bench.delete(absent)
    assert rsp["error"] == 1
    rsp = await bench.host(HOST_READ, addr=1 << 15, wdata=absent)
    assert rsp["error"] == 1
    rsp = await bench.host(HOST_WRITE, addr=1 << 15, wdata=ident)
    assert rsp["error"] == 1
    rsp = await bench.host(HOST_INSERT, wdata=absent, table=1)
    assert rsp["error"] == 1
    assert bench.model.lookup(absent) is None
    await bench.delete(ident)
    rsp = await bench.delete(ident)
    assert rsp["error"] == 1
    assert bench.fails_seen == 0
    # Fill both buckets of one pair, then offer a fifth ID with the same pair
    crowd = [bench.solver.solve(300, 400) for _ in range(5)]
    for number, member in enumerate(crowd[:4]):
        rsp = await bench.insert(member, number)
        assert rsp["error"] == 0
    rsp = await bench.insert(crowd[4], 4)
    assert rsp["error"] == 1
    for _ in range(4):
        await RisingEdge(dut.clk)
    assert bench.fails_seen == 1
    dut._log.info("fifth ID on one bucket pair refused after %d moves", rsp["moves"])
    bench.finish()
    dut._log.info("error responses checked")


@cocotb.test()
async def test_backpressure(dut):
    """Random input gaps and output stalls with hits and misses in order."""
    bench = await setup(dut, 71)
    idents = [bench.new_id() for _ in range(400)]
    for number, ident in enumerate(idents):
        await bench.insert(ident, number)
    absent = [bench.new_id() for _ in range(100)]
    for in_gap, out_stall in ((0.0, 0.5), (0.3, 0.3), (0.0, 0.9), (0.5, 0.0)):
        bench.in_gap, bench.out_stall = in_gap, out_stall
        for _ in range(800):
            pool = idents if bench.rng.random() < 0.8 else absent
            bench.queue.append(make_record(bench.rng, bench.rng.choice(pool)))
        await bench.drain()
        dut._log.info("input gap %.1f, output stall %.1f: %d delivered so far, %d misses",
                      in_gap, out_stall, bench.delivered, bench.misses_seen)
    bench.finish()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset during lookups and a displacing insert, then an access in the first cycle after it."""
    bench = await setup(dut, 81)
    idents = [bench.new_id() for _ in range(3000)]
    for number, ident in enumerate(idents):
        await bench.insert(ident, number)
    dut._log.info("loaded %d IDs", bench.model.count())
    bench.out_stall = 0.3
    for ident in bench.rng.choices(idents, k=300):
        bench.queue.append(make_record(bench.rng, ident))
    for _ in range(60):
        await RisingEdge(dut.clk)
    # Start an insert and cut it off with the reset
    dut.host_req_valid.value = 1
    dut.host_req.value = host_word(HOST_INSERT, wdata=(5 << 64) | bench.new_id())
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    dut.host_req_valid.value = 0
    bench.queue.clear()
    fresh = bench.new_id()
    tasks = []

    def offer():
        bench.queue.append(make_record(bench.rng, idents[0]))
        tasks.append(cocotb.start_soon(bench.insert(fresh, 9)))

    await bench.reset(3, during=offer)
    await bench.wait_init()
    await tasks[0]
    for ident in idents[:50] + [fresh]:
        bench.queue.append(make_record(bench.rng, ident))
    await bench.drain()
    assert bench.model.count() == 1 and bench.model.lookup(fresh) == 9
    await bench.check_table()
    bench.finish()
    dut._log.info("table empty after reset except the new entry")


async def keep_offering(bench, pools, stop):
    """Keeps a record on offer every cycle, drawn from weighted pools of IDs."""
    weights = [weight for weight, _ in pools]
    while not stop["done"]:
        while len(bench.queue) < 16:
            pool = bench.rng.choices([members for _, members in pools], weights)[0]
            if pool:
                bench.queue.append(make_record(bench.rng, bench.rng.choice(pool)))
        await RisingEdge(bench.dut.clk)


@cocotb.test()
async def test_single_copy_moves(dut):
    """Long move chains, deletes and re-inserts on the one table copy while a record is offered every cycle."""
    bench = await setup(dut, 91)
    solver = bench.solver
    base0, base1 = 0, 0
    chains = []
    for length in (32, 24, 17, 31):
        ident, load, temporary = chain_records(bench, length, base0, base1)
        base0 += length // 2 + 3
        base1 += length // 2 + 3
        for number, member in enumerate(load):
            await bench.insert(member, number)
            bench.stable_legs[member] = number
        del bench.stable_legs[temporary]
        await bench.delete(temporary)
        chains.append((length, ident, [member for member in load if member != temporary]))
    # Bystanders crowd 150 bucket pairs to about 90 percent, so churn among them makes its own move chains
    bystanders = [solver.solve(bench.rng.randrange(200, 350), bench.rng.randrange(200, 350)) for _ in range(540)]
    for number, member in enumerate(bystanders):
        rsp = await bench.insert(member, 1000 + number)
        if not rsp["error"]:
            bench.stable_legs[member] = 1000 + number
    bystanders = [member for member in bystanders if member in bench.stable_legs]
    residents = [member for _, _, load in chains for member in load]
    absent = [bench.new_id() for _ in range(100)]
    heads = [ident for _, ident, _ in chains]
    dut._log.info("loaded %d chain members and %d bystanders, table holds %d",
                  len(residents), len(bystanders), bench.model.count())

    # Lookups every cycle from here on, including the IDs that the commands change
    start_cycle = bench.cycle
    start_offered = bench.offered_cycles
    start_accepted = bench.accepted
    churn = []
    stop = {"done": False}
    feeder = cocotb.start_soon(keep_offering(
        bench, [(6, residents), (2, bystanders), (1, absent), (2, heads), (1, churn)], stop))

    for length, ident, _ in chains:
        rsp = await bench.insert(ident, 2000 + length)
        assert rsp["error"] == 0 and rsp["moves"] == length, f"chain {length}: {rsp}"
        bench.stable_legs[ident] = 2000 + length
        dut._log.info("chain of %d moved under lookups in %d cycles", length, rsp["cycles"])

    # Delete chain heads and put them back under new legs
    for length, ident, _ in chains:
        del bench.stable_legs[ident]
        await bench.delete(ident)
        rsp = await bench.insert(ident, 3000 + length)
        assert rsp["error"] == 0, f"chain {length} head re-insert: {rsp}"
        bench.stable_legs[ident] = 3000 + length
        dut._log.info("chain head of %d re-inserted with %d moves in %d cycles", length, rsp["moves"],
                      rsp["cycles"])

    # Mixed churn among the bystanders
    moves_seen = []
    for _ in range(120):
        choice = bench.rng.random()
        if choice < 0.45 or not churn:
            ident = solver.solve(bench.rng.randrange(200, 350), bench.rng.randrange(200, 350))
            if bench.model.find(ident) is not None:
                continue
            churn.append(ident)
            leg = bench.rng.randrange(4096)
            rsp = await bench.insert(ident, leg)
            if rsp["error"]:
                churn.remove(ident)
            else:
                bench.stable_legs[ident] = leg
                moves_seen.append(rsp["moves"])
        elif choice < 0.75:
            ident = churn.pop(bench.rng.randrange(len(churn)))
            del bench.stable_legs[ident]
            await bench.delete(ident)
        elif choice < 0.9:
            ident = bench.rng.choice(bystanders)
            leg = bench.rng.randrange(4096)
            await bench.insert(ident, leg)
            bench.stable_legs[ident] = leg
        else:
            await bench.delete(bench.rng.choice(absent))
    stop["done"] = True
    await feeder
    cycles = bench.cycle - start_cycle
    offered = bench.offered_cycles - start_offered
    accepted = bench.accepted - start_accepted
    forced = bench.check_forced_slots(start_cycle)
    dut._log.info("churn: %d inserts placed, %d with moves, longest %d", len(moves_seen),
                  sum(m > 0 for m in moves_seen), max(moves_seen))
    dut._log.info("%d cycles: %d offered, %d accepted, %d delayed by a forced table read",
                  cycles, offered, accepted, forced)
    assert offered >= cycles - 2 * FORCE_WAIT, "the bench did not offer a record every cycle"
    assert accepted + forced == offered, "a record was refused outside a forced slot"
    await bench.drain()
    await bench.check_table()
    bench.finish()
    dut._log.info("no false miss, no false hit, %d records delivered, table matches the model", bench.delivered)


@cocotb.test()
async def test_command_timing(dut):
    """Answer times of table commands with no lookups and with a record offered every cycle."""
    bench = await setup(dut, 101)
    ident, load, temporary = chain_records(bench, 9, 0, 0)
    for number, member in enumerate(load):
        await bench.insert(member, number)
        bench.stable_legs[member] = number
    del bench.stable_legs[temporary]
    await bench.delete(temporary)
    rsp = await bench.insert(ident, 500)
    assert rsp["moves"] == 9 and rsp["cycles"] == 4 * 9 + 4, f"idle insert of 9 moves: {rsp}"
    bench.stable_legs[ident] = 500
    lone = bench.new_id()
    rsp = await bench.insert(lone, 7)
    assert rsp["moves"] == 0 and rsp["cycles"] == 3, f"idle insert: {rsp}"
    rsp = await bench.host(HOST_READ, addr=1 << 15, wdata=lone)
    assert rsp["cycles"] == 3, f"idle search: {rsp}"
    rsp = await bench.delete(lone)
    assert rsp["cycles"] == 3, f"idle delete: {rsp}"
    dut._log.info("idle answer times: 3 cycles for one read, %d for an insert of 9 moves", 4 * 9 + 4)

    stop = {"done": False}
    feeder = cocotb.start_soon(keep_offering(bench, [(1, load)], stop))
    for _ in range(4):
        await RisingEdge(dut.clk)
    rsp = await bench.insert(lone, 8)
    assert rsp["cycles"] == FORCE_WAIT + 3, f"insert under lookups: {rsp}"
    rsp = await bench.delete(lone)
    assert rsp["cycles"] == FORCE_WAIT + 3, f"delete under lookups: {rsp}"
    del bench.stable_legs[ident]
    await bench.delete(ident)
    rsp = await bench.insert(ident, 501)
    assert rsp["moves"] == 0 and rsp["cycles"] == FORCE_WAIT + 3, f"re-insert under lookups: {rsp}"
    bench.stable_legs[ident] = 501
    stop["done"] = True
    await feeder
    forced = bench.check_forced_slots(0)
    dut._log.info("under a record every cycle each command read waited %d cycles, %d forced slots",
                  FORCE_WAIT, forced)
    await bench.drain()
    bench.finish()


PATROL_INTERVAL = 4
ROWS = 2 * BUCKETS


async def patrol_round(bench, interval=PATROL_INTERVAL):
    """Runs the patrol for one visit of every row, then stops it; returns the reports it raised."""
    dut = bench.dut
    bench.take_reports()
    await RisingEdge(dut.clk)
    dut.patrol_interval.value = interval
    for _ in range(ROWS * interval + 2 * interval):
        await RisingEdge(dut.clk)
    dut.patrol_interval.value = 0
    for _ in range(8):
        await RisingEdge(dut.clk)
    return bench.take_reports()


def check_read(rsp, entry, loc):
    """A read of a clean or corrected place: the entry, or valid clear for an empty place."""
    assert rsp["ecc_error"] == 0, f"read {loc}: {rsp}"
    if entry is None:
        assert rsp["valid"] == 0, f"read {loc} should be empty: {rsp}"
    else:
        assert rsp["entry"] == pack_entry(entry), f"read {loc}: {rsp} want {entry}"


def report_places(reports):
    return {(loc, uncorrectable) for _, loc, uncorrectable in reports}


async def count_pulses(dut, signal, counter, key):
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(signal.value):
            counter[key] += 1


@cocotb.test()
async def test_ecc_sweep(dut):
    """The init sweep leaves every place a clean empty code word, and a deleted place patrols clean."""
    bench = Bench(dut, 111)
    await bench.start()
    await bench.reset()
    cycles = await bench.wait_init()
    dut._log.info("init sweep took %d cycles", cycles)
    assert BUCKETS - 1 <= cycles <= BUCKETS + 1, f"init sweep took {cycles} cycles"
    reports = await patrol_round(bench)
    assert not reports, f"patrol after the sweep reported {reports[:4]}"
    dut._log.info("patrol round over %d rows after the sweep: no error", ROWS)
    await bench.check_table()
    assert not bench.take_reports()
    dut._log.info("every place reads empty and clean")

    # A delete rewrites its whole place, so no leftover of the entry decodes as an error
    idents = [bench.new_id() for _ in range(64)]
    for number, ident in enumerate(idents):
        await bench.insert(ident, number)
    for ident in idents:
        await bench.delete(ident)
    reports = await patrol_round(bench)
    assert not reports, f"patrol after deletes reported {reports[:4]}"
    dut._log.info("patrol round after %d inserts and deletes: no error", len(idents))
    bench.finish()


@cocotb.test()
async def test_ecc_single_errors(dut):
    """Single flipped data, check and parity bits: exact lookups and host commands, reports, patrol repair."""
    bench = await setup(dut, 121)

    # Victims with a correctable error are moved clean
    ident, load, temporary = chain_records(bench, 3, 600, 600)
    for number, member in enumerate(load):
        flips = (bench.rng.randrange(85),) if member != temporary else ()
        await bench.insert(member, number, flips)
        bench.stable_legs[member] = number
    del bench.stable_legs[temporary]
    await bench.delete(temporary)
    rsp = await bench.insert(ident, 700)
    bench.stable_legs[ident] = 700
    dut._log.info("chain over victims with single errors: %d moves", rsp["moves"])

    flip_sets = [(0,), (37,), (63,), (64,), (75,), (76,), (77,), (80,), (83,), (84,), (3, 200), (100,), (5, 5)]
    flipped = []
    for number, flips in enumerate(flip_sets):
        member = bench.new_id()
        rsp = await bench.insert(member, 100 + number, flips)
        assert rsp["error"] == 0 and rsp["ecc_error"] == 0
        bench.stable_legs[member] = 100 + number
        flipped.append(member)
    clean = [bench.new_id() for _ in range(60)]
    for number, member in enumerate(clean):
        await bench.insert(member, 200 + number)
        bench.stable_legs[member] = 200 + number

    # A cleared place whose valid bit flips holds a raw ID that must not match
    decoy = bench.new_id()
    decoy_loc = next(loc for loc in bench.model.places(decoy) if bench.model.read(loc) is None)
    await bench.write(decoy_loc, decoy, flips=(76,))
    gone = bench.new_id()
    await bench.insert(gone, 55)
    rsp = await bench.delete(gone, flips=(10,))
    planted = {(way, bucket, slot) for way in range(2) for bucket in range(BUCKETS) for slot in range(SLOTS)
               if bench.model.status((way, bucket, slot)) == "corrected"}
    assert decoy_loc in planted and rsp["loc"] in planted
    assert not any(bench.model.read((way, bucket, slot)) is BAD
                   for way in range(2) for bucket in range(BUCKETS) for slot in range(SLOTS))
    dut._log.info("%d places hold a single error", len(planted))

    pool = flipped + clean + [decoy, gone] + [bench.new_id() for _ in range(20)] + load
    bench.take_reports()
    for member in pool:
        bench.queue.append(make_record(bench.rng, member))
    for _ in range(1500):
        bench.queue.append(make_record(bench.rng, bench.rng.choice(pool)))
    bench.out_stall = 0.3
    await bench.drain()
    bench.out_stall = 0.0
    reports = bench.take_reports()
    assert all(not uncorrectable for _, _, uncorrectable in reports), "uncorrectable report for a single error"
    found = {loc for _, loc, _ in reports}
    assert found <= planted, f"reports at places without an error: {found - planted}"
    looked = {loc for member in pool for loc in bench.model.places(member)}
    assert found == planted & looked, f"lookups missed errors at {(planted & looked) - found}"
    dut._log.info("lookups: %d delivered, %d misses, %d reports at %d places", bench.delivered,
                  bench.misses_seen, len(reports), len(found))

    for member in flipped:
        rsp = await bench.host(HOST_READ, addr=1 << 15, wdata=member)
        assert rsp["error"] == 0 and rsp["ecc_error"] == 0 and rsp["loc"] == bench.model.find(member)
        assert rsp["leg"] == bench.stable_legs[member], f"search {member:#x}: {rsp}"
    rsp = await bench.host(HOST_READ, addr=1 << 15, wdata=decoy)
    assert rsp["error"] == 1, f"search matched a cleared place: {rsp}"
    for loc in sorted(planted):
        rsp = await bench.read_loc(loc)
        check_read(rsp, bench.model.read(loc), loc)
    assert planted <= {loc for _, loc, _ in bench.take_reports()}
    dut._log.info("searches and reads return the corrected entries")

    reports = await patrol_round(bench)
    assert report_places(reports) == {(loc, 0) for loc in planted}, \
        f"patrol reported {report_places(reports)}, planted {planted}"
    assert len(reports) == len(planted), "a place was reported twice in one round"
    for way, bucket, _ in planted:
        bench.model.repair_row(way, bucket)
    reports = await patrol_round(bench)
    assert not reports, f"second patrol round found {reports[:4]}"
    dut._log.info("patrol found and wrote back %d places, the next round found nothing", len(planted))
    await bench.check_table()
    assert not bench.take_reports()
    for _ in range(300):
        bench.queue.append(make_record(bench.rng, bench.rng.choice(pool)))
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_ecc_double_errors(dut):
    """Two flipped bits: the place never matches, records beside it go on lost, inserts treat it as held."""
    bench = await setup(dut, 131)
    solver = bench.solver
    bad = bench.new_id()
    rsp = await bench.insert(bad, 5, flips=(2, 50))
    bad_loc = rsp["loc"]
    assert bench.model.read(bad_loc) is BAD
    home0, home1 = bench.model.homes(bad)
    neighbour = solver.solve(home0, home1)
    await bench.insert(neighbour, 6)
    bench.stable_legs[neighbour] = 6
    beside = solver.solve(home0, (home1 + 5) % BUCKETS)
    absent = [bench.new_id() for _ in range(20)]
    assert bench.model.lookup(bad) is LOST and bench.model.lookup(beside) is LOST

    bench.take_reports()
    for _ in range(600):
        member = bench.rng.choice([bad, beside, neighbour] + absent)
        bench.queue.append(make_record(bench.rng, member))
    await bench.drain()
    bench.finish()
    assert bench.lost_seen > 0
    reports = bench.take_reports()
    assert report_places(reports) == {(bad_loc, 1)}, f"reports {report_places(reports)}"
    dut._log.info("%d records lost beside the bad place, %d misses, %d hits of its neighbour",
                  bench.lost_seen, bench.misses_seen, bench.delivered - bench.lost_seen)

    rsp = await bench.read_loc(bad_loc)
    assert rsp["ecc_error"] == 1 and rsp["entry"] == bench.model.stored_data(bad_loc), f"read of bad place: {rsp}"
    rsp = await bench.search(bad)
    assert rsp["error"] == 1 and rsp["ecc_error"] == 1
    rsp = await bench.delete(bad)
    assert rsp["error"] == 1 and rsp["ecc_error"] == 1
    dut._log.info("read returns the stored bits with ECC_ERROR, search and delete never match the bad place")

    # Inserts count the bad place as held
    crowd = [solver.solve(home0, home1) for _ in range(3)]
    for number, member in enumerate(crowd):
        rsp = await bench.insert(member, 10 + number)
        if not rsp["error"]:
            bench.stable_legs[member] = 10 + number
        assert rsp["loc"] != bad_loc or rsp["error"], f"insert took the bad place: {rsp}"
    dut._log.info("inserts into the bad place's buckets: %s", [bench.model.find(member) for member in crowd])

    # With both slots of the way 0 bucket bad the insert search ends at once
    blocked0, blocked1 = 900, 901
    for flips in ((1, 2), (4, 9)):
        member = solver.solve(blocked0, blocked1)
        rsp = await bench.insert(member, 1, flips)
        assert rsp["loc"][0] == 0
    fillers = [solver.solve(blocked0, blocked1) for _ in range(3)]
    for number, member in enumerate(fillers[:2]):
        rsp = await bench.insert(member, 20 + number)
        assert rsp["loc"][0] == 1
        bench.stable_legs[member] = 20 + number
    fails = bench.fails_seen
    rsp = await bench.insert(fillers[2], 22)
    assert rsp["error"] == 1 and rsp["moves"] == 0, f"insert past two bad places: {rsp}"
    for _ in range(4):
        await RisingEdge(dut.clk)
    assert bench.fails_seen == fails + 1
    dut._log.info("insert with both way 0 places bad failed after %d moves", rsp["moves"])

    # The patrol reports the bad places and writes none of them back
    bad_places = {bad_loc, (0, blocked0, 0), (0, blocked0, 1)}
    reports = await patrol_round(bench)
    assert report_places(reports) == {(loc, 1) for loc in bad_places}, f"patrol reported {report_places(reports)}"
    for loc in sorted(bad_places):
        rsp = await bench.read_loc(loc)
        assert rsp["ecc_error"] == 1 and rsp["entry"] == bench.model.stored_data(loc), f"read {loc}: {rsp}"
    dut._log.info("patrol reported %d bad places and left their stored bits as they were", len(bad_places))

    # Symbol writes repair the bad places
    await bench.write(bad_loc, 0)
    await bench.write((0, blocked0, 0), pack_entry((fillers[2], 22)))
    bench.stable_legs[fillers[2]] = 22
    await bench.write((0, blocked0, 1), 0, flips=(7,))
    assert bench.model.lookup(bad) is None
    rsp = await bench.insert(bad, 8)
    bench.stable_legs[bad] = 8
    dut._log.info("repaired by symbol writes, %#x re-inserted at %s", bad, rsp["loc"])
    bench.take_reports()
    for _ in range(400):
        member = bench.rng.choice([bad, beside, neighbour, fillers[2]] + crowd + absent)
        bench.queue.append(make_record(bench.rng, member))
    await bench.drain()
    assert report_places(bench.take_reports()) <= {((0, blocked0, 1), 0)}
    await bench.check_table()
    bench.finish()
    dut._log.info("table matches the model, %d lost records in all", bench.lost_seen)


@cocotb.test()
async def test_ecc_commands_over_bad_place(dut):
    """A search, delete or insert that reads a place with an uncorrectable error ends with ECC_ERROR, whether the
    place is in a home bucket or in a bucket read by an insert's walk."""
    bench = await setup(dut, 141)
    solver = bench.solver

    # Two IDs of one bucket pair in way 0, the first rewritten with two flipped bits
    home0, home1 = 700, 701
    first, second, third = (solver.solve(home0, home1) for _ in range(3))
    await bench.insert(first, 1)
    await bench.insert(second, 2)
    bad_loc = (0, home0, 0)
    assert bench.model.find(first) == bad_loc and bench.model.find(second) == (0, home0, 1)
    await bench.write(bad_loc, pack_entry((first, 1)), flips=(3, 40))
    assert bench.model.read(bad_loc) is BAD
    dut._log.info("place %s of %#x now holds a two-bit error", bad_loc, first)

    rsp = await bench.search(first)
    assert rsp["error"] == 1 and rsp["ecc_error"] == 1, f"search of the bad place's ID: {rsp}"
    rsp = await bench.search(second)
    assert rsp["error"] == 0 and rsp["ecc_error"] == 1, f"search beside the bad place: {rsp}"
    rsp = await bench.delete(first)
    assert rsp["error"] == 1 and rsp["ecc_error"] == 1, f"delete of the bad place's ID: {rsp}"
    rsp = await bench.insert(third, 3)
    assert rsp["error"] == 0 and rsp["ecc_error"] == 1 and rsp["loc"] == (1, home1, 0), f"insert beside it: {rsp}"
    bench.stable_legs[second] = 2
    bench.stable_legs[third] = 3
    dut._log.info("search, delete and insert over the bad place ended with ECC_ERROR")

    # A walk whose second bucket holds a bad place and a free one
    start0, start1, walk1 = 800, 801, 802
    victim = solver.solve(start0, walk1)
    crowd = [victim] + [solver.solve(start0, start1) for _ in range(3)]
    for number, member in enumerate(crowd):
        rsp = await bench.insert(member, 10 + number)
        assert rsp["ecc_error"] == 0
        bench.stable_legs[member] = 10 + number
    assert bench.model.find(victim) == (0, start0, 0)
    stranger = solver.solve(bench.rng.randrange(900, 1000), walk1)
    await bench.write((1, walk1, 0), pack_entry((stranger, 30)), flips=(5, 60))
    mover = solver.solve(start0, start1)
    rsp = await bench.insert(mover, 40)
    assert rsp["error"] == 0 and rsp["moves"] == 1 and rsp["ecc_error"] == 1, f"insert walking past it: {rsp}"
    assert bench.model.find(victim) == (1, walk1, 1)
    bench.stable_legs[mover] = 40
    dut._log.info("insert whose walk read a bad place moved %#x and ended with ECC_ERROR", victim)

    for _ in range(300):
        bench.queue.append(make_record(bench.rng, bench.rng.choice(list(bench.stable_legs))))
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_ecc_patrol_race(dut):
    """A move into the other slot of a row between the patrol's read and its write-back is kept."""
    bench = Bench(dut, 141)
    await bench.start()
    solver = bench.solver
    counts = {"dropped": 0, "written": 0}
    cocotb.start_soon(count_pulses(dut, dut.u_dut.wb_drop, counts, "dropped"))
    cocotb.start_soon(count_pulses(dut, dut.u_dut.wb_write, counts, "written"))
    interval = 16
    bucket_b, bucket_c = 40, 41
    races = 0
    for delay in range(interval - 14, interval + 4):
        await FallingEdge(dut.clk)
        await bench.reset()
        await bench.wait_init()
        bench.stable_legs.clear()
        # Row 0 of way 0, the patrol's first, ends with a single error in slot 0 and room for a moved entry in slot 1
        temporary = [solver.solve(0, 501 + number) for number in range(2)]
        for member in temporary:
            await bench.insert(member, 2)
        mover = solver.solve(0, bucket_c)
        await bench.insert(mover, 3)
        head = solver.solve(bucket_b, bucket_c)
        await bench.insert(head, 4)
        await bench.insert(solver.solve(bucket_b, 503), 5)
        await bench.insert(solver.solve(bucket_b, bucket_c), 6)
        for member in temporary:
            await bench.delete(member)
        first = solver.solve(0, 500)
        await bench.insert(first, 1, flips=(20,))
        assert bench.model.status((0, 0, 0)) == "corrected" and bench.model.read((0, 0, 1)) is None
        legs = {first: 1, mover: 3, head: 4}
        newcomer = solver.solve(bucket_b, bucket_c)
        dropped = counts["dropped"]

        await RisingEdge(dut.clk)
        dut.patrol_interval.value = interval
        for _ in range(delay):
            await RisingEdge(dut.clk)
        rsp = await bench.insert(newcomer, 9)
        assert rsp["moves"] == 2 and bench.model.find(mover) == (0, 0, 1), f"move into row 0: {rsp}"
        for _ in range(2 * interval):
            await RisingEdge(dut.clk)
        dut.patrol_interval.value = 0
        legs[newcomer] = 9
        for member, leg in legs.items():
            rsp = await bench.host(HOST_READ, addr=1 << 15, wdata=member)
            assert rsp["error"] == 0 and rsp["leg"] == leg and rsp["loc"] == bench.model.find(member), \
                f"delay {delay}: {member:#x} {rsp}"
        rsp = await bench.read_loc((0, 0, 1))
        assert rsp["valid"] == 1 and rsp["id"] == mover, f"delay {delay}: moved entry lost: {rsp}"
        raced = counts["dropped"] - dropped
        races += raced
        dut._log.info("insert %d cycles after the patrol start: %d write-backs dropped", delay, raced)
        for member in legs:
            bench.queue.append(make_record(bench.rng, member))
            bench.stable_legs[member] = legs[member]
        await bench.drain()
    assert races > 0, "no trial put the move between the patrol's read and its write-back"
    dut._log.info("%d dropped write-backs, %d written, every moved entry kept", races, counts["written"])
    bench.finish()


@cocotb.test()
async def test_ecc_patrol_forced(dut):
    """Under a record every cycle the patrol takes forced slots, one in 65, and still repairs its rows."""
    bench = await setup(dut, 151)
    solver = bench.solver
    planted = []
    for bucket in range(3):
        member = solver.solve(bucket, 700 + bucket)
        rsp = await bench.insert(member, 40 + bucket, flips=(bench.rng.randrange(85),))
        planted.append(rsp["loc"])
    residents = [bench.new_id() for _ in range(200)]
    residents = [member for member in residents if min(bench.model.homes(member)[0], 3) == 3]
    for number, member in enumerate(residents):
        await bench.insert(member, number)
    absent = [member for member in (bench.new_id() for _ in range(40)) if bench.model.homes(member)[0] > 3]
    bench.take_reports()

    start_cycle = bench.cycle
    start_offered = bench.offered_cycles
    start_accepted = bench.accepted
    stop = {"done": False}
    feeder = cocotb.start_soon(keep_offering(bench, [(4, residents), (1, absent)], stop))
    for _ in range(4):
        await RisingEdge(dut.clk)
    dut.patrol_interval.value = 1
    for _ in range(40 * (FORCE_WAIT + 1)):
        await RisingEdge(dut.clk)
    dut.patrol_interval.value = 0
    stop["done"] = True
    await feeder
    cycles = bench.cycle - start_cycle
    offered = bench.offered_cycles - start_offered
    accepted = bench.accepted - start_accepted
    forced = bench.check_forced_slots(start_cycle)
    dut._log.info("%d cycles: %d offered, %d accepted, %d refused for forced patrol reads",
                  cycles, offered, accepted, forced)
    assert accepted + forced == offered, "a record was refused outside a forced slot"
    assert forced >= 35, f"only {forced} forced patrol slots"
    await bench.drain()
    reports = bench.take_reports()
    assert report_places(reports) == {(loc, 0) for loc in planted}, f"patrol reported {report_places(reports)}"
    for loc in planted:
        bench.model.repair_row(loc[0], loc[1])
        rsp = await bench.read_loc(loc)
        check_read(rsp, bench.model.read(loc), loc)
    assert not bench.take_reports(), "a patrolled place still held its error"
    dut._log.info("patrol repaired %d places in its forced slots", len(planted))
    bench.finish()
