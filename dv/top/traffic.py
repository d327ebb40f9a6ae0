# Random and line-rate traffic for the top-level tests

import random

from cocotb.triggers import ClockCycles

from model import BasketConfig, Record
from model.records import QUOTE
from steps import P
from wire import FrameFaults

SWEEP_CYCLES = 45_000


def hot_leg_universe(universe, firing=(0, 1023)):
    """Leg H on every basket; the baskets in firing also hold the ETF leg E and can trigger."""
    universe.instrument("H", 0, 3)
    universe.instrument("E", 0, 4)
    for number in range(1024):
        if number in firing:
            universe.basket(number, [("H", 10, True)], "E", 10, config=BasketConfig(True, 1, 1 << 40, 0))
        else:
            universe.basket(number, [("H", 1, False)], None, config=BasketConfig(False))
    return universe


def line_rate_universe(universe, legs_per_venue=32, baskets=64):
    rng = universe.rng
    names = []
    for venue in range(2):
        for index in range(legs_per_venue):
            name = f"V{venue}L{index}"
            universe.instrument(name, venue, index % 4, band=400_000)
            names.append(name)
    etfs = []
    for index in range(8):
        name = f"ETF{index}"
        universe.instrument(name, 0, 5)
        etfs.append(name)
    for index in range(baskets):
        number = index * 16 + index % 8
        members = [(names[(index % 8) + 8 * j], rng.choice([-1, 1]) * rng.randint(1, 40_000), rng.random() < 0.3)
                   for j in range(len(names) // 8)]
        config = BasketConfig(True, 1 << 62, 1 << 62, 0)
        universe.basket(number, members, etfs[index % 8], rng.randint(1, 100), rng.randint(-10 ** 12, 10 ** 12),
                        config)
    universe.line_rate_legs = names
    return universe


def line_rate_traffic(universe, test, frames_per_lane, rng):
    items = []
    price = {name: P for name in universe.line_rate_legs}
    for index in range(frames_per_lane):
        for venue in range(2):
            name = rng.choice([n for n in universe.line_rate_legs if n.startswith(f"V{venue}")])
            price[name] += rng.randint(-300, 300)
            records = [universe.quote(name, price[name], price[name] + rng.randint(0, 200))]
            for lane in (2 * venue, 2 * venue + 1):
                items.append(test.item(lane, universe.frame(lane, records), idle_after=None))
    return items


class RandomTraffic:
    """Random baskets, legs and record streams on both venues, with errors on either copy of a frame."""

    def __init__(self, test, seed, gaps=False, shadow=False, legs_per_channel=4, baskets=24):
        from scenario import Universe
        self.test = test
        self.rng = random.Random(seed)
        self.gaps = gaps
        self.universe = Universe(seed=seed, hash_seed=self.rng.getrandbits(64), gap_hold=200 if gaps else 4000)
        self.universe.shuffle_slices()
        self.price = {}
        self.legs = {0: [], 1: []}
        self._build(legs_per_channel, baskets, shadow)

    def _build(self, legs_per_channel, baskets, shadow):
        u, rng = self.universe, self.rng
        for venue in range(2):
            for channel in range(4):
                for index in range(legs_per_channel):
                    name = f"V{venue}C{channel}L{index}"
                    mid = P + rng.randint(-50_000, 50_000)
                    u.instrument(name, venue, channel, reference=mid, band=200_000)
                    self.price[name] = mid
                    self.legs[venue].append(name)
        etfs = []
        for index in range(6):
            name = f"ETF{index}"
            venue = index % 2
            mid = P + rng.randint(-50_000, 50_000)
            u.instrument(name, venue, 4, reference=mid, band=200_000)
            self.price[name] = mid
            self.legs[venue].append(name)
            etfs.append(name)
        every = self.legs[0][:-3] + self.legs[1][:-3]
        numbers = rng.sample(range(1024), baskets)
        for number in numbers:
            chosen = rng.sample([n for n in every if not n.startswith("ETF")], rng.randint(3, 8))
            members = [(n, rng.choice([1, 1, 1, -1]) * rng.randint(1, 5_000), rng.random() < 0.3) for n in chosen]
            etf = rng.choice(etfs)
            cu = rng.randint(1, 60)
            weight = sum(abs(w) for _, w, _ in members)
            cash = cu * self.price[etf] - sum(w * self.price[n] for n, w, _ in members)
            config = BasketConfig(rng.random() < 0.9, rng.randint(-300, 300) * weight // 10,
                                  rng.randint(-300, 300) * weight // 10,
                                  rng.choice([0, 0, weight // 2, weight]))
            plan = u.basket(number, members, etf, cu, cash, config)
            if shadow:
                plan.members1 = [(n, w + rng.randint(-50, 50) or 1, c != (rng.random() < 0.3))
                                 for n, w, c in members]
                plan.cash1 = cash + rng.randint(-10 ** 6, 10 ** 6)
                plan.cu1 = cu + rng.choice([0, 1, 2])

    def _faults(self):
        rng = self.rng
        roll = rng.random()
        if roll < 0.05:
            return FrameFaults(fcs=True)
        if roll < 0.08:
            return FrameFaults(udp_checksum=True)
        if roll < 0.10:
            return FrameFaults(ip_checksum=True)
        if roll < 0.12:
            return FrameFaults(extra=4)
        if roll < 0.14:
            return FrameFaults(truncate=rng.choice([6, 20, 40]))
        if roll < 0.15:
            return FrameFaults(udp_length=30)
        return None

    def _record(self, venue):
        u, rng = self.universe, self.rng
        name = rng.choice(self.legs[venue])
        item = u.instruments[name]
        roll = rng.random()
        mid = self.price[name]
        if roll < 0.70:
            mid += rng.randint(-800, 800)
            self.price[name] = mid
            return u.quote(name, mid, mid + rng.randint(0, 300))
        if roll < 0.78:
            return u.trade(name, mid + rng.randint(-100, 100))
        if roll < 0.81:
            return u.halt(name)
        if roll < 0.86:
            return u.resume(name)
        if roll < 0.89:
            return u.snapshot(name, mid, mid + 100, halted=rng.random() < 0.2)
        if roll < 0.92:
            return u.heartbeat(venue, item.channel)
        if roll < 0.94:
            return u.quote(name, mid + 500_000, mid + 500_100)
        if roll < 0.95:
            return u.quote(name, mid + 100, mid - 100)
        if roll < 0.96:
            return u.quote(name, 0, mid)
        if roll < 0.97:
            return Record(9, item.channel, u.next_seq(venue, item.channel), item.ident, mid, mid)
        if roll < 0.98:
            return Record(QUOTE, 64 + item.channel, 1, item.ident, mid, mid)
        return Record(QUOTE, item.channel, u.next_seq(venue, item.channel), rng.getrandbits(64), mid, mid)

    async def open(self):
        """Opening quotes for every leg, on both copies, each frame drained before the next."""
        u = self.universe
        for venue in range(2):
            names = self.legs[venue]
            for start in range(0, len(names), 4):
                records = [u.quote(n, self.price[n], self.price[n] + 100) for n in names[start:start + 4]]
                items = [self.test.item(lane, u.frame(lane, records)) for lane in (2 * venue, 2 * venue + 1)]
                await self.test.send(items)
        await ClockCycles(self.test.dut.clk, 800)
        self.test.say(f"opening quotes sent for {len(self.price)} legs")

    async def run(self, events, wait=True):
        u, rng = self.universe, self.rng
        items = []
        for _ in range(events):
            venue = rng.randrange(2)
            records = [self._record(venue) for _ in range(rng.choice([1, 1, 1, 2, 3]))]
            faulty = rng.randrange(2)
            both = self.gaps and rng.random() < 0.03
            idle = rng.randint(0, 24)
            for lane in (2 * venue, 2 * venue + 1):
                faults = self._faults() if (lane % 2 == faulty or both) else None
                if both:
                    faults = FrameFaults(fcs=True)
                items.append(self.test.item(lane, u.frame(lane, records, faults), idle_after=idle))
        self.test.say(f"{len(items)} frames queued")
        return await self.test.send(items, wait=wait)

    async def after_gaps(self):
        gaps = sum(self.test.model.counters.low.get(("track", venue, "GAP"), 0) for venue in range(2))
        if gaps:
            self.test.say(f"{gaps} gaps declared, waiting for the scanners' sweep")
            for _ in range(SWEEP_CYCLES // 1000):
                await ClockCycles(self.test.dut.clk, 1000)
                self.test.watchdog.progress()
            self.test.model.sweep_done()

    def swap_done(self):
        tables = self.test.model.tables
        for number, plan in self.universe.baskets.items():
            basket = tables.baskets[number]
            basket.weight_set = 1
            basket.cash = plan.cash1
