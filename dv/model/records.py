# Market-data record format

import struct
from dataclasses import dataclass

QUOTE = 1
TRADE = 2
HALT = 3
RESUME = 4
SNAPSHOT = 5
HEARTBEAT = 6
KNOWN_TYPES = (QUOTE, TRADE, HALT, RESUME, SNAPSHOT, HEARTBEAT)

FLAG_HALTED = 0x01

RECORD_BYTES = 32
LAST_PRICE_BYTE = 23

_LAYOUT = struct.Struct(">BBHIQiiQ")


@dataclass(frozen=True)
class Record:
    rtype: int
    channel: int
    seq: int
    instrument: int
    px0: int = 0
    px1: int = 0
    flags: int = 0
    source_time: int = 0

    def pack(self) -> bytes:
        return _LAYOUT.pack(self.rtype, self.flags, self.channel, self.seq & 0xFFFFFFFF,
                            self.instrument, self.px0, self.px1, self.source_time)

    @classmethod
    def unpack(cls, data: bytes) -> "Record":
        rtype, flags, channel, seq, instrument, px0, px1, source_time = _LAYOUT.unpack(data[:RECORD_BYTES])
        return cls(rtype, channel, seq, instrument, px0, px1, flags, source_time)

    @property
    def halted_flag(self) -> bool:
        return bool(self.flags & FLAG_HALTED)

    def __str__(self):
        names = {QUOTE: "quote", TRADE: "trade", HALT: "halt", RESUME: "resume",
                 SNAPSHOT: "snapshot", HEARTBEAT: "heartbeat"}
        kind = names.get(self.rtype, f"type{self.rtype}")
        return f"{kind} ch{self.channel} seq{self.seq} id{self.instrument:#x} {self.px0}/{self.px1}"
