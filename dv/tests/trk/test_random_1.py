"""Random traffic with aging, lost Follow_Ups and many duplicate and colliding keys."""

import cocotb

from trk_random import run_random
from trk_traffic import Mix


@cocotb.test()
async def random_duplicates_and_aging(dut):
    mix = Mix(lost=0.1, duplicate_before=0.1, duplicate_after=0.1, collision=0.1, second_follow_up=0.1, stale=0.2)
    await run_random(
        dut,
        0x7A1,
        phases=8,
        age_limit=4,
        mix=mix,
        minimum={"trk_ambiguous": 50, "trk_refused_collision": 50, "trk_aged": 50, "trk_stale": 50},
    )
