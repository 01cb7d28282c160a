#ifndef JT_SHP_REGS_H
#define JT_SHP_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */
#define JT_SHP_REG_ID                   0x000u
#define JT_SHP_REG_BUILD                0x004u
#define JT_SHP_REG_STATUS               0x008u
#define JT_SHP_REG_TIME_LO              0x00Cu
#define JT_SHP_REG_TIME_HI              0x010u
#define JT_SHP_REG_DUPLICATE_COUNT      0x014u
#define JT_SHP_REG_RANGE_COUNT          0x018u
#define JT_SHP_REG_COMMAND              0x020u

#define JT_SHP_REG_PROFILE_INTERVAL     0x040u
#define JT_SHP_REG_PROFILE_TOLERANCE_LO 0x044u
#define JT_SHP_REG_PROFILE_TOLERANCE_HI 0x048u
#define JT_SHP_REG_PROFILE_CONTROL      0x04Cu

#define JT_SHP_REG_READ_INTERVAL        0x080u
#define JT_SHP_REG_READ_TOLERANCE_LO    0x084u
#define JT_SHP_REG_READ_TOLERANCE_HI    0x088u
#define JT_SHP_REG_READ_CONTROL         0x08Cu
#define JT_SHP_REG_READ_TAT_FRAC        0x090u
#define JT_SHP_REG_READ_TAT_LO          0x094u
#define JT_SHP_REG_READ_TAT_HI          0x098u
#define JT_SHP_REG_READ_FLAGS           0x09Cu

/* Every *_MASK below applies to the field after it is shifted down to bit 0. */

/* IDENTIFICATION */
#define JT_SHP_ID_VALUE                 0x4A545348u

#define JT_SHP_BUILD_LOG2_QUEUES_SHIFT  0u
#define JT_SHP_BUILD_LOG2_QUEUES_MASK   0x1Fu
#define JT_SHP_BUILD_LOG2_SLOTS_SHIFT   8u
#define JT_SHP_BUILD_LOG2_SLOTS_MASK    0x1Fu

/* STATUS */
#define JT_SHP_STATUS_INIT_BUSY         0x1u
#define JT_SHP_STATUS_CMD_BUSY          0x2u

/* COMMAND */
#define JT_SHP_COMMAND_INDEX_SHIFT      0u
#define JT_SHP_COMMAND_INDEX_MASK       0xFFFu
#define JT_SHP_COMMAND_TARGET_SHIFT     16u
#define JT_SHP_COMMAND_TARGET_MASK      0x3u
#define JT_SHP_COMMAND_OPCODE_SHIFT     20u
#define JT_SHP_COMMAND_OPCODE_MASK      0x7u

#define JT_SHP_TARGET_QUEUE             0u
#define JT_SHP_TARGET_NODE              1u
#define JT_SHP_TARGET_PORT              2u

#define JT_SHP_CMD_COMMIT               1u
#define JT_SHP_CMD_COMMIT_REFILL        2u
#define JT_SHP_CMD_READ                 3u

/* INTERVAL, PROFILE_INTERVAL AND READ_INTERVAL */
#define JT_SHP_INTERVAL_MANT_SHIFT      0u
#define JT_SHP_INTERVAL_MANT_MASK       0x3FFFFu
#define JT_SHP_INTERVAL_EXP_SHIFT       24u
#define JT_SHP_INTERVAL_EXP_MASK        0x1Fu

/* TOLERANCE, 44 bits split over two registers */
#define JT_SHP_TOLERANCE_HI_MASK        0xFFFu

/* CONTROL, PROFILE_CONTROL AND READ_CONTROL */
#define JT_SHP_CONTROL_ENABLE           0x1u
#define JT_SHP_CONTROL_ADJUST_SHIFT     8u
#define JT_SHP_CONTROL_ADJUST_MASK      0x3Fu

/* READ_TAT_FRAC holds TAT bits 23:0, READ_TAT_LO bits 55:24, READ_TAT_HI bits 87:56. */
#define JT_SHP_TAT_FRAC_MASK            0xFFFFFFu

/* READ_FLAGS */
#define JT_SHP_FLAG_ENABLE              0x1u
#define JT_SHP_FLAG_HEAD                0x2u
#define JT_SHP_FLAG_OK                  0x4u
#define JT_SHP_FLAG_IN_FLIGHT           0x8u
#define JT_SHP_FLAG_CALENDAR            0x10u

/* BUS RESPONSES */
#define JT_SHP_RESP_OKAY                0u
#define JT_SHP_RESP_SLVERR              2u

/* FIELD PACKING */
static inline uint32_t jt_shp_command(uint32_t opcode, uint32_t target, uint32_t index)
{
    return ((opcode & JT_SHP_COMMAND_OPCODE_MASK) << JT_SHP_COMMAND_OPCODE_SHIFT) |
           ((target & JT_SHP_COMMAND_TARGET_MASK) << JT_SHP_COMMAND_TARGET_SHIFT) |
           ((index & JT_SHP_COMMAND_INDEX_MASK) << JT_SHP_COMMAND_INDEX_SHIFT);
}

static inline uint32_t jt_shp_interval(uint32_t mant, uint32_t expo)
{
    return ((mant & JT_SHP_INTERVAL_MANT_MASK) << JT_SHP_INTERVAL_MANT_SHIFT) |
           ((expo & JT_SHP_INTERVAL_EXP_MASK) << JT_SHP_INTERVAL_EXP_SHIFT);
}

static inline uint32_t jt_shp_tolerance_lo(uint64_t tolerance)
{
    return (uint32_t)tolerance;
}

static inline uint32_t jt_shp_tolerance_hi(uint64_t tolerance)
{
    return (uint32_t)(tolerance >> 32) & JT_SHP_TOLERANCE_HI_MASK;
}

/* Adjust is a signed field, two's complement in six bits. */
static inline uint32_t jt_shp_control(uint32_t enable, int32_t adjust)
{
    return (enable ? JT_SHP_CONTROL_ENABLE : 0u) |
           (((uint32_t)adjust & JT_SHP_CONTROL_ADJUST_MASK) << JT_SHP_CONTROL_ADJUST_SHIFT);
}

#endif
