"""Locked slave clock of use case 3 with a two-step grandmaster running fast."""

import cocotb

from servo_env import LOCK_WATCHDOG, lock_run, ppm
from topenv import run


@cocotb.test()
async def lock_two_step_fast(dut):
    """Two-step grandmaster 100 ppm fast over Layer 2, link delay from LINK_DELAY of the upstream port."""

    async def body(env):
        await lock_run(env, ppm(100), two_step=True, link_ns=150, path_register=False, udp=False)

    await run(dut, body, 4104, LOCK_WATCHDOG)
