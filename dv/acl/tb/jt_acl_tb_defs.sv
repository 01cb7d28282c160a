// Testbench types and entry encodings of the ACL lookup, from its specification.
package jt_acl_tb_pkg;

  // TABLE CODES
  localparam int TABLE_ROOT = 0;
  localparam int TABLE_LEVEL1 = 1;
  localparam int TABLE_BUCKET = 5;
  localparam int TABLE_SPILL = 6;
  localparam int TABLE_RESULT = 7;

  // REGISTER OFFSETS
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_BUILD = 12'h004;
  localparam bit [11:0] REG_STATUS = 12'h008;
  localparam bit [11:0] REG_COMMAND = 12'h00C;
  localparam bit [11:0] REG_ERROR_COUNT = 12'h010;
  localparam bit [11:0] REG_GLOBAL_DEFAULT = 12'h014;
  localparam bit [11:0] REG_STAGE0 = 12'h040;
  localparam bit [11:0] REG_READ0 = 12'h060;

  localparam bit [31:0] ID_VALUE = 32'h4A54414C;

  // ENTRY KINDS
  localparam bit [1:0] KIND_EMPTY = 2'd0;
  localparam bit [1:0] KIND_NODE = 2'd1;
  localparam bit [1:0] KIND_LEAF = 2'd2;
  localparam bit [1:0] KIND_RESERVED = 2'd3;

  localparam int KEY_BITS = 104;
  localparam int ENTRY_BITS = 256;

  // BUILD
  typedef struct {
    int num_lists;
    int levels;
    int level_size;
    int ways;
    int rows;
    int rule_ids;
    int spill_entries;
  } tb_build_t;

  function automatic int latency_of(tb_build_t build);
    return 4 * build.levels + 15;
  endfunction

  // KEY
  typedef struct {
    bit [7:0]  list;
    bit [31:0] src_addr;
    bit [31:0] dst_addr;
    bit [15:0] src_port;
    bit [15:0] dst_port;
    bit [7:0]  protocol;
    bit [15:0] tag;
  } tb_key_t;

  function automatic bit [KEY_BITS-1:0] key_vector(tb_key_t key);
    return {key.protocol, key.dst_port, key.src_port, key.dst_addr, key.src_addr};
  endfunction

  // Key bit at a node position; positions 104 to 127 read as zero
  function automatic bit key_bit(tb_key_t key, int position);
    bit [KEY_BITS-1:0] vector = key_vector(key);
    if (position >= KEY_BITS) return 1'b0;
    return vector[position];
  endfunction

  // RULE
  typedef struct {
    bit        valid;
    bit [31:0] src_value;
    bit [31:0] src_mask;
    bit [31:0] dst_value;
    bit [31:0] dst_mask;
    bit [15:0] src_port_low;
    bit [15:0] src_port_high;
    bit [15:0] dst_port_low;
    bit [15:0] dst_port_high;
    bit [7:0]  protocol_value;
    bit [7:0]  protocol_mask;
    bit [15:0] rule_priority;
    bit [12:0] rule_id;
  } tb_rule_t;

  function automatic bit [ENTRY_BITS-1:0] pack_rule(tb_rule_t rule);
    bit [ENTRY_BITS-1:0] word = '0;
    word[0]       = rule.valid;
    word[32:1]    = rule.src_value;
    word[64:33]   = rule.src_mask;
    word[96:65]   = rule.dst_value;
    word[128:97]  = rule.dst_mask;
    word[144:129] = rule.src_port_low;
    word[160:145] = rule.src_port_high;
    word[176:161] = rule.dst_port_low;
    word[192:177] = rule.dst_port_high;
    word[200:193] = rule.protocol_value;
    word[208:201] = rule.protocol_mask;
    word[224:209] = rule.rule_priority;
    word[237:225] = rule.rule_id;
    return word;
  endfunction

  function automatic tb_rule_t unpack_rule(bit [ENTRY_BITS-1:0] word);
    tb_rule_t rule;
    rule.valid          = word[0];
    rule.src_value      = word[32:1];
    rule.src_mask       = word[64:33];
    rule.dst_value      = word[96:65];
    rule.dst_mask       = word[128:97];
    rule.src_port_low   = word[144:129];
    rule.src_port_high  = word[160:145];
    rule.dst_port_low   = word[176:161];
    rule.dst_port_high  = word[192:177];
    rule.protocol_value = word[200:193];
    rule.protocol_mask  = word[208:201];
    rule.rule_priority  = word[224:209];
    rule.rule_id        = word[237:225];
    return rule;
  endfunction

  // Field match only; the valid bit and the masks of leaf and root are the
  // caller's
  function automatic bit rule_matches(tb_rule_t rule, tb_key_t key);
    if (((key.src_addr ^ rule.src_value) & rule.src_mask) != 0) return 1'b0;
    if (((key.dst_addr ^ rule.dst_value) & rule.dst_mask) != 0) return 1'b0;
    if (key.src_port < rule.src_port_low || key.src_port > rule.src_port_high) return 1'b0;
    if (key.dst_port < rule.dst_port_low || key.dst_port > rule.dst_port_high) return 1'b0;
    if (((key.protocol ^ rule.protocol_value) & rule.protocol_mask) != 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit [28:0] rank_of(tb_rule_t rule);
    return {rule.rule_priority, rule.rule_id};
  endfunction

  // a ranks strictly before b
  function automatic bit rule_better(tb_rule_t a, tb_rule_t b);
    return rank_of(a) < rank_of(b);
  endfunction

  // TREE ENTRIES
  // One struct for the node word in all its kinds; pack_node writes the
  // fields that belong to the kind.
  typedef struct {
    bit [1:0]  kind;
    bit [3:0]  count;
    bit [6:0]  positions[8];
    bit [11:0] base;
    bit [10:0] row;
    bit [7:0]  way_mask;
  } tb_node_t;

  function automatic bit [73:0] pack_node(tb_node_t node);
    bit [73:0] word = '0;
    word[1:0] = node.kind;
    if (node.kind == KIND_NODE) begin
      word[5:2] = node.count;
      for (int i = 0; i < 8; i++) word[6+7*i+:7] = node.positions[i];
      word[73:62] = node.base;
    end else if (node.kind == KIND_LEAF) begin
      word[12:2]  = node.row;
      word[20:13] = node.way_mask;
    end
    return word;
  endfunction

  function automatic tb_node_t unpack_node(bit [73:0] word);
    tb_node_t node;
    node.kind  = word[1:0];
    node.count = word[5:2];
    for (int i = 0; i < 8; i++) node.positions[i] = word[6+7*i+:7];
    node.base     = word[73:62];
    node.row      = word[12:2];
    node.way_mask = word[20:13];
    return node;
  endfunction

  function automatic tb_node_t empty_node();
    tb_node_t node;
    node.kind  = KIND_EMPTY;
    node.count = 0;
    foreach (node.positions[i]) node.positions[i] = 0;
    node.base     = 0;
    node.row      = 0;
    node.way_mask = 0;
    return node;
  endfunction

  typedef struct {
    bit        enable;
    bit [31:0] spill_mask;
    bit [15:0] default_result;
    bit [73:0] node_word;
  } tb_root_t;

  function automatic bit [ENTRY_BITS-1:0] pack_root(tb_root_t root);
    bit [ENTRY_BITS-1:0] word = '0;
    word[73:0]   = root.node_word;
    word[89:74]  = root.default_result;
    word[121:90] = root.spill_mask;
    word[122]    = root.enable;
    return word;
  endfunction

  function automatic tb_root_t unpack_root(bit [ENTRY_BITS-1:0] word);
    tb_root_t root;
    root.node_word      = word[73:0];
    root.default_result = word[89:74];
    root.spill_mask     = word[121:90];
    root.enable         = word[122];
    return root;
  endfunction

  // COMMANDS AND RESULTS
  typedef struct {
    bit                  read;
    int unsigned         target;  // table code
    int unsigned         index;   // bucket: row * 8 + way
    bit [ENTRY_BITS-1:0] data;
  } tb_command_t;

  function automatic bit [31:0] command_word(tb_command_t command);
    return {7'd0, command.read, 4'd0, command.target[3:0], command.index[15:0]};
  endfunction

  function automatic int unsigned bucket_index(int unsigned row, int unsigned way);
    return row * 8 + way;
  endfunction

  typedef struct {
    bit        hit;
    bit [12:0] rule_id;
    bit [15:0] result;
    bit        error;
    bit [15:0] tag;
  } tb_result_t;

endpackage
