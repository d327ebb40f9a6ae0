# Top-level tests of gaps and their trigger inhibit

import pyuvm
from cocotb.triggers import ClockCycles

from bench import TopTest, bit
from env import cycle_now
from model import BasketConfig
from regs import IRQ_GAP, counter_address
from scenario import Universe
from steps import P, Steps, pair


@pyuvm.test()
class HaltLostInGapTest(TopTest, Steps):
    """A halt lost in a gap, then a snapshot carrying the halted flag."""

    cycle_budget = 300_000
    idle_budget = 60_000
    gap_irq_cleared = True

    async def scenario(self):
        u = self.universe = Universe(seed=21, gap_hold=200)
        pair(u, 12, member="L", etf="E", venue=0, channel=2, etf_channel=3)
        u.instrument("K", 0, 2)
        u.instrument("M", 0, 4)
        u.basket(12, [("L", 10, True), ("M", 10, True)], "E", 20, config=BasketConfig(True, 1, 1 << 40, 0))
        u.basket(13, [("K", 3, True)], "E", 3, config=BasketConfig(True, 1 << 40, 1 << 40, 0))
        await self.bring_up(u)
        host = self.env.host
        await host.write("IRQ_ENABLE", IRQ_GAP)
        for name in ("E", "L", "K", "M"):
            await self.frame([u.quote(name, P, P + 100)], lanes=(0, 1))

        u.halt("L")
        await self.frame([u.quote("K", P + 10, P + 110)], lanes=(0, 1), settle=600)
        self.model.settle()
        await self.frame([u.snapshot("L", P, P + 100, halted=True)], lanes=(0, 1))
        await self.frame([u.snapshot("K", P + 20, P + 120)], lanes=(0, 1))
        await self.wait_gap_inhibit()

        channel = await host.read_channel(0, 2)
        self.say(f"channel 0/2 after the gap: {channel}")
        assert channel["gap_epoch"] == 1, "gap epoch must be 1"
        irq = await host.read("IRQ_STATUS")
        assert irq & IRQ_GAP, f"IRQ_STATUS {irq:#x} has no gap"
        assert bit(self.dut.irq) == 1, "irq must be high with the gap enabled"
        await host.write("IRQ_STATUS", IRQ_GAP)
        await ClockCycles(self.dut.clk, 2)
        assert not await host.read("IRQ_STATUS") & IRQ_GAP, "write-one-to-clear left the gap bit set"
        assert bit(self.dut.irq) == 0, "irq still high after the clear"
        item = u.instruments["L"]
        leg = await host.read_leg_state(item.slice, item.leg)
        self.say(f"leg L: {leg}")
        assert leg["halted"] == 1 and leg["gap_stamp"] == 1 and leg["counted_fresh"] == 0
        await self.frame([u.quote("M", P + 500, P + 600)], lanes=(0, 1))
        assert not self.triggers(), "a halted critical leg let the basket fire"


@pyuvm.test()
class GapInhibitWindowTest(TopTest, Steps):
    """A gap inhibits triggers for at least one scanner sweep and releases them within two."""

    cycle_budget = 300_000
    idle_budget = 60_000

    async def scenario(self):
        u = self.universe = Universe(seed=22, gap_hold=200)
        pair(u, 0)
        await self.bring_up(u)
        await self.frame([u.quote("E", P - 200, P + 50)], lanes=(0, 1))
        await self.frame([u.quote("L", P, P + 100)], lanes=(0, 1))

        # Lose one sequence number of L's channel on both copies
        u.quote("L", P, P + 100)
        await self.frame([u.quote("L", P, P + 100)], lanes=(0, 1), settle=600)
        await self.quiesce()
        held_until = self.model.inhibit.held_until()
        self.say(f"gap declared, the inhibit holds until at least cycle {held_until}")

        # Rebuild L, then raise it shortly before the inhibit may end
        await self.frame([u.snapshot("L", P + 200, P + 300)], lanes=(0, 1))
        while cycle_now() < held_until - 2000:
            await ClockCycles(self.dut.clk, min(1000, held_until - 2000 - cycle_now()))
            self.watchdog.progress()
        await self.frame([u.quote("L", P + 210, P + 310)], lanes=(0, 1))
        assert cycle_now() <= held_until, f"the last held tick ended at cycle {cycle_now()}"
        assert not self.triggers(), "a trigger left while the gap inhibit must hold"

        # Both held ticks met an armed side, so each was blocked by the inhibit
        blocked = await self.env.host.read(counter_address("out", 0, "BLOCKED"))
        self.say(f"{blocked} sides blocked while the inhibit held")
        assert blocked == 2, f"BLOCKED is {blocked}, expected 2"

        # Once the inhibit must have ended, the still armed side fires
        await self.wait_gap_inhibit()
        items = await self.frame([u.quote("L", P + 220, P + 320)], lanes=(0, 1))
        tags = {item.frame.tag for item in items}
        fired = [m for m in self.triggers() if m.tag in tags]
        self.say(f"after the inhibit: {len(fired)} triggers")
        assert len(fired) == 1, f"{len(fired)} triggers after the inhibit, expected 1"
