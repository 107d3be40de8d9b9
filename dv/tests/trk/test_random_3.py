"""Random traffic with early reads, released copies, changed masks and stale handles."""

import cocotb

from trk_random import run_random
from trk_traffic import Mix


@cocotb.test()
async def random_slot_misuse(dut):
    mix = Mix(early_read=0.25, second_read=0.2, release=0.3, mask_change=0.4, stale=0.4, stamp_spread=8, follow_delay=(0, 10), read_spread=4)
    await run_random(
        dut,
        0x7A3,
        phases=8,
        age_limit=16,
        mix=mix,
        minimum={"reads missed": 500, "reads stale": 100, "trk_stale": 300},
    )
