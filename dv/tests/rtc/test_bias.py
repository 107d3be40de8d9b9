"""Correction error accumulated over a line of 64 transparent clocks."""

import random
from fractions import Fraction

import cocotb

from correction import NS, Kind, exact_total, residence
from rtc_bench import NUM_PORTS, RtcBench, seed
from rtc_cases import LINK_DELAY_MAX, LINK_DELAY_MIN, RATE_OFFSET_MAX, RESIDENCE_MAX, request

HOPS = 64
CHAINS = 1024
BIAS_LIMIT = NS


class Chain:
    """One Sync crossing the line, hop by hop."""

    def __init__(self, index, cf_in):
        self.index = index
        self.cf = cf_in
        self.exact = Fraction(cf_in)
        self.hops = 0


def next_hop(rng, chain):
    """Request of the chain's next hop, fed with the previous hop's result."""
    r = rng.randint(0, RESIDENCE_MAX)
    rr = (1 << 40) + rng.randint(-RATE_OFFSET_MAX, RATE_OFFSET_MAX)
    link_delay = rng.randint(LINK_DELAY_MIN, LINK_DELAY_MAX)
    hop = request(rng, Kind.ONE_STEP, r, rr, chain.cf, link_delay)
    hop.tag = chain
    return hop


@cocotb.test()
async def line_of_64_hops(dut):
    rng = random.Random(seed(0xB1A5))
    bench = RtcBench(dut, rng, start_chance=1.0, max_gap=0)
    await bench.start()

    chains = [Chain(index, rng.randint(-(1 << 40), 1 << 40)) for index in range(CHAINS)]
    poisoned = []

    def advance(hop, seen):
        chain = hop.tag
        r = residence(hop.in_stamp, hop.eg_stamp)
        chain.exact += exact_total(Kind.ONE_STEP, r, hop.rr, 0, hop.link_delay)
        if seen.poison:
            poisoned.append(chain.index)
        chain.cf = seen.value
        chain.hops += 1
        if chain.hops < HOPS:
            bench.submit(rng.randrange(NUM_PORTS), next_hop(rng, chain))

    # Chains are interleaved so that every port always has a hop to send
    bench.on_response = advance
    for chain in chains:
        bench.submit(rng.randrange(NUM_PORTS), next_hop(rng, chain))
    await bench.drain(watchdog=4 * HOPS * CHAINS)

    errors = [chain.cf - chain.exact for chain in chains]
    mean = sum(errors) / len(errors)
    worst = max(chains, key=lambda chain: abs(chain.cf - chain.exact))
    worst_error = worst.cf - worst.exact
    per_hop = mean / HOPS
    dut._log.info(
        f"{CHAINS} chains of {HOPS} hops: mean accumulated error {float(mean):+.3f} units "
        f"({float(mean) / NS * 1e6:+.3f} fs), {float(per_hop):+.4f} units per hop, "
        f"worst chain {worst.index} at {float(worst_error):+.3f} units ({float(worst_error) / NS * 1e6:+.3f} fs)"
    )

    bench.check(HOPS * CHAINS)
    assert not poisoned, f"chains poisoned: {poisoned[:10]}"
    assert all(chain.hops == HOPS for chain in chains)
    assert abs(mean) < BIAS_LIMIT, f"mean accumulated error {float(mean) / NS:.6f} ns"
