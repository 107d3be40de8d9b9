"""Servo model: Sync pairing, rate ratio windows, offset and the fixed-point PI loop."""

from dataclasses import dataclass, field

from frames import FOLLOW_UP, SYNC

NUM_DOMAINS = 4
NS = 1 << 16
NS_PER_SECOND = 1_000_000_000
RR_ONE = 1 << 40
RR_MIN = RR_ONE // 2
RR_LIMIT = 3 * RR_ONE // 2
RR_MASK = (1 << 42) - 1
FRT_MODULUS = 1 << 64
INT32_MIN = -(1 << 31)
INT32_MAX = (1 << 31) - 1
GAIN_SHIFT = 16

COUNTERS = (
    "servo_samples",
    "servo_outliers",
    "servo_steps",
    "servo_pairs_discarded",
    "servo_clamped",
    "servo_evt_overflow",
)


def timestamp(seconds: int, nanoseconds: int) -> int:
    """A message timestamp in 2^-16 ns."""
    return (seconds * NS_PER_SECOND + nanoseconds) * NS


def saturate32(value: int) -> int:
    return min(max(value, INT32_MIN), INT32_MAX)


@dataclass
class Message:
    """A Sync or Follow_Up as the servo sees it; body is originTimestamp or preciseOriginTimestamp in 2^-16 ns."""

    msg_type: int
    two_step: bool
    seq_id: int
    source: int
    body: int
    cf: int
    frt: int = 0
    phc: int = 0
    epoch: int = 0


@dataclass
class Pair:
    t1: int
    frt: int
    t2: int
    epoch: int
    source: int
    seq_id: int


@dataclass
class DomainCfg:
    valid: bool = False
    number: int = 0
    upstream_port: int = 0
    rr_window: int = 0
    rr_measured: bool = False
    rr: int = RR_ONE


@dataclass
class Domain:
    cfg: DomainCfg = field(default_factory=DomainCfg)
    held: Message | None = None
    anchor: Pair | None = None
    count: int = 0
    rr: int | None = None


@dataclass
class ServoCfg:
    enable: bool = False
    domain: int = 0
    path_delay_register: bool = False
    path_delay: int = 0
    ka: int = 0
    kb: int = 0
    freq_limit: int = 0
    outlier: int = 0
    outlier_run: int = 0
    step_threshold: int = 0


@dataclass
class Outcome:
    """What the loop did with one pair of the slave domain."""

    kind: str
    offset: int | None = None
    x: int = 0
    y: int = 0
    clamped: bool = False
    step: int = 0

    def step_words(self):
        """PHC_STEP seconds and nanoseconds of a commanded step."""
        return divmod(self.step, NS_PER_SECOND)


class Servo:
    def __init__(self):
        self.domains = [Domain() for _ in range(NUM_DOMAINS)]
        self.cfg = ServoCfg()
        self.link_delay = {}
        self.y = 0
        self.x_prev = 0
        self.offset_prev = None
        self.rejected = 0
        self.offset_register = 0
        self.stale_epoch = None
        self.counts = dict.fromkeys(COUNTERS, 0)

    # Configuration

    def set_domain(self, index, valid, number, upstream_port=0, rr_window=0, rr_measured=False):
        domain = self.domains[index]
        old = domain.cfg
        new = DomainCfg(bool(valid), number, upstream_port, rr_window, bool(rr_measured), old.rr)
        window = (new.valid, new.number, new.upstream_port, new.rr_window)
        if (old.valid, old.number, old.upstream_port, old.rr_window) != window:
            domain.anchor = None
            domain.count = 0
            domain.held = None
        domain.cfg = new

    def set_domain_rr(self, index, rr):
        self.domains[index].cfg.rr = rr & RR_MASK

    def domain_index(self, number):
        for index, domain in enumerate(self.domains):
            if domain.cfg.valid and domain.cfg.number == number:
                return index
        return None

    def set_servo(self, **values):
        was_enabled = self.cfg.enable
        for name, value in values.items():
            if not hasattr(self.cfg, name):
                raise AttributeError(name)
            setattr(self.cfg, name, value)
        if self.cfg.enable and not was_enabled:
            self.restart()
        if not self.cfg.enable:
            self.y = 0

    def restart(self):
        self.x_prev = 0
        self.offset_prev = None
        self.rejected = 0

    def epoch_changed(self):
        """A step of the PHC that the servo did not command."""
        self.restart()

    # Rate ratio

    def rr_in_force(self, index):
        domain = self.domains[index]
        if domain.cfg.rr_measured and domain.rr is not None:
            return domain.rr
        return domain.cfg.rr

    def rr_words(self, index):
        """RR_MEAS_LO and RR_MEAS_HI of a domain."""
        rr = self.domains[index].rr
        if rr is None:
            return 0, 0
        return rr & 0xFFFF_FFFF, (rr >> 32) | (1 << 31)

    def rate(self, index, pair):
        """Feed a pair to the domain's window; returns the new ratio, or None."""
        domain = self.domains[index]
        anchor = domain.anchor
        if anchor is None or anchor.source != pair.source:
            domain.anchor = pair
            domain.count = 0
            return None
        domain.count += 1
        if domain.count < max(1, domain.cfg.rr_window):
            return None
        domain.anchor = pair
        domain.count = 0
        elapsed = (pair.frt - anchor.frt) % FRT_MODULUS
        if elapsed == 0:
            return None
        rr = (pair.t1 - anchor.t1) * RR_ONE // elapsed
        if not RR_MIN <= rr < RR_LIMIT:
            return None
        domain.rr = rr
        return rr

    # Pairing

    def receive(self, port, domain_index, message: Message):
        """A Sync or Follow_Up of class Ptp with a stamp; returns the pair it completes, or None."""
        if domain_index is None:
            return None
        domain = self.domains[domain_index]
        if not domain.cfg.valid or domain.cfg.upstream_port != port:
            return None
        if message.msg_type == SYNC:
            if not message.two_step:
                t1 = message.body + message.cf
                return Pair(t1, message.frt, message.phc, message.epoch, message.source, message.seq_id)
            domain.held = message
            return None
        if message.msg_type == FOLLOW_UP:
            held = domain.held
            if held is None or held.seq_id != message.seq_id or held.source != message.source:
                return None
            domain.held = None
            t1 = message.body + held.cf + message.cf
            return Pair(t1, held.frt, held.phc, held.epoch, held.source, held.seq_id)
        return None

    # Offset and loop

    def path_delay(self, index):
        if self.cfg.path_delay_register:
            return self.cfg.path_delay
        return self.link_delay.get(self.domains[index].cfg.upstream_port, 0)

    def loop(self, index, pair, epoch):
        """Run a pair of a domain through the loop, the PHC being at step epoch epoch; None for another domain."""
        cfg = self.cfg
        if not cfg.enable or index != cfg.domain:
            return None

        # Epoch rule
        if pair.epoch != epoch or pair.epoch == self.stale_epoch:
            self.counts["servo_pairs_discarded"] += 1
            return Outcome("discarded")
        self.stale_epoch = None
        offset = pair.t2 - pair.t1 - self.path_delay(index)
        self.offset_register = saturate32(offset)

        # Step rule
        if cfg.step_threshold and abs(offset) > cfg.step_threshold * NS:
            self.counts["servo_steps"] += 1
            self.restart()
            self.stale_epoch = epoch
            return Outcome("step", offset, y=self.y, step=(-offset) // NS)

        # Outlier rule
        if (
            cfg.outlier
            and self.offset_prev is not None
            and abs(offset - self.offset_prev) > cfg.outlier * NS
            and self.rejected < cfg.outlier_run
        ):
            self.rejected += 1
            self.counts["servo_outliers"] += 1
            return Outcome("outlier", offset, y=self.y)

        # PI with clamp
        x = saturate32(-offset)
        raw = self.y + ((cfg.ka * x - cfg.kb * self.x_prev) >> GAIN_SHIFT)
        y = min(max(raw, -cfg.freq_limit), cfg.freq_limit)
        clamped = y != raw
        if clamped:
            self.counts["servo_clamped"] += 1
        self.counts["servo_samples"] += 1
        self.y = y
        self.x_prev = x
        self.offset_prev = offset
        self.rejected = 0
        return Outcome("sample", offset, x, y, clamped)

    def freq_word(self):
        """SERVO_FREQ as read."""
        return self.y & 0xFFFF_FFFF

    def offset_word(self):
        """SERVO_OFFSET as read."""
        return self.offset_register & 0xFFFF_FFFF
