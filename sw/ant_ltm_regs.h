#ifndef ANT_LTM_REGS_H
#define ANT_LTM_REGS_H

/* REGISTER ADDRESSES */
#define LTM_REG_ID                   0x000u
#define LTM_REG_CTRL                 0x004u
#define LTM_REG_COMMAND              0x008u
#define LTM_REG_FRAME_SIZE           0x00Cu
#define LTM_REG_FRAME_TIMEOUT        0x010u
#define LTM_REG_LUMA_RB              0x014u
#define LTM_REG_LUMA_G               0x018u
#define LTM_REG_LFLOOR               0x01Cu
#define LTM_REG_DETAIL               0x020u
#define LTM_REG_RATE                 0x024u
#define LTM_REG_STATUS               0x030u
#define LTM_REG_IRQ_STATUS           0x034u
#define LTM_REG_IRQ_ENABLE           0x038u
#define LTM_REG_CNT_BASE             0x040u
#define LTM_REG_CNT(i)               (LTM_REG_CNT_BASE + 4u * (i))
#define LTM_REG_CURVE0_BASE          0x400u
#define LTM_REG_CURVE0(i)            (LTM_REG_CURVE0_BASE + 4u * (i))
#define LTM_REG_CURVE1_BASE          0x600u
#define LTM_REG_CURVE1(i)            (LTM_REG_CURVE1_BASE + 4u * (i))

#define LTM_ID_VALUE                 0x4C544D31u
#define LTM_CURVE_N                  81u

/* CTRL */
#define LTM_CTRL_EN_SHIFT            0
#define LTM_CTRL_EN_MASK             0x00000001u
#define LTM_CTRL_LOCAL_SHIFT         1
#define LTM_CTRL_LOCAL_MASK          0x00000002u
#define LTM_CTRL_CFA_SHIFT           2
#define LTM_CTRL_CFA_MASK            0x0000000Cu
#define LTM_CTRL_S_SHIFT             4
#define LTM_CTRL_S_MASK              0x00000030u
#define LTM_CTRL_BW_SHIFT            6
#define LTM_CTRL_BW_MASK             0x000000C0u
#define LTM_CTRL_CURVE_BANK_SHIFT    8
#define LTM_CTRL_CURVE_BANK_MASK     0x00000100u

/* COMMAND */
#define LTM_COMMAND_COMMIT_SHIFT           0
#define LTM_COMMAND_COMMIT_MASK            0x00000001u
#define LTM_COMMAND_CLEAR_COUNTERS_SHIFT   1
#define LTM_COMMAND_CLEAR_COUNTERS_MASK    0x00000002u

/* FRAME_SIZE */
#define LTM_FRAME_SIZE_W_SHIFT       0
#define LTM_FRAME_SIZE_W_MASK        0x00000FFFu
#define LTM_FRAME_SIZE_H_SHIFT       16
#define LTM_FRAME_SIZE_H_MASK        0x0FFF0000u

/* FRAME_TIMEOUT */
#define LTM_FRAME_TIMEOUT_CYCLES_SHIFT  0
#define LTM_FRAME_TIMEOUT_CYCLES_MASK   0x00FFFFFFu

/* LUMA_RB AND LUMA_G */
#define LTM_LUMA_RB_CR_SHIFT         0
#define LTM_LUMA_RB_CR_MASK          0x000001FFu
#define LTM_LUMA_RB_CB_SHIFT         16
#define LTM_LUMA_RB_CB_MASK          0x01FF0000u
#define LTM_LUMA_G_CG_SHIFT          0
#define LTM_LUMA_G_CG_MASK           0x000001FFu

/* LFLOOR, DETAIL AND RATE */
#define LTM_LFLOOR_VALUE_SHIFT       0
#define LTM_LFLOOR_VALUE_MASK        0x00001FFFu
#define LTM_DETAIL_K_SHIFT           0
#define LTM_DETAIL_K_MASK            0x000001FFu
#define LTM_RATE_R_SHIFT             0
#define LTM_RATE_R_MASK              0x000001FFu

/* STATUS */
#define LTM_STATUS_GRID_VALID_SHIFT      0
#define LTM_STATUS_GRID_VALID_MASK       0x00000001u
#define LTM_STATUS_COMMIT_PENDING_SHIFT  1
#define LTM_STATUS_COMMIT_PENDING_MASK   0x00000002u
#define LTM_STATUS_FRAME_OPEN_SHIFT      2
#define LTM_STATUS_FRAME_OPEN_MASK       0x00000004u

/* IRQ_STATUS, IRQ_ENABLE, CNT AND CURVE ENTRIES */
#define LTM_IRQ_EVENTS_SHIFT         0
#define LTM_IRQ_EVENTS_MASK          0x000000FFu
#define LTM_CNT_VALUE_SHIFT          0
#define LTM_CNT_VALUE_MASK           0x0000FFFFu
#define LTM_CURVE_ENTRY_SHIFT        0
#define LTM_CURVE_ENTRY_MASK         0x00000FFFu

/* EVENTS */
#define LTM_EV_FRAME_DONE            0
#define LTM_EV_SHORT_LINE            1
#define LTM_EV_LONG_LINE             2
#define LTM_EV_CUT_FRAME             3
#define LTM_EV_TIMEOUT               4
#define LTM_EV_EXTRA_BEAT            5
#define LTM_EV_OUTSIDE_BEAT          6
#define LTM_EV_GRID_DROP             7
#define LTM_EV_N                     8

/* RESET VALUES */
#define LTM_CTRL_RESET               0x00000093u
#define LTM_FRAME_SIZE_RESET         0x08700F00u
#define LTM_FRAME_TIMEOUT_RESET      0x00100000u
#define LTM_LUMA_RB_RESET            0x00130036u
#define LTM_LUMA_G_RESET             0x000000B7u
#define LTM_LFLOOR_RESET             0x00000000u
#define LTM_DETAIL_RESET             0x00000040u
#define LTM_RATE_RESET               0x00000080u
#define LTM_IRQ_ENABLE_RESET         0x00000000u

#endif
