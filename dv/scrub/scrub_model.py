"""Scrub pass arithmetic from the specification, and models of the slices' read ports and the banks' fix ports."""

import collections
import random
from dataclasses import dataclass, field

from bank_types import Layout, to_signed, to_unsigned

ACC_BITS = 80
COV_BITS = 48
CRIT_BITS = 16
SCALED_BITS = 64
PRICE_BITS = 32
SLOT_COUNT_BITS = 6
BASKETS = 1024
BANKS = 8
SLICES = 4
SLOTS = 8
EPOCHS = 4
LEG_BITS = 12
LEGS_PER_SLICE = 2560
PASS_BITS = 4
SCRUB_ENTRIES = 40960
SCRUB_ENTRY_BITS = 52
SCRUB_BASKET_BITS = 94
GROUPS = 8
RATE_ONE = 100_000_000
NORMAL, ETF, FX = range(3)
RELEASE_DELAY = 6
RELEASE_WINDOW = 8

HOST_READ, HOST_WRITE, HOST_INSERT, HOST_DELETE = range(4)
(TBL_SYMBOL, TBL_LEG_CONFIG, TBL_LEG_STATE, TBL_LIST0, TBL_LIST1, TBL_BASKET, TBL_BASKET_INIT, TBL_SCRUB_LIST0,
 TBL_SCRUB_LIST1, TBL_SCRUB_BASKET, TBL_INDIRECT, TBL_CHANNEL, TBL_LEG_BASIS) = range(13)
EV_PASS, EV_CORRECT, EV_RETRY, EV_SWAP, EV_ORDER, EV_FX_LIST = range(6)
FIX_OPEN, FIX_CHECK, FIX_ABORT = range(3)

FLIP = Layout(("valid", 1), ("two", 1), ("bit0", 8), ("bit1", 8))
HOST_REQ = Layout(("flip", FLIP), ("op", 2), ("table_sel", 4), ("addr", 16), ("wdata", 192))
HOST_RSP = Layout(("ecc_error", 1), ("error", 1), ("rdata", 192))
LEG_VIEW = Layout(("ecc_bad", 1), ("bid", 32), ("ask", 32), ("counted_fresh", 1), ("speculative", 1), ("slot", 3))
SCRUB_ENTRY = Layout(("group", 3), ("leg", 14), ("weight", 32), ("critical", 1), ("kind", 2))
SCRUB_BASKET = Layout(("cash", 64), ("first", 16), ("count", 14))
LIST_ENTRY = Layout(("group", 3), ("basket", 10), ("weight", 32), ("critical", 1), ("kind", 2))
LIST_ROW = Layout(("entry1", LIST_ENTRY), ("entry0", LIST_ENTRY))
FIX_GROUP = Layout(("nav_bid", 80), ("nav_ask", 80), ("rate_bid", 32), ("rate_ask", 32))
FIX = Layout(("op", 2), ("basket", 10), ("pass_number", 4), ("swap", 1),
             *[(f"group{group}", FIX_GROUP) for group in reversed(range(GROUPS))],
             ("coverage", 48), ("bad_critical", 16), ("etf_scaled_bid", 64), ("etf_scaled_ask", 64),
             ("etf_raw_bid", 32), ("etf_raw_ask", 32), ("slot_count", 48))
FIX_DONE = Layout(("rebuild", 1), ("op", 2), ("mismatch", 1))
STATUS = Layout(("basket", 10), ("pass_open", 1), ("swapping", 1))

ETF_FIELDS = ("etf_scaled_bid", "etf_scaled_ask", "etf_raw_bid", "etf_raw_ask")
GROUP_VALUES = ("nav_bid", "nav_ask")
GROUP_RATES = ("rate_bid", "rate_ask")


def group_field(name, group):
    """Row field of one currency group, such as nav_bid3 or rate_ask1."""
    return f"{name}{group}"


ROW_FIELDS = tuple(group_field(name, group) for group in range(GROUPS) for name in GROUP_VALUES + GROUP_RATES) + \
    ("coverage", "bad_critical") + ETF_FIELDS
FIELD_BITS = {"coverage": COV_BITS, "bad_critical": CRIT_BITS, "etf_scaled_bid": SCALED_BITS,
              "etf_scaled_ask": SCALED_BITS, "etf_raw_bid": PRICE_BITS, "etf_raw_ask": PRICE_BITS}
FIELD_BITS.update({group_field(name, group): ACC_BITS for group in range(GROUPS) for name in GROUP_VALUES})
FIELD_BITS.update({group_field(name, group): PRICE_BITS for group in range(GROUPS) for name in GROUP_RATES})


def flatten_fix(fix):
    """Pass command with each group's values and rates as row fields."""
    flat = {name: value for name, value in fix.items() if not name.startswith("group")}
    for group in range(GROUPS):
        for name, value in fix[f"group{group}"].items():
            flat[group_field(name, group)] = value
    return flat


@dataclass
class Entry:
    slice: int
    leg: int
    weight: int
    critical: bool = False
    etf: bool = False
    group: int = 0
    fx: bool = False
    kind_code: int = None

    @property
    def key(self):
        return (self.slice, self.leg)

    @property
    def kind(self):
        if self.kind_code is not None:
            return self.kind_code
        return ETF if self.etf else (FX if self.fx else NORMAL)

    def word(self):
        return SCRUB_ENTRY.pack(group=self.group, leg=(self.slice << LEG_BITS) | self.leg, weight=self.weight,
                                critical=int(self.critical), kind=self.kind)


@dataclass
class Basket:
    cash: int = 0
    entries: list = field(default_factory=list)
    first: int = 0


@dataclass
class Leg:
    bid: int = 0
    ask: int = 0
    fresh: bool = False
    speculative: bool = False
    slot: int = 0
    ecc_bad: bool = False

    def word(self):
        return LEG_VIEW.pack(bid=self.bid, ask=self.ask, counted_fresh=int(self.fresh),
                             speculative=int(self.speculative), slot=self.slot, ecc_bad=int(self.ecc_bad))


def contribution(entry, leg):
    """What one entry adds to its basket. A normal entry adds its products to its own group, and ETF and FX
    entries are critical and add no coverage."""
    if entry.kind != NORMAL:
        return {"coverage": 0, "bad_critical": 0 if leg.fresh else 1}
    low, high = (leg.bid, leg.ask) if entry.weight >= 0 else (leg.ask, leg.bid)
    return {group_field("nav_bid", entry.group): entry.weight * low,
            group_field("nav_ask", entry.group): entry.weight * high,
            "coverage": abs(entry.weight) if leg.fresh else 0,
            "bad_critical": 1 if entry.critical and not leg.fresh else 0}


def etf_fields(entry, leg):
    return {"etf_scaled_bid": entry.weight * leg.bid, "etf_scaled_ask": entry.weight * leg.ask,
            "etf_raw_bid": leg.bid, "etf_raw_ask": leg.ask}


def overwrites(entry, leg):
    """Fields that an ETF or FX entry's leg sets outright: the ETF prices, or its group's rates."""
    if entry.kind == ETF:
        return etf_fields(entry, leg)
    if entry.kind == FX:
        return {group_field("rate_bid", entry.group): leg.bid, group_field("rate_ask", entry.group): leg.ask}
    return None


def recompute(basket, views):
    """Row of a basket from the views of its legs, its weights and cash, reduced to the field widths."""
    row = {name: 0 for name in ROW_FIELDS}
    row[group_field("nav_bid", 0)] = row[group_field("nav_ask", 0)] = basket.cash
    row[group_field("rate_bid", 0)] = row[group_field("rate_ask", 0)] = RATE_ONE
    counts = [0] * SLOTS
    for entry in basket.entries:
        leg = views[entry.key]
        for name, value in contribution(entry, leg).items():
            row[name] += value
        row.update(overwrites(entry, leg) or {})
        if leg.speculative:
            counts[leg.slot] += 1
    row = {name: to_unsigned(value, FIELD_BITS[name]) for name, value in row.items()}
    return row, counts


def pack_counts(counts):
    word = 0
    for slot in reversed(range(SLOTS)):
        word = (word << SLOT_COUNT_BITS) | to_unsigned(counts[slot], SLOT_COUNT_BITS)
    return word


def unpack_counts(word):
    return [(word >> (SLOT_COUNT_BITS * slot)) & ((1 << SLOT_COUNT_BITS) - 1) for slot in range(SLOTS)]


def sorted_ok(entries):
    keys = [(entry.slice << LEG_BITS) | entry.leg for entry in entries]
    return all(entry.leg < LEGS_PER_SLICE for entry in entries) and all(a < b for a, b in zip(keys, keys[1:]))


def list_fault(entries):
    """Why a pass skips a list: "order" or "fx" for the first entry out of order or of a wrong kind or group (the
    order is checked first), else "fx" when a foreign group holds normal entries but no FX entry, else None."""
    previous = None
    fx_groups = set()
    priced = set()
    for entry in entries:
        key = (entry.slice << LEG_BITS) | entry.leg
        if entry.leg >= LEGS_PER_SLICE or (previous is not None and key <= previous):
            return "order"
        if entry.kind == ETF and entry.group != 0:
            return "fx"
        if entry.kind == FX and (entry.group == 0 or entry.group in fx_groups):
            return "fx"
        if entry.kind not in (NORMAL, ETF, FX):
            return "fx"
        previous = key
        if entry.kind == FX:
            fx_groups.add(entry.group)
        if entry.kind == NORMAL:
            priced.add(entry.group)
    if any(group != 0 and group not in fx_groups for group in priced):
        return "fx"
    return None


class World:
    """Both weight sets, the legs as the slices hold them, and the set each basket is on."""

    def __init__(self):
        self.sets = [{}, {}]
        self.legs = {}
        self.set_sel = [0] * BASKETS

    def basket(self, number, weight_set):
        return self.sets[weight_set].get(number, Basket())

    def leg(self, key):
        return self.legs.setdefault(key, Leg())

    def expected(self, number, weight_set=None):
        if weight_set is None:
            weight_set = self.set_sel[number]
        basket = self.basket(number, weight_set)
        return recompute(basket, {entry.key: self.leg(entry.key) for entry in basket.entries})[0]

    def members(self, key):
        """Baskets whose active list holds the leg, with the entry."""
        found = []
        for number in sorted(set(self.sets[0]) | set(self.sets[1])):
            for entry in self.basket(number, self.set_sel[number]).entries:
                if entry.key == key:
                    found.append((number, entry))
        return found


class Row:
    def __init__(self):
        self.fields = {name: 0 for name in ROW_FIELDS}
        self.slot_mask = 0
        self.slot_counts = [0] * SLOTS
        self.rebuilding = 0


class Capture:
    def __init__(self, basket, pass_number):
        self.basket = basket
        self.pass_number = pass_number
        self.fields = {name: 0 for name in ROW_FIELDS}
        self.written = set()
        self.count_changes = [0] * SLOTS


class Environment:
    """Slices' read ports and banks' fix ports, stepped once a cycle at the falling edge."""

    def __init__(self, dut, world, rng, log):
        self.dut = dut
        self.world = world
        self.rng = rng
        self.log = log
        self.cycle = 0
        self.rows = collections.defaultdict(Row)
        self.capture = [None] * BANKS
        self.read_latency = (2, 4)
        self.read_ready_chance = 1.0
        self.fix_latency = (2, 5)
        self.fix_ready_chance = 1.0
        self.epoch = 0
        self.epoch_period = 8
        self.epoch_timer = 0
        self.epoch_busy = [0] * EPOCHS
        self.epoch_hold = [0] * EPOCHS
        self.barrier_plan = {}
        self.slice_queue = [collections.deque() for _ in range(SLICES)]
        self.cursor = [-1] * SLICES
        self.reads = []
        self.read_cycles = []
        self.answers = []
        self.release_request = 0
        self.release_plan = collections.Counter()
        self.releases = [[] for _ in range(SLOTS)]
        self.check_holds = {}
        self.held = None
        self.offered = 0
        self.offered_leg = 0
        self.fix_offered = None
        self.fix_word = None
        self.fix_queue = collections.deque()
        self.fix_waiting = False
        self.fix_log = []
        self.walks = []
        self.last_due = {}
        self.changes = collections.deque()
        self.pass_state = False
        self.pass_number = None
        self.last_pass = None
        self.open_basket = None
        self.mismatches = 0
        self.matches = 0
        self.rebuilds = 0
        self.errors = []
        self.running = True
        self.on_check = None
        self.refresh_set = None
        self.bad_legs = set()

    # Model checks
    def fail(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    def check_clean(self):
        assert not self.errors, "; ".join(self.errors[:5])

    # Walks of one leg change, formed now
    def apply_change(self, key, leg, lag, pass_open):
        old = self.world.leg(key)
        marked = pass_open and key[1] <= self.cursor[key[0]]
        epoch = self.epoch
        due = max(self.cycle + lag, self.last_due.get(key, 0))
        self.last_due[key] = due
        for number, entry in self.world.members(key):
            before = contribution(entry, old)
            after = contribution(entry, leg)
            delta = {name: after.get(name, 0) - before.get(name, 0) for name in before | after}
            etf = overwrites(entry, leg)
            self.walks.append((due, number, delta, etf, self.pass_number if marked else None, epoch))
            self.epoch_busy[epoch] += 1
        self.world.legs[key] = leg

    def land_walks(self):
        keep = []
        for walk in self.walks:
            due, number, delta, etf, mark, epoch = walk
            if due > self.cycle:
                keep.append(walk)
                continue
            row = self.rows[number]
            for name, value in delta.items():
                row.fields[name] = to_unsigned(row.fields[name] + value, FIELD_BITS[name])
            if etf:
                row.fields.update({name: to_unsigned(value, FIELD_BITS[name]) for name, value in etf.items()})
            capture = self.capture[number % BANKS]
            if mark is not None and capture and capture.basket == number and capture.pass_number == mark:
                for name, value in delta.items():
                    capture.fields[name] += value
                if etf:
                    capture.fields.update(etf)
                    capture.written.update(etf)
            self.epoch_busy[epoch] -= 1
        self.walks = keep

    # Bank side of one pass command
    def apply_fix(self, bank, fix):
        number = fix["basket"]
        row = self.rows[number]
        mismatch = 0
        rebuild = 0
        if fix["op"] == FIX_OPEN:
            self.capture[bank] = Capture(number, fix["pass_number"])
            if fix["swap"]:
                row.rebuilding = 1
            rebuild = row.rebuilding
        elif fix["op"] == FIX_CHECK:
            capture = self.capture[bank]
            if capture is None or capture.basket != number:
                self.fail(f"check of basket {number} with no open pass")
                capture = Capture(number, fix["pass_number"])
            target = {}
            for name in ROW_FIELDS:
                overwritten = name in ETF_FIELDS or name.startswith("rate")
                if overwritten and name in capture.written:
                    value = capture.fields[name]
                elif overwritten:
                    value = fix[name]
                else:
                    value = fix[name] + capture.fields[name]
                target[name] = to_unsigned(value, FIELD_BITS[name])
            mismatch = int(target != row.fields)
            # A swap's check and any check of a rebuilding basket rebuild the row
            rebuild = int(fix["swap"] or row.rebuilding)
            if mismatch or rebuild:
                row.fields = target
            if rebuild:
                counts = unpack_counts(fix["slot_count"])
                # Drop the read count of a slot released from RELEASE_WINDOW cycles before the offer to the apply,
                # which comes two cycles after the take
                applied = fix["cycle"] + 2
                for slot in range(SLOTS):
                    if any(fix["offered"] - RELEASE_WINDOW <= cycle <= applied for cycle in self.releases[slot]):
                        counts[slot] = 0
                    total = to_unsigned(counts[slot] + capture.count_changes[slot], SLOT_COUNT_BITS)
                    row.slot_counts[slot] = total
                    if total:
                        row.slot_mask |= 1 << slot
                row.rebuilding = 0
            self.capture[bank] = None
            if not rebuild:
                self.mismatches += mismatch
                self.matches += 1 - mismatch
            else:
                self.rebuilds += 1
        else:
            self.capture[bank] = None
        return mismatch, rebuild

    # Slot releases
    def drive_releases(self):
        slots = self.release_request | self.release_plan.pop(self.cycle, 0)
        self.release_request = 0
        self.dut.slot_release.value = slots
        if not slots:
            return
        for slot in range(SLOTS):
            if slots >> slot & 1:
                self.releases[slot].append(self.cycle)
        for row in self.rows.values():
            row.slot_mask &= ~slots
        for capture in self.capture:
            if capture:
                capture.count_changes = [0 if slots >> slot & 1 else change
                                         for slot, change in enumerate(capture.count_changes)]

    def sent_counts(self, offered):
        """Speculative answers per slot that a check first offered in the given cycle carries. A release restarts
        its slot's count RELEASE_DELAY cycles later, dropping every answer up to that cycle. The counts are latched
        in the cycle before the offer, a restart in that cycle included, and stay as they are while offered."""
        counts = [0] * SLOTS
        for slot in range(SLOTS):
            restarts = [cycle + RELEASE_DELAY for cycle in self.releases[slot] if cycle + RELEASE_DELAY < offered]
            restart = max(restarts, default=-1)
            counts[slot] = sum(1 for cycle, view in self.answers
                               if view.speculative and view.slot == slot and cycle > restart)
        return counts

    # Drain epochs
    def step_epochs(self):
        if self.cycle in self.barrier_plan:
            self.epoch_hold = [int(self.barrier_plan.pop(self.cycle))] * EPOCHS
        busy = [self.epoch_busy[index] + self.epoch_hold[index] for index in range(EPOCHS)]
        following = (self.epoch + 1) % EPOCHS
        if self.epoch_timer >= self.epoch_period - 1 and not busy[following]:
            self.epoch = following
            self.epoch_timer = 0
        elif self.epoch_timer < self.epoch_period - 1:
            self.epoch_timer += 1
        drained = 0
        for index in range(EPOCHS):
            if index != self.epoch and not busy[index]:
                drained |= 1 << index
        self.dut.epoch.value = self.epoch
        self.dut.drained.value = drained

    def check_pass_signals(self, pass_open, pass_number):
        if pass_open != self.pass_state:
            self.fail(f"pass_open {pass_open}, the answers given call for {int(self.pass_state)}")
        if pass_open and self.pass_number is not None and pass_number != self.pass_number:
            self.fail(f"read port shows pass {pass_number} in pass {self.pass_number}")

    def serve_reads(self, pass_open):
        dut = self.dut
        valid = int(dut.leg_req_valid.value)
        leg_index = int(dut.leg_req_leg.value) if valid else 0

        # Check that a read not taken stays offered, unchanged
        if self.offered and ((valid & self.offered) != self.offered or leg_index != self.offered_leg):
            self.fail(f"read of leg {self.offered_leg} offered to slices {self.offered:#x} was withdrawn or "
                      f"changed before it was taken (now {valid:#x}, leg {leg_index})")

        ready = 0
        for index in range(SLICES):
            if self.rng.random() < self.read_ready_chance:
                ready |= 1 << index
        dut.leg_req_ready.value = ready
        self.offered = valid & ~ready
        self.offered_leg = leg_index
        for index in range(SLICES):
            if valid >> index & 1 and ready >> index & 1:
                if not pass_open:
                    self.fail(f"read of slice {index} leg {leg_index} with no pass open")
                key = (index, leg_index)
                view = self.world.leg(key)
                view = Leg(view.bid, view.ask, view.fresh, view.speculative, view.slot, key in self.bad_legs)
                self.reads.append((self.pass_number, key, view))
                self.read_cycles.append(self.cycle)
                self.cursor[index] = max(self.cursor[index], leg_index)
                due = self.cycle + self.rng.randint(*self.read_latency)
                if self.slice_queue[index]:
                    due = max(due, self.slice_queue[index][-1][0] + 1)
                self.slice_queue[index].append((due, view))

    def answer_reads(self):
        rsp_valid = 0
        words = 0
        for index in range(SLICES):
            queue = self.slice_queue[index]
            if queue and queue[0][0] <= self.cycle:
                _, view = queue.popleft()
                self.answers.append((self.cycle, view))
                rsp_valid |= 1 << index
                words |= view.word() << (LEG_VIEW.width * index)
        self.dut.leg_rsp_valid.value = rsp_valid
        self.dut.leg_rsp_data.value = words

    def hold_check(self, valid):
        """Hold a check of a listed basket, release slots while it waits, and take it a set delay later."""
        if self.held is None and valid:
            fix = FIX.unpack(int(self.dut.fix_req_data.value))
            if fix["op"] == FIX_CHECK and fix["basket"] in self.check_holds:
                slots, delay = self.check_holds.pop(fix["basket"])
                release = self.cycle + 2
                self.release_plan[release] |= slots
                self.held = {"basket": fix["basket"], "offered": self.cycle, "release": release,
                             "until": release + delay}
                self.log(f"check of basket {fix['basket']} held, release {slots:#04x} in cycle {release}, "
                         f"taken from cycle {release + delay}")
        if self.held is not None and self.cycle >= self.held["until"]:
            self.held = None
        return self.held is not None

    def serve_fixes(self):
        dut = self.dut
        valid = int(dut.fix_req_valid.value)
        word = int(dut.fix_req_data.value) if valid else None

        # Check that a command not taken stays offered, unchanged
        if self.fix_word is not None and (valid != self.fix_word[0] or word != self.fix_word[1]):
            self.fail(f"pass command offered to banks {self.fix_word[0]:#x} was withdrawn or changed before it "
                      f"was taken")
        if valid and self.fix_word is None:
            self.fix_offered = self.cycle

        ready = 0xFF if self.rng.random() < self.fix_ready_chance else 0
        if self.hold_check(valid):
            ready = 0
        dut.fix_req_ready.value = ready
        self.fix_word = (valid, word) if valid and not valid & ready else None
        if valid & ready:
            bank = (valid & ready).bit_length() - 1
            if valid & (valid - 1):
                self.fail(f"pass command offered to several banks {valid:#x}")
            fix = flatten_fix(FIX.unpack(int(dut.fix_req_data.value)))
            if fix["basket"] % BANKS != bank:
                self.fail(f"command for basket {fix['basket']} sent to bank {bank}")
            if self.fix_waiting:
                self.fail("pass command sent before the previous one was answered")
            self.fix_waiting = True
            fix["cycle"] = self.cycle
            fix["offered"] = self.fix_offered
            self.fix_log.append(fix)
            self.fix_queue.append((self.cycle + self.rng.randint(*self.fix_latency), bank, fix))

    def answer_fixes(self):
        dut = self.dut
        dut.fix_done_valid.value = 0
        if self.fix_queue and self.fix_queue[0][0] <= self.cycle:
            _, bank, fix = self.fix_queue.popleft()
            self.land_walks()
            if fix["op"] == FIX_CHECK and self.read_cycles:
                fix["read_span"] = self.read_cycles[-1] - self.read_cycles[0] + 1
            if fix["op"] == FIX_CHECK and self.on_check:
                self.on_check(fix)
            mismatch, rebuild = self.apply_fix(bank, fix)
            fix["mismatch"] = mismatch
            fix["rebuild"] = rebuild
            dut.fix_done_valid.value = 1 << bank
            dut.fix_done_data.value = FIX_DONE.pack(op=fix["op"], mismatch=mismatch, rebuild=rebuild)
            self.fix_waiting = False
            if fix["op"] == FIX_OPEN:
                if self.last_pass is not None and fix["pass_number"] != (self.last_pass + 1) % (1 << PASS_BITS):
                    self.fail(f"pass {fix['pass_number']} follows pass {self.last_pass}")
                self.last_pass = fix["pass_number"]
                self.pass_number = fix["pass_number"]
                self.open_basket = fix["basket"]
                self.cursor = [-1] * SLICES
                self.reads = []
                self.read_cycles = []
                self.answers = []
                self.pass_state = True
                if fix["swap"]:
                    self.refresh_set = fix["basket"]
            else:
                if fix["pass_number"] != self.pass_number:
                    self.fail(f"close of pass {fix['pass_number']} in pass {self.pass_number}")
                self.pass_state = False

    async def run(self, clock_edge):
        dut = self.dut
        while self.running:
            await clock_edge()
            self.cycle += 1
            if not int(dut.rst_n.value):
                self.reset_ports()
                continue
            if self.refresh_set is not None:
                self.world.set_sel[self.refresh_set] = int(dut.set_sel.value) >> self.refresh_set & 1
                self.refresh_set = None
            pass_open = bool(int(dut.pass_open.value))
            self.check_pass_signals(pass_open, int(dut.pass_number.value))
            self.serve_reads(pass_open)
            self.drive_releases()
            while self.changes:
                key, leg, lag = self.changes.popleft()
                self.apply_change(key, leg, lag, pass_open)
            self.land_walks()
            self.answer_reads()
            self.serve_fixes()
            self.answer_fixes()
            self.step_epochs()

    def reset_ports(self):
        dut = self.dut
        self.slice_queue = [collections.deque() for _ in range(SLICES)]
        self.fix_queue.clear()
        self.fix_waiting = False
        self.pass_state = False
        self.pass_number = None
        self.last_pass = None
        self.capture = [None] * BANKS
        self.offered = 0
        self.fix_word = None
        self.release_request = 0
        self.release_plan.clear()
        self.held = None
        dut.slot_release.value = 0
        dut.leg_rsp_valid.value = 0
        dut.fix_done_valid.value = 0
        dut.leg_req_ready.value = 0
        dut.fix_req_ready.value = 0
        self.step_epochs()

    # What the scrubber should have sent
    def check_values(self, fix, basket, weight_set):
        views = {key: view for _, key, view in self.reads}
        missing = [entry.key for entry in basket.entries if entry.key not in views]
        if missing:
            self.fail(f"pass {fix['pass_number']} checked basket {fix['basket']} without reading {missing}")
            return
        reads = [key for _, key, _ in self.reads]
        if reads != [entry.key for entry in basket.entries]:
            self.fail(f"pass {fix['pass_number']} read {reads}, not the list in order")
        row, _ = recompute(basket, views)
        for name in ROW_FIELDS:
            if fix[name] != row[name]:
                self.fail(f"basket {fix['basket']} set {weight_set} {name} sent {fix[name]:#x}, model {row[name]:#x}")
        want = pack_counts(self.sent_counts(fix["offered"]))
        if fix["slot_count"] != want:
            self.fail(f"basket {fix['basket']} slot counts {unpack_counts(fix['slot_count'])}, model "
                      f"{unpack_counts(want)}")
