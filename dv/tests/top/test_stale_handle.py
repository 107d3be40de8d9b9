"""Copies whose tracker handles went stale: a Sync copy stamped after retirement, and copies held in the fabric."""

import cocotb

import regs
from frames import SYNC
from test_link_flap import handover_after
from test_two_step import start
from tracker import TICK_CYCLES
from traffic import DOMAINS, ppm_rate, random_calibration, random_cf
from two_step_env import Pair, run, source_identity

SOURCE = 2
SYNC_PORT = 4
FOLLOW_PORT = 3

# Cycles from the Follow_Up copy's handover to the release of the held Sync copy
HELD = 200

MASTER = 0
PAIR_SPACING = 240
AGE_LIMIT = 1

# Allocations after the first pair's. With one entry live at a time the tracker was seen to come back to the same entry
# every fifth allocation, so that the 80th is its 16th return, where a 4-bit generation repeats.
REALLOCATIONS = 80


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


class FabricHold:
    """Copies of chosen frames toward one port, kept out of the fabric's queues until released."""

    def __init__(self, fabric):
        self.fabric = fabric
        self.queue = fabric.push
        self.wanted = set()
        self.held = []
        fabric.push = self.push

    def hold(self, port, frame):
        self.wanted.add((port, frame))

    def push(self, dest, data, record, meta, generation=None):
        if (dest, data) not in self.wanted:
            self.queue(dest, data, record, meta, generation)
            return
        self.wanted.discard((dest, data))
        self.held.append((dest, data, record, meta, self.fabric.generation if generation is None else generation))

    def release(self):
        for held in self.held:
            self.queue(*held)
        self.held.clear()


def send(env, pair, follow, mask):
    pair.mask = mask
    env.send_pair_part(pair, follow)


async def send_paced(env, pair, sync_mask, follow_mask=None):
    """A pair as the master sends it, PAIR_SPACING cycles before the next; no Follow_Up when follow_mask is None."""
    begin = env.cycle
    send(env, pair, False, sync_mask)
    if follow_mask is not None:
        send(env, pair, True, follow_mask)
    await env.wait_cycles(begin + PAIR_SPACING - env.cycle)


def new_pair(env, domain, sequence, source):
    rng = env.rng
    return Pair(MASTER, domain, sequence & 0xFFFF, source, sync_cf=random_cf(rng), follow_cf=random_cf(rng))


async def setup(env, domains, age_limit):
    rng = env.rng
    for index, number in enumerate(domains):
        await env.set_domain(index, number, ppm_rate(rng.uniform(-200, 200)))
    await random_calibration(env, ports=(MASTER, 1, 2))
    await env.set_age_limit(age_limit)


async def global_counts(env, names):
    return {name: await env.read(regs.global_counter(name)) for name in names}


def expect(env, label, seen, expected):
    env.log.info("%s: %s", label, seen)
    if seen != expected:
        env.error(f"{label}: {seen}, expected {expected}")


def port_counts(env, port, names):
    return {name: env.expected_counts[port][name] for name in names}


@cocotb.test()
async def held_sync_after_reallocation(dut):
    """A Sync copy held in the fabric while its entry retires and is allocated 80 more times.

    The Follow_Up goes to port 1 only, so the entry retires without the held copy. Later pairs of the same master
    go to port 1 only, and the last one's Follow_Up also to port 2. Released before that Follow_Up, the old copy is
    stale and stores nothing, so the new Follow_Up's copy on port 2 finds its slot never stamped and is dropped.
    """

    async def body(env):
        rng = env.rng
        await setup(env, (DOMAINS[1],), 0)
        hold = FabricHold(env.fabric)
        source = source_identity(rng, MASTER)
        sequence = rng.randrange(1 << 16)
        tracker = env.sb.two_step.tracker

        first = new_pair(env, DOMAINS[1], sequence, source)
        hold.hold(2, first.sync)
        send(env, first, False, 0b110)
        send(env, first, True, 0b010)
        await env.drain()
        old = tracker.history[-1]
        state = (old.live, old.end, len(hold.held))
        expect(env, "first pair, Sync copy to port 2 held", state, (False, "retired", 1))

        for step in range(1, REALLOCATIONS + 1):
            pair = new_pair(env, DOMAINS[1], sequence + step, source)
            await send_paced(env, pair, 0b010, 0b010 if step < REALLOCATIONS else None)
        await env.drain()
        new = tracker.history[-1]
        env.log.info("handles: first Sync %#05x, Sync %d pairs later %#05x", old.handle, REALLOCATIONS, new.handle)

        before = await global_counts(env, ("trk_stale", "trk_retired"))
        hold.release()
        await env.drain()
        after = await global_counts(env, ("trk_stale", "trk_retired"))
        advanced = tuple(after[name] - before[name] for name in before)
        expect(env, "held Sync copy released, trk_stale and trk_retired advanced by", advanced, (1, 0))

        names = ("tx_follow_up_dropped", "tx_corrected")
        ports_before = [port_counts(env, port, names) for port in (1, 2)]
        send(env, pair, True, 0b110)
        await env.drain()
        last = await global_counts(env, ("trk_stale", "trk_retired"))
        for port, earlier in zip((1, 2), ports_before):
            advanced = tuple(env.expected_counts[port][name] - earlier[name] for name in names)
            expect(env, f"last Follow_Up, port {port} dropped and corrected", advanced, (1, 0) if port == 2 else (0, 1))
        advanced = tuple(last[name] - after[name] for name in after)
        expect(env, "last Follow_Up, trk_stale and trk_retired advanced by", advanced, (0, 1))

        live = await env.check_tracker()
        expect(env, "TRK_LIVE at the end", live, 0)
        await env.check_counters(ports=(MASTER, 1, 2))

    await run(dut, body, 1905, 40_000)


@cocotb.test()
async def held_follow_up_after_aging(dut):
    """A Follow_Up copy held in the fabric while its entry ages out and is allocated 80 more times.

    The entry's last allocation is a Sync of another domain stamped on the held copy's port, which the held copy may
    pass in the fabric. Released before that Sync's own Follow_Up, the old copy is stale and dropped, and the new
    Follow_Up's copy leaves with its own Sync's residence.
    """

    async def body(env):
        rng = env.rng
        await setup(env, (DOMAINS[1], DOMAINS[2]), AGE_LIMIT)
        hold = FabricHold(env.fabric)
        source = source_identity(rng, MASTER)
        sequence = rng.randrange(1 << 16)
        tracker = env.sb.two_step.tracker

        first = new_pair(env, DOMAINS[1], sequence, source)
        hold.hold(2, first.follow_up)
        send(env, first, False, 0b110)
        send(env, first, True, 0b110)
        await env.drain()
        old = tracker.history[-1]
        await env.wait_cycles(old.allocated + (AGE_LIMIT + 3) * TICK_CYCLES - env.cycle)
        await env.check_tracker()
        state = (old.live, old.end, len(hold.held))
        expect(env, "first pair, Follow_Up copy to port 2 held", state, (False, "aged", 1))

        # The later entries must live until their Follow_Ups, however long the release takes
        await env.set_age_limit(0)

        for step in range(1, REALLOCATIONS):
            pair = new_pair(env, DOMAINS[1], sequence + step, source)
            await send_paced(env, pair, 0b010, 0b010)
        other = new_pair(env, DOMAINS[2], rng.randrange(1 << 16), source_identity(rng, MASTER))
        send(env, other, False, 0b100)
        await env.drain()
        new = tracker.history[-1]
        env.log.info("handles: first Sync %#05x, Sync %d pairs later %#05x", old.handle, REALLOCATIONS, new.handle)

        names = ("tx_follow_up_dropped", "tx_corrected")
        before = await global_counts(env, ("trk_stale",))
        earlier = port_counts(env, 2, names)
        hold.release()
        await env.drain()
        after = await global_counts(env, ("trk_stale",))
        advanced = tuple(env.expected_counts[2][name] - earlier[name] for name in names)
        expect(env, "held Follow_Up copy released, port 2 dropped and corrected", advanced, (1, 0))
        expect(env, "held Follow_Up copy released, trk_stale advanced by", after["trk_stale"] - before["trk_stale"], 1)

        earlier = port_counts(env, 2, names)
        send(env, other, True, 0b100)
        await env.drain()
        advanced = tuple(env.expected_counts[2][name] - earlier[name] for name in names)
        expect(env, "Follow_Up of the new allocation, port 2 dropped and corrected", advanced, (0, 1))
        expect(env, "new allocation", (new.live, new.end), (False, "retired"))

        live = await env.check_tracker()
        expect(env, "TRK_LIVE at the end", live, 0)
        await env.check_counters(ports=(MASTER, 1, 2))

    await run(dut, body, 1906, 40_000)
