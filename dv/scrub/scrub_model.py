"""Exact recompute of basket rows and of the walks that keep them, written from the specification."""

from dataclasses import dataclass, field

from bank_types import Layout, to_signed, to_unsigned

ACC_BITS = 80
COV_BITS = 48
CRIT_BITS = 16
SCALED_BITS = 64
PRICE_BITS = 32
BASKETS = 1024
BANKS = 8
LEG_BITS = 12
SCRUB_ENTRIES = 32768

TBL_SCRUB_LIST0, TBL_SCRUB_LIST1, TBL_SCRUB_BASKET = 7, 8, 9
EV_PASS, EV_CORRECT, EV_RETRY, EV_SWAP = range(4)

HOST_REQ = Layout(("op", 2), ("table_sel", 4), ("addr", 16), ("wdata", 192))
HOST_RSP = Layout(("error", 1), ("rdata", 192))
LEG_VIEW = Layout(("bid", 32), ("ask", 32), ("counted_fresh", 1), ("speculative", 1))
SCRUB_ENTRY = Layout(("leg", 14), ("weight", 32), ("critical", 1), ("etf", 1))
SCRUB_BASKET = Layout(("cash", 64), ("first", 15), ("count", 14))


@dataclass
class Entry:
    slice: int
    leg: int
    weight: int
    critical: bool = False
    etf: bool = False

    @property
    def key(self):
        return (self.slice, self.leg)

    def word(self):
        return SCRUB_ENTRY.pack(leg=(self.slice << LEG_BITS) | self.leg, weight=self.weight,
                                critical=int(self.critical), etf=int(self.etf))


@dataclass
class Basket:
    cash: int = 0
    entries: list = field(default_factory=list)

    def critical_count(self):
        return sum(1 for entry in self.entries if entry.critical or entry.etf)


@dataclass
class Leg:
    bid: int = 0
    ask: int = 0
    fresh: bool = False
    speculative: bool = False

    def word(self):
        return LEG_VIEW.pack(bid=self.bid, ask=self.ask, counted_fresh=int(self.fresh),
                             speculative=int(self.speculative))


class World:
    """Both weight sets, the committed legs and the set each basket is on."""

    def __init__(self):
        self.sets = [{}, {}]
        self.legs = {}
        self.set_sel = [0] * BASKETS

    def basket(self, number, weight_set):
        return self.sets[weight_set].get(number, Basket())

    def expected(self, number, weight_set=None):
        if weight_set is None:
            weight_set = self.set_sel[number]
        basket = self.basket(number, weight_set)
        nav_bid = nav_ask = basket.cash
        coverage = bad = 0
        etf = {"etf_scaled_bid": 0, "etf_scaled_ask": 0, "etf_raw_bid": 0, "etf_raw_ask": 0}
        for entry in basket.entries:
            leg = self.legs.get(entry.key, Leg())
            if entry.etf:
                etf = {"etf_scaled_bid": entry.weight * leg.bid, "etf_scaled_ask": entry.weight * leg.ask,
                       "etf_raw_bid": leg.bid, "etf_raw_ask": leg.ask}
            elif entry.weight >= 0:
                nav_bid += entry.weight * leg.bid
                nav_ask += entry.weight * leg.ask
            else:
                nav_bid += entry.weight * leg.ask
                nav_ask += entry.weight * leg.bid
            if not entry.etf and leg.fresh:
                coverage += abs(entry.weight)
            if (entry.critical or entry.etf) and not leg.fresh:
                bad += 1
        row = {"nav_bid": to_unsigned(nav_bid, ACC_BITS), "nav_ask": to_unsigned(nav_ask, ACC_BITS),
               "coverage": to_unsigned(coverage, COV_BITS), "bad_critical": to_unsigned(bad, CRIT_BITS)}
        row["etf_scaled_bid"] = to_unsigned(etf["etf_scaled_bid"], SCALED_BITS)
        row["etf_scaled_ask"] = to_unsigned(etf["etf_scaled_ask"], SCALED_BITS)
        row["etf_raw_bid"] = to_unsigned(etf["etf_raw_bid"], PRICE_BITS)
        row["etf_raw_ask"] = to_unsigned(etf["etf_raw_ask"], PRICE_BITS)
        return row

    def tick(self, key, bid, ask, fresh):
        """Commit a leg change and return the updates its walk sends, one per list entry."""
        old = self.legs.setdefault(key, Leg())
        d_bid, d_ask = bid - old.bid, ask - old.ask
        change = 0
        if fresh and not old.fresh:
            change = 1
        elif old.fresh and not fresh:
            change = -1
        old.bid, old.ask, old.fresh = bid, ask, fresh
        updates = []
        for number in sorted(set(self.sets[0]) | set(self.sets[1])):
            basket = self.sets[self.set_sel[number]].get(number)
            if basket is None:
                continue
            for entry in basket.entries:
                if entry.key != key:
                    continue
                update = {"kind": 0, "basket": number, "etf": int(entry.etf), "raw_bid": 0, "raw_ask": 0,
                          "cov": 0, "crit": 0}
                if entry.etf:
                    update.update(prod_bid=entry.weight * bid, prod_ask=entry.weight * ask, raw_bid=bid,
                                  raw_ask=ask)
                elif entry.weight >= 0:
                    update.update(prod_bid=entry.weight * d_bid, prod_ask=entry.weight * d_ask)
                else:
                    update.update(prod_bid=entry.weight * d_ask, prod_ask=entry.weight * d_bid)
                if not entry.etf:
                    update["cov"] = change * abs(entry.weight)
                if entry.critical or entry.etf:
                    update["crit"] = -change
                updates.append(update)
        return updates


def bank_row(rsp):
    """Fold the carry-save NAV of a background answer into plain values."""
    row = rsp["row"]
    return {
        "nav_bid": (row["nav_bid_sum"] + row["nav_bid_carry"]) % (1 << ACC_BITS),
        "nav_ask": (row["nav_ask_sum"] + row["nav_ask_carry"]) % (1 << ACC_BITS),
        "coverage": row["coverage"],
        "bad_critical": row["bad_critical"],
        "etf_scaled_bid": row["etf_scaled_bid"],
        "etf_scaled_ask": row["etf_scaled_ask"],
        "etf_raw_bid": row["etf_raw_bid"],
        "etf_raw_ask": row["etf_raw_ask"],
    }


def signed_nav(value):
    return to_signed(value, ACC_BITS)
