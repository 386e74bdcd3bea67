#ifndef RDM_REGS_H
#define RDM_REGS_H

/* Global registers */
#define RDM_ID                      0x0000u
#define RDM_BUILD                   0x0004u
#define RDM_IRQ_STATUS              0x0008u
#define RDM_IRQ_ENABLE              0x000Cu
#define RDM_SAMPLE_COUNT            0x0010u
#define RDM_COMMAND                 0x0014u
#define RDM_RATE_USED               0x0018u
#define RDM_PAGES_USED              0x001Cu
#define RDM_DROP_COUNT              0x0020u
#define RDM_OVERRUN_COUNT           0x0024u
#define RDM_APPLY_BUSY_LO           0x0028u
#define RDM_APPLY_BUSY_HI           0x002Cu

#define RDM_ID_VALUE                0x52444D01u

#define RDM_BUILD_NUM_CH_SHIFT      0
#define RDM_BUILD_NUM_CH_MASK       0x000000FFu
#define RDM_BUILD_RATE_SHIFT        8
#define RDM_BUILD_RATE_MASK         0x0000FF00u
#define RDM_BUILD_PAGES_SHIFT       16
#define RDM_BUILD_PAGES_MASK        0xFFFF0000u

/* IRQ_STATUS and IRQ_ENABLE bits */
#define RDM_IRQ_APPLY_DONE          0x00000001u
#define RDM_IRQ_COMMIT_REFUSED      0x00000002u
#define RDM_IRQ_BURST_DROPPED       0x00000004u
#define RDM_IRQ_INPUT_OVERRUN       0x00000008u
#define RDM_IRQ_INTERNAL_OVERFLOW   0x00000010u
#define RDM_IRQ_ALL                 0x0000001Fu

/* COMMAND */
#define RDM_COMMAND_CH_SHIFT        0
#define RDM_COMMAND_CH_MASK         0x0000003Fu
#define RDM_COMMAND_COMMIT          0x00000100u
#define RDM_COMMAND_FLUSH           0x00000200u

#define RDM_RATE_USED_MASK          0x000000FFu
#define RDM_PAGES_USED_MASK         0x000003FFu

/* Coefficient RAM: tap t of bank b */
#define RDM_COEF_BASE               0x1000u
#define RDM_COEF_BANK_STRIDE        0x0400u
#define RDM_COEF_BANKS              8u
#define RDM_COEF_TAPS               256u
#define RDM_COEF_MASK               0x0003FFFFu
#define RDM_COEF(b, t)              (RDM_COEF_BASE + RDM_COEF_BANK_STRIDE * (b) + 4u * (t))

/* Per-channel registers: channel c at RDM_CH_BASE + RDM_CH_STRIDE * c */
#define RDM_CH_BASE                 0x4000u
#define RDM_CH_STRIDE               0x0080u
#define RDM_CH(c, offset)           (RDM_CH_BASE + RDM_CH_STRIDE * (c) + (offset))

#define RDM_SH_CTRL                 0x00u
#define RDM_SH_FREQ                 0x04u
#define RDM_SH_DET_THR              0x08u
#define RDM_SH_FADE_THR             0x0Cu
#define RDM_SH_TIMING               0x10u
#define RDM_SH_SHAPE                0x14u
#define RDM_SH_SYNC_CFG             0x18u
#define RDM_SH_POST_CFG             0x1Cu
#define RDM_SH_SYNC_LO              0x20u
#define RDM_SH_SYNC_HI              0x24u
#define RDM_SH_POST_LO              0x28u
#define RDM_SH_POST_HI              0x2Cu
#define RDM_CH_STATE                0x40u
#define RDM_CH_RESTART_STAMP        0x44u
#define RDM_CH_COMMIT_STAMP         0x48u
#define RDM_CH_PARK_STAMP           0x4Cu
#define RDM_CH_QUOTA                0x50u
#define RDM_CH_BURST_COUNT          0x54u
#define RDM_CH_FALSE_ALARMS         0x58u
#define RDM_CH_FADE_ONSETS          0x5Cu

/* SH_CTRL */
#define RDM_SH_CTRL_ENABLE          0x00000001u
#define RDM_SH_CTRL_RATE_SHIFT      1
#define RDM_SH_CTRL_RATE_MASK       0x00000006u
#define RDM_SH_CTRL_BANK_SHIFT      4
#define RDM_SH_CTRL_BANK_MASK       0x00000070u
#define RDM_RATE_2400               0u
#define RDM_RATE_4800               1u
#define RDM_RATE_9600               2u

/* SH_TIMING */
#define RDM_SH_TIMING_ACQ_STEP_SHIFT   0
#define RDM_SH_TIMING_ACQ_STEP_MASK    0x00000007u
#define RDM_SH_TIMING_N_TRACK_SHIFT    8
#define RDM_SH_TIMING_N_TRACK_MASK     0x0000FF00u
#define RDM_SH_TIMING_N_MAX_SHIFT      16
#define RDM_SH_TIMING_N_MAX_MASK       0x03FF0000u
#define RDM_SH_TIMING_FADE_STEP_SHIFT  26
#define RDM_SH_TIMING_FADE_STEP_MASK   0xFC000000u

/* SH_SHAPE */
#define RDM_SH_SHAPE_ROWS_SHIFT        0
#define RDM_SH_SHAPE_ROWS_MASK         0x0000001Fu
#define RDM_SH_SHAPE_COLS_SHIFT        8
#define RDM_SH_SHAPE_COLS_MASK         0x00001F00u
#define RDM_SH_SHAPE_MAX_BLOCKS_SHIFT  16
#define RDM_SH_SHAPE_MAX_BLOCKS_MASK   0x003F0000u

/* SH_SYNC_CFG */
#define RDM_SH_SYNC_CFG_LEN_SHIFT      0
#define RDM_SH_SYNC_CFG_LEN_MASK       0x0000003Fu
#define RDM_SH_SYNC_CFG_THR_SHIFT      8
#define RDM_SH_SYNC_CFG_THR_MASK       0x00001F00u

/* SH_POST_CFG */
#define RDM_SH_POST_CFG_LEN_SHIFT         0
#define RDM_SH_POST_CFG_LEN_MASK          0x0000003Fu
#define RDM_SH_POST_CFG_THR_SHIFT         8
#define RDM_SH_POST_CFG_THR_MASK          0x00001F00u
#define RDM_SH_POST_CFG_WIN_SHIFT         16
#define RDM_SH_POST_CFG_WIN_MASK          0x00070000u
#define RDM_SH_POST_CFG_FADE_LIMIT_SHIFT  20
#define RDM_SH_POST_CFG_FADE_LIMIT_MASK   0xFFF00000u

/* STATE */
#define RDM_CH_STATE_APPLY_SHIFT    0
#define RDM_CH_STATE_APPLY_MASK     0x00000003u
#define RDM_CH_STATE_ENABLE         0x00000010u
#define RDM_CH_STATE_RATE_SHIFT     5
#define RDM_CH_STATE_RATE_MASK      0x00000060u
#define RDM_CH_STATE_BANK_SHIFT     8
#define RDM_CH_STATE_BANK_MASK      0x00000700u
#define RDM_APPLY_IDLE              0u
#define RDM_APPLY_WAIT_IDLE         1u
#define RDM_APPLY_WAIT_INJECT       2u
#define RDM_APPLY_IN_FLIGHT         3u

/* QUOTA */
#define RDM_CH_QUOTA_ACTIVE_SHIFT   0
#define RDM_CH_QUOTA_ACTIVE_MASK    0x000003FFu
#define RDM_CH_QUOTA_HELD_SHIFT     16
#define RDM_CH_QUOTA_HELD_MASK      0x03FF0000u

#define RDM_CH_PARK_STAMP_MASK      0x0000FFFFu

/* Reset values of the readable registers (BUILD depends on the build) */
#define RDM_IRQ_STATUS_RESET        0x00000000u
#define RDM_IRQ_ENABLE_RESET        0x00000000u
#define RDM_SAMPLE_COUNT_RESET      0x00000000u
#define RDM_RATE_USED_RESET         0x00000000u
#define RDM_PAGES_USED_RESET        0x00000000u
#define RDM_DROP_COUNT_RESET        0x00000000u
#define RDM_OVERRUN_COUNT_RESET     0x00000000u
#define RDM_APPLY_BUSY_LO_RESET     0x00000000u
#define RDM_APPLY_BUSY_HI_RESET     0x00000000u
#define RDM_CH_STATE_RESET          0x00000000u
#define RDM_CH_RESTART_STAMP_RESET  0x00000000u
#define RDM_CH_COMMIT_STAMP_RESET   0x00000000u
#define RDM_CH_PARK_STAMP_RESET     0x00000000u
#define RDM_CH_QUOTA_RESET          0x00000000u
#define RDM_CH_BURST_COUNT_RESET    0x00000000u
#define RDM_CH_FALSE_ALARMS_RESET   0x00000000u
#define RDM_CH_FADE_ONSETS_RESET    0x00000000u

/* Output stream */
#define RDM_TUSER_CH_MASK           0x003Fu
#define RDM_TUSER_START             0x0040u
#define RDM_TUSER_END               0x0080u
#define RDM_TUSER_TRUNCATED         0x0100u
#define RDM_TUSER_FADE              0x0200u
#define RDM_TUSER_QUALITY_SHIFT     10
#define RDM_TUSER_QUALITY_MASK      0x1C00u

#define RDM_STATUS_BITS_MASK        0x0000FFFFu
#define RDM_STATUS_CH_SHIFT         16
#define RDM_STATUS_CH_MASK          0x003F0000u
#define RDM_STATUS_CAUSE_SHIFT      22
#define RDM_STATUS_CAUSE_MASK       0x00C00000u
#define RDM_STATUS_DROPPED          0x01000000u
#define RDM_CAUSE_NORMAL            0u
#define RDM_CAUSE_NO_POSTAMBLE      1u
#define RDM_CAUSE_LOST              2u
#define RDM_CAUSE_TRUNCATED         3u

#endif
