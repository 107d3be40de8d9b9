"""A two-step neighbour that withholds its Pdelay_Resp_Follow_Up, or sends it after the exchange timed out."""

import cocotb

import regs
from pdelay import TIMEOUT_MARGIN
from pdelay_env import Neighbor, check_measurements, enable_requesters, pump, set_identity, set_requester
from test_irq import Irq
from topenv import run
from traffic import random_calibration, setup_domains

PORT = 3
INTERVAL = 3000
TIMEOUT = 1000
EXCHANGES = 7

# Follow-ups of these requests are withheld or late; the others complete, so that a measurement is in force
BROKEN = (2, 4, 5)
LATE_FOLLOW_UP_NS = (3300, 3500)


async def broken_follow_ups(dut, policy, seed_value):
    async def body(env):
        rng = env.rng
        irq = Irq(env)
        await setup_domains(env)
        await random_calibration(env, ports=[PORT], p2p=True)
        await set_identity(env)
        await set_requester(env, PORT, INTERVAL, TIMEOUT, udp=rng.random() < 0.5, avg_shift=rng.randint(0, 3), window=1)
        neighbor = Neighbor(env, PORT, rng.randint(20, 100) + rng.random(), rng.uniform(-100, 100), True)
        neighbor.turnaround_ns = (200, 400)
        neighbor.policy = {number: dict(policy) for number in BROKEN}
        requests = []
        env.generated_listeners += [neighbor.engine_sent, lambda frame: requests.append(frame.slot - env.mac_tx.rl)]
        cocotb.start_soon(pump(env, [neighbor]))
        model = env.pdelay.ports[PORT]
        enabled = await enable_requesters(env, [PORT])
        timeouts = 0

        for number in range(EXCHANGES):
            due = enabled + 2 + (number + 1) * INTERVAL
            await env.wait_cycles(max(1, due - 200 - env.cycle))
            before = [await env.read(address) for address in (regs.mean_link_delay(PORT), regs.nrr_lo(PORT), regs.nrr_hi(PORT))]
            exchanges = await env.read(regs.counter(PORT, "pdly_exchanges"))
            await env.wait_cycles(max(1, due + 60 - env.cycle))
            left = requests[-1] if requests and requests[-1] > due - 200 else None
            if left is None:
                env.error(f"request {number} due in cycle {due} did not leave")
                continue
            if number not in BROKEN:
                continue

            # The timeout sets its counter, its status bit and irq; the request's grant is where it starts
            async def nothing(start):
                return None

            label = f"request {number}"
            trial = await irq.source(label, regs.int_pdly_timeout(PORT), regs.counter(PORT, "pdly_timeouts"), nothing, TIMEOUT + 600)
            timeouts += 1
            if trial is None:
                env.error(f"{label}: the exchange never timed out")
            elif not left + TIMEOUT <= trial.rise - 1 < left + TIMEOUT + TIMEOUT_MARGIN:
                env.error(f"{label}: left in {left}, timeout first read in {trial.rise - 1}, expected from {left + TIMEOUT}")
            else:
                env.log.info("%s: left in %d, timed out %d cycles later", label, left, trial.rise - 1 - left)

            # Nothing of the broken exchange reaches the measurement, not even a follow-up that comes late
            await env.wait_cycles(max(1, due + INTERVAL - 400 - env.cycle))
            after = [await env.read(address) for address in (regs.mean_link_delay(PORT), regs.nrr_lo(PORT), regs.nrr_hi(PORT))]
            if after != before or await env.read(regs.counter(PORT, "pdly_exchanges")) != exchanges:
                env.error(f"{label}: measurement {[hex(value) for value in after]} after the broken exchange, before {[hex(value) for value in before]}")
            count = await env.read(regs.counter(PORT, "pdly_timeouts"))
            if count != timeouts:
                env.error(f"{label}: pdly_timeouts reads {count}, expected {timeouts}")
            await check_measurements(env, [PORT], f"{label}: ")

        # The last exchange completes before the requester stops
        await env.wait_cycles(enabled + 2 + EXCHANGES * INTERVAL + INTERVAL // 2 - env.cycle)
        await env.write(regs.pdly_cfg(PORT), model.cfg & ~regs.PDLY_ENABLE)
        await env.wait_cycles(INTERVAL)
        await env.drain()
        await env.check_counters(ports=[PORT])
        irq.report([f"request {number}" for number in BROKEN])
        completed = sum(1 for *_, sample in model.exchanges if sample.accepted)
        env.log.info("port %d: %d exchanges completed, %d timed out, counts %s", PORT, completed, timeouts, dict(model.counts))
        if completed != EXCHANGES - len(BROKEN) or model.counts["pdly_timeouts"] != len(BROKEN):
            env.error(f"the model saw {completed} completed and {model.counts['pdly_timeouts']} timed-out exchanges")

    await run(dut, body, seed_value, 40_000)


@cocotb.test()
async def withheld_follow_up(dut):
    """The neighbour never sends the follow-up of three requests; each exchange times out and measures nothing."""
    await broken_follow_ups(dut, {"no_follow_up": True}, 2101)


@cocotb.test()
async def late_follow_up(dut):
    """The follow-up of three requests comes after the timeout; it is discarded and measures nothing."""
    await broken_follow_ups(dut, {"follow_up_ns": LATE_FOLLOW_UP_NS}, 2102)
