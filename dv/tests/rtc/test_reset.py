"""Reset of the correction pipeline in mid-traffic."""

import random

import cocotb

from rtc_bench import RtcBench, random_port_load, seed
from rtc_cases import random_request


@cocotb.test()
async def reset_mid_traffic(dut):
    rng = random.Random(seed(0x7E06))
    bench = RtcBench(dut, rng, start_chance=1.0, max_gap=0)
    await bench.start()

    # Long reset, one-cycle reset, then one with the pipeline full and partly stalled requesters
    bench.schedule_reset(300, 306)
    bench.schedule_reset(601, 602)
    bench.schedule_reset(907, 911)
    count = 3000
    random_port_load(bench, (random_request(rng) for _ in range(count)))
    await bench.drain(watchdog=20 * count)

    dut._log.info(
        f"dropped in flight by reset {bench.dropped_by_reset}, "
        f"requests valid in the first cycle after reset {bench.valid_at_release}"
    )
    bench.check(count - bench.dropped_by_reset)
    assert bench.cases + bench.dropped_by_reset == count, "requests lost outside reset"
    assert bench.dropped_by_reset > 0 and bench.valid_at_release > 0
