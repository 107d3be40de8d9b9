"""Two engines linked port to port in two-step responder mode, their clocks up to 100 ppm apart."""

import logging
import sys
from fractions import Fraction
from math import floor
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Timer, gather, with_timeout
from cocotb.utils import get_sim_time

sys.path.append(str(Path(__file__).resolve().parents[1] / "top"))

import engine  # noqa: E402
import regs  # noqa: E402
from engine import CYCLE_TIME, INC_NOM, NUM_PORTS  # noqa: E402
from pdelay import NS  # noqa: E402
from pdelay_env import check_measurements  # noqa: E402
from topenv import CLOCK_PS, Scoreboard, TestFailure, TopEnv, resolved, seed  # noqa: E402

INTERVAL = 3000
TIMEOUT = 2600
EXCHANGES = 16
WINDOW = 15
CLOCK_IDS = (0x0247_49FF_FE50_5400, 0x0247_49FF_FE50_5500)


class Prefixed:
    """The signals of one engine of the pair, under the names the single-engine testbench uses."""

    def __init__(self, dut, prefix):
        object.__setattr__(self, "_dut", dut)
        object.__setattr__(self, "_prefix", prefix)

    def __getattr__(self, name):
        # The handle is kept on the instance, so the next lookup of the name does not come here
        handle = getattr(self._dut, self._prefix + name)
        object.__setattr__(self, name, handle)
        return handle

    def __setattr__(self, name, value):
        setattr(self._dut, self._prefix + name, value)


class PairClock:
    """A clock whose falling edge k comes at start + floor(k * period) ps, so any edge time is known ahead."""

    def __init__(self, signal, period: Fraction):
        self.signal = signal
        self.period = period
        self.start = None

    def edge(self, k) -> int:
        return self.start + floor(k * self.period)

    def index(self, time) -> int:
        """The falling edge k with edge(k) <= time < edge(k + 1)."""
        k = floor((time - self.start) / self.period)
        while self.edge(k + 1) <= time:
            k += 1
        while self.edge(k) > time:
            k -= 1
        return k

    async def run(self):
        self.start = round(get_sim_time("ps"))
        signal = self.signal
        # An even whole period in ps gives the same edges from the simulator interface's clock, at no cost in Python
        if self.period.denominator == 1 and self.period.numerator % 2 == 0:
            Clock(signal, self.period.numerator, "ps", impl="gpi").start(start_high=False)
            return
        numerator = self.period.numerator
        denominator = self.period.denominator
        halves = {}
        k = 0
        edge = 0
        while True:
            signal.value = 0
            k += 1
            following = k * numerator // denominator
            length = following - edge
            edge = following
            if length not in halves:
                halves[length] = (Timer(length // 2, "ps"), Timer(length - length // 2, "ps"))
            low, high = halves[length]
            await low
            signal.value = 1
            await high


class LinkScoreboard(Scoreboard):
    """Only generated frames cross the links, so anything else on a MAC is an error."""

    def rx_started(self, item, n):
        env = self.env
        result = engine.ingress(item.frame, item.port, False, n - item.tag_cycle, item.tag_cycle, item.subns, env.cfg)
        env.count(item.port, engine.ingress_counters(result.cls, result.stamp_missing))

    def tx_frame(self, frame):
        self.env.error(f"port {frame.port}: frame on the MAC that the engine did not generate {bytes(frame.data).hex()}")


class SideEnv(TopEnv):
    """One engine of the pair with its MACs and registers, and no fabric."""

    def __init__(self, dut, prefix, seed_value, clock):
        super().__init__(Prefixed(dut, prefix), seed_value)
        self.log = logging.getLogger(f"cocotb.{prefix}engine")
        self.sb = LinkScoreboard(self)
        self.clock = clock
        self.first_edge = None

    def watch_handover(self, n):
        """The pair has no fabric, so no frame is handed over on fab_tx."""
        return

    async def start(self):
        dut = self.dut
        await self.enter_reset()
        await Timer(CLOCK_PS // 2, "ps")
        cocotb.start_soon(self.clock.run())
        await ClockCycles(dut.clk, 4)
        cocotb.start_soon(self._run())
        await self.release_reset()
        await self.read_params()

    def on_reset(self):
        raise TestFailure("engine_ready fell during the test")

    def sample_misc(self, n):
        if n is None:
            return
        if self.first_edge is None:
            self.first_edge = self.clock.index(round(get_sim_time("ps")))
        count = resolved(self.dut.cycle_count)
        if count != n % 256:
            self.error(f"cycle {n}: cycle_count reads {count}, expected {n % 256}")

    def idle(self):
        return self.mac_rx.idle() and not any(self.mac_tx.frame) and self.pdelay.idle()

    # Time of this engine against simulation time

    def to_time(self, units) -> Fraction:
        """Simulation time in ps of a point given in this engine's cycles and 2^-8 ns offsets."""
        cycle = floor(Fraction(units) / CYCLE_TIME)
        k = cycle + self.first_edge
        start = self.clock.edge(k)
        return start + (Fraction(units) - cycle * CYCLE_TIME) / CYCLE_TIME * (self.clock.edge(k + 1) - start)

    def to_units(self, time) -> Fraction:
        k = self.clock.index(floor(time))
        start = self.clock.edge(k)
        return (k - self.first_edge) * CYCLE_TIME + (time - start) / (self.clock.edge(k + 1) - start) * CYCLE_TIME

    def frt_rate(self) -> Fraction:
        """Free-running nanoseconds per true nanosecond."""
        return Fraction(INC_NOM, 1 << 32) / (self.clock.period / 1000)


class Link:
    """One cable between the same port of both engines, its delay in ps."""

    def __init__(self, port, delay_ps):
        self.port = port
        self.delay = Fraction(delay_ps)


def connect(source, sink, links):
    """Hand every generated frame of source to the receive MAC of sink, one link delay after it left."""

    def carry(frame):
        link = links[frame.port]
        arrival = source.to_time(frame.cross) + link.delay
        sink.mac_rx.send(frame.port, bytes(frame.data), sof_time=sink.to_units(arrival), late=True)

    source.generated_listeners.append(carry)


async def configure(env, clock_id, rng, mac_base):
    await env.write(regs.CLOCK_ID_LO, clock_id & 0xFFFF_FFFF)
    await env.write(regs.CLOCK_ID_HI, clock_id >> 32)
    await env.write(regs.IPV4_ADDR, 0xC0A8_1400 | mac_base)
    for port in range(NUM_PORTS):
        low, high = regs.mac_words(bytes([0x02, 0x47, 0x49, mac_base, 0x00, port]))
        await env.write(regs.mac_addr_lo(port), low)
        await env.write(regs.mac_addr_hi(port), high)
        await env.write(regs.port_mode(port), regs.PORT_P2P | regs.PORT_TWO_STEP_RESPONDER)
        await env.write(regs.pdly_interval(port), INTERVAL)
        await env.write(regs.pdly_timeout(port), TIMEOUT)
        await env.write(regs.pdly_cfg(port), regs.pdly_cfg_value(False, rng.random() < 0.5, rng.randint(0, 3), WINDOW))
        env.pdelay.ports[port].lag_limit = env.mac_tx.rl + 100
    enabled = None
    for port in range(NUM_PORTS):
        enabled = await env.write(regs.pdly_cfg(port), env.pdelay.ports[port].cfg | regs.PDLY_ENABLE)
    return enabled


async def watch(env, enabled):
    """Check the measurements in every interval, then stop the requesters before the next requests leave.

    Each engine answers late while it works through the exchanges of all its ports, so a read may still show
    the values of an earlier exchange. The final values are checked once the requesters have stopped.
    """
    for number in range(1, EXCHANGES + 1):
        await env.wait_cycles(enabled + number * INTERVAL + 3 * INTERVAL // 4 - env.cycle)
        until = enabled + (number + 1) * INTERVAL - 200
        await check_measurements(env, range(NUM_PORTS), f"interval {number}: ", until=until, lenient=True)
    for port in range(NUM_PORTS):
        await env.write(regs.pdly_cfg(port), env.pdelay.ports[port].cfg & ~regs.PDLY_ENABLE)
    if env.cycle >= enabled + (EXCHANGES + 1) * INTERVAL:
        env.error(f"requesters stopped in cycle {env.cycle}, after the next requests were due")


def truth(env, other, links):
    """Errors of the model's meanLinkDelay (ns) and neighborRateRatio (ppm) against the links and clocks."""
    rows = []
    for port in range(NUM_PORTS):
        requester = env.pdelay.ports[port].requester
        mean_error = float(requester.mean / NS - links[port].delay / 1000 * env.frt_rate())
        ratio_error = float((Fraction(requester.nrr, 1 << 40) - other.frt_rate() / env.frt_rate()) * 1_000_000)
        completed = sum(1 for *_, sample in env.pdelay.ports[port].exchanges if sample.accepted)
        rows.append((port, mean_error, ratio_error, completed, requester.nrr_valid))
    return rows


@cocotb.test()
async def two_step_responders_back_to_back(dut):
    """Both engines request and answer in two-step form on all eight links; rate within 0.2 ppm after 16 exchanges."""

    rng_seed = seed(1401)
    ppm = Fraction(rng_seed % 71 + 30) * (1 if rng_seed % 2 else -1)
    period_b = Fraction(CLOCK_PS) / (1 + ppm / 1_000_000)
    a = SideEnv(dut, "a_", rng_seed, PairClock(dut.a_clk, Fraction(CLOCK_PS)))
    b = SideEnv(dut, "b_", rng_seed + 1, PairClock(dut.b_clk, period_b))
    rng = a.rng
    links = {port: Link(port, rng.randint(20_000, 500_000)) for port in range(NUM_PORTS)}
    a.log.info("seed %d, engine B runs %+d ppm against A", rng_seed, ppm)

    async def whole():
        await gather(a.start(), b.start())
        connect(a, b, links)
        connect(b, a, links)
        enabled_a = await configure(a, CLOCK_IDS[0], rng, 0x0A)
        enabled_b = await configure(b, CLOCK_IDS[1], rng, 0x0B)
        await gather(watch(a, enabled_a), watch(b, enabled_b))

        for env, other, name in ((a, b, "A"), (b, a, "B")):
            for port, mean_error, ratio_error, completed, measured in truth(env, other, links):
                model = env.pdelay.ports[port]
                env.log.info(
                    "engine %s port %d: link %.3f ns, %d exchanges, meanLinkDelay off by %+.4f ns, "
                    "ratio off by %+.4f ppm, answers after %d cycles at most, "
                    "follow-ups %d cycles after them, registers late by at least %d cycles",
                    name, port, links[port].delay / 1000, completed, mean_error, ratio_error,
                    max((item[0] for item in model.turnarounds), default=0),
                    max((item[1] or 0 for item in model.turnarounds), default=0),
                    max(model.latencies, default=0),
                )
                if model.lagging and max(model.lagging):
                    env.log.info("engine %s port %d: reads behind the model by %s exchanges", name, port, model.lagging)
                if completed < EXCHANGES or abs(mean_error) > 0.5 or abs(ratio_error) > 0.2 or not measured:
                    env.error(
                        f"engine {name} port {port}: {completed} exchanges, meanLinkDelay off by {mean_error:+.4f} ns, "
                        f"neighborRateRatio off by {ratio_error:+.4f} ppm (measured {measured})"
                    )
        await a.wait_cycles(INTERVAL)
        for env in (a, b):
            await check_measurements(env, range(NUM_PORTS), "after the last exchange: ")
            await env.check_counters()
            env.finish()

    await with_timeout(whole(), 70_000 * CLOCK_PS, "ps")
