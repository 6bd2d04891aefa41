#ifndef SDL_LNK_REGS_H
#define SDL_LNK_REGS_H

/* Byte offsets from the base of the Sadalsuud-LNK register block. Every register is
 * 32 bits wide and word aligned. */

/* GLOBAL */
#define SDL_LNK_CONFIG                 0x000u
#define SDL_LNK_IRQ_STATUS             0x004u
#define SDL_LNK_IRQ_ENABLE             0x008u
#define SDL_LNK_LINK_STATUS            0x00Cu
#define SDL_LNK_BUCKET                 0x010u
#define SDL_LNK_INIT_TIMEOUT           0x014u
#define SDL_LNK_SLOT_CTRL              0x018u
#define SDL_LNK_SLOT_PERIOD            0x01Cu
#define SDL_LNK_SLOT_STATUS            0x020u

/* PER LANE, l = 0 to lanes - 1 */
#define SDL_LNK_LANE_CTRL(l)           (0x100u + 0x20u * (l))
#define SDL_LNK_LANE_STATUS(l)         (0x104u + 0x20u * (l))
#define SDL_LNK_LANE_CODE_ERR(l)       (0x108u + 0x20u * (l))
#define SDL_LNK_LANE_DISP_ERR(l)       (0x10Cu + 0x20u * (l))
#define SDL_LNK_LANE_BUCKET_OVF(l)     (0x110u + 0x20u * (l))
#define SDL_LNK_LANE_LOS(l)            (0x114u + 0x20u * (l))

/* LINK COUNTERS */
#define SDL_LNK_CRC_ERR                0x200u
#define SDL_LNK_SEQ_ERR                0x204u
#define SDL_LNK_FRAME_ERR              0x208u
#define SDL_LNK_CODE_ERR               0x20Cu
#define SDL_LNK_STRIPE_ERR             0x210u
#define SDL_LNK_ALIGN_ERR              0x214u
#define SDL_LNK_NACK_TX                0x218u
#define SDL_LNK_NACK_RX                0x21Cu
#define SDL_LNK_RETRY_TX               0x220u
#define SDL_LNK_RETRY_RX               0x224u
#define SDL_LNK_FRAMES_RESENT          0x228u
#define SDL_LNK_FULL_TX                0x22Cu
#define SDL_LNK_FULL_RX                0x230u
#define SDL_LNK_PEER_RESET             0x234u
#define SDL_LNK_FRAMES_LOST            0x238u
#define SDL_LNK_BC_LOST                0x23Cu
#define SDL_LNK_FRAMES_OK              0x240u
#define SDL_LNK_CREDIT_VIOL(v)         (0x280u + 0x04u * (v))

/* PER VC, v = 0 to VCs - 1 */
#define SDL_LNK_QOS_CTRL(v)            (0x300u + 0x10u * (v))
#define SDL_LNK_BW_LIMIT(v)            (0x304u + 0x10u * (v))
#define SDL_LNK_UNDER_TIME(v)          (0x308u + 0x10u * (v))
#define SDL_LNK_VC_CREDIT(v)           (0x30Cu + 0x10u * (v))

/* SLOT TABLE, s = 0 to 63 */
#define SDL_LNK_SLOT_MASK(s)           (0x400u + 0x04u * (s))
#define SDL_LNK_SLOTS                  64u

/* CONFIG */
#define SDL_LNK_CONFIG_LANES_SHIFT     0u
#define SDL_LNK_CONFIG_LANES_MASK      0x0000000Fu
#define SDL_LNK_CONFIG_DP_WORDS_SHIFT  4u
#define SDL_LNK_CONFIG_DP_WORDS_MASK   0x000000F0u
#define SDL_LNK_CONFIG_VCS_SHIFT       8u
#define SDL_LNK_CONFIG_VCS_MASK        0x00000F00u

/* IRQ_STATUS and IRQ_ENABLE */
#define SDL_LNK_IRQ_LINK_UP            0x00000001u
#define SDL_LNK_IRQ_LINK_DOWN          0x00000002u
#define SDL_LNK_IRQ_PEER_RESET         0x00000004u
#define SDL_LNK_IRQ_RETRY              0x00000008u
#define SDL_LNK_IRQ_LANE_FAULT         0x00000010u
#define SDL_LNK_IRQ_CREDIT_VIOLATION   0x00000020u
#define SDL_LNK_IRQ_FRAMES_LOST        0x00000040u
#define SDL_LNK_IRQ_OVERUSE_SHIFT      16u
#define SDL_LNK_IRQ_OVERUSE_MASK       0x00FF0000u
#define SDL_LNK_IRQ_OVERUSE(v)         (0x00010000u << (v))
#define SDL_LNK_IRQ_UNDERUSE_SHIFT     24u
#define SDL_LNK_IRQ_UNDERUSE_MASK      0xFF000000u
#define SDL_LNK_IRQ_UNDERUSE(v)        (0x01000000u << (v))

/* LINK_STATUS */
#define SDL_LNK_LINK_STATUS_LINK_UP        0x00000001u
#define SDL_LNK_LINK_STATUS_DLL_FRESH      0x00000002u
#define SDL_LNK_LINK_STATUS_TX_MASK_SHIFT  8u
#define SDL_LNK_LINK_STATUS_TX_MASK_MASK   0x00000F00u
#define SDL_LNK_LINK_STATUS_RX_MASK_SHIFT  12u
#define SDL_LNK_LINK_STATUS_RX_MASK_MASK   0x0000F000u

/* BUCKET */
#define SDL_LNK_BUCKET_INC_SHIFT       0u
#define SDL_LNK_BUCKET_INC_MASK        0x0000000Fu
#define SDL_LNK_BUCKET_LIMIT_SHIFT     8u
#define SDL_LNK_BUCKET_LIMIT_MASK      0x0000FF00u
#define SDL_LNK_BUCKET_LEAK_SHIFT      16u
#define SDL_LNK_BUCKET_LEAK_MASK       0x0FFF0000u

/* INIT_TIMEOUT */
#define SDL_LNK_INIT_TIMEOUT_CYCLES_SHIFT  0u
#define SDL_LNK_INIT_TIMEOUT_CYCLES_MASK   0x0000FFFFu

/* SLOT_CTRL, SLOT_PERIOD and SLOT_STATUS */
#define SDL_LNK_SLOT_CTRL_EXTERNAL         0x00000001u
#define SDL_LNK_SLOT_PERIOD_CYCLES_SHIFT   0u
#define SDL_LNK_SLOT_PERIOD_CYCLES_MASK    0x000FFFFFu
#define SDL_LNK_SLOT_STATUS_SLOT_SHIFT     0u
#define SDL_LNK_SLOT_STATUS_SLOT_MASK      0x0000003Fu

/* LANE_CTRL */
#define SDL_LNK_LANE_CTRL_LANE_START       0x00000001u
#define SDL_LNK_LANE_CTRL_AUTO_START       0x00000002u

/* LANE_STATUS */
#define SDL_LNK_LANE_STATUS_STATE_SHIFT    0u
#define SDL_LNK_LANE_STATUS_STATE_MASK     0x0000000Fu
#define SDL_LNK_LANE_STATUS_RX_INVERTED    0x00000010u
#define SDL_LNK_LANE_STATUS_FAR_ACTIVE     0x00000020u
#define SDL_LNK_LANE_STATUS_FAR_DLL_FRESH  0x00000040u
#define SDL_LNK_LANE_STATUS_BUCKET_SHIFT   8u
#define SDL_LNK_LANE_STATUS_BUCKET_MASK    0x0000FF00u

/* LANE_STATUS.STATE values */
#define SDL_LNK_LANE_COLD_RESET            0u
#define SDL_LNK_LANE_CLEAR_LINE            1u
#define SDL_LNK_LANE_DISABLED              2u
#define SDL_LNK_LANE_WAIT                  3u
#define SDL_LNK_LANE_STARTED               4u
#define SDL_LNK_LANE_INVERT_RX_POLARITY    5u
#define SDL_LNK_LANE_CONNECTING            6u
#define SDL_LNK_LANE_CONNECTED             7u
#define SDL_LNK_LANE_ACTIVE                8u
#define SDL_LNK_LANE_PREPARE_STANDBY       9u
#define SDL_LNK_LANE_LOSS_OF_SIGNAL        10u

/* QOS_CTRL */
#define SDL_LNK_QOS_CTRL_PRIORITY_SHIFT     0u
#define SDL_LNK_QOS_CTRL_PRIORITY_MASK      0x00000007u
#define SDL_LNK_QOS_CTRL_RESERVATION_SHIFT  8u
#define SDL_LNK_QOS_CTRL_RESERVATION_MASK   0x0000FF00u

/* BW_LIMIT, two's complement halves */
#define SDL_LNK_BW_LIMIT_MAX_SHIFT         0u
#define SDL_LNK_BW_LIMIT_MAX_MASK          0x0000FFFFu
#define SDL_LNK_BW_LIMIT_MIN_SHIFT         16u
#define SDL_LNK_BW_LIMIT_MIN_MASK          0xFFFF0000u

/* UNDER_TIME */
#define SDL_LNK_UNDER_TIME_CYCLES_SHIFT    0u
#define SDL_LNK_UNDER_TIME_CYCLES_MASK     0x0000FFFFu

/* VC_CREDIT */
#define SDL_LNK_VC_CREDIT_WORDS_SHIFT      0u
#define SDL_LNK_VC_CREDIT_WORDS_MASK       0x00000FFFu

/* SLOT_MASK, bit v allows VC v */
#define SDL_LNK_SLOT_MASK_VCS_MASK         0x000000FFu

/* Counters are 32 bits, saturate at all ones and are cleared by a write of any value. */
#define SDL_LNK_COUNTER_MAX                0xFFFFFFFFu

#endif /* SDL_LNK_REGS_H */
