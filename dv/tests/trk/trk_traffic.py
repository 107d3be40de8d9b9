"""Random two-step traffic at the tracker's ports: Syncs, Follow_Ups, duplicates, collisions and stale handles."""

from dataclasses import dataclass, field

from cocotb.triggers import Event, with_timeout

from trk_bench import ALLOC, LOOKUP, READ, RELEASE, STAMP, Operation, Request
from tracker import KIND_PDELAY, KIND_SYNC, NUM_PORTS, Key, Outcome, colliding_source

SEQUENCE_MODULUS = 1 << 16
ALL_PORTS = (1 << NUM_PORTS) - 1


def random_residence(rng):
    pick = rng.random()
    if pick < 0.6:
        return rng.randrange(0, 1 << 40)
    if pick < 0.8:
        return rng.getrandbits(64)
    return rng.choice((0, 1, (1 << 63) - 1, 1 << 63, (1 << 64) - 1, 0x5555_5555_5555_5555, 0xAAAA_AAAA_AAAA_AAAA))


def random_mask(rng, port):
    pick = rng.random()
    others = [other for other in range(NUM_PORTS) if other != port]
    if pick < 0.35:
        chosen = [rng.choice(others)]
    elif pick < 0.7:
        chosen = rng.sample(others, rng.randint(2, 4))
    elif pick < 0.85:
        chosen = others
    elif pick < 0.93:
        return ALL_PORTS
    else:
        chosen = rng.sample(range(NUM_PORTS), rng.randint(1, NUM_PORTS))
    mask = 0
    for other in chosen:
        mask |= 1 << other
    return mask


def ports_of(mask):
    return [port for port in range(NUM_PORTS) if mask >> port & 1]


@dataclass(eq=False)
class Flow:
    """One Sync, its copies and its Follow_Ups."""

    port: int
    key: Key
    entry: object = None
    sync_mask: int = 0
    follow_mask: int = 0
    stamps: dict = field(default_factory=dict)


@dataclass
class Mix:
    """Probabilities and spreads of the random traffic."""

    start: float = 0.05
    pdelay: float = 0.2
    lost: float = 0.0
    late: float = 0.02
    duplicate_before: float = 0.04
    duplicate_after: float = 0.04
    collision: float = 0.04
    second_follow_up: float = 0.04
    stray_lookup: float = 0.03
    stale: float = 0.1
    release: float = 0.12
    early_read: float = 0.05
    second_read: float = 0.03
    mask_change: float = 0.15
    stamp_spread: int = 40
    follow_delay: tuple = (0, 120)
    read_spread: int = 40
    late_delay: tuple = (600, 1500)
    stale_delay: tuple = (50, 400)
    wrap_start: float = 0.3
    live_cap: int = 300


class Traffic:
    """Starts flows on every port and answers each tracker answer with the copies a bridge would send."""

    def __init__(self, bench, rng, mix=None, ports=range(NUM_PORTS)):
        self.bench = bench
        self.rng = rng
        self.mix = mix or Mix()
        self.ports = list(ports)
        self.domains = [rng.randrange(256) for _ in range(4)]
        self.sources = {port: [self.new_source(port) for _ in range(3)] for port in range(NUM_PORTS)}
        self.sequences = {}
        self.flows = []
        self.running = False
        self.pending_allocs = 0
        bench.on_reset.append(lambda _: self.forget())

    def new_source(self, port):
        return (self.rng.getrandbits(64) << 16) | (port + 1)

    def forget(self):
        self.flows = []
        self.pending_allocs = 0
        if self.running:
            self.bench.at(self.bench.cycle + 1, self._tick)

    # Keys

    def new_key(self, port):
        rng = self.rng
        kind = KIND_PDELAY if rng.random() < self.mix.pdelay else KIND_SYNC
        domain = rng.choice(self.domains)
        source = rng.choice(self.sources[port])
        name = (kind, domain, port, source)
        if name not in self.sequences:
            start = SEQUENCE_MODULUS - rng.randint(1, 40) if rng.random() < self.mix.wrap_start else rng.randrange(SEQUENCE_MODULUS)
            self.sequences[name] = start
        sequence = self.sequences[name]
        self.sequences[name] = (sequence + 1) % SEQUENCE_MODULUS
        return Key(kind, domain, port, source, sequence)

    # Running

    def run(self, cycles):
        """Start flows for the given number of cycles from now."""
        self.running = True
        self.stop_at = self.bench.cycle + cycles
        self.bench.at(self.bench.cycle + 1, self._tick)

    def _tick(self, bench):
        if bench.cycle >= self.stop_at or not self.running:
            self.running = False
            return
        rng = self.rng
        for port in self.ports:
            if rng.random() >= self.mix.start:
                continue
            if bench.model.live + self.pending_allocs >= self.mix.live_cap:
                continue
            if sum(request.not_before <= bench.cycle for request in bench.queues[port]) > 4:
                continue
            if rng.random() < self.mix.stray_lookup:
                bench.submit(Request(port, LOOKUP, self.new_key(port)))
            else:
                self.start_flow(port)
        bench.at(bench.cycle + 1, self._tick)

    def start_flow(self, port, key=None, not_before=0):
        flow = Flow(port, key or self.new_key(port))
        self.pending_allocs += 1
        self.bench.submit(Request(port, ALLOC, flow.key, on_answer=lambda b, r, v, h: self.synced(flow, r), not_before=not_before))
        return flow

    # Answers

    def synced(self, flow, request):
        bench = self.bench
        rng = self.rng
        mix = self.mix
        self.pending_allocs -= 1
        now = bench.cycle
        if request.outcome != Outcome.ALLOC or request.entry is None:
            if rng.random() < 0.5:
                self.follow_up(flow, now + rng.randint(*mix.follow_delay))
            return
        flow.entry = request.entry
        self.flows.append(flow)
        flow.sync_mask = random_mask(rng, flow.port)
        for port in ports_of(flow.sync_mask):
            operation = Operation(port, STAMP, flow.entry, flow.entry.handle, flow.sync_mask, random_residence(rng))
            flow.stamps[port] = bench.schedule(operation, now + rng.randint(1, mix.stamp_spread))

        # Sync B with the key of A, before A's Follow_Up or after it
        if rng.random() < mix.duplicate_before:
            self.start_flow(flow.port, flow.key, now + rng.randint(0, 20))
        if rng.random() < mix.collision:
            other = Key(flow.key.kind, flow.key.domain, flow.port, colliding_source(flow.key.source, rng), flow.key.sequence)
            self.start_flow(flow.port, other, now + rng.randint(0, 60))

        pick = rng.random()
        if pick < mix.lost:
            return
        if pick < mix.lost + mix.late:
            self.follow_up(flow, now + rng.randint(*mix.late_delay))
        else:
            self.follow_up(flow, now + rng.randint(*mix.follow_delay))

    def follow_up(self, flow, when):
        self.bench.submit(Request(flow.port, LOOKUP, flow.key, on_answer=lambda b, r, v, h: self.followed(flow, r), not_before=when))

    def followed(self, flow, request):
        bench = self.bench
        rng = self.rng
        mix = self.mix
        now = bench.cycle
        if request.outcome != Outcome.HIT:
            return
        entry = request.entry
        if flow.entry is not entry:
            flow = Flow(flow.port, flow.key, entry, sync_mask=flow.sync_mask)
        mask = flow.sync_mask or random_mask(rng, flow.port)
        if rng.random() < mix.mask_change:
            mask = random_mask(rng, flow.port)
        flow.follow_mask = mask
        for port in ports_of(mask):
            op = RELEASE if rng.random() < mix.release else READ
            stamped = flow.stamps.get(port)
            earliest = now + 1
            if stamped is not None and rng.random() >= mix.early_read:
                earliest = max(earliest, stamped + 1)
            cycle = bench.schedule(Operation(port, op, entry, entry.handle, mask), earliest + rng.randint(0, mix.read_spread))
            if rng.random() < mix.second_read:
                bench.schedule(Operation(port, READ, entry, entry.handle, mask), cycle + rng.randint(1, 30))
        if rng.random() < mix.second_follow_up:
            self.follow_up(flow, now + rng.randint(0, 80))
        if rng.random() < mix.duplicate_after:
            self.start_flow(flow.port, flow.key, now + rng.randint(0, 100))
        if rng.random() < mix.stale:
            port = rng.randrange(NUM_PORTS)
            op = rng.choice((STAMP, READ, RELEASE))
            operation = Operation(port, op, entry, entry.handle, mask, random_residence(rng))
            bench.schedule(operation, now + rng.randint(*mix.stale_delay))


# Directed helpers


async def ask(bench, port, op, key, not_before=0, limit=400):
    """Submit one request and wait for its answer; returns the request."""
    done = Event()
    request = Request(port, op, key, on_answer=lambda b, r, v, h: done.set(), not_before=not_before)
    bench.submit(request)
    await with_timeout(done.wait(), limit * 10, "ns")
    return request


async def ask_all(bench, requests, limit=2000):
    """Submit several requests and wait until every one is answered."""
    remaining = {id(request) for request in requests}
    done = Event()

    def answered(b, request, valid, handle):
        remaining.discard(id(request))
        if not remaining:
            done.set()

    for request in requests:
        request.on_answer = answered
        bench.submit(request)
    await with_timeout(done.wait(), limit * 10, "ns")
    return requests


def operate(bench, port, op, entry, mask, cycle, residence=0):
    """Schedule one egress operation with the entry's handle; returns the cycle it lands on."""
    return bench.schedule(Operation(port, op, entry, entry.handle, mask, residence), cycle)
