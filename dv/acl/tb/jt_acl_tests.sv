// Table content, biased keys and the main top-level tests of the ACL lookup.

// RANDOM TABLE CONTENT
// Every reachable entry is written before a list is enabled: each level is written at both of
// its ends, half entries each, nodes name children only there, and leaves name written rows.
class jt_acl_content;
  jt_acl_env env;
  tb_build_t build;
  int half = 16;  // entries written at each end of a level
  int rows_written = 16;
  int id_count = 48;
  int lists_used = 8;
  int valid_percent = 85;
  int enable_percent = 85;
  int priority_max = 15;  // small, so that equal priorities meet
  int broad_percent = 35;
  bit [12:0] ids[$];
  int hot_positions[$];
  bit [31:0] address_bases[6];

  function new(jt_acl_env env);
    this.env = env;
    build = env.build;
    hot_positions = '{31, 30, 29, 28, 27, 24, 16, 63, 62, 61, 60, 56, 48, 64, 65, 72, 79, 80, 81, 88,
                      95, 96, 97, 98, 100, 103, 0, 1, 2, 33};
    foreach (address_bases[i]) address_bases[i] = $urandom & 32'hFFFF_FF00;
  endfunction

  // Windows no larger than the build.
  function void fit();
    if (2 * half > build.level_size) half = build.level_size / 2;
    if (half < 4) half = 4;
    if (rows_written > build.rows) rows_written = build.rows;
    if (lists_used > build.num_lists) lists_used = build.num_lists;
    if (id_count > build.rule_ids) id_count = build.rule_ids;
  endfunction

  function int level_entry(int position);
    return (position < half) ? position : build.level_size - 2 * half + position;
  endfunction

  // RULE IDS
  function void pick_ids();
    bit taken[int];
    ids.delete();
    while (ids.size() < id_count) begin
      bit [12:0] id = 13'($urandom);
      if ($urandom_range(0, 3) == 0) id = 13'($urandom_range(0, build.rule_ids - 1));
      if (taken.exists(int'(id) % build.rule_ids)) continue;
      taken[int'(id)%build.rule_ids] = 1;
      ids.push_back(id);
    end
  endfunction

  function bit [12:0] pick_id();
    return ids[$urandom_range(0, ids.size() - 1)];
  endfunction

  // RULES
  static function bit [31:0] prefix_mask(int length);
    return (length == 0) ? 32'd0 : ~((33'd1 << (32 - length)) - 1);
  endfunction

  function int random_prefix();
    case ($urandom_range(0, 7))
      0: return 0;
      1: return 8;
      2: return 16;
      3: return 24;
      4: return 32;
      default: return $urandom_range(1, 32);
    endcase
  endfunction

  function bit [31:0] random_address();
    return address_bases[$urandom_range(0, 5)] | 32'($urandom_range(0, 255));
  endfunction

  function void random_range(output bit [15:0] low, output bit [15:0] high);
    bit [15:0] common[5] = '{16'd80, 16'd443, 16'd53, 16'd22, 16'd8080};
    case ($urandom_range(0, 19))
      0, 1, 2, 3, 4, 5: begin
        low  = 0;
        high = 16'hFFFF;
      end
      6, 7, 8, 9, 10: begin
        low  = common[$urandom_range(0, 4)];
        high = low;
      end
      11, 12, 13, 14, 15, 16, 17, 18: begin
        low  = 16'($urandom_range(0, 60000));
        high = low + 16'($urandom_range(0, 5000));
      end
      default: begin
        low  = 16'($urandom_range(1, 65535));
        high = low - 16'($urandom_range(1, 100));
      end
    endcase
  endfunction

  // Broad rules match most keys, so that a row often holds several matches for one key.
  function tb_rule_t random_rule();
    tb_rule_t rule;
    bit broad = $urandom_range(0, 99) < broad_percent;
    rule.valid = $urandom_range(0, 99) < valid_percent;
    rule.src_mask = prefix_mask(broad ? $urandom_range(0, 2) : random_prefix());
    rule.src_value = random_address() ^ ($urandom & ~rule.src_mask & 32'hFFFF_FF00);
    rule.dst_mask = prefix_mask(broad ? $urandom_range(0, 2) : random_prefix());
    rule.dst_value = random_address();
    random_range(rule.src_port_low, rule.src_port_high);
    random_range(rule.dst_port_low, rule.dst_port_high);
    if (broad) begin
      rule.src_port_low  = 0;
      rule.src_port_high = 16'hFFFF;
      if ($urandom_range(0, 1)) begin
        rule.dst_port_low  = 0;
        rule.dst_port_high = 16'hFFFF;
      end
    end
    case ($urandom_range(0, 5))
      0, 1: begin
        rule.protocol_value = 8'($urandom);
        rule.protocol_mask  = 0;
      end
      2: {rule.protocol_value, rule.protocol_mask} = {8'd6, 8'hFF};
      3: {rule.protocol_value, rule.protocol_mask} = {8'd17, 8'hFF};
      4: {rule.protocol_value, rule.protocol_mask} = {8'd1, 8'hFF};
      default: {rule.protocol_value, rule.protocol_mask} = {8'($urandom), 8'($urandom)};
    endcase
    if (broad && $urandom_range(0, 1)) rule.protocol_mask = 0;
    rule.rule_priority = ($urandom_range(0, 9) == 0) ? 16'($urandom) :
        16'($urandom_range(0, priority_max));
    rule.rule_id = pick_id();
    return rule;
  endfunction

  // Bits above an entry's width are ignored, so they are filled at random.
  static function bit [ENTRY_BITS-1:0] with_garbage(int unsigned target,
                                                     bit [ENTRY_BITS-1:0] word);
    bit [ENTRY_BITS-1:0] noise;
    for (int i = 0; i < 8; i++) noise[32*i+:32] = $urandom;
    return (word & jt_acl_table_model::width_mask(target)) |
        (noise & ~jt_acl_table_model::width_mask(target));
  endfunction

  // TREE ENTRIES
  function bit [6:0] pick_position();
    case ($urandom_range(0, 19))
      0: return 7'($urandom_range(104, 127));
      1, 2, 3, 4, 5, 6: return 7'($urandom_range(0, 103));
      default: return 7'(hot_positions[$urandom_range(0, hot_positions.size() - 1)]);
    endcase
  endfunction

  // A base whose eight children all lie in the written ends of the level, sometimes above the
  // level's size, since the child address is taken modulo the size.
  function bit [11:0] pick_base();
    int base = (build.level_size - half + $urandom_range(0, 2 * half - 8)) % build.level_size;
    if (build.level_size < 4096 && $urandom_range(0, 4) == 0)
      base += build.level_size * $urandom_range(1, 4096 / build.level_size - 1);
    return 12'(base);
  endfunction

  function bit [10:0] pick_row();
    int row = $urandom_range(0, rows_written - 1);
    if (build.rows < 2048 && $urandom_range(0, 9) == 0)
      row += build.rows * $urandom_range(1, 2048 / build.rows - 1);
    return 11'(row);
  endfunction

  function bit [73:0] random_node_word(int depth, int node_percent = -1);
    tb_node_t node = empty_node();
    bit [73:0] word;
    bit [73:0] noise = {10'($urandom), $urandom, $urandom};
    int roll = $urandom_range(0, 99);
    if (node_percent < 0) node_percent = (depth == build.levels) ? 10 : 45;
    if (roll < 10) node.kind = KIND_EMPTY;
    else if (roll < 15) node.kind = KIND_RESERVED;
    else if (roll < 15 + node_percent) node.kind = KIND_NODE;
    else node.kind = KIND_LEAF;
    case (node.kind)
      KIND_NODE: begin
        case ($urandom_range(0, 9))
          0: node.count = 0;
          1: node.count = 4'($urandom_range(4, 8));
          2: node.count = 4'($urandom_range(9, 15));
          default: node.count = 4'($urandom_range(1, 3));
        endcase
        // Where only the ends of a level are written, index bits from the fourth on read zero,
        // so that a node has at most eight children.
        for (int i = 0; i < 8; i++)
        node.positions[i] = (i < 3 || 2 * half >= build.level_size) ? pick_position() :
            (node.count > 3) ? 7'($urandom_range(104, 127)) : 7'($urandom);
        node.base = pick_base();
        word = pack_node(node);
      end
      KIND_LEAF: begin
        node.row = pick_row();
        case ($urandom_range(0, 9))
          0: node.way_mask = 0;
          1, 2: node.way_mask = 8'hFF;
          default: node.way_mask = 8'($urandom);
        endcase
        word = pack_node(node);
        word[73:21] = noise[73:21];
      end
      default: begin
        word = pack_node(node);
        word[73:2] = noise[73:2];
      end
    endcase
    return word;
  endfunction

  function bit [ENTRY_BITS-1:0] random_root(int enable_percent = -1);
    tb_root_t root;
    if (enable_percent < 0) enable_percent = this.enable_percent;
    root.node_word = random_node_word(0);
    root.default_result = 16'($urandom);
    root.spill_mask = ($urandom_range(0, 3) == 0) ? 0 : $urandom;
    root.enable = $urandom_range(0, 99) < enable_percent;
    return pack_root(root);
  endfunction

  // PROGRAMMING
  task write_entry(int unsigned target, int unsigned index, bit [ENTRY_BITS-1:0] data);
    env.write_entry(target, index, with_garbage(target, data));
  endtask

  task write_results();
    foreach (ids[i]) write_entry(TABLE_RESULT, int'(ids[i]) % build.rule_ids, 256'($urandom));
  endtask

  task write_rows();
    for (int row = 0; row < rows_written; row++)
    for (int way = 0; way < build.ways; way++)
    write_entry(TABLE_BUCKET, bucket_index(row, way), pack_rule(random_rule()));
  endtask

  task write_spill();
    for (int entry = 0; entry < build.spill_entries; entry++)
    write_entry(TABLE_SPILL, entry, pack_rule(random_rule()));
  endtask

  task write_levels();
    for (int depth = 1; depth <= build.levels; depth++)
    for (int position = 0; position < 2 * half; position++)
    write_entry(depth, level_entry(position), 256'(random_node_word(depth)));
  endtask

  task write_roots();
    for (int list = 0; list < lists_used; list++) write_entry(TABLE_ROOT, list, random_root());
  endtask

  task program_all();
    bit [1:0] response;
    fit();
    pick_ids();
    env.write_register(REG_GLOBAL_DEFAULT, $urandom, response);
    write_results();
    write_rows();
    write_spill();
    write_levels();
    write_roots();
  endtask

  // New content for one entry, as its table takes it.
  task rewrite(int unsigned target, int unsigned index);
    case (target)
      TABLE_ROOT: write_entry(target, index, random_root());
      TABLE_BUCKET, TABLE_SPILL: write_entry(target, index, pack_rule(random_rule()));
      TABLE_RESULT: write_entry(target, index, 256'($urandom));
      default: write_entry(target, index, 256'(random_node_word(target)));
    endcase
  endtask

  // One random change inside the written windows, or a readback.
  task random_edit();
    int roll = $urandom_range(0, 99);
    bit [255:0] data;
    bit slverr;
    bit [1:0] response;
    if (roll < 3) env.write_register(REG_GLOBAL_DEFAULT, $urandom, response);
    else if (roll < 10) write_entry(TABLE_RESULT, int'(pick_id()) % build.rule_ids, 256'($urandom));
    else if (roll < 45)
      write_entry(TABLE_BUCKET, bucket_index($urandom_range(0, rows_written - 1), $urandom_range(
                  0, build.ways - 1)), pack_rule(random_rule()));
    else if (roll < 57)
      write_entry(TABLE_SPILL, $urandom_range(0, build.spill_entries - 1), pack_rule(random_rule()));
    else if (roll < 77) begin
      int depth = $urandom_range(1, build.levels);
      write_entry(depth, level_entry($urandom_range(0, 2 * half - 1)), 256'(random_node_word(depth)));
    end else if (roll < 90) write_entry(TABLE_ROOT, $urandom_range(0, lists_used - 1), random_root());
    else begin
      int target = random_table();
      env.read_entry(target, random_index(target), data, slverr);
      if (slverr && !env.in_reset) env.fail($sformatf("read of table %0d refused", target));
    end
  endtask

  function int random_table();
    int target = $urandom_range(0, 7);
    if (target >= 1 && target <= 4 && target > build.levels) target = 1;
    return target;
  endfunction

  function int random_index(int target);
    if (target == TABLE_BUCKET)
      return bucket_index($urandom_range(0, build.rows - 1), $urandom_range(0, build.ways - 1));
    return $urandom_range(0, env.model.table_size(target) - 1);
  endfunction
endclass

// BIASED KEYS
// A key of a focus list follows a random path through the current tables, fixing the key bits
// each node gathers, then takes the fields of a rule in the leaf's row or the list's spill set.
class jt_acl_biased_key_source extends jt_acl_key_source;
  jt_acl_table_model model;
  int lists[$];
  int random_percent = 10;
  int boundary_percent = 20;

  function new(tb_build_t build, jt_acl_table_model model);
    super.new(build);
    this.model = model;
  endfunction

  static function tb_key_t key_for(tb_rule_t rule, int boundary_percent);
    tb_key_t key;
    key.list = 0;
    key.tag = 0;
    key.src_addr = (rule.src_value & rule.src_mask) | ($urandom & ~rule.src_mask);
    key.dst_addr = (rule.dst_value & rule.dst_mask) | ($urandom & ~rule.dst_mask);
    key.src_port = port_in(rule.src_port_low, rule.src_port_high, boundary_percent);
    key.dst_port = port_in(rule.dst_port_low, rule.dst_port_high, boundary_percent);
    key.protocol = (rule.protocol_value & rule.protocol_mask) | (8'($urandom) & ~rule.protocol_mask);
    return key;
  endfunction

  // A port inside the range, sometimes on or just outside one of its ends.
  static function bit [15:0] port_in(bit [15:0] low, bit [15:0] high, int boundary_percent);
    if ($urandom_range(0, 99) < boundary_percent)
      case ($urandom_range(0, 3))
        0: return low;
        1: return high;
        2: return low - 1;
        default: return high + 1;
      endcase
    if (low > high) return 16'($urandom);
    return 16'($urandom_range(low, high));
  endfunction

  virtual function tb_key_t next_key();
    tb_key_t key;
    tb_entry_t current;
    tb_entry_t root_entry;
    bit [KEY_BITS-1:0] forced_value = '0;
    bit [KEY_BITS-1:0] forced_mask = '0;
    bit [KEY_BITS-1:0] vector;
    tb_rule_t candidates[$];
    int list;
    if (lists.size() == 0 || $urandom_range(0, 99) < random_percent) return super.next_key();
    list = lists[$urandom_range(0, lists.size() - 1)];
    root_entry = model.get(TABLE_ROOT, list);
    current = root_entry;

    // PATH
    for (int depth = 1; depth <= build.levels + 1; depth++) begin
      int count;
      int index;
      int child;
      if (!jt_acl_table_model::all_known(current, 0, 74)) break;
      if (current.value[1:0] != KIND_NODE || depth > build.levels) break;
      count = jt_acl_table_model::gather_count(current.value[5:2]);
      index = $urandom_range(0, (1 << count) - 1);
      for (int i = 0; i < count; i++) begin
        int position = int'(current.value[6+7*i+:7]);
        if (position >= KEY_BITS) index &= ~(1 << i);
        else if (forced_mask[position]) begin
          if (forced_value[position]) index |= 1 << i;
          else index &= ~(1 << i);
        end else begin
          forced_mask[position]  = 1'b1;
          forced_value[position] = index[i];
        end
      end
      child = (int'(current.value[73:62]) + index) % build.level_size;
      current = model.get(depth, child);
    end

    // RULES THE KEY CAN REACH
    if (jt_acl_table_model::all_known(current, 0, 21) && current.value[1:0] == KIND_LEAF)
      for (int way = 0; way < build.ways; way++) begin
        tb_entry_t entry;
        if (!current.value[13+way]) continue;
        entry = model.get(TABLE_BUCKET, bucket_index(int'(current.value[12:2]) % build.rows, way));
        if (entry.known[0] && entry.value[0] && &entry.known[237:0])
          candidates.push_back(unpack_rule(entry.value));
      end
    for (int entry = 0; entry < build.spill_entries; entry++)
    if (root_entry.known[90+entry] && root_entry.value[90+entry] && model.spill[entry].value[0] &&
        &model.spill[entry].known[237:0])
      candidates.push_back(unpack_rule(model.spill[entry].value));

    if (candidates.size() != 0 && $urandom_range(0, 9) != 0)
      key = key_for(candidates[$urandom_range(0, candidates.size() - 1)], boundary_percent);
    else key = super.next_key();
    vector = key_vector(key);
    vector = (vector & ~forced_mask) | (forced_value & forced_mask);
    {key.protocol, key.dst_port, key.src_port, key.dst_addr, key.src_addr} = vector;
    key.list = 8'(list);
    key.tag = 16'($urandom);
    return key;
  endfunction
endclass

// SMOKE
// A small random table set on every build, keys through it, and a few readbacks.
class jt_acl_smoke_test extends jt_acl_test_base;
  function new(jt_acl_env env);
    super.new(env);
  endfunction

  virtual task run();
    jt_acl_content content = new(env);
    jt_acl_biased_key_source source = new(env.build, env.model);
    bit [31:0] data;
    bit [1:0] response;
    bit [255:0] entry;
    bit slverr;
    env.wait_released();
    env.read_register(REG_ID, data, response);
    env.read_register(REG_BUILD, data, response);
    env.read_register(REG_STATUS, data, response);

    content.half = 4;
    content.rows_written = 4;
    content.id_count = 16;
    content.lists_used = 4;
    content.fit();
    for (int list = 0; list < content.lists_used; list++) source.lists.push_back(list);
    env.key_source = source;
    env.valid_percent = 90;
    env.idle_every = 32;
    env.start_traffic();
    content.program_all();
    for (int list = 0; list < content.lists_used; list++)
    content.write_entry(TABLE_ROOT, list, content.random_root(100));
    env.wait_cycles(plusarg("CYCLES", 3000));
    repeat (4) begin
      int target = content.random_table();
      env.read_entry(target, content.random_index(target), entry, slverr);
      require(!slverr, "readback refused");
    end
    env.stop_traffic();
    require(env.sb.hits > 0, "no key hit a rule");
    require(env.sb.unknown_results == 0, "a lookup met an unwritten entry");
  endtask
endclass

// REGISTERS
// Every offset read at reset, every access rule, the count and the global default under keys.
class jt_acl_registers_test extends jt_acl_test_base;
  function new(jt_acl_env env);
    super.new(env);
  endfunction

  task expect_response(bit [1:0] response, bit [1:0] expected, string what);
    if (response != expected)
      env.fail($sformatf("%s answered %b, expected %b", what, response, expected));
  endtask

  virtual task run();
    bit [31:0] data;
    bit [1:0] response;
    bit [11:0] writable_offsets[$];
    bit [11:0] read_only_offsets[$] = '{REG_ID, REG_BUILD, REG_STATUS};
    env.wait_released();

    // RESET VALUES AND UNMAPPED READS
    for (int offset = 0; offset < 4096; offset += 4) env.read_register(12'(offset), data, response);
    repeat (64) env.read_register(12'($urandom_range(0, 4095) | 1), data, response);
    for (int offset = 1; offset < 4; offset++)
    env.read_register(12'(REG_STAGE0 + offset), data, response);

    // WRITABLE REGISTERS
    writable_offsets = '{REG_ERROR_COUNT, REG_GLOBAL_DEFAULT};
    for (int word = 0; word < 8; word++) begin
      writable_offsets.push_back(REG_STAGE0 + 12'(4 * word));
      read_only_offsets.push_back(REG_READ0 + 12'(4 * word));
    end
    foreach (writable_offsets[i]) begin
      bit [11:0] offset = writable_offsets[i];
      env.write_register(offset, $urandom, response);
      expect_response(response, 2'b00, $sformatf("write to 0x%03h", offset));
      env.read_register(offset, data, response);
      for (int strobe = 0; strobe < 15; strobe++) begin
        env.write_register(offset, $urandom, response, 4'(strobe));
        expect_response(response, 2'b10, $sformatf("write to 0x%03h with strobe %b", offset,
                                                   4'(strobe)));
        env.read_register(offset, data, response);
      end
    end

    // READ-ONLY AND UNMAPPED WRITES
    foreach (read_only_offsets[i]) begin
      env.write_register(read_only_offsets[i], $urandom, response);
      expect_response(response, 2'b10, $sformatf("write to read-only 0x%03h", read_only_offsets[i]));
      env.read_register(read_only_offsets[i], data, response);
    end
    repeat (64) begin
      bit [11:0] offset = 12'($urandom_range(0, 4095));
      if ($urandom_range(0, 1)) offset = 12'($urandom_range(12'h018, 12'h03C)) & 12'hFFC;
      if ($urandom_range(0, 3) == 0) offset = offset | 12'($urandom_range(1, 3));
      if (jt_acl_env::mapped(offset)) continue;
      env.write_register(offset, $urandom, response);
      expect_response(response, 2'b10, $sformatf("write to unmapped 0x%03h", offset));
    end

    // RESERVED BITS
    env.write_register(REG_GLOBAL_DEFAULT, $urandom | 32'hFFFF_0000, response);
    env.read_register(REG_GLOBAL_DEFAULT, data, response);
    repeat (4) begin
      bit done;
      bit [31:0] word = $urandom;
      word[24] = 1;
      word[19:16] = TABLE_RESULT;
      word[15:0] = 16'($urandom_range(0, env.build.rule_ids - 1));
      env.lock();
      env.write_register(REG_COMMAND, word, response);
      expect_response(response, 2'b00, "read command with reserved bits set");
      env.read_register(REG_COMMAND, data, response);
      env.wait_command_done(done);
      env.unlock();
    end

    // COUNT AND CLEAR UNDER KEYS
    env.valid_percent = 100;
    env.idle_every = 1000;
    env.key_source.range_percent = (env.build.num_lists < 256) ? 50 : 0;
    env.start_traffic();
    repeat (12) begin
      env.wait_cycles($urandom_range(20, 200));
      env.read_register(REG_ERROR_COUNT, data, response);
      if ($urandom_range(0, 1)) env.write_register(REG_ERROR_COUNT, $urandom, response);
      env.read_register(REG_ERROR_COUNT, data, response);
    end

    // GLOBAL DEFAULT UNDER KEYS
    // Every list is disabled, so each result carries the register of the cycle before it.
    env.hold_percent = 10;
    repeat (40) begin
      env.write_register(REG_GLOBAL_DEFAULT, $urandom, response);
      env.wait_cycles($urandom_range(0, 6));
    end
    env.hold_percent = 0;

    // WRITES AND READS TOGETHER
    fork
      repeat (60) begin
        env.write_register(REG_STAGE0 + 12'(4 * $urandom_range(0, 7)), $urandom, response);
        if ($urandom_range(0, 3) == 0) env.write_register(REG_GLOBAL_DEFAULT, $urandom, response);
      end
      repeat (60) begin
        bit [31:0] value;
        bit [1:0] read_response;
        env.read_register(REG_STAGE0 + 12'(4 * $urandom_range(0, 7)), value, read_response);
        env.read_register(($urandom_range(0, 1)) ? REG_GLOBAL_DEFAULT : REG_ERROR_COUNT, value,
                          read_response);
      end
    join
    env.stop_traffic();
    env.wait_cycles(4);
    env.read_register(REG_ERROR_COUNT, data, response);
    env.read_register(REG_STATUS, data, response);
    if (env.build.num_lists < 256) require(env.range_keys_taken > 100, "few out-of-range keys");
    require(env.reads_checked > 1200 && env.writes_checked > 300, "few accesses checked");
  endtask
endclass

// COMMANDS
// Every table written and read back at its ends, every refused command, commands back to back
// and a command written while another waits for its slot.
class jt_acl_commands_test extends jt_acl_test_base;
  function new(jt_acl_env env);
    super.new(env);
  endfunction

  function bit [ENTRY_BITS-1:0] random_entry();
    bit [ENTRY_BITS-1:0] word;
    for (int i = 0; i < 8; i++) word[32*i+:32] = $urandom;
    return word;
  endfunction

  task write_and_read(int unsigned target, int unsigned index);
    bit [255:0] data;
    bit slverr;
    tb_entry_t expected;
    env.write_entry(target, index, random_entry());
    env.read_entry(target, index, data, slverr);
    expected = env.model.get(target, index);
    if (slverr) env.fail($sformatf("read of table %0d index %0d refused", target, index));
    else if (((data ^ expected.value) & expected.known) != 0)
      env.fail($sformatf("table %0d index %0d read back 0x%064h, wrote 0x%064h", target, index,
                         data, expected.value));
  endtask

  task refused(bit read, int unsigned target, int unsigned index);
    tb_command_t command;
    bit slverr;
    bit [31:0] data;
    bit [1:0] response;
    command.read = read;
    command.target = target;
    command.index = index;
    command.data = random_entry();
    env.command(command, slverr);
    if (!slverr)
      env.fail($sformatf("%s command to table %0d index 0x%04h accepted", read ? "read" : "write",
                         target, index));
    env.read_register(REG_COMMAND, data, response);
  endtask

  // Index of a table's last entry.
  function int unsigned last_index(int unsigned target);
    if (target == TABLE_BUCKET) return bucket_index(env.build.rows - 1, env.build.ways - 1);
    return env.model.table_size(target) - 1;
  endfunction

  virtual task run();
    int unsigned tables[$];
    bit [255:0] data;
    bit slverr;
    longint start;
    jt_acl_command_record first;
    env.wait_released();
    for (int target = 0; target <= 7; target++)
    if (target == 0 || target > 4 || target <= env.build.levels) tables.push_back(target);

    // WRITE AND READ BACK
    env.valid_percent = 80;
    env.idle_every = 16;
    env.start_traffic();
    foreach (tables[i]) begin
      write_and_read(tables[i], 0);
      write_and_read(tables[i], last_index(tables[i]));
      repeat (3) begin
        int unsigned index = $urandom_range(0, env.model.table_size(tables[i]) - 1);
        if (tables[i] == TABLE_BUCKET)
          index = bucket_index($urandom_range(0, env.build.rows - 1), $urandom_range(
                               0, env.build.ways - 1));
        write_and_read(tables[i], index);
      end
    end

    // REFUSED COMMANDS
    for (int target = 8; target < 16; target++) begin
      refused(0, target, 0);
      refused(1, target, $urandom_range(0, 15));
    end
    for (int target = env.build.levels + 1; target <= 4; target++) begin
      refused(0, target, 0);
      refused(1, target, 0);
    end
    foreach (tables[i]) begin
      int unsigned size = env.model.table_size(tables[i]);
      if (tables[i] == TABLE_BUCKET) begin
        refused(0, TABLE_BUCKET, bucket_index(env.build.rows, 0));
        refused(1, TABLE_BUCKET, bucket_index(env.build.rows, 0));
        if (env.build.ways < 8) begin
          refused(0, TABLE_BUCKET, bucket_index(0, env.build.ways));
          refused(1, TABLE_BUCKET, bucket_index(env.build.rows - 1, 7));
        end
      end else if (size < 65536) begin
        refused(0, tables[i], size);
        refused(1, tables[i], size);
        refused(0, tables[i], $urandom_range(size, 65535));
      end
      refused(0, tables[i], 65535);
      // The entries a refused index would alias are unchanged.
      env.read_entry(tables[i], 0, data, slverr);
    end

    // BACK TO BACK
    env.stop_traffic();
    env.host.random_timing = 0;
    start = env.cycle;
    repeat (40) begin
      int unsigned target = tables[$urandom_range(0, tables.size() - 1)];
      env.write_entry(target, last_index(target) & $urandom, random_entry());
    end
    $display("commands: 40 write commands back to back in %0d cycles", env.cycle - start);
    repeat (10) begin
      int unsigned target = tables[$urandom_range(0, tables.size() - 1)];
      int unsigned index = last_index(target) & $urandom;
      tb_command_t command;
      command.read = 0;
      command.target = target;
      command.index = index;
      command.data = random_entry();
      env.command(command, slverr);
      command.read = 1;
      env.command(command, slverr);
      env.read_entry(target, index, data, slverr);
    end
    env.host.random_timing = 1;

    // A COMMAND WRITTEN WHILE ANOTHER WAITS
    // Keys fill every slot, so the first command waits; a refused command is answered at once,
    // and an accepted one waits for the first to complete.
    env.valid_percent = 100;
    env.idle_every = 1 << 30;
    env.start_traffic();
    env.wait_cycles(10);
    env.write_entry(TABLE_RESULT, 0, random_entry());
    first = env.current;
    refused(0, 9, 0);
    if (!env.command_waiting() || env.current != first)
      env.fail("the refused command was not answered while the first waited for its slot");
    fork
      env.write_entry(TABLE_RESULT, 1, random_entry());
      begin
        env.wait_cycles(60);
        if (env.current != first) env.fail("second command accepted before the first had a slot");
        env.idle_every = 8;
      end
    join
    if (first.slot < 0 || env.current.accept_cycle <= first.slot_cycle)
      env.fail("second command accepted before the first took its slot");
    env.read_entry(TABLE_RESULT, 0, data, slverr);
    env.read_entry(TABLE_RESULT, 1, data, slverr);
    env.stop_traffic();
    require(env.commands_refused >= 30, "few refused commands");
  endtask
endclass

// RANDOM
// Random table content written through idle slots while keys run at one per clock, in phases
// of different idle-slot spacing, host timing and holds.
class jt_acl_random_test extends jt_acl_test_base;
  function new(jt_acl_env env);
    super.new(env);
  endfunction

  virtual task run();
    jt_acl_content content = new(env);
    jt_acl_biased_key_source source = new(env.build, env.model);
    int edits = plusarg("EDITS", 600);
    bit [31:0] data;
    bit [1:0] response;
    env.wait_released();
    content.fit();
    for (int list = 0; list < content.lists_used; list++) source.lists.push_back(list);
    source.range_percent = 3;
    env.key_source = source;
    env.valid_percent = 100;
    env.idle_every = 24;
    env.start_traffic();
    content.program_all();

    for (int phase = 0; phase < 4; phase++) begin
      longint slots = env.slot_count;
      longint results = env.results_seen;
      longint commands = env.sb.command_slots;
      longint idle = env.idle_slots;
      longint start = env.cycle;
      env.idle_on_demand = (phase == 0);
      env.host.random_timing = (phase != 0);
      env.idle_every = (phase == 0) ? 1 << 30 : (phase == 1) ? $urandom_range(2, 16) :
          (phase == 2) ? $urandom_range(17, 200) : 1024;
      env.hold_percent = (phase == 2) ? $urandom_range(1, 8) : 0;
      repeat ((phase == 3) ? 6 : edits / 3) content.random_edit();
      $display("random: phase %0d, %0d unheld cycles carried %0d results, %0d command slots and %0d other idle slots; a command every %0.1f cycles",
               phase, env.slot_count - slots, env.results_seen - results,
               env.sb.command_slots - commands,
               env.idle_slots - idle - (env.sb.command_slots - commands),
               real'(env.cycle - start) / (env.sb.command_slots - commands));
    end
    // ORDERING
    // Keys of one list in every other slot while its root and result words change, so that the
    // slot of each command decides the results next to it.
    env.idle_on_demand = 1;
    env.idle_every = 1 << 30;
    env.host.random_timing = 0;
    for (int list = 0; list < content.lists_used; list++) begin
      source.lists = '{list};
      repeat (edits / 8) begin
        if ($urandom_range(0, 2) == 0)
          content.write_entry(TABLE_RESULT, int'(content.pick_id()) % env.build.rule_ids,
                              256'($urandom));
        else content.write_entry(TABLE_ROOT, list, content.random_root(90));
      end
    end
    env.host.random_timing = 1;
    env.idle_on_demand = 0;
    env.stop_traffic();
    env.read_register(REG_ERROR_COUNT, data, response);
    require(env.sb.hits > env.sb.keys / 10, $sformatf("only %0d of %0d keys hit", env.sb.hits,
                                                      env.sb.keys));
    require(env.sb.unknown_results == 0, "a lookup met an unwritten entry");
    require(env.longest_command_wait <= 1024, "a command waited more than 1,024 unheld cycles");
  endtask
endclass

function automatic jt_acl_test_base jt_acl_test_create(string name, jt_acl_env env);
  case (name)
    "smoke": begin
      jt_acl_smoke_test test = new(env);
      return test;
    end
    "registers": begin
      jt_acl_registers_test test = new(env);
      return test;
    end
    "commands": begin
      jt_acl_commands_test test = new(env);
      return test;
    end
    "random": begin
      jt_acl_random_test test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
