# Resolver tests of currency groups and the product cache

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

from bank_types import (BASKET_CFG, EV_OUT_BLOCKED, EV_OUT_TRIGGER, HOST_REQ, HOST_RSP, HOST_WRITE, MSG_TRIGGER,
                        ORDER, SIDE_BUY, SIDE_SELL, SLOTS, TBL_BASKET, TRIG, UPD_BASIS, UPD_FIX, UPD_STATUS, UPD_TICK,
                        Layout, to_signed, to_unsigned)

BANKS = 8
GROUPS = 8
VALUE_BITS = 80
TOP_BIT = VALUE_BITS - 1
RATE_ONE = 10 ** 8
VALUE_LIMIT = 1 << 76
FAR = 1 << 62
WATCHDOG = 3000
SETTLE = 40

GROUP_ROW = Layout(("bid_sum", VALUE_BITS), ("bid_carry", VALUE_BITS), ("ask_sum", VALUE_BITS),
                   ("ask_carry", VALUE_BITS), ("rate_bid", 32), ("rate_ask", 32))

GROUP_EVAL = Layout(("kind", 3), ("basket", 10), ("group", 3), ("refresh_only", 1), ("clear_groups", 1),
                    ("values", GROUP_ROW), ("etf_scaled_bid", 64), ("etf_scaled_ask", 64), ("etf_raw_bid", 32),
                    ("etf_raw_ask", 32), ("coverage", 48), ("bad_critical", 16), ("slot_mask", SLOTS),
                    ("slot_pending", SLOTS), ("rebuilding", 1), ("order", ORDER))

# Realistic rates (EURUSD, USDJPY as JPY, GBPUSD, a minor), the ends of the signed range and a few oddities
FX_RATES = (108_345_000, 108_355_001, 670_123, 670_331, 127_891_233, 1_459_017, 2_147_483_647, 1, 3, 99_999_999,
            100_000_001)
SIGNED_RATES = (0, -1, -108_345_000, -(1 << 31), -670_123, 2_147_483_647)


def log(dut, text):
    dut._log.info(text)


def resolved(total_sum, carry):
    """The value a carry-save pair stands for: its sum modulo 2^80, read as signed."""
    return to_signed(total_sum + carry, VALUE_BITS)


def convert(bid, ask, rate_bid, rate_ask):
    """Converted bid and ask of one group, each rate chosen by the sign of its own value."""
    return bid * (rate_bid if bid >= 0 else rate_ask), ask * (rate_ask if ask >= 0 else rate_bid)


def split(value, top, carry_in, rng, choice=None):
    """A carry-save pair for value whose sum word has top bit top and whose low bits carry into bit 79 or not.

    The carry word's top bit follows from the other two, so each (top, carry_in) gives one of the carry patterns
    near the top bit. Returns None where value admits no such pair.
    """
    word = to_unsigned(value, VALUE_BITS)
    low = word & ((1 << TOP_BIT) - 1)
    if carry_in:
        if low == (1 << TOP_BIT) - 1:
            return None
        lowest, highest = low + 1, (1 << TOP_BIT) - 1
    else:
        lowest, highest = 0, low
    choice = rng.randrange(3) if choice is None else choice
    sum_low = (lowest, highest, rng.randint(lowest, highest))[choice]
    total_sum = (top << TOP_BIT) | sum_low
    carry = to_unsigned(word - total_sum, VALUE_BITS)
    assert resolved(total_sum, carry) == value
    assert (((total_sum & ((1 << TOP_BIT) - 1)) + (carry & ((1 << TOP_BIT) - 1))) >> TOP_BIT) == carry_in
    return total_sum, carry


def random_split(value, rng):
    while True:
        pair = split(value, rng.randrange(2), rng.randrange(2), rng)
        if pair is not None:
            return pair


class CacheModel:
    """Product cache, conditions and arming of the resolver lanes, with no slots open."""

    def __init__(self):
        self.cfg = {}
        self.cache = {}
        self.arms = {}
        self.blocked = 0

    def config(self, basket):
        return self.cfg.get(basket, {"enable": 0, "buy_threshold": 0, "sell_threshold": 0, "coverage_threshold": 0})

    def values(self, basket):
        return self.cache.setdefault(basket, [(0, 0)] * GROUPS)

    def totals(self, ev):
        """(Vbid, Vask) that an evaluation sees, and the cache it leaves."""
        row = ev["values"]
        bid = resolved(row["bid_sum"], row["bid_carry"])
        ask = resolved(row["ask_sum"], row["ask_carry"])
        converted = convert(bid, ask, to_signed(row["rate_bid"], 32), to_signed(row["rate_ask"], 32))
        cache = [(0, 0)] * GROUPS if ev["clear_groups"] else list(self.values(ev["basket"]))
        cache[ev["group"]] = converted
        return sum(bid for bid, _ in cache), sum(ask for _, ask in cache), cache

    def conditions(self, ev, v_bid, v_ask):
        cfg = self.config(ev["basket"])
        buy_threshold = to_signed(cfg["buy_threshold"], 64)
        sell_threshold = to_signed(cfg["sell_threshold"], 64)
        buy = v_bid - (to_signed(ev["etf_scaled_ask"], 64) + buy_threshold) * RATE_ONE >= 0
        sell = (to_signed(ev["etf_scaled_bid"], 64) - sell_threshold) * RATE_ONE - v_ask >= 0
        return buy, sell

    def evaluate(self, ev, inhibit=0, trigger_enable=1):
        v_bid, v_ask, cache = self.totals(ev)
        self.cache[ev["basket"]] = cache
        if ev["refresh_only"]:
            return []
        cfg = self.config(ev["basket"])
        gates = (cfg["enable"] and trigger_enable and not ev["rebuilding"]
                 and ev["coverage"] >= cfg["coverage_threshold"] and to_signed(ev["bad_critical"], 16) == 0)
        arms = self.arms.setdefault(ev["basket"], [True, True])
        messages = []
        prices = (ev["etf_raw_ask"], ev["etf_raw_bid"])
        for side, holds in zip((SIDE_BUY, SIDE_SELL), self.conditions(ev, v_bid, v_ask)):
            would = holds and gates and arms[side] and ev["kind"] == UPD_TICK
            if would and inhibit:
                self.blocked += 1
                continue
            if would:
                messages.append({"kind": MSG_TRIGGER, "tag": ev["order"]["tag"], "basket": ev["basket"],
                                 "side": side, "reserved": 0, "price": prices[side]})
                arms[side] = False
            elif not holds and not arms[side] and not inhibit:
                arms[side] = True
        return messages


def evaluation(basket, group, bid_pair, ask_pair, rate_bid, rate_ask, kind=UPD_TICK, refresh_only=0,
               clear_groups=0, scaled_bid=-FAR, scaled_ask=FAR, raw_bid=0, raw_ask=0, tag=0, coverage=0):
    return {
        "kind": kind, "basket": basket, "group": group, "refresh_only": refresh_only, "clear_groups": clear_groups,
        "values": {"bid_sum": bid_pair[0], "bid_carry": bid_pair[1], "ask_sum": ask_pair[0],
                   "ask_carry": ask_pair[1], "rate_bid": to_unsigned(rate_bid, 32),
                   "rate_ask": to_unsigned(rate_ask, 32)},
        "etf_scaled_bid": to_unsigned(scaled_bid, 64), "etf_scaled_ask": to_unsigned(scaled_ask, 64),
        "etf_raw_bid": to_unsigned(raw_bid, 32), "etf_raw_ask": to_unsigned(raw_ask, 32),
        "coverage": coverage, "bad_critical": 0, "slot_mask": 0, "slot_pending": 0, "rebuilding": 0,
        "order": {"spec": 0, "slot": 0, "epoch": 0, "tag": tag},
    }


class FxBench:
    """Evaluations on the eight lanes against the cache model, with triggers compared per lane in order."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = CacheModel()
        self.lanes = [deque() for _ in range(BANKS)]
        self.current = [None] * BANKS
        self.expected = [deque() for _ in range(BANKS)]
        self.host = deque()
        self.host_current = None
        self.host_waiting = deque()
        self.eval_rate = 1.0
        self.tready_rate = 1.0
        self.inhibit = 0
        self.cycle = 0
        self.last_accept = -100
        self.last_progress = 0
        self.accepted = 0
        self.triggers = []
        self.counts = {"trigger": 0, "blocked": 0}
        self.errors = []
        self.running = True

    async def reset(self, cycles=4):
        dut = self.dut
        dut.rst_n.value = 0
        dut.trigger_enable.value = 1
        dut.slot_state.value = 0
        dut.slot_release.value = 0
        dut.inhibit.value = 0
        dut.eval_valid.value = 0
        dut.verdict_valid.value = 0
        dut.verdict_data.value = 0
        dut.host_req_valid.value = 0
        dut.m_trig_tready.value = 1
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        for _ in range(4000):
            await RisingEdge(dut.clk)
            if int(dut.init_done.value):
                return
        raise AssertionError("the reset sweep did not finish")

    async def run(self):
        dut = self.dut
        while self.running:
            await RisingEdge(dut.clk)
            self.cycle += 1

            # Take evaluations in lane order, as the model sees them
            ready = int(dut.eval_ready.value)
            for lane in range(BANKS):
                item = self.current[lane]
                if item is not None and (ready >> lane) & 1:
                    self.expected[lane].extend(self.model.evaluate(item, self.inhibit))
                    self.current[lane] = None
                    self.last_accept = self.last_progress = self.cycle
                    self.accepted += 1

            if self.host_current is not None and int(dut.host_req_ready.value):
                self.host_waiting.append(self.host_current)
                self.host_current = None
            if int(dut.host_rsp_valid.value):
                response = HOST_RSP.unpack(int(dut.host_rsp_data.value))
                request = self.host_waiting.popleft() if self.host_waiting else None
                if request is None or response["error"]:
                    self.errors.append(f"host response {response} to {request}")
                elif request.get("config") is not None:
                    self.model.cfg[request["addr"]] = request["config"]
                self.last_progress = self.cycle

            # Compare triggers per lane, in order
            if int(dut.m_trig_tvalid.value) and int(dut.m_trig_tready.value):
                message = TRIG.unpack(int(dut.m_trig_tdata.value))
                self.last_progress = self.cycle
                self.triggers.append(message)
                lane = message["basket"] % BANKS
                if message["kind"] != MSG_TRIGGER:
                    self.errors.append(f"verdict message {message} with no verdict sent")
                elif not self.expected[lane]:
                    self.errors.append(f"cycle {self.cycle}: unexpected trigger {message}")
                else:
                    want = self.expected[lane].popleft()
                    if message != want:
                        self.errors.append(f"cycle {self.cycle}: trigger {message}, model {want}")
            events = int(dut.events.value)
            self.counts["trigger"] += (events >> EV_OUT_TRIGGER) & 1
            self.counts["blocked"] += (events >> EV_OUT_BLOCKED) & 1

            # Drive the next cycle
            valid = data = 0
            for lane in range(BANKS):
                if self.current[lane] is None and self.lanes[lane] and self.rng.random() < self.eval_rate:
                    self.current[lane] = self.lanes[lane].popleft()
                if self.current[lane] is not None:
                    valid |= 1 << lane
                    data |= GROUP_EVAL.pack(self.current[lane]) << (lane * GROUP_EVAL.width)
            dut.eval_valid.value = valid
            dut.eval_data.value = data
            if self.host_current is None and self.host:
                self.host_current = self.host.popleft()
            dut.host_req_valid.value = int(self.host_current is not None)
            if self.host_current is not None:
                dut.host_req_data.value = HOST_REQ.pack({key: value for key, value in self.host_current.items()
                                                         if key != "config"})
            dut.m_trig_tready.value = int(self.rng.random() < self.tready_rate)
            dut.inhibit.value = self.inhibit

    def busy(self):
        return (any(self.lanes) or any(item is not None for item in self.current) or any(self.expected)
                or self.host or self.host_current is not None or self.host_waiting)

    async def drain(self, label):
        start = self.last_progress = self.cycle
        while self.busy() or self.cycle - self.last_accept < SETTLE:
            await RisingEdge(self.dut.clk)
            if self.cycle - self.last_progress > WATCHDOG:
                missing = [list(lane)[:2] for lane in self.expected if lane]
                raise AssertionError(f"{label}: no progress for {WATCHDOG} cycles, still expected {missing}")
        log(self.dut, f"{label}: drained in {self.cycle - start} cycles, {self.accepted} evaluations and "
                      f"{len(self.triggers)} triggers so far")
        assert not self.errors, f"{label}: {len(self.errors)} errors, first: {self.errors[0]}"

    def send(self, ev):
        self.lanes[ev["basket"] % BANKS].append(ev)

    def configure(self, basket, buy_threshold=0, sell_threshold=0, enable=1):
        cfg = {"enable": enable, "buy_threshold": to_unsigned(buy_threshold, 64),
               "sell_threshold": to_unsigned(sell_threshold, 64), "coverage_threshold": 0}
        self.host.append({"op": HOST_WRITE, "table_sel": TBL_BASKET, "addr": basket, "wdata": BASKET_CFG.pack(cfg),
                          "config": cfg})

    def check_counts(self):
        assert self.counts["trigger"] == len(self.triggers), \
            f"trigger events {self.counts['trigger']}, triggers {len(self.triggers)}"
        assert self.counts["blocked"] == self.model.blocked, \
            f"blocked events {self.counts['blocked']}, model {self.model.blocked}"


async def start(dut, seed):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    assert len(dut.eval_data) == BANKS * GROUP_EVAL.width, \
        f"evaluation port {len(dut.eval_data)} bits, expected {BANKS} x {GROUP_EVAL.width}"
    bench = FxBench(dut, seed)
    await bench.reset()
    cocotb.start_soon(bench.run())
    log(dut, "reset sweep done")
    return bench


def inverse_rate(rate):
    return pow(rate % RATE_ONE, -1, RATE_ONE)


def coprime_rate(rng):
    while True:
        rate = rng.randrange(10 ** 6, 2 * 10 ** 8)
        if rate % 2 and rate % 5:
            return rate


def edge_probe(rng, basket, group, value, pairs, rates, side, delta, thresholds, tag, cash=None):
    """Four evaluations of one basket that leave one condition delta away from its edge at the last one.

    Group 0 is cleared to a cash value, an adjusting group is written with the other conditions far from their
    edges (which re-arms both sides), a cancelling group takes the opposite of the probed value at swapped rates,
    and the probed group then takes value as the carry-save pairs given. The adjusting value is chosen so the
    probed condition lands exactly delta from its edge, which the scaled ETF term can then reach.
    """
    others = [g for g in range(1, GROUPS) if g != group]
    adjusting, cancelling = rng.sample(others, 2)
    rate_bid, rate_ask = rates
    cash = rng.randint(-10 ** 12, 10 ** 12) if cash is None else cash
    offset = rng.randint(-1000, 1000)
    opposite = -value + offset
    if abs(opposite) >= VALUE_LIMIT:
        opposite = -value
    adjust_rates = (coprime_rate(rng), coprime_rate(rng))
    buy_threshold, sell_threshold = thresholds

    # Sum of the groups other than the adjusting one, on the probed side
    bid0, ask0 = convert(cash, cash, RATE_ONE, RATE_ONE) if group else (0, 0)
    bid1, ask1 = convert(opposite, opposite, rate_ask, rate_bid)
    bid2, ask2 = convert(value, value, rate_bid, rate_ask)
    if side == SIDE_BUY:
        base = bid0 + bid1 + bid2
        adjust = (-(base - delta) * inverse_rate(adjust_rates[0])) % RATE_ONE
        total = base + adjust * adjust_rates[0]
        assert (total - delta) % RATE_ONE == 0
        scaled_ask = (total - delta) // RATE_ONE - buy_threshold
        scaled_bid = sell_threshold - FAR
    else:
        base = ask0 + ask1 + ask2
        adjust = (-(base + delta) * inverse_rate(adjust_rates[1])) % RATE_ONE
        total = base + adjust * adjust_rates[1]
        assert (total + delta) % RATE_ONE == 0
        scaled_bid = (total + delta) // RATE_ONE + sell_threshold
        scaled_ask = FAR - buy_threshold

    def plain(number):
        return to_unsigned(number, VALUE_BITS), 0

    far = {"scaled_bid": sell_threshold - FAR, "scaled_ask": FAR - buy_threshold}
    return [
        evaluation(basket, 0, random_split(cash, rng), random_split(cash, rng), RATE_ONE, RATE_ONE, kind=UPD_FIX,
                   refresh_only=1, clear_groups=1, **far),
        evaluation(basket, adjusting, random_split(adjust, rng), random_split(adjust, rng), *adjust_rates,
                   kind=rng.choice((UPD_STATUS, UPD_BASIS, UPD_FIX)), **far),
        evaluation(basket, cancelling, plain(opposite), plain(opposite), rate_ask, rate_bid,
                   kind=rng.choice((UPD_STATUS, UPD_BASIS)), **far),
        evaluation(basket, group, pairs[0], pairs[1], rate_bid, rate_ask, scaled_bid=scaled_bid,
                   scaled_ask=scaled_ask, raw_bid=rng.randrange(1, 1 << 31), raw_ask=rng.randrange(1, 1 << 31),
                   tag=tag),
    ]


def probe_values(rng):
    limit = VALUE_LIMIT - 1
    values = [0, 1, -1, 2, -2, limit, -limit, limit - 1, -(limit - 1), 1 << 75, -(1 << 75),
              (1 << 64) + 5, -(1 << 64) - 5, rng.randrange(1, 1 << 40), -rng.randrange(1, 1 << 40)]
    return values


def interleave(rng, sequences, stay=0.6):
    """Merge per-basket sequences in a random order that keeps each one's own order, often staying on one."""
    queues = [deque(seq) for seq in sequences if seq]
    merged = []
    current = None
    while queues:
        if current is None or current not in queues or rng.random() > stay:
            current = rng.choice(queues)
        merged.append(current.popleft())
        if not current:
            queues.remove(current)
            current = None
    return merged


async def carry_pattern_probes(dut, seed, rates_pool, label):
    bench = await start(dut, seed)
    rng = bench.rng
    baskets = [lane + BANKS * index for index in range(4) for lane in range(BANKS)]
    thresholds = {}
    for basket in baskets:
        thresholds[basket] = (rng.randint(-(1 << 40), 1 << 40), rng.randint(-(1 << 40), 1 << 40))
        bench.configure(basket, *thresholds[basket])
    await bench.drain("configure")

    # Every value, carry pattern and edge side, each on a random basket and group
    per_basket = {basket: [] for basket in baskets}
    probes = patterns = 0
    seen = set()
    tag = 0
    for value in probe_values(rng):
        for top in (0, 1):
            for carry_in in (0, 1):
                for choice in (0, 1, 2):
                    pair = split(value, top, carry_in, rng, choice)
                    if pair is None:
                        continue
                    patterns += 1
                    seen.add((pair[0] >> TOP_BIT, pair[1] >> TOP_BIT, carry_in))
                    for side in (SIDE_BUY, SIDE_SELL):
                        for delta in (0, -1):
                            basket = rng.choice(baskets)
                            group = rng.choice(range(GROUPS)) if rng.random() < 0.15 else rng.randrange(1, GROUPS)
                            rates = ((RATE_ONE, RATE_ONE) if group == 0
                                     else (rng.choice(rates_pool), rng.choice(rates_pool)))
                            other = random_split(value, rng)
                            pairs = (pair, other) if side == SIDE_BUY else (other, pair)
                            tag = (tag + 1) % 256
                            per_basket[basket] += edge_probe(rng, basket, group, value, pairs, rates, side, delta,
                                                             thresholds[basket], tag)
                            probes += 1
    log(dut, f"{label}: {probes} probes over {patterns} carry-save pairs, top-bit patterns {sorted(seen)}")
    assert len(seen) == 8, f"only {len(seen)} of the 8 top-bit patterns were formed"
    for lane in range(BANKS):
        for ev in interleave(rng, [per_basket[b] for b in baskets if b % BANKS == lane]):
            bench.send(ev)
    await bench.drain(f"{label}: probes at full rate")
    fired = len(bench.triggers)
    log(dut, f"{label}: {fired} triggers from {probes} probes, half of which sit exactly on their edge")
    assert fired >= probes // 3, f"only {fired} triggers from {probes} probes"
    bench.check_counts()
    bench.running = False
    return bench


@cocotb.test()
async def test_fx_carry_patterns(dut):
    """Carry-save pairs with every pattern of the two top bits and the carry into bit 79, for values at and
    around 0 and near +-2^76, s = c = 0x8000..0 among them, converted at foreign rates with each condition one
    unit either side of its edge."""
    await carry_pattern_probes(dut, 261, FX_RATES, "foreign rates")


@cocotb.test()
async def test_fx_signed_rates(dut):
    """The same carry patterns at rates of 0, negative rates and the ends of the signed 32-bit range."""
    await carry_pattern_probes(dut, 262, SIGNED_RATES + FX_RATES[:3], "signed rates")


@cocotb.test()
async def test_fx_zero_pair_no_sell(dut):
    """The review's case: an ask value held as s = c = 0x8000..0 must read as 0 and never fire the sell side."""
    bench = await start(dut, 263)
    rng = bench.rng
    half = 1 << TOP_BIT
    for basket in range(16):
        bench.configure(basket)
    await bench.drain("configure")
    for basket in range(16):
        group = 1 + basket % 7
        rate = FX_RATES[basket % len(FX_RATES)]
        other_rate = min(rate + 7, (1 << 31) - 1)
        cash = 10 ** 9 + basket

        # Sell holds only while Vask stays above 10^8 x (scaled bid) - 1
        bench.send(evaluation(basket, 0, random_split(cash, rng), random_split(cash, rng), RATE_ONE, RATE_ONE,
                              kind=UPD_FIX, refresh_only=1, clear_groups=1))
        bench.send(evaluation(basket, group, random_split(5, rng), (half, half), rate, other_rate,
                              scaled_bid=cash - 1, scaled_ask=FAR, raw_bid=1000 + basket, tag=basket))
        bench.send(evaluation(basket, group, random_split(5, rng), random_split(0, rng), rate, other_rate,
                              kind=UPD_STATUS, scaled_bid=cash, scaled_ask=FAR, tag=basket))
        bench.send(evaluation(basket, group, random_split(5, rng), (half, half), rate, other_rate,
                              scaled_bid=cash, scaled_ask=FAR, raw_bid=2000 + basket, tag=basket))
    await bench.drain("zero pairs")
    sells = sorted((m["basket"], m["price"]) for m in bench.triggers if m["side"] == SIDE_SELL)
    assert sells == [(basket, 2000 + basket) for basket in range(16)], f"sell triggers {sells}"
    bench.check_counts()
    bench.running = False


def random_value(rng):
    style = rng.randrange(5)
    if style == 0:
        return rng.randint(-3, 3)
    if style == 1:
        return rng.choice((1, -1)) * (VALUE_LIMIT - rng.randint(1, 1 << 20))
    if style == 2:
        return rng.randint(-(VALUE_LIMIT - 1), VALUE_LIMIT - 1)
    return rng.randint(-(10 ** 15), 10 ** 15)


def random_rates(rng, group):
    if group == 0:
        return RATE_ONE, RATE_ONE
    if rng.random() < 0.05:
        return 0, 0
    bid = rng.choice(FX_RATES) if rng.random() < 0.3 else rng.randint(1, (1 << 31) - 1)
    return bid, min(bid + rng.randint(0, 50_000), (1 << 31) - 1)


class Shadow:
    """The cache as the evaluations will find it, kept while they are generated, to place their ETF terms."""

    def __init__(self, model):
        self.model = CacheModel()
        self.model.cfg = model.cfg
        self.model.cache = {basket: list(values) for basket, values in model.cache.items()}

    def place(self, rng, ev):
        v_bid, v_ask, cache = self.model.totals(ev)
        self.model.cache[ev["basket"]] = cache
        cfg = self.model.config(ev["basket"])
        buy_threshold = to_signed(cfg["buy_threshold"], 64)
        sell_threshold = to_signed(cfg["sell_threshold"], 64)
        span = rng.choice((1, 3, 10 ** 4, 1 << 30))

        # Put each condition near its edge where the scaled ETF term can reach it, else far on either side
        scaled_ask = v_bid // RATE_ONE + rng.randint(-span, span) - buy_threshold
        scaled_bid = v_ask // RATE_ONE + rng.randint(-span, span) + sell_threshold
        limit = (1 << 63) - 1
        ev["etf_scaled_ask"] = to_unsigned(max(-limit, min(limit, scaled_ask)), 64)
        ev["etf_scaled_bid"] = to_unsigned(max(-limit, min(limit, scaled_bid)), 64)


async def random_phase(bench, baskets, count, label):
    rng = bench.rng
    shadow = Shadow(bench.model)
    for index in range(count):
        basket = rng.choice(baskets)
        roll = rng.random()
        if roll < 0.06:
            cash = rng.randint(-(1 << 63), (1 << 63) - 1)
            ev = evaluation(basket, 0, random_split(cash, rng), random_split(cash, rng), RATE_ONE, RATE_ONE,
                            kind=UPD_FIX, refresh_only=1, clear_groups=1)
        else:
            group = rng.randrange(GROUPS)
            refresh = roll < 0.16
            kind = UPD_FIX if refresh else rng.choice((UPD_TICK,) * 5 + (UPD_STATUS, UPD_BASIS, UPD_FIX))
            ev = evaluation(basket, group, random_split(random_value(rng), rng),
                            random_split(random_value(rng), rng), *random_rates(rng, group), kind=kind,
                            refresh_only=int(refresh), raw_bid=rng.randrange(1 << 31),
                            raw_ask=rng.randrange(1 << 31), tag=index % 256)
        shadow.place(rng, ev)
        bench.send(ev)
    await bench.drain(label)


@cocotb.test()
async def test_fx_random_conversion(dut):
    """Random groups, values, rates, refresh-only and clearing evaluations with their ETF terms near the edges,
    against an independent conversion and cache; then a reset, after which every cached value must be 0."""
    bench = await start(dut, 264)
    rng = bench.rng
    baskets = rng.sample(range(1024), 40) + [0, 7, 1016, 1023]
    for basket in baskets:
        bench.configure(basket, rng.randint(-(1 << 62), 1 << 62), rng.randint(-(1 << 62), 1 << 62))
    await bench.drain("configure")
    await random_phase(bench, baskets, 3000, "random evaluations at full rate")
    bench.eval_rate = 0.5
    bench.tready_rate = 0.6
    await random_phase(bench, baskets, 1500, "random evaluations under backpressure")
    before = len(bench.triggers)
    assert before > 300, f"only {before} triggers"
    bench.check_counts()

    # Inhibit: ticks count BLOCKED, refresh-only evaluations never do
    bench.inhibit = 1
    await bench.drain("inhibit on")
    await random_phase(bench, baskets, 600, "random evaluations under the inhibit")
    assert len(bench.triggers) == before, "a trigger left under the inhibit"
    bench.inhibit = 0
    await bench.drain("inhibit off")
    bench.check_counts()
    log(dut, f"{bench.model.blocked} sides blocked under the inhibit")
    bench.running = False
    await RisingEdge(dut.clk)

    # After a reset the cache holds zeros, so each basket's first evaluation sees its own group alone
    bench = FxBench(dut, 265)
    await bench.reset()
    cocotb.start_soon(bench.run())
    for basket in baskets:
        bench.configure(basket, rng.randint(-(1 << 40), 1 << 40), rng.randint(-(1 << 40), 1 << 40))
    await bench.drain("configure after reset")
    await random_phase(bench, baskets, 1200, "random evaluations after reset")
    bench.check_counts()
    bench.running = False
