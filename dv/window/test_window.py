"""Table window testbench: the entry rule of list and scrub list writes, table bounds, basket group reads and the
symbol table's ignored address bits."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from fanout.fanout_model import ENTRY, Layout

OP_READ, OP_WRITE, OP_INSERT, OP_DELETE = 0, 1, 2, 3
TBL_SYMBOL = 0
TBL_LIST0, TBL_LIST1, TBL_BASKET_INIT, TBL_SCRUB_LIST0, TBL_SCRUB_LIST1 = 3, 4, 6, 7, 8
ENTRY_NORMAL, ENTRY_ETF, ENTRY_FX, ENTRY_NEVER = 0, 1, 2, 3
GROUPS = 8
SLICES = 4
HP_LOOKUP, HP_FANOUT, HP_SCRUB = 0, 2 * SLICES, 3 * SLICES + 1
LIST_ROWS = 6144
SCRUB_ENTRIES = 40960
BASKET_READS = 1024 * 4 * GROUPS
DATA_WORDS = 6
SEARCH = 1 << 15
HOST_RSP_W = 194

CMD = Layout(("reserved_high", 6), ("slice", 2), ("reserved_low", 2), ("op", 2), ("table", 4), ("addr", 16))
HOST_REQ = Layout(("flip_valid", 1), ("flip_two", 1), ("bit0", 8), ("bit1", 8), ("op", 2), ("table", 4),
                  ("addr", 16), ("wdata", 192))
BG_REQ = Layout(("op", 1), ("row", 7), ("group", 3), ("cash", 64), ("bad_critical", 16), ("rebuilding", 1))
SCRUB_ENTRY = Layout(("group", 3), ("slice", 2), ("leg", 12), ("weight", 32, True), ("critical", 1), ("kind", 2))


def allowed(kind, group):
    return kind == ENTRY_NORMAL or (kind == ENTRY_ETF and group == 0) or (kind == ENTRY_FX and group != 0)


class WindowEnv:
    """Register writes into the window, and units that take and answer every command at once."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.sent = []
        self.notes = []
        self.injections = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        for name in ("cmd_write", "data_write", "data_index", "write_data", "write_strb", "inject_armed",
                     "inject_table", "inject_flip", "note_hold"):
            getattr(dut, name).value = 0
        dut.init_done.value = 1
        dut.host_req_ready.value = (1 << len(dut.host_req_ready)) - 1
        dut.host_rsp_valid.value = (1 << len(dut.host_rsp_valid)) - 1
        dut.host_rsp.value = 0
        dut.bg_req_ready.value = 1
        dut.bg_rsp_valid.value = 1
        dut.bg_rsp.value = 0
        dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        assert len(dut.host_req) == HOST_REQ.width and len(dut.bg_req) == BG_REQ.width, "port widths differ"
        cocotb.start_soon(self._monitor())
        cocotb.start_soon(self._watch_injection())
        await RisingEdge(dut.clk)
        error, _, _ = await self.command(TBL_LIST1, OP_READ, 0)
        self.shadow = not error
        dut._log.info("window %s the second list set", "with" if self.shadow else "without")

    async def _monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            valid = dut.host_req_valid.value.to_unsigned()
            if valid:
                request = HOST_REQ.unpack(dut.host_req.value.to_unsigned())
                request["ports"] = [port for port in range(len(dut.host_req_valid)) if valid >> port & 1]
                self.sent.append(request)
            if dut.bg_req_valid.value == 1:
                request = BG_REQ.unpack(dut.bg_req.value.to_unsigned())
                request["bank"] = dut.bg_bank.value.to_unsigned()
                self.sent.append(request)
            if dut.note_valid.value == 1:
                self.notes.append(self.cycle)

    async def _watch_injection(self):
        # Sample in the middle of the cycle, where the command write and its decode are settled
        while True:
            await FallingEdge(self.dut.clk)
            if self.dut.inject_used.value == 1:
                self.injections += 1

    async def write_reg(self, **signals):
        dut = self.dut
        for name, value in signals.items():
            getattr(dut, name).value = value
        dut.write_strb.value = 0xF
        await RisingEdge(dut.clk)
        for name in signals:
            getattr(dut, name).value = 0
        dut.write_strb.value = 0

    async def command(self, table, op, addr, word=0, slice_index=0):
        """Load the data words and write the command; return (error, what reached a unit, announced)."""
        dut = self.dut
        for index in range(DATA_WORDS):
            await self.write_reg(data_write=1, data_index=index, write_data=(word >> (32 * index)) & 0xFFFFFFFF)
        self.sent.clear()
        self.notes.clear()
        await self.write_reg(cmd_write=1, write_data=CMD.pack(slice=slice_index, op=op, table=table, addr=addr))
        for _ in range(64):
            await RisingEdge(dut.clk)
            if dut.done.value == 1:
                break
        else:
            raise AssertionError("command did not finish")
        error = int(dut.error.value)
        for _ in range(12):
            await RisingEdge(dut.clk)
        assert dut.busy.value == 0
        return error, list(self.sent), len(self.notes)


def list_entry(rng, kind, group):
    return ENTRY.pack(group=group, basket=rng.randrange(1024), weight=rng.randint(-2**31, 2**31 - 1),
                      critical=rng.getrandbits(1), kind=kind)


def scrub_entry(rng, kind, group):
    return SCRUB_ENTRY.pack(group=group, slice=rng.randrange(SLICES), leg=rng.randrange(2560),
                            weight=rng.randint(-2**31, 2**31 - 1), critical=rng.getrandbits(1), kind=kind)


async def check_write(env, table, addr, word, want_ok, port, slice_index=0, label=""):
    error, sent, notes = await env.command(table, OP_WRITE, addr, word, slice_index)
    env.last_sent = sent[-1] if sent else None
    if want_ok:
        assert error == 0 and notes == 1, f"{label}: error {error}, {notes} announcements"
        assert len(sent) == 1 and sent[0]["ports"] == [port] and sent[0]["wdata"] == word, f"{label}: sent {sent}"
        assert (sent[0]["table"], sent[0]["addr"]) == (table, addr)
    else:
        assert error == 1, f"{label}: forbidden write not refused"
        assert not sent and notes == 0, f"{label}: refused write reached {sent}, {notes} announcements"


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_list_entry_rule(dut):
    """A list row write is refused when either entry has kind 3, is an FX entry of group 0 or an ETF entry of a
    foreign group, and reaches its slice's fan-out engine otherwise. Reads are never checked."""
    env = WindowEnv(dut)
    await env.start()
    rng = random.Random(31)
    tables = (TBL_LIST0, TBL_LIST1) if env.shadow else (TBL_LIST0,)
    cases = [(kind, group) for kind in range(4) for group in range(GROUPS)]
    checked = refused = 0
    for kind, group in cases:
        for other_kind, other_group in rng.sample(cases, 4) + [(ENTRY_NORMAL, 0)]:
            for swap in (False, True):
                table = rng.choice(tables)
                slice_index = rng.randrange(SLICES)
                first, second = list_entry(rng, kind, group), list_entry(rng, other_kind, other_group)
                if swap:
                    first, second = second, first
                # An unused entry 1 is a zero word, a normal entry of group 0
                if (other_kind, other_group) == (ENTRY_NORMAL, 0) and not swap:
                    second = 0
                want_ok = allowed(kind, group) and allowed(other_kind, other_group)
                await check_write(env, table, rng.randrange(LIST_ROWS), first | (second << ENTRY.width), want_ok,
                                  HP_FANOUT + slice_index, slice_index, f"entries {kind}/{group} and "
                                  f"{other_kind}/{other_group}")
                checked += 1
                refused += not want_ok
    dut._log.info("%d list writes checked, %d of them refused", checked, refused)

    # Reads pass whatever the data words hold
    for table in tables:
        word = list_entry(rng, ENTRY_NEVER, 0) | (list_entry(rng, ENTRY_FX, 0) << ENTRY.width)
        error, sent, _ = await env.command(table, OP_READ, 17, word)
        assert error == 0 and len(sent) == 1 and sent[0]["ports"] == [HP_FANOUT]


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_scrub_entry_rule(dut):
    """A scrub list write is refused by the same rule on its one entry, and reaches the scrubber otherwise."""
    env = WindowEnv(dut)
    await env.start()
    rng = random.Random(32)
    tables = (TBL_SCRUB_LIST0, TBL_SCRUB_LIST1) if env.shadow else (TBL_SCRUB_LIST0,)
    refused = 0
    for kind in range(4):
        for group in range(GROUPS):
            for table in tables:
                want_ok = allowed(kind, group)
                await check_write(env, table, rng.randrange(SCRUB_ENTRIES), scrub_entry(rng, kind, group), want_ok,
                                  HP_SCRUB, label=f"scrub entry {kind}/{group}")
                refused += not want_ok
    dut._log.info("%d scrub list writes refused", refused)

    # An armed injection stays armed through a refused write and is used by the next legal one
    dut.inject_armed.value = 1
    dut.inject_table.value = TBL_SCRUB_LIST0
    dut.inject_flip.value = (1 << 17) | (3 << 8)
    env.injections = 0
    await check_write(env, TBL_SCRUB_LIST0, 5, scrub_entry(rng, ENTRY_ETF, 3), False, HP_SCRUB, label="injection")
    assert env.injections == 0, "a refused write used the injection"
    word = scrub_entry(rng, ENTRY_ETF, 0)
    await check_write(env, TBL_SCRUB_LIST0, 5, word, True, HP_SCRUB, label="injection")
    assert env.injections == 1 and env.last_sent["flip_valid"] == 1 and env.last_sent["bit0"] == 3
    dut.inject_armed.value = 0
    dut.inject_flip.value = 0


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_bounds_and_groups(dut):
    """List rows end at 6,143, scrub list entries at 40,959, and a basket read names its group in bits 14:12."""
    env = WindowEnv(dut)
    await env.start()
    rng = random.Random(33)
    for table, last, port in ((TBL_LIST0, LIST_ROWS - 1, HP_FANOUT), (TBL_SCRUB_LIST0, SCRUB_ENTRIES - 1, HP_SCRUB)):
        for op in (OP_READ, OP_WRITE):
            error, sent, _ = await env.command(table, op, last)
            assert error == 0 and len(sent) == 1 and sent[0]["ports"] == [port], f"table {table} {last}: {sent}"
            for addr in (last + 1, 0xFFFF):
                error, sent, notes = await env.command(table, op, addr)
                assert error == 1 and not sent and notes == 0, f"table {table} address {addr} taken"
    dut._log.info("list and scrub list bounds checked")

    for _ in range(24):
        basket, view, group = rng.randrange(1024), rng.randrange(4), rng.randrange(GROUPS)
        error, sent, _ = await env.command(TBL_BASKET_INIT, OP_READ, basket | view << 10 | group << 12)
        assert error == 0 and len(sent) == 1, f"basket {basket} view {view} group {group}: {sent}"
        got = sent[0]
        assert (got["op"], got["group"], got["row"], got["bank"]) == (0, group, basket >> 3, basket & 7), got
    error, sent, _ = await env.command(TBL_BASKET_INIT, OP_READ, BASKET_READS - 1)
    assert error == 0 and sent[0]["group"] == GROUPS - 1
    error, sent, _ = await env.command(TBL_BASKET_INIT, OP_READ, BASKET_READS)
    assert error == 1 and not sent
    dut._log.info("basket reads name their group")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_symbol_high_bits(dut):
    """Every symbol table command reaches its slice's lookup unit whatever address bits 14:12 hold, an armed
    injection is used by a write with them set, and the unit's ERROR and ECC_ERROR become the command's status."""
    env = WindowEnv(dut)
    await env.start()
    rng = random.Random(34)
    for op, search in ((OP_READ, 0), (OP_READ, SEARCH), (OP_WRITE, 0), (OP_WRITE, SEARCH), (OP_INSERT, 0),
                       (OP_DELETE, 0)):
        for high in range(8):
            slice_index = rng.randrange(SLICES)
            addr = search | high << 12 | rng.randrange(4096)
            word = rng.getrandbits(77)
            error, sent, notes = await env.command(TBL_SYMBOL, op, addr, word, slice_index)
            label = f"op {op} address {addr:#06x}"
            assert error == 0 and notes == 1, f"{label}: error {error}, {notes} announcements"
            assert len(sent) == 1 and sent[0]["ports"] == [HP_LOOKUP + slice_index], f"{label}: sent {sent}"
            assert (sent[0]["table"], sent[0]["op"], sent[0]["addr"], sent[0]["wdata"]) == (TBL_SYMBOL, op, addr, word)
    dut._log.info("every symbol operation taken with address bits 14:12 set")

    # An armed injection goes with a write whose bits 14:12 are set
    dut.inject_armed.value = 1
    dut.inject_table.value = TBL_SYMBOL
    dut.inject_flip.value = (1 << 17) | (1 << 16) | (9 << 8) | 70
    env.injections = 0
    error, sent, _ = await env.command(TBL_SYMBOL, OP_WRITE, 5 << 12 | 0x123, 1 << 76)
    assert error == 0 and env.injections == 1, f"error {error}, {env.injections} injections used"
    assert (sent[0]["flip_valid"], sent[0]["flip_two"], sent[0]["bit0"], sent[0]["bit1"]) == (1, 1, 9, 70), sent
    dut.inject_armed.value = 0
    dut.inject_flip.value = 0

    # The unit's status bits pass through for a search, an insert and a delete
    for op, search, unit_error, unit_ecc in ((OP_READ, SEARCH, 1, 1), (OP_READ, SEARCH, 0, 1), (OP_INSERT, 0, 0, 1),
                                            (OP_DELETE, 0, 1, 1), (OP_DELETE, 0, 1, 0)):
        slice_index = rng.randrange(SLICES)
        dut.host_rsp.value = (unit_ecc << 1 | unit_error) << (192 + HOST_RSP_W * (HP_LOOKUP + slice_index))
        error, _, _ = await env.command(TBL_SYMBOL, op, search | 3 << 12, rng.getrandbits(64), slice_index)
        assert (error, int(dut.ecc_error.value)) == (unit_error, unit_ecc), \
            f"op {op}: error {error}, ECC error {dut.ecc_error.value}, unit gave {unit_error}, {unit_ecc}"
    dut.host_rsp.value = 0
    dut._log.info("ERROR and ECC_ERROR of the lookup unit passed through")
