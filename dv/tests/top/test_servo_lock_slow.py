"""Locked slave clock of use case 3 with a one-step grandmaster running slow."""

import cocotb

from servo_env import LOCK_WATCHDOG, lock_run, ppm
from topenv import run


@cocotb.test()
async def lock_one_step_slow(dut):
    """One-step grandmaster 100 ppm slow over UDP, path delay from SERVO_PATH_DELAY."""

    async def body(env):
        await lock_run(env, ppm(-100), two_step=False, link_ns=120, path_register=True, udp=True)

    await run(dut, body, 4103, LOCK_WATCHDOG)
