/* Onehunga-IMC register map */

#ifndef IMC_REGS_H
#define IMC_REGS_H

#include <stdint.h>

/* Identification */
#define IMC_ID_VALUE          0x494D4301u
#define IMC_VERSION_VALUE     0x00010000u

/* Register offsets */
#define IMC_REG_ID            0x000u
#define IMC_REG_VERSION       0x004u
#define IMC_REG_PARAMS0       0x008u
#define IMC_REG_PARAMS1       0x00Cu
#define IMC_REG_CTRL          0x010u
#define IMC_REG_STATUS        0x014u
#define IMC_REG_META_BASE_LO  0x020u
#define IMC_REG_META_BASE_HI  0x024u
#define IMC_REG_RING_BASE_LO  0x028u
#define IMC_REG_RING_BASE_HI  0x02Cu
#define IMC_REG_RING_ENTRIES  0x030u
#define IMC_REG_PAGE_COUNT    0x034u
#define IMC_REG_RESERVE       0x038u
#define IMC_REG_MIG_SHARE     0x03Cu
#define IMC_REG_HOT_THRESH    0x040u
#define IMC_REG_COLD_THRESH   0x044u
#define IMC_REG_DEAD_THRESH   0x048u
#define IMC_REG_CMD           0x060u
#define IMC_REG_CMD_BUSY      0x064u
#define IMC_REG_CMD_DONE      0x068u
#define IMC_REG_CMD_ERROR     0x06Cu
#define IMC_REG_INIT_FIRST    0x080u
#define IMC_REG_INIT_COUNT    0x084u
#define IMC_REG_POOL_BASE     0x088u
#define IMC_REG_POOL_COUNT    0x08Cu
#define IMC_REG_WALK_FIRST    0x090u
#define IMC_REG_WALK_COUNT    0x094u
#define IMC_REG_PAGE_OP_PAGE  0x098u
#define IMC_REG_PAGE_OP_KIND  0x09Cu
#define IMC_REG_BASE_INDEX    0x0A0u
#define IMC_REG_BASE_DATA(k)  (0x0C0u + 4u * (uint32_t)(k))
#define IMC_REG_ERR_STATUS    0x100u
#define IMC_REG_ERR_ADDR_LO   0x104u
#define IMC_REG_ERR_ADDR_HI   0x108u
#define IMC_REG_ERR_COUNT     0x10Cu
#define IMC_REG_IRQ_ENABLE    0x110u
#define IMC_REG_IRQ_STATUS    0x114u
#define IMC_REG_CNT(i)        (0x180u + 4u * (uint32_t)(i))
#define IMC_REG_SHADOW(r)     (0x200u + 16u * (uint32_t)(r))
#define IMC_REG_ACTIVE(r)     (0x300u + 16u * (uint32_t)(r))

#define IMC_BASE_DATA_WORDS   16u

/* PARAMS0 and PARAMS1 fields */
#define IMC_PARAMS0_META_ENTRIES(v)    ((v) & 0xFFFFu)
#define IMC_PARAMS0_READ_TRACKERS(v)   (((v) >> 16) & 0xFFu)
#define IMC_PARAMS0_WRITE_TRACKERS(v)  (((v) >> 24) & 0xFFu)
#define IMC_PARAMS1_BASE_ENTRIES(v)    ((v) & 0xFFu)
#define IMC_PARAMS1_REGIONS(v)         (((v) >> 8) & 0xFFu)
#define IMC_PARAMS1_PAGE_BITS(v)       (((v) >> 16) & 0xFFu)

/* CTRL and STATUS bits */
#define IMC_CTRL_ENABLE       (1u << 0)
#define IMC_STATUS_ENABLED    (1u << 0)
#define IMC_STATUS_POOL_LOW   (1u << 1)
#define IMC_STATUS_DN_QUIET   (1u << 2)

/* Address alignment of the table bases, in bits of the LO register that read zero */
#define IMC_META_BASE_ALIGN   7u
#define IMC_RING_BASE_ALIGN   6u
#define IMC_RING_ENTRIES_ALIGN 4u
#define IMC_ADDR_HI_MASK      0xFFu

/* Limits and reset values of the tuning registers */
#define IMC_RESERVE_MIN       8u
#define IMC_MIG_SHARE_MAX     8u
#define IMC_MIG_SHARE_MASK    0xFu
#define IMC_THRESH_MASK       0xFFFFu
#define IMC_DEAD_THRESH_MASK  0x1FFu
#define IMC_RESERVE_RESET     8u
#define IMC_MIG_SHARE_RESET   2u
#define IMC_HOT_THRESH_RESET  64u
#define IMC_COLD_THRESH_RESET 4u
#define IMC_DEAD_THRESH_RESET 64u

/* Command bits of CMD, CMD_BUSY, CMD_DONE and CMD_ERROR */
#define IMC_CMD_INIT          (1u << 0)
#define IMC_CMD_POOL_ADD      (1u << 1)
#define IMC_CMD_FLUSH         (1u << 2)
#define IMC_CMD_REGION_COMMIT (1u << 3)
#define IMC_CMD_WALK          (1u << 4)
#define IMC_CMD_PAGE_OP       (1u << 5)
#define IMC_CMD_BASE_LOAD     (1u << 6)
#define IMC_CMD_BASE_RETIRE   (1u << 7)
#define IMC_CMD_COUNT         8u

/* Argument field masks */
#define IMC_POOL_BASE_MASK    0x0FFFFFFFu
#define IMC_BASE_INDEX_MASK   0x3Fu
#define IMC_PAGE_OP_KIND_MASK 0x7u

/* PAGE_OP_KIND values */
#define IMC_OP_NONE           0u
#define IMC_OP_INIT           1u
#define IMC_OP_PACK           2u
#define IMC_OP_UNPACK         3u
#define IMC_OP_REPACK         4u

/* ERR_STATUS bits */
#define IMC_ERR_FG_READ       (1u << 0)
#define IMC_ERR_FG_WRITE      (1u << 1)
#define IMC_ERR_FILL          (1u << 2)
#define IMC_ERR_CODE          (1u << 3)
#define IMC_ERR_UNMATCHED     (1u << 4)
#define IMC_ERR_MIG_READ      (1u << 5)
#define IMC_ERR_MIG_WRITE     (1u << 6)
#define IMC_ERR_WRITEBACK     (1u << 7)
#define IMC_ERR_RING          (1u << 8)
#define IMC_ERR_KINDS         9u

/* IRQ_ENABLE and IRQ_STATUS bits; POOL_LOW follows the pool state and is not cleared by writing */
#define IMC_IRQ_CMD_DONE      (1u << 0)
#define IMC_IRQ_CMD_ERROR     (1u << 1)
#define IMC_IRQ_ERROR         (1u << 2)
#define IMC_IRQ_POOL_LOW      (1u << 3)

/* Counter indexes for IMC_REG_CNT */
#define IMC_CNT_RD_LINES      0u
#define IMC_CNT_WR_LINES      1u
#define IMC_CNT_META_HIT      2u
#define IMC_CNT_META_MISS     3u
#define IMC_CNT_GROW          4u
#define IMC_CNT_UNPACK        5u
#define IMC_CNT_PACK          6u
#define IMC_CNT_REPACK        7u
#define IMC_CNT_FREE_CHUNKS   8u
#define IMC_CNT_POOL_CHUNKS   9u
#define IMC_CNT_RING_HEAD     10u
#define IMC_CNT_RING_TAIL     11u
#define IMC_CNT_DN_DROPPED    12u
#define IMC_CNT_COUNT         13u

/* Region entry: word offsets inside IMC_REG_SHADOW(r) and IMC_REG_ACTIVE(r) */
#define IMC_REGION_FIRST_PAGE 0x0u
#define IMC_REGION_PAGE_COUNT 0x4u
#define IMC_REGION_MODE       0x8u
#define IMC_REGION_BASE       0xCu
#define IMC_REGION_MODE_MASK  0x3u
#define IMC_REGION_BASE_INDEX_MASK 0x3Fu
#define IMC_REGION_BASE_ENABLE (1u << 8)
#define IMC_REGIONS_MAX       8u

/* Region modes */
#define IMC_MODE_UNCOMPRESSED 0u
#define IMC_MODE_COMPRESSED   1u
#define IMC_MODE_ADAPTIVE     2u

/* Geometry */
#define IMC_LINE_BYTES        64u
#define IMC_PAGE_BYTES        4096u
#define IMC_PAGE_LINES        64u
#define IMC_GRANULE_BYTES     16u
#define IMC_CHUNK_BYTES       512u
#define IMC_PAGE_CHUNKS       8u
#define IMC_ENTRY_BYTES       128u
#define IMC_RING_ENTRY_BYTES  4u

/* Line encodings */
#define IMC_CODE_ZERO         0u
#define IMC_CODE_REPEAT       1u
#define IMC_CODE_B8D1         2u
#define IMC_CODE_B8D2         3u
#define IMC_CODE_B8D4         4u
#define IMC_CODE_B4D1         5u
#define IMC_CODE_B4D2         6u
#define IMC_CODE_B2D1         7u
#define IMC_CODE_BASE1        8u
#define IMC_CODE_BASE2        9u
#define IMC_CODE_BASE3        10u
#define IMC_CODE_RAW          11u
#define IMC_CODE_POISON       15u

/*
 * Metadata entry, 1024 bits stored little-endian in 128 bytes. Line L has a
 * 12-bit field at bit 12L (offset in bits 7:0, code in bits 11:8), chunk
 * pointer i is 28 bits at bit 768 + 28i, and the header is the 32-bit word at
 * byte 124.
 */
#define IMC_ENTRY_FIELD_BITS  12u
#define IMC_ENTRY_FIELD_LSB(line) (12u * (uint32_t)(line))
#define IMC_FIELD_OFFSET(f)   ((f) & 0xFFu)
#define IMC_FIELD_CODE(f)     (((f) >> 8) & 0xFu)
#define IMC_OFFSET_CHUNK(o)   (((o) >> 5) & 0x7u)
#define IMC_OFFSET_GRANULE(o) ((o) & 0x1Fu)
#define IMC_ENTRY_PTR_BITS    28u
#define IMC_ENTRY_PTR_LSB(i)  (768u + 28u * (uint32_t)(i))
#define IMC_ENTRY_HEADER_BYTE 124u

/* Header word fields */
#define IMC_HDR_STATE(h)      ((h) & 0x1u)
#define IMC_HDR_CHUNKS(h)     (((h) >> 1) & 0xFu)
#define IMC_HDR_BASE_IDX(h)   (((h) >> 5) & 0x3Fu)
#define IMC_HDR_BASE_VALID(h) (((h) >> 11) & 0x1u)
#define IMC_HDR_BUMP(h)       (((h) >> 12) & 0x1FFu)
#define IMC_HDR_DEAD(h)       (((h) >> 21) & 0x1FFu)

/* Page states */
#define IMC_PAGE_PACKED       0u
#define IMC_PAGE_UNPACKED     1u

#endif
