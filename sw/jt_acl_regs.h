#ifndef JT_ACL_REGS_H
#define JT_ACL_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */
#define JT_ACL_REG_ID                   0x000u
#define JT_ACL_REG_BUILD                0x004u
#define JT_ACL_REG_STATUS               0x008u
#define JT_ACL_REG_COMMAND              0x00Cu
#define JT_ACL_REG_ERROR_COUNT          0x010u
#define JT_ACL_REG_GLOBAL_DEFAULT       0x014u

#define JT_ACL_REG_STAGE0               0x040u
#define JT_ACL_REG_READ0                0x060u
#define JT_ACL_ENTRY_WORDS              8u

#define JT_ACL_REG_STAGE(k)             (JT_ACL_REG_STAGE0 + 4u * (uint32_t)(k))
#define JT_ACL_REG_READ(k)              (JT_ACL_REG_READ0 + 4u * (uint32_t)(k))

/* Every *_MASK below applies to the field after it is shifted down to bit 0. */

/* IDENTIFICATION */
#define JT_ACL_ID_VALUE                 0x4A54414Cu

#define JT_ACL_BUILD_LOG2_LISTS_SHIFT   0u
#define JT_ACL_BUILD_LOG2_LISTS_MASK    0xFu
#define JT_ACL_BUILD_LEVELS_SHIFT       4u
#define JT_ACL_BUILD_LEVELS_MASK        0xFu
#define JT_ACL_BUILD_LOG2_LEVEL_SHIFT   8u
#define JT_ACL_BUILD_LOG2_LEVEL_MASK    0xFu
#define JT_ACL_BUILD_LOG2_ROWS_SHIFT    12u
#define JT_ACL_BUILD_LOG2_ROWS_MASK     0xFu
#define JT_ACL_BUILD_WAYS_SHIFT         16u
#define JT_ACL_BUILD_WAYS_MASK          0xFu
#define JT_ACL_BUILD_LOG2_RULES_SHIFT   20u
#define JT_ACL_BUILD_LOG2_RULES_MASK    0xFu
#define JT_ACL_BUILD_SPILL_SHIFT        24u
#define JT_ACL_BUILD_SPILL_MASK         0x3Fu

/* STATUS */
#define JT_ACL_STATUS_CMD_BUSY          0x1u
#define JT_ACL_STATUS_CMD_PENDING       0x2u

/* COMMAND */
#define JT_ACL_COMMAND_INDEX_SHIFT      0u
#define JT_ACL_COMMAND_INDEX_MASK       0xFFFFu
#define JT_ACL_COMMAND_TABLE_SHIFT      16u
#define JT_ACL_COMMAND_TABLE_MASK       0xFu
#define JT_ACL_COMMAND_READ             0x01000000u

#define JT_ACL_TABLE_ROOT               0u
#define JT_ACL_TABLE_LEVEL(k)           ((uint32_t)(k))
#define JT_ACL_TABLE_BUCKET             5u
#define JT_ACL_TABLE_SPILL              6u
#define JT_ACL_TABLE_RESULT             7u

/* A bucket index has the way in bits 2:0 and the row above them. */
#define JT_ACL_BUCKET_WAY_BITS          3u

/* GLOBAL_DEFAULT */
#define JT_ACL_GLOBAL_DEFAULT_MASK      0xFFFFu

/* NODE WORD (a level entry, and bits 73:0 of a root entry) */
#define JT_ACL_NODE_KIND_SHIFT          0u
#define JT_ACL_NODE_KIND_MASK           0x3u
#define JT_ACL_NODE_COUNT_SHIFT         2u
#define JT_ACL_NODE_COUNT_MASK          0xFu
#define JT_ACL_NODE_POSITION_SHIFT(i)   (6u + 7u * (uint32_t)(i))
#define JT_ACL_NODE_POSITION_MASK       0x7Fu
#define JT_ACL_NODE_BASE_SHIFT          62u
#define JT_ACL_NODE_BASE_MASK           0xFFFu
#define JT_ACL_LEAF_ROW_SHIFT           2u
#define JT_ACL_LEAF_ROW_MASK            0x7FFu
#define JT_ACL_LEAF_WAY_MASK_SHIFT      13u
#define JT_ACL_LEAF_WAY_MASK_MASK       0xFFu

#define JT_ACL_KIND_EMPTY               0u
#define JT_ACL_KIND_NODE                1u
#define JT_ACL_KIND_LEAF                2u

/* ROOT ENTRY */
#define JT_ACL_ROOT_DEFAULT_SHIFT       74u
#define JT_ACL_ROOT_DEFAULT_MASK        0xFFFFu
#define JT_ACL_ROOT_SPILL_MASK_SHIFT    90u
#define JT_ACL_ROOT_SPILL_MASK_MASK     0xFFFFFFFFu
#define JT_ACL_ROOT_ENABLE_SHIFT        122u

/* RULE ENTRY (bucket ways and spill entries) */
#define JT_ACL_RULE_VALID_SHIFT         0u
#define JT_ACL_RULE_SRC_VALUE_SHIFT     1u
#define JT_ACL_RULE_SRC_MASK_SHIFT      33u
#define JT_ACL_RULE_DST_VALUE_SHIFT     65u
#define JT_ACL_RULE_DST_MASK_SHIFT      97u
#define JT_ACL_RULE_SRC_PORT_LO_SHIFT   129u
#define JT_ACL_RULE_SRC_PORT_HI_SHIFT   145u
#define JT_ACL_RULE_DST_PORT_LO_SHIFT   161u
#define JT_ACL_RULE_DST_PORT_HI_SHIFT   177u
#define JT_ACL_RULE_PROTO_VALUE_SHIFT   193u
#define JT_ACL_RULE_PROTO_MASK_SHIFT    201u
#define JT_ACL_RULE_PRIORITY_SHIFT      209u
#define JT_ACL_RULE_ID_SHIFT            225u
#define JT_ACL_RULE_ID_MASK             0x1FFFu

/* RESULT ENTRY */
#define JT_ACL_RESULT_MASK              0xFFFFu

/* BUS RESPONSES */
#define JT_ACL_RESP_OKAY                0u
#define JT_ACL_RESP_SLVERR              2u

/* FIELD PACKING */
static inline uint32_t jt_acl_command(uint32_t table, uint32_t index, int read)
{
    return ((index & JT_ACL_COMMAND_INDEX_MASK) << JT_ACL_COMMAND_INDEX_SHIFT) |
           ((table & JT_ACL_COMMAND_TABLE_MASK) << JT_ACL_COMMAND_TABLE_SHIFT) |
           (read ? JT_ACL_COMMAND_READ : 0u);
}

static inline uint32_t jt_acl_bucket_index(uint32_t row, uint32_t way)
{
    return (row << JT_ACL_BUCKET_WAY_BITS) | (way & ((1u << JT_ACL_BUCKET_WAY_BITS) - 1u));
}

/* Places a field of up to 32 bits at bit position lsb of an eight-word entry. */
static inline void jt_acl_entry_put(uint32_t entry[JT_ACL_ENTRY_WORDS], uint32_t lsb,
                                    uint32_t width, uint32_t value)
{
    for (uint32_t bit = 0; bit < width; bit++) {
        uint32_t position = lsb + bit;
        uint32_t mask = 1u << (position % 32u);
        if ((value >> bit) & 1u)
            entry[position / 32u] |= mask;
        else
            entry[position / 32u] &= ~mask;
    }
}

static inline uint32_t jt_acl_entry_get(const uint32_t entry[JT_ACL_ENTRY_WORDS], uint32_t lsb,
                                        uint32_t width)
{
    uint32_t value = 0;
    for (uint32_t bit = 0; bit < width; bit++) {
        uint32_t position = lsb + bit;
        value |= ((entry[position / 32u] >> (position % 32u)) & 1u) << bit;
    }
    return value;
}

#endif
