"""Register map of the engine."""

from engine import ENGINE_ID, NUM_DOMAINS, NUM_PORTS, PARAMS_RESET

ID = 0x000
PARAMS = 0x004
STATUS = 0x008
PHC_TIME_SEC_LO = 0x010
PHC_TIME_SEC_HI = 0x014
PHC_TIME_NS = 0x018
PHC_TIME_FRAC = 0x01C
FRT_LO = 0x020
FRT_HI = 0x024
PHC_FREQ = 0x030
PHC_SLEW_WORD = 0x034
PHC_SLEW_CYCLES = 0x038
PHC_STEP_SEC_LO = 0x040
PHC_STEP_SEC_HI = 0x044
PHC_STEP_NS = 0x048
PHC_CMD = 0x04C
PPS_WIDTH = 0x050
CAP_BASE = (0x060, 0x070)
INT_STATUS = 0x080
INT_ENABLE = 0x084
CLOCK_ID_LO = 0x090
CLOCK_ID_HI = 0x094
IPV4_ADDR = 0x098
TRK_AGE_LIMIT = 0x0A0
TRK_LIVE = 0x0A4
SERVO_CFG = 0x180
SERVO_KA = 0x184
SERVO_KB = 0x188
SERVO_FREQ_LIMIT = 0x18C
SERVO_OUTLIER = 0x190
SERVO_OUTLIER_RUN = 0x194
SERVO_STEP_THRESHOLD = 0x198
SERVO_PATH_DELAY = 0x19C
SERVO_OFFSET = 0x1A0
SERVO_FREQ = 0x1A4

# Interrupt bits
INT_PPS = 1 << 0
INT_CAPTURE = (1 << 1, 1 << 2)
INT_SERVO_SAMPLE = 1 << 4
INT_SERVO_OUTLIER = 1 << 5
INT_SERVO_STEP = 1 << 6
INT_SERVO_CLAMPED = 1 << 7
INT_TRK_REFUSED = 1 << 8
INT_TRK_AMBIGUOUS = 1 << 9
INT_TRK_AGED = 1 << 10
INT_TRK_STALE = 1 << 11
INT_RX_ERROR = 1 << 12
INT_TX_ERROR = 1 << 13
INT_EVT_OVERFLOW = 1 << 14


def int_pdly_update(p: int) -> int:
    return 1 << (16 + p)


def int_pdly_timeout(p: int) -> int:
    return 1 << (24 + p)


INT_MASK = 0xFFFF_7FF7

# Per-port counters, by index
COUNTERS = (
    "rx_ptp_frames",
    "rx_truncated",
    "rx_malformed",
    "rx_mac_error",
    "rx_fcs_error",
    "rx_unknown_domain",
    "rx_overflow",
    "rx_stamp_missing",
    "tx_launched",
    "tx_link_down_discard",
    "tx_fabric_underrun",
    "tx_header_mismatch",
    "tx_metadata_missing",
    "tx_two_step_unhandled",
    "tx_corrected",
    "tx_poisoned",
    "tx_saturated",
    "tx_follow_up_dropped",
    "pdly_req_sent",
    "pdly_resp_sent",
    "pdly_exchanges",
    "pdly_timeouts",
    "pdly_discarded",
    "pdly_evt_overflow",
)
PDELAY_COUNTERS = COUNTERS[18:]

GLOBAL_COUNTERS = (
    "trk_alloc",
    "trk_refused_full",
    "trk_refused_collision",
    "trk_ambiguous",
    "trk_lookup_hit",
    "trk_lookup_miss",
    "trk_stale",
    "trk_retired",
    "trk_aged",
    "servo_samples",
    "servo_outliers",
    "servo_steps",
    "servo_pairs_discarded",
    "servo_clamped",
    "servo_evt_overflow",
)

# Field bits
PORT_P2P = 1 << 0
PORT_TWO_STEP_RESPONDER = 1 << 1
PORT_LD_MEASURED = 1 << 2
PDLY_ENABLE = 1 << 0
PDLY_UDP = 1 << 1
NRR_MEAN_VALID = 1 << 30
NRR_MEASURED = 1 << 31


def domain_cfg(d: int) -> int:
    return 0x100 + 0x10 * d


def domain_rr_lo(d: int) -> int:
    return 0x104 + 0x10 * d


def domain_rr_hi(d: int) -> int:
    return 0x108 + 0x10 * d


def rr_meas_lo(d: int) -> int:
    return 0x140 + 0x8 * d


def rr_meas_hi(d: int) -> int:
    return 0x144 + 0x8 * d


def port_mode(p: int) -> int:
    return 0x200 + 0x20 * p


def rx_latency(p: int) -> int:
    return 0x204 + 0x20 * p


def tx_latency(p: int) -> int:
    return 0x208 + 0x20 * p


def asymmetry(p: int) -> int:
    return 0x20C + 0x20 * p


def link_delay(p: int) -> int:
    return 0x210 + 0x20 * p


def pdly_cfg(p: int) -> int:
    return 0x300 + 0x20 * p


def pdly_interval(p: int) -> int:
    return 0x304 + 0x20 * p


def pdly_timeout(p: int) -> int:
    return 0x308 + 0x20 * p


def mac_addr_lo(p: int) -> int:
    return 0x30C + 0x20 * p


def mac_addr_hi(p: int) -> int:
    return 0x310 + 0x20 * p


def mean_link_delay(p: int) -> int:
    return 0x314 + 0x20 * p


def nrr_lo(p: int) -> int:
    return 0x318 + 0x20 * p


def nrr_hi(p: int) -> int:
    return 0x31C + 0x20 * p


def counter(p: int, name) -> int:
    index = COUNTERS.index(name) if isinstance(name, str) else name
    return 0x400 + 0x80 * p + 4 * index


def global_counter(name) -> int:
    index = GLOBAL_COUNTERS.index(name) if isinstance(name, str) else name
    return 0x800 + 4 * index


def pdly_cfg_value(enable=False, udp=False, avg_shift=0, window=0) -> int:
    return int(enable) | int(udp) << 1 | (avg_shift & 0xF) << 4 | (window & 0xFF) << 8


def mac_words(mac: bytes) -> tuple:
    """MAC_ADDR_LO and MAC_ADDR_HI of a six-byte address."""
    return int.from_bytes(mac[2:6], "big"), int.from_bytes(mac[0:2], "big")


def clock_id_words(clock_id: int) -> tuple:
    """CLOCK_ID_LO and CLOCK_ID_HI of a clockIdentity."""
    return clock_id & 0xFFFF_FFFF, clock_id >> 32


# Address, access, reset value and writable bits of every mapped register.
# Access: RO, RW, WO (reads 0), W1C, CNT (read-only, a write clears).
FULL = 0xFFFF_FFFF
MAP = [
    (ID, "RO", ENGINE_ID, 0),
    (PARAMS, "RO", PARAMS_RESET, 0),
    (STATUS, "RO", 0, 0),
    (PHC_TIME_SEC_LO, "RO", 0, 0),
    (PHC_TIME_SEC_HI, "RO", 0, 0),
    (PHC_TIME_NS, "RO", 0, 0),
    (PHC_TIME_FRAC, "RO", 0, 0),
    (FRT_LO, "RO", 0, 0),
    (FRT_HI, "RO", 0, 0),
    (PHC_FREQ, "RW", 0, FULL),
    (PHC_SLEW_WORD, "RW", 0, FULL),
    (PHC_SLEW_CYCLES, "RW", 0, FULL),
    (PHC_STEP_SEC_LO, "RW", 0, FULL),
    (PHC_STEP_SEC_HI, "RW", 0, 0xFFFF),
    (PHC_STEP_NS, "RW", 0, 0x3FFF_FFFF),
    (PHC_CMD, "WO", 0, 0x1),
    (PPS_WIDTH, "RW", 0, FULL),
    (INT_STATUS, "W1C", 0, INT_MASK),
    (INT_ENABLE, "RW", 0, INT_MASK),
    (CLOCK_ID_LO, "RW", 0, FULL),
    (CLOCK_ID_HI, "RW", 0, FULL),
    (IPV4_ADDR, "RW", 0, FULL),
    (TRK_AGE_LIMIT, "RW", 0, 0xFFFF),
    (TRK_LIVE, "RO", 0, 0),
    (SERVO_CFG, "RW", 0, 0xF),
    (SERVO_KA, "RW", 0, FULL),
    (SERVO_KB, "RW", 0, FULL),
    (SERVO_FREQ_LIMIT, "RW", 0, FULL),
    (SERVO_OUTLIER, "RW", 0, FULL),
    (SERVO_OUTLIER_RUN, "RW", 0, 0xFF),
    (SERVO_STEP_THRESHOLD, "RW", 0, FULL),
    (SERVO_PATH_DELAY, "RW", 0, FULL),
    (SERVO_OFFSET, "RO", 0, 0),
    (SERVO_FREQ, "RO", 0, 0),
]
for _base in CAP_BASE:
    MAP += [(_base + 4 * i, "RO", 0, 0) for i in range(4)]
for _d in range(NUM_DOMAINS):
    MAP += [
        (domain_cfg(_d), "RW", 0, 0x80FF_17FF),
        (domain_rr_lo(_d), "RW", 0, FULL),
        (domain_rr_hi(_d), "RW", 0x100, 0x3FF),
        (rr_meas_lo(_d), "RO", 0, 0),
        (rr_meas_hi(_d), "RO", 0, 0),
    ]
for _p in range(NUM_PORTS):
    MAP += [
        (port_mode(_p), "RW", 0, 0x7),
        (rx_latency(_p), "RW", 0, FULL),
        (tx_latency(_p), "RW", 0, FULL),
        (asymmetry(_p), "RW", 0, FULL),
        (link_delay(_p), "RW", 0, FULL),
        (pdly_cfg(_p), "RW", 0, 0xFFF3),
        (pdly_interval(_p), "RW", 0, FULL),
        (pdly_timeout(_p), "RW", 0, FULL),
        (mac_addr_lo(_p), "RW", 0, FULL),
        (mac_addr_hi(_p), "RW", 0, 0xFFFF),
        (mean_link_delay(_p), "RO", 0, 0),
        (nrr_lo(_p), "RO", 0, 0),
        (nrr_hi(_p), "RO", 0x100, 0),
    ]
    MAP += [(counter(_p, i), "CNT", 0, 0) for i in range(len(COUNTERS))]
MAP += [(global_counter(i), "CNT", 0, 0) for i in range(len(GLOBAL_COUNTERS))]

MAPPED = {address: (access, reset, mask) for address, access, reset, mask in MAP}

# Writable bits of the RW registers, where not all 32 are
RW_MASK = {address: mask for address, access, _, mask in MAP if access == "RW" and mask != FULL}


def unmapped_words():
    """Every word address of the 12-bit space that no register holds."""
    return [address for address in range(0, 0x1000, 4) if address not in MAPPED]
