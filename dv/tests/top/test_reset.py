"""Reset in mid-traffic, with a frame and an APB access in the first cycle after release."""

import cocotb
from cocotb.triggers import FallingEdge

import engine
import regs
from engine import NUM_PORTS
from frames import SYNC
from test_all_ports import mixed_frame, random_mask
from topenv import TestFailure, run
from traffic import DOMAINS, ONE_STEP_SHAPES, one_step, ppm_rate, random_calibration, setup_domains, summary


async def configure(env):
    await setup_domains(env, [ppm_rate(env.rng.uniform(-100, 100)) for _ in DOMAINS])
    await random_calibration(env)


def start_traffic(env, frames_per_port):
    rng = env.rng
    env.fabric.route = lambda source, record, data: random_mask(rng, source)
    for _ in range(frames_per_port):
        for port in range(NUM_PORTS):
            frame, lane = mixed_frame(env, port)
            env.mac_rx.send(port, frame, lane=lane, gap_bytes=rng.randint(0, 100))


async def reset_with_first_cycle_traffic(env, length):
    """Reset for length cycles; the release brings an APB read, receive frames and fabric frames in cycle 0."""
    rng = env.rng
    dut = env.dut
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await env.wait_cycles(length)

    # Frames that start in cycle 0 on every receive port
    for port in range(NUM_PORTS):
        shape = rng.choice(ONE_STEP_SHAPES)
        env.mac_rx.send(port, one_step(env, port, shape), lane=shape[4], at_ready=True)

    # Fabric frames waiting before release: half of the ports first get the tail of a frame with no metadata
    env.fabric.route = None
    env.fabric.routes = {}
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    ingress_config = engine.Config()
    ingress_config.domains[0].valid = True
    for port in range(NUM_PORTS):
        if port % 2:
            env.fabric.send_raw(port, env.plain_frame(64)[:40], 0)
        frame = env.ptp_frame(port, SYNC, cf=rng.randrange(1 << 40))
        record = engine.ingress(frame, port ^ 1, False, 0, 0, 0, ingress_config).record
        env.fabric.send_raw(port, frame, (1 << engine.META_BITS) | (engine.pack_record(record) << NUM_PORTS) | (1 << port))
        env.sb.fabric_sent(port, frame, record)

    value, slverr, cycle = await env.apb.access(regs.ID, limit=64)
    if cycle != 0 or value != engine.ENGINE_ID or slverr:
        env.error(f"APB read pending over reset completed in cycle {cycle} with {value:#x} slverr {slverr}")


@cocotb.test()
async def reset_mid_traffic(dut):
    """Three resets of different lengths under traffic on every port; the engine comes back clean each time."""

    async def body(env):
        rng = env.rng
        await configure(env)
        env.fabric.queue_delay = (0, 80)
        env.fabric.backpressure(0.1)
        for length in (6, 1, 3, 2, 9):
            start_traffic(env, 40)
            await env.wait_cycles(rng.randint(300, 1200))
            await reset_with_first_cycle_traffic(env, length)
            if env.reset_count == 0:
                raise TestFailure("engine_ready did not fall")

            # The first frames see the reset configuration, so the table is loaded only once they are in
            for _ in range(200):
                if not any(env.sb.rx) and env.mac_rx.idle():
                    break
                await env.wait_cycles(1)
            await configure(env)
            env.fabric.queue_delay = (0, 80)
            start_traffic(env, 20)
            await env.drain(limit=40_000)
            await env.check_counters()
            env.log.info("after reset of %d cycles: %s", length, summary(env))

    await run(dut, body, 1001, 300_000)
