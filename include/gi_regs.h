/* Giessen-PTP time engine registers */

#ifndef GI_REGS_H
#define GI_REGS_H

/* Sizes */
#define GI_NUM_PORTS             8u
#define GI_NUM_DOMAINS           4u
#define GI_NUM_COUNTERS          24u
#define GI_NUM_GLOBAL_COUNTERS   15u

/* Identification */
#define GI_REG_ID                0x000u
#define GI_ID_VALUE              0x47505450u

#define GI_REG_PARAMS            0x004u
#define GI_PARAMS_PORTS_SHIFT    0u
#define GI_PARAMS_PORTS_MASK     0x000000FFu
#define GI_PARAMS_DOMAINS_SHIFT  8u
#define GI_PARAMS_DOMAINS_MASK   0x00000F00u
#define GI_PARAMS_RL_SHIFT       16u
#define GI_PARAMS_RL_MASK        0x00FF0000u

/* Link state of each port, after its synchronizer */
#define GI_REG_STATUS            0x008u
#define GI_STATUS_LINK_UP(p)     (0x00000001u << (p))
#define GI_STATUS_LINK_UP_MASK   0x000000FFu

/* PHC time snapshot, taken by a read of GI_REG_PHC_TIME_SEC_LO */
#define GI_REG_PHC_TIME_SEC_LO   0x010u
#define GI_REG_PHC_TIME_SEC_HI   0x014u
#define GI_REG_PHC_TIME_NS       0x018u
#define GI_REG_PHC_TIME_FRAC     0x01Cu
#define GI_REG_FRT_LO            0x020u
#define GI_REG_FRT_HI            0x024u

/* Layout of the SEC_HI and NS words, shared by the snapshot and the captures */
#define GI_SEC_HI_SHIFT          0u
#define GI_SEC_HI_MASK           0x0000FFFFu
#define GI_EPOCH_SHIFT           24u
#define GI_EPOCH_MASK            0x03000000u
#define GI_NS_MASK               0x3FFFFFFFu

/* PHC control, words in 2^-32 ns per cycle */
#define GI_REG_PHC_FREQ          0x030u
#define GI_REG_PHC_SLEW_WORD     0x034u
#define GI_REG_PHC_SLEW_CYCLES   0x038u
#define GI_REG_PHC_STEP_SEC_LO   0x040u
#define GI_REG_PHC_STEP_SEC_HI   0x044u
#define GI_REG_PHC_STEP_NS       0x048u
#define GI_REG_PHC_CMD           0x04Cu
#define GI_PHC_CMD_STEP          0x00000001u
#define GI_PHC_STEP_NS_MAX       999999999u

#define GI_REG_PPS_WIDTH         0x050u

/* Captures, n = 0 or 1, each with a snapshot taken by a read of GI_REG_CAP_SEC_LO(n) */
#define GI_REG_CAP_SEC_LO(n)     (0x060u + 0x10u * (n))
#define GI_REG_CAP_SEC_HI(n)     (0x064u + 0x10u * (n))
#define GI_REG_CAP_NS(n)         (0x068u + 0x10u * (n))
#define GI_REG_CAP_FRAC(n)       (0x06Cu + 0x10u * (n))
#define GI_CAP_FRAC_MASK         0x0000FFFFu

/* Interrupts, status is write-one-to-clear */
#define GI_REG_INT_STATUS        0x080u
#define GI_REG_INT_ENABLE        0x084u
#define GI_INT_PPS               0x00000001u
#define GI_INT_CAP(n)            (0x00000002u << (n))
#define GI_INT_CAPTURE0          0x00000002u
#define GI_INT_CAPTURE1          0x00000004u
#define GI_INT_SERVO_SAMPLE      0x00000010u
#define GI_INT_SERVO_OUTLIER     0x00000020u
#define GI_INT_SERVO_STEP        0x00000040u
#define GI_INT_SERVO_CLAMPED     0x00000080u
#define GI_INT_TRK_REFUSED       0x00000100u
#define GI_INT_TRK_AMBIGUOUS     0x00000200u
#define GI_INT_TRK_AGED          0x00000400u
#define GI_INT_TRK_STALE         0x00000800u
#define GI_INT_RX_ERROR          0x00001000u
#define GI_INT_TX_ERROR          0x00002000u
#define GI_INT_EVT_OVERFLOW      0x00004000u
#define GI_INT_PDLY_UPDATE(p)    (0x00010000u << (p))
#define GI_INT_PDLY_UPDATE_MASK  0x00FF0000u
#define GI_INT_PDLY_TIMEOUT(p)   (0x01000000u << (p))
#define GI_INT_PDLY_TIMEOUT_MASK 0xFF000000u
#define GI_INT_MASK              0xFFFF7FF7u

/* Node identity of generated frames */
#define GI_REG_CLOCK_ID_LO       0x090u
#define GI_REG_CLOCK_ID_HI       0x094u
#define GI_REG_IPV4_ADDR         0x098u

/* Tracker */
#define GI_REG_TRK_AGE_LIMIT     0x0A0u
#define GI_TRK_AGE_LIMIT_MASK    0x0000FFFFu
#define GI_TRK_AGE_TICK_CYCLES   256u
#define GI_REG_TRK_LIVE          0x0A4u
#define GI_TRK_LIVE_MASK         0x000001FFu

/* Domain table, d = 0 to 3 */
#define GI_REG_DOMAIN_CFG(d)     (0x100u + 0x10u * (d))
#define GI_REG_DOMAIN_RR_LO(d)   (0x104u + 0x10u * (d))
#define GI_REG_DOMAIN_RR_HI(d)   (0x108u + 0x10u * (d))
#define GI_DOMAIN_NUMBER_SHIFT   0u
#define GI_DOMAIN_NUMBER_MASK    0x000000FFu
#define GI_DOMAIN_UPSTREAM_SHIFT 8u
#define GI_DOMAIN_UPSTREAM_MASK  0x00000700u
#define GI_DOMAIN_RR_MEASURED    0x00001000u
#define GI_DOMAIN_WINDOW_SHIFT   16u
#define GI_DOMAIN_WINDOW_MASK    0x00FF0000u
#define GI_DOMAIN_VALID          0x80000000u
#define GI_RR_HI_MASK            0x000003FFu
#define GI_RR_FRAC_BITS          40u
#define GI_RR_ONE_HI             0x00000100u

/* Rate ratios measured by the servo, laid out as DOMAIN_RR */
#define GI_REG_RR_MEAS_LO(d)     (0x140u + 0x8u * (d))
#define GI_REG_RR_MEAS_HI(d)     (0x144u + 0x8u * (d))
#define GI_RR_MEAS_VALID         0x80000000u

/* Servo, gains in 2^-16, words in 2^-32 ns per cycle */
#define GI_REG_SERVO_CFG            0x180u
#define GI_REG_SERVO_KA             0x184u
#define GI_REG_SERVO_KB             0x188u
#define GI_REG_SERVO_FREQ_LIMIT     0x18Cu
#define GI_REG_SERVO_OUTLIER        0x190u
#define GI_REG_SERVO_OUTLIER_RUN    0x194u
#define GI_REG_SERVO_STEP_THRESHOLD 0x198u
#define GI_REG_SERVO_PATH_DELAY     0x19Cu
#define GI_REG_SERVO_OFFSET         0x1A0u
#define GI_REG_SERVO_FREQ           0x1A4u
#define GI_SERVO_CFG_ENABLE         0x00000001u
#define GI_SERVO_CFG_DOMAIN_SHIFT   1u
#define GI_SERVO_CFG_DOMAIN_MASK    0x00000006u
#define GI_SERVO_CFG_PATH_DELAY_REG 0x00000008u
#define GI_SERVO_OUTLIER_RUN_MASK   0x000000FFu
#define GI_SERVO_GAIN_FRAC_BITS     16u

/* Ports, p = 0 to 7, calibration in 2^-16 ns */
#define GI_REG_PORT_MODE(p)      (0x200u + 0x20u * (p))
#define GI_REG_RX_LATENCY(p)     (0x204u + 0x20u * (p))
#define GI_REG_TX_LATENCY(p)     (0x208u + 0x20u * (p))
#define GI_REG_ASYMMETRY(p)      (0x20Cu + 0x20u * (p))
#define GI_REG_LINK_DELAY(p)     (0x210u + 0x20u * (p))
#define GI_PORT_MODE_P2P         0x00000001u
#define GI_PORT_MODE_TWO_STEP    0x00000002u
#define GI_PORT_MODE_LD_MEASURED 0x00000004u

/* Peer delay, p = 0 to 7 */
#define GI_REG_PDLY_CFG(p)          (0x300u + 0x20u * (p))
#define GI_REG_PDLY_INTERVAL(p)     (0x304u + 0x20u * (p))
#define GI_REG_PDLY_TIMEOUT(p)      (0x308u + 0x20u * (p))
#define GI_REG_MAC_ADDR_LO(p)       (0x30Cu + 0x20u * (p))
#define GI_REG_MAC_ADDR_HI(p)       (0x310u + 0x20u * (p))
#define GI_REG_MEAN_LINK_DELAY(p)   (0x314u + 0x20u * (p))
#define GI_REG_NRR_LO(p)            (0x318u + 0x20u * (p))
#define GI_REG_NRR_HI(p)            (0x31Cu + 0x20u * (p))
#define GI_PDLY_CFG_ENABLE          0x00000001u
#define GI_PDLY_CFG_UDP             0x00000002u
#define GI_PDLY_CFG_AVG_SHIFT_SHIFT 4u
#define GI_PDLY_CFG_AVG_SHIFT_MASK  0x000000F0u
#define GI_PDLY_CFG_WINDOW_SHIFT    8u
#define GI_PDLY_CFG_WINDOW_MASK     0x0000FF00u
#define GI_MAC_ADDR_HI_MASK         0x0000FFFFu
#define GI_NRR_HI_LINK_DELAY_VALID  0x40000000u
#define GI_NRR_HI_VALID             0x80000000u

/* Counters, saturating, any write clears */
#define GI_REG_COUNTER(p, i)     (0x400u + 0x80u * (p) + 4u * (i))

#define GI_CNT_RX_PTP_FRAMES          0u
#define GI_CNT_RX_TRUNCATED           1u
#define GI_CNT_RX_MALFORMED           2u
#define GI_CNT_RX_MAC_ERROR           3u
#define GI_CNT_RX_FCS_ERROR           4u
#define GI_CNT_RX_UNKNOWN_DOMAIN      5u
#define GI_CNT_RX_OVERFLOW            6u
#define GI_CNT_RX_STAMP_MISSING       7u
#define GI_CNT_TX_LAUNCHED            8u
#define GI_CNT_TX_LINK_DOWN_DISCARD   9u
#define GI_CNT_TX_FABRIC_UNDERRUN     10u
#define GI_CNT_TX_HEADER_MISMATCH     11u
#define GI_CNT_TX_METADATA_MISSING    12u
#define GI_CNT_TX_TWO_STEP_UNHANDLED  13u
#define GI_CNT_TX_CORRECTED           14u
#define GI_CNT_TX_POISONED            15u
#define GI_CNT_TX_SATURATED           16u
#define GI_CNT_TX_FOLLOW_UP_DROPPED   17u
#define GI_CNT_PDLY_REQ_SENT          18u
#define GI_CNT_PDLY_RESP_SENT         19u
#define GI_CNT_PDLY_EXCHANGES         20u
#define GI_CNT_PDLY_TIMEOUTS          21u
#define GI_CNT_PDLY_DISCARDED         22u
#define GI_CNT_PDLY_EVT_OVERFLOW      23u

/* Global counters, saturating, any write clears */
#define GI_REG_GLOBAL_COUNTER(i)      (0x800u + 4u * (i))

#define GI_GCNT_TRK_ALLOC             0u
#define GI_GCNT_TRK_REFUSED_FULL      1u
#define GI_GCNT_TRK_REFUSED_COLLISION 2u
#define GI_GCNT_TRK_AMBIGUOUS         3u
#define GI_GCNT_TRK_LOOKUP_HIT        4u
#define GI_GCNT_TRK_LOOKUP_MISS       5u
#define GI_GCNT_TRK_STALE             6u
#define GI_GCNT_TRK_RETIRED           7u
#define GI_GCNT_TRK_AGED              8u
#define GI_GCNT_SERVO_SAMPLES         9u
#define GI_GCNT_SERVO_OUTLIERS        10u
#define GI_GCNT_SERVO_STEPS           11u
#define GI_GCNT_SERVO_PAIRS_DISCARDED 12u
#define GI_GCNT_SERVO_CLAMPED         13u
#define GI_GCNT_SERVO_EVT_OVERFLOW    14u

#endif /* GI_REGS_H */
