"""Corners of two-step forwarding: early Follow_Ups, links going down and up, back-to-back pairs under contention."""

import cocotb

from engine import CYCLE_TIME, NUM_PORTS
from frames import SYNC
from stress_env import burst
from test_two_step import Pairs, other_traffic, start
from traffic import DOMAINS, ONE_STEP_SHAPES, one_step, random_cf
from two_step_env import run

ALL_PORTS = (1 << NUM_PORTS) - 1
SYNC_STAGES = 8


@cocotb.test()
async def follow_up_before_last_stamp(dut):
    """A Sync fanned out to seven ports, one of them held back, so its Follow_Up copies leave elsewhere first."""

    async def body(env):
        rng = env.rng
        await start(env)
        pairs = Pairs(env, pdelay=0.2)
        early = 0
        for round_index in range(16):
            port = round_index % NUM_PORTS
            slow = (port + 1 + rng.randrange(NUM_PORTS - 1)) % NUM_PORTS
            pair = pairs.new(port)
            pair.mask = ALL_PORTS & ~(1 << port)

            # The slow port gets no slot until the other copies of the Follow_Up have left
            env.mac_tx.blocked |= 1 << slow
            env.send_pair_part(pair, False)
            env.send_pair_part(pair, True)
            for _ in range(rng.randint(0, 3)):
                other_traffic(env, port)
            await env.wait_cycles(500 + rng.randint(0, 200))
            tracker = env.sb.two_step.tracker
            for entry in tracker.entries():
                if entry.key.port == port and entry.key.sequence == pair.sequence and entry.key.domain == pair.domain:
                    if entry.done & ~(1 << slow) and not entry.slots[slow].stamped:
                        early += 1
            env.mac_tx.blocked &= ~(1 << slow)
            await env.drain()
        await env.check_counters()
        await env.check_tracker()
        env.log.info("Follow_Ups whose copies left ahead of a Sync copy: %d of 16", early)
        if early < 12:
            env.error(f"only {early} of 16 Follow_Ups had copies out before their Sync's last copy")

    await run(dut, body, 0x25611, 80_000)


@cocotb.test()
async def link_down_around_a_pair(dut):
    """A Sync to seven ports with one link down, and links going down or coming up between Sync and Follow_Up."""

    async def body(env):
        rng = env.rng
        await start(env)
        pairs = Pairs(env, pdelay=0.2)
        for round_index in range(3 * NUM_PORTS):
            port = round_index % NUM_PORTS
            down = (port + 1 + rng.randrange(NUM_PORTS - 1)) % NUM_PORTS
            pair = pairs.new(port)
            pair.mask = ALL_PORTS & ~(1 << port)
            case = round_index // NUM_PORTS

            # 0: down for both, 1: goes down after the Sync, 2: comes up after the Sync
            if case in (0, 2):
                env.set_link(down, False)
                await env.wait_cycles(SYNC_STAGES)
            env.send_pair_part(pair, False)
            await env.drain()
            if case == 1:
                env.set_link(down, False)
                await env.wait_cycles(SYNC_STAGES)
            elif case == 2:
                env.set_link(down, True)
                await env.wait_cycles(SYNC_STAGES)
            env.send_pair_part(pair, True)
            await env.drain()
            if not env.link >> down & 1:
                env.set_link(down, True)
                await env.wait_cycles(SYNC_STAGES)
            live = await env.check_tracker()
            if live:
                env.error(f"round {round_index}: TRK_LIVE reads {live} after the pair left")
        await env.check_counters()

    await run(dut, body, 0x25612, 100_000)


@cocotb.test()
async def back_to_back_on_every_port(dut):
    """Sync and Follow_Up back to back on every port while one-step Syncs keep the correction pipeline busy."""

    async def body(env):
        rng = env.rng
        await start(env)
        env.mac_tx.lockstep = True
        pairs = Pairs(env, pdelay=0.0)
        for round_index in range(24):
            shift = 1 + round_index % (NUM_PORTS - 1)
            start_cycle = (env.cycle or 0) + 8
            for port in range(NUM_PORTS):
                pair = pairs.new(port, kind=SYNC)
                pair.mask = 1 << ((port + shift) % NUM_PORTS)
                shape = ONE_STEP_SHAPES[rng.randrange(len(ONE_STEP_SHAPES))]
                load = one_step(env, port, shape, domain=rng.choice(DOMAINS), cf=random_cf(rng))
                env.masks[load] = ALL_PORTS & ~(1 << port)
                env.masks[pair.sync] = pair.mask
                env.masks[pair.follow_up] = pair.mask
                frames = [(load, 0), (pair.sync, 0), (pair.follow_up, 0), (load, 0)] if round_index % 2 else [(pair.sync, 0), (pair.follow_up, 0)]
                burst(env, port, frames, start=start_cycle)
            await env.drain()
        await env.check_counters()
        await env.check_tracker()

        # Departures right behind the frame before, within a cycle of the wire rule
        tight = sum(1 for log in env.mac_tx.sof_log for _, _, slack, _ in log if slack is not None and slack < CYCLE_TIME)
        env.log.info("starts of frame within a cycle of the previous frame's end: %d", tight)
        if tight < 24 * NUM_PORTS:
            env.error(f"only {tight} starts of frame came right behind the frame before")

    await run(dut, body, 0x25613, 120_000)
