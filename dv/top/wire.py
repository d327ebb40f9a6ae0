# Frames on a market-data lane

import zlib
from dataclasses import dataclass, field

from scapy.layers.inet import IP, IPOption, UDP
from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw

from model.records import RECORD_BYTES

SOURCE_PORT = 40000
HEADER_BYTES = 42
VLAN_BYTES = 4


@dataclass
class FrameFaults:
    fcs: bool = False                  # FCS wrong, so the MAC flags the last beat
    corrupt_byte: int | None = None    # flip one byte after the FCS is computed
    ip_checksum: bool = False
    udp_checksum: bool = False
    udp_length: int | None = None
    ip_length: int | None = None
    truncate: int = 0                  # bytes cut from the end, FCS kept
    extra: int = 0                     # bytes appended after the datagram
    ethertype: int | None = None
    udp_port: int | None = None
    ip_protocol: int | None = None
    ip_options: int = 0                # option bytes in the IPv4 header, a multiple of 4
    cut: int | None = None             # keep only the first bytes, with no FCS after them


@dataclass
class WireFrame:
    data: bytes
    mac_error: bool
    records: list = field(default_factory=list)
    header_bytes: int = HEADER_BYTES

    def last_price_offsets(self):
        return [self.header_bytes + i * RECORD_BYTES + 23 for i in range(len(self.records))]


def fcs_of(data: bytes) -> bytes:
    return (zlib.crc32(data) & 0xFFFFFFFF).to_bytes(4, "little")


def fcs_good(frame: bytes) -> bool:
    return fcs_of(frame[:-4]) == frame[-4:]


def build(records, udp_port, vlan=None, faults=None, ip_id=0, udp_checksum=True) -> WireFrame:
    faults = faults or FrameFaults()
    payload = b"".join(record.pack() for record in records)
    layers = Ether(dst="02:00:00:00:00:01", src="02:00:00:00:00:02")
    if vlan is not None:
        layers = layers / Dot1Q(vlan=vlan)
    if faults.ethertype is not None:
        layers.lastlayer().type = faults.ethertype
    port = udp_port if faults.udp_port is None else faults.udp_port
    ip = IP(src="10.1.0.1", dst="239.1.1.1", id=ip_id, ttl=8)
    if faults.ip_options:
        ip.options = [IPOption(b"\x01" * faults.ip_options)]
    packet = layers / ip / UDP(sport=SOURCE_PORT, dport=port)
    packet = packet / Raw(payload)
    if faults.udp_length is not None:
        packet[UDP].len = faults.udp_length
    if faults.ip_length is not None:
        packet[IP].len = faults.ip_length
    if faults.ip_protocol is not None:
        packet[IP].proto = faults.ip_protocol
    if not udp_checksum:
        packet[UDP].chksum = 0
    raw = bytearray(bytes(packet))

    # Apply header faults after scapy filled in the checksums
    ip_offset = HEADER_BYTES - 28 + (VLAN_BYTES if vlan is not None else 0)
    if faults.ip_checksum:
        raw[ip_offset + 10] ^= 0x01
    if faults.udp_checksum:
        udp_offset = ip_offset + 20 + faults.ip_options
        checksum = int.from_bytes(raw[udp_offset + 6:udp_offset + 8], "big")
        raw[udp_offset + 6:udp_offset + 8] = ((checksum ^ 0x0100) or 0x0100).to_bytes(2, "big")
    raw += bytes(faults.extra)
    if faults.truncate:
        raw = raw[:-faults.truncate]

    frame = bytearray(raw[:faults.cut] if faults.cut is not None else raw + fcs_of(bytes(raw)))
    if faults.fcs:
        frame[-1] ^= 0xFF
    if faults.corrupt_byte is not None:
        frame[faults.corrupt_byte] ^= 0x5A
    frame = bytes(frame)
    header = HEADER_BYTES + (VLAN_BYTES if vlan is not None else 0) + faults.ip_options
    return WireFrame(frame, not fcs_good(frame), list(records), header)


def runt(length=60) -> WireFrame:
    raw = bytes(Ether(dst="02:00:00:00:00:01", src="02:00:00:00:00:02", type=0x0800)) + bytes(length - 18)
    frame = raw + fcs_of(raw)
    return WireFrame(frame, False, [])
