"""Hardware clock events inside a residence leave the correction as the free-running time gives it."""

import cocotb

import regs
from test_clock import check_snapshot, snapshot, step, step_to_boundary
from topenv import run
from traffic import ONE_STEP_SHAPES, one_step, ppm_rate, random_calibration, setup_domains, summary

RESIDENCE_CYCLES = 400


def spanning(env, event_cycle):
    """Corrected frames whose residence contains event_cycle."""
    count = 0
    for _, slot, residence, _, _ in env.sb.corrections:
        arrival = slot - residence * 17 // (40 << 16)
        if arrival < event_cycle < slot:
            count += 1
    return count


async def stream(env, frames, event):
    """Send a steady stream from port 0 to port 1 and run event(env) while frames are inside the engine."""
    rng = env.rng
    env.fabric.queue_delay = (RESIDENCE_CYCLES, RESIDENCE_CYCLES)
    for _ in range(frames):
        shape = rng.choice(ONE_STEP_SHAPES)
        env.mac_rx.send(0, one_step(env, 0, shape, cf=rng.randrange(1 << 40)), lane=shape[4], gap_bytes=rng.randint(20, 60))
    await env.wait_cycles(RESIDENCE_CYCLES // 2)
    cycles = await event(env)
    await env.drain()
    for cycle in cycles:
        inside = spanning(env, cycle)
        if inside < 3:
            env.error(f"only {inside} frames had the event of cycle {cycle} inside their residence")
    await env.check_counters(ports=(0, 1))
    env.log.info("checked: %s, events in cycles %s", summary(env), cycles)


async def setup(env):
    await setup_domains(env, [ppm_rate(-150)] * 4)
    await random_calibration(env, ports=(0, 1))


@cocotb.test()
async def second_rollover_inside(dut):
    """The PHC rolls over to the next second while frames are inside."""

    async def body(env):
        await setup(env)

        async def event(env):
            await step_to_boundary(env, 200)
            await env.wait_cycles(200 + env.mac_tx.rl + 60)
            if len(env.pps_rises) != 1:
                env.error(f"pps_out rose in {env.pps_rises}; the rollover was not seen")
            cycle, words = await snapshot(env)
            check_snapshot(env, cycle, words)
            return env.pps_rises[-1:]

        await stream(env, 150, event)

    await run(dut, body, 1101, 40_000)


@cocotb.test()
async def step_inside(dut):
    """Steps forward and backward while frames are inside."""

    async def body(env):
        await setup(env)

        async def event(env):
            cycles = []
            for seconds, nanoseconds in ((3, 500), ((-7) & ((1 << 48) - 1), 999_000_000), (0, 123_456)):
                access = await step(env, seconds, nanoseconds)
                cycles.append(access + 2 + env.mac_tx.rl)
                await env.wait_cycles(120)
            cycle, words = await snapshot(env)
            check_snapshot(env, cycle, words)
            return cycles

        await stream(env, 150, event)

    await run(dut, body, 1102, 40_000)


@cocotb.test()
async def frequency_change_inside(dut):
    """Frequency words and slews change while frames are inside."""

    async def body(env):
        await setup(env)

        async def event(env):
            cycles = []
            for word in (0x7FFF_FFFF, 0x8000_0000, 0x0001_0000):
                access = await env.write(regs.PHC_FREQ, word)
                cycles.append(access + 2 + env.mac_tx.rl)
                await env.wait_cycles(100)
            await env.write(regs.PHC_SLEW_WORD, 0xF000_0000)
            access = await env.write(regs.PHC_SLEW_CYCLES, 150)
            cycles.append(access + 2 + env.mac_tx.rl)
            await env.wait_cycles(160)
            cycle, words = await snapshot(env)
            check_snapshot(env, cycle, words)
            return cycles

        await stream(env, 150, event)

    await run(dut, body, 1103, 40_000)
