"""Random traffic that keeps the table at its limit of 256 live entries."""

import cocotb

from trk_random import run_random
from trk_traffic import Mix


@cocotb.test()
async def random_full_table(dut):
    mix = Mix(late=0.4, late_delay=(2000, 4000), live_cap=400, follow_delay=(800, 2000))
    await run_random(dut, 0x7A2, phases=6, mix=mix, starts=(0.3, 0.1), minimum={"trk_refused_full": 100, "trk_alloc": 1500})
