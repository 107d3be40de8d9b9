"""Step responses of the servo loop held to the loop analysis."""

from fractions import Fraction

import cocotb
import numpy as np

from analysis import servo_loop
from servo_env import (
    INTERVAL,
    SLAVE_INDEX,
    SLAVE_NUMBER,
    Segment,
    gains,
    ppm,
    real_ns,
    run_intervals,
    servo_signed,
    slave_bench,
)
from topenv import run

INTERVALS = 24
STEP_SECONDS = 100
RX_LATENCY = 37 << 16 | 0x8000
ASYMMETRY = -(3 << 16 | 0x4000)
# Frequency word in force at most this long after the Sync stamp, in cycles
DELAY_BOUND = 1_000
# Stamp and timestamp rounding; SERVO_FREQ may differ by SERVO_KA times as much
ANALYSIS_TOLERANCE_NS = 0.05


async def step_response(env, offset_ns, rate_ppm):
    """Start the loop on a pair whose offset is offset_ns, with the grandmaster rate_ppm fast, and compare."""
    bench = slave_bench(env, ppm(rate_ppm), 0)
    await bench.set_domain(SLAVE_INDEX, SLAVE_NUMBER, bench.port)
    await bench.set_port(rx_latency=RX_LATENCY, asymmetry=ASYMMETRY)
    await bench.step_phc(STEP_SECONDS, 0)
    await bench.set_servo(**gains(step_threshold=0))
    await bench.start()

    # The grandmaster is placed so that the first pair measures offset_ns with the calibration included
    first = real_ns(bench.next_sof)
    rate = bench.gm.rate_at(first)
    calibration = Fraction(ASYMMETRY - RX_LATENCY, 65536)
    target = STEP_SECONDS * 10**9 + first + calibration - offset_ns
    bench.gm.segments = [Segment(Fraction(0), target - first * rate, rate)]

    records = await run_intervals(env, bench, INTERVALS)
    await bench.check_counters()

    measured = np.array([servo_signed(record.offset_read) / 65536 for record in records])
    delays = [record.delay for record in records if record.delay is not None]
    if not delays:
        env.error("the frequency word never changed")
        return
    if max(delays) > DELAY_BOUND:
        env.error(f"the frequency word came into force up to {max(delays)} cycles after the Sync stamp")

    # The analysis with the word of each interval in force when the design put it there, and the ideal loop
    typical = int(np.median(delays))
    seen_delays = [typical if record.delay is None else record.delay for record in records]
    timed, timed_words = servo_loop.loop_sequence(measured[0], rate_ppm, seen_delays)
    words = np.array([servo_signed(record.freq_read) for record in records])

    def theory(late):
        response = servo_loop.offset_step_response(measured[0], INTERVALS, delay=late)
        return response + servo_loop.frequency_step_response(rate_ppm, INTERVALS, delay=late)

    timed_error = np.max(np.abs(measured - timed))
    word_error = np.max(np.abs(words - timed_words))
    word_tolerance = servo_loop.SERVO_KA * ANALYSIS_TOLERANCE_NS
    ideal_error = np.max(np.abs(measured - theory(0)))
    band = np.max(np.abs(theory(DELAY_BOUND) - theory(0))) + ANALYSIS_TOLERANCE_NS
    env.log.info(
        "step response: word in force %d to %d cycles after the stamp; largest error %.4f ns and %d in SERVO_FREQ "
        "(peak %d) against the analysis with those delays, %.4f ns against the analysis with the word in force at "
        "the Sync (band %.4f ns)",
        min(delays),
        max(delays),
        timed_error,
        word_error,
        np.max(np.abs(words)),
        ideal_error,
        band,
    )
    if timed_error > ANALYSIS_TOLERANCE_NS:
        env.error(f"offsets differ from the analysis with the measured delays by up to {timed_error:.4f} ns")
    if word_error > word_tolerance:
        env.error(f"SERVO_FREQ differs from the analysis with the measured delays by up to {word_error:.0f}")
    if ideal_error > band:
        env.error(f"offsets differ from the analysis by up to {ideal_error:.4f} ns, beyond the band of {band:.4f} ns")


@cocotb.test()
async def offset_step(dut):
    """A 4 ns offset at the loop start decays as the analysis says."""

    async def body(env):
        await step_response(env, 4, 0)

    await run(dut, body, 4201, (INTERVALS + 2) * INTERVAL + 20_000)


@cocotb.test()
async def frequency_step(dut):
    """A grandmaster 100 ppm fast from a zero offset gives the analysis' frequency step response."""

    async def body(env):
        await step_response(env, 0, servo_loop.GRANDMASTER_PPM)

    await run(dut, body, 4202, (INTERVALS + 2) * INTERVAL + 20_000)
