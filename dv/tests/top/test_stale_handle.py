"""A Sync copy stamped after its entry retired, because the Follow_Up went to another port and was dropped there."""

import cocotb

import regs
from frames import SYNC
from test_link_flap import handover_after
from test_two_step import start
from traffic import DOMAINS
from two_step_env import Pair, run, source_identity

SOURCE = 2
SYNC_PORT = 4
FOLLOW_PORT = 3

# Cycles from the Follow_Up copy's handover to the release of the held Sync copy
HELD = 200


async def tracker_counts(env):
    names = ("trk_stale", "trk_retired")
    return {name: await env.read(regs.global_counter(name)) for name in names}


@cocotb.test()
async def stamp_after_retirement(dut):
    """The Follow_Up's copy is dropped on a port its Sync never reached, which retires the entry.

    The Sync copy on the other port is held by the MAC. Stamped before the drop it is live, and stamped 200 cycles
    after the drop's handover it names a retired entry, so it counts trk_stale.
    """

    async def body(env):
        rng = env.rng
        await start(env)
        for held in (False, True):
            pair = Pair(SOURCE, rng.choice(DOMAINS), env.next_sequence(), source_identity(rng, SOURCE), kind=SYNC)
            env.masks[pair.sync] = 1 << SYNC_PORT
            env.masks[pair.follow_up] = 1 << FOLLOW_PORT
            before = await tracker_counts(env)
            dropped = env.expected_counts[FOLLOW_PORT]["tx_follow_up_dropped"]

            env.mac_tx.blocked |= 1 << SYNC_PORT
            env.mac_rx.send(SOURCE, pair.sync)
            await handover_after(env, SYNC_PORT, env.cycle)
            if not held:
                env.mac_tx.blocked = 0
                await env.drain()
            env.mac_rx.send(SOURCE, pair.follow_up)
            handover = await handover_after(env, FOLLOW_PORT, env.cycle)
            await env.wait_cycles(handover + HELD - env.cycle)
            env.mac_tx.blocked = 0
            await env.drain()

            after = await tracker_counts(env)
            stale = after["trk_stale"] - before["trk_stale"]
            retired = after["trk_retired"] - before["trk_retired"]
            dropped = env.expected_counts[FOLLOW_PORT]["tx_follow_up_dropped"] - dropped
            label = "Sync copy stamped after the drop" if held else "Sync copy stamped before the Follow_Up"
            env.log.info("%s: trk_stale advanced by %d, trk_retired by %d, Follow_Up copies dropped %d", label, stale, retired, dropped)
            if (stale, retired, dropped) != (int(held), 1, 1):
                env.error(f"{label}: trk_stale +{stale}, trk_retired +{retired}, dropped {dropped}; expected +{int(held)}, +1 and 1")
            live = await env.check_tracker()
            if live:
                env.error(f"{label}: TRK_LIVE reads {live}")
        await env.check_counters(ports=(SOURCE, SYNC_PORT, FOLLOW_PORT))

    await run(dut, body, 1904, 20_000)
