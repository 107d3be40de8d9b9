"""Line-rate stamping on all eight ports, and every egress frame through the protocol dissector."""

import os
import struct
from dataclasses import dataclass, field

import cocotb

import capture
import regs
from engine import BYTE_TIME, CYCLE_TIME, NUM_PORTS, SUBNS_TIME, TIME_UNIT_PER_NS, WIRE_GAP_BYTES, cross_time, wire_free
from frames import (
    DELAY_REQ,
    FOLLOW_UP,
    MIN_LENGTH,
    PDELAY_REQ,
    PDELAY_RESP,
    PDELAY_RESP_FOLLOW_UP,
    SYNC,
    TWO_STEP_FLAG,
    UDP_EVENT,
    UDP_GENERAL,
    FrameSpec,
    ptp_message,
    to_beats,
    with_fcs,
)
from pdelay_env import Neighbor, enable_requesters, pump, set_identity, set_requester
from topenv import RxFrame, TestFailure
from topenv import run as run_top
from traffic import DOMAINS, ppm_rate, random_calibration, random_cf, setup_domains, summary
from two_step_env import Pair
from two_step_env import run as run_two_step

CLOCK_HZ = 425e6
LINE_RATE = 25e9
SHORTEST = 64
ROUTER_ALERT = bytes([0x94, 0x04, 0x00, 0x00])

# Frames per receive port in the line-rate run, and the frames of one route before the rotation moves on
LINE_RATE_FRAMES = 2400
ROTATION = 24

# Latency from the wire to the first receive beat: steady bursts, and jittered ones that bunch frames together
BURST = 32
STEADY_LATENCY = (1, 4)
JITTER_LATENCY = (1, 15)
STAMP_AGE_LIMIT = 15

# A start is judged when this many fabric frames for its port were waiting three starts before it
SATURATED = 5


def capture_path(name):
    results = os.environ.get("COCOTB_RESULTS_FILE")
    folder = os.path.dirname(os.path.abspath(results)) if results else os.path.abspath("build")
    return os.path.join(folder, f"{name}.pcap")


# Frames


def timestamp(rng) -> bytes:
    return rng.getrandbits(48).to_bytes(6, "big") + rng.randrange(1_000_000_000).to_bytes(4, "big")


def ptp_body(rng, msg):
    """A message body: its timestamp, and for Pdelay messages the requestingPortIdentity or the reserved bytes."""
    body = timestamp(rng)
    if msg in (PDELAY_RESP, PDELAY_RESP_FOLLOW_UP):
        body += rng.getrandbits(80).to_bytes(10, "big")
    elif msg == PDELAY_REQ:
        body += bytes(10)
    return body


def udp_checksummed(frame: bytes) -> bytes:
    """The frame with a correct UDP checksum, so that a frame passed untouched decodes without complaint."""
    body = bytearray(frame[:-4])
    offset = 12
    while body[offset : offset + 2] in (b"\x81\x00", b"\x88\xa8"):
        offset += 4
    if body[offset : offset + 2] != b"\x08\x00":
        return frame
    ip = offset + 2
    udp = ip + (body[ip] & 0xF) * 4
    length = struct.unpack(">H", body[udp + 4 : udp + 6])[0]
    body[udp + 6 : udp + 8] = b"\0\0"
    pseudo = bytes(body[ip + 12 : ip + 20]) + struct.pack(">BBH", 0, 17, length)
    checksum = ~capture.ones_sum(pseudo + bytes(body[udp : udp + length])) & 0xFFFF
    body[udp + 6 : udp + 8] = struct.pack(">H", checksum or 0xFFFF)
    return with_fcs(bytes(body))


def ptp_frame(rng, msg, sequence, source, domain=0, cf=0, two_step=False, udp=False, vlans=(), options=b""):
    header = ptp_message(
        msg,
        seq_id=sequence,
        domain=domain,
        flags=TWO_STEP_FLAG if two_step else 0,
        cf=cf,
        src_port_id=source,
        length=MIN_LENGTH[msg],
        body_len=0,
    )
    general = msg in (FOLLOW_UP, PDELAY_RESP_FOLLOW_UP)
    spec = FrameSpec(
        ptp=header + ptp_body(rng, msg),
        udp=udp,
        udp_port=UDP_GENERAL if general else UDP_EVENT,
        vlans=list(vlans),
        ip_options=options,
        src_mac=bytes([0x02, 0x10, 0x20, 0x30, 0x40, rng.randrange(256)]),
    )
    return udp_checksummed(spec.build())


def event_frame(env, port, pdelay=True):
    """One frame of the line-rate mix: mostly 64-byte Layer 2 Syncs and Delay_Reqs, the rest as short as allowed."""
    rng = env.rng
    events = (SYNC, DELAY_REQ, PDELAY_REQ, PDELAY_RESP) if pdelay else (SYNC, DELAY_REQ)
    pick = rng.random()
    udp = False
    vlans = ()
    options = b""
    if pick < 0.70:
        msg = rng.choice((SYNC, DELAY_REQ))
    elif pick < 0.78:
        msg = rng.choice(events)
        vlans = tuple(rng.randint(1, 4094) for _ in range(rng.choice((1, 1, 2))))
    elif pick < 0.86:
        msg = rng.choice(events[2:] or events)
    else:
        msg = rng.choice(events)
        udp = True
        vlans = tuple(rng.randint(1, 4094) for _ in range(rng.choice((0, 0, 1))))
        options = ROUTER_ALERT if rng.random() < 0.1 else b""
    cf = random_cf(rng) if rng.random() < 0.2 else rng.randrange(-(1 << 32), 1 << 36)
    source = (rng.getrandbits(64) << 16) | rng.randint(1, 8)
    frame = ptp_frame(
        rng, msg, env.next_sequence(), source, domain=rng.choice(DOMAINS), cf=cf, udp=udp, vlans=vlans, options=options
    )
    return frame, 4 if rng.random() < 0.25 else 0


# Receive side at the wire limit


@dataclass
class Offered:
    frames: int = 0
    shortest: int = 0
    bits: int = 0
    first: int = 0
    end: int = 0
    back_to_back: int = 0


def schedule(env, port, count, start) -> Offered:
    """Queue frames on a receive port with the minimum gap of 20 bytes on the wire between them.

    The first beat of a frame follows its start of frame by the MAC's latency, or comes in the cycle after the
    previous frame's last beat when the latency would put it earlier.
    """
    rng = env.rng
    mac = env.mac_rx
    offered = Offered(first=start)
    sof = start
    last_beat = mac.last_delivery[port]
    for index in range(count):
        if index % BURST == 0:
            latency = JITTER_LATENCY if rng.random() < 0.5 else (rng.randint(*STEADY_LATENCY),) * 2
        frame, lane = event_frame(env, port)
        item = RxFrame(port, frame, lane)
        item.beats = to_beats(frame, lane)
        item.sof_time = sof
        item.tag_cycle = sof // CYCLE_TIME
        item.subns = (sof - item.tag_cycle * CYCLE_TIME) // SUBNS_TIME
        item.delivery = max(item.tag_cycle + rng.randint(*latency), last_beat + 1)
        age = item.delivery - item.tag_cycle
        if age > STAMP_AGE_LIMIT:
            raise TestFailure(f"port {port}: frame {index} would reach the engine {age} cycles after its tag")
        if item.delivery == last_beat + 1:
            offered.back_to_back += 1
        last_beat = item.delivery + len(item.beats) - 1
        mac.queue[port].append(item)
        offered.frames += 1
        offered.shortest += int(len(frame) == SHORTEST)
        offered.bits += (len(frame) + WIRE_GAP_BYTES) * 8
        sof += (len(frame) + WIRE_GAP_BYTES) * BYTE_TIME
    offered.end = sof
    mac.wire_free[port] = sof
    mac.last_delivery[port] = last_beat
    return offered


# Egress starts against the wire rule


class Starts:
    """Judges each start of frame in a saturated stretch against the earliest slot the wire rule allows."""

    def __init__(self, env):
        self.env = env
        self.pending = [[] for _ in range(NUM_PORTS)]
        self.judged = 0
        self.first_slot = 0
        self.late = 0
        self.check_wire = env.mac_tx.check_wire
        env.mac_tx.check_wire = self.hook

    def hook(self, port, n, cross):
        env = self.env
        slack = self.check_wire(port, n, cross)
        waiting = self.pending[port]
        waiting.append(len(env.sb.tx[port]) + len(env.fabric.queues[port]))
        previous = env.mac_tx.last_cross[port]
        log = env.mac_tx.sof_log[port]
        if previous is None or not log or len(waiting) < 4 or waiting[-4] < SATURATED:
            return slack

        # The engine rounds a start up by less than 1 ns, so it may miss the first allowed slot, never a later one
        earliest = wire_free(*previous)
        history = env.mac_tx.history[port]
        first = bound = None
        for slot in range(log[-1][0] + 1, n + 1):
            offset = history.get(slot)
            if offset is None:
                continue
            start = cross_time(slot, offset)
            if first is None and start >= earliest:
                first = slot
            if start >= earliest + TIME_UNIT_PER_NS:
                bound = slot
                break
        self.judged += 1
        self.first_slot += int(n == first)
        if bound is not None and n > bound:
            self.late += 1
            env.error(
                f"port {port}: start in slot {n} with frames waiting, the wire rule allows slot {first} "
                f"(previous start in slot {log[-1][0]}, {previous[1]} bytes)"
            )
        return slack


# Every frame on the transmit MACs


class Recorder:
    """Keeps each frame sent to a MAC with the model's frame for it, by hooks on the scoreboard and peer delay."""

    def __init__(self, env):
        self.env = env
        self.records = []
        self.last = None
        sb = env.sb
        self.egress_expected = sb.egress_expected
        self.tx_frame = sb.tx_frame
        self.pdelay_sent = env.pdelay_sent
        sb.egress_expected = self.expected_hook
        sb.tx_frame = self.fabric_hook
        env.pdelay_sent = self.generated_hook

    def expected_hook(self, port, head, eg_stamp):
        self.last = self.egress_expected(port, head, eg_stamp)
        return self.last

    def fabric_hook(self, frame):
        self.last = None
        self.tx_frame(frame)
        expected = self.last.frame if self.last is not None else None
        self.add(frame, expected, "fabric")

    def generated_hook(self, frame):
        # The peer-delay model holds a generated frame against its own, so a frame it took is the model's frame
        errors = len(self.env.errors)
        self.pdelay_sent(frame)
        self.add(frame, bytes(frame.data) if len(self.env.errors) == errors else None, "generated")

    def add(self, frame, expected, origin):
        time_ns = frame.cross // TIME_UNIT_PER_NS
        self.records.append(capture.Captured(frame.port, time_ns, bytes(frame.data), expected, origin))

    def check(self, name):
        """The FCS and dissector check of every recorded frame; a check that cannot run fails the test."""
        env = self.env
        path = capture_path(name)
        try:
            verdict = capture.check(path, self.records)
        except capture.CaptureError as error:
            raise TestFailure(f"dissector check of {path}: {error}") from None
        for problem in verdict.problems[:10]:
            env.error(problem)
        if len(verdict.problems) > 10:
            env.error(f"{len(verdict.problems)} frames fail the FCS or dissector check")
        env.log.info(
            "%s: %d frames, %d with a wrong FCS, %d decoded as PTP v2 with every field as the model expects, "
            "%d expert notes",
            path,
            verdict.frames,
            verdict.fcs_bad,
            verdict.decoded,
            verdict.warnings,
        )
        return verdict


# Line rate


@cocotb.test()
async def line_rate_all_ports(dut):
    """Back-to-back short event frames on all eight ports; no stamp dropped and every egress frame as the model says."""

    async def body(env):
        rng = env.rng
        await setup_domains(env, [ppm_rate(rng.uniform(-200, 200)) for _ in DOMAINS])
        await random_calibration(env)
        recorder = Recorder(env)
        starts = Starts(env)

        # A rotating permutation, so that every egress port carries the load of one receive port
        routed = [0] * NUM_PORTS

        def route(source, record, data):
            shift = 1 + (routed[source] // ROTATION) % (NUM_PORTS - 1)
            routed[source] += 1
            return 1 << ((source + shift) % NUM_PORTS)

        env.fabric.route = route

        stamps = {"valid": 0, "missing": 0}
        checked = env.sb.ingress_checked

        def count_stamp(port, head, expected):
            checked(port, head, expected)
            stamps["valid" if expected.record.stamp_valid else "missing"] += 1

        env.sb.ingress_checked = count_stamp

        start = (env.cycle + 16) * CYCLE_TIME
        offered = [schedule(env, port, LINE_RATE_FRAMES, start) for port in range(NUM_PORTS)]
        first_cycle = env.cycle
        peak = 0
        while not env.mac_rx.idle():
            await env.wait_cycles(256)
            peak = max(peak, max(len(env.sb.tx[port]) + len(env.fabric.queues[port]) for port in range(NUM_PORTS)))
        await env.drain(limit=60_000)
        env.log.info(
            "traffic took %d cycles, at most %d fabric frames waited for one egress port", env.cycle - first_cycle, peak
        )

        # No stamp dropped and nothing lost at ingress
        total = NUM_PORTS * LINE_RATE_FRAMES
        for port in range(NUM_PORTS):
            for name in ("rx_stamp_missing", "rx_overflow"):
                value = await env.read(regs.counter(port, name))
                if value:
                    env.error(f"port {port}: {name} reads {value}, expected 0")
        if stamps["valid"] != total or stamps["missing"]:
            valid, missing = stamps["valid"], stamps["missing"]
            env.error(f"{valid} ingress records checked with a stamp and {missing} without, of {total}")
        await env.check_counters()
        corrected = sum(env.sb.checked[port]["correct"] for port in range(NUM_PORTS))
        if corrected != total:
            env.error(f"{corrected} corrected egress frames matched the model, expected {total}")
        if starts.judged < total // 2:
            env.error(f"only {starts.judged} of {total} starts had frames waiting, so the egress did not saturate")

        # Line-rate figures
        shortest = LINE_RATE / ((SHORTEST + WIRE_GAP_BYTES) * 8)
        in_rate = []
        in_use = []
        for item in offered:
            span = (item.end - item.first) / TIME_UNIT_PER_NS * 1e-9
            in_rate.append(item.frames / span)
            in_use.append(item.bits / (span * LINE_RATE))
        out_rate = []
        out_use = []
        for port in range(NUM_PORTS):
            log = env.mac_tx.sof_log[port]
            span = (log[-1][0] - log[0][0]) / CLOCK_HZ
            out_rate.append((len(log) - 1) / span)
            out_use.append(sum((entry[3] + WIRE_GAP_BYTES) * 8 for entry in log[:-1]) / (span * LINE_RATE))
        in_back = sum(item.back_to_back for item in offered)
        env.log.info(
            "line rate at %.0f MHz: 64-byte frames at 25 Gb/s are %.3f M frames/s per port (%.3f cycles each); "
            "the mix (%.1f%% of 64 bytes) took %.3f to %.3f M frames/s per receive port (wire %.1f%% to %.1f%%) "
            "and left at %.3f to %.3f M frames/s per transmit port (wire %.1f%% to %.1f%%); %.1f%% of first receive "
            "beats came in the cycle after the previous last beat; of %d saturated transmit starts %.1f%% were in "
            "the first slot the wire rule allows, %d later than the rounding allows",
            CLOCK_HZ / 1e6,
            shortest / 1e6,
            CLOCK_HZ / shortest,
            100 * sum(item.shortest for item in offered) / total,
            min(in_rate) / 1e6,
            max(in_rate) / 1e6,
            100 * min(in_use),
            100 * max(in_use),
            min(out_rate) / 1e6,
            max(out_rate) / 1e6,
            100 * min(out_use),
            100 * max(out_use),
            100 * in_back / total,
            starts.judged,
            100 * starts.first_slot / max(starts.judged, 1),
            starts.late,
        )
        env.log.info("checked: %s", summary(env))
        recorder.check("line_rate_all_ports")

    await run_top(dut, body, 0x5E01, 200_000)


# Two-step and generated frames


P2P_PORTS = (5, 6, 7)
FORWARD_PORTS = tuple(port for port in range(NUM_PORTS) if port not in P2P_PORTS)
REQUEST_INTERVAL = 2600
REQUEST_TIMEOUT = 2200
NEIGHBOR_INTERVAL = 1100
PAIRS = 240

MESSAGE_NAMES = {
    SYNC: "Sync",
    DELAY_REQ: "Delay_Req",
    PDELAY_REQ: "Pdelay_Req",
    PDELAY_RESP: "Pdelay_Resp",
    FOLLOW_UP: "Follow_Up",
    PDELAY_RESP_FOLLOW_UP: "Pdelay_Resp_Follow_Up",
}
REQUIRED_KINDS = (
    "fabric L2 two-step Sync",
    "fabric UDP two-step Sync",
    "fabric L2 Follow_Up",
    "fabric UDP Follow_Up",
    "fabric L2 two-step Pdelay_Resp",
    "fabric UDP two-step Pdelay_Resp",
    "fabric L2 Pdelay_Resp_Follow_Up",
    "fabric UDP Pdelay_Resp_Follow_Up",
    "generated L2 Pdelay_Req",
    "generated UDP Pdelay_Req",
    "generated L2 Pdelay_Resp",
    "generated UDP Pdelay_Resp",
    "generated L2 two-step Pdelay_Resp",
    "generated UDP two-step Pdelay_Resp",
    "generated L2 Pdelay_Resp_Follow_Up",
    "generated UDP Pdelay_Resp_Follow_Up",
)


def frame_kind(record):
    """Origin, transport and message of an egress frame, for the log and the mix check."""
    data = record.frame
    offset = 12
    while data[offset : offset + 2] in (b"\x81\x00", b"\x88\xa8"):
        offset += 4
    udp = data[offset : offset + 2] == b"\x08\x00"
    ptp = offset + 2 + ((data[offset + 2] & 0xF) * 4 + 8 if udp else 0)
    msg = data[ptp] & 0xF
    two_step = "two-step " if msg in (SYNC, PDELAY_RESP) and data[ptp + 6] & 0x02 else ""
    return f"{record.origin} {'UDP' if udp else 'L2'} {two_step}{MESSAGE_NAMES.get(msg, hex(msg))}"


@dataclass(eq=False)
class WirePair(Pair):
    """A two-step pair whose messages carry real timestamps and a correct UDP checksum."""

    rng: object = None
    built: dict = field(default_factory=dict)

    def message(self, follow):
        if self.kind == SYNC:
            msg = FOLLOW_UP if follow else SYNC
        else:
            msg = PDELAY_RESP_FOLLOW_UP if follow else PDELAY_RESP
        if follow not in self.built:
            self.built[follow] = ptp_frame(
                self.rng,
                msg,
                self.sequence,
                self.source,
                domain=self.domain,
                cf=self.follow_cf if follow else self.sync_cf,
                two_step=not follow,
                udp=self.udp,
                vlans=self.vlans,
            )
        return self.built[follow]


def pair_mask(rng, port, kind):
    """Destinations of a pair: Pdelay pairs stay off the peer-to-peer ports, Sync pairs go anywhere."""
    others = [other for other in range(NUM_PORTS) if other != port and (kind == SYNC or other in FORWARD_PORTS)]
    chosen = rng.sample(others, min(len(others), rng.choice((1, 1, 2, 3, 7))))
    return sum(1 << other for other in chosen)


def new_pair(env, port, sequences):
    rng = env.rng
    kind = PDELAY_RESP if port in FORWARD_PORTS and rng.random() < 0.3 else SYNC
    domain = rng.choice(DOMAINS)
    source = (rng.getrandbits(64) << 16) | rng.randint(1, 4)
    name = (port, domain, kind)
    sequence = sequences.get(name, rng.randrange(1 << 16))
    sequences[name] = (sequence + 1) & 0xFFFF
    return WirePair(
        port,
        domain,
        sequence,
        source,
        kind,
        udp=rng.random() < 0.5,
        vlans=tuple(rng.randint(1, 4094) for _ in range(rng.choice((0, 0, 1, 2)))),
        sync_cf=rng.randrange(-(1 << 32), 1 << 40),
        follow_cf=rng.randrange(-(1 << 32), 1 << 40),
        mask=pair_mask(rng, port, kind),
        rng=rng,
    )


def one_step_filler(env, port):
    """A one-step frame; a peer-to-peer port would answer a Pdelay_Req itself, so it gets none."""
    rng = env.rng
    frame, lane = event_frame(env, port, pdelay=port in FORWARD_PORTS)
    env.masks[frame] = 1 << rng.choice([other for other in range(NUM_PORTS) if other != port])
    env.mac_rx.send(port, frame, lane=lane, gap_bytes=rng.randint(0, 60))


@cocotb.test()
async def two_step_and_peer_delay_frames(dut):
    """Two-step pairs over Layer 2 and UDP, and the engine's own Pdelay frames, each decoded by the dissector."""

    async def body(env):
        rng = env.rng
        await setup_domains(env, [ppm_rate(rng.uniform(-200, 200)) for _ in DOMAINS])
        await random_calibration(env, ports=FORWARD_PORTS)
        await random_calibration(env, ports=P2P_PORTS, p2p=True)
        await set_identity(env)
        recorder = Recorder(env)

        # Peer delay: a one-step responder with a Layer 2 requester, and two two-step responders, one asking over UDP
        neighbors = []
        for index, port in enumerate(P2P_PORTS):
            await set_requester(
                env, port, REQUEST_INTERVAL, REQUEST_TIMEOUT, udp=index == 1, two_step_responder=index > 0
            )
            length = rng.randint(20, 300) + rng.random()
            neighbor = Neighbor(env, port, length, rng.uniform(-100, 100), two_step=index != 1)
            neighbor.turnaround_ns = (200, 1200)
            neighbors.append(neighbor)
        env.generated_listeners += [neighbor.engine_sent for neighbor in neighbors]
        cocotb.start_soon(pump(env, neighbors))
        await enable_requesters(env, P2P_PORTS)
        for neighbor in neighbors:
            neighbor.start_requests(env.cycle + rng.randint(50, NEIGHBOR_INTERVAL), NEIGHBOR_INTERVAL)

        # Pairs with their Follow_Ups a few frames later, and one-step frames in between
        sequences = {}
        waiting = []
        for step in range(PAIRS):
            port = rng.randrange(NUM_PORTS)
            pair = new_pair(env, port, sequences)
            env.send_pair_part(pair, False, gap_bytes=rng.randint(0, 40))
            waiting.append((step + rng.randint(1, 6), pair))
            if rng.random() < 0.4:
                one_step_filler(env, rng.randrange(NUM_PORTS))
            for item in [item for item in waiting if item[0] <= step]:
                waiting.remove(item)
                env.send_pair_part(item[1], True, gap_bytes=rng.randint(0, 40))
            await env.wait_cycles(rng.randint(20, 60))
        for _, pair in waiting:
            env.send_pair_part(pair, True)
        while any(env.pdelay.ports[port].counts["pdly_req_sent"] < 2 for port in P2P_PORTS):
            await env.wait_cycles(64)

        # Stop the requesters on both sides and let the last answers out
        for neighbor in neighbors:
            neighbor.interval = None
            await env.write(regs.pdly_cfg(neighbor.port), env.pdelay.ports[neighbor.port].cfg & ~regs.PDLY_ENABLE)
        await env.wait_cycles(REQUEST_TIMEOUT)
        await env.drain(limit=40_000)
        await env.check_counters()
        await env.check_tracker()

        kinds = {}
        for record in recorder.records:
            kind = frame_kind(record)
            kinds[kind] = kinds.get(kind, 0) + 1
        env.log.info("egress frames: %s", ", ".join(f"{kind} {count}" for kind, count in sorted(kinds.items())))
        for kind in REQUIRED_KINDS:
            if kind not in kinds:
                env.error(f"no egress frame of the kind {kind}")
        recorder.check("two_step_and_peer_delay_frames")

    await run_two_step(dut, body, 0x5E02, 120_000)
