/*
 * acg_regs.h: register map and record layouts of the Acadia-GNSS block, as software sees it
 * through the AXI4-Lite subordinate (20-bit byte addresses, 32-bit registers).
 *
 * Written by hand from the specification: the register map chapter and the register
 * sections of the unit chapters (front end, sample buffer, channel state, scheduler,
 * acquisition engine, job queue, code generator, loop engine, lock unit, results DMA), and
 * the numeric formats chapter for the record layouts; power controller, Q-Channel settings
 * and snapshot capture as their chapters specify them. C99; needs only <stdint.h>.
 *
 * Naming:
 *   ACG_<BLK>_BASE, ACG_<BLK>_BASE(i)  byte address of a register block (instance i)
 *   ACG_<BLK>_<REG>, ACG_<BLK>_<REG>(i) byte offset of a register from its block's base; the
 *                                      comment after it gives the access type of the
 *                                      specification (RW, RO, WO, W1C, W1S; RW* writable
 *                                      only in the state the unit chapter names; RO/W1C
 *                                      read-only with sticky W1C bits)
 *   <REG>_RESET                        reset value (the specification's); <REG>_RESET_MAIN
 *                                      and <REG>_RESET_SMALL where it depends on the shipped
 *                                      configuration; none where the value is undefined
 *   <REG>_<FIELD>_SHIFT, _MASK         field position; the mask is in register position
 *   <REG>_<FIELD>_<VALUE>              enumerated field value (unshifted)
 * Record fields (ACG_EREC_, ACG_AREC_, ACG_MREC_) give the least significant bit counted
 * from bit 0 of the record's first byte (bit i of beat b is record bit 128 b + i; beats and
 * bytes are little-endian, as written by the DMA) and the width.
 */
#ifndef ACG_REGS_H
#define ACG_REGS_H

#include <stdint.h>

#define ACG_FIELD_GET(reg_field, v) \
  (((uint32_t)(v) & reg_field##_MASK) >> reg_field##_SHIFT)
#define ACG_FIELD_PREP(reg_field, x) \
  (((uint32_t)(x) << reg_field##_SHIFT) & reg_field##_MASK)

/* Block limits of the largest shipped configuration (main). The instance's own figures are
 * in CONFIG_ID. */
#define ACG_PORTS_MAX    4u
#define ACG_CHAN_MAX     128u
#define ACG_FINGERS_MAX  8u
#define ACG_LANES_MAX    2u
#define ACG_SECTIONS_MAX 16u
#define ACG_RINGS        4u
#define ACG_BEAT_BYTES   16u

/* ======================================================================================
 * Bus domain: global registers (0x00000)
 * ====================================================================================== */
#define ACG_GLB_BASE 0x00000u

#define ACG_GLB_ID           0x000u /* RO */
#define ACG_GLB_ID_RESET     0x41434701u
#define ACG_GLB_ID_VALUE     0x41434701u

#define ACG_GLB_VERSION               0x004u /* RO */
#define ACG_GLB_VERSION_RESET         0x00010000u
#define ACG_GLB_VERSION_MINOR_SHIFT   0u
#define ACG_GLB_VERSION_MINOR_MASK    0x0000FFFFu
#define ACG_GLB_VERSION_MAJOR_SHIFT   16u
#define ACG_GLB_VERSION_MAJOR_MASK    0xFFFF0000u

#define ACG_GLB_CONFIG_ID               0x008u /* RO */
#define ACG_GLB_CONFIG_ID_RESET_MAIN    0x077D77FCu
#define ACG_GLB_CONFIG_ID_RESET_SMALL   0x03083071u
#define ACG_GLB_CONFIG_ID_PORTS_SHIFT    0u
#define ACG_GLB_CONFIG_ID_PORTS_MASK     0x00000007u
#define ACG_GLB_CONFIG_ID_SMP4_SHIFT     3u
#define ACG_GLB_CONFIG_ID_SMP4_MASK      0x00000008u
#define ACG_GLB_CONFIG_ID_CHAN_M1_SHIFT  4u
#define ACG_GLB_CONFIG_ID_CHAN_M1_MASK   0x00000FF0u
#define ACG_GLB_CONFIG_ID_FING_M1_SHIFT  12u
#define ACG_GLB_CONFIG_ID_FING_M1_MASK   0x0000F000u
#define ACG_GLB_CONFIG_ID_LANES_M1_SHIFT 16u
#define ACG_GLB_CONFIG_ID_LANES_M1_MASK  0x00030000u
#define ACG_GLB_CONFIG_ID_LANE8_SHIFT    18u
#define ACG_GLB_CONFIG_ID_LANE8_MASK     0x00040000u
#define ACG_GLB_CONFIG_ID_SECT_M1_SHIFT  19u
#define ACG_GLB_CONFIG_ID_SECT_M1_MASK   0x00F80000u
#define ACG_GLB_CONFIG_ID_BINS_M1_SHIFT  24u
#define ACG_GLB_CONFIG_ID_BINS_M1_MASK   0x0F000000u

#define ACG_GLB_SCRATCH       0x00Cu /* RW */
#define ACG_GLB_SCRATCH_RESET 0x00000000u
#define ACG_GLB_SCRATCH_VALUE_SHIFT 0u
#define ACG_GLB_SCRATCH_VALUE_MASK  0xFFFFFFFFu

#define ACG_GLB_CG_EN             0x010u /* RW */
#define ACG_GLB_CG_EN_RESET       0x0000007Fu
#define ACG_GLB_CG_EN_FE_SHIFT    0u
#define ACG_GLB_CG_EN_FE_MASK     0x00000001u
#define ACG_GLB_CG_EN_SBUF_SHIFT  1u
#define ACG_GLB_CG_EN_SBUF_MASK   0x00000002u
#define ACG_GLB_CG_EN_LANE0_SHIFT 2u
#define ACG_GLB_CG_EN_LANE0_MASK  0x00000004u
#define ACG_GLB_CG_EN_LANE1_SHIFT 3u
#define ACG_GLB_CG_EN_LANE1_MASK  0x00000008u
#define ACG_GLB_CG_EN_ACQ_SHIFT   4u
#define ACG_GLB_CG_EN_ACQ_MASK    0x00000010u
#define ACG_GLB_CG_EN_TRK_SHIFT   5u
#define ACG_GLB_CG_EN_TRK_MASK    0x00000020u
#define ACG_GLB_CG_EN_DMA_SHIFT   6u
#define ACG_GLB_CG_EN_DMA_MASK    0x00000040u

#define ACG_GLB_QCH_STATUS                0x014u /* RO */
#define ACG_GLB_QCH_STATUS_RESET          0x00000418u
#define ACG_GLB_QCH_STATUS_STATE_SHIFT    0u
#define ACG_GLB_QCH_STATUS_STATE_MASK     0x00000007u
#define ACG_GLB_QCH_STATUS_STATE_Q_RUN      0u
#define ACG_GLB_QCH_STATUS_STATE_Q_REQUEST  1u
#define ACG_GLB_QCH_STATUS_STATE_Q_STOPPED  2u
#define ACG_GLB_QCH_STATUS_STATE_Q_EXIT     3u
#define ACG_GLB_QCH_STATUS_STATE_Q_DENIED   4u
#define ACG_GLB_QCH_STATUS_STATE_Q_CONTINUE 5u
#define ACG_GLB_QCH_STATUS_QREQN_SHIFT    3u
#define ACG_GLB_QCH_STATUS_QREQN_MASK     0x00000008u
#define ACG_GLB_QCH_STATUS_QACCEPTN_SHIFT 4u
#define ACG_GLB_QCH_STATUS_QACCEPTN_MASK  0x00000010u
#define ACG_GLB_QCH_STATUS_QDENY_SHIFT    5u
#define ACG_GLB_QCH_STATUS_QDENY_MASK     0x00000020u
#define ACG_GLB_QCH_STATUS_QACTIVE_SHIFT  6u
#define ACG_GLB_QCH_STATUS_QACTIVE_MASK   0x00000040u
#define ACG_GLB_QCH_STATUS_QUIESCE_SHIFT  7u
#define ACG_GLB_QCH_STATUS_QUIESCE_MASK   0x00000080u
#define ACG_GLB_QCH_STATUS_DMA_QUIESCE_SHIFT 8u
#define ACG_GLB_QCH_STATUS_DMA_QUIESCE_MASK  0x00000100u
#define ACG_GLB_QCH_STATUS_CORE_DONE_SHIFT   9u
#define ACG_GLB_QCH_STATUS_CORE_DONE_MASK    0x00000200u
#define ACG_GLB_QCH_STATUS_DMA_IDLE_SHIFT    10u
#define ACG_GLB_QCH_STATUS_DMA_IDLE_MASK     0x00000400u
#define ACG_GLB_QCH_STATUS_JOB_RUNNING_SHIFT 11u
#define ACG_GLB_QCH_STATUS_JOB_RUNNING_MASK  0x00000800u
#define ACG_GLB_QCH_STATUS_DENY_CAUSE_SHIFT  12u
#define ACG_GLB_QCH_STATUS_DENY_CAUSE_MASK   0x00003000u
#define ACG_GLB_QCH_STATUS_DENY_CAUSE_NONE      0u
#define ACG_GLB_QCH_STATUS_DENY_CAUSE_JOB       1u
#define ACG_GLB_QCH_STATUS_DENY_CAUSE_RING_FULL 2u
#define ACG_GLB_QCH_STATUS_DENY_CAUSE_TIMEOUT   3u

#define ACG_GLB_QCH_DENY_COUNT             0x018u /* RO */
#define ACG_GLB_QCH_DENY_COUNT_RESET       0x00000000u
#define ACG_GLB_QCH_DENY_COUNT_COUNT_SHIFT 0u
#define ACG_GLB_QCH_DENY_COUNT_COUNT_MASK  0x0000FFFFu

/* Q-Channel quiesce settings and counters. Write QCH_CTRL before lowering QREQn. */
#define ACG_GLB_QCH_CTRL             0x01Cu /* RW */
#define ACG_GLB_QCH_CTRL_RESET       0x00000000u
#define ACG_GLB_QCH_CTRL_ABORT_SHIFT 0u
#define ACG_GLB_QCH_CTRL_ABORT_MASK  0x00000001u

#define ACG_GLB_QCH_TMO             0x020u /* RW */
#define ACG_GLB_QCH_TMO_RESET       0x00100000u
#define ACG_GLB_QCH_TMO_TMO_SHIFT   0u
#define ACG_GLB_QCH_TMO_TMO_MASK    0x00FFFFFFu

#define ACG_GLB_QCH_ACC_COUNT             0x024u /* RO */
#define ACG_GLB_QCH_ACC_COUNT_RESET       0x00000000u
#define ACG_GLB_QCH_ACC_COUNT_COUNT_SHIFT 0u
#define ACG_GLB_QCH_ACC_COUNT_COUNT_MASK  0x0000FFFFu

#define ACG_GLB_QCH_REQ_CYCLES              0x028u /* RO */
#define ACG_GLB_QCH_REQ_CYCLES_RESET        0x00000000u
#define ACG_GLB_QCH_REQ_CYCLES_CYCLES_SHIFT 0u
#define ACG_GLB_QCH_REQ_CYCLES_CYCLES_MASK  0x00FFFFFFu

/* Actual state of the DMA's clock gates: a clear of CG_EN.DMA takes effect once the DMA is
 * idle, and a record opens the gates again (power chapter, DMA gate). */
#define ACG_GLB_CG_STATUS                   0x02Cu /* RO */
#define ACG_GLB_CG_STATUS_RESET             0x00000003u
#define ACG_GLB_CG_STATUS_DMA_ON_SHIFT      0u
#define ACG_GLB_CG_STATUS_DMA_ON_MASK       0x00000001u
#define ACG_GLB_CG_STATUS_DMA_CORE_ON_SHIFT 1u
#define ACG_GLB_CG_STATUS_DMA_CORE_ON_MASK  0x00000002u

/* ======================================================================================
 * Bus domain: interrupt controller (0x00100)
 * The bit fields below are those of IRQ_STATUS, IRQ_ENABLE, IRQ_PENDING and IRQ_SET.
 * ====================================================================================== */
#define ACG_IRQ_BASE 0x00100u

#define ACG_IRQ_STATUS        0x000u /* W1C */
#define ACG_IRQ_STATUS_RESET  0x00000000u
#define ACG_IRQ_ENABLE        0x004u /* RW */
#define ACG_IRQ_ENABLE_RESET  0x00000000u
#define ACG_IRQ_PENDING       0x008u /* RO */
#define ACG_IRQ_PENDING_RESET 0x00000000u
#define ACG_IRQ_SET           0x00Cu /* W1S */
#define ACG_IRQ_SET_RESET     0x00000000u
#define ACG_IRQ_LINES         0x010u /* RO */
#define ACG_IRQ_LINES_RESET   0x00000000u
#define ACG_IRQ_LINES_LINES_SHIFT 0u
#define ACG_IRQ_LINES_LINES_MASK  0x0000000Fu

#define ACG_IRQ_JOB_DONE_SHIFT     0u
#define ACG_IRQ_JOB_DONE_MASK      0x00000001u
#define ACG_IRQ_RING_THRESH_SHIFT  4u
#define ACG_IRQ_RING_THRESH_MASK   0x000000F0u
#define ACG_IRQ_LOCK_CHANGE_SHIFT  8u
#define ACG_IRQ_LOCK_CHANGE_MASK   0x00000100u
#define ACG_IRQ_RING_ERR_SHIFT     16u
#define ACG_IRQ_RING_ERR_MASK      0x000F0000u
#define ACG_IRQ_FE_DROP_SHIFT      20u
#define ACG_IRQ_FE_DROP_MASK       0x00F00000u
#define ACG_IRQ_CHAN_OVERRUN_SHIFT 24u
#define ACG_IRQ_CHAN_OVERRUN_MASK  0x01000000u
#define ACG_IRQ_SBUF_OVERRUN_SHIFT 25u
#define ACG_IRQ_SBUF_OVERRUN_MASK  0x02000000u
#define ACG_IRQ_REC_DROP_SHIFT     26u
#define ACG_IRQ_REC_DROP_MASK      0x04000000u
#define ACG_IRQ_JOB_ERR_SHIFT      27u
#define ACG_IRQ_JOB_ERR_MASK       0x08000000u
#define ACG_IRQ_FE_INTF_SHIFT      28u
#define ACG_IRQ_FE_INTF_MASK       0xF0000000u
#define ACG_IRQ_DEFINED_MASK       0xFFFF01F1u
#define ACG_IRQ_ERROR_MASK         0xFFFF0000u

/* Interrupt output lines (irq_o index, IRQ_LINES bit) */
#define ACG_IRQ_LINE_JOB_DONE    0u
#define ACG_IRQ_LINE_RING_THRESH 1u
#define ACG_IRQ_LINE_LOCK_CHANGE 2u
#define ACG_IRQ_LINE_ERROR       3u

/* ======================================================================================
 * Bus domain: results DMA (0x01000), global registers and four ring blocks
 * ====================================================================================== */
#define ACG_DMA_BASE 0x01000u

#define ACG_DMA_INFO                   0x000u /* RO */
#define ACG_DMA_INFO_RESET_MAIN        0x08200040u
#define ACG_DMA_INFO_RESET_SMALL       0x08100010u
#define ACG_DMA_INFO_STAGE_BEATS_SHIFT 0u
#define ACG_DMA_INFO_STAGE_BEATS_MASK  0x0000FFFFu
#define ACG_DMA_INFO_BUF_BEATS_SHIFT   16u
#define ACG_DMA_INFO_BUF_BEATS_MASK    0x00FF0000u
#define ACG_DMA_INFO_OUT_MAX_SHIFT     24u
#define ACG_DMA_INFO_OUT_MAX_MASK      0xFF000000u

#define ACG_DMA_STATUS               0x004u /* RO */
#define ACG_DMA_STATUS_RESET         0x00000001u
#define ACG_DMA_STATUS_IDLE_SHIFT    0u
#define ACG_DMA_STATUS_IDLE_MASK     0x00000001u
#define ACG_DMA_STATUS_QUIESCE_SHIFT 1u
#define ACG_DMA_STATUS_QUIESCE_MASK  0x00000002u
#define ACG_DMA_STATUS_DRAINED_SHIFT 2u
#define ACG_DMA_STATUS_DRAINED_MASK  0x00000004u
#define ACG_DMA_STATUS_RUN_SHIFT     4u
#define ACG_DMA_STATUS_RUN_MASK      0x000000F0u
#define ACG_DMA_STATUS_STOP_SHIFT    8u
#define ACG_DMA_STATUS_STOP_MASK     0x00000F00u

/* Rings (acg_pkg::acg_ring_e; also the AXI ID) */
#define ACG_RING_EPOCH 0u
#define ACG_RING_ACQ   1u
#define ACG_RING_MAP   2u
#define ACG_RING_SNAP  3u

/* Ring r block */
#define ACG_RING_BASE(r) (0x01100u + 0x40u * (uint32_t)(r))

#define ACG_RING_CTRL               0x00u /* RW */
#define ACG_RING_CTRL_RESET         0x00000000u
#define ACG_RING_CTRL_EN_SHIFT      0u
#define ACG_RING_CTRL_EN_MASK       0x00000001u
#define ACG_RING_CTRL_RESTART_SHIFT 1u
#define ACG_RING_CTRL_RESTART_MASK  0x00000002u

#define ACG_RING_STATUS                   0x04u /* RO */
#define ACG_RING_STATUS_RESET             0x00000000u
#define ACG_RING_STATUS_STATE_SHIFT       0u
#define ACG_RING_STATUS_STATE_MASK        0x00000003u
#define ACG_RING_STATUS_STATE_OFF         0u
#define ACG_RING_STATUS_STATE_RUN         1u
#define ACG_RING_STATUS_STATE_DRAIN       2u
#define ACG_RING_STATUS_STATE_STOP        3u
#define ACG_RING_STATUS_BUSY_SHIFT        2u
#define ACG_RING_STATUS_BUSY_MASK         0x00000004u
#define ACG_RING_STATUS_ERR_SHIFT         3u
#define ACG_RING_STATUS_ERR_MASK          0x00000008u
#define ACG_RING_STATUS_OUTSTANDING_SHIFT 8u
#define ACG_RING_STATUS_OUTSTANDING_MASK  0x00000F00u

#define ACG_RING_BASE_LO            0x08u /* RW* (state OFF) */
#define ACG_RING_BASE_LO_RESET      0x00000000u
#define ACG_RING_BASE_LO_BASE_SHIFT 12u
#define ACG_RING_BASE_LO_BASE_MASK  0xFFFFF000u

#define ACG_RING_BASE_HI            0x0Cu /* RW* (state OFF) */
#define ACG_RING_BASE_HI_RESET      0x00000000u
#define ACG_RING_BASE_HI_BASE_SHIFT 0u
#define ACG_RING_BASE_HI_BASE_MASK  0x000000FFu

#define ACG_RING_SIZE                 0x10u /* RW* (state OFF) */
#define ACG_RING_SIZE_RESET           0x0000000Cu
#define ACG_RING_SIZE_SIZE_LOG2_SHIFT 0u
#define ACG_RING_SIZE_SIZE_LOG2_MASK  0x0000001Fu
#define ACG_RING_SIZE_LOG2_MIN        12u
#define ACG_RING_SIZE_LOG2_MAX        24u

#define ACG_RING_WR_IDX           0x14u /* RW* (state OFF) */
#define ACG_RING_WR_IDX_RESET     0x00000000u
#define ACG_RING_WR_IDX_IDX_SHIFT 0u
#define ACG_RING_WR_IDX_IDX_MASK  0x00FFFFF0u

#define ACG_RING_RD_IDX           0x18u /* RW */
#define ACG_RING_RD_IDX_RESET     0x00000000u
#define ACG_RING_RD_IDX_IDX_SHIFT 0u
#define ACG_RING_RD_IDX_IDX_MASK  0x00FFFFF0u

#define ACG_RING_BURST           0x1Cu /* RW */
#define ACG_RING_BURST_RESET     0x01000010u
#define ACG_RING_BURST_LEN_SHIFT 0u
#define ACG_RING_BURST_LEN_MASK  0x0000001Fu
#define ACG_RING_BURST_TMO_SHIFT 16u
#define ACG_RING_BURST_TMO_MASK  0xFFFF0000u
#define ACG_RING_BURST_LEN_MAX   16u

#define ACG_RING_IRQ_COUNT             0x20u /* RW */
#define ACG_RING_IRQ_COUNT_RESET       0x00000001u
#define ACG_RING_IRQ_COUNT_COUNT_SHIFT 0u
#define ACG_RING_IRQ_COUNT_COUNT_MASK  0x0000FFFFu

#define ACG_RING_IRQ_TMO           0x24u /* RW */
#define ACG_RING_IRQ_TMO_RESET     0x00000000u
#define ACG_RING_IRQ_TMO_TMO_SHIFT 0u
#define ACG_RING_IRQ_TMO_TMO_MASK  0x00FFFFFFu

#define ACG_RING_ERR_LO       0x28u /* RO */
#define ACG_RING_ERR_LO_RESET 0x00000000u

#define ACG_RING_ERR_HI              0x2Cu /* RO */
#define ACG_RING_ERR_HI_RESET        0x00000000u
#define ACG_RING_ERR_HI_ADDR_SHIFT   0u
#define ACG_RING_ERR_HI_ADDR_MASK    0x000000FFu
#define ACG_RING_ERR_HI_RESP_SHIFT   16u
#define ACG_RING_ERR_HI_RESP_MASK    0x00030000u
#define ACG_RING_ERR_HI_RESP_SLVERR  2u
#define ACG_RING_ERR_HI_RESP_DECERR  3u
#define ACG_RING_ERR_HI_VALID_SHIFT  31u
#define ACG_RING_ERR_HI_VALID_MASK   0x80000000u

#define ACG_RING_DROP             0x30u /* RO */
#define ACG_RING_DROP_RESET       0x00000000u
#define ACG_RING_DROP_STAGE_SHIFT 0u
#define ACG_RING_DROP_STAGE_MASK  0x0000FFFFu
#define ACG_RING_DROP_RING_SHIFT  16u
#define ACG_RING_DROP_RING_MASK   0xFFFF0000u

#define ACG_RING_COMMIT       0x34u /* RO */
#define ACG_RING_COMMIT_RESET 0x00000000u

/* The hardware leaves one beat unwritten before RD_IDX and accepts a record only with
 * MAX_REC + 1 beats free (results DMA, sections 6 and 7). */
#define ACG_RING_REC_MAX_BEATS 16u

/* ======================================================================================
 * Sample domain: front-end port p (0x10000 + 0x1000 p)
 * ====================================================================================== */
#define ACG_FE_BASE(p) (0x10000u + 0x1000u * (uint32_t)(p))

#define ACG_FE_CTRL                0x000u /* RW */
#define ACG_FE_CTRL_RESET_MAIN     0x00000000u
#define ACG_FE_CTRL_RESET_SMALL    0x00000002u
#define ACG_FE_CTRL_EN_SHIFT       0u
#define ACG_FE_CTRL_EN_MASK        0x00000001u
#define ACG_FE_CTRL_FMT2_SHIFT     1u
#define ACG_FE_CTRL_FMT2_MASK      0x00000002u
#define ACG_FE_CTRL_MIX_EN_SHIFT   2u
#define ACG_FE_CTRL_MIX_EN_MASK    0x00000004u
#define ACG_FE_CTRL_BLANK_EN_SHIFT 3u
#define ACG_FE_CTRL_BLANK_EN_MASK  0x00000008u

#define ACG_FE_CMD               0x004u /* WO */
#define ACG_FE_CMD_APPLY_SHIFT   0u
#define ACG_FE_CMD_APPLY_MASK    0x00000001u
#define ACG_FE_CMD_CLR_CNT_SHIFT 1u
#define ACG_FE_CMD_CLR_CNT_MASK  0x00000002u
#define ACG_FE_CMD_DUMP_SHIFT    2u
#define ACG_FE_CMD_DUMP_MASK     0x00000004u

#define ACG_FE_STATUS                  0x008u /* RO */
#define ACG_FE_STATUS_RESET_MAIN       0x00201008u
#define ACG_FE_STATUS_RESET_SMALL      0x00200800u
#define ACG_FE_STATUS_RUN_SHIFT        0u
#define ACG_FE_STATUS_RUN_MASK         0x00000001u
#define ACG_FE_STATUS_APPLY_BUSY_SHIFT 1u
#define ACG_FE_STATUS_APPLY_BUSY_MASK  0x00000002u
#define ACG_FE_STATUS_FIFO_FULL_SHIFT  2u
#define ACG_FE_STATUS_FIFO_FULL_MASK   0x00000004u
#define ACG_FE_STATUS_FMT4_OK_SHIFT    3u
#define ACG_FE_STATUS_FMT4_OK_MASK     0x00000008u
#define ACG_FE_STATUS_P_SHIFT          8u
#define ACG_FE_STATUS_P_MASK           0x0000FF00u
#define ACG_FE_STATUS_MAX_DECIM_SHIFT  16u
#define ACG_FE_STATUS_MAX_DECIM_MASK   0x00FF0000u

#define ACG_FE_DECIM         0x00Cu /* RW (static) */
#define ACG_FE_DECIM_RESET   0x00000004u
#define ACG_FE_DECIM_D_SHIFT 0u
#define ACG_FE_DECIM_D_MASK  0x0000003Fu
#define ACG_FE_DECIM_D_MIN   4u

#define ACG_FE_NCO_FREQ         0x010u /* RW (dynamic) */
#define ACG_FE_NCO_FREQ_RESET   0x00000000u
#define ACG_FE_NCO_FREQ_F_SHIFT 0u
#define ACG_FE_NCO_FREQ_F_MASK  0xFFFFFFFFu

#define ACG_FE_BLANK_THR           0x014u /* RW (dynamic) */
#define ACG_FE_BLANK_THR_RESET     0x000003FFu
#define ACG_FE_BLANK_THR_THR_SHIFT 0u
#define ACG_FE_BLANK_THR_THR_MASK  0x000003FFu

#define ACG_FE_BLANK_EXT           0x018u /* RW (dynamic) */
#define ACG_FE_BLANK_EXT_RESET     0x00000000u
#define ACG_FE_BLANK_EXT_EXT_SHIFT 0u
#define ACG_FE_BLANK_EXT_EXT_MASK  0x0000FFFFu

#define ACG_FE_BLANK_WIN           0x01Cu /* RW (static) */
#define ACG_FE_BLANK_WIN_RESET     0x00000004u
#define ACG_FE_BLANK_WIN_WIN_SHIFT 0u
#define ACG_FE_BLANK_WIN_WIN_MASK  0x00000007u
#define ACG_FE_BLANK_WIN_WIN_MAX   4u

#define ACG_FE_GAIN             0x020u /* RW (dynamic) */
#define ACG_FE_GAIN_RESET       0x00000001u
#define ACG_FE_GAIN_GAIN_SHIFT  0u
#define ACG_FE_GAIN_GAIN_MASK   0x000000FFu
#define ACG_FE_GAIN_SHIFT_SHIFT 8u
#define ACG_FE_GAIN_SHIFT_MASK  0x00001F00u

#define ACG_FE_APPLY_IDX       0x024u /* RO */
#define ACG_FE_APPLY_IDX_RESET 0x00000000u

#define ACG_FE_AGC_IN_WIN          0x028u /* RW (static) */
#define ACG_FE_AGC_IN_WIN_RESET    0x00001000u
#define ACG_FE_AGC_IN_WIN_N_SHIFT  0u
#define ACG_FE_AGC_IN_WIN_N_MASK   0x0000FFFFu

#define ACG_FE_AGC_OUT_WIN         0x02Cu /* RW (static) */
#define ACG_FE_AGC_OUT_WIN_RESET   0x00000400u
#define ACG_FE_AGC_OUT_WIN_N_SHIFT 0u
#define ACG_FE_AGC_OUT_WIN_N_MASK  0x0000FFFFu

#define ACG_FE_AGC_IN_CNT        0x030u /* RO */
#define ACG_FE_AGC_IN_CNT_RESET  0x00000000u
#define ACG_FE_AGC_OUT_CNT       0x034u /* RO */
#define ACG_FE_AGC_OUT_CNT_RESET 0x00000000u
#define ACG_FE_CNT_BLANK         0x040u /* RO */
#define ACG_FE_CNT_BLANK_RESET   0x00000000u
#define ACG_FE_CNT_SAT_I         0x044u /* RO */
#define ACG_FE_CNT_SAT_I_RESET   0x00000000u
#define ACG_FE_CNT_SAT_Q         0x048u /* RO */
#define ACG_FE_CNT_SAT_Q_RESET   0x00000000u
#define ACG_FE_CNT_DROP          0x04Cu /* RO */
#define ACG_FE_CNT_DROP_RESET    0x00000000u
#define ACG_FE_CNT_WORD          0x050u /* RO */
#define ACG_FE_CNT_WORD_RESET    0x00000000u

/* Interference mitigation (front-end chapter, sections 16 .. 20). A write of a value outside
 * a field's range (the _MIN and _MAX macros below) answers SLVERR and changes nothing; the
 * static registers (MON_CTRL, MON_INT, DET_RATIO, JAM_CTRL) are written only while
 * CTRL.EN = 0 (SLVERR otherwise). Ratios are unsigned with 4 fractional bits (16 = 1.0). */
#define ACG_FE_NOTCH_CFG            0x054u /* RW (dynamic) */
#define ACG_FE_NOTCH_CFG_RESET      0x00000C08u
#define ACG_FE_NOTCH_CFG_K_SHIFT    0u
#define ACG_FE_NOTCH_CFG_K_MASK     0x0000000Fu
#define ACG_FE_NOTCH_CFG_K_MIN      2u
#define ACG_FE_NOTCH_CFG_K_MAX      12u
#define ACG_FE_NOTCH_CFG_STEP_SHIFT 8u
#define ACG_FE_NOTCH_CFG_STEP_MASK  0x00001F00u
#define ACG_FE_NOTCH_CFG_STEP_MAX   24u

#define ACG_FE_ENG_RATIO           0x058u /* RW (dynamic) */
#define ACG_FE_ENG_RATIO_RESET     0x00000200u
#define ACG_FE_ENG_RATIO_THR_SHIFT 0u
#define ACG_FE_ENG_RATIO_THR_MASK  0x0000FFFFu

#define ACG_FE_REL_RATIO           0x05Cu /* RW (dynamic) */
#define ACG_FE_REL_RATIO_RESET     0x00000100u
#define ACG_FE_REL_RATIO_THR_SHIFT 0u
#define ACG_FE_REL_RATIO_THR_MASK  0x0000FFFFu

#define ACG_FE_HYST_CNT               0x060u /* RW (dynamic) */
#define ACG_FE_HYST_CNT_RESET         0x00000302u
#define ACG_FE_HYST_CNT_ENG_CNT_SHIFT 0u
#define ACG_FE_HYST_CNT_ENG_CNT_MASK  0x0000000Fu
#define ACG_FE_HYST_CNT_REL_CNT_SHIFT 8u
#define ACG_FE_HYST_CNT_REL_CNT_MASK  0x00000F00u
#define ACG_FE_HYST_CNT_CNT_MIN       1u

#define ACG_FE_MON_CTRL           0x064u /* RW (static) */
#define ACG_FE_MON_CTRL_RESET     0x00000020u
#define ACG_FE_MON_CTRL_EN_SHIFT  0u
#define ACG_FE_MON_CTRL_EN_MASK   0x00000001u
#define ACG_FE_MON_CTRL_AVG_SHIFT 4u
#define ACG_FE_MON_CTRL_AVG_MASK  0x00000070u
#define ACG_FE_MON_CTRL_AVG_MAX   4u

/* Monitor repetition interval R in sample cycles: a multiple of ACG_FE_MON_INT_R_STEP from
 * the configuration's minimum (the monitor's transform time, front-end chapter, section
 * 17.1) to ACG_FE_MON_INT_R_MAX */
#define ACG_FE_MON_INT             0x068u /* RW (static) */
#define ACG_FE_MON_INT_RESET       0x00010000u
#define ACG_FE_MON_INT_R_SHIFT     0u
#define ACG_FE_MON_INT_R_MASK      0x00FFFFFFu
#define ACG_FE_MON_INT_R_STEP      32u
#define ACG_FE_MON_INT_R_MIN_MAIN  5632u
#define ACG_FE_MON_INT_R_MIN_SMALL 1536u
#define ACG_FE_MON_INT_R_MAX       0x00FFFFE0u

#define ACG_FE_DET_RATIO           0x06Cu /* RW (static) */
#define ACG_FE_DET_RATIO_RESET     0x00000100u
#define ACG_FE_DET_RATIO_THR_SHIFT 0u
#define ACG_FE_DET_RATIO_THR_MASK  0x0000FFFFu

#define ACG_FE_MON_CNT           0x070u /* RO */
#define ACG_FE_MON_CNT_RESET     0x00000000u
#define ACG_FE_MON_RES_CNT       0x074u /* RO */
#define ACG_FE_MON_RES_CNT_RESET 0x00000000u

/* Bin read by MON_BIN: 0 .. N-1 (N = 256 main, 64 small: INTF_STAT.L) */
#define ACG_FE_MON_IDX         0x078u /* RW */
#define ACG_FE_MON_IDX_RESET   0x00000000u
#define ACG_FE_MON_IDX_K_SHIFT 0u
#define ACG_FE_MON_IDX_K_MASK  0x000003FFu

/* P[MON_IDX] of the result RAM, answered in the third cycle; the RAM is not reset, so the
 * value is undefined until the first group completes (MON_RES_CNT > 0) */
#define ACG_FE_MON_BIN         0x07Cu /* RO */
#define ACG_FE_MON_BIN_P_SHIFT 0u
#define ACG_FE_MON_BIN_P_MASK  0x1FFFFFFFu

#define ACG_FE_DET_FLOOR             0x080u /* RO */
#define ACG_FE_DET_FLOOR_RESET       0x00000000u
#define ACG_FE_DET_FLOOR_FLOOR_SHIFT 0u
#define ACG_FE_DET_FLOOR_FLOOR_MASK  0x1FFFFFFFu

#define ACG_FE_DET_STAT            0x084u /* RO */
#define ACG_FE_DET_STAT_RESET      0x00000000u
#define ACG_FE_DET_STAT_NUM_SHIFT  0u
#define ACG_FE_DET_STAT_NUM_MASK   0x00000007u
#define ACG_FE_DET_STAT_NDET_SHIFT 4u
#define ACG_FE_DET_STAT_NDET_MASK  0x00000070u

/* Detector entry i (DET0 .. DET3, i < ACG_FE_DET_ENTRIES), in decreasing power */
#define ACG_FE_DET_ENTRIES              4u
#define ACG_FE_DET_ENTRY(i)             (0x088u + 4u * (uint32_t)(i)) /* RO */
#define ACG_FE_DET_ENTRY_RESET          0x00000000u
#define ACG_FE_DET_ENTRY_BIN_SHIFT      0u
#define ACG_FE_DET_ENTRY_BIN_MASK       0x000003FFu
#define ACG_FE_DET_ENTRY_VALID_SHIFT    14u
#define ACG_FE_DET_ENTRY_VALID_MASK     0x00004000u
#define ACG_FE_DET_ENTRY_DETECTED_SHIFT 15u
#define ACG_FE_DET_ENTRY_DETECTED_MASK  0x00008000u
#define ACG_FE_DET_ENTRY_RATIO_SHIFT    16u
#define ACG_FE_DET_ENTRY_RATIO_MASK     0xFFFF0000u

#define ACG_FE_JAM_CTRL             0x098u /* RW (static) */
#define ACG_FE_JAM_CTRL_RESET       0x00040200u
#define ACG_FE_JAM_CTRL_EN_SHIFT    0u
#define ACG_FE_JAM_CTRL_EN_MASK     0x00000001u
#define ACG_FE_JAM_CTRL_RATIO_SHIFT 4u
#define ACG_FE_JAM_CTRL_RATIO_MASK  0x00000FF0u
#define ACG_FE_JAM_CTRL_TC_SHIFT    16u
#define ACG_FE_JAM_CTRL_TC_MASK     0x000F0000u

#define ACG_FE_JAM_E             0x09Cu /* RO */
#define ACG_FE_JAM_E_RESET       0x00000000u
#define ACG_FE_JAM_E_E_SHIFT     0u
#define ACG_FE_JAM_E_E_MASK      0x01FFFFFFu
#define ACG_FE_JAM_REF           0x0A0u /* RO */
#define ACG_FE_JAM_REF_RESET     0x00000000u
#define ACG_FE_JAM_REF_REF_SHIFT 0u
#define ACG_FE_JAM_REF_REF_MASK  0x01FFFFFFu

/* Interference causes: sticky, write 1 to clear; INTF_MASK selects those that pulse the
 * port's IRQ_STATUS.FE_INTF bit */
#define ACG_FE_INTF_CAUSE               0x0A4u /* W1C */
#define ACG_FE_INTF_CAUSE_RESET         0x00000000u
#define ACG_FE_INTF_CAUSE_ENGAGE_SHIFT  0u
#define ACG_FE_INTF_CAUSE_ENGAGE_MASK   0x00000001u
#define ACG_FE_INTF_CAUSE_RELEASE_SHIFT 1u
#define ACG_FE_INTF_CAUSE_RELEASE_MASK  0x00000002u
#define ACG_FE_INTF_CAUSE_DETECT_SHIFT  2u
#define ACG_FE_INTF_CAUSE_DETECT_MASK   0x00000004u
#define ACG_FE_INTF_CAUSE_JAM_SHIFT     3u
#define ACG_FE_INTF_CAUSE_JAM_MASK      0x00000008u
#define ACG_FE_INTF_CAUSE_NSAT_SHIFT    4u
#define ACG_FE_INTF_CAUSE_NSAT_MASK     0x00000010u

#define ACG_FE_INTF_MASK              0x0A8u /* RW */
#define ACG_FE_INTF_MASK_RESET        0x0000001Fu
#define ACG_FE_INTF_MASK_CAUSES_SHIFT 0u
#define ACG_FE_INTF_MASK_CAUSES_MASK  0x0000001Fu

#define ACG_FE_INTF_STAT                 0x0ACu /* RO */
#define ACG_FE_INTF_STAT_RESET_MAIN      0x00820000u
#define ACG_FE_INTF_STAT_RESET_SMALL     0x00610000u
#define ACG_FE_INTF_STAT_ENGAGED_SHIFT   0u
#define ACG_FE_INTF_STAT_ENGAGED_MASK    0x0000000Fu
#define ACG_FE_INTF_STAT_JAM_NOW_SHIFT   8u
#define ACG_FE_INTF_STAT_JAM_NOW_MASK    0x00000100u
#define ACG_FE_INTF_STAT_DUMP_BUSY_SHIFT 9u
#define ACG_FE_INTF_STAT_DUMP_BUSY_MASK  0x00000200u
#define ACG_FE_INTF_STAT_NOTCHES_SHIFT   16u
#define ACG_FE_INTF_STAT_NOTCHES_MASK    0x00070000u
#define ACG_FE_INTF_STAT_L_SHIFT         20u
#define ACG_FE_INTF_STAT_L_MASK          0x00F00000u

#define ACG_FE_CNT_NSAT       0x0B0u /* RO */
#define ACG_FE_CNT_NSAT_RESET 0x00000000u
#define ACG_FE_DUMP_CNT       0x0B4u /* RO */
#define ACG_FE_DUMP_CNT_RESET 0x00000000u

/* Notch j, j < INTF_STAT.NOTCHES (2 main, 1 small; offsets 0x180 .. 0x1BF, at most
 * ACG_FE_NOTCH_MAX notches; a notch that does not exist answers SLVERR) */
#define ACG_FE_NOTCH_MAX              4u
#define ACG_FE_NOTCH_CTRL(j)          (0x180u + 0x10u * (uint32_t)(j)) /* RW (dynamic) */
#define ACG_FE_NOTCH_CTRL_RESET       0x00000004u
#define ACG_FE_NOTCH_CTRL_MODE_SHIFT  0u
#define ACG_FE_NOTCH_CTRL_MODE_MASK   0x00000003u
#define ACG_FE_NOTCH_CTRL_MODE_OFF    0u
#define ACG_FE_NOTCH_CTRL_MODE_FORCE  1u
#define ACG_FE_NOTCH_CTRL_MODE_AUTO   2u
#define ACG_FE_NOTCH_CTRL_TRACK_SHIFT 2u
#define ACG_FE_NOTCH_CTRL_TRACK_MASK  0x00000004u

#define ACG_FE_NOTCH_FREQ(j)      (0x184u + 0x10u * (uint32_t)(j)) /* RW (dynamic) */
#define ACG_FE_NOTCH_FREQ_RESET   0x00000000u
#define ACG_FE_NOTCH_FREQ_F_SHIFT 0u
#define ACG_FE_NOTCH_FREQ_F_MASK  0xFFFFFFFFu

#define ACG_FE_NOTCH_STAT(j)            (0x188u + 0x10u * (uint32_t)(j)) /* RO */
#define ACG_FE_NOTCH_STAT_RESET         0x00000000u
#define ACG_FE_NOTCH_STAT_ENGAGED_SHIFT 0u
#define ACG_FE_NOTCH_STAT_ENGAGED_MASK  0x00000001u
#define ACG_FE_NOTCH_STAT_MODE_SHIFT    2u
#define ACG_FE_NOTCH_STAT_MODE_MASK     0x0000000Cu
#define ACG_FE_NOTCH_STAT_ENGC_SHIFT    4u
#define ACG_FE_NOTCH_STAT_ENGC_MASK     0x000000F0u
#define ACG_FE_NOTCH_STAT_RELC_SHIFT    8u
#define ACG_FE_NOTCH_STAT_RELC_MASK     0x00000F00u
#define ACG_FE_NOTCH_STAT_BIN_SHIFT     16u
#define ACG_FE_NOTCH_STAT_BIN_MASK      0x03FF0000u

#define ACG_FE_NOTCH_THETA(j)    (0x18Cu + 0x10u * (uint32_t)(j)) /* RO */
#define ACG_FE_NOTCH_THETA_RESET 0x00000000u

/* AGC histogram bins: component c (0 I, 1 Q), magnitude code m (0 .. 7), count in [15:0] */
#define ACG_FE_HIST_IN(c, m)       (0x100u + 0x20u * (uint32_t)(c) + 4u * (uint32_t)(m)) /* RO */
#define ACG_FE_HIST_IN_RESET       0x00000000u
#define ACG_FE_HIST_OUT(c, m)      (0x140u + 0x20u * (uint32_t)(c) + 4u * (uint32_t)(m)) /* RO */
#define ACG_FE_HIST_OUT_RESET      0x00000000u
#define ACG_FE_HIST_COUNT_SHIFT    0u
#define ACG_FE_HIST_COUNT_MASK     0x0000FFFFu

/* Polyphase filter coefficient row r, tap p (h[r + D p]); RAM, not reset; read
 * sign-extended; accessible only while CTRL.EN = 0 */
#define ACG_FE_COEF(r, p)           (0x800u + 0x40u * (uint32_t)(r) + 4u * (uint32_t)(p)) /* RW */
#define ACG_FE_COEF_VALUE_SHIFT     0u
#define ACG_FE_COEF_VALUE_MASK      0x00000FFFu

/* ======================================================================================
 * Sample domain: sample time base and time capture (0x18000)
 * ====================================================================================== */
#define ACG_TB_BASE 0x18000u

#define ACG_TB_TIME_LO       0x000u /* RO (live count, no reset value) */
#define ACG_TB_TIME_HI       0x004u /* RO (live count, no reset value) */
#define ACG_TB_CAP_LO        0x008u /* RO */
#define ACG_TB_CAP_LO_RESET  0x00000000u
#define ACG_TB_CAP_HI        0x00Cu /* RO */
#define ACG_TB_CAP_HI_RESET  0x00000000u
#define ACG_TB_CAP_CNT       0x010u /* RO */
#define ACG_TB_CAP_CNT_RESET 0x00000000u

/* ======================================================================================
 * Core domain: sample buffer (0x20000), global registers and band blocks
 * ====================================================================================== */
#define ACG_SBUF_BASE 0x20000u

#define ACG_SBUF_CONFIG                  0x000u /* RO */
#define ACG_SBUF_CONFIG_RESET_MAIN       0x00084D4Cu
#define ACG_SBUF_CONFIG_RESET_SMALL      0x00080B31u
#define ACG_SBUF_CONFIG_BANDS_SHIFT      0u
#define ACG_SBUF_CONFIG_BANDS_MASK       0x00000007u
#define ACG_SBUF_CONFIG_SMP4_SHIFT       3u
#define ACG_SBUF_CONFIG_SMP4_MASK        0x00000008u
#define ACG_SBUF_CONFIG_READERS_SHIFT    4u
#define ACG_SBUF_CONFIG_READERS_MASK     0x000000F0u
#define ACG_SBUF_CONFIG_LOG2_WORDS_SHIFT 8u
#define ACG_SBUF_CONFIG_LOG2_WORDS_MASK  0x00001F00u
#define ACG_SBUF_CONFIG_LOG2_BANKS_SHIFT 13u
#define ACG_SBUF_CONFIG_LOG2_BANKS_MASK  0x0000E000u
#define ACG_SBUF_CONFIG_PREFETCH_SHIFT   16u
#define ACG_SBUF_CONFIG_PREFETCH_MASK    0x000F0000u

#define ACG_SBUF_RD_BUSY        0x004u /* RO */
#define ACG_SBUF_RD_BUSY_RESET  0x00000000u
#define ACG_SBUF_RD_OVERRUN       0x008u /* W1C */
#define ACG_SBUF_RD_OVERRUN_RESET 0x00000000u
#define ACG_SBUF_RD_OVR_COUNT(r)  (0x040u + 4u * (uint32_t)(r)) /* RO */
#define ACG_SBUF_RD_OVR_COUNT_RESET 0x00000000u

/* Band b block */
#define ACG_SBUF_BAND_BASE(b) (0x20100u + 0x40u * (uint32_t)(b))

#define ACG_SBUF_BAND_WIDX_LO           0x00u /* RO */
#define ACG_SBUF_BAND_WIDX_LO_RESET     0x00000000u
#define ACG_SBUF_BAND_WIDX_HI           0x04u /* RO */
#define ACG_SBUF_BAND_WIDX_HI_RESET     0x00000000u
#define ACG_SBUF_BAND_SEG_SIDX_LO       0x08u /* RO */
#define ACG_SBUF_BAND_SEG_SIDX_LO_RESET 0x00000000u
#define ACG_SBUF_BAND_SEG_SIDX_HI       0x0Cu /* RO */
#define ACG_SBUF_BAND_SEG_SIDX_HI_RESET 0x00000000u
#define ACG_SBUF_BAND_SEG_TIME_LO       0x10u /* RO */
#define ACG_SBUF_BAND_SEG_TIME_LO_RESET 0x00000000u
#define ACG_SBUF_BAND_SEG_TIME_HI       0x14u /* RO */
#define ACG_SBUF_BAND_SEG_TIME_HI_RESET 0x00000000u
#define ACG_SBUF_BAND_DISC_COUNT        0x18u /* RO */
#define ACG_SBUF_BAND_DISC_COUNT_RESET  0x00000000u
#define ACG_SBUF_BAND_HI16_MASK         0x0000FFFFu

#define ACG_SBUF_BAND_TMAP              0x1Cu /* RW */
#define ACG_SBUF_BAND_TMAP_RESET        0x00000001u
#define ACG_SBUF_BAND_TMAP_DECIM_SHIFT  0u
#define ACG_SBUF_BAND_TMAP_DECIM_MASK   0x0000FFFFu
#define ACG_SBUF_BAND_TMAP_GDELAY_SHIFT 16u
#define ACG_SBUF_BAND_TMAP_GDELAY_MASK  0xFFFF0000u

#define ACG_SBUF_BAND_STATUS              0x20u /* RO/W1C */
#define ACG_SBUF_BAND_STATUS_RESET        0x00000000u
#define ACG_SBUF_BAND_STATUS_ACTIVE_SHIFT 0u
#define ACG_SBUF_BAND_STATUS_ACTIVE_MASK  0x00000001u
#define ACG_SBUF_BAND_STATUS_DISC_SHIFT   1u
#define ACG_SBUF_BAND_STATUS_DISC_MASK    0x00000002u

/* ======================================================================================
 * Core domain: snapshot capture (0x21000), in the sample buffer's range
 * ====================================================================================== */
#define ACG_SNAP_BASE 0x21000u

#define ACG_SNAP_CTRL            0x00u /* RW */
#define ACG_SNAP_CTRL_RESET      0x00000000u
#define ACG_SNAP_CTRL_MODE_SHIFT 0u
#define ACG_SNAP_CTRL_MODE_MASK  0x00000003u
#define ACG_SNAP_CTRL_MODE_NOW   0u
#define ACG_SNAP_CTRL_MODE_SIDX  1u
#define ACG_SNAP_CTRL_MODE_TIME  2u
#define ACG_SNAP_CTRL_MODE_TCAP  3u
#define ACG_SNAP_CTRL_BAND_SHIFT 4u
#define ACG_SNAP_CTRL_BAND_MASK  0x00000030u

#define ACG_SNAP_CMD             0x04u /* WO */
#define ACG_SNAP_CMD_START_SHIFT 0u
#define ACG_SNAP_CMD_START_MASK  0x00000001u
#define ACG_SNAP_CMD_ABORT_SHIFT 1u
#define ACG_SNAP_CMD_ABORT_MASK  0x00000002u

#define ACG_SNAP_BLOCKS              0x08u /* RW */
#define ACG_SNAP_BLOCKS_RESET        0x00000000u
#define ACG_SNAP_BLOCKS_BLOCKS_SHIFT 0u
#define ACG_SNAP_BLOCKS_BLOCKS_MASK  0x00FFFFFFu
#define ACG_SNAP_BLOCK_SAMPLES       16u

#define ACG_SNAP_SIDX_LO          0x0Cu /* RW */
#define ACG_SNAP_SIDX_LO_RESET    0x00000000u
#define ACG_SNAP_SIDX_HI          0x10u /* RW */
#define ACG_SNAP_SIDX_HI_RESET    0x00000000u
#define ACG_SNAP_SIDX_HI_SIDX_SHIFT 0u
#define ACG_SNAP_SIDX_HI_SIDX_MASK  0x0000FFFFu
#define ACG_SNAP_TIME_LO          0x14u /* RW */
#define ACG_SNAP_TIME_LO_RESET    0x00000000u
#define ACG_SNAP_TIME_HI          0x18u /* RW */
#define ACG_SNAP_TIME_HI_RESET    0x00000000u

#define ACG_SNAP_STATUS                  0x1Cu /* RO */
#define ACG_SNAP_STATUS_RESET            0x00000000u
#define ACG_SNAP_STATUS_STATE_SHIFT      0u
#define ACG_SNAP_STATUS_STATE_MASK       0x00000003u
#define ACG_SNAP_STATUS_STATE_IDLE       0u
#define ACG_SNAP_STATUS_STATE_ARMED      1u
#define ACG_SNAP_STATUS_STATE_RUNNING    2u
#define ACG_SNAP_STATUS_STATE_DONE       3u
#define ACG_SNAP_STATUS_OVERRUN_SHIFT    8u
#define ACG_SNAP_STATUS_OVERRUN_MASK     0x00000100u
#define ACG_SNAP_STATUS_ABORTED_SHIFT    9u
#define ACG_SNAP_STATUS_ABORTED_MASK     0x00000200u
#define ACG_SNAP_STATUS_DROPPED_SHIFT    10u
#define ACG_SNAP_STATUS_DROPPED_MASK     0x00000400u
#define ACG_SNAP_STATUS_TTAG_VALID_SHIFT 11u
#define ACG_SNAP_STATUS_TTAG_VALID_MASK  0x00000800u
#define ACG_SNAP_STATUS_SNAP_ID_SHIFT    16u
#define ACG_SNAP_STATUS_SNAP_ID_MASK     0x00FF0000u

#define ACG_SNAP_START_LO       0x20u /* RO */
#define ACG_SNAP_START_LO_RESET 0x00000000u
#define ACG_SNAP_START_HI       0x24u /* RO */
#define ACG_SNAP_START_HI_RESET 0x00000000u
#define ACG_SNAP_TTAG_LO        0x28u /* RO */
#define ACG_SNAP_TTAG_LO_RESET  0x00000000u
#define ACG_SNAP_TTAG_HI        0x2Cu /* RO */
#define ACG_SNAP_TTAG_HI_RESET  0x00000000u
#define ACG_SNAP_SAMPLES        0x30u /* RO */
#define ACG_SNAP_SAMPLES_RESET  0x00000000u
#define ACG_SNAP_DROP           0x34u /* RO */
#define ACG_SNAP_DROP_RESET     0x00000000u

/* ======================================================================================
 * Core domain: channel window c (0x40000 + 0x100 c)
 * Offsets 0x040 .. 0x0AC are the shadow bank (CTRL.RD_ACTIVE reads the active bank); they
 * are also the layout of a template (ACG_CHAN_TPL_BASE). 0x0C0 .. 0x0DC are the channel's
 * state, writable in IDLE and OVERRUN only.
 * ====================================================================================== */
#define ACG_CHAN_BASE(c) (0x40000u + 0x100u * (uint32_t)(c))

#define ACG_CHAN_CMD               0x000u /* WO */
#define ACG_CHAN_CMD_CLAIM_SHIFT   0u
#define ACG_CHAN_CMD_CLAIM_MASK    0x00000001u
#define ACG_CHAN_CMD_RELEASE_SHIFT 1u
#define ACG_CHAN_CMD_RELEASE_MASK  0x00000002u
#define ACG_CHAN_CMD_START_SHIFT   2u
#define ACG_CHAN_CMD_START_MASK    0x00000004u
#define ACG_CHAN_CMD_STOP_SHIFT    3u
#define ACG_CHAN_CMD_STOP_MASK     0x00000008u
#define ACG_CHAN_CMD_UPDATE_SHIFT  4u
#define ACG_CHAN_CMD_UPDATE_MASK   0x00000010u

#define ACG_CHAN_CTRL                 0x004u /* RW */
#define ACG_CHAN_CTRL_RESET           0x00000000u
#define ACG_CHAN_CTRL_RD_ACTIVE_SHIFT 0u
#define ACG_CHAN_CTRL_RD_ACTIVE_MASK  0x00000001u

#define ACG_CHAN_STATUS                     0x008u /* RO/W1C */
#define ACG_CHAN_STATUS_RESET               0x00000000u
#define ACG_CHAN_STATUS_OWNER_SHIFT         0u
#define ACG_CHAN_STATUS_OWNER_MASK          0x00000003u
#define ACG_CHAN_STATUS_OWNER_NONE          0u
#define ACG_CHAN_STATUS_OWNER_HOST          1u
#define ACG_CHAN_STATUS_OWNER_HW            2u
#define ACG_CHAN_STATUS_STATE_SHIFT         2u
#define ACG_CHAN_STATUS_STATE_MASK          0x0000001Cu
#define ACG_CHAN_STATUS_STATE_FREE          0u
#define ACG_CHAN_STATUS_STATE_IDLE          1u
#define ACG_CHAN_STATUS_STATE_INIT          2u
#define ACG_CHAN_STATUS_STATE_RUN           3u
#define ACG_CHAN_STATUS_STATE_STOPPING      4u
#define ACG_CHAN_STATUS_STATE_OVERRUN       5u
#define ACG_CHAN_STATUS_UPD_PENDING_SHIFT   5u
#define ACG_CHAN_STATUS_UPD_PENDING_MASK    0x00000020u
#define ACG_CHAN_STATUS_APPLY_SHIFT         6u
#define ACG_CHAN_STATUS_APPLY_MASK          0x00000040u
#define ACG_CHAN_STATUS_GEN_SHIFT           8u
#define ACG_CHAN_STATUS_GEN_MASK            0x00000F00u
#define ACG_CHAN_STATUS_START_ERR_SHIFT     16u
#define ACG_CHAN_STATUS_START_ERR_MASK      0x00010000u
#define ACG_CHAN_STATUS_SHADOW_ERR_SHIFT    17u
#define ACG_CHAN_STATUS_SHADOW_ERR_MASK     0x00020000u
#define ACG_CHAN_STATUS_CFG_ERR_SHIFT       18u
#define ACG_CHAN_STATUS_CFG_ERR_MASK        0x00040000u
#define ACG_CHAN_STATUS_OVERRUN_SHIFT       19u
#define ACG_CHAN_STATUS_OVERRUN_MASK        0x00080000u
#define ACG_CHAN_STATUS_STICKY_MASK         0x000F0000u

#define ACG_CHAN_EPOCH_CNT         0x00Cu /* RO */
#define ACG_CHAN_EPOCH_CNT_RESET   0x00000000u
#define ACG_CHAN_LAST_TAG_LO       0x010u /* RO */
#define ACG_CHAN_LAST_TAG_LO_RESET 0x00000000u
#define ACG_CHAN_LAST_TAG_HI       0x014u /* RO */
#define ACG_CHAN_LAST_TAG_HI_RESET 0x00000000u
#define ACG_CHAN_LAST_TAG_HI_SIDX_SHIFT 0u
#define ACG_CHAN_LAST_TAG_HI_SIDX_MASK  0x0000FFFFu

#define ACG_CHAN_CODE_CFG                0x040u /* RW */
#define ACG_CHAN_CODE_CFG_RESET          0x00000000u
#define ACG_CHAN_CODE_CFG_BAND_SHIFT     0u
#define ACG_CHAN_CODE_CFG_BAND_MASK      0x00000003u
#define ACG_CHAN_CODE_CFG_CODE_SRC_SHIFT 2u
#define ACG_CHAN_CODE_CFG_CODE_SRC_MASK  0x00000004u
#define ACG_CHAN_CODE_CFG_CODE_SRC_LFSR  0u
#define ACG_CHAN_CODE_CFG_CODE_SRC_MEM   1u
#define ACG_CHAN_CODE_CFG_BOC_EN_SHIFT   3u
#define ACG_CHAN_CODE_CFG_BOC_EN_MASK    0x00000008u
#define ACG_CHAN_CODE_CFG_SEC_EN_SHIFT   4u
#define ACG_CHAN_CODE_CFG_SEC_EN_MASK    0x00000010u
#define ACG_CHAN_CODE_CFG_SPACING_SHIFT  5u
#define ACG_CHAN_CODE_CFG_SPACING_MASK   0x000000E0u
#define ACG_CHAN_CODE_CFG_MEM_SLOT_SHIFT 8u
#define ACG_CHAN_CODE_CFG_MEM_SLOT_MASK  0x00003F00u
#define ACG_CHAN_CODE_CFG_SEC_LEN_SHIFT  14u
#define ACG_CHAN_CODE_CFG_SEC_LEN_MASK   0x001FC000u

#define ACG_CHAN_CODE_LEN                0x044u /* RW */
#define ACG_CHAN_CODE_LEN_RESET          0x000003FFu
#define ACG_CHAN_CODE_LEN_LEN_SHIFT      0u
#define ACG_CHAN_CODE_LEN_LEN_MASK       0x00003FFFu

#define ACG_CHAN_EPOCH_CHIPS             0x048u /* RW */
#define ACG_CHAN_EPOCH_CHIPS_RESET       0x000003FFu
#define ACG_CHAN_EPOCH_CHIPS_CHIPS_SHIFT 0u
#define ACG_CHAN_EPOCH_CHIPS_CHIPS_MASK  0x0003FFFFu

#define ACG_CHAN_EPOCH_SAMPLES               0x04Cu /* RW */
#define ACG_CHAN_EPOCH_SAMPLES_RESET         0x00000FFCu
#define ACG_CHAN_EPOCH_SAMPLES_SAMPLES_SHIFT 0u
#define ACG_CHAN_EPOCH_SAMPLES_SAMPLES_MASK  0x00FFFFFFu

/* LFSR k (1, 2): FB and OUT taps, INIT state and SHORT cycle length; bit j - 1 is stage j */
#define ACG_CHAN_L1_TAPS       0x050u /* RW */
#define ACG_CHAN_L1_TAPS_RESET 0x00000000u
#define ACG_CHAN_L1_INIT       0x054u /* RW */
#define ACG_CHAN_L1_INIT_RESET 0x00000000u
#define ACG_CHAN_L2_TAPS       0x058u /* RW */
#define ACG_CHAN_L2_TAPS_RESET 0x00000000u
#define ACG_CHAN_L2_INIT       0x05Cu /* RW */
#define ACG_CHAN_L2_INIT_RESET 0x00000000u
#define ACG_CHAN_LFSR_TAPS_FB_SHIFT    0u
#define ACG_CHAN_LFSR_TAPS_FB_MASK     0x00003FFFu
#define ACG_CHAN_LFSR_TAPS_OUT_SHIFT   16u
#define ACG_CHAN_LFSR_TAPS_OUT_MASK    0x3FFF0000u
#define ACG_CHAN_LFSR_INIT_INIT_SHIFT  0u
#define ACG_CHAN_LFSR_INIT_INIT_MASK   0x00003FFFu
#define ACG_CHAN_LFSR_INIT_SHORT_SHIFT 16u
#define ACG_CHAN_LFSR_INIT_SHORT_MASK  0x3FFF0000u

/* Secondary code, k = 0 .. 3: chip 32 k + i at bit i */
#define ACG_CHAN_SEC_CODE(k)       (0x060u + 4u * (uint32_t)(k)) /* RW */
#define ACG_CHAN_SEC_CODE_RESET    0x00000000u
#define ACG_CHAN_SEC_CODE_WORDS    4u

/* Finger f (f < fingers): tap t (0 .. 3) at [7 t + 6 : 7 t], POS [7 t + 3 : 7 t],
 * WEIGHT [7 t + 6 : 7 t + 4] */
#define ACG_CHAN_FINGER(f)         (0x070u + 4u * (uint32_t)(f)) /* RW */
#define ACG_CHAN_FINGER_RESET      0x00000000u
#define ACG_CHAN_FINGER_MASK       0x0FFFFFFFu
#define ACG_CHAN_FINGER_TAPS       4u
#define ACG_CHAN_FINGER_POS_SHIFT(t)    (7u * (uint32_t)(t))
#define ACG_CHAN_FINGER_POS_MASK(t)     (0x0000000Fu << (7u * (uint32_t)(t)))
#define ACG_CHAN_FINGER_WEIGHT_SHIFT(t) (7u * (uint32_t)(t) + 4u)
#define ACG_CHAN_FINGER_WEIGHT_MASK(t)  (0x00000070u << (7u * (uint32_t)(t)))
#define ACG_CHAN_FINGER_WEIGHT_0      0u
#define ACG_CHAN_FINGER_WEIGHT_P1     1u
#define ACG_CHAN_FINGER_WEIGHT_P2     2u
#define ACG_CHAN_FINGER_WEIGHT_M2     6u
#define ACG_CHAN_FINGER_WEIGHT_M1     7u
#define ACG_CHAN_FINGER_POS_PROMPT    8u

#define ACG_CHAN_LOOP_CTRL                  0x090u /* RW */
#define ACG_CHAN_LOOP_CTRL_RESET            0x00000070u
#define ACG_CHAN_LOOP_CTRL_PROFILE_SHIFT    0u
#define ACG_CHAN_LOOP_CTRL_PROFILE_MASK     0x0000000Fu
#define ACG_CHAN_LOOP_CTRL_PLL_EN_SHIFT     4u
#define ACG_CHAN_LOOP_CTRL_PLL_EN_MASK      0x00000010u
#define ACG_CHAN_LOOP_CTRL_FLL_EN_SHIFT     5u
#define ACG_CHAN_LOOP_CTRL_FLL_EN_MASK      0x00000020u
#define ACG_CHAN_LOOP_CTRL_DLL_EN_SHIFT     6u
#define ACG_CHAN_LOOP_CTRL_DLL_EN_MASK      0x00000040u
#define ACG_CHAN_LOOP_CTRL_FLL_FOLD_SHIFT   7u
#define ACG_CHAN_LOOP_CTRL_FLL_FOLD_MASK    0x00000080u
#define ACG_CHAN_LOOP_CTRL_BANK_MODE_SHIFT  8u
#define ACG_CHAN_LOOP_CTRL_BANK_MODE_MASK   0x00000300u
#define ACG_CHAN_LOOP_CTRL_OVR_CARR_SHIFT   10u
#define ACG_CHAN_LOOP_CTRL_OVR_CARR_MASK    0x00000400u
#define ACG_CHAN_LOOP_CTRL_OVR_CODE_SHIFT   11u
#define ACG_CHAN_LOOP_CTRL_OVR_CODE_MASK    0x00000800u
#define ACG_CHAN_LOOP_CTRL_AID_EN_SHIFT     12u
#define ACG_CHAN_LOOP_CTRL_AID_EN_MASK      0x00001000u
#define ACG_CHAN_LOOP_CTRL_BS_EN_SHIFT      13u
#define ACG_CHAN_LOOP_CTRL_BS_EN_MASK       0x00002000u
#define ACG_CHAN_LOOP_CTRL_SC_EN_SHIFT      14u
#define ACG_CHAN_LOOP_CTRL_SC_EN_MASK       0x00004000u
#define ACG_CHAN_LOOP_CTRL_FL_EN_SHIFT      15u
#define ACG_CHAN_LOOP_CTRL_FL_EN_MASK       0x00008000u
#define ACG_CHAN_LOOP_CTRL_CN0_EN_SHIFT     16u
#define ACG_CHAN_LOOP_CTRL_CN0_EN_MASK      0x00010000u
#define ACG_CHAN_LOOP_CTRL_SYM_EN_SHIFT     17u
#define ACG_CHAN_LOOP_CTRL_SYM_EN_MASK      0x00020000u
#define ACG_CHAN_LOOP_CTRL_FSEL_P_SHIFT     18u
#define ACG_CHAN_LOOP_CTRL_FSEL_P_MASK      0x001C0000u
#define ACG_CHAN_LOOP_CTRL_FSEL_E_SHIFT     21u
#define ACG_CHAN_LOOP_CTRL_FSEL_E_MASK      0x00E00000u
#define ACG_CHAN_LOOP_CTRL_FSEL_L_SHIFT     24u
#define ACG_CHAN_LOOP_CTRL_FSEL_L_MASK      0x07000000u

#define ACG_CHAN_CODE_STEP_NOM        0x094u /* RW */
#define ACG_CHAN_CODE_STEP_NOM_RESET  0x40000000u
#define ACG_CHAN_CAR_AID              0x098u /* RW */
#define ACG_CHAN_CAR_AID_RESET        0x0002A8E5u
#define ACG_CHAN_CAR_AID_RATIO_SHIFT  0u
#define ACG_CHAN_CAR_AID_RATIO_MASK   0x00FFFFFFu
#define ACG_CHAN_IF_FW                0x09Cu /* RW */
#define ACG_CHAN_IF_FW_RESET          0x00000000u
#define ACG_CHAN_AID_FW               0x0A0u /* RW */
#define ACG_CHAN_AID_FW_RESET         0x00000000u
#define ACG_CHAN_AID_DFW              0x0A4u /* RW */
#define ACG_CHAN_AID_DFW_RESET        0x00000000u
#define ACG_CHAN_CARR_FW_HOST         0x0A8u /* RW */
#define ACG_CHAN_CARR_FW_HOST_RESET   0x00000000u
#define ACG_CHAN_CODE_STEP_HOST       0x0ACu /* RW */
#define ACG_CHAN_CODE_STEP_HOST_RESET 0x40000000u

#define ACG_CHAN_SHADOW_FIRST 0x040u
#define ACG_CHAN_SHADOW_LAST  0x0ACu

#define ACG_CHAN_NEXT_SIDX_LO       0x0C0u /* RW* (IDLE, OVERRUN) */
#define ACG_CHAN_NEXT_SIDX_LO_RESET 0x00000000u
#define ACG_CHAN_NEXT_SIDX_HI       0x0C4u /* RW* (IDLE, OVERRUN) */
#define ACG_CHAN_NEXT_SIDX_HI_RESET 0x00000000u
#define ACG_CHAN_NEXT_SIDX_HI_SIDX_SHIFT 0u
#define ACG_CHAN_NEXT_SIDX_HI_SIDX_MASK  0x0000FFFFu
#define ACG_CHAN_CP_FRAC            0x0C8u /* RW* (IDLE, OVERRUN) */
#define ACG_CHAN_CP_FRAC_RESET      0x00000000u
#define ACG_CHAN_CP_POS             0x0CCu /* RW* (IDLE, OVERRUN) */
#define ACG_CHAN_CP_POS_RESET       0x00000000u
#define ACG_CHAN_CP_POS_CP_IDX_SHIFT  0u
#define ACG_CHAN_CP_POS_CP_IDX_MASK   0x00003FFFu
#define ACG_CHAN_CP_POS_SEC_IDX_SHIFT 14u
#define ACG_CHAN_CP_POS_SEC_IDX_MASK  0x001FC000u
#define ACG_CHAN_EP_CHIP            0x0D0u /* RW* (IDLE, OVERRUN) */
#define ACG_CHAN_EP_CHIP_RESET      0x00000000u
#define ACG_CHAN_EP_CHIP_CHIP_SHIFT 0u
#define ACG_CHAN_EP_CHIP_CHIP_MASK  0x0003FFFFu
#define ACG_CHAN_CAR_PHASE          0x0D4u /* RW* (IDLE, OVERRUN) */
#define ACG_CHAN_CAR_PHASE_RESET    0x00000000u
#define ACG_CHAN_CAR_FW             0x0D8u /* RW* (IDLE, OVERRUN) */
#define ACG_CHAN_CAR_FW_RESET       0x00000000u
#define ACG_CHAN_CODE_STEP          0x0DCu /* RW* (IDLE, OVERRUN) */
#define ACG_CHAN_CODE_STEP_RESET    0x00000000u

/* ======================================================================================
 * Core domain: channel unit global block (0x48000) and handover templates
 * ====================================================================================== */
#define ACG_CHAN_GLB_BASE 0x48000u

#define ACG_CHAN_GLB_CHAN_INFO                  0x000u /* RO */
#define ACG_CHAN_GLB_CHAN_INFO_RESET_MAIN       0x0000377Fu
#define ACG_CHAN_GLB_CHAN_INFO_RESET_SMALL      0x00001307u
#define ACG_CHAN_GLB_CHAN_INFO_CHAN_M1_SHIFT    0u
#define ACG_CHAN_GLB_CHAN_INFO_CHAN_M1_MASK     0x000000FFu
#define ACG_CHAN_GLB_CHAN_INFO_FING_M1_SHIFT    8u
#define ACG_CHAN_GLB_CHAN_INFO_FING_M1_MASK     0x00000F00u
#define ACG_CHAN_GLB_CHAN_INFO_TPL_M1_SHIFT     12u
#define ACG_CHAN_GLB_CHAN_INFO_TPL_M1_MASK      0x00003000u

#define ACG_CHAN_GLB_HO_CTRL              0x004u /* RW */
#define ACG_CHAN_GLB_HO_CTRL_RESET        0x00000001u
#define ACG_CHAN_GLB_HO_CTRL_HO_EN_SHIFT  0u
#define ACG_CHAN_GLB_HO_CTRL_HO_EN_MASK   0x00000001u

/* Word j (0 .. 3), bit i: channel 32 j + i. FREE_MASK resets to every existing channel free. */
#define ACG_CHAN_GLB_FREE_MASK(j)   (0x010u + 4u * (uint32_t)(j)) /* RO */
#define ACG_CHAN_GLB_RUN_MASK(j)    (0x020u + 4u * (uint32_t)(j)) /* RO */
#define ACG_CHAN_GLB_RUN_MASK_RESET 0x00000000u
#define ACG_CHAN_GLB_HO_COUNT       0x030u /* RO */
#define ACG_CHAN_GLB_HO_COUNT_RESET 0x00000000u
#define ACG_CHAN_GLB_HO_FAIL        0x034u /* RO */
#define ACG_CHAN_GLB_HO_FAIL_RESET  0x00000000u

/* Template t (t < TPL_M1 + 1): the shadow fields at the channel window's offsets
 * ACG_CHAN_SHADOW_FIRST .. ACG_CHAN_SHADOW_LAST, same reset values */
#define ACG_CHAN_TPL_BASE(t) (0x48100u + 0x100u * (uint32_t)(t))

/* ======================================================================================
 * Core domain: channel scheduler (0x60000)
 * ====================================================================================== */
#define ACG_SCHED_BASE 0x60000u

#define ACG_SCHED_INFO                      0x000u /* RO */
#define ACG_SCHED_INFO_RESET_MAIN           0x0009217Fu
#define ACG_SCHED_INFO_RESET_SMALL          0x00050007u
#define ACG_SCHED_INFO_CHAN_M1_SHIFT        0u
#define ACG_SCHED_INFO_CHAN_M1_MASK         0x000000FFu
#define ACG_SCHED_INFO_LANES_M1_SHIFT       8u
#define ACG_SCHED_INFO_LANES_M1_MASK        0x00000300u
#define ACG_SCHED_INFO_REFRESH_LOG2_SHIFT   12u
#define ACG_SCHED_INFO_REFRESH_LOG2_MASK    0x0000F000u
#define ACG_SCHED_INFO_TREE_LAT_SHIFT       16u
#define ACG_SCHED_INFO_TREE_LAT_MASK        0x00FF0000u

#define ACG_SCHED_SLOT_MIN              0x004u /* RW */
#define ACG_SCHED_SLOT_MIN_RESET        0x00000100u
#define ACG_SCHED_SLOT_MIN_WORDS_SHIFT  0u
#define ACG_SCHED_SLOT_MIN_WORDS_MASK   0x0000FFFFu
#define ACG_SCHED_SLOT_MAX              0x008u /* RW */
#define ACG_SCHED_SLOT_MAX_RESET        0x00000400u
#define ACG_SCHED_SLOT_MAX_WORDS_SHIFT  0u
#define ACG_SCHED_SLOT_MAX_WORDS_MASK   0x0000FFFFu
#define ACG_SCHED_OVR_MARGIN              0x00Cu /* RW */
#define ACG_SCHED_OVR_MARGIN_RESET        0x00000040u
#define ACG_SCHED_OVR_MARGIN_WORDS_SHIFT  0u
#define ACG_SCHED_OVR_MARGIN_WORDS_MASK   0x0000FFFFu
#define ACG_SCHED_BND_MARGIN              0x010u /* RW */
#define ACG_SCHED_BND_MARGIN_RESET        0x00000001u
#define ACG_SCHED_BND_MARGIN_WORDS_SHIFT  0u
#define ACG_SCHED_BND_MARGIN_WORDS_MASK   0x0000000Fu

#define ACG_SCHED_BAND_DECIM(b)          (0x020u + 8u * (uint32_t)(b)) /* RW */
#define ACG_SCHED_BAND_DECIM_RESET       0x00000001u
#define ACG_SCHED_BAND_DECIM_DECIM_SHIFT 0u
#define ACG_SCHED_BAND_DECIM_DECIM_MASK  0x0000003Fu
#define ACG_SCHED_BAND_T0(b)             (0x024u + 8u * (uint32_t)(b)) /* RW */
#define ACG_SCHED_BAND_T0_RESET          0x00000000u

/* 48-bit counters: a CYCLE_LO read copies CYCLE [47:32] and every lane's BUSY and WORDS */
#define ACG_SCHED_CYCLE_LO          0x040u /* RO (live count) */
#define ACG_SCHED_CYCLE_HI          0x044u /* RO (copy taken by the CYCLE_LO read) */
#define ACG_SCHED_BUSY_LO(l)        (0x048u + 0x10u * (uint32_t)(l)) /* RO */
#define ACG_SCHED_BUSY_LO_RESET     0x00000000u
#define ACG_SCHED_BUSY_HI(l)        (0x04Cu + 0x10u * (uint32_t)(l)) /* RO */
#define ACG_SCHED_BUSY_HI_RESET     0x00000000u
#define ACG_SCHED_WORDS_LO(l)       (0x050u + 0x10u * (uint32_t)(l)) /* RO */
#define ACG_SCHED_WORDS_LO_RESET    0x00000000u
#define ACG_SCHED_WORDS_HI(l)       (0x054u + 0x10u * (uint32_t)(l)) /* RO */
#define ACG_SCHED_WORDS_HI_RESET    0x00000000u
#define ACG_SCHED_CNT_HI_MASK       0x0000FFFFu

#define ACG_SCHED_CNT_CLR             0x080u /* WO */
#define ACG_SCHED_CNT_CLR_CLR_SHIFT   0u
#define ACG_SCHED_CNT_CLR_CLR_MASK    0x00000001u
#define ACG_SCHED_OVR_MASK(j)         (0x090u + 4u * (uint32_t)(j)) /* W1C */
#define ACG_SCHED_OVR_MASK_RESET      0x00000000u
#define ACG_SCHED_GRANTS              0x0A0u /* RO */
#define ACG_SCHED_GRANTS_RESET        0x00000000u
#define ACG_SCHED_OVERRUNS            0x0A4u /* RO */
#define ACG_SCHED_OVERRUNS_RESET      0x00000000u

#define ACG_SCHED_CHAN_ST(c)          (0x100u + 4u * (uint32_t)(c)) /* RO */
#define ACG_SCHED_CHAN_ST_RESET       0x00000000u
#define ACG_SCHED_CHAN_ST_ST_SHIFT    0u
#define ACG_SCHED_CHAN_ST_ST_MASK     0x00000007u
#define ACG_SCHED_CHAN_ST_GEN_SHIFT   3u
#define ACG_SCHED_CHAN_ST_GEN_MASK    0x00000078u
#define ACG_SCHED_CHAN_ST_BAND_SHIFT  7u
#define ACG_SCHED_CHAN_ST_BAND_MASK   0x00000180u
#define ACG_SCHED_CHAN_ST_ELIG_SHIFT  9u
#define ACG_SCHED_CHAN_ST_ELIG_MASK   0x00000200u
#define ACG_SCHED_CHAN_ST_OVR_SHIFT   10u
#define ACG_SCHED_CHAN_ST_OVR_MASK    0x00000400u

/* Channel c read pointers: epoch START and BEST sample indices, 48 bits each */
#define ACG_SCHED_CHAN_PTR_START_LO(c) (0x400u + 0x10u * (uint32_t)(c)) /* RO */
#define ACG_SCHED_CHAN_PTR_START_LO_RESET 0x00000000u
#define ACG_SCHED_CHAN_PTR_START_HI(c) (0x404u + 0x10u * (uint32_t)(c)) /* RO */
#define ACG_SCHED_CHAN_PTR_START_HI_RESET 0x00000000u
#define ACG_SCHED_CHAN_PTR_BEST_LO(c)  (0x408u + 0x10u * (uint32_t)(c)) /* RO */
#define ACG_SCHED_CHAN_PTR_BEST_LO_RESET 0x00000000u
#define ACG_SCHED_CHAN_PTR_BEST_HI(c)  (0x40Cu + 0x10u * (uint32_t)(c)) /* RO */
#define ACG_SCHED_CHAN_PTR_BEST_HI_RESET 0x00000000u

/* ======================================================================================
 * Core domain: power controller, core side (0x61000): duty-cycled tracking idle, quiesce
 * ====================================================================================== */
#define ACG_PWR_BASE 0x61000u

#define ACG_PWR_CTRL          0x000u /* RW */
#define ACG_PWR_CTRL_RESET    0x00000000u
#define ACG_PWR_CTRL_EN_SHIFT 0u
#define ACG_PWR_CTRL_EN_MASK  0x00000001u
#define ACG_PWR_CTRL_R_SHIFT  8u
#define ACG_PWR_CTRL_R_MASK   0x0000FF00u
#define ACG_PWR_CTRL_G_SHIFT  16u
#define ACG_PWR_CTRL_G_MASK   0x00FF0000u

#define ACG_PWR_REF                0x004u /* RW */
#define ACG_PWR_REF_RESET          0x00000000u
#define ACG_PWR_REF_REF_CHAN_SHIFT 0u
#define ACG_PWR_REF_REF_CHAN_MASK  0x0000007Fu
#define ACG_PWR_REF_REF_BAND_SHIFT 8u
#define ACG_PWR_REF_REF_BAND_MASK  0x00000300u

#define ACG_PWR_REF_EPS               0x008u /* RW */
#define ACG_PWR_REF_EPS_RESET         0x00000FFCu
#define ACG_PWR_REF_EPS_REF_EPS_SHIFT 0u
#define ACG_PWR_REF_EPS_REF_EPS_MASK  0x00FFFFFFu

#define ACG_PWR_STATUS                    0x00Cu /* RO/W1C */
#define ACG_PWR_STATUS_RESET              0x00000000u
#define ACG_PWR_STATUS_PHASE_SHIFT        0u
#define ACG_PWR_STATUS_PHASE_MASK         0x00000007u
#define ACG_PWR_STATUS_PHASE_RUN          0u
#define ACG_PWR_STATUS_PHASE_PARK         1u
#define ACG_PWR_STATUS_PHASE_IDLE         2u
#define ACG_PWR_STATUS_PHASE_PROP         3u
#define ACG_PWR_STATUS_PHASE_RELEASE      4u
#define ACG_PWR_STATUS_PARKED_SHIFT       3u
#define ACG_PWR_STATUS_PARKED_MASK        0x00000008u
#define ACG_PWR_STATUS_QUIESCE_SHIFT      4u
#define ACG_PWR_STATUS_QUIESCE_MASK       0x00000010u
#define ACG_PWR_STATUS_QUIESCE_DONE_SHIFT 5u
#define ACG_PWR_STATUS_QUIESCE_DONE_MASK  0x00000020u
#define ACG_PWR_STATUS_WORK_PENDING_SHIFT 6u
#define ACG_PWR_STATUS_WORK_PENDING_MASK  0x00000040u
#define ACG_PWR_STATUS_PROP_ERR_SHIFT     8u
#define ACG_PWR_STATUS_PROP_ERR_MASK      0x00000100u

#define ACG_PWR_GAP              0x010u /* RO */
#define ACG_PWR_GAP_RESET        0x00000000u
#define ACG_PWR_GAP_G_SHIFT      0u
#define ACG_PWR_GAP_G_MASK       0x0000FFFFu
#define ACG_PWR_PERIODS          0x014u /* RO */
#define ACG_PWR_PERIODS_RESET    0x00000000u
#define ACG_PWR_PROP_CNT         0x018u /* RO */
#define ACG_PWR_PROP_CNT_RESET   0x00000000u

/* ======================================================================================
 * Core domain: acquisition engine (0x70000)
 * ====================================================================================== */
#define ACG_ACQ_BASE 0x70000u

#define ACG_ACQ_INFO                   0x000u /* RO */
#define ACG_ACQ_INFO_RESET_MAIN        0x0007070Fu
#define ACG_ACQ_INFO_RESET_SMALL       0x00030601u
#define ACG_ACQ_INFO_SECT_M1_SHIFT     0u
#define ACG_ACQ_INFO_SECT_M1_MASK      0x0000001Fu
#define ACG_ACQ_INFO_LOG2_TAPS_SHIFT   8u
#define ACG_ACQ_INFO_LOG2_TAPS_MASK    0x0000FF00u
#define ACG_ACQ_INFO_BINS_M1_SHIFT     16u
#define ACG_ACQ_INFO_BINS_M1_MASK      0x000F0000u

#define ACG_ACQ_STATUS                 0x004u /* RO */
#define ACG_ACQ_STATUS_RESET           0x00000000u
#define ACG_ACQ_STATUS_BUSY_SHIFT      0u
#define ACG_ACQ_STATUS_BUSY_MASK       0x00000001u
#define ACG_ACQ_STATUS_WAIT_SHIFT      1u
#define ACG_ACQ_STATUS_WAIT_MASK       0x00000002u
#define ACG_ACQ_STATUS_SEARCH_SHIFT    2u
#define ACG_ACQ_STATUS_SEARCH_MASK     0x00000004u
#define ACG_ACQ_STATUS_VERIFY_SHIFT    3u
#define ACG_ACQ_STATUS_VERIFY_MASK     0x00000008u
#define ACG_ACQ_STATUS_MAP_SHIFT       4u
#define ACG_ACQ_STATUS_MAP_MASK        0x00000010u
#define ACG_ACQ_STATUS_PASS_SHIFT      8u
#define ACG_ACQ_STATUS_PASS_MASK       0x0000FF00u
#define ACG_ACQ_STATUS_JOB_ID_SHIFT    16u
#define ACG_ACQ_STATUS_JOB_ID_MASK     0x00FF0000u

#define ACG_ACQ_CAR_AID                0x008u /* RW */
#define ACG_ACQ_CAR_AID_RESET          0x0002A8E5u
#define ACG_ACQ_CAR_AID_RATIO_SHIFT    0u
#define ACG_ACQ_CAR_AID_RATIO_MASK     0x00FFFFFFu

#define ACG_ACQ_JOBS             0x010u /* RO */
#define ACG_ACQ_JOBS_RESET       0x00000000u
#define ACG_ACQ_CYC_BUSY         0x014u /* RO */
#define ACG_ACQ_CYC_BUSY_RESET   0x00000000u
#define ACG_ACQ_CYC_JOB          0x018u /* RO */
#define ACG_ACQ_CYC_JOB_RESET    0x00000000u
#define ACG_ACQ_CYC_WAIT         0x01Cu /* RO */
#define ACG_ACQ_CYC_WAIT_RESET   0x00000000u
/* Cycles the last job's search waited on its candidate queue (the record field saturates) */
#define ACG_ACQ_SRCH_STALL       0x020u /* RO */
#define ACG_ACQ_SRCH_STALL_RESET 0x00000000u

/* Map dumps: a job's dump is complete once MAP_DONE shows its JOB_ID with its last pass */
#define ACG_ACQ_MAP_DONE               0x024u /* RO */
#define ACG_ACQ_MAP_DONE_RESET         0x00000000u
#define ACG_ACQ_MAP_DONE_COUNT_SHIFT   0u
#define ACG_ACQ_MAP_DONE_COUNT_MASK    0x0000FFFFu
#define ACG_ACQ_MAP_DONE_JOB_ID_SHIFT  16u
#define ACG_ACQ_MAP_DONE_JOB_ID_MASK   0x00FF0000u
#define ACG_ACQ_MAP_DONE_PASS_SHIFT    24u
#define ACG_ACQ_MAP_DONE_PASS_MASK     0xFF000000u

/* Distinct peak list: exclusion zone (ZC code cells, ZB bins) and the candidate floor */
#define ACG_ACQ_PEAK_CFG               0x028u /* RW */
#define ACG_ACQ_PEAK_CFG_RESET         0x00000102u
#define ACG_ACQ_PEAK_CFG_ZC_SHIFT      0u
#define ACG_ACQ_PEAK_CFG_ZC_MASK       0x00000007u
#define ACG_ACQ_PEAK_CFG_ZB_SHIFT      8u
#define ACG_ACQ_PEAK_CFG_ZB_MASK       0x00000300u
#define ACG_ACQ_PEAK_FLOOR             0x02Cu /* RW */
#define ACG_ACQ_PEAK_FLOOR_RESET       0x00000000u

/* Secondary code of code group 0, chips 32 w .. 32 w + 31 (the storage of
 * ACG_ACQ_SEC_CODE_G(0, w)) */
#define ACG_ACQ_SEC_CODE(w)            (0x040u + 4u * (uint32_t)(w)) /* RW (w = 0 .. 3) */
#define ACG_ACQ_SEC_CODE_RESET         0x00000000u
#define ACG_ACQ_SEC_CODE_WORDS         4u

/* Code group g (1 <= g < sections): LFSR 2 INIT and OUT of dual-LFSR jobs */
#define ACG_ACQ_GRP_L2(g)              (0x100u + 4u * (uint32_t)(g)) /* RW */
#define ACG_ACQ_GRP_L2_RESET           0x00000000u
#define ACG_ACQ_GRP_L2_INIT_SHIFT      0u
#define ACG_ACQ_GRP_L2_INIT_MASK       0x00003FFFu
#define ACG_ACQ_GRP_L2_OUT_SHIFT       16u
#define ACG_ACQ_GRP_L2_OUT_MASK        0x3FFF0000u

/* Secondary code of code group g (0 <= g < sections), chips 32 w .. 32 w + 31 */
#define ACG_ACQ_SEC_CODE_G(g, w) (0x200u + 16u * (uint32_t)(g) + 4u * (uint32_t)(w)) /* RW */
#define ACG_ACQ_SEC_CODE_G_RESET       0x00000000u

/* Code group g (1 <= g < sections): SEC_LEN (0 means 128) and SEC_START; group 0 takes them
 * from the descriptor */
#define ACG_ACQ_SEC_CFG(g)             (0x300u + 4u * (uint32_t)(g)) /* RW */
#define ACG_ACQ_SEC_CFG_RESET          0x00000000u
#define ACG_ACQ_SEC_CFG_SEC_LEN_SHIFT  0u
#define ACG_ACQ_SEC_CFG_SEC_LEN_MASK   0x0000007Fu
#define ACG_ACQ_SEC_CFG_SEC_START_SHIFT 8u
#define ACG_ACQ_SEC_CFG_SEC_START_MASK 0x00007F00u

/* ======================================================================================
 * Core domain: job queue descriptors (0x78000 + 0x40 i, i < JQ_DEPTH) and global
 * registers (0x7F000)
 * ====================================================================================== */
#define ACG_JQ_DESC_BASE(i) (0x78000u + 0x40u * (uint32_t)(i))
#define ACG_JQ_DESC_WORDS   16u

#define ACG_JQ_DESC_CTRL                  0x00u /* RW */
#define ACG_JQ_DESC_CTRL_RESET            0x00000000u
#define ACG_JQ_DESC_CTRL_VALID_SHIFT      0u
#define ACG_JQ_DESC_CTRL_VALID_MASK       0x00000001u
#define ACG_JQ_DESC_CTRL_PRIO_SHIFT       1u
#define ACG_JQ_DESC_CTRL_PRIO_MASK        0x0000000Eu
#define ACG_JQ_DESC_CTRL_HO_EN_SHIFT      4u
#define ACG_JQ_DESC_CTRL_HO_EN_MASK       0x00000010u
#define ACG_JQ_DESC_CTRL_MAP_DUMP_SHIFT   5u
#define ACG_JQ_DESC_CTRL_MAP_DUMP_MASK    0x00000020u
#define ACG_JQ_DESC_CTRL_VERIFY_EN_SHIFT  6u
#define ACG_JQ_DESC_CTRL_VERIFY_EN_MASK   0x00000040u
#define ACG_JQ_DESC_CTRL_BAND_SHIFT       7u
#define ACG_JQ_DESC_CTRL_BAND_MASK        0x00000180u
#define ACG_JQ_DESC_CTRL_LOG2_SPC_SHIFT   9u
#define ACG_JQ_DESC_CTRL_LOG2_SPC_MASK    0x00000600u
#define ACG_JQ_DESC_CTRL_GROUP_SHIFT      11u
#define ACG_JQ_DESC_CTRL_GROUP_MASK       0x00003800u
#define ACG_JQ_DESC_CTRL_TPL_SHIFT        14u
#define ACG_JQ_DESC_CTRL_TPL_MASK         0x0000C000u
#define ACG_JQ_DESC_CTRL_JOB_ID_SHIFT     16u
#define ACG_JQ_DESC_CTRL_JOB_ID_MASK      0x00FF0000u

#define ACG_JQ_DESC_CODE_CFG                 0x04u /* RW */
#define ACG_JQ_DESC_CODE_CFG_RESET           0x00000000u
#define ACG_JQ_DESC_CODE_CFG_CODE_SRC_SHIFT  0u
#define ACG_JQ_DESC_CODE_CFG_CODE_SRC_MASK   0x00000001u
#define ACG_JQ_DESC_CODE_CFG_BOC_EN_SHIFT    1u
#define ACG_JQ_DESC_CODE_CFG_BOC_EN_MASK     0x00000002u
#define ACG_JQ_DESC_CODE_CFG_MEM_SLOT_SHIFT  2u
#define ACG_JQ_DESC_CODE_CFG_MEM_SLOT_MASK   0x000000FCu
#define ACG_JQ_DESC_CODE_CFG_CODE_LEN_SHIFT  8u
#define ACG_JQ_DESC_CODE_CFG_CODE_LEN_MASK   0x003FFF00u

/* LFSR words: the layout of the channel window's L1_TAPS .. L2_INIT */
#define ACG_JQ_DESC_L1_TAPS       0x08u /* RW */
#define ACG_JQ_DESC_L1_TAPS_RESET 0x00000000u
#define ACG_JQ_DESC_L1_INIT       0x0Cu /* RW */
#define ACG_JQ_DESC_L1_INIT_RESET 0x00000000u
#define ACG_JQ_DESC_L2_TAPS       0x10u /* RW */
#define ACG_JQ_DESC_L2_TAPS_RESET 0x00000000u
#define ACG_JQ_DESC_L2_INIT       0x14u /* RW */
#define ACG_JQ_DESC_L2_INIT_RESET 0x00000000u

#define ACG_JQ_DESC_PHASE              0x18u /* RW */
#define ACG_JQ_DESC_PHASE_RESET        0x00000000u
#define ACG_JQ_DESC_PHASE_START_SHIFT  0u
#define ACG_JQ_DESC_PHASE_START_MASK   0x0000FFFFu
#define ACG_JQ_DESC_PHASE_COUNT_SHIFT  16u
#define ACG_JQ_DESC_PHASE_COUNT_MASK   0xFFFF0000u

#define ACG_JQ_DESC_DOP_CENTRE       0x1Cu /* RW */
#define ACG_JQ_DESC_DOP_CENTRE_RESET 0x00000000u
#define ACG_JQ_DESC_DOP_STEP         0x20u /* RW */
#define ACG_JQ_DESC_DOP_STEP_RESET   0x00000000u

#define ACG_JQ_DESC_DWELL                   0x24u /* RW */
#define ACG_JQ_DESC_DWELL_RESET             0x00000000u
#define ACG_JQ_DESC_DWELL_COH_SHIFT         0u
#define ACG_JQ_DESC_DWELL_COH_MASK          0x000000FFu
#define ACG_JQ_DESC_DWELL_NONCOH_SHIFT      8u
#define ACG_JQ_DESC_DWELL_NONCOH_MASK       0x00FFFF00u
#define ACG_JQ_DESC_DWELL_DOP_PASSES_SHIFT  24u
#define ACG_JQ_DESC_DWELL_DOP_PASSES_MASK   0xFF000000u

/* START [47:0]; all ones: the writer's index at the job's start */
#define ACG_JQ_DESC_START_LO       0x28u /* RW */
#define ACG_JQ_DESC_START_LO_RESET 0x00000000u
#define ACG_JQ_DESC_START_HI       0x2Cu /* RW */
#define ACG_JQ_DESC_START_HI_RESET 0x00000000u
#define ACG_JQ_DESC_START_HI_SIDX_SHIFT 0u
#define ACG_JQ_DESC_START_HI_SIDX_MASK  0x0000FFFFu

#define ACG_JQ_DESC_THRESH             0x30u /* RW */
#define ACG_JQ_DESC_THRESH_RESET       0x00000000u
#define ACG_JQ_DESC_THRESH_DET_SHIFT   0u
#define ACG_JQ_DESC_THRESH_DET_MASK    0x0000FFFFu
#define ACG_JQ_DESC_THRESH_CONF_SHIFT  16u
#define ACG_JQ_DESC_THRESH_CONF_MASK   0xFFFF0000u

#define ACG_JQ_DESC_CODE_STEP       0x34u /* RW */
#define ACG_JQ_DESC_CODE_STEP_RESET 0x00000000u

#define ACG_JQ_DESC_ACQ_CFG                 0x38u /* RW */
#define ACG_JQ_DESC_ACQ_CFG_RESET           0x00000000u
#define ACG_JQ_DESC_ACQ_CFG_RQ_SHIFT_SHIFT  0u
#define ACG_JQ_DESC_ACQ_CFG_RQ_SHIFT_MASK   0x0000000Fu
#define ACG_JQ_DESC_ACQ_CFG_SEC_EN_SHIFT    4u
#define ACG_JQ_DESC_ACQ_CFG_SEC_EN_MASK     0x00000010u
#define ACG_JQ_DESC_ACQ_CFG_SEC_LEN_SHIFT   5u
#define ACG_JQ_DESC_ACQ_CFG_SEC_LEN_MASK    0x00000FE0u
#define ACG_JQ_DESC_ACQ_CFG_SEC_START_SHIFT 12u
#define ACG_JQ_DESC_ACQ_CFG_SEC_START_MASK  0x0007F000u

#define ACG_JQ_DESC_STATUS              0x3Cu /* RO */
#define ACG_JQ_DESC_STATUS_RESET        0x00000000u
#define ACG_JQ_DESC_STATUS_STATE_SHIFT  0u
#define ACG_JQ_DESC_STATUS_STATE_MASK   0x00000003u
#define ACG_JQ_DESC_STATUS_STATE_EMPTY   0u
#define ACG_JQ_DESC_STATUS_STATE_PENDING 1u
#define ACG_JQ_DESC_STATUS_STATE_RUNNING 2u
#define ACG_JQ_DESC_STATUS_STATE_DONE    3u
#define ACG_JQ_DESC_STATUS_LAST_SHIFT   4u
#define ACG_JQ_DESC_STATUS_LAST_MASK    0x000000F0u

#define ACG_JQ_BASE 0x7F000u

#define ACG_JQ_INFO                 0x000u /* RO */
#define ACG_JQ_INFO_RESET_MAIN      0x00000010u
#define ACG_JQ_INFO_RESET_SMALL     0x00000004u
#define ACG_JQ_INFO_DEPTH_SHIFT     0u
#define ACG_JQ_INFO_DEPTH_MASK      0x000000FFu

#define ACG_JQ_CTRL                 0x004u /* RW */
#define ACG_JQ_CTRL_RESET           0x00000000u
#define ACG_JQ_CTRL_HOLD_SHIFT      0u
#define ACG_JQ_CTRL_HOLD_MASK       0x00000001u

#define ACG_JQ_STATUS                 0x008u /* RO */
#define ACG_JQ_STATUS_RESET           0x00000000u
#define ACG_JQ_STATUS_BUSY_SHIFT      0u
#define ACG_JQ_STATUS_BUSY_MASK       0x00000001u
#define ACG_JQ_STATUS_FULL_SHIFT      1u
#define ACG_JQ_STATUS_FULL_MASK       0x00000002u
#define ACG_JQ_STATUS_QUIESCE_SHIFT   2u
#define ACG_JQ_STATUS_QUIESCE_MASK    0x00000004u
#define ACG_JQ_STATUS_HOLD_SHIFT      3u
#define ACG_JQ_STATUS_HOLD_MASK       0x00000008u
#define ACG_JQ_STATUS_ABORT_SHIFT     4u
#define ACG_JQ_STATUS_ABORT_MASK      0x00000010u
#define ACG_JQ_STATUS_HO_WAIT_SHIFT   5u
#define ACG_JQ_STATUS_HO_WAIT_MASK    0x00000020u
#define ACG_JQ_STATUS_ENTRY_SHIFT     8u
#define ACG_JQ_STATUS_ENTRY_MASK      0x00000F00u
#define ACG_JQ_STATUS_JOB_ID_SHIFT    16u
#define ACG_JQ_STATUS_JOB_ID_MASK     0x00FF0000u
#define ACG_JQ_STATUS_PENDING_SHIFT   24u
#define ACG_JQ_STATUS_PENDING_MASK    0x1F000000u

#define ACG_JQ_PENDING       0x00Cu /* RO */
#define ACG_JQ_PENDING_RESET 0x00000000u

/* JQ_CANCEL and JQ_ABORT: write REQ = 1 with ENTRY = i */
#define ACG_JQ_CANCEL              0x010u /* WO */
#define ACG_JQ_ABORT               0x014u /* WO */
#define ACG_JQ_CMD_REQ_SHIFT       0u
#define ACG_JQ_CMD_REQ_MASK        0x00000001u
#define ACG_JQ_CMD_ENTRY_SHIFT     8u
#define ACG_JQ_CMD_ENTRY_MASK      0x00000F00u

#define ACG_JQ_SUBMITTED       0x020u /* RO */
#define ACG_JQ_SUBMITTED_RESET 0x00000000u
#define ACG_JQ_STARTED         0x024u /* RO */
#define ACG_JQ_STARTED_RESET   0x00000000u
#define ACG_JQ_FINISHED        0x028u /* RO */
#define ACG_JQ_FINISHED_RESET  0x00000000u
#define ACG_JQ_CANCELLED       0x02Cu /* RO */
#define ACG_JQ_CANCELLED_RESET 0x00000000u
#define ACG_JQ_REFUSED         0x030u /* RO */
#define ACG_JQ_REFUSED_RESET   0x00000000u
#define ACG_JQ_HO_OK           0x034u /* RO */
#define ACG_JQ_HO_OK_RESET     0x00000000u
#define ACG_JQ_HO_FAIL         0x038u /* RO */
#define ACG_JQ_HO_FAIL_RESET   0x00000000u
#define ACG_JQ_HO_LAT              0x03Cu /* RO */
#define ACG_JQ_HO_LAT_RESET        0x00000000u
#define ACG_JQ_HO_LAT_REQ_SHIFT    0u
#define ACG_JQ_HO_LAT_REQ_MASK     0x0000FFFFu
#define ACG_JQ_HO_LAT_ACC_SHIFT    16u
#define ACG_JQ_HO_LAT_ACC_MASK     0xFFFF0000u

/* ======================================================================================
 * Core domain: memory-code RAM window (0x80000). Word v holds chips 32 v .. 32 v + 31
 * (bit b = chip 32 v + b); slot s starts at word ACG_CODE_SLOT_WORDS * s. RAM, not reset.
 * ====================================================================================== */
#define ACG_CODE_BASE       0x80000u
#define ACG_CODE_WORD(v)    (4u * (uint32_t)(v)) /* RW */
#define ACG_CODE_SLOT_CHIPS 4096u
#define ACG_CODE_SLOT_WORDS 128u

/* ======================================================================================
 * Core domain: loop engine profiles (0x90000 + 0x100 p, p < NPROF). Writes go to the
 * profile's staging registers; COMMIT copies them to the active set in one cycle.
 * ====================================================================================== */
#define ACG_PROF_BASE(p) (0x90000u + 0x100u * (uint32_t)(p))

/* Coefficient j of bank b (0, 1): M signed, S shift */
#define ACG_PROF_COEF(b, j)     (0x000u + 0x40u * (uint32_t)(b) + 4u * (uint32_t)(j)) /* RW */
#define ACG_PROF_COEF_RESET     0x00000000u
#define ACG_PROF_COEF_M_SHIFT   0u
#define ACG_PROF_COEF_M_MASK    0x0000FFFFu
#define ACG_PROF_COEF_S_SHIFT   16u
#define ACG_PROF_COEF_S_MASK    0x001F0000u
#define ACG_PROF_COEF_KP1 0u
#define ACG_PROF_COEF_KP2 1u
#define ACG_PROF_COEF_KP3 2u
#define ACG_PROF_COEF_KF1 3u
#define ACG_PROF_COEF_KF2 4u
#define ACG_PROF_COEF_KD1 5u
#define ACG_PROF_COEF_KD2 6u
#define ACG_PROF_COEF_COUNT 7u

#define ACG_PROF_PCTRL              0x080u /* RW */
#define ACG_PROF_PCTRL_RESET        0x00000001u
#define ACG_PROF_PCTRL_ORDER3_SHIFT 0u
#define ACG_PROF_PCTRL_ORDER3_MASK  0x00000001u

#define ACG_PROF_LOCK_K          0x084u /* RW */
#define ACG_PROF_LOCK_K_RESET    0xAA7F0653u
#define ACG_PROF_LOCK_K_K1_SHIFT 0u
#define ACG_PROF_LOCK_K_K1_MASK  0x0000FFFFu
#define ACG_PROF_LOCK_K_K2_SHIFT 16u
#define ACG_PROF_LOCK_K_K2_MASK  0xFFFF0000u

#define ACG_PROF_LOCK_L          0x088u /* RW */
#define ACG_PROF_LOCK_L_RESET    0x0000F032u
#define ACG_PROF_LOCK_L_LO_SHIFT 0u
#define ACG_PROF_LOCK_L_LO_MASK  0x000000FFu
#define ACG_PROF_LOCK_L_LP_SHIFT 8u
#define ACG_PROF_LOCK_L_LP_MASK  0x0000FF00u

#define ACG_PROF_CN0_CFG               0x08Cu /* RW */
#define ACG_PROF_CN0_CFG_RESET         0x1E0000B4u
#define ACG_PROF_CN0_CFG_M_SHIFT       0u
#define ACG_PROF_CN0_CFG_M_MASK        0x0000001Fu
#define ACG_PROF_CN0_CFG_LOG2K_SHIFT   5u
#define ACG_PROF_CN0_CFG_LOG2K_MASK    0x000000E0u
#define ACG_PROF_CN0_CFG_CN0_OFS_SHIFT 16u
#define ACG_PROF_CN0_CFG_CN0_OFS_MASK  0xFFFF0000u

#define ACG_PROF_BS_CFG                  0x090u /* RW */
#define ACG_PROF_BS_CFG_RESET            0x00042654u
#define ACG_PROF_BS_CFG_BS_EPOCHS_SHIFT  0u
#define ACG_PROF_BS_CFG_BS_EPOCHS_MASK   0x0000001Fu
#define ACG_PROF_BS_CFG_BS_WIN_SHIFT     5u
#define ACG_PROF_BS_CFG_BS_WIN_MASK      0x00000FE0u
#define ACG_PROF_BS_CFG_BS_CONFIRM_SHIFT 12u
#define ACG_PROF_BS_CFG_BS_CONFIRM_MASK  0x00007000u
#define ACG_PROF_BS_CFG_BS_MAX_SHIFT     15u
#define ACG_PROF_BS_CFG_BS_MAX_MASK      0x00078000u

#define ACG_PROF_SC_CFG                  0x094u /* RW */
#define ACG_PROF_SC_CFG_RESET            0x00000020u
#define ACG_PROF_SC_CFG_SC_ERR_SHIFT     0u
#define ACG_PROF_SC_CFG_SC_ERR_MASK      0x0000000Fu
#define ACG_PROF_SC_CFG_SC_CONFIRM_SHIFT 4u
#define ACG_PROF_SC_CFG_SC_CONFIRM_MASK  0x00000070u

#define ACG_PROF_SYM_CFG                  0x098u /* RW */
#define ACG_PROF_SYM_CFG_RESET            0x00000101u
#define ACG_PROF_SYM_CFG_SYM_EPOCHS_SHIFT 0u
#define ACG_PROF_SYM_CFG_SYM_EPOCHS_MASK  0x0000001Fu
#define ACG_PROF_SYM_CFG_SYM_SHIFT_SHIFT  5u
#define ACG_PROF_SYM_CFG_SYM_SHIFT_MASK   0x000003E0u

#define ACG_PROF_FL_CFG                0x09Cu /* RW */
#define ACG_PROF_FL_CFG_RESET          0x0000604Au
#define ACG_PROF_FL_CFG_FL_LOG2N_SHIFT 0u
#define ACG_PROF_FL_CFG_FL_LOG2N_MASK  0x0000000Fu
#define ACG_PROF_FL_CFG_FL_RATIO_SHIFT 4u
#define ACG_PROF_FL_CFG_FL_RATIO_MASK  0x00007FF0u

#define ACG_PROF_FL_THR              0x0A0u /* RW */
#define ACG_PROF_FL_THR_RESET        0x00006680u
#define ACG_PROF_FL_THR_THR_SHIFT    0u
#define ACG_PROF_FL_THR_THR_MASK     0x7FFFFFFFu

#define ACG_PROF_COMMIT              0x0FCu /* WO */
#define ACG_PROF_COMMIT_COMMIT_SHIFT 0u
#define ACG_PROF_COMMIT_COMMIT_MASK  0x00000001u

/* ======================================================================================
 * Core domain: loop engine global registers (0x91000) and loop state readback
 * (0x92000 + 0x20 c)
 * ====================================================================================== */
#define ACG_TRK_BASE 0x91000u

#define ACG_TRK_INFO                  0x000u /* RO */
#define ACG_TRK_INFO_RESET_MAIN       0x60096088u
#define ACG_TRK_INFO_RESET_SMALL      0x600BB604u /* iterative form: II 96, latency 187 */
#define ACG_TRK_INFO_NPROF_SHIFT      0u
#define ACG_TRK_INFO_NPROF_MASK       0x0000000Fu
#define ACG_TRK_INFO_II_SHIFT         4u
#define ACG_TRK_INFO_II_MASK          0x00000FF0u
#define ACG_TRK_INFO_LAT_SHIFT        12u
#define ACG_TRK_INFO_LAT_MASK         0x00FFF000u
#define ACG_TRK_INFO_LOCK_LAT_SHIFT   24u
#define ACG_TRK_INFO_LOCK_LAT_MASK    0xFF000000u

#define ACG_TRK_STATUS                0x004u /* RO */
#define ACG_TRK_STATUS_RESET          0x00000000u
#define ACG_TRK_STATUS_BUSY_SHIFT     0u
#define ACG_TRK_STATUS_BUSY_MASK      0x00000001u
#define ACG_TRK_STATUS_FIFO_SHIFT     1u
#define ACG_TRK_STATUS_FIFO_MASK      0x00000006u

#define ACG_TRK_CLOSE_CNT       0x008u /* RO */
#define ACG_TRK_CLOSE_CNT_RESET 0x00000000u
#define ACG_TRK_REC_CNT         0x00Cu /* RO */
#define ACG_TRK_REC_CNT_RESET   0x00000000u
#define ACG_TRK_LAT_LAST        0x010u /* RO */
#define ACG_TRK_LAT_LAST_RESET  0x00000000u
#define ACG_TRK_LAT_MAX         0x014u /* RO */
#define ACG_TRK_LAT_MAX_RESET   0x00000000u
#define ACG_TRK_GAP_MIN         0x018u /* RO */
#define ACG_TRK_GAP_MIN_RESET   0xFFFFFFFFu
#define ACG_TRK_STALL_CNT       0x01Cu /* RO */
#define ACG_TRK_STALL_CNT_RESET 0x00000000u
#define ACG_TRK_CNT_CLR             0x020u /* WO */
#define ACG_TRK_CNT_CLR_CLR_SHIFT   0u
#define ACG_TRK_CNT_CLR_CLR_MASK    0x00000001u

/* Loop state of channel c, read through the state RAM (RAM, not reset) */
#define ACG_TRK_ST_BASE(c) (0x92000u + 0x20u * (uint32_t)(c))
#define ACG_TRK_ST_A_LO    0x00u /* RO */
#define ACG_TRK_ST_A_HI    0x04u /* RO */
#define ACG_TRK_ST_V_LO    0x08u /* RO */
#define ACG_TRK_ST_V_HI    0x0Cu /* RO */
#define ACG_TRK_ST_CI_LO   0x10u /* RO */
#define ACG_TRK_ST_CI_HI   0x14u /* RO */
#define ACG_TRK_ST_PREV_I  0x18u /* RO */
#define ACG_TRK_ST_PREV_Q  0x1Cu /* RO */

/* ======================================================================================
 * Core domain: lock unit (0x98000)
 * ====================================================================================== */
#define ACG_LOCK_BASE 0x98000u

#define ACG_LOCK_INFO                 0x000u /* RO */
#define ACG_LOCK_INFO_RESET_MAIN      0x00006008u
#define ACG_LOCK_INFO_RESET_SMALL     0x00006002u
#define ACG_LOCK_INFO_BS_CTX_SHIFT    0u
#define ACG_LOCK_INFO_BS_CTX_MASK     0x0000000Fu
#define ACG_LOCK_INFO_LOCK_LAT_SHIFT  8u
#define ACG_LOCK_INFO_LOCK_LAT_MASK   0x0000FF00u

/* Word j, bit i: channel 32 j + i changed a lock flag */
#define ACG_LOCK_CHG_MASK(j)     (0x010u + 4u * (uint32_t)(j)) /* W1C */
#define ACG_LOCK_CHG_MASK_RESET  0x00000000u
#define ACG_LOCK_BS_BUSY         0x020u /* RO */
#define ACG_LOCK_BS_BUSY_RESET   0x00000000u

#define ACG_LOCK_CH_LOCK(c)               (0x100u + 0x10u * (uint32_t)(c)) /* RO */
#define ACG_LOCK_CH_LOCK_RESET            0x00000000u
#define ACG_LOCK_CH_LOCK_OPT_LOCK_SHIFT   0u
#define ACG_LOCK_CH_LOCK_OPT_LOCK_MASK    0x00000001u
#define ACG_LOCK_CH_LOCK_PESS_LOCK_SHIFT  1u
#define ACG_LOCK_CH_LOCK_PESS_LOCK_MASK   0x00000002u
#define ACG_LOCK_CH_LOCK_BIT_SYNC_SHIFT   2u
#define ACG_LOCK_CH_LOCK_BIT_SYNC_MASK    0x00000004u
#define ACG_LOCK_CH_LOCK_BS_FAIL_SHIFT    3u
#define ACG_LOCK_CH_LOCK_BS_FAIL_MASK     0x00000008u
#define ACG_LOCK_CH_LOCK_BS_SEARCH_SHIFT  4u
#define ACG_LOCK_CH_LOCK_BS_SEARCH_MASK   0x00000010u
#define ACG_LOCK_CH_LOCK_SEC_SYNC_SHIFT   5u
#define ACG_LOCK_CH_LOCK_SEC_SYNC_MASK    0x00000020u
#define ACG_LOCK_CH_LOCK_SEC_NEG_SHIFT    6u
#define ACG_LOCK_CH_LOCK_SEC_NEG_MASK     0x00000040u
#define ACG_LOCK_CH_LOCK_CN0_VALID_SHIFT  7u
#define ACG_LOCK_CH_LOCK_CN0_VALID_MASK   0x00000080u
#define ACG_LOCK_CH_LOCK_BIT_POS_SHIFT    8u
#define ACG_LOCK_CH_LOCK_BIT_POS_MASK     0x00001F00u
#define ACG_LOCK_CH_LOCK_C_OPT_SHIFT      16u
#define ACG_LOCK_CH_LOCK_C_OPT_MASK       0x00FF0000u
#define ACG_LOCK_CH_LOCK_C_PESS_SHIFT     24u
#define ACG_LOCK_CH_LOCK_C_PESS_MASK      0xFF000000u

#define ACG_LOCK_CH_CN0(c)           (0x104u + 0x10u * (uint32_t)(c)) /* RO */
#define ACG_LOCK_CH_CN0_RESET        0x00000000u
#define ACG_LOCK_CH_CN0_CN0_SHIFT    0u
#define ACG_LOCK_CH_CN0_CN0_MASK     0x0000FFFFu
#define ACG_LOCK_CH_FL(c)            (0x108u + 0x10u * (uint32_t)(c)) /* RO */
#define ACG_LOCK_CH_FL_RESET         0x00000000u
#define ACG_LOCK_CH_FLCNT(c)         (0x10Cu + 0x10u * (uint32_t)(c)) /* RO */
#define ACG_LOCK_CH_FLCNT_RESET      0x00000000u
#define ACG_LOCK_CH_FLCNT_COUNT_SHIFT 0u
#define ACG_LOCK_CH_FLCNT_COUNT_MASK  0x0000FFFFu

/* ======================================================================================
 * Records in the rings (numeric formats chapter). Every record starts with TYPE [7:0] and
 * LEN_M1 [11:8] (beats minus one) in beat 0.
 * ====================================================================================== */
#define ACG_REC_TYPE_LSB   0u
#define ACG_REC_TYPE_W     8u
#define ACG_REC_LEN_M1_LSB 8u
#define ACG_REC_LEN_M1_W   4u
#define ACG_REC_TYPE_EPOCH   0x01u
#define ACG_REC_TYPE_ACQ     0x02u
#define ACG_REC_TYPE_MAP     0x03u
#define ACG_REC_MAX_BYTES    (ACG_RING_REC_MAX_BEATS * ACG_BEAT_BYTES)

/* Epoch record, ring 0, 8 beats */
#define ACG_EREC_BEATS 8u
#define ACG_EREC_GEN_LSB            12u
#define ACG_EREC_GEN_W              4u
#define ACG_EREC_CHAN_LSB           16u
#define ACG_EREC_CHAN_W             7u
#define ACG_EREC_BAND_LSB           24u
#define ACG_EREC_BAND_W             2u
#define ACG_EREC_EPOCH_CNT_LSB      32u
#define ACG_EREC_EPOCH_CNT_W        32u
#define ACG_EREC_TAG_SIDX_LSB       64u
#define ACG_EREC_TAG_SIDX_W         48u
#define ACG_EREC_TAG_CP_IDX_LSB     112u
#define ACG_EREC_TAG_CP_IDX_W       14u
#define ACG_EREC_TAG_CP_FRAC_LSB    128u
#define ACG_EREC_TAG_CP_FRAC_W      32u
#define ACG_EREC_TAG_SEC_IDX_LSB    160u
#define ACG_EREC_TAG_SEC_IDX_W      7u
#define ACG_EREC_BIT_POS_LSB        167u
#define ACG_EREC_BIT_POS_W          5u
#define ACG_EREC_SYM_SOFT_LSB       172u
#define ACG_EREC_SYM_SOFT_W         16u
#define ACG_EREC_TAG_CAR_PHASE_LSB  192u
#define ACG_EREC_TAG_CAR_PHASE_W    32u
#define ACG_EREC_CAR_FW_LSB         224u
#define ACG_EREC_CAR_FW_W           32u
#define ACG_EREC_CODE_STEP_LSB      256u
#define ACG_EREC_CODE_STEP_W        32u
#define ACG_EREC_CAR_FW_NEXT_LSB    288u
#define ACG_EREC_CAR_FW_NEXT_W      32u
#define ACG_EREC_CODE_STEP_NEXT_LSB 320u
#define ACG_EREC_CODE_STEP_NEXT_W   32u
#define ACG_EREC_E_P_LSB            352u
#define ACG_EREC_E_P_W              16u
#define ACG_EREC_E_F_LSB            368u
#define ACG_EREC_E_F_W              16u
#define ACG_EREC_D_DLL_LSB          384u
#define ACG_EREC_D_DLL_W            17u
#define ACG_EREC_RESUME_LSB         401u
#define ACG_EREC_CODE_CORR_LSB      416u
#define ACG_EREC_CODE_CORR_W        32u
#define ACG_EREC_CAR_LOOP_LSB       448u
#define ACG_EREC_CAR_LOOP_W         32u
#define ACG_EREC_CN0_LSB            480u
#define ACG_EREC_CN0_W              16u
#define ACG_EREC_OVERRUN_LSB        496u
#define ACG_EREC_FIRST_LSB          497u
#define ACG_EREC_FLL_VALID_LSB      498u
#define ACG_EREC_OPT_LOCK_LSB       499u
#define ACG_EREC_PESS_LOCK_LSB      500u
#define ACG_EREC_FALSE_LOCK_LSB     501u
#define ACG_EREC_BIT_SYNC_LSB       502u
#define ACG_EREC_SEC_SYNC_LSB       503u
#define ACG_EREC_CN0_VALID_LSB      504u
#define ACG_EREC_SYM_VALID_LSB      505u
#define ACG_EREC_SYM_BIT_LSB        506u
#define ACG_EREC_BANK_LSB           507u
#define ACG_EREC_OVR_LSB            508u
#define ACG_EREC_SAT_LSB            509u
#define ACG_EREC_SEC_NEG_LSB        510u
#define ACG_EREC_CFG_ERR_LSB        511u
/* Finger f sums: ACC_I at ACG_EREC_ACC_I_LSB(f), ACC_Q 32 bits above, 32-bit signed each */
#define ACG_EREC_ACC_I_LSB(f) (512u + 64u * (uint32_t)(f))
#define ACG_EREC_ACC_Q_LSB(f) (544u + 64u * (uint32_t)(f))
#define ACG_EREC_ACC_W        32u

/* Acquisition result record, ring 1, 8 + ceil(S / 2) beats (S sections: main 16 beats,
 * smallest 9); beats 8 and up hold the group bests */
#define ACG_AREC_BEATS_MIN       8u
#define ACG_AREC_BEATS(s)        (8u + ((uint32_t)(s) + 1u) / 2u)
#define ACG_AREC_PEAKS_LSB       12u
#define ACG_AREC_PEAKS_W         4u
#define ACG_AREC_JOB_ID_LSB      16u
#define ACG_AREC_JOB_ID_W        8u
#define ACG_AREC_STATUS_LSB      24u
#define ACG_AREC_STATUS_W        4u
#define ACG_AREC_SAT_LSB         28u
#define ACG_AREC_NC_SAT_LSB      29u
#define ACG_AREC_HO_CHAN_LSB     32u
#define ACG_AREC_HO_CHAN_W       7u
#define ACG_AREC_HO_GEN_LSB      39u
#define ACG_AREC_HO_GEN_W        4u
#define ACG_AREC_START_SIDX_LSB  48u
#define ACG_AREC_START_SIDX_W    48u
#define ACG_AREC_NOISE_LSB       96u
#define ACG_AREC_NOISE_W         32u
#define ACG_AREC_PHASE_LSB       128u
#define ACG_AREC_PHASE_W         16u
#define ACG_AREC_BIN_LSB         144u
#define ACG_AREC_BIN_W           8u
#define ACG_AREC_PASS_LSB        152u
#define ACG_AREC_PASS_W          8u
#define ACG_AREC_CAR_FW_LSB      160u
#define ACG_AREC_CAR_FW_W        32u
#define ACG_AREC_MAG_LSB         192u
#define ACG_AREC_MAG_W           32u
#define ACG_AREC_RATIO_LSB       224u
#define ACG_AREC_RATIO_W         32u
/* Distinct peak list entry q (0 .. 7, 0 for q >= PEAKS): 64 bits from ACG_AREC_TOP_LSB(q);
 * the group best of code group g (0 for g >= NG): the same layout from ACG_AREC_BEST_LSB(g) */
#define ACG_AREC_TOP_LSB(q)      (256u + 64u * (uint32_t)(q))
#define ACG_AREC_TOP_PHASE_OFS   0u
#define ACG_AREC_TOP_PHASE_W     16u
#define ACG_AREC_TOP_BIN_OFS     16u
#define ACG_AREC_TOP_BIN_W       8u
#define ACG_AREC_TOP_SECTION_OFS 24u
#define ACG_AREC_TOP_SECTION_W   4u
#define ACG_AREC_TOP_PASS_OFS    28u
#define ACG_AREC_TOP_PASS_W      4u
#define ACG_AREC_TOP_MAG_OFS     32u
#define ACG_AREC_TOP_MAG_W       32u
#define ACG_AREC_TOP_COUNT       8u
#define ACG_AREC_HO_SIDX_LSB     768u
#define ACG_AREC_HO_SIDX_W       48u
#define ACG_AREC_HO_STEP_LSB     816u
#define ACG_AREC_HO_STEP_W       32u
#define ACG_AREC_HO_FW_LSB       848u
#define ACG_AREC_HO_FW_W         32u
#define ACG_AREC_HO_VALID_LSB    880u
#define ACG_AREC_SRCH_STALL_LSB  881u
#define ACG_AREC_SRCH_STALL_W    15u
#define ACG_AREC_SRCH_STALL_MAX  0x7FFFu
#define ACG_AREC_CYC_BUSY_LSB    896u
#define ACG_AREC_CYC_BUSY_W      32u
#define ACG_AREC_CYC_JOB_LSB     928u
#define ACG_AREC_CYC_JOB_W       32u
#define ACG_AREC_BLOCKS_LSB      960u
#define ACG_AREC_BLOCKS_W        32u
#define ACG_AREC_HO_CP_FRAC_LSB  992u
#define ACG_AREC_HO_CP_FRAC_W    32u
#define ACG_AREC_BEST_LSB(g)     (1024u + 64u * (uint32_t)(g))
#define ACG_AREC_BEST_COUNT_MAX  16u

/* Acquisition result STATUS */
#define ACG_AREC_STATUS_NONE      0u
#define ACG_AREC_STATUS_DETECTED  1u
#define ACG_AREC_STATUS_CONFIRMED 2u
#define ACG_AREC_STATUS_HANDOVER  3u
#define ACG_AREC_STATUS_HO_FAIL   4u
#define ACG_AREC_STATUS_ABORTED   5u
#define ACG_AREC_STATUS_OVERRUN   6u
#define ACG_AREC_STATUS_DESC_ERR  7u

/* Correlation-map dump record, ring 2, 1 + B beats (B Doppler bins): the MAG of cell
 * (j0 + q, bin b) at ACG_MREC_MAG_LSB(q, b, B), 32 bits */
#define ACG_MREC_JOB_ID_LSB  16u
#define ACG_MREC_JOB_ID_W    8u
#define ACG_MREC_PASS_LSB    24u
#define ACG_MREC_PASS_W      8u
#define ACG_MREC_SECTION_LSB 32u
#define ACG_MREC_SECTION_W   4u
#define ACG_MREC_J0_LSB      40u
#define ACG_MREC_J0_W        8u
#define ACG_MREC_PHASE_LSB   48u
#define ACG_MREC_PHASE_W     16u
#define ACG_MREC_CELLS       4u
#define ACG_MREC_MAG_LSB(q, b, bins)                                                   \
  (128u * (1u + (uint32_t)(q) * (uint32_t)(bins) / 4u + (uint32_t)(b) / 4u) +          \
   32u * ((uint32_t)(b) % 4u))
#define ACG_MREC_MAG_W 32u

/* Snapshot records, ring 3: header (2 beats), data (1 + n beats, 16 samples a beat, sample j
 * of a beat in byte j: I code [7:4], Q code [3:0]) and end (1 beat) */
#define ACG_REC_TYPE_SNAP_HDR  0x04u
#define ACG_REC_TYPE_SNAP_DATA 0x05u
#define ACG_REC_TYPE_SNAP_END  0x06u
#define ACG_SREC_SNAP_ID_LSB     16u
#define ACG_SREC_SNAP_ID_W       8u
#define ACG_SREC_HDR_MODE_LSB       12u
#define ACG_SREC_HDR_MODE_W         2u
#define ACG_SREC_HDR_BAND_LSB       14u
#define ACG_SREC_HDR_BAND_W         2u
#define ACG_SREC_HDR_TTAG_VALID_LSB 24u
#define ACG_SREC_HDR_BLOCKS_LSB     32u
#define ACG_SREC_HDR_BLOCKS_W       24u
#define ACG_SREC_HDR_START_SIDX_LSB 64u
#define ACG_SREC_HDR_START_SIDX_W   48u
#define ACG_SREC_HDR_DECIM_LSB      112u
#define ACG_SREC_HDR_DECIM_W        16u
#define ACG_SREC_HDR_TTAG_LSB       128u
#define ACG_SREC_HDR_TTAG_W         64u
#define ACG_SREC_HDR_TRIG_TIME_LSB  192u
#define ACG_SREC_HDR_TRIG_TIME_W    64u
#define ACG_SREC_DATA_SEQ_LSB        32u
#define ACG_SREC_DATA_SEQ_W          32u
#define ACG_SREC_DATA_FIRST_SIDX_LSB 64u
#define ACG_SREC_DATA_FIRST_SIDX_W   48u
#define ACG_SREC_DATA_SAMPLES_PER_RECORD 240u
#define ACG_SREC_END_END_LSB      12u
#define ACG_SREC_END_END_W        2u
#define ACG_SREC_END_END_COMPLETE 0u
#define ACG_SREC_END_END_OVERRUN  1u
#define ACG_SREC_END_END_ABORTED  2u
#define ACG_SREC_END_SAMPLES_LSB  32u
#define ACG_SREC_END_SAMPLES_W    32u
#define ACG_SREC_END_DROPS_LSB    64u
#define ACG_SREC_END_DROPS_W      32u
#define ACG_SREC_END_RECORDS_LSB  96u
#define ACG_SREC_END_RECORDS_W    32u

#endif /* ACG_REGS_H */
