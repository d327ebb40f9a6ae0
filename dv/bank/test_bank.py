"""Accumulator bank tests against the reference model."""

import copy
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

from bank_layouts import BG_REQ, BG_RSP, ENTRY_ETF, ENTRY_FX, ENTRY_NORMAL, EVAL, FIX, FX_GROUPS, RATE_ONE, UPD
from bank_model import BankModel, BANKS, RELEASE_WINDOW, ROWS, apply_update
from bank_types import (ACC_BITS, BG_INIT, BG_READ, COV_BITS, CRIT_BITS, FIX_ABORT, FIX_CHECK, FIX_DONE, FIX_OPEN,
                        SLOT_COUNT_BITS, SLOT_SPEC, SLOTS, UPD_BASIS, UPD_FIX, UPD_STATUS, UPD_TICK, UPD_UNDO,
                        nav_value, pack_slot_counts, slot_counts, to_signed, to_unsigned)

BANK = 3
WATCHDOG = 2000
# The reset sweep clears every group word, one a cycle
SWEEP_CYCLES = ROWS * FX_GROUPS


def log(dut, text):
    dut._log.info(text)


class Channel:
    """Valid/ready source that holds each item until it is taken."""

    def __init__(self, valid, data, ready, layout):
        self.valid = valid
        self.data = data
        self.ready = ready
        self.layout = layout
        self.queue = deque()
        self.current = None
        self.offered = None
        self.rate = 1.0

    def taken(self):
        return self.current is not None and int(self.ready.value) == 1

    def drive(self, rng, cycle, allowed=True):
        if self.current is None and self.queue and allowed and rng.random() < self.rate:
            self.current = self.queue.popleft()
            self.offered = cycle
            # Build a command from the state at the time it is offered
            if callable(self.current):
                self.current = self.current()
        if self.current is None:
            self.valid.value = 0
        else:
            self.valid.value = 1
            self.data.value = self.layout.pack(self.current)


class BankBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = BankModel(BANK)
        self.upd = Channel(dut.upd_valid, dut.upd_data, dut.upd_ready, UPD)
        self.fix = Channel(dut.fix_valid, dut.fix_data, dut.fix_ready, FIX)
        self.bg = Channel(dut.bg_req_valid, dut.bg_req_data, dut.bg_req_ready, BG_REQ)
        self.expected_evals = deque()
        self.expected_rsps = deque()
        self.expected_dones = deque()
        self.dones = []
        self.upd_cycles = []
        self.snapshots = {}
        self.eval_ready_rate = 1.0
        self.epoch = 0
        self.cycle = 0
        self.evals = 0
        self.rsps = 0
        self.last_progress = 0
        self.latencies = []
        self.bg_waits = []
        self.bg_started = None
        self.release_request = 0
        self.release_plan = {}
        self.release_at_take = 0
        self.release_after_check = None
        self.release_early = {}
        self.release_cycle = None
        self.check_taken = None
        self.check_offered = None
        self.errors = []
        self.running = True

    async def reset(self, cycles=4):
        dut = self.dut
        dut.rst_n.value = 0
        for channel in (self.upd, self.fix, self.bg):
            channel.valid.value = 0
        dut.eval_ready.value = 1
        dut.slot_release.value = 0
        dut.rebuild_all.value = 0
        # Every slot is in use, which the bank's checker needs for updates that count for a slot
        dut.slot_state.value = sum(SLOT_SPEC << (2 * slot) for slot in range(SLOTS))
        dut.epoch.value = self.epoch
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1

    async def wait_init(self):
        for _ in range(SWEEP_CYCLES + 16):
            await RisingEdge(self.dut.clk)
            if int(self.dut.init_done.value):
                return
        raise AssertionError("init sweep did not finish")

    def outstanding(self):
        return len(self.expected_evals)

    def check(self, condition, text):
        if not condition:
            self.errors.append(f"cycle {self.cycle}: {text}")
            assert condition, text

    def compare_eval(self, got_word, expected):
        got = EVAL.unpack(got_word)
        values = got["values"]
        result = {
            "kind": got["kind"],
            "basket": got["basket"],
            "group": got["group"],
            "refresh_only": got["refresh_only"],
            "clear_groups": got["clear_groups"],
            "nav_bid": nav_value(values["bid_sum"], values["bid_carry"]),
            "nav_ask": nav_value(values["ask_sum"], values["ask_carry"]),
            "rate_bid": values["rate_bid"],
            "rate_ask": values["rate_ask"],
            "etf_scaled_bid": got["etf_scaled_bid"],
            "etf_scaled_ask": got["etf_scaled_ask"],
            "etf_raw_bid": got["etf_raw_bid"],
            "etf_raw_ask": got["etf_raw_ask"],
            "coverage": got["coverage"],
            "bad_critical": got["bad_critical"],
            "slot_mask": got["slot_mask"],
            "slot_pending": got["slot_pending"],
            "rebuilding": got["rebuilding"],
            "order": got["order"],
        }
        expected = dict(expected)
        # Take out the slots released between a check's first access and this one's
        if "released_after" in expected:
            applied, group = expected.pop("released_after")
            released = self.model.released_between(applied + 1, applied + group)
            expected["slot_mask"] &= ~released
            expected["slot_pending"] &= ~released
        for key, value in expected.items():
            self.check(result[key] == value, f"evaluation of basket {expected['basket']} group "
                                             f"{expected['group']}: {key} is {result[key]}, model {value}")

    def compare_rsp(self, got_word, expected):
        got = BG_RSP.unpack(got_word)
        row = got["row"]
        values = got["group"]
        result = {
            "nav_bid": nav_value(values["bid_sum"], values["bid_carry"]),
            "nav_ask": nav_value(values["ask_sum"], values["ask_carry"]),
            "rate_bid": values["rate_bid"],
            "rate_ask": values["rate_ask"],
            "etf_scaled_bid": row["etf_scaled_bid"],
            "etf_scaled_ask": row["etf_scaled_ask"],
            "etf_raw_bid": row["etf_raw_bid"],
            "etf_raw_ask": row["etf_raw_ask"],
            "coverage": row["coverage"],
            "bad_critical": row["bad_critical"],
            "counts": slot_counts(row["slot_count"]),
            "slot_mask": got["slot_mask"],
            "rebuilding": got["rebuilding"],
        }
        for key, value in expected.items():
            self.check(result[key] == value, f"background response: {key} is {result[key]}, model {value}")

    async def run(self):
        dut = self.dut
        while self.running:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if not int(dut.rst_n.value):
                continue

            # Check the epoch report against what is in flight
            busy = int(dut.busy.value)
            expected_busy = 0
            for _, _, epoch in self.expected_evals:
                expected_busy |= 1 << epoch
            self.check(busy == expected_busy, f"busy {busy:04b}, expected {expected_busy:04b}")

            # Take handshakes in acceptance order
            taken = [channel for channel in (self.upd, self.fix, self.bg) if channel.taken()]
            self.check(len(taken) <= 1, "two inputs taken in one cycle")
            if taken:
                self.release_ahead()
            if self.upd.taken():
                item = self.upd.current
                self.expected_evals.append((self.model.update(item), self.cycle, item["order"]["epoch"]))
                self.upd_cycles.append(self.cycle)
                self.upd.current = None
            # A check near a release must not wait in the pipeline, or the bench would misplace its window
            stalled = int(dut.eval_valid.value) and not int(dut.eval_ready.value)
            if stalled and self.check_taken is not None and self.cycle - self.check_taken <= 2 \
                    and self.release_cycle is not None and self.cycle - self.release_cycle <= RELEASE_WINDOW + 3:
                self.check(False, "a check taken next to a slot release was held in the bank pipeline")
            release = self.release_plan.pop(self.cycle, 0)
            released = False
            if self.fix.taken():
                item = self.fix.current
                if item["op"] == FIX_OPEN:
                    self.snapshots[item["basket"]] = self.model.snapshot(item["basket"])
                if item["op"] == FIX_CHECK:
                    self.check_taken = self.cycle
                    self.check_offered = self.fix.offered
                    # Release in the cycle between the take and the apply
                    release |= self.release_at_take
                    self.release_at_take = 0
                    # Plan a release a given number of cycles after the take
                    if self.release_after_check is not None:
                        slots, offset = self.release_after_check
                        self.release_after_check = None
                        self.release_plan[self.cycle + offset] = self.release_plan.get(self.cycle + offset, 0) | slots
                        self.release_ahead()
                if release:
                    self.model.release(release, self.cycle)
                    self.release_cycle = self.cycle
                    released = True
                # The bank applies a command in the cycle after it takes it
                evaluations, done = self.model.fix(item, self.epoch, self.cycle + 1, self.fix.offered)
                for evaluation in evaluations:
                    self.expected_evals.append((evaluation, self.cycle, self.epoch))
                self.expected_dones.append(done)
                self.fix.current = None
            if self.bg.taken():
                response, evaluation = self.model.background(self.bg.current, self.epoch)
                self.expected_rsps.append(response)
                if evaluation is not None:
                    self.expected_evals.append((evaluation, self.cycle, self.epoch))
                self.bg_waits.append(self.cycle - self.bg_started)
                self.bg.current = None
                self.bg_started = None

            if int(dut.eval_valid.value) and int(dut.eval_ready.value):
                self.check(self.expected_evals, "evaluation with no update")
                expected, accepted, _ = self.expected_evals.popleft()
                self.compare_eval(int(dut.eval_data.value), expected)
                self.latencies.append(self.cycle - accepted)
                self.evals += 1
                self.last_progress = self.cycle
            if int(dut.fix_done_valid.value):
                self.check(self.expected_dones, "pass command answer with no command")
                got = FIX_DONE.unpack(int(dut.fix_done_data.value))
                expected = self.expected_dones.popleft()
                self.check(got == expected, f"pass command answer {got}, model {expected}")
                self.dones.append(got)
                self.last_progress = self.cycle
            if int(dut.bg_rsp_valid.value):
                self.check(self.expected_rsps, "background response with no request")
                self.compare_rsp(int(dut.bg_rsp_data.value), self.expected_rsps.popleft())
                self.rsps += 1
                self.last_progress = self.cycle

            # Release requested slots only while nothing is in flight, planned ones in their cycle
            idle = not self.expected_evals and not self.expected_rsps and not self.expected_dones \
                and self.upd.current is None \
                and self.fix.current is None and self.bg.current is None
            if release and not released:
                self.model.release(release, self.cycle)
                self.release_cycle = self.cycle
            if self.release_request and idle:
                release |= self.release_request
                self.model.release(self.release_request, self.cycle)
                self.release_cycle = self.cycle
                self.release_request = 0
            dut.slot_release.value = release | self.release_early.pop(self.cycle, 0)

            # Drive the next cycle
            self.upd.drive(self.rng, self.cycle, allowed=not self.release_request)
            self.fix.drive(self.rng, self.cycle, allowed=not self.release_request)
            self.bg.drive(self.rng, self.cycle, allowed=not self.release_request)
            if self.bg.current is not None and self.bg_started is None:
                self.bg_started = self.cycle
            dut.eval_ready.value = int(self.rng.random() < self.eval_ready_rate)
            dut.epoch.value = self.epoch

    def release_ahead(self):
        """Model the planned releases that come before an operation taken now. The bank applies an operation in the
        cycle after its take, and a release counts for every operation applied in its own cycle or later."""
        for cycle in sorted(cycle for cycle in self.release_plan if cycle <= self.cycle + 1):
            slots = self.release_plan.pop(cycle)
            self.model.release(slots, cycle)
            self.release_cycle = cycle
            self.release_early[cycle] = self.release_early.get(cycle, 0) | slots

    def busy_inputs(self):
        return any(channel.queue or channel.current is not None for channel in (self.upd, self.fix, self.bg))

    async def drain(self, label):
        start = self.cycle
        self.last_progress = self.cycle
        while self.busy_inputs() or self.expected_evals or self.expected_rsps or self.expected_dones \
                or self.release_request or self.release_plan or self.release_early:
            await RisingEdge(self.dut.clk)
            if self.cycle - self.last_progress > WATCHDOG:
                raise AssertionError(f"{label}: no progress for {WATCHDOG} cycles")
        log(self.dut, f"{label}: drained in {self.cycle - start} cycles, {self.evals} evaluations, "
                      f"{self.rsps} background responses so far")

    async def read_all(self, label):
        for row in range(ROWS):
            self.bg.queue.append({"op": BG_READ, "row": row})
        await self.drain(label)


def basket_of(row):
    return row * BANKS + BANK


def unmarked():
    return {"valid": 0, "pass": 0}


def marked(number):
    return {"valid": 1, "pass": number}


def random_update(rng, basket, kind=UPD_TICK, spec=False, slot=0, epoch=0, tag=0, etf=False, big=True, mark=None,
                  group=0, entry=None):
    limit = (1 << 64) if big else (1 << 40)
    if entry is None:
        entry = ENTRY_ETF if etf else ENTRY_NORMAL
    return {
        "kind": kind,
        "basket": basket,
        "entry": entry,
        "group": 0 if entry == ENTRY_ETF else group,
        "prod_bid": rng.randrange(-limit, limit),
        "prod_ask": rng.randrange(-limit, limit),
        "raw_bid": rng.randrange(1 << 32),
        "raw_ask": rng.randrange(1 << 32),
        "cov": rng.randrange(-(1 << 32), 1 << 32),
        "crit": rng.choice((-1, 0, 1)),
        "order": {"spec": int(spec), "slot": slot, "epoch": epoch, "tag": tag},
        "slot_first": rng.randrange(2),
        "mark": mark or unmarked(),
    }


def open_pass(basket, number, swap=0):
    return {"op": FIX_OPEN, "basket": basket, "pass": number, "swap": swap}


def abort_pass(basket, number):
    return {"op": FIX_ABORT, "basket": basket, "pass": number}


def check_pass(basket, number, row, swap=0, counts=None):
    """A check whose recomputed values are those of a model row."""
    return {
        "op": FIX_CHECK,
        "basket": basket,
        "pass": number,
        "swap": swap,
        "groups": [{"nav_bid": values.bid, "nav_ask": values.ask, "rate_bid": values.rate_bid,
                    "rate_ask": values.rate_ask} for values in row.groups],
        "coverage": row.coverage,
        "bad_critical": row.bad_critical,
        "etf_scaled_bid": row.scaled_bid,
        "etf_scaled_ask": row.scaled_ask,
        "etf_raw_bid": row.raw_bid,
        "etf_raw_ask": row.raw_ask,
        "slot_count": pack_slot_counts(counts or [0] * SLOTS),
    }


def random_group(rng):
    return {"nav_bid": rng.randrange(1 << ACC_BITS), "nav_ask": rng.randrange(1 << ACC_BITS),
            "rate_bid": rng.randrange(1 << 32), "rate_ask": rng.randrange(1 << 32)}


def random_check(rng, basket, number, swap=0):
    # Draw the foreign groups from a generator of their own, so the tests' sequences stay as they were
    dollar = {"nav_bid": rng.randrange(1 << ACC_BITS), "nav_ask": rng.randrange(1 << ACC_BITS),
              "rate_bid": 0, "rate_ask": 0}
    extra = random.Random(f"check {basket} {number} {swap} {dollar['nav_bid']}")
    return {
        "op": FIX_CHECK,
        "basket": basket,
        "pass": number,
        "swap": swap,
        "groups": [dollar] + [random_group(extra) for _ in range(1, FX_GROUPS)],
        "coverage": rng.randrange(1 << COV_BITS),
        "bad_critical": rng.randrange(1 << CRIT_BITS),
        "etf_scaled_bid": rng.randrange(1 << 64),
        "etf_scaled_ask": rng.randrange(1 << 64),
        "etf_raw_bid": rng.randrange(1 << 32),
        "etf_raw_ask": rng.randrange(1 << 32),
        "slot_count": rng.randrange(1 << (SLOTS * SLOT_COUNT_BITS)),
    }


def check_answers(bench):
    return [done for done in bench.dones if done["op"] == FIX_CHECK]


async def start(dut, seed):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    bench = BankBench(dut, seed)
    for name, channel in (("upd", bench.upd), ("fix", bench.fix), ("bg", bench.bg)):
        width = len(channel.data)
        assert width == channel.layout.width, f"{name} layout is {channel.layout.width} bits, port {width}"
    assert len(dut.eval_data) == EVAL.width and len(dut.bg_rsp_data) == BG_RSP.width
    assert len(dut.fix_done_data) == FIX_DONE.width
    await bench.reset()
    cocotb.start_soon(bench.run())
    await bench.wait_init()
    # Restart the generator, so the tests' sequences do not depend on the length of the sweep
    bench.rng.seed(seed)
    log(dut, "reset sweep done")
    return bench


@cocotb.test()
async def test_same_basket_every_distance(dut):
    """Eight back-to-back updates of one basket, then every pipeline distance with other baskets between."""
    bench = await start(dut, 11)
    rng = bench.rng
    target = basket_of(5)
    for _ in range(8):
        bench.upd.queue.append(random_update(rng, target))
    await bench.drain("eight in a row")
    check_latency = [lat for lat in bench.latencies if lat != 3]
    assert not check_latency, f"latency with no backpressure must be 3 cycles, saw {sorted(set(check_latency))}"
    for distance in range(1, 7):
        for _ in range(6):
            bench.upd.queue.append(random_update(rng, target))
            for other in range(distance - 1):
                bench.upd.queue.append(random_update(rng, basket_of((6 + other) % ROWS)))
        await bench.drain(f"distance {distance}")
    bench.eval_ready_rate = 0.6
    for distance in range(1, 7):
        for _ in range(8):
            bench.upd.queue.append(random_update(rng, target))
            for other in range(distance - 1):
                bench.upd.queue.append(random_update(rng, basket_of(other % 3)))
        await bench.drain(f"distance {distance} with resolver backpressure")
    bench.eval_ready_rate = 1.0
    await bench.read_all("final read")
    bench.running = False


@cocotb.test()
async def test_random_addresses(dut):
    """Random basket sequences, narrow and wide, with gaps, scrub passes, background reads and backpressure."""
    bench = await start(dut, 23)
    rng = bench.rng
    number = 0
    for phase, (width, rate, ready) in enumerate(((2, 1.0, 1.0), (4, 0.7, 0.8), (16, 0.9, 0.5), (128, 1.0, 0.9))):
        bench.upd.rate = rate
        bench.eval_ready_rate = ready
        rows = rng.sample(range(ROWS), width)
        pass_basket = None
        for _ in range(600):
            choice = rng.random()
            basket = basket_of(rng.choice(rows))
            bench.epoch = rng.randrange(4)
            if choice < 0.05:
                if pass_basket is None:
                    number = (number + 1) % 16
                    pass_basket = basket
                    bench.fix.queue.append(open_pass(basket, number, swap=int(rng.random() < 0.3)))
                else:
                    command = rng.choice((random_check, random_check, abort_pass))
                    if command is random_check:
                        bench.fix.queue.append(random_check(rng, pass_basket, number, swap=rng.randrange(2)))
                    else:
                        bench.fix.queue.append(abort_pass(pass_basket, number))
                    pass_basket = None
            elif choice < 0.08:
                bench.bg.queue.append({"op": BG_READ, "row": basket // BANKS})
            else:
                kind = rng.choice((UPD_TICK, UPD_TICK, UPD_STATUS, UPD_UNDO))
                mark = marked(rng.choice((number, number, (number + 1) % 16))) if rng.random() < 0.6 else None
                bench.upd.queue.append(random_update(rng, basket, kind=kind, spec=rng.random() < 0.3,
                                                     slot=rng.randrange(SLOTS), epoch=rng.randrange(4),
                                                     tag=rng.randrange(256), etf=rng.random() < 0.2, mark=mark))
        await bench.drain(f"phase {phase}: {width} baskets")
    log(dut, f"{bench.model.captured} updates captured, {len(check_answers(bench))} checks")
    assert bench.model.captured > 40, "too few updates were captured"
    bench.release_request = 0x5A
    await bench.drain("slot release")
    bench.eval_ready_rate = 1.0
    await bench.read_all("final read")
    bench.running = False


@cocotb.test()
async def test_short_leg_through_zero(dut):
    """A short leg drives the NAV through zero, then through the wrap at the ends of the 80-bit range."""
    bench = await start(dut, 37)
    rng = bench.rng
    target = basket_of(9)
    bench.bg.queue.append({"op": BG_INIT, "row": 9, "cash": 3 * 10**12, "bad_critical": 1})
    await bench.drain("init with cash")
    weight = -250_000
    for step in range(40):
        delta = rng.randrange(1, 1 << 24)
        update = random_update(rng, target)
        update["prod_bid"] = weight * delta
        update["prod_ask"] = weight * (delta + 100)
        update["entry"] = ENTRY_NORMAL
        bench.upd.queue.append(update)
    await bench.drain("short leg through zero")
    assert to_signed(bench.model.rows[9].nav_bid, ACC_BITS) < 0, "the short leg did not take the NAV below zero"
    top = (1 << (ACC_BITS - 1)) - 1
    for number, start_value in enumerate((top - (1 << 63), -top + (1 << 63))):
        bench.bg.queue.append({"op": BG_INIT, "row": 9, "cash": 0, "bad_critical": 0})
        await bench.drain("init")
        # Move the row near the end of the range with a check that finds it wrong
        start_row = copy.deepcopy(bench.model.rows[9])
        start_row.nav_bid = start_row.nav_ask = to_unsigned(start_value, ACC_BITS)
        bench.fix.queue.append(open_pass(target, number))
        bench.fix.queue.append(check_pass(target, number, start_row))
        await bench.drain("start near the end of the range")
        assert check_answers(bench)[-1]["mismatch"] == 1, "the check did not correct the row"
        sign = 1 if start_value > 0 else -1
        for _ in range(12):
            update = random_update(rng, target)
            update["prod_bid"] = sign * rng.randrange(1 << 62, 1 << 64)
            update["prod_ask"] = -update["prod_bid"]
            update["entry"] = ENTRY_NORMAL
            bench.upd.queue.append(update)
        await bench.drain(f"wrap from {start_value:#x}")
        final = to_signed(bench.model.rows[9].nav_bid, ACC_BITS)
        assert (final < 0) == (start_value > 0), "the NAV did not wrap at the end of the range"
    await bench.read_all("final read")
    bench.running = False


@cocotb.test()
async def test_corrections_race_updates(dut):
    """Pass commands mixed into back-to-back updates of the same basket, marked and unmarked."""
    bench = await start(dut, 41)
    rng = bench.rng
    rows = [3, 4]
    for rnd in range(30):
        row = rng.choice(rows)
        basket = basket_of(row)
        number = rnd % 16
        swap = rng.randrange(2)
        pattern = rng.choice(("check-first", "update-first", "interleaved"))
        bench.fix.queue.append(open_pass(basket, number, swap=swap))
        mark = marked(number)
        if pattern == "check-first":
            bench.fix.queue.append(random_check(rng, basket, number, swap=swap))
            bench.upd.queue.extend(random_update(rng, basket, etf=rng.random() < 0.5, mark=mark) for _ in range(3))
        elif pattern == "update-first":
            bench.upd.queue.extend(random_update(rng, basket, etf=True, mark=mark) for _ in range(2))
            bench.fix.queue.append(random_check(rng, basket, number, swap=swap))
        else:
            bench.upd.queue.extend(random_update(rng, basket, mark=rng.choice((mark, None))) for _ in range(6))
            bench.fix.queue.append(random_check(rng, basket, number, swap=swap))
            bench.fix.queue.append(open_pass(basket, number))
            bench.fix.queue.append(random_check(rng, basket, number))
        bench.bg.queue.append({"op": BG_READ, "row": row})
        await bench.drain(f"round {rnd}: {pattern}")
    await bench.read_all("final read")
    bench.running = False


@cocotb.test()
async def test_background_under_traffic(dut):
    """Background requests against a saturated update input take the forced bubble."""
    bench = await start(dut, 53)
    rng = bench.rng
    for _ in range(1500):
        bench.upd.queue.append(random_update(rng, basket_of(rng.randrange(4)), big=False))
    for index in range(12):
        bench.bg.queue.append({"op": BG_READ, "row": rng.randrange(4)})
    bench.bg.queue.append({"op": BG_INIT, "row": 2, "cash": -7, "bad_critical": 3, "rebuilding": 1})
    await bench.drain("background under saturated updates")
    longest = max(bench.bg_waits)
    log(dut, f"background waits: longest {longest} cycles over {len(bench.bg_waits)} requests")
    assert longest <= 66, f"background request waited {longest} cycles"
    assert max(bench.bg_waits) >= 60, "the update input never held a background request off"
    await bench.read_all("final read")
    bench.running = False


@cocotb.test()
async def test_slot_counts(dut):
    """Speculative ticks and their undos keep per-slot counts, reset on the first set after a release."""
    bench = await start(dut, 61)
    rng = bench.rng
    basket = basket_of(7)
    for slot in (1, 6):
        for _ in range(5):
            bench.upd.queue.append(random_update(rng, basket, spec=True, slot=slot, big=False))
        bench.upd.queue.append(random_update(rng, basket, kind=UPD_STATUS, spec=True, slot=slot, big=False))
    for _ in range(5):
        bench.upd.queue.append(random_update(rng, basket, kind=UPD_UNDO, spec=True, slot=1, big=False))
    for _ in range(3):
        bench.upd.queue.append(random_update(rng, basket, kind=UPD_UNDO, spec=True, slot=6, big=False))
    await bench.drain("ticks and undos")
    bench.release_request = (1 << 1) | (1 << 6)
    await bench.drain("release")
    bench.upd.queue.append(random_update(rng, basket, spec=True, slot=6, big=False))
    bench.upd.queue.append(random_update(rng, basket, big=False))
    await bench.drain("reuse of slot 6")
    await bench.read_all("final read")
    bench.running = False


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset while updates flow, an update offered in the first cycle after reset, then a clean bank."""
    bench = await start(dut, 71)
    rng = bench.rng
    for _ in range(200):
        bench.upd.queue.append(random_update(rng, basket_of(rng.randrange(ROWS))))
    bench.fix.queue.append(open_pass(basket_of(3), 5))
    for _ in range(60):
        await RisingEdge(dut.clk)
    bench.running = False
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    for channel in (bench.upd, bench.fix, bench.bg):
        channel.valid.value = 0
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    log(dut, "reset asserted in mid-traffic")

    bench = BankBench(dut, 72)
    first = random_update(bench.rng, basket_of(0))
    dut.upd_valid.value = 1
    dut.upd_data.value = UPD.pack(first)
    dut.rst_n.value = 1
    waited = 0
    while True:
        await RisingEdge(dut.clk)
        if int(dut.upd_ready.value):
            assert int(dut.init_done.value), "update taken before the reset sweep ended"
            break
        waited += 1
        assert waited < SWEEP_CYCLES + 16, "update offered after reset was never taken"
    log(dut, f"first update taken {waited} cycles after reset")
    bench.upd.current = first
    bench.expected_evals.append((bench.model.update(first), bench.cycle, 0))
    bench.upd.current = None
    dut.upd_valid.value = 0
    cocotb.start_soon(bench.run())
    # Marked updates after reset find no open pass
    for _ in range(100):
        bench.upd.queue.append(random_update(bench.rng, basket_of(bench.rng.randrange(ROWS)), mark=marked(5)))
    await bench.read_all("read after reset")
    assert bench.model.captured == 0, "an update was captured with no open pass"
    bench.running = False


def unmarked_truth(snapshot, updates):
    """What a recompute would find: the row at the open plus every change not marked for the pass."""
    truth = copy.deepcopy(snapshot)
    for update in updates:
        apply_update(truth, update)
    return truth


@cocotb.test()
async def test_marks_around_open(dut):
    """Marked and unmarked updates before and after the open: only marked updates after it are captured."""
    bench = await start(dut, 83)
    rng = bench.rng
    basket = basket_of(12)
    other = basket_of(13)
    for rnd in range(12):
        number = rng.randrange(16)
        wrong = (number + 1 + rng.randrange(15)) % 16
        etf_first = rng.random() < 0.5

        # Before the open every update reaches only the row
        bench.upd.queue.extend(random_update(rng, basket, etf=rng.random() < 0.2,
                                             mark=rng.choice((marked(number), None))) for _ in range(4))
        await bench.drain(f"round {rnd}: before the open")
        bench.fix.queue.append(open_pass(basket, number))
        await bench.drain(f"round {rnd}: open")
        snapshot = bench.snapshots[basket]

        # Unmarked and wrongly marked changes were formed before their reads and count in the recompute
        missed = [random_update(rng, basket, etf=etf_first, mark=rng.choice((None, marked(wrong))))
                  for _ in range(5)]
        bench.upd.queue.extend(missed)
        bench.upd.queue.extend(random_update(rng, other, mark=marked(number)) for _ in range(3))
        await bench.drain(f"round {rnd}: unmarked")
        captured_before = bench.model.captured
        bench.upd.queue.extend(random_update(rng, basket, etf=rng.random() < 0.3, spec=rng.random() < 0.5,
                                             slot=rng.randrange(SLOTS), mark=marked(number)) for _ in range(6))
        await bench.drain(f"round {rnd}: marked")
        assert bench.model.captured - captured_before == 6, "the model did not capture the marked updates"
        truth = unmarked_truth(snapshot, missed)
        bench.fix.queue.append(check_pass(basket, number, truth))
        await bench.drain(f"round {rnd}: check")
        assert check_answers(bench)[-1]["mismatch"] == 0, f"round {rnd}: the check found a mismatch"

        # After the check nothing is captured
        bench.upd.queue.extend(random_update(rng, basket, mark=marked(number)) for _ in range(3))
        await bench.drain(f"round {rnd}: after the check")
        assert bench.model.captured - captured_before == 6, "an update was captured after the check"
    await bench.read_all("final read")
    bench.running = False


@cocotb.test()
async def test_capture_merge_window(dut):
    """The pass basket's updates meet the open and the check inside the read-modify-write window."""
    bench = await start(dut, 89)
    rng = bench.rng
    basket = basket_of(21)
    for rnd in range(24):
        number = rnd % 16
        distance = rnd % 4
        bench.eval_ready_rate = 1.0 if rnd < 12 else 0.7
        # Every update is marked, so the row at the open plus the capture row is the row at the check
        for _ in range(16):
            bench.upd.queue.append(random_update(rng, basket, etf=rng.random() < 0.2, spec=rng.random() < 0.3,
                                                 slot=rng.randrange(SLOTS), mark=marked(number)))
            for index in range(distance):
                bench.upd.queue.append(random_update(rng, basket_of((22 + index) % ROWS), mark=marked(number)))
        bench.fix.queue.append(open_pass(basket, number))
        bench.fix.queue.append(lambda: check_pass(basket, number, bench.snapshots[basket]))
        await bench.drain(f"round {rnd}: distance {distance}")
        assert check_answers(bench)[-1]["mismatch"] == 0, f"round {rnd}: the check found a mismatch"
    log(dut, f"{bench.model.captured} updates captured")
    bench.eval_ready_rate = 1.0
    await bench.read_all("final read")
    bench.running = False


@cocotb.test()
async def test_check_match_and_mismatch(dut):
    """A check that matches leaves the row, one that differs in any field writes recomputed plus captured."""
    bench = await start(dut, 97)
    rng = bench.rng
    basket = basket_of(30)
    fields = ("nav_bid", "nav_ask", "coverage", "bad_critical", "scaled_bid", "scaled_ask", "raw_bid", "raw_ask")
    widths = {"nav_bid": ACC_BITS, "nav_ask": ACC_BITS, "coverage": COV_BITS, "bad_critical": CRIT_BITS,
              "scaled_bid": 64, "scaled_ask": 64, "raw_bid": 32, "raw_ask": 32}
    bench.upd.queue.extend(random_update(rng, basket, etf=index == 0) for index in range(6))
    await bench.drain("history")
    for rnd in range(2 * len(fields) + 4):
        number = rnd % 16
        bench.fix.queue.append(open_pass(basket, number))
        await bench.drain(f"round {rnd}: open")
        truth = copy.deepcopy(bench.snapshots[basket])
        wrong = fields[rnd % len(fields)] if rnd < 2 * len(fields) else None
        if wrong is not None:
            # One bit off, low or high, so the carry-save compare sees both ends
            bit = 0 if rnd < len(fields) else widths[wrong] - 1
            setattr(truth, wrong, getattr(truth, wrong) ^ (1 << bit))
        etf_marked = rnd % 3 == 0
        bench.upd.queue.extend(random_update(rng, basket, etf=etf_marked and index == 2, mark=marked(number))
                               for index in range(4))
        await bench.drain(f"round {rnd}: marked")
        bench.fix.queue.append(check_pass(basket, number, truth))
        await bench.drain(f"round {rnd}: check, {wrong or 'no'} field wrong")
        found = check_answers(bench)[-1]["mismatch"]
        # A wrong ETF field is hidden when a walk of the pass wrote the ETF fields
        hidden = etf_marked and wrong in ("scaled_bid", "scaled_ask", "raw_bid", "raw_ask")
        expected = int(wrong is not None and not hidden)
        assert found == expected, f"round {rnd}: mismatch {found}, expected {expected}"
        bench.bg.queue.append({"op": BG_READ, "row": 30})
        await bench.drain(f"round {rnd}: read back")
    await bench.read_all("final read")
    bench.running = False


@cocotb.test()
async def test_swap_check(dut):
    """A swap pass sets rebuilding at the open and its check writes the row, slot counts and mask and clears it."""
    bench = await start(dut, 101)
    rng = bench.rng
    basket = basket_of(40)
    for rnd in range(10):
        number = rnd
        bench.fix.queue.append(open_pass(basket, number, swap=1))
        bench.bg.queue.append({"op": BG_READ, "row": 40})
        await bench.drain(f"round {rnd}: open")
        assert bench.model.rows[40].rebuilding, "the swap open did not set rebuilding"
        # Marked speculative ticks and undos change slot counts in the capture row
        for _ in range(8):
            kind = rng.choice((UPD_TICK, UPD_TICK, UPD_UNDO, UPD_STATUS))
            bench.upd.queue.append(random_update(rng, basket, kind=kind, spec=True, slot=rng.randrange(SLOTS),
                                                 big=False, mark=marked(number)))
        await bench.drain(f"round {rnd}: marked")
        counts = [rng.choice((0, 0, 1, 2, 5)) for _ in range(SLOTS)]
        values = copy.deepcopy(bench.snapshots[basket])
        if rnd % 2:
            values.nav_bid = rng.randrange(1 << ACC_BITS)
        bench.fix.queue.append(check_pass(basket, number, values, swap=1, counts=counts))
        bench.bg.queue.append({"op": BG_READ, "row": 40})
        await bench.drain(f"round {rnd}: swap check")
        row = bench.model.rows[40]
        assert not row.rebuilding, "the swap check did not clear rebuilding"
        log(dut, f"round {rnd}: counts {row.counts}, mask {row.mask:08b}")
        if rnd == 4:
            bench.release_request = 0xFF
            await bench.drain("release")
    await bench.read_all("final read")
    bench.running = False


@cocotb.test()
async def test_abort(dut):
    """An abort stops capturing, a later check of that pass uses no capture, and a new open starts clean."""
    bench = await start(dut, 103)
    rng = bench.rng
    basket = basket_of(50)
    for rnd in range(8):
        number = rnd
        swap = rnd % 2
        bench.fix.queue.append(open_pass(basket, number, swap=swap))
        bench.upd.queue.extend(random_update(rng, basket, etf=rng.random() < 0.3, mark=marked(number))
                               for _ in range(5))
        bench.fix.queue.append(abort_pass(basket, number))
        bench.upd.queue.extend(random_update(rng, basket, mark=marked(number)) for _ in range(5))
        await bench.drain(f"round {rnd}: abort")
        assert bench.model.rows[50].rebuilding == bool(swap), "an aborted swap must stay rebuilding"
        assert not bench.model.capturing, "the abort left the pass open"
        # The retried pass finds its own changes only
        bench.fix.queue.append(open_pass(basket, number, swap=swap))
        bench.upd.queue.extend(random_update(rng, basket, mark=marked(number)) for _ in range(3))
        await bench.drain(f"round {rnd}: reopen")
        bench.fix.queue.append(check_pass(basket, number, bench.snapshots[basket], swap=swap))
        await bench.drain(f"round {rnd}: check")
        assert check_answers(bench)[-1]["mismatch"] == 0, f"round {rnd}: the retried pass found a mismatch"
    await bench.read_all("final read")
    bench.running = False


@cocotb.test()
async def test_eight_inputs_one_basket(dut):
    """Eight updates of the pass basket on consecutive cycles, as from all eight crossbar inputs, then the check."""
    bench = await start(dut, 107)
    rng = bench.rng
    basket = basket_of(60)
    for rnd in range(16):
        number = rnd % 16
        bench.fix.queue.append(open_pass(basket, number, swap=rnd % 4 == 3))
        await bench.drain(f"round {rnd}: open")
        start_cycle = bench.cycle
        bench.upd.queue.extend(random_update(rng, basket, etf=index == rnd % 8, spec=rng.random() < 0.5,
                                             slot=rng.randrange(SLOTS), kind=rng.choice((UPD_TICK, UPD_UNDO)),
                                             mark=marked(number)) for index in range(8))
        if rnd % 2:
            # Let the check chase the burst
            for _ in range(rnd % 6):
                await RisingEdge(dut.clk)
            bench.fix.queue.append(lambda: check_pass(basket, number, bench.snapshots[basket],
                                                      swap=int(rnd % 4 == 3)))
        await bench.drain(f"round {rnd}: burst")
        if not rnd % 2:
            burst = bench.upd_cycles[-8:]
            assert burst == list(range(burst[0], burst[0] + 8)), f"round {rnd}: burst taken at cycles {burst}"
            bench.fix.queue.append(check_pass(basket, number, bench.snapshots[basket], swap=int(rnd % 4 == 3)))
            await bench.drain(f"round {rnd}: check")
        assert check_answers(bench)[-1]["mismatch"] == 0, f"round {rnd}: the check found a mismatch"
        log(dut, f"round {rnd}: burst and check done {bench.cycle - start_cycle} cycles after the first update")
    await bench.read_all("final read")
    bench.running = False


@cocotb.test()
async def test_swap_slot_released_before_check(dut):
    """A slot returned by a swap read and released before the check leaves no count and no mask bit."""
    bench = await start(dut, 109)
    rng = bench.rng
    basket = basket_of(70)
    slot = 5
    for rnd in range(4):
        number = rnd
        bench.fix.queue.append(open_pass(basket, number, swap=1))
        await bench.drain(f"round {rnd}: open")

        # Add a marked change of the slot before the release
        tick = random_update(rng, basket, spec=True, slot=slot, big=False, mark=marked(number))
        tick["slot_first"] = 1
        bench.upd.queue.append(tick)
        await bench.drain(f"round {rnd}: marked tick")

        # Release the slot while the pass is open
        bench.release_request = 1 << slot
        await bench.drain(f"round {rnd}: release")

        # Reuse the slot after the release in odd rounds
        reused = rnd % 2 == 1
        if reused:
            tick = random_update(rng, basket, spec=True, slot=slot, big=False, mark=marked(number))
            tick["slot_first"] = 1
            bench.upd.queue.append(tick)
            await bench.drain(f"round {rnd}: tick after the release")

        # Check with a read count of 1 on the released slot
        counts = [0] * SLOTS
        counts[slot] = 1
        values = copy.deepcopy(bench.model.rows[70])
        bench.fix.queue.append(check_pass(basket, number, values, swap=1, counts=counts))
        bench.bg.queue.append({"op": BG_READ, "row": 70})
        await bench.drain(f"round {rnd}: swap check")
        row = bench.model.rows[70]
        expected = 1 if reused else 0
        distance = bench.check_taken + 1 - bench.release_cycle
        log(dut, f"round {rnd}: check {distance} cycles after the release, count {row.counts[slot]}, "
                 f"mask {row.mask:08b}")
        assert distance <= RELEASE_WINDOW, f"round {rnd}: the check came {distance} cycles after the release"
        assert row.counts[slot] == expected, f"round {rnd}: count {row.counts[slot]}, expected {expected}"
        assert ((row.mask >> slot) & 1) == expected, f"round {rnd}: mask {row.mask:08b}"

        # Free the slot again before the next round
        bench.release_request = 1 << slot
        await bench.drain(f"round {rnd}: final release")
    await bench.read_all("final read")
    bench.running = False


@cocotb.test()
async def test_swap_undo_without_count(dut):
    """An undo whose tick walked in the old weight set takes the rebuilding basket's count below 0 until the check."""
    bench = await start(dut, 113)
    rng = bench.rng
    basket = basket_of(80)
    slot = 2
    wrapped = (1 << SLOT_COUNT_BITS) - 1
    for rnd in range(4):
        number = rnd
        read_first = rnd % 2 == 0
        release_first = rnd >= 2
        bench.fix.queue.append(open_pass(basket, number, swap=1))
        await bench.drain(f"round {rnd}: open")

        # Undo the frame after the flip, marked when the leg was read first
        undo = random_update(rng, basket, kind=UPD_UNDO, spec=True, slot=slot, big=False,
                             mark=marked(number) if read_first else None)
        undo["slot_first"] = 1
        bench.upd.queue.append(undo)
        bench.bg.queue.append({"op": BG_READ, "row": 80})
        await bench.drain(f"round {rnd}: undo")
        row = bench.model.rows[80]
        assert row.rebuilding, f"round {rnd}: the basket is not rebuilding"
        assert row.counts[slot] == wrapped, f"round {rnd}: count {row.counts[slot]} after the undo"

        # Release the killed slot before or after the check
        if release_first:
            bench.release_request = 1 << slot
            await bench.drain(f"round {rnd}: release")
        counts = [0] * SLOTS
        counts[slot] = 1 if read_first else 0
        values = copy.deepcopy(bench.model.rows[80])
        bench.fix.queue.append(check_pass(basket, number, values, swap=1, counts=counts))
        bench.bg.queue.append({"op": BG_READ, "row": 80})
        await bench.drain(f"round {rnd}: swap check")
        row = bench.model.rows[80]
        log(dut, f"round {rnd}: count {row.counts[slot]}, mask {row.mask:08b}, pending {row.pending():08b}")
        assert not row.rebuilding, f"round {rnd}: the check did not clear rebuilding"
        assert row.counts[slot] == 0, f"round {rnd}: count {row.counts[slot]} after the check"
        assert row.pending() == 0, f"round {rnd}: pending {row.pending():08b} after the check"
        if not release_first:
            bench.release_request = 1 << slot
            await bench.drain(f"round {rnd}: release")
        assert row.mask == 0, f"round {rnd}: mask {row.mask:08b} after the release"
    await bench.read_all("final read")
    bench.running = False


async def swap_round_start(bench, basket, number, slots):
    """Open a swap pass and add a marked tick of each slot."""
    bench.fix.queue.append(open_pass(basket, number, swap=1))
    await bench.drain(f"pass {number}: open")
    for target in slots:
        tick = random_update(bench.rng, basket, spec=True, slot=target, big=False, mark=marked(number))
        tick["slot_first"] = 1
        bench.upd.queue.append(tick)
    await bench.drain(f"pass {number}: marked ticks")


@cocotb.test()
async def test_swap_release_window(dut):
    """A swap check drops a released slot's read count for a release up to the window before its offer, while it is
    held not ready, or between its take and its apply, and uses the count for an earlier release."""
    bench = await start(dut, 127)
    rng = bench.rng
    row_index = 90
    basket = basket_of(row_index)
    slot = 4
    kept = 1
    given = {slot: 3, kept: 2}
    counts = [0] * SLOTS
    for target, count in given.items():
        counts[target] = count
    distances = []
    held_gaps = []

    def expect(rnd, label, reused, since):
        """Compare the slot counts with the rule for the releases of the slot since the given cycle."""
        offered = bench.check_offered
        applied = bench.check_taken + 1
        releases = [cycle for cycle in bench.model.releases[slot] if cycle >= since]
        dropped = any(offered - RELEASE_WINDOW <= cycle <= applied for cycle in releases)
        expected = (0 if dropped else given[slot]) + int(reused)
        row = bench.model.rows[row_index]
        log(dut, f"round {rnd} ({label}): releases in cycles {releases}, check offered in cycle {offered}, "
                 f"applied in cycle {applied}, read count {'dropped' if dropped else 'used'}, "
                 f"count {row.counts[slot]}, mask {row.mask:08b}")
        assert row.counts[slot] == expected, f"round {rnd}: count {row.counts[slot]}, expected {expected}"
        assert row.counts[kept] == given[kept] + 1, f"round {rnd}: kept slot count {row.counts[kept]}"
        assert ((row.mask >> slot) & 1) == int(expected != 0), f"round {rnd}: mask {row.mask:08b}"
        return dropped

    async def final_release(rnd):
        bench.release_request = 1 << slot
        await bench.drain(f"round {rnd}: final release")

    # Release before the offer, at every distance across the window's edge
    for rnd in range(24):
        number = rnd % 16
        reused = rnd % 2 == 1
        wait = rnd // 2
        since = (bench.release_cycle or 0) + 1
        await swap_round_start(bench, basket, number, (slot, kept))
        bench.release_request = 1 << slot
        await bench.drain(f"round {rnd}: release")
        if reused:
            tick = random_update(rng, basket, spec=True, slot=slot, big=False, mark=marked(number))
            tick["slot_first"] = 1
            bench.upd.queue.append(tick)
            await bench.drain(f"round {rnd}: tick after the release")
        for _ in range(wait):
            await RisingEdge(dut.clk)
        values = copy.deepcopy(bench.model.rows[row_index])
        bench.fix.queue.append(check_pass(basket, number, values, swap=1, counts=counts))
        bench.bg.queue.append({"op": BG_READ, "row": row_index})
        await bench.drain(f"round {rnd}: swap check")
        distance = bench.check_offered - bench.release_cycle
        distances.append(distance)
        dropped = expect(rnd, f"offered {distance} cycles after the release", reused, since)
        assert dropped == (distance <= RELEASE_WINDOW), f"round {rnd}: drop rule applied at distance {distance}"
        await final_release(rnd)

    # Release while the check is offered and the bank is stalled, long before the apply
    for rnd in range(24, 28):
        number = rnd % 16
        since = (bench.release_cycle or 0) + 1
        await swap_round_start(bench, basket, number, (slot, kept))
        bench.eval_ready_rate = 0.0
        bench.upd.queue.append(random_update(rng, basket_of(row_index + 1), big=False))
        for _ in range(4):
            await RisingEdge(dut.clk)
        values = copy.deepcopy(bench.model.rows[row_index])
        bench.fix.queue.append(check_pass(basket, number, values, swap=1, counts=counts))
        for _ in range(8):
            await RisingEdge(dut.clk)
        assert bench.fix.current is not None and bench.fix.current["op"] == FIX_CHECK, \
            f"round {rnd}: the check is not waiting"
        taken_before = bench.check_taken
        bench.release_plan[bench.cycle + 2 + rnd % 4] = 1 << slot
        for _ in range(20 + 4 * (rnd % 4)):
            await RisingEdge(dut.clk)
        assert bench.check_taken == taken_before, f"round {rnd}: the check was taken while the bank was stalled"
        bench.eval_ready_rate = 1.0
        bench.bg.queue.append({"op": BG_READ, "row": row_index})
        await bench.drain(f"round {rnd}: held swap check")
        gap = bench.check_taken + 1 - bench.release_cycle
        held_gaps.append(gap)
        assert gap > RELEASE_WINDOW, f"round {rnd}: the check was applied {gap} cycles after the release"
        assert expect(rnd, "released while held", False, since), f"round {rnd}: held check used the count"
        await final_release(rnd)

    # Release between the take and the apply
    for rnd in range(28, 32):
        number = rnd % 16
        since = (bench.release_cycle or 0) + 1
        await swap_round_start(bench, basket, number, (slot, kept))
        bench.release_at_take = 1 << slot
        values = copy.deepcopy(bench.model.rows[row_index])
        bench.fix.queue.append(check_pass(basket, number, values, swap=1, counts=counts))
        bench.bg.queue.append({"op": BG_READ, "row": row_index})
        await bench.drain(f"round {rnd}: swap check")
        assert bench.release_cycle == bench.check_taken, f"round {rnd}: the release missed the take"
        assert expect(rnd, "released between take and apply", False, since), f"round {rnd}: the count was used"
        await final_release(rnd)

    # Cover both edges of the window before the offer
    for distance in (RELEASE_WINDOW, RELEASE_WINDOW + 1):
        assert distance in distances, f"no check {distance} cycles after a release, saw {sorted(set(distances))}"
    assert min(distances) < RELEASE_WINDOW and max(distances) > RELEASE_WINDOW + 1, f"distances {distances}"
    log(dut, f"offer distances {sorted(set(distances))}, held checks applied {held_gaps} cycles after the release")
    await bench.read_all("final read")
    bench.running = False


@cocotb.test()
async def test_release_at_check_apply(dut):
    """A swap check drops a released slot's read count for a release in the cycle it is applied, as for one at its
    take, and keeps the count for a release in the cycle after, with updates of other slots flowing around both."""
    bench = await start(dut, 131)
    rng = bench.rng
    row_index = 94
    basket = basket_of(row_index)
    others = (row_index + 1, row_index + 2)
    slot = 4
    kept = 1
    given = {slot: 3, kept: 2}
    counts = [0] * SLOTS
    for target, count in given.items():
        counts[target] = count
    names = {0: "take", 1: "apply", 2: "cycle after the apply"}

    for rnd in range(12):
        number = rnd % 16
        offset = rnd % 3
        traffic = rnd % 2 == 1

        # Give the other rows the slot's mask bit, so that the release shows in their evaluations
        for row in others:
            bench.upd.queue.append(random_update(rng, basket_of(row), spec=True, slot=slot, big=False))
        await swap_round_start(bench, basket, number, (slot, kept))

        # Send the check, alone or among updates of other slots, and release the slot relative to its take
        bench.release_after_check = (1 << slot, offset)
        values = copy.deepcopy(bench.model.rows[row_index])
        if traffic:
            for index in range(16):
                bench.upd.queue.append(random_update(rng, basket_of(others[index % 2]), spec=True,
                                                     slot=rng.choice((0, 2, 3, 6)), big=False))
        bench.fix.queue.append(check_pass(basket, number, values, swap=1, counts=counts))
        bench.bg.queue.append({"op": BG_READ, "row": row_index})
        await bench.drain(f"round {rnd}: swap check, release at the {names[offset]}")

        # Compare with the rule
        applied = bench.check_taken + 1
        assert bench.release_cycle == bench.check_taken + offset, f"round {rnd}: release in cycle " \
            f"{bench.release_cycle}, check taken in cycle {bench.check_taken}"
        dropped = bench.release_cycle <= applied
        row = bench.model.rows[row_index]
        expected = 0 if dropped else given[slot] + 1
        log(dut, f"round {rnd}: release at the {names[offset]}{' among updates' if traffic else ''}, "
                 f"count {row.counts[slot]}, mask {row.mask:08b}")
        assert row.counts[slot] == expected, f"round {rnd}: count {row.counts[slot]}, expected {expected}"
        assert not (row.mask >> slot) & 1, f"round {rnd}: mask {row.mask:08b} keeps the released slot"
        assert row.counts[kept] == given[kept] + 1, f"round {rnd}: kept slot count {row.counts[kept]}"
        assert (row.mask >> kept) & 1, f"round {rnd}: mask {row.mask:08b} lost the kept slot"
        bench.release_request = (1 << slot) | (1 << kept)
        await bench.drain(f"round {rnd}: final release")
        for _ in range(RELEASE_WINDOW + 2):
            await RisingEdge(dut.clk)
    for row in (row_index,) + others:
        bench.bg.queue.append({"op": BG_READ, "row": row})
    await bench.read_all("final read")
    bench.running = False


@cocotb.test()
async def test_release_during_update_burst(dut):
    """A slot released in the middle of a burst of speculative updates, marked and unmarked, restarts its count and
    capture change from the first update applied after the release."""
    bench = await start(dut, 137)
    rng = bench.rng
    row_index = 100
    basket = basket_of(row_index)
    rows = (row_index, row_index + 1, row_index + 2)
    slot = 3
    kept = 6
    burst_length = 32
    near_release = []

    for rnd in range(16):
        number = rnd % 16
        swap = int(rnd % 4 != 3)
        position = 4 + (rnd * 7) % (burst_length - 8)
        plan = {}
        near_release.append(0)

        bench.fix.queue.append(open_pass(basket, number, swap=swap))
        await bench.drain(f"round {rnd}: open")

        # Build each update as it is offered. An update offered in cycle c is taken at c + 1, and the three
        # offers that would put it in the bank's pipeline or input in the cycle of the release use other slots.
        def burst_update(index, number=number, plan=plan, position=position):
            def build():
                offered = bench.cycle
                if index == 0:
                    plan["release"] = offered + 1 + position
                    bench.release_plan[plan["release"]] = 1 << slot
                release = plan["release"]
                choices = (slot, slot, kept, 0, 5)
                if release - 2 <= offered <= release:
                    choices = (kept, 0, 5)
                    near_release[-1] += 1
                target = rng.choice(rows)
                mark = marked(number) if target == row_index and rng.random() < 0.8 else None
                kind = rng.choice((UPD_TICK, UPD_TICK, UPD_TICK, UPD_UNDO, UPD_STATUS))
                update = random_update(rng, basket_of(target), kind=kind, spec=True, slot=rng.choice(choices),
                                       big=False, etf=rng.random() < 0.1, mark=mark)
                update["slot_first"] = int(rng.random() < 0.8)
                return update
            return build

        first_take = len(bench.upd_cycles)
        bench.upd.queue.extend(burst_update(index) for index in range(burst_length))
        await bench.drain(f"round {rnd}: burst with a release after {position} updates")
        taken = bench.upd_cycles[first_take:]
        release = plan["release"]
        assert taken == list(range(taken[0], taken[0] + burst_length)), f"round {rnd}: burst taken at {taken}"
        assert taken[0] + 2 <= release <= taken[-1] - 2, f"round {rnd}: release in cycle {release}, burst " \
            f"taken from {taken[0]} to {taken[-1]}"
        assert near_release[-1] == 3, f"round {rnd}: {near_release[-1]} updates offered next to the release"

        # Close the pass
        counts = [rng.randrange(4) if swap else 0 for _ in range(SLOTS)]
        values = copy.deepcopy(bench.model.rows[row_index])
        bench.fix.queue.append(check_pass(basket, number, values, swap=swap, counts=counts))
        for target in rows:
            bench.bg.queue.append({"op": BG_READ, "row": target})
        await bench.drain(f"round {rnd}: check")
        row = bench.model.rows[row_index]
        log(dut, f"round {rnd}: release in cycle {release} after {release - taken[0]} updates, check offered "
                 f"{bench.check_offered - release} cycles later, counts {row.counts}, mask {row.mask:08b}")
        bench.release_request = (1 << slot) | (1 << kept) | 1 | (1 << 5)
        await bench.drain(f"round {rnd}: final release")
    await bench.read_all("final read")
    bench.running = False


async def pulse_rebuild_all(bench):
    """Mark every basket rebuilding while the bank is idle, as the register block does when the host clears the
    uncorrectable status."""
    dut = bench.dut
    await bench.drain("before the rebuild pulse")
    dut.rebuild_all.value = 1
    await RisingEdge(dut.clk)
    dut.rebuild_all.value = 0
    bench.model.rebuild_all()
    await RisingEdge(dut.clk)
    log(dut, "every basket marked rebuilding")


@cocotb.test()
async def test_rebuild_all(dut):
    """Clearing the uncorrectable status marks every basket rebuilding. A pass over a rebuilding basket rebuilds it
    whether or not the row matches, an aborted one leaves it rebuilding, and a row initialization ends it."""
    bench = await start(dut, 71)
    rng = bench.rng
    for row in range(ROWS):
        bench.upd.queue.append(random_update(rng, basket_of(row), big=False))
    await bench.drain("rows filled")
    await pulse_rebuild_all(bench)
    await bench.read_all("every row rebuilding")
    assert all(row.rebuilding for row in bench.model.rows)

    # Rebuild with matching values: the check writes anyway, sets the counts and clears rebuilding
    matching, changed, aborted, initialized = basket_of(2), basket_of(5), basket_of(9), basket_of(11)
    for number, (basket, mismatch) in enumerate(((matching, False), (changed, True))):
        bench.fix.queue.append(open_pass(basket, number))
        for _ in range(4):
            bench.upd.queue.append(random_update(rng, basket, kind=UPD_TICK, spec=True, slot=3, big=False,
                                                 mark=marked(number)))
        await bench.drain(f"rebuild {number}: open and marked updates")
        values = copy.deepcopy(bench.model.rows[basket // BANKS])
        if mismatch:
            values.nav_bid = to_unsigned(values.nav_bid + 12345, ACC_BITS)
        counts = [0, 1, 0, 2, 0, 0, 0, 0]
        bench.fix.queue.append(check_pass(basket, number, values, counts=counts))
        await bench.drain(f"rebuild {number}: check")
        answers = check_answers(bench)
        assert answers[-1]["rebuild"] == 1, f"rebuild {number}: the check was not answered as a rebuild"
        row = bench.model.rows[basket // BANKS]
        assert not row.rebuilding and row.mask & 0b1010 == 0b1010, f"rebuild {number}: mask {row.mask:08b}"

    # An aborted pass leaves its basket rebuilding
    bench.fix.queue.append(open_pass(aborted, 7))
    bench.fix.queue.append(abort_pass(aborted, 7))
    await bench.drain("aborted rebuild")
    assert bench.dones[-2]["rebuild"] == 1 and bench.dones[-1]["rebuild"] == 0

    # A row initialization with rebuilding clear ends it
    bench.bg.queue.append({"op": BG_INIT, "row": initialized // BANKS, "cash": 77, "bad_critical": 1,
                           "rebuilding": 0})
    await bench.drain("row initialized")

    # An ordinary pass over a rebuilt basket is a plain check again
    bench.fix.queue.append(open_pass(matching, 9))
    values = copy.deepcopy(bench.model.rows[matching // BANKS])
    bench.fix.queue.append(check_pass(matching, 9, values))
    await bench.drain("ordinary check")
    answers = check_answers(bench)
    assert answers[-1] == {"op": FIX_CHECK, "mismatch": 0, "rebuild": 0}, f"ordinary check answered {answers[-1]}"
    await bench.read_all("final read")
    rebuilding = [row for row in range(ROWS) if bench.model.rows[row].rebuilding]
    assert aborted // BANKS in rebuilding and matching // BANKS not in rebuilding
    assert initialized // BANKS not in rebuilding and changed // BANKS not in rebuilding
    log(dut, f"rows still rebuilding: {len(rebuilding)} of {ROWS}")
    bench.running = False


@cocotb.test()
async def test_rebuild_all_under_traffic(dut):
    """After the rebuild pulse a rebuild pass runs among updates of other baskets under resolver backpressure, and
    every evaluation shows its basket rebuilding until the basket's own rebuild."""
    bench = await start(dut, 73)
    rng = bench.rng
    for row in range(ROWS):
        bench.upd.queue.append(random_update(rng, basket_of(row), big=False))
    await bench.drain("rows filled")
    await pulse_rebuild_all(bench)
    bench.eval_ready_rate = 0.7
    target = basket_of(6)
    bench.fix.queue.append(open_pass(target, 4))
    for _ in range(40):
        basket = basket_of(rng.randrange(ROWS))
        mark = marked(4) if basket == target else None
        bench.upd.queue.append(random_update(rng, basket, big=False, mark=mark))
    bench.fix.queue.append(lambda: check_pass(target, 4, copy.deepcopy(bench.model.rows[target // BANKS])))
    for _ in range(20):
        bench.upd.queue.append(random_update(rng, basket_of(rng.randrange(ROWS)), big=False))
    await bench.drain("traffic with a rebuild")
    bench.eval_ready_rate = 1.0
    await bench.read_all("final read")
    assert not bench.model.rows[target // BANKS].rebuilding
    assert sum(row.rebuilding for row in bench.model.rows) == ROWS - 1
    bench.running = False


def basis_update(rng, basket, etf=False, mark=None, epoch=0):
    """An update of a basis walk: the same change on both sides times the weight, or the creation-unit size times the
    new effective prices on the ETF entry. It is committed and changes no freshness."""
    if etf:
        size = rng.randrange(1, 1 << 20)
        ask = rng.randrange(-(1 << 31), 1 << 31)
        bid = rng.randrange(-(1 << 31), ask + 1)
        prod_bid, prod_ask, raw_bid, raw_ask = size * bid, size * ask, bid, ask
    else:
        change = rng.randrange(-(1 << 32), 1 << 32)
        weight = rng.randrange(-(1 << 31), 1 << 31)
        prod_bid = prod_ask = weight * change
        raw_bid = raw_ask = 0
    return {
        "kind": UPD_BASIS,
        "basket": basket,
        "entry": ENTRY_ETF if etf else ENTRY_NORMAL,
        "group": 0,
        "prod_bid": prod_bid,
        "prod_ask": prod_ask,
        "raw_bid": raw_bid,
        "raw_ask": raw_ask,
        "cov": 0,
        "crit": 0,
        "order": {"spec": 0, "slot": 0, "epoch": epoch, "tag": 0},
        "slot_first": 0,
        "mark": mark or unmarked(),
    }


@cocotb.test()
async def test_basis_updates(dut):
    """Basis updates add their products and write the ETF fields like a tick, send one evaluation each and leave
    the slot counts and mask of a basket with open slots as they were."""
    bench = await start(dut, 131)
    rng = bench.rng
    row = 50
    basket = basket_of(row)
    bench.bg.queue.append({"op": BG_INIT, "row": row, "cash": 5 * 10**9, "bad_critical": 0})
    await bench.drain("init")
    for slot in (2, 5):
        for index in range(3):
            update = random_update(rng, basket, spec=True, slot=slot, big=False)
            update["slot_first"] = int(index == 0)
            bench.upd.queue.append(update)
    bench.upd.queue.append(random_update(rng, basket, etf=True))
    await bench.drain("speculative ticks")
    before = bench.model.snapshot(basket)
    assert before.mask == 0b100100 and any(before.counts), "the slots did not reach the basket"
    evaluations = bench.evals
    for index in range(16):
        bench.upd.queue.append(basis_update(rng, basket, etf=index % 4 == 1, epoch=index % 4))
        if index % 5 == 4:
            bench.upd.queue.append(basis_update(rng, basket_of((row + 1) % ROWS)))
    bench.eval_ready_rate = 0.7
    await bench.drain("basis updates")
    bench.eval_ready_rate = 1.0
    assert bench.evals - evaluations == 19, f"{bench.evals - evaluations} evaluations for 19 basis updates"
    after = bench.model.snapshot(basket)
    assert (after.mask, after.counts) == (before.mask, before.counts), "a basis update changed a slot count"
    assert after.raw_bid != before.raw_bid or after.raw_ask != before.raw_ask, "no basis update wrote the ETF"
    bench.bg.queue.append({"op": BG_READ, "row": row})
    await bench.drain("read back")

    # Undo the slots: the basis updates stay in the sums
    for slot in (2, 5):
        undo = random_update(rng, basket, kind=UPD_UNDO, spec=True, slot=slot, big=False)
        undo["slot_first"] = 1
        bench.upd.queue.append(undo)
    await bench.drain("undos")
    await bench.read_all("final read")
    bench.running = False


@cocotb.test()
async def test_basis_in_pass(dut):
    """A marked basis update in an open pass enters the capture row and sets its ETF written flag, so a check with
    the values read before it matches. An unmarked one reaches the row only and the check corrects it."""
    bench = await start(dut, 137)
    rng = bench.rng
    row = 60
    basket = basket_of(row)
    bench.upd.queue.extend(random_update(rng, basket, etf=index == 0) for index in range(4))
    await bench.drain("history")
    for rnd in range(8):
        number = (rnd + 3) % 16
        marked_basis = rnd % 2 == 0
        bench.fix.queue.append(open_pass(basket, number, swap=int(rnd % 4 == 2)))
        await bench.drain(f"round {rnd}: open")
        truth = copy.deepcopy(bench.snapshots[basket])
        mark = marked(number) if marked_basis else None
        bench.upd.queue.append(basis_update(rng, basket, etf=True, mark=mark))
        bench.upd.queue.append(random_update(rng, basket, mark=marked(number), big=False))
        bench.upd.queue.extend(basis_update(rng, basket, mark=mark) for _ in range(2))
        await bench.drain(f"round {rnd}: basis updates in the pass")
        assert bench.model.capture.etf_written == marked_basis
        bench.fix.queue.append(check_pass(basket, number, truth, swap=int(rnd % 4 == 2)))
        bench.bg.queue.append({"op": BG_READ, "row": row})
        await bench.drain(f"round {rnd}: check")
        found = check_answers(bench)[-1]["mismatch"]
        assert found == int(not marked_basis), f"round {rnd}: mismatch {found}, basis marked {marked_basis}"
        log(dut, f"round {rnd}: basis {'marked' if marked_basis else 'unmarked'}, mismatch {found}")
    await bench.read_all("final read")
    bench.running = False


def group_update(rng, basket, group, kind=UPD_TICK, entry=ENTRY_NORMAL, mark=None, big=False, spec=False, slot=0,
                 epoch=0):
    """An update of one group: products for a normal entry, new rates for an FX entry."""
    update = random_update(rng, basket, kind=kind, spec=spec, slot=slot, epoch=epoch, big=big, mark=mark,
                           group=group, entry=entry)
    if entry == ENTRY_FX:
        update["prod_bid"] = update["prod_ask"] = 0
        update["cov"] = 0
        update["raw_bid"] = rng.randrange(50_000_000, 200_000_000)
        update["raw_ask"] = update["raw_bid"] + rng.randrange(100_000)
    if kind == UPD_BASIS:
        update["order"]["spec"] = 0
        update["slot_first"] = 0
    return update


def read_groups(bench, row):
    for group in range(FX_GROUPS):
        bench.bg.queue.append({"op": BG_READ, "row": row, "group": group})


def assert_one_a_cycle(bench, first, count, label):
    taken = bench.upd_cycles[first:]
    assert len(taken) == count, f"{label}: {len(taken)} updates taken, {count} sent"
    assert taken == list(range(taken[0], taken[0] + count)), f"{label}: a cycle went without an update"


@cocotb.test()
async def test_group_merges_back_to_back(dut):
    """Updates of one basket back to back in every group pattern merge in the pipeline, one a cycle."""
    bench = await start(dut, 151)
    rng = bench.rng
    row = 17
    basket = basket_of(row)
    patterns = {
        "same group": lambda index: 3,
        "every group in turn": lambda index: index % FX_GROUPS,
        "two groups alternating": lambda index: (2, 5)[index % 2],
        "group pairs": lambda index: (1, 1, 6, 6)[index % 4],
        "dollar and one foreign group": lambda index: (0, 7, 7)[index % 3],
    }
    for name, pattern in patterns.items():
        for distance in range(1, 5):
            first = len(bench.upd_cycles)
            count = 0
            for index in range(24):
                bench.upd.queue.append(group_update(rng, basket, pattern(index), big=True))
                count += 1
                # Updates of other baskets, some in the same group, put the basket's updates apart
                for other in range(distance - 1):
                    bench.upd.queue.append(group_update(rng, basket_of((row + 1 + other) % ROWS),
                                                        pattern(index), big=True))
                    count += 1
            await bench.drain(f"{name}, distance {distance}")
            assert_one_a_cycle(bench, first, count, f"{name}, distance {distance}")
        stray = [lat for lat in bench.latencies if lat != 3]
        assert not stray, f"{name}: latency with no backpressure must be 3 cycles, saw {sorted(set(stray))}"
    bench.eval_ready_rate = 0.6
    for name, pattern in patterns.items():
        for index in range(32):
            bench.upd.queue.append(group_update(rng, basket, pattern(index), big=True))
        await bench.drain(f"{name} with resolver backpressure")
    bench.eval_ready_rate = 1.0
    read_groups(bench, row)
    await bench.drain("read every group")
    filled = sum(1 for values in bench.model.rows[row].groups if values.bid)
    log(dut, f"{filled} groups of the basket hold values")
    assert filled == FX_GROUPS, "a group was never updated"
    bench.running = False


@cocotb.test()
async def test_fx_rates(dut):
    """FX updates overwrite their group's rates, the newest winning over those in flight, status-only FX updates
    and normal updates leave them, an undo restores the committed rates and a basis walk writes them."""
    bench = await start(dut, 157)
    rng = bench.rng
    row = 33
    basket = basket_of(row)
    for rnd in range(12):
        group = 1 + rnd % (FX_GROUPS - 1)
        # Commit a rate, then a speculative tick and its undo with the committed rates
        committed = group_update(rng, basket, group, kind=UPD_BASIS, entry=ENTRY_FX)
        bench.upd.queue.append(committed)
        bench.upd.queue.append(group_update(rng, basket, group))
        tick = group_update(rng, basket, group, entry=ENTRY_FX, spec=True, slot=rnd % SLOTS)
        bench.upd.queue.append(tick)
        status = group_update(rng, basket, group, kind=UPD_STATUS, entry=ENTRY_FX)
        bench.upd.queue.append(status)
        bench.upd.queue.append(group_update(rng, basket, group, big=True))
        await bench.drain(f"round {rnd}: tick on group {group}")
        values = bench.model.rows[row].groups[group]
        assert (values.rate_bid, values.rate_ask) == (tick["raw_bid"], tick["raw_ask"]), \
            f"round {rnd}: the status-only or normal update changed the rates"
        undo = group_update(rng, basket, group, kind=UPD_UNDO, entry=ENTRY_FX, spec=True, slot=rnd % SLOTS)
        undo["raw_bid"], undo["raw_ask"] = committed["raw_bid"], committed["raw_ask"]
        bench.upd.queue.append(undo)
        await bench.drain(f"round {rnd}: undo on group {group}")
        assert (values.rate_bid, values.rate_ask) == (committed["raw_bid"], committed["raw_ask"])

        # Rates back to back on one group and on neighbours, with normal updates of the group between
        first = len(bench.upd_cycles)
        burst = []
        for index in range(12):
            target = group if index % 3 != 2 else 1 + (group % (FX_GROUPS - 1))
            entry = ENTRY_FX if index % 4 != 3 else ENTRY_NORMAL
            burst.append(group_update(rng, basket, target, entry=entry))
        bench.upd.queue.extend(burst)
        await bench.drain(f"round {rnd}: rate burst")
        assert_one_a_cycle(bench, first, len(burst), f"round {rnd}: rate burst")
        newest = [update for update in burst if update["group"] == group and update["entry"] == ENTRY_FX][-1]
        assert (values.rate_bid, values.rate_ask) == (newest["raw_bid"], newest["raw_ask"]), \
            f"round {rnd}: the newest rates did not win"
        read_groups(bench, row)
        await bench.drain(f"round {rnd}: read back")
    bench.running = False


def truth_with(snapshot, updates):
    """The model row at the open plus the given updates, as a recompute finds it."""
    return unmarked_truth(snapshot, updates)


@cocotb.test()
async def test_check_groups(dut):
    """A check compares every group's values and rates, finds a mismatch in any one of them, corrects it, keeps
    captured values and rates, and sends eight evaluations of kind FIX."""
    bench = await start(dut, 163)
    rng = bench.rng
    row = 44
    basket = basket_of(row)
    for group in range(FX_GROUPS):
        bench.upd.queue.append(group_update(rng, basket, group, big=True))
        if group:
            bench.upd.queue.append(group_update(rng, basket, group, kind=UPD_BASIS, entry=ENTRY_FX))
    await bench.drain("history")
    fields = ("bid", "ask", "rate_bid", "rate_ask")
    for rnd in range(40):
        number = rnd % 16
        bench.fix.queue.append(open_pass(basket, number, swap=int(rnd % 5 == 4)))
        await bench.drain(f"round {rnd}: open")
        snapshot = bench.snapshots[basket]

        # Unmarked changes count in the recompute, marked ones go to the capture row
        missed = [group_update(rng, basket, rng.randrange(FX_GROUPS)) for _ in range(3)]
        missed.append(group_update(rng, basket, 1 + rng.randrange(FX_GROUPS - 1), entry=ENTRY_FX))
        bench.upd.queue.extend(missed)
        captured_group = 1 + rng.randrange(FX_GROUPS - 1)
        marked_fx = rnd % 2 == 0
        caught = [group_update(rng, basket, rng.randrange(FX_GROUPS), mark=marked(number)) for _ in range(4)]
        if marked_fx:
            caught.append(group_update(rng, basket, captured_group, entry=ENTRY_FX, mark=marked(number)))
        bench.upd.queue.extend(caught)
        await bench.drain(f"round {rnd}: updates in the pass")
        truth = truth_with(snapshot, missed)

        # Put one field of one group off by a bit, low or high
        wrong_group = rng.randrange(FX_GROUPS)
        wrong = fields[rnd % len(fields)] if rnd < 32 else None
        if wrong is not None:
            width = ACC_BITS if wrong in ("bid", "ask") else 32
            bit = 0 if rnd % 8 < 4 else width - 1
            setattr(truth.groups[wrong_group], wrong, getattr(truth.groups[wrong_group], wrong) ^ (1 << bit))
        before = bench.evals
        bench.fix.queue.append(check_pass(basket, number, truth, swap=int(rnd % 5 == 4)))
        await bench.drain(f"round {rnd}: check")
        found = check_answers(bench)[-1]["mismatch"]
        # The dollar group keeps no rates, and captured rates stand for the command's
        hidden = wrong in ("rate_bid", "rate_ask") and \
            (wrong_group == 0 or (marked_fx and wrong_group == captured_group))
        expected = int(wrong is not None and not hidden)
        log(dut, f"round {rnd}: {wrong or 'no'} field of group {wrong_group} wrong"
                 f"{', hidden' if hidden else ''}, mismatch {found}")
        assert found == expected, f"round {rnd}: mismatch {found}, expected {expected}"
        assert bench.evals - before == FX_GROUPS, f"round {rnd}: {bench.evals - before} evaluations for a check"
        read_groups(bench, row)
        await bench.drain(f"round {rnd}: read back")
    bench.running = False


@cocotb.test()
async def test_check_among_traffic(dut):
    """Checks with random groups among updates of every group under resolver backpressure, with captures."""
    bench = await start(dut, 167)
    rng = bench.rng
    rows = (50, 51, 52)
    for rnd in range(24):
        row = rng.choice(rows)
        basket = basket_of(row)
        number = rnd % 16
        bench.eval_ready_rate = (1.0, 0.7, 0.4)[rnd % 3]
        bench.fix.queue.append(open_pass(basket, number, swap=rng.randrange(2)))
        for _ in range(12):
            target = basket_of(rng.choice(rows))
            entry = rng.choice((ENTRY_NORMAL, ENTRY_NORMAL, ENTRY_FX, ENTRY_ETF))
            group = 0 if entry == ENTRY_ETF else (1 + rng.randrange(FX_GROUPS - 1) if entry == ENTRY_FX
                                                   else rng.randrange(FX_GROUPS))
            kind = rng.choice((UPD_TICK, UPD_TICK, UPD_UNDO, UPD_STATUS, UPD_BASIS))
            bench.upd.queue.append(group_update(rng, target, group, kind=kind, entry=entry,
                                                mark=rng.choice((None, marked(number))), big=True))
        bench.fix.queue.append(random_check(rng, basket, number, swap=rng.randrange(2)))
        bench.bg.queue.append({"op": BG_READ, "row": row, "group": rng.randrange(FX_GROUPS)})
        await bench.drain(f"round {rnd}: check among traffic")
    bench.eval_ready_rate = 1.0
    for row in rows:
        read_groups(bench, row)
    await bench.drain("read back")
    log(dut, f"{bench.model.captured} updates captured, {len(check_answers(bench))} checks")
    bench.running = False


@cocotb.test()
async def test_host_write_clears_groups(dut):
    """A row write sets the dollar group to the cash, clears every other group and every rate, sends one
    evaluation of the dollar group that refreshes and clears the groups, and answers with the group asked for."""
    bench = await start(dut, 173)
    rng = bench.rng
    rows = (60, 61)
    for rnd in range(16):
        row = rows[rnd % 2]
        basket = basket_of(row)
        for group in range(FX_GROUPS):
            bench.upd.queue.append(group_update(rng, basket, group, big=True))
            if group:
                bench.upd.queue.append(group_update(rng, basket, group, entry=ENTRY_FX))
        await bench.drain(f"round {rnd}: groups filled")
        cash = rng.randrange(-(1 << 63), 1 << 63)
        bench.eval_ready_rate = 1.0 if rnd < 8 else 0.5
        before = bench.evals
        bench.bg.queue.append({"op": BG_INIT, "row": row, "group": rnd % FX_GROUPS, "cash": cash,
                               "bad_critical": rng.randrange(4), "rebuilding": rnd % 3 == 0})
        # Updates right behind the write find the cleared groups
        for index in range(4):
            bench.upd.queue.append(group_update(rng, basket, (rnd + index) % FX_GROUPS))
        await bench.drain(f"round {rnd}: row write answering group {rnd % FX_GROUPS}")
        assert bench.evals - before == 5, f"round {rnd}: {bench.evals - before} evaluations, expected 5"
        bench.eval_ready_rate = 1.0
        read_groups(bench, row)
        await bench.drain(f"round {rnd}: read back")
    bench.running = False


@cocotb.test()
async def test_background_read_groups(dut):
    """Background reads of every group of every basket, alone and against saturated updates."""
    bench = await start(dut, 179)
    rng = bench.rng
    for row in range(ROWS):
        for group in range(FX_GROUPS):
            bench.upd.queue.append(group_update(rng, basket_of(row), group,
                                                entry=ENTRY_FX if group and rng.random() < 0.5 else ENTRY_NORMAL))
    await bench.drain("every group written")
    for row in range(ROWS):
        read_groups(bench, row)
    await bench.drain("every group read")
    for _ in range(1200):
        row = rng.randrange(4)
        bench.upd.queue.append(group_update(rng, basket_of(row), rng.randrange(FX_GROUPS)))
    for index in range(32):
        bench.bg.queue.append({"op": BG_READ, "row": rng.randrange(4), "group": index % FX_GROUPS})
    await bench.drain("reads against saturated updates")
    log(dut, f"background waits: longest {max(bench.bg_waits)} cycles over {len(bench.bg_waits)} requests")
    bench.running = False


@cocotb.test()
async def test_random_groups_one_a_cycle(dut):
    """A random basket and group sequence of every entry kind is taken one update a cycle with latency 3."""
    bench = await start(dut, 181)
    rng = bench.rng
    for phase, width in enumerate((1, 2, 3, 8, 128)):
        rows = rng.sample(range(ROWS), width)
        first = len(bench.upd_cycles)
        start_latency = len(bench.latencies)
        count = 600
        for _ in range(count):
            entry = rng.choice((ENTRY_NORMAL, ENTRY_NORMAL, ENTRY_NORMAL, ENTRY_FX, ENTRY_ETF))
            group = rng.randrange(1, FX_GROUPS) if entry == ENTRY_FX else rng.randrange(FX_GROUPS)
            if rng.random() < 0.5:
                group = rng.choice((0, 1))
            kind = rng.choice((UPD_TICK, UPD_TICK, UPD_UNDO, UPD_STATUS, UPD_BASIS))
            bench.upd.queue.append(group_update(rng, basket_of(rng.choice(rows)), group, kind=kind, entry=entry,
                                                big=True, epoch=rng.randrange(4)))
        await bench.drain(f"phase {phase}: {width} baskets")
        assert_one_a_cycle(bench, first, count, f"phase {phase}")
        stray = [lat for lat in bench.latencies[start_latency:] if lat != 3]
        assert not stray, f"phase {phase}: latency must be 3 cycles, saw {sorted(set(stray))}"
        for row in rows[:4]:
            read_groups(bench, row)
        await bench.drain(f"phase {phase}: read back")
    bench.running = False
