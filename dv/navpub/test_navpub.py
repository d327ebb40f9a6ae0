"""NAV publisher and background-port arbiter testbench with a model of the banks' background ports."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

BANKS = 8
ROWS = 128
BASKETS = BANKS * ROWS
GROUPS = 8
ACC_W = 80
ACC_MASK = (1 << ACC_W) - 1
VALUE_MASK = (1 << 128) - 1
RATE_ONE = 100_000_000
BG_READ, BG_INIT = 0, 1
REQ_W = 92
RSP_W = 697
REGS, NAV = 0, 1
CLIENT_NAME = {REGS: "register block", NAV: "publisher"}
WATCHDOG_CYCLES = 2000

ROW_FIELDS = [("etf_scaled_bid", 64), ("etf_scaled_ask", 64), ("etf_raw_bid", 32), ("etf_raw_ask", 32),
              ("coverage", 48), ("bad_critical", 16), ("slot_count", 48),
              ("bid_sum", 80), ("bid_carry", 80), ("ask_sum", 80), ("ask_carry", 80),
              ("rate_bid", 32), ("rate_ask", 32),
              ("slot_mask", 8), ("rebuilding", 1)]
NAV_FIELDS = [("reserved_basket", 6), ("basket", 10), ("flags", 16), ("coverage", 48), ("reserved", 48),
              ("v_bid", 128), ("v_ask", 128)]
REQ_FIELDS = [("op", 1), ("row", 7), ("group", 3), ("cash", 64), ("bad_critical", 16), ("rebuilding", 1)]
# Carry-save pairs near the top bit: each reads as (sum + carry) mod 2^80, signed
TOP = 1 << (ACC_W - 1)
EDGE_PAIRS = [(TOP, TOP), (TOP, TOP - 1), (TOP - 1, 1), (TOP, 0), (TOP - 1, 0), (ACC_MASK, 1), (ACC_MASK, ACC_MASK),
              (TOP + 5, TOP - 7), (TOP - 3, TOP + 1), (1, ACC_MASK - 1), (TOP | 0x1234, ACC_MASK - 0x1234)]
EDGE_RATES = [0, 1, -1, RATE_ONE, 108_345_000, 65_432, (1 << 31) - 1, -(1 << 31)]


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def convert(group, row):
    """Converted bid and ask of one group: the value times the rate its sign picks, exact."""
    rate_bid, rate_ask = (RATE_ONE, RATE_ONE) if group == 0 else (signed(row["rate_bid"], 32),
                                                                   signed(row["rate_ask"], 32))
    value_bid = signed(row["bid_sum"] + row["bid_carry"], ACC_W)
    value_ask = signed(row["ask_sum"] + row["ask_carry"], ACC_W)
    converted_bid = value_bid * (rate_bid if value_bid >= 0 else rate_ask)
    converted_ask = value_ask * (rate_ask if value_ask >= 0 else rate_bid)
    return converted_bid, converted_ask


def expected_message(basket, rows):
    """NAV message built from the eight group reads of one basket; the row fields come from group 0's read."""
    row = rows[0]
    flags = int(row["bad_critical"] == 0) | (row["rebuilding"] << 1) | (int(row["slot_mask"] != 0) << 2)
    totals = [0, 0]
    for group, group_row in enumerate(rows):
        for side, converted in enumerate(convert(group, group_row)):
            totals[side] += converted
    return {"reserved_basket": 0, "basket": basket, "flags": flags, "coverage": row["coverage"], "reserved": 0,
            "v_bid": totals[0] & VALUE_MASK, "v_ask": totals[1] & VALUE_MASK}


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.bank_ready = 1.0        # chance a bank takes a request in a cycle
        self.bank_latency = (1, 3)   # cycles from acceptance to response
        self.client_rate = 0.0       # chance the register block starts a request
        self.nav_ready = 1.0
        self.interval = 0
        self.patterns = False        # draw carry-save pairs and rates from the edge cases
        self.fixed = {}              # (basket, group) to fields that the bank returns for that read
        self.received = {}
        self.pending = [[] for _ in range(BANKS)]   # accepted requests awaiting a response, in order
        self.holding = [None] * BANKS
        self.outstanding = [0] * BANKS
        self.last_grant = [NAV] * BANKS
        self.presented = [False] * BANKS
        self.expected = {}
        self.reading = {}
        self.group_reads = 0
        self.next_basket = 0
        self.messages = 0
        self.nav_reads = []
        self.last_message = None
        self.spacing_skip = 0
        self.grants = [[0, 0] for _ in range(BANKS)]
        self.errors = []
        self.progress = 0
        self.in_reset = False

    def error(self, text):
        if len(self.errors) < 20:
            self.errors.append(f"cycle {self.cycle}: {text}")

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.publish_enable.value = 0
        dut.publish_interval.value = 0
        dut.bank_req_ready.value = 0
        dut.bank_rsp_valid.value = 0
        dut.bank_rsp.value = 0
        dut.regs_req_valid.value = 0
        dut.regs_req.value = 0
        dut.m_nav_tready.value = 0
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        cocotb.start_soon(self.cycle_loop())

    async def reset(self, cycles=3):
        """Resets the block and, like the real banks and requesters, drops everything they held."""
        self.in_reset = True
        self.dut.rst_n.value = 0
        self.last_grant = [NAV] * BANKS
        self.presented = [False] * BANKS
        self.expected = {}
        self.reading = {}
        self.next_basket = 0
        self.nav_reads = []
        self.last_message = None
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if int(self.dut.bank_req_valid.value) or int(self.dut.m_nav_tvalid.value):
                self.error("request or message during reset")
            if int(self.dut.regs_req_ready.value):
                self.error("register block taken during reset")
        await RisingEdge(self.dut.clk)
        self.in_reset = False
        self.dut.rst_n.value = 1

    def configure(self, enable, interval):
        if interval != self.interval:
            self.nav_reads = []
            self.last_message = None
        self.interval = interval
        self.dut.publish_enable.value = int(enable)
        self.dut.publish_interval.value = interval

    def random_row(self, group):
        row = {name: self.rng.getrandbits(width) for name, width in ROW_FIELDS}
        if self.rng.random() < 0.5:
            row["bad_critical"] = 0
        if self.rng.random() < 0.5:
            row["slot_mask"] = 0
        for side in ("bid", "ask"):
            if self.patterns:
                pair = self.rng.choice(EDGE_PAIRS)
                if self.rng.random() < 0.5:
                    pair = pair[::-1]
                row[f"{side}_sum"], row[f"{side}_carry"] = pair
                row[f"rate_{side}"] = self.rng.choice(EDGE_RATES) & 0xFFFFFFFF
            elif self.rng.random() < 0.2:
                row[f"{side}_sum"] = ACC_MASK - self.rng.getrandbits(8)
        # The bank reads the dollar group's rates as exactly one, most of the time in this bench
        if group == 0 and self.rng.random() < 0.7:
            row["rate_bid"] = row["rate_ask"] = RATE_ONE
        return row

    def bank_row(self, basket, group):
        row = self.random_row(group)
        row.update(self.fixed.get((basket, group), {}))
        return row

    def drive(self):
        """Drives bank readiness, responses, the register block and the output sink for this cycle."""
        dut = self.dut
        ready = 0
        rsp_valid = 0
        rsp_word = 0
        if self.in_reset:
            self.pending = [[] for _ in range(BANKS)]
            self.holding = [None] * BANKS
            self.outstanding = [0] * BANKS
        for bank in range(BANKS):
            if self.rng.random() < self.bank_ready:
                ready |= 1 << bank
            queue = self.pending[bank]
            if queue and queue[0]["due"] <= self.cycle:
                request = queue[0]
                rsp_valid |= 1 << bank
                rsp_word |= pack(ROW_FIELDS, request["row"]) << (bank * RSP_W)
        dut.bank_req_ready.value = ready
        dut.bank_rsp_valid.value = rsp_valid
        dut.bank_rsp.value = rsp_word
        self.driven_rsp = rsp_valid
        valid = 0
        word = 0
        for bank in range(BANKS):
            held = self.holding[bank]
            if held is None and not self.in_reset and self.rng.random() < self.client_rate:
                # Give register reads a nonzero cash word, which tells them from the publisher's reads
                held = {"op": self.rng.choice((BG_INIT, BG_READ)), "row": self.rng.randrange(ROWS),
                        "group": self.rng.randrange(GROUPS),
                        "cash": self.rng.getrandbits(64) | 1, "bad_critical": self.rng.getrandbits(16),
                        "rebuilding": self.rng.getrandbits(1)}
                self.holding[bank] = held
            if held is not None:
                valid |= 1 << bank
                word |= pack(REQ_FIELDS, held) << (bank * REQ_W)
        dut.regs_req_valid.value = valid
        dut.regs_req.value = word
        dut.m_nav_tready.value = int(self.rng.random() < self.nav_ready)

    def sample(self):
        """Checks grants, response routing and messages as seen before the next edge."""
        dut = self.dut
        req_valid = int(dut.bank_req_valid.value)
        req_ready = int(dut.bank_req_ready.value)
        requests = int(dut.bank_req.value)
        regs_valid = int(dut.regs_req_valid.value)
        nav_valid = int(dut.nav_req_valid.value)
        regs_ready = int(dut.regs_req_ready.value)
        routed = [int(dut.regs_rsp_valid.value), int(dut.nav_rsp_valid.value)]
        for bank in range(BANKS):
            bit = 1 << bank
            # Check the response goes to the requester that asked
            if self.driven_rsp & bit:
                request = self.pending[bank].pop(0)
                for client in (REGS, NAV):
                    if bool(routed[client] & bit) != (client == request["client"]):
                        self.error(f"bank {bank}: response for the {CLIENT_NAME[request['client']]} "
                                   f"routed to the {CLIENT_NAME[client]}")
                if request["client"] == REGS:
                    self.outstanding[bank] -= 1
            elif any(r & bit for r in routed):
                self.error(f"bank {bank}: response without one from the bank")

            if not req_valid & bit:
                if self.presented[bank]:
                    self.error(f"bank {bank}: request withdrawn before it was taken")
                continue
            request = unpack(REQ_FIELDS, requests >> (bank * REQ_W))
            is_nav = request["op"] == BG_READ and not request["cash"]
            client = NAV if is_nav else REGS
            if is_nav and (request["bad_critical"] or request["rebuilding"]):
                self.error(f"bank {bank}: publisher read with init fields set")
            # Check the turn-taking choice when a request is first shown
            if not self.presented[bank]:
                waiting = [c for c, v in ((REGS, regs_valid), (NAV, nav_valid)) if v & bit]
                order = [1 - self.last_grant[bank], self.last_grant[bank]]
                want = next(c for c in order if c in waiting)
                if client != want:
                    self.error(f"bank {bank}: granted the {CLIENT_NAME[client]}, the turn is the "
                               f"{CLIENT_NAME[want]}'s")
            if client == REGS:
                held = self.holding[bank]
                if held is None or any(held[k] != request[k] for k, _ in REQ_FIELDS):
                    self.error(f"bank {bank}: request of the register block altered")
            taken = bool(req_ready & bit)
            self.presented[bank] = not taken
            if bool(regs_ready & bit) != (taken and client == REGS):
                self.error(f"bank {bank}: ready to the register block is wrong")
            if not taken:
                continue
            self.last_grant[bank] = client
            self.grants[bank][client] += 1
            self.progress = self.cycle
            start = max(self.cycle + self.rng.randint(*self.bank_latency),
                        self.pending[bank][-1]["due"] + 1 if self.pending[bank] else 0)
            row = self.bank_row(request["row"] * BANKS + bank, request["group"])
            self.pending[bank].append({"client": client, "due": start + 1, "row": row})
            if client == NAV:
                self.nav_read(request["row"] * BANKS + bank, request["group"], row)
            else:
                self.holding[bank] = None
                self.outstanding[bank] += 1

        if int(dut.m_nav_tvalid.value) and int(dut.m_nav_tready.value):
            got = unpack(NAV_FIELDS, int(dut.m_nav_tdata.value))
            want = self.expected.pop(self.next_basket, None)
            if want is None:
                self.error(f"message for basket {got['basket']} before its read, expected {self.next_basket}")
            elif got != want:
                self.error(f"basket {self.next_basket}: got {got} want {want}")
            self.received.setdefault(got["basket"], got)
            if self.spacing_skip:
                self.spacing_skip -= 1
            elif self.nav_ready == 1.0 and self.last_message is not None:
                if self.cycle - self.last_message < max(self.interval, 1):
                    self.error(f"messages {self.cycle - self.last_message} cycles apart, interval {self.interval}")
            self.last_message = self.cycle
            self.next_basket = (self.next_basket + 1) % BASKETS
            self.messages += 1
            self.progress = self.cycle

    def nav_read(self, basket, group, row):
        """Checks that a basket's groups are read 0 to 7 in a run, and the first reads of baskets are spaced."""
        if group == 0:
            if basket in self.expected or basket in self.reading:
                self.error(f"basket {basket} read again before it was published")
            if self.reading:
                self.error(f"basket {basket} started before the groups of basket {next(iter(self.reading))}")
            self.reading = {basket: [row]}
            if self.nav_reads and self.cycle - self.nav_reads[-1] < max(self.interval, 1):
                self.error(f"baskets started {self.cycle - self.nav_reads[-1]} cycles apart, "
                           f"interval {self.interval}")
            self.nav_reads.append(self.cycle)
        elif basket not in self.reading or len(self.reading[basket]) != group:
            self.error(f"basket {basket} group {group} read out of turn")
            return
        else:
            self.reading[basket].append(row)
        self.group_reads += 1
        if group == GROUPS - 1:
            self.expected[basket] = expected_message(basket, self.reading.pop(basket))

    async def cycle_loop(self):
        self.driven_rsp = 0
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            self.drive()
            await ReadOnly()
            if self.in_reset or not int(self.dut.rst_n.value):
                continue
            self.sample()

    async def run_until(self, messages, limit=200000):
        start = self.messages
        first = self.cycle
        while self.messages - start < messages:
            await RisingEdge(self.dut.clk)
            assert self.cycle - self.progress < WATCHDOG_CYCLES, "no progress"
            assert self.cycle - first < limit, "too slow"
            assert not self.errors, "\n".join(self.errors)
        return self.cycle - first

    async def settle(self, cycles=200):
        self.client_rate = 0.0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        assert not self.errors, "\n".join(self.errors)
        assert all(not queue for queue in self.pending), "bank responses still owed"
        assert not any(self.outstanding), f"register requests unanswered: {self.outstanding}"


async def setup(dut, seed):
    bench = Bench(dut, seed)
    await bench.start()
    await bench.reset()
    return bench


@cocotb.test()
async def test_publish_walk(dut):
    """Two full sweeps over all baskets, every message checked against the bank rows."""
    bench = await setup(dut, 1)
    bench.configure(True, 0)
    cycles = await bench.run_until(2 * BASKETS)
    dut._log.info("%d messages in %d cycles (%.2f a cycle)", 2 * BASKETS, cycles, 2 * BASKETS / cycles)
    bench.configure(False, 0)
    await bench.settle()


@cocotb.test()
async def test_interval_and_backpressure(dut):
    """Reads at least publish_interval cycles apart, with slow banks and a stalling sink."""
    bench = await setup(dut, 2)
    for interval, bank_ready, sink in ((7, 0.5, 0.5), (1, 0.3, 0.8), (20, 1.0, 0.1), (3, 0.7, 0.0), (5, 0.6, 1.0)):
        bench.bank_ready = bank_ready
        bench.bank_latency = (1, 6)
        bench.nav_ready = sink
        bench.configure(True, interval)
        if sink == 0.0:
            for _ in range(300):
                await RisingEdge(dut.clk)
            assert len(bench.expected) <= 6, f"{len(bench.expected)} reads outstanding with a blocked sink"
            dut._log.info("sink blocked: reads stopped at %d outstanding", len(bench.expected))
            bench.nav_ready = 1.0
            bench.last_message = None
            bench.spacing_skip = 3  # messages started while the sink was blocked leave back to back
        cycles = await bench.run_until(150)
        sink_text = "blocked, then always ready" if sink == 0.0 else f"ready {sink:.1f}"
        dut._log.info("interval %d, bank ready %.1f, sink %s: 150 messages in %d cycles",
                      interval, bank_ready, sink_text, cycles)
    bench.configure(False, 0)
    await bench.settle()


@cocotb.test()
async def test_arbitration(dut):
    """Register block and publisher share every bank, take turns at it and get their own responses back."""
    bench = await setup(dut, 3)
    bench.client_rate = 0.6
    bench.bank_ready = 0.6
    bench.bank_latency = (1, 4)
    bench.nav_ready = 0.9
    bench.configure(True, 0)
    cycles = await bench.run_until(600)
    totals = [sum(bank[c] for bank in bench.grants) for c in (REGS, NAV)]
    dut._log.info("%d cycles: grants register block %d, publisher %d", cycles, *totals)
    assert min(totals) > 0
    bench.configure(False, 0)
    await bench.settle()


@cocotb.test()
async def test_enable_toggle(dut):
    """Turning publishing off stops new reads; turning it on resumes at the next basket."""
    bench = await setup(dut, 4)
    bench.bank_latency = (1, 5)
    bench.configure(True, 2)
    await bench.run_until(100)
    bench.configure(False, 2)
    for _ in range(50):
        await RisingEdge(dut.clk)
    reads = len(bench.nav_reads)
    for _ in range(200):
        await RisingEdge(dut.clk)
    assert len(bench.nav_reads) == reads, "reads continued while publishing was off"
    assert not bench.expected and not bench.reading, "read left unpublished"
    paused_at = bench.next_basket
    bench.configure(True, 2)
    await bench.run_until(100)
    dut._log.info("paused after basket %d, resumed and reached basket %d", paused_at - 1, bench.next_basket - 1)
    bench.configure(False, 2)
    await bench.settle()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset during reads, arbitration and a stalled message; the walk restarts at basket 0."""
    bench = await setup(dut, 5)
    bench.client_rate = 0.4
    bench.bank_ready = 0.7
    bench.nav_ready = 0.5
    bench.configure(True, 0)
    await bench.run_until(333)
    await bench.reset(2)
    dut._log.info("reset after 333 messages")
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert not int(dut.m_nav_tvalid.value), "message in the first cycle after reset"
    await bench.run_until(100)
    assert bench.next_basket == 100, f"walk did not restart at basket 0: next {bench.next_basket}"
    bench.configure(False, 0)
    await bench.settle()
    dut._log.info("walk restarted at basket 0 after reset")


@cocotb.test()
async def test_conversion_edges(dut):
    """Carry-save pairs near the top bit, both signs and extreme rates in every group, against the model."""
    bench = await setup(dut, 6)
    bench.patterns = True
    bench.bank_latency = (1, 5)
    bench.bank_ready = 0.8
    bench.nav_ready = 0.9
    bench.configure(True, 0)
    cycles = await bench.run_until(400)
    signs = {(got["v_bid"] >> 127, got["v_ask"] >> 127) for got in bench.received.values()}
    dut._log.info("400 messages in %d cycles, sign pairs of Vbid and Vask seen: %s", cycles, sorted(signs))
    assert len(signs) == 4, f"not every sign pair was published: {signs}"
    bench.configure(False, 0)
    await bench.settle()


@cocotb.test()
async def test_foreign_group(dut):
    """A dollar group and a short and long foreign group, checked against hand-worked values."""
    bench = await setup(dut, 7)
    zero = {"bid_sum": 0, "bid_carry": 0, "ask_sum": 0, "ask_carry": 0}
    for basket in (0, 1):
        for group in range(GROUPS):
            bench.fixed[(basket, group)] = dict(zero)
    # Basket 0: dollar bid 5,000 held as a pair that wraps, dollar ask 6,000
    bench.fixed[(0, 0)].update(bid_sum=TOP, bid_carry=TOP + 5_000, ask_sum=6_000)
    # Group 3 in EUR at 1.08345/1.08346: bid value -2,000 (takes the ask rate), ask value 3,000
    bench.fixed[(0, 3)].update(bid_sum=ACC_MASK - 1_999, ask_sum=1_000, ask_carry=2_000,
                                rate_bid=108_345_000, rate_ask=108_346_000)
    # Basket 1: group 7 alone, ask value -1 read from a pair with both top bits set, a negative ask rate
    bench.fixed[(1, 7)].update(bid_sum=7, ask_sum=TOP, ask_carry=TOP - 1,
                                rate_bid=50_000_000, rate_ask=-3 & 0xFFFFFFFF)
    bench.configure(True, 0)
    await bench.run_until(2)
    got = [bench.received[0], bench.received[1]]
    want = [(5_000 * RATE_ONE - 2_000 * 108_346_000, 6_000 * RATE_ONE + 3_000 * 108_346_000),
            (7 * 50_000_000, -1 * 50_000_000)]
    for basket in (0, 1):
        pair = (signed(got[basket]["v_bid"], 128), signed(got[basket]["v_ask"], 128))
        dut._log.info("basket %d: Vbid %d, Vask %d (units of 1e-12 dollar)", basket, *pair)
        assert pair == want[basket], f"basket {basket}: got {pair}, want {want[basket]}"
    bench.configure(False, 0)
    await bench.settle()
