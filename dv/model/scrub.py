# Scrubber tables, pass recompute and weight swap

from dataclasses import dataclass

from .state import ACC_MASK, SCALED_BITS, wrap_signed

SCRUB_ENTRIES = 40960
LEGS_PER_SLICE = 2560
SLICES = 4
PASS_SLACK = 2048


@dataclass(frozen=True)
class ScrubEntry:
    slice: int
    leg: int
    weight: int
    critical: bool = False
    etf: bool = False

    @property
    def key(self):
        return (self.slice, self.leg)


@dataclass
class ScrubBasket:
    cash: int = 0
    first: int = 0
    count: int = 0


def pass_bound(entries: int) -> int:
    """Cycles from a pass's open to its close under line-rate traffic."""
    return 2 * entries + PASS_SLACK


def in_order(entries) -> bool:
    """Strictly ascending by slice and local leg index, every index inside the slice."""
    previous = None
    for entry in entries:
        if entry.leg >= LEGS_PER_SLICE or entry.slice >= SLICES:
            return False
        if previous is not None and entry.key <= previous:
            return False
        previous = entry.key
    return True


def recompute(entries, cash, legs) -> dict:
    """Row fields of a basket from its scrubber list and the legs' prices and counted-fresh flags.

    Works from the basket-major list alone, so it checks the leg-major walks independently.
    """
    nav_bid = nav_ask = cash
    coverage = bad_critical = 0
    etf = {"etf_scaled_bid": 0, "etf_scaled_ask": 0, "etf_raw_bid": 0, "etf_raw_ask": 0}
    for entry in entries:
        leg = legs[entry.key]
        fresh = leg.fresh
        bid, ask = leg.effective_bid, leg.effective_ask
        if entry.etf:
            etf = {
                "etf_scaled_bid": wrap_signed(entry.weight * bid, SCALED_BITS),
                "etf_scaled_ask": wrap_signed(entry.weight * ask, SCALED_BITS),
                "etf_raw_bid": bid,
                "etf_raw_ask": ask,
            }
            bad_critical += 0 if fresh else 1
            continue
        if entry.weight >= 0:
            nav_bid += entry.weight * bid
            nav_ask += entry.weight * ask
        else:
            nav_bid += entry.weight * ask
            nav_ask += entry.weight * bid
        if fresh:
            coverage += abs(entry.weight)
        elif entry.critical:
            bad_critical += 1
    result = {"nav_bid": nav_bid & ACC_MASK, "nav_ask": nav_ask & ACC_MASK, "coverage": coverage,
              "bad_critical": bad_critical}
    result.update(etf)
    return result


class ScrubTables:
    """Both weight sets of the scrubber: a basket-major entry list and one word per basket."""

    def __init__(self):
        self.lists = [[None] * SCRUB_ENTRIES, [None] * SCRUB_ENTRIES]
        self.baskets = [{}, {}]

    def load(self, weight_set, number, cash, entries, first):
        """Places a basket's entries from index first on, in the order given."""
        for offset, entry in enumerate(entries):
            self.lists[weight_set][first + offset] = entry
        self.baskets[weight_set][number] = ScrubBasket(cash, first, len(entries))
        return first + len(entries)

    def entries(self, weight_set, number):
        word = self.baskets[weight_set].get(number, ScrubBasket())
        return [self.lists[weight_set][index] for index in range(word.first, word.first + word.count)]

    def cash(self, weight_set, number):
        return self.baskets[weight_set].get(number, ScrubBasket()).cash

    def expected(self, weight_set, number, legs):
        return recompute(self.entries(weight_set, number), self.cash(weight_set, number), legs)

    def ordered(self, weight_set, number):
        return in_order(self.entries(weight_set, number))


def sorted_entries(pairs):
    """Scrubber entries of one basket in the order the scrubber needs, from (slice, leg, list entry)."""
    chosen = [ScrubEntry(slice_index, leg, entry.weight, entry.critical, entry.etf)
              for slice_index, leg, entry in pairs]
    return sorted(chosen, key=lambda entry: entry.key)
