# Base test and shared steps of the top-level benches

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, ReadWrite, RisingEdge, Timer
from cocotb.utils import get_sim_time
from pyuvm import uvm_test

from env import TopEnv, Watchdog, LaneItem, LaneSequence, cycle_now, PERIOD_PS, backpressure
from groups import check_groups, check_nav_message, fx_baskets
from model import InavModel
from regs import CTRL_TRIGGER_ENABLE, CTRL_PUBLISH_ENABLE, COUNTERS, IRQ_GAP, IRQ_FRAME_KILL, IRQ_TABLE_DONE

LANES = 4
READY_OUTPUTS = ["s0_axis_tready", "s1_axis_tready", "s2_axis_tready", "s3_axis_tready", "s_axil_awready",
                 "s_axil_wready", "s_axil_arready"]
VALID_OUTPUTS = ["m_trig_tvalid", "m_nav_tvalid", "s_axil_bvalid", "s_axil_rvalid", "irq"]

# The reset check samples each cycle this long before its closing rising edge, after every input has settled
RESET_SAMPLE_MARGIN_PS = 100

# Polls of 256 cycles for a publisher round
NAV_ROUND_POLLS = 64


def bit(handle):
    value = handle.value
    return int(value) if value.is_resolvable else None


class TopTest(uvm_test):
    """Shared bring-up, traffic, quiescence and final checks; each test writes scenario()."""

    cycle_budget = 400_000
    idle_budget = 30_000
    exact = True
    trigger_ready = None           # percent of cycles the trigger sink is ready, None for always
    baskets_to_check = None        # basket numbers read back at the end, None for every planned basket
    nav_check = True
    scrubbing = False
    gap_irq_cleared = False

    def build_phase(self):
        self.env = TopEnv("env", self)

    def end_of_elaboration_phase(self):
        self.dut = cocotb.top

    # Steps
    def say(self, text):
        self.logger.info(f"[cycle {cycle_now()}] {text}")

    async def start_clock(self):
        # Toggle the clock from the simulator interface rather than from a Python task, which took about half of
        # the Python time. Start it in the read-write phase, as the Python clock wrote its first edge, so that the
        # first edge comes after the quiet inputs and rst_n have been written.
        async def start():
            await ReadWrite()
            Clock(self.dut.clk, PERIOD_PS, unit="ps", impl="gpi").start()

        cocotb.start_soon(start())

    async def reset(self, cycles=8):
        dut = self.dut
        dut.rst_n.value = 0
        first = cycle_now()
        samples = []
        watch = cocotb.start_soon(self.watch_reset(samples))
        await ClockCycles(dut.clk, cycles + 3)
        dut.rst_n.value = 1
        watch.cancel()

        # Every cycle with rst_n low, from the first, must have been sampled
        release = cycle_now()
        sampled = [cycle for cycle, _ in samples]
        errors = [] if sampled == list(range(first, release)) else [
            f"reset of cycles {first} to {release - 1} sampled in cycles {sampled}"]
        errors += [f"{name} is {'X' if value is None else value} in cycle {cycle}, expected 0 with rst_n low"
                   for cycle, high in samples for name, value in high]
        assert not errors, f"{len(errors)} reset errors, first: {errors[0]}"
        self.say(f"outputs low in each of the {len(samples)} cycles with rst_n low")

    async def watch_reset(self, samples):
        """Samples rst_n and the ready, valid and irq outputs late in each cycle and keeps (cycle, [(name, value)])
        of those that are not low."""
        dut = self.dut
        handles = [(name, getattr(dut, name)) for name in ["rst_n"] + READY_OUTPUTS + VALID_OUTPUTS]
        while True:
            # Wait for the sample point of this cycle, unless the reset began after it
            wait = PERIOD_PS - RESET_SAMPLE_MARGIN_PS - int(get_sim_time("ps")) % PERIOD_PS
            if wait > 0:
                await Timer(wait, "ps")
            await ReadOnly()
            samples.append((cycle_now(), [(name, value) for name, handle in handles
                                          if (value := bit(handle)) != 0]))
            await RisingEdge(dut.clk)

    def quiet_inputs(self):
        dut = self.dut
        for lane in range(LANES):
            getattr(dut, f"s{lane}_axis_tvalid").value = 0
            getattr(dut, f"s{lane}_axis_tdata").value = 0
            getattr(dut, f"s{lane}_axis_tkeep").value = 0
            getattr(dut, f"s{lane}_axis_tlast").value = 0
            getattr(dut, f"s{lane}_axis_tuser").value = 0
        for name in ("awvalid", "wvalid", "arvalid", "bready", "rready"):
            getattr(dut, f"s_axil_{name}").value = 0
        for name in ("awaddr", "araddr", "wdata", "awprot", "arprot"):
            getattr(dut, f"s_axil_{name}").value = 0
        dut.s_axil_wstrb.value = 0xF
        dut.m_trig_tready.value = 0
        dut.m_nav_tready.value = 0

    async def bring_up(self, universe, trigger_enable=True, scrub=False):
        host = self.env.host
        await host.wait_init()
        self.say("init done")
        await universe.load(host, self.say, scrub=scrub)
        await host.write("LANE_CTRL", 0xF)
        ctrl = CTRL_TRIGGER_ENABLE if trigger_enable else 0
        await host.write("CTRL", ctrl)
        model = InavModel(universe.tables, universe.filters)
        model.trigger_enable = trigger_enable
        model.clock = cycle_now
        model.gap_hold = universe.gap_hold
        self.model = model
        self.env.board.start(model, self.exact)
        self.say(f"bring-up done, {host.table_ops} table commands")

    async def send(self, items, wait=True):
        """Sends frames lane by lane, each lane in its own order; waits until all are on the wire."""
        per_lane = [[item for item in items if item.lane == lane] for lane in range(LANES)]
        tasks = []
        for lane, lane_items in enumerate(per_lane):
            if lane_items:
                sequence = LaneSequence(f"lane{lane}_seq", lane_items)
                tasks.append(cocotb.start_soon(sequence.start(self.env.lanes[lane].sequencer)))
        self.pending.extend(tasks)
        if wait:
            for task in tasks:
                await task
        return tasks

    def flush_lanes(self):
        """Drops what every lane still had to send, as a reset of the lanes does."""
        for agent in self.env.lanes:
            agent.driver.flush()

    async def resume_lanes(self, tasks=()):
        """Waits for the send tasks, which end unsent once the lanes are flushed, and lets the lanes send again."""
        for task in list(tasks) + self.pending:
            await task
        self.pending.clear()
        for agent in self.env.lanes:
            agent.driver.resume()

    def item(self, lane, wire, idle_after=0):
        return LaneItem(lane, wire, idle_after)

    async def quiesce(self, quiet_cycles=3000):
        """Waits for every lane to go idle and the trigger stream to stay silent."""
        board = self.env.board
        for task in self.pending:
            if not task.done():
                await task
        self.pending.clear()
        drivers = [agent.driver for agent in self.env.lanes]
        waiting = None
        while True:
            left = sum(len(d.in_flight) for d in drivers)
            if left == 0 and all(d.source.idle() for d in drivers):
                break
            if left != waiting:
                self.watchdog.progress()
                waiting = left
            await ClockCycles(self.dut.clk, 64)
        while True:
            before = len(board.messages)
            await ClockCycles(self.dut.clk, quiet_cycles)
            if len(board.messages) == before:
                break
            self.watchdog.progress()
        self.model.settle()

    async def wait_gap_inhibit(self):
        """Drains the block, then waits until no declared gap can still hold the trigger inhibit."""
        await self.quiesce()
        end = self.model.inhibit.released_by()
        if end is None:
            return
        self.say(f"waiting for the scanners' sweep after the gaps, until cycle {end}")
        while cycle_now() < end:
            await ClockCycles(self.dut.clk, min(1000, end - cycle_now()))
            self.watchdog.progress()

    async def check_outputs(self):
        errors = self.env.board.checker.finish()
        for error in errors:
            self.logger.error(error)
        messages = self.env.board.messages
        kinds = [sum(1 for m in messages if m.kind == k) for k in range(3)]
        self.say(f"stream: {kinds[0]} triggers, {kinds[1]} commits, {kinds[2]} kills")
        return errors, kinds

    async def check_counters(self, kinds):
        host = self.env.host
        values = await host.read_counters()
        model = self.model.counters
        errors = []

        def compare(label, got, low, high):
            if not low <= got <= high:
                errors.append(f"counter {label}: {got}, expected {low if low == high else (low, high)}")

        base, stride, count, names = COUNTERS["parse"]
        for lane in range(LANES):
            for name in names:
                low, high = model.bounds(("parse", lane, name))
                compare(f"parse{lane}.{name}", values[("parse", lane, name)], low, high)
        for venue in range(2):
            for name in COUNTERS["track"][3]:
                got = values[("track", 2 * venue, name)] + values[("track", 2 * venue + 1, name)]
                low, high = model.bounds(("track", venue, name))
                compare(f"track venue{venue}.{name}", got, low, high)
        for index in range(4):
            for name in COUNTERS["slice"][3]:
                # Lost records are counted by the ECC benches against their own tally
                if name == "ECC_DROP":
                    continue
                low, high = model.bounds(("slice", index, name))
                if name == "UNDO":
                    high = max(high, low) + 10 ** 9 if not self.exact else high
                compare(f"slice{index}.{name}", values[("slice", index, name)], low, high)
        for position, name in enumerate(["TRIGGER", "COMMIT", "KILL"]):
            compare(f"out.{name}", values[("out", 0, name)], kinds[position], kinds[position])
        compare("out.BLOCKED", values[("out", 0, "BLOCKED")], 0, 10 ** 9)
        for name in COUNTERS["scrub"][3]:
            if not self.scrubbing:
                compare(f"scrub.{name}", values[("scrub", 0, name)], 0, 0)
        for error in errors:
            self.logger.error(error)
        self.say(f"counters checked: {len(values)} read, {len(errors)} wrong")
        return errors

    async def check_baskets(self, numbers=None):
        host = self.env.host
        numbers = sorted(self.universe.baskets) if numbers is None else numbers
        errors = []
        for number in numbers:
            expected = self.model.tables.expected_basket(number)
            got, extra = await host.read_basket(number)
            for name, value in expected.items():
                if got[name] != value:
                    errors.append(f"basket {number} {name}: {got[name]:#x}, expected {value:#x}")
            if extra["slot_mask"]:
                errors.append(f"basket {number}: slot mask {extra['slot_mask']:#04x} at quiescence")
            self.watchdog.progress()
        for error in errors[:40]:
            self.logger.error(error)
        self.say(f"baskets checked: {len(numbers)}, {len(errors)} field mismatches")
        return errors

    async def check_interrupts(self):
        status = await self.env.host.read("IRQ_STATUS")
        gaps = sum(self.model.counters.low.get(("track", venue, "GAP"), 0) for venue in range(2))
        killed = any(f.verdict == "kill" for f in self.model.numbered_frames())
        errors = []
        if bool(status & IRQ_GAP) != bool(gaps) and not self.gap_irq_cleared:
            errors.append(f"IRQ_STATUS {status:#x} disagrees with {gaps} gaps")
        if killed and not status & IRQ_FRAME_KILL:
            errors.append(f"IRQ_STATUS {status:#x} has no frame kill after killed frames")
        if not status & IRQ_TABLE_DONE:
            errors.append(f"IRQ_STATUS {status:#x} has no table-done after table commands")
        self.say(f"IRQ_STATUS {status:#x}")
        return errors

    async def check_nav_stream(self):
        """Publishes every basket once at quiescence and compares the messages with the model."""
        host, board = self.env.host, self.env.board
        numbers = sorted(self.universe.baskets) if self.baskets_to_check is None else self.baskets_to_check
        start = len(board.nav_messages)
        ctrl = await host.read("CTRL")
        await host.write("CTRL", ctrl | CTRL_PUBLISH_ENABLE)
        for _ in range(NAV_ROUND_POLLS):
            seen = {m.basket for m in board.nav_messages[start:]}
            if all(number in seen for number in numbers):
                break
            await ClockCycles(self.dut.clk, 256)
        await host.write("CTRL", ctrl)
        latest = {m.basket: m for m in board.nav_messages[start:]}
        foreign = set(fx_baskets(self.universe))
        errors = []
        for number in numbers:
            message = latest.get(number)
            if message is None:
                errors.append(f"no NAV message for basket {number}")
                continue
            if number in foreign:
                errors += check_nav_message(message, self.model, number)
                continue
            expected = self.model.tables.expected_basket(number)
            flags = 1 if expected["bad_critical"] == 0 else 0
            v_bid, v_ask = self.model.tables.expected_values(number)
            got = (message.v_bid, message.v_ask, message.coverage, message.flags)
            want = (v_bid, v_ask, expected["coverage"], flags)
            if got != want:
                errors.append(f"NAV message of basket {number}: {got}, expected {want}")
        self.say(f"NAV stream checked for {len(numbers)} baskets, {len(errors)} wrong")
        return errors

    async def check_fx_groups(self, numbers=None):
        """Every group of the baskets with foreign groups or FX entries (of numbers, default all checked ones)
        against the model's running state. Dollar-only baskets are left to check_baskets."""
        foreign = fx_baskets(self.universe)
        chosen = self.baskets_to_check if numbers is None else numbers
        if chosen is not None:
            foreign = [number for number in foreign if number in set(chosen)]
        if not foreign:
            return []
        errors = await check_groups(self.env.host, self.model, foreign, self.say)
        for error in errors[:40]:
            self.logger.error(error)
        return errors

    async def final_checks(self):
        errors, kinds = await self.check_outputs()
        errors += await self.check_counters(kinds)
        errors += await self.check_baskets(self.baskets_to_check)
        errors += await self.check_fx_groups()
        errors += await self.check_interrupts()
        if self.nav_check:
            errors += await self.check_nav_stream()
        errors += self.env.board.errors
        return errors

    # Test body
    async def before_reset(self):
        pass

    async def scenario(self):
        raise NotImplementedError

    async def run_phase(self):
        self.raise_objection()
        self.dut = cocotb.top
        self.pending = []
        self.watchdog = Watchdog(self.cycle_budget, self.idle_budget)
        self.env.board.watchdog = self.watchdog
        self.env.host.on_progress = self.watchdog.progress
        self.quiet_inputs()
        await self.start_clock()
        if self.trigger_ready is not None:
            self.env.triggers.set_pause(backpressure(self.trigger_ready, 7))
        self.watchdog.arm(self.dut)
        try:
            await self.before_reset()
            await self.reset()
            self.say(f"test {type(self).__name__} starts")
            await self.scenario()
            errors = await self.final_checks()
            assert not errors, f"{len(errors)} errors, first: {errors[0]}"
            self.say("passed")
        finally:
            self.watchdog.disarm()
            self.drop_objection()
