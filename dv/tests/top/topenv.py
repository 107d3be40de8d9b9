"""Testbench around gi_top_tb: MAC, fabric and APB models with the scoreboard."""

import copy
import functools
import logging
import os
import random
from bisect import bisect_left
from collections import defaultdict, deque
from dataclasses import dataclass, field
from functools import partial
from operator import itemgetter

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, Event, FallingEdge, Lock, ReadOnly, RisingEdge, Timer, with_timeout
from cocotb.utils import get_sim_steps, get_sim_time
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource
from cocotbext.axi import __version__ as axi_version

import cover
from signals import read_bits, read_text
import engine
import pdelay
import regs
from engine import (
    BYTE_TIME,
    COUNTERS,
    CYCLE_TIME,
    NUM_PORTS,
    READY_LATENCY,
    SUBNS_MAX,
    SUBNS_TIME,
    WIRE_GAP_BYTES,
    MASK64,
    cross_time,
    wire_free,
    Cls,
    Config,
    PhcModel,
    frt_stamp,
)
from frames import FOLLOW_UP, PDELAY_RESP_FOLLOW_UP, FrameSpec, crc, fcs_of, fcs_ok, ptp_message, to_beats

CLOCK_PS = 2352
cover.watch()
# handle_valid is judged by the two-step model, which knows the tracker state
RECORD_FIELDS_PTP = tuple(n for n in engine.RECORD_FIELDS if n not in ("handle_valid", "handle_gen", "handle_index"))


UNDERRUN_COUNTERS = {regs.counter(port, "tx_fabric_underrun") for port in range(NUM_PORTS)}


def seed(default: int) -> int:
    return int(os.environ.get("GI_SEED", default))


def resolved(handle):
    """Integer value of a handle, or None when it holds X or Z."""
    return read_bits(handle)[0]


def subns_draw(rng):
    """A function of no arguments that returns rng.randint(0, SUBNS_MAX)."""
    # randint(0, SUBNS_MAX) of a plain Random returns _randbelow(SUBNS_MAX + 1), so a seed keeps its stimulus at a
    # third of the cost. A source that overrides randint is left to it.
    if type(rng).randint is random.Random.randint:
        return partial(rng._randbelow, SUBNS_MAX + 1)
    return partial(rng.randint, 0, SUBNS_MAX)


def bits(text: str, low: int, width: int):
    """Field of a binary string (MSB first), or None when it holds X or Z."""
    end = len(text) - low
    field = text[end - width : end]
    if field.strip("01"):
        return None
    return int(field, 2)


def lanes(value: int, keep: int) -> bytes:
    return bytes((value >> (8 * lane)) & 0xFF for lane in range(8) if keep >> lane & 1)


class TestFailure(AssertionError):
    pass


# MAC receive


@dataclass
class RxFrame:
    port: int
    frame: bytes
    lane: int = 0
    error_beat: int | None = None
    sof_time: int = 0
    tag_cycle: int = 0
    subns: int = 0
    delivery: int = 0
    age: int | None = None
    at_ready: bool = False
    beats: list = field(default_factory=list)
    on_start: object = None


class MacRx:
    """Receive MACs: wire-paced frames, delivered some cycles after their tagged SOF."""

    def __init__(self, env):
        self.env = env
        self.queue = [deque() for _ in range(NUM_PORTS)]
        self.active = [None] * NUM_PORTS
        self.position = [0] * NUM_PORTS
        self.wire_free = [0] * NUM_PORTS
        self.last_delivery = [-1] * NUM_PORTS
        self.bubble = 0.0
        self.delay = (1, 4)
        self.written = {}
        self.sent = 0

    def earliest(self, port):
        """Earliest SOF time that send(sof_time=...) accepts on a port."""
        return max(self.wire_free[port], ((self.env.cycle or 0) + 2) * CYCLE_TIME)

    def send(
        self,
        port,
        frame,
        lane=0,
        gap_bytes=0,
        error_beat=None,
        age=None,
        at_ready=False,
        first_beat=None,
        sof_time=None,
        late=False,
    ):
        """Queue a frame; its SOF crosses when the wire allows, gap_bytes later, or exactly at sof_time.

        With late set, sof_time may lie in the past, as for a frame handed over by a link model once its last
        beat has left the far end, and a start a little before the wire is free is moved to that time.
        """
        env = self.env
        item = RxFrame(port, bytes(frame), lane, error_beat, age=age, at_ready=at_ready)
        item.beats = to_beats(item.frame, lane)
        if at_ready:
            self.queue[port].append(item)
            return item
        if first_beat is not None:
            item.delivery = first_beat
            item.tag_cycle = first_beat - (2 if age is None else age)
            item.subns = env.rng.randint(0, SUBNS_MAX)
            if first_beat <= self.last_delivery[port] or first_beat <= (env.cycle or 0):
                raise TestFailure(f"port {port}: first beat in cycle {first_beat} cannot be scheduled")
            self.last_delivery[port] = first_beat + len(item.beats) - 1
            self.wire_free[port] = item.tag_cycle * CYCLE_TIME + (len(frame) + WIRE_GAP_BYTES) * BYTE_TIME
            self.queue[port].append(item)
            return item
        now = ((env.cycle or 0) + 2) * CYCLE_TIME
        if sof_time is not None and late:
            start = max(sof_time, self.wire_free[port])
        elif sof_time is not None:
            if sof_time < max(self.wire_free[port], now):
                raise TestFailure(f"port {port}: SOF time {sof_time} is taken or past")
            start = sof_time
        else:
            start = max(self.wire_free[port], now) + gap_bytes * BYTE_TIME + env.rng.randrange(SUBNS_TIME * 64)
        self.wire_free[port] = start + (len(frame) + WIRE_GAP_BYTES) * BYTE_TIME
        item.sof_time = start
        item.tag_cycle = start // CYCLE_TIME
        item.subns = int((start - item.tag_cycle * CYCLE_TIME) // SUBNS_TIME)
        low, high = self.delay
        item.delivery = max(item.tag_cycle + env.rng.randint(low, high), self.last_delivery[port] + 1, (env.cycle or 0) + 1)
        if late and item.delivery - item.tag_cycle > 15:
            raise TestFailure(f"port {port}: frame handed to the MAC {item.delivery - item.tag_cycle} cycles after its SOF")
        if age is not None:
            item.delivery = max(item.delivery, item.tag_cycle + age)
            item.tag_cycle = item.delivery - age
            # Frames behind one handed over late start after it on the wire, so that their own tags stay young
            self.wire_free[port] = max(self.wire_free[port], (item.delivery + len(item.beats)) * CYCLE_TIME)
        self.last_delivery[port] = item.delivery + len(item.beats)
        self.queue[port].append(item)
        return item

    def idle(self):
        return not any(self.queue) and not any(self.active)

    def abort(self):
        for port in range(NUM_PORTS):
            if self.active[port] is not None:
                self.env.log.info("port %d: receive frame cut by reset", port)
            self.active[port] = None
            self.queue[port].clear()
            self.wire_free[port] = 0
            self.last_delivery[port] = -1

    def drive(self, n):
        valid = data = keep = last = error = cycles = subns = 0
        for port in range(NUM_PORTS):
            item = self.active[port]
            if item is None and self.queue[port]:
                head = self.queue[port][0]
                if head.at_ready and n is not None:
                    head.tag_cycle = n
                    head.subns = self.env.rng.randint(0, SUBNS_MAX)
                    head.delivery = n
                    head.at_ready = False
                    self.wire_free[port] = n * CYCLE_TIME + (len(head.frame) + WIRE_GAP_BYTES) * BYTE_TIME
                    self.last_delivery[port] = n + len(head.beats)
                if not head.at_ready and n is not None and head.delivery <= n:
                    self.queue[port].popleft()
                    if head.tag_cycle < 0:
                        self.env.log.info("port %d: frame started before the engine was ready, dropped", port)
                    else:
                        item = head
                        self.active[port] = item
                        self.position[port] = 0
                        self.env.sb.rx_started(item, n)
                        self.env.pdelay_received(item, n)
                        if item.on_start is not None:
                            item.on_start(item, n)
                        self.sent += 1
            if item is None:
                continue
            index = self.position[port]
            if 0 < index and self.env.rng.random() < self.bubble:
                continue
            value, lane_keep, is_last = item.beats[index]
            valid |= 1 << port
            data |= value << (64 * port)
            keep |= lane_keep << (8 * port)
            last |= int(is_last) << port
            error |= int(item.error_beat == index) << port
            if index == 0:
                cycles |= (item.tag_cycle & 0xFF) << (8 * port)
                subns |= item.subns << (10 * port)
            self.position[port] = index + 1
            if is_last:
                self.active[port] = None
        dut = self.env.dut
        for name, value in (
            ("mac_rx_tvalid", valid),
            ("mac_rx_tdata", data),
            ("mac_rx_tkeep", keep),
            ("mac_rx_tlast", last),
            ("mac_rx_terror", error),
            ("mac_rx_sof_cycle", cycles),
            ("mac_rx_sof_subns", subns),
        ):
            if self.written.get(name) != value:
                getattr(dut, name).value = value
                self.written[name] = value


# MAC transmit


@dataclass
class TxFrame:
    port: int
    data: bytearray
    slot: int
    subns: int
    cross: int
    slack: int | None = None


class MacTx:
    """Transmit MACs: slot grants with ready latency, wire-rule checks on every SOF."""

    def __init__(self, env):
        self.env = env
        self.rl = READY_LATENCY
        self.enabled = False
        self.grants = [dict() for _ in range(NUM_PORTS)]
        self.bucket = [0] * NUM_PORTS
        self.withhold = 0.0
        self.blocked = 0
        self.withheld = None
        self.frame = [None] * NUM_PORTS
        self.last_cross = [None] * NUM_PORTS
        self.sof_log = [[] for _ in range(NUM_PORTS)]
        self.lockstep = False
        self.history = [dict() for _ in range(NUM_PORTS)]
        self.written = {}
        dut = env.dut
        self.tvalid = dut.mac_tx_tvalid
        self.tdata = dut.mac_tx_tdata
        self.tkeep = dut.mac_tx_tkeep
        self.tlast = dut.mac_tx_tlast

    def abort(self):
        for port in range(NUM_PORTS):
            if self.frame[port] is not None:
                self.env.log.info("port %d: transmit frame cut by reset", port)
            self.frame[port] = None
            self.grants[port].clear()
            self.last_cross[port] = None
            self.history[port].clear()
            self.sof_log[port].clear()

    def drive(self, n):
        ready = 0
        subns = 0
        if n is not None and self.enabled:
            rng = self.env.rng
            draw = rng.random
            draw_subns = subns_draw(rng)
            withhold = self.withhold
            withheld_port = self.withheld
            lockstep = self.lockstep
            bucket = self.bucket
            slot = n + self.rl
            withheld = draw() < withhold
            shared = draw_subns()
            for port in range(NUM_PORTS):
                fill = bucket[port] - CYCLE_TIME
                if fill < 0:
                    fill = 0
                if fill > 2 * 8 * BYTE_TIME:
                    bucket[port] = fill
                    continue
                if self.blocked >> port & 1 or (withheld_port is not None and withheld_port(port, n)):
                    bucket[port] = fill
                    continue
                if lockstep:
                    if withheld:
                        bucket[port] = fill
                        continue
                    offset = shared
                else:
                    if draw() < withhold:
                        bucket[port] = fill
                        continue
                    offset = draw_subns()
                bucket[port] = fill + 8 * BYTE_TIME
                self.grants[port][n] = offset
                self.history[port][slot] = offset
                ready |= 1 << port
                subns |= offset << (10 * port)
        dut = self.env.dut
        if self.written.get("ready") != ready:
            dut.mac_tx_tready.value = ready
            self.written["ready"] = ready
        if self.written.get("subns") != subns:
            dut.mac_tx_slot_subns.value = subns
            self.written["subns"] = subns

    def sample(self, n):
        env = self.env
        valid = resolved(self.tvalid)
        if valid is None:
            env.error(f"cycle {n}: mac_tx_tvalid is unknown")
            return
        if n is None:
            if valid:
                env.error("mac_tx_tvalid high while engine_ready is low")
            return
        data = keep = last = None
        slot = n - self.rl
        for port in range(NUM_PORTS):
            grants = self.grants[port]
            grant = grants.pop(slot, None)
            # Grants are kept in cycle order, so any left from before this slot are at the front
            while grants:
                oldest = next(iter(grants))
                if oldest >= slot:
                    break
                del grants[oldest]
            beat = valid >> port & 1
            current = self.frame[port]
            if not beat:
                if current is not None and grant is not None:
                    env.sb.empty_slot(port, n)
                continue
            if grant is None:
                env.error(f"port {port} cycle {n}: beat in a slot that was not granted")
            if data is None:
                data = read_text(self.tdata)
                keep = read_text(self.tkeep)
                last = read_text(self.tlast)
            beat_keep = bits(keep, 8 * port, 8)
            beat_data = bits(data, 64 * port, 64)
            beat_last = bits(last, port, 1)
            if None in (beat_data, beat_keep, beat_last):
                env.error(f"port {port} cycle {n}: unknown tdata, tkeep or tlast on a transmit beat")
                self.frame[port] = None
                continue
            if beat_keep == 0 or beat_keep & (beat_keep + 1):
                env.error(f"port {port} cycle {n}: keep {beat_keep:#04x} is not contiguous from lane 0")
            if not beat_last and beat_keep != 0xFF:
                env.error(f"port {port} cycle {n}: keep {beat_keep:#04x} on a beat that is not last")
            if current is None:
                offset = grant if grant is not None else 0
                cross = cross_time(n, offset)
                slack = self.check_wire(port, n, cross)
                current = TxFrame(port, bytearray(), n, offset, cross)
                current.slack = slack
                self.frame[port] = current
            current.data += lanes(beat_data, beat_keep)
            if beat_last:
                self.frame[port] = None
                self.last_cross[port] = (current.cross, len(current.data))
                self.sof_log[port].append((current.slot, current.subns, current.slack, len(current.data)))
                if env.pdelay.ports[port].claims(bytes(current.data)):
                    env.pdelay_sent(current)
                else:
                    env.sb.tx_frame(current)
        if n % 4096 == 0:
            for history in self.history:
                for stale in [slot for slot in history if slot < n - 16384]:
                    del history[stale]

    def check_wire(self, port, n, cross):
        """Slack of a SOF against the wire rule, in time units (None for a first frame)."""
        previous = self.last_cross[port]
        if previous is None:
            return None
        earliest = wire_free(*previous)
        if cross < earliest:
            self.env.error(
                f"port {port} slot {n}: SOF crosses {(earliest - cross) / engine.TIME_UNIT_PER_NS:.3f} ns "
                "before the previous frame's gap and preamble end"
            )
        return cross - earliest


# Fabric

# FabricSource and FabricSink replace the _run loops of this cocotbext-axi release and lean on its queue, events
# and reset handling. A different release stops the testbench at import. Its loops must then be compared with the
# copies before AXI_LOOPS_VERSION and the pin in .ci/run are moved to it.
AXI_LOOPS_VERSION = "0.1.28"

if axi_version != AXI_LOOPS_VERSION:
    raise RuntimeError(
        f"cocotbext-axi {axi_version} is installed, but FabricSource and FabricSink copy the _run loops of "
        f"{AXI_LOOPS_VERSION}. Compare them with AxiStreamSource._run and AxiStreamSink._run in cocotbext/axi/axis.py"
        f" of {axi_version}, then set AXI_LOOPS_VERSION in dv/tests/top/topenv.py and the pin in .ci/run."
    )


def level(handle):
    """Integer value of a handle, raising ValueError on X or Z as a Logic would in a test."""
    return int(read_text(handle), 2)


class FabricSource(AxiStreamSource):
    """AXI stream source whose beats are built from byte slices instead of byte by byte."""

    async def _run(self):
        frame = None
        offset = 0
        self.active = False
        bus = self.bus
        lanes = self.byte_lanes
        edge = RisingEdge(self.clock)

        # Only changed values are written. A reset ends this coroutine and writes the bus itself, and the next one
        # starts with nothing known.
        written = {}

        def drive(handle, value):
            if written.get(handle) != value:
                handle.value = value
                written[handle] = value

        while True:
            await edge
            ready = level(bus.tready)
            valid = level(bus.tvalid)
            if valid and not ready:
                continue
            if not frame and not self.queue.empty():
                frame = self.queue.get_nowait()
                self.dequeue_event.set()
                self.queue_occupancy_bytes -= len(frame)
                self.queue_occupancy_frames -= 1
                self.current_frame = frame
                frame.sim_time_start = get_sim_time()
                frame.sim_time_end = None
                frame.normalize()
                self.active = True
                offset = 0
            if frame and not self.pause:
                end = min(offset + lanes, len(frame.tdata))
                keep = 0
                for lane, bit in enumerate(frame.tkeep[offset:end]):
                    keep |= (bit & 1) << lane
                data = int.from_bytes(bytes(frame.tdata[offset:end]), "little")
                user = frame.tuser[end - 1]
                offset = end
                last = offset >= len(frame.tdata)
                if last:
                    frame.sim_time_end = get_sim_time()
                    frame.handle_tx_complete()
                    frame = None
                    self.current_frame = None
                drive(bus.tdata, data)
                drive(bus.tvalid, 1)
                drive(bus.tlast, int(last))
                drive(bus.tkeep, keep)
                drive(bus.tuser, user)
            else:
                drive(bus.tvalid, 0)
                drive(bus.tlast, 0)
                self.active = bool(frame)
                if not frame and self.queue.empty():
                    self.idle_event.set()
                    self.active_event.clear()
                    await self.active_event.wait()


class FabricSink(AxiStreamSink):
    """AXI stream sink that reads each beat once, as integers."""

    async def _run(self):
        frame = None
        self.active = False
        bus = self.bus
        lanes = self.byte_lanes
        edge = RisingEdge(self.clock)
        wake = self.wake_event.wait()
        driven = None
        while True:
            pause_sample = bool(self.pause)
            await edge
            ready = level(bus.tready)
            valid = level(bus.tvalid)
            if ready and valid:
                if not frame:
                    frame = AxiStreamFrame(bytearray(), [], [], [], [])
                    frame.sim_time_start = get_sim_time()
                    self.active = True
                keep = level(bus.tkeep)
                frame.tdata.extend(level(bus.tdata).to_bytes(lanes, "little"))
                frame.tkeep.extend(keep >> lane & 1 for lane in range(lanes))
                frame.tuser.extend([level(bus.tuser)] * lanes)
                if level(bus.tlast):
                    frame.sim_time_end = get_sim_time()
                    self.queue_occupancy_bytes += len(frame)
                    self.queue_occupancy_frames += 1
                    self.queue.put_nowait(frame)
                    self.active_event.set()
                    frame = None
            else:
                self.active = bool(frame)
            paused = self.full() or pause_sample
            if driven is not paused:
                bus.tready.value = not paused
                driven = paused
            if (not valid or paused) and pause_sample == bool(self.pause):
                self.wake_event.clear()
                await wake


@dataclass
class Queued:
    ready: int
    frame: bytes
    record: engine.Record | None
    meta: int | None
    generation: int
    gap: tuple | None = None


class Fabric:
    """Switch fabric: takes every ingress frame, echoes its record as egress metadata."""

    def __init__(self, env):
        self.env = env
        dut = env.dut
        self.sinks = []
        self.sources = []
        for port in range(NUM_PORTS):
            sink = FabricSink(
                AxiStreamBus.from_prefix(dut, f"fab_rx{port}"), dut.clk, dut.engine_ready, reset_active_level=False
            )
            source = FabricSource(
                AxiStreamBus.from_prefix(dut, f"fab_tx{port}"), dut.clk, dut.rst_n, reset_active_level=False
            )
            sink.log.setLevel(logging.WARNING)
            source.log.setLevel(logging.WARNING)
            self.sinks.append(sink)
            self.sources.append(source)
        self.queues = [deque() for _ in range(NUM_PORTS)]
        self.wake = [Event() for _ in range(NUM_PORTS)]
        self.last_ready = [0] * NUM_PORTS
        self.queue_delay = (0, 0)
        self.routes = {port: 1 << (port ^ 1) for port in range(NUM_PORTS)}
        self.route = None
        # gap(dest, record, data) gives (beats, cycles) to leave a hole in that frame after its first beats, or None
        self.gap = None
        self.retag = 0.0
        self.hold_egress = False
        self.corrupt_fcs = 0.0
        self.generation = 0
        self.in_flight = 0
        self.received = 0

    def start(self):
        for port in range(NUM_PORTS):
            cocotb.start_soon(self._ingress(port))
            cocotb.start_soon(self._egress(port))

    def backpressure(self, probability, burst=1, ports=range(NUM_PORTS)):
        rng = random.Random(self.env.rng.random())

        def pattern():
            while True:
                paused = rng.random() < probability
                for _ in range(burst if paused else 1):
                    yield paused

        for port in ports:
            self.sinks[port].set_pause_generator(pattern())

    def hold(self, port, paused):
        sink = self.sinks[port]
        sink.clear_pause_generator()
        sink.pause = paused

    def reset(self):
        self.generation += 1
        for port in range(NUM_PORTS):
            self.queues[port].clear()
            self.sources[port].clear()
            self.last_ready[port] = 0
        self.in_flight = 0

    def idle(self):
        return (
            self.in_flight == 0
            and not any(self.queues)
            and all(source.idle() for source in self.sources)
            and all(sink.empty() for sink in self.sinks)
        )

    async def _ingress(self, port):
        sink = self.sinks[port]
        while True:
            frame = await sink.recv()
            generation = self.generation
            data = bytes(frame.tdata)
            raw = frame.tuser[-1] if isinstance(frame.tuser, list) else frame.tuser
            self.received += 1
            record = self.env.sb.fabric_received(port, data, raw)
            if record is None or record.action == engine.DISCARD:
                continue
            mask = self.route(port, record, data) if self.route else self.routes.get(port, 0)
            record.dest_mask = mask
            for dest in range(NUM_PORTS):
                if mask >> dest & 1:
                    self.push(dest, data, record, (raw << NUM_PORTS) | mask, generation)

    def push(self, dest, data, record, meta, generation=None):
        """Queue a frame toward an egress port; meta None sends it without metadata."""
        env = self.env
        if generation is None:
            generation = self.generation
        if generation != self.generation:
            return
        now = env.cycle if env.cycle is not None else 0
        low, high = self.queue_delay
        ready = max(self.last_ready[dest], now + env.rng.randint(low, high))
        self.last_ready[dest] = ready
        if record is not None and record.cls == Cls.PTP and env.rng.random() < self.retag:
            data = retagged(data, env.rng)
        if env.rng.random() < self.corrupt_fcs:
            data = data[:-1] + bytes([data[-1] ^ 0x81])
        gap = self.gap(dest, record, data) if self.gap else None
        self.queues[dest].append(Queued(ready, data, record, meta, generation, gap))
        self.in_flight += 1
        self.wake[dest].set()

    async def _egress(self, port):
        source = self.sources[port]
        queue = self.queues[port]
        edge = RisingEdge(self.env.dut.clk)
        while True:
            if not queue:
                self.wake[port].clear()
                await self.wake[port].wait()
                continue
            item = queue[0]
            env = self.env
            if env.cycle is None or env.cycle < item.ready or self.hold_egress:
                await edge
                continue
            # A frame with a gap goes to an idle source, so that its first beat is the next one on the bus
            if item.gap is not None and not source.idle():
                await edge
                continue
            queue.popleft()
            self.in_flight -= 1
            if item.generation != self.generation:
                continue
            self.env.sb.fabric_sent(port, item.frame, item.record)
            meta = 0 if item.meta is None else (1 << engine.META_BITS) | item.meta
            first = min(8, len(item.frame))
            tuser = [meta] * first + [0] * (len(item.frame) - first)
            source.send_nowait(AxiStreamFrame(item.frame, tuser=tuser))
            if item.gap is not None:
                cocotb.start_soon(self._hold(port, *item.gap))

    async def _hold(self, port, beats, cycles):
        """After the first beats of the frame just queued, leave tvalid low for cycles cycles in which tready is high."""
        source = self.sources[port]
        bus = source.bus
        clock = self.env.dut.clk
        generation = self.generation
        while beats and generation == self.generation:
            await FallingEdge(clock)
            await ReadOnly()
            if resolved(bus.tvalid) and resolved(bus.tready):
                beats -= 1
        # The source reads pause only when it is about to present a new beat
        source.pause = True
        while cycles and generation == self.generation:
            await FallingEdge(clock)
            await ReadOnly()
            if resolved(bus.tready) and not resolved(bus.tvalid):
                cycles -= 1
        source.pause = False

    def send_raw(self, port, data, meta):
        """Present beats straight to the source, outside the scoreboard."""
        first = min(8, len(data))
        tuser = [meta] * first + [0] * (len(data) - first)
        self.sources[port].send_nowait(AxiStreamFrame(data, tuser=tuser))


def retagged(frame: bytes, rng) -> bytes:
    """Add or remove one VLAN tag, as a fabric may, and refresh the FCS if it was good."""
    body = bytearray(frame[:-4])
    good = fcs_ok(frame)
    ethertype = (body[12] << 8) | body[13]
    if ethertype in (0x8100, 0x88A8):
        del body[12:16]
    else:
        body[12:12] = bytes([0x81, 0x00, 0x00, rng.randint(1, 255)])
    if len(body) < 60:
        body += bytes(60 - len(body))
    fcs = crc(bytes(body)) if good else fcs_of(frame)
    return bytes(body) + fcs.to_bytes(4, "little")


# APB


class Apb:
    def __init__(self, env):
        self.env = env
        self.lock = Lock()
        self.accesses = 0
        self.missing_wait = []
        self.late = []
        dut = env.dut
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot"):
            getattr(dut, name).value = 0

    async def access(self, address, write=False, data=0, strb=0xF, limit=64, at=None):
        """One APB4 transfer, optionally with its access cycle at; returns (read data, slverr, access cycle)."""
        dut = self.env.dut
        async with self.lock:
            await FallingEdge(dut.clk)
            if at is not None:
                await self._wait_for(at - 1)
            result = await self._transfer(address, write, data, strb, limit)
            await FallingEdge(dut.clk)
            dut.psel.value = 0
            dut.penable.value = 0
        self.cover(address, write, result)
        return result

    def cover(self, address, write, result):
        if write or result[1]:
            return
        if address == regs.INT_STATUS:
            cover.interrupts(result[0])
        elif result[0] and address in UNDERRUN_COUNTERS:
            cover.hit("egress/fabric_underrun")

    async def burst(self, transfers, limit=64):
        """Transfers (address, write, data, strb) back to back, each setup phase in the cycle after the last completed."""
        dut = self.env.dut
        results = []
        async with self.lock:
            await FallingEdge(dut.clk)
            for index, (address, write, data, strb) in enumerate(transfers):
                if index:
                    await FallingEdge(dut.clk)
                results.append(await self._transfer(address, write, data, strb, limit))
            await FallingEdge(dut.clk)
            dut.psel.value = 0
            dut.penable.value = 0
        for (address, write, _, _), result in zip(transfers, results):
            self.cover(address, write, result)
        return results

    async def _wait_for(self, cycle):
        dut = self.env.dut
        await Timer(1, "ps")
        while self.env.cycle is None or self.env.cycle < cycle:
            await FallingEdge(dut.clk)
            await Timer(1, "ps")
        if self.env.cycle != cycle:
            raise TestFailure(f"APB access for cycle {cycle + 1} asked for too late (now {self.env.cycle})")

    async def _transfer(self, address, write, data, strb, limit):
        """Setup phase from the current falling edge, then the access phase until pready."""
        env = self.env
        dut = env.dut
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = int(write)
        dut.paddr.value = address
        dut.pwdata.value = data & 0xFFFF_FFFF
        dut.pstrb.value = strb if write else 0
        dut.pprot.value = env.rng.randrange(8)
        await FallingEdge(dut.clk)
        dut.penable.value = 1

        # The access cycle is the first cycle of the access phase in which the engine is ready, so that an access
        # held over a reset counts from cycle 0.
        access = None
        for _ in range(limit):
            await ReadOnly()
            ready = resolved(dut.pready)
            cycle = env.cycle
            if ready is None:
                raise TestFailure(f"APB access to {address:#05x}: pready unknown in cycle {cycle}")
            if cycle is not None and access is None:
                access = cycle
                if ready:
                    self.missing_wait.append((address, cycle))
                    break
            elif access is not None:
                if ready:
                    break
                self.late.append((address, access, cycle))
            await FallingEdge(dut.clk)
        else:
            raise TestFailure(f"APB access to {address:#05x} not completed in {limit} cycles")
        rdata = resolved(dut.prdata)
        slverr = resolved(dut.pslverr)
        self.accesses += 1
        if rdata is None or slverr is None:
            raise TestFailure(f"APB access to {address:#05x}: unknown prdata or pslverr")
        return rdata, slverr, access

    def check(self):
        """Report accesses that completed without, or later than, the one wait state."""
        env = self.env
        if self.missing_wait:
            address, cycle = self.missing_wait[0]
            env.error(
                f"{len(self.missing_wait)} of {self.accesses} APB accesses completed without the wait state, "
                f"first to {address:#05x} with pready high in its access cycle {cycle}"
            )
        if self.late:
            address, access, cycle = self.late[0]
            env.error(
                f"{len(self.late)} APB wait cycles beyond the one wait state, first to {address:#05x} "
                f"with pready low in cycle {cycle} after access cycle {access}"
            )
        self.missing_wait.clear()
        self.late.clear()


# Scoreboard


@dataclass
class Expected:
    item: RxFrame
    result: engine.Ingress
    first_cycle: int
    cfg_version: int


@dataclass
class Outgoing:
    frame: bytes
    record: engine.Record | None
    sent_cycle: int
    handover: int | None = None


class Scoreboard:
    def __init__(self, env):
        self.env = env
        self.rx = [deque() for _ in range(NUM_PORTS)]
        self.tx = [deque() for _ in range(NUM_PORTS)]
        self.allow_overflow = set()
        self.outcomes = [[] for _ in range(NUM_PORTS)]
        self.overflow_cut = [0] * NUM_PORTS
        self.overflow_dropped = [0] * NUM_PORTS
        self.discarded = [0] * NUM_PORTS
        self.forwarded = 0
        self.checked = [defaultdict(int) for _ in range(NUM_PORTS)]
        self.corrections = []
        self.two_step = engine.TwoStep()
        self.last_sent = [None] * NUM_PORTS
        self.link_cover = [defaultdict(int) for _ in range(NUM_PORTS)]

    def flush(self):
        for port in range(NUM_PORTS):
            self.rx[port].clear()
            self.tx[port].clear()
            self.last_sent[port] = None
        self.two_step.reset()

    def idle(self):
        return not any(self.rx) and not any(self.tx)

    def rx_started(self, item: RxFrame, n: int):
        env = self.env
        age = n - item.tag_cycle
        result = engine.ingress(item.frame, item.port, item.error_beat is not None, age, item.tag_cycle, item.subns, env.cfg)
        item.age = age
        self.rx[item.port].append(Expected(item, result, n, env.cfg_version))

    def judge_record(self, port, head, record):
        """The expected ingress result that the record is checked against, with its errors reported."""
        env = self.env
        expected = head.result
        problems = self.record_problems(record, expected.record)
        if problems and head.cfg_version != env.cfg_version:
            # A register written while the frame came in may give it the old or the new value
            item = head.item
            later = engine.ingress(item.frame, port, item.error_beat is not None, item.age, item.tag_cycle, item.subns, env.cfg)
            if not self.record_problems(record, later.record):
                expected, problems = later, []
        if problems:
            env.error(f"port {port}: ingress record differs: " + "; ".join(problems))
        return expected

    def ingress_checked(self, port, head, expected):
        """Hook for a frame that reached the fabric whole."""

    def ingress_cut(self, port):
        """Hook for a frame that reached the fabric cut by overflow."""

    def fabric_received(self, port, data, raw):
        env = self.env
        record = engine.unpack_record(raw)
        queue = self.rx[port]
        while queue:
            head = queue[0]
            if data == head.item.frame and record.cls != Cls.OVERFLOW:
                queue.popleft()
                self.outcomes[port].append(("whole", len(data)))
                expected = self.judge_record(port, head, record)
                env.count(port, engine.ingress_counters(expected.cls, expected.stamp_missing))
                self.forwarded += 1
                self.checked[port][Cls(expected.cls).name] += 1
                self.cover_ingress(port, data, expected)
                self.ingress_checked(port, head, expected)
                self.two_step_ingress(port, head, expected, record)
                return record
            if port in self.allow_overflow and record.cls == Cls.OVERFLOW and head.item.frame.startswith(data):
                queue.popleft()
                self.outcomes[port].append(("cut", len(data)))
                self.overflow_cut[port] += 1
                cover.ingress_class(Cls.OVERFLOW, port)
                cover.hit("ingress/overflow_cut")
                env.count(port, {"rx_overflow": 1})
                self.ingress_cut(port)
                if record.port != port:
                    env.error(f"port {port}: overflow record names port {record.port}")
                return record
            if port in self.allow_overflow:
                queue.popleft()
                self.outcomes[port].append(("dropped", 0))
                self.overflow_dropped[port] += 1
                cover.hit("ingress/overflow_dropped")
                env.count(port, {"rx_overflow": 1})
                continue
            env.error(
                f"port {port}: fabric frame of {len(data)} bytes (class {record.cls}) is not the next "
                f"received frame ({len(head.item.frame)} bytes)\n  seen     {data.hex()}\n  expected {head.item.frame.hex()}"
            )
            queue.popleft()
            return None
        env.error(f"port {port}: unexpected fabric frame {data.hex()}")
        return None

    def cover_ingress(self, port, data, expected):
        cover.ingress_class(expected.cls, port)
        record = expected.record
        if expected.cls == Cls.PTP:
            cover.frame(data, record.msg_type, record.udp, record.two_step, self.env.cfg.ports[port].p2p)

    def two_step_ingress(self, port, head, expected, record):
        """Tracker answer in the record of a whole frame."""
        env = self.env
        problems = self.two_step.ingress(port, head.item.frame, expected.cls, record, env.cfg, head.first_cycle, env.cycle or 0)
        for problem in problems:
            env.error(f"port {port}: ingress record: {problem}")

    def egress_expected(self, port, head, eg_stamp):
        """Expected MAC frame of a fabric frame, with the slot its Follow_Up copy would read now."""
        slot = self.two_step.slot(port, head.record)
        return engine.egress(head.frame, head.record, port, eg_stamp, slot, self.env.cycle)

    def follow_up_dropped(self, port, head, expected):
        cover.hit("egress/follow_up_dropped")
        self.env.count(port, expected.counts)
        self.checked[port][expected.action] += 1
        self.two_step.launched(port, head.record, expected, self.env.cycle or 0, head.handover)

    def empty_slot(self, port, n):
        self.env.error(f"port {port} cycle {n}: granted slot inside a frame left empty")

    def record_problems(self, seen, expected):
        return engine.record_diff(seen, expected, engine.specified_fields(expected, RECORD_FIELDS_PTP))

    def fabric_sent(self, port, data, record):
        env = self.env
        entry = getattr(record, "tracked", None)
        if entry is not None and record.msg_type in engine.FOLLOW_TYPES and entry.live and not entry.slots[port].stamped:
            cover.hit("egress/follow_up_before_residence")
        self.tx[port].append(Outgoing(data, record, env.cycle or 0))

    def tx_frame(self, frame: TxFrame):
        env = self.env
        port = frame.port
        queue = self.tx[port]
        data = bytes(frame.data)
        eg_stamp = engine.egress_stamp(frame.slot, frame.subns, env.cfg.ports[port])
        while queue:
            head = queue.popleft()
            expected = self.egress_expected(port, head, eg_stamp)
            if expected.action != engine.DROP and data == expected.frame and not self.twin_behind(port, head, frame):
                break
            if self.may_discard(port, head, previous=-2, quiet=expected.action == engine.DROP):
                self.link_discard(port, head)
                continue
            if expected.action == engine.DROP:
                self.follow_up_dropped(port, head, expected)
                continue
            env.error(describe_mismatch(port, frame, data, expected, head))
            return
        else:
            env.error(f"port {port}: unexpected frame on the MAC {data.hex()}")
            return
        self.link_sent(port, head, frame)
        self.cover_egress(head, expected)
        env.count(port, expected.counts)
        self.checked[port][expected.action] += 1
        self.two_step.launched(port, head.record, expected, env.cycle or 0, head.handover)
        if expected.action != engine.POISON and fcs_ok(head.frame) and not fcs_ok(data):
            env.error(f"port {port}: frame fails the FCS check")
        if expected.action in (engine.CORRECT,):
            self.corrections.append((port, frame.slot, expected.residence, expected.value, expected.exact))
        self.env.tx_done += 1

    def cover_egress(self, head, expected):
        record = head.record
        if expected.action == engine.POISON:
            cover.hit("egress/poisoned")
            cover.poison(record.stamp_valid, expected.residence, record.rr)
        elif expected.action == engine.CORRECT:
            cover.hit("egress/follow_up_corrected" if record.msg_type in engine.FOLLOW_TYPES else "egress/corrected")
            if "tx_saturated" in expected.counts:
                cover.hit("egress/saturated_high" if expected.value > 0 else "egress/saturated_low")

    # Link-down outcome

    def link_discard(self, port, head):
        cover.hit("egress/link_discard")
        self.discarded[port] += 1
        self.env.count(port, {"tx_link_down_discard": 1})
        self.two_step.discarded(port, head.record, self.env.cycle or 0, head.handover)
        self.last_sent[port] = None

    def waits_for_residence(self, head):
        record = head.record
        return record is not None and record.handle_valid and record.msg_type in (FOLLOW_UP, PDELAY_RESP_FOLLOW_UP)

    def link_views(self, port, handover, last):
        """Synchronized link_up seen by a frame from its handover to the grant of cycle last."""
        env = self.env
        views = {env.link_seen(port, handover, 0)}
        for cycle in range(handover + 1, last + 1):
            views.add(env.link_seen(port, cycle, 1))
        return views

    def start_bounds(self, port, handover, log_end=None, limit=4096, after=None):
        """Grant cycles (first, last) of the slot that a frame handed over in cycle handover would start in.

        The frame may take a slot granted from the cycle after its handover: the first granted slot that keeps the
        wire rule after the frames that started ahead of it, or a later one by up to 1 ns of rounding. after is the
        slot of a frame that started ahead of it, which bounds the start too. None when no such slot has been granted
        yet.
        """
        env = self.env
        mac = env.mac_tx
        rl = mac.rl
        log = mac.sof_log[port] if log_end is None else mac.sof_log[port][:log_end]
        history = mac.history[port]
        known = (env.cycle or 0) + rl
        begin = handover + 1 + rl if after is None else max(handover + 1 + rl, after + 1)
        first = None
        busy = {}
        for slot in range(begin, min(begin + limit, known + 1)):
            offset = history.get(slot)
            if offset is None:
                continue
            index = bisect_left(log, slot, key=itemgetter(0))
            start = cross_time(slot, offset)
            if index:
                ahead, subns, _, length = log[index - 1]
                if index not in busy:
                    busy[index] = self.last_beat(port, ahead, length)
                if slot <= busy[index]:
                    continue
                end = wire_free(cross_time(ahead, subns), length)
            else:
                return slot - rl, slot - rl
            if first is None and start >= end:
                first = slot - rl
            if start >= end + engine.TIME_UNIT_PER_NS:
                return first, slot - rl
        return None

    def last_beat(self, port, slot, length):
        """Slot of the last beat of a frame that started in slot, with a beat in every granted slot."""
        history = self.env.mac_tx.history[port]
        beats = (length + 7) // 8
        for cycle in range(slot, slot + 64 * beats):
            if cycle in history:
                beats -= 1
                if not beats:
                    return cycle
        return slot + (length + 7) // 8 - 1

    def risen_while_waiting(self, port, head, grant):
        """A Follow_Up copy handed over while the link was down may leave if it still waited for its residence.

        It can have waited in cycle k + 1 of the rise in cycle k only if its Sync copy was stamped on the port and
        the copy itself started in a slot granted from k + 2 on.
        """
        env = self.env
        if not self.waits_for_residence(head) or self.two_step.slot(port, head.record) is None:
            return False
        rise = next((cycle for cycle, up in env.link_edges[port] if up and cycle >= head.handover), None)
        if rise is None or grant < rise + 2:
            return False
        return False not in {env.link_seen(port, cycle, 1) for cycle in range(rise + 2, grant + 1)}

    def twin_behind(self, port, head, frame):
        """A repeated frame: the one behind has the same bytes, and the link rule sends only that one in this slot."""
        queue = self.tx[port]
        if not queue or queue[0].frame != head.frame or head.handover is None:
            return False
        grant = frame.slot - self.env.mac_tx.rl
        return False in self.link_views(port, head.handover, grant) and not self.risen_while_waiting(port, head, grant)

    def link_sent(self, port, head, frame):
        """A fabric frame left whole; the link must not have been seen down from its handover to its grant."""
        env = self.env
        grant = frame.slot - env.mac_tx.rl
        if head.handover is None:
            views = {env.link_seen(port, grant, 1)}
        else:
            views = self.link_views(port, head.handover, grant)
        if False in views and not (head.handover is not None and self.risen_while_waiting(port, head, grant)):
            env.error(
                f"port {port}: frame handed over in cycle {head.handover} with its slot granted in cycle {grant} "
                f"was sent, expected a discard (link_up edges {env.link_edges[port][-4:]})"
            )
        self.cover_link(port, head.handover, grant, "sent")
        end = frame.slot + (len(frame.data) + 7) // 8
        if any(not up and frame.slot < cycle < end for cycle, up in env.link_edges[port]):
            cover.hit("egress/link_down_mid_frame")
        self.start_judged(port, head, frame)
        self.last_sent[port] = (grant, env.cycle or 0, frame.cross, len(frame.data), frame.slot)

    def start_judged(self, port, head, frame):
        """A fabric frame starts in the first granted slot from its handover on that keeps the wire rule, or the next.

        A frame without metadata has no handover by the rule, and a Follow_Up copy with a handle may wait for its
        residence. A generated frame that started ahead of the frame may have taken its place, so the search begins
        behind it.
        """
        env = self.env
        if head.handover is None or head.record is None or self.waits_for_residence(head):
            return
        rl = env.mac_tx.rl
        grant = frame.slot - rl
        log = env.mac_tx.sof_log[port]
        ahead = bisect_left(log, frame.slot, key=itemgetter(0))
        after = log[ahead - 1][0] if ahead else None
        bounds = self.start_bounds(port, head.handover, ahead, after=after)
        if bounds is None or not bounds[0] <= grant <= bounds[1]:
            env.error(
                f"port {port}: frame handed over in cycle {head.handover} started in the slot granted in cycle "
                f"{grant}, expected the slot granted in cycles {bounds} (frame ahead in slot {after}, RL {rl})"
            )
            return
        self.link_cover[port][("start", grant - bounds[0], "sent")] += 1

    def generated_sent(self, frame):
        """A frame the engine generated left; it was taken before the cycle that granted its first slot."""
        env = self.env
        port = frame.port
        grant = frame.slot - env.mac_tx.rl
        if env.link_seen(port, grant, 1) is False:
            env.error(
                f"port {port}: generated frame started in the slot granted in cycle {grant} while the link was down "
                f"(link_up edges {env.link_edges[port][-4:]})"
            )
        self.cover_link(port, None, grant, "generated")

    def may_discard(self, port, head, previous=-1, quiet=False):
        """Whether the link allows a discard of this frame, with the error raised where it forbids one.

        previous is the index in the SOF log of the last frame that started ahead of this one.
        """
        env = self.env
        if head.handover is None:
            return env.link_was_down(port, head.sent_cycle)
        if env.link_seen(port, head.handover, 0) is False:
            self.cover_link(port, head.handover, None, "discarded")
            return True
        log = env.mac_tx.sof_log[port]
        bounds = self.start_bounds(port, head.handover, len(log) + previous + 1)
        last = bounds[1] if bounds is not None else env.cycle or 0
        if self.waits_for_residence(head):
            # A Follow_Up copy with a handle reads its slot and is updated before it can start, and the ports show
            # neither, so it may have been due to start as late as the frame that started behind it
            behind = log[previous + 1][0] - env.mac_tx.rl if previous == -2 and log else env.cycle or 0
            last = max(last, behind)
        if self.link_views(port, head.handover, last) == {True}:
            if not quiet:
                env.error(
                    f"port {port}: frame handed over in cycle {head.handover} was discarded, expected it sent "
                    f"(start granted in cycles {bounds}, link_up edges {env.link_edges[port][-4:]})"
                )
            return False
        exact = bounds is not None and bounds[0] == bounds[1]
        self.cover_link(port, head.handover, bounds[1] if exact else None, "discarded")
        return True

    def cover_link(self, port, handover, grant, outcome):
        """Position of a frame against the link_up edges near it, for the tests' coverage."""
        for cycle, up in self.env.link_edges[port]:
            base = handover if up else grant
            if base is not None and abs(base - cycle) <= 4:
                self.link_cover[port][("rise" if up else "fall", base - cycle, outcome)] += 1

    def finish_discards(self):
        for port in range(NUM_PORTS):
            while self.tx[port] and self.may_discard(
                port, self.tx[port][0], quiet=self.egress_expected(port, self.tx[port][0], 0).action == engine.DROP
            ):
                self.link_discard(port, self.tx[port].popleft())
            while self.tx[port] and self.egress_expected(port, self.tx[port][0], 0).action == engine.DROP:
                head = self.tx[port].popleft()
                self.follow_up_dropped(port, head, self.egress_expected(port, head, 0))
            if port in self.allow_overflow:
                while self.rx[port]:
                    self.rx[port].popleft()
                    self.outcomes[port].append(("dropped", 0))
                    self.overflow_dropped[port] += 1
                    cover.hit("ingress/overflow_dropped")
                    self.env.count(port, {"rx_overflow": 1})


def describe_mismatch(port, frame, data, expected, head):
    lines = [f"port {port} slot {frame.slot} offset {frame.subns}: frame differs from the model ({expected.action})"]
    if len(data) != len(expected.frame):
        lines.append(f"  length {len(data)}, expected {len(expected.frame)}")
    diffs = [i for i in range(min(len(data), len(expected.frame))) if data[i] != expected.frame[i]]
    if diffs:
        lines.append(f"  bytes differ at {diffs[:16]}")
    if expected.action in (engine.CORRECT, engine.POISON):
        lines.append(f"  residence {expected.residence}, expected correctionField {expected.value:#x}")
    lines.append(f"  seen     {data.hex()}")
    lines.append(f"  expected {expected.frame.hex()}")
    lines.append(f"  input    {head.frame.hex()}")
    return "\n".join(lines)


# Environment


class TopEnv:
    def __init__(self, dut, seed_value: int):
        self.dut = dut
        self.log = logging.getLogger("cocotb.topenv")
        self.rng = random.Random(seed_value)
        self.cfg = Config()
        self.cfg_version = 0
        self.phc = PhcModel()
        self.cycle = None
        self.ticks = 0
        self.errors = []
        self.expected_counts = [defaultdict(int) for _ in range(NUM_PORTS)]
        self.mac_rx = MacRx(self)
        self.mac_tx = MacTx(self)
        self.sb = Scoreboard(self)
        self.fabric = None
        self.apb = Apb(self)
        self.link = (1 << NUM_PORTS) - 1
        self.link_history = [[] for _ in range(NUM_PORTS)]
        self.link_start = self.link
        self.link_edges = [[] for _ in range(NUM_PORTS)]
        self.link_plan = defaultdict(list)
        self.fall_time = 0
        self.first_beat = [True] * NUM_PORTS
        self.handovers = [[] for _ in range(NUM_PORTS)]
        self.captures = 0
        self.pps_rises = []
        self.irq_trace = {}
        self.pps_high = {}
        self.pps_level = False
        self.watch_irq = False
        self.reset_release = None
        self.sequence = 0
        self.tx_done = 0
        self.step_sec = 0
        self.step_ns = 0
        self.slew_word = 0
        self.reset_count = 0
        self.pdelay = pdelay.PeerDelay(NUM_PORTS, READY_LATENCY, self.error)
        self.pdelay.link_low = self.link_low
        self.latency_history = [{"rx": [(-1, 0)], "tx": [(-1, 0)]} for _ in range(NUM_PORTS)]
        self.generated_listeners = []
        self.cycle_count = dut.cycle_count
        self.pps_out = dut.pps_out

    @functools.cached_property
    def fab_tx(self):
        """Fabric egress buses, found on first use, because the two-engine testbench has none."""
        return [AxiStreamBus.from_prefix(self.dut, f"fab_tx{port}") for port in range(NUM_PORTS)]

    # Bring-up

    async def enter_reset(self):
        """Reset from time 0 with the MAC side and the pins idle."""
        dut = self.dut

        # clk and rst_n are written before the simulator's first evaluation, because a random start value of clk
        # can otherwise give a rising edge at time 0. rst_n then falls before the first clock edge.
        dut.clk.value = Immediate(0)
        dut.rst_n.value = Immediate(1)
        await Timer(1, "ps")
        dut.rst_n.value = 0
        for name in (
            "mac_rx_tvalid",
            "mac_rx_tdata",
            "mac_rx_tkeep",
            "mac_rx_tlast",
            "mac_rx_terror",
            "mac_rx_sof_cycle",
            "mac_rx_sof_subns",
            "mac_tx_tready",
            "mac_tx_slot_subns",
            "capture_in",
        ):
            getattr(dut, name).value = 0
        dut.link_up.value = self.link

    async def start(self):
        dut = self.dut
        await self.enter_reset()
        for port in range(NUM_PORTS):
            getattr(dut, f"fab_tx{port}_tvalid").value = 0
            getattr(dut, f"fab_rx{port}_tready").value = 0
        await Timer(CLOCK_PS // 2, "ps")
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps", impl="gpi").start(start_high=False))
        await ClockCycles(dut.clk, 3)
        self.fabric = Fabric(self)
        self.fabric.start()
        cocotb.start_soon(self._run())
        await ClockCycles(dut.clk, 3)
        await self.release_reset()
        await self.read_params()

    async def release_reset(self, limit=32):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.reset_release = self.ticks
        for _ in range(limit):
            await FallingEdge(dut.clk)
            if self.cycle is not None:
                return
        raise TestFailure(f"engine_ready did not rise within {limit} cycles of reset release")

    async def assert_reset(self, cycles=4):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, cycles)

    async def read_params(self):
        value, slverr, _ = await self.apb.access(regs.PARAMS)
        rl = value >> 16 & 0xFF
        if slverr or value != engine.PARAMS_RESET:
            self.error(f"PARAMS reads {value:#010x} (slverr {slverr}), expected {engine.PARAMS_RESET:#010x}")
        if rl != READY_LATENCY:
            raise TestFailure(f"PARAMS.rl is {rl}, the package constant gives {READY_LATENCY}")
        self.mac_tx.rl = rl
        self.mac_tx.enabled = True

    # Cycle loop

    async def _run(self):
        dut = self.dut
        falling = FallingEdge(dut.clk)
        settled = ReadOnly()
        engine_ready = dut.engine_ready
        while True:
            await falling
            self.fall_time = get_sim_time()
            self.ticks += 1
            ready = resolved(engine_ready)
            if ready is None:
                if self.reset_release is not None:
                    self.error("engine_ready is unknown after reset release")
                ready = 0
            if ready and self.cycle is None:
                self.cycle = 0
            elif ready:
                self.cycle += 1
            elif self.cycle is not None:
                self.on_reset()
            n = self.cycle
            for port, up in self.link_plan.pop(n, ()):
                self.set_link(port, up)
            self.mac_rx.drive(n)
            self.mac_tx.drive(n)
            await settled
            if n is not None and not resolved(engine_ready):
                self.on_reset()
                continue
            if n is not None:
                self.watch_handover(n)
            self.mac_tx.sample(n)
            self.sample_misc(n)

    def on_reset(self):
        self.log.info("engine_ready fell at tick %d", self.ticks)
        self.cycle = None
        self.reset_count += 1
        self.mac_rx.abort()
        self.mac_tx.abort()
        self.fabric.reset()
        self.sb.flush()
        self.expected_counts = [defaultdict(int) for _ in range(NUM_PORTS)]
        self.phc = PhcModel(self.mac_tx.rl)
        self.cfg = Config()
        self.step_sec = self.step_ns = self.slew_word = 0
        self.pdelay = pdelay.PeerDelay(NUM_PORTS, READY_LATENCY, self.error)
        self.pdelay.link_low = self.link_low
        self.latency_history = [{"rx": [(-1, 0)], "tx": [(-1, 0)]} for _ in range(NUM_PORTS)]
        self.link_start = self.link
        self.link_edges = [[] for _ in range(NUM_PORTS)]
        self.link_plan.clear()
        self.first_beat = [True] * NUM_PORTS

    def latencies(self, port, kind, first, last):
        """Values of RX_LATENCY or TX_LATENCY that can be in force between cycles first and last."""
        history = self.latency_history[port][kind]
        values = []
        for index, (cycle, value) in enumerate(history):
            following = history[index + 1][0] if index + 1 < len(history) else None
            if cycle <= last and (following is None or following > first) and value not in values:
                values.append(value)
        return values

    def pdelay_received(self, item, n):
        """A frame starts on a receive port; its stamp as t2 or t4 leaves out the asymmetry."""
        port = item.port
        if item.error_beat is not None or not any(mode & 1 for mode in self.pdelay.ports[port].modes(n - 1, n + 400)):
            return
        cls, _ = engine.classify(item.frame, False, self.cfg)
        if cls not in (Cls.PTP, Cls.UNKNOWN_DOMAIN):
            return
        stamps = None
        if n - item.tag_cycle <= 15:
            base = frt_stamp(item.tag_cycle) + (item.subns << 8)
            stamps = [(base - latency) & MASK64 for latency in self.latencies(port, "rx", n - 1, n + len(item.beats) + 64)]
        self.pdelay.ports[port].received(item.frame, n, stamps, len(item.beats), port in self.sb.allow_overflow, self.error, item.lane)

    def pdelay_sent(self, frame):
        """A frame the engine generated left on a transmit port."""
        port = frame.port
        base = frt_stamp(frame.slot) + (frame.subns << 8)
        latencies = self.latencies(port, "tx", frame.slot - self.mac_tx.rl - 64, frame.slot)
        stamps = [(base + latency) & MASK64 for latency in latencies]
        self.pdelay.ports[port].sent(bytes(frame.data), frame.slot, stamps, self.error)
        self.sb.generated_sent(frame)
        self.tx_done += 1
        for listener in self.generated_listeners:
            listener(frame)

    def sample_misc(self, n):
        dut = self.dut
        if n is None:
            if self.reset_release is None:
                return
            for name in ("fab_tx0_tready", "pready"):
                if resolved(getattr(dut, name)):
                    self.error(f"{name} high while engine_ready is low")
            for port in range(NUM_PORTS):
                if resolved(getattr(dut, f"fab_rx{port}_tvalid")) or resolved(getattr(dut, f"fab_tx{port}_tready")):
                    self.error(f"port {port}: fabric handshake active while engine_ready is low")
            return
        count = resolved(self.cycle_count)
        if count != n % 256:
            self.error(f"cycle {n}: cycle_count reads {count}, expected {n % 256}")
        pps = resolved(self.pps_out)
        if pps is None:
            self.error(f"cycle {n}: pps_out is unknown")
        elif pps and not self.pps_level:
            self.pps_rises.append(n)
        self.pps_level = bool(pps)
        if self.watch_irq:
            self.irq_trace[n] = resolved(dut.irq)
            self.pps_high[n] = bool(pps)
        if n == 0:
            self.check_known()

    def check_known(self):
        dut = self.dut
        names = ["mac_tx_tvalid", "pready", "pps_out", "irq", "cycle_count"]
        names += [f"fab_rx{port}_tvalid" for port in range(NUM_PORTS)]
        names += [f"fab_tx{port}_tready" for port in range(NUM_PORTS)]
        unknown = [name for name in names if resolved(getattr(dut, name)) is None]
        if unknown:
            raise TestFailure("control outputs unknown in cycle 0: " + ", ".join(unknown))

    # Reporting

    def error(self, message):
        self.log.error(message)
        self.errors.append(message)
        if len(self.errors) >= 20:
            raise TestFailure(f"{len(self.errors)} errors, first: {self.errors[0]}")

    def count(self, port, counts):
        for name, value in counts.items():
            self.expected_counts[port][name] += value

    # Registers

    async def read(self, address):
        value, slverr, _ = await self.apb.access(address)
        if slverr:
            self.error(f"read of {address:#05x} answered with PSLVERR")
        return value

    async def write(self, address, value, expect_error=False):
        _, slverr, cycle = await self.apb.access(address, write=True, data=value)
        self.log.info("write %#05x <- %#x in cycle %s", address, value & 0xFFFF_FFFF, cycle)
        if bool(slverr) != expect_error:
            self.error(f"write of {value:#x} to {address:#05x}: PSLVERR {slverr}, expected {int(expect_error)}")
        if not slverr:
            self.mirror(address, value & 0xFFFF_FFFF, cycle)
        return cycle

    def mirror(self, address, value, cycle):
        self.pdelay.write(address, value, cycle)
        cfg = self.cfg
        if 0x100 <= address < 0x300:
            self.cfg = cfg = copy.deepcopy(cfg)
            self.cfg_version += 1
        if 0x100 <= address < 0x140:
            domain = cfg.domains[(address - 0x100) >> 4]
            offset = address & 0xF
            if offset == 0x0:
                domain.number = value & 0xFF
                domain.valid = bool(value >> 31)
            elif offset == 0x4:
                domain.rr = (domain.rr & ~0xFFFF_FFFF) | value
            elif offset == 0x8:
                domain.rr = (domain.rr & 0xFFFF_FFFF) | ((value & 0x3FF) << 32)
        elif 0x200 <= address < 0x300:
            port = cfg.ports[(address - 0x200) >> 5]
            offset = address & 0x1F
            if offset == 0x0:
                port.p2p = bool(value & 1)
                port.two_step_responder = bool(value & 2)
            elif offset == 0x4:
                port.rx_latency = value
                self.latency_history[(address - 0x200) >> 5]["rx"].append((cycle + 1, value))
            elif offset == 0x8:
                port.tx_latency = value
                self.latency_history[(address - 0x200) >> 5]["tx"].append((cycle + 1, value))
            elif offset == 0xC:
                port.asymmetry = value - (1 << 32) if value >> 31 else value
            elif offset == 0x10:
                port.link_delay = value
        elif 0x400 <= address < 0x800:
            port = (address - 0x400) >> 7
            index = (address & 0x7F) >> 2
            if index < len(regs.COUNTERS):
                self.expected_counts[port][regs.COUNTERS[index]] = 0
                self.pdelay.ports[port].counts[regs.COUNTERS[index]] = 0
        elif address == regs.PHC_FREQ:
            self.phc.write_freq(cycle, value)
        elif address == regs.PHC_SLEW_WORD:
            self.slew_word = value
        elif address == regs.PHC_SLEW_CYCLES:
            self.phc.write_slew(cycle, self.slew_word, value)
        elif address == regs.PHC_STEP_SEC_LO:
            self.step_sec = (self.step_sec & ~0xFFFF_FFFF) | value
        elif address == regs.PHC_STEP_SEC_HI:
            self.step_sec = (self.step_sec & 0xFFFF_FFFF) | ((value & 0xFFFF) << 32)
        elif address == regs.PHC_STEP_NS:
            self.step_ns = value & 0x3FFF_FFFF
        elif address == regs.PHC_CMD and value & 1:
            self.phc.command_step(cycle, self.step_sec, self.step_ns)

    async def set_domain(self, index, number, rr=1 << 40, valid=True):
        await self.write(regs.domain_cfg(index), (int(valid) << 31) | number)
        await self.write(regs.domain_rr_lo(index), rr & 0xFFFF_FFFF)
        await self.write(regs.domain_rr_hi(index), rr >> 32)

    async def set_port(self, port, p2p=False, rx_latency=0, tx_latency=0, asymmetry=0, link_delay=0):
        await self.write(regs.port_mode(port), int(p2p))
        await self.write(regs.rx_latency(port), rx_latency)
        await self.write(regs.tx_latency(port), tx_latency)
        await self.write(regs.asymmetry(port), asymmetry & 0xFFFF_FFFF)
        await self.write(regs.link_delay(port), link_delay)

    async def check_counters(self, ports=range(NUM_PORTS), skip=()):
        """Counters the scoreboard and the peer-delay model predict; those the model cannot judge are skipped."""
        for model in self.pdelay.ports:
            model.settle(self.cycle, self.error)
        for port in ports:
            unsure = self.pdelay.ports[port].uncertain
            for name in COUNTERS + regs.PDELAY_COUNTERS:
                if name in skip or name in unsure:
                    continue
                value = await self.read(regs.counter(port, name))
                expected = self.expected_counts[port][name] + self.pdelay.ports[port].counts[name]
                if value != expected:
                    self.error(f"port {port}: counter {name} reads {value}, expected {expected}")

    async def clear_counters(self, ports=range(NUM_PORTS)):
        for port in ports:
            for index in range(len(regs.COUNTERS)):
                await self.write(regs.counter(port, index), 0)

    # Traffic

    def next_sequence(self):
        self.sequence = (self.sequence + 1) & 0xFFFF
        return self.sequence

    def ptp_frame(self, port, msg_type=0, udp=False, vlans=(), ip_options=b"", domain=0, cf=0, flags=0, **spec):
        ptp = ptp_message(
            msg_type,
            seq_id=self.next_sequence(),
            domain=domain,
            flags=flags,
            cf=cf,
            src_port_id=(0x0200_0000_0000_0000 << 16) | (port << 8) | self.rng.randrange(256),
        )
        vlan_ids = [self.rng.randint(1, 4094) for _ in range(vlans)] if isinstance(vlans, int) else list(vlans)
        return FrameSpec(ptp=ptp, udp=udp, vlans=vlan_ids, ip_options=ip_options, **spec).build()

    def plain_frame(self, length=64):
        self.sequence += 1
        payload = self.sequence.to_bytes(4, "big") + bytes(self.rng.randrange(256) for _ in range(length - 22))
        return FrameSpec(payload=payload).build()

    def set_link(self, port, up):
        # A change made from the rising edge on is first present in the next cycle. Changes are made at the falling
        # edge or once the rising edge has been sampled, so none meets a clock edge and the outcome has no free cycle.
        if self.cycle is not None and self.link >> port & 1 != bool(up):
            late = get_sim_time() - self.fall_time >= get_sim_steps(CLOCK_PS // 2, "ps")
            self.link_edges[port].append((self.cycle + int(late), bool(up)))
        self.link_history[port].append((self.cycle or 0, bool(up)))
        if up:
            self.link |= 1 << port
        else:
            self.link &= ~(1 << port)
        self.dut.link_up.value = self.link

    def plan_link(self, port, up, cycle):
        """Change link_up of a port from the falling edge of a later cycle, so that the change is in that cycle."""
        if self.cycle is None or cycle <= self.cycle:
            raise TestFailure(f"link change planned for cycle {cycle}, now {self.cycle}")
        self.link_plan[cycle].append((port, up))

    def link_seen(self, port, cycle, stage):
        """Synchronized link_up for a decision in a cycle, True or False.

        A change first present in cycle k is seen from cycle k + 2. Stage 1 judges a slot grant by the level of its
        own cycle, and stage 0 a handover by the level of the cycle after it.
        """
        # The synchronizer is cleared by the reset, so a link up through it rises as if it changed in cycle -1
        edges = self.link_edges[port]
        level = False
        if self.link_start >> port & 1:
            edges = [(-1, True)] + edges
        for edge, up in edges:
            if cycle + 1 - stage < edge + 2:
                break
            level = up
        return level

    def link_low(self, port, first, last):
        """True if a slot grant in some cycle from first to last sees the synchronized link_up low."""
        if self.link_seen(port, first, 1) is False:
            return True
        return any(not up and first < edge + 2 <= last for edge, up in self.link_edges[port])

    def watch_handover(self, n):
        """Cycle of each first beat taken on fab_tx, given to the oldest scoreboard frame still without one."""
        for port, bus in enumerate(self.fab_tx):
            if not (resolved(bus.tvalid) and resolved(bus.tready)):
                continue
            first = self.first_beat[port]
            self.first_beat[port] = bool(resolved(bus.tlast))
            if not first:
                continue
            data = resolved(bus.tdata)
            head = next((item for item in self.sb.tx[port] if item.handover is None), None)
            if head is None or data is None or lanes(data, 0xFF)[: len(head.frame)] != head.frame[:8]:
                continue
            # A beat without metadata is no handover of a frame that carries it, even with the same first bytes
            user = resolved(bus.tuser)
            if head.record is not None and not (user or 0) >> engine.META_BITS & 1:
                continue
            head.handover = n
            self.handovers[port].append((n, len(head.frame)))
            del self.handovers[port][:-16]

    def link_was_down(self, port, since):
        """True if link_up of the port was low at any time from cycle since on."""
        if not self.link >> port & 1:
            return True
        return any(cycle + 8 >= since and up for cycle, up in self.link_history[port])

    async def wait_cycles(self, count):
        edge = RisingEdge(self.dut.clk)
        for _ in range(count):
            await edge

    def idle(self):
        return (
            self.mac_rx.idle()
            and self.fabric.idle()
            and self.sb.idle()
            and not any(self.mac_tx.frame)
            and self.pdelay.idle()
        )

    async def drain(self, limit=20000, settle=None):
        """Run until every queued frame has come out, then a quiet period."""
        settle = 2 * self.mac_tx.rl + 64 if settle is None else settle
        quiet = 0
        progress = None
        for _ in range(limit):
            if self.idle():
                break
            now = (self.tx_done, self.fabric.received, self.mac_rx.sent)
            calm = now == progress and self.mac_rx.idle() and self.fabric.idle() and not any(self.mac_tx.frame)
            quiet = quiet + 1 if calm else 0
            progress = now
            if quiet > settle:
                self.sb.finish_discards()
                self.pdelay.finish_discards(self.cycle)
            await RisingEdge(self.dut.clk)
        else:
            raise TestFailure(
                f"traffic did not drain in {limit} cycles: receive pending {[len(q) for q in self.sb.rx]}, "
                f"transmit pending {[len(q) for q in self.sb.tx]}, fabric idle {self.fabric.idle()}, "
                f"Pdelay answers pending {[len(model.waiting()) + len(model.follow) for model in self.pdelay.ports]}"
            )
        await ClockCycles(self.dut.clk, settle)
        if not self.idle():
            raise TestFailure("traffic appeared after the engine went quiet")

    def finish(self):
        self.apb.check()
        if self.errors:
            raise TestFailure(f"{len(self.errors)} errors, first: {self.errors[0]}")


async def run(dut, body, seed_value, max_cycles):
    """Bring the environment up and run body(env) under a cycle watchdog."""
    env = TopEnv(dut, seed(seed_value))
    env.log.info("seed %d, watchdog %d cycles", seed(seed_value), max_cycles)

    async def whole():
        await env.start()
        await body(env)
        env.finish()

    await with_timeout(whole(), max_cycles * CLOCK_PS, "ps")
    return env


async def burst_at(apb, transfers, at):
    """Transfers (address, write, data, strb) back to back as Apb.burst, the first with its access cycle at."""
    dut = apb.env.dut
    results = []
    async with apb.lock:
        await FallingEdge(dut.clk)
        await apb._wait_for(at - 1)
        for index, (address, write, data, strb) in enumerate(transfers):
            if index:
                await FallingEdge(dut.clk)
            results.append(await apb._transfer(address, write, data, strb, 64))
        await FallingEdge(dut.clk)
        dut.psel.value = 0
        dut.penable.value = 0
    return results
