"""Peer-delay neighbors on the MAC side of the engine, each with its own clock and link."""

import heapq
import itertools
from dataclasses import dataclass, field
from fractions import Fraction
from math import ceil, floor

import cocotb
from cocotb.triggers import FallingEdge

import pdelay
import regs
from engine import CYCLE_TIME, INC_NOM, NUM_PORTS, TIME_UNIT_PER_NS
from frames import PDELAY_REQ, PDELAY_RESP, SYNC, TWO_STEP_FLAG, FrameSpec
from pdelay import NS, Message, fraction, port_identity
from traffic import random_calibration, setup_domains

INTERVAL = 3000
TIMEOUT = 2200
EXCHANGES = 16
LAG_LIMIT = 300

# Rate of the engine's free-running time against true time (40/17 ns a cycle)
ENGINE_RATE = Fraction(INC_NOM * 17, 40 << 32)
UNITS_PER_STAMP = Fraction(TIME_UNIT_PER_NS, NS)
ENGINE_CLOCK_ID = 0x0247_49FF_FE50_5400
ENGINE_IPV4 = 0xC0A8_0A01
NEIGHBOR_IPV4 = 0xC0A8_0A02


def engine_mac(port):
    return bytes([0x02, 0x47, 0x49, 0x50, 0x00, port])


def ns_to_units(value) -> Fraction:
    return Fraction(value) * TIME_UNIT_PER_NS


class NeighborClock:
    """Time of a neighbor in 2^-16 ns, at an offset and rate against true time."""

    def __init__(self, ppm: Fraction, offset_ns: int):
        self.rate = 1 + ppm / 1_000_000
        self.offset = Fraction(offset_ns)

    def stamp(self, time) -> int:
        return floor((self.offset + Fraction(time) / TIME_UNIT_PER_NS * self.rate) * NS)

    def next_whole_ns(self, time) -> Fraction:
        """The first time from time on at which this clock reads a whole nanosecond."""
        reading = self.offset + Fraction(time) / TIME_UNIT_PER_NS * self.rate
        return (ceil(reading) - self.offset) / self.rate * TIME_UNIT_PER_NS


@dataclass
class Planned:
    kind: str
    data: dict = field(default_factory=dict)


class Neighbor:
    """The far end of one link: answers the engine's requests and sends its own."""

    def __init__(self, env, port, length_ns, ppm, two_step, udp_requests=None):
        rng = env.rng
        self.env = env
        self.rng = rng
        self.port = port
        self.length_ns = Fraction(length_ns)
        self.delay = ns_to_units(length_ns)
        self.ppm = Fraction(ppm)
        self.clock = NeighborClock(self.ppm, rng.randrange(1 << 40))
        self.two_step = two_step
        self.identity = port_identity(0x001B_19FF_FE00_0000 | port << 8 | rng.randrange(256), rng.randint(1, 4))
        self.mac = bytes([0x02, 0xA0, 0xB0, 0xC0, 0xD0, port])
        self.turnaround_ns = (200, 2000)
        self.follow_up_ns = (60, 400)
        self.udp_requests = udp_requests
        self.whole_ns = False
        self.policy = {}
        self.queue = []
        self.order = itertools.count()
        self.seq_id = rng.randrange(1 << 16)
        self.interval = None
        self.own = {}
        self.estimates = []
        self.answered = 0
        self.request_count = 0

    # Link and clocks

    def latency(self, kind):
        cfg = self.env.cfg.ports[self.port]
        return (cfg.tx_latency if kind == "tx" else cfg.rx_latency) * UNITS_PER_STAMP

    def true_link_delay(self) -> Fraction:
        """The link delay in 2^-16 ns of the engine's free-running time."""
        return self.length_ns * ENGINE_RATE * NS

    def true_ratio(self) -> Fraction:
        """neighborRateRatio as the engine should measure it."""
        return self.clock.rate / ENGINE_RATE

    def push(self, time, kind, **data):
        heapq.heappush(self.queue, (time, next(self.order), Planned(kind, data)))

    # Frames the engine sent on this port

    def engine_sent(self, frame):
        if frame.port != self.port:
            return
        parsed = pdelay.parse(bytes(frame.data))
        if parsed is None:
            return
        message = parsed.message
        arrival = frame.cross + self.latency("tx") + self.delay
        if message.msg_type == PDELAY_REQ:
            self.request_seen(message, parsed.udp, arrival)
        else:
            self.answer_seen(message, arrival)

    def request_seen(self, message, udp, arrival):
        rng = self.rng
        number = self.answered
        self.answered += 1
        policy = self.policy.get(number, {})
        if policy.get("drop"):
            self.env.log.info("port %d: neighbor leaves request %d unanswered", self.port, message.seq_id)
            return
        low, high = policy.get("turnaround_ns", self.turnaround_ns)
        turnaround = ns_to_units(Fraction(rng.randrange(low * 256, high * 256), 256))
        planned = arrival + turnaround + self.delay + self.latency("rx")
        self.push(planned, "response", request=message, udp=udp, t2=self.clock.stamp(arrival), policy=policy)

    def answer_seen(self, message, arrival):
        own = self.own.get(message.seq_id)
        if own is None or message.req_port_id != own["identity"]:
            self.env.error(f"port {self.port}: engine answered sequenceId {message.seq_id}, which the neighbor never sent")
            return
        t4 = self.clock.stamp(arrival)
        if message.msg_type == PDELAY_RESP:
            own["response"] = (message, t4)
            if message.two_step:
                return
            turnaround = message.cf - own["cf"]
        else:
            first, t4 = own.get("response", (None, None))
            if first is None:
                self.env.error(f"port {self.port}: Pdelay_Resp_Follow_Up {message.seq_id} before its Pdelay_Resp")
                return
            turnaround = message.ts - first.ts + first.cf + message.cf - own["cf"]
        estimate = Fraction((t4 - own["t1"]) - turnaround, 2)
        error_ns = float(estimate / NS - self.length_ns * self.clock.rate)
        self.estimates.append(error_ns)
        if abs(error_ns) > 0.5:
            self.env.error(f"port {self.port}: link delay from the engine's answer {message.seq_id} is off by {error_ns:.3f} ns")

    # Frames toward the engine

    def start_requests(self, first_cycle, interval):
        self.interval = interval
        self.push(first_cycle * CYCLE_TIME, "request")

    def pump(self, n):
        horizon = (n + 6) * CYCLE_TIME
        while self.queue and self.queue[0][0] <= horizon:
            planned, _, item = heapq.heappop(self.queue)
            start = max(planned, self.env.mac_rx.earliest(self.port))
            departure = start - self.latency("rx") - self.delay
            if self.whole_ns and item.kind == "response":
                departure = self.clock.next_whole_ns(departure)
                start = departure + self.latency("rx") + self.delay
            getattr(self, f"send_{item.kind}")(start, departure, **item.data)

    def send(self, start, frame):
        self.env.mac_rx.send(self.port, frame, lane=self.rng.choice((0, 4)), sof_time=start)

    def send_response(self, start, departure, request, udp, t2, policy):
        t3 = self.clock.stamp(departure)
        seq_id = (request.seq_id + policy.get("seq_shift", 0)) & 0xFFFF
        requester = request.src_port_id ^ policy.get("identity_flip", 0)
        if "responder" in policy:
            self.identity = policy["responder"]
        identity = self.identity
        if not self.two_step:
            message = Message(PDELAY_RESP, seq_id, request.domain, 0, request.cf + t3 - t2, identity, 0, requester)
            self.send(start, pdelay.build(message, udp, self.mac, NEIGHBOR_IPV4))
            self.repeat(start, policy, message, udp)
            return
        resp_cf = -fraction(t2)
        fu_cf = request.cf + fraction(t3)
        message = Message(PDELAY_RESP, seq_id, request.domain, TWO_STEP_FLAG, resp_cf, identity, t2 - fraction(t2), requester)
        self.send(start, pdelay.build(message, udp, self.mac, NEIGHBOR_IPV4))
        if policy.get("no_follow_up"):
            self.env.log.info("port %d: neighbor withholds the follow-up of %d", self.port, seq_id)
            return
        follow = Message(pdelay.PDELAY_RESP_FOLLOW_UP, seq_id, request.domain, 0, fu_cf, identity, t3 - fraction(t3), requester)
        low, high = policy.get("follow_up_ns", self.follow_up_ns)
        later = ns_to_units(Fraction(self.rng.randrange(low * 256, high * 256), 256))
        self.push(start + later, "follow_up", message=follow, udp=udp, policy=policy)

    def send_follow_up(self, start, departure, message, udp, policy):
        self.send(start, pdelay.build(message, udp, self.mac, NEIGHBOR_IPV4))
        self.repeat(start, policy, message, udp)

    def repeat(self, start, policy, message, udp):
        if policy.get("twice"):
            self.push(start + ns_to_units(300), "copy", message=message, udp=udp)

    def send_copy(self, start, departure, message, udp):
        self.send(start, pdelay.build(message, udp, self.mac, NEIGHBOR_IPV4))

    def send_request(self, start, departure):
        rng = self.rng
        udp = rng.random() < 0.5 if self.udp_requests is None else self.udp_requests
        cf = rng.choice((0, rng.randrange(-(1 << 24), 1 << 24)))
        message = Message(PDELAY_REQ, self.seq_id, 0, 0, cf, self.identity)
        spec = FrameSpec(ptp=message.pack(), udp=udp, vlans=[rng.randint(1, 4094)] * rng.randint(0, 1), src_mac=self.mac)
        if udp and rng.random() < 0.3:
            spec.ip_options = b"\x01" * 4
        self.own[self.seq_id] = {"t1": self.clock.stamp(departure), "cf": cf, "identity": self.identity}
        self.seq_id = (self.seq_id + 1) & 0xFFFF
        self.request_count += 1
        self.send(start, spec.build())
        if self.interval:
            jitter = rng.randint(-self.interval // 8, self.interval // 8)
            self.push(start + (self.interval + jitter) * CYCLE_TIME, "request")

    def request_now(self):
        self.push(self.env.mac_rx.earliest(self.port), "request")


async def pump(env, neighbors):
    """Move every neighbor's planned frames onto its receive port a few cycles ahead."""
    while True:
        await FallingEdge(env.dut.clk)
        if env.cycle is not None:
            for neighbor in neighbors:
                neighbor.pump(env.cycle)


async def set_identity(env):
    low, high = regs.clock_id_words(ENGINE_CLOCK_ID)
    await env.write(regs.CLOCK_ID_LO, low)
    await env.write(regs.CLOCK_ID_HI, high)
    await env.write(regs.IPV4_ADDR, ENGINE_IPV4)


async def set_requester(env, port, interval, timeout, udp=False, avg_shift=0, window=0, two_step_responder=False):
    """Port mode and requester settings, everything but the enable."""
    low, high = regs.mac_words(engine_mac(port))
    await env.write(regs.mac_addr_lo(port), low)
    await env.write(regs.mac_addr_hi(port), high)
    mode = regs.PORT_P2P | (regs.PORT_TWO_STEP_RESPONDER if two_step_responder else 0)
    await env.write(regs.port_mode(port), mode)
    await env.write(regs.pdly_interval(port), interval)
    await env.write(regs.pdly_timeout(port), timeout)
    await env.write(regs.pdly_cfg(port), regs.pdly_cfg_value(False, udp, avg_shift, window))


async def enable_requesters(env, ports):
    """Enable the requesters one after another; returns the access cycle of the last enable."""
    cycle = None
    for port in ports:
        value = env.pdelay.ports[port].cfg | regs.PDLY_ENABLE
        cycle = await env.write(regs.pdly_cfg(port), value)
    return cycle


async def check_measurements(env, ports, label="", until=None, lenient=False):
    """MEAN_LINK_DELAY and NRR of the ports against the model, bit for bit.

    A read that still shows the values from before the last exchange is repeated until cycle until, and the
    delay from the exchange's last message to the new values is kept in the port model. A lenient check also
    takes any state the model passed through since the last read, for an engine whose updates may lag by more
    than an interval; the lag is kept in exchanges. States repeat, so a lenient match takes the latest.
    """
    names = ("MEAN_LINK_DELAY", "NRR_LO", "NRR_HI")
    for port in ports:
        model = env.pdelay.ports[port]
        requester = model.requester
        expected = requester.registers()
        earlier = requester.earlier()
        states = [pdelay.RESET_REGISTERS] + requester.history
        waited = False
        while True:
            seen = (
                await env.read(regs.mean_link_delay(port)),
                await env.read(regs.nrr_lo(port)),
                await env.read(regs.nrr_hi(port)),
            )
            if seen == expected:
                if waited:
                    model.latencies.append(env.cycle - model.exchanges[-1][1])
                model.read_state = (len(states) - 1, len(states) - 1)
                break
            if seen == earlier and until is not None and env.cycle < until:
                waited = True
                await env.wait_cycles(16)
                continue
            # MEAN_LINK_DELAY and NRR are separate registers, so each may lag on its own
            mean_at = [i for i in range(model.read_state[0], len(states)) if states[i][0] == seen[0]]
            ratio_at = [i for i in range(model.read_state[1], len(states)) if states[i][1:] == seen[1:]]
            if lenient and mean_at and ratio_at:
                model.read_state = (mean_at[-1], ratio_at[-1])
                model.lagging.append(len(states) - 1 - min(mean_at[-1], ratio_at[-1]))
                break
            diffs = ", ".join(f"{n} {s:#x} expected {e:#x}" for n, s, e in zip(names, seen, expected) if s != e)
            timing = ", ".join(f"left {item[0]} done {item[1]}" for item in model.exchanges[-2:])
            env.error(f"{label}port {port} after {len(model.exchanges)} exchanges ({timing}, read in {env.cycle}): {diffs}")
            break


def truth_errors(env, neighbor):
    """meanLinkDelay error in ns and neighborRateRatio error in ppm of the model's values."""
    requester = env.pdelay.ports[neighbor.port].requester
    mean_error = float((requester.mean - neighbor.true_link_delay()) / NS)
    ratio_error = float((Fraction(requester.nrr, 1 << 40) - neighbor.true_ratio()) * 1_000_000)
    return mean_error, ratio_error


# Test steps


def neighbors_for(env, ports, two_step):
    rng = env.rng
    return [
        Neighbor(env, port, rng.randint(20, 500) + rng.random(), rng.uniform(-100, 100), two_step(port))
        for port in ports
    ]


async def bring_up(env, neighbors, window, responder, own_interval=2500, enable=True):
    """Calibration, identity and requester settings; neighbors start; returns the cycle of the last enable."""
    rng = env.rng
    ports = [neighbor.port for neighbor in neighbors]
    await setup_domains(env)
    await random_calibration(env, ports=ports, p2p=True)
    await set_identity(env)
    for neighbor in neighbors:
        port = neighbor.port
        await set_requester(
            env, port, INTERVAL, TIMEOUT, udp=rng.random() < 0.5, avg_shift=rng.randint(0, 3),
            window=window(port), two_step_responder=responder(port),
        )
        env.pdelay.ports[port].lag_limit = env.mac_tx.rl + LAG_LIMIT
    env.generated_listeners += [neighbor.engine_sent for neighbor in neighbors]
    cocotb.start_soon(pump(env, neighbors))
    enabled = await enable_requesters(env, ports) if enable else env.cycle
    for neighbor in neighbors:
        if own_interval:
            neighbor.start_requests(env.cycle + rng.randint(100, own_interval), own_interval)
    return enabled


async def exchanges(env, neighbors, enabled, count=EXCHANGES, during=None):
    """Let count exchanges run, reading the measurements in the quiet part of every interval."""
    ports = [neighbor.port for neighbor in neighbors]
    for number in range(1, count + 1):
        if during is not None:
            await during(number, enabled + number * INTERVAL)
        await env.wait_cycles(enabled + number * INTERVAL + 3 * INTERVAL // 4 - env.cycle)
        await check_measurements(env, ports, f"interval {number}: ", until=enabled + (number + 1) * INTERVAL - 100)


async def wind_down(env, neighbors):
    """Stop both sides, let the last answers pass and check the counters."""
    for neighbor in neighbors:
        await env.write(regs.pdly_cfg(neighbor.port), env.pdelay.ports[neighbor.port].cfg & ~regs.PDLY_ENABLE)
        neighbor.interval = None
    await env.wait_cycles(INTERVAL)
    await env.drain(limit=20_000)
    await env.check_counters()


def report(env, neighbors, check_ratio):
    rows = []
    for neighbor in neighbors:
        model = env.pdelay.ports[neighbor.port]
        mean_error, ratio_error = truth_errors(env, neighbor)
        completed = sum(1 for *_, sample in model.exchanges if sample.accepted)
        ratio = f"ratio off by {ratio_error:+.4f} ppm" if check_ratio else "ratio left at 1"
        rows.append(
            f"port {neighbor.port}: link {float(neighbor.length_ns):.2f} ns, {float(neighbor.ppm):+.2f} ppm, "
            f"t3 {'whole ns' if neighbor.whole_ns else 'with fraction'}, {completed} exchanges, "
            f"meanLinkDelay off by {mean_error:+.4f} ns, {ratio}, "
            f"request lag {min(model.lags, default=0)} to {max(model.lags, default=0)} cycles, "
            f"answers after {max((item[0] for item in model.turnarounds), default=0)} cycles at most, "
            f"registers late by up to {max(model.latencies, default=0)} cycles"
        )
        if completed < EXCHANGES:
            env.error(f"port {neighbor.port}: {completed} exchanges completed, expected {EXCHANGES}")
        if abs(mean_error) > 0.5:
            env.error(f"port {neighbor.port}: meanLinkDelay is {mean_error:+.4f} ns off the link")
        if check_ratio and (abs(ratio_error) > 0.2 or not model.requester.nrr_valid):
            env.error(f"port {neighbor.port}: neighborRateRatio is {ratio_error:+.4f} ppm off the neighbor's rate")
        if neighbor.estimates and max(abs(value) for value in neighbor.estimates) > 0.5:
            env.error(f"port {neighbor.port}: the engine's answers give link delays up to {max(neighbor.estimates)} ns off")
    env.log.info("peer delay:\n  %s", "\n  ".join(rows))


def background(env, ports, every):
    """Plain frames and one-step Syncs through the p2p ports, so generated frames meet fabric frames."""
    rng = env.rng
    env.fabric.routes = {port: 1 << ((port + 3) % NUM_PORTS) for port in ports}

    async def feed():
        while True:
            await env.wait_cycles(rng.randint(every // 2, every))
            for port in ports:
                if rng.random() < 0.5:
                    frame = env.ptp_frame(port, SYNC, udp=rng.random() < 0.5, cf=rng.randrange(1 << 40))
                else:
                    frame = env.plain_frame(rng.randint(64, 1500))
                env.mac_rx.send(port, frame, lane=rng.choice((0, 4)), gap_bytes=rng.randint(0, 40))

    return cocotb.start_soon(feed())
