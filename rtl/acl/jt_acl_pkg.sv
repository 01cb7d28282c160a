// Widths, entry formats, the slot and the command codes of the ACL lookup.
package jt_acl_pkg;

  // ENTRY FORMAT LIMITS
  // Entry fields have the reference build's widths in every build. A smaller
  // build takes child addresses, rows and rule IDs modulo its own sizes and
  // ignores mask bits past its ways and spill entries.
  localparam int MAX_LEVELS = 4;
  localparam int MAX_LEVEL_SIZE = 4096;
  localparam int MAX_WAYS = 8;
  localparam int MAX_ROWS = 2048;
  localparam int MAX_RULE_IDS = 8192;
  localparam int MAX_SPILL = 32;

  // KEY
  localparam int LIST_W = 8;
  localparam int ADDR_W = 32;
  localparam int PORT_W = 16;
  localparam int PROTO_W = 8;
  localparam int TAG_W = 16;

  // ENTRY FIELDS
  localparam int KIND_W = 2;
  localparam int COUNT_W = 4;
  localparam int GATHER_MAX = 8;  // key bits a node can name
  localparam int POSITION_W = 7;  // positions 104 to 127 read as zero
  localparam int BASE_W = $clog2(MAX_LEVEL_SIZE);
  localparam int ROW_W = $clog2(MAX_ROWS);
  localparam int RESULT_W = 16;
  localparam int PRIORITY_W = 16;
  localparam int RULE_ID_W = $clog2(MAX_RULE_IDS);

  // PIPELINE
  // Root read in S0, one level every four stages, bucket read in S(4 LEVELS + 4),
  // merge in S(4 LEVELS + 9), result read in S(4 LEVELS + 10). The RAM wrappers
  // give data three unheld edges after the read.
  localparam int RAM_DELAY = 3;
  localparam int LEVEL_STAGES = 4;
  localparam int SPILL_STAGE = 4;  // spill home stage in every build

  // HOST
  localparam int AXI_ADDR_W = 12;
  localparam int AXI_DATA_W = 32;
  localparam int STAGE_WORDS = 8;
  localparam int STAGE_W = STAGE_WORDS * AXI_DATA_W;
  localparam int INDEX_W = 16;

  // KEY LAYOUT
  // The first member is the most significant, so key bit 0 is source address
  // bit 0 and key bit 103 is protocol bit 7.
  typedef struct packed {
    logic [PROTO_W-1:0] protocol;
    logic [PORT_W-1:0]  dst_port;
    logic [PORT_W-1:0]  src_port;
    logic [ADDR_W-1:0]  dst_addr;
    logic [ADDR_W-1:0]  src_addr;
  } key_t;

  // TREE ENTRIES
  typedef enum logic [KIND_W-1:0] {
    KIND_EMPTY    = 2'd0,
    KIND_NODE     = 2'd1,
    KIND_LEAF     = 2'd2,
    KIND_RESERVED = 2'd3   // read as empty
  } kind_e;

  typedef struct packed {
    logic [BASE_W-1:0]                       base;
    logic [GATHER_MAX-1:0][POSITION_W-1:0]   positions;  // position i names index bit i
    logic [COUNT_W-1:0]                      count;      // above eight reads as eight
    kind_e                                   kind;
  } node_t;

  localparam int NODE_W = $bits(node_t);  // 74

  typedef struct packed {
    logic [NODE_W-ROW_W-MAX_WAYS-KIND_W-1:0] unused;
    logic [MAX_WAYS-1:0]                     way_mask;
    logic [ROW_W-1:0]                        row;
    kind_e                                   kind;
  } leaf_t;

  typedef struct packed {
    logic                 enable;          // held in flops beside the root RAM
    logic [MAX_SPILL-1:0] spill_mask;
    logic [RESULT_W-1:0]  default_result;
    node_t                node;
  } root_t;

  localparam int ROOT_W = $bits(root_t);  // 123
  localparam int ROOT_RAM_W = ROOT_W - 1;

  // RULES (bucket ways and spill entries)
  typedef struct packed {
    logic [RULE_ID_W-1:0]  rule_id;
    logic [PRIORITY_W-1:0] rule_priority;
    logic [PROTO_W-1:0]    protocol_mask;
    logic [PROTO_W-1:0]    protocol_value;
    logic [PORT_W-1:0]     dst_port_high;
    logic [PORT_W-1:0]     dst_port_low;
    logic [PORT_W-1:0]     src_port_high;
    logic [PORT_W-1:0]     src_port_low;
    logic [ADDR_W-1:0]     dst_mask;
    logic [ADDR_W-1:0]     dst_value;
    logic [ADDR_W-1:0]     src_mask;
    logic [ADDR_W-1:0]     src_value;
    logic                  valid;
  } rule_t;

  localparam int RULE_W = $bits(rule_t);  // 238

  // CANDIDATE (best match of a bucket row or of the spill)
  typedef struct packed {
    logic                  valid;
    logic [PRIORITY_W-1:0] rule_priority;
    logic [RULE_ID_W-1:0]  rule_id;
  } candidate_t;

  // COMMANDS
  typedef enum logic [3:0] {
    TABLE_ROOT   = 4'd0,
    TABLE_LEVEL1 = 4'd1,
    TABLE_LEVEL2 = 4'd2,
    TABLE_LEVEL3 = 4'd3,
    TABLE_LEVEL4 = 4'd4,
    TABLE_BUCKET = 4'd5,
    TABLE_SPILL  = 4'd6,
    TABLE_RESULT = 4'd7
  } table_e;

  // Bucket index: way in [2:0], row above it.
  localparam int WAY_INDEX_W = 3;

  typedef struct packed {
    logic               read;   // else write
    table_e             target;
    logic [INDEX_W-1:0] index;
  } command_t;

  // SLOT (one per unheld cycle, S0 onwards)
  typedef enum logic [1:0] {
    SLOT_IDLE    = 2'd0,
    SLOT_LOOKUP  = 2'd1,
    SLOT_COMMAND = 2'd2
  } slot_kind_e;

  typedef struct packed {
    slot_kind_e         kind;
    logic [LIST_W-1:0]  list;
    key_t               key;
    logic [TAG_W-1:0]   tag;
    logic               list_error;  // list at or above the build's count
    command_t           command;
  } slot_t;

  // The command is the low field of a slot, so that a home stage register can
  // keep it apart from the fields under reset.
  localparam int SLOT_W = $bits(slot_t);
  localparam int COMMAND_W = $bits(command_t);

  // WALK (root onwards)
  // use_global: disabled or out-of-range list, the miss result is the global
  // default rather than the list's own.
  typedef struct packed {
    logic                use_global;
    logic [RESULT_W-1:0] default_result;
    node_t               entry;
    logic [BASE_W-1:0]   child;  // next level's address when entry is a node
  } walk_t;

  // COMPLETION (units to registers)
  // done: a write made or read data captured, in the unheld cycle it happens.
  typedef struct packed {
    logic               done;
    logic [STAGE_W-1:0] data;  // read data, zero for a write
  } completion_t;

  // RESULT
  typedef struct packed {
    logic                 hit;
    logic [RULE_ID_W-1:0] rule_id;
    logic [RESULT_W-1:0]  result;
    logic                 error;
    logic [TAG_W-1:0]     tag;
  } result_t;

  // HELPERS
  function automatic int index_bits(int count);
    return (count > 1) ? $clog2(count) : 1;
  endfunction

  function automatic int lookup_latency(int levels);
    return LEVEL_STAGES * levels + 15;
  endfunction

  function automatic int level_stage(int level);  // home stage, root is level 0
    return LEVEL_STAGES * level;
  endfunction

  function automatic int bucket_stage(int levels);
    return LEVEL_STAGES * levels + 4;
  endfunction

  function automatic int merge_stage(int levels);
    return LEVEL_STAGES * levels + 9;
  endfunction

  function automatic int result_stage(int levels);
    return LEVEL_STAGES * levels + 10;
  endfunction

  // Lower (priority, rule ID) wins. A valid candidate beats an invalid one.
  function automatic logic better(candidate_t a, candidate_t b);
    if (!b.valid) return a.valid;
    if (!a.valid) return 1'b0;
    return {a.rule_priority, a.rule_id} < {b.rule_priority, b.rule_id};
  endfunction

endpackage
