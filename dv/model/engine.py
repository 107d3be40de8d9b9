"""Transaction-level model of the engine at its ports."""

from dataclasses import dataclass, field, fields
from enum import IntEnum
from fractions import Fraction

from correction import Kind, correct, to_signed

from frames import (
    DELAY_REQ,
    FOLLOW_UP,
    PDELAY_REQ,
    PDELAY_RESP,
    PDELAY_RESP_FOLLOW_UP,
    SYNC,
    TWO_STEP_FLAG,
    crc,
    fcs_of,
    fcs_ok,
    walk,
)

NUM_PORTS = 8
NUM_DOMAINS = 4
RTC_LATENCY = 8
PATCH_LATENCY = 6
PATCH_CF_STAGE = 2
EARLIEST_CF_BEAT = 2
READY_LATENCY = 1 + (NUM_PORTS - 1) + RTC_LATENCY + 1 + (PATCH_LATENCY - EARLIEST_CF_BEAT - PATCH_CF_STAGE)

INC_NOM = 0x2_5A5A_5A5A
MASK64 = (1 << 64) - 1
NS_PER_SECOND = 1_000_000_000
SUBNS_MAX = 602

ENGINE_ID = 0x4750_5450
PARAMS_RESET = (READY_LATENCY << 16) | (NUM_DOMAINS << 8) | NUM_PORTS

# Exact time in units of 1/435200 ns, so that cycles, 2^-8 ns and wire bytes are integers
TIME_UNIT_PER_NS = 17 * 25600
CYCLE_TIME = 40 * 25600
SUBNS_TIME = 1700
BYTE_TIME = 139264
WIRE_GAP_BYTES = 20


class Cls(IntEnum):
    NON_PTP = 0
    PTP = 1
    UNKNOWN_DOMAIN = 2
    TRUNCATED = 3
    MALFORMED = 4
    MAC_ERROR = 5
    FCS_ERROR = 6
    OVERFLOW = 7


FORWARD = 0
DISCARD = 1

COUNTERS = (
    "rx_ptp_frames",
    "rx_truncated",
    "rx_malformed",
    "rx_mac_error",
    "rx_fcs_error",
    "rx_unknown_domain",
    "rx_overflow",
    "rx_stamp_missing",
    "tx_launched",
    "tx_link_down_discard",
    "tx_fabric_underrun",
    "tx_header_mismatch",
    "tx_metadata_missing",
    "tx_two_step_unhandled",
    "tx_corrected",
    "tx_poisoned",
    "tx_saturated",
)

CLASS_COUNTER = {
    Cls.TRUNCATED: "rx_truncated",
    Cls.MALFORMED: "rx_malformed",
    Cls.MAC_ERROR: "rx_mac_error",
    Cls.FCS_ERROR: "rx_fcs_error",
    Cls.UNKNOWN_DOMAIN: "rx_unknown_domain",
    Cls.OVERFLOW: "rx_overflow",
}


def frt_stamp(cycle: int) -> int:
    """FRT stamp S(n) of a cycle, 2^-16 ns modulo 2^64."""
    return ((cycle * INC_NOM) >> 16) & MASK64


# Configuration mirror


@dataclass
class PortCfg:
    p2p: bool = False
    two_step_responder: bool = False
    rx_latency: int = 0
    tx_latency: int = 0
    asymmetry: int = 0
    link_delay: int = 0


@dataclass
class DomainCfg:
    valid: bool = False
    number: int = 0
    rr: int = 1 << 40


@dataclass
class Config:
    ports: list = field(default_factory=lambda: [PortCfg() for _ in range(NUM_PORTS)])
    domains: list = field(default_factory=lambda: [DomainCfg() for _ in range(NUM_DOMAINS)])

    def domain_index(self, number: int):
        for index, domain in enumerate(self.domains):
            if domain.valid and domain.number == number:
                return index
        return None


# Records as packed on the ports


@dataclass
class Record:
    cls: int = 0
    msg_type: int = 0
    udp: int = 0
    domain_idx: int = 0
    two_step: int = 0
    port: int = 0
    stamp_valid: int = 0
    stamp: int = 0
    cf_in: int = 0
    rr: int = 0
    link_delay: int = 0
    action: int = 0
    handle_valid: int = 0
    handle_gen: int = 0
    handle_index: int = 0


RECORD_LAYOUT = (
    ("cls", 3),
    ("msg_type", 4),
    ("udp", 1),
    ("domain_idx", 2),
    ("two_step", 1),
    ("port", 3),
    ("stamp_valid", 1),
    ("stamp", 64),
    ("cf_in", 64),
    ("rr", 42),
    ("link_delay", 32),
    ("action", 1),
    ("handle_valid", 1),
    ("handle_gen", 4),
    ("handle_index", 8),
)
RECORD_BITS = sum(width for _, width in RECORD_LAYOUT)
META_BITS = RECORD_BITS + NUM_PORTS


def pack_record(record: Record) -> int:
    value = 0
    for name, width in RECORD_LAYOUT:
        value = (value << width) | (getattr(record, name) & ((1 << width) - 1))
    return value


def unpack_record(value: int) -> Record:
    record = Record()
    for name, width in reversed(RECORD_LAYOUT):
        setattr(record, name, value & ((1 << width) - 1))
        value >>= width
    return record


def pack_meta(record: Record, dest_mask: int) -> int:
    return (pack_record(record) << NUM_PORTS) | (dest_mask & ((1 << NUM_PORTS) - 1))


def record_diff(seen: Record, expected: Record, names) -> list:
    return [
        f"{name}: seen {getattr(seen, name):#x} expected {getattr(expected, name):#x}"
        for name in names
        if getattr(seen, name) != getattr(expected, name)
    ]


RECORD_FIELDS = tuple(f.name for f in fields(Record))
RECORD_FIELDS_PTP = tuple(n for n in RECORD_FIELDS if n not in ("handle_gen", "handle_index"))
RECORD_FIELDS_OTHER = ("cls", "port", "action")


# Ingress


def classify(frame: bytes, mac_error: bool, cfg: Config):
    """Class and header walk of a received frame (without overflow)."""
    info = walk(frame[:-4] if len(frame) >= 4 else b"")
    if mac_error:
        return Cls.MAC_ERROR, info
    if not fcs_ok(frame):
        return Cls.FCS_ERROR, info
    if info.truncated:
        return Cls.TRUNCATED, info
    if info.malformed:
        return Cls.MALFORMED, info
    if not info.ptp:
        return Cls.NON_PTP, info
    if cfg.domain_index(info.domain) is None:
        return Cls.UNKNOWN_DOMAIN, info
    return Cls.PTP, info


def ingress_stamp(tag_cycle: int, subns: int, port: PortCfg) -> int:
    """T_in of a tag whose cycle is given as an absolute cycle number."""
    return (frt_stamp(tag_cycle) + (subns << 8) - port.rx_latency + port.asymmetry) & MASK64


def egress_stamp(slot: int, subns: int, port: PortCfg) -> int:
    return (frt_stamp(slot) + (subns << 8) + port.tx_latency) & MASK64


@dataclass
class Ingress:
    """What the model expects at the fabric for one received frame."""

    cls: int
    record: Record
    stamp_missing: bool


def ingress(frame: bytes, port: int, mac_error: bool, age: int, tag_cycle: int, subns: int, cfg: Config) -> Ingress:
    cls, info = classify(frame, mac_error, cfg)
    record = Record(cls=int(cls), port=port, action=FORWARD)
    stamp_valid = age <= 15
    if cls == Cls.PTP:
        index = cfg.domain_index(info.domain)
        msg = info.msg_type
        port_cfg = cfg.ports[port]
        record.msg_type = msg
        record.udp = int(info.udp)
        record.domain_idx = index
        record.two_step = int(bool(info.flags & TWO_STEP_FLAG))
        record.stamp_valid = int(stamp_valid)
        record.stamp = ingress_stamp(tag_cycle, subns, port_cfg) if stamp_valid else 0
        record.cf_in = info.cf & MASK64
        record.rr = cfg.domains[index].rr
        record.link_delay = port_cfg.link_delay if port_cfg.p2p and msg in (SYNC, FOLLOW_UP) else 0
        pdelay = msg in (PDELAY_REQ, PDELAY_RESP, PDELAY_RESP_FOLLOW_UP)
        record.action = DISCARD if pdelay and port_cfg.p2p else FORWARD
    missing = cls in (Cls.PTP, Cls.UNKNOWN_DOMAIN) and not stamp_valid
    return Ingress(int(cls), record, missing)


def ingress_counters(cls: int, stamp_missing: bool) -> dict:
    counts = {}
    if cls in (Cls.PTP, Cls.UNKNOWN_DOMAIN):
        counts["rx_ptp_frames"] = 1
    if cls in CLASS_COUNTER:
        counts[CLASS_COUNTER[cls]] = 1
    if stamp_missing and cls in (Cls.PTP, Cls.UNKNOWN_DOMAIN):
        counts["rx_stamp_missing"] = 1
    return counts


# Egress

PASS = "pass"
CORRECT = "correct"
POISON = "poison"


def one_step_kind(record: Record) -> bool:
    msg, two_step = record.msg_type, record.two_step
    return msg in (DELAY_REQ, PDELAY_REQ) or (msg in (SYNC, PDELAY_RESP) and not two_step)


def two_step_kind(record: Record) -> bool:
    msg, two_step = record.msg_type, record.two_step
    return msg in (FOLLOW_UP, PDELAY_RESP_FOLLOW_UP) or (msg in (SYNC, PDELAY_RESP) and two_step)


@dataclass
class Egress:
    """Expected frame on the MAC and the counters it advances."""

    frame: bytes
    action: str
    counts: dict
    value: int = 0
    residence: int = 0
    exact: Fraction | None = None


def egress(frame: bytes, record: Record | None, port: int, eg_stamp: int) -> Egress:
    """Expected MAC frame for a fabric frame launched with egress stamp eg_stamp."""
    counts = {"tx_launched": 1}
    if record is None:
        counts["tx_metadata_missing"] = 1
        return Egress(frame, PASS, counts)
    if record.cls != Cls.PTP:
        return Egress(frame, PASS, counts)
    if record.action == FORWARD and one_step_kind(record):
        info = walk(frame[:-4])
        # The egress walk does not hold messageLength against the frame's length
        agrees = (
            info.ptp
            and not info.header_short
            and not info.malformed
            and info.msg_type == record.msg_type
            and info.udp == bool(record.udp)
        )
        if not agrees:
            counts["tx_header_mismatch"] = 1
            return Egress(frame, PASS, counts)
        return rewrite(frame, record, info, eg_stamp, counts)
    if two_step_kind(record):
        counts["tx_two_step_unhandled"] = 1
    return Egress(frame, PASS, counts)


def rewrite(frame: bytes, record: Record, info, eg_stamp: int, counts: dict) -> Egress:
    result = correct(
        Kind.ONE_STEP,
        bool(record.stamp_valid),
        record.stamp,
        eg_stamp,
        record.cf_in,
        record.rr,
        record.link_delay,
    )
    body = bytearray(frame[:-4])
    cf_offset = info.ptp_offset + 8
    if not result.poison:
        body[cf_offset : cf_offset + 8] = (result.value & MASK64).to_bytes(8, "big")
    if record.udp:
        body[info.udp_csum_offset : info.udp_csum_offset + 2] = b"\0\0"
    fcs = fcs_of(frame) ^ crc(frame[:-4]) ^ crc(bytes(body))
    residence = to_signed(eg_stamp - record.stamp, 64)
    if result.poison:
        counts["tx_poisoned"] = 1
        fcs ^= 0xFFFF_FFFF
        action = POISON
    else:
        counts["tx_corrected"] = 1
        if result.saturated:
            counts["tx_saturated"] = 1
        action = CORRECT
    out = bytes(body) + fcs.to_bytes(4, "little")
    exact = Fraction(to_signed(record.cf_in, 64)) + Fraction(residence * record.rr, 1 << 40) + record.link_delay
    return Egress(out, action, counts, result.value, residence, exact)


# Hardware clock


class PhcModel:
    """Published PHC time from the register writes and their access cycles."""

    def __init__(self, ready_latency: int = READY_LATENCY):
        self.rl = ready_latency
        self.freq = []
        self.slews = []
        self.steps = []

    def write_freq(self, access: int, word: int):
        self.freq.append((access + 1, to_signed(word, 32)))

    def write_slew(self, access: int, word: int, cycles: int):
        self.slews.append((access + 1, to_signed(word, 32), cycles))

    def command_step(self, access: int, seconds: int, nanoseconds: int):
        delta = (to_signed(seconds, 48) * NS_PER_SECOND + nanoseconds) << 32
        self.steps.append((access + 1, delta))

    def _freq_sum(self, end: int) -> int:
        total = 0
        changes = sorted(self.freq)
        for index, (start, word) in enumerate(changes):
            stop = changes[index + 1][0] if index + 1 < len(changes) else end
            stop = min(stop, end)
            if stop > start:
                total += word * (stop - start)
        return total

    def _slew_sum(self, end: int) -> int:
        total = 0
        slews = sorted(self.slews, key=lambda item: item[0])
        for index, (start, word, cycles) in enumerate(slews):
            stop = start + cycles
            if index + 1 < len(slews):
                stop = min(stop, slews[index + 1][0])
            stop = min(stop, end)
            if stop > start:
                total += word * (stop - start)
        return total

    def lead(self, m: int) -> int:
        """Lead(m) in 2^-32 ns."""
        value = self.rl * INC_NOM + m * INC_NOM
        value += self._freq_sum(m) + self._slew_sum(m)
        value += sum(delta for start, delta in self.steps if start < m)
        return value

    def published(self, n: int) -> int:
        if n < self.rl:
            return n * INC_NOM
        return self.lead(n - self.rl)

    def epoch(self, n: int) -> int:
        return sum(1 for start, _ in self.steps if start + 1 + self.rl <= n) % 4

    def time(self, n: int):
        """Published (seconds, nanoseconds, 32-bit fraction, epoch) of cycle n."""
        value = self.published(n)
        total_ns, frac = value >> 32, value & 0xFFFF_FFFF
        seconds, nanoseconds = divmod(total_ns, NS_PER_SECOND)
        return seconds % (1 << 48), nanoseconds, frac, self.epoch(n)

    def first_rollover(self, start: int, stop: int):
        """First cycle in [start, stop) whose published seconds differ from the cycle before."""
        previous = self.time(start - 1)[0]
        for n in range(start, stop):
            seconds = self.time(n)[0]
            if seconds != previous:
                return n
            previous = seconds
        return None
