# Host port tests

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

import regs
from formats import ID_VALUE
from harness import quiet_sideband
from host_port import OKAY, SLVERR, HostPortChecker, sample

REQUEST_FIELDS = {"aw": ("awaddr", "awprot"), "w": ("wdata", "wstrb"), "ar": ("araddr", "arprot")}
SCRATCH = ["TBL_DATA0", "TBL_DATA1", "TBL_DATA2", "TBL_DATA3", "TBL_DATA4", "TBL_DATA5", "HASH_SEED_LO",
           "HASH_SEED_HI", "LANE_FILTER0", "LANE_FILTER3", "GAP_HOLD", "TIME_PRESCALE", "SCRUB_INTERVAL",
           "PATROL_INTERVAL", "IRQ_ENABLE"]
UNMAPPED = [0x0048, 0x005C, 0x0064, 0x0088, 0x00A8, 0x00FC, 0x0114, 0x1038, 0x10FC, 0x111C, 0x1180, 0x1234,
            0x12F4, 0x1310, 0x1398, 0x1438, 0x1440, 0x2000, 0xFFFC]
DRAIN_LIMIT = 400
PERIOD_NS = 10


def cycle_now():
    return round(get_sim_time("ps") / (PERIOD_NS * 1000))


class Item:
    def __init__(self, fields, due):
        self.fields = fields
        self.due = due


class PortMaster:
    """Drives the host port cycle by cycle from per-channel queues.

    Every item waits for its due cycle, then holds valid until ready is seen. A test steps with next_cycle(),
    which returns once this cycle's inputs are driven, so an item queued with no delay goes out in that same cycle.
    """

    def __init__(self, dut):
        self.dut = dut
        self.queues = {name: [] for name in REQUEST_FIELDS}
        self.current = dict.fromkeys(REQUEST_FIELDS)
        self.taken = dict.fromkeys(REQUEST_FIELDS, False)
        self.hold = {"b": 0, "r": 0}
        self.b = []
        self.r = []
        self.writes = 0
        self.reads = 0
        self.stepped = Event()
        for name, fields in REQUEST_FIELDS.items():
            self._signal(f"{name}valid").value = 0
            for field in fields:
                self._signal(field).value = 0
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_bready.value = 1
        dut.s_axil_rready.value = 1
        cocotb.start_soon(self._run())

    @property
    def cycle(self):
        return cycle_now()

    def _signal(self, name):
        return getattr(self.dut, f"s_axil_{name}")

    # Queue requests
    def send(self, channel, delay=0, **fields):
        item = Item(fields, self.cycle + delay)
        self.queues[channel].append(item)
        if self.current[channel] is None:
            self._drive(channel)

    def write(self, address, data, strobe=0xF, aw_delay=0, w_delay=0, prot=0):
        self.send("aw", aw_delay, awaddr=address, awprot=prot)
        self.send("w", w_delay, wdata=data, wstrb=strobe)
        self.writes += 1

    def read(self, address, delay=0, prot=0):
        self.send("ar", delay, araddr=address, arprot=prot)
        self.reads += 1

    def hold_ready(self, channel, cycles):
        """Keeps bready or rready low for that many cycles of a waiting response, from this cycle on."""
        self.hold[channel] = cycles
        self._signal(f"{channel}ready").value = int(cycles == 0)

    def abandon(self):
        """Drops every request not yet taken and every response still owed, as after a reset."""
        for channel in REQUEST_FIELDS:
            self.queues[channel].clear()
            self.current[channel] = None
            self.taken[channel] = False
            self._signal(f"{channel}valid").value = 0
        self.writes = len(self.b)
        self.reads = len(self.r)
        self.hold_ready("b", 0)
        self.hold_ready("r", 0)

    def idle(self):
        return (not any(self.queues.values()) and all(item is None for item in self.current.values())
                and len(self.b) == self.writes and len(self.r) == self.reads)

    # Step the clock
    async def next_cycle(self, count=1):
        for _ in range(count):
            await self.stepped.wait()

    async def drain(self, limit=DRAIN_LIMIT):
        for _ in range(limit):
            if self.idle():
                return
            await self.next_cycle()
        raise AssertionError(f"port not idle after {limit} cycles: {len(self.b)} of {self.writes} write responses, "
                             f"{len(self.r)} of {self.reads} read responses")

    def _drive(self, channel):
        queue = self.queues[channel]
        valid = self._signal(f"{channel}valid")
        if self.current[channel] is None and queue and queue[0].due <= self.cycle:
            self.current[channel] = queue.pop(0)
            for field, value in self.current[channel].fields.items():
                self._signal(field).value = value
        valid.value = int(self.current[channel] is not None)

    async def _run(self):
        while True:
            await RisingEdge(self.dut.clk)
            for channel in REQUEST_FIELDS:
                if self.taken[channel]:
                    self.current[channel] = None
                self._drive(channel)
            for channel in ("b", "r"):
                self._signal(f"{channel}ready").value = int(self.hold[channel] == 0)
            self.stepped.set()
            self.stepped.clear()

            # Take nothing in a reset cycle, so the item is offered again after it
            await ReadOnly()
            in_reset = sample(self.dut.rst_n) != 1
            for channel in REQUEST_FIELDS:
                self.taken[channel] = (not in_reset and self.current[channel] is not None
                                       and sample(self._signal(f"{channel}ready")) == 1)
            if in_reset:
                continue
            if sample(self.dut.s_axil_bvalid) == 1:
                if sample(self.dut.s_axil_bready) == 1:
                    self.b.append(sample(self.dut.s_axil_bresp))
                else:
                    self.hold["b"] -= 1
            if sample(self.dut.s_axil_rvalid) == 1:
                if sample(self.dut.s_axil_rready) == 1:
                    self.r.append((sample(self.dut.s_axil_rdata), sample(self.dut.s_axil_rresp)))
                else:
                    self.hold["r"] -= 1



class RegisterImage:
    """The registers that the port tests touch, and what a read of any other address returns."""

    def __init__(self, dut):
        self.dut = dut
        self.reset()

    def reset(self):
        self.values = {reg.offset: reg.reset for reg in regs.REGISTERS}
        self.masks = {reg.offset: reg.mask if reg.name in SCRATCH else 0 for reg in regs.REGISTERS}
        build = int(self.dut.build_nav_pub.value) | int(self.dut.build_shadow.value) << 1
        self.values[regs.BY_NAME["BUILD"].offset] = build
        self.values[regs.BY_NAME["STATUS"].offset] = None
        self.values[regs.BY_NAME["TBL_STATUS"].offset] = None

    def read(self, address):
        address &= ~3
        if address not in self.values:
            assert address in UNMAPPED, f"address {address:#06x} is neither a known register nor unmapped"
            return 0, SLVERR
        return self.values[address], OKAY

    def write(self, address, data, strobe):
        address &= ~3
        if address not in self.values:
            return SLVERR
        mask = sum(0xFF << (8 * byte) for byte in range(4) if (strobe >> byte) & 1) & self.masks[address]
        self.values[address] = (self.values[address] & ~mask) | (data & mask)
        return OKAY


def replay(checker, image, log):
    """Checks every response against the image, with the writes applied in the cycles that the port took them.

    A read whose address handshake falls in the cycle of a write's later handshake to the same register may see
    the value before or after that write, and every other read sees exactly the writes taken before it.
    """
    events = [(cycle, 0, "reset", None) for cycle in checker.resets]
    events += [(record[0], 1, "read", record) for record in checker.reads]
    events += [(record[0], 2, "write", record) for record in checker.writes]
    image.reset()
    choices = {}
    met = 0
    for cycle, _, kind, record in sorted(events, key=lambda event: event[:2]):
        if kind == "reset":
            image.reset()
        elif kind == "read":
            choices[id(record)] = [image.read(record[1])]
        else:
            response = image.write(record[1], record[2], record[3])
            if record[5] is not None:
                assert record[5] == response, \
                    f"write of {record[2]:#x} to {record[1]:#06x} in cycle {cycle}: response {record[5]}, " \
                    f"expected {response}"
            for read in checker.reads:
                if read[0] == cycle and read[1] & ~3 == record[1] & ~3:
                    choices[id(read)].append(image.read(read[1]))
                    met += 1
    answered = [read for read in checker.reads if read[4] is not None]
    for read in answered:
        got = (read[3], read[4])
        allowed = [want for want in choices[id(read)] if want[0] is None and want[1] == got[1] or want == got]
        wanted = " or ".join(f"{value:#x} response {resp}" for value, resp in choices[id(read)]
                             if value is not None)
        assert allowed, f"read of {read[1]:#06x} taken in cycle {read[0]}: {got[0]:#x} response {got[1]}, " \
                        f"expected {wanted}"
    log.info("replay: %d write responses and %d reads agree with the register image, %d reads met a write "
             "in their cycle", sum(1 for record in checker.writes if record[5] is not None), len(answered), met)


def quiet_harness(dut):
    quiet_sideband(dut)
    dut.host_req_ready.value = 0
    dut.host_rsp_valid.value = 0
    dut.host_rsp_bits.value = 0
    dut.bg_req_ready.value = 0
    dut.bg_rsp_valid.value = 0
    dut.bg_rsp_bits.value = 0


async def begin(dut, reset_cycles=4):
    """Builds the master and the checker, resets the block and returns in the first cycle after reset."""
    quiet_harness(dut)
    Clock(dut.clk, PERIOD_NS, unit="ns").start()
    master = PortMaster(dut)
    checker = HostPortChecker(dut, cycle_now).start()
    await master.next_cycle(reset_cycles)
    dut.rst_n.value = 1
    dut.init_done.value = 1
    return master, checker, RegisterImage(dut)


async def finish(dut, master, checker, image):
    await master.drain()
    await master.next_cycle(4)
    replay(checker, image, dut._log)
    dut._log.info("host port: %s", checker.summary())
    checker.check()


async def read_back(master, checker, names):
    """Reads the named registers once the port is idle; the replay checks what they return."""
    await master.drain()
    for name in names:
        master.read(regs.BY_NAME[name].offset)
    await master.drain()
    return [read[3] for read in checker.reads[-len(names):]]


def readies(dut):
    return tuple(sample(getattr(dut, f"s_axil_{name}")) for name in ("awready", "wready", "arready"))


async def reset_pulse(master, cycles):
    """Holds rst_n low for cycles from this one and returns in the first cycle after the reset."""
    dut = master.dut
    dut.rst_n.value = 0
    await master.next_cycle(cycles)
    dut.rst_n.value = 1


@cocotb.test()
async def test_port_first_cycle_after_reset(dut):
    """A write and a read offered in the first cycle after reset are taken in the second."""
    master, checker, image = await begin(dut)
    release = master.cycle
    master.write(regs.BY_NAME["GAP_HOLD"].offset, 0x1234)
    master.read(regs.BY_NAME["ID"].offset)

    # Check the readies of the first two cycles
    await ReadOnly()
    assert readies(dut) == (0, 0, 0), f"readies {readies(dut)} in the first cycle after reset"
    await master.next_cycle()
    await ReadOnly()
    assert readies(dut) == (1, 1, 1), f"readies {readies(dut)} in the second cycle after reset"
    await master.drain()
    cycles = (checker.aw[0][0], checker.w[0][0], checker.ar[0][0])
    assert cycles == (release + 1,) * 3, f"handshakes in cycles {cycles}, expected {release + 1}"
    assert checker.b[0] == (release + 3, OKAY), f"write response {checker.b[0]}, expected OKAY in {release + 3}"
    assert checker.r[0] == (release + 3, ID_VALUE, OKAY), f"read {checker.r[0]}, expected ID in {release + 3}"
    dut._log.info("write and read of the first cycle taken in the second, answered two cycles later")
    assert await read_back(master, checker, ["GAP_HOLD"]) == [0x1234], "write of the first cycle lost"
    await finish(dut, master, checker, image)


@cocotb.test()
async def test_port_reset_discards(dut):
    """Nothing is taken in reset, and a half-taken write and the responses owed are lost."""
    master, checker, image = await begin(dut)
    data0, data1 = regs.BY_NAME["TBL_DATA0"].offset, regs.BY_NAME["TBL_DATA1"].offset
    await master.next_cycle(3)

    # Offer a write and a read in a one-cycle reset of an idle port
    dut.rst_n.value = 0
    master.write(data0, 0xDEAD)
    master.read(data0)
    await ReadOnly()
    assert readies(dut) == (0, 0, 0), f"readies {readies(dut)} in the first cycle of a reset of an idle port"
    await master.next_cycle()
    dut.rst_n.value = 1
    master.abandon()
    await ReadOnly()
    assert readies(dut) == (0, 0, 0), f"readies {readies(dut)} in the first cycle after a one-cycle reset"
    await master.next_cycle(10)
    assert not checker.writes and not checker.b and not checker.r, "an access of the reset cycle went on"
    assert await read_back(master, checker, ["TBL_DATA0"]) == [0], "the write of the reset cycle landed"
    assert not checker.discarded, f"handshakes in reset: {checker.discarded}"
    dut._log.info("write and read offered only in a one-cycle reset are not taken")

    # Reset between the address and the data of a write
    master.send("aw", awaddr=data0)
    await master.next_cycle(2)
    await reset_pulse(master, 1)
    await master.next_cycle(2)
    master.send("w", wdata=0xBEEF, wstrb=0xF)
    await master.next_cycle(8)
    assert not checker.writes, "data after a reset completed the write of an address taken before it"
    master.send("aw", awaddr=data1)
    master.writes += 1
    await master.drain()
    assert checker.writes[-1][1:4] == [data1, 0xBEEF, 0xF], f"write formed as {checker.writes[-1]}"
    assert await read_back(master, checker, ["TBL_DATA0", "TBL_DATA1"]) == [0, 0xBEEF]
    dut._log.info("an address taken before a reset is dropped, and data after it waits for a new address")

    # Responses owed at reset are lost
    master.hold_ready("b", 50)
    master.hold_ready("r", 50)
    master.write(data0, 0x5555)
    master.read(data1)
    await master.next_cycle(4)
    await ReadOnly()
    assert sample(dut.s_axil_bvalid) == 1 and sample(dut.s_axil_rvalid) == 1, "responses not waiting"
    await master.next_cycle()
    answered = (len(checker.b), len(checker.r))
    dut.rst_n.value = 0
    await ReadOnly()
    valids = (sample(dut.s_axil_bvalid), sample(dut.s_axil_rvalid))
    assert valids == (0, 0), f"bvalid and rvalid {valids} in the first cycle of a reset"
    await master.next_cycle(2)
    dut.rst_n.value = 1
    master.abandon()
    await master.next_cycle(10)
    assert (len(checker.b), len(checker.r)) == answered, "a response outlived the reset"
    assert await read_back(master, checker, ["TBL_DATA0", "TBL_DATA1"]) == [0, 0]
    dut._log.info("responses owed at reset are lost")

    # Valids held through a long reset are taken in the second cycle after it
    await master.next_cycle()
    dut.rst_n.value = 0
    master.write(data1, 0x7777)
    master.read(regs.BY_NAME["ID"].offset)
    for _ in range(6):
        await ReadOnly()
        assert readies(dut) == (0, 0, 0), f"readies {readies(dut)} in a cycle with rst_n low"
        await master.next_cycle()
    dut.rst_n.value = 1
    release = master.cycle
    await master.drain()
    taken = (checker.aw[-1][0], checker.w[-1][0], checker.ar[-1][0])
    assert taken == (release + 1,) * 3, f"held requests taken in cycles {taken}, expected {release + 1}"
    assert await read_back(master, checker, ["TBL_DATA1"]) == [0x7777]
    dut._log.info("write and read held through a reset taken in the second cycle after it")
    await finish(dut, master, checker, image)


@cocotb.test()
async def test_port_requests_over_reset_edge(dut):
    """A write and a read offered in the cycle in which rst_n falls wait out the reset and complete after it."""
    master, checker, image = await begin(dut)
    gap_hold, ident = regs.BY_NAME["GAP_HOLD"].offset, regs.BY_NAME["ID"].offset
    await master.next_cycle(3)
    await ReadOnly()
    assert readies(dut) == (1, 1, 1), f"readies {readies(dut)} on an idle port"
    await master.next_cycle()

    # Drop rst_n for two edges with every request offered from its first cycle
    dut.rst_n.value = 0
    master.write(gap_hold, 0x1234)
    master.read(ident)
    for index in range(2):
        await ReadOnly()
        replies = readies(dut) + (sample(dut.s_axil_bvalid), sample(dut.s_axil_rvalid))
        assert replies == (0,) * 5, f"readies, bvalid and rvalid {replies} in cycle {index} of the reset"
        await master.next_cycle()
    dut.rst_n.value = 1
    release = master.cycle
    dut._log.info("readies, bvalid and rvalid low in both cycles of the reset")

    # Take the held requests after the reset
    await master.drain()
    assert not checker.discarded, f"handshakes in reset: {checker.discarded}"
    taken = (checker.aw[-1][0], checker.w[-1][0], checker.ar[-1][0])
    assert taken == (release + 1,) * 3, f"held requests taken in cycles {taken}, expected {release + 1}"
    assert checker.b[-1] == (release + 3, OKAY), f"write response {checker.b[-1]}, expected OKAY in {release + 3}"
    assert checker.r[-1] == (release + 3, ID_VALUE, OKAY), f"read {checker.r[-1]}, expected ID in {release + 3}"
    assert await read_back(master, checker, ["GAP_HOLD"]) == [0x1234], "write held over the reset lost"
    dut._log.info("write and read held over the reset taken in the second cycle after it, GAP_HOLD 0x1234")
    await finish(dut, master, checker, image)


@cocotb.test()
async def test_port_readies_within_cycle(dut):
    """The readies are high on an idle port before any valid, keep their value when a valid moves inside a cycle,
    and follow rst_n within the cycle."""
    master, checker, image = await begin(dut)
    await master.next_cycle()
    for step in range(4):
        await ReadOnly()
        assert readies(dut) == (1, 1, 1), f"readies {readies(dut)} on an idle port with every valid low"
        await FallingEdge(dut.clk)

        # Raise the valids, or drop rst_n, for part of a cycle only
        if step % 2 == 0:
            for channel in ("aw", "w", "ar"):
                getattr(dut, f"s_axil_{channel}valid").value = 1
            wanted = (1, 1, 1)
        else:
            dut.rst_n.value = 0
            wanted = (0, 0, 0)
        await ReadOnly()
        assert readies(dut) == wanted, f"readies {readies(dut)} inside the cycle, expected {wanted}"
        await Timer(2, unit="ns")
        for channel in ("aw", "w", "ar"):
            getattr(dut, f"s_axil_{channel}valid").value = 0
        dut.rst_n.value = 1
        await ReadOnly()
        assert readies(dut) == (1, 1, 1), f"readies {readies(dut)} after the change was undone"
        await master.next_cycle()
    dut._log.info("readies stay high on an idle port, ignore valids inside a cycle and follow rst_n")

    # With the address held for its data, the address ready stays low whatever the valids do
    master.send("aw", awaddr=regs.BY_NAME["TBL_DATA2"].offset)
    await master.next_cycle(2)
    await FallingEdge(dut.clk)
    dut.s_axil_awvalid.value = 1
    await ReadOnly()
    assert readies(dut) == (0, 1, 1), f"readies {readies(dut)} with an address held"
    await Timer(2, unit="ns")
    dut.s_axil_awvalid.value = 0
    await master.next_cycle()
    master.send("w", wdata=0x600D, wstrb=0xF)
    master.writes += 1
    await master.drain()
    assert await read_back(master, checker, ["TBL_DATA2"]) == [0x600D]
    await finish(dut, master, checker, image)


@cocotb.test()
async def test_port_write_orders(dut):
    """Address first, data first and both together, with gaps of 0 to 6 cycles between them."""
    master, checker, image = await begin(dut)
    rng = random.Random(11)
    await master.next_cycle()
    index = 0
    for gap in range(7):
        for first in ("aw", "w"):
            if gap == 0 and first == "w":
                continue
            name = SCRATCH[index % 8]
            index += 1
            value = rng.getrandbits(32)
            master.write(regs.BY_NAME[name].offset, value, aw_delay=0 if first == "aw" else gap,
                         w_delay=0 if first == "w" else gap)
            await master.drain()
            aw, w = checker.aw[-1][0], checker.w[-1][0]
            later = max(aw, w)
            assert (w - aw if first == "aw" else aw - w) == gap, f"handshakes in cycles {aw} and {w}, gap {gap}"
            assert checker.b[-1] == (later + 2, OKAY), f"response {checker.b[-1]}, expected OKAY in {later + 2}"
            assert await read_back(master, checker, [name]) == [value], f"{name} not written"
            dut._log.info("%s first, gap %d: %s written, response two cycles after the later handshake",
                          "address" if first == "aw" else "data", gap, name)

    # A read in the gap sees the old value, a read right after the later handshake the new one
    data3 = regs.BY_NAME["TBL_DATA3"].offset
    for first in ("aw", "w"):
        value = rng.getrandbits(32)
        master.write(data3, value, aw_delay=0 if first == "aw" else 4, w_delay=0 if first == "w" else 4)
        master.read(data3, delay=2)
        master.read(data3, delay=5)
        await master.drain()
        assert checker.reads[-1][0] == max(checker.aw[-1][0], checker.w[-1][0]) + 1, "second read misplaced"
        assert checker.reads[-1][3] == value, "read after the later handshake missed the write"
        assert checker.reads[-2][3] != value, "read between the address and the data saw the write"
    await finish(dut, master, checker, image)


@cocotb.test()
async def test_port_back_to_back(dut):
    """Valids and response readies held high: a write every third cycle and a read every third cycle, the two
    channels together, and each write seen by the reads after it."""
    master, checker, image = await begin(dut)
    rng = random.Random(13)
    await master.next_cycle()
    names = SCRATCH[:8]
    for name in names:
        master.write(regs.BY_NAME[name].offset, rng.getrandbits(32))
    await master.drain()
    spacing = {cycle - before for (before, *_), (cycle, *_) in zip(checker.aw, checker.aw[1:])}
    assert spacing == {3}, f"back-to-back writes {sorted(spacing)} cycles apart"

    for name in names:
        master.read(regs.BY_NAME[name].offset)
    await master.drain()
    spacing = {cycle - before for (before, *_), (cycle, *_) in zip(checker.ar[-8:], checker.ar[-7:])}
    assert spacing == {3}, f"back-to-back reads {sorted(spacing)} cycles apart"

    # Writes and reads of the same registers, both channels busy together
    first_write, first_read = len(checker.aw), len(checker.ar)
    for round_index in range(12):
        name = names[round_index % 4]
        master.write(regs.BY_NAME[name].offset, rng.getrandbits(32))
        master.read(regs.BY_NAME[names[(round_index + 1) % 4]].offset)
    await master.drain()
    writes = [cycle for cycle, _ in checker.aw[first_write:]]
    reads = [cycle for cycle, _ in checker.ar[first_read:]]
    assert writes == reads == [writes[0] + 3 * k for k in range(12)],         f"writes in cycles {writes}, reads in cycles {reads}, expected every third cycle from {writes[0]}"
    dut._log.info("writes and reads every third cycle, side by side")
    await finish(dut, master, checker, image)


@cocotb.test()
async def test_port_response_held(dut):
    """bready and rready held low: the responses wait unchanged, and the next write or read is not taken until
    the cycle after the response is."""
    master, checker, image = await begin(dut)
    await master.next_cycle()
    data0, data1 = regs.BY_NAME["TBL_DATA0"].offset, regs.BY_NAME["TBL_DATA1"].offset
    for hold in (1, 2, 5, 9):
        master.hold_ready("b", hold)
        master.write(data0, 0x1000 + hold)
        master.write(data1, 0x2000 + hold)
        master.read(data0, delay=1)
        await master.drain()
        first_response = checker.b[-2][0]
        second_address = checker.aw[-1][0]
        assert first_response == checker.aw[-2][0] + 2 + hold, f"bready low {hold}: response in {first_response}"
        assert second_address == first_response + 1,             f"bready low {hold}: next write taken in cycle {second_address}, response taken in {first_response}"
        assert checker.w[-1][0] == second_address, "data of the next write taken apart from its address"
        assert checker.reads[-1][3] == 0x1000 + hold, "read beside a held write response"

        master.hold_ready("r", hold)
        master.read(data0)
        master.read(data1)
        master.write(data0, 0x3000 + hold, aw_delay=1, w_delay=1)
        await master.drain()
        first_response = checker.r[-2][0]
        assert first_response == checker.ar[-2][0] + 2 + hold, f"rready low {hold}: response in {first_response}"
        assert checker.ar[-1][0] == first_response + 1,             f"rready low {hold}: next read taken in cycle {checker.ar[-1][0]}, response taken in {first_response}"
        assert checker.writes[-1][0] == checker.ar[-2][0] + 1, "write waited for a held read response"
        dut._log.info("responses held %d cycles, the next access of the channel taken the cycle after", hold)

    # Addresses offered while a write waits for its data are taken one at a time
    master.send("aw", awaddr=data0)
    master.send("aw", awaddr=data1)
    master.writes += 2
    await master.next_cycle(6)
    assert len(checker.aw) == len(checker.w) + 1, "a second address taken while the first waits for data"
    master.send("w", wdata=0xA1, wstrb=0xF)
    master.send("w", wdata=0xB2, wstrb=0xF)
    await master.drain()
    assert [record[1:3] for record in checker.writes[-2:]] == [[data0, 0xA1], [data1, 0xB2]]
    assert checker.aw[-1][0] == checker.b[-2][0] + 1, "second address not taken the cycle after the response"

    # And data offered ahead of its address likewise
    master.send("w", wdata=0xC3, wstrb=0xF)
    master.send("w", wdata=0xD4, wstrb=0xF)
    master.writes += 2
    await master.next_cycle(6)
    assert len(checker.w) == len(checker.aw) + 1, "a second data beat taken while the first waits for its address"
    master.send("aw", awaddr=data0)
    master.send("aw", awaddr=data1)
    await master.drain()
    assert [record[1:3] for record in checker.writes[-2:]] == [[data0, 0xC3], [data1, 0xD4]]
    assert await read_back(master, checker, ["TBL_DATA0", "TBL_DATA1"]) == [0xC3, 0xD4]
    dut._log.info("writes taken one at a time on either channel")
    await finish(dut, master, checker, image)


@cocotb.test()
async def test_port_read_write_together(dut):
    """A read and a write in the same cycle, to other registers and to the same one."""
    master, checker, image = await begin(dut)
    rng = random.Random(17)
    await master.next_cycle()
    data4, data5 = regs.BY_NAME["TBL_DATA4"].offset, regs.BY_NAME["TBL_DATA5"].offset
    for round_index in range(6):
        target = data4 if round_index % 2 else data5
        master.write(data4, rng.getrandbits(32))
        master.read(target)
        await master.drain()
        assert checker.writes[-1][0] == checker.reads[-1][0], "write and read not taken together"
        assert checker.b[-1][0] == checker.r[-1][0], "responses of a write and a read taken together came apart"
    dut._log.info("read and write taken together, to the same register and to another")
    await finish(dut, master, checker, image)


@cocotb.test()
async def test_port_slverr(dut):
    """Unmapped addresses answer SLVERR with the usual timing, a read returns 0, and no register changes."""
    master, checker, image = await begin(dut)
    rng = random.Random(19)
    await master.next_cycle()
    for index, address in enumerate(UNMAPPED):
        master.write(address | (index & 3), rng.getrandbits(32), aw_delay=index % 3, w_delay=(index + 1) % 3)
        master.read(address | (index & 3), delay=index % 2)
        master.write(regs.BY_NAME[SCRATCH[index % 6]].offset, rng.getrandbits(32))
    await master.drain()
    assert [resp for _, resp in checker.b] == [SLVERR, OKAY] * len(UNMAPPED), "write responses out of place"
    assert all(read[3:] == [0, SLVERR] for read in checker.reads), "unmapped read answered"
    await read_back(master, checker, SCRATCH[:6])
    dut._log.info("%d unmapped addresses answered SLVERR", len(UNMAPPED))
    await finish(dut, master, checker, image)


@cocotb.test()
async def test_port_strobes(dut):
    """Every byte strobe pattern on full-width registers, with the data ahead of, with or behind its address."""
    master, checker, image = await begin(dut)
    rng = random.Random(23)
    await master.next_cycle()
    names = ["TBL_DATA0", "TBL_DATA1", "TBL_DATA2", "HASH_SEED_LO", "HASH_SEED_HI", "LANE_FILTER0"]
    for strobe in range(16):
        for name in names:
            master.write(regs.BY_NAME[name].offset | rng.randrange(4), rng.getrandbits(32), strobe,
                         aw_delay=rng.randrange(3), w_delay=rng.randrange(3))
        await read_back(master, checker, names)
    dut._log.info("16 strobe patterns on %d registers", len(names))
    await finish(dut, master, checker, image)


@cocotb.test()
async def test_port_random(dut):
    """Random writes and reads with random gaps, orders, strobes, prot, address low bits and response readies."""
    master, checker, image = await begin(dut)
    rng = random.Random(29)
    await master.next_cycle()
    addresses = ([regs.BY_NAME[name].offset for name in SCRATCH] + [regs.BY_NAME["ID"].offset,
                 regs.BY_NAME["BUILD"].offset] + UNMAPPED[:6])
    for step in range(400):
        if rng.random() < 0.6:
            master.write(rng.choice(addresses) | rng.randrange(4), rng.getrandbits(32), rng.randrange(16),
                         aw_delay=rng.choice([0, 0, 1, 2, 4]), w_delay=rng.choice([0, 0, 1, 2, 4]),
                         prot=rng.randrange(8))
        if rng.random() < 0.6:
            master.read(rng.choice(addresses) | rng.randrange(4), delay=rng.choice([0, 0, 1, 3]),
                        prot=rng.randrange(8))
        if rng.random() < 0.1:
            master.hold_ready(rng.choice("br"), rng.randrange(1, 6))
        await master.next_cycle(rng.randrange(0, 4))
    await master.drain(limit=4000)
    dut._log.info("random traffic: %s", checker.summary())
    await finish(dut, master, checker, image)
