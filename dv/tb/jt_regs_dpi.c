#include <string.h>

#include "jt_regs.h"

struct jt_name_value {
  const char *name;
  long long value;
};

#define JT_ENTRY(macro) {#macro, (long long)(macro)}

/* REGISTER OFFSETS */
static const struct jt_name_value jt_registers[] = {
    JT_ENTRY(JT_REG_ID),
    JT_ENTRY(JT_REG_BUILD),
    JT_ENTRY(JT_REG_CONTROL),
    JT_ENTRY(JT_REG_STATUS),
    JT_ENTRY(JT_REG_METER_LIMIT),
    JT_ENTRY(JT_REG_SWEEP_INTERVAL),
    JT_ENTRY(JT_REG_TIME),
    JT_ENTRY(JT_REG_ERROR_COUNT),
    JT_ENTRY(JT_REG_COMMAND),
    JT_ENTRY(JT_REG_COMMAND_TIME),
    JT_ENTRY(JT_REG_PROFILE_MODE),
    JT_ENTRY(JT_REG_PROFILE_CIR),
    JT_ENTRY(JT_REG_PROFILE_EIR),
    JT_ENTRY(JT_REG_PROFILE_CBS),
    JT_ENTRY(JT_REG_PROFILE_EBS),
    JT_ENTRY(JT_REG_SNAP_MODE),
    JT_ENTRY(JT_REG_SNAP_CIR),
    JT_ENTRY(JT_REG_SNAP_EIR),
    JT_ENTRY(JT_REG_SNAP_CBS),
    JT_ENTRY(JT_REG_SNAP_EBS),
    JT_ENTRY(JT_REG_SNAP_COMMITTED_LO),
    JT_ENTRY(JT_REG_SNAP_COMMITTED_HI),
    JT_ENTRY(JT_REG_SNAP_EXCESS_LO),
    JT_ENTRY(JT_REG_SNAP_EXCESS_HI),
    JT_ENTRY(JT_REG_SNAP_TIME),
    JT_ENTRY(JT_REG_COUNT_GREEN_PACKETS),
    JT_ENTRY(JT_REG_COUNT_GREEN_BYTES_LO),
    JT_ENTRY(JT_REG_COUNT_GREEN_BYTES_HI),
    JT_ENTRY(JT_REG_COUNT_YELLOW_PACKETS),
    JT_ENTRY(JT_REG_COUNT_YELLOW_BYTES_LO),
    JT_ENTRY(JT_REG_COUNT_YELLOW_BYTES_HI),
    JT_ENTRY(JT_REG_COUNT_RED_PACKETS),
    JT_ENTRY(JT_REG_COUNT_RED_BYTES_LO),
    JT_ENTRY(JT_REG_COUNT_RED_BYTES_HI),
};

/* FIELDS AND CODES */
static const struct jt_name_value jt_constants[] = {
    JT_ENTRY(JT_ID_VALUE),
    JT_ENTRY(JT_BUILD_LOG2_METERS_SHIFT),
    JT_ENTRY(JT_BUILD_LOG2_METERS_MASK),
    JT_ENTRY(JT_BUILD_TIME_WIDTH_SHIFT),
    JT_ENTRY(JT_BUILD_TIME_WIDTH_MASK),
    JT_ENTRY(JT_BUILD_IDLE_GAP_SHIFT),
    JT_ENTRY(JT_BUILD_IDLE_GAP_MASK),
    JT_ENTRY(JT_CMD_SNAPSHOT),
    JT_ENTRY(JT_CMD_COMMIT),
    JT_ENTRY(JT_CMD_COMMIT_INIT),
    JT_ENTRY(JT_CMD_COUNT_READ),
    JT_ENTRY(JT_CMD_COUNT_READ_CLEAR),
    JT_ENTRY(JT_CMD_INIT),
    JT_ENTRY(JT_COMMAND_METER_SHIFT),
    JT_ENTRY(JT_COMMAND_METER_MASK),
    JT_ENTRY(JT_COMMAND_OPCODE_SHIFT),
    JT_ENTRY(JT_COMMAND_OPCODE_MASK),
    JT_ENTRY(JT_CONTROL_ENABLE),
    JT_ENTRY(JT_STATUS_INIT_BUSY),
    JT_ENTRY(JT_STATUS_CMD_BUSY),
    JT_ENTRY(JT_STATUS_LATE),
    JT_ENTRY(JT_MODE_MODE_SHIFT),
    JT_ENTRY(JT_MODE_MODE_MASK),
    JT_ENTRY(JT_MODE_COUPLE),
    JT_ENTRY(JT_MODE_COLOR_AWARE),
    JT_ENTRY(JT_MODE_PACKET_MODE),
    JT_ENTRY(JT_MODE_SRTCM),
    JT_ENTRY(JT_MODE_TRTCM),
    JT_ENTRY(JT_MODE_RFC4115),
    JT_ENTRY(JT_ACTION_PASS),
    JT_ENTRY(JT_ACTION_REMARK),
    JT_ENTRY(JT_ACTION_DROP),
    JT_ENTRY(JT_MODE_ACTION_GREEN_SHIFT),
    JT_ENTRY(JT_MODE_ACTION_YELLOW_SHIFT),
    JT_ENTRY(JT_MODE_ACTION_RED_SHIFT),
    JT_ENTRY(JT_MODE_ACTION_MASK),
    JT_ENTRY(JT_MODE_LENGTH_ADJUST_SHIFT),
    JT_ENTRY(JT_MODE_LENGTH_ADJUST_MASK),
    JT_ENTRY(JT_RATE_MANT_SHIFT),
    JT_ENTRY(JT_RATE_MANT_MASK),
    JT_ENTRY(JT_RATE_EXP_SHIFT),
    JT_ENTRY(JT_RATE_EXP_MASK),
    JT_ENTRY(JT_BURST_MASK),
    JT_ENTRY(JT_RESP_OKAY),
    JT_ENTRY(JT_RESP_SLVERR),
};

/* Some simulators build this file as C++, so the exports keep C linkage. */
#ifdef __cplusplus
extern "C" {
#endif

/* LOOKUP */
static long long jt_find(const struct jt_name_value *table, size_t count,
                         const char *name) {
  size_t i;
  for (i = 0; i < count; i++) {
    if (strcmp(table[i].name, name) == 0) {
      return table[i].value;
    }
  }
  return -1;
}

/* The name is given without the JT_REG_ prefix, as in the register map. */
int jt_reg_offset(const char *name) {
  static char full[64];
  size_t length = strlen(name);
  if (length + 8 >= sizeof(full)) {
    return -1;
  }
  memcpy(full, "JT_REG_", 7);
  memcpy(full + 7, name, length + 1);
  return (int)jt_find(jt_registers, sizeof(jt_registers) / sizeof(jt_registers[0]), full);
}

/* Constants are looked up by their full macro name. Unknown names give -1. */
long long jt_const(const char *name) {
  return jt_find(jt_constants, sizeof(jt_constants) / sizeof(jt_constants[0]), name);
}

/* HEADER PACKING HELPERS */
int jt_header_command(int opcode, int meter) {
  return (int)jt_command((uint32_t)opcode, (uint32_t)meter);
}

int jt_header_rate(int mant, int expo) { return (int)jt_rate((uint32_t)mant, (uint32_t)expo); }

int jt_header_mode(int mode, int flags, int action_green, int action_yellow, int action_red,
                   int length_adjust) {
  return (int)jt_mode((uint32_t)mode, (uint32_t)flags, (uint32_t)action_green,
                      (uint32_t)action_yellow, (uint32_t)action_red, (int32_t)length_adjust);
}

#ifdef __cplusplus
}
#endif
