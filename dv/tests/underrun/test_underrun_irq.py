"""tx_error raised by a frame with a missing fabric beat."""

import sys
from pathlib import Path

import cocotb

sys.path.append(str(Path(__file__).resolve().parents[1] / "top"))

import regs  # noqa: E402
from test_irq import Irq, counter  # noqa: E402
from test_underrun import SYNC_SHAPES, check_counters, gap_run, plan_gap, setup  # noqa: E402
from traffic import DOMAINS, one_step  # noqa: E402


@cocotb.test()
async def fabric_underrun_source(dut):
    """A one-step Sync with a gap before, after or past its correctionField sets tx_error with tx_fabric_underrun."""

    async def body(env):
        rng = env.rng
        irq = Irq(env)
        await setup(env)
        source, dest = 3, 2
        env.fabric.routes = {source: 1 << dest}
        for where in ("before", "after", "last"):

            async def provoke(start, where=where):
                shape = rng.choice(SYNC_SHAPES)
                frame = one_step(env, source, shape, domain=rng.choice(DOMAINS), cf=rng.randrange(1 << 40))
                plan_gap(env, frame, "Sync", where)
                env.mac_rx.send(source, frame, lane=shape[4], first_beat=start)

            await irq.source(f"tx_fabric_underrun, gap {where}", regs.INT_TX_ERROR, counter(dest, "tx_fabric_underrun"), provoke, 600)
            await env.drain()
        irq.report([f"tx_fabric_underrun, gap {where}" for where in ("before", "after", "last")])
        await check_counters(env, ports=(source, dest))

    await gap_run(dut, body, 3111, 30_000)
