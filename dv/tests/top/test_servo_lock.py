"""Locked slave clock of use case 3 with a one-step grandmaster."""

import cocotb

from servo_env import LOCK_WATCHDOG, lock_run, ppm
from topenv import run


@cocotb.test()
async def lock_one_step(dut):
    """One-step grandmaster 100 ppm fast, link delay from LINK_DELAY of the upstream port."""

    async def body(env):
        await lock_run(env, ppm(100), two_step=False, link_ns=250, path_register=False)

    await run(dut, body, 4101, LOCK_WATCHDOG)
