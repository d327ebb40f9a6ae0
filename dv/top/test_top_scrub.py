# Top-level tests of the scrub pass and the weight swap

import itertools
import random

import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge

from bench import bit
from env import cycle_now
from formats import SCRUB_ENTRIES
from model import sorted_entries
from model.state import Entry
from regs import IRQ_SCRUB_CORRECT, counter_address
from scrubbase import ScrubTest, counter, pass_universe
from scrubbing import read_status, scrub_entry_word
from steps import P


@pyuvm.test()
class ScrubCorrectionTest(ScrubTest):
    """A basket row corrupted through its RAM model while its legs tick is corrected without losing a tick."""

    target = 5

    async def scenario(self):
        u = self.universe = pass_universe(31, baskets=64, disabled=(self.target,))
        await self.fast_bring_up(u)
        await self.open_prices(["E", "L", "M", "N"])
        await self.locate_nav([self.target])
        host = self.env.host
        await host.write("IRQ_ENABLE", IRQ_SCRUB_CORRECT)

        # Corrupt while the ticks run, then let the scrubber reach the basket
        tasks = await self.ticks(["L", "M", "N", "E"], 140, random.Random(31))
        await ClockCycles(self.dut.clk, 300)
        await self.corrupt_nav(self.target)
        await self.scrub_on()
        start = cycle_now()
        corrected = 0
        while cycle_now() - start < 200_000 and not corrected:
            await ClockCycles(self.dut.clk, 256)
            corrected = await host.read(counter("CORRECT"))
            self.watchdog.progress()
        self.say(f"correction counted {cycle_now() - start} cycles after the scrubber started")
        assert corrected == 1, f"CORRECT counts {corrected} after the corruption"
        assert bit(self.dut.irq) == 1, "irq low with the scrub-correction interrupt enabled"
        for task in tasks:
            await task
        await self.quiesce()
        counts = await self.counts()
        assert counts["CORRECT"] == 1 and counts["ORDER"] == 0, f"scrub counters {counts}"
        await self.check_correct_irq()
        self.baskets_to_check = list(range(0, 64, 3)) + [self.target]


@pyuvm.test()
class KillUndoAcrossReadTest(ScrubTest):
    """Killed A copies on a leg of every basket, launched at swept offsets from the pass openings."""

    offsets = tuple(range(0, 96, 6))

    async def scenario(self):
        u = self.universe = pass_universe(33, baskets=192)
        await self.fast_bring_up(u)
        await self.open_prices(["E", "L", "M", "N"])
        await self.scrub_on()
        host = self.env.host
        for offset in self.offsets:
            # Wait for a new pass of a basket that holds the leg, then launch at the offset
            first, _, _ = await read_status(host)
            status = await self.wait_status(lambda b, is_open, _: is_open and b != first and b < 180,
                                            60_000, "a pass of a basket on the leg")
            await ClockCycles(self.dut.clk, offset)
            records = [u.quote("L", P + 3 * offset, P + 3 * offset + 90)] + [u.heartbeat(0, 5) for _ in range(12)]
            a_copy = self.item(0, u.frame(0, records, self.killed()))
            b_copy = self.item(1, u.frame(1, records))
            tasks = await self.send([a_copy], wait=False)
            await ClockCycles(self.dut.clk, 24)
            during = await read_status(host)
            await self.send([b_copy])
            for task in tasks:
                await task
            after = await read_status(host)
            self.say(f"offset {offset}: pass of basket {status[0]} open at launch, basket {during[0]} at the "
                     f"kill, basket {after[0]} once both copies were in")
            await ClockCycles(self.dut.clk, 200)
        await self.quiesce()
        counts = await self.counts()
        assert counts["CORRECT"] == 0, f"a consistent basket was corrected: {counts}"
        assert counts["PASS"] > 0, f"no pass counted: {counts}"
        self.baskets_to_check = list(range(0, 192, 7))


@pyuvm.test()
class EtfAndStalenessDuringPassTest(ScrubTest):
    """ETF overwrites and a staleness loss and gain of a critical leg while passes of its baskets run."""

    cycle_budget = 400_000
    idle_budget = 60_000
    prescale = 63
    limit = 3
    etf_quotes = 6

    async def scenario(self):
        u = self.universe = pass_universe(35, baskets=1024)
        await self.fast_bring_up(u)
        host = self.env.host
        await self.open_prices(["E", "M", "N", "L"])

        # The limit goes on only now, so the leg cannot go stale before it has a price
        item = u.instruments["L"]
        key = (item.slice, item.leg)
        config = self.model.tables.legs[key].config
        config.stale_limit = self.limit
        pointers = ((0, len(u.lists[0]["L"])), (0, len(u.lists[1]["L"])))
        await host.write("TIME_PRESCALE", self.prescale)
        await host.write_leg_config(item.slice, item.leg, config, pointers)
        stale = counter_address("slice", item.slice, "STALE")
        await host.write(stale, 0)
        await self.scrub_on()
        rng = random.Random(35)

        # ETF quotes land in passes while the leg waits for the scanner
        for _ in range(self.etf_quotes):
            mid = P + rng.randint(-3000, 3000)
            status = await read_status(host)
            await self.frame([u.quote("E", mid, mid + 50)], lanes=(0, 1), settle=1500)
            self.say(f"ETF quote {mid} during the pass of basket {status[0]}")
        start = cycle_now()
        seen = await host.read(stale)
        while cycle_now() - start < 48_000 and not seen:
            await ClockCycles(self.dut.clk, 500)
            seen = await host.read(stale)
            self.watchdog.progress()
        assert seen == 1, f"the scanner did not find leg L stale ({seen}) within {cycle_now() - start} cycles"
        self.model.mark_stale(key)
        status = await read_status(host)
        self.say(f"leg L stale, scrubber at basket {status[0]}, pass open {status[1]}")
        await ClockCycles(self.dut.clk, 800)

        # A quote makes the leg fresh again in the middle of a pass
        status = await read_status(host)
        await self.frame([u.quote("L", P + 77, P + 177)], lanes=(0, 1), settle=700)
        self.say(f"leg L fresh again during the pass of basket {status[0]}")
        await self.frame([u.quote("E", P + 5, P + 55)], lanes=(0, 1), settle=700)
        await self.quiesce()
        counts = await self.counts()
        assert counts["CORRECT"] == 0, f"a consistent basket was corrected: {counts}"
        self.baskets_to_check = [0, 1, 2, 100, 511, 512, 1000, 1023]


@pyuvm.test()
class SlowFrameDuringPassesTest(ScrubTest):
    """A committed frame sent at one beat in 16 cycles on a leg in no basket while passes run back to back."""

    async def scenario(self):
        u = self.universe = pass_universe(81, baskets=8)
        u.instrument("X", 0, 3, slice_index=1)
        await self.fast_bring_up(u)
        await self.open_prices(["E", "L", "M", "N", "X"])
        await self.scrub_on()
        watch = self.watch(period=4)
        await ClockCycles(self.dut.clk, 2000)
        lane0 = self.env.lanes[0].driver.source
        lane0.set_pause_generator(itertools.cycle([False] + [True] * 15))
        records = [u.quote("X", P + 50, P + 150)] + [u.heartbeat(0, 5) for _ in range(40)]
        launched = cycle_now()
        for task in await self.send([self.item(0, u.frame(0, records))], wait=False):
            await task
        ended = cycle_now()
        lane0.clear_pause_generator()
        lane0.pause = False
        await ClockCycles(self.dut.clk, 2000)
        watch.stop()
        spans = [(number, closed - opened) for number, opened, closed in watch.all_passes()]
        number, longest = max(spans, key=lambda item: item[1])
        self.say(f"MEASURED longest pass while a frame arrived from cycle {launched} to {ended}: basket {number}, "
                 f"{longest} cycles, over {len(spans)} passes")
        await self.quiesce()
        counts = await self.counts()
        assert counts["CORRECT"] == 0 and counts["PASS"] >= len(spans) - 1, f"scrub counters {counts}"


@pyuvm.test()
class AbortAndResetTest(ScrubTest):
    """Host writes to a long basket's lists abort its pass, and a reset lands in the pass that follows."""

    basket = 2
    extra_per_slice = 150

    def long_list(self, u):
        """The basket's scrubber list with unpriced legs added in every slice, which add nothing to its row."""
        scrub = u.scrub_tables()
        rng = random.Random(41)
        extras = [(slice_index, 100 + index, Entry(self.basket, rng.randint(1, 9_999)))
                  for slice_index in range(4) for index in range(self.extra_per_slice)]
        pairs = [(e.slice, e.leg, e) for e in scrub.entries(0, self.basket)] + extras
        return sorted_entries(pairs), scrub.cash(0, self.basket)

    async def load_long(self, u):
        full, cash = self.long_list(u)
        first = SCRUB_ENTRIES - len(full)
        for offset, entry in enumerate(full):
            self.preloader.write("scrub_list0", first + offset, scrub_entry_word(entry))
        await self.env.host.write_scrub_basket(0, self.basket, cash, first, len(full))
        self.say(f"basket {self.basket}: {len(full)} scrubber entries from {first}")
        return full, first

    async def wait_open(self, limit=60_000):
        return await self.wait_status(lambda b, is_open, _: is_open and b == self.basket, limit,
                                      f"the pass of basket {self.basket}")

    async def scenario(self):
        host = self.env.host
        u = self.universe = pass_universe(41, baskets=8)
        await self.fast_bring_up(u)
        full, first = await self.load_long(u)
        await self.open_prices(["E", "L", "M", "N"])
        tasks = await self.ticks(["L", "M", "N", "E"], 60, random.Random(41), gap=(40, 120))
        await self.scrub_on()

        # A write to the basket's scrubber entry, then to a list row holding the basket
        await self.wait_open()
        await host.write_scrub_entry(0, first + 3, full[3].slice, full[3].leg, full[3])
        self.say("scrubber entry rewritten during the pass")
        await ClockCycles(self.dut.clk, 20)
        await self.wait_open()
        entries = u.lists[0]["L"]
        index = next(i for i, e in enumerate(entries) if e.basket == self.basket)
        row = index // 2
        second = entries[2 * row + 1] if 2 * row + 1 < len(entries) else None
        await host.write_list_row(u.instruments["L"].slice, 0, row, entries[2 * row], second)
        self.say("membership row rewritten during the pass")
        await ClockCycles(self.dut.clk, 40)
        counts = await self.counts()
        assert counts["RETRY"] == 2, f"two aborted passes expected: {counts}"
        assert counts["CORRECT"] == 0, f"a consistent basket was corrected: {counts}"

        # Reset while the pass is open again, then normal operation
        await self.wait_open()
        await self.reset_mid_pass()
        u = self.universe = pass_universe(43, baskets=8)
        await self.fast_bring_up(u)
        await self.load_long(u)
        await self.open_prices(["E", "L", "M", "N"])
        status = await read_status(host)
        assert status == (0, False, False), f"SCRUB_STATUS {status} after the reset"
        tasks = await self.ticks(["L", "M", "N", "E"], 40, random.Random(43), gap=(40, 120))
        await self.scrub_on()
        await self.wait_status(lambda b, is_open, _: b > self.basket, 60_000, "the scrubber past the basket")
        for task in tasks:
            await task
        await self.quiesce()
        counts = await self.counts()
        assert counts["PASS"] >= 3 and counts["CORRECT"] == 0 and counts["RETRY"] == 0, f"after reset: {counts}"
        self.baskets_to_check = list(range(8))

    async def reset_mid_pass(self):
        dut = self.dut
        self.say("reset during the pass")
        dut.rst_n.value = 0
        self.flush_lanes()
        await self.resume_lanes()
        await ClockCycles(dut.clk, 8)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        before = [e for e in self.env.board.checker.finish() if "never got a verdict" not in e]
        self.env.board.errors.extend(f"before reset: {e}" for e in before)
        self.env.board.messages.clear()
