"""Directed corners of the interface specification at the top level."""

import copy

import cocotb

import engine
import regs
from correction import CF_MAX, CF_MIN, RR_LIMIT, RR_MIN
from engine import NUM_PORTS, SUBNS_MAX, frt_stamp
from frames import (
    ANNOUNCE,
    DELAY_REQ,
    DELAY_RESP,
    FOLLOW_UP,
    MANAGEMENT,
    MIN_LENGTH,
    PDELAY_REQ,
    PDELAY_RESP,
    PDELAY_RESP_FOLLOW_UP,
    SIGNALING,
    SYNC,
    TPID_CTAG,
    TPID_STAG,
    TWO_STEP_FLAG,
    UDP_GENERAL,
    FrameSpec,
    ip_checksum,
    to_beats,
    walk,
    with_fcs,
)
from stress_env import (
    ALL_RX_CF,
    ALL_TX_CF,
    DOMAINS,
    JUMBO_FRAME,
    MAX_FRAME,
    ONE_STEP_TYPES,
    UNKNOWN_DOMAIN,
    Cover,
    burst,
    cf_offsets,
    edit,
    ppm_rate,
    random_cf,
    random_ports,
    run,
)
from test_overflow import predicted
from traffic import summary

COVER = Cover()
ALL_TYPES = (SYNC, DELAY_REQ, PDELAY_REQ, PDELAY_RESP, FOLLOW_UP, DELAY_RESP, PDELAY_RESP_FOLLOW_UP, ANNOUNCE, SIGNALING, MANAGEMENT)


async def corner(dut, body, seed_value, max_cycles):
    """Run body with a cover of its own, then add that cover to the module's."""
    cover = Cover()
    try:
        await run(dut, body, seed_value, max_cycles, cover)
    finally:
        COVER.merge(cover)


def pair_routes(env, shift=1):
    env.fabric.routes = {port: 1 << ((port + shift) % NUM_PORTS) for port in range(NUM_PORTS)}


def with_ip_total(frame, total):
    """An untagged UDP frame with another IPv4 total length and a checksum to match."""
    body = bytearray(frame[:-4])
    body[16:18] = total.to_bytes(2, "big")
    body[24:26] = b"\0\0"
    body[24:26] = ip_checksum(bytes(body[14:34])).to_bytes(2, "big")
    return with_fcs(bytes(body))


def require(env, what, reached, wanted):
    missing = set(wanted) - set(reached)
    if missing:
        env.error(f"{what} not reached: {sorted(missing)}")


@cocotb.test()
async def correction_field_positions(dut):
    """Every correctionField offset the header rules allow, on both lanes, for each one-step type."""

    async def body(env):
        rng = env.rng
        await env.set_domains([ppm_rate(rng.uniform(-200, 200)) for _ in range(4)])
        pair_routes(env, 3)
        env.fabric.queue_delay = (0, 40)
        for retag, bubble in ((0.0, 0.0), (0.5, 0.3)):
            env.fabric.retag = retag
            env.mac_rx.bubble = bubble
            for udp, vlans, ihl, _ in cf_offsets():
                for lane in (0, 4):
                    for msg in ONE_STEP_TYPES:
                        port = rng.randrange(NUM_PORTS)
                        frame = env.make.frame(port, msg, udp=udp, vlans=vlans, ihl=ihl, domain=rng.choice(DOMAINS), cf=random_cf(rng))
                        env.mac_rx.send(port, frame, lane=lane, gap_bytes=rng.randint(0, 60))
            await env.drain_and_check()
        cover = env.cover
        require(env, "transmit correctionField positions", cover.tx_cf, ALL_TX_CF)
        require(env, "receive correctionField positions", cover.rx_cf, ALL_RX_CF)
        env.log.info("checked: %s; transmit positions %s", summary(env), sorted(cover.tx_cf))

    await corner(dut, body, 2001, 80_000)


@cocotb.test()
async def last_beat_fill(dut):
    """Frames whose last beat holds 1 to 8 bytes, so that the FCS splits at every lane, corrected, poisoned and passed."""

    async def body(env):
        rng = env.rng
        await env.set_domains()
        pair_routes(env, 1)
        for lane in (0, 4):
            for udp in (False, True):
                for size in range(64, 72):
                    for age, flags in ((None, 0), (16, 0), (None, TWO_STEP_FLAG)):
                        port = rng.randrange(NUM_PORTS)
                        frame = env.make.frame(port, SYNC, udp=udp, size=size, spare=rng.choice((0, 4)), flags=flags, cf=random_cf(rng))
                        env.mac_rx.send(port, frame, lane=lane, age=age, gap_bytes=rng.randint(0, 30))
                for size in (MAX_FRAME - 7, MAX_FRAME - 3, MAX_FRAME):
                    frame = env.make.frame(0, DELAY_REQ, udp=udp, size=size)
                    env.mac_rx.send(0, frame, lane=lane)
        await env.drain_and_check()
        cover = env.cover
        require(env, "receive last-beat fills", cover.rx_fill, range(1, 9))
        for action in (engine.CORRECT, engine.POISON):
            fills = {fill for done, fill in cover.tx_fill if done == action}
            require(env, f"transmit last-beat fills of frames with action {action}", fills, range(1, 9))
        env.log.info("checked: %s", summary(env))

    await corner(dut, body, 2002, 60_000)


@cocotb.test()
async def short_frames_back_to_back(dut):
    """Frames of one to three beats back to back with no idle cycle, on every port at once."""

    async def body(env):
        rng = env.rng
        await env.set_domains()
        pair_routes(env, 2)
        sizes = []
        for _ in range(6):
            for port in range(NUM_PORTS):
                frames = []
                for _ in range(rng.randint(3, 5)):
                    lane = rng.choice((0, 4))
                    beats = rng.randint(1, 3)
                    room = 8 * beats - lane
                    size = rng.randint(max(1, room - 7), room)
                    body_bytes = bytes(rng.randrange(256) for _ in range(max(0, size - 4)))
                    frame = with_fcs(body_bytes)[:size]
                    if rng.random() < 0.3:
                        frame = frame[:-1] + bytes([frame[-1] ^ 0x10])
                    frames.append((frame, lane))
                    sizes.append((size, lane))
                shape = rng.choice((False, True))
                frames.append((env.make.frame(port, SYNC, udp=shape, cf=random_cf(rng)), rng.choice((0, 4))))
                burst(env, port, frames, age=rng.randint(1, 3))
            await env.wait_cycles(rng.randint(40, 120))
        await env.drain_and_check()
        one_beat_lane4 = sorted({size for size, lane in sizes if lane == 4 and size <= 4})
        if one_beat_lane4 != [1, 2, 3, 4]:
            env.error(f"one-beat lane-4 frames of sizes {one_beat_lane4} only")
        env.log.info("checked: %s; one-beat lane-4 sizes %s", summary(env), one_beat_lane4)

    await corner(dut, body, 2003, 40_000)


@cocotb.test()
async def tag_ages(dut):
    """Tag ages 0, 1, 14, 15, 16, 17 and 255 across the cycle_count wrap, with offsets 0 and 602."""

    async def body(env):
        rng = env.rng
        await env.set_domains()
        pair_routes(env, 5)
        builders = (
            lambda port: env.make.frame(port, SYNC, udp=rng.random() < 0.5, cf=random_cf(rng)),
            lambda port: env.make.frame(port, DELAY_REQ, vlans=2),
            lambda port: env.make.frame(port, SYNC, domain=UNKNOWN_DOMAIN),
            lambda port: env.make.frame(port, SYNC, length=200),
            lambda port: env.make.frame(port, SYNC, version=1),
            lambda port: env.make.plain(80),
        )
        await env.wait_cycles(300)
        for age in (0, 1, 14, 15, 16, 17, 255):
            for build in builders:
                for subns in (0, SUBNS_MAX):
                    port = rng.randrange(NUM_PORTS)
                    start = env.cycle + 40
                    wrap = start + (-start) % 256 + rng.randint(0, 14)
                    first = wrap if rng.random() < 0.5 else max(start, env.mac_rx.last_delivery[port] + 1)
                    first = max(first, env.mac_rx.last_delivery[port] + 1)
                    item = env.mac_rx.send(port, build(port), lane=rng.choice((0, 4)), age=age, first_beat=first)
                    item.subns = subns
            await env.drain_and_check()
        require(env, "tag ages", env.cover.ages, (0, 1, 14, 15, 16, 17, 255))
        require(env, "receive offsets", env.cover.rx_offsets, (0, SUBNS_MAX))
        env.log.info("checked: %s", summary(env))

    await corner(dut, body, 2004, 120_000)


@cocotb.test()
async def subcycle_offset_limits(dut):
    """Receive and transmit offsets pinned to 0 and 602, with and without calibration."""

    async def body(env):
        rng = env.rng
        env.rng.offsets = (0, SUBNS_MAX)
        await env.set_domains([ppm_rate(rng.uniform(-200, 200)) for _ in range(4)])
        pair_routes(env, 1)
        seen = set()
        for calibrated in (False, True):
            for port in range(NUM_PORTS):
                await env.set_port(
                    port,
                    rx_latency=rng.randrange(1 << 32) if calibrated else 0,
                    tx_latency=rng.randrange(1 << 32) if calibrated else 0,
                    asymmetry=rng.randrange(-(1 << 31), 0) if calibrated else 0,
                )
            for _ in range(12):
                for port in range(NUM_PORTS):
                    frame = env.make.frame(port, rng.choice(ONE_STEP_TYPES), udp=rng.random() < 0.5, cf=random_cf(rng))
                    item = env.mac_rx.send(port, frame, lane=rng.choice((0, 4)), gap_bytes=rng.randint(0, 40))
                    item.subns = rng.choice((0, SUBNS_MAX))
            await env.drain_and_check()
        for port in range(NUM_PORTS):
            seen |= {subns for _, subns, _, _ in env.mac_tx.sof_log[port]}
        require(env, "transmit offsets", seen, (0, SUBNS_MAX))
        require(env, "receive offsets", env.cover.rx_offsets, (0, SUBNS_MAX))
        if seen - {0, SUBNS_MAX}:
            env.error(f"transmit offsets other than 0 and 602 were granted: {sorted(seen)}")
        env.log.info("checked: %s", summary(env))

    await corner(dut, body, 2005, 60_000)


@cocotb.test()
async def largest_calibration(dut):
    """Largest latencies, asymmetry and link delay: ingress stamps wrap below zero and corrections saturate."""

    async def body(env):
        rng = env.rng
        await env.set_domains([RR_LIMIT - 1, RR_MIN, 1 << 40, RR_LIMIT - 1])
        pair_routes(env, 4)
        for port in range(NUM_PORTS):
            await env.set_port(
                port,
                p2p=port % 2 == 0,
                rx_latency=0xFFFF_FFFF,
                tx_latency=0xFFFF_FFFF,
                asymmetry=-(1 << 31) if port < 4 else (1 << 31) - 1,
                link_delay=0xFFFF_FFFF,
            )
        cfs = (0, CF_MAX, CF_MAX - (1 << 33), CF_MAX - (1 << 36), CF_MIN, -1, 1 << 62)
        for _ in range(3):
            for port in range(NUM_PORTS):
                for cf in cfs:
                    frame = env.make.frame(port, SYNC, udp=rng.random() < 0.5, domain=rng.choice(DOMAINS), cf=cf)
                    env.mac_rx.send(port, frame, lane=rng.choice((0, 4)), gap_bytes=rng.randint(0, 40))
        await env.drain_and_check()

        # Small latencies and the largest positive asymmetry give negative residences
        for port in range(NUM_PORTS):
            await env.set_port(port, asymmetry=(1 << 31) - 1)
        for port in range(NUM_PORTS):
            frame = env.make.frame(port, DELAY_REQ, cf=rng.randrange(1 << 40))
            env.mac_rx.send(port, frame, lane=rng.choice((0, 4)))
        await env.drain_and_check()

        cover = env.cover
        if not cover.stamps_wrapped:
            env.error("no ingress stamp wrapped below zero")
        require(env, "saturation", cover.saturation, ("max",))
        require(env, "poison cases", cover.poison, ("negative residence",))
        env.log.info("checked: %s; %d stamps wrapped", summary(env), cover.stamps_wrapped)

    await corner(dut, body, 2006, 40_000)


@cocotb.test()
async def residence_sign_boundary(dut):
    """The asymmetry is set from a probe so that residences of -1, 0 and +1 units reach the pipeline."""

    async def body(env):
        env.rng.offsets = (300,)
        await env.set_domains()
        env.fabric.routes = {0: 1 << 1}
        env.mac_tx.withhold = 0.0
        hits = {}

        async def probe(asymmetry, first):
            await env.write(regs.asymmetry(0), asymmetry & 0xFFFF_FFFF)
            item = env.mac_rx.send(0, env.make.frame(0, SYNC, cf=1 << 20), age=2, first_beat=first)
            item.subns = 300
            await env.drain()
            return item

        # Latency of the idle path from the probe
        item = await probe(0, env.cycle + 20)
        slot = env.mac_tx.sof_log[1][-1][0]
        latency = slot - item.tag_cycle
        env.log.info("probe: tag cycle %d, slot %d", item.tag_cycle, slot)
        for target in (-1, 0, 1, -1, 0, 1, -1, 0, 1, -2, 2, 0, -1):
            first = env.cycle + 30
            tag = first - 2
            predicted = frt_stamp(tag + latency) - frt_stamp(tag)
            poisoned = env.sb.checked[1].get(engine.POISON, 0)
            corrected = len(env.sb.corrections)
            await probe(predicted - target, first)
            if len(env.sb.corrections) > corrected:
                hits.setdefault(env.sb.corrections[-1][2], 0)
                hits[env.sb.corrections[-1][2]] += 1
            elif env.sb.checked[1].get(engine.POISON, 0) > poisoned:
                hits.setdefault("poisoned", 0)
                hits["poisoned"] += 1
        await env.check_counters(ports=(0, 1))
        env.log.info("residences reached near zero: %s", hits)
        if 0 not in hits or "poisoned" not in hits:
            env.error(f"residence 0 corrected and -1 poisoned not both reached: {hits}")

    await corner(dut, body, 2007, 40_000)


@cocotb.test()
async def link_delay_on_peer_to_peer_sync(dut):
    """Link delay enters the record of Sync and Follow_Up on p2p ports only, and the correction of one-step Syncs."""

    async def body(env):
        rng = env.rng
        await env.set_domains([ppm_rate(-70)] * 4)
        await env.set_port(0, p2p=True, link_delay=0xFFFF_FFFF)
        await env.set_port(2, p2p=False, link_delay=0x1234_5678)
        await env.write(regs.port_mode(4), 2)
        await env.write(regs.link_delay(4), 0x00FF_FF00)
        await env.set_port(6, p2p=True, link_delay=0)
        await env.write(regs.port_mode(2), 0xFFFF_FFFE)
        env.fabric.routes = {0: 1 << 1, 2: 1 << 3, 4: 1 << 5, 6: 1 << 7}
        for port in (0, 2, 4, 6):
            for msg in ALL_TYPES:
                for two_step in (0, TWO_STEP_FLAG):
                    for udp in (False, True):
                        frame = env.make.frame(port, msg, udp=udp, flags=two_step, vlans=rng.randint(0, 2), cf=random_cf(rng))
                        env.mac_rx.send(port, frame, lane=rng.choice((0, 4)), gap_bytes=rng.randint(0, 40))
        await env.drain_and_check()
        with_delay = [value for port, _, _, value, exact in env.sb.corrections if port == 1]
        env.log.info("checked: %s; %d corrections on the p2p path", summary(env), len(with_delay))
        if not with_delay:
            env.error("no Sync was corrected on the p2p path")

    await corner(dut, body, 2008, 40_000)


@cocotb.test()
async def calibration_write_edges(dut):
    """Calibration written a few cycles before or after a frame's first beat, on every port, with old and young tags."""

    async def body(env):
        rng = env.rng
        await env.set_domains()
        for port in range(NUM_PORTS):
            await env.set_port(port, p2p=True)
        pair_routes(env, 1)
        env.mac_rx.bubble = 0.0
        trials = {}
        outcomes = []
        judge_other = env.sb.judge_record

        def judge(port, head, record):
            """Only the value in force for the whole frame is allowed, unless the write lands between its first and last beat."""
            trial = trials.get(id(head.item))
            if trial is None:
                return judge_other(port, head, record)
            name, access, before, after = trial
            item = head.item
            first = head.first_cycle
            last = first + len(item.beats) - 1
            results = {
                which: engine.ingress(item.frame, port, False, item.age, item.tag_cycle, item.subns, cfg)
                for which, cfg in (("old", before), ("new", after))
            }
            # The record registers are read up to five cycles after the last beat
            end = last + 5 if name == "LINK_DELAY" else last
            allowed = ["new"] if first > access else ["old"] if end <= access else ["old", "new"]
            matched = [which for which, result in results.items() if not env.sb.record_problems(record, result.record)]
            outcomes.append((name, port, first - access, item.age, matched))
            if not set(matched) & set(allowed):
                problems = env.sb.record_problems(record, results[allowed[0]].record)
                env.error(
                    f"port {port}: {name} written in access cycle {access}, frame with tag cycle {item.tag_cycle} and beats "
                    f"in cycles {first} to {last}: record {'; '.join(problems)}, matching the {' and '.join(matched) or 'no'} value"
                )
            return results[(matched or allowed)[0]]

        env.sb.judge_record = judge
        cases = (
            ("RX_LATENCY", regs.rx_latency, 0x10_0000),
            ("ASYMMETRY", regs.asymmetry, (-0x8_0000) & 0xFFFF_FFFF),
            ("LINK_DELAY", regs.link_delay, 0x5_0000),
        )

        async def write_at(address, value, access):
            _, slverr, cycle = await env.apb.access(address, write=True, data=value, at=access)
            if slverr or cycle != access:
                env.error(f"write of {address:#05x} in cycle {cycle}, PSLVERR {slverr}, wanted cycle {access}")
            env.mirror(address, value, cycle)

        async def trial(name, register, value, offset, age, lead=40, earlier=None, later=None):
            """The write in access cycle w; the first beat in w + offset, or for a negative offset the last beat in w + offset + 1.

            earlier and later are writes to other registers of the port 4 cycles ahead and behind, as a port setup makes them.
            """
            port = rng.randrange(NUM_PORTS)
            await env.write(register(port), 0)
            await env.drain()
            before = copy.deepcopy(env.cfg)
            access = env.cycle + lead
            lane = rng.choice((0, 4))
            frame = env.make.frame(port, SYNC, udp=rng.random() < 0.5, vlans=rng.randint(0, 2), cf=random_cf(rng))
            first = access + offset if offset >= 0 else access + offset + 2 - len(to_beats(frame, lane))
            item = env.mac_rx.send(port, frame, lane=lane, age=age, first_beat=first)
            if earlier is not None:
                await write_at(earlier[0](port), earlier[1], access - 4)
                before = copy.deepcopy(env.cfg)
            await write_at(register(port), value, access)
            after = copy.deepcopy(env.cfg)
            if later is not None:
                await write_at(later[0](port), later[1], access + 4)
            trials[id(item)] = (name, access, before, after)
            await env.drain()

        for name, register, value in cases:
            for offset in (-3, -1, 0, 1, 2, 3, 8):
                for age in (1, 6, 15):
                    await trial(name, register, value, offset, age)
            for port in range(NUM_PORTS):
                await env.write(register(port), 0)
        await env.check_counters()

        # After a write to another register of the port
        for name, register, value in cases[:2]:
            for offset in (1, 2, 3):
                for age in (1, 3):
                    await trial(name, register, value, offset, age, earlier=(regs.tx_latency, rng.randrange(1 << 24)))
                    await trial(name, register, value, offset, age, earlier=(regs.port_mode, 1))
                    await trial(name, register, value, offset, age, later=(regs.tx_latency, rng.randrange(1 << 24)))
                    await trial(name, register, value, offset, age, earlier=(regs.port_mode, 1), later=(regs.tx_latency, 0))
        await env.check_counters()

        # The same within the first few hundred cycles after a reset
        for name, register, value in cases[:2]:
            for offset in (1, 2, 3):
                await env.assert_reset()
                await env.release_reset()
                await env.set_domains()
                for port in range(NUM_PORTS):
                    await env.write(regs.port_mode(port), 1)
                await trial(name, register, value, offset, 3, lead=8)
        await env.check_counters()
        late = sorted({(name, port, offset, age) for name, port, offset, age, matched in outcomes if matched == ["old"] and offset > 0})
        early = sorted({(name, port, offset, age) for name, port, offset, age, matched in outcomes if matched == ["new"] and offset < 0})
        env.log.info("frames starting after the write with the old value (register, port, first beat after access, age): %s", late)
        env.log.info("frames ending before the write with the new value: %s", early)

    await corner(dut, body, 2021, 60_000)


@cocotb.test()
async def domain_table(dut):
    """Duplicate domainNumbers resolve to the lowest valid index; invalid entries and unknown numbers miss."""

    async def body(env):
        rng = env.rng
        pair_routes(env, 1)
        tables = (
            ((24, True), (4, True), (4, True), (7, False)),
            ((4, False), (4, False), (4, True), (4, True)),
            ((0, True), (0, True), (0, True), (0, True)),
            ((255, True), (24, False), (24, True), (0, False)),
        )
        numbers = (0, 4, 7, 24, 127, 255)
        for table in tables:
            for index, (number, valid) in enumerate(table):
                rate = (1 << 40) + (index + 1) * (1 << 24)
                await env.set_domain(index, number, rate, valid)
            for _ in range(2):
                for number in numbers:
                    port = rng.randrange(NUM_PORTS)
                    frame = env.make.frame(port, rng.choice(ONE_STEP_TYPES), udp=rng.random() < 0.5, domain=number)
                    env.mac_rx.send(port, frame, lane=rng.choice((0, 4)), gap_bytes=rng.randint(0, 40))
            await env.drain_and_check()

        # Reset state: every entry invalid with number 0
        for index in range(4):
            await env.write(regs.domain_cfg(index), 0)
        for number in numbers:
            env.mac_rx.send(0, env.make.frame(0, SYNC, domain=number))
        await env.drain_and_check()

        # Bits above the domainNumber are not part of it
        await env.write(regs.domain_cfg(3), (1 << 31) | 0x7FFF_FF00 | 24)
        for _ in range(4):
            env.mac_rx.send(4, env.make.frame(4, DELAY_REQ, domain=24))
        await env.drain_and_check()

        # Rate ratio high word keeps only its ten bits
        await env.write(regs.domain_cfg(1), (1 << 31) | 9)
        await env.write(regs.domain_rr_lo(1), 0)
        await env.write(regs.domain_rr_hi(1), 0xFFFF_FC00 | 0x100)
        for _ in range(4):
            env.mac_rx.send(2, env.make.frame(2, SYNC, domain=9, cf=rng.randrange(1 << 40)))
        await env.drain_and_check()
        classes = {name for names in env.cover.classes.values() for name in names}
        require(env, "classes", classes, ("PTP", "UNKNOWN_DOMAIN"))
        env.log.info("checked: %s", summary(env))

    await corner(dut, body, 2009, 40_000)


@cocotb.test()
async def peer_delay_actions(dut):
    """Pdelay messages are discarded on p2p ports and corrected or passed on e2e ports."""

    async def body(env):
        rng = env.rng
        await env.set_domains([ppm_rate(33)] * 4)
        await env.set_port(0, p2p=True, link_delay=rng.randrange(1 << 32))
        await env.set_port(2, p2p=False, link_delay=rng.randrange(1 << 32))
        env.fabric.routes = {0: 1 << 1, 2: 1 << 3}
        cases = (
            (PDELAY_REQ, 0, {}),
            (PDELAY_REQ, TWO_STEP_FLAG, {}),
            (PDELAY_RESP, 0, {}),
            (PDELAY_RESP, TWO_STEP_FLAG, {}),
            (PDELAY_RESP_FOLLOW_UP, 0, {}),
            (PDELAY_REQ, 0, {"domain": UNKNOWN_DOMAIN}),
            (PDELAY_RESP, TWO_STEP_FLAG, {"domain": UNKNOWN_DOMAIN}),
            (PDELAY_RESP_FOLLOW_UP, 0, {"domain": UNKNOWN_DOMAIN}),
            (PDELAY_RESP, 0, {"version": 1}),
            (PDELAY_RESP_FOLLOW_UP, 0, {"length": 200}),
        )
        for port in (0, 2):
            for msg, flags, fields in cases:
                for udp in (False, True):
                    frame = env.make.frame(port, msg, udp=udp, flags=flags, vlans=rng.randint(0, 2), cf=random_cf(rng), **fields)
                    env.mac_rx.send(port, frame, lane=rng.choice((0, 4)), gap_bytes=rng.randint(0, 40))
        await env.drain_and_check()

        # A fabric that forwards a record marked Discard anyway: the frame passes untouched
        for msg in (PDELAY_REQ, PDELAY_RESP, PDELAY_RESP_FOLLOW_UP):
            frame = env.make.frame(0, msg)
            record = engine.ingress(frame, 0, False, 1, env.cycle, 0, env.cfg).record
            record.action = engine.DISCARD
            env.fabric.push(5, frame, record, (engine.pack_record(record) << NUM_PORTS) | (1 << 5))
        await env.drain_and_check()
        forwarded = env.sb.checked[1]
        env.log.info("checked: %s; from the p2p port %s", summary(env), dict(forwarded))

    await corner(dut, body, 2010, 30_000)


@cocotb.test()
async def unknown_domain_follow_up(dut):
    """A Follow_Up whose domain left the table after its Sync keeps its handle and takes the link delay of a p2p port."""

    async def body(env):
        rng = env.rng
        make = env.make
        await env.set_domains([ppm_rate(rng.uniform(-200, 200)) for _ in range(4)])
        await env.set_port(0, p2p=True, link_delay=rng.randrange(1 << 32), rx_latency=rng.randrange(100 << 16))
        await env.set_port(2, p2p=False, link_delay=rng.randrange(1 << 32), tx_latency=rng.randrange(100 << 16))
        env.fabric.routes = {0: 0b0010_1010, 2: 0b1000_1000}

        def pair(port, number, udp):
            sequence = env.next_sequence()
            source = make.source(port)
            return [
                make.frame(port, msg, udp=udp, vlans=rng.randint(0, 2), domain=number, cf=random_cf(rng), flags=flags, seq_id=sequence, source=source)
                for msg, flags in ((SYNC, TWO_STEP_FLAG), (FOLLOW_UP, 0))
            ]

        for _ in range(3):
            for port in (0, 2):
                for udp in (False, True):
                    index = rng.randrange(4)
                    number = DOMAINS[index]

                    # Sync while the domain is valid, Follow_Up after the entry was cleared: the lookup still hits
                    sync, follow = pair(port, number, udp)
                    env.mac_rx.send(port, sync, lane=rng.choice((0, 4)))
                    await env.drain()
                    await env.write(regs.domain_cfg(index), number)
                    env.mac_rx.send(port, follow, lane=rng.choice((0, 4)))
                    await env.drain()

                    # A Sync of an unknown domain takes no entry, so its Follow_Up misses once the domain is back
                    sync, follow = pair(port, number, udp)
                    env.mac_rx.send(port, sync, lane=rng.choice((0, 4)))
                    await env.drain()
                    await env.write(regs.domain_cfg(index), (1 << 31) | number)
                    env.mac_rx.send(port, follow, lane=rng.choice((0, 4)))

                    # A Follow_Up of an unknown domain without a handle passes untouched
                    env.mac_rx.send(port, make.frame(port, FOLLOW_UP, udp=udp, domain=UNKNOWN_DOMAIN, cf=random_cf(rng)))
                    await env.drain_and_check()
        updated = env.cover.follow_ups.get(f"{engine.CORRECT}, class UNKNOWN_DOMAIN", 0)
        env.log.info("checked: %s; Follow_Up copies %s", summary(env), dict(env.cover.follow_ups))
        if not updated:
            env.error("no Follow_Up of class UnknownDomain was updated")

    await corner(dut, body, 2020, 60_000)


@cocotb.test()
async def header_boundaries(dut):
    """Header fields at the edges of the classification rules."""

    async def body(env):
        rng = env.rng
        await env.set_domains([ppm_rate(12)] * 4)
        pair_routes(env, 3)
        make = env.make
        frames = []
        for udp in (False, True):
            for msg in ALL_TYPES:
                minimum = MIN_LENGTH[msg]
                frames += [
                    make.frame(0, msg, udp=udp, length=minimum),
                    make.frame(0, msg, udp=udp, length=minimum - 1),
                    make.frame(0, msg, udp=udp, minor=1, high=1),
                    make.frame(0, msg, udp=udp, high=0xF),
                ]
            for msg in (4, 5, 6, 7, 0xE, 0xF):
                frames.append(make.frame(0, msg, udp=udp))
            for msg in ONE_STEP_TYPES:
                frames.append(make.frame(0, msg, udp=udp, flags=0xFDFF, cf=random_cf(rng)))
                frames.append(make.frame(0, msg, udp=udp, flags=0xFFFF, cf=random_cf(rng)))

            # messageLength reaching exactly the end of the frame, and one byte past it
            for size in (64, 300, MAX_FRAME, 4000, JUMBO_FRAME):
                whole = make.frame(0, SYNC, udp=udp, size=size, cf=random_cf(rng))
                info = walk(whole[:-4])
                room = len(whole) - 4 - info.ptp_offset
                frames.append(edit(whole, info.ptp_offset + 2, room.to_bytes(2, "big")))
                frames.append(edit(whole, info.ptp_offset + 2, (room + 1).to_bytes(2, "big")))
            whole = make.frame(0, SYNC, udp=udp, size=JUMBO_FRAME)
            info = walk(whole[:-4])
            frames.append(edit(whole, info.ptp_offset + 2, (0xFFFF).to_bytes(2, "big")))

            # Tags of both kinds in every order, three tags, and no padding
            for tpids in ((TPID_CTAG,), (TPID_STAG,), (TPID_CTAG, TPID_CTAG), (TPID_STAG, TPID_STAG), (TPID_CTAG, TPID_STAG)):
                frames.append(make.frame(0, SYNC, udp=udp, vlans=len(tpids), tpids=tpids, cf=random_cf(rng)))
            frames.append(FrameSpec(ptp=make.message(0, SYNC), udp=udp, vlans=[1, 2, 3]).build())
            frames.append(make.frame(0, SYNC, udp=udp, vlans=2, pad=False))
            frames.append(make.frame(0, DELAY_REQ, udp=udp, pad=False))

        # IPv4 and UDP fields the rules do not look at, and event messages on the general port
        frames += [
            make.frame(0, SYNC, udp=True, ip_flags_frag=0x8000),
            make.frame(0, SYNC, udp=True, ip_flags_frag=0x0000),
            make.frame(0, SYNC, udp=True, ihl=15),
            make.frame(0, SYNC, udp=True, udp_port=UDP_GENERAL),
            make.frame(0, DELAY_REQ, udp=True, udp_port=UDP_GENERAL),
            make.frame(0, ANNOUNCE, udp=True, udp_port=319),
            make.frame(0, SYNC, udp=True, ip_flags_frag=0x4000 | 0x1FFF),
            make.frame(0, SYNC, udp=True, ip_protocol=17, udp_port=0x013F + 0x100),
        ]
        whole = make.frame(0, SYNC, udp=True, cf=random_cf(rng))
        frames.append(with_ip_total(whole, 9000))
        frames.append(with_ip_total(whole, 20))
        frames.append(edit(whole, 38, (3).to_bytes(2, "big")))
        for frame in frames:
            port = rng.randrange(NUM_PORTS)
            env.mac_rx.send(port, frame, lane=rng.choice((0, 4)), gap_bytes=rng.randint(0, 40))
        await env.drain_and_check(limit=120_000)
        env.log.info("checked: %s", summary(env))

    await corner(dut, body, 2011, 140_000)


async def replay(env, cases, dest=1):
    """Send (label, original, sent) through the fabric with the original frame's record, one at a time."""
    for label, original, sent in cases:
        record = engine.ingress(original, 0, False, 1, env.cycle, 0, env.cfg).record
        env.log.info("replay: %s", label)
        env.fabric.push(dest, sent, record, (engine.pack_record(record) << NUM_PORTS) | (1 << dest))
        await env.drain_and_check(ports=(dest,))


@cocotb.test()
async def egress_correction_field_cut(dut):
    """Frames marked for correction that end before their correctionField does pass untouched."""

    async def body(env):
        await env.set_domains()
        cases = []
        for udp in (False, True):
            for vlans in (0, 2):
                frame = env.make.frame(0, SYNC, udp=udp, vlans=vlans)
                info = walk(frame[:-4])
                for cut in (7, 8, 10, 12, 15):
                    label = f"{'UDP' if udp else 'Layer 2'}, {vlans} tags, frame ends {cut} bytes into the PTP header"
                    cases.append((label, frame, with_fcs(frame[: info.ptp_offset + cut])))
        await replay(env, cases)
        env.log.info("checked: %s", summary(env))

    await corner(dut, body, 2012, 30_000)


@cocotb.test()
async def egress_walk_truncated_or_malformed(dut):
    """Frames marked for correction whose PTP header the egress walk finds truncated or malformed."""

    async def body(env):
        await env.set_domains()
        cases = []
        for udp in (False, True):
            frame = env.make.frame(0, SYNC, udp=udp)
            info = walk(frame[:-4])
            at = info.ptp_offset
            name = "UDP" if udp else "Layer 2"
            cases += [
                (f"{name}, messageLength past the end", frame, edit(frame, at + 2, (300).to_bytes(2, "big"))),
                (f"{name}, frame ends after the correctionField", frame, with_fcs(frame[: at + 20])),
                (f"{name}, frame ends 1 byte into the PTP header", frame, with_fcs(frame[: at + 1])),
                (f"{name}, frame ends 4 bytes into the PTP header", frame, with_fcs(frame[: at + 4])),
                (f"{name}, versionPTP 1", frame, edit(frame, at + 1, b"\x01")),
                (f"{name}, messageLength 43", frame, edit(frame, at + 2, (43).to_bytes(2, "big"))),
                (f"{name}, domainNumber not in the table", frame, edit(frame, at + 4, bytes([UNKNOWN_DOMAIN]))),
            ]
        await replay(env, cases)
        env.log.info("checked: %s", summary(env))

    await corner(dut, body, 2013, 30_000)


@cocotb.test()
async def overflow_short_bursts(dut):
    """With the fabric stopped, back-to-back short frames fill the ingress FIFO to exactly its beat and frame limits."""

    async def body(env):
        rng = env.rng
        await env.set_domains()
        env.sb.allow_overflow = {0}
        env.fabric.routes = {0: 1 << 1}
        for round_index in range(8):
            frames = []
            for _ in range(rng.randint(5, 12)):
                lane = rng.choice((0, 4))
                pick = rng.random()
                if pick < 0.4:
                    size = rng.randint(1, 8 - lane)
                elif pick < 0.8:
                    size = rng.randint(9, 24)
                else:
                    size = rng.choice((64, 100, 200, 392))
                body_bytes = bytes(rng.randrange(256) for _ in range(max(0, size - 4)))
                frames.append((with_fcs(body_bytes)[:size], lane))
            first = len(env.sb.outcomes[0])
            env.fabric.hold(0, True)
            burst(env, 0, frames, age=rng.randint(1, 3))
            while not env.mac_rx.idle():
                await env.wait_cycles(8)
            await env.wait_cycles(40)
            env.fabric.hold(0, False)
            await env.drain_and_check(ports=(0, 1))
            seen = env.sb.outcomes[0][first:]
            want = predicted([len(frame) for frame, _ in frames])
            if seen != want:
                env.error(f"frames {[(len(f), lane) for f, lane in frames]} with the fabric stopped: {seen}, expected {want}")
        env.log.info("checked: %s; %d cut, %d dropped", summary(env), env.sb.overflow_cut[0], env.sb.overflow_dropped[0])

    await corner(dut, body, 2014, 40_000)


@cocotb.test()
async def overflow_release_mid_frame(dut):
    """A frame cut by overflow stays cut when the fabric resumes during its dropped tail; the next one is whole."""

    async def body(env):
        await env.set_domains()
        env.sb.allow_overflow = {0}
        env.fabric.routes = {0: 1 << 1}
        for first_beats, release_after in ((38, 5), (40, 4), (30, 8), (48, 6), (20, 12), (49, 6)):
            lengths = (8 * first_beats, 400, 64, 72)
            frames = [(env.make.plain(length), 0) for length in lengths]
            first = len(env.sb.outcomes[0])
            env.fabric.hold(0, True)
            start = env.cycle + 10
            burst(env, 0, frames, age=2, start=start)

            # The second frame is cut when the FIFO holds 49 beats, or dropped if it holds them already, and the
            # fabric resumes while the rest of it still arrives
            cut_beat = 49 - first_beats
            await env.wait_cycles(start + first_beats + cut_beat + release_after - env.cycle)
            env.fabric.hold(0, False)
            await env.drain_and_check(ports=(0, 1))
            seen = env.sb.outcomes[0][first:]
            second = ("cut", 8 * cut_beat) if cut_beat else ("dropped", 0)
            want = [("whole", lengths[0]), second, ("whole", lengths[2]), ("whole", lengths[3])]
            if seen != want:
                env.error(f"frames of {lengths} bytes, fabric resumed {release_after} cycles after the cut: {seen}, expected {want}")
        env.log.info("checked: %s", summary(env))

    await corner(dut, body, 2016, 30_000)


@cocotb.test()
async def sparse_grants(dut):
    """The MAC grants few slots, so frames stretch over many cycles; beats fill every granted slot."""

    async def body(env):
        rng = env.rng
        await env.set_domains([ppm_rate(rng.uniform(-200, 200)) for _ in range(4)])
        pair_routes(env, 1)
        for withhold, offsets in ((0.5, None), (0.9, None), (0.7, (0, SUBNS_MAX))):
            env.mac_tx.withhold = withhold
            env.rng.offsets = offsets
            for _ in range(6):
                for port in range(NUM_PORTS):
                    size = rng.choice((None, 65, 71, 300, MAX_FRAME))
                    frame = env.make.frame(port, rng.choice(ONE_STEP_TYPES), udp=rng.random() < 0.5, vlans=rng.randint(0, 2), size=size, cf=random_cf(rng))
                    env.mac_rx.send(port, frame, lane=rng.choice((0, 4)), gap_bytes=rng.randint(0, 100))
            await env.drain_and_check(limit=80_000)
        env.log.info("checked: %s", summary(env))

    await corner(dut, body, 2017, 100_000)


@cocotb.test()
async def rate_ratio_edges(dut):
    """Rate ratios on both sides of 0.5 and 1.5, and a high word with bits above rr set."""

    async def body(env):
        rng = env.rng
        await env.set_domains([RR_MIN - 1, RR_MIN, RR_LIMIT - 1, RR_LIMIT])
        pair_routes(env, 2)
        for _ in range(3):
            for index, number in enumerate(DOMAINS):
                port = rng.randrange(NUM_PORTS)
                frame = env.make.frame(port, rng.choice(ONE_STEP_TYPES), udp=rng.random() < 0.5, domain=number, cf=random_cf(rng))
                env.mac_rx.send(port, frame, lane=rng.choice((0, 4)), gap_bytes=rng.randint(0, 40))
        await env.drain_and_check()
        for index in range(4):
            await env.write(regs.domain_rr_lo(index), rng.getrandbits(32))
            await env.write(regs.domain_rr_hi(index), 0xFFFF_FC00 | rng.choice((0x0FF, 0x100, 0x17F, 0x180, 0x3FF)))
        for _ in range(3):
            for number in DOMAINS:
                port = rng.randrange(NUM_PORTS)
                env.mac_rx.send(port, env.make.frame(port, SYNC, domain=number, cf=random_cf(rng)), gap_bytes=rng.randint(0, 40))
        await env.drain_and_check()
        require(env, "poison cases", env.cover.poison, ("rr below 0.5", "rr 1.5 or above"))
        env.log.info("checked: %s", summary(env))

    await corner(dut, body, 2018, 30_000)


@cocotb.test()
async def all_ports_one_slot_mixed_shapes(dut):
    """Correctable frames of different shapes start on all eight ports in one slot."""

    async def body(env):
        rng = env.rng
        await env.set_domains([ppm_rate(rng.uniform(-200, 200)) for _ in range(4)])
        await random_ports(env)
        env.mac_tx.lockstep = True
        pair_routes(env, 1)
        for _ in range(12):
            first = [len(log) for log in env.mac_tx.sof_log]
            env.fabric.hold_egress = True
            same = rng.random() < 0.5
            shape = (rng.random() < 0.5, rng.randint(0, 2), rng.randint(5, 15))
            for port in range(NUM_PORTS):
                udp, vlans, ihl = shape if same else (rng.random() < 0.5, rng.randint(0, 2), rng.randint(5, 15))
                frame = env.make.frame(port, rng.choice((SYNC, DELAY_REQ)), udp=udp, vlans=vlans, ihl=ihl, domain=rng.choice(DOMAINS), cf=random_cf(rng))
                env.mac_rx.send(port, frame, lane=rng.choice((0, 4)))
            while not (env.mac_rx.idle() and not any(env.sb.rx)):
                await env.wait_cycles(8)
            await env.wait_cycles(8)
            env.fabric.hold_egress = False
            await env.drain_and_check()
            slots = {env.mac_tx.sof_log[port][first[port]][0] for port in range(NUM_PORTS)}
            if len(slots) != 1:
                env.error(f"the eight frames started in slots {sorted(slots)}, not in one")
        if not env.cover.all_ports_slots:
            env.error("no slot carried eight corrected frames")
        env.log.info("checked: %s", summary(env))

    await corner(dut, body, 2019, 40_000)


@cocotb.test()
async def mac_error_positions(dut):
    """mac_rx_terror on the first, a middle and the last beat, and on one-beat frames."""

    async def body(env):
        rng = env.rng
        await env.set_domains()
        pair_routes(env, 6)
        for _ in range(4):
            for lane in (0, 4):
                for size in (1, 4, 8, 12, 20, 64, 90, 300):
                    if lane == 4 and size == 8:
                        continue
                    if size >= 64:
                        frame = env.make.frame(0, SYNC, udp=rng.random() < 0.5, size=size)
                    else:
                        frame = with_fcs(bytes(rng.randrange(256) for _ in range(max(0, size - 4))))[:size]
                    beats = len(to_beats(frame, lane))
                    for error_beat in sorted({0, beats // 2, beats - 1}):
                        port = rng.randrange(NUM_PORTS)
                        age = rng.choice((None, 16))
                        env.mac_rx.send(port, frame, lane=lane, error_beat=error_beat, age=age, gap_bytes=rng.randint(0, 20))
        await env.drain_and_check()
        env.log.info("checked: %s", summary(env))

    await corner(dut, body, 2015, 40_000)


@cocotb.test()
async def cover_points(dut):
    """Cover points of the test plan reached by this module."""
    extra = [
        ("tag ages 0, 15, 16 and 255", "reached" if {0, 15, 16, 255} <= COVER.ages else "not reached"),
        ("offsets 0 and 602 on receive", "reached" if {0, SUBNS_MAX} <= COVER.rx_offsets else "not reached"),
        ("offsets 0 and 602 on transmit", "reached" if {0, SUBNS_MAX} <= COVER.tx_offsets else "not reached"),
        ("ingress stamps wrapped below zero", f"{COVER.stamps_wrapped} frames"),
        ("last-beat fills on receive", ", ".join(str(fill) for fill in sorted(COVER.rx_fill))),
        (
            "last-beat fills of rewritten frames",
            "; ".join(
                f"{action} " + ", ".join(str(fill) for done, fill in sorted(COVER.tx_fill) if done == action)
                for action in (engine.CORRECT, engine.POISON)
            ),
        ),
    ]
    dut._log.info("cover points of test_corners\n%s", COVER.table(extra))
