"""Every PTP message type in every encapsulation, VLAN depth, step mode and ingress port mode."""

import cocotb

import cover
from frames import (
    DELAY_REQ,
    FOLLOW_UP,
    PDELAY_REQ,
    PDELAY_RESP,
    PDELAY_RESP_FOLLOW_UP,
    SYNC,
    TWO_STEP_FLAG,
    UDP_EVENT,
    UDP_GENERAL,
    FrameSpec,
    ptp_message,
)
from traffic import setup_domains, summary
from two_step_env import run, source_identity

# Event message and, for two-step, the general message that follows it
MESSAGES = (
    (SYNC, None),
    (SYNC, FOLLOW_UP),
    (DELAY_REQ, None),
    (PDELAY_REQ, None),
    (PDELAY_RESP, None),
    (PDELAY_RESP, PDELAY_RESP_FOLLOW_UP),
)
ENCAPSULATIONS = ((False, b""), (True, b""), (True, b"\x01" * 4))


def frame(msg, sequence, source, udp, options, vlans, flags=0, udp_port=UDP_EVENT):
    ptp = ptp_message(msg, seq_id=sequence, domain=0, flags=flags, src_port_id=source)
    return FrameSpec(ptp=ptp, udp=udp, udp_port=udp_port, vlans=list(vlans), ip_options=options).build()


@cocotb.test()
async def message_encapsulation_cross(dut):
    """Each message type through port 0 to port 1, with port 0 end-to-end and then peer-to-peer."""

    async def body(env):
        rng = env.rng
        await setup_domains(env)
        source = source_identity(rng, 0)
        sequence = rng.randrange(1 << 16)
        for p2p in (False, True):
            await env.set_port(0, p2p=p2p, link_delay=rng.randrange(1 << 20))
            for event, general in MESSAGES:
                for udp, options in ENCAPSULATIONS:
                    for depth in range(3):
                        vlans = [rng.randint(1, 4094) for _ in range(depth)]
                        sequence = (sequence + 1) & 0xFFFF
                        flags = TWO_STEP_FLAG if general is not None else 0
                        first = frame(event, sequence, source, udp, options, vlans, flags)
                        env.mac_rx.send(0, first, lane=rng.choice((0, 4)), gap_bytes=rng.randint(0, 40))
                        if general is not None:
                            second = frame(general, sequence, source, udp, options, vlans, udp_port=UDP_GENERAL)
                            env.mac_rx.send(0, second, lane=rng.choice((0, 4)), gap_bytes=rng.randint(0, 40))
            await env.drain()
        await env.check_counters(ports=(0, 1))

        missing = [name for name in cover.plan() if name.startswith("frame/") and not cover.counts[name]]
        if missing:
            env.error(f"{len(missing)} frame bins not reached, first {missing[0]}")
        env.log.info("checked: %s", summary(env))

    await run(dut, body, 3101, 120_000)
