"""Requests that meet on one register or resource, placed on the cycle where they meet."""

import copy

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, Timer

import pdelay
import regs
from engine import INC_NOM, NS_PER_SECOND, frt_stamp
from frames import PDELAY_REQ, PDELAY_RESP, SYNC, FrameSpec, ptp_message, to_beats
from pdelay_env import NEIGHBOR_IPV4, set_identity, set_requester
from test_clock import step
from test_irq import SLAVE_PORT, servo_origin, servo_setup, servo_sync
from topenv import burst_at, resolved, run
from traffic import DOMAINS, setup_domains

CAPTURE_WORDS = 4
NEIGHBOR_MAC = bytes([0x02, 0xA0, 0xB0, 0xC0, 0xD0, 0x77])
NEIGHBOR_IDENTITY = 0x001B_19FF_FE00_7701

# Cycles by which MEAN_LINK_DELAY leads pdly_exchanges
MEAN_LEAD = 3


def published_units(words):
    """Snapshot words as the published time in 2^-32 ns."""
    seconds = words[0] | (words[1] & 0xFFFF) << 32
    return ((seconds * NS_PER_SECOND + words[2]) << 32) + words[3]


async def time_of_day(env, at=None):
    results = await burst_at(env.apb, [(address, False, 0, 0xF) for address in (regs.PHC_TIME_SEC_LO, regs.PHC_TIME_SEC_HI, regs.PHC_TIME_NS, regs.PHC_TIME_FRAC)], at or env.cycle + 4)
    return results[0][2], published_units([value for value, _, _ in results])


def irq_rise(env, after):
    return next((n for n in sorted(env.irq_trace) if n > after and env.irq_trace[n]), None)


# Capture between reads


async def pulse(env, pin, cycle):
    """Raise capture_in[pin] in cycle and drop it four cycles later."""
    while env.cycle < cycle:
        await FallingEdge(env.dut.clk)
        await Timer(1, "ps")
    if env.cycle != cycle:
        env.error(f"capture {pin} raised in cycle {env.cycle}, wanted {cycle}")
    env.captures |= 1 << pin
    env.dut.capture_in.value = env.captures
    await env.wait_cycles(4)
    env.captures &= ~(1 << pin)
    env.dut.capture_in.value = env.captures


def capture_words(env, pin, cycle):
    seconds, nanoseconds, frac, epoch = env.phc.time(cycle)
    return [seconds & 0xFFFF_FFFF, (seconds >> 32) | (epoch << 24), nanoseconds, frac >> 16]


@cocotb.test()
async def capture_between_words(dut):
    """A capture lands around the reads of the four words of its registers.

    The read of CAPn_SEC_LO takes the snapshot, so the four words give the capture held in its access cycle, and a
    capture that lands after it shows only at the next read of CAPn_SEC_LO.
    """

    async def body(env):
        rng = env.rng
        env.watch_irq = True
        placed = []
        for pin in (0, 1):
            base = regs.CAP_BASE[pin]
            bit = regs.INT_CAPTURE[pin]
            addresses = [base + 4 * i for i in range(CAPTURE_WORDS)]
            await env.write(regs.INT_ENABLE, bit)

            # The first capture gives the cycle CAPn takes its stamp, counted from the rise of the pin
            await env.write(regs.INT_STATUS, regs.INT_MASK)
            rose = env.cycle + 20
            cocotb.start_soon(pulse(env, pin, rose))
            await env.wait_cycles(rose + 20 - env.cycle)
            rise = irq_rise(env, rose)
            if rise is None:
                env.error(f"capture {pin}: irq never rose")
                continue
            delay = rise - 1 - rose

            # Before the first read of CAPn_SEC_LO the other words return the snapshot as the reset left it
            untaken = [await env.read(address) for address in addresses[1:]]
            if any(untaken):
                env.error(f"capture {pin}: words 1 to 3 read {[hex(w) for w in untaken]} before any snapshot, expected 0")
            old = [await env.read(address) for address in addresses]
            if old != capture_words(env, pin, rose):
                env.error(f"capture {pin} of cycle {rose}: {[hex(w) for w in old]}")
            env.log.info("capture %d: CAPn holds the stamp %d cycles after the pin rose", pin, delay)

            # The landing falls just before or just after the read of word k; the reads are 3 cycles apart
            for boundary in range(CAPTURE_WORDS):
                for exact in ("before", "after"):
                    # A step between captures makes every word of the new stamp differ from the old one
                    await step(env, rng.randint(1, 1000), rng.randrange(NS_PER_SECOND))
                    await env.wait_cycles(2 * env.mac_tx.rl)
                    await env.write(regs.INT_STATUS, regs.INT_MASK)
                    rose = env.cycle + 40
                    lands = rose + delay
                    start = lands - 3 * boundary - (0 if exact == "before" else 1)
                    cocotb.start_soon(pulse(env, pin, rose))
                    results = await burst_at(env.apb, [(address, False, 0, 0xF) for address in addresses], start)
                    await env.wait_cycles(max(0, rose + 20 - env.cycle))
                    new = capture_words(env, pin, rose)
                    if irq_rise(env, rose) != lands + 1:
                        env.error(f"capture {pin} of cycle {rose}: irq rose in {irq_rise(env, rose)}, expected {lands + 1}")
                        old = [await env.read(address) for address in addresses]
                        continue
                    seen = [value for value, _, _ in results]
                    cycles = [cycle for _, _, cycle in results]
                    after = [cycle >= lands for cycle in cycles]
                    if after != [i > boundary or (i == boundary and exact == "before") for i in range(CAPTURE_WORDS)]:
                        env.error(f"capture {pin}: reads in cycles {cycles} are not placed {exact} word {boundary} at the landing in {lands}")
                    want = new if cycles[0] >= lands else old
                    if seen != want:
                        env.error(
                            f"capture {pin} of cycle {rose}, landing in {lands}: words read in {cycles} are "
                            f"{[hex(w) for w in seen]}, expected {[hex(w) for w in want]}"
                        )
                    again = [await env.read(address) for address in addresses]
                    if again != new:
                        env.error(f"capture {pin} of cycle {rose}: the next reads give {[hex(w) for w in again]}, expected {[hex(w) for w in new]}")
                    placed.append((pin, boundary, exact))
                    old = new
        env.log.info("capture landings around the word reads (pin, word, side): %s", placed)
        if len(placed) != 2 * 2 * CAPTURE_WORDS:
            env.error(f"{len(placed)} of {2 * 2 * CAPTURE_WORDS} placements made")

    await run(dut, body, 4401, 40_000)


# Peer-delay measurement


class Responder:
    """Answers the engine's Pdelay_Req on one port with a one-step Pdelay_Resp whose first beat the test picks."""

    def __init__(self, env, port):
        self.env = env
        self.port = port
        self.first_beats = []
        self.delay = 40
        env.generated_listeners.append(self.sent)

    def sent(self, frame):
        if frame.port != self.port:
            return
        parsed = pdelay.parse(bytes(frame.data))
        if parsed is None or parsed.message.msg_type != PDELAY_REQ:
            return
        request = parsed.message
        answer = pdelay.Message(PDELAY_RESP, request.seq_id, request.domain, 0, 0, NEIGHBOR_IDENTITY, 0, request.src_port_id)
        first = self.env.cycle + self.delay
        self.env.mac_rx.send(self.port, pdelay.build(answer, False, NEIGHBOR_MAC, NEIGHBOR_IPV4), first_beat=first)
        self.first_beats.append(first)


def follow_link_delay(env, port, value):
    """Records of later frames carry the measured link delay, because PORT_MODE.ld_measured is set."""
    env.cfg = copy.deepcopy(env.cfg)
    env.cfg.ports[port].link_delay = value
    env.cfg_version += 1


@cocotb.test()
async def link_delay_measurement_meets_read(dut):
    """MEAN_LINK_DELAY read in the cycle an exchange updates it and the cycle before; LINK_DELAY written while it is in force."""

    async def body(env):
        rng = env.rng
        port = 6
        interval = 1500
        await setup_domains(env)
        env.fabric.routes = {}
        env.watch_irq = True
        await set_identity(env)
        await set_requester(env, port, interval, interval - 300)
        await env.write(regs.port_mode(port), regs.PORT_P2P | regs.PORT_LD_MEASURED)
        await env.write(regs.INT_ENABLE, regs.int_pdly_update(port))
        responder = Responder(env, port)
        await env.write(regs.pdly_cfg(port), env.pdelay.ports[port].cfg | regs.PDLY_ENABLE)

        async def next_answer():
            count = len(responder.first_beats)
            while len(responder.first_beats) == count:
                await env.wait_cycles(8)
            return responder.first_beats[-1]

        # Exchanges on their own give the cycle pdly_exchanges, and with it INT_STATUS, first shows the update.
        # MEAN_LINK_DELAY takes the new value MEAN_LEAD cycles before that.
        # The first sample after the enable takes a shorter path than the averaged ones, so two come first.
        latency = None
        landed = []
        trials = [None, None] + [-1, 0] * 3
        retries = 4
        while trials:
            offset = trials.pop(0)
            responder.delay = rng.randint(30, 200)
            first = await next_answer()
            await env.write(regs.INT_STATUS, regs.INT_MASK)
            old = await env.read(regs.mean_link_delay(port))
            seen = cycle = None
            if offset is not None:
                seen, _, cycle = await env.apb.access(regs.mean_link_delay(port), at=first + latency - MEAN_LEAD + offset)
            await env.wait_cycles(max(0, first + 600 - env.cycle))
            new = await env.read(regs.mean_link_delay(port))
            rise = irq_rise(env, first)
            if rise is None:
                env.error(f"exchange answered in cycle {first}: pdly_update never rose")
                continue
            follow_link_delay(env, port, new)
            shows = rise - 1
            if offset is None or latency is None:
                latency = shows - first
                env.log.info("pdly_exchanges shows an exchange %d cycles after its response's first beat", latency)
                continue
            if shows != first + latency:
                env.log.warning("exchange answered in %d showed in %d, %d cycles off the one before", first, shows, shows - first - latency)
                latency = shows - first
                if retries:
                    retries -= 1
                    trials.append(offset)
                continue
            if old == new:
                env.error(f"exchange answered in {first} left MEAN_LINK_DELAY at {old:#x}; the test needs a new value")
                continue
            want = old if cycle < shows - MEAN_LEAD else new
            landed.append(cycle - (shows - MEAN_LEAD))
            if seen != want:
                env.error(
                    f"MEAN_LINK_DELAY read in {cycle}, pdly_exchanges first shows the exchange in {shows}, "
                    f"the register {MEAN_LEAD} cycles earlier: "
                    f"{seen:#x}, expected the {'old' if want == old else 'new'} value ({old:#x} before, {new:#x} after)"
                )
        if sorted(set(landed)) != [-1, 0]:
            env.error(f"reads landed at {sorted(set(landed))} from the update, expected -1 and 0")

        # A LINK_DELAY write leaves the measured delay in force for the records of Syncs on the port
        measured = await env.read(regs.mean_link_delay(port))
        written = (measured + 0x1234_5678) & 0xFFFF_FFFF
        await env.write(regs.link_delay(port), written)
        follow_link_delay(env, port, measured)
        readback = await env.read(regs.link_delay(port))
        if readback != written:
            env.error(f"LINK_DELAY reads {readback:#x} after a write of {written:#x}")
        for _ in range(3):
            env.mac_rx.send(port, env.ptp_frame(port, SYNC, domain=DOMAINS[0], cf=rng.randrange(1 << 30)))
        await env.wait_cycles(200)
        after = await env.read(regs.mean_link_delay(port))
        if after != measured:
            env.error(f"MEAN_LINK_DELAY reads {after:#x} after the LINK_DELAY write, {measured:#x} before")

        await env.write(regs.pdly_cfg(port), env.pdelay.ports[port].cfg & ~regs.PDLY_ENABLE)
        await env.drain()
        await env.check_counters(ports=(port,))

    await run(dut, body, 4402, 40_000)


# Rate ratio measurement


RR_PORT = 3
RR_INDEX = 2
RR_NUMBER = 40
RR_SOURCE = 0x00AA_BBFF_FECC_DD00_0007
PAIR_SPACING = 1600


class RateSource:
    """One-step Syncs of one grandmaster, each at a chosen first beat, with its rate picked per pair."""

    def __init__(self, env):
        self.env = env
        self.anchor = None
        self.sequence = 0

    def send(self, first, ppm):
        """A Sync whose first beat comes in cycle first; returns the ratio the window gives, None for an anchor."""
        env = self.env
        self.sequence += 1
        ptp = bytearray(ptp_message(SYNC, seq_id=self.sequence, domain=RR_NUMBER, src_port_id=RR_SOURCE))
        item = env.mac_rx.send(RR_PORT, bytes(FrameSpec(ptp=bytes(ptp)).build()), first_beat=first)
        stamp = frt_stamp(item.tag_cycle) + (item.subns << 8)
        if self.anchor is None:
            t1 = stamp + (5 << 40)
        else:
            t1 = self.anchor[0] + (stamp - self.anchor[1]) * (1_000_000 + ppm) // 1_000_000
        seconds, nanoseconds = divmod(t1 >> 16, NS_PER_SECOND)
        ptp[8:16] = (t1 & 0xFFFF).to_bytes(8, "big")
        ptp[34:44] = seconds.to_bytes(6, "big") + nanoseconds.to_bytes(4, "big")
        item.frame = FrameSpec(ptp=bytes(ptp)).build()
        item.beats = to_beats(item.frame, 0)
        ratio = None
        if self.anchor is not None:
            ratio = ((t1 - self.anchor[0]) << 40) // (stamp - self.anchor[1])
        self.anchor = (t1, stamp)
        return ratio


@cocotb.test()
async def rate_ratio_measurement_meets_read(dut):
    """RR_MEAS read around the cycle a window's ratio lands; DOMAIN_RR written while the measured ratio is in force."""

    async def body(env):
        rng = env.rng
        await setup_domains(env)
        env.fabric.routes = {}
        # rr_window 1 and rr_measured set
        await env.write(regs.domain_cfg(RR_INDEX), RR_NUMBER | RR_PORT << 8 | 1 << 12 | 1 << 16 | 1 << 31)
        source = RateSource(env)

        async def pair(ppm):
            first = env.cycle + 40
            ratio = source.send(first, ppm)
            return first, ratio

        def reads(cycles):
            return [(regs.rr_meas_lo(RR_INDEX), False, 0, 0xF)] * cycles

        # Anchor, then a window polled every three cycles for the first read of the new ratio
        await pair(0)
        await env.wait_cycles(PAIR_SPACING)
        first, ratio = await pair(rng.randint(-150, 150))
        polls = []
        while env.cycle < first + 1200 and not any(value == ratio & 0xFFFF_FFFF for _, value in polls):
            batch = await burst_at(env.apb, reads(8), env.cycle + 4)
            polls += [(cycle, value) for value, _, cycle in batch]
        new = [cycle for cycle, value in polls if value == ratio & 0xFFFF_FFFF]
        if not new:
            env.error(f"RR_MEAS never read the window's ratio {ratio:#x} within 1200 cycles of the Sync")
            return
        earliest = max((cycle for cycle, value in polls if cycle < new[0]), default=first) + 1 - first
        latest = new[0] - first
        current = ratio
        env.cfg = copy.deepcopy(env.cfg)
        env.cfg.domains[RR_INDEX].rr = current
        env.cfg_version += 1

        # Single reads narrow the landing to one cycle; then the cycle before it and the cycle itself, twice each
        plan = list(range(earliest, latest)) + [None, None, None, None]
        lands = latest
        landed = []
        for index, offset in enumerate(plan):
            await env.wait_cycles(max(0, first + PAIR_SPACING - env.cycle))
            if offset is None:
                offset = lands - 1 if index % 2 else lands
            first, ratio = await pair(rng.randint(-150, 150))
            old = current
            seen, _, cycle = await env.apb.access(regs.rr_meas_lo(RR_INDEX), at=first + offset)
            await env.wait_cycles(max(0, first + 1300 - env.cycle))
            low = await env.read(regs.rr_meas_lo(RR_INDEX))
            high = await env.read(regs.rr_meas_hi(RR_INDEX))
            if (high & 0x3FF) << 32 | low != ratio or not high >> 31:
                env.error(f"RR_MEAS reads {high:#x}_{low:08x} after the Sync of {first}, expected {ratio:#x} valid")
            current = ratio
            env.cfg = copy.deepcopy(env.cfg)
            env.cfg.domains[RR_INDEX].rr = current
            env.cfg_version += 1
            if seen not in (old & 0xFFFF_FFFF, ratio & 0xFFFF_FFFF) or old & 0xFFFF_FFFF == ratio & 0xFFFF_FFFF:
                env.error(f"RR_MEAS_LO reads {seen:#x} in {cycle}, neither {old:#x} nor {ratio:#x}")
                continue
            is_new = seen == ratio & 0xFFFF_FFFF
            if index < len(plan) - 4:
                if is_new:
                    lands = min(lands, cycle - first)
                continue
            landed.append((cycle - first - lands, is_new))
            if is_new != (cycle - first >= lands):
                env.error(f"RR_MEAS_LO read {cycle - first} cycles after the Sync reads the {'new' if is_new else 'old'} ratio, first new at {lands}")
        env.log.info("RR_MEAS takes a window's ratio %d cycles after the Sync's first beat; reads %s", lands, landed)

        # A DOMAIN_RR write leaves the measured ratio in force for the records of the domain
        written = (1 << 40) + rng.randrange(1 << 30)
        await env.write(regs.domain_rr_lo(RR_INDEX), written & 0xFFFF_FFFF)
        await env.write(regs.domain_rr_hi(RR_INDEX), written >> 32)
        env.cfg = copy.deepcopy(env.cfg)
        env.cfg.domains[RR_INDEX].rr = current
        env.cfg_version += 1
        readback = (await env.read(regs.domain_rr_hi(RR_INDEX))) << 32 | await env.read(regs.domain_rr_lo(RR_INDEX))
        if readback != written:
            env.error(f"DOMAIN_RR reads {readback:#x} after a write of {written:#x}")
        for other in (0, 5):
            env.mac_rx.send(other, env.ptp_frame(other, SYNC, domain=RR_NUMBER, cf=rng.randrange(1 << 30)))
        await env.wait_cycles(200)
        measured = (await env.read(regs.rr_meas_hi(RR_INDEX)) & 0x3FF) << 32 | await env.read(regs.rr_meas_lo(RR_INDEX))
        if measured != current:
            env.error(f"RR_MEAS reads {measured:#x} after the DOMAIN_RR write, {current:#x} before")
        await env.drain()
        await env.check_counters(ports=(RR_PORT, 0, 5))

    await run(dut, body, 4403, 40_000)


# Frequency word


@cocotb.test()
async def frequency_written_while_servo_steers(dut):
    """PHC_FREQ written while the servo's word is in force reads back, and the clock keeps the servo's rate until it stops."""

    async def body(env):
        rl = env.mac_tx.rl
        env.fabric.routes = {}
        await servo_setup(env, ka=1 << 16, freq_limit=1 << 28)
        start = env.cycle + 40
        env.mac_rx.send(SLAVE_PORT, servo_sync(env, servo_origin(env, start)), first_beat=start)
        await env.wait_cycles(1500)
        steer = await env.read(regs.SERVO_FREQ)
        steer = steer - (1 << 32) if steer >> 31 else steer
        if steer == 0:
            env.error("the servo left its frequency word at 0; the test needs a steered clock")

        async def rate(label, word):
            first, early = await time_of_day(env)
            await env.wait_cycles(997)
            last, late = await time_of_day(env)
            want = (last - first) * (INC_NOM + word)
            if late - early != want:
                env.error(f"{label}: the clock advanced {late - early} in cycles {first} to {last}, expected {want} at word {word}")

        await rate("servo alone", steer)
        written = 0x2000_0000
        _, slverr, access = await env.apb.access(regs.PHC_FREQ, write=True, data=written)
        if slverr:
            env.error("PHC_FREQ write answered with PSLVERR")
        readback = await env.read(regs.PHC_FREQ)
        servo_word = await env.read(regs.SERVO_FREQ)
        if readback != written or servo_word != steer & 0xFFFF_FFFF:
            env.error(f"after the PHC_FREQ write: PHC_FREQ reads {readback:#x}, SERVO_FREQ {servo_word:#x} (was {steer & 0xFFFF_FFFF:#x})")
        await env.wait_cycles(max(0, access + rl + 4 - env.cycle))
        await rate("PHC_FREQ written while the servo steers", steer)

        # Once the servo stops, the register is in force and the servo's word reads 0
        stopped = await env.write(regs.SERVO_CFG, 0)
        await env.wait_cycles(max(0, stopped + rl + 4 - env.cycle))
        servo_word = await env.read(regs.SERVO_FREQ)
        if servo_word:
            env.error(f"SERVO_FREQ reads {servo_word:#x} with the servo disabled")
        await rate("servo disabled", written)

    await run(dut, body, 4404, 20_000)


# Generated and fabric frames on one port


@cocotb.test()
async def generated_frame_meets_fabric_frames(dut):
    """Pdelay_Req frames fall due while fabric frames stream back to back to the port; each goes at the next frame boundary."""

    async def body(env):
        port, source = 4, 5
        interval = 400
        frame_bytes = 200
        await setup_domains(env)
        await set_identity(env)
        # Every request closes the exchange of the one before, so no timeout is near the model's margin
        await set_requester(env, port, interval, 20 * interval)
        env.fabric.routes = {source: 1 << port}
        handovers = []

        async def watch():
            first_beat = True
            while True:
                await FallingEdge(env.dut.clk)
                await ReadOnly()
                if env.cycle is None:
                    continue
                if resolved(getattr(env.dut, f"fab_tx{port}_tvalid")) and resolved(getattr(env.dut, f"fab_tx{port}_tready")):
                    if first_beat:
                        handovers.append(env.cycle)
                    first_beat = bool(resolved(getattr(env.dut, f"fab_tx{port}_tlast")))

        cocotb.start_soon(watch())
        env.fabric.hold_egress = True
        for _ in range(60):
            env.mac_rx.send(source, env.plain_frame(frame_bytes))
        while not (env.mac_rx.idle() and not any(env.sb.rx)):
            await env.wait_cycles(8)
        log_start = len(env.mac_tx.sof_log[port])
        enabled = await env.write(regs.pdly_cfg(port), env.pdelay.ports[port].cfg | regs.PDLY_ENABLE)
        env.fabric.hold_egress = False
        await env.drain()

        # The requester is stopped well away from a due request, so that none is in flight when it stops
        await env.wait_cycles((enabled + interval // 2 - env.cycle) % interval or interval)
        await env.write(regs.pdly_cfg(port), env.pdelay.ports[port].cfg & ~regs.PDLY_ENABLE)
        end = env.cycle

        # Starts on the MAC in order: fabric frames by their length, the engine's requests by theirs
        starts = env.mac_tx.sof_log[port][log_start:]
        fabric = 0
        judged = []
        for slot, _, _, length in starts:
            if length == frame_bytes:
                fabric += 1
                continue
            due = enabled + interval * (len(judged) + 1)
            if due > handovers[-1]:
                break
            taken_ahead = [cycle - due for cycle in handovers[:fabric] if cycle >= due]
            queued = sum(1 for cycle in handovers if cycle > slot - env.mac_tx.rl)
            judged.append((due, slot - env.mac_tx.rl - due, taken_ahead, queued))
            # The cycle in which a due request is ready to be taken is not specified, so one fabric frame taken
            # right after the due cycle may still go ahead of it
            if len(taken_ahead) > 1 or max(taken_ahead, default=0) > 8:
                env.error(
                    f"Pdelay_Req due in {due} left in the slot granted in {slot - env.mac_tx.rl} behind fabric frames "
                    f"handed over {taken_ahead} cycles after it fell due"
                )
            if not queued:
                env.error(f"Pdelay_Req due in {due} waited until the fabric queue of port {port} ran dry")
        env.log.info("requests (due, granted after due, fabric handovers after due ahead of it, frames still queued): %s", judged)
        if len(judged) < 3:
            env.error(f"only {len(judged)} requests fell due while fabric frames streamed (enabled {enabled}, end {end})")
        await env.check_counters(ports=(port, source))

    await run(dut, body, 4405, 30_000)
