/* =============================================================================
 * tm_hsr_regs.h : Tourmaline-HSR register offsets and fields
 * ============================================================================= */
#ifndef TM_HSR_REGS_H
#define TM_HSR_REGS_H

/* Byte offsets from the base of the AXI4-Lite register window. Every register
 * is 32 bits wide. Ports and egresses are numbered 0 ring A, 1 ring B,
 * 2 interlink, 3 host. */

/* -----------------------------------------------------------------------------
 * Identification and control
 * ----------------------------------------------------------------------------- */
#define TM_REG_ID                   0x0000u
#define TM_REG_VERSION              0x0004u
#define TM_REG_STATUS               0x0008u
#define TM_REG_CTRL                 0x000Cu
#define TM_REG_OWN_MAC_LO           0x0010u
#define TM_REG_OWN_MAC_HI           0x0014u
#define TM_REG_MAX_LEN              0x0018u
#define TM_REG_AGING                0x001Cu
#define TM_REG_SUPPRESS_AGE         0x0020u
#define TM_REG_SPECIAL_CLASS        0x0024u
#define TM_REG_BUF_FREE             0x0028u
#define TM_REG_PRP_CFG              0x002Cu
#define TM_REG_SKEW_TIME            0x0030u

#define TM_ID_VALUE                 0x544D4852u
#define TM_VERSION_VALUE            0x00030000u

#define TM_STATUS_INIT_DONE_SHIFT   0
#define TM_STATUS_INIT_DONE_MASK    0x00000001u
#define TM_STATUS_SWEEP_SHIFT       1
#define TM_STATUS_SWEEP_MASK        0x00000002u
#define TM_STATUS_CTRL_REFUSED_SHIFT 2
#define TM_STATUS_CTRL_REFUSED_MASK 0x00000004u

#define TM_CTRL_RING_A_EN_SHIFT     0
#define TM_CTRL_RING_A_EN_MASK      0x00000001u
#define TM_CTRL_RING_B_EN_SHIFT     1
#define TM_CTRL_RING_B_EN_MASK      0x00000002u
#define TM_CTRL_INTERLINK_EN_SHIFT  2
#define TM_CTRL_INTERLINK_EN_MASK   0x00000004u
#define TM_CTRL_HOST_EN_SHIFT       3
#define TM_CTRL_HOST_EN_MASK        0x00000008u
#define TM_CTRL_MODE_SHIFT          4
#define TM_CTRL_MODE_MASK           0x00000070u
#define TM_CTRL_RESET               0x00000000u

#define TM_MODE_DANH                0u
#define TM_MODE_DANP                1u
#define TM_MODE_REDBOX_SAN          2u
#define TM_MODE_REDBOX_PRP          3u
#define TM_MODE_QUADBOX             4u

#define TM_OWN_MAC_HI_MASK          0x0000FFFFu

#define TM_MAX_LEN_SHIFT            0
#define TM_MAX_LEN_MASK             0x00003FFFu
#define TM_MAX_LEN_RESET            0x000005F8u

#define TM_AGING_SHIFT              0
#define TM_AGING_MASK               0x0000FFFFu
#define TM_AGING_RESET              0x00000774u

#define TM_SUPPRESS_AGE_SHIFT       0
#define TM_SUPPRESS_AGE_MASK        0x0000FFFFu
#define TM_SUPPRESS_AGE_RESET       0x00000400u

#define TM_SPECIAL_CLASS_PTP_SHIFT  0
#define TM_SPECIAL_CLASS_PTP_MASK   0x00000007u
#define TM_SPECIAL_CLASS_SUP_SHIFT  4
#define TM_SPECIAL_CLASS_SUP_MASK   0x00000070u
#define TM_SPECIAL_CLASS_RESET      0x00000077u

/* PRP trailer and RedBox settings */
#define TM_PRP_CFG_KEEP_SHIFT       0
#define TM_PRP_CFG_KEEP_MASK        0x00000001u
#define TM_PRP_CFG_LAN_SHIFT        1
#define TM_PRP_CFG_LAN_MASK         0x00000002u
#define TM_PRP_CFG_NETID_SHIFT      4
#define TM_PRP_CFG_NETID_MASK       0x00000070u
#define TM_PRP_CFG_RESET            0x00000010u

/* skew time in units of 2^16 cycles */
#define TM_SKEW_TIME_MASK           0x0000FFFFu
#define TM_SKEW_TIME_RESET          0x00000008u

/* free cells now and the fewest since the last read, which restarts the mark */
#define TM_BUF_FREE_NOW_SHIFT       0
#define TM_BUF_FREE_NOW_MASK        0x00000FFFu
#define TM_BUF_FREE_LOW_SHIFT       16
#define TM_BUF_FREE_LOW_MASK        0x0FFF0000u

/* cells of the build (2048, 512 or 256), which sets the class-7 reset reservation */
#ifndef TM_BUF_CELLS
#define TM_BUF_CELLS                2048u
#endif

/* -----------------------------------------------------------------------------
 * Registered host addresses and class tables
 * ----------------------------------------------------------------------------- */
#define TM_REG_HOST_ADDR_LO(n)      (0x0040u + 8u * (n))
#define TM_REG_HOST_ADDR_HI(n)      (0x0044u + 8u * (n))
#define TM_HOST_ADDR_COUNT          4u
#define TM_HOST_ADDR_HI_MAC_SHIFT   0
#define TM_HOST_ADDR_HI_MAC_MASK    0x0000FFFFu
#define TM_HOST_ADDR_HI_VALID_SHIFT 31
#define TM_HOST_ADDR_HI_VALID_MASK  0x80000000u

#define TM_REG_PCP_MAP(p)           (0x0060u + 4u * (p))
#define TM_PCP_MAP_CLASS_SHIFT(c)   (3u * (c))
#define TM_PCP_MAP_CLASS_MASK(c)    (0x00000007u << (3u * (c)))
#define TM_PCP_MAP_DEFAULT_SHIFT    24
#define TM_PCP_MAP_DEFAULT_MASK     0x07000000u
#define TM_PCP_MAP_RESET            0x00FAC688u

#define TM_REG_STRICT(e)            (0x0070u + 4u * (e))
#define TM_STRICT_SHIFT             0
#define TM_STRICT_MASK              0x0000000Fu
#define TM_STRICT_RESET             0x00000001u

#define TM_REG_QUANTUM(e, c)        (0x0080u + 0x20u * (e) + 4u * (c))
#define TM_QUANTUM_SHIFT            0
#define TM_QUANTUM_MASK             0x0000FFFFu
#define TM_QUANTUM_RESET            0x000005F8u

#define TM_REG_QUEUE(e, c)          (0x0100u + 0x20u * (e) + 4u * (c))
#define TM_QUEUE_RESERVE_SHIFT      0
#define TM_QUEUE_RESERVE_MASK       0x00000FFFu
#define TM_QUEUE_LIMIT_SHIFT        16
#define TM_QUEUE_LIMIT_MASK         0x0FFF0000u
#define TM_QUEUE_RESET              0x07FF0000u
#define TM_QUEUE_TOP_RESERVE        (TM_BUF_CELLS < 512u ? 26u : 52u)
#define TM_QUEUE_TOP_CLASS_RESET    (0x07FF0000u | TM_QUEUE_TOP_RESERVE)

/* -----------------------------------------------------------------------------
 * PHY latency and asymmetry, nanoseconds in 16.16
 * ----------------------------------------------------------------------------- */
#define TM_REG_PHY_RX_LAT_A         0x0180u
#define TM_REG_PHY_TX_LAT_A         0x0184u
#define TM_REG_ASYM_A               0x0188u
#define TM_REG_PHY_RX_LAT_B         0x0190u
#define TM_REG_PHY_TX_LAT_B         0x0194u
#define TM_REG_ASYM_B               0x0198u

/* -----------------------------------------------------------------------------
 * PTP hardware clock
 * ----------------------------------------------------------------------------- */
#define TM_REG_PHC_CMD              0x0200u
#define TM_REG_PHC_SEC_HI           0x0204u
#define TM_REG_PHC_SEC_LO           0x0208u
#define TM_REG_PHC_NS               0x020Cu
#define TM_REG_PHC_LATCH_SEC_HI     0x0220u
#define TM_REG_PHC_LATCH_SEC_LO     0x0224u
#define TM_REG_PHC_LATCH_NS         0x0228u
#define TM_REG_PHC_LATCH_FRAC       0x022Cu
#define TM_REG_PHC_ADDEND_NS        0x0230u
#define TM_REG_PHC_ADDEND_FRAC      0x0234u

#define TM_PHC_CMD_SET              0x00000001u
#define TM_PHC_CMD_STEP             0x00000002u
#define TM_PHC_CMD_LATCH            0x00000004u
#define TM_PHC_SEC_HI_MASK          0x0000FFFFu
#define TM_PHC_FRAC_MASK            0x0000FFFFu
#define TM_PHC_ADDEND_NS_MASK       0x000000FFu
#define TM_PHC_ADDEND_NS_RESET      0x00000003u
#define TM_PHC_ADDEND_FRAC_RESET    0x33333333u

/* -----------------------------------------------------------------------------
 * Clock state, PPS output and PTP identity
 * ----------------------------------------------------------------------------- */
#define TM_REG_CLOCK_STATE          0x0240u
#define TM_REG_PPS_CTRL             0x0244u
#define TM_REG_PPS_WIDTH            0x0248u
#define TM_REG_CLOCK_ID_HI          0x0250u
#define TM_REG_CLOCK_ID_LO          0x0254u
#define TM_REG_PTP_CFG              0x0258u

#define TM_CLOCK_STATE_MASK         0x00000003u
#define TM_CLOCK_UNSYNCHRONIZED     0u
#define TM_CLOCK_LOCKED             1u
#define TM_CLOCK_HOLDOVER           2u
#define TM_CLOCK_HOLDOVER_EXPIRED   3u
#define TM_PPS_CTRL_ENABLE          0x00000001u
#define TM_PPS_WIDTH_MASK           0x0FFFFFFFu
#define TM_PPS_WIDTH_RESET          0x01DCD650u
#define TM_PTP_CFG_DOMAIN_SHIFT     0
#define TM_PTP_CFG_DOMAIN_MASK      0x000000FFu
#define TM_PTP_CFG_SDO_SHIFT        8
#define TM_PTP_CFG_SDO_MASK         0x00000F00u
#define TM_PTP_CFG_LOG_INTERVAL_SHIFT 16
#define TM_PTP_CFG_LOG_INTERVAL_MASK 0x00FF0000u

/* -----------------------------------------------------------------------------
 * Event capture, input i: 0 event_in[0], 1 event_in[1], 2 pps_in.
 * An EVT_FRAC read removes the head entry.
 * ----------------------------------------------------------------------------- */
#define TM_REG_EVT_INFO(i)          (0x0260u + 0x20u * (i))
#define TM_REG_EVT_SEC_HI(i)        (0x0264u + 0x20u * (i))
#define TM_REG_EVT_SEC_LO(i)        (0x0268u + 0x20u * (i))
#define TM_REG_EVT_NS(i)            (0x026Cu + 0x20u * (i))
#define TM_REG_EVT_FRAC(i)          (0x0270u + 0x20u * (i))

#define TM_EVT_INPUTS               3u
#define TM_EVT_DEPTH                4u
#define TM_EVT_INFO_COUNT_SHIFT     0
#define TM_EVT_INFO_COUNT_MASK      0x00000007u
#define TM_EVT_INFO_VALID_SHIFT     31
#define TM_EVT_INFO_VALID_MASK      0x80000000u

/* -----------------------------------------------------------------------------
 * Interrupts
 * ----------------------------------------------------------------------------- */
#define TM_REG_IRQ_STATUS           0x0300u
#define TM_REG_IRQ_ENABLE           0x0304u

#define TM_IRQ_INIT_DONE            0x00000001u
#define TM_IRQ_TS_READY             0x00000002u
#define TM_IRQ_TS_OVERFLOW          0x00000004u
#define TM_IRQ_EVICT                0x00000008u
#define TM_IRQ_TAIL_DROP            0x00000010u
#define TM_IRQ_CAP_READY            0x00000020u
#define TM_IRQ_CAP_OVERFLOW         0x00000040u
#define TM_IRQ_PD_FAULT_A           0x00000080u
#define TM_IRQ_PD_FAULT_B           0x00000100u
#define TM_IRQ_ORPHAN               0x00000200u
#define TM_IRQ_RING_BREAK           0x00000400u
#define TM_IRQ_SOURCE_REJECT        0x00000800u
#define TM_IRQ_SERVO_STATE          0x00001000u
#define TM_IRQ_WRITE_IGNORED        0x00002000u
#define TM_IRQ_NODE_FULL            0x00004000u
#define TM_IRQ_MASK                 0x00007FFFu

/* -----------------------------------------------------------------------------
 * Transmit timestamp FIFO, a TS_FRAC read removes the head entry
 * ----------------------------------------------------------------------------- */
#define TM_REG_TS_COUNT             0x0310u
#define TM_REG_TS_INFO              0x0314u
#define TM_REG_TS_SEC_HI            0x0318u
#define TM_REG_TS_SEC_LO            0x031Cu
#define TM_REG_TS_NS                0x0320u
#define TM_REG_TS_FRAC              0x0324u

#define TM_TS_COUNT_MASK            0x0000001Fu
#define TM_TS_DEPTH                 16u
#define TM_TS_INFO_TAG_SHIFT        0
#define TM_TS_INFO_TAG_MASK         0x000000FFu
#define TM_TS_INFO_PORT_SHIFT       8
#define TM_TS_INFO_PORT_MASK        0x00000300u
#define TM_TS_INFO_VALID_SHIFT      31
#define TM_TS_INFO_VALID_MASK       0x80000000u

/* -----------------------------------------------------------------------------
 * Transparent clock
 * ----------------------------------------------------------------------------- */
#define TM_REG_TC_CTRL              0x0400u
#define TM_REG_TC_AGE               0x0404u

#define TM_TC_CTRL_ENABLE           0x00000001u
#define TM_TC_AGE_MASK              0x0000FFFFu
#define TM_TC_AGE_RESET             0x00001388u

/* -----------------------------------------------------------------------------
 * Peer delay, ring port p (0 A, 1 B)
 * ----------------------------------------------------------------------------- */
#define TM_REG_PD_CTRL(p)           (0x0500u + 0x40u * (p))
#define TM_REG_PD_INTERVAL(p)       (0x0504u + 0x40u * (p))
#define TM_REG_PD_MAX_DELAY(p)      (0x0508u + 0x40u * (p))
#define TM_REG_PD_MIN_DELAY(p)      (0x050Cu + 0x40u * (p))
#define TM_REG_PD_LOSS_LIMIT(p)     (0x0510u + 0x40u * (p))
#define TM_REG_PD_STATUS(p)         (0x0514u + 0x40u * (p))
#define TM_REG_PD_DELAY(p)          (0x0518u + 0x40u * (p))
#define TM_REG_PD_NRR(p)            (0x051Cu + 0x40u * (p))

#define TM_PD_CTRL_RESP_EN          0x00000001u
#define TM_PD_CTRL_INIT_EN          0x00000002u
#define TM_PD_CTRL_ONE_STEP         0x00000004u
#define TM_PD_CTRL_DEPTH_SHIFT      8
#define TM_PD_CTRL_DEPTH_MASK       0x00000F00u
#define TM_PD_INTERVAL_RESET        0x12A05F20u
#define TM_PD_MAX_DELAY_RESET       0x00EA6000u
#define TM_PD_MIN_DELAY_RESET       0xFFFFF000u
#define TM_PD_LOSS_LIMIT_MASK       0x000000FFu
#define TM_PD_LOSS_LIMIT_RESET      0x00000003u
#define TM_PD_STATUS_DELAY_VALID    0x00000001u
#define TM_PD_STATUS_NRR_VALID      0x00000002u
#define TM_PD_STATUS_PENDING        0x00000004u

/* -----------------------------------------------------------------------------
 * Counters, 48 bits: read LO first, which latches HI
 * ----------------------------------------------------------------------------- */
#define TM_REG_CNT_LO(p, k)         (0x1000u + 0x80u * (p) + 8u * (k))
#define TM_REG_CNT_HI(p, k)         (0x1004u + 0x80u * (p) + 8u * (k))
#define TM_REG_DROP_LO(e, c)        (0x1400u + 0x40u * (e) + 8u * (c))
#define TM_REG_DROP_HI(e, c)        (0x1404u + 0x40u * (e) + 8u * (c))
#define TM_REG_EVICT_LO             0x1600u
#define TM_REG_EVICT_HI             0x1604u
#define TM_REG_ORPHAN_LO(e)         (0x1608u + 0x10u * (e))
#define TM_REG_ORPHAN_HI(e)         (0x160Cu + 0x10u * (e))
#define TM_REG_REPLACE_LO(e)        (0x1610u + 0x10u * (e))
#define TM_REG_REPLACE_HI(e)        (0x1614u + 0x10u * (e))
#define TM_REG_EVT_OVF_LO(i)        (0x1640u + 8u * (i))
#define TM_REG_EVT_OVF_HI(i)        (0x1644u + 8u * (i))
#define TM_REG_PD_CNT_LO(p, k)      (0x1700u + 0x40u * (p) + 8u * (k))
#define TM_REG_PD_CNT_HI(p, k)      (0x1704u + 0x40u * (p) + 8u * (k))
#define TM_CNT_HI_MASK              0x0000FFFFu

#define TM_CNT_TX                   0u
#define TM_CNT_RX                   1u
#define TM_CNT_UNIQUE               2u
#define TM_CNT_DUPLICATE            3u
#define TM_CNT_WRONG_LAN            4u
#define TM_CNT_FCS_ERROR            5u
#define TM_CNT_RUNT                 6u
#define TM_CNT_OVERSIZE             7u
#define TM_CNT_STALE                8u
#define TM_CNT_UNTAGGED             9u
#define TM_CNT_OWN                  10u
#define TM_CNT_BAD_PREAMBLE         11u
#define TM_CNT_SUPPRESSED           12u
#define TM_CNT_LENGTH_ERROR         13u
#define TM_CNT_NO_TRAILER           14u
#define TM_CNT_WINDOW_RESTART       15u
#define TM_CNT_PER_PORT             16u

#define TM_CNT_PD_LOST              0u
#define TM_CNT_PD_DOUBLE            1u
#define TM_CNT_PD_BOUND             2u
#define TM_CNT_PD_BUSY              3u
#define TM_CNT_PD_RESTART           4u
#define TM_CNT_PD_ANSWERED          5u
#define TM_PD_CNT_PER_PORT          6u

/* -----------------------------------------------------------------------------
 * Servo and time-source monitor
 * ----------------------------------------------------------------------------- */
#define TM_REG_SERVO_CTRL           0x0800u
#define TM_REG_SERVO_STATE          0x0804u
#define TM_REG_SERVO_STATUS         0x0808u
#define TM_REG_GM_ID_HI             0x0810u
#define TM_REG_GM_ID_LO             0x0814u
#define TM_REG_SERVO_DOMAIN         0x0818u
#define TM_REG_KP                   0x0820u
#define TM_REG_KI                   0x0824u
#define TM_REG_STEP_THRESHOLD       0x0828u
#define TM_REG_LOCK_THRESHOLD       0x082Cu
#define TM_REG_UNLOCK_THRESHOLD     0x0830u
#define TM_REG_VOTE_THRESHOLD       0x0834u
#define TM_REG_LOCK_COUNT           0x0838u
#define TM_REG_MISS_LIMIT           0x083Cu
#define TM_REG_ROUND_WAIT           0x0840u
#define TM_REG_ROUND_PERIOD         0x0844u
#define TM_REG_HOLDOVER_LIMIT       0x0848u
#define TM_REG_PPS_DELAY            0x084Cu
#define TM_REG_PPS_AGE              0x0850u
#define TM_REG_OFFSET_HI(s)         (0x0860u + 8u * (s))
#define TM_REG_OFFSET_LO(s)         (0x0864u + 8u * (s))
#define TM_REG_SERVO_ADDEND_HI      0x0880u
#define TM_REG_SERVO_ADDEND_LO      0x0884u
#define TM_REG_INTEGRAL_HI          0x0888u
#define TM_REG_INTEGRAL_LO          0x088Cu
#define TM_REG_ROUND_COUNT          0x0890u

#define TM_SERVO_CTRL_ENABLE        0x00000001u
#define TM_SERVO_CTRL_SOURCE_A      0x00000002u
#define TM_SERVO_CTRL_SOURCE_B      0x00000004u
#define TM_SERVO_CTRL_SOURCE_PPS    0x00000008u

#define TM_SERVO_STATE_MASK         0x00000007u
#define TM_SERVO_FREE_RUN           0u
#define TM_SERVO_LOCKING            1u
#define TM_SERVO_LOCKED             2u
#define TM_SERVO_HOLDOVER           3u
#define TM_SERVO_UNSYNCHRONIZED     4u

#define TM_SERVO_STATUS_TOOK_SHIFT  0
#define TM_SERVO_STATUS_TOOK_MASK   0x00000007u
#define TM_SERVO_STATUS_FLAG_SHIFT  4
#define TM_SERVO_STATUS_FLAG_MASK   0x00000070u
#define TM_SERVO_STATUS_NO_MAJORITY 0x00000100u
#define TM_SERVO_STATUS_NOT_VOTED   0x00000200u
#define TM_SERVO_STATUS_STEPPED     0x00000400u

#define TM_SOURCE_A                 0u
#define TM_SOURCE_B                 1u
#define TM_SOURCE_PPS               2u
#define TM_SOURCE_USED              3u

#define TM_GAIN_MANTISSA_MASK       0x0000FFFFu
#define TM_GAIN_SHIFT_SHIFT         16
#define TM_GAIN_SHIFT_MASK          0x003F0000u
#define TM_THRESHOLD_MASK           0x3FFFFFFFu

#define TM_STEP_THRESHOLD_RESET     0x000F4240u
#define TM_LOCK_THRESHOLD_RESET     0x00000064u
#define TM_UNLOCK_THRESHOLD_RESET   0x000003E8u
#define TM_VOTE_THRESHOLD_RESET     0x000003E8u
#define TM_LOCK_COUNT_RESET         0x00000004u
#define TM_MISS_LIMIT_RESET         0x00000003u
#define TM_ROUND_WAIT_RESET         0x0004C4B4u
#define TM_ROUND_PERIOD_RESET       0x1BF08EB0u
#define TM_HOLDOVER_LIMIT_RESET     0x045D964Bu
#define TM_PPS_AGE_RESET            0x12A05F20u

#define TM_REG_SERVO_CNT_LO(k)      (0x1800u + 8u * (k))
#define TM_REG_SERVO_CNT_HI(k)      (0x1804u + 8u * (k))
#define TM_CNT_SAMPLES_A            0u
#define TM_CNT_SAMPLES_B            1u
#define TM_CNT_SAMPLES_PPS          2u
#define TM_CNT_FU_MISSING_A         3u
#define TM_CNT_FU_MISSING_B         4u
#define TM_CNT_FU_UNMATCHED_A       5u
#define TM_CNT_FU_UNMATCHED_B       6u
#define TM_CNT_STEPS                7u
#define TM_CNT_REJECT_A             8u
#define TM_CNT_REJECT_B             9u
#define TM_CNT_REJECT_PPS           10u
#define TM_CNT_NO_MAJORITY          11u
#define TM_CNT_MISSED_ROUNDS        12u
#define TM_CNT_SAMPLE_RANGE         13u
#define TM_SERVO_CNT_COUNT          14u

/* -----------------------------------------------------------------------------
 * Supervision and node table
 * ----------------------------------------------------------------------------- */
#define TM_REG_SUP_CTRL             0x0900u
#define TM_REG_SUP_INTERVAL         0x0904u
#define TM_REG_SUP_UNIT             0x0908u
#define TM_REG_SUP_FORGET           0x090Cu
#define TM_REG_SUP_BREAK            0x0910u
#define TM_REG_SUP_SWEEP            0x0914u
#define TM_REG_NODE_INDEX           0x0918u
#define TM_REG_NODE_INFO            0x091Cu
#define TM_REG_NODE_MAC_LO          0x0920u
#define TM_REG_NODE_SEEN            0x0924u
#define TM_REG_NODE_COUNT           0x0928u
#define TM_REG_SUP_STATUS           0x092Cu
#define TM_REG_SUP_TIME             0x0930u
#define TM_REG_SUP_SEQ              0x0934u

#define TM_SUP_CTRL_TX_EN           0x00000001u
#define TM_SUP_CTRL_TABLE_EN        0x00000002u
#define TM_SUP_CTRL_PROXY_EN        0x00000004u
#define TM_SUP_CTRL_DEST_SHIFT      8
#define TM_SUP_CTRL_DEST_MASK       0x0000FF00u

#define TM_SUP_INTERVAL_RESET       0x2540BE40u
#define TM_SUP_UNIT_MASK            0x00FFFFFFu
#define TM_SUP_UNIT_RESET           0x00098968u
#define TM_SUP_TIME_MASK            0x0000FFFFu
#define TM_SUP_LIMIT_MASK           0x00007FFFu
#define TM_SUP_FORGET_RESET         0x00007530u
#define TM_SUP_BREAK_RESET          0x00000BB8u
#define TM_SUP_SWEEP_MASK           0x00FFFFFFu
#define TM_SUP_SWEEP_RESET          0x00010000u

#define TM_NODE_INFO_MAC_HI_MASK    0x0000FFFFu
#define TM_NODE_INFO_VALID          0x00010000u
#define TM_NODE_INFO_PROXY          0x00020000u
#define TM_NODE_INFO_ONE_PATH       0x00040000u
#define TM_NODE_INFO_LATCHED        0x80000000u
#define TM_NODE_SEEN_A_SHIFT        0
#define TM_NODE_SEEN_A_MASK         0x0000FFFFu
#define TM_NODE_SEEN_B_SHIFT        16
#define TM_NODE_SEEN_B_MASK         0xFFFF0000u
#define TM_NODE_COUNT_MASK          0x000001FFu
#define TM_SUP_STATUS_OWN_ONE_PATH  0x00000001u

#define TM_REG_SUP_CNT_LO(k)        (0x1880u + 8u * (k))
#define TM_REG_SUP_CNT_HI(k)        (0x1884u + 8u * (k))
#define TM_CNT_SUP_TX               0u
#define TM_CNT_SUP_RX               1u
#define TM_CNT_SUP_MALFORMED        2u
#define TM_CNT_NODE_FULL            3u
#define TM_CNT_RING_BREAK           4u
#define TM_CNT_LEARN_DROP           5u
#define TM_SUP_CNT_COUNT            6u

/* -----------------------------------------------------------------------------
 * Ports and host sideband
 * ----------------------------------------------------------------------------- */
#define TM_PORT_A                   0u
#define TM_PORT_B                   1u
#define TM_PORT_INTERLINK           2u
#define TM_PORT_HOST                3u

#define TM_KIND_OTHER               0u
#define TM_KIND_PTP                 1u
#define TM_KIND_PDELAY              2u
#define TM_KIND_SUPERVISION         3u

#endif /* TM_HSR_REGS_H */
