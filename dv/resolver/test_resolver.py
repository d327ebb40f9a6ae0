"""Resolver tests against the reference model."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

from bank_types import (ACC_BITS, BASKET_CFG, EV_OUT_BLOCKED, EV_OUT_COMMIT, EV_OUT_KILL, EV_OUT_TRIGGER,
                        HOST_READ, HOST_REQ, HOST_RSP, HOST_WRITE, MSG_COMMIT, MSG_KILL, MSG_TRIGGER, SLOTS,
                        SLOT_COMMIT, SLOT_FREE, SLOT_KILL, SLOT_SPEC, TBL_BASKET, TRIG, UPD_BASIS, UPD_FIX, UPD_STATUS,
                        UPD_TICK, UPD_UNDO, to_unsigned)
from resolver_model import BANKS, EVAL, FX_GROUPS, RATE_ONE, SCALE, ResolverModel, convert

WATCHDOG = 3000
ROWS = 128


def log(dut, text):
    dut._log.info(text)


def split(rng, value):
    """A random carry-save pair of a group value, with the corner pairs now and then."""
    style = rng.randrange(8)
    if style == 0:
        total_sum = 1 << (ACC_BITS - 1)
    elif style == 1:
        total_sum = (1 << ACC_BITS) - 1
    else:
        total_sum = rng.randrange(1 << ACC_BITS)
    return total_sum, to_unsigned(value - total_sum, ACC_BITS)


def make_eval(rng, basket, nav_bid=0, nav_ask=0, scaled_bid=0, scaled_ask=0, raw_bid=0, raw_ask=0, coverage=1000,
              bad_critical=0, mask=0, pending=0, rebuilding=0, kind=UPD_TICK, spec=0, slot=0, epoch=0, tag=0,
              group=0, rate_bid=None, rate_ask=None, refresh_only=0, clear_groups=0, bid_pair=None, ask_pair=None):
    """An evaluation of one group with each value split into a random carry-save pair, or given as a (sum, carry)
    pair of 80-bit words. The dollar group comes with unit rates."""
    bid_sum, bid_carry = split(rng, nav_bid) if bid_pair is None else bid_pair
    ask_sum, ask_carry = split(rng, nav_ask) if ask_pair is None else ask_pair
    rate_bid = RATE_ONE if rate_bid is None else rate_bid
    rate_ask = RATE_ONE if rate_ask is None else rate_ask
    assert group != 0 or (rate_bid, rate_ask) == (RATE_ONE, RATE_ONE), "dollar group with other rates"
    return {
        "kind": kind, "basket": basket, "group": group, "refresh_only": refresh_only, "clear_groups": clear_groups,
        "values": {"bid_sum": bid_sum, "bid_carry": bid_carry, "ask_sum": ask_sum, "ask_carry": ask_carry,
                   "rate_bid": to_unsigned(rate_bid, 32), "rate_ask": to_unsigned(rate_ask, 32)},
        "etf_scaled_bid": to_unsigned(scaled_bid, 64), "etf_scaled_ask": to_unsigned(scaled_ask, 64),
        "etf_raw_bid": to_unsigned(raw_bid, 32), "etf_raw_ask": to_unsigned(raw_ask, 32),
        "coverage": coverage, "bad_critical": to_unsigned(bad_critical, 16),
        "slot_mask": mask, "slot_pending": pending, "rebuilding": rebuilding,
        "order": {"spec": spec, "slot": slot, "epoch": epoch, "tag": tag},
    }


def buy_eval(rng, basket, fire=True, **kwargs):
    """Buy condition true (NAV bid 1,000 over the scaled ask) or false, sell condition false."""
    scaled = rng.randrange(10**9, 10**12)
    nav_bid = scaled + (1000 if fire else -1000)
    kwargs.setdefault("raw_ask", rng.randrange(1, 1 << 31))
    kwargs.setdefault("raw_bid", rng.randrange(1, 1 << 31))
    return make_eval(rng, basket, nav_bid=nav_bid, nav_ask=scaled * 4, scaled_ask=scaled, scaled_bid=scaled,
                     **kwargs)


class ResolverBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = ResolverModel()
        self.lanes = [deque() for _ in range(BANKS)]
        self.current = [None] * BANKS
        self.eval_rate = 1.0
        self.verdicts = deque()
        self.verdict_current = None
        self.host = deque()
        self.host_current = None
        self.host_responses = deque()
        self.tready_rate = 1.0
        self.slot_state = [SLOT_FREE] * SLOTS
        self.slot_release = 0
        self.inhibit = 0
        self.trigger_enable = 1
        self.expected = [deque() for _ in range(BANKS)]
        self.expected_verdicts = deque()
        self.sent_tags = deque()
        self.cycle = 0
        self.last_accept = -100
        self.last_progress = 0
        self.accept_cycle = {}
        self.latencies = []
        self.stall_cycles = 0
        self.counts = {"trigger": 0, "commit": 0, "kill": 0, "blocked": 0}
        self.outputs = []
        self.running = True

    async def reset(self, cycles=4):
        dut = self.dut
        dut.rst_n.value = 0
        self.apply_controls()
        dut.eval_valid.value = 0
        dut.verdict_valid.value = 0
        dut.host_req_valid.value = 0
        dut.m_trig_tready.value = 1
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1

    def apply_controls(self):
        dut = self.dut
        dut.slot_state.value = sum(state << (2 * slot) for slot, state in enumerate(self.slot_state))
        dut.slot_release.value = self.slot_release
        dut.inhibit.value = self.inhibit
        dut.trigger_enable.value = self.trigger_enable

    async def wait_init(self):
        for _ in range(400):
            await RisingEdge(self.dut.clk)
            if int(self.dut.init_done.value):
                return
        raise AssertionError("init sweep did not finish")

    def outstanding(self):
        return any(self.expected) or self.expected_verdicts

    def pending_inputs(self):
        return (any(self.lanes) or any(item is not None for item in self.current) or self.verdicts
                or self.verdict_current is not None or self.host or self.host_current is not None)

    async def run(self):
        dut = self.dut
        while self.running:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if not int(dut.rst_n.value):
                continue

            # Epochs of triggers still to leave must show as busy, and nothing may show once all is out
            busy = int(dut.busy.value)
            need = 0
            for lane in self.expected:
                for message, epoch in lane:
                    need |= 1 << epoch
            assert busy & need == need, f"busy {busy:04b} misses epochs {need:04b}"
            if not need and self.cycle - self.last_accept > 4:
                assert busy == 0, f"busy {busy:04b} with nothing in flight"

            # Settle provisional arms as the slot states change, then take evaluations
            self.model.resolve(self.slot_state)
            ready = int(dut.eval_ready.value)
            for lane in range(BANKS):
                item = self.current[lane]
                if item is None:
                    continue
                if (ready >> lane) & 1:
                    messages = self.model.evaluate(item, self.slot_state, self.inhibit, self.trigger_enable)
                    for message in messages:
                        self.expected[lane].append((message, item["order"]["epoch"]))
                        self.accept_cycle[id(message)] = self.cycle
                    self.current[lane] = None
                    self.last_accept = self.cycle
                    self.last_progress = self.cycle
                else:
                    self.stall_cycles += 1

            if self.verdict_current is not None and int(dut.verdict_ready.value):
                self.expected_verdicts.append(self.verdict_current)
                self.verdict_current = None

            if self.host_current is not None and int(dut.host_req_ready.value):
                if self.host_current.get("config") is not None:
                    self.model.cfg[self.host_current["addr"]] = self.host_current["config"]
                self.host_responses.append(self.host_current)
                self.host_current = None
            if int(dut.host_rsp_valid.value):
                assert self.host_responses, "host response with no request"
                request = self.host_responses.popleft()
                response = HOST_RSP.unpack(int(dut.host_rsp_data.value))
                request["check"](response)
                self.last_progress = self.cycle

            # Output stream
            if int(dut.trig_sent_valid.value):
                self.sent_tags.append(int(dut.trig_sent_tag.value))
            if int(dut.m_trig_tvalid.value) and int(dut.m_trig_tready.value):
                message = TRIG.unpack(int(dut.m_trig_tdata.value))
                self.outputs.append(message)
                self.last_progress = self.cycle
                if message["kind"] == MSG_TRIGGER:
                    lane = message["basket"] % BANKS
                    assert self.expected[lane], f"unexpected trigger {message}"
                    expected, _ = self.expected[lane].popleft()
                    assert message == expected, f"trigger {message}, model {expected}"
                    self.latencies.append(self.cycle - self.accept_cycle.pop(id(expected)))
                    assert self.sent_tags and self.sent_tags.popleft() == message["tag"], "trigger tag not reported"
                else:
                    assert self.expected_verdicts, f"unexpected verdict {message}"
                    expected = self.expected_verdicts.popleft()
                    assert message == expected, f"verdict {message}, sent {expected}"
            events = int(dut.events.value)
            self.counts["trigger"] += (events >> EV_OUT_TRIGGER) & 1
            self.counts["commit"] += (events >> EV_OUT_COMMIT) & 1
            self.counts["kill"] += (events >> EV_OUT_KILL) & 1
            self.counts["blocked"] += (events >> EV_OUT_BLOCKED) & 1

            # Drive the next cycle
            valid = 0
            data = 0
            for lane in range(BANKS):
                if self.current[lane] is None and self.lanes[lane] and self.rng.random() < self.eval_rate:
                    self.current[lane] = self.lanes[lane].popleft()
                if self.current[lane] is not None:
                    valid |= 1 << lane
                    data |= EVAL.pack(self.current[lane]) << (lane * EVAL.width)
            dut.eval_valid.value = valid
            dut.eval_data.value = data
            if self.verdict_current is None and self.verdicts:
                self.verdict_current = self.verdicts.popleft()
            dut.verdict_valid.value = int(self.verdict_current is not None)
            if self.verdict_current is not None:
                dut.verdict_data.value = TRIG.pack(self.verdict_current)
            if self.host_current is None and self.host:
                self.host_current = self.host.popleft()
            dut.host_req_valid.value = int(self.host_current is not None)
            if self.host_current is not None:
                dut.host_req_data.value = HOST_REQ.pack(self.host_current)
            dut.m_trig_tready.value = int(self.rng.random() < self.tready_rate)
            self.apply_controls()

    async def drain(self, label):
        start = self.cycle
        self.last_progress = self.cycle
        while self.pending_inputs() or self.outstanding() or self.host_responses or self.cycle - self.last_accept < 6:
            await RisingEdge(self.dut.clk)
            if self.cycle - self.last_progress > WATCHDOG:
                raise AssertionError(f"{label}: no progress for {WATCHDOG} cycles")
        log(self.dut, f"{label}: done in {self.cycle - start} cycles, {len(self.outputs)} messages out so far")

    def send(self, ev):
        self.lanes[ev["basket"] % BANKS].append(ev)

    def configure(self, basket, enable=1, buy_threshold=0, sell_threshold=0, coverage_threshold=100):
        cfg = {"enable": enable, "buy_threshold": to_unsigned(buy_threshold, 64),
               "sell_threshold": to_unsigned(sell_threshold, 64), "coverage_threshold": coverage_threshold}

        def check(response):
            assert not response["error"], f"configuration write of basket {basket} refused"

        self.host.append({"op": HOST_WRITE, "table_sel": TBL_BASKET, "addr": basket,
                          "wdata": BASKET_CFG.pack(cfg), "config": cfg, "check": check})

    def host_read(self, basket, expected_error=False, table_sel=TBL_BASKET):
        def check(response):
            assert response["error"] == int(expected_error), f"host read of {basket}: error {response['error']}"
            if not expected_error:
                cfg = self.model.config(basket)
                assert response["rdata"] == BASKET_CFG.pack(cfg), f"host read of basket {basket} differs"

        self.host.append({"op": HOST_READ, "table_sel": table_sel, "addr": basket, "wdata": 0, "check": check})

    def check_counts(self):
        triggers = sum(1 for message in self.outputs if message["kind"] == MSG_TRIGGER)
        commits = sum(1 for message in self.outputs if message["kind"] == MSG_COMMIT)
        kills = sum(1 for message in self.outputs if message["kind"] == MSG_KILL)
        assert self.counts["trigger"] == triggers, f"trigger events {self.counts['trigger']}, triggers {triggers}"
        assert self.counts["commit"] == commits and self.counts["kill"] == kills, "verdict events differ"
        assert self.counts["blocked"] == self.model.blocked, \
            f"blocked events {self.counts['blocked']}, model {self.model.blocked}"


async def start(dut, seed):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    bench = ResolverBench(dut, seed)
    assert len(dut.eval_data) == BANKS * EVAL.width, "evaluation layout differs from the port"
    assert len(dut.host_req_data) == HOST_REQ.width and len(dut.m_trig_tdata) == TRIG.width
    await bench.reset()
    cocotb.start_soon(bench.run())
    await bench.wait_init()
    log(dut, "reset sweep done")
    return bench


def triggers_of(bench, basket):
    return [message for message in bench.outputs if message["kind"] == MSG_TRIGGER and message["basket"] == basket]


async def speculative_rounds(bench, rounds, evaluations, speculative, committed):
    """Rounds of two open slots with random evaluations under them, verdicts at a quiet point and committed
    traffic after them. speculative(slots, masks) makes one evaluation under the open slots and keeps each
    basket's mask in masks, and committed() makes one evaluation after the verdicts."""
    rng = bench.rng
    for _ in range(rounds):
        slots = rng.sample(range(SLOTS), 2)
        for open_slot in slots:
            bench.slot_state[open_slot] = SLOT_SPEC
        await bench.drain("open")
        masks = {}
        for _ in range(evaluations):
            bench.send(speculative(slots, masks))
        await bench.drain("speculative evaluations")
        for open_slot in slots:
            bench.slot_state[open_slot] = rng.choice((SLOT_COMMIT, SLOT_KILL))
        await bench.drain("verdicts")
        for _ in range(6):
            bench.send(committed())
        await bench.drain("after verdicts")
        bench.slot_state = [SLOT_FREE] * SLOTS


@cocotb.test()
async def test_gates_each_alone(dut):
    """Each gating condition alone stops a trigger and leaves the arm as it was."""
    bench = await start(dut, 5)
    rng = bench.rng
    basket = 42
    bench.configure(basket, coverage_threshold=500)
    await bench.drain("configure")

    bench.send(buy_eval(rng, basket))
    await bench.drain("baseline")
    assert len(triggers_of(bench, basket)) == 1, "baseline evaluation did not fire"
    bench.send(buy_eval(rng, basket, fire=False))

    cases = [
        ("basket disabled", {}, {"enable": 0}),
        ("trigger enable off", {}, None),
        ("rebuilding", {"rebuilding": 1}, {}),
        ("coverage below threshold", {"coverage": 499}, {}),
        ("bad critical leg", {"bad_critical": 1}, {}),
        ("bad critical count negative", {"bad_critical": -1}, {}),
        ("trigger inhibit", {}, None),
        ("other slot speculative", {"mask": 0b100}, {}),
        ("killed slot with count", {"mask": 0b1000, "pending": 0b1000}, {}),
        ("own slot killed", {"spec": 1, "slot": 5, "mask": 0b100000}, {}),
        ("undo update", {"kind": UPD_UNDO, "spec": 1, "slot": 5, "mask": 0b100000}, {}),
        ("status update", {"kind": UPD_STATUS}, {}),
        ("fix update", {"kind": UPD_FIX}, {}),
    ]
    bench.slot_state[2] = SLOT_SPEC
    bench.slot_state[3] = SLOT_KILL
    bench.slot_state[5] = SLOT_KILL
    for name, fields, cfg in cases:
        before = len(triggers_of(bench, basket))
        if cfg:
            bench.configure(basket, coverage_threshold=500, **cfg)
        if name == "trigger enable off":
            bench.trigger_enable = 0
        if name == "trigger inhibit":
            bench.inhibit = 1
        await bench.drain(f"{name}: set up")
        bench.send(buy_eval(rng, basket, **fields))
        await bench.drain(f"{name}: gated evaluation")
        assert len(triggers_of(bench, basket)) == before, f"{name}: fired"
        bench.trigger_enable = 1
        bench.inhibit = 0
        if cfg:
            bench.configure(basket, coverage_threshold=500)
        await bench.drain(f"{name}: restore")
        bench.send(buy_eval(rng, basket))
        await bench.drain(f"{name}: control evaluation")
        assert len(triggers_of(bench, basket)) == before + 1, f"{name}: arm changed by a gated evaluation"
        bench.send(buy_eval(rng, basket, fire=False))
        await bench.drain(f"{name}: re-arm")

    # Threshold boundaries on both sides
    bench.configure(basket, buy_threshold=-77, sell_threshold=123, coverage_threshold=0)
    await bench.drain("thresholds")
    for margin, fires in ((-77, True), (-78, False), (-76, True)):
        bench.send(make_eval(rng, basket, nav_bid=10**15 + margin, scaled_ask=10**15, nav_ask=10**16, raw_ask=9,
                             coverage=0))
        bench.send(make_eval(rng, basket, nav_bid=0, scaled_ask=10**15, nav_ask=10**16, coverage=0))
    for margin in (123, 122, 124):
        bench.send(make_eval(rng, basket, nav_ask=-(10**15), scaled_bid=margin - 10**15, scaled_ask=10**18,
                             raw_bid=11, coverage=0))
        bench.send(make_eval(rng, basket, nav_ask=10**15, scaled_ask=10**18, coverage=0))
    await bench.drain("threshold boundaries")
    bench.check_counts()
    bench.running = False


@cocotb.test()
async def test_margin_exact(dut):
    """Random carry-save values over the whole range, near the wrap and near each threshold."""
    bench = await start(dut, 9)
    rng = bench.rng
    baskets = list(range(0, 1024, 7))
    for basket in baskets:
        bench.configure(basket, buy_threshold=rng.randrange(-(1 << 63), 1 << 63),
                        sell_threshold=rng.randrange(-(1 << 63), 1 << 63), coverage_threshold=0)
    await bench.drain("configure")
    half = 1 << (ACC_BITS - 1)
    for _ in range(1500):
        basket = rng.choice(baskets)
        cfg = bench.model.cfg[basket]
        buy_threshold = cfg["buy_threshold"] - (1 << 64) if cfg["buy_threshold"] >> 63 else cfg["buy_threshold"]
        sell_threshold = cfg["sell_threshold"] - (1 << 64) if cfg["sell_threshold"] >> 63 else cfg["sell_threshold"]
        style = rng.randrange(4)
        scaled_ask = rng.randrange(-(1 << 63), 1 << 63)
        scaled_bid = rng.randrange(-(1 << 63), 1 << 63)
        if style == 0:
            nav_bid = rng.randrange(-half, half)
            nav_ask = rng.randrange(-half, half)
        elif style == 1:
            nav_bid = rng.choice((half - 1, -half, half - rng.randrange(1 << 64), -half + rng.randrange(1 << 64)))
            nav_ask = rng.choice((half - 1, -half, half - rng.randrange(1 << 64), -half + rng.randrange(1 << 64)))
        else:
            nav_bid = scaled_ask + buy_threshold + rng.choice((-1, 0, 1))
            nav_ask = scaled_bid - sell_threshold + rng.choice((-1, 0, 1))
        bench.send(make_eval(rng, basket, nav_bid=nav_bid, nav_ask=nav_ask, scaled_bid=scaled_bid,
                             scaled_ask=scaled_ask, raw_bid=rng.randrange(1 << 32), raw_ask=rng.randrange(1 << 32),
                             coverage=rng.randrange(1 << 48), tag=rng.randrange(256), epoch=rng.randrange(4)))
    bench.eval_rate = 0.8
    bench.tready_rate = 0.7
    await bench.drain("random margins")
    log(dut, f"{len(bench.outputs)} triggers from 1500 evaluations")
    assert len(bench.outputs) > 200, "too few triggers to exercise the margins"
    bench.check_counts()
    bench.running = False


@cocotb.test()
async def test_provisional_arming(dut):
    """Arm changes under a speculative slot are kept on commit and reversed on kill."""
    bench = await start(dut, 13)
    rng = bench.rng
    for basket in range(8):
        bench.configure(basket, coverage_threshold=0)
    await bench.drain("configure")
    slot = 4
    bit = 1 << slot

    async def set_slot(state, label):
        bench.slot_state[slot] = state
        await bench.drain(label)

    # A speculative trigger is killed: the real order must still fire
    for outcome, basket in ((SLOT_KILL, 0), (SLOT_COMMIT, 1)):
        await set_slot(SLOT_SPEC, "slot opens")
        bench.send(buy_eval(rng, basket, spec=1, slot=slot, mask=bit, pending=bit, tag=0x40 + basket))
        await bench.drain("speculative trigger")
        await set_slot(outcome, "verdict")
        bench.send(buy_eval(rng, basket, tag=0x10 + basket))
        await bench.drain("committed tick after the verdict")
        expected = 2 if outcome == SLOT_KILL else 1
        assert len(triggers_of(bench, basket)) == expected, \
            f"basket {basket}: {len(triggers_of(bench, basket))} triggers, expected {expected}"
        await set_slot(SLOT_FREE, "release")

    # A killed frame re-arms a fired basket: the reversal must stop a second committed order
    for outcome, basket in ((SLOT_KILL, 2), (SLOT_COMMIT, 3)):
        bench.send(buy_eval(rng, basket, tag=0x20))
        await bench.drain("committed trigger")
        await set_slot(SLOT_SPEC, "slot opens")
        bench.send(buy_eval(rng, basket, fire=False, spec=1, slot=slot, mask=bit, pending=bit, tag=0x50))
        await bench.drain("speculative re-arm")
        await set_slot(outcome, "verdict")
        bench.send(buy_eval(rng, basket, tag=0x21))
        await bench.drain("committed tick after the verdict")
        expected = 1 if outcome == SLOT_KILL else 2
        assert len(triggers_of(bench, basket)) == expected, \
            f"basket {basket}: {len(triggers_of(bench, basket))} triggers, expected {expected}"
        await set_slot(SLOT_FREE, "release")

    # Undo traffic after a kill: blocked while the count is open, re-arms once it closes
    basket = 4
    bench.send(buy_eval(rng, basket, tag=0x30))
    await set_slot(SLOT_SPEC, "slot opens")
    bench.send(buy_eval(rng, basket, fire=False, spec=1, slot=slot, mask=bit, pending=bit))
    await set_slot(SLOT_KILL, "kill")
    bench.send(buy_eval(rng, basket, fire=False, kind=UPD_UNDO, spec=1, slot=slot, mask=bit, pending=bit))
    bench.send(buy_eval(rng, basket, tag=0x31))
    bench.send(buy_eval(rng, basket, fire=False, kind=UPD_UNDO, spec=1, slot=slot, mask=bit, pending=0))
    bench.send(buy_eval(rng, basket, tag=0x32, mask=bit, pending=0))
    await bench.drain("undo sequence")
    assert [message["tag"] for message in triggers_of(bench, basket)] == [0x30, 0x32], "undo sequence triggers"
    await set_slot(SLOT_FREE, "release")

    # A speculative status update whose slot is already killed does not re-arm
    basket = 5
    bench.send(buy_eval(rng, basket, tag=0x33))
    await set_slot(SLOT_KILL, "slot killed")
    bench.send(buy_eval(rng, basket, fire=False, kind=UPD_STATUS, spec=1, slot=slot, mask=bit, pending=0))
    bench.send(buy_eval(rng, basket, tag=0x34, mask=bit, pending=0))
    await bench.drain("status update of a killed slot")
    assert [message["tag"] for message in triggers_of(bench, basket)] == [0x33], "killed status update re-armed"
    await set_slot(SLOT_FREE, "release")

    # Random speculative traffic with verdicts at quiet points. A basket's mask only grows while its slots are
    # open, as in the bank.
    def speculative(slots, masks):
        basket = rng.randrange(8)
        own = rng.choice(slots + [None])
        mask = masks.get(basket, 0) | sum(1 << s for s in slots if rng.random() < 0.5)
        if own is not None:
            mask |= 1 << own
        masks[basket] = mask
        return buy_eval(rng, basket, fire=rng.random() < 0.6, spec=int(own is not None), slot=own or 0, mask=mask,
                        pending=mask & rng.randrange(256), kind=rng.choice((UPD_TICK, UPD_TICK, UPD_STATUS)),
                        tag=rng.randrange(256))

    def committed():
        basket = rng.randrange(8)
        return buy_eval(rng, basket, fire=rng.random() < 0.6, mask=rng.randrange(256), pending=rng.randrange(256),
                        tag=rng.randrange(256))

    await speculative_rounds(bench, 40, 12, speculative, committed)
    log(dut, f"random speculation: {len(bench.outputs)} triggers")
    bench.check_counts()
    bench.running = False


@cocotb.test()
async def test_purity(dut):
    """Speculative, killed and committed slots in the mask, each against the evaluation's own slot."""
    bench = await start(dut, 17)
    rng = bench.rng
    bench.slot_state = [SLOT_FREE, SLOT_SPEC, SLOT_SPEC, SLOT_KILL, SLOT_KILL, SLOT_COMMIT, SLOT_COMMIT, SLOT_FREE]
    cases = [
        # mask, pending, spec, slot, fires
        (0b00000010, 0b00000010, 1, 1, True),
        (0b00000110, 0b00000110, 1, 1, False),
        (0b00000100, 0b00000100, 0, 0, False),
        (0b00001000, 0b00001000, 0, 0, False),
        (0b00001000, 0b00000000, 0, 0, True),
        (0b00010000, 0b00010000, 1, 4, False),
        (0b01100000, 0b01100000, 0, 0, True),
        (0b01100010, 0b01100000, 1, 1, True),
        (0b10000000, 0b10000000, 0, 0, True),
        (0b00011000, 0b00001000, 0, 0, False),
    ]
    for index in range(len(cases)):
        bench.configure(16 + index, coverage_threshold=0)
    await bench.drain("configure")
    for index, (mask, pending, spec, slot, fires) in enumerate(cases):
        basket = 16 + index
        bench.send(buy_eval(rng, basket, mask=mask, pending=pending, spec=spec, slot=slot, tag=index))
    await bench.drain("purity cases")
    for index, (mask, pending, spec, slot, fires) in enumerate(cases):
        count = len(triggers_of(bench, 16 + index))
        assert count == int(fires), f"case {index} (mask {mask:08b}, pending {pending:08b}): {count} triggers"
    bench.check_counts()
    bench.running = False


@cocotb.test()
async def test_release_in_flight(dut):
    """A committed slot in the mask is freed and taken by another frame while the evaluation is in the lane. The
    new frame never reached the basket, so the evaluation must fire."""
    bench = await start(dut, 29)
    rng = bench.rng
    slot = 2
    bit = 1 << slot
    names = {SLOT_SPEC: "speculative", SLOT_KILL: "killed"}
    cases = [(delay, state) for state in names for delay in range(4)]
    for index in range(len(cases)):
        bench.configure(24 + index, coverage_threshold=0)
    await bench.drain("configure")
    for index, (delay, state) in enumerate(cases):
        basket = 24 + index
        lane = basket % BANKS
        bench.slot_state[slot] = SLOT_COMMIT
        bench.send(buy_eval(rng, basket, mask=bit, pending=bit, tag=index))

        # Free the slot a few cycles after the lane takes the evaluation, then hand it to another frame
        while bench.lanes[lane] or bench.current[lane] is not None:
            await RisingEdge(dut.clk)
        for _ in range(delay):
            await RisingEdge(dut.clk)
        bench.slot_state[slot] = SLOT_FREE
        bench.slot_release = bit
        await RisingEdge(dut.clk)
        bench.slot_release = 0
        bench.slot_state[slot] = state
        await bench.drain(f"release {delay} cycles after the take, slot {names[state]} again")
        count = len(triggers_of(bench, basket))
        assert count == 1, f"release {delay} cycles after the take, slot {names[state]} again: {count} triggers"
        bench.slot_state[slot] = SLOT_FREE
    bench.check_counts()
    bench.running = False


@cocotb.test()
async def test_full_queue_backpressure(dut):
    """Fill one lane's trigger queue with the output stopped, then drain it under random backpressure."""
    bench = await start(dut, 19)
    rng = bench.rng
    lane_baskets = [row * BANKS for row in range(ROWS)]
    other_baskets = [row * BANKS + 3 for row in range(40)]
    for basket in lane_baskets + other_baskets:
        bench.configure(basket, coverage_threshold=0)
    await bench.drain("configure")
    bench.tready_rate = 0.0
    for basket in lane_baskets:
        bench.send(buy_eval(rng, basket, tag=basket % 64, epoch=1))
    for basket in lane_baskets[:80]:
        bench.send(buy_eval(rng, basket, fire=False, epoch=1))
        bench.send(buy_eval(rng, basket, tag=basket % 64, epoch=2))
    for basket in other_baskets:
        bench.send(buy_eval(rng, basket, tag=7, epoch=3))
    for _ in range(600):
        await RisingEdge(dut.clk)
    ready = int(dut.eval_ready.value)
    assert not ready & 1, "lane 0 still takes evaluations with its queue full"
    log(dut, f"lane 0 held off after {sum(1 for m in bench.expected[0])} queued triggers, "
             f"busy {int(dut.busy.value):04b}")
    assert int(dut.busy.value) & 0b0110 == 0b0110, "queued epochs not reported busy"
    bench.tready_rate = 0.5
    await bench.drain("drain under backpressure")
    lane0 = [message for message in bench.outputs if message["basket"] % BANKS == 0]
    assert len(lane0) == 208, f"{len(lane0)} lane 0 triggers, expected 208"
    bench.check_counts()
    bench.running = False


@cocotb.test()
async def test_hot_leg_burst(dut):
    """Every basket fires in one burst: the lanes never stall and the stream runs at one message a cycle."""
    bench = await start(dut, 23)
    rng = bench.rng
    for basket in range(1024):
        bench.configure(basket, coverage_threshold=0)
    await bench.drain("configure all baskets")
    for basket in range(1024):
        bench.send(buy_eval(rng, basket, tag=basket % 256))
    bench.stall_cycles = 0
    start_cycle = bench.cycle
    first_output = len(bench.outputs)
    await bench.drain("hot leg")
    took = bench.cycle - start_cycle
    log(dut, f"1024 triggers in {took} cycles, {bench.stall_cycles} lane stall cycles")
    assert len(bench.outputs) - first_output == 1024
    assert bench.stall_cycles == 0, "a lane stalled in the hot-leg burst"
    assert took <= 1024 + 20, f"burst took {took} cycles"
    bench.check_counts()
    bench.running = False


@cocotb.test()
async def test_idle_latency(dut):
    """An evaluation on an idle path reaches the output six cycles after it is taken."""
    bench = await start(dut, 29)
    rng = bench.rng
    bench.configure(77, coverage_threshold=0)
    await bench.drain("configure")
    bench.latencies = []
    for index in range(5):
        bench.send(buy_eval(rng, 77, tag=index))
        bench.send(buy_eval(rng, 77, fire=False))
        await bench.drain(f"single trigger {index}")
    log(dut, f"idle latencies {bench.latencies}")
    assert set(bench.latencies) == {6}, f"idle latency {bench.latencies}, budget 5 plus 1 output"
    bench.running = False


@cocotb.test()
async def test_verdict_merge(dut):
    """Verdict messages share the stream fairly and follow every trigger of their tag."""
    bench = await start(dut, 31)
    rng = bench.rng
    for basket in range(256):
        bench.configure(basket, coverage_threshold=0)
    await bench.drain("configure")
    bench.tready_rate = 0.8
    for rnd in range(6):
        tags = rng.sample(range(256), 8)
        for basket in range(rnd * 40, rnd * 40 + 40):
            bench.send(buy_eval(rng, basket % 256, tag=rng.choice(tags)))
            bench.send(buy_eval(rng, basket % 256, fire=False))
        await bench.drain(f"round {rnd}: triggers")
        for tag in tags:
            bench.verdicts.append({"kind": rng.choice((MSG_COMMIT, MSG_KILL)), "tag": tag, "basket": 0, "side": 0,
                                   "reserved": 0, "price": 0})
        for basket in range(rnd * 40 + 40, rnd * 40 + 48):
            bench.send(buy_eval(rng, basket % 256, tag=rng.choice([t for t in range(256) if t not in tags])))
        await bench.drain(f"round {rnd}: verdicts with other triggers")
    bench.check_counts()
    bench.running = False


@cocotb.test()
async def test_host_access(dut):
    """Configuration reads and writes, refused requests, and writes while evaluations flow."""
    bench = await start(dut, 37)
    rng = bench.rng
    for basket in rng.sample(range(1024), 40):
        bench.configure(basket, enable=rng.randrange(2), buy_threshold=rng.randrange(-(1 << 63), 1 << 63),
                        sell_threshold=rng.randrange(-(1 << 63), 1 << 63), coverage_threshold=rng.randrange(1 << 48))
        bench.host_read(basket)
    bench.host_read(5, expected_error=True, table_sel=TBL_BASKET + 1)
    bench.host_read(1024, expected_error=True)
    await bench.drain("host reads and writes")
    for basket in range(64):
        bench.configure(basket, coverage_threshold=0)
    await bench.drain("configure")
    for _ in range(400):
        basket = rng.randrange(64)
        bench.send(buy_eval(rng, basket, fire=rng.random() < 0.5, tag=rng.randrange(256)))
        if rng.random() < 0.1:
            bench.configure(basket, coverage_threshold=0, buy_threshold=rng.choice((0, 10**6)))
    bench.eval_rate = 0.9
    await bench.drain("writes while evaluations flow")
    bench.check_counts()
    bench.running = False


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset while triggers queue, then a host write and an evaluation offered in the first cycle after reset."""
    bench = await start(dut, 41)
    rng = bench.rng
    for basket in range(64):
        bench.configure(basket, coverage_threshold=0)
    await bench.drain("configure")
    bench.tready_rate = 0.3
    for basket in range(64):
        bench.send(buy_eval(rng, basket, tag=basket))
    for _ in range(40):
        await RisingEdge(dut.clk)
    bench.running = False
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.eval_valid.value = 0
    dut.host_req_valid.value = 0
    dut.verdict_valid.value = 0
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    log(dut, "reset asserted in mid-traffic")

    bench = ResolverBench(dut, 42)
    basket = 9
    cfg = {"enable": 1, "buy_threshold": 0, "sell_threshold": 0, "coverage_threshold": 0}
    dut.host_req_valid.value = 1
    dut.host_req_data.value = HOST_REQ.pack(op=HOST_WRITE, table_sel=TBL_BASKET, addr=basket,
                                            wdata=BASKET_CFG.pack(cfg))
    dut.eval_valid.value = 1 << (basket % BANKS)
    dut.eval_data.value = EVAL.pack(buy_eval(rng, basket + 8)) << ((basket % BANKS) * EVAL.width)
    dut.m_trig_tready.value = 1
    dut.rst_n.value = 1
    waited = 0
    while True:
        await RisingEdge(dut.clk)
        host_taken = int(dut.host_req_ready.value)
        eval_taken = (int(dut.eval_ready.value) >> (basket % BANKS)) & 1
        assert not (host_taken or eval_taken) or int(dut.init_done.value), "request taken during the reset sweep"
        if host_taken:
            break
        waited += 1
        assert waited < 400, "host request offered after reset was never taken"
    log(dut, f"host write taken {waited} cycles after reset")
    dut.host_req_valid.value = 0
    dut.eval_valid.value = 0
    assert not int(dut.m_trig_tvalid.value), "output valid right after reset"
    bench.model.cfg[basket] = cfg
    bench.host_responses.append({"check": lambda response: None})
    cocotb.start_soon(bench.run())
    for _ in range(4):
        await RisingEdge(dut.clk)
    bench.send(buy_eval(rng, basket, tag=3))
    await bench.drain("trigger after reset")
    assert len(triggers_of(bench, basket)) == 1, "no trigger after reset"
    bench.running = False


@cocotb.test()
async def test_both_sides(dut):
    """Both sides fire in one evaluation: buy leaves first, then sell, under backpressure."""
    bench = await start(dut, 43)
    rng = bench.rng
    for basket in range(16):
        bench.configure(basket, buy_threshold=-(10**6), sell_threshold=-(10**6), coverage_threshold=0)
    await bench.drain("configure")
    bench.tready_rate = 0.5
    for basket in range(16):
        bench.send(make_eval(rng, basket, nav_bid=10**9, nav_ask=10**9, scaled_bid=10**9, scaled_ask=10**9,
                             raw_bid=111 + basket, raw_ask=222 + basket, tag=basket))
    await bench.drain("double triggers")
    for basket in range(16):
        sides = [(message["side"], message["price"]) for message in triggers_of(bench, basket)]
        assert sides == [(0, 222 + basket), (1, 111 + basket)], f"basket {basket}: {sides}"
    bench.check_counts()
    bench.running = False


@cocotb.test()
async def test_basis_evaluations(dut):
    """A basis evaluation never fires and never counts as blocked, re-arms a side whose condition is false, and
    leaves an armed side armed."""
    bench = await start(dut, 47)
    rng = bench.rng
    for basket in range(8, 16):
        bench.configure(basket, coverage_threshold=0)
    await bench.drain("configure")

    # Condition true on an armed side: no trigger, and the next tick fires
    basket = 8
    bench.send(buy_eval(rng, basket, kind=UPD_BASIS))
    await bench.drain("basis with the condition true")
    assert not triggers_of(bench, basket), "a basis evaluation fired"
    bench.send(buy_eval(rng, basket, tag=0x11))
    await bench.drain("tick after the basis evaluation")
    assert [m["tag"] for m in triggers_of(bench, basket)] == [0x11], "the basis evaluation disarmed the side"

    # Condition false re-arms a fired side, condition true leaves it disarmed
    for basket, rearm in ((9, True), (10, False)):
        bench.send(buy_eval(rng, basket, tag=0x20))
        bench.send(buy_eval(rng, basket, fire=not rearm, kind=UPD_BASIS))
        bench.send(buy_eval(rng, basket, tag=0x21))
        await bench.drain(f"basket {basket}: fire, basis evaluation, tick")
        tags = [m["tag"] for m in triggers_of(bench, basket)]
        assert tags == ([0x20, 0x21] if rearm else [0x20]), f"basket {basket}: triggers {tags}"

    # Gates shut, the inhibit on or an open slot in the mask: nothing counts as blocked
    basket = 11
    blocked = bench.model.blocked
    bench.slot_state[3] = SLOT_SPEC
    bench.inhibit = 1
    await bench.drain("inhibit on")
    bench.send(buy_eval(rng, basket, kind=UPD_BASIS))
    bench.send(buy_eval(rng, basket, kind=UPD_BASIS, mask=0b1000, pending=0b1000))
    bench.send(buy_eval(rng, basket, kind=UPD_BASIS, coverage=0, bad_critical=1))
    await bench.drain("blocked basis evaluations")
    bench.inhibit = 0
    bench.slot_state[3] = SLOT_FREE
    await bench.drain("inhibit off")
    assert bench.model.blocked == blocked and not triggers_of(bench, basket), "a basis evaluation counted as blocked"
    bench.check_counts()
    bench.running = False


@cocotb.test()
async def test_basis_under_speculation(dut):
    """A basis or status-only evaluation has no slot of its own. A speculative slot in the mask does not stop its
    re-arm, which is kept if the slot commits and reversed if it is killed."""
    bench = await start(dut, 53)
    rng = bench.rng
    for basket in range(16, 32):
        bench.configure(basket, coverage_threshold=0)
    await bench.drain("configure")
    slot = 6
    bit = 1 << slot

    async def verdict_then_tick(basket, outcome, fired, tag, label, **fields):
        """Give the slot its verdict and send a tick, which fires again only if the slot committed."""
        bench.slot_state[slot] = outcome
        await bench.drain("verdict")
        bench.send(buy_eval(rng, basket, tag=tag, **fields))
        await bench.drain("tick after the verdict")
        tags = [m["tag"] for m in triggers_of(bench, basket)]
        expected = [fired] if outcome == SLOT_KILL else [fired, tag]
        assert tags == expected, f"{label}: triggers {tags}, expected {expected}"
        bench.slot_state[slot] = SLOT_FREE
        await bench.drain("release")

    for kind, first in ((UPD_BASIS, 16), (UPD_STATUS, 18)):
        for outcome, basket in ((SLOT_KILL, first), (SLOT_COMMIT, first + 1)):
            bench.send(buy_eval(rng, basket, tag=0x30))
            await bench.drain("committed trigger")
            bench.slot_state[slot] = SLOT_SPEC
            await bench.drain("slot opens")
            bench.send(buy_eval(rng, basket, fire=False, kind=kind, mask=bit, pending=bit))
            await bench.drain("basis evaluation under the open slot")
            await verdict_then_tick(basket, outcome, 0x30, 0x31, f"kind {kind}, basket {basket}", mask=bit, pending=0)

    # A provisional re-arm by the slot's own tick, then a basis evaluation while the slot is open
    for outcome, basket in ((SLOT_KILL, 24), (SLOT_COMMIT, 25)):
        bench.send(buy_eval(rng, basket, tag=0x40))
        bench.slot_state[slot] = SLOT_SPEC
        await bench.drain("slot opens")
        bench.send(buy_eval(rng, basket, fire=False, spec=1, slot=slot, mask=bit, pending=bit))
        bench.send(buy_eval(rng, basket, fire=False, kind=UPD_BASIS, mask=bit, pending=bit))
        await bench.drain("provisional re-arm, then a basis evaluation")
        await verdict_then_tick(basket, outcome, 0x40, 0x41, f"basket {basket}")

    # Basis evaluations mixed into random speculative traffic, checked against the model. A basket's mask only
    # grows while its slots are open, as in the bank.
    def speculative(slots, masks):
        basket = 16 + rng.randrange(16)
        kind = rng.choice((UPD_TICK, UPD_BASIS, UPD_BASIS, UPD_STATUS))
        own = rng.choice(slots + [None]) if kind == UPD_TICK else None
        mask = masks.get(basket, 0) | sum(1 << s for s in slots if rng.random() < 0.3)
        if own is not None:
            mask |= 1 << own
        masks[basket] = mask
        return buy_eval(rng, basket, fire=rng.random() < 0.5, spec=int(own is not None), slot=own or 0, mask=mask,
                        pending=mask & rng.randrange(256), kind=kind, tag=rng.randrange(256))

    def committed():
        basket = 16 + rng.randrange(16)
        return buy_eval(rng, basket, fire=rng.random() < 0.6, kind=rng.choice((UPD_TICK, UPD_BASIS)),
                        tag=rng.randrange(256))

    await speculative_rounds(bench, 30, 14, speculative, committed)
    log(dut, f"basis under speculation: {len(bench.outputs)} triggers")
    bench.check_counts()
    bench.running = False


@cocotb.test()
async def test_rearm_under_open_slots(dut):
    """Evaluations without a slot of their own re-arm under open slots. The change hangs on every open slot of the
    mask, is reversed when any of them is killed, and holds off an evaluation with a larger set of open slots."""
    bench = await start(dut, 59)
    rng = bench.rng
    for basket in range(32, 64):
        bench.configure(basket, coverage_threshold=0)
    await bench.drain("configure")
    first, second = 1, 6
    both = (1 << first) | (1 << second)
    names = {SLOT_KILL: "killed", SLOT_COMMIT: "committed"}
    kinds = {UPD_BASIS: "basis", UPD_STATUS: "status"}

    async def settle(states, label):
        for slot, state in states.items():
            bench.slot_state[slot] = state
        await bench.drain(label)

    def check(basket, expected, label):
        tags = [m["tag"] for m in triggers_of(bench, basket)]
        assert tags == expected, f"{label}, basket {basket}: triggers {tags}, expected {expected}"
        log(dut, f"{label}, basket {basket}: triggers {tags}")

    # Re-arm by a basis or status-only evaluation under another frame's open slot
    basket = 32
    for kind in (UPD_BASIS, UPD_STATUS):
        for outcome in (SLOT_KILL, SLOT_COMMIT):
            bench.send(buy_eval(rng, basket, tag=0x50))
            await settle({second: SLOT_SPEC}, "fire, then the slot opens")
            bench.send(buy_eval(rng, basket, fire=False, kind=kind, mask=1 << second, pending=1 << second))
            await bench.drain("re-arm under the open slot")
            await settle({second: outcome}, "verdict")
            bench.send(buy_eval(rng, basket, tag=0x51, mask=1 << second))
            await bench.drain("tick after the verdict")
            expected = [0x50] if outcome == SLOT_KILL else [0x50, 0x51]
            check(basket, expected, f"{kinds[kind]} re-arm, slot {names[outcome]}")
            await settle({second: SLOT_FREE}, "release")
            basket += 1

    # Two open slots: one commits and the other is killed in either order, or both commit
    for verdicts in (((first, SLOT_COMMIT), (second, SLOT_KILL)), ((second, SLOT_KILL), (first, SLOT_COMMIT)),
                     ((first, SLOT_COMMIT), (second, SLOT_COMMIT))):
        bench.send(buy_eval(rng, basket, tag=0x52))
        await settle({first: SLOT_SPEC, second: SLOT_SPEC}, "fire, then two slots open")
        bench.send(buy_eval(rng, basket, fire=False, kind=UPD_BASIS, mask=both, pending=both))
        await bench.drain("re-arm under two open slots")
        for slot, state in verdicts:
            await settle({slot: state}, f"slot {slot} verdict")
        bench.send(buy_eval(rng, basket, tag=0x53, mask=both))
        await bench.drain("tick after the verdicts")
        killed = any(state == SLOT_KILL for _, state in verdicts)
        order = ", ".join(f"slot {slot} {names[state]}" for slot, state in verdicts)
        check(basket, [0x52] if killed else [0x52, 0x53], f"two slots, {order}")
        await settle({first: SLOT_FREE, second: SLOT_FREE}, "release")
        basket += 1

    # A disarm pending on one slot meets a basis evaluation with a second open slot and stays
    for outcome in (SLOT_KILL, SLOT_COMMIT):
        await settle({first: SLOT_SPEC}, "first slot opens")
        bench.send(buy_eval(rng, basket, spec=1, slot=first, mask=1 << first, pending=1 << first, tag=0x54))
        await bench.drain("speculative trigger")
        await settle({second: SLOT_SPEC}, "second slot opens")
        bench.send(buy_eval(rng, basket, fire=False, kind=UPD_BASIS, mask=both, pending=both))
        await bench.drain("basis evaluation with the larger set")
        await settle({first: outcome}, "first slot verdict")
        await settle({second: SLOT_COMMIT}, "second slot commits")
        bench.send(buy_eval(rng, basket, tag=0x55, mask=both))
        await bench.drain("tick after the verdicts")
        check(basket, [0x54, 0x55] if outcome == SLOT_KILL else [0x54], f"larger set, first slot {names[outcome]}")
        await settle({first: SLOT_FREE, second: SLOT_FREE}, "release")
        basket += 1

    # The same set merges, and a kill restores the value from before the first change
    for outcome in (SLOT_KILL, SLOT_COMMIT):
        bench.send(buy_eval(rng, basket, tag=0x56))
        await settle({first: SLOT_SPEC}, "fire, then the slot opens")
        bench.send(buy_eval(rng, basket, fire=False, kind=UPD_BASIS, mask=1 << first, pending=1 << first))
        bench.send(buy_eval(rng, basket, spec=1, slot=first, mask=1 << first, pending=1 << first, tag=0x57))
        await bench.drain("re-arm and speculative trigger on one set")
        await settle({first: outcome}, "verdict")
        bench.send(buy_eval(rng, basket, tag=0x58, mask=1 << first))
        await bench.drain("tick after the verdict")
        check(basket, [0x56, 0x57], f"merged changes, slot {names[outcome]}")
        await settle({first: SLOT_FREE}, "release")
        basket += 1

    # The inhibit or a killed slot with a count still holds a basis re-arm
    for label, fields in (("inhibit", {}), ("killed slot with a count", {"mask": 1 << second,
                                                                          "pending": 1 << second})):
        bench.send(buy_eval(rng, basket, tag=0x59))
        await bench.drain("fire")
        if label == "inhibit":
            bench.inhibit = 1
        else:
            bench.slot_state[second] = SLOT_KILL
        await bench.drain(f"{label} on")
        bench.send(buy_eval(rng, basket, fire=False, kind=UPD_BASIS, **fields))
        await bench.drain("held basis evaluation")
        bench.inhibit = 0
        await settle({second: SLOT_FREE}, f"{label} off")
        bench.send(buy_eval(rng, basket, tag=0x5a))
        await bench.drain("tick")
        check(basket, [0x59], label)
        basket += 1

    bench.check_counts()
    bench.running = False


def random_rate(rng):
    """Rates around today's currencies, and the extremes of the field."""
    style = rng.randrange(6)
    if style < 3:
        return rng.randrange(RATE_ONE // 200, RATE_ONE * 3)
    if style == 3:
        return rng.choice((0, 1, -1, (1 << 31) - 1, -(1 << 31)))
    return rng.randrange(-(1 << 31), 1 << 31)


def random_value(rng, bits=55):
    return rng.choice((0, 1, -1, rng.randrange(-(1 << bits), 1 << bits), rng.randrange(-(1 << 20), 1 << 20)))


class Planner:
    """The tests' own copy of each basket's converted groups, updated as evaluations are sent, to place the ETF
    prices near the conditions' edges."""

    def __init__(self):
        self.model = ResolverModel()

    def add(self, ev):
        groups = self.model.groups(ev["basket"])
        if ev["clear_groups"]:
            for group in range(FX_GROUPS):
                groups[group] = (0, 0)
        values = ev["values"]
        bid = to_signed_acc(values["bid_sum"] + values["bid_carry"])
        ask = to_signed_acc(values["ask_sum"] + values["ask_carry"])
        rate_bid = to_signed32(values["rate_bid"])
        rate_ask = to_signed32(values["rate_ask"])
        groups[ev["group"]] = (convert(bid, rate_bid, rate_ask), convert(ask, rate_ask, rate_bid))
        return self.model.values(ev["basket"])


def to_signed_acc(value):
    value &= (1 << ACC_BITS) - 1
    return value - (1 << ACC_BITS) if value >> (ACC_BITS - 1) else value


def to_signed32(value):
    value &= (1 << 32) - 1
    return value - (1 << 32) if value >> 31 else value


def edge_eval(rng, planner, basket, cfg_thresholds, group, bid, ask, rate_bid, rate_ask, offset_range=2, **kwargs):
    """An evaluation of one group whose ETF prices put both conditions within a few units of their edges, given the
    groups sent before it."""
    ev = make_eval(rng, basket, nav_bid=bid, nav_ask=ask, group=group, rate_bid=rate_bid, rate_ask=rate_ask,
                   **kwargs)
    value_bid, value_ask = planner.add(ev)
    buy_threshold, sell_threshold = cfg_thresholds
    scaled_ask = value_bid // SCALE - buy_threshold + rng.randrange(-offset_range, offset_range + 1)
    scaled_bid = -((-value_ask) // SCALE) + sell_threshold + rng.randrange(-offset_range, offset_range + 1)
    scaled_ask = max(-(1 << 63), min((1 << 63) - 1, scaled_ask))
    scaled_bid = max(-(1 << 63), min((1 << 63) - 1, scaled_bid))
    ev["etf_scaled_ask"] = to_unsigned(scaled_ask, 64)
    ev["etf_scaled_bid"] = to_unsigned(scaled_bid, 64)
    return ev


def forward_probe(dut):
    """Count the cycles in which each lane's cache forwards a write to the next evaluation."""
    lanes = [dut.u_resolver.g_lane[lane].u_lane.u_cache.forward for lane in range(BANKS)]
    counts = [0]

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            counts[0] += sum(int(handle.value) for handle in lanes)

    cocotb.start_soon(watch())
    return counts


@cocotb.test()
async def test_foreign_groups(dut):
    """Random groups with values and rates of both signs, ETF prices near both edges, refresh-only evaluations and
    group clears now and then, under backpressure."""
    bench = await start(dut, 61)
    rng = bench.rng
    planner = Planner()
    baskets = list(range(200, 232))
    thresholds = {}
    for basket in baskets:
        thresholds[basket] = (rng.randrange(-10**6, 10**6), rng.randrange(-10**6, 10**6))
        bench.configure(basket, buy_threshold=thresholds[basket][0], sell_threshold=thresholds[basket][1],
                        coverage_threshold=0)
    await bench.drain("configure")
    signs = {"bid negative": 0, "ask negative": 0, "rates differ": 0}
    for index in range(1600):
        basket = rng.choice(baskets)
        group = rng.randrange(FX_GROUPS)
        bid = random_value(rng)
        ask = random_value(rng)
        if group == 0:
            rate_bid = rate_ask = RATE_ONE
        else:
            rate_bid = random_rate(rng)
            rate_ask = random_rate(rng)
        signs["bid negative"] += bid < 0
        signs["ask negative"] += ask < 0
        signs["rates differ"] += rate_bid != rate_ask
        refresh_only = int(rng.random() < 0.08)
        clear_groups = int(rng.random() < 0.02)
        kind = rng.choice((UPD_TICK, UPD_TICK, UPD_TICK, UPD_BASIS, UPD_UNDO, UPD_FIX))
        bench.send(edge_eval(rng, planner, basket, thresholds[basket], group, bid, ask, rate_bid, rate_ask,
                             kind=kind, refresh_only=refresh_only, clear_groups=clear_groups,
                             raw_bid=rng.randrange(1 << 32), raw_ask=rng.randrange(1 << 32),
                             tag=index & 0xff, epoch=rng.randrange(4)))
        if index == 800:
            bench.eval_rate = 0.7
            bench.tready_rate = 0.4
    await bench.drain("random foreign groups")
    log(dut, f"{len(bench.outputs)} triggers from 1600 evaluations, {bench.model.refreshes} refresh-only, {signs}")
    assert len(bench.outputs) > 200, "too few triggers to exercise the conversion"
    assert min(signs.values()) > 100
    bench.check_counts()
    bench.running = False


async def release_output(bench, stalls):
    """Open the output once the lanes have stalled for a while."""
    while bench.stall_cycles < stalls:
        await RisingEdge(bench.dut.clk)
    bench.tready_rate = 0.3


@cocotb.test()
async def test_cache_forwarding(dut):
    """Back-to-back evaluations of one basket per lane over changing groups, each decided at the edge set by the
    group the evaluation before it wrote, first at full rate and then with the queue full."""
    bench = await start(dut, 67)
    rng = bench.rng
    planner = Planner()
    forwards = forward_probe(dut)
    baskets = list(range(320, 328))
    thresholds = {basket: (0, 0) for basket in baskets}
    for basket in baskets:
        bench.configure(basket, coverage_threshold=0)
    await bench.drain("configure")

    async def burst(label, count):
        for index in range(count):
            for basket in baskets:
                group = (index + basket) % FX_GROUPS
                rates = (RATE_ONE, RATE_ONE) if group == 0 else (random_rate(rng), random_rate(rng))
                bench.send(edge_eval(rng, planner, basket, thresholds[basket], group, random_value(rng, rng.choice((40, 55, 70))),
                                     random_value(rng, rng.choice((40, 55, 70))), *rates, offset_range=1, tag=index & 0xff))
        accepted = bench.cycle
        await bench.drain(label)
        log(dut, f"{label}: {len(bench.outputs)} triggers so far, {forwards[0]} forwarded writes, "
                 f"{bench.stall_cycles} stall cycles, {bench.cycle - accepted} cycles")

    await burst("full rate", 200)
    full_rate_forwards = forwards[0]
    assert full_rate_forwards >= 8 * 150, f"only {full_rate_forwards} forwarded writes at full rate"
    assert bench.stall_cycles == 0, "a lane stalled at full rate"

    # Hold the output until the queues fill and the lanes stall, then let it go now and then
    bench.tready_rate = 0.0
    cocotb.start_soon(release_output(bench, 300))
    await burst("queue full", 600)
    assert bench.stall_cycles > 300, "the trigger queue never held the lanes"
    assert forwards[0] > full_rate_forwards + 8 * 150, "no forwarding while the lanes stalled"
    bench.check_counts()
    bench.running = False


@cocotb.test()
async def test_clear_groups(dut):
    """A host row write clears every other group, so conditions that held through foreign groups no longer do,
    and a clear in the middle of back-to-back traffic takes effect for the evaluation after it."""
    bench = await start(dut, 71)
    rng = bench.rng
    baskets = list(range(400, 416))
    for basket in baskets:
        bench.configure(basket, coverage_threshold=0)
    await bench.drain("configure")
    limit = 10**12

    # Foreign groups carry the basket over both edges, then the row write leaves the dollar group alone
    for basket in baskets:
        for group in range(1, FX_GROUPS):
            bench.send(make_eval(rng, basket, group=group, nav_bid=limit, nav_ask=-limit, rate_bid=RATE_ONE,
                                 rate_ask=RATE_ONE, refresh_only=1))
    await bench.drain("foreign groups")
    tag = 0x10
    for basket in baskets[:8]:
        bench.send(make_eval(rng, basket, group=0, nav_bid=0, nav_ask=0, refresh_only=1, clear_groups=1,
                             kind=UPD_FIX))
    for basket in baskets:
        bench.send(make_eval(rng, basket, group=0, nav_bid=-1, nav_ask=1, scaled_ask=limit, scaled_bid=-limit,
                             raw_ask=7, raw_bid=8, tag=tag))
    await bench.drain("row writes, then dollar ticks")
    for basket in baskets:
        sides = [message["side"] for message in triggers_of(bench, basket)]
        expected = [] if basket in baskets[:8] else [0, 1]
        assert sides == expected, f"basket {basket}: triggers {sides}, expected {expected}"

    # A clear back to back with ticks of the same basket, the foreign group first rebuilt
    for basket in baskets[:8]:
        bench.send(make_eval(rng, basket, group=5, nav_bid=limit * 2, nav_ask=0, rate_bid=RATE_ONE // 2,
                             rate_ask=3 * RATE_ONE, refresh_only=1))
        bench.send(make_eval(rng, basket, group=0, nav_bid=0, nav_ask=0, refresh_only=1, clear_groups=1,
                             kind=UPD_FIX))
        bench.send(make_eval(rng, basket, group=0, nav_bid=0, nav_ask=0, scaled_ask=limit // 2, tag=0x20))
        bench.send(make_eval(rng, basket, group=5, nav_bid=limit * 2, nav_ask=0, rate_bid=RATE_ONE // 2,
                             rate_ask=3 * RATE_ONE, scaled_ask=limit - 1, tag=0x21))
    await bench.drain("clear between ticks")
    for basket in baskets[:8]:
        tags = [message["tag"] for message in triggers_of(bench, basket) if message["side"] == 0]
        assert tags == [0x21], f"basket {basket}: buy triggers {tags}"
    bench.check_counts()
    bench.running = False


@cocotb.test()
async def test_refresh_only(dut):
    """Refresh-only evaluations update the cache and neither fire, change the arm state nor count as blocked,
    including the eight evaluations of a pass check."""
    bench = await start(dut, 73)
    rng = bench.rng
    baskets = list(range(500, 508))
    for basket in baskets:
        bench.configure(basket, coverage_threshold=0)
    await bench.drain("configure")

    # A holding condition neither fires nor disarms
    basket = 500
    bench.send(buy_eval(rng, basket, refresh_only=1, tag=0x30))
    bench.send(buy_eval(rng, basket, tag=0x31))
    await bench.drain("refresh, then tick")
    assert [m["tag"] for m in triggers_of(bench, basket)] == [0x31], "refresh-only evaluation changed the arm"

    # A false condition does not re-arm a fired side
    basket = 501
    bench.send(buy_eval(rng, basket, tag=0x32))
    bench.send(buy_eval(rng, basket, fire=False, refresh_only=1))
    bench.send(buy_eval(rng, basket, tag=0x33))
    await bench.drain("fire, refresh, tick")
    assert [m["tag"] for m in triggers_of(bench, basket)] == [0x32], "refresh-only evaluation re-armed"

    # Blocked conditions are not counted
    basket = 502
    blocked = bench.model.blocked
    bench.inhibit = 1
    await bench.drain("inhibit on")
    bench.send(buy_eval(rng, basket, refresh_only=1))
    await bench.drain("refresh under the inhibit")
    bench.inhibit = 0
    await bench.drain("inhibit off")
    assert bench.model.blocked == blocked and bench.counts["blocked"] == blocked, "refresh-only counted as blocked"

    # A pass check: groups 0 to 7 back to back, all but the last refresh-only, then a tick of one group
    for basket in baskets[3:]:
        for group in range(FX_GROUPS):
            rates = (RATE_ONE, RATE_ONE) if group == 0 else (random_rate(rng), random_rate(rng))
            bench.send(make_eval(rng, basket, group=group, nav_bid=random_value(rng, 40),
                                 nav_ask=random_value(rng, 40), rate_bid=rates[0], rate_ask=rates[1],
                                 refresh_only=int(group < FX_GROUPS - 1), kind=UPD_FIX))
        bench.send(make_eval(rng, basket, group=3, nav_bid=random_value(rng, 40), nav_ask=random_value(rng, 40),
                             rate_bid=random_rate(rng), rate_ask=random_rate(rng), scaled_ask=-(1 << 62),
                             scaled_bid=1 << 62, tag=0x40))
    await bench.drain("pass checks")
    for basket in baskets[3:]:
        assert len(triggers_of(bench, basket)) == 2, f"basket {basket}: {triggers_of(bench, basket)}"
    log(dut, f"{bench.model.refreshes} refresh-only evaluations")
    bench.check_counts()
    bench.running = False


def inverse(value, modulus):
    return pow(value, -1, modulus)


@cocotb.test()
async def test_exact_large_values(dut):
    """Groups near 2^75 that cancel to a margin of -1, 0 or +1 unit of 10^-12 dollar on both sides, through the
    sign rule of each group, and the extremes of the value, rate, ETF and threshold fields."""
    bench = await start(dut, 79)
    rng = bench.rng
    cases = []
    basket = 600
    for delta in (-1, 0, 1) * 8:
        buy_threshold = rng.randrange(-(1 << 62), 1 << 62)
        sell_threshold = rng.randrange(-(1 << 62), 1 << 62)
        bench.configure(basket, buy_threshold=buy_threshold, sell_threshold=sell_threshold, coverage_threshold=0)
        cases.append((basket, delta, buy_threshold, sell_threshold))
        basket += 1
    await bench.drain("configure")

    for basket, delta, buy_threshold, sell_threshold in cases:
        rate = rng.choice(((1 << 31) - 1, 2147483629, 1_999_999_999, 123_456_789))
        large = rng.randrange(1 << 74, 1 << 75)
        scaled_ask = rng.randrange(-(1 << 62), 1 << 62)
        scaled_bid = rng.randrange(-(1 << 62), 1 << 62)
        buy_limit = (scaled_ask + buy_threshold) * SCALE
        sell_limit = (scaled_bid - sell_threshold) * SCALE

        # Groups 1 and 2 cancel to m x rate, where m x rate is delta modulo 10^8, and the dollar group fills in
        bid_rest = delta * inverse(rate, SCALE) % SCALE
        ask_rest = -delta * inverse(rate, SCALE) % SCALE
        bench.send(make_eval(rng, basket, group=1, nav_bid=large, nav_ask=-large, rate_bid=rate,
                             rate_ask=random_rate(rng), refresh_only=1))
        bench.send(make_eval(rng, basket, group=2, nav_bid=-large + bid_rest, nav_ask=large + ask_rest,
                             rate_bid=random_rate(rng), rate_ask=rate, refresh_only=1))
        dollar_bid = (buy_limit + delta - bid_rest * rate) // SCALE
        dollar_ask = (sell_limit - delta - ask_rest * rate) // SCALE
        assert dollar_bid * SCALE + bid_rest * rate == buy_limit + delta
        assert dollar_ask * SCALE + ask_rest * rate == sell_limit - delta
        bench.send(make_eval(rng, basket, group=0, nav_bid=dollar_bid, nav_ask=dollar_ask, scaled_ask=scaled_ask,
                             scaled_bid=scaled_bid, raw_ask=1, raw_bid=2, tag=0x50))
    await bench.drain("cancelling groups")
    for basket, delta, _, _ in cases:
        sides = [message["side"] for message in triggers_of(bench, basket)]
        expected = [0, 1] if delta >= 0 else []
        assert sides == expected, f"basket {basket}, margin {delta}: triggers {sides}, expected {expected}"

    # Field extremes: the largest product, and values on the wrap of the carry-save pair
    extremes = []
    basket = 700
    for bid, rate_bid, rate_ask in ((-(1 << 79), -(1 << 31), 5), ((1 << 79) - 1, (1 << 31) - 1, -3),
                                     (-(1 << 79), 7, (1 << 31) - 1), ((1 << 79) - 1, -(1 << 31), 0)):
        for group in (1, 7):
            bench.configure(basket, buy_threshold=rng.choice((-(1 << 63), (1 << 63) - 1, 0)),
                            sell_threshold=rng.choice((-(1 << 63), (1 << 63) - 1, 0)), coverage_threshold=0)
            extremes.append((basket, group, bid, rate_bid, rate_ask))
            basket += 1
    await bench.drain("configure extremes")
    for basket, group, bid, rate_bid, rate_ask in extremes:
        for other in range(1, FX_GROUPS):
            if other != group:
                bench.send(make_eval(rng, basket, group=other, nav_bid=bid, nav_ask=bid, rate_bid=rate_bid,
                                     rate_ask=rate_ask, refresh_only=1))
        bench.send(make_eval(rng, basket, group=group, nav_bid=bid, nav_ask=bid, rate_bid=rate_bid,
                             rate_ask=rate_ask, scaled_ask=rng.choice((-(1 << 63), (1 << 63) - 1)),
                             scaled_bid=rng.choice((-(1 << 63), (1 << 63) - 1)), tag=0x60))
    await bench.drain("field extremes")
    log(dut, f"{len(bench.outputs)} triggers from the exactness cases")
    bench.check_counts()
    bench.running = False


@cocotb.test()
async def test_pair_patterns(dut):
    """Carry-save pairs whose words read as signed numbers would give another value or sign than their sum modulo
    2^80, each decided at the edge of both conditions."""
    bench = await start(dut, 83)
    rng = bench.rng
    planner = Planner()
    half = 1 << (ACC_BITS - 1)
    full = 1 << ACC_BITS
    pairs = [(half, half), (half, half + 5), (half + 5, half), (full - 1, 1), (full - 1, full - 1), (half - 1, 1),
             (half, half - 1), (half - 1, half - 1), (0, half), (half, 0), (full - 5, 3), (3, full - 5)]
    baskets = list(range(800, 816))
    for basket in baskets:
        bench.configure(basket, coverage_threshold=0)
    await bench.drain("configure")
    for round_index in range(6):
        for basket in baskets:
            bid_pair = rng.choice(pairs)
            ask_pair = rng.choice(pairs)
            group = rng.randrange(1, FX_GROUPS)
            rates = rng.choice(((RATE_ONE, 3 * RATE_ONE), (3 * RATE_ONE, RATE_ONE),
                                (random_rate(rng), random_rate(rng))))
            bench.send(edge_eval(rng, planner, basket, (0, 0), group, 0, 0, *rates, offset_range=1,
                                 bid_pair=bid_pair, ask_pair=ask_pair, tag=round_index))
    await bench.drain("pair patterns")
    log(dut, f"{len(bench.outputs)} triggers from the pair patterns")
    bench.check_counts()
    bench.running = False
