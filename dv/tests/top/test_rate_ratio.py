"""Rate ratio to the grandmaster, measured per domain, and the residences scaled with it."""

from fractions import Fraction

import cocotb

from frames import SYNC
from servo_env import (
    CYCLE_NS,
    INTERVAL,
    SLAVE_INDEX,
    SLAVE_NUMBER,
    SLAVE_PORT,
    TAI_START_NS,
    Grandmaster,
    ServoBench,
    gains,
    outcome_line,
    ppm,
    real_ns,
)
from topenv import run
from traffic import random_cf, summary

PORT = SLAVE_PORT
FORWARD_PORT = 4
DOMAIN_INDEX = SLAVE_INDEX
DOMAIN_NUMBER = SLAVE_NUMBER
OTHER_PORT = 5
OTHER_INDEX = 3
OTHER_NUMBER = 127
WINDOW = 4
# Stamp resolution at both ends of a window: the 2^-8 ns receive tag and the 2^-16 ns timestamps
WINDOW_RESOLUTION_NS = 2 * (Fraction(1, 256) + Fraction(2, 65536))


def ratio(grandmaster_ppm, bridge_ppm):
    """Grandmaster time over the bridge's time, with both given against true time."""
    return ppm(grandmaster_ppm) / ppm(bridge_ppm)


def check_ratio(bench, record, truth, window=WINDOW):
    """A new ratio lies within what the window's length and the stamp resolution allow."""
    env = bench.env
    if record.rr is None:
        return
    span = max(window, 1) * INTERVAL * CYCLE_NS
    tolerance = WINDOW_RESOLUTION_NS / span * truth * (1 << 40) + 1
    error = record.rr - truth * (1 << 40)
    env.log.info(
        "domain %d interval %d: rr %#x, %.4f ppm from the grandmaster ratio (tolerance %.4f ppm)",
        bench.domain_index,
        record.index,
        record.rr,
        float(error / (1 << 40)) * 1e6,
        float(tolerance / (1 << 40)) * 1e6,
    )
    if abs(error) > tolerance:
        env.error(
            f"domain {bench.domain_index} interval {record.index}: rr {record.rr:#x} is {float(error):.0f} units "
            "from the true ratio"
        )


def forward_syncs(bench, record):
    """One-step Syncs of the same domain on another port, corrected with the ratio in force."""
    env = bench.env
    for _ in range(2):
        frame = env.ptp_frame(FORWARD_PORT, SYNC, domain=DOMAIN_NUMBER, cf=random_cf(env.rng))
        env.mac_rx.send(FORWARD_PORT, frame, gap_bytes=env.rng.randint(20, 200))


async def intervals(env, bench, count, truth, between=None, window=WINDOW):
    for _ in range(count):
        record = await bench.interval(between=between)
        check_ratio(bench, record, truth, window)


@cocotb.test()
async def grandmaster_ratio(dut):
    """Grandmaster at +100 ppm and bridge at -100 ppm: rr, its windows, and Syncs forwarded with it."""

    async def body(env):
        rng = env.rng
        truth = ratio(100, -100)
        gm = Grandmaster(rng, DOMAIN_NUMBER, truth, TAI_START_NS + rng.randrange(10**9), rng.getrandbits(80))
        bench = ServoBench(env, gm, PORT, DOMAIN_INDEX, watch_phc=False)
        bench.hooks.append(forward_syncs)
        env.fabric.queue_delay = (300, 600)
        await bench.set_domain(DOMAIN_INDEX, DOMAIN_NUMBER, PORT, rr_window=WINDOW, rr_measured=True)
        await bench.start()
        await intervals(env, bench, 3 * WINDOW + 1, truth)

        # A jump of the grandmaster's time inside a window gives a ratio out of range, which is discarded
        gm.jump(real_ns(bench.next_sof) - 100, 1_000_000)
        await intervals(env, bench, 2 * WINDOW, truth)

        # A new grandmaster restarts the window, and the last ratio stays in force until the new one is full
        truth = ratio(-60, -100)
        gm.source = rng.getrandbits(80)
        gm.set_rate(real_ns(bench.next_sof) - 100, truth)
        await intervals(env, bench, 2 * WINDOW + 1, truth)

        await env.drain()
        await env.check_counters(ports=(PORT, PORT ^ 1, FORWARD_PORT, FORWARD_PORT ^ 1))
        measured = [record.index for record in bench.intervals if record.rr is not None]
        if measured != [4, 8, 12, 20, 25, 29]:
            env.error(f"test setup: the model measured ratios in intervals {measured}")
        env.log.info("checked: %s", summary(env))

    await run(dut, body, 4301, 24 * INTERVAL + 40_000)


@cocotb.test()
async def step_during_pairs(dut):
    """A PHC step between a two-step Sync and its Follow_Up discards that pair and leaves every rr alone."""

    async def body(env):
        rng = env.rng
        truth = ratio(100, -100)
        start = TAI_START_NS + rng.randrange(10**9)
        gm = Grandmaster(rng, DOMAIN_NUMBER, truth, start, rng.getrandbits(80), two_step=True)
        bench = ServoBench(env, gm, PORT, DOMAIN_INDEX, follow_gap=(400, 600))
        env.fabric.queue_delay = (100, 300)
        await bench.set_domain(DOMAIN_INDEX, DOMAIN_NUMBER, PORT, rr_window=WINDOW, rr_measured=True)
        await bench.set_servo(**gains())

        # A second domain, one-step with a VLAN tag and a window of 0, that the servo must not follow
        other_truth = ratio(-50, -100)
        other_gm = Grandmaster(
            rng, OTHER_NUMBER, other_truth, rng.randrange(10**15), rng.getrandbits(80), vlans=[rng.randint(1, 4094)]
        )
        other = ServoBench(env, other_gm, OTHER_PORT, OTHER_INDEX, watch_phc=False)
        await other.set_domain(OTHER_INDEX, OTHER_NUMBER, OTHER_PORT, rr_window=0, rr_measured=True)

        await bench.start()
        await other.start(delay_cycles=64 + INTERVAL // 2)
        other_task = cocotb.start_soon(intervals(env, other, 4 * WINDOW + 6, other_truth, window=1))
        await intervals(env, bench, 2 * WINDOW + 2, truth)

        async def step(bench):
            await bench.step_phc(-1, 998_000_000)

        await intervals(env, bench, 1, truth, between=step)
        await intervals(env, bench, 2 * WINDOW, truth)

        # Rewriting the entry between Sync and Follow_Up drops the held Sync and restarts the window
        async def rewrite(bench):
            await bench.set_domain(DOMAIN_INDEX, DOMAIN_NUMBER, PORT, rr_window=WINDOW - 1, rr_measured=True)

        await intervals(env, bench, 1, truth, between=rewrite)
        await intervals(env, bench, WINDOW, truth, window=WINDOW - 1)
        await other_task

        await env.drain()
        await bench.check_counters()
        await env.check_counters(ports=(PORT, PORT ^ 1, OTHER_PORT, OTHER_PORT ^ 1))
        env.log.info("outcomes: %s", outcome_line(bench))
        env.log.info("checked: %s", summary(env))
        kinds = [record.outcome.kind if record.outcome else None for record in bench.intervals]
        straddling = 2 * WINDOW + 2
        measured = [record.index for record in bench.intervals if record.rr is not None]
        if kinds[straddling] != "discarded" or kinds.count("step") != 2 or kinds[4 * WINDOW + 3] is not None:
            env.error("test setup: the model did not discard the straddling pair, step twice and drop the held Sync")
        if measured[-1] != 4 * WINDOW + 3 + WINDOW:
            env.error(f"test setup: the model measured ratios in intervals {measured}")

    await run(dut, body, 4302, 28 * INTERVAL + 40_000)
