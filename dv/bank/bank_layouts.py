"""Bit layouts of the bank's ports with currency groups, packed as in the shared package (first field highest)."""

from bank_types import ACC_BITS, MARK, ORDER, Layout

FX_GROUPS = 8
RATE_ONE = 10**8
ENTRY_NORMAL, ENTRY_ETF, ENTRY_FX = range(3)

UPD = Layout(("kind", 3), ("basket", 10), ("entry", 2), ("group", 3), ("prod_bid", 65), ("prod_ask", 65),
             ("raw_bid", 32), ("raw_ask", 32), ("cov", 33), ("crit", 2), ("order", ORDER), ("slot_first", 1),
             ("mark", MARK))

GROUP_ROW = Layout(("bid_sum", ACC_BITS), ("bid_carry", ACC_BITS), ("ask_sum", ACC_BITS), ("ask_carry", ACC_BITS),
                   ("rate_bid", 32), ("rate_ask", 32))

FIX_GROUP = Layout(("nav_bid", ACC_BITS), ("nav_ask", ACC_BITS), ("rate_bid", 32), ("rate_ask", 32))


class FixLayout(Layout):
    """The pass command, whose groups are given as a list indexed by group."""

    def pack(self, values=None, **kwargs):
        values = dict(values or {}, **kwargs)
        for group, word in enumerate(values.pop("groups", [])):
            values[f"group{group}"] = word
        return super().pack(values)


FIX = FixLayout(("op", 2), ("basket", 10), ("pass", 4), ("swap", 1),
                *((f"group{group}", FIX_GROUP) for group in reversed(range(FX_GROUPS))),
                ("coverage", 48), ("bad_critical", 16), ("etf_scaled_bid", 64), ("etf_scaled_ask", 64),
                ("etf_raw_bid", 32), ("etf_raw_ask", 32), ("slot_count", 48))

EVAL = Layout(("kind", 3), ("basket", 10), ("group", 3), ("refresh_only", 1), ("clear_groups", 1),
              ("values", GROUP_ROW), ("etf_scaled_bid", 64), ("etf_scaled_ask", 64), ("etf_raw_bid", 32),
              ("etf_raw_ask", 32), ("coverage", 48), ("bad_critical", 16), ("slot_mask", 8), ("slot_pending", 8),
              ("rebuilding", 1), ("order", ORDER))

ROW = Layout(("etf_scaled_bid", 64), ("etf_scaled_ask", 64), ("etf_raw_bid", 32), ("etf_raw_ask", 32),
             ("coverage", 48), ("bad_critical", 16), ("slot_count", 48))

BG_REQ = Layout(("op", 1), ("row", 7), ("group", 3), ("cash", 64), ("bad_critical", 16), ("rebuilding", 1))

BG_RSP = Layout(("row", ROW), ("group", GROUP_ROW), ("slot_mask", 8), ("rebuilding", 1))
