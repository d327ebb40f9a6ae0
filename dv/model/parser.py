# Frame checks of one ingress lane

import struct
from dataclasses import dataclass, field

from .records import Record, RECORD_BYTES, LAST_PRICE_BYTE

ETH_HEADER = 14
VLAN_TAG = 4
FCS_BYTES = 4
MIN_FRAME = 64
BEAT_BYTES = 16
LANE_QUEUE_RECORDS = 64
ETHERTYPE_IPV4 = 0x0800
ETHERTYPE_VLAN = 0x8100
PROTO_UDP = 17
MAX_IP_HEADER = 60
UDP_HEADER = 8
EARLY_KILLS = ("KILL_MAXLEN", "KILL_OVERFLOW", "KILL_TIMEOUT")


@dataclass
class LaneFilter:
    enable: bool = True
    vlan_required: bool = False
    vlan_id: int = 0
    udp_port: int = 0
    max_frame_bytes: int = 1522
    frame_timeout: int = 1024


@dataclass
class LaneTiming:
    """How one frame meets its lane: idle cycles after some of its beats, and the record from which the lane head
    stays blocked for the rest of the frame, the lane record queue being empty when the frame starts."""
    pauses: dict = field(default_factory=dict)    # beat index -> idle cycles after that beat
    blocked_from: int | None = None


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

    def classify(self, frame: bytes, mac_error: bool, timing: LaneTiming | None = None) -> FrameOutcome:
        outcome = self._classify(frame, mac_error, timing or LaneTiming())
        outcome.events.setdefault("FRAME", 0)
        outcome.events["FRAME"] += 1
        if outcome.pushed:
            outcome.events["RECORD"] = outcome.events.get("RECORD", 0) + outcome.pushed
        return outcome

    def _drop(self, reason):
        return FrameOutcome("drop", reason, events={reason: 1})

    def _classify(self, frame: bytes, mac_error: bool, timing: LaneTiming) -> FrameOutcome:
        size = len(frame)
        if size < MIN_FRAME:
            return self._drop("DROP_RUNT")

        # Collect every fault with the beat that reveals it and its rank on a shared beat
        faults = []

        def fault(offset, rank, reason):
            if offset < size:
                faults.append((offset // BEAT_BYTES, rank, reason))

        # Expire the timer in the pause, after every check of the beat before it
        last_beat = (size - 1) // BEAT_BYTES
        timeout = self.filter.frame_timeout
        stalled = [beat for beat, cycles in timing.pauses.items() if timeout and cycles >= timeout and beat < last_beat]
        if stalled:
            fault(min(stalled) * BEAT_BYTES, 10, "KILL_TIMEOUT")

        # Read the headers as zeros past the end, where fault() makes no check
        header = frame.ljust(ETH_HEADER + VLAN_TAG + MAX_IP_HEADER + UDP_HEADER, b"\x00")
        if not self.filter.enable:
            fault(0, 1, "DROP_FILTER")
        ethertype = struct.unpack(">H", header[12:14])[0]
        l2 = ETH_HEADER
        if ethertype == ETHERTYPE_VLAN:
            tci, ethertype = struct.unpack(">HH", header[14:18])
            l2 += VLAN_TAG
            if (tci & 0xFFF) != self.filter.vlan_id:
                fault(15, 1, "DROP_FILTER")
        elif self.filter.vlan_required:
            fault(13, 1, "DROP_FILTER")
        if ethertype != ETHERTYPE_IPV4:
            fault(l2 - 1, 2, "DROP_TYPE")

        # The header may carry options, 20 to 60 bytes in all
        version_ihl = header[l2]
        header_bytes = 4 * (version_ihl & 0x0F)
        if version_ihl >> 4 != 4 or header_bytes < 20:
            fault(l2, 3, "DROP_IP_HEADER")
            header_bytes = 20
        ip = header[l2:l2 + header_bytes]
        _, _, total_length, _, frag, _, proto, _ = struct.unpack(">BBHHHBBH", ip[:12])
        if ones_complement_sum(ip) != 0xFFFF:
            fault(l2 + header_bytes - 1, 3, "DROP_IP_HEADER")
        if proto != PROTO_UDP:
            fault(l2 + 9, 4, "DROP_TYPE")
        if frag & 0x3FFF:
            fault(l2 + 7, 5, "DROP_FILTER")
        udp = l2 + header_bytes
        _, dst_port, udp_length, udp_checksum = struct.unpack(">HHHH", header[udp:udp + UDP_HEADER])
        if dst_port != self.filter.udp_port:
            fault(udp + 3, 5, "DROP_FILTER")
        payload_length = udp_length - UDP_HEADER
        if udp_length < UDP_HEADER or payload_length % RECORD_BYTES or total_length != header_bytes + udp_length:
            fault(udp + 5, 6, "KILL_LENGTH")
        elif payload_length == 0:
            fault(udp + 5, 7, "DROP_EMPTY")
        if size > self.filter.max_frame_bytes:
            fault(self.filter.max_frame_bytes, 8, "KILL_MAXLEN")

        # Truncate a frame without its whole UDP header on the last beat, after every other check of that beat
        if size < udp + UDP_HEADER:
            fault(size - 1, 11, "KILL_TRUNC")
            return self._early(faults)
        if faults and min(faults)[2] not in EARLY_KILLS:
            return self._early(faults)

        # Records leave once their last price byte has arrived
        payload = udp + 8
        count = max(payload_length, 0) // RECORD_BYTES
        records = []
        for index in range(count):
            start = payload + index * RECORD_BYTES
            records.append(Record.unpack(frame[start:start + RECORD_BYTES].ljust(RECORD_BYTES, b"\x00")))
        arrived = [(payload + i * RECORD_BYTES + LAST_PRICE_BYTE) // BEAT_BYTES for i in range(count)
                   if payload + i * RECORD_BYTES + LAST_PRICE_BYTE < size]

        # Fill the queue behind a blocked head, and kill on the record that finds it full
        if timing.blocked_from is not None:
            full_at = timing.blocked_from + LANE_QUEUE_RECORDS
            if full_at < len(arrived):
                fault(arrived[full_at] * BEAT_BYTES, 9, "KILL_OVERFLOW")
        early = self._early(faults, records, arrived)
        if early:
            return early

        # Checks at the last beat, in the listed order
        datagram_end = l2 + total_length
        data_end = size - FCS_BYTES
        if datagram_end > data_end:
            return self._kill("KILL_TRUNC", records, len(arrived))
        # Bytes past the datagram are Ethernet padding and are ignored
        if mac_error:
            return self._kill("KILL_FCS", records, count)
        if udp_checksum and not self._udp_ok(frame, l2, udp, udp_length):
            return self._kill("KILL_UDP_CSUM", records, count)
        return FrameOutcome("commit", "COMMIT", records, count, {})

    def _early(self, faults, records=(), arrived=()):
        """Outcome of the first fault found, or None without one."""
        if not faults:
            return None
        beat, _, reason = min(faults)
        if reason not in EARLY_KILLS:
            return self._drop(reason)

        # Queue the records of the beat before a timeout, and none from the beat of any other kill
        if reason == "KILL_TIMEOUT":
            pushed = sum(1 for arrival in arrived if arrival <= beat)
        else:
            pushed = sum(1 for arrival in arrived if arrival < beat)
        return self._kill(reason, list(records), pushed)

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
