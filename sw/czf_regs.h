/* Chuzhou-FEC register map */

#ifndef CZF_REGS_H
#define CZF_REGS_H

#include <stdint.h>

/* Identification */
#define CZF_ID                      0x0000u
#define CZF_ID_VALUE                0x435A4601u

/* Control */
#define CZF_CTRL                    0x0004u
#define CZF_CTRL_TX_ENABLE_SHIFT    0u
#define CZF_CTRL_TX_ENABLE_MASK     0x00000001u
#define CZF_CTRL_RX_ENABLE_SHIFT    1u
#define CZF_CTRL_RX_ENABLE_MASK     0x00000002u

/* Commands, write 1 to act */
#define CZF_CMD                     0x0008u
#define CZF_CMD_SNAPSHOT_SHIFT      0u
#define CZF_CMD_SNAPSHOT_MASK       0x00000001u
#define CZF_CMD_STATS_CLEAR_SHIFT   1u
#define CZF_CMD_STATS_CLEAR_MASK    0x00000002u

/* Status */
#define CZF_STATUS                          0x000Cu
#define CZF_STATUS_RX_STATE_SHIFT           0u
#define CZF_STATUS_RX_STATE_MASK            0x00000003u
#define CZF_STATUS_LOCKED_SHIFT             2u
#define CZF_STATUS_LOCKED_MASK              0x00000004u
#define CZF_STATUS_TX_IDLE_SHIFT            3u
#define CZF_STATUS_TX_IDLE_MASK             0x00000008u
#define CZF_STATUS_RX_IDLE_SHIFT            4u
#define CZF_STATUS_RX_IDLE_MASK             0x00000010u
#define CZF_STATUS_TX_SWITCH_PENDING_SHIFT  5u
#define CZF_STATUS_TX_SWITCH_PENDING_MASK   0x00000020u
#define CZF_STATUS_RX_SWITCH_PENDING_SHIFT  6u
#define CZF_STATUS_RX_SWITCH_PENDING_MASK   0x00000040u
#define CZF_STATUS_READY_SHIFT              7u
#define CZF_STATUS_READY_MASK               0x00000080u
#define CZF_STATUS_TX_ACTIVE_SHIFT          8u
#define CZF_STATUS_TX_ACTIVE_MASK           0x00000300u
#define CZF_STATUS_TX_PENDING_SHIFT         10u
#define CZF_STATUS_TX_PENDING_MASK          0x00000C00u
#define CZF_STATUS_RX_ACTIVE_SHIFT          12u
#define CZF_STATUS_RX_ACTIVE_MASK           0x00003000u
#define CZF_STATUS_RX_PENDING_SHIFT         14u
#define CZF_STATUS_RX_PENDING_MASK          0x0000C000u
#define CZF_STATUS_VALIDATOR_BUSY_SHIFT     16u
#define CZF_STATUS_VALIDATOR_BUSY_MASK      0x00010000u
#define CZF_STATUS_TX_NO_PROFILE_SHIFT      17u
#define CZF_STATUS_TX_NO_PROFILE_MASK       0x00020000u
#define CZF_STATUS_RX_NO_PROFILE_SHIFT      18u
#define CZF_STATUS_RX_NO_PROFILE_MASK       0x00040000u

/* Receive framer states in STATUS.RX_STATE */
#define CZF_RX_STATE_OFF            0u
#define CZF_RX_STATE_HUNT           1u
#define CZF_RX_STATE_PRESYNC        2u
#define CZF_RX_STATE_LOCK           3u

/* Interrupt causes, IRQ_STATUS is write 1 to clear */
#define CZF_IRQ_STATUS                      0x0010u
#define CZF_IRQ_ENABLE                      0x0014u
#define CZF_IRQ_LOCK_GAINED_SHIFT           0u
#define CZF_IRQ_LOCK_GAINED_MASK            0x00000001u
#define CZF_IRQ_LOCK_LOST_SHIFT             1u
#define CZF_IRQ_LOCK_LOST_MASK              0x00000002u
#define CZF_IRQ_UNCORRECTABLE_SHIFT         2u
#define CZF_IRQ_UNCORRECTABLE_MASK          0x00000004u
#define CZF_IRQ_VALIDATION_DONE_SHIFT       3u
#define CZF_IRQ_VALIDATION_DONE_MASK        0x00000008u
#define CZF_IRQ_RX_SWITCH_DONE_SHIFT        4u
#define CZF_IRQ_RX_SWITCH_DONE_MASK         0x00000010u
#define CZF_IRQ_TX_SWITCH_DONE_SHIFT        5u
#define CZF_IRQ_TX_SWITCH_DONE_MASK         0x00000020u
#define CZF_IRQ_ALL_MASK                    0x0000003Fu

/* Profile select */
#define CZF_TX_SELECT                       0x0018u
#define CZF_RX_SELECT                       0x001Cu
#define CZF_SELECT_PROFILE_SHIFT            0u
#define CZF_SELECT_PROFILE_MASK             0x00000003u
#define CZF_SELECT_STATUS                   0x0020u
#define CZF_SELECT_STATUS_RESULT_SHIFT      0u
#define CZF_SELECT_STATUS_RESULT_MASK       0x00000003u

/* SELECT_STATUS results */
#define CZF_SELECT_ACCEPTED                 0u
#define CZF_SELECT_NOT_VALID                1u
#define CZF_SELECT_ALIGN_TOO_LONG           2u
#define CZF_SELECT_PENDING                  3u

/* Framer settings */
#define CZF_FRAMER_CFG                      0x0030u
#define CZF_FRAMER_CFG_AW_LEN_SHIFT         0u
#define CZF_FRAMER_CFG_AW_LEN_MASK          0x000000FFu
#define CZF_FRAMER_CFG_TOLERANCE_SHIFT      8u
#define CZF_FRAMER_CFG_TOLERANCE_MASK       0x00001F00u
#define CZF_FRAMER_CFG_PRESYNC_SHIFT        16u
#define CZF_FRAMER_CFG_PRESYNC_MASK         0x000F0000u
#define CZF_FRAMER_CFG_LOSS_SHIFT           20u
#define CZF_FRAMER_CFG_LOSS_MASK            0x00F00000u
#define CZF_AW_LEN_MIN                      32u
#define CZF_AW_LEN_MAX                      128u

/* Alignment word, bits 32w+31 to 32w in AW_WORDw */
#define CZF_AW_WORD0                        0x0040u
#define CZF_AW_WORD1                        0x0044u
#define CZF_AW_WORD2                        0x0048u
#define CZF_AW_WORD3                        0x004Cu
#define CZF_AW_WORD(w)                      (0x0040u + 4u * (uint32_t)(w))

/* Statistics shadows, loaded by CMD.SNAPSHOT */
#define CZF_STAT_DECODED                    0x0100u
#define CZF_STAT_UNCORRECTABLE              0x0104u
#define CZF_STAT_CORRECTED_LO               0x0108u
#define CZF_STAT_CORRECTED_HI               0x010Cu
#define CZF_STAT_CODE_BITS_LO               0x0110u
#define CZF_STAT_CODE_BITS_HI               0x0114u
#define CZF_STAT_SUPERFRAMES                0x0118u
#define CZF_STAT_AW_ERRORS                  0x011Cu
#define CZF_STAT_LOCK_LOSSES                0x0120u
#define CZF_STAT_ITER_HIST0                 0x0140u
#define CZF_STAT_ITER_HIST(i)               (0x0140u + 4u * (uint32_t)(i))
#define CZF_STAT_ITER_HIST_BINS             16u
#define CZF_STAT_HI_MASK                    0x0000FFFFu

/* Profile windows */
#define CZF_PROFILES                        4u
#define CZF_PROFILE_BASE(p)                 (0x1000u + 0x1000u * (uint32_t)(p))

#define CZF_P_Z                             0x000u
#define CZF_P_Z_SHIFT                       0u
#define CZF_P_Z_MASK                        0x000001FFu

#define CZF_P_DIM                           0x004u
#define CZF_P_DIM_MB_SHIFT                  0u
#define CZF_P_DIM_MB_MASK                   0x0000001Fu
#define CZF_P_DIM_NB_SHIFT                  8u
#define CZF_P_DIM_NB_MASK                   0x00007F00u

#define CZF_P_DECODE                        0x008u
#define CZF_P_DECODE_ITER_LIMIT_SHIFT       0u
#define CZF_P_DECODE_ITER_LIMIT_MASK        0x0000001Fu
#define CZF_P_DECODE_OFFSET_SHIFT           8u
#define CZF_P_DECODE_OFFSET_MASK            0x00000F00u

/* Base row at processing position i in bits 4i+3:4i */
#define CZF_P_ORDER_LO                      0x010u
#define CZF_P_ORDER_HI                      0x014u
#define CZF_P_ORDER_FIELD_BITS              4u
#define CZF_P_ORDER_FIELD_MASK              0xFu

#define CZF_P_COMMIT                        0x018u

#define CZF_P_STATUS                        0x01Cu
#define CZF_P_STATUS_CODE_SHIFT             0u
#define CZF_P_STATUS_CODE_MASK              0x0000000Fu

#define CZF_P_WEIGHT(i)                     (0x040u + 4u * (uint32_t)(i))
#define CZF_P_WEIGHT_SHIFT                  0u
#define CZF_P_WEIGHT_MASK                   0x0000003Fu

#define CZF_P_ENTRY(i, e)                   (0x800u + 4u * (32u * (uint32_t)(i) + (uint32_t)(e)))
#define CZF_P_ENTRY_COLUMN_SHIFT            0u
#define CZF_P_ENTRY_COLUMN_MASK             0x0000003Fu
#define CZF_P_ENTRY_SHIFT_SHIFT             16u
#define CZF_P_ENTRY_SHIFT_MASK              0x01FF0000u

#define CZF_P_ROWS                          16u
#define CZF_P_ENTRIES                       32u

/* Profile status codes in P_STATUS */
#define CZF_PSTAT_VALID                     0u
#define CZF_PSTAT_UNCOMMITTED               1u
#define CZF_PSTAT_BUSY                      2u
#define CZF_PSTAT_BAD_Z                     3u
#define CZF_PSTAT_BAD_MB                    4u
#define CZF_PSTAT_BAD_NB                    5u
#define CZF_PSTAT_BAD_ITER                  6u
#define CZF_PSTAT_BAD_ORDER                 7u
#define CZF_PSTAT_BAD_ROW_WEIGHT            8u
#define CZF_PSTAT_BAD_SHIFT                 9u
#define CZF_PSTAT_BAD_COLUMN                10u
#define CZF_PSTAT_DUP_COLUMN                11u
#define CZF_PSTAT_BAD_COL_WEIGHT            12u
#define CZF_PSTAT_BAD_PARITY                13u

#endif
