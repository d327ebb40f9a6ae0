# Top-level tests of the memory protection

import pyuvm
from cocotb.triggers import ClockCycles
from formats import LIST_ROWS, SCRUB_ENTRIES, list_row_word

from bench import TopTest
from ecc_rams import (ECC_STATUS, IRQ_ECC_CORRECTED, IRQ_ECC_UNCORRECTABLE, PATROL_INTERVAL, STATUS_UNCORRECTABLE,
    ProtectionChecks, check_bit, ecc_counter)
from env import cycle_now
from memories import list_layout, symbol_layout
from model import protection as words
from model.protection import LEG_STATE, LIST, SCRUB_BASKET, SCRUB_LIST, SYMBOL, place_fields
from regs import (BASKET_INIT, CTRL_SCRUB_ENABLE, CTRL_TRIGGER_ENABLE, LIST0, LIST1, OP_READ, OP_WRITE,
    SCRUB_BASKET as SCRUB_BASKET_TABLE, SCRUB_LIST0, SYMBOL as SYMBOL_TABLE, TBL_ECC_ERROR, TBL_ERROR, list_entry)
from scenario import Universe
from scrubbing import read_scrub_counters, scrub_basket_word, scrub_entry_word
from steps import P, Steps, pair

# Patrol rounds in rows, and one scanner sweep in cycles on an idle block
SCRUB_PATROL_ROWS = 2 * SCRUB_ENTRIES + 2 * 1_024
PATROL_ROWS = {LIST: 2 * LIST_ROWS, SYMBOL: 2_048, SCRUB_LIST: SCRUB_PATROL_ROWS, SCRUB_BASKET: SCRUB_PATROL_ROWS}
SWEEP = 40_960
ROUND_MARGIN = 2_048

# A patrol read that falls due while the last one is pending is skipped, so at PATROL_INTERVAL 1 a row takes as
# long as one read is in flight. That time is not specified, so it is measured on the first round and taken as
# at most 8 cycles, which covers the 3 to 5 cycles of a table read with an error.
PATROL_ROW_CEILING = 8
SCRUB_WAIT_LIMIT = 300_000


def patrol_position(word):
    """Row of the word in its patrol's order: list set 0 then set 1, way 0 then way 1, scrubber lists then words."""
    if word.memory == LIST:
        return LIST_ROWS * word.set + word.address // 2
    if word.memory == SYMBOL:
        way, bucket, _ = place_fields(word.address)
        return 1_024 * way + bucket
    if word.memory == SCRUB_LIST:
        return SCRUB_ENTRIES * word.set + word.address
    return 2 * SCRUB_ENTRIES + 1_024 * word.set + word.address


def universe(seed):
    """Basket 0 holds L against its ETF E, basket 1 holds K against F, all on their own channels of venue 0.

    L and K sit in slice 1 and E and F in slice 2, so the logs name a slice that is not 0. D comes first
    and holds the disabled basket 2, so that L's leg index and list row are not 0 either.
    """
    u = Universe(seed=seed, gap_hold=400)
    u.instrument("D", 0, 4, slice_index=1)
    u.instrument("L", 0, 0, slice_index=1)
    u.instrument("E", 0, 1, slice_index=2)
    u.instrument("K", 0, 2, slice_index=1)
    u.instrument("F", 0, 3, slice_index=2)
    pair(u, 0, coverage=10)
    pair(u, 1, member="K", etf="F", coverage=10)
    u.basket(2, [("D", 5, False)], "E", 5)
    return u


class EccTest(ProtectionChecks, TopTest, Steps):
    """One protected memory: two correctable errors, their write-back, then an uncorrectable error and its repair."""

    scrubbing = True
    irq_low_checked = False
    cycle_budget = 400_000
    idle_budget = 100_000
    memory = None
    table = None
    patrol_name = None
    seed = 70

    # Bring-up and model bookkeeping
    async def start(self):
        self.late = []
        u = self.universe = universe(self.seed)
        await self.bring_up(u, scrub=True)
        self.model.list_rows = list_layout(u)
        self.model.symbol_places = symbol_layout(u)
        self.scrub = u.scrub_tables()
        host = self.env.host
        await host.write("IRQ_ENABLE", IRQ_ECC_CORRECTED | IRQ_ECC_UNCORRECTABLE)
        for name, bid, ask in (("E", P - 200, P + 50), ("L", P, P + 100), ("F", P - 200, P + 50),
                               ("K", P, P + 100)):
            await self.frame([u.quote(name, bid, ask)])
        await self.quiesce()
        await self.expect_ecc("bring-up")

    # Patrol and scanner rounds
    async def patrol_round(self, what):
        """Runs the patrol until it has found the target word, then for a second round that must count nothing.

        The patrol starts at row 0, so the cycles it took to reach the word give its time per row.
        """
        host = self.env.host
        rows = PATROL_ROWS[self.memory]
        position = patrol_position(self.target()[0])
        limit = rows * PATROL_ROW_CEILING + ROUND_MARGIN
        self.say(f"waiting up to {limit} cycles for {what} to reach row {position}")
        self.model.patrol()

        # Start the patrol and poll until it has read the word, which nothing else reads on an idle block
        before = got = await host.read(ecc_counter(self.memory, "CORRECTED"))
        await host.write(PATROL_INTERVAL, 1)
        start = cycle_now()
        while got == before and cycle_now() - start < limit:
            await ClockCycles(self.dut.clk, 32)
            self.watchdog.progress()
            got = await host.read(ecc_counter(self.memory, "CORRECTED"))
        found = cycle_now() - start
        if got == before:
            self.late.append(f"{what}: CORRECTED still {got} after {found} cycles, {rows} rows")
        row_cycles = min(PATROL_ROW_CEILING, -(-found // (position + 1)))
        self.say(f"MEASURED {what}: row {position} read after {found} cycles, at most {row_cycles} cycles a row")
        await self.expect_ecc("patrol round")
        await self.second_round(rows * row_cycles + ROUND_MARGIN, f"a second {what}")

    async def second_round(self, cycles, what):
        await self.wait_round(cycles, what)

    async def wait_round(self, cycles, what):
        self.say(f"waiting {cycles} cycles for {what}")
        end = cycle_now() + cycles
        while cycle_now() < end:
            await ClockCycles(self.dut.clk, min(2_000, end - cycle_now()))
            self.watchdog.progress()

    # Inhibit and repair
    async def expect_held(self, record, step):
        """Sends a record that would fire a basket, and checks that no trigger leaves and BLOCKED counts it."""
        await self.frame([record])
        assert not [m for m in self.triggers() if m.cycle > cycle_now() - 500], f"a trigger under the {step}"
        await self.expect_blocked(step)
        await self.quiesce()

    async def reopen(self):
        """Waits out the gap inhibit, reopens L with a snapshot and ticks L and F."""
        await self.wait_gap_inhibit()
        u = self.universe
        await self.frame([u.snapshot("L", P, P + 100)])
        await self.frame([u.quote("L", P + 110, P + 210)])
        await self.frame([u.quote("F", P - 200, P + 50)])
        self.baskets_to_check = [0, 1]

    async def clear_and_rebuild(self, baskets=(0, 1)):
        """Clears ECC_STATUS, checks that every basket is rebuilding and lets the scrubber rebuild the given ones."""
        host = self.env.host
        await host.write(ECC_STATUS, STATUS_UNCORRECTABLE)
        assert self.model.clear_ecc_status(), "the model had no uncorrectable status to clear"
        await self.expect_ecc("status cleared")
        for number in baskets + (1023,):
            _, word = await host.table(BASKET_INIT, OP_READ, number | (3 << 10))
            assert word >> 121 & 1, f"basket {number} not rebuilding after the status clear"
        await host.write("CTRL", CTRL_TRIGGER_ENABLE | CTRL_SCRUB_ENABLE)
        waiting = set(baskets)
        start = cycle_now()
        while waiting:
            assert cycle_now() - start < 100_000, f"baskets {sorted(waiting)} still rebuilding"
            for number in sorted(waiting):
                _, word = await host.table(BASKET_INIT, OP_READ, number | (3 << 10))
                if not word >> 121 & 1:
                    self.model.rebuilt(number)
                    waiting.discard(number)
                    self.say(f"basket {number} rebuilt")
            await ClockCycles(self.dut.clk, 64)
            self.watchdog.progress()
        await host.write("CTRL", CTRL_TRIGGER_ENABLE)
        await ClockCycles(self.dut.clk, 2_000)

    async def final_checks(self):
        errors = self.late + await super().final_checks()
        try:
            await self.expect_ecc("end", exact_uncorrectable=False)
        except AssertionError as error:
            errors.append(str(error))
        return errors

    # Steps each memory gives
    def target(self):
        raise NotImplementedError

    async def rewrite(self):
        """Writes the target word through the window as it should be, which the injection can spoil."""
        raise NotImplementedError

    async def read_target(self, step):
        """Makes the memory's reader read the target word once, by default with two ticks of L."""
        u = self.universe
        await self.frame([u.quote("L", P + 100, P + 200)])
        await self.frame([u.quote("L", P, P + 100)])

    async def write_back(self):
        """Lets the owner write the corrected word back, then checks that a later round finds nothing."""
        await self.patrol_round(self.patrol_name)
        await self.env.host.write(PATROL_INTERVAL, 0)

    async def lose(self):
        """Reads the word with two flipped bits and checks the action of the memory."""
        raise NotImplementedError

    async def repair(self):
        raise NotImplementedError

    async def before_write(self):
        pass

    async def scenario(self):
        await self.start()
        data_bit = 9
        for step, bits in (("data bit", (data_bit,)), ("check bit", (check_bit(self.memory),))):
            await self.inject(self.table, *bits)
            await self.rewrite()
            assert await self.injection_used(), "ECC_INJECT still armed after the write"
            await self.read_target(step)
            await self.expect_ecc(f"{step} corrected")
        await self.write_back()
        await self.expect_ecc("written back")

        await self.inject(self.table, 3, 20)
        await self.before_write()
        await self.rewrite()
        await self.lose()
        await self.repair()
        self.say("repaired")


class ListEntryTest(EccTest):
    """A membership list entry of basket 0 on the walk of leg L."""

    memory = LIST
    table = LIST0
    patrol_name = "fan-out patrol round"
    weight_set = 0

    def target(self):
        key = self.key("L")
        first = self.model.list_rows[(*key, self.weight_set)]
        return (words.list_entry(key[0], self.weight_set, first, 0), words.list_entry(key[0], self.weight_set,
                                                                                    first, 1))

    async def rewrite(self):
        entries = self.universe.lists[self.weight_set]["L"]
        entry = self.target()[0]
        await self.env.host.write_list_row(entry.slice, self.weight_set, entry.address // 2, entries[0],
                                           entries[1] if len(entries) > 1 else None)
        self.model.protection.write(self.table, self.target())

    async def lose(self):
        u = self.universe
        await self.frame([u.quote("L", P + 100, P + 200)])
        await self.expect_ecc("entry lost")
        await self.expect_held(u.quote("E", P - 300, P - 10), "inhibit")

    async def repair(self):
        await self.rewrite()
        await self.clear_and_rebuild()
        u = self.universe
        await self.frame([u.quote("L", P + 110, P + 210)])
        await self.frame([u.quote("L", P, P + 100)])
        self.baskets_to_check = [0, 1]


@pyuvm.test()
class ListSet0Test(ListEntryTest):
    pass


@pyuvm.test()
class ListSet1Test(ListEntryTest):
    """A row of weight set 1, which no walk reads outside a swap, read by the host and the patrol."""

    table = LIST1
    weight_set = 1
    row = 300
    seed = 71

    def target(self):
        slice_index = self.key("L")[0]
        return (words.list_entry(slice_index, 1, self.row, 0), words.list_entry(slice_index, 1, self.row, 1))

    def entries(self):
        return (self.universe.lists[0]["L"][0], self.universe.lists[0]["K"][0])

    async def rewrite(self):
        first, second = self.entries()
        await self.env.host.write_list_row(self.key("L")[0], 1, self.row, first, second)
        self.model.protection.write(self.table, self.target())

    async def host_read(self):
        host = self.env.host
        status, word = await host.table(LIST1, OP_READ, self.row, self.key("L")[0])
        self.model.protection.read(*self.target())
        return status, word

    async def read_target(self, step):
        status, word = await self.host_read()
        first, second = self.entries()
        expected = list_row_word(first, second)
        assert word == expected and not status & (TBL_ERROR | TBL_ECC_ERROR), \
            f"{step}: list row read {word:#x} status {status:#x}, expected {expected:#x}"

    async def before_write(self):
        await self.env.host.table(LIST1, OP_READ, self.row, self.key("L")[0])
        self.model.protection.read(*self.target())
        assert not await self.injection_used(), "a read used up the injection"

    async def lose(self):
        status, word = await self.host_read()
        first, second = self.entries()
        stored = list_row_word(list_entry(first) ^ (1 << 3) ^ (1 << 20), second)
        assert status & TBL_ECC_ERROR and not status & TBL_ERROR, f"list row read status {status:#x}"
        assert word == stored, f"list row read {word:#x}, expected the stored data {stored:#x}"
        await self.expect_ecc("row read with two flipped bits")
        await self.expect_held(self.universe.quote("L", P + 100, P + 200), "inhibit")

    async def repair(self):
        await self.rewrite()
        await self.clear_and_rebuild()
        u = self.universe
        await self.frame([u.quote("L", P, P + 100)])
        await self.frame([u.quote("L", P + 110, P + 210)])
        self.baskets_to_check = [0, 1]


class LegWordTest(EccTest):
    """A leg word of L, read by L's records and written back by the staleness scanner."""

    seed = 72

    def target(self):
        key = self.key("L")
        return ((words.leg_state if self.memory == LEG_STATE else words.leg_config)(*key),)

    async def write_back(self):
        await self.wait_round(SWEEP + ROUND_MARGIN, "a scanner sweep")
        self.model.scanner_sweep()
        await self.expect_ecc("scanner sweep")
        await self.wait_round(SWEEP + ROUND_MARGIN, "a second scanner sweep")

    async def lose(self):
        u = self.universe
        await self.frame([u.quote("L", P + 100, P + 200)])

        # The scanner may also read the word before the repair, once a sweep
        await self.expect_ecc("record lost", exact_uncorrectable=False)
        await self.expect_held(u.quote("F", P - 300, P - 10), "inhibit")

    async def repair(self):
        await self.rewrite_clean()
        self.model.counters.maybe(("ecc", self.memory, "UNCORRECTABLE"), 2)
        await self.clear_and_rebuild()
        await self.reopen()

    async def rewrite_clean(self):
        await self.rewrite()


@pyuvm.test()
class SymbolTest(EccTest):
    """The place of L's ID, read by its lookups and written back by the lookup patrol."""

    memory = SYMBOL
    table = SYMBOL_TABLE
    patrol_name = "lookup patrol round"
    seed = 73

    def target(self):
        slice_index, _ = self.key("L")
        ident = self.universe.instruments["L"].ident
        return (words.symbol_place(slice_index, *self.model.symbol_places[(slice_index, ident)]),)

    async def rewrite(self):
        slice_index, leg = self.key("L")
        ident = self.universe.instruments["L"].ident
        place = self.target()[0]

        # A symbol write may read its bucket row to keep the other slot, and then counts what it finds there
        state = self.model.protection.state(place)
        if state != words.CLEAN:
            self.model.counters.maybe(("ecc", SYMBOL, "CORRECTED" if state == words.CORRECTED else "UNCORRECTABLE"))
        await self.env.host.table(SYMBOL_TABLE, OP_WRITE, place.address, slice_index, ident | leg << 64 | 1 << 76)
        self.model.protection.write(self.table, self.target())

    async def lose(self):
        u = self.universe
        await self.frame([u.quote("L", P + 100, P + 200)])
        await self.expect_ecc("record lost")
        await self.expect_held(u.quote("F", P - 300, P - 10), "gap inhibit")

    async def repair(self):
        await self.rewrite()
        await self.reopen()


class ScrubWordTest(EccTest):
    """A scrubber table word of basket 1, read by the host, the passes and the scrubber's patrol."""

    basket = 1
    patrol_name = "scrubber patrol round"
    seed = 74
    cycle_budget = 500_000

    async def read_target(self, step):
        status, word = await self.env.host.table(*self.read_command())
        self.model.protection.read(*self.target())
        assert word == self.data() and not status & (TBL_ERROR | TBL_ECC_ERROR), \
            f"{step}: read {word:#x} status {status:#x}, expected {self.data():#x}"

    async def second_round(self, cycles, what):
        # Read the word back instead when the pace was not measured, because a scrubber round at the ceiling
        # would outrun the cycle budget
        if cycles <= SCRUB_WAIT_LIMIT:
            await self.wait_round(cycles, what)
            return
        self.say(f"{what} would take {cycles} cycles, reading the written-back word instead")
        await self.read_target("written back")

    async def lose(self):
        host = self.env.host
        status, word = await host.table(*self.read_command())
        self.model.protection.read(*self.target())
        stored = self.data() ^ (1 << 3) ^ (1 << 20)
        assert status & TBL_ECC_ERROR and word == stored, \
            f"read of the bad word: {word:#x} status {status:#x}, expected {stored:#x} with ECC_ERROR"
        await self.expect_ecc("host read")

        # Passes over the basket end without a check, the status stays clear and triggers still fire
        before = await host.read(ecc_counter(self.memory, "UNCORRECTABLE"))
        scrub = await read_scrub_counters(host)
        await host.write("CTRL", CTRL_TRIGGER_ENABLE | CTRL_SCRUB_ENABLE)
        await self.wait_round(4_000, "passes over the bad word")
        await host.write("CTRL", CTRL_TRIGGER_ENABLE)
        await ClockCycles(self.dut.clk, 2_000)
        self.model.counters.maybe(("ecc", self.memory, "UNCORRECTABLE"), 10 ** 6)
        after = await host.read(ecc_counter(self.memory, "UNCORRECTABLE"))
        counts = await read_scrub_counters(host)
        self.say(f"scrubber over the bad word: UNCORRECTABLE {before} -> {after}, scrub counters {counts}")
        assert after > before, "no pass read the bad word"
        assert counts["CORRECT"] == scrub["CORRECT"], f"a pass over the bad word made a check: {counts}"
        u = self.universe
        await self.frame([u.quote("L", P + 100, P + 200)])
        await self.expect_ecc("passes", exact_uncorrectable=False)

    async def repair(self):
        await self.rewrite()
        await self.read_target("rewritten")
        await self.expect_ecc("rewritten", exact_uncorrectable=False)
        u = self.universe
        await self.frame([u.quote("L", P, P + 100)])
        self.baskets_to_check = [0, 1]


@pyuvm.test()
class ScrubListTest(ScrubWordTest):
    memory = SCRUB_LIST
    table = SCRUB_LIST0

    def index(self):
        return self.scrub.baskets[0][self.basket].first

    def target(self):
        return (words.scrub_entry(0, self.index()),)

    def data(self):
        return scrub_entry_word(self.scrub.lists[0][self.index()])

    def read_command(self):
        return SCRUB_LIST0, OP_READ, self.index()

    async def rewrite(self):
        entry = self.scrub.lists[0][self.index()]
        await self.env.host.write_scrub_entry(0, self.index(), entry.slice, entry.leg, entry)
        self.model.protection.write(self.table, self.target())


# Run by the long bench top_ecc_soak, because the patrol reaches the basket words only after both sets' lists
class ScrubBasketCase(ScrubWordTest):
    memory = SCRUB_BASKET
    table = SCRUB_BASKET_TABLE

    def target(self):
        return (words.scrub_basket(0, self.basket),)

    def data(self):
        word = self.scrub.baskets[0][self.basket]
        return scrub_basket_word(word.cash, word.first, word.count)

    def read_command(self):
        return SCRUB_BASKET_TABLE, OP_READ, self.basket

    async def rewrite(self):
        word = self.scrub.baskets[0][self.basket]
        await self.env.host.write_scrub_basket(0, self.basket, word.cash, word.first, word.count)
        self.model.protection.write(self.table, self.target())
