"""Links going down and coming up with frames in flight, at the edges of the link_up window."""

from collections import defaultdict

import cocotb
from cocotb.triggers import Combine

import engine
import regs
from engine import CYCLE_TIME, NUM_PORTS, TIME_UNIT_PER_NS
from frames import FOLLOW_UP, SYNC
from pdelay_env import Neighbor, check_measurements, enable_requesters, pump, set_identity, set_requester
from topenv import Outgoing, TopEnv, TxFrame, run
from traffic import ONE_STEP_SHAPES, one_step, ppm_rate, random_calibration, setup_domains, summary


@cocotb.test()
async def link_down_in_flight(dut):
    """Frames toward a port whose link drops are sent or discarded whole, and counted."""

    async def body(env):
        rng = env.rng
        await setup_domains(env, [ppm_rate(80)] * 4)
        await random_calibration(env, ports=(0, 1, 2, 3))
        env.fabric.routes = {0: 1 << 1, 2: 1 << 1, 3: 1 << 2}
        env.fabric.queue_delay = (0, 20)
        for _ in range(400):
            for source in (0, 2, 3):
                shape = rng.choice(ONE_STEP_SHAPES)
                env.mac_rx.send(source, one_step(env, source, shape), lane=shape[4], gap_bytes=rng.randint(0, 60))

        for _ in range(16):
            await env.wait_cycles(rng.randint(80, 500))
            env.set_link(1, False)
            if rng.random() < 0.5:
                env.set_link(2, False)
            await env.wait_cycles(rng.randint(1, 200))
            env.set_link(1, True)
            env.set_link(2, True)
        await env.drain(limit=60_000)
        await env.check_counters(ports=(0, 1, 2, 3))
        discarded = env.sb.discarded[1] + env.sb.discarded[2]
        env.log.info("checked: %s, discarded %s", summary(env), env.sb.discarded[:4])
        if not discarded:
            env.error("no frame was discarded; the link never dropped under traffic")

    await run(dut, body, 701, 200_000)


@cocotb.test()
async def fan_out_one_link_down(dut):
    """A Sync fanned out to seven ports while one link is down reaches the other six corrected."""

    async def body(env):
        rng = env.rng
        await setup_domains(env, [ppm_rate(-37)] * 4)
        await random_calibration(env)
        env.fabric.routes = {0: 0xFE}
        env.set_link(3, False)
        await env.wait_cycles(8)
        for _ in range(30):
            shape = rng.choice([s for s in ONE_STEP_SHAPES if s[0] == SYNC])
            env.mac_rx.send(0, one_step(env, 0, shape, cf=rng.randrange(1 << 32)), lane=shape[4], gap_bytes=rng.randint(0, 300))
        await env.drain(limit=60_000)
        await env.check_counters()
        env.log.info("checked: %s, discarded %s", summary(env), env.sb.discarded)
        if env.sb.discarded[3] != 30 or sum(env.sb.discarded) != 30:
            env.error(f"discards per port {env.sb.discarded}, expected 30 on port 3 only")

    await run(dut, body, 702, 60_000)


# Cycles from a handover to the grant that the MAC holds back, enough for any frame ahead to clear the wire rule
GRANT_HOLD = 18
EDGES = (("fall", 1, "sent"), ("fall", 2, "discarded"), ("rise", 0, "discarded"), ("rise", 1, "sent"))


class EdgePlanner:
    """Falls placed against a held-back grant, rises against the predicted next handover."""

    def __init__(self, env):
        self.env = env
        self.armed = {}
        self.release = {}
        self.planned = defaultdict(list)
        env.mac_tx.withheld = self.withheld

    def arm(self, port, lead):
        """The next frame handed over on the port starts in a grant lead cycles after a fall."""
        self.armed[port] = (self.env.cycle, lead)

    def withheld(self, port, n):
        env = self.env
        if port in self.armed:
            after, lead = self.armed[port]
            history = env.handovers[port]
            if history and history[-1][0] > after:
                grant = history[-1][0] + GRANT_HOLD
                del self.armed[port]
                self.release[port] = grant
                env.plan_link(port, False, grant - lead)
                self.planned[port].append(("fall", lead))
        if n < self.release.get(port, n):
            return True
        self.release.pop(port, None)
        return False

    async def handover_after(self, port, cycle):
        history = self.env.handovers[port]
        while not history or history[-1][0] <= cycle:
            await self.env.wait_cycles(1)
        return history[-1]

    async def rise(self, port, position):
        """Rise so that the next frame taken at one beat per cycle is handed over position cycles later."""
        env = self.env
        first, length = await self.handover_after(port, env.cycle)
        second, following = await self.handover_after(port, first)
        gap = second - first - (length + 7) // 8
        env.plan_link(port, True, second + (following + 7) // 8 + gap - position)
        self.planned[port].append(("rise", position))


async def flap(env, planner, port, rounds):
    rng = env.rng
    for index in range(rounds):
        await env.wait_cycles(rng.randint(20, 60))
        planner.arm(port, 1 + index % 3)
        while env.link >> port & 1:
            await env.wait_cycles(1)
        await env.wait_cycles(rng.randint(8, 30))
        await planner.rise(port, (index // 3) % 3)
        while not env.link >> port & 1:
            await env.wait_cycles(1)


@cocotb.test()
async def link_window_edges(dut):
    """Frames queued back to back meet link_up edges on three ports, one cycle before and after each boundary."""
    ports = (1, 3, 5)

    async def body(env):
        rng = env.rng
        planner = EdgePlanner(env)
        await env.wait_cycles(8)
        for _ in range(700):
            for port in ports:
                frame = env.plain_frame(rng.choice((64, 64, 72, 96)))
                record = engine.ingress(frame, port ^ 1, False, 0, 0, 0, env.cfg).record
                record.dest_mask = 1 << port
                env.fabric.push(port, frame, record, (engine.pack_record(record) << NUM_PORTS) | (1 << port))

        await Combine(*(cocotb.start_soon(flap(env, planner, port, 27)) for port in ports))
        await env.drain(limit=60_000)
        await env.check_counters(ports=ports)

        # Both sides of each boundary
        for port in ports:
            cover = dict(sorted(env.sb.link_cover[port].items()))
            env.log.info("port %d: planned %d edges, coverage %s", port, len(planner.planned[port]), cover)
        hit = {key: [port for port in ports if env.sb.link_cover[port][key]] for key in EDGES}
        env.log.info("boundaries %s, discarded %s", hit, [env.sb.discarded[port] for port in ports])
        for key, where in hit.items():
            if len(where) < 2:
                env.error(f"link window position {key} reached on ports {where}, expected two ports at least")

    await run(dut, body, 703, 200_000)


class Judge:
    """Synthetic edges and frames on one port, judged by the scoreboard of an environment that is not started."""

    def __init__(self, dut, port=2):
        self.env = TopEnv(dut, 1)
        self.port = port
        self.rl = self.env.mac_tx.rl
        self.failures = []

    def setup(self, edges, grants=None, ahead=(), offsets=None):
        """Edges as (cycle, up); grants as cycles that grant a slot (every cycle when None); ahead as SOF grants.

        offsets gives the slot offset of some grants, 0 for the others.
        """
        env = self.env
        env.cycle = 6000
        env.errors = []
        env.link_start = env.link
        env.link_edges[self.port] = list(edges)
        cycles = range(env.cycle + 1) if grants is None else grants
        env.mac_tx.history[self.port] = {cycle + self.rl: 0 for cycle in cycles}
        for cycle, offset in (offsets or {}).items():
            env.mac_tx.history[self.port][cycle + self.rl] = offset
        env.mac_tx.sof_log[self.port] = [(grant + self.rl, 0, None, 64) for grant in ahead]
        env.sb.last_sent[self.port] = None

    def frame(self, handover, follow_up=False):
        record = engine.Record(msg_type=FOLLOW_UP, handle_valid=1) if follow_up else engine.Record()
        return Outgoing(bytes(64), record, handover - 4, handover)

    def check(self, name, legal, judge):
        before = len(self.env.errors)
        judge()
        raised = len(self.env.errors) > before
        if raised == legal:
            self.failures.append(f"{name}: {'raised' if raised else 'passed'}")
        self.env.log.info("%-46s %s", name, "raises" if raised else "passes")

    def sent(self, name, legal, head, grant):
        slot = grant + self.rl
        frame = TxFrame(self.port, bytearray(64), slot, 0, slot * CYCLE_TIME)
        self.check(name, legal, lambda: self.env.sb.link_sent(self.port, head, frame))

    def discarded(self, name, legal, head):
        self.check(name, legal, lambda: self.env.sb.may_discard(self.port, head))

    def generated(self, name, legal, grant):
        slot = grant + self.rl
        frame = TxFrame(self.port, bytearray(64), slot, 0, slot * CYCLE_TIME)
        self.check(name, legal, lambda: self.env.sb.generated_sent(frame))


@cocotb.test()
async def link_judgement_shifts(dut):
    """Outcomes shifted by a cycle, a slot or a frame against synthetic link_up edges and grants; each shift raises."""
    judge = Judge(dut)
    fall, rise = 1000, 2000
    edges = [(fall, False), (rise, True)]

    # Fall by the grant of a frame held back by the MAC
    for lead, send_ok in ((1, True), (2, False), (3, False)):
        judge.setup(edges, grants=range(fall + lead, 6001))
        judge.sent(f"fall, grant k+{lead}, sent", send_ok, judge.frame(fall - 10), fall + lead)
        judge.discarded(f"fall, grant k+{lead}, discarded", not send_ok, judge.frame(fall - 10))

    # Fall by the wire rule behind the last frame that started
    judge.setup(edges, ahead=[fall - 10])
    judge.discarded("fall, start k+2 behind a frame, discarded", True, judge.frame(fall - 5))
    judge.setup(edges, ahead=[fall - 11])
    judge.discarded("fall, start k+1 behind a frame, discarded", False, judge.frame(fall - 5))
    judge.setup(edges, ahead=[fall - 20])
    judge.discarded("fall, start k+1 behind a discard, discarded", False, judge.frame(fall))

    # Back to back: the boundary one frame early or late
    judge.setup(edges, ahead=[fall - 23, fall - 11])
    judge.discarded("fall, boundary one frame early", False, judge.frame(fall - 4))
    judge.setup(edges, ahead=[fall - 23, fall - 11])
    judge.sent("fall, boundary one frame late", False, judge.frame(fall - 4), fall + 13)
    judge.setup(edges, ahead=[fall - 23, fall - 11, fall + 1])
    judge.sent("fall, frame after the boundary sent", False, judge.frame(fall + 9), fall + 13)

    # Rise by the handover
    for offset, send_ok in ((0, False), (1, True), (2, True)):
        judge.setup(edges)
        judge.sent(f"rise, handover k+{offset}, sent", send_ok, judge.frame(rise + offset), rise + offset + 1)
        judge.discarded(f"rise, handover k+{offset}, discarded", not send_ok, judge.frame(rise + offset))
    judge.setup(edges)
    judge.discarded("rise, boundary one frame late", False, judge.frame(rise + 10))
    judge.setup(edges)
    judge.sent("rise, boundary one frame early", False, judge.frame(rise - 9), rise - 8)

    # Follow_Up copy waiting for its residence over a rise
    judge.setup(edges)
    judge.env.sb.two_step.slot = lambda port, record: 1234
    judge.sent("Follow_Up waited, grant k+2, sent", True, judge.frame(rise - 3, follow_up=True), rise + 2)
    judge.sent("Follow_Up waited, grant k+1, sent", False, judge.frame(rise - 3, follow_up=True), rise + 1)
    judge.env.sb.two_step.slot = lambda port, record: None
    judge.sent("Follow_Up without a stamped Sync, sent", False, judge.frame(rise - 3, follow_up=True), rise + 2)

    # Generated frames by their grant
    judge.setup(edges)
    for cycle, legal in ((fall + 1, True), (fall + 2, False), (fall + 3, False), (rise + 1, False), (rise + 2, True)):
        judge.generated(f"generated, grant {cycle}", legal, cycle)

    # Start slot behind the frame ahead, 84 bytes of wire from slot 3000 end 11.42 cycles later
    judge.setup([])
    judge.sent("start, first grant after the handover", True, judge.frame(3005), 3006)
    judge.sent("start, one grant late", False, judge.frame(3005), 3007)
    judge.setup([], ahead=[3000])
    judge.sent("start, first slot that keeps the rule", True, judge.frame(3005), 3012)
    judge.sent("start, one slot early", False, judge.frame(3005), 3011)
    judge.sent("start, one slot late", False, judge.frame(3005), 3013)
    judge.setup([], ahead=[3000], offsets={3011: 300})
    judge.sent("start, rule kept by less than 1 ns", True, judge.frame(3005), 3011)
    judge.sent("start, next slot by the rounding", True, judge.frame(3005), 3012)
    judge.sent("start, two slots past the rule", False, judge.frame(3005), 3013)
    judge.setup([], grants=range(2990, 6001, 2), ahead=[3000])
    judge.sent("start, behind a frame over withheld grants", True, judge.frame(3005), 3016)
    judge.sent("start, inside the frame ahead", False, judge.frame(3005), 3012)

    for failure in judge.failures:
        judge.env.log.error("misjudged %s", failure)
    assert not judge.failures, f"{len(judge.failures)} misjudged cases, first: {judge.failures[0]}"


@cocotb.test()
async def generated_requests_over_flaps(dut):
    """Pdelay_Req frames of the engine meet link flaps; each is sent or discarded and counted by the link rules."""
    port = 4
    interval = 200

    async def body(env):
        rng = env.rng
        grants = []
        env.generated_listeners.append(lambda frame: grants.append(frame.slot - env.mac_tx.rl))
        await set_identity(env)
        await set_requester(env, port, interval, 60_000)
        enable = await enable_requesters(env, [port])

        # Flaps that cover some due cycles and fall or rise just before others
        while env.cycle < enable + 30 * interval:
            due = enable + interval * ((env.cycle - enable) // interval + 2)
            env.plan_link(port, False, due - rng.choice((rng.randint(1, 12), rng.randint(40, 150))))
            await env.wait_cycles(due - env.cycle + rng.choice((rng.randint(-6, 12), rng.randint(100, 500))))
            env.plan_link(port, True, env.cycle + 1)
            await env.wait_cycles(2)
        last = enable + interval * ((env.cycle - enable) // interval + 1) - 1
        await env.wait_cycles(last + interval // 2 - env.cycle)

        discarded = await request_outcomes(env, port, enable, interval, last, grants)
        await env.check_counters(ports=[port], skip=("tx_link_down_discard", "pdly_timeouts"))
        cover = dict(sorted(env.sb.link_cover[port].items()))
        env.log.info("%d requests discarded, coverage %s", len(discarded), cover)

    await run(dut, body, 704, 100_000)


@cocotb.test()
async def discarded_request_keeps_exchange(dut):
    """A Pdelay_Req discarded for a down link leaves the exchange of the one before open for its late response."""
    port = 4
    interval = 800
    dues = 24

    async def body(env):
        rng = env.rng
        grants = []
        await env.set_port(
            port, p2p=True, rx_latency=rng.randrange(100 << 16), tx_latency=rng.randrange(100 << 16),
            asymmetry=rng.randrange(-(20 << 16), 20 << 16), link_delay=rng.randrange(500 << 16),
        )
        await set_identity(env)
        await set_requester(env, port, interval, 6000)
        neighbor = Neighbor(env, port, rng.randint(20, 200) + rng.random(), rng.uniform(-50, 50), rng.random() < 0.5)
        neighbor.turnaround_ns = (200, 400)
        targets = {}

        def request_left(frame):
            """The answer to a request before a discarded one comes after that one was due."""
            if frame.port != port:
                return
            grant = frame.slot - env.mac_tx.rl
            grants.append(grant)
            due = enable + interval * ((grant - enable - 1) // interval)
            target = targets.get(due + interval)
            if target is None:
                return
            fixed = frame.cross + neighbor.latency("tx") + 2 * neighbor.delay + neighbor.latency("rx")
            turnaround = int((target * CYCLE_TIME - fixed) / TIME_UNIT_PER_NS)
            neighbor.policy[neighbor.answered] = {"turnaround_ns": (turnaround, turnaround + 1)}

        env.generated_listeners += [request_left, neighbor.engine_sent]
        cocotb.start_soon(pump(env, [neighbor]))
        enable = await enable_requesters(env, [port])

        # Every third request due while the link is down, the answer before it late
        for number in range(3, dues, 3):
            due = enable + number * interval
            env.plan_link(port, False, due - rng.randint(10, 60))
            env.plan_link(port, True, due + rng.randint(300, 400))
            targets[due] = due + rng.randint(50, 450)
        last = enable + dues * interval
        await env.wait_cycles(last + interval // 2 - env.cycle)
        await env.write(regs.pdly_cfg(port), env.pdelay.ports[port].cfg & ~regs.PDLY_ENABLE)
        await env.drain(limit=20_000)

        discarded = await request_outcomes(env, port, enable, interval, last, grants)
        await env.check_counters(ports=[port], skip=("tx_link_down_discard",))
        await check_measurements(env, [port])
        model = env.pdelay.ports[port]
        across = [due for due in discarded if any(left < due < done for left, done, *_ in model.exchanges)]
        env.log.info(
            "%d requests sent, %d discarded, %d exchanges, answered after a discarded request %s",
            model.counts["pdly_req_sent"], len(discarded), len(model.exchanges), across,
        )
        if discarded != sorted(targets) or across != discarded:
            env.error(
                f"requests due in {sorted(targets)} should be discarded with the exchange before them still open, "
                f"{discarded} were discarded and {across} had it open"
            )

    await run(dut, body, 705, 100_000)


async def request_outcomes(env, port, enable, interval, last, grants):
    """Due cycles of the requests that were discarded, with the port's discards checked against the link."""
    # Each due cycle gives one request, taken from that cycle on and before the next one is due
    dues = list(range(enable + interval, last + 1, interval))
    sent = [due for due in dues if any(due < grant <= due + interval for grant in grants)]
    discarded = [due for due in dues if due not in sent]
    for due in discarded:
        if surely_up(env, port, due, due + interval - 1):
            env.error(f"port {port}: Pdelay_Req due in cycle {due} was discarded while the link was up")
    if len([grant for grant in grants if grant <= dues[-1] + interval]) != len(sent):
        env.error(f"port {port}: requests started in slots granted in {grants}, expected one per due cycle {sent}")
    value = await env.read(regs.counter(port, "tx_link_down_discard"))
    if value != len(discarded):
        env.error(f"port {port}: tx_link_down_discard reads {value}, expected {len(discarded)}")
    return discarded


def surely_up(env, port, first, last):
    """True when the synchronized link_up of the port is high from cycle first to cycle last."""
    return all(env.link_seen(port, cycle, 0) is True for cycle in range(first, last + 1))
