"""Stress and corner helpers: tolerant scoreboard, frame mix, bursts and cover points."""

import copy
import itertools
import random
import struct
from collections import defaultdict

from cocotb.triggers import with_timeout

import engine
import regs
from correction import CF_MAX, CF_MIN, RESIDENCE_LIMIT, RR_LIMIT, RR_MIN
from engine import CYCLE_TIME, MASK64, NUM_DOMAINS, NUM_PORTS, SUBNS_MAX, Cls, cross_time, wire_free
from frames import (
    ANNOUNCE,
    DELAY_REQ,
    DELAY_RESP,
    FOLLOW_UP,
    MANAGEMENT,
    MIN_LENGTH,
    PDELAY_REQ,
    PDELAY_RESP,
    PDELAY_RESP_FOLLOW_UP,
    PTP_HEADER_LEN,
    SIGNALING,
    SYNC,
    TPID_CTAG,
    TPID_STAG,
    TWO_STEP_FLAG,
    UDP_EVENT,
    UDP_GENERAL,
    FrameSpec,
    fcs_ok,
    ptp_message,
    to_beats,
    walk,
    with_fcs,
)
from topenv import CLOCK_PS, RECORD_FIELDS_PTP, RxFrame, Scoreboard, TopEnv, describe_mismatch, seed
from tracker import COUNTERS as TRACKER_COUNTERS
from traffic import DOMAINS, ppm_rate

UNKNOWN_DOMAIN = 200
ONE_STEP_TYPES = (SYNC, DELAY_REQ, PDELAY_REQ, PDELAY_RESP)
TWO_STEP_CASES = ((SYNC, TWO_STEP_FLAG), (PDELAY_RESP, TWO_STEP_FLAG), (FOLLOW_UP, 0), (PDELAY_RESP_FOLLOW_UP, 0))
EITHER = ("tx_link_down_discard", "tx_follow_up_dropped")
# Cycles from a Pdelay frame's first beat within which a PORT_MODE write may still reach it
PDELAY_MARGIN = 2048
GENERAL_TYPES = (ANNOUNCE, DELAY_RESP, SIGNALING, MANAGEMENT)
MAX_FRAME = 1522
JUMBO_FRAME = 9600


# Header geometry


def cf_offsets():
    """Every correctionField offset the header rules allow, as (udp, vlans, ihl, offset)."""
    out = [(False, vlans, 5, 14 + 4 * vlans + 8) for vlans in range(3)]
    out += [(True, vlans, ihl, 14 + 4 * vlans + 4 * ihl + 8 + 8) for vlans in range(3) for ihl in range(5, 16)]
    return out


def position(offset, lane=0):
    """Beat and lane of a frame offset, on a stream whose first byte sits on lane."""
    return (offset + lane) // 8, (offset + lane) % 8


ALL_TX_CF = {position(offset) for *_, offset in cf_offsets()}
ALL_RX_CF = {position(offset, lane) for *_, offset in cf_offsets() for lane in (0, 4)}


def overhead(udp, vlans, ihl):
    """Bytes of a frame around its PTP message, FCS included."""
    return 14 + 4 * vlans + (4 * ihl + 8 if udp else 0) + 4


def vlan_count(body: bytes) -> int:
    count = 0
    while count < 2 and len(body) >= 14 + 4 * count and body[12 + 4 * count : 14 + 4 * count] in (b"\x81\x00", b"\x88\xa8"):
        count += 1
    return count


def options_of(rng, ihl):
    """IPv4 options for an IHL: NOPs, a router alert, or arbitrary bytes."""
    size = 4 * (ihl - 5)
    if not size:
        return b""
    kind = rng.random()
    if kind < 0.4:
        return b"\x01" * size
    if kind < 0.7:
        return bytes([0x94, 0x04, 0, 0]) + b"\x01" * (size - 4)
    return bytes(rng.randrange(256) for _ in range(size))


def with_tpids(frame: bytes, tpids) -> bytes:
    """Replace the TPIDs of a tagged frame, keeping a good FCS good."""
    body = bytearray(frame[:-4])
    for index, tpid in enumerate(tpids):
        body[12 + 4 * index : 14 + 4 * index] = struct.pack(">H", tpid)
    if fcs_ok(frame):
        return with_fcs(bytes(body))
    return bytes(body) + frame[-4:]


def edit(frame: bytes, offset: int, data: bytes) -> bytes:
    """Overwrite bytes before the FCS and refresh a good FCS."""
    body = bytearray(frame[:-4])
    body[offset : offset + len(data)] = data
    return with_fcs(bytes(body)) if fcs_ok(frame) else bytes(body) + frame[-4:]


# Frame recipes


class Maker:
    """Frames of every shape for one environment."""

    def __init__(self, env):
        self.env = env
        self.rng = env.rng

    def message(
        self, port, msg, domain=0, cf=0, flags=0, body_len=None, length=None, version=2, high=0, minor=0, seq_id=None, source=None
    ):
        ptp = ptp_message(
            msg,
            seq_id=self.env.next_sequence() if seq_id is None else seq_id,
            domain=domain,
            flags=flags,
            cf=cf,
            src_port_id=self.source(port) if source is None else source,
            version=version,
            length=length,
            body_len=body_len,
            fill=self.rng.randrange(256),
        )
        return bytes([ptp[0] | (high << 4), ptp[1] | (minor << 4)]) + ptp[2:]

    def source(self, port):
        return (0x0200_0000_0000_0000 << 16) | (port << 8) | self.rng.randrange(256)

    def frame(
        self,
        port,
        msg,
        udp=False,
        vlans=0,
        ihl=5,
        size=None,
        domain=0,
        cf=0,
        flags=0,
        udp_port=None,
        tpids=None,
        spare=0,
        pad=True,
        **fields,
    ):
        """A PTP frame; size is the whole frame with FCS, spare the bytes after messageLength."""
        rng = self.rng
        minimum = MIN_LENGTH.get(msg, 44) - PTP_HEADER_LEN
        body_len = minimum
        if size is not None:
            body_len = max(minimum, size - overhead(udp, vlans, ihl) - PTP_HEADER_LEN)
        length = PTP_HEADER_LEN + max(minimum, body_len - spare)
        message_fields = {key: fields.pop(key) for key in ("version", "high", "minor", "length", "seq_id", "source") if key in fields}
        length = message_fields.pop("length", length)
        if "ihl_field" in fields:
            fields["ihl"] = fields.pop("ihl_field")
        ptp = self.message(port, msg, domain, cf, flags, body_len=body_len, length=length, **message_fields)
        if udp_port is None:
            udp_port = UDP_EVENT if msg in ONE_STEP_TYPES or msg == SYNC else rng.choice((UDP_EVENT, UDP_GENERAL))
        spec = FrameSpec(
            ptp=ptp,
            udp=udp,
            vlans=[rng.randint(1, 4094) for _ in range(vlans)],
            ip_options=options_of(rng, ihl) if udp else b"",
            udp_port=udp_port,
            pad=pad,
            **fields,
        )
        frame = spec.build()
        if tpids:
            frame = with_tpids(frame, tpids)
        return frame

    def shape(self, jumbo=0.0):
        """Random (udp, vlans, ihl, lane, size, tpids)."""
        rng = self.rng
        udp = rng.random() < 0.5
        vlans = rng.choice((0, 1, 2))
        ihl = rng.choice((5, 5, 5, 6, rng.randint(6, 15), 15)) if udp else 5
        lane = rng.choice((0, 4))
        pick = rng.random()
        if pick < jumbo:
            size = rng.randint(MAX_FRAME + 1, JUMBO_FRAME)
        elif pick < 0.55:
            size = None
        elif pick < 0.85:
            size = rng.randint(64, 400)
        elif pick < 0.96:
            size = rng.randint(400, MAX_FRAME)
        else:
            size = MAX_FRAME
        tpids = tuple(rng.choice((TPID_CTAG, TPID_STAG)) for _ in range(vlans)) if rng.random() < 0.3 else None
        return udp, vlans, ihl, lane, size, tpids

    def plain(self, size):
        self.env.sequence += 1
        payload = self.env.sequence.to_bytes(4, "big") + bytes(self.rng.randrange(256) for _ in range(max(0, size - 22)))
        return FrameSpec(payload=payload, ethertype=self.rng.choice((0x88B5, 0x0806, 0x86DD, 0x88F8))).build()

    def mixed(self, port, jumbo=0.005, pdelay_req=True):
        """(frame, lane, error beat, age, kind) from the soak mix; without pdelay_req no Pdelay_Req reaches the engine whole."""
        rng = self.rng
        one_step_types = ONE_STEP_TYPES if pdelay_req else tuple(msg for msg in ONE_STEP_TYPES if msg != PDELAY_REQ)
        udp, vlans, ihl, lane, size, tpids = self.shape(jumbo)
        shape = dict(udp=udp, vlans=vlans, ihl=ihl, size=size, tpids=tpids)
        domain = rng.choice(DOMAINS)
        cf = random_cf(rng)
        flags = rng.choice((0, 0, 0, 0x0400, 0x0008, 0xFDFF & rng.getrandbits(16)))
        extras = {}
        if rng.random() < 0.2:
            extras = dict(high=rng.randrange(16), minor=rng.randrange(2))
        pick = rng.random()
        error_beat = None
        age = None
        if pick < 0.42:
            msg = rng.choice(one_step_types)
            if msg in (SYNC, PDELAY_RESP):
                flags &= ~TWO_STEP_FLAG
            elif rng.random() < 0.2:
                flags |= TWO_STEP_FLAG
            frame = self.frame(port, msg, domain=domain, cf=cf, flags=flags, spare=rng.choice((0, 0, 0, 6)), **shape, **extras)
            kind = "one-step"
        elif pick < 0.54:
            msg, two_step = rng.choice(TWO_STEP_CASES)
            frame = self.frame(port, msg, domain=domain, cf=cf, flags=(flags & ~TWO_STEP_FLAG) | two_step, **shape, **extras)
            kind = "two-step"
        elif pick < 0.62:
            msg = rng.choice(GENERAL_TYPES)
            frame = self.frame(port, msg, domain=domain, cf=cf, flags=flags, udp_port=UDP_GENERAL, **shape)
            kind = "general"
        elif pick < 0.67:
            msg = rng.choice(one_step_types + GENERAL_TYPES)
            frame = self.frame(port, msg, domain=UNKNOWN_DOMAIN, cf=cf, **shape)
            kind = "unknown domain"
        elif pick < 0.75:
            frame, kind = self.not_ptp(port, shape)
        else:
            frame, kind = self.damaged(port, shape, domain)
            if kind == "mac error":
                error_beat = rng.randrange(len(to_beats(frame, lane)))
        if frame and rng.random() < 0.02:
            age = rng.randint(16, 40)
            kind += ", tag too old"
        elif rng.random() < 0.03:
            age = 15
        return frame, lane, error_beat, age, kind

    def not_ptp(self, port, shape):
        rng = self.rng
        pick = rng.random()
        if pick < 0.5:
            size = shape["size"] or rng.choice((64, 65, 100, 300))
            return self.plain(size), "plain"
        if pick < 0.65:
            return self.frame(port, SYNC, ip_protocol=6, **dict(shape, udp=True)), "ipv4 tcp"
        if pick < 0.8:
            return self.frame(port, SYNC, udp_port=rng.choice((7, 1319, 321, 318)), **dict(shape, udp=True)), "udp port"
        if pick < 0.9:
            frame = FrameSpec(ptp=self.message(port, SYNC), vlans=[1, 2, 3]).build()
            return frame, "three tags"
        return self.frame(port, SYNC, ethertype=0x88F8, **dict(shape, udp=False)), "other ethertype"

    def damaged(self, port, shape, domain):
        """A frame of class Truncated, Malformed, FcsError or MacError."""
        rng = self.rng
        msg = rng.choice(ONE_STEP_TYPES + GENERAL_TYPES + (FOLLOW_UP,))
        pick = rng.random()
        if pick < 0.22:
            whole = self.frame(port, msg, domain=domain, **shape)
            info = walk(whole[:-4])
            need = info.ptp_offset + int.from_bytes(whole[info.ptp_offset + 2 : info.ptp_offset + 4], "big")
            return with_fcs(whole[: rng.randrange(min(need, len(whole) - 4))]), "truncated"
        if pick < 0.3:
            minimum = MIN_LENGTH[msg]
            return self.frame(port, msg, domain=domain, length=minimum + 4 * rng.randint(4, 300), **dict(shape, size=None)), "length past end"
        if pick < 0.55:
            case = rng.randrange(7 if shape["udp"] else 3)
            if case == 0:
                return self.frame(port, msg, domain=domain, version=rng.choice((0, 1, 3, 15)), **shape), "ptp version"
            if case == 1:
                return self.frame(port, rng.choice((4, 5, 6, 7, 0xE, 0xF)), domain=domain, **shape), "message type"
            if case == 2:
                return self.frame(port, msg, domain=domain, length=MIN_LENGTH[msg] - rng.randint(1, 10), **shape), "short length"
            fields = rng.choice(
                (
                    {"ip_csum_error": True},
                    {"ip_flags_frag": 0x2000},
                    {"ip_flags_frag": 0x4000 | rng.randint(1, 0x1FFF)},
                    {"ip_version": rng.choice((0, 5, 6))},
                    {"ihl_field": rng.randint(0, 4)},
                    {"ip_flags_frag": 0x2000, "ip_protocol": 6},
                )
            )
            return self.frame(port, msg, domain=domain, **shape, **fields), "ipv4 " + next(iter(fields))
        if pick < 0.78:
            frame = self.frame(port, msg, domain=domain, **shape)
            where = rng.randrange(len(frame))
            flipped = bytearray(frame)
            flipped[where] ^= 1 << rng.randrange(8)
            return bytes(flipped), "fcs"
        return self.frame(port, msg, domain=domain, **shape), "mac error"


def random_cf(rng):
    pick = rng.random()
    if pick < 0.45:
        return rng.randrange(0, 1 << 40)
    if pick < 0.75:
        return -rng.randrange(0, 1 << 40)
    if pick < 0.9:
        return rng.randrange(-(1 << 63), 1 << 63)
    return rng.choice((CF_MAX - rng.randrange(1 << 30), CF_MIN + rng.randrange(1 << 20)))


# Rates whose products with a residence often end in exactly one half, and the edges of the range
TIE_RATES = (RR_MIN, (1 << 40) - (1 << 38), (1 << 40) + (1 << 38), (1 << 40) + (1 << 37), RR_LIMIT - (1 << 37))



# Environment with register writes of free outcome under traffic


class EdgeRandom(random.Random):
    """Random source that can pin the sub-cycle offsets the MAC models draw to chosen values."""

    offsets = None

    def randint(self, a, b):
        if self.offsets and (a, b) == (0, SUBNS_MAX):
            return self.choice(self.offsets)
        return super().randint(a, b)


# Registers feeding the record, in groups with the record fields that each group decides; the rates are matched alone
REGISTER_GROUPS = (
    ("domain", ("valid", "number"), ("cls", "domain_idx")),
    ("port", ("rx_latency", "asymmetry"), ("stamp",)),
    ("port", ("p2p", "link_delay"), ("link_delay", "action")),
)


def mixed_configs(configs, port, group, names, limit=1024):
    """Configurations that take each register of one group from any of configs, and the others from the first."""
    choices = []
    for index in range(NUM_DOMAINS) if group == "domain" else (port,):
        for name in names:
            targets = [cfg.domains[index] if group == "domain" else cfg.ports[index] for cfg in configs]
            values = sorted({getattr(target, name) for target in targets})
            if len(values) > 1:
                choices.append((index, name, values))
    total = 1
    for *_, values in choices:
        total *= len(values)
    if total > limit:
        return
    for combo in itertools.product(*[values for *_, values in choices]):
        cfg = copy.deepcopy(configs[0])
        for (index, name, _), value in zip(choices, combo):
            setattr(cfg.domains[index] if group == "domain" else cfg.ports[index], name, value)
        yield cfg


class StressScoreboard(Scoreboard):
    """Scoreboard that accepts the old or the new value of a register written while a frame passes."""

    def __init__(self, env):
        super().__init__(env)
        self.matched_cfg = None
        self.either = [0] * NUM_PORTS
        self.maybe_requests = {"alloc": 0, "lookup": 0}

    def flush(self):
        super().flush()
        self.two_step.set_age_limit(0)
        self.two_step.tracker.counts = dict.fromkeys(TRACKER_COUNTERS, 0)
        self.two_step.tracker.maybe_stale = 0
        self.either = [0] * NUM_PORTS
        self.maybe_requests = {"alloc": 0, "lookup": 0}

    def fabric_received(self, port, data, raw):
        if port not in self.allow_overflow:
            return super().fabric_received(port, data, raw)
        before = list(self.rx[port])
        record = super().fabric_received(port, data, raw)
        lost = before[: len(before) - len(self.rx[port])]
        if lost and record is not None and record.cls != Cls.OVERFLOW:
            lost.pop()
        for head in lost:
            self.overflow_lost(port, head.item.frame)
        return record

    def overflow_lost(self, port, frame):
        """A frame cut or dropped by the ingress FIFO may or may not have made its tracker request."""
        info = walk(frame[:-4] if len(frame) >= 4 else b"")
        request = engine.tracker_request(info, Cls.PTP, port, self.env.cfg.ports[port])
        if request is not None:
            self.maybe_requests[request[0]] += 1

    def judge_record(self, port, head, record):
        expected = self.match(port, head, record)
        if expected is None:
            expected = head.result
            self.matched_cfg = None
            problems = self.record_problems(record, expected.record)
            env = self.env
            changes = [env.history_cycle[version] for version in sorted(env.history) if version >= head.cfg_version]
            self.env.error(
                f"port {port}: ingress record differs from every register value the frame may see: "
                + "; ".join(problems)
                + f"\n  tag cycle {head.item.tag_cycle}, first beat in cycle {head.first_cycle}, record in cycle {env.cycle}, "
                + f"registers in force from cycles {changes}"
                + f"\n  frame {head.item.frame.hex()}"
            )
        return expected

    def ingress_checked(self, port, head, expected):
        self.env.cover.ingress(port, head.item, expected)

    def ingress_cut(self, port):
        self.env.cover.classes[port].add(Cls.OVERFLOW.name)

    def match(self, port, head, record):
        env = self.env
        item = head.item
        configs = env.configs_since(head.cfg_version)

        def attempt(cfg):
            result = engine.ingress(item.frame, port, item.error_beat is not None, item.age, item.tag_cycle, item.subns, cfg)
            if self.record_problems(record, result.record):
                return None
            self.matched_cfg = cfg
            return result

        for cfg in configs:
            result = attempt(cfg)
            if result is not None:
                return result
        if len(configs) > 1:
            return self.match_groups(port, head, record, configs)
        return None

    def match_groups(self, port, head, record, configs):
        """Each group of registers may have been read before or after another write, so each is matched alone."""
        item = head.item
        found = []
        for group, names, decided in REGISTER_GROUPS:
            for cfg in mixed_configs(configs, port, group, names):
                result = engine.ingress(item.frame, port, item.error_beat is not None, item.age, item.tag_cycle, item.subns, cfg)
                fields = [name for name in engine.specified_fields(result.record) if name in decided]
                if not engine.record_diff(record, result.record, fields):
                    found.append((cfg, result))
                    break
            else:
                return None
        (cfg, result), _, (link_cfg, _) = found
        if not self.unrelated_agree(record, result.record):
            return None

        # Each half of a rate ratio is a register of its own
        if "rr" in engine.specified_fields(result.record):
            rates = {other.domains[result.record.domain_idx].rr for other in configs}
            if record.rr not in {(high & ~0xFFFF_FFFF) | (low & 0xFFFF_FFFF) for high in rates for low in rates}:
                return None
        self.matched_cfg = copy.deepcopy(cfg)
        self.matched_cfg.ports[port].p2p = link_cfg.ports[port].p2p
        return result

    @staticmethod
    def unrelated_agree(seen, expected):
        """True when the fields that no register decides agree."""
        decided = {name for _, _, fields in REGISTER_GROUPS for name in fields} | {"rr"}
        names = [name for name in engine.specified_fields(expected, RECORD_FIELDS_PTP) if name not in decided]
        return not engine.record_diff(seen, expected, names)

    def two_step_ingress(self, port, head, expected, record):
        # The tracker request depends on PORT_MODE.p2p, so it is judged with the registers the record matched
        env = self.env
        cfg = self.matched_cfg or env.cfg
        problems = self.two_step.ingress(port, head.item.frame, expected.cls, record, cfg, head.first_cycle, env.cycle or 0)
        for problem in problems:
            env.error(f"port {port}: ingress record: {problem}")

    def fabric_sent(self, port, data, record):
        super().fabric_sent(port, data, record)
        self.tx[port][-1].cfg_version = self.env.cfg_version

    # Two-step copies

    def residences(self, port, record):
        """Residences a Follow_Up copy may read on a port, None for a miss."""
        two_step = self.two_step
        value = two_step.slot(port, record)
        if value is None:
            return [None]
        entry = record.tracked
        slot = entry.slots[port]
        values = list(getattr(slot, "alternatives", [value]))
        if getattr(slot, "maybe_empty", False) or two_step.tracker.may_age(entry, self.env.cycle or 0):
            values.append(None)
        return values

    def candidates(self, port, head, frame=None):
        """Expected egress results for every TX_LATENCY in force and every residence the copy may read."""
        env = self.env
        configs = env.configs_since(getattr(head, "cfg_version", env.cfg_version))
        latencies = sorted({cfg.ports[port].tx_latency for cfg in configs}) if frame else [0]
        out = []
        for latency in latencies:
            eg_stamp = (engine.frt_stamp(frame.slot) + (frame.subns << 8) + latency) & MASK64 if frame else 0
            for residence in self.residences(port, head.record):
                out.append(engine.egress(head.frame, head.record, port, eg_stamp, residence, env.cycle))
        return out

    def sync_launched(self, port, head, options, expected):
        """A two-step Sync copy left; each TX_LATENCY in force may have given its slot another residence."""
        cycle = self.env.cycle or 0
        stamps = [option.stamp for option in options if option.action == expected.action]
        values = sorted({stamp for stamp in stamps if stamp is not None})
        chosen = next((option for option in options if option.stamp is not None), expected)
        self.two_step.launched(port, head.record, chosen, cycle)
        entry = getattr(head.record, "tracked", None)
        if entry is not None and values:
            slot = entry.slots[port]
            slot.alternatives = values
            slot.maybe_empty = None in stamps

    def copy_gone(self, port, head, options, previous):
        """A copy that left no frame: discarded for a down link, dropped, or either where the link window allows both."""
        env = self.env
        drop = next((option for option in options if option.action == engine.DROP), None)
        if drop is None:
            if self.may_discard(port, head, previous=previous):
                self.link_discard(port, head)
                return True
            return False
        surely = head.handover is not None and env.link_seen(port, head.handover, 0) is False
        if surely:
            self.link_discard(port, head)
            env.cover.gone(True)
            return True
        if self.may_discard(port, head, previous=previous, quiet=True):
            # A discard and a drop both finish the port for the tracker
            self.discarded[port] += 1
            self.either[port] += 1
            self.two_step.discarded(port, head.record, env.cycle or 0, head.handover)
            self.last_sent[port] = None
            env.cover.gone(True)
            return True
        entry = getattr(head.record, "tracked", None)
        tracker = self.two_step.tracker
        if entry is not None and self.two_step.slot(port, head.record) is not None:
            slot = entry.slots[port]
            if not getattr(slot, "maybe_empty", False) and tracker.may_age(entry, env.cycle or 0):
                # The design aged the entry inside its window before this copy left
                tracker.end_early(entry, env.cycle or 0)
                self.two_step.aged_early += 1
        self.follow_up_dropped(port, head, drop)
        env.cover.gone(False)
        return True

    def tx_frame(self, frame):
        env = self.env
        port = frame.port
        queue = self.tx[port]
        data = bytes(frame.data)
        while queue:
            head = queue.popleft()
            options = self.candidates(port, head, frame)
            expected = next((option for option in options if option.action != engine.DROP and data == option.frame), None)
            if expected is not None and not self.twin_behind(port, head, frame):
                break
            if self.copy_gone(port, head, options, previous=-2):
                continue
            env.error(describe_mismatch(port, frame, data, options[0], head))
            return
        else:
            env.error(f"port {port}: unexpected frame on the MAC {data.hex()}")
            return
        self.link_sent(port, head, frame)
        env.count(port, expected.counts)
        self.checked[port][expected.action] += 1
        record = head.record
        if record is not None and record.cls == Cls.PTP and record.two_step and record.msg_type in (SYNC, PDELAY_RESP):
            self.sync_launched(port, head, options, expected)
        else:
            self.two_step.launched(port, record, expected, env.cycle or 0, head.handover)
        if expected.action != engine.POISON and fcs_ok(head.frame) and not fcs_ok(data):
            env.error(f"port {port}: frame fails the FCS check")
        if expected.action == engine.CORRECT:
            self.corrections.append((port, frame.slot, expected.residence, expected.value, expected.exact))
        env.cover.egress(port, frame, expected, head)
        env.tx_done += 1

    def finish_discards(self):
        env = self.env
        for port in range(NUM_PORTS):
            while self.tx[port]:
                head = self.tx[port][0]
                options = self.candidates(port, head)
                if any(option.action == engine.DROP for option in options):
                    self.copy_gone(port, self.tx[port].popleft(), options, previous=-1)
                elif self.may_discard(port, head):
                    self.link_discard(port, self.tx[port].popleft())
                else:
                    break
            if port in self.allow_overflow:
                while self.rx[port]:
                    self.overflow_lost(port, self.rx[port].popleft().item.frame)
                    self.outcomes[port].append(("dropped", 0))
                    self.overflow_dropped[port] += 1
                    env.count(port, {"rx_overflow": 1})


class StressEnv(TopEnv):
    def __init__(self, dut, seed_value, cover):
        super().__init__(dut, seed_value)
        self.rng = EdgeRandom(seed_value)
        self.sb = StressScoreboard(self)
        self.cover = cover
        self.history = {self.cfg_version: self.cfg}
        self.history_cycle = {self.cfg_version: 0}
        self.make = Maker(self)
        self.pdelay_started = [-PDELAY_MARGIN] * NUM_PORTS

    def pdelay_received(self, item, n):
        info = walk(item.frame[:-4] if len(item.frame) >= 4 else b"")
        if info.ptp and info.msg_type in (PDELAY_REQ, PDELAY_RESP, PDELAY_RESP_FOLLOW_UP):
            self.pdelay_started[item.port] = n
        super().pdelay_received(item, n)

    def mirror(self, address, value, cycle):
        # The peer-delay model places a Pdelay frame by the mode at its first beat, but a p2p bit written while the
        # frame is received may reach it either way, so its pdly_discarded is left unjudged
        if 0x200 <= address < 0x300 and address & 0x1F == 0:
            port = (address - 0x200) >> 5
            if (value ^ int(self.cfg.ports[port].p2p)) & 1 and cycle - self.pdelay_started[port] < PDELAY_MARGIN:
                self.pdelay.ports[port].uncertain.add("pdly_discarded")
        super().mirror(address, value, cycle)
        self.history[self.cfg_version] = self.cfg
        self.history_cycle.setdefault(self.cfg_version, cycle + 1)
        if address == regs.TRK_AGE_LIMIT:
            self.sb.two_step.set_age_limit(value & 0xFFFF)
        elif address in (regs.counter(port, name) for port in range(NUM_PORTS) for name in EITHER):
            self.sb.either[(address - 0x400) >> 7] = 0

    def on_reset(self):
        super().on_reset()
        self.cfg_version += 1
        self.history = {self.cfg_version: self.cfg}
        self.history_cycle = {self.cfg_version: 0}
        self.pdelay_started = [-PDELAY_MARGIN] * NUM_PORTS

    def configs_since(self, version):
        return [self.history[v] for v in sorted(self.history) if v >= version] or [self.cfg]

    async def set_domains(self, rates=None, numbers=DOMAINS):
        for index, number in enumerate(numbers):
            await self.set_domain(index, number, (1 << 40) if rates is None else rates[index])

    async def drain_and_check(self, limit=60_000, ports=range(NUM_PORTS)):
        await self.drain(limit=limit)
        await self.check_counters(ports=ports)
        await self.check_tracker()
        self.cover.absorb(self)

    async def check_counters(self, ports=range(NUM_PORTS), skip=()):
        """As the base check, with a Follow_Up copy that left no frame near a link flap counted as either kind."""
        await super().check_counters(ports=ports, skip=tuple(skip) + EITHER)
        for port in ports:
            if any(name in skip or name in self.pdelay.ports[port].uncertain for name in EITHER):
                continue
            either = self.sb.either[port]
            values = [await self.read(regs.counter(port, name)) for name in EITHER]
            low = [self.expected_counts[port][name] + self.pdelay.ports[port].counts[name] for name in EITHER]
            if sum(values) != sum(low) + either or any(not low[i] <= values[i] <= low[i] + either for i in range(2)):
                self.error(
                    f"port {port}: counters {' and '.join(EITHER)} read {values}, expected {low} "
                    f"with {either} copies that may be either"
                )

    async def check_tracker(self):
        """TRK_LIVE and the tracker counters at a quiet point.

        Entries inside their aging window may be gone, and frames lost to overflow may have made their requests.
        """
        model = self.sb.two_step
        model.advance(self.cycle)
        aging = len(model.tracker.uncertain(self.cycle))
        allocs = self.sb.maybe_requests["alloc"]
        lookups = self.sb.maybe_requests["lookup"]
        slack = {
            "trk_alloc": allocs,
            "trk_refused_full": allocs,
            "trk_refused_collision": allocs,
            "trk_ambiguous": allocs,
            "trk_lookup_hit": lookups,
            "trk_lookup_miss": lookups,
            "trk_aged": aging + allocs,
            "trk_stale": model.tracker.maybe_stale,
        }
        live = await self.read(regs.TRK_LIVE) & 0x1FF
        expected = model.tracker.live
        if not expected - aging <= live <= expected + allocs:
            self.error(f"TRK_LIVE reads {live}, expected {expected} less up to {aging} aging, plus up to {allocs} from overflow")
        for name in TRACKER_COUNTERS:
            value = await self.read(regs.global_counter(name))
            expected = model.counts[name]
            if not expected <= value <= expected + slack.get(name, 0):
                self.error(f"counter {name} reads {value}, expected {expected}" + (f" to {expected + slack[name]}" if slack.get(name) else ""))


async def run(dut, body, seed_value, max_cycles, cover):
    """Bring the stress environment up and run body(env) under a cycle watchdog."""
    env = StressEnv(dut, seed(seed_value), cover)
    env.log.info("seed %d, watchdog %d cycles", seed(seed_value), max_cycles)

    async def whole():
        await env.start()
        await body(env)
        cover.absorb(env)
        env.finish()

    await with_timeout(whole(), max_cycles * CLOCK_PS, "ps")
    return env


# Stimulus helpers


def burst(env, port, frames, age=2, start=None):
    """Queue (frame, lane) pairs on a receive port with no idle cycle between them."""
    mac = env.mac_rx
    cycle = start if start is not None else max((env.cycle or 0) + 4, mac.last_delivery[port] + 1)
    items = []
    for frame, lane in frames:
        item = RxFrame(port, bytes(frame), lane)
        item.beats = to_beats(item.frame, lane)
        item.delivery = cycle
        item.tag_cycle = cycle - age
        item.subns = env.rng.randint(0, SUBNS_MAX)
        mac.queue[port].append(item)
        items.append(item)
        cycle += len(item.beats)
    mac.last_delivery[port] = cycle
    mac.wire_free[port] = max(mac.wire_free[port], cycle * CYCLE_TIME)
    return items


def random_mask(rng, source, fan=(0.6, 0.9)):
    others = [port for port in range(NUM_PORTS) if port != source]
    pick = rng.random()
    if pick < fan[0]:
        chosen = [rng.choice(others)]
    elif pick < fan[1]:
        chosen = rng.sample(others, rng.randint(2, 3))
    else:
        chosen = others
    return sum(1 << port for port in chosen)


async def random_ports(env, ports=range(NUM_PORTS), e2e=(), peers=()):
    """Random calibration and link delay; the ports in e2e stay end to end and those in peers peer to peer."""
    rng = env.rng
    for port in ports:
        await env.set_port(
            port,
            p2p=port in peers or (port not in e2e and rng.random() < 0.4),
            rx_latency=rng.randrange(0, 400 << 16),
            tx_latency=rng.randrange(0, 400 << 16),
            asymmetry=rng.randrange(-(20 << 16), 20 << 16),
            link_delay=rng.randrange(0, 500 << 16),
        )


async def free_write(env, e2e=(), peers=()):
    """One write whose effect on frames in flight the specification leaves free.

    The ports in e2e stay end to end. The ports in peers stay peer to peer and keep their latencies, because their
    neighbors time the engine's answers with them.
    """
    rng = env.rng
    port = rng.randrange(NUM_PORTS)
    domain = rng.randrange(NUM_DOMAINS)
    pick = rng.random()
    if pick < 0.25:
        rate = ppm_rate(rng.uniform(-200, 200))
        pick = rng.random()
        if pick < 0.15:
            rate = rng.choice((RR_MIN - 1, RR_LIMIT, 0, (1 << 42) - 1))
        elif pick < 0.3:
            rate = rng.choice(TIE_RATES)
        await env.write(regs.domain_rr_lo(domain), rate & 0xFFFF_FFFF)
        await env.write(regs.domain_rr_hi(domain), rate >> 32)
    elif pick < 0.33:
        valid = not env.cfg.domains[domain].valid or rng.random() < 0.7
        await env.write(regs.domain_cfg(domain), (int(valid) << 31) | DOMAINS[domain])
    elif pick < 0.43:
        await env.write(regs.port_mode(port), rng.randrange(4) & ~int(port in e2e) | int(port in peers))
    elif pick < 0.55 and port not in peers:
        await env.write(regs.rx_latency(port), rng.randrange(0, 400 << 16))
    elif pick < 0.67 and port not in peers:
        await env.write(regs.tx_latency(port), rng.randrange(0, 400 << 16))
    elif pick < 0.77:
        asymmetry = rng.randrange(-(20 << 16), 20 << 16) if rng.random() < 0.9 else rng.choice(((1 << 31) - 1, -(1 << 31)))
        await env.write(regs.asymmetry(port), asymmetry & 0xFFFF_FFFF)
    elif pick < 0.87:
        await env.write(regs.link_delay(port), rng.getrandbits(32) if rng.random() < 0.1 else rng.randrange(500 << 16))
    elif pick < 0.95:
        await env.write(regs.PHC_FREQ, rng.randrange(-(1 << 31), 1 << 31) & 0xFFFF_FFFF)
    else:
        seconds = rng.randint(-3, 3)
        await env.write(regs.PHC_STEP_SEC_LO, seconds & 0xFFFF_FFFF)
        await env.write(regs.PHC_STEP_SEC_HI, (seconds >> 32) & 0xFFFF)
        await env.write(regs.PHC_STEP_NS, rng.randrange(10**9))
        await env.write(regs.PHC_CMD, 1)


# Cover points of the test plan


class Cover:
    def __init__(self):
        self.classes = defaultdict(set)
        self.shapes = set()
        self.tx_cf = set()
        self.rx_cf = set()
        self.ties = set()
        self.saturation = set()
        self.poison = set()
        self.slot_ports = defaultdict(set)
        self.held_back = 0
        self.link_discards = 0
        self.overflow_cuts = 0
        self.lane_of = {}
        self.rx_offsets = set()
        self.tx_offsets = set()
        self.rx_fill = set()
        self.tx_fill = set()
        self.ages = set()
        self.stamps_wrapped = 0
        self.all_ports_slots = 0
        self.absorbed = set()
        self.follow_ups = defaultdict(int)

    def ingress(self, port, item, expected):
        self.classes[port].add(Cls(expected.cls).name)
        self.rx_offsets.add(item.subns)
        self.rx_fill.add((len(item.frame) + item.lane - 1) % 8 + 1)
        self.ages.add(item.age)
        if expected.cls == Cls.PTP:
            info = walk(item.frame[:-4])
            self.rx_cf.add(position(info.ptp_offset + 8, item.lane))
            self.lane_of[item.frame] = item.lane
            if expected.record.stamp_valid and expected.record.stamp >= 1 << 63:
                self.stamps_wrapped += 1

    def gone(self, link_down):
        self.follow_ups["discarded for a down link or dropped" if link_down else "dropped"] += 1

    def egress(self, port, frame, expected, head):
        record = head.record
        self.tx_offsets.add(frame.subns)
        if record is not None and record.msg_type in engine.FOLLOW_TYPES and record.handle_valid:
            self.follow_ups[f"{expected.action}, class {Cls(record.cls).name}"] += 1
        if expected.action == engine.CORRECT:
            body = head.frame[:-4]
            info = walk(body)
            lane = self.lane_of.get(head.frame)
            self.shapes.add((record.msg_type, bool(record.udp), vlan_count(body), lane))
            self.tx_cf.add(position(info.ptp_offset + 8))
            self.slot_ports[frame.slot].add(port)
            exact = expected.exact
            if exact.denominator == 2:
                self.ties.add((exact.numerator // 2) & 1)
            if expected.counts.get("tx_saturated"):
                self.saturation.add("max" if expected.value == CF_MAX else "min")
        if expected.action == engine.POISON:
            if not record.stamp_valid:
                self.poison.add("stamp missing")
            elif not RR_MIN <= record.rr < RR_LIMIT:
                self.poison.add("rr below 0.5" if record.rr < RR_MIN else "rr 1.5 or above")
            elif expected.residence < 0:
                self.poison.add("negative residence")
            elif expected.residence >= RESIDENCE_LIMIT:
                self.poison.add("residence 2^40 or more")
        if expected.action in (engine.CORRECT, engine.POISON):
            self.tx_fill.add((expected.action, (len(frame.data) - 1) % 8 + 1))

    def absorb(self, env):
        """Take the cover points that live in the environment's logs (once per log entry)."""
        self.link_discards += sum(env.sb.discarded) - self.absorbed_count(env, "discarded")
        self.overflow_cuts += sum(env.sb.overflow_cut) - self.absorbed_count(env, "cut")
        env.cover_mark = {"discarded": sum(env.sb.discarded), "cut": sum(env.sb.overflow_cut)}
        start = getattr(env, "cover_sof", [0] * NUM_PORTS)
        for port in range(NUM_PORTS):
            log = env.mac_tx.sof_log[port]
            granted = env.mac_tx.history[port]
            # The log starts over at a reset
            first = start[port] if start[port] <= len(log) else 0
            for index in range(max(1, first), len(log)):
                slot0, sub0, _, bytes0 = log[index - 1]
                slot, _, _, _ = log[index]
                last_beat = slot0 + (bytes0 + 7) // 8 - 1
                earliest = wire_free(cross_time(slot0, sub0), bytes0)
                if slot - last_beat > 64:
                    continue
                refused = [u for u in range(last_beat + 1, slot) if u in granted and cross_time(u, granted[u]) < earliest]
                allowed = [u for u in range(last_beat + 1, slot + 1) if u in granted and cross_time(u, granted[u]) >= earliest]
                if refused and allowed and slot in allowed[:2]:
                    self.held_back += 1
        env.cover_sof = [len(log) for log in env.mac_tx.sof_log]
        self.all_ports_slots = sum(1 for ports in self.slot_ports.values() if len(ports) == NUM_PORTS)

    def merge(self, other):
        for port, names in other.classes.items():
            self.classes[port] |= names
        for key, count in other.follow_ups.items():
            self.follow_ups[key] += count
        for name, value in vars(other).items():
            if name in ("classes", "slot_ports", "lane_of", "absorbed", "follow_ups"):
                continue
            if isinstance(value, set):
                getattr(self, name).update(value)
            elif isinstance(value, int):
                setattr(self, name, getattr(self, name) + value)

    @staticmethod
    def absorbed_count(env, key):
        return getattr(env, "cover_mark", {}).get(key, 0)

    def rows(self):
        classes = [cls.name for cls in Cls]
        missing = {port: [name for name in classes if name not in self.classes[port]] for port in range(NUM_PORTS)}
        lacking = {port: names for port, names in missing.items() if names}
        shape_all = {(msg, udp, vlans, lane) for msg in ONE_STEP_TYPES for udp in (False, True) for vlans in range(3) for lane in (0, 4)}
        poison_all = {"stamp missing", "rr below 0.5", "rr 1.5 or above", "negative residence", "residence 2^40 or more"}

        def state(done, total, detail=""):
            word = "reached" if done == total else ("partial" if done else "not reached")
            return f"{word} ({done}/{total}{', ' + detail if detail else ''})"

        rows = [
            (
                "every frame class at ingress, on every port",
                state(NUM_PORTS - len(lacking), NUM_PORTS, "; ".join(f"port {p} lacks {', '.join(n)}" for p, n in lacking.items())),
            ),
            (
                "each one-step type, L2 and UDP, 0 to 2 tags, lane 0 and 4",
                state(len(shape_all & self.shapes), len(shape_all)),
            ),
            (
                "correctionField at every beat position, both word splits",
                state(
                    len(ALL_TX_CF & self.tx_cf) + len(ALL_RX_CF & self.rx_cf),
                    len(ALL_TX_CF) + len(ALL_RX_CF),
                    f"transmit beats {min(b for b, _ in ALL_TX_CF)} to {max(b for b, _ in ALL_TX_CF)} at lanes 2 and 6",
                ),
            ),
            (
                "rounding ties of both parities",
                state(len(self.ties), 2),
            ),
            (
                "saturation at both limits",
                state(len(self.saturation), 2, ", ".join(sorted(self.saturation)) + "; min cannot be reached at the ports"),
            ),
            (
                "every poison case",
                state(
                    len(self.poison & poison_all),
                    len(poison_all),
                    "missing: " + ", ".join(sorted(poison_all - self.poison)) + "; a residence of 2^40 cannot be reached"
                    if poison_all - self.poison
                    else "",
                ),
            ),
            ("all 8 ports correcting in one slot", state(min(self.all_ports_slots, 1), 1, f"{self.all_ports_slots} slots")),
            ("a start of frame held back by the wire rule", state(min(self.held_back, 1), 1, f"{self.held_back} starts")),
            ("a frame discarded by link down", state(min(self.link_discards, 1), 1, f"{self.link_discards} frames")),
            ("a frame cut by overflow", state(min(self.overflow_cuts, 1), 1, f"{self.overflow_cuts} frames")),
            (
                "Follow_Up copies updated or dropped",
                ", ".join(f"{key} {count}" for key, count in sorted(self.follow_ups.items())) or "none",
            ),
        ]
        return rows

    def table(self, extra=()):
        rows = self.rows() + list(extra)
        width = max(len(name) for name, _ in rows)
        lines = [f"{'cover point':<{width}}  result", f"{'-' * width}  {'-' * 40}"]
        lines += [f"{name:<{width}}  {result}" for name, result in rows]
        return "\n".join(lines)
