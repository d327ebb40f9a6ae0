# Top-level tests, weight swaps and table commands under scrubbing

import itertools
import random

import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

from bench import bit
from env import cycle_now
from formats import SCRUB_ENTRIES
from model import BasketConfig, InavModel, ScrubTables, pass_bound, sorted_entries
from model.state import Entry
from regs import (CTRL_SWAP_START, CTRL_TRIGGER_ENABLE, INDIRECT, IRQ_SCRUB_CORRECT, IRQ_SWAP_DONE, OP_READ, OP_WRITE,
    REGISTERS, STATUS_INIT_DONE, STATUS_SWAP_ACTIVE, TBL_BUSY, TBL_IGNORED)
from scenario import Universe
from scrubbase import CORRUPT_BIT, NEVER, ScrubTest, pass_universe, signed80
from scrubbing import (Preloader, leg_config_word, leg_state_word, list_row_word, quick_insert, read_slots,
    scrub_basket_word, scrub_entry_word)
from steps import P
from traffic import RandomTraffic

LARGEST = 10_240


@pyuvm.test()
class SwapEveryBasketBurstTest(ScrubTest):
    """The weight swap of every basket while a burst of random ticks runs."""

    exact = False
    cycle_budget = 700_000

    async def scenario(self):
        traffic = RandomTraffic(self, 407, shadow=True, baskets=40)
        self.universe = traffic.universe
        await self.fast_bring_up(self.universe)
        await traffic.open()
        host = self.env.host
        await host.write("IRQ_ENABLE", IRQ_SWAP_DONE)
        tasks = await traffic.run(120, wait=False)
        await ClockCycles(self.dut.clk, 200)

        # Later triggers get only the exact rules, because the model switches sets at the end
        self.env.board.checker.judge_before = cycle_now()
        start = cycle_now()
        await host.write("CTRL", CTRL_TRIGGER_ENABLE | CTRL_SWAP_START)
        seen = False
        while cycle_now() - start < 400_000:
            status = await host.read("STATUS")
            seen = seen or bool(status & STATUS_SWAP_ACTIVE)
            if seen and not status & STATUS_SWAP_ACTIVE:
                break
            await ClockCycles(self.dut.clk, 64)
            self.watchdog.progress()
        took = cycle_now() - start
        entries = sum(len(plan.members1) + 1 for plan in self.universe.baskets.values())
        self.say(f"MEASURED swap of every basket during a burst: {took} cycles for 1,024 baskets and {entries} "
                 f"entries in the new set")
        assert seen and not await host.read("STATUS") & STATUS_SWAP_ACTIVE, "the swap did not finish"
        for task in tasks:
            await task
        await self.quiesce()
        for number, plan in self.universe.baskets.items():
            self.model.rebuild(number, 1, plan.cash1)
        counts = await self.counts()
        assert counts["SWAP"] == 1 and counts["ORDER"] == 0, f"scrub counters {counts}"
        status = await host.read("IRQ_STATUS")
        assert status & IRQ_SWAP_DONE and bit(self.dut.irq) == 1, f"IRQ_STATUS {status:#x} without swap-done"


@pyuvm.test()
class SwapSpeculativeLegTest(ScrubTest):
    """R14: a swap reads a leg that only the new set holds while a long frame keeps it at a speculative price."""

    basket = 0
    cycle_budget = 500_000

    async def scenario(self):
        u = self.universe = Universe(seed=61)
        u.instrument("L", 0, 0, slice_index=0)
        u.instrument("M", 1, 0, slice_index=1)
        u.instrument("E", 1, 1, slice_index=2)
        plan = u.basket(self.basket, [("M", 10, False)], "E", 10, 0, BasketConfig(True, 10_000, NEVER, 0))
        plan.members1 = [("L", 10, False), ("M", 10, False)]
        plan.cash1 = 0
        plan.cu1 = 20
        await self.fast_bring_up(u)
        await self.open_prices(["E", "M", "L"])
        host = self.env.host

        # A slow, long A copy holds L at a speculative price that would fire the basket on the new set
        records = [u.quote("L", P + 5000, P + 5100)] + [u.heartbeat(0, 5) for _ in range(40)]
        lane0 = self.env.lanes[0].driver.source
        lane0.set_pause_generator(itertools.cycle([False] + [True] * 15))
        frame = self.item(0, u.frame(0, records, self.killed()))
        tasks = await self.send([frame], wait=False)
        launched = cycle_now()
        await ClockCycles(self.dut.clk, 160)
        watch = self.watch(period=4)
        await host.write("CTRL", CTRL_TRIGGER_ENABLE | CTRL_SWAP_START)
        await self.wait_pass_done(self.basket)
        watch.stop()
        self.model.rebuild(self.basket, 1, plan.cash1)
        slots = await read_slots(host, self.basket)
        self.say(f"frame launched at cycle {launched}, rebuild pass {watch.passes(self.basket)}, slots {slots}")
        assert slots["rebuilding"] == 0, "rebuilding still set after the rebuild"

        # While the frame is open its slot must hold the basket; once killed, the count is back at 0
        if not tasks[0].done():
            mask = slots["mask"]
            assert bin(mask).count("1") == 1, f"slot mask {mask:#04x}, expected the frame's slot alone"
            slot = mask.bit_length() - 1
            assert slots["counts"][slot] == 1, f"slot {slot} counts {slots['counts'][slot]}, expected 1 for L"
        else:
            self.say("the rebuild's check came after the frame had ended")
            assert not any(slots["counts"]), f"slot counts {slots['counts']} after the frame's kill"

        # A committed tick of another leg must not fire on the speculative price
        await self.frame([u.quote("M", P + 10, P + 110)], lanes=(2, 3), settle=100)
        for task in tasks:
            await task
        lane0.clear_pause_generator()
        lane0.pause = False
        u.rewind(records)
        await ClockCycles(self.dut.clk, 600)
        slots = await read_slots(host, self.basket)
        self.say(f"after the kill: {slots}")
        assert not any(slots["counts"]), f"slot counts {slots['counts']} after the undo"

        # The committed price fires as the model says
        await self.frame([u.quote("L", P + 5000, P + 5100)], lanes=(0, 1))
        await self.wait_status(lambda b, is_open, swapping: not swapping, 300_000, "the end of the swap")
        await self.quiesce()
        counts = await self.counts()
        assert counts["SWAP"] == 1, f"scrub counters {counts}"
        self.baskets_to_check = [self.basket, 1, 1023]


@pyuvm.test()
class TableCommandAtResetTest(ScrubTest):
    """R16: a table command in the first cycle after reset is ignored as busy, and takes effect after init."""

    entry = 5

    async def before_reset(self):
        self.dut.s_axil_bready.value = 1

    async def scenario(self):
        dut = self.dut
        host = self.env.host
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 4)
        command = self.entry | (INDIRECT << 16) | (OP_WRITE << 20)

        # Hold the bus model's write channels idle while the write is driven by hand from the first cycle
        channels = (host.axil.write_if.aw_channel, host.axil.write_if.w_channel)
        for channel in channels:
            channel.assert_reset(True)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await Timer(10, "ps")
        dut.s_axil_awaddr.value = REGISTERS["TBL_CMD"]
        dut.s_axil_wdata.value = command
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_awvalid.value = 1
        dut.s_axil_wvalid.value = 1
        dut.s_axil_bready.value = 1
        taken = None
        for cycle in range(16):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if bit(dut.s_axil_awready) and bit(dut.s_axil_wready):
                taken = cycle
                break
        await RisingEdge(dut.clk)
        dut.s_axil_awvalid.value = 0
        dut.s_axil_wvalid.value = 0
        for channel in channels:
            channel.assert_reset(False)
        for _ in range(8):
            await RisingEdge(dut.clk)
        host.axil.write_if.b_channel.clear()
        assert taken is not None, "TBL_CMD write not accepted after reset"
        self.say(f"TBL_CMD written {taken} cycles after reset")
        status = await host.read("TBL_STATUS")
        init = await host.read("STATUS")
        self.say(f"TBL_STATUS {status:#x}, STATUS {init:#x}")
        assert status & TBL_BUSY and status & TBL_IGNORED, f"TBL_STATUS {status:#x}: command not refused as busy"
        assert not init & STATUS_INIT_DONE, "init already done"
        await host.wait_init()
        _, word = await host.table(INDIRECT, OP_READ, self.entry)
        assert word & 3 == self.entry % 4, f"indirection entry {self.entry} reads {word & 3} after the refused write"

        # The same command after the sweep takes effect
        await host.write("TBL_DATA0", 0)
        host.data_cache = [None] * 6
        await host.write("TBL_CMD", command)
        await ClockCycles(dut.clk, 20)
        status = await host.read("TBL_STATUS")
        _, word = await host.table(INDIRECT, OP_READ, self.entry)
        self.say(f"after init: TBL_STATUS {status:#x}, entry {self.entry} selects slice {word & 3}")
        assert not status & TBL_IGNORED and word & 3 == 0, "the command after init did not take effect"

    async def final_checks(self):
        return []


@pyuvm.test()
class OutOfOrderListTest(ScrubTest):
    """Scrubber lists out of order or past the last leg count ORDER and are skipped without a check."""

    async def scenario(self):
        u = self.universe = pass_universe(45, baskets=6, disabled=(1,))
        await self.fast_bring_up(u)
        await self.open_prices(["E", "L", "M", "N"])
        host = self.env.host
        scrub = u.scrub_tables()

        # Basket 1 with two entries swapped, basket 2 with a leg index past the slice
        swapped = scrub.entries(0, 1)
        first = scrub.baskets[0][1].first
        await host.write_scrub_entry(0, first, swapped[1].slice, swapped[1].leg, swapped[1])
        await host.write_scrub_entry(0, first + 1, swapped[0].slice, swapped[0].leg, swapped[0])
        past = scrub.entries(0, 2) + [sorted_entries([(3, 2600, Entry(2, 7, False))])[0]]
        start = SCRUB_ENTRIES - len(past)
        for offset, entry in enumerate(past):
            await host.write_scrub_entry(0, start + offset, entry.slice, entry.leg, entry)
        await host.write_scrub_basket(0, 2, scrub.cash(0, 2), start, len(past))

        # A corrupt row in basket 1 shows that its pass made no check
        await self.locate_nav([1])
        await self.corrupt_nav(1)
        await self.scrub_on()
        await self.wait_status(lambda b, is_open, _: b >= 8, 60_000, "the scrubber past basket 8")
        counts = await self.counts()
        assert counts["ORDER"] == 2, f"two baskets out of order: {counts}"
        assert counts["CORRECT"] == 0 and counts["PASS"] >= 4, f"scrub counters {counts}"
        nav = signed80(await host.read_nav_bid(1))
        assert abs(nav) >= 1 << (CORRUPT_BIT - 1), f"basket 1 was corrected although out of order ({nav:#x})"
        ram, address, offset = self.nav_field[1]
        ram.write(address, ram.read(address) ^ (1 << (offset + CORRUPT_BIT)))
        status = await host.read("IRQ_STATUS")
        assert not status & IRQ_SCRUB_CORRECT, f"IRQ_STATUS {status:#x} shows a correction"
        self.baskets_to_check = list(range(6))


@pyuvm.test()
class LargestListSwapTest(ScrubTest):
    """The swap of a basket whose new list has 10,240 legs while its legs tick at line rate on both venues."""

    basket = 0
    cycle_budget = 900_000
    idle_budget = 60_000
    ticking_per_slice = 24
    late = []

    def build(self):
        u = Universe(seed=51)
        rng = u.rng
        names = []
        for slice_index in range(4):
            for index in range(LARGEST // 4):
                name = f"S{slice_index}L{index}"
                u.instrument(name, index % 2, index % 8, slice_index=slice_index)
                names.append(name)
        etf = names[0]
        members = [(name, rng.choice([-1, 1]) * rng.randint(1, (1 << 31) - 1), rng.random() < 0.2)
                   for name in names[1:]]
        plan = u.basket(self.basket, [], None, 1, -(10 ** 15), BasketConfig(False))
        plan.members1 = members
        plan.cash1 = 10 ** 15 + 12345
        plan.cu1 = 1000
        tables = u.build_tables()

        # The ETF entry is only on the new set
        leg = tables.legs[(u.instruments[etf].slice, u.instruments[etf].leg)]
        leg.config.lists = (leg.config.lists[0], leg.config.lists[1] + (Entry(self.basket, 1000, True, True),))
        tables._index = None
        for name in names:
            item = u.instruments[name]
            state = tables.legs[(item.slice, item.leg)]
            state.bid = P + rng.randint(-90_000, 90_000)
            state.ask = state.bid + rng.randint(0, 500)
            state.reference = state.bid
            state.reference_valid = True
            state.has_price = True
        scrub = ScrubTables()
        pairs = [(u.instruments[name].slice, u.instruments[name].leg, Entry(self.basket, w, c))
                 for name, w, c in members]
        pairs.append((u.instruments[etf].slice, u.instruments[etf].leg, Entry(self.basket, 1000, True, True)))
        scrub.load(1, self.basket, plan.cash1, sorted_entries(pairs), 0)
        ticking = [n for n in names if int(n.split("L")[1]) < self.ticking_per_slice]
        return u, tables, scrub, ticking

    async def preload(self, u, tables, scrub):
        pre = self.preloader
        for (slice_index, leg_index), leg in tables.legs.items():
            lists = leg.config.lists
            pointers = ((0, 0), (leg_index, len(lists[1])))
            pre.write(f"leg_config{slice_index}", leg_index, leg_config_word(leg.config, pointers))
            pre.write(f"leg_state{slice_index}", leg_index,
                      leg_state_word(leg.bid, leg.ask, leg.reference, counted_fresh=leg.fresh))
            if lists[1]:
                pre.write(f"list1_{slice_index}", leg_index, list_row_word(lists[1][0]))
        word = scrub.baskets[1][self.basket]
        for index in range(word.count):
            pre.write("scrub_list1", index, scrub_entry_word(scrub.lists[1][index]))
        pre.write("scrub_basket1", self.basket, scrub_basket_word(word.cash, word.first, word.count))

    async def scenario(self):
        host = self.env.host
        u, tables, scrub, ticking = self.build()
        self.universe = u
        await host.wait_init()
        self.preloader = Preloader(self.dut, host, self.say)
        for slice_index in range(4):
            await self.preloader.locate_slice_tables(slice_index)
        await self.preloader.locate_scrub_tables()
        await self.preload(u, tables, scrub)
        self.say(f"{len(tables.legs)} legs, their lists and {scrub.baskets[1][self.basket].count} scrubber entries "
                 f"preloaded")
        for lane in range(4):
            await host.write(f"LANE_FILTER{lane}", u.filters[lane].udp_port)
        await host.write("GAP_HOLD", u.gap_hold)
        for name in ticking:
            item = u.instruments[name]
            await quick_insert(host, item.slice, item.ident, item.leg)
        plan = u.baskets[self.basket]
        await host.write_basket_config(self.basket, plan.config)
        await host.init_basket(self.basket, plan.cash, 0)
        await host.write("LANE_CTRL", 0xF)
        await host.write("CTRL", CTRL_TRIGGER_ENABLE)
        self.model = InavModel(tables, u.filters)
        self.env.board.start(self.model, self.exact)
        self.say(f"bring-up done, {len(ticking)} ticking legs inserted")

        # Line-rate ticks on both venues, then the swap
        rng = random.Random(52)
        by_venue = [[n for n in ticking if u.instruments[n].venue == venue] for venue in range(2)]
        items = []
        frames = pass_bound(LARGEST) // 10 + 200
        for _ in range(frames):
            for venue in range(2):
                name = rng.choice(by_venue[venue])
                mid = P + rng.randint(-90_000, 90_000)
                records = [u.quote(name, mid, mid + rng.randint(0, 300))]
                for lane in (2 * venue, 2 * venue + 1):
                    items.append(self.item(lane, u.frame(lane, records), idle_after=None))
        self.line_rate()
        await self.send(items, wait=False)
        await ClockCycles(self.dut.clk, 300)
        watch = self.watch(period=4)
        await ClockCycles(self.dut.clk, 40)
        start = cycle_now()
        await host.write("CTRL", CTRL_TRIGGER_ENABLE | CTRL_SWAP_START)
        self.model.rebuild(self.basket, 1, plan.cash1)
        seen = False
        while cycle_now() - start < 300_000:
            active = bool(await host.read("STATUS") & STATUS_SWAP_ACTIVE)
            seen = seen or active
            if seen and not active:
                break
            await ClockCycles(self.dut.clk, 256)
            self.watchdog.progress()
        watch.stop()
        self.say(f"swap of every basket took {cycle_now() - start} cycles")
        assert seen and not active, "the swap did not finish"

        # The pass window comes from the status samples, so a late pass still reaches the basket checks
        self.late = []
        windows = watch.passes(self.basket)
        bound = pass_bound(LARGEST)
        if not windows:
            self.late.append("the pass of the large basket was never seen open in SCRUB_STATUS")
        else:
            opened, closed = windows[0]
            took = closed - opened
            self.say(f"MEASURED swap pass over {LARGEST} entries under line-rate ticks: {took} cycles from open to "
                     f"close (bound {bound})")
            if took > bound:
                self.late.append(f"the pass took {took} cycles, bound {bound}")
        others = [(number, closed - opened) for number, opened, closed in watch.all_passes() if number != self.basket]
        slowest = max(others, key=lambda item: item[1], default=(None, 0))
        self.say(f"{len(others)} passes of empty baskets seen, slowest basket {slowest[0]} at {slowest[1]} cycles "
                 f"(bound {pass_bound(0)})")
        if slowest[1] > pass_bound(0):
            self.late.append(f"the pass of empty basket {slowest[0]} took {slowest[1]} cycles")
        await self.quiesce()
        self.full_rate()
        counts = await self.counts()
        assert counts["SWAP"] == 1 and counts["ORDER"] == 0, f"scrub counters {counts}"
        self.baskets_to_check = [self.basket, 1, 1023]

    async def final_checks(self):
        return self.late + await super().final_checks()
