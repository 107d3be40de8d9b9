"""Peer delay with lost and stray answers, PHC steps in flight, and a responder that cannot send."""

import cocotb

import regs
from pdelay_env import EXCHANGES, bring_up, exchanges, neighbors_for, report, wind_down
from test_clock import step
from topenv import run
from traffic import summary


@cocotb.test()
async def missing_and_stray_responses(dut):
    """Dropped, late, misaddressed and repeated answers, and a new responder identity."""

    async def body(env):
        rng = env.rng
        neighbors = neighbors_for(env, range(4), lambda port: port < 2)
        policies = {
            1: {"drop": True},
            3: {"turnaround_ns": (5500, 5600)},
            5: {"seq_shift": 1},
            7: {"identity_flip": 1 << 20},
            9: {"twice": True},
            11: {"responder": 0x001B_19FF_FE77_0000 << 16 | 9},
            13: {"drop": True},
        }
        for neighbor in neighbors:
            neighbor.policy = policies
        enabled = await bring_up(env, neighbors, lambda port: 4, lambda port: rng.random() < 0.5, own_interval=0)
        await exchanges(env, neighbors, enabled, count=EXCHANGES + 2)
        for neighbor in neighbors:
            counts = env.pdelay.ports[neighbor.port].counts
            env.log.info("port %d: %s", neighbor.port, dict(counts))
            if counts["pdly_timeouts"] < 4 or counts["pdly_discarded"] < 3:
                env.error(f"port {neighbor.port}: the stray answers did not reach the model as planned: {dict(counts)}")
        await wind_down(env, neighbors)
        env.log.info("checked: %s", summary(env))

    await run(dut, body, 1303, 90_000)


@cocotb.test()
async def phc_step_during_exchanges(dut):
    """PHC steps while requests and answers are in flight change neither meanLinkDelay nor neighborRateRatio."""

    async def body(env):
        rng = env.rng
        neighbors = neighbors_for(env, range(4), lambda port: True)

        # Half of the neighbors send t3 on whole nanoseconds, with no fraction in the follow-up
        for neighbor in neighbors:
            neighbor.whole_ns = neighbor.port % 2 == 0
        enabled = await bring_up(env, neighbors, lambda port: 15, lambda port: port < 2, own_interval=1700)
        steps = []

        async def during(number, request_cycle):
            # Step just after the requests leave, or while Pdelay_Resp and its follow-up are in flight
            at = request_cycle + rng.choice((env.mac_tx.rl + 30, 500, 900, 1300))
            await env.wait_cycles(max(0, at - env.cycle))
            seconds = rng.randrange(-5, 5) & ((1 << 48) - 1)
            steps.append(await step(env, seconds, rng.randrange(10**9)))

        await exchanges(env, neighbors, enabled, during=during)
        env.log.info("steps in cycles %s", steps)
        report(env, neighbors, check_ratio=True)
        await wind_down(env, neighbors)

    await run(dut, body, 1304, 90_000)


@cocotb.test()
async def responder_queue(dut):
    """With no slots granted, a port holds two requests and drops the third; both forms are answered in order."""

    async def body(env):
        neighbors = neighbors_for(env, (0, 1), lambda port: False)
        await bring_up(env, neighbors, lambda port: 0, lambda port: port == 1, own_interval=0, enable=False)
        env.mac_tx.blocked = 0x3
        for _ in range(3):
            for neighbor in neighbors:
                neighbor.request_now()
            await env.wait_cycles(40)
        await env.wait_cycles(300)
        env.mac_tx.blocked = 0
        await env.wait_cycles(400)
        await env.drain(limit=10_000)
        for neighbor in neighbors:
            port = neighbor.port
            answered = [number for number, own in neighbor.own.items() if "response" in own]
            sent = await env.read(regs.counter(port, "pdly_resp_sent"))
            discarded = await env.read(regs.counter(port, "pdly_discarded"))
            env.log.info("port %d: answers to %s of %d requests, discarded %d", port, answered, len(neighbor.own), discarded)
            if len(answered) != 2 or sent != 2 or discarded != 1:
                env.error(
                    f"port {port}: three requests against a blocked port gave {len(answered)} answers, "
                    f"pdly_resp_sent {sent}, pdly_discarded {discarded}; expected 2, 2 and 1"
                )
            first_two = list(neighbor.own)[:2]
            if answered and answered != first_two:
                env.error(f"port {port}: answered requests {answered}, expected the first two {first_two}")
        await env.check_counters(ports=(0, 1), skip=("pdly_discarded",))

    await run(dut, body, 1305, 20_000)
