"""Long random soak on all eight ports, with peer delay running on two of them."""

import heapq
from collections import Counter, deque

import cocotb
from cocotb.triggers import FallingEdge, Timer

import engine
import pdelay
import regs
from engine import FOLLOW_TYPES, NUM_PORTS, Cls
from frames import FOLLOW_UP, PDELAY_REQ, PDELAY_RESP, PDELAY_RESP_FOLLOW_UP, SYNC, TWO_STEP_FLAG, walk
from pdelay_env import Neighbor, check_measurements, pump, set_identity, set_requester
from stress_env import MAX_FRAME, UNKNOWN_DOMAIN, Cover, free_write, ppm_rate, random_cf, random_ports, random_mask, run
from test_clock import check_snapshot, snapshot
from topenv import TestFailure
from traffic import DOMAINS, summary

COVER = Cover()

# Share of frames that start a two-step pair, and the tracker age limit in ticks of 256 cycles
PAIR_SHARE = 0.12
LINE_RATE_PAIR_SHARE = 0.3
AGE_LIMIT = 24

# Peer delay on two p2p ports: the engine's requests, and a neighbor that answers them and sends its own. The
# timeout is far beyond the interval, so every exchange is closed by the next request or by the pause.
PEER_PORTS = 2
PEER_INTERVAL = 2000
PEER_TIMEOUT = 60_000
NEIGHBOR_INTERVAL = 2600


class Soak:
    """Background traffic, register writes and link flaps, each switched on and off by the body."""

    def __init__(self, env):
        self.env = env
        self.rng = env.rng
        self.traffic = False
        self.writing = False
        self.flapping = False
        self.kinds = Counter()
        self.writes = 0
        self.flaps = 0
        self.peer_flaps = 0
        self.jumbo = 0.004
        self.line_rate = False
        self.follow = [deque() for _ in range(NUM_PORTS)]
        self.masks = {}
        self.pairs = Counter()

        # Random Pdelay_Req frames reach only the e2e ports, which never become p2p. The peer ports stay p2p and
        # take their requests from a neighbor, so that every request there is answered and judged.
        self.e2e = set(self.rng.sample(range(NUM_PORTS), NUM_PORTS // 2))
        others = [port for port in range(NUM_PORTS) if port not in self.e2e]
        self.peers = set(self.rng.sample(others, PEER_PORTS))
        self.neighbors = []
        self.peering = False
        self.generated = Counter()
        self.gone = Counter()
        self.configured = 0
        self.exchanges = 0
        env.generated_listeners.append(self.engine_sent)

    def start(self):
        cocotb.start_soon(self._traffic())
        cocotb.start_soon(self._writes())
        cocotb.start_soon(self._flaps())
        cocotb.start_soon(pump(self.env, self.neighbors))

    # Peer delay

    def engine_sent(self, frame):
        parsed = pdelay.parse(bytes(frame.data))
        if parsed is not None:
            message = parsed.message
            kind = {PDELAY_REQ: "Pdelay_Req", PDELAY_RESP: "Pdelay_Resp"}.get(message.msg_type, "Pdelay_Resp_Follow_Up")
            if message.msg_type == PDELAY_RESP:
                kind += ", two-step" if message.two_step else ", one-step"
            self.generated[kind] += 1
        for neighbor in self.neighbors:
            neighbor.engine_sent(frame)

    async def start_peers(self):
        """Identity, requesters and new neighbors on the peer ports; the responder form alternates between them."""
        env = self.env
        rng = self.rng
        self.neighbors.clear()
        await set_identity(env)
        for index, port in enumerate(sorted(self.peers)):
            two_step = (index + self.configured) % 2 == 1
            await set_requester(
                env, port, PEER_INTERVAL, PEER_TIMEOUT, udp=rng.random() < 0.5, avg_shift=rng.randint(0, 3),
                window=rng.randint(0, 4), two_step_responder=two_step,
            )
            neighbor = Neighbor(env, port, rng.randint(20, 500) + rng.random(), rng.uniform(-100, 100), rng.random() < 0.5)
            self.neighbors.append(neighbor)
        self.configured += 1
        await self.resume_peers()

    async def resume_peers(self):
        if self.peering:
            return
        env = self.env
        for neighbor in self.neighbors:
            port = neighbor.port
            await env.write(regs.pdly_cfg(port), env.pdelay.ports[port].cfg | regs.PDLY_ENABLE)
            neighbor.start_requests(env.cycle + self.rng.randint(100, NEIGHBOR_INTERVAL), NEIGHBOR_INTERVAL)
        self.peering = True

    async def pause_peers(self):
        """Both sides stop requesting, and the answers still planned go out."""
        env = self.env
        if not self.peering:
            return
        self.peering = False
        for neighbor in self.neighbors:
            port = neighbor.port
            await env.write(regs.pdly_cfg(port), env.pdelay.ports[port].cfg & ~regs.PDLY_ENABLE)
            neighbor.interval = None
            neighbor.queue[:] = [entry for entry in neighbor.queue if entry[2].kind != "request"]
            heapq.heapify(neighbor.queue)
        for _ in range(400):
            if not any(neighbor.queue for neighbor in self.neighbors):
                break
            await env.wait_cycles(16)
        else:
            raise TestFailure("the neighbors still hold answers 6,400 cycles after the pause")

    def completed(self):
        models = self.env.pdelay.ports
        return sum(1 for port in self.peers for *_, sample in models[port].exchanges if sample.accepted)

    def count_discards(self):
        for port in self.peers:
            self.gone.update(kind for kind, _ in self.env.pdelay.ports[port].link_discards)

    def stop_peers(self):
        """A reset: the neighbors are dropped, and new ones start once the registers are written again."""
        self.exchanges += self.completed()
        self.count_discards()
        self.neighbors.clear()
        self.peering = False

    async def _traffic(self):
        env = self.env
        rng = self.rng
        while True:
            await env.wait_cycles(4)
            if not self.traffic or env.cycle is None:
                continue
            for port in range(NUM_PORTS):
                if len(env.mac_rx.queue[port]) >= 2:
                    continue
                if self.send_follow_up(port):
                    continue
                if self.line_rate:
                    size = rng.choice((None, MAX_FRAME))
                    if rng.random() < LINE_RATE_PAIR_SHARE:
                        self.start_pair(port, size=size, gap=0)
                        continue
                    frame = env.make.frame(port, SYNC, udp=rng.random() < 0.5, size=size, cf=rng.randrange(1 << 40))
                    self.send(port, frame, lane=rng.choice((0, 4)))
                    self.kinds["line rate"] += 1
                    continue
                gap = 0 if rng.random() < 0.4 else rng.randint(0, 300)
                if rng.random() < PAIR_SHARE:
                    self.start_pair(port, gap=gap)
                    continue
                frame, lane, error_beat, age, kind = env.make.mixed(port, self.jumbo, pdelay_req=port in self.e2e)
                self.send(port, frame, lane=lane, error_beat=error_beat, age=age, gap_bytes=gap)
                self.kinds[kind] += 1

    def send(self, port, frame, **send):
        """Queue a frame on a receive port; a Follow_Up waiting behind other frames comes one frame closer."""
        self.env.mac_rx.send(port, frame, **send)
        for item in self.follow[port]:
            item[0] -= 1

    # Two-step pairs

    def start_pair(self, port, size=None, gap=0):
        """A two-step Sync or Pdelay_Resp, with its Follow_Up queued behind up to three other frames.

        Some pairs lose their Follow_Up, send it ahead of the Sync, or repeat the Sync, so that entries are left
        unmatched or ambiguous and age out.
        """
        env = self.env
        rng = self.rng
        make = env.make
        sync_type, follow_type = (SYNC, FOLLOW_UP) if rng.random() < 0.8 else (PDELAY_RESP, PDELAY_RESP_FOLLOW_UP)
        domain = rng.choice(DOMAINS) if rng.random() < 0.95 else UNKNOWN_DOMAIN
        sequence = env.next_sequence()
        source = make.source(port)

        def build(msg, flags, udp, vlans, ihl, tpids, frame_size):
            return make.frame(
                port, msg, udp=udp, vlans=vlans, ihl=ihl, size=frame_size, tpids=tpids, domain=domain,
                cf=random_cf(rng), flags=flags, seq_id=sequence, source=source,
            )

        udp, vlans, ihl, lane, shape_size, tpids = make.shape(0.0)
        sync = build(sync_type, TWO_STEP_FLAG | (rng.getrandbits(16) & 0x0408 if rng.random() < 0.2 else 0), udp, vlans, ihl, tpids, size or shape_size)
        udp, vlans, ihl, follow_lane, shape_size, tpids = make.shape(0.0)
        follow = build(follow_type, 0, udp, vlans, ihl, tpids, size or shape_size)
        pick = rng.random()
        if pick < 0.06:
            variant = "Follow_Up lost"
            self.send(port, sync, lane=lane, gap_bytes=gap)
        elif pick < 0.1:
            variant = "Follow_Up first"
            self.send(port, follow, lane=follow_lane, gap_bytes=gap)
            self.send(port, sync, lane=lane)
        elif pick < 0.14:
            variant = "Sync repeated"
            self.send(port, sync, lane=lane, gap_bytes=gap)
            self.send(port, sync, lane=lane)
            self.follow[port].append([rng.choice((0, 1, 2)), follow, follow_lane])
        else:
            variant = "whole"
            self.send(port, sync, lane=lane, gap_bytes=gap)
            self.follow[port].append([rng.choice((0, 0, 1, 2, 3)), follow, follow_lane])
        self.pairs[variant] += 1
        self.kinds["two-step pair"] += 1

    def send_follow_up(self, port):
        queue = self.follow[port]
        if not queue or queue[0][0] > 0:
            return False
        _, frame, lane = queue.popleft()
        self.send(port, frame, lane=lane, gap_bytes=self.rng.choice((0, 0, self.rng.randint(0, 300))))
        return True

    def route(self, source, record, data):
        """Destination mask; a Follow_Up mostly takes the mask of its Sync, so that its copies find their slots."""
        rng = self.rng
        mask = 1 << (source ^ 1) if self.line_rate else random_mask(rng, source, fan=(0.7, 0.95))
        info = walk(data[:-4] if len(data) >= 4 else b"")
        if not info.ptp or info.header_short:
            return mask
        key = (source, info.msg_type in (PDELAY_RESP, PDELAY_RESP_FOLLOW_UP), info.domain, info.source, info.seq_id)
        if info.msg_type in (SYNC, PDELAY_RESP) and info.flags & TWO_STEP_FLAG:
            self.masks.setdefault(key, mask)
            return self.masks[key]
        if info.msg_type in FOLLOW_TYPES and key in self.masks and rng.random() < 0.95:
            return self.masks.pop(key)
        return mask

    async def _writes(self):
        env = self.env
        while True:
            await env.wait_cycles(self.rng.randint(30, 400))
            if self.writing and env.cycle is not None:
                await free_write(env, self.e2e, self.peers)
                self.writes += 1

    async def _flaps(self):
        """Links go down on every port, the peer ports included, where generated frames may be in flight."""
        env = self.env
        rng = self.rng
        while True:
            await env.wait_cycles(rng.randint(300, 2500))
            if not self.flapping:
                continue
            port = rng.randrange(NUM_PORTS)
            if port in self.peers:
                # Most flaps there meet the engine's own Pdelay_Req as it falls due
                model = env.pdelay.ports[port]
                if rng.random() < 0.7 and model.enabled and model.interval and model.cfg_cycle is not None:
                    due = model.due((env.cycle - model.cfg_cycle - 2) // model.interval + 1)
                    await env.wait_cycles(max(1, due - rng.randint(0, 24) - env.cycle))
                if not self.flapping or env.cycle is None:
                    continue
                self.peer_flaps += 1
            env.set_link(port, False)
            await env.wait_cycles(rng.choice((1, 2, 3, rng.randint(4, 400))))
            env.set_link(port, True)
            self.flaps += 1

    async def run_all(self):
        self.traffic = self.writing = self.flapping = True
        await self.resume_peers()

    async def quiesce(self):
        self.traffic = self.writing = self.flapping = False
        await self.pause_peers()
        for port in range(NUM_PORTS):
            if not self.env.link >> port & 1:
                self.env.set_link(port, True)
        await self.env.wait_cycles(4)


async def configure(env, soak):
    rng = env.rng
    await env.set_domains([ppm_rate(rng.uniform(-200, 200)) for _ in range(4)])
    await random_ports(env, e2e=soak.e2e, peers=soak.peers)
    await env.write(regs.TRK_AGE_LIMIT, AGE_LIMIT)
    await soak.start_peers()


async def reset_under_traffic(env, soak, length):
    """Reset at a random point, with an APB read held over the reset; it must complete in cycle 0."""
    dut = env.dut
    soak.writing = False
    soak.stop_peers()

    # No access may be in flight when rst_n falls, because its mirror would land on one side or the other
    async with env.apb.lock:
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
    pending = cocotb.start_soon(env.apb.access(regs.ID))
    await env.wait_cycles(length)
    await env.release_reset()
    value, slverr, cycle = await pending
    if cycle != 0 or value != engine.ENGINE_ID or slverr:
        env.error(f"APB read held over reset completed in cycle {cycle} with {value:#x}, PSLVERR {slverr}")
    if env.reset_count == 0:
        raise TestFailure("engine_ready did not fall")
    soak.writing = True
    await configure(env, soak)


async def reset_glitch(env, soak):
    """A reset pulse shorter than a clock cycle, placed away from the rising edge."""
    dut = env.dut
    soak.writing = False
    soak.stop_peers()
    before = env.reset_count

    # The fabric sources take rst_n as their reset and would restart after the pulse with frames queued before
    # it, so they are held in reset until engine_ready returns, as the fabric rules ask
    sources = env.fabric.sources
    async with env.apb.lock:
        await FallingEdge(dut.clk)
        await Timer(env.rng.randint(100, 900), "ps")
        for source in sources:
            source.assert_reset(True)
        dut.rst_n.value = 0
        await Timer(200, "ps")
        dut.rst_n.value = 1
    for _ in range(32):
        await FallingEdge(dut.clk)
        if env.cycle is not None and env.reset_count > before:
            break
    else:
        raise TestFailure("engine_ready did not return within 32 cycles of a reset pulse")
    for source in sources:
        source.assert_reset(False)
    soak.writing = True
    await configure(env, soak)


async def settle(env, soak, label):
    await soak.quiesce()
    await env.drain_and_check(limit=120_000)
    cycle, words = await snapshot(env)
    check_snapshot(env, cycle, words, f"{label}: ")
    await check_measurements(env, sorted(soak.peers), f"{label}: ")
    counts = ", ".join(f"{name} {count}" for name, count in env.sb.two_step.counts.items() if count)
    env.log.info("%s: checked %s; tracker %s", label, summary(env), counts)


@cocotb.test()
async def soak_with_peer_delay(dut):
    """Random traffic of every shape and class on all ports with writes, flaps, overflow and resets."""

    async def body(env):
        rng = env.rng
        soak = Soak(env)
        await configure(env, soak)
        env.fabric.route = soak.route
        env.fabric.queue_delay = (0, 150)
        env.fabric.backpressure(0.02, burst=2)
        env.mac_tx.withhold = 0.05
        env.mac_rx.bubble = 0.08
        soak.start()

        plan = ("drain", "reset", "overflow", "line rate", "glitch", "retag", "lockstep", "reset", "drain", "reset", "final")
        for index, step in enumerate(plan):
            await soak.run_all()
            await env.wait_cycles(rng.randint(1500, 3500))
            label = f"segment {index} ({step})"
            if step == "reset":
                await reset_under_traffic(env, soak, rng.randint(1, 10))
                env.log.info("%s: reset %d done", label, env.reset_count)
            elif step == "overflow":
                # The FIFOs start empty, so the long first frame is cut on every port, then traffic runs on. Peer
                # delay pauses first, because a response that overflow cuts is lost to the measurement.
                soak.traffic = False
                await soak.pause_peers()
                while not env.mac_rx.idle():
                    await env.wait_cycles(8)
                await env.wait_cycles(20)
                env.sb.allow_overflow = set(range(NUM_PORTS))
                for port in range(NUM_PORTS):
                    env.fabric.hold(port, True)
                    env.mac_rx.send(port, env.make.plain(rng.randint(400, MAX_FRAME)), lane=rng.choice((0, 4)))
                soak.traffic = True
                await env.wait_cycles(rng.randint(400, 700))
                for port in range(NUM_PORTS):
                    env.fabric.hold(port, False)
                env.fabric.backpressure(0.02, burst=2)
                await env.wait_cycles(500)
                await settle(env, soak, label)
                env.sb.allow_overflow = set()
            elif step == "glitch":
                await reset_glitch(env, soak)
            elif step == "line rate":
                # Full-size and minimum frames back to back on every port, with the fabric pausing about 4 % of
                # cycles; the FIFO must absorb that, so no overflow is allowed here
                await settle(env, soak, label + " start")
                soak.line_rate = True
                env.fabric.backpressure(0.02, burst=2)
                soak.traffic = True
                await soak.resume_peers()
                await env.wait_cycles(rng.randint(1500, 2000))
                await settle(env, soak, label)
                soak.line_rate = False
            elif step == "lockstep":
                env.mac_tx.lockstep = True
                await env.wait_cycles(rng.randint(1000, 2000))
                await settle(env, soak, label)
                env.mac_tx.lockstep = False
            elif step == "retag":
                env.fabric.retag = 0.2
                env.fabric.corrupt_fcs = 0.03
                await env.wait_cycles(rng.randint(1000, 2000))
                await settle(env, soak, label)
                env.fabric.retag = 0.0
                env.fabric.corrupt_fcs = 0.0
            else:
                await settle(env, soak, label)

        cuts = sum(env.sb.overflow_cut)
        env.log.info(
            "soak: %d frames sent, %d writes, %d link flaps, %d resets, %d cut and %d dropped by overflow, "
            "%d discarded by link down",
            env.mac_rx.sent,
            soak.writes,
            soak.flaps,
            env.reset_count,
            cuts,
            sum(env.sb.overflow_dropped),
            sum(env.sb.discarded),
        )
        env.log.info("soak kinds: %s", dict(sorted(soak.kinds.items())))
        env.log.info("two-step pairs: %s; tracker answers %s", dict(sorted(soak.pairs.items())), dict(sorted(env.sb.two_step.outcomes.items())))
        if not cuts or not sum(env.sb.discarded) or env.reset_count < 3:
            env.error("the soak missed overflow, link-down discards or resets")
        answers = env.sb.two_step.outcomes
        updated = sum(count for key, count in COVER.follow_ups.items() if key.startswith(engine.CORRECT))
        if not updated or not answers["hit"] or not answers["ambiguous"] or not COVER.follow_ups["dropped"]:
            env.error(f"the soak missed Follow_Up updates, hits, ambiguous Syncs or drops: {dict(COVER.follow_ups)}, {dict(answers)}")
        for port in range(NUM_PORTS):
            missing = [cls.name for cls in Cls if cls.name not in COVER.classes[port]]
            if missing:
                env.error(f"port {port} received no frame of class {', '.join(missing)}")

        exchanges = soak.exchanges + soak.completed()
        soak.count_discards()
        gone = soak.gone
        env.log.info(
            "peer delay on ports %s: generated %s, %d exchanges completed, %d flaps on these ports, "
            "discarded for a down link %s",
            sorted(soak.peers), dict(sorted(soak.generated.items())), exchanges, soak.peer_flaps, dict(gone),
        )
        if not soak.peer_flaps:
            env.error("no link flap reached a peer-delay port")
        kinds = ("Pdelay_Req", "Pdelay_Resp, one-step", "Pdelay_Resp, two-step", "Pdelay_Resp_Follow_Up")
        if any(not soak.generated[kind] for kind in kinds) or not exchanges:
            env.error(f"the soak missed a kind of generated frame or a completed exchange: {dict(soak.generated)}")

    await run(dut, body, 1201, 400_000, COVER)


@cocotb.test()
async def cover_points(dut):
    """Cover points of the test plan reached by this module."""
    dut._log.info("cover points of test_stress_peers\n%s", COVER.table())
