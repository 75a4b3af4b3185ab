/* Memory encryption engine register map */

#ifndef IMC_MEE_REGS_H
#define IMC_MEE_REGS_H

#include <stdint.h>

/* Identification */
#define IMC_MEE_ID_VALUE            0x4D454501u

/* Register offsets */
#define IMC_MEE_REG_ID              0x000u
#define IMC_MEE_REG_CTRL            0x004u
#define IMC_MEE_REG_STATUS          0x008u
#define IMC_MEE_REG_CMD             0x00Cu
#define IMC_MEE_REG_CMD_STATUS      0x010u
#define IMC_MEE_REG_KEY(n)          (0x020u + 4u * (uint32_t)(n))
#define IMC_MEE_REG_DATA_BASE_LO    0x040u
#define IMC_MEE_REG_DATA_BASE_HI    0x044u
#define IMC_MEE_REG_DATA_PAGES      0x048u
#define IMC_MEE_REG_CTR_BASE_LO     0x04Cu
#define IMC_MEE_REG_CTR_BASE_HI     0x050u
#define IMC_MEE_REG_TAG_BASE_LO     0x054u
#define IMC_MEE_REG_TAG_BASE_HI     0x058u
#define IMC_MEE_REG_TREE_BASE_LO    0x05Cu
#define IMC_MEE_REG_TREE_BASE_HI    0x060u
#define IMC_MEE_REG_TREE_LEVELS     0x064u
#define IMC_MEE_REG_TREE_BYTES_LO   0x068u
#define IMC_MEE_REG_TREE_BYTES_HI   0x06Cu
#define IMC_MEE_REG_REKEY_SHARE     0x070u
#define IMC_MEE_REG_ERR_STATUS      0x080u
#define IMC_MEE_REG_ERR_ADDR_LO     0x084u
#define IMC_MEE_REG_ERR_ADDR_HI     0x088u
#define IMC_MEE_REG_ERR_COUNT       0x08Cu
#define IMC_MEE_REG_IRQ_EN          0x090u
#define IMC_MEE_REG_CNT_READS       0x0A0u
#define IMC_MEE_REG_CNT_WRITES      0x0A4u
#define IMC_MEE_REG_CNT_BYPASS      0x0A8u
#define IMC_MEE_REG_CNT_CTR_MISS    0x0ACu
#define IMC_MEE_REG_CNT_TAG_MISS    0x0B0u
#define IMC_MEE_REG_CNT_REKEY       0x0B4u
#define IMC_MEE_REG_ROOT_LO(i)      (0x800u + 8u * (uint32_t)(i))
#define IMC_MEE_REG_ROOT_HI(i)      (0x804u + 8u * (uint32_t)(i))

#define IMC_MEE_KEY_WORDS           8u
#define IMC_MEE_ROOT_COUNTERS       64u

/* CTRL bits; FAIL_LOCK is set after reset */
#define IMC_MEE_CTRL_ENABLE         (1u << 0)
#define IMC_MEE_CTRL_BYPASS_EN      (1u << 1)
#define IMC_MEE_CTRL_FAIL_LOCK      (1u << 2)

/* STATUS bits */
#define IMC_MEE_STATUS_ENABLED      (1u << 0)
#define IMC_MEE_STATUS_KEY_VALID    (1u << 1)
#define IMC_MEE_STATUS_KEY_FRESH    (1u << 2)
#define IMC_MEE_STATUS_INIT_DONE    (1u << 3)
#define IMC_MEE_STATUS_LOCKDOWN     (1u << 4)
#define IMC_MEE_STATUS_IDLE         (1u << 5)

/* CMD bits */
#define IMC_MEE_CMD_KEY_LOAD        (1u << 0)
#define IMC_MEE_CMD_INIT            (1u << 1)
#define IMC_MEE_CMD_FLUSH           (1u << 2)

/* CMD_STATUS bits; done and error bits are cleared by writing one */
#define IMC_MEE_CMD_KEY_BUSY        (1u << 0)
#define IMC_MEE_CMD_KEY_DONE        (1u << 1)
#define IMC_MEE_CMD_KEY_ERROR       (1u << 2)
#define IMC_MEE_CMD_INIT_BUSY       (1u << 4)
#define IMC_MEE_CMD_INIT_DONE       (1u << 5)
#define IMC_MEE_CMD_INIT_ERROR      (1u << 6)
#define IMC_MEE_CMD_FLUSH_BUSY      (1u << 8)
#define IMC_MEE_CMD_FLUSH_DONE      (1u << 9)
#define IMC_MEE_CMD_FLUSH_ERROR     (1u << 10)
#define IMC_MEE_CMD_ENABLE_ERROR    (1u << 12)

/* Address fields of the region registers */
#define IMC_MEE_DATA_BASE_LO_MASK   0xFFFFF000u
#define IMC_MEE_META_BASE_LO_MASK   0xFFFFFFC0u
#define IMC_MEE_ADDR_HI_MASK        0xFFu
#define IMC_MEE_DATA_PAGES_MASK     0x01FFFFFFu
#define IMC_MEE_DATA_PAGES_MAX      (1u << 24)
#define IMC_MEE_TREE_LEVELS_MASK    0x7u
#define IMC_MEE_REKEY_SHARE_MASK    0x7u
#define IMC_MEE_REKEY_SHARE_RESET   2u
#define IMC_MEE_ROOT_HI_MASK        0x00FFFFFFu

/* ERR_STATUS bits, and IRQ_EN bits 0 to 4 */
#define IMC_MEE_ERR_DATA_TAG        (1u << 0)
#define IMC_MEE_ERR_NODE_TAG        (1u << 1)
#define IMC_MEE_ERR_READ            (1u << 2)
#define IMC_MEE_ERR_WRITE           (1u << 3)
#define IMC_MEE_ERR_REKEY           (1u << 4)
#define IMC_MEE_ERR_KINDS           5u

/* IRQ_EN bit for a command done or error bit */
#define IMC_MEE_IRQ_CMD             (1u << 8)

/* Geometry */
#define IMC_MEE_LINE_BYTES          64u
#define IMC_MEE_PAGE_BYTES          4096u
#define IMC_MEE_NODE_ARITY          8u
#define IMC_MEE_ROOT_NODES_MAX      64u
#define IMC_MEE_TAG_BYTES_PER_PAGE  512u

#endif
