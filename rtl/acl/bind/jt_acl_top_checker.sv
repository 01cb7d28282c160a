// Assertions across the ACL units: keys to results, command slots and known control.
// Whole structs are taken and only some of their fields are read.
// verilator lint_off UNUSEDSIGNAL
module jt_acl_top_checker
  import jt_acl_pkg::*;
#(
    parameter int NUM_LISTS     = 256,
    parameter int LEVELS        = 4,
    parameter int LEVEL_SIZE    = 4096,
    parameter int WAYS          = 8,
    parameter int ROWS          = 2048,
    parameter int RULE_IDS      = 8192,
    parameter int SPILL_ENTRIES = 32
) (
    input logic clk,
    input logic rst_n,

    // KEY AND HOLD
    input logic              up_acl_valid,
    input logic [LIST_W-1:0] up_acl_list,
    input logic [ TAG_W-1:0] up_acl_tag,
    input logic              down_acl_hold,

    // RESULT
    input logic                 acl_down_valid,
    input logic                 acl_down_hit,
    input logic [RULE_ID_W-1:0] acl_down_rule_id,
    input logic [ RESULT_W-1:0] acl_down_result,
    input logic                 acl_down_error,
    input logic [    TAG_W-1:0] acl_down_tag,

    // HOST PORT VALIDS AND READIES
    input logic s_axi_awready,
    input logic s_axi_wready,
    input logic s_axi_bvalid,
    input logic s_axi_arready,
    input logic s_axi_rvalid,

    // COMMAND PATH
    input slot_t                                 ing_slot_s0,
    input logic                                  ing_csr_grant,
    input logic                                  csr_ing_pending,
    input command_t                              csr_ing_command,
    input logic                                  command_accept,
    input completion_t [TABLE_RESULT:TABLE_ROOT] units_csr_completion,

    // TABLE READS
    input logic                  [    STAGE_W-1:0] csr_units_data,
    input logic                                    cmd_busy,
    input logic                  [    STAGE_W-1:0] read_words,
    input slot_t                                   lvl_down_slot  [   LEVELS+1],
    input walk_t                                   lvl_down_walk  [   LEVELS+1],
    input logic                  [  MAX_SPILL-1:0] lvl_spl_mask,
    input rule_t                                   spill_rules    [SPILL_ENTRIES],
    input rule_t                                   way_rules      [         WAYS],
    input logic                                    result_lookup,
    input logic                                    result_hit,
    input logic                  [  RULE_ID_W-1:0] result_rule_id
);

  // The linter takes disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET

  localparam int LATENCY = lookup_latency(LEVELS);
  localparam int TABLES = int'(TABLE_RESULT) + 1;
  localparam int STAGE_COUNT_W = $clog2(LATENCY + 1);

  typedef struct packed {
    logic             valid;
    logic             error;
    logic [TAG_W-1:0] tag;
  } expected_t;

  logic unheld;
  logic key_taken;
  logic idle_slot;

  assign unheld = !down_acl_hold;
  assign key_taken = up_acl_valid && unheld;
  assign idle_slot = !up_acl_valid && unheld;

  // KEYS TO RESULTS
  // Entry n holds the key taken n unheld cycles ago, so the last entry is the
  // result due at the ports in this cycle.
  expected_t expected[1:LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= LATENCY; stage++) begin
        expected[stage] <= '0;
      end
    end else if (unheld) begin
      expected[1].valid <= key_taken;
      expected[1].error <= key_taken && 32'(up_acl_list) >= 32'(NUM_LISTS);
      expected[1].tag   <= key_taken ? up_acl_tag : '0;
      for (int stage = 2; stage <= LATENCY; stage++) begin
        expected[stage] <= expected[stage-1];
      end
    end
  end

  a_result_at_latency :
  assert property (@(posedge clk) disable iff (!rst_n) acl_down_valid == expected[LATENCY].valid)
  else
    $error(
        "result valid %0b, expected %0b at %0d unheld cycles",
        acl_down_valid,
        expected[LATENCY].valid,
        LATENCY
    );

  a_result_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    acl_down_valid |->
      acl_down_tag == expected[LATENCY].tag && acl_down_error == expected[LATENCY].error)
  else
    $error(
        "result tag %h error %0b, expected tag %h error %0b",
        acl_down_tag,
        acl_down_error,
        expected[LATENCY].tag,
        expected[LATENCY].error
    );

  a_result_zero_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !acl_down_valid |->
      !acl_down_hit && acl_down_rule_id == '0 && acl_down_result == '0 && !acl_down_error &&
      acl_down_tag == '0)
  else $error("result outputs not zero without a result");

  a_rule_id_without_hit :
  assert property (@(posedge clk) disable iff (!rst_n) !acl_down_hit |-> acl_down_rule_id == '0)
  else $error("rule ID without a hit");

  a_result_held :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      down_acl_hold
  ) |-> $stable(
      acl_down_valid
  ) && $stable(
      acl_down_hit
  ) && $stable(
      acl_down_rule_id
  ) && $stable(
      acl_down_result
  ) && $stable(
      acl_down_error
  ) && $stable(
      acl_down_tag
  ))
  else $error("result ports changed under hold");

  // COMMAND SLOT
  // A pending command takes the first idle slot, and that slot takes no key.
  a_grant_idle_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_csr_grant |-> idle_slot && csr_ing_pending)
  else $error("command granted outside an idle slot");

  a_grant_first_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_ing_pending && idle_slot |-> ing_csr_grant)
  else $error("pending command passed over an idle slot");

  a_slot_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
    key_taken |=> ing_slot_s0.kind == SLOT_LOOKUP && ing_slot_s0.tag == $past(
      up_acl_tag
  ))
  else $error("taken key did not enter S0");

  a_slot_command :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_csr_grant |=> ing_slot_s0.kind == SLOT_COMMAND && ing_slot_s0.command == $past(
      csr_ing_command
  ))
  else $error("granted command did not enter S0");

  a_slot_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    idle_slot && !ing_csr_grant |=> ing_slot_s0.kind == SLOT_IDLE)
  else $error("S0 not idle after an idle slot");

  a_slot_held :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      down_acl_hold
  ) |-> $stable(
      ing_slot_s0
  ))
  else $error("S0 changed under hold");

  // ONE COMMAND IN FLIGHT
  // A command is followed from acceptance to completion. Its completion must
  // come from its own table in the unheld cycle of that table's home stage
  // (the data capture stage for a read).
  logic                     in_flight;
  logic                     granted;
  logic [STAGE_COUNT_W-1:0] stage;
  logic [       TABLES-1:0] done_bits;
  logic                     completion;
  int                       home;

  always_comb begin
    for (int code = 0; code < TABLES; code++) begin
      done_bits[code] = units_csr_completion[code].done;
    end
    completion = done_bits != '0;
  end

  always_comb begin
    unique case (csr_ing_command.target)
      TABLE_ROOT, TABLE_LEVEL1, TABLE_LEVEL2, TABLE_LEVEL3, TABLE_LEVEL4:
      home = level_stage(int'(csr_ing_command.target)) + (csr_ing_command.read ? RAM_DELAY : 0);
      TABLE_BUCKET: home = bucket_stage(LEVELS) + (csr_ing_command.read ? RAM_DELAY : 0);
      TABLE_SPILL: home = SPILL_STAGE;
      TABLE_RESULT: home = result_stage(LEVELS) + (csr_ing_command.read ? RAM_DELAY : 0);
      default: home = -1;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= 1'b0;
      granted <= 1'b0;
      stage <= '0;
    end else begin
      if (command_accept) in_flight <= 1'b1;
      else if (completion) in_flight <= 1'b0;

      if (ing_csr_grant) granted <= 1'b1;
      else if (completion) granted <= 1'b0;

      if (ing_csr_grant) stage <= '0;
      else if (granted && unheld && stage != '1) stage <= stage + 1'b1;
    end
  end

  a_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) command_accept |-> !in_flight)
  else $error("second command accepted while one is in flight");

  a_one_completion :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      done_bits
  ) && (!completion || granted && in_flight))
  else $error("completion %b without a granted command", done_bits);

  a_completion_table :
  assert property (@(posedge clk) disable iff (!rst_n)
    completion |->
      done_bits == (TABLES'(1) << csr_ing_command.target) && unheld && int'(stage) == home)
  else $error("completion of table %0d in S%0d, home S%0d", csr_ing_command.target, stage, home);

  a_completion_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    granted && unheld && int'(stage) == home |-> completion)
  else $error("command of table %0d not completed at S%0d", csr_ing_command.target, home);

  // COMPLETION EDGE
  // CMD_BUSY is set from acceptance to the k-th unheld edge after the grant
  // cycle, with k by table and operation.
  function automatic int completion_edges(command_t command);
    int code;
    code = int'(command.target);
    if (code == int'(TABLE_ROOT)) return command.read ? 4 : 1;
    if (code <= MAX_LEVELS) return 4 * code + (command.read ? 4 : 1);
    if (code == int'(TABLE_SPILL)) return 5;
    if (code == int'(TABLE_BUCKET)) return 4 * LEVELS + (command.read ? 8 : 5);
    return 4 * LEVELS + (command.read ? 14 : 11);
  endfunction

  logic spec_busy;
  logic spec_granted;
  int   spec_edges;
  logic spec_complete;

  assign spec_complete = spec_granted && unheld && spec_edges == completion_edges(csr_ing_command) - 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_busy <= 1'b0;
      spec_granted <= 1'b0;
      spec_edges <= 0;
    end else begin
      if (command_accept) spec_busy <= 1'b1;
      else if (spec_complete) spec_busy <= 1'b0;

      if (ing_csr_grant) begin
        spec_granted <= 1'b1;
        spec_edges <= 0;
      end else if (spec_complete) begin
        spec_granted <= 1'b0;
      end else if (spec_granted && unheld) begin
        spec_edges <= spec_edges + 1;
      end
    end
  end

  // An accepted command names a table of the build and an index inside it.
  function automatic logic command_legal(command_t command);
    int code;
    int index;
    code  = int'(command.target);
    index = int'(command.index);
    if (code == int'(TABLE_ROOT)) return index < NUM_LISTS;
    if (code <= MAX_LEVELS) return code <= LEVELS && index < LEVEL_SIZE;
    if (code == int'(TABLE_BUCKET)) begin
      return (index >> WAY_INDEX_W) < ROWS && index % (1 << WAY_INDEX_W) < WAYS;
    end
    if (code == int'(TABLE_SPILL)) return index < SPILL_ENTRIES;
    if (code == int'(TABLE_RESULT)) return index < RULE_IDS;
    return 1'b0;
  endfunction

  a_accept_legal :
  assert property (@(posedge clk) disable iff (!rst_n) command_accept |=> command_legal(csr_ing_command))
  else $error("illegal command accepted: table %0d index %0d", csr_ing_command.target, csr_ing_command.index);

  a_busy_specified :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_busy == spec_busy)
  else $error("CMD_BUSY %0b, expected %0b", cmd_busy, spec_busy);

  a_completion_specified :
  assert property (@(posedge clk) disable iff (!rst_n) completion == spec_complete)
  else $error("completion %0b, expected %0b", completion, spec_complete);

  // COMMAND ENTRY
  // Within the traffic limits a pending command takes its slot within 1,024
  // unheld cycles. The check stops at a run of 1,024 or more keys, which
  // breaks the limits, and starts again with the next command.
  localparam int ENTRY_WINDOW = 1024;

  int   key_run;
  int   pending_wait;
  logic limits_kept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_run <= 0;
      pending_wait <= 0;
      limits_kept <= 1'b1;
    end else begin
      if (unheld) key_run <= up_acl_valid ? key_run + 1 : 0;
      if (!csr_ing_pending || ing_csr_grant) pending_wait <= 0;
      else if (unheld) pending_wait <= pending_wait + 1;
      if (key_taken && key_run >= ENTRY_WINDOW - 1) limits_kept <= 1'b0;
      else if (command_accept) limits_kept <= 1'b1;
    end
  end

  a_entry_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    limits_kept && csr_ing_pending |-> pending_wait < ENTRY_WINDOW)
  else $error("command pending for %0d unheld cycles", pending_wait);

  // SLOT ORDER
  // A shadow of every table is written when a write command's slot enters,
  // from the registers' in-flight copy. A lookup at a table's home step
  // must read the entry as it stood when its own slot entered. A write
  // whose slot entered after the lookup's is still behind it, and at most
  // one such write can exist, so the value before the last write is kept.
  // Only entries written since the last reset are checked, because the
  // shadow cannot tell whether a write cut by reset was made.
  localparam int LEVEL_BITS = $clog2(LEVEL_SIZE);
  localparam int ROW_BITS = $clog2(ROWS);
  localparam int RESULT_BITS = $clog2(RULE_IDS);

  typedef struct packed {
    logic               known;
    logic [STAGE_W-1:0] value;
  } shadow_t;

  shadow_t            root_shadow  [NUM_LISTS];
  shadow_t            level_shadow [1:LEVELS][LEVEL_SIZE];
  shadow_t            bucket_shadow[ROWS][WAYS];
  shadow_t            spill_shadow [SPILL_ENTRIES];
  shadow_t            result_shadow[RULE_IDS];
  longint             entered;  // slots entered since reset
  logic               last_valid;  // the last write and the entry before it
  table_e             last_target;
  logic [INDEX_W-1:0] last_index;
  longint             last_slot;
  shadow_t            last_before;

  function automatic shadow_t shadow_of(table_e target, logic [INDEX_W-1:0] index);
    case (target)
      TABLE_ROOT: return root_shadow[int'(index)%NUM_LISTS];
      TABLE_LEVEL1, TABLE_LEVEL2, TABLE_LEVEL3, TABLE_LEVEL4:
      return int'(target) <= LEVELS ? level_shadow[int'(target)][int'(index)%LEVEL_SIZE] : '0;
      TABLE_BUCKET:
      return bucket_shadow[int'(index[INDEX_W-1:WAY_INDEX_W])%ROWS][int'(index[WAY_INDEX_W-1:0])%WAYS];
      TABLE_SPILL: return spill_shadow[int'(index)%SPILL_ENTRIES];
      default: return result_shadow[int'(index)%RULE_IDS];
    endcase
  endfunction

  // The entry as the slot now in step S(position) saw it
  function automatic shadow_t seen(table_e target, logic [INDEX_W-1:0] index, int position);
    if (last_valid && last_target == target && last_index == index &&
        entered - 1 - longint'(position) < last_slot) begin
      return last_before;
    end
    return shadow_of(target, index);
  endfunction

  // SHADOW UPDATES
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int list = 0; list < NUM_LISTS; list++) root_shadow[list].known <= 1'b0;
      for (int level = 1; level <= LEVELS; level++) begin
        for (int entry = 0; entry < LEVEL_SIZE; entry++) level_shadow[level][entry].known <= 1'b0;
      end
      for (int row = 0; row < ROWS; row++) begin
        for (int way = 0; way < WAYS; way++) bucket_shadow[row][way].known <= 1'b0;
      end
      for (int entry = 0; entry < SPILL_ENTRIES; entry++) spill_shadow[entry].known <= 1'b0;
      for (int entry = 0; entry < RULE_IDS; entry++) result_shadow[entry].known <= 1'b0;
      last_valid <= 1'b0;
      entered <= 0;
    end else begin
      if (unheld) entered <= entered + 1;
      if (ing_csr_grant && !csr_ing_command.read) begin
        last_valid  <= 1'b1;
        last_target <= csr_ing_command.target;
        last_index  <= csr_ing_command.index;
        last_slot   <= entered;
        last_before <= shadow_of(csr_ing_command.target, csr_ing_command.index);
        case (csr_ing_command.target)
          TABLE_ROOT:
          root_shadow[int'(csr_ing_command.index)%NUM_LISTS] <=
              '{1'b1, STAGE_W'(csr_units_data[ROOT_W-1:0])};
          TABLE_LEVEL1, TABLE_LEVEL2, TABLE_LEVEL3, TABLE_LEVEL4:
          if (int'(csr_ing_command.target) <= LEVELS) begin
            level_shadow[int'(csr_ing_command.target)][int'(csr_ing_command.index)%LEVEL_SIZE] <=
                '{1'b1, STAGE_W'(csr_units_data[NODE_W-1:0])};
          end
          TABLE_BUCKET:
          bucket_shadow[int'(csr_ing_command.index[INDEX_W-1:WAY_INDEX_W])%ROWS]
              [int'(csr_ing_command.index[WAY_INDEX_W-1:0])%WAYS] <=
              '{1'b1, STAGE_W'(csr_units_data[RULE_W-1:0])};
          TABLE_SPILL:
          spill_shadow[int'(csr_ing_command.index)%SPILL_ENTRIES] <=
              '{1'b1, STAGE_W'(csr_units_data[RULE_W-1:0])};
          default:
          result_shadow[int'(csr_ing_command.index)%RULE_IDS] <=
              '{1'b1, STAGE_W'(csr_units_data[RESULT_W-1:0])};
        endcase
      end
    end
  end

  // VALUES READ AT THE HOME STAGES
  // Each is carried with its slot to the step where the unit shows what it
  // read: the walk out of a level, the way words, the result port.
  typedef struct packed {
    logic               check;
    logic [STAGE_W-1:0] value;
  } carried_t;

  carried_t root_read  [1:LEVEL_STAGES];
  carried_t level_read [1:LEVELS][1:LEVEL_STAGES];
  carried_t way_read   [1:RAM_DELAY][WAYS];
  carried_t result_read[1:RAM_DELAY+1];
  carried_t root_home;
  carried_t level_home [1:LEVELS];
  carried_t way_home   [WAYS];
  carried_t result_home;

  always_comb begin
    shadow_t entry;
    leaf_t   leaf;

    entry = '0;
    leaf = leaf_t'(lvl_down_walk[LEVELS].entry);
    root_home = '0;
    result_home = '0;
    level_home = '{default: '0};
    way_home = '{default: '0};
    if (ing_slot_s0.kind == SLOT_LOOKUP && !ing_slot_s0.list_error) begin
      entry = seen(TABLE_ROOT, INDEX_W'(ing_slot_s0.list), 0);
      root_home = '{entry.known, entry.value};
    end

    for (int level = 1; level <= LEVELS; level++) begin
      if (lvl_down_slot[level-1].kind == SLOT_LOOKUP &&
          lvl_down_walk[level-1].entry.kind == KIND_NODE) begin
        entry = seen(table_e'(level), INDEX_W'(lvl_down_walk[level-1].child[LEVEL_BITS-1:0]),
                     level_stage(level));
        level_home[level] = '{entry.known, entry.value};
      end
    end

    for (int way = 0; way < WAYS; way++) begin
      if (lvl_down_slot[LEVELS].kind == SLOT_LOOKUP && leaf.kind == KIND_LEAF) begin
        entry = seen(TABLE_BUCKET, INDEX_W'({leaf.row[ROW_BITS-1:0], WAY_INDEX_W'(way)}),
                     bucket_stage(LEVELS));
        way_home[way] = '{entry.known, entry.value};
      end
    end

    if (result_lookup && result_hit) begin
      entry = seen(TABLE_RESULT, INDEX_W'(result_rule_id[RESULT_BITS-1:0]), result_stage(LEVELS));
      result_home = '{entry.known, entry.value};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int step = 1; step <= LEVEL_STAGES; step++) begin
        root_read[step] <= '0;
        for (int level = 1; level <= LEVELS; level++) level_read[level][step] <= '0;
      end
      for (int step = 1; step <= RAM_DELAY; step++) begin
        for (int way = 0; way < WAYS; way++) way_read[step][way] <= '0;
      end
      for (int step = 1; step <= RAM_DELAY + 1; step++) result_read[step] <= '0;
    end else if (unheld) begin
      root_read[1]   <= root_home;
      result_read[1] <= result_home;
      for (int level = 1; level <= LEVELS; level++) level_read[level][1] <= level_home[level];
      for (int way = 0; way < WAYS; way++) way_read[1][way] <= way_home[way];
      for (int step = 2; step <= LEVEL_STAGES; step++) begin
        root_read[step] <= root_read[step-1];
        for (int level = 1; level <= LEVELS; level++) level_read[level][step] <= level_read[level][step-1];
      end
      for (int step = 2; step <= RAM_DELAY; step++) way_read[step] <= way_read[step-1];
      for (int step = 2; step <= RAM_DELAY + 1; step++) result_read[step] <= result_read[step-1];
    end
  end

  // A disabled list takes the global default and no spill mask.
  root_t root_expected;

  assign root_expected = root_t'(root_read[LEVEL_STAGES].value[ROOT_W-1:0]);

  a_root_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    root_read[LEVEL_STAGES].check && root_expected.enable |->
      !lvl_down_walk[0].use_global && lvl_down_walk[0].entry == root_expected.node &&
      lvl_down_walk[0].default_result == root_expected.default_result &&
      lvl_spl_mask == root_expected.spill_mask)
  else $error("root entry read out of slot order");

  a_root_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    root_read[LEVEL_STAGES].check && !root_expected.enable |->
      lvl_down_walk[0].use_global && lvl_spl_mask == '0)
  else $error("disabled list read out of slot order");

  for (genvar level = 1; level <= LEVELS; level++) begin : g_level_order
    a_level_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      level_read[level][LEVEL_STAGES].check |->
        lvl_down_walk[level].entry == node_t'(level_read[level][LEVEL_STAGES].value[NODE_W-1:0]))
    else $error("level %0d entry read out of slot order", level);
  end

  for (genvar way = 0; way < WAYS; way++) begin : g_bucket_order
    a_bucket_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      way_read[RAM_DELAY][way].check |->
        way_rules[way] == rule_t'(way_read[RAM_DELAY][way].value[RULE_W-1:0]))
    else $error("bucket way %0d read out of slot order", way);
  end

  for (genvar entry = 0; entry < SPILL_ENTRIES; entry++) begin : g_spill_order
    shadow_t spill_seen;

    assign spill_seen = seen(TABLE_SPILL, INDEX_W'(entry), SPILL_STAGE);

    a_spill_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      lvl_down_slot[0].kind == SLOT_LOOKUP && spill_seen.known |->
        spill_rules[entry] == rule_t'(spill_seen.value[RULE_W-1:0]))
    else $error("spill entry %0d read out of slot order", entry);
  end

  a_result_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_read[RAM_DELAY+1].check |->
      acl_down_valid && acl_down_hit &&
      acl_down_result == result_read[RAM_DELAY+1].value[RESULT_W-1:0])
  else $error("result word read out of slot order");

  // READ COMMANDS
  // A read returns the entry as its slot saw it, in READ0 to READ7 by the
  // time CMD_BUSY is clear.
  carried_t read_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_expected <= '0;
    end else if (ing_csr_grant && csr_ing_command.read) begin
      shadow_t entry;
      entry = shadow_of(csr_ing_command.target, csr_ing_command.index);
      read_expected <= '{entry.known, entry.value};
    end else if (command_accept) begin
      read_expected <= '0;
    end
  end

  a_read_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_expected.check && !cmd_busy |-> read_words === read_expected.value)
  else $error("read command data out of slot order");

  // KNOWN CONTROL
  // These can only fail in a four-state run.
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {acl_down_valid, ing_slot_s0.kind, ing_csr_grant, csr_ing_pending, done_bits}
  ) && !$isunknown(
      {s_axi_awready, s_axi_wready, s_axi_bvalid, s_axi_arready, s_axi_rvalid}
  ))
  else $error("unknown control after reset");

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) acl_down_valid |-> !$isunknown(
      {acl_down_hit, acl_down_rule_id, acl_down_error, acl_down_tag}
  ))
  else $error("unknown result fields");

  // verilator lint_on SYNCASYNCNET

endmodule
// verilator lint_on UNUSEDSIGNAL

bind jt_acl_top jt_acl_top_checker #(
    .NUM_LISTS    (NUM_LISTS),
    .LEVELS       (LEVELS),
    .LEVEL_SIZE   (LEVEL_SIZE),
    .WAYS         (WAYS),
    .ROWS         (ROWS),
    .RULE_IDS     (RULE_IDS),
    .SPILL_ENTRIES(SPILL_ENTRIES)
) u_top_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .up_acl_valid        (up_acl_valid),
    .up_acl_list         (up_acl_list),
    .up_acl_tag          (up_acl_tag),
    .down_acl_hold       (down_acl_hold),
    .acl_down_valid      (acl_down_valid),
    .acl_down_hit        (acl_down_hit),
    .acl_down_rule_id    (acl_down_rule_id),
    .acl_down_result     (acl_down_result),
    .acl_down_error      (acl_down_error),
    .acl_down_tag        (acl_down_tag),
    .s_axi_awready       (s_axi_awready),
    .s_axi_wready        (s_axi_wready),
    .s_axi_bvalid        (s_axi_bvalid),
    .s_axi_arready       (s_axi_arready),
    .s_axi_rvalid        (s_axi_rvalid),
    .ing_slot_s0         (ing_slot_s0),
    .ing_csr_grant       (ing_csr_grant),
    .csr_ing_pending     (csr_ing_pending),
    .csr_ing_command     (csr_ing_command),
    .command_accept      (u_csr.command_accept),
    .units_csr_completion(units_csr_completion),
    .csr_units_data      (csr_units_data),
    .cmd_busy            (u_csr.cmd_busy),
    .read_words          (u_csr.read_words),
    .lvl_down_slot       (lvl_down_slot),
    .lvl_down_walk       (lvl_down_walk),
    .lvl_spl_mask        (lvl_spl_mask),
    .spill_rules         (u_spl.entry_rule),
    .way_rules           (u_bkt.way_rule),
    .result_lookup       (u_res.track_s10.lookup),
    .result_hit          (u_res.track_s10.hit),
    .result_rule_id      (u_res.track_s10.rule_id)
);
