"""Long random soak on all eight ports."""

from collections import Counter

import cocotb
from cocotb.triggers import FallingEdge, Timer

import engine
import regs
from engine import NUM_PORTS, Cls
from frames import SYNC
from stress_env import MAX_FRAME, Cover, free_write, ppm_rate, random_ports, random_mask, run
from test_clock import check_snapshot, snapshot
from topenv import TestFailure
from traffic import summary

COVER = Cover()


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
        self.jumbo = 0.004
        self.line_rate = False

    def start(self):
        cocotb.start_soon(self._traffic())
        cocotb.start_soon(self._writes())
        cocotb.start_soon(self._flaps())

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
                if self.line_rate:
                    size = rng.choice((None, MAX_FRAME))
                    frame = env.make.frame(port, SYNC, udp=rng.random() < 0.5, size=size, cf=rng.randrange(1 << 40))
                    env.mac_rx.send(port, frame, lane=rng.choice((0, 4)))
                    self.kinds["line rate"] += 1
                    continue
                frame, lane, error_beat, age, kind = env.make.mixed(port, self.jumbo)
                gap = 0 if rng.random() < 0.4 else rng.randint(0, 300)
                env.mac_rx.send(port, frame, lane=lane, error_beat=error_beat, age=age, gap_bytes=gap)
                self.kinds[kind] += 1

    async def _writes(self):
        env = self.env
        while True:
            await env.wait_cycles(self.rng.randint(30, 400))
            if self.writing and env.cycle is not None:
                await free_write(env)
                self.writes += 1

    async def _flaps(self):
        env = self.env
        rng = self.rng
        while True:
            await env.wait_cycles(rng.randint(300, 2500))
            if not self.flapping:
                continue
            port = rng.randrange(NUM_PORTS)
            env.set_link(port, False)
            await env.wait_cycles(rng.choice((1, 2, 3, rng.randint(4, 400))))
            env.set_link(port, True)
            self.flaps += 1

    def run_all(self):
        self.traffic = self.writing = self.flapping = True

    async def quiesce(self):
        self.traffic = self.writing = self.flapping = False
        for port in range(NUM_PORTS):
            if not self.env.link >> port & 1:
                self.env.set_link(port, True)
        await self.env.wait_cycles(4)


async def configure(env):
    rng = env.rng
    await env.set_domains([ppm_rate(rng.uniform(-200, 200)) for _ in range(4)])
    await random_ports(env)


async def reset_under_traffic(env, soak, length):
    """Reset at a random point, with an APB read held over the reset; it must complete in cycle 0."""
    dut = env.dut
    soak.writing = False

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
    await configure(env)


async def reset_glitch(env, soak):
    """A reset pulse shorter than a clock cycle, placed away from the rising edge."""
    dut = env.dut
    soak.writing = False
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
    await configure(env)


async def settle(env, soak, label):
    await soak.quiesce()
    await env.drain_and_check(limit=120_000)
    cycle, words = await snapshot(env)
    check_snapshot(env, cycle, words, f"{label}: ")
    env.log.info("%s: checked %s", label, summary(env))


@cocotb.test()
async def soak_all_ports(dut):
    """Random traffic of every shape and class on all ports with writes, flaps, overflow and resets."""

    async def body(env):
        rng = env.rng
        await configure(env)
        env.fabric.route = lambda source, record, data: random_mask(rng, source, fan=(0.7, 0.95))
        env.fabric.queue_delay = (0, 150)
        env.fabric.backpressure(0.02, burst=2)
        env.mac_tx.withhold = 0.05
        env.mac_rx.bubble = 0.08
        soak = Soak(env)
        soak.start()

        plan = ("drain", "reset", "overflow", "line rate", "glitch", "retag", "lockstep", "reset", "drain", "reset", "final")
        for index, step in enumerate(plan):
            soak.run_all()
            await env.wait_cycles(rng.randint(1500, 3500))
            label = f"segment {index} ({step})"
            if step == "reset":
                await reset_under_traffic(env, soak, rng.randint(1, 10))
                env.log.info("%s: reset %d done", label, env.reset_count)
            elif step == "overflow":
                # The FIFOs start empty, so the long first frame is cut on every port, then traffic runs on
                soak.traffic = False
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
                env.fabric.route = lambda source, record, data: 1 << (source ^ 1)
                env.fabric.backpressure(0.02, burst=2)
                soak.traffic = True
                await env.wait_cycles(rng.randint(1500, 2000))
                await settle(env, soak, label)
                soak.line_rate = False
                env.fabric.route = lambda source, record, data: random_mask(rng, source, fan=(0.7, 0.95))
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
        if not cuts or not sum(env.sb.discarded) or env.reset_count < 3:
            env.error("the soak missed overflow, link-down discards or resets")
        for port in range(NUM_PORTS):
            missing = [cls.name for cls in Cls if cls.name not in COVER.classes[port]]
            if missing:
                env.error(f"port {port} received no frame of class {', '.join(missing)}")

    await run(dut, body, 1201, 400_000, COVER)


@cocotb.test()
async def cover_points(dut):
    """Cover points of the test plan reached by this module."""
    dut._log.info("cover points of test_stress\n%s", COVER.table())
