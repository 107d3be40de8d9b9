"""Egress frames with missing fabric beats, and the clean frames around them."""

import sys
from collections import defaultdict
from pathlib import Path

import cocotb

sys.path.append(str(Path(__file__).resolve().parents[1] / "top"))

import engine  # noqa: E402
import regs  # noqa: E402
from engine import NUM_PORTS  # noqa: E402
from frames import ANNOUNCE, DELAY_RESP, SYNC, FrameSpec, crc, fcs_of, ptp_message, walk  # noqa: E402
from topenv import Scoreboard, TestFailure, run  # noqa: E402
from traffic import DOMAINS, ONE_STEP_SHAPES, one_step, ppm_rate, random_calibration, setup_domains, summary  # noqa: E402

SYNC_SHAPES = [shape for shape in ONE_STEP_SHAPES if shape[0] == SYNC]
UNKNOWN_DOMAIN = 99
INVERT = 0xFFFF_FFFF


def beat_count(frame):
    return -(-len(frame) // 8)


def positions(frame):
    """Gap positions by kind, as the number of fabric beats sent ahead of the gap."""
    count = beat_count(frame)
    last = [count - 2, count - 1]
    info = walk(frame[:-4])
    if not info.ptp:
        middle = count // 2
        return {"early": [1, 2, 3], "middle": [middle - 1, middle, middle + 1], "last": last}
    start = info.ptp_offset + 8
    end = start + 8
    return {
        "before": [beats for beats in range(1, count) if 8 * beats <= start],
        "after": [beats for beats in range(1, count - 2) if 8 * beats >= end],
        "last": last,
    }


def inverted(frame):
    return frame[:-4] + (fcs_of(frame) ^ INVERT).to_bytes(4, "little")


def poisoned(frame, record):
    """A frame marked for correction, poisoned with its correctionField unchanged."""
    body = bytearray(frame[:-4])
    if record.udp:
        offset = walk(bytes(body)).udp_csum_offset
        body[offset : offset + 2] = b"\0\0"
    fcs = fcs_of(frame) ^ crc(frame[:-4]) ^ crc(bytes(body)) ^ INVERT
    return bytes(body) + fcs.to_bytes(4, "little")


class GapScoreboard(Scoreboard):
    """Scoreboard that also knows the frames sent with a fabric gap."""

    def __init__(self, env):
        super().__init__(env)
        self.plan = {}
        self.pending = {}
        self.loose_corrected = [0] * NUM_PORTS
        self.empty_slots = [0] * NUM_PORTS
        self.gap_outcomes = defaultdict(int)
        self.slot_outcomes = defaultdict(int)

    def gap(self, dest, record, data):
        if data not in self.plan:
            return None
        beats, cycles, kind, where = self.plan[data]
        self.pending[(dest, data)] = (beats, cycles, kind, where)
        return beats, cycles

    def empty_slot(self, port, n):
        # The beats missing from the fabric are missing on the MAC too, so only a frame with a gap may have empty slots
        queue = self.tx[port]
        if queue and (port, queue[0].frame) in self.pending:
            self.empty_slots[port] += 1
        else:
            super().empty_slot(port, n)

    def idle(self):
        return super().idle() and not self.pending

    def tx_frame(self, frame):
        port = frame.port
        queue = self.tx[port]
        if not queue or (port, queue[0].frame) not in self.pending:
            super().tx_frame(frame)
            return
        env = self.env
        head = queue.popleft()
        beats, cycles, kind, where = self.pending.pop((port, head.frame))
        empty = self.empty_slots[port]
        self.empty_slots[port] = 0
        data = bytes(frame.data)
        eg_stamp = engine.egress_stamp(frame.slot, frame.subns, env.cfg.ports[port])
        normal = engine.egress(head.frame, head.record, port, eg_stamp)

        # Expected frames, by the correctionField they carry
        if normal.action == engine.PASS:
            choices = {"untouched": inverted(head.frame)}
        elif normal.action == engine.CORRECT:
            choices = {"untouched": poisoned(head.frame, head.record)}
            if where != "before":
                choices["rewritten"] = inverted(normal.frame)
        else:
            raise TestFailure(f"port {port}: a gap was planned in a frame that is poisoned anyway")
        matched = [name for name, expected in choices.items() if data == expected]
        if not matched:
            lines = [f"port {port} slot {frame.slot}: {kind} frame with a gap after {beats} beats ({where}) differs"]
            lines += [f"  {name:9} {expected.hex()}" for name, expected in choices.items()]
            lines += [f"  seen      {data.hex()}", f"  input     {head.frame.hex()}"]
            env.error("\n".join(lines))
            return

        counts = {name: value for name, value in normal.counts.items() if name not in ("tx_corrected", "tx_saturated")}
        counts["tx_fabric_underrun"] = 1
        counts["tx_poisoned"] = 1
        env.count(port, counts)
        # Whether a frame that left with its correctionField rewritten also counts as corrected is left open
        if matched[0] == "rewritten":
            self.loose_corrected[port] += 1
        self.gap_outcomes[(kind, where, matched[0])] += 1
        self.slot_outcomes[(cycles, empty)] += 1
        self.checked[port]["underrun"] += 1
        env.tx_done += 1


async def gap_run(dut, body, seed_value, max_cycles):
    async def with_gaps(env):
        env.sb = GapScoreboard(env)
        env.fabric.gap = env.sb.gap
        await body(env)
        if env.sb.pending:
            env.error(f"{len(env.sb.pending)} frames with a gap never left the engine")
        env.log.info("checked: %s", summary(env))
        for (kind, where, outcome), count in sorted(env.sb.gap_outcomes.items()):
            env.log.info("  %s, gap %s, correctionField %s: %d", kind, where, outcome, count)
        for (cycles, empty), count in sorted(env.sb.slot_outcomes.items()):
            env.log.info("  gap of %d beats, %d empty transmit slots: %d", cycles, empty, count)

    await run(dut, with_gaps, seed_value, max_cycles)


def plan_gap(env, frame, kind, where, cycles=1):
    rng = env.rng
    choices = positions(frame)[where]
    if not choices:
        raise TestFailure(f"no gap position {where} in a {kind} frame of {len(frame)} bytes")
    env.sb.plan[frame] = (rng.choice(choices), cycles, kind, where)
    return frame


async def check_counters(env, ports=range(NUM_PORTS)):
    await env.check_counters(ports=ports, skip=("tx_corrected",))
    for port in ports:
        value = await env.read(regs.counter(port, engine.COUNTERS.index("tx_corrected")))
        low = env.expected_counts[port]["tx_corrected"]
        high = low + env.sb.loose_corrected[port]
        if not low <= value <= high:
            env.error(f"port {port}: counter tx_corrected reads {value}, expected {low} to {high}")


def send_around(env, source, frame, lane=0):
    """The frame between a Sync and a plain frame on each side, all from one source port."""
    rng = env.rng
    for item, item_lane in (
        (one_step(env, source, rng.choice(SYNC_SHAPES), domain=rng.choice(DOMAINS)), rng.choice((0, 4))),
        (env.plain_frame(rng.randint(64, 200)), rng.choice((0, 4))),
        (frame, lane),
        (one_step(env, source, rng.choice(SYNC_SHAPES), domain=rng.choice(DOMAINS)), rng.choice((0, 4))),
        (env.plain_frame(rng.randint(64, 200)), rng.choice((0, 4))),
    ):
        env.mac_rx.send(source, item, lane=item_lane, gap_bytes=rng.randint(0, 20))


def shift_routes(env, shift):
    env.fabric.routes = {port: 1 << ((port + shift) % NUM_PORTS) for port in range(NUM_PORTS)}


async def setup(env):
    rng = env.rng
    await setup_domains(env, [ppm_rate(rng.uniform(-200, 200)) for _ in DOMAINS])
    await random_calibration(env)


def long_sync(env, shape, extra):
    """A one-step Sync whose frame runs extra bytes past its messageLength of 44."""
    rng = env.rng
    _, udp, vlans, options, _ = shape
    cf = rng.randrange(-(1 << 40), 1 << 40)
    ptp = ptp_message(SYNC, seq_id=env.next_sequence(), domain=rng.choice(DOMAINS), cf=cf, length=44, body_len=10 + extra)
    vlan_ids = [rng.randint(1, 4094) for _ in range(vlans)]
    return FrameSpec(ptp=ptp, udp=udp, vlans=vlan_ids, ip_options=options).build()


@cocotb.test()
async def gap_in_one_step_sync(dut):
    """One-step Syncs, short and long, with a gap before, after and past their correctionField, one per port and round."""

    async def body(env):
        rng = env.rng
        await setup(env)
        shift_routes(env, 3)
        wheres = ("before", "after", "last")
        for round_index in range(8):
            for source in range(NUM_PORTS):
                shape = SYNC_SHAPES[(round_index * NUM_PORTS + source) % len(SYNC_SHAPES)]
                where = wheres[(round_index + source) % 3]
                if round_index % 2:
                    frame = long_sync(env, shape, rng.randint(100, 1400))
                    kind = "long Sync"
                else:
                    frame = one_step(env, source, shape, domain=rng.choice(DOMAINS), cf=rng.randrange(-(1 << 40), 1 << 40))
                    kind = "Sync"
                plan_gap(env, frame, kind, where, cycles=1 if rng.random() < 0.7 else rng.randint(2, 4))
                send_around(env, source, frame, lane=shape[4])
            await env.drain()
            await check_counters(env)

    await gap_run(dut, body, 3101, 90_000)


def untouched_frames(env):
    rng = env.rng
    vlans = [rng.randint(1, 4094) for _ in range(rng.randint(0, 2))]

    def ptp(msg, domain):
        return ptp_message(msg, seq_id=env.next_sequence(), domain=domain, cf=rng.randrange(1 << 40))

    return [
        ("Announce", FrameSpec(ptp=ptp(ANNOUNCE, rng.choice(DOMAINS)), vlans=vlans).build()),
        ("Delay_Resp", FrameSpec(ptp=ptp(DELAY_RESP, rng.choice(DOMAINS)), vlans=vlans).build()),
        ("unknown-domain Sync", FrameSpec(ptp=ptp(SYNC, UNKNOWN_DOMAIN), vlans=vlans).build()),
    ]


@cocotb.test()
async def gap_in_untouched_frame(dut):
    """PTP frames that pass untouched leave with the gap as their only change, an inverted FCS."""

    async def body(env):
        rng = env.rng
        await setup(env)
        shift_routes(env, 5)
        wheres = ("before", "after", "last")
        for round_index in range(3):
            for source in range(NUM_PORTS):
                for index, (kind, frame) in enumerate(untouched_frames(env)):
                    where = wheres[(round_index + source + index) % 3]
                    plan_gap(env, frame, kind, where, cycles=rng.randint(1, 3))
                    send_around(env, source, frame, lane=rng.choice((0, 4)))
            await env.drain()
            await check_counters(env)

    await gap_run(dut, body, 3102, 60_000)


@cocotb.test()
async def gap_in_long_frame(dut):
    """Long non-PTP frames with a gap early, in the middle and in their last beats, on every port at once."""

    async def body(env):
        rng = env.rng
        await setup(env)
        shift_routes(env, 1)
        wheres = ("early", "middle", "last")
        for round_index in range(3):
            for source in range(NUM_PORTS):
                frame = env.plain_frame(rng.choice((1518, 1518, rng.randint(300, 1500))))
                where = wheres[(round_index + source) % 3]
                plan_gap(env, frame, "long", where, cycles=rng.randint(1, 4))
                send_around(env, source, frame, lane=rng.choice((0, 4)))
            await env.drain()
            await check_counters(env)

    await gap_run(dut, body, 3103, 80_000)


@cocotb.test()
async def gaps_back_to_back(dut):
    """Frames with gaps in a row on one port, then mixed with clean frames on all ports, all kinds together."""

    async def body(env):
        rng = env.rng
        await setup(env)
        shift_routes(env, 2)
        for where in ("before", "after", "last", "before"):
            shape = rng.choice(SYNC_SHAPES)
            frame = one_step(env, 4, shape, domain=rng.choice(DOMAINS))
            env.mac_rx.send(4, plan_gap(env, frame, "Sync", where), lane=shape[4])
        frame = env.plain_frame(1518)
        env.mac_rx.send(4, plan_gap(env, frame, "long", "last"))
        await env.drain()
        await check_counters(env)

        for _ in range(40):
            source = rng.randrange(NUM_PORTS)
            choice = rng.random()
            if choice < 0.4:
                shape = rng.choice(SYNC_SHAPES)
                frame = one_step(env, source, shape, domain=rng.choice(DOMAINS))
                plan_gap(env, frame, "Sync", rng.choice(("before", "after", "last")))
                lane = shape[4]
            elif choice < 0.7:
                kind, frame = rng.choice(untouched_frames(env))
                plan_gap(env, frame, kind, rng.choice(("before", "after", "last")))
                lane = rng.choice((0, 4))
            else:
                frame = env.plain_frame(rng.randint(100, 1518))
                plan_gap(env, frame, "long", rng.choice(("early", "middle", "last")))
                lane = rng.choice((0, 4))
            send_around(env, source, frame, lane=lane)
        await env.drain()
        await check_counters(env)

    await gap_run(dut, body, 3104, 80_000)
