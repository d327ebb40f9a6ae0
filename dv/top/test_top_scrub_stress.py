# Scrubber table and swap stress tests

import itertools
import random
from dataclasses import replace

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from bench import bit
from env import cycle_now
from formats import SCRUB_BASKET_BITS, SCRUB_ENTRIES, SCRUB_ENTRY_BITS, SCRUB_ENTRY_LAYOUT, legal_kind, pack, unpack
from model import BasketConfig, sorted_entries
from model.state import Entry
from regs import (CTRL_SCRUB_ENABLE, CTRL_SWAP_START, CTRL_TRIGGER_ENABLE, IRQ_SCRUB_CORRECT, IRQ_SWAP_DONE,
                  OP_READ, OP_WRITE, SCRUB_BASKET, SCRUB_LIST0, SCRUB_LIST1, STATUS_SWAP_ACTIVE)
from scenario import Universe
from scrubbase import NEVER, ScrubTest, counter, pass_universe
from scrubbing import read_slots, read_status, scrub_basket_word, scrub_entry_word
from steps import P

# Table window traffic
SPARE_FIRST = 20_000
SPARE_COUNT = 1_000
BASKET_WORD_BITS = SCRUB_BASKET_BITS
FIRE_AT = 5_000
BARRIER_HOLD_AT = 1_000
BARRIER_SPOIL_AT = 3_600
BARRIER_RELEASE_AFTER = 200

# Swap under slot releases
SPEC_LEGS = ("L", "N")
REFERENCE_OFFSET = 1250
SPEC_HIGH = 8000
COMMITTED_SPREAD = 300
TARGET_STRIDE = 32
HOLD_AFTER_START = 9
DELAY_RANGE = 352
DELAY_STEP = 11
DRAIN_WAIT = 400
READ_MARGIN = 80
SCRUB_LEAD = 3_000
SCRUB_AFTER = 70
LATE_STARTS = (0, 0, 10, 20, 30, 40)
WALK_SETTLED = 100
FIRING_BASKET = 1015
SPOIL_AFTER_EVENT = 8
REBUILD_HOLD = 300


def scrub_list_table(weight_set):
    return SCRUB_LIST1 if weight_set else SCRUB_LIST0


def random_entry_word(rng):
    """A scrubber entry with every field random, local leg index kept below 2,560 and the kind one the window takes."""
    fields = unpack(rng.getrandbits(SCRUB_ENTRY_BITS), SCRUB_ENTRY_LAYOUT)
    fields["leg"] %= 2560
    if not legal_kind(fields["kind"], fields["group"]):
        fields["kind"] = 0
    return pack(fields, SCRUB_ENTRY_LAYOUT)


def status_steps(samples):
    """Wraps of SCRUB_STATUS.BASKET over the samples, and every step down that is not a wrap."""
    previous = None
    wraps = 0
    faults = []
    for _, seen, number, _, _ in samples:
        if previous is not None and number < previous:
            if previous > 1000 and number < 24:
                wraps += 1
            else:
                faults.append(f"SCRUB_STATUS.BASKET went from {previous} to {number} at cycle {seen}")
        previous = number
    return wraps, faults


class ScrubShadow:
    """The last word written to every scrubber table address, as a read must return it."""

    def __init__(self):
        self.entries = [{}, {}]
        self.baskets = [{}, {}]

    def load(self, scrub):
        for weight_set in (0, 1):
            for number, word in scrub.baskets[weight_set].items():
                self.baskets[weight_set][number] = scrub_basket_word(word.cash, word.first, word.count)
                for index in range(word.first, word.first + word.count):
                    self.entries[weight_set][index] = scrub_entry_word(scrub.lists[weight_set][index])

    def basket(self, weight_set, number):
        # Basket words not loaded are cleared by the init sweep
        return self.baskets[weight_set].get(number, 0)


@pyuvm.test()
class ScrubTableAccessTest(ScrubTest):
    """Reads and writes of both sets' scrubber tables while passes run under ticks, with spoiling writes."""

    long_basket = 1
    firing_basket = 1000
    planned = 48
    extra_per_slice = 400
    cycle_budget = 400_000
    spoil_offsets = (200, 500, 1400, 300)
    cash_step = 123_456_789
    tick_count = 600

    def long_list(self, u, scrub):
        rng = random.Random(93)
        extras = [(slice_index, 100 + index, Entry(self.long_basket, rng.randint(1, 9_999)))
                  for slice_index in range(4) for index in range(self.extra_per_slice)]
        pairs = [(e.slice, e.leg, e) for e in scrub.entries(0, self.long_basket)] + extras
        return sorted_entries(pairs)

    async def load_long(self, u):
        scrub = u.scrub_tables()
        full = self.long_list(u, scrub)
        first = SCRUB_ENTRIES - len(full)
        scrub.load(0, self.long_basket, scrub.cash(0, self.long_basket), full, first)
        for offset, entry in enumerate(full):
            self.preloader.write("scrub_list0", first + offset, scrub_entry_word(entry))
        word = scrub.baskets[0][self.long_basket]
        await self.env.host.write_scrub_basket(0, self.long_basket, word.cash, word.first, word.count)
        self.say(f"basket {self.long_basket}: {len(full)} scrubber entries from {first}")
        self.scrub = scrub
        self.shadow = ScrubShadow()
        self.shadow.load(scrub)
        self.long_range = (first, first + len(full))

    # Table window access
    async def read_entry(self, weight_set, index, when):
        _, word = await self.env.host.table(scrub_list_table(weight_set), OP_READ, index)
        want = self.shadow.entries[weight_set][index]
        self.reads += 1
        if word != want:
            self.errors.append(f"{when}: set {weight_set} entry {index} reads {word:#x}, last written {want:#x}")

    async def write_entry(self, weight_set, index, word):
        await self.env.host.table(scrub_list_table(weight_set), OP_WRITE, index, word=word)
        self.shadow.entries[weight_set][index] = word
        self.writes += 1

    async def read_basket_word(self, weight_set, number, when):
        _, word = await self.env.host.table(SCRUB_BASKET, OP_READ, number | (weight_set << 10))
        want = self.shadow.basket(weight_set, number)
        self.reads += 1
        if word != want:
            self.errors.append(f"{when}: set {weight_set} basket word {number} reads {word:#x}, last written "
                               f"{want:#x}")

    async def write_basket_word(self, weight_set, number, word):
        await self.env.host.table(SCRUB_BASKET, OP_WRITE, number | (weight_set << 10), word=word)
        self.shadow.baskets[weight_set][number] = word
        self.writes += 1

    async def harmless_op(self, rng):
        """One read, or a write to a word that no pass of set 0 reads, followed by its read-back."""
        roll = rng.random()
        first, end = self.long_range
        if roll < 0.30:
            await self.read_entry(0, rng.randrange(first, end), "long list read")
        elif roll < 0.45:
            weight_set = rng.randrange(2)
            indices = sorted(self.shadow.entries[weight_set])
            await self.read_entry(weight_set, rng.choice(indices), "entry read")
        elif roll < 0.60:
            weight_set = rng.randrange(2)
            number = rng.choice([rng.randrange(1024), rng.randrange(self.planned)])
            await self.read_basket_word(weight_set, number, "basket word read")
        elif roll < 0.80:
            weight_set = rng.randrange(2)
            index = SPARE_FIRST + rng.randrange(SPARE_COUNT)
            for _ in range(rng.choice([1, 1, 2])):
                await self.write_entry(weight_set, index, random_entry_word(rng))
            await self.read_entry(weight_set, index, "spare entry read-back")
        elif roll < 0.90:
            number = rng.randrange(1024)
            await self.write_basket_word(1, number, rng.getrandbits(BASKET_WORD_BITS))
            await self.read_basket_word(1, number, "set 1 basket word read-back")
        else:
            indices = sorted(self.shadow.entries[1])
            index = rng.choice(indices)
            await self.write_entry(1, index, random_entry_word(rng))
            await self.read_entry(1, index, "set 1 entry read-back")

    async def wait_long_open(self):
        return await self.wait_status(lambda b, is_open, _: is_open and b == self.long_basket, 120_000,
                                      f"a pass of basket {self.long_basket}")

    async def wait_retry(self, count):
        start = cycle_now()
        while cycle_now() - start < 20_000:
            if await self.env.host.read(counter("RETRY")) >= count:
                return
            await ClockCycles(self.dut.clk, 16)
        raise AssertionError(f"RETRY did not reach {count} within 20,000 cycles of the spoiling write")

    async def spoil(self, number, rng):
        """Rewrites a word that the open pass of the long basket reads, at either end of its list first."""
        first, end = self.long_range
        word = self.scrub.baskets[0][self.long_basket]
        if number == 0:
            await self.write_entry(0, first, self.shadow.entries[0][first])
            return f"first entry {first} rewritten with its own value"
        if number == 1:
            await self.write_basket_word(0, self.long_basket, self.shadow.basket(0, self.long_basket))
            return "basket word rewritten with its own value"
        if number == 2:
            # An unpriced extra leg adds nothing to the row whatever its weight
            entry = self.scrub.lists[0][end - 1]
            assert entry.leg >= 100, f"entry {end - 1} is not one of the unpriced legs"
            await self.write_entry(0, end - 1, scrub_entry_word(replace(entry, weight=entry.weight + 17)))
            return f"last entry {end - 1}, an unpriced leg, given a new weight"
        word.cash += self.cash_step
        await self.write_basket_word(0, self.long_basket, scrub_basket_word(word.cash, word.first, word.count))
        return f"cash raised by {self.cash_step}"

    async def near_misses(self, rng):
        """Writes next to the open pass's words that must not spoil it: the entry before its list, its other set."""
        first, _ = self.long_range
        await self.write_entry(0, first - 1, random_entry_word(rng))
        await self.read_entry(0, first - 1, "read-back before the long list")
        await self.write_basket_word(1, self.long_basket, rng.getrandbits(BASKET_WORD_BITS))
        await self.read_basket_word(1, self.long_basket, "read-back of the long basket's set 1 word")

    async def background(self, rng, predicate, what, limit=150_000):
        """Harmless window operations until the latest SCRUB_STATUS sample meets predicate."""
        start = cycle_now()
        done = 0
        while True:
            latest = self.watch_status.latest()
            if latest is not None and predicate(*latest[2:]):
                break
            if cycle_now() - start > limit:
                raise AssertionError(f"{what} not seen within {limit} cycles")
            await self.harmless_op(rng)
            done += 1
            if done % 200 == 0:
                self.say(f"{done} window operations while waiting for {what}, SCRUB_STATUS {latest[2:]}")
                self.watchdog.progress()
        self.say(f"{what} after {done} window operations")

    async def freeze(self):
        """Stretches the interval so that the scrubber idles after its current pass, and waits for that."""
        host = self.env.host
        await host.write("SCRUB_INTERVAL", 0xFFFF)
        previous = None
        for _ in range(40):
            await ClockCycles(self.dut.clk, 500)
            status = await read_status(host)
            if status == previous and not status[1]:
                return status
            previous = status
        raise AssertionError(f"the scrubber did not idle with the longest interval, SCRUB_STATUS {previous}")

    async def out_of_order(self):
        """Gives the long list a repeated leg, which must end the retried pass for ORDER."""
        first, end = self.long_range
        index = first + 40
        self.restore = (index, self.shadow.entries[0][index])
        await self.write_entry(0, index, self.shadow.entries[0][index - 1])
        return f"entry {index} made a copy of the entry before it"

    async def scenario(self):
        host = self.env.host
        self.errors = []
        self.reads = self.writes = 0
        u = self.universe = pass_universe(91, baskets=self.planned, shadow=True)
        u.instrument("Z", 1, 5)
        u.instrument("Y", 1, 6)
        plan = u.basket(self.firing_basket, [("Z", 1, False)], "Y", 1, 0, BasketConfig(True, FIRE_AT, NEVER, 0))
        plan.members1, plan.cash1, plan.cu1 = plan.members, 0, 1
        await self.fast_bring_up(u)
        await self.load_long(u)
        await self.open_prices(["E", "L", "M", "N", "Y", "Z"])
        await host.write("IRQ_ENABLE", IRQ_SCRUB_CORRECT)
        rng = random.Random(91)
        tasks = await self.ticks(["L", "M", "N", "E"], self.tick_count, random.Random(92), gap=(60, 200),
                                 kill_every=5)
        self.watch_status = self.watch(period=4)
        await self.scrub_on()

        # Spoil four passes in a row
        for number, offset in enumerate(self.spoil_offsets):
            await self.spoil_pass(number, offset, rng, self.spoil)
        self.model.tables.baskets[self.long_basket].cash += self.cash_step

        # Finish the round, then spoil in the barrier and break the order
        await self.background(rng, lambda b, is_open, _: b > 600, "the scrubber past basket 600")
        for task in tasks:
            await task
        self.say("ticks sent")
        await self.background(rng, lambda b, is_open, _: b == self.long_basket and is_open,
                              f"the second round's pass of basket {self.long_basket}")
        await self.barrier_spoil(rng)
        await self.spoil_pass(len(self.spoil_offsets) + 1, 200, rng, lambda number, rng: self.out_of_order())
        start = cycle_now()
        while await host.read(counter("ORDER")) == 0:
            assert cycle_now() - start < 20_000, "the retried pass over a repeated leg did not count ORDER"
            await ClockCycles(self.dut.clk, 16)
        await self.write_entry(0, *self.restore)
        self.say(f"ORDER counted {cycle_now() - start} cycles after the retry, entry {self.restore[0]} restored")
        await self.background(rng, lambda b, is_open, _: b > self.planned + 8,
                              f"the scrubber past basket {self.planned + 8}")

        # Count visits with the scrubber idle
        frozen = await self.freeze()
        self.watch_status.stop()
        counts = await self.counts()
        wraps, faults = status_steps(self.watch_status.samples)
        self.errors += faults
        self.errors += [f"SCRUB_STATUS shows a swap at cycle {seen}" for _, seen, _, _, swapping
                        in self.watch_status.samples if swapping][:1]
        visited = wraps * 1024 + frozen[0] + 1
        self.say(f"scrubber idle at basket {frozen[0]} after {wraps} wraps, {visited} baskets visited; "
                 f"{self.reads} table reads and {self.writes} table writes checked")
        windows = self.watch_status.passes(self.long_basket)
        self.say(f"passes of basket {self.long_basket} seen: {[(a, b - a) for a, b in windows]}")
        for task in tasks:
            await task
        await self.quiesce()
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"
        fired = [(m.basket, m.side) for m in self.triggers()]
        assert fired == [(self.firing_basket, 0)], f"triggers {fired}, expected the one held on the stream"
        retries = len(self.spoil_offsets) + 2
        assert counts["RETRY"] == retries, f"{retries} spoiled passes expected: {counts}"
        assert counts["CORRECT"] == 1, f"the cash change must be corrected exactly once: {counts}"
        assert counts["ORDER"] == 1 and counts["SWAP"] == 0, f"scrub counters {counts}"
        assert counts["PASS"] == visited - 2, f"{visited} baskets visited, one corrected, one out of order: {counts}"
        await self.check_correct_irq()
        self.baskets_to_check = list(range(0, self.planned, 5)) + [self.long_basket, self.firing_basket]

    async def barrier_spoil(self, rng):
        """Spoils the pass after its reads, while a trigger held on the stream keeps its drain barrier waiting."""
        host = self.env.host
        await self.wait_long_open()
        opened = cycle_now()
        while cycle_now() - opened < BARRIER_HOLD_AT:
            await self.read_entry(0, rng.randrange(*self.long_range), "read before the held trigger")

        # An update retires only once its trigger has left, so the barrier cannot end while the stream is held
        self.env.triggers.set_pause(itertools.repeat(True))
        u = self.universe
        await self.frame([u.quote("Z", P + 2 * FIRE_AT, P + 2 * FIRE_AT + 100)], lanes=(2, 3), settle=0)
        while cycle_now() - opened < BARRIER_SPOIL_AT:
            await self.read_entry(0, rng.randrange(*self.long_range), "read behind the held trigger")
        held = bit(self.dut.m_trig_tvalid)
        _, is_open, _ = await read_status(host)
        assert held == 1 and is_open, f"no trigger held ({held}) or the pass closed ({is_open}) before the write"
        first, end = self.long_range
        index = (first + end) // 2
        await self.write_entry(0, index, self.shadow.entries[0][index])
        self.say(f"entry {index} rewritten {cycle_now() - opened} cycles after the open was seen, with a trigger "
                 f"held since cycle {opened + BARRIER_HOLD_AT}")
        await ClockCycles(self.dut.clk, BARRIER_RELEASE_AFTER)
        self.env.triggers.set_pause(None)
        await self.wait_retry(len(self.spoil_offsets) + 1)

    async def spoil_pass(self, number, offset, rng, action):
        await self.wait_long_open()
        opened = cycle_now()
        await self.near_misses(rng)
        while cycle_now() - opened < offset:
            await self.read_entry(0, rng.randrange(*self.long_range), f"read in pass {number + 1}")
        _, is_open, _ = await read_status(self.env.host)
        assert is_open, f"the pass of basket {self.long_basket} closed before the spoiling write {number + 1}"
        what = await action(number, rng)
        self.say(f"pass {number + 1} of basket {self.long_basket}: {what}, {cycle_now() - opened} cycles after the "
                 f"open was seen")
        await self.wait_retry(number + 1)


def release_universe(seed, targets):
    """Two legs on venue 0 that move the buy spread through 0 near P + 1,250, two on venue 1 that barely move it.

    Cash puts the buy spread of each set at 0 with L and N at P + 1,250, so committed prices within 300 of P never
    fire and a speculative L or N at P + 8,000 always would.
    """
    u = Universe(seed=seed)
    rng = u.rng
    u.instrument("L", 0, 0, slice_index=0)
    u.instrument("N", 0, 1, slice_index=3)
    u.instrument("M", 1, 0, slice_index=1)
    u.instrument("E", 1, 1, slice_index=2)
    reference = {"L": P + REFERENCE_OFFSET, "N": P + REFERENCE_OFFSET, "M": P + 100}

    def balance(members, cu):
        return cu * (P + 100) - sum(weight * reference[name] for name, weight, _ in members)

    u.instrument("Z", 1, 5)
    u.instrument("Y", 1, 6)
    plan = u.basket(FIRING_BASKET, [("Z", 1, False)], "Y", 1, 0, BasketConfig(True, FIRE_AT, NEVER, 0))
    plan.members1, plan.cash1, plan.cu1 = plan.members, 0, 1
    for number in targets:
        members = [("L", rng.randint(20_000, 40_000), True), ("N", rng.randint(20_000, 40_000), False),
                   ("M", -rng.randint(1, 40_000), rng.random() < 0.5)]
        cu = rng.randint(1, 89)
        plan = u.basket(number, members, "E", cu, balance(members, cu), BasketConfig(True, 0, NEVER, 0))
        plan.members1 = [(name, weight + rng.randint(-99, 99), critical) for name, weight, critical in members]
        plan.cu1 = cu + 1
        plan.cash1 = balance(plan.members1, plan.cu1)
    return u


class SwapReleaseTest(ScrubTest):
    """Weight swap while speculative frames on the baskets' legs end at swept times around each basket's pass.

    One target basket in every 32 is on the legs. Ahead of each target's pass an A copy on L or N is started and
    held after its quote, then let go a swept number of cycles later, so its slot is released at a different point
    of the pass each time. Committed ticks of M and E land in between. After each target's pass, once drained, the
    basket must hold no slot bit, no rebuilding flag and the model's values on the new set. Once per swap, a trigger
    held on the stream keeps a rebuild at its barrier while its set 1 word is rewritten, which must count RETRY.
    """

    seed = 1
    scrub_during = False
    targets = tuple(TARGET_STRIDE * k + k % 8 for k in range(32))
    cycle_budget = 500_000
    idle_budget = 40_000

    def spec_frames(self, name, kill, rng):
        """The A and B copies of one frame: a quote of the leg, then heartbeats that keep the frame long."""
        u = self.universe
        item = u.instruments[name]
        bid = P + rng.randint(-COMMITTED_SPREAD, COMMITTED_SPREAD)
        quote = u.quote(name, bid, bid + 100)
        records = [quote] + [u.heartbeat(item.venue, item.channel) for _ in range(12)]
        if not kill:
            return records, records
        high = P + SPEC_HIGH + rng.randint(0, 1000)
        first = [u.quote(name, high, high + 100, seq=quote.seq)] + records[1:]
        return first, records

    async def venue1_tick(self, rng, delay):
        await ClockCycles(self.dut.clk, delay)
        u = self.universe
        name = rng.choice(["M", "E"])
        spread = 100 if name == "E" else COMMITTED_SPREAD
        bid = P + rng.randint(-spread, spread)
        records = [u.quote(name, bid, bid + 100)]
        faults = self.killed() if rng.random() < 0.3 else None
        items = [self.item(2, u.frame(2, records, faults)), self.item(3, u.frame(3, records))]
        for task in await self.send(items, wait=False):
            await task

    async def event(self, index, target, rng):
        host = self.env.host
        lead = rng.choice([0, 1, 1, 2, 3])
        name = SPEC_LEGS[index % 2]
        kill = rng.random() < 0.6
        delay = (self.phase + DELAY_STEP * index) % DELAY_RANGE
        status = await self.wait_status(lambda b, is_open, _: b >= target - lead, 200_000,
                                        f"the pass of basket {target - lead}")
        if index in (0, len(self.targets) - 1):
            self.passes_during.append((await host.read(counter("PASS")), status))
        if status[0] > target:
            self.missed.append(target)
            self.say(f"basket {target}: the swap was past it at {status}, no frame sent")
            return
        if lead == 0:
            await ClockCycles(self.dut.clk, rng.choice(LATE_STARTS))

        # Hold the A copy after its quote
        first, second = self.spec_frames(name, kill, rng)
        lane0 = self.env.lanes[0].driver.source
        started = cycle_now()
        tasks = await self.send([self.item(0, self.universe.frame(0, first, self.killed() if kill else None))],
                                wait=False)
        await ClockCycles(self.dut.clk, HOLD_AFTER_START)
        lane0.pause = True

        # Tick venue 1 during the hold
        ticks = [cocotb.start_soon(self.venue1_tick(random.Random(rng.getrandbits(32)), rng.randint(0, delay)))
                 for _ in range(rng.randint(0, 2))]
        await ClockCycles(self.dut.clk, 20)
        tasks += await self.send([self.item(1, self.universe.frame(1, second))], wait=False)

        # Read the new set, then release
        release_at = started + HOLD_AFTER_START + 20 + delay
        held_check = None
        while release_at - cycle_now() > READ_MARGIN:
            await self.read_new_set(rng)
            if held_check is None and cycle_now() - started > WALK_SETTLED and release_at - cycle_now() > READ_MARGIN:
                number, is_open, _ = await read_status(host)
                if number > target or (number == target and not is_open):
                    held_check = await read_slots(host, target)
                    if not held_check["mask"]:
                        self.errors.append(f"basket {target} rebuilt while {name} was held under a slot, but its "
                                           f"slot mask is 0 ({held_check})")
        await ClockCycles(self.dut.clk, max(1, release_at - cycle_now()))
        lane0.pause = False
        for task in tasks:
            await task
        ended = cycle_now()
        for task in ticks:
            await task

        # Compare the drained target
        await self.wait_status(lambda b, is_open, _: b > target or (b == target and not is_open), 200_000,
                               f"the close of the pass of basket {target}")
        await ClockCycles(self.dut.clk, DRAIN_WAIT)
        plan = self.universe.baskets[target]
        self.model.rebuild(target, 1, plan.cash1)
        slots = await read_slots(host, target)
        got, _ = await host.read_basket(target)
        want = self.model.tables.expected_basket(target)
        wrong = [f"{key} {got[key]:#x} expected {value:#x}" for key, value in want.items() if got[key] != value]
        windows = self.watch_status.passes(target)
        window = windows[0] if windows else None
        relative = (None if window is None else (started - window[0], ended - window[0], ended - window[1]))
        self.say(f"basket {target}: {name} {'killed' if kill else 'committed'}, started at the pass of "
                 f"{target - lead}, held {delay} cycles, ended at cycle {ended}; pass seen {window}, start, end "
                 f"after open and end after close {relative}; slots {slots}"
                 + ("" if held_check is None else f", while held {held_check}"))
        if slots["mask"] or slots["rebuilding"]:
            self.errors.append(f"basket {target} after its rebuild and the drain: slot mask {slots['mask']:#04x}, "
                               f"rebuilding {slots['rebuilding']}, counts {slots['counts']} ({name} "
                               f"{'killed' if kill else 'committed'}, held {delay} cycles, pass {relative})")
        if wrong:
            self.errors.append(f"basket {target} after its rebuild: {', '.join(wrong)}")
        if window is not None:
            self.placements.append("inside" if window[0] <= ended <= window[1] else
                                   "before" if ended < window[0] else "after")

    async def read_new_set(self, rng):
        """Reads one word of the set that the swap reads and compares it with the loaded tables."""
        host = self.env.host
        number = rng.choice(self.targets)
        word = self.scrub.baskets[1][number]
        if rng.random() < 0.3:
            _, got = await host.table(SCRUB_BASKET, OP_READ, number | (1 << 10))
            want = scrub_basket_word(word.cash, word.first, word.count)
            what = f"set 1 basket word {number}"
        else:
            index = rng.randrange(word.first, word.first + word.count)
            _, got = await host.table(SCRUB_LIST1, OP_READ, index)
            want = scrub_entry_word(self.scrub.lists[1][index])
            what = f"set 1 entry {index}"
        self.reads += 1
        if got != want:
            self.errors.append(f"{what} reads {got:#x} during the swap, loaded {want:#x}")

    async def spoil_rebuild(self):
        """Rewrites the set 1 word of the basket whose rebuild waits at its barrier behind a held trigger."""
        host = self.env.host
        u = self.universe
        self.env.triggers.set_pause(itertools.repeat(True))
        await self.frame([u.quote("Z", P + 2 * FIRE_AT, P + 2 * FIRE_AT + 100)], lanes=(2, 3), settle=REBUILD_HOLD)
        number, is_open, swapping = await read_status(host)
        held = bit(self.dut.m_trig_tvalid)
        assert held == 1 and is_open and swapping, \
            f"no rebuild held open behind the trigger: tvalid {held}, SCRUB_STATUS {(number, is_open, swapping)}"
        word = self.scrub.baskets[1].get(number)
        value = 0 if word is None else scrub_basket_word(word.cash, word.first, word.count)
        await host.table(SCRUB_BASKET, OP_WRITE, number | (1 << 10), word=value)
        await ClockCycles(self.dut.clk, BARRIER_RELEASE_AFTER)
        self.env.triggers.set_pause(None)
        await self.frame([u.quote("Z", P, P + 100)], lanes=(2, 3))
        retries = await host.read(counter("RETRY"))
        self.say(f"set 1 word of basket {number} rewritten while its rebuild was held, RETRY {retries}")
        if retries != 1:
            self.errors.append(f"RETRY counts {retries} after the rebuild of basket {number} was spoiled")

    async def scrub_after_swap(self, passes):
        """Scrub passes resume on the new set, and every target they reach must match without a correction."""
        host = self.env.host
        start = cycle_now()
        while await host.read(counter("PASS")) < passes + SCRUB_AFTER:
            assert cycle_now() - start < 60_000, f"fewer than {SCRUB_AFTER} scrub passes after the swap"
            await ClockCycles(self.dut.clk, 256)
            self.watchdog.progress()
        corrected = await host.read(counter("CORRECT"))
        self.say(f"{SCRUB_AFTER} scrub passes on the new set {cycle_now() - start} cycles after the swap, "
                 f"CORRECT {corrected}")
        if corrected:
            self.errors.append(f"a scrub pass after the swap corrected {corrected} baskets")

    async def probe(self, name):
        """A committed quote of the leg at the speculative price must fire every target once on the new set."""
        u = self.universe
        before = len(self.triggers())
        await self.frame([u.quote(name, P + SPEC_HIGH, P + SPEC_HIGH + 100)], lanes=(0, 1), settle=2500)
        fired = sorted(m.basket for m in self.triggers()[before:])
        tags = sorted({m.tag for m in self.triggers()[before:]})
        await self.frame([u.quote(name, P, P + 100)], lanes=(0, 1), settle=2500)
        self.say(f"probe on {name}: {len(fired)} triggers for {len(self.targets)} targets, tags {tags}")
        if fired != sorted(self.targets):
            missing = sorted(set(self.targets) - set(fired))
            self.errors.append(f"probe on {name}: {len(fired)} triggers, baskets without one {missing[:8]}")

    async def scenario(self):
        host = self.env.host
        self.errors = []
        self.missed = []
        self.placements = []
        self.passes_during = []
        self.reads = 0
        self.phase = (7 * self.seed) % DELAY_STEP
        rng = random.Random(self.seed)
        u = self.universe = release_universe(self.seed, self.targets)
        self.scrub = u.scrub_tables()
        await self.fast_bring_up(u)
        # Open M before L and N, so that no basket meets its buy threshold on the way
        await self.open_prices(["E", "M", "L", "N", "Y", "Z"])
        await host.write("IRQ_ENABLE", IRQ_SWAP_DONE)
        self.watch_status = self.watch(period=2)
        ctrl = CTRL_TRIGGER_ENABLE
        if self.scrub_during:
            await self.scrub_on()
            ctrl |= CTRL_SCRUB_ENABLE
            await ClockCycles(self.dut.clk, SCRUB_LEAD)
        start = cycle_now()
        await host.write("CTRL", ctrl | CTRL_SWAP_START)
        await self.wait_status(lambda b, is_open, swapping: swapping and b < TARGET_STRIDE, 20_000,
                               "the swap's first pass")
        self.say(f"swap started, seed {self.seed}, hold phase {self.phase}")
        for index, target in enumerate(self.targets):
            await self.event(index, target, rng)
            self.watchdog.progress()
            if index == SPOIL_AFTER_EVENT:
                await self.spoil_rebuild()

        # Wait for the swap to end
        while cycle_now() - start < 400_000:
            if not await host.read("STATUS") & STATUS_SWAP_ACTIVE:
                break
            await ClockCycles(self.dut.clk, 256)
            self.watchdog.progress()
        took = cycle_now() - start
        self.watch_status.stop()
        assert not await host.read("STATUS") & STATUS_SWAP_ACTIVE, f"the swap did not end within {took} cycles"
        self.say(f"swap of every basket took {took} cycles with {len(self.targets) - len(self.missed)} held frames, "
                 f"{self.reads} set 1 words read during it")
        swapping = any(sample[4] for sample in self.watch_status.samples)
        status = await read_status(host)
        assert swapping and not status[2], f"SCRUB_STATUS.SWAPPING seen {swapping}, now {status}"

        # Skip the scrub pass that was open at the start
        swap_samples = [sample for sample in self.watch_status.samples if sample[4]]
        opened = next((index for index, sample in enumerate(swap_samples) if sample[2] < TARGET_STRIDE), None)
        assert opened is not None, "SCRUB_STATUS never showed the swap's first baskets"
        wraps, faults = status_steps(swap_samples[opened:])
        self.errors += faults + ([f"the swap's passes wrapped {wraps} times"] if wraps else [])
        (first, first_status), (last, last_status) = self.passes_during
        if first != last or not first_status[2] or not last_status[2]:
            self.errors.append(f"PASS moved from {first} at {first_status} to {last} at {last_status} during the "
                               f"swap")
        passes_after = await host.read(counter("PASS"))
        if self.scrub_during:
            await self.scrub_after_swap(passes_after)
        for number, plan in u.baskets.items():
            self.model.rebuild(number, 1, plan.cash1)
        await self.quiesce()
        placements = {where: self.placements.count(where) for where in ("before", "inside", "after")}
        self.say(f"held frames that ended before, inside and after the target's pass: {placements}")
        for name in SPEC_LEGS:
            await self.probe(name)
        committed = [(tag, len(triggers)) for tag, triggers, kind, _ in self.env.board.checker.groups if kind == 1]
        self.say(f"committed trigger groups (tag, triggers): {committed}")
        counts = await self.counts()
        passes = counts.pop("PASS")
        assert counts == {"CORRECT": 0, "RETRY": 1, "SWAP": 1, "ORDER": 0, "FX_LIST": 0}, f"scrub counters {counts}"
        assert passes >= passes_after + (SCRUB_AFTER if self.scrub_during else 0), f"PASS counts {passes}"
        irq = await host.read("IRQ_STATUS")
        assert irq & IRQ_SWAP_DONE and bit(self.dut.irq) == 1, f"IRQ_STATUS {irq:#x} without swap-done"
        assert len(self.missed) <= len(self.targets) // 4, f"the swap ran past {len(self.missed)} targets"
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"
        self.baskets_to_check = list(self.targets) + [FIRING_BASKET]


@pyuvm.test()
class SwapReleaseSeed1Test(SwapReleaseTest):
    seed = 1


@pyuvm.test()
class SwapReleaseSeed2Test(SwapReleaseTest):
    seed = 2


@pyuvm.test()
class SwapReleaseSeed3Test(SwapReleaseTest):
    seed = 3
    scrub_during = True
