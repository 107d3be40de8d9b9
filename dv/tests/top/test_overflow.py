"""Fabric backpressure that overflows the ingress FIFO."""

import cocotb

from topenv import run
from traffic import ONE_STEP_SHAPES, one_step, setup_domains, summary

FIFO_BEATS = 49
FIFO_FRAMES = 6


def predicted(lengths):
    """Outcome of each frame that arrives while the fabric accepts nothing at all."""
    beats = frames = 0
    out = []
    for length in lengths:
        need = -(-length // 8)
        if frames == FIFO_FRAMES or beats == FIFO_BEATS:
            out.append(("dropped", 0))
        elif beats + need <= FIFO_BEATS:
            out.append(("whole", length))
            beats += need
            frames += 1
        else:
            out.append(("cut", 8 * (FIFO_BEATS - beats)))
            beats = FIFO_BEATS
            frames += 1
    return out


@cocotb.test()
async def fifo_size(dut):
    """With the fabric stopped, the FIFO keeps exactly 49 beats of at most 6 frames."""

    async def body(env):
        rng = env.rng
        await setup_domains(env)
        env.sb.allow_overflow = {0}
        env.fabric.routes = {0: 1 << 1}
        for lengths in ([64] * 8, [100] * 5, [1518], [400], [64, 1518, 64], [72, 64, 80, 64, 64, 64, 64], [392, 64]):
            first = len(env.sb.outcomes[0])
            env.fabric.hold(0, True)
            for length in lengths:
                env.mac_rx.send(0, env.plain_frame(length), lane=rng.choice((0, 4)), gap_bytes=rng.randint(0, 8))
            while not env.mac_rx.idle():
                await env.wait_cycles(16)
            await env.wait_cycles(60)
            env.fabric.hold(0, False)
            await env.drain()
            seen = env.sb.outcomes[0][first:]
            if seen != predicted(lengths):
                env.error(f"frames of {lengths} bytes with the fabric stopped: {seen}, expected {predicted(lengths)}")
        await env.check_counters(ports=(0, 1))

    await run(dut, body, 802, 60_000)


@cocotb.test()
async def ingress_overflow(dut):
    """Cut frames end with class Overflow, dropped ones are counted, later frames pass intact and in order."""

    async def body(env):
        rng = env.rng
        await setup_domains(env)
        env.sb.allow_overflow = {0}
        env.fabric.routes = {0: 1 << 1, 2: 1 << 3}

        env.fabric.hold(0, True)
        for _ in range(60):
            shape = rng.choice(ONE_STEP_SHAPES)
            env.mac_rx.send(0, one_step(env, 0, shape), lane=shape[4])
            env.mac_rx.send(2, one_step(env, 2, shape), lane=shape[4], gap_bytes=rng.randint(0, 40))
        frames = [env.plain_frame(rng.choice((64, 200, 600, 1518))) for _ in range(20)]
        for frame in frames:
            env.mac_rx.send(0, frame, lane=rng.choice((0, 4)))
        while not env.mac_rx.idle():
            await env.wait_cycles(16)
        await env.wait_cycles(40)
        env.fabric.hold(0, False)
        await env.drain(limit=40_000)
        first = env.sb.overflow_cut[0] + env.sb.overflow_dropped[0]
        env.log.info("held fabric: %d cut, %d dropped", env.sb.overflow_cut[0], env.sb.overflow_dropped[0])
        if not env.sb.overflow_cut[0]:
            env.error("no frame was cut, the FIFO never overflowed mid-frame")

        for _ in range(100):
            shape = rng.choice(ONE_STEP_SHAPES)
            env.mac_rx.send(0, one_step(env, 0, shape), lane=shape[4])
            if rng.random() < 0.3:
                env.mac_rx.send(0, env.plain_frame(rng.choice((300, 1000))), lane=0)
        env.fabric.backpressure(0.01, burst=60, ports=(0,))
        while not env.mac_rx.idle():
            await env.wait_cycles(16)
        env.fabric.backpressure(0.0, ports=(0,))
        await env.drain(limit=60_000)
        await env.check_counters(ports=(0, 1, 2, 3))
        if env.sb.overflow_cut[2] or env.sb.overflow_dropped[2]:
            env.error("port 2 overflowed although its fabric side never stalled")
        env.log.info(
            "checked: %s; overflow on port 0: %d cut, %d dropped (%d while held)",
            summary(env),
            env.sb.overflow_cut[0],
            env.sb.overflow_dropped[0],
            first,
        )

    await run(dut, body, 801, 120_000)
