"""Ethernet frames carrying PTP over Layer 2 and UDP/IPv4."""

import struct
import zlib
from dataclasses import dataclass, field

ETH_PTP = 0x88F7
ETH_IPV4 = 0x0800
TPID_CTAG = 0x8100
TPID_STAG = 0x88A8
UDP_EVENT = 319
UDP_GENERAL = 320
MIN_FRAME = 64

SYNC = 0x0
DELAY_REQ = 0x1
PDELAY_REQ = 0x2
PDELAY_RESP = 0x3
FOLLOW_UP = 0x8
DELAY_RESP = 0x9
PDELAY_RESP_FOLLOW_UP = 0xA
ANNOUNCE = 0xB
SIGNALING = 0xC
MANAGEMENT = 0xD

PTP_HEADER_LEN = 34

# Smallest messageLength accepted for each type
MIN_LENGTH = {
    SYNC: 44,
    DELAY_REQ: 44,
    FOLLOW_UP: 44,
    SIGNALING: 44,
    MANAGEMENT: 48,
    DELAY_RESP: 54,
    PDELAY_REQ: 54,
    PDELAY_RESP: 54,
    PDELAY_RESP_FOLLOW_UP: 54,
    ANNOUNCE: 64,
}

TWO_STEP_FLAG = 0x0200


def crc(data: bytes) -> int:
    """Ethernet CRC of data, as the FCS value."""
    return zlib.crc32(data) & 0xFFFFFFFF


def with_fcs(body: bytes) -> bytes:
    return body + struct.pack("<I", crc(body))


def fcs_of(frame: bytes) -> int:
    return struct.unpack("<I", frame[-4:])[0]


def fcs_ok(frame: bytes) -> bool:
    return len(frame) >= 4 and crc(frame[:-4]) == fcs_of(frame)


def ip_checksum(header: bytes) -> int:
    total = 0
    for i in range(0, len(header), 2):
        total += (header[i] << 8) | header[i + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return ~total & 0xFFFF


def ptp_message(
    msg_type: int,
    seq_id: int = 0,
    domain: int = 0,
    flags: int = 0,
    cf: int = 0,
    src_port_id: int = 0x0011_2233_4455_6677_0001,
    version: int = 2,
    length: int | None = None,
    body_len: int | None = None,
    fill: int = 0,
) -> bytes:
    """PTP message: header plus a body of the type's size, messageLength to match."""
    if body_len is None:
        body_len = MIN_LENGTH.get(msg_type, 44) - PTP_HEADER_LEN
    if length is None:
        length = PTP_HEADER_LEN + body_len
    header = struct.pack(
        ">BBHBBHQ4s10sHBb",
        msg_type & 0xF,
        version & 0xF,
        length,
        domain,
        0,
        flags,
        cf & 0xFFFF_FFFF_FFFF_FFFF,
        b"\0" * 4,
        src_port_id.to_bytes(10, "big"),
        seq_id & 0xFFFF,
        0,
        0x7F,
    )
    body = bytes((fill + i) & 0xFF for i in range(body_len))
    return header + body


@dataclass
class FrameSpec:
    """Recipe of one frame; build() gives its bytes with FCS."""

    ptp: bytes = b""
    udp: bool = False
    vlans: list = field(default_factory=list)
    ip_options: bytes = b""
    udp_port: int = UDP_EVENT
    dst_mac: bytes = bytes.fromhex("011b19000000")
    src_mac: bytes = bytes.fromhex("020000000001")
    ethertype: int | None = None
    payload: bytes | None = None
    pad: bool = True
    ip_version: int = 4
    ihl: int | None = None
    ip_protocol: int = 17
    ip_flags_frag: int = 0x4000
    ip_csum_error: bool = False
    fcs_error: bool = False
    cut: int | None = None

    def body(self) -> bytes:
        out = bytearray(self.dst_mac + self.src_mac)
        for index, vid in enumerate(self.vlans):
            tpid = TPID_STAG if index == 0 and len(self.vlans) == 2 else TPID_CTAG
            out += struct.pack(">HH", tpid, vid & 0xFFFF)
        if self.payload is not None:
            out += struct.pack(">H", self.ethertype if self.ethertype is not None else 0x88B5)
            out += self.payload
        elif self.udp:
            out += struct.pack(">H", ETH_IPV4 if self.ethertype is None else self.ethertype)
            out += self.ip_packet()
        else:
            out += struct.pack(">H", ETH_PTP if self.ethertype is None else self.ethertype)
            out += self.ptp
        if self.pad and len(out) < MIN_FRAME - 4:
            out += bytes(MIN_FRAME - 4 - len(out))
        return bytes(out)

    def ip_packet(self) -> bytes:
        options = self.ip_options + bytes(-len(self.ip_options) % 4)
        ihl = self.ihl if self.ihl is not None else 5 + len(options) // 4
        udp = struct.pack(">HHHH", 0x4000 | (self.udp_port & 0xFF), self.udp_port, 8 + len(self.ptp), 0x1234)
        total = 20 + len(options) + len(udp) + len(self.ptp)
        header = bytearray(
            struct.pack(
                ">BBHHHBBH4s4s",
                (self.ip_version << 4) | (ihl & 0xF),
                0,
                total,
                0x5A5A,
                self.ip_flags_frag,
                64,
                self.ip_protocol,
                0,
                bytes([192, 168, 0, 1]),
                bytes([224, 0, 1, 129]),
            )
        )
        header += options
        checksum = ip_checksum(bytes(header))
        if self.ip_csum_error:
            checksum ^= 0x0101
        header[10:12] = struct.pack(">H", checksum)
        return bytes(header) + udp + self.ptp

    def build(self) -> bytes:
        frame = with_fcs(self.body())
        if self.fcs_error:
            frame = frame[:-1] + bytes([frame[-1] ^ 0x5A])
        if self.cut is not None:
            frame = with_fcs(frame[: self.cut])
        return frame


@dataclass
class Walk:
    """Result of the header walk over the bytes before the FCS."""

    ptp: bool = False
    udp: bool = False
    ptp_offset: int = 0
    udp_csum_offset: int = 0
    truncated: bool = False
    header_short: bool = False
    malformed: bool = False
    msg_type: int = 0
    domain: int = 0
    flags: int = 0
    cf: int = 0
    source: int = 0
    seq_id: int = 0


def be16(data: bytes, offset: int) -> int:
    return (data[offset] << 8) | data[offset + 1]


def walk(body: bytes) -> Walk:
    """Header walk of the specification, on a frame without its FCS."""
    result = Walk()
    size = len(body)
    offset = 12
    if size < offset + 2:
        result.truncated = True
        return result
    ethertype = be16(body, offset)
    for _ in range(2):
        if ethertype not in (TPID_CTAG, TPID_STAG):
            break
        offset += 4
        if size < offset + 2:
            result.truncated = True
            return result
        ethertype = be16(body, offset)
    offset += 2

    if ethertype == ETH_PTP:
        ptp_offset = offset
    elif ethertype == ETH_IPV4:
        if size < offset + 20:
            result.truncated = True
            return result
        version = body[offset] >> 4
        ihl = body[offset] & 0xF
        if version != 4 or ihl < 5:
            result.malformed = True
            return result
        header_len = 4 * ihl
        if size < offset + header_len:
            result.truncated = True
            return result
        flags_frag = be16(body, offset + 6)
        if ip_checksum(body[offset : offset + header_len]) != 0 or flags_frag & 0x3FFF:
            result.malformed = True
            return result
        if body[offset + 9] != 17:
            return result
        udp_offset = offset + header_len
        if size < udp_offset + 8:
            result.truncated = True
            return result
        if be16(body, udp_offset + 2) not in (UDP_EVENT, UDP_GENERAL):
            return result
        result.udp = True
        result.udp_csum_offset = udp_offset + 6
        ptp_offset = udp_offset + 8
    else:
        return result

    result.ptp = True
    result.ptp_offset = ptp_offset
    if size < ptp_offset + PTP_HEADER_LEN:
        result.truncated = True
        result.header_short = True
        return result
    header = body[ptp_offset : ptp_offset + PTP_HEADER_LEN]
    result.msg_type = header[0] & 0xF
    result.domain = header[4]
    result.flags = be16(header, 6)
    result.cf = int.from_bytes(header[8:16], "big", signed=True)
    result.source = int.from_bytes(header[20:30], "big")
    result.seq_id = be16(header, 30)
    length = be16(header, 2)
    if size < ptp_offset + length:
        result.truncated = True
    if (
        (header[1] & 0xF) != 2
        or result.msg_type not in MIN_LENGTH
        or length < MIN_LENGTH[result.msg_type]
    ):
        result.malformed = True
    return result


def to_beats(frame: bytes, lane: int = 0) -> list:
    """Beats (data, keep, last) of a frame starting on byte lane 0 or 4."""
    beats = []
    data = bytes(lane) + frame
    for start in range(0, len(data), 8):
        chunk = data[start : start + 8]
        keep = (1 << len(chunk)) - 1
        if start == 0:
            keep &= ~((1 << lane) - 1)
        value = int.from_bytes(chunk, "little")
        beats.append((value, keep, start + 8 >= len(data)))
    return beats
