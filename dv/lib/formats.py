# Table words, messages and basket views

from dataclasses import dataclass

# Register map
REGMAP_VERSION = 4
ID_VALUE = 0x534E4700 | REGMAP_VERSION

# Sizes
BASKETS = 1024
SLICES = 4
LEGS_PER_SLICE = 2560
LIST_ROWS = 6144
LIST_ENTRIES = 2 * LIST_ROWS
SCRUB_ENTRIES = 40960
SCRUB_ADDR_BITS = 16
SCRUB_COUNT_BITS = 14

# Values and rates
FX_GROUPS = 8
GROUP_BITS = 3
DOLLAR_GROUP = 0
RATE_ONE = 100_000_000
PRICE_BITS = 32
WEIGHT_BITS = 32
ACC_BITS = 80
ACC_MASK = (1 << ACC_BITS) - 1
ACC_ZERO = 1 << (ACC_BITS - 1)
SCALED_BITS = 64
CASH_BITS = 64
CONV_BITS = 112
VALUE_BITS = 128

# Entry kinds
KIND_NORMAL, KIND_ETF, KIND_FX, KIND_NEVER = range(4)
KIND_NAMES = {KIND_NORMAL: "normal", KIND_ETF: "ETF", KIND_FX: "FX", KIND_NEVER: "kind 3"}

# Layouts, most significant field first
LIST_ENTRY_LAYOUT = [("group", GROUP_BITS), ("basket", 10), ("weight", WEIGHT_BITS), ("critical", 1), ("kind", 2)]
SCRUB_ENTRY_LAYOUT = [("group", GROUP_BITS), ("slice", 2), ("leg", 12), ("weight", WEIGHT_BITS), ("critical", 1),
                      ("kind", 2)]
SCRUB_BASKET_LAYOUT = [("cash", CASH_BITS), ("first", SCRUB_ADDR_BITS), ("count", SCRUB_COUNT_BITS)]
NAV_LAYOUT = [("reserved_basket", 6), ("basket", 10), ("flags", 16), ("coverage", 48), ("reserved", 48),
              ("v_bid", VALUE_BITS), ("v_ask", VALUE_BITS)]

LIST_ENTRY_BITS = sum(width for _, width in LIST_ENTRY_LAYOUT)
LIST_ROW_BITS = 2 * LIST_ENTRY_BITS
SCRUB_ENTRY_BITS = sum(width for _, width in SCRUB_ENTRY_LAYOUT)
SCRUB_BASKET_BITS = sum(width for _, width in SCRUB_BASKET_LAYOUT)
NAV_BITS = sum(width for _, width in NAV_LAYOUT)

# Basket row views
VIEW_BID, VIEW_ASK, VIEW_ETF, VIEW_SLOTS = range(4)
VIEW_SHIFT = 10
GROUP_SHIFT = 12
RATE_BID_SHIFT = 128
RATE_ASK_SHIFT = 160
SLOT_COUNT_BITS = 6
SLOTS = 8


def pack(fields, layout):
    value = 0
    for name, width in layout:
        value = (value << width) | (fields.get(name, 0) & ((1 << width) - 1))
    return value


def unpack(value, layout):
    fields = {}
    shift = sum(width for _, width in layout)
    for name, width in layout:
        shift -= width
        fields[name] = (value >> shift) & ((1 << width) - 1)
    return fields


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def entry_kind(entry):
    """Kind of a model entry: an explicit kind field, else the ETF and FX flags."""
    kind = getattr(entry, "kind", None)
    if kind is not None:
        return kind
    if getattr(entry, "fx", False):
        return KIND_FX
    return KIND_ETF if getattr(entry, "etf", False) else KIND_NORMAL


# List entries and rows
def list_entry_word(entry):
    """48-bit list entry of a model entry (or of a dict with the layout's field names)."""
    if isinstance(entry, dict):
        return pack(entry, LIST_ENTRY_LAYOUT)
    kind = entry_kind(entry)
    weight = 0 if kind == KIND_FX else entry.weight
    return pack({"group": getattr(entry, "group", 0), "basket": entry.basket, "weight": weight,
                 "critical": int(entry.critical), "kind": kind}, LIST_ENTRY_LAYOUT)


def list_row_word(first, second=None):
    """96-bit host word of a list row: entry 0 in the low bits, entry 1 (zeros when absent) above it."""
    low = first if isinstance(first, int) else list_entry_word(first)
    high = 0 if second is None else second if isinstance(second, int) else list_entry_word(second)
    return low | high << LIST_ENTRY_BITS


def list_row_entries(word):
    """The two 48-bit entries of a list row word."""
    mask = (1 << LIST_ENTRY_BITS) - 1
    return word & mask, (word >> LIST_ENTRY_BITS) & mask


def decode_list_entry(word):
    fields = unpack(word, LIST_ENTRY_LAYOUT)
    fields["weight"] = signed(fields["weight"], WEIGHT_BITS)
    return fields


def legal_kind(kind, group):
    """The table window's rule: kind 3 never, an FX entry outside group 0, the ETF entry in group 0."""
    if kind == KIND_NEVER:
        return False
    if kind == KIND_FX:
        return group != DOLLAR_GROUP
    if kind == KIND_ETF:
        return group == DOLLAR_GROUP
    return True


def list_word_legal(word):
    """Whether the table window takes a list row word (both entries are checked)."""
    return all(legal_kind(fields["kind"], fields["group"])
               for fields in map(decode_list_entry, list_row_entries(word)))


def scrub_word_legal(word):
    fields = unpack(word, SCRUB_ENTRY_LAYOUT)
    return legal_kind(fields["kind"], fields["group"])


def normal_kind(word, low=0):
    """A random entry word made legal by clearing its kind field (kind bits are bits 1:0 of each entry)."""
    return word & ~(3 << low)


def legal_list_row(bits):
    """Random list row bits with both entries made normal, so that the table window takes the word."""
    return normal_kind(normal_kind(bits & ((1 << LIST_ROW_BITS) - 1)), LIST_ENTRY_BITS)


def legal_scrub_entry(bits):
    return normal_kind(bits & ((1 << SCRUB_ENTRY_BITS) - 1))


# Scrubber tables
def scrub_entry_word(entry, slice_index=None, leg=None):
    """52-bit scrubber entry of a model scrubber entry, or of a list entry with its slice and leg."""
    if isinstance(entry, dict):
        return pack(entry, SCRUB_ENTRY_LAYOUT)
    kind = entry_kind(entry)
    weight = 0 if kind == KIND_FX else entry.weight
    return pack({"group": getattr(entry, "group", 0),
                 "slice": entry.slice if slice_index is None else slice_index,
                 "leg": entry.leg if leg is None else leg, "weight": weight,
                 "critical": int(entry.critical), "kind": kind}, SCRUB_ENTRY_LAYOUT)


def decode_scrub_entry(word):
    fields = unpack(word, SCRUB_ENTRY_LAYOUT)
    fields["weight"] = signed(fields["weight"], WEIGHT_BITS)
    return fields


def scrub_basket_word(cash, first, count):
    return pack({"cash": cash, "first": first, "count": count}, SCRUB_BASKET_LAYOUT)


def decode_scrub_basket(word):
    fields = unpack(word, SCRUB_BASKET_LAYOUT)
    fields["cash"] = signed(fields["cash"], CASH_BITS)
    return fields


# Carry-save values
def carry_save_value(total_sum, total_carry):
    """Signed value of a sum and carry pair: (sum + carry) mod 2^80 read as two's complement."""
    return signed(total_sum + total_carry, ACC_BITS)


def convert(value_bid, value_ask, rate_bid, rate_ask):
    """Converted bid and ask of one group: a negative value takes the other side's rate."""
    converted_bid = value_bid * (rate_bid if value_bid >= 0 else rate_ask)
    converted_ask = value_ask * (rate_ask if value_ask >= 0 else rate_bid)
    return converted_bid, converted_ask


# Basket row reads
def basket_address(basket, view=0, group=0):
    """BASKET_INIT read address: basket in bits 9:0, view in 11:10, group in 14:12."""
    return (basket & 0x3FF) | (view & 3) << VIEW_SHIFT | (group & 7) << GROUP_SHIFT


@dataclass(frozen=True)
class GroupView:
    """One group of a basket as views 0, 1 and 3 show it."""
    bid_sum: int
    bid_carry: int
    ask_sum: int
    ask_carry: int
    rate_bid: int
    rate_ask: int

    @property
    def value_bid(self):
        return carry_save_value(self.bid_sum, self.bid_carry)

    @property
    def value_ask(self):
        return carry_save_value(self.ask_sum, self.ask_carry)

    @property
    def nav_bid(self):
        """Bid value modulo 2^80, as the dollar-only checks compare it."""
        return (self.bid_sum + self.bid_carry) & ACC_MASK

    @property
    def nav_ask(self):
        return (self.ask_sum + self.ask_carry) & ACC_MASK

    def converted(self):
        return convert(self.value_bid, self.value_ask, self.rate_bid, self.rate_ask)


def decode_group_views(bid_view, ask_view, slot_view):
    return GroupView(bid_view & ACC_MASK, (bid_view >> ACC_BITS) & ACC_MASK, ask_view & ACC_MASK,
                     (ask_view >> ACC_BITS) & ACC_MASK, signed(slot_view >> RATE_BID_SHIFT, PRICE_BITS),
                     signed(slot_view >> RATE_ASK_SHIFT, PRICE_BITS))


def decode_row_views(etf_view, slot_view):
    """Row fields of views 2 and 3 (the same for every group)."""
    fields = {
        "etf_scaled_bid": signed(etf_view, SCALED_BITS),
        "etf_scaled_ask": signed(etf_view >> 64, SCALED_BITS),
        "coverage": (etf_view >> 128) & ((1 << 48) - 1),
        "bad_critical": signed(etf_view >> 176, 16),
        "etf_raw_bid": signed(slot_view, PRICE_BITS),
        "etf_raw_ask": signed(slot_view >> 32, PRICE_BITS),
    }
    extra = {
        "slot_counts": [(slot_view >> (64 + SLOT_COUNT_BITS * slot)) & ((1 << SLOT_COUNT_BITS) - 1)
                        for slot in range(SLOTS)],
        "slot_mask": (slot_view >> 112) & 0xFF,
        "touched": (slot_view >> 120) & 1,
        "rebuilding": (slot_view >> 121) & 1,
    }
    return fields, extra


# NAV messages
@dataclass(frozen=True)
class NavMessage:
    basket: int
    flags: int
    coverage: int
    v_bid: int
    v_ask: int
    cycle: int


def decode_nav(value, cycle=0):
    fields = unpack(value, NAV_LAYOUT)
    return NavMessage(fields["basket"], fields["flags"], fields["coverage"], signed(fields["v_bid"], VALUE_BITS),
                      signed(fields["v_ask"], VALUE_BITS), cycle)


def encode_nav(basket, flags, coverage, v_bid, v_ask):
    return pack({"basket": basket, "flags": flags, "coverage": coverage, "v_bid": v_bid, "v_ask": v_ask}, NAV_LAYOUT)
