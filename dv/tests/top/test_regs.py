"""Register reset values, access types and error responses."""

import cocotb

import engine
import regs
from engine import NUM_PORTS
from test_clock import step_to_boundary
from topenv import run
from traffic import setup_domains

# Snapshot words are left out of the reset pass, because reading PHC_TIME_SEC_LO refreshes them
SNAPSHOT = {regs.PHC_TIME_SEC_LO, regs.PHC_TIME_SEC_HI, regs.PHC_TIME_NS, regs.PHC_TIME_FRAC, regs.FRT_LO, regs.FRT_HI}

# A write to PHC_SLEW_CYCLES starts a slew and reads back as the cycles left, so it has tests of its own
ROUND_TRIP_SKIP = {regs.PHC_SLEW_CYCLES}
PDLY_CFGS = {regs.pdly_cfg(port) for port in range(NUM_PORTS)}
PDLY_INTERVALS = {regs.pdly_interval(port) for port in range(NUM_PORTS)}


def of_access(*kinds):
    return [address for address, access, _, _ in regs.MAP if access in kinds]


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
            if slverr or value != reset:
                env.error(f"{address:#05x} ({access}) reads {value:#x} slverr {slverr}, expected {reset:#x}")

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
            if value != reset:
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
            if value != regs.MAPPED[address][1]:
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
