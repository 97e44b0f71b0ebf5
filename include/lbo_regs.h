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
#define LBO_BUILD2           0x02Cu
#define LBO_IRQ_STATUS       0x030u
#define LBO_IRQ_ENABLE       0x034u
#define LBO_ERR_STATUS       0x040u
#define LBO_ERR_HEAD         0x044u
#define LBO_ERR_TIME_LO      0x048u
#define LBO_ERR_TIME_HI      0x04Cu
#define LBO_ERR_POP          0x050u
#define LBO_ACCEPTED         0x080u
#define LBO_REJECTED(reason) (0x084u + 4u * ((reason) - 1u)) /* reasons 1 to 7 */
#define LBO_RELEASED(status) (0x0A0u + 4u * (status))
#define LBO_OVERFLOW         0x0C0u
#define LBO_HE_ERROR         0x0C4u
#define LBO_HE_FALLBACK      0x0C8u
#define LBO_TIME_STEP        0x0CCu
#define LBO_FLUSHED          0x0D0u
#define LBO_MEM_CE           0x0D4u
#define LBO_MEM_UE           0x0D8u
#define LBO_REJECTED14       0x0DCu
#define LBO_MEM_CE_INFO      0x0E0u
#define LBO_MEM_CE_ADDR      0x0E4u
#define LBO_MEM_UE_INFO      0x0E8u
#define LBO_MEM_UE_ADDR      0x0ECu
#define LBO_MEM_INJECT       0x0F0u
#define LBO_VERSION          0x0FCu

/* RESET AND LIMIT VALUES */
#define LBO_ID_VALUE         0x4C424F44u
#define LBO_VERSION_VALUE    0x00020000u
#define LBO_DELAY_RESET      3072u
#define LBO_DELAY_MAX        65535u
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

/* BUILD2 */
#define LBO_BUILD2_N_OSD_MASK      0x0000FFFFu
#define LBO_BUILD2_N_OSD_SHIFT     0
#define LBO_BUILD2_L_MAX_MASK      0xFFFF0000u
#define LBO_BUILD2_L_MAX_SHIFT     16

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
#define LBO_IRQ_MEM_CE             0x00000100u
#define LBO_IRQ_MEM_UE             0x00000200u
#define LBO_IRQ_ALL                0x000003FFu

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

/* MEM_CE_INFO AND MEM_UE_INFO (BIT IN MEM_CE_INFO ONLY) */
#define LBO_MEM_INFO_VALID         0x00000001u
#define LBO_MEM_INFO_RAM_MASK      0x00000006u
#define LBO_MEM_INFO_RAM_SHIFT     1
#define LBO_MEM_INFO_BANK          0x00000008u
#define LBO_MEM_INFO_CHUNK_MASK    0x000003F0u
#define LBO_MEM_INFO_CHUNK_SHIFT   4
#define LBO_MEM_INFO_BIT_MASK      0x0001FC00u
#define LBO_MEM_INFO_BIT_SHIFT     10

/* MEM_CE_ADDR AND MEM_UE_ADDR */
#define LBO_MEM_ADDR_WORD_MASK     0x00000FFFu
#define LBO_MEM_ADDR_WORD_SHIFT    0

/* MEM_INJECT */
#define LBO_MEM_INJECT_ARM         0x00000001u
#define LBO_MEM_INJECT_DONE        0x00000002u
#define LBO_MEM_INJECT_RAM_MASK    0x0000000Cu
#define LBO_MEM_INJECT_RAM_SHIFT   2
#define LBO_MEM_INJECT_BANK        0x00000010u
#define LBO_MEM_INJECT_CHUNK_MASK  0x000007E0u
#define LBO_MEM_INJECT_CHUNK_SHIFT 5
#define LBO_MEM_INJECT_BIT0_MASK   0x0003F800u
#define LBO_MEM_INJECT_BIT0_SHIFT  11
#define LBO_MEM_INJECT_BIT1_MASK   0x01FC0000u
#define LBO_MEM_INJECT_BIT1_SHIFT  18
#define LBO_MEM_INJECT_TWO         0x02000000u

/* TABLE PORT, BYTE OFFSETS WITHIN A BANK */
/* Builds of up to 512 columns (BUILD N_MAX) use the 64 KiB map, address bit 16
   selecting the bank. Larger builds use the 256 KiB map, address bit 18
   selecting the bank. PARAM2 to PARAM5 follow PARAM in both. */
#define LBO_TBL_PARAM2             0x0008u
#define LBO_TBL_PARAM3             0x0010u
#define LBO_TBL_PARAM4             0x0018u
#define LBO_TBL_PARAM5             0x0020u
#define LBO_TBL_LARGE_N_MIN        513u

#define LBO_TBL_BANK(bank)         ((unsigned)(bank) << 16)
#define LBO_TBL_PARAM              0x0000u
#define LBO_TBL_PRIOR              0x1000u
#define LBO_TBL_ADJ                0x2000u
#define LBO_TBL_SCHED              0x3000u
#define LBO_TBL_DENSE              0x4000u
#define LBO_TBL_ALPHA              0x8000u

#define LBO_TBL_LARGE_BANK(bank)   ((unsigned)(bank) << 18)
#define LBO_TBL_LARGE_PARAM        0x00000u
#define LBO_TBL_LARGE_ALPHA        0x00800u
#define LBO_TBL_LARGE_PRIOR        0x01000u
#define LBO_TBL_LARGE_ADJ          0x08000u
#define LBO_TBL_LARGE_SCHED        0x10000u
#define LBO_TBL_LARGE_DENSE        0x20000u

/* PARAM, 64-BIT TABLE WORD */
#define LBO_PARAM_N_MASK           0x0000000000001FFFull
#define LBO_PARAM_N_SHIFT          0
#define LBO_PARAM_M_MASK           0x0000000003FF0000ull
#define LBO_PARAM_M_SHIFT          16
#define LBO_PARAM_L_MASK           0x0000007F00000000ull
#define LBO_PARAM_L_SHIFT          32
#define LBO_PARAM_ALPHA_MASK       0x00001F0000000000ull
#define LBO_PARAM_ALPHA_SHIFT      40
#define LBO_PARAM_ITERS_MASK       0x003F000000000000ull
#define LBO_PARAM_ITERS_SHIFT      48
#define LBO_PARAM_LAMBDA_MASK      0x1F00000000000000ull
#define LBO_PARAM_LAMBDA_SHIFT     56

/* PARAM2, 64-BIT TABLE WORD */
#define LBO_PARAM2_ERASE           0x0000000000000001ull
#define LBO_PARAM2_ASCHED          0x0000000000000002ull
#define LBO_PARAM2_ERASE_LLR_MASK  0x000000000000FF00ull
#define LBO_PARAM2_ERASE_LLR_SHIFT 8

/* PARAM3, 64-BIT TABLE WORD */
#define LBO_PARAM3_SOFT            0x0000000000000001ull
#define LBO_PARAM3_OSD_E           0x0000000000000002ull
#define LBO_PARAM3_ORDER_MASK      0x0000000000000700ull
#define LBO_PARAM3_ORDER_SHIFT     8
#define LBO_PARAM3_ORDER_MAX       4u
#define LBO_PARAM3_CLUSTER         0x0000000000000004ull
#define LBO_PARAM3_LAYERS_MASK     0x0000000000007000ull
#define LBO_PARAM3_LAYERS_SHIFT    12
#define LBO_PARAM3_LAYERS_MAX      7u
#define LBO_PARAM3_WINDOW          0x0000000000000008ull

/* PARAM4, 64-BIT TABLE WORD, LAYER BOUNDARIES B1 TO B7, NON-DECREASING */
#define LBO_PARAM4_BOUNDS          7u
#define LBO_PARAM4_BOUND_MASK      0x1FFull
#define LBO_PARAM4_BOUND_SHIFT(g)  (9u * ((g) - 1u))

/* PARAM5, 64-BIT TABLE WORD, WINDOW FIELDS */
#define LBO_PARAM5_NC_MASK         0x0000000000001FFFull
#define LBO_PARAM5_NC_SHIFT        0
#define LBO_PARAM5_SH_MASK         0x0000000001FF0000ull
#define LBO_PARAM5_SH_SHIFT        16

/* ALPHA, FOUR 64-BIT TABLE WORDS, ONE BYTE PER ITERATION */
#define LBO_ALPHA_WORDS            4u
#define LBO_ALPHA_MAX              16u
#define LBO_ALPHA_SHIFT(k)         (8u * ((k) % 8u))
#define LBO_ALPHA_WORD(k)          ((k) / 8u)

/* RAM CODES */
#define LBO_RAM_SCHED              0u
#define LBO_RAM_DENSE              1u
#define LBO_RAM_ADJ                2u
#define LBO_RAM_CSTORE             3u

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
#define LBO_REASON_MEM_SCHED       10u
#define LBO_REASON_MEM_DENSE       11u
#define LBO_REASON_MEM_ADJ         12u
#define LBO_REASON_MEM_CSTORE      13u
#define LBO_REASON_CHAIN           14u

/* SYNDROME HEADER BEAT, TUSER */
#define LBO_SYN_USER_JOB_MASK      0x0FFFFu
#define LBO_SYN_USER_SOFT_FRAME    0x10000u
#define LBO_SYN_USER_MAP_FRAME     0x20000u
#define LBO_SYN_USER_START         0x40000u

/* CORRECTION HEADER BEAT, 64 BITS, LAYOUT OF RELEASE 1.3 */
#define LBO_COR_JOB_MASK           0x000000000000FFFFull
#define LBO_COR_JOB_SHIFT          0
#define LBO_COR_STATUS_MASK        0x0000000000070000ull
#define LBO_COR_STATUS_SHIFT       16
#define LBO_COR_BANK               0x0000000000080000ull
#define LBO_COR_MEM                0x0000000000100000ull
#define LBO_COR_ITER_MASK          0x0000000007E00000ull
#define LBO_COR_ITER_SHIFT         21
#define LBO_COR_RANK_MASK          0x0000000FF8000000ull
#define LBO_COR_RANK_SHIFT         27
#define LBO_COR_SCORED_MASK        0x0000FFF000000000ull
#define LBO_COR_SCORED_SHIFT       36
#define LBO_COR_TIME_MASK          0xFFFF000000000000ull
#define LBO_COR_TIME_SHIFT         48

/* CORRECTION STATUS CODES */
#define LBO_STATUS_BP_CONVERGED    0u
#define LBO_STATUS_SWEEP_COMPLETE  1u
#define LBO_STATUS_SWEEP_PARTIAL   2u
#define LBO_STATUS_OSD0            3u
#define LBO_STATUS_BP_HD           4u
#define LBO_STATUS_OSD_INCONSISTENT 5u

#endif
