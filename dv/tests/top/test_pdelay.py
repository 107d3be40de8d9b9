"""Peer delay on every port against neighbors with their own clocks and links of 20 to 500 ns."""

import cocotb

from engine import NUM_PORTS
from pdelay_env import background, bring_up, exchanges, neighbors_for, report, wind_down
from topenv import run
from traffic import summary


@cocotb.test()
async def one_step_neighbors(dut):
    """One-step neighbors on all ports; the engine answers in both forms and keeps neighborRateRatio at 1."""

    async def body(env):
        rng = env.rng
        neighbors = neighbors_for(env, range(NUM_PORTS), lambda port: False)
        enabled = await bring_up(env, neighbors, lambda port: rng.randint(0, 15), lambda port: port % 2 == 1)
        await exchanges(env, neighbors, enabled)
        report(env, neighbors, check_ratio=False)
        for neighbor in neighbors:
            if env.pdelay.ports[neighbor.port].requester.nrr_valid:
                env.error(f"port {neighbor.port}: a ratio was measured from one-step responses")
        await wind_down(env, neighbors)
        env.log.info("checked: %s", summary(env))

    await run(dut, body, 1301, 90_000)


@cocotb.test()
async def two_step_neighbors(dut):
    """Two-step neighbors on all ports with fabric traffic; link delay within 0.5 ns, rate within 0.2 ppm."""

    async def body(env):
        neighbors = neighbors_for(env, range(NUM_PORTS), lambda port: True)

        # Half of the neighbors send t3 on whole nanoseconds, with no fraction in the follow-up
        for neighbor in neighbors:
            neighbor.whole_ns = neighbor.port % 2 == 0
        enabled = await bring_up(env, neighbors, lambda port: 15, lambda port: port % 4 < 2)
        feeder = background(env, range(NUM_PORTS), 600)
        await exchanges(env, neighbors, enabled)
        feeder.cancel()
        report(env, neighbors, check_ratio=True)
        await wind_down(env, neighbors)
        env.log.info("checked: %s", summary(env))

    await run(dut, body, 1302, 90_000)
