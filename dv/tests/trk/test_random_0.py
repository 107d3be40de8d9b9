"""Random traffic without aging, mostly unique keys."""

import cocotb

from trk_random import run_random
from trk_traffic import Mix


@cocotb.test()
async def random_no_aging(dut):
    mix = Mix(lost=0.0, duplicate_before=0.01)
    await run_random(dut, 0x7A0, phases=8, mix=mix, minimum={"trk_alloc": 2000, "trk_retired": 1500, "reads hit": 3000})
