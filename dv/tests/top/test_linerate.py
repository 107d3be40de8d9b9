"""Launches on all eight ports in one cycle, and short frames back to back at the wire limit."""

import cocotb

from engine import CYCLE_TIME, NUM_PORTS, cross_time, wire_free
from frames import SYNC
from topenv import run
from traffic import ppm_rate, random_calibration, setup_domains, summary


async def queue_then_release(env, per_port, source_of):
    """Let every port's fabric queue fill, then open all of them in one cycle."""
    rng = env.rng
    env.fabric.hold_egress = True
    for _ in range(per_port):
        for port in range(NUM_PORTS):
            frame = env.ptp_frame(source_of(port), SYNC, cf=rng.randrange(-(1 << 40), 1 << 40))
            env.mac_rx.send(source_of(port), frame, lane=rng.choice((0, 4)))
    while not (env.mac_rx.idle() and not any(env.sb.rx)):
        await env.wait_cycles(8)
    await env.wait_cycles(8)
    env.fabric.hold_egress = False


@cocotb.test()
async def launch_all_ports_one_cycle(dut):
    """Untagged Layer 2 one-step Syncs start on all eight ports in one slot, under worst correction contention."""

    async def body(env):
        rng = env.rng
        await setup_domains(env, [ppm_rate(rng.uniform(-200, 200)) for _ in range(4)])
        await random_calibration(env)
        env.mac_tx.lockstep = True
        env.fabric.routes = {port: 1 << (port ^ 1) for port in range(NUM_PORTS)}
        rounds = 40
        for _ in range(rounds):
            first = [len(log) for log in env.mac_tx.sof_log]
            await queue_then_release(env, 1, lambda port: port ^ 1)
            await env.drain()
            slots = {env.mac_tx.sof_log[port][first[port]][0] for port in range(NUM_PORTS)}
            if len(slots) != 1:
                env.error(f"the eight Syncs started in slots {sorted(slots)}, not in one")
        await env.check_counters()
        env.log.info("checked: %s", summary(env))

    await run(dut, body, 901, 100_000)


@cocotb.test()
async def back_to_back_short_frames(dut):
    """64-byte frames queued back to back start at the earliest granted slot the wire rule allows, or the next one."""

    async def body(env):
        rng = env.rng
        await setup_domains(env)
        env.fabric.routes = {port: 1 << ((port + 3) % NUM_PORTS) for port in range(NUM_PORTS)}
        env.mac_tx.withhold = 0.03
        per_port = 120
        first = [len(log) for log in env.mac_tx.sof_log]
        await queue_then_release(env, per_port, lambda port: (port + 5) % NUM_PORTS)
        await env.drain(limit=60_000)

        late = 0
        slacks = []
        for port in range(NUM_PORTS):
            log = env.mac_tx.sof_log[port][first[port] :]
            if len(log) != per_port:
                env.error(f"port {port}: {len(log)} frames launched, expected {per_port}")
                continue
            granted = env.mac_tx.history[port]
            for (slot0, sub0, _, bytes0), (slot, sub, slack, _) in zip(log, log[1:]):
                earliest = wire_free(cross_time(slot0, sub0), bytes0)
                allowed = [u for u in sorted(granted) if u > slot0 and cross_time(u, granted[u]) >= earliest]
                if not allowed:
                    env.error(f"port {port}: grant history too short to judge the SOF in slot {slot}")
                    continue
                if slot not in allowed[:2]:
                    late += 1
                    window = {u: granted[u] for u in sorted(granted) if slot0 < u <= slot}
                    env.error(
                        f"port {port}: SOF in slot {slot}, the rule allows slot {allowed[0]} "
                        f"(previous SOF in slot {slot0} offset {sub0}, {bytes0} bytes; granted slots and offsets {window})"
                    )
                slacks.append(slack / CYCLE_TIME)
        await env.check_counters()
        if slacks:
            env.log.info(
                "checked: %s; SOF slack after the wire rule: mean %.2f cycles, max %.2f cycles, %d late",
                summary(env),
                sum(slacks) / len(slacks),
                max(slacks),
                late,
            )

    await run(dut, body, 902, 100_000)


@cocotb.test()
async def receive_without_idle_cycles(dut):
    """Frames whose first beat follows the previous last beat with no idle cycle all pass whole."""

    async def body(env):
        rng = env.rng
        await setup_domains(env)
        env.fabric.routes = {port: 1 << (port ^ 1) for port in range(NUM_PORTS)}
        start = env.cycle + 20
        for port in range(NUM_PORTS):
            cycle = start
            for _ in range(24):
                frame = env.ptp_frame(port, SYNC, cf=rng.randrange(-(1 << 40), 1 << 40))
                env.mac_rx.send(port, frame, first_beat=cycle)
                cycle += -(-len(frame) // 8)
        await env.drain(limit=20_000)
        await env.check_counters()
        env.log.info("checked: %s", summary(env))

    await run(dut, body, 903, 40_000)
