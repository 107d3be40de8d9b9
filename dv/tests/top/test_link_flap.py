"""Link flaps of one and two cycles just after, or just before, the grant of a frame's first slot."""

import cocotb

import pdelay
import regs
from frames import SYNC
from pdelay_env import set_identity, set_requester
from test_pdelay_timing import BEATS, Peer, response_plan
from test_two_step import start
from traffic import DOMAINS
from two_step_env import Pair, run, source_identity

SOURCE = 2
PORT = 5

# Cycles from the grant of the first slot to the cycle in which link_up falls; negative leads grant after the fall
LEADS = (4, 3, 2, 1, -1, -2)
WIDTHS = (1, 2)
# A Follow_Up copy is also flapped while its beats pass the delay line to the MAC
FOLLOW_UP_LEADS = (20, 16, 14, 12, 8) + LEADS

# Cycles from a handover, or from the take of a generated frame, to the held-back grant. A Follow_Up copy is
# held longer, because it reads its slot and is updated before it can start.
HOLD = 12
FOLLOW_UP_HOLD = 40


def sent_by_rule(lead):
    """A fall in cycle k discards a frame whose first slot is granted in k + 2 or later."""
    return lead >= -1


class Grants:
    """The MAC of one port withholds every grant until a chosen cycle."""

    def __init__(self, env, port):
        self.port = port
        self.release = None
        env.mac_tx.withheld = self.withheld

    def hold(self):
        self.release = 1 << 62

    def free(self):
        self.release = None

    def withheld(self, port, n):
        return port == self.port and self.release is not None and n < self.release


async def handover_after(env, port, cycle, limit=400):
    for _ in range(limit):
        history = env.handovers[port]
        if history and history[-1][0] > cycle:
            return history[-1][0]
        await env.wait_cycles(1)
    raise AssertionError(f"port {port}: no frame handed over within {limit} cycles of cycle {cycle}")


async def flap_at(env, grants, grant, lead, width):
    """Grant from cycle grant on, with link_up low from grant + lead for width cycles."""
    fall = grant + lead
    grants.release = grant
    env.plan_link(PORT, False, fall)
    env.plan_link(PORT, True, fall + width)
    await env.wait_cycles(max(grant, fall + width) + 8 - env.cycle)


def judge(env, label, lead, width, discards_before, starts_before, grant):
    """The frame left whole in the held-back slot, or was discarded and counted, as the rule gives."""
    sent = sent_by_rule(lead)
    discarded = env.sb.discarded[PORT] + env.pdelay.ports[PORT].counts["tx_link_down_discard"] - discards_before
    starts = [slot - env.mac_tx.rl for slot, *_ in env.mac_tx.sof_log[PORT][starts_before:]]
    side = f"{lead} before" if lead > 0 else f"{-lead} after"
    case = f"{label}, granted {side} a flap of {width}"
    if sent and (discarded or not starts or starts[0] != grant):
        env.error(f"{case}: expected to start in the slot granted in {grant}, saw starts {starts} and {discarded} discards")
    if not sent and (discarded != 1 or starts):
        env.error(f"{case}: expected one discard, saw {discarded} and starts {starts}")
    env.log.info("%s: %s", case, "sent" if sent else "discarded")


def counts(env):
    return env.sb.discarded[PORT] + env.pdelay.ports[PORT].counts["tx_link_down_discard"], len(env.mac_tx.sof_log[PORT])


@cocotb.test()
async def one_step_sync(dut):
    """A one-step Sync whose first slot is granted around a short flap leaves corrected, or is discarded whole."""

    async def body(env):
        rng = env.rng
        await start(env)
        grants = Grants(env, PORT)
        for width in WIDTHS:
            for lead in LEADS:
                frame = env.ptp_frame(SOURCE, SYNC, udp=rng.random() < 0.5, domain=rng.choice(DOMAINS), cf=rng.randrange(1 << 40))
                env.masks[frame] = 1 << PORT
                before = counts(env)
                grants.hold()
                env.mac_rx.send(SOURCE, frame)
                grant = await handover_after(env, PORT, env.cycle) + HOLD
                await flap_at(env, grants, grant, lead, width)
                grants.free()
                await env.drain()
                judge(env, "one-step Sync", lead, width, *before, grant)
        await env.check_counters(ports=(SOURCE, PORT))

    await run(dut, body, 1901, 40_000)


@cocotb.test()
async def two_step_sync(dut):
    """A two-step Sync granted around a short flap; its Follow_Up after the flap carries the residence or is dropped."""

    async def body(env):
        rng = env.rng
        await start(env)
        grants = Grants(env, PORT)
        for width in WIDTHS:
            for lead in LEADS:
                pair = Pair(SOURCE, rng.choice(DOMAINS), env.next_sequence(), source_identity(rng, SOURCE), udp=rng.random() < 0.5)
                pair.sync_cf = rng.randrange(1 << 40)
                pair.follow_cf = rng.randrange(1 << 40)
                pair.mask = 1 << PORT
                before = counts(env)
                dropped = env.expected_counts[PORT]["tx_follow_up_dropped"]
                grants.hold()
                env.send_pair_part(pair, False)
                grant = await handover_after(env, PORT, env.cycle) + HOLD
                await flap_at(env, grants, grant, lead, width)
                grants.free()
                await env.drain()
                judge(env, "two-step Sync", lead, width, *before, grant)

                # The Follow_Up comes with the link up, and finds the residence only where the Sync left
                env.send_pair_part(pair, True)
                await env.drain()
                dropped = env.expected_counts[PORT]["tx_follow_up_dropped"] - dropped
                if dropped != int(not sent_by_rule(lead)):
                    env.error(f"two-step pair, lead {lead}, flap of {width}: {dropped} Follow_Up copies dropped")
                live = await env.check_tracker()
                if live:
                    env.error(f"two-step pair, lead {lead}, flap of {width}: TRK_LIVE reads {live} after the pair")
        await env.check_counters(ports=(SOURCE, PORT))

    await run(dut, body, 1902, 60_000)


@cocotb.test()
async def follow_up(dut):
    """A Follow_Up copy whose Sync left long before, granted around a short flap, leaves updated or is discarded.

    The copy is held before launch for its update, so the flap also comes while it passes the delay line.
    """

    async def body(env):
        rng = env.rng
        await start(env)
        grants = Grants(env, PORT)
        for width in WIDTHS:
            for lead in FOLLOW_UP_LEADS:
                pair = Pair(SOURCE, rng.choice(DOMAINS), env.next_sequence(), source_identity(rng, SOURCE), udp=rng.random() < 0.5)
                pair.follow_cf = rng.randrange(1 << 40)
                pair.mask = 1 << PORT
                env.send_pair_part(pair, False)
                await env.drain()

                before = counts(env)
                dropped = env.expected_counts[PORT]["tx_follow_up_dropped"]
                grants.hold()
                env.send_pair_part(pair, True)
                grant = await handover_after(env, PORT, env.cycle) + FOLLOW_UP_HOLD
                await flap_at(env, grants, grant, lead, width)
                grants.free()
                await env.drain()
                judge(env, "Follow_Up", lead, width, *before, grant)
                if env.expected_counts[PORT]["tx_follow_up_dropped"] != dropped:
                    env.error(f"Follow_Up, lead {lead}, flap of {width}: a copy was dropped")
                live = await env.check_tracker()
                if live:
                    env.error(f"Follow_Up, lead {lead}, flap of {width}: TRK_LIVE reads {live} after the pair")
        await env.check_counters(ports=(SOURCE, PORT))

    await run(dut, body, 1905, 60_000)


@cocotb.test()
async def follow_up_in_preparation(dut):
    """A flap while a Follow_Up copy is read and updated, with every slot granted: the copy leaves or is discarded.

    Where the copy is sent, its start must come before cycle k + 2 of the fall. Either way the counters show one
    outcome only, an update with tx_corrected and tx_launched or a discard with tx_link_down_discard.
    """
    names = ("tx_corrected", "tx_launched", "tx_link_down_discard")

    async def body(env):
        rng = env.rng
        await start(env)
        outcomes = []
        for delay in range(4, 26, 2):
            pair = Pair(SOURCE, rng.choice(DOMAINS), env.next_sequence(), source_identity(rng, SOURCE), udp=rng.random() < 0.5)
            pair.follow_cf = rng.randrange(1 << 40)
            pair.mask = 1 << PORT
            env.send_pair_part(pair, False)
            await env.drain()

            before = {name: await env.read(regs.counter(PORT, name)) for name in names}
            starts = len(env.mac_tx.sof_log[PORT])
            env.send_pair_part(pair, True)
            fall = await handover_after(env, PORT, env.cycle) + delay
            env.plan_link(PORT, False, fall)
            env.plan_link(PORT, True, fall + 2)
            await env.drain()
            after = {name: await env.read(regs.counter(PORT, name)) - before[name] for name in names}
            sent = len(env.mac_tx.sof_log[PORT]) > starts
            expected = (1, 1, 0) if sent else (0, 0, 1)
            outcomes.append((delay, "sent" if sent else "discarded"))
            if tuple(after[name] for name in names) != expected:
                env.error(f"Follow_Up, fall {delay} cycles after its handover, {'sent' if sent else 'discarded'}: counters advanced by {after}")
        env.log.info("Follow_Up outcomes by the cycles from handover to the fall: %s", outcomes)
        if len({outcome for _, outcome in outcomes}) < 2:
            env.error("the flaps did not reach both sides of the Follow_Up's start")
        await env.check_counters(ports=(SOURCE, PORT))

    await run(dut, body, 1906, 40_000)


@cocotb.test()
async def pdelay_resp(dut):
    """A Pdelay_Resp of the engine granted around a short flap leaves whole or is discarded and counted.

    A two-step Pdelay_Resp that is discarded gets no Pdelay_Resp_Follow_Up.
    """

    async def body(env):
        rng = env.rng
        await start(env)
        await set_identity(env)
        peer = Peer(env, PORT, rng.randint(20, 90), rng.uniform(-100, 100))
        grants = Grants(env, PORT)
        for two_step in (False, True):
            await set_requester(env, PORT, 0, 0, two_step_responder=two_step)
            for width in WIDTHS:
                for lead in LEADS:
                    udp = rng.random() < 0.5
                    before = counts(env)
                    sent = env.pdelay.ports[PORT].counts["pdly_resp_sent"]
                    grants.hold()
                    await env.wait_cycles(2)
                    first = env.cycle + 4
                    beats = BEATS[udp]
                    (_, taken), *_ = response_plan([first + beats - 1 + pdelay.RECORD_DELAY], two_step, beats)
                    peer.request(udp, first)
                    grant = taken + HOLD
                    await env.wait_cycles(grant - 4 - env.cycle)
                    await flap_at(env, grants, grant, lead, width)
                    grants.free()
                    await env.drain()
                    form = "two-step" if two_step else "one-step"
                    judge(env, f"{form} Pdelay_Resp", lead, width, *before, grant)
                    sent = env.pdelay.ports[PORT].counts["pdly_resp_sent"] - sent
                    if sent != int(sent_by_rule(lead)):
                        env.error(f"{form} Pdelay_Resp, lead {lead}, flap of {width}: the model counts {sent} Pdelay_Resp sent")
        await env.check_counters(ports=(SOURCE, PORT))

    await run(dut, body, 1903, 40_000)
