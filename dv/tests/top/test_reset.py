"""Reset in mid-traffic, with a frame and an APB access in the first cycle after release."""

import cocotb
from cocotb.triggers import ClockCycles, Event, FallingEdge, ReadOnly, RisingEdge, Timer, with_timeout

import engine
import regs
from engine import NUM_PORTS
from frames import SYNC
from pdelay_env import Neighbor, enable_requesters, set_identity, set_requester
from servo_env import CYCLE_NS, Grandmaster, domain_cfg_word, gains
from test_all_ports import mixed_frame, random_mask
from test_clock import check_snapshot, snapshot, step_to_boundary
from test_two_step import Pairs
from topenv import CLOCK_PS, TestFailure, resolved, run, seed
from tracker import COUNTERS as TRACKER_COUNTERS
from traffic import DOMAINS, ONE_STEP_SHAPES, one_step, ppm_rate, random_calibration, random_cf, setup_domains, summary
from two_step_env import TwoStepEnv


async def configure(env):
    await setup_domains(env, [ppm_rate(env.rng.uniform(-100, 100)) for _ in DOMAINS])
    await random_calibration(env)


def start_traffic(env, frames_per_port):
    rng = env.rng
    env.fabric.route = lambda source, record, data: random_mask(rng, source)
    for _ in range(frames_per_port):
        for port in range(NUM_PORTS):
            frame, lane = mixed_frame(env, port)
            env.mac_rx.send(port, frame, lane=lane, gap_bytes=rng.randint(0, 100))


async def reset_with_first_cycle_traffic(env, length):
    """Reset for length cycles; the release brings an APB read, receive frames and fabric frames in cycle 0."""
    rng = env.rng
    dut = env.dut
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await env.wait_cycles(length)

    # Frames that start in cycle 0 on every receive port
    for port in range(NUM_PORTS):
        shape = rng.choice(ONE_STEP_SHAPES)
        env.mac_rx.send(port, one_step(env, port, shape), lane=shape[4], at_ready=True)

    # Fabric frames waiting before release: half of the ports first get the tail of a frame with no metadata
    env.fabric.route = None
    env.fabric.routes = {}
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    ingress_config = engine.Config()
    ingress_config.domains[0].valid = True
    for port in range(NUM_PORTS):
        if port % 2:
            env.fabric.send_raw(port, env.plain_frame(64)[:40], 0)
        frame = env.ptp_frame(port, SYNC, cf=rng.randrange(1 << 40))
        record = engine.ingress(frame, port ^ 1, False, 0, 0, 0, ingress_config).record
        env.fabric.send_raw(port, frame, (1 << engine.META_BITS) | (engine.pack_record(record) << NUM_PORTS) | (1 << port))
        env.sb.fabric_sent(port, frame, record)

    value, slverr, cycle = await env.apb.access(regs.ID, limit=64)
    if cycle != 0 or value != engine.ENGINE_ID or slverr:
        env.error(f"APB read pending over reset completed in cycle {cycle} with {value:#x} slverr {slverr}")


@cocotb.test()
async def reset_mid_traffic(dut):
    """Three resets of different lengths under traffic on every port; the engine comes back clean each time."""

    async def body(env):
        rng = env.rng
        await configure(env)
        env.fabric.queue_delay = (0, 80)
        env.fabric.backpressure(0.1)
        for length in (6, 1, 3, 2, 9):
            start_traffic(env, 40)
            await env.wait_cycles(rng.randint(300, 1200))
            await reset_with_first_cycle_traffic(env, length)
            if env.reset_count == 0:
                raise TestFailure("engine_ready did not fall")

            # The first frames see the reset configuration, so the table is loaded only once they are in
            for _ in range(200):
                if not any(env.sb.rx) and env.mac_rx.idle():
                    break
                await env.wait_cycles(1)
            await configure(env)
            env.fabric.queue_delay = (0, 80)
            start_traffic(env, 20)
            await env.drain(limit=40_000)
            await env.check_counters()
            env.log.info("after reset of %d cycles: %s", length, summary(env))

    await run(dut, body, 1001, 300_000)


# Every unit busy at once, then one reset of the whole engine

E2E_PORTS = range(6)
P2P_PORTS = (6, 7)
SERVO_PORT = 2
SERVO_INDEX = 1
AGE_LIMIT = 48
PDELAY_INTERVAL = 1200
PDELAY_TIMEOUT = 1000
# The bound we hold "a few cycles" of engine_ready to, in clock edges after rst_n rises
READY_LATENCY_LIMIT = 8

SNAPSHOT_WORDS = (regs.PHC_TIME_SEC_HI, regs.PHC_TIME_NS, regs.PHC_TIME_FRAC, regs.FRT_LO, regs.FRT_HI)
FIRST_ACCESSES = (
    (regs.ID, False),
    (regs.PHC_FREQ, True),
    (regs.PARAMS, False),
    (regs.CLOCK_ID_LO, True),
    (regs.SERVO_KA, True),
)


class ResetEnv(TwoStepEnv):
    """Two-step environment whose peer-delay neighbors and grandmaster stop at a reset."""

    def __init__(self, dut, seed_value):
        super().__init__(dut, seed_value)
        self.stage = 0
        self.neighbors = []
        self.quiet = False
        self.ready_latencies = []
        self.first_handover = {}
        self.gm_state = {}

    def on_reset(self):
        super().on_reset()
        self.stage += 1
        for neighbor in self.neighbors:
            neighbor.queue.clear()
            neighbor.interval = None
        self.neighbors = []
        self.generated_listeners.clear()
        tracker = self.sb.two_step.tracker
        tracker.counts = dict.fromkeys(tracker.counts, 0)
        self.sb.two_step.set_age_limit(0)
        self.first_handover = {}

    def watch_handover(self, n):
        super().watch_handover(n)
        for port in range(NUM_PORTS):
            if port not in self.first_handover and handing_over_metadata(self, port):
                self.first_handover[port] = n


def handing_over_metadata(env, port):
    """A first beat with metadata is taken at the coming clock edge; only a first beat carries metadata."""
    dut = env.dut
    tuser = getattr(dut, f"fab_tx{port}_tuser").value
    return (
        resolved(getattr(dut, f"fab_tx{port}_tvalid"))
        and resolved(getattr(dut, f"fab_tx{port}_tready"))
        and tuser.is_resolvable
        and int(tuser) >> engine.META_BITS & 1
    )


def closed_ports(env):
    """Names of the ports that would still take a transfer."""
    dut = env.dut
    open_ports = [name for name in ("engine_ready", "pready", "mac_tx_tvalid") if resolved(getattr(dut, name)) != 0]
    for port in range(NUM_PORTS):
        for name in (f"fab_tx{port}_tready", f"fab_rx{port}_tvalid"):
            if resolved(getattr(dut, name)) != 0:
                open_ports.append(name)
    return open_ports


async def watch_ready(env):
    """engine_ready against rst_n at every clock edge, and the quiet outputs after a reset."""
    dut = env.dut
    released = None
    was_ready = False
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        reset = resolved(dut.rst_n)
        ready = resolved(dut.engine_ready)
        if not reset:
            released = 0
            if ready != 0:
                env.error(f"engine_ready reads {ready} while rst_n is low")
            was_ready = False
            continue
        if released is not None and not was_ready:
            released += 1
            if ready:
                env.ready_latencies.append(released)
                if not 1 <= released <= READY_LATENCY_LIMIT:
                    env.error(f"engine_ready rose {released} clock edges after rst_n")
        elif was_ready and not ready:
            env.error("engine_ready fell while rst_n stayed high")
        was_ready = bool(ready)
        if ready and env.quiet:
            for name in ("pps_out", "irq"):
                if resolved(getattr(dut, name)) != 0:
                    env.error(f"cycle {env.cycle}: {name} is not low after the reset")


async def pump_neighbors(env):
    while True:
        await FallingEdge(env.dut.clk)
        if env.cycle is not None:
            for neighbor in env.neighbors:
                neighbor.pump(env.cycle)


def other_port(rng, port):
    return rng.choice([other for other in range(NUM_PORTS) if other != port])


async def bring_up(env):
    """Domains, calibration, tracker aging, peer delay, servo, slew and a long PPS pulse, all in use at once."""
    rng = env.rng
    env.quiet = False
    await setup_domains(env, [ppm_rate(rng.uniform(-100, 100)) for _ in DOMAINS])
    await env.write(regs.domain_cfg(SERVO_INDEX), domain_cfg_word(DOMAINS[SERVO_INDEX], SERVO_PORT, rr_window=2))
    await random_calibration(env, ports=E2E_PORTS)
    await env.set_age_limit(AGE_LIMIT)

    # Peer delay toward a neighbor on each p2p port
    await set_identity(env)
    neighbors = []
    # Short links and latencies keep every answer well inside the timeout
    for port in P2P_PORTS:
        await env.set_port(
            port, p2p=True, rx_latency=rng.randrange(100 << 16), tx_latency=rng.randrange(100 << 16),
            asymmetry=rng.randrange(-(20 << 16), 20 << 16), link_delay=rng.randrange(200 << 16),
        )
        responder = port == P2P_PORTS[0]
        await set_requester(
            env, port, PDELAY_INTERVAL, PDELAY_TIMEOUT, udp=rng.random() < 0.5, avg_shift=rng.randint(0, 3),
            window=2, two_step_responder=responder,
        )
        env.pdelay.ports[port].lag_limit = env.mac_tx.rl + 300
        neighbor = Neighbor(env, port, rng.randint(20, 200) + rng.random(), rng.uniform(-100, 100), not responder)
        neighbor.turnaround_ns = (200, 800)
        neighbors.append(neighbor)
    env.neighbors = neighbors
    env.generated_listeners[:] = [neighbor.engine_sent for neighbor in neighbors]
    await enable_requesters(env, P2P_PORTS)
    for neighbor in neighbors:
        neighbor.start_requests(env.cycle + rng.randint(50, 400), PDELAY_INTERVAL)

    # Slew and a PPS pulse that is still high when the reset comes
    await env.write(regs.PPS_WIDTH, 1 << 28)
    await env.write(regs.PHC_SLEW_WORD, rng.randrange(-(1 << 24), 1 << 24) & 0xFFFF_FFFF)
    await env.write(regs.PHC_SLEW_CYCLES, 1 << 30)
    await step_to_boundary(env, 150)

    # Servo on the grandmaster's port, without steps
    settings = gains(step_threshold=0)
    await env.write(regs.SERVO_KA, settings["ka"])
    await env.write(regs.SERVO_KB, settings["kb"])
    await env.write(regs.SERVO_FREQ_LIMIT, settings["freq_limit"])
    await env.write(regs.SERVO_CFG, 1 | SERVO_INDEX << 1)


async def feed(env, stage):
    """Traffic on every port until the next reset: one-step frames, two-step pairs and a grandmaster."""
    rng = env.rng
    pairs = Pairs(env)
    gm = Grandmaster(rng, DOMAINS[SERVO_INDEX], 1 + rng.uniform(-50, 50) * 1e-6, 10**15, rng.getrandbits(80), True)
    state = {"follow_ups": [], "gm_due": env.cycle + 50, "gm_pending": 0}
    env.gm_state = state
    while env.stage == stage:
        await ClockCycles(env.dut.clk, 1)
        n = env.cycle
        if n is None or env.stage != stage:
            break
        for port in range(NUM_PORTS):
            if rng.random() < 1 / 48 and len(env.mac_rx.queue[port]) < 3:
                if port in P2P_PORTS:
                    shape = rng.choice(ONE_STEP_SHAPES)
                    frame, lane = one_step(env, port, shape, domain=rng.choice(DOMAINS), cf=random_cf(rng)), shape[4]
                else:
                    frame, lane = mixed_frame(env, port)
                env.masks[frame] = random_mask(rng, port) if rng.random() < 0.3 else 1 << other_port(rng, port)
                env.mac_rx.send(port, frame, lane=lane, gap_bytes=rng.randint(0, 60))
        if rng.random() < 1 / 24:
            pair = pairs.new(rng.choice(E2E_PORTS))
            env.send_pair_part(pair, False, gap_bytes=rng.randint(0, 40))
            if rng.random() < 0.9:
                state["follow_ups"].append((n + rng.randint(40, 1500), pair))
        if n >= state["gm_due"]:
            (sync, _), (follow, _) = gm.messages(n * CYCLE_NS)
            mask = 1 << other_port(rng, SERVO_PORT)
            env.masks[sync] = env.masks[follow] = mask
            env.mac_rx.send(SERVO_PORT, sync)
            state["follow_ups"].append((n + rng.randint(200, 700), follow))
            state["gm_due"] = n + rng.randint(1400, 1800)
            state["gm_pending"] += 1
        due = [item for item in state["follow_ups"] if item[0] <= n]
        state["follow_ups"] = [item for item in state["follow_ups"] if item[0] > n]
        for _, item in due:
            if isinstance(item, bytes):
                env.mac_rx.send(SERVO_PORT, item)
                state["gm_pending"] -= 1
            else:
                env.send_pair_part(item, True, gap_bytes=rng.randint(0, 40))


def open_exchange(model):
    return model.exchange is not None and not model.exchange.done


def busy_state(env):
    """What is in flight in the engine and around it, for the cover of each reset."""
    sb = env.sb
    return {
        "receive frames": sum(item is not None for item in env.mac_rx.active),
        "transmit frames": sum(frame is not None for frame in env.mac_tx.frame),
        "fabric frames queued": sum(len(queue) for queue in sb.tx),
        "tracker entries": sb.two_step.tracker.live,
        "open exchanges": sum(open_exchange(env.pdelay.ports[port]) for port in P2P_PORTS),
        "servo pairs pending": env.gm_state.get("gm_pending", 0),
        "pps high": resolved(env.dut.pps_out) or 0,
    }


def note_reset(env, cover, label):
    state = busy_state(env)
    state["apb in wait"] = int(label == "apb access")
    cover.append((label, state))
    env.log.info("reset at %s, in flight: %s", label, ", ".join(f"{key} {value}" for key, value in state.items()))


async def check_closed(env, label):
    """Every port must close as soon as rst_n falls, before the next clock edge."""
    await ReadOnly()
    still_open = closed_ports(env)
    if still_open:
        env.error(f"reset at {label}: still open after rst_n fell: {', '.join(still_open)}")


async def pull_reset(env, cover, label):
    note_reset(env, cover, label)
    env.dut.rst_n.value = 0
    await check_closed(env, label)


async def at_falling_edge(env):
    """Just after a falling edge, once the cycle loop has counted it."""
    await FallingEdge(env.dut.clk)
    await Timer(1, "ps")


async def reset_at_cycle(env, cover, cycles):
    for _ in range(cycles):
        await at_falling_edge(env)
    await pull_reset(env, cover, "random cycle")


async def reset_at_receive(env, cover, limit=4000):
    """Reset in the cycle a receive frame's first beat is presented."""
    pulled = Event()
    label = "receive first beat"

    def start(item, n):
        if not pulled.is_set():
            note_reset(env, cover, f"{label} on port {item.port}")
            env.dut.rst_n.value = 0
            pulled.set()

    for _ in range(limit):
        heads = [queue[0] for queue in env.mac_rx.queue if queue and not queue[0].at_ready]
        if heads:
            env.rng.choice(heads).on_start = start
            break
        await at_falling_edge(env)
    else:
        raise TestFailure("no receive frame to reset on")
    await pulled.wait()
    await check_closed(env, label)


async def reset_at_handover(env, cover, limit=4000):
    """Reset in the cycle the fabric would hand over the first beat of a frame with metadata."""
    for _ in range(limit):
        await at_falling_edge(env)
        if env.cycle is None:
            continue
        for port in range(NUM_PORTS):
            if handing_over_metadata(env, port):
                await pull_reset(env, cover, f"fabric first beat on port {port}")
                return
    raise TestFailure("no fabric handover to reset on")


async def complete_access(env, address, limit=200):
    """Hold the access phase until pready; returns (read data, slverr, access cycle)."""
    dut = env.dut
    access = None
    for _ in range(limit):
        await ReadOnly()
        ready = resolved(dut.pready)
        if resolved(dut.engine_ready):
            if access is None:
                access = env.cycle
                if ready:
                    env.error(f"access to {address:#05x} held over the reset completed without the wait state")
                    break
            elif ready:
                break
            else:
                env.error(f"access to {address:#05x} held over the reset still waits in cycle {env.cycle}")
        elif ready:
            env.error(f"pready high while engine_ready is low, access to {address:#05x}")
        await FallingEdge(dut.clk)
    else:
        raise TestFailure(f"access to {address:#05x} not completed in {limit} cycles")
    result = resolved(dut.prdata), resolved(dut.pslverr), access
    await FallingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    return result


async def access_through_reset(env, cover, address, write, data, pulled):
    """An access whose access cycle is the first cycle of a reset; it is held until the engine answers."""
    dut = env.dut
    async with env.apb.lock:
        await at_falling_edge(env)
        await FallingEdge(dut.clk)
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = int(write)
        dut.paddr.value = address
        dut.pwdata.value = data
        dut.pstrb.value = 0xF if write else 0
        await FallingEdge(dut.clk)
        dut.penable.value = 1
        note_reset(env, cover, "apb access")
        dut.rst_n.value = 0
        pulled.set()
        await check_closed(env, "apb access")
        await FallingEdge(dut.clk)
        return await complete_access(env, address)


async def hold_and_release(env, length):
    """Keep rst_n low over length clock edges and release it at the next falling edge."""
    dut = env.dut
    await ClockCycles(dut.clk, length)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await Timer(1, "ps")


def arm_receive(env):
    """A frame on every receive port with its first beat in cycle 0, forwarded to one other port."""
    rng = env.rng
    for port in range(NUM_PORTS):
        shape = rng.choice(ONE_STEP_SHAPES)
        frame = one_step(env, port, shape, cf=random_cf(rng))
        env.masks[frame] = 1 << other_port(rng, port)
        env.mac_rx.send(port, frame, lane=shape[4], at_ready=True)


def send_fabric_first(env):
    """A Sync with metadata on every egress port; odd ports first get the tail of a frame without metadata."""
    rng = env.rng
    ingress_config = engine.Config()
    ingress_config.domains[0].valid = True
    for port in range(NUM_PORTS):
        if port % 2:
            env.fabric.send_raw(port, env.plain_frame(64)[:40], 0)
        frame = env.ptp_frame(port, SYNC, cf=random_cf(rng))
        record = engine.ingress(frame, port ^ 1, False, 0, 0, 0, ingress_config).record
        meta = (1 << engine.META_BITS) | (engine.pack_record(record) << NUM_PORTS) | (1 << port)
        env.fabric.send_raw(port, frame, meta)
        env.sb.fabric_sent(port, frame, record)


async def second_reset(env, cover, kind, wait):
    """Reset again before engine_ready rises (early) or in cycle wait of the new start (late)."""
    rng = env.rng
    if kind == "early":
        latency = env.ready_latencies[-1] if env.ready_latencies else 2
        edges = wait if wait is not None else rng.randint(1, max(1, latency - 1))
        for _ in range(edges):
            await at_falling_edge(env)
        if env.cycle is not None:
            env.error(f"engine_ready already high {edges} cycles after rst_n rose")
        await pull_reset(env, cover, f"second reset {edges} cycles after release")
        return
    cycle = rng.randint(0, 3) if wait is None else wait
    while env.cycle is None or env.cycle < cycle:
        await at_falling_edge(env)
    await pull_reset(env, cover, f"second reset in cycle {env.cycle}")


async def check_registers(env, written):
    """Every register back at its reset value, apart from the write of cycle 0."""
    for address in SNAPSHOT_WORDS:
        value = await env.read(address)
        if value:
            env.error(f"snapshot word {address:#05x} reads {value:#x} before any snapshot since the reset")
    cycle, words = await snapshot(env)
    check_snapshot(env, cycle, words, "after the reset: ")
    skipped = {regs.PHC_TIME_SEC_LO, regs.TRK_LIVE, *SNAPSHOT_WORDS}
    skipped |= {regs.global_counter(name) for name in TRACKER_COUNTERS}
    for address, access, reset, _ in regs.MAP:
        if address in skipped or (access == "CNT" and address < 0x800):
            continue
        expected = env.link if address == regs.STATUS else written.get(address, reset)
        value = await env.read(address)
        if value != expected:
            env.error(f"register {address:#05x} reads {value:#x} after the reset, expected {expected:#x}")


async def one_reset(env, cover, trigger, length, second, first_access):
    """One reset in mid-operation, then an access and frames on every port from cycle 0, all checked."""
    rng = env.rng
    address, write = first_access
    data = rng.getrandbits(32) if write else 0

    access = None
    if trigger == "apb":
        pulled = Event()
        access = cocotb.start_soon(access_through_reset(env, cover, address, write, data, pulled))
        await pulled.wait()
    elif trigger == "receive":
        await reset_at_receive(env, cover)
    elif trigger == "handover":
        await reset_at_handover(env, cover)
    else:
        await reset_at_cycle(env, cover, rng.randint(0, 200))
    if access is None and second is None:
        access = cocotb.start_soon(env.apb.access(address, write=write, data=data))
    await hold_and_release(env, length)
    arm_receive(env)

    if second is not None:
        await second_reset(env, cover, *second)
        if access is None:
            access = cocotb.start_soon(env.apb.access(address, write=write, data=data))
        await hold_and_release(env, rng.randint(1, 4))
        if not any(env.mac_rx.queue):
            arm_receive(env)
    send_fabric_first(env)
    env.quiet = True

    # The access of cycle 0
    value, slverr, cycle = await access
    expected = {regs.ID: engine.ENGINE_ID, regs.PARAMS: engine.PARAMS_RESET}.get(address, 0)
    if cycle != 0 or slverr or (not write and value != expected):
        env.error(f"first access to {address:#05x} in cycle {cycle}: {value:#x} slverr {slverr}, expected cycle 0")
    written = {}
    if write and not slverr:
        env.mirror(address, data, cycle)
        written[address] = data & regs.RW_MASK.get(address, 0xFFFF_FFFF)

    await env.drain(limit=20_000)
    # Even ports have a frame with metadata waiting from the release, odd ports the tail of a frame without
    late = {port: cycle for port, cycle in env.first_handover.items() if port % 2 == 0 and cycle != 0}
    env.log.info("first beat with metadata taken after the reset by port: %s", dict(sorted(env.first_handover.items())))
    if late:
        env.error(f"first fabric beats waiting from release were taken in cycles {late}, expected cycle 0")
    await check_registers(env, written)
    await env.check_counters()
    await env.check_tracker()


ROUNDS = (
    ("cycle", 1, None),
    ("receive", 2, None),
    ("handover", 3, None),
    ("apb", 1, None),
    ("cycle", None, ("early", None)),
    ("receive", 1, ("late", None)),
    ("apb", None, None),
    ("handover", 1, ("late", 0)),
)


def check_cover(env, cover):
    for key in busy_state(env):
        if not any(state[key] for _, state in cover):
            env.error(f"no reset came with {key}")
    env.log.info("engine_ready rose %s clock edges after rst_n", sorted(set(env.ready_latencies)))
    if len(set(env.ready_latencies)) > 1:
        env.error(f"engine_ready latency varies between resets: {sorted(set(env.ready_latencies))}")


@cocotb.test()
async def reset_every_unit(dut):
    """Every unit in mid-operation, reset at random and at the edges of transfers, then cycle-0 traffic."""

    env = ResetEnv(dut, seed(1002))
    env.log.info("seed %d", seed(1002))

    async def whole():
        await env.start()
        rng = env.rng
        cover = []
        cocotb.start_soon(watch_ready(env))
        cocotb.start_soon(pump_neighbors(env))
        env.fabric.queue_delay = (0, 40)
        env.fabric.backpressure(0.1)
        for index, (trigger, length, second) in enumerate(ROUNDS):
            await bring_up(env)
            cocotb.start_soon(feed(env, env.stage))
            await env.wait_cycles(rng.randint(1500, 3000))
            length = length or rng.randint(2, 20)
            env.log.info("round %d: reset at %s for %d cycles, then %s", index, trigger, length, second)
            await one_reset(env, cover, trigger, length, second, FIRST_ACCESSES[index % len(FIRST_ACCESSES)])
            env.log.info("round %d: %s", index, env.tracker_summary())
        check_cover(env, cover)
        env.finish()

    await with_timeout(whole(), 120_000 * CLOCK_PS, "ps")
