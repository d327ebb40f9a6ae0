# Spoiling table commands between a scrub check and its application

import itertools
import random
from dataclasses import replace

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from bank_types import FIX, FIX_ABORT, FIX_CHECK, FIX_DONE
from bench import bit
from env import cycle_now
from formats import SCRUB_ENTRIES
from model import BasketConfig, sorted_entries
from model.hashes import slice_hash
from model.state import Entry
from regs import (BASKET_INIT, BASKET_INIT_WORD, INDIRECT, LEG_CONFIG, LEG_CONFIG_WORD, LIST0, OP_DELETE,
                  OP_INSERT, OP_READ, OP_WRITE, REGISTERS, SCRUB_BASKET, SCRUB_LIST0, SYMBOL, SYMBOL_SEARCH,
                  TBL_BUSY, TBL_ERROR, TBL_IGNORED, TBL_TIMEOUT, list_entry)
from scenario import Universe
from scrubbase import NEVER, ScrubTest, counter
from scrubbing import quick_insert, read_status, scrub_basket_word, scrub_entry_word
from steps import P
from trig import pack, unpack

TARGET = 1
FIRING_BASKET = 1015
FIRE_AT = 5_000
FIRE_STEP = 2 * FIRE_AT
EXTRA_PER_SLICE = 300
EXTRA_LEG = 100
READ_WAIT = 3_000
REOPEN_GAP = 200
SETTLE = 300
DRAIN_WAIT = 600
LAST_OFFSET = 96
SPARE_ROW = 5_000
SPARE_LEG = 2_000
TICK = 37
BANKS = 8
CHECK_STALL = 100


def window_universe(seed):
    """One target basket on L, M, N and the ETF E, one leg per slice, and a basket on Z that fires either side."""
    u = Universe(seed=seed)
    rng = u.rng
    u.instrument("L", 0, 0, slice_index=0)
    u.instrument("M", 1, 0, slice_index=1)
    u.instrument("E", 0, 1, slice_index=2)
    u.instrument("N", 1, 1, slice_index=3)
    u.instrument("Z", 1, 5)
    u.instrument("Y", 1, 6)
    members = [("L", rng.randint(1, 40_000), True), ("M", -rng.randint(1, 40_000), False),
               ("N", rng.randint(1, 40_000), False)]
    u.basket(TARGET, members, "E", rng.randint(1, 90), 10 ** 9, BasketConfig(False, NEVER, NEVER, 0))
    u.basket(FIRING_BASKET, [("Z", 1, False)], "Y", 1, 0, BasketConfig(True, FIRE_AT, FIRE_AT, 0))
    return u


def fix_port(dut, bank):
    # Prefer the interface instance of the top; fall back to the bank's own port
    try:
        port = dut.bank_fix[bank]
        port.req_ready
        return port
    except (AttributeError, IndexError, TypeError):
        return dut.g_bank[bank].u_bank.fix


class CheckStall:
    """Holds the check port of a basket's bank not ready for a number of cycles once that basket's check is offered.

    Holding ready low is a legal stall of a valid/ready port. It stands for a bank whose update pipeline has stopped
    on a full trigger queue, which the ports cannot bring about here, because the pass's drain barrier waits for
    every trigger to leave before the check is sent. A check held past the background port's 64-cycle bound is
    applied after a row initialization dispatched behind it.
    """

    def __init__(self, dut, basket, cycles):
        self.clk = dut.clk
        self.port = fix_port(dut, basket % BANKS)
        # Force through the bound sng_fix_stall, because Verilator's VPI refuses to force a signal not marked
        # forceable in the RTL
        self.stall_bits = dut.u_fix_stall.stall
        self.mask = 1 << (basket % BANKS)
        self.basket = basket
        self.cycles = cycles
        self.task = None
        self.forced = False

    def start(self):
        self.offered = self.released = self.applied = None
        self.taken_while_held = False
        self.task = cocotb.start_soon(self._run())

    async def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None
        if self.forced:
            await FallingEdge(self.clk)
            self.stall_bits.value = 0
            self.forced = False

    def _offer(self):
        if bit(self.port.req_valid) != 1:
            return None
        fields = FIX.unpack(int(self.port.req.value))
        return fields["op"] if fields["basket"] == self.basket else None

    def _answered(self):
        return bit(self.port.done_valid) == 1 and FIX_DONE.unpack(int(self.port.done.value))["op"] == FIX_CHECK

    async def _run(self):
        # Wait for the basket's check, and give up on an abort
        while True:
            await RisingEdge(self.clk)
            await ReadOnly()
            offer = self._offer()
            if offer == FIX_ABORT:
                return
            if offer == FIX_CHECK:
                break
        self.offered = cycle_now()

        # Force ready low before the edge that would take the check
        await FallingEdge(self.clk)
        self.stall_bits.value = self.mask
        self.forced = True
        for _ in range(self.cycles):
            await RisingEdge(self.clk)
            await ReadOnly()
            if self._answered():
                self.taken_while_held = True

        # Release, then wait for the bank's answer
        await FallingEdge(self.clk)
        self.stall_bits.value = 0
        self.forced = False
        self.released = cycle_now()
        while True:
            await RisingEdge(self.clk)
            await ReadOnly()
            if self._answered():
                self.applied = cycle_now()
                return


class WindowTest(ScrubTest):
    """Holds the target's pass at its drain barrier behind a trigger, releases it and writes one spoiling command
    a swept number of cycles later, one cycle more on each try, until a command no longer aborts the pass. The
    target's check is held at its bank for CHECK_STALL cycles on every try.

    The landing command was written while the check waited at the bank, so it must have been held until the check
    was applied. BUSY is seen after the write, the command finishes after the bank has answered the check, the
    pass's CORRECT is already counted when BUSY clears, the command's effect stands and the target's row matches
    the model once drained, and again after a later tick.
    """

    shadow = False
    cycle_budget = 600_000
    idle_budget = 40_000
    seed = 7
    what = "command"

    # Command of each try
    async def setup_kind(self):
        pass

    def command(self, attempt):
        raise NotImplementedError

    def applied(self, attempt, landed, response):
        pass

    async def check_effect(self):
        return []

    def tick_leg(self):
        return "L"

    # Universe and target list
    async def load_target(self):
        """Gives the target a long list, so that its reads outlast the frame that holds its barrier."""
        u = self.universe
        scrub = u.scrub_tables()
        pairs = [(e.slice, e.leg, e) for e in scrub.entries(0, TARGET)]
        pairs += [(slice_index, EXTRA_LEG + index, Entry(TARGET, 1 + (index * 7919) % 9_999))
                  for slice_index in range(4) for index in range(EXTRA_PER_SLICE)]
        entries = sorted_entries(pairs)
        first = SCRUB_ENTRIES - len(entries)
        self.copy_first = first - len(entries)
        for offset, entry in enumerate(entries):
            word = scrub_entry_word(entry)
            self.preloader.write("scrub_list0", first + offset, word)
            self.preloader.write("scrub_list0", self.copy_first + offset, word)
        cash = u.baskets[TARGET].cash
        await self.env.host.write_scrub_basket(0, TARGET, cash, first, len(entries))
        self.entries = entries
        self.list_first = first
        self.say(f"basket {TARGET}: {len(entries)} scrubber entries from {first}, a copy from {self.copy_first}")

    async def spoil_row(self):
        """Initializes the priced target, so that its first pass finds a mismatch to correct."""
        critical = self.model.tables.critical_count(TARGET)
        cash = self.universe.baskets[TARGET].cash
        await self.env.host.init_basket(TARGET, cash, critical)
        self.model.initialize(TARGET, cash, critical)

    # Hold and release
    async def hold_pass(self, since):
        host = self.env.host
        u = self.universe
        while since is not None and cycle_now() - since < REOPEN_GAP:
            await ClockCycles(self.dut.clk, 8)
        await self.wait_status(lambda b, is_open, _: is_open and b == TARGET, 60_000, f"a pass of basket {TARGET}")
        opened = cycle_now()

        # Fire the other side of the Z basket while the stream is held
        self.env.triggers.set_pause(itertools.repeat(True))
        self.high = not self.high
        price = P + FIRE_STEP if self.high else P - FIRE_STEP
        await self.frame([u.quote("Z", price, price + 100)], lanes=(2, 3), settle=0)
        sent = cycle_now() - opened
        await ClockCycles(self.dut.clk, max(1, READ_WAIT - sent))
        held = bit(self.dut.m_trig_tvalid)
        status = await read_status(host)
        assert held == 1 and status == (TARGET, True, False), \
            f"no pass of basket {TARGET} held at its barrier: tvalid {held}, SCRUB_STATUS {status}"
        return opened, sent

    async def load_data(self, word):
        host = self.env.host
        for index in range(6):
            chunk = (word >> (32 * index)) & 0xFFFFFFFF
            if host.data_cache[index] != chunk:
                await host.write(REGISTERS["TBL_DATA0"] + 4 * index, chunk)
                host.data_cache[index] = chunk

    async def attempt(self, attempt, offset):
        """Releases the held pass, writes the command offset cycles later and follows it to its end."""
        host = self.env.host
        table, op, address, slice_index, word = self.command(attempt)
        await self.load_data(word)
        retry_before = await host.read(counter("RETRY"))
        correct_before = await host.read(counter("CORRECT"))

        # Stall the check at its bank, release the trigger, then write the command
        self.stall.start()
        self.env.triggers.set_pause(None)
        released = cycle_now()
        if offset:
            await ClockCycles(self.dut.clk, offset)
        await host.write("TBL_CMD", (address & 0xFFFF) | (table << 16) | (op << 20) | (slice_index << 24))
        written = cycle_now() - released
        host.table_ops += 1

        # Poll the window until the command is done
        polls = 0
        busy_seen = False
        while True:
            status = await host.read("TBL_STATUS")
            polls += 1
            if not status & TBL_BUSY:
                break
            busy_seen = True
            assert polls < host.poll_limit, f"{self.what} still busy after {polls} status reads"
        finished = cycle_now()
        done = finished - released
        correct_at_done = await host.read(counter("CORRECT"))
        retry_at_done = await host.read(counter("RETRY"))
        response = None
        if op != OP_WRITE:
            host.data_cache = [None] * 6
            response = 0
            for index in range(6):
                response |= await host.read(REGISTERS["TBL_DATA0"] + 4 * index) << (32 * index)
        await ClockCycles(self.dut.clk, SETTLE)
        retries = await host.read(counter("RETRY")) - retry_before
        corrections = await host.read(counter("CORRECT")) - correct_before
        landed = retries == 0
        stall = self.stall
        await stall.stop()
        self.say(f"try {attempt + 1}: {self.what} written {written} cycles after the release, done at {done}, "
                 f"BUSY {'seen' if busy_seen else 'not seen'}, status {status:#x}; RETRY +{retries}, CORRECT "
                 f"+{corrections} (+{correct_at_done - correct_before} when done)")
        if stall.offered is not None:
            marks = [None if mark is None else mark - released for mark in (stall.offered, stall.released,
                                                                              stall.applied)]
            self.say(f"check of basket {TARGET} offered at {marks[0]}, held until {marks[1]}, answered at {marks[2]}")

        assert not status & (TBL_ERROR | TBL_TIMEOUT | TBL_IGNORED), \
            f"{self.what} written {written} cycles after the release ended with status {status:#x}"
        if not landed:
            assert retries == 1 and corrections == 0 and retry_at_done - retry_before <= 1, \
                f"{self.what} aborted the pass but RETRY moved by {retries} and CORRECT by {corrections}"
        self.applied(attempt, landed, response)
        if landed:
            assert corrections == 1, \
                f"{self.what} written {written} cycles after the release: the pass of basket {TARGET} neither " \
                f"aborted nor corrected its row (CORRECT +{corrections})"
            assert stall.offered is not None and stall.released is not None, \
                f"the check of basket {TARGET} was never offered to its bank, so it could not be stalled"
            assert not stall.taken_while_held, \
                f"bank {TARGET % BANKS} answered the check of basket {TARGET} while its ready was held low"
            assert stall.applied is not None, f"bank {TARGET % BANKS} never answered the check of basket {TARGET}"

            # Record order faults and carry on, so that the row check shows what the command did
            if not busy_seen:
                self.errors.append(f"{self.what} written {written} cycles after the release, while the check "
                                   f"waited at the bank, was never seen BUSY")
            if finished <= stall.applied:
                self.errors.append(f"{self.what} finished {stall.applied - finished} cycles before the bank "
                                   f"answered the check of basket {TARGET}")
            if correct_at_done != correct_before + 1:
                self.errors.append(f"{self.what} written {written} cycles after the release completed before the "
                                   f"pass of basket {TARGET} had counted its correction, so it ran ahead of the check")
        return landed

    async def check_row(self, when):
        """The target's row against the model's running fields, and against the dot product unless initialized."""
        basket = self.model.tables.baskets[TARGET]
        want = basket.fields()
        got, _ = await self.env.host.read_basket(TARGET)
        wrong = [f"{name} {got[name]:#x} expected {value:#x}" for name, value in want.items() if got[name] != value]
        if self.exact_row:
            dot = self.model.tables.expected_basket(TARGET)
            wrong += [f"{name} {value:#x} differs from the dot product {dot[name]:#x} in the model"
                      for name, value in want.items() if dot[name] != value]
        self.say(f"basket {TARGET} {when}: {len(wrong)} fields wrong")
        return [f"basket {TARGET} {when}: {', '.join(wrong)}"] if wrong else []

    exact_row = True

    async def wait_drained(self):
        await self.wait_status(lambda b, is_open, _: b != TARGET or not is_open, 60_000,
                               f"the close of the pass of basket {TARGET}")
        await ClockCycles(self.dut.clk, DRAIN_WAIT)

    async def scenario(self):
        self.high = False
        self.errors = []
        self.stall = CheckStall(self.dut, TARGET, CHECK_STALL)
        self.say(f"checks of basket {TARGET} held {CHECK_STALL} cycles at {self.stall.port._path}")
        u = self.universe = window_universe(self.seed)
        await self.fast_bring_up(u)
        await self.load_target()
        await self.open_prices(["E", "L", "M", "N", "Y", "Z"])
        await self.setup_kind()
        await self.spoil_row()
        await self.scrub_on()

        # Sweep the command across the check
        since = None
        offsets = range(LAST_OFFSET + 1)
        retried = 0
        for attempt, offset in enumerate(offsets):
            opened, sent = await self.hold_pass(since)
            if attempt == 0:
                self.say(f"pass of basket {TARGET} held at its barrier, Z frame on the wire {sent} cycles after "
                         f"the open was seen")
            since = cycle_now()
            if await self.attempt(attempt, offset):
                break
            retried += 1
            self.watchdog.progress()
        else:
            raise AssertionError(f"every {self.what} up to {LAST_OFFSET} cycles after the release aborted the pass")
        assert retried, f"the first {self.what} already followed the check, so the sweep began too late"
        self.say(f"{self.what} landed after {retried} aborted passes")

        # Compare the effect and the row, then move a leg
        await self.wait_drained()
        errors = self.errors + await self.check_effect()
        errors += await self.check_row("after the command")
        name = self.tick_leg()
        await self.frame([u.quote(name, P + TICK, P + TICK + 100)],
                         lanes=(2 * u.instruments[name].venue, 2 * u.instruments[name].venue + 1), settle=DRAIN_WAIT)
        errors += await self.check_row(f"after a tick of {name}")
        for error in errors:
            self.say(f"error: {error}")
        assert not errors, f"{len(errors)} errors: {'; '.join(errors)}"
        await self.quiesce()
        self.baskets_to_check = [FIRING_BASKET] + ([TARGET] if self.exact_row else [])


@pyuvm.test()
class WindowBasketInitTest(WindowTest):
    """Initialization of the target's row."""

    what = "BASKET_INIT"
    exact_row = False

    def command(self, attempt):
        self.init_cash = self.universe.baskets[TARGET].cash
        self.init_critical = self.model.tables.critical_count(TARGET)
        word = pack({"cash": self.init_cash, "bad_critical": self.init_critical, "rebuilding": 0}, BASKET_INIT_WORD)
        return BASKET_INIT, OP_WRITE, TARGET, 0, word

    def applied(self, attempt, landed, response):
        if landed:
            self.model.resync(TARGET)
        self.model.initialize(TARGET, self.init_cash, self.init_critical)


class ExactWindowTest(WindowTest):
    """A command that leaves the row alone: the landing pass's correction stands."""

    def applied(self, attempt, landed, response):
        if landed:
            self.model.resync(TARGET)
        self.change(attempt, response)

    def change(self, attempt, response):
        pass


@pyuvm.test()
class WindowScrubEntryTest(ExactWindowTest):
    """A new weight for an unpriced leg in the middle of the target's list."""

    what = "SCRUB_LIST0 write"

    def command(self, attempt):
        self.index = next(index for index in range(len(self.entries) // 2, len(self.entries))
                          if self.entries[index].leg >= EXTRA_LEG)
        entry = self.entries[self.index]
        assert entry.leg >= EXTRA_LEG, f"entry {self.index} is not one of the unpriced legs"
        self.written = scrub_entry_word(replace(entry, weight=entry.weight + 17 * (attempt + 1)))
        return SCRUB_LIST0, OP_WRITE, self.list_first + self.index, 0, self.written

    async def check_effect(self):
        _, word = await self.env.host.table(SCRUB_LIST0, OP_READ, self.list_first + self.index)
        return [] if word == self.written else [f"entry {self.list_first + self.index} reads {word:#x}, "
                                                f"written {self.written:#x}"]


@pyuvm.test()
class WindowScrubBasketTest(ExactWindowTest):
    """The target's word pointed at the other copy of its list."""

    what = "SCRUB_BASKET write"

    def command(self, attempt):
        first = self.copy_first if attempt % 2 == 0 else self.list_first
        self.written = scrub_basket_word(self.universe.baskets[TARGET].cash, first, len(self.entries))
        return SCRUB_BASKET, OP_WRITE, TARGET, 0, self.written

    async def check_effect(self):
        _, word = await self.env.host.table(SCRUB_BASKET, OP_READ, TARGET)
        return [] if word == self.written else [f"basket word {TARGET} reads {word:#x}, written {self.written:#x}"]


@pyuvm.test()
class WindowLegConfigTest(ExactWindowTest):
    """Leg N moved to a copy of its membership list row; its next tick must walk from there."""

    what = "LEG_CONFIG write"

    async def setup_kind(self):
        host = self.env.host
        item = self.universe.instruments["N"]
        _, word = await host.table(LEG_CONFIG, OP_READ, item.leg, item.slice)
        self.config = unpack(word, LEG_CONFIG_WORD)
        _, row = await host.table(LIST0, OP_READ, self.config["first0"], item.slice)
        await host.table(LIST0, OP_WRITE, SPARE_ROW, item.slice, row)
        self.rows = (self.config["first0"], SPARE_ROW)
        self.say(f"leg N: list row {self.config['first0']} copied to row {SPARE_ROW} of slice {item.slice}")

    def tick_leg(self):
        return "N"

    def command(self, attempt):
        item = self.universe.instruments["N"]
        self.written = pack({**self.config, "first0": self.rows[(attempt + 1) % 2]}, LEG_CONFIG_WORD)
        return LEG_CONFIG, OP_WRITE, item.leg, item.slice, self.written

    async def check_effect(self):
        item = self.universe.instruments["N"]
        _, word = await self.env.host.table(LEG_CONFIG, OP_READ, item.leg, item.slice)
        return [] if word == self.written else [f"leg N configuration reads {word:#x}, written {self.written:#x}"]


def routed_ident(rng, tables, slice_index):
    while True:
        ident = rng.getrandbits(64)
        if tables.indirect[slice_hash(ident, tables.hash_seed)] == slice_index and ident not in tables.symbols:
            return ident


@pyuvm.test()
class WindowSymbolInsertTest(ExactWindowTest):
    """A new ID on an unused leg of slice 1, one per try."""

    what = "symbol insert"
    slice_index = 1

    def command(self, attempt):
        self.ident = routed_ident(self.rng, self.model.tables, self.slice_index)
        self.leg = SPARE_LEG + attempt
        return SYMBOL, OP_INSERT, 0, self.slice_index, self.ident | (self.leg << 64)

    def change(self, attempt, response):
        valid, leg, ident = (response >> 76) & 1, (response >> 64) & 0xFFF, response & ((1 << 64) - 1)
        assert (valid, leg, ident) == (1, self.leg, self.ident), f"insert of {self.ident:#x} answered {response:#x}"
        self.model.tables.symbols[self.ident] = (self.slice_index, self.leg)

    async def setup_kind(self):
        self.rng = random.Random(self.seed)

    async def check_effect(self):
        _, word = await self.env.host.table(SYMBOL, OP_READ, SYMBOL_SEARCH, self.slice_index, self.ident)
        found = (word >> 76) & 1, (word >> 64) & 0xFFF
        return [] if found == (1, self.leg) else [f"search of the inserted {self.ident:#x} answered {word:#x}"]


@pyuvm.test()
class WindowSymbolDeleteTest(ExactWindowTest):
    """A delete of one of the IDs inserted on unused legs of slice 1 before the scrubber starts."""

    what = "symbol delete"
    slice_index = 1

    async def setup_kind(self):
        rng = random.Random(self.seed)
        self.idents = []
        for index in range(LAST_OFFSET + 1):
            ident = routed_ident(rng, self.model.tables, self.slice_index)
            await quick_insert(self.env.host, self.slice_index, ident, SPARE_LEG + index)
            self.model.tables.symbols[ident] = (self.slice_index, SPARE_LEG + index)
            self.idents.append(ident)
        self.say(f"{len(self.idents)} IDs inserted in slice {self.slice_index} for the deletes")

    def command(self, attempt):
        self.ident = self.idents[attempt]
        return SYMBOL, OP_DELETE, 0, self.slice_index, self.ident

    def change(self, attempt, response):
        del self.model.tables.symbols[self.ident]

    async def check_effect(self):
        # Expect the search of an absent ID to end with ERROR
        await self.env.host.table(SYMBOL, OP_READ, SYMBOL_SEARCH, self.slice_index, self.ident, expect_error=True)
        return []


@pyuvm.test()
class WindowIndirectTest(ExactWindowTest):
    """An indirection entry that routes none of the test's IDs, moved to another slice on each try."""

    what = "INDIRECT write"

    async def setup_kind(self):
        tables = self.model.tables
        used = {slice_hash(ident, tables.hash_seed) for ident in tables.symbols}
        self.hash_value = next(value for value in range(255, -1, -1) if value not in used)

    def command(self, attempt):
        self.written = (self.model.tables.indirect[self.hash_value] + 1) % 4
        return INDIRECT, OP_WRITE, self.hash_value, 0, self.written

    def change(self, attempt, response):
        self.model.tables.indirect[self.hash_value] = self.written

    async def check_effect(self):
        _, word = await self.env.host.table(INDIRECT, OP_READ, self.hash_value)
        return [] if word == self.written else [f"indirection entry {self.hash_value} reads {word:#x}, "
                                                f"written {self.written:#x}"]


@pyuvm.test()
class WindowListRowTest(ExactWindowTest):
    """A spare membership list row, pointed at by no leg, given an entry for the target."""

    what = "LIST0 row write"

    def command(self, attempt):
        self.written = list_entry(Entry(TARGET, 1_000 + attempt, False, False))
        return LIST0, OP_WRITE, SPARE_ROW, 0, self.written

    async def check_effect(self):
        _, word = await self.env.host.table(LIST0, OP_READ, SPARE_ROW, 0)
        return [] if word == self.written else [f"list row {SPARE_ROW} reads {word:#x}, written {self.written:#x}"]
