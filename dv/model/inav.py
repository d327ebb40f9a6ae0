# Record-level model of the whole block

from collections import Counter, defaultdict, deque
from dataclasses import dataclass, field

from . import protection as ecc_words
from .hashes import bucket_hash
from .inhibit import GapInhibit, HELD, UNKNOWN
from .parser import FrameCheck, LaneFilter
from .protection import Protection, UNCORRECTABLE
from .records import QUOTE, TRADE, HALT, RESUME, SNAPSHOT, HEARTBEAT, KNOWN_TYPES
from .state import (ACC_BITS, ADDITIVE, ETF_FIELDS, PRICE_MAX, PRICE_MIN, SCALED_BITS, Tables, rate_place,
                    wrap_signed)

LANES = 4
CHANNELS = 64
TAG_FRAME_BITS = 6
GAP_EPOCH_MASK = 0xFFFF

TABLE_LEG_STATE = 2
TABLE_LEG_BASIS = 12

# Cycles from the model taking a frame to its slice losing a record to an uncorrectable word, at most
LOSS_LATENCY = 256
BUY, SELL = 0, 1

# Walk kinds, by what they may do at the resolver
TICK, STATUS, BASIS = "tick", "status", "basis"


@dataclass(frozen=True)
class Trigger:
    tag: int
    basket: int
    side: int
    price: int

    def __str__(self):
        return f"tag {self.tag:#04x} basket {self.basket} {'sell' if self.side else 'buy'} @ {self.price}"


@dataclass(frozen=True)
class Step:
    """One update of one basket: the state tuple before it, the change to its summed places and the places it
    overwrites (the ETF fields or a group's rates), as (place, value) pairs."""
    frame: object
    before: tuple
    delta: tuple
    sets: tuple = ()

    @property
    def etf(self):
        places = dict(self.sets)
        return tuple(places[place] for place in range(ETF_FIELDS.start, ETF_FIELDS.stop)) \
            if ETF_FIELDS.start in places else None


@dataclass
class Frame:
    """One frame as the model saw it on its lane."""
    lane: int
    index: int                      # position among all frames of the lane
    number: int | None              # internal frame number, numbered frames only
    outcome: object
    legs: set = field(default_factory=set)
    baskets: set = field(default_factory=set)
    source: object = None           # the stimulus item, for its start cycle
    arrival: int = 0                # model cycle at which the frame was handed over
    in_window: bool = False         # a side would have fired while the gap inhibit may have ended

    @property
    def start_cycle(self):
        return getattr(self.source, "start_cycle", None)

    @property
    def earliest_cycle(self):
        start = self.start_cycle
        return self.arrival if start is None else start

    @property
    def tag(self):
        if self.number is None:
            return None
        return (self.lane << TAG_FRAME_BITS) | (self.number & ((1 << TAG_FRAME_BITS) - 1))

    @property
    def verdict(self):
        return self.outcome.verdict


@dataclass(frozen=True)
class BasisOutcome:
    """How the block answers a basis write: ERROR, ECC_ERROR and whether a basis walk was made."""
    error: bool = False
    ecc_error: bool = False
    walked: bool = False


@dataclass
class Channel:
    synced: bool = False
    next_seq: int = 0
    gap_epoch: int = 0


class Counters:
    """Expected event counts, each an exact value or a closed interval."""

    def __init__(self):
        self.low = defaultdict(int)
        self.high = defaultdict(int)

    def add(self, key, exact=1):
        self.low[key] += exact
        self.high[key] += exact

    def maybe(self, key, amount=1):
        self.high[key] += amount

    def keys(self):
        return sorted(set(self.low) | set(self.high), key=str)

    def bounds(self, key):
        return self.low.get(key, 0), self.high.get(key, 0)


class InavModel:
    """Frames in at the lanes; triggers, verdicts, counters and basket state out.

    Records are applied in the order the frames are given. A record whose sequence number runs
    ahead of its channel is held at its lane head, as in the block, until its twin lane fills the
    gap or settle() declares the gap. Killed frames change no committed state; their records are
    kept for the output rules.
    """

    def __init__(self, tables: Tables, filters=None):
        self.tables = tables
        self.check = [FrameCheck(filters[lane] if filters else LaneFilter()) for lane in range(LANES)]
        self.channels = defaultdict(Channel)
        self.lane_queue = [deque() for _ in range(LANES)]
        self.frames = [[] for _ in range(LANES)]
        self.frame_count = [0] * LANES
        self.counters = Counters()
        self.triggers = []                      # expected committed triggers in model order
        self.optional = []                      # triggers that may or may not appear
        self.history = defaultdict(list)        # basket -> [Step] in model order
        self.inhibit = GapInhibit()
        self.inhibit.revisit_legs = max(Counter(slice_index for slice_index, _ in tables.legs).values(), default=0)
        self.clock = lambda: 0                  # current cycle, set by a bench that has one
        self.gap_hold = 0
        self.trigger_enable = True
        self.exact = True                       # every evaluation is predicted exactly
        self.log = []
        self.protection = Protection(self.counters)
        self.list_rows = {}                     # (slice, leg, weight set) -> first list row
        self.symbol_places = {}                 # (slice, instrument) -> (way, bucket, slot)

    # Frames at the lanes
    def frame(self, lane: int, data: bytes, mac_error: bool = False, timing=None) -> Frame:
        outcome = self.check[lane].classify(data, mac_error, timing)
        for name, count in outcome.events.items():
            self.counters.add(("parse", lane, name), count)
        number = None
        if outcome.numbered:
            number = self.frame_count[lane]
            self.frame_count[lane] = (self.frame_count[lane] + 1) & 0xFF
        frame = Frame(lane, len(self.frames[lane]), number, outcome, arrival=self.clock())
        self.frames[lane].append(frame)
        self.inhibit.busy(frame.arrival)
        for record in outcome.records[:outcome.pushed]:
            self.lane_queue[lane].append((record, frame))
        self._run_tracker()
        return frame

    def settle(self):
        """Declare every gap still held, as the block does once the hold time runs out.

        Call it at a quiet point, where the block has drained and declared those gaps.
        """
        now = self.clock()
        self.inhibit.quiet(now)
        while True:
            self._run_tracker()
            held = [lane for lane in range(LANES) if self.lane_queue[lane]]
            if not held:
                return
            lane = held[0]
            record, frame = self.lane_queue[lane][0]

            # The twin lane's head on the same channel with a lower number reached its head first, so it declares
            twin = lane ^ 1
            if twin in held:
                other, _ = self.lane_queue[twin][0]
                if other.channel == record.channel and other.seq < record.seq:
                    lane, record = twin, other
            venue = lane // 2
            channel = self.channels[(venue, record.channel)]
            channel.gap_epoch = (channel.gap_epoch + 1) & GAP_EPOCH_MASK
            channel.next_seq = record.seq
            self.counters.add(("track", venue, "GAP"))

            # Either copy may declare, no sooner than the hold time after its frame started
            starts = [waiting.earliest_cycle for twin in (2 * venue, 2 * venue + 1)
                      for queued, waiting in self.lane_queue[twin] if queued.channel == record.channel]
            self.inhibit.declare(min(starts) + self.gap_hold, now)
            self._note(f"gap declared on venue {venue} channel {record.channel} at seq {record.seq}")
            self._update_epochs(venue, record.channel, channel.gap_epoch)

    def inhibit_state(self):
        return self.inhibit.state(self.clock())

    # Scanner and scrubber
    def mark_stale(self, key):
        """The scanner found the leg past its limit; a fresh leg loses its freshness with a status walk.

        STALE counts only when the leg becomes stale, so a visit to a leg that is stale already counts nothing.
        """
        leg = self.tables.legs[key]
        was_fresh = leg.fresh
        if leg.stale:
            return
        leg.stale = True
        self.counters.add(("slice", key[0], "STALE"))
        if was_fresh:
            self._apply_walk(leg, 0, 0, -1, None, key=key, kind=STATUS)

    def rebuild(self, number, weight_set, cash):
        """A swap's check: the basket moves to weight_set and its row is recomputed from the committed legs."""
        basket = self.tables.baskets[number]
        basket.weight_set = weight_set
        basket.cash = cash
        self.resync(number)
        basket.rebuilding = False

    def resync(self, number):
        """Sets the running fields and groups of one basket to the dot product, as a scrub correction does."""
        basket = self.tables.baskets[number]
        expected = self.tables.expected_state(number)
        for group, values in enumerate(expected["groups"]):
            basket.value_bid[group] = wrap_signed(values["value_bid"], ACC_BITS)
            basket.value_ask[group] = wrap_signed(values["value_ask"], ACC_BITS)
            basket.rate_bid[group] = values["rate_bid"]
            basket.rate_ask[group] = values["rate_ask"]
        for name in ("coverage", "bad_critical", "etf_scaled_bid", "etf_scaled_ask", "etf_raw_bid", "etf_raw_ask"):
            setattr(basket, name, expected[name])

    def initialize(self, number, cash, bad_critical, rebuilding=False):
        """A basket row initialization: the dollar group at the cash, every other group and rate, coverage and the
        ETF fields 0, arming kept.

        Killed frames change nothing here, so initialize a basket only while its FX and ETF legs hold no price, or
        quote them again before a frame of theirs is killed: the undo of a walk that reached the basket writes the
        committed rates back, where the model keeps the cleared ones.
        """
        basket = self.tables.baskets[number]
        basket.clear_groups(cash)
        basket.bad_critical = bad_critical
        basket.rebuilding = rebuilding
        for name in ("coverage", "etf_scaled_bid", "etf_scaled_ask", "etf_raw_bid", "etf_raw_ask"):
            setattr(basket, name, 0)

    # Memory protection
    def clear_ecc_status(self):
        """A write of 1 to ECC_STATUS.UNCORRECTABLE: while it was set, every basket starts rebuilding."""
        if not self.protection.clear_status():
            return False
        for basket in self.tables.baskets.values():
            basket.rebuilding = True
        return True

    def rebuilt(self, number):
        """The basket's rebuild has been applied, as the test saw in view 3 of its row.

        The ports show a rebuild only through the rebuilding bit, so the test tells the model when it
        has seen the bit clear, and the row is then the recompute from the committed legs.
        """
        self.resync(number)
        self.tables.baskets[number].rebuilding = False

    def scanner_sweep(self, slices=range(4)):
        self.protection.scanner_sweep(slices)

    def patrol(self, memories=None):
        if memories is None:
            self.protection.patrol()
        else:
            self.protection.patrol(memories)

    def _lose(self, record, venue, slice_index):
        """A record lost to an uncorrectable word: ECC_DROP, and a gap without a sequence change."""
        self.counters.add(("slice", slice_index, "ECC_DROP"))
        channel = self.channels[(venue, record.channel)]
        channel.gap_epoch = (channel.gap_epoch + 1) & GAP_EPOCH_MASK
        self.counters.add(("track", venue, "GAP"))
        now = self.clock()
        self.inhibit.declare(now, now + LOSS_LATENCY)
        self._note(f"{record} lost to an uncorrectable word, gap declared on venue {venue} channel {record.channel}")
        self._update_epochs(venue, record.channel, channel.gap_epoch)

    def _lookup_words(self, slice_index, instrument):
        if not self.protection.flips:
            return ()
        return tuple(ecc_words.symbol_place(slice_index, way, bucket_hash(instrument, way), slot)
                     for way in (0, 1) for slot in (0, 1))

    def _walk_words(self, key):
        """(entry, code word) of every entry a walk of the leg reads, in list order."""
        leg = self.tables.legs[key]
        walked = []
        for weight_set in (0, 1):
            first = self.list_rows.get((key[0], key[1], weight_set))
            for index, entry in enumerate(leg.config.lists[weight_set]):
                if self.tables.baskets[entry.basket].weight_set != weight_set:
                    continue
                word = None if first is None else ecc_words.list_entry(key[0], weight_set, first + index // 2,
                                                                        index % 2)
                walked.append((entry, word))
        return walked

    # Tracker
    def _run_tracker(self):
        progress = True
        while progress:
            progress = False
            for lane in range(LANES):
                while self.lane_queue[lane]:
                    record, frame = self.lane_queue[lane][0]
                    if not self._track(record, frame, lane):
                        break
                    self.lane_queue[lane].popleft()
                    progress = True

    def _track(self, record, frame, lane) -> bool:
        venue = lane // 2
        if frame.verdict == "kill":
            for name in ("KILLED", "APPLIED", "DUPLICATE", "BAD_CHANNEL", "BAD_TYPE", "HEARTBEAT"):
                self.counters.maybe(("track", venue, name))
            self._spec_record(record, frame)
            return True
        if record.channel >= CHANNELS:
            self.counters.add(("track", venue, "BAD_CHANNEL"))
            return True
        channel = self.channels[(venue, record.channel)]
        if not channel.synced:
            channel.synced = True
            channel.next_seq = record.seq
        if record.seq < channel.next_seq:
            self.counters.add(("track", venue, "DUPLICATE"))
            return True
        if record.seq > channel.next_seq:
            return False
        channel.next_seq = record.seq + 1
        if record.rtype not in KNOWN_TYPES:
            self.counters.add(("track", venue, "BAD_TYPE"))
        elif record.rtype == HEARTBEAT:
            self.counters.add(("track", venue, "HEARTBEAT"))
        else:
            self._forward(record, frame, venue, channel.gap_epoch)
        return True

    def _forward(self, record, frame, venue, stamp):
        self.counters.add(("track", venue, "APPLIED"))
        self._slice(record, frame, venue, stamp)

    def _update_epochs(self, venue, channel, epoch):
        for leg in self.tables.legs.values():
            if leg.config.venue == venue and leg.config.channel == channel:
                was_fresh = leg.fresh
                leg.channel_epoch = epoch
                if was_fresh and not leg.fresh:
                    self._apply_walk(leg, 0, 0, -1, None, kind=STATUS)

    # Leg state and filter
    def _locate(self, record):
        entry = self.tables.symbols.get(record.instrument)
        routed = self.tables.slice_of(record.instrument)
        if entry is None or entry[0] != routed:
            return routed, None
        return routed, entry

    def _spec_record(self, record, frame):
        slice_index, key = self._locate(record)
        for name in ("LOOKUP_MISS", "CHANNEL", "KILLED", "SUSPECT", "NO_REFERENCE", "ZERO", "CROSSED", "BAND",
                     "RANGE", "UNDO"):
            self.counters.maybe(("slice", slice_index, name))
        if key is None:
            return
        frame.legs.add(key)
        for entry in self.tables.entries(key):
            frame.baskets.add(entry.basket)

        # A killed record may or may not reach the words it would read
        words = (ecc_words.leg_config(*key), ecc_words.leg_state(*key), ecc_words.leg_basis(*key))
        words += self._lookup_words(slice_index, record.instrument)
        words += tuple(word for _, word in self._walk_words(key) if word is not None)
        for word in words:
            state = self.protection.state(word)
            if state != ecc_words.CLEAN:
                self.counters.maybe(("ecc", word.memory, "CORRECTED" if state == ecc_words.CORRECTED
                                     else "UNCORRECTABLE"))

    def _slice(self, record, frame, venue, stamp):
        slice_index, key = self._locate(record)

        # A bad place never matches, and a miss beside one loses the record
        places = self._lookup_words(slice_index, record.instrument)
        found = self.protection.read(*places) if places else {}
        bad = {word for word, state in found.items() if state == UNCORRECTABLE}
        if key is not None and bad:
            place = self.symbol_places.get((slice_index, record.instrument))
            if place is not None and ecc_words.symbol_place(slice_index, *place) in bad:
                key = None
        if key is None:
            if bad:
                self._lose(record, venue, slice_index)
            else:
                self.counters.add(("slice", slice_index, "LOOKUP_MISS"))
            return
        leg = self.tables.legs[key]
        frame.legs.add(key)

        # Read the leg's configuration, state and basis words
        state_word = ecc_words.leg_state(*key)
        if self.protection.flips:
            words = (ecc_words.leg_config(*key), state_word, ecc_words.leg_basis(*key))
            if UNCORRECTABLE in self.protection.read(*words).values():
                self._lose(record, venue, slice_index)
                return
        if leg.config.venue != venue or leg.config.channel != record.channel:
            self.counters.add(("slice", slice_index, "CHANNEL"))
            return
        was_fresh = leg.fresh
        old_bid, old_ask = leg.effective_bid, leg.effective_ask
        rtype = record.rtype

        # Drops leave the leg unchanged, rejections set rejected
        if rtype in (QUOTE, TRADE) and stamp != leg.gap_stamp:
            self.counters.add(("slice", slice_index, "SUSPECT"))
            return
        self.protection.repair(state_word)
        reason = None
        if rtype in (QUOTE, TRADE, SNAPSHOT) and not leg.reference_valid:
            reason = "NO_REFERENCE"
        elif rtype in (QUOTE, SNAPSHOT):
            reason = self._quote_fault(leg, record.px0, record.px1)
        elif rtype == TRADE:
            reason = self._price_fault(leg, record.px0)
        if reason:
            self.counters.add(("slice", slice_index, reason))
            leg.rejected = True
        elif rtype in (QUOTE, SNAPSHOT):
            leg.bid, leg.ask = record.px0, record.px1
            leg.has_price = True
            leg.rejected = False
            leg.stale = False
            if rtype == SNAPSHOT:
                leg.gap_stamp = stamp
                leg.halted = record.halted_flag
        elif rtype == TRADE:
            leg.last = record.px0
            leg.reference = record.px0
            leg.stale = False
        elif rtype == HALT:
            leg.halted = True
        elif rtype == RESUME:
            leg.halted = False

        fresh_change = int(leg.fresh) - int(was_fresh)
        d_bid, d_ask = leg.effective_bid - old_bid, leg.effective_ask - old_ask
        if d_bid or d_ask or fresh_change:
            self._apply_walk(leg, d_bid, d_ask, fresh_change, frame, key=key)

    @staticmethod
    def _price_fault(leg, price):
        if price == 0:
            return "ZERO"
        if abs(price - leg.reference) > leg.config.band:
            return "BAND"
        return None

    def _quote_fault(self, leg, bid, ask):
        if bid == 0 or ask == 0:
            return "ZERO"
        if bid > ask:
            return "CROSSED"
        fault = self._price_fault(leg, bid) or self._price_fault(leg, ask)
        if fault is None and not (in_range(bid - leg.basis) and in_range(ask - leg.basis)):
            fault = "RANGE"
        return fault

    # Host commands on the basis
    def write_basis(self, key, value):
        """A LEG_BASIS write that has reached its leg, after any wait for the speculation buffer."""
        leg = self.tables.legs[key]
        basis_word = ecc_words.leg_basis(*key)
        leg_words = (ecc_words.leg_config(*key), ecc_words.leg_state(*key))
        leg_bad = any(self.protection.state(word) == UNCORRECTABLE for word in leg_words)

        # A bad old basis on a leg without a price reaches no basket, so it leaves ECC_STATUS alone
        states = self.protection.read(*leg_words, basis_word, status=leg.has_price or leg_bad)
        ecc_error = UNCORRECTABLE in states.values()
        if leg_bad or (leg.has_price and not (in_range(leg.bid - value) and in_range(leg.ask - value))):
            self.protection.refused(TABLE_LEG_BASIS)
            return BasisOutcome(error=True, ecc_error=ecc_error)
        change = value - leg.basis
        leg.basis = value
        self.protection.write(TABLE_LEG_BASIS, (basis_word,))
        if ecc_error:
            self._note(f"leg {key} basis written over an uncorrectable word, no walk")
            return BasisOutcome(ecc_error=True)
        if not leg.has_price:
            return BasisOutcome()
        self._apply_walk(leg, -change, -change, 0, None, key=key, kind=BASIS)
        return BasisOutcome(walked=True)

    def read_basis(self, key):
        """A host read of LEG_BASIS: (bits 31:0 as returned, ECC_ERROR)."""
        word = ecc_words.leg_basis(*key)
        state = self.protection.read(word)[word]
        value = self.tables.legs[key].basis & 0xFFFFFFFF
        if state == UNCORRECTABLE:
            return ecc_words.stored_data(value, self.protection.flips[word], word.memory), True
        return value, False

    def write_reference(self, key, reference, valid=True):
        """A leg state write with bit 191 clear: it sets the reference and reference-valid and counts nothing."""
        leg = self.tables.legs[key]
        leg.reference = reference
        leg.reference_valid = valid
        self.protection.write(TABLE_LEG_STATE, (ecc_words.leg_state(*key),))

    def write_channel(self, venue, channel, next_seq, synced=True):
        """A channel table write: C and S set to next_seq, which never wraps past 0xFFFFFFFF."""
        state = self.channels[(venue, channel)]
        state.next_seq = next_seq & 0xFFFFFFFF
        state.synced = synced

    def write_full_state(self, key, **fields):
        """A leg state write with bit 191 set: the given fields as written, the basis 0 and its word clean."""
        leg = self.tables.legs[key]
        for name, value in fields.items():
            setattr(leg, name, value)
        leg.basis = 0
        self.protection.write(TABLE_LEG_STATE, (ecc_words.leg_state(*key),))
        self.protection.repair(ecc_words.leg_basis(*key))

    # Fan-out, banks and resolver
    def _apply_walk(self, leg, d_bid, d_ask, fresh_change, frame, key=None, kind=TICK):
        key = key or next(k for k, v in self.tables.legs.items() if v is leg)
        gap_state = self.inhibit_state()
        inhibited = fresh_change < 0 or gap_state == HELD or self.protection.uncorrectable
        walked = self._walk_words(key)

        # Read the entries; a lost entry makes no update and raises the inhibit ahead of the next ones
        lost = set()
        if self.protection.flips:
            for position, (_, word) in enumerate(walked):
                if word is not None and self.protection.read(word)[word] == UNCORRECTABLE:
                    lost.add(position)
        first_lost = min(lost, default=None)

        for position, (entry, _) in enumerate(walked):
            if position in lost:
                continue
            basket = self.tables.baskets[entry.basket]
            if frame is not None:
                frame.baskets.add(entry.basket)
            before = basket.accumulated()
            sets = ()
            if entry.etf:
                if kind != STATUS:
                    bid, ask = leg.effective_bid, leg.effective_ask
                    basket.etf_raw_bid, basket.etf_raw_ask = bid, ask
                    basket.etf_scaled_bid = wrap_signed(entry.weight * bid, SCALED_BITS)
                    basket.etf_scaled_ask = wrap_signed(entry.weight * ask, SCALED_BITS)
                    sets = tuple(zip(range(ETF_FIELDS.start, ETF_FIELDS.stop), basket.accumulated()[ETF_FIELDS]))
            elif entry.fx:
                if kind != STATUS:
                    group = entry.group
                    basket.rate_bid[group], basket.rate_ask[group] = leg.effective_bid, leg.effective_ask
                    sets = ((rate_place(group, 0), leg.effective_bid), (rate_place(group, 1), leg.effective_ask))
            else:
                group = entry.group
                if entry.weight >= 0:
                    basket.value_bid[group] += entry.weight * d_bid
                    basket.value_ask[group] += entry.weight * d_ask
                else:
                    basket.value_bid[group] += entry.weight * d_ask
                    basket.value_ask[group] += entry.weight * d_bid
                basket.coverage += fresh_change * abs(entry.weight)
            if entry.always_critical:
                basket.bad_critical -= fresh_change
            after = basket.accumulated()
            delta = tuple(after[place] - before[place] if place in ADDITIVE else 0 for place in range(len(after)))
            self.history[entry.basket].append(Step(frame, before, delta, sets))

            # An update ahead of a lost entry may or may not meet the inhibit
            held = inhibited or (first_lost is not None and position > first_lost)
            window = gap_state == UNKNOWN or (first_lost is not None and position < first_lost and not inhibited)
            self._evaluate(entry.basket, basket, frame, held, can_fire=kind == TICK, window=window)

    def _evaluate(self, number, basket, frame, inhibited, can_fire, window=False):
        conditions = basket.conditions()
        raw = (basket.etf_raw_ask, basket.etf_raw_bid)
        if inhibited:
            for side in (BUY, SELL):
                if can_fire and conditions[side] and basket.armed[side] and basket.gates_open() \
                        and self.trigger_enable:
                    self.counters.add(("out", 0, "BLOCKED"))
            return
        for side in (BUY, SELL):
            if not conditions[side]:
                basket.armed[side] = True
            elif can_fire and basket.armed[side] and basket.gates_open() and self.trigger_enable:
                basket.armed[side] = False
                self.triggers.append((frame, Trigger(frame.tag, number, side, raw[side])))
                if window:
                    frame.in_window = True
                    self.counters.maybe(("out", 0, "BLOCKED"))

    def _note(self, text):
        self.log.append(text)

    # Results
    def numbered_frames(self):
        return [f for lane in range(LANES) for f in self.frames[lane] if f.number is not None]

    def expected_triggers(self):
        return [trigger for _, trigger in self.triggers]


def in_range(price):
    return PRICE_MIN <= price <= PRICE_MAX
