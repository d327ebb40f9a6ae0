"""Resolver reference model: currency conversion, the product cache, trigger decisions, purity and arming, exact
in Python integers."""

from dataclasses import dataclass

from bank_types import (ACC_BITS, ORDER, SLOTS, SLOT_KILL, SLOT_SPEC, UPD_TICK, UPD_UNDO, MSG_TRIGGER, SIDE_BUY,
                        SIDE_SELL, Layout, nav_value, to_signed)

BANKS = 8
FX_GROUPS = 8
RATE_ONE = 10**8
SCALE = 10**8

GROUP_ROW = Layout(("bid_sum", ACC_BITS), ("bid_carry", ACC_BITS), ("ask_sum", ACC_BITS), ("ask_carry", ACC_BITS),
                   ("rate_bid", 32), ("rate_ask", 32))

EVAL = Layout(("kind", 3), ("basket", 10), ("group", 3), ("refresh_only", 1), ("clear_groups", 1),
              ("values", GROUP_ROW), ("etf_scaled_bid", 64), ("etf_scaled_ask", 64), ("etf_raw_bid", 32),
              ("etf_raw_ask", 32), ("coverage", 48), ("bad_critical", 16), ("slot_mask", 8), ("slot_pending", 8),
              ("rebuilding", 1), ("order", ORDER))


def convert(value, rate_same, rate_other):
    """A group value times the rate of its side, or of the other side when the value is negative."""
    return value * (rate_same if value >= 0 else rate_other)


def converted(ev):
    """Converted bid and ask of the evaluated group."""
    values = ev["values"]
    bid = nav_value(values["bid_sum"], values["bid_carry"])
    ask = nav_value(values["ask_sum"], values["ask_carry"])
    rate_bid = to_signed(values["rate_bid"], 32)
    rate_ask = to_signed(values["rate_ask"], 32)
    return convert(bid, rate_bid, rate_ask), convert(ask, rate_ask, rate_bid)


def cache_update(cache, ev):
    """Write the evaluated group into a basket's cached groups, clearing the others when asked."""
    if ev["clear_groups"]:
        for group in range(FX_GROUPS):
            cache[group] = (0, 0)
    cache[ev["group"]] = converted(ev)


@dataclass
class Arm:
    armed: bool = True
    base: bool = True
    slots: int = 0


def bits(value):
    return [slot for slot in range(SLOTS) if (value >> slot) & 1]


def buy_holds(ev, cfg, value_bid):
    limit = to_signed(ev["etf_scaled_ask"], 64) + to_signed(cfg["buy_threshold"], 64)
    return value_bid - limit * SCALE >= 0


def sell_holds(ev, cfg, value_ask):
    limit = to_signed(ev["etf_scaled_bid"], 64) - to_signed(cfg["sell_threshold"], 64)
    return limit * SCALE - value_ask >= 0


class ResolverModel:
    def __init__(self):
        self.cfg = {}
        self.arm = {}
        self.blocked = 0
        self.cache = {}
        self.refreshes = 0

    def config(self, basket):
        return self.cfg.get(basket, {"enable": 0, "buy_threshold": 0, "sell_threshold": 0, "coverage_threshold": 0})

    def arms(self, basket):
        return self.arm.setdefault(basket, [Arm(), Arm()])

    def resolve(self, slot_state):
        """Settle provisional arm changes: reverse one when any of its slots is killed, and drop each slot that
        is no longer speculative, so that the change is kept once the set is empty."""
        for sides in self.arm.values():
            for arm in sides:
                if any(slot_state[slot] == SLOT_KILL for slot in bits(arm.slots)):
                    arm.armed = arm.base
                    arm.slots = 0
                for slot in bits(arm.slots):
                    if slot_state[slot] != SLOT_SPEC:
                        arm.slots &= ~(1 << slot)

    def groups(self, basket):
        return self.cache.setdefault(basket, [(0, 0)] * FX_GROUPS)

    def values(self, basket):
        """Vbid and Vask of a basket from its cached groups."""
        groups = self.groups(basket)
        return sum(bid for bid, _ in groups), sum(ask for _, ask in groups)

    def evaluate(self, ev, slot_state, inhibit, trigger_enable):
        """Return the trigger messages that one evaluation makes."""
        self.resolve(slot_state)
        cache_update(self.groups(ev["basket"]), ev)
        if ev["refresh_only"]:
            self.refreshes += 1
            return []
        value_bid, value_ask = self.values(ev["basket"])
        cfg = self.config(ev["basket"])
        order = ev["order"]
        own = bool(order["spec"]) or ev["kind"] == UPD_UNDO
        blocked = bool(inhibit)
        for slot in range(SLOTS):
            if not (ev["slot_mask"] >> slot) & 1:
                continue
            other = not (own and slot == order["slot"])
            if slot_state[slot] == SLOT_SPEC and other:
                blocked = True
            if slot_state[slot] == SLOT_KILL and (ev["slot_pending"] >> slot) & 1:
                blocked = True
        if order["spec"] and ev["kind"] != UPD_UNDO and slot_state[order["slot"]] == SLOT_KILL:
            blocked = True

        # Open slots stop a trigger but not a re-arm
        rearm_blocked = bool(inhibit)
        for slot in bits(ev["slot_mask"] & ev["slot_pending"]):
            if slot_state[slot] == SLOT_KILL:
                rearm_blocked = True
        if order["spec"] and ev["kind"] != UPD_UNDO and slot_state[order["slot"]] == SLOT_KILL:
            rearm_blocked = True
        open_slots = sum(1 << slot for slot in bits(ev["slot_mask"]) if slot_state[slot] == SLOT_SPEC)
        gates = (cfg["enable"] and trigger_enable and not ev["rebuilding"]
                 and ev["coverage"] >= cfg["coverage_threshold"] and ev["bad_critical"] == 0)
        messages = []
        conditions = (buy_holds(ev, cfg, value_bid), sell_holds(ev, cfg, value_ask))
        prices = (ev["etf_raw_ask"], ev["etf_raw_bid"])
        blocked_sides = 0
        for side in (SIDE_BUY, SIDE_SELL):
            arm = self.arms(ev["basket"])[side]
            holds = conditions[side]
            would = holds and gates and arm.armed and ev["kind"] == UPD_TICK
            if would and blocked:
                blocked_sides += 1
            # A side whose change is pending on another slot set is left as it is
            if arm.slots and arm.slots != open_slots:
                continue
            fire = would and not blocked
            if fire:
                messages.append({"kind": MSG_TRIGGER, "tag": order["tag"], "basket": ev["basket"], "side": side,
                                 "reserved": 0, "price": prices[side]})
            if fire or (not holds and not arm.armed and not rearm_blocked):
                if not arm.slots:
                    arm.base = arm.armed
                arm.armed = not holds
                arm.slots = open_slots
        self.blocked += blocked_sides
        return messages
