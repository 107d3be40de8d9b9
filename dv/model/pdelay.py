"""Peer-delay messages, the engine's answers and its requester arithmetic."""

import copy
import struct
from collections import defaultdict, deque
from dataclasses import dataclass

from correction import CF_MAX, CF_MIN, RESIDENCE_LIMIT, RR_LIMIT, RR_MIN, RR_ONE, to_signed
from frames import (
    ETH_IPV4,
    ETH_PTP,
    PDELAY_REQ,
    PDELAY_RESP,
    PDELAY_RESP_FOLLOW_UP,
    PTP_HEADER_LEN,
    TPID_CTAG,
    TWO_STEP_FLAG,
    UDP_EVENT,
    UDP_GENERAL,
    ip_checksum,
    walk,
    with_fcs,
)

MASK64 = (1 << 64) - 1
NS = 1 << 16
NS_PER_SECOND = 1_000_000_000
SECOND = NS_PER_SECOND * NS

PDELAY_LENGTH = 54
CONTROL_FIELD = 5
LOG_INTERVAL = 0x7F
L2_DEST = bytes.fromhex("0180c200000e")
UDP_DEST = bytes.fromhex("01005e00006b")
UDP_DEST_IP = bytes([224, 0, 0, 107])
IP_TTL = 1

PDELAY_TYPES = (PDELAY_REQ, PDELAY_RESP, PDELAY_RESP_FOLLOW_UP)
RESPONSES = (PDELAY_RESP, PDELAY_RESP_FOLLOW_UP)


# Timestamps


def split(stamp: int) -> tuple:
    """Seconds and nanoseconds of a stamp in 2^-16 ns, as the engine writes them."""
    return stamp // SECOND, (stamp >> 16) % NS_PER_SECOND


def fraction(stamp: int) -> int:
    return stamp & (NS - 1)


def stamp_of(seconds: int, nanoseconds: int) -> int:
    """A received timestamp in 2^-16 ns."""
    return (seconds * NS_PER_SECOND + nanoseconds) * NS


def port_identity(clock_id: int, port_number: int) -> int:
    return (clock_id << 16) | port_number


def sat64(value: int) -> int:
    return min(max(value, CF_MIN), CF_MAX)


# Messages


@dataclass
class Message:
    """The fields of a Pdelay message; ts is the body timestamp in 2^-16 ns (whole nanoseconds)."""

    msg_type: int
    seq_id: int = 0
    domain: int = 0
    flags: int = 0
    cf: int = 0
    src_port_id: int = 0
    ts: int = 0
    req_port_id: int = 0
    control: int = CONTROL_FIELD
    log_interval: int = LOG_INTERVAL
    length: int = PDELAY_LENGTH

    @property
    def two_step(self) -> bool:
        return bool(self.flags & TWO_STEP_FLAG)

    def pack(self) -> bytes:
        seconds, nanoseconds = split(self.ts)
        header = struct.pack(
            ">BBHBBHQ4s10sHBb",
            self.msg_type & 0xF,
            2,
            self.length,
            self.domain,
            0,
            self.flags,
            self.cf & MASK64,
            bytes(4),
            self.src_port_id.to_bytes(10, "big"),
            self.seq_id & 0xFFFF,
            self.control,
            to_signed(self.log_interval, 8),
        )
        body = seconds.to_bytes(6, "big") + nanoseconds.to_bytes(4, "big")
        body += self.req_port_id.to_bytes(10, "big") if self.msg_type in RESPONSES else bytes(10)
        return header + body + bytes(max(0, self.length - PTP_HEADER_LEN - 20))


@dataclass
class Parsed:
    """A received Pdelay frame: its transport and message."""

    udp: bool
    vlans: int
    message: Message
    ptp_offset: int


def parse(frame: bytes):
    """The Pdelay message of a frame with its FCS, or None when it carries none."""
    body = frame[:-4]
    info = walk(body)
    if not info.ptp or info.truncated or info.malformed or info.msg_type not in PDELAY_TYPES:
        return None
    offset = info.ptp_offset
    header = body[offset : offset + PTP_HEADER_LEN]
    seconds = int.from_bytes(body[offset + 34 : offset + 40], "big")
    nanoseconds = int.from_bytes(body[offset + 40 : offset + 44], "big")
    message = Message(
        msg_type=info.msg_type,
        seq_id=info.seq_id,
        domain=info.domain,
        flags=info.flags,
        cf=info.cf,
        src_port_id=int.from_bytes(header[20:30], "big"),
        ts=stamp_of(seconds, nanoseconds),
        req_port_id=int.from_bytes(body[offset + 44 : offset + 54], "big"),
        control=header[32],
        log_interval=header[33],
        length=(header[2] << 8) | header[3],
    )
    vlans = 0
    while vlans < 2 and body[12 + 4 * vlans : 14 + 4 * vlans] in (b"\x81\x00", b"\x88\xa8"):
        vlans += 1
    return Parsed(info.udp, int(vlans), message, offset)


def udp_port(msg_type: int) -> int:
    """Pdelay_Req and Pdelay_Resp are event messages, Pdelay_Resp_Follow_Up a general one."""
    return UDP_GENERAL if msg_type == PDELAY_RESP_FOLLOW_UP else UDP_EVENT


def build(message: Message, udp: bool, src_mac: bytes, ipv4_src: int, vlans=(), ip_id=0, udp_csum=0) -> bytes:
    """A Pdelay frame with its FCS; without VLANs and with the defaults it is a frame the engine generates."""
    ptp = message.pack()
    out = bytearray((UDP_DEST if udp else L2_DEST) + src_mac)
    for vid in vlans:
        out += struct.pack(">HH", TPID_CTAG, vid)
    if udp:
        total = 20 + 8 + len(ptp)
        header = bytearray(
            struct.pack(">BBHHHBBH4s4s", 0x45, 0, total, ip_id, 0, IP_TTL, 17, 0, ipv4_src.to_bytes(4, "big"), UDP_DEST_IP)
        )
        header[10:12] = struct.pack(">H", ip_checksum(bytes(header)))
        out += struct.pack(">H", ETH_IPV4) + header
        port = udp_port(message.msg_type)
        out += struct.pack(">HHHH", port, port, 8 + len(ptp), udp_csum)
    else:
        out += struct.pack(">H", ETH_PTP)
    out += ptp
    if len(out) < 60:
        out += bytes(60 - len(out))
    return with_fcs(bytes(out))


# Node identity of one engine port


@dataclass
class Node:
    clock_id: int = 0
    ipv4: int = 0
    mac: bytes = bytes(6)
    port: int = 0
    udp: bool = False

    @property
    def identity(self) -> int:
        return port_identity(self.clock_id, self.port + 1)

    def frame(self, message: Message, udp: bool) -> bytes:
        return build(message, udp, self.mac, self.ipv4)


# Engine as responder


def request(node: Node, seq_id: int) -> Message:
    return Message(PDELAY_REQ, seq_id=seq_id & 0xFFFF, src_port_id=node.identity)


def one_step_response(node: Node, req: Message, t2: int, t3: int):
    """The one-step Pdelay_Resp for a request received at t2 and answered at t3, and whether it is poisoned."""
    turnaround = to_signed(t3 - t2, 64)
    poison = turnaround < 0 or turnaround >= RESIDENCE_LIMIT
    cf = req.cf if poison else sat64(req.cf + turnaround)
    message = Message(PDELAY_RESP, req.seq_id, req.domain, 0, cf, node.identity, 0, req.src_port_id)
    return message, poison


def two_step_response(node: Node, req: Message, t2: int) -> Message:
    return Message(
        PDELAY_RESP, req.seq_id, req.domain, TWO_STEP_FLAG, -fraction(t2), node.identity, t2 - fraction(t2), req.src_port_id
    )


def follow_up(node: Node, req: Message, t3: int) -> Message:
    cf = to_signed(req.cf + fraction(t3), 64)
    return Message(PDELAY_RESP_FOLLOW_UP, req.seq_id, req.domain, 0, cf, node.identity, t3 - fraction(t3), req.src_port_id)


# Engine as requester

RESET_REGISTERS = (0, 0, 0x100)


@dataclass
class Sample:
    d: int
    accepted: bool
    ratio: int | None = None


class Requester:
    """meanLinkDelay and neighborRateRatio of one port from its completed exchanges."""

    def __init__(self, avg_shift=0, window=0):
        self.avg_shift = avg_shift
        self.window = max(window, 1)
        self.mean = 0
        self.mean_valid = False
        self.first = True
        self.nrr = RR_ONE
        self.nrr_valid = False
        self.anchor = None
        self.after_anchor = 0
        self.span = None
        self.counts = defaultdict(int)
        self.history = []

    def complete(self, t1, t4, t2, t3, cf_resp, cf_follow_up, two_step, responder) -> Sample:
        """Take one completed exchange; t2, t3 and the corrections as received, t1 and t4 as stamped."""
        span = (t4 - t1) & MASK64
        x = span * self.nrr - ((t3 - t2) + cf_resp + cf_follow_up) * RR_ONE
        d = x >> 41
        accepted = span < (1 << 40) and 0 <= d < (1 << 32)
        if accepted:
            if self.first:
                self.mean = d
            else:
                self.mean += (d - self.mean) >> self.avg_shift
            self.first = False
            self.mean_valid = True
            self.counts["pdly_exchanges"] += 1
        else:
            self.counts["pdly_discarded"] += 1

        # The new ratio serves later exchanges only, so it is taken after the sample
        ratio = None
        if two_step and t3 != 0:
            corrected = t3 + cf_follow_up
            if self.anchor is None or self.anchor[2] != responder:
                self.anchor = (corrected, t4, responder)
                self.after_anchor = 0
            else:
                self.after_anchor += 1
                if self.after_anchor == self.window:
                    t3a, t4a, _ = self.anchor
                    self.span = (t4 - t4a) & MASK64
                    ratio = ((corrected - t3a) * RR_ONE) // self.span
                    self.anchor = (corrected, t4, responder)
                    self.after_anchor = 0
                    if RR_MIN <= ratio < RR_LIMIT:
                        self.nrr = ratio
                        self.nrr_valid = True
                    else:
                        self.counts["pdly_discarded"] += 1
        self.history.append(self.registers())
        return Sample(d, accepted, ratio)

    def earlier(self) -> tuple:
        """The registers before the last exchange, which a read may still return while it is processed."""
        return self.history[-2] if len(self.history) >= 2 else RESET_REGISTERS

    def registers(self) -> tuple:
        """MEAN_LINK_DELAY, NRR_LO and NRR_HI as they should read."""
        high = (self.nrr >> 32) & 0x3FF | int(self.mean_valid) << 30 | int(self.nrr_valid) << 31
        return self.mean & 0xFFFF_FFFF, self.nrr & 0xFFFF_FFFF, high


# Shared arithmetic for completed exchanges

RECORD_DELAY = 5


def record_delay(length: int, lane: int) -> int:
    """Cycles from a frame's last beat to its record at the peer-delay logic (E)."""
    last_bytes = (length + lane - 1) % 8 + 1
    return RECORD_DELAY - 1 if lane == 4 and last_bytes <= 4 else RECORD_DELAY


# Cycles from one take to the next, and from a take to the new registers
JOB_CYCLES = 63
RATIO_JOB_CYCLES = 143
SHORT_JOB = 2
MEAN_AFTER_TAKE = 62
NRR_AFTER_TAKE = 143
# pdly_exchanges first shows a sample this many cycles after MEAN_LINK_DELAY does
COUNTER_AFTER_MEAN = 3


@dataclass
class Job:
    port: int
    completed: int
    cycles: int
    first: bool
    accepted: bool
    ratio: bool
    take: int | None = None

    @property
    def mean_cycle(self) -> int:
        """First cycle in which MEAN_LINK_DELAY reads the sample."""
        return self.take + MEAN_AFTER_TAKE - (SHORT_JOB if self.first else 0)

    @property
    def nrr_cycle(self) -> int:
        """First cycle in which NRR reads a new ratio."""
        return self.take + NRR_AFTER_TAKE - (SHORT_JOB if self.first or not self.accepted else 0)


class Arithmetic:
    """One engine for the completed exchanges of all ports, taken one at a time in round-robin order.

    A port holds one exchange for it. An exchange that completes while the port's previous one still waits is
    lost. A take in the cycle of such a completion is not decided by the rules, so it is reported as unsure.
    """

    def __init__(self, num_ports):
        self.num_ports = num_ports
        self.waiting = [None] * num_ports
        self.free = 0
        self.pointer = 0
        self.jobs = []

    def advance(self, until):
        """Take every waiting exchange whose take falls before cycle until."""
        while True:
            waiting = [job for job in self.waiting if job is not None]
            if not waiting:
                return
            take = max(self.free, min(job.completed + 1 for job in waiting))
            if take >= until:
                return
            ready = [job for job in waiting if job.completed + 1 <= take]
            job = min(ready, key=lambda job: (job.port - self.pointer) % self.num_ports)
            job.take = take
            self.free = take + job.cycles
            self.pointer = (job.port + 1) % self.num_ports
            self.waiting[job.port] = None
            self.jobs.append(job)

    def arrives(self, port, cycle) -> str:
        """An exchange of a port completes in cycle: 'taken' when it will reach the engine, 'lost' or 'unsure'."""
        self.advance(cycle)
        previous = self.waiting[port]
        if previous is None:
            return "taken"
        self.advance(cycle + 1)
        return "unsure" if self.waiting[port] is None else "lost"

    def queue(self, job):
        self.waiting[job.port] = job

    def job_cycles(self, first, accepted, ratio) -> int:
        cycles = RATIO_JOB_CYCLES if ratio else JOB_CYCLES
        return cycles - (SHORT_JOB if first or not accepted else 0)


# The engine's peer delay as seen at its ports

# Cycles around a request's first beat in which a mode write may or may not reach it
MODE_MARGIN = 96
# Cycles around the timeout within which a test cannot tell which side a response falls on
TIMEOUT_MARGIN = 160
# A due Pdelay_Req is taken this many cycles after its due cycle when nothing is in the way
REQUEST_TAKE = 4
# A request due this close to a check may still be on its way
REQUEST_LATE = 600
# A follow-up is taken at least this many cycles after the grant of its Pdelay_Resp's first slot
FOLLOW_UP_TAKE = 40


@dataclass
class Incoming:
    """A Pdelay_Req the engine should answer."""

    message: Message
    udp: bool
    t2: list
    cycle: int
    forms: set
    maybe: bool
    responded: bool = False
    t3: list | None = None
    response_slot: int | None = None
    done: bool = False
    record: int | None = None


@dataclass
class Exchange:
    seq_id: int
    t1: int
    left: int
    response: tuple | None = None
    done: bool = False
    timed_out: bool = False


class PortModel:
    """Responder and requester of one port."""

    def __init__(self, owner, port):
        self.owner = owner
        self.port = port
        self.mode_history = [(-(1 << 62), 0)]
        self.cfg = 0
        self.cfg_cycle = None
        self.switched = []
        self.interval = 0
        self.timeout = 0
        self.mac = bytes(6)
        self.seq_id = 0
        self.requester = Requester()
        self.sent_since_enable = 0
        self.exchange = None
        self.pending = deque()
        self.follow = deque()
        self.counts = defaultdict(int)
        self.uncertain = set()
        self.lags = []
        self.lag_limit = None
        self.exchanges = []
        self.turnarounds = []
        self.latencies = []
        self.read_state = (0, 0)
        self.lagging = []
        self.jobs = []
        self.lost = []
        self.disabled = None
        self.link_discards = []
        self.completion = None

    # Configuration

    @property
    def node(self) -> Node:
        owner = self.owner
        return Node(owner.clock_id, owner.ipv4, self.mac, self.port, bool(self.cfg & 2))

    @property
    def enabled(self) -> bool:
        return bool(self.cfg & 1)

    def modes(self, first: int, last: int) -> set:
        """PORT_MODE values that can be in force for an event seen between cycles first and last."""
        values = set()
        for index, (cycle, value) in enumerate(self.mode_history):
            following = self.mode_history[index + 1][0] if index + 1 < len(self.mode_history) else None
            if cycle <= last and (following is None or following > first):
                values.add(value)
        return values

    def write_cfg(self, value: int, cycle: int):
        if value & 1 and not self.cfg & 1:
            self.requests_left(self.disabled)
            self.cfg_cycle = cycle
            self.disabled = None
            self.sent_since_enable = 0
            self.requester.first = True
        if self.cfg & 1 and not value & 1:
            self.closed_before(cycle)
            self.close(cycle, self.owner.error)
            self.disabled = cycle
        if (value ^ self.cfg) & 1:
            self.switched.append(cycle)
        self.requester.avg_shift = value >> 4 & 0xF
        self.requester.window = max(value >> 8 & 0xFF, 1)
        self.cfg = value

    # Frames the engine received

    def received(self, frame: bytes, cycle: int, stamps, beats: int, unsure: bool, error, lane=0):
        """A frame of class Ptp or UnknownDomain starts in cycle; stamps are its possible t2 or t4, None without a stamp.

        Its record reaches the peer-delay logic record_delay cycles after its last beat, taken to follow the first
        without a gap.
        """
        parsed = parse(frame)
        if parsed is None:
            return
        message = parsed.message
        modes = self.modes(cycle - 1, cycle + beats + MODE_MARGIN)
        p2p = {bool(value & 1) for value in modes}
        if p2p == {False}:
            return
        unsure = unsure or len(p2p) > 1 or (stamps is not None and len(stamps) > 1)
        if message.msg_type == PDELAY_REQ:
            if stamps is None:
                self.uncertain.add("pdly_discarded")
                return
            waiting = sum(1 for entry in self.pending if not entry.done)
            forms = {bool(value & 2) for value in modes if value & 1}
            entry = Incoming(message, parsed.udp, stamps, cycle, forms, unsure or waiting >= 2)
            entry.record = cycle + beats - 1 + record_delay(len(frame), lane)
            self.pending.append(entry)
            return
        record = cycle + beats - 1 + record_delay(len(frame), lane)
        self.response(parsed, cycle, None if stamps is None else stamps[-1], unsure, error, record)

    def response(self, parsed: Parsed, cycle: int, stamp, unsure: bool, error, record=None):
        message = parsed.message
        record = cycle if record is None else record
        exchange = self.exchange
        if unsure or any(abs(cycle - switch) < MODE_MARGIN for switch in self.switched):
            self.uncertain.add("pdly_discarded")
        if exchange is not None and not exchange.done:
            age = cycle - exchange.left
            if abs(age - self.timeout) < TIMEOUT_MARGIN:
                error(f"port {self.port}: response {age} cycles after its request, too close to the timeout to judge")
            if age >= self.timeout:
                exchange.timed_out = exchange.done = True
                self.counts["pdly_timeouts"] += 1
        identity = self.node.identity
        belongs = exchange is not None and not exchange.done and message.req_port_id == identity
        belongs = belongs and message.seq_id == exchange.seq_id
        if message.msg_type == PDELAY_RESP and belongs and stamp is not None and exchange.response is None:
            if message.two_step:
                exchange.response = (message, stamp)
                return
            exchange.done = True
            self.complete(exchange, record, stamp, 0, 0, message.cf, 0, False, message.src_port_id)
            return
        if message.msg_type == PDELAY_RESP_FOLLOW_UP and belongs and exchange.response is not None:
            first, t4 = exchange.response
            if first.src_port_id == message.src_port_id:
                exchange.done = True
                self.complete(exchange, record, t4, first.ts, message.ts, first.cf, message.cf, True, first.src_port_id)
                return
        self.counts["pdly_discarded"] += 1

    def complete(self, exchange, cycle, t4, t2, t3, cf_resp, cf_follow_up, two_step, responder):
        """The exchange completes in cycle, the record of its last message reaching the peer-delay logic then."""
        arithmetic = self.owner.arithmetic
        fate = arithmetic.arrives(self.port, cycle)
        if fate == "unsure":
            self.uncertain.update(("pdly_evt_overflow", "pdly_exchanges", "pdly_discarded"))
        if fate == "lost":
            self.counts["pdly_evt_overflow"] += 1
            self.lost.append(cycle)
            self.completion = (cycle, None, {"pdly_evt_overflow": 1}, None)
            return
        first = self.requester.first
        saved = copy.deepcopy(self.requester)
        before = dict(self.requester.counts)
        sample = self.requester.complete(exchange.t1, t4, t2, t3, cf_resp, cf_follow_up, two_step, responder)
        added = {name: value - before.get(name, 0) for name, value in self.requester.counts.items()}
        for name, value in added.items():
            self.counts[name] += value
        ratio = sample.ratio is not None
        job = Job(self.port, cycle, arithmetic.job_cycles(first, sample.accepted, ratio), first, sample.accepted, ratio)
        arithmetic.queue(job)
        self.jobs.append(job)
        self.exchanges.append((exchange.left, cycle, exchange.seq_id, exchange.t1, t4, t2, t3, cf_resp, cf_follow_up, sample))
        self.completion = (cycle, saved, added, job)

    def closed_before(self, cycle: int):
        """The exchange was closed in cycle, so one whose last message reached the peer-delay logic later never completed.

        The model takes a response when its first beat arrives, which can be before a write or a request that closes
        the exchange while the record is still on its way. Such a completion is taken back, and its last message
        is discarded.
        """
        completion = self.completion
        self.completion = None
        if completion is None or completion[0] <= cycle:
            return
        done, saved, added, job = completion
        for name, value in added.items():
            self.counts[name] -= value
        self.counts["pdly_discarded"] += 1
        if saved is None:
            self.lost.pop()
            return
        self.requester = saved
        arithmetic = self.owner.arithmetic
        if arithmetic.waiting[self.port] is job:
            arithmetic.waiting[self.port] = None
        elif job in arithmetic.jobs:
            arithmetic.jobs.remove(job)
        self.jobs.remove(job)
        self.exchanges.pop()

    # Frames the engine sent

    def claims(self, frame: bytes) -> bool:
        parsed = parse(frame)
        if parsed is None:
            return frame[6:12] == self.mac and frame[0:6] in (L2_DEST, UDP_DEST)
        return parsed.message.src_port_id == self.node.identity or frame[6:12] == self.mac

    def sent(self, frame: bytes, slot: int, stamps: list, error):
        """A generated frame left in slot; stamps are its possible egress stamps."""
        parsed = parse(frame)
        port = self.port
        self.counts["tx_launched"] += 1
        if parsed is None:
            error(f"port {port} slot {slot}: generated frame without a Pdelay message {frame.hex()}")
            return
        message = parsed.message
        grant = slot - self.owner.rl
        if message.msg_type != PDELAY_RESP_FOLLOW_UP:
            self.follow_ups_gone(grant)
        if message.msg_type == PDELAY_REQ:
            self.requests_gone(grant)
            self.sent_request(frame, slot, stamps[-1], error)
        elif message.msg_type == PDELAY_RESP:
            self.sent_response(frame, parsed, slot, stamps, error)
        else:
            self.sent_follow_up(frame, slot, error)

    def sent_request(self, frame, slot, stamp, error):
        port = self.port
        node = self.node
        expected = node.frame(request(node, self.seq_id), node.udp)
        if frame != expected:
            error(f"port {port} slot {slot}: Pdelay_Req differs\n  seen     {frame.hex()}\n  expected {expected.hex()}")
        late = not self.enabled and self.due_before_stop(slot - self.owner.rl)
        if late:
            # Due before the requester stopped, it still leaves, but a response can only come after the stop, so
            # it opens no exchange
            self.counts["pdly_req_sent"] += 1
            self.seq_id = (self.seq_id + 1) & 0xFFFF
            return
        if not self.enabled or self.interval == 0:
            error(f"port {port} slot {slot}: Pdelay_Req from a port whose requester is disabled or has interval 0")
        elif self.cfg_cycle is not None:
            self.sent_since_enable += 1
            lag = slot - (self.cfg_cycle + self.sent_since_enable * self.interval)
            self.lags.append(lag)
            if lag < 0 or (self.lag_limit is not None and lag > self.lag_limit):
                error(f"port {port}: Pdelay_Req {self.sent_since_enable} left {lag} cycles after its time")
        self.counts["pdly_req_sent"] += 1
        self.closed_before(slot - self.owner.rl)
        self.close(slot, error)
        self.exchange = Exchange(self.seq_id, stamp, slot - self.owner.rl)
        self.seq_id = (self.seq_id + 1) & 0xFFFF

    def close(self, now, error):
        """Close the open exchange at cycle now, counting its timeout if it ran out first."""
        exchange = self.exchange
        if exchange is None or exchange.done:
            return
        age = now - exchange.left
        if abs(age - self.timeout) < TIMEOUT_MARGIN:
            error(f"port {self.port}: exchange closed {age} cycles after its request, too close to the timeout to judge")
        if age >= self.timeout:
            exchange.timed_out = True
            self.counts["pdly_timeouts"] += 1
        exchange.done = True

    def sent_response(self, frame, parsed, slot, stamps, error):
        port = self.port
        message = parsed.message
        self.counts["pdly_resp_sent"] += 1
        while True:
            entry = next((entry for entry in self.pending if not entry.responded), None)
            if entry is None:
                error(f"port {port}: Pdelay_Resp without a request to answer {frame.hex()}")
                return
            request_message = entry.message
            if message.seq_id == request_message.seq_id and message.req_port_id == request_message.src_port_id:
                break
            if self.response_gone(entry, slot - self.owner.rl):
                continue
            if not entry.maybe:
                error(f"port {port}: Pdelay_Resp for sequenceId {message.seq_id}, expected {request_message.seq_id}")
                return
            self.pending.remove(entry)
            self.uncertain.add("pdly_discarded")
        entry.responded = True
        entry.response_slot = slot
        node = self.node
        two_step = message.two_step if message.two_step in entry.forms else (True in entry.forms)
        candidates = []
        for t2 in entry.t2:
            for t3 in stamps:
                if two_step:
                    candidates.append((node.frame(two_step_response(node, request_message, t2), entry.udp), t2, t3))
                    continue
                response, poison = one_step_response(node, request_message, t2, t3)
                if poison:
                    error(f"port {port}: one-step Pdelay_Resp with a turnaround outside the limits; the test cannot judge it")
                candidates.append((node.frame(response, entry.udp), t2, t3))
        expected, t2, t3 = next((candidate for candidate in candidates if candidate[0] == frame), candidates[0])
        if two_step:
            entry.t3 = list(stamps)
            self.follow.append(entry)
        else:
            self.uncertain.update(("tx_corrected", "tx_poisoned", "tx_saturated"))
            self.turnarounds.append((slot - entry.cycle, None))
            entry.done = True
            self.retire()
        if frame != expected:
            error(
                f"port {port}: Pdelay_Resp differs (t2 {t2:#x}, t3 {t3:#x})\n"
                f"  seen     {frame.hex()}\n  expected {expected.hex()}"
            )

    def sent_follow_up(self, frame, slot, error):
        port = self.port
        if not self.follow:
            error(f"port {port}: Pdelay_Resp_Follow_Up without its Pdelay_Resp {frame.hex()}")
            return
        entry = self.follow.popleft()
        self.turnarounds.append((entry.response_slot - entry.cycle, slot - entry.response_slot))
        node = self.node
        candidates = [node.frame(follow_up(node, entry.message, t3), entry.udp) for t3 in entry.t3]
        expected = frame if frame in candidates else candidates[0]
        entry.done = True
        self.retire()
        if frame != expected:
            error(
                f"port {port}: Pdelay_Resp_Follow_Up differs (t3 {entry.t3[0]:#x})\n"
                f"  seen     {frame.hex()}\n  expected {expected.hex()}"
            )

    def retire(self):
        while self.pending and self.pending[0].done:
            self.pending.popleft()

    # Generated frames discarded for a down link

    def link_low(self, first: int, last: int) -> bool:
        return self.owner.link_low is not None and self.owner.link_low(self.port, first, last)

    def link_discard(self, kind: str, cycle: int):
        self.counts["tx_link_down_discard"] += 1
        self.link_discards.append((kind, cycle))

    def response_gone(self, entry, now: int) -> bool:
        """A response that never left was discarded, if the link was down between its request's record and now."""
        if entry.responded or not self.link_low(entry.record, now):
            return False
        if entry.maybe:
            # A request the port may have refused leaves the discard count open
            self.uncertain.add("tx_link_down_discard")
            return False
        self.link_discard("Pdelay_Resp", entry.record)
        entry.done = True
        self.pending.remove(entry)
        return True

    def follow_ups_gone(self, now: int):
        """Nothing else starts between a Pdelay_Resp and its follow-up, so a follow-up still owed was discarded."""
        while self.follow and self.link_low(self.follow[0].response_slot - self.owner.rl + FOLLOW_UP_TAKE, now):
            entry = self.follow.popleft()
            self.link_discard("Pdelay_Resp_Follow_Up", entry.response_slot)
            entry.done = True
            self.retire()

    def due(self, number: int) -> int:
        return self.cfg_cycle + 2 + number * self.interval

    def requests_gone(self, grant: int):
        """Requests due ahead of the one in the slot granted in cycle grant.

        A request is taken before the next one falls due, or it waits and the two go as one. So one that did not
        leave by then was discarded, if the link was down in its time.
        """
        if not self.enabled or not self.interval or self.cfg_cycle is None:
            return
        number = self.sent_since_enable + 1
        while grant > self.due(number + 1) + REQUEST_TAKE and self.link_low(
            self.due(number), self.due(number + 1) + REQUEST_TAKE
        ):
            self.link_discard("Pdelay_Req", self.due(number))
            number += 1
        self.sent_since_enable = number - 1

    def due_before_stop(self, grant: int) -> bool:
        """A request that fell due before the enable was cleared and had not left yet; it is taken as sent."""
        if self.disabled is None or self.cfg_cycle is None or not self.interval:
            return False
        number = self.sent_since_enable + 1
        if self.due(number) > self.disabled or grant - self.due(number) > REQUEST_LATE:
            return False
        self.sent_since_enable = number
        return True

    def requests_left(self, end):
        """Requests due before cycle end that never left; those due while the link was down were discarded."""
        if self.cfg_cycle is None or not self.interval or end is None:
            return
        number = self.sent_since_enable + 1
        while self.due(number) + REQUEST_TAKE < end:
            if not self.link_low(self.due(number), min(self.due(number + 1) + REQUEST_TAKE, end)):
                break
            if self.due(number + 1) + REQUEST_TAKE > end and self.disabled is not None:
                # The requester stopped while this one may still have been on its way
                self.uncertain.add("tx_link_down_discard")
            self.link_discard("Pdelay_Req", self.due(number))
            number += 1
        self.sent_since_enable = number - 1

    def finish_discards(self, now: int):
        """Answers still owed at a quiet point were discarded where the link was down since their request."""
        self.follow_ups_gone(now)
        for entry in [entry for entry in self.pending if not entry.done]:
            self.response_gone(entry, now)

    def waiting(self) -> list:
        """Requests that must still be answered."""
        return [entry for entry in self.pending if not entry.done and not entry.maybe]

    def settle(self, now, error):
        """Count the timeout of an exchange that ran out by cycle now; maybe-requests left unanswered were discarded."""
        exchange = self.exchange
        if exchange is not None and not exchange.done and now - exchange.left >= self.timeout + TIMEOUT_MARGIN:
            exchange.timed_out = exchange.done = True
            self.counts["pdly_timeouts"] += 1
        self.finish_discards(now)
        self.requests_left(self.disabled if self.disabled is not None else now - REQUEST_LATE)
        for entry in list(self.pending):
            if entry.maybe and not entry.responded:
                self.pending.remove(entry)
                self.uncertain.add("pdly_discarded")


class PeerDelay:
    """Peer delay of every port, driven by register writes and by the frames at the MAC side."""

    def __init__(self, num_ports=8, rl=19, error=None):
        self.rl = rl
        self.error = error or (lambda message: None)
        self.clock_id = 0
        self.ipv4 = 0
        self.ports = [PortModel(self, port) for port in range(num_ports)]
        self.arithmetic = Arithmetic(num_ports)
        self.link_low = None
        self.unsure_ports = {}

    def write(self, address: int, value: int, cycle: int):
        if address == 0x090:
            self.clock_id = (self.clock_id & ~0xFFFF_FFFF) | value
        elif address == 0x094:
            self.clock_id = (self.clock_id & 0xFFFF_FFFF) | value << 32
        elif address == 0x098:
            self.ipv4 = value
        elif 0x200 <= address < 0x300 and address & 0x1F == 0:
            model = self.ports[(address - 0x200) >> 5]
            if model.modes(cycle, cycle) != {value & 0x7}:
                model.switched.append(cycle)
            if not value & 1:
                model.closed_before(cycle)
                model.close(cycle, self.error)
            model.mode_history.append((cycle + 1, value & 0x7))
        elif 0x300 <= address < 0x400:
            model = self.ports[(address - 0x300) >> 5]
            offset = address & 0x1F
            if offset == 0x00:
                model.write_cfg(value, cycle)
            elif offset == 0x04:
                model.interval = value
            elif offset == 0x08:
                model.timeout = value
            elif offset == 0x0C:
                model.mac = model.mac[:2] + value.to_bytes(4, "big")
            elif offset == 0x10:
                model.mac = (value & 0xFFFF).to_bytes(2, "big") + model.mac[2:]

    def idle(self) -> bool:
        return not any(model.waiting() or model.follow for model in self.ports)

    def finish_discards(self, now: int):
        for model in self.ports:
            model.finish_discards(now)
