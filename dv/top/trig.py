# Output message formats

from dataclasses import dataclass

from formats import NAV_LAYOUT, NavMessage, decode_nav  # noqa: F401


def unpack(value, layout):
    """Split a packed word into fields given as (name, width), most significant first."""
    fields = {}
    shift = sum(width for _, width in layout)
    for name, width in layout:
        shift -= width
        fields[name] = (value >> shift) & ((1 << width) - 1)
    return fields


def pack(fields, layout):
    value = 0
    for name, width in layout:
        value = (value << width) | (fields.get(name, 0) & ((1 << width) - 1))
    return value


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


TRIGGER_LAYOUT = [("kind", 2), ("tag", 8), ("basket", 10), ("side", 1), ("reserved", 11), ("price", 32)]


@dataclass(frozen=True)
class TriggerMessage:
    kind: int
    tag: int
    basket: int
    side: int
    price: int
    cycle: int

    def __str__(self):
        kinds = {0: "trigger", 1: "commit", 2: "kill"}
        text = f"{kinds.get(self.kind, self.kind)} tag {self.tag:#04x}"
        if self.kind == 0:
            text += f" basket {self.basket} {'sell' if self.side else 'buy'} @ {self.price}"
        return text + f" (cycle {self.cycle})"


def decode_trigger(value, cycle) -> TriggerMessage:
    fields = unpack(value, TRIGGER_LAYOUT)
    return TriggerMessage(fields["kind"], fields["tag"], fields["basket"], fields["side"],
                          signed(fields["price"], 32), cycle)
