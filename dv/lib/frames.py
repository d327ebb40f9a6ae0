"""Market-data frames and a record-level model of the ingress parser."""

import random
import struct
import zlib
from dataclasses import dataclass, field

from scapy.layers.inet import IP, UDP, IPOption_NOP
from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw

BEAT_BYTES = 16
RECORD_BYTES = 32
PRICE_END = 24
MIN_FRAME = 64
FCS_BYTES = 4

EVENTS = [
    "FRAME", "RECORD", "DROP_TYPE", "DROP_FILTER", "DROP_IP_HEADER", "DROP_RUNT", "DROP_EMPTY",
    "KILL_LENGTH", "KILL_TRUNC", "KILL_MAXLEN", "KILL_UDP_CSUM", "KILL_FCS", "KILL_TIMEOUT", "KILL_OVERFLOW",
]

VERDICT_REASONS = {
    "COMMIT": 0, "KILL_FCS": 1, "KILL_TRUNC": 3, "KILL_MAXLEN": 4,
    "KILL_UDP_CSUM": 5, "KILL_TIMEOUT": 6, "KILL_OVERFLOW": 7,
}

# Hash masks from the specification, section Hash functions
HASH_MASKS = [
    0x16fb68039b8b425a, 0xf450609e890f6f48, 0x4a3d391c1852180f, 0x630c5b09ffdde052,
    0x4b38a5a68e7a84d2, 0x9048a33f39f5dc3a, 0x9b0046545a8c9e96, 0x03fa615be475825f,
    0x29c96baf9a5fae06, 0x0630377b8acfaeec, 0x4ef87c1dba566121, 0x3c2df864ff2e055e,
    0xf78b9d1d2dfe7221, 0xbda356c3f932e395, 0x8c15160f794d6908, 0x41301459cac816ea,
    0x2b5bf36d3aa28a1e, 0x12bd1df17c540fdf, 0x1fc2f20f3f66b062, 0xf790e520b92a8dae,
    0xe483703f8c41f01f, 0x3a3c12ea3bcb15dc, 0xcbb359f7edafa618, 0x06c0293921643149,
    0x40651d7c0aa8b9b9, 0x11d827977f8e6667, 0x0debcba7329a6925, 0xee5112e0a98b4abe,
]


def parity(value):
    return bin(value).count("1") & 1


def bucket_hash(ident, way):
    return sum(parity(ident & HASH_MASKS[10 * way + bit]) << bit for bit in range(10))


def slice_hash(ident, seed):
    return sum(parity((ident ^ seed) & HASH_MASKS[20 + bit]) << bit for bit in range(8))


def fcs(data):
    return struct.pack("<I", zlib.crc32(data) & 0xFFFFFFFF)


def fcs_bad(frame):
    """The MAC's verdict, computed apart from the frame builder."""
    return frame[-FCS_BYTES:] != fcs(frame[:-FCS_BYTES])


def ones_sum(data):
    if len(data) % 2:
        data = data + b"\0"
    total = 0
    for index in range(0, len(data), 2):
        total += (data[index] << 8) | data[index + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


# Records

@dataclass
class Record:
    rtype: int
    flags: int
    channel: int
    seq: int
    ident: int
    px0: int
    px1: int
    src_time: int = 0

    def pack(self):
        return struct.pack(">BBHIQiiQ", self.rtype, self.flags, self.channel, self.seq, self.ident,
                           self.px0, self.px1, self.src_time)

    @classmethod
    def unpack(cls, raw):
        return cls(*struct.unpack(">BBHIQii", raw[:PRICE_END]))


def random_record(rng):
    return Record(
        rtype=rng.choice([1, 2, 3, 4, 5, 6, rng.randrange(256)]),
        flags=rng.randrange(256),
        channel=rng.randrange(1 << 16),
        seq=rng.randrange(1 << 32),
        ident=rng.randrange(1 << 64),
        px0=rng.randrange(-(1 << 31), 1 << 31),
        px1=rng.randrange(-(1 << 31), 1 << 31),
        src_time=rng.randrange(1 << 64),
    )


# Frames

@dataclass
class FrameSpec:
    records: list = field(default_factory=list)
    vlan: int = None
    udp_port: int = 30001
    ip_option_words: int = 0
    ethertype: int = None
    ip_version: int = None
    ihl: int = None
    proto: int = 17
    frag: int = 0
    ip_flags: int = 0
    ip_len: int = None
    ip_csum: int = None
    udp_len: int = None
    udp_csum: int = None
    payload: bytes = None
    pad: int = 0
    truncate: int = None
    corrupt_fcs: bool = False


def build_frame(spec):
    """Frame bytes with FCS, built by scapy."""
    payload = spec.payload if spec.payload is not None else b"".join(r.pack() for r in spec.records)
    ip_fields = {"src": "10.1.2.3", "dst": "239.1.1.7", "proto": spec.proto, "frag": spec.frag,
                 "flags": spec.ip_flags, "ttl": 9}
    if spec.ip_option_words:
        ip_fields["options"] = [IPOption_NOP()] * (4 * spec.ip_option_words)
    for name, value in (("version", spec.ip_version), ("ihl", spec.ihl), ("len", spec.ip_len),
                        ("chksum", spec.ip_csum)):
        if value is not None:
            ip_fields[name] = value
    udp_fields = {"sport": 4000, "dport": spec.udp_port}
    if spec.udp_len is not None:
        udp_fields["len"] = spec.udp_len
    if spec.udp_csum is not None:
        udp_fields["chksum"] = spec.udp_csum
    ether = Ether(dst="01:00:5e:01:01:07", src="02:00:00:00:00:01")
    if spec.vlan is not None:
        packet = ether / Dot1Q(vlan=spec.vlan) / IP(**ip_fields) / UDP(**udp_fields) / Raw(payload)
    else:
        packet = ether / IP(**ip_fields) / UDP(**udp_fields) / Raw(payload)
    data = bytearray(bytes(packet))
    if spec.ethertype is not None:
        offset = 16 if spec.vlan is not None else 12
        data[offset:offset + 2] = struct.pack(">H", spec.ethertype)
    data += bytes(spec.pad)
    if spec.truncate is not None:
        data = data[:spec.truncate]
    data = bytes(data)
    frame = data + fcs(data)
    if spec.corrupt_fcs:
        frame = frame[:-1] + bytes([frame[-1] ^ 0x5A])
    return frame


# Parser model

@dataclass
class LaneConfig:
    lane_enable: bool = True
    vlan_required: bool = False
    vlan_id: int = 0
    udp_port: int = 30001
    max_frame: int = 1522
    frame_timeout: int = 1024
    hash_seed: int = 0


@dataclass
class QueuedRecord:
    rtype: int
    flags: int
    channel: int
    seq: int
    ident: int
    px0: int
    px1: int
    lane: int
    frame: int
    frame_first: int
    slice_hash: int
    bucket0: int
    bucket1: int


@dataclass
class FrameResult:
    records: list
    price_beats: list
    verdict: tuple
    counted: str


RANK = {
    "FILTER_LANE": 0, "FILTER_VLAN": 1, "TYPE_ETHER": 2, "IP_HEADER": 3, "TYPE_PROTO": 4, "FILTER_IP": 5,
    "LENGTH": 6, "EMPTY": 7, "MAXLEN": 8, "PUSH": 9, "TIMEOUT": 10, "TRUNC": 11, "FCS": 12, "UDP_CSUM": 13,
    "COMMIT": 14,
}

OUTCOME = {
    "FILTER_LANE": "DROP_FILTER", "FILTER_VLAN": "DROP_FILTER", "TYPE_ETHER": "DROP_TYPE",
    "IP_HEADER": "DROP_IP_HEADER", "TYPE_PROTO": "DROP_TYPE", "FILTER_IP": "DROP_FILTER",
    "LENGTH": "KILL_LENGTH", "EMPTY": "DROP_EMPTY", "MAXLEN": "KILL_MAXLEN", "TIMEOUT": "KILL_TIMEOUT",
    "TRUNC": "KILL_TRUNC", "FCS": "KILL_FCS", "UDP_CSUM": "KILL_UDP_CSUM", "COMMIT": "COMMIT",
}


class ParserModel:
    """Decides each frame from the frame check rules: the first reason found as the beats arrive wins, and on one
    beat the reason ranked first. A record is queued when the beat holding its byte 23 arrives."""

    def __init__(self, lane, cfg, room=None):
        self.lane = lane
        self.cfg = cfg
        self.room = room
        self.next_frame = 0

    def frame(self, data, tuser, gaps=None):
        cfg = self.cfg
        size = len(data)
        last_beat = (size - 1) // BEAT_BYTES
        found = []

        def at(position, name, payload=None):
            if position < size:
                found.append(((position // BEAT_BYTES, RANK[name]), name, payload))

        def word(offset):
            return struct.unpack(">H", data[offset:offset + 2])[0] if offset + 2 <= size else None

        if not cfg.lane_enable:
            at(0, "FILTER_LANE")
        outer = word(12)
        tagged = outer == 0x8100
        if outer is not None and not tagged and cfg.vlan_required:
            at(13, "FILTER_VLAN")
        if tagged and word(14) is not None and (word(14) & 0xFFF) != cfg.vlan_id:
            at(15, "FILTER_VLAN")
        if not tagged and outer is not None and outer != 0x0800:
            at(13, "TYPE_ETHER")
        if tagged and word(16) is not None and word(16) != 0x0800:
            at(17, "TYPE_ETHER")

        ip_off = 18 if tagged else 14
        header_end = None
        udp_len = None
        udp_off = None
        if ip_off < size:
            version, ihl = data[ip_off] >> 4, data[ip_off] & 15
            if version != 4 or ihl < 5:
                at(ip_off, "IP_HEADER")
            udp_off = ip_off + 4 * ihl
            if udp_off <= size and ones_sum(data[ip_off:udp_off]) != 0xFFFF:
                at(udp_off - 1, "IP_HEADER")
            if ip_off + 9 < size and data[ip_off + 9] != 17:
                at(ip_off + 9, "TYPE_PROTO")
            frag = word(ip_off + 6)
            if frag is not None and frag & 0x3FFF:
                at(ip_off + 7, "FILTER_IP")
            port = word(udp_off + 2)
            if port is not None and port != cfg.udp_port:
                at(udp_off + 3, "FILTER_IP")
            udp_len = word(udp_off + 4)
            total_len = word(ip_off + 2)
            if udp_len is not None:
                if udp_len % 32 != 8 or total_len != 4 * ihl + udp_len:
                    at(udp_off + 5, "LENGTH")
                elif udp_len == 8:
                    at(udp_off + 5, "EMPTY")
            if udp_off + 8 <= size:
                header_end = udp_off + 8

        if size > cfg.max_frame:
            at(cfg.max_frame, "MAXLEN")

        payload = header_end
        if payload is not None and udp_len is not None and udp_len % 32 == 8:
            for index in range((udp_len - 8) // RECORD_BYTES):
                at(payload + RECORD_BYTES * index + PRICE_END - 1, "PUSH", index)

        if gaps and cfg.frame_timeout:
            for beat in range(1, last_beat + 1):
                if gaps[beat] >= cfg.frame_timeout:
                    found.append(((beat - 0.5, RANK["TIMEOUT"]), "TIMEOUT", None))
                    break

        if header_end is None or size < udp_off + udp_len + FCS_BYTES:
            found.append(((last_beat, RANK["TRUNC"]), "TRUNC", None))
        elif tuser:
            found.append(((last_beat, RANK["FCS"]), "FCS", None))
        else:
            checksum = word(udp_off + 6)
            pseudo = data[ip_off + 12:ip_off + 20] + struct.pack(">HH", 17, udp_len)
            if checksum and ones_sum(pseudo + data[udp_off:udp_off + udp_len]) != 0xFFFF:
                found.append(((last_beat, RANK["UDP_CSUM"]), "UDP_CSUM", None))
            else:
                found.append(((last_beat, RANK["COMMIT"]), "COMMIT", None))

        records = []
        price_beats = []
        number = None
        outcome = None
        for key, name, index in sorted(found, key=lambda item: item[0]):
            if name != "PUSH":
                outcome = OUTCOME[name]
                break
            if self.room is not None and self.room <= 0:
                outcome = "KILL_OVERFLOW"
                break
            if self.room is not None:
                self.room -= 1
            first = number is None
            if first:
                number = self.next_frame
                self.next_frame = (self.next_frame + 1) & 0xFF
            start = payload + RECORD_BYTES * index
            body = Record.unpack(data[start:start + RECORD_BYTES])
            records.append(QueuedRecord(
                body.rtype, body.flags, body.channel, body.seq & 0xFFFFFFFF, body.ident, body.px0 & 0xFFFFFFFF,
                body.px1 & 0xFFFFFFFF, self.lane, number, int(first), slice_hash(body.ident, cfg.hash_seed),
                bucket_hash(body.ident, 0), bucket_hash(body.ident, 1)))
            price_beats.append(key[0])

        verdict = None
        if number is not None:
            verdict = (number, int(outcome != "COMMIT"), VERDICT_REASONS[outcome])
        counted = "DROP_RUNT" if size < MIN_FRAME else (None if outcome == "COMMIT" else outcome)
        return FrameResult(records, price_beats, verdict, counted)


def random_frame_spec(rng, cfg, error_rate=0.3):
    """A frame that is mostly good, with one fault drawn at random now and then."""
    spec = FrameSpec(records=[random_record(rng) for _ in range(rng.choice([1, 1, 2, 3, 5, 8]))],
                     udp_port=cfg.udp_port)
    if cfg.vlan_required or rng.random() < 0.3:
        spec.vlan = cfg.vlan_id
    spec.ip_option_words = rng.choice([0, 0, 0, 1, 2, 3, 10])
    if rng.random() < 0.2:
        spec.udp_csum = 0
    if rng.random() < error_rate:
        fault = rng.choice(["fcs", "port", "vlan", "ether", "proto", "frag", "ip_csum", "udp_csum", "udp_len",
                            "ip_len", "truncate", "version", "ihl", "pad"])
        if fault == "fcs":
            spec.corrupt_fcs = True
        elif fault == "port":
            spec.udp_port = cfg.udp_port ^ 1
        elif fault == "vlan":
            spec.vlan = (cfg.vlan_id + 1) & 0xFFF
        elif fault == "ether":
            spec.ethertype = 0x86DD
        elif fault == "proto":
            spec.proto = 6
        elif fault == "frag":
            spec.ip_flags = 1
        elif fault == "ip_csum":
            spec.ip_csum = 0x1234
        elif fault == "udp_csum":
            spec.udp_csum = 0x1234
        elif fault == "udp_len":
            spec.udp_len = 8 + 32 * len(spec.records) + rng.choice([-32, -4, 4, 32])
        elif fault == "ip_len":
            spec.ip_len = 20 + 4 * spec.ip_option_words + 8 + 32 * len(spec.records) + 4
        elif fault == "truncate":
            spec.truncate = rng.randrange(20, 42 + 4 * spec.ip_option_words + 32 * len(spec.records))
        elif fault == "version":
            spec.ip_version = 6
        elif fault == "ihl":
            spec.ihl = 4
        elif fault == "pad":
            spec.pad = rng.choice([1, 2, 4, 17])
    return spec


def random_frames(seed, cfg, count, error_rate=0.3):
    rng = random.Random(seed)
    return [build_frame(random_frame_spec(rng, cfg, error_rate)) for _ in range(count)]
