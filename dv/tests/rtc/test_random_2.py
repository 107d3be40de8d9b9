"""Random requests, part 3 of four."""

import cocotb

from rtc_random import run_random


@cocotb.test()
async def random_part_3(dut):
    await run_random(dut, base_seed=0x475202, cases=25_000)
