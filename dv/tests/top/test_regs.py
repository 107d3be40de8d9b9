"""Register reset values, access types and error responses."""

import cocotb

import engine
import regs
from engine import NUM_PORTS
from test_clock import check_snapshot, step_to_boundary
from test_irq import SLAVE_PORT, servo_origin, servo_setup, servo_sync
from topenv import run
from traffic import setup_domains

# Snapshot words are left out of the reset pass, because reading PHC_TIME_SEC_LO refreshes them
SNAPSHOT_ORDER = (regs.PHC_TIME_SEC_LO, regs.PHC_TIME_SEC_HI, regs.PHC_TIME_NS, regs.PHC_TIME_FRAC, regs.FRT_LO, regs.FRT_HI)
SNAPSHOT = {regs.PHC_TIME_SEC_LO, regs.PHC_TIME_SEC_HI, regs.PHC_TIME_NS, regs.PHC_TIME_FRAC, regs.FRT_LO, regs.FRT_HI}

# A write to PHC_SLEW_CYCLES starts a slew and reads back as the cycles left, so it has tests of its own
ROUND_TRIP_SKIP = {regs.PHC_SLEW_CYCLES}
PDLY_CFGS = {regs.pdly_cfg(port) for port in range(NUM_PORTS)}
PDLY_INTERVALS = {regs.pdly_interval(port) for port in range(NUM_PORTS)}


def of_access(*kinds):
    return [address for address, access, _, _ in regs.MAP if access in kinds]


def after_reset(env, address):
    """Reset value of a register as read once the engine is ready; STATUS shows the synchronized link_up."""
    if address == regs.STATUS:
        return env.link & 0xFF
    return regs.MAPPED[address][1]


async def check_all(env, expected, label):
    for address, value in expected.items():
        mask = regs.MAPPED[address][2]
        seen = await env.read(address)
        if seen & mask != value & mask:
            env.error(f"{label}: {address:#05x} reads {seen:#x}, expected {value & mask:#x} (field mask {mask:#x})")


@cocotb.test()
async def reset_values(dut):
    """Every mapped register reads its reset value; every unmapped word answers PSLVERR, reads 0 and takes no write."""

    async def body(env):
        for address, access, reset, _ in regs.MAP:
            if address == regs.PHC_TIME_SEC_LO:
                continue
            value, slverr, _ = await env.apb.access(address)
            if slverr or value != after_reset(env, address):
                env.error(f"{address:#05x} ({access}) reads {value:#x} slverr {slverr}, expected {after_reset(env, address):#x}")

        unmapped = regs.unmapped_words()
        for address in unmapped:
            value, slverr, _ = await env.apb.access(address)
            if not slverr or value:
                env.error(f"unmapped read of {address:#05x}: data {value:#x} slverr {slverr}")
            _, slverr, _ = await env.apb.access(address, write=True, data=0xFFFF_FFFF)
            if not slverr:
                env.error(f"unmapped write of {address:#05x} answered without PSLVERR")

        # Addresses that are not a multiple of 4, next to registers of every kind
        rng = env.rng
        for address, access, _, _ in rng.sample(regs.MAP, 40):
            target = address + rng.randint(1, 3)
            value, slverr, _ = await env.apb.access(target)
            if not slverr or value:
                env.error(f"unaligned read of {target:#05x}: data {value:#x} slverr {slverr}")
            _, slverr, _ = await env.apb.access(target, write=True, data=0xFFFF_FFFF)
            if not slverr:
                env.error(f"unaligned write of {target:#05x} next to a {access} register answered without PSLVERR")

        # None of the refused writes reached a register
        for address, access, reset, _ in regs.MAP:
            if address in SNAPSHOT or access == "WO":
                continue
            value = await env.read(address)
            if value != after_reset(env, address):
                env.error(f"{address:#05x} reads {value:#x} after writes to unmapped addresses, expected {reset:#x}")
        env.log.info("%d mapped registers, %d unmapped words", len(regs.MAP), len(unmapped))

    await run(dut, body, 201, 40_000)


@cocotb.test()
async def read_write_fields(dut):
    """Every RW field takes ones, zeros and two random patterns, each read back after all registers are written."""

    async def body(env):
        rng = env.rng
        rw = [address for address in of_access("RW") if address not in ROUND_TRIP_SKIP]
        plain = [address for address in rw if address not in PDLY_CFGS]
        first = {address: rng.getrandbits(32) for address in rw}
        rounds = [
            {address: 0xFFFF_FFFF for address in rw},
            {address: 0 for address in rw},
            first,
            {address: ~value & 0xFFFF_FFFF for address, value in first.items()},
        ]
        for round_index, values in enumerate(rounds):
            # A requester must not fire during the test, so its interval stays long while it is enabled
            for address in PDLY_INTERVALS:
                if values[regs.pdly_cfg((address - 0x304) >> 5)] & regs.PDLY_ENABLE:
                    values[address] |= 0x8000_0000
            for address in sorted(PDLY_CFGS):
                await env.write(address, values[address] & ~regs.PDLY_ENABLE)
            for address in plain:
                await env.write(address, values[address])
            for address in sorted(PDLY_CFGS):
                await env.write(address, values[address])
            await check_all(env, values, f"pattern {round_index}")

        for address in sorted(PDLY_CFGS):
            await env.write(address, 0)
        values = {address: await env.read(address) for address in rw}

        # Writes with PSTRB other than 0xF are refused and change nothing
        for address in rw:
            for strb in rng.sample((0x0, 0x1, 0x3, 0x7, 0xE, 0x8, 0xC), 2):
                _, slverr, _ = await env.apb.access(address, write=True, data=~values[address], strb=strb)
                if not slverr:
                    env.error(f"write to {address:#05x} with PSTRB {strb:#x} accepted")
        await check_all(env, values, "after partial writes")

        # Read-only registers refuse writes; WO and W1C registers read 0
        for address in of_access("RO"):
            _, slverr, _ = await env.apb.access(address, write=True, data=0xFFFF_FFFF)
            if not slverr:
                env.error(f"write to read-only {address:#05x} accepted")
        for address in of_access("RO"):
            if address in SNAPSHOT:
                continue
            value = await env.read(address)
            if value != after_reset(env, address):
                env.error(f"read-only {address:#05x} reads {value:#x} after a refused write")
        for address, data in ((regs.PHC_CMD, 0), (regs.INT_STATUS, 0x7)):
            _, slverr, _ = await env.apb.access(address, write=True, data=data)
            value, read_error, _ = await env.apb.access(address)
            if slverr or read_error or value:
                env.error(f"{address:#05x}: write slverr {slverr}, read slverr {read_error}, reads {value:#x}")

        # Every counter clears on any write without PSLVERR
        for address in of_access("CNT"):
            _, slverr, _ = await env.apb.access(address, write=True, data=rng.getrandbits(32))
            if slverr:
                env.error(f"clearing write to counter {address:#05x} answered with PSLVERR")
        for address in of_access("CNT"):
            value = await env.read(address)
            if value:
                env.error(f"counter {address:#05x} reads {value} after a clearing write")

        # Back to back, with no idle cycle: a written value is read by the next access
        for address in rng.sample(plain, 24):
            mask = regs.MAPPED[address][2]
            value = rng.getrandbits(32)
            results = await env.apb.burst([(address, True, value, 0xF), (address, False, 0, 0), (regs.ID, False, 0, 0)])
            (_, write_error, cycle), (seen, read_error, read_cycle), (ident, _, _) = results
            env.mirror(address, value, cycle)
            if write_error or read_error or seen & mask != value & mask or ident != engine.ENGINE_ID:
                env.error(
                    f"burst at {address:#05x}: wrote {value:#x} in cycle {cycle}, read {seen:#x} in cycle {read_cycle}, "
                    f"ID {ident:#x}, slverr {write_error} {read_error}"
                )
            # Access, completion and the next setup phase
            if read_cycle - cycle != 3:
                env.error(f"burst access cycles {cycle} and {read_cycle} are not three cycles apart")

    await run(dut, body, 202, 60_000)


@cocotb.test()
async def register_effects(dut):
    """Configuration registers reach the configuration a cycle after the access."""

    async def body(env):
        await env.set_domain(1, 0x42, (1 << 40) + 12345)
        assert env.cfg.domains[1].number == 0x42
        value = await env.read(regs.domain_rr_hi(1))
        if value != 0x100:
            env.error(f"DOMAIN_RR_HI(1) reads {value:#x}")
        value = await env.read(regs.domain_cfg(1))
        if value & regs.RW_MASK[regs.domain_cfg(1)] != 0x8000_0042:
            env.error(f"DOMAIN_CFG(1) reads {value:#x}")
        await env.write(regs.asymmetry(5), -77 & 0xFFFF_FFFF)
        value = await env.read(regs.asymmetry(5))
        if value != (-77 & 0xFFFF_FFFF):
            env.error(f"ASYMMETRY(5) reads {value:#x}")
        await env.write(regs.PHC_STEP_NS, 1_000_000_000 & 0x3FFF_FFFF)
        await env.write(regs.PHC_CMD, 1, expect_error=True)
        await env.wait_cycles(2 * env.mac_tx.rl)
        await env.read(regs.PHC_TIME_SEC_LO)
        value = await env.read(regs.PHC_TIME_SEC_HI)
        if value >> 24 & 3:
            env.error("refused step advanced the epoch")

    await run(dut, body, 203, 10_000)


@cocotb.test()
async def clear_against_increment(dut):
    """A counter cleared in the cycle it advances reads 1; a W1C meeting a hardware set leaves the bit set."""

    async def body(env):
        await setup_domains(env)
        env.fabric.routes = {}
        port = 2
        address = regs.counter(port, "rx_ptp_frames")

        async def trial(offset, write):
            await env.write(address, 0)
            start = env.cycle + 40
            env.mac_rx.send(port, env.ptp_frame(port), first_beat=start)
            value, _, _ = await env.apb.access(address, write=write, at=start + offset)
            await env.drain()
            return (await env.read(address)) if write else value

        # First access cycle, counted from the first beat, that reads the advanced counter
        advance = None
        for offset in range(80):
            if await trial(offset, False) == 1:
                advance = offset
                break
        if advance is None:
            env.error("the counter never advanced within 80 cycles of the first beat")
            return
        env.log.info("rx_ptp_frames reads the new value %d cycles after the first beat", advance)

        # The increment happens in the cycle before the new value can be read
        for offset, expected in ((advance - 2, 1), (advance - 1, 1), (advance, 0)):
            value = await trial(offset, True)
            if value != expected:
                env.error(f"clear {offset} cycles after the first beat, increment after {advance - 1}: reads {value}, expected {expected}")

        # Same for INT_STATUS.pps against the PPS rise
        await env.write(regs.INT_ENABLE, 0)
        for shift, expected in ((-1, regs.INT_PPS), (0, regs.INT_PPS), (1, 0)):
            await env.write(regs.INT_STATUS, 0x7)
            begin = env.cycle
            access = await step_to_boundary(env, 120)
            rise = env.phc.first_rollover(begin + 1, access + 400)
            await env.apb.access(regs.INT_STATUS, write=True, data=regs.INT_PPS, at=rise + shift)
            status = await env.read(regs.INT_STATUS)
            if status & regs.INT_PPS != expected:
                env.error(f"W1C of pps in cycle {rise + shift}, PPS rise in {rise}: INT_STATUS reads {status:#x}")

    await run(dut, body, 204, 60_000)


@cocotb.test()
async def snapshot_meets_step_and_frequency(dut):
    """Snapshots right after a step or frequency write, and in the two cycles around the one the write reaches."""

    async def body(env):
        rl = env.mac_tx.rl
        rng = env.rng
        for kind in ("step", "frequency"):
            for offset in (3, rl + 1, rl + 2):
                if kind == "step":
                    await env.write(regs.PHC_STEP_SEC_LO, rng.randint(1, 9))
                    await env.write(regs.PHC_STEP_SEC_HI, 0)
                    await env.write(regs.PHC_STEP_NS, rng.randrange(10**9))
                    address, value = regs.PHC_CMD, 1
                else:
                    address, value = regs.PHC_FREQ, rng.randrange(1 << 30, 1 << 31)
                if offset == 3:
                    results = await env.apb.burst([(address, True, value, 0xF)] + [(a, False, 0, 0xF) for a in SNAPSHOT_ORDER])
                    written, read = results[0][2], results[1][2]
                    words = [word for word, _, _ in results[1:]]
                    env.mirror(address, value, written)
                else:
                    _, _, written = await env.apb.access(address, write=True, data=value)
                    env.mirror(address, value, written)
                    seconds, _, read = await env.apb.access(regs.PHC_TIME_SEC_LO, at=written + offset)
                    words = [seconds] + [await env.read(a) for a in SNAPSHOT_ORDER[1:]]
                check_snapshot(env, read, words, f"{kind} written in {written}, snapshot in {read}: ")
                await env.wait_cycles(2 * rl)
        await env.write(regs.PHC_FREQ, 0)

    await run(dut, body, 205, 20_000)


@cocotb.test()
async def slew_write_during_slew(dut):
    """A slew written while one runs replaces it from the next cycle; snapshots around both ends hold to the model."""

    async def body(env):
        rl = env.mac_tx.rl
        await env.write(regs.PHC_SLEW_WORD, 1 << 24)
        for cycles in (60, 500):
            for offset in (rl + 1, rl + 2, cycles + rl + 1, cycles + rl + 2):
                first = await env.write(regs.PHC_SLEW_CYCLES, 400)
                await env.wait_cycles(50)
                results = await env.apb.burst([(regs.PHC_SLEW_CYCLES, True, cycles, 0xF), (regs.PHC_SLEW_CYCLES, False, 0, 0xF)])
                (_, _, written), (remaining, _, read) = results
                env.mirror(regs.PHC_SLEW_CYCLES, cycles, written)
                if remaining != written + cycles - read + 1:
                    env.error(f"slew of {cycles} written in {written} over one from {first}: {remaining} left in {read}")
                seconds, _, cycle = await env.apb.access(regs.PHC_TIME_SEC_LO, at=written + offset)
                words = [seconds] + [await env.read(a) for a in SNAPSHOT_ORDER[1:]]
                check_snapshot(env, cycle, words, f"slew of {cycles} written in {written} over one from {first}: ")
                await env.wait_cycles(max(0, written + cycles + rl + 8 - env.cycle))

    await run(dut, body, 206, 20_000)


@cocotb.test()
async def status_meets_link_change(dut):
    """STATUS reads a link_up change first present in cycle k from access cycle k + 2 on, and not in k + 1."""

    async def body(env):
        for port, up in ((3, False), (3, True), (6, False), (6, True)):
            for offset in (1, 2):
                env.set_link(port, not up)
                await env.wait_cycles(8)
                change = env.cycle + 20
                env.plan_link(port, up, change)
                value, _, cycle = await env.apb.access(regs.STATUS, at=change + offset)
                expected = env.link if offset == 2 else env.link ^ (1 << port)
                if value != expected & 0xFF:
                    env.error(
                        f"link_up[{port}] {'up' if up else 'down'} from {change}: STATUS reads {value:#04x} in {cycle}, "
                        f"expected {expected & 0xFF:#04x}"
                    )
        env.set_link(3, True)
        env.set_link(6, True)

    await run(dut, body, 207, 5_000)


async def servo_step_trial(env, command_at=None, refused=False):
    """From a fresh reset, a Sync 5 s ahead of the PHC makes the servo step; returns the PPS rise and the snapshot."""
    rl = env.mac_tx.rl
    if env.reset_count or env.cycle > 20:
        await env.assert_reset(4)
        await env.release_reset()
        await env.read_params()
    await env.write(regs.PPS_WIDTH, 1)
    await servo_setup(env, step_threshold=1)
    await env.write(regs.PHC_STEP_SEC_LO, 100)
    await env.write(regs.PHC_STEP_NS, 10**9 if refused else 0)
    env.pps_rises.clear()
    env.mac_rx.send(SLAVE_PORT, servo_sync(env, 5 * 10**9), first_beat=SERVO_SYNC_CYCLE)
    if command_at is not None:
        _, slverr, _ = await env.apb.access(regs.PHC_CMD, write=True, data=1, at=command_at)
        if bool(slverr) != refused:
            env.error(f"step command in {command_at}: PSLVERR {slverr}")
    await env.wait_cycles(SERVO_SYNC_CYCLE + 1500 - env.cycle)
    seconds, _, _ = await env.apb.access(regs.PHC_TIME_SEC_LO)
    high = await env.read(regs.PHC_TIME_SEC_HI)
    steps = await env.read(regs.global_counter("servo_steps"))
    return (env.pps_rises[0] if env.pps_rises else None), seconds, high >> 24 & 3, steps, rl


SERVO_SYNC_CYCLE = 200


@cocotb.test()
async def command_step_meets_servo_step(dut):
    """A PHC_CMD step entering the clock in the cycle of the servo's step wins, and a refused command leaves the servo's."""

    async def body(env):
        env.fabric.routes = {}
        rise, seconds, epoch, steps, rl = await servo_step_trial(env)
        if rise is None or seconds != 5 or epoch != 1 or steps != 1:
            env.error(f"servo step alone: PPS rise {rise}, seconds {seconds}, epoch {epoch}, servo_steps {steps}")
            return
        # The servo's step enters the lead counter RL cycles before the PPS it causes; a command in w enters w + 2
        meet = rise - rl - 2
        env.log.info("servo step reaches the published time in %d, a command meets it in access cycle %d", rise, meet)
        outcomes = {}
        for label, command_at, refused in (
            ("meeting", meet, False),
            ("refused", meet, True),
            ("one cycle early", meet - 1, False),
            ("one cycle late", meet + 1, False),
        ):
            outcomes[label] = await servo_step_trial(env, command_at, refused)
            env.log.info("%s: PPS rise, seconds, epoch, servo_steps %s", label, outcomes[label][:4])
        # Off the meeting cycle both steps are applied, each advancing the epoch
        checks = {
            "meeting": (rise, 100, 1),
            "refused": (rise, 5, 1),
            "one cycle early": (rise - 1, 105, 2),
            "one cycle late": (rise, 105, 2),
        }
        for label, (want_rise, want_seconds, want_epoch) in checks.items():
            seen_rise, seen_seconds, seen_epoch, _, _ = outcomes[label]
            if (seen_rise, seen_seconds, seen_epoch) != (want_rise, want_seconds, want_epoch):
                env.error(
                    f"{label}: PPS rise {seen_rise}, seconds {seen_seconds}, epoch {seen_epoch}; "
                    f"expected {want_rise}, {want_seconds}, {want_epoch}"
                )

    await run(dut, body, 208, 20_000)


@cocotb.test()
async def measurement_meets_read(dut):
    """SERVO_OFFSET read back to back across its update gives the previous offset, then the new one, never a mix."""

    async def body(env):
        env.fabric.routes = {}
        await servo_setup(env)
        windows = []
        for _ in range(6):
            before = await env.read(regs.SERVO_OFFSET)
            start = env.cycle + 30
            env.mac_rx.send(SLAVE_PORT, servo_sync(env, servo_origin(env, start)), first_beat=start)
            reads = []
            while env.cycle < start + 1000 and not any(value != before for _, value in reads):
                batch = await env.apb.burst([(regs.SERVO_OFFSET, False, 0, 0xF)] * 8)
                reads += [(cycle, value) for value, _, cycle in batch]
            await env.wait_cycles(max(0, start + 1500 - env.cycle))
            after = await env.read(regs.SERVO_OFFSET)
            if after == before:
                env.error(f"SERVO_OFFSET kept {before:#x} after the Sync of cycle {start}")
                continue
            for cycle, value in reads:
                if value not in (before, after):
                    env.error(f"SERVO_OFFSET reads {value:#x} in cycle {cycle}, neither the old {before:#x} nor the new {after:#x}")
            new = [cycle for cycle, value in reads if value == after]
            old = [cycle for cycle, value in reads if value == before and (not new or cycle < new[0])]
            if new and old and max(old) > new[0]:
                env.error(f"SERVO_OFFSET went back to the old value after reading the new one in {new[0]}")
            if new and old:
                windows.append((max(old) - start, new[0] - start))
        env.log.info("SERVO_OFFSET: last old and first new read after the Sync's first beat %s", windows)

    await run(dut, body, 209, 20_000)
