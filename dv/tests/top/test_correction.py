"""Directed corrections: input limits, saturation, rounding ties, poison cases and peer-to-peer ports."""

import cocotb

from correction import CF_MAX, CF_MIN
from frames import DELAY_REQ, PDELAY_REQ, PDELAY_RESP, SYNC
from topenv import run
from traffic import DOMAINS, ONE_STEP_SHAPES, one_step, ppm_rate, setup_domains, summary

CF_CASES = [
    0,
    -1,
    -(1 << 16),
    -(1 << 40),
    CF_MIN,
    CF_MIN + 1,
    CF_MIN + (1 << 32),
    CF_MAX,
    CF_MAX - 1,
    CF_MAX - (1 << 20),
    CF_MAX - (1 << 36),
    CF_MAX - (1 << 44),
    (1 << 62),
]


async def send_each(env, pairs, lanes=(0, 4), source=0):
    """Send (shape, domain index, cf) cases from source to its partner port."""
    rng = env.rng
    for shape, domain, cf in pairs:
        frame = one_step(env, source, shape, domain=DOMAINS[domain], cf=cf)
        env.mac_rx.send(source, frame, lane=rng.choice(lanes), gap_bytes=rng.randint(0, 100))
    await env.drain()


@cocotb.test()
async def input_limits(dut):
    """Negative inputs, inputs at both limits, and sums that saturate."""

    async def body(env):
        rng = env.rng
        await setup_domains(env, [1 << 40, ppm_rate(200), ppm_rate(-200), 1 << 40])
        await env.set_port(0, p2p=True, link_delay=0xFFFF_FFFF)
        env.fabric.queue_delay = (0, 400)
        cases = []
        for cf in CF_CASES:
            for domain in range(3):
                cases.append((rng.choice(ONE_STEP_SHAPES), domain, cf))
        await send_each(env, cases)
        await env.check_counters(ports=(0, 1))
        saturated = env.expected_counts[1]["tx_saturated"]
        env.log.info("checked: %s, saturated %d", summary(env), saturated)
        if not saturated:
            env.error("no correction saturated; the case list does not reach the limit")

    await run(dut, body, 501, 40_000)


@cocotb.test()
async def rounding_ties(dut):
    """rr of 0.5 and 1.25 put exact halves in the product; both parities are covered."""

    async def body(env):
        rng = env.rng
        await setup_domains(env, [1 << 39, (1 << 40) + (1 << 38), 3 * (1 << 39) - 1, (1 << 40) - 1])
        env.fabric.queue_delay = (0, 30)
        cases = [(rng.choice(ONE_STEP_SHAPES), index % 4, rng.randrange(-(1 << 20), 1 << 20)) for index in range(400)]
        await send_each(env, cases)
        ties = {0: 0, 1: 0}
        for _, _, residence, value, exact in env.sb.corrections:
            if exact.denominator == 2:
                ties[(exact.numerator // 2) & 1] += 1
        env.log.info("checked: %s, ties above an even / odd integer: %s", summary(env), ties)
        if not ties[0] or not ties[1]:
            env.error(f"rounding ties of both parities not reached: {ties}")
        await env.check_counters(ports=(0, 1))

    await run(dut, body, 502, 120_000)


@cocotb.test()
async def poison_cases(dut):
    """Missing stamps, negative residences and rate ratios outside their range poison the frame."""

    async def body(env):
        rng = env.rng
        await setup_domains(env, [(1 << 39) - 1, 3 * (1 << 39), 0, (1 << 42) - 1])
        cases = [(rng.choice(ONE_STEP_SHAPES), domain, rng.randrange(1 << 30)) for domain in range(4) for _ in range(3)]
        await send_each(env, cases)

        await setup_domains(env, [1 << 39, 3 * (1 << 39) - 1, 1 << 40, 1 << 40])
        for age in (15, 16, 17, 100, 255):
            frame = one_step(env, 0, rng.choice(ONE_STEP_SHAPES), domain=DOMAINS[2])
            env.mac_rx.send(0, frame, lane=rng.choice((0, 4)), age=age)
        cases = [(rng.choice(ONE_STEP_SHAPES), domain, 0) for domain in (0, 1)]
        await send_each(env, cases)

        await env.set_port(0, asymmetry=(1 << 31) - 1)
        env.fabric.queue_delay = (0, 2000)
        cases = [(rng.choice(ONE_STEP_SHAPES), 2, 0) for _ in range(12)]
        await send_each(env, cases)
        await env.check_counters(ports=(0, 1))
        poisoned = env.expected_counts[1]["tx_poisoned"]
        env.log.info("checked: %s", summary(env))
        if poisoned < 20:
            env.error(f"only {poisoned} frames poisoned; the cases do not reach their limits")

    await run(dut, body, 503, 60_000)


@cocotb.test()
async def peer_to_peer_ports(dut):
    """Pdelay messages are consumed on p2p ports and corrected elsewhere; Syncs take the link delay."""

    async def body(env):
        rng = env.rng
        await setup_domains(env, [ppm_rate(-120)] * 4)
        await env.set_port(0, p2p=True, link_delay=rng.randrange(1 << 32))
        await env.set_port(2, p2p=False)
        env.fabric.routes = {0: 1 << 1, 2: 1 << 3}
        for source in (0, 2):
            for msg in (SYNC, DELAY_REQ, PDELAY_REQ, PDELAY_RESP):
                for shape in rng.sample(ONE_STEP_SHAPES, 6):
                    frame = env.ptp_frame(source, msg, udp=shape[1], vlans=shape[2], ip_options=shape[3], cf=rng.randrange(1 << 40))
                    env.mac_rx.send(source, frame, lane=shape[4], gap_bytes=rng.randint(0, 50))
        await env.drain()
        await env.check_counters(ports=(0, 1, 2, 3))
        env.log.info("checked: %s", summary(env))

    await run(dut, body, 504, 40_000)
