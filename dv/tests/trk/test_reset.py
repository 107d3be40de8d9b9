"""Reset of the tracker in mid-traffic, with a full table and requests waiting at release."""

import random

import cocotb
from cocotb.triggers import with_timeout

from tracker import ENTRIES, NUM_PORTS
from trk_bench import ALLOC, CLOCK_NS, Request, TrkBench, seed
from trk_traffic import Mix, Traffic, ask_all
from test_directed import Keys


@cocotb.test()
async def reset_mid_traffic(dut):
    rng = random.Random(seed(0x7E51))
    bench = TrkBench(dut, rng, age_limit=3)
    await bench.start()
    traffic = Traffic(bench, rng, Mix(start=0.2, duplicate_before=0.05, collision=0.05, lost=0.05))
    keys = Keys(rng)

    async def body():
        # Long reset, the shortest reset the top's synchronizer gives (two edges), and one with answers and
        # reads in flight
        traffic.run(6000)
        bench.schedule_reset(bench.cycle + 1500, bench.cycle + 1506)
        bench.schedule_reset(bench.cycle + 3001, bench.cycle + 3003)
        bench.schedule_reset(bench.cycle + 4507, bench.cycle + 4511)
        await bench.run_until(bench.cycle + 6000)
        await bench.drain(watchdog=20_000)

        # Reset with a full table, then the table is empty and takes 256 new entries
        traffic.mix.start = 0.0
        await ask_all(bench, [Request(port, ALLOC, keys.new(port)) for port in range(NUM_PORTS) for _ in range(ENTRIES // NUM_PORTS)], limit=20_000)
        await bench.settle()
        release = bench.cycle + 5
        bench.schedule_reset(release - 2, release)
        await bench.run_until(release - 1)
        for port in range(NUM_PORTS):
            bench.submit(Request(port, ALLOC, keys.new(port), not_before=release))
        await bench.run_until(release + 3)
        await bench.drain(watchdog=4000)
        await ask_all(bench, [Request(port, ALLOC, keys.new(port)) for port in range(NUM_PORTS) for _ in range(ENTRIES // NUM_PORTS - 1)], limit=20_000)
        await bench.settle()
        assert bench.model.live == ENTRIES, f"{bench.model.live} live after refilling"

    await with_timeout(body(), 200_000 * CLOCK_NS, "ns")
    bench.check({"resets": 4, "requests valid in the first cycle after reset": 1, "trk_alloc": 600})
