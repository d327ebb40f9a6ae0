# Top-level tests of a reset held for one rising edge

import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from bench import TopTest, bit
from env import cycle_now
from scenario import Universe
from steps import P, Steps, pair

VENUES = 2
EPOCHS = 4
EPOCH_CYCLES = 32


def two_venue_universe(seed):
    """One leg of each slice against the ETF of its venue, lanes 0 and 1 on venue 0, lanes 2 and 3 on venue 1."""
    u = Universe(seed=seed)
    for venue in range(VENUES):
        u.instrument(f"E{venue}", venue, 8 + venue)
    for index in range(4):
        venue = index // 2
        pair(u, index, member=f"L{index}", etf=f"E{venue}", venue=venue, channel=index, slice_index=index)
    return u


class ShortResetTest(TopTest, Steps):
    """Bring-up, pricing and one-edge resets shared by the tests of this module."""

    async def reset(self, cycles=8):
        await super().reset(cycles)
        self.released = cycle_now()

    async def one_edge_reset(self, tasks=()):
        """Holds rst_n low for exactly one rising edge, and drops what the lanes still had to send."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        self.flush_lanes()
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.released = cycle_now()
        await self.resume_lanes(tasks)
        self.env.host.data_cache = [None] * 6
        self.say("rst_n low for one rising edge")

    def forget_before_reset(self):
        # The reset ends every frame and provisional trigger that was open, so only missing verdicts are forgiven
        before = [e for e in self.env.board.checker.finish() if "never got a verdict" not in e]
        self.env.board.errors.extend(f"before reset: {e}" for e in before)
        self.env.board.messages.clear()

    def venue_records(self, u, venue, offset):
        members = [f"L{index}" for index in range(4) if index // 2 == venue]
        return [u.quote(name, P + offset, P + 100 + offset) for name in members]

    async def open_prices(self, u):
        for venue in range(VENUES):
            lanes = (2 * venue, 2 * venue + 1)
            await self.frame([u.quote(f"E{venue}", P - 100, P + 50)], lanes=lanes)
            await self.frame(self.venue_records(u, venue, 0), lanes=lanes)

    async def price_one_tick(self, u):
        """A member tick on every slice after the prices are open; each basket's buy side fires once."""
        await self.open_prices(u)
        before = len(self.triggers())
        for venue in range(VENUES):
            await self.frame(self.venue_records(u, venue, 300), lanes=(2 * venue, 2 * venue + 1))
        fired = self.triggers()[before:]
        self.say(f"tick made {len(fired)} triggers: {[str(m) for m in fired]}")
        assert sorted(m.basket for m in fired) == [0, 1, 2, 3], "expected one trigger on each basket"


@pyuvm.test()
class OneEdgeResetInFlightTest(ShortResetTest):
    """Frames in flight on all four lanes when rst_n is low for one rising edge; the block then prices again.

    An idle block advances its drain epoch every 32 cycles from the end of reset, so each round starts its frames
    early in a chosen epoch and resets while they are still on the wire.
    """

    async def scenario(self):
        for epoch in (1, 2, 3, 0):
            u = two_venue_universe(81 + epoch)
            self.universe = u
            await self.bring_up(u)
            await self.open_prices(u)

            # Back-to-back frames on every lane, cut by the reset
            items = []
            for step in range(1, 5):
                for venue in range(VENUES):
                    records = self.venue_records(u, venue, 2 * step)
                    items += [self.item(lane, u.frame(lane, records)) for lane in (2 * venue, 2 * venue + 1)]
            phase = (cycle_now() - self.released) % (EPOCH_CYCLES * EPOCHS)
            await ClockCycles(self.dut.clk, (EPOCH_CYCLES * epoch + 2 - phase) % (EPOCH_CYCLES * EPOCHS))
            tasks = await self.send(items, wait=False)
            await ClockCycles(self.dut.clk, 16)
            busy = [bit(getattr(self.dut, f"s{lane}_axis_tvalid")) for lane in range(4)]
            assert busy == [1] * 4, f"lanes not all sending at the reset: tvalid {busy}"
            await self.one_edge_reset(tasks)
            self.forget_before_reset()

        u = two_venue_universe(89)
        self.universe = u
        await self.bring_up(u)
        await self.price_one_tick(u)


@pyuvm.test()
class OneEdgeResetInInitTest(ShortResetTest):
    """rst_n low for one rising edge at several points of the init sweep; the block then prices."""

    async def scenario(self):
        for cycles in (1, 2, 45, 100, 300, 2000):
            await ClockCycles(self.dut.clk, cycles)
            await self.one_edge_reset()

        u = two_venue_universe(83)
        self.universe = u
        await self.bring_up(u)
        await self.price_one_tick(u)
