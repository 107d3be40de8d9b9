"""Aging of entries whose Follow_Up never comes, and aging turned off."""

import cocotb

from tracker import NUM_PORTS, TICK_CYCLES
from trk_bench import ALLOC, LOOKUP, READ, RELEASE, STAMP, Request
from trk_traffic import ask_all, operate, random_residence
from test_directed import matched_entry, started, watched

LIMIT = 2


@cocotb.test()
async def aging_window(dut):
    """Entries allocated at every phase of a tick age out inside their window and never before it."""
    bench, rng, keys = await started(dut, 0x7A61, age_limit=LIMIT)

    async def body():
        # Unmatched and ambiguous entries allocated at every phase of a tick, matched ones between them
        start = bench.cycle + 2
        lost = []
        for index in range(72):
            port = index % NUM_PORTS
            key = keys.new(port)
            lost.append(bench.submit(Request(port, ALLOC, key, not_before=start + 4 * index)))
            if index % 6 == 0:
                bench.submit(Request(port, ALLOC, key, not_before=start + 4 * index + 1))
        matched = []
        while bench.cycle < start + TICK_CYCLES + 40:
            port = rng.randrange(NUM_PORTS)
            mask = 0b11 << (port & 6)
            entry = await matched_entry(bench, keys, port, mask)
            operate(bench, port & 6, READ, entry, mask, bench.cycle + 1)
            if rng.random() < 0.5:
                operate(bench, (port & 6) + 1, RELEASE, entry, mask, bench.cycle + 2)
            matched.append(entry)
        await bench.run_until(start + 4 * 72 + 30)
        lost = [request.entry for request in lost]
        ambiguous = [entry for entry in lost if entry.ambiguous]

        # Before the first window opens nothing may have aged
        first = min(entry.allocated for entry in lost + matched)
        await bench.run_until(first + LIMIT * TICK_CYCLES - 2 * 10 - 12)
        await bench.settle()

        # After the last window closes every unfinished entry is gone
        last = max(entry.allocated for entry in lost + matched)
        await bench.run_until(last + (LIMIT + 2) * TICK_CYCLES + 8)
        await bench.settle()
        assert not bench.model.live, f"{bench.model.live} entries still live in the model"

        # Aged keys miss, aged handles are stale, and the keys can be allocated again
        gone = lost + [entry for entry in matched if entry.end == "aged"]
        assert len(ambiguous) == 12
        await ask_all(bench, [Request(entry.key.port, LOOKUP, entry.key) for entry in gone[:24]])
        cycle = bench.cycle + 1
        for index, entry in enumerate(gone[:24]):
            operate(bench, index % NUM_PORTS, (STAMP, READ, RELEASE)[index % 3], entry, 1 << (index % NUM_PORTS), cycle, random_residence(rng))
        await bench.run_until(cycle + 8)
        await ask_all(bench, [Request(entry.key.port, ALLOC, entry.key) for entry in gone[:24]])
        await bench.drain(watchdog=4000)

    await watched(body(), 40_000)
    bench.check({"trk_aged": 72, "trk_stale": 10, "trk_ambiguous": 12})


@cocotb.test()
async def aging_off(dut):
    """With a limit of 0 an unmatched entry stays live however long it waits."""
    bench, rng, keys = await started(dut, 0x7A62, age_limit=0)

    async def body():
        requests = [Request(port, ALLOC, keys.new(port)) for port in range(NUM_PORTS) for _ in range(4)]
        await ask_all(bench, requests)
        await bench.run_until(bench.cycle + 12 * TICK_CYCLES)
        await bench.settle()
        await ask_all(bench, [Request(request.key.port, LOOKUP, request.key) for request in requests])
        cycle = bench.cycle + 1
        for index, request in enumerate(requests):
            operate(bench, index % NUM_PORTS, RELEASE, request.entry, 1 << (index % NUM_PORTS), cycle + index // NUM_PORTS)
        await bench.drain(watchdog=2000)

        # The limit goes up from 0 on an empty table, and the same keys now age
        bench.set_age_limit(1)
        requests = [Request(port, ALLOC, keys.new(port)) for port in range(NUM_PORTS) for _ in range(2)]
        await ask_all(bench, requests)
        await bench.run_until(bench.cycle + 4 * TICK_CYCLES)
        await bench.settle()

    await watched(body(), 20_000)
    bench.check({"trk_retired": 32, "trk_aged": 16})
