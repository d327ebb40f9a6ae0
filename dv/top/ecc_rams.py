# ECC registers, injection and the protected RAM models

import random

import ecc
import formats
from cocotb.triggers import ClockCycles

from bench import TopTest, bit
from cuckoo import placed_id
from env import cycle_now
from memories import find_rams
from model import BasketConfig
from model.inhibit import HELD
from model.protection import (DATA_WIDTH, LEG_BASIS as MEM_LEG_BASIS, LEG_CONFIG as MEM_LEG_CONFIG,
                              LEG_STATE as MEM_LEG_STATE, LIST as MEM_LIST, LOG_VALID, MEMORY_NAMES as MEMORIES,
                              SCRUB_BASKET as MEM_SCRUB_BASKET, SCRUB_LIST as MEM_SCRUB_LIST, SYMBOL as MEM_SYMBOL,
                              decode_log)
from regs import (CTRL_SCRUB_ENABLE, CTRL_TRIGGER_ENABLE, LEG_CONFIG, LEG_STATE, LIST0, LIST1, OP_INSERT,
                  OP_READ, OP_WRITE, REGISTERS, SCRUB_BASKET, SCRUB_LIST0, SCRUB_LIST1, SYMBOL, SYMBOL_SEARCH, TBL_BUSY, TBL_ECC_ERROR, TBL_ERROR, TableError, counter_address)
from scrubbing import read_slots
from steps import Steps

ECC_STATUS = 0x0100
PATROL_INTERVAL = 0x0104
ECC_INJECT = 0x0108
ECC_CORR_LOG = 0x010C
ECC_UNCORR_LOG = 0x0110

STATUS_UNCORRECTABLE = 1
IRQ_ECC_CORRECTED = 1 << 6
IRQ_ECC_UNCORRECTABLE = 1 << 7
INJECT_TWO = 1 << 16
INJECT_ARMED = 1 << 31

ECC_EVENTS = ("CORRECTED", "UNCORRECTABLE")

LIST_ENTRY_CODE_BITS = ecc.code_width(formats.LIST_ENTRY_BITS)
LEG_STATE_DATA_BITS = 166
LEG_STATE_WRITE_ALL = 1 << 191
PLACE_VALID = 1 << 76
NEVER = 1 << 62
ALWAYS = -(1 << 62)
ECC_IRQS = IRQ_ECC_CORRECTED | IRQ_ECC_UNCORRECTABLE


def ecc_counter(memory, event):
    return 0x1400 + 8 * memory + 4 * ECC_EVENTS.index(event)


def drop_counter(slice_index):
    return counter_address("slice", slice_index, "ECC_DROP")


def check_bit(memory):
    """A check bit, not the overall parity bit, of the memory's code word."""
    return DATA_WIDTH[memory] + 2


def log_word(memory, slice_index, address, weight_set=0):
    return LOG_VALID | (memory << 20) | (weight_set << 18) | (slice_index << 16) | address


def describe_log(value):
    if not value & LOG_VALID:
        return "empty"
    memory = (value >> 20) & 0x7
    name = MEMORIES[memory] if memory < len(MEMORIES) else f"memory {memory}"
    return f"{name} slice {(value >> 16) & 3} set {(value >> 18) & 1} address {value & 0xFFFF}"


def scrub_entry_data(entry):
    """Table window word of a scrubber list entry."""
    return formats.scrub_entry_word(entry)


def scrub_basket_data(placed):
    """Table window word of a scrubber basket word."""
    return formats.scrub_basket_word(placed.cash, placed.first, placed.count)


def place_of(response):
    """Place of a symbol response word, in the table address layout (bit 11 way, 10:1 bucket, 0 slot)."""
    return (response >> 77) & 0xFFF


# Registers
async def read_ecc(host):
    """Every ECC counter, the ECC_DROP counters, the status, the logs and the interrupt status."""
    values = {}
    for memory, name in enumerate(MEMORIES):
        for event in ECC_EVENTS:
            values[(name, event)] = await host.read(ecc_counter(memory, event))
    for slice_index in range(4):
        values[("drop", slice_index)] = await host.read(drop_counter(slice_index))
    values["status"] = await host.read(ECC_STATUS)
    values["corrected_log"] = await host.read(ECC_CORR_LOG)
    values["uncorrectable_log"] = await host.read(ECC_UNCORR_LOG)
    values["irq"] = await host.read("IRQ_STATUS")
    return values


def compare_ecc(values, expected, label):
    """Errors where values differ from expected; counters left out of expected must read 0.

    An expected entry is an exact value, or a (low, high) pair where high None means no limit.
    """
    errors = []
    for key, got in values.items():
        if key in ("corrected_log", "uncorrectable_log", "irq"):
            continue
        want = expected.get(key, 0)
        low, high = want if isinstance(want, tuple) else (want, want)
        if got < low or (high is not None and got > high):
            errors.append(f"{label}: {key} reads {got}, expected {want}")
    for key in ("corrected_log", "uncorrectable_log"):
        if key not in expected:
            continue
        if expected[key] == 0 and not values[key] & LOG_VALID:
            continue
        if values[key] != expected[key]:
            errors.append(f"{label}: {key} holds {describe_log(values[key])} ({values[key]:#x}), expected "
                          f"{describe_log(expected[key])} ({expected[key]:#x})")
    if "irq" in expected:
        mask, want = expected["irq"]
        if values["irq"] & mask != want:
            errors.append(f"{label}: IRQ_STATUS {values['irq']:#x}, expected {want:#x} under mask {mask:#x}")
    return errors


async def arm_injection(host, table, bit0, bit1=None):
    value = INJECT_ARMED | (table << 20) | (bit0 & 0xFF)
    if bit1 is not None:
        value |= INJECT_TWO | ((bit1 & 0xFF) << 8)
    await host.write(ECC_INJECT, value)


async def injection_used(host):
    return not await host.read(ECC_INJECT) & INJECT_ARMED


async def command(host, table, op, address, slice_index=0, word=None):
    """One table command whose status is returned instead of checked, with the response word of a read."""
    if word is not None:
        for index in range(6):
            chunk = (word >> (32 * index)) & 0xFFFFFFFF
            if host.data_cache[index] != chunk:
                await host.write(REGISTERS["TBL_DATA0"] + 4 * index, chunk)
                host.data_cache[index] = chunk
    await host.write("TBL_CMD", (address & 0xFFFF) | (table << 16) | (op << 20) | (slice_index << 24))
    host.table_ops += 1
    status = TBL_BUSY
    for _ in range(host.poll_limit):
        status = await host.read("TBL_STATUS")
        if not status & TBL_BUSY:
            break
    if status & TBL_BUSY:
        raise TableError(f"table {table} op {op} address {address:#x} still busy")
    if op == OP_WRITE:
        return status, None
    host.data_cache = [None] * 6
    response = 0
    for index in range(6):
        response |= await host.read(REGISTERS["TBL_DATA0"] + 4 * index) << (32 * index)
    return status, response


async def find_place(host, slice_index, ident):
    status, response = await command(host, SYMBOL, OP_READ, SYMBOL_SEARCH, slice_index, ident)
    if status & TBL_ERROR:
        raise TableError(f"search of {ident:#x} in slice {slice_index}: status {status:#x}")
    return place_of(response)


def list_pointers(universe, weight_set):
    """First row of every instrument's list, placed as the universe's loader places them."""
    next_row = [0] * 4
    first = {}
    for name, entries in universe.lists[weight_set].items():
        item = universe.instruments[name]
        first[name] = next_row[item.slice]
        next_row[item.slice] += (len(entries) + 1) // 2
    return first


def list_position(universe, name, basket, weight_set=0):
    """(row, entry, entries of that row) of the basket's entry in the instrument's list."""
    entries = universe.lists[weight_set][name]
    index = next(i for i, entry in enumerate(entries) if entry.basket == basket)
    row = list_pointers(universe, weight_set)[name] + index // 2
    pair = entries[index - index % 2:index - index % 2 + 2]
    return row, index % 2, pair


# Checks against the protection model
class ProtectionChecks:
    """Injection and the ECC registers, checked against the protection state that the reference model keeps.

    With irq_low_checked the irq pin must also be low while no ECC interrupt is pending, which holds only
    while no other interrupt is enabled.
    """

    irq_low_checked = True

    def key(self, name):
        item = self.universe.instruments[name]
        return item.slice, item.leg

    async def inject(self, table, bit0, bit1=None):
        await arm_injection(self.env.host, table, bit0, bit1)
        self.model.protection.arm(table, bit0, bit1)
        self.say(f"ECC_INJECT armed for table {table}: bits {bit0}{'' if bit1 is None else f' and {bit1}'}")

    async def injection_used(self):
        return await injection_used(self.env.host)

    async def expect_ecc(self, step, exact_uncorrectable=True):
        """Counters of every memory, ECC_DROP, both logs, the status, the interrupt bits and the irq pin."""
        host, model = self.env.host, self.model
        protection = model.protection
        errors = []
        for memory, name in enumerate(MEMORIES):
            for event in ECC_EVENTS:
                got = await host.read(ecc_counter(memory, event))
                low, high = model.counters.bounds(("ecc", memory, event))
                if event == "UNCORRECTABLE" and not exact_uncorrectable:
                    high = max(high, low) + 10 ** 6
                if not low <= got <= high:
                    errors.append(f"{name} {event} {got}, expected {(low, high)}")
        for slice_index in range(4):
            got = await host.read(drop_counter(slice_index))
            low, high = model.counters.bounds(("slice", slice_index, "ECC_DROP"))
            if not low <= got <= high:
                errors.append(f"slice {slice_index} ECC_DROP {got}, expected {(low, high)}")

        # Compare the logs and the status
        for register, want in ((ECC_CORR_LOG, protection.corrected_log),
                               (ECC_UNCORR_LOG, protection.uncorrectable_log)):
            got = await host.read(register)
            if got != want:
                errors.append(f"log {register:#x} holds {decode_log(got)}, expected {decode_log(want)}")
        status = await host.read(ECC_STATUS) & STATUS_UNCORRECTABLE
        if status != int(protection.uncorrectable):
            errors.append(f"ECC_STATUS.UNCORRECTABLE {status}, expected {int(protection.uncorrectable)}")

        # Compare the interrupt bits and the pin
        irq = await host.read("IRQ_STATUS")
        for flag, mask in ((protection.irq_corrected, IRQ_ECC_CORRECTED),
                           (protection.irq_uncorrectable, IRQ_ECC_UNCORRECTABLE)):
            if bool(irq & mask) != flag:
                errors.append(f"IRQ_STATUS {irq:#x}, bit {mask.bit_length() - 1} expected {int(flag)}")
        pin = bit(self.dut.irq)
        wanted = int(protection.irq_corrected or protection.irq_uncorrectable)
        if pin != wanted and (wanted or self.irq_low_checked):
            errors.append(f"irq {pin} with only the ECC interrupts enabled, expected {wanted}")
        self.say(f"{step}: ECC registers checked, {len(errors)} wrong")
        assert not errors, f"{step}: {'; '.join(errors)}"

    async def expect_blocked(self, step):
        await ClockCycles(self.dut.clk, 200)
        got = await self.env.host.read(counter_address("out", 0, "BLOCKED"))
        low, high = self.model.counters.bounds(("out", 0, "BLOCKED"))
        self.say(f"{step}: BLOCKED {got}")
        assert low <= got <= high, f"{step}: BLOCKED {got}, expected {(low, high)}"


# Model hooks
class EccModel:
    """Keeps the reference model in step with what the ports show of ECC handling.

    The model itself knows nothing of ECC: records lost to an uncorrectable word, the trigger inhibit
    of ECC_STATUS and the rebuilding flags are applied here, from the rules of the specification.
    """

    def __init__(self, model):
        self.model = model
        self.lost = []                 # (instrument, record type) still to be lost
        self.gaps = []                 # (venue, lane, cycle) of each record lost
        self.drops = {}                # slice -> records lost
        self.inhibit = False
        original_state = model.inhibit_state
        model.inhibit_state = lambda: HELD if self.inhibit else original_state()
        original_slice = model._slice
        model._slice = lambda record, frame, venue, stamp: self._slice(original_slice, record, frame, venue, stamp)

    def lose(self, instrument, rtype):
        self.lost.append((instrument, rtype))

    def _slice(self, original, record, frame, venue, stamp):
        key = (record.instrument, record.rtype)
        if key not in self.lost:
            return original(record, frame, venue, stamp)
        self.lost.remove(key)
        model = self.model
        slice_index = model.tables.slice_of(record.instrument)
        self.drops[slice_index] = self.drops.get(slice_index, 0) + 1
        model.counters.add(("track", venue, "GAP"))
        channel = model.channels[(venue, record.channel)]
        channel.gap_epoch = (channel.gap_epoch + 1) & 0xFFFF
        model._update_epochs(venue, record.channel, channel.gap_epoch)
        self.gaps.append((venue, frame.lane, model.clock()))
        model._note(f"record lost to an uncorrectable word: {record}")

    def declare_gaps(self):
        """Declares every gap of a lost record at the model's inhibit, once its frame has drained."""
        now = cycle_now()
        for _, _, cycle in self.gaps:
            self.model.inhibit.declare(cycle, now)
        declared = len(self.gaps)
        self.gaps.clear()
        return declared

    def clear_status(self):
        """A write of 1 to ECC_STATUS.UNCORRECTABLE: the inhibit ends and every basket is rebuilding."""
        self.inhibit = False
        for basket in self.model.tables.baskets.values():
            basket.rebuilding = True

    def rebuilt(self, number):
        self.model.resync(number)
        self.model.tables.baskets[number].rebuilding = False


# Protected RAM models
ROW_OFFSETS = (0, 1024, 2048, 2560, formats.LIST_ROWS, formats.SCRUB_ENTRIES)


class ProtectedRams:
    """The RAM models of the protected tables, found by the rows that a table window write changes."""

    def __init__(self, dut, host, log, seed=5):
        self.dut = dut
        self.host = host
        self.log = log
        self.rng = random.Random(seed)
        self.rams = find_rams(dut)
        self.found = {}
        log(f"{len(self.rams)} RAM models in the hierarchy")

    def _rows(self, address):
        candidates = {address + offset for offset in ROW_OFFSETS} | {address // 2}
        return {id(ram): {row: ram.read(row) for row in candidates if row < ram.depth} for ram in self.rams}

    async def probe(self, name, table, address, slice_index, word, row_address=None, op=OP_WRITE):
        row = address if row_address is None else row_address
        before = self._rows(row)
        status, _ = await command(self.host, table, op, address, slice_index, word)
        if status & TBL_ERROR:
            raise TableError(f"probe write of {name}: status {status:#x}")
        await ClockCycles(self.dut.clk, 8)
        after = self._rows(row)
        hits = [ram for ram in self.rams if before[id(ram)] != after[id(ram)]]
        if not hits:
            raise AssertionError(f"no RAM model changed when {name} was written at {address}")
        for ram in hits:
            self.found[ram.path] = ram
        self.log(f"{name}: {', '.join(f'{ram.path} ({ram.depth} x {ram.width})' for ram in hits)}")

    async def locate(self, shadow=True):
        rng = self.rng
        for slice_index in range(4):
            # Write words that start no walk (no list entries, no price, no flags)
            config = rng.getrandbits(96) & ~((1 << 11) - 1) & ~(((1 << 11) - 1) << 24) & ~(((1 << 16) - 1) << 48)
            await self.probe(f"leg configuration {slice_index}", LEG_CONFIG, 2559, slice_index, config)
            state = rng.getrandbits(128) | 1
            await self.probe(f"leg state {slice_index}", LEG_STATE, 2559, slice_index, state | LEG_STATE_WRITE_ALL)
            for weight_set in (0, 1) if shadow else (0,):
                await self.probe(f"list {weight_set} of slice {slice_index}", LIST1 if weight_set else LIST0,
                                 formats.LIST_ROWS - 1, slice_index,
                                 formats.legal_list_row(rng.getrandbits(formats.LIST_ROW_BITS) | 4))

            # Insert three IDs of one way 0 bucket, so that the third goes to way 1
            for index in range(3):
                ident = placed_id(rng, slice_index, 0, way0=1023, way1=1023)
                await self.probe(f"symbol insert {index} in slice {slice_index}", SYMBOL, 0, slice_index,
                                 ident | (2557 + index) << 64, row_address=1023, op=OP_INSERT)
        for weight_set in (0, 1) if shadow else (0,):
            await self.probe(f"scrubber list {weight_set}", SCRUB_LIST1 if weight_set else SCRUB_LIST0,
                             formats.SCRUB_ENTRIES - 1, 0,
                             formats.legal_scrub_entry(rng.getrandbits(formats.SCRUB_ENTRY_BITS) | 4))
            await self.probe(f"scrubber basket word {weight_set}", SCRUB_BASKET, 1023 | (weight_set << 10), 0,
                             rng.getrandbits(formats.SCRUB_BASKET_BITS) | 1, row_address=1023)
        self.log(f"{len(self.found)} protected RAM models located")

    async def fill(self, rows_per_cycle=256):
        """Random bits in every row of every protected RAM model, a few hundred rows a cycle.

        The writes are spread over cycles because the simulator slows down badly when a single time
        step holds a hundred thousand memory writes.
        """
        rows = 0
        for ram in self.found.values():
            for address in range(ram.depth):
                ram.write(address, self.rng.getrandbits(ram.width))
                rows += 1
                if rows % rows_per_cycle == 0:
                    await ClockCycles(self.dut.clk, 1)
        self.log(f"{rows} rows of {len(self.found)} RAM models filled with random bits")
        return rows


# Base test
class EccTest(TopTest, Steps):
    """Top-level test that follows the block's ECC handling in the model and checks the ECC registers."""

    cycle_budget = 500_000
    idle_budget = 60_000

    def start_ecc(self):
        self.ecc = EccModel(self.model)
        self.ecc_final = {}

    async def bring_up(self, universe, trigger_enable=True, scrub=False):
        await super().bring_up(universe, trigger_enable, scrub)
        self.start_ecc()

    async def expect_ecc(self, expected, label):
        values = await read_ecc(self.env.host)
        expected = dict(expected)
        for slice_index, count in self.ecc.drops.items():
            expected.setdefault(("drop", slice_index), count)
        errors = compare_ecc(values, expected, label)
        for error in errors:
            self.logger.error(error)
        self.say(f"{label}: ECC registers checked, {len(errors)} wrong")
        return errors

    async def final_checks(self):
        errors = await super().final_checks()
        errors += await self.expect_ecc(self.ecc_final, "at the end")
        return errors

    # Steps
    async def lose(self, name, records, lanes=(0,)):
        """Sends one frame whose record of name is lost to an uncorrectable word, and declares its gap."""
        item = self.universe.instruments[name]
        for record in records:
            if record.instrument == item.ident:
                self.ecc.lose(record.instrument, record.rtype)
        await self.frame(records, lanes=lanes, settle=600)
        declared = self.ecc.declare_gaps()
        assert declared == 1, f"the model lost {declared} records, expected 1"

    async def clear_status(self):
        host = self.env.host
        await host.write(ECC_STATUS, STATUS_UNCORRECTABLE)
        self.ecc.clear_status()
        status = await host.read(ECC_STATUS)
        assert status == 0, f"ECC_STATUS reads {status:#x} after the clear"
        self.say("ECC_STATUS cleared, every basket is rebuilding")

    async def rebuilding(self, number):
        return (await read_slots(self.env.host, number))["rebuilding"]

    async def wait_rebuilt(self, numbers, limit=200_000):
        left = set(numbers)
        start = cycle_now()
        while True:
            for number in sorted(left):
                if not await self.rebuilding(number):
                    left.discard(number)
                    self.ecc.rebuilt(number)
            if not left:
                break
            assert cycle_now() - start < limit, f"baskets {sorted(left)} still rebuilding after {limit} cycles"
            await ClockCycles(self.dut.clk, 500)
            self.watchdog.progress()
        self.say(f"baskets {sorted(numbers)} rebuilt after {cycle_now() - start} cycles")

    async def scrub_on(self, interval=0):
        await self.env.host.write("SCRUB_INTERVAL", interval)
        await self.env.host.write("CTRL", CTRL_TRIGGER_ENABLE | CTRL_SCRUB_ENABLE)
        self.say(f"scrubber on, interval {interval}")

    async def scrub_off(self):
        await self.env.host.write("CTRL", CTRL_TRIGGER_ENABLE)
        self.say("scrubber off")

    async def set_thresholds(self, numbers, buy, sell):
        for number in numbers:
            basket = self.model.tables.baskets[number]
            basket.config = BasketConfig(basket.config.enable, buy, sell, basket.config.coverage_threshold)
            await self.env.host.write_basket_config(number, basket.config)

    async def spoil_state(self, item, flipped):
        """Rewrites the leg's reference with an injection armed, so the stored state word has flipped bits."""
        host = self.env.host
        await arm_injection(host, LEG_STATE, *flipped)
        await host.write_reference(item.slice, item.leg, item.reference)
        assert await injection_used(host), "ECC_INJECT still armed after the leg state write"

    async def read_leg_word(self, name):
        """The stored data bits of a leg state word, and the status of the read."""
        item = self.universe.instruments[name]
        status, word = await command(self.env.host, LEG_STATE, OP_READ, item.leg, item.slice)
        return status, word & ((1 << LEG_STATE_DATA_BITS) - 1)

    async def repair_leg_state(self, name, flipped_data_bits):
        """Reads a leg state word with an uncorrectable error, undoes the data flips and writes it whole."""
        item = self.universe.instruments[name]
        status, word = await self.read_leg_word(name)
        assert status & TBL_ECC_ERROR, f"read of the bad state word of {name}: TBL_STATUS {status:#x}"
        for position in flipped_data_bits:
            word ^= 1 << position
        leg = self.model.tables.legs[(item.slice, item.leg)]
        stored = (word & 0xFFFFFFFF, (word >> 32) & 0xFFFFFFFF, (word >> 162) & 1)
        wanted = (leg.bid & 0xFFFFFFFF, leg.ask & 0xFFFFFFFF, int(leg.halted))
        assert stored == wanted, f"stored state of {name} (bid, ask, halted) {stored}, model {wanted}"
        status, _ = await command(self.env.host, LEG_STATE, OP_WRITE, item.leg, item.slice,
                                  word | LEG_STATE_WRITE_ALL)
        assert not status & (TBL_ERROR | TBL_ECC_ERROR), f"full write of the state of {name}: TBL_STATUS {status:#x}"
        status, _ = await self.read_leg_word(name)
        assert not status & TBL_ECC_ERROR, f"state word of {name} still bad after the repair: {status:#x}"
        self.say(f"state word of leg {name} rewritten whole")
