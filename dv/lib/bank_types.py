"""Bit layouts of the bank and resolver structures, packed as in the shared package (first field highest)."""

SLOTS = 8
ACC_BITS = 80
FX_GROUPS = 8
GROUP_BITS = 3
RATE_ONE = 100_000_000
COV_BITS = 48
CRIT_BITS = 16
SLOT_COUNT_BITS = 6

UPD_TICK, UPD_UNDO, UPD_STATUS, UPD_FIX, UPD_BASIS = range(5)
SLOT_FREE, SLOT_SPEC, SLOT_COMMIT, SLOT_KILL = range(4)
BG_READ, BG_INIT = range(2)
FIX_OPEN, FIX_CHECK, FIX_ABORT = range(3)
MSG_TRIGGER, MSG_COMMIT, MSG_KILL = range(3)
SIDE_BUY, SIDE_SELL = range(2)
HOST_READ, HOST_WRITE = range(2)
TBL_BASKET = 5
EV_OUT_TRIGGER, EV_OUT_COMMIT, EV_OUT_KILL, EV_OUT_BLOCKED = range(4)


def to_unsigned(value, bits):
    return value & ((1 << bits) - 1)


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Layout:
    """A packed struct: fields listed from the most significant down."""

    def __init__(self, *fields):
        self.fields = []
        for name, width in fields:
            if isinstance(width, Layout):
                self.fields.append((name, width.width, width))
            else:
                self.fields.append((name, width, None))
        self.width = sum(width for _, width, _ in self.fields)

    def pack(self, values=None, **kwargs):
        values = dict(values or {}, **kwargs)
        word = 0
        for name, width, sub in self.fields:
            value = values.get(name, 0)
            if sub is not None and isinstance(value, dict):
                value = sub.pack(value)
            word = (word << width) | to_unsigned(value, width)
        return word

    def unpack(self, word):
        values = {}
        shift = self.width
        for name, width, sub in self.fields:
            shift -= width
            value = (word >> shift) & ((1 << width) - 1)
            values[name] = sub.unpack(value) if sub is not None else value
        return values


ORDER = Layout(("spec", 1), ("slot", 3), ("epoch", 2), ("tag", 8))

MARK = Layout(("valid", 1), ("pass", 4))

ENTRY_NORMAL, ENTRY_ETF, ENTRY_FX = range(3)

UPD = Layout(("kind", 3), ("basket", 10), ("entry", 2), ("group", GROUP_BITS), ("prod_bid", 65), ("prod_ask", 65),
             ("raw_bid", 32), ("raw_ask", 32), ("cov", 33), ("crit", 2), ("order", ORDER), ("slot_first", 1), ("mark", MARK))

GROUP_ROW = Layout(("bid_sum", 80), ("bid_carry", 80), ("ask_sum", 80), ("ask_carry", 80), ("rate_bid", 32),
                  ("rate_ask", 32))

FIX_GROUP = Layout(("nav_bid", 80), ("nav_ask", 80), ("rate_bid", 32), ("rate_ask", 32))

FIX_GROUPS = Layout(*((f"group{group}", FIX_GROUP) for group in reversed(range(FX_GROUPS))))

FIX = Layout(("op", 2), ("basket", 10), ("pass", 4), ("swap", 1), ("groups", FIX_GROUPS), ("coverage", 48),
             ("bad_critical", 16), ("etf_scaled_bid", 64), ("etf_scaled_ask", 64), ("etf_raw_bid", 32),
             ("etf_raw_ask", 32), ("slot_count", 48))

FIX_DONE = Layout(("rebuild", 1), ("op", 2), ("mismatch", 1))

EVAL = Layout(("kind", 3), ("basket", 10), ("group", GROUP_BITS), ("refresh_only", 1), ("clear_groups", 1),
              ("values", GROUP_ROW), ("etf_scaled_bid", 64), ("etf_scaled_ask", 64), ("etf_raw_bid", 32),
              ("etf_raw_ask", 32), ("coverage", 48), ("bad_critical", 16), ("slot_mask", 8),
              ("slot_pending", 8), ("rebuilding", 1), ("order", ORDER))

ROW = Layout(("etf_scaled_bid", 64), ("etf_scaled_ask", 64), ("etf_raw_bid", 32), ("etf_raw_ask", 32),
             ("coverage", 48), ("bad_critical", 16), ("slot_count", 48))

BG_REQ = Layout(("op", 1), ("row", 7), ("group", GROUP_BITS), ("cash", 64), ("bad_critical", 16), ("rebuilding", 1))

BG_RSP = Layout(("row", ROW), ("group", GROUP_ROW), ("slot_mask", 8), ("rebuilding", 1))

TRIG = Layout(("kind", 2), ("tag", 8), ("basket", 10), ("side", 1), ("reserved", 11), ("price", 32))

BASKET_CFG = Layout(("enable", 1), ("buy_threshold", 64), ("sell_threshold", 64), ("coverage_threshold", 48))

HOST_REQ = Layout(("flip", 18), ("op", 2), ("table_sel", 4), ("addr", 16), ("wdata", 192))

HOST_RSP = Layout(("ecc_error", 1), ("error", 1), ("rdata", 192))


def slot_counts(word):
    """Split the packed per-slot counts (slot 0 in the low bits)."""
    return [(word >> (SLOT_COUNT_BITS * slot)) & ((1 << SLOT_COUNT_BITS) - 1) for slot in range(SLOTS)]


def pack_slot_counts(counts):
    """Pack per-slot counts, slot 0 in the low bits."""
    return sum((count & ((1 << SLOT_COUNT_BITS) - 1)) << (SLOT_COUNT_BITS * slot) for slot, count in enumerate(counts))


def nav_value(total_sum, total_carry):
    """Signed value of a carry-save accumulator pair."""
    return to_signed(total_sum + total_carry, ACC_BITS)
