/* Bonham-DLL register map. */
#ifndef BNH_REGS_H
#define BNH_REGS_H

#define BNH_ID                  0x000u
#define BNH_PARAMS              0x004u
#define BNH_CTRL                0x008u
#define BNH_STATUS              0x00Cu
#define BNH_BURST_MAX           0x010u
#define BNH_FRAG                0x014u
#define BNH_FEC                 0x018u
#define BNH_CLASSES             0x01Cu
#define BNH_DRR_QUANTUM(c)      (0x020u + 4u * (c))
#define BNH_TX_LIMIT(c)         (0x030u + 4u * (c))
#define BNH_RX_CAP(c)           (0x040u + 4u * (c))
#define BNH_LIFETIME_US         0x050u
#define BNH_US_PRESCALE         0x054u
#define BNH_PREAMBLE            0x058u
#define BNH_TURNAROUND          0x05Cu
#define BNH_TIMEOUT_INIT        0x060u
#define BNH_TIMEOUT_RESP        0x064u
#define BNH_TRIES               0x068u
#define BNH_RX_HOLD_MAX         0x06Cu
#define BNH_FLUSH_IDLE          0x070u
#define BNH_MAX_FRAME           0x074u
#define BNH_LA_FAIL_LIMIT       0x078u
#define BNH_LA_SHIFT            0x07Cu
#define BNH_LA_ROW_A(m)         (0x080u + 8u * (m))
#define BNH_LA_ROW_B(m)         (0x084u + 8u * (m))
#define BNH_IRQ_STATUS          0x0A0u
#define BNH_IRQ_ENABLE          0x0A4u
#define BNH_IRQ_TEST            0x0A8u
#define BNH_ACK_LAT_LAST        0x0ACu
#define BNH_ACK_LAT_WORST       0x0B0u
#define BNH_SCRATCH             0x0B4u
#define BNH_CNT_LO(i)           (0x100u + 8u * (i))
#define BNH_CNT_HI(i)           (0x104u + 8u * (i))

#define BNH_ID_VALUE            0x424E4831u
#define BNH_DRR_QUANTUM_MIN     256u

/* CTRL */
#define BNH_CTRL_LINK_EN        (1u << 0)
#define BNH_CTRL_ROLE_RESPONDER (1u << 1)

/* STATUS */
#define BNH_STATUS_LINK(v)      ((v) & 0x3u)
#define BNH_STATUS_EPOCH(v)     (((v) >> 8) & 0xFFu)
#define BNH_STATUS_TX_MODE(v)   (((v) >> 16) & 0x3u)
#define BNH_STATUS_RX_MODE(v)   (((v) >> 18) & 0x3u)
#define BNH_STATUS_REQ_MODE(v)  (((v) >> 20) & 0x3u)
#define BNH_STATUS_TX_FRAG(v)   (((v) >> 24) & 0xFu)
#define BNH_STATUS_HARQ(v)      (((v) >> 28) & 0x1u)
#define BNH_LINK_DOWN           0u
#define BNH_LINK_SETUP          1u
#define BNH_LINK_UP             2u

/* FEC */
#define BNH_FEC_ADAPTIVE        (1u << 0)
#define BNH_FEC_FIXED(m)        (((m) & 0x3u) << 2)
#define BNH_FEC_INITIAL(m)      (((m) & 0x3u) << 4)
#define BNH_FEC_HARQ            (1u << 6)
#define BNH_MODE_OFF            0u
#define BNH_MODE_RS249          1u
#define BNH_MODE_RS239          2u
#define BNH_MODE_RS223          3u

/* Counters */
#define BNH_CNT_GOODPUT_BYTES   0u
#define BNH_CNT_FRAG_SENT       1u
#define BNH_CNT_FRAG_RESENT     2u
#define BNH_CNT_FRAG_EXPIRED    3u
#define BNH_CNT_CW_CORRECTED    4u
#define BNH_CNT_CW_FAILED       5u
#define BNH_CNT_SYM_CORRECTED   6u
#define BNH_CNT_HDR_FAIL        7u
#define BNH_CNT_FHDR_FAIL       8u
#define BNH_CNT_CRC_FAIL        9u
#define BNH_CNT_DUP_DROP        10u
#define BNH_CNT_TIMEOUT         11u
#define BNH_CNT_LINK_DOWN       12u
#define BNH_CNT_ACK_FAIL        13u
#define BNH_CNT_EPOCH_DROP      14u
#define BNH_CNT_BURST_TX        15u
#define BNH_CNT_BURST_RX        16u
#define BNH_CNT_FRAG_RCVD       17u
#define BNH_CNT_SKIP_SENT       18u
#define BNH_CNT_SKIP_RCVD       19u
#define BNH_CNT_FRAME_BAD       20u
#define BNH_CNT_RX_NOSPACE      21u
#define BNH_CNT_UNSENT_EXPIRED  22u
#define BNH_CNT_FRAME_IN        23u
#define BNH_CNT_DROP(c)         (24u + (c))
#define BNH_CNT_ACK_ONLY_TX     28u
#define BNH_CNT_TRUNC_RX        29u
#define BNH_CNT_SETUP_TX        30u
#define BNH_CNT_RESTART         31u
#define BNH_CNT_LDN_DROP(c)     (32u + (c))
#define BNH_CNT_CW_KEPT         36u
#define BNH_CNT_CW_NOT_KEPT     37u
#define BNH_CNT_FRAG_HELD       38u
#define BNH_CNT_HELD_RECOVERED  39u
#define BNH_CNT_HELD_RELEASED   40u
#define BNH_CNT_IR_SENT         41u
#define BNH_CNT_IR_ACCEPTED     42u
#define BNH_CNT_IR_REJECTED     43u
#define BNH_CNT_CW_FAILED_AGAIN 44u
#define BNH_NUM_CNT             45u

/* Interrupt sources */
#define BNH_IRQ_LINK_UP         (1u << 0)
#define BNH_IRQ_LINK_DOWN       (1u << 1)
#define BNH_IRQ_TIMEOUT         (1u << 2)
#define BNH_IRQ_HDR_FAIL        (1u << 3)
#define BNH_IRQ_CRC_FAIL        (1u << 4)
#define BNH_IRQ_MODE_CHANGE     (1u << 5)
#define BNH_IRQ_EXPIRED         (1u << 6)
#define BNH_IRQ_ACK_FAIL        (1u << 7)
#define BNH_IRQ_RX_DROP         (1u << 8)

#endif
