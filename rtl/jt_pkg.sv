// Shared widths, encodings and the structs passed between the policer units.
package jt_pkg;

  // DESCRIPTOR AND VERDICT
  localparam int INDEX_W = 15;
  localparam int LENGTH_W = 14;
  localparam int COLOR_W = 2;
  localparam int TAG_W = 16;

  // TIME
  // Structs carry the widest time base. A build with a narrower time base keeps
  // the upper bits at zero and does every time difference modulo 2^TIME_W.
  localparam int STAMP_W = 32;

  // RATE, BURST AND BUCKET
  localparam int MANT_W = 18;
  localparam int EXP_W = 5;
  localparam int BURST_W = 24;
  localparam int FRAC_W = 36;
  localparam int BUCKET_W = BURST_W + FRAC_W;
  localparam int CREDIT_W = BUCKET_W + 1;  // saturates at 2^CREDIT_W - 1
  localparam int ADJUST_W = 6;
  localparam int ADJ_LENGTH_W = LENGTH_W + 1;
  localparam int COST_W = ADJ_LENGTH_W + FRAC_W;

  // COUNTERS
  localparam int PACKET_COUNT_W = 32;
  localparam int BYTE_COUNT_W = 40;

  // PIPELINE
  localparam int LATENCY = 14;
  localparam int STATE_WINDOW = 9;  // state ops between read and write-back
  localparam int COUNT_WINDOW = 4;  // counter ops between read and write-back
  localparam int DISTANCE_W = 4;

  // HOST
  localparam int AXI_ADDR_W = 12;
  localparam int AXI_DATA_W = 32;

  // ENCODINGS
  typedef enum logic [1:0] {
    MODE_SRTCM   = 2'd0,
    MODE_TRTCM   = 2'd1,
    MODE_RFC4115 = 2'd2
  } mode_e;

  typedef enum logic [1:0] {
    COLOR_GREEN  = 2'd0,
    COLOR_YELLOW = 2'd1,
    COLOR_RED    = 2'd2
  } color_e;

  typedef enum logic [1:0] {
    ACTION_PASS   = 2'd0,
    ACTION_REMARK = 2'd1,
    ACTION_DROP   = 2'd2
  } action_e;

  typedef enum logic [2:0] {
    OP_BUBBLE   = 3'd0,
    OP_PACKET   = 3'd1,
    OP_PASS     = 3'd2,
    OP_SWEEP    = 3'd3,
    OP_SNAPSHOT = 3'd4,
    OP_COMMIT   = 3'd5,
    OP_COUNT    = 3'd6
  } op_kind_e;

  // Slot requests from the host side
  typedef enum logic [1:0] {
    HOST_SNAPSHOT = 2'd0,
    HOST_COMMIT   = 2'd1,
    HOST_COUNT    = 2'd2
  } host_op_e;

  // PROFILE (config memory word)
  typedef struct packed {
    logic [MANT_W-1:0] mant;
    logic [EXP_W-1:0]  expo;
  } rate_t;

  typedef struct packed {
    mode_e                      mode;
    logic                       couple;         // RFC 4115 only
    logic                       color_aware;
    logic                       packet_mode;
    action_e                    action_green;
    action_e                    action_yellow;
    action_e                    action_red;
    logic signed [ADJUST_W-1:0] length_adjust;
    rate_t                      cir;
    rate_t                      eir;            // PIR in trTCM, unused in srTCM
    logic [BURST_W-1:0]         cbs;
    logic [BURST_W-1:0]         ebs;            // PBS in trTCM
  } profile_t;

  localparam int PROFILE_W = $bits(profile_t);

  // METER STATE (state memory word)
  typedef struct packed {
    logic [BUCKET_W-1:0] committed;
    logic [BUCKET_W-1:0] excess;     // peak bucket in trTCM
    logic [STAMP_W-1:0]  stamp;      // update time
  } meter_state_t;

  localparam int STATE_W = $bits(meter_state_t);

  // COUNTER ROW (counter memory word), indexed by color_e
  typedef struct packed {
    logic [PACKET_COUNT_W-1:0] packets;
    logic [BYTE_COUNT_W-1:0]   bytes;
  } color_count_t;

  typedef color_count_t [2:0] count_row_t;

  localparam int COUNT_ROW_W = $bits(count_row_t);

  // OP (built in R0, carried by every stage)
  // flag: PASS out of range, COMMIT set buckets full, COUNT clear
  typedef struct packed {
    op_kind_e            kind;
    logic [INDEX_W-1:0]  meter;
    logic [LENGTH_W-1:0] length;
    color_e              precolor;  // pre-color 3 is folded to red at intake
    logic [TAG_W-1:0]    tag;
    logic [STAMP_W-1:0]  stamp;
    logic                flag;
  } op_t;

  // HAZARD MATCH (stage 1 result, carried with the op)
  typedef struct packed {
    logic                  hit;
    logic [DISTANCE_W-1:0] distance;  // 1 to STATE_WINDOW when hit
  } match_t;

  // ACCRUAL TO DECISION (R8)
  // The loop terms are every sum that does not involve the base buckets.
  typedef struct packed {
    logic signed [BUCKET_W+3:0] cap_margin;  // credit C - cap C
    logic signed [BUCKET_W+3:0] committed_credit;  // credit C
    logic signed [BUCKET_W+3:0] committed_test;      // credit C - cost (commit: - clamp C, zero with init)
    logic signed [BUCKET_W+3:0] excess_cap_margin;  // credit E - cap E
    logic signed [BUCKET_W+3:0] coupled_cap_margin;  // credit E + credit C - cap C - cap E
    logic signed [BUCKET_W+3:0] excess_credit;  // credit E
    logic signed [BUCKET_W+3:0] coupled_credit;  // credit E + credit C - cap C
    logic signed [BUCKET_W+3:0] excess_test;  // credit E - cost (commit: - clamp E, zero with init)
    logic signed [BUCKET_W+3:0] coupled_test;  // credit E + credit C - cap C - cost
    logic [BUCKET_W-1:0] committed_cap;
    logic [BUCKET_W-1:0] excess_cap;
    logic [BUCKET_W-1:0]        committed_full;      // cap C - cost (commit: clamp C, or the new cap with init)
    logic [BUCKET_W-1:0] excess_full;  // cap E - cost (commit: clamp E, or the new cap with init)
    logic committed_cap_fits;  // cap C >= cost
    logic excess_cap_fits;  // cap E >= cost
    logic couple;  // overflow of C feeds E
  } loop_terms_t;

  // Decision result (R9), also the state write-back and the history entry
  typedef struct packed {
    logic         valid;  // state op
    op_t          op;
    meter_state_t state;
  } result_t;

  // Verdict-side data from decision to counters (R9)
  typedef struct packed {
    op_kind_e                kind;
    logic [INDEX_W-1:0]      meter;
    color_e                  color;            // the meter's color
    logic [ADJ_LENGTH_W-1:0] adjusted_length;
    logic                    clear;            // COUNT op with clear
  } count_op_t;

  // HELPERS
  function automatic logic is_state_op(op_kind_e kind);
    return kind inside {OP_PACKET, OP_SWEEP, OP_SNAPSHOT, OP_COMMIT};
  endfunction

  function automatic logic is_count_op(op_kind_e kind);
    return kind inside {OP_PACKET, OP_COUNT};
  endfunction

  // Slowest legal sweep interval for a table of num_meters and a time base of
  // time_w bits, with idle_gap the upstream idle-slot guarantee.
  function automatic longint unsigned sweep_interval_max(longint unsigned num_meters, int time_w,
                                                         longint unsigned idle_gap);
    return ((64'd1 << (time_w - 3)) / num_meters) - 2 * idle_gap;
  endfunction

endpackage
