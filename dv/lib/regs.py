# Register map of the Sunangelo-INAV specification, for testbenches

from dataclasses import dataclass

from formats import ID_VALUE, basket_address


@dataclass(frozen=True)
class Register:
    name: str
    offset: int
    access: str          # "RO", "RW", "W1C", "WO"
    reset: int
    mask: int            # bits that hold state


REGISTERS = [
    Register("ID", 0x0000, "RO", ID_VALUE, 0xFFFFFFFF),
    Register("BUILD", 0x0004, "RO", 0x3, 0x3),
    Register("STATUS", 0x0008, "RO", 0x0, 0x3),
    Register("CTRL", 0x000C, "RW", 0x0, 0x7),
    Register("LANE_CTRL", 0x0010, "RW", 0x0, 0xF0F),
    Register("MAX_FRAME", 0x0014, "RW", 1522, 0xFFFF),
    Register("FRAME_TIMEOUT", 0x0018, "RW", 1024, 0xFFFF),
    Register("GAP_HOLD", 0x001C, "RW", 64, 0xFFFF),
    *[Register(f"LANE_FILTER{n}", 0x0020 + 4 * n, "RW", 0x0, 0x0FFFFFFF) for n in range(4)],
    Register("HASH_SEED_LO", 0x0030, "RW", 0x0, 0xFFFFFFFF),
    Register("HASH_SEED_HI", 0x0034, "RW", 0x0, 0xFFFFFFFF),
    Register("TIME_PRESCALE", 0x0038, "RW", 319, 0xFFFF),
    Register("SCRUB_INTERVAL", 0x003C, "RW", 0x0, 0xFFFF),
    Register("PUBLISH_INTERVAL", 0x0040, "RW", 0x0, 0xFFFF),
    Register("SCRUB_STATUS", 0x0044, "RO", 0x0, 0x303FF),
    Register("IRQ_STATUS", 0x0050, "W1C", 0x0, 0xFF),
    Register("IRQ_ENABLE", 0x0054, "RW", 0x0, 0xFF),
    Register("IRQ_PENDING", 0x0058, "RO", 0x0, 0xFF),
    Register("COUNTER_CLEAR", 0x0060, "WO", 0x0, 0x0),
    Register("TBL_CMD", 0x0080, "RW", 0x0, 0x033FFFFF),
    Register("TBL_STATUS", 0x0084, "RO", 0x1, 0x1F),
    *[Register(f"TBL_DATA{k}", 0x0090 + 4 * k, "RW", 0x0, 0xFFFFFFFF) for k in range(6)],
    Register("ECC_STATUS", 0x0100, "W1C", 0x0, 0x1),
    Register("PATROL_INTERVAL", 0x0104, "RW", 0x0, 0xFFFF),
    Register("ECC_INJECT", 0x0108, "RW", 0x0, 0x80F1FFFF),
    Register("ECC_CORR_LOG", 0x010C, "RO", 0x0, 0x8077FFFF),
    Register("ECC_UNCORR_LOG", 0x0110, "RO", 0x0, 0x8077FFFF),
]

BY_NAME = {reg.name: reg for reg in REGISTERS}

CTRL_TRIGGER_ENABLE = 1 << 0
CTRL_SCRUB_ENABLE = 1 << 1
CTRL_PUBLISH_ENABLE = 1 << 2
CTRL_SWAP_START = 1 << 8

TBL_BUSY = 1 << 0
TBL_ERROR = 1 << 1
TBL_IGNORED = 1 << 2
TBL_TIMEOUT = 1 << 3
TBL_ECC_ERROR = 1 << 4

# Memory protection
ECC_STATUS_UNCORRECTABLE = 1 << 0
ECC_MEMORIES = ["LIST", "LEG_STATE", "LEG_CONFIG", "SYMBOL", "SCRUB_LIST", "SCRUB_BASKET", "LEG_BASIS"]
ECC_MEMORY = {name: code for code, name in enumerate(ECC_MEMORIES)}
ECC_INJECT_ARMED = 1 << 31


def ecc_inject_word(table, bit0, bit1=None):
    code = TABLES[table] if isinstance(table, str) else table
    word = ECC_INJECT_ARMED | (code & 0xF) << 20 | (bit0 & 0xFF)
    if bit1 is not None:
        word |= 1 << 16 | (bit1 & 0xFF) << 8
    return word


def ecc_log_fields(word):
    return {"addr": word & 0xFFFF, "slice": (word >> 16) & 0x3, "set": (word >> 18) & 0x1,
            "memory": (word >> 20) & 0x7, "valid": (word >> 31) & 0x1}

IRQ_BITS = ["GAP", "SCRUB_CORRECT", "SWAP_DONE", "INSERT_FAIL", "FRAME_KILL", "TABLE_DONE", "ECC_CORRECTED",
            "ECC_UNCORRECTABLE"]
IRQ = {name: 1 << bit for bit, name in enumerate(IRQ_BITS)}

# Counter groups: name, base, stride, units, events
PARSE_EVENTS = ["FRAME", "RECORD", "DROP_TYPE", "DROP_FILTER", "DROP_IP_HEADER", "DROP_RUNT", "DROP_EMPTY",
                "KILL_LENGTH", "KILL_TRUNC", "KILL_MAXLEN", "KILL_UDP_CSUM", "KILL_FCS", "KILL_TIMEOUT",
                "KILL_OVERFLOW"]
TRACK_EVENTS = ["APPLIED", "DUPLICATE", "KILLED", "BAD_CHANNEL", "BAD_TYPE", "HEARTBEAT", "GAP"]
SLICE_EVENTS = ["LOOKUP_MISS", "INSERT_FAIL", "CHANNEL", "SUSPECT", "ZERO", "CROSSED", "BAND", "NO_REFERENCE",
                "KILLED", "STALE", "UNDO", "ECC_DROP", "RANGE"]
OUT_EVENTS = ["TRIGGER", "COMMIT", "KILL", "BLOCKED"]
SCRUB_EVENTS = ["PASS", "CORRECT", "RETRY", "SWAP", "ORDER", "FX_LIST"]
ECC_EVENTS = ["CORRECTED", "UNCORRECTABLE"]

COUNTER_GROUPS = {
    "parse": (0x1000, 0x40, 4, PARSE_EVENTS),
    "track": (0x1100, 0x20, 4, TRACK_EVENTS),
    "slice": (0x1200, 0x40, 4, SLICE_EVENTS),
    "out": (0x1300, 0x0, 1, OUT_EVENTS),
    "scrub": (0x1380, 0x0, 1, SCRUB_EVENTS),
    "ecc": (0x1400, 0x08, len(ECC_MEMORIES), ECC_EVENTS),
}


def counter_address(group, unit, event):
    base, stride, _, events = COUNTER_GROUPS[group]
    index = events.index(event) if isinstance(event, str) else event
    return base + stride * unit + 4 * index


def all_counters():
    for group, (_, _, units, events) in COUNTER_GROUPS.items():
        for unit in range(units):
            for index in range(len(events)):
                yield group, unit, index


# Table window
TABLES = {
    "SYMBOL": 0, "LEG_CONFIG": 1, "LEG_STATE": 2, "LIST0": 3, "LIST1": 4, "BASKET": 5, "BASKET_INIT": 6,
    "SCRUB_LIST0": 7, "SCRUB_LIST1": 8, "SCRUB_BASKET": 9, "INDIRECT": 10, "CHANNEL": 11, "LEG_BASIS": 12,
}
OP_READ, OP_WRITE, OP_INSERT, OP_DELETE = 0, 1, 2, 3
SYMBOL_BY_ID = 1 << 15


def command_word(table, op, slice_index=0, addr=0):
    code = TABLES[table] if isinstance(table, str) else table
    return (addr & 0xFFFF) | (code & 0xF) << 16 | (op & 0x3) << 20 | (slice_index & 0x3) << 24


def basket_row_addr(basket, view=0, group=0):
    return basket_address(basket, view, group)


def split_words(value, words=6):
    return [(value >> (32 * k)) & 0xFFFFFFFF for k in range(words)]


def join_words(words):
    return sum(word << (32 * k) for k, word in enumerate(words))
