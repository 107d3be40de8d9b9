"""Links going down with frames in flight, and a fan-out with one link down."""

import cocotb
from cocotb.triggers import Combine

import engine
from engine import NUM_PORTS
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


async def flap(env, port, rounds):
    """Falls at random cycles and rises planned on the next frame's handover, up to two cycles ahead of it."""
    rng = env.rng
    for index in range(rounds):
        await env.wait_cycles(rng.randint(40, 90))
        env.plan_link(port, False, env.cycle + 1)

        await env.wait_cycles(rng.randint(15, 40))
        # The handover list keeps only its last entries, so wait on a cycle and not on its length
        history = env.handovers[port]
        before = history[-1][0] if history else -1
        while not history or history[-1][0] <= before or history[-1][0] < env.cycle - 1:
            await env.wait_cycles(1)
        handover, length = env.handovers[port][-1]
        following = handover + (length + 7) // 8
        env.plan_link(port, True, max(env.cycle + 1, following - index % 3))


@cocotb.test()
async def link_window_edges(dut):
    """Frames queued back to back meet link_up edges on three ports; each outcome outside the window is exact."""
    ports = (1, 3, 5)

    async def body(env):
        rng = env.rng
        await env.wait_cycles(8)
        for _ in range(700):
            for port in ports:
                frame = env.plain_frame(rng.choice((64, 64, 72, 96)))
                record = engine.ingress(frame, port ^ 1, False, 0, 0, 0, env.cfg).record
                record.dest_mask = 1 << port
                env.fabric.push(port, frame, record, (engine.pack_record(record) << NUM_PORTS) | (1 << port))

        await Combine(*(cocotb.start_soon(flap(env, port, 24)) for port in ports))
        await env.drain(limit=60_000)
        await env.check_counters(ports=ports)

        # Window edges on both sides
        wanted = [
            ("fall", 1, "sent"),
            ("fall", 3, "discarded"),
            ("rise", 0, "discarded"),
            ("rise", 2, "sent"),
        ]
        hit = {key: [port for port in ports if env.sb.link_cover[port][key]] for key in wanted}
        env.log.info("window coverage %s, discarded %s", hit, [env.sb.discarded[port] for port in ports])
        for key, where in hit.items():
            if len(where) < 2:
                env.error(f"link window position {key} reached on ports {where}, expected two ports at least")

    await run(dut, body, 703, 200_000)
