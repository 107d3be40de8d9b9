"""Register reset values, access types and error responses."""

import cocotb

import regs
from engine import COUNTERS, NUM_DOMAINS, NUM_PORTS
from test_clock import step_to_boundary
from topenv import run
from traffic import setup_domains

UNMAPPED = (
    [0x008, 0x00C, 0x028, 0x02C, 0x03C, 0x054, 0x058, 0x05C, 0x088, 0x08C, 0x0FC]
    + [regs.domain_cfg(d) + 0xC for d in range(NUM_DOMAINS)]
    + [0x140, 0x1FC]
    + [regs.port_mode(p) + offset for p in (0, 7) for offset in (0x14, 0x18, 0x1C)]
    + [0x300, 0x3FC]
    + [regs.counter(p, i) for p in (0, 3, 7) for i in (len(COUNTERS), 31)]
    + [0x800, 0xA00, 0xFFC]
)

# Snapshot words are left out, because reading PHC_TIME_SEC_LO refreshes them
SNAPSHOT = {regs.PHC_TIME_SEC_LO, regs.PHC_TIME_SEC_HI, regs.PHC_TIME_NS, regs.PHC_TIME_FRAC, regs.FRT_LO, regs.FRT_HI}


@cocotb.test()
async def reset_values(dut):
    """Every mapped register reads its reset value; unmapped ones give PSLVERR and 0."""

    async def body(env):
        for address, access, reset in regs.MAP:
            if address in SNAPSHOT:
                continue
            value, slverr, _ = await env.apb.access(address)
            if slverr or value != reset:
                env.error(f"{address:#05x} ({access}) reads {value:#x} slverr {slverr}, expected {reset:#x}")
        for address in (regs.PHC_TIME_SEC_HI, regs.PHC_TIME_NS, regs.PHC_TIME_FRAC, regs.FRT_LO, regs.FRT_HI):
            value, slverr, _ = await env.apb.access(address)
            if slverr or value:
                env.error(f"snapshot word {address:#05x} reads {value:#x} slverr {slverr} before any snapshot")
        for address in UNMAPPED:
            for write in (False, True):
                value, slverr, _ = await env.apb.access(address, write=write, data=0xFFFF_FFFF)
                if not slverr or (not write and value):
                    kind = "write" if write else "read"
                    env.error(f"unmapped {kind} of {address:#05x}: data {value:#x} slverr {slverr}")

    await run(dut, body, 201, 20_000)


@cocotb.test()
async def access_types(dut):
    """RW read back, RO and partial writes refused, WO reads 0, counters clear on write."""

    async def body(env):
        rng = env.rng
        skip = {regs.PHC_SLEW_CYCLES, regs.PHC_CMD, regs.INT_STATUS}
        rw = [address for address, access, _ in regs.MAP if access == "RW" and address not in skip]
        values = {}
        for address in rw:
            value = rng.getrandbits(32)
            if address == regs.PHC_STEP_NS:
                value %= 1_000_000_000
            await env.write(address, value)
            values[address] = value
        for address in rw:
            mask = regs.RW_MASK.get(address, 0xFFFF_FFFF)
            value = await env.read(address)
            if value & mask != values[address] & mask:
                env.error(f"{address:#05x} reads {value:#x}, written {values[address]:#x} (field mask {mask:#x})")

        for address in rw[::3]:
            for strb in (0x0, 0x1, 0x7, 0xE, 0x8):
                _, slverr, _ = await env.apb.access(address, write=True, data=~values[address], strb=strb)
                if not slverr:
                    env.error(f"write to {address:#05x} with PSTRB {strb:#x} accepted")
            mask = regs.RW_MASK.get(address, 0xFFFF_FFFF)
            value = await env.read(address)
            if value & mask != values[address] & mask:
                env.error(f"{address:#05x} changed by a refused partial write: {value:#x}")

        read_only = [address for address, access, _ in regs.MAP if access == "RO" and address not in SNAPSHOT]
        for address in read_only:
            before = await env.read(address)
            _, slverr, _ = await env.apb.access(address, write=True, data=~before)
            after = await env.read(address)
            if not slverr or after != before:
                env.error(f"read-only {address:#05x}: write slverr {slverr}, {before:#x} became {after:#x}")

        value, slverr, _ = await env.apb.access(regs.PHC_CMD)
        if slverr or value:
            env.error(f"PHC_CMD reads {value:#x} slverr {slverr}")

        for port in range(NUM_PORTS):
            for index in (0, len(COUNTERS) - 1):
                _, slverr, _ = await env.apb.access(regs.counter(port, index), write=True, data=0x1234)
                value = await env.read(regs.counter(port, index))
                if slverr or value:
                    env.error(f"counter {port}.{index}: clearing write slverr {slverr}, reads {value:#x}")

    await run(dut, body, 202, 40_000)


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
