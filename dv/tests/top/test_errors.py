"""Truncated, malformed and errored frames, other message kinds, and fabric-side faults."""

import cocotb

import engine
from engine import Cls
from frames import (
    ANNOUNCE,
    DELAY_RESP,
    FOLLOW_UP,
    MANAGEMENT,
    PDELAY_RESP,
    PDELAY_RESP_FOLLOW_UP,
    SIGNALING,
    SYNC,
    TWO_STEP_FLAG,
    UDP_GENERAL,
    FrameSpec,
    ptp_message,
    with_fcs,
)
from topenv import run
from traffic import DOMAINS, ONE_STEP_SHAPES, one_step, setup_domains, summary


def damaged_frames(env):
    """(label, frame, error beat) for every class other than Ptp."""
    rng = env.rng
    seq = env.next_sequence

    def ptp(**fields):
        return ptp_message(SYNC, seq_id=seq(), **fields)

    out = []
    for udp in (False, True):
        for vlans in ([], [7], [8, 9]):
            whole = FrameSpec(ptp=ptp(), udp=udp, vlans=vlans).body()
            for cut in (10, 13, 15, 20, 30, 45, len(whole) - 8, len(whole) - 1):
                if cut < len(whole):
                    out.append(("truncated", with_fcs(whole[:cut]), None))
            out.append(("length past end", FrameSpec(ptp=ptp(length=90), udp=udp, vlans=vlans).build(), None))
            out.append(("ptp version", FrameSpec(ptp=ptp(version=1), udp=udp, vlans=vlans).build(), None))
            out.append(("message type", FrameSpec(ptp=ptp_message(5, seq_id=seq()), udp=udp, vlans=vlans).build(), None))
            out.append(("short length", FrameSpec(ptp=ptp(length=43), udp=udp, vlans=vlans).build(), None))
            out.append(("fcs", FrameSpec(ptp=ptp(), udp=udp, vlans=vlans, fcs_error=True).build(), None))
            frame = FrameSpec(ptp=ptp(), udp=udp, vlans=vlans).build()
            out.append(("mac error", frame, rng.randrange(len(frame) // 8)))
            out.append(("unknown domain", FrameSpec(ptp=ptp(domain=99), udp=udp, vlans=vlans).build(), None))
    for fields in (
        {"ip_csum_error": True},
        {"ip_flags_frag": 0x2000},
        {"ip_flags_frag": 0x4001},
        {"ip_version": 6},
        {"ihl": 4},
        {"ip_flags_frag": 0x2000, "ip_protocol": 6},
    ):
        out.append(("ipv4 " + str(fields), FrameSpec(ptp=ptp(), udp=True, **fields).build(), None))
    out.append(("ipv4 tcp", FrameSpec(ptp=ptp(), udp=True, ip_protocol=6).build(), None))
    out.append(("udp port", FrameSpec(ptp=ptp(), udp=True, udp_port=1319).build(), None))
    out.append(("other ethertype", FrameSpec(ptp=ptp(), ethertype=0x88F8).build(), None))
    out.append(("three tags", FrameSpec(ptp=ptp(), vlans=[1, 2, 3]).build(), None))
    out.append(("plain", env.plain_frame(100), None))
    plain = env.plain_frame(64)
    out += [("runt", with_fcs(plain[:size]), None) for size in range(10)]
    out.append(("fcs and mac error", FrameSpec(ptp=ptp(), fcs_error=True).build(), 0))
    out.append(("truncated with bad fcs", with_fcs(FrameSpec(ptp=ptp()).body()[:40])[:-1] + b"\x00", None))
    return out


@cocotb.test()
async def error_classes(dut):
    """Every damaged frame is forwarded unchanged with its class, counted, and passes egress untouched."""

    async def body(env):
        rng = env.rng
        await setup_domains(env)
        env.fabric.routes = {port: 1 << ((port + 4) % 8) for port in range(8)}
        for label, frame, error_beat in damaged_frames(env) + damaged_frames(env):
            source = rng.randrange(8)
            lane = rng.choice((0, 4))
            env.mac_rx.send(source, frame, lane=lane, error_beat=error_beat, gap_bytes=rng.randint(0, 40))
            env.log.debug("%s on port %d: %s", label, source, frame.hex())
        await env.drain()
        await env.check_counters()
        seen = {}
        for port in range(8):
            for name, count in env.sb.checked[port].items():
                seen[name] = seen.get(name, 0) + count
        env.log.info("checked: %s; classes %s", summary(env), seen)
        for cls in (Cls.NON_PTP, Cls.TRUNCATED, Cls.MALFORMED, Cls.MAC_ERROR, Cls.FCS_ERROR, Cls.UNKNOWN_DOMAIN):
            if not seen.get(cls.name):
                env.error(f"no frame of class {cls.name} was produced")

    await run(dut, body, 601, 40_000)


@cocotb.test()
async def other_messages(dut):
    """Two-step and general messages pass untouched; two-step ones are counted."""

    async def body(env):
        rng = env.rng
        await setup_domains(env)
        for _ in range(3):
            for msg, flags in (
                (SYNC, TWO_STEP_FLAG),
                (FOLLOW_UP, 0),
                (PDELAY_RESP, TWO_STEP_FLAG),
                (PDELAY_RESP_FOLLOW_UP, 0),
                (DELAY_RESP, 0),
                (ANNOUNCE, 0),
                (SIGNALING, 0),
                (MANAGEMENT, 0),
            ):
                shape = rng.choice(ONE_STEP_SHAPES)
                ptp = ptp_message(msg, seq_id=env.next_sequence(), domain=DOMAINS[rng.randrange(4)], flags=flags)
                port = UDP_GENERAL if msg in (FOLLOW_UP, DELAY_RESP, ANNOUNCE, SIGNALING, MANAGEMENT) else 319
                frame = FrameSpec(ptp=ptp, udp=shape[1], udp_port=port, vlans=[3] * shape[2], ip_options=shape[3]).build()
                env.mac_rx.send(1, frame, lane=shape[4])
        await env.drain()
        await env.check_counters(ports=(0, 1))
        unhandled = env.expected_counts[0]["tx_two_step_unhandled"]
        env.log.info("checked: %s, two-step unhandled %d", summary(env), unhandled)

    await run(dut, body, 602, 30_000)


@cocotb.test()
async def fabric_faults(dut):
    """Frames without metadata and frames whose headers no longer match their metadata pass untouched."""

    async def body(env):
        rng = env.rng
        await setup_domains(env)

        def route(source, record, data):
            return 1 << 2

        env.fabric.route = route
        for index in range(24):
            shape = rng.choice(ONE_STEP_SHAPES)
            env.mac_rx.send(0, one_step(env, 0, shape, cf=rng.randrange(1 << 30)), lane=shape[4])
        await env.drain()

        # Replay the same frames from the fabric with edited bytes or no metadata
        fabric = env.fabric
        for index in range(24):
            shape = rng.choice(ONE_STEP_SHAPES)
            frame = one_step(env, 0, shape)
            record = engine.ingress(frame, 0, False, 1, 0, 0, env.cfg).record
            record.stamp = rng.getrandbits(64)
            kind = index % 3
            if kind == 0:
                fabric.push(2, frame, None, None)
            else:
                edited = bytearray(frame[:-4])
                info = engine.walk(bytes(edited))
                if kind == 1:
                    edited[info.ptp_offset] = (edited[info.ptp_offset] & 0xF0) | 0xB
                elif info.udp:
                    edited[info.ptp_offset - 6 : info.ptp_offset - 4] = (1319).to_bytes(2, "big")
                else:
                    edited[info.ptp_offset - 2 : info.ptp_offset] = (0x88F8).to_bytes(2, "big")
                fabric.push(2, with_fcs(bytes(edited)), record, (engine.pack_record(record) << 8) | (1 << 2))
        await env.drain()
        await env.check_counters(ports=(0, 2))
        env.log.info("checked: %s", summary(env))

    await run(dut, body, 603, 30_000)
