"""Peer-delay timing on all eight ports at once: requests, answers, measurements and lost exchanges."""

import struct
from collections import defaultdict
from fractions import Fraction

import cocotb

import pdelay
import regs
from engine import CYCLE_TIME, NUM_PORTS, SUBNS_MAX, SUBNS_TIME, TIME_UNIT_PER_NS
from frames import PDELAY_REQ, PDELAY_RESP, PDELAY_RESP_FOLLOW_UP, TWO_STEP_FLAG, UDP_EVENT, UDP_GENERAL
from pdelay import Message, fraction, port_identity
from pdelay_env import NEIGHBOR_IPV4, NeighborClock, check_measurements, set_identity, set_requester
from topenv import burst_at, run
from traffic import setup_domains

PORTS = range(NUM_PORTS)

# Cycles from the record of a Pdelay_Req, or from F of the frame before, to the start of a build
RESPONSE_DUE = {False: 2, True: 38}
QUEUED_DUE = {False: 1, True: 37}
FOLLOW_UP_DUE = 36
REQUEST_DUE = 2
# A build started in cycle b is ready in b + 3 and taken in b + 4
BUILD_TO_TAKE = 4
BEATS = {False: 9, True: 13}

# Bounds from the completion of an exchange to its registers
MEAN_BOUND = 1206
NRR_BOUND = 1287

# UDP source and destination port of each generated message
UDP_PORTS = {PDELAY_REQ: UDP_EVENT, PDELAY_RESP: UDP_EVENT, PDELAY_RESP_FOLLOW_UP: UDP_GENERAL}

# A fabric frame handed over shortly before a Pdelay_Req falls due holds the request back to the frame's end
HOLD_RELEASE = 25
HOLD_WINDOW = (5, 40)
# Length of the holding frame and the record of the neighbor's Pdelay_Req, in cycles from the take of the held
# request. A record in the take cycle itself is the hazard, and one cycle either side brackets it.
PLACEMENTS = ((1200, 0), (1500, -1), (1500, 0), (1500, 1))


def response_plan(records, two_step, beats):
    """Cycles a in which a port takes its answers to requests whose records arrive in records, in order.

    The MAC is taken to grant every slot, so that F = a + beats.
    """
    plan = []
    free = None
    for record in records:
        due = record + RESPONSE_DUE[two_step]
        if free is not None and record <= free:
            due = max(due, free + QUEUED_DUE[two_step])
        start = due if free is None else max(due, free)
        taken = start + BUILD_TO_TAKE
        free = taken + beats
        plan.append((PDELAY_RESP, taken))
        if two_step:
            taken = free + FOLLOW_UP_DUE + BUILD_TO_TAKE
            free = taken + beats
            plan.append((PDELAY_RESP_FOLLOW_UP, taken))
    return plan


def judge_start(env, frame, taken, label):
    """A generated frame taken in cycle taken starts in the first granted slot the wire rule allows from taken + 1."""
    port = frame.port
    rl = env.mac_tx.rl
    log = env.mac_tx.sof_log[port]
    index = len(log) - 1
    after = log[index - 1][0] if index else None
    bounds = env.sb.start_bounds(port, taken, index, after=after)
    grant = frame.slot - rl
    if bounds is None or not bounds[0] <= grant <= bounds[1]:
        env.error(f"{label}: port {port} started in the slot granted in cycle {grant}, expected {bounds} for a frame taken in {taken}")
        return False
    history = env.mac_tx.history[port]
    beats = (len(frame.data) + 7) // 8
    if any(slot not in history for slot in range(taken + 1 + rl, frame.slot + beats)):
        env.log.warning("%s: port %d: the MAC held back a slot near the frame, so F may move", label, port)
    return True


class Peer:
    """The far end of one link, with a clock of its own; it sends Pdelay frames at chosen first beats."""

    def __init__(self, env, port, length_ns, ppm):
        self.env = env
        self.port = port
        self.delay = Fraction(length_ns) * TIME_UNIT_PER_NS
        self.clock = NeighborClock(Fraction(ppm), env.rng.randrange(1 << 40))
        self.identity = port_identity(0x001B_19FF_FE00_0000 | port << 8, 1)
        self.mac = bytes([0x02, 0xA0, 0xB0, 0xC0, 0xD0, port])
        self.seq_id = env.rng.randrange(1 << 16)

    def send(self, message, udp, first_beat):
        """A frame whose first beat comes in first_beat, tagged 2 cycles earlier; returns its departure time."""
        env = self.env
        subns = env.rng.randint(0, SUBNS_MAX)
        start = (first_beat - 2) * CYCLE_TIME + subns * SUBNS_TIME
        departure = start - self.delay
        if message.msg_type == PDELAY_RESP and not message.two_step:
            message.cf += self.clock.stamp(departure)
        item = env.mac_rx.send(self.port, pdelay.build(message, udp, self.mac, NEIGHBOR_IPV4), first_beat=first_beat)
        item.subns = subns
        return departure

    def request(self, udp, first_beat):
        message = Message(PDELAY_REQ, self.seq_id, 0, 0, self.env.rng.randrange(1 << 20), self.identity)
        self.seq_id = (self.seq_id + 1) & 0xFFFF
        self.send(message, udp, first_beat)

    def answer(self, request, udp, arrival, resp_beat, follow_beat=None):
        """A one-step answer, or a two-step one when follow_beat is given."""
        t2 = self.clock.stamp(arrival)
        if follow_beat is None:
            message = Message(PDELAY_RESP, request.seq_id, request.domain, 0, request.cf - t2, self.identity, 0, request.src_port_id)
            self.send(message, udp, resp_beat)
            return
        message = Message(PDELAY_RESP, request.seq_id, request.domain, TWO_STEP_FLAG, -fraction(t2), self.identity, t2 - fraction(t2), request.src_port_id)
        t3 = self.clock.stamp(self.send(message, udp, resp_beat))
        follow = Message(
            PDELAY_RESP_FOLLOW_UP, request.seq_id, request.domain, 0, request.cf + fraction(t3), self.identity,
            t3 - fraction(t3), request.src_port_id,
        )
        self.send(follow, udp, follow_beat)


class EverySlot(list):
    """Line-rate accounts of the MAC model that never fill, so that it grants every slot."""

    def __getitem__(self, index):
        return 0


def peers_for(env, ports=PORTS):
    rng = env.rng
    return {port: Peer(env, port, rng.randint(20, 90) + rng.random(), rng.uniform(-100, 100)) for port in ports}


async def prepare(env, udp=False, two_step_responder=False, window=0, interval=0, timeout=60_000):
    await setup_domains(env)
    env.fabric.routes = {}
    env.mac_tx.bucket = EverySlot([0] * NUM_PORTS)
    await set_identity(env)
    for port in PORTS:
        await env.set_port(port, p2p=True)
        await set_requester(
            env, port, interval, timeout, udp=udp, window=window, two_step_responder=two_step_responder
        )


async def enable_together(env, ports, at):
    """Enable the requesters in back-to-back writes from access cycle at; returns the access cycles."""
    transfers = [(regs.pdly_cfg(port), True, env.pdelay.ports[port].cfg | regs.PDLY_ENABLE, 0xF) for port in ports]
    results = await burst_at(env.apb, transfers, at)
    cycles = []
    for (address, _, value, _), (_, slverr, cycle) in zip(transfers, results):
        if slverr:
            env.error(f"write of {address:#05x} answered with PSLVERR")
        env.mirror(address, value, cycle)
        cycles.append(cycle)
    return cycles


async def disable_all(env, ports=PORTS):
    for port in ports:
        await env.write(regs.pdly_cfg(port), env.pdelay.ports[port].cfg & ~regs.PDLY_ENABLE)


@cocotb.test()
async def requests_due_together(dut):
    """Pdelay_Req of all eight ports fall due in one cycle; each is taken 4 cycles after it is due."""
    interval = 1500
    rounds = 4

    async def body(env):
        seen = defaultdict(list)
        await prepare(env, udp=False)

        # Each port's interval is 3 cycles shorter than the one before, as are the gaps between the enables
        for port in PORTS:
            await env.write(regs.pdly_interval(port), interval - 3 * port)
        for port in PORTS:
            await env.write(regs.pdly_cfg(port), regs.pdly_cfg_value(False, port % 2 == 1))

        def sent(frame):
            seen[frame.port].append(frame)
            number = len(seen[frame.port])
            due = enables[frame.port] + REQUEST_DUE + number * (interval - 3 * frame.port)
            judge_start(env, frame, due + BUILD_TO_TAKE, f"request {number}")

        env.generated_listeners.append(sent)
        enables = await enable_together(env, PORTS, env.cycle + 10)
        together = {enables[port] + REQUEST_DUE + interval - 3 * port for port in PORTS}
        env.log.info("requests of all ports due in cycle %s, enables in %s", sorted(together), enables)
        if len(together) != 1:
            env.error(f"test setup: the first requests are due in cycles {sorted(together)}")
        await env.wait_cycles(enables[0] + (rounds + 1) * interval - 200 - env.cycle)
        await disable_all(env)
        await env.drain()
        await env.check_counters()
        counts = {port: len(seen[port]) for port in PORTS}
        env.log.info("requests sent per port: %s", counts)
        if any(count != rounds for count in counts.values()):
            env.error(f"expected {rounds} requests on every port, sent {counts}")

    await run(dut, body, 4601, 12_000)


@cocotb.test()
async def answers_all_ports(dut):
    """Pdelay_Req frames reach all eight ports in one cycle, one or two back to back, in both responder forms."""

    async def body(env):
        rng = env.rng
        peers = peers_for(env)
        await prepare(env)
        plans = {}
        checked = defaultdict(int)

        def sent(frame):
            parsed = pdelay.parse(bytes(frame.data))
            plan = plans.get(frame.port)
            if parsed is None or not plan:
                env.error(f"port {frame.port}: generated frame that no request asked for")
                return
            kind, taken = plan.pop(0)
            if parsed.message.msg_type != kind:
                env.error(f"port {frame.port}: generated message type {parsed.message.msg_type}, expected {kind}")
                return
            if judge_start(env, frame, taken, f"answer {kind:#x}"):
                checked[kind] += 1

        env.generated_listeners.append(sent)
        cases = [(two_step, udp, count) for two_step in (False, True) for udp in (False, True) for count in (1, 2)]
        for two_step, udp, count in cases:
            for port in PORTS:
                mode = regs.PORT_P2P | (regs.PORT_TWO_STEP_RESPONDER if two_step else 0)
                await env.write(regs.port_mode(port), mode)
            await env.wait_cycles(8)
            first = env.cycle + 20
            beats = BEATS[udp]
            records = [first + number * beats + beats - 1 + pdelay.RECORD_DELAY for number in range(count)]
            for port in PORTS:
                plans[port] = response_plan(records, two_step, beats)
                for number in range(count):
                    peers[port].request(udp, first + number * beats)
            await env.wait_cycles(600 if two_step else 200)
            waiting = {port: plan for port, plan in plans.items() if plan}
            if waiting:
                env.error(f"{'two' if two_step else 'one'}-step, {count} requests: frames never sent {waiting}")
            env.log.info("%s-step responder, %s, %d requests per port: answered", "two" if two_step else "one", "UDP" if udp else "Layer 2", count)
            await env.wait_cycles(rng.randint(20, 60))
        await env.drain()
        await env.check_counters()
        env.log.info("starts judged: %s", {f"{kind:#x}": count for kind, count in checked.items()})

    await run(dut, body, 4602, 12_000)


@cocotb.test()
async def measurements_all_ports(dut):
    """Exchanges of all eight ports complete in one cycle; the shared arithmetic publishes each at its cycle."""
    interval = 2500
    warm_up = 2
    rounds = warm_up + 8

    async def body(env):
        rng = env.rng
        env.watch_irq = True
        peers = peers_for(env)
        await prepare(env, udp=False, window=1, interval=interval)
        requests = {}

        def sent(frame):
            parsed = pdelay.parse(bytes(frame.data))
            if parsed is not None and parsed.message.msg_type == PDELAY_REQ:
                requests[frame.port] = (parsed.message, frame.cross)

        env.generated_listeners.append(sent)
        enables = await enable_together(env, PORTS, env.cycle + 10)
        waits = []
        for number in range(1, rounds + 1):
            # All requests of the round have left before the answers are placed
            requests.clear()
            await env.wait_cycles(max(enables) + REQUEST_DUE + number * interval + 60 - env.cycle)
            if len(requests) != NUM_PORTS:
                env.error(f"round {number}: requests seen from ports {sorted(requests)} only")
                return
            latest = max(cross for _, cross in requests.values()) // CYCLE_TIME
            follow_beat = latest + 2 * 40 + 60
            port_watched = (number - 1) % NUM_PORTS
            await env.write(regs.INT_STATUS, regs.INT_MASK)
            await env.write(regs.INT_ENABLE, regs.int_pdly_update(port_watched))
            for port, (message, cross) in requests.items():
                peer = peers[port]
                peers[port].answer(message, False, cross + peer.delay, follow_beat - 20, follow_beat)
            completed = follow_beat + BEATS[False] - 1 + pdelay.RECORD_DELAY
            before = {port: env.pdelay.ports[port].requester.registers() for port in PORTS}
            await env.wait_cycles(completed + 2 - env.cycle)

            # The model takes the jobs in round-robin order from the cycle after they complete
            arithmetic = env.pdelay.arithmetic
            arithmetic.advance(completed + 2 * NUM_PORTS * pdelay.RATIO_JOB_CYCLES)
            jobs = sorted((job for job in arithmetic.jobs if job.completed == completed), key=lambda job: job.take)
            if len(jobs) != NUM_PORTS:
                env.error(f"round {number}: the model completed {len(jobs)} exchanges in cycle {completed}")
                return
            if number > warm_up:
                await exact_reads(env, number, jobs, before)
            await env.wait_cycles(jobs[-1].nrr_cycle + 20 - env.cycle)
            watched = next(job for job in jobs if job.port == port_watched)
            rise = next((n for n in range(completed, env.cycle) if env.irq_trace.get(n)), None)
            expected = watched.mean_cycle + pdelay.COUNTER_AFTER_MEAN + 1
            if rise != expected:
                env.error(f"round {number}: irq for pdly_update({port_watched}) rose in cycle {rise}, expected {expected}")
            for job in jobs:
                waits.append((job.mean_cycle - completed, job.nrr_cycle - completed))
                if job.mean_cycle - completed > MEAN_BOUND or job.nrr_cycle - completed > NRR_BOUND:
                    env.error(f"round {number}: port {job.port} publishes past the bounds of {MEAN_BOUND} and {NRR_BOUND} cycles")
            env.log.info(
                "round %d: completed in %d, taken in order %s from %s, registers %s cycles after",
                number, completed, [job.port for job in jobs], [job.take - completed for job in jobs],
                [(job.mean_cycle - completed, job.nrr_cycle - completed) for job in jobs],
            )
        await disable_all(env)
        await env.drain()
        await env.check_counters()
        env.log.info(
            "longest wait from completion: MEAN_LINK_DELAY %d cycles, NRR %d cycles (bounds %d and %d)",
            max(mean for mean, _ in waits), max(ratio for _, ratio in waits), MEAN_BOUND, NRR_BOUND,
        )

    await run(dut, body, 4603, 40_000)


async def exact_reads(env, number, jobs, before):
    """MEAN_LINK_DELAY and NRR_LO of each job read in the cycle before the new value and in its first cycle."""
    for index, job in enumerate(jobs):
        port = job.port
        old = before[port]
        new = env.pdelay.ports[port].requester.registers()
        for address, cycle, old_value, new_value in (
            (regs.mean_link_delay(port), job.mean_cycle, old[0], new[0]),
            (regs.nrr_lo(port), job.nrr_cycle, old[1], new[1]),
        ):
            side = (number + index) % 2
            value, _, access = await env.apb.access(address, at=cycle - 1 + side)
            want = new_value if side else old_value
            if access != cycle - 1 + side:
                env.error(f"round {number}: read of {address:#05x} placed in cycle {access}, wanted {cycle - 1 + side}")
            elif value != want:
                env.error(
                    f"round {number}: port {port} register {address:#05x} reads {value:#x} in cycle {access}, "
                    f"expected {want:#x} ({'new' if side else 'old'} value from cycle {cycle})"
                )
            elif old_value == new_value:
                env.log.info("round %d: port %d register %#05x did not change, so its read decides nothing", number, port, address)


@cocotb.test()
async def exchanges_lost(dut):
    """Requests every 200 cycles on all ports, answered at once in one step: exchanges are lost on every port."""
    interval = 200
    count = 30

    async def body(env):
        env.watch_irq = True
        peers = peers_for(env)
        await prepare(env, udp=False, interval=interval)
        await env.write(regs.INT_STATUS, regs.INT_MASK)
        await env.write(regs.INT_ENABLE, regs.INT_EVT_OVERFLOW)

        def sent(frame):
            parsed = pdelay.parse(bytes(frame.data))
            if parsed is None or parsed.message.msg_type != PDELAY_REQ:
                return
            peer = peers[frame.port]
            last = frame.slot + (len(frame.data) + 7) // 8 - 1
            turnaround = int(2 * peer.delay // CYCLE_TIME) + 12
            peer.answer(parsed.message, False, frame.cross + peer.delay, last + turnaround)

        env.generated_listeners.append(sent)
        enables = await enable_together(env, PORTS, env.cycle + 10)
        await env.wait_cycles(max(enables) + count * interval + 100 - env.cycle)
        await disable_all(env)
        await env.drain()
        await env.check_counters()
        lost = {port: env.pdelay.ports[port].counts["pdly_evt_overflow"] for port in PORTS}
        unsure = [port for port in PORTS if "pdly_evt_overflow" in env.pdelay.ports[port].uncertain]
        env.log.info("exchanges lost per port %s, by the model; ports left unjudged %s", lost, unsure)
        if not all(lost.values()):
            env.error(f"test setup: the model loses no exchange on some port: {lost}")
        status = await env.read(regs.INT_STATUS)
        if not status & regs.INT_EVT_OVERFLOW or not env.irq_trace.get(env.cycle - 1):
            env.error(f"INT_STATUS reads {status:#x} and irq {env.irq_trace.get(env.cycle - 1)} after lost exchanges")
        await env.write(regs.INT_STATUS, regs.INT_EVT_OVERFLOW)
        await env.wait_cycles(3)
        if env.irq_trace.get(env.cycle - 1):
            env.error("irq stays high after evt_overflow was cleared")
        await check_measurements(env, PORTS, "after the lost exchanges: ")

    await run(dut, body, 4604, 20_000)


@cocotb.test()
async def udp_ports_of_generated_frames(dut):
    """A two-step responder over UDP: each generated frame carries the UDP ports of its message type."""
    interval = 1200
    port = 0

    async def body(env):
        peer = peers_for(env, (port,))[port]
        await prepare(env, udp=True, two_step_responder=True, interval=interval)
        seen = defaultdict(int)

        def sent(frame):
            data = bytes(frame.data)
            parsed = pdelay.parse(data)
            if parsed is None or not parsed.udp:
                env.error(f"port {frame.port}: generated frame that is no Pdelay message over UDP {data.hex()}")
                return
            kind = parsed.message.msg_type
            udp = parsed.ptp_offset - 8
            ports = struct.unpack(">HH", data[udp : udp + 4])
            if ports != (UDP_PORTS[kind],) * 2:
                env.error(f"port {frame.port}: message type {kind:#x} leaves with UDP ports {ports}, expected {UDP_PORTS[kind]}")
            seen[kind] += 1

        env.generated_listeners.append(sent)
        enabled = await env.write(regs.pdly_cfg(port), env.pdelay.ports[port].cfg | regs.PDLY_ENABLE)
        for number in range(2):
            peer.request(True, enabled + number * interval + 300)
            await env.wait_cycles(enabled + (number + 1) * interval + 200 - env.cycle)
        await disable_all(env, (port,))
        await env.drain()
        await env.check_counters(ports=(port,))
        env.log.info("generated frames per message type: %s", {f"{kind:#x}": count for kind, count in seen.items()})
        if set(seen) != set(UDP_PORTS):
            env.error(f"generated message types {sorted(seen)}, expected all of {sorted(UDP_PORTS)}")

    await run(dut, body, 4605, 8_000)


@cocotb.test()
async def request_arrives_while_own_request_waits(dut):
    """A neighbor's Pdelay_Req reaches the empty responder queue as the port's own due request, held back by a long
    fabric frame, is taken, in both responder forms over Layer 2 and UDP."""
    interval = 1000
    port = 0
    source = 1
    forms = [(two_step, udp) for two_step in (False, True) for udp in (False, True)]

    async def body(env):
        peer = peers_for(env, (port,))[port]
        await prepare(env, interval=interval)
        env.fabric.routes = {source: 1 << port}
        takes = []

        def sent(frame):
            parsed = pdelay.parse(bytes(frame.data))
            if parsed is not None and parsed.message.msg_type == PDELAY_REQ and takes:
                judge_start(env, frame, takes.pop(0), "held Pdelay_Req")

        async def hold_request(due, length, arrival, udp):
            fabric = env.fabric
            fabric.hold_egress = True
            await env.wait_cycles(due - 600 - env.cycle)
            env.mac_rx.send(source, env.plain_frame(length))
            await env.wait_cycles(due - HOLD_RELEASE - env.cycle)
            if not fabric.queues[port]:
                env.error(f"test setup: the holding frame is not queued toward port {port} in cycle {env.cycle}")
            fabric.hold_egress = False
            released = env.cycle
            history = env.handovers[port]
            while not (history and history[-1][0] >= released) and env.cycle < due:
                await env.wait_cycles(1)
            handover = history[-1][0] if history and history[-1][0] >= released else None
            if handover is None or not due - HOLD_WINDOW[1] <= handover <= due - HOLD_WINDOW[0]:
                env.error(f"test setup: holding frame handed over in cycle {handover}, the request is due in {due}")
                return

            # Every slot is granted, so the holding frame's beats are taken one a cycle and the held request in the
            # cycle after its last beat
            take = handover + (length + 7) // 8
            takes.append(take)
            record = take + arrival
            peer.request(udp, record - pdelay.RECORD_DELAY - (BEATS[udp] - 1))
            env.log.info(
                "request due in %d, holding frame of %d bytes handed over in %d, neighbor's record in %d",
                due, length, handover, record,
            )

        env.generated_listeners.append(sent)
        for two_step, udp in forms:
            # The port's own requests go in the other transport, so that the two frames differ in length too
            await set_requester(env, port, interval, 60_000, udp=not udp, two_step_responder=two_step)
            await env.wait_cycles(20)
            enabled = await env.write(regs.pdly_cfg(port), env.pdelay.ports[port].cfg | regs.PDLY_ENABLE)
            for number, (length, arrival) in enumerate(PLACEMENTS, 1):
                await hold_request(enabled + REQUEST_DUE + number * interval, length, arrival, udp)
            await env.wait_cycles(400)
            await disable_all(env, (port,))
            await env.drain()
            env.log.info("%s-step responder over %s: answered", "two" if two_step else "one", "UDP" if udp else "Layer 2")
        await env.check_counters(ports=(port, source))
        counts = env.pdelay.ports[port].counts
        expected = len(forms) * len(PLACEMENTS)
        if counts["pdly_req_sent"] != expected or counts["pdly_resp_sent"] != expected or takes:
            env.error(f"expected {expected} requests and answers, the model counts {dict(counts)}, takes left {takes}")

    await run(dut, body, 4606, 30_000)
