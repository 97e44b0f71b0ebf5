#ifndef LBO_REGS_H
#define LBO_REGS_H

/* REGISTER OFFSETS */
#define LBO_ID               0x000u
#define LBO_BUILD            0x004u
#define LBO_CTRL             0x008u
#define LBO_DELAY            0x00Cu
#define LBO_BANK_STATUS      0x010u
#define LBO_BANK_CTRL        0x014u
#define LBO_SWITCH_LO        0x018u
#define LBO_SWITCH_HI        0x01Cu
#define LBO_SWITCH_ARM       0x020u
#define LBO_FLOOR_LO         0x024u
#define LBO_FLOOR_HI         0x028u
#define LBO_IRQ_STATUS       0x030u
#define LBO_IRQ_ENABLE       0x034u
#define LBO_ERR_STATUS       0x040u
#define LBO_ERR_HEAD         0x044u
#define LBO_ERR_TIME_LO      0x048u
#define LBO_ERR_TIME_HI      0x04Cu
#define LBO_ERR_POP          0x050u
#define LBO_ACCEPTED         0x080u
#define LBO_REJECTED(reason) (0x084u + 4u * ((reason) - 1u))
#define LBO_RELEASED(status) (0x0A0u + 4u * (status))
#define LBO_OVERFLOW         0x0C0u
#define LBO_HE_ERROR         0x0C4u
#define LBO_HE_FALLBACK      0x0C8u
#define LBO_TIME_STEP        0x0CCu
#define LBO_FLUSHED          0x0D0u
#define LBO_VERSION          0x0FCu

/* RESET AND LIMIT VALUES */
#define LBO_ID_VALUE         0x4C424F44u
#define LBO_VERSION_VALUE    0x00010000u
#define LBO_DELAY_RESET      3072u
#define LBO_DELAY_MAX        8191u
#define LBO_ERR_DEPTH        16u

/* VERSION */
#define LBO_VERSION_MAJOR_MASK     0xFFFF0000u
#define LBO_VERSION_MAJOR_SHIFT    16
#define LBO_VERSION_MINOR_MASK     0x0000FFFFu
#define LBO_VERSION_MINOR_SHIFT    0

/* BUILD */
#define LBO_BUILD_N_MAX_MASK       0x0000FFFFu
#define LBO_BUILD_N_MAX_SHIFT      0
#define LBO_BUILD_M_MAX_MASK       0xFFFF0000u
#define LBO_BUILD_M_MAX_SHIFT      16

/* CTRL */
#define LBO_CTRL_ENABLE            0x00000001u
#define LBO_CTRL_FLUSH             0x00000002u

/* DELAY */
#define LBO_DELAY_D_MASK           0x0000FFFFu
#define LBO_DELAY_D_SHIFT          0

/* BANK_STATUS */
#define LBO_BANK_STATUS_ACTIVE      0x00000001u
#define LBO_BANK_STATUS_VALID0      0x00000002u
#define LBO_BANK_STATUS_VALID1      0x00000004u
#define LBO_BANK_STATUS_PENDING     0x00000008u
#define LBO_BANK_STATUS_LOCK0       0x00000010u
#define LBO_BANK_STATUS_LOCK1       0x00000020u
#define LBO_BANK_STATUS_FLOOR_VALID 0x00000040u

/* BANK_CTRL */
#define LBO_BANK_CTRL_SET_VALID0   0x00000001u
#define LBO_BANK_CTRL_SET_VALID1   0x00000002u
#define LBO_BANK_CTRL_CLR_VALID0   0x00000004u
#define LBO_BANK_CTRL_CLR_VALID1   0x00000008u
#define LBO_BANK_CTRL_SELECT       0x00000010u
#define LBO_BANK_CTRL_SELECT_BANK  0x00000020u

/* SWITCH_ARM */
#define LBO_SWITCH_ARM_ARM         0x00000001u

/* IRQ_STATUS AND IRQ_ENABLE */
#define LBO_IRQ_REJECT             0x00000001u
#define LBO_IRQ_OVERFLOW           0x00000002u
#define LBO_IRQ_HE_ERROR           0x00000004u
#define LBO_IRQ_TIME_STEP          0x00000008u
#define LBO_IRQ_ERR_OVF            0x00000010u
#define LBO_IRQ_SW_DONE            0x00000020u
#define LBO_IRQ_SW_CANCEL          0x00000040u
#define LBO_IRQ_FLUSH              0x00000080u
#define LBO_IRQ_ALL                0x000000FFu

/* ERR_STATUS */
#define LBO_ERR_STATUS_COUNT_MASK  0x0000001Fu
#define LBO_ERR_STATUS_COUNT_SHIFT 0
#define LBO_ERR_STATUS_OVERFLOW    0x00000100u

/* ERR_HEAD */
#define LBO_ERR_HEAD_JOB_MASK      0x0000FFFFu
#define LBO_ERR_HEAD_JOB_SHIFT     0
#define LBO_ERR_HEAD_REASON_MASK   0x000F0000u
#define LBO_ERR_HEAD_REASON_SHIFT  16

/* ERR_POP */
#define LBO_ERR_POP_CLR_OVERFLOW   0x00000100u

/* ERROR RECORD REASONS */
#define LBO_REASON_DISABLED        1u
#define LBO_REASON_BANK_INVALID    2u
#define LBO_REASON_FRAMING         3u
#define LBO_REASON_FUTURE          4u
#define LBO_REASON_BUSY            5u
#define LBO_REASON_LATE            6u
#define LBO_REASON_COLLISION       7u
#define LBO_REASON_FLUSH_TIME      8u
#define LBO_REASON_FLUSH_SW        9u

/* CORRECTION STATUS CODES */
#define LBO_STATUS_BP_CONVERGED    0u
#define LBO_STATUS_OSD_CS_COMPLETE 1u
#define LBO_STATUS_OSD_CS_PARTIAL  2u
#define LBO_STATUS_OSD0            3u
#define LBO_STATUS_BP_HD           4u
#define LBO_STATUS_OSD_INCONSISTENT 5u

#endif
