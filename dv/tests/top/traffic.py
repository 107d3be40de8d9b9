"""Traffic recipes shared by the top-level tests."""

from engine import NUM_PORTS
from frames import DELAY_REQ, SYNC, TWO_STEP_FLAG

DOMAINS = (0, 4, 24, 127)
IP_OPTIONS = (b"", b"\x01" * 4, bytes([0x94, 0x04, 0, 0]) + b"\x01" * 36)

ONE_STEP_SHAPES = [
    (msg, udp, vlans, options, lane)
    for msg in (SYNC, DELAY_REQ)
    for udp in (False, True)
    for vlans in (0, 1, 2)
    for options in (IP_OPTIONS if udp else (b"",))
    for lane in (0, 4)
]


def ppm_rate(ppm: float) -> int:
    """Q2.40 rate ratio for an offset in ppm."""
    return (1 << 40) + round(ppm * 1e-6 * (1 << 40))


async def setup_domains(env, rates=None):
    for index, number in enumerate(DOMAINS):
        rate = (1 << 40) if rates is None else rates[index]
        await env.set_domain(index, number, rate)


async def random_calibration(env, ports=range(NUM_PORTS), p2p=False):
    rng = env.rng
    for port in ports:
        await env.set_port(
            port,
            p2p=p2p,
            rx_latency=rng.randrange(0, 400 << 16),
            tx_latency=rng.randrange(0, 400 << 16),
            asymmetry=rng.randrange(-(20 << 16), 20 << 16),
            link_delay=rng.randrange(0, 500 << 16),
        )


def one_step(env, port, shape, domain=0, cf=0, two_step=False):
    msg, udp, vlans, options, _ = shape
    return env.ptp_frame(
        port,
        msg,
        udp=udp,
        vlans=vlans,
        ip_options=options,
        domain=domain,
        cf=cf,
        flags=TWO_STEP_FLAG if two_step else 0,
    )


def random_cf(rng):
    choice = rng.random()
    if choice < 0.5:
        return rng.randrange(0, 1 << 40)
    if choice < 0.8:
        return -rng.randrange(0, 1 << 40)
    return rng.randrange(-(1 << 63), 1 << 63)


def summary(env):
    checked = {}
    for port in range(NUM_PORTS):
        for key, value in env.sb.checked[port].items():
            checked[key] = checked.get(key, 0) + value
    return ", ".join(f"{key} {value}" for key, value in sorted(checked.items()))
