"""Two-step tracker: entries, signatures, residence slots, retirement and aging."""

from dataclasses import dataclass, field
from enum import Enum

NUM_PORTS = 8
ENTRIES = 256
TICK_CYCLES = 256
READ_LATENCY = 2
ANSWER_LIMIT = 24
SOURCE_BYTES = 10

KIND_SYNC = 0
KIND_PDELAY = 1

COUNTERS = (
    "trk_alloc",
    "trk_refused_full",
    "trk_refused_collision",
    "trk_ambiguous",
    "trk_lookup_hit",
    "trk_lookup_miss",
    "trk_stale",
    "trk_retired",
    "trk_aged",
)


def source_hash(source: int) -> int:
    """XOR of the ten bytes of a sourcePortIdentity."""
    value = 0
    for _ in range(SOURCE_BYTES):
        value ^= source & 0xFF
        source >>= 8
    return value


def colliding_source(source: int, rng) -> int:
    """Another sourcePortIdentity with the same hash: two bytes changed by one XOR mask."""
    first, second = rng.sample(range(SOURCE_BYTES), 2)
    mask = rng.randrange(1, 256)
    return source ^ (mask << (8 * first)) ^ (mask << (8 * second))


@dataclass(frozen=True)
class Key:
    kind: int
    domain: int
    port: int
    source: int
    sequence: int

    @property
    def signature(self):
        return (self.kind, self.domain, self.port, self.sequence, source_hash(self.source))

    def __str__(self):
        return (
            f"kind {self.kind} domain {self.domain} port {self.port} "
            f"source {self.source:020x} seq {self.sequence:#06x}"
        )


class Outcome(Enum):
    ALLOC = "alloc"
    FULL = "refused full"
    COLLISION = "refused collision"
    AMBIGUOUS = "ambiguous"
    HIT = "hit"
    MISS = "miss"

    @property
    def handle_valid(self) -> bool:
        return self in (Outcome.ALLOC, Outcome.HIT)


@dataclass
class Slot:
    stamped: bool = False
    read: bool = False
    residence: int = 0


@dataclass(eq=False)
class Entry:
    number: int
    key: Key
    allocated: int
    allocated_by: int
    ambiguous: bool = False
    matched: bool = False
    done: int = 0
    live: bool = True
    end: str | None = None
    ended: int | None = None
    handle: int | None = None
    slots: list = field(default_factory=lambda: [Slot() for _ in range(NUM_PORTS)])
    done_at: dict = field(default_factory=dict)
    operations: list = field(default_factory=list)

    def __str__(self):
        state = "live" if self.live else f"{self.end} in cycle {self.ended}"
        return f"entry {self.number} ({self.key}, allocated in cycle {self.allocated}, {state})"


@dataclass
class SlotAnswer:
    hit: bool
    residence: int
    stale: bool = False


class Tracker:
    """Tracker state, changed one operation at a time in the order the operations take effect."""

    def __init__(self, entries: int = ENTRIES, age_limit: int = 0, aging_slack: int = 2):
        self.capacity = entries
        self.age_limit = age_limit
        self.aging_slack = aging_slack
        self.by_signature = {}
        self.history = []
        self.counts = dict.fromkeys(COUNTERS, 0)
        self.maybe_stale = 0

    # State

    @property
    def live(self) -> int:
        return len(self.by_signature)

    def entries(self):
        return list(self.by_signature.values())

    def find(self, key: Key):
        entry = self.by_signature.get(key.signature)
        return entry if entry is not None and entry.key == key else None

    def reset(self):
        for entry in self.by_signature.values():
            entry.live = False
            entry.end = "reset"
        self.by_signature.clear()

    def _end(self, entry: Entry, how: str, cycle: int):
        del self.by_signature[entry.key.signature]
        entry.live = False
        entry.end = how
        entry.ended = cycle
        self.counts["trk_" + how] += 1

    # Ingress

    def alloc(self, key: Key, cycle: int, latest: int | None = None):
        """A two-step Sync asks for an entry, in cycle or at the latest in latest; returns the outcome and the entry."""
        other = self.by_signature.get(key.signature)
        if other is not None and other.key == key:
            other.ambiguous = True
            self.counts["trk_ambiguous"] += 1
            return Outcome.AMBIGUOUS, other
        if other is not None:
            self.counts["trk_refused_collision"] += 1
            return Outcome.COLLISION, other
        if self.live >= self.capacity:
            self.counts["trk_refused_full"] += 1
            return Outcome.FULL, None
        entry = Entry(len(self.history), key, cycle, cycle if latest is None else latest)
        self.history.append(entry)
        self.by_signature[key.signature] = entry
        self.counts["trk_alloc"] += 1
        return Outcome.ALLOC, entry

    def lookup(self, key: Key, cycle: int):
        """A Follow_Up looks up its key; returns the outcome and the entry on a hit."""
        entry = self.find(key)
        if entry is None or entry.ambiguous:
            self.counts["trk_lookup_miss"] += 1
            return Outcome.MISS, entry
        entry.matched = True
        self.counts["trk_lookup_hit"] += 1
        return Outcome.HIT, entry

    # Egress

    def _stale(self, entry: Entry) -> bool:
        if entry.live:
            return False
        self.counts["trk_stale"] += 1
        return True

    def _done(self, entry: Entry, port: int, mask: int, cycle: int, earliest: int | None = None):
        entry.done |= 1 << port
        entry.done_at[port] = cycle if earliest is None else min(earliest, cycle)
        if entry.matched and not mask & ~entry.done:
            self._end(entry, "retired", cycle)
            if earliest is not None:
                # The copy may have finished its port as early as earliest, so the entry may have retired ahead of
                # operations taken since, which then were stale
                since = max(entry.done_at[other] for other in range(NUM_PORTS) if mask >> other & 1)
                self.maybe_stale += sum(1 for when in entry.operations[:-1] if when > since)

    def stamp(self, entry: Entry, port: int, residence: int, cycle: int) -> bool:
        """Residence of the Sync copy on a port; False for a stale handle."""
        if self._stale(entry):
            return False
        entry.operations.append(cycle)
        slot = entry.slots[port]
        slot.stamped = True
        slot.residence = residence
        return True

    def read(self, entry: Entry, port: int, mask: int, cycle: int, earliest: int | None = None) -> SlotAnswer:
        """Slot read of the Follow_Up copy on a port; earliest bounds the read of a copy that left no frame."""
        if self._stale(entry):
            return SlotAnswer(False, 0, stale=True)
        entry.operations.append(cycle)
        slot = entry.slots[port]
        hit = slot.stamped and not slot.read
        slot.read = True
        answer = SlotAnswer(hit, slot.residence if hit else 0)
        self._done(entry, port, mask, cycle, earliest)
        return answer

    def release(self, entry: Entry, port: int, mask: int, cycle: int, earliest: int | None = None) -> bool:
        """Follow_Up copy dropped, discarded or passed untouched on a port; False for a stale handle."""
        if self._stale(entry):
            return False
        entry.operations.append(cycle)
        self._done(entry, port, mask, cycle, earliest)
        return True

    # Aging

    def aging_window(self, entry: Entry):
        """First cycle in which the entry may be gone by aging and first in which it must be, or None."""
        if not self.age_limit:
            return None
        return (
            entry.allocated + self.age_limit * TICK_CYCLES,
            entry.allocated_by + (self.age_limit + 2) * TICK_CYCLES + self.aging_slack,
        )

    def may_age(self, entry: Entry, cycle: int) -> bool:
        """True while aging could have taken the live entry by this cycle but need not have."""
        window = self.aging_window(entry)
        return entry.live and window is not None and window[0] <= cycle < window[1]

    def age(self, cycle: int):
        """End every live entry whose window has closed by this cycle; returns them."""
        if not self.age_limit:
            return []
        gone = [entry for entry in self.entries() if self.aging_window(entry)[1] <= cycle]
        for entry in gone:
            self._end(entry, "aged", self.aging_window(entry)[1])
        return gone

    def end_early(self, entry: Entry, cycle: int):
        """Age out a live entry inside its window, once the design is seen to have done so."""
        self._end(entry, "aged", cycle)

    def uncertain(self, cycle: int):
        """Live entries that aging may or may not have taken by this cycle."""
        return [entry for entry in self.entries() if self.may_age(entry, cycle)]


class HandleBook:
    """Handles as the design gives them, bound to the model's entries."""

    def __init__(self):
        self.holder = {}

    def bind(self, entry: Entry, handle: int):
        """Bind a new handle; returns a fault text when a live entry already holds it."""
        other = self.holder.get(handle)
        entry.handle = handle
        self.holder[handle] = entry
        if other is not None and other is not entry and other.live:
            return f"handle {handle:#05x} given to {entry} while {other} holds it"
        return None

    def entry(self, handle: int):
        return self.holder.get(handle)

    def aliased(self, entry: Entry) -> bool:
        """True when the entry's handle now names another entry."""
        return self.holder.get(entry.handle) is not entry

    def clear(self):
        self.holder.clear()
