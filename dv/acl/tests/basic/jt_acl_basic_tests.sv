// Directed top-level tests of the ACL lookup: entry encodings, holds, resets and a four-state start.

// ENCODINGS
// One list at a time is given a directed root and tree, and keys of that list walk it.
class jt_acl_encodings_test extends jt_acl_test_base;
  jt_acl_content content;
  jt_acl_biased_key_source source;
  int keys_per_case;
  int next_list;
  int row_all;  // every way a wildcard rule, distinct priorities
  int row_equal;  // every way a wildcard rule of one priority
  int row_ports;  // best way has a port range that never matches
  int row_alias;  // rule IDs at or above the build's count
  bit [15:0] equal_priority;

  function new(jt_acl_env env);
    super.new(env);
  endfunction

  // ENTRY WORDS
  function bit [73:0] node_word(int count, int base, int positions[$]);
    tb_node_t node = empty_node();
    node.kind = KIND_NODE;
    node.count = 4'(count);
    node.base = 12'(base);
    for (int i = 0; i < 8; i++)
    node.positions[i] = (i < positions.size()) ? 7'(positions[i]) : 7'($urandom_range(104, 127));
    return pack_node(node);
  endfunction

  function bit [73:0] leaf_word(int row, int mask);
    tb_node_t node = empty_node();
    bit [73:0] word;
    node.kind = KIND_LEAF;
    node.row = 11'(row);
    node.way_mask = 8'(mask);
    word = pack_node(node);
    word[73:21] = {21'($urandom), $urandom};
    return word;
  endfunction

  function bit [73:0] empty_word(bit [1:0] kind);
    bit [73:0] word = {10'($urandom), $urandom, $urandom};
    word[1:0] = kind;
    return word;
  endfunction

  function bit [ENTRY_BITS-1:0] root_word(bit [73:0] node, bit [31:0] spill_mask, bit enable = 1);
    tb_root_t root;
    root.node_word = node;
    root.default_result = 16'($urandom);
    root.spill_mask = spill_mask;
    root.enable = enable;
    return pack_root(root);
  endfunction

  function tb_rule_t wildcard_rule(bit [15:0] rule_priority, bit [12:0] rule_id);
    tb_rule_t rule;
    rule.valid = 1;
    rule.src_value = $urandom;
    rule.src_mask = 0;
    rule.dst_value = $urandom;
    rule.dst_mask = 0;
    rule.src_port_low = 0;
    rule.src_port_high = 16'hFFFF;
    rule.dst_port_low = 0;
    rule.dst_port_high = 16'hFFFF;
    rule.protocol_value = 8'($urandom);
    rule.protocol_mask = 0;
    rule.rule_priority = rule_priority;
    rule.rule_id = rule_id;
    return rule;
  endfunction

  // CASES
  // Level entries 1 to depth - 1 are nodes of count zero, so the walk reaches end_word at
  // level depth whatever the key.
  task chain_to(int depth, bit [73:0] end_word, output bit [73:0] first_word);
    int entry = content.level_entry($urandom_range(0, 2 * content.half - 1));
    int none[$];
    if (depth == 0) begin
      first_word = end_word;
      return;
    end
    content.write_entry(depth, entry, 256'(end_word));
    for (int level = depth - 1; level >= 1; level--) begin
      int parent = content.level_entry($urandom_range(0, 2 * content.half - 1));
      content.write_entry(level, parent, 256'(node_word(0, entry, none)));
      entry = parent;
    end
    first_word = node_word(0, entry, none);
  endtask

  task run_case(bit [ENTRY_BITS-1:0] root);
    int list = next_list % content.lists_used;
    next_list++;
    content.write_entry(TABLE_ROOT, list, root);
    source.lists = '{list};
    env.wait_cycles(keys_per_case);
  endtask

  task write_row(int row, tb_rule_t rules[$]);
    for (int way = 0; way < env.build.ways; way++)
    content.write_entry(TABLE_BUCKET, bucket_index(row, way), pack_rule(rules[way]));
  endtask

  // Rows and spill entries of the directed cases.
  task write_fixtures();
    tb_rule_t rules[$];
    tb_rule_t best;
    int ways = env.build.ways;
    row_all = 0;
    row_equal = 1;
    row_ports = 2;
    row_alias = 3;
    equal_priority = 16'($urandom_range(100, 200));

    for (int way = 0; way < ways; way++)
    rules.push_back(wildcard_rule(16'($urandom_range(300, 60000)), content.ids[way]));
    write_row(row_all, rules);
    best = rules[0];
    foreach (rules[way]) if (rule_better(rules[way], best)) best = rules[way];

    rules.delete();
    for (int way = 0; way < ways; way++)
    rules.push_back(wildcard_rule(equal_priority, content.ids[ways+way]));
    write_row(row_equal, rules);

    rules.delete();
    for (int way = 0; way < ways; way++)
    rules.push_back(wildcard_rule(16'($urandom_range(1000, 2000)), content.ids[way]));
    rules[ways-1].rule_priority = 0;
    rules[ways-1].src_port_low = 16'($urandom_range(1, 65535));
    rules[ways-1].src_port_high = rules[ways-1].src_port_low - 1;
    write_row(row_ports, rules);

    rules.delete();
    for (int way = 0; way < ways; way++) begin
      bit [12:0] id = content.ids[way];
      if (env.build.rule_ids < 8192)
        id = 13'(int'(id) % env.build.rule_ids + env.build.rule_ids * $urandom_range(
                 1, 8192 / env.build.rule_ids - 1));
      rules.push_back(wildcard_rule(16'($urandom_range(0, 50)), id));
    end
    write_row(row_alias, rules);

    // The same rule in the spill and in row_all, a better one, a worse one, and one of equal
    // priority to row_equal's rules with another ID.
    content.write_entry(TABLE_SPILL, 0, pack_rule(best));
    content.write_entry(TABLE_SPILL, 1, pack_rule(wildcard_rule(0, content.ids[2])));
    content.write_entry(TABLE_SPILL, 2, pack_rule(wildcard_rule(16'hFFFF, content.ids[0])));
    content.write_entry(TABLE_SPILL, 3, pack_rule(wildcard_rule(equal_priority, content.ids[1])));
  endtask

  virtual task run();
    bit [73:0] first;
    int size = env.build.level_size;
    int ways = env.build.ways;
    keys_per_case = plusarg("KEYS", 150);
    env.wait_released();
    content = new(env);
    source = new(env.build, env.model);
    content.half = 8;
    content.rows_written = 8;
    content.id_count = 24;
    content.lists_used = 4;
    content.fit();
    source.random_percent = 5;
    source.range_percent = 30;
    env.key_source = source;
    env.valid_percent = 100;
    env.idle_on_demand = 1;
    env.idle_every = 1 << 30;
    env.start_traffic();
    content.program_all();
    write_fixtures();

    // LEAVES, WAY MASKS AND THE SPILL
    run_case(root_word(leaf_word(row_all, 8'hFF), 0));
    run_case(root_word(leaf_word(row_all, 8'hFF), 32'h1));
    run_case(root_word(leaf_word(row_all, 8'hFF), 32'h2));
    run_case(root_word(leaf_word(row_all, 8'hFF), 32'h4));
    run_case(root_word(leaf_word(row_equal, 8'hFF), 32'h8));
    run_case(root_word(leaf_word(row_equal, 8'hFF), 0));
    run_case(root_word(leaf_word(row_all, 0), 32'h4));
    run_case(root_word(leaf_word(row_all, 8'($urandom)), 0));
    if (ways < 8) run_case(root_word(leaf_word(row_all, 8'hFF << ways), 0));
    run_case(root_word(leaf_word(row_ports, 8'hFF), 0));
    run_case(root_word(leaf_word(row_alias, 8'hFF), 0));
    if (env.build.rows < 2048) run_case(root_word(leaf_word(row_all + env.build.rows, 8'hFF), 0));
    run_case(root_word(empty_word(KIND_EMPTY), 32'hFFFF_FFFF));
    run_case(root_word(empty_word(KIND_RESERVED), 32'h3));
    run_case(root_word(leaf_word(row_all, 8'hFF), 32'h2, 0));

    // LEAF, EMPTY AND KIND 3 AT EVERY LEVEL
    for (int depth = 1; depth <= env.build.levels; depth++) begin
      chain_to(depth, leaf_word($urandom_range(0, content.rows_written - 1), 8'hFF), first);
      run_case(root_word(first, $urandom));
      chain_to(depth, empty_word(KIND_EMPTY), first);
      run_case(root_word(first, $urandom));
      chain_to(depth, empty_word(KIND_RESERVED), first);
      run_case(root_word(first, 0));
    end

    // NODE UNRESOLVED AFTER THE LAST LEVEL
    chain_to(env.build.levels, node_word($urandom_range(1, 3), content.pick_base(), {1, 2, 3}),
             first);
    run_case(root_word(first, $urandom));

    // GATHER COUNTS AND POSITIONS
    for (int count = 0; count <= 15; count++)
    run_case(root_word(node_word(count, content.pick_base(), {content.pick_position(),
                                                              content.pick_position(),
                                                              content.pick_position()}), 0));
    run_case(root_word(node_word(2, content.pick_base(), {104, 127}), 0));

    // The eighth index bit alone, so that a count above eight must still read eight bits.
    for (int count = 8; count <= 15; count += 7) begin
      int base = content.level_entry($urandom_range(0, 2 * content.half - 1));
      int positions[$];
      repeat (7) positions.push_back($urandom_range(104, 127));
      positions.push_back(content.hot_positions[$urandom_range(0, 5)]);
      content.write_entry(1, base, 256'(leaf_word(row_all, 8'hFF)));
      content.write_entry(1, (base + 128) % size, 256'(leaf_word(row_equal, 8'hFF)));
      run_case(root_word(node_word(count, base, positions), 0));
    end
    run_case(root_word(node_word(3, content.pick_base(), {$urandom_range(0, 103), 110, 31}), 0));

    // CHILD ADDRESS PAST THE END OF THE LEVEL
    run_case(root_word(node_word(2, size - 2, {31, 63}), 0));
    run_case(root_word(node_word(3, size - 1, {0, 1, 2}), 0));
    if (size < 4096) run_case(root_word(node_word(2, size + 1, {30, 62}), 0));

    // RANDOM ROOTS
    repeat (10) run_case(content.random_root(100));

    env.stop_traffic();
    require(env.sb.unknown_results == 0, "a lookup met an unwritten entry");
    require(env.coverage.winner_hits[WINNER_SPILL] > 0 && env.coverage.winner_hits[WINNER_TREE] > 0,
            "spill or tree never won");
    for (int depth = 0; depth <= env.build.levels; depth++)
    require(env.coverage.leaf_depth_hits[depth] > 0, $sformatf("no leaf at level %0d", depth));
    require(env.coverage.row_match_hits[ways] > 0, "no row with every way matching");
  endtask
endclass

// HOLDS
// Random holds under keys and commands, then a hold placed in each cycle of a command's flight.
class jt_acl_holds_test extends jt_acl_test_base;
  function new(jt_acl_env env);
    super.new(env);
  endfunction

  virtual task run();
    jt_acl_content content = new(env);
    jt_acl_biased_key_source source = new(env.build, env.model);
    int latency = env.latency;
    env.wait_released();
    content.half = 8;
    content.rows_written = 8;
    content.id_count = 24;
    content.lists_used = 4;
    content.fit();
    for (int list = 0; list < content.lists_used; list++) source.lists.push_back(list);
    env.key_source = source;
    env.valid_percent = 95;
    env.idle_every = 12;
    env.hold_percent = 15;
    env.hold_length_max = 8;
    env.start_traffic();
    content.program_all();
    repeat (plusarg("EDITS", 150)) content.random_edit();

    // ONE HOLD AT EACH POINT OF A COMMAND'S FLIGHT
    env.hold_percent = 0;
    for (int offset = 1; offset <= latency + 4; offset++) begin
      env.wait_cycles(latency + 8);
      env.flight_hold_offset = offset;
      env.flight_hold_length = 1 + offset % 3;
      if (offset % 2) content.rewrite(TABLE_ROOT, $urandom_range(0, content.lists_used - 1));
      else
        content.rewrite(TABLE_BUCKET, bucket_index($urandom_range(0, content.rows_written - 1),
                                                   $urandom_range(0, env.build.ways - 1)));
      env.wait_command_slotted();
      env.wait_cycles(latency + 8);
      if (env.flight_hold_offset >= 0) env.fail($sformatf("no hold placed at offset %0d", offset));
      env.flight_hold_offset = -1;
    end

    // HOLDS WHILE A COMMAND WAITS
    env.idle_on_demand = 1;
    env.hold_percent = 40;
    env.hold_length_max = 3;
    repeat (20) content.random_edit();
    env.idle_on_demand = 0;
    env.hold_percent = 0;
    env.stop_traffic();
    require(env.held_cycles > 1000, "few held cycles");
    require(env.sb.unknown_results == 0, "a lookup met an unwritten entry");
  endtask
endclass

// RESET UNDER TRAFFIC
// Resets in mid-traffic, while a command waits for its slot and while one is in flight, each
// with a key and an access in the first cycle after it.
class jt_acl_reset_traffic_test extends jt_acl_test_base;
  function new(jt_acl_env env);
    super.new(env);
  endfunction

  // Memories keep their contents, so only the spill, the roots and a write the reset may have
  // cut short are written again.
  task restore(jt_acl_content content);
    bit [31:0] data;
    bit [1:0] response;
    env.read_register(REG_STATUS, data, response);
    env.wait_cycles($urandom_range(100, 300));
    if (env.cut_command != null)
      content.rewrite(env.cut_command.command.target, env.cut_command.command.index);
    content.write_spill();
    content.write_roots();
  endtask

  virtual task run();
    jt_acl_content content = new(env);
    jt_acl_biased_key_source source = new(env.build, env.model);
    int cycles = plusarg("CYCLES", 3000);
    int latency = env.latency;
    bit edit_done = 1;
    env.wait_released();
    content.half = 8;
    content.rows_written = 8;
    content.id_count = 24;
    content.lists_used = 4;
    content.fit();
    for (int list = 0; list < content.lists_used; list++) source.lists.push_back(list);
    source.range_percent = 5;
    env.key_source = source;
    env.valid_percent = 90;
    env.idle_every = 16;
    env.hold_percent = 3;
    env.start_traffic();
    content.program_all();

    for (int round = 0; round < 6; round++) begin
      int kind = round % 3;
      env.wait_cycles($urandom_range(cycles / 4, cycles / 2));
      case (kind)
        // MID-TRAFFIC
        0: env.reset_dut($urandom_range(1, 6), 1 + round % 2);

        // WHILE A COMMAND WAITS FOR ITS SLOT
        1: begin
          jt_acl_command_record earlier = env.current;
          env.idle_every = 1 << 30;
          env.valid_percent = 100;
          edit_done = 0;
          fork
            begin
              content.random_edit();
              edit_done = 1;
            end
          join_none
          while (env.current == earlier) @(posedge env.vif.clk);
          env.wait_cycles($urandom_range(0, 20));
          env.reset_dut($urandom_range(1, 6), 1 + round % 2);
          env.idle_every = 16;
          env.valid_percent = 90;
        end

        // WHILE A COMMAND IS IN FLIGHT
        default: begin
          jt_acl_command_record earlier = env.current;
          edit_done = 0;
          fork
            begin
              content.rewrite(TABLE_ROOT, $urandom_range(0, content.lists_used - 1));
              edit_done = 1;
            end
          join_none
          while (env.current == earlier || env.command_waiting()) @(posedge env.vif.clk);
          env.wait_cycles($urandom_range(0, latency + 2));
          env.reset_dut($urandom_range(1, 6), 1 + round % 2);
        end
      endcase
      // The interrupted command's task returns once the host sees the reset.
      while (!edit_done) @(posedge env.vif.clk);
      restore(content);
    end
    env.wait_cycles(cycles / 2);
    env.stop_traffic();
    require(env.resets == 6, $sformatf("%0d resets, 6 expected", env.resets));
  endtask
endclass

// FOUR-STATE START
// Memories hold X until written. Disabled lists give the global default's reset value, and
// lists whose walk meets unwritten entries still give a valid result with the right tag and
// error flag at the right latency.
class jt_acl_four_state_test extends jt_acl_test_base;
  function new(jt_acl_env env);
    super.new(env);
  endfunction

  virtual task run();
    jt_acl_content content = new(env);
    jt_acl_biased_key_source source = new(env.build, env.model);
    bit [255:0] data;
    bit slverr;
    longint unknown_before;
    longint hits_before;
    env.wait_released();
    env.key_source.range_percent = 20;
    env.valid_percent = 100;
    env.idle_every = 8;
    env.start_traffic();
    env.wait_cycles(500);
    require(env.model.unknown_lookups == 0, "a disabled list gave an unknown result");

    // ROOTS OVER UNWRITTEN ENTRIES
    content.half = 8;
    content.rows_written = 8;
    content.lists_used = 4;
    content.fit();
    content.pick_ids();
    for (int list = 0; list < content.lists_used; list++)
    content.write_entry(TABLE_ROOT, list, content.random_root(100));
    if (plusarg("READ_UNWRITTEN", 0)) begin
      env.read_entry(1, 3, data, slverr);
      env.read_entry(TABLE_BUCKET, bucket_index(1, 1), data, slverr);
    end
    env.wait_cycles(2000);
    unknown_before = env.model.unknown_lookups;
    require(unknown_before > 0, "no lookup met an unwritten entry");

    // THE SAME LISTS ONCE EVERYTHING THEY REACH IS WRITTEN
    content.write_results();
    content.write_rows();
    content.write_spill();
    content.write_levels();
    content.write_roots();
    for (int list = 0; list < content.lists_used; list++) source.lists.push_back(list);
    env.key_source = source;
    env.wait_cycles(env.latency);
    unknown_before = env.model.unknown_lookups;
    hits_before = env.sb.hits;
    env.wait_cycles(2000);

    // WRITTEN ENTRIES KEPT
    // Lookups over unwritten entries must not have disturbed what the commands wrote.
    for (int row = 0; row < content.rows_written; row++)
    for (int way = 0; way < env.build.ways; way++)
    env.read_entry(TABLE_BUCKET, bucket_index(row, way), data, slverr);
    for (int list = 0; list < content.lists_used; list++)
    env.read_entry(TABLE_ROOT, list, data, slverr);
    env.stop_traffic();
    require(env.model.unknown_lookups == unknown_before,
            "a lookup met an unwritten entry after every reachable entry was written");
    require(env.sb.hits > hits_before, "no key hit a rule once the tables were written");
  endtask
endclass

function automatic jt_acl_test_base jt_acl_basic_test_create(string name, jt_acl_env env);
  case (name)
    "encodings": begin
      jt_acl_encodings_test test = new(env);
      return test;
    end
    "holds": begin
      jt_acl_holds_test test = new(env);
      return test;
    end
    "reset_traffic": begin
      jt_acl_reset_traffic_test test = new(env);
      return test;
    end
    "four_state": begin
      jt_acl_four_state_test test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
