#ifndef RDM_RA_REGS_H
#define RDM_RA_REGS_H

/* Global registers */
#define RA_ID                       0x0000u
#define RA_BUILD                    0x0004u
#define RA_IRQ_STATUS               0x0008u
#define RA_IRQ_ENABLE               0x000Cu
#define RA_SAMPLE_COUNT             0x0010u
#define RA_COMMAND                  0x0014u
#define RA_PAGES_USED               0x0018u
#define RA_OVERRUN_COUNT            0x001Cu

#define RA_ID_VALUE                 0x52445241u

#define RA_BUILD_NUM_CAR_SHIFT      0
#define RA_BUILD_NUM_CAR_MASK       0x000000FFu
#define RA_BUILD_BANKS_SHIFT        8
#define RA_BUILD_BANKS_MASK         0x0000FF00u
#define RA_BUILD_PAGES_SHIFT        16
#define RA_BUILD_PAGES_MASK         0xFFFF0000u

/* IRQ_STATUS and IRQ_ENABLE bits */
#define RA_IRQ_FRAME_DONE           0x00000001u
#define RA_IRQ_COMMIT_REFUSED       0x00000002u
#define RA_IRQ_BURST_DROPPED        0x00000004u
#define RA_IRQ_FRAME_DROPPED        0x00000008u
#define RA_IRQ_INPUT_OVERRUN        0x00000010u
#define RA_IRQ_INTERNAL_OVERFLOW    0x00000020u
#define RA_IRQ_SATURATION           0x00000040u
#define RA_IRQ_ALL                  0x0000007Fu

/* COMMAND */
#define RA_COMMAND_CAR_SHIFT        0
#define RA_COMMAND_CAR_MASK         0x00000003u
#define RA_COMMAND_COMMIT           0x00000100u
#define RA_COMMAND_FLUSH            0x00000200u

#define RA_PAGES_USED_MASK          0x000003FFu

/* Coefficient RAM: tap t of bank b */
#define RA_COEF_BASE                0x1000u
#define RA_COEF_BANK_STRIDE         0x0400u
#define RA_COEF_TAPS                256u
#define RA_COEF_MASK                0x0003FFFFu
#define RA_COEF(b, t)               (RA_COEF_BASE + RA_COEF_BANK_STRIDE * (b) + 4u * (t))

/* Per-carrier registers: carrier c at RA_CAR_BASE + RA_CAR_STRIDE * c */
#define RA_CAR_BASE                 0x4000u
#define RA_CAR_STRIDE               0x0100u
#define RA_CAR(c, offset)           (RA_CAR_BASE + RA_CAR_STRIDE * (c) + (offset))

#define RA_SH_CTRL                  0x00u
#define RA_SH_FREQ                  0x04u
#define RA_SH_FRAME                 0x08u
#define RA_SH_OFFSET                0x0Cu
#define RA_SH_BURST                 0x10u
#define RA_SH_SYNC_CFG              0x14u
#define RA_SH_SYNC_LO               0x18u
#define RA_SH_SYNC_HI               0x1Cu
#define RA_CAR_STATE                0x40u
#define RA_CAR_QUOTA                0x44u
#define RA_CAR_LAST_FRAME           0x48u
#define RA_CAR_LAST_COUNTS          0x4Cu
#define RA_CAR_FRAMES               0x50u
#define RA_CAR_FRAMES_DROPPED       0x54u
#define RA_CAR_CANDIDATES           0x58u
#define RA_CAR_BURSTS               0x5Cu
#define RA_CAR_ERRORS               0x60u
#define RA_CAR_DUPLICATES           0x64u
#define RA_CAR_CANCELLATIONS        0x68u
#define RA_CAR_SINK_DROPS           0x6Cu
#define RA_CAR_SATURATIONS          0x70u
#define RA_CAR_BOUND                0x74u

/* SH_CTRL */
#define RA_SH_CTRL_ENABLE           0x00000001u
#define RA_SH_CTRL_RATE_SHIFT       1
#define RA_SH_CTRL_RATE_MASK        0x00000006u
#define RA_SH_CTRL_BANK_SHIFT       4
#define RA_SH_CTRL_BANK_MASK        0x00000030u
#define RA_SH_CTRL_QUOTA_SHIFT      8
#define RA_SH_CTRL_QUOTA_MASK       0x0000FF00u
#define RA_RATE_2400                0u
#define RA_RATE_4800                1u
#define RA_RATE_9600                2u

/* SH_FRAME */
#define RA_SH_FRAME_NS_SHIFT        0
#define RA_SH_FRAME_NS_MASK         0x0000001Fu
#define RA_SH_FRAME_LS_SHIFT        8
#define RA_SH_FRAME_LS_MASK         0x0000FF00u
#define RA_SH_FRAME_GUARD_SHIFT     16
#define RA_SH_FRAME_GUARD_MASK      0x000F0000u
#define RA_SH_FRAME_I_MAX_SHIFT     24
#define RA_SH_FRAME_I_MAX_MASK      0x0F000000u

/* SH_OFFSET */
#define RA_SH_OFFSET_MASK           0x00FFFFFFu

/* SH_BURST */
#define RA_SH_BURST_ROWS_SHIFT      0
#define RA_SH_BURST_ROWS_MASK       0x0000001Fu
#define RA_SH_BURST_COLS_SHIFT      8
#define RA_SH_BURST_COLS_MASK       0x00001F00u
#define RA_SH_BURST_REPLICAS_SHIFT  16
#define RA_SH_BURST_REPLICAS_MASK   0x00030000u
#define RA_SH_BURST_SEG_SHIFT       24
#define RA_SH_BURST_SEG_MASK        0x07000000u

/* SH_SYNC_CFG */
#define RA_SH_SYNC_LEN_SHIFT        0
#define RA_SH_SYNC_LEN_MASK         0x0000003Fu
#define RA_SH_SYNC_DET_THR_SHIFT    8
#define RA_SH_SYNC_DET_THR_MASK     0x0000FF00u
#define RA_SH_SYNC_SHIFT_SHIFT      16
#define RA_SH_SYNC_SHIFT_MASK       0x000F0000u

/* STATE */
#define RA_STATE_APPLY_SHIFT        0
#define RA_STATE_APPLY_MASK         0x00000003u
#define RA_APPLY_IDLE               0u
#define RA_APPLY_PENDING            1u
#define RA_APPLY_DRAINING           2u
#define RA_STATE_MARKER             0x00000004u
#define RA_STATE_ENABLE             0x00000010u
#define RA_STATE_RATE_SHIFT         5
#define RA_STATE_RATE_MASK          0x00000060u
#define RA_STATE_BANK_SHIFT         8
#define RA_STATE_BANK_MASK          0x00000300u
#define RA_STATE_COLLECTING         0x00001000u
#define RA_STATE_IN_SIC             0x00002000u

/* QUOTA */
#define RA_QUOTA_IN_FORCE_SHIFT     0
#define RA_QUOTA_IN_FORCE_MASK      0x000003FFu
#define RA_QUOTA_HELD_SHIFT         16
#define RA_QUOTA_HELD_MASK          0x03FF0000u

/* LAST_FRAME */
#define RA_LAST_FRAME_NUMBER_SHIFT  0
#define RA_LAST_FRAME_NUMBER_MASK   0x0000FFFFu
#define RA_LAST_FRAME_STATUS_SHIFT  16
#define RA_LAST_FRAME_STATUS_MASK   0x00070000u
#define RA_LAST_FRAME_PASSES_SHIFT  24
#define RA_LAST_FRAME_PASSES_MASK   0x0F000000u
#define RA_FRAME_DONE               0u
#define RA_FRAME_CAPPED             1u
#define RA_FRAME_FLUSHED            2u
#define RA_FRAME_CUT                3u
#define RA_FRAME_DROPPED            4u
#define RA_FRAME_SHORT              5u
#define RA_FRAME_RETUNE             6u

/* LAST_COUNTS */
#define RA_LAST_CANDIDATES_SHIFT    0
#define RA_LAST_DECODES_SHIFT       8
#define RA_LAST_ERRORS_SHIFT        16
#define RA_LAST_DUPLICATES_SHIFT    24
#define RA_LAST_COUNT_MASK          0xFFu

#endif
