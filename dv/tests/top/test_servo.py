"""Servo loop rules against the model: outliers, clamp, disable and servo-commanded steps."""

from fractions import Fraction

import cocotb

import regs
from analysis import servo_loop
from servo_env import (
    INTERVAL,
    SLAVE_INDEX,
    SLAVE_NUMBER,
    SLAVE_PORT,
    TAI_START_NS,
    gains,
    log_interval,
    outcome_line,
    ppm,
    real_ns,
    run_intervals,
    slave_bench,
)
from topenv import run

# Closest pair spacing at which no pair may be lost
PAIR_SPACING = 1_400
# A second Sync this soon after the first is stamped before any step the first one commands reaches the PHC
STALE_SPACING = 16


@cocotb.test()
async def outlier_run(dut):
    """A single outlier is rejected, and a run of them only up to SERVO_OUTLIER_RUN, with pairs 1,400 cycles apart."""

    async def body(env):
        bench = slave_bench(env, ppm(30), TAI_START_NS + env.rng.randrange(10**9), interval=PAIR_SPACING)
        await bench.set_domain(SLAVE_INDEX, SLAVE_NUMBER, SLAVE_PORT)
        await bench.set_servo(**gains(outlier=50, outlier_run=3, step_threshold=1000))
        await bench.start()

        def errors(index):
            if index == 12:
                return 70
            if 17 <= index < 23:
                return -70
            return 0

        records = await run_intervals(env, bench, 30, errors)
        await bench.check_counters()
        env.log.info("outcomes: %s", outcome_line(bench))
        kinds = [record.outcome.kind for record in records]
        expected = {12: "outlier", 17: "outlier", 18: "outlier", 19: "outlier", 20: "sample"}
        for index, kind in expected.items():
            if kinds[index] != kind:
                env.error(f"test setup: interval {index} is {kinds[index]} in the model, meant to be {kind}")

    await run(dut, body, 4203, 32 * PAIR_SPACING + 20_000)


@cocotb.test()
async def clamp(dut):
    """The word stops at SERVO_FREQ_LIMIT either way, leaves it as soon as the error turns, and is 0 when disabled."""

    async def body(env):
        bench = slave_bench(env, ppm(120), TAI_START_NS + env.rng.randrange(10**9))
        limit = round(servo_loop.INC_NOM * 50e-6)
        await bench.set_domain(SLAVE_INDEX, SLAVE_NUMBER, SLAVE_PORT)
        await bench.set_servo(**gains(freq_limit=limit))
        await bench.start()
        records = await run_intervals(env, bench, 10)
        bench.gm.set_rate(real_ns(bench.next_sof) - 100, ppm(-120))
        records += await run_intervals(env, bench, 10)
        bench.gm.set_rate(real_ns(bench.next_sof) - 100, ppm(0))
        records += await run_intervals(env, bench, 8)

        # PHC_FREQ waits while the servo runs and is in force from the cycle after the servo is disabled
        word = env.rng.randrange(-(1 << 20), 1 << 20)
        await env.write(regs.PHC_FREQ, word & 0xFFFF_FFFF)
        env.phc.freq.pop()
        await env.wait_cycles(100)
        await bench.check_snapshot("PHC_FREQ written while the servo runs")
        access = await env.write(regs.SERVO_CFG, SLAVE_INDEX << 1)
        bench.model.set_servo(enable=False)
        env.phc.freq.append((access + 1, word))
        await env.wait_cycles(100)
        if await env.read(regs.SERVO_FREQ):
            env.error("SERVO_FREQ is not 0 while the servo is disabled")
        await bench.check_snapshot("servo disabled")
        access = await env.write(regs.SERVO_CFG, SLAVE_INDEX << 1 | 1)
        bench.model.set_servo(enable=True)
        env.phc.freq.append((access + 1, 0))
        await env.wait_cycles(100)
        await bench.check_snapshot("servo enabled again")
        records += await run_intervals(env, bench, 3)

        await bench.check_counters()
        words = [record.outcome.y for record in records if record.outcome.kind == "sample"]
        if limit not in words or -limit not in words or not bench.model.counts["servo_clamped"]:
            env.error(f"test setup: the model's word did not reach both limits ({min(words)} to {max(words)})")
        env.log.info("clamped %d times, word %d to %d", bench.model.counts["servo_clamped"], min(words), max(words))

    await run(dut, body, 4204, 33 * INTERVAL + 20_000)


@cocotb.test()
async def servo_step(dut):
    """Offsets beyond SERVO_STEP_THRESHOLD step the PHC, forward and back, by whole nanoseconds and seconds."""

    async def body(env):
        bench = slave_bench(env, ppm(-40), TAI_START_NS + env.rng.randrange(10**9))
        await bench.set_domain(SLAVE_INDEX, SLAVE_NUMBER, SLAVE_PORT)
        await bench.set_servo(**gains())
        await bench.start()
        records = await run_intervals(env, bench, 6)
        for jump in (Fraction(501, 2), -(3 * 10**9 + 123_456_789), Fraction(203, 2), -Fraction(203, 2)):
            bench.gm.jump(real_ns(bench.next_sof) - 100, jump)
            records += await run_intervals(env, bench, 4)

        # A Sync stamped before the servo's step reaches the PHC belongs to the old epoch and is discarded
        bench.gm.jump(real_ns(bench.next_sof) - 100, 300)
        record = await bench.interval(burst=2, spacing=STALE_SPACING)
        log_interval(env, record)
        kinds = [outcome.kind for outcome in record.outcomes]
        if kinds != ["step", "discarded"]:
            env.error(f"test setup: the model's outcomes of the close pairs are {kinds}")
        records += [record] + await run_intervals(env, bench, 3)

        await bench.check_counters()
        steps = [outcome.step for record in records for outcome in record.outcomes if outcome.kind == "step"]
        env.log.info("steps commanded: %s ns", steps)
        if len(steps) != 6:
            env.error(f"test setup: the model commanded {len(steps)} steps, meant to be 6")

    await run(dut, body, 4205, 28 * INTERVAL + 20_000)
