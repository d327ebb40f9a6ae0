# Register block tests

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiResp

import regs
from harness import quiet_sideband
from host_port import HostPortChecker

HOST_PORTS = 15
REQ_W = 18 + 2 + 4 + 16 + 192
RSP_W = 1 + 1 + 192
PORT_NAMES = ([f"lookup{s}" for s in range(4)] + [f"leg{s}" for s in range(4)] + [f"fanout{s}" for s in range(4)]
              + ["resolver", "scrub", "tracker"])
TABLE_PORT = {
    "SYMBOL": "lookup", "LEG_CONFIG": "leg", "LEG_STATE": "leg", "LIST0": "fanout", "LIST1": "fanout",
    "BASKET": "resolver", "SCRUB_LIST0": "scrub", "SCRUB_LIST1": "scrub", "SCRUB_BASKET": "scrub",
    "INDIRECT": "tracker", "CHANNEL": "tracker", "LEG_BASIS": "leg",
}
TABLE_SIZE = {
    "LEG_CONFIG": 2560, "LEG_STATE": 2560, "LIST0": 6144, "LIST1": 6144, "BASKET": 1024, "SCRUB_LIST0": 40960,
    "SCRUB_LIST1": 40960, "SCRUB_BASKET": 2048, "INDIRECT": 256, "CHANNEL": 128, "LEG_BASIS": 2560,
}
WATCHDOG_CYCLES = 20000
TABLE_TIMEOUT_CYCLES = 8192

# Packed layouts of the harness ports, most significant field first
CFG_FIELDS = [("patrol_interval", 16), ("lane_enable", 4), ("vlan_required", 4), ("vlan_id", 48), ("udp_port", 64), ("max_frame_bytes", 16),
              ("frame_timeout", 16), ("gap_hold", 16), ("hash_seed", 64), ("time_prescale", 16),
              ("trigger_enable", 1), ("swap_start", 1), ("scrub_enable", 1), ("scrub_interval", 16),
              ("publish_enable", 1), ("publish_interval", 16)]
BG_REQ_FIELDS = [("op", 1), ("row", 7), ("group", 3), ("cash", 64), ("bad_critical", 16), ("rebuilding", 1)]
BG_RSP_FIELDS = [("etf_scaled_bid", 64), ("etf_scaled_ask", 64), ("etf_raw_bid", 32), ("etf_raw_ask", 32),
                 ("coverage", 48), ("bad_critical", 16), ("slot_count", 48),
                 ("bid_sum", 80), ("bid_carry", 80), ("ask_sum", 80), ("ask_carry", 80), ("rate_bid", 32),
                 ("rate_ask", 32), ("slot_mask", 8), ("rebuilding", 1)]
GROUPS = 8
RATE_ONE = 100_000_000
LIST_ENTRY_W = 48
SCRUB_ENTRY_W = 52
ENTRY_NORMAL, ENTRY_ETF, ENTRY_FX = 0, 1, 2
BG_READ, BG_INIT = 0, 1
HOST_REQ_FIELDS = [("flip", 18), ("op", 2), ("table_sel", 4), ("addr", 16), ("wdata", 192)]
FLIP_FIELDS = [("valid", 1), ("two", 1), ("bit0", 8), ("bit1", 8)]
ECC_REPORT_FIELDS = [("valid", 1), ("count_only", 1), ("uncorrectable", 1), ("mem", 3), ("set", 1), ("slice", 2), ("addr", 16)]
ECC_REPORT_W = 25
ECC_UNITS = 13
ECC_REPORTS = 4
EU_LOOKUP, EU_LEG, EU_FANOUT, EU_SCRUB = 0, 4, 8, 12
SCRUB_STATUS_FIELDS = [("basket", 10), ("pass_open", 1), ("swapping", 1)]


def entry_bits(kind, group, critical=0, weight=0, target=0, width=LIST_ENTRY_W):
    """A list entry (target is the basket) or, with the scrubber's width, a scrub entry (target is slice and leg)."""
    word = (kind & 3) | (critical & 1) << 2 | (weight & 0xFFFFFFFF) << 3
    if width == LIST_ENTRY_W:
        return word | (target & 0x3FF) << 35 | (group & 7) << 45
    return word | (target & 0x3FFF) << 35 | (group & 7) << 49


def allowed(table, data):
    """Clears the kind of every entry that a list or scrub list write carries, so the window takes the word."""
    if table in ("LIST0", "LIST1"):
        return data & ~(3 | 3 << LIST_ENTRY_W)
    if table in ("SCRUB_LIST0", "SCRUB_LIST1"):
        return data & ~3
    return data


def views_of(row):
    """The four read views of a background response, as the table window forms them."""
    return [
        row["bid_sum"] | row["bid_carry"] << 80,
        row["ask_sum"] | row["ask_carry"] << 80,
        row["etf_scaled_bid"] | row["etf_scaled_ask"] << 64 | row["coverage"] << 128 | row["bad_critical"] << 176,
        (row["etf_raw_bid"] | row["etf_raw_ask"] << 32 | row["slot_count"] << 64 | row["slot_mask"] << 112
         | row["rebuilding"] << 121 | row["rate_bid"] << 128 | row["rate_ask"] << 160),
    ]


def unpack(value, fields):
    result = {}
    shift = sum(width for _, width in fields)
    for name, width in fields:
        shift -= width
        result[name] = (value >> shift) & ((1 << width) - 1)
    return result


def pack(values, fields):
    word = 0
    for name, width in fields:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


class Watchdog:
    """Fails the test when no progress is reported for a number of cycles."""

    def __init__(self, dut, limit=WATCHDOG_CYCLES):
        self.dut = dut
        self.limit = limit
        self.idle = 0
        cocotb.start_soon(self._run())

    def kick(self):
        self.idle = 0

    async def _run(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.idle += 1
            assert self.idle < self.limit, f"no progress for {self.limit} cycles"


class UnitResponder:
    """Answers table requests on the unit ports and keeps a memory per port."""

    def __init__(self, dut):
        self.dut = dut
        self.memory = [dict() for _ in range(HOST_PORTS)]
        self.latency = [2] * HOST_PORTS
        self.ready_delay = [0] * HOST_PORTS
        self.mute = set()
        self.force_error = set()
        self.force_ecc_error = set()
        self.flips = []
        self.seen = []
        self.waiting = [0] * HOST_PORTS
        self.answers = []
        dut.host_req_ready.value = 0
        dut.host_rsp_valid.value = 0
        dut.host_rsp_bits.value = 0
        cocotb.start_soon(self._run())

    def _answer(self, port, op, table, addr, wdata):
        key = (table, addr)
        if op == regs.OP_WRITE:
            self.memory[port][key] = wdata
            rdata = random.getrandbits(192)
        elif op == regs.OP_READ:
            rdata = self.memory[port].get(key, (port << 180) | (table << 160) | addr)
        else:
            rdata = wdata ^ (0xA5 << 100) ^ port
        return (port in self.force_error), rdata

    async def _run(self):
        ready = 0
        rsp_valid = 0
        rsp_bits = 0
        cycle = 0
        while True:
            await RisingEdge(self.dut.clk)
            cycle += 1
            self.dut.host_req_ready.value = ready
            self.dut.host_rsp_valid.value = rsp_valid
            self.dut.host_rsp_bits.value = rsp_bits
            await ReadOnly()
            valid = int(self.dut.host_req_valid.value)
            req_bits = int(self.dut.host_req_bits.value)

            # Take the requests that met ready
            for port in range(HOST_PORTS):
                if not (valid >> port) & 1:
                    self.waiting[port] = 0
                    continue
                if (ready >> port) & 1:
                    req = (req_bits >> (port * REQ_W)) & ((1 << REQ_W) - 1)
                    wdata = req & ((1 << 192) - 1)
                    addr = (req >> 192) & 0xFFFF
                    table = (req >> 208) & 0xF
                    op = (req >> 212) & 0x3
                    self.seen.append((port, op, table, addr, wdata))
                    self.flips.append(unpack(req >> 214, FLIP_FIELDS))
                    error, rdata = self._answer(port, op, table, addr, wdata)
                    error |= int(port in self.force_ecc_error) << 1
                    self.answers.append((cycle + self.latency[port], port, error, rdata))
                    self.waiting[port] = -1
                elif self.waiting[port] >= 0:
                    self.waiting[port] += 1

            # Decide the next cycle
            ready = 0
            for port in range(HOST_PORTS):
                if port not in self.mute and self.waiting[port] > self.ready_delay[port]:
                    ready |= 1 << port
            rsp_valid = 0
            rsp_bits = 0
            due = [a for a in self.answers if a[0] == cycle + 1]
            self.answers = [a for a in self.answers if a[0] != cycle + 1]
            for _, port, error, rdata in due:
                rsp_valid |= 1 << port
                rsp_bits |= ((error << 192) | rdata) << (port * RSP_W)


class BankResponder:
    """Answers the background port with rows held per bank and row."""

    def __init__(self, dut):
        self.dut = dut
        self.rows = {}
        self.seen = []
        self.answer_init = False
        self.latency = 3
        self.answers = []
        dut.bg_req_ready.value = 0
        dut.bg_rsp_valid.value = 0
        dut.bg_rsp_bits.value = 0
        cocotb.start_soon(self._run())

    async def _run(self):
        ready = 0
        rsp = None
        cycle = 0
        while True:
            await RisingEdge(self.dut.clk)
            cycle += 1
            self.dut.bg_req_ready.value = ready
            self.dut.bg_rsp_valid.value = 1 if rsp is not None else 0
            self.dut.bg_rsp_bits.value = rsp if rsp is not None else 0
            await ReadOnly()
            if int(self.dut.bg_req_valid.value) and ready:
                req = unpack(int(self.dut.bg_req_bits.value), BG_REQ_FIELDS)
                bank = int(self.dut.bg_bank.value)
                self.seen.append((bank, req))
                if req["op"] == BG_READ:
                    row = self.rows.get((bank, req["row"], req["group"]), self.rows.get((bank, req["row"]), 0))
                    self.answers.append((cycle + self.latency, row))
                elif self.answer_init:
                    self.answers.append((cycle + 1, random.getrandbits(sum(width for _, width in BG_RSP_FIELDS))))
            ready = int(self.dut.bg_req_valid.value) and not ready
            rsp = None
            for answer in [a for a in self.answers if a[0] == cycle + 1]:
                rsp = answer[1]
            self.answers = [a for a in self.answers if a[0] > cycle + 1]


async def start(dut, init_done=1):
    Clock(dut.clk, 10, unit="ns").start()
    quiet_sideband(dut)
    for name in ("awaddr", "awprot", "awvalid", "wdata", "wstrb", "wvalid", "bready", "araddr", "arprot",
                 "arvalid", "rready"):
        getattr(dut, f"s_axil_{name}").value = 0
    HostPortChecker(dut, fatal=True).start()
    await ClockCycles(dut.clk, 5)
    dut.rst_n.value = 1
    dut.init_done.value = init_done
    await RisingEdge(dut.clk)


def master(dut):
    return AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n, reset_active_level=False)


async def read(axil, addr):
    response = await axil.read(addr, 4)
    return int.from_bytes(response.data, "little"), response.resp


async def write(axil, addr, value, strobe=0xF):
    data = value.to_bytes(4, "little")
    if strobe == 0xF:
        response = await axil.write(addr, data)
        return response.resp
    resp = AxiResp.OKAY
    for byte in range(4):
        if (strobe >> byte) & 1:
            response = await axil.write(addr + byte, data[byte:byte + 1])
            resp = response.resp if response.resp != AxiResp.OKAY else resp
    return resp


def cfg(dut):
    return unpack(int(dut.cfg_bits.value), CFG_FIELDS)


async def command(axil, watchdog, table, op, slice_index=0, addr=0, data=None, wait=True):
    if data is not None:
        for index, word in enumerate(regs.split_words(data)):
            await write(axil, regs.BY_NAME[f"TBL_DATA{index}"].offset, word)
    await write(axil, regs.BY_NAME["TBL_CMD"].offset, regs.command_word(table, op, slice_index, addr))
    status = 0
    if wait:
        for _ in range(6000):
            status, _ = await read(axil, regs.BY_NAME["TBL_STATUS"].offset)
            if not status & regs.TBL_BUSY:
                break
        watchdog.kick()
    return status


async def read_data(axil):
    words = []
    for index in range(6):
        value, _ = await read(axil, regs.BY_NAME[f"TBL_DATA{index}"].offset)
        words.append(value)
    return regs.join_words(words)


async def read_unwritten(axil, watchdog, table, slice_index, addr, port, label):
    """Read a word that the unit never stored and check the answer the responder makes up for it."""
    status = await command(axil, watchdog, table, regs.OP_READ, slice_index, addr)
    assert status == 0, f"{label}: TBL_STATUS 0x{status:x}"
    expected = (port << 180) | (regs.TABLES[table] << 160) | addr
    value = await read_data(axil)
    assert value == expected, f"{label}: 0x{value:x}, expected 0x{expected:x}"


@cocotb.test()
async def test_reset_values(dut):
    """Every register reads its reset value, and the window is busy until init is done."""
    await start(dut, init_done=0)
    axil = master(dut)
    watchdog = Watchdog(dut)
    shadow = int(dut.build_shadow.value)
    nav_pub = int(dut.build_nav_pub.value)
    for reg in regs.REGISTERS:
        value, resp = await read(axil, reg.offset)
        expected = reg.reset
        if reg.name == "BUILD":
            expected = nav_pub | shadow << 1
        dut._log.info("%-16s 0x%04x = 0x%08x", reg.name, reg.offset, value)
        assert resp == AxiResp.OKAY, f"{reg.name}: {resp}"
        assert value == expected, f"{reg.name}: 0x{value:08x}, expected 0x{expected:08x}"
        watchdog.kick()
    for group, unit, index in regs.all_counters():
        value, resp = await read(axil, regs.counter_address(group, unit, index))
        assert resp == AxiResp.OKAY and value == 0, f"counter {group}{unit}.{index}: {value} {resp}"
        watchdog.kick()
    dut._log.info("all %d counters read 0", len(list(regs.all_counters())))

    dut.init_done.value = 1
    await ClockCycles(dut.clk, 2)
    status, _ = await read(axil, regs.BY_NAME["STATUS"].offset)
    assert status == 1, f"STATUS 0x{status:x} after init"
    status, _ = await read(axil, regs.BY_NAME["TBL_STATUS"].offset)
    assert status == 0, f"TBL_STATUS 0x{status:x} after init"
    dut.swap_active.value = 1
    status, _ = await read(axil, regs.BY_NAME["STATUS"].offset)
    assert status == 3, "SWAP_ACTIVE not seen"
    dut._log.info("status bits follow init and swap")


@cocotb.test()
async def test_read_write(dut):
    """Writable registers keep their bits, strobes merge, read-only ones ignore writes, cfg follows."""
    await start(dut)
    axil = master(dut)
    watchdog = Watchdog(dut)
    rng = random.Random(7)
    image = {reg.name: reg.reset for reg in regs.REGISTERS}
    image["BUILD"] = int(dut.build_nav_pub.value) | int(dut.build_shadow.value) << 1
    image["STATUS"] = 1
    image["TBL_STATUS"] = 0
    plain = [reg for reg in regs.REGISTERS if reg.access == "RW" and not reg.name.startswith("TBL_")
             and reg.name != "CTRL"]

    for round_index in range(3):
        for reg in plain + [regs.BY_NAME[f"TBL_DATA{k}"] for k in range(6)]:
            value = rng.getrandbits(32)
            strobe = 0xF if round_index == 0 else rng.randrange(1, 16)
            resp = await write(axil, reg.offset, value, strobe)
            assert resp == AxiResp.OKAY
            mask = sum(0xFF << (8 * b) for b in range(4) if (strobe >> b) & 1) & reg.mask
            image[reg.name] = (image[reg.name] & ~mask) | (value & mask)
        for reg in regs.REGISTERS:
            if reg.access == "WO" or reg.name in ("IRQ_STATUS", "IRQ_PENDING"):
                continue
            value, _ = await read(axil, reg.offset)
            assert value == image[reg.name], f"{reg.name}: 0x{value:08x}, expected 0x{image[reg.name]:08x}"
        watchdog.kick()
        dut._log.info("round %d: %d registers read back", round_index, len(regs.REGISTERS))

    # Read-only registers ignore writes
    for name in ("ID", "BUILD", "STATUS", "IRQ_PENDING", "TBL_STATUS", "ECC_CORR_LOG", "ECC_UNCORR_LOG"):
        reg = regs.BY_NAME[name]
        assert await write(axil, reg.offset, 0xFFFFFFFF) == AxiResp.OKAY
        value, _ = await read(axil, reg.offset)
        assert value == image[name], f"{name} changed by a write"

    # Configuration output
    await ClockCycles(dut.clk, 2)
    fields = cfg(dut)
    lane_ctrl = image["LANE_CTRL"]
    assert fields["lane_enable"] == lane_ctrl & 0xF
    assert fields["vlan_required"] == (lane_ctrl >> 8) & 0xF
    for lane in range(4):
        word = image[f"LANE_FILTER{lane}"]
        assert (fields["udp_port"] >> (16 * lane)) & 0xFFFF == word & 0xFFFF, f"lane {lane} port"
        assert (fields["vlan_id"] >> (12 * lane)) & 0xFFF == (word >> 16) & 0xFFF, f"lane {lane} vid"
    assert fields["max_frame_bytes"] == image["MAX_FRAME"]
    assert fields["frame_timeout"] == image["FRAME_TIMEOUT"]
    assert fields["gap_hold"] == image["GAP_HOLD"]
    assert fields["hash_seed"] == image["HASH_SEED_HI"] << 32 | image["HASH_SEED_LO"]
    assert fields["time_prescale"] == image["TIME_PRESCALE"]
    assert fields["scrub_interval"] == image["SCRUB_INTERVAL"]
    assert fields["publish_interval"] == image["PUBLISH_INTERVAL"]
    assert fields["patrol_interval"] == image["PATROL_INTERVAL"]
    dut._log.info("cfg matches the registers")

    # Control bits and the swap pulse
    nav_pub = int(dut.build_nav_pub.value)
    shadow = int(dut.build_shadow.value)
    pulses = []

    async def watch_swap():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            pulses.append(cfg(dut)["swap_start"])

    cocotb.start_soon(watch_swap())
    ctrl = regs.BY_NAME["CTRL"].offset
    await write(axil, ctrl, regs.CTRL_TRIGGER_ENABLE | regs.CTRL_SCRUB_ENABLE | regs.CTRL_PUBLISH_ENABLE
                | regs.CTRL_SWAP_START)
    await ClockCycles(dut.clk, 4)
    value, _ = await read(axil, ctrl)
    assert value == 0x7, f"CTRL 0x{value:x}, SWAP_START must read 0"
    fields = cfg(dut)
    assert fields["trigger_enable"] == 1 and fields["scrub_enable"] == 1
    assert fields["publish_enable"] == nav_pub
    assert sum(pulses) == shadow, f"swap_start pulsed {sum(pulses)} cycles"
    await write(axil, ctrl, 0x0, strobe=0x1)
    fields = cfg(dut)
    assert fields["trigger_enable"] == 0 and fields["scrub_enable"] == 0 and fields["publish_enable"] == 0
    dut._log.info("control bits and swap pulse checked")

    # Unmapped addresses
    for addr in (0x0048, 0x005C, 0x0064, 0x0088, 0x00A8, 0x00FC, 0x0114, 0x1038, 0x10FC, 0x111C, 0x1180,
                 0x1234, 0x1238, 0x123C, 0x12F4, 0x1310, 0x1398, 0x1438, 0x143C, 0x1440, 0x2000, 0xFFFC):
        value, resp = await read(axil, addr)
        assert resp == AxiResp.SLVERR and value == 0, f"read 0x{addr:04x}: {resp} 0x{value:x}"
        assert await write(axil, addr, 0x12345678) == AxiResp.SLVERR, f"write 0x{addr:04x}"
    watchdog.kick()
    dut._log.info("unmapped addresses answer SLVERR")


async def raw_write(dut, addr, value, strobe=0xF, events=None):
    """Write with both channels valid in one cycle, and optionally pulse events in that same cycle."""
    dut.s_axil_awaddr.value = addr
    dut.s_axil_wdata.value = value
    dut.s_axil_wstrb.value = strobe
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wvalid.value = 1
    dut.s_axil_bready.value = 1
    if events:
        for name, bits in events.items():
            getattr(dut, name).value = bits
    while True:
        await ReadOnly()
        accepted = int(dut.s_axil_awready.value)
        await RisingEdge(dut.clk)
        if events:
            for name in events:
                getattr(dut, name).value = 0
            events = None
        if accepted:
            break
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0
    while True:
        await ReadOnly()
        if int(dut.s_axil_bvalid.value):
            resp = int(dut.s_axil_bresp.value)
            await RisingEdge(dut.clk)
            return resp
        await RisingEdge(dut.clk)


async def raw_read(dut, addr):
    value, _ = await raw_read_full(dut, addr)
    return value


async def raw_read_full(dut, addr):
    dut.s_axil_araddr.value = addr
    dut.s_axil_arvalid.value = 1
    dut.s_axil_rready.value = 1
    while True:
        await ReadOnly()
        accepted = int(dut.s_axil_arready.value)
        await RisingEdge(dut.clk)
        if accepted:
            break
    dut.s_axil_arvalid.value = 0
    while True:
        await ReadOnly()
        if int(dut.s_axil_rvalid.value):
            value = int(dut.s_axil_rdata.value)
            resp = int(dut.s_axil_rresp.value)
            await RisingEdge(dut.clk)
            return value, resp
        await RisingEdge(dut.clk)


async def pulse(dut, name, bits):
    getattr(dut, name).value = bits
    await RisingEdge(dut.clk)
    getattr(dut, name).value = 0


@cocotb.test()
async def test_interrupts(dut):
    """Each source sets its status bit, enables gate irq, write-one-to-clear, event wins over clear."""
    await start(dut)
    watchdog = Watchdog(dut)
    status_addr = regs.BY_NAME["IRQ_STATUS"].offset
    enable_addr = regs.BY_NAME["IRQ_ENABLE"].offset
    pending_addr = regs.BY_NAME["IRQ_PENDING"].offset
    track_gap = 1 << regs.TRACK_EVENTS.index("GAP")
    insert_fail = 1 << regs.SLICE_EVENTS.index("INSERT_FAIL")
    slice_width = len(regs.SLICE_EVENTS)
    sources = {
        "GAP": ("track_events", track_gap << (7 * 2)),
        "SCRUB_CORRECT": ("scrub_events", 1 << regs.SCRUB_EVENTS.index("CORRECT")),
        "SWAP_DONE": ("scrub_events", 1 << regs.SCRUB_EVENTS.index("SWAP")),
        "INSERT_FAIL": ("slice_events", insert_fail << (slice_width * 3)),
    }
    for kill in [e for e in regs.PARSE_EVENTS if e.startswith("KILL_")]:
        sources[f"FRAME_KILL {kill}"] = ("parse_events", 1 << (14 * 1 + regs.PARSE_EVENTS.index(kill)))

    # Events that are no interrupt source
    quiet = {
        "parse_events": (1 << 14 * 4) - 1 & ~sum(((1 << 7) - 1) << (7 + 14 * lane) for lane in range(4)),
        "track_events": (1 << 7 * 4) - 1 & ~sum(track_gap << (7 * lane) for lane in range(4)),
        "slice_events": (1 << slice_width * 4) - 1 & ~sum(insert_fail << (slice_width * s) for s in range(4)),
        "out_events": 0xF,
        "scrub_events": 0x1F & ~(1 << 1 | 1 << 3),
    }
    for name, bits in quiet.items():
        await pulse(dut, name, bits)
    await ClockCycles(dut.clk, 3)
    assert await raw_read(dut, status_addr) == 0, "a non-source event set IRQ_STATUS"
    dut._log.info("non-source events leave IRQ_STATUS clear")

    for label, (name, bits) in sources.items():
        source = label.split()[0]
        await pulse(dut, name, bits)
        await ClockCycles(dut.clk, 3)
        status = await raw_read(dut, status_addr)
        assert status == regs.IRQ[source], f"{label}: IRQ_STATUS 0x{status:x}"
        assert int(dut.irq.value) == 0, "irq without enable"
        await raw_write(dut, status_addr, regs.IRQ[source])
        assert await raw_read(dut, status_addr) == 0, f"{label}: not cleared"
        watchdog.kick()
        dut._log.info("source %s checked", label)

    # Enable gates irq
    await raw_write(dut, enable_addr, regs.IRQ["GAP"] | regs.IRQ["SWAP_DONE"])
    await pulse(dut, "scrub_events", 1 << regs.SCRUB_EVENTS.index("CORRECT"))
    await ClockCycles(dut.clk, 3)
    assert int(dut.irq.value) == 0, "irq from a disabled source"
    await pulse(dut, "track_events", track_gap)
    await ClockCycles(dut.clk, 3)
    assert int(dut.irq.value) == 1, "irq missing"
    assert await raw_read(dut, pending_addr) == regs.IRQ["GAP"]
    await raw_write(dut, status_addr, regs.IRQ["GAP"] | regs.IRQ["SCRUB_CORRECT"])
    await ClockCycles(dut.clk, 2)
    assert int(dut.irq.value) == 0, "irq stays high after clear"
    dut._log.info("enable and pending checked")

    # An event that meets its clear keeps the bit
    await pulse(dut, "track_events", track_gap)
    await ClockCycles(dut.clk, 3)
    await raw_write(dut, status_addr, regs.IRQ["GAP"], events={"track_events": track_gap})
    await ClockCycles(dut.clk, 3)
    assert await raw_read(dut, status_addr) == regs.IRQ["GAP"], "event lost against its clear"
    assert int(dut.irq.value) == 1
    await raw_write(dut, status_addr, 0xFF)
    assert await raw_read(dut, status_addr) == 0
    dut._log.info("event wins over clear")


@cocotb.test()
async def test_irq_in_reset(dut):
    """irq falls in the first cycle with rst_n low, stays low through the reset and comes back clear."""
    await start(dut)
    track_gap = 1 << regs.TRACK_EVENTS.index("GAP")
    await raw_write(dut, regs.BY_NAME["IRQ_ENABLE"].offset, regs.IRQ["GAP"])
    await pulse(dut, "track_events", track_gap)
    await ClockCycles(dut.clk, 3)
    await ReadOnly()
    assert int(dut.irq.value) == 1, "irq low with GAP raised and enabled"
    await RisingEdge(dut.clk)

    # Hold rst_n low for two edges
    dut.rst_n.value = 0
    for index in range(2):
        await ReadOnly()
        assert int(dut.irq.value) == 0, f"irq high in cycle {index} of the reset"
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    for _ in range(3):
        await ReadOnly()
        assert int(dut.irq.value) == 0, "irq high after the reset"
        await RisingEdge(dut.clk)
    assert await raw_read(dut, regs.BY_NAME["IRQ_STATUS"].offset) == 0, "IRQ_STATUS kept over the reset"
    dut._log.info("irq low in every cycle of the reset and clear after it")


@cocotb.test()
async def test_counters(dut):
    """Random event traffic is counted exactly, counters clear singly, all at once and against an event."""
    await start(dut)
    watchdog = Watchdog(dut)
    rng = random.Random(11)
    layout = {"parse_events": ("parse", 4, 14), "track_events": ("track", 4, 7),
              "slice_events": ("slice", 4, len(regs.SLICE_EVENTS)),
              "out_events": ("out", 1, 4), "scrub_events": ("scrub", 1, len(regs.SCRUB_EVENTS))}
    expected = {key: 0 for key in regs.all_counters()}

    for cycle in range(600):
        for name, (group, units, events) in layout.items():
            bits = rng.getrandbits(units * events) & rng.getrandbits(units * events)
            getattr(dut, name).value = bits
            for unit in range(units):
                for index in range(events):
                    if (bits >> (unit * events + index)) & 1:
                        expected[(group, unit, index)] += 1
        await RisingEdge(dut.clk)
    for name in layout:
        getattr(dut, name).value = 0
    await ClockCycles(dut.clk, 3)
    watchdog.kick()

    async def check_all(label):
        for key in regs.all_counters():
            value, resp = await raw_read_full(dut, regs.counter_address(*key))
            assert resp == 0
            assert value == expected[key], f"{label}: counter {key} = {value}, expected {expected[key]}"
        watchdog.kick()
        dut._log.info("%s: %d counters match", label, len(expected))

    await check_all("after traffic")

    # Clear single counters
    for key in rng.sample(sorted(expected), 12):
        assert await raw_write(dut, regs.counter_address(*key), rng.getrandbits(32)) == 0
        expected[key] = 0
    await check_all("after single clears")

    # Clear all
    assert await raw_write(dut, regs.BY_NAME["COUNTER_CLEAR"].offset, 0x1) == 0
    expected = {key: 0 for key in expected}
    await check_all("after clear all")
    value, resp = await raw_read_full(dut, regs.BY_NAME["COUNTER_CLEAR"].offset)
    assert value == 0 and resp == 0

    # An event that meets a clear counts after it
    record = 1 << regs.PARSE_EVENTS.index("RECORD")
    await pulse(dut, "parse_events", record)
    await pulse(dut, "parse_events", record)
    await ClockCycles(dut.clk, 3)
    address = regs.counter_address("parse", 0, "RECORD")
    assert await raw_read(dut, address) == 2
    await raw_write(dut, address, 0, events={"parse_events": record})
    await ClockCycles(dut.clk, 3)
    value = await raw_read(dut, address)
    assert value == 1, f"event against clear: {value}"
    await raw_write(dut, regs.BY_NAME["COUNTER_CLEAR"].offset, 1, events={"parse_events": record})
    await ClockCycles(dut.clk, 3)
    value = await raw_read(dut, address)
    assert value == 1, f"event against clear all: {value}"
    dut._log.info("events that meet a clear are counted after it")


@cocotb.test()
async def test_window(dut):
    """Every table command reaches its unit port once, and the window reports data, errors and refusals."""
    await start(dut, init_done=0)
    axil = master(dut)
    watchdog = Watchdog(dut)
    units = UnitResponder(dut)
    BankResponder(dut)
    rng = random.Random(5)
    shadow = int(dut.build_shadow.value)
    status_addr = regs.BY_NAME["TBL_STATUS"].offset

    # Commands before init are ignored
    status = await command(axil, watchdog, "LEG_STATE", regs.OP_READ, 1, 5, wait=False)
    await ClockCycles(dut.clk, 20)
    status, _ = await read(axil, status_addr)
    assert status == regs.TBL_BUSY | regs.TBL_IGNORED, f"before init: 0x{status:x}"
    assert not units.seen, "request sent before init"
    dut.init_done.value = 1
    await ClockCycles(dut.clk, 2)
    dut._log.info("window busy and deaf until init")

    cases = []
    for table, port_name in TABLE_PORT.items():
        ops = [regs.OP_READ, regs.OP_WRITE, regs.OP_INSERT, regs.OP_DELETE] if table == "SYMBOL" \
            else [regs.OP_WRITE, regs.OP_READ]
        for op in ops:
            for slice_index in (range(4) if port_name in ("lookup", "leg", "fanout") else [rng.randrange(4)]):
                if table == "SYMBOL":
                    addr = rng.choice([rng.randrange(4096), regs.SYMBOL_BY_ID | rng.randrange(4096)])
                else:
                    addr = rng.randrange(TABLE_SIZE[table])
                cases.append((table, op, slice_index, addr))

    for table, op, slice_index, addr in cases:
        if table in ("LIST1", "SCRUB_LIST1") and not shadow:
            continue
        if table == "SCRUB_BASKET" and not shadow:
            addr &= 0x3FF
        port_name = TABLE_PORT[table]
        port = PORT_NAMES.index(port_name + (str(slice_index) if port_name in ("lookup", "leg", "fanout") else ""))
        data = allowed(table, rng.getrandbits(192))
        units.seen.clear()
        status = await command(axil, watchdog, table, op, slice_index, addr, data)
        assert status == 0, f"{table} op {op}: status 0x{status:x}"
        assert len(units.seen) == 1, f"{table}: {len(units.seen)} requests"
        seen = units.seen[0]
        assert seen == (port, op, regs.TABLES[table], addr, data), f"{table}: request {seen}"
        result = await read_data(axil)
        if op == regs.OP_WRITE:
            assert result == data, f"{table}: write changed TBL_DATA"
        elif op == regs.OP_READ and (regs.TABLES[table], addr) in units.memory[port]:
            assert result == units.memory[port][(regs.TABLES[table], addr)], f"{table}: read data"
        else:
            expected = units._answer(port, op, regs.TABLES[table], addr, data)[1]
            assert result == expected, f"{table} op {op}: response not loaded"
        dut._log.info("%-12s op %d slice %d addr 0x%04x -> %s", table, op, slice_index, addr, PORT_NAMES[port])

    # Read back what was written
    for port in range(HOST_PORTS):
        for (table, addr), word in list(units.memory[port].items())[:1]:
            name = [t for t, code in regs.TABLES.items() if code == table][0]
            slice_index = port % 4 if port < 12 else 0
            await command(axil, watchdog, name, regs.OP_READ, slice_index, addr)
            assert await read_data(axil) == word, f"{name}: read back"
    dut._log.info("written words read back through the window")

    # Refused commands touch no unit
    refused = [(13, regs.OP_READ, 0), (15, regs.OP_WRITE, 0), ("LEG_CONFIG", regs.OP_INSERT, 0),
               ("LEG_STATE", regs.OP_WRITE, 2560),
               ("LIST0", regs.OP_READ, 6144), ("BASKET", regs.OP_WRITE, 1024), ("BASKET_INIT", regs.OP_WRITE, 1024),
               ("SCRUB_LIST0", regs.OP_WRITE, 40960), ("BASKET_INIT", regs.OP_READ, 1 << 15),
               ("BASKET_INIT", regs.OP_DELETE, 0), ("SCRUB_BASKET", regs.OP_READ, 2048),
               ("INDIRECT", regs.OP_WRITE, 256), ("CHANNEL", regs.OP_READ, 128), ("LEG_BASIS", regs.OP_WRITE, 2560),
               ("LEG_BASIS", regs.OP_INSERT, 0), ("LEG_BASIS", regs.OP_DELETE, 0)]
    if not shadow:
        refused += [("LIST1", regs.OP_WRITE, 0), ("SCRUB_LIST1", regs.OP_READ, 0), ("SCRUB_BASKET", regs.OP_READ, 1024)]
    await write(axil, regs.BY_NAME["IRQ_STATUS"].offset, 0x3F)
    for table, op, addr in refused:
        units.seen.clear()
        status = await command(axil, watchdog, table, op, 0, addr)
        assert status == regs.TBL_ERROR, f"{table} op {op} addr {addr}: status 0x{status:x}"
        assert not units.seen, f"{table}: refused command reached a unit"
    value, _ = await read(axil, regs.BY_NAME["IRQ_STATUS"].offset)
    assert value == regs.IRQ["TABLE_DONE"], "TABLE_DONE not set"
    dut._log.info("%d refused commands checked", len(refused))

    # Symbol addresses with bits 14:12 set are not past the end, so they reach the lookup unit
    for op, addr in ((regs.OP_READ, 0x1000), (regs.OP_WRITE, 0x7ABC)):
        units.seen.clear()
        status = await command(axil, watchdog, "SYMBOL", op, 0, addr)
        assert status == 0, f"SYMBOL op {op} addr 0x{addr:x}: status 0x{status:x}"
        expected = [(PORT_NAMES.index("lookup0"), op, regs.TABLES["SYMBOL"], addr)]
        assert [entry[:4] for entry in units.seen] == expected, units.seen
    dut._log.info("symbol commands with address bits 14:12 set passed to the lookup unit")

    # Unit error is reported and cleared by the next command
    units.force_error.add(HOST_PORTS - 1)
    status = await command(axil, watchdog, "CHANNEL", regs.OP_WRITE, 0, 3, rng.getrandbits(82))
    assert status == regs.TBL_ERROR, f"unit error: 0x{status:x}"
    units.force_error.clear()
    status = await command(axil, watchdog, "CHANNEL", regs.OP_READ, 0, 3)
    assert status == 0

    # A slow unit: commands and data writes while busy are ignored
    port = PORT_NAMES.index("resolver")
    units.ready_delay[port] = 30
    units.latency[port] = 40
    data = rng.getrandbits(192)
    await command(axil, watchdog, "BASKET", regs.OP_WRITE, 0, 17, data, wait=False)
    status, _ = await read(axil, status_addr)
    assert status == regs.TBL_BUSY
    units.seen.clear()
    await write(axil, regs.BY_NAME["TBL_CMD"].offset, regs.command_word("BASKET", regs.OP_READ, 0, 3))
    await write(axil, regs.BY_NAME["TBL_DATA0"].offset, 0xDEADBEEF)
    status, _ = await read(axil, status_addr)
    assert status == regs.TBL_BUSY | regs.TBL_IGNORED, f"ignored: 0x{status:x}"
    for _ in range(200):
        status, _ = await read(axil, status_addr)
        if not status & regs.TBL_BUSY:
            break
    assert status == regs.TBL_IGNORED, f"after slow command: 0x{status:x}"
    assert len(units.seen) == 1 and units.seen[0][4] == data, "ignored write reached the request"
    assert await read_data(axil) == data
    value, _ = await read(axil, regs.BY_NAME["TBL_CMD"].offset)
    assert value == regs.command_word("BASKET", regs.OP_WRITE, 0, 17), "ignored command changed TBL_CMD"
    units.ready_delay[port] = 0
    units.latency[port] = 2
    watchdog.kick()
    dut._log.info("busy window ignores commands and data")

    # A unit that never answers times out
    port = PORT_NAMES.index("scrub")
    units.mute.add(port)
    status = await command(axil, watchdog, "SCRUB_LIST0", regs.OP_READ, 0, 99)
    assert status == regs.TBL_ERROR | regs.TBL_TIMEOUT, f"timeout: 0x{status:x}"
    assert int(dut.host_req_valid.value) == 0, "request left standing"
    units.mute.clear()
    status = await command(axil, watchdog, "SCRUB_LIST0", regs.OP_READ, 0, 99)
    assert status == 0, "window not usable after a timeout"
    dut._log.info("timeout checked")


@cocotb.test()
async def test_timeout_done(dut):
    """A command that times out ends like any other: TABLE_DONE is raised and irq follows its enable."""
    await start(dut)
    axil = master(dut)
    watchdog = Watchdog(dut)
    units = UnitResponder(dut)
    units.mute.add(PORT_NAMES.index("tracker"))
    dut.bg_rsp_valid.value = 0
    dut.bg_rsp_bits.value = 0
    status_addr = regs.BY_NAME["IRQ_STATUS"].offset
    await write(axil, regs.BY_NAME["IRQ_ENABLE"].offset, regs.IRQ["TABLE_DONE"])

    # Time out on a silent unit and on a bank that takes the read and never answers
    cases = [("unit", "INDIRECT", 0, 0), ("bank", "BASKET_INIT", regs.basket_row_addr(9, 2), 1)]
    for label, table, addr, bank_ready in cases:
        dut.bg_req_ready.value = bank_ready
        await write(axil, status_addr, 0x3F)
        assert await read(axil, status_addr) == (0, AxiResp.OKAY)
        status = await command(axil, watchdog, table, regs.OP_READ, 0, addr)
        assert status == regs.TBL_ERROR | regs.TBL_TIMEOUT, f"{label}: TBL_STATUS 0x{status:x}"
        value, _ = await read(axil, status_addr)
        assert value == regs.IRQ["TABLE_DONE"], f"{label}: IRQ_STATUS 0x{value:x} after the timeout"
        assert int(dut.irq.value) == 1, f"{label}: irq low after the timeout"
        dut._log.info("%s: timeout ends the command with TABLE_DONE", label)

    await write(axil, status_addr, 0x3F)
    await ClockCycles(dut.clk, 2)
    assert int(dut.irq.value) == 0, "irq stays high after clear"


@cocotb.test()
async def test_timeout_limit(dut):
    """A unit or bank that answers late but inside 8,192 cycles completes; past that the request is withdrawn."""
    await start(dut)
    axil = master(dut)
    watchdog = Watchdog(dut)
    units = UnitResponder(dut)
    bank = BankResponder(dut)
    port = PORT_NAMES.index("lookup1")
    standing = [0]

    async def count_standing():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if (int(dut.host_req_valid.value) >> port) & 1:
                standing[0] += 1

    cocotb.start_soon(count_standing())

    # Answer a symbol read well past the old limit
    units.latency[port] = 8000
    await read_unwritten(axil, watchdog, "SYMBOL", 1, 321, port, "late symbol answer")
    dut._log.info("symbol read answered after 8,000 cycles completes")

    # Hold the request untaken and count the cycles it stands
    units.mute.add(port)
    standing[0] = 0
    status = await command(axil, watchdog, "SYMBOL", regs.OP_READ, 1, 322)
    assert status == regs.TBL_ERROR | regs.TBL_TIMEOUT, f"untaken request: TBL_STATUS 0x{status:x}"
    assert standing[0] == TABLE_TIMEOUT_CYCLES, f"request stood {standing[0]} cycles"
    dut._log.info("untaken request withdrawn after %d cycles", standing[0])

    # Answer past the limit, then check the stray answer spoils nothing
    units.mute.clear()
    units.latency[port] = 8400
    status = await command(axil, watchdog, "SYMBOL", regs.OP_READ, 1, 323)
    assert status == regs.TBL_ERROR | regs.TBL_TIMEOUT, f"answer after the limit: TBL_STATUS 0x{status:x}"
    await ClockCycles(dut.clk, 600)
    units.latency[port] = 2
    await read_unwritten(axil, watchdog, "SYMBOL", 1, 324, port, "after a stray answer")
    dut._log.info("answer after the limit times out and is dropped")

    # Answer a basket row read late at the background port
    bank.latency = 8000
    row = {name: index + 1 for index, (name, _) in enumerate(BG_RSP_FIELDS)}
    bank.rows[(5, 3)] = pack(row, BG_RSP_FIELDS)
    status = await command(axil, watchdog, "BASKET_INIT", regs.OP_READ, 0, regs.basket_row_addr(3 * 8 + 5))
    assert status == 0, f"late basket row answer: TBL_STATUS 0x{status:x}"
    value = await read_data(axil)
    expected = row["bid_sum"] | row["bid_carry"] << 80
    assert value == expected, f"late basket row answer: 0x{value:x} expected 0x{expected:x}"
    dut._log.info("basket row read answered after 8,000 cycles completes")


@cocotb.test()
async def test_basket_rows(dut):
    """Basket init goes to bank basket mod 8, reads return the four views of the row."""
    await start(dut)
    axil = master(dut)
    watchdog = Watchdog(dut)
    UnitResponder(dut)
    bank = BankResponder(dut)
    bank.answer_init = True
    rng = random.Random(3)

    for basket in rng.sample(range(1024), 12):
        cash = rng.getrandbits(64)
        bad = rng.getrandbits(16)
        rebuilding = rng.getrandbits(1)
        word = cash | bad << 64 | rebuilding << 80
        bank.seen.clear()
        status = await command(axil, watchdog, "BASKET_INIT", regs.OP_WRITE, 0, regs.basket_row_addr(basket), word)
        assert status == 0, f"init {basket}: 0x{status:x}"
        assert len(bank.seen) == 1
        seen_bank, req = bank.seen[0]
        assert seen_bank == basket % 8 and req["row"] == basket // 8, f"init {basket}: bank {seen_bank} {req}"
        assert req["op"] == BG_INIT and req["cash"] == cash and req["bad_critical"] == bad
        assert req["rebuilding"] == rebuilding
        assert await read_data(axil) == word, "init changed TBL_DATA"

        row = {name: rng.getrandbits(width) for name, width in BG_RSP_FIELDS}
        row["rate_bid"] = row["rate_ask"] = RATE_ONE
        bank.rows[(basket % 8, basket // 8, 0)] = pack(row, BG_RSP_FIELDS)
        for view, expected in enumerate(views_of(row)):
            bank.seen.clear()
            status = await command(axil, watchdog, "BASKET_INIT", regs.OP_READ, 0, regs.basket_row_addr(basket, view))
            assert status == 0
            assert bank.seen[0][1]["op"] == BG_READ and bank.seen[0][0] == basket % 8
            assert bank.seen[0][1]["group"] == 0, f"basket {basket} view {view}: read of group {bank.seen[0][1]}"
            value = await read_data(axil)
            assert value == expected, f"basket {basket} view {view}: 0x{value:x} expected 0x{expected:x}"
        dut._log.info("basket %d: init and four views of group 0 checked", basket)


@cocotb.test()
async def test_reset_edges(dut):
    """No transfer during reset, an access in the first cycle after it, and a reset in mid-transaction."""
    Clock(dut.clk, 10, unit="ns").start()
    quiet_sideband(dut)
    Watchdog(dut)
    HostPortChecker(dut, fatal=True).start()
    gap_hold = regs.BY_NAME["GAP_HOLD"].offset

    # Requests held through reset are not taken
    dut.s_axil_awaddr.value = gap_hold
    dut.s_axil_wdata.value = 0x1234
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wvalid.value = 1
    dut.s_axil_bready.value = 1
    dut.s_axil_araddr.value = gap_hold
    dut.s_axil_arvalid.value = 0
    dut.s_axil_rready.value = 1
    dut.s_axil_awprot.value = 0
    dut.s_axil_arprot.value = 0
    for _ in range(6):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.s_axil_awready.value) == 0 and int(dut.s_axil_wready.value) == 0, "write taken in reset"
        assert int(dut.s_axil_arready.value) == 0
    dut._log.info("no handshake while rst_n is low")

    # The held write waits out the first cycle after reset and is taken in the second
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await ReadOnly()
    assert int(dut.s_axil_awready.value) == 0, "write taken in the first cycle after reset"
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.s_axil_awready.value) == 1 and int(dut.s_axil_wready.value) == 1, \
        "write not taken in the second cycle after reset"
    await RisingEdge(dut.clk)
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk)
    assert await raw_read(dut, gap_hold) == 0x1234, "write of the first cycle lost"
    dut._log.info("access offered in the first cycle after reset completes")

    # Reset in mid-read, then a read offered in the first cycle after it
    await raw_write(dut, gap_hold, 0x55)
    dut.s_axil_araddr.value = gap_hold
    dut.s_axil_arvalid.value = 1
    dut.s_axil_rready.value = 0
    await RisingEdge(dut.clk)
    dut.s_axil_arvalid.value = 0
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.s_axil_rvalid.value) == 0, "read answered across reset"
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.s_axil_rready.value = 1
    dut.s_axil_arvalid.value = 1
    await ReadOnly()
    assert int(dut.s_axil_arready.value) == 0, "read taken in the first cycle after reset"
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.s_axil_arready.value) == 1, "read not taken in the second cycle after reset"
    await RisingEdge(dut.clk)
    dut.s_axil_arvalid.value = 0
    for _ in range(3):
        await ReadOnly()
        if int(dut.s_axil_rvalid.value):
            break
        await RisingEdge(dut.clk)
    assert int(dut.s_axil_rvalid.value) == 1
    assert int(dut.s_axil_rdata.value) == regs.BY_NAME["GAP_HOLD"].reset, "register not back at reset value"
    await RisingEdge(dut.clk)
    dut._log.info("reset in mid-read drops the read, registers return to reset values")

    # Reset with a table command in flight
    dut.init_done.value = 1
    units = UnitResponder(dut)
    units.latency[PORT_NAMES.index("tracker")] = 30
    await raw_write(dut, regs.BY_NAME["TBL_CMD"].offset, regs.command_word("INDIRECT", regs.OP_READ, 0, 9))
    await ClockCycles(dut.clk, 5)
    dut.rst_n.value = 0
    dut.init_done.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 40)
    assert await raw_read(dut, regs.BY_NAME["TBL_STATUS"].offset) == regs.TBL_BUSY, "window state kept over reset"
    assert await raw_read(dut, regs.BY_NAME["TBL_DATA0"].offset) == 0, "late answer written after reset"
    dut._log.info("reset aborts the table command")


@cocotb.test()
async def test_scrub_status(dut):
    """SCRUB_STATUS shows the scrubber's basket, open pass and swap, and ignores writes."""
    await start(dut)
    axil = master(dut)
    Watchdog(dut)
    rng = random.Random(13)
    address = regs.BY_NAME["SCRUB_STATUS"].offset
    for _ in range(20):
        fields = {"basket": rng.getrandbits(10), "pass_open": rng.getrandbits(1), "swapping": rng.getrandbits(1)}
        dut.scrub_status.value = pack(fields, SCRUB_STATUS_FIELDS)
        assert await write(axil, address, 0xFFFFFFFF) == AxiResp.OKAY
        value, resp = await read(axil, address)
        expected = fields["basket"] | fields["pass_open"] << 16 | fields["swapping"] << 17
        assert resp == AxiResp.OKAY and value == expected, f"SCRUB_STATUS 0x{value:x}, expected 0x{expected:x}"
    dut._log.info("SCRUB_STATUS follows the scrubber")


@cocotb.test()
async def test_table_note(dut):
    """Every started table command is announced once with its word, and busy covers it to its end."""
    await start(dut)
    axil = master(dut)
    watchdog = Watchdog(dut)
    units = UnitResponder(dut)
    bank = BankResponder(dut)
    bank.answer_init = True
    rng = random.Random(17)
    shadow = int(dut.build_shadow.value)
    notes = []
    busy_trace = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            busy_trace.append(int(dut.note_busy.value))
            if int(dut.note_valid.value):
                notes.append((unpack(int(dut.note_cmd.value), HOST_REQ_FIELDS), int(dut.note_busy.value)))

    cocotb.start_soon(watch())
    started = [("LEG_CONFIG", regs.OP_WRITE, 2, 100), ("LEG_STATE", regs.OP_READ, 1, 7),
               ("LIST0", regs.OP_WRITE, 3, 4000), ("SYMBOL", regs.OP_INSERT, 0, 0),
               ("SYMBOL", regs.OP_DELETE, 1, 0), ("BASKET_INIT", regs.OP_WRITE, 0, 517),
               ("BASKET_INIT", regs.OP_READ, 0, regs.basket_row_addr(9, 3)), ("SCRUB_LIST0", regs.OP_WRITE, 0, 31000),
               ("SCRUB_BASKET", regs.OP_WRITE, 0, 12), ("INDIRECT", regs.OP_WRITE, 0, 200)]
    if shadow:
        started.append(("LIST1", regs.OP_WRITE, 0, 10))
    started.append(("SYMBOL", regs.OP_WRITE, 0, 0x1000))
    refused = [("LEG_CONFIG", regs.OP_WRITE, 0, 2560), ("BASKET", regs.OP_INSERT, 0, 0)]
    if not shadow:
        refused.append(("SCRUB_LIST1", regs.OP_WRITE, 0, 0))
    for table, op, slice_index, addr in started + refused:
        word = allowed(table, rng.getrandbits(192))
        before = len(notes)
        status = await command(axil, watchdog, table, op, slice_index, addr, word)
        await ClockCycles(dut.clk, 2)
        if (table, op, slice_index, addr) in refused:
            assert status & regs.TBL_ERROR, f"{table} op {op} at {addr} was not refused"
            assert len(notes) == before, f"refused {table} command was announced"
            continue
        assert status & regs.TBL_ERROR == 0, f"{table} op {op}: 0x{status:x}"
        assert len(notes) == before + 1, f"{table} op {op}: {len(notes) - before} notes"
        note, busy = notes[-1]
        assert busy, f"{table}: busy low when the command was announced"
        assert note == {"flip": 0, "op": op, "table_sel": regs.TABLES[table], "addr": addr, "wdata": word}, \
            f"{table}: {note}"
        assert busy_trace[-1] == 0, f"{table}: busy still high after the command ended"
        dut._log.info("%s op %d announced with its word", table, op)

    # A command written while one runs is ignored and not announced
    units.latency[PORT_NAMES.index("tracker")] = 60
    before = len(notes)
    await command(axil, watchdog, "INDIRECT", regs.OP_READ, 0, 3, wait=False)
    await command(axil, watchdog, "LEG_CONFIG", regs.OP_WRITE, 0, 3, wait=False)
    await ClockCycles(dut.clk, 120)
    assert len(notes) == before + 1 and notes[-1][0]["table_sel"] == regs.TABLES["INDIRECT"]
    dut._log.info("an ignored command is not announced")


@cocotb.test()
async def test_table_hold(dut):
    """A command held for a scrub check stays busy and reaches no table until the hold drops, then completes."""
    await start(dut)
    axil = master(dut)
    watchdog = Watchdog(dut)
    units = UnitResponder(dut)
    bank = BankResponder(dut)
    bank.answer_init = True
    rng = random.Random(29)
    status_address = regs.BY_NAME["TBL_STATUS"].offset
    trace = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            trace.append((int(dut.note_hold.value), int(dut.note_busy.value),
                          int(dut.host_req_valid.value) != 0 or int(dut.bg_req_valid.value) != 0,
                          int(dut.note_valid.value)))

    cocotb.start_soon(watch())
    held_cycles = 150
    cases = [("LEG_CONFIG", regs.OP_WRITE, 1, 40), ("SYMBOL", regs.OP_INSERT, 2, 0), ("SCRUB_BASKET", regs.OP_WRITE, 0, 12),
             ("INDIRECT", regs.OP_WRITE, 0, 9), ("BASKET_INIT", regs.OP_WRITE, 0, 300)]
    for table, op, slice_index, addr in cases:
        word = rng.getrandbits(81 if table == "BASKET_INIT" else 192)
        unit_takes, bank_takes = len(units.seen), len(bank.seen)

        # Raise the hold before the command is announced, as the scrubber does for a check in flight
        dut.note_hold.value = 1
        await command(axil, watchdog, table, op, slice_index, addr, word, wait=False)
        start_index = len(trace)
        await ClockCycles(dut.clk, held_cycles)
        status, _ = await read(axil, status_address)
        assert status & regs.TBL_BUSY, f"{table}: BUSY clear while the command is held"
        assert len(units.seen) == unit_takes and len(bank.seen) == bank_takes, f"{table}: reached its table while held"
        assert not any(sample[2] for sample in trace[start_index:]), f"{table}: offered to its table while held"

        # Drop the hold, then the command is offered in the next cycle and ends as usual
        await FallingEdge(dut.clk)
        dut.note_hold.value = 0
        release_index = len(trace)
        for _ in range(6000):
            status, _ = await read(axil, status_address)
            if not status & regs.TBL_BUSY:
                break
        watchdog.kick()
        assert status & (regs.TBL_ERROR | regs.TBL_TIMEOUT) == 0, f"{table}: status 0x{status:x} after the hold"
        assert trace[release_index][2], f"{table}: not offered in the cycle the hold dropped"
        if table == "BASKET_INIT":
            assert len(bank.seen) == bank_takes + 1, f"{table}: {len(bank.seen) - bank_takes} bank requests"
            assert bank.seen[-1][1]["cash"] == word & ((1 << 64) - 1), f"{table}: wrong cash after the hold"
        else:
            assert len(units.seen) == unit_takes + 1, f"{table}: {len(units.seen) - unit_takes} unit requests"
            assert units.seen[-1][1:] == (op, regs.TABLES[table], addr, word), f"{table}: wrong request after the hold"
        dut._log.info("%s op %d held %d cycles, then sent and completed", table, op, held_cycles)

    # Without the hold a command is sent two cycles after its announcement, once the verdict has been registered
    unit_takes = len(units.seen)
    start_index = len(trace)
    status = await command(axil, watchdog, "LEG_CONFIG", regs.OP_READ, 0, 40)
    assert status & (regs.TBL_ERROR | regs.TBL_TIMEOUT) == 0 and len(units.seen) == unit_takes + 1
    window = trace[start_index:]
    assert not any(sample[0] for sample in window)
    announced = [index for index, sample in enumerate(window) if sample[3]]
    offered = [index for index, sample in enumerate(window) if sample[2]]
    assert len(announced) == 1 and offered, f"announced at {announced}, offered at {offered}"
    assert offered[0] - announced[0] == 2, f"offered {offered[0] - announced[0]} cycles after the announcement"
    dut._log.info("a command without the hold was sent two cycles after its announcement")

    # A hold past the time limit ends the command with TIMEOUT, and the table is never reached
    unit_takes = len(units.seen)
    dut.note_hold.value = 1
    await command(axil, watchdog, "INDIRECT", regs.OP_WRITE, 0, 10, rng.getrandbits(192), wait=False)
    await ClockCycles(dut.clk, TABLE_TIMEOUT_CYCLES + 20)
    watchdog.kick()
    status, _ = await read(axil, status_address)
    assert status & regs.TBL_TIMEOUT and status & regs.TBL_ERROR and not status & regs.TBL_BUSY, \
        f"held command status 0x{status:x} after the time limit"
    assert len(units.seen) == unit_takes, "a command held past the time limit reached its table"
    dut.note_hold.value = 0
    await ClockCycles(dut.clk, 20)
    assert len(units.seen) == unit_takes, "a command withdrawn at the time limit was sent later"
    dut._log.info("a command held past the time limit ended with TIMEOUT, unsent")


# Memory protection
UNIT_MEMORIES = {"lookup": ["SYMBOL"], "leg": ["LEG_STATE", "LEG_CONFIG", "LEG_BASIS"], "fanout": ["LIST"],
                 "scrub": ["SCRUB_LIST", "SCRUB_BASKET"]}
STICKY_MEMORIES = {"LIST", "LEG_STATE", "LEG_CONFIG", "LEG_BASIS"}
# A basis report of a bad basis that a basis write found on a leg without a price is marked count-only. That error is
# counted and logged, with SET 0 like every leg memory, but sets no status. The report lists give it in place of
# the weight set.
NO_PRICE = "no price"


def unit_kind(unit):
    return "scrub" if unit == EU_SCRUB else ["lookup", "leg", "fanout"][unit // 4]


def unit_slice(unit):
    return 0 if unit == EU_SCRUB else unit % 4


def report_bits(reports):
    """Pack (unit, index, memory, uncorrectable, set, addr) reports into the harness port."""
    bits = 0
    for unit, index, memory, uncorrectable, weight_set, addr in reports:
        no_price = weight_set == NO_PRICE
        fields = {"valid": 1, "count_only": int(no_price), "uncorrectable": int(uncorrectable),
                  "mem": regs.ECC_MEMORY[memory], "set": 0 if no_price else weight_set, "slice": 0, "addr": addr}
        bits |= pack(fields, ECC_REPORT_FIELDS) << ((unit * ECC_REPORTS + index) * ECC_REPORT_W)
    return bits


class EccModel:
    """Counters, logs and sticky status of the register block, from the Memory protection section."""

    def __init__(self):
        self.counts = {(memory, event): 0 for memory in regs.ECC_MEMORIES for event in regs.ECC_EVENTS}
        self.corrected_log = 0
        self.uncorrectable_log = 0
        self.sticky = False
        self.irq = 0

    @staticmethod
    def pick(found):
        """The error a log takes among those of one cycle: lowest memory code, then lowest slice."""
        return min(found, key=lambda item: (regs.ECC_MEMORY[item[0]], item[1]))

    def cycle(self, reports, clear_status=False):
        if clear_status and self.sticky:
            self.sticky = False
            self.uncorrectable_log &= ~(1 << 31)
        corrected = []
        uncorrectable = []
        for unit, _, memory, bad, weight_set, addr in reports:
            self.counts[(memory, "UNCORRECTABLE" if bad else "CORRECTED")] += 1
            no_price = memory == "LEG_BASIS" and weight_set == NO_PRICE
            entry = (memory, unit_slice(unit), 0 if memory == "LEG_BASIS" else weight_set, addr)
            (uncorrectable if bad else corrected).append(entry)
            if bad and memory in STICKY_MEMORIES and not no_price:
                self.sticky = True
        if corrected:
            self.corrected_log = regs_log(*self.pick(corrected))
            self.irq |= regs.IRQ["ECC_CORRECTED"]
        if uncorrectable:
            self.irq |= regs.IRQ["ECC_UNCORRECTABLE"]
            if not self.uncorrectable_log >> 31:
                self.uncorrectable_log = regs_log(*self.pick(uncorrectable))


def regs_log(memory, slice_index, weight_set, addr):
    return 1 << 31 | regs.ECC_MEMORY[memory] << 20 | weight_set << 18 | slice_index << 16 | addr


def random_report(rng, unit, index, uncorrectable=None):
    memory = rng.choice(UNIT_MEMORIES[unit_kind(unit)])
    bad = rng.random() < 0.3 if uncorrectable is None else uncorrectable
    weight_set = rng.getrandbits(1) if memory in ("LIST", "SCRUB_LIST", "SCRUB_BASKET") else 0
    if memory == "LEG_BASIS" and bad and rng.getrandbits(1):
        weight_set = NO_PRICE
    return (unit, index, memory, bad, weight_set, rng.getrandbits(16))


async def drive_reports(dut, reports):
    """Show the reports for one cycle."""
    await FallingEdge(dut.clk)
    dut.ecc_report_bits.value = report_bits(reports)
    await FallingEdge(dut.clk)
    dut.ecc_report_bits.value = 0


class EccWatch:
    """Per-cycle inhibit and rebuild_all flags."""

    def __init__(self, dut):
        self.dut = dut
        self.inhibit = []
        self.rebuild = []
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            self.inhibit.append(int(self.dut.ecc_inhibit.value))
            self.rebuild.append(int(self.dut.ecc_rebuild_all.value))

    def pulses(self):
        return [cycle for cycle, flag in enumerate(self.rebuild) if flag]

    async def inhibit_delay(self, reports, label):
        """Show one cycle of reports and check that the inhibit rises within three cycles of them."""
        start_index = len(self.inhibit)
        await drive_reports(self.dut, reports)
        await ClockCycles(self.dut.clk, 3)
        after = self.inhibit[start_index:]
        delay = after.index(1) if 1 in after else None
        assert delay is not None and delay <= 3, f"{label}: inhibit after {delay} cycles"
        return delay


async def check_ecc_counters(dut, model, label):
    for memory in regs.ECC_MEMORIES:
        for event in regs.ECC_EVENTS:
            address = regs.counter_address("ecc", regs.ECC_MEMORY[memory], event)
            value, resp = await raw_read_full(dut, address)
            expected = model.counts[(memory, event)] & 0xFFFFFFFF
            assert resp == 0 and value == expected, f"{label}: {memory} {event} = {value}, expected {expected}"


@cocotb.test()
async def test_ecc_reports(dut):
    """Reports of every unit are counted per memory, several a cycle, and logged by memory and slice order."""
    await start(dut)
    watchdog = Watchdog(dut)
    rng = random.Random(31)
    model = EccModel()

    # Random traffic from every unit
    for cycle in range(400):
        reports = []
        for unit in range(ECC_UNITS):
            for index in range(ECC_REPORTS):
                if rng.random() < 0.08:
                    reports.append(random_report(rng, unit, index))
        await FallingEdge(dut.clk)
        dut.ecc_report_bits.value = report_bits(reports)
        model.cycle(reports)
    await FallingEdge(dut.clk)
    dut.ecc_report_bits.value = 0
    await ClockCycles(dut.clk, 4)
    watchdog.kick()
    await check_ecc_counters(dut, model, "random reports")
    corrected = await raw_read(dut, regs.BY_NAME["ECC_CORR_LOG"].offset)
    assert corrected == model.corrected_log, f"corrected log 0x{corrected:08x}, expected 0x{model.corrected_log:08x}"
    uncorrectable = await raw_read(dut, regs.BY_NAME["ECC_UNCORR_LOG"].offset)
    assert uncorrectable == model.uncorrectable_log, \
        f"uncorrectable log 0x{uncorrectable:08x}, expected 0x{model.uncorrectable_log:08x}"
    status = await raw_read(dut, regs.BY_NAME["IRQ_STATUS"].offset)
    assert status == model.irq, f"IRQ_STATUS 0x{status:x}, expected 0x{model.irq:x}"
    status = await raw_read(dut, regs.BY_NAME["ECC_STATUS"].offset)
    assert status == int(model.sticky) == int(dut.ecc_inhibit.value), f"ECC_STATUS {status}, expected {model.sticky}"
    dut._log.info("400 cycles of random reports counted and logged, last corrected %s",
                  regs.ecc_log_fields(corrected))

    # Every report of every fan-out engine in one cycle lands in one counter
    reports = [(EU_FANOUT + s, index, "LIST", False, s & 1, 100 + 4 * s + index) for s in range(4)
               for index in range(ECC_REPORTS)]
    await drive_reports(dut, reports)
    model.cycle(reports)
    await ClockCycles(dut.clk, 4)
    await check_ecc_counters(dut, model, "16 list reports in one cycle")
    expected = regs_log("LIST", 0, 0, 100)
    assert await raw_read(dut, regs.BY_NAME["ECC_CORR_LOG"].offset) == expected, "list reports: slice 0 not logged"
    dut._log.info("16 reports of one cycle counted in one counter")

    # Priority among the errors of one cycle: memory code first, then slice
    cases = [
        [(EU_SCRUB, 0, "SCRUB_BASKET", False, 1, 7), (EU_FANOUT + 2, 3, "LIST", False, 1, 20),
         (EU_FANOUT + 1, 1, "LIST", False, 0, 21), (EU_LEG + 0, 0, "LEG_STATE", False, 0, 22)],
        [(EU_LOOKUP + 3, 0, "SYMBOL", False, 0, 30), (EU_LEG + 2, 2, "LEG_CONFIG", False, 0, 31),
         (EU_LEG + 1, 3, "LEG_CONFIG", False, 0, 32), (EU_SCRUB, 1, "SCRUB_LIST", False, 1, 33)],
        [(EU_SCRUB, 3, "SCRUB_LIST", False, 0, 40), (EU_LOOKUP + 2, 1, "SYMBOL", False, 0, 41),
         (EU_LOOKUP + 1, 2, "SYMBOL", False, 0, 42)],
    ]
    for reports in cases:
        await drive_reports(dut, reports)
        model.cycle(reports)
        await ClockCycles(dut.clk, 4)
        value = await raw_read(dut, regs.BY_NAME["ECC_CORR_LOG"].offset)
        assert value == model.corrected_log, f"picked {regs.ecc_log_fields(value)}, expected " \
            f"{regs.ecc_log_fields(model.corrected_log)}"
        dut._log.info("corrected log took %s", regs.ecc_log_fields(value))
    await check_ecc_counters(dut, model, "priority cases")

    # Counter clears, singly and all, against a report of the same cycle
    address = regs.counter_address("ecc", regs.ECC_MEMORY["LEG_CONFIG"], "CORRECTED")
    report = report_bits([(EU_LEG + 3, 2, "LEG_CONFIG", False, 0, 9), (EU_LEG + 0, 1, "LEG_CONFIG", False, 0, 8)])
    await raw_write(dut, address, 0, events={"ecc_report_bits": report})
    await ClockCycles(dut.clk, 4)
    value = await raw_read(dut, address)
    assert value == 2, f"reports against a single clear: {value}"
    await raw_write(dut, regs.BY_NAME["COUNTER_CLEAR"].offset, 1, events={"ecc_report_bits": report})
    await ClockCycles(dut.clk, 4)
    model.counts = {key: 0 for key in model.counts}
    model.counts[("LEG_CONFIG", "CORRECTED")] = 2
    await check_ecc_counters(dut, model, "reports against clear all")
    dut._log.info("reports that meet a clear are counted after it")

    # An ECC source that meets its clear keeps its bit
    status_addr = regs.BY_NAME["IRQ_STATUS"].offset
    report = report_bits([(EU_SCRUB, 0, "SCRUB_LIST", False, 0, 1)])
    await raw_write(dut, status_addr, 0xFF, events={"ecc_report_bits": report})
    await ClockCycles(dut.clk, 4)
    assert await raw_read(dut, status_addr) == regs.IRQ["ECC_CORRECTED"], "ECC_CORRECTED lost against its clear"
    await raw_write(dut, regs.BY_NAME["IRQ_ENABLE"].offset, regs.IRQ["ECC_CORRECTED"] | regs.IRQ["ECC_UNCORRECTABLE"])
    await ClockCycles(dut.clk, 2)
    assert int(dut.irq.value) == 1, "irq low with ECC_CORRECTED enabled"
    await raw_write(dut, status_addr, 0xFF)
    await raw_write(dut, regs.BY_NAME["ECC_STATUS"].offset, regs.ECC_STATUS_UNCORRECTABLE)
    await drive_reports(dut, [(EU_LOOKUP + 1, 0, "SYMBOL", True, 0, 5)])
    await ClockCycles(dut.clk, 4)
    assert await raw_read(dut, status_addr) == regs.IRQ["ECC_UNCORRECTABLE"]
    assert int(dut.irq.value) == 1 and int(dut.ecc_inhibit.value) == 0, "symbol error raised the inhibit"
    dut._log.info("ECC interrupt sources checked")


@cocotb.test()
async def test_ecc_status(dut):
    """Sticky status from list and leg errors only, inhibit, clear with rebuild pulse, and a clear meeting an error."""
    await start(dut)
    Watchdog(dut)
    status_addr = regs.BY_NAME["ECC_STATUS"].offset
    log_addr = regs.BY_NAME["ECC_UNCORR_LOG"].offset
    watch = EccWatch(dut)

    # Scrubber and symbol errors are logged but set no status
    await drive_reports(dut, [(EU_SCRUB, 2, "SCRUB_BASKET", True, 1, 77), (EU_LOOKUP + 2, 0, "SYMBOL", True, 0, 78)])
    await ClockCycles(dut.clk, 4)
    assert await raw_read(dut, status_addr) == 0 and not any(watch.inhibit), "status set by a symbol or scrub error"
    first = regs_log("SYMBOL", 2, 0, 78)
    assert await raw_read(dut, log_addr) == first, "first uncorrectable error not logged"
    assert await raw_write(dut, status_addr, 1) == 0
    await ClockCycles(dut.clk, 3)
    assert await raw_read(dut, log_addr) == first & 0x7FFFFFFF, "a write of 1 while clear kept the log's VALID"
    assert await raw_read(dut, status_addr) == 0 and not any(watch.rebuild), \
        "a write of 1 while clear rebuilt the baskets"
    await drive_reports(dut, [(EU_LOOKUP + 2, 0, "SYMBOL", True, 0, 78)])
    await ClockCycles(dut.clk, 4)
    assert await raw_read(dut, log_addr) == first, "first uncorrectable error not logged after the clear"
    dut._log.info("symbol and scrubber errors set no status, a write while clear only clears the log's VALID")

    # Each sticky memory sets the status and holds the inhibit within three cycles of its report
    for memory, unit in (("LEG_CONFIG", EU_LEG + 3), ("LEG_STATE", EU_LEG + 1), ("LIST", EU_FANOUT + 2),
                         ("LEG_BASIS", EU_LEG + 2)):
        delay = await watch.inhibit_delay([(unit, 1, memory, True, 0, 300)], memory)
        assert await raw_read(dut, status_addr) == regs.ECC_STATUS_UNCORRECTABLE
        assert await raw_read(dut, log_addr) == first, f"{memory}: log not kept at the first error"

        # Clear: the bit, the inhibit and the log's VALID drop, and rebuild_all pulses once
        before = len(watch.pulses())
        assert await raw_write(dut, status_addr, 0xFFFFFFFF) == 0
        await ClockCycles(dut.clk, 3)
        assert await raw_read(dut, status_addr) == 0 and watch.inhibit[-1] == 0, f"{memory}: status not cleared"
        count = len(watch.pulses()) - before
        assert count == 1, f"{memory}: {count} rebuild pulses"
        assert (await raw_read(dut, log_addr)) >> 31 == 0, f"{memory}: log VALID not cleared"
        first = regs_log("SYMBOL", unit % 4, 0, 300)
        await drive_reports(dut, [(EU_LOOKUP + unit % 4, 1, "SYMBOL", True, 0, 300)])
        await ClockCycles(dut.clk, 4)
        assert await raw_read(dut, log_addr) == first, f"{memory}: not logged after the clear"
        dut._log.info("%s error sets the status after %d cycles, clear pulses rebuild_all once", memory, delay)

    # A sticky error in the cycle of the clear leaves the bit set and is the first error after it
    await drive_reports(dut, [(EU_LEG + 2, 0, "LEG_STATE", True, 0, 1)])
    await ClockCycles(dut.clk, 4)
    before = len(watch.pulses())
    report = report_bits([(EU_FANOUT + 1, 3, "LIST", True, 1, 0x1234), (EU_LEG + 0, 0, "LEG_STATE", True, 0, 5)])
    await raw_write(dut, status_addr, 1, events={"ecc_report_bits": report})
    await ClockCycles(dut.clk, 4)
    assert await raw_read(dut, status_addr) == regs.ECC_STATUS_UNCORRECTABLE, "error lost against the clear"
    assert all(watch.inhibit[-4:]), "inhibit dropped for the meeting error"
    assert await raw_read(dut, log_addr) == regs_log("LIST", 1, 1, 0x1234), "meeting error not logged"
    assert len(watch.pulses()) == before + 1
    dut._log.info("an error meeting the clear keeps the status set")

    # The rebuild pulse lasts one cycle
    await raw_write(dut, status_addr, 1)
    await ClockCycles(dut.clk, 3)
    pulses = watch.pulses()
    assert len(pulses) == before + 2 and pulses[-1] != pulses[-2] + 1
    assert await raw_read(dut, status_addr) == 0


@cocotb.test()
async def test_ecc_inject(dut):
    """An armed injection rides on the next write, insert or delete to its table only, and is used once."""
    await start(dut)
    axil = master(dut)
    watchdog = Watchdog(dut)
    units = UnitResponder(dut)
    BankResponder(dut)
    rng = random.Random(37)
    inject_addr = regs.BY_NAME["ECC_INJECT"].offset
    word = regs.ecc_inject_word("LEG_STATE", 5, 170)
    assert await write(axil, inject_addr, word) == AxiResp.OKAY
    assert (await read(axil, inject_addr))[0] == word

    async def issue(table, op, slice_index=0, addr=0, unit_error=None):
        port = PORT_NAMES.index(TABLE_PORT[table] + (str(slice_index) if TABLE_PORT[table] in ("lookup", "leg", "fanout")
                                                     else ""))
        if unit_error:
            units.force_error.add(port)
        count = len(units.flips)
        status = await command(axil, watchdog, table, op, slice_index, addr, allowed(table, rng.getrandbits(64)))
        units.force_error.clear()
        assert len(units.flips) == count + 1, f"{table} op {op}: not sent"
        return units.flips[-1], status

    no_flip = {"valid": 0, "two": 0, "bit0": 0, "bit1": 0}
    for table, op in (("LEG_STATE", regs.OP_READ), ("LEG_CONFIG", regs.OP_WRITE), ("LIST0", regs.OP_WRITE)):
        flip, _ = await issue(table, op, 2, 7)
        assert flip == no_flip, f"{table} op {op} carried {flip}"
        assert (await read(axil, inject_addr))[0] == word, f"{table} op {op} used the injection"
    flip, _ = await issue("LEG_STATE", regs.OP_WRITE, 3, 9)
    assert flip == {"valid": 1, "two": 1, "bit0": 5, "bit1": 170}, f"flip {flip}"
    assert (await read(axil, inject_addr))[0] == word & ~regs.ECC_INJECT_ARMED, "ARMED not cleared"
    flip, _ = await issue("LEG_STATE", regs.OP_WRITE, 3, 9)
    assert flip == no_flip, "injection used twice"
    dut._log.info("LEG_STATE injection rode on the first write only")

    # Insert, delete and the symbol write all take it, a refusal by the unit also uses it
    for op in (regs.OP_INSERT, regs.OP_DELETE, regs.OP_WRITE):
        word = regs.ecc_inject_word("SYMBOL", 84)
        await write(axil, inject_addr, word)
        flip, status = await issue("SYMBOL", op, 1, 3, unit_error=op == regs.OP_DELETE)
        assert flip == {"valid": 1, "two": 0, "bit0": 84, "bit1": 0}, f"symbol op {op}: {flip}"
        assert (await read(axil, inject_addr))[0] == word & ~regs.ECC_INJECT_ARMED
        dut._log.info("symbol op %d took the injection, status 0x%x", op, status)

    # A command that the window refuses is not sent and leaves it armed
    word = regs.ecc_inject_word("LIST1" if int(dut.build_shadow.value) else "LIST0", 109, 0)
    table = "LIST1" if int(dut.build_shadow.value) else "LIST0"
    await write(axil, inject_addr, word)
    status = await command(axil, watchdog, table, regs.OP_WRITE, 0, 6144, 0)
    assert status == regs.TBL_ERROR and (await read(axil, inject_addr))[0] == word
    flip, _ = await issue(table, regs.OP_WRITE, 1, 6143)
    assert flip == {"valid": 1, "two": 1, "bit0": 109, "bit1": 0}, f"{table}: {flip}"
    dut._log.info("a refused command left the injection armed for the next write")

    # A write without ARMED disarms
    await write(axil, inject_addr, word & ~regs.ECC_INJECT_ARMED)
    flip, _ = await issue(table, regs.OP_WRITE, 1, 5)
    assert flip == no_flip


@cocotb.test()
async def test_ecc_window(dut):
    """TBL_STATUS.ECC_ERROR follows the unit's answer and clears with the next command; symbol writes pass."""
    await start(dut)
    axil = master(dut)
    watchdog = Watchdog(dut)
    units = UnitResponder(dut)
    rng = random.Random(41)
    port = PORT_NAMES.index("leg2")
    units.force_ecc_error.add(port)
    status = await command(axil, watchdog, "LEG_STATE", regs.OP_READ, 2, 44)
    assert status == regs.TBL_ECC_ERROR, f"TBL_STATUS 0x{status:x}"
    units.force_error.add(port)
    status = await command(axil, watchdog, "LEG_STATE", regs.OP_WRITE, 2, 44, rng.getrandbits(192))
    assert status == regs.TBL_ECC_ERROR | regs.TBL_ERROR, f"TBL_STATUS 0x{status:x}"
    units.force_error.clear()
    units.force_ecc_error.clear()
    status = await command(axil, watchdog, "LEG_STATE", regs.OP_READ, 2, 44)
    assert status == 0, f"ECC_ERROR not cleared by the next command: 0x{status:x}"
    dut._log.info("ECC_ERROR set by the answer and cleared by the next command")

    # A symbol write reaches the lookup with or without address bits 15 and 14:12; the lookup refuses bit 15
    for addr in (0x0ABC, regs.SYMBOL_BY_ID | 0x0123, 0x1000, 0x7ABC):
        data = rng.getrandbits(77)
        units.seen.clear()
        status = await command(axil, watchdog, "SYMBOL", regs.OP_WRITE, 3, addr, data)
        assert status == 0 and units.seen == [(PORT_NAMES.index("lookup3"), regs.OP_WRITE, 0, addr, data)], units.seen
    dut._log.info("symbol writes pass the window")


# Futures legs: the leg basis table, its counters and its ECC reports
BASIS_TABLE = 12


@cocotb.test()
async def test_basis_window(dut):
    """LEG_BASIS commands reach the leg port of their slice, and the window refuses other operations and addresses."""
    await start(dut)
    axil = master(dut)
    watchdog = Watchdog(dut)
    units = UnitResponder(dut)
    BankResponder(dut)
    rng = random.Random(43)
    assert regs.TABLES["LEG_BASIS"] == BASIS_TABLE

    # Writes and reads at both ends of the table and in between, in every slice
    for slice_index in range(4):
        port = PORT_NAMES.index(f"leg{slice_index}")
        for leg in (0, 2559, rng.randrange(1, 2559)):
            basis = rng.getrandbits(32)
            units.seen.clear()
            status = await command(axil, watchdog, "LEG_BASIS", regs.OP_WRITE, slice_index, leg, basis)
            assert status == 0, f"slice {slice_index} leg {leg}: write status 0x{status:x}"
            assert units.seen == [(port, regs.OP_WRITE, BASIS_TABLE, leg, basis)], f"write request {units.seen}"
            assert await read_data(axil) == basis, "a basis write changed TBL_DATA"

            units.seen.clear()
            status = await command(axil, watchdog, "LEG_BASIS", regs.OP_READ, slice_index, leg)
            assert status == 0, f"slice {slice_index} leg {leg}: read status 0x{status:x}"
            assert len(units.seen) == 1 and units.seen[0][:4] == (port, regs.OP_READ, BASIS_TABLE, leg), \
                f"read request {units.seen}"
            value = await read_data(axil)
            assert value == basis, f"slice {slice_index} leg {leg}: read 0x{value:x}, expected 0x{basis:x}"
        dut._log.info("slice %d: basis writes and reads reach leg port %d", slice_index, port)

    # Operations other than read and write, and legs past the table, touch no unit
    refused = [(op, leg) for op in (regs.OP_INSERT, regs.OP_DELETE) for leg in (0, 100)]
    refused += [(op, leg) for op in (regs.OP_READ, regs.OP_WRITE) for leg in (2560, 4095, 0x8000, 0xFFFF)]
    await write(axil, regs.BY_NAME["IRQ_STATUS"].offset, 0xFF)
    for slice_index in range(4):
        for op, leg in refused:
            units.seen.clear()
            status = await command(axil, watchdog, "LEG_BASIS", op, slice_index, leg, rng.getrandbits(32))
            assert status == regs.TBL_ERROR, f"op {op} leg {leg}: status 0x{status:x}"
            assert not units.seen, f"op {op} leg {leg}: refused basis command reached {units.seen}"
    value, _ = await read(axil, regs.BY_NAME["IRQ_STATUS"].offset)
    assert value == regs.IRQ["TABLE_DONE"], f"IRQ_STATUS 0x{value:x} after refused basis commands"
    dut._log.info("%d refused basis commands touched no unit", 4 * len(refused))

    # A refusal and an ECC error from the leg state reach TBL_STATUS and clear with the next command
    port = PORT_NAMES.index("leg3")
    units.force_error.add(port)
    status = await command(axil, watchdog, "LEG_BASIS", regs.OP_WRITE, 3, 9, 0x7FFFFFFF)
    assert status == regs.TBL_ERROR, f"refused basis write: 0x{status:x}"
    units.force_error.clear()
    units.force_ecc_error.add(port)
    status = await command(axil, watchdog, "LEG_BASIS", regs.OP_WRITE, 3, 9, 0x80000000)
    assert status == regs.TBL_ECC_ERROR, f"basis write over a bad basis: 0x{status:x}"
    units.force_ecc_error.clear()
    status = await command(axil, watchdog, "LEG_BASIS", regs.OP_READ, 3, 9)
    assert status == 0, f"status not cleared by the next basis command: 0x{status:x}"
    dut._log.info("leg state refusal and ECC error pass through")


@cocotb.test()
async def test_basis_inject(dut):
    """An injection armed for table 12 rides on the next LEG_BASIS write only, refused by the leg state or not."""
    await start(dut)
    axil = master(dut)
    watchdog = Watchdog(dut)
    units = UnitResponder(dut)
    rng = random.Random(47)
    inject_addr = regs.BY_NAME["ECC_INJECT"].offset
    no_flip = {"valid": 0, "two": 0, "bit0": 0, "bit1": 0}

    async def issue(table, op, slice_index, addr, refuse=False):
        port = PORT_NAMES.index(f"leg{slice_index}")
        if refuse:
            units.force_error.add(port)
        count = len(units.flips)
        await command(axil, watchdog, table, op, slice_index, addr, rng.getrandbits(32))
        units.force_error.clear()
        assert len(units.flips) == count + 1, f"{table} op {op}: not sent"
        assert units.seen[-1][0] == port
        return units.flips[-1]

    # Reads and writes of the other leg tables pass an injection for table 12 by
    word = regs.ecc_inject_word("LEG_BASIS", 38, 3)
    assert word >> 20 & 0xF == BASIS_TABLE
    await write(axil, inject_addr, word)
    for table, op in (("LEG_BASIS", regs.OP_READ), ("LEG_CONFIG", regs.OP_WRITE), ("LEG_STATE", regs.OP_WRITE)):
        flip = await issue(table, op, 1, 20)
        assert flip == no_flip, f"{table} op {op} carried {flip}"
        assert (await read(axil, inject_addr))[0] == word, f"{table} op {op} used the injection"

    # A basis write that the window refuses leaves it armed
    status = await command(axil, watchdog, "LEG_BASIS", regs.OP_WRITE, 1, 2560, 5)
    assert status == regs.TBL_ERROR and (await read(axil, inject_addr))[0] == word, "refused write used it"

    # The next basis write takes it, in any slice
    flip = await issue("LEG_BASIS", regs.OP_WRITE, 2, 2559)
    assert flip == {"valid": 1, "two": 1, "bit0": 38, "bit1": 3}, f"basis write carried {flip}"
    assert (await read(axil, inject_addr))[0] == word & ~regs.ECC_INJECT_ARMED, "ARMED not cleared"
    flip = await issue("LEG_BASIS", regs.OP_WRITE, 2, 2559)
    assert flip == no_flip, "injection used twice"
    dut._log.info("table 12 injection rode on one basis write")

    # A basis write that the leg state refuses still takes it
    word = regs.ecc_inject_word("LEG_BASIS", 0)
    await write(axil, inject_addr, word)
    flip = await issue("LEG_BASIS", regs.OP_WRITE, 0, 33, refuse=True)
    assert flip == {"valid": 1, "two": 0, "bit0": 0, "bit1": 0}, f"refused basis write carried {flip}"
    assert (await read(axil, inject_addr))[0] == word & ~regs.ECC_INJECT_ARMED

    # An injection armed for the configuration is not taken by a basis write
    word = regs.ecc_inject_word("LEG_CONFIG", 110)
    await write(axil, inject_addr, word)
    flip = await issue("LEG_BASIS", regs.OP_WRITE, 3, 7)
    assert flip == no_flip and (await read(axil, inject_addr))[0] == word, "configuration injection on a basis write"
    flip = await issue("LEG_CONFIG", regs.OP_WRITE, 3, 7)
    assert flip["valid"] == 1 and flip["bit0"] == 110
    dut._log.info("basis and configuration injections kept apart")


class PortTrace:
    """Per-cycle request and answer flags of one unit port, or of the bank port."""

    def __init__(self, dut, port=None):
        self.dut = dut
        self.port = port
        self.requests = []
        self.answers = []
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if self.port is None:
                self.requests.append(int(self.dut.bg_req_valid.value))
                self.answers.append(int(self.dut.bg_rsp_valid.value))
            else:
                self.requests.append((int(self.dut.host_req_valid.value) >> self.port) & 1)
                self.answers.append((int(self.dut.host_rsp_valid.value) >> self.port) & 1)

    def first(self, flags, start):
        return next((index for index in range(start, len(flags)) if flags[index]), None)

    def check_offer_after_answer(self, start, label):
        """Check that the first request from cycle start on follows the first answer by one cycle."""
        late = self.first(self.answers, start)
        offered = self.first(self.requests, start)
        assert late is not None and offered == late + 1, f"{label} at {late}, read offered at {offered}"
        return late


@cocotb.test()
async def test_basis_late_answer(dut):
    """A basis write answered past the limit times out, and its late answer is never taken for a later command."""
    await start(dut)
    axil = master(dut)
    watchdog = Watchdog(dut)
    units = UnitResponder(dut)
    rng = random.Random(53)
    port = PORT_NAMES.index("leg1")
    trace = PortTrace(dut, port)

    # The wait for the leg counts toward the limit, and an answer inside it completes
    units.latency[port] = 8100
    status = await command(axil, watchdog, "LEG_BASIS", regs.OP_WRITE, 1, 77, rng.getrandbits(32))
    assert status == 0, f"basis write answered after 8,100 cycles: 0x{status:x}"
    dut._log.info("basis write answered after 8,100 cycles completes")

    # Time out a write that the leg state has taken; its late answer carries an error
    units.latency[port] = 9000
    units.force_error.add(port)
    status = await command(axil, watchdog, "LEG_BASIS", regs.OP_WRITE, 1, 78, rng.getrandbits(32))
    assert status == regs.TBL_ERROR | regs.TBL_TIMEOUT, f"basis write answered late: 0x{status:x}"
    units.force_error.clear()
    timed_out = len(trace.requests)

    # Another slice is served at once
    status = await command(axil, watchdog, "LEG_BASIS", regs.OP_READ, 2, 78)
    assert status == 0, f"slice 2 while slice 1 owes an answer: 0x{status:x}"

    # A read of the same slice, slow enough to meet the late answer, waits for it and gets its own answer
    units.latency[port] = 2000
    await read_unwritten(axil, watchdog, "LEG_STATE", 1, 79, port, "read after the late answer")
    late = trace.check_offer_after_answer(timed_out, "late answer")
    dut._log.info("late answer dropped %d cycles after the timeout, read offered the cycle after it", late - timed_out)

    # A late answer that outlasts the next command's own limit: that command times out unsent
    units.latency[port] = 20000
    status = await command(axil, watchdog, "LEG_BASIS", regs.OP_WRITE, 1, 80, rng.getrandbits(32))
    assert status == regs.TBL_ERROR | regs.TBL_TIMEOUT
    units.latency[port] = 2
    timed_out = len(trace.requests)
    status = await command(axil, watchdog, "LEG_CONFIG", regs.OP_WRITE, 1, 80, rng.getrandbits(103))
    assert status == regs.TBL_ERROR | regs.TBL_TIMEOUT, f"command behind a late answer: 0x{status:x}"
    assert not any(trace.requests[timed_out:]), "a request went to a port that owes an answer"
    for _ in range(8):
        await ClockCycles(dut.clk, 1000)
        watchdog.kick()
    assert trace.first(trace.answers, timed_out) is not None, "late answer not seen"
    status = await command(axil, watchdog, "LEG_BASIS", regs.OP_READ, 1, 80)
    assert status == 0, f"slice 1 after its late answer: 0x{status:x}"
    dut._log.info("a command behind a late answer timed out unsent, the next one after it completed")


@cocotb.test()
async def test_bank_late_answer(dut):
    """A basket row read answered past the limit times out, and its late answer is not taken for the next read."""
    await start(dut)
    axil = master(dut)
    watchdog = Watchdog(dut)
    UnitResponder(dut)
    bank = BankResponder(dut)
    trace = PortTrace(dut)
    rows = {}
    for basket in (3 * 8 + 5, 4 * 8 + 5):
        row = {name: (basket << 8) + index for index, (name, _) in enumerate(BG_RSP_FIELDS)}
        bank.rows[(basket % 8, basket // 8)] = pack(row, BG_RSP_FIELDS)
        rows[basket] = row

    bank.latency = 9000
    status = await command(axil, watchdog, "BASKET_INIT", regs.OP_READ, 0, regs.basket_row_addr(3 * 8 + 5))
    assert status == regs.TBL_ERROR | regs.TBL_TIMEOUT, f"late basket row: 0x{status:x}"
    timed_out = len(trace.requests)

    bank.latency = 2000
    status = await command(axil, watchdog, "BASKET_INIT", regs.OP_READ, 0, regs.basket_row_addr(4 * 8 + 5))
    assert status == 0, f"read after the late row: 0x{status:x}"
    value = await read_data(axil)
    row = rows[4 * 8 + 5]
    expected = row["bid_sum"] | row["bid_carry"] << 80
    assert value == expected, f"read after the late row: 0x{value:x}, expected 0x{expected:x}"
    trace.check_offer_after_answer(timed_out, "late row")
    dut._log.info("late row dropped, next read offered the cycle after it")


@cocotb.test()
async def test_basis_counters(dut):
    """The RANGE counter of each slice and the ECC counters of memory 6 sit where the register map puts them."""
    await start(dut)
    watchdog = Watchdog(dut)
    slice_width = len(regs.SLICE_EVENTS)
    range_event = regs.SLICE_EVENTS.index("RANGE")
    assert range_event == 12 and slice_width == 13

    # RANGE at 0x1200 + slice * 0x40 + 0x30, counted per slice
    for slice_index in range(4):
        assert regs.counter_address("slice", slice_index, "RANGE") == 0x1230 + 0x40 * slice_index
        for _ in range(slice_index + 1):
            await pulse(dut, "slice_events", 1 << (slice_width * slice_index + range_event))
    await ClockCycles(dut.clk, 3)
    for slice_index in range(4):
        address = 0x1230 + 0x40 * slice_index
        value, resp = await raw_read_full(dut, address)
        assert resp == 0 and value == slice_index + 1, f"RANGE of slice {slice_index}: {value}, response {resp}"
        value = await raw_read(dut, address - 4)
        assert value == 0, f"ECC_DROP of slice {slice_index} counted a RANGE event"
    assert await raw_write(dut, 0x1270, 0) == 0
    assert await raw_read(dut, 0x1270) == 0 and await raw_read(dut, 0x12B0) == 3, "single clear of RANGE"
    watchdog.kick()
    dut._log.info("RANGE counted per slice at 0x1230 + 0x40 * slice")

    # ECC counters of the leg basis at 0x1430 and 0x1434
    assert regs.counter_address("ecc", 6, "CORRECTED") == 0x1430
    assert regs.counter_address("ecc", 6, "UNCORRECTABLE") == 0x1434
    await drive_reports(dut, [(EU_LEG + s, 2, "LEG_BASIS", False, 0, s) for s in range(4)])
    await drive_reports(dut, [(EU_LEG + 1, 2, "LEG_BASIS", True, 0, 5), (EU_LEG + 2, 3, "LEG_BASIS", True, NO_PRICE, 6)])
    await ClockCycles(dut.clk, 4)
    for address, expected in ((0x1430, 4), (0x1434, 2), (0x1428, 0), (0x142C, 0)):
        value, resp = await raw_read_full(dut, address)
        assert resp == 0 and value == expected, f"counter 0x{address:04x}: {value}, expected {expected}"
    assert await raw_write(dut, 0x1430, 0) == 0
    assert await raw_read(dut, 0x1430) == 0 and await raw_read(dut, 0x1434) == 2
    dut._log.info("leg basis ECC counters at 0x1430 and 0x1434")

    # Addresses past the new counters stay unmapped
    for address in [0x1234 + 4 * k for k in range(3)] + [0x12F4, 0x12F8, 0x12FC, 0x1438, 0x143C]:
        value, resp = await raw_read_full(dut, address)
        assert resp == 2 and value == 0, f"read 0x{address:04x}: response {resp}, value 0x{value:x}"
        assert await raw_write(dut, address, 1) == 2, f"write 0x{address:04x} not refused"
    dut._log.info("gaps after the new counters answer SLVERR")


@cocotb.test()
async def test_basis_ecc_status(dut):
    """A bad basis sets the status, except one that a basis write found on a leg without a price."""
    await start(dut)
    Watchdog(dut)
    status_addr = regs.BY_NAME["ECC_STATUS"].offset
    log_addr = regs.BY_NAME["ECC_UNCORR_LOG"].offset
    irq_addr = regs.BY_NAME["IRQ_STATUS"].offset
    watch = EccWatch(dut)

    # No price: counted, logged with SET 0, interrupt raised, no status and no inhibit
    await drive_reports(dut, [(EU_LEG + 2, 1, "LEG_BASIS", True, NO_PRICE, 1234)])
    await ClockCycles(dut.clk, 6)
    assert await raw_read(dut, status_addr) == 0, "a bad basis on a leg without a price set the status"
    assert not any(watch.inhibit) and not any(watch.rebuild), "inhibit or rebuild for a leg without a price"
    expected = regs_log("LEG_BASIS", 2, 0, 1234)
    value = await raw_read(dut, log_addr)
    assert value == expected, f"log {regs.ecc_log_fields(value)}, expected {regs.ecc_log_fields(expected)}"
    assert await raw_read(dut, irq_addr) == regs.IRQ["ECC_UNCORRECTABLE"]
    assert await raw_read(dut, 0x1434) == 1
    dut._log.info("bad basis on a leg without a price counted and logged only")

    # A corrected basis is logged in the corrected log
    await drive_reports(dut, [(EU_LEG + 3, 0, "LEG_BASIS", False, 0, 99)])
    await ClockCycles(dut.clk, 4)
    assert await raw_read(dut, regs.BY_NAME["ECC_CORR_LOG"].offset) == regs_log("LEG_BASIS", 3, 0, 99)
    assert await raw_read(dut, status_addr) == 0

    # Any other bad basis sets the status within three cycles, alone or beside one without a price
    cases = [[(EU_LEG + 1, 2, "LEG_BASIS", True, 0, 500)],
             [(EU_LEG + 0, 2, "LEG_BASIS", True, NO_PRICE, 501), (EU_LEG + 3, 1, "LEG_BASIS", True, 0, 502)]]
    for reports in cases:
        delay = await watch.inhibit_delay(reports, reports)
        assert await raw_read(dut, status_addr) == regs.ECC_STATUS_UNCORRECTABLE
        assert await raw_write(dut, status_addr, 1) == 0
        await ClockCycles(dut.clk, 3)
        assert await raw_read(dut, status_addr) == 0 and watch.inhibit[-1] == 0
        assert sum(watch.rebuild) == cases.index(reports) + 1, "no rebuild pulse after the clear"
        dut._log.info("bad basis %s sets the status after %d cycles", [r[5] for r in reports], delay)

    # The first uncorrectable error after a clear is logged, a leg without a price included
    await drive_reports(dut, [(EU_LEG + 1, 3, "LEG_BASIS", True, NO_PRICE, 600)])
    await ClockCycles(dut.clk, 4)
    assert await raw_read(dut, log_addr) == regs_log("LEG_BASIS", 1, 0, 600)
    assert await raw_read(dut, status_addr) == 0 and await raw_read(dut, 0x1434) == 5


@cocotb.test()
async def test_version(dut):
    """The ID register gives register map version 4, and a write leaves it."""
    await start(dut)
    Watchdog(dut)
    offset = regs.BY_NAME["ID"].offset
    value, resp = await raw_read_full(dut, offset)
    assert resp == 0 and value == 0x534E4704, f"ID 0x{value:08x}"
    await raw_write(dut, offset, 0)
    assert await raw_read(dut, offset) == 0x534E4704, "ID changed by a write"
    dut._log.info("ID 0x%08x: block SNG, register map version %d", value, value & 0xFF)


@cocotb.test()
async def test_fx_list_counter(dut):
    """The scrubber's FX_LIST event counts in the word after ORDER."""
    await start(dut)
    Watchdog(dut)
    fx_list = 0x1380 + 4 * 5
    order = 0x1380 + 4 * 4
    for _ in range(3):
        await pulse(dut, "scrub_events", 1 << 5)
    await pulse(dut, "scrub_events", 1 << 4)
    await ClockCycles(dut.clk, 3)
    counts = (await raw_read(dut, fx_list), await raw_read(dut, order))
    assert counts == (3, 1), f"FX_LIST and ORDER read {counts}"
    await raw_write(dut, fx_list, 7)
    assert await raw_read(dut, fx_list) == 0 and await raw_read(dut, order) == 1, "clear of FX_LIST"
    dut._log.info("FX_LIST counted 3 at 0x%04x beside ORDER, and cleared alone", fx_list)


@cocotb.test()
async def test_basket_groups(dut):
    """A BASKET_INIT read takes the group from address bits 14:12 and shows its values and rates."""
    await start(dut)
    axil = master(dut)
    watchdog = Watchdog(dut)
    UnitResponder(dut)
    bank = BankResponder(dut)
    rng = random.Random(41)
    for basket in rng.sample(range(1024), 6):
        rows = []
        for group in range(GROUPS):
            row = {name: rng.getrandbits(width) for name, width in BG_RSP_FIELDS}
            if group == 0:
                row["rate_bid"] = row["rate_ask"] = RATE_ONE
            bank.rows[(basket % 8, basket // 8, group)] = pack(row, BG_RSP_FIELDS)
            rows.append(row)
        for group in rng.sample(range(GROUPS), GROUPS):
            for view, expected in enumerate(views_of(rows[group])):
                bank.seen.clear()
                address = (group << 12) | (view << 10) | basket
                status = await command(axil, watchdog, "BASKET_INIT", regs.OP_READ, 0, address)
                assert status == 0, f"basket {basket} group {group} view {view}: status 0x{status:x}"
                seen_bank, req = bank.seen[0]
                assert (seen_bank, req["row"], req["group"], req["op"]) == (basket % 8, basket // 8, group, BG_READ), \
                    f"basket {basket} group {group}: request {seen_bank} {req}"
                value = await read_data(axil)
                assert value == expected, f"basket {basket} group {group} view {view}: 0x{value:x}, " \
                                          f"expected 0x{expected:x}"
        dut._log.info("basket %d: four views of each of the eight groups checked", basket)
    # Group 0 in view 3 shows the dollar rates
    basket = 77
    row = {name: 0 for name, _ in BG_RSP_FIELDS}
    row["rate_bid"] = row["rate_ask"] = RATE_ONE
    bank.rows[(basket % 8, basket // 8, 0)] = pack(row, BG_RSP_FIELDS)
    await command(axil, watchdog, "BASKET_INIT", regs.OP_READ, 0, (3 << 10) | basket)
    value = await read_data(axil)
    assert (value >> 128) & 0xFFFFFFFF == RATE_ONE and value >> 160 == RATE_ONE, f"group 0 rates 0x{value:x}"
    dut._log.info("group 0 reads its rates as 10^8")


@cocotb.test()
async def test_entry_refusal(dut):
    """List and scrub list writes with kind 3, an FX entry in group 0 or an ETF entry outside it are refused."""
    await start(dut)
    axil = master(dut)
    watchdog = Watchdog(dut)
    units = UnitResponder(dut)
    BankResponder(dut)
    rng = random.Random(43)
    shadow = int(dut.build_shadow.value)
    cases = []
    for kind in range(4):
        for group in (0, 1, 5, 7):
            legal = kind == ENTRY_NORMAL or (kind == ENTRY_ETF and group == 0) or (kind == ENTRY_FX and group != 0)
            cases.append((kind, group, legal))
    lists = ["LIST0", "SCRUB_LIST0"] + (["LIST1", "SCRUB_LIST1"] if shadow else [])
    checked = 0
    for table in lists:
        for kind, group, legal in cases:
            weight = 0 if kind == ENTRY_FX else rng.getrandbits(32)
            if table.startswith("LIST"):
                entry = entry_bits(kind, group, rng.getrandbits(1), weight, rng.randrange(1024))
                other = entry_bits(ENTRY_NORMAL, rng.randrange(8), 0, rng.getrandbits(32), rng.randrange(1024))
                # Try the entry in either half of the row, beside a normal entry or beside zeros
                words = [entry | other << LIST_ENTRY_W, other | entry << LIST_ENTRY_W, entry]
            else:
                words = [entry_bits(kind, group, 1, weight, rng.randrange(1 << 14), SCRUB_ENTRY_W)]
            for word in words:
                units.seen.clear()
                address = rng.randrange(TABLE_SIZE[table])
                status = await command(axil, watchdog, table, regs.OP_WRITE, rng.randrange(4), address, word)
                if legal:
                    assert status == 0, f"{table} kind {kind} group {group}: status 0x{status:x}"
                    assert len(units.seen) == 1 and units.seen[0][4] == word, f"{table}: word not sent"
                else:
                    assert status == regs.TBL_ERROR, f"{table} kind {kind} group {group} taken: 0x{status:x}"
                    assert not units.seen, f"{table} kind {kind} group {group}: refused word reached its unit"
                checked += 1
        # A read is never refused for what TBL_DATA holds
        status = await command(axil, watchdog, table, regs.OP_READ, 0, 3, entry_bits(3, 0))
        assert status == 0, f"{table} read refused"
        dut._log.info("%s: kinds and groups checked", table)
    dut._log.info("%d words checked against the refusal rule", checked)
