"""Random requests, part 4 of four."""

import cocotb

from rtc_random import run_random


@cocotb.test()
async def random_part_4(dut):
    await run_random(dut, base_seed=0x475203, cases=25_000)
