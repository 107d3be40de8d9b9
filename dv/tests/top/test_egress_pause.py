"""MAC slots withheld while the fabric sends frames back to back: every beat reaches the MAC once."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from engine import NUM_PORTS
from frames import DELAY_REQ, SYNC
from topenv import resolved, run
from traffic import ppm_rate, random_calibration, setup_domains, summary


class Handshakes:
    """Fabric egress handshakes per port: beats taken per frame, and where fab_tx_tready fell."""

    def __init__(self, env):
        self.env = env
        self.beats = [0] * NUM_PORTS
        self.frames = [0] * NUM_PORTS
        self.ready = [0] * NUM_PORTS
        self.inside = [False] * NUM_PORTS
        self.falls_inside = 0
        self.falls_between = 0
        self.held = 0
        self.expected = [[] for _ in range(NUM_PORTS)]
        self.running = True

    async def watch(self):
        dut = self.env.dut
        valids = [getattr(dut, f"fab_tx{port}_tvalid") for port in range(NUM_PORTS)]
        readies = [getattr(dut, f"fab_tx{port}_tready") for port in range(NUM_PORTS)]
        lasts = [getattr(dut, f"fab_tx{port}_tlast") for port in range(NUM_PORTS)]
        while self.running:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if self.env.cycle is None:
                continue
            for port in range(NUM_PORTS):
                valid = resolved(valids[port])
                ready = resolved(readies[port])
                if ready is None:
                    self.env.error(f"port {port} cycle {self.env.cycle}: fab_tx_tready unknown")
                    continue
                if self.ready[port] and not ready:
                    if self.inside[port]:
                        self.falls_inside += 1
                    else:
                        self.falls_between += 1
                self.ready[port] = ready
                if valid and not ready:
                    self.held += 1
                if valid and ready:
                    self.inside[port] = True
                    self.beats[port] += 1
                    if resolved(lasts[port]):
                        self.frame_done(port)

    def frame_done(self, port):
        env = self.env
        count = self.beats[port]
        self.beats[port] = 0
        self.inside[port] = False
        if not self.expected[port]:
            env.error(f"port {port}: fabric frame taken that the fabric did not send")
            return
        length = self.expected[port].pop(0)
        if count != -(-length // 8):
            env.error(f"port {port}: fabric frame of {length} bytes taken in {count} beats")
        self.frames[port] += 1


def withholding(rng, start, runs):
    """Per-port grant patterns: a withheld run of runs() slots starts with probability start."""
    left = [0] * NUM_PORTS

    def withheld(port, n):
        if left[port] == 0 and rng.random() < start:
            left[port] = runs()
        if left[port]:
            left[port] -= 1
            return True
        return False

    return withheld


def frame_of(env, port):
    rng = env.rng
    pick = rng.random()
    if pick < 0.3:
        return env.ptp_frame(port, rng.choice((SYNC, DELAY_REQ)), udp=rng.random() < 0.5, vlans=rng.randint(0, 2),
                             cf=rng.randrange(1 << 40))
    if pick < 0.6:
        return env.plain_frame(rng.randint(64, 128))
    return env.plain_frame(rng.choice((rng.randint(129, 600), rng.randint(601, 1518))))


@cocotb.test()
async def withheld_slots_back_to_back(dut):
    """Four grant patterns against full fabric queues; frames checked bit for bit, beats counted at the handshake."""

    async def body(env):
        rng = env.rng
        await setup_domains(env, [ppm_rate(rng.uniform(-100, 100)) for _ in range(4)])
        await random_calibration(env)
        env.fabric.routes = {port: 1 << ((port + 1) % NUM_PORTS) for port in range(NUM_PORTS)}
        watch = Handshakes(env)
        cocotb.start_soon(watch.watch())

        def sent(port, data, record, original=env.sb.fabric_sent):
            watch.expected[port].append(len(data))
            original(port, data, record)

        env.sb.fabric_sent = sent
        phases = (
            ("short runs", withholding(rng, 0.3, lambda: rng.randint(1, 3))),
            ("long runs", withholding(rng, 0.02, lambda: rng.randint(10, 60))),
            ("every other slot", lambda port, n: (n + port) % 2 == 0),
            ("single slots", withholding(rng, 0.25, lambda: 1)),
        )
        for name, pattern in phases:
            before = watch.falls_inside
            env.fabric.hold_egress = True
            env.mac_tx.withheld = pattern
            for _ in range(30):
                for port in range(NUM_PORTS):
                    env.mac_rx.send(port, frame_of(env, port), lane=rng.choice((0, 4)))
            while not (env.mac_rx.idle() and not any(env.sb.rx)):
                await env.wait_cycles(16)
            env.fabric.hold_egress = False
            await env.drain(limit=60_000)
            env.log.info("%s: fab_tx_tready fell %d times inside a frame", name, watch.falls_inside - before)
            if watch.falls_inside - before < 50:
                env.error(f"{name}: fab_tx_tready fell only {watch.falls_inside - before} times inside a frame")
        env.mac_tx.withheld = None
        watch.running = False
        await env.check_counters()
        env.log.info(
            "frames %s; tready fell %d times inside frames and %d between; %d beats held while tready was low; %s",
            watch.frames, watch.falls_inside, watch.falls_between, watch.held, summary(env),
        )

    await run(dut, body, 1201, 200_000)
