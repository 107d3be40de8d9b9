"""Register map of the engine."""

from engine import COUNTERS, ENGINE_ID, NUM_DOMAINS, NUM_PORTS, PARAMS_RESET

ID = 0x000
PARAMS = 0x004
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

INT_PPS = 1 << 0
INT_CAPTURE = (1 << 1, 1 << 2)


def domain_cfg(d: int) -> int:
    return 0x100 + 0x10 * d


def domain_rr_lo(d: int) -> int:
    return 0x104 + 0x10 * d


def domain_rr_hi(d: int) -> int:
    return 0x108 + 0x10 * d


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


def counter(p: int, name) -> int:
    index = COUNTERS.index(name) if isinstance(name, str) else name
    return 0x400 + 0x80 * p + 4 * index


# Address, access and reset value of every mapped register.
# Access: RO, RW, WO (reads 0), W1C, CNT (read-only, a write clears).
MAP = [
    (ID, "RO", ENGINE_ID),
    (PARAMS, "RO", PARAMS_RESET),
    (PHC_TIME_SEC_LO, "RO", 0),
    (PHC_TIME_SEC_HI, "RO", 0),
    (PHC_TIME_NS, "RO", 0),
    (PHC_TIME_FRAC, "RO", 0),
    (FRT_LO, "RO", 0),
    (FRT_HI, "RO", 0),
    (PHC_FREQ, "RW", 0),
    (PHC_SLEW_WORD, "RW", 0),
    (PHC_SLEW_CYCLES, "RW", 0),
    (PHC_STEP_SEC_LO, "RW", 0),
    (PHC_STEP_SEC_HI, "RW", 0),
    (PHC_STEP_NS, "RW", 0),
    (PHC_CMD, "WO", 0),
    (PPS_WIDTH, "RW", 0),
    (INT_STATUS, "W1C", 0),
    (INT_ENABLE, "RW", 0),
]
for _base in CAP_BASE:
    MAP += [(_base + 4 * i, "RO", 0) for i in range(4)]
for _d in range(NUM_DOMAINS):
    MAP += [(domain_cfg(_d), "RW", 0), (domain_rr_lo(_d), "RW", 0), (domain_rr_hi(_d), "RW", 0x100)]
for _p in range(NUM_PORTS):
    MAP += [
        (port_mode(_p), "RW", 0),
        (rx_latency(_p), "RW", 0),
        (tx_latency(_p), "RW", 0),
        (asymmetry(_p), "RW", 0),
        (link_delay(_p), "RW", 0),
    ]
    MAP += [(counter(_p, i), "CNT", 0) for i in range(len(COUNTERS))]

# Writable bits of the RW registers, where not all 32 are
RW_MASK = {
    PHC_STEP_SEC_HI: 0xFFFF,
    PHC_STEP_NS: 0x3FFF_FFFF,
    INT_ENABLE: 0x7,
}
for _d in range(NUM_DOMAINS):
    RW_MASK[domain_cfg(_d)] = 0x8000_00FF
    RW_MASK[domain_rr_hi(_d)] = 0x3FF
for _p in range(NUM_PORTS):
    RW_MASK[port_mode(_p)] = 0x3

MAPPED = {address for address, _, _ in MAP}
