# Frame checks of one ingress lane

import struct
from dataclasses import dataclass, field

from .records import Record, RECORD_BYTES, LAST_PRICE_BYTE

ETH_HEADER = 14
VLAN_TAG = 4
FCS_BYTES = 4
MIN_FRAME = 64
BEAT_BYTES = 16
ETHERTYPE_IPV4 = 0x0800
ETHERTYPE_VLAN = 0x8100
PROTO_UDP = 17


@dataclass
class LaneFilter:
    enable: bool = True
    vlan_required: bool = False
    vlan_id: int = 0
    udp_port: int = 0
    max_frame_bytes: int = 1522


@dataclass
class FrameOutcome:
    """What a lane does with one frame: its verdict, the records it pushed and its counters."""
    verdict: str                      # "commit", "kill" or "drop"
    reason: str                       # parse event name of the verdict
    records: list = field(default_factory=list)
    pushed: int = 0
    events: dict = field(default_factory=dict)

    @property
    def numbered(self) -> bool:
        return self.pushed > 0

    @property
    def applied_records(self):
        return self.records[:self.pushed] if self.verdict == "commit" else []


def ones_complement_sum(data: bytes) -> int:
    if len(data) % 2:
        data += b"\x00"
    total = sum(struct.unpack(f">{len(data) // 2}H", data))
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


class FrameCheck:
    """Classifies a frame as seen on a lane, FCS bytes included, with the MAC's error flag."""

    def __init__(self, lane_filter: LaneFilter):
        self.filter = lane_filter

    def classify(self, frame: bytes, mac_error: bool) -> FrameOutcome:
        outcome = self._classify(frame, mac_error)
        outcome.events.setdefault("FRAME", 0)
        outcome.events["FRAME"] += 1
        if outcome.pushed:
            outcome.events["RECORD"] = outcome.events.get("RECORD", 0) + outcome.pushed
        return outcome

    def _drop(self, reason):
        return FrameOutcome("drop", reason, events={reason: 1})

    def _classify(self, frame: bytes, mac_error: bool) -> FrameOutcome:
        size = len(frame)
        if size < MIN_FRAME:
            return self._drop("DROP_RUNT")

        # Collect every fault with the byte that reveals it and its rank on a shared beat
        faults = []

        def fault(offset, rank, reason):
            faults.append((offset // BEAT_BYTES, rank, reason))

        if not self.filter.enable:
            fault(0, 1, "DROP_FILTER")
        ethertype = struct.unpack(">H", frame[12:14])[0]
        l2 = ETH_HEADER
        if ethertype == ETHERTYPE_VLAN:
            tci, ethertype = struct.unpack(">HH", frame[14:18])
            l2 += VLAN_TAG
            if (tci & 0xFFF) != self.filter.vlan_id:
                fault(15, 1, "DROP_FILTER")
        elif self.filter.vlan_required:
            fault(13, 1, "DROP_FILTER")
        if ethertype != ETHERTYPE_IPV4:
            fault(l2 - 1, 2, "DROP_TYPE")
        if size < l2 + 28:
            return self._first(faults) or self._drop("KILL_TRUNC")

        # The header may carry options, 20 to 60 bytes in all
        version_ihl = frame[l2]
        header_bytes = 4 * (version_ihl & 0x0F)
        if version_ihl >> 4 != 4 or header_bytes < 20:
            fault(l2, 3, "DROP_IP_HEADER")
            header_bytes = 20
        if size < l2 + header_bytes + 8:
            return self._first(faults) or self._drop("KILL_TRUNC")
        ip = frame[l2:l2 + header_bytes]
        _, _, total_length, _, frag, _, proto, _ = struct.unpack(">BBHHHBBH", ip[:12])
        if ones_complement_sum(ip) != 0xFFFF:
            fault(l2 + header_bytes - 1, 3, "DROP_IP_HEADER")
        if proto != PROTO_UDP:
            fault(l2 + 9, 4, "DROP_TYPE")
        if frag & 0x3FFF:
            fault(l2 + 7, 5, "DROP_FILTER")
        udp = l2 + header_bytes
        _, dst_port, udp_length, udp_checksum = struct.unpack(">HHHH", frame[udp:udp + 8])
        if dst_port != self.filter.udp_port:
            fault(udp + 3, 5, "DROP_FILTER")
        payload_length = udp_length - 8
        if udp_length < 8 or payload_length % RECORD_BYTES or total_length != header_bytes + udp_length:
            fault(udp + 5, 6, "KILL_LENGTH")
        elif payload_length == 0:
            fault(udp + 5, 7, "DROP_EMPTY")
        if size > self.filter.max_frame_bytes:
            fault(self.filter.max_frame_bytes, 8, "KILL_MAXLEN")
        early = self._first(faults)
        if early and early.reason != "KILL_MAXLEN":
            return early

        # Records leave once their last price byte has arrived
        payload = udp + 8
        count = max(payload_length, 0) // RECORD_BYTES
        records = []
        for index in range(count):
            start = payload + index * RECORD_BYTES
            records.append(Record.unpack(frame[start:start + RECORD_BYTES].ljust(RECORD_BYTES, b"\x00")))

        def pushed_before(end):
            return sum(1 for i in range(count) if payload + i * RECORD_BYTES + LAST_PRICE_BYTE < end)

        # No record is queued from the beat on which the frame passes its limit
        def pushed_before_beat(end):
            return sum(1 for i in range(count)
                       if (payload + i * RECORD_BYTES + LAST_PRICE_BYTE) // BEAT_BYTES < end // BEAT_BYTES)

        if early:
            return self._kill("KILL_MAXLEN", records, pushed_before_beat(self.filter.max_frame_bytes))

        # Checks at the last beat, in the listed order
        datagram_end = l2 + total_length
        data_end = size - FCS_BYTES
        arrived = pushed_before(size)
        if datagram_end > data_end:
            return self._kill("KILL_TRUNC", records, arrived)
        # Bytes past the datagram are Ethernet padding and are ignored
        if mac_error:
            return self._kill("KILL_FCS", records, count)
        if udp_checksum and not self._udp_ok(frame, l2, udp, udp_length):
            return self._kill("KILL_UDP_CSUM", records, count)
        return FrameOutcome("commit", "COMMIT", records, count, {})

    def _first(self, faults):
        if not faults:
            return None
        _, _, reason = min(faults)
        if reason == "KILL_MAXLEN":
            return FrameOutcome("kill", reason)
        return self._drop(reason)

    @staticmethod
    def _kill(reason, records, pushed):
        if pushed == 0:
            return FrameOutcome("drop", reason, records, 0, {reason: 1})
        return FrameOutcome("kill", reason, records, pushed, {reason: 1})

    @staticmethod
    def _udp_ok(frame, ip_offset, udp_offset, udp_length) -> bool:
        source = frame[ip_offset + 12:ip_offset + 20]
        pseudo = source + struct.pack(">BBH", 0, PROTO_UDP, udp_length)
        return ones_complement_sum(pseudo + frame[udp_offset:udp_offset + udp_length]) == 0xFFFF
