# Instruments, baskets and record streams for the top-level tests

import random
from dataclasses import dataclass, field

import formats

from model import BasketConfig, Basket, Entry, Leg, LegConfig, Record, ScrubTables, Tables, slice_hash
from model.state import DOLLAR_GROUP, FX_GROUPS, fx_entry
from model import sorted_entries
from model import QUOTE, TRADE, HALT, RESUME, SNAPSHOT, HEARTBEAT, FLAG_HALTED
from model.parser import LaneFilter
from wire import build

LANES = 4
SLICES = 4
LEGS_PER_SLICE = 2560
LIST_ROWS = formats.LIST_ROWS
UDP_BASE = 5000
DEFAULT_BAND = 0x7FFFFFFF


@dataclass
class Instrument:
    name: str
    ident: int
    slice: int
    leg: int
    venue: int
    channel: int
    reference: int
    band: int
    basis: int = 0


@dataclass
class BasketPlan:
    """A basket of one test.

    Members are (instrument name, weight, critical) in the dollar group, or (name, weight, critical, group) in any
    group. fx binds each foreign group that the basket uses to its FX leg, {group: instrument name}. members1, cu1,
    cash1 and fx1 are weight set 1, for the swap (fx1 None keeps fx).
    """
    number: int
    members: list
    etf: str
    cu: int
    cash: int = 0
    config: BasketConfig = field(default_factory=BasketConfig)
    cash1: int | None = None
    members1: list | None = None
    cu1: int | None = None
    fx: dict = field(default_factory=dict)
    fx1: dict | None = None

    def set_members(self, weight_set):
        return self.members if weight_set == 0 else self.members1

    def set_fx(self, weight_set):
        return self.fx if weight_set == 0 or self.fx1 is None else self.fx1

    def set_cu(self, weight_set):
        return self.cu if weight_set == 0 or self.cu1 is None else self.cu1

    def entries(self, weight_set=0):
        """(instrument name, list entry) of every entry of the set: members, the ETF entry and the FX entries."""
        members = self.set_members(weight_set)
        if members is None:
            return []
        pairs = []
        for member in members:
            name, weight, critical = member[:3]
            group = member[3] if len(member) > 3 else DOLLAR_GROUP
            pairs.append((name, Entry(self.number, weight, critical, False, group)))
        if self.etf is not None:
            pairs.append((self.etf, Entry(self.number, self.set_cu(weight_set), True, True)))
        for group, name in sorted(self.set_fx(weight_set).items()):
            pairs.append((name, fx_entry(self.number, group)))
        names = [name for name, _ in pairs]
        assert len(set(names)) == len(names), f"basket {self.number} holds a leg twice: {sorted(names)}"
        return pairs


class Universe:
    """Instruments and baskets of one test, loaded into the block and mirrored in the model's tables."""

    def __init__(self, seed=1, hash_seed=0, gap_hold=4000):
        self.rng = random.Random(seed)
        self.hash_seed = hash_seed
        self.gap_hold = gap_hold
        self.instruments = {}
        self.baskets = {}
        self.next_leg = [0] * SLICES
        self.sequence = {}
        self.filters = [LaneFilter(udp_port=UDP_BASE + lane) for lane in range(LANES)]
        self.ip_id = [0] * LANES
        self.tables = None
        self.indirect = [i % SLICES for i in range(256)]
        self.held = set()               # instruments whose symbol the bring-up leaves out

    def shuffle_slices(self):
        """A non-default indirection table, so routing depends on the table and the seed."""
        self.indirect = [self.rng.randrange(SLICES) for _ in range(256)]

    # Instruments and baskets
    def instrument(self, name, venue=0, channel=0, reference=1_000_000, band=DEFAULT_BAND, slice_index=None,
                   ident=None, basis=0):
        while ident is None:
            candidate = self.rng.getrandbits(64)
            routed = self.indirect[slice_hash(candidate, self.hash_seed)]
            if slice_index is None or routed == slice_index:
                ident = candidate
        routed = self.indirect[slice_hash(ident, self.hash_seed)]
        leg = self.next_leg[routed]
        self.next_leg[routed] += 1
        instrument = Instrument(name, ident, routed, leg, venue, channel, reference, band, basis)
        self.instruments[name] = instrument
        return instrument

    def fx_leg(self, name, venue=0, channel=0, **kwargs):
        """An FX leg: an ordinary instrument whose quotes are rates (10^-8 dollar per unit of currency)."""
        kwargs.setdefault("reference", formats.RATE_ONE)
        return self.instrument(name, venue, channel, **kwargs)

    def basket(self, number, members, etf, cu=1, cash=0, config=None, **kwargs):
        """Declares a basket; see BasketPlan for members and fx.

        For example u.basket(5, [("A", 10, True), ("SAP", 3, False, 1)], "E", 4, fx={1: "EUR"}) holds A in dollars,
        SAP in group 1 and the FX leg EUR that sets group 1's rates.
        """
        plan = BasketPlan(number, list(members), etf, cu, cash, config or BasketConfig(False), **kwargs)
        for group in list(plan.fx) + list(plan.fx1 or {}):
            assert DOLLAR_GROUP < group < FX_GROUPS, f"basket {number}: FX entry in group {group}"
        self.baskets[number] = plan
        return plan

    def entries(self, weight_set=0):
        """Membership entries per instrument (leg-major lists), ascending basket order."""
        lists = {name: [] for name in self.instruments}
        for number in sorted(self.baskets):
            for name, entry in self.baskets[number].entries(weight_set):
                lists[name].append(entry)
        for name in lists:
            lists[name].sort(key=lambda entry: entry.basket)
        return lists

    def build_tables(self):
        tables = Tables(self.hash_seed)
        tables.indirect = list(self.indirect)
        lists = [self.entries(0), self.entries(1)]
        for name, item in self.instruments.items():
            config = LegConfig(item.venue, item.channel, item.band, 0, (tuple(lists[0][name]), tuple(lists[1][name])))
            leg = Leg(config, reference=item.reference, reference_valid=item.reference is not None)
            if item.basis:
                leg.basis = item.basis
            tables.legs[(item.slice, item.leg)] = leg
            if name not in self.held:
                tables.symbols[item.ident] = (item.slice, item.leg)
        for number in range(1024):
            tables.baskets[number] = Basket(BasketConfig(enable=False))
        for number, plan in self.baskets.items():
            basket = tables.baskets[number]
            basket.config = plan.config
            basket.cash = plan.cash
            basket.nav_bid = basket.nav_ask = plan.cash
        for number in self.baskets:
            tables.baskets[number].bad_critical = tables.critical_count(number)
        self.tables = tables
        self.lists = lists
        return tables

    # Loading through the host port
    async def load(self, host, log=print, scrub=False):
        tables = self.tables or self.build_tables()
        for lane in range(LANES):
            await host.write(f"LANE_FILTER{lane}", self.filters[lane].udp_port)
        await host.write("GAP_HOLD", self.gap_hold)
        await host.write("HASH_SEED_LO", self.hash_seed & 0xFFFFFFFF)
        await host.write("HASH_SEED_HI", self.hash_seed >> 32)
        changed = [i for i in range(256) if self.indirect[i] != i % SLICES]
        for index in changed:
            await host.set_indirect(index, self.indirect[index])
        if changed:
            log(f"indirection table: {len(changed)} entries moved")

        # Lists first, so that every leg pointer is valid once written
        next_row = [[0] * SLICES, [0] * SLICES]
        pointers = {}
        for weight_set in (0, 1):
            for name, entries in self.lists[weight_set].items():
                item = self.instruments[name]
                first = next_row[weight_set][item.slice]
                for index in range(0, len(entries), 2):
                    second = entries[index + 1] if index + 1 < len(entries) else None
                    await host.write_list_row(item.slice, weight_set, first + index // 2, entries[index], second)
                next_row[weight_set][item.slice] += (len(entries) + 1) // 2
                pointers.setdefault(name, [(0, 0), (0, 0)])[weight_set] = (first, len(entries))
        log(f"lists loaded: {sum(sum(rows) for rows in next_row)} rows")

        for name, item in self.instruments.items():
            if name not in self.held:
                response = await host.insert_symbol(item.slice, item.ident, item.leg)
                placed = (response >> 76) & 1, (response >> 64) & 0xFFF, response & ((1 << 64) - 1)
                assert placed == (1, item.leg, item.ident), f"symbol insert of {name} answered {response:#x}"
            leg = tables.legs[(item.slice, item.leg)]
            await host.write_leg_config(item.slice, item.leg, leg.config, pointers[name])
            if item.reference is not None:
                await host.write_reference(item.slice, item.leg, item.reference)
            if item.basis:
                await host.write_basis(item.slice, item.leg, item.basis)
        futures = sum(1 for item in self.instruments.values() if item.basis)
        log(f"legs loaded: {len(self.instruments)}" + (f", {futures} with a basis" if futures else ""))

        loaded = 0
        for number, plan in sorted(self.baskets.items()):
            critical = tables.critical_count(number)
            if plan.config == BasketConfig(enable=False) and plan.cash == 0 and critical == 0:
                continue
            await host.write_basket_config(number, plan.config)
            await host.init_basket(number, plan.cash, critical)
            loaded += 1
        log(f"baskets loaded: {loaded} of {len(self.baskets)}")
        if scrub:
            await self.load_scrubber(host)

    def scrub_tables(self):
        """Scrubber lists of both weight sets, each basket sorted by slice and local leg index."""
        scrub = ScrubTables()
        for weight_set in (0, 1):
            index = 0
            for number, plan in sorted(self.baskets.items()):
                members = plan.members if weight_set == 0 else plan.members1
                if members is None:
                    continue
                cash = plan.cash if weight_set == 0 else plan.cash1
                pairs = [(self.instruments[name], entry) for name, entry in plan.entries(weight_set)]
                entries = sorted_entries((item.slice, item.leg, entry) for item, entry in pairs)
                index = scrub.load(weight_set, number, cash, entries, index)
        return scrub

    async def load_scrubber(self, host):
        scrub = self.scrub_tables()
        for weight_set in (0, 1):
            for number, word in sorted(scrub.baskets[weight_set].items()):
                await host.write_scrub_basket(weight_set, number, word.cash, word.first, word.count)
                for index in range(word.first, word.first + word.count):
                    entry = scrub.lists[weight_set][index]
                    await host.write_scrub_entry(weight_set, index, entry.slice, entry.leg, entry)

    # Records
    def next_seq(self, venue, channel, consume=True):
        key = (venue, channel)
        value = self.sequence.get(key, 1)
        if consume:
            self.sequence[key] = value + 1
        return value

    def rewind(self, records, venue=0):
        """Give back the sequence numbers of a killed frame, so the next frame reuses them."""
        for record in records:
            key = (venue, record.channel)
            self.sequence[key] = min(self.sequence.get(key, record.seq), record.seq)

    def record(self, rtype, name, px0=0, px1=0, flags=0, seq=None):
        item = self.instruments[name]
        seq = self.next_seq(item.venue, item.channel) if seq is None else seq
        return Record(rtype, item.channel, seq, item.ident, px0, px1, flags)

    def quote(self, name, bid, ask, **kwargs):
        return self.record(QUOTE, name, bid, ask, **kwargs)

    def trade(self, name, price, size=100, **kwargs):
        return self.record(TRADE, name, price, size, **kwargs)

    def halt(self, name, **kwargs):
        return self.record(HALT, name, **kwargs)

    def resume(self, name, **kwargs):
        return self.record(RESUME, name, **kwargs)

    def snapshot(self, name, bid, ask, halted=False, **kwargs):
        return self.record(SNAPSHOT, name, bid, ask, FLAG_HALTED if halted else 0, **kwargs)

    def heartbeat(self, venue, channel):
        return Record(HEARTBEAT, channel, self.next_seq(venue, channel), 0)

    def frame(self, lane, records, faults=None, vlan=None, udp_checksum=True):
        self.ip_id[lane] = (self.ip_id[lane] + 1) & 0xFFFF
        return build(records, self.filters[lane].udp_port, vlan, faults, self.ip_id[lane], udp_checksum)
