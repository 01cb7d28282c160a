#ifndef JT_REGS_H
#define JT_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */
#define JT_REG_ID                     0x000u
#define JT_REG_BUILD                  0x004u
#define JT_REG_CONTROL                0x008u
#define JT_REG_STATUS                 0x00Cu
#define JT_REG_METER_LIMIT            0x010u
#define JT_REG_SWEEP_INTERVAL         0x014u
#define JT_REG_TIME                   0x018u
#define JT_REG_ERROR_COUNT            0x01Cu
#define JT_REG_COMMAND                0x020u
#define JT_REG_COMMAND_TIME           0x024u

#define JT_REG_PROFILE_MODE           0x040u
#define JT_REG_PROFILE_CIR            0x044u
#define JT_REG_PROFILE_EIR            0x048u
#define JT_REG_PROFILE_CBS            0x04Cu
#define JT_REG_PROFILE_EBS            0x050u

#define JT_REG_SNAP_MODE              0x080u
#define JT_REG_SNAP_CIR               0x084u
#define JT_REG_SNAP_EIR               0x088u
#define JT_REG_SNAP_CBS               0x08Cu
#define JT_REG_SNAP_EBS               0x090u
#define JT_REG_SNAP_COMMITTED_LO      0x094u
#define JT_REG_SNAP_COMMITTED_HI      0x098u
#define JT_REG_SNAP_EXCESS_LO         0x09Cu
#define JT_REG_SNAP_EXCESS_HI         0x0A0u
#define JT_REG_SNAP_TIME              0x0A4u

#define JT_REG_COUNT_GREEN_PACKETS    0x0C0u
#define JT_REG_COUNT_GREEN_BYTES_LO   0x0C4u
#define JT_REG_COUNT_GREEN_BYTES_HI   0x0C8u
#define JT_REG_COUNT_YELLOW_PACKETS   0x0CCu
#define JT_REG_COUNT_YELLOW_BYTES_LO  0x0D0u
#define JT_REG_COUNT_YELLOW_BYTES_HI  0x0D4u
#define JT_REG_COUNT_RED_PACKETS      0x0D8u
#define JT_REG_COUNT_RED_BYTES_LO     0x0DCu
#define JT_REG_COUNT_RED_BYTES_HI     0x0E0u

/* Every *_MASK below applies to the field after it is shifted down to bit 0. */

/* IDENTIFICATION */
#define JT_ID_VALUE                   0x4A54434Du

#define JT_BUILD_LOG2_METERS_SHIFT    0u
#define JT_BUILD_LOG2_METERS_MASK     0x1Fu
#define JT_BUILD_TIME_WIDTH_SHIFT     8u
#define JT_BUILD_TIME_WIDTH_MASK      0x3Fu
#define JT_BUILD_IDLE_GAP_SHIFT       16u
#define JT_BUILD_IDLE_GAP_MASK        0xFFFFu

/* CONTROL AND STATUS */
#define JT_CONTROL_ENABLE             0x1u

#define JT_STATUS_INIT_BUSY           0x1u
#define JT_STATUS_CMD_BUSY            0x2u
#define JT_STATUS_LATE                0x4u

/* COMMAND */
#define JT_COMMAND_METER_SHIFT        0u
#define JT_COMMAND_METER_MASK         0xFFFFu
#define JT_COMMAND_OPCODE_SHIFT       16u
#define JT_COMMAND_OPCODE_MASK        0xFu

#define JT_CMD_SNAPSHOT               1u
#define JT_CMD_COMMIT                 2u
#define JT_CMD_COMMIT_INIT            3u
#define JT_CMD_COUNT_READ             4u
#define JT_CMD_COUNT_READ_CLEAR       5u
#define JT_CMD_INIT                   6u

/* PROFILE_MODE AND SNAP_MODE */
#define JT_MODE_MODE_SHIFT            0u
#define JT_MODE_MODE_MASK             0x3u
#define JT_MODE_COUPLE                0x4u
#define JT_MODE_COLOR_AWARE           0x8u
#define JT_MODE_PACKET_MODE           0x10u
#define JT_MODE_ACTION_GREEN_SHIFT    8u
#define JT_MODE_ACTION_YELLOW_SHIFT   10u
#define JT_MODE_ACTION_RED_SHIFT      12u
#define JT_MODE_ACTION_MASK           0x3u
#define JT_MODE_LENGTH_ADJUST_SHIFT   16u
#define JT_MODE_LENGTH_ADJUST_MASK    0x3Fu

#define JT_MODE_SRTCM                 0u
#define JT_MODE_TRTCM                 1u
#define JT_MODE_RFC4115               2u

#define JT_ACTION_PASS                0u
#define JT_ACTION_REMARK              1u
#define JT_ACTION_DROP                2u

/* RATES AND BURSTS */
#define JT_RATE_MANT_SHIFT            0u
#define JT_RATE_MANT_MASK             0x3FFFFu
#define JT_RATE_EXP_SHIFT             24u
#define JT_RATE_EXP_MASK              0x1Fu

#define JT_BURST_MASK                 0xFFFFFFu

/* BUS RESPONSES */
#define JT_RESP_OKAY                  0u
#define JT_RESP_SLVERR                2u

/* FIELD PACKING */
static inline uint32_t jt_command(uint32_t opcode, uint32_t meter)
{
    return ((opcode & JT_COMMAND_OPCODE_MASK) << JT_COMMAND_OPCODE_SHIFT) |
           ((meter & JT_COMMAND_METER_MASK) << JT_COMMAND_METER_SHIFT);
}

static inline uint32_t jt_rate(uint32_t mant, uint32_t expo)
{
    return ((mant & JT_RATE_MANT_MASK) << JT_RATE_MANT_SHIFT) |
           ((expo & JT_RATE_EXP_MASK) << JT_RATE_EXP_SHIFT);
}

/* Length adjust is a signed field, two's complement in six bits. */
static inline uint32_t jt_mode(uint32_t mode, uint32_t flags, uint32_t action_green,
                               uint32_t action_yellow, uint32_t action_red, int32_t length_adjust)
{
    return ((mode & JT_MODE_MODE_MASK) << JT_MODE_MODE_SHIFT) |
           (flags & (JT_MODE_COUPLE | JT_MODE_COLOR_AWARE | JT_MODE_PACKET_MODE)) |
           ((action_green & JT_MODE_ACTION_MASK) << JT_MODE_ACTION_GREEN_SHIFT) |
           ((action_yellow & JT_MODE_ACTION_MASK) << JT_MODE_ACTION_YELLOW_SHIFT) |
           ((action_red & JT_MODE_ACTION_MASK) << JT_MODE_ACTION_RED_SHIFT) |
           (((uint32_t)length_adjust & JT_MODE_LENGTH_ADJUST_MASK) << JT_MODE_LENGTH_ADJUST_SHIFT);
}

#endif
