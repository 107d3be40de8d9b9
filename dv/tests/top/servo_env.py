"""Grandmaster model and the servo bench shared by the servo and rate ratio tests."""

import copy
from dataclasses import dataclass, field
from fractions import Fraction

import regs
import servo
from analysis import servo_loop
from engine import CYCLE_TIME, MASK64, NS_PER_SECOND, TIME_UNIT_PER_NS, frt_stamp
from pdelay import record_delay
from frames import FOLLOW_UP, SYNC, TWO_STEP_FLAG, UDP_EVENT, UDP_GENERAL, FrameSpec, ptp_message
from servo import NS, Message, Servo

INTERVAL = 2048
CYCLE_NS = Fraction(40, 17)
# Reads wait this long after a pair's last beat, past the few hundred cycles the arithmetic may take
SETTLE_CYCLES = 1000
TAI_START_NS = 1_735_689_637 * 10**9

# Use case 3 runs at most this long: the step, the lock limit and the hold time
LOCK_INTERVALS = 1 + servo_loop.LOCK_LIMIT + servo_loop.HOLD_INTERVALS
LOCK_WATCHDOG = (LOCK_INTERVALS + 4) * INTERVAL + 20_000

# Servo engine timing: a pair is taken 2 cycles after its record arrives when the engine is idle, and an accepted
# pair's word is in force a fixed number of cycles after the take
TAKE_AFTER_RECORD = 2
WORD_AFTER_TAKE = 62
COMPARE_CYCLES = 36
WINDOW_CYCLES = 134
EMPTY_WINDOW_CYCLES = 28
OTHER_HOLD = 23
OTHER_WINDOW_HOLD = 157
OTHER_EMPTY_WINDOW_HOLD = 51

# The slave domain of the servo tests
SLAVE_PORT = 2
SLAVE_INDEX = 1
SLAVE_NUMBER = 24


def ppm(value) -> Fraction:
    return 1 + Fraction(value) / 1_000_000


def real_ns(time_units) -> Fraction:
    return Fraction(time_units, TIME_UNIT_PER_NS)


def domain_cfg_word(number, upstream_port, rr_window=0, rr_measured=False, valid=True):
    return number | upstream_port << 8 | int(rr_measured) << 12 | rr_window << 16 | int(valid) << 31


@dataclass
class Segment:
    real: Fraction
    time: Fraction
    rate: Fraction


class Grandmaster:
    """A master clock running at rate against the bridge's nominal FRT, with uniform stamp noise."""

    def __init__(self, rng, domain, rate, start_ns, source, two_step=False, noise_cycles=0, udp=False, vlans=()):
        self.rng = rng
        self.vlans = list(vlans)
        self.domain = domain
        self.segments = [Segment(Fraction(0), Fraction(start_ns), Fraction(rate))]
        self.source = source
        self.two_step = two_step
        self.noise_cycles = noise_cycles
        self.udp = udp
        self.sequence = rng.randrange(1 << 16)

    def time(self, at_ns) -> Fraction:
        """Grandmaster time in ns at real time at_ns."""
        segment = [s for s in self.segments if s.real <= at_ns][-1]
        return segment.time + (at_ns - segment.real) * segment.rate

    def set_rate(self, at_ns, rate):
        self.segments.append(Segment(Fraction(at_ns), self.time(at_ns), Fraction(rate)))

    def jump(self, at_ns, delta_ns):
        segment = self.segments[-1]
        self.segments.append(Segment(Fraction(at_ns), self.time(at_ns) + delta_ns, segment.rate))

    def rate_at(self, at_ns) -> Fraction:
        return [s for s in self.segments if s.real <= at_ns][-1].rate

    def stamp(self, at_ns, error_ns=0) -> int:
        """Departure stamp in 2^-16 ns, noise included."""
        noise = Fraction(self.rng.randint(-(1 << 16), 1 << 16), 1 << 16) * self.noise_cycles * CYCLE_NS
        return int((self.time(at_ns) + noise + error_ns) * NS // 1)

    def messages(self, departure_ns, error_ns=0):
        """The frames of one Sync and the messages the servo model reads from them."""
        self.sequence = (self.sequence + 1) & 0xFFFF
        t1 = self.stamp(departure_ns, error_ns)
        upstream = self.rng.randint(-500 * NS, 2000 * NS)
        origin = (t1 - upstream) // NS
        cf_total = t1 - origin * NS
        if not self.two_step:
            frame = self.frame(SYNC, 0, cf_total, origin)
            return [(frame, Message(SYNC, False, self.sequence, self.source, origin * NS, cf_total))]
        cf_sync = self.rng.randint(-1000 * NS, 1000 * NS)
        rough = origin + self.rng.randrange(10_000)
        sync = self.frame(SYNC, TWO_STEP_FLAG, cf_sync, rough)
        follow = self.frame(FOLLOW_UP, 0, cf_total - cf_sync, origin)
        return [
            (sync, Message(SYNC, True, self.sequence, self.source, rough * NS, cf_sync)),
            (follow, Message(FOLLOW_UP, False, self.sequence, self.source, origin * NS, cf_total - cf_sync)),
        ]

    def frame(self, msg_type, flags, cf, origin_ns):
        ptp = bytearray(
            ptp_message(msg_type, seq_id=self.sequence, domain=self.domain, flags=flags, cf=cf, src_port_id=self.source)
        )
        seconds, nanoseconds = divmod(origin_ns, NS_PER_SECOND)
        ptp[34:44] = (seconds % (1 << 48)).to_bytes(6, "big") + nanoseconds.to_bytes(4, "big")
        udp_port = UDP_GENERAL if msg_type == FOLLOW_UP else UDP_EVENT
        return FrameSpec(ptp=bytes(ptp), udp=self.udp, udp_port=udp_port, vlans=self.vlans).build()


@dataclass
class Interval:
    """What one Sync interval gave: the model's outcome, the registers read and the true offset."""

    index: int
    tag_cycle: int
    outcome: object = None
    outcomes: list = field(default_factory=list)
    change: tuple | None = None
    pair_end: int = 0
    rr: int | None = None
    offset_read: int | None = None
    freq_read: int | None = None
    apply_cycle: int | None = None
    delay: int | None = None
    true_offset: float | None = None
    true_peak: float | None = None


class ServoBench:
    """Drives a grandmaster's Syncs into one port and holds the servo and PHC models to the design."""

    def __init__(
        self, env, grandmaster, port, domain_index, link_ns=0, follow_gap=(200, 600), watch_phc=True, interval=INTERVAL
    ):
        self.env = env
        self.interval_cycles = interval
        self.gm = grandmaster
        self.port = port
        self.domain_index = domain_index
        self.link_ns = Fraction(link_ns)
        self.follow_gap = follow_gap
        self.watch_phc = watch_phc
        self.model = Servo()
        self.rx_latency = 0
        self.asymmetry = 0
        self.intervals = []
        self.next_sof = None
        self.hooks = []
        self.phc_misses = []

    # Configuration, mirrored into the model

    async def set_domain(self, index, number, upstream_port, rr_window=0, rr_measured=False, valid=True):
        word = domain_cfg_word(number, upstream_port, rr_window, rr_measured, valid)
        await self.env.write(regs.domain_cfg(index), word)
        self.model.set_domain(index, valid, number, upstream_port, rr_window, rr_measured)

    async def set_port(self, rx_latency=0, asymmetry=0, link_delay=0):
        env = self.env
        await env.write(regs.rx_latency(self.port), rx_latency)
        await env.write(regs.asymmetry(self.port), asymmetry & 0xFFFF_FFFF)
        await env.write(regs.link_delay(self.port), link_delay)
        self.rx_latency = rx_latency
        self.asymmetry = asymmetry
        self.model.link_delay[self.port] = link_delay

    async def set_servo(
        self,
        enable=True,
        domain=None,
        path_delay=None,
        ka=0,
        kb=0,
        freq_limit=0,
        outlier=0,
        outlier_run=0,
        step_threshold=0,
    ):
        env = self.env
        domain = self.domain_index if domain is None else domain
        await env.write(regs.SERVO_KA, ka)
        await env.write(regs.SERVO_KB, kb)
        await env.write(regs.SERVO_FREQ_LIMIT, freq_limit)
        await env.write(regs.SERVO_OUTLIER, outlier)
        await env.write(regs.SERVO_OUTLIER_RUN, outlier_run)
        await env.write(regs.SERVO_STEP_THRESHOLD, step_threshold)
        await env.write(regs.SERVO_PATH_DELAY, path_delay or 0)
        word = int(enable) | domain << 1 | int(path_delay is not None) << 3
        await env.write(regs.SERVO_CFG, word)
        self.model.set_servo(
            enable=enable,
            domain=domain,
            path_delay_register=path_delay is not None,
            path_delay=path_delay or 0,
            ka=ka,
            kb=kb,
            freq_limit=freq_limit,
            outlier=outlier,
            outlier_run=outlier_run,
            step_threshold=step_threshold,
        )

    async def step_phc(self, seconds, nanoseconds):
        """A step written through PHC_CMD; the servo sees the epoch change."""
        env = self.env
        await env.write(regs.PHC_STEP_SEC_LO, seconds & 0xFFFF_FFFF)
        await env.write(regs.PHC_STEP_SEC_HI, (seconds >> 32) & 0xFFFF)
        await env.write(regs.PHC_STEP_NS, nanoseconds)
        access = await env.write(regs.PHC_CMD, 1)
        self.model.epoch_changed()
        return access

    # Stamps

    def phc_stamp(self, tag_cycle, subns):
        """Sync PHC stamp: the published time of the tag cycle in 2^-16 ns plus the offset and calibration."""
        published = self.env.phc.published(tag_cycle) >> 16
        return published + (subns << 8) - self.rx_latency + self.asymmetry

    def frt_stamp(self, tag_cycle, subns):
        """T_in without the asymmetry."""
        return (frt_stamp(tag_cycle) + (subns << 8) - self.rx_latency) & MASK64

    def phc_ns(self, real) -> Fraction:
        """True PHC time in ns at a real time in ns, interpolated at the nominal rate within a cycle."""
        cycle = int(real // CYCLE_NS)
        return Fraction(self.env.phc.published(cycle), 1 << 32) + (real - cycle * CYCLE_NS)

    def true_offset(self, real) -> float:
        return float(self.phc_ns(real) - self.gm.time(real))

    # One Sync interval

    async def start(self, delay_cycles=64):
        env = self.env
        self.next_sof = (env.cycle + delay_cycles) * CYCLE_TIME + env.rng.randrange(CYCLE_TIME)

    async def interval(self, error_ns=0, between=None, burst=1, spacing=0):
        """Send one Sync (and Follow_Up), run the model on the pair and hold the registers to it.

        between(bench) runs after the Sync has entered the engine and before the Follow_Up does. A burst sends
        further one-step Syncs spacing cycles apart, whose pairs may change the frequency word once at most.
        """
        env = self.env
        index = len(self.intervals)
        sof = max(self.next_sof, env.mac_rx.earliest(self.port))
        self.next_sof = sof + self.interval_cycles * CYCLE_TIME
        sent = []
        for number in range(burst):
            at = sof + number * spacing * CYCLE_TIME
            for position, (frame, message) in enumerate(self.gm.messages(real_ns(at) - self.link_ns, error_ns)):
                if position:
                    at += env.rng.randint(*self.follow_gap) * CYCLE_TIME
                sent.append((env.mac_rx.send(self.port, frame, sof_time=at), message))
        record = Interval(index, sent[0][0].tag_cycle)
        self.intervals.append(record)

        # The model sees each frame once the engine has it
        domain_index = self.model.domain_index(self.gm.domain)
        for position, (item, message) in enumerate(sent):
            pair_end = item.delivery + len(item.beats)
            await self.wait_until(pair_end + 8)
            message.frt = self.frt_stamp(item.tag_cycle, item.subns)
            message.phc = self.phc_stamp(item.tag_cycle, item.subns)
            message.epoch = env.phc.epoch(item.tag_cycle)
            pair = self.model.receive(self.port, domain_index, message)
            if pair is not None:
                self.run_pair(record, domain_index, pair, pair_end, item)
            if position == 0 and between is not None:
                await between(self)
        record.outcome = record.outcomes[0] if record.outcomes else None
        record.pair_end = pair_end

        await self.wait_until(pair_end + SETTLE_CYCLES)
        await self.check_registers(record, domain_index)
        sof_ns = real_ns(sent[0][0].sof_time)
        record.true_offset = self.true_offset(sof_ns)
        record.true_peak = record.true_offset
        if record.apply_cycle is not None:
            edge = (record.apply_cycle + env.mac_tx.rl + 1) * CYCLE_NS
            record.true_peak = max(record.true_offset, self.true_offset(edge), key=abs)
        for hook in self.hooks:
            hook(self, record)
        return record

    def run_pair(self, record, domain_index, pair, pair_end, item):
        """The model's rate window and loop for one pair, what it does to the PHC, and when.

        The engine takes the pair from the record of its last message, E cycles after that message's last beat.
        """
        env = self.env
        model = self.model
        domain = model.domains[domain_index]
        anchor = domain.anchor
        window = anchor is not None and anchor.source == pair.source and domain.count + 1 >= max(1, domain.cfg.rr_window)
        empty = window and pair.t1 - anchor.t1 <= 0
        slave = model.cfg.enable and domain_index == model.cfg.domain
        compares = int(bool(model.cfg.step_threshold))
        if model.cfg.outlier and model.offset_prev is not None and model.rejected < model.cfg.outlier_run:
            compares += 1
        last_beat = item.delivery + len(item.beats) - 1
        taken = max(last_beat + record_delay(len(item.frame), item.lane) + TAKE_AFTER_RECORD, getattr(env, "servo_free", 0))

        rr = model.rate(domain_index, pair)
        if rr is not None:
            record.rr = rr
            if domain.cfg.rr_measured:
                self.follow_rr(domain_index)
        if not slave:
            hold = OTHER_EMPTY_WINDOW_HOLD if empty else OTHER_WINDOW_HOLD if window else OTHER_HOLD
            env.servo_free = taken + hold
        y_before = model.y
        outcome = model.loop(domain_index, pair, env.phc.epoch(pair_end))
        if outcome is None:
            return
        record.outcomes.append(outcome)
        if outcome.kind == "step":
            env.phc.steps.append((pair_end, outcome.step << 32))
        if outcome.kind != "sample":
            return
        apply = taken + WORD_AFTER_TAKE + COMPARE_CYCLES * compares
        apply += EMPTY_WINDOW_CYCLES if empty else WINDOW_CYCLES if window else 0
        env.servo_free = apply
        if outcome.y != y_before:
            if record.change is not None:
                env.error(f"test setup: interval {record.index} changes the frequency word twice")
            env.phc.freq.append((apply, outcome.y))
            record.change = (apply, y_before)
            record.apply_cycle = apply
            record.delay = apply + env.mac_tx.rl + 1 - record.tag_cycle

    async def wait_until(self, cycle):
        env = self.env
        if env.cycle < cycle:
            await env.wait_cycles(cycle - env.cycle)

    def follow_rr(self, index):
        """The records of later frames carry the measured ratio."""
        env = self.env
        env.cfg = copy.deepcopy(env.cfg)
        env.cfg.domains[index].rr = self.model.rr_in_force(index)
        env.cfg_version += 1

    async def check_registers(self, record, index):
        env = self.env
        model = self.model
        lo, hi = await env.read(regs.rr_meas_lo(index)), await env.read(regs.rr_meas_hi(index))
        expected = model.rr_words(index)
        if (lo, hi) != expected:
            env.error(
                f"interval {record.index}: RR_MEAS reads {hi:#010x}_{lo:08x}, "
                f"model {expected[1]:#010x}_{expected[0]:08x}"
            )
        if not model.cfg.enable:
            return
        record.offset_read = await env.read(regs.SERVO_OFFSET)
        record.freq_read = await env.read(regs.SERVO_FREQ)
        outcome = record.outcome
        if record.offset_read != model.offset_word():
            self.env.error(
                f"interval {record.index}: SERVO_OFFSET reads {servo_signed(record.offset_read)}, "
                f"model {servo_signed(model.offset_word())} ({outcome.kind if outcome else 'no pair'})"
            )
        if record.freq_read != model.freq_word():
            self.env.error(
                f"interval {record.index}: SERVO_FREQ reads {servo_signed(record.freq_read)}, "
                f"model {servo_signed(model.freq_word())} ({outcome.kind if outcome else 'no pair'})"
            )
            self.follow_design_freq(record, servo_signed(record.freq_read))
        if self.watch_phc:
            await self.check_phc(record)

    def follow_design_freq(self, record, y_design):
        """After a reported mismatch the PHC model takes the design's word, so that later figures stay meaningful."""
        phc = self.env.phc
        change_end, y_before = record.change or (record.pair_end, self.model.y)
        phc.freq = [entry for entry in phc.freq if entry[0] != change_end]
        record.change = None
        if y_design != y_before:
            phc.freq.append((change_end, y_design))
            record.change = (change_end, y_before)
        self.model.y = y_design

    async def snapshot(self, label):
        """Read the PHC snapshot; returns its access cycle and how far it is ahead of the model, in 2^-32 ns."""
        env = self.env
        seconds_lo, _, cycle = await env.apb.access(regs.PHC_TIME_SEC_LO)
        seconds_hi = await env.read(regs.PHC_TIME_SEC_HI)
        nanoseconds = await env.read(regs.PHC_TIME_NS)
        frac = await env.read(regs.PHC_TIME_FRAC)
        seconds = (seconds_hi & 0xFFFF) << 32 | seconds_lo
        seen = ((seconds * NS_PER_SECOND + nanoseconds) << 32) + frac
        phc = env.phc
        expected = phc.published(cycle) % ((1 << 48) * NS_PER_SECOND << 32)
        epoch = seconds_hi >> 24 & 3
        if epoch != phc.epoch(cycle):
            self.env.error(f"{label}: snapshot epoch {epoch}, model {phc.epoch(cycle)}")
        return cycle, seen - expected

    async def check_snapshot(self, label):
        _, difference = await self.snapshot(label)
        if difference:
            self.env.error(f"{label}: PHC differs from the model by {difference / 2**32:.4f} ns")

    async def check_phc(self, record):
        """Snapshot the PHC against the model, whose new frequency word is in force from the cycle the rule gives."""
        env = self.env
        phc = env.phc
        cycle, difference = await self.snapshot(f"interval {record.index}")
        if not difference:
            return
        message = f"interval {record.index}: PHC differs from the model by {difference / 2**32:.4f} ns"
        self.phc_misses.append(message)

        # The model then follows the design, so that the figures of later intervals stay meaningful, and the
        # misses are reported once with the counters
        if record.change is not None:
            apply, y_before = record.change
            entry = next(item for item in phc.freq if item[0] == apply)
            moved, rest = divmod(difference, -(entry[1] - y_before))
            if not rest:
                message += f", as if the new word were in force from cycle {apply + moved} instead of {apply}"
                self.phc_misses[-1] = message
                env.log.warning(message)
                phc.freq.remove(entry)
                phc.freq.append((apply + moved, entry[1]))
                record.change = (apply + moved, y_before)
                record.apply_cycle = apply + moved
                return
        env.log.warning(message)
        phc.steps.append((record.pair_end, difference))

    async def check_counters(self):
        """The servo counters against the model, and the intervals in which the PHC missed the model."""
        env = self.env
        if self.phc_misses:
            env.error(f"PHC differs from the model in {len(self.phc_misses)} intervals, first {self.phc_misses[0]}")
        for name in servo.COUNTERS:
            value = await env.read(regs.global_counter(name))
            if value != self.model.counts[name]:
                env.error(f"{name} reads {value}, model {self.model.counts[name]}")

    # Figures

    def lock_interval(self, limit_ns):
        """First interval from which every later true offset stays within limit_ns."""
        lock = None
        for record in self.intervals:
            inside = abs(record.true_peak) <= limit_ns
            if not inside:
                lock = None
            elif lock is None:
                lock = record.index
        return lock


OUTCOME_MARKS = {"sample": ".", "step": "S", "outlier": "o", "discarded": "d"}


def outcome_line(bench):
    """One mark per interval: sample, step, outlier, discarded, or a dash for no loop."""
    kinds = [record.outcome.kind if record.outcome else None for record in bench.intervals]
    return "".join(OUTCOME_MARKS.get(kind, "-") for kind in kinds)


def servo_signed(word):
    return word - (1 << 32) if word >> 31 else word


def gains(**overrides):
    """Servo registers of the analysis, with some replaced."""
    values = dict(
        ka=servo_loop.SERVO_KA,
        kb=servo_loop.SERVO_KB,
        freq_limit=servo_loop.SERVO_FREQ_LIMIT,
        outlier=0,
        outlier_run=0,
        step_threshold=servo_loop.SERVO_STEP_THRESHOLD,
    )
    values.update(overrides)
    return values


def slave_bench(env, rate, start_ns, two_step=False, noise_cycles=0, udp=False, link_ns=0, interval=INTERVAL):
    """A grandmaster on the slave port, with every other port idle and nothing forwarded."""
    rng = env.rng
    gm = Grandmaster(rng, SLAVE_NUMBER, rate, start_ns, rng.getrandbits(80), two_step, noise_cycles, udp)
    env.fabric.routes[SLAVE_PORT] = 0
    env.mac_tx.blocked = 0xFF
    return ServoBench(env, gm, SLAVE_PORT, SLAVE_INDEX, link_ns=link_ns, interval=interval)


def log_interval(env, record):
    outcome = record.outcome
    env.log.info(
        "interval %3d: %-10s SERVO_OFFSET %10.4f ns  SERVO_FREQ %9d  true offset %9.4f ns  delay %s",
        record.index,
        outcome.kind if outcome else "-",
        servo_signed(record.offset_read or 0) / 65536,
        servo_signed(record.freq_read or 0),
        record.true_offset,
        record.delay,
    )


async def run_intervals(env, bench, count, errors=None):
    """count intervals; errors(index) gives the grandmaster's stamp error in ns."""
    records = []
    for _ in range(count):
        error = 0 if errors is None else errors(len(bench.intervals))
        record = await bench.interval(error_ns=error)
        log_interval(env, record)
        records.append(record)
    return records


async def lock_run(env, rate, two_step, link_ns, path_register, rr_window=16, udp=None):
    """Use case 3: lock within the limit of intervals, then hold the peak true offset for the hold time."""
    start = TAI_START_NS + env.rng.randrange(10**9)
    udp = two_step if udp is None else udp
    bench = slave_bench(env, rate, start, two_step=two_step, noise_cycles=1, udp=udp, link_ns=link_ns)
    await bench.set_domain(SLAVE_INDEX, SLAVE_NUMBER, SLAVE_PORT, rr_window=rr_window)
    link_word = link_ns << 16
    await bench.set_port(link_delay=0 if path_register else link_word)
    await bench.set_servo(
        **gains(outlier=servo_loop.SERVO_OUTLIER, outlier_run=servo_loop.SERVO_OUTLIER_RUN),
        path_delay=link_word if path_register else None,
    )
    await bench.start()

    # Run until the offset has held the limit for the hold time after the lock, or the lock came too late
    limit = servo_loop.OFFSET_LIMIT_NS
    while len(bench.intervals) < LOCK_INTERVALS:
        log_interval(env, await bench.interval())
        lock = bench.lock_interval(limit)
        if lock is not None and len(bench.intervals) >= lock + servo_loop.HOLD_INTERVALS:
            break
    await bench.check_counters()

    lock = bench.lock_interval(limit)
    if lock is None or lock > servo_loop.LOCK_LIMIT:
        env.error(f"no lock within {servo_loop.LOCK_LIMIT} intervals (lock at {lock})")
        return
    held = bench.intervals[lock : lock + servo_loop.HOLD_INTERVALS]
    if len(held) < servo_loop.HOLD_INTERVALS:
        env.error(f"only {len(held)} intervals after the lock at {lock}")
    peak = max(abs(record.true_peak) for record in held)
    measured = max(abs(servo_signed(record.offset_read)) for record in held) / 65536
    delays = [record.delay for record in bench.intervals if record.delay is not None]
    env.log.info(
        "lock at interval %d, peak true offset %.3f ns and peak SERVO_OFFSET %.3f ns over %d intervals, "
        "word in force %s to %s cycles after the Sync stamp",
        lock,
        peak,
        measured,
        len(held),
        min(delays, default=None),
        max(delays, default=None),
    )
    if peak > limit:
        env.error(f"peak true offset {peak:.3f} ns after the lock exceeds {limit} ns")
