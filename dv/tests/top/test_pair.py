"""One-step Sync and Delay_Req through one port pair."""

import cocotb

import regs

from topenv import run
from traffic import DOMAINS, ONE_STEP_SHAPES, one_step, ppm_rate, random_calibration, random_cf, setup_domains, summary


async def forward_shapes(env, repeats=1, domains=(0,), cf_source=None, gap=(0, 40)):
    rng = env.rng
    for _ in range(repeats):
        for shape in ONE_STEP_SHAPES:
            for source in (0, 1):
                domain = DOMAINS[rng.choice(domains)]
                cf = cf_source(rng) if cf_source else 0
                frame = one_step(env, source, shape, domain=domain, cf=cf)
                env.mac_rx.send(source, frame, lane=shape[4], gap_bytes=rng.randint(*gap))
    await env.drain()
    await env.check_counters(ports=(0, 1))
    env.log.info("checked: %s", summary(env))


@cocotb.test()
async def pair_plain(dut):
    """Every shape once each way, no calibration, rr of 1."""

    async def body(env):
        await setup_domains(env)
        await forward_shapes(env)

    await run(dut, body, 101, 40_000)


@cocotb.test()
async def pair_calibrated(dut):
    """Latencies, asymmetry, rr away from 1 and random input corrections."""

    async def body(env):
        rates = [ppm_rate(env.rng.uniform(-200, 200)) for _ in DOMAINS]
        await setup_domains(env, rates)
        await random_calibration(env, ports=(0, 1))
        env.fabric.queue_delay = (0, 60)
        env.fabric.backpressure(0.2)
        await forward_shapes(env, repeats=6, domains=range(4), cf_source=random_cf)

    await run(dut, body, 102, 200_000)


@cocotb.test()
async def pair_peer_to_peer(dut):
    """Ingress ports in p2p mode add their link delay to Syncs only."""

    async def body(env):
        await setup_domains(env, [ppm_rate(150)] * 4)
        await random_calibration(env, ports=(0, 1), p2p=True)
        env.mac_tx.withhold = 0.1
        await forward_shapes(env, repeats=3, domains=range(4), cf_source=random_cf)

    await run(dut, body, 103, 100_000)


@cocotb.test()
async def configuration_under_traffic(dut):
    """Rate ratios, calibration, port mode and the domain table change while frames come in."""

    async def body(env):
        rng = env.rng
        await setup_domains(env, [ppm_rate(50)] * 4)
        await random_calibration(env, ports=(0, 1))
        env.fabric.queue_delay = (0, 30)
        for _ in range(3):
            for shape in ONE_STEP_SHAPES:
                for source in (0, 1):
                    frame = one_step(env, source, shape, domain=DOMAINS[rng.randrange(4)], cf=random_cf(rng))
                    env.mac_rx.send(source, frame, lane=shape[4], gap_bytes=rng.randint(0, 30))

        # One register at a time, far enough apart that no frame sees two of them
        while not env.mac_rx.idle():
            await env.wait_cycles(rng.randint(60, 160))
            choice = rng.randrange(6)
            port = rng.randrange(2)
            domain = rng.randrange(4)
            if choice == 0:
                await env.write(regs.domain_rr_lo(domain), rng.getrandbits(32))
            elif choice == 1:
                await env.write(regs.rx_latency(port), rng.randrange(300 << 16))
            elif choice == 2:
                await env.write(regs.asymmetry(port), rng.randrange(-(10 << 16), 10 << 16) & 0xFFFF_FFFF)
            elif choice == 3:
                await env.write(regs.link_delay(port), rng.getrandbits(32))
            elif choice == 4:
                await env.write(regs.port_mode(port), rng.randrange(2))
            else:
                valid = not env.cfg.domains[domain].valid or rng.random() < 0.3
                await env.write(regs.domain_cfg(domain), (int(valid) << 31) | DOMAINS[domain])
        await env.drain()
        await env.check_counters(ports=(0, 1))
        env.log.info("checked: %s", summary(env))

    await run(dut, body, 104, 60_000)
