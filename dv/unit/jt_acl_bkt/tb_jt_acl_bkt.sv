package jt_acl_bkt_tb_pkg;

  localparam int DATA_BITS = 256;
  localparam int RULE_BITS = 238;

  // RULE AND KEY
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
    bit [15:0] rank_priority;
    bit [12:0] rule_id;
  } tb_rule_t;

  typedef struct {
    bit [31:0] src_addr;
    bit [31:0] dst_addr;
    bit [15:0] src_port;
    bit [15:0] dst_port;
    bit [7:0]  protocol;
  } tb_key_t;

  // Best candidate of a set, as the ports carry it
  typedef struct {
    bit        hit;
    bit [15:0] rank_priority;
    bit [12:0] rule_id;
  } tb_best_t;

  // ENCODINGS
  function automatic bit [DATA_BITS-1:0] encode_rule(tb_rule_t rule);
    bit [DATA_BITS-1:0] word = '0;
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
    word[224:209] = rule.rank_priority;
    word[237:225] = rule.rule_id;
    return word;
  endfunction

  function automatic bit [103:0] encode_key(tb_key_t key);
    bit [103:0] vector;
    vector[31:0]   = key.src_addr;
    vector[63:32]  = key.dst_addr;
    vector[79:64]  = key.src_port;
    vector[95:80]  = key.dst_port;
    vector[103:96] = key.protocol;
    return vector;
  endfunction

  // Leaf: kind 2 in [1:0], row in [12:2], way mask in [20:13], the rest ignored
  function automatic bit [73:0] encode_leaf(bit [10:0] row, bit [7:0] way_mask, bit [73:0] filler);
    bit [73:0] word = filler;
    word[1:0]   = 2'd2;
    word[12:2]  = row;
    word[20:13] = way_mask;
    return word;
  endfunction

  // MATCH AND RANK
  function automatic bit rule_matches(tb_rule_t rule, tb_key_t key);
    if (((key.src_addr ^ rule.src_value) & rule.src_mask) != 0) return 1'b0;
    if (((key.dst_addr ^ rule.dst_value) & rule.dst_mask) != 0) return 1'b0;
    if (key.src_port < rule.src_port_low || key.src_port > rule.src_port_high) return 1'b0;
    if (key.dst_port < rule.dst_port_low || key.dst_port > rule.dst_port_high) return 1'b0;
    if (((key.protocol ^ rule.protocol_value) & rule.protocol_mask) != 0) return 1'b0;
    return 1'b1;
  endfunction

  // Offer one matching rule to a running best; lower (priority, ID) wins
  function automatic void offer(inout tb_best_t best, input tb_rule_t rule);
    if (!best.hit || rule.rank_priority < best.rank_priority ||
        (rule.rank_priority == best.rank_priority && rule.rule_id < best.rule_id)) begin
      best.hit = 1'b1;
      best.rank_priority = rule.rank_priority;
      best.rule_id = rule.rule_id;
    end
  endfunction

  // RULE GENERATOR
  // Address prefixes of mixed lengths with the odd non-prefix mask, ports
  // that are exact, ranges, any or empty, common protocols, and priorities
  // from a short list so that ties fall to the rule ID.
  function automatic bit [31:0] prefix_mask(int length);
    return (length == 0) ? 32'd0 : ~32'd0 << (32 - length);
  endfunction

  function automatic bit [31:0] random_address_mask();
    case ($urandom_range(
        9
    ))
      0: return 32'd0;
      1: return ~32'd0;
      2: return $urandom();
      default: return prefix_mask($urandom_range(32));
    endcase
  endfunction

  function automatic void random_range(output bit [15:0] low, output bit [15:0] high);
    bit [15:0] first = 16'($urandom());
    bit [15:0] second = 16'($urandom());
    case ($urandom_range(
        9
    ))
      0, 1: begin
        low  = 16'd0;
        high = 16'hFFFF;
      end
      2, 3: begin
        low  = first;
        high = first;
      end
      4: begin
        low  = (first > second) ? first : second;
        high = (first > second) ? second : first;
        if (low == high) low = high + 16'd1;
      end
      5: begin
        low  = 16'(1024 + $urandom_range(64));
        high = 16'(low + $urandom_range(8));
      end
      default: begin
        low  = (first < second) ? first : second;
        high = (first < second) ? second : first;
      end
    endcase
  endfunction

  function automatic tb_rule_t random_rule(bit broad);
    tb_rule_t rule;
    rule.valid = ($urandom_range(9) != 0);
    rule.src_value = $urandom();
    rule.dst_value = $urandom();
    rule.src_mask = broad ? 32'd0 : random_address_mask();
    rule.dst_mask = broad ? 32'd0 : random_address_mask();
    random_range(rule.src_port_low, rule.src_port_high);
    random_range(rule.dst_port_low, rule.dst_port_high);
    if (broad) begin
      rule.src_port_low  = 16'd0;
      rule.src_port_high = 16'hFFFF;
      rule.dst_port_low  = 16'd0;
      rule.dst_port_high = 16'hFFFF;
    end
    case ($urandom_range(
        4
    ))
      0: begin
        rule.protocol_value = 8'd6;
        rule.protocol_mask  = 8'hFF;
      end
      1: begin
        rule.protocol_value = 8'd17;
        rule.protocol_mask  = 8'hFF;
      end
      2: begin
        rule.protocol_value = $urandom();
        rule.protocol_mask  = $urandom();
      end
      default: begin
        rule.protocol_value = $urandom();
        rule.protocol_mask  = 8'd0;
      end
    endcase
    if (broad) rule.protocol_mask = 8'd0;
    rule.rank_priority = ($urandom_range(1) == 0) ? 16'($urandom_range(3)) : 16'($urandom());
    rule.rule_id = 13'($urandom());
    return rule;
  endfunction

  // KEY GENERATOR
  // A key inside the rule, at a range bound, just outside it, or anywhere.
  function automatic bit [15:0] port_near(bit [15:0] low, bit [15:0] high);
    case ($urandom_range(
        9
    ))
      0, 1: return low;
      2, 3: return high;
      4: return low - 16'd1;
      5: return high + 16'd1;
      6: return 16'($urandom());
      default: return (low <= high) ? 16'(low + $urandom_range(int'(high - low))) : low;
    endcase
  endfunction

  function automatic tb_key_t key_near(tb_rule_t rule);
    tb_key_t key;
    key.src_addr = (rule.src_value & rule.src_mask) | ($urandom() & ~rule.src_mask);
    key.dst_addr = (rule.dst_value & rule.dst_mask) | ($urandom() & ~rule.dst_mask);
    key.src_port = port_near(rule.src_port_low, rule.src_port_high);
    key.dst_port = port_near(rule.dst_port_low, rule.dst_port_high);
    key.protocol = (rule.protocol_value & rule.protocol_mask) | (8'($urandom()) & ~rule.protocol_mask);
    // The odd key just off the prefix or the protocol
    if ($urandom_range(9) == 0) key.src_addr ^= 32'd1 << $urandom_range(31);
    if ($urandom_range(19) == 0) key.protocol ^= 8'd1 << $urandom_range(7);
    return key;
  endfunction

  function automatic tb_key_t random_key();
    tb_key_t key;
    key.src_addr = $urandom();
    key.dst_addr = $urandom();
    key.src_port = 16'($urandom());
    key.dst_port = 16'($urandom());
    key.protocol = 8'($urandom());
    return key;
  endfunction

  function automatic bit [DATA_BITS-1:0] random_data();
    bit [DATA_BITS-1:0] data;
    for (int word = 0; word < DATA_BITS / 32; word++) data[32*word+:32] = $urandom();
    return data;
  endfunction

endpackage

// Bucket row bench: command slots fill the ways, leaf lookups are checked at
// the candidate register and every command's completion is checked.
module jt_acl_bkt_bench
  import jt_acl_pkg::*;
  import jt_acl_bkt_tb_pkg::*;
#(
    parameter int WAYS   = 8,
    parameter int ROWS   = 16,
    parameter int LEVELS = 4
) (
    input  logic clk,
    output logic finished,
    output int   errors,
    output int   checks
);

  // Home S4L+4, way data at S4L+7, candidate register at S4L+9
  localparam int OUT_DELAY = 5;
  localparam int READ_DELAY = 3;
  localparam int READ_SLOT = OUT_DELAY - READ_DELAY;  // pipe entry now at home+3

  // Expected outcome of one slot
  typedef struct {
    slot_t              slot;
    bit                 use_global;
    bit [15:0]          default_result;
    tb_best_t           best;
    bit                 read;
    bit [DATA_BITS-1:0] read_data;
  } expect_t;

  // DUT PORTS
  logic                      rst_n;
  logic                      hold;
  slot_t                     slot;
  walk_t                     walk;
  logic        [STAGE_W-1:0] csr_data;
  slot_t                     res_slot;
  walk_t                     res_walk;
  candidate_t                res_candidate;
  completion_t               completion;

  jt_acl_bkt #(
      .WAYS  (WAYS),
      .ROWS  (ROWS),
      .LEVELS(LEVELS)
  ) u_bkt (
      .clk               (clk),
      .rst_n             (rst_n),
      .down_acl_hold     (hold),
      .lvl_bkt_slot      (slot),
      .lvl_bkt_walk      (walk),
      .csr_bkt_data      (csr_data),
      .bkt_res_slot      (res_slot),
      .bkt_res_walk      (res_walk),
      .bkt_res_candidate (res_candidate),
      .bkt_csr_completion(completion)
  );

  // MODEL AND STIMULUS STATE
  tb_rule_t                 model           [ROWS]   [WAYS];
  expect_t                  pipe            [   $];
  slot_t                    plan_slot       [   $];
  walk_t                    plan_walk       [   $];
  bit       [DATA_BITS-1:0] plan_data       [   $];
  int                       hold_percent;
  int                       broad_percent;
  int                       last_write_row;
  int                       last_write_way;

  // COUNTS
  int                       cycles;
  int                       lookups_checked;
  int                       hits_checked;
  int                       reads_checked;
  int                       writes_checked;
  int                       held_checked;
  int                       resets;
  int                       coverage        [string];

  task automatic fail(string message);
    errors++;
    $error("bucket %0d ways, cycle %0d: %s", WAYS, cycles, message);
  endtask

  function automatic expect_t idle_expect();
    expect_t expected;
    expected.slot = '0;
    expected.use_global = 1'b0;
    expected.default_result = '0;
    expected.best = '{hit: 1'b0, rank_priority: '0, rule_id: '0};
    expected.read = 1'b0;
    expected.read_data = '0;
    return expected;
  endfunction

  // SLOTS
  function automatic slot_t random_slot_fields();
    slot_t random_slot;
    random_slot.kind = SLOT_IDLE;
    random_slot.list = 8'($urandom());
    random_slot.key = key_t'(encode_key(random_key()));
    random_slot.tag = 16'($urandom());
    random_slot.list_error = 1'($urandom());
    random_slot.command = '{
        read: 1'($urandom()),
        target: table_e'(3'($urandom())),
        index: 16'($urandom())
    };
    return random_slot;
  endfunction

  function automatic walk_t random_walk();
    walk_t random;
    random = walk_t'($bits(walk_t)'({$urandom(), $urandom(), $urandom(), $urandom()}));
    return random;
  endfunction

  task automatic plan(slot_t planned_slot, walk_t planned_walk, bit [DATA_BITS-1:0] data);
    plan_slot.push_back(planned_slot);
    plan_walk.push_back(planned_walk);
    plan_data.push_back(data);
  endtask

  task automatic plan_command(bit read, int target, int row, int way, tb_rule_t rule);
    slot_t command_slot = random_slot_fields();
    bit [DATA_BITS-1:0] data = random_data();
    command_slot.kind = SLOT_COMMAND;
    command_slot.command.read = read;
    command_slot.command.target = table_e'(target);
    command_slot.command.index = 16'(row * 8 + way);
    // Staged bits above the rule are ignored by the write
    if (!read) data[RULE_BITS-1:0] = encode_rule(rule);
    plan(command_slot, random_walk(), data);
  endtask

  function automatic bit [7:0] random_way_mask();
    case ($urandom_range(
        7
    ))
      0: return 8'hFF;
      1: return 8'h00;
      2: return 8'(1 << $urandom_range(WAYS - 1));
      3: return 8'((1 << WAYS) - 1);
      default: return 8'($urandom());
    endcase
  endfunction

  task automatic plan_lookup(int row, bit [7:0] way_mask);
    slot_t lookup_slot = random_slot_fields();
    walk_t lookup_walk = random_walk();
    tb_key_t key;
    int way = $urandom_range(WAYS - 1);
    // Rows wrap at the row count, so a leaf may name any 11-bit row
    bit [10:0] leaf_row = 11'(row + ROWS * $urandom_range(2047 / ROWS));
    if ($urandom_range(1) == 0) leaf_row = 11'(row);
    key = ($urandom_range(9) == 0) ? random_key() : key_near(model[row][way]);
    lookup_slot.kind = SLOT_LOOKUP;
    lookup_slot.key = key_t'(encode_key(key));
    lookup_walk.entry = node_t'(encode_leaf(leaf_row, way_mask, 74'(lookup_walk.entry)));
    plan(lookup_slot, lookup_walk, random_data());
  endtask

  task automatic plan_random();
    int choice = $urandom_range(99);
    int row = $urandom_range(ROWS - 1);
    int way = $urandom_range(WAYS - 1);
    if (choice < 55) begin
      plan_lookup(row, random_way_mask());
    end else if (choice < 70) begin
      plan_command(1'b0, TABLE_BUCKET, row, way, random_rule($urandom_range(99) < broad_percent));
    end else if (choice < 78) begin
      plan_command(1'b1, TABLE_BUCKET, row, way, random_rule(1'b0));
    end else if (choice < 82) begin
      // Read straight after the last write
      plan_command(1'b1, TABLE_BUCKET, last_write_row, last_write_way, random_rule(1'b0));
    end else if (choice < 86) begin
      // Another table's command, with an index that would name a way
      plan_command(1'($urandom()), (TABLE_BUCKET + 1 + $urandom_range(6)) % 8, row, way,
                   random_rule(1'b0));
    end else if (choice < 93) begin
      // Idle or a lookup without a leaf, both with a leaf-like walk
      slot_t other_slot = random_slot_fields();
      walk_t other_walk = random_walk();
      if ($urandom_range(1) == 0) begin
        other_slot.kind = SLOT_LOOKUP;
        other_walk.entry.kind = kind_e'(($urandom_range(2) + 3) % 4);
      end else begin
        other_walk.entry = node_t'(encode_leaf(11'(row), 8'hFF, 74'(other_walk.entry)));
      end
      plan(other_slot, other_walk, random_data());
    end else begin
      // A burst of lookups on one row
      repeat (4) plan_lookup(row, random_way_mask());
    end
  endtask

  // Every way of a row with broad rules, so that every admitted way matches
  task automatic plan_broad_row(int row, bit same_priority);
    bit [15:0] shared = 16'($urandom_range(3));
    for (int way = 0; way < WAYS; way++) begin
      tb_rule_t rule = random_rule(1'b1);
      rule.valid = 1'b1;
      if (same_priority) rule.rank_priority = shared;
      plan_command(1'b0, TABLE_BUCKET, row, way, rule);
    end
    repeat (4) plan_lookup(row, 8'hFF);
    repeat (4) plan_lookup(row, random_way_mask());
  endtask

  // MODEL
  // Applied when a slot leaves home, in slot order.
  function automatic expect_t accept(slot_t home_slot, walk_t home_walk, bit [DATA_BITS-1:0] data);
    expect_t expected = idle_expect();
    bit [73:0] entry = 74'(home_walk.entry);
    expected.slot = home_slot;
    expected.use_global = home_walk.use_global;
    expected.default_result = home_walk.default_result;
    if (home_slot.kind == SLOT_LOOKUP && entry[1:0] == 2'd2) begin
      int row = int'(entry[12:2]) % ROWS;
      bit [7:0] way_mask = entry[20:13];
      tb_key_t key;
      int matching = 0;
      int admitted = 0;
      int best_priority_count = 0;
      {key.protocol, key.dst_port, key.src_port, key.dst_addr, key.src_addr} = 104'(home_slot.key);
      for (int way = 0; way < WAYS; way++) begin
        if (way_mask[way]) begin
          admitted++;
          if (!model[row][way].valid) coverage["invalid way in the mask"]++;
          if (model[row][way].valid && rule_matches(model[row][way], key)) begin
            matching++;
            offer(expected.best, model[row][way]);
          end
        end
      end
      for (int way = 0; way < WAYS; way++) begin
        if (way_mask[way] && model[row][way].valid && rule_matches(
                model[row][way], key
            ) && model[row][way].rank_priority == expected.best.rank_priority) begin
          best_priority_count++;
        end
      end
      if (admitted == 0) coverage["empty way mask"]++;
      if (matching == WAYS) coverage["every way matches"]++;
      if (best_priority_count > 1) coverage["priority tie"]++;
      if (way_mask >> WAYS != 0) coverage["mask bits past the ways"]++;
      if (int'(entry[12:2]) >= ROWS) coverage["leaf row wraps"]++;
      if (expected.best.hit) coverage["hit"]++;
    end
    if (home_slot.kind == SLOT_COMMAND && home_slot.command.target == TABLE_BUCKET) begin
      int way = int'(home_slot.command.index[2:0]);
      int row = int'(home_slot.command.index[15:3]) % ROWS;
      if (home_slot.command.read) begin
        expected.read = 1'b1;
        expected.read_data = encode_rule(model[row][way]);
        if (row == last_write_row && way == last_write_way) coverage["read of the last write"]++;
      end else begin
        model[row][way] = '{
            valid: data[0],
            src_value: data[32:1],
            src_mask: data[64:33],
            dst_value: data[96:65],
            dst_mask: data[128:97],
            src_port_low: data[144:129],
            src_port_high: data[160:145],
            dst_port_low: data[176:161],
            dst_port_high: data[192:177],
            protocol_value: data[200:193],
            protocol_mask: data[208:201],
            rank_priority: data[224:209],
            rule_id: data[237:225]
        };
        last_write_row = row;
        last_write_way = way;
      end
    end
    return expected;
  endfunction

  // CHECKS
  // Outputs of the current cycle: the candidate register against the slot
  // that left home OUT_DELAY unheld edges ago, the completion against the
  // slot at home and the one at home+3.
  task automatic check_cycle();
    expect_t out = pipe[0];
    expect_t at_read = pipe[READ_SLOT];
    bit home_write;
    bit done;
    checks++;
    if (res_slot !== out.slot) fail($sformatf("slot %h, expected %h", res_slot, out.slot));
    if (res_walk.use_global !== out.use_global || res_walk.default_result !== out.default_result) begin
      fail($sformatf(
           "miss result %b/%h, expected %b/%h",
           res_walk.use_global,
           res_walk.default_result,
           out.use_global,
           out.default_result
           ));
    end
    if (res_candidate.valid !== out.best.hit) begin
      fail($sformatf("candidate valid %b, expected %b", res_candidate.valid, out.best.hit));
    end else if (out.best.hit && (res_candidate.rule_priority !== out.best.rank_priority ||
                                  res_candidate.rule_id !== out.best.rule_id)) begin
      fail($sformatf(
           "candidate %h/%h, expected %h/%h",
           res_candidate.rule_priority,
           res_candidate.rule_id,
           out.best.rank_priority,
           out.best.rule_id
           ));
    end
    if (out.slot.kind == SLOT_LOOKUP) begin
      if (hold) held_checked++;
      else lookups_checked++;
      if (out.best.hit && !hold) hits_checked++;
      if (out.best.hit && hold) coverage["hit under hold"]++;
    end

    home_write = slot.kind == SLOT_COMMAND && slot.command.target == TABLE_BUCKET &&
        !slot.command.read;
    done = !hold && (home_write || at_read.read);
    if (completion.done !== done) begin
      fail($sformatf("completion %b, expected %b", completion.done, done));
    end else if (done && at_read.read) begin
      reads_checked++;
      if (completion.data !== at_read.read_data) begin
        fail($sformatf("read data %h, expected %h", completion.data, at_read.read_data));
      end
    end else if (done) begin
      writes_checked++;
      if (completion.data !== '0) fail("write completion carries data");
    end
  endtask

  // CYCLE
  // Inputs change after the falling edge. A slot stays at home while held.
  bit presented;
  bit release_reset;

  task automatic run_cycle();
    @(negedge clk);
    cycles++;
    if (release_reset) begin
      rst_n = 1'b1;
      release_reset = 1'b0;
    end
    if (!presented) begin
      if (plan_slot.size() == 0) plan_random();
      slot = plan_slot.pop_front();
      walk = plan_walk.pop_front();
      csr_data = plan_data.pop_front();
      presented = 1'b1;
    end
    hold = ($urandom_range(99) < hold_percent);
    #1;
    check_cycle();
    if (!hold) begin
      pipe.push_back(accept(slot, walk, csr_data));
      void'(pipe.pop_front());
      presented = 1'b0;
    end
  endtask

  // Reset in mid-traffic: the slots in flight are dropped, the ways keep
  // their rules, and a slot is presented in the first cycle after it.
  task automatic reset_pipeline(int length);
    @(negedge clk);
    rst_n = 1'b0;
    hold = 1'b0;
    slot = '0;
    presented = 1'b0;
    repeat (length) begin
      @(negedge clk);
      #1;
      if (res_candidate.valid !== 1'b0 || completion.done !== 1'b0) begin
        fail("candidate or completion in reset");
      end
    end
    pipe.delete();
    repeat (OUT_DELAY) pipe.push_back(idle_expect());
    release_reset = 1'b1;
  endtask

  // SEQUENCE
  initial begin
    int random_cycles;
    finished = 1'b0;
    errors = 0;
    checks = 0;
    cycles = 0;
    lookups_checked = 0;
    hits_checked = 0;
    reads_checked = 0;
    writes_checked = 0;
    held_checked = 0;
    resets = 0;
    presented = 1'b0;
    release_reset = 1'b0;
    last_write_row = 0;
    last_write_way = 0;
    rst_n = 1'b0;
    hold = 1'b0;
    slot = '0;
    walk = '0;
    csr_data = '0;
    if (!$value$plusargs("CYCLES=%d", random_cycles)) random_cycles = 80000;
    repeat (3) @(negedge clk);
    pipe.delete();
    repeat (OUT_DELAY) pipe.push_back(idle_expect());
    rst_n = 1'b1;

    // Fill every way, back to back and then under holds
    hold_percent = 0;
    broad_percent = 20;
    for (int row = 0; row < ROWS; row++) begin
      for (int way = 0; way < WAYS; way++) begin
        plan_command(1'b0, TABLE_BUCKET, row, way, random_rule(1'b0));
      end
    end
    while (plan_slot.size() != 0) run_cycle();
    hold_percent = 30;
    for (int row = 0; row < ROWS; row++) begin
      for (int way = 0; way < WAYS; way++)
      plan_command(1'b1, TABLE_BUCKET, row, way, random_rule(1'b0));
    end
    while (plan_slot.size() != 0) run_cycle();

    // Broad rows: every way matches, ties on priority
    for (int round = 0; round < 8; round++) begin
      hold_percent = (round % 2 == 0) ? 0 : 40;
      plan_broad_row($urandom_range(ROWS - 1), round % 3 != 0);
      while (plan_slot.size() != 0) run_cycle();
    end

    // Random traffic in phases of hold rate and rule breadth
    for (int phase = 0; phase < 8; phase++) begin
      hold_percent  = (phase % 4 == 0) ? 0 : (phase % 4 == 1) ? 10 : (phase % 4 == 2) ? 35 : 70;
      broad_percent = (phase % 2 == 0) ? 10 : 60;
      for (int c = 0; c < random_cycles / 8; c++) begin
        run_cycle();
        if (c % 1500 == 1499) begin
          reset_pipeline(1 + $urandom_range(2));
          resets++;
        end
      end
      if (phase % 2 == 1) begin
        plan_broad_row($urandom_range(ROWS - 1), 1'b1);
      end
    end
    hold_percent = 0;
    while (plan_slot.size() != 0) run_cycle();
    repeat (OUT_DELAY + 1) run_cycle();

    // REPORT
    foreach (coverage[name]) begin
      $display("bucket %0d ways: %s %0d", WAYS, name, coverage[name]);
    end
    begin
      automatic
      string
      required[$] = '{
          "invalid way in the mask",
          "empty way mask",
          "every way matches",
          "priority tie",
          "leaf row wraps",
          "hit",
          "hit under hold",
          "read of the last write"
      };
      if (WAYS < 8) required.push_back("mask bits past the ways");
      foreach (required[i]) begin
        if (!coverage.exists(required[i])) fail($sformatf("case never exercised: %s", required[i]));
      end
    end
    $display(
        "bucket %0d ways x %0d rows: %0d cycles, %0d lookups (%0d hits, %0d held), %0d reads, %0d writes, %0d resets, %0d errors",
        WAYS, ROWS, checks, lookups_checked, hits_checked, held_checked, reads_checked,
        writes_checked, resets, errors);
    finished = 1'b1;
  end

endmodule

// Spill bench: command slots write and read entries at S4, lookups under a
// random spill mask are checked at the merge stage.
module jt_acl_spl_bench
  import jt_acl_pkg::*;
  import jt_acl_bkt_tb_pkg::*;
#(
    parameter int SPILL_ENTRIES = 32,
    parameter int LEVELS        = 4
) (
    input  logic clk,
    output logic finished,
    output int   errors,
    output int   checks
);

  // Home S4, candidate register at S4L+9
  localparam int OUT_DELAY = 4 * LEVELS + 5;

  // DUT PORTS
  logic                      rst_n;
  logic                      hold;
  slot_t                     slot;
  logic        [       31:0] spill_mask;
  logic        [STAGE_W-1:0] csr_data;
  candidate_t                res_candidate;
  completion_t               completion;

  jt_acl_spl #(
      .SPILL_ENTRIES(SPILL_ENTRIES),
      .LEVELS       (LEVELS)
  ) u_spl (
      .clk               (clk),
      .rst_n             (rst_n),
      .down_acl_hold     (hold),
      .lvl_spl_slot      (slot),
      .lvl_spl_mask      (spill_mask),
      .csr_spl_data      (csr_data),
      .spl_res_candidate (res_candidate),
      .spl_csr_completion(completion)
  );

  // MODEL AND STIMULUS STATE
  tb_rule_t model           [SPILL_ENTRIES];
  bit       written         [SPILL_ENTRIES];
  tb_best_t pipe            [            $];
  int       hold_percent;
  int       broad_percent;
  bit       presented;
  bit       release_reset;
  int       cycles;
  int       lookups_checked;
  int       hits_checked;
  int       reads_checked;
  int       writes_checked;
  int       resets;
  int       coverage        [string];

  task automatic fail(string message);
    errors++;
    $error("spill %0d entries, cycle %0d: %s", SPILL_ENTRIES, cycles, message);
  endtask

  function automatic slot_t random_slot_fields();
    slot_t random_slot;
    random_slot =
        slot_t'($bits(slot_t)'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()}));
    random_slot.kind = SLOT_IDLE;
    return random_slot;
  endfunction

  function automatic bit [31:0] random_spill_mask();
    case ($urandom_range(
        7
    ))
      0: return ~32'd0;
      1: return 32'd0;
      2: return 32'(1 << $urandom_range(SPILL_ENTRIES - 1));
      3: return 32'((64'd1 << SPILL_ENTRIES) - 1);
      default: return $urandom();
    endcase
  endfunction

  // STIMULUS
  // The next slot, mask and staged data. A fill writes the first unwritten
  // entry with a valid rule, a probe looks up under a full mask.
  localparam int MODE_RANDOM = 0;
  localparam int MODE_FILL = 1;
  localparam int MODE_PROBE = 2;

  task automatic next_slot(int mode);
    int choice = $urandom_range(99);
    int entry = $urandom_range(SPILL_ENTRIES - 1);
    slot = random_slot_fields();
    spill_mask = random_spill_mask();
    csr_data = random_data();
    if (mode == MODE_PROBE) begin
      choice = 0;
      spill_mask = ~32'd0;
    end
    if (mode == MODE_FILL) begin
      for (int e = 0; e < SPILL_ENTRIES; e++) begin
        if (!written[e]) begin
          entry = e;
          break;
        end
      end
      choice = 50;
    end
    if (choice < 50) begin
      tb_key_t key = ($urandom_range(9) == 0) ? random_key() : key_near(model[entry]);
      slot.kind = SLOT_LOOKUP;
      slot.key  = key_t'(encode_key(key));
    end else if (choice < 80) begin
      tb_rule_t rule = random_rule($urandom_range(99) < broad_percent);
      if (mode == MODE_FILL) rule.valid = 1'b1;
      slot.kind = SLOT_COMMAND;
      slot.command = '{read: 1'b0, target: TABLE_SPILL, index: 16'(entry)};
      csr_data[RULE_BITS-1:0] = encode_rule(rule);
    end else if (choice < 92) begin
      slot.kind = SLOT_COMMAND;
      slot.command = '{read: 1'b1, target: TABLE_SPILL, index: 16'(entry)};
    end else if (choice < 96) begin
      slot.kind = SLOT_COMMAND;
      slot.command = '{read: 1'($urandom()), target: TABLE_BUCKET, index: 16'(entry)};
    end
  endtask

  // MODEL
  task automatic accept(output tb_best_t best);
    best = '{hit: 1'b0, rank_priority: '0, rule_id: '0};
    if (slot.kind == SLOT_LOOKUP) begin
      tb_key_t key;
      int matching = 0;
      int best_priority_count = 0;
      {key.protocol, key.dst_port, key.src_port, key.dst_addr, key.src_addr} = 104'(slot.key);
      for (int entry = 0; entry < SPILL_ENTRIES; entry++) begin
        if (spill_mask[entry] && model[entry].valid && rule_matches(model[entry], key)) begin
          matching++;
          offer(best, model[entry]);
        end
      end
      for (int entry = 0; entry < SPILL_ENTRIES; entry++) begin
        if (spill_mask[entry] && model[entry].valid && rule_matches(
                model[entry], key
            ) && model[entry].rank_priority == best.rank_priority) begin
          best_priority_count++;
        end
      end
      if (matching == SPILL_ENTRIES) coverage["every entry matches"]++;
      if (best_priority_count > 1) coverage["priority tie"]++;
      if (spill_mask == 0) coverage["empty spill mask"]++;
      if (SPILL_ENTRIES < 32 && spill_mask >> SPILL_ENTRIES != 0)
        coverage["mask bits past the entries"]++;
      if (best.hit) coverage["hit"]++;
    end
    if (slot.kind == SLOT_COMMAND && slot.command.target == TABLE_SPILL && !slot.command.read) begin
      int entry = int'(slot.command.index);
      model[entry] = '{
          valid: csr_data[0],
          src_value: csr_data[32:1],
          src_mask: csr_data[64:33],
          dst_value: csr_data[96:65],
          dst_mask: csr_data[128:97],
          src_port_low: csr_data[144:129],
          src_port_high: csr_data[160:145],
          dst_port_low: csr_data[176:161],
          dst_port_high: csr_data[192:177],
          protocol_value: csr_data[200:193],
          protocol_mask: csr_data[208:201],
          rank_priority: csr_data[224:209],
          rule_id: csr_data[237:225]
      };
      written[entry] = 1'b1;
    end
  endtask

  // CHECKS
  task automatic check_cycle();
    tb_best_t out = pipe[0];
    bit command;
    checks++;
    if (res_candidate.valid !== out.hit) begin
      fail($sformatf("candidate valid %b, expected %b", res_candidate.valid, out.hit));
    end else if (out.hit && (res_candidate.rule_priority !== out.rank_priority ||
                             res_candidate.rule_id !== out.rule_id)) begin
      fail($sformatf(
           "candidate %h/%h, expected %h/%h",
           res_candidate.rule_priority,
           res_candidate.rule_id,
           out.rank_priority,
           out.rule_id
           ));
    end
    if (out.hit && !hold) hits_checked++;
    if (out.hit && hold) coverage["hit under hold"]++;

    command = slot.kind == SLOT_COMMAND && slot.command.target == TABLE_SPILL;
    if (completion.done !== (command && !hold)) begin
      fail($sformatf("completion %b, expected %b", completion.done, command && !hold));
    end else if (completion.done && slot.command.read) begin
      int entry = int'(slot.command.index);
      bit [DATA_BITS-1:0] expected = encode_rule(model[entry]);
      reads_checked++;
      if (!written[entry]) expected[RULE_BITS-1:1] = completion.data[RULE_BITS-1:1];
      if (completion.data !== expected) begin
        fail($sformatf("entry %0d read %h, expected %h", entry, completion.data, expected));
      end
    end else if (completion.done) begin
      writes_checked++;
      if (completion.data !== '0) fail("write completion carries data");
    end
  endtask

  task automatic run_cycle(int mode);
    @(negedge clk);
    cycles++;
    if (release_reset) begin
      rst_n = 1'b1;
      release_reset = 1'b0;
    end
    if (!presented) begin
      next_slot(mode);
      presented = 1'b1;
    end
    hold = ($urandom_range(99) < hold_percent);
    #1;
    check_cycle();
    if (!hold) begin
      tb_best_t best;
      if (slot.kind == SLOT_LOOKUP) lookups_checked++;
      accept(best);
      pipe.push_back(best);
      void'(pipe.pop_front());
      presented = 1'b0;
    end
  endtask

  // Reset clears the valid bits and the delay line, the fields are kept.
  task automatic reset_pipeline(int length);
    @(negedge clk);
    rst_n = 1'b0;
    hold = 1'b0;
    slot = '0;
    presented = 1'b0;
    repeat (length) begin
      @(negedge clk);
      #1;
      if (res_candidate.valid !== 1'b0 || completion.done !== 1'b0) begin
        fail("candidate or completion in reset");
      end
    end
    for (int entry = 0; entry < SPILL_ENTRIES; entry++) model[entry].valid = 1'b0;
    pipe.delete();
    repeat (OUT_DELAY) pipe.push_back('{hit: 1'b0, rank_priority: '0, rule_id: '0});
    release_reset = 1'b1;
  endtask

  initial begin
    int random_cycles;
    finished = 1'b0;
    errors = 0;
    checks = 0;
    cycles = 0;
    lookups_checked = 0;
    hits_checked = 0;
    reads_checked = 0;
    writes_checked = 0;
    resets = 0;
    presented = 1'b0;
    release_reset = 1'b0;
    rst_n = 1'b0;
    hold = 1'b0;
    slot = '0;
    spill_mask = '0;
    csr_data = '0;
    for (int entry = 0; entry < SPILL_ENTRIES; entry++) begin
      model[entry] = random_rule(1'b0);
      model[entry].valid = 1'b0;
      written[entry] = 1'b0;
    end
    if (!$value$plusargs("CYCLES=%d", random_cycles)) random_cycles = 80000;
    repeat (3) @(negedge clk);
    repeat (OUT_DELAY) pipe.push_back('{hit: 1'b0, rank_priority: '0, rule_id: '0});
    rst_n = 1'b1;

    // Broad entries first, so that every entry can match one key
    hold_percent = 0;
    broad_percent = 100;
    repeat (SPILL_ENTRIES) run_cycle(MODE_FILL);
    hold_percent = 30;
    repeat (8) run_cycle(MODE_PROBE);
    for (int phase = 0; phase < 8; phase++) begin
      hold_percent  = (phase % 4 == 0) ? 0 : (phase % 4 == 1) ? 10 : (phase % 4 == 2) ? 35 : 70;
      broad_percent = (phase == 0) ? 90 : (phase % 2 == 0) ? 10 : 60;
      for (int c = 0; c < random_cycles / 8; c++) begin
        run_cycle(MODE_RANDOM);
        if (c % 1700 == 1699) begin
          reset_pipeline(1 + $urandom_range(2));
          resets++;
        end
      end
    end
    hold_percent = 0;
    repeat (OUT_DELAY + 1) run_cycle(MODE_RANDOM);

    foreach (coverage[name]) begin
      $display("spill %0d entries: %s %0d", SPILL_ENTRIES, name, coverage[name]);
    end
    begin
      automatic string required[$] = '{"empty spill mask", "priority tie", "hit", "hit under hold"};
      if (SPILL_ENTRIES < 32) required.push_back("mask bits past the entries");
      required.push_back("every entry matches");
      foreach (required[i]) begin
        if (!coverage.exists(required[i])) fail($sformatf("case never exercised: %s", required[i]));
      end
    end
    $display(
        "spill %0d entries: %0d cycles, %0d lookups (%0d hits), %0d reads, %0d writes, %0d resets, %0d errors",
        SPILL_ENTRIES, checks, lookups_checked, hits_checked, reads_checked, writes_checked,
        resets, errors);
    finished = 1'b1;
  end

endmodule

module tb_jt_acl_bkt;

  localparam int BENCHES = 6;

  logic clk = 1'b0;
  always #2 clk = !clk;

  logic [BENCHES-1:0] finished;
  int                 errors   [BENCHES];
  int                 checks   [BENCHES];

  // BUCKET ROWS
  // Thirty-two rows of 238 bits go to the macro wrapper, eight rows to flops.
  jt_acl_bkt_bench #(
      .WAYS  (8),
      .ROWS  (32),
      .LEVELS(4)
  ) u_bucket_wide (
      .clk     (clk),
      .finished(finished[0]),
      .errors  (errors[0]),
      .checks  (checks[0])
  );

  jt_acl_bkt_bench #(
      .WAYS  (4),
      .ROWS  (8),
      .LEVELS(2)
  ) u_bucket_small (
      .clk     (clk),
      .finished(finished[1]),
      .errors  (errors[1]),
      .checks  (checks[1])
  );

  jt_acl_bkt_bench #(
      .WAYS  (2),
      .ROWS  (16),
      .LEVELS(1)
  ) u_bucket_narrow (
      .clk     (clk),
      .finished(finished[2]),
      .errors  (errors[2]),
      .checks  (checks[2])
  );

  // SPILL TABLES
  jt_acl_spl_bench #(
      .SPILL_ENTRIES(32),
      .LEVELS       (4)
  ) u_spill_full (
      .clk     (clk),
      .finished(finished[3]),
      .errors  (errors[3]),
      .checks  (checks[3])
  );

  jt_acl_spl_bench #(
      .SPILL_ENTRIES(16),
      .LEVELS       (1)
  ) u_spill_reduced (
      .clk     (clk),
      .finished(finished[4]),
      .errors  (errors[4]),
      .checks  (checks[4])
  );

  jt_acl_spl_bench #(
      .SPILL_ENTRIES(4),
      .LEVELS       (2)
  ) u_spill_small (
      .clk     (clk),
      .finished(finished[5]),
      .errors  (errors[5]),
      .checks  (checks[5])
  );

  // Cycle watchdog
  initial begin
    int limit;
    if (!$value$plusargs("CYCLES=%d", limit)) limit = 80000;
    repeat (4 * limit + 20000) @(posedge clk);
    $fatal(1, "cycle watchdog: the benches did not finish");
  end

  initial begin
    int total_errors;
    int total_checks;
    total_errors = 0;
    total_checks = 0;
    wait (finished == '1);
    for (int bench = 0; bench < BENCHES; bench++) begin
      total_errors += errors[bench];
      total_checks += checks[bench];
      if (checks[bench] < 1000) begin
        total_errors++;
        $error("bench %0d checked only %0d cycles", bench, checks[bench]);
      end
    end
    $display("tb_jt_acl_bkt: %0d cycles checked, %0d errors", total_checks, total_errors);
    if (total_errors == 0) $display("PASSED");
    $finish;
  end

endmodule
