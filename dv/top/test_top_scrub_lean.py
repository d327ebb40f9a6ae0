# Top-level scrub tests of the build without the NAV publisher and shadow lists

import random

import pyuvm
from cocotb.triggers import ClockCycles

from env import cycle_now
from regs import CTRL_SCRUB_ENABLE, CTRL_SWAP_START, CTRL_TRIGGER_ENABLE, STATUS_SWAP_ACTIVE
from scrubbase import ScrubTest, counter, pass_universe
from scrubbing import read_status


@pyuvm.test()
class LeanScrubUnderTrafficTest(ScrubTest):
    """No swap in the lean build, and the scrubber checks and corrects baskets while their legs tick."""

    shadow = False
    nav_check = False
    target = 20

    async def scenario(self):
        host = self.env.host
        u = self.universe = pass_universe(71, baskets=32, disabled=(self.target,))
        await self.fast_bring_up(u)
        build = await host.read("BUILD")
        assert build & 3 == 0, f"BUILD reads {build:#x} in the lean build"
        await self.open_prices(["E", "L", "M", "N"])
        await self.locate_nav([self.target])
        tasks = await self.ticks(["L", "M", "N", "E"], 120, random.Random(71))
        await ClockCycles(self.dut.clk, 200)
        await self.corrupt_nav(self.target)

        # SWAP_START has no effect without shadow lists
        await self.scrub_on(extra=CTRL_SWAP_START)
        await ClockCycles(self.dut.clk, 40)
        status = await host.read("STATUS")
        scrub = await read_status(host)
        assert not status & STATUS_SWAP_ACTIVE and not scrub[2], f"a swap started: STATUS {status:#x}, {scrub}"
        start = cycle_now()
        corrected = 0
        while cycle_now() - start < 200_000 and not corrected:
            await ClockCycles(self.dut.clk, 256)
            corrected = await host.read(counter("CORRECT"))
            self.watchdog.progress()
        assert corrected == 1, f"CORRECT counts {corrected} after the corruption"
        for task in tasks:
            await task
        await self.quiesce()
        counts = await self.counts()
        assert counts["PASS"] >= 31 and counts["SWAP"] == 0, f"scrub counters {counts}"
        assert counts["ORDER"] == 0 and counts["CORRECT"] == 1, f"scrub counters {counts}"
        ctrl = await host.read("CTRL")
        assert ctrl == CTRL_TRIGGER_ENABLE | CTRL_SCRUB_ENABLE, f"CTRL reads {ctrl:#x}"
        self.baskets_to_check = list(range(0, 32, 3)) + [self.target]
