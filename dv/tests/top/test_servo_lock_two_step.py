"""Locked slave clock of use case 3 with a two-step grandmaster over UDP."""

import cocotb

from servo_env import LOCK_WATCHDOG, lock_run, ppm
from topenv import run


@cocotb.test()
async def lock_two_step(dut):
    """Two-step grandmaster 100 ppm slow, path delay from SERVO_PATH_DELAY."""

    async def body(env):
        await lock_run(env, ppm(-100), two_step=True, link_ns=180, path_register=True)

    await run(dut, body, 4102, LOCK_WATCHDOG)
