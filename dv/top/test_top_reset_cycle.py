# Top-level tests of the ports while rst_n is low

import itertools

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

from bench import READY_OUTPUTS, VALID_OUTPUTS, TopTest, bit
from env import backpressure, cycle_now
from formats import ID_VALUE
from host_port import OKAY
from regs import CTRL_PUBLISH_ENABLE, CTRL_TRIGGER_ENABLE, IRQ_TABLE_DONE, REGISTERS
from scenario import Universe
from steps import P, Steps, pair
from traffic import RandomTraffic

HANDSHAKE_OUTPUTS = READY_OUTPUTS + VALID_OUTPUTS
LANE_READIES = [name for name in READY_OUTPUTS if name.endswith("axis_tready")]
HOST_VALIDS = ("awvalid", "wvalid", "arvalid")

# rst_n and the host's pins are driven just after a falling edge, once the bus models have reacted to the edge of
# rst_n, and every output is sampled later in the same cycle, so that an output that follows rst_n without a clock
# edge is seen in the cycle in which rst_n falls.
DRIVE_DELAY_PS = 10
SAMPLE_DELAY_PS = 200

# Cycles after the release of reset within which the held host transfers must have been answered
ANSWER_LIMIT = 16
OUTPUT_LIMIT = 2000

assert ID_VALUE == 0x534E4704, f"ID value {ID_VALUE:#x} differs from the register map's 0x534E4704"


def shown(value):
    return "X" if value is None else str(value)


class ResetWatch:
    """Samples every ready and valid output of the top late in each cycle and keeps those not low while rst_n is
    low."""

    def __init__(self, dut, log):
        self.dut = dut
        self.log = log
        self.handles = {name: getattr(dut, name) for name in HANDSHAKE_OUTPUTS}
        self.reset_cycles = []
        self.high = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await FallingEdge(self.dut.clk)
            await Timer(SAMPLE_DELAY_PS, "ps")
            await ReadOnly()
            if bit(self.dut.rst_n) == 1:
                continue
            cycle = cycle_now()
            self.reset_cycles.append(cycle)
            for name, handle in self.handles.items():
                value = bit(handle)
                if value != 0:
                    self.high.append((cycle, name, value))
                    self.log.error(f"[cycle {cycle}] {name} is {shown(value)} with rst_n low")

    def stop(self):
        self.task.cancel()

    def check(self, first, edges):
        """Errors of the reset that began in cycle first and held rst_n low for edges rising edges."""
        errors = []
        wanted = list(range(first, first + edges))
        seen = [cycle for cycle in self.reset_cycles if first <= cycle < first + edges]
        if seen != wanted:
            errors.append(f"reset from cycle {first}: sampled with rst_n low in cycles {seen}, expected {wanted}")
        for cycle, name, value in self.high:
            if first <= cycle < first + edges:
                errors.append(f"{name} is {shown(value)} in cycle {cycle}, cycle {cycle - first + 1} of the reset")
        return errors


class ResetCycleTest(TopTest):
    """Takes resets of its own between falling edges and checks every ready and valid output while rst_n is low."""

    nav_check = False

    async def before_reset(self):
        self.errors = []

    async def start_watch(self):
        self.watch = ResetWatch(self.dut, self.logger)

    async def fall(self, offer=None):
        """Takes rst_n low in the next cycle and drives that cycle's inputs through offer(). Returns the cycle.

        The outputs that are high in that cycle before rst_n falls are kept in self.before, and the lanes that offer
        a beat in self.offered. The lane bus models drop tvalid as soon as rst_n falls.
        """
        dut = self.dut
        await FallingEdge(dut.clk)
        self.before = [name for name in HANDSHAKE_OUTPUTS if bit(getattr(dut, name)) == 1]
        self.offered = [lane for lane in range(4) if bit(getattr(dut, f"s{lane}_axis_tvalid")) == 1]
        dut.rst_n.value = 0
        await Timer(DRIVE_DELAY_PS, "ps")
        if offer:
            offer()
        cycle = cycle_now()
        self.say(f"rst_n low from cycle {cycle}")
        return cycle

    async def release(self, first, edges):
        """Holds rst_n low until edges rising edges have seen it and returns the first cycle after the reset."""
        dut = self.dut
        while cycle_now() < first + edges:
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await Timer(DRIVE_DELAY_PS, "ps")
        cycle = cycle_now()
        assert cycle == first + edges, f"reset released in cycle {cycle}, expected {first + edges}"
        self.say(f"rst_n high from cycle {cycle}")
        return cycle

    def check_reset(self, first, edges, needed=()):
        """Checks the reset's cycles and that the outputs the case needs were high until rst_n fell."""
        errors = self.watch.check(first, edges)
        self.say(f"reset of cycles {first} to {first + edges - 1}: high until rst_n fell {self.before}, "
                 f"{len(errors)} errors")
        missing = [name for name in needed if name not in self.before]
        if missing:
            errors.append(f"{', '.join(missing)} not high when rst_n fell, so the case was not set up")
        self.errors += errors

    def hold_responses(self, held):
        axil = self.env.host.axil
        axil.write_if.b_channel.pause = held
        axil.read_if.r_channel.pause = held

    def drop_responses(self):
        axil = self.env.host.axil
        axil.write_if.b_channel.clear()
        axil.read_if.r_channel.clear()

    async def wait_high(self, names, limit=OUTPUT_LIMIT):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if all(bit(getattr(self.dut, name)) == 1 for name in names):
                return True
        self.errors.append(f"{', '.join(names)} not all high within {limit} cycles")
        return False

    async def final_checks(self):
        self.watch.stop()
        for error in self.errors:
            self.logger.error(error)
        return self.errors


@pyuvm.test()
class HostTransferResetCycleTest(ResetCycleTest):
    """A write and a read offered in the cycle in which rst_n falls wait out the reset and complete after it."""

    edges = 2

    def readies(self):
        return tuple(bit(getattr(self.dut, f"s_axil_{name}")) for name in ("awready", "wready", "arready"))

    def offer(self):
        dut = self.dut
        dut.s_axil_awaddr.value = REGISTERS["GAP_HOLD"]
        dut.s_axil_awprot.value = 0
        dut.s_axil_wdata.value = 0x1234
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_araddr.value = REGISTERS["ID"]
        dut.s_axil_arprot.value = 0
        for name in HOST_VALIDS + ("bready", "rready"):
            getattr(dut, f"s_axil_{name}").value = 1

    async def transfers(self, release):
        """Plays the host, which is not reset with the block, until both responses are in or the limit passes.

        It starts in the cycle in which rst_n falls, just after the drive. Each handshake is decided from the late
        sample of its cycle and the valid dropped after the edge.
        """
        dut = self.dut
        waiting = set(HOST_VALIDS)
        taken = {}
        answers = {}
        await Timer(SAMPLE_DELAY_PS - DRIVE_DELAY_PS, "ps")
        while True:
            await ReadOnly()
            cycle = cycle_now()
            low = bit(dut.rst_n) != 1
            now = [name for name in waiting
                   if bit(getattr(dut, f"s_axil_{name[:-5]}ready")) == 1]
            for name in now:
                taken[name[:-5]] = (cycle, low)
            if "b" not in answers and bit(dut.s_axil_bvalid) == 1:
                answers["b"] = (cycle, bit(dut.s_axil_bresp))
            if "r" not in answers and bit(dut.s_axil_rvalid) == 1:
                answers["r"] = (cycle, bit(dut.s_axil_rdata), bit(dut.s_axil_rresp))
            await RisingEdge(dut.clk)
            for name in now:
                getattr(dut, f"s_axil_{name}").value = 0
                waiting.discard(name)
            if cycle_now() >= release + ANSWER_LIMIT or not waiting and len(answers) == 2:
                break
            await FallingEdge(dut.clk)
            await Timer(SAMPLE_DELAY_PS, "ps")
        for name in waiting:
            getattr(dut, f"s_axil_{name}").value = 0
        return taken, answers

    async def scenario(self):
        dut, host = self.dut, self.env.host
        await self.start_watch()
        await ClockCycles(dut.clk, 4)
        await ReadOnly()
        assert self.readies() == (1, 1, 1), f"host port not idle before the reset: readies {self.readies()}"

        first = await self.fall(self.offer)
        task = cocotb.start_soon(self.transfers(first + self.edges))
        release = await self.release(first, self.edges)
        taken, answers = await task
        self.check_reset(first, self.edges, ["s_axil_awready", "s_axil_wready", "s_axil_arready"])

        # Handshakes no earlier than the second cycle after the reset
        self.say(f"handshakes {taken}, responses {answers}")
        for channel in ("aw", "w", "ar"):
            if channel not in taken:
                self.errors.append(f"{channel} handshake never took place")
                continue
            cycle, low = taken[channel]
            if low:
                self.errors.append(f"{channel} handshake in cycle {cycle} with rst_n low")
            elif cycle < release + 1:
                self.errors.append(f"{channel} handshake in cycle {cycle}, the first cycle after the reset")
        if "b" not in answers:
            self.errors.append(f"no write response within {ANSWER_LIMIT} cycles of the reset")
        elif answers["b"][1] != OKAY:
            self.errors.append(f"write of GAP_HOLD answered {answers['b'][1]}, expected OKAY")
        if "r" not in answers:
            self.errors.append(f"no read data within {ANSWER_LIMIT} cycles of the reset")
        elif answers["r"][1:] != (ID_VALUE, OKAY):
            self.errors.append(f"read of ID gave {shown(answers['r'][1])} response {shown(answers['r'][2])}, "
                               f"expected {ID_VALUE:#x} OKAY")

        # Register contents through the bus model
        await ClockCycles(dut.clk, 2)
        self.drop_responses()
        value = await host.read("GAP_HOLD")
        self.say(f"GAP_HOLD reads {value:#x}")
        if value != 0x1234:
            self.errors.append(f"GAP_HOLD reads {value:#x} after the reset, expected 0x1234")


@pyuvm.test()
class HostResponseResetCycleTest(ResetCycleTest):
    """A write response and read data that the host has not taken are dropped in the cycle in which rst_n falls."""

    edges = 2

    async def scenario(self):
        dut, host = self.dut, self.env.host
        await self.start_watch()
        await ClockCycles(dut.clk, 4)

        # Leave a write and a read unanswered
        self.hold_responses(True)
        host.axil.init_write(REGISTERS["GAP_HOLD"], (0x55).to_bytes(4, "little"))
        host.axil.init_read(REGISTERS["ID"], 4)
        await self.wait_high(["s_axil_bvalid", "s_axil_rvalid"], limit=32)

        first = await self.fall()
        await self.release(first, self.edges)
        self.check_reset(first, self.edges, ["s_axil_bvalid", "s_axil_rvalid"])

        # The block answers again after the reset
        self.hold_responses(False)
        await ClockCycles(dut.clk, 2)
        self.drop_responses()
        value = await host.read("GAP_HOLD")
        if value != 64:
            self.errors.append(f"GAP_HOLD reads {value} after the reset, expected its reset value 64")


@pyuvm.test()
class StreamResetCycleTest(ResetCycleTest, Steps):
    """A trigger and a NAV message held by backpressure, and a pending interrupt, drop when rst_n falls."""

    edges = 2

    async def scenario(self):
        dut, host = self.dut, self.env.host
        u = self.universe = Universe(seed=3)
        pair(u, 0, weight=10, cu=10, coverage=10)
        await self.bring_up(u)
        nav_built = bool(await host.read("BUILD") & 1)

        # Hold both streams and enable the table-done interrupt
        self.env.triggers.set_pause(itertools.repeat(True))
        self.env.navs.set_pause(itertools.repeat(True))
        await host.write("IRQ_ENABLE", IRQ_TABLE_DONE)
        await host.write("CTRL", CTRL_TRIGGER_ENABLE | CTRL_PUBLISH_ENABLE)
        await self.frame([u.quote("E", P - 100, P + 50)])
        await self.frame([u.quote("L", P + 200, P + 300)])
        waiting = ["m_trig_tvalid", "irq"] + (["m_nav_tvalid"] if nav_built else [])
        await self.wait_high(waiting)
        await self.start_watch()

        first = await self.fall()
        await self.release(first, self.edges)
        self.check_reset(first, self.edges, waiting)

        # Both streams stay idle through the init sweep
        self.env.triggers.set_pause(None)
        self.env.navs.set_pause(None)
        await host.wait_init()
        for name in ("m_trig_tvalid", "m_nav_tvalid", "irq"):
            if bit(getattr(dut, name)) != 0:
                self.errors.append(f"{name} is {bit(getattr(dut, name))} at the end of the init sweep")


@pyuvm.test()
class TrafficResetCycleTest(ResetCycleTest):
    """A reset taken while frames arrive on the lanes, both streams are held and the host port holds a write response
    and read data."""

    edges = 3
    cycle_budget = 300_000

    async def scenario(self):
        dut, host = self.dut, self.env.host
        traffic = RandomTraffic(self, 307, legs_per_channel=2, baskets=8)
        self.universe = traffic.universe
        await self.bring_up(self.universe)
        nav_built = bool(await host.read("BUILD") & 1)
        await host.write("IRQ_ENABLE", 0xFF)
        await host.write("CTRL", CTRL_TRIGGER_ENABLE | CTRL_PUBLISH_ENABLE)
        self.env.triggers.set_pause(backpressure(50, 17))
        self.env.navs.set_pause(backpressure(50, 19))
        await traffic.open()
        tasks = await traffic.run(60, wait=False)
        await ClockCycles(dut.clk, 100)

        # Hold both streams, and leave a write and a read unanswered
        self.env.triggers.set_pause(itertools.repeat(True))
        self.env.navs.set_pause(itertools.repeat(True))
        self.hold_responses(True)
        host.axil.init_write(REGISTERS["GAP_HOLD"], (0x77).to_bytes(4, "little"))
        host.axil.init_read(REGISTERS["STATUS"], 4)
        waiting = ["s_axil_bvalid", "s_axil_rvalid", "irq", "m_trig_tvalid"] + (["m_nav_tvalid"] if nav_built else [])
        await self.wait_high(waiting)
        await self.start_watch()

        # Fall in a cycle in which a lane offers a beat
        for _ in range(OUTPUT_LIMIT):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if any(bit(getattr(dut, f"s{lane}_axis_tvalid")) == 1 for lane in range(4)):
                break
        first = await self.fall()
        if not self.offered or all(task.done() for task in tasks):
            self.errors.append("no frame on the lanes when rst_n fell, so the reset was not taken in mid-traffic")
        self.flush_lanes()
        await self.resume_lanes(tasks)
        edges = max(self.edges, cycle_now() - first + 1)
        await self.release(first, edges)
        self.check_reset(first, edges, LANE_READIES + waiting)
        self.say(f"lanes offering a beat when rst_n fell: {self.offered}, publisher built {nav_built}")

        # The block comes up again
        self.hold_responses(False)
        self.env.triggers.set_pause(None)
        self.env.navs.set_pause(None)
        await ClockCycles(dut.clk, 2)
        self.drop_responses()
        await host.wait_init()
        value = await host.read("ID")
        if value != ID_VALUE:
            self.errors.append(f"ID reads {value:#x} after the reset, expected {ID_VALUE:#x}")
