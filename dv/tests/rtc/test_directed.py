"""Directed cases for the correction pipeline."""

import random

import cocotb

from rtc_bench import NUM_PORTS, WAIT_MAX, RtcBench, random_port_load, seed
from rtc_cases import (
    kind_requests,
    poison_requests,
    random_request,
    saturation_requests,
    tie_requests,
)


async def run_set(dut, base_seed, build, start_chance=0.5, max_gap=3):
    """Answer one directed set from random ports and check every result."""
    rng = random.Random(seed(base_seed))
    requests = build(rng)
    bench = RtcBench(dut, rng, start_chance=start_chance, max_gap=max_gap)
    await bench.start()
    random_port_load(bench, requests)
    await bench.drain(watchdog=40 * len(requests))
    bench.check(len(requests))
    return bench


@cocotb.test()
async def round_half_even(dut):
    bench = await run_set(dut, 0x7E01, tie_requests)
    dut._log.info(f"ties and near ties: {bench.cases}")


@cocotb.test()
async def saturation_limits(dut):
    bench = await run_set(dut, 0x7E02, saturation_requests)
    dut._log.info(f"saturated {bench.saturated} of {bench.cases}")


@cocotb.test()
async def poison_limits(dut):
    bench = await run_set(dut, 0x7E03, poison_requests)
    dut._log.info(f"poisoned {bench.poisoned} of {bench.cases}")


@cocotb.test()
async def request_kinds(dut):
    await run_set(dut, 0x7E04, kind_requests, start_chance=1.0, max_gap=0)


@cocotb.test()
async def all_ports_at_once(dut):
    rng = random.Random(seed(0x7E05))
    bench = RtcBench(dut, rng, start_chance=1.0, max_gap=0)
    await bench.start()

    # Every port requests in the same cycle, every 8 cycles
    rounds = 200
    for _ in range(rounds):
        for port in range(NUM_PORTS):
            bench.submit(port, random_request(rng))
    await bench.drain(watchdog=20 * rounds * NUM_PORTS)
    bench.check(rounds * NUM_PORTS)

    seen = [wait for wait, count in enumerate(bench.wait_histogram) if count]
    dut._log.info(f"grant waits seen: {seen}")
    assert seen == list(range(WAIT_MAX + 1)), f"grant waits {seen} under full contention"
