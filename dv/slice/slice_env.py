"""Drivers and monitors for the leg state and fan-out testbench."""

import random
from collections import deque

from cocotb import start_soon
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

import ecc
from slice_model import (
    ECC_GAP, ECC_REPORT, EV, GAP_NOTE, HOST_READ, HOST_REQ, HOST_RSP, HOST_WRITE, LEG_VIEW, LEG_WORD, SLOT_FREE, TBL_LEG_BASIS,
    TBL_LEG_CONFIG, TBL_LEG_STATE, TBL_LIST0, TBL_LIST1, UPD, WALK, BASIS_BITS, Bank, LegModel, Lists, PassModel)

CONFIG_CODE_W = ecc.code_width(ecc.LEG_CONFIG)
BASIS_CODE_W = ecc.code_width(BASIS_BITS)


class Watchdog(Exception):
    pass


class SliceEnv:
    """Clock, reset, record driver, host windows and monitors of both units."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.slots = [SLOT_FREE] * 8
        self.records = deque()
        self.walks = []
        self.updates = []
        self.first_walk_valid = None
        self.first_upd_valid = None
        self.inhibits = []
        self.events = {}
        self.ready_probability = [1.0, 1.0]
        self.stall_until = 0
        self.model = LegModel()
        self.scrub = PassModel()
        self.read_waited = None
        self.lists = Lists()
        self.bank = None
        self.accepted = []
        self.reports = []
        self.gap_requests = []
        self.host_taken = None

    # Clock and reset

    async def start(self, prescale=0xFFFF):
        dut = self.dut
        start_soon(Clock(dut.clk, 10, unit="ns").start())
        for name in ("rec_valid", "rec_data", "gap_valid", "gap_data", "leg_req_valid", "leg_req",
                     "fan_req_valid", "fan_req", "scrub_pass_open", "scrub_pass", "scrub_req_valid", "scrub_req_leg", "set_sel",
                     "swap_active", "gap_sweep", "sweep_token", "epoch", "slot_state"):
            getattr(dut, name).value = 0
        dut.ecc_gap_ready.value = 1
        dut.time_prescale.value = prescale
        dut.upd0_ready.value = 1
        dut.upd1_ready.value = 1
        await self.reset()
        start_soon(self._monitor())
        start_soon(self._drive_records())
        await self.wait_init()

    async def reset(self, cycles=4):
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    async def wait_init(self, limit=7000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if self.dut.leg_init_done.value == 1 and self.dut.fan_init_done.value == 1:
                return
        raise Watchdog("init sweep did not finish")

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    # Speculation slots

    def set_slot(self, slot, state):
        self.slots[slot] = state
        value = 0
        for index, slot_state in enumerate(self.slots):
            value |= slot_state << (2 * index)
        self.dut.slot_state.value = value

    # Records

    def send(self, record):
        self.records.append(record)

    async def _drive_records(self):
        dut = self.dut
        current = None
        while True:
            await RisingEdge(dut.clk)
            if current is not None and dut.rec_valid.value == 1 and dut.rec_ready.value == 1:
                current.accepted_at = self.cycle
                self.accepted.append(current)
                current = None
            if current is None and self.records:
                current = self.records.popleft()
                current.accepted_at = None
                dut.rec_data.value = current.word()
            dut.rec_valid.value = int(current is not None)

    async def drain_records(self, limit=20000):
        for _ in range(limit):
            if not self.records and int(self.dut.rec_valid.value) == 0:
                return
            await RisingEdge(self.dut.clk)
        raise Watchdog("records not accepted")

    def note_gap(self, venue, channel, epoch):
        self.dut.gap_data.value = GAP_NOTE.pack(channel=(venue << 6) | channel, epoch=epoch)
        self.dut.gap_valid.value = 1

    async def pulse_gap(self, venue, channel, epoch):
        self.note_gap(venue, channel, epoch)
        await RisingEdge(self.dut.clk)
        self.dut.gap_valid.value = 0

    # Monitors of walks and updates, with random backpressure on the updates

    async def _monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if dut.rst_n.value == 0:
                continue
            if dut.walk_valid.value == 1:
                if self.first_walk_valid is None:
                    self.first_walk_valid = self.cycle
                if dut.walk_ready.value == 1:
                    walk = WALK.unpack(dut.walk_data.value.to_unsigned())
                    walk["cycle"] = self.cycle
                    self.walks.append(walk)
            for port, (valid, ready, data) in enumerate(
                    ((dut.upd0_valid, dut.upd0_ready, dut.upd0_data),
                     (dut.upd1_valid, dut.upd1_ready, dut.upd1_data))):
                if valid.value == 1:
                    if self.first_upd_valid is None:
                        self.first_upd_valid = self.cycle
                    if ready.value == 1:
                        update = UPD.unpack(data.value.to_unsigned())
                        update["port"] = port
                        update["cycle"] = self.cycle
                        self.updates.append(update)
                        if self.bank is not None:
                            self.bank.apply(update)
            if dut.inhibit_valid.value == 1:
                self.inhibits.append((self.cycle, dut.inhibit_epoch.value.to_unsigned()))
            for report in self._reports(dut.ecc_report.value):
                if report["valid"]:
                    report["cycle"] = self.cycle
                    self.reports.append(report)
            if dut.ecc_gap_valid.value == 1 and dut.ecc_gap_ready.value == 1:
                request = ECC_GAP.unpack(dut.ecc_gap_data.value.to_unsigned())
                request["cycle"] = self.cycle
                self.gap_requests.append(request)
            events = dut.events.value.to_unsigned()
            for bit in range(len(EV)):
                if events >> bit & 1:
                    self.events[bit] = self.events.get(bit, 0) + 1
            stalled = self.cycle < self.stall_until
            dut.upd0_ready.value = int(not stalled and self.rng.random() < self.ready_probability[0])
            dut.upd1_ready.value = int(not stalled and self.rng.random() < self.ready_probability[1])

    @staticmethod
    def _reports(value):
        """Unpack the report slots. A slot that is not valid may carry an unknown address."""
        text = str(value)
        width = ECC_REPORT.width
        reports = []
        for index in range(len(text) // width):
            field = text[len(text) - (index + 1) * width:len(text) - index * width]
            assert field[0] in "01", "report valid is unknown"
            reports.append(ECC_REPORT.unpack(int(field, 2)) if field[0] == "1" else {"valid": 0})
        return reports

    def event_count(self, name):
        return self.events.get(EV[name], 0)

    # Host windows

    async def host(self, unit, op, table, addr, wdata=0, flips=(), limit=400):
        """Run one table command; flips lists one or two code word bits that a write flips."""
        dut = self.dut
        valid = getattr(dut, f"{unit}_req_valid")
        ready = getattr(dut, f"{unit}_req_ready")
        rsp_valid = getattr(dut, f"{unit}_rsp_valid")
        rsp = getattr(dut, f"{unit}_rsp")
        flip = {}
        if flips:
            flip = {"flip_valid": 1, "flip_two": int(len(flips) > 1), "flip_bit0": flips[0],
                    "flip_bit1": flips[-1]}
        getattr(dut, f"{unit}_req").value = HOST_REQ.pack(op=op, table=table, addr=addr, wdata=wdata, **flip)
        valid.value = 1
        for _ in range(limit):
            await RisingEdge(dut.clk)
            if ready.value == 1:
                break
        else:
            raise Watchdog(f"{unit} host command not taken")
        valid.value = 0
        self.host_taken = self.cycle
        for _ in range(limit):
            if rsp_valid.value == 1:
                return HOST_RSP.unpack(self._resolve_rsp(unit, rsp.value))
            await RisingEdge(dut.clk)
        raise Watchdog(f"{unit} host command not answered")

    @staticmethod
    def _resolve_rsp(unit, value):
        """The fan-out engine does not drive ecc_error yet, so that one bit of its answer reads as 0."""
        text = str(value)
        if unit == "fan" and text[0] not in "01":
            text = "0" + text[1:]
        assert set(text) <= set("01"), f"{unit} answer is not resolved: {text}"
        return int(text, 2)

    # Stored code words of leg state, read and written through the RAM models

    def state_code(self, leg):
        return int(self.dut.u_leg.u_state.mem[leg].value)

    def set_state_code(self, leg, word):
        self.dut.u_leg.u_state.mem[leg].value = word

    def config_code(self, leg):
        return int(self.dut.u_leg.u_config.mem[leg].value)

    def set_config_code(self, leg, word):
        self.dut.u_leg.u_config.mem[leg].value = word

    def basis_code(self, leg):
        return self.config_code(leg) >> CONFIG_CODE_W & ((1 << BASIS_CODE_W) - 1)

    def set_basis_code(self, leg, word):
        low = self.config_code(leg) & ((1 << CONFIG_CODE_W) - 1)
        self.set_config_code(leg, low | word << CONFIG_CODE_W)

    def plant(self, memory, leg, *bits):
        """Flip bits of a stored leg state (state), configuration (config) or basis (basis) code word."""
        if memory == "state":
            self.set_state_code(leg, ecc.flip(self.state_code(leg), *bits))
        elif memory == "basis":
            self.set_basis_code(leg, ecc.flip(self.basis_code(leg), *bits))
        else:
            self.set_config_code(leg, ecc.flip(self.config_code(leg), *bits))

    async def write_config(self, leg, cfg):
        self.model.cfg[leg] = cfg
        rsp = await self.host("leg", HOST_WRITE, TBL_LEG_CONFIG, leg, cfg.word())
        assert rsp["error"] == 0

    async def write_reference(self, leg, price, valid=1):
        state = self.model.leg(leg)
        state.ref, state.ref_valid = price, valid
        word = LEG_WORD.pack(ref=price, ref_valid=valid)
        return await self.host("leg", HOST_WRITE, TBL_LEG_STATE, leg, word)

    async def write_basis(self, leg, value, flips=(), limit=400, model=True):
        """Write a leg's basis; unless told otherwise, the model takes it when the slice does."""
        rsp = await self.host("leg", HOST_WRITE, TBL_LEG_BASIS, leg, value & 0xFFFFFFFF, flips=flips, limit=limit)
        if model and not rsp["error"]:
            self.model.basis[leg] = value
        return rsp

    async def read_basis(self, leg):
        rsp = await self.host("leg", HOST_READ, TBL_LEG_BASIS, leg)
        value = rsp["rdata"] & 0xFFFFFFFF
        rsp["basis"] = value - (1 << 32) if value >> 31 else value
        return rsp

    async def read_state(self, leg):
        rsp = await self.host("leg", HOST_READ, TBL_LEG_STATE, leg)
        assert rsp["error"] == 0
        word = LEG_WORD.unpack(rsp["rdata"])
        word["in_buffer"] = rsp["rdata"] >> 166 & 1
        return word

    async def load_lists(self, set_index=0):
        pointers, rows = self.lists.layout()
        table = TBL_LIST0 if set_index == 0 else TBL_LIST1
        for row, word in rows.items():
            rsp = await self.host("fan", HOST_WRITE, table, row, word)
            assert rsp["error"] == 0
        return pointers

    async def scrub_read(self, leg, limit=200, align=False):
        """Read a leg as the scrubber does and return its view; read_waited keeps the cycles it waited."""
        dut = self.dut
        if align:
            await RisingEdge(dut.clk)
        dut.scrub_req_leg.value = leg
        dut.scrub_req_valid.value = 1
        waited = 0
        for _ in range(limit):
            await RisingEdge(dut.clk)
            if dut.scrub_req_ready.value == 1:
                break
            waited += 1
        else:
            raise Watchdog("scrub read not taken")
        dut.scrub_req_valid.value = 0
        self.scrub.read(leg)
        for _ in range(limit):
            if dut.scrub_rsp_valid.value == 1:
                self.read_waited = waited
                return LEG_VIEW.unpack(dut.scrub_rsp.value.to_unsigned())
            await RisingEdge(dut.clk)
        raise Watchdog("scrub read not answered")

    async def open_pass(self, number):
        """Open a scrub pass, or start a new one under another number."""
        self.dut.scrub_pass.value = number
        self.dut.scrub_pass_open.value = 1
        self.scrub.start(number)
        await self.cycles(2)

    async def close_pass(self):
        self.dut.scrub_pass_open.value = 0
        self.scrub.close()
        await self.cycles(2)

    # Quiescence

    def busy(self):
        dut = self.dut
        return (dut.leg_busy.value.to_unsigned() or dut.fan_busy.value.to_unsigned()
                or dut.walk_valid.value == 1 or dut.upd0_valid.value == 1 or dut.upd1_valid.value == 1
                or dut.u_leg.u_buffer.valid_q.value.to_unsigned() != 0)

    async def settle(self, quiet=24, limit=40000):
        """Wait until nothing is held in either unit for `quiet` cycles."""
        calm = 0
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if self.records or self.dut.rec_valid.value == 1 or self.busy():
                calm = 0
            else:
                calm += 1
                if calm >= quiet:
                    return
        raise Watchdog("slice did not settle")

    def new_bank(self):
        self.bank = Bank(self.lists)
        return self.bank
