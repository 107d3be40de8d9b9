"""Request and egress drivers of gi_trk, checked cycle by cycle against the tracker model."""

import os
from collections import Counter, defaultdict, deque
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import cover
from tracker import (
    ANSWER_LIMIT,
    COUNTERS,
    NUM_PORTS,
    READ_LATENCY,
    HandleBook,
    Key,
    Outcome,
    Tracker,
)
from structs import pack, unpack
from signals import read_named

CLOCK_NS = 10
DETAIL_LIMIT = 30
QUIET_CYCLES = 8
cover.watch()

ALLOC = 0
LOOKUP = 1
STAMP = 0
READ = 1
RELEASE = 2
OP_NAMES = {STAMP: "stamp", READ: "read", RELEASE: "release"}

# Struct fields, most significant first
KEY_FIELDS = (("kind", 1), ("domain", 8), ("port", 3), ("source", 80), ("sequence", 16))
KEY_BITS = sum(width for _, width in KEY_FIELDS)
REQ_BITS = 2 + KEY_BITS
HANDLE_BITS = 31
RSP_FIELDS = (("handle_valid", 1), ("handle", HANDLE_BITS))
RSP_BITS = 1 + HANDLE_BITS
EGR_FIELDS = (("op", 2), ("handle", HANDLE_BITS), ("mask", NUM_PORTS), ("residence", 64))
EGR_BITS = sum(width for _, width in EGR_FIELDS)
SLOT_FIELDS = (("hit", 1), ("residence", 64))
SLOT_BITS = 65
CNT_FIELDS = (
    ("trk_alloc", 1),
    ("trk_refused_full", 1),
    ("trk_refused_collision", 1),
    ("trk_ambiguous", 1),
    ("trk_lookup_hit", 1),
    ("trk_lookup_miss", 1),
    ("trk_stale", 4),
    ("trk_retired", 4),
    ("trk_aged", 1),
)
CNT_BITS = sum(width for _, width in CNT_FIELDS)
AGE_LIMIT_BITS = 16
LIVE_BITS = 9



def lane(word, index, width):
    return (word >> (index * width)) & ((1 << width) - 1)


def seed(default):
    """Fixed seed of a test, or the GI_SEED override."""
    return int(os.environ.get("GI_SEED", str(default)), 0)


@dataclass(eq=False)
class Request:
    """One ingress request and what became of it."""

    port: int
    op: int
    key: Key
    on_answer: object = None
    not_before: int = 0
    presented: int | None = None
    handshake: int | None = None
    outcome: Outcome | None = None
    entry: object = None
    group: object = None
    packed: int | None = None

    def word(self):
        if self.packed is None:
            self.packed = (self.op << KEY_BITS) | pack(KEY_FIELDS, vars(self.key))
        return self.packed

    def describe(self):
        return f"{'alloc' if self.op == ALLOC else 'lookup'} on port {self.port} ({self.key})"


@dataclass(eq=False)
class Operation:
    """One egress operation on a residence slot."""

    port: int
    op: int
    entry: object
    handle: int
    mask: int
    residence: int = 0
    on_answer: object = None
    cycle: int | None = None
    answer: object = None

    def word(self):
        return pack(
            EGR_FIELDS,
            {"op": self.op, "handle": self.handle, "mask": self.mask, "residence": self.residence},
        )

    def describe(self):
        target = str(self.entry) if self.entry is not None else "no entry"
        return (
            f"{OP_NAMES[self.op]} on port {self.port} with handle {self.handle:#05x} mask {self.mask:#04x} "
            f"residence {self.residence:#018x} ({target})"
        )


class TrkBench:
    """Drives the eight request ports and egress ports of gi_trk and checks every output."""

    def __init__(self, dut, rng, age_limit=0):
        self.dut = dut
        self.rng = rng
        self.age_limit = age_limit
        self.model = Tracker(age_limit=age_limit)
        self.handles = HandleBook()
        self.queues = [deque() for _ in range(NUM_PORTS)]
        self.held = [None] * NUM_PORTS
        self.waiting = [deque() for _ in range(NUM_PORTS)]
        self.agenda = defaultdict(dict)
        self.reads_due = defaultdict(dict)
        self.timers = defaultdict(list)
        self.cycle = 0
        self.in_reset = True
        self.reset_asserts = set()
        self.reset_releases = set()
        self.on_reset = []
        self.design_counts = dict.fromkeys(COUNTERS, 0)
        self.totals = Counter()
        self.last_event = 0
        self.written = {}
        self.junk_req = [0] * NUM_PORTS
        self.junk_egr = [0] * NUM_PORTS
        self.live_seen = None
        self.quiet_checks = 0
        self.faults = 0
        self.details = []
        self.figures = Counter()
        self.latencies = Counter()
        self.current = {}
        self.early_aging = False
        self.last_wait = [0] * NUM_PORTS
        self.last_operation = {}
        self.last_handshake = {}
        self.aging_due = None
        self.signals = {}

    # Setup

    async def start(self, reset_cycles=4):
        dut = self.dut
        widths = {
            "req": NUM_PORTS * REQ_BITS,
            "rsp": NUM_PORTS * RSP_BITS,
            "egr": NUM_PORTS * EGR_BITS,
            "slot": NUM_PORTS * SLOT_BITS,
            "cnt": CNT_BITS,
            "cfg": AGE_LIMIT_BITS,
            "live_count": LIVE_BITS,
        }
        wrong = {name: len(getattr(dut, name)) for name, width in widths.items() if len(getattr(dut, name)) != width}
        if wrong:
            raise AssertionError(f"port widths differ from the bench: {wrong}, expected {widths}")
        # clk and rst_n are written before the simulator's first evaluation, and rst_n falls before the first
        # clock edge, so that the asynchronous reset acts on the random start state
        dut.clk.value = Immediate(0)
        dut.rst_n.value = Immediate(1)
        dut.req_valid.value = 0
        dut.req.value = 0
        dut.egr_valid.value = 0
        dut.egr.value = 0
        dut.cfg.value = self.age_limit
        await Timer(1, "ps")
        dut.rst_n.value = 0
        await Timer(CLOCK_NS / 2, "ns")
        Clock(dut.clk, CLOCK_NS, unit="ns", impl="gpi").start(start_high=False)
        for _ in range(reset_cycles):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        self.in_reset = False
        self._task = cocotb.start_soon(self._run())

    def schedule_reset(self, assert_cycle, release_cycle):
        """Assert reset in the middle of one cycle and release it after the edge that starts a later one."""
        assert self.cycle < assert_cycle < release_cycle
        self.reset_asserts.add(assert_cycle)
        self.reset_releases.add(release_cycle)

    # Stimulus

    def submit(self, request: Request):
        self.queues[request.port].append(request)
        return request

    def schedule(self, operation: Operation, cycle: int) -> int:
        """Put an operation on the first cycle from cycle on where its port is free."""
        cycle = max(cycle, self.cycle + 1)
        while operation.port in self.agenda[cycle]:
            cycle += 1
        self.agenda[cycle][operation.port] = operation
        operation.cycle = cycle
        return cycle

    def at(self, cycle: int, action):
        """Run action(bench) at the start of a cycle, before the inputs are driven."""
        self.timers[max(cycle, self.cycle + 1)].append(action)

    def port_free(self, port: int, cycle: int) -> bool:
        return port not in self.agenda.get(cycle, {})

    def idle(self):
        return (
            not any(self.queues)
            and all(held is None for held in self.held)
            and not any(self.waiting)
            and not any(self.agenda.values())
            and not any(self.reads_due.values())
            and not any(self.timers.values())
        )

    async def drain(self, watchdog):
        """Run until everything queued has been answered, then check the totals."""
        start = self.cycle
        while not self.idle():
            await RisingEdge(self.dut.clk)
            if self.cycle - start > watchdog:
                raise AssertionError(
                    f"watchdog: not idle after {watchdog} cycles (queued {sum(map(len, self.queues))}, "
                    f"awaiting answers {sum(map(len, self.waiting))}, operations {sum(map(len, self.agenda.values()))})"
                )
        await self.settle()

    async def settle(self):
        """Wait for a quiet period and compare counters and live count with the model."""
        for _ in range(QUIET_CYCLES + 2):
            await RisingEdge(self.dut.clk)
        self.check_totals()

    async def run_until(self, cycle):
        while self.cycle < cycle:
            await RisingEdge(self.dut.clk)

    # Cycle loop

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            released = self.cycle in self.reset_releases
            if released:
                dut.rst_n.value = 1
                self.in_reset = False
                self.figures["resets"] += 1
            for action in self.timers.pop(self.cycle, []):
                action(self)
            self._drive()
            if released:
                self.figures["requests valid in the first cycle after reset"] += sum(h is not None for h in self.held)
                self.figures["operations in the first cycle after reset"] += len(self.agenda.get(self.cycle, {}))

            await FallingEdge(dut.clk)
            asserting = self.cycle in self.reset_asserts
            self._sample(process=not asserting)
            if released:
                self._check_live_after_reset()
            if asserting:
                dut.rst_n.value = 0
                self.in_reset = True
                self._reset_model()

    def _drive(self):
        cycle = self.cycle
        valid = 0
        word = 0
        if not self.in_reset:
            for port in range(NUM_PORTS):
                # The first request that is due goes next, so a late Follow_Up does not hold up the port
                if self.held[port] is None and self.queues[port]:
                    for request in self.queues[port]:
                        if request.not_before <= cycle and not self._uncertain_request(request, cycle):
                            self.queues[port].remove(request)
                            self.held[port] = request
                            request.presented = cycle
                            break
        for port in reversed(range(NUM_PORTS)):
            request = self.held[port]
            if request is None:
                word = (word << REQ_BITS) | self.junk_req[port]
            else:
                word = (word << REQ_BITS) | request.word()
                valid |= 1 << port
        self._write("req_valid", valid)
        self._write("req", word)

        operations = self.agenda.pop(cycle, {}) if not self.in_reset else {}
        for port, operation in list(operations.items()):
            entry = operation.entry

            # Operations on an entry that aging may be taking are moved past its window
            window = self._aging_window(entry)
            if window is not None and window[0] - 1 <= cycle < window[1]:
                del operations[port]
                self.schedule(operation, window[1])
                self.figures["operations moved past an aging window"] += 1
                continue

            # A stale handle is tested only while no allocation could have given its value again
            if entry is None or entry.live:
                continue
            if self.handles.aliased(entry):
                del operations[port]
                self.figures["stale operations left out, handle given again"] += 1
            elif self._allocations_unanswered():
                del operations[port]
                operation.postponed = getattr(operation, "postponed", 0) + 1
                if operation.postponed < 64:
                    self.schedule(operation, cycle + self.rng.randint(1, 8))
                else:
                    self.figures["stale operations left out, allocations always in flight"] += 1
        self.current = operations
        egr_valid = 0
        egr = 0
        for port in reversed(range(NUM_PORTS)):
            operation = operations.get(port)
            if operation is None:
                egr = (egr << EGR_BITS) | self.junk_egr[port]
            else:
                egr = (egr << EGR_BITS) | operation.word()
                egr_valid |= 1 << port
        self._write("egr_valid", egr_valid)
        self._write("egr", egr)
        for port in range(NUM_PORTS):
            if port not in operations:
                self.junk_egr[port] = self.rng.getrandbits(EGR_BITS)
            if self.held[port] is None:
                self.junk_req[port] = self.rng.getrandbits(REQ_BITS)

    def _write(self, name, value):
        if self.written.get(name) != value:
            getattr(self.dut, name).value = value
            self.written[name] = value

    def _aging_window(self, entry):
        if entry is None or not entry.live:
            return None
        return self.model.aging_window(entry)

    def _allocations_unanswered(self):
        return any(request.op == ALLOC and request.outcome == Outcome.ALLOC for queue in self.waiting for request in queue)

    def set_age_limit(self, limit):
        """Change the age limit, only while no entry is live."""
        assert not self.model.live, "the age limit is changed only on an empty table"
        self.age_limit = limit
        self.model.age_limit = limit
        self.aging_due = None
        self.dut.cfg.value = limit

    def _uncertain_request(self, request, cycle):
        """Hold back a request whose outcome would depend on when aging takes an entry."""
        if not self.age_limit:
            return False
        entry = self.model.by_signature.get(request.key.signature)
        window = self._aging_window(entry)
        if window is not None and window[0] - 2 * ANSWER_LIMIT <= cycle < window[1]:
            return True
        if request.op == ALLOC and self.model.live >= self.model.capacity - 2 * NUM_PORTS:
            horizon = cycle + 2 * ANSWER_LIMIT
            for other in self.model.entries():
                window = self.model.aging_window(other)
                if window[0] <= horizon and cycle < window[1]:
                    return True
        return False

    def _read(self, name):
        value, text = read_named(self.dut, self.signals, name)
        if value is None:
            self.fault(f"cycle {self.cycle}: {name} is {text}")
        return value

    def _sample(self, process=True):
        cycle = self.cycle
        ready = self._read("req_ready")
        rsp_valid = self._read("rsp_valid")
        slot_valid = self._read("slot_valid")
        if None in (ready, rsp_valid, slot_valid):
            return
        if self.in_reset:
            for name, value in (("req_ready", ready), ("rsp_valid", rsp_valid), ("slot_valid", slot_valid)):
                if value:
                    self.fault(f"cycle {cycle}: {name} {value:#04x} while in reset")
            return

        if process:
            self._age(cycle)
            self._operations(cycle)
            self._handshakes(cycle, ready)
        self._responses(cycle, rsp_valid)
        self._slots(cycle, slot_valid)
        self._deadlines(cycle)
        self._counters()

    def _age(self, cycle):
        # The table is searched only from the first cycle in which an aging window of a live entry can close
        if not self.age_limit or (self.aging_due is not None and cycle < self.aging_due):
            return
        for entry in self.model.age(cycle):
            self.figures["entries aged"] += 1
            self.last_event = cycle
        self.aging_due = min((self.model.aging_window(entry)[1] for entry in self.model.entries()), default=None)

    def _operations(self, cycle):
        for port in range(NUM_PORTS):
            operation = self.current.get(port)
            if operation is None:
                continue
            self.last_event = cycle
            entry = operation.entry
            self.figures[f"{OP_NAMES[operation.op]} operations"] += 1
            if entry is not None and not entry.live:
                self.figures["operations with a stale handle"] += 1
            if operation.op == STAMP:
                self.model.stamp(entry, port, operation.residence, cycle)
            elif operation.op == RELEASE:
                self.model.release(entry, port, operation.mask, cycle)
            else:
                operation.answer = self.model.read(entry, port, operation.mask, cycle)
                self.reads_due[cycle + READ_LATENCY][port] = operation
            self._note_operation(operation, cycle)

    def _handshakes(self, cycle, ready):
        taken = []
        for port in range(NUM_PORTS):
            request = self.held[port]
            if request is None or not ready >> port & 1:
                continue
            self.held[port] = None
            request.handshake = cycle
            self.latencies[("wait", cycle - request.presented)] += 1
            self.last_wait[port] = cycle - request.presented
            if request.op == ALLOC:
                request.outcome, request.entry = self.model.alloc(request.key, cycle)
                if request.outcome == Outcome.ALLOC and self.age_limit:
                    closes = self.model.aging_window(request.entry)[1]
                    self.aging_due = closes if self.aging_due is None else min(self.aging_due, closes)
            else:
                request.outcome, request.entry = self.model.lookup(request.key, cycle)
            self.waiting[port].append(request)
            self._note_request(request, cycle)
            taken.append(request)
            self.last_event = cycle
        if ready & ~self.written.get("req_valid", 0) & ((1 << NUM_PORTS) - 1):
            self.figures["cycles with req_ready on an idle port"] += 1

        # The order of several allocations in one cycle is free, so a full table may refuse any of them
        allocs = [request for request in taken if request.op == ALLOC and request.outcome in (Outcome.ALLOC, Outcome.FULL)]
        if len(allocs) > 1 and any(request.outcome == Outcome.FULL for request in allocs):
            group = {"requests": allocs}
            for request in allocs:
                request.group = group
            self.figures["cycles with allocations meeting a full table"] += 1
        if len(taken) > 1:
            self.figures["cycles with several handshakes"] += 1

    def _regroup(self, request, seen_valid):
        """Swap a full-table refusal with an allocation of the same cycle whose answer is still to come."""
        group = request.group
        if group is None or seen_valid == request.outcome.handle_valid:
            return False
        want = Outcome.ALLOC if seen_valid else Outcome.FULL
        for other in group["requests"]:
            if other is request or other.outcome != want or other in group.get("answered", ()):
                continue
            if want == Outcome.ALLOC:
                entry = other.entry
                del self.model.by_signature[entry.key.signature]
                entry.key = request.key
                self.model.by_signature[request.key.signature] = entry
                request.entry, other.entry = entry, None
            else:
                entry = request.entry
                del self.model.by_signature[entry.key.signature]
                entry.key = other.key
                self.model.by_signature[other.key.signature] = entry
                other.entry, request.entry = entry, None
            request.outcome, other.outcome = other.outcome, request.outcome
            self.figures["full-table allocations taken in another order"] += 1
            return True
        return False

    def _responses(self, cycle, rsp_valid):
        if not rsp_valid:
            return
        raw = self._read("rsp")
        if raw is None:
            return
        for port in range(NUM_PORTS):
            if not rsp_valid >> port & 1:
                continue
            seen = unpack(RSP_FIELDS, lane(raw, port, RSP_BITS))
            if not self.waiting[port]:
                self.fault(f"cycle {cycle} port {port}: rsp_valid without a request waiting for its answer")
                continue
            request = self.waiting[port].popleft()
            self.latencies[("answer", cycle - request.handshake)] += 1
            self._regroup(request, bool(seen["handle_valid"]))
            if request.group is not None:
                request.group.setdefault("answered", []).append(request)
            self._check_answer(request, seen, cycle)
            self.last_event = cycle

    def _check_answer(self, request, seen, cycle):
        outcome = request.outcome
        valid = bool(seen["handle_valid"])
        handle = seen["handle"]
        self.figures[f"answers {outcome.value}"] += 1
        where = f"cycle {cycle} port {request.port}: {request.describe()} taken in cycle {request.handshake}"
        if valid != outcome.handle_valid:
            self.fault(
                f"{where}: handle_valid {int(valid)}, expected {int(outcome.handle_valid)} ({outcome.value}"
                + (f", {request.entry}" if request.entry is not None else "")
                + ")"
            )
        elif outcome == Outcome.ALLOC:
            self._aged_by_reuse(handle, request.handshake)
            problem = self.handles.bind(request.entry, handle)
            if problem:
                self.fault(f"{where}: {problem}")
        elif outcome == Outcome.HIT and request.entry.handle is not None and handle != request.entry.handle:
            self.fault(f"{where}: handle {handle:#05x}, expected {request.entry.handle:#05x} of {request.entry}")
        if request.on_answer is not None:
            request.on_answer(self, request, valid, handle)

    def _aged_by_reuse(self, handle, cycle):
        """A handle given again while its holder was inside its aging window shows that the holder aged."""
        holder = self.handles.entry(handle)
        if holder is not None and holder.live and self.model.may_age(holder, cycle):
            self.model.end_early(holder, cycle)
            self.figures["entries seen aged through a reused handle"] += 1

    def _slots(self, cycle, slot_valid):
        due = self.reads_due.pop(cycle, {})
        expected = 0
        for port in due:
            expected |= 1 << port
        if slot_valid != expected:
            for port in range(NUM_PORTS):
                bit = slot_valid >> port & 1
                if bit and not expected >> port & 1:
                    self.fault(f"cycle {cycle} port {port}: slot_valid without a read {READ_LATENCY} cycles before")
                elif not bit and expected >> port & 1:
                    self.fault(f"cycle {cycle} port {port}: no slot answer to the {due[port].describe()} of cycle {cycle - READ_LATENCY}")
        if not due:
            return
        raw = self._read("slot")
        if raw is None:
            return
        for port, operation in due.items():
            if not slot_valid >> port & 1:
                continue
            seen = unpack(SLOT_FIELDS, lane(raw, port, SLOT_BITS))
            answer = operation.answer
            self.figures["reads hit" if answer.hit else ("reads stale" if answer.stale else "reads missed")] += 1
            if bool(seen["hit"]) != answer.hit or (answer.hit and seen["residence"] != answer.residence):
                self.fault(
                    f"cycle {cycle} port {port}: {operation.describe()} of cycle {cycle - READ_LATENCY} answered "
                    f"hit {seen['hit']} residence {seen['residence']:#018x}, expected hit {int(answer.hit)}"
                    + (f" residence {answer.residence:#018x}" if answer.hit else "")
                )
            if operation.on_answer is not None:
                operation.on_answer(self, operation, answer)

    def _deadlines(self, cycle):
        for port in range(NUM_PORTS):
            queue = self.waiting[port]
            if queue and queue[0].handshake + ANSWER_LIMIT < cycle and not getattr(queue[0], "late", False):
                queue[0].late = True
                self.fault(
                    f"cycle {cycle} port {port}: no answer {ANSWER_LIMIT} cycles after the handshake of "
                    f"{queue[0].describe()} in cycle {queue[0].handshake}"
                )

    def _counters(self):
        raw = self._read("cnt")
        live = self._read("live_count")
        if raw is None or live is None:
            return
        if raw:
            for name, value in unpack(CNT_FIELDS, raw).items():
                self.design_counts[name] += value
        self.live_seen = live
        aged = self.design_counts["trk_aged"]
        if self.age_limit and not self.early_aging and aged > self.model.counts["trk_aged"]:
            possible = self.model.counts["trk_aged"] + len(self.model.uncertain(self.cycle))
            if aged > possible:
                self.early_aging = True
                self.fault(f"cycle {self.cycle}: {aged} entries aged, at most {possible} may have")
        if live > self.model.capacity:
            self.fault(f"cycle {self.cycle}: live_count {live} above {self.model.capacity}")

    def check_totals(self):
        """Counters and live count at a quiet point."""
        self.quiet_checks += 1
        expected = dict(self.model.counts)
        uncertain = len(self.model.uncertain(self.cycle))
        aged = self.design_counts["trk_aged"]
        if expected["trk_aged"] <= aged <= expected["trk_aged"] + uncertain:
            expected["trk_aged"] = aged
        wrong = [f"{name} {self.design_counts[name]} (expected {expected[name]})" for name in COUNTERS if self.design_counts[name] != expected[name]]
        if wrong:
            self.fault(f"cycle {self.cycle}: counter totals differ: " + ", ".join(wrong))
        live = self.model.live
        if not live - uncertain <= self.live_seen <= live:
            self.fault(f"cycle {self.cycle}: live_count {self.live_seen}, expected {live}" + (f" less up to {uncertain} aging" if uncertain else ""))

    def _check_live_after_reset(self):
        if self.live_seen not in (0, None):
            self.fault(f"cycle {self.cycle}: live_count {self.live_seen} in the first cycle after reset")

    def _reset_model(self):
        self.totals.update(self.model.counts)
        self.model = Tracker(age_limit=self.age_limit)
        self.aging_due = None
        self.handles.clear()
        lost = sum(map(len, self.waiting)) + sum(len(due) for due in self.reads_due.values())
        self.figures["answers lost to reset"] += lost
        self.figures["requests held over reset"] += sum(held is not None for held in self.held)
        for port in range(NUM_PORTS):
            self.waiting[port].clear()
            self.queues[port].clear()
            self.held[port] = None
        self.reads_due.clear()
        self.agenda.clear()
        self.timers.clear()
        self.design_counts = dict.fromkeys(COUNTERS, 0)
        for action in self.on_reset:
            action(self)

    # Races between ingress requests and egress operations on one entry

    def _note_operation(self, operation, cycle):
        if operation.entry is None:
            return
        signature = operation.entry.key.signature
        self.last_operation[signature] = cycle
        taken = self.last_handshake.get(signature)
        if taken is not None and 0 < cycle - taken <= 2:
            self.figures[f"request {cycle - taken} cycle(s) before an operation on its entry"] += 1

    def _note_request(self, request, cycle):
        signature = request.key.signature
        self.last_handshake[signature] = cycle
        done = self.last_operation.get(signature)
        if done is not None and 0 <= cycle - done <= 2:
            when = "in the cycle of" if cycle == done else f"{cycle - done} cycle(s) after"
            self.figures[f"request {when} an operation on its entry"] += 1

    # Results

    def fault(self, text):
        self.faults += 1
        if len(self.details) < DETAIL_LIMIT:
            self.details.append(text)
            self.dut._log.error(text)

    def summary(self):
        counts = self.totals + Counter(self.model.counts)
        answers = sorted(delay for kind, delay in self.latencies if kind == "answer")
        waits = sorted(delay for kind, delay in self.latencies if kind == "wait")
        lines = [
            f"cycles {self.cycle}, faults {self.faults}, quiet checks {self.quiet_checks}",
            "model counters: " + ", ".join(f"{name} {counts[name]}" for name in COUNTERS),
            f"answer latency {answers[0] if answers else '-'} to {answers[-1] if answers else '-'} cycles, "
            f"request wait {waits[0] if waits else '-'} to {waits[-1] if waits else '-'} cycles",
        ]
        lines += [f"{name}: {value}" for name, value in sorted(self.figures.items())]
        return "\n".join(lines)

    def check(self, minimum=None):
        """Log the figures; fail on any fault or when a named figure or counter stays below its minimum."""
        self.dut._log.info(self.summary())
        counts = self.totals + Counter(self.model.counts)
        short = []
        for name, least in (minimum or {}).items():
            value = counts[name] if name in COUNTERS else self.figures[name]
            if value < least:
                short.append(f"{name} {value} < {least}")
        assert self.faults == 0, f"{self.faults} faults, first: {self.details[0] if self.details else ''}"
        assert not short, "stimulus fell short: " + ", ".join(short)
