"""One-step forwarding on all eight ports at once, with fan-out and fabric disturbances."""

import cocotb

from engine import NUM_PORTS
from frames import (
    ANNOUNCE,
    DELAY_RESP,
    FOLLOW_UP,
    PDELAY_REQ,
    PDELAY_RESP,
    SYNC,
    TWO_STEP_FLAG,
    UDP_GENERAL,
    FrameSpec,
    ptp_message,
)
from topenv import run
from traffic import DOMAINS, ONE_STEP_SHAPES, one_step, ppm_rate, random_calibration, random_cf, setup_domains, summary


def random_mask(rng, source):
    others = [port for port in range(NUM_PORTS) if port != source]
    pick = rng.random()
    if pick < 0.6:
        chosen = [rng.choice(others)]
    elif pick < 0.9:
        chosen = rng.sample(others, rng.randint(2, 3))
    else:
        chosen = others
    mask = 0
    for port in chosen:
        mask |= 1 << port
    return mask


def mixed_frame(env, port):
    """A frame of the usual mix: mostly one-step event messages, some of everything else."""
    rng = env.rng
    shape = rng.choice(ONE_STEP_SHAPES)
    _, udp, vlans, options, lane = shape
    domain = DOMAINS[rng.randrange(len(DOMAINS))]
    pick = rng.random()
    if pick < 0.65:
        return one_step(env, port, shape, domain=domain, cf=random_cf(rng)), lane
    if pick < 0.75:
        msg = rng.choice((PDELAY_REQ, PDELAY_RESP))
        return env.ptp_frame(port, msg, udp=udp, vlans=vlans, ip_options=options, domain=domain, cf=random_cf(rng)), lane
    if pick < 0.82:
        msg, flags = rng.choice(((SYNC, TWO_STEP_FLAG), (FOLLOW_UP, 0), (PDELAY_RESP, TWO_STEP_FLAG)))
        return env.ptp_frame(port, msg, udp=udp, vlans=vlans, domain=domain, flags=flags), lane
    if pick < 0.88:
        msg = rng.choice((ANNOUNCE, DELAY_RESP))
        ptp = ptp_message(msg, seq_id=env.next_sequence(), domain=domain)
        return FrameSpec(ptp=ptp, udp=udp, udp_port=UDP_GENERAL, vlans=[5] * vlans).build(), lane
    if pick < 0.94:
        return one_step(env, port, shape, domain=200), lane
    return env.plain_frame(rng.choice((64, 64, 128, 300, 1518))), lane


async def random_traffic(env, frames_per_port, gap=(0, 200)):
    rng = env.rng
    env.fabric.route = lambda source, record, data: random_mask(rng, source)
    for _ in range(frames_per_port):
        for port in range(NUM_PORTS):
            frame, lane = mixed_frame(env, port)
            env.mac_rx.send(port, frame, lane=lane, gap_bytes=rng.randint(*gap))
    await env.drain(limit=300_000)
    await env.check_counters()
    env.log.info("checked: %s", summary(env))


@cocotb.test()
async def all_ports_mixed(dut):
    """Random mix on every port with fan-out, queueing, backpressure and grant gaps."""

    async def body(env):
        rng = env.rng
        await setup_domains(env, [ppm_rate(rng.uniform(-200, 200)) for _ in DOMAINS])
        await random_calibration(env)
        env.fabric.queue_delay = (0, 120)
        env.fabric.backpressure(0.0125, burst=4)
        env.mac_tx.withhold = 0.05
        env.mac_rx.bubble = 0.03
        await random_traffic(env, 200)

    await run(dut, body, 401, 400_000)


@cocotb.test()
async def all_ports_fabric_edits(dut):
    """The fabric retags VLANs and damages some FCS values; bad frames keep exactly their error."""

    async def body(env):
        rng = env.rng
        await setup_domains(env, [ppm_rate(rng.uniform(-200, 200)) for _ in DOMAINS])
        await random_calibration(env)
        env.fabric.retag = 0.3
        env.fabric.corrupt_fcs = 0.1
        env.fabric.queue_delay = (0, 40)
        await random_traffic(env, 100)

    await run(dut, body, 402, 250_000)
