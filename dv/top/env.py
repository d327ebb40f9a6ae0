# Top-level verification environment

import copy
import itertools
import logging
import random
import warnings

import cocotb
from cocotb.triggers import ClockCycles, Event, First, Timer
from cocotb.utils import get_sim_time, get_time_from_sim_steps
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource
from pyuvm import uvm_analysis_port, uvm_component, uvm_driver, uvm_env, uvm_sequence, uvm_sequence_item
from pyuvm import uvm_sequencer, uvm_subscriber

from model import OutputChecker
from regs import Host
from formats import decode_nav
from trig import decode_trigger

PERIOD_PS = 3124
LANES = 4


def cycle_now() -> int:
    return int(get_sim_time("ps")) // PERIOD_PS


class WatchdogExpired(AssertionError):
    pass


class Watchdog:
    """Fails the test when nothing moves for too long or the cycle budget runs out."""

    def __init__(self, limit_cycles, idle_cycles=20000):
        self.limit = limit_cycles
        self.idle = idle_cycles
        self.start = cycle_now()
        self.last_progress = self.start
        self.task = None

    def progress(self):
        self.last_progress = cycle_now()

    def arm(self, dut):
        self.task = cocotb.start_soon(self._run(dut))

    async def _run(self, dut):
        while True:
            await Timer(1024 * PERIOD_PS, "ps")
            now = cycle_now()
            if now - self.start > self.limit:
                raise WatchdogExpired(f"cycle budget of {self.limit} exhausted")
            if now - self.last_progress > self.idle:
                raise WatchdogExpired(f"no progress for {now - self.last_progress} cycles")

    def disarm(self):
        if self.task:
            self.task.cancel()


# Lane traffic
class LaneItem(uvm_sequence_item):
    def __init__(self, lane, wire, idle_after=0, label=""):
        super().__init__(label or f"lane{lane}")
        self.lane = lane
        self.wire = wire
        self.idle_after = idle_after
        self.sent_cycle = None
        self.frame = None
        self.axis_frame = None

    @property
    def start_cycle(self):
        """Cycle in which the first beat was driven; the DUT takes it at the next edge."""
        steps = self.axis_frame.sim_time_start if self.axis_frame else None
        return None if steps is None else int(get_time_from_sim_steps(steps, "ps")) // PERIOD_PS

    def accept_cycle(self, offset):
        """Edge at which the beat holding byte offset is accepted, with tready high throughout."""
        return self.start_cycle + offset // 16 + 1


class LaneSequence(uvm_sequence):
    """Sends a list of frames on their lanes, in order."""

    def __init__(self, name, items):
        super().__init__(name)
        self.items = items

    async def body(self):
        for item in self.items:
            await self.start_item(item)
            await self.finish_item(item)


class LaneDriver(uvm_driver):
    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)
        self.source = None
        self.lane = None
        self.sent = []
        self.in_flight = set()
        self.discard = False
        self.abort = Event()

    def flush(self):
        """Drops every queued frame and completes later items unsent, as a reset of the lane would."""
        self.discard = True
        self.source.clear()
        self.in_flight.clear()
        self.abort.set()

    def resume(self):
        self.discard = False
        self.abort.clear()

    async def run_phase(self):
        while True:
            item = await self.seq_item_port.get_next_item()
            if self.discard:
                self.seq_item_port.item_done()
                continue
            self.ap.write(item)
            wire = item.wire
            tuser = [0] * (len(wire.data) - 1) + [int(wire.mac_error)]
            done = Event()

            def sent(copy, item=item, done=done):
                item.axis_frame = copy
                self.in_flight.discard(id(item))
                done.set()

            frame = AxiStreamFrame(wire.data, tuser=tuser, tx_complete=sent)
            self.in_flight.add(id(item))
            await self.source.send(frame)
            if item.idle_after is not None:
                await First(done.wait(), self.abort.wait())
                item.sent_cycle = cycle_now()
                if item.idle_after:
                    await ClockCycles(cocotb.top.clk, item.idle_after)
            self.sent.append(item)
            self.seq_item_port.item_done()


class LaneAgent(uvm_component):
    def build_phase(self):
        self.sequencer = uvm_sequencer("sequencer", self)
        self.driver = LaneDriver("driver", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)


# Port handles
port_buses = {}


def port_bus(dut, kind, prefix):
    """The handles of one port, looked up once per simulation.

    The lookup searches every name of the top level for each signal, which took a quarter of a second per test.
    Each bus model gets a copy of its own, because a stream sink's data handle is wrapped.
    """
    key = (kind, prefix)
    if key not in port_buses:
        port_buses[key] = kind.from_prefix(dut, prefix)
    return copy.copy(port_buses[key])


# Output streams
class WordPerStep:
    """A stream's data handle, read once per time step.

    The bus model reads the whole data word again for every byte lane of a beat, 32 times for a NAV message. It
    reads the word only right after a clock edge, so one read per time step gives it exactly the same bytes.
    """

    def __init__(self, handle):
        self.handle = handle
        self.step = None
        self.word = None

    def __len__(self):
        return len(self.handle)

    @property
    def value(self):
        step = get_sim_time("step")
        if step != self.step:
            self.word = int(self.handle.value)
            self.step = step
        return self.word


class StreamMonitor(uvm_component):
    """Receives one output stream, optionally with backpressure, and publishes decoded beats."""

    prefix = None

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)
        self.sink = None
        self.count = 0
        self.last_cycle = None

    def attach(self, dut, pause=None):
        self.sink = AxiStreamSink(port_bus(dut, AxiStreamBus, self.prefix), dut.clk, dut.rst_n,
                                  reset_active_level=False)
        self.sink.bus.tdata = WordPerStep(self.sink.bus.tdata)
        self.set_pause(pause)

    def set_pause(self, pause):
        if pause is None:
            self.sink.clear_pause_generator()
            self.sink.pause = False
        else:
            self.sink.set_pause_generator(pause)

    def decode(self, value, cycle):
        raise NotImplementedError

    async def run_phase(self):
        while True:
            frame = await self.sink.recv()
            cycle = int(get_time_from_sim_steps(frame.sim_time_start, "ps")) // PERIOD_PS
            value = int.from_bytes(bytes(frame.tdata), "little")
            self.count += 1
            self.last_cycle = cycle
            self.ap.write(self.decode(value, cycle))


class TriggerMonitor(StreamMonitor):
    prefix = "m_trig"

    def decode(self, value, cycle):
        return decode_trigger(value, cycle)


class NavMonitor(StreamMonitor):
    prefix = "m_nav"

    def decode(self, value, cycle):
        return decode_nav(value, cycle)


# Scoreboard
class FrameSubscriber(uvm_subscriber):
    def write(self, item):
        self.board.frame(item)


class TriggerSubscriber(uvm_subscriber):
    def write(self, message):
        self.board.message(message)


class NavSubscriber(uvm_subscriber):
    def write(self, message):
        self.board.nav(message)


class Scoreboard(uvm_component):
    def build_phase(self):
        self.frames_in = FrameSubscriber("frames_in", self)
        self.triggers_in = TriggerSubscriber("triggers_in", self)
        self.nav_in = NavSubscriber("nav_in", self)
        for sub in (self.frames_in, self.triggers_in, self.nav_in):
            sub.board = self
        self.model = None
        self.checker = None
        self.messages = []
        self.nav_messages = []
        self.errors = []
        self.watchdog = None

    def start(self, model, exact=True):
        self.model = model
        self.checker = OutputChecker(model, exact)

    def frame(self, item):
        item.frame = self.model.frame(item.lane, item.wire.data, item.wire.mac_error)
        item.frame.source = item
        if self.watchdog:
            self.watchdog.progress()

    def message(self, message):
        self.messages.append(message)
        self.checker.message(message.kind, message.tag, message.basket, message.side, message.price,
                             message.cycle)
        if self.watchdog:
            self.watchdog.progress()

    def nav(self, message):
        self.nav_messages.append(message)

    def error(self, text):
        self.errors.append(text)
        self.logger.error(text)


class TopEnv(uvm_env):
    def build_phase(self):
        self.lanes = [LaneAgent(f"lane{lane}", self) for lane in range(LANES)]
        self.triggers = TriggerMonitor("triggers", self)
        self.navs = NavMonitor("navs", self)
        self.board = Scoreboard("board", self)

    def connect_phase(self):
        for agent in self.lanes:
            agent.driver.ap.connect(self.board.frames_in.analysis_export)
        self.triggers.ap.connect(self.board.triggers_in.analysis_export)
        self.navs.ap.connect(self.board.nav_in.analysis_export)

    def end_of_elaboration_phase(self):
        self.attach(cocotb.top)

    def attach(self, dut):
        # Quiet the bus models before they are built, so that each test does not log their settings again
        warnings.filterwarnings("ignore", category=DeprecationWarning)
        for name in [f"s{lane}_axis" for lane in range(LANES)] + ["m_trig", "m_nav", "s_axil"]:
            logging.getLogger(f"cocotb.{dut._name}.{name}").setLevel(logging.WARNING)

        for lane, agent in enumerate(self.lanes):
            bus = port_bus(dut, AxiStreamBus, f"s{lane}_axis")
            agent.driver.source = AxiStreamSource(bus, dut.clk, dut.rst_n, reset_active_level=False)
            agent.driver.lane = lane
        self.triggers.attach(dut)
        self.navs.attach(dut)
        axil = AxiLiteMaster(port_bus(dut, AxiLiteBus, "s_axil"), dut.clk, dut.rst_n, reset_active_level=False)
        self.host = Host(axil, dut)


def backpressure(ready_percent, seed):
    """Pause pattern for a sink: the sink is ready on about ready_percent of cycles."""
    rng = random.Random(seed)
    return (rng.randrange(100) >= ready_percent for _ in itertools.count())


def line_rate_pause(active=5, period=10):
    return itertools.cycle([False] * active + [True] * (period - active))
