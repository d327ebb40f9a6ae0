"""Driver, sink and scoreboard for the crossbar harness."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from xbar_model import BANKS, EPOCHS, PORTS, UPD_MASK, UPD_W, UPD_TICK, pack_upd, unpack_upd, wait_bound

CLOCK_NS = 10
WATCHDOG_CYCLES = 2000
SEQ_SHIFT = 40


def dut_parameter(dut, name):
    return int(getattr(dut, name).value)


def read_int(handle):
    value = handle.value
    if value.is_resolvable:
        return value.to_unsigned()
    return int(str(value).lower().replace("x", "0").replace("z", "0"), 2)


class Item:
    __slots__ = ("value", "port", "bank", "seq", "epoch", "accepted")

    def __init__(self, value, port, bank, seq, epoch):
        self.value = value
        self.port = port
        self.bank = bank
        self.seq = seq
        self.epoch = epoch
        self.accepted = None


class XbarBench:
    """Drives the eight inputs, sinks the eight banks and checks every delivery.

    Inputs and ready are driven at the falling edge. Ready and valid of the
    crossbar depend on its registers only, so the handshakes of the next rising
    edge are known when the inputs are driven.
    """

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.source = None
        self.bank_ready = None
        self.kind_of = lambda port: UPD_TICK
        self.epoch_of = lambda port: 0
        self.pending = [None] * PORTS
        self.expected = {(p, b): deque() for p in range(PORTS) for b in range(BANKS)}
        self.seq = [0] * PORTS
        self.epoch_held = [0] * EPOCHS
        self.accepted = 0
        self.delivered = 0
        self.delivered_per_port = [0] * PORTS
        self.delivered_per_bank = [0] * BANKS
        self.latencies = []
        self.head_seen = [None] * BANKS
        self.last_grant = {(p, b): -1 for p in range(PORTS) for b in range(BANKS)}
        self.bank_stalled = [False] * BANKS
        self.max_wait = 0
        self.wait_limit = wait_bound(PORTS, BANKS)
        self.quiet = 0

    # Setup

    async def start(self, reset_cycles=3):
        assert len(self.dut.in_data) == PORTS * UPD_W, f"update is {len(self.dut.in_data) // PORTS} bits, model {UPD_W}"
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start())
        self.dut.rst_n.value = 0
        self.dut.in_valid.value = 0
        self.dut.in_data.value = 0
        self.dut.out_ready.value = 0
        for _ in range(reset_cycles):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def make_item(self, port, bank):
        seq = self.seq[port]
        self.seq[port] += 1
        epoch = self.epoch_of(port) % EPOCHS
        rng = self.rng
        value = pack_upd(
            kind=self.kind_of(port),
            basket=rng.randrange(128) * BANKS + bank,
            entry=rng.randrange(3),
            group=rng.getrandbits(3),
            prod_bid=(port << SEQ_SHIFT) | seq,
            prod_ask=rng.getrandbits(65),
            raw_bid=rng.getrandbits(32),
            raw_ask=rng.getrandbits(32),
            cov=rng.getrandbits(33),
            crit=rng.getrandbits(2),
            spec=rng.getrandbits(1),
            slot=rng.getrandbits(3),
            epoch=epoch,
            tag=rng.getrandbits(8),
            slot_first=rng.getrandbits(1),
            mark_valid=rng.getrandbits(1),
            mark_pass=rng.getrandbits(4),
        )
        return Item(value, port, bank, seq, epoch)

    # One cycle

    async def step(self):
        await FallingEdge(self.dut.clk)
        dut = self.dut
        ready = read_int(dut.in_ready)
        out_valid = read_int(dut.out_valid)
        busy = read_int(dut.busy)

        for epoch in range(EPOCHS):
            held = self.epoch_held[epoch] != 0
            assert bool(busy >> epoch & 1) == held, \
                f"cycle {self.cycle}: busy[{epoch}]={busy >> epoch & 1} with {self.epoch_held[epoch]} updates held"

        # Sink the banks
        out_ready = 0
        for bank in range(BANKS):
            if self.bank_ready is None or self.bank_ready(bank):
                out_ready |= 1 << bank
            else:
                self.bank_stalled[bank] = True
        dut.out_ready.value = out_ready
        moved = False
        if out_valid:
            out_data = read_int(dut.out_data)
            for bank in range(BANKS):
                if not out_valid >> bank & 1:
                    continue
                if self.head_seen[bank] is None:
                    self.head_seen[bank] = self.cycle
                if out_ready >> bank & 1:
                    self.check_delivery(bank, out_data >> (bank * UPD_W) & UPD_MASK)
                    moved = True

        # Drive the inputs
        valid = self.drive_offers()
        taken = valid & ready
        for port in range(PORTS):
            if taken >> port & 1:
                item = self.pending[port]
                item.accepted = self.cycle + 1
                self.expected[(port, item.bank)].append(item)
                self.epoch_held[item.epoch] += 1
                self.accepted += 1
                self.pending[port] = None
                moved = True

        self.quiet = 0 if moved else self.quiet + 1
        assert self.quiet < WATCHDOG_CYCLES or not self.outstanding(), \
            f"cycle {self.cycle}: no transfer for {self.quiet} cycles with {self.outstanding()} updates outstanding"
        self.cycle += 1

    def drive_offers(self):
        valid = 0
        data = 0
        for port in range(PORTS):
            if self.pending[port] is None and self.source is not None:
                bank = self.source(port)
                if bank is not None:
                    self.pending[port] = self.make_item(port, bank)
            if self.pending[port] is not None:
                valid |= 1 << port
                data |= self.pending[port].value << (port * UPD_W)
        self.dut.in_valid.value = valid
        if valid:
            self.dut.in_data.value = data
        return valid

    def check_delivery(self, bank, value):
        fields = unpack_upd(value)
        assert fields["basket"] % BANKS == bank, f"basket {fields['basket']} delivered to bank {bank}"
        port = fields["prod_bid"] >> SEQ_SHIFT
        seq = fields["prod_bid"] & ((1 << SEQ_SHIFT) - 1)
        assert port < PORTS, f"bank {bank}: update with unknown input {port}"
        queue = self.expected[(port, bank)]
        assert queue, f"bank {bank}: update {port}:{seq} delivered but none is outstanding"
        item = queue.popleft()
        assert item.value == value, \
            f"bank {bank}: expected update {port}:{item.seq}, got {port}:{seq} (order or payload differs)"

        # Latency and wait of the queue head, timed from the output queue write
        first_seen = self.head_seen[bank]
        self.head_seen[bank] = None
        self.latencies.append(first_seen - item.accepted)
        granted = first_seen - 2
        if not self.bank_stalled[bank]:
            became_head = max(item.accepted, self.last_grant[(port, bank)] + 1)
            wait = granted - became_head
            self.max_wait = max(self.max_wait, wait)
            assert wait <= self.wait_limit, f"input {port} waited {wait} cycles for bank {bank}"
        self.last_grant[(port, bank)] = granted

        self.epoch_held[item.epoch] -= 1
        self.delivered += 1
        self.delivered_per_port[port] += 1
        self.delivered_per_bank[bank] += 1

    # Sequences

    def outstanding(self):
        return sum(len(q) for q in self.expected.values()) + sum(p is not None for p in self.pending)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=3000):
        self.source = None
        self.bank_ready = None
        for _ in range(limit):
            if not self.outstanding():
                break
            await self.step()
        assert not self.outstanding(), f"{self.outstanding()} updates not delivered after {limit} cycles"
        await self.step()
        assert sum(self.epoch_held) == 0

    async def reset(self, cycles=3):
        """Assert reset at this falling edge; everything held is discarded."""
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.cycle += 1
        for queue in self.expected.values():
            queue.clear()
        self.epoch_held = [0] * EPOCHS
        self.head_seen = [None] * BANKS
        self.last_grant = {key: -1 for key in self.last_grant}
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            assert read_int(self.dut.in_ready) == 0, "input ready while in reset"
            assert read_int(self.dut.out_valid) == 0, "output valid while in reset"
            assert read_int(self.dut.busy) == 0, "busy while in reset"

        # Offer on every input in the first cycle after reset
        self.drive_offers()
        self.dut.rst_n.value = 1
