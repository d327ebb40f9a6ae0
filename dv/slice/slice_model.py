"""Word layouts and the reference model of leg state and fan-out."""

from dataclasses import dataclass, field


class Layout:
    """A packed structure, fields listed from the most significant end."""

    def __init__(self, *fields):
        self.fields = []
        offset = sum(width for _, width, *_ in fields)
        self.width = offset
        for name, width, *rest in fields:
            offset -= width
            self.fields.append((name, width, offset, bool(rest and rest[0])))

    def pack(self, **values):
        word = 0
        for name, width, offset, _ in self.fields:
            value = values.get(name, 0)
            word |= (value & ((1 << width) - 1)) << offset
        return word

    def unpack(self, word):
        out = {}
        for name, width, offset, signed in self.fields:
            value = (word >> offset) & ((1 << width) - 1)
            if signed and value >> (width - 1):
                value -= 1 << width
            out[name] = value
        return out


REC_QUOTE, REC_TRADE, REC_HALT, REC_RESUME, REC_SNAPSHOT = 1, 2, 3, 4, 5
WALK_TICK, WALK_UNDO, WALK_STATUS, WALK_BASIS = 0, 1, 2, 3
FRESH_SAME, FRESH_GAIN, FRESH_LOSS = 0, 1, 2
UPD_TICK, UPD_UNDO, UPD_STATUS, UPD_BASIS = 0, 1, 2, 4
ENTRY_NORMAL, ENTRY_ETF, ENTRY_FX = 0, 1, 2
GROUPS = 8
SLOT_FREE, SLOT_SPEC, SLOT_COMMIT, SLOT_KILL = 0, 1, 2, 3
HOST_READ, HOST_WRITE, HOST_INSERT = 0, 1, 2
TBL_LEG_CONFIG, TBL_LEG_STATE, TBL_LIST0, TBL_LIST1, TBL_LEG_BASIS = 1, 2, 3, 4, 12

EV = {name: index for index, name in enumerate([
    "LOOKUP_MISS", "INSERT_FAIL", "CHANNEL", "SUSPECT", "ZERO", "CROSSED", "BAND",
    "NO_REFERENCE", "KILLED", "STALE", "UNDO", "ECC_DROP", "RANGE"])}

LEGS = 2560
PRICE_MIN, PRICE_MAX = -2**31, 2**31 - 1
LIST_ROWS = 6144

LEG_REC = Layout(
    ("lost", 1), ("rtype", 8), ("flags", 8), ("channel", 16), ("seq", 32), ("id", 64), ("px0", 32), ("px1", 32),
    ("venue_onehot", 2), ("gap_epoch", 16),
    ("spec", 1), ("slot", 3), ("epoch", 2), ("tag", 8), ("leg", 12))
GAP_NOTE = Layout(("channel", 7), ("epoch", 16))
WALK = Layout(
    ("kind", 2), ("leg", 12), ("row1", 13), ("count1", 11), ("row0", 13), ("count0", 11),
    ("d_bid", 33, True), ("d_ask", 33, True), ("etf_bid", 32, True), ("etf_ask", 32, True),
    ("fresh", 2), ("spec", 1), ("slot", 3), ("epoch", 2), ("tag", 8), ("slot_first", 1),
    ("mark", 1), ("mark_pass", 4))
UPD = Layout(
    ("kind", 3), ("basket", 10), ("entry", 2), ("group", 3), ("prod_bid", 65, True), ("prod_ask", 65, True),
    ("raw_bid", 32, True), ("raw_ask", 32, True), ("cov", 33, True), ("crit", 2, True),
    ("spec", 1), ("slot", 3), ("epoch", 2), ("tag", 8), ("slot_first", 1), ("mark", 1), ("mark_pass", 4))
HOST_REQ = Layout(
    ("flip_valid", 1), ("flip_two", 1), ("flip_bit0", 8), ("flip_bit1", 8),
    ("op", 2), ("table", 4), ("addr", 16), ("wdata", 192))
HOST_RSP = Layout(("ecc_error", 1), ("error", 1), ("rdata", 192))
LEG_VIEW = Layout(
    ("ecc_bad", 1), ("bid", 32, True), ("ask", 32, True), ("counted_fresh", 1), ("speculative", 1), ("slot", 3))
ECC_REPORT = Layout(("valid", 1), ("count_only", 1), ("uncorrectable", 1), ("mem", 3), ("set", 1), ("slice", 2), ("addr", 16))
ECC_GAP = Layout(("venue", 1), ("channel", 6), ("lane", 2))
ECC_MEM_LEG_STATE, ECC_MEM_LEG_CONFIG, ECC_MEM_LEG_BASIS = 1, 2, 6
BASIS_BITS = 32
LEG_CFG = Layout(
    ("venue", 1), ("channel", 6), ("band", 32), ("stale_limit", 16),
    ("row1", 13), ("count1", 11), ("row0", 13), ("count0", 11))
LEG_WORD = Layout(
    ("counted_fresh", 1), ("stale", 1), ("rejected", 1), ("halted", 1), ("ref_valid", 1), ("has_price", 1),
    ("gap_epoch", 16), ("update_time", 16), ("ref", 32, True), ("last", 32, True), ("ask", 32, True),
    ("bid", 32, True))
ENTRY = Layout(("group", 3), ("basket", 10), ("weight", 32, True), ("critical", 1), ("kind", 2))
HOST_WRITE_ALL = 1 << 191
HOST_IN_BUFFER = 1 << 166


def row_word(entry0, entry1=None):
    """Pack two list entries (dicts) into one 96-bit row."""
    word = ENTRY.pack(**entry0)
    if entry1 is not None:
        word |= ENTRY.pack(**entry1) << ENTRY.width
    return word


@dataclass
class LegConfig:
    venue: int = 0
    channel: int = 0
    band: int = 0
    stale_limit: int = 0
    row0: int = 0
    count0: int = 0
    row1: int = 0
    count1: int = 0

    def word(self):
        return LEG_CFG.pack(**self.__dict__)


@dataclass
class LegState:
    bid: int = 0
    ask: int = 0
    last: int = 0
    ref: int = 0
    ref_valid: int = 0
    has_price: int = 0
    halted: int = 0
    rejected: int = 0
    stale: int = 0
    counted_fresh: int = 0
    gap_epoch: int = 0
    update_time: int = 0

    def copy(self):
        return LegState(**self.__dict__)


@dataclass
class Record:
    leg: int
    rtype: int
    px0: int = 0
    px1: int = 0
    flags: int = 0
    venue: int = 0
    channel: int = 0
    stamp: int = 0
    spec: int = 0
    slot: int = 0
    epoch: int = 0
    tag: int = 0
    lost: int = 0
    accepted_at: object = field(default=None, compare=False)

    def word(self):
        return LEG_REC.pack(
            rtype=self.rtype, flags=self.flags, channel=self.channel, seq=0, id=0,
            px0=self.px0 & 0xFFFFFFFF, px1=self.px1 & 0xFFFFFFFF, venue_onehot=1 << self.venue,
            gap_epoch=self.stamp, spec=self.spec, slot=self.slot, epoch=self.epoch, tag=self.tag, leg=self.leg,
            lost=self.lost)


@dataclass
class Walk:
    kind: int
    leg: int
    d_bid: int
    d_ask: int
    etf_bid: int
    etf_ask: int
    fresh: int


def effective(state, basis):
    """Effective bid and ask of a leg: its prices minus its basis, 0 without a price."""
    if not state.has_price:
        return 0, 0
    return state.bid - basis, state.ask - basis


def in_range(*prices):
    return all(PRICE_MIN <= price <= PRICE_MAX for price in prices)


def fresh_of(state, suspect):
    return int(bool(state.has_price and state.ref_valid and not state.halted and not state.rejected
                    and not suspect and not state.stale))


def fresh_change(before, after):
    if after and not before:
        return FRESH_GAIN
    if before and not after:
        return FRESH_LOSS
    return FRESH_SAME


class LegModel:
    """Committed leg state, applying records one at a time as the specification orders the checks."""

    def __init__(self):
        self.cfg = {}
        self.state = {}
        self.basis = {}
        self.channel_epoch = {}
        self.stale_count = 0

    def leg(self, index):
        return self.state.setdefault(index, LegState())

    def config(self, index):
        return self.cfg.setdefault(index, LegConfig())

    def epoch_of(self, index):
        cfg = self.config(index)
        return self.channel_epoch.get((cfg.venue, cfg.channel), 0)

    def see_stamp(self, record):
        key = (record.venue, record.channel)
        current = self.channel_epoch.get(key, 0)
        if ((record.stamp - current) & 0xFFFF) and ((record.stamp - current) & 0xFFFF) < 0x8000:
            self.channel_epoch[key] = record.stamp

    def check(self, record, base):
        """Return the verdict name, or None when accepted."""
        cfg = self.config(record.leg)
        if record.rtype not in (REC_QUOTE, REC_TRADE, REC_HALT, REC_RESUME, REC_SNAPSHOT):
            return "IGNORE"
        if record.venue != cfg.venue or record.channel != cfg.channel:
            return "CHANNEL"
        if record.rtype in (REC_QUOTE, REC_TRADE) and record.stamp != base.gap_epoch:
            return "SUSPECT"
        if record.rtype in (REC_HALT, REC_RESUME):
            return None
        priced = record.rtype in (REC_QUOTE, REC_SNAPSHOT)
        if not base.ref_valid:
            return "NO_REFERENCE"
        if record.px0 == 0 or (priced and record.px1 == 0):
            return "ZERO"
        if priced and record.px0 > record.px1:
            return "CROSSED"
        prices = [record.px0, record.px1] if priced else [record.px0]
        if any(abs(price - base.ref) > cfg.band for price in prices):
            return "BAND"
        basis = self.basis.get(record.leg, 0)
        if priced and not in_range(record.px0 - basis, record.px1 - basis):
            return "RANGE"
        return None

    def apply(self, record, base=None, now=None):
        """Apply one record to base (the committed state unless given); return (state, verdict, walk). With the
        time base given, a record that leaves the update time as it was makes a leg past its limit stale."""
        self.see_stamp(record)
        base = (base or self.leg(record.leg)).copy()
        verdict = self.check(record, base)
        if verdict in ("IGNORE", "CHANNEL", "SUSPECT"):
            return base, verdict, None
        stamped = verdict is None and record.rtype in (REC_QUOTE, REC_TRADE, REC_SNAPSHOT)
        aged = now is not None and not stamped and self.aged(record.leg, base, now)
        now = now or 0
        state = base.copy()
        if verdict is not None:
            state.rejected = 1
        elif record.rtype == REC_HALT:
            state.halted = 1
        elif record.rtype == REC_RESUME:
            state.halted = 0
        elif record.rtype == REC_TRADE:
            state.last = record.px0
            state.ref = record.px0
            state.update_time = now
            state.stale = 0
        else:
            state.bid, state.ask = record.px0, record.px1
            state.has_price = 1
            state.rejected = 0
            state.update_time = now
            state.stale = 0
            if record.rtype == REC_SNAPSHOT:
                state.halted = record.flags & 1
                state.gap_epoch = record.stamp
        if aged:
            state.stale = 1
        suspect = state.gap_epoch != self.epoch_of(record.leg)
        state.counted_fresh = fresh_of(state, suspect)
        change = fresh_change(base.counted_fresh, state.counted_fresh)
        walk = None
        if (state.bid, state.ask, state.has_price) != (base.bid, base.ask, base.has_price) or change != FRESH_SAME:
            walk = self.walk_between(WALK_TICK, record.leg, base, state, change)
        return state, verdict, walk

    def walk_between(self, kind, leg, before, after, change):
        """Walk from one state of a leg to another, in effective prices under the leg's basis."""
        basis = self.basis.get(leg, 0)
        old_bid, old_ask = effective(before, basis)
        new_bid, new_ask = effective(after, basis)
        return Walk(kind, leg, new_bid - old_bid, new_ask - old_ask, new_bid, new_ask, change)

    def undo(self, leg, buffered):
        """Undo walk of a killed entry back to the committed state."""
        committed = self.leg(leg)
        return self.walk_between(WALK_UNDO, leg, buffered, committed,
                                 fresh_change(buffered.counted_fresh, committed.counted_fresh))

    def write_basis(self, leg, value):
        """Apply a basis write to the committed state; return (refused, walk)."""
        state = self.leg(leg)
        old = self.basis.get(leg, 0)
        if state.has_price and not in_range(state.bid - value, state.ask - value):
            return True, None
        self.basis[leg] = value
        if not state.has_price:
            return False, None
        new_bid, new_ask = effective(state, value)
        return False, Walk(WALK_BASIS, leg, old - value, old - value, new_bid, new_ask, FRESH_SAME)

    def view(self, leg, state=None, slot=None):
        """Scrub view of a leg in effective prices: the buffered state with its slot, or the committed one."""
        state = self.leg(leg) if state is None else state
        bid, ask = effective(state, self.basis.get(leg, 0))
        return dict(ecc_bad=0, bid=bid, ask=ask, counted_fresh=state.counted_fresh,
                    speculative=int(slot is not None), slot=slot or 0)

    def aged(self, leg, state, now):
        """True when the time base is more than the leg's staleness limit past the state's update time; 0 is off."""
        limit = self.config(leg).stale_limit
        return limit != 0 and (now - state.update_time) % (1 << 16) > limit

    def past_limit(self, leg, now):
        return self.aged(leg, self.leg(leg), now)

    def scan(self, leg, now):
        """Scanner visit: set stale past the limit, counting STALE; return the status walk of a lost fresh state."""
        state = self.leg(leg)
        if state.stale or not self.past_limit(leg, now):
            return None
        before = state.copy()
        state.stale = 1
        self.stale_count += 1
        state.counted_fresh = fresh_of(state, state.gap_epoch != self.epoch_of(leg))
        change = fresh_change(before.counted_fresh, state.counted_fresh)
        if change == FRESH_SAME:
            return None
        return self.walk_between(WALK_STATUS, leg, before, state, change)

    def commit(self, record, now=None):
        """Apply one record to the committed state, counting STALE where the leg becomes stale."""
        state, verdict, walk = self.apply(record, now=now)
        if state.stale and not self.leg(record.leg).stale:
            self.stale_count += 1
        self.state[record.leg] = state
        return verdict, walk


class PassModel:
    """Scrub pass cursor of one slice: walks formed after a read of a leg at or above theirs are marked."""

    def __init__(self):
        self.open = False
        self.number = 0
        self.cursor = None

    def start(self, number):
        self.open, self.number, self.cursor = True, number, None

    def close(self):
        self.open, self.cursor = False, None

    def read(self, leg):
        if self.open and leg < LEGS:
            self.cursor = leg if self.cursor is None else max(self.cursor, leg)

    def mark(self, leg):
        """Expected (mark, mark_pass) of a walk of this leg formed now."""
        if self.open and self.cursor is not None and leg <= self.cursor:
            return 1, self.number
        return 0, 0


def view_of(state, slot=None):
    """Scrub view of a leg: the buffered state with its slot, or the committed one."""
    bid, ask = effective(state, 0)
    return dict(ecc_bad=0, bid=bid, ask=ask, counted_fresh=state.counted_fresh,
                speculative=int(slot is not None), slot=slot or 0)


class Lists:
    """Membership lists of one slice: per leg, entries in ascending basket order."""

    def __init__(self):
        self.entries = {}
        self.next_row = 0

    def add(self, leg, basket, weight, critical=0, kind=ENTRY_NORMAL, group=0):
        self.entries.setdefault(leg, []).append(
            dict(basket=basket, weight=weight, critical=critical, kind=kind, group=group))

    def layout(self):
        """Give every leg its rows; return {leg: (row, count)} and {row: word}."""
        pointers, rows = {}, {}
        row = 0
        for leg in sorted(self.entries):
            entries = sorted(self.entries[leg], key=lambda e: e["basket"])
            self.entries[leg] = entries
            pointers[leg] = (row, len(entries))
            for k in range(0, len(entries), 2):
                rows[row] = row_word(entries[k], entries[k + 1] if k + 1 < len(entries) else None)
                row += 1
        return pointers, rows

    def baskets(self):
        out = {}
        for leg, entries in self.entries.items():
            for entry in entries:
                out.setdefault(entry["basket"], []).append((leg, entry))
        return out


def walk_updates(walk, entries):
    """Expected updates of a walk over a list: a list of (port, update dict)."""
    out = []
    for position, entry in enumerate(entries):
        w = entry["weight"]
        update = dict(basket=entry["basket"], entry=entry["kind"], group=entry["group"], raw_bid=0, raw_ask=0,
                      cov=0, crit=0, kind={WALK_TICK: UPD_TICK, WALK_UNDO: UPD_UNDO, WALK_STATUS: UPD_STATUS,
                                           WALK_BASIS: UPD_BASIS}[walk.kind])
        priced = entry["kind"] in (ENTRY_ETF, ENTRY_FX)
        if priced:
            update["raw_bid"], update["raw_ask"] = walk.etf_bid, walk.etf_ask
        if entry["kind"] == ENTRY_ETF:
            update["prod_bid"] = w * walk.etf_bid
            update["prod_ask"] = w * walk.etf_ask
        elif entry["kind"] == ENTRY_FX or walk.kind == WALK_STATUS:
            update["prod_bid"] = update["prod_ask"] = 0
        elif w < 0:
            update["prod_bid"], update["prod_ask"] = w * walk.d_ask, w * walk.d_bid
        else:
            update["prod_bid"], update["prod_ask"] = w * walk.d_bid, w * walk.d_ask
        sign = {FRESH_GAIN: 1, FRESH_LOSS: -1, FRESH_SAME: 0}[walk.fresh]
        if not priced:
            update["cov"] = sign * abs(w)
        if priced or entry["critical"]:
            update["crit"] = -sign
        out.append((position % 2, update))
    return out


def always_critical(entry):
    return entry["critical"] or entry["kind"] in (ENTRY_ETF, ENTRY_FX)


@dataclass
class Basket:
    """Basket fields, with the bid and ask values and the rates of every currency group."""
    values: list = field(default_factory=lambda: [[0, 0] for _ in range(GROUPS)])
    rates: list = field(default_factory=lambda: [(0, 0)] * GROUPS)
    etf_scaled_bid: int = 0
    etf_scaled_ask: int = 0
    etf_raw_bid: int = 0
    etf_raw_ask: int = 0
    coverage: int = 0
    bad_critical: int = 0

    @property
    def nav_bid(self):
        return self.values[0][0]

    @property
    def nav_ask(self):
        return self.values[0][1]


class Bank:
    """Applies the updates that leave the engine, as the accumulator banks do."""

    def __init__(self, lists):
        self.baskets = {}
        for basket, members in lists.baskets().items():
            self.baskets[basket] = Basket(
                bad_critical=sum(1 for _, e in members if always_critical(e)))

    def apply(self, update):
        """An FX update sets its group's rates, except on a status walk, which carries none."""
        row = self.baskets.setdefault(update["basket"], Basket())
        if update["entry"] == ENTRY_ETF:
            row.etf_scaled_bid, row.etf_scaled_ask = update["prod_bid"], update["prod_ask"]
            row.etf_raw_bid, row.etf_raw_ask = update["raw_bid"], update["raw_ask"]
        elif update["entry"] == ENTRY_FX:
            if update["kind"] != UPD_STATUS:
                row.rates[update["group"]] = (update["raw_bid"], update["raw_ask"])
        else:
            row.values[update["group"]][0] += update["prod_bid"]
            row.values[update["group"]][1] += update["prod_ask"]
            row.coverage += update["cov"]
        row.bad_critical += update["crit"]


def expected_baskets(lists, legs):
    """Basket fields from committed leg states (a LegModel) in effective prices, by the dot-product invariant."""
    out = {}
    for basket, members in lists.baskets().items():
        row = Basket()
        for leg, entry in members:
            state = legs.leg(leg)
            bid, ask = effective(state, legs.basis.get(leg, 0))
            w = entry["weight"]
            if entry["kind"] == ENTRY_ETF:
                row.etf_scaled_bid, row.etf_scaled_ask = w * bid, w * ask
                row.etf_raw_bid, row.etf_raw_ask = bid, ask
            elif entry["kind"] == ENTRY_FX:
                row.rates[entry["group"]] = (bid, ask)
            else:
                row.values[entry["group"]][0] += w * (bid if w >= 0 else ask)
                row.values[entry["group"]][1] += w * (ask if w >= 0 else bid)
                if state.counted_fresh:
                    row.coverage += abs(w)
            if always_critical(entry) and not state.counted_fresh:
                row.bad_critical += 1
        out[basket] = row
    return out
