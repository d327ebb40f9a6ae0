# Register map and table window

from cocotb.triggers import ClockCycles

from formats import (ACC_MASK, FX_GROUPS, ID_VALUE, SCRUB_BASKET_LAYOUT, SCRUB_ENTRY_LAYOUT, VIEW_ASK, VIEW_BID,
                     VIEW_ETF, VIEW_SLOTS, basket_address, decode_group_views, decode_row_views, list_entry_word,
                     list_row_word, scrub_basket_word, scrub_entry_word)
from model.fx import list_row_refused, scrub_entry_refused
from trig import pack, signed

REGISTERS = {
    "ID": 0x0000, "BUILD": 0x0004, "STATUS": 0x0008, "CTRL": 0x000C, "LANE_CTRL": 0x0010,
    "MAX_FRAME": 0x0014, "FRAME_TIMEOUT": 0x0018, "GAP_HOLD": 0x001C, "LANE_FILTER0": 0x0020,
    "LANE_FILTER1": 0x0024, "LANE_FILTER2": 0x0028, "LANE_FILTER3": 0x002C, "HASH_SEED_LO": 0x0030,
    "HASH_SEED_HI": 0x0034, "TIME_PRESCALE": 0x0038, "SCRUB_INTERVAL": 0x003C, "PUBLISH_INTERVAL": 0x0040,
    "IRQ_STATUS": 0x0050, "IRQ_ENABLE": 0x0054, "IRQ_PENDING": 0x0058, "COUNTER_CLEAR": 0x0060,
    "TBL_CMD": 0x0080, "TBL_STATUS": 0x0084, "TBL_DATA0": 0x0090,
}

RESET_VALUES = {"ID": ID_VALUE, "STATUS": None, "CTRL": 0, "LANE_CTRL": 0, "MAX_FRAME": 1522,
                "FRAME_TIMEOUT": 1024, "GAP_HOLD": 64, "TIME_PRESCALE": 319, "TBL_STATUS": None}

CTRL_TRIGGER_ENABLE = 1 << 0
CTRL_SCRUB_ENABLE = 1 << 1
CTRL_PUBLISH_ENABLE = 1 << 2
CTRL_SWAP_START = 1 << 8
STATUS_INIT_DONE = 1 << 0
STATUS_SWAP_ACTIVE = 1 << 1
TBL_BUSY, TBL_ERROR, TBL_IGNORED, TBL_TIMEOUT, TBL_ECC_ERROR = 1, 2, 4, 8, 16

IRQ_GAP, IRQ_SCRUB_CORRECT, IRQ_SWAP_DONE, IRQ_INSERT_FAIL, IRQ_FRAME_KILL, IRQ_TABLE_DONE = (1 << i for i in range(6))

COUNTERS = {
    "parse": (0x1000, 0x40, 4, ["FRAME", "RECORD", "DROP_TYPE", "DROP_FILTER", "DROP_IP_HEADER", "DROP_RUNT",
                                "DROP_EMPTY", "KILL_LENGTH", "KILL_TRUNC", "KILL_MAXLEN", "KILL_UDP_CSUM",
                                "KILL_FCS", "KILL_TIMEOUT", "KILL_OVERFLOW"]),
    "track": (0x1100, 0x20, 4, ["APPLIED", "DUPLICATE", "KILLED", "BAD_CHANNEL", "BAD_TYPE", "HEARTBEAT", "GAP"]),
    "slice": (0x1200, 0x40, 4, ["LOOKUP_MISS", "INSERT_FAIL", "CHANNEL", "SUSPECT", "ZERO", "CROSSED", "BAND",
                                "NO_REFERENCE", "KILLED", "STALE", "UNDO", "ECC_DROP", "RANGE"]),
    "out": (0x1300, 0, 1, ["TRIGGER", "COMMIT", "KILL", "BLOCKED"]),
    "scrub": (0x1380, 0, 1, ["PASS", "CORRECT", "RETRY", "SWAP", "ORDER", "FX_LIST"]),
}

SYMBOL, LEG_CONFIG, LEG_STATE, LIST0, LIST1, BASKET, BASKET_INIT = range(7)
SCRUB_LIST0, SCRUB_LIST1, SCRUB_BASKET, INDIRECT, CHANNEL, LEG_BASIS = range(7, 13)
OP_READ, OP_WRITE, OP_INSERT, OP_DELETE = range(4)
SYMBOL_SEARCH = 1 << 15

LEG_CONFIG_WORD = [("venue", 1), ("channel", 6), ("band", 32), ("stale_limit", 16),
                   ("first1", 13), ("count1", 11), ("first0", 13), ("count0", 11)]
BASKET_CONFIG_WORD = [("enable", 1), ("buy_threshold", 64), ("sell_threshold", 64), ("coverage_threshold", 48)]
BASKET_INIT_WORD = [("rebuilding", 1), ("bad_critical", 16), ("cash", 64)]
SCRUB_ENTRY_WORD = SCRUB_ENTRY_LAYOUT
SCRUB_BASKET_WORD = SCRUB_BASKET_LAYOUT
LEG_STATE_FIELDS = [("bid", 0, 32, True), ("ask", 32, 32, True), ("last", 64, 32, True), ("reference", 96, 32, True),
                    ("update_time", 128, 16, False), ("gap_stamp", 144, 16, False), ("has_price", 160, 1, False),
                    ("reference_valid", 161, 1, False), ("halted", 162, 1, False), ("rejected", 163, 1, False),
                    ("stale", 164, 1, False), ("counted_fresh", 165, 1, False), ("speculative", 166, 1, False)]
REFERENCE_VALID_BIT = 161


class TableError(AssertionError):
    pass


def counter_address(group, index, name):
    base, stride, _, names = COUNTERS[group]
    return base + index * stride + 4 * names.index(name)


def list_entry(entry):
    return list_entry_word(entry)


class Host:
    """Register and table access over AXI4-Lite, as software would do it."""

    def __init__(self, axil, dut):
        self.axil = axil
        self.dut = dut
        self.data_cache = [None] * 6
        self.table_ops = 0
        self.poll_limit = 6000
        self.on_progress = None

    async def write(self, name_or_address, value, strobe=0xF):
        address = REGISTERS.get(name_or_address, name_or_address)
        data = (value & 0xFFFFFFFF).to_bytes(4, "little")
        response = await self.axil.write(address, data)
        return int(response.resp)

    async def read(self, name_or_address, with_response=False):
        address = REGISTERS.get(name_or_address, name_or_address)
        response = await self.axil.read(address, 4)
        value = int.from_bytes(bytes(response.data), "little")
        return (value, int(response.resp)) if with_response else value

    async def wait_init(self, limit=20000):
        for _ in range(limit // 64):
            if await self.read("STATUS") & STATUS_INIT_DONE:
                return
            await ClockCycles(self.dut.clk, 64)
        raise TableError(f"STATUS.INIT_DONE not set within {limit} cycles")

    # Table window
    async def table(self, table, op, address, slice_index=0, word=None, expect_error=False):
        if word is not None:
            for index in range(6):
                chunk = (word >> (32 * index)) & 0xFFFFFFFF
                if self.data_cache[index] != chunk:
                    await self.write(REGISTERS["TBL_DATA0"] + 4 * index, chunk)
                    self.data_cache[index] = chunk
        command = (address & 0xFFFF) | (table << 16) | (op << 20) | (slice_index << 24)
        await self.write("TBL_CMD", command)
        self.table_ops += 1
        if self.on_progress:
            self.on_progress()
        status = TBL_BUSY
        for _ in range(self.poll_limit):
            status = await self.read("TBL_STATUS")
            if not status & TBL_BUSY:
                break
        if status & TBL_BUSY:
            raise TableError(f"table {table} op {op} address {address:#x} still busy")
        failed = bool(status & TBL_ERROR)
        if failed != expect_error:
            raise TableError(f"table {table} op {op} address {address:#x} slice {slice_index}: status {status:#x}")
        if op == OP_WRITE:
            return status, None
        self.data_cache = [None] * 6
        response = 0
        for index in range(6):
            response |= await self.read(REGISTERS["TBL_DATA0"] + 4 * index) << (32 * index)
        return status, response

    # Tables
    async def set_indirect(self, hash_value, slice_index):
        await self.table(INDIRECT, OP_WRITE, hash_value, word=slice_index)

    async def insert_symbol(self, slice_index, instrument, leg):
        _, response = await self.table(SYMBOL, OP_INSERT, 0, slice_index, instrument | (leg << 64))
        return response

    async def delete_symbol(self, slice_index, instrument, expect_error=False):
        return await self.table(SYMBOL, OP_DELETE, 0, slice_index, instrument, expect_error=expect_error)

    async def write_leg_config(self, slice_index, leg, config, pointers):
        (first0, count0), (first1, count1) = pointers
        word = pack({"venue": config.venue, "channel": config.channel, "band": config.band,
                     "stale_limit": config.stale_limit, "first0": first0, "count0": count0,
                     "first1": first1, "count1": count1}, LEG_CONFIG_WORD)
        await self.table(LEG_CONFIG, OP_WRITE, leg, slice_index, word)

    async def write_reference(self, slice_index, leg, reference, expect_error=False):
        word = ((reference & 0xFFFFFFFF) << 96) | (1 << REFERENCE_VALID_BIT)
        await self.table(LEG_STATE, OP_WRITE, leg, slice_index, word, expect_error=expect_error)

    async def write_basis(self, slice_index, leg, basis, expect_error=False):
        status, _ = await self.table(LEG_BASIS, OP_WRITE, leg, slice_index, basis & 0xFFFFFFFF,
                                     expect_error=expect_error)
        return status

    async def read_basis(self, slice_index, leg, expect_error=False):
        status, word = await self.table(LEG_BASIS, OP_READ, leg, slice_index, expect_error=expect_error)
        return signed(word & 0xFFFFFFFF, 32), word >> 32, status

    async def read_leg_state(self, slice_index, leg):
        _, word = await self.table(LEG_STATE, OP_READ, leg, slice_index)
        fields = {}
        for name, low, width, is_signed in LEG_STATE_FIELDS:
            value = (word >> low) & ((1 << width) - 1)
            fields[name] = signed(value, width) if is_signed else value
        return fields

    async def write_list_row(self, slice_index, weight_set, row, first, second=None, expect_error=None):
        """Writes a list row; by default ERROR is expected exactly when the refusal rule refuses the word."""
        word = list_row_word(first, second)
        refused = list_row_refused(word) if expect_error is None else expect_error
        status, _ = await self.table(LIST1 if weight_set else LIST0, OP_WRITE, row, slice_index, word,
                                     expect_error=refused)
        return status

    async def write_basket_config(self, basket, config):
        word = pack({"enable": int(config.enable), "buy_threshold": config.buy_threshold,
                     "sell_threshold": config.sell_threshold,
                     "coverage_threshold": config.coverage_threshold}, BASKET_CONFIG_WORD)
        await self.table(BASKET, OP_WRITE, basket, word=word)

    async def init_basket(self, basket, cash, bad_critical, rebuilding=False):
        word = pack({"cash": cash, "bad_critical": bad_critical, "rebuilding": int(rebuilding)}, BASKET_INIT_WORD)
        await self.table(BASKET_INIT, OP_WRITE, basket, word=word)

    async def write_scrub_entry(self, weight_set, index, slice_index, leg, entry, expect_error=None):
        word = scrub_entry_word(entry, slice_index, leg)
        refused = scrub_entry_refused(word) if expect_error is None else expect_error
        status, _ = await self.table(SCRUB_LIST1 if weight_set else SCRUB_LIST0, OP_WRITE, index, word=word,
                                     expect_error=refused)
        return status

    async def write_scrub_basket(self, weight_set, basket, cash, first, count):
        word = scrub_basket_word(cash, first, count)
        await self.table(SCRUB_BASKET, OP_WRITE, basket | (weight_set << 10), word=word)

    async def read_view(self, basket, view, group=0):
        _, word = await self.table(BASKET_INIT, OP_READ, basket_address(basket, view, group))
        return word

    async def read_group(self, basket, group):
        """One group of a basket (views 0, 1 and 3 of that group) as a GroupView."""
        bid = await self.read_view(basket, VIEW_BID, group)
        ask = await self.read_view(basket, VIEW_ASK, group)
        slots = await self.read_view(basket, VIEW_SLOTS, group)
        return decode_group_views(bid, ask, slots)

    async def read_groups(self, basket, groups=range(FX_GROUPS)):
        return {group: await self.read_group(basket, group) for group in groups}

    async def read_basket(self, basket):
        """Row fields of a basket with the dollar group's values as nav_bid and nav_ask."""
        views = [await self.read_view(basket, view) for view in range(4)]
        dollar = decode_group_views(views[VIEW_BID], views[VIEW_ASK], views[VIEW_SLOTS])
        fields, extra = decode_row_views(views[VIEW_ETF], views[VIEW_SLOTS])
        fields = {"nav_bid": dollar.nav_bid, "nav_ask": dollar.nav_ask, **fields}
        extra.pop("slot_counts")
        return fields, extra

    async def read_nav_bid(self, basket, group=0):
        word = await self.read_view(basket, VIEW_BID, group)
        return ((word & ACC_MASK) + ((word >> 80) & ACC_MASK)) & ACC_MASK

    async def read_channel(self, venue, channel):
        _, word = await self.table(CHANNEL, OP_READ, (venue << 6) | channel)
        return {"C": word & 0xFFFFFFFF, "S": (word >> 32) & 0xFFFFFFFF, "gap_epoch": (word >> 64) & 0xFFFF,
                "synced": (word >> 80) & 1, "owned": (word >> 81) & 1}

    async def read_counters(self, groups=("parse", "track", "slice", "out", "scrub")):
        values = {}
        for group in groups:
            base, stride, count, names = COUNTERS[group]
            for index in range(count):
                for name in names:
                    values[(group, index, name)] = await self.read(counter_address(group, index, name))
        return values
