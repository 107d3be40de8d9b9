"""Capture files of egress frames, checked by the FCS and by the protocol dissector."""

import os
import shutil
import struct
import subprocess
import zlib
from dataclasses import dataclass

# Nanosecond pcap whose link type carries an FCS length of 4 bytes, so the dissector never guesses at the FCS
PCAP_MAGIC = 0xA1B23C4D
LINKTYPE_ETHERNET_FCS = 1 | 1 << 28 | 2 << 29
SNAPLEN = 65535

TPID_CTAG = 0x8100
TPID_STAG = 0x88A8
ETH_IPV4 = 0x0800

SYNC = 0x0
DELAY_REQ = 0x1
PDELAY_REQ = 0x2
PDELAY_RESP = 0x3
FOLLOW_UP = 0x8
PDELAY_RESP_FOLLOW_UP = 0xA

# Dissector expert groups and severities
EXPERT_MALFORMED = 0x0700_0000
EXPERT_CHECKSUM = 0x0100_0000
EXPERT_ERROR = 0x0080_0000

# Status values of eth.fcs.status, ip.checksum.status and udp.checksum.status
STATUS_BAD = 0
STATUS_GOOD = 1
STATUS_NOT_PRESENT = 3

# Body fields of each message type: (timestamp field, requesting port identity field or None). The dissector
# shows the nanoseconds as signed, except in a Follow_Up.
BODY_FIELDS = {
    SYNC: ("ptp.v2.sdr.origintimestamp", None),
    DELAY_REQ: ("ptp.v2.sdr.origintimestamp", None),
    FOLLOW_UP: ("ptp.v2.fu.preciseorigintimestamp", None),
    PDELAY_REQ: ("ptp.v2.pdrq.origintimestamp", None),
    PDELAY_RESP: ("ptp.v2.pdrs.requestreceipttimestamp", "ptp.v2.pdrs.requesting"),
    PDELAY_RESP_FOLLOW_UP: ("ptp.v2.pdfu.responseorigintimestamp", "ptp.v2.pdfu.requesting"),
}


def body_field_names():
    names = []
    for stamp, requesting in BODY_FIELDS.values():
        for name in (f"{stamp}.seconds", f"{stamp}.nanoseconds"):
            if name not in names:
                names.append(name)
        if requesting is not None:
            names += [f"{requesting}portidentity", f"{requesting}sourceportid"]
    return names


# Fields read from the dissector, each with how its text is parsed; the expert fields come last
FIELDS = (
    [
        ("frame.number", "int"),
        ("frame.len", "int"),
        ("frame.protocols", "text"),
        ("eth.dst", "text"),
        ("eth.src", "text"),
        ("eth.type", "int"),
        ("ieee8021ad.id", "int"),
        ("vlan.id", "int"),
        ("vlan.etype", "int"),
        ("ip.hdr_len", "int"),
        ("ip.len", "int"),
        ("ip.id", "int"),
        ("ip.ttl", "int"),
        ("ip.proto", "int"),
        ("ip.src", "text"),
        ("ip.dst", "text"),
        ("ip.checksum.status", "int"),
        ("udp.srcport", "int"),
        ("udp.dstport", "int"),
        ("udp.length", "int"),
        ("udp.checksum", "int"),
        ("udp.checksum.status", "int"),
        ("ptp.v2.versionptp", "int"),
        ("ptp.v2.messagetype", "int"),
        ("ptp.v2.messagelength", "int"),
        ("ptp.v2.domainnumber", "int"),
        ("ptp.v2.flags", "int"),
        ("ptp.v2.flags.twostep", "bool"),
        ("ptp.v2.correction.ns", "int"),
        ("ptp.v2.correction.subns", "subns"),
        ("ptp.v2.clockidentity", "int"),
        ("ptp.v2.sourceportid", "int"),
        ("ptp.v2.sequenceid", "int"),
        ("ptp.v2.controlfield", "int"),
        ("ptp.v2.logmessageperiod", "int"),
    ]
    + [(name, "int") for name in body_field_names()]
    + [
        ("eth.padding", "text"),
        ("vlan.trailer", "text"),
        ("eth.fcs", "int"),
        ("eth.fcs.status", "int"),
        ("_ws.expert.group", "int"),
        ("_ws.expert.severity", "int"),
        ("_ws.malformed", "raw"),
        ("_ws.expert.message", "raw"),
    ]
)
FIELD_NAMES = tuple(name for name, _ in FIELDS)
EXPERT_FIELDS = ("_ws.expert.group", "_ws.expert.severity", "_ws.malformed", "_ws.expert.message")

TSHARK_OPTIONS = (
    "eth.check_fcs:TRUE",
    # Behind a VLAN tag the FCS is left as a trailer, and with zero padding assumed the dissector adds a note
    "eth.padding:Any",
    "ip.check_checksum:TRUE",
    "udp.check_checksum:TRUE",
    # Sequence analysis across the ports of one file says nothing about a frame, so it is off
    "ptp.analyze_ptp_messages:FALSE",
)
# tshark prints this notice on stderr when run as root, and it is no error
ROOT_NOTICE = "Running as user"


@dataclass
class Captured:
    """An egress frame with the frame the model expects in its place (None when no model frame is known)."""

    port: int
    time_ns: int
    frame: bytes
    expected: bytes | None
    origin: str


class CaptureError(AssertionError):
    pass


# Writing


def write_pcap(path, records):
    with open(path, "wb") as out:
        out.write(struct.pack("<IHHiIII", PCAP_MAGIC, 2, 4, 0, 0, SNAPLEN, LINKTYPE_ETHERNET_FCS))
        for record in records:
            seconds, nanoseconds = divmod(record.time_ns, 1_000_000_000)
            size = len(record.frame)
            out.write(struct.pack("<IIII", seconds, nanoseconds, size, size))
            out.write(record.frame)


def fcs_good(frame: bytes) -> bool:
    return len(frame) >= 4 and zlib.crc32(frame[:-4]) & 0xFFFF_FFFF == struct.unpack("<I", frame[-4:])[0]


# Expected decode


def mac_text(data: bytes) -> str:
    return ":".join(f"{byte:02x}" for byte in data)


def to_signed(value: int, bits: int) -> int:
    return value - (1 << bits) if value >> (bits - 1) else value


def be(data: bytes, offset: int, size: int) -> int:
    return int.from_bytes(data[offset : offset + size], "big")


def expected_fields(frame: bytes) -> dict:
    """The values the dissector should give for a frame; a field left out must be absent."""
    body = frame[:-4]
    fields = {
        "frame.len": len(frame),
        "eth.dst": mac_text(body[0:6]),
        "eth.src": mac_text(body[6:12]),
    }
    protocols = ["eth", "ethertype"]
    offset = 12
    ethertype = be(body, offset, 2)
    fields["eth.type"] = ethertype
    while ethertype in (TPID_CTAG, TPID_STAG):
        tpid = ethertype
        tci = be(body, offset + 2, 2)
        offset += 4
        ethertype = be(body, offset, 2)
        if tpid == TPID_STAG:
            fields["ieee8021ad.id"] = tci & 0xFFF
            protocols += ["ieee8021ad", "ethertype"]
        else:
            fields["vlan.id"] = tci & 0xFFF
            fields["vlan.etype"] = ethertype
            protocols += ["vlan", "ethertype"]
    offset += 2

    if ethertype == ETH_IPV4:
        ihl = (body[offset] & 0xF) * 4
        fields.update(
            {
                "ip.hdr_len": ihl,
                "ip.len": be(body, offset + 2, 2),
                "ip.id": be(body, offset + 4, 2),
                "ip.ttl": body[offset + 8],
                "ip.proto": body[offset + 9],
                "ip.src": ".".join(str(byte) for byte in body[offset + 12 : offset + 16]),
                "ip.dst": ".".join(str(byte) for byte in body[offset + 16 : offset + 20]),
                "ip.checksum.status": STATUS_GOOD if ones_sum(body[offset : offset + ihl]) == 0xFFFF else STATUS_BAD,
            }
        )
        protocols.append("ip")
        ip_end = offset + fields["ip.len"]
        offset += ihl
        checksum = be(body, offset + 6, 2)
        length = be(body, offset + 4, 2)
        fields.update(
            {
                "udp.srcport": be(body, offset, 2),
                "udp.dstport": be(body, offset + 2, 2),
                "udp.length": length,
                "udp.checksum": checksum,
                "udp.checksum.status": udp_status(body, offset - ihl, offset, length, checksum),
            }
        )
        protocols.append("udp")
        offset += 8
    protocols.append("ptp")
    fields["frame.protocols"] = ":".join(protocols)

    header = body[offset : offset + 34]
    msg_type = header[0] & 0xF
    end = ip_end if ethertype == ETH_IPV4 else offset + be(header, 2, 2)

    # Behind a VLAN tag the dissector shows padding and FCS as a trailer and does not check the FCS
    if "vlan" in protocols or "ieee8021ad" in protocols:
        fields["vlan.trailer"] = frame[end:].hex()
    else:
        if end < len(body):
            fields["eth.padding"] = body[end:].hex()
        fields["eth.fcs"] = int.from_bytes(frame[-4:], "big")
        fields["eth.fcs.status"] = STATUS_GOOD if fcs_good(frame) else STATUS_BAD
    cf = to_signed(be(header, 8, 8), 64)
    flags = be(header, 6, 2)
    fields.update(
        {
            "ptp.v2.versionptp": header[1] & 0xF,
            "ptp.v2.messagetype": msg_type,
            "ptp.v2.messagelength": be(header, 2, 2),
            "ptp.v2.domainnumber": header[4],
            "ptp.v2.flags": flags,
            "ptp.v2.flags.twostep": bool(flags & 0x0200),
            "ptp.v2.correction.ns": cf >> 16,
            "ptp.v2.correction.subns": cf & 0xFFFF,
            "ptp.v2.clockidentity": be(header, 20, 8),
            "ptp.v2.sourceportid": be(header, 28, 2),
            "ptp.v2.sequenceid": be(header, 30, 2),
            "ptp.v2.controlfield": header[32],
            "ptp.v2.logmessageperiod": to_signed(header[33], 8),
        }
    )
    if msg_type not in BODY_FIELDS:
        return fields
    stamp, requesting = BODY_FIELDS[msg_type]
    start = offset + 34
    fields[f"{stamp}.seconds"] = be(body, start, 6)
    nanoseconds = be(body, start + 6, 4)
    fields[f"{stamp}.nanoseconds"] = nanoseconds if msg_type == FOLLOW_UP else to_signed(nanoseconds, 32)
    if requesting is not None:
        fields[f"{requesting}portidentity"] = be(body, start + 10, 8)
        fields[f"{requesting}sourceportid"] = be(body, start + 18, 2)
    return fields


def ones_sum(data: bytes) -> int:
    if len(data) % 2:
        data += b"\0"
    total = sum(struct.unpack(f">{len(data) // 2}H", data))
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def udp_status(body: bytes, ip_offset: int, udp_offset: int, length: int, checksum: int) -> int:
    if checksum == 0:
        return STATUS_NOT_PRESENT
    pseudo = body[ip_offset + 12 : ip_offset + 20] + struct.pack(">BBH", 0, 17, length)
    return STATUS_GOOD if ones_sum(pseudo + body[udp_offset : udp_offset + length]) == 0xFFFF else STATUS_BAD


# Dissector run


def parse_value(kind: str, text: str):
    if kind == "raw":
        return text
    if text == "":
        return None
    parts = text.split(",")
    values = []
    for part in parts:
        if kind == "int":
            values.append(int(part, 0))
        elif kind == "bool":
            if part not in ("True", "False", "1", "0"):
                raise ValueError(f"not a boolean: {part!r}")
            values.append(part in ("True", "1"))
        elif kind == "subns":
            fraction = float(part) * 65536
            if abs(fraction - round(fraction)) > 1e-6:
                raise ValueError(f"sub-nanoseconds {part} are not a multiple of 2^-16")
            values.append(round(fraction))
        else:
            return text
    return values[0] if len(values) == 1 else tuple(values)


def dissect(path: str) -> list:
    """Decode a capture file; every line must parse into the fields, or CaptureError is raised."""
    tshark = shutil.which("tshark")
    if tshark is None:
        raise CaptureError("tshark is not installed, so the dissector check cannot run")
    # The PRP trailer heuristic takes random message bytes at the end of a short frame for a redundancy trailer
    command = [tshark, "-n", "-r", path, "--disable-protocol", "prp"]
    for option in TSHARK_OPTIONS:
        command += ["-o", option]
    command += ["-T", "fields", "-E", "header=n", "-E", "separator=/t", "-E", "occurrence=a", "-E", "quote=n"]
    for name in FIELD_NAMES:
        command += ["-e", name]
    result = subprocess.run(command, capture_output=True, text=True, timeout=600)
    complaints = [line for line in result.stderr.splitlines() if line.strip() and not line.startswith(ROOT_NOTICE)]
    if result.returncode != 0 or complaints:
        raise CaptureError(f"tshark exit {result.returncode}: {' | '.join(complaints[:5])}")
    rows = []
    for number, line in enumerate(result.stdout.splitlines(), 1):
        parts = line.split("\t")
        if len(parts) != len(FIELDS):
            raise CaptureError(f"tshark line {number} has {len(parts)} fields, expected {len(FIELDS)}: {line!r}")
        try:
            row = {name: parse_value(kind, text) for (name, kind), text in zip(FIELDS, parts)}
        except ValueError as error:
            raise CaptureError(f"tshark line {number} cannot be parsed ({error}): {line!r}") from None
        if row["frame.number"] != number:
            raise CaptureError(f"tshark line {number} names frame {row['frame.number']}")
        rows.append(row)
    return rows


def as_tuple(value):
    if value is None:
        return ()
    return value if isinstance(value, tuple) else (value,)


def frame_problems(record: Captured, row: dict) -> list:
    """Differences between the dissector's view of a frame and the model's frame."""
    if record.expected is None:
        return ["no model frame to compare with"]
    expected = expected_fields(record.expected)
    problems = []
    for name in FIELD_NAMES:
        if name in EXPERT_FIELDS or name == "frame.number":
            continue
        want = expected.get(name)
        if row[name] != want:
            problems.append(f"{name} {row[name]!r}, expected {want!r}")

    # Only a bad FCS that the model expects may raise an expert error, and nothing may be malformed
    groups = as_tuple(row["_ws.expert.group"])
    severities = as_tuple(row["_ws.expert.severity"])
    allowed_checksum = expected.get("eth.fcs.status") == STATUS_BAD
    if row["_ws.malformed"] or EXPERT_MALFORMED in groups:
        problems.append(f"malformed: {row['_ws.malformed']} ({row['_ws.expert.message']})")
    for group, severity in zip(groups, severities):
        if group == EXPERT_MALFORMED or (allowed_checksum and group == EXPERT_CHECKSUM):
            continue
        if severity >= EXPERT_ERROR:
            problems.append(f"expert error {group:#x}: {row['_ws.expert.message']}")
    return problems


@dataclass
class Verdict:
    frames: int
    fcs_bad: int
    decoded: int
    problems: list
    warnings: int


def check(path: str, records: list) -> Verdict:
    """Write the records to path, check each FCS with zlib.crc32 and each dissected field against the model."""
    os.makedirs(os.path.dirname(os.path.abspath(path)), exist_ok=True)
    write_pcap(path, records)
    problems = []
    fcs_bad = 0
    for index, record in enumerate(records, 1):
        want = record.expected is None or fcs_good(record.expected)
        if fcs_good(record.frame) != want:
            fcs_bad += 1
            where = f"frame {index} (port {record.port}, {record.origin})"
            problems.append(f"{where}: FCS check gives {not want}, expected {want}")
    rows = dissect(path)
    if len(rows) != len(records):
        raise CaptureError(f"tshark decoded {len(rows)} frames of {len(records)}")
    decoded = 0
    warnings = 0
    for index, (record, row) in enumerate(zip(records, rows), 1):
        found = frame_problems(record, row)
        warnings += len(as_tuple(row["_ws.expert.group"]))
        if found:
            problems.append(f"frame {index} (port {record.port}, {record.origin}): " + "; ".join(found))
        elif row["ptp.v2.versionptp"] == 2:
            decoded += 1
    return Verdict(len(records), fcs_bad, decoded, problems, warnings)
