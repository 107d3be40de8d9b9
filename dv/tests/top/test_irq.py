"""Interrupt sources provoked at the ports: the cycle each bit sets, irq, W1C and the W1C meeting a set."""

from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge, Timer

import engine
import pdelay
import regs
from engine import NUM_PORTS
from frames import FOLLOW_UP, PDELAY_REQ, PDELAY_RESP, SYNC, TWO_STEP_FLAG, FrameSpec, ptp_message, with_fcs
from pdelay import port_identity
from pdelay_env import INTERVAL, NEIGHBOR_IPV4, bring_up, neighbors_for, set_identity, set_requester
from test_clock import step_to_boundary
from topenv import run
from traffic import setup_domains

# Stimulus starts this many cycles after the trial's configuration writes
LEAD = 24
CAPTURE_RISE = 10
SLAVE_PORT = 2
SLAVE_INDEX = 1
SLAVE_NUMBER = 24


@dataclass
class Trial:
    start: int
    rise: int | None
    polls: list
    old: int


class Irq:
    """Runs provocations with one interrupt bit enabled and holds the bit, its counter and irq together."""

    def __init__(self, env):
        self.env = env
        self.reached = {}
        self.exact = {}
        self.exact_labels = set()
        env.watch_irq = True

    async def trial(self, label, bit, watched, provoke, limit, probe=None):
        """Provoke once; probe is None for polling, else (kind, cycle offset from start) of one exact access."""
        env = self.env
        await env.write(regs.INT_ENABLE, bit)
        await env.write(regs.INT_STATUS, regs.INT_MASK)
        old = await env.read(watched) if watched is not None else 0
        called = env.cycle
        start = called + LEAD
        await provoke(start)
        polls = []
        if probe is None:
            targets = [watched, regs.INT_STATUS] if watched is not None else [regs.INT_STATUS]
            while env.cycle < start + limit:
                batch = await env.apb.burst([(address, False, 0, 0xF) for address in targets * 4])
                polls += [(address, cycle, value) for address, (value, _, cycle) in zip(targets * 4, batch)]
                if watched is None and any(address == regs.INT_STATUS and value & bit for address, _, value in polls):
                    break
                if any(address == watched and value != old for address, _, value in polls):
                    break
        else:
            kind, offset = probe
            at = start + offset
            if kind == "w1c":
                _, _, cycle = await env.apb.access(regs.INT_STATUS, write=True, data=bit, at=at)
                polls.append(("w1c", cycle, bit))
            else:
                address = watched if kind == "counter" else regs.INT_STATUS
                value, _, cycle = await env.apb.access(address, at=at)
                polls.append((address, cycle, value))
            # Pairs of one servo domain must stay 1,400 cycles apart, so every trial waits its whole limit
            await env.wait_cycles(max(0, start + limit - env.cycle))
        await env.wait_cycles(4)
        if env.irq_trace.get(called):
            env.error(f"{label}: irq high in cycle {called} after INT_STATUS was cleared")
        rise = next((n for n in sorted(env.irq_trace) if n > called and env.irq_trace[n]), None)
        result = Trial(start, rise, polls, old)
        self.judge(label, bit, watched, result)
        return result

    def judge(self, label, bit, watched, trial):
        env = self.env
        changed = [cycle for address, cycle, value in trial.polls if address == watched and value != trial.old]
        if trial.rise is None:
            if changed:
                env.error(f"{label}: the counter changed by cycle {changed[0]} but irq never rose")
            return
        self.reached[label] = True
        first = trial.rise - 1
        for address, cycle, value in trial.polls:
            if address == watched:
                new = value != trial.old
                if new != (cycle >= first):
                    env.error(
                        f"{label}: counter {watched:#05x} reads {value} in cycle {cycle} (held {trial.old}), "
                        f"irq rose in {trial.rise} so the bit reads 1 from {first}"
                    )
            elif address == regs.INT_STATUS:
                if bool(value & bit) != (cycle >= first):
                    env.error(f"{label}: INT_STATUS reads {value:#x} in cycle {cycle}, irq rose in {trial.rise}")
            if cycle in (first - 1, first):
                kind = address if isinstance(address, str) else f"{address:#05x}"
                self.exact.setdefault(label, set()).add((kind, cycle - first))

    async def clears(self, label, bit):
        """W1C of every other bit leaves the bit and irq; W1C of the bit clears both, irq one cycle later."""
        env = self.env
        await env.write(regs.INT_STATUS, regs.INT_MASK & ~bit)
        status = await env.read(regs.INT_STATUS)
        if not status & bit:
            env.error(f"{label}: INT_STATUS reads {status:#x} after a W1C of the other bits")
        access = await env.write(regs.INT_STATUS, bit)
        await env.wait_cycles(4)
        trace = [env.irq_trace.get(access + i) for i in range(3)]
        if trace != [1, 1, 0]:
            env.error(f"{label}: irq in the cycles from the W1C in {access}: {trace}, expected [1, 1, 0]")
        status = await env.read(regs.INT_STATUS)
        if status & bit:
            env.error(f"{label}: INT_STATUS reads {status:#x} after the W1C")

    async def source(self, label, bit, watched, provoke, limit, exact=False):
        """One polled trial, then for a source whose timing repeats, accesses in the two cycles around the set."""
        env = self.env
        trial = await self.trial(label, bit, watched, provoke, limit)
        if trial.rise is None:
            return None
        await self.clears(label, bit)
        if not exact:
            return trial
        self.exact_labels.add(label)
        delay = trial.rise - trial.start
        for kind in ("counter", "status"):
            for offset in (-2, -1):
                again = await self.trial(label, bit, watched, provoke, limit, probe=(kind, delay + offset))
                self.repeat(label, again, delay)
                if again.rise is not None:
                    await self.clears(label, bit)

        # A W1C in the cycle before the bit first reads 1 meets the set; one cycle later it clears the bit
        for offset, kept in ((-2, True), (-1, False)):
            again = await self.trial(label, bit, watched, provoke, limit, probe=("w1c", delay + offset))
            if not self.repeat(label, again, delay):
                await self.clears(label, bit)
                continue
            status = await env.read(regs.INT_STATUS)
            if bool(status & bit) != kept:
                env.error(
                    f"{label}: W1C in cycle {again.start + delay + offset}, bit first reads 1 in "
                    f"{again.start + delay - 1}: INT_STATUS reads {status:#x}, expected the bit {'set' if kept else 'clear'}"
                )
            if kept:
                await self.clears(label, bit)
            else:
                trace = [env.irq_trace.get(again.start + delay + i) for i in range(3)]
                if trace != [1, 0, 0]:
                    env.error(f"{label}: irq {trace} from cycle {again.start + delay} after the clear, expected [1, 0, 0]")
        return trial

    def repeat(self, label, trial, delay):
        """Whether the set came where the first trial put it; a source whose timing moves is only logged."""
        if trial.rise is not None and trial.rise - trial.start == delay:
            return True
        moved = None if trial.rise is None else trial.rise - trial.start
        self.env.log.warning("%s raised irq %s cycles after its stimulus, %d in the first trial", label, moved, delay)
        return False

    def report(self, expected):
        env = self.env
        for label in expected:
            if label not in self.reached:
                env.error(f"{label}: never raised irq")
        env.log.info("sources reached: %s", ", ".join(sorted(self.reached)))
        env.log.info("accesses in the cycle before and the cycle of a set: %s", {k: sorted(v) for k, v in self.exact.items()})
        missing = [label for label in self.reached if label in self.exact_labels and len(self.exact.get(label, ())) < 4]
        if missing:
            env.log.warning("no access landed on both cycles around the set for: %s", ", ".join(missing))


def counter(port, name):
    return regs.counter(port, name)


def at_beat(env, port, frame, **options):
    async def provoke(start):
        env.mac_rx.send(port, frame() if callable(frame) else frame, first_beat=start, **options)

    return provoke


@cocotb.test()
async def receive_and_transmit_errors(dut):
    """rx_error and tx_error from damaged frames, stale tags, missing metadata, header mismatches and saturation."""

    async def body(env):
        irq = Irq(env)
        await setup_domains(env)
        rng = env.rng
        port, dest = 3, 2
        env.fabric.routes = {port: 1 << dest}

        # Receive side, each trial deterministic from its first beat
        def ptp():
            return ptp_message(SYNC, seq_id=env.next_sequence())

        bad_fcs = lambda: FrameSpec(ptp=ptp(), fcs_error=True).build()  # noqa: E731
        await irq.source("rx_fcs_error", regs.INT_RX_ERROR, counter(port, "rx_fcs_error"), at_beat(env, port, bad_fcs), 200, True)
        short = lambda: with_fcs(FrameSpec(ptp=ptp()).body()[:30])  # noqa: E731
        await irq.source("rx_truncated", regs.INT_RX_ERROR, counter(port, "rx_truncated"), at_beat(env, port, short), 200)
        malformed = lambda: FrameSpec(ptp=ptp_message(SYNC, seq_id=env.next_sequence(), version=1)).build()  # noqa: E731
        await irq.source("rx_malformed", regs.INT_RX_ERROR, counter(port, "rx_malformed"), at_beat(env, port, malformed), 200)
        plain = lambda: FrameSpec(ptp=ptp()).build()  # noqa: E731
        await irq.source(
            "rx_mac_error", regs.INT_RX_ERROR, counter(port, "rx_mac_error"), at_beat(env, port, plain, error_beat=1), 200
        )

        # A stale tag leaves the frame without a stamp, and its copy leaves poisoned
        stale = at_beat(env, port, plain, age=40)
        await irq.source("rx_stamp_missing", regs.INT_RX_ERROR, counter(port, "rx_stamp_missing"), stale, 200)
        await irq.source("tx_poisoned", regs.INT_TX_ERROR, counter(dest, "tx_poisoned"), stale, 400)

        # A correction past the top of the range saturates
        high = lambda: FrameSpec(ptp=ptp_message(SYNC, seq_id=env.next_sequence(), cf=(1 << 63) - 2)).build()  # noqa: E731
        await irq.source("tx_saturated", regs.INT_TX_ERROR, counter(dest, "tx_saturated"), at_beat(env, port, high), 400)

        # A Follow_Up that matches no Sync has no handle and is dropped
        lone = lambda: FrameSpec(ptp=ptp_message(FOLLOW_UP, seq_id=env.next_sequence())).build()  # noqa: E731
        await irq.source(
            "tx_follow_up_dropped", regs.INT_TX_ERROR, counter(dest, "tx_follow_up_dropped"), at_beat(env, port, lone), 400
        )

        # Fabric frames without metadata, or whose headers no longer match it
        def from_fabric(edit):
            async def provoke(start):
                frame = FrameSpec(ptp=ptp()).build()
                record = engine.ingress(frame, port, False, 1, 0, 0, env.cfg).record
                record.stamp = rng.getrandbits(48)
                if edit is None:
                    env.fabric.push(dest, frame, None, None)
                    return
                body = bytearray(frame[:-4])
                body[14] = (body[14] & 0xF0) | 0xB
                env.fabric.push(dest, with_fcs(bytes(body)), record, (engine.pack_record(record) << NUM_PORTS) | 1 << dest)

            return provoke

        await irq.source("tx_metadata_missing", regs.INT_TX_ERROR, counter(dest, "tx_metadata_missing"), from_fabric(None), 400)
        await irq.source("tx_header_mismatch", regs.INT_TX_ERROR, counter(dest, "tx_header_mismatch"), from_fabric(True), 400)
        await env.drain()
        irq.report(
            ["rx_fcs_error", "rx_truncated", "rx_malformed", "rx_mac_error", "rx_stamp_missing", "tx_poisoned",
             "tx_saturated", "tx_follow_up_dropped", "tx_metadata_missing", "tx_header_mismatch"]
        )
        await env.check_counters(ports=(port, dest))

    await run(dut, body, 1801, 40_000)


@cocotb.test()
async def clock_sources(dut):
    """pps from a second boundary, captures from pin edges; the capture bit and CAPn change in one cycle.

    CAPn_SEC_LO is the word read live, so every capture edge follows a one-second step to make it differ.
    """

    async def body(env):
        irq = Irq(env)
        await env.write(regs.PPS_WIDTH, 3)

        async def boundary(start):
            await step_to_boundary(env, 120)

        begin = env.cycle
        trial = await irq.source("pps", regs.INT_PPS, None, boundary, 600)
        rise = env.phc.first_rollover(begin + 1, env.cycle)
        if trial is None or trial.rise != rise + 2:
            env.error(f"pps_out rose in {rise}, irq in {trial.rise if trial else None}, expected {rise + 2}")

        await env.write(regs.PHC_STEP_SEC_LO, 1)
        await env.write(regs.PHC_STEP_SEC_HI, 0)
        await env.write(regs.PHC_STEP_NS, 0)
        for pin in (0, 1):
            async def edge(start, pin=pin):
                await env.write(regs.PHC_CMD, 1)

                # The pin rises after the step has reached the published time
                async def drive():
                    await env.wait_cycles(start + CAPTURE_RISE - env.cycle - 1)
                    await FallingEdge(env.dut.clk)
                    await Timer(1, "ps")
                    env.captures |= 1 << pin
                    env.dut.capture_in.value = env.captures
                    await env.wait_cycles(4)
                    env.captures &= ~(1 << pin)
                    env.dut.capture_in.value = env.captures

                cocotb.start_soon(drive())

            await irq.source(f"capture{pin}", regs.INT_CAPTURE[pin], regs.CAP_BASE[pin], edge, 60, True)
        irq.report(["pps", "capture0", "capture1"])

    await run(dut, body, 1802, 30_000)


def servo_sync(env, origin_ns, domain=SLAVE_NUMBER):
    ptp = bytearray(ptp_message(SYNC, seq_id=env.next_sequence(), domain=domain, src_port_id=0x00AA_BBFF_FECC_DD00_0001))
    seconds, nanoseconds = divmod(origin_ns, engine.NS_PER_SECOND)
    ptp[34:44] = seconds.to_bytes(6, "big") + nanoseconds.to_bytes(4, "big")
    return FrameSpec(ptp=bytes(ptp)).build()


def servo_origin(env, cycle):
    """An originTimestamp 2 to 3 us behind the PHC at a first beat, so that offsets stay far from saturation."""
    return max(0, cycle * 40 // 17 - 2000 - env.rng.randrange(1000))


async def servo_setup(env, ka=0, freq_limit=0, outlier=0, outlier_run=0, step_threshold=0):
    word = SLAVE_NUMBER | SLAVE_PORT << 8 | 1 << 31
    await env.write(regs.domain_cfg(SLAVE_INDEX), word)
    for address, value in (
        (regs.SERVO_KA, ka),
        (regs.SERVO_KB, 0),
        (regs.SERVO_FREQ_LIMIT, freq_limit),
        (regs.SERVO_OUTLIER, outlier),
        (regs.SERVO_OUTLIER_RUN, outlier_run),
        (regs.SERVO_STEP_THRESHOLD, step_threshold),
    ):
        await env.write(address, value)
    await env.write(regs.SERVO_CFG, 1 | SLAVE_INDEX << 1)


@cocotb.test()
async def servo_and_tracker_sources(dut):
    """Servo sample, clamp, outlier, step and lost pairs; tracker refusal, ambiguity, aging and stale handles."""

    async def body(env):
        irq = Irq(env)
        await setup_domains(env)
        env.fabric.routes = {}
        port = 5

        # Tracker: the second of two equal keys is ambiguous, a key of equal signature collides
        def two_step(seq, source):
            return FrameSpec(ptp=ptp_message(SYNC, seq_id=seq, flags=TWO_STEP_FLAG, src_port_id=source)).build()

        def pair(kind):
            async def provoke(start):
                seq = env.next_sequence()
                source = env.rng.getrandbits(64) << 16 | 1
                other = source if kind == "same" else source ^ (1 << 72) ^ (1 << 64)
                env.mac_rx.send(port, two_step(seq, source), first_beat=start)
                env.mac_rx.send(port, two_step(seq, other), first_beat=start + 40)

            return provoke

        await irq.source("trk_ambiguous", regs.INT_TRK_AMBIGUOUS, regs.global_counter("trk_ambiguous"), pair("same"), 300, True)
        await irq.source(
            "trk_refused", regs.INT_TRK_REFUSED, regs.global_counter("trk_refused_collision"), pair("collision"), 300, True
        )

        # Aging, and a Sync copy held in the fabric until its entry has aged out
        await env.write(regs.TRK_AGE_LIMIT, 1)
        env.sb.two_step.set_age_limit(1)
        await env.wait_cycles(1000)

        async def lone(start):
            env.mac_rx.send(port, two_step(env.next_sequence(), 0x1234_5678_9ABC_0001), first_beat=start)

        await irq.source("trk_aged", regs.INT_TRK_AGED, regs.global_counter("trk_aged"), lone, 1200)
        await env.drain()

        async def held(start):
            env.fabric.routes = {port: 1 << (port ^ 1)}
            env.fabric.hold_egress = True
            env.mac_rx.send(port, two_step(env.next_sequence(), 0x1234_5678_9ABC_0002), first_beat=start)

            async def release():
                await env.wait_cycles(1000)
                env.fabric.hold_egress = False

            cocotb.start_soon(release())

        await irq.source("trk_stale", regs.INT_TRK_STALE, regs.global_counter("trk_stale"), held, 1500)
        await env.drain()
        env.fabric.routes = {}
        await env.write(regs.TRK_AGE_LIMIT, 0)
        env.sb.two_step.set_age_limit(0)

        # Servo: with no gains every pair is a plain sample; a zero limit clamps any gain
        def sync_at():
            async def provoke(start):
                env.mac_rx.send(SLAVE_PORT, servo_sync(env, servo_origin(env, start)), first_beat=start)

            return provoke

        await servo_setup(env)
        await irq.source("servo_sample", regs.INT_SERVO_SAMPLE, regs.global_counter("servo_samples"), sync_at(), 1500, True)
        await servo_setup(env, ka=1 << 16)
        await irq.source("servo_clamped", regs.INT_SERVO_CLAMPED, regs.global_counter("servo_clamped"), sync_at(), 1500)
        await servo_setup(env, outlier=1, outlier_run=255)
        env.mac_rx.send(SLAVE_PORT, servo_sync(env, servo_origin(env, env.cycle)))
        await env.wait_cycles(1500)
        await irq.source("servo_outlier", regs.INT_SERVO_OUTLIER, regs.global_counter("servo_outliers"), sync_at(), 1500)

        # Pairs back to back until the domain's queue of two overflows
        async def burst(start):
            for index in range(8):
                env.mac_rx.send(SLAVE_PORT, servo_sync(env, servo_origin(env, start)), first_beat=start + 12 * index)

        await servo_setup(env)
        await env.wait_cycles(1500)
        await irq.source("servo_evt_overflow", regs.INT_EVT_OVERFLOW, regs.global_counter("servo_evt_overflow"), burst, 3000)
        await env.wait_cycles(3000)

        # The servo's step moves the PHC past the model, so it comes last
        await servo_setup(env, step_threshold=1)
        await irq.source("servo_step", regs.INT_SERVO_STEP, regs.global_counter("servo_steps"), sync_at(), 1500)
        await env.write(regs.SERVO_CFG, 0)
        await env.drain()
        irq.report(["trk_ambiguous", "trk_refused", "trk_aged", "trk_stale", "servo_sample", "servo_clamped",
                    "servo_outlier", "servo_step"])
        if "servo_evt_overflow" not in irq.reached:
            env.log.warning("servo_evt_overflow not reached with eight pairs 12 cycles apart")

    await run(dut, body, 1803, 80_000)


@cocotb.test()
async def peer_delay_sources(dut):
    """pdly_update and pdly_timeout of every port from neighbors that answer or drop every other request."""

    async def body(env):
        irq = Irq(env)
        neighbors = neighbors_for(env, range(NUM_PORTS), lambda port: port % 2 == 1)
        for neighbor in neighbors:
            neighbor.policy = {number: {"drop": True} for number in range(1, 200, 2)}
        await bring_up(env, neighbors, lambda port: 0, lambda port: False, own_interval=0)

        async def nothing(start):
            return None

        labels = []
        for port in range(NUM_PORTS):
            for name, bit in (("pdly_exchanges", regs.int_pdly_update(port)), ("pdly_timeouts", regs.int_pdly_timeout(port))):
                label = f"{name}({port})"
                labels.append(label)
                await irq.source(label, bit, counter(port, name), nothing, 3 * INTERVAL)
        irq.report(labels)

        # Another port's bits never raise irq while only one port's bits are enabled
        await env.write(regs.INT_STATUS, regs.INT_MASK)
        await env.write(regs.INT_ENABLE, regs.int_pdly_update(0))
        start = env.cycle
        await env.wait_cycles(INTERVAL)
        status = await env.read(regs.INT_STATUS)
        raised = [n for n in range(start, env.cycle) if env.irq_trace.get(n)]
        if raised and not status & regs.int_pdly_update(0):
            env.error(f"irq rose in {raised[0]} with only pdly_update(0) enabled and INT_STATUS {status:#x}")
        for neighbor in neighbors:
            await env.write(regs.pdly_cfg(neighbor.port), env.pdelay.ports[neighbor.port].cfg & ~regs.PDLY_ENABLE)
            neighbor.interval = None

    await run(dut, body, 1804, 140_000)


@cocotb.test()
async def peer_delay_overflow_source(dut):
    """evt_overflow from Pdelay responses on every p2p port at once, behind the answer that completes an exchange."""

    async def body(env):
        irq = Irq(env)
        port = 6
        strays = 24
        await setup_domains(env)
        await set_identity(env)
        env.fabric.routes = {}
        for other in range(NUM_PORTS):
            await env.write(regs.port_mode(other), regs.PORT_P2P)
        await set_requester(env, port, 0, 20_000)
        responder = port_identity(0x001B_19FF_FE00_6601, 1)

        # The answer completes the exchange, and responses to no open exchange follow on every port with no idle cycle
        def answer(frame):
            parsed = pdelay.parse(bytes(frame.data))
            if frame.port != port or parsed is None or parsed.message.msg_type != PDELAY_REQ:
                return
            request = parsed.message
            for target in range(NUM_PORTS):
                cycle = env.cycle + 30
                mac = bytes([0x02, 0xA0, 0xB0, 0xC0, 0xD0, target])
                for index in range(strays + 1):
                    if index == 0 and target != port:
                        continue
                    sequence = request.seq_id if index == 0 else (request.seq_id + 100 + index) & 0xFFFF
                    message = pdelay.Message(PDELAY_RESP, sequence, request.domain, 0, 0, responder, 0, request.src_port_id)
                    data = pdelay.build(message, False, mac, NEIGHBOR_IPV4)
                    env.mac_rx.send(target, data, first_beat=cycle)
                    cycle += -(-len(data) // 8)

        env.generated_listeners.append(answer)

        async def request(start):
            await env.write(regs.pdly_interval(port), 1000)
            await env.write(regs.pdly_cfg(port), env.pdelay.ports[port].cfg | regs.PDLY_ENABLE)

        trial = await irq.source("pdly_evt_overflow", regs.INT_EVT_OVERFLOW, None, request, 1500)
        await env.write(regs.pdly_cfg(port), env.pdelay.ports[port].cfg & ~regs.PDLY_ENABLE)
        await env.drain()
        lost = [await env.read(counter(other, "pdly_evt_overflow")) for other in range(NUM_PORTS)]
        discarded = [await env.read(counter(other, "pdly_discarded")) for other in range(NUM_PORTS)]
        env.log.info("%d responses behind an answer on every port: lost for a busy unit %s, discarded %s", strays, lost, discarded)
        if trial is None and any(lost):
            env.error(f"pdly_evt_overflow counts {lost} but evt_overflow never raised irq")
        elif trial is None:
            env.log.warning("pdly_evt_overflow not reached with %d Pdelay_Resp frames back to back on every port", strays)
        for other in range(NUM_PORTS):
            if lost[other] + discarded[other] != strays:
                env.error(f"port {other}: of {strays} stray responses {lost[other]} were lost and {discarded[other]} discarded")
        await env.check_counters(skip=("pdly_evt_overflow", "pdly_discarded"))

    await run(dut, body, 1805, 20_000)
