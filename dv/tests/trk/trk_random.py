"""Random traffic in phases of changing load, with a quiet check after each phase."""

import random

from cocotb.triggers import with_timeout

from trk_bench import CLOCK_NS, TrkBench, seed
from trk_traffic import Mix, Traffic

PHASE_CYCLES = 4000


async def run_random(dut, base_seed, phases, age_limit=0, mix=None, minimum=None, starts=None):
    rng = random.Random(seed(base_seed))
    bench = TrkBench(dut, rng, age_limit=age_limit)
    await bench.start()
    traffic = Traffic(bench, rng, mix or Mix())

    async def body():
        for _ in range(phases):
            pick = rng.random()
            if starts:
                traffic.mix.start = rng.choice(starts)
            elif pick < 0.3:
                traffic.mix.start = 0.3
            elif pick < 0.7:
                traffic.mix.start = rng.uniform(0.02, 0.15)
            else:
                traffic.mix.start = rng.uniform(0.002, 0.02)
            traffic.run(PHASE_CYCLES)
            await bench.run_until(bench.cycle + PHASE_CYCLES)
            await bench.drain(watchdog=4 * PHASE_CYCLES)

    await with_timeout(body(), phases * 8 * PHASE_CYCLES * CLOCK_NS, "ns")
    bench.check(minimum)
    return bench
