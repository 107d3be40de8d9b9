"""Directed cases of the tracker rules: full table, keys, slots, stale handles and same-cycle races."""

import random

import cocotb
from cocotb.triggers import with_timeout

from tracker import ENTRIES, KIND_PDELAY, KIND_SYNC, NUM_PORTS, Key, colliding_source, source_hash
from trk_bench import ALLOC, CLOCK_NS, LOOKUP, READ, RELEASE, STAMP, Request, TrkBench, seed
from trk_traffic import ask, ask_all, operate, random_residence

WATCHDOG = 200_000


class Keys:
    """Fresh keys, never repeated unless asked for."""

    def __init__(self, rng):
        self.rng = rng
        self.sequence = rng.randrange(1 << 16)

    def new(self, port, kind=KIND_SYNC, domain=None, source=None, sequence=None):
        if sequence is None:
            sequence = self.sequence
            self.sequence = (self.sequence + 1) % (1 << 16)
        if domain is None:
            domain = self.rng.randrange(256)
        if source is None:
            source = self.rng.getrandbits(80)
        return Key(kind, domain, port, source, sequence)


async def started(dut, base_seed, age_limit=0):
    rng = random.Random(seed(base_seed))
    bench = TrkBench(dut, rng, age_limit=age_limit)
    await bench.start()
    return bench, rng, Keys(rng)


async def watched(body, cycles=WATCHDOG):
    await with_timeout(body, cycles * CLOCK_NS, "ns")


async def matched_entry(bench, keys, port, stamp_mask, residences=None, key=None):
    """Allocate, stamp the given ports and look the key up; returns the entry."""
    request = await ask(bench, port, ALLOC, key or keys.new(port))
    entry = request.entry
    assert entry is not None and entry.handle is not None, f"allocation refused: {request.describe()}"
    cycle = bench.cycle + 1
    for index, other in enumerate(p for p in range(NUM_PORTS) if stamp_mask >> p & 1):
        residence = residences[other] if residences else random_residence(bench.rng)
        cycle = operate(bench, other, STAMP, entry, stamp_mask, cycle, residence)
    await bench.run_until(cycle + 1)
    await ask(bench, port, LOOKUP, entry.key)
    return entry


@cocotb.test()
async def full_table(dut):
    """256 live entries, refusals of every kind while full, and reuse of a freed entry."""
    bench, rng, keys = await started(dut, 0x7D01)

    async def body():
        live = []
        for port in range(NUM_PORTS):
            for _ in range(ENTRIES // NUM_PORTS):
                live.append(Request(port, ALLOC, keys.new(port)))
        await ask_all(bench, live)
        await bench.settle()
        assert bench.model.live == ENTRIES

        # Refused for a full table, while an ambiguous key and a colliding key are told apart first
        extra = [Request(port, ALLOC, keys.new(port)) for port in range(NUM_PORTS)]
        first = live[0].key
        extra.append(Request(first.port, ALLOC, first))
        second = live[ENTRIES // NUM_PORTS].key
        extra.append(Request(second.port, ALLOC, Key(second.kind, second.domain, second.port, colliding_source(second.source, rng), second.sequence)))
        extra.append(Request(3, LOOKUP, keys.new(3)))
        await ask_all(bench, extra)
        await bench.settle()

        # Free one entry and ask for one in the cycles around the retirement
        offsets = set()
        candidates = [request for request in live if request.entry is not None and not request.entry.ambiguous]
        rng.shuffle(candidates)
        for attempt in range(24):
            target = (-1, 0, 1, -2, 2)[attempt % 5]
            entry = candidates[attempt].entry
            port = entry.key.port
            egress = (port + 1 + attempt) % NUM_PORTS
            operate(bench, egress, STAMP, entry, 1 << egress, bench.cycle + 1, random_residence(rng))
            await bench.run_until(bench.cycle + 3)
            await ask(bench, port, LOOKUP, entry.key)
            retire = operate(bench, egress, READ, entry, 1 << egress, bench.cycle + 12 + max(bench.last_wait))
            asker = (egress + 3) % NUM_PORTS
            request = Request(asker, ALLOC, keys.new(asker), not_before=retire + target - bench.last_wait[asker])
            await ask_all(bench, [request])
            offsets.add(request.handshake - retire)
            while bench.model.live < ENTRIES:
                port = rng.randrange(NUM_PORTS)
                await ask(bench, port, ALLOC, keys.new(port))
        await bench.settle()
        dut._log.info(f"allocation handshakes relative to the retiring read: {sorted(offsets)}")
        assert {-1, 0, 1} <= offsets, f"handshakes landed at {sorted(offsets)} cycles from the retirement"

        # Empty the table through lookups and reads on every port at once
        matched = list({id(request.entry): request.entry for request in live + extra if request.entry is not None and request.entry.live and not request.entry.ambiguous}.values())
        lookups = [Request(entry.key.port, LOOKUP, entry.key) for entry in matched]
        await ask_all(bench, lookups, limit=20_000)
        cycle = bench.cycle + 1
        for index, entry in enumerate(matched):
            operate(bench, index % NUM_PORTS, RELEASE, entry, 1 << (index % NUM_PORTS), cycle + index // NUM_PORTS)
        await bench.drain(watchdog=20_000)

    await watched(body())
    bench.check({"trk_refused_full": NUM_PORTS, "trk_refused_collision": 1, "trk_ambiguous": 1, "trk_alloc": ENTRIES + 24})


@cocotb.test()
async def keys_and_signatures(dut):
    """Colliding hashes, duplicate keys in both orders, sequenceId wrap, domains and kinds."""
    bench, rng, keys = await started(dut, 0x7D02)

    async def body():
        for port in range(NUM_PORTS):
            # Same signature, another key: refused, and a lookup of it does not find the live entry
            first = keys.new(port)
            other = Key(first.kind, first.domain, port, colliding_source(first.source, rng), first.sequence)
            assert source_hash(other.source) == source_hash(first.source) and other != first
            entry = (await ask(bench, port, ALLOC, first)).entry
            await ask(bench, port, ALLOC, other)
            await ask(bench, port, LOOKUP, other)
            operate(bench, port ^ 1, STAMP, entry, 1 << (port ^ 1), bench.cycle + 1, random_residence(rng))
            await bench.run_until(bench.cycle + 3)
            await ask(bench, port, LOOKUP, first)
            operate(bench, port ^ 1, READ, entry, 1 << (port ^ 1), bench.cycle + 1)
            await bench.run_until(bench.cycle + 4)
            second = (await ask(bench, port, ALLOC, other)).entry
            await ask(bench, port, LOOKUP, first)
            await ask(bench, port, LOOKUP, other)
            operate(bench, port ^ 2, RELEASE, second, 1 << (port ^ 2), bench.cycle + 1)

            # Sync A, Sync B, Follow_Up, Follow_Up: both Follow_Ups miss and A stays live
            key = keys.new(port)
            await ask(bench, port, ALLOC, key)
            await ask(bench, port, ALLOC, key)
            await ask(bench, port, LOOKUP, key)
            await ask(bench, port, LOOKUP, key)

            # Sync A, Follow_Up, Sync B, Follow_Up, with B while A's copies are still out
            key = keys.new(port)
            entry = await matched_entry(bench, keys, port, 0b1010_0101, key=key)
            await ask(bench, port, ALLOC, key)
            cycle = bench.cycle + 1
            for egress in (0, 2, 5, 7):
                cycle = operate(bench, egress, READ, entry, 0b1010_0101, cycle)
            await bench.run_until(cycle + 3)
            await ask(bench, port, LOOKUP, key)

            # The same with B after A has retired
            key = keys.new(port)
            entry = await matched_entry(bench, keys, port, 1 << (port ^ 4), key=key)
            operate(bench, port ^ 4, READ, entry, 1 << (port ^ 4), bench.cycle + 1)
            await bench.run_until(bench.cycle + 4)
            again = (await ask(bench, port, ALLOC, key)).entry
            operate(bench, port ^ 4, STAMP, again, 1 << (port ^ 4), bench.cycle + 1, random_residence(rng))
            await bench.run_until(bench.cycle + 3)
            await ask(bench, port, LOOKUP, key)
            operate(bench, port ^ 4, READ, again, 1 << (port ^ 4), bench.cycle + 1)

            # sequenceId wrap, equal sequenceIds in two domains and in both kinds
            source = rng.getrandbits(80)
            domain = rng.randrange(256)
            family = [Key(KIND_SYNC, domain, port, source, sequence) for sequence in (0xFFFE, 0xFFFF, 0x0000, 0x0001)]
            family += [Key(KIND_SYNC, domain ^ 0x5, port, source, 0xFFFF), Key(KIND_PDELAY, domain, port, source, 0xFFFF)]
            family += [Key(KIND_SYNC, domain, port, source ^ 1, 0xFFFF)]
            entries = [request.entry for request in await ask_all(bench, [Request(port, ALLOC, key) for key in family])]
            cycle = bench.cycle + 1
            for index, entry in enumerate(entries):
                operate(bench, index, STAMP, entry, 1 << index, cycle, random_residence(rng))
            await bench.run_until(cycle + 2)
            await ask_all(bench, [Request(port, LOOKUP, key) for key in reversed(family)])
            cycle = bench.cycle + 1
            for index, entry in enumerate(entries):
                operate(bench, index, READ, entry, 1 << index, cycle)
            await bench.drain(watchdog=2000)

    await watched(body())
    bench.check({"trk_refused_collision": NUM_PORTS, "trk_ambiguous": 2 * NUM_PORTS, "trk_lookup_miss": 3 * NUM_PORTS})


@cocotb.test()
async def slots_and_stale_handles(dut):
    """Reads of unstamped and read slots, releases, all ports in one cycle, and every operation on a retired entry."""
    bench, rng, keys = await started(dut, 0x7D03)

    async def body():
        for round_index in range(16):
            port = round_index % NUM_PORTS
            patterns = [random_residence(rng) for _ in range(NUM_PORTS)]
            patterns[round_index % NUM_PORTS] = (1 << 64) - 1 - round_index

            # Seven stamped slots, eight reads in one cycle
            everyone = (1 << NUM_PORTS) - 1
            unstamped = (port + 3) % NUM_PORTS
            entry = await matched_entry(bench, keys, port, everyone & ~(1 << unstamped), residences=patterns)
            cycle = bench.cycle + 2
            while not all(bench.port_free(other, cycle) for other in range(NUM_PORTS)):
                cycle += 1
            for other in range(NUM_PORTS):
                operate(bench, other, READ, entry, everyone, cycle)

            # Stale handle: every operation, some on the next cycle, some later
            for other, op in ((0, READ), (1, STAMP), (2, RELEASE), (3, READ)):
                operate(bench, (other + port) % NUM_PORTS, op, entry, everyone, cycle + 1 + rng.randint(0, 2) * other, random_residence(rng))

            # A slot read twice, a release, and a read before the stamp
            entry = await matched_entry(bench, keys, port, 0b0000_0110)
            cycle = operate(bench, 1, READ, entry, 0b0000_0110, bench.cycle + 1)
            cycle = operate(bench, 1, READ, entry, 0b0000_0110, cycle + 1)
            operate(bench, 2, RELEASE, entry, 0b0000_0110, cycle + 1)
            entry = await matched_entry(bench, keys, port, 0)
            cycle = operate(bench, 3, READ, entry, 0b0000_1000, bench.cycle + 1)
            operate(bench, 3, STAMP, entry, 0b0000_1000, cycle + 1, random_residence(rng))

            # Stamp and read of one slot in neighbouring cycles
            entry = await matched_entry(bench, keys, port, 0)
            cycle = operate(bench, 4, STAMP, entry, 1 << 4, bench.cycle + 2, patterns[4])
            operate(bench, 4, READ, entry, 1 << 4, cycle + 1)
            await bench.drain(watchdog=2000)

    await watched(body())
    bench.check({"reads stale": 16, "reads missed": 32, "trk_stale": 60})


async def race(bench, keys, rng, make, target):
    """A matched entry retires by a read in cycle t; make(entry) gives a request presented for cycle t + target."""
    port = rng.randrange(NUM_PORTS)
    egress = rng.randrange(NUM_PORTS)
    entry = await matched_entry(bench, keys, port, 1 << egress)
    retire = operate(bench, egress, READ, entry, 1 << egress, bench.cycle + 12 + max(bench.last_wait))
    request = make(entry)
    request.not_before = retire + target - bench.last_wait[request.port]
    await ask_all(bench, [request])
    await bench.run_until(retire + 2)
    return request.handshake - retire


@cocotb.test()
async def requests_beside_operations(dut):
    """Allocations and lookups of a key in the cycles around the read that retires its entry."""
    bench, rng, keys = await started(dut, 0x7D04)

    def same_key(entry):
        return Request(entry.key.port, ALLOC, entry.key)

    def colliding(entry):
        key = entry.key
        return Request(key.port, ALLOC, Key(key.kind, key.domain, key.port, colliding_source(key.source, rng), key.sequence))

    def lookup(entry):
        return Request(entry.key.port, LOOKUP, entry.key)

    async def body():
        landed = {}
        for name, make in (("same key", same_key), ("colliding key", colliding), ("lookup", lookup)):
            seen = set()
            for attempt in range(30):
                target = (-1, 0, 1, -2, 2)[attempt % 5]
                seen.add(await race(bench, keys, rng, make, target))
                if {-1, 0, 1} <= seen and attempt >= 9:
                    break
            landed[name] = sorted(seen)

        # A lookup and an allocation of one key in the cycle of a stamp on its entry
        for _ in range(8):
            port = rng.randrange(NUM_PORTS)
            key = keys.new(port)
            entry = (await ask(bench, port, ALLOC, key)).entry
            cycle = operate(bench, port, STAMP, entry, 1 << port, bench.cycle + 4 + bench.last_wait[port], random_residence(rng))
            lead = cycle - bench.last_wait[port]
            await ask_all(bench, [Request(port, LOOKUP, key, not_before=lead), Request(port, ALLOC, key, not_before=lead)])
            operate(bench, port, READ, entry, 1 << port, bench.cycle + 1)
        await bench.drain(watchdog=4000)
        dut._log.info(f"handshakes relative to the retiring read: {landed}")
        for name, seen in landed.items():
            assert {-1, 0, 1} <= set(seen), f"{name}: handshakes landed at {seen}"

    await watched(body())
    bench.check()
