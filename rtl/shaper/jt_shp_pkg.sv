// Shared widths, encodings and the structs passed between the shaper units.
package jt_shp_pkg;

  // QUEUES AND NODES
  // Port and struct fields carry the widest build. A build with fewer queues
  // keeps the upper index bits at zero.
  localparam int QUEUE_W = 12;
  localparam int NODE_SHIFT = 4;
  localparam int QUEUES_PER_NODE = 1 << NODE_SHIFT;
  localparam int NODE_W = QUEUE_W - NODE_SHIFT;
  localparam int LENGTH_W = 14;

  // TIME AND BUCKETS
  // A TAT is a signed count of 2^-24 clocks, so that a refill before the time
  // base reaches the tolerance stays exact.
  localparam int TIME_W = 64;
  localparam int FRAC_W = 24;
  localparam int TAT_W = TIME_W + FRAC_W;
  localparam int MANT_W = 18;
  localparam int EXP_W = 5;
  localparam int TOL_W = 44;
  localparam int ADJUST_W = 6;
  localparam int ADJ_LENGTH_W = LENGTH_W + 1;  // L + adjust, clamped at zero
  localparam int PRODUCT_W = ADJ_LENGTH_W + MANT_W;
  localparam int COST_W = PRODUCT_W + (1 << EXP_W) - 1;

  // CALENDAR
  localparam int SLOT_SHIFT = 5;  // 32 clocks a slot
  localparam int WALKERS = 2;

  // PIPELINE
  // Selection in S0, memory reads issued in S1, data in S4, dequeue port in
  // S5, write-back at the end of S7. The dequeue delay is for the testbenches.
  // verilator lint_off UNUSEDPARAM
  localparam int DEQUEUE_DELAY = 5;  // selection cycle to dequeue port cycle
  // verilator lint_on UNUSEDPARAM
  localparam int WRITEBACK_DELAY = 7;  // selection cycle to the write-back edge
  localparam int HOST_WAIT_LIMIT = 1024;

  // HOST
  localparam int AXI_ADDR_W = 12;
  localparam int AXI_DATA_W = 32;

  // ENCODINGS
  typedef enum logic [1:0] {
    OP_BUBBLE  = 2'd0,
    OP_DEQUEUE = 2'd1,
    OP_COMMIT  = 2'd2,
    OP_READ    = 2'd3
  } op_kind_e;

  typedef enum logic [1:0] {
    TARGET_QUEUE = 2'd0,
    TARGET_NODE  = 2'd1,
    TARGET_PORT  = 2'd2
  } target_e;

  // PROFILE
  // One layout for queues, nodes and the port. Queues keep the adjust field
  // but use their node's. The port has no enable.
  typedef struct packed {
    logic [MANT_W-1:0] mant;  // zero is unshaped
    logic [EXP_W-1:0]  expo;
  } interval_t;

  typedef struct packed {
    logic                       enable;
    logic signed [ADJUST_W-1:0] adjust;
    logic [TOL_W-1:0]           tolerance;  // whole clocks
    interval_t                  interval;   // 2^-24 clocks per byte
  } profile_t;

  localparam int PROFILE_W = $bits(profile_t);

  // OP (built in S0, carried by every stage)
  // A dequeue names its queue and the queue's node. A host op names its queue
  // or its node, by target.
  // The field keeps the specification's word, which the linter knows only as a
  // C++ library name.
  // verilator lint_off SYMRSVDWORD
  typedef struct packed {
    op_kind_e            kind;
    target_e             target;   // host ops
    logic [QUEUE_W-1:0]  queue;
    logic [NODE_W-1:0]   node;
    logic                refill;   // commit with refill
    logic [TIME_W-1:0]   stamp;    // time base in the selection cycle
  } op_t;
  // verilator lint_on SYMRSVDWORD

  // HOST OP REQUEST (registers to selector)
  typedef struct packed {
    op_kind_e           kind;    // OP_COMMIT or OP_READ
    target_e            target;
    logic [QUEUE_W-1:0] index;   // queue or node number
    logic               refill;
    logic               enable;  // commit: the new enable
  } host_op_t;

  // WRITE-BACK (update pipeline, end of S7)
  // due: the new TAT is at most the time base of the write-back cycle.
  typedef struct packed {
    logic                    valid;
    logic [QUEUE_W-1:0]      index;    // queue or node number
    logic                    dequeue;  // a dequeue's write-back, else a commit's
    logic                    due;
    logic signed [TAT_W-1:0] tat;
    logic signed [TIME_W-1:0] wake;    // TAT rounded up to whole clocks
  } writeback_t;

  // CALENDAR RELEASE (walker to selector)
  typedef struct packed {
    logic               valid;
    logic [QUEUE_W-1:0] index;
  } release_t;

  // READBACK
  typedef struct packed {
    logic enable;
    logic head;
    logic ok;
    logic service;
    logic calendar;
  } flags_t;

  typedef struct packed {
    profile_t                profile;
    logic signed [TAT_W-1:0] tat;
  } readback_t;

  // HELPERS
  function automatic int node_count(int num_queues);
    return num_queues >> NODE_SHIFT;
  endfunction

  function automatic int index_bits(int count);
    return (count > 1) ? $clog2(count) : 1;
  endfunction

  // Wake time of a TAT: the first whole clock at or after it
  function automatic logic signed [TIME_W-1:0] wake_of(logic signed [TAT_W-1:0] tat);
    return $signed(tat[TAT_W-1:FRAC_W]) + $signed(TIME_W'(tat[FRAC_W-1:0] != '0));
  endfunction

  // Worst lateness of a calendar release past its wake time, in clocks, for a
  // calendar of the given number of entities
  function automatic longint unsigned lateness_bound(longint unsigned entities);
    return 64 + 2 * entities + entities / 16;
  endfunction

endpackage
