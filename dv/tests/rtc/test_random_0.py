"""Random requests, part 1 of four."""

import cocotb

from rtc_random import run_random


@cocotb.test()
async def random_part_1(dut):
    await run_random(dut, base_seed=0x475200, cases=25_000)
