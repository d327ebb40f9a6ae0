"""Accumulator bank reference model, exact in Python integers."""

from dataclasses import dataclass, field

from bank_types import (ACC_BITS, COV_BITS, CRIT_BITS, SLOT_COUNT_BITS, SLOTS, UPD_TICK, UPD_UNDO, UPD_FIX,
                        BG_READ_UNTOUCH, BG_INIT, BG_SET_REBUILD, to_signed, to_unsigned)

ROWS = 128
BANKS = 8


@dataclass
class Basket:
    nav_bid: int = 0
    nav_ask: int = 0
    scaled_bid: int = 0
    scaled_ask: int = 0
    raw_bid: int = 0
    raw_ask: int = 0
    coverage: int = 0
    bad_critical: int = 0
    counts: list = field(default_factory=lambda: [0] * SLOTS)
    mask: int = 0
    touched: bool = False
    rebuilding: bool = False

    def pending(self):
        return sum(1 << slot for slot in range(SLOTS) if (self.mask >> slot) & 1 and self.counts[slot])

    def evaluation(self, kind, basket, order):
        return {
            "kind": kind,
            "basket": basket,
            "nav_bid": to_signed(self.nav_bid, ACC_BITS),
            "nav_ask": to_signed(self.nav_ask, ACC_BITS),
            "etf_scaled_bid": to_unsigned(self.scaled_bid, 64),
            "etf_scaled_ask": to_unsigned(self.scaled_ask, 64),
            "etf_raw_bid": to_unsigned(self.raw_bid, 32),
            "etf_raw_ask": to_unsigned(self.raw_ask, 32),
            "coverage": self.coverage,
            "bad_critical": self.bad_critical,
            "slot_mask": self.mask,
            "slot_pending": self.pending(),
            "rebuilding": int(self.rebuilding),
            "order": order,
        }


class BankModel:
    def __init__(self, bank):
        self.bank = bank
        self.rows = [Basket() for _ in range(ROWS)]

    def row_of(self, basket):
        assert basket % BANKS == self.bank, f"basket {basket} is not in bank {self.bank}"
        return basket // BANKS

    def update(self, upd):
        """Apply one update and return the evaluation the bank must send."""
        row = self.rows[self.row_of(upd["basket"])]
        kind = upd["kind"]
        order = upd["order"]
        prod_bid = to_signed(upd["prod_bid"], 65)
        prod_ask = to_signed(upd["prod_ask"], 65)
        if upd["etf"]:
            if kind in (UPD_TICK, UPD_UNDO):
                row.scaled_bid = to_signed(prod_bid, 64)
                row.scaled_ask = to_signed(prod_ask, 64)
                row.raw_bid = upd["raw_bid"]
                row.raw_ask = upd["raw_ask"]
        else:
            row.nav_bid = to_unsigned(row.nav_bid + prod_bid, ACC_BITS)
            row.nav_ask = to_unsigned(row.nav_ask + prod_ask, ACC_BITS)
        row.coverage = to_unsigned(row.coverage + to_signed(upd["cov"], 33), COV_BITS)
        row.bad_critical = to_unsigned(row.bad_critical + to_signed(upd["crit"], 2), CRIT_BITS)
        if order["spec"] or kind == UPD_UNDO:
            slot = order["slot"]
            if not (row.mask >> slot) & 1:
                row.counts[slot] = 0
            step = -1 if kind == UPD_UNDO else (1 if kind == UPD_TICK else 0)
            step = step if upd.get("slot_first", 1) else 0
            row.counts[slot] = to_unsigned(row.counts[slot] + step, SLOT_COUNT_BITS)
            row.mask |= 1 << slot
        row.touched = True
        return row.evaluation(kind, upd["basket"], order)

    def fix(self, fix, epoch):
        row = self.rows[self.row_of(fix["basket"])]
        row.nav_bid = to_unsigned(row.nav_bid + fix["d_nav_bid"], ACC_BITS)
        row.nav_ask = to_unsigned(row.nav_ask + fix["d_nav_ask"], ACC_BITS)
        row.coverage = to_unsigned(row.coverage + fix["d_coverage"], COV_BITS)
        row.bad_critical = to_unsigned(row.bad_critical + fix["d_bad_critical"], CRIT_BITS)
        if fix["etf_write"] and not row.touched:
            row.scaled_bid = fix["etf_scaled_bid"]
            row.scaled_ask = fix["etf_scaled_ask"]
            row.raw_bid = fix["etf_raw_bid"]
            row.raw_ask = fix["etf_raw_ask"]
        if fix["rebuild_clear"]:
            row.rebuilding = False
        order = {"spec": 0, "slot": 0, "epoch": epoch, "tag": 0}
        return row.evaluation(UPD_FIX, fix["basket"], order)

    def background(self, req):
        """Apply one background request and return the response it must give."""
        row = self.rows[req["row"]]
        touched_found = row.touched
        op = req["op"]
        if op == BG_READ_UNTOUCH:
            row.touched = False
        elif op == BG_INIT:
            cash = to_unsigned(to_signed(req.get("cash", 0), 64), ACC_BITS)
            self.rows[req["row"]] = row = Basket(nav_bid=cash, nav_ask=cash, bad_critical=req.get("bad_critical", 0),
                                                 touched=True, rebuilding=bool(req.get("rebuilding", 0)))
        elif op == BG_SET_REBUILD:
            row.rebuilding = bool(req.get("rebuilding", 0))
        return {
            "nav_bid": to_signed(row.nav_bid, ACC_BITS),
            "nav_ask": to_signed(row.nav_ask, ACC_BITS),
            "etf_scaled_bid": to_unsigned(row.scaled_bid, 64),
            "etf_scaled_ask": to_unsigned(row.scaled_ask, 64),
            "etf_raw_bid": to_unsigned(row.raw_bid, 32),
            "etf_raw_ask": to_unsigned(row.raw_ask, 32),
            "coverage": row.coverage,
            "bad_critical": row.bad_critical,
            "counts": list(row.counts),
            "slot_mask": row.mask,
            "touched": int(touched_found),
            "rebuilding": int(row.rebuilding),
        }

    def release(self, slots):
        for row in self.rows:
            row.mask &= ~slots
