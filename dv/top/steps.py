# Universes and steps shared by the top-level tests

from cocotb.triggers import ClockCycles

from model import BasketConfig
from wire import FrameFaults

P = 1_000_000


def pair(universe, number, member="L", etf="E", weight=10, cu=10, buy=1, sell=1, coverage=0, cash=0,
         critical=True, venue=0, channel=0, etf_channel=1, **placement):
    """One member leg against its ETF, so the spread is weight * member - cu * etf."""
    if member not in universe.instruments:
        universe.instrument(member, venue, channel, **placement)
    if etf not in universe.instruments:
        universe.instrument(etf, venue, etf_channel)
    config = BasketConfig(True, buy, sell, coverage)
    return universe.basket(number, [(member, weight, critical)], etf, cu, cash, config)


class Steps:
    """Frame helpers mixed into the tests: one frame per call, sent and drained before the next."""

    settle_cycles = 400

    async def frame(self, records, lanes=(0,), faults=None, settle=None, idle_after=0):
        items = []
        for lane in lanes:
            lane_faults = faults.get(lane) if isinstance(faults, dict) else faults
            wire = self.universe.frame(lane, records, lane_faults)
            items.append(self.item(lane, wire, idle_after))
        await self.send(items)
        await ClockCycles(self.dut.clk, self.settle_cycles if settle is None else settle)
        return items

    def killed(self, **kwargs):
        return FrameFaults(fcs=True, **kwargs)

    def triggers(self):
        return [m for m in self.env.board.messages if m.kind == 0]
