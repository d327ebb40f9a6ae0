"""NAV publisher and background-port arbiter testbench with a model of the banks' background ports."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

BANKS = 8
ROWS = 128
BASKETS = BANKS * ROWS
ACC_MASK = (1 << 80) - 1
BG_READ, BG_INIT = 0, 1
REQ_W = 89
RSP_W = 633
REGS, NAV = 0, 1
CLIENT_NAME = {REGS: "register block", NAV: "publisher"}
WATCHDOG_CYCLES = 2000

ROW_FIELDS = [("nav_bid_sum", 80), ("nav_bid_carry", 80), ("nav_ask_sum", 80), ("nav_ask_carry", 80),
              ("etf_scaled_bid", 64), ("etf_scaled_ask", 64), ("etf_raw_bid", 32), ("etf_raw_ask", 32),
              ("coverage", 48), ("bad_critical", 16), ("slot_count", 48),
              ("slot_mask", 8), ("rebuilding", 1)]
NAV_FIELDS = [("reserved_basket", 6), ("basket", 10), ("flags", 16), ("coverage", 48), ("reserved", 16),
              ("nav_bid", 80), ("nav_ask", 80)]
REQ_FIELDS = [("op", 1), ("row", 7), ("cash", 64), ("bad_critical", 16), ("rebuilding", 1)]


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


def expected_message(basket, row):
    """NAV message built from the bank row a read returned."""
    flags = int(row["bad_critical"] == 0) | (row["rebuilding"] << 1) | (int(row["slot_mask"] != 0) << 2)
    return {"reserved_basket": 0, "basket": basket, "flags": flags, "coverage": row["coverage"], "reserved": 0,
            "nav_bid": (row["nav_bid_sum"] + row["nav_bid_carry"]) & ACC_MASK,
            "nav_ask": (row["nav_ask_sum"] + row["nav_ask_carry"]) & ACC_MASK}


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
        self.pending = [[] for _ in range(BANKS)]   # accepted requests awaiting a response, in order
        self.holding = [None] * BANKS
        self.outstanding = [0] * BANKS
        self.last_grant = [NAV] * BANKS
        self.presented = [False] * BANKS
        self.expected = {}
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

    def random_row(self):
        row = {name: self.rng.getrandbits(width) for name, width in ROW_FIELDS}
        if self.rng.random() < 0.5:
            row["bad_critical"] = 0
        if self.rng.random() < 0.5:
            row["slot_mask"] = 0
        for name in ("nav_bid_sum", "nav_bid_carry", "nav_ask_sum", "nav_ask_carry"):
            if self.rng.random() < 0.2:
                row[name] = ACC_MASK - self.rng.getrandbits(8)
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
            row = self.random_row()
            self.pending[bank].append({"client": client, "due": start + 1, "row": row})
            if client == NAV:
                basket = request["row"] * BANKS + bank
                if basket in self.expected:
                    self.error(f"basket {basket} read twice before it was published")
                self.expected[basket] = expected_message(basket, row)
                if self.nav_reads and self.cycle - self.nav_reads[-1] < max(self.interval, 1):
                    self.error(f"reads {self.cycle - self.nav_reads[-1]} cycles apart, interval {self.interval}")
                self.nav_reads.append(self.cycle)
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
            if self.spacing_skip:
                self.spacing_skip -= 1
            elif self.nav_ready == 1.0 and self.last_message is not None:
                if self.cycle - self.last_message < max(self.interval, 1):
                    self.error(f"messages {self.cycle - self.last_message} cycles apart, interval {self.interval}")
            self.last_message = self.cycle
            self.next_basket = (self.next_basket + 1) % BASKETS
            self.messages += 1
            self.progress = self.cycle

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
    assert not bench.expected, "read left unpublished"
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
