# Scrubber status, counters, table preload and row corruption for the scrub benches

import random

import ecc
import formats
from cocotb.triggers import ClockCycles

from env import cycle_now
from memories import find_rams, find_word
from regs import (BASKET, BASKET_CONFIG_WORD, BASKET_INIT, LEG_CONFIG, LEG_CONFIG_WORD, LEG_STATE, LIST0, LIST1,
                  OP_INSERT, OP_READ, OP_WRITE, REGISTERS, SCRUB_BASKET, SCRUB_LIST0, SCRUB_LIST1,
                  SYMBOL, TBL_BUSY, TBL_ERROR, TableError, counter_address)
from trig import pack

SCRUB_STATUS = 0x0044
STATUS_PASS_OPEN = 1 << 16
STATUS_SWAPPING = 1 << 17
SCRUB_EVENTS = ["PASS", "CORRECT", "RETRY", "SWAP", "ORDER", "FX_LIST"]
LEG_STATE_WRITE_ALL = 1 << 191
SLOTS = 8
SLOT_COUNT_BITS = 6


def leg_state_word(bid, ask, reference, has_price=True, reference_valid=True, counted_fresh=True, halted=False,
                   gap_stamp=0, update_time=0, last=0):
    word = (bid & 0xFFFFFFFF) | ((ask & 0xFFFFFFFF) << 32) | ((last & 0xFFFFFFFF) << 64)
    word |= (reference & 0xFFFFFFFF) << 96
    word |= (update_time & 0xFFFF) << 128 | (gap_stamp & 0xFFFF) << 144
    word |= int(has_price) << 160 | int(reference_valid) << 161 | int(halted) << 162 | int(counted_fresh) << 165
    return word


def leg_config_word(config, pointers):
    (first0, count0), (first1, count1) = pointers
    return pack({"venue": config.venue, "channel": config.channel, "band": config.band,
                 "stale_limit": config.stale_limit, "first0": first0, "count0": count0,
                 "first1": first1, "count1": count1}, LEG_CONFIG_WORD)


def scrub_entry_word(entry):
    return formats.scrub_entry_word(entry)


def scrub_basket_word(cash, first, count):
    return formats.scrub_basket_word(cash, first, count)


def list_row_word(first, second=None):
    return formats.list_row_word(first, second)


def decode_status(value):
    return value & 0x3FF, bool(value & STATUS_PASS_OPEN), bool(value & STATUS_SWAPPING)


async def read_status(host):
    return decode_status(await host.read(SCRUB_STATUS))


async def read_scrub_counters(host):
    return {name: await host.read(counter_address("scrub", 0, name)) for name in SCRUB_EVENTS}


async def read_slots(host, basket):
    """View 3 of a basket row: slot counts, slot mask and the rebuilding flag."""
    _, word = await host.table(BASKET_INIT, OP_READ, basket | (3 << 10))
    counts = [(word >> (64 + SLOT_COUNT_BITS * slot)) & ((1 << SLOT_COUNT_BITS) - 1) for slot in range(SLOTS)]
    return {"counts": counts, "mask": (word >> 112) & 0xFF, "rebuilding": (word >> 121) & 1}


async def quick_insert(host, slice_index, instrument, leg):
    """Symbol insert without reading the response word back, for bulk loading."""
    word = instrument | (leg << 64)
    for index in range(3):
        chunk = (word >> (32 * index)) & 0xFFFFFFFF
        if host.data_cache[index] != chunk:
            await host.write(REGISTERS["TBL_DATA0"] + 4 * index, chunk)
            host.data_cache[index] = chunk
    await host.write("TBL_CMD", (SYMBOL << 16) | (OP_INSERT << 20) | (slice_index << 24))
    host.table_ops += 1
    for _ in range(host.poll_limit):
        status = await host.read("TBL_STATUS")
        if not status & TBL_BUSY:
            break
    host.data_cache = [None] * 6
    if status & (TBL_BUSY | TBL_ERROR):
        raise TableError(f"symbol insert of {instrument:#x} in slice {slice_index}: status {status:#x}")


class StatusWatch:
    """Polls SCRUB_STATUS in the background and keeps every change with the cycle it was seen."""

    def __init__(self, host, period=8):
        self.host = host
        self.period = period
        self.samples = []
        self.running = False

    async def run(self):
        self.running = True
        last = None
        while self.running:
            before = cycle_now()
            value = decode_status(await self.host.read(SCRUB_STATUS))
            if value != last:
                self.samples.append((before, cycle_now()) + value)
                last = value
            if self.period:
                await ClockCycles(self.host.dut.clk, self.period)

    def stop(self):
        self.running = False

    def passes(self, basket):
        """(opened no earlier than, closed no later than) of every pass of basket seen."""
        windows = []
        opened = None
        previous_end = None
        for asked, answered, number, is_open, _ in self.samples:
            if opened is None and is_open and number == basket:
                opened = previous_end if previous_end is not None else asked
            elif opened is not None and (not is_open or number != basket):
                windows.append((opened, answered))
                opened = None
            previous_end = answered
        return windows

    def all_passes(self):
        """(basket, opened no earlier than, closed no later than) of every pass seen."""
        windows = []
        current = None
        previous_end = None
        for asked, answered, number, is_open, _ in self.samples:
            if current is not None and (not is_open or number != current[0]):
                windows.append((current[0], current[1], answered))
                current = None
            if current is None and is_open:
                current = (number, previous_end if previous_end is not None else asked)
            previous_end = answered
        return windows

    def latest(self):
        return self.samples[-1] if self.samples else None


# Data widths of the code words of each preloaded RAM row, from bit 0 up
ROW_FORMATS = {
    "leg_config": (ecc.LEG_CONFIG, ecc.LEG_BASIS),
    "leg_state": (ecc.LEG_STATE,),
    "list": (ecc.LIST_ENTRY, ecc.LIST_ENTRY),
    "scrub_list": (ecc.SCRUB_ENTRY,),
    "scrub_basket": (ecc.SCRUB_BASKET,),
    "basket_config": None,
}


def row_format(name):
    kind = name.rstrip("0123456789_")
    return ROW_FORMATS[kind]


def stored_row(name, word):
    """The RAM row that holds a table word: each code word in ascending order of its address from bit 0.

    A leg configuration row also holds the leg's basis, which a table word of that row carries above the
    configuration (0 for a word written as a configuration only).
    """
    widths = row_format(name)
    if widths is None:
        return word
    row = 0
    data_offset = code_offset = 0
    for data_width in widths:
        data = (word >> data_offset) & ((1 << data_width) - 1)
        row |= ecc.encode(data, data_width) << code_offset
        data_offset += data_width
        code_offset += ecc.code_width(data_width)
    return row


def row_width(name, width=None):
    widths = row_format(name)
    return width if widths is None else sum(ecc.code_width(data_width) for data_width in widths)


def table_word(name, row):
    """(table word, worst decode state) of a RAM row."""
    widths = row_format(name)
    if widths is None:
        return row, ecc.CLEAN
    word = 0
    worst = ecc.CLEAN
    data_offset = code_offset = 0
    for data_width in widths:
        data, state = ecc.decode(row >> code_offset, data_width)
        word |= data << data_offset
        if state == ecc.UNCORRECTABLE or (state == ecc.CORRECTED and worst == ecc.CLEAN):
            worst = state
        data_offset += data_width
        code_offset += ecc.code_width(data_width)
    return word, worst


class Preloader:
    """Writes tables straight into their RAM models, where the host port is too slow.

    Each table's RAM is found by writing one word through the table window and looking for the
    row of code words that the specification gives for it, so the preload refuses to run when a
    RAM does not store the table word in that format.
    """

    def __init__(self, dut, host, log):
        self.dut = dut
        self.host = host
        self.log = log
        self.rams = find_rams(dut)
        self.found = {}
        self.rng = random.Random(99)
        log(f"preload: {len(self.rams)} RAM models found")

    async def locate(self, name, table, slice_index, address, word, width, command_address=None):
        await self.host.table(table, OP_WRITE, address if command_address is None else command_address,
                              slice_index, word)
        await ClockCycles(self.dut.clk, 4)
        stored = stored_row(name, word & ((1 << width) - 1))
        width = row_width(name, width)
        taken = {id(ram) for ram in self.found.values()}
        hits = [ram for ram in find_word(self.rams, address, lambda value: value == stored)
                if id(ram) not in taken and ram.width == width]
        if len(hits) != 1:
            raise AssertionError(f"preload: {name} row {stored:#x} at {address} found in {len(hits)} RAM models "
                                 f"({[ram.path for ram in hits]}), so the RAM does not hold the table word as "
                                 f"{width}-bit code words")
        self.found[name] = hits[0]
        hits[0].write(address, 0)
        self.log(f"preload: {name} is {hits[0].path}")
        return hits[0]

    def sample(self, bits):
        return self.rng.getrandbits(bits) | 1

    async def locate_slice_tables(self, slice_index, shadow=True):
        # Distinct words that start no walk: no list entries, no price, no flags
        config = self.sample(96) & ~((1 << 11) - 1) & ~(((1 << 11) - 1) << 24) & ~(((1 << 16) - 1) << 48)
        await self.locate(f"leg_config{slice_index}", LEG_CONFIG, slice_index, 2559, config, 103)
        state = self.sample(160)
        await self.locate(f"leg_state{slice_index}", LEG_STATE, slice_index, 2559, state | LEG_STATE_WRITE_ALL, 166)
        last_row = formats.LIST_ROWS - 1
        row_bits = formats.LIST_ROW_BITS
        await self.locate(f"list0_{slice_index}", LIST0, slice_index, last_row,
                          formats.legal_list_row(self.sample(row_bits)), row_bits)
        if shadow:
            await self.locate(f"list1_{slice_index}", LIST1, slice_index, last_row,
                              formats.legal_list_row(self.sample(row_bits)), row_bits)

    async def locate_scrub_tables(self, shadow=True):
        for weight_set in (0, 1) if shadow else (0,):
            table = SCRUB_LIST1 if weight_set else SCRUB_LIST0
            entry_bits, basket_bits = formats.SCRUB_ENTRY_BITS, formats.SCRUB_BASKET_BITS
            await self.locate(f"scrub_list{weight_set}", table, 0, formats.SCRUB_ENTRIES - 1,
                              formats.legal_scrub_entry(self.sample(entry_bits)), entry_bits)
            await self.locate(f"scrub_basket{weight_set}", SCRUB_BASKET, 0, 1023, self.sample(basket_bits),
                              basket_bits, command_address=1023 | (weight_set << 10))

    async def locate_basket_configs(self):
        """Basket configuration RAMs, one per bank, each found at the row of the bank's last basket."""
        for bank in range(8):
            basket = 1016 + bank
            await self.locate(f"basket_config{bank}", BASKET, 0, basket // 8, self.sample(177), 177,
                              command_address=basket)

    def write_basket_config(self, basket, config):
        word = pack({"enable": int(config.enable), "buy_threshold": config.buy_threshold,
                     "sell_threshold": config.sell_threshold,
                     "coverage_threshold": config.coverage_threshold}, BASKET_CONFIG_WORD)
        self.write(f"basket_config{basket % 8}", basket // 8, word)

    def write(self, name, address, word):
        """Stores a table word (a whole list row for the lists) as its row of code words."""
        self.found[name].write(address, stored_row(name, word))

    def read(self, name, address):
        """The table word of a row, corrected where a code word has one flipped bit."""
        row = self.found[name].read(address)
        return None if row is None else table_word(name, row)[0]

    def read_row(self, name, address):
        return self.found[name].read(address)


def find_nav_field(rams, basket, sum_bits):
    """The RAM model, address and bit offset that hold the bid sum of a basket's dollar group, found by its value.

    The group word sits at the basket's bank row or at that row times the number of groups, whichever way the
    bank lays out its group memory.
    """
    if sum_bits == 0:
        raise AssertionError(f"basket {basket}: a zero NAV bid sum cannot be located")
    row = basket // 8
    hits = []
    for ram in rams:
        if ram.depth < 128 or ram.width < formats.ACC_BITS:
            continue
        for address in sorted({row, row * formats.FX_GROUPS}):
            word = ram.read(address) if address < ram.depth else None
            if word is None:
                continue
            for offset in range(0, ram.width - formats.ACC_BITS + 1):
                if (word >> offset) & formats.ACC_MASK == sum_bits:
                    hits.append((ram, address, offset))
    if len(hits) != 1:
        raise AssertionError(f"the NAV bid sum of basket {basket} ({sum_bits:#x}) is in {len(hits)} RAM model "
                             f"words, expected exactly one")
    return hits[0]


class FastHost:
    """The host port, except that list rows and scrubber tables go straight into their RAM models."""

    def __init__(self, host, preloader):
        self.host = host
        self.preloader = preloader

    def __getattr__(self, name):
        return getattr(self.host, name)

    async def write_list_row(self, slice_index, weight_set, row, first, second=None):
        self.preloader.write(f"list{weight_set}_{slice_index}", row, list_row_word(first, second))

    async def write_scrub_entry(self, weight_set, index, slice_index, leg, entry):
        self.preloader.write(f"scrub_list{weight_set}", index, scrub_entry_word(entry))

    async def write_scrub_basket(self, weight_set, basket, cash, first, count):
        self.preloader.write(f"scrub_basket{weight_set}", basket, scrub_basket_word(cash, first, count))

    async def write_basket_config(self, basket, config):
        if "basket_config0" in self.preloader.found:
            self.preloader.write_basket_config(basket, config)
        else:
            await self.host.write_basket_config(basket, config)
