"""Two-step Syncs and Follow_Ups at the top level: frames, tracker registers and the drop sweep."""

from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import ClockCycles, with_timeout

import engine
import regs
from engine import NUM_PORTS
from frames import FOLLOW_UP, PDELAY_RESP, PDELAY_RESP_FOLLOW_UP, SYNC, TWO_STEP_FLAG, UDP_EVENT, UDP_GENERAL, FrameSpec, ptp_message
from topenv import CLOCK_PS, TopEnv, seed
from tracker import COUNTERS as TRACKER_COUNTERS
from tracker import colliding_source

SWEEP_CYCLES = 16


def source_identity(rng, port):
    """A sourcePortIdentity: clockIdentity and portNumber."""
    return (rng.getrandbits(64) << 16) | (port + 1)


@dataclass(eq=False)
class Pair:
    """A two-step Sync and its Follow_Up, as the grandmaster side sent them."""

    port: int
    domain: int
    sequence: int
    source: int
    kind: int = SYNC
    udp: bool = False
    vlans: tuple = ()
    sync_cf: int = 0
    follow_cf: int = 0
    mask: int = 0
    frames: dict = field(default_factory=dict)

    def message(self, follow):
        if self.kind == SYNC:
            msg = FOLLOW_UP if follow else SYNC
        else:
            msg = PDELAY_RESP_FOLLOW_UP if follow else PDELAY_RESP
        flags = 0 if follow else TWO_STEP_FLAG
        cf = self.follow_cf if follow else self.sync_cf
        ptp = ptp_message(msg, seq_id=self.sequence, domain=self.domain, flags=flags, cf=cf, src_port_id=self.source)
        udp_port = UDP_GENERAL if follow else UDP_EVENT
        return FrameSpec(ptp=ptp, udp=self.udp, udp_port=udp_port, vlans=list(self.vlans)).build()

    @property
    def sync(self):
        return self.message(False)

    @property
    def follow_up(self):
        return self.message(True)


class TwoStepEnv(TopEnv):
    """Top-level environment whose fabric routes each frame by a mask chosen per pair."""

    def __init__(self, dut, seed_value):
        super().__init__(dut, seed_value)
        self.masks = {}
        self.default_mask = None
        self.sweeps = 0
        self.swept = 0

    async def start(self):
        await super().start()
        self.fabric.route = self.route
        cocotb.start_soon(self._sweep())

    def route(self, port, record, data):
        mask = self.masks.get(data)
        if mask is None:
            mask = self.default_mask(port) if self.default_mask else 1 << (port ^ 1)
        return mask

    def send_pair_part(self, pair, follow, **send):
        """Queue the Sync or the Follow_Up of a pair on its port, routed by the pair's mask."""
        frame = pair.follow_up if follow else pair.sync
        self.masks[frame] = pair.mask
        pair.frames["follow" if follow else "sync"] = frame
        return self.mac_rx.send(pair.port, frame, **send)

    # Follow_Up copies that the engine dropped leave no frame, so a sweep takes them off the transmit queues

    async def _sweep(self):
        while True:
            await ClockCycles(self.dut.clk, SWEEP_CYCLES)
            self.sweeps += 1
            n = self.cycle
            if n is None:
                continue
            sb = self.sb
            for port in range(NUM_PORTS):
                queue = sb.tx[port]
                if not queue or any(self.mac_tx.frame[port:port + 1]):
                    continue
                head = queue[0]
                log = self.mac_tx.sof_log[port]
                last = log[-1][0] + log[-1][3] // 8 if log else 0
                limit = 4 * self.mac_tx.rl + len(head.frame) // 8 + 200
                if n - max(head.sent_cycle, last) < limit or self.link_was_down(port, head.sent_cycle):
                    continue
                expected = sb.egress_expected(port, head, 0)
                if expected.action == engine.DROP:
                    queue.popleft()
                    sb.follow_up_dropped(port, head, expected)
                    self.swept += 1

    def error(self, message):
        if not self.errors:
            tracker = self.sb.two_step.tracker
            entries = sorted(tracker.entries(), key=lambda entry: entry.allocated)
            self.log.info("model at the first error: %d live entries, oldest:", tracker.live)
            for entry in entries[:12]:
                stamped = sum(1 << port for port in range(NUM_PORTS) if entry.slots[port].stamped)
                self.log.info(
                    "  %s matched %d ambiguous %d stamped %#04x done %#04x",
                    entry, entry.matched, entry.ambiguous, stamped, entry.done,
                )
        super().error(message)

    # Tracker registers

    async def set_age_limit(self, limit):
        await self.write(regs.TRK_AGE_LIMIT, limit)
        self.sb.two_step.set_age_limit(limit)

    async def check_tracker(self, uncertain_aged=0):
        """TRK_LIVE and the tracker counters against the model, at a quiet point."""
        model = self.sb.two_step
        model.advance(self.cycle)
        live = await self.read(regs.TRK_LIVE)
        expected_live = model.tracker.live
        possible = len(model.tracker.uncertain(self.cycle))
        if not expected_live - possible <= live & 0x1FF <= expected_live:
            self.error(f"TRK_LIVE reads {live}, expected {expected_live}" + (f" less up to {possible} aging" if possible else ""))
        for name in TRACKER_COUNTERS:
            value = await self.read(regs.global_counter(name))
            expected = model.counts[name]
            if name == "trk_aged" and expected <= value <= expected + possible:
                continue
            if name == "trk_stale" and expected <= value <= expected + model.tracker.maybe_stale:
                continue
            if value != expected:
                self.error(f"counter {name} reads {value}, expected {expected}")
        return live

    def tracker_summary(self):
        model = self.sb.two_step
        counts = ", ".join(f"{name} {model.counts[name]}" for name in TRACKER_COUNTERS)
        checked = {}
        for port in range(NUM_PORTS):
            for key, value in self.sb.checked[port].items():
                checked[key] = checked.get(key, 0) + value
        frames = ", ".join(f"{key} {value}" for key, value in sorted(checked.items()))
        return f"tracker: {counts}; live {model.tracker.live}; frames: {frames}; swept drops {self.swept}"


async def run(dut, body, seed_value, max_cycles):
    """Bring the two-step environment up and run body(env) under a cycle watchdog."""
    env = TwoStepEnv(dut, seed(seed_value))
    env.log.info("seed %d, watchdog %d cycles", seed(seed_value), max_cycles)

    async def whole():
        await env.start()
        await body(env)
        env.log.info(env.tracker_summary())
        env.finish()

    await with_timeout(whole(), max_cycles * CLOCK_PS, "ps")
    return env


def colliding_pair(pair, rng):
    """A pair with the same kind, domain, port and sequenceId, whose source hashes alike."""
    return Pair(pair.port, pair.domain, pair.sequence, colliding_source(pair.source, rng), pair.kind, pair.udp, pair.vlans, mask=pair.mask)

