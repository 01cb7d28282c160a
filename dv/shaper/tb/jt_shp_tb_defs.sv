// Register map, encodings and record types of the shaper testbench.

typedef logic signed [127:0] jt_shp_tat_t;  // 2^-24 clocks

// TARGETS AND OPCODES
localparam int JT_SHP_TARGET_QUEUE = 0;
localparam int JT_SHP_TARGET_NODE = 1;
localparam int JT_SHP_TARGET_PORT = 2;

localparam int JT_SHP_OP_COMMIT = 1;
localparam int JT_SHP_OP_COMMIT_REFILL = 2;
localparam int JT_SHP_OP_READ = 3;

// REGISTER OFFSETS
localparam int JT_SHP_REG_ID = 'h000;
localparam int JT_SHP_REG_BUILD = 'h004;
localparam int JT_SHP_REG_STATUS = 'h008;
localparam int JT_SHP_REG_TIME_LO = 'h00C;
localparam int JT_SHP_REG_TIME_HI = 'h010;
localparam int JT_SHP_REG_DUPLICATE_COUNT = 'h014;
localparam int JT_SHP_REG_RANGE_COUNT = 'h018;
localparam int JT_SHP_REG_COMMAND = 'h020;
localparam int JT_SHP_REG_PROFILE_INTERVAL = 'h040;
localparam int JT_SHP_REG_PROFILE_TOLERANCE_LO = 'h044;
localparam int JT_SHP_REG_PROFILE_TOLERANCE_HI = 'h048;
localparam int JT_SHP_REG_PROFILE_CONTROL = 'h04C;
localparam int JT_SHP_REG_READ_INTERVAL = 'h080;
localparam int JT_SHP_REG_READ_TOLERANCE_LO = 'h084;
localparam int JT_SHP_REG_READ_TOLERANCE_HI = 'h088;
localparam int JT_SHP_REG_READ_CONTROL = 'h08C;
localparam int JT_SHP_REG_READ_TAT_FRAC = 'h090;
localparam int JT_SHP_REG_READ_TAT_LO = 'h094;
localparam int JT_SHP_REG_READ_TAT_HI = 'h098;
localparam int JT_SHP_REG_READ_FLAGS = 'h09C;

localparam bit [31:0] JT_SHP_ID_VALUE = 32'h4A54_5348;

// Bits a profile register may hold; a write with any other bit set is refused.
localparam bit [31:0] JT_SHP_INTERVAL_MASK = 32'h1F03_FFFF;
localparam bit [31:0] JT_SHP_TOLERANCE_HI_MASK = 32'h0000_0FFF;
localparam bit [31:0] JT_SHP_CONTROL_MASK = 32'h0000_3F01;
localparam bit [31:0] JT_SHP_COMMAND_MASK = 32'h0073_0FFF;

// FLAG BITS
localparam int JT_SHP_FLAG_ENABLE = 0;
localparam int JT_SHP_FLAG_HEAD = 1;
localparam int JT_SHP_FLAG_OK = 2;
localparam int JT_SHP_FLAG_SERVICE = 3;
localparam int JT_SHP_FLAG_CALENDAR = 4;

// RATE CLASSES
localparam int JT_SHP_RATE_UNSHAPED = 0;
localparam int JT_SHP_RATE_FAST = 1;
localparam int JT_SHP_RATE_SLOW = 2;
localparam int JT_SHP_RATE_MIXED = 3;

// LENGTH MIXES
localparam int JT_SHP_LENGTH_MIXED = 0;
localparam int JT_SHP_LENGTH_SHORT = 1;
localparam int JT_SHP_LENGTH_LONG = 2;

// A slot is taken at the first idle cycle from the cycle the command's response rises, so the
// request path adds no delay.
localparam int JT_SHP_REQUEST_LAG = 0;

localparam longint JT_SHP_NEVER = 64'sh3FFF_FFFF_FFFF_FFFF;

typedef struct {
  bit enable;
  int adjust;  // -32 to 31 bytes
  longint unsigned tolerance;  // 44 bits, whole clocks
  int unsigned mant;  // 18 bits, zero is unshaped
  int unsigned expo;  // 5 bits
} jt_shp_profile_s;

// Raw READ_* words of one command.
typedef struct {
  bit [31:0] interval;
  bit [31:0] tolerance_lo;
  bit [31:0] tolerance_hi;
  bit [31:0] control;
  bit [31:0] tat_frac;
  bit [31:0] tat_lo;
  bit [31:0] tat_hi;
  bit [31:0] flags;
} jt_shp_readback_s;

// PROFILE WORDS
function automatic bit [31:0] jt_shp_interval_word(jt_shp_profile_s profile);
  return (32'(profile.expo & 'h1F) << 24) | 32'(profile.mant & 'h3FFFF);
endfunction

function automatic bit [31:0] jt_shp_control_word(jt_shp_profile_s profile);
  return (32'(profile.adjust & 'h3F) << 8) | 32'(profile.enable);
endfunction

function automatic jt_shp_profile_s jt_shp_profile_of_words(bit [31:0] interval, bit [31:0] low,
                                                            bit [31:0] high, bit [31:0] control);
  jt_shp_profile_s profile;
  profile.mant = interval[17:0];
  profile.expo = interval[28:24];
  profile.tolerance = {20'b0, high[11:0], low};
  profile.enable = control[0];
  profile.adjust = int'($signed(control[13:8]));
  return profile;
endfunction

function automatic jt_shp_tat_t jt_shp_tat_of_words(bit [31:0] frac, bit [31:0] low,
                                                    bit [31:0] high);
  logic [87:0] raw = {high, low, frac[23:0]};
  return jt_shp_tat_t'($signed(raw));
endfunction

function automatic string jt_shp_profile_text(jt_shp_profile_s profile);
  return $sformatf("enable %0d adjust %0d tolerance %0d mant %0d exp %0d", profile.enable,
                   profile.adjust, profile.tolerance, profile.mant, profile.expo);
endfunction

function automatic bit jt_shp_same_profile(jt_shp_profile_s a, jt_shp_profile_s b);
  return a.enable == b.enable && a.adjust == b.adjust && a.tolerance == b.tolerance &&
      a.mant == b.mant && a.expo == b.expo;
endfunction

function automatic string jt_shp_target_name(int target);
  case (target)
    JT_SHP_TARGET_QUEUE: return "queue";
    JT_SHP_TARGET_NODE: return "node";
    default: return "port";
  endcase
endfunction

// A TAT as whole clocks and a fraction, for messages.
function automatic string jt_shp_tat_text(jt_shp_tat_t tat);
  jt_shp_tat_t whole = tat >>> 24;
  return $sformatf("%0d+%0d/2^24", whole, tat - (whole <<< 24));
endfunction
