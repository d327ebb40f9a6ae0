"""Crossbar update format and cycle model used to size the side-buffer pool."""

import random
from collections import deque

PORTS = 8
BANKS = 8
EPOCHS = 4
OUT_DEPTH = 3

UPD_TICK, UPD_UNDO, UPD_STATUS, UPD_FIX, UPD_BASIS = range(5)

# Fields of upd_t, most significant first
UPD_FIELDS = [
    ("kind", 3),
    ("basket", 10),
    ("entry", 2),
    ("group", 3),
    ("prod_bid", 65),
    ("prod_ask", 65),
    ("raw_bid", 32),
    ("raw_ask", 32),
    ("cov", 33),
    ("crit", 2),
    ("spec", 1),
    ("slot", 3),
    ("epoch", 2),
    ("tag", 8),
    ("slot_first", 1),
    ("mark_valid", 1),
    ("mark_pass", 4),
]
UPD_W = sum(width for _, width in UPD_FIELDS)
UPD_MASK = (1 << UPD_W) - 1


def pack_upd(**fields):
    value = 0
    for name, width in UPD_FIELDS:
        value = (value << width) | (fields.get(name, 0) & ((1 << width) - 1))
    return value


def unpack_upd(value):
    fields = {}
    for name, width in reversed(UPD_FIELDS):
        fields[name] = value & ((1 << width) - 1)
        value >>= width
    return fields


def bank_of(value):
    return unpack_upd(value)["basket"] % BANKS


def wait_bound(inputs, outputs):
    """Cycles a queue head can wait for a bank that stays ready.

    The output pointer passes at most inputs-1 other inputs, and each front
    requester can decline the grant once per other output before it accepts.
    """
    return (outputs - 1) * (inputs * (inputs + 1) // 2 - 1) + inputs + outputs - 2


def ppe(requests, pointer, width):
    """Lowest set index at or above the pointer, else the lowest overall."""
    for offset in range(width):
        index = (pointer + offset) % width
        if requests >> index & 1:
            return index
    return None


class XbarModel:
    """Cycle model of the crossbar: shared pool with spares, iSLIP, output credits."""

    def __init__(self, shared, cap, seed=1, ports=PORTS, banks=BANKS):
        self.ports = ports
        self.banks = banks
        self.shared = shared
        self.cap = cap
        self.rng = random.Random(seed)
        self.voq = [[0] * banks for _ in range(ports)]
        self.spare = [False] * ports
        self.held = [0] * ports
        self.shared_used = 0
        self.rotate = 0
        self.xfer = [None] * banks
        self.out_count = [0] * banks
        self.credit = [0] * banks
        self.grant_ptr = [0] * banks
        self.accept_ptr = [0] * ports
        self.delivered = 0

    def _iterate(self, requests):
        offers = [0] * self.ports
        for bank in range(self.banks):
            column = sum(1 << port for port in range(self.ports) if requests[port] >> bank & 1)
            port = ppe(column, self.grant_ptr[bank], self.ports)
            if port is not None:
                offers[port] |= 1 << bank
        return {port: ppe(offers[port], self.accept_ptr[port], self.banks)
                for port in range(self.ports) if offers[port]}

    def schedule(self, avail):
        requests = [sum(1 << b for b in range(self.banks) if self.voq[p][b] and avail[b])
                    for p in range(self.ports)]
        first = self._iterate(requests)
        taken = sum(1 << bank for bank in first.values())
        second = self._iterate([0 if p in first else requests[p] & ~taken for p in range(self.ports)])
        for port, bank in first.items():
            self.grant_ptr[bank] = (port + 1) % self.ports
            self.accept_ptr[port] = (bank + 1) % self.banks
        return {**first, **second}

    def step(self, offers, bank_ready):
        """Advance one cycle. offers[p] is a bank or None; returns the accepted ports."""
        avail = [self.credit[b] < OUT_DEPTH for b in range(self.banks)]
        match = self.schedule(avail)
        pops = [self.out_count[b] > 0 and bank_ready[b] for b in range(self.banks)]

        # Entries leaving the transfer stage go back to their inputs
        freed = [False] * self.ports
        for bank in range(self.banks):
            if self.xfer[bank] is not None:
                freed[self.xfer[bank]] = True

        taken = [offers[p] is not None and self.spare[p] for p in range(self.ports)]
        need = [not self.spare[p] or offers[p] is not None for p in range(self.ports)]
        room = self.shared - self.shared_used
        order = [(self.rotate + k) % self.ports for k in range(self.ports)]
        alloc = [False] * self.ports
        granted_shared = 0
        for port in order:
            if not need[port] or freed[port]:
                continue
            if self.held[port] == 0:
                alloc[port] = True
            elif self.held[port] < self.cap:
                if granted_shared < room:
                    alloc[port] = True
                granted_shared += 1

        for port in range(self.ports):
            release = freed[port] and not need[port]
            if alloc[port] and self.held[port] >= 1:
                self.shared_used += 1
            if release and self.held[port] >= 2:
                self.shared_used -= 1
            self.held[port] += int(alloc[port]) - int(release)
            kept = self.spare[port] and offers[port] is None
            self.spare[port] = kept or alloc[port] or (freed[port] and need[port])
        self.rotate = (self.rotate + 1) % self.ports

        for port in range(self.ports):
            if taken[port]:
                self.voq[port][offers[port]] += 1
        for port, bank in match.items():
            self.voq[port][bank] -= 1
        for bank in range(self.banks):
            self.out_count[bank] += int(self.xfer[bank] is not None) - int(pops[bank])
            self.credit[bank] += int(bank in match.values()) - int(pops[bank])
            self.delivered += int(pops[bank])
        self.xfer = [None] * self.banks
        for port, bank in match.items():
            self.xfer[bank] = port
        return taken


def saturated_throughput(shared, cap, cycles=3000, warmup=300, seed=1):
    """Fraction of eight updates a cycle delivered with every input backlogged."""
    model = XbarModel(shared, cap, seed=seed)
    rng = random.Random(seed + 7)
    offers = [rng.randrange(BANKS) for _ in range(PORTS)]
    ready = [True] * BANKS
    start = 0
    for cycle in range(cycles + warmup):
        if cycle == warmup:
            start = model.delivered
        taken = model.step(offers, ready)
        offers = [rng.randrange(BANKS) if taken[p] else offers[p] for p in range(PORTS)]
    return (model.delivered - start) / (PORTS * cycles)
