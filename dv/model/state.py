# Tables and committed state

from dataclasses import dataclass, field

ACC_BITS = 80
ACC_MASK = (1 << ACC_BITS) - 1
SCALED_BITS = 64
RATE_ONE = 100_000_000
PRICE_MIN, PRICE_MAX = -(1 << 31), (1 << 31) - 1


def wrap_signed(value: int, bits: int) -> int:
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


@dataclass(frozen=True)
class Entry:
    basket: int
    weight: int
    critical: bool = False
    etf: bool = False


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
    config: BasketConfig = field(default_factory=BasketConfig)
    cash: int = 0
    nav_bid: int = 0
    nav_ask: int = 0
    coverage: int = 0
    bad_critical: int = 0
    etf_scaled_bid: int = 0
    etf_scaled_ask: int = 0
    etf_raw_bid: int = 0
    etf_raw_ask: int = 0
    armed: list = field(default_factory=lambda: [True, True])
    weight_set: int = 0
    rebuilding: bool = False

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
        return (self.nav_bid, self.nav_ask, self.coverage, self.bad_critical, self.etf_scaled_bid,
                self.etf_scaled_ask, self.etf_raw_bid, self.etf_raw_ask)

    def conditions(self, state=None):
        """Buy and sell conditions on the accumulators as the resolver reads them (80-bit two's complement)."""
        nav_bid, nav_ask, _, _, scaled_bid, scaled_ask, _, _ = state or self.accumulated()
        buy = wrap_signed(nav_bid, ACC_BITS) - scaled_ask >= self.config.buy_threshold
        sell = scaled_bid - wrap_signed(nav_ask, ACC_BITS) >= self.config.sell_threshold
        return buy, sell

    def gates_open(self) -> bool:
        return (self.config.enable and not self.rebuilding and self.bad_critical == 0
                and self.coverage >= self.config.coverage_threshold)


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
        return sum(1 for _, entry in self.members(basket) if entry.critical or entry.etf)

    def expected_basket(self, basket: int) -> dict:
        """Fields of one basket from the committed legs alone: the quiescent invariant."""
        state = self.baskets[basket]
        nav_bid = nav_ask = state.cash
        coverage = bad_critical = 0
        etf = {"etf_scaled_bid": 0, "etf_scaled_ask": 0, "etf_raw_bid": 0, "etf_raw_ask": 0}
        for key, entry in self.members(basket):
            leg = self.legs[key]
            bid, ask = leg.effective_bid, leg.effective_ask
            if entry.etf:
                if leg.has_price:
                    etf = {
                        "etf_scaled_bid": wrap_signed(entry.weight * bid, SCALED_BITS),
                        "etf_scaled_ask": wrap_signed(entry.weight * ask, SCALED_BITS),
                        "etf_raw_bid": bid,
                        "etf_raw_ask": ask,
                    }
                if not leg.fresh:
                    bad_critical += 1
                continue
            if entry.weight >= 0:
                nav_bid += entry.weight * bid
                nav_ask += entry.weight * ask
            else:
                nav_bid += entry.weight * ask
                nav_ask += entry.weight * bid
            if leg.fresh:
                coverage += abs(entry.weight)
            elif entry.critical:
                bad_critical += 1
        result = {"nav_bid": nav_bid & ACC_MASK, "nav_ask": nav_ask & ACC_MASK,
                  "coverage": coverage, "bad_critical": bad_critical}
        result.update(etf)
        return result

    def expected_values(self, basket: int):
        """Vbid and Vask of a dollar-only basket at quiescence: its NAV times RATE_ONE."""
        expected = self.expected_basket(basket)
        return (wrap_signed(expected["nav_bid"], ACC_BITS) * RATE_ONE,
                wrap_signed(expected["nav_ask"], ACC_BITS) * RATE_ONE)
