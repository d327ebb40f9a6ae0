# Top-level test, a full book with FX entries through a rebuild round and a swap

import random

import pyuvm
from cocotb.triggers import ClockCycles

from env import cycle_now
from formats import LIST_ENTRIES, SCRUB_ENTRIES
from fxbook import EURUSD, GBPUSD, USDJPY_AS_JPY, check_groups, etf_entry, fx_entry, normal_entry
from model import Basket, BasketConfig, InavModel, Leg, LegConfig, ScrubTables, Tables, sorted_entries
from regs import CTRL_SWAP_START, CTRL_TRIGGER_ENABLE, STATUS_SWAP_ACTIVE
from scenario import Universe
from scrubbase import NEVER, ScrubTest
from scrubbing import (Preloader, leg_config_word, leg_state_word, list_row_word, quick_insert, read_status,
                       scrub_basket_word, scrub_entry_word)
from steps import P

BASKETS = 1024
WEIGHTS = 32_768
NORMAL_LEGS = 2048
PER_BASKET = WEIGHTS // BASKETS
ETF_LEGS = 32
FX_RATES = (EURUSD, USDJPY_AS_JPY, GBPUSD, 91_234_567, 15_432_100, 6_789_012, 74_321_987)

# Normal legs per slice, so that every slice holds 10,240 entries of each set with the FX legs on slices 0 to 3,
# 0 to 2 again
FX_SLICES = (0, 1, 2, 3, 0, 1, 2)
NORMAL_PER_SLICE = (496, 496, 496, 560)
ETF_PER_SLICE = 8


class FullBook:
    """1,024 baskets of 32 weights each, with the ETF entry and seven FX entries per basket in both sets."""

    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.universe = Universe(seed=seed)
        self.tables = Tables(self.universe.hash_seed)
        self.tables.indirect = list(self.universe.indirect)
        self.scrub = ScrubTables()
        self.lists = {}
        self.cash = [{}, {}]
        self._legs()
        for weight_set in (0, 1):
            self._baskets(weight_set)
        self._tables()

    def _legs(self):
        u, rng = self.universe, self.rng
        self.normal = []
        for slice_index, count in enumerate(NORMAL_PER_SLICE):
            for index in range(count):
                name = f"N{slice_index}_{index}"
                u.instrument(name, index % 2, index % 4, slice_index=slice_index)
                self.normal.append(name)
        rng.shuffle(self.normal)
        self.etfs = []
        for index in range(ETF_LEGS):
            name = f"ETF{index}"
            u.instrument(name, index % 2, 4, slice_index=index // ETF_PER_SLICE)
            self.etfs.append(name)
        self.fx = []
        for index, slice_index in enumerate(FX_SLICES):
            name = f"X{index}"
            u.instrument(name, index % 2, 5, reference=FX_RATES[index], band=1 << 30, slice_index=slice_index)
            self.fx.append(name)
        for name in u.instruments:
            self.lists[name] = ([], [])

    def _baskets(self, weight_set):
        rng = self.rng
        for number in range(BASKETS):
            first = PER_BASKET * (number % (NORMAL_LEGS // PER_BASKET))
            chosen = self.normal[first:first + PER_BASKET]
            binding = dict(zip(range(1, 8), rng.sample(self.fx, 7)))
            for name in chosen:
                weight = rng.choice((1, -1)) * (rng.randint(1, 40_000) if rng.random() < 0.9
                                                else rng.randint(1 << 30, (1 << 31) - 1))
                group = rng.randrange(8)
                self.lists[name][weight_set].append(normal_entry(number, weight, rng.random() < 0.2, group))
            cu = rng.randint(1, 90)
            self.lists[self.etfs[number % ETF_LEGS]][weight_set].append(etf_entry(number, cu))
            for group, name in binding.items():
                self.lists[name][weight_set].append(fx_entry(number, group))
            self.cash[weight_set][number] = rng.randint(-10 ** 15, 10 ** 15)

    def _tables(self):
        u, rng, tables = self.universe, self.rng, self.tables
        for name, item in u.instruments.items():
            lists = tuple(tuple(sorted(entries, key=lambda entry: entry.basket)) for entries in self.lists[name])
            config = LegConfig(item.venue, item.channel, item.band, 0, lists)
            leg = Leg(config, reference=item.reference, reference_valid=True)
            if name in self.fx:
                leg.bid = item.reference + rng.randint(-100_000, 100_000)
            else:
                leg.bid = P + rng.randint(-90_000, 90_000)
            leg.ask = leg.bid + rng.randint(0, 500)
            leg.reference = leg.bid
            leg.has_price = True
            tables.legs[(item.slice, item.leg)] = leg
            tables.symbols[item.ident] = (item.slice, item.leg)
        for number in range(BASKETS):
            basket = tables.baskets[number] = Basket(BasketConfig(True, NEVER, NEVER, 0))
            basket.cash = self.cash[0][number]
        tables._index = None

        # Basket-major lists, each basket in slice and leg order
        for weight_set in (0, 1):
            pairs = {number: [] for number in range(BASKETS)}
            for name, item in u.instruments.items():
                for entry in self.lists[name][weight_set]:
                    pairs[entry.basket].append((item.slice, item.leg, entry))
            index = 0
            for number in range(BASKETS):
                index = self.scrub.load(weight_set, number, self.cash[weight_set][number],
                                        sorted_entries(pairs[number]), index)
            assert index == SCRUB_ENTRIES, f"set {weight_set}: {index} basket-major entries"

    def rows(self):
        """Leg-major rows of each slice and set, each list from a row of its own, and each leg's pointers."""
        placed = {}
        used = [[0] * 4, [0] * 4]
        for name, item in self.universe.instruments.items():
            pointers = []
            for weight_set in (0, 1):
                first = used[weight_set][item.slice]
                count = len(self.lists[name][weight_set])
                used[weight_set][item.slice] += (count + 1) // 2
                pointers.append((first, count))
            placed[name] = tuple(pointers)
        for weight_set in (0, 1):
            for slice_index in range(4):
                entries = 2 * used[weight_set][slice_index]
                assert entries <= LIST_ENTRIES, f"set {weight_set} slice {slice_index}: {entries} entries"
        return placed, used


@pyuvm.test()
class FullBookTest(ScrubTest):
    """A full book of 32,768 weights with every basket's ETF entry and seven FX entries, rebuilt by the scrubber,
    ticked on an FX leg and swapped, and compared with the model after each step."""

    cycle_budget = 3_000_000
    idle_budget = 150_000
    sample = tuple(range(0, BASKETS, 41)) + (1023,)

    async def preload(self, book):
        pre = self.preloader
        placed, used = book.rows()
        u = book.universe
        for name, item in u.instruments.items():
            leg = book.tables.legs[(item.slice, item.leg)]
            pre.write(f"leg_config{item.slice}", item.leg, leg_config_word(leg.config, placed[name]))
            pre.write(f"leg_state{item.slice}", item.leg,
                      leg_state_word(leg.bid, leg.ask, leg.reference, counted_fresh=leg.fresh))
            for weight_set in (0, 1):
                first, count = placed[name][weight_set]
                entries = leg.config.lists[weight_set]
                for index in range(0, count, 2):
                    second = entries[index + 1] if index + 1 < count else None
                    pre.write(f"list{weight_set}_{item.slice}", first + index // 2,
                              list_row_word(entries[index], second))
        for weight_set in (0, 1):
            for number, word in book.scrub.baskets[weight_set].items():
                pre.write(f"scrub_basket{weight_set}", number, scrub_basket_word(word.cash, word.first, word.count))
            for index in range(SCRUB_ENTRIES):
                pre.write(f"scrub_list{weight_set}", index, scrub_entry_word(book.scrub.lists[weight_set][index]))
        self.say(f"preloaded {len(u.instruments)} legs, list rows per slice {used}, {SCRUB_ENTRIES} basket-major "
                 f"entries per set")

    async def scenario(self):
        host = self.env.host
        book = FullBook(91)
        u = self.universe = book.universe
        await host.wait_init()
        self.preloader = Preloader(self.dut, host, self.say)
        for slice_index in range(4):
            await self.preloader.locate_slice_tables(slice_index)
        await self.preloader.locate_scrub_tables()
        await self.preloader.locate_basket_configs()
        await self.preload(book)
        for lane in range(4):
            await host.write(f"LANE_FILTER{lane}", u.filters[lane].udp_port)
        await host.write("GAP_HOLD", u.gap_hold)
        for name in book.fx:
            item = u.instruments[name]
            await quick_insert(host, item.slice, item.ident, item.leg)

        # Every row starts at its cash and rebuilding, so the first round rebuilds every basket
        model = InavModel(book.tables, u.filters)
        for number in range(BASKETS):
            basket = book.tables.baskets[number]
            self.preloader.write_basket_config(number, basket.config)
            critical = book.tables.critical_count(number)
            await host.init_basket(number, basket.cash, critical, rebuilding=True)
            model.initialize(number, basket.cash, critical, rebuilding=True)
            self.watchdog.progress()
        await host.write("LANE_CTRL", 0xF)
        await host.write("CTRL", CTRL_TRIGGER_ENABLE)
        self.model = model
        model.clock = cycle_now
        model.gap_hold = u.gap_hold
        self.env.board.start(model, self.exact)
        self.say("bring-up done, every basket rebuilding")

        # Rebuild round
        await self.scrub_on()
        took = await self.full_round("rebuild round")
        for number in range(BASKETS):
            model.rebuilt(number)
        await host.write("CTRL", CTRL_TRIGGER_ENABLE)
        await self.compare("after the rebuild round")
        counts = await self.counts()
        assert counts["FX_LIST"] == 0 and counts["ORDER"] == 0, f"scrub counters {counts}"
        self.say(f"MEASURED full book: rebuild round of {BASKETS} baskets and {SCRUB_ENTRIES} entries took {took} "
                 f"cycles")

        # One tick of each FX leg walks its 1,024 entries
        for index, name in enumerate(book.fx):
            item = u.instruments[name]
            leg = book.tables.legs[(item.slice, item.leg)]
            rate = leg.bid + 1_000 * (index + 1)
            await self.frame([u.quote(name, rate, rate + 300)], lanes=(2 * item.venue,), settle=1500)
        await self.quiesce()
        await self.compare("after a tick of every FX leg")

        # Swap to set 1
        start = cycle_now()
        await host.write("CTRL", CTRL_TRIGGER_ENABLE | CTRL_SWAP_START)
        seen = False
        while cycle_now() - start < 1_500_000:
            active = bool(await host.read("STATUS") & STATUS_SWAP_ACTIVE)
            seen = seen or active
            if seen and not active:
                break
            await ClockCycles(self.dut.clk, 256)
            self.watchdog.progress()
        assert seen and not active, "the swap did not finish"
        self.say(f"MEASURED full book: swap of {BASKETS} baskets took {cycle_now() - start} cycles")
        await self.quiesce()
        for number in range(BASKETS):
            model.rebuild(number, 1, book.cash[1][number])
        counts = await self.counts()
        assert counts["SWAP"] == 1 and counts["FX_LIST"] == 0 and counts["ORDER"] == 0, f"scrub counters {counts}"
        await self.compare("after the swap")
        self.baskets_to_check = list(self.sample)

    async def full_round(self, label):
        """Waits until the scrubber's cursor has gone round every basket once from where it is now."""
        start = cycle_now()
        origin, _, _ = await read_status(self.env.host)
        wrapped = False
        last = origin
        while True:
            await ClockCycles(self.dut.clk, 64)
            self.watchdog.progress()
            number, _, _ = await read_status(self.env.host)
            wrapped = wrapped or number < last
            last = number
            if wrapped and (number > origin or origin == BASKETS - 1):
                return cycle_now() - start
            assert cycle_now() - start < 1_500_000, f"{label}: the scrubber's cursor is at {number}"

    async def compare(self, label):
        errors = await self.check_baskets(list(self.sample))
        errors += await check_groups(self, list(self.sample))
        chosen, self.baskets_to_check = self.baskets_to_check, list(range(BASKETS))
        errors += await self.check_nav_stream()
        self.baskets_to_check = chosen
        assert not errors, f"{label}: {len(errors)} errors, first: {errors[0]}"
        self.say(f"{label}: {len(self.sample)} baskets read and every basket's NAV message match the model")
