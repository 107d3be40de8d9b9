"""Two-step Syncs through the top level: 256 in flight, late and lost Follow_Ups, duplicates, wrap and domains."""

import cocotb

from engine import NUM_PORTS
from frames import PDELAY_RESP, SYNC
from tracker import ENTRIES, TICK_CYCLES
from traffic import DOMAINS, ONE_STEP_SHAPES, one_step, ppm_rate, random_calibration, random_cf, setup_domains
from two_step_env import Pair, colliding_pair, run, source_identity

AGE_LIMIT = 48


def fan_out(rng, port):
    """Destination mask of a pair: one port, a few, or all seven others."""
    others = [other for other in range(NUM_PORTS) if other != port]
    pick = rng.random()
    if pick < 0.3:
        chosen = [rng.choice(others)]
    elif pick < 0.75:
        chosen = rng.sample(others, rng.randint(2, 5))
    else:
        chosen = others
    return sum(1 << other for other in chosen)


class Pairs:
    """Pairs of every port and domain, with sequenceIds that wrap."""

    def __init__(self, env, pdelay=0.1):
        self.env = env
        self.rng = env.rng
        self.pdelay = pdelay
        self.sources = {port: [source_identity(self.rng, port) for _ in range(2)] for port in range(NUM_PORTS)}
        self.sequences = {}

    def new(self, port, domain=None, kind=None, source=None):
        rng = self.rng
        domain = rng.choice(DOMAINS) if domain is None else domain
        if kind is None:
            kind = PDELAY_RESP if rng.random() < self.pdelay else SYNC
        source = rng.choice(self.sources[port]) if source is None else source
        name = (port, domain, kind, source)
        sequence = self.sequences.get(name, 0xFFFF - rng.randrange(12))
        self.sequences[name] = (sequence + 1) & 0xFFFF
        shape = rng.choice(ONE_STEP_SHAPES)
        return Pair(
            port,
            domain,
            sequence,
            source,
            kind,
            udp=shape[1],
            vlans=tuple(rng.randint(1, 4094) for _ in range(shape[2])),
            sync_cf=random_cf(rng),
            follow_cf=random_cf(rng),
            mask=fan_out(rng, port),
        )


def other_traffic(env, port, fan=False):
    """A one-step frame toward another port, to stand between a Sync and its Follow_Up."""
    rng = env.rng
    shape = rng.choice(ONE_STEP_SHAPES)
    frame = one_step(env, port, shape, domain=rng.choice(DOMAINS), cf=random_cf(rng))
    env.masks[frame] = fan_out(rng, port) if fan else 1 << rng.choice([other for other in range(NUM_PORTS) if other != port])
    env.mac_rx.send(port, frame, lane=shape[4], gap_bytes=rng.randint(0, 40))


async def start(env, rates=True):
    rng = env.rng
    await setup_domains(env, [ppm_rate(rng.uniform(-200, 200)) for _ in DOMAINS] if rates else None)
    await random_calibration(env)
    await env.set_age_limit(AGE_LIMIT)


@cocotb.test()
async def pending_256(dut):
    """256 two-step Syncs from 8 ports and 4 domains in flight, refusals when full, Follow_Ups late, lost and mixed."""

    async def body(env):
        rng = env.rng
        await start(env)
        env.fabric.queue_delay = (0, 60)
        pairs = Pairs(env)

        # Every entry taken, no Follow_Up yet
        held = []
        for _ in range(ENTRIES // NUM_PORTS):
            for port in range(NUM_PORTS):
                pair = pairs.new(port)
                env.send_pair_part(pair, False, gap_bytes=rng.randint(0, 80))
                held.append(pair)
        await env.drain(limit=40_000)
        live = await env.check_tracker()
        env.log.info("live entries with every Sync in flight: %d", live)

        # One more Sync per port finds the table full, and its Follow_Up is dropped on every copy
        refused = [pairs.new(port, kind=SYNC) for port in range(NUM_PORTS)]
        for pair in refused:
            env.send_pair_part(pair, False)
        await env.drain()
        for pair in refused:
            env.send_pair_part(pair, True)

        # Follow_Ups in random order, behind other traffic, some never sent
        lost = set(rng.sample(range(len(held)), 16))
        order = list(range(len(held)))
        rng.shuffle(order)
        for index in order:
            pair = held[index]
            for _ in range(rng.choice((0, 0, 1, 3))):
                other_traffic(env, pair.port)
            if index not in lost:
                env.send_pair_part(pair, True, gap_bytes=rng.randint(0, 60))
        await env.drain(limit=60_000)
        await env.check_counters()
        live = await env.check_tracker()
        if live != len(lost):
            env.error(f"TRK_LIVE reads {live} with {len(lost)} Follow_Ups lost")

        # The entries of the lost Follow_Ups age out
        last = max(entry.allocated_by for entry in env.sb.two_step.tracker.entries())
        await env.wait_cycles(max(0, last + (AGE_LIMIT + 2) * TICK_CYCLES + 16 - env.cycle))
        live = await env.check_tracker()
        if live:
            env.error(f"TRK_LIVE reads {live} after the lost Follow_Ups' entries should have aged")

    env = await run(dut, body, 0x25601, 120_000)
    counts = env.sb.two_step.counts
    assert counts["trk_alloc"] == ENTRIES and counts["trk_refused_full"] == NUM_PORTS, env.tracker_summary()


@cocotb.test()
async def follow_ups_behind_traffic(dut):
    """Pairs on all ports with Follow_Ups delayed up to thousands of cycles behind other traffic, fabric delays and backpressure."""

    async def body(env):
        rng = env.rng
        await start(env)
        env.fabric.queue_delay = (0, 120)
        env.fabric.backpressure(0.01, burst=3)
        env.mac_tx.withhold = 0.05
        env.mac_rx.bubble = 0.02
        pairs = Pairs(env, pdelay=0.15)
        waiting = []
        for step in range(1200):
            # Far from a full table, so that no answer depends on when a retirement lands
            while env.sb.two_step.tracker.live > 160:
                await env.wait_cycles(64)
            port = rng.randrange(NUM_PORTS)
            pick = rng.random()
            if pick < 0.35:
                pair = pairs.new(port)
                env.send_pair_part(pair, False, gap_bytes=rng.randint(0, 40))
                waiting.append((step + rng.randint(1, 120), pair))
            else:
                other_traffic(env, port)
            due = [item for item in waiting if item[0] <= step]
            for item in due:
                waiting.remove(item)
                if rng.random() < 0.04:
                    continue
                env.send_pair_part(item[1], True, gap_bytes=rng.randint(0, 40))
            if step % 100 == 99:
                await env.wait_cycles(rng.randint(50, 400))
        for _, pair in waiting:
            env.send_pair_part(pair, True)
        await env.drain(limit=200_000)
        await env.check_counters()
        await env.check_tracker()

    await run(dut, body, 0x25602, 300_000)


@cocotb.test()
async def duplicates_wrap_and_domains(dut):
    """Duplicate keys in both orders, a hash collision, sequenceId wrap, and equal sequenceIds in two domains and two kinds."""

    async def body(env):
        rng = env.rng
        await start(env, rates=False)
        pairs = Pairs(env, pdelay=0.0)
        ports = range(NUM_PORTS)

        # Sync A, Sync B with the same key, Follow_Up, Follow_Up: both Follow_Ups are dropped, A stays live
        for port in ports:
            pair = pairs.new(port)
            env.send_pair_part(pair, False)
            env.send_pair_part(pair, False)
            env.send_pair_part(pair, True)
            env.send_pair_part(pair, True)
        await env.drain()
        await env.check_tracker()

        # Sync A, Follow_Up, Sync B, Follow_Up, with A's copies held until B has been answered
        firsts = [pairs.new(port) for port in ports]
        for pair in firsts:
            env.send_pair_part(pair, False)
        await env.drain()
        env.fabric.hold_egress = True
        for pair in firsts:
            env.send_pair_part(pair, True)
            env.send_pair_part(pair, False)
        await held_until_received(env, 2 * len(firsts))
        env.fabric.hold_egress = False
        await env.drain()
        for pair in firsts:
            env.send_pair_part(pair, True)
        await env.drain()

        # The same with A's copies out before B: B takes a new entry and its Follow_Up its own residence
        for pair in [pairs.new(port) for port in ports]:
            env.send_pair_part(pair, False)
            env.send_pair_part(pair, True)
            await env.drain()
            env.send_pair_part(pair, False)
            env.send_pair_part(pair, True)
        await env.drain()

        # A colliding source while A is live is refused, and its Follow_Up does not take A's residence
        firsts = [pairs.new(port) for port in ports]
        others = [colliding_pair(pair, rng) for pair in firsts]
        for pair, other in zip(firsts, others):
            env.send_pair_part(pair, False)
            env.send_pair_part(other, False)
            env.send_pair_part(other, True)
            env.send_pair_part(pair, True)
        await env.drain()

        # sequenceIds across the wrap, equal sequenceIds in two domains and for Sync and Pdelay_Resp
        for port in ports:
            source = pairs.sources[port][0]
            family = []
            for sequence in (0xFFFE, 0xFFFF, 0x0000, 0x0001):
                family.append(Pair(port, DOMAINS[0], sequence, source, SYNC, mask=fan_out(rng, port)))
            family.append(Pair(port, DOMAINS[1], 0xFFFF, source, SYNC, mask=fan_out(rng, port)))
            family.append(Pair(port, DOMAINS[0], 0xFFFF, source, PDELAY_RESP, mask=fan_out(rng, port)))
            for pair in family:
                pair.sync_cf, pair.follow_cf = random_cf(rng), random_cf(rng)
                env.send_pair_part(pair, False)
            for pair in reversed(family):
                env.send_pair_part(pair, True)
        await env.drain()
        await env.check_counters()
        await env.check_tracker()

    env = await run(dut, body, 0x25603, 150_000)
    counts = env.sb.two_step.counts
    assert counts["trk_ambiguous"] >= 2 * NUM_PORTS and counts["trk_refused_collision"] >= NUM_PORTS, env.tracker_summary()


async def held_until_received(env, count, limit=5000):
    """Wait while the fabric's egress is held until count more frames reached it."""
    target = env.fabric.received + count
    for _ in range(limit):
        if env.fabric.received >= target:
            return
        await env.wait_cycles(1)
    env.error(f"the fabric received {env.fabric.received - target + count} of {count} frames while holding")


@cocotb.test()
async def domain_table_rewritten(dut):
    """The domain table changes between a Sync and its Follow_Up; the key keeps domainNumber."""

    async def body(env):
        rng = env.rng
        await start(env, rates=False)
        await env.set_domain(1, 5)
        pairs = Pairs(env, pdelay=0.0)
        for round_index in range(4):
            old = [pairs.new(port, domain=5) for port in range(NUM_PORTS)]
            for pair in old:
                env.send_pair_part(pair, False)
            await env.drain()
            await env.set_domain(1, 7)

            # The domain-5 Follow_Up is now of an unknown domain and still finds its entry, while a domain-7
            # Follow_Up with the same sequenceId and source finds none
            for pair in old:
                same = Pair(pair.port, 7, pair.sequence, pair.source, SYNC, mask=pair.mask, follow_cf=random_cf(rng))
                env.send_pair_part(same, True)
                env.send_pair_part(pair, True)
            await env.drain()
            await env.check_counters()
            await env.check_tracker()
            await env.set_domain(1, 5)

        # Follow_Ups of an unknown domain without a Sync pass untouched
        for port in range(NUM_PORTS):
            env.send_pair_part(pairs.new(port, domain=99), True)
        await env.drain()
        await env.check_counters()
        await env.check_tracker()

    await run(dut, body, 0x25604, 60_000)
