// =============================================================================
// kz_regs.h : Konstanz-MBIST APB3 register map for firmware
// =============================================================================

#ifndef KZ_REGS_H
#define KZ_REGS_H

// -----------------------------------------------------------------------------
// Register offsets
// -----------------------------------------------------------------------------
#define KZ_REG_ID                 0x000u
#define KZ_REG_CTRL               0x004u
#define KZ_REG_SETUP              0x008u
#define KZ_REG_PAUSE              0x00Cu
#define KZ_REG_STATUS             0x010u
#define KZ_REG_ERRORS             0x014u
#define KZ_REG_FAIL_MASK          0x018u
#define KZ_REG_REPAIRABLE         0x01Cu
#define KZ_REG_IRQ_STATUS         0x020u
#define KZ_REG_IRQ_ENABLE         0x024u
#define KZ_REG_FROZEN_CYCLES      0x028u
#define KZ_REG_PAUSE_CYCLES       0x02Cu
#define KZ_REG_RUN_CYCLES         0x030u
#define KZ_REG_SOFT_REPAIR        0x034u
#define KZ_REG_STOP_COUNT         0x038u
#define KZ_REG_OWNED              0x03Cu
#define KZ_REG_CONTENT_LOST       0x040u
#define KZ_REG_ROM_SIG_SEL        0x044u
#define KZ_REG_ROM_SIG_BASE       0x048u
#define KZ_REG_FAIL_COUNT_BASE    0x100u
#define KZ_REG_UCODE_BASE         0x200u
#define KZ_REG_UCODE_COMP_BASE    0x280u
#define KZ_REG_REPAIR_BASE        0x300u

#define KZ_REG_FAIL_COUNT(mem)    (KZ_REG_FAIL_COUNT_BASE + 4u * (unsigned)(mem))
#define KZ_REG_UCODE(entry)       (KZ_REG_UCODE_BASE + 4u * (unsigned)(entry))
#define KZ_REG_UCODE_COMP(entry)  (KZ_REG_UCODE_COMP_BASE + 4u * (unsigned)(entry))
#define KZ_REG_REPAIR(mem, word)  (KZ_REG_REPAIR_BASE + 16u * (unsigned)(mem) + 4u * (unsigned)(word))
#define KZ_REG_ROM_SIG(word)      (KZ_REG_ROM_SIG_BASE + 4u * (unsigned)(word))

// -----------------------------------------------------------------------------
// Instance limits and constants
// -----------------------------------------------------------------------------
#define KZ_NUM_MEMS               16u
#define KZ_UCODE_DEPTH            32u
#define KZ_REPAIR_WORDS           4u
#define KZ_ROM_SIG_WORDS          3u
#define KZ_ID_VALUE               0x4B5A0103u
#define KZ_ID_CODE_SHIFT          16u
#define KZ_ID_MAJOR_SHIFT         8u
#define KZ_ID_MINOR_SHIFT         0u
#define KZ_ID_VERSION_MASK        0xFFu
#define KZ_DEFAULT_BUDGET         40u

// -----------------------------------------------------------------------------
// CTRL
// -----------------------------------------------------------------------------
#define KZ_CTRL_MEM_MASK_SHIFT    0u
#define KZ_CTRL_MEM_MASK_MASK     0x0000FFFFu
#define KZ_CTRL_ALG_SHIFT         16u
#define KZ_CTRL_ALG_MASK          0x000F0000u
#define KZ_CTRL_START_SHIFT       24u
#define KZ_CTRL_START_MASK        0x01000000u
#define KZ_CTRL_ABORT_SHIFT       25u
#define KZ_CTRL_ABORT_MASK        0x02000000u
#define KZ_CTRL_RELEASE_SHIFT     26u
#define KZ_CTRL_RELEASE_MASK      0x04000000u
#define KZ_CTRL_CLEAR_SHIFT       27u
#define KZ_CTRL_CLEAR_MASK        0x08000000u
#define KZ_CTRL_SOFT_REPAIR_SHIFT 28u
#define KZ_CTRL_SOFT_REPAIR_MASK  0x10000000u

// -----------------------------------------------------------------------------
// SETUP, PAUSE and STOP_COUNT
// -----------------------------------------------------------------------------
#define KZ_SETUP_BG_SET_SHIFT       0u
#define KZ_SETUP_BG_SET_MASK        0x0000000Fu
#define KZ_SETUP_ORDER_SHIFT        4u
#define KZ_SETUP_ORDER_MASK         0x00000010u
#define KZ_SETUP_RAW_SHIFT          5u
#define KZ_SETUP_RAW_MASK           0x00000020u
#define KZ_SETUP_SPARE_REGION_SHIFT 6u
#define KZ_SETUP_SPARE_REGION_MASK  0x00000040u
#define KZ_SETUP_TRANSPARENT_SHIFT  7u
#define KZ_SETUP_TRANSPARENT_MASK   0x00000080u
#define KZ_SETUP_STOP_MODE_SHIFT    8u
#define KZ_SETUP_STOP_MODE_MASK     0x00000300u
#define KZ_SETUP_COMPANIONS_SHIFT   10u
#define KZ_SETUP_COMPANIONS_MASK    0x00000400u
#define KZ_SETUP_BUDGET_SHIFT       16u
#define KZ_SETUP_BUDGET_MASK        0x003F0000u

#define KZ_PAUSE_CYCLES_SHIFT       0u
#define KZ_PAUSE_CYCLES_MASK        0x00FFFFFFu

#define KZ_STOP_COUNT_SHIFT         0u
#define KZ_STOP_COUNT_MASK          0x07FFFFFFu

// Data backgrounds for SETUP.bg_set
#define KZ_BG_SOLID                 0x1u
#define KZ_BG_CHECKER               0x2u
#define KZ_BG_ROW                   0x4u
#define KZ_BG_COLUMN                0x8u

// Address order for SETUP.order
#define KZ_ORDER_FAST_COLUMN        0u
#define KZ_ORDER_FAST_ROW           1u

// Stop modes for SETUP.stop_mode
#define KZ_STOP_NONE                0u
#define KZ_STOP_FIRST               1u
#define KZ_STOP_NTH                 2u

// -----------------------------------------------------------------------------
// Algorithms
// -----------------------------------------------------------------------------
#define KZ_ALG_RAM                0u
#define KZ_ALG_MARCH_CMINUS       1u
#define KZ_ALG_MATS_PLUS          2u
#define KZ_ALG_MARCH_RAW          3u
#define KZ_ALG_BYTE_MASK          4u
#define KZ_ALG_RETENTION          5u
#define KZ_ALG_MARCH_CMINUS_COMP  6u
#define KZ_NUM_ALGS               7u

// -----------------------------------------------------------------------------
// UCODE_COMP, companion word of a microcode entry
// -----------------------------------------------------------------------------
// Op j of the entry uses bits 4*j+3:4*j, with the kind in the upper two bits
// and the expected lane values, coded as for a read, in the lower two
#define KZ_UCODE_COMP_MASK        0x00FFFFFFu
#define KZ_COMP_OP_SHIFT(op)      (4u * (unsigned)(op))
#define KZ_COMP_OP_MASK(op)       (0xFu << KZ_COMP_OP_SHIFT(op))
#define KZ_COMP_KIND_SHIFT        2u
#define KZ_COMP_KIND_MASK         0xCu
#define KZ_COMP_POL_SHIFT         0u
#define KZ_COMP_POL_MASK          0x3u
#define KZ_COMP_NONE              0u
#define KZ_COMP_NEXT              1u
#define KZ_COMP_SAME              2u

// -----------------------------------------------------------------------------
// STATUS
// -----------------------------------------------------------------------------
#define KZ_STATUS_BUSY_SHIFT            0u
#define KZ_STATUS_BUSY_MASK             0x00000001u
#define KZ_STATUS_DONE_SHIFT            1u
#define KZ_STATUS_DONE_MASK             0x00000002u
#define KZ_STATUS_GO_SHIFT              2u
#define KZ_STATUS_GO_MASK               0x00000004u
#define KZ_STATUS_REPAIRABLE_SHIFT      3u
#define KZ_STATUS_REPAIRABLE_MASK       0x00000008u
#define KZ_STATUS_RECORDS_WAITING_SHIFT 4u
#define KZ_STATUS_RECORDS_WAITING_MASK  0x00000010u
#define KZ_STATUS_FROZEN_SHIFT          5u
#define KZ_STATUS_FROZEN_MASK           0x00000020u
#define KZ_STATUS_STOPPED_SHIFT         6u
#define KZ_STATUS_STOPPED_MASK          0x00000040u
#define KZ_STATUS_ABORTED_SHIFT         7u
#define KZ_STATUS_ABORTED_MASK          0x00000080u
#define KZ_STATUS_READY_SHIFT           8u
#define KZ_STATUS_READY_MASK            0x00000100u
#define KZ_STATUS_WBR_ON_WRCK_SHIFT     9u
#define KZ_STATUS_WBR_ON_WRCK_MASK      0x00000200u
#define KZ_STATUS_RECORD_COUNT_SHIFT    10u
#define KZ_STATUS_RECORD_COUNT_MASK     0x0000FC00u
#define KZ_STATUS_SESSION_SHIFT         16u
#define KZ_STATUS_SESSION_MASK          0x003F0000u
#define KZ_STATUS_SESSION_COUNT_SHIFT   22u
#define KZ_STATUS_SESSION_COUNT_MASK    0x1FC00000u
#define KZ_STATUS_TRANSPARENT_SHIFT     29u
#define KZ_STATUS_TRANSPARENT_MASK      0x20000000u
#define KZ_STATUS_ABORT_PENDING_SHIFT   30u
#define KZ_STATUS_ABORT_PENDING_MASK    0x40000000u
#define KZ_STATUS_CONTENT_RISK_SHIFT    31u
#define KZ_STATUS_CONTENT_RISK_MASK     0x80000000u

// -----------------------------------------------------------------------------
// Masks, counters and readouts
// -----------------------------------------------------------------------------
#define KZ_FAIL_MASK_SHIFT              0u
#define KZ_FAIL_MASK_MASK               0x0000FFFFu
#define KZ_FAIL_MASK_ROM_TESTED_SHIFT   16u
#define KZ_FAIL_MASK_ROM_TESTED_MASK    0xFFFF0000u
#define KZ_REPAIRABLE_SHIFT             0u
#define KZ_REPAIRABLE_MASK              0x0000FFFFu
#define KZ_FAIL_COUNT_SHIFT             0u
#define KZ_FAIL_COUNT_MASK              0x07FFFFFFu
#define KZ_FAIL_COUNT_MAX               0x07FFFFFFu

#define KZ_SOFT_REPAIR_VALID_SHIFT      0u
#define KZ_SOFT_REPAIR_VALID_MASK       0x0000FFFFu
#define KZ_SOFT_REPAIR_FUSE_SHIFT       16u
#define KZ_SOFT_REPAIR_FUSE_MASK        0xFFFF0000u

#define KZ_OWNED_MEMS_SHIFT             0u
#define KZ_OWNED_MEMS_MASK              0x0000FFFFu
#define KZ_OWNED_APB_SHIFT              16u
#define KZ_OWNED_APB_MASK               0x00010000u

#define KZ_CONTENT_LOST_SHIFT           0u
#define KZ_CONTENT_LOST_MASK            0x0000FFFFu

// ROM_SIG_SEL, and ROM_SIG[2] with signature bits 71:64
#define KZ_ROM_SIG_SEL_INDEX_SHIFT      0u
#define KZ_ROM_SIG_SEL_INDEX_MASK       0x0000000Fu
#define KZ_ROM_SIG_SEL_VALID_SHIFT      16u
#define KZ_ROM_SIG_SEL_VALID_MASK       0x00010000u
#define KZ_ROM_SIG_SEL_ROM_SHIFT        17u
#define KZ_ROM_SIG_SEL_ROM_MASK         0x00020000u
#define KZ_ROM_SIG_TOP_SHIFT            0u
#define KZ_ROM_SIG_TOP_MASK             0x000000FFu

// REPAIR word 0
#define KZ_REPAIR_VALID_SHIFT           0u
#define KZ_REPAIR_VALID_MASK            0x00000001u
#define KZ_REPAIR_REPAIRABLE_SHIFT      1u
#define KZ_REPAIR_REPAIRABLE_MASK       0x00000002u
#define KZ_REPAIR_SPARES_TESTED_SHIFT   2u
#define KZ_REPAIR_SPARES_TESTED_MASK    0x00000004u
#define KZ_REPAIR_ROW_EN_SHIFT          4u
#define KZ_REPAIR_ROW_EN_MASK           0x000000F0u
#define KZ_REPAIR_COL_EN_SHIFT          8u
#define KZ_REPAIR_COL_EN_MASK           0x00000F00u

// REPAIR words 1 and 2, two row addresses each
#define KZ_REPAIR_ROW_ADDR_LO_SHIFT     0u
#define KZ_REPAIR_ROW_ADDR_LO_MASK      0x00003FFFu
#define KZ_REPAIR_ROW_ADDR_HI_SHIFT     16u
#define KZ_REPAIR_ROW_ADDR_HI_MASK      0x3FFF0000u

// REPAIR word 3, spare column j in bits 8*j+6:8*j
#define KZ_REPAIR_COL_BIT_SHIFT(col)    (8u * (unsigned)(col))
#define KZ_REPAIR_COL_BIT_MASK(col)     (0x7Fu << KZ_REPAIR_COL_BIT_SHIFT(col))

// -----------------------------------------------------------------------------
// Interrupt
// -----------------------------------------------------------------------------
#define KZ_IRQ_DONE_SHIFT               0u
#define KZ_IRQ_DONE_MASK                0x00000001u
#define KZ_IRQ_ERROR_SHIFT              1u
#define KZ_IRQ_ERROR_MASK               0x00000002u

// -----------------------------------------------------------------------------
// Error bits of ERRORS
// -----------------------------------------------------------------------------
#define KZ_ERR_START_BUSY_SHIFT         0u
#define KZ_ERR_START_MASK_SHIFT         1u
#define KZ_ERR_START_ALG_SHIFT          2u
#define KZ_ERR_START_NOT_READY_SHIFT    3u
#define KZ_ERR_UCODE_BUSY_SHIFT         4u
#define KZ_ERR_NO_END_SHIFT             5u
#define KZ_ERR_SERIAL_ABORT_SHIFT       6u
#define KZ_ERR_SATURATED_SHIFT          7u
#define KZ_ERR_FUSE_REFUSED_SHIFT       8u
#define KZ_ERR_FUSE_VERIFY_SHIFT        9u
#define KZ_ERR_OTP_CRC_SHIFT            10u
#define KZ_ERR_OTP_NONE_SHIFT           11u
#define KZ_ERR_REPAIR_REFUSED_SHIFT     12u
#define KZ_ERR_CMD_REFUSED_SHIFT        13u
#define KZ_ERR_START_TRANSP_SHIFT       14u
#define KZ_ERR_RING_CONFLICT_SHIFT      15u
#define KZ_ERR_PROGRAM_SHIFT            16u

#define KZ_ERR_START_BUSY_MASK          (1u << KZ_ERR_START_BUSY_SHIFT)
#define KZ_ERR_START_MASK_MASK          (1u << KZ_ERR_START_MASK_SHIFT)
#define KZ_ERR_START_ALG_MASK           (1u << KZ_ERR_START_ALG_SHIFT)
#define KZ_ERR_START_NOT_READY_MASK     (1u << KZ_ERR_START_NOT_READY_SHIFT)
#define KZ_ERR_UCODE_BUSY_MASK          (1u << KZ_ERR_UCODE_BUSY_SHIFT)
#define KZ_ERR_NO_END_MASK              (1u << KZ_ERR_NO_END_SHIFT)
#define KZ_ERR_SERIAL_ABORT_MASK        (1u << KZ_ERR_SERIAL_ABORT_SHIFT)
#define KZ_ERR_SATURATED_MASK           (1u << KZ_ERR_SATURATED_SHIFT)
#define KZ_ERR_FUSE_REFUSED_MASK        (1u << KZ_ERR_FUSE_REFUSED_SHIFT)
#define KZ_ERR_FUSE_VERIFY_MASK         (1u << KZ_ERR_FUSE_VERIFY_SHIFT)
#define KZ_ERR_OTP_CRC_MASK             (1u << KZ_ERR_OTP_CRC_SHIFT)
#define KZ_ERR_OTP_NONE_MASK            (1u << KZ_ERR_OTP_NONE_SHIFT)
#define KZ_ERR_REPAIR_REFUSED_MASK      (1u << KZ_ERR_REPAIR_REFUSED_SHIFT)
#define KZ_ERR_CMD_REFUSED_MASK         (1u << KZ_ERR_CMD_REFUSED_SHIFT)
#define KZ_ERR_START_TRANSP_MASK        (1u << KZ_ERR_START_TRANSP_SHIFT)
#define KZ_ERR_RING_CONFLICT_MASK       (1u << KZ_ERR_RING_CONFLICT_SHIFT)
#define KZ_ERR_PROGRAM_MASK             (1u << KZ_ERR_PROGRAM_SHIFT)

#endif
