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
from engine import BYTE_TIME, CYCLE_TIME, MASK64, NUM_DOMAINS, NUM_PORTS, SUBNS_MAX, SUBNS_TIME, WIRE_GAP_BYTES, Cls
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
from topenv import CLOCK_PS, RxFrame, Scoreboard, TopEnv, describe_mismatch, seed
from traffic import DOMAINS, ppm_rate

UNKNOWN_DOMAIN = 200
ONE_STEP_TYPES = (SYNC, DELAY_REQ, PDELAY_REQ, PDELAY_RESP)
TWO_STEP_CASES = ((SYNC, TWO_STEP_FLAG), (PDELAY_RESP, TWO_STEP_FLAG), (FOLLOW_UP, 0), (PDELAY_RESP_FOLLOW_UP, 0))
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

    def message(self, port, msg, domain=0, cf=0, flags=0, body_len=None, length=None, version=2, high=0, minor=0):
        ptp = ptp_message(
            msg,
            seq_id=self.env.next_sequence(),
            domain=domain,
            flags=flags,
            cf=cf,
            src_port_id=(0x0200_0000_0000_0000 << 16) | (port << 8) | self.rng.randrange(256),
            version=version,
            length=length,
            body_len=body_len,
            fill=self.rng.randrange(256),
        )
        return bytes([ptp[0] | (high << 4), ptp[1] | (minor << 4)]) + ptp[2:]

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
        message_fields = {key: fields.pop(key) for key in ("version", "high", "minor", "length") if key in fields}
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

    def mixed(self, port, jumbo=0.005):
        """(frame, lane, error beat, age, kind) from the soak mix."""
        rng = self.rng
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
            msg = rng.choice(ONE_STEP_TYPES)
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
            msg = rng.choice(ONE_STEP_TYPES + GENERAL_TYPES)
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


def mixed_configs(configs, port, limit=1024):
    """Configurations that take each register feeding a record from any of configs."""
    choices = []
    for name in ("p2p", "rx_latency", "asymmetry", "link_delay"):
        values = sorted({getattr(cfg.ports[port], name) for cfg in configs})
        if len(values) > 1:
            choices.append(("port", port, name, values))
    for index in range(NUM_DOMAINS):
        for name in ("valid", "number", "rr"):
            values = sorted({getattr(cfg.domains[index], name) for cfg in configs})
            if len(values) > 1:
                choices.append(("domain", index, name, values))
    total = 1
    for *_, values in choices:
        total *= len(values)
    if total > limit:
        return
    for combo in itertools.product(*[values for *_, values in choices]):
        cfg = copy.deepcopy(configs[0])
        for (group, index, name, _), value in zip(choices, combo):
            target = cfg.ports[index] if group == "port" else cfg.domains[index]
            setattr(target, name, value)
        yield cfg


class StressScoreboard(Scoreboard):
    """Scoreboard that accepts the old or the new value of a register written while a frame passes."""

    def judge_record(self, port, head, record):
        expected = self.match(port, head, record)
        if expected is None:
            expected = head.result
            problems = self.record_problems(record, expected.record)
            self.env.error(
                f"port {port}: ingress record differs from every register value the frame may see: "
                + "; ".join(problems)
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
            return None if self.record_problems(record, result.record) else result

        for cfg in configs:
            result = attempt(cfg)
            if result is not None:
                return result
        if len(configs) > 1:
            for cfg in mixed_configs(configs, port):
                result = attempt(cfg)
                if result is not None:
                    return result
        return None

    def fabric_sent(self, port, data, record):
        super().fabric_sent(port, data, record)
        self.tx[port][-1].cfg_version = self.env.cfg_version

    def tx_frame(self, frame):
        env = self.env
        port = frame.port
        queue = self.tx[port]
        data = bytes(frame.data)
        while queue:
            head = queue.popleft()
            configs = env.configs_since(getattr(head, "cfg_version", env.cfg_version))
            latencies = sorted({cfg.ports[port].tx_latency for cfg in configs})
            expected = None
            first = None
            for latency in latencies:
                eg_stamp = (engine.frt_stamp(frame.slot) + (frame.subns << 8) + latency) & MASK64
                candidate = engine.egress(head.frame, head.record, port, eg_stamp)
                first = first or candidate
                if data == candidate.frame:
                    expected = candidate
                    break
            if expected is not None:
                break
            if env.link_was_down(port, head.sent_cycle):
                self.discarded[port] += 1
                env.count(port, {"tx_link_down_discard": 1})
                continue
            env.error(describe_mismatch(port, frame, data, first, head))
            return
        else:
            env.error(f"port {port}: unexpected frame on the MAC {data.hex()}")
            return
        env.count(port, expected.counts)
        self.checked[port][expected.action] += 1
        if expected.action != engine.POISON and fcs_ok(head.frame) and not fcs_ok(data):
            env.error(f"port {port}: frame fails the FCS check")
        if expected.action == engine.CORRECT:
            self.corrections.append((port, frame.slot, expected.residence, expected.value, expected.exact))
        env.cover.egress(port, frame, expected, head)
        env.tx_done += 1


class StressEnv(TopEnv):
    def __init__(self, dut, seed_value, cover):
        super().__init__(dut, seed_value)
        self.rng = EdgeRandom(seed_value)
        self.sb = StressScoreboard(self)
        self.cover = cover
        self.history = {self.cfg_version: self.cfg}
        self.make = Maker(self)

    def mirror(self, address, value, cycle):
        super().mirror(address, value, cycle)
        self.history[self.cfg_version] = self.cfg

    def on_reset(self):
        super().on_reset()
        self.cfg_version += 1
        self.history = {self.cfg_version: self.cfg}

    def configs_since(self, version):
        return [self.history[v] for v in sorted(self.history) if v >= version] or [self.cfg]

    async def set_domains(self, rates=None, numbers=DOMAINS):
        for index, number in enumerate(numbers):
            await self.set_domain(index, number, (1 << 40) if rates is None else rates[index])

    async def drain_and_check(self, limit=60_000, ports=range(NUM_PORTS)):
        await self.drain(limit=limit)
        await self.check_counters(ports=ports)
        self.cover.absorb(self)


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


async def random_ports(env, ports=range(NUM_PORTS)):
    rng = env.rng
    for port in ports:
        await env.set_port(
            port,
            p2p=rng.random() < 0.4,
            rx_latency=rng.randrange(0, 400 << 16),
            tx_latency=rng.randrange(0, 400 << 16),
            asymmetry=rng.randrange(-(20 << 16), 20 << 16),
            link_delay=rng.randrange(0, 500 << 16),
        )


async def free_write(env):
    """One write whose effect on frames in flight the specification leaves free."""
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
        await env.write(regs.port_mode(port), rng.randrange(4))
    elif pick < 0.55:
        await env.write(regs.rx_latency(port), rng.randrange(0, 400 << 16))
    elif pick < 0.67:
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

    def egress(self, port, frame, expected, head):
        record = head.record
        self.tx_offsets.add(frame.subns)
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
            for index in range(max(1, start[port]), len(log)):
                slot0, sub0, _, bytes0 = log[index - 1]
                slot, _, _, _ = log[index]
                last_beat = slot0 + (bytes0 + 7) // 8 - 1
                earliest = slot0 * CYCLE_TIME + sub0 * SUBNS_TIME + (bytes0 + WIRE_GAP_BYTES) * BYTE_TIME
                if slot - last_beat > 64:
                    continue
                refused = [u for u in range(last_beat + 1, slot) if u in granted and u * CYCLE_TIME + granted[u] * SUBNS_TIME < earliest]
                allowed = [u for u in range(last_beat + 1, slot + 1) if u in granted and u * CYCLE_TIME + granted[u] * SUBNS_TIME >= earliest]
                if refused and allowed and slot in allowed[:2]:
                    self.held_back += 1
        env.cover_sof = [len(log) for log in env.mac_tx.sof_log]
        self.all_ports_slots = sum(1 for ports in self.slot_ports.values() if len(ports) == NUM_PORTS)

    def merge(self, other):
        for port, names in other.classes.items():
            self.classes[port] |= names
        for name, value in vars(other).items():
            if name in ("classes", "slot_ports", "lane_of", "absorbed"):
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
        ]
        return rows

    def table(self, extra=()):
        rows = self.rows() + list(extra)
        width = max(len(name) for name, _ in rows)
        lines = [f"{'cover point':<{width}}  result", f"{'-' * width}  {'-' * 40}"]
        lines += [f"{name:<{width}}  {result}" for name, result in rows]
        return "\n".join(lines)
