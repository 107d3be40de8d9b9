"""Random traffic from all ports under changing contention."""

import random

from rtc_bench import RtcBench, random_port_load, seed
from rtc_cases import random_request

BLOCK = 1000


async def run_random(dut, base_seed, cases):
    """Answer cases random requests in blocks, each block under its own load."""
    rng = random.Random(seed(base_seed))
    bench = RtcBench(dut, rng)
    await bench.start()

    for start in range(0, cases, BLOCK):
        load = rng.random()
        if load < 0.4:
            bench.start_chance, bench.max_gap = 1.0, 0
        elif load < 0.8:
            bench.start_chance, bench.max_gap = rng.uniform(0.2, 1.0), rng.randint(0, 4)
        else:
            bench.start_chance, bench.max_gap = rng.uniform(0.02, 0.3), rng.randint(0, 16)
        count = min(BLOCK, cases - start)
        random_port_load(bench, (random_request(rng) for _ in range(count)))
        await bench.drain(watchdog=60 * count)

    bench.check(cases)
