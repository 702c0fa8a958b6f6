/* ==========================================================================
 * bpdc_regs.h : Bhilai-PDC register map
 * ========================================================================== */

#ifndef BPDC_REGS_H
#define BPDC_REGS_H

/* --------------------------------------------------------------------------
 * Identification and control
 * -------------------------------------------------------------------------- */

#define BPDC_REG_ID          0x0000u
#define BPDC_REG_BUILD0      0x0004u
#define BPDC_REG_BUILD1      0x0008u
#define BPDC_REG_CTRL        0x0010u
#define BPDC_REG_STATUS      0x0014u
#define BPDC_REG_IRQ_STATUS  0x0018u
#define BPDC_REG_IRQ_ENABLE  0x001Cu
#define BPDC_REG_EPOCH       0x0020u
#define BPDC_REG_ECC_INJECT  0x0024u

#define BPDC_ID_VALUE  0x42504443u

#define BPDC_ECC_INJECT_MODE_SHIFT  0u
#define BPDC_ECC_INJECT_MODE_MASK   0x00000003u
#define BPDC_ECC_INJECT_MODE_OFF    0u
#define BPDC_ECC_INJECT_MODE_ONE    1u
#define BPDC_ECC_INJECT_MODE_TWO    2u
#define BPDC_ECC_INJECT_WORD_SHIFT  16u
#define BPDC_ECC_INJECT_WORD_MASK   0x000F0000u

#define BPDC_BUILD0_WINDOW_SHIFT    24u
#define BPDC_BUILD0_WINDOW_MASK     0xFF000000u
#define BPDC_BUILD0_STREAMS_SHIFT   7u
#define BPDC_BUILD0_STREAMS_MASK    0x0001FF80u
#define BPDC_BUILD0_COUNTERS_SHIFT  0u
#define BPDC_BUILD0_COUNTERS_MASK   0x0000007Fu
#define BPDC_BUILD1_PHASORS_SHIFT   24u
#define BPDC_BUILD1_PHASORS_MASK    0xFF000000u
#define BPDC_BUILD1_IRQS_SHIFT      16u
#define BPDC_BUILD1_IRQS_MASK       0x00FF0000u
#define BPDC_BUILD1_RECORDS_SHIFT   0u
#define BPDC_BUILD1_RECORDS_MASK    0x0000FFFFu

#define BPDC_CTRL_CLEAR_EN_SHIFT   0u
#define BPDC_CTRL_CLEAR_EN_MASK    0x00000001u
#define BPDC_CTRL_ALIGN_EN_SHIFT   1u
#define BPDC_CTRL_ALIGN_EN_MASK    0x00000002u
#define BPDC_CTRL_TX_EN_SHIFT      2u
#define BPDC_CTRL_TX_EN_MASK       0x00000004u
#define BPDC_CTRL_HOLD_MODE_SHIFT  3u
#define BPDC_CTRL_HOLD_MODE_MASK   0x00000008u

#define BPDC_STATUS_HRX_AVAIL_SHIFT    0u
#define BPDC_STATUS_HRX_AVAIL_MASK     0x00000001u
#define BPDC_STATUS_ETS_AVAIL_SHIFT    1u
#define BPDC_STATUS_ETS_AVAIL_MASK     0x00000002u
#define BPDC_STATUS_HTX_BUSY_SHIFT     2u
#define BPDC_STATUS_HTX_BUSY_MASK      0x00000004u
#define BPDC_STATUS_PHC_STEP_SHIFT     3u
#define BPDC_STATUS_PHC_STEP_MASK      0x00000008u
#define BPDC_STATUS_EPOCH_VALID_SHIFT  4u
#define BPDC_STATUS_EPOCH_VALID_MASK   0x00000010u
#define BPDC_STATUS_ALIGN_SWEEP_SHIFT  5u
#define BPDC_STATUS_ALIGN_SWEEP_MASK   0x00000020u

/* --------------------------------------------------------------------------
 * Network
 * -------------------------------------------------------------------------- */

#define BPDC_REG_MAC_LO    0x0040u
#define BPDC_REG_MAC_HI    0x0044u
#define BPDC_REG_IP4       0x0048u
#define BPDC_REG_UDP_PORT  0x004Cu
#define BPDC_REG_IP6(i)    (0x0050u + 4u * (i))

#define BPDC_MAC_HI_ADDR_SHIFT    0u
#define BPDC_MAC_HI_ADDR_MASK     0x0000FFFFu
#define BPDC_UDP_PORT_PORT_SHIFT  0u
#define BPDC_UDP_PORT_PORT_MASK   0x0000FFFFu

/* --------------------------------------------------------------------------
 * Slot shaping, written only while CTRL.ALIGN_EN is 0
 * -------------------------------------------------------------------------- */

#define BPDC_REG_SLOT_RATE    0x0080u
#define BPDC_REG_SLOT_BASE    0x0084u
#define BPDC_REG_SLOT_RECIP   0x0088u
#define BPDC_REG_SLOT_PERIOD  0x008Cu
#define BPDC_REG_SLOT_FRAC    0x0090u
#define BPDC_REG_DEADLINE     0x0094u
#define BPDC_REG_HORIZON      0x0098u
#define BPDC_REG_FUTURE       0x009Cu
#define BPDC_REG_OFFNOM_TOL   0x00A0u
#define BPDC_REG_SLOT_SPAN    0x00A4u

#define BPDC_SLOT_RATE_RATE_SHIFT  0u
#define BPDC_SLOT_RATE_RATE_MASK   0x000000FFu
#define BPDC_SLOT_SPAN_SPAN_SHIFT  0u
#define BPDC_SLOT_SPAN_SPAN_MASK   0x0000003Fu
#define BPDC_TIME_NS_MASK          0x3FFFFFFFu

/* --------------------------------------------------------------------------
 * Timers and output
 * -------------------------------------------------------------------------- */

#define BPDC_REG_TICK_DIV       0x00C0u
#define BPDC_REG_ACK_DELAY      0x00C4u
#define BPDC_REG_NAK_DELAY      0x00C8u
#define BPDC_REG_NAK_BACKOFF    0x00CCu
#define BPDC_REG_GIVEUP         0x00D0u
#define BPDC_REG_ARRIVAL_ALLOW  0x00D4u
#define BPDC_REG_RETX_TIMEOUT   0x00D8u
#define BPDC_REG_SEND_WINDOW    0x00DCu
#define BPDC_REG_MTU            0x00E0u
#define BPDC_REG_LEAD_RECORDS   0x00E4u

#define BPDC_TICK_DIV_DIV_SHIFT          0u
#define BPDC_TICK_DIV_DIV_MASK           0x0000FFFFu
#define BPDC_TIMER_DELAY_MASK            0x00FFFFFFu
#define BPDC_GIVEUP_COUNT_SHIFT          0u
#define BPDC_GIVEUP_COUNT_MASK           0x000000FFu
#define BPDC_SEND_WINDOW_WINDOW_SHIFT    0u
#define BPDC_SEND_WINDOW_WINDOW_MASK     0x0000FFFFu
#define BPDC_MTU_BYTES_SHIFT             0u
#define BPDC_MTU_BYTES_MASK              0x00003FFFu
#define BPDC_LEAD_RECORDS_RECORDS_SHIFT  0u
#define BPDC_LEAD_RECORDS_RECORDS_MASK   0x0000007Fu

/* --------------------------------------------------------------------------
 * Destinations, d = 0 primary and 1 backup
 * -------------------------------------------------------------------------- */

#define BPDC_NUM_DEST              2u
#define BPDC_REG_DEST_BASE(d)      (0x0100u + 0x40u * (d))
#define BPDC_REG_DEST_CTRL(d)      (BPDC_REG_DEST_BASE(d) + 0x00u)
#define BPDC_REG_DEST_MAC_LO(d)    (BPDC_REG_DEST_BASE(d) + 0x04u)
#define BPDC_REG_DEST_MAC_HI(d)    (BPDC_REG_DEST_BASE(d) + 0x08u)
#define BPDC_REG_DEST_IP4(d)       (BPDC_REG_DEST_BASE(d) + 0x0Cu)
#define BPDC_REG_DEST_IP6(d, i)    (BPDC_REG_DEST_BASE(d) + 0x10u + 4u * (i))
#define BPDC_REG_DEST_PORTS(d)     (BPDC_REG_DEST_BASE(d) + 0x20u)
#define BPDC_REG_DEST_STREAMS(d)   (BPDC_REG_DEST_BASE(d) + 0x24u)
#define BPDC_REG_DEST_TX_COUNT(d)  (BPDC_REG_DEST_BASE(d) + 0x28u)

#define BPDC_DEST_CTRL_ENABLE_SHIFT      0u
#define BPDC_DEST_CTRL_ENABLE_MASK       0x00000001u
#define BPDC_DEST_CTRL_IPV6_SHIFT        1u
#define BPDC_DEST_CTRL_IPV6_MASK         0x00000002u
#define BPDC_DEST_CTRL_RT_EN_SHIFT       2u
#define BPDC_DEST_CTRL_RT_EN_MASK        0x00000004u
#define BPDC_DEST_CTRL_SETTLED_EN_SHIFT  3u
#define BPDC_DEST_CTRL_SETTLED_EN_MASK   0x00000008u
#define BPDC_DEST_CTRL_KEY_PHASE_SHIFT   4u
#define BPDC_DEST_CTRL_KEY_PHASE_MASK    0x00000010u
#define BPDC_DEST_MAC_HI_ADDR_SHIFT      0u
#define BPDC_DEST_MAC_HI_ADDR_MASK       0x0000FFFFu
#define BPDC_DEST_PORTS_PEER_SHIFT       16u
#define BPDC_DEST_PORTS_PEER_MASK        0xFFFF0000u
#define BPDC_DEST_PORTS_SOURCE_SHIFT     0u
#define BPDC_DEST_PORTS_SOURCE_MASK      0x0000FFFFu
#define BPDC_DEST_STREAMS_SETTLED_SHIFT  16u
#define BPDC_DEST_STREAMS_SETTLED_MASK   0xFFFF0000u
#define BPDC_DEST_STREAMS_RT_SHIFT       0u
#define BPDC_DEST_STREAMS_RT_MASK        0x0000FFFFu

/* --------------------------------------------------------------------------
 * Time
 * -------------------------------------------------------------------------- */

#define BPDC_REG_PHC_CMD         0x0200u
#define BPDC_REG_PHC_SEC_HI      0x0204u
#define BPDC_REG_PHC_SEC_LO      0x0208u
#define BPDC_REG_PHC_NS          0x020Cu
#define BPDC_REG_PHC_FRAC        0x0210u
#define BPDC_REG_PHC_INC_NS      0x0214u
#define BPDC_REG_PHC_INC_FRAC    0x0218u
#define BPDC_REG_PPS_CTRL        0x0220u
#define BPDC_REG_PPS_CAP_SEC_HI  0x0224u
#define BPDC_REG_PPS_CAP_SEC_LO  0x0228u
#define BPDC_REG_PPS_CAP_NS      0x022Cu
#define BPDC_REG_ETS_STATUS      0x0230u
#define BPDC_REG_ETS_INFO        0x0234u
#define BPDC_REG_ETS_SEC_HI      0x0238u
#define BPDC_REG_ETS_SEC_LO      0x023Cu
#define BPDC_REG_ETS_NS          0x0240u
#define BPDC_REG_ETS_POP         0x0244u

#define BPDC_PHC_CMD_SNAPSHOT_SHIFT   0u
#define BPDC_PHC_CMD_SNAPSHOT_MASK    0x00000001u
#define BPDC_PHC_CMD_SET_SHIFT        1u
#define BPDC_PHC_CMD_SET_MASK         0x00000002u
#define BPDC_PHC_CMD_ADD_SHIFT        2u
#define BPDC_PHC_CMD_ADD_MASK         0x00000004u
#define BPDC_PHC_CMD_NEGATIVE_SHIFT   3u
#define BPDC_PHC_CMD_NEGATIVE_MASK    0x00000008u
#define BPDC_SEC_HI_MASK              0x0000FFFFu
#define BPDC_PHC_INC_NS_NS_SHIFT      0u
#define BPDC_PHC_INC_NS_NS_MASK       0x000000FFu
#define BPDC_PPS_CTRL_OUT_EN_SHIFT    0u
#define BPDC_PPS_CTRL_OUT_EN_MASK     0x00000001u
#define BPDC_PPS_CTRL_CAP_EN_SHIFT    1u
#define BPDC_PPS_CTRL_CAP_EN_MASK     0x00000002u
#define BPDC_ETS_STATUS_VALID_SHIFT   0u
#define BPDC_ETS_STATUS_VALID_MASK    0x00000001u
#define BPDC_ETS_INFO_MSG_TYPE_SHIFT  16u
#define BPDC_ETS_INFO_MSG_TYPE_MASK   0x000F0000u
#define BPDC_ETS_INFO_SEQ_ID_SHIFT    0u
#define BPDC_ETS_INFO_SEQ_ID_MASK     0x0000FFFFu

/* --------------------------------------------------------------------------
 * Streams and keys
 * -------------------------------------------------------------------------- */

#define BPDC_REG_STREAM_SEL    0x0300u
#define BPDC_REG_STREAM_CTRL   0x0304u
#define BPDC_REG_STREAMS_ON    0x0308u
#define BPDC_REG_KEY_STAGE(i)  (0x0400u + 4u * (i))
#define BPDC_REG_KEY_CMD       0x0420u
#define BPDC_REG_KEY_STATUS    0x0424u

#define BPDC_STREAM_SEL_STREAM_SHIFT    0u
#define BPDC_STREAM_SEL_STREAM_MASK     0x000001FFu
#define BPDC_STREAM_CTRL_ENABLE_SHIFT   0u
#define BPDC_STREAM_CTRL_ENABLE_MASK    0x00000001u
#define BPDC_STREAM_CTRL_DRAINED_SHIFT  1u
#define BPDC_STREAM_CTRL_DRAINED_MASK   0x00000002u
#define BPDC_STREAM_CTRL_TX_PHASE_SHIFT 2u
#define BPDC_STREAM_CTRL_TX_PHASE_MASK  0x00000004u
#define BPDC_STREAMS_ON_COUNT_SHIFT     0u
#define BPDC_STREAMS_ON_COUNT_MASK      0x000003FFu
#define BPDC_KEY_CMD_SLOT_SHIFT         0u
#define BPDC_KEY_CMD_SLOT_MASK          0x000003FFu
#define BPDC_KEY_CMD_PHASE_SHIFT        16u
#define BPDC_KEY_CMD_PHASE_MASK         0x00010000u
#define BPDC_KEY_CMD_COMMIT_SHIFT       31u
#define BPDC_KEY_CMD_COMMIT_MASK        0x80000000u
#define BPDC_KEY_STATUS_BUSY_SHIFT      0u
#define BPDC_KEY_STATUS_BUSY_MASK       0x00000001u

/* --------------------------------------------------------------------------
 * Event counters
 * -------------------------------------------------------------------------- */

#define BPDC_NUM_CNT     64u
#define BPDC_REG_CNT(i)  (0x0800u + 4u * (i))

#define BPDC_CNT_RX_FRAMES         0u
#define BPDC_CNT_RX_FIFO_DROP      1u
#define BPDC_CNT_RX_MAC_ERROR      2u
#define BPDC_CNT_RX_IP4_CSUM       3u
#define BPDC_CNT_RX_UDP_CSUM       4u
#define BPDC_CNT_RX_MALFORMED      5u
#define BPDC_CNT_RX_OTHER          6u
#define BPDC_CNT_RX_HOST           7u
#define BPDC_CNT_RX_PTP            8u
#define BPDC_CNT_RX_HOST_DROP      9u
#define BPDC_CNT_CR_DATA           10u
#define BPDC_CNT_CR_CONTROL        11u
#define BPDC_CNT_CR_CLEAR_REFUSED  12u
#define BPDC_CNT_CR_AUTH_FAIL      13u
#define BPDC_CNT_CR_NO_KEY         14u
#define BPDC_CNT_CR_HOLD_FULL      15u
#define BPDC_CNT_CR_BAD_FRAME      16u
#define BPDC_CNT_RXT_ACCEPT        17u
#define BPDC_CNT_RXT_STALE         18u
#define BPDC_CNT_RXT_DUPLICATE     19u
#define BPDC_CNT_RXT_TOO_OLD       20u
#define BPDC_CNT_RXT_CTL_REPLAY    21u
#define BPDC_CNT_RXT_NO_RECORDS    22u
#define BPDC_CNT_RXT_DISABLED      23u
#define BPDC_CNT_RS_CORRECTED      24u
#define BPDC_CNT_RS_POISON         25u
#define BPDC_CNT_AL_RECORDS        26u
#define BPDC_CNT_AL_DUPLICATE      27u
#define BPDC_CNT_AL_FUTURE         28u
#define BPDC_CNT_AL_PAST           29u
#define BPDC_CNT_AL_LATE           30u
#define BPDC_CNT_AL_OFFNOM         31u
#define BPDC_CNT_AL_DRAIN_DROP     32u
#define BPDC_CNT_AL_RT_CLOSE       33u
#define BPDC_CNT_AL_ST_CLOSE       34u
#define BPDC_CNT_SB_HELD           35u
#define BPDC_CNT_SB_EXTRAP         36u
#define BPDC_CNT_SB_INTERP         37u
#define BPDC_CNT_SB_NODATA         38u
#define BPDC_CNT_OB_SEGMENTS       39u
#define BPDC_CNT_OB_RT_DROP        40u
#define BPDC_CNT_TX_FRAMES         41u
#define BPDC_CNT_TX_RT             42u
#define BPDC_CNT_TX_SETTLED        43u
#define BPDC_CNT_TX_CONTROL        44u
#define BPDC_CNT_TX_RETX           45u
#define BPDC_CNT_TX_PTP            46u
#define BPDC_CNT_TX_HOST           47u
#define BPDC_CNT_TX_ABORT          48u
#define BPDC_CNT_TT_LIMIT_STOP     49u
#define BPDC_CNT_TT_ABANDON        50u
#define BPDC_CNT_TX_RESET_DROP     51u
#define BPDC_CNT_TT_CTL_REPLAY     52u
#define BPDC_CNT_CR_TX_NO_KEY      53u
#define BPDC_CNT_RX_RESET_DROP     55u
#define BPDC_CNT_SB_CORRECTED      56u
#define BPDC_CNT_SB_POISON         57u
#define BPDC_CNT_TT_GIVEUP         58u
#define BPDC_CNT_TT_CTL_NO_DEST    59u
#define BPDC_CNT_TT_BUF_FULL       60u
#define BPDC_CNT_TT_CTL_DROP       61u
#define BPDC_CNT_TT_READ_CUT       62u

/* --------------------------------------------------------------------------
 * Interrupts
 * -------------------------------------------------------------------------- */

#define BPDC_IRQ_HOST_RX      (1u << 0)
#define BPDC_IRQ_EGRESS_TS    (1u << 1)
#define BPDC_IRQ_PPS          (1u << 2)
#define BPDC_IRQ_EPOCH_LIMIT  (1u << 3)
#define BPDC_IRQ_POISON       (1u << 4)
#define BPDC_IRQ_RT_DROP      (1u << 5)
#define BPDC_IRQ_MAC_RESET    (1u << 6) /* never set in this release */
#define BPDC_IRQ_HOST_TX      (1u << 7) /* never set in this release */

/* --------------------------------------------------------------------------
 * Host queues
 * -------------------------------------------------------------------------- */

#define BPDC_REG_HRX_STATUS  0x0C00u
#define BPDC_REG_HRX_DATA    0x0C04u
#define BPDC_REG_HRX_SEC_HI  0x0C08u
#define BPDC_REG_HRX_SEC_LO  0x0C0Cu
#define BPDC_REG_HRX_NS      0x0C10u
#define BPDC_REG_HRX_POP     0x0C14u
#define BPDC_REG_HTX_DATA    0x0C20u
#define BPDC_REG_HTX_SEND    0x0C24u
#define BPDC_REG_HTX_STATUS  0x0C28u

#define BPDC_HRX_STATUS_AVAIL_SHIFT   0u
#define BPDC_HRX_STATUS_AVAIL_MASK    0x00000001u
#define BPDC_HRX_STATUS_LENGTH_SHIFT  16u
#define BPDC_HRX_STATUS_LENGTH_MASK   0x3FFF0000u
#define BPDC_HRX_STATUS_PTP_SHIFT     31u
#define BPDC_HRX_STATUS_PTP_MASK      0x80000000u
#define BPDC_HTX_SEND_LENGTH_SHIFT    0u
#define BPDC_HTX_SEND_LENGTH_MASK     0x00003FFFu
#define BPDC_HTX_SEND_PTP_SHIFT       16u
#define BPDC_HTX_SEND_PTP_MASK        0x00010000u
#define BPDC_HTX_STATUS_FREE_SHIFT    0u
#define BPDC_HTX_STATUS_FREE_MASK     0x00007FFFu
#define BPDC_HOST_QUEUE_BYTES         16384u
#define BPDC_HTX_MIN_LENGTH           14u
#define BPDC_HTX_MAX_FRAMES           16u
#define BPDC_HRX_MAX_FRAMES           32u

#endif
