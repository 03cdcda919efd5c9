/* Faridabad-L2 APB register map (offsets from the block's APB base) */
#ifndef FL2_REGS_H
#define FL2_REGS_H

#include <stdint.h>

/* Identification and status */
#define FL2_ID                    0x000u
#define FL2_ID_VALUE              0x464C3201u
#define FL2_BUILD                 0x004u
#define FL2_BUILD_WAYS(v)         ((v) & 0xFFu)
#define FL2_BUILD_CORES(v)        (((v) >> 8) & 0xFu)
#define FL2_BUILD_BANKS(v)        (((v) >> 12) & 0xFu)
#define FL2_BUILD_MSHRS(v)        (((v) >> 16) & 0xFFu)
#define FL2_BUILD_SETS(v)         (((v) >> 24) & 0xFFu)
#define FL2_STATUS                0x008u
#define FL2_STATUS_INIT_DONE      (1u << 0)
#define FL2_STATUS_COMMIT_BUSY    (1u << 1)
#define FL2_STATUS_RETIRE_BUSY    (1u << 2)
#define FL2_STATUS_MAINT_BUSY     (1u << 3)

/* Allocation masks and commit */
#define FL2_MASK_SHADOW(core)     (0x010u + 4u * (uint32_t)(core))
#define FL2_MASK_ACTIVE(core)     (0x020u + 4u * (uint32_t)(core))
#define FL2_MASK_SHADOW_WAY(way)  (1u << (way))
#define FL2_MASK_ACTIVE_WAY(way)  (1u << (way))
#define FL2_COMMIT                0x030u
#define FL2_COMMIT_GO             (1u << 0)
#define FL2_COMMIT_STATUS         0x034u
#define FL2_COMMIT_STATUS_BUSY    (1u << 0)
#define FL2_COMMIT_STATUS_DONE    (1u << 1)
#define FL2_COMMIT_STATUS_REJECTED (1u << 2)

/* Interrupts */
#define FL2_IRQ_STATUS            0x040u
#define FL2_IRQ_ENABLE            0x044u
#define FL2_IRQ_CORRECTED         (1u << 0)
#define FL2_IRQ_UNCORRECTABLE     (1u << 1)
#define FL2_IRQ_FATAL             (1u << 2)
#define FL2_IRQ_UNSUPPORTED       (1u << 3)
#define FL2_IRQ_COMMIT_DONE       (1u << 4)
#define FL2_IRQ_COMMIT_REJECTED   (1u << 5)
#define FL2_IRQ_RETIRE_DONE       (1u << 6)
#define FL2_IRQ_RETIRE_REJECTED   (1u << 7)
#define FL2_IRQ_MAINT_DONE        (1u << 8)
#define FL2_IRQ_MAINT_REJECTED    (1u << 9)

/* Unsupported requests, one bit per core and direction */
#define FL2_UNSUPPORTED           0x048u
#define FL2_UNSUPPORTED_READS     0xFu
#define FL2_UNSUPPORTED_WRITES    (0xFu << 16)

/* Way retirement */
#define FL2_RETIRE                0x050u
#define FL2_RETIRE_WAY(way)       ((uint32_t)(way) & 0xFu)
#define FL2_RECOMMISSION          0x054u
#define FL2_RECOMMISSION_WAY(way) ((uint32_t)(way) & 0xFu)
#define FL2_RETIRED               0x058u
#define FL2_RETIRED_WAY(way)      (1u << (way))
#define FL2_RETIRE_STATUS         0x05Cu
#define FL2_RETIRE_STATUS_BUSY    (1u << 0)
#define FL2_RETIRE_STATUS_DONE    (1u << 1)
#define FL2_RETIRE_STATUS_REJECTED (1u << 2)
#define FL2_RETIRE_STATUS_ERROR   (1u << 3)
#define FL2_RETIRE_STATUS_WAY(v)  (((v) >> 16) & 0xFu)

/* Maintenance */
#define FL2_MAINT_CMD             0x060u
#define FL2_MAINT_CMD_OP(op)      ((uint32_t)(op) & 0x3u)
#define FL2_MAINT_CMD_RANGE       (1u << 4)
#define FL2_MAINT_OP_CLEAN        1u
#define FL2_MAINT_OP_INVALIDATE   2u
#define FL2_MAINT_OP_CLEAN_INVALIDATE 3u
#define FL2_MAINT_SETWAY          0x064u
#define FL2_MAINT_SETWAY_WAY(way) ((uint32_t)(way) & 0xFu)
#define FL2_MAINT_SETWAY_SET(set) (((uint32_t)(set) & 0x7Fu) << 8)
#define FL2_MAINT_SETWAY_BANK(bank) (((uint32_t)(bank) & 0x3u) << 16)
#define FL2_MAINT_SETWAY_ALL      (1u << 31)
#define FL2_MAINT_START           0x068u
#define FL2_MAINT_END             0x06Cu
#define FL2_MAINT_START_LINE      0xFFFFFFC0u
#define FL2_MAINT_END_LINE        0xFFFFFFC0u
#define FL2_MAINT_STATUS          0x070u
#define FL2_MAINT_STATUS_BUSY     (1u << 0)
#define FL2_MAINT_STATUS_DONE     (1u << 1)
#define FL2_MAINT_STATUS_REJECTED (1u << 2)
#define FL2_MAINT_STATUS_ERROR    (1u << 3)

/* Scrubber */
#define FL2_SCRUB_CTRL            0x080u
#define FL2_SCRUB_CTRL_ENABLE     (1u << 0)
#define FL2_SCRUB_INTERVAL        0x084u
#define FL2_SCRUB_INTERVAL_CYCLES 0xFFFFFFu

/* Way walker (planned) */
#define FL2_WALK_RATE             0x088u
#define FL2_WALK_RATE_CYCLES(n)   ((uint32_t)(n) & 0xFFu)

/* Error log */
#define FL2_ERR_STATUS            0x090u
#define FL2_ERR_STATUS_VALID      (1u << 0)
#define FL2_ERR_STATUS_OVERFLOW   (1u << 1)
#define FL2_ERR_INFO              0x094u
#define FL2_ERR_INFO_CLASS(v)     ((v) & 0x7u)
#define FL2_ERR_INFO_ARRAY(v)     (((v) >> 4) & 0x3u)
#define FL2_ERR_INFO_BANK(v)      (((v) >> 8) & 0x3u)
#define FL2_ERR_INFO_WAY(v)       (((v) >> 16) & 0xFu)
#define FL2_ERR_INFO_SET(v)       (((v) >> 24) & 0x7Fu)
#define FL2_ERR_ADDR              0x098u
#define FL2_ERR_ADDR_LINE         0xFFFFFFC0u
#define FL2_ERR_CORRECTED         0x09Cu
#define FL2_ERR_UNCORRECTABLE     0x0A0u

/* ERR_INFO class and array codes */
#define FL2_ERR_CLASS_CORRECTED     0u
#define FL2_ERR_CLASS_DOUBLE_CLEAN  1u
#define FL2_ERR_CLASS_DOUBLE_DIRTY  2u
#define FL2_ERR_CLASS_TAG_DOUBLE    3u
#define FL2_ERR_CLASS_MEM_READ      4u
#define FL2_ERR_CLASS_MEM_WRITE     5u
#define FL2_ERR_ARRAY_TAG           0u
#define FL2_ERR_ARRAY_DATA          1u
#define FL2_ERR_ARRAY_MEMORY        2u

/* Lost-line lists */
#define FL2_LOST_SELECT           0x0B0u
#define FL2_LOST_SELECT_ENTRY     0x3u
#define FL2_LOST_SELECT_BANK      (0x3u << 8)
#define FL2_LOST_ENTRY            0x0B4u
#define FL2_LOST_ENTRY_VALID      (1u << 0)
#define FL2_LOST_ENTRY_LINE       0xFFFFFFC0u
#define FL2_LOST_CLEAR            0x0B8u
#define FL2_LOST_CLEAR_ONE        (1u << 0)
#define FL2_LOST_CLEAR_ALL        (1u << 1)
#define FL2_LOST_STATUS           0x0BCu
#define FL2_LOST_STATUS_BANKS     0xFu
#define FL2_LOST_STATUS_OVERFLOW  (1u << 8)

#endif
