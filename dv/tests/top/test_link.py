"""Links going down with frames in flight, and a fan-out with one link down."""

import cocotb

from frames import SYNC
from topenv import run
from traffic import ONE_STEP_SHAPES, one_step, ppm_rate, random_calibration, setup_domains, summary


@cocotb.test()
async def link_down_in_flight(dut):
    """Frames toward a port whose link drops are sent or discarded whole, and counted."""

    async def body(env):
        rng = env.rng
        await setup_domains(env, [ppm_rate(80)] * 4)
        await random_calibration(env, ports=(0, 1, 2, 3))
        env.fabric.routes = {0: 1 << 1, 2: 1 << 1, 3: 1 << 2}
        env.fabric.queue_delay = (0, 20)
        for _ in range(400):
            for source in (0, 2, 3):
                shape = rng.choice(ONE_STEP_SHAPES)
                env.mac_rx.send(source, one_step(env, source, shape), lane=shape[4], gap_bytes=rng.randint(0, 60))

        for _ in range(16):
            await env.wait_cycles(rng.randint(80, 500))
            env.set_link(1, False)
            if rng.random() < 0.5:
                env.set_link(2, False)
            await env.wait_cycles(rng.randint(1, 200))
            env.set_link(1, True)
            env.set_link(2, True)
        await env.drain(limit=60_000)
        await env.check_counters(ports=(0, 1, 2, 3))
        discarded = env.sb.discarded[1] + env.sb.discarded[2]
        env.log.info("checked: %s, discarded %s", summary(env), env.sb.discarded[:4])
        if not discarded:
            env.error("no frame was discarded; the link never dropped under traffic")

    await run(dut, body, 701, 200_000)


@cocotb.test()
async def fan_out_one_link_down(dut):
    """A Sync fanned out to seven ports while one link is down reaches the other six corrected."""

    async def body(env):
        rng = env.rng
        await setup_domains(env, [ppm_rate(-37)] * 4)
        await random_calibration(env)
        env.fabric.routes = {0: 0xFE}
        env.set_link(3, False)
        await env.wait_cycles(8)
        for _ in range(30):
            shape = rng.choice([s for s in ONE_STEP_SHAPES if s[0] == SYNC])
            env.mac_rx.send(0, one_step(env, 0, shape, cf=rng.randrange(1 << 32)), lane=shape[4], gap_bytes=rng.randint(0, 300))
        await env.drain(limit=60_000)
        await env.check_counters()
        env.log.info("checked: %s, discarded %s", summary(env), env.sb.discarded)
        if env.sb.discarded[3] != 30 or sum(env.sb.discarded) != 30:
            env.error(f"discards per port {env.sb.discarded}, expected 30 on port 3 only")

    await run(dut, body, 702, 60_000)
