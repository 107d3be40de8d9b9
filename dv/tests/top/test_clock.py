"""Hardware clock against the model: snapshot, frequency, slew, step, PPS and captures."""

import cocotb
from cocotb.triggers import FallingEdge, Timer

import regs
from engine import INC_NOM, NS_PER_SECOND, frt_stamp
from topenv import run


async def snapshot(env):
    """Read the whole snapshot; returns the access cycle and the words."""
    seconds_lo, slverr, cycle = await env.apb.access(regs.PHC_TIME_SEC_LO)
    words = [seconds_lo]
    for address in (regs.PHC_TIME_SEC_HI, regs.PHC_TIME_NS, regs.PHC_TIME_FRAC, regs.FRT_LO, regs.FRT_HI):
        words.append(await env.read(address))
    return cycle, words


def check_snapshot(env, cycle, words, label=""):
    seconds, nanoseconds, frac, epoch = env.phc.time(cycle)
    expected = [
        seconds & 0xFFFF_FFFF,
        (seconds >> 32) | (epoch << 24),
        nanoseconds,
        frac,
        frt_stamp(cycle) & 0xFFFF_FFFF,
        frt_stamp(cycle) >> 32,
    ]
    names = ("SEC_LO", "SEC_HI", "NS", "FRAC", "FRT_LO", "FRT_HI")
    for name, seen, want in zip(names, words, expected):
        if seen != want:
            env.error(f"{label}snapshot of cycle {cycle}: {name} reads {seen:#x}, expected {want:#x}")


async def step(env, seconds, nanoseconds):
    await env.write(regs.PHC_STEP_SEC_LO, seconds & 0xFFFF_FFFF)
    await env.write(regs.PHC_STEP_SEC_HI, (seconds >> 32) & 0xFFFF)
    await env.write(regs.PHC_STEP_NS, nanoseconds)
    return await env.write(regs.PHC_CMD, 1)


async def step_to_boundary(env, cycles_before):
    """Step the clock so that its next second starts about cycles_before cycles from now."""
    now = env.cycle + 8 + env.mac_tx.rl
    _, nanoseconds, _, _ = env.phc.time(now)
    target = NS_PER_SECOND - cycles_before * INC_NOM // (1 << 32)
    return await step(env, 0, (target - nanoseconds) % NS_PER_SECOND)


@cocotb.test()
async def snapshot_and_frequency(dut):
    """Snapshots across frequency words and slews match the published time."""

    async def body(env):
        rng = env.rng
        cycle, words = await snapshot(env)
        check_snapshot(env, cycle, words, "first ")
        for round_index in range(12):
            action = round_index % 3
            if action == 0:
                await env.write(regs.PHC_FREQ, rng.randrange(-(1 << 31), 1 << 31) & 0xFFFF_FFFF)
            elif action == 1:
                await env.write(regs.PHC_SLEW_WORD, rng.randrange(-(1 << 28), 1 << 28) & 0xFFFF_FFFF)
                await env.write(regs.PHC_SLEW_CYCLES, rng.randint(1, 300))
            await env.wait_cycles(rng.randint(0, 60))
            cycle, words = await snapshot(env)
            check_snapshot(env, cycle, words)
        await env.write(regs.PHC_FREQ, 0)
        await env.wait_cycles(400)
        cycle, words = await snapshot(env)
        check_snapshot(env, cycle, words, "final ")

    await run(dut, body, 301, 20_000)


@cocotb.test()
async def slew_remaining(dut):
    """PHC_SLEW_CYCLES counts down; a new write replaces a running slew and 0 stops it."""

    async def body(env):
        await env.write(regs.PHC_SLEW_WORD, 1 << 20)
        start = await env.write(regs.PHC_SLEW_CYCLES, 200)
        for _ in range(3):
            value, _, cycle = await env.apb.access(regs.PHC_SLEW_CYCLES)
            remaining = start + 200 - cycle + 1
            if value != remaining:
                env.error(f"PHC_SLEW_CYCLES reads {value} in cycle {cycle}, expected {remaining} (200 written in cycle {start})")
        await env.write(regs.PHC_SLEW_WORD, (-(1 << 21)) & 0xFFFF_FFFF)
        await env.write(regs.PHC_SLEW_CYCLES, 50)
        await env.wait_cycles(10)
        await env.write(regs.PHC_SLEW_CYCLES, 0)
        value = await env.read(regs.PHC_SLEW_CYCLES)
        if value:
            env.error(f"PHC_SLEW_CYCLES reads {value} after a stop")
        await env.wait_cycles(env.mac_tx.rl + 4)
        cycle, words = await snapshot(env)
        check_snapshot(env, cycle, words)

    await run(dut, body, 302, 10_000)


@cocotb.test()
async def steps_and_epoch(dut):
    """Positive, negative and wrapping steps, with the epoch advancing modulo 4."""

    async def body(env):
        rng = env.rng
        cases = [(5, 123_456_789), (-3, 999_999_999), (0, 1), ((1 << 47) - 1, 500_000_000), (-(1 << 47), 0)]
        cases += [(rng.randrange(-(1 << 20), 1 << 20), rng.randrange(NS_PER_SECOND)) for _ in range(4)]
        for seconds, nanoseconds in cases:
            await step(env, seconds & ((1 << 48) - 1), nanoseconds)
            await env.wait_cycles(rng.choice((0, 3, env.mac_tx.rl, 40)))
            cycle, words = await snapshot(env)
            check_snapshot(env, cycle, words, f"step {seconds} s {nanoseconds} ns: ")
        await env.write(regs.PHC_STEP_NS, NS_PER_SECOND)
        await env.write(regs.PHC_CMD, 1, expect_error=True)
        await env.wait_cycles(env.mac_tx.rl + 4)
        cycle, words = await snapshot(env)
        check_snapshot(env, cycle, words, "refused step: ")

    await run(dut, body, 303, 20_000)


@cocotb.test()
async def pps_and_interrupt(dut):
    """pps_out rises with the published second, for PPS_WIDTH cycles, and raises irq."""

    async def body(env):
        env.watch_irq = True
        for width in (0, 1, 7):
            await env.write(regs.PPS_WIDTH, width)
            await env.write(regs.INT_ENABLE, regs.INT_PPS)
            env.pps_rises.clear()
            begin = env.cycle
            await step_to_boundary(env, 150)
            await env.wait_cycles(150 + env.mac_tx.rl + 40)
            expected = env.phc.first_rollover(begin + 1, env.cycle)
            if expected is None:
                env.error("the model sees no second boundary; the test setup is wrong")
                continue
            if env.pps_rises != [expected]:
                env.error(f"width {width}: pps_out rose in {env.pps_rises}, expected [{expected}]")
                continue
            high = sum(1 for n in range(expected, expected + width + 3) if env.pps_high.get(n))
            if high != max(width, 1):
                env.error(f"pps_out high for {high} cycles, PPS_WIDTH {width}")
            # The status bit is set by the rise, so it reads 1 from the next cycle and irq follows it a cycle later
            trace = [env.irq_trace.get(expected + i) for i in range(3)]
            if trace != [0, 0, 1]:
                env.error(f"irq in the cycles from the PPS rise in {expected}: {trace}, expected [0, 0, 1]")
            status = await env.read(regs.INT_STATUS)
            if not status & regs.INT_PPS:
                env.error(f"INT_STATUS reads {status:#x} after a PPS")
            clear = await env.write(regs.INT_STATUS, regs.INT_PPS)
            await env.wait_cycles(4)
            if not env.irq_trace.get(clear + 1) or env.irq_trace.get(clear + 2):
                env.error(f"irq after the clear in {clear}: {[env.irq_trace.get(clear + i) for i in range(4)]}")
            status = await env.read(regs.INT_STATUS)
            if status & regs.INT_PPS:
                env.error(f"INT_STATUS reads {status:#x} after a clear")

    await run(dut, body, 304, 30_000)


@cocotb.test()
async def captures(dut):
    """Each capture edge is stamped with the published time of the cycle it rose in."""

    async def body(env):
        rng = env.rng
        await env.write(regs.INT_ENABLE, 0x6)
        await step(env, 7, 250_000_000)
        for index in range(6):
            pin = index % 2
            await env.wait_cycles(rng.randint(3, 30))
            await FallingEdge(env.dut.clk)
            await Timer(1, "ps")
            rose = env.cycle
            env.captures |= 1 << pin
            env.dut.capture_in.value = env.captures
            await env.wait_cycles(rng.randint(2, 5))
            env.captures &= ~(1 << pin)
            env.dut.capture_in.value = env.captures
            await env.wait_cycles(6)
            seconds, nanoseconds, frac, epoch = env.phc.time(rose)
            base = regs.CAP_BASE[pin]
            words = [await env.read(base + 4 * i) for i in range(4)]
            expected = [seconds & 0xFFFF_FFFF, (seconds >> 32) | (epoch << 24), nanoseconds, frac >> 16]
            if words != expected:
                env.error(f"capture {pin} of cycle {rose}: {[hex(w) for w in words]}, expected {[hex(w) for w in expected]}")
            status = await env.read(regs.INT_STATUS)
            if not status & regs.INT_CAPTURE[pin]:
                env.error(f"INT_STATUS reads {status:#x} after capture {pin}")
            await env.write(regs.INT_STATUS, status)
            if index == 2:
                await step(env, -2, 1000)

    await run(dut, body, 305, 20_000)


def pps_model(env, start, stop, width):
    """Cycles in [start, stop) in which pps_out is high, from the published seconds."""
    high = set()
    previous = env.phc.time(start - max(width, 1) - 1)[0]
    for n in range(start - max(width, 1), stop):
        seconds = env.phc.time(n)[0]
        if seconds != previous:
            high.update(range(n, n + max(width, 1)))
        previous = seconds
    return {n for n in high if start <= n < stop}


@cocotb.test()
async def pps_restart_and_mask(dut):
    """A second change of seconds while pps_out is high restarts its count; a masked status keeps irq low."""

    async def body(env):
        env.watch_irq = True
        rl = env.mac_tx.rl
        await env.write(regs.PPS_WIDTH, 10)
        await env.write(regs.INT_ENABLE, 0)
        for gap in (4, 9, 10, 1):
            begin = env.cycle
            access = await step_to_boundary(env, 150)
            rise = env.phc.first_rollover(begin + 1, access + 400)
            await env.write(regs.PHC_STEP_SEC_LO, 1)
            await env.write(regs.PHC_STEP_SEC_HI, 0)
            await env.write(regs.PHC_STEP_NS, 0)
            _, slverr, second = await env.apb.access(regs.PHC_CMD, write=True, data=1, at=rise + gap - 2 - rl)
            env.mirror(regs.PHC_CMD, 1, second)
            await env.wait_cycles(rise + gap + 30 - env.cycle)
            window = range(rise - 5, rise + gap + 25)
            expected = pps_model(env, window.start, window.stop, 10)
            seen = {n for n in window if env.pps_high.get(n)}
            if seen != expected:
                env.error(f"second change {gap} cycles after the rise in {rise}: pps_out high in {sorted(seen)}, expected {sorted(expected)}")
            if any(env.irq_trace.get(n) for n in window):
                env.error("irq rose although INT_ENABLE is 0")
            status = await env.read(regs.INT_STATUS)
            if not status & regs.INT_PPS:
                env.error(f"INT_STATUS reads {status:#x} after a PPS")
            await env.write(regs.INT_STATUS, 0x7)

    await run(dut, body, 306, 30_000)


@cocotb.test()
async def capture_level_through_reset(dut):
    """A capture pin that is high through a reset is no edge; the next real edge is stamped as usual."""

    async def body(env):
        for pin in (0, 1):
            env.captures = 1 << pin
            env.dut.capture_in.value = env.captures
            await env.wait_cycles(5)
            await env.assert_reset(4)
            await env.release_reset()
            await env.wait_cycles(10)
            status = await env.read(regs.INT_STATUS)
            if status:
                env.error(f"INT_STATUS reads {status:#x} after a reset with capture {pin} held high")
            base = regs.CAP_BASE[pin]
            words = [await env.read(base + 4 * i) for i in range(4)]
            if any(words):
                env.error(f"capture {pin} registers read {[hex(w) for w in words]} after the reset, expected zero")

            env.captures = 0
            env.dut.capture_in.value = 0
            await env.wait_cycles(4)
            await FallingEdge(env.dut.clk)
            await Timer(1, "ps")
            rose = env.cycle
            env.captures = 1 << pin
            env.dut.capture_in.value = env.captures
            await env.wait_cycles(4)
            env.captures = 0
            env.dut.capture_in.value = 0
            await env.wait_cycles(6)
            seconds, nanoseconds, frac, epoch = env.phc.time(rose)
            words = [await env.read(base + 4 * i) for i in range(4)]
            expected = [seconds & 0xFFFF_FFFF, (seconds >> 32) | (epoch << 24), nanoseconds, frac >> 16]
            if words != expected:
                env.error(f"capture {pin} of cycle {rose}: {[hex(w) for w in words]}, expected {[hex(w) for w in expected]}")
            status = await env.read(regs.INT_STATUS)
            if status != regs.INT_CAPTURE[pin]:
                env.error(f"INT_STATUS reads {status:#x} after one capture {pin}")
            await env.write(regs.INT_STATUS, status)

    await run(dut, body, 307, 20_000)
