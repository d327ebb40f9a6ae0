# Scrubber tables, pass recompute and weight swap

from dataclasses import dataclass

from .state import DOLLAR_GROUP, FX_GROUPS, recompute_groups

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
    group: int = DOLLAR_GROUP
    fx: bool = False

    @property
    def key(self):
        return (self.slice, self.leg)

    @property
    def kind(self) -> int:
        return 2 if self.fx else 1 if self.etf else 0

    @property
    def always_critical(self) -> bool:
        return self.critical or self.etf or self.fx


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


def groups_bound(entries) -> bool:
    """The currency rule of a basket-major list: every foreign group that holds normal entries has an FX entry, no
    group has two, no FX entry sits in the dollar group and the ETF entry sits in nowhere else."""
    fx_entries = [0] * FX_GROUPS
    normal = [False] * FX_GROUPS
    for entry in entries:
        if entry.fx:
            if entry.group == DOLLAR_GROUP:
                return False
            fx_entries[entry.group] += 1
        elif entry.etf:
            if entry.group != DOLLAR_GROUP:
                return False
        else:
            normal[entry.group] = True
    return all(count <= 1 for count in fx_entries) and \
        all(fx_entries[group] for group in range(1, FX_GROUPS) if normal[group])


def list_fault(entries):
    """Why a pass over the list makes no check: "ORDER", "FX_LIST" or None.

    A list that breaks both rules is given as ORDER here; which of the two the scrubber counts for it is left open,
    so tests keep the two apart.
    """
    if not in_order(entries):
        return "ORDER"
    if not groups_bound(entries):
        return "FX_LIST"
    return None


def recompute(entries, cash, legs) -> dict:
    """Row fields of a basket from its scrubber list and the legs' prices and counted-fresh flags.

    Works from the basket-major list alone, so it checks the leg-major walks independently. The dollar group's
    values are nav_bid and nav_ask.
    """
    fields = recompute_with_groups(entries, cash, legs)
    del fields["groups"]
    return fields


def recompute_with_groups(entries, cash, legs) -> dict:
    """recompute() with "groups": every group's values (modulo 2^80) and rates, as the check command carries them."""
    return recompute_groups(((legs[entry.key], entry) for entry in entries), cash)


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

    def expected_groups(self, weight_set, number, legs):
        return recompute_with_groups(self.entries(weight_set, number), self.cash(weight_set, number), legs)["groups"]

    def ordered(self, weight_set, number):
        return in_order(self.entries(weight_set, number))

    def fault(self, weight_set, number):
        return list_fault(self.entries(weight_set, number))


def sorted_entries(pairs):
    """Scrubber entries of one basket in the order the scrubber needs, from (slice, leg, list entry)."""
    chosen = [ScrubEntry(slice_index, leg, entry.weight, entry.critical, entry.etf, getattr(entry, "group", 0),
                         getattr(entry, "fx", False))
              for slice_index, leg, entry in pairs]
    return sorted(chosen, key=lambda entry: entry.key)
