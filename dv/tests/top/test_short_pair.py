"""Control outputs known after reset release, and a short run of one-step and two-step frames through ports 0 and 1."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, with_timeout

from engine import NUM_PORTS
from frames import DELAY_REQ, SYNC
from topenv import CLOCK_PS, TestFailure, TopEnv, resolved, seed
from traffic import DOMAINS, ONE_STEP_SHAPES, one_step, ppm_rate, random_calibration, random_cf, setup_domains, summary
from two_step_env import Pair, run, source_identity

# Cycles after cycle 0 in which the control outputs are still checked
KNOWN_CYCLES = 64

# Rising edges that sample rst_n high up to and including the one that raises engine_ready
READY_EDGE = 3

CONTROL_OUTPUTS = ["engine_ready", "pready", "pslverr", "irq", "pps_out", "mac_tx_tvalid"]
CONTROL_OUTPUTS += [f"fab_rx{port}_tvalid" for port in range(NUM_PORTS)]
CONTROL_OUTPUTS += [f"fab_tx{port}_tready" for port in range(NUM_PORTS)]

# Sync and Delay_Req, over Layer 2 and UDP, with and without VLAN tags, on both start lanes
SHORT_SHAPES = [
    shape
    for shape in ONE_STEP_SHAPES
    if (shape[0], shape[1], shape[2], len(shape[3]), shape[4]) in {
        (SYNC, False, 0, 0, 0),
        (DELAY_REQ, False, 1, 0, 4),
        (SYNC, True, 2, 4, 4),
        (DELAY_REQ, True, 0, 0, 0),
    }
]


async def watch_control_outputs(env, problems):
    """Check the control outputs at every falling edge from the first rising edge that samples rst_n high."""
    dut = env.dut
    edges = 0
    while edges < READY_EDGE + KNOWN_CYCLES:
        await RisingEdge(dut.clk)
        if resolved(dut.rst_n) != 1:
            if edges:
                problems.append(f"rst_n fell again after {edges} edges")
                return
            continue
        edges += 1
        await FallingEdge(dut.clk)
        await ReadOnly()
        cycle = edges - READY_EDGE
        for name in CONTROL_OUTPUTS:
            value = getattr(dut, name).value
            if not value.is_resolvable:
                problems.append(f"cycle {cycle}: {name} reads {value}")
        ready = resolved(dut.engine_ready)
        if ready is not None and ready != int(cycle >= 0):
            problems.append(f"cycle {cycle}: engine_ready reads {ready}")


@cocotb.test()
async def known_after_reset(dut):
    """From an unknown start, every control output is known from reset release on, and engine_ready rises in cycle 0."""
    env = TopEnv(dut, seed(0x6A7E0))
    problems = []
    watch = cocotb.start_soon(watch_control_outputs(env, problems))

    async def whole():
        await env.start()
        await watch
        env.finish()

    await with_timeout(whole(), (READY_EDGE + KNOWN_CYCLES + 200) * CLOCK_PS, "ps")
    if problems:
        raise TestFailure(f"{len(problems)} problems, first: " + "; ".join(problems[:8]))
    env.log.info(
        "%d control outputs known in every cycle from cycle %d through cycle %d",
        len(CONTROL_OUTPUTS), 1 - READY_EDGE, KNOWN_CYCLES - 1,
    )


@cocotb.test()
async def one_and_two_step(dut):
    """Register setup of ports 0 and 1, four one-step shapes each way, then a two-step Sync and Follow_Up each way."""

    async def body(env):
        rng = env.rng
        await setup_domains(env, [ppm_rate(rng.uniform(-200, 200)) for _ in DOMAINS])
        await random_calibration(env, ports=(0, 1))

        # One-step
        for shape in SHORT_SHAPES:
            for port in (0, 1):
                frame = one_step(env, port, shape, domain=rng.choice(DOMAINS), cf=random_cf(rng))
                env.mac_rx.send(port, frame, lane=shape[4], gap_bytes=rng.randint(0, 40))
        await env.drain()

        # Two-step
        for port in (0, 1):
            shape = rng.choice(SHORT_SHAPES)
            pair = Pair(
                port,
                rng.choice(DOMAINS),
                rng.randrange(1 << 16),
                source_identity(rng, port),
                udp=shape[1],
                vlans=tuple(rng.randint(1, 4094) for _ in range(shape[2])),
                sync_cf=random_cf(rng),
                follow_cf=random_cf(rng),
                mask=1 << (port ^ 1),
            )
            env.send_pair_part(pair, False, gap_bytes=rng.randint(0, 40))
            env.send_pair_part(pair, True, gap_bytes=rng.randint(0, 40))
        await env.drain()

        await env.check_counters(ports=(0, 1))
        await env.check_tracker()
        env.log.info("checked: %s", summary(env))

    await run(dut, body, 0x6A7E1, 20_000)
