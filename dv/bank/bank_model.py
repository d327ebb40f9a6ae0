"""Accumulator bank reference model, exact in Python integers."""

import copy
from dataclasses import dataclass, field

from bank_layouts import ENTRY_ETF, ENTRY_FX, FX_GROUPS, RATE_ONE
from bank_types import (ACC_BITS, BG_INIT, COV_BITS, CRIT_BITS, FIX_ABORT, FIX_CHECK, FIX_OPEN, SLOT_COUNT_BITS,
                        SLOTS, UPD_BASIS, UPD_FIX, UPD_TICK, UPD_UNDO, slot_counts, to_signed, to_unsigned)

ROWS = 128
BANKS = 8
RELEASE_WINDOW = 8
RATE_BITS = 32


@dataclass
class Group:
    """Values of one currency group, modulo 2^80, and its rates as stored (the dollar group keeps zeros)."""
    bid: int = 0
    ask: int = 0
    rate_bid: int = 0
    rate_ask: int = 0

    def rates(self, group):
        return (RATE_ONE, RATE_ONE) if group == 0 else (self.rate_bid, self.rate_ask)


def new_groups():
    return [Group() for _ in range(FX_GROUPS)]


@dataclass
class Basket:
    groups: list = field(default_factory=new_groups)
    scaled_bid: int = 0
    scaled_ask: int = 0
    raw_bid: int = 0
    raw_ask: int = 0
    coverage: int = 0
    bad_critical: int = 0
    counts: list = field(default_factory=lambda: [0] * SLOTS)
    mask: int = 0
    rebuilding: bool = False

    # The dollar group under the names the tests of single-currency baskets use
    @property
    def nav_bid(self):
        return self.groups[0].bid

    @nav_bid.setter
    def nav_bid(self, value):
        self.groups[0].bid = value

    @property
    def nav_ask(self):
        return self.groups[0].ask

    @nav_ask.setter
    def nav_ask(self, value):
        self.groups[0].ask = value

    def pending(self):
        return sum(1 << slot for slot in range(SLOTS) if (self.mask >> slot) & 1 and self.counts[slot])

    def etf(self):
        return (self.scaled_bid, self.scaled_ask, self.raw_bid, self.raw_ask)

    def group_view(self, group):
        values = self.groups[group]
        rate_bid, rate_ask = values.rates(group)
        return {
            "nav_bid": to_signed(values.bid, ACC_BITS),
            "nav_ask": to_signed(values.ask, ACC_BITS),
            "rate_bid": rate_bid,
            "rate_ask": rate_ask,
        }

    def evaluation(self, kind, basket, order, group=0, refresh_only=0, clear_groups=0):
        return {
            "kind": kind,
            "basket": basket,
            "group": group,
            "refresh_only": refresh_only,
            "clear_groups": clear_groups,
            **self.group_view(group),
            "etf_scaled_bid": self.scaled_bid,
            "etf_scaled_ask": self.scaled_ask,
            "etf_raw_bid": self.raw_bid,
            "etf_raw_ask": self.raw_ask,
            "coverage": self.coverage,
            "bad_critical": self.bad_critical,
            "slot_mask": self.mask,
            "slot_pending": self.pending(),
            "rebuilding": int(self.rebuilding),
            "order": order,
        }


@dataclass
class CaptureGroup:
    bid: int = 0
    ask: int = 0
    rates_written: bool = False
    rate_bid: int = 0
    rate_ask: int = 0


@dataclass
class Capture:
    """Changes of the pass basket made by marked updates since the open."""
    groups: list = field(default_factory=lambda: [CaptureGroup() for _ in range(FX_GROUPS)])
    coverage: int = 0
    bad_critical: int = 0
    etf_written: bool = False
    etf: tuple = (0, 0, 0, 0)
    slot_change: list = field(default_factory=lambda: [0] * SLOTS)

    # The dollar group's captured values, as the single-currency tests name them
    @property
    def nav_bid(self):
        return self.groups[0].bid

    @property
    def nav_ask(self):
        return self.groups[0].ask


def entry_of(upd):
    if "entry" in upd:
        return upd["entry"]
    return ENTRY_ETF if upd.get("etf", 0) else 0


def apply_update(row, upd):
    """Apply one update to a basket and return its changes as a capture of one update."""
    kind = upd["kind"]
    entry = entry_of(upd)
    group = upd.get("group", 0)
    change = Capture()
    prod_bid = to_signed(upd["prod_bid"], 65)
    prod_ask = to_signed(upd["prod_ask"], 65)
    writes = kind in (UPD_TICK, UPD_UNDO, UPD_BASIS)
    if entry == ENTRY_ETF:
        if writes:
            change.etf_written = True
            change.etf = (to_unsigned(prod_bid, 64), to_unsigned(prod_ask, 64), to_unsigned(upd["raw_bid"], 32),
                          to_unsigned(upd["raw_ask"], 32))
            row.scaled_bid, row.scaled_ask, row.raw_bid, row.raw_ask = change.etf
    elif entry == ENTRY_FX:
        # The dollar group has no stored rates
        if writes and group != 0:
            rates = (to_unsigned(upd["raw_bid"], RATE_BITS), to_unsigned(upd["raw_ask"], RATE_BITS))
            changed = change.groups[group]
            changed.rates_written = True
            changed.rate_bid, changed.rate_ask = rates
            row.groups[group].rate_bid, row.groups[group].rate_ask = rates
    else:
        change.groups[group].bid = prod_bid
        change.groups[group].ask = prod_ask
        values = row.groups[group]
        values.bid = to_unsigned(values.bid + prod_bid, ACC_BITS)
        values.ask = to_unsigned(values.ask + prod_ask, ACC_BITS)
    change.coverage = to_signed(upd["cov"], 33)
    change.bad_critical = to_signed(upd["crit"], 2)
    row.coverage = to_unsigned(row.coverage + change.coverage, COV_BITS)
    row.bad_critical = to_unsigned(row.bad_critical + change.bad_critical, CRIT_BITS)
    # A basis update belongs to no frame, so it counts for no slot
    if kind != UPD_BASIS and (order_of(upd)["spec"] or kind == UPD_UNDO):
        slot = order_of(upd)["slot"]
        if not (row.mask >> slot) & 1:
            row.counts[slot] = 0
        step = -1 if kind == UPD_UNDO else (1 if kind == UPD_TICK else 0)
        step = step if upd.get("slot_first", 1) else 0
        change.slot_change[slot] = step
        row.counts[slot] = to_unsigned(row.counts[slot] + step, SLOT_COUNT_BITS)
        row.mask |= 1 << slot
    return change


def order_of(upd):
    return upd["order"]


def command_group(cmd, group):
    """The recomputed values and rates of one group of a check command."""
    if "groups" in cmd:
        return cmd["groups"][group]
    return {"nav_bid": 0, "nav_ask": 0, "rate_bid": 0, "rate_ask": 0}


class BankModel:
    def __init__(self, bank):
        self.bank = bank
        self.rows = [Basket() for _ in range(ROWS)]
        self.capturing = False
        self.pass_basket = 0
        self.pass_number = 0
        self.capture = Capture()
        self.captured = 0
        self.releases = [[] for _ in range(SLOTS)]

    def row_of(self, basket):
        assert basket % BANKS == self.bank, f"basket {basket} is not in bank {self.bank}"
        return basket // BANKS

    def snapshot(self, basket):
        return copy.deepcopy(self.rows[self.row_of(basket)])

    def update(self, upd):
        """Apply one update and return the evaluation the bank must send."""
        row = self.rows[self.row_of(upd["basket"])]
        change = apply_update(row, upd)
        mark = upd.get("mark", {"valid": 0, "pass": 0})
        if self.capturing and upd["basket"] == self.pass_basket and mark["valid"] and \
                mark["pass"] == self.pass_number:
            capture = self.capture
            for held, changed in zip(capture.groups, change.groups):
                held.bid = to_unsigned(held.bid + changed.bid, ACC_BITS)
                held.ask = to_unsigned(held.ask + changed.ask, ACC_BITS)
                if changed.rates_written:
                    held.rates_written = True
                    held.rate_bid, held.rate_ask = changed.rate_bid, changed.rate_ask
            capture.coverage = to_unsigned(capture.coverage + change.coverage, COV_BITS)
            capture.bad_critical = to_unsigned(capture.bad_critical + change.bad_critical, CRIT_BITS)
            if change.etf_written:
                capture.etf_written = True
                capture.etf = change.etf
            for slot in range(SLOTS):
                capture.slot_change[slot] = to_unsigned(capture.slot_change[slot] + change.slot_change[slot],
                                                        SLOT_COUNT_BITS)
            self.captured += 1
        return row.evaluation(upd["kind"], upd["basket"], upd["order"], group=upd.get("group", 0))

    def dropped(self, offered, applied):
        """Slots whose read counts a check ignores. A slot is dropped when it was released in the RELEASE_WINDOW
        cycles before the check was first offered, or at any time from then until the check is applied."""
        slots = 0
        for slot, releases in enumerate(self.releases):
            if any(offered - RELEASE_WINDOW <= cycle <= applied for cycle in releases):
                slots |= 1 << slot
        return slots

    def released_between(self, first, last):
        """Slots released in cycles first to last."""
        slots = 0
        for slot, releases in enumerate(self.releases):
            if any(first <= cycle <= last for cycle in releases):
                slots |= 1 << slot
        return slots

    def fix(self, cmd, epoch, cycle, offered=None):
        """Apply one pass command in the given cycle, offered to the bank in the cycle given, and return the
        evaluations it makes (a list, one per group of a check) and its answer. The check compares the row fields
        in its first group's access, applied in the given cycle, and group g a cycle later per group."""
        row = self.rows[self.row_of(cmd["basket"])]
        op = cmd["op"]
        if op == FIX_OPEN:
            self.capturing = True
            self.pass_basket = cmd["basket"]
            self.pass_number = cmd["pass"]
            self.capture = Capture()
            if cmd.get("swap", 0):
                row.rebuilding = True
            return [], {"op": op, "mismatch": 0, "rebuild": int(row.rebuilding)}
        if op == FIX_ABORT:
            self.capturing = False
            return [], {"op": op, "mismatch": 0, "rebuild": 0}
        assert op == FIX_CHECK, f"unknown pass command {op}"
        dropped = 0
        if self.capturing and cmd["basket"] == self.pass_basket and cmd["pass"] == self.pass_number:
            held = self.capture
            dropped = self.dropped(cycle if offered is None else offered, cycle)
        else:
            held = Capture()
        target_coverage = to_unsigned(cmd["coverage"] + held.coverage, COV_BITS)
        target_critical = to_unsigned(cmd["bad_critical"] + held.bad_critical, CRIT_BITS)
        if held.etf_written:
            target_etf = held.etf
        else:
            target_etf = (to_unsigned(cmd["etf_scaled_bid"], 64), to_unsigned(cmd["etf_scaled_ask"], 64),
                          to_unsigned(cmd["etf_raw_bid"], 32), to_unsigned(cmd["etf_raw_ask"], 32))
        targets = []
        for group in range(FX_GROUPS):
            given = command_group(cmd, group)
            captured = held.groups[group]
            target = Group(to_unsigned(given["nav_bid"] + captured.bid, ACC_BITS),
                           to_unsigned(given["nav_ask"] + captured.ask, ACC_BITS))
            if group == 0:
                target.rate_bid = target.rate_ask = 0
            elif captured.rates_written:
                target.rate_bid, target.rate_ask = captured.rate_bid, captured.rate_ask
            else:
                target.rate_bid = to_unsigned(given["rate_bid"], RATE_BITS)
                target.rate_ask = to_unsigned(given["rate_ask"], RATE_BITS)
            targets.append(target)
        mismatch = (row.coverage, row.bad_critical, row.etf()) != (target_coverage, target_critical, target_etf) \
            or row.groups != targets
        # A swap's check and any check of a rebuilding basket rebuild the row
        swap = cmd.get("swap", 0) or row.rebuilding
        row.groups = targets
        row.coverage, row.bad_critical = target_coverage, target_critical
        row.scaled_bid, row.scaled_ask, row.raw_bid, row.raw_ask = target_etf
        if swap:
            given = slot_counts(cmd.get("slot_count", 0))
            for slot in range(SLOTS):
                if (dropped >> slot) & 1:
                    given[slot] = 0
                row.counts[slot] = to_unsigned(given[slot] + held.slot_change[slot], SLOT_COUNT_BITS)
                if row.counts[slot]:
                    row.mask |= 1 << slot
            row.rebuilding = False
        self.capturing = False
        order = {"spec": 0, "slot": 0, "epoch": epoch, "tag": 0}
        evaluations = []
        for group in range(FX_GROUPS):
            evaluation = row.evaluation(UPD_FIX, cmd["basket"], order, group=group,
                                        refresh_only=int(group != FX_GROUPS - 1))
            # A slot released after the first access leaves the masks of the later ones
            evaluation["released_after"] = (cycle, group)
            evaluations.append(evaluation)
        return evaluations, {"op": op, "mismatch": int(mismatch), "rebuild": int(bool(swap))}

    def rebuild_all(self):
        for row in self.rows:
            row.rebuilding = True

    def background(self, req, epoch=0):
        """Apply one background request and return the response it must give and the evaluation it makes."""
        row = self.rows[req["row"]]
        evaluation = None
        if req["op"] == BG_INIT:
            cash = to_unsigned(to_signed(req.get("cash", 0), 64), ACC_BITS)
            self.rows[req["row"]] = row = Basket(bad_critical=to_unsigned(req.get("bad_critical", 0), CRIT_BITS),
                                                 rebuilding=bool(req.get("rebuilding", 0)))
            row.groups[0].bid = row.groups[0].ask = cash
            order = {"spec": 0, "slot": 0, "epoch": epoch, "tag": 0}
            evaluation = row.evaluation(UPD_FIX, req["row"] * BANKS + self.bank, order, group=0, refresh_only=1,
                                        clear_groups=1)
        response = {
            **row.group_view(req.get("group", 0)),
            "etf_scaled_bid": row.scaled_bid,
            "etf_scaled_ask": row.scaled_ask,
            "etf_raw_bid": row.raw_bid,
            "etf_raw_ask": row.raw_ask,
            "coverage": row.coverage,
            "bad_critical": row.bad_critical,
            "counts": list(row.counts),
            "slot_mask": row.mask,
            "rebuilding": int(row.rebuilding),
        }
        return response, evaluation

    def release(self, slots, cycle):
        """Free slots in every mask and restart their count changes in the open pass. A check that meets the
        release (see dropped) ignores the slots' read counts, because the scrubber restarts its own read count only
        a few cycles after the release."""
        for row in self.rows:
            row.mask &= ~slots
        for slot in range(SLOTS):
            if (slots >> slot) & 1:
                self.capture.slot_change[slot] = 0
                self.releases[slot].append(cycle)
