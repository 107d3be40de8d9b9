"""Transaction-level model of the engine at its ports."""

from collections import defaultdict
from dataclasses import dataclass, field, fields
from enum import IntEnum
from fractions import Fraction

from correction import Kind, correct, saturate, to_signed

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
from tracker import KIND_PDELAY, KIND_SYNC, HandleBook, Key, Outcome, Tracker

NUM_PORTS = 8
NUM_DOMAINS = 4
RTC_LATENCY = 8
PATCH_LATENCY = 6
PATCH_CF_STAGE = 2
EARLIEST_CF_BEAT = 2
READY_LATENCY = 1 + (NUM_PORTS - 1) + RTC_LATENCY + 1 + (PATCH_LATENCY - EARLIEST_CF_BEAT - PATCH_CF_STAGE)

INC_NOM = 0x2_5A5A_5A5A
MASK64 = (1 << 64) - 1
OPERATION_AGE_LIMIT = 1 << 40
TAG_AGE_LIMIT = 15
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


def cross_time(slot, subns):
    """Time at which a start of frame in a slot with offset subns crosses the reference plane."""
    return slot * CYCLE_TIME + subns * SUBNS_TIME


def wire_free(cross, length):
    """Earliest crossing time of the next start of frame after a frame of length bytes, by the wire rule."""
    return cross + (length + WIRE_GAP_BYTES) * BYTE_TIME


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
    "tx_follow_up_dropped",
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
    ("handle_gen", 23),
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
RECORD_FIELDS_UNKNOWN_DOMAIN = tuple(n for n in RECORD_FIELDS_PTP if n not in ("domain_idx", "rr"))
RECORD_FIELDS_OTHER = ("cls", "port", "action")


def specified_fields(record: Record, names=RECORD_FIELDS_PTP) -> list:
    """Fields of names that the class of an expected record specifies."""
    if record.cls == Cls.PTP:
        allowed = RECORD_FIELDS_PTP
    elif record.cls == Cls.UNKNOWN_DOMAIN:
        allowed = RECORD_FIELDS_UNKNOWN_DOMAIN
    else:
        allowed = RECORD_FIELDS_OTHER
    return [n for n in names if n in allowed]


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
    stamp_valid = age <= TAG_AGE_LIMIT
    if cls in (Cls.PTP, Cls.UNKNOWN_DOMAIN):
        msg = info.msg_type
        port_cfg = cfg.ports[port]
        record.msg_type = msg
        record.udp = int(info.udp)
        record.two_step = int(bool(info.flags & TWO_STEP_FLAG))
        record.stamp_valid = int(stamp_valid)

        # A tag too old still gives a stamp, with its age taken modulo 16
        first_beat = tag_cycle + age
        record.stamp = ingress_stamp(first_beat - age % 16, subns, port_cfg)
        record.cf_in = info.cf & MASK64
        record.link_delay = port_cfg.link_delay if port_cfg.p2p and msg in (SYNC, FOLLOW_UP) else 0
        pdelay = msg in (PDELAY_REQ, PDELAY_RESP, PDELAY_RESP_FOLLOW_UP)
        record.action = DISCARD if pdelay and port_cfg.p2p else FORWARD

    # domain_idx and rr say nothing for an unknown domain
    if cls == Cls.PTP:
        index = cfg.domain_index(info.domain)
        record.domain_idx = index
        record.rr = cfg.domains[index].rr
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
DROP = "drop"

FOLLOW_TYPES = (FOLLOW_UP, PDELAY_RESP_FOLLOW_UP)


def one_step_kind(record: Record) -> bool:
    msg, two_step = record.msg_type, record.two_step
    return msg in (DELAY_REQ, PDELAY_REQ) or (msg in (SYNC, PDELAY_RESP) and not two_step)


def two_step_kind(record: Record) -> bool:
    msg, two_step = record.msg_type, record.two_step
    return msg in FOLLOW_TYPES or (msg in (SYNC, PDELAY_RESP) and two_step)


@dataclass
class Egress:
    """Expected frame on the MAC and the counters it advances.

    stamp is the residence a Sync copy stores, and expired marks a copy too old to send its tracker operation.
    """

    frame: bytes
    action: str
    counts: dict
    value: int = 0
    residence: int = 0
    exact: Fraction | None = None
    stamp: int | None = None
    expired: bool = False


def headers_agree(info, msg_type: int, udp: bool) -> bool:
    # The egress walk does not hold messageLength against the frame's length
    return info.ptp and not info.header_short and not info.malformed and info.msg_type == msg_type and info.udp == udp


def operation_cycle(record: Record, cycle: int, length: int = 0) -> int:
    """Cycle in which a copy that the scoreboard takes in cycle sends its tracker operation.

    length, in bytes with the FCS, matters for a Sync copy only.
    """
    if record.msg_type in FOLLOW_TYPES:
        # The read or release goes out in cycle s of the start rule, which the model only bounds from the handover
        # on, so we take the cycle in which the model places the operation on its own tracker
        return cycle

    # Residence write, sent the cycle before it closes. With M the last beat on mac_tx, it closes from M - 5, and a
    # copy shorter than 64 bytes closes at the latest from M - 1, which we take for it.
    closes = cycle - 1 if length < 64 else cycle - 5
    return closes - 1


def too_old(record: Record | None, cycle: int | None, length: int = 0) -> bool:
    """A copy with a handle whose tracker operation is past the age limit, so it sends nothing."""
    if record is None or cycle is None or not record.handle_valid:
        return False
    before = operation_cycle(record, cycle, length) - 1
    age = to_signed(frt_stamp(before + READY_LATENCY) - record.stamp, 64)
    return not -OPERATION_AGE_LIMIT <= age < OPERATION_AGE_LIMIT


def egress(
    frame: bytes,
    record: Record | None,
    port: int,
    eg_stamp: int,
    slot: int | None = None,
    cycle: int | None = None,
) -> Egress:
    """Expected MAC frame for a fabric frame launched with egress stamp eg_stamp.

    slot is the residence that a Follow_Up copy with a handle reads on this port, or None when the read misses.
    cycle is the one in which the scoreboard takes the copy, that of its last beat on mac_tx for a copy sent, and
    None leaves out the age test of its tracker operation.
    """
    counts = {"tx_launched": 1}
    if record is None:
        counts["tx_metadata_missing"] = 1
        return Egress(frame, PASS, counts)
    if record.action != FORWARD or record.cls not in (Cls.PTP, Cls.UNKNOWN_DOMAIN):
        return Egress(frame, PASS, counts)
    info = walk(frame[:-4])

    if record.msg_type in FOLLOW_TYPES:
        if not record.handle_valid:
            if record.cls == Cls.UNKNOWN_DOMAIN:
                return Egress(frame, PASS, counts)
            return Egress(frame, DROP, {"tx_follow_up_dropped": 1})
        expired = too_old(record, cycle, len(frame))
        if not headers_agree(info, record.msg_type, bool(record.udp)):
            counts["tx_header_mismatch"] = 1
            return Egress(frame, PASS, counts, expired=expired)
        if expired:
            return Egress(frame, DROP, {"tx_follow_up_dropped": 1}, expired=True)
        return follow_up(frame, info, to_signed(record.cf_in, 64), record.link_delay, slot, counts)

    if record.cls == Cls.UNKNOWN_DOMAIN:
        return Egress(frame, PASS, counts)

    if one_step_kind(record):
        if not headers_agree(info, record.msg_type, bool(record.udp)):
            counts["tx_header_mismatch"] = 1
            return Egress(frame, PASS, counts)
        return rewrite(frame, record, info, eg_stamp, counts)

    if record.msg_type in (SYNC, PDELAY_RESP) and record.two_step:
        if not record.handle_valid:
            counts["tx_two_step_unhandled"] = 1
            return Egress(frame, PASS, counts)
        if not headers_agree(info, record.msg_type, bool(record.udp)):
            counts["tx_header_mismatch"] = 1
            return Egress(frame, PASS, counts)
        result = correct(Kind.RESIDENCE, bool(record.stamp_valid), record.stamp, eg_stamp, 0, record.rr, 0)
        residence = to_signed(eg_stamp - record.stamp, 64)
        expired = too_old(record, cycle, len(frame))
        stamp = None if result.poison or expired else result.value
        return Egress(frame, PASS, counts, residence=residence, stamp=stamp, expired=expired)
    return Egress(frame, PASS, counts)


def patched(frame: bytes, info, cf: int | None, udp: bool, poison: bool = False) -> bytes:
    """Frame with a new correctionField, the UDP checksum zeroed and the FCS carried over."""
    body = bytearray(frame[:-4])
    cf_offset = info.ptp_offset + 8
    if cf is not None:
        body[cf_offset : cf_offset + 8] = (cf & MASK64).to_bytes(8, "big")
    if udp:
        body[info.udp_csum_offset : info.udp_csum_offset + 2] = b"\0\0"
    fcs = fcs_of(frame) ^ crc(frame[:-4]) ^ crc(bytes(body))
    if poison:
        fcs ^= 0xFFFF_FFFF
    return bytes(body) + fcs.to_bytes(4, "little")


def follow_up(frame: bytes, info, cf_in: int, link_delay: int, slot: int | None, counts: dict) -> Egress:
    """A Follow_Up copy with a handle: its Sync's residence on this port added, or dropped on a miss."""
    if slot is None:
        return Egress(frame, DROP, {"tx_follow_up_dropped": 1})
    exact = cf_in + to_signed(slot, 64) + link_delay
    value, saturated = saturate(exact)
    counts["tx_corrected"] = 1
    if saturated:
        counts["tx_saturated"] = 1
    out = patched(frame, info, value, info.udp)
    return Egress(out, CORRECT, counts, value, to_signed(slot, 64), Fraction(exact))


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
    residence = to_signed(eg_stamp - record.stamp, 64)
    if result.poison:
        counts["tx_poisoned"] = 1
        action = POISON
    else:
        counts["tx_corrected"] = 1
        if result.saturated:
            counts["tx_saturated"] = 1
        action = CORRECT
    out = patched(frame, info, None if result.poison else result.value, bool(record.udp), result.poison)
    exact = Fraction(to_signed(record.cf_in, 64)) + Fraction(residence * record.rr, 1 << 40) + record.link_delay
    return Egress(out, action, counts, result.value, residence, exact)


# Two-step forwarding


def tracker_request(info, cls: int, port: int, port_cfg: PortCfg):
    """The tracker request a received frame makes, as (op, key), or None."""
    if not info.ptp or info.header_short or cls not in (Cls.PTP, Cls.UNKNOWN_DOMAIN):
        return None
    msg = info.msg_type
    if msg in (PDELAY_RESP, PDELAY_RESP_FOLLOW_UP) and port_cfg.p2p:
        return None
    kind = KIND_PDELAY if msg in (PDELAY_RESP, PDELAY_RESP_FOLLOW_UP) else KIND_SYNC
    key = Key(kind, info.domain, port, info.source, info.seq_id)
    if msg in (SYNC, PDELAY_RESP) and info.flags & TWO_STEP_FLAG and cls == Cls.PTP:
        return "alloc", key
    if msg in FOLLOW_TYPES:
        return "lookup", key
    return None


class TwoStep:
    """Tracker answers at ingress and slot use at egress, applied in the order the testbench sees them.

    Entries of the model travel with the records the fabric echoes, so a copy always names the entry its
    frame was answered with, whatever handle values the design reuses.
    """

    def __init__(self, age_limit: int = 0):
        self.tracker = Tracker(age_limit=age_limit)
        self.handles = HandleBook()
        self.outcomes = defaultdict(int)
        self.aged_early = 0

    def reset(self):
        self.tracker.reset()
        self.handles.clear()

    def set_age_limit(self, limit: int):
        self.tracker.age_limit = limit

    @property
    def counts(self):
        return self.tracker.counts

    def advance(self, cycle: int):
        self.tracker.age(cycle)

    def ingress(self, port: int, frame: bytes, cls: int, record: Record, cfg: Config, first: int, last: int) -> list:
        """Check the handle of a record the fabric received; the frame's first beat came in cycle first."""
        self.advance(last)
        info = walk(frame[:-4] if len(frame) >= 4 else b"")
        request = tracker_request(info, cls, port, cfg.ports[port])
        if request is None:
            # handle_valid is specified for the classes Ptp and UnknownDomain only
            if cls in (Cls.PTP, Cls.UNKNOWN_DOMAIN) and record.handle_valid:
                return [f"handle_valid {record.handle_valid}, expected 0"]
            return []
        op, key = request
        if op == "alloc":
            outcome, entry = self.tracker.alloc(key, first, last)
        else:
            entry = self.tracker.find(key)
            if entry is not None and not record.handle_valid and self.tracker.may_age(entry, last):
                self.tracker.end_early(entry, last)
                self.aged_early += 1
            outcome, entry = self.tracker.lookup(key, last)
        self.outcomes[outcome.value] += 1
        where = f"{'Sync' if op == 'alloc' else 'Follow_Up'} {key}"
        if bool(record.handle_valid) != outcome.handle_valid:
            return [f"{where}: handle_valid {record.handle_valid}, expected {int(outcome.handle_valid)} ({outcome.value})"]
        if not outcome.handle_valid:
            return []
        handle = (record.handle_gen << 8) | record.handle_index
        record.tracked = entry
        if outcome == Outcome.ALLOC:
            problem = self.handles.bind(entry, handle)
            return [f"{where}: {problem}"] if problem else []
        if handle != entry.handle:
            return [f"{where}: handle {handle:#05x}, expected {entry.handle:#05x} of its Sync's entry"]
        return []

    def slot(self, port: int, record: Record | None):
        """Residence a Follow_Up copy would read on a port now, or None."""
        entry = getattr(record, "tracked", None)
        if entry is None or not entry.live:
            return None
        slot = entry.slots[port]
        return slot.residence if slot.stamped and not slot.read else None

    def launched(self, port: int, record: Record | None, expected: Egress, cycle: int, earliest: int | None = None):
        """A copy left the port, or was dropped there; earliest bounds the cycle the engine took it."""
        entry = getattr(record, "tracked", None)
        if entry is None or expected.expired:
            return
        self.advance(cycle)
        mask = getattr(record, "dest_mask", 1 << port)
        if record.msg_type in (SYNC, PDELAY_RESP) and record.cls == Cls.PTP:
            if expected.stamp is not None:
                self.tracker.stamp(entry, port, expected.stamp, cycle)
        elif expected.action in (CORRECT, DROP):
            self.tracker.read(entry, port, mask, cycle, earliest)
        else:
            self.tracker.release(entry, port, mask, cycle, earliest)

    def discarded(self, port: int, record: Record | None, cycle: int, earliest: int | None = None):
        """A copy was discarded for a down link, no earlier than cycle earliest, its handover."""
        entry = getattr(record, "tracked", None)
        if entry is None or (record.cls == Cls.PTP and record.msg_type not in FOLLOW_TYPES):
            return
        if too_old(record, cycle):
            return
        self.advance(cycle)
        self.tracker.release(entry, port, getattr(record, "dest_mask", 1 << port), cycle, earliest)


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
