# Currency groups: table rules, conversion and published values

from formats import (KIND_ETF, KIND_FX, KIND_NEVER, SCRUB_ENTRY_LAYOUT, carry_save_value, list_row_entries,
                     decode_list_entry, unpack)

from .state import ACC_BITS, DOLLAR_GROUP, FX_GROUPS, RATE_ONE, converted_values, wrap_signed

NAV_FLAG_CRITICAL_FRESH = 1 << 0
NAV_FLAG_REBUILDING = 1 << 1
NAV_FLAG_SPECULATIVE = 1 << 2


def entry_refused(kind: int, group: int) -> bool:
    """A table write holding this entry ends with ERROR and writes nothing."""
    return kind == KIND_NEVER or (kind == KIND_FX and group == DOLLAR_GROUP) or \
        (kind == KIND_ETF and group != DOLLAR_GROUP)


def list_row_refused(word: int) -> bool:
    """Both entries of a list row word are checked, an unused entry 1 of zeros being a normal dollar entry."""
    return any(entry_refused(fields["kind"], fields["group"])
               for fields in map(decode_list_entry, list_row_entries(word)))


def scrub_entry_refused(word: int) -> bool:
    fields = unpack(word, SCRUB_ENTRY_LAYOUT)
    return entry_refused(fields["kind"], fields["group"])


def group_value(total_sum: int, total_carry: int) -> int:
    """A group value from its carry-save pair, (sum + carry) mod 2^80 read as signed.

    The pair s = c = 2^79 therefore stands for 0, where the plain sum of the two signed words would be -2^80.
    """
    return carry_save_value(total_sum, total_carry)


def values_of(groups) -> tuple:
    """Vbid and Vask of a basket from its groups, each a dict with value_bid, value_ask, rate_bid and rate_ask
    (values modulo 2^80 or signed), as Basket.groups() and Tables.expected_groups() give them."""
    return converted_values((group["value_bid"], group["value_ask"], group["rate_bid"], group["rate_ask"])
                            for group in groups)


def dollar_values(nav_bid: int, nav_ask: int) -> tuple:
    """Vbid and Vask of a dollar-only basket: its NAV times RATE_ONE."""
    return wrap_signed(nav_bid, ACC_BITS) * RATE_ONE, wrap_signed(nav_ask, ACC_BITS) * RATE_ONE


def nav_flags(bad_critical: int, rebuilding: bool, slot_mask: int = 0) -> int:
    return (NAV_FLAG_CRITICAL_FRESH if bad_critical == 0 else 0) | (NAV_FLAG_REBUILDING if rebuilding else 0) | \
        (NAV_FLAG_SPECULATIVE if slot_mask else 0)


def expected_nav(basket) -> dict:
    """The NAV message fields of a model basket at a drained point (no slot in its mask)."""
    v_bid, v_ask = values_of(basket.groups())
    return {"flags": nav_flags(basket.bad_critical, basket.rebuilding), "coverage": basket.coverage,
            "v_bid": v_bid, "v_ask": v_ask}


def foreign_groups(basket) -> list:
    """Groups other than the dollar group whose values or rates are not all 0."""
    return [group for group in range(1, FX_GROUPS)
            if basket.value_bid[group] or basket.value_ask[group] or basket.rate_bid[group] or basket.rate_ask[group]]
