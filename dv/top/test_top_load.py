# Top-level tests, hot leg, line rate, random traffic, reset and swap under load

import random

import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

from bench import TopTest, bit
from env import cycle_now, line_rate_pause
from regs import REGISTERS, STATUS_INIT_DONE, CTRL_TRIGGER_ENABLE, CTRL_SWAP_START, STATUS_SWAP_ACTIVE, counter_address
from scenario import Universe
from steps import P, Steps
from traffic import RandomTraffic, line_rate_universe, line_rate_traffic, hot_leg_universe
from wire import runt


@pyuvm.test()
class HotLegTest(TopTest, Steps):
    """A leg on all 1,024 baskets, with the first and last basket on its list firing."""

    cycle_budget = 600_000

    async def scenario(self):
        u = self.universe = hot_leg_universe(Universe(seed=23), firing=(0, 1023))
        await self.bring_up(u)
        self.settle_cycles = 1500
        await self.frame([u.quote("E", P - 200, P + 50)])
        await self.frame([u.quote("H", P, P + 100)])
        items = await self.frame([u.quote("H", P + 200, P + 300)])
        accept = items[0].accept_cycle(items[0].wire.last_price_offsets()[0])
        fired = {m.basket: m.cycle for m in self.triggers() if m.tag == items[0].frame.tag}
        assert 0 in fired and 1023 in fired, f"triggers seen for {sorted(fired)}"
        span = fired[1023] - fired[0] + 1
        self.say(f"MEASURED hot leg: first basket {fired[0] - accept} cycles after the tick, last basket "
                 f"{fired[1023] - accept}, updates span {span} cycles (target 560)")
        assert span <= 560, f"hot-leg updates took {span} cycles"
        self.baskets_to_check = [0, 1, 2, 511, 512, 1022, 1023]


@pyuvm.test()
class LineRateTest(TopTest, Steps):
    """One-record frames at line rate on all four lanes with fan-out eight."""

    cycle_budget = 400_000
    frames_per_lane = 400

    async def scenario(self):
        u = self.universe = line_rate_universe(Universe(seed=25))
        await self.bring_up(u)
        for lane in range(4):
            self.env.lanes[lane].driver.source.set_pause_generator(line_rate_pause())
        items = line_rate_traffic(u, self, self.frames_per_lane, random.Random(25))
        await self.send(items, wait=False)
        await self.quiesce()
        starts = [item.start_cycle for item in items if item.lane == 0]
        period = (starts[-1] - starts[0]) / (len(starts) - 1)
        overflow = sum([await self.env.host.read(counter_address("parse", lane, "KILL_OVERFLOW"))
                        for lane in range(4)])
        self.say(f"MEASURED line rate: {self.frames_per_lane} frames per lane, one every {period:.1f} cycles, "
                 f"{overflow} killed for overflow (target 0 at one every 10.0)")
        assert period <= 10.05, f"frames were sent every {period:.2f} cycles, not at line rate"
        assert overflow == 0


@pyuvm.test()
class RandomTrafficTest(TopTest, Steps):
    """Random frames on both venues with errors on either copy and a stalling trigger stream."""

    exact = False
    trigger_ready = 60
    seed = 101
    events = 160
    gaps = False

    async def scenario(self):
        traffic = RandomTraffic(self, self.seed, gaps=self.gaps)
        self.universe = traffic.universe
        await self.bring_up(self.universe)
        await traffic.open()
        await traffic.run(self.events)
        await self.quiesce()
        rng = random.Random(self.seed * 100)
        if await traffic.after_gaps(rng):
            await traffic.probe("probe after the gaps", rng)


@pyuvm.test()
class ResetMidTrafficTest(TopTest, Steps):
    """Reset in the middle of traffic, then an access on every port in the first cycle after it."""

    exact = False
    cycle_budget = 500_000

    async def scenario(self):
        traffic = RandomTraffic(self, 303)
        self.universe = traffic.universe
        await self.bring_up(self.universe)
        await traffic.open()
        tasks = await traffic.run(80, wait=False)
        await ClockCycles(self.dut.clk, 300)

        dut = self.dut
        self.say("reset in mid-traffic")
        dut.rst_n.value = 0
        self.flush_lanes()
        await self.resume_lanes(tasks)
        await ClockCycles(dut.clk, 2)
        await ReadOnly()
        for name in ("s0_axis_tready", "s1_axis_tready", "s2_axis_tready", "s3_axis_tready", "s_axil_awready",
                     "s_axil_wready", "s_axil_arready", "m_trig_tvalid", "m_nav_tvalid", "s_axil_bvalid",
                     "s_axil_rvalid", "irq"):
            assert bit(getattr(dut, name)) == 0, f"{name} not low in reset"
        await ClockCycles(dut.clk, 4)

        # Release reset between edges, after the bus models have handled it, so that every port
        # sees a request at the first edge with reset deasserted
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await Timer(10, "ps")
        await self.first_cycle_access()

        # A reset kills every provisional trigger without a verdict, so only open tags are forgiven
        before = [e for e in self.env.board.checker.finish() if "never got a verdict" not in e]
        self.env.board.errors.extend(f"before reset: {e}" for e in before)
        self.env.board.messages.clear()

        traffic = RandomTraffic(self, 304)
        self.universe = traffic.universe
        await self.bring_up(self.universe)
        await traffic.open()
        await traffic.run(60)
        await self.quiesce()

    async def first_cycle_access(self):
        dut = self.dut
        # A one-beat runt on every lane, held until the lane takes it
        for lane in range(4):
            getattr(dut, f"s{lane}_axis_tdata").value = 0x0800_0000_0000
            getattr(dut, f"s{lane}_axis_tkeep").value = 0xFFFF
            getattr(dut, f"s{lane}_axis_tlast").value = 1
            getattr(dut, f"s{lane}_axis_tuser").value = 0
            getattr(dut, f"s{lane}_axis_tvalid").value = 1
        dut.s_axil_awaddr.value = REGISTERS["GAP_HOLD"]
        dut.s_axil_wdata.value = 123
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_awvalid.value = 1
        dut.s_axil_wvalid.value = 1
        dut.s_axil_araddr.value = REGISTERS["STATUS"]
        dut.s_axil_arvalid.value = 1
        dut.s_axil_bready.value = 1
        dut.s_axil_rready.value = 1
        dut.m_trig_tready.value = 1
        dut.m_nav_tready.value = 1
        write_done = read_done = False
        read_value = None
        for cycle in range(32):
            await RisingEdge(dut.clk)
            for lane in range(4):
                assert bit(getattr(dut, f"s{lane}_axis_tready")) == 0, f"lane {lane} took a beat during init"
            if bit(dut.s_axil_awready) and bit(dut.s_axil_wready):
                dut.s_axil_awvalid.value = 0
                dut.s_axil_wvalid.value = 0
            if bit(dut.s_axil_arready) and dut.s_axil_arvalid.value:
                dut.s_axil_arvalid.value = 0
            if bit(dut.s_axil_bvalid):
                write_done = True
            if bit(dut.s_axil_rvalid):
                read_done = True
                read_value = int(dut.s_axil_rdata.value)
            assert not bit(dut.m_trig_tvalid) and not bit(dut.m_nav_tvalid), "output stream valid during init"
        for name in ("awvalid", "wvalid", "arvalid", "bready", "rready"):
            getattr(dut, f"s_axil_{name}").value = 0
        waiting = set(range(4))
        ready = [getattr(dut, f"s{lane}_axis_tready") for lane in range(4)]
        valid = [getattr(dut, f"s{lane}_axis_tvalid") for lane in range(4)]
        for _ in range(20000):
            await RisingEdge(dut.clk)
            for lane in list(waiting):
                if bit(ready[lane]):
                    valid[lane].value = 0
                    waiting.discard(lane)
            if not waiting:
                break
        assert not waiting, f"lanes {sorted(waiting)} never took the beat after init"

        # Drop the responses that the bus model's own channel monitors picked up meanwhile
        axil = self.env.host.axil
        axil.write_if.b_channel.clear()
        axil.read_if.r_channel.clear()
        self.say(f"first-cycle access: write done {write_done}, read done {read_done}, STATUS {read_value}")
        assert write_done and read_done, "the register block must answer from the first cycle after reset"
        assert read_value is not None and not read_value & STATUS_INIT_DONE
        got = await self.env.host.read("GAP_HOLD")
        assert got == 123, f"GAP_HOLD reads {got} after the first-cycle write"
        runts = [await self.env.host.read(counter_address("parse", lane, "DROP_RUNT")) for lane in range(4)]
        assert runts == [1] * 4, f"the held runts counted {runts}"
        await self.env.host.write("COUNTER_CLEAR", 1)


@pyuvm.test()
class WeightSwapMidBurstTest(TopTest, Steps):
    """The end-of-day weight swap starts in the middle of a burst of ticks."""

    exact = False
    scrubbing = True
    cycle_budget = 600_000

    async def scenario(self):
        traffic = RandomTraffic(self, 405, shadow=True)
        self.universe = traffic.universe
        await self.bring_up(self.universe, scrub=True)
        await traffic.open()
        tasks = await traffic.run(60, wait=False)
        await ClockCycles(self.dut.clk, 200)
        self.say("swap starts")

        # The model keeps weight set 0 until the swap is over, so later triggers get only the exact rules
        self.env.board.checker.judge_before = cycle_now()
        await self.env.host.write("CTRL", CTRL_TRIGGER_ENABLE | CTRL_SWAP_START)
        for task in tasks:
            await task
        for _ in range(200):
            if not await self.env.host.read("STATUS") & STATUS_SWAP_ACTIVE:
                break
            await ClockCycles(self.dut.clk, 500)
            self.watchdog.progress()
        assert not await self.env.host.read("STATUS") & STATUS_SWAP_ACTIVE, "swap did not finish"
        await self.quiesce()
        traffic.swap_done()
        swaps = await self.env.host.read(counter_address("scrub", 0, "SWAP"))
        assert swaps == 1, f"SWAP counts {swaps}"
