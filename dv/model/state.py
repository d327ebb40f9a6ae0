# Tables and committed state

from dataclasses import dataclass, field

ACC_BITS = 80
ACC_MASK = (1 << ACC_BITS) - 1
SCALED_BITS = 64
PRICE_MIN, PRICE_MAX = -(1 << 31), (1 << 31) - 1

# Currency groups
FX_GROUPS = 8
DOLLAR_GROUP = 0
FOREIGN_GROUPS = range(1, FX_GROUPS)
RATE_ONE = 100_000_000

# Places in the state tuple of a basket: the first eight are the dollar group's values, coverage,
# bad-critical and the ETF fields, then the foreign groups' values and rates
NAV_BID, NAV_ASK, COVERAGE, BAD_CRITICAL = range(4)
ETF_FIELDS = slice(4, 8)
STATE_SIZE = 8 + 4 * (FX_GROUPS - 1)


def wrap_signed(value: int, bits: int) -> int:
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def value_place(group: int, side: int) -> int:
    """Place of a group's bid (side 0) or ask (side 1) value in the state tuple."""
    if group == DOLLAR_GROUP:
        return NAV_BID + side
    return 8 + 2 * (group - 1) + side


def rate_place(group: int, side: int) -> int:
    return 8 + 2 * (FX_GROUPS - 1) + 2 * (group - 1) + side


ADDITIVE = (NAV_BID, NAV_ASK, COVERAGE, BAD_CRITICAL) + tuple(value_place(group, side) for group in FOREIGN_GROUPS
                                                               for side in (0, 1))


def convert(value_bid: int, value_ask: int, rate_bid: int, rate_ask: int):
    """Converted bid and ask of one group: a negative value takes the other side's rate."""
    converted_bid = value_bid * (rate_bid if value_bid >= 0 else rate_ask)
    converted_ask = value_ask * (rate_ask if value_ask >= 0 else rate_bid)
    return converted_bid, converted_ask


def converted_values(groups):
    """Vbid and Vask from (bid value, ask value, bid rate, ask rate) per group, values read as signed 80-bit."""
    v_bid = v_ask = 0
    for value_bid, value_ask, rate_bid, rate_ask in groups:
        converted_bid, converted_ask = convert(wrap_signed(value_bid, ACC_BITS), wrap_signed(value_ask, ACC_BITS),
                                               rate_bid, rate_ask)
        v_bid += converted_bid
        v_ask += converted_ask
    return v_bid, v_ask


def buy_holds(v_bid: int, scaled_ask: int, buy_threshold: int) -> bool:
    return v_bid - (scaled_ask + buy_threshold) * RATE_ONE >= 0


def sell_holds(v_ask: int, scaled_bid: int, sell_threshold: int) -> bool:
    return (scaled_bid - sell_threshold) * RATE_ONE - v_ask >= 0


@dataclass(frozen=True)
class Entry:
    """A list entry: normal, the ETF entry (etf) or an FX entry (fx) that sets its group's rates."""
    basket: int
    weight: int
    critical: bool = False
    etf: bool = False
    group: int = DOLLAR_GROUP
    fx: bool = False

    @property
    def kind(self) -> int:
        return 2 if self.fx else 1 if self.etf else 0

    @property
    def always_critical(self) -> bool:
        """Critical whatever its flag, as the ETF and FX entries are."""
        return self.critical or self.etf or self.fx


def fx_entry(basket: int, group: int) -> Entry:
    """The FX entry that binds a foreign group of a basket to its leg."""
    return Entry(basket, 0, True, False, group, True)


@dataclass
class LegConfig:
    venue: int
    channel: int
    band: int
    stale_limit: int = 0
    lists: tuple = ((), ())


@dataclass
class Leg:
    config: LegConfig
    bid: int = 0
    ask: int = 0
    last: int = 0
    reference: int = 0
    reference_valid: bool = False
    has_price: bool = False
    halted: bool = False
    rejected: bool = False
    stale: bool = False
    gap_stamp: int = 0
    channel_epoch: int = 0
    basis: int = 0

    @property
    def effective_bid(self) -> int:
        return self.bid - self.basis if self.has_price else 0

    @property
    def effective_ask(self) -> int:
        return self.ask - self.basis if self.has_price else 0

    @property
    def suspect(self) -> bool:
        return self.gap_stamp != self.channel_epoch

    @property
    def fresh(self) -> bool:
        return (self.has_price and self.reference_valid and not self.halted and not self.rejected
                and not self.suspect and not self.stale)

    def snapshot(self):
        return (self.bid, self.ask, self.last, self.reference, self.reference_valid, self.has_price,
                self.halted, self.rejected, self.stale, self.gap_stamp, self.basis)


@dataclass
class BasketConfig:
    enable: bool = True
    buy_threshold: int = 0
    sell_threshold: int = 0
    coverage_threshold: int = 0


@dataclass
class Basket:
    """A basket's row and its groups. nav_bid and nav_ask are the dollar group's values.

    Values are kept as exact integers and read modulo 2^80; the dollar group's rates are RATE_ONE.
    """
    config: BasketConfig = field(default_factory=BasketConfig)
    cash: int = 0
    value_bid: list = field(default_factory=lambda: [0] * FX_GROUPS)
    value_ask: list = field(default_factory=lambda: [0] * FX_GROUPS)
    rate_bid: list = field(default_factory=lambda: [RATE_ONE] + [0] * (FX_GROUPS - 1))
    rate_ask: list = field(default_factory=lambda: [RATE_ONE] + [0] * (FX_GROUPS - 1))
    coverage: int = 0
    bad_critical: int = 0
    etf_scaled_bid: int = 0
    etf_scaled_ask: int = 0
    etf_raw_bid: int = 0
    etf_raw_ask: int = 0
    armed: list = field(default_factory=lambda: [True, True])
    weight_set: int = 0
    rebuilding: bool = False

    @property
    def nav_bid(self) -> int:
        return self.value_bid[DOLLAR_GROUP]

    @nav_bid.setter
    def nav_bid(self, value: int):
        self.value_bid[DOLLAR_GROUP] = value

    @property
    def nav_ask(self) -> int:
        return self.value_ask[DOLLAR_GROUP]

    @nav_ask.setter
    def nav_ask(self, value: int):
        self.value_ask[DOLLAR_GROUP] = value

    def group(self, number: int) -> dict:
        """One group as the bank holds it: values modulo 2^80 and rates (the dollar group's are RATE_ONE)."""
        return {"value_bid": self.value_bid[number] & ACC_MASK, "value_ask": self.value_ask[number] & ACC_MASK,
                "rate_bid": self.rate_bid[number], "rate_ask": self.rate_ask[number]}

    def groups(self) -> list:
        return [self.group(number) for number in range(FX_GROUPS)]

    def clear_groups(self, cash: int):
        """A host row write: the dollar group at the cash, every other value and every foreign rate 0."""
        self.value_bid[:] = [cash] + [0] * (FX_GROUPS - 1)
        self.value_ask[:] = [cash] + [0] * (FX_GROUPS - 1)
        self.rate_bid[:] = [RATE_ONE] + [0] * (FX_GROUPS - 1)
        self.rate_ask[:] = [RATE_ONE] + [0] * (FX_GROUPS - 1)

    def values(self, state=None):
        """Vbid and Vask, exact, in units of 10^-12 dollar."""
        state = state or self.accumulated()
        return converted_values(group_terms(state))

    def fields(self):
        return {
            "nav_bid": self.nav_bid & ACC_MASK,
            "nav_ask": self.nav_ask & ACC_MASK,
            "coverage": self.coverage,
            "bad_critical": self.bad_critical,
            "etf_scaled_bid": self.etf_scaled_bid,
            "etf_scaled_ask": self.etf_scaled_ask,
            "etf_raw_bid": self.etf_raw_bid,
            "etf_raw_ask": self.etf_raw_ask,
        }

    def accumulated(self):
        """State tuple: see value_place and rate_place for the groups' places."""
        state = [self.nav_bid, self.nav_ask, self.coverage, self.bad_critical, self.etf_scaled_bid,
                 self.etf_scaled_ask, self.etf_raw_bid, self.etf_raw_ask] + [0] * (STATE_SIZE - 8)
        for group in FOREIGN_GROUPS:
            for side, (values, rates) in enumerate(((self.value_bid, self.rate_bid), (self.value_ask, self.rate_ask))):
                state[value_place(group, side)] = values[group]
                state[rate_place(group, side)] = rates[group]
        return tuple(state)

    def conditions(self, state=None):
        """Buy and sell conditions as the resolver reads them: group values as signed 80-bit, converted exactly."""
        state = state or self.accumulated()
        v_bid, v_ask = converted_values(group_terms(state))
        scaled_bid, scaled_ask = state[4], state[5]
        return (buy_holds(v_bid, scaled_ask, self.config.buy_threshold),
                sell_holds(v_ask, scaled_bid, self.config.sell_threshold))

    def gates_open(self) -> bool:
        return (self.config.enable and not self.rebuilding and self.bad_critical == 0
                and self.coverage >= self.config.coverage_threshold)


def group_terms(state):
    """(bid value, ask value, bid rate, ask rate) of every group from a state tuple."""
    terms = [(state[NAV_BID], state[NAV_ASK], RATE_ONE, RATE_ONE)]
    for group in FOREIGN_GROUPS:
        terms.append((state[value_place(group, 0)], state[value_place(group, 1)], state[rate_place(group, 0)],
                      state[rate_place(group, 1)]))
    return terms


class Tables:
    """Host-loaded tables: symbols, legs, membership lists, baskets, indirection."""

    def __init__(self, hash_seed=0):
        self.hash_seed = hash_seed
        self.indirect = [0] * 256
        self.symbols = {}             # instrument -> (slice, leg index)
        self.legs = {}                # (slice, leg index) -> Leg
        self.baskets = {}             # basket -> Basket

    def slice_of(self, instrument: int) -> int:
        from .hashes import slice_hash
        return self.indirect[slice_hash(instrument, self.hash_seed)]

    def entries(self, leg_key, weight_set=None):
        leg = self.legs[leg_key]
        if weight_set is None:
            return [e for e in leg.config.lists[0] if self.baskets[e.basket].weight_set == 0] + \
                   [e for e in leg.config.lists[1] if self.baskets[e.basket].weight_set == 1]
        return list(leg.config.lists[weight_set])

    def members(self, basket: int):
        """Entries of one basket in its active weight set, with their leg."""
        if getattr(self, "_index", None) is None:
            self._index = {}
            for key, leg in self.legs.items():
                for weight_set in (0, 1):
                    for entry in leg.config.lists[weight_set]:
                        self._index.setdefault((entry.basket, weight_set), []).append((key, entry))
        return self._index.get((basket, self.baskets[basket].weight_set), [])

    def critical_count(self, basket: int) -> int:
        return sum(1 for _, entry in self.members(basket) if entry.always_critical)

    def expected_basket(self, basket: int) -> dict:
        """Fields of one basket from the committed legs alone: the quiescent invariant."""
        expected = self.expected_state(basket)
        return {name: value for name, value in expected.items() if name != "groups"}

    def expected_groups(self, basket: int) -> list:
        """Values (modulo 2^80) and rates of every group from the committed legs alone."""
        return self.expected_state(basket)["groups"]

    def expected_state(self, basket: int) -> dict:
        """Row fields and groups of one basket from its active list and the committed legs."""
        state = self.baskets[basket]
        return recompute_groups(((self.legs[key], entry) for key, entry in self.members(basket)), state.cash)

    def expected_values(self, basket: int):
        """Vbid and Vask of the quiescent invariant, as the NAV publisher sends them."""
        groups = self.expected_groups(basket)
        return converted_values((group["value_bid"], group["value_ask"], group["rate_bid"], group["rate_ask"])
                                for group in groups)


def recompute_groups(members, cash: int) -> dict:
    """Row fields and groups from (leg, entry) pairs and the cash.

    Each group's values are the dot product of its normal entries with the effective prices (side swap for short
    weights, the cash in the dollar group), each foreign group's rates are its FX entry's leg's effective prices
    (0 for a leg without a price, and 0 when the group has no FX entry), and the ETF and FX entries are critical and
    add no coverage.
    """
    bids = [cash] + [0] * (FX_GROUPS - 1)
    asks = [cash] + [0] * (FX_GROUPS - 1)
    rates = [(RATE_ONE, RATE_ONE)] + [(0, 0)] * (FX_GROUPS - 1)
    coverage = bad_critical = 0
    etf = {"etf_scaled_bid": 0, "etf_scaled_ask": 0, "etf_raw_bid": 0, "etf_raw_ask": 0}
    for leg, entry in members:
        bid, ask = leg.effective_bid, leg.effective_ask
        if entry.etf:
            if leg.has_price:
                etf = {
                    "etf_scaled_bid": wrap_signed(entry.weight * bid, SCALED_BITS),
                    "etf_scaled_ask": wrap_signed(entry.weight * ask, SCALED_BITS),
                    "etf_raw_bid": bid,
                    "etf_raw_ask": ask,
                }
        elif entry.fx:
            rates[entry.group] = (bid, ask)
        else:
            if entry.weight >= 0:
                bids[entry.group] += entry.weight * bid
                asks[entry.group] += entry.weight * ask
            else:
                bids[entry.group] += entry.weight * ask
                asks[entry.group] += entry.weight * bid
            if leg.fresh:
                coverage += abs(entry.weight)
        if entry.always_critical and not leg.fresh:
            bad_critical += 1
    result = {"nav_bid": bids[0] & ACC_MASK, "nav_ask": asks[0] & ACC_MASK,
              "coverage": coverage, "bad_critical": bad_critical}
    result.update(etf)
    result["groups"] = [{"value_bid": bids[group] & ACC_MASK, "value_ask": asks[group] & ACC_MASK,
                         "rate_bid": rates[group][0], "rate_ask": rates[group][1]} for group in range(FX_GROUPS)]
    return result
