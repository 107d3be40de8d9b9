"""Random requests, part 2 of four."""

import cocotb

from rtc_random import run_random


@cocotb.test()
async def random_part_2(dut):
    await run_random(dut, base_seed=0x475201, cases=25_000)
