"""Random and directed requests for the correction pipeline."""

import math

from correction import (
    CF_MAX,
    CF_MIN,
    NS,
    RESIDENCE_LIMIT,
    RR_LIMIT,
    RR_MIN,
    RR_ONE,
    Kind,
    exact_total,
)
from rtc_bench import Request

RESIDENCE_MAX = 10_000_000 * NS
RATE_OFFSET_MAX = RR_ONE * 200 // 1_000_000
LINK_DELAY_MIN = 20 * NS
LINK_DELAY_MAX = 500 * NS
RR_BITS_LIMIT = 1 << 42
HALF = 1 << 39
FRACTION_MODULUS = 1 << 40


# Random fields

def random_residence(rng):
    """Residence up to 10 ms, weighted toward every magnitude."""
    pick = rng.random()
    if pick < 0.55:
        return rng.randint(0, RESIDENCE_MAX)
    if pick < 0.85:
        return int(math.exp(rng.uniform(0.0, math.log(RESIDENCE_MAX))))
    if pick < 0.97:
        return rng.randint(0, NS)
    return rng.choice((0, 1, RESIDENCE_MAX))


def random_rate(rng):
    """Rate ratio within 200 ppm of 1, with a few over the whole accepted range."""
    pick = rng.random()
    if pick < 0.75:
        return RR_ONE + rng.randint(-RATE_OFFSET_MAX, RATE_OFFSET_MAX)
    if pick < 0.85:
        return RR_ONE
    if pick < 0.95:
        return RR_ONE + rng.choice((-1, 1)) * rng.choice((RATE_OFFSET_MAX, rng.randint(1, 1 << 12)))
    return rng.randrange(RR_MIN, RR_LIMIT)


def random_cf(rng):
    """Input correctionField, signed, including both ends of the range."""
    pick = rng.random()
    if pick < 0.35:
        return rng.getrandbits(64)
    if pick < 0.65:
        return rng.randint(-(1 << 40), 1 << 40)
    if pick < 0.75:
        return CF_MAX - rng.randint(0, 1 << 42)
    if pick < 0.85:
        return CF_MIN + rng.randint(0, 1 << 42)
    return rng.randint(-1000 * NS, 1000 * NS)


def random_link_delay(rng):
    """Link delay, mostly 20 to 500 ns."""
    pick = rng.random()
    if pick < 0.6:
        return rng.randint(LINK_DELAY_MIN, LINK_DELAY_MAX)
    if pick < 0.85:
        return rng.getrandbits(32)
    return rng.choice((0, (1 << 32) - 1))


def request(rng, kind, r, rr, cf_in=None, link_delay=None, in_stamp_valid=True):
    """Request with a random ingress stamp and the residence r."""
    in_stamp = rng.getrandbits(64)
    return Request(
        kind,
        in_stamp_valid,
        in_stamp,
        in_stamp + r,
        random_cf(rng) if cf_in is None else cf_in,
        rr,
        random_link_delay(rng) if link_delay is None else link_delay,
    )


def random_request(rng, poison_chance=0.02):
    """Request of any kind, now and then one that must be poisoned."""
    kind = rng.choices((Kind.ONE_STEP, Kind.RESIDENCE, Kind.TURNAROUND), weights=(8, 1, 1))[0]
    r = random_residence(rng)
    rr = random_rate(rng)
    valid = True
    if rng.random() < poison_chance:
        which = rng.randrange(4)
        if which == 0:
            valid = False
        elif which == 1:
            r = -rng.randint(1, RESIDENCE_MAX)
        elif which == 2:
            r = RESIDENCE_LIMIT + rng.randint(0, RESIDENCE_MAX)
        else:
            rr = rng.choice((rng.randrange(0, RR_MIN), rng.randrange(RR_LIMIT, RR_BITS_LIMIT)))
    return request(rng, kind, r, rr, in_stamp_valid=valid)


# Products with a chosen fraction

def tie_pair(rng, sign, shift):
    """Residence and rate whose product is an odd multiple of one half unit."""
    offset = sign * (rng.randrange(1, 1 << (27 - shift), 2) << shift)
    r = rng.randrange(1, 1 << (shift + 1), 2) << (39 - shift)
    return r, RR_ONE + offset


def fraction_pair(rng, sign, fraction):
    """Residence and rate whose product has the given fraction in 2^-40 units."""
    offset = sign * rng.randrange(1, RATE_OFFSET_MAX, 2)
    r = fraction * pow(offset, -1, FRACTION_MODULUS) % FRACTION_MODULUS
    return r, RR_ONE + offset


def product_fraction(r, rr):
    """Fraction of R * rr in 2^-40 units."""
    return r * (rr - RR_ONE) % FRACTION_MODULUS


def set_floor(kind, r, rr, link_delay, target):
    """Input correctionField that puts the floor of the exact total on target."""
    return target - math.floor(exact_total(kind, r, rr, 0, link_delay))


# Directed sets

def tie_requests(rng):
    """Exact ties of both parities and their nearest neighbours, both signs of rr - 1."""
    requests = []
    parities = set()

    # Worked example of the correction rule
    example = request(rng, Kind.ONE_STEP, 1_000_000, RR_ONE + (1 << 19), 0, 0)
    assert example.expected.value == 1_000_000
    requests.append(example)

    for sign in (1, -1):
        for shift in range(27):
            for parity in (0, 1):
                r, rr = tie_pair(rng, sign, shift)
                link_delay = random_link_delay(rng)
                target = 2 * rng.randint(-(1 << 40), 1 << 40) + parity
                cf_in = set_floor(Kind.ONE_STEP, r, rr, link_delay, target)
                requests.append(request(rng, Kind.ONE_STEP, r, rr, cf_in, link_delay))
                parities.add((Kind.ONE_STEP, sign, parity))

            r, rr = tie_pair(rng, sign, shift)
            requests.append(request(rng, Kind.RESIDENCE, r, rr))
            parities.add((Kind.RESIDENCE, sign, math.floor(exact_total(Kind.RESIDENCE, r, rr, 0, 0)) & 1))

        for fraction in (0, 1, HALF - 1, HALF + 1, FRACTION_MODULUS - 1):
            for parity in (0, 1):
                for kind in (Kind.ONE_STEP, Kind.RESIDENCE):
                    r, rr = fraction_pair(rng, sign, fraction)
                    link_delay = random_link_delay(rng)
                    cf_in = set_floor(kind, r, rr, link_delay, 2 * rng.randint(0, 1 << 30) + parity)
                    requests.append(request(rng, kind, r, rr, cf_in, link_delay))

    assert not any(req.expected.poison for req in requests)
    assert len(parities) == 8, f"tie parities covered: {sorted(parities)}"
    return requests


def saturation_requests(rng):
    """Totals on and around both ends of the signed 64-bit range."""
    requests = []
    outcomes = set()

    # Top end with every kind of fraction
    for kind in (Kind.ONE_STEP, Kind.TURNAROUND):
        for target in (CF_MAX - 2, CF_MAX - 1, CF_MAX, CF_MAX + 1, CF_MAX + 2, CF_MAX + (1 << 30)):
            pairs = [
                (rng.randint(NS, RESIDENCE_MAX), RR_ONE),
                tie_pair(rng, 1, rng.randrange(27)),
                tie_pair(rng, -1, rng.randrange(27)),
                fraction_pair(rng, 1, HALF - 1),
                fraction_pair(rng, -1, HALF + 1),
                (rng.randint(NS, RESIDENCE_MAX), random_rate(rng)),
            ]
            for r, rr in pairs:
                link_delay = random_link_delay(rng)
                cf_in = set_floor(kind, r, rr, link_delay, target)
                if cf_in > CF_MAX:
                    continue
                req = request(rng, kind, r, rr, cf_in, link_delay)
                requests.append(req)
                outcomes.add((target - CF_MAX, req.expected.saturated))

    # Largest sum and exact landings
    requests.append(request(rng, Kind.ONE_STEP, RESIDENCE_LIMIT - 1, RR_LIMIT - 1, CF_MAX, (1 << 32) - 1))
    requests.append(request(rng, Kind.ONE_STEP, 0, RR_ONE, CF_MAX, 0))
    requests.append(request(rng, Kind.ONE_STEP, 0, RR_ONE, CF_MAX, 1))
    requests.append(request(rng, Kind.TURNAROUND, 1, RR_ONE, CF_MAX, 0))
    requests.append(request(rng, Kind.RESIDENCE, RESIDENCE_LIMIT - 1, RR_LIMIT - 1, CF_MAX, (1 << 32) - 1))

    # Bottom end
    for kind in (Kind.ONE_STEP, Kind.TURNAROUND, Kind.RESIDENCE):
        requests.append(request(rng, kind, 0, RR_ONE, CF_MIN, 0))
        requests.append(request(rng, kind, 0, RR_MIN, CF_MIN, 0))
        requests.append(request(rng, kind, 1, RR_MIN, CF_MIN, 0))
        requests.append(request(rng, kind, 1, RR_ONE - 1, CF_MIN, 0))
        requests.append(request(rng, kind, 3, RR_MIN, CF_MIN, 0))
        requests.append(request(rng, kind, 0, RR_ONE, CF_MIN + 1, 0))
        for _ in range(8):
            requests.append(request(rng, kind, random_residence(rng), random_rate(rng), CF_MIN + rng.randint(0, NS)))

    # Negative inputs that cross zero
    for kind in (Kind.ONE_STEP, Kind.TURNAROUND):
        for target in (-2, -1, 0, 1, 2):
            r, rr = rng.choice((tie_pair(rng, 1, 5), (rng.randint(NS, RESIDENCE_MAX), random_rate(rng))))
            link_delay = random_link_delay(rng)
            requests.append(request(rng, kind, r, rr, set_floor(kind, r, rr, link_delay, target), link_delay))

    assert not any(req.expected.poison for req in requests)
    assert (0, False) in outcomes and (1, True) in outcomes and (-1, False) in outcomes
    assert any(req.expected.saturated for req in requests)
    return requests


def poison_requests(rng):
    """Both sides of every limit that poisons a request, for every kind."""
    requests = []
    residences = (
        -1,
        0,
        1,
        RESIDENCE_LIMIT - 1,
        RESIDENCE_LIMIT,
        RESIDENCE_LIMIT + 1,
        -RESIDENCE_LIMIT,
        (1 << 63) - 1,
        -(1 << 63),
    )
    rates = (0, RR_MIN - 1, RR_MIN, RR_ONE, RR_LIMIT - 1, RR_LIMIT, RR_BITS_LIMIT - 1)
    for kind in (Kind.ONE_STEP, Kind.RESIDENCE, Kind.TURNAROUND):
        for r in residences:
            requests.append(request(rng, kind, r, random_rate(rng)))
            requests.append(request(rng, kind, r, rng.choice((RR_MIN, RR_LIMIT - 1))))
        for rr in rates:
            requests.append(request(rng, kind, random_residence(rng), rr))
            requests.append(request(rng, kind, rng.choice((0, RESIDENCE_LIMIT - 1)), rr))
        requests.append(request(rng, kind, random_residence(rng), random_rate(rng), in_stamp_valid=False))
        requests.append(request(rng, kind, 0, RR_ONE, in_stamp_valid=False))

        # Stamps that wrap modulo 2^64
        for r in (0, 1, 15, RESIDENCE_LIMIT - 1, -1, -15):
            for in_stamp in ((1 << 64) - 5, (1 << 64) - 1, 0, 3):
                cf_in = random_cf(rng)
                link_delay = random_link_delay(rng)
                requests.append(Request(kind, True, in_stamp, in_stamp + r, cf_in, random_rate(rng), link_delay))
    assert any(req.expected.poison for req in requests)
    assert any(not req.expected.poison for req in requests)
    return requests


def kind_requests(rng):
    """Requests whose unused fields would change the answer if they were used."""
    requests = []
    for _ in range(64):
        r = random_residence(rng)
        requests.append(request(rng, Kind.RESIDENCE, r, random_rate(rng), CF_MAX, (1 << 32) - 1))
        requests.append(request(rng, Kind.RESIDENCE, r, random_rate(rng), CF_MIN, rng.getrandbits(32)))
        requests.append(request(rng, Kind.TURNAROUND, r, RR_ONE + RATE_OFFSET_MAX, random_cf(rng), (1 << 32) - 1))
        requests.append(request(rng, Kind.TURNAROUND, r, RR_ONE - RATE_OFFSET_MAX, random_cf(rng), rng.getrandbits(32)))
        requests.append(request(rng, Kind.TURNAROUND, r, rng.randrange(RR_MIN, RR_LIMIT), random_cf(rng)))
        requests.append(request(rng, Kind.ONE_STEP, r, random_rate(rng), random_cf(rng), rng.getrandbits(32)))
    return requests
