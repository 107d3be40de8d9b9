"""Exact correction arithmetic of the residence-time pipeline."""

from dataclasses import dataclass
from enum import IntEnum
from fractions import Fraction

STAMP_BITS = 64
CF_BITS = 64
RR_BITS = 42
RR_FRAC_BITS = 40
LINK_DELAY_BITS = 32

STAMP_MODULUS = 1 << STAMP_BITS
RESIDENCE_LIMIT = 1 << 40
RR_ONE = 1 << RR_FRAC_BITS
RR_MIN = RR_ONE // 2
RR_LIMIT = 3 * RR_ONE // 2
CF_MAX = (1 << (CF_BITS - 1)) - 1
CF_MIN = -(1 << (CF_BITS - 1))

# One nanosecond in correctionField units (2^-16 ns)
NS = 1 << 16


class Kind(IntEnum):
    """Request kinds, numbered as on the request port."""

    ONE_STEP = 0
    RESIDENCE = 1
    TURNAROUND = 2


@dataclass(frozen=True)
class Result:
    """Value and flags of one answered request."""

    value: int
    poison: bool
    saturated: bool

    @property
    def field(self) -> int:
        """Value as the unsigned 64-bit correctionField."""
        return self.value & ((1 << CF_BITS) - 1)


def to_signed(value: int, bits: int) -> int:
    """Two's complement reading of the low bits of value."""
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def residence(in_stamp: int, eg_stamp: int) -> int:
    """Residence eg_stamp - in_stamp modulo 2^64, read as signed."""
    return to_signed(eg_stamp - in_stamp, STAMP_BITS)


def rate_in_range(rr: int) -> bool:
    """True when the Q2.40 rate ratio lies within one half of 1."""
    return RR_MIN <= rr < RR_LIMIT


def effective_rate(kind: Kind, rr: int) -> int:
    """Rate ratio the request is computed with (exactly 1 for a turnaround)."""
    return RR_ONE if kind == Kind.TURNAROUND else rr


def is_poisoned(kind: Kind, in_stamp_valid: bool, r: int, rr: int) -> bool:
    """True when the request cannot be corrected."""
    if not in_stamp_valid:
        return True
    if r < 0 or r >= RESIDENCE_LIMIT:
        return True
    return not rate_in_range(effective_rate(kind, rr))


def scaled_residence(r: int, rr: int) -> Fraction:
    """Exact R * rr in 2^-16 ns."""
    return Fraction(r * rr, RR_ONE)


def exact_total(kind: Kind, r: int, rr: int, cf_in: int, link_delay: int) -> Fraction:
    """Exact unrounded result in 2^-16 ns, before saturation."""
    scaled = scaled_residence(r, effective_rate(kind, rr))
    if kind == Kind.RESIDENCE:
        return scaled
    if kind == Kind.TURNAROUND:
        return to_signed(cf_in, CF_BITS) + scaled
    return to_signed(cf_in, CF_BITS) + scaled + link_delay


def round_half_even(x: Fraction) -> int:
    """Nearest integer, ties to the even one."""
    return round(x)


def saturate(value: int) -> tuple[int, bool]:
    """Clamp to the signed 64-bit range and tell whether it clamped."""
    clamped = min(max(value, CF_MIN), CF_MAX)
    return clamped, clamped != value


def correct(
    kind: Kind,
    in_stamp_valid: bool,
    in_stamp: int,
    eg_stamp: int,
    cf_in: int,
    rr: int,
    link_delay: int,
) -> Result:
    """Expected answer to one request; a poisoned answer carries cf_in."""
    kind = Kind(kind)
    if not 0 <= rr < (1 << RR_BITS):
        raise ValueError(f"rate ratio {rr:#x} is wider than {RR_BITS} bits")
    if not 0 <= link_delay < (1 << LINK_DELAY_BITS):
        raise ValueError(f"link delay {link_delay:#x} is wider than {LINK_DELAY_BITS} bits")

    r = residence(in_stamp, eg_stamp)
    if is_poisoned(kind, in_stamp_valid, r, rr):
        return Result(to_signed(cf_in, CF_BITS), True, False)

    rounded = round_half_even(exact_total(kind, r, rr, cf_in, link_delay))
    value, saturated = saturate(rounded)
    return Result(value, False, saturated)
