"""Cover points of the test plan, counted by the testbenches and written once per run."""

import atexit
import json
import os
from collections import Counter
from pathlib import Path

NUM_PORTS = 8
PDELAY_RESP_FOLLOW_UP = 0xA

MESSAGES = {
    0x0: ("sync", ("one", "two")),
    0x1: ("delay_req", ("one",)),
    0x2: ("pdelay_req", ("one",)),
    0x3: ("pdelay_resp", ("one", "two")),
    0x8: ("follow_up", ("two",)),
    0xA: ("pdelay_resp_follow_up", ("two",)),
}
ENCAPSULATIONS = ("l2", "udp", "udp_options")
PORT_MODES = ("e2e", "p2p")
CLASSES = ("non_ptp", "ptp", "unknown_domain", "truncated", "malformed", "mac_error", "fcs_error", "overflow")
RTC_CASES = ("tie_even", "tie_odd", "saturated_high", "saturated_low", "all_ports")
POISON_CASES = ("stamp_missing", "negative_residence", "residence_limit", "rate_low", "rate_high")
TRACKER_CASES = (
    "alloc",
    "refused_full",
    "refused_collision",
    "ambiguous",
    "lookup_hit",
    "lookup_miss",
    "stale_stamp",
    "stale_read",
    "stale_release",
    "retired",
    "aged",
    "sequence_wrap",
)
PDELAY_CASES = (
    "exchange_one_step",
    "exchange_two_step",
    "responder_one_step",
    "responder_two_step",
    "timeout_no_response",
    "timeout_late_response",
    "timeout_no_follow_up",
    "timeout_late_follow_up",
)
SERVO_CASES = ("sample", "outlier", "step", "clamp", "anti_windup", "pair_discarded")
INTERRUPTS = (
    ("pps", 0),
    ("capture0", 1),
    ("capture1", 2),
    ("servo_sample", 4),
    ("servo_outlier", 5),
    ("servo_step", 6),
    ("servo_clamped", 7),
    ("trk_refused", 8),
    ("trk_ambiguous", 9),
    ("trk_aged", 10),
    ("trk_stale", 11),
    ("rx_error", 12),
    ("tx_error", 13),
    ("evt_overflow", 14),
) + tuple((f"pdly_update{port}", 16 + port) for port in range(NUM_PORTS)) + tuple(
    (f"pdly_timeout{port}", 24 + port) for port in range(NUM_PORTS)
)
EGRESS_CASES = (
    "corrected",
    "poisoned",
    "saturated_high",
    "saturated_low",
    "follow_up_corrected",
    "follow_up_dropped",
    "follow_up_before_residence",
    "link_discard",
    "link_down_mid_frame",
)


def plan():
    """Every bin of the test plan, by name."""
    bins = []
    for name, steps in MESSAGES.values():
        for encapsulation in ENCAPSULATIONS:
            for vlans in range(3):
                for step in steps:
                    for mode in PORT_MODES:
                        bins.append(f"frame/{name}/{encapsulation}/vlan{vlans}/{step}/{mode}")
    bins += [f"ingress/{name}/port{port}" for name in CLASSES for port in range(NUM_PORTS)]
    bins += ["ingress/overflow_cut", "ingress/overflow_dropped"]
    bins += [f"poison/{name}" for name in POISON_CASES]
    bins += [f"rtc/{name}" for name in RTC_CASES]
    bins += [f"egress/{name}" for name in EGRESS_CASES]
    bins += ["egress/fabric_underrun"]
    bins += [f"tracker/{name}" for name in TRACKER_CASES]
    bins += [f"pdelay/{name}" for name in PDELAY_CASES]
    bins += [f"servo/{name}" for name in SERVO_CASES]
    bins += [f"irq/{name}" for name, _ in INTERRUPTS]
    return bins


counts = Counter()


def hit(name, amount=1):
    counts[name] += amount


def output_path():
    explicit = os.environ.get("GI_COVER_FILE")
    if explicit:
        return Path(explicit)
    results = os.environ.get("COCOTB_RESULTS_FILE")
    if results:
        return Path(results).parent / "cover.json"
    return None


@atexit.register
def write():
    path = output_path()
    if path is None:
        return
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text(json.dumps(dict(sorted(counts.items())), indent=0) + "\n")


# Frames at the ports


def frame(data, msg_type, udp, two_step, p2p):
    """A whole PTP frame at the fabric, by message, encapsulation, VLAN tags, step and ingress port mode."""
    if msg_type not in MESSAGES:
        return
    offset = 12
    vlans = 0
    while vlans < 2 and data[offset : offset + 2] in (b"\x81\x00", b"\x88\xa8"):
        vlans += 1
        offset += 4
    options = udp and data[offset + 2] & 0xF > 5
    name, steps = MESSAGES[msg_type]
    step = steps[0] if len(steps) == 1 else ("two" if two_step else "one")
    encapsulation = ("udp_options" if options else "udp") if udp else "l2"
    hit(f"frame/{name}/{encapsulation}/vlan{vlans}/{step}/{'p2p' if p2p else 'e2e'}")


def ingress_class(cls, port):
    hit(f"ingress/{CLASSES[int(cls)]}/port{port}")


def poison(in_stamp_valid, residence, rate, turnaround=False):
    """Reason of a poisoned correction, checked in the order of the correction model."""
    import correction

    if not in_stamp_valid:
        hit("poison/stamp_missing")
    elif residence < 0:
        hit("poison/negative_residence")
    elif residence >= correction.RESIDENCE_LIMIT:
        hit("poison/residence_limit")
    elif not turnaround and rate < correction.RR_MIN:
        hit("poison/rate_low")
    elif not turnaround and rate >= correction.RR_LIMIT:
        hit("poison/rate_high")


def interrupts(status):
    for name, bit in INTERRUPTS:
        if status >> bit & 1:
            hit(f"irq/{name}")


# Model hooks, so that outcomes are counted where the models decide them

_sequences = {}


def _sequence(key):
    stream = (key.kind, key.domain, key.port, key.source)
    previous = _sequences.get(stream)
    if previous == 0xFFFF and key.sequence == 0:
        hit("tracker/sequence_wrap")
    _sequences[stream] = key.sequence


def _wrap(cls, name, after):
    original = getattr(cls, name)
    if getattr(original, "counted", False):
        return

    def counted(self, *args, **kwargs):
        state = after(self, None, args, before=True)
        result = original(self, *args, **kwargs)
        after(self, result, args, state=state)
        return result

    counted.counted = True
    setattr(cls, name, counted)


def _tracker(tracker_module):
    outcome_bins = {
        "ALLOC": "alloc",
        "FULL": "refused_full",
        "COLLISION": "refused_collision",
        "AMBIGUOUS": "ambiguous",
        "HIT": "lookup_hit",
        "MISS": "lookup_miss",
    }

    def request(self, result, args, before=False, state=None):
        if before:
            return None
        hit(f"tracker/{outcome_bins[result[0].name]}")
        _sequence(args[0])

    def stale(kind):
        def after(self, result, args, before=False, state=None):
            if not before and result is False:
                hit(f"tracker/stale_{kind}")

        return after

    def read(self, result, args, before=False, state=None):
        if not before and result.stale:
            hit("tracker/stale_read")

    def end(self, result, args, before=False, state=None):
        if not before:
            hit(f"tracker/{args[1]}")

    tracker = tracker_module.Tracker
    _wrap(tracker, "alloc", request)
    _wrap(tracker, "lookup", request)
    _wrap(tracker, "stamp", stale("stamp"))
    _wrap(tracker, "release", stale("release"))
    _wrap(tracker, "read", read)
    _wrap(tracker, "_end", end)


def _pdelay(pdelay_module):
    def timeout_state(self):
        exchange = self.exchange
        return exchange, exchange is not None and exchange.timed_out, exchange is not None and exchange.response is not None

    def response(self, result, args, before=False, state=None):
        if before:
            return timeout_state(self)
        exchange, was, _ = state
        if exchange is not None and exchange.timed_out and not was:
            late = "late_follow_up" if args[0].message.msg_type == PDELAY_RESP_FOLLOW_UP else "late_response"
            hit(f"pdelay/timeout_{late}")

    def close(self, result, args, before=False, state=None):
        if before:
            return timeout_state(self)
        exchange, was, answered = state
        if exchange is not None and exchange.timed_out and not was:
            hit("pdelay/timeout_no_follow_up" if answered else "pdelay/timeout_no_response")

    def complete(self, result, args, before=False, state=None):
        if not before:
            hit("pdelay/exchange_two_step" if args[7] else "pdelay/exchange_one_step")

    def sent_response(self, result, args, before=False, state=None):
        if not before:
            hit("pdelay/responder_two_step" if args[1].message.two_step else "pdelay/responder_one_step")

    port_model = pdelay_module.PortModel
    _wrap(port_model, "response", response)
    _wrap(port_model, "close", close)
    _wrap(port_model, "complete", complete)
    _wrap(port_model, "sent_response", sent_response)


def _servo(servo_module):
    def loop(self, result, args, before=False, state=None):
        if before:
            return getattr(self, "cover_clamped", False)
        if result is None:
            return
        if result.kind == "discarded":
            hit("servo/pair_discarded")
            return
        if result.kind in ("outlier", "step"):
            hit(f"servo/{result.kind}")
            return
        hit("servo/sample")
        if result.clamped:
            hit("servo/clamp")
        elif state:
            hit("servo/anti_windup")
        self.cover_clamped = result.clamped

    _wrap(servo_module.Servo, "loop", loop)


def watch():
    """Count the outcomes of the tracker, peer-delay and servo models."""
    import pdelay
    import servo
    import tracker

    _tracker(tracker)
    _pdelay(pdelay)
    _servo(servo)
