#!/usr/bin/env python3
"""Linear analysis of the servo loop at the register gains the top-level tests use."""

import math
import sys

import numpy as np
from scipy import signal

INTERVAL = 2048
INC_NOM = 0x2_5A5A_5A5A
INC_NOM_NS = INC_NOM / 2**32

# Register values of the locked-slave tests. With a = KR (1 + T/Tn) and b = KR they give KR = 14 and Tn = 7 T in
# the PI law of "Enhancements to the Time Synchronization Standard IEEE-1588 for a System of Cascaded Bridges",
# section 2, equation (1).
SERVO_KA = 0x0010_0000
SERVO_KB = 0x000E_0000
SERVO_FREQ_LIMIT = round(INC_NOM * 500e-6)
SERVO_STEP_THRESHOLD = 100
SERVO_OUTLIER = 50
SERVO_OUTLIER_RUN = 4

# Use case 3
GRANDMASTER_PPM = 100
NOISE_NS = INC_NOM_NS
OFFSET_LIMIT_NS = 6.0
LOCK_LIMIT = 32
HOLD_INTERVALS = 64


def loop_gains(a=SERVO_KA, b=SERVO_KB, interval=INTERVAL):
    """Gains A and B of the loop: the offset change per interval that a and b give for 1 ns of error."""
    return a * interval / 2**32, b * interval / 2**32


def denominator(a=SERVO_KA, b=SERVO_KB, interval=INTERVAL, delay=0):
    """Closed-loop polynomial in z, with the new frequency word in force delay cycles after the Sync."""
    gain_a, gain_b = loop_gains(a, b, interval)
    late = delay / interval
    return np.array(
        [1.0, (1 - late) * gain_a - 2, 1 + late * gain_a - (1 - late) * gain_b, -late * gain_b]
    )


def response(numerator, count, **loop):
    if not np.any(numerator):
        return np.zeros(count)
    system = signal.dlti(np.trim_zeros(numerator, "f"), denominator(**loop), dt=1)
    _, (values,) = signal.dimpulse(system, n=count)
    return values[:, 0]


def offset_step_response(offset_ns, count, **loop):
    """Offset in ns at each Sync after a loop start with an offset of offset_ns and no frequency error."""
    return response(offset_ns * np.array([1.0, -1.0, 0.0, 0.0]), count, **loop)


def frequency_step_response(ppm, count, interval=INTERVAL, **loop):
    """Offset in ns at each Sync after a loop start at zero offset, the grandmaster ppm faster than the PHC."""
    drift = ppm * 1e-6 * INC_NOM_NS * interval
    return response(np.array([0.0, -drift, 0.0, 0.0]), count, interval=interval, **loop)


def loop_sequence(offset_ns, ppm, delays, a=SERVO_KA, b=SERVO_KB, interval=INTERVAL):
    """The same loop stepped by hand, for a word that comes into force after a delay of its own in each interval.

    Returns the offset in ns at each Sync and the frequency word after it, in 2^-32 ns per cycle.
    """
    gain_a, gain_b = loop_gains(a, b, interval)
    drift = ppm * 1e-6 * INC_NOM_NS * interval
    offsets = []
    words = []
    offset, word, error_before = float(offset_ns), 0.0, 0.0
    for delay in delays:
        offsets.append(offset)
        error = -offset
        word_before, word = word, word + gain_a * error - gain_b * error_before
        words.append(word * 2**32 / interval)
        error_before = error
        late = delay / interval
        offset += late * word_before + (1 - late) * word - drift
    return np.array(offsets), np.array(words)


def noise_response(count=4000, a=SERVO_KA, b=SERVO_KB, interval=INTERVAL, delay=0):
    """Offset in ns after 1 ns of error on one grandmaster stamp."""
    gain_a, gain_b = loop_gains(a, b, interval)
    late = delay / interval
    numerator = np.polymul([gain_a, -gain_b], [1 - late, late])
    return response(np.concatenate(([0.0], numerator)), count, a=a, b=b, interval=interval, delay=delay)


def noise_figures(**loop):
    """Power gain, rms and worst-case offset for stamp noise uniform within one cycle either way."""
    impulse = noise_response(**loop)
    power = float(np.sum(impulse**2))
    rms = NOISE_NS / math.sqrt(3) * math.sqrt(power)
    worst = NOISE_NS * float(np.sum(np.abs(impulse)))
    return power, rms, worst


def lock_interval(ppm=GRANDMASTER_PPM, residual_ns=NOISE_NS + 1.0, count=200, **loop):
    """First interval after the loop start from which the worst noise-free offset plus 4 sigma stays in the limit.

    After the servo's step the offset is at most one stamp of noise plus the 1 ns the step drops.
    """
    _, rms, _ = noise_figures(**loop)
    worst = np.zeros(count)
    for sign_offset in (-1, 1):
        for sign_rate in (-1, 1):
            total = offset_step_response(sign_offset * residual_ns, count, **loop)
            total += frequency_step_response(sign_rate * ppm, count, **loop)
            worst = np.maximum(worst, np.abs(total))
    outside = np.nonzero(worst + 4 * rms > OFFSET_LIMIT_NS)[0]
    return 0 if outside.size == 0 else int(outside[-1]) + 1


def settling_interval(values, band_ns=0.1):
    """First interval from which a response stays within band_ns."""
    outside = np.nonzero(np.abs(values) > band_ns)[0]
    return 0 if outside.size == 0 else int(outside[-1]) + 1


def main(argv):
    delay = int(argv[1]) if len(argv) > 1 else 0
    gain_a, gain_b = loop_gains()
    poles = np.roots(denominator(delay=delay))
    power, rms, worst = noise_figures(delay=delay)
    lock = lock_interval(delay=delay)
    offsets = offset_step_response(4.0, 32, delay=delay)
    rates = frequency_step_response(GRANDMASTER_PPM, 64, delay=delay)
    print(f"Servo loop, Sync interval {INTERVAL} cycles, new word in force {delay} cycles after the Sync")
    print(f"  SERVO_KA {SERVO_KA:#010x}  SERVO_KB {SERVO_KB:#010x}  SERVO_FREQ_LIMIT {SERVO_FREQ_LIMIT:#010x}")
    print(f"  SERVO_STEP_THRESHOLD {SERVO_STEP_THRESHOLD} ns  SERVO_OUTLIER {SERVO_OUTLIER} ns run {SERVO_OUTLIER_RUN}")
    print(f"  KR {SERVO_KB / 2**16:g}  Tn {gain_b / (gain_a - gain_b):.3g} T  loop gains A {gain_a:.4f} B {gain_b:.4f}")
    print("  poles " + ", ".join(f"{abs(pole):.4f}" for pole in poles))
    print(f"  linear range {SERVO_FREQ_LIMIT / SERVO_KA:.2f} ns of offset before the clamp")
    print(f"  noise power gain {power:.4f}, offset rms {rms:.3f} ns, worst case {worst:.3f} ns")
    print(f"  lock at interval {lock} after the loop start (limit {LOCK_LIMIT})")
    bound = worst + np.max(np.abs(rates))
    print(f"  locked offset at most {bound:.3f} ns with worst noise and a {GRANDMASTER_PPM} ppm step", end="")
    print(f" (limit {OFFSET_LIMIT_NS} ns)")
    print(f"  4 ns offset step: settles within 0.1 ns at interval {settling_interval(offsets)}")
    peak = int(np.argmax(np.abs(rates)))
    print(
        f"  {GRANDMASTER_PPM} ppm step: peak {abs(rates[peak]):.3f} ns at interval {peak},"
        f" settles within 0.1 ns at interval {settling_interval(rates)}"
    )
    print("  interval  offset step 4 ns  frequency step 100 ppm")
    for index in range(24):
        print(f"  {index:8d}  {offsets[index]:16.4f}  {rates[index]:22.4f}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
