"""Request driver and response checker for gi_rtc."""

import os
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import cover
from correction import Kind, Result, correct, exact_total, residence, to_signed
from structs import pack, unpack
from signals import read_named

NUM_PORTS = 8
LATENCY = 8
WAIT_MAX = NUM_PORTS - 1
SPACING = NUM_PORTS
CLOCK_NS = 10
DETAIL_LIMIT = 20

# Struct fields, most significant first
REQ_FIELDS = (
    ("kind", 2),
    ("in_stamp_valid", 1),
    ("in_stamp", 64),
    ("eg_stamp", 64),
    ("cf_in", 64),
    ("rr", 42),
    ("link_delay", 32),
)
RSP_FIELDS = (
    ("port", 3),
    ("kind", 2),
    ("poison", 1),
    ("saturated", 1),
    ("value", 64),
)
REQ_BITS = sum(width for _, width in REQ_FIELDS)
RSP_BITS = sum(width for _, width in RSP_FIELDS)



def seed(default):
    """Fixed seed of a test, or the GI_SEED override."""
    return int(os.environ.get("GI_SEED", str(default)), 0)


@dataclass
class Request:
    """One correction request as presented on a port."""

    kind: Kind
    in_stamp_valid: bool
    in_stamp: int
    eg_stamp: int
    cf_in: int
    rr: int
    link_delay: int
    tag: object = None
    packed: int | None = None

    def __post_init__(self):
        self.in_stamp %= 1 << 64
        self.eg_stamp %= 1 << 64
        self.cf_in %= 1 << 64
        self.expected = correct(
            self.kind,
            self.in_stamp_valid,
            self.in_stamp,
            self.eg_stamp,
            self.cf_in,
            self.rr,
            self.link_delay,
        )

    def word(self):
        """Request as a gi_rtc_req_t word."""
        if self.packed is None:
            self.packed = pack(REQ_FIELDS, self.__dict__)
        return self.packed

    def describe(self):
        """Stimulus in one line for a failure report."""
        return (
            f"kind={Kind(self.kind).name} in_stamp_valid={int(self.in_stamp_valid)} "
            f"in_stamp={self.in_stamp:#018x} eg_stamp={self.eg_stamp:#018x} "
            f"cf_in={self.cf_in:#018x} rr={self.rr:#013x} link_delay={self.link_delay:#010x}"
        )


class RtcBench:
    """Drives the eight request ports and checks every grant and response."""

    def __init__(self, dut, rng, start_chance=1.0, max_gap=0):
        self.dut = dut
        self.rng = rng
        self.start_chance = start_chance
        self.max_gap = max_gap
        self.queues = [deque() for _ in range(NUM_PORTS)]
        self.held = [None] * NUM_PORTS
        self.since = [0] * NUM_PORTS
        self.overdue = [False] * NUM_PORTS
        self.next_start = [0] * NUM_PORTS
        self.idle_words = [0] * NUM_PORTS
        self.due = {}
        self.on_response = None
        self.cycle = 0
        self.in_reset = True
        self.reset_asserts = set()
        self.reset_releases = set()
        self.valid_at_release = 0
        self.dirty = True
        self.valid = 0
        self.granted = []
        self.signals = {}

        self.cases = 0
        self.mismatches = 0
        self.poisoned = 0
        self.saturated = 0
        self.protocol_faults = 0
        self.dropped_by_reset = 0
        self.wait_histogram = [0] * (NUM_PORTS + 1)
        self.details = []

    # Setup

    async def start(self, reset_cycles=4):
        """Start the clock, reset the unit and begin driving."""
        dut = self.dut
        if len(dut.req) != NUM_PORTS * REQ_BITS or len(dut.rsp) != RSP_BITS:
            raise AssertionError(
                f"struct widths differ from the bench: req {len(dut.req)} rsp {len(dut.rsp)}"
            )
        # clk and rst_n are written before the simulator's first evaluation, and rst_n falls before the first
        # clock edge, so that the asynchronous reset acts on the random start state
        dut.clk.value = Immediate(0)
        dut.rst_n.value = Immediate(1)
        dut.req_valid.value = 0
        dut.req.value = 0
        await Timer(1, "ps")
        dut.rst_n.value = 0
        await Timer(CLOCK_NS / 2, "ns")
        Clock(dut.clk, CLOCK_NS, unit="ns", impl="gpi").start(start_high=False)
        for _ in range(reset_cycles):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        self.in_reset = False
        self._task = cocotb.start_soon(self._run())

    def submit(self, port, request):
        """Queue a request on a port."""
        self.queues[port].append(request)

    def schedule_reset(self, assert_cycle, release_cycle):
        """Assert reset mid-cycle in one cycle and release it after the edge of a later one."""
        assert self.cycle < assert_cycle < release_cycle
        self.reset_asserts.add(assert_cycle)
        self.reset_releases.add(release_cycle)

    def idle(self):
        """True when nothing is queued, held or in flight."""
        return not self.due and not any(self.queues) and all(h is None for h in self.held)

    async def drain(self, watchdog):
        """Run until idle; fail when it takes more than watchdog cycles."""
        start = self.cycle
        while not self.idle():
            await RisingEdge(self.dut.clk)
            if self.cycle - start > watchdog:
                raise AssertionError(
                    f"watchdog: not idle after {watchdog} cycles "
                    f"(queued {sum(len(q) for q in self.queues)}, in flight {len(self.due)})"
                )
        for _ in range(LATENCY + 2):
            await RisingEdge(self.dut.clk)

    # Per-cycle work

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            release = self.cycle in self.reset_releases
            if release:
                dut.rst_n.value = 1
                self.in_reset = False
                for port in range(NUM_PORTS):
                    self.since[port] = self.cycle
                    self.next_start[port] = self.cycle
            self._drive()
            if release:
                self.valid_at_release += bin(self.valid).count("1")

            await FallingEdge(dut.clk)
            self._sample()
            if self.cycle in self.reset_asserts:
                dut.rst_n.value = 0
                self.in_reset = True

                # A grant seen before reset falls in this cycle never reaches a clock edge, so the
                # request was not taken and stays valid
                for port, request in self.granted:
                    self.due.pop(self.cycle + LATENCY)
                    self.held[port] = request
                    self.dirty = True
                self.dropped_by_reset += len(self.due)
                self.due.clear()

    def _drive(self):
        if not self.in_reset:
            for port in range(NUM_PORTS):
                if self.held[port] is not None or not self.queues[port]:
                    continue
                if self.cycle < self.next_start[port] or self.rng.random() >= self.start_chance:
                    continue
                self.held[port] = self.queues[port].popleft()
                self.since[port] = self.cycle
                self.overdue[port] = False
                self.next_start[port] = self.cycle + SPACING + self.rng.randint(0, self.max_gap)
                self.dirty = True
        if not self.dirty:
            return

        # Idle ports carry junk so that a grant without valid cannot pass for a real request
        valid = 0
        word = 0
        for port in reversed(range(NUM_PORTS)):
            request = self.held[port]
            if request is None:
                word = (word << REQ_BITS) | self.idle_words[port]
            else:
                word = (word << REQ_BITS) | request.word()
                valid |= 1 << port
        self.dut.req_valid.value = valid
        self.dut.req.value = word
        self.valid = valid
        if valid == (1 << NUM_PORTS) - 1:
            cover.hit("rtc/all_ports")
        self.dirty = False

    def _read(self, name):
        value, text = read_named(self.dut, self.signals, name)
        if value is None:
            self._fault(f"{name} is {text} in cycle {self.cycle}")
        return value

    def _sample(self):
        self.granted = []
        grant = self._read("req_grant")
        rsp_valid = self._read("rsp_valid")
        if grant is None or rsp_valid is None:
            return

        if self.in_reset:
            if grant:
                self._fault(f"req_grant {grant:#04x} while in reset, cycle {self.cycle}")
            if rsp_valid:
                self._fault(f"rsp_valid while in reset, cycle {self.cycle}")
            return

        # Grants
        if grant & ~self.valid:
            self._fault(f"req_grant {grant:#04x} without req_valid {self.valid:#04x}, cycle {self.cycle}")
        if grant & (grant - 1):
            self._fault(f"req_grant {grant:#04x} grants more than one port, cycle {self.cycle}")
        for port in range(NUM_PORTS):
            request = self.held[port]
            if request is None:
                continue
            wait = self.cycle - self.since[port]
            if grant >> port & 1:
                self.wait_histogram[min(wait, NUM_PORTS)] += 1
                if wait > WAIT_MAX and not self.overdue[port]:
                    self._fault(f"port {port} granted after {wait} cycles, cycle {self.cycle}")
                self.due[self.cycle + LATENCY] = (port, request)
                self.granted.append((port, request))
                self.held[port] = None
                self.idle_words[port] = self.rng.getrandbits(REQ_BITS)
                self.dirty = True
            elif wait >= WAIT_MAX and not self.overdue[port]:
                self.overdue[port] = True
                self._fault(f"port {port} still waiting after {wait + 1} cycles, cycle {self.cycle}")

        # Response
        expected = self.due.pop(self.cycle, None)
        if expected is None:
            if rsp_valid:
                self._fault(f"rsp_valid without a grant {LATENCY} cycles before, cycle {self.cycle}")
            return
        port, request = expected
        if not rsp_valid:
            self._fault(
                f"no response in cycle {self.cycle} for the grant to port {port} in cycle {self.cycle - LATENCY}"
            )
            return
        raw = self._read("rsp")
        if raw is None:
            return
        self._check(port, request, unpack(RSP_FIELDS, raw))

    def _check(self, port, request, seen):
        expected = request.expected
        self.cases += 1
        self.poisoned += expected.poison
        self.saturated += expected.saturated

        wrong = []
        if seen["port"] != port:
            wrong.append(f"port {seen['port']} (expected {port})")
        if seen["kind"] != request.kind:
            wrong.append(f"kind {seen['kind']} (expected {int(request.kind)})")
        if seen["poison"] != expected.poison:
            wrong.append(f"poison {seen['poison']} (expected {int(expected.poison)})")
        elif not expected.poison:
            if seen["saturated"] != expected.saturated:
                wrong.append(f"saturated {seen['saturated']} (expected {int(expected.saturated)})")
            if seen["value"] != expected.field:
                wrong.append(
                    f"value {to_signed(seen['value'], 64)} (expected {expected.value}, "
                    f"off by {to_signed(seen['value'], 64) - expected.value})"
                )
        if wrong:
            self.mismatches += 1
            self._detail(f"cycle {self.cycle} port {port}: {request.describe()}: " + ", ".join(wrong))
        else:
            self._cover(request)

        if self.on_response is not None:
            seen_result = Result(to_signed(seen["value"], 64), bool(seen["poison"]), bool(seen["saturated"]))
            self.on_response(request, seen_result)

    def _cover(self, request):
        expected = request.expected
        r = residence(request.in_stamp, request.eg_stamp)
        if expected.poison:
            cover.poison(request.in_stamp_valid, r, request.rr, request.kind == Kind.TURNAROUND)
            return
        if expected.saturated:
            cover.hit("rtc/saturated_high" if expected.value > 0 else "rtc/saturated_low")
        exact = exact_total(request.kind, r, request.rr, request.cf_in, request.link_delay)
        if exact.denominator == 2:
            cover.hit("rtc/tie_even" if (exact.numerator // 2) % 2 == 0 else "rtc/tie_odd")

    def _fault(self, text):
        self.protocol_faults += 1
        self._detail(text)

    def _detail(self, text):
        if len(self.details) < DETAIL_LIMIT:
            self.details.append(text)
            self.dut._log.error(text)

    # Results

    def summary(self):
        """Figures of the run in one line."""
        waited = sum(self.wait_histogram)
        mean_wait = sum(w * n for w, n in enumerate(self.wait_histogram)) / waited if waited else 0.0
        longest = max((w for w, n in enumerate(self.wait_histogram) if n), default=0)
        return (
            f"cases {self.cases}, mismatches {self.mismatches}, protocol faults {self.protocol_faults}, "
            f"poisoned {self.poisoned}, saturated {self.saturated}, cycles {self.cycle}, "
            f"grant wait mean {mean_wait:.2f} max {longest}"
        )

    def check(self, minimum_cases):
        """Log the figures and fail on any fault or on too few cases."""
        self.dut._log.info(self.summary())
        assert self.mismatches == 0 and self.protocol_faults == 0, self.summary()
        assert self.cases >= minimum_cases, f"only {self.cases} of {minimum_cases} cases answered"


def random_port_load(bench, requests):
    """Spread requests over random ports."""
    for request in requests:
        bench.submit(bench.rng.randrange(NUM_PORTS), request)
